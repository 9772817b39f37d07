// Flight port adapter testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_flight_port;
  import cpn_pkg::*;

  localparam int WATCHDOG_NS = 2_000_000;
  localparam int WORDS = 3000;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOW = 12'h0B0;
  localparam logic [REG_ADDR_W-1:0] ADDR_ERROR_BASE = 12'h800;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              last;
    logic              keep_ok;
  } beat_t;

  int   failures = 0;
  int   case_failures = 0;
  int   seed = 1;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   checks_on = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Adapters under test
  // ---------------------------------------------------------------------------

  logic         [    WORD_W-1:0] s_tdata = '0;
  logic         [    KEEP_W-1:0] s_tkeep = '1;
  logic                          s_tlast = 1'b0;
  logic                          s_tvalid = 1'b0;
  logic                          s_tready;
  logic                          rx_valid;
  logic                          rx_ready = 1'b0;
  logic         [    WORD_W-1:0] rx_data;
  logic                          rx_last;
  logic                          rx_keep_ok;
  logic                          rx_abort = 1'b0;

  logic                          tx_valid = 1'b0;
  logic                          tx_ready;
  logic         [    WORD_W-1:0] tx_data = '0;
  logic                          tx_last = 1'b0;
  logic                          tx_abort = 1'b0;
  logic         [    WORD_W-1:0] m_tdata;
  logic         [    KEEP_W-1:0] m_tkeep;
  logic                          m_tlast;
  logic                          m_tvalid;
  logic                          m_tready = 1'b0;

  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic         [REG_ADDR_W-1:0] paddr = '0;
  logic         [    WORD_W-1:0] pwdata = '0;
  logic         [    KEEP_W-1:0] pstrb = '1;
  logic         [           2:0] pprot = '0;
  logic                          pready;
  logic         [    WORD_W-1:0] prdata;
  logic                          pslverr;
  cpn_reg_req_t                  reg_req;
  cpn_reg_rsp_t                  reg_rsp;

  cpn_axis_slave u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_tdata),
      .s_axis_tkeep(s_tkeep),
      .s_axis_tlast(s_tlast),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_data(rx_data),
      .rx_last(rx_last),
      .rx_keep_ok(rx_keep_ok),
      .rx_abort(rx_abort)
  );

  cpn_axis_master u_master (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .tx_abort(tx_abort),
      .m_axis_tdata(m_tdata),
      .m_axis_tkeep(m_tkeep),
      .m_axis_tlast(m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready)
  );

  cpn_apb_if u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Register file stand-in: one cycle, two for the slow address, as the
  // register file answers a plain access and a mailbox read
  // ---------------------------------------------------------------------------

  cpn_reg_req_t held_req;
  logic         held_wait;
  int           requests_seen = 0;

  function automatic logic [WORD_W-1:0] read_value(input cpn_reg_req_t req);
    return {req.addr, 20'h5A5A5};
  endfunction

  function automatic cpn_reg_rsp_t answer(input cpn_reg_req_t req);
    return
    '{valid: 1'b1, error: req.addr >= ADDR_ERROR_BASE, rdata: req.write ? '0 : read_value(req)}
    ;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp   <= '0;
      held_wait <= 1'b0;
      held_req  <= '0;
    end else begin
      reg_rsp.valid <= 1'b0;
      held_wait <= 1'b0;
      if (reg_req.valid && reg_req.addr[REG_ADDR_W-1:2] == ADDR_SLOW[REG_ADDR_W-1:2]) begin
        held_wait <= 1'b1;
        held_req  <= reg_req;
      end else if (reg_req.valid) begin
        reg_rsp <= answer(reg_req);
      end
      if (held_wait) reg_rsp <= answer(held_req);
    end
  end

  int apb_done = 0;

  always @(posedge clk) begin
    if (rst_n && reg_req.valid) requests_seen++;
    if (rst_n && psel && penable && pready) apb_done++;
  end

  // ---------------------------------------------------------------------------
  // Checks common to every case
  // ---------------------------------------------------------------------------

  task automatic fail(input string text);
    $display("  error at %0t: %s", $time, text);
    case_failures++;
  endtask

  // Ports are quiet in reset, sampled on the falling edge as the assertions are
  always @(negedge clk) begin
    if (checks_on && !rst_n) begin
      if (s_tready) fail("TREADY high in reset");
      if (m_tvalid) fail("master TVALID high in reset");
      if (pready) fail("PREADY high in reset");
    end
  end

  // Check that rst_n clears the port outputs within the cycle in which it falls
  always @(negedge rst_n) begin
    if (checks_on) begin
      #0.1;
      if (s_tready || m_tvalid || pready || pslverr || prdata != '0) begin
        fail("port outputs not cleared in the cycle rst_n falls");
      end
    end
  end

  // TREADY is a register: it may change only at a rising edge or at reset
  always @(s_tready) begin
    if (checks_on && rst_n && !clk) fail("TREADY changed away from a rising edge");
  end

  // Ingress scoreboard: every word taken reaches the framer side once, in order
  beat_t slave_expected[$];
  int    slave_taken = 0;
  int    slave_delivered = 0;
  time   slave_first_time;
  time   slave_last_time;

  // A partial word marks every later word of its packet, up to TLAST
  bit keep_bad = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slave_expected.delete();
      keep_bad = 1'b0;
    end else begin
      if (rx_valid && rx_ready) begin
        if (slave_expected.size() == 0) begin
          fail("ingress word delivered that was never taken");
        end else begin
          beat_t want;
          want = slave_expected.pop_front();
          if (want != '{data: rx_data, last: rx_last, keep_ok: rx_keep_ok}) begin
            fail($sformatf(
                 "ingress word %h/%b/%b, expected %h/%b/%b",
                 rx_data,
                 rx_last,
                 rx_keep_ok,
                 want.data,
                 want.last,
                 want.keep_ok
                 ));
          end
        end
        slave_delivered++;
      end
      if (s_tvalid && s_tready) begin
        bit keep_ok;
        keep_ok = &s_tkeep && !keep_bad;
        slave_expected.push_back('{data: s_tdata, last: s_tlast, keep_ok: keep_ok});
        keep_bad = !keep_ok && !s_tlast;
        slave_taken++;
        if (slave_taken == 1) slave_first_time = $time;
        slave_last_time = $time;
      end
      if (rx_abort) keep_bad = 1'b0;
    end
  end

  // Egress model and AXI4-Stream stability at the master. The model follows
  // Port abort in the specification: the word on offer when the abort takes
  // effect is held, every other word is dropped until the framer ends the
  // response it is in after the clear, and a cut response is closed by one
  // word 0xFFFF_FFFF with TLAST, or by two when only its last word is missing.
  localparam logic [WORD_W-1:0] CLOSE_WORD = '1;

  beat_t        master_expected       [$];
  bit           master_is_close       [$];
  int           master_pushed = 0;
  int           master_sent = 0;
  time          master_first_time;
  time          master_last_time;
  logic         master_stalled = 1'b0;
  logic  [32:0] master_held;

  bit           model_drain = 1'b0;
  bit           model_drop_q = 1'b0;
  bit           model_in_open = 1'b0;
  bit           model_rx_open = 1'b0;
  bit           model_cutting = 1'b0;
  int           model_missing = 0;
  bit           model_held_pending = 1'b0;
  int           cycles_out_of_reset = 0;

  // Abort points reached, for the case checks
  int           cuts_idle = 0;
  int           cuts_last = 0;
  int           cuts_one = 0;
  int           cuts_many = 0;
  int           held_after_clear = 0;
  int           closes_sent = 0;

  function automatic bit closes_waiting();
    if (model_cutting) return 1'b1;
    for (int index = 1; index < master_is_close.size(); index++) begin
      if (master_is_close[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Queue the closing words once the cut response's last word has gone by
  task automatic model_close();
    if (model_missing == 1) begin
      master_expected.push_back('{data: CLOSE_WORD, last: 1'b0, keep_ok: 1'b1});
      master_is_close.push_back(1'b1);
      cuts_one++;
    end else begin
      cuts_many++;
    end
    master_expected.push_back('{data: CLOSE_WORD, last: 1'b1, keep_ok: 1'b1});
    master_is_close.push_back(1'b1);
  endtask

  // Keep the word on offer and drop every word behind it. Those up to the
  // cut response's last word count as missing.
  task automatic model_cut();
    bit held;
    bit open;
    beat_t behind[$];
    held = m_tvalid;
    if (held && master_expected.size() == 0) begin
      fail("master offers a word the model does not hold");
      return;
    end
    open = held ? !master_expected[0].last : model_rx_open;
    while (master_expected.size() > (held ? 1 : 0)) begin
      behind.push_front(master_expected.pop_back());
      void'(master_is_close.pop_back());
    end
    model_missing = 0;
    model_cutting = open;
    model_held_pending = held && open;
    if (!open && held) cuts_last++;
    if (!open && !held) cuts_idle++;
    foreach (behind[index]) begin
      if (model_cutting) begin
        model_missing++;
        if (behind[index].last) begin
          model_cutting = 1'b0;
          model_close();
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      master_expected.delete();
      master_is_close.delete();
      master_stalled <= 1'b0;
      model_drain = 1'b0;
      model_drop_q = 1'b0;
      model_in_open = 1'b0;
      model_rx_open = 1'b0;
      model_cutting = 1'b0;
      model_missing = 0;
      model_held_pending = 1'b0;
      cycles_out_of_reset = 0;
    end else begin
      bit drop;
      if (m_tvalid && m_tkeep != '1) fail("master TKEEP not all ones");
      if (master_stalled) begin
        if (!m_tvalid) fail("master TVALID dropped before TREADY");
        else if ({m_tlast, m_tdata} != master_held) fail("master TDATA or TLAST changed");
      end
      master_stalled <= m_tvalid && !m_tready;
      master_held <= {m_tlast, m_tdata};
      drop = tx_abort || model_drain;
      if (tx_abort && !tx_ready && cycles_out_of_reset > 0) fail("framer stalled during an abort");
      cycles_out_of_reset++;

      // Cut when the abort takes effect, unless closing words still wait
      if (drop && !model_drop_q && !closes_waiting()) model_cut();

      // Words the receiver takes
      if (m_tvalid && m_tready) begin
        if (master_sent == 0) master_first_time = $time;
        master_last_time = $time;
        if (master_expected.size() == 0) begin
          fail("egress word sent that was never pushed");
        end else begin
          beat_t want;
          bit is_close;
          want = master_expected.pop_front();
          is_close = master_is_close.pop_front();
          if (want.data != m_tdata || want.last != m_tlast) begin
            fail($sformatf(
                 "egress word %h/%b, expected %h/%b", m_tdata, m_tlast, want.data, want.last));
          end
          if (is_close) closes_sent++;
          if (model_held_pending && !tx_abort) held_after_clear++;
          model_held_pending = 1'b0;
        end
        model_rx_open = !m_tlast;
        master_sent++;
      end

      // Words the framer hands over, dropped or queued
      if (tx_valid && tx_ready) begin
        if (drop && model_cutting) begin
          model_missing++;
          if (tx_last) begin
            model_cutting = 1'b0;
            model_close();
          end
        end else if (!drop) begin
          master_expected.push_back('{data: tx_data, last: tx_last, keep_ok: 1'b1});
          master_is_close.push_back(1'b0);
        end
        model_in_open = !tx_last;
        master_pushed++;
      end
      model_drain = drop && model_in_open;
      model_drop_q = drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Remember whether the word on offer was taken at the last edge
  logic s_tready_seen = 1'b0;
  logic tx_ready_seen = 1'b0;

  always @(posedge clk) s_tready_seen <= s_tready && rst_n;
  always @(posedge clk) tx_ready_seen <= tx_ready && rst_n;

  int send_gap_percent = 0;
  int sink_stall_percent = 0;
  int keep_error_percent = 0;

  // Offer ingress words as an AXI4-Stream master: held until taken
  task automatic slave_send(input int words);
    int sent = 0;
    while (sent < words) begin
      @(negedge clk);
      if (!s_tvalid && $urandom_range(99) >= send_gap_percent) begin
        s_tvalid = 1'b1;
        s_tdata  = $urandom();
        s_tlast  = $urandom_range(7) == 0;
        s_tkeep  = ($urandom_range(99) < keep_error_percent) ? KEEP_W'($urandom()) : '1;
      end
      @(posedge clk);
      #0.1;
      if (s_tvalid && s_tready_seen) begin
        sent++;
        s_tvalid = 1'b0;
      end
    end
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  // Framer side of the ingress adapter
  always @(negedge clk) rx_ready <= $urandom_range(99) >= sink_stall_percent;

  // Response framer stand-in: holds each word until taken, abort or not
  task automatic master_send(input int words);
    int sent = 0;
    while (sent < words) begin
      @(negedge clk);
      if (!tx_valid && $urandom_range(99) >= send_gap_percent) begin
        tx_valid = 1'b1;
        tx_data  = $urandom();
        tx_last  = $urandom_range(5) == 0;
      end
      @(posedge clk);
      #0.1;
      if (tx_valid && tx_ready_seen) begin
        sent++;
        tx_valid = 1'b0;
      end
    end
    @(negedge clk);
    tx_valid = 1'b0;
  endtask

  // Receiver of the egress port, which a case can stop
  bit sink_stopped = 1'b0;
  always @(negedge clk) m_tready <= !sink_stopped && $urandom_range(99) >= sink_stall_percent;

  // One APB4 access; waits counts the access-phase cycles with PREADY low
  task automatic apb_access(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [WORD_W-1:0] wdata, input logic [KEEP_W-1:0] strb,
                            output logic [WORD_W-1:0] rdata, output logic error, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 50) begin
        fail("APB access never answered");
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = $urandom();
    paddr = 12'($urandom());
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Move the reset a little after the falling edge, clear of the checks there
  task automatic set_reset(input logic value);
    #0.3;
    rst_n = value;
  endtask

  task automatic reset_for(input int cycles);
    @(negedge clk);
    set_reset(1'b0);
    repeat (cycles) @(negedge clk);
    set_reset(1'b1);
  endtask

  task automatic drain_slave();
    int idle = 0;
    sink_stall_percent = 0;
    while (slave_expected.size() != 0 && idle < 20) begin
      @(posedge clk);
      idle++;
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic drain_master();
    int idle = 0;
    sink_stall_percent = 0;
    while (master_expected.size() != 0 && idle < 20) begin
      @(posedge clk);
      idle++;
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic report(input string name);
    if (case_failures == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, case_failures);
      failures++;
    end
    case_failures = 0;
  endtask

  task automatic case_slave_random();
    slave_taken = 0;
    slave_delivered = 0;
    send_gap_percent = 30;
    sink_stall_percent = 40;
    keep_error_percent = 5;
    fork
      slave_send(WORDS);
      repeat (20) begin
        repeat ($urandom_range(50, 200)) @(negedge clk);
        rx_abort = 1'b1;
        repeat ($urandom_range(1, 8)) @(negedge clk);
        rx_abort = 1'b0;
      end
    join
    drain_slave();
    if (slave_delivered != slave_taken || slave_taken != WORDS) begin
      fail($sformatf("%0d words sent, %0d taken, %0d delivered", WORDS, slave_taken, slave_delivered
           ));
    end
    $display("  %0d ingress words through random gaps on both sides", slave_delivered);
    keep_error_percent = 0;
    report("slave_random");
  endtask

  task automatic case_slave_line_rate();
    int cycles;
    send_gap_percent = 0;
    sink_stall_percent = 0;
    slave_taken = 0;
    slave_send_stream(500);
    drain_slave();
    cycles = int'((slave_last_time - slave_first_time) / 2) + 1;
    if (cycles != 500) fail($sformatf("500 words took %0d cycles", cycles));
    $display("  500 ingress words in %0d cycles", cycles);
    report("slave_line_rate");
  endtask

  // Back-to-back words with TVALID held high
  task automatic slave_send_stream(input int words);
    int sent = 0;
    @(negedge clk);
    s_tvalid = 1'b1;
    s_tdata  = $urandom();
    s_tlast  = 1'b0;
    s_tkeep  = '1;
    while (sent < words) begin
      @(posedge clk);
      #0.1;
      if (s_tready_seen) begin
        sent++;
        s_tdata = $urandom();
        s_tlast = (sent % 16) == 15;
      end
    end
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  task automatic case_slave_reset();
    int edges = 0;
    send_gap_percent   = 10;
    sink_stall_percent = 30;
    fork
      slave_send(4000);
      begin
        repeat (300) @(posedge clk);
        reset_for(3);
        repeat (300) @(posedge clk);
        reset_for(1);
      end
    join
    drain_slave();

    // Hold a word on offer across the release and count edges to its acceptance
    @(negedge clk);
    set_reset(1'b0);
    s_tvalid = 1'b1;
    s_tdata  = 32'hFEED_0001;
    s_tlast  = 1'b1;
    s_tkeep  = '1;
    repeat (2) @(negedge clk);
    set_reset(1'b1);
    forever begin
      @(posedge clk);
      edges++;
      if (s_tready || edges > 10) break;
    end
    @(negedge clk);
    s_tvalid = 1'b0;
    if (edges != 2) fail($sformatf("first word after reset taken at edge %0d, expected 2", edges));
    drain_slave();
    report("slave_reset");
  endtask

  task automatic case_master_random();
    master_pushed = 0;
    master_sent = 0;
    send_gap_percent = 30;
    sink_stall_percent = 50;
    master_send(WORDS);
    drain_master();
    if (master_sent != master_pushed || master_pushed != WORDS) begin
      fail($sformatf("%0d words offered, %0d pushed, %0d sent", WORDS, master_pushed, master_sent));
    end
    $display("  %0d egress words through random gaps on both sides", master_sent);
    report("master_random");
  endtask

  task automatic case_master_line_rate();
    int cycles;
    send_gap_percent = 0;
    sink_stall_percent = 0;
    master_sent = 0;
    master_send_stream(500);
    drain_master();
    cycles = int'((master_last_time - master_first_time) / 2) + 1;
    if (cycles != 500) fail($sformatf("500 words took %0d cycles", cycles));
    $display("  500 egress words in %0d cycles", cycles);
    report("master_line_rate");
  endtask

  task automatic master_send_stream(input int words);
    int sent = 0;
    @(negedge clk);
    tx_valid = 1'b1;
    tx_data  = $urandom();
    tx_last  = 1'b0;
    while (sent < words) begin
      @(posedge clk);
      #0.1;
      if (tx_ready_seen) begin
        sent++;
        tx_data = $urandom();
        tx_last = (sent % 16) == 15;
      end
    end
    @(negedge clk);
    tx_valid = 1'b0;
  endtask

  // Aborts of random length at random points, with the receiver live and
  // stalling at random, and the framer leaving gap_percent idle cycles. stop_cycles stops the receiver at each abort for up
  // to that many cycles, and a negative value holds it stopped through the
  // whole abort and a few cycles past the clear.
  task automatic master_abort_run(input int aborts, input int stop_cycles, input int gap_percent);
    send_gap_percent   = gap_percent;
    sink_stall_percent = 40;
    fork
      master_send(aborts * 90);
      begin
        repeat (aborts) begin
          int length;
          repeat ($urandom_range(10, 120)) @(negedge clk);
          length = $urandom_range(1, 30);
          tx_abort = 1'b1;
          if (stop_cycles < 0) begin
            sink_stopped = 1'b1;
            repeat (length) @(negedge clk);
            tx_abort = 1'b0;
            repeat ($urandom_range(0, 6)) @(negedge clk);
            sink_stopped = 1'b0;
          end else begin
            fork
              begin
                sink_stopped = stop_cycles > 0;
                repeat ($urandom_range(0, stop_cycles)) @(negedge clk);
                sink_stopped = 1'b0;
              end
              repeat (length) @(negedge clk);
            join
            tx_abort = 1'b0;
          end
        end
      end
    join
    drain_master();
    if (master_expected.size() != 0) begin
      fail($sformatf("%0d egress words left after the aborts", master_expected.size()));
    end
    $display("  cuts so far: %0d idle, %0d on a last word, %0d one word short, %0d longer; %0d closing words",
             cuts_idle, cuts_last, cuts_one, cuts_many, closes_sent);
  endtask

  task automatic case_master_abort();
    master_abort_run(60, 0, 10);
    report("master_abort_live");
    master_abort_run(60, 0, 90);
    report("master_abort_sparse");
    master_abort_run(60, 40, 10);
    report("master_abort_stalled");
    master_abort_run(60, -1, 10);
    $display("  %0d held words taken after the clear", held_after_clear);
    report("master_abort_stopped");
    // Every abort point of the specification was reached
    if (cuts_idle == 0 || cuts_last == 0 || cuts_one == 0 || cuts_many == 0) begin
      fail("an abort point was never reached");
    end
    if (held_after_clear == 0) fail("no held word was taken after the clear");
    report("master_abort_points");
  endtask

  task automatic case_master_reset();
    send_gap_percent   = 10;
    sink_stall_percent = 60;
    fork
      master_send(1500);
      begin
        repeat (400) @(posedge clk);
        reset_for(2);
        repeat (400) @(posedge clk);
        reset_for(1);
      end
    join
    drain_master();
    report("master_reset");
  endtask

  // Random accesses: one request each, except a partial write, which gets none
  task automatic case_apb_random();
    int counts[string];
    counts["plain"] = 0;
    counts["slow"] = 0;
    counts["partial"] = 0;
    counts["error"] = 0;
    repeat (600) begin
      logic                          write;
      logic         [REG_ADDR_W-1:0] addr;
      logic         [    WORD_W-1:0] wdata;
      logic         [    KEEP_W-1:0] strb;
      logic         [    WORD_W-1:0] rdata;
      logic                          error;
      int                            waits;
      int                            requests_before;
      bit                            partial;
      bit                            slow;
      cpn_reg_req_t                  sent;
      cpn_reg_rsp_t                  want;

      write = 1'($urandom_range(1));
      case ($urandom_range(
          3
      ))
        0: addr = ADDR_SLOW | 12'($urandom_range(3));
        1: addr = ADDR_ERROR_BASE | 12'($urandom_range(255));
        default: addr = 12'($urandom_range(12'h7FF));
      endcase
      wdata = $urandom();
      strb = ($urandom_range(3) == 0) ? KEEP_W'($urandom()) : '1;
      partial = write && strb != '1;
      slow = !partial && addr[REG_ADDR_W-1:2] == ADDR_SLOW[REG_ADDR_W-1:2];
      sent = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
      want = answer(sent);
      requests_before = requests_seen;
      repeat ($urandom_range(2)) @(negedge clk);
      apb_access(write, addr, wdata, strb, rdata, error, waits);

      if (partial) begin
        counts["partial"]++;
        if (requests_seen != requests_before) fail("partial write reached the register file");
        if (!error) fail("partial write answered without PSLVERR");
        if (waits != 1) fail($sformatf("partial write took %0d wait states, expected 1", waits));
      end else begin
        if (slow) counts["slow"]++;
        else counts["plain"]++;
        if (want.error) counts["error"]++;
        if (requests_seen != requests_before + 1) begin
          fail($sformatf("access made %0d requests", requests_seen - requests_before));
        end
        if (error != want.error) fail($sformatf("PSLVERR %b, expected %b", error, want.error));
        if (!write && rdata != want.rdata)
          fail($sformatf("PRDATA %h, expected %h", rdata, want.rdata));
        if (waits != (slow ? 2 : 1)) begin
          fail($sformatf("access took %0d wait states, expected %0d", waits, slow ? 2 : 1));
        end
      end
    end
    $display("  %0d plain, %0d slow, %0d partial writes, %0d errors", counts["plain"],
             counts["slow"], counts["partial"], counts["error"]);
    report("apb_random");
  endtask

  // Reset at each point of an access, counted in falling edges from the setup
  // phase: the access ends once, after the release
  task automatic case_apb_reset_mid_access();
    int tried = 0;
    for (int point = 0; point < 4; point++) begin
      for (int slow = 0; slow < 2; slow++) begin
        logic         [REG_ADDR_W-1:0] addr;
        cpn_reg_req_t                  sent;
        int                            after;
        int                            edges;
        bit                            answered;
        int                            done_before;

        addr = (slow != 0) ? ADDR_SLOW : 12'h010;
        sent = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
        answered = 1'b0;
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = addr;
        pstrb = '1;
        done_before = apb_done;
        for (int step = 0; step < point; step++) begin
          @(negedge clk);
          answered = apb_done != done_before;
          if (answered) break;
          penable = 1'b1;
        end
        if (answered) begin
          // The access has ended; a reset here would fall between accesses
          psel = 1'b0;
          penable = 1'b0;
          continue;
        end
        tried++;
        set_reset(1'b0);
        @(negedge clk);
        penable = 1'b1;
        @(negedge clk);
        after = requests_seen;
        set_reset(1'b1);
        edges = 0;
        forever begin
          @(posedge clk);
          edges++;
          if (pready || edges > 20) break;
        end
        if (requests_seen != after + 1) begin
          fail($sformatf(
               "access across reset made %0d requests after the release", requests_seen - after));
        end
        if (prdata != answer(sent).rdata) fail("access across reset returned the wrong data");
        if (edges != ((slow != 0) ? 4 : 3)) begin
          fail($sformatf(
               "access across reset completed at edge %0d, expected %0d", edges, (slow != 0) ? 4 : 3
               ));
        end
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
      end
    end
    $display("  reset in %0d points of an access", tried);
    report("apb_reset_mid_access");
  endtask

  // An access whose setup phase is the first cycle after the release
  task automatic case_apb_first_cycle();
    logic [WORD_W-1:0] rdata;
    logic              error;
    int                waits;
    int                requests_before;
    @(negedge clk);
    set_reset(1'b0);
    repeat (3) @(negedge clk);
    requests_before = requests_seen;
    set_reset(1'b1);
    apb_access_now(1'b1, 12'h008, 32'h1234_5678, rdata, error, waits);
    if (requests_seen != requests_before + 1)
      fail("first access after reset not made exactly once");
    if (waits != 1) fail($sformatf("first access after reset took %0d wait states", waits));
    report("apb_first_cycle");
  endtask

  // Same as apb_access, but the setup phase starts in the current cycle
  task automatic apb_access_now(input logic write, input logic [REG_ADDR_W-1:0] addr,
                                input logic [WORD_W-1:0] wdata, output logic [WORD_W-1:0] rdata,
                                output logic error, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = '1;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready || waits > 50) break;
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL watchdog");
    $finish;
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    checks_on = 1'b1;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("Ingress adapter");
    case_slave_random();
    case_slave_line_rate();
    case_slave_reset();
    $display("Egress adapter");
    case_master_random();
    case_master_line_rate();
    case_master_abort();
    case_master_reset();
    $display("APB adapter");
    case_apb_random();
    case_apb_reset_mid_access();
    case_apb_first_cycle();

    $display("%0d failed", failures);
    $finish;
  end

endmodule
