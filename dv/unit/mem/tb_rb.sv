// Repair bus testbench at larger macro counts

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_rb #(
    parameter int NUM = 40
);
  import cpn_pkg::*;

  function automatic cpn_cfg_t make_cfg();
    cpn_cfg_t cfg = CPN_CFG_DEFAULT;
    cfg.num_macros = NUM;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = make_cfg();
  localparam int LEVELS = (NUM <= 8) ? 0 : (NUM <= 64) ? 1 : 2;
  localparam int LATENCY = 3 + 2 * LEVELS;
  localparam int REQUESTS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic repair_ready;
  logic src_valid[RB_SOURCES];
  logic src_ready[RB_SOURCES];
  cpn_rb_req_t src_req[RB_SOURCES];
  logic rsp_valid;
  cpn_rb_rsp_t rsp;
  logic wrap_req_valid[NUM];
  cpn_rb_req_t wrap_req[NUM];
  logic wrap_rsp_valid[NUM];
  cpn_rb_rsp_t wrap_rsp[NUM];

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

  // Wrappers that keep a word and answer one cycle later
  cpn_repair_word_t stored[NUM];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM; m++) begin
        wrap_rsp_valid[m] <= 1'b0;
        wrap_rsp[m] <= '0;
        stored[m] = '0;
      end
    end else begin
      for (int m = 0; m < NUM; m++) begin
        cpn_rb_rsp_t response;
        wrap_rsp_valid[m] <= wrap_req_valid[m];
        response = '0;
        if (wrap_req_valid[m]) begin
          if (wrap_req[m].op != RB_READ) stored[m] = wrap_req[m].word;
          response = '{
              src: wrap_req[m].src,
              op: wrap_req[m].op,
              macro: wrap_req[m].macro,
              status: RB_OK,
              modified: 1'b0,
              disagree: 1'b0,
              pending: '0,
              aged: '0,
              word: stored[m]
          };
        end
        wrap_rsp[m] <= response;
      end
    end
  end

  // Monitor
  typedef struct {
    longint cycle;
    cpn_rb_req_t req;
  } grant_t;

  grant_t granted_q[$];
  cpn_rb_rsp_t expect_rsp[longint];
  cpn_repair_word_t model_word[NUM];
  longint cycle = 0;
  int errors = 0;
  int responses = 0;
  int no_macro_seen = 0;
  int rr_last = RB_SOURCES - 1;
  bit running = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR [cycle %0d] %s", cycle, what);
  endfunction

  always @(posedge clk) begin : monitor
    if (rst_n) begin
      automatic int expect_grant = -1;
      automatic int wrappers = 0;
      cycle++;
      if (cycle > 200000) $fatal(1, "FAIL watchdog");

      // Round robin among eligible sources
      for (int offset = 1; offset <= RB_SOURCES; offset++) begin
        automatic int s = (rr_last + offset) % RB_SOURCES;
        if (expect_grant < 0 && running && src_valid[s] &&
            (repair_ready || s == int'(RB_SRC_LOADER))) begin
          expect_grant = s;
        end
      end
      for (int s = 0; s < RB_SOURCES; s++) begin
        if (src_ready[s] != (s == expect_grant)) begin
          fail($sformatf("source %0d ready %0d, expected grant %0d", s, src_ready[s], expect_grant
               ));
        end
        if (src_valid[s] && src_ready[s]) begin
          rr_last = s;
          if (int'(src_req[s].macro) >= NUM) begin
            automatic cpn_rb_rsp_t none = '0;
            none.src = src_req[s].src;
            none.op = src_req[s].op;
            none.macro = src_req[s].macro;
            none.status = RB_NO_MACRO;
            expect_rsp[cycle+longint'(LATENCY)] = none;
          end else begin
            granted_q.push_back('{cycle: cycle, req: src_req[s]});
          end
        end
      end

      // Only the addressed wrapper sees a request, at the stated latency
      for (int m = 0; m < NUM; m++) begin
        if (wrap_req_valid[m]) begin
          wrappers++;
          if (granted_q.size() == 0) begin
            fail($sformatf("macro %0d request without a grant", m));
          end else begin
            automatic grant_t head = granted_q.pop_front();
            if (head.req != wrap_req[m] || int'(head.req.macro) != m) begin
              fail($sformatf("macro %0d got request for macro %0d", m, head.req.macro));
            end
            if (head.cycle + 1 + longint'(LEVELS) != cycle) begin
              fail($sformatf("macro %0d request after %0d cycles", m, cycle - head.cycle));
            end
            if (wrap_req[m].op != RB_READ) model_word[m] = wrap_req[m].word;
            expect_rsp[head.cycle+longint'(LATENCY)] = '{
                src: wrap_req[m].src,
                op: wrap_req[m].op,
                macro: wrap_req[m].macro,
                status: RB_OK,
                modified: 1'b0,
                disagree: 1'b0,
                pending: '0,
                aged: '0,
                word: model_word[m]
            };
          end
        end
      end
      if (wrappers > 1) fail("request broadcast to several wrappers");
      running = 1;

      if (rsp_valid) begin
        responses++;
        if (rsp.status == RB_NO_MACRO) no_macro_seen++;
        if (!expect_rsp.exists(cycle)) fail("unexpected response");
        else if (rsp != expect_rsp[cycle])
          fail($sformatf("response %p, expected %p", rsp, expect_rsp[cycle]));
        expect_rsp.delete(cycle);
      end else if (expect_rsp.exists(cycle)) begin
        fail("missing response");
        expect_rsp.delete(cycle);
      end
    end
  end

  // Each source issues random requests with random gaps, holding each until granted
  int issued = 0;

  task automatic source(int s);
    for (int i = 0; i < REQUESTS; i++) begin
      automatic int gap = $urandom_range(3) == 0 ? $urandom_range(4) : 0;
      repeat (gap) @(negedge clk);
      @(negedge clk);
      src_req[s].op = cpn_rb_op_e'($urandom_range(2) == 0 ? RB_READ : RB_WRITE);
      src_req[s].src = cpn_rb_src_e'(s);
      src_req[s].macro = MACRO_W'($urandom_range(9) == 0 && NUM < MAX_MACROS ? NUM +
                                  $urandom_range(MAX_MACROS - 1 - NUM) : $urandom_range(NUM - 1));
      src_req[s].io = IO_INDEX_W'($urandom);
      src_req[s].word = {$urandom, $urandom};
      src_valid[s] = 1'b1;
      do @(posedge clk); while (!src_ready[s]);
      issued++;
      @(negedge clk);
      src_valid[s] = 1'b0;
    end
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repair_ready = 1'b0;
    for (int s = 0; s < RB_SOURCES; s++) begin
      src_valid[s] = 1'b0;
      src_req[s]   = '0;
    end
    for (int m = 0; m < NUM; m++) model_word[m] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("---- repair bus with %0d macros, latency %0d", NUM, LATENCY);
    fork
      source(0);
      source(1);
      source(2);
      source(3);
      source(4);
      begin
        repeat (300) @(negedge clk);
        repair_ready = 1'b1;
      end
    join
    repeat (LATENCY + 2) @(negedge clk);
    if (responses != issued) fail($sformatf("%0d responses for %0d grants", responses, issued));
    if (NUM < MAX_MACROS && no_macro_seen == 0) fail("no request for a missing macro was tried");
    if (errors == 0) begin
      $display("PASS repair_bus_m%0d", NUM);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL repair_bus_m%0d (%0d errors)", NUM, errors);
      $display("0 passed, 1 failed");
      $fatal(1, "tb_rb failed");
    end
  end

endmodule
