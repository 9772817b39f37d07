// Packet path unit testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

module tb_pkt;
  import cpn_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function int unsigned tb_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );
  import "DPI-C" function void tb_rs_clear();
  import "DPI-C" function void tb_rs_push(input int symbol);
  import "DPI-C" function int tb_rs_encode(input int t);
  import "DPI-C" function int tb_rs_parity(input int index);

  function automatic cpn_cfg_t build_cfg();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
`ifdef FLIGHT
    cfg.build = BUILD_FLIGHT;
`endif
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = build_cfg();
  localparam bit FLIGHT = CFG.build == BUILD_FLIGHT;
  localparam int SINK_NET = 0;
  localparam int SINK_REPAIR = 1;
  localparam int SINK_MBIST = 2;
  localparam int WATCHDOG = 400000;

  // Faults a test can put into a packet
  typedef enum int {
    FAULT_NONE,
    FAULT_CRC,
    FAULT_RS_LAST,
    FAULT_RS_FIX
  } fault_e;

  // A packet the dispatcher must deliver
  class expected_pkt;
    int          sink;
    int          ptype;
    int          src;
    int          seq;
    int unsigned words [$];
  endclass

  // A response packet as seen or predicted at one destination
  class response;
    int          ptype;
    int unsigned words [$];
    int unsigned mask0      = 32'hFFFF_FFFF;
    int unsigned mask1      = 32'hFFFF_FFFF;
    int unsigned mask3      = 32'hFFFF_FFFF;
    // ACK, STATUS and ERROR REFUSED of the dispatcher keep acceptance order
    bit          ordered    = 1'b0;
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n_in;
  logic rst_n;

  logic [WORD_W-1:0] tp_in_data;
  logic tp_in_valid;
  logic tp_in_ready;
  logic [WORD_W-1:0] tp_out_data;
  logic tp_out_valid;
  logic tp_out_ready;
  logic tp_out_last;
  logic tp_in_last;
  logic tp_in_keep_ok;
  logic rx_valid, rx_ready, rx_last, rx_keep_ok;
  logic [WORD_W-1:0] rx_data;
  logic tx_valid, tx_ready, tx_last;
  logic [WORD_W-1:0] tx_data;

  logic mbx_valid, mbx_ready, mbx_last;
  logic [WORD_W-1:0] mbx_data;
  logic mbx_rsp_valid, mbx_rsp_ready, mbx_rsp_last, mbx_overflow;
  logic [WORD_W-1:0] mbx_rsp_data;
  logic port_abort;

  logic buf_write_valid, buf_commit, buf_rollback;
  logic [WORD_W-1:0] buf_write_data;
  cpn_pkt_desc_t buf_commit_desc;
  logic [11:0] buf_free_words;
  logic [11:0] buf_freed_words;
  logic [4:0] buf_free_descs;

  logic framer_evt_valid, framer_evt_ready;
  cpn_ack_evt_t framer_evt;
  logic refused;
  logic [SEQ_W-1:0] expected_port;
  logic [SEQ_W-1:0] expected_mailbox;
  logic [15:0] err_pulse;
  logic uncorrectable;

  logic pkt_valid, pkt_ready;
  cpn_pkt_beat_t pkt_beat;

  logic sink_valid[3];
  logic sink_ready[3];
  cpn_pkt_beat_t sink_beat[3];

  cpn_src_e net_owner;
  logic net_partial, net_any_active, net_drained;
  logic net_lbist_run;
  logic lbist_refuse;
  logic lbist_read_valid, lbist_read_ready;
  cpn_dest_e lbist_read_dest;
  logic [MAX_NODES-1:0] sticky_fail;
  logic sticky_clear;
  logic abort_pattern;
  logic [WORD_W-1:0] status_word;

  logic ctl_req_valid, ctl_req_ready;
  cpn_ctl_req_t ctl_req;

  logic resp_valid[3];
  logic resp_ready[3];
  cpn_resp_beat_t resp_beat[3];
  logic merged_valid, merged_ready;
  cpn_resp_beat_t merged_beat;
  logic resp_rs;
  logic [4:0] resp_t;

  cpn_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst_n_out(rst_n)
  );

  // The ground port goes through its adapter. The flight ingress is driven
  // straight into the framer, with TLAST and TKEEP from the testbench, and the
  // flight egress goes through the AXI4-Stream master.
  if (!FLIGHT) begin : g_ground_port
    cpn_port_ground u_port (
        .clk(clk),
        .rst_n(rst_n),
        .tp_in_data(tp_in_data),
        .tp_in_valid(tp_in_valid),
        .tp_in_ready(tp_in_ready),
        .tp_out_data(tp_out_data),
        .tp_out_valid(tp_out_valid),
        .tp_out_ready(tp_out_ready),
        .rx_valid(rx_valid),
        .rx_ready(rx_ready),
        .rx_data(rx_data),
        .rx_last(rx_last),
        .rx_keep_ok(rx_keep_ok),
        .tx_valid(tx_valid),
        .tx_ready(tx_ready),
        .tx_data(tx_data),
        .tx_last(tx_last),
        .tx_abort(port_abort)
    );
  end else begin : g_flight_port
    assign rx_valid = tp_in_valid;
    assign tp_in_ready = rx_ready;
    assign rx_data = tp_in_data;
    assign rx_last = tp_in_last;
    assign rx_keep_ok = tp_in_keep_ok;

    logic [KEEP_W-1:0] tp_out_keep;

    cpn_axis_master u_master (
        .clk(clk),
        .rst_n(rst_n),
        .tx_valid(tx_valid),
        .tx_ready(tx_ready),
        .tx_data(tx_data),
        .tx_last(tx_last),
        .tx_abort(port_abort),
        .m_axis_tdata(tp_out_data),
        .m_axis_tkeep(tp_out_keep),
        .m_axis_tlast(tp_out_last),
        .m_axis_tvalid(tp_out_valid),
        .m_axis_tready(tp_out_ready)
    );
  end

  if (!FLIGHT) begin : g_ground_last
    assign tp_out_last = 1'b0;
  end

  cpn_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(rx_valid),
      .port_ready(rx_ready),
      .port_data(rx_data),
      .port_last(rx_last),
      .port_keep_ok(rx_keep_ok),
      .port_abort(port_abort),
      .mbx_valid(mbx_valid),
      .mbx_ready(mbx_ready),
      .mbx_data(mbx_data),
      .mbx_last(mbx_last),
      .buf_write_valid(buf_write_valid),
      .buf_write_data(buf_write_data),
      .buf_commit(buf_commit),
      .buf_rollback(buf_rollback),
      .buf_commit_desc(buf_commit_desc),
      .buf_freed_words(buf_freed_words),
      .buf_free_descs(buf_free_descs),
      .evt_valid(framer_evt_valid),
      .evt_ready(framer_evt_ready),
      .evt(framer_evt),
      .refused(refused),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .err_pulse(err_pulse),
      .uncorrectable(uncorrectable)
  );

  cpn_pkt_buf u_pkt_buf (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(buf_write_valid),
      .write_data(buf_write_data),
      .commit(buf_commit),
      .rollback(buf_rollback),
      .commit_desc(buf_commit_desc),
      .free_words(buf_free_words),
      .freed_words(buf_freed_words),
      .free_descs(buf_free_descs),
      .out_valid(pkt_valid),
      .out_ready(pkt_ready),
      .out_beat(pkt_beat)
  );

  cpn_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pkt_valid),
      .in_ready(pkt_ready),
      .in_beat(pkt_beat),
      .net_valid(sink_valid[SINK_NET]),
      .net_ready(sink_ready[SINK_NET]),
      .net_beat(sink_beat[SINK_NET]),
      .repair_valid(sink_valid[SINK_REPAIR]),
      .repair_ready(sink_ready[SINK_REPAIR]),
      .repair_beat(sink_beat[SINK_REPAIR]),
      .mbist_valid(sink_valid[SINK_MBIST]),
      .mbist_ready(sink_ready[SINK_MBIST]),
      .mbist_beat(sink_beat[SINK_MBIST]),
      .net_owner(net_owner),
      .abort_pattern(abort_pattern),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .sticky_fail(sticky_fail),
      .sticky_clear(sticky_clear),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest(lbist_read_dest),
      .status_word(status_word),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .req_valid(ctl_req_valid),
      .req_ready(ctl_req_ready),
      .req(ctl_req),
      .refused(refused)
  );

  cpn_ctl_resp u_ctl_resp (
      .clk(clk),
      .rst_n(rst_n),
      .framer_valid(framer_evt_valid),
      .framer_ready(framer_evt_ready),
      .framer_evt(framer_evt),
      .dispatch_valid(ctl_req_valid),
      .dispatch_ready(ctl_req_ready),
      .dispatch_req(ctl_req),
      .writer_valid(1'b0),
      .writer_ready(),
      .writer_evt('0),
      .mbist_valid(1'b0),
      .mbist_ready(),
      .mbist_evt('0),
      .out_valid(resp_valid[0]),
      .out_ready(resp_ready[0]),
      .out_beat(resp_beat[0])
  );

  cpn_resp_arb #(
      .SOURCES(3)
  ) u_resp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(resp_valid),
      .in_ready(resp_ready),
      .in_beat(resp_beat),
      .out_valid(merged_valid),
      .out_ready(merged_ready),
      .out_beat(merged_beat)
  );

  cpn_resp_framer #(
      .CFG(CFG)
  ) u_resp_framer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merged_valid),
      .in_ready(merged_ready),
      .in_beat(merged_beat),
      .resp_rs(resp_rs),
      .resp_t(resp_t),
      .port_valid(tx_valid),
      .port_ready(tx_ready),
      .port_data(tx_data),
      .port_last(tx_last),
      .mbx_valid(mbx_rsp_valid),
      .mbx_ready(mbx_rsp_ready),
      .mbx_data(mbx_rsp_data),
      .mbx_last(mbx_rsp_last),
      .mbx_overflow(mbx_overflow)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  // Port words with TLAST in bit 32 and a bad TKEEP in bit 33
  logic [33:0] port_q[$];
  logic port_last_seen;
  int unsigned mbx_q[$];
  bit mbx_last_q[$];
  string only = "";
  string prefix = "";
  int port_gap_pct = 0;
  bit allow_rs_off = 0;
  int sink_stall_pct = 0;
  int egress_stall_pct = 0;
  bit sink_block[3] = '{0, 0, 0};

  expected_pkt exp_disp[2][$];
  response exp_resp[2][$];
  int model_seq[2];
  int resp_seq_seen[2];
  int errors = 0;
  int case_errors = 0;
  int cycle = 0;

  // Counters of observed events
  int port_words_taken = 0;
  int net_beats_taken = 0;
  int uncorrectable_pulses = 0;
  int sticky_clear_pulses = 0;
  int abort_pattern_pulses = 0;
  int port_stall_cycles = 0;
  int last_net_cycle = 0;
  int first_port_cycle = -1;
  int last_port_cycle = 0;

  // Beats of the packet each sink is taking
  int unsigned sink_words[3][$];
  cpn_pkt_desc_t sink_desc[3];

  // Response log source (FAIL_LOG) driven by the testbench
  cpn_resp_beat_t log_q[$];

  // Logic BIST state of the model. A run is in progress from an LBIST the
  // root accepts until a case ends it.
  bit model_run = 1'b0;
  int model_refusals = 0;
  int model_clears = 0;
  int unsigned custom_payload[$];
  logic [MAX_NODES-1:0] lbist_active_map;
  // Result reads still to come, counted per source because the two sources
  // are served in either order
  int expected_reads[2];

  function automatic void fail(string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
    case_errors++;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Test port ingress
  always @(posedge clk) begin
    if (tp_in_valid && tp_in_ready) begin
      port_words_taken++;
      if (first_port_cycle < 0) first_port_cycle = cycle;
      last_port_cycle = cycle;
    end
    if (tp_in_valid && !tp_in_ready && rst_n) port_stall_cycles++;
    if (!rst_n_in) begin
      tp_in_valid <= 1'b0;
    end else if (!(tp_in_valid && !tp_in_ready)) begin
      if (port_q.size() != 0 && $urandom_range(99) >= port_gap_pct) begin
        tp_in_valid <= 1'b1;
        {tp_in_keep_ok, tp_in_last, tp_in_data} <= port_q.pop_front() ^ 34'h2_0000_0000;
      end else begin
        tp_in_valid <= 1'b0;
      end
    end
  end

  // Mailbox offers whole packets
  always @(posedge clk) begin
    if (!rst_n_in) begin
      mbx_valid <= 1'b0;
    end else if (!(mbx_valid && !mbx_ready)) begin
      if (mbx_q.size() != 0) begin
        mbx_valid <= 1'b1;
        mbx_data  <= mbx_q.pop_front();
        mbx_last  <= mbx_last_q.pop_front();
      end else begin
        mbx_valid <= 1'b0;
      end
    end
  end

  // FAIL_LOG source
  always @(posedge clk) begin
    if (!rst_n_in) begin
      resp_valid[1] <= 1'b0;
    end else if (!(resp_valid[1] && !resp_ready[1])) begin
      if (log_q.size() != 0) begin
        resp_valid[1] <= 1'b1;
        resp_beat[1]  <= log_q.pop_front();
      end else begin
        resp_valid[1] <= 1'b0;
      end
    end
  end

  assign resp_valid[2] = 1'b0;
  assign resp_beat[2]  = '0;

  // Unit sinks with random backpressure
  for (genvar sink = 0; sink < 3; sink++) begin : g_sink
    always @(posedge clk) begin
      if (!rst_n) begin
        sink_ready[sink] <= 1'b0;
        sink_words[sink].delete();
      end else begin
        if (sink_valid[sink] && sink_ready[sink]) check_beat(sink, sink_beat[sink]);
        sink_ready[sink] <= !sink_block[sink] && $urandom_range(99) >= sink_stall_pct;
      end
    end
  end

  // Egress readiness; a case can stop the receiver
  bit egress_stopped = 1'b0;
  always @(posedge clk) begin
    tp_out_ready <= !egress_stopped && $urandom_range(99) >= egress_stall_pct;
  end
  assign mbx_rsp_ready = 1'b1;

  // Event counters
  always @(posedge clk) begin
    if (rst_n && uncorrectable) uncorrectable_pulses++;
    if (rst_n && sticky_clear) sticky_clear_pulses++;
    if (rst_n && abort_pattern) begin
      abort_pattern_pulses++;
      if (sink_valid[SINK_NET]) fail("pattern abort together with a network beat");
    end
    if (rst_n && mbx_overflow) fail("mailbox overflow flagged");
  end

  // ---------------------------------------------------------------------------
  // Network stand-in for logic BIST
  // ---------------------------------------------------------------------------

  // LBIST_RESULT of a result read: no entry, sent-again flag
  localparam int unsigned LBIST_RESULT_AGAIN = 32'h0001_0000;

  bit lbist_in_packet = 1'b0;
  int lbist_words = 0;
  int lbist_length = 0;
  logic [63:0] lbist_map;
  bit lbist_seed_zero;
  bit run_end_request = 1'b0;
  int run_starts = 0;
  int read_stall_pct = 0;
  bit read_block = 1'b0;
  int reads_seen = 0;
  bit read_valid_seen = 1'b0;
  int last_read_cycle = 0;
  int last_clear_cycle = 0;

  // Judge the records as the root does, from the words before the last one
  function automatic bit root_refuses();
    logic [63:0] in_range;
    in_range = (64'd1 << CFG.num_nodes) - 64'd1;
    return lbist_map == 0 || (lbist_map & ~(lbist_active_map & in_range)) != 0 ||
        lbist_seed_zero || lbist_length != 3 + 3 * $countones(lbist_map);
  endfunction

  // Take LBIST beats, answer while the last beat is on offer and give noise
  // in every other cycle, and hold the run from an accepted packet until a
  // case ends it
  always @(posedge clk) begin
    if (!rst_n) begin
      net_lbist_run <= 1'b0;
      lbist_refuse <= 1'b0;
      lbist_in_packet = 1'b0;
      run_end_request = 1'b0;
    end else begin
      if (sink_valid[SINK_NET] && sink_ready[SINK_NET] &&
          sink_beat[SINK_NET].desc.ptype == PKT_LBIST) begin
        if (sink_beat[SINK_NET].sop) begin
          lbist_in_packet = 1'b1;
          lbist_words = 0;
          lbist_length = int'(sink_beat[SINK_NET].desc.length);
          lbist_map = '0;
          lbist_seed_zero = 1'b0;
        end
        if (lbist_words == 1) lbist_map[31:0] = sink_beat[SINK_NET].data;
        if (lbist_words == 2) lbist_map[63:32] = sink_beat[SINK_NET].data;
        if (lbist_words >= 3 && (lbist_words - 3) % 3 == 0 && sink_beat[SINK_NET].data == 0)
          lbist_seed_zero = 1'b1;
        lbist_words++;
        if (sink_beat[SINK_NET].eop) begin
          lbist_in_packet = 1'b0;
          if (!lbist_refuse) begin
            net_lbist_run <= 1'b1;
            run_starts++;
          end
        end
      end
      if (lbist_in_packet && lbist_words == lbist_length - 1) lbist_refuse <= root_refuses();
      else lbist_refuse <= 1'($urandom_range(1));
      if (run_end_request) begin
        net_lbist_run   <= 1'b0;
        run_end_request = 1'b0;
      end
    end
  end

  // Take result reads with random backpressure and answer each with an
  // LBIST_RESULT, as the merger does
  always @(posedge clk) begin
    if (!rst_n) begin
      lbist_read_ready <= 1'b0;
    end else begin
      if (lbist_read_valid) read_valid_seen = 1'b1;
      if (sticky_clear) last_clear_cycle = cycle;
      if (lbist_read_valid && lbist_read_ready) begin
        cpn_resp_beat_t beat;
        reads_seen++;
        last_read_cycle = cycle;
        if (net_lbist_run) fail("result read during a logic BIST run");
        if (expected_reads[lbist_read_dest] == 0) begin
          fail($sformatf("unexpected result read to destination %0d", lbist_read_dest));
        end else begin
          expected_reads[lbist_read_dest]--;
        end
        beat.desc.ptype = PKT_LBIST_RESULT;
        beat.desc.dest = lbist_read_dest;
        beat.desc.length = LEN_W'(1);
        beat.sop = 1'b1;
        beat.eop = 1'b1;
        beat.data = LBIST_RESULT_AGAIN;
        log_q.push_back(beat);
      end
      lbist_read_ready <= !read_block && $urandom_range(99) >= read_stall_pct;
    end
  end

  // A result read on offer stays on offer, to the same destination, until taken
  logic read_stalled = 1'b0;
  cpn_dest_e read_stalled_dest;
  always @(posedge clk) begin
    if (rst_n && read_stalled && !(lbist_read_valid && lbist_read_dest == read_stalled_dest))
      fail("result read dropped or changed while stalled");
    read_stalled <= rst_n && lbist_read_valid && !lbist_read_ready;
    read_stalled_dest <= lbist_read_dest;
  end

  // Decoder input must hold a stalled word unchanged
  logic dec_stalled = 1'b0;
  logic [WORD_W-1:0] dec_stalled_data;
  always @(posedge clk) begin
    if (rst_n && dec_stalled && !(u_framer.dec_in_valid && u_framer.feed_data == dec_stalled_data))
      fail("decoder input dropped or changed while the decoder stalled");
    dec_stalled <= rst_n && u_framer.dec_in_valid && !u_framer.dec_in_ready;
    dec_stalled_data <= u_framer.feed_data;
  end

  // ---------------------------------------------------------------------------
  // Dispatch checker
  // ---------------------------------------------------------------------------

  task automatic check_beat(input int sink, input cpn_pkt_beat_t beat);
    expected_pkt expect_pkt;
    if (sink == SINK_NET) begin
      net_beats_taken++;
      last_net_cycle = cycle;
    end
    if (beat.sop) begin
      sink_words[sink].delete();
      sink_desc[sink] = beat.desc;
    end else if (beat.desc != sink_desc[sink]) begin
      fail($sformatf("sink %0d: descriptor changed inside a packet", sink));
    end
    if (!beat.empty) sink_words[sink].push_back(beat.data);
    if (!beat.eop) return;
    if (exp_disp[beat.desc.src].size() == 0) begin
      fail($sformatf(
           "sink %0d: unexpected packet type %0h seq %0d", sink, beat.desc.ptype, beat.desc.seq));
      return;
    end
    expect_pkt = exp_disp[beat.desc.src].pop_front();
    if (expect_pkt.sink != sink || expect_pkt.ptype != int'(beat.desc.ptype) ||
        expect_pkt.src != int'(beat.desc.src) || expect_pkt.seq != int'(beat.desc.seq)) begin
      fail($sformatf(
           "sink %0d: got type %0h src %0d seq %0d, expected sink %0d type %0h src %0d seq %0d",
           sink,
           beat.desc.ptype,
           beat.desc.src,
           beat.desc.seq,
           expect_pkt.sink,
           expect_pkt.ptype,
           expect_pkt.src,
           expect_pkt.seq
           ));
      return;
    end
    if (int'(beat.desc.length) != expect_pkt.words.size() ||
        sink_words[sink].size() != expect_pkt.words.size()) begin
      fail($sformatf(
           "sink %0d seq %0d: %0d words, expected %0d",
           sink,
           beat.desc.seq,
           sink_words[sink].size(),
           expect_pkt.words.size()
           ));
      return;
    end
    foreach (expect_pkt.words[i]) begin
      if (sink_words[sink][i] != expect_pkt.words[i]) begin
        fail($sformatf(
             "sink %0d seq %0d: word %0d is %08h, expected %08h",
             sink,
             beat.desc.seq,
             i,
             sink_words[sink][i],
             expect_pkt.words[i]
             ));
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Egress parser, one per destination
  // ---------------------------------------------------------------------------

  int unsigned egress_words[2][$];

  // Port responses under abort. Only FAIL_LOG packets go to the port then, so
  // they leave in order and the receiver can place every packet it gets.
  bit port_cut_mode = 1'b0;
  int cuts_header = 0;
  int cuts_middle = 0;
  int cuts_short_one = 0;
  int cuts_whole = 0;
  // A response can be discarded by an abort during the packet before it or
  // since that packet was placed
  bit abort_since_place = 1'b0;
  bit abort_at_last_place = 1'b0;

  always @(posedge clk) if (port_abort) abort_since_place = 1'b1;

  localparam int unsigned CLOSE_WORD = 32'hFFFF_FFFF;

  // Port words of a predicted response, with the current coding
  function automatic void response_words(output int unsigned words[$], input response r,
                                         input int seq);
    bit rs;
    int t;
    rs = resp_rs || FLIGHT;
    t = rs ? int'(resp_t) : 1;
    build_packet(words, r.ptype, r.words.size(), seq, 0, rs, t, FAULT_NONE, r.words);
  endfunction

  // Check one received packet against the specification's port abort: whole,
  // or a prefix closed as the specification says
  function automatic bit cut_matches(input int unsigned got[$], input int unsigned full[$],
                                     input bit rs);
    int common;
    int rest;
    common = 0;
    while (common < got.size() && common < full.size() && got[common] == full[common]) common++;
    if (common == 0 || common == full.size()) return 0;
    rest = got.size() - common;
    if (FLIGHT) begin
      // One closing word, or two when only the last word is missing
      if (rest != ((common == full.size() - 1) ? 2 : 1)) return 0;
      for (int i = common; i < got.size(); i++) if (got[i] != CLOSE_WORD) return 0;
      return 1;
    end
    // Ground: filled to the header's length with all ones, and with RS off and
    // the header whole the CRC place holds the complement of the CRC seen
    if (got.size() != full.size()) return 0;
    for (int i = common; i < got.size() - 1; i++) if (got[i] != CLOSE_WORD) return 0;
    if (!rs && common >= 2) begin
      int unsigned crc;
      crc = 0;
      for (int i = 0; i < got.size() - 1; i++) crc = tb_crc32_word(crc, got[i]);
      return got[got.size()-1] == ~crc;
    end
    return got[got.size()-1] == CLOSE_WORD;
  endfunction

  // Place a received port packet among the predicted responses. Responses
  // the abort discarded are skipped, which their sequence numbers show.
  task automatic port_place(input int unsigned got[$]);
    bit rs;
    rs = resp_rs || FLIGHT;
    foreach (exp_resp[0][index]) begin
      int unsigned full[$];
      bit whole;
      bit cut;
      response_words(full, exp_resp[0][index], resp_seq_seen[0] + index);
      whole = got == full;
      cut = !whole && cut_matches(got, full, rs);
      if (whole || cut) begin
        if (cut) begin
          int common;
          common = 0;
          while (got[common] == full[common]) common++;
          if (common == 1) cuts_header++;
          else if (common == full.size() - 1) cuts_short_one++;
          else cuts_middle++;
        end else if (index != 0) begin
          cuts_whole++;
        end
        if (index != 0 && !abort_since_place && !abort_at_last_place) begin
          fail("port response lost without an abort");
        end
        abort_at_last_place = abort_since_place || port_abort;
        abort_since_place = port_abort;
        for (int skip = 0; skip <= index; skip++) void'(exp_resp[0].pop_front());
        resp_seq_seen[0] += index + 1;
        return;
      end
    end
    fail($sformatf("port packet of %0d words matches no response, whole or cut", got.size()));
  endtask

  // Frame port packets as a receiver does: by TLAST on the flight port, by
  // the header's length on the ground port
  task automatic port_receive();
    int total;
    cpn_hdr_t hdr;
    if (FLIGHT) begin
      if (!tp_out_last) return;
    end else begin
      if (egress_words[0].size() < 2) return;
      hdr = {egress_words[0][0], egress_words[0][1]};
      total = total_words(int'(hdr.length), hdr.rs, int'(hdr.t_minus1) + 1);
      // A cut in the header leaves the length of word 0 to frame by
      if (!cpn_hdr_ok(hdr)) begin
        hdr = {egress_words[0][0], 32'h0};
        total = total_words(int'(hdr.length), hdr.rs, int'(hdr.t_minus1) + 1);
      end
      if (egress_words[0].size() < total) return;
    end
    port_place(egress_words[0]);
    egress_words[0].delete();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_words[0].delete();
      egress_words[1].delete();
    end else begin
      if (tp_out_valid && tp_out_ready) begin
        egress_words[0].push_back(tp_out_data);
        if (port_cut_mode) begin
          port_receive();
        end else begin
          parse_egress(0);
          if (FLIGHT && tp_out_last != (egress_words[0].size() == 0)) begin
            fail("TLAST misplaced on egress");
          end
        end
      end
      if (mbx_rsp_valid && mbx_rsp_ready) begin
        egress_words[1].push_back(mbx_rsp_data);
        parse_egress(1);
        if (mbx_rsp_last != (egress_words[1].size() == 0)) fail("mailbox last marker misplaced");
      end
    end
  end

  function automatic int data_words_of(int t);
    return (255 - 2 * t) / 4;
  endfunction

  function automatic int parity_words_of(int t);
    return (2 * t + 3) / 4;
  endfunction

  // Port words a response of this header takes
  function automatic int total_words(int length, bit rs, int t);
    int body;
    int codewords;
    body = length + 1;
    if (!rs) return 2 + body;
    codewords = (body + data_words_of(t) - 1) / data_words_of(t);
    return 2 + body + codewords * parity_words_of(t);
  endfunction

  task automatic parse_egress(input int dest);
    cpn_hdr_t hdr;
    int total;
    int t;
    int position;
    int unsigned body[$];
    int unsigned crc;
    response got;
    if (egress_words[dest].size() < 2) return;
    hdr = {egress_words[dest][0], egress_words[dest][1]};
    if (!cpn_hdr_ok(hdr)) begin
      fail($sformatf("egress %0d: bad response header %016h", dest, hdr));
      egress_words[dest].delete();
      return;
    end
    t = int'(hdr.t_minus1) + 1;
    total = total_words(int'(hdr.length), hdr.rs, t);
    if (egress_words[dest].size() < total) return;

    // Strip and check the parity of every codeword
    position = 2;
    while (position < total) begin
      int data_count;
      int remaining;
      remaining = int'(hdr.length) + 1 - body.size();
      data_count = hdr.rs ? ((remaining < data_words_of(t)) ? remaining : data_words_of(t)) :
          remaining;
      if (hdr.rs) tb_rs_clear();
      for (int i = 0; i < data_count; i++) begin
        int unsigned word;
        word = egress_words[dest][position+i];
        body.push_back(word);
        if (hdr.rs) for (int b = 0; b < 4; b++) tb_rs_push(int'((word >> (8 * b)) & 8'hFF));
      end
      position += data_count;
      if (hdr.rs) begin
        int parity_count;
        parity_count = tb_rs_encode(t);
        for (int p = 0; p < parity_words_of(t) * 4; p++) begin
          int unsigned symbol;
          symbol = (egress_words[dest][position+p/4] >> (8 * (p % 4))) & 8'hFF;
          if (symbol != ((p < parity_count) ? tb_rs_parity(p) : 0)) begin
            fail($sformatf("egress %0d: parity symbol %0d wrong", dest, p));
          end
        end
        position += parity_words_of(t);
      end
    end

    // Check the CRC-32 with zlib
    crc = 0;
    crc = tb_crc32_word(crc, egress_words[dest][0]);
    crc = tb_crc32_word(crc, egress_words[dest][1]);
    for (int i = 0; i < int'(hdr.length); i++) crc = tb_crc32_word(crc, body[i]);
    if (crc != body[hdr.length]) fail($sformatf("egress %0d: CRC-32 mismatch", dest));
    if (int'(hdr.seq) != resp_seq_seen[dest]) begin
      fail($sformatf(
           "egress %0d: response sequence %0d, expected %0d", dest, hdr.seq, resp_seq_seen[dest]));
    end
    resp_seq_seen[dest] = int'(hdr.seq) + 1;
    if (hdr.rs != (resp_rs || FLIGHT) || (hdr.rs && t != int'(resp_t))) begin
      fail("response coding differs from CTRL");
    end

    got = new;
    got.ptype = int'(hdr.ptype);
    for (int i = 0; i < int'(hdr.length); i++) got.words.push_back(body[i]);
    for (int i = 0; i < total; i++) void'(egress_words[dest].pop_front());
    match_response(dest, got);
  endtask

  // Find the response among those predicted; order between classes is free
  task automatic match_response(input int dest, input response got);
    int first_ordered;
    first_ordered = -1;
    foreach (exp_resp[dest][i]) begin
      if (first_ordered < 0 && exp_resp[dest][i].ordered) first_ordered = i;
    end
    foreach (exp_resp[dest][i]) begin
      response candidate;
      bit same;
      candidate = exp_resp[dest][i];
      same = candidate.ptype == got.ptype && candidate.words.size() == got.words.size();
      if (same) begin
        foreach (got.words[w]) begin
          int unsigned mask;
          mask = (w == 0) ? candidate.mask0 : (w == 1) ? candidate.mask1 :
              (w == 3) ? candidate.mask3 : 32'hFFFF_FFFF;
          if (((got.words[w] ^ candidate.words[w]) & mask) != 0) same = 0;
        end
      end
      if (same) begin
        if (candidate.ordered && first_ordered != i) begin
          fail($sformatf(
               "egress %0d: response type %0h words %p overtook an earlier ACK, STATUS or refusal",
               dest,
               got.ptype,
               got.words
               ));
        end
        exp_resp[dest].delete(i);
        return;
      end
    end
    fail($sformatf("egress %0d: unexpected response type %0h words %p", dest, got.ptype, got.words
         ));
  endtask

  // ---------------------------------------------------------------------------
  // Packet builder and model
  // ---------------------------------------------------------------------------

  function automatic int unsigned header_word0(int ptype, bit rs, int t, bit ack_req, int length);
    cpn_hdr_t hdr;
    hdr = '0;
    hdr.sync = SYNC_BYTE;
    hdr.ptype = cpn_pkt_type_e'(ptype);
    hdr.rs = rs;
    hdr.t_minus1 = rs ? 4'(t - 1) : 4'd0;
    hdr.ack_req = ack_req;
    hdr.length = LEN_W'(length);
    return hdr[63:32];
  endfunction

  function automatic void make_header(output int unsigned word0, output int unsigned word1,
                                      input int ptype, input bit rs, input int t, input bit ack_req,
                                      input int length, input int seq);
    cpn_hdr_t hdr;
    hdr = '0;
    hdr.sync = SYNC_BYTE;
    hdr.ptype = cpn_pkt_type_e'(ptype);
    hdr.rs = rs;
    hdr.t_minus1 = rs ? 4'(t - 1) : 4'd0;
    hdr.ack_req = ack_req;
    hdr.length = LEN_W'(length);
    hdr.seq = SEQ_W'(seq);
    hdr.crc8 = cpn_crc8(hdr[63:8]);
    word0 = hdr[63:32];
    word1 = hdr[31:0];
  endfunction

  // Build the port words of one packet
  function automatic void build_packet(output int unsigned words[$], input int ptype,
                                       input int length, input int seq, input bit ack_req,
                                       input bit rs, input int t, input fault_e fault,
                                       input int unsigned payload[$]);
    // Build out of line, because an inlined copy lands in every call of send
    /* verilator no_inline_task */
    int unsigned word0, word1, crc;
    int unsigned body[$];
    make_header(word0, word1, ptype, rs, t, ack_req, length, seq);
    words.delete();
    words.push_back(word0);
    words.push_back(word1);
    crc = tb_crc32_word(0, word0);
    crc = tb_crc32_word(crc, word1);
    for (int i = 0; i < length; i++) begin
      body.push_back(payload[i]);
      crc = tb_crc32_word(crc, payload[i]);
    end
    if (fault == FAULT_CRC) crc ^= 32'h0000_0100;
    body.push_back(crc);
    if (!rs) begin
      foreach (body[i]) words.push_back(body[i]);
      return;
    end

    // Cut the body into codewords and add parity
    for (int start = 0; start < body.size(); start += data_words_of(t)) begin
      int count;
      int unsigned codeword[$];
      int parity_count;
      bit last_codeword;
      count = body.size() - start;
      if (count > data_words_of(t)) count = data_words_of(t);
      last_codeword = start + count >= body.size();
      tb_rs_clear();
      for (int i = 0; i < count; i++) begin
        codeword.push_back(body[start+i]);
        for (int b = 0; b < 4; b++) tb_rs_push(int'((body[start+i] >> (8 * b)) & 8'hFF));
      end
      parity_count = tb_rs_encode(t);
      for (int p = 0; p < parity_words_of(t); p++) begin
        int unsigned word;
        word = 0;
        for (int b = 0; b < 4; b++) begin
          if (4 * p + b < parity_count) word |= int'(tb_rs_parity(4 * p + b)) << (8 * b);
        end
        codeword.push_back(word);
      end

      // Corrupt symbols: t of them is still correctable, t + 3 is not
      if ((fault == FAULT_RS_LAST && last_codeword) || fault == FAULT_RS_FIX) begin
        int errors_wanted;
        errors_wanted = (fault == FAULT_RS_FIX) ? t : t + 3;
        for (int e = 0; e < errors_wanted; e++) begin
          int symbol;
          symbol = (e * 7 + 3) % (4 * count + 2 * t);
          codeword[symbol/4] ^= (32'h5A + e) << (8 * (symbol % 4));
        end
      end
      foreach (codeword[i]) words.push_back(codeword[i]);
    end
  endfunction

  function automatic response make_error(int src, int ptype, int seq, int cause, int expected,
                                         int hunt, bit busy = 0);
    /* verilator no_inline_task */
    response r;
    r = new;
    r.ptype = int'(PKT_ERROR);
    r.words.push_back({expected[15:0], seq[15:0]});
    r.words.push_back({hunt[15:0], 6'd0, busy, src[0], ptype[3:0], cause[3:0]});
    r.mask0 = 32'hFFFF_FFFF;
    r.mask1 = 32'hFFFF_FFFF;
    return r;
  endfunction

  function automatic response make_ack(int src, int ptype, int seq);
    response r;
    r = new;
    r.ptype = int'(PKT_ACK);
    r.words.push_back({11'd0, src[0], ptype[3:0], seq[15:0]});
    r.words.push_back(0);
    r.mask0 = 32'hFFFF_FFFF;
    r.mask1 = 32'hFFFF_FFFF;
    r.ordered = 1'b1;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Logic BIST rules of the model
  // ---------------------------------------------------------------------------

  // What the dispatcher judges at the first beat: N not zero, and a length
  // of at least two records that is a multiple of three
  function automatic bit lbist_first_beat_ok(input int unsigned payload[$]);
    if (payload.size() < 6 || payload.size() % 3 != 0) return 0;
    return (payload[0] & 32'h0000_FFFF) != 0;
  endfunction

  // What the root judges: the map, every seed and the exact length
  function automatic bit lbist_records_ok(input int unsigned payload[$]);
    logic [63:0] map;
    int hosts;
    map = {payload[2], payload[1]};
    if (map == 0) return 0;
    for (int node = 0; node < MAX_NODES; node++) begin
      if (map[node] && (node >= CFG.num_nodes || !lbist_active_map[node])) return 0;
    end
    hosts = $countones(map);
    if (payload.size() != 3 + 3 * hosts) return 0;
    for (int j = 0; j < hosts; j++) if (payload[3+3*j] == 0) return 0;
    return 1;
  endfunction

  task automatic push_refusal(input int src, input int ptype, input int seq, input bit busy);
    response r;
    r = make_error(src, ptype, seq, int'(CAUSE_REFUSED), 0, 0, busy);
    r.mask0 = 32'h0000_FFFF;
    r.ordered = 1'b1;
    exp_resp[src].push_back(r);
    model_refusals++;
  endtask

  // A result read goes to the network with the CONTROL's source, which then
  // gets the stand-in merger's LBIST_RESULT
  task automatic expect_result_read(input int src);
    response r;
    expected_reads[src]++;
    r = new;
    r.ptype = int'(PKT_LBIST_RESULT);
    r.words.push_back(LBIST_RESULT_AGAIN);
    exp_resp[src].push_back(r);
  endtask

  // Build an LBIST payload for the hosts of a map
  function automatic void lbist_payload(output int unsigned payload[$], input int patterns,
                                        input logic [63:0] map);
    /* verilator no_inline_task */
    payload.delete();
    payload.push_back(patterns);
    payload.push_back(map[31:0]);
    payload.push_back(map[63:32]);
    for (int node = 0; node < MAX_NODES; node++) begin
      if (map[node]) begin
        payload.push_back($urandom() | 32'h1);
        payload.push_back($urandom());
        payload.push_back($urandom());
      end
    end
  endfunction

  task automatic send_lbist(input int src, input int unsigned payload[$], input bit ack_req = 1);
    custom_payload = payload;
    send(src, int'(PKT_LBIST), payload.size(), model_seq[src], ack_req);
  endtask

  // Predict what happens to a packet and queue its words at its source
  task automatic send(input int src, input int ptype, input int length, input int seq,
                      input bit ack_req = 0, input bit rs = 0, input int t = 1,
                      input fault_e fault = FAULT_NONE, input int unsigned control_word = 0);
    int unsigned payload[$];
    int unsigned words[$];
    int cause;
    int limit;
    bit refuse;
    if (FLIGHT && !rs && !allow_rs_off) begin
      rs = 1;
      t  = 8;
    end
    for (int i = 0; i < length; i++) begin
      if (i < custom_payload.size()) payload.push_back(custom_payload[i]);
      else payload.push_back(ptype == int'(PKT_CONTROL) ? control_word : $urandom());
    end
    custom_payload.delete();
    build_packet(words, ptype, length, seq, ack_req, rs, t, fault, payload);

    // Verdict in the order of the specification
    limit = 1024;
    if (src == 1) begin
      limit = 0;
      for (int candidate = 0; candidate <= 256; candidate++) begin
        if (total_words(candidate, rs, t) <= 256) limit = candidate;
      end
    end
    cause = 0;
    if (length > limit || (ptype == int'(PKT_REPAIR) && length % 3 != 0))
      cause = int'(CAUSE_LENGTH);
    else if (!cpn_type_is_ingress(4'(ptype))) cause = int'(CAUSE_TYPE);
    else if (FLIGHT && !rs) cause = int'(CAUSE_RS_OFF);
    else if (fault == FAULT_RS_LAST) cause = int'(CAUSE_RS);
    else if (fault == FAULT_CRC) cause = int'(CAUSE_CRC);
    else if (seq != model_seq[src]) cause = int'(CAUSE_SEQ);

    if (cause != 0) begin
      exp_resp[src].push_back(make_error(src, ptype, seq, cause, model_seq[src], 0));
    end else begin
      model_seq[src] = (model_seq[src] + 1) % 65536;
      refuse = 0;
      if (ptype == int'(PKT_STREAM) || ptype == int'(PKT_CONFIG) || ptype == int'(PKT_LBIST)) begin
        refuse = src != int'(net_owner) || model_run ||
            (ptype != int'(PKT_STREAM) && net_partial) ||
            (ptype == int'(PKT_STREAM) && !net_any_active) ||
            (ptype == int'(PKT_LBIST) && !lbist_first_beat_ok(payload));
      end
      if (refuse) begin
        push_refusal(src, ptype, seq, model_run);
      end else if (ptype == int'(PKT_CONTROL)) begin
        bit status_bit;
        bit clear_bit;
        bit read_bit;
        status_bit = length != 0 && control_word[0];
        clear_bit = length != 0 && control_word[1];
        read_bit = length != 0 && control_word[2];
        if (status_bit) begin
          response r;
          r = new;
          r.ptype = int'(PKT_STATUS);
          r.words.push_back(sticky_fail[31:0]);
          r.words.push_back(sticky_fail[63:32]);
          r.words.push_back(status_word);
          r.words.push_back({16'(model_seq[1]), 16'(model_seq[0])});
          // Packets accepted behind the CONTROL can advance these numbers
          r.mask3 = 32'h0;
          r.mask0 = 32'hFFFF_FFFF;
          r.mask1 = 32'hFFFF_FFFF;
          r.ordered = 1'b1;
          exp_resp[src].push_back(r);
        end
        if (model_run && (clear_bit || read_bit)) begin
          // Neither clears nor reads during a run
          push_refusal(src, ptype, seq, 1'b1);
        end else begin
          if (clear_bit) model_clears++;
          if (read_bit) expect_result_read(src);
          if (ack_req) exp_resp[src].push_back(make_ack(src, ptype, seq));
        end
      end else begin
        expected_pkt e;
        e = new;
        e.sink = (ptype == int'(PKT_REPAIR)) ? SINK_REPAIR :
            (ptype == int'(PKT_MBIST)) ? SINK_MBIST : SINK_NET;
        e.ptype = ptype;
        e.src = src;
        e.seq = seq;
        e.words = payload;
        exp_disp[src].push_back(e);
        if (ptype == int'(PKT_LBIST) && !lbist_records_ok(payload)) begin
          push_refusal(src, ptype, seq, 1'b0);
        end else begin
          if (ack_req && e.sink == SINK_NET) exp_resp[src].push_back(make_ack(src, ptype, seq));
          if (ptype == int'(PKT_LBIST)) model_run = 1'b1;
        end
      end
    end

    if (src == 0) begin
      foreach (words[i]) port_q.push_back({1'b0, i == words.size() - 1, words[i]});
    end else begin
      foreach (words[i]) begin
        mbx_q.push_back(words[i]);
        mbx_last_q.push_back(i == words.size() - 1);
      end
    end
  endtask

  // Queue a FAIL_LOG response from the network side
  task automatic send_log(input int dest, input int length);
    response r;
    r = new;
    r.ptype = int'(PKT_FAIL_LOG);
    r.mask0 = 32'hFFFF_FFFF;
    r.mask1 = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      cpn_resp_beat_t beat;
      beat.desc.ptype = PKT_FAIL_LOG;
      beat.desc.dest = cpn_dest_e'(dest);
      beat.desc.length = LEN_W'(length);
      beat.sop = i == 0;
      beat.eop = i == length - 1;
      beat.data = $urandom();
      r.words.push_back(beat.data);
      log_q.push_back(beat);
    end
    exp_resp[dest].push_back(r);
  endtask

  // ---------------------------------------------------------------------------
  // Case control
  // ---------------------------------------------------------------------------

  function automatic bit all_done();
    return port_q.size() == 0 && mbx_q.size() == 0 && log_q.size() == 0 &&
        expected_reads[0] == 0 && expected_reads[1] == 0 &&
        exp_disp[0].size() == 0 && exp_disp[1].size() == 0 && exp_resp[0].size() == 0 && exp_resp[1].size() == 0;
  endfunction

  task automatic start_case(input string name);
    case_errors = 0;
    $display("Case %s: running", name);
  endtask

  // Wait for every prediction to come true, then for a quiet spell
  task automatic end_case(input string name);
    int waited;
    waited = 0;
    while (!all_done() && waited < WATCHDOG) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) begin
      fail($sformatf(
           "timed out with %0d port words, %0d packets and %0d+%0d responses pending",
           port_q.size(),
           exp_disp[0].size() + exp_disp[1].size(),
           exp_resp[0].size(),
           exp_resp[1].size()
           ));
      foreach (exp_resp[0][i])
      $display("  pending port response type %0h %p", exp_resp[0][i].ptype, exp_resp[0][i].words);
      foreach (exp_resp[1][i])
      $display(
          "  pending mailbox response type %0h %p", exp_resp[1][i].ptype, exp_resp[1][i].words
      );
    end
    repeat (300) @(posedge clk);
    if (expected_port != 16'(model_seq[0]) || expected_mailbox != 16'(model_seq[1])) begin
      fail($sformatf(
           "expected numbers %0d/%0d, model %0d/%0d",
           expected_port,
           expected_mailbox,
           model_seq[0],
           model_seq[1]
           ));
    end
    if (sticky_clear_pulses != model_clears) begin
      fail($sformatf("%0d sticky clears, the model %0d", sticky_clear_pulses, model_clears));
      model_clears = sticky_clear_pulses;
    end
    if (case_errors == 0) $display("PASS %s%s", prefix, name);
    else $display("FAIL %s%s", prefix, name);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n_in = 1'b0;
    port_q.delete();
    mbx_q.delete();
    mbx_last_q.delete();
    log_q.delete();
    exp_disp[0].delete();
    exp_disp[1].delete();
    exp_resp[0].delete();
    exp_resp[1].delete();
    model_seq[0] = 0;
    model_seq[1] = 0;
    model_run = 1'b0;
    expected_reads = '{0, 0};
    custom_payload.delete();
    resp_seq_seen[0] = 0;
    resp_seq_seen[1] = 0;
    repeat (cycles) @(posedge clk);
    #0.5 rst_n_in = 1'b1;
  endtask

  task automatic set_defaults();
    net_owner = SRC_PORT;
    net_partial = 1'b0;
    net_any_active = 1'b1;
    net_drained = 1'b1;
    port_abort = 1'b0;
    allow_rs_off = 0;
    port_gap_pct = 0;
    sink_stall_pct = 0;
    egress_stall_pct = 0;
    egress_stopped = 1'b0;
    sink_block = '{0, 0, 0};
    lbist_active_map = '1;
    read_stall_pct = 0;
    read_block = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic case_reset_first_cycle();
    int low_cycles;
    start_case("reset_first_cycle");
    rst_n_in = 1'b0;
    repeat (4) @(posedge clk);
    if (tp_in_ready || tp_out_valid) fail("port active in reset");
    send(0, int'(PKT_STREAM), 4, 0, 1);
    send(1, int'(PKT_REPAIR), 3, 0, 0);

    // Release and find the first edge at which the port takes a word
    #0.5 rst_n_in = 1'b1;
    low_cycles = 0;
    while (!(tp_in_ready && tp_in_valid)) begin
      @(posedge clk);
      low_cycles++;
      if (low_cycles > 10) break;
    end
    $display("  first ingress transfer at edge %0d after release", low_cycles);
    if (low_cycles != 4) fail($sformatf("first transfer at edge %0d, specified 4", low_cycles));
    end_case("reset_first_cycle");
  endtask

  task automatic case_back_to_back();
    int seq;
    int mbx_seq;
    start_case("back_to_back_backpressure");
    sink_stall_pct = 30;
    egress_stall_pct = 30;
    port_gap_pct = 20;
    seq = model_seq[0];
    mbx_seq = model_seq[1];
    for (int i = 0; i < 60; i++) begin
      int kind;
      int length;
      kind   = $urandom_range(3);
      length = (kind == 2) ? 3 * $urandom_range(0, 20) : $urandom_range(0, 80);
      case (kind)
        0: send(0, int'(PKT_STREAM), length, seq++, $urandom_range(1));
        1: send(0, int'(PKT_CONFIG), length, seq++, $urandom_range(1));
        2: send(0, int'(PKT_REPAIR), length, seq++, 0);
        default: send(0, int'(PKT_MBIST), length, seq++, 0);
      endcase
      if (i % 6 == 0) send(1, int'(PKT_REPAIR), 6, mbx_seq++, 0);
      if (i % 7 == 3) send(0, int'(PKT_LBIST), $urandom_range(0, 30), seq++, 1);
      if (i % 10 == 0) send_log(i % 20 == 0 ? 0 : 1, $urandom_range(1, 40));
    end
    end_case("back_to_back_backpressure");
  endtask

  task automatic case_hunt();
    int unsigned garbage;
    start_case("bad_header_hunt");
    garbage = 7;
    for (int i = 0; i < garbage; i++) port_q.push_back({2'b00, 32'h1234_0000 + i});
    exp_resp[0].push_back(make_error(0, 0, 0, int'(CAUSE_HEADER), model_seq[0], garbage));
    send(0, int'(PKT_STREAM), 10, model_seq[0], 1);
    // A single stray word between packets
    port_q.push_back({2'b00, 32'hC500_0000});
    exp_resp[0].push_back(make_error(0, 0, 0, int'(CAUSE_HEADER), model_seq[0], 1));
    send(0, int'(PKT_CONFIG), 5, model_seq[0], 1);
    end_case("bad_header_hunt");
  endtask

  task automatic case_seq_resend();
    int base;
    start_case("wrong_seq_resend");
    sink_stall_pct = 20;
    base = model_seq[0];
    send(0, int'(PKT_STREAM), 20, base, 0);
    send(0, int'(PKT_STREAM), 20, base + 1, 0);
    send(0, int'(PKT_STREAM), 20, base + 3, 0);
    send(0, int'(PKT_STREAM), 20, base + 4, 0);
    send(0, int'(PKT_STREAM), 20, base + 2, 1);
    send(0, int'(PKT_STREAM), 20, base + 3, 1);
    send(0, int'(PKT_STREAM), 20, base + 4, 1);
    end_case("wrong_seq_resend");
  endtask

  task automatic case_crc_fail();
    int pulses;
    start_case("crc_failure");
    pulses = uncorrectable_pulses;
    send(0, int'(PKT_REPAIR), 9, model_seq[0], 0, 0, 1, FAULT_CRC);
    send(0, int'(PKT_REPAIR), 9, model_seq[0], 0);
    send(1, int'(PKT_MBIST), 4, model_seq[1], 0, 0, 1, FAULT_CRC);
    send(1, int'(PKT_MBIST), 4, model_seq[1], 0);
    end_case("crc_failure");
    if (uncorrectable_pulses - pulses != 2) begin
      fail($sformatf("%0d uncorrectable pulses, expected 2", uncorrectable_pulses - pulses));
      $display("FAIL %scrc_failure_interrupt", prefix);
    end else begin
      $display("PASS %scrc_failure_interrupt", prefix);
    end
  endtask

  task automatic case_lengths();
    int pulses;
    start_case("lengths_0_1024_1025");
    sink_stall_pct = 10;
    send(0, int'(PKT_STREAM), 0, model_seq[0], 1);
    send(0, int'(PKT_STREAM), 1024, model_seq[0], 1);
    send(0, int'(PKT_STREAM), 1025, model_seq[0], 1);
    send(0, int'(PKT_REPAIR), 4, model_seq[0], 0);
    send(0, int'(PKT_CONFIG), 1, model_seq[0], 1);
    send(1, int'(PKT_REPAIR), 252, model_seq[1], 0);
    send(1, int'(PKT_STREAM), 254, model_seq[1], 0);
    send(1, int'(PKT_REPAIR), 3, model_seq[1], 0);
    end_case("lengths_0_1024_1025");
  endtask

  task automatic case_type();
    start_case("unknown_type");
    send(0, 7, 5, model_seq[0], 1);
    send(0, int'(PKT_ACK), 2, model_seq[0], 1);
    send(0, int'(PKT_LBIST_RESULT), 3, model_seq[0], 1);
    send(0, int'(PKT_MBIST), 2, model_seq[0], 0);
    end_case("unknown_type");
  endtask

  task automatic case_buffer_full();
    int stalls;
    start_case("buffer_full");
    sink_block[SINK_NET] = 1;
    stalls = port_stall_cycles;
    for (int i = 0; i < 4; i++) send(0, int'(PKT_STREAM), 1024, model_seq[0], 0);
    repeat (5000) @(posedge clk);
    if (port_stall_cycles - stalls < 1000) fail("port was not held while the buffer was full");
    if (buf_free_words > 12'd1024) fail("buffer did not fill");
    sink_block[SINK_NET] = 0;
    end_case("buffer_full");
  endtask

  task automatic case_reset_mid_traffic();
    start_case("reset_mid_traffic");
    sink_stall_pct = 20;
    for (int i = 0; i < 10; i++) send(0, int'(PKT_STREAM), 200, model_seq[0], 1);
    send(1, int'(PKT_REPAIR), 30, model_seq[1], 0);
    repeat (700) @(posedge clk);
    reset_dut(3);
    sink_stall_pct = 0;
    send(0, int'(PKT_STREAM), 8, 0, 1);
    send(1, int'(PKT_MBIST), 8, 0, 1);
    end_case("reset_mid_traffic");
  endtask

  task automatic case_refusal();
    start_case("refusal_by_owner");
    net_owner = SRC_MAILBOX;
    send(0, int'(PKT_STREAM), 10, model_seq[0], 1);
    send(0, int'(PKT_CONFIG), 4, model_seq[0], 1);
    send(0, int'(PKT_REPAIR), 3, model_seq[0], 0);
    send(1, int'(PKT_STREAM), 10, model_seq[1], 1);
    end_case("refusal_by_owner");
    net_owner = SRC_PORT;

    start_case("refusal_partial_and_inactive");
    net_partial = 1'b1;
    send(0, int'(PKT_CONFIG), 4, model_seq[0], 1);
    send(0, int'(PKT_STREAM), 4, model_seq[0], 1);
    end_case("refusal_partial_and_inactive_1");
    net_partial = 1'b0;
    net_any_active = 1'b0;
    send(0, int'(PKT_STREAM), 4, model_seq[0], 1);
    send(0, int'(PKT_CONFIG), 4, model_seq[0], 1);
    end_case("refusal_partial_and_inactive");
    net_any_active = 1'b1;
  endtask

  task automatic case_control_drained();
    int clears;
    start_case("control_waits_for_drained");
    net_drained = 1'b0;
    sticky_fail = 64'h8000_0000_0000_0005;
    status_word = 32'hABCD_0123;
    clears = sticky_clear_pulses;
    send(0, int'(PKT_STREAM), 16, model_seq[0], 0);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h3);
    send(0, int'(PKT_REPAIR), 3, model_seq[0], 0);
    repeat (400) @(posedge clk);
    if (exp_resp[0].size() != 2) fail("CONTROL answered before the network drained");
    if (sticky_clear_pulses != clears) fail("sticky clear before the network drained");
    if (exp_disp[0].size() != 1) fail("packet behind CONTROL did not wait");
    net_drained = 1'b1;
    end_case("control_waits_for_drained");
    if (sticky_clear_pulses - clears != 1) fail("sticky clear not pulsed once");
  endtask

  task automatic case_abort();
    int unsigned words[$];
    int unsigned payload[$];
    int seq;
    start_case("port_abort");
    seq = model_seq[0];
    for (int i = 0; i < 40; i++) payload.push_back($urandom());
    build_packet(words, int'(PKT_STREAM), 40, seq, 0, FLIGHT, 8, FAULT_NONE, payload);
    for (int i = 0; i < 20; i++) port_q.push_back({2'b00, words[i]});
    repeat (100) @(posedge clk);
    #0.5 port_abort = 1'b1;
    repeat (5) @(posedge clk);
    send(1, int'(PKT_REPAIR), 3, model_seq[1], 0);
    for (int i = 0; i < 10; i++) port_q.push_back({2'b00, $urandom()});
    repeat (200) @(posedge clk);
    if (port_q.size() != 0) fail("port words not drained while aborted");
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_ABORTED), seq, 0));
    #0.5 port_abort = 1'b0;
    repeat (20) @(posedge clk);
    send(0, int'(PKT_STREAM), 40, seq, 1);
    end_case("port_abort");
  endtask

  // Abort a port packet whose first codeword waits at the stalled decoder
  task automatic case_abort_stalled_decoder();
    int unsigned words[$];
    int unsigned payload[$];
    int seq;
    int waited;
    start_case("port_abort_stalled_decoder");

    // Fill the decoder with short codewords at t = 16, without acknowledgements,
    // because the abort discards responses to the port
    for (int i = 0; i < 5; i++) send(0, int'(PKT_STREAM), 1, model_seq[0], 0, 1, 16);

    // Send a packet at t = 11 that stops in its first codeword
    seq = model_seq[0];
    for (int i = 0; i < 40; i++) payload.push_back($urandom());
    build_packet(words, int'(PKT_STREAM), 40, seq, 0, 1, 11, FAULT_NONE, payload);
    for (int i = 0; i < 4; i++) port_q.push_back({2'b00, words[i]});

    // Wait for its first body word to stall at the decoder
    waited = 0;
    while (!(port_q.size() <= 1 && u_framer.dec_in_valid && !u_framer.dec_in_ready) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) fail("the cut packet never stalled at the decoder");

    // Abort while the decoder still holds the word off
    #0.5 port_abort = 1'b1;
    repeat (200) @(posedge clk);
    if (port_q.size() != 0) fail("port words not drained while aborted");
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_ABORTED), seq, 0));
    #0.5 port_abort = 1'b0;
    repeat (20) @(posedge clk);
    send(0, int'(PKT_STREAM), 40, seq, 1, 1, 11);
    end_case("port_abort_stalled_decoder");
  endtask

  // Cut one port response with the given word held: stop the receiver with
  // that word on offer, then set ABORT, so each cut point is reached at every
  // seed
  task automatic directed_cut(input int held, input int length);
    int quiet;
    int waited;
    int saved_pct;
    saved_pct = egress_stall_pct;

    // Let earlier responses leave
    quiet  = 0;
    waited = 0;
    while (quiet < 100 && waited < WATCHDOG) begin
      @(posedge clk);
      waited++;
      quiet = (log_q.size() == 0 && !tp_out_valid && egress_words[0].size() == 0) ? quiet + 1 : 0;
    end
    if (quiet < 100) fail("the port never went quiet before a directed cut");

    // Stop the receiver, then take one word at a time up to the held word
    #0.5 egress_stopped = 1'b1;
    egress_stall_pct = 0;
    send_log(0, length);
    waited = 0;
    while (!(tp_out_valid && egress_words[0].size() == held) && waited < WATCHDOG) begin
      @(posedge clk);
      waited++;
      #0.5;
      if (tp_out_valid && egress_words[0].size() < held) begin
        egress_stopped = 1'b0;
        @(posedge clk);
        #0.5 egress_stopped = 1'b1;
      end
    end
    if (waited >= WATCHDOG) fail($sformatf("word %0d of the directed cut never came on offer", held));

    // Abort with the held word on offer, then let the receiver go on
    port_abort = 1'b1;
    repeat ($urandom_range(1, 12)) @(posedge clk);
    #0.5 port_abort = 1'b0;
    repeat ($urandom_range(0, 6)) @(posedge clk);
    #0.5 egress_stopped = 1'b0;
    egress_stall_pct = saved_pct;
  endtask

  // Aborts while FAIL_LOG responses leave on the port, with mailbox responses
  // between them. The receiver stalls at random, and for one abort in three
  // it stops from the abort until a few cycles after the clear.
  task automatic case_abort_egress(input bit rs, input int t);
    int lengths[$];
    int total;
    string name;
    name = (rs || FLIGHT) ? "port_abort_egress_rs" : "port_abort_egress_crc";
    start_case(name);
    resp_rs = rs;
    resp_t = 5'(t);
    egress_stall_pct = 40;
    port_cut_mode = 1'b1;
    abort_since_place = 1'b0;
    abort_at_last_place = 1'b0;
    for (int round = 0; round < 3; round++) begin
      for (int length = 1; length <= 40; length++) lengths.push_back(length);
    end
    lengths.shuffle();
    fork
      foreach (lengths[index]) begin
        send_log(0, lengths[index]);
        if (index % 4 == 0) send_log(1, lengths[index]);
      end
      repeat (150) begin
        bit stop;
        repeat ($urandom_range(5, 80)) @(posedge clk);
        stop = $urandom_range(2) == 0;
        #0.5 port_abort = 1'b1;
        egress_stopped = stop;
        repeat ($urandom_range(1, 40)) @(posedge clk);
        #0.5 port_abort = 1'b0;
        repeat ($urandom_range(0, 8)) @(posedge clk);
        egress_stopped = 1'b0;
      end
    join

    // Cut in the header, in the middle and one word short
    total = total_words(12, rs || FLIGHT, (rs || FLIGHT) ? t : 1);
    directed_cut(0, 12);
    directed_cut(total / 2, 12);
    directed_cut(total - 2, 12);

    // A last response after every abort shows which ones were discarded
    send_log(0, 61);
    end_case(name);
    $display("  cut in the header %0d, in the middle %0d, one word short %0d; %0d responses after a gap",
             cuts_header, cuts_middle, cuts_short_one, cuts_whole);
    port_cut_mode = 1'b0;
    resp_rs = 1'b0;
    resp_t = 5'd1;
  endtask

  task automatic case_mailbox_limits();
    start_case("mailbox_length_limit");
    net_owner = SRC_MAILBOX;
    send(1, int'(PKT_STREAM), 253, model_seq[1], 1);
    send(1, int'(PKT_STREAM), 254, model_seq[1], 1);
    send(1, int'(PKT_STREAM), 200, model_seq[1], 1, 1, 16);
    send(1, int'(PKT_STREAM), 220, model_seq[1], 1, 1, 16);
    end_case("mailbox_length_limit");
    net_owner = SRC_PORT;
  endtask

  task automatic case_rs();
    int seq;
    start_case("rs_clean_and_corrected");
    sink_stall_pct = 10;
    send(0, int'(PKT_STREAM), 300, model_seq[0], 1, 1, 16);
    send(0, int'(PKT_STREAM), 100, model_seq[0], 1, 1, 3, FAULT_RS_FIX);
    send(0, int'(PKT_REPAIR), 60, model_seq[0], 0, 1, 16, FAULT_RS_FIX);
    send(0, int'(PKT_STREAM), 0, model_seq[0], 1, 1, 1);
    end_case("rs_clean_and_corrected");

    start_case("rs_uncorrectable_then_next");
    seq = model_seq[0];
    send(0, int'(PKT_STREAM), 120, seq, 1, 1, 16, FAULT_RS_LAST);
    send(0, int'(PKT_STREAM), 30, seq + 1, 1, 1, 16);
    send(0, int'(PKT_STREAM), 120, seq, 1, 1, 16);
    send(0, int'(PKT_STREAM), 30, seq + 1, 1, 1, 16);
    end_case("rs_uncorrectable_then_next");

    start_case("rs_on_then_off");
    port_gap_pct   = 15;
    sink_stall_pct = 15;
    for (int i = 0; i < 6; i++) begin
      send(0, int'(PKT_STREAM), 150, model_seq[0], 1, 1, 16);
      send(0, int'(PKT_STREAM), 40, model_seq[0], 1, 0);
      send(0, int'(PKT_STREAM), 3, model_seq[0], 1, 0);
      send(0, int'(PKT_STREAM), 70, model_seq[0], 1, 1, 5);
    end
    end_case("rs_on_then_off");
  endtask

  task automatic case_resp_rs();
    start_case("response_rs");
    resp_rs = 1'b1;
    resp_t = 5'd5;
    egress_stall_pct = 20;
    send(0, int'(PKT_STREAM), 10, model_seq[0], 1);
    send(0, int'(PKT_STREAM), 10, model_seq[0] + 5, 1);
    send_log(0, 200);
    send_log(1, 60);
    end_case("response_rs");
    resp_rs = 1'b0;
    resp_t  = 5'd1;
  endtask

  // Flight port: TLAST and TKEEP rules and discard to TLAST
  task automatic port_raw(input int unsigned words[$], input int bad_keep = -1);
    foreach (words[i]) port_q.push_back({i == bad_keep, i == words.size() - 1, words[i]});
  endtask

  task automatic case_flight_framing();
    int unsigned words[$];
    int unsigned payload[$];
    int seq;
    start_case("flight_tlast_tkeep");
    seq = model_seq[0];
    for (int i = 0; i < 40; i++) payload.push_back($urandom());

    // TLAST early
    build_packet(words, int'(PKT_STREAM), 30, seq, 0, 1, 8, FAULT_NONE, payload);
    words = words[0:10];
    port_raw(words);
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_FRAMING), seq, 0));

    // TLAST late
    build_packet(words, int'(PKT_STREAM), 30, seq, 0, 1, 8, FAULT_NONE, payload);
    words.push_back(32'h1111_2222);
    port_raw(words);
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_FRAMING), seq, 0));

    // TKEEP not all ones on one body word
    build_packet(words, int'(PKT_STREAM), 30, seq, 0, 1, 8, FAULT_NONE, payload);
    port_raw(words, 7);
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_FRAMING), seq, 0));

    // RS off is dropped and discarded to TLAST
    allow_rs_off = 1;
    send(0, int'(PKT_STREAM), 12, seq, 1, 0);
    allow_rs_off = 0;

    // A bad header discards to TLAST and is reported with the next packet
    words.delete();
    for (int i = 0; i < 3; i++) words.push_back(32'h0BAD_0000 + i);
    port_raw(words);
    exp_resp[0].push_back(make_error(0, 0, 0, int'(CAUSE_HEADER), seq, 3));
    send(0, int'(PKT_STREAM), 30, seq, 1, 1, 8);
    end_case("flight_tlast_tkeep");
  endtask

  // A new network owner ends a pattern the old owner left partly sent
  task automatic case_owner_change();
    int pulses;
    start_case("owner_change_aborts_pattern");
    pulses = abort_pattern_pulses;
    net_partial = 1'b1;
    send(0, int'(PKT_STREAM), 30, model_seq[0], 1);
    repeat (200) @(posedge clk);
    net_owner = SRC_MAILBOX;
    repeat (20) @(posedge clk);
    if (abort_pattern_pulses - pulses != 1)
      fail("no single abort when the owner changed mid-pattern");
    send(1, int'(PKT_STREAM), 12, model_seq[1], 1);
    repeat (200) @(posedge clk);
    net_partial = 1'b0;
    net_owner   = SRC_PORT;
    repeat (20) @(posedge clk);
    if (abort_pattern_pulses - pulses != 1) fail("abort without a partly sent pattern");
    send(0, int'(PKT_CONFIG), 2, model_seq[0], 1);
    end_case("owner_change_aborts_pattern");
  endtask

  // Push raw words as one mailbox packet
  task automatic mailbox_raw(input int unsigned words[$]);
    foreach (words[i]) begin
      mbx_q.push_back(words[i]);
      mbx_last_q.push_back(i == words.size() - 1);
    end
  endtask

  task automatic case_mailbox_framing();
    int unsigned words[$];
    int unsigned payload[$];
    int seq;
    start_case("mailbox_framing");
    seq = model_seq[1];
    for (int i = 0; i < 10; i++) payload.push_back($urandom());

    // Marker early: header says 10 words, only 6 arrive
    build_packet(words, int'(PKT_REPAIR), 9, seq, 0, FLIGHT, 8, FAULT_NONE, payload);
    words = words[0:7];
    mailbox_raw(words);
    exp_resp[1].push_back(make_error(1, int'(PKT_REPAIR), seq, int'(CAUSE_FRAMING), seq, 0));

    // Marker late: three extra words after the CRC
    build_packet(words, int'(PKT_REPAIR), 9, seq, 0, FLIGHT, 8, FAULT_NONE, payload);
    words.push_back(1);
    words.push_back(2);
    words.push_back(3);
    mailbox_raw(words);
    exp_resp[1].push_back(make_error(1, int'(PKT_REPAIR), seq, int'(CAUSE_FRAMING), seq, 0));

    // Marker on the second header word
    build_packet(words, int'(PKT_REPAIR), 3, seq, 0, 1, 4, FAULT_NONE, payload);
    words = words[0:1];
    mailbox_raw(words);
    exp_resp[1].push_back(make_error(1, int'(PKT_REPAIR), seq, int'(CAUSE_FRAMING), seq, 0));

    // A bad header discards the whole packet and is reported with the next one
    words.delete();
    for (int i = 0; i < 5; i++) words.push_back(32'h0BAD_0000 + i);
    mailbox_raw(words);
    words.delete();
    words.push_back(32'h0BAD_1111);
    mailbox_raw(words);
    exp_resp[1].push_back(make_error(1, 0, 0, int'(CAUSE_HEADER), seq, 6));
    send(1, int'(PKT_REPAIR), 9, seq, 1);
    send(1, int'(PKT_CONTROL), 0, model_seq[1], 1);
    end_case("mailbox_framing");
  endtask

  // Short packets of mixed t keep the decoder, the verdict queue and the
  // body queue at their limits
  task automatic case_rs_small_mix();
    start_case("rs_small_packets_mixed_t");
    sink_stall_pct = 5;
    port_gap_pct   = 10;
    for (int i = 0; i < 150; i++) begin
      int length;
      bit rs;
      length = ($urandom_range(9) == 0) ? $urandom_range(60, 130) : $urandom_range(0, 6);
      rs = $urandom_range(3) != 0;
      send(0, int'(PKT_STREAM), length, model_seq[0], $urandom_range(1), rs, $urandom_range(1, 16),
           ($urandom_range(19) == 0 && rs) ? FAULT_RS_FIX : FAULT_NONE);
      if (i % 5 == 0)
        send(1, int'(PKT_MBIST), $urandom_range(0, 4), model_seq[1], 0, 1, $urandom_range(1, 16));
    end
    end_case("rs_small_packets_mixed_t");
  endtask

  // Line rate with 4 KiB packets
  task automatic measure_stream(input string name, input bit rs, input int t, input int target);
    int start_words;
    int start_beats;
    int efficiency;
    start_case(name);
    repeat (50) @(posedge clk);
    start_beats = net_beats_taken;
    first_port_cycle = -1;
    for (int i = 0; i < 8; i++) send(0, int'(PKT_STREAM), 1024, model_seq[0], 0, rs, t);
    end_case(name);
    // Payload reaching the network per port cycle; a slow path shows up as
    // port stalls that stretch the window
    efficiency = (net_beats_taken - start_beats) * 1000 / (last_port_cycle - first_port_cycle + 1);
    $display(
        "Stream efficiency %s: %0d.%0d%% of port cycles (target %0d%%), %0d beats in %0d cycles",
        name, efficiency / 10, efficiency % 10, target, net_beats_taken - start_beats,
        last_port_cycle - first_port_cycle + 1);
    if (efficiency < target * 10) $display("FAIL %s%s_target", prefix, name);
    else $display("PASS %s%s_target", prefix, name);
  endtask


  // ---------------------------------------------------------------------------
  // Header runs ended by an abort, and MBIST packets of the wrong length
  // ---------------------------------------------------------------------------

  localparam int unsigned MBIST_LOAD = 32'h0008_0000;

  int err_header_pulses = 0;
  int err_refused_pulses = 0;

  // Count the error-counter pulses of the two causes
  always @(posedge clk) begin
    if (rst_n && err_pulse[CAUSE_HEADER]) err_header_pulses++;
    if (rst_n && err_pulse[CAUSE_REFUSED]) err_refused_pulses++;
  end

  // Let the port take its queued words, then set and clear the abort
  task automatic drain_then_abort();
    while (port_q.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    port_abort = 1'b1;
    repeat (40) @(posedge clk);
    port_abort = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // Wait until every prediction has come true, so that counts can be checked
  task automatic wait_all_done();
    int waited;
    waited = 0;
    while (!all_done() && waited < WATCHDOG) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  // A hunt (ground) or a discard without TLAST (flight) ended by the abort,
  // and in the flight build also a discard that reached TLAST before it. The
  // next port packet gets no ERROR HEADER, and each run is counted once.
  task automatic case_abort_header_run();
    int pulses;
    int runs;
    start_case("abort_header_run");
    pulses = err_header_pulses;
    runs   = 1;
    for (int i = 0; i < 6; i++) port_q.push_back({2'b00, 32'h1234_5678});
    drain_then_abort();
    if (FLIGHT) begin
      for (int i = 0; i < 3; i++) port_q.push_back({1'b0, i == 2, 32'h0BAD_0000 + 32'(i)});
      drain_then_abort();
      runs++;
    end
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1);
    wait_all_done();
    if (err_header_pulses - pulses != runs) begin
      fail($sformatf("%0d header failures counted, expected %0d", err_header_pulses - pulses, runs
           ));
    end
    end_case("abort_header_run");
  endtask

  // Fill the ERROR event queue of the verdict stage. An aborted port packet
  // defers its ABORTED report while failing mailbox packets arrive faster than
  // their RS-coded ERROR responses leave. A mailbox packet found by hunting is
  // then admitted at the last free entries, and fails its CRC, so its two
  // events and the ABORTED report fill the queue.
  bit evt_queue_full_seen = 1'b0;
  always @(posedge clk) if (rst_n && !u_framer.u_verdict.evt_fifo_ready) evt_queue_full_seen = 1'b1;

  task automatic case_event_queue_full();
    int unsigned words[$];
    int unsigned payload[$];
    int seq;
    int waited;
    int since_pop;
    bit released;
    start_case("event_queue_full");
    resp_rs = 1'b1;
    resp_t = 5'd16;
    port_cut_mode = 1'b1;
    abort_since_place = 1'b0;
    abort_at_last_place = 1'b0;
    evt_queue_full_seen = 1'b0;

    // Stop a port packet after its header
    seq = model_seq[0];
    payload.push_back($urandom());
    build_packet(words, int'(PKT_STREAM), 1, seq, 0, FLIGHT, 8, FAULT_NONE, payload);
    for (int i = 0; i < 2; i++) port_q.push_back({2'b00, words[i]});
    while (port_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);

    // Queue failing mailbox packets, with a discarded word ahead of some. The
    // flight build drops them at the header (RS_OFF), which keeps them short.
    allow_rs_off = FLIGHT;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < ((round == 0) ? 10 : 3); i++)
        send(1, int'(PKT_STREAM), 1, model_seq[1], 0, 0, 1, FAULT_CRC);
      mbx_q.push_back(32'hC0DE_0000 + 32'(round));
      mbx_last_q.push_back(1'b1);
      exp_resp[1].push_back(make_error(1, 0, 0, int'(CAUSE_HEADER), model_seq[1], 1));
      send(1, int'(PKT_STREAM), 1, model_seq[1], 0, 0, 1, FAULT_CRC);
    end

    // Abort the port packet, and clear the abort once a hunted packet has
    // taken the last free entries
    #0.5 port_abort = 1'b1;
    released = 1'b0;
    waited = 0;
    since_pop = 0;
    while (!released && waited < 2000) begin
      @(posedge clk);
      waited++;
      since_pop = (u_framer.u_verdict.evt_valid && u_framer.u_verdict.evt_ready) ? 0 : since_pop + 1;
      // Clear it just after a response has taken an event, so that the
      // next one leaves only after the last three events are queued
      if (u_framer.u_verdict.hunt_evt && u_framer.u_verdict.abort_pending &&
          int'(u_framer.u_verdict.evt_count) + int'(u_framer.u_verdict.evt_reserved) == 7 &&
          since_pop <= 4) begin
        released = 1'b1;
      end
    end
    if (!released) fail("no hunted packet was admitted at the last free entries");
    #0.5 port_abort = 1'b0;
    exp_resp[0].push_back(make_error(0, int'(PKT_STREAM), seq, int'(CAUSE_ABORTED), seq, 0));
    repeat (40) @(posedge clk);
    if (!evt_queue_full_seen) fail("the ERROR event queue never filled");
    end_case("event_queue_full");
    allow_rs_off = 1'b0;
    port_cut_mode = 1'b0;
    resp_rs = 1'b0;
    resp_t = 5'd1;
  endtask

  // Take the body queue of the verdict stage to its bound. A packet whose
  // codewords the solver holds lets short packets found by hunting queue up
  // in the decoder behind it, and a packet with RS off then streams past the
  // decoder while the verdict spends the header cycles of those behind it.
  // The first mix took the queue past its depth before headers were held
  // back for it, and the second takes it to its bound. A t of 0 sends a
  // packet with RS off, and a dropped packet has a type the port refuses.
  localparam int BODY_MIX = 17;
  localparam int BODY_MIX_T[BODY_MIX] = '{6, 1, 1, 1, 1, 1, 1, 1, 0, 16, 1, 1, 0, 1, 1, 1, 0};
  localparam int BODY_MIX_LENGTH[BODY_MIX] = '{13, 7, 12, 12, 3, 8, 8, 0, 16, 0, 16, 9, 0, 11, 5, 1, 14};
  localparam int BODY_MIX_HUNT[BODY_MIX] = '{0, 1, 1, 1, 0, 1, 1, 1, 1, 0, 1, 2, 0, 3, 3, 3, 1};
  localparam bit BODY_MIX_DROP[BODY_MIX] = '{12: 1'b1, default: 1'b0};

  int body_peak = 0;
  always @(posedge clk) begin
    if (rst_n && int'(u_framer.u_verdict.body_count) > body_peak)
      body_peak = int'(u_framer.u_verdict.body_count);
  end

  task automatic case_body_queue_bound();
    start_case("body_queue_bound");
    allow_rs_off = 1;
    body_peak = 0;
    for (int i = 0; i < BODY_MIX; i++) begin
      // Put stray words ahead of the header
      for (int j = 0; j < BODY_MIX_HUNT[i]; j++) port_q.push_back({2'b00, 32'h1234_0000 + 32'(j)});
      if (BODY_MIX_HUNT[i] != 0) begin
        exp_resp[0].push_back(make_error(0, 0, 0, int'(CAUSE_HEADER), model_seq[0],
                                         BODY_MIX_HUNT[i]));
      end
      send(0, BODY_MIX_DROP[i] ? int'(PKT_ACK) : int'(PKT_STREAM), BODY_MIX_LENGTH[i],
           model_seq[0], 0, BODY_MIX_T[i] != 0, (BODY_MIX_T[i] != 0) ? BODY_MIX_T[i] : 1);
    end
    end_case("body_queue_bound");
    $display("Body queue of the verdict stage: %0d words at most, bound %0d", body_peak,
             u_framer.u_verdict.BODY_BOUND);
    if (body_peak != int'(u_framer.u_verdict.BODY_BOUND)) begin
      fail("the body queue did not reach its bound");
      $display("FAIL %sbody_queue_at_bound", prefix);
    end else begin
      $display("PASS %sbody_queue_at_bound", prefix);
    end
    allow_rs_off = 1'b0;
  endtask

  // Queue an MBIST packet with a given command word, which the dispatcher
  // passes to the MBIST sink whatever its length
  task automatic send_mbist(input int src, input int unsigned command, input int length);
    int unsigned payload[$];
    int unsigned words  [$];
    expected_pkt e;
    for (int i = 0; i < length; i++) payload.push_back(i == 0 ? command : $urandom());
    build_packet(words, int'(PKT_MBIST), length, model_seq[src], 0, FLIGHT, 8, FAULT_NONE, payload);
    e = new;
    e.sink = SINK_MBIST;
    e.ptype = int'(PKT_MBIST);
    e.src = src;
    e.seq = model_seq[src];
    e.words = payload;
    exp_disp[src].push_back(e);
    model_seq[src] = (model_seq[src] + 1) % 65536;
    if (src == 0) begin
      foreach (words[i]) port_q.push_back({1'b0, i == words.size() - 1, words[i]});
    end else begin
      foreach (words[i]) begin
        mbx_q.push_back(words[i]);
        mbx_last_q.push_back(i == words.size() - 1);
      end
    end
  endtask

  // The payload length must be 2 without load and 3 + elements_minus1 with
  // it. Every other length counts as a refusal.
  task automatic case_mbist_length();
    int pulses;
    int bad;
    start_case("mbist_length_refused");
    sink_stall_pct = 20;
    pulses = err_refused_pulses;
    bad = 0;
    send_mbist(0, 32'h0000_0001, 2);
    send_mbist(0, 32'h0000_0001, 3);
    bad++;
    send_mbist(0, 32'h0000_0001, 1);
    bad++;
    send_mbist(0, 32'h0000_0000, 0);
    bad++;
    send_mbist(1, MBIST_LOAD | 32'h0030_0001, 6);
    send_mbist(1, MBIST_LOAD | 32'h0030_0001, 5);
    bad++;
    send_mbist(0, MBIST_LOAD | 32'h0030_0001, 2);
    bad++;
    send_mbist(0, MBIST_LOAD | 32'h00F0_0001, 18);
    send_mbist(0, MBIST_LOAD | 32'h00F0_0001, 19);
    bad++;
    wait_all_done();
    if (err_refused_pulses - pulses != bad) begin
      fail($sformatf(
           "%0d MBIST packets counted as refused, expected %0d", err_refused_pulses - pulses, bad));
    end
    end_case("mbist_length_refused");
  endtask

  // ---------------------------------------------------------------------------
  // Logic BIST
  // ---------------------------------------------------------------------------

  // End the run once every packet sent so far has been judged
  task automatic end_run();
    int waited;
    wait_all_done();
    run_end_request = 1'b1;
    waited = 0;
    while (net_lbist_run && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    model_run = 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // Wait a bounded time for every prediction, for packets that must not wait
  task automatic expect_done_within(input int cycles, input string what);
    int waited;
    waited = 0;
    while (!all_done() && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail($sformatf("%s not answered within %0d cycles", what, cycles));
  endtask

  task automatic check_refusals(input int model_before, input int pulses_before);
    if (err_refused_pulses - pulses_before != model_refusals - model_before) begin
      fail($sformatf(
           "%0d refusals counted, expected %0d",
           err_refused_pulses - pulses_before,
           model_refusals - model_before
           ));
    end
  endtask

  // Refusals outside a run: by the dispatcher at the first beat, and by the
  // root at the last beat. None carries BUSY, none is acknowledged, and no
  // run starts.
  task automatic case_lbist_refusals();
    int unsigned good[$];
    int unsigned payload[$];
    int model_before;
    int pulses_before;
    int starts;
    start_case("lbist_refusals");
    sink_stall_pct = 20;
    model_before = model_refusals;
    pulses_before = err_refused_pulses;
    starts = run_starts;
    lbist_payload(good, 7, 64'h3);

    // Not from the owner, and while a pattern is partly sent
    net_owner = SRC_MAILBOX;
    send_lbist(0, good);
    wait_all_done();
    net_owner = SRC_PORT;
    net_partial = 1'b1;
    send_lbist(0, good);
    wait_all_done();
    net_partial = 1'b0;
    send_lbist(1, good);

    // N zero, also with the ignored upper bits of word 0 set
    payload = good;
    payload[0] = 0;
    send_lbist(0, payload);
    payload[0] = 32'hFFFF_0000;
    send_lbist(0, payload);

    // Lengths 0 and 3, and 7 and 8, which are not multiples of three
    payload.delete();
    send_lbist(0, payload);
    lbist_payload(payload, 3, 64'h0);
    send_lbist(0, payload);
    payload = good;
    void'(payload.pop_back());
    void'(payload.pop_back());
    send_lbist(0, payload);
    payload = good;
    void'(payload.pop_back());
    send_lbist(0, payload);

    // The root's own checks: empty map, node beyond the count, inactive
    // node, zero seed, and a length that does not match the map
    lbist_payload(payload, 2, 64'h0);
    payload.push_back(1);
    payload.push_back(2);
    payload.push_back(3);
    send_lbist(0, payload);
    lbist_payload(payload, 2, 64'h1 << CFG.num_nodes);
    send_lbist(0, payload);
    lbist_payload(payload, 2, 64'h1 | (64'h1 << 40));
    send_lbist(0, payload);
    lbist_active_map = ~64'h4;
    lbist_payload(payload, 2, 64'h6);
    send_lbist(0, payload);
    wait_all_done();
    lbist_active_map = '1;
    lbist_payload(payload, 9, 64'h9);
    payload[6] = 0;
    send_lbist(0, payload);
    lbist_payload(payload, 9, 64'h3);
    payload = payload[0:5];
    send_lbist(0, payload);
    lbist_payload(payload, 9, 64'hF);
    payload.push_back(1);
    payload.push_back(2);
    payload.push_back(3);
    send_lbist(0, payload);
    wait_all_done();
    if (run_starts != starts || net_lbist_run) fail("a refused LBIST started a run");
    check_refusals(model_before, pulses_before);
    end_case("lbist_refusals");
  endtask

  // During a run STREAM, CONFIG and LBIST are refused with BUSY, a status
  // request is answered without waiting for the network, a clear or a
  // result read is refused with BUSY after its STATUS, and REPAIR and MBIST
  // go ahead
  task automatic case_lbist_run();
    int unsigned payload[$];
    int model_before;
    int pulses_before;
    int clears;
    int reads;
    start_case("lbist_run_in_progress");
    sink_stall_pct = 20;
    egress_stall_pct = 20;
    lbist_payload(payload, 100, 64'h5);
    send_lbist(0, payload, 1);
    wait_all_done();
    if (!net_lbist_run) fail("an accepted LBIST started no run");

    // Hold the network undrained for the whole run
    net_drained = 1'b0;
    sticky_fail = {$urandom(), $urandom()};
    status_word = $urandom() | 32'h40;
    clears = sticky_clear_pulses;
    reads = reads_seen;
    model_before = model_refusals;
    pulses_before = err_refused_pulses;
    send(0, int'(PKT_STREAM), 8, model_seq[0], 1);
    send(0, int'(PKT_CONFIG), 5, model_seq[0], 1);
    lbist_payload(payload, 3, 64'h2);
    send_lbist(0, payload, 1);
    send(1, int'(PKT_STREAM), 4, model_seq[1], 1);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h1);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h2);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 0, 0, 1, FAULT_NONE, 32'h4);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h3);
    send(1, int'(PKT_CONTROL), 2, model_seq[1], 1, 0, 1, FAULT_NONE, 32'h7);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 0, 0, 1, FAULT_NONE, 32'h5);
    send(0, int'(PKT_CONTROL), 0, model_seq[0], 1);
    send(0, int'(PKT_REPAIR), 6, model_seq[0], 0);
    send_mbist(1, 32'h0000_0001, 2);
    send(0, int'(PKT_STREAM), 0, model_seq[0], 1);
    expect_done_within(3000, "packets during the run");
    if (sticky_clear_pulses != clears) fail("sticky fails cleared during a run");
    if (reads_seen != reads) fail("result read during a run");
    check_refusals(model_before, pulses_before);

    // After the run the network takes packets again
    end_run();
    net_drained = 1'b1;
    send(0, int'(PKT_STREAM), 8, model_seq[0], 1);
    send(0, int'(PKT_CONFIG), 5, model_seq[0], 1);
    end_case("lbist_run_in_progress");
  endtask

  // A result read waits for the network to drain like every CONTROL, comes
  // after the status and the clear, and holds its ACK and the packets
  // behind it until the network takes it
  task automatic case_lbist_result_read();
    int clears;
    int reads;
    int waited;
    bit ack_pending;
    start_case("lbist_result_read");
    net_drained = 1'b0;
    clears = sticky_clear_pulses;
    reads = reads_seen;
    read_valid_seen = 1'b0;
    sticky_fail = {$urandom(), $urandom()};
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h7);
    send(0, int'(PKT_REPAIR), 3, model_seq[0], 0);
    repeat (300) @(posedge clk);
    if (read_valid_seen) fail("result read before the network drained");
    if (sticky_clear_pulses != clears) fail("sticky clear before the network drained");
    if (exp_resp[0].size() != 3) fail("CONTROL answered before the network drained");

    // Let the network drain with the read held off
    read_block = 1'b1;
    net_drained = 1'b1;
    waited = 0;
    while (!lbist_read_valid && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!lbist_read_valid) fail("no result read after the network drained");
    if (sticky_clear_pulses - clears != 1 || last_clear_cycle >= cycle)
      fail("result read not after the sticky clear");
    repeat (150) @(posedge clk);
    ack_pending = 1'b0;
    foreach (exp_resp[0][i]) if (exp_resp[0][i].ptype == int'(PKT_ACK)) ack_pending = 1'b1;
    if (!ack_pending) fail("CONTROL acknowledged before its result read was taken");
    if (exp_disp[0].size() != 1) fail("packet behind a waiting result read went ahead");
    read_block = 1'b0;
    wait_all_done();
    if (reads_seen - reads != 1) fail("result read not issued once");

    // From the mailbox, to the mailbox, with and without ACK
    read_stall_pct = 50;
    send(1, int'(PKT_CONTROL), 1, model_seq[1], 1, 0, 1, FAULT_NONE, 32'h4);
    send(1, int'(PKT_CONTROL), 3, model_seq[1], 0, 0, 1, FAULT_NONE, 32'h4);
    send(0, int'(PKT_CONTROL), 1, model_seq[0], 1, 0, 1, FAULT_NONE, 32'h5);
    send(1, int'(PKT_CONTROL), 1, model_seq[1], 1, 0, 1, FAULT_NONE, 32'h6);
    end_case("lbist_result_read");
    if (reads_seen - reads != 5) fail("result reads not issued once each");
  endtask

  // An owner change during a run aborts it, once, between packets
  task automatic case_lbist_owner_abort();
    int unsigned payload[$];
    int pulses;
    start_case("lbist_owner_change_aborts_run");
    pulses = abort_pattern_pulses;
    lbist_payload(payload, 1, 64'h8);
    send_lbist(0, payload, 0);
    wait_all_done();
    if (!net_lbist_run) fail("an accepted LBIST started no run");
    if (abort_pattern_pulses != pulses) fail("abort before the owner changed");
    net_owner = SRC_MAILBOX;
    repeat (20) @(posedge clk);
    if (abort_pattern_pulses - pulses != 1) fail("no single abort when the owner changed in a run");

    // The new owner is refused until the run has ended
    send(1, int'(PKT_STREAM), 4, model_seq[1], 1);
    end_run();
    send(1, int'(PKT_STREAM), 4, model_seq[1], 1);
    wait_all_done();
    net_owner = SRC_PORT;
    repeat (20) @(posedge clk);
    if (abort_pattern_pulses - pulses != 1) fail("abort without a run or a partly sent pattern");
    end_case("lbist_owner_change_aborts_run");
  endtask

  // ---------------------------------------------------------------------------
  // Stream past a full response path
  // ---------------------------------------------------------------------------

  // Count the packets the dispatcher has taken whole
  int dispatch_packets = 0;
  always @(posedge clk) if (rst_n && pkt_valid && pkt_ready && pkt_beat.eop) dispatch_packets++;

  // With the egress stopped, acknowledged CONTROLs fill the response path
  // until the dispatcher's request slot stays full. A STREAM without ack_req
  // sends no event, so its beats must still reach the network at one per
  // cycle.
  task automatic case_stream_full_responses();
    int controls;
    int taken_before;
    int waited;
    int held;
    int seq;
    int length;
    int beats;
    int first_beat;
    int last_beat;
    start_case("stream_past_full_responses");
    egress_stopped = 1'b1;

    // Send one CONTROL at a time and stop once the slot stays full
    controls = 0;
    held = 0;
    while (held < 50 && controls < 64) begin
      taken_before = dispatch_packets;
      send(0, int'(PKT_CONTROL), 0, model_seq[0], 1);
      controls++;
      waited = 0;
      while (dispatch_packets == taken_before && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (dispatch_packets == taken_before) begin
        fail("an acknowledged CONTROL waited with the request slot free");
        break;
      end
      held = 0;
      repeat (50) begin
        @(posedge clk);
        held = (ctl_req_valid && !ctl_req_ready) ? held + 1 : 0;
      end
    end
    $display("  %0d acknowledged CONTROLs fill the response path", controls);
    if (held < 50) fail("the request slot never stayed full with the egress stopped");

    // Time the STREAM's beats at the network stand-in
    seq = model_seq[0];
    length = 64;
    send(0, int'(PKT_STREAM), length, seq, 0);
    beats = 0;
    first_beat = -1;
    last_beat = -1;
    waited = 0;
    while (beats < length && waited < 4000) begin
      @(negedge clk);
      waited++;
      if (sink_valid[SINK_NET] && sink_ready[SINK_NET] &&
          sink_beat[SINK_NET].desc.ptype == PKT_STREAM && sink_beat[SINK_NET].desc.seq == SEQ_W'(seq))
      begin
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        beats++;
      end
    end
    $display("  STREAM of %0d words: %0d beats reached the network in %0d cycles, egress stopped",
             length, beats, (first_beat < 0) ? 0 : last_beat - first_beat + 1);
    if (beats != length)
      fail($sformatf("%0d of %0d STREAM beats reached the network while the egress was stopped",
                     beats, length));
    else if (last_beat - first_beat != length - 1)
      fail($sformatf("STREAM beats took %0d cycles, expected %0d", last_beat - first_beat + 1,
                     length));
    if (!(ctl_req_valid && !ctl_req_ready)) fail("the request slot drained while the egress was stopped");

    // Let the ACKs leave
    egress_stopped = 1'b0;
    end_case("stream_past_full_responses");
  endtask

  function automatic bit selected(input string name);
    return only == "" || only == name;
  endfunction

  initial begin
    int seed;
    void'($value$plusargs("case=%s", only));
    void'($value$plusargs("prefix=%s", prefix));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("Packet path testbench, seed %0d", seed);
    set_defaults();
    resp_rs = 1'b0;
    resp_t = 5'd1;
    sticky_fail = '0;
    status_word = '0;
    tp_in_data = '0;
    mbx_data = '0;
    mbx_last = 1'b0;
    rst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n_in = 1'b1;
    repeat (5) @(posedge clk);

    if (selected("reset_first_cycle") && !FLIGHT) case_reset_first_cycle();
    if (selected("back_to_back")) begin
      set_defaults();
      case_back_to_back();
    end
    if (selected("flight_framing") && FLIGHT) begin
      set_defaults();
      case_flight_framing();
    end
    if (selected("hunt") && !FLIGHT) begin
      set_defaults();
      case_hunt();
    end
    if (selected("seq")) begin
      set_defaults();
      case_seq_resend();
    end
    if (selected("crc")) begin
      set_defaults();
      case_crc_fail();
    end
    if (selected("lengths")) begin
      set_defaults();
      case_lengths();
    end
    if (selected("type")) begin
      set_defaults();
      case_type();
    end
    if (selected("buffer_full")) begin
      set_defaults();
      case_buffer_full();
    end
    if (selected("refusal")) begin
      set_defaults();
      case_refusal();
    end
    if (selected("control")) begin
      set_defaults();
      case_control_drained();
    end
    if (selected("abort")) begin
      set_defaults();
      case_abort();
    end
    if (selected("abort_stalled")) begin
      set_defaults();
      case_abort_stalled_decoder();
    end
    if (selected("abort_egress")) begin
      set_defaults();
      if (!FLIGHT) case_abort_egress(0, 1);
      case_abort_egress(1, 5);
      if (cuts_header == 0 || cuts_middle == 0 || cuts_short_one == 0) begin
        fail("a cut point of the port abort was never reached");
        $display("FAIL %sport_abort_points", prefix);
      end else begin
        $display("PASS %sport_abort_points", prefix);
      end
    end
    if (selected("mailbox")) begin
      set_defaults();
      case_mailbox_limits();
    end
    if (selected("rs")) begin
      set_defaults();
      case_rs();
    end
    if (selected("owner_change")) begin
      set_defaults();
      case_owner_change();
    end
    if (selected("mailbox_framing")) begin
      set_defaults();
      case_mailbox_framing();
    end
    if (selected("rs_small")) begin
      set_defaults();
      case_rs_small_mix();
    end
    if (selected("resp_rs")) begin
      set_defaults();
      case_resp_rs();
    end
    if (selected("stream")) begin
      set_defaults();
      if (!FLIGHT) measure_stream("stream_crc_only", 0, 1, 95);
      measure_stream("stream_rs_t16", 1, 16, 84);
    end
    if (selected("reset_mid_traffic")) begin
      set_defaults();
      case_reset_mid_traffic();
    end

    if (selected("abort_header_run")) begin
      set_defaults();
      case_abort_header_run();
    end
    if (selected("event_queue_full")) begin
      set_defaults();
      case_event_queue_full();
    end
    if (selected("body_queue_bound") && !FLIGHT) begin
      set_defaults();
      case_body_queue_bound();
    end
    if (selected("mbist_length")) begin
      set_defaults();
      case_mbist_length();
    end
    if (selected("lbist_refusals")) begin
      set_defaults();
      case_lbist_refusals();
    end
    if (selected("lbist_run")) begin
      set_defaults();
      case_lbist_run();
    end
    if (selected("lbist_result_read")) begin
      set_defaults();
      case_lbist_result_read();
    end
    if (selected("lbist_owner_abort")) begin
      set_defaults();
      case_lbist_owner_abort();
    end
    if (selected("stream_past_full_responses")) begin
      set_defaults();
      case_stream_full_responses();
    end

    $display("Packet path testbench done: %0d errors", errors);
    if (errors != 0) $fatal(1, "packet path testbench failed");
    $finish;
  end

  // Watchdog for the whole run
  initial begin
    #(2 * 20_000_000);
    $display("FAIL %swatchdog", prefix);
    $fatal(1, "packet path testbench hung");
  end

endmodule
