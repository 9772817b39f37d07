// Scan network testbench

`timescale 1ns / 1ps

`ifndef TB_NODES
`define TB_NODES 4
`endif
`ifndef TB_BUS
`define TB_BUS 32
`endif
`ifndef TB_CHANNELS
`define TB_CHANNELS 8
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 8
`endif

module tb_scan_net;
  import cpn_pkg::*;
  import scan_model_pkg::*;

  localparam int NODES = `TB_NODES;
  localparam int BUS = `TB_BUS;
  localparam int CHANNELS = `TB_CHANNELS;
  localparam int DEPTH = `TB_DEPTH;
  localparam int CASE_CYCLES = 400000;
  // Edges after the last word before net_drained may rise, plus the node count
  localparam int DRAIN_EDGES = 9;
  // Cycles from the end of a run to the merger's first LBIST_RESULT word. The
  // specification allows 48 up to the egress port, and the arbiter, framer
  // and port follow the merger.
  localparam int LBIST_RESULT_CYCLES = 30;

  function automatic cpn_cfg_t make_cfg();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = NODES;
    cfg.bus_width = BUS;
    cfg.channels = CHANNELS;
    cfg.log_depth = DEPTH;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = make_cfg();

  // An item is a packet beat, an abort pulse, a result read or a change of
  // the egress ready rate. An abort with abort_after set waits until that
  // many cycles after START left the root.
  typedef struct {
    cpn_pkt_beat_t beat;
    bit            check_partial;
    bit            partial;
    bit            check_active;
    bit            active;
    bit            abort;
    int            abort_after;
    bit            read;
    cpn_dest_e     read_dest;
    int            set_ready;
    lbist_run_t    run;
    bit            refuse;
    bit            config_refuse;
  } item_t;

  typedef struct {
    bit [31:0] word;
    bit        partial;
  } stream_word_t;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              pkt_valid = 1'b0;
  logic                              pkt_ready;
  cpn_pkt_beat_t                     pkt = '0;
  logic                              abort_pattern = 1'b0;
  logic                              net_partial;
  logic                              net_any_active;
  logic                              net_drained;
  logic                              net_lbist_run;
  logic                              lbist_refuse;
  logic                              config_refuse;
  logic                              lbist_read_valid = 1'b0;
  logic                              lbist_read_ready;
  cpn_dest_e                         lbist_read_dest = DEST_PORT;
  logic                              sticky_clear = 1'b0;
  logic           [   MAX_NODES-1:0] sticky_fail;
  logic           [   MAX_NODES-1:0] wrapper_error;
  cpn_dest_e                         log_route = DEST_PORT;
  logic                              log_valid;
  logic                              log_ready = 1'b1;
  cpn_resp_beat_t                    log;
  logic           [MAX_CHANNELS-1:0] scan_in                     [NODES];
  logic                              scan_shift                  [NODES];
  logic                              scan_capture                [NODES];
  logic           [MAX_CHANNELS-1:0] scan_ce                     [NODES];
  logic           [MAX_CHANNELS-1:0] scan_out                    [NODES];
  logic                              wsi                         [NODES];
  logic                              wso                         [NODES];
  logic                              select_wir                  [NODES];
  logic                              shift_wr                    [NODES];
  logic                              capture_wr                  [NODES];
  logic                              update_wr                   [NODES];

  always #5 clk = !clk;

  // Cores without a wrapper tie their wrapper serial output low
  for (genvar k = 0; k < NODES; k++) begin : g_wso
    assign wso[k] = 1'b0;
  end

  cpn_scan_net #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pkt_valid       (pkt_valid),
      .pkt_ready       (pkt_ready),
      .pkt             (pkt),
      .abort_pattern   (abort_pattern),
      .net_partial     (net_partial),
      .net_any_active  (net_any_active),
      .net_drained     (net_drained),
      .net_lbist_run   (net_lbist_run),
      .lbist_refuse    (lbist_refuse),
      .config_refuse   (config_refuse),
      .sticky_clear    (sticky_clear),
      .sticky_fail     (sticky_fail),
      .wrapper_error   (wrapper_error),
      .log_route       (log_route),
      .log_valid       (log_valid),
      .log_ready       (log_ready),
      .log             (log),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest (lbist_read_dest),
      .scan_in         (scan_in),
      .scan_shift      (scan_shift),
      .scan_capture    (scan_capture),
      .scan_ce         (scan_ce),
      .scan_out        (scan_out),
      .wsi             (wsi),
      .wso             (wso),
      .select_wir      (select_wir),
      .shift_wr        (shift_wr),
      .capture_wr      (capture_wr),
      .update_wr       (update_wr)
  );

  // Test state
  net_model_t            model;
  core_t                 cores                        [NODES];
  item_t                 items                        [    $];
  stream_word_t          stream                       [    $];
  int                    errors;
  int                    case_errors;
  longint                cycle;
  int                    valid_gap_permille;
  int                    ready_permille;
  int                    seq;
  bit                    running;
  int                    window_length                [NODES];
  int                    window_pattern               [NODES];
  longint                window_start                 [NODES];
  int                    window_gap                   [NODES];
  longint                next_shift_floor             [NODES];
  int                    first_open_host              [int];
  longint                first_open_cycle             [int];
  int                    first_open_delay             [int];
  bit             [31:0] log_words                    [    $];
  cpn_resp_desc_t        log_desc;
  int                    logs_seen;
  longint                first_accept;
  longint                last_accept;
  int                    accepted_words;

  // Logic BIST run state seen at the root, and the measured latencies
  lbist_run_t            run_now;
  longint                start_cycle;
  bit                    start_seen;
  longint                abort_cycle;
  longint                run_base                     [NODES];
  longint                last_run_shift;
  longint                result_cycle;
  longint                last_log_cycle;
  longint                log_before_run;
  longint                run_fall_cycle;
  bit                    run_q;
  int                    results_seen;
  int                    cancels_expected;
  int                    cancels_seen;
  longint                worst_result_latency;
  longint                last_record_cycle;
  int                    start_checks;
  int                    starts_behind_logs;
  int                    results_due_at_lbist;
  // Root output checks of the wrapper cases: the end markers still due, as
  // cancel and instruction-change flags, and the idle cycles still owed
  bit                    check_root;
  bit             [ 1:0] ends_due                     [    $];
  int                    root_idle_left;
  string                 root_idle_why;
  int                    wir_gaps_seen;
  int                    grown_gaps_seen;
  int                    cancel_markers_seen;

  // Handshake timing draws from its own generator, so model data does not
  // depend on how many cycles the design takes
  int unsigned           timing_state = 32'h1234_5678;

  function automatic int unsigned timing_random(int unsigned range);
    timing_state ^= timing_state << 13;
    timing_state ^= timing_state >> 17;
    timing_state ^= timing_state << 5;
    return timing_state % range;
  endfunction

  function automatic void fail(string text);
    if (case_errors < 10) $display("  error at cycle %0d: %s", cycle, text);
    case_errors++;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Behavioral cores: sample strobes mid-cycle, act just after the edge
  bit [31:0] sample_in     [NODES];
  bit        sample_shift  [NODES];
  bit        sample_capture[NODES];
  bit [31:0] sample_ce     [NODES];

  always @(negedge clk) begin
    for (int k = 0; k < NODES; k++) begin
      sample_in[k] = scan_in[k];
      sample_shift[k] = scan_shift[k];
      sample_capture[k] = scan_capture[k];
      sample_ce[k] = scan_ce[k];
    end
  end

  always @(posedge clk) begin
    #1;
    for (int k = 0; k < NODES; k++) begin
      if (cores[k] != null && rst_n) begin
        if (sample_shift[k]) cores[k].shift(sample_in[k], sample_ce[k]);
        if (sample_capture[k]) cores[k].capture(sample_ce[k]);
      end
      scan_out[k] = (cores[k] != null) ? cores[k].outputs() : '0;
    end
  end

  // Check every strobe against the model
  always @(negedge clk) begin
    if (rst_n && running) begin
      for (int k = 0; k < NODES; k++) check_host(k);
    end
  end

  function automatic void check_host(int k);
    event_t ev;
    if (scan_shift[k] && scan_capture[k])
      fail($sformatf("host %0d shifts inside its capture window", k));
    if (scan_shift[k]) begin
      if (model.events[k].size() == 0) begin
        fail($sformatf("host %0d: unexpected shift", k));
        return;
      end
      ev = model.events[k].pop_front();
      if (ev.kind != EV_SHIFT)
        fail($sformatf("host %0d: shift where a capture was expected (pattern %0d)", k, ev.pattern
             ));
      else if (scan_in[k] !== ev.scan_in || scan_ce[k] !== ev.ce)
        fail($sformatf(
             "host %0d pattern %0d shift %0d: scan_in %h ce %h, expected %h ce %h",
             k,
             ev.pattern,
             ev.index,
             scan_in[k],
             scan_ce[k],
             ev.scan_in,
             ev.ce
             ));
      if (ev.offset >= 0) check_run_cycle(k, ev.offset, "shift");
      if (ev.offset >= 0 && cycle > last_run_shift) last_run_shift = cycle;
      if (cycle < next_shift_floor[k])
        fail($sformatf(
             "host %0d: shift %0d cycles into the quiet gap (window at %0d, pattern %0d)",
             k,
             next_shift_floor[k] - cycle,
             window_start[k],
             window_pattern[k]
             ));
    end
    if (scan_capture[k]) begin
      if (model.events[k].size() == 0 || model.events[k][0].kind != EV_CAPTURE) begin
        fail($sformatf("host %0d: unexpected capture", k));
        return;
      end
      ev = model.events[k][0];
      if (scan_ce[k] !== ev.ce)
        fail($sformatf("host %0d: capture ce %h, expected %h", k, scan_ce[k], ev.ce));
      if (window_length[k] == 0) begin
        window_start[k]   = cycle;
        window_pattern[k] = ev.pattern;
        if (ev.offset >= 0) begin
          check_run_cycle(k, ev.offset, "capture window");
        end else if (!first_open_host.exists(ev.pattern)) begin
          first_open_host[ev.pattern]  = k;
          first_open_cycle[ev.pattern] = cycle;
          first_open_delay[ev.pattern] = int'(ev.scan_in);
        end else if (cycle - first_open_cycle[ev.pattern] != longint'(k + int'(ev.scan_in) -
                     first_open_host[ev.pattern] - first_open_delay[ev.pattern])) begin
          fail($sformatf(
               "host %0d window opens %0d cycles after host %0d",
               k,
               cycle - first_open_cycle[ev.pattern],
               first_open_host[ev.pattern]
               ));
        end
        next_shift_floor[k] = cycle + longint'(ev.index) + 1;
      end
      window_length[k]++;
    end else if (window_length[k] != 0) begin
      ev = model.events[k].pop_front();
      if (window_length[k] != ev.capture)
        fail($sformatf(
             "host %0d pattern %0d: capture window of %0d cycles, expected %0d",
             k,
             ev.pattern,
             window_length[k],
             ev.capture
             ));
      window_length[k] = 0;
    end
    if (!scan_shift[k] && !scan_capture[k] && scan_ce[k] != 0)
      fail($sformatf("host %0d: ce %h outside shift and capture", k, scan_ce[k]));
  endfunction

  // Every cycle of a run follows from its first shift, t + k + 3 for START
  // leaving the root in cycle t
  function automatic void check_run_cycle(int k, int offset, string what);
    longint expected;
    if (offset == 0) begin
      run_base[k] = cycle;
      expected = start_cycle + k + 3;
    end else begin
      expected = run_base[k] + offset;
    end
    if (!start_seen) fail($sformatf("host %0d: run %s before START left the root", k, what));
    else if (cycle != expected)
      fail($sformatf(
           "host %0d: run %s at offset %0d in cycle %0d, expected %0d",
           k,
           what,
           offset,
           cycle,
           expected
           ));
  endfunction

  // START leaves the root in the cycle after its last record, unless LBIST
  // results are being read. The cycle is checked when no earlier LBIST_RESULT
  // was still due as the LBIST packet's first word was taken, because the end
  // of a read cannot be seen at the merger's output. FAIL_LOG reads never
  // hold START back.
  function automatic void check_start_cycle();
    if (results_due_at_lbist != 0) return;
    start_checks++;
    if (model.logs.size() != 0) starts_behind_logs++;
    if (cycle != last_record_cycle + 1)
      fail($sformatf(
           "START left the root %0d cycles after its last record, expected 1 (%0d FAIL_LOG packets still due)",
           cycle - last_record_cycle,
           model.logs.size()
           ));
  endfunction

  // Follow START and the run's abort marker as they leave the root
  always @(negedge clk) begin
    cpn_net_lbist_t  chain_word;
    cpn_net_marker_t chain_marker;
    chain_word   = cpn_net_lbist_t'(dut.chain[0].payload[$bits(cpn_net_lbist_t)-1:0]);
    chain_marker = cpn_net_marker_t'(dut.chain[0].payload[$bits(cpn_net_marker_t)-1:0]);
    if (rst_n && running) begin
      if (dut.chain[0].kind == NET_LBIST && chain_word.op == LBIST_START) begin
        if (run_now == null || run_now.started || !net_lbist_run) begin
          fail("START without a run waiting for it");
        end else begin
          start_cycle = cycle;
          start_seen  = 1;
          check_start_cycle();
          if (chain_word.word_lo !== 32'(run_now.patterns))
            fail($sformatf(
                 "START carries %0d patterns, expected %0d", chain_word.word_lo, run_now.patterns));
          model.lbist_start(run_now);
        end
      end
      if (dut.chain[0].kind == NET_LBIST && chain_word.op == LBIST_CANCEL) cancels_seen++;
      if (dut.chain[0].kind == NET_LBIST &&
          (chain_word.op == LBIST_SEED_MASK || chain_word.op == LBIST_EXPECT))
        last_record_cycle = cycle;
      if (dut.chain[0].kind == NET_MARKER && chain_marker.pattern_abort && run_now != null &&
          net_lbist_run && !run_now.aborted) begin
        if (!run_now.abortable) fail("abort marker in a run with no abort planned");
        abort_cycle = cycle;
        model.lbist_abort(run_now, start_cycle, cycle);
      end
      if (run_q && !net_lbist_run) run_fall_cycle = cycle;
      if (dut.chain[0].kind == NET_DATA && net_lbist_run && start_seen && !run_now.aborted &&
          run_now.started)
        fail("data word left the root during a run");
    end
    run_q = net_lbist_run;
  end

  // Check the refusal while the last word of an LBIST is offered
  always @(negedge clk) begin
    if (rst_n && running && pkt_valid && pkt.eop && pkt.desc.ptype == PKT_LBIST &&
        items.size() != 0 && lbist_refuse !== items[0].refuse)
      fail($sformatf(
           "lbist_refuse %0b at the last LBIST word, expected %0b", lbist_refuse, items[0].refuse));
  end

  // Check the refusal while the last word of a CONFIG is offered
  always @(negedge clk) begin
    if (rst_n && running && pkt_valid && pkt.eop && pkt.desc.ptype == PKT_CONFIG &&
        items.size() != 0 && config_refuse !== items[0].config_refuse)
      fail($sformatf(
           "config_refuse %0b at the last CONFIG word, expected %0b",
           config_refuse,
           items[0].config_refuse
           ));
  end

  // Follow end markers and capture markers at the root: a cancel flag as the
  // CONFIG's refusal, then WIR_GAP idle cycles after an instruction change and
  // G idle cycles after a capture marker
  always @(negedge clk) begin
    cpn_net_config_t chain_config;
    cpn_net_marker_t chain_marker;
    chain_config = cpn_net_config_t'(dut.chain[0].payload[$bits(cpn_net_config_t)-1:0]);
    chain_marker = cpn_net_marker_t'(dut.chain[0].payload[$bits(cpn_net_marker_t)-1:0]);
    if (rst_n && running && check_root) begin
      if (root_idle_left > 0) begin
        if (dut.chain[0].kind != NET_IDLE)
          fail($sformatf(
               "word of kind %0d left the root %0d cycles early in the %s",
               dut.chain[0].kind,
               root_idle_left,
               root_idle_why
               ));
        root_idle_left--;
      end else if (dut.chain[0].kind == NET_CONFIG && chain_config.last) begin
        bit [1:0] due;
        if (ends_due.size() == 0) begin
          fail("end marker without a CONFIG");
        end else begin
          due = ends_due.pop_front();
          if (chain_config.cancel !== due[1])
            fail($sformatf("end marker cancel %0b, expected %0b", chain_config.cancel, due[1]));
          if (chain_config.cancel && chain_config.clear_others)
            fail("cancel end marker with clear_others set");
          if (chain_config.cancel) cancel_markers_seen++;
          if (due[0]) begin
            root_idle_left = WIR_GAP;
            root_idle_why  = "WIR gap";
            wir_gaps_seen++;
          end
        end
      end else if (dut.chain[0].kind == NET_MARKER && !chain_marker.pattern_abort) begin
        if (model.marker_gaps.size() == 0) begin
          fail("capture marker without a pattern");
        end else begin
          root_idle_left = model.marker_gaps.pop_front();
          root_idle_why  = "capture gap";
          if (model.marker_grown.pop_front()) grown_gaps_seen++;
        end
      end
    end
  end

  // Time the first header word of every LBIST_RESULT of a run, and note the
  // last FAIL_LOG word offered, which the result must wait for
  always @(negedge clk) begin
    if (rst_n && running && log_valid && log.desc.ptype == PKT_FAIL_LOG) last_log_cycle = cycle;
    if (rst_n && running && log_valid && log.sop && log.desc.ptype == PKT_LBIST_RESULT &&
        !log.data[16] && result_cycle < 0) begin
      result_cycle   = cycle;
      log_before_run = last_log_cycle;
    end
  end

  // Collect FAIL_LOG packets
  always @(negedge clk) begin
    if (rst_n && running && log_valid && log_ready) begin
      if (log.sop) begin
        if (log_words.size() != 0) fail("FAIL_LOG start of packet inside a packet");
        log_words = {};
        log_desc  = log.desc;
      end
      if (log.desc != log_desc) fail("FAIL_LOG descriptor changes inside a packet");
      log_words.push_back(log.data);
      if (log.eop) begin
        if (log_desc.ptype == PKT_LBIST_RESULT) check_lbist_result();
        else check_log();
        log_words = {};
      end
    end
  end

  function automatic void check_log();
    packet_t expected;
    logs_seen++;
    if (log_desc.ptype != PKT_FAIL_LOG) fail("FAIL_LOG with the wrong type");
    if (int'(log_desc.length) != log_words.size())
      fail($sformatf("FAIL_LOG length field %0d for %0d words", log_desc.length, log_words.size()));
    if (model.logs.size() == 0) begin
      fail($sformatf("unexpected FAIL_LOG for pattern %0d", log_words[0][15:0]));
      return;
    end
    expected = model.logs.pop_front();
    if (log_desc.dest != (expected.mailbox ? DEST_MAILBOX : DEST_PORT))
      fail("FAIL_LOG to the wrong destination");
    if (log_words.size() != expected.words.size()) begin
      fail($sformatf(
           "FAIL_LOG of pattern %0d has %0d words, expected %0d",
           expected.words[0][15:0],
           log_words.size(),
           expected.words.size()
           ));
      return;
    end
    foreach (log_words[i]) begin
      if (log_words[i] !== expected.words[i]) begin
        fail($sformatf(
             "FAIL_LOG pattern %0d word %0d is %h, expected %h",
             expected.words[0][15:0],
             i,
             log_words[i],
             expected.words[i]
             ));
        return;
      end
    end
  endfunction

  // Compare an LBIST_RESULT with the model's kept results
  function automatic void check_lbist_result();
    lbist_expect_t expected;
    int hosts[$];
    lbist_result_t result[$];
    bit [31:0] words[$];
    results_seen++;
    if (int'(log_desc.length) != log_words.size())
      fail($sformatf(
           "LBIST_RESULT length field %0d for %0d words", log_desc.length, log_words.size()));
    if (model.lbist_results.size() == 0) begin
      fail("unexpected LBIST_RESULT");
      return;
    end
    expected = model.lbist_results.pop_front();
    if (expected.run != null) begin
      hosts  = expected.run.hosts;
      result = expected.run.result;
      if (logs_seen != expected.run.fail_logs_before)
        fail($sformatf(
             "LBIST_RESULT of a run after %0d FAIL_LOG packets, expected %0d",
             logs_seen,
             expected.run.fail_logs_before
             ));
    end else begin
      hosts  = expected.hosts;
      result = expected.result;
    end
    if (log_desc.dest != (expected.mailbox ? DEST_MAILBOX : DEST_PORT))
      fail("LBIST_RESULT to the wrong destination");
    words.push_back(32'(hosts.size()) | (32'(expected.resend) << 16));
    foreach (hosts[j]) begin
      words.push_back(
          32'(hosts[j]) | (32'(result[j].pass) << 8) | (32'(result[j].aborted) << 9) |
                      (32'(result[j].patterns) << 16));
      words.push_back(result[j].signature);
    end
    if (log_words.size() != words.size()) begin
      fail($sformatf("LBIST_RESULT has %0d words, expected %0d", log_words.size(), words.size()));
      return;
    end
    foreach (words[i]) begin
      bit signature_word = (i > 0) && (i % 2 == 0);
      if (signature_word && !result[i/2-1].signature_known) continue;
      if (log_words[i] !== words[i])
        fail($sformatf("LBIST_RESULT word %0d is %h, expected %h", i, log_words[i], words[i]));
    end
  endfunction

  // Drive packets with random gaps and check the status signals
  // Like the dispatcher, offer no packet and no result read while a run is in
  // progress
  initial begin
    bit fire;
    bit read_fire;
    item_t current;
    forever begin
      @(negedge clk);
      fire = pkt_valid && pkt_ready;
      read_fire = lbist_read_valid && lbist_read_ready;
      @(posedge clk);
      #1;
      abort_pattern = 1'b0;
      if (fire && items.size() != 0) begin
        current = items.pop_front();
        if (!current.beat.empty) begin
          if (accepted_words == 0) first_accept = cycle;
          last_accept = cycle;
          accepted_words++;
        end
        if (current.beat.sop && current.beat.desc.ptype == PKT_LBIST)
          results_due_at_lbist = model.lbist_results.size();
        if (current.beat.eop && current.beat.desc.ptype == PKT_LBIST && current.refuse)
          cancels_expected++;
        if (current.beat.eop && current.beat.desc.ptype == PKT_LBIST && !current.refuse) begin
          run_now = current.run;
          start_seen = 0;
          result_cycle = -1;
          last_run_shift = 0;
          model.lbist_accept(current.run, log_route == DEST_MAILBOX);
        end
        fork
          check_status(current);
        join_none
      end
      if (read_fire && items.size() != 0) begin
        current = items.pop_front();
        lbist_read_valid = 1'b0;
        model.lbist_read(current.read_dest == DEST_MAILBOX);
      end
      while (items.size() != 0 && items[0].set_ready >= 0) begin
        ready_permille = items[0].set_ready;
        void'(items.pop_front());
      end
      // An abort goes out between packets, with no beat offered
      if (rst_n && items.size() != 0 && items[0].abort) begin
        pkt_valid = 1'b0;
        if (items[0].abort_after < 0 || start_seen && cycle >= start_cycle + items[0].abort_after)
        begin
          void'(items.pop_front());
          abort_pattern = 1'b1;
          fork
            check_abort();
          join_none
        end
      end else if (rst_n && items.size() != 0 && items[0].read) begin
        pkt_valid = 1'b0;
        if (!net_lbist_run) begin
          lbist_read_valid = 1'b1;
          lbist_read_dest  = items[0].read_dest;
        end
      end else if (rst_n && items.size() != 0 && (pkt_valid && !fire ||
                   !(items[0].beat.sop && net_lbist_run) &&
                   timing_random(
              1000
          ) >= valid_gap_permille)) begin
        pkt_valid = 1'b1;
        pkt = items[0].beat;
      end else begin
        pkt_valid = 1'b0;
      end
      log_ready = (timing_random(1000) < ready_permille);
    end
  end

  task automatic check_status(item_t it);
    @(negedge clk);
    if (it.check_partial && net_partial !== it.partial)
      fail($sformatf("net_partial %0b after a STREAM word, expected %0b", net_partial, it.partial));
    if (it.check_active && net_any_active !== it.active)
      fail($sformatf("net_any_active %0b after CONFIG, expected %0b", net_any_active, it.active));
    if (net_drained) fail("net_drained high just after a word was taken");
    if (it.beat.eop && it.beat.desc.ptype == PKT_LBIST && net_lbist_run !== !it.refuse)
      fail($sformatf(
           "net_lbist_run %0b after the last LBIST word, expected %0b", net_lbist_run, !it.refuse));
  endtask

  task automatic check_abort();
    bit taken;
    @(negedge clk);
    taken = net_partial || net_lbist_run && !dut.u_root.done_valid;
    @(negedge clk);
    if (net_partial !== 1'b0) fail("net_partial still high after an abort");
    if (taken && net_drained !== 1'b0) fail("net_drained still high after an abort");
  endtask

  // Packet building
  function automatic item_t empty_item();
    /*verilator no_inline_task*/
    item_t it;
    it.beat = '0;
    it.check_partial = 1'b0;
    it.partial = 1'b0;
    it.check_active = 1'b0;
    it.active = 1'b0;
    it.abort = 1'b0;
    it.abort_after = -1;
    it.read = 1'b0;
    it.read_dest = DEST_PORT;
    it.set_ready = -1;
    it.run = null;
    it.refuse = 1'b0;
    it.config_refuse = 1'b0;
    return it;
  endfunction

  // Build a packet's items on the queue given. The queues are passed by
  // reference so that Verilator keeps one copy of the body, where it would
  // otherwise copy it into every caller.
  function automatic void queue_packet(ref item_t queue[$], ref int packet_seq,
                                       input cpn_pkt_type_e ptype, bit [31:0] words[$],
                                       bit partial[$], bit active_after);
    /*verilator no_inline_task*/
    cpn_pkt_desc_t desc;
    desc.ptype = ptype;
    desc.src = SRC_PORT;
    desc.ack_req = 1'b0;
    desc.length = LEN_W'(words.size());
    desc.seq = SEQ_W'(packet_seq++);
    if (words.size() == 0) begin
      item_t it = empty_item();
      it.beat = '{desc, 1'b1, 1'b1, 1'b1, 32'd0};
      queue.push_back(it);
      return;
    end
    foreach (words[i]) begin
      item_t it = empty_item();
      it.beat = '{desc, i == 0, i == words.size() - 1, 1'b0, words[i]};
      it.check_partial = (ptype == PKT_STREAM);
      it.partial = (ptype == PKT_STREAM) ? partial[i] : 1'b0;
      it.check_active = (ptype == PKT_CONFIG) && (i == words.size() - 1);
      it.active = active_after;
      it.abort = 1'b0;
      queue.push_back(it);
    end
  endfunction

  // Cut the pending stream words into STREAM packets of random size
  function automatic void queue_stream(ref item_t queue[$], ref int packet_seq,
                                       ref stream_word_t pending[$], input int max_words);
    /*verilator no_inline_task*/
    while (pending.size() != 0) begin
      bit [31:0] words[$];
      bit partial[$];
      int n = $urandom_range(1, max_words);
      if ($urandom_range(0, 19) == 0)
        queue_packet(queue, packet_seq, PKT_STREAM, words, partial, 0);
      for (int i = 0; i < n && pending.size() != 0; i++) begin
        stream_word_t s = pending.pop_front();
        words.push_back(s.word);
        partial.push_back(s.partial);
      end
      queue_packet(queue, packet_seq, PKT_STREAM, words, partial, 0);
    end
  endfunction

  function automatic void add_packet(cpn_pkt_type_e ptype, bit [31:0] words[$], bit partial[$],
                                     bit active_after);
    queue_packet(items, seq, ptype, words, partial, active_after);
  endfunction

  function automatic void flush_stream(int max_words);
    queue_stream(items, seq, stream, max_words);
  endfunction

  function automatic void send_config(int ids[], host_cfg_t cfgs[], bit clear_others, int p, int f,
                                      int max_words);
    bit [31:0] words[$];
    bit partial[$];
    flush_stream(max_words);
    model.config_words(ids, cfgs, clear_others, p, f, words);
    add_packet(PKT_CONFIG, words, partial, model.any_active());
    items[items.size()-1].config_refuse = model.last_refused;
    ends_due.push_back({model.last_refused, model.last_wir_change});
  endfunction

  function automatic void add_abort(int after_start = -1);
    item_t it = empty_item();
    it.abort = 1'b1;
    it.abort_after = after_start;
    items.push_back(it);
  endfunction

  function automatic void add_read(cpn_dest_e dest);
    item_t it = empty_item();
    it.read = 1'b1;
    it.read_dest = dest;
    items.push_back(it);
  endfunction

  function automatic void add_ready(int permille);
    item_t it = empty_item();
    it.set_ready = permille;
    items.push_back(it);
  endfunction

  // LBIST packet for the given hosts. The last word carries the run and the
  // refusal expected while it is offered.
  function automatic lbist_run_t send_lbist(int patterns, int hosts[$], bit fail_hosts[$],
                                            bit refused = 0, bit abortable = 0,
                                            int length_change = 0, int zero_seed = -1);
    bit [31:0] words[$];
    bit partial[$];
    lbist_run_t run;
    run = model.lbist_words(patterns, hosts, fail_hosts, refused, abortable, words);
    if (zero_seed >= 0) words[3+3*zero_seed] = '0;
    if (length_change > 0) repeat (length_change) words.push_back($urandom());
    if (length_change < 0) repeat (-length_change) void'(words.pop_back());
    add_packet(PKT_LBIST, words, partial, 0);
    items[items.size()-1].run = run;
    items[items.size()-1].refuse = refused;
    return run;
  endfunction

  // Send the first cut_words words of a pattern, then abort it
  function automatic void send_aborted_pattern(int cut_words, int error_permille, int max_words);
    bit [31:0] words[$];
    model.make_pattern(error_permille, 900, words, cut_words);
    foreach (words[i]) stream.push_back('{words[i], 1'b1});
    flush_stream(max_words);
    add_abort();
  endfunction

  function automatic void send_patterns(int count, int error_permille, int mask_permille);
    repeat (count) begin
      bit [31:0] words[$];
      model.make_pattern(error_permille, mask_permille, words);
      foreach (words[i]) stream.push_back('{words[i], i != words.size() - 1});
    end
  endfunction

  // Random configuration with disjoint slots in random order
  function automatic void random_config(int active_permille, int max_frames, bit straddle,
                                        ref int ids[], ref host_cfg_t cfgs[], ref int frames,
                                        ref int frame_bits);
    /*verilator no_inline_task*/
    int order[$];
    int cursor = $urandom_range(0, 9);
    host_cfg_t c;
    ids = new[NODES];
    cfgs = new[NODES];
    frames = $urandom_range(1, max_frames);
    for (int k = 0; k < NODES; k++) order.push_back(k);
    order.shuffle();
    foreach (order[i]) begin
      int k = order[i];
      c.active  = ($urandom_range(0, 999) < active_permille) || (k == order[0]);
      c.compare = $urandom_range(0, 3) != 0;
      c.width   = $urandom_range(1, CHANNELS);
      c.offset  = cursor;
      c.length  = $urandom_range(1, frames);
      c.capture = $urandom_range(1, 16);
      c.ce_mask = $urandom();
      cursor += (c.compare ? 3 * c.width : c.width) + $urandom_range(0, 5);
      ids[k]  = k;
      cfgs[k] = c;
    end
    frame_bits = cursor + $urandom_range(0, straddle ? 40 : 3);
    if (frame_bits < BUS) frame_bits = BUS + $urandom_range(0, 3);
  endfunction

  function automatic void make_cores(int max_length, bit exact);
    for (int k = 0; k < NODES; k++) begin
      int lengths[] = new[CHANNELS];
      foreach (lengths[c]) lengths[c] = exact ? max_length : $urandom_range(1, max_length);
      cores[k] = new(CHANNELS, lengths);
      model.attach_core(k, cores[k].clone());
    end
  endfunction

  // Reset, then run the queued packets to the end
  task automatic start_case();
    running = 1'b0;
    rst_n = 1'b0;
    items = {};
    stream = {};
    log_words = {};
    case_errors = 0;
    logs_seen = 0;
    accepted_words = 0;
    first_open_host.delete();
    first_open_cycle.delete();
    first_open_delay.delete();
    run_now = null;
    start_seen = 0;
    last_log_cycle = -1;
    result_cycle = -1;
    results_seen = 0;
    cancels_expected = 0;
    cancels_seen = 0;
    last_record_cycle = -1;
    start_checks = 0;
    starts_behind_logs = 0;
    results_due_at_lbist = 0;
    check_root = 0;
    ends_due = {};
    root_idle_left = 0;
    wir_gaps_seen = 0;
    grown_gaps_seen = 0;
    cancel_markers_seen = 0;
    lbist_read_valid = 1'b0;
    for (int k = 0; k < NODES; k++) begin
      window_length[k] = 0;
      next_shift_floor[k] = 0;
    end
    model = new(NODES, BUS, CHANNELS, DEPTH);
    log_route = DEST_PORT;
    valid_gap_permille = 0;
    ready_permille = 1000;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Run the queued items until the network and the merger are quiet
  task automatic run_to_quiet();
    longint limit = cycle + CASE_CYCLES;
    int quiet = 0;
    bit drained_checked = 0;
    running = 1'b1;
    while (cycle < limit) begin
      bit pending = (items.size() != 0) || (model.logs.size() != 0) ||
          (model.lbist_results.size() != 0) || net_lbist_run || lbist_read_valid;
      @(negedge clk);
      for (int k = 0; k < NODES; k++) if (model.events[k].size() != 0) pending = 1;

      // Once drained after the last word and out of any run, every compare
      // and run must show in the sticky fails
      if (!drained_checked && items.size() == 0 && !pkt_valid && net_drained && !net_lbist_run)
      begin
        drained_checked = 1;
        for (int k = 0; k < NODES; k++) begin
          if (sticky_fail[k] !== model.sticky[k])
            fail($sformatf(
                 "host %0d: sticky fail %0b at the first drained cycle, expected %0b",
                 k,
                 sticky_fail[k],
                 model.sticky[k]
                 ));
        end
      end
      quiet = (!pending && net_drained && !log_valid) ? quiet + 1 : 0;
      if (quiet > 40) break;
    end
    if (cycle >= limit) fail("watchdog: the case did not finish");
  endtask

  task automatic finish_case(string name);
    run_to_quiet();
    if (model.lbist_results.size() != 0)
      fail($sformatf("%0d LBIST_RESULT packets missing", model.lbist_results.size()));
    if (cancels_seen != cancels_expected)
      fail($sformatf(
           "%0d CANCEL words left the root for %0d refused LBIST packets",
           cancels_seen,
           cancels_expected
           ));
    for (int k = 0; k < NODES; k++) begin
      if (model.events[k].size() != 0)
        fail($sformatf("host %0d: %0d expected events never seen", k, model.events[k].size()));
      if (sticky_fail[k] !== model.sticky[k])
        fail($sformatf("host %0d: sticky fail %0b, expected %0b", k, sticky_fail[k], model.sticky[k]
             ));
    end
    if (model.logs.size() != 0) fail($sformatf("%0d FAIL_LOG packets missing", model.logs.size()));
    if (check_root && ends_due.size() != 0)
      fail($sformatf("%0d end markers never left the root", ends_due.size()));
    if (check_root && model.marker_gaps.size() != 0)
      fail($sformatf("%0d capture markers never left the root", model.marker_gaps.size()));
    for (int k = NODES; k < MAX_NODES; k++)
      if (sticky_fail[k] !== 1'b0) fail("sticky fail set above the node count");
    for (int k = 0; k < MAX_NODES; k++) begin
      bit expected = (k < NODES) ? model.wrapper_error[k] : 1'b0;
      if (wrapper_error[k] !== expected)
        fail($sformatf("host %0d: wrapper error %0b, expected %0b", k, wrapper_error[k], expected));
    end

    // Clear the sticky fails
    @(posedge clk);
    #1 sticky_clear = 1'b1;
    @(posedge clk);
    #1 sticky_clear = 1'b0;
    repeat (3) @(posedge clk);
    if (sticky_fail != 0) fail("sticky fail survives the clear");
    if (wrapper_error != 0) fail("wrapper error survives the clear");
    running = 1'b0;

    if (case_errors == 0)
      $display(
          "PASS %s (%0d shifts, %0d failing shifts, %0d FAIL_LOG packets%s)",
          name,
          model.shift_count,
          model.fail_count,
          logs_seen,
          (results_seen != 0) ? $sformatf(
              ", %0d LBIST_RESULT packets", results_seen
          ) : ""
      );
    else $display("FAIL %s (%0d errors)", name, case_errors);
    errors += case_errors;
  endtask

  // Cases
  task automatic case_random(string name, int configs, int patterns, int max_frames, bit straddle,
                             int max_packet, int gap_permille, int ready, int error_permille = 40);
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    start_case();
    valid_gap_permille = gap_permille;
    ready_permille = ready;
    make_cores(max_frames, 0);
    for (int i = 0; i < configs; i++) begin
      random_config(700, max_frames, straddle, ids, cfgs, frames, frame_bits);
      send_config(ids, cfgs, 1'b1, frames, frame_bits, max_packet);
      send_patterns(patterns, error_permille, 900);
    end
    flush_stream(max_packet);
    $display("  %s: %0d packet words queued", name, items.size());
    finish_case(name);
  endtask

  // Active set changes between patterns on chains one bit apart
  task automatic case_active_set();
    host_cfg_t c;
    int length = 9;
    int frame_bits;
    start_case();
    valid_gap_permille = 200;
    for (int k = 0; k < NODES; k++) begin
      int lengths[] = new[CHANNELS];
      foreach (lengths[i]) lengths[i] = length + (k % 2) - (i % 2);
      cores[k] = new(CHANNELS, lengths);
      model.attach_core(k, cores[k].clone());
    end
    for (int round = 0; round < 4; round++) begin
      int ids[] = new[NODES];
      host_cfg_t cfgs[] = new[NODES];
      int cursor = 0;
      for (int k = 0; k < NODES; k++) begin
        c.active  = ((k + round) % 2 == 0) || (NODES == 1);
        c.compare = 1;
        c.width   = CHANNELS;
        c.offset  = cursor;
        c.length  = length + (k % 2);
        c.capture = 1 + (k + round) % 16;
        c.ce_mask = 32'hA5A5_5A5A >> round;
        cursor += 3 * CHANNELS;
        ids[k]  = k;
        cfgs[k] = c;
      end
      frame_bits = (cursor < BUS) ? BUS : cursor;
      send_config(ids, cfgs, round[0], length + 1, frame_bits + round, 5);
      send_patterns(2, 60, 1000);
    end
    flush_stream(5);
    finish_case("active_set_one_bit_chains");
  endtask

  // CONFIG right after a pattern deactivates a host with C = 16
  task automatic case_capture_config();
    host_cfg_t c;
    int ids[];
    host_cfg_t cfgs[];
    int cursor = 0;
    start_case();
    make_cores(6, 0);
    ids  = new[NODES];
    cfgs = new[NODES];
    for (int k = 0; k < NODES; k++) begin
      c.active  = 1;
      c.compare = 1;
      c.width   = 1;
      c.offset  = cursor;
      c.length  = 6;
      c.capture = (k == NODES - 1) ? 16 : 1;
      c.ce_mask = '1;
      cursor += 3;
      ids[k]  = k;
      cfgs[k] = c;
    end
    send_config(ids, cfgs, 1'b1, 6, (cursor < BUS) ? BUS : cursor, 64);
    send_patterns(1, 100, 1000);
    begin
      int one_id[] = new[1];
      host_cfg_t one_cfg[] = new[1];
      one_id[0] = NODES - 1;
      one_cfg[0] = cfgs[NODES-1];
      one_cfg[0].active = (NODES == 1);
      one_cfg[0].capture = 2;
      send_config(one_id, one_cfg, 1'b0, 6, (cursor < BUS) ? BUS : cursor, 64);
    end
    send_patterns(1, 100, 1000);
    flush_stream(64);
    finish_case("config_after_capture_16");
  endtask

  // Flip one bit of one copy for less than a cycle, so the next edge repairs it
  task automatic inject_upsets();
    cpn_node_cfg_t flipped;
    repeat (60) @(posedge clk);
    for (int i = 0; i < 12; i++) begin
      repeat ($urandom_range(5, 40)) @(posedge clk);
      @(negedge clk);
      flipped = dut.g_node[0].u_node.u_cfg.copy_a;
      flipped[$urandom_range(0, $bits(cpn_node_cfg_t)-1)] ^= 1'b1;
      force dut.g_node[0].u_node.u_cfg.copy_a = flipped;
      #1 release dut.g_node[0].u_node.u_cfg.copy_a;
      repeat ($urandom_range(5, 40)) @(posedge clk);
      @(negedge clk);
      flipped = dut.g_node[NODES-1].u_node.u_cfg.copy_c;
      flipped[$urandom_range(0, $bits(cpn_node_cfg_t)-1)] ^= 1'b1;
      force dut.g_node[NODES-1].u_node.u_cfg.copy_c = flipped;
      #1 release dut.g_node[NODES-1].u_node.u_cfg.copy_c;
    end
  endtask

  // Power up with every entry of the root's operation queue holding the end
  // marker of a refused CONFIG with a WIR change, which no push can make, hold
  // reset for 1 to 8 cycles, wait with no traffic, then stream as usual
  task automatic case_stale_queue();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    start_case();
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) dut.u_root.u_ops.entries[i] = {3'd2, {NET_PAYLOAD_W{1'b1}}};
    repeat ($urandom_range(1, 8)) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (50) @(posedge clk);
    make_cores(12, 0);
    random_config(1000, 12, 0, ids, cfgs, frames, frame_bits);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(2, 100, 900);
    flush_stream(16);
    finish_case("stale_queue_after_reset");
  endtask

  // Upsets in configuration copies while streaming
  task automatic case_upset();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    start_case();
    make_cores(40, 0);
    random_config(1000, 40, 1, ids, cfgs, frames, frame_bits);
    frames = 40;
    foreach (cfgs[k]) cfgs[k].length = 20 + k % 20;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 32);
    send_patterns(6, 20, 900);
    flush_stream(32);
    fork
      inject_upsets();
    join_none
    finish_case("upset_while_streaming");
  endtask

  // Every host overflows its log in one pattern
  task automatic case_overflow(bit mailbox);
    host_cfg_t c;
    int ids[];
    host_cfg_t cfgs[];
    int cursor = 0;
    int frames = DEPTH + 3;
    start_case();
    if (mailbox) log_route = DEST_MAILBOX;
    model.route_mailbox = mailbox;
    ready_permille = 700;
    make_cores(frames, 1);
    ids  = new[NODES];
    cfgs = new[NODES];
    for (int k = 0; k < NODES; k++) begin
      c.active  = 1;
      c.compare = 1;
      c.width   = CHANNELS;
      c.offset  = cursor;
      c.length  = frames;
      c.capture = 1 + k % 4;
      c.ce_mask = '0;
      cursor += 3 * CHANNELS;
      ids[k]  = k;
      cfgs[k] = c;
    end
    send_config(ids, cfgs, 1'b1, frames, (cursor < BUS) ? BUS : cursor, 1024);
    send_patterns(3, 1000, 1000);
    flush_stream(1024);
    finish_case(mailbox ? "log_overflow_every_host_mailbox" : "log_overflow_every_host_port");
  endtask

  // Configuration errors and record rules
  task automatic case_config_rules();
    host_cfg_t c;
    int ids[];
    host_cfg_t cfgs[];
    start_case();
    make_cores(12, 0);
    ids  = new[NODES + 2];
    cfgs = new[NODES + 2];
    for (int k = 0; k < NODES; k++) begin
      c.active = 1;
      c.compare = (k % 2 == 0);
      c.width = 1 + k % CHANNELS;
      c.offset = 3 * MAX_CH * k;
      c.length = (k == 0) ? 9 : 4;
      c.capture = 3;
      c.ce_mask = 32'h1;
      ids[k] = k;
      cfgs[k] = c;
    end
    // Later record for node 0 wins; an out-of-range node is ignored
    ids[NODES] = 0;
    cfgs[NODES] = cfgs[0];
    cfgs[NODES].length = 12;
    ids[NODES+1] = 63;
    cfgs[NODES+1] = cfgs[0];
    if (NODES == 64) ids[NODES+1] = 0;
    send_config(ids, cfgs, 1'b1, 5, 3 * MAX_CH * NODES - 2, 8);
    send_patterns(3, 50, 800);
    flush_stream(8);
    finish_case("config_rules_and_errors");
  endtask

  // Reset in the middle of traffic, then a clean case right after
  task automatic case_reset_mid_traffic();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    start_case();
    ready_permille = 500;
    make_cores(30, 0);
    random_config(1000, 30, 1, ids, cfgs, frames, frame_bits);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(6, 300, 900);
    flush_stream(16);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    case_random("after_reset_mid_traffic", 2, 3, 20, 1, 9, 100, 800);
  endtask

  // Long pattern at full rate
  task automatic case_throughput();
    host_cfg_t c;
    int ids[] = new[NODES];
    host_cfg_t cfgs[] = new[NODES];
    int frames = 2000;
    start_case();
    make_cores(frames, 0);
    for (int k = 0; k < NODES; k++) begin
      c.active = 1;
      c.compare = 0;
      c.width = 1;
      c.offset = k % 32;
      c.length = frames;
      c.capture = 16;
      c.ce_mask = '1;
      ids[k] = k;
      cfgs[k] = c;
    end
    send_config(ids, cfgs, 1'b1, frames, 32, 1024);
    send_patterns(4, 0, 0);
    flush_stream(1024);
    finish_case("throughput_long_patterns");
    begin
      real rate = real'(accepted_words) / real'(last_accept - first_accept + 1);
      real ideal = real'(BUS) / 32.0;
      $display(
          "  throughput: %0d payload words in %0d cycles, %.3f words per cycle (%.1f%% of B/32)",
          accepted_words, last_accept - first_accept + 1, rate, 100.0 * rate / ideal);
      if (rate < 0.98 * ideal) begin
        $display("FAIL throughput_rate");
        errors++;
      end else begin
        $display("PASS throughput_rate");
      end
    end
  endtask

  // Configuration with at least two payload words per pattern
  task automatic abort_config(int max_packet);
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    random_config(800, 12, 1, ids, cfgs, frames, frame_bits);
    frames = 12 + $urandom_range(0, 8);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, max_packet);
  endtask

  // Abort partly sent patterns, then check every bit of the patterns after them
  task automatic case_abort_mid_pattern();
    start_case();
    valid_gap_permille = 300;
    ready_permille = 800;
    make_cores(12, 0);
    abort_config(5);
    send_patterns(2, 60, 900);
    send_aborted_pattern($urandom_range(1, model.pattern_words() - 1), 60, 5);
    send_patterns(2, 60, 900);
    send_aborted_pattern(1, 60, 3);
    send_patterns(1, 60, 900);

    // A CONFIG is taken right after an abort
    send_aborted_pattern($urandom_range(1, model.pattern_words() - 1), 60, 7);
    abort_config(5);
    send_patterns(2, 60, 900);
    flush_stream(5);
    finish_case("abort_mid_pattern");
  endtask

  // Aborts with no pattern partly sent change nothing
  task automatic case_abort_idle();
    start_case();
    make_cores(12, 0);
    add_abort();
    abort_config(6);
    add_abort();
    send_patterns(2, 80, 900);
    flush_stream(6);
    add_abort();
    send_patterns(2, 80, 900);
    flush_stream(6);
    add_abort();
    add_abort();
    send_patterns(1, 80, 900);
    flush_stream(6);
    finish_case("abort_with_no_partial_pattern");
  endtask

  // Abort with only the pattern's last word missing, so no capture marker
  task automatic case_abort_before_capture();
    start_case();
    valid_gap_permille = 100;
    make_cores(12, 0);
    abort_config(64);
    for (int i = 0; i < 3; i++) begin
      send_patterns(1, 80, 900);
      send_aborted_pattern(model.pattern_words() - 1, 80, 64);
    end
    send_patterns(2, 80, 900);
    flush_stream(64);
    finish_case("abort_before_capture_marker");
  endtask

  // Stop the stream inside a pattern and time net_drained from the last word
  task automatic case_drained_mid_pattern();
    bit [31:0] words[$];
    int stops[$];
    int next = 0;
    int margin = NODES + DRAIN_EDGES;
    start_case();
    valid_gap_permille = 200;
    make_cores(12, 0);
    abort_config(4);
    send_patterns(1, 80, 900);
    flush_stream(4);
    model.make_pattern(80, 900, words);
    stops   = '{1, words.size() / 2, words.size() - 1};
    running = 1'b1;
    foreach (stops[i]) begin
      longint limit = cycle + CASE_CYCLES;
      longint rise;
      for (; next < stops[i]; next++) stream.push_back('{words[next], 1'b1});
      flush_stream(4);
      while (items.size() != 0 && cycle < limit) @(negedge clk);
      @(negedge clk);
      while (!net_drained && cycle < limit) @(negedge clk);
      rise = cycle;
      if (rise - last_accept < longint'(margin))
        fail($sformatf(
             "net_drained rose %0d edges after the last word, expected at least %0d",
             rise - last_accept,
             margin
             ));
      else if (rise - last_accept > longint'(margin + 64))
        fail($sformatf("net_drained rose only %0d edges after the last word", rise - last_accept));
      $display("  drained_mid_pattern: stop after word %0d, net_drained %0d edges after it",
               stops[i], rise - last_accept);
    end
    for (; next < words.size(); next++) stream.push_back('{words[next], next != words.size() - 1});
    send_patterns(1, 80, 900);
    flush_stream(4);
    finish_case("net_drained_mid_pattern");
  endtask

  // Logic BIST cases

  // Configuration with every host active and short chains
  task automatic lbist_setup(int active_permille, int max_frames);
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    make_cores(max_frames, 0);
    random_config(active_permille, max_frames, 0, ids, cfgs, frames, frame_bits);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
  endtask

  function automatic void active_hosts(ref int hosts[$]);
    hosts = {};
    for (int k = 0; k < NODES; k++) if (model.host[k].active) hosts.push_back(k);
  endfunction

  // A few active hosts, always with the last node when it is active
  function automatic void pick_hosts(int count, ref int hosts[$], ref bit fails[$]);
    int active[$];
    bit chosen[] = new[NODES];
    active_hosts(active);
    active.shuffle();
    for (int i = 0; i < active.size() && i < count; i++) chosen[active[i]] = 1;
    if (model.host[NODES-1].active) chosen[NODES-1] = 1;
    hosts = {};
    fails = {};
    for (int k = 0; k < NODES; k++) begin
      if (chosen[k]) begin
        hosts.push_back(k);
        fails.push_back($urandom_range(0, 2) == 0);
      end
    end
  endfunction

  function automatic void report_latency(string name);
    longint later = (last_run_shift > start_cycle + NODES) ? last_run_shift : start_cycle + NODES;
    if (result_cycle < 0) begin
      fail("no LBIST_RESULT of the run was offered");
      return;
    end
    if (log_before_run >= later) begin
      $display("  %s: LBIST_RESULT waited for a FAIL_LOG, latency not measured", name);
      return;
    end
    $display(
        "  %s: START to net_lbist_run falling %0d cycles, last shift or START at the last node to the first LBIST_RESULT word %0d cycles",
        name, run_fall_cycle - start_cycle, result_cycle - later);
    if (result_cycle - later > longint'(LBIST_RESULT_CYCLES))
      fail($sformatf(
           "LBIST_RESULT offered %0d cycles after the run ended, budget %0d",
           result_cycle - later,
           LBIST_RESULT_CYCLES
           ));
  endfunction

  // A run after failing patterns, STREAM at once behind it, and a result read
  task automatic case_lbist_run(bit mailbox);
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    if (mailbox) log_route = DEST_MAILBOX;
    model.route_mailbox = mailbox;
    valid_gap_permille  = 100;
    lbist_setup(1000, 24);
    send_patterns(3, 150, 900);
    flush_stream(16);
    pick_hosts(3, hosts, fails);
    run = send_lbist(3, hosts, fails);
    send_patterns(2, 150, 900);
    flush_stream(16);
    add_read(mailbox ? DEST_PORT : DEST_MAILBOX);
    finish_case(mailbox ? "lbist_run_mailbox" : "lbist_run_port");
    report_latency(mailbox ? "lbist_run_mailbox" : "lbist_run_port");
  endtask

  // A run at the last node alone, then STREAM and a read at once
  task automatic case_lbist_last_node();
    int hosts[$] = '{NODES - 1};
    bit fails[$] = '{1'b0};
    lbist_run_t run;
    int one_id[] = '{NODES - 1};
    host_cfg_t one_cfg[];
    start_case();
    lbist_setup(1000, 6);
    send_patterns(1, 0, 900);

    // Shorten the last host to one shift and a one-cycle window
    one_cfg = new[1];
    one_cfg[0] = model.host[NODES-1];
    one_cfg[0].length = 1;
    one_cfg[0].capture = 1;
    send_config(one_id, one_cfg, 1'b0, model.frames, model.frame_bits, 8);
    run = send_lbist(1, hosts, fails);
    send_patterns(2, 100, 900);
    flush_stream(8);
    add_read(DEST_PORT);
    finish_case("lbist_last_node_then_stream");
    report_latency("lbist_last_node_then_stream");
  endtask

  // Every refusal of the root's checks sends CANCEL and changes nothing
  task automatic case_lbist_refuse();
    int hosts[$];
    int active[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    lbist_setup(600, 8);
    pick_hosts(2, hosts, fails);
    run = send_lbist(2, hosts, fails);
    active_hosts(active);

    // A zero seed in the last record
    run = send_lbist(2, hosts, fails, 1, 0, 0, hosts.size() - 1);
    // One record more and one fewer than the map names
    run = send_lbist(2, hosts, fails, 1, 0, 3);
    if (hosts.size() > 1) run = send_lbist(2, hosts, fails, 1, 0, -3);
    // An empty map with one record
    begin
      int none[$];
      bit none_fails[$];
      run = send_lbist(2, none, none_fails, 1, 0, 3);
    end
    // A host that is not active, and one beyond the node count
    for (int k = 0; k < NODES; k++) begin
      if (!model.host[k].active) begin
        int bad[$] = '{k};
        bit bad_fails[$] = '{1'b0};
        run = send_lbist(2, bad, bad_fails, 1);
        break;
      end
    end
    if (NODES < MAX_NODES) begin
      int bad[$] = '{active[0], NODES};
      bit bad_fails[$] = '{1'b0, 1'b0};
      run = send_lbist(2, bad, bad_fails, 1);
    end
    add_read(DEST_PORT);
    send_patterns(2, 100, 900);
    flush_stream(8);
    finish_case("lbist_refused_by_root");
  endtask

  // Abort in place of START, then in the middle of a run, then a clean run
  task automatic case_lbist_abort();
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    valid_gap_permille = 0;
    lbist_setup(1000, 8);
    send_patterns(1, 100, 900);
    flush_stream(8);
    active_hosts(hosts);
    fails = {};
    foreach (hosts[j]) fails.push_back(1'b1);
    run = send_lbist(2, hosts, fails, 0, 1);
    add_abort();
    run_to_quiet();
    if (run.started) fail("START left the root after an abort in its place");
    run = send_lbist(3, hosts, fails, 0, 1);
    add_abort($urandom_range(3, 30));
    run_to_quiet();
    $display("  lbist_abort: abort marker %0d cycles after START", abort_cycle - start_cycle);
    pick_hosts(2, hosts, fails);
    run = send_lbist(2, hosts, fails);
    send_patterns(2, 100, 900);
    flush_stream(8);
    add_read(DEST_MAILBOX);
    finish_case("lbist_abort_before_and_after_start");
  endtask

  // Abort a long run once the chain has drained behind its START
  task automatic case_lbist_abort_drained();
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    lbist_setup(1000, 4);
    active_hosts(hosts);
    fails = {};
    foreach (hosts[j]) fails.push_back(1'b0);
    run = send_lbist(40, hosts, fails, 0, 1);
    add_abort(NODES + DRAIN_EDGES + 4);
    add_read(DEST_PORT);
    finish_case("lbist_abort_after_drain");
  endtask

  // Reads with no run, and a run whose START waits for a read held by the egress
  task automatic case_lbist_read();
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    add_read(DEST_PORT);
    add_read(DEST_MAILBOX);
    lbist_setup(1000, 5);
    active_hosts(hosts);
    fails = {};
    foreach (hosts[j]) fails.push_back($urandom_range(0, 1));
    run = send_lbist(1, hosts, fails);
    add_read(DEST_PORT);
    run_to_quiet();

    // Stall the egress so that a long read holds the next START back
    add_ready(0);
    add_read(DEST_MAILBOX);
    run = send_lbist(1, hosts, fails);
    add_ready(1000);
    add_read(DEST_PORT);
    finish_case("lbist_result_reads");
  endtask

  // Abort a run before its START while the egress holds a result read of the
  // last host back: the read must still report that host's kept result
  task automatic case_lbist_abort_during_read();
    int hosts[$];
    bit fails[$];
    int last[$] = '{NODES - 1};
    bit last_fails[$] = '{1'b0};
    lbist_run_t run;
    start_case();
    lbist_setup(1000, 5);
    active_hosts(hosts);
    fails = {};
    foreach (hosts[j]) fails.push_back($urandom_range(0, 1));
    if (hosts[hosts.size()-1] != NODES - 1) fail("the last node is not active");
    run = send_lbist(1, hosts, fails);
    run_to_quiet();

    // Stall the egress, fill the merger's output queue of 15 words with
    // whole reads, and take one more read that stops before the last host
    add_ready(0);
    repeat (15 / (1 + 2 * hosts.size())) add_read(DEST_PORT);
    add_read(DEST_MAILBOX);
    run = send_lbist(2, last, last_fails, 0, 1);
    add_abort();
    begin
      longint limit = cycle + CASE_CYCLES;
      while (items.size() != 0 && cycle < limit) @(posedge clk);
    end
    repeat (NODES + 40) @(posedge clk);
    ready_permille = 1000;
    finish_case("lbist_abort_during_read");
  endtask

  // START right behind failing patterns, while the merger still reads their
  // logs, once with the egress ready and once stalling at random
  task automatic case_lbist_start_behind_logs();
    host_cfg_t c;
    int ids[] = new[NODES];
    host_cfg_t cfgs[] = new[NODES];
    int hosts[$];
    bit fails[$];
    int cursor = 0;
    int frames = DEPTH + 3;
    lbist_run_t run;
    start_case();
    make_cores(frames, 1);

    // Fill every host's log in every pattern, with the longest gap
    for (int k = 0; k < NODES; k++) begin
      c.active  = 1;
      c.compare = 1;
      c.width   = CHANNELS;
      c.offset  = cursor;
      c.length  = frames;
      c.capture = 16;
      c.ce_mask = '1;
      cursor += 3 * CHANNELS;
      ids[k]  = k;
      cfgs[k] = c;
    end
    send_config(ids, cfgs, 1'b1, frames, (cursor < BUS) ? BUS : cursor, 64);
    active_hosts(hosts);
    foreach (hosts[j]) fails.push_back(j % 2 == 0);

    // Queue the LBIST packet at once behind the last pattern word
    for (int round = 0; round < 2; round++) begin
      ready_permille = (round == 0) ? 1000 : 500;
      send_patterns(2, 1000, 1000);
      flush_stream(64);
      run = send_lbist(2, hosts, fails);
      run_to_quiet();
    end
    $display("  lbist_start_behind_fail_logs: %0d START cycles checked, %0d with FAIL_LOG packets still due",
             start_checks, starts_behind_logs);
    if (start_checks != 2) fail($sformatf("%0d of 2 START cycles checked", start_checks));
    if (starts_behind_logs != 2)
      fail($sformatf("%0d of 2 runs started behind a FAIL_LOG", starts_behind_logs));
    finish_case("lbist_start_behind_fail_logs");
  endtask

  // Reset in the middle of a run, then a read and a run right after it
  task automatic case_lbist_reset();
    bit ended;
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    lbist_setup(1000, 24);
    active_hosts(hosts);
    fails = {};
    foreach (hosts[j]) fails.push_back(1'b0);
    run = send_lbist(4, hosts, fails);
    begin
      longint limit = cycle + CASE_CYCLES;
      while (!dut.u_root.u_lbist.launched && cycle < limit) @(posedge clk);
    end
    repeat (NODES + 12) @(posedge clk);
    ended = !net_lbist_run;
    start_case();
    if (ended) fail("the run ended before the reset");
    add_read(DEST_PORT);
    lbist_setup(1000, 8);
    pick_hosts(2, hosts, fails);
    run = send_lbist(2, hosts, fails);
    add_read(DEST_MAILBOX);
    finish_case("lbist_reset_mid_run");
  endtask

  // Wrapper instructions of the specification
  localparam int WS_BYPASS_OP = 0;
  localparam int WS_CLAMP_OP = 4;
  localparam int WS_SAFE_OP = 5;
  localparam int WP_EXTEST_OP = 6;
  localparam int WP_INTEST_OP = 7;

  function automatic int pick(int choices[$]);
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  // Append one record to a CONFIG's records
  function automatic void add_record(ref int ids[], ref host_cfg_t cfgs[], input int id,
                                     host_cfg_t c, int position);
    int n = ids.size();
    ids  = new[n + 1] (ids);
    cfgs = new[n + 1] (cfgs);
    for (int j = n; j > position; j--) begin
      ids[j]  = ids[j-1];
      cfgs[j] = cfgs[j-1];
    end
    ids[position]  = id;
    cfgs[position] = c;
  endfunction

  // Record that breaks one rule of the root's CONFIG check
  function automatic host_cfg_t bad_record(host_cfg_t base, int rule);
    host_cfg_t c = base;
    c.active = 1;
    c.width = 1;
    c.capture = $urandom_range(2, 16);
    c.compressed = 0;
    case (rule)
      0: c.instruction = $urandom_range(8, 15);
      1: begin
        c.instruction = pick('{1, 2, 3, 6, 7});
        c.capture = 1;
      end
      2: begin
        c.instruction = pick('{1, 2, 3});
        c.width = $urandom_range(2, 32);
      end
      default: begin
        c.instruction = pick('{1, 2, 3});
        c.compressed  = 1;
        c.inputs_log2 = $urandom_range(0, 3);
      end
    endcase
    return c;
  endfunction

  // CONFIGs refused for each rule, each followed by patterns that must run
  // under the configuration before it; then records at the edges of the rules
  task automatic case_wrapper_refusals();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    start_case();
    check_root = 1;
    make_cores(12, 0);
    random_config(800, 12, 0, ids, cfgs, frames, frame_bits);
    cfgs[0].instruction = WS_CLAMP_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(2, 100, 900);

    // One bad record among records that would change every node, its
    // instruction included, and the next pattern in the old configuration
    for (int rule = 0; rule < 5; rule++) begin
      int new_ids[];
      host_cfg_t new_cfgs[];
      int new_frames;
      int new_bits;
      int id;
      random_config(500, 12, 0, new_ids, new_cfgs, new_frames, new_bits);
      foreach (new_cfgs[j]) new_cfgs[j].instruction = pick('{WS_BYPASS_OP, WS_SAFE_OP});
      // The last rule puts an unlisted opcode on a node the network does not have
      id = (rule == 4 && NODES < MAX_NODES) ? $urandom_range(NODES, MAX_NODES - 1) :
          $urandom_range(0, NODES - 1);
      add_record(new_ids, new_cfgs, id, bad_record(new_cfgs[0], rule % 4), $urandom_range(
                 0, new_ids.size()));
      send_config(new_ids, new_cfgs, 1'b1, new_frames, new_bits, 16);
      if (!model.last_refused) fail($sformatf("rule %0d: the model accepts the CONFIG", rule));
      send_patterns(1, 100, 900);
    end

    // A bad opcode in an incomplete trailing record is ignored
    begin
      bit [31:0] words[$];
      bit partial[$];
      foreach (cfgs[j]) cfgs[j].instruction = WS_BYPASS_OP;
      flush_stream(16);
      model.config_words(ids, cfgs, 1'b1, frames, frame_bits, words);
      words.push_back(32'(NODES - 1) | (32'd1 << 8));
      words.push_back(32'($urandom_range(8, 15)) << 24);
      add_packet(PKT_CONFIG, words, partial, model.any_active());
      ends_due.push_back({1'b0, model.last_wir_change});
      send_patterns(1, 100, 900);
    end

    // A test instruction with C = 2 and serial instructions of one plain
    // channel are accepted
    foreach (cfgs[j]) begin
      cfgs[j].instruction = WP_EXTEST_OP;
      cfgs[j].capture = 2;
      cfgs[j].compressed = 0;
    end
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(2, 100, 900);
    foreach (cfgs[j]) begin
      cfgs[j].instruction = pick('{1, 2, 3});
      cfgs[j].width = 1;
      cfgs[j].active = 0;
    end
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    if (model.last_refused) fail("the model refuses serial records of one channel");
    flush_stream(16);
    run_to_quiet();
    if (cancel_markers_seen != 5)
      fail($sformatf("%0d cancel end markers, expected 5", cancel_markers_seen));
    finish_case("wrapper_config_refusals");
  endtask

  // Instruction changes: the WIR gap after each, back to back, at an
  // inactive node, none for a CONFIG that keeps every instruction, and an
  // LBIST right behind one
  task automatic case_wrapper_wir_gap();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    check_root = 1;
    valid_gap_permille = 0;
    make_cores(10, 0);
    random_config(1000, 10, 0, ids, cfgs, frames, frame_bits);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(1, 100, 900);

    // Two instruction changes back to back, then one at an inactive node
    cfgs[NODES-1].instruction = WS_CLAMP_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    cfgs[0].instruction = WS_SAFE_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(2, 100, 900);
    cfgs[0].active = 0;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    cfgs[0].instruction = WS_CLAMP_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(1, 100, 900);

    // No change: other lengths, and a two-word CONFIG that clears the rest
    foreach (cfgs[j]) cfgs[j].length = $urandom_range(1, frames);
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(1, 100, 900);
    begin
      int none[];
      host_cfg_t none_cfgs[];
      send_config(none, none_cfgs, 1'b1, frames, frame_bits, 16);
      cfgs[0].active = 1;
      send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    end
    send_patterns(1, 100, 900);

    // An LBIST right behind an instruction change
    cfgs[NODES-1].instruction = WS_SAFE_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    flush_stream(16);
    pick_hosts(2, hosts, fails);
    run = send_lbist(2, hosts, fails);
    send_patterns(1, 100, 900);
    flush_stream(16);
    add_read(DEST_PORT);
    run_to_quiet();
    if (wir_gaps_seen != 4) fail($sformatf("%0d WIR gaps, expected 4", wir_gaps_seen));
    finish_case("wrapper_wir_gap");
  endtask

  // Patterns with hosts under parallel test instructions among bare ones:
  // the gap grows by N - 1 and every such window opens at once. Then an
  // LBIST naming a host under a serial instruction is refused.
  task automatic case_wrapper_test_gap();
    int ids[];
    host_cfg_t cfgs[];
    int frames;
    int frame_bits;
    int hosts[$];
    bit fails[$];
    lbist_run_t run;
    start_case();
    check_root = 1;
    make_cores(10, 0);
    random_config(1000, 10, 0, ids, cfgs, frames, frame_bits);
    foreach (cfgs[j]) begin
      if ($urandom_range(0, 1) == 0 || j == 0 || j == NODES - 1) begin
        cfgs[j].instruction = pick('{WP_EXTEST_OP, WP_INTEST_OP});
        if (cfgs[j].capture < 2) cfgs[j].capture = 2;
      end
    end
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(3, 100, 900);

    // The same hosts back under functional instructions keep the plain gap
    foreach (cfgs[j]) if (cfgs[j].instruction != WS_BYPASS_OP) cfgs[j].instruction = WS_SAFE_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(1, 100, 900);

    // A host under a serial instruction has no channel for logic BIST
    cfgs[0].instruction = pick('{1, 2, 3});
    cfgs[0].width = 1;
    cfgs[0].compressed = 0;
    cfgs[0].capture = 2;
    cfgs[0].active = 1;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    flush_stream(16);
    hosts = '{0};
    fails = '{1'b0};
    run   = send_lbist(2, hosts, fails, 1);
    if (NODES > 1) begin
      hosts = '{0, NODES - 1};
      fails = '{1'b0, 1'b0};
      run   = send_lbist(2, hosts, fails, 1);
    end
    cfgs[0].instruction = WS_BYPASS_OP;
    send_config(ids, cfgs, 1'b1, frames, frame_bits, 16);
    send_patterns(1, 100, 900);
    flush_stream(16);
    run_to_quiet();
    if (grown_gaps_seen != 3) fail($sformatf("%0d grown gaps, expected 3", grown_gaps_seen));
    finish_case("wrapper_test_gap");
  endtask

  initial begin
    int seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    timing_state = 32'h1234_5678 ^ seed;
    errors = 0;
    cycle = 0;
    $display("scan network testbench: %0d nodes, B = %0d, %0d channels, log depth %0d, seed %0d",
             NODES, BUS, CHANNELS, DEPTH, seed);
    if (!$value$plusargs("case=%s", only)) only = "all";
    if (only == "all" || only == "stale") case_stale_queue();
    if (only == "all" || only == "random") case_random("random_patterns", 3, 4, 24, 0, 40, 0, 1000);
    if (only == "all" || only == "straddle")
      case_random("straddle_words_and_packets", 3, 4, 30, 1, 7, 300, 600);
    if (only == "all" || only == "slow")
      case_random("short_patterns_slow_egress", 2, 12, 3, 0, 40, 0, 80, 300);
    if (only == "all" || only == "active") case_active_set();
    if (only == "all" || only == "capture") case_capture_config();
    if (only == "all" || only == "upset") case_upset();
    if (only == "all" || only == "overflow") case_overflow(0);
    if (only == "all" || only == "overflow") case_overflow(1);
    if (only == "all" || only == "rules") case_config_rules();
    if (only == "all" || only == "reset") case_reset_mid_traffic();
    if (only == "all" || only == "abort") case_abort_mid_pattern();
    if (only == "all" || only == "abort") case_abort_idle();
    if (only == "all" || only == "abort") case_abort_before_capture();
    if (only == "all" || only == "drained") case_drained_mid_pattern();
    if (only == "all" || only == "throughput") case_throughput();
    if (only == "all" || only == "lbist") case_lbist_run(0);
    if (only == "all" || only == "lbist") case_lbist_run(1);
    if (only == "all" || only == "lbist") case_lbist_last_node();
    if (only == "all" || only == "lbist") case_lbist_refuse();
    if (only == "all" || only == "lbist") case_lbist_abort();
    if (only == "all" || only == "lbist") case_lbist_read();
    if (only == "all" || only == "lbist") case_lbist_reset();
    if (only == "all" || only == "lbist") case_lbist_abort_during_read();
    if (only == "all" || only == "lbist") case_lbist_abort_drained();
    if (only == "all" || only == "lbist_start") case_lbist_start_behind_logs();
    if (only == "all" || only == "wrapper") case_wrapper_refusals();
    if (only == "all" || only == "wrapper") case_wrapper_wir_gap();
    if (only == "all" || only == "wrapper") case_wrapper_test_gap();
    if (only == "all" || only == "stale") case_stale_queue();
    $display("scan network testbench done: %0d errors", errors);
    if (errors != 0) $fatal(1, "scan network testbench failed");
    $finish;
  end

endmodule
