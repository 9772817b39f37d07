// Scan host

module cpn_scan_host
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    parameter int unsigned INDEX = 0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  cpn_net_bus_t                          bus,
    input  cpn_node_cfg_t                         cfg,
    input  logic                                  sticky_clear,
    output logic                                  sticky_fail,
    output logic          [MAX_CHANNELS-1:0]      scan_in,
    output logic                                  scan_shift,
    output logic                                  scan_capture,
    output logic          [MAX_CHANNELS-1:0]      scan_ce,
    input  logic          [MAX_CHANNELS-1:0]      scan_out,
    output logic                                  wsi,
    input  logic                                  wso,
    output logic                                  select_wir,
    output logic                                  shift_wr,
    output logic                                  capture_wr,
    output logic                                  update_wr,
    output logic                                  wrapper_error,
    input  cpn_log_req_t                          log_req,
    output logic          [      WORD_W-1:0]      log_word,
    output logic          [             1:0][4:0] log_count,
    output logic                                  lbist_busy
);

  localparam int unsigned B = CFG.bus_width;
  localparam int unsigned SLOT_W = 3 * MAX_CHANNELS;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOT_W + 1);
  localparam int unsigned WIDE_W = SLOT_W + B;
  localparam int unsigned AMOUNT_W = $clog2(WIDE_W);
  localparam int unsigned POS_W = FRAME_W + 2;
  localparam int unsigned USE_W = SHIFT_W + 2;
  localparam int unsigned OUTPUT_W = COMPACT_OUTPUTS;
  localparam logic [MAX_CHANNELS-1:0] CHANNEL_MASK = MAX_CHANNELS'((64'd1 << CFG.channels) - 1);
  // Log writes end 3 cycles after a marker, and the merger counts them up to NET_LOG_LATENCY + 1
  localparam int unsigned WRITE_BOUND = 3;
  // A test instruction delays the window so that every host updates in the same cycle
  localparam int unsigned DELAY = CFG.num_nodes - 1 - INDEX;
  localparam int unsigned DELAY_W = NODE_W;

  // Thermometer code, bits below n set
  function automatic logic [SLOT_W-1:0] below(input logic [SLOT_IDX_W-1:0] n);
    logic [SLOT_W-1:0] mask;
    for (int i = 0; i < SLOT_W; i++) mask[i] = (SLOT_IDX_W'(i) < n);
    return mask;
  endfunction

  function automatic logic [MAX_CHANNELS-1:0] channel_mask(input logic [5:0] width);
    logic [MAX_CHANNELS-1:0] mask;
    for (int i = 0; i < MAX_CHANNELS; i++) mask[i] = (6'(i) < width);
    return mask & CHANNEL_MASK;
  endfunction

  // Bus word and slot geometry
  cpn_net_data_t                        word;
  // verilator lint_off UNUSEDSIGNAL
  // Hosts read only the abort flag and the bank of a marker
  cpn_net_marker_t                      marker;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 is_abort;
  logic                                 after_abort;
  logic                                 abort_quiet;
  logic              [     SHIFT_W-1:0] length_minus1;
  logic              [       SHIFT_W:0] index_base;
  logic                                 in_range_cur;
  logic                                 in_range_next;
  logic              [       SHIFT_W:0] use_minus1;
  logic              [       USE_W-1:0] use_base;
  logic                                 in_use_cur;
  logic                                 in_use_next;
  logic                                 in_use;
  logic              [             5:0] cfg_width;
  logic              [             5:0] cfg_inputs;
  logic              [             5:0] cfg_warmup;
  logic              [  SLOT_IDX_W-1:0] cfg_size;
  logic                                 is_data;
  logic                                 is_marker;
  logic              [             5:0] width;
  logic              [  SLOT_IDX_W-1:0] slot_size;
  logic              [       POS_W-1:0] offset;
  logic              [       POS_W-1:0] slot_end;
  logic              [       POS_W-1:0] pos;
  logic              [       POS_W-1:0] cur_end;
  logic              [       POS_W-1:0] next_avail;
  logic                                 cur_overlap;
  logic                                 cur_complete;
  // verilator lint_off UNUSEDSIGNAL
  // Upper bits are zero whenever the matching enable is set
  logic              [       POS_W-1:0] cur_lo;
  logic              [       POS_W-1:0] cur_hi;
  logic              [       POS_W-1:0] cur_amount;
  logic              [       POS_W-1:0] next_hi;
  logic              [       POS_W-1:0] next_amount;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 next_overlap;
  logic                                 next_complete;
  logic                                 in_range;

  // Stage A registers
  logic                                 a_valid;
  logic              [           B-1:0] a_data;
  logic                                 a_cur_en;
  logic              [  SLOT_IDX_W-1:0] a_cur_lo;
  logic              [  SLOT_IDX_W-1:0] a_cur_hi;
  logic              [    AMOUNT_W-1:0] a_cur_amount;
  logic                                 a_next_en;
  logic              [  SLOT_IDX_W-1:0] a_next_hi;
  logic              [    AMOUNT_W-1:0] a_next_amount;
  logic                                 a_from_next;
  logic                                 a_shift;
  logic                                 a_step;
  logic                                 a_warmup;
  logic                                 a_compressed;
  logic              [             1:0] a_inputs_log2;
  logic              [     SHIFT_W-1:0] a_index;
  logic                                 a_bank;
  logic                                 a_first;
  logic                                 a_compare;
  logic              [             5:0] a_width;
  logic                                 a_marker;
  logic              [             4:0] a_capture;
  logic                                 a_test;
  logic                                 a_serial;

  // Stage B
  // verilator lint_off UNUSEDSIGNAL
  // Bits shifted below slot bit 0 fall away
  logic              [      WIDE_W-1:0] wide_cur;
  logic              [      WIDE_W-1:0] wide_next;
  // verilator lint_on UNUSEDSIGNAL
  logic              [      SLOT_W-1:0] bits_cur;
  logic              [      SLOT_W-1:0] bits_next;
  logic              [      SLOT_W-1:0] mask_cur;
  logic              [      SLOT_W-1:0] mask_next;
  logic              [      SLOT_W-1:0] slot;
  logic              [      SLOT_W-1:0] merged_cur;
  logic              [      SLOT_W-1:0] slot_next;
  logic              [      SLOT_W-1:0] frame;
  logic              [MAX_CHANNELS-1:0] stream_bits;
  logic              [MAX_CHANNELS-1:0] shift_bits;
  logic              [             4:0] capture_left;
  logic              [             4:0] capture_next;

  // Capture window under a test instruction
  logic              [     DELAY_W-1:0] window_wait;
  logic                                 window_test;
  logic                                 marker_due;
  logic                                 window_first;
  logic                                 update_next;
  logic                                 capture_wr_next;
  logic                                 serial_shift;
  logic                                 serial_sample;
  logic                                 wir_loading;

  // Compare pipeline
  logic              [      SLOT_W-1:0] frame_q;
  logic                                 b_compare;
  logic                                 b_compressed;
  logic              [             1:0] b_inputs_log2;
  logic              [             5:0] b_width;
  logic              [     SHIFT_W-1:0] b_index;
  logic                                 b_bank;
  logic                                 c_valid;
  logic              [MAX_CHANNELS-1:0] c_expect;
  logic              [MAX_CHANNELS-1:0] c_mask;
  logic              [     SHIFT_W-1:0] c_index;
  logic                                 c_bank;
  logic              [MAX_CHANNELS-1:0] scan_out_q;
  logic              [MAX_CHANNELS-1:0] difference;
  logic              [MAX_CHANNELS-1:0] shift_difference;
  logic              [             4:0] first_channel;
  logic                                 d_valid;
  logic                                 d_bank;
  logic              [     SHIFT_W-1:0] d_index;
  logic              [             4:0] d_channel;
  logic              [MAX_CHANNELS-1:0] d_xor;
  logic                                 d_compacted;

  // Compactor
  logic                                 c_compressed;
  logic              [    OUTPUT_W-1:0] c_output_expect;
  logic              [    OUTPUT_W-1:0] c_output_mask;
  logic              [    OUTPUT_W-1:0] outputs;
  logic              [    OUTPUT_W-1:0] output_difference;

  // Logic BIST
  logic                                 run_hold;
  logic                                 run_shift;
  logic                                 run_capture;
  logic              [MAX_CHANNELS-1:0] run_data;
  logic              [MAX_CHANNELS-1:0] run_channels;
  logic                                 seed_valid;
  logic              [      WORD_W-1:0] seed;
  logic                                 run_fail;
  cpn_lbist_status_t                    run_status;
  logic              [      WORD_W-1:0] run_signature;
  logic                                 stream_capture;

  // Assertion bookkeeping
  logic              [ WRITE_BOUND-1:0] marker_age;
  logic              [ WRITE_BOUND-1:0] marker_bank;
  logic                                 capture_seen;
  logic              [             1:0] bank_closed;

  // Place the word against the slot
  assign word = cpn_net_data_t'(bus.payload[$bits(cpn_net_data_t)-1:0]);
  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign is_data = (bus.kind == NET_DATA) && cfg.active && !run_hold;
  assign is_marker = (bus.kind == NET_MARKER) && !marker.pattern_abort && cfg.active && !run_hold;
  assign is_abort = (bus.kind == NET_MARKER) && marker.pattern_abort;

  // Register the slot geometry. The configuration switches at least one cycle
  // before the next data word reaches this host, so the lag is harmless.
  assign cfg_width = {1'b0, cfg.channels_minus1} + 6'd1;
  assign cfg_inputs = 6'd1 << cfg.inputs_log2;
  assign cfg_warmup = cfg.compressed ? cpn_warmup_frames(cfg.inputs_log2) : '0;

  always_comb begin
    if (cfg.compressed && cfg.compare)
      cfg_size = SLOT_IDX_W'(cfg_inputs) + SLOT_IDX_W'(2 * OUTPUT_W);
    else if (cfg.compressed) cfg_size = SLOT_IDX_W'(cfg_inputs);
    else if (cfg.compare) cfg_size = 3 * SLOT_IDX_W'(cfg_width);
    else cfg_size = SLOT_IDX_W'(cfg_width);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width <= 6'd1;
      slot_size <= SLOT_IDX_W'(1);
      offset <= '0;
      slot_end <= POS_W'(1);
      length_minus1 <= '0;
      use_minus1 <= '0;
    end else begin
      width <= cfg_width;
      slot_size <= cfg_size;
      offset <= POS_W'(cfg.slot_offset);
      slot_end <= POS_W'(cfg.slot_offset) + POS_W'(cfg_size);
      length_minus1 <= cfg.length_minus1;
      use_minus1 <= {1'b0, cfg.length_minus1} + (SHIFT_W + 1)'(cfg_warmup);
    end
  end

  assign pos = POS_W'(word.frame_pos);
  assign cur_end = pos + POS_W'(word.split);
  assign next_avail = POS_W'(B) - POS_W'(word.split);

  // Current frame: positions pos to cur_end - 1
  assign cur_overlap = (pos < slot_end) && (cur_end > offset);
  assign cur_complete = (slot_end > pos) && (slot_end <= cur_end);
  assign cur_lo = (pos > offset) ? pos - offset : '0;
  assign cur_hi = (cur_end < slot_end) ? cur_end - offset : POS_W'(slot_size);
  assign cur_amount = pos - offset + POS_W'(B);

  // Next frame: positions 0 to next_avail - 1, at word bit split
  assign next_overlap = (word.split < 6'(B)) && (word.frames_left != '0) && (offset < next_avail);
  assign next_complete = next_overlap && (slot_end <= next_avail);
  assign next_hi = next_complete ? POS_W'(slot_size) : next_avail - offset;
  assign next_amount = next_avail - offset;

  // Form the shift index and range for both frames before the frame is known.
  // The index of the next frame is one higher and is added a stage later.
  assign index_base = {1'b0, length_minus1} - {1'b0, word.frames_left};
  assign in_range_cur = !index_base[SHIFT_W];
  assign in_range_next = in_range_cur || (index_base == '1);
  assign in_range = next_complete ? in_range_next : in_range_cur;

  // A compressed host also uses the warm-up frames before its shifts
  assign use_base = {1'b0, use_minus1} - {2'b00, word.frames_left};
  assign in_use_cur = !use_base[USE_W-1];
  assign in_use_next = in_use_cur || (use_base == '1);
  assign in_use = next_complete ? in_use_next : in_use_cur;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid  <= 1'b0;
      a_shift  <= 1'b0;
      a_step   <= 1'b0;
      a_first  <= 1'b0;
      a_marker <= 1'b0;
    end else begin
      a_valid  <= is_data;
      a_shift  <= is_data && (cur_complete || next_complete) && in_range;
      a_step   <= is_data && (cur_complete || next_complete) && in_use && cfg.compressed;
      a_first  <= (bus.kind == NET_DATA) && word.first;
      a_marker <= marker_due;
      if (run_hold) a_first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    a_data <= word.data[B-1:0];
    a_cur_en <= cur_overlap;
    a_cur_lo <= SLOT_IDX_W'(cur_lo);
    a_cur_hi <= SLOT_IDX_W'(cur_hi);
    a_cur_amount <= AMOUNT_W'(cur_amount);
    a_next_en <= next_overlap;
    a_next_hi <= SLOT_IDX_W'(next_hi);
    a_next_amount <= AMOUNT_W'(next_amount);
    a_from_next <= next_complete;
    a_index <= index_base[SHIFT_W-1:0];
    a_bank <= word.bank;
    a_compare <= cfg.compare;
    a_compressed <= cfg.compressed;
    a_inputs_log2 <= cfg.inputs_log2;
    a_width <= width;
    a_capture <= {1'b0, cfg.capture_minus1} + 5'd1;
    a_test <= cpn_wir_test(cfg.instruction);
    a_serial <= cpn_wir_serial(cfg.instruction);
  end

  // Merge the word into the slot
  assign wide_cur = WIDE_W'(a_data) << a_cur_amount;
  assign wide_next = WIDE_W'(a_data) << a_next_amount;
  assign bits_cur = wide_cur[WIDE_W-1:B];
  assign bits_next = wide_next[WIDE_W-1:B];
  assign mask_cur = a_cur_en ? below(a_cur_hi) & ~below(a_cur_lo) : '0;
  assign mask_next = a_next_en ? below(a_next_hi) : '0;
  assign merged_cur = (slot & ~mask_cur) | (bits_cur & mask_cur);
  assign slot_next = (merged_cur & ~mask_next) | (bits_next & mask_next);
  assign frame = a_from_next ? slot_next : merged_cur;

  always_ff @(posedge clk) begin
    if (a_valid) slot <= slot_next;
  end

  // Step the decompressor on every used frame, from zero in each pattern
  assign a_warmup = a_step && !a_shift;

  cpn_prpg #(
      .INDEX(INDEX)
  ) u_prpg (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed_valid   (seed_valid),
      .seed         (seed),
      .run_step     (run_shift),
      .stream_clear (a_first),
      .stream_step  (a_step),
      .stream_inputs(frame[MAX_COMPRESS_INPUTS-1:0]),
      .inputs_log2  (a_inputs_log2),
      .run_bits     (run_data),
      .stream_bits  (stream_bits)
  );

  // Run the logic BIST on the configured channels
  assign run_channels = channel_mask(width);

  cpn_lbist #(
      .INDEX(INDEX)
  ) u_lbist (
      .clk            (clk),
      .rst_n          (rst_n),
      .bus            (bus),
      .cfg            (cfg),
      .channels       (run_channels),
      .scan_sample    (scan_out_q),
      .hold           (run_hold),
      .shift_request  (run_shift),
      .capture_request(run_capture),
      .seed_valid     (seed_valid),
      .seed           (seed),
      .fail           (run_fail),
      .busy           (lbist_busy),
      .status         (run_status),
      .signature      (run_signature)
  );

  // Take a compressed shift from the decompressor
  assign shift_bits = a_compressed ? stream_bits : frame[MAX_CHANNELS-1:0];

  // Hold the capture marker of a test instruction for N - 1 - k cycles
  // before stage A, so that every such host opens its window together
  if (DELAY == 0) begin : g_no_delay
    assign marker_due  = is_marker;
    assign window_wait = '0;
  end else begin : g_delay
    logic marker_test;

    assign marker_test = is_marker && cpn_wir_test(cfg.instruction);
    assign marker_due  = (is_marker && !marker_test) || (window_wait == DELAY_W'(1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) window_wait <= '0;
      else if (marker_test) window_wait <= DELAY_W'(DELAY);
      else if (window_wait != '0) window_wait <= window_wait - DELAY_W'(1);
    end
  end

  // Shape the window: update alone, then capture with the core's first capture
  assign capture_next = a_marker ? a_capture : (capture_left != '0) ? capture_left - 5'd1 : '0;
  assign update_next = a_marker && a_test;
  assign capture_wr_next = window_first && window_test && (capture_next != '0);
  assign stream_capture = (capture_next != '0) && !update_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_first <= 1'b0;
      window_test  <= 1'b0;
    end else begin
      window_first <= a_marker;
      if (a_marker) window_test <= a_test;
    end
  end

  // Carry channel 0 through the WSP under a serial instruction
  assign serial_shift = a_shift && a_serial;

  // Drive shift, capture and clock enable from the stream or the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_left <= '0;
      scan_capture <= 1'b0;
      scan_shift <= 1'b0;
      scan_in <= '0;
      scan_ce <= '0;
    end else begin
      capture_left <= capture_next;
      scan_capture <= stream_capture || run_capture;
      scan_shift   <= (a_shift && !a_serial) || run_shift;
      if (serial_shift) scan_in <= '0;
      else if (a_shift) scan_in <= shift_bits & channel_mask(a_width);
      else if (run_shift) scan_in <= run_data & run_channels;
      if (serial_shift) scan_ce <= '0;
      else if (a_shift) scan_ce <= channel_mask(a_width);
      else if (run_shift) scan_ce <= run_channels;
      else if (update_next) scan_ce <= '0;
      else if (capture_next != '0) scan_ce <= cfg.capture_ce_mask & CHANNEL_MASK;
      else if (run_capture) scan_ce <= cfg.capture_ce_mask & CHANNEL_MASK;
      else scan_ce <= '0;
    end
  end

  cpn_host_wsp #(
      .INDEX(INDEX)
  ) u_wsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .instruction   (cfg.instruction),
      .serial_shift  (serial_shift),
      .serial_bit    (shift_bits[0]),
      .window_update (update_next),
      .window_capture(capture_wr_next),
      .sticky_clear  (sticky_clear),
      .loading       (wir_loading),
      .wsi           (wsi),
      .wso           (wso),
      .select_wir    (select_wir),
      .shift_wr      (shift_wr),
      .capture_wr    (capture_wr),
      .update_wr     (update_wr),
      .wrapper_error (wrapper_error)
  );

  // Split expect and mask off the shifted frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_compare <= 1'b0;
    else b_compare <= a_shift && a_compare;
  end

  always_ff @(posedge clk) begin
    if (a_shift) begin
      frame_q <= frame;
      b_compressed <= a_compressed;
      b_inputs_log2 <= a_inputs_log2;
      b_width <= a_width;
      b_index <= a_index + SHIFT_W'(a_from_next);
      b_bank <= a_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid <= 1'b0;
    else c_valid <= b_compare;
  end

  // A compressed slot carries expect and mask of the compactor outputs after
  // its inputs, and every active channel enters the compactor
  always_ff @(posedge clk) begin
    c_expect <= MAX_CHANNELS'(frame_q >> b_width);
    if (b_compressed) c_mask <= channel_mask(b_width);
    else c_mask <= MAX_CHANNELS'(frame_q >> (7'(b_width) << 1)) & channel_mask(b_width);
    c_compressed <= b_compressed;
    c_output_expect <= OUTPUT_W'(frame_q >> (7'd1 << b_inputs_log2));
    c_output_mask <= OUTPUT_W'(frame_q >> ((7'd1 << b_inputs_log2) + 7'(OUTPUT_W)));
    c_index <= b_index;
    c_bank <= b_bank;
  end

  // Sample scan-out at the end of the shift cycle, channel 0 from wso under
  // a serial instruction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) serial_sample <= 1'b0;
    else serial_sample <= cpn_wir_serial(cfg.instruction);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_out_q <= '0;
    else if (serial_sample) scan_out_q <= {scan_out[MAX_CHANNELS-1:1], wso} & CHANNEL_MASK;
    else scan_out_q <= scan_out & CHANNEL_MASK;
  end

  // Compact the channels of a compressed host into its outputs
  assign outputs = cpn_compact(scan_out_q & c_mask);
  assign output_difference = (outputs ^ c_output_expect) & c_output_mask;

  // Compare under mask
  assign difference = (scan_out_q ^ c_expect) & c_mask;
  assign shift_difference = c_compressed ? MAX_CHANNELS'(output_difference) : difference;

  always_comb begin
    first_channel = '0;
    for (int i = MAX_CHANNELS - 1; i >= 0; i--) begin
      if (shift_difference[i]) first_channel = 5'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= c_valid && (shift_difference != '0);
  end

  // Log a compacted shift with its output mask above the output XOR
  always_ff @(posedge clk) begin
    d_bank <= c_bank;
    d_index <= c_index;
    d_channel <= first_channel;
    d_compacted <= c_compressed;
    if (c_compressed) d_xor <= MAX_CHANNELS'({c_output_mask, output_difference});
    else d_xor <= difference;
  end

  // Keep the sticky fail of shifts and runs; a fail meeting the clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sticky_fail <= 1'b0;
    else sticky_fail <= d_valid || run_fail || (sticky_fail && !sticky_clear);
  end

  cpn_host_log #(
      .CFG  (CFG),
      .INDEX(INDEX)
  ) u_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (a_first),
      .clear_bank     (a_bank),
      .write_valid    (d_valid),
      .write_bank     (d_bank),
      .write_index    (d_index),
      .write_channel  (d_channel),
      .write_xor      (d_xor),
      .write_compacted(d_compacted),
      .read_req       (log_req),
      .lbist_status   (run_status),
      .lbist_signature(run_signature),
      .read_word      (log_word),
      .count          (log_count)
  );

  assert property (@(posedge clk) disable iff (!rst_n) !(scan_shift && scan_capture))
  else $error("cpn_scan_host %0d: shift while the capture window is open", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) a_shift |-> capture_left <= 5'd1)
  else $error("cpn_scan_host %0d: shift scheduled inside the capture window", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) is_data |-> !(cur_complete && next_complete))
  else $error("cpn_scan_host %0d: two frames completed in one word", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) capture_left != '0 || window_wait != '0 |->
      $stable(
      cfg
  ))
  else $error("cpn_scan_host %0d: configuration changed inside the capture window", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) is_data |-> $stable(cfg))
  else $error("cpn_scan_host %0d: data word in the cycle the configuration switched", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) is_marker |-> capture_left == '0 &&
      window_wait == '0)
  else $error("cpn_scan_host %0d: marker inside the capture window", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) a_shift |-> window_wait == '0)
  else $error("cpn_scan_host %0d: shift scheduled before a delayed capture window", INDEX);

  assert property (@(posedge clk) disable iff (!rst_n) !(a_shift && (run_shift || run_capture)))
  else $error("cpn_scan_host %0d: stream and run drive the channels together", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !(stream_capture && (run_shift || run_capture)))
  else $error("cpn_scan_host %0d: run inside a capture window of the stream", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) run_hold |=> !a_valid && !a_marker && !a_first)
  else $error("cpn_scan_host %0d: chain word acted on during a run", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) run_hold |-> lbist_busy)
  else $error("cpn_scan_host %0d: run without the busy flag", INDEX);

  // Track the stretch from an abort marker to the next data word or run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_abort <= 1'b0;
    else if (bus.kind == NET_DATA || bus.kind == NET_LBIST) after_abort <= 1'b0;
    else if (is_abort) after_abort <= 1'b1;
  end

  assign abort_quiet = is_abort || (after_abort && bus.kind != NET_DATA);

  assert property (@(posedge clk) disable iff (!rst_n) abort_quiet |-> ##2 !scan_shift && !$rose(
      scan_capture
  ))
  else $error("cpn_scan_host %0d: shift or capture after an abort marker", INDEX);

  assert property (@(posedge clk) disable iff (!rst_n) a_warmup |=> !scan_shift && scan_ce == '0)
  else $error("cpn_scan_host %0d: shift or clock enable in a warm-up frame", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) a_warmup |=> !b_compare)
  else $error("cpn_scan_host %0d: compare of a warm-up frame", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) a_shift && a_compressed |-> a_step)
  else $error("cpn_scan_host %0d: compressed shift outside the used frames", INDEX);

  assert property (@(posedge clk) disable iff (!rst_n) a_shift |=> scan_shift || shift_wr)
  else $error("cpn_scan_host %0d: frame to shift latency differs", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) a_shift && a_compare |-> ##2 c_valid)
  else $error("cpn_scan_host %0d: shift to compare latency differs", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> $past(
      scan_shift || (shift_wr && !select_wir)
  ))
  else $error("cpn_scan_host %0d: compare of a cycle without a shift", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> $past(c_valid))
  else $error("cpn_scan_host %0d: compare to log write latency differs", INDEX);

  // Age each capture marker, and close its log bank once its last write is due
  assign capture_seen = (bus.kind == NET_MARKER) && !marker.pattern_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_age <= '0;
    else marker_age <= {marker_age[WRITE_BOUND-2:0], capture_seen};
  end

  always_ff @(posedge clk) begin
    marker_bank <= {marker_bank[WRITE_BOUND-2:0], marker.pattern[0]};
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_closed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_closed[bank] <= 1'b0;
      else if (a_first && a_bank == bank[0]) bank_closed[bank] <= 1'b0;
      else if (marker_age[WRITE_BOUND-1] && marker_bank[WRITE_BOUND-1] == bank[0])
        bank_closed[bank] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> !bank_closed[d_bank])
  else $error("cpn_scan_host %0d: log write after the merger may have read its pattern", INDEX);

  // Wrapper serial port
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_wr && capture_left != '0))
  else $error("cpn_scan_host %0d: shift_wr inside the capture window", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_shift && (capture_wr || update_wr)))
  else $error("cpn_scan_host %0d: WPP shift with capture_wr or update_wr", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) update_wr |->
      select_wir || (window_first && window_test && capture_left != '0 && !scan_capture))
  else $error("cpn_scan_host %0d: update_wr outside its window cycle and WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) capture_wr |-> select_wir || ($past(
      window_first && window_test
  ) && scan_capture))
  else $error("cpn_scan_host %0d: capture_wr outside its window cycle and WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) wir_loading || select_wir |->
      bus.kind == NET_IDLE)
  else $error("cpn_scan_host %0d: bus word at the host during its WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) lbist_busy |->
      !select_wir && !shift_wr && !capture_wr && !update_wr)
  else $error("cpn_scan_host %0d: WSP strobe during a logic BIST run", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) shift_wr && !select_wir |-> !scan_shift &&
      scan_in == '0 && scan_ce == '0)
  else $error("cpn_scan_host %0d: WPP driven in a serial shift", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) window_wait != '0 |->
      !scan_capture && !a_shift && !is_data)
  else $error("cpn_scan_host %0d: shift or capture before a delayed capture window", INDEX);

endmodule
