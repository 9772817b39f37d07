// Asynchronous FIFO and TAP testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_async_fifo;
  import cpn_pkg::*;

  localparam int FIFO_DEPTH = 4;
  localparam int WATCHDOG_NS = 20_000_000;

  int             failures = 0;
  int             seed = 1;

  // ---------------------------------------------------------------------------
  // FIFO under test
  // ---------------------------------------------------------------------------

  logic           wr_clk = 1'b0;
  logic           rd_clk = 1'b0;
  logic           wr_rst_n = 1'b1;
  logic           rd_rst_n = 1'b1;
  logic           wr_valid = 1'b0;
  logic           wr_ready;
  logic    [31:0] wr_data = '0;
  logic           rd_valid;
  logic           rd_ready = 1'b0;
  logic    [31:0] rd_data;
  logic           wr_in_reset;
  logic           rd_in_reset;

  realtime        wr_half = 5.0;
  realtime        rd_half = 1.55;
  bit             wr_clock_on = 1'b1;
  bit             rd_clock_on = 1'b1;

  always begin
    #(wr_half);
    if (wr_clock_on) wr_clk = !wr_clk;
  end

  always begin
    #(rd_half);
    if (rd_clock_on) rd_clk = !rd_clk;
  end

  cpn_async_fifo #(
      .T(logic [31:0]),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_data),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .wr_in_reset(wr_in_reset),
      .rd_in_reset(rd_in_reset)
  );

  // Producer: words are sequence numbers, so loss, duplication and order show
  int unsigned push_seq = 0;
  int unsigned push_prob = 50;
  bit          producer_on = 1'b0;

  bit          push_held = 1'b0;

  // Words pushed up to an edge at which the write side is in reset may be
  // void. The first word pushed after such an edge starts a new run, and
  // every word from there on must come out.
  int unsigned void_limit = 0;
  bit          fresh_start[int unsigned];
  bit          wr_was_in_reset = 1'b1;

  // Hold valid until the word is taken, or until a reset voids it
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      push_held <= 1'b0;
      wr_was_in_reset <= 1'b1;
      void_limit <= push_seq;
    end else begin
      push_held <= wr_valid && !wr_ready;
      if (wr_valid && wr_ready) begin
        push_seq <= push_seq + 1;
        if (wr_was_in_reset && !wr_in_reset) fresh_start[push_seq] = 1'b1;
      end
      if (wr_in_reset) begin
        wr_was_in_reset <= 1'b1;
        void_limit <= push_seq + ((wr_valid && wr_ready) ? 1 : 0);
      end else if (wr_valid && wr_ready) begin
        wr_was_in_reset <= 1'b0;
      end
    end
  end

  always @(negedge wr_clk) begin
    if (!push_held) begin
      wr_valid <= producer_on && ($urandom_range(99) < push_prob);
    end
    wr_data <= push_seq;
  end

  // Consumer and checker
  int unsigned pop_prob = 50;
  bit          consumer_on = 1'b0;
  int unsigned expected_seq = 0;
  int unsigned popped = 0;
  int          fifo_errors = 0;

  always @(negedge rd_clk) begin
    rd_ready <= consumer_on && ($urandom_range(99) < pop_prob);
  end

  // A word popped is the next in order, or the first word of a run that
  // the write side started after a reset. Words pushed before a reset may
  // still come out in order until the read side has seen the reset.
  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      bit in_order;
      bit new_run;
      in_order = rd_data == expected_seq;
      new_run = rd_data > expected_seq && fresh_start.exists(rd_data);
      if (!in_order && !new_run) begin
        if (fifo_errors < 5) $display("  error: popped %0d, expected %0d", rd_data, expected_seq);
        fifo_errors++;
      end
      expected_seq = rd_data + 1;
      popped++;
    end
  end

  // No side takes a transfer while it is in reset. Skip the first edge of each
  // clock, because from a random start a flop whose reset net starts low keeps
  // its value until that edge.
  bit wr_clocked = 1'b0;
  bit rd_clocked = 1'b0;

  always @(posedge wr_clk) begin
    if (wr_clocked && !wr_rst_n && wr_ready) begin
      $display("  error: write side ready in reset");
      fifo_errors++;
    end
    wr_clocked <= 1'b1;
  end

  always @(posedge rd_clk) begin
    if (rd_clocked && !rd_rst_n && rd_valid) begin
      $display("  error: read side valid in reset");
      fifo_errors++;
    end
    rd_clocked <= 1'b1;
  end

  task automatic fifo_start(input realtime wr_h, input realtime rd_h, input int unsigned pp,
                            input int unsigned qp);
    wr_half = wr_h;
    rd_half = rd_h;
    push_prob = pp;
    pop_prob = qp;
    fifo_errors = 0;
  endtask

  task automatic fifo_drain_and_check(input string name, input int unsigned min_words);
    producer_on = 1'b0;
    consumer_on = 1'b1;
    pop_prob = 100;
    repeat (50) @(posedge rd_clk);
    repeat (10) @(posedge wr_clk);
    if (expected_seq != push_seq && push_seq > void_limit) begin
      $display("  error: %0d words pushed, %0d after the last reset, next popped %0d", push_seq,
               void_limit, expected_seq);
      fifo_errors++;
    end
    if (popped < min_words) begin
      $display("  error: only %0d words popped", popped);
      fifo_errors++;
    end
    report(name, fifo_errors == 0);
  endtask

  // ---------------------------------------------------------------------------
  // TAP under test with a register-file model
  // ---------------------------------------------------------------------------

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         tck = 1'b0;
  logic         trst_n = 1'b1;
  logic         tms = 1'b1;
  logic         tdi = 1'b0;
  logic         tdo;
  logic         tdo_en;
  cpn_reg_req_t reg_req;
  cpn_reg_rsp_t reg_rsp;

  always #1.5625 clk = !clk;

  cpn_tap #(
      .CFG(CPN_CFG_DEFAULT)
  ) u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .clk(clk),
      .rst_n(rst_n),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

  // Register model: answers after a random delay, errors on the top word
  localparam logic [REG_ADDR_W-1:0] ERROR_ADDR = 12'hFFC;

  logic [31:0] reg_mem             [1024];
  int          model_delay_max = 4;
  bit          model_hold = 1'b0;
  int          model_requests = 0;
  logic [44:0] model_log           [   $];
  bit          model_busy = 1'b0;
  int          model_errors = 0;

  initial begin
    for (int i = 0; i < 1024; i++) reg_mem[i] = 32'hA500_0000 | i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
      model_busy = 1'b0;
    end else begin
      reg_rsp.valid <= 1'b0;
      if (reg_req.valid) begin
        if (model_busy) begin
          $display("  error: request before the previous response");
          model_errors++;
        end
        model_busy = 1'b1;
        model_requests++;
        model_log.push_back({reg_req.write, reg_req.addr, reg_req.wdata});
        fork
          answer(reg_req);
        join_none
      end
    end
  end

  task automatic answer(input cpn_reg_req_t req);
    int delay;
    delay = $urandom_range(model_delay_max);
    repeat (delay) @(posedge clk);
    while (model_hold) @(posedge clk);
    if (!rst_n || !model_busy) return;
    if (req.write && req.addr != ERROR_ADDR) reg_mem[req.addr[11:2]] = req.wdata;
    reg_rsp <= '{
        valid: 1'b1,
        error: req.addr == ERROR_ADDR,
        rdata: req.write ? '0 : reg_mem[req.addr[11:2]]
    };
    model_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TAP driver, one tck cycle per call
  // ---------------------------------------------------------------------------

  realtime tck_half = 12.5;

  task automatic tap_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_half);
    tdo_value = tdo;
    tck = 1'b1;
    #(tck_half);
    tck = 1'b0;
  endtask

  task automatic tap_step(input logic tms_value);
    logic unused;
    tap_cycle(tms_value, 1'b0, unused);
  endtask

  task automatic tap_idle(input int cycles);
    repeat (cycles) tap_step(1'b0);
  endtask

  task automatic tap_reset_tms();
    repeat (5) tap_step(1'b1);
    tap_step(1'b0);
  endtask

  // From Run-Test/Idle through a scan back to Run-Test/Idle
  task automatic tap_scan(input bit ir_scan, input int bits, input logic [63:0] data_in,
                          output logic [63:0] data_out);
    logic bit_out;
    data_out = '0;
    tap_step(1'b1);
    if (ir_scan) tap_step(1'b1);
    tap_step(1'b0);
    tap_step(1'b0);
    for (int i = 0; i < bits; i++) begin
      tap_cycle(i == bits - 1, data_in[i], bit_out);
      data_out[i] = bit_out;
    end
    tap_step(1'b1);
    tap_step(1'b0);
  endtask

  task automatic tap_ir(input logic [3:0] code);
    logic [63:0] unused;
    tap_scan(1'b1, 4, 64'(code), unused);
  endtask

  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_REG_ACCESS = 4'h8;
  localparam logic [3:0] IR_BYPASS = 4'hF;

  function automatic logic [63:0] reg_request(input bit write, input logic [11:0] addr,
                                              input logic [31:0] data);
    return 64'({1'b1, write, addr, data});
  endfunction

  typedef struct {
    bit          done;
    bit          error;
    bit          lost;
    logic [31:0] data;
  } tap_result_t;

  task automatic tap_reg_scan(input logic [63:0] request, output tap_result_t result);
    logic [63:0] captured;
    tap_scan(1'b0, 46, request, captured);
    result.data  = captured[31:0];
    result.done  = captured[32];
    result.error = captured[33];
    result.lost  = captured[34];
  endtask

  // Poll until a result arrives
  task automatic tap_reg_result(output tap_result_t result, input int max_polls = 20);
    for (int i = 0; i < max_polls; i++) begin
      tap_reg_scan('0, result);
      if (result.done) return;
      tap_idle(2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------

  task automatic report(input string name, input bit ok);
    if (ok) $display("PASS %s", name);
    else begin
      $display("FAIL %s", name);
      failures++;
    end
  endtask

  initial begin
    #(WATCHDOG_NS * 1ns);
    $display("FAIL watchdog");
    $fatal(1, "watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic case_fifo_random(input string name, input realtime wr_h, input realtime rd_h,
                                  input int words);
    $display("case %s: %0d words, write period %0.2f ns, read period %0.2f ns", name, words,
             2 * wr_h, 2 * rd_h);
    fifo_start(wr_h, rd_h, 70, 40);
    producer_on = 1'b1;
    consumer_on = 1'b1;
    for (int i = 0; i < 8; i++) begin
      push_prob = $urandom_range(10, 100);
      pop_prob  = $urandom_range(10, 100);
      wait (push_seq >= (i + 1) * words / 8);
    end
    fifo_drain_and_check(name, words);
  endtask

  // Start from whatever state the flops power up in, with both resets low from
  // 1 ps, then leave reset in a random order. Nothing may be flagged or offered
  // in reset, and the FIFO must come out empty.
  task automatic case_fifo_random_start(input string name, input int words);
    bit ok = 1'b1;
    int hold_cycles;
    $display("case %s: resets held from 1 ps", name);
    fifo_start(5.0, 1.55, 70, 40);

    // Hold both resets for a random number of write cycles
    @(posedge wr_clk);
    @(posedge rd_clk);
    hold_cycles = $urandom_range(2, 12);
    repeat (hold_cycles) begin
      @(negedge wr_clk);
      if (!wr_in_reset || !rd_in_reset || wr_ready || rd_valid) begin
        $display("  error: in reset: wr_in_reset %0d rd_in_reset %0d wr_ready %0d rd_valid %0d",
                 wr_in_reset, rd_in_reset, wr_ready, rd_valid);
        ok = 1'b0;
      end
    end

    // Release the two sides in a random order
    if ($urandom_range(1) != 0) begin
      wr_rst_n = 1'b1;
      #($urandom_range(0, 20) * 1.0);
      rd_rst_n = 1'b1;
    end else begin
      rd_rst_n = 1'b1;
      #($urandom_range(0, 20) * 1.0);
      wr_rst_n = 1'b1;
    end

    // Both sides resume empty
    for (int i = 0; i < 20 && (wr_in_reset || rd_in_reset); i++) @(posedge wr_clk);
    repeat (4) @(posedge wr_clk);
    @(negedge rd_clk);
    if (wr_in_reset || rd_in_reset || !wr_ready || rd_valid) begin
      $display("  error: after reset: wr_in_reset %0d rd_in_reset %0d wr_ready %0d rd_valid %0d",
               wr_in_reset, rd_in_reset, wr_ready, rd_valid);
      ok = 1'b0;
    end

    // Then carry traffic as usual
    producer_on = 1'b1;
    consumer_on = 1'b1;
    wait (push_seq >= words);
    if (!ok) fifo_errors++;
    fifo_drain_and_check(name, words);
  endtask

  task automatic case_fifo_reset(input string name, input bit write_side, input bit read_side,
                                 input bit stop_write_clock);
    int unsigned start_popped;
    $display("case %s", name);
    fifo_start(4.1, 1.3, 80, 30);
    producer_on  = 1'b1;
    consumer_on  = 1'b1;
    start_popped = popped;
    for (int r = 0; r < 20; r++) begin
      repeat ($urandom_range(3, 40)) @(posedge rd_clk);
      #0.37;
      // Push and pop at every chance around the release, so the first
      // cycle after each reset carries an access
      push_prob = 100;
      pop_prob  = 100;
      if (write_side) wr_rst_n = 1'b0;
      if (read_side) rd_rst_n = 1'b0;
      if (stop_write_clock) wr_clock_on = 1'b0;
      #($urandom_range(1, 60) * 1.0);
      wr_rst_n = 1'b1;
      rd_rst_n = 1'b1;
      #($urandom_range(1, 30) * 1.0);
      wr_clock_on = 1'b1;
      // Leave time for the clear handshake, three round trips between the
      // two clocks, before the next reset
      #200;
      push_prob = $urandom_range(20, 90);
      pop_prob  = $urandom_range(20, 90);
    end
    fifo_drain_and_check(name, start_popped + 20);
  endtask

  task automatic case_tap_idcode();
    logic [63:0] captured;
    $display("case tap_idcode");
    trst_n = 1'b0;
    #40;
    trst_n = 1'b1;
    tap_step(1'b0);
    tap_scan(1'b0, 32, '0, captured);
    if (captured[31:0] != CPN_CFG_DEFAULT.idcode) $display("  error: IDCODE %08h", captured[31:0]);
    report("tap_idcode", captured[31:0] == CPN_CFG_DEFAULT.idcode);
  endtask

  task automatic case_tap_bypass();
    logic [63:0] captured;
    logic [63:0] pattern;
    $display("case tap_bypass");
    tap_ir(IR_BYPASS);
    pattern = 64'hDEAD_BEEF_1234_5678;
    tap_scan(1'b0, 40, pattern, captured);
    // Bypass delays by one bit and captures zero
    report("tap_bypass", captured[0] == 1'b0 && captured[39:1] == pattern[38:0]);
    tap_ir(4'h3);
    tap_scan(1'b0, 8, 64'hA5, captured);
    report("tap_unused_code_is_bypass", captured[7:0] == 8'h4A);
  endtask

  task automatic case_tap_reg_rw();
    tap_result_t result;
    bit ok = 1'b1;
    $display("case tap_reg_rw");
    tap_ir(IR_REG_ACCESS);
    tap_reg_result(result, 2);
    if (result.done) ok = 1'b0;
    for (int i = 0; i < 16; i++) begin
      logic [11:0] addr;
      logic [31:0] value;
      addr  = 12'($urandom_range(0, 'h37F)) << 2;
      value = $urandom();
      tap_reg_scan(reg_request(1'b1, addr, value), result);
      tap_idle(2);
      tap_reg_scan(reg_request(1'b0, addr, '0), result);
      if (!result.done || result.error || result.lost) begin
        $display("  error: write to 0x%03h not reported", addr);
        ok = 1'b0;
      end
      tap_idle(2);
      tap_reg_result(result);
      if (!result.done || result.error || result.data != value) begin
        $display("  error: read 0x%03h gave %08h, done %0d, expected %08h", addr, result.data,
                 result.done, value);
        ok = 1'b0;
      end
    end
    tap_reg_scan(reg_request(1'b0, ERROR_ADDR, '0), result);
    tap_idle(2);
    tap_reg_result(result);
    if (!result.done || !result.error) ok = 1'b0;
    report("tap_reg_rw", ok && model_errors == 0);
  endtask

  task automatic case_tap_queue();
    tap_result_t result;
    logic [31:0] results[$];
    bit ok = 1'b1;
    $display("case tap_queue");
    // Eight requests back to back; every capture may return an earlier result
    for (int i = 0; i < 8; i++) begin
      if (i < 4) tap_reg_scan(reg_request(1'b1, 12'(i * 4), 32'h1000 + i), result);
      else tap_reg_scan(reg_request(1'b0, 12'((i - 4) * 4), '0), result);
      if (result.done) results.push_back(result.data);
      if (result.lost) ok = 1'b0;
    end
    for (int i = 0; i < 16 && results.size() < 8; i++) begin
      tap_reg_scan('0, result);
      if (result.done) results.push_back(result.data);
      if (result.lost) ok = 1'b0;
    end
    if (results.size() != 8) begin
      $display("  error: %0d results", results.size());
      ok = 1'b0;
    end else begin
      for (int i = 4; i < 8; i++) begin
        if (results[i] != 32'h1000 + i - 4) begin
          $display("  error: result %0d is %08h", i, results[i]);
          ok = 1'b0;
        end
      end
    end
    tap_reg_scan('0, result);
    if (result.done) ok = 1'b0;
    report("tap_queue", ok);
  endtask

  task automatic case_tap_full();
    tap_result_t result;
    int results = 0;
    bit saw_lost = 1'b0;
    $display("case tap_full");
    model_hold = 1'b1;
    for (int i = 0; i < 8; i++) begin
      tap_reg_scan(reg_request(1'b0, 12'(i * 4), '0), result);
      if (result.lost) saw_lost = 1'b1;
    end
    model_hold = 1'b0;
    for (int i = 0; i < 12; i++) begin
      tap_reg_scan('0, result);
      if (result.lost) saw_lost = 1'b1;
      if (result.done) begin
        if (result.data != reg_mem[results]) begin
          $display("  error: result %0d is %08h", results, result.data);
          saw_lost = 1'b0;
        end
        results++;
      end
      tap_idle(4);
    end
    // One request in the register file and four queued survive
    report("tap_full_drops_and_flags", saw_lost && results == 5);
  endtask

  // Stop tck in the middle of a shift with requests queued, then reset the TAP.
  // The first request is held in the register file across the reset, so its
  // result arrives after the FIFOs have left reset.
  task automatic case_tap_trst_mid_shift();
    tap_result_t result;
    logic [63:0] captured;
    logic bit_out;
    int requests_before;
    bit ok = 1'b1;
    $display("case tap_trst_mid_shift");
    requests_before = model_requests;
    model_hold = 1'b1;
    for (int i = 0; i < 4; i++) begin
      tap_reg_scan(reg_request(1'b1, 12'hE00 + 12'(i * 4), 32'h5500 + i), result);
    end

    // Enter Shift-DR and shift half a request, then stop the clock
    tap_step(1'b1);
    tap_step(1'b0);
    tap_step(1'b0);
    for (int i = 0; i < 20; i++) tap_cycle(1'b0, 1'b1, bit_out);
    #(100);
    trst_n = 1'b0;
    #(20);
    trst_n = 1'b1;
    #(60);
    model_hold = 1'b0;
    repeat (100) @(posedge clk);

    // First access after the reset: the TAP is in Test-Logic-Reset with IDCODE
    tap_step(1'b0);
    tap_scan(1'b0, 32, '0, captured);
    if (captured[31:0] != CPN_CFG_DEFAULT.idcode) begin
      $display("  error: IDCODE after trst_n is %08h", captured[31:0]);
      ok = 1'b0;
    end

    // Only the request already issued was carried out, and it was whole
    if (model_requests - requests_before != 1 || model_log[$] != {1'b1, 12'hE00, 32'h5500}) begin
      $display("  error: %0d requests carried out", model_requests - requests_before);
      ok = 1'b0;
    end
    for (int i = 1; i < 4; i++) begin
      if (reg_mem[(12'hE00>>2)+i] != (32'hA500_0000 | ((12'hE00 >> 2) + i))) begin
        $display("  error: discarded write %0d was carried out (%08h)", i, reg_mem[(12'hE00>>2)+i]);
        ok = 1'b0;
      end
    end

    // Its result is not reported, and a new access works
    tap_ir(IR_REG_ACCESS);
    tap_reg_scan(reg_request(1'b0, 12'h200, '0), result);
    if (result.done || result.lost) begin
      $display("  error: stale result after trst_n");
      ok = 1'b0;
    end
    tap_idle(2);
    tap_reg_result(result);
    if (!result.done || result.data != reg_mem[12'h200>>2]) ok = 1'b0;
    report("tap_trst_mid_shift", ok && model_errors == 0);
  endtask

  // Reset the clk side alone with requests in flight
  task automatic case_tap_rst_n();
    tap_result_t result;
    bit ok = 1'b1;
    $display("case tap_rst_n");
    model_delay_max = 30;
    for (int i = 0; i < 3; i++) begin
      tap_reg_scan(reg_request(1'b0, 12'(i * 4), '0), result);
    end
    #(7.3);
    rst_n = 1'b0;
    #(50);
    rst_n = 1'b1;
    model_delay_max = 4;
    // The instruction is still REG_ACCESS, and the loss is reported
    tap_reg_scan(reg_request(1'b0, 12'h040, '0), result);
    if (!result.lost) begin
      $display("  error: lost not reported after rst_n");
      ok = 1'b0;
    end
    tap_idle(2);
    tap_reg_result(result);
    if (!result.done || result.lost || result.data != reg_mem[12'h040>>2]) begin
      $display("  error: access after rst_n: done %0d lost %0d data %08h", result.done,
               result.lost, result.data);
      ok = 1'b0;
    end
    report("tap_rst_n", ok && model_errors == 0);
  endtask

  // Test-Logic-Reset through tms keeps queued results
  task automatic case_tap_tms_reset();
    tap_result_t result;
    logic [63:0] captured;
    bit ok = 1'b1;
    $display("case tap_tms_reset");
    tap_reg_scan(reg_request(1'b0, 12'h010, '0), result);
    tap_idle(4);
    tap_reset_tms();
    tap_scan(1'b0, 32, '0, captured);
    if (captured[31:0] != CPN_CFG_DEFAULT.idcode) ok = 1'b0;
    tap_ir(IR_REG_ACCESS);
    tap_reg_scan('0, result);
    if (!result.done || result.lost || result.data != reg_mem[12'h010>>2]) begin
      $display("  error: result lost across Test-Logic-Reset");
      ok = 1'b0;
    end
    report("tap_tms_reset_keeps_fifos", ok);
  endtask

  // Result ready after two cycles in Run-Test/Idle at 40 MHz
  task automatic case_tap_latency();
    tap_result_t result;
    bit ok = 1'b1;
    $display("case tap_latency");
    for (int i = 0; i < 8; i++) begin
      tap_reg_scan(reg_request(1'b0, 12'(i * 4), '0), result);
      tap_idle(2);
      tap_reg_scan('0, result);
      if (!result.done) ok = 1'b0;
    end
    report("tap_latency_two_idle_cycles", ok);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));

    // Assert every reset at 1 ps, ahead of the first clock edge
    #0.001;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    rst_n = 1'b0;
    trst_n = 1'b0;

    // FIFO cases
    case_fifo_random_start("fifo_random_start", 500);
    case_fifo_random("fifo_random_slow_write", 5.0, 1.55, 3000);
    case_fifo_random("fifo_random_slow_read", 1.3, 6.1, 3000);
    case_fifo_random("fifo_random_near_equal", 2.0, 2.07, 3000);
    case_fifo_reset("fifo_write_reset_alone", 1'b1, 1'b0, 1'b0);
    case_fifo_reset("fifo_read_reset_alone", 1'b0, 1'b1, 1'b0);
    case_fifo_reset("fifo_write_reset_clock_stopped", 1'b1, 1'b0, 1'b1);
    case_fifo_reset("fifo_both_resets", 1'b1, 1'b1, 1'b0);

    // TAP cases. Clock tck in reset first, so the tck side is cleared even
    // where its reset net started low.
    repeat (4) tap_step(1'b1);
    rst_n = 1'b1;
    case_tap_idcode();
    case_tap_bypass();
    case_tap_reg_rw();
    case_tap_queue();
    case_tap_latency();
    case_tap_full();
    case_tap_tms_reset();
    case_tap_trst_mid_shift();
    case_tap_rst_n();

    if (failures != 0) $fatal(1, "test-async-fifo: %0d cases failed", failures);
    $display("test-async-fifo: all cases passed");
    $finish;
  end

endmodule
