// Scan bit delivery of the scan network

`include "scan_bus_stimulus.svh"

module scan_delivery
  import cpn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pkt_eop,
    input logic          [MAX_CHANNELS-1:0] scan_out_0,
    input logic          [MAX_CHANNELS-1:0] scan_out_1,
    input logic          [             1:0] frames,
    input logic          [             4:0] frame_bits,
    input logic          [             4:0] offset_0,
    input logic          [             4:0] offset_1,
    input logic          [             1:0] length_0,
    input logic          [             1:0] length_1,
    input logic          [             1:0] capture_0,
    input logic          [             1:0] capture_1,
    input logic          [             2:0] tracked_pattern,
    input logic          [             1:0] tracked_frame,
    input logic          [             4:0] tracked_bit
);

  // Two nodes
  localparam cpn_cfg_t CFG = scan_net_cfg(2);
  localparam int unsigned N = 2;
  localparam int unsigned B = 8;
  localparam int unsigned CONFIG_WORDS = 8;
  localparam int unsigned PATTERN_COUNT_W = 3;

  logic                                  pkt_valid;
  logic                                  pkt_ready;
  cpn_pkt_beat_t                         pkt;
  logic                                  net_partial;
  logic                                  net_any_active;
  logic                                  net_drained;
  logic                                  lbist_busy        [N];
  cpn_net_bus_t                          chain             [N+1];
  cpn_node_cfg_t                         node_cfg          [N];
  logic                                  cfg_disagree      [N];
  logic                                  sticky_fail       [N];
  logic              [       WORD_W-1:0] log_word          [N];
  logic              [         1:0][4:0] log_count         [N];
  logic              [ MAX_CHANNELS-1:0] scan_in           [N];
  logic                                  scan_shift        [N];
  logic                                  scan_capture      [N];
  logic              [ MAX_CHANNELS-1:0] scan_ce           [N];
  logic              [ MAX_CHANNELS-1:0] scan_out          [N];

  logic                                  started;
  logic              [             34:0] choice;
  logic              [             34:0] choice_q;
  logic                                  config_sent;
  logic              [              2:0] config_word;
  logic              [       WORD_W-1:0] config_data;
  logic              [       WORD_W-1:0] stream_data;
  logic              [              5:0] pattern_bits;
  logic              [              1:0] pattern_words;
  logic              [              1:0] word_in_pattern;
  logic              [PATTERN_COUNT_W-1:0] pattern_sent;
  logic              [              5:0] tracked_index;
  logic                                  tracked_valid;
  logic                                  tracked_word;
  logic              [N-1:0]             hit;
  logic              [N-1:0]             dest;
  logic              [              4:0] dest_channel     [N];
  logic              [              1:0] dest_shift       [N];
  logic              [              1:0] width            [N];
  logic              [              2:0] length           [N];
  logic              [PATTERN_COUNT_W-1:0] host_pattern   [N];
  logic              [              2:0] host_shifts      [N];
  logic              [N-1:0]             capture_q;
  logic              [N-1:0]             delivered;
  logic              [N-1:0]             second_pattern;

  assign scan_out[0] = scan_out_0;
  assign scan_out[1] = scan_out_1;

  // Root, nodes and hosts of the network. With compare off no host logs
  // anything, and the merger only paces the root, so it is taken to finish
  // every pattern at once.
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
      .bus           (chain[0]),
      .net_partial   (net_partial),
      .net_any_active(net_any_active),
      .net_drained   (net_drained)
  );

  for (genvar k = 0; k < N; k++) begin : g_node
    cpn_node #(
        .INDEX(k)
    ) u_node (
        .clk         (clk),
        .rst_n       (rst_n),
        .bus_in      (chain[k]),
        .bus_out     (chain[k+1]),
        .cfg         (node_cfg[k]),
        .cfg_disagree(cfg_disagree[k])
    );

    cpn_scan_host #(
        .CFG  (CFG),
        .INDEX(k)
    ) u_host (
        .clk         (clk),
        .rst_n       (rst_n),
        .bus         (chain[k+1]),
        .cfg         (node_cfg[k]),
        .sticky_clear(1'b0),
        .sticky_fail (sticky_fail[k]),
        .scan_in     (scan_in[k]),
        .scan_shift  (scan_shift[k]),
        .scan_capture(scan_capture[k]),
        .scan_ce     (scan_ce[k]),
        .scan_out     (scan_out[k]),
        .wsi          (),
        .wso          (1'b0),
        .select_wir   (),
        .shift_wr     (),
        .capture_wr   (),
        .update_wr    (),
        .wrapper_error(),
        .log_req     ('0),
        .log_word    (log_word[k]),
        .log_count   (log_count[k]),
        .lbist_busy  (lbist_busy[k])
    );
  end

  // Reset once, at the start
  scan_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // Hold the solver's choice of configuration and tracked bit for the run:
  // P of 2 frames, F of 8 to 12 bits, host 0 with one channel and host 1
  // with two, chains of one and two bits, windows of one cycle, and one
  // frame bit of the first or second pattern
  assign choice = {frames, frame_bits, offset_0, offset_1, length_0, length_1, capture_0,
                   capture_1, tracked_pattern, tracked_frame, tracked_bit};

  always_ff @(posedge clk) choice_q <= choice;

  always_comb begin
    if (started) assume (choice == choice_q);
  end

  // Keep the configuration legal and small
  assign width[0] = 2'd1;
  assign width[1] = 2'd2;
  assign length[0] = 3'(length_0) + 3'd1;
  assign length[1] = 3'(length_1) + 3'd1;

  always_comb begin
    assume (frames == 2'd1 && capture_0 == 2'd0 && capture_1 == 2'd0);
    assume (tracked_pattern <= 3'd1);
    assume (frame_bits >= 5'(B) && frame_bits <= 5'd12);
    assume (6'(offset_0) + 6'd1 <= 6'(frame_bits));
    assume (6'(offset_1) + 6'd2 <= 6'(frame_bits));
    assume (length[0] <= 3'(frames) + 3'd1 && length[1] <= 3'(frames) + 3'd1);
    assume (length[0] == length[1] + 3'd1 || length[1] == length[0] + 3'd1);
    assume (tracked_frame <= frames);
    assume (tracked_bit < frame_bits);
  end

  // Send one CONFIG naming both nodes, then STREAM packets of any length
  always_comb begin
    case (config_word)
      3'd0: config_data = {1'b1, 15'd0, 16'(frames)};
      3'd1: config_data = 32'(frame_bits);
      3'd2: config_data = {3'd0, 13'(offset_0), 1'b0, 5'd0, 1'b0, 1'b1, 2'd0, 6'd0};
      3'd3: config_data = {12'd0, 4'(capture_0), 16'(length_0)};
      3'd4: config_data = 32'h1;
      3'd5: config_data = {3'd0, 13'(offset_1), 1'b0, 5'd1, 1'b0, 1'b1, 2'd0, 6'd1};
      3'd6: config_data = {12'd0, 4'(capture_1), 16'(length_1)};
      default: config_data = 32'h3;
    endcase
  end

  scan_config_stream #(
      .CONFIG_WORDS(CONFIG_WORDS)
  ) u_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_ready     (pkt_ready),
      .net_any_active(net_any_active),
      .config_data   (config_data),
      .stream_eop    (pkt_eop),
      .stream_data   (stream_data),
      .pkt_valid     (pkt_valid),
      .pkt           (pkt),
      .config_sent   (config_sent),
      .config_word   (config_word)
  );

  // Send a single one, at the tracked bit, among zeros. The network moves
  // payload bits without reading them, so this stands for any data, and a
  // one that lands anywhere else is a moved or duplicated bit.
  assign pattern_bits = 6'(frames + 2'd1) * 6'(frame_bits);
  assign pattern_words = 2'((7'(pattern_bits) + 7'd31) >> 5);
  assign tracked_index = 6'(tracked_frame) * 6'(frame_bits) + 6'(tracked_bit);
  assign tracked_word = config_sent && pattern_sent == tracked_pattern &&
      word_in_pattern == 2'(tracked_index >> 5);
  assign stream_data = tracked_word ? WORD_W'(1) << tracked_index[4:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_in_pattern <= '0;
      pattern_sent <= '0;
      tracked_valid <= 1'b0;
    end else if (pkt_valid && pkt_ready && config_sent) begin
      if (tracked_word) tracked_valid <= 1'b1;
      if (word_in_pattern == pattern_words - 2'd1) begin
        word_in_pattern <= '0;
        pattern_sent <= pattern_sent + 1'b1;
      end else begin
        word_in_pattern <= word_in_pattern + 2'd1;
      end
    end
  end

  // Destination of the tracked bit that the configuration assigns
  always_comb begin
    logic [4:0] offset;
    for (int k = 0; k < N; k++) begin
      offset = (k == 0) ? offset_0 : offset_1;
      dest_channel[k] = tracked_bit - offset;
      dest_shift[k] = 2'(3'(tracked_frame) + length[k] - 3'(frames) - 3'd1);
      dest[k] = tracked_bit >= offset && tracked_bit < offset + 5'(width[k]) &&
          3'(tracked_frame) + length[k] >= 3'(frames) + 3'd1;
    end
  end

  // Count each host's patterns by its capture windows and its shifts within one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
      for (int k = 0; k < N; k++) begin
        host_pattern[k] <= '0;
        host_shifts[k] <= '0;
      end
    end else begin
      for (int k = 0; k < N; k++) begin
        capture_q[k] <= scan_capture[k];
        if (scan_capture[k] && !capture_q[k]) begin
          host_pattern[k] <= host_pattern[k] + 1'b1;
          host_shifts[k] <= '0;
        end else if (scan_shift[k]) begin
          host_shifts[k] <= host_shifts[k] + 3'd1;
        end
      end
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_host
    assign hit[k] = dest[k] && host_pattern[k] == tracked_pattern &&
        host_shifts[k] == 3'(dest_shift[k]);

    always_comb begin
      if (rst_n) begin
        // Shift exactly L times per pattern
        if (scan_shift[k]) assert (host_shifts[k] < length[k]);
        if (scan_capture[k] && !capture_q[k]) assert (host_shifts[k] == length[k]);

        // Drive the one at its channel in its shift, and zero everywhere else
        if (scan_shift[k]) begin
          assert (scan_in[k] == (hit[k] ? MAX_CHANNELS'(1) << dest_channel[k] : '0));
          assert (scan_ce[k] == MAX_CHANNELS'((1 << width[k]) - 1));
          if (hit[k]) assert (tracked_valid);
        end

        // Never shift and capture together
        assert (!(scan_shift[k] && scan_capture[k]));
      end
    end
  end

  // Record deliveries, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered <= '0;
      second_pattern <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (scan_shift[k] && hit[k]) delivered[k] <= 1'b1;
        if (host_pattern[k] >= 3'd2) second_pattern[k] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (delivered[0] && tracked_pattern == 3'd1);
      cover (delivered[1] && tracked_pattern == 3'd1);
      cover (delivered[0] && delivered[1] && dest_channel[1] == 5'd1);
      cover (second_pattern == 2'b11 && length[0] > length[1]);
      cover (second_pattern == 2'b11 && length[1] > length[0]);
      cover (delivered == 2'b11 && tracked_pattern == 3'd1 && tracked_frame == 2'd1 &&
             frame_bits == 5'd12);
    end
  end

endmodule
