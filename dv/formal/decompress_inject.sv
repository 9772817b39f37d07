// Decompressor inputs of a compressed scan host, from its bus

`include "scan_bus_stimulus.svh"

module decompress_inject
  import cpn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    send_data,
    input logic                    send_marker,
    input logic                    send_abort,
    input logic [             7:0] word_data,
    input logic [MAX_CHANNELS-1:0] scan_out,
    input logic [             5:0] frames_minus1,
    input logic [             5:0] frame_bits,
    input logic [             4:0] offset,
    input logic [             5:0] length_minus1,
    input logic                    channels_minus1,
    input logic [             1:0] inputs_log2,
    input logic                    compare,
    input logic [             3:0] capture_minus1,
    input logic [             1:0] capture_ce_mask
);

  // Host 1 of two
  localparam cpn_cfg_t CFG = scan_net_cfg(2);
  localparam int unsigned B = 8;

  // Sizes of the proof: F of B to 32, P and L of 1 to 64
  localparam int unsigned MAX_FRAME_BITS = 32;

  cpn_net_bus_t                            bus;
  cpn_node_cfg_t                           cfg;
  logic                                    sticky_fail;
  logic            [MAX_CHANNELS-1:0]      scan_in;
  logic                                    scan_shift;
  logic                                    scan_capture;
  logic            [MAX_CHANNELS-1:0]      scan_ce;
  logic            [      WORD_W-1:0]      log_word;
  logic            [             1:0][4:0] log_count;
  logic                                    lbist_busy;

  // Configuration
  logic                                    started;
  logic            [            37:0]      choice;
  logic            [            37:0]      choice_q;
  logic            [             6:0]      frames;
  logic            [             6:0]      length;
  logic            [             3:0]      inputs;
  logic            [             5:0]      warmup;
  logic            [             6:0]      slot_size;
  logic            [             6:0]      slot_end;
  logic            [             6:0]      used_frames;
  logic            [MAX_CHANNELS-1:0]      used_channels;

  // Words of the bus
  logic                                    settled;
  logic                                    quiet;
  logic            [             4:0]      gap_left;
  logic            [             5:0]      pos;
  logic            [             5:0]      frame;
  logic                                    in_pattern;
  logic                                    bank;
  logic                                    end_pending;
  logic            [             6:0]      frames_left;
  logic                                    frame_end;
  logic            [             5:0]      split;
  logic                                    pattern_end;
  logic                                    data_word;
  cpn_net_data_t                           word;
  cpn_net_marker_t                         marker;

  // Slot inputs as the words carry them, a cycle after the word
  logic            [             7:0]      in_cur;
  logic            [             7:0]      in_next;
  logic            [             7:0]      cur_bits;
  logic            [             7:0]      next_bits;
  logic                                    cur_complete;
  logic                                    next_complete;
  logic            [             6:0]      done_left;
  logic                                    word_q;
  logic            [             7:0]      in_cur_q;
  logic            [             7:0]      in_next_q;
  logic            [             7:0]      cur_bits_q;
  logic            [             7:0]      next_bits_q;
  logic                                    next_complete_q;
  logic            [             7:0]      captured;
  logic            [             7:0]      frame_inputs;

  // Expected step, two cycles after the word reaches the host
  logic            [             1:0]      step_due;
  logic            [             1:0]      warmup_due;
  logic            [             1:0]      shift_due;
  logic            [             1:0]      first_due;
  logic            [             1:0]      start_due;
  logic            [             7:0]      inputs_due;
  logic                                    fresh;
  logic                                    fresh_q;
  logic            [      WORD_W-1:0]      state;
  logic            [      WORD_W-1:0]      state_q;
  logic            [MAX_CHANNELS-1:0]      scan_in_q;
  logic            [      WORD_W-1:0]      step_base;
  logic            [      WORD_W-1:0]      expected;
  logic            [MAX_CHANNELS-1:0]      phase_bits;

  // Frames ending at this word
  logic                                    frame_taken;
  logic                                    used_taken;

  // Cover bookkeeping
  logic                                    aborted;
  logic                                    split_step;

  cpn_scan_host #(
      .CFG  (CFG),
      .INDEX(1)
  ) u_host (
      .clk         (clk),
      .rst_n       (rst_n),
      .bus         (bus),
      .cfg         (cfg),
      .sticky_clear(1'b0),
      .sticky_fail (sticky_fail),
      .scan_in     (scan_in),
      .scan_shift  (scan_shift),
      .scan_capture(scan_capture),
      .scan_ce     (scan_ce),
      .scan_out     (scan_out),
      .wsi          (),
      .wso          (1'b0),
      .select_wir   (),
      .shift_wr     (),
      .capture_wr   (),
      .update_wr    (),
      .wrapper_error(),
      .log_req     ('0),
      .log_word    (log_word),
      .log_count   (log_count),
      .lbist_busy  (lbist_busy)
  );

  // Start in reset; rst_n may fall again at any cycle
  scan_reset #(
      .ONCE(1'b0)
  ) u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // Hold the solver's configuration for the run: a compressed host at any
  // d, any slot offset, chain, window and compare, one or two channels
  assign choice = {frames_minus1, frame_bits, offset, length_minus1, channels_minus1, inputs_log2,
                   compare, capture_minus1, capture_ce_mask};

  always_ff @(posedge clk) choice_q <= choice;

  always_comb begin
    if (started) assume (choice == choice_q);
    assume (frame_bits >= 6'(B) && 6'(frame_bits) <= 6'(MAX_FRAME_BITS));
  end

  always_comb begin
    cfg = '0;
    cfg.active = 1'b1;
    cfg.compare = compare;
    cfg.compressed = 1'b1;
    cfg.inputs_log2 = inputs_log2;
    cfg.channels_minus1 = 5'(channels_minus1);
    cfg.slot_offset = FRAME_W'(offset);
    cfg.length_minus1 = SHIFT_W'(length_minus1);
    cfg.capture_minus1 = capture_minus1;
    cfg.capture_ce_mask = MAX_CHANNELS'(capture_ce_mask);
  end

  assign frames = 7'(frames_minus1) + 7'd1;
  assign length = 7'(length_minus1) + 7'd1;
  assign inputs = 4'd1 << inputs_log2;
  assign warmup = 6'd32 >> inputs_log2;
  assign slot_size = 7'(inputs) + (compare ? 7'd16 : 7'd0);
  assign slot_end = 7'(offset) + slot_size;
  assign used_frames = (7'(warmup) + length < frames) ? 7'(warmup) + length : frames;
  assign used_channels = channels_minus1 ? MAX_CHANNELS'(3) : MAX_CHANNELS'(1);

  // Keep the bus quiet after markers, as the root does, and send nothing in
  // the first cycle after reset, before the host has taken its geometry
  scan_marker_gap u_gap (
      .clk     (clk),
      .rst_n   (rst_n),
      .bus     (bus),
      .cfg     (cfg),
      .quiet   (quiet),
      .gap_left(gap_left)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // Send the frames of each pattern in words of B bits, each word placed in
  // its frame as the root places it, then a capture marker. An abort marker
  // may come at any word boundary and restarts the pattern.
  assign frames_left = frames - 7'd1 - 7'(frame);
  assign frame_end = 7'(pos) + 7'(B) >= 7'(frame_bits);
  assign split = frame_end ? frame_bits - pos : 6'(B);
  assign pattern_end = frame_end && frames_left == '0;
  assign data_word = send_data && settled && !quiet && !end_pending;

  always_comb begin
    word = '0;
    word.first = !in_pattern;
    word.bank = bank;
    word.frames_left = SHIFT_W'(frames_left);
    word.frame_pos = FRAME_W'(pos);
    word.split = split;
    word.data = WORD_W'(word_data);
    marker = '0;
    marker.pattern_abort = !send_marker;
    marker.pattern = PATTERN_W'(bank);
    bus.kind = NET_IDLE;
    bus.payload = '0;
    if (data_word) begin
      bus.kind = NET_DATA;
      bus.payload = NET_PAYLOAD_W'(word);
    end else if (settled && !quiet && (send_marker ? end_pending : send_abort && !end_pending)) begin
      bus.kind = NET_MARKER;
      bus.payload = NET_PAYLOAD_W'(marker);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos <= '0;
      frame <= '0;
      in_pattern <= 1'b0;
      bank <= 1'b0;
      end_pending <= 1'b0;
    end else if (data_word) begin
      in_pattern <= !pattern_end;
      end_pending <= pattern_end;
      if (pattern_end) begin
        pos <= '0;
        frame <= '0;
      end else if (frame_end) begin
        pos <= pos + 6'(B) - frame_bits;
        frame <= frame + 6'd1;
      end else begin
        pos <= pos + 6'(B);
      end
    end else if (bus.kind == NET_MARKER) begin
      if (end_pending) begin
        end_pending <= 1'b0;
        bank <= !bank;
      end else begin
        pos <= '0;
        frame <= '0;
        in_pattern <= 1'b0;
      end
    end
  end

  // Find the slot's input bits in the word. Word bits below split are frame
  // bits pos and up, and those above it bits 0 and up of the next frame.
  // Bits past the slot are never taken.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      in_cur[i] = 7'(i) < slot_size && 7'(offset) + 7'(i) >= 7'(pos) &&
          7'(offset) + 7'(i) < 7'(pos) + 7'(split);
      in_next[i] = 7'(i) < slot_size && frames_left != '0 &&
          7'(offset) + 7'(i) < 7'(B) - 7'(split);
      cur_bits[i] = word_data[3'(7'(offset) + 7'(i) - 7'(pos))];
      next_bits[i] = word_data[3'(7'(split) + 7'(offset) + 7'(i))];
    end
  end

  // The slot of the current frame or of the next one ends in this word
  assign cur_complete = slot_end > 7'(pos) && slot_end <= 7'(pos) + 7'(split);
  assign next_complete = frames_left != '0 && slot_end <= 7'(B) - 7'(split);
  assign done_left = next_complete ? frames_left - 7'd1 : frames_left;

  // Collect the inputs a cycle after the word, as the host's slot does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_q <= 1'b0;
    else word_q <= data_word;
  end

  always_ff @(posedge clk) begin
    in_cur_q <= in_cur;
    in_next_q <= in_next;
    cur_bits_q <= cur_bits;
    next_bits_q <= next_bits;
    next_complete_q <= next_complete;
  end

  always_ff @(posedge clk) begin
    if (word_q) begin
      for (int i = 0; i < 8; i++) begin
        if (in_next_q[i]) captured[i] <= next_bits_q[i];
        else if (in_cur_q[i]) captured[i] <= cur_bits_q[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      if (4'(i) >= inputs) frame_inputs[i] = 1'b0;
      else if (next_complete_q) frame_inputs[i] = next_bits_q[i];
      else if (in_cur_q[i]) frame_inputs[i] = cur_bits_q[i];
      else frame_inputs[i] = captured[i];
    end
  end

  // Start the collected bits equal to the slot register, which no reset
  // clears either, and hold them equal. A bit is always taken in its frame
  // before the frame ends, so the start value is never an input, and the
  // equality only spares the solver from finding that out.
  always_comb begin
    if (!started) assume (captured == u_host.slot[7:0]);
    else assert (captured == u_host.slot[7:0]);
  end

  // Hold the lemmas that make the induction close: words inside the pattern,
  // a clear register until the first used frame, no logic BIST run without
  // its words, and a capture window that ends K - 1 cycles before the quiet
  // time after its marker
  always_comb begin
    if (started) begin
      assert (7'(frame) < frames && pos < frame_bits);
      if (!in_pattern) assert (pos == '0 && frame == '0);
      assert (!u_host.run_hold);
      if (fresh_q) assert (state == '0);
      assert (u_host.capture_left == '0 ||
              u_host.capture_left + 5'(CAPTURE_MARGIN) <= gap_left + 5'd1);
      if (u_host.a_marker) assert (u_host.a_capture + 5'(CAPTURE_MARGIN) <= gap_left + 5'd1);
    end
  end

  // Name a word that ends a frame, and one that ends a used frame
  assign frame_taken = data_word && (cur_complete || next_complete);
  assign used_taken  = frame_taken && done_left < used_frames;

  // Track a pattern whose first used frame has not come yet, from its first
  // word on. The register starts from zero at that frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh   <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= fresh;
      if (used_taken) fresh <= 1'b0;
      else if (data_word && !in_pattern) fresh <= 1'b1;
    end
  end

  // Delay the frame to the cycle its step shows, two after the host takes
  // the word. Frames with done_left below L + I are used, below L shifted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_due <= '0;
      warmup_due <= '0;
      shift_due <= '0;
      first_due <= '0;
      start_due <= '0;
    end else begin
      step_due <= {step_due[0], used_taken};
      warmup_due <= {warmup_due[0], used_taken && done_left >= length};
      shift_due <= {shift_due[0], frame_taken && done_left < length};
      first_due <= {first_due[0], fresh || !in_pattern};
      start_due <= {start_due[0], data_word && !in_pattern};
    end
  end

  always_ff @(posedge clk) begin
    inputs_due <= frame_inputs;
    state_q <= state;
    scan_in_q <= scan_in;
  end

  // Expect the register before the step, or zero at the pattern's first
  // used frame, stepped once with the frame's inputs at their stages
  assign state = u_host.u_prpg.state;
  assign step_base = first_due[1] ? '0 : state_q;

  // Call the reference with a constant d, whose loop the front end unrolls
  always_comb begin
    case (inputs_log2)
      2'd0: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due, 0);
      2'd1: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due, 1);
      2'd2: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due, 2);
      default: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due, 3);
    endcase
  end

  for (genvar c = 0; c < MAX_CHANNELS; c++) begin : g_phase_bits
    assign phase_bits[c] = tb_prpg_pkg::phase_bit(state, 5'(c));
  end

  always_comb begin
    if (rst_n) begin
      // Step once per used frame with its inputs, else keep the register, or
      // clear it at the pattern's first word
      if (step_due[1]) assert (state == expected);
      else assert (state == state_q || (start_due[1] && state == '0));

      // Shift only on shift frames, from the stepped register
      assert (scan_shift == shift_due[1]);
      if (shift_due[1]) begin
        assert (scan_in == (phase_bits & used_channels));
        assert (scan_ce == used_channels);
      end

      // Keep the ports still in a warm-up frame
      if (warmup_due[1]) assert (scan_ce == '0 && scan_in == scan_in_q);
    end
  end

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted <= 1'b0;
      split_step <= 1'b0;
    end else begin
      if (bus.kind == NET_MARKER && marker.pattern_abort && in_pattern) aborted <= 1'b1;
      if (data_word && next_complete && done_left < used_frames) split_step <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int d = 0; d < 4; d++) begin
        cover (shift_due[1] && inputs_log2 == 2'(d) && frames >= 7'(warmup) + length &&
               scan_in[1]);
      end
      cover (shift_due[1] && compare && inputs_log2 == 2'd3 && inputs_due == 8'hFF);
      cover (step_due[1] && first_due[1] && frames < 7'(warmup) + length && state_q != '0);
      cover (step_due[1] && aborted && split_step);
      cover (warmup_due[1] && state[WORD_W-1]);
    end
  end

endmodule
