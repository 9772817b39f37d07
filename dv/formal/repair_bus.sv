// Repair bus arbitration, fan-out and responses

module repair_bus
  import cpn_pkg::*;
#(
    parameter int MACROS = 2,
    parameter int WORD_BITS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        repair_ready,
    input logic        src_valid[RB_SOURCES],
    input cpn_rb_req_t src_req  [RB_SOURCES]
);

  // Levels of the fan-out tree and the latencies of the Repair bus section
  localparam int K = (MACROS <= 8) ? 0 : (MACROS <= 64) ? 1 : 2;
  localparam int EXECUTE = 1 + K;
  localparam int ANSWER = 3 + 2 * K;
  localparam int BOUND = RB_SOURCES;

  function automatic cpn_cfg_t bus_cfg();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_macros = MACROS;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = bus_cfg();

  logic        src_ready     [RB_SOURCES];
  logic        rsp_valid;
  cpn_rb_rsp_t rsp;
  logic        wrap_req_valid[    MACROS];
  cpn_rb_req_t wrap_req      [    MACROS];
  logic        wrap_rsp_valid[    MACROS];
  cpn_rb_rsp_t wrap_rsp      [    MACROS];

  cpn_repair_bus #(
      .CFG(CFG)
  ) u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .repair_ready(repair_ready),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_req(src_req),
      .rsp_valid(rsp_valid),
      .rsp(rsp),
      .wrap_req_valid(wrap_req_valid),
      .wrap_req(wrap_req),
      .wrap_rsp_valid(wrap_rsp_valid),
      .wrap_rsp(wrap_rsp)
  );

  // Wrappers answer one cycle after the request and hold zero while idle
  for (genvar m = 0; m < MACROS; m++) begin : g_wrap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wrap_rsp_valid[m] <= 1'b0;
        wrap_rsp[m] <= '0;
      end else begin
        wrap_rsp_valid[m] <= wrap_req_valid[m];
        wrap_rsp[m] <= '0;
        if (wrap_req_valid[m]) begin
          wrap_rsp[m].src <= wrap_req[m].src;
          wrap_rsp[m].op <= wrap_req[m].op;
          wrap_rsp[m].macro <= wrap_req[m].macro;
          wrap_rsp[m].word <= wrap_req[m].word;
        end
      end
    end
  end

  // Start in reset. Each source names itself and holds its request until ready.
  logic started = 1'b0;
  logic live;
  logic held_valid[RB_SOURCES];
  cpn_rb_req_t held_req[RB_SOURCES];

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      held_valid[s] <= rst_n && src_valid[s] && !src_ready[s];
      held_req[s] <= src_req[s];
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (src_valid[s]) assume (src_req[s].src == cpn_rb_src_e'(s));
      // every word bit takes the same path, so a larger tree may carry fewer
      if (src_valid[s]) assume ((64'(src_req[s].word) >> WORD_BITS) == '0);
      if (started && rst_n && held_valid[s]) assume (src_valid[s] && src_req[s] == held_req[s]);
    end
  end

  // Reference arbiter: round robin from the source after the last grant,
  // source 0 first after reset, only the loader before repair_ready, and
  // nothing in the first cycle after reset
  logic [2:0] last_grant;
  logic [RB_SOURCES-1:0] eligible;
  logic [RB_SOURCES-1:0] expect_grant;
  logic [RB_SOURCES-1:0] grant;
  logic expect_any;
  int unsigned candidate;

  always_comb begin
    expect_grant = '0;
    expect_any = 1'b0;
    for (int s = 0; s < RB_SOURCES; s++) begin
      eligible[s] = live && src_valid[s] && (repair_ready || s == int'(RB_SRC_LOADER));
      grant[s] = src_ready[s];
    end
    for (int step = 1; step <= RB_SOURCES; step++) begin
      candidate = (int'(last_grant) + step) % RB_SOURCES;
      if (!expect_any && eligible[candidate]) begin
        expect_any = 1'b1;
        expect_grant[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_grant <= 3'(RB_SOURCES - 1);
    else begin
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (grant[s]) last_grant <= 3'(s);
      end
    end
  end

  // Cycles each eligible source has waited without a grant
  logic [3:0] waited[RB_SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RB_SOURCES; s++) waited[s] <= '0;
    end else begin
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (eligible[s] && !grant[s]) waited[s] <= waited[s] + 1'b1;
        else waited[s] <= '0;
      end
    end
  end

  // Granted requests in flight, to check execution and the answer
  logic        granted;
  cpn_rb_req_t granted_req;
  logic        flight_valid[ANSWER+1];
  cpn_rb_req_t flight_req  [ANSWER+1];

  always_comb begin
    granted = 1'b0;
    granted_req = '0;
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (grant[s]) begin
        granted = 1'b1;
        granted_req = src_req[s];
      end
    end
  end

  assign flight_valid[0] = granted;
  assign flight_req[0] = granted_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= ANSWER; i++) begin
        flight_valid[i] <= 1'b0;
        flight_req[i] <= '0;
      end
    end else begin
      for (int i = 1; i <= ANSWER; i++) begin
        flight_valid[i] <= flight_valid[i-1];
        flight_req[i] <= flight_req[i-1];
      end
    end
  end

  // Checks
  logic [MACROS-1:0] executing;
  logic              in_range;

  always_comb begin
    for (int m = 0; m < MACROS; m++) executing[m] = wrap_req_valid[m];
    in_range = int'(flight_req[ANSWER].macro) < MACROS;
  end

  always_comb begin
    if (started && rst_n) begin
      // one grant at a time, in the stated order
      assert (live == u_bus.running);
      assert (last_grant == u_bus.last_grant);
      assert (grant == expect_grant);
      assert ($countones(grant) <= 1);
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (grant[s]) assert (src_valid[s]);
        if (!repair_ready && s != int'(RB_SRC_LOADER)) assert (!grant[s]);
        // every waiting source is granted within BOUND cycles
        assert (waited[s] < 4'(BOUND));
      end
      // each granted request reaches its own wrapper once, EXECUTE cycles later
      for (int m = 0; m < MACROS; m++) begin
        assert (executing[m] == (flight_valid[EXECUTE] &&
                                 int'(flight_req[EXECUTE].macro) == m));
        if (executing[m]) assert (wrap_req[m] == flight_req[EXECUTE]);
      end
      // and is answered exactly once, ANSWER cycles after its grant
      assert (rsp_valid == flight_valid[ANSWER]);
      if (rsp_valid) begin
        assert (rsp.src == flight_req[ANSWER].src);
        assert (rsp.op == flight_req[ANSWER].op);
        assert (rsp.macro == flight_req[ANSWER].macro);
        assert (rsp.status == (in_range ? RB_OK : RB_NO_MACRO));
        assert (rsp.word == (in_range ? flight_req[ANSWER].word : '0));
      end
    end
  end

  // Show collisions: five sources waiting at once, the longest wait, a
  // request for a missing macro, and back-to-back answers
  logic all_valid;

  always_comb begin
    all_valid = 1'b1;
    for (int s = 0; s < RB_SOURCES; s++) all_valid &= eligible[s];
  end

  always_comb begin
    if (started && rst_n) begin
      cover (all_valid && grant[RB_SRC_REGS]);
      cover (waited[RB_SRC_PACKET] == 4'(BOUND - 1) && grant[RB_SRC_PACKET]);
      cover (rsp_valid && rsp.status == RB_NO_MACRO);
      cover (rsp_valid && flight_valid[ANSWER-1] && rsp.src == RB_SRC_SOFT &&
             int'(rsp.macro) == MACROS - 1);
      cover (!repair_ready && src_valid[RB_SRC_BIRA] && grant[RB_SRC_LOADER]);
    end
  end

endmodule
