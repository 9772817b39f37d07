// MBIST engine for one group of macros

module cpn_mbist_engine
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    parameter int unsigned ENGINE = 0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  cpn_mbist_cmd_t                     cmd,
    input  cpn_march_elem_t                    march            [      MARCH_ELEMS],
    input  logic              [ELEM_INDEX_W:0] march_length,
    output logic                               busy,
    output cpn_bist_op_t                       bist_op          [MACROS_PER_ENGINE],
    output logic                               bist_sel         [MACROS_PER_ENGINE],
    output logic                               bist_raw         [MACROS_PER_ENGINE],
    output logic                               bist_clear       [MACROS_PER_ENGINE],
    input  cpn_bist_fail_t                     bist_fail        [MACROS_PER_ENGINE],
    input  logic                               bist_sticky      [MACROS_PER_ENGINE],
    output logic                               bira_start,
    output logic              [   MACRO_W-1:0] bira_macro,
    output logic                               bira_apply,
    output cpn_bist_fail_t                     bira_fail,
    output logic                               bira_finish,
    input  logic                               bira_busy,
    input  logic                               bira_result_valid,
    output logic                               bira_result_ready,
    // The report takes the fail bit from the sticky fails
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_bira_result_t                   bira_result,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               report_valid,
    input  logic                               report_ready,
    output cpn_mbist_report_t                  report
);

  localparam int unsigned LOCAL = MACROS_PER_ENGINE;
  localparam int unsigned FIRST_MACRO = ENGINE * LOCAL;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = LOCAL / GROUP;

  // Cycles from the last operation until its fail report has reached the analyzer
  localparam int unsigned DRAIN_CYCLES = 8;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    E_IDLE,
    E_SETUP,
    E_CLEAR,
    E_RUN,
    E_DRAIN,
    E_ANALYZE,
    E_REPORT
  } state_e;

  // Local macros that exist and their geometry types
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LOCAL-1:0] present_mask(input cpn_cfg_t cfg);
    logic [LOCAL-1:0] mask;
    for (int k = 0; k < LOCAL; k++) mask[k] = (FIRST_MACRO + k) < cfg.num_macros;
    return mask;
  endfunction

  function automatic logic [LOCAL-1:0] type_mask(input cpn_cfg_t cfg, input int unsigned geom_type);
    logic [LOCAL-1:0] mask;
    for (int k = 0; k < LOCAL; k++) begin
      mask[k] = (FIRST_MACRO + k) < cfg.num_macros &&
          int'(cfg.macro_type[FIRST_MACRO+k]) == int'(geom_type);
    end
    return mask;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  localparam logic [LOCAL-1:0] PRESENT = present_mask(CFG);

  state_e                               state;
  // The macro mask is kept in pending_macros, and reserved element bits are ignored
  // verilator lint_off UNUSEDSIGNAL
  cpn_mbist_cmd_t                       run_cmd;
  logic                                 raw_mode;
  logic            [         LOCAL-1:0] pending_macros;
  logic            [ENGINE_MACRO_W-1:0] current;
  logic            [         LOCAL-1:0] select_mask;
  logic            [    RAW_ADDR_W-1:0] last_address;
  logic            [    RAW_ADDR_W-1:0] last_address_next;
  logic            [    ELEM_INDEX_W:0] element_index;
  cpn_march_elem_t                      element;
  // verilator lint_on UNUSEDSIGNAL
  cpn_march_elem_t                      element_next;
  logic            [               2:0] op_index;
  logic            [    RAW_ADDR_W-1:0] address;
  logic            [       DRAIN_W-1:0] drain_count;
  logic            [         LOCAL-1:0] sticky_q;
  logic            [         LOCAL-1:0] fail_mask;
  logic            [ENGINE_MACRO_W-1:0] lowest_pending;
  logic            [         LOCAL-1:0] pending_after;

  // Broadcast stage ahead of the per-macro registers
  cpn_bist_op_t                         op_q;
  logic                                 sel_q;
  logic                                 clear_q;

  // Fail mux tree
  cpn_bist_fail_t                       group_fail        [GROUPS];
  cpn_bist_fail_t                       picked_fail;

  logic                                 last_op;
  logic                                 last_address_hit;
  logic                                 last_element;
  logic            [               2:0] op_count;
  cpn_march_op_e                        operation;
  int unsigned                          words;

  // Next macro in serial order
  always_comb begin
    lowest_pending = '0;
    for (int k = LOCAL - 1; k >= 0; k--) begin
      if (pending_macros[k]) lowest_pending = ENGINE_MACRO_W'(k);
    end
    pending_after = pending_macros;
    pending_after[current] = 1'b0;
  end

  // Largest address among the selected macros, from constants per type
  always_comb begin
    last_address_next = '0;
    words = 0;
    for (int t = 0; t < MAX_GEOM_TYPES; t++) begin

      words = raw_mode ? CFG.geom[t].depth + CFG.geom[t].spare_rows * CFG.geom[t].col_mux :
          CFG.geom[t].depth;
      if ((select_mask & type_mask(
              CFG, t
          )) != '0 && RAW_ADDR_W'(words - 1) > last_address_next) begin
        last_address_next = RAW_ADDR_W'(words - 1);
      end
    end
  end

  // Operation sequencing
  assign op_count = (element.ops_minus1 > 3'd5) ? 3'd5 : element.ops_minus1;
  always_comb begin
    operation = MARCH_R0;
    for (int k = 0; k < MARCH_OPS; k++) begin
      if (op_index == 3'(k)) operation = element.ops[k];
    end
  end
  assign last_op = op_index == op_count;
  assign last_address_hit = element.down ? address == '0 : address == last_address;
  assign last_element = element_index + 1'b1 == march_length;
  assign element_next = march[ELEM_INDEX_W'(element_index+1'b1)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= E_IDLE;
      run_cmd <= '0;
      raw_mode <= 1'b0;
      pending_macros <= '0;
      current <= '0;
      select_mask <= '0;
      last_address <= '0;
      element_index <= '0;
      element <= '0;
      op_index <= '0;
      address <= '0;
      drain_count <= '0;
      fail_mask <= '0;
      op_q <= '0;
      sel_q <= 1'b0;
      clear_q <= 1'b0;
      bira_start <= 1'b0;
      bira_finish <= 1'b0;
      bira_result_ready <= 1'b0;
      report <= '0;
    end else begin
      op_q <= '0;
      clear_q <= 1'b0;
      bira_start <= 1'b0;
      bira_finish <= 1'b0;
      bira_result_ready <= 1'b0;
      case (state)
        E_IDLE: begin
          sel_q <= 1'b0;
          if (start) begin
            run_cmd <= cmd;
            raw_mode <= cmd.serial || !cmd.repaired;
            pending_macros <= cmd.macro_mask & PRESENT;
            if ((cmd.macro_mask & PRESENT) == '0) begin
              // Report a run without macros at once
              state <= E_REPORT;
              report <= '0;
              report.engine <= ENGINE_W'(ENGINE);
              report.serial <= cmd.serial;
              report.repaired <= !cmd.serial && cmd.repaired;
              report.apply <= cmd.serial && cmd.apply;
              report.last <= 1'b1;
            end else begin
              state <= E_SETUP;
            end
          end
        end

        // Pick the macros of this pass
        E_SETUP: begin
          current <= lowest_pending;
          if (run_cmd.serial) begin
            select_mask <= '0;
            select_mask[lowest_pending] <= 1'b1;
          end else begin
            select_mask <= pending_macros;
          end
          state <= E_CLEAR;
        end

        // Select, clear sticky fails and load the first element
        E_CLEAR: begin
          sel_q <= 1'b1;
          clear_q <= 1'b1;
          last_address <= last_address_next;
          element_index <= '0;
          element <= march[0];
          op_index <= '0;
          address <= march[0].down ? last_address_next : '0;
          if (run_cmd.serial) bira_start <= 1'b1;
          drain_count <= '0;
          state <= (march_length == '0) ? E_DRAIN : E_RUN;
        end

        // One operation per cycle
        E_RUN: begin
          op_q.valid <= 1'b1;
          op_q.we <= operation inside {MARCH_W0, MARCH_W1};
          op_q.re <= operation inside {MARCH_R0, MARCH_R1};
          op_q.addr <= address;
          op_q.bg <= element.bg;
          op_q.polarity <= element.polarity ^ (operation inside {MARCH_R1, MARCH_W1});
          if (!last_op) begin
            op_index <= op_index + 3'd1;
          end else begin
            op_index <= '0;
            if (!last_address_hit) begin
              address <= element.down ? address - 1'b1 : address + 1'b1;
            end else if (!last_element) begin
              element_index <= element_index + 1'b1;
              element <= element_next;
              address <= element_next.down ? last_address : '0;
            end else begin
              state <= E_DRAIN;
            end
          end
        end

        // Wait for the last fail report, then read the sticky fails
        E_DRAIN: begin
          drain_count <= drain_count + 1'b1;
          if (drain_count == DRAIN_W'(DRAIN_CYCLES)) begin
            fail_mask <= sticky_q & select_mask;
            sel_q <= 1'b0;
            if (run_cmd.serial) begin
              bira_finish <= 1'b1;
              state <= E_ANALYZE;
            end else begin
              state <= E_REPORT;
              report <= '0;
              report.engine <= ENGINE_W'(ENGINE);
              report.repaired <= run_cmd.repaired;
              report.last <= 1'b1;
              report.fail <= sticky_q & select_mask;
            end
          end
        end

        // Take the analyzer outcome of a serial pass
        E_ANALYZE: begin
          if (bira_result_valid && !bira_result_ready) begin
            bira_result_ready <= 1'b1;
            state <= E_REPORT;
            report <= '0;
            report.engine <= ENGINE_W'(ENGINE);
            report.serial <= 1'b1;
            report.apply <= run_cmd.apply;
            report.last <= pending_after == '0;
            report.macro <= MACRO_W'(FIRST_MACRO) + MACRO_W'(current);
            report.analyzed <= 1'b1;
            report.repairable <= bira_result.repairable;
            report.applied <= bira_result.applied;
            report.overflow <= bira_result.overflow;
            report.fail <= fail_mask;
            report.word <= bira_result.word;
          end
        end

        E_REPORT: begin
          if (report_ready) begin
            pending_macros <= pending_after;
            if (run_cmd.serial && pending_after != '0) state <= E_SETUP;
            else state <= E_IDLE;
          end
        end

        default: state <= E_IDLE;
      endcase
    end
  end

  assign busy = state != E_IDLE;
  assign report_valid = state == E_REPORT;
  assign bira_macro = MACRO_W'(FIRST_MACRO) + MACRO_W'(current);
  assign bira_apply = run_cmd.apply;

  // Register the fan-out to every wrapper
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LOCAL; k++) begin
        bist_op[k] <= '0;
        bist_sel[k] <= 1'b0;
        bist_raw[k] <= 1'b0;
        bist_clear[k] <= 1'b0;
      end
      sticky_q <= '0;
    end else begin
      for (int k = 0; k < LOCAL; k++) begin
        bist_op[k] <= op_q;
        bist_op[k].valid <= op_q.valid && select_mask[k] && PRESENT[k];
        bist_sel[k] <= sel_q && select_mask[k] && PRESENT[k];
        bist_raw[k] <= raw_mode;
        bist_clear[k] <= clear_q && select_mask[k] && PRESENT[k];
        sticky_q[k] <= bist_sticky[k] && PRESENT[k];
      end
    end
  end

  // Fail vectors of the macro under test, two registered mux stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) group_fail[g] <= '0;
      picked_fail <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_fail[g] <= bist_fail[g*GROUP+int'(current[2:0])];
        if (!run_cmd.serial) group_fail[g].valid <= 1'b0;
      end
      picked_fail <= group_fail[current[ENGINE_MACRO_W-1:3]];
    end
  end

  assign bira_fail = picked_fail;

  // Handshakes and sequencing
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == E_IDLE)
  else $error("cpn_mbist_engine: started while running");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !bira_busy)
  else $error("cpn_mbist_engine: started while the analyzer of the last run is busy");
  assert property (@(posedge clk) disable iff (!rst_n) bira_start |-> !bira_busy)
  else $error("cpn_mbist_engine: analyzer started while busy");
  assert property (@(posedge clk) disable iff (!rst_n) op_q.valid |-> $past(state) == E_RUN)
  else $error("cpn_mbist_engine: operation outside a run");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state
  ) == E_RUN && state == E_RUN |-> op_q.valid)
  else $error("cpn_mbist_engine: idle cycle inside a run");
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && !report_ready |=>
      report_valid && $stable(
      report
  ))
  else $error("cpn_mbist_engine: report dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) bira_result_ready |-> bira_result_valid)
  else $error("cpn_mbist_engine: analyzer result taken while not valid");
  assert property (@(posedge clk) disable iff (!rst_n) state == E_RUN |-> sel_q)
  else $error("cpn_mbist_engine: operation without a selected macro");

endmodule
