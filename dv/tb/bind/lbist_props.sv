// Logic BIST run sequence and kept result of a scan host

module cpn_lbist_run_props
  import cpn_pkg::*;
  import tb_prpg_pkg::prpg_step;
  import tb_prpg_pkg::misr_step;
  import tb_prpg_pkg::phase_bit;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned INDEX = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input cpn_net_bus_t                     bus,
    input cpn_node_cfg_t                    cfg,
    input logic          [MAX_CHANNELS-1:0] scan_in,
    input logic                             scan_shift,
    input logic                             scan_capture,
    input logic          [MAX_CHANNELS-1:0] scan_ce,
    input logic          [MAX_CHANNELS-1:0] scan_out,
    input cpn_log_req_t                     log_req,
    input logic          [      WORD_W-1:0] log_word,
    input logic                             lbist_busy
);

  localparam int unsigned LENGTH_W = SHIFT_W + 1;
  localparam int unsigned POS_W = SHIFT_W + 2;
  localparam logic [MAX_CHANNELS-1:0] BUILD_MASK = MAX_CHANNELS'((64'd1 << CHANNELS) - 1);

  typedef enum logic [1:0] {
    RECORD_NONE,
    RECORD_SEED,
    RECORD_ARMED
  } record_e;

  // Record model
  cpn_net_lbist_t                             word;
  cpn_net_marker_t                            marker;
  logic                                       is_lbist;
  logic                                       abort;
  logic                                       took_seed;
  logic                                       took_expect;
  logic                                       run_starts;
  logic                                       armed_abort;
  record_e                                    record_state;
  logic            [          WORD_W-1:0]     record_mask;
  logic            [          WORD_W-1:0]     record_expect;

  // Run model, in the cycle the ports show
  logic                                       pending;
  logic                                       active;
  logic                                       abort_seen;
  logic            [LBIST_PATTERNS_W-1:0]     patterns_total;
  logic            [        LENGTH_W-1:0]     length;
  logic            [                 4:0]     window;
  logic            [    MAX_CHANNELS-1:0]     used;
  logic            [    MAX_CHANNELS-1:0]     capture_mask;
  logic            [    MAX_CHANNELS-1:0]     start_used;
  logic            [           POS_W-1:0]     pos;
  logic            [LBIST_PATTERNS_W-1:0]     phase_count;
  logic                                       in_shift;
  logic                                       in_capture;
  logic                                       last_shift;
  logic                                       window_last;
  logic                                       active_next;
  logic            [           POS_W-1:0]     pos_next;
  logic                                       shift_next;
  logic            [          WORD_W-1:0]     prpg;
  logic            [    MAX_CHANNELS-1:0]     expect_in;
  logic            [    MAX_CHANNELS-1:0]     expect_ce;
  logic                                       sample_valid;
  logic            [    MAX_CHANNELS-1:0]     sample;
  logic            [          WORD_W-1:0]     misr;
  logic            [                 1:0]     tail;
  logic                                       quiet;
  logic                                       settled;

  // Kept result model
  logic            [LBIST_PATTERNS_W-1:0]     kept_patterns;
  logic                                       kept_pass;
  logic                                       kept_aborted;
  logic                                       compare_due;
  logic            [                 1:0]     compare_wait;
  logic                                       read_check;
  logic            [          WORD_W-1:0]     read_expect;

  // Follow the records on the host's bus
  assign word = cpn_net_lbist_t'(bus.payload[$bits(cpn_net_lbist_t)-1:0]);
  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign is_lbist = (bus.kind == NET_LBIST);
  assign abort = (bus.kind == NET_MARKER) && marker.pattern_abort;
  assign took_seed = is_lbist && (word.op == LBIST_SEED_MASK) && (word.node == NODE_W'(INDEX)) &&
      cfg.active;
  assign took_expect = is_lbist && (word.op == LBIST_EXPECT) && (word.node == NODE_W'(INDEX)) &&
      (record_state == RECORD_SEED);
  assign run_starts = is_lbist && (word.op == LBIST_START) && (record_state == RECORD_ARMED);
  assign armed_abort = abort && (record_state == RECORD_ARMED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_state <= RECORD_NONE;
    end else if (took_seed) begin
      record_state <= RECORD_SEED;
    end else if (took_expect) begin
      record_state <= RECORD_ARMED;
    end else if (abort || (is_lbist && (word.op == LBIST_START || word.op == LBIST_CANCEL))) begin
      record_state <= RECORD_NONE;
    end
  end

  // Narrow the MISR mask to the run's channels at its start
  assign start_used = MAX_CHANNELS'((64'd1 << (6'(cfg.channels_minus1) + 6'd1)) - 64'd1) &
      BUILD_MASK;

  always_ff @(posedge clk) begin
    if (took_seed) record_mask <= word.word_hi;
    else if (run_starts) record_mask <= record_mask & WORD_W'(start_used);
    if (took_expect) record_expect <= word.word_lo;
  end

  // Latch the run's sizes at its start
  always_ff @(posedge clk) begin
    if (run_starts) begin
      patterns_total <= word.word_lo[LBIST_PATTERNS_W-1:0];
      length <= LENGTH_W'(cfg.length_minus1) + LENGTH_W'(1);
      window <= 5'(cfg.capture_minus1) + 5'd1;
      used <= start_used;
      capture_mask <= cfg.capture_ce_mask & BUILD_MASK;
    end
  end

  // Place the port cycle in its period: L shifts, two idle, C captures, two idle
  assign in_shift = (pos < POS_W'(length));
  assign in_capture = (pos >= POS_W'(length) + POS_W'(2)) &&
      (pos < POS_W'(length) + POS_W'(2) + POS_W'(window));
  assign last_shift = in_shift && (pos == POS_W'(length) - POS_W'(1)) &&
      (phase_count == patterns_total);
  assign window_last = in_capture && (pos == POS_W'(length) + POS_W'(window) + POS_W'(1));
  assign expect_ce = in_shift ? used : in_capture ? capture_mask : '0;

  // Stop one port cycle after the host sees an abort, unless that is the last shift
  always_comb begin
    active_next = active;
    pos_next = pos;
    if (active) begin
      if (last_shift || abort_seen) active_next = 1'b0;
      else if (pos == POS_W'(length) + POS_W'(window) + POS_W'(3)) pos_next = '0;
      else pos_next = pos + POS_W'(1);
    end else if (pending) begin
      active_next = 1'b1;
      pos_next = '0;
    end
  end

  assign shift_next = active_next && (pos_next < POS_W'(length));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      active <= 1'b0;
      abort_seen <= 1'b0;
      pos <= '0;
      phase_count <= '0;
    end else begin
      pending <= run_starts;
      active <= active_next;
      abort_seen <= abort;
      pos <= pos_next;
      if (pending) phase_count <= '0;
      else if (active && in_shift && pos == POS_W'(length) - POS_W'(1))
        phase_count <= phase_count + LBIST_PATTERNS_W'(1);
    end
  end

  // Step the reference PRPG for each shift and register the channel bits. It
  // takes the seed with the record, as nothing steps it before the run starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prpg <= '0;
      expect_in <= '0;
    end else if (took_seed) begin
      prpg <= word.word_lo;
    end else if (shift_next) begin
      prpg <= prpg_step(prpg);
      for (int c = 0; c < MAX_CHANNELS; c++) expect_in[c] <= phase_bit(prpg, 5'(c)) && used[c];
    end
  end

  // Compact the scan-out of every shift of phases 1 to N
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample <= '0;
      misr <= '0;
    end else begin
      sample_valid <= active && in_shift && (phase_count != '0);
      sample <= scan_out & BUILD_MASK;
      if (run_starts || armed_abort) misr <= '0;
      else if (sample_valid) misr <= misr_step(misr, WORD_W'(sample) & record_mask);
    end
  end

  // Keep the result, and compare once the last sample is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_patterns <= '0;
      kept_pass <= 1'b0;
      kept_aborted <= 1'b0;
      compare_due <= 1'b0;
      compare_wait <= '0;
    end else if (run_starts || armed_abort) begin
      kept_patterns <= '0;
      kept_pass <= 1'b0;
      kept_aborted <= armed_abort;
      compare_due <= 1'b0;
    end else begin
      if (active && window_last) kept_patterns <= kept_patterns + LBIST_PATTERNS_W'(1);
      if (active && abort_seen && !last_shift) kept_aborted <= 1'b1;
      if (active && last_shift) begin
        compare_due  <= 1'b1;
        compare_wait <= 2'd2;
      end else if (compare_due && compare_wait != '0) begin
        compare_wait <= compare_wait - 2'd1;
      end else if (compare_due) begin
        compare_due <= 1'b0;
        kept_pass   <= (misr == record_expect);
      end
    end
  end

  // Settle three cycles after a run ends, and stay quiet until the stream sends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail  <= '0;
      quiet <= 1'b0;
    end else begin
      if (active && !active_next) tail <= 2'd3;
      else if (tail != '0) tail <= tail - 2'd1;
      if (bus.kind == NET_DATA || bus.kind == NET_MARKER) quiet <= 1'b0;
      else if (active && !active_next) quiet <= 1'b1;
    end
  end

  assign settled = !pending && !active && tail == '0 && !compare_due;

  // Expect a read of the kept result in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_check <= 1'b0;
      read_expect <= '0;
    end else begin
      read_check <= log_req.valid && log_req.host == NODE_W'(INDEX) && settled &&
          (log_req.item == LOG_ITEM_LBIST_STATUS || log_req.item == LOG_ITEM_LBIST_SIGNATURE);
      if (log_req.item == LOG_ITEM_LBIST_SIGNATURE) read_expect <= misr;
      else
        read_expect <= WORD_W'(cpn_lbist_status_t'{
            patterns: kept_patterns,
            reserved_hi: '0,
            aborted: kept_aborted,
            pass: kept_pass,
            reserved_lo: '0,
            host: NODE_W'(INDEX)
        });
    end
  end

  lbist_run_shift :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> scan_shift == in_shift &&
      scan_capture == in_capture)
  else $error("cpn_scan_host %0d: logic BIST run out of its phase order", INDEX);

  lbist_run_ce :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> scan_ce == expect_ce)
  else $error("cpn_scan_host %0d: logic BIST clock enables differ from the phase", INDEX);

  lbist_run_scan_in :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> scan_in == expect_in)
  else $error("cpn_scan_host %0d: logic BIST scan-in differs from the PRPG", INDEX);

  lbist_run_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pending || (quiet && !active) |->
      !scan_shift && !scan_capture && scan_ce == '0)
  else $error("cpn_scan_host %0d: logic BIST drives the channels outside its run", INDEX);

  lbist_result_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_check |-> log_word == read_expect)
  else $error("cpn_scan_host %0d: kept logic BIST result differs from the reference", INDEX);

  lbist_run_complete :
  cover property (@(posedge clk) disable iff (!rst_n) active && last_shift);

endmodule

bind cpn_scan_host cpn_lbist_run_props #(
    .CHANNELS(CFG.channels),
    .INDEX(INDEX)
) u_lbist_run_props (
    .*
);
