// Repair bus arbiter, fan-out tree and response tree

module cpn_repair_bus
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    localparam int M = int'(CFG.num_macros)
) (
    input  logic        clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        repair_ready,
    input  logic        src_valid     [RB_SOURCES],
    output logic        src_ready     [RB_SOURCES],
    input  cpn_rb_req_t src_req       [RB_SOURCES],
    output logic        rsp_valid,
    output cpn_rb_rsp_t rsp,
    output logic        wrap_req_valid[         M],
    output cpn_rb_req_t wrap_req      [         M],
    input  logic        wrap_rsp_valid[         M],
    input  cpn_rb_rsp_t wrap_rsp      [         M]
);

  // Each register stage drives at most eight children
  localparam int FANOUT = 8;
  localparam int DIGIT_W = 3;
  localparam int LEVELS = (M <= FANOUT) ? 0 : (M <= FANOUT * FANOUT) ? 1 : 2;
  localparam int RSP_LEVELS = LEVELS + 1;
  localparam int LEAVES = (M + FANOUT - 1) / FANOUT;
  localparam int LATENCY = 3 + 2 * LEVELS;
  localparam int NO_MACRO_DELAY = 2 * LEVELS + 1;
  localparam int SRC_W = $clog2(RB_SOURCES);

  // Nodes of fan-out stage k and of response level r
  function automatic int stage_nodes(input int k);
    int span;
    span = FANOUT ** (LEVELS - k + 1);
    return (M + span - 1) / span;
  endfunction

  function automatic int rsp_nodes(input int r);
    int span;
    span = FANOUT ** r;
    return (M + span - 1) / span;
  endfunction

  typedef struct packed {
    cpn_rb_src_e        src;
    cpn_rb_op_e         op;
    logic [MACRO_W-1:0] macro;
  } tag_t;

  // Arbiter
  logic [RB_SOURCES-1:0] eligible;
  logic [RB_SOURCES-1:0] grant;
  logic [SRC_W-1:0] grant_index;
  logic [SRC_W-1:0] last_grant;
  logic granted;
  logic running;
  cpn_rb_req_t granted_req;
  cpn_rb_src_e granted_src;

  // Stage 0 and the tree
  logic stage_valid[LEVELS+1][LEAVES];
  cpn_rb_req_t stage_req[LEVELS+1][LEAVES];
  logic no_macro;
  tag_t no_macro_tag;
  logic delay_valid[NO_MACRO_DELAY];
  tag_t delay_tag[NO_MACRO_DELAY];

  // Response tree
  logic level_valid[RSP_LEVELS+1][M];
  cpn_rb_rsp_t level_rsp[RSP_LEVELS+1][M];
  cpn_rb_rsp_t no_macro_rsp;

  // Grant nothing in reset, and only the loader before the boot load ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      eligible[s] = running && src_valid[s] && (repair_ready || s == int'(RB_SRC_LOADER));
    end
  end

  // Pick the first eligible source after the last grant, wrapping around
  always_comb begin
    grant = '0;
    grant_index = last_grant;
    granted = 1'b0;
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (!granted && eligible[s] && SRC_W'(s) > last_grant) begin
        granted = 1'b1;
        grant[s] = 1'b1;
        grant_index = SRC_W'(s);
      end
    end
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (!granted && eligible[s] && SRC_W'(s) <= last_grant) begin
        granted = 1'b1;
        grant[s] = 1'b1;
        grant_index = SRC_W'(s);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) src_ready[s] = grant[s];
  end

  // Select the granted request by its one-hot grant
  always_comb begin
    granted_req = '0;
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (grant[s]) granted_req = granted_req | src_req[s];
    end
  end

  assign granted_src = granted_req.src;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_grant <= SRC_W'(RB_SOURCES - 1);
    else if (granted) last_grant <= grant_index;
  end

  // Register the granted request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0][0] <= 1'b0;
      no_macro <= 1'b0;
      stage_req[0][0] <= '0;
    end else begin
      stage_valid[0][0] <= granted && int'(granted_req.macro) < M;
      no_macro <= granted && int'(granted_req.macro) >= M;
      if (granted) stage_req[0][0] <= granted_req;
    end
  end

  // Fan the request out, passing valid only toward its macro
  for (genvar k = 1; k <= LEVELS; k++) begin : g_stage
    localparam int SHIFT = DIGIT_W * (LEVELS - k + 1);
    for (genvar n = 0; n < LEAVES; n++) begin : g_node
      if (n < stage_nodes(k)) begin : g_used
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_valid[k][n] <= 1'b0;
            stage_req[k][n]   <= '0;
          end else begin
            stage_valid[k][n] <= stage_valid[k-1][n/FANOUT] &&
                int'(stage_req[k-1][n/FANOUT].macro[SHIFT+:DIGIT_W]) == n % FANOUT;
            if (stage_valid[k-1][n/FANOUT]) stage_req[k][n] <= stage_req[k-1][n/FANOUT];
          end
        end
      end else begin : g_unused
        assign stage_valid[k][n] = 1'b0;
        assign stage_req[k][n]   = '0;
      end
    end
  end

  for (genvar n = 1; n < LEAVES; n++) begin : g_stage0_unused
    assign stage_valid[0][n] = 1'b0;
    assign stage_req[0][n]   = '0;
  end

  for (genvar m = 0; m < M; m++) begin : g_wrap
    assign wrap_req_valid[m] = stage_valid[LEVELS][m/FANOUT] &&
        int'(stage_req[LEVELS][m/FANOUT].macro[DIGIT_W-1:0]) == m % FANOUT;
    assign wrap_req[m] = stage_req[LEVELS][m/FANOUT];
  end

  // Carry a missing-macro answer at the tree's latency
  assign no_macro_tag = '{
          src: stage_req[0][0].src,
          op: stage_req[0][0].op,
          macro: stage_req[0][0].macro
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NO_MACRO_DELAY; i++) begin
        delay_valid[i] <= 1'b0;
        delay_tag[i]   <= '0;
      end
    end else begin
      delay_valid[0] <= no_macro;
      delay_tag[0]   <= no_macro ? no_macro_tag : '0;
      for (int i = 1; i < NO_MACRO_DELAY; i++) begin
        delay_valid[i] <= delay_valid[i-1];
        delay_tag[i]   <= delay_tag[i-1];
      end
    end
  end

  always_comb begin
    no_macro_rsp = '0;
    no_macro_rsp.src = delay_tag[NO_MACRO_DELAY-1].src;
    no_macro_rsp.op = delay_tag[NO_MACRO_DELAY-1].op;
    no_macro_rsp.macro = delay_tag[NO_MACRO_DELAY-1].macro;
    no_macro_rsp.status = RB_NO_MACRO;
  end

  // Merge responses by OR, since at most one is valid per cycle and a wrapper
  // holds its response at zero when it is not valid
  for (genvar m = 0; m < M; m++) begin : g_level0
    assign level_valid[0][m] = wrap_rsp_valid[m];
    assign level_rsp[0][m]   = wrap_rsp[m];
  end

  for (genvar r = 1; r <= RSP_LEVELS; r++) begin : g_rsp_level
    for (genvar n = 0; n < M; n++) begin : g_node
      if (n < rsp_nodes(r)) begin : g_used
        logic merged_valid;
        cpn_rb_rsp_t merged_rsp;

        always_comb begin
          merged_valid = 1'b0;
          merged_rsp   = '0;
          for (int c = 0; c < FANOUT; c++) begin
            if (n * FANOUT + c < rsp_nodes(r - 1)) begin
              merged_valid = merged_valid | level_valid[r-1][n*FANOUT+c];
              merged_rsp   = merged_rsp | level_rsp[r-1][n*FANOUT+c];
            end
          end
          if (r == RSP_LEVELS) begin
            merged_valid = merged_valid | delay_valid[NO_MACRO_DELAY-1];
            merged_rsp   = merged_rsp | (delay_valid[NO_MACRO_DELAY-1] ? no_macro_rsp : '0);
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            level_valid[r][n] <= 1'b0;
            level_rsp[r][n]   <= '0;
          end else begin
            level_valid[r][n] <= merged_valid;
            level_rsp[r][n]   <= merged_rsp;
          end
        end
      end else begin : g_unused
        assign level_valid[r][n] = 1'b0;
        assign level_rsp[r][n]   = '0;
      end
    end
  end

  assign rsp_valid = level_valid[RSP_LEVELS][0];
  assign rsp = level_rsp[RSP_LEVELS][0];

  // Check grants, source handshakes and responses
  logic [M-1:0] wrap_rsp_flat;

  always_comb begin
    for (int m = 0; m < M; m++) wrap_rsp_flat[m] = wrap_rsp_valid[m];
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("cpn_repair_bus: more than one grant in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~eligible) == '0)
  else $error("cpn_repair_bus: grant to a source that is not eligible");
  assert property (@(posedge clk) disable iff (!rst_n)
      !repair_ready |-> (grant & ~RB_SOURCES'(1 << int'(RB_SRC_LOADER))) == '0)
  else $error("cpn_repair_bus: grant to a writer before repair_ready");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wrap_rsp_flat))
  else $error("cpn_repair_bus: two wrapper responses in one cycle");

  for (genvar m = 0; m < M; m++) begin : g_idle_check
    assert property (@(posedge clk) disable iff (!rst_n) wrap_rsp_valid[m] || level_rsp[0][m] == '0)
    else $error("cpn_repair_bus: wrapper %0d response not zero while idle", m);
  end

  assert property (@(posedge clk) disable iff (!rst_n) granted |-> ##LATENCY rsp_valid)
  else $error("cpn_repair_bus: grant without its response");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(granted, LATENCY))
  else $error("cpn_repair_bus: response without a grant");

  // verilog_format: off
  property answered_in_grant_order;
    @(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp.src == $past(granted_src, LATENCY);
  endproperty
  // verilog_format: on

  assert property (answered_in_grant_order)
  else $error("cpn_repair_bus: response out of grant order");

  // Each source holds its request until granted
  logic [RB_SOURCES-1:0] waiting;
  cpn_rb_req_t waiting_req[RB_SOURCES];
  logic [RB_SOURCES-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int s = 0; s < RB_SOURCES; s++) waiting_req[s] <= '0;
    end else begin
      for (int s = 0; s < RB_SOURCES; s++) begin
        waiting[s] <= src_valid[s] && !src_ready[s];
        waiting_req[s] <= src_req[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      held[s] = !waiting[s] || (src_valid[s] && src_req[s] == waiting_req[s]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) &held)
  else $error("cpn_repair_bus: a source dropped or changed its request before the grant");

endmodule
