// Decompressor inputs of a compressed scan host

`include "scan_bus_stimulus.svh"

module scan_decompress
  import cpn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pkt_eop,
    input logic [      WORD_W-1:0] pkt_word,
    input logic [MAX_CHANNELS-1:0] scan_out,
    input logic [             2:0] frames_minus1,
    input logic [             3:0] frame_bits,
    input logic [             3:0] offset,
    input logic                    length_minus1,
    input logic                    channels_minus1,
    input logic [             1:0] inputs_log2
);

  // One node
  localparam cpn_cfg_t CFG = scan_net_cfg(1);
  localparam int unsigned B = 8;
  localparam int unsigned CONFIG_WORDS = 5;

  // Sizes of the proof: P of 1 to 6, F of 8 to 12 with P F up to 64 bits
  localparam int unsigned MAX_FRAMES = 6;
  localparam int unsigned PATTERN_BITS = 64;
  localparam int unsigned PATTERN_WORDS = PATTERN_BITS / WORD_W;

  // Network
  logic                                    pkt_valid;
  logic                                    pkt_ready;
  cpn_pkt_beat_t                           pkt;
  logic                                    net_partial;
  logic                                    net_any_active;
  logic                                    net_drained;
  cpn_net_bus_t                            root_bus;
  cpn_net_bus_t                            host_bus;
  cpn_node_cfg_t                           cfg;
  logic                                    cfg_disagree;
  logic                                    sticky_fail;
  logic            [MAX_CHANNELS-1:0]      scan_in;
  logic                                    scan_shift;
  logic                                    scan_capture;
  logic            [MAX_CHANNELS-1:0]      scan_ce;
  logic            [      WORD_W-1:0]      log_word;
  logic            [             1:0][4:0] log_count;
  logic                                    lbist_busy;

  // Stimulus
  logic                                    started;
  logic            [            14:0]      choice;
  logic            [            14:0]      choice_q;
  logic            [             3:0]      frames;
  logic            [             4:0]      frame_width;
  logic            [             3:0]      inputs;
  logic            [             5:0]      warmup;
  logic            [             1:0]      length;
  logic            [MAX_CHANNELS-1:0]      used_channels;
  logic                                    config_sent;
  logic            [             2:0]      config_word;
  logic            [      WORD_W-1:0]      config_data;
  logic            [             6:0]      pattern_length;
  logic            [             1:0]      word_count;
  logic            [             1:0]      word_in_pattern;
  logic            [             1:0]      pattern_sent;
  logic            [PATTERN_BITS-1:0]      sent_bits       [2];

  // Frames at the host
  cpn_net_marker_t                         marker;
  logic            [             1:0]      host_pattern;
  logic            [             3:0]      host_word;
  logic                                    word_done;
  logic                                    frame_done;
  logic            [             2:0]      frame;
  logic            [             6:0]      slot_start;
  logic                                    used;
  logic                                    warmup_frame;
  logic                                    first_used;
  logic            [             7:0]      frame_inputs;

  // Expected step, two cycles after the word reaches the host
  logic            [             1:0]      step_due;
  logic            [             1:0]      warmup_due;
  logic            [             1:0]      shift_due;
  logic            [             1:0]      first_due;
  logic            [             1:0]      start_due;
  logic            [             1:0]      last_due;
  logic            [             7:0]      inputs_due      [2];
  logic            [             1:0]      pattern_due     [2];
  logic            [      WORD_W-1:0]      state;
  logic            [      WORD_W-1:0]      state_q;
  logic            [MAX_CHANNELS-1:0]      scan_in_q;
  logic            [      WORD_W-1:0]      step_base;
  logic            [      WORD_W-1:0]      expected;
  logic            [MAX_CHANNELS-1:0]      phase_bits;

  // Cover bookkeeping
  logic                                    loaded;
  logic                                    carried;
  logic                                    skipped;

  // Root, node and host. With compare off no host logs, so the merger is
  // taken to finish every pattern at once, as in scan_delivery.
  scan_bus_root #(
      .CFG(CFG)
  ) u_bus_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .abort_pattern (1'b0),
      .logs_behind   (1'b0),
      .bus           (root_bus),
      .net_partial   (net_partial),
      .net_any_active(net_any_active),
      .net_drained   (net_drained)
  );

  cpn_node #(
      .INDEX(0)
  ) u_node (
      .clk         (clk),
      .rst_n       (rst_n),
      .bus_in      (root_bus),
      .bus_out     (host_bus),
      .cfg         (cfg),
      .cfg_disagree(cfg_disagree)
  );

  cpn_scan_host #(
      .CFG  (CFG),
      .INDEX(0)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .bus          (host_bus),
      .cfg          (cfg),
      .sticky_clear (1'b0),
      .sticky_fail  (sticky_fail),
      .scan_in      (scan_in),
      .scan_shift   (scan_shift),
      .scan_capture (scan_capture),
      .scan_ce      (scan_ce),
      .scan_out     (scan_out),
      .wsi          (),
      .wso          (1'b0),
      .select_wir   (),
      .shift_wr     (),
      .capture_wr   (),
      .update_wr    (),
      .wrapper_error(),
      .log_req      ('0),
      .log_word     (log_word),
      .log_count    (log_count),
      .lbist_busy   (lbist_busy)
  );

  // Reset once, at the start
  scan_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // Hold the solver's configuration for the run: any d, chains of one or two
  // bits, one or two channels, any slot offset, compare off and windows of
  // one cycle. A slot past the frame end is allowed and never completes.
  assign choice = {frames_minus1, frame_bits, offset, length_minus1, channels_minus1, inputs_log2};

  always_ff @(posedge clk) choice_q <= choice;

  always_comb begin
    if (started) assume (choice == choice_q);
  end

  assign frames = 4'(frames_minus1) + 4'd1;
  assign frame_width = 5'd8 + 5'(frame_bits);
  assign inputs = 4'd1 << inputs_log2;
  assign warmup = 6'd32 >> inputs_log2;
  assign length = 2'(length_minus1) + 2'd1;
  assign used_channels = channels_minus1 ? MAX_CHANNELS'(3) : MAX_CHANNELS'(1);
  assign pattern_length = 7'(frames) * 7'(frame_width);

  always_comb begin
    assume (frames <= 4'(MAX_FRAMES));
    assume (frame_width <= 5'd12);
    assume (pattern_length <= 7'(PATTERN_BITS));
  end

  // Send one CONFIG for node 0, then STREAM packets of any length and data
  always_comb begin
    case (config_word)
      3'd0: config_data = {1'b1, 15'd0, 13'd0, frames_minus1};
      3'd1: config_data = 32'(frame_width);
      3'd2: config_data = {3'd0, 9'd0, offset, 1'b0, 4'd0, channels_minus1, 1'b0, 1'b1, 2'd0, 6'd0};
      3'd3: config_data = {9'd0, inputs_log2, 1'b1, 4'd0, 15'd0, length_minus1};
      default: config_data = 32'h3;
    endcase
  end

  scan_config_stream #(
      .CONFIG_WORDS(CONFIG_WORDS),
      .HOLD_DATA   (1'b1)
  ) u_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_ready     (pkt_ready),
      .net_any_active(net_any_active),
      .config_data   (config_data),
      .stream_eop    (pkt_eop),
      .stream_data   (pkt_word),
      .pkt_valid     (pkt_valid),
      .pkt           (pkt),
      .config_sent   (config_sent),
      .config_word   (config_word)
  );

  // Keep the bits of the first two patterns as sent, pattern bit f F + i
  // being frame bit i of frame f
  assign word_count = 2'((pattern_length + 7'd31) >> 5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_in_pattern <= '0;
      pattern_sent <= '0;
    end else if (pkt_valid && pkt_ready && config_sent) begin
      if (word_in_pattern == word_count - 2'd1) begin
        word_in_pattern <= '0;
        if (pattern_sent != 2'd2) pattern_sent <= pattern_sent + 2'd1;
      end else begin
        word_in_pattern <= word_in_pattern + 2'd1;
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_sent
    for (genvar w = 0; w < PATTERN_WORDS; w++) begin : g_word
      always_ff @(posedge clk) begin
        if (pkt_valid && pkt_ready && config_sent && pattern_sent == 2'(p) &&
            word_in_pattern == 2'(w))
          sent_bits[p][w*WORD_W+:WORD_W] <= pkt.data;
      end
    end
  end

  // Count the host's patterns by their capture markers and its data words
  // within one; word n carries pattern bits 8 n to 8 n + 7
  assign marker = cpn_net_marker_t'(host_bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign word_done = (host_bus.kind == NET_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pattern <= '0;
      host_word <= '0;
    end else if (host_bus.kind == NET_MARKER) begin
      host_word <= '0;
      if (host_pattern != 2'd3) host_pattern <= host_pattern + 2'd1;
    end else if (word_done) begin
      host_word <= host_word + 4'd1;
    end
  end

  // Find the frame whose slot ends in this word. Slots end F >= B bits
  // apart, so at most one does. Number its use as the specification does:
  // u = f + I + L - P, used from u = 0, warm-up below u = I.
  always_comb begin
    frame_done = 1'b0;
    frame = '0;
    for (int f = 0; f < MAX_FRAMES; f++) begin
      if (4'(f) < frames && 5'(offset) + 5'(inputs) <= frame_width &&
          ((7'(f) * 7'(frame_width) + 7'(offset) + 7'(inputs) - 7'd1) >> 3) == 7'(host_word)) begin
        frame_done = word_done;
        frame = 3'(f);
      end
    end
    slot_start = 7'(frame) * 7'(frame_width) + 7'(offset);
    used = 7'(frame) + 7'(warmup) + 7'(length) >= 7'(frames);
    warmup_frame = used && 4'(frame) + 4'(length) < frames;
    first_used = 7'(frame) + 7'(warmup) + 7'(length) == 7'(frames) ||
        (frame == '0 && 7'(warmup) + 7'(length) > 7'(frames));
    for (int i = 0; i < 8; i++) begin
      frame_inputs[i] = (4'(i) < inputs) && sent_bits[host_pattern[0]][6'(slot_start+7'(i))];
    end
  end

  // Delay the frame to the cycle its shift would come, two after the host
  // takes the word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_due <= '0;
      warmup_due <= '0;
      shift_due <= '0;
      first_due <= '0;
      start_due <= '0;
      last_due <= '0;
      pattern_due[0] <= '0;
      pattern_due[1] <= '0;
    end else begin
      step_due <= {step_due[0], frame_done && used};
      warmup_due <= {warmup_due[0], frame_done && warmup_frame};
      shift_due <= {shift_due[0], frame_done && used && !warmup_frame};
      first_due <= {first_due[0], first_used};
      start_due <= {start_due[0], word_done && host_word == '0};
      last_due <= {last_due[0], frame_done && 4'(frame) == frames - 4'd1};
      pattern_due[0] <= host_pattern;
      pattern_due[1] <= pattern_due[0];
    end
  end

  always_ff @(posedge clk) begin
    inputs_due[0] <= frame_inputs;
    inputs_due[1] <= inputs_due[0];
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
      2'd0: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due[1], 0);
      2'd1: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due[1], 1);
      2'd2: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due[1], 2);
      default: expected = tb_prpg_pkg::decompress_step(step_base, inputs_due[1], 3);
    endcase
  end

  for (genvar c = 0; c < MAX_CHANNELS; c++) begin : g_phase_bits
    assign phase_bits[c] = tb_prpg_pkg::phase_bit(state, 5'(c));
  end

  // Check the first two patterns
  always_comb begin
    if (rst_n && pattern_due[1] <= 2'd1) begin
      // Step once per used frame with its inputs, else keep the register, or
      // clear it at the pattern's first word
      if (step_due[1])
        assert (state == expected);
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
      loaded  <= 1'b0;
      carried <= 1'b0;
      skipped <= 1'b0;
    end else begin
      if (warmup_due[1] && state[WORD_W-1]) loaded <= 1'b1;
      if (host_bus.kind == NET_MARKER && host_pattern == '0 && state != '0) carried <= 1'b1;
      if (word_done && host_word != '0 && !frame_done && host_pattern == '0) skipped <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (shift_due[1] && inputs_log2 == 2'd0 && scan_in[1]);
      cover (shift_due[1] && inputs_log2 == 2'd1 && scan_in[1]);
      cover (shift_due[1] && inputs_log2 == 2'd2 && scan_in[1]);
      cover (shift_due[1] && inputs_log2 == 2'd3 && scan_in[1] && loaded);
      cover (shift_due[1] && inputs_log2 == 2'd3 && frames == 4'd6 && skipped);
      cover (step_due[1] && first_due[1] && pattern_due[1] == 2'd1 && carried);
      cover (shift_due[1] && last_due[1] && pattern_due[1] == 2'd1 && pattern_length > 7'd56 &&
             5'(offset) + 5'(inputs) == frame_width);
      cover (step_due[1] && inputs_log2 == 2'd3 && 4'(offset) + 4'd8 > 4'd8 &&
             inputs_due[1] == 8'hFF);
    end
  end

endmodule
