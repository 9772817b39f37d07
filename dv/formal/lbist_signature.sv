// Logic BIST PRPG, phase shifter, MISR and compare of one host

module lbist_signature
  import cpn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input cpn_net_bus_t                          bus,
    input cpn_node_cfg_t                         cfg,
    input logic              [MAX_CHANNELS-1:0]  scan_sample
);

  localparam int unsigned INDEX = 1;

  // Sizes of the proof: chains of 1 to 4, windows of 1 to 4, 1 to 3 patterns
  localparam int unsigned MAX_LENGTH = 4;
  localparam int unsigned MAX_WINDOW = 4;
  localparam int unsigned MAX_PATTERNS = 3;

  typedef enum logic [1:0] {
    RECORD_NONE,
    RECORD_SEED,
    RECORD_ARMED
  } record_e;

  // Design under proof
  logic              [MAX_CHANNELS-1:0] channels;
  logic                                 hold;
  logic                                 shift_request;
  logic                                 capture_request;
  logic                                 seed_valid;
  logic              [      WORD_W-1:0] seed;
  logic              [MAX_CHANNELS-1:0] shift_data;
  // verilator lint_off UNUSEDSIGNAL
  logic              [MAX_CHANNELS-1:0] stream_bits;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 fail;
  logic                                 busy;
  cpn_lbist_status_t                    status;
  logic              [      WORD_W-1:0] signature;

  // Bus rules
  logic                                 started = 1'b0;
  logic                                 live;
  cpn_node_cfg_t                        cfg_q;
  logic                                 command_open;

  // Reference
  cpn_net_lbist_t                       word;
  cpn_net_marker_t                      marker;
  logic                                 abort;
  logic                                 took_seed;
  logic                                 took_expect;
  logic                                 run_starts;
  record_e                              record_state;
  logic              [      WORD_W-1:0] mask;
  logic              [      WORD_W-1:0] expected;
  logic              [      WORD_W-1:0] run_expected;
  logic                                 match_q;
  logic                                 fail_q;
  logic              [             1:0] patterns_total;
  logic                                 in_run;
  logic                                 first_phase;
  logic                                 clean;
  logic                                 busy_q;
  logic              [             1:0] sample;
  logic              [      WORD_W-1:0] prpg;
  logic              [      WORD_W-1:0] misr;
  logic              [MAX_CHANNELS-1:0] phase_bits;
  logic                                 ended_clean;
  logic                                 failed;

  // Cover bookkeeping
  logic                                 ever_passed = 1'b0;

  // Drive the host's run channels from the configuration, as the host does
  assign channels = MAX_CHANNELS'((64'd1 << (6'(cfg.channels_minus1) + 6'd1)) - 64'd1);

  cpn_lbist #(
      .INDEX(INDEX)
  ) u_lbist (
      .clk            (clk),
      .rst_n          (rst_n),
      .bus            (bus),
      .cfg            (cfg),
      .channels       (channels),
      .scan_sample    (scan_sample),
      .hold           (hold),
      .shift_request  (shift_request),
      .capture_request(capture_request),
      .seed_valid     (seed_valid),
      .seed           (seed),
      .fail           (fail),
      .busy           (busy),
      .status         (status),
      .signature      (signature)
  );

  // Give the run the host's PRPG, with no stream stepping it
  cpn_prpg #(
      .INDEX(INDEX)
  ) u_prpg (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed_valid   (seed_valid),
      .seed         (seed),
      .run_step     (shift_request),
      .stream_clear (1'b0),
      .stream_step  (1'b0),
      .stream_inputs('0),
      .inputs_log2  ('0),
      .run_bits     (shift_data),
      .stream_bits  (stream_bits)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Track an LBIST command from its first record to its start, cancel or abort
  assign word = cpn_net_lbist_t'(bus.payload[$bits(cpn_net_lbist_t)-1:0]);
  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign abort = (bus.kind == NET_MARKER) && marker.pattern_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_open <= 1'b0;
    end else if (abort) begin
      command_open <= 1'b0;
    end else if (bus.kind == NET_LBIST) begin
      command_open <= (word.op == LBIST_SEED_MASK) || (word.op == LBIST_EXPECT);
    end
  end

  always_ff @(posedge clk) begin
    cfg_q <= cfg;
    live  <= rst_n;
  end

  // The configuration switches only as a CONFIG word arrives, never during a
  // command or run, no LBIST word comes during a run, and sizes are the proof's
  always_comb begin
    if (rst_n) begin
      if (live) assume (cfg == cfg_q || bus.kind == NET_CONFIG);
      if (command_open || busy) assume (bus.kind != NET_CONFIG);
      if (busy && !command_open) assume (bus.kind != NET_LBIST);
      assume (cfg.length_minus1 < SHIFT_W'(MAX_LENGTH));
      assume (cfg.capture_minus1 < 4'(MAX_WINDOW));
      if (bus.kind == NET_LBIST && word.op == LBIST_START) begin
        assume (word.word_lo[LBIST_PATTERNS_W-1:0] != '0);
        assume (word.word_lo[LBIST_PATTERNS_W-1:0] <= LBIST_PATTERNS_W'(MAX_PATTERNS));
      end
    end
  end

  // Follow the records
  assign took_seed = (bus.kind == NET_LBIST) && (word.op == LBIST_SEED_MASK) &&
      (word.node == NODE_W'(INDEX)) && cfg.active;
  assign took_expect = (bus.kind == NET_LBIST) && (word.op == LBIST_EXPECT) &&
      (word.node == NODE_W'(INDEX)) && (record_state == RECORD_SEED);
  assign run_starts = (bus.kind == NET_LBIST) && (word.op == LBIST_START) &&
      (record_state == RECORD_ARMED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_state <= RECORD_NONE;
    end else if (took_seed) begin
      record_state <= RECORD_SEED;
    end else if (took_expect) begin
      record_state <= RECORD_ARMED;
    end else if (abort || (bus.kind == NET_LBIST &&
                           (word.op == LBIST_START || word.op == LBIST_CANCEL))) begin
      record_state <= RECORD_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (took_seed) mask <= word.word_hi;
    else if (run_starts) mask <= mask & WORD_W'(channels);
    if (took_expect) expected <= word.word_lo;
    if (run_starts) begin
      patterns_total <= word.word_lo[1:0];
      run_expected <= expected;
    end
  end

  // Mark the first shift phase, whose scan-out the MISR never takes, and a run
  // that no abort marker reached
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run <= 1'b0;
      first_phase <= 1'b0;
      clean <= 1'b0;
      busy_q <= 1'b0;
      failed <= 1'b0;
    end else begin
      if (run_starts) failed <= 1'b0;
      else if (fail) failed <= 1'b1;
      busy_q <= busy;
      if (run_starts) begin
        in_run <= 1'b1;
        first_phase <= 1'b1;
        clean <= 1'b1;
      end else begin
        if (busy_q && !busy) in_run <= 1'b0;
        if (!shift_request) first_phase <= 1'b0;
        if (abort) clean <= 1'b0;
      end
    end
  end

  // Register the reference compare, so that the proof relates two flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= 1'b0;
      fail_q  <= 1'b0;
    end else begin
      match_q <= (misr == expected);
      fail_q  <= fail;
    end
  end

  assign ended_clean = in_run && clean && busy_q && !busy;

  // Step the reference PRPG on each shift; it takes the seed with the record, as
  // nothing steps it before the run starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prpg <= '0;
    else if (took_seed) prpg <= word.word_lo;
    else if (shift_request) prpg <= tb_prpg_pkg::prpg_step(prpg);
  end

  for (genvar c = 0; c < MAX_CHANNELS; c++) begin : g_phase_bits
    assign phase_bits[c] = tb_prpg_pkg::phase_bit(prpg, 5'(c));
  end

  // Compact the scan-out sampled at the end of each port shift cycle, two
  // cycles after its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample <= '0;
      misr <= '0;
    end else begin
      sample <= {sample[0], shift_request && !first_phase && in_run};
      if (run_starts || (abort && record_state == RECORD_ARMED)) misr <= '0;
      else if (sample[1])
        misr <= tb_prpg_pkg::misr_step(misr, WORD_W'(scan_sample) & mask);
    end
  end

  // Give the phase shifter bits on every shift and the reference signature
  // once idle. A run that no abort reached ends with a pass or a fail pulse,
  // never both and never marked aborted. A kept pass has a matching
  // signature, and a fail pulse comes only in the cycle before the busy flag
  // falls, on a signature that does not match.
  always_comb begin
    if (rst_n) begin
      if (shift_request) assert (shift_data == phase_bits);
      if (!busy) assert (signature == misr);
      if (ended_clean) begin
        assert (!status.aborted);
        assert (status.pass != failed);
      end
      if (!busy && status.pass) assert (misr == run_expected);
      if (fail) assert (!match_q);
      if (fail_q) assert (busy_q && !busy);
    end
  end

  always_ff @(posedge clk) begin
    if (ended_clean && status.pass && patterns_total == 2'd2) ever_passed <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (ended_clean && status.pass && patterns_total == 2'd2);
      cover (ended_clean && !status.pass && misr != '0);
      cover (shift_request && !first_phase && prpg[WORD_W-1]);
      cover (ever_passed && shift_request && first_phase);
    end
  end

endmodule
