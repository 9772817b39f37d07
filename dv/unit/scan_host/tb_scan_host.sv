// Scan host testbench

`timescale 1ns / 1ps

`ifndef TB_BUS
`define TB_BUS 32
`endif
`ifndef TB_CHANNELS
`define TB_CHANNELS 32
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 4
`endif
`ifndef TB_INDEX
`define TB_INDEX 5
`endif
`ifndef TB_NODES
`define TB_NODES 6
`endif

module tb_scan_host;
  import cpn_pkg::*;
  import scan_model_pkg::*;
  import tb_prpg_pkg::prpg_step;
  import tb_prpg_pkg::misr_step;
  import tb_prpg_pkg::phase_bit;
  import tb_prpg_pkg::decompress_step;

  localparam int BUS = `TB_BUS;
  localparam int CHANNELS = `TB_CHANNELS;
  localparam int DEPTH = `TB_DEPTH;
  localparam int INDEX = `TB_INDEX;
  localparam int NODES = `TB_NODES;
  localparam int HOST_LATENCY = 2;
  // Cycles by which a test instruction delays the capture window
  localparam int WINDOW_DELAY = NODES - 1 - INDEX;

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

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  cpn_net_bus_t                          bus = '0;
  cpn_node_cfg_t                         cfg = '0;
  logic                                  sticky_clear = 1'b0;
  logic                                  sticky_fail;
  logic          [MAX_CHANNELS-1:0]      scan_in;
  logic                                  scan_shift;
  logic                                  scan_capture;
  logic          [MAX_CHANNELS-1:0]      scan_ce;
  logic          [MAX_CHANNELS-1:0]      scan_out = '0;
  cpn_log_req_t                          log_req = '0;
  logic          [      WORD_W-1:0]      log_word;
  logic          [             1:0][4:0] log_count;
  logic                                  lbist_busy;
  logic                                  wsi;
  logic                                  wso = 1'b0;
  logic                                  select_wir;
  logic                                  shift_wr;
  logic                                  capture_wr;
  logic                                  update_wr;
  logic                                  wrapper_error;

  always #5 clk = !clk;

  cpn_scan_host #(
      .CFG  (CFG),
      .INDEX(INDEX)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .bus         (bus),
      .cfg         (cfg),
      .sticky_clear(sticky_clear),
      .sticky_fail (sticky_fail),
      .scan_in     (scan_in),
      .scan_shift  (scan_shift),
      .scan_capture(scan_capture),
      .scan_ce     (scan_ce),
      .scan_out     (scan_out),
      .wsi          (wsi),
      .wso          (wso),
      .select_wir   (select_wir),
      .shift_wr     (shift_wr),
      .capture_wr   (capture_wr),
      .update_wr    (update_wr),
      .wrapper_error(wrapper_error),
      .log_req     (log_req),
      .log_word    (log_word),
      .log_count   (log_count),
      .lbist_busy  (lbist_busy)
  );

  net_model_t         model;
  core_t              core;
  longint             cycle;
  int                 errors;
  int                 case_errors;
  longint             shift_due       [$];
  longint             window_due;
  int                 window_length;
  bit          [31:0] sample_in;
  bit                 sample_shift;
  bit                 sample_capture;
  bit          [31:0] sample_ce;
  int                 bubble_permille;
  int unsigned        timing_state;
  bit          [31:0] held_in;

  localparam int RUN_IDLE = 2;
  localparam int BUSY_LIMIT = 4;

  typedef struct {
    bit        shift;
    bit        capture;
    bit [31:0] scan_in;
    bit [31:0] ce;
  } port_t;

  typedef struct {
    bit [31:0] signature;
    int        patterns;
    int        shifts;
  } run_outcome_t;

  bit     lbist_mode;
  bit     serial_mode;
  bit     test_mode;
  // A run's window is not shaped, so its configuration takes C as given
  bit     run_cfg;
  longint run_first;
  port_t  run_ports       [$];
  int     run_shifts;
  int     run_count;
  int     run_shift_total;
  longint run_shift_first;
  longint run_shift_last;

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

  // Behavioral core
  always @(negedge clk) begin
    sample_in = scan_in;
    sample_shift = scan_shift;
    sample_capture = scan_capture;
    sample_ce = scan_ce;
  end

  always @(posedge clk) begin
    #1;
    if (core != null && rst_n && !serial_mode) begin
      if (sample_shift) core.shift(sample_in, sample_ce);
      if (sample_capture) core.capture(sample_ce);
    end
    scan_out = (core != null) ? core.outputs() : '0;
    // Under a serial instruction channel 0 of scan_out must be ignored
    if (serial_mode) scan_out[0] = !scan_out[0];
  end

  // Check strobes, their content and their cycle
  always @(negedge clk) begin
    event_t ev;
    if (rst_n && model != null && !lbist_mode) begin
      if (scan_shift && scan_capture) fail("shift inside the capture window");
      if (serial_mode && scan_shift) fail("scan_shift under a serial instruction");
      if (!serial_mode && shift_wr && !select_wir) fail("shift_wr outside a serial instruction");
      if (scan_shift || (shift_wr && !select_wir)) begin
        if (model.events[0].size() == 0 || model.events[0][0].kind != EV_SHIFT)
          fail("unexpected shift");
        else begin
          ev = model.events[0].pop_front();
          if (serial_mode) begin
            if (wsi !== ev.scan_in[0] || scan_in !== '0 || scan_ce !== '0)
              fail($sformatf(
                   "pattern %0d serial shift %0d: wsi %0b scan_in %h ce %h, expected wsi %0b",
                   ev.pattern,
                   ev.index,
                   wsi,
                   scan_in,
                   scan_ce,
                   ev.scan_in[0]
                   ));
          end else if (scan_in !== ev.scan_in || scan_ce !== ev.ce)
            fail($sformatf(
                 "pattern %0d shift %0d: scan_in %h ce %h, expected %h ce %h",
                 ev.pattern,
                 ev.index,
                 scan_in,
                 scan_ce,
                 ev.scan_in,
                 ev.ce
                 ));
          if (shift_due.size() == 0) fail("shift without a completing word");
          else if (shift_due[0] != cycle)
            fail($sformatf("shift in cycle %0d, expected %0d", cycle, shift_due[0]));
          if (shift_due.size() != 0) void'(shift_due.pop_front());
        end
      end
      if (test_mode) begin
        check_test_window();
      end else if (scan_capture) begin
        if (model.events[0].size() == 0 || model.events[0][0].kind != EV_CAPTURE)
          fail("unexpected capture");
        else begin
          ev = model.events[0][0];
          if (window_length == 0 && cycle != window_due)
            fail($sformatf("window opens in cycle %0d, expected %0d", cycle, window_due));
          if (scan_ce !== ev.ce) fail($sformatf("capture ce %h, expected %h", scan_ce, ev.ce));
        end
        window_length++;
      end else if (window_length != 0) begin
        ev = model.events[0].pop_front();
        if (window_length != ev.capture)
          fail($sformatf("window of %0d cycles, expected %0d", window_length, ev.capture));
        window_length = 0;
      end
      if (!scan_shift && !scan_capture && scan_ce != 0) fail("ce outside shift and capture");
      if (!scan_shift && !(shift_wr && !select_wir) && scan_in !== held_in)
        fail($sformatf("scan_in %h between shifts, held value %h", scan_in, held_in));
    end
    if (!rst_n) held_in = '0;
    else if (scan_shift || (shift_wr && !select_wir)) held_in = scan_in;
  end


  // Wrapper serial port: the plan holds what the host must drive in a cycle
  typedef struct packed {
    bit select;
    bit shift;
    bit capture;
    bit update;
    bit wsi;
    bit mismatch;
    bit window_update;
    bit window_capture;
  } wsp_plan_t;

  wsp_plan_t        wsp_plan        [longint];
  bit        [ 3:0] tb_instruction;
  int               serial_capture;
  bit        [31:0] serial_mask;
  bit        [ 3:0] tb_loaded;
  bit        [ 3:0] wir_shift;
  bit        [ 3:0] wir_update;
  bit               wby;
  bit               flag_model;
  bit               held_wsi;
  bit        [31:0] window_ce;
  int               loads_seen;
  int               mismatches_seen;
  int               windows_seen;
  bit               sample_select;
  bit               sample_shift_wr;
  bit               sample_capture_wr;
  bit               sample_update_wr;
  bit               sample_wsi;

  // Behavioral wrapper: WIR, WBY, and under a serial instruction the WBR as
  // channel 0 of the core, captured once per capture_wr
  always @(negedge clk) begin
    sample_select = select_wir;
    sample_shift_wr = shift_wr;
    sample_capture_wr = capture_wr;
    sample_update_wr = update_wr;
    sample_wsi = wsi;
  end

  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      wir_shift  = '0;
      wir_update = WS_BYPASS;
      wby        = 1'b0;
    end else if (sample_select) begin
      if (sample_capture_wr) wir_shift = wir_update;
      if (sample_shift_wr) wir_shift = {sample_wsi, wir_shift[3:1]};
      if (sample_update_wr) wir_update = wir_shift;
    end else if (cpn_wir_serial(wir_update)) begin
      if (sample_shift_wr && core != null) core.shift(32'(sample_wsi), 32'h1);
      if (sample_capture_wr && core != null) core.capture(32'h1);
    end else begin
      if (sample_shift_wr) wby = sample_wsi;
      if (sample_capture_wr) wby = 1'b0;
    end
    if (select_wir) wso = wir_shift[0];
    else if (cpn_wir_serial(wir_update)) wso = (core != null) ? core.outputs() [0] : 1'b0;
    else wso = wby;
  end

  // Plan a WIR load for a configuration that takes effect in cycle c: the
  // readback of bit i is sampled at the edge ending c + 3 + i and found a cycle later
  function automatic void plan_load(longint c, bit [3:0] opcode, bit [3:0] previous,
                                    bit [3:0] held);
    wsp_plan_t entry = '0;
    entry.select = 1'b1;
    entry.capture = 1'b1;
    wsp_plan[c+2] = entry;
    for (int i = 0; i < 4; i++) begin
      entry = '0;
      entry.select = 1'b1;
      entry.shift = 1'b1;
      entry.wsi = opcode[i];
      wsp_plan[c+3+i] = entry;
    end
    entry = '0;
    entry.select = 1'b1;
    entry.update = 1'b1;
    wsp_plan[c+7] = entry;
    for (int i = 0; i < 4; i++) if (held[i] != previous[i]) wsp_plan[c+4+i].mismatch = 1'b1;
  endfunction

  // Plan the window of a capture marker at the host's input in cycle m under
  // a test instruction: update alone, then capture_wr with the first capture
  function automatic void plan_window(longint m, int capture);
    longint first = m + HOST_LATENCY + WINDOW_DELAY;
    wsp_plan[first].update = 1'b1;
    wsp_plan[first].window_update = 1'b1;
    if (capture >= 2) wsp_plan[first+1].capture = 1'b1;
    for (int j = 1; j < capture; j++) wsp_plan[first+j].window_capture = 1'b1;
  endfunction

  // Check scan_capture and scan_ce of a window under a test instruction
  function automatic void check_test_window();
    wsp_plan_t want = wsp_plan.exists(cycle) ? wsp_plan[cycle] : '0;
    if (scan_capture !== want.window_capture)
      fail($sformatf("scan_capture %0b, expected %0b under a test instruction", scan_capture,
                     want.window_capture));
    if (want.window_capture && scan_ce !== window_ce)
      fail($sformatf("window ce %h, expected %h", scan_ce, window_ce));
    if (want.window_update) begin
      windows_seen++;
      if (model.events[0].size() == 0 || model.events[0][0].kind != EV_CAPTURE)
        fail("update cycle of an unexpected window");
      else void'(model.events[0].pop_front());
    end
  endfunction

  // Check every WSP output and the wrapper-error flag in every cycle
  always @(negedge clk) begin
    wsp_plan_t want;
    if (!rst_n) begin
      flag_model = 1'b0;
      held_wsi   = 1'b0;
    end else if (model != null) begin
      want = wsp_plan.exists(cycle) ? wsp_plan[cycle] : '0;
      if (select_wir !== want.select || capture_wr !== want.capture || update_wr !== want.update)
        fail($sformatf(
             "WSP select %0b capture %0b update %0b, expected %0b %0b %0b",
             select_wir,
             capture_wr,
             update_wr,
             want.select,
             want.capture,
             want.update
             ));
      if (want.select && (shift_wr !== want.shift || (want.shift && wsi !== want.wsi)))
        fail($sformatf(
             "WIR load shift %0b wsi %0b, expected %0b %0b", shift_wr, wsi, want.shift, want.wsi));
      if (!shift_wr && wsi !== held_wsi) fail("wsi changed without a shift");
      if (shift_wr) held_wsi = wsi;
      if ((shift_wr || capture_wr || update_wr || select_wir) && lbist_busy)
        fail("WSP strobe during a logic BIST run");
      if (wrapper_error !== flag_model)
        fail($sformatf("wrapper_error %0b, expected %0b", wrapper_error, flag_model));
      if (want.mismatch) mismatches_seen++;
      flag_model = want.mismatch || (flag_model && !sticky_clear);
    end
  end

  // Apply a configuration as the node would; an instruction change loads
  // the WIR, and the root then sends nothing for WIR_GAP cycles. With
  // clear_at set, a sticky-fail clear reaches the host that many cycles on.
  task automatic apply_cfg(cpn_node_cfg_t c, int clear_at = -1);
    longint start = cycle;
    cfg = c;
    serial_mode = cpn_wir_serial(c.instruction);
    test_mode = cpn_wir_test(c.instruction);
    window_ce = c.capture_ce_mask & low_mask(CHANNELS);
    if (c.instruction != tb_loaded) begin
      plan_load(start, c.instruction, tb_loaded, wir_update);
      tb_loaded = c.instruction;
      loads_seen++;
      for (int i = 0; i <= WIR_GAP; i++) begin
        if (i == clear_at) sticky_clear = 1'b1;
        @(posedge clk);
        #1 sticky_clear = 1'b0;
      end
    end
  endtask

  // Drive one pattern as the network would, with random idle cycles. With
  // cut_words set, only that many payload words go out, then an abort marker
  // and the root's quiet cycles.
  task automatic drive_pattern(bit [31:0] words[$], int pattern, int cut_words = -1);
    int frames = model.frames;
    int frame_bits = model.frame_bits;
    int total = frames * frame_bits;
    int count = (cut_words < 0) ? (total + BUS - 1) / BUS : cut_words * 32 / BUS;
    host_cfg_t h = model.host[0];
    int size = model.slot_size(0);
    int complete_word[$];
    for (int f = 0; f < frames; f++) begin
      if (h.active && f >= frames - h.length && h.offset + size <= frame_bits &&
          (f * frame_bits + h.offset + size - 1) / BUS < count)
        complete_word.push_back((f * frame_bits + h.offset + size - 1) / BUS);
    end
    for (int w = 0; w < count; w++) begin
      cpn_net_data_t data;
      int bit_index = w * BUS;
      int pos = bit_index % frame_bits;
      while (timing_random(
          1000
      ) < bubble_permille) begin
        bus.kind = NET_IDLE;
        @(posedge clk);
        #1;
      end
      data = '0;
      data.first = (w == 0);
      data.bank = pattern[0];
      data.frames_left = SHIFT_W'(frames - 1 - bit_index / frame_bits);
      data.frame_pos = FRAME_W'(pos);
      data.split = 6'((frame_bits - pos < BUS) ? frame_bits - pos : BUS);
      for (int b = 0; b < BUS; b++) begin
        int i = bit_index + b;
        data.data[b] = (i < total) ? words[i/32][i%32] : 1'($urandom_range(0, 1));
      end
      bus.kind = NET_DATA;
      bus.payload = NET_PAYLOAD_W'(data);
      while (complete_word.size() != 0 && complete_word[0] == w) begin
        shift_due.push_back(cycle + HOST_LATENCY);
        void'(complete_word.pop_front());
      end
      @(posedge clk);
      #1;
    end
    bus.kind = NET_MARKER;
    if (cut_words < 0) begin
      bus.payload = NET_PAYLOAD_W'(cpn_net_marker_t
'{pattern_abort: 1'b0, pattern: PATTERN_W'(pattern)}
      );
      window_due = cycle + HOST_LATENCY;
      if (test_mode) plan_window(cycle, int'(cfg.capture_minus1) + 1);
    end else begin
      bus.payload = NET_PAYLOAD_W'(cpn_net_marker_t
'{pattern_abort: 1'b1, pattern: PATTERN_W'(pattern)}
      );
    end
    @(posedge clk);
    #1;
    bus.kind = NET_IDLE;
    if (cut_words >= 0) repeat (CAPTURE_MARGIN) @(posedge clk);
    #1;
  endtask

  // Read one bank of the log and compare it with the model's record
  task automatic check_log(int pattern, packet_t expected);
    bit [31:0] record[$];
    int logged;
    if (expected != null) begin
      for (int i = 1; i < expected.words.size(); i++) record.push_back(expected.words[i]);
      record[0][5:0] = 6'(INDEX);
    end else begin
      record.push_back(32'(INDEX));
    end
    if (log_count[pattern%2] != 5'(record[0][12:8]))
      fail($sformatf(
           "pattern %0d: %0d entries counted, expected %0d",
           pattern,
           log_count[pattern%2],
           record[0][12:8]
           ));
    logged = record[0][12:8];
    for (int item = 0; item <= 2 * logged; item++) begin
      log_req = '{valid: 1'b1, host: NODE_W'(INDEX), bank: pattern[0], item: LOG_ITEM_W'(item)};
      @(posedge clk);
      #1;
      log_req = '0;
      if (log_word !== record[item])
        fail($sformatf(
             "pattern %0d log item %0d is %h, expected %h", pattern, item, log_word, record[item]));
    end
    // Another host's index reads zero
    log_req = '{valid: 1'b1, host: NODE_W'(INDEX + 1), bank: pattern[0], item: '0};
    @(posedge clk);
    #1;
    log_req = '0;
    if (log_word !== '0) fail("log word driven for another host");
  endtask

  function automatic cpn_node_cfg_t node_cfg(host_cfg_t h);
    cpn_node_cfg_t c;
    c.active = h.active;
    c.compare = h.compare;
    c.channels_minus1 = 5'(h.width - 1);
    c.slot_offset = FRAME_W'(h.offset);
    c.length_minus1 = SHIFT_W'(h.length - 1);
    c.capture_minus1 = 4'(h.capture - 1);
    c.capture_ce_mask = h.ce_mask;
    c.compressed = h.compressed;
    c.inputs_log2 = 2'(h.inputs_log2);
    // Under a test instruction the core captures C - 1 times, and under a
    // serial one the model's capture is the WBR's single capture
    c.instruction = tb_instruction;
    if (cpn_wir_serial(tb_instruction)) begin
      c.capture_minus1 = 4'(serial_capture - 1);
      c.capture_ce_mask = serial_mask;
    end else if (cpn_wir_test(tb_instruction) && !run_cfg) begin
      c.capture_minus1 = 4'(h.capture);
    end
    return c;
  endfunction

  // Run patterns under one configuration, reading each log during the next pattern
  task automatic run_patterns(host_cfg_t h, int frames, int frame_bits, int count,
                              int error_permille, int mask_permille = 900);
    int ids[] = new[1];
    host_cfg_t cfgs[] = new[1];
    bit [31:0] scratch[$];
    ids[0]  = 0;
    cfgs[0] = h;
    model.config_words(ids, cfgs, 1'b1, frames, frame_bits, scratch);
    apply_cfg(node_cfg(h));
    // The end marker always passes the node a cycle ahead of the next word
    @(posedge clk);
    #1;
    for (int p = 0; p < count; p++) begin
      bit [31:0] words[$];
      int pattern = model.pattern;
      int logs_before = model.logs.size();
      packet_t expected;
      model.make_pattern(error_permille, mask_permille, words);
      expected = (model.logs.size() > logs_before) ? model.logs.pop_back() : null;
      drive_pattern(words, pattern);
      repeat (24 + (test_mode ? WINDOW_DELAY + 1 : 0)) @(posedge clk);
      #1;
      check_log(pattern, expected);
    end
  endtask

  task automatic start_case();
    rst_n = 1'b0;
    case_errors = 0;
    shift_due = {};
    window_length = 0;
    lbist_mode = 1'b0;
    run_count = 0;
    run_shift_total = 0;
    bus = '0;
    cfg = '0;
    tb_instruction = WS_BYPASS;
    tb_loaded = WS_BYPASS;
    serial_mode = 1'b0;
    test_mode = 1'b0;
    wsp_plan.delete();
    loads_seen = 0;
    mismatches_seen = 0;
    windows_seen = 0;
    model = new(1, BUS, CHANNELS, DEPTH);
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  task automatic end_case(string name);
    repeat (30) @(posedge clk);
    if (model.events[0].size() != 0)
      fail($sformatf("%0d expected events never seen", model.events[0].size()));
    if (shift_due.size() != 0) fail("completing words without a shift");
    if (sticky_fail !== model.sticky[0])
      fail($sformatf("sticky fail %0b, expected %0b", sticky_fail, model.sticky[0]));
    #1 sticky_clear = 1'b1;
    @(posedge clk);
    #1 sticky_clear = 1'b0;
    @(posedge clk);
    #1;
    if (sticky_fail !== 1'b0) fail("sticky fail survives the clear");
    if (case_errors == 0 && run_count != 0)
      $display(
          "PASS %s (%0d runs, %0d run shifts, %0d stream shifts)",
          name,
          run_count,
          run_shift_total,
          model.shift_count
      );
    else if (case_errors == 0)
      $display("PASS %s (%0d shifts, %0d failing)", name, model.shift_count, model.fail_count);
    else $display("FAIL %s (%0d errors)", name, case_errors);
    errors += case_errors;
  endtask

  function automatic host_cfg_t random_host(int frames, int frame_bits);
    /*verilator no_inline_task*/
    host_cfg_t h;
    h.active  = 1;
    h.compare = $urandom_range(0, 3) != 0;
    h.width   = $urandom_range(1, CHANNELS);
    h.length  = $urandom_range(1, frames);
    h.capture = $urandom_range(1, 16);
    h.ce_mask = $urandom();
    h.offset  = $urandom_range(0, frame_bits - (h.compare ? 3 : 1) * h.width);
    return h;
  endfunction

  task automatic make_core(int max_length);
    int lengths[] = new[CHANNELS];
    foreach (lengths[c]) lengths[c] = $urandom_range(1, max_length);
    core = new(CHANNELS, lengths);
    model.attach_core(0, core.clone());
  endtask

  // Abort markers in the middle of patterns, each followed by a whole pattern
  // that reuses the pattern number
  task automatic case_abort();
    int ids[] = new[1];
    host_cfg_t cfgs[] = new[1];
    bit [31:0] scratch[$];
    int frames = 12;
    int frame_bits = 3 * CHANNELS + 10;
    start_case();
    bubble_permille = 200;
    make_core(frames);
    if (frame_bits < BUS) frame_bits = BUS + 3;
    ids[0] = 0;
    cfgs[0] = random_host(frames, frame_bits);
    cfgs[0].compare = 1;
    cfgs[0].offset = 0;
    cfgs[0].length = frames;
    model.config_words(ids, cfgs, 1'b1, frames, frame_bits, scratch);
    apply_cfg(node_cfg(cfgs[0]));
    @(posedge clk);
    #1;
    for (int r = 0; r < 4; r++) begin
      bit [31:0] words[$];
      int pattern = model.pattern;
      int cut = (r == 0) ? model.pattern_words() - 1 : $urandom_range(1, model.pattern_words() - 1);
      int logs_before;
      packet_t expected;
      $display("  abort: pattern %0d cut after %0d of %0d words", pattern, cut,
               model.pattern_words());
      model.make_pattern(300, 900, words, cut);
      drive_pattern(words, pattern, cut);
      words = {};
      logs_before = model.logs.size();
      model.make_pattern(300, 900, words);
      expected = (model.logs.size() > logs_before) ? model.logs.pop_back() : null;
      drive_pattern(words, pattern);
      repeat (24) @(posedge clk);
      #1;
      check_log(pattern, expected);
    end
    end_case("abort_marker_mid_pattern");
  endtask

  // Random frame sizes and slot positions, with and without bubbles
  task automatic case_random(string name, int rounds, int bubbles);
    start_case();
    bubble_permille = bubbles;
    make_core(24);
    for (int r = 0; r < rounds; r++) begin
      int frames = $urandom_range(1, 24);
      int frame_bits = $urandom_range(3 * CHANNELS, 3 * CHANNELS + 70);
      if (frame_bits < BUS) frame_bits = BUS + $urandom_range(0, 9);
      run_patterns(random_host(frames, frame_bits), frames, frame_bits, 3, 60);
    end
    end_case(name);
  endtask

  // Frame of exactly B bits and a slot filling it
  task automatic case_full_frame();
    host_cfg_t h;
    start_case();
    bubble_permille = 0;
    make_core(8);
    h = random_host(8, BUS);
    h.compare = 0;
    h.width = (CHANNELS < BUS) ? CHANNELS : BUS;
    h.offset = BUS - h.width;
    h.length = 8;
    run_patterns(h, 8, BUS, 3, 0);
    h.offset = 0;
    run_patterns(h, 8, BUS + 1, 2, 0);
    end_case("full_frame_and_offsets");
  endtask

  // Log overflow, saturation limits and the two banks
  task automatic case_overflow();
    host_cfg_t h;
    start_case();
    bubble_permille = 100;
    make_core(40);
    h = random_host(40, 3 * CHANNELS + 5);
    h.compare = 1;
    h.length = 40;
    run_patterns(h, 40, 3 * CHANNELS + 5, 4, 1000);
    end_case("log_overflow");
  endtask

  // Chain longer than the pattern, slot past the frame end, inactive host
  task automatic case_config_errors();
    host_cfg_t h;
    start_case();
    bubble_permille = 0;
    make_core(12);
    h = random_host(6, 3 * CHANNELS + 8);
    h.compare = 1;
    h.length = 10;
    run_patterns(h, 6, 3 * CHANNELS + 8, 2, 200);
    h.offset = 10;
    run_patterns(h, 6, 3 * CHANNELS + 8, 2, 200);
    h.active = 0;
    run_patterns(h, 6, 3 * CHANNELS + 8, 2, 200);
    end_case("config_errors_and_inactive");
  endtask

  // Chain of 65,536 bits on one channel
  task automatic case_long_chain();
    host_cfg_t h;
    int lengths[] = new[CHANNELS];
    start_case();
    bubble_permille = 0;
    foreach (lengths[c]) lengths[c] = (c == 0) ? MAX_CHAIN : 1;
    core = new(CHANNELS, lengths);
    model.attach_core(0, core.clone());
    h.active  = 1;
    h.compare = 1;
    h.width   = 1;
    h.offset  = 0;
    h.length  = MAX_CHAIN;
    h.capture = 1;
    h.ce_mask = 0;
    run_patterns(h, MAX_CHAIN, BUS, 2, 1);
    end_case("chain_65536");
  endtask

  // Compressed host with d = 2^inputs_log2 whose slot fits the frame
  function automatic host_cfg_t compressed_host(int inputs_log2, bit compare, int frame_bits,
                                                int length);
    /*verilator no_inline_task*/
    host_cfg_t h;
    h.active = 1;
    h.compare = compare;
    h.compressed = 1;
    h.inputs_log2 = inputs_log2;
    h.width = $urandom_range(1, CHANNELS);
    h.length = length;
    h.capture = $urandom_range(1, 16);
    h.ce_mask = $urandom();
    h.offset = $urandom_range(0, frame_bits - (1 << inputs_log2) - (compare ? 16 : 0));
    return h;
  endfunction

  function automatic int compressed_frame_bits();
    /*verilator no_inline_task*/
    return $urandom_range((BUS > 24) ? BUS : 24, BUS + 40);
  endfunction

  // Check the bench's decompressor and tables against the specification's
  // statements: the warm-up sets any state, and the phase shifter is nonsingular
  task automatic check_compression_tables();
    bit [31:0] rows[32];
    int rank = 0;
    for (int log2 = 0; log2 < 4; log2++) begin
      int d = 1 << log2;
      int warmup = 32 / d;
      bit [31:0] target = $urandom();
      logic [7:0] inputs[32];
      logic [31:0] state = '0;

      // Input i of warm-up frame I - 1 - m lands on bit i * 32 / d + m
      for (int u = 0; u < warmup; u++) begin
        inputs[u] = '0;
        for (int i = 0; i < d; i++) inputs[u][i] = target[i*warmup+warmup-1-u];
      end
      for (int u = 0; u < warmup; u++) state = decompress_step(state, inputs[u], log2);
      if (state !== target)
        fail($sformatf("d = %0d: warm-up gives %h, expected %h", d, state, target));
    end
    foreach (rows[c]) rows[c] = tb_prpg_pkg::PHASE_TAPS[c];
    for (int b = 0; b < 32; b++) begin
      int pivot = -1;
      for (int r = rank; r < 32; r++) if (rows[r][b]) pivot = r;
      if (pivot >= 0) begin
        bit [31:0] row = rows[pivot];
        rows[pivot] = rows[rank];
        rows[rank] = row;
        for (int r = 0; r < 32; r++) if (r != rank && rows[r][b]) rows[r] ^= row;
        rank++;
      end
    end
    if (rank != 32) fail($sformatf("phase shifter matrix of rank %0d", rank));
  endtask

  // Every d with compare on and off, P at or above I + L, random slot places
  task automatic case_compressed(string name, int bubbles);
    start_case();
    check_compression_tables();
    bubble_permille = bubbles;
    make_core(16);
    for (int r = 0; r < 8; r++) begin
      int inputs_log2 = r % 4;
      int length = $urandom_range(1, 16);
      int frames = (32 >> inputs_log2) + length + $urandom_range(0, 5);
      int frame_bits = compressed_frame_bits();
      host_cfg_t h = compressed_host(inputs_log2, r < 4, frame_bits, length);
      $display("  d %0d, compare %0b, w %0d, L %0d, P %0d, F %0d", 1 << inputs_log2, h.compare,
               h.width, length, frames, frame_bits);
      run_patterns(h, frames, frame_bits, 2, 80);
    end
    end_case(name);
  endtask

  // I + L above P: a shortened warm-up, and P at or below L with no warm-up
  task automatic case_compressed_short();
    start_case();
    bubble_permille = 100;
    make_core(12);
    for (int r = 0; r < 8; r++) begin
      int inputs_log2 = r % 4;
      int length = $urandom_range(2, 12);
      int frames = (r < 4) ? length + $urandom_range(0, (32 >> inputs_log2) - 1) :
          $urandom_range(1, length);
      int frame_bits = compressed_frame_bits();
      host_cfg_t h = compressed_host(inputs_log2, 1'b1, frame_bits, length);
      $display("  d %0d, L %0d, P %0d", 1 << inputs_log2, length, frames);
      run_patterns(h, frames, frame_bits, 2, 100);
    end
    end_case("compressed_short_patterns");
  endtask

  // Mode changes between patterns on one core, a logic BIST run on a host
  // configured compressed, a full log and a slot past the frame end
  task automatic case_compressed_modes();
    host_cfg_t h;
    int frame_bits = 3 * CHANNELS + 24;
    start_case();
    bubble_permille = 150;
    make_core(10);
    if (frame_bits < BUS) frame_bits = BUS + 8;
    h = random_host(10, frame_bits);
    h.length = 10;
    run_patterns(h, 10, frame_bits, 1, 60);
    h = compressed_host(3, 1'b1, frame_bits, 10);
    run_patterns(h, 14, frame_bits, 2, 60);
    h = compressed_host(0, 1'b1, frame_bits, 10);
    run_patterns(h, 42, frame_bits, 1, 60);
    h.inputs_log2 = 1;
    run_patterns(h, 26, frame_bits, 1, 60);
    h = random_host(10, frame_bits);
    h.length = 10;
    h.compare = 1;
    run_patterns(h, 10, frame_bits, 1, 60);
    h = compressed_host(2, 1'b1, frame_bits, 10);
    run_patterns(h, 18, frame_bits, 1, 1000);
    lbist_run(h, 2, 1'b1);
    run_patterns(h, 18, frame_bits, 1, 60);
    h.offset = frame_bits - 19;
    run_patterns(h, 18, frame_bits, 1, 60);
    h = compressed_host(3, 1'b0, frame_bits, 10);
    lbist_run(h, 1, 1'b0);
    run_patterns(h, 14, frame_bits, 2, 0);
    end_case("compressed_mode_changes");
  endtask

  // One channel shows unknown values and its three outputs are masked on every
  // shift, while errors on another channel must still fail every shift they hit
  task automatic case_compressed_unknown();
    host_cfg_t h;
    int frame_bits = compressed_frame_bits();
    int unknown;
    int failing;
    start_case();
    bubble_permille = 0;
    make_core(12);
    for (int r = 0; r < 4; r++) begin
      h = compressed_host(r, 1'b1, frame_bits, 12);
      if (CHANNELS > 1 && h.width < 2) h.width = 2;
      unknown = $urandom_range(0, h.width - 1);
      model.masked_outputs = tb_prpg_pkg::COMPACTOR_ROWS[unknown];
      model.error_channel = (CHANNELS == 1) ? $urandom_range(1, 31) :
          (unknown + $urandom_range(1, h.width - 1)) % h.width;
      core.unknown = unknown;
      model.injected = 0;
      failing = model.fail_count;
      $display("  d %0d, w %0d, unknown channel %0d, errors on channel %0d", 1 << r, h.width,
               unknown, model.error_channel);
      run_patterns(h, (32 >> r) + 12, frame_bits, 2, 300, 1000);
      if (model.fail_count - failing != model.injected)
        fail($sformatf("model predicts %0d failing shifts for %0d channel errors",
                       model.fail_count - failing, model.injected));
    end
    core.unknown = -1;
    model.masked_outputs = '0;
    model.error_channel = -1;
    end_case("compressed_unknown_channel");
  endtask

  // Abort markers in warm-up and shift frames of compressed patterns, each
  // followed by a whole pattern
  task automatic case_compressed_abort();
    int ids[] = new[1];
    host_cfg_t cfgs[] = new[1];
    bit [31:0] scratch[$];
    int frame_bits = compressed_frame_bits();
    start_case();
    bubble_permille = 200;
    make_core(8);
    for (int r = 0; r < 4; r++) begin
      bit [31:0] words[$];
      int pattern;
      int cut;
      int logs_before;
      packet_t expected;
      ids[0]  = 0;
      cfgs[0] = compressed_host(3 - r, 1'b1, frame_bits, 8);
      model.config_words(ids, cfgs, 1'b1, (32 >> (3 - r)) + 8, frame_bits, scratch);
      apply_cfg(node_cfg(cfgs[0]));
      @(posedge clk);
      #1;
      pattern = model.pattern;
      cut = $urandom_range(1, model.pattern_words() - 1);
      $display("  d %0d: pattern %0d cut after %0d of %0d words", 8 >> r, pattern, cut,
               model.pattern_words());
      model.make_pattern(300, 900, words, cut);
      drive_pattern(words, pattern, cut);
      words = {};
      logs_before = model.logs.size();
      model.make_pattern(300, 900, words);
      expected = (model.logs.size() > logs_before) ? model.logs.pop_back() : null;
      drive_pattern(words, pattern);
      repeat (24) @(posedge clk);
      #1;
      check_log(pattern, expected);
    end
    end_case("compressed_abort_marker");
  endtask

  // Logic BIST: check every cycle of the ports against the predicted run
  always @(negedge clk) begin
    port_t  want;
    bit     known_in;
    longint t;
    if (rst_n && lbist_mode) begin
      t = cycle - run_first;
      known_in = 1'b0;
      want = '{shift: 1'b0, capture: 1'b0, scan_in: '0, ce: '0};
      if (run_first >= 0 && t >= 0 && t < run_ports.size()) begin
        want = run_ports[t];
        known_in = 1'b1;
      end else if (run_first >= 0 && t >= run_ports.size() && run_ports.size() != 0) begin
        want.scan_in = run_ports[$].scan_in;
        known_in = 1'b1;
      end
      if (scan_shift !== want.shift || scan_capture !== want.capture || scan_ce !== want.ce)
        fail($sformatf(
             "run cycle %0d: shift %0b capture %0b ce %h, expected %0b %0b %h",
             t,
             scan_shift,
             scan_capture,
             scan_ce,
             want.shift,
             want.capture,
             want.ce
             ));
      if (known_in && scan_in !== want.scan_in)
        fail($sformatf("run cycle %0d: scan_in %h, expected %h", t, scan_in, want.scan_in));
      if (scan_shift) begin
        if (run_shifts == 0) run_shift_first = cycle;
        run_shift_last = cycle;
        run_shifts++;
      end
    end
  end

  function automatic bit [31:0] phase_shifter(bit [31:0] state);
    /*verilator no_inline_task*/
    bit [31:0] bits;
    for (int c = 0; c < 32; c++) bits[c] = phase_bit(state, 5'(c));
    return bits;
  endfunction

  // Predict the ports of every cycle from the first shift on, and the MISR,
  // on a copy of the core. With stop set, the run ends before cycle stop.
  function automatic run_outcome_t predict_run(core_t core, host_cfg_t h, int n, bit [31:0] seed,
                                               bit [31:0] misr_mask, int stop, ref port_t ports[$]);
    run_outcome_t outcome = '{signature: 32'd0, patterns: 0, shifts: 0};
    bit [31:0] state = seed;
    bit [31:0] wmask = low_mask(h.width) & low_mask(CHANNELS);
    bit [31:0] cmask = h.ce_mask & low_mask(CHANNELS);
    bit [31:0] held = '0;
    int t = 0;
    ports = {};
    for (int p = 0; p <= n; p++) begin
      for (int i = 0; i < h.length; i++) begin
        bit [31:0] value;
        bit [31:0] out_bits;
        if (stop >= 0 && t >= stop) return outcome;
        value = phase_shifter(state) & wmask;
        out_bits = core.outputs() & low_mask(CHANNELS);
        core.shift(value, wmask);
        if (p >= 1) outcome.signature = misr_step(outcome.signature, out_bits & misr_mask & wmask);
        state = prpg_step(state);
        held  = value;
        ports.push_back('{shift: 1'b1, capture: 1'b0, scan_in: value, ce: wmask});
        outcome.shifts++;
        t++;
      end
      if (p == n) break;
      for (int i = 0; i < 2 * RUN_IDLE + h.capture; i++) begin
        bit capturing = (i >= RUN_IDLE) && (i < RUN_IDLE + h.capture);
        if (stop >= 0 && t >= stop) return outcome;
        if (capturing) core.capture(cmask);
        if (i == RUN_IDLE + h.capture - 1) outcome.patterns++;
        ports.push_back('{shift: 1'b0, capture: capturing, scan_in: held,
                        ce: capturing ? cmask : 32'd0});
        t++;
      end
    end
    return outcome;
  endfunction

  task automatic lbist_word(cpn_lbist_op_e op, int node, bit [31:0] low, bit [31:0] high);
    cpn_net_lbist_t word;
    word.op = op;
    word.node = NODE_W'(node);
    word.word_hi = high;
    word.word_lo = low;
    bus.kind = NET_LBIST;
    bus.payload = NET_PAYLOAD_W'(word);
    @(posedge clk);
    #1;
    bus.kind = NET_IDLE;
  endtask

  task automatic send_marker(bit pattern_abort);
    bus.kind = NET_MARKER;
    bus.payload = NET_PAYLOAD_W'(cpn_net_marker_t'{pattern_abort: pattern_abort, pattern: '0});
    @(posedge clk);
    #1;
    bus.kind = NET_IDLE;
  endtask

  task automatic idle_cycles(int count);
    bus.kind = NET_IDLE;
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Send a record, with records of other nodes and idle cycles around it
  task automatic send_record(bit [31:0] seed, bit [31:0] misr_mask, bit [31:0] expected);
    if (timing_random(2) == 0) lbist_word(LBIST_SEED_MASK, INDEX - 1, $urandom(), $urandom());
    lbist_word(LBIST_SEED_MASK, INDEX, seed, misr_mask);
    if (timing_random(3) == 0) lbist_word(LBIST_EXPECT, INDEX + 1, $urandom(), $urandom());
    idle_cycles(timing_random(3));
    lbist_word(LBIST_EXPECT, INDEX, expected, $urandom());
    if (!lbist_busy) fail("busy low in the cycle after the record");
    if (timing_random(2) == 0) lbist_word(LBIST_SEED_MASK, INDEX + 1, $urandom(), $urandom());
  endtask

  // Read the kept result through the log read path
  task automatic read_result(output bit [31:0] status_word, output bit [31:0] signature);
    log_req = '{
        valid: 1'b1,
        host: NODE_W'(INDEX),
        bank: 1'($urandom()),
        item: LOG_ITEM_LBIST_STATUS
    };
    @(posedge clk);
    #1;
    status_word = log_word;
    log_req = '{
        valid: 1'b1,
        host: NODE_W'(INDEX),
        bank: 1'($urandom()),
        item: LOG_ITEM_LBIST_SIGNATURE
    };
    @(posedge clk);
    #1;
    signature = log_word;
    log_req   = '{valid: 1'b1, host: NODE_W'(INDEX + 1), bank: 1'b0, item: LOG_ITEM_LBIST_STATUS};
    @(posedge clk);
    #1;
    log_req = '0;
    if (log_word !== '0) fail("result driven for another host");
  endtask

  function automatic bit [31:0] status_entry(bit pass, bit aborted, int patterns);
    /*verilator no_inline_task*/
    return 32'(INDEX) | (32'(pass) << 8) | (32'(aborted) << 9) | (32'(patterns) << 16);
  endfunction

  task automatic check_result(bit [31:0] status_want, bit [31:0] signature_want, string what);
    bit [31:0] status_word;
    bit [31:0] signature;
    read_result(status_word, signature);
    if (status_word !== status_want)
      fail($sformatf("%s: status %h, expected %h", what, status_word, status_want));
    if (signature !== signature_want)
      fail($sformatf("%s: signature %h, expected %h", what, signature, signature_want));
  endtask

  // One run. abort_at is the run cycle, counted from the first shift, from
  // which the abort marker stops the run; the marker is on the bus two
  // cycles earlier. With stray set, a data word and a capture marker reach
  // the host during the run and must be ignored.
  task automatic play_lbist_run(host_cfg_t h, int n, bit match, int abort_at, bit stray);
    bit [31:0] seed = $urandom();
    bit [31:0] misr_mask = (timing_random(3) == 0) ? $urandom() : 32'hFFFF_FFFF;
    bit [31:0] expected;
    run_outcome_t full;
    run_outcome_t outcome;
    port_t scratch[$];
    longint start;
    longint end_cycle;
    longint fall;
    int length = (n + 1) * h.length + n * (h.capture + 2 * RUN_IDLE);
    bit complete = (abort_at < 0) || (abort_at >= length);
    bit sticky_before;
    string expect_text = match ? "matching" : "mismatching";
    string abort_text = complete ? "" : $sformatf(", abort at run cycle %0d", abort_at);
    string end_text = complete ? "last shift" : "abort marker";
    string verdict = complete ? (match ? "passed" : "failed") : "aborted";
    if (seed == 0) seed = 32'h1;
    run_cfg = 1'b1;
    apply_cfg(node_cfg(h));
    run_cfg = 1'b0;
    idle_cycles(2);
    full = predict_run(core.clone(), h, n, seed, misr_mask, -1, scratch);
    outcome = predict_run(core.clone(), h, n, seed, misr_mask, complete ? -1 : abort_at, run_ports);
    expected = match ? full.signature : full.signature ^ (32'h1 << $urandom_range(0, 31));
    $display("  run: N %0d, L %0d, C %0d, w %0d, seed %h, %s%s", n, h.length, h.capture, h.width,
             seed, expect_text, abort_text);
    lbist_mode = 1'b1;
    run_first  = -1;
    run_shifts = 0;
    send_record(seed, misr_mask, expected);
    idle_cycles(timing_random(4));
    sticky_before = sticky_fail;
    start = cycle;
    run_first = start + HOST_LATENCY;
    lbist_word(LBIST_START, timing_random(64), 32'(n) | ($urandom() & 32'hFFFF_0000), $urandom());

    // Send the stray words and the abort at their cycles
    if (!complete) begin
      idle_cycles(int'(run_first + abort_at - HOST_LATENCY - cycle));
      send_marker(1'b1);
      end_cycle = cycle - 1;
    end else begin
      if (stray && length > 6) begin
        cpn_net_data_t data = '0;
        idle_cycles($urandom_range(0, length - 6));
        data.first = 1'b1;
        data.split = 6'(BUS);
        data.data = $urandom();
        bus.kind = NET_DATA;
        bus.payload = NET_PAYLOAD_W'(data);
        @(posedge clk);
        #1;
        send_marker(1'b0);
      end
      end_cycle = run_first + length - 1;
    end

    // Wait for busy to fall and read the result at once
    while (lbist_busy && cycle < end_cycle + 20) begin
      @(posedge clk);
      #1;
    end
    fall = cycle;
    if (fall - end_cycle > BUSY_LIMIT)
      fail($sformatf("busy low %0d cycles after the %s", fall - end_cycle, end_text));
    if (complete && fall <= end_cycle) fail("busy low before the last shift");
    if (sticky_fail !== (sticky_before || (complete && !match)))
      fail($sformatf("sticky fail %0b when busy falls", sticky_fail));
    check_result(status_entry(complete && match, !complete, outcome.patterns), outcome.signature,
                 "result");
    idle_cycles(6);
    if (complete) begin
      if (run_shifts != (n + 1) * h.length) fail($sformatf("%0d shifts in the run", run_shifts));
      else if (run_shift_first != start + HOST_LATENCY)
        fail($sformatf("first shift %0d cycles after START", run_shift_first - start));
      else if (run_shift_last - run_shift_first + 1 != length)
        fail($sformatf(
             "run of %0d cycles, expected %0d", run_shift_last - run_shift_first + 1, length));
    end
    $display("    %s, %0d patterns, signature %h, busy low %0d cycles after the %s", verdict,
             outcome.patterns, outcome.signature, fall - end_cycle, end_text);
    lbist_mode = 1'b0;
    run_count++;
    run_shift_total += run_shifts;
    if (complete && !match) model.sticky[0] = 1'b1;
    model.attach_core(0, core.clone());
  endtask

  // Run player. Cases hand their runs to this one process, so that Verilator,
  // which copies a task into every caller, keeps one copy of the long run task.
  host_cfg_t play_host;
  int        play_patterns;
  bit        play_match;
  int        play_abort_at;
  bit        play_stray;
  event      play_start;
  event      play_done;

  initial begin
    forever begin
      @(play_start);
      play_lbist_run(play_host, play_patterns, play_match, play_abort_at, play_stray);
      ->play_done;
    end
  end

  task automatic lbist_run(host_cfg_t h, int n, bit match, int abort_at = -1, bit stray = 0);
    play_host = h;
    play_patterns = n;
    play_match = match;
    play_abort_at = abort_at;
    play_stray = stray;
    ->play_start;
    @(play_done);
  endtask

  function automatic host_cfg_t lbist_host(int max_length);
    /*verilator no_inline_task*/
    host_cfg_t h = random_host(max_length, 3 * CHANNELS + 8);
    h.length = $urandom_range(1, max_length);
    return h;
  endfunction

  // Random runs with matching and mismatching signatures, and streaming
  // patterns between them
  task automatic case_lbist_random();
    start_case();
    bubble_permille = 100;
    make_core(24);
    for (int r = 0; r < 8; r++) begin
      host_cfg_t h = lbist_host(24);
      lbist_run(h, $urandom_range(1, 5), $urandom_range(0, 3) != 0, -1, r % 2);
      if (r % 3 == 2) begin
        int frames = $urandom_range(h.length, 24);
        int frame_bits = $urandom_range(3 * CHANNELS, 3 * CHANNELS + 40);
        if (frame_bits < BUS) frame_bits = BUS + 2;
        run_patterns(random_host(frames, frame_bits), frames, frame_bits, 2, 60);
      end
    end
    end_case("lbist_random_runs");
  endtask

  // Long and short phases, one-cycle chains and the widest window
  task automatic case_lbist_limits();
    host_cfg_t h;
    start_case();
    bubble_permille = 0;
    make_core(400);
    h = lbist_host(1);
    h.length = 1;
    h.capture = 16;
    lbist_run(h, 3, 1'b1);
    h = lbist_host(1);
    h.length = 1;
    h.capture = 1;
    lbist_run(h, 1, 1'b0);
    h = lbist_host(2);
    h.length = 2;
    h.capture = 1;
    lbist_run(h, 300, 1'b1);
    h = lbist_host(400);
    h.length = 400;
    h.width = CHANNELS;
    lbist_run(h, 2, 1'b1);
    end_case("lbist_limits");
  endtask

  // CANCEL drops the record and keeps the result, a START without a record
  // and an abort without a record do nothing
  task automatic case_lbist_cancel();
    host_cfg_t h;
    bit [31:0] status_word;
    bit [31:0] signature;
    bit [31:0] kept_status;
    bit [31:0] kept_signature;
    start_case();
    bubble_permille = 0;
    make_core(12);
    h = lbist_host(12);
    lbist_run(h, 2, 1'b0);
    read_result(kept_status, kept_signature);
    lbist_mode = 1'b1;
    run_first  = -1;
    run_ports  = {};
    send_record(32'h1234_5678, '1, 32'h0);
    lbist_word(LBIST_CANCEL, timing_random(64), '0, '0);
    if (lbist_busy) fail("busy high after CANCEL");
    lbist_word(LBIST_START, timing_random(64), 32'd2, '0);
    idle_cycles(3);
    send_marker(1'b1);
    idle_cycles(4 * h.length + 40);
    if (lbist_busy) fail("busy high without a record");
    check_result(kept_status, kept_signature, "result after CANCEL");
    lbist_word(LBIST_SEED_MASK, INDEX, 32'h1, '1);
    lbist_word(LBIST_START, INDEX, 32'd2, '0);
    idle_cycles(4 * h.length + 40);
    if (lbist_busy) fail("busy high after a record without EXPECT");
    check_result(kept_status, kept_signature, "result after a half record");
    lbist_mode = 1'b0;
    $display("  cancel: record dropped, result kept");
    lbist_run(h, 1, 1'b1);
    end_case("lbist_cancel");
  endtask

  // Aborts before START, in shift phases and in capture windows, with the
  // sticky fail clear and set beforehand
  task automatic case_lbist_abort();
    host_cfg_t h;
    int phase_cycles;
    start_case();
    bubble_permille = 0;
    make_core(16);
    h = lbist_host(16);
    if (h.length < 3) h.length = 3;
    phase_cycles = h.length + h.capture + 2 * RUN_IDLE;

    // Abort in place of the start marker
    lbist_mode = 1'b1;
    run_first = -1;
    run_ports = {};
    apply_cfg(node_cfg(h));
    idle_cycles(2);
    send_record(32'hACE1_0001, '1, 32'h0);
    send_marker(1'b1);
    if (lbist_busy) fail("busy high after an abort before START");
    check_result(status_entry(1'b0, 1'b1, 0), 32'h0, "abort before START");
    lbist_word(LBIST_START, INDEX, 32'd1, '0);
    idle_cycles(h.length + 10);
    check_result(status_entry(1'b0, 1'b1, 0), 32'h0, "START after the abort");
    lbist_mode = 1'b0;
    $display("  abort before START: aborted, no run");

    // Mismatching runs cut in a shift phase and in a capture window
    lbist_run(h, 3, 1'b0, 1 + $urandom_range(0, h.length - 2));
    lbist_run(h, 3, 1'b0, phase_cycles + 1 + $urandom_range(0, h.length - 2));
    lbist_run(h, 3, 1'b0, phase_cycles + h.length + RUN_IDLE + $urandom_range(0, h.capture - 1));
    lbist_run(h, 2, 1'b0, h.length + RUN_IDLE);
    lbist_run(h, 2, 1'b1, 2 * phase_cycles - 1);
    if (sticky_fail) fail("sticky fail set by an aborted run");

    // A failing run sets the sticky fail, and an abort leaves it set
    lbist_run(h, 1, 1'b0);
    lbist_run(h, 2, 1'b1, h.length + RUN_IDLE + h.capture - 1);
    lbist_run(h, 2, 1'b1);
    if (!sticky_fail) fail("sticky fail lost");
    end_case("lbist_abort");
  endtask


  // WIR loads of every opcode on an active and an inactive host, repeated
  // and unlisted opcodes, readback mismatches from a wrapper left in another
  // instruction, a clear meeting a mismatch and a clear after one
  task automatic case_wir_load();
    host_cfg_t h;
    int frame_bits = 3 * CHANNELS + 6;
    bit [3:0] order[$];
    start_case();
    bubble_permille = 50;
    make_core(8);
    if (frame_bits < BUS) frame_bits = BUS + 2;
    for (int op = 1; op < 16; op++) order.push_back(4'(op));
    order.shuffle();
    order.push_back(order[$]);
    order.push_back(4'(WS_BYPASS));
    foreach (order[r]) begin
      bit upset = (r % 4 == 1);
      int clear_at = -1;
      h = random_host(8, frame_bits);
      h.active = (r % 3 != 0);
      tb_instruction = order[r];
      if (upset) begin
        bit [3:0] left;
        do left = 4'($urandom()); while (left == wir_update);
        wir_update = left;
        // Clear in the cycle the first mismatching bit is found, or after the load
        for (int i = 0; i < 4; i++) begin
          if (clear_at < 0 && left[i] != tb_loaded[i]) clear_at = (r % 8 == 1) ? 4 + i : 8;
        end
      end
      $display("  load %h after %h, %s host%s", order[r], tb_loaded, h.active ? "active" :
                   "inactive", upset ? $sformatf(", wrapper holds %h, clear at %0d", wir_update,
                                                 clear_at) : "");
      apply_cfg(node_cfg(h), clear_at);
      if (cpn_wir_test(order[r]) || cpn_wir_serial(order[r])) begin
        // Patterns under these instructions have cases of their own
        idle_cycles(4);
      end else begin
        h.active = 1'b1;
        h.length = 8;
        run_patterns(h, 8, frame_bits, 1, 60);
      end
      if (wir_update !== order[r]) fail($sformatf("wrapper holds %h after the load", wir_update));
    end
    if (mismatches_seen == 0) fail("no readback mismatch planned");
    $display("  %0d WIR loads, %0d mismatching readback bits", loads_seen, mismatches_seen);
    end_case("wir_load_and_readback");
  endtask

  function automatic string instruction_name(bit [3:0] opcode);
    cpn_wir_e value = cpn_wir_e'(opcode);
    return value.name();
  endfunction

  // Serial instructions carry channel 0 through the WSP, then parallel test
  // instructions shift on the WPP, each with the delayed and shaped window
  task automatic case_wsp_patterns(string name, int bubbles);
    host_cfg_t h;
    int frame_bits;
    int wbr = $urandom_range(2, 20);
    int lengths[] = new[CHANNELS];
    cpn_wir_e serial_ops[3] = '{WS_PRELOAD, WS_EXTEST, WS_INTEST};
    cpn_wir_e parallel_ops[2] = '{WP_EXTEST, WP_INTEST};
    start_case();
    bubble_permille = bubbles;
    foreach (lengths[c]) lengths[c] = (c == 0) ? wbr : $urandom_range(1, 16);
    core = new(CHANNELS, lengths);
    model.attach_core(0, core.clone());
    for (int r = 0; r < 6; r++) begin
      int frames = wbr + $urandom_range(0, 4);
      frame_bits = $urandom_range(3, 40);
      if (frame_bits < BUS) frame_bits = BUS + $urandom_range(0, 5);
      tb_instruction = serial_ops[r%3];
      serial_capture = $urandom_range(2, 16);
      serial_mask = $urandom();
      h = random_host(frames, frame_bits);
      h.width = 1;
      h.compare = (r != 2);
      h.length = wbr;
      h.capture = 1;
      h.ce_mask = 32'h1;
      h.offset = $urandom_range(0, frame_bits - (h.compare ? 3 : 1));
      $display("  %s: WBR %0d, P %0d, F %0d, C %0d", instruction_name(tb_instruction), wbr, frames,
               frame_bits, serial_capture);
      run_patterns(h, frames, frame_bits, 2, 80);
    end
    for (int r = 0; r < 4; r++) begin
      int frames = $urandom_range(16, 20);
      frame_bits = $urandom_range(3 * CHANNELS, 3 * CHANNELS + 40);
      if (frame_bits < BUS) frame_bits = BUS + 2;
      tb_instruction = parallel_ops[r%2];
      h = random_host(frames, frame_bits);
      h.length = frames;
      h.capture = $urandom_range(1, 15);
      $display("  %s: w %0d, P %0d, F %0d, C %0d", instruction_name(tb_instruction), h.width, frames,
               frame_bits, h.capture + 1);
      run_patterns(h, frames, frame_bits, 2, 80);
    end
    // Logic BIST under WP_INTEST and WS_SAFE pulses no WSP signal
    tb_instruction = WP_INTEST;
    lbist_run(lbist_host(16), 2, 1'b1);
    tb_instruction = WS_SAFE;
    lbist_run(lbist_host(16), 1, 1'b0);
    tb_instruction = WS_CLAMP;
    run_patterns(random_host(16, 3 * CHANNELS + 8), 16, 3 * CHANNELS + 8, 1, 80);
    if (windows_seen == 0) fail("no window under a test instruction");
    $display("  %0d windows under test instructions, delay %0d", windows_seen, WINDOW_DELAY);
    end_case(name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    timing_state = 32'h9E37_79B9 ^ seed;
    errors = 0;
    cycle = 0;
    $display("scan host testbench: B = %0d, %0d channels, log depth %0d, host %0d of %0d, seed %0d",
             BUS, CHANNELS, DEPTH, INDEX, NODES, seed);
    case_random("random_frames", 12, 0);
    case_random("random_frames_with_bubbles", 12, 300);
    case_full_frame();
    case_overflow();
    case_config_errors();
    case_long_chain();
    case_abort();
    case_lbist_random();
    case_lbist_limits();
    case_lbist_cancel();
    case_lbist_abort();
    case_compressed("compressed_every_d", 0);
    case_compressed("compressed_every_d_with_bubbles", 300);
    case_compressed_short();
    case_compressed_modes();
    case_compressed_unknown();
    case_compressed_abort();
    case_wir_load();
    case_wsp_patterns("wsp_serial_and_parallel", 0);
    case_wsp_patterns("wsp_serial_and_parallel_with_bubbles", 300);
    $display("scan host testbench done: %0d errors", errors);
    if (errors != 0) $fatal(1, "scan host testbench failed");
    $finish;
  end

endmodule
