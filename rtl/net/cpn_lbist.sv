// Scan host logic BIST

module cpn_lbist
  import cpn_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  cpn_net_bus_t                         bus,
    input  cpn_node_cfg_t                        cfg,
    input  logic              [MAX_CHANNELS-1:0] channels,
    input  logic              [MAX_CHANNELS-1:0] scan_sample,
    output logic                                 hold,
    output logic                                 shift_request,
    output logic                                 capture_request,
    output logic                                 seed_valid,
    output logic              [      WORD_W-1:0] seed,
    output logic                                 fail,
    output logic                                 busy,
    output cpn_lbist_status_t                    status,
    output logic              [      WORD_W-1:0] signature
);

  localparam int unsigned COUNT_W = SHIFT_W;
  localparam logic [COUNT_W-1:0] IDLE_LAST = COUNT_W'(LBIST_IDLE - 1);
  localparam int unsigned FINISH_STAGES = 4;

  typedef enum logic [1:0] {
    RECORD_NONE  = 2'd0,
    RECORD_SEED  = 2'd1,
    RECORD_ARMED = 2'd2
  } record_e;

  typedef enum logic [1:0] {
    PHASE_SHIFT     = 2'd0,
    PHASE_PRE_IDLE  = 2'd1,
    PHASE_CAPTURE   = 2'd2,
    PHASE_POST_IDLE = 2'd3
  } phase_e;

  // Chain word decode
  cpn_net_lbist_t                         word;
  // verilator lint_off UNUSEDSIGNAL
  // The run reads only the abort flag of a marker
  cpn_net_marker_t                        marker;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   is_lbist;
  logic                                   is_mine;
  logic                                   seed_word;
  logic                                   expect_word;
  logic                                   start_word;
  logic                                   cancel_word;
  logic                                   abort_word;

  // Record and run state
  record_e                                record_state;
  record_e                                record_next;
  logic            [          WORD_W-1:0] misr_mask;
  logic            [          WORD_W-1:0] expected;
  logic                                   running;
  logic                                   running_next;
  phase_e                                 phase;
  logic            [         COUNT_W-1:0] count;
  logic                                   count_zero;
  logic            [LBIST_PATTERNS_W-1:0] phases_left;
  logic                                   first_phase;
  logic                                   last_shift;
  logic                                   window_done;
  logic                                   run_abort;
  logic                                   armed_abort;

  // Signature, samples and result
  logic            [          WORD_W-1:0] misr;
  logic            [                 1:0] sample;
  logic            [                 1:0] sample_next;
  logic            [   FINISH_STAGES-1:0] finish;
  logic            [   FINISH_STAGES-1:0] finish_next;
  logic            [LBIST_PATTERNS_W-1:0] patterns;
  logic                                   pass;
  logic                                   aborted;
  logic                                   match;

  // Decode the chain word
  assign word = cpn_net_lbist_t'(bus.payload[$bits(cpn_net_lbist_t)-1:0]);
  assign marker = cpn_net_marker_t'(bus.payload[$bits(cpn_net_marker_t)-1:0]);
  assign is_lbist = (bus.kind == NET_LBIST);
  assign is_mine = is_lbist && (word.node == NODE_W'(INDEX));
  assign seed_word = is_mine && (word.op == LBIST_SEED_MASK) && cfg.active && !running;
  assign expect_word = is_mine && (word.op == LBIST_EXPECT) && (record_state == RECORD_SEED);
  assign start_word = is_lbist && (word.op == LBIST_START) && (record_state == RECORD_ARMED);
  assign cancel_word = is_lbist && (word.op == LBIST_CANCEL);
  assign abort_word = (bus.kind == NET_MARKER) && marker.pattern_abort;

  // Track the record. A START, CANCEL or abort ends the command, so a record
  // left without its EXPECT word is dropped with it.
  always_comb begin
    record_next = record_state;
    if (seed_word) record_next = RECORD_SEED;
    else if (expect_word) record_next = RECORD_ARMED;
    else if (abort_word || cancel_word || (is_lbist && word.op == LBIST_START))
      record_next = RECORD_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_state <= RECORD_NONE;
    else record_state <= record_next;
  end

  // Hold the mask and expected signature in plain registers
  always_ff @(posedge clk) begin
    if (seed_word) misr_mask <= word.word_hi;
    else if (start_word) misr_mask <= misr_mask & channels;
    if (expect_word) expected <= word.word_lo;
  end

  // Step the sequencer
  assign count_zero = (count == '0);
  assign shift_request = running && (phase == PHASE_SHIFT);
  assign capture_request = running && (phase == PHASE_CAPTURE);
  assign last_shift = shift_request && count_zero && (phases_left == '0);
  assign window_done = capture_request && count_zero;
  assign run_abort = abort_word && running && !last_shift;
  assign armed_abort = abort_word && (record_state == RECORD_ARMED);
  assign running_next = start_word || (running && !run_abort && !last_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      phase <= PHASE_SHIFT;
      count <= '0;
      phases_left <= '0;
      first_phase <= 1'b0;
    end else if (start_word) begin
      running <= 1'b1;
      phase <= PHASE_SHIFT;
      count <= cfg.length_minus1;
      phases_left <= word.word_lo[LBIST_PATTERNS_W-1:0];
      first_phase <= 1'b1;
    end else if (running) begin
      running <= running_next;
      if (running_next && !count_zero) begin
        count <= count - COUNT_W'(1);
      end else if (running_next) begin
        unique case (phase)
          PHASE_SHIFT: begin
            phase <= PHASE_PRE_IDLE;
            count <= IDLE_LAST;
            phases_left <= phases_left - LBIST_PATTERNS_W'(1);
            first_phase <= 1'b0;
          end
          PHASE_PRE_IDLE: begin
            phase <= PHASE_CAPTURE;
            count <= COUNT_W'(cfg.capture_minus1);
          end
          PHASE_CAPTURE: begin
            phase <= PHASE_POST_IDLE;
            count <= IDLE_LAST;
          end
          default: begin
            phase <= PHASE_SHIFT;
            count <= cfg.length_minus1;
          end
        endcase
      end
    end
  end

  // Load the host's PRPG with the seed, which steps on every shift request
  assign seed_valid = seed_word;
  assign seed = word.word_lo;

  // Delay the MISR enable to the sampled scan-out of each shift cycle
  assign sample_next = {sample[0], shift_request && !first_phase};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sample <= '0;
    else sample <= sample_next;
  end

  // Compact the samples. The MISR is also the kept signature, so it starts
  // from zero at a run's start or at the abort of a host that never started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) misr <= '0;
    else if (start_word || armed_abort) misr <= '0;
    else if (sample[1])
      misr <= {misr[WORD_W-2:0], 1'b0} ^ (misr[WORD_W-1] ? LBIST_MISR_POLY : '0) ^
          (scan_sample & misr_mask);
  end

  // Compare two cycles after the last shift, once the last sample is in. An
  // abort marker in the cycle of the last shift request comes too late to
  // stop any cycle of the run, so the run still completes.
  assign finish_next = {finish[FINISH_STAGES-2:0], last_shift};
  assign match = (misr == expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) finish <= '0;
    else finish <= finish_next;
  end

  // Keep the result until the next run starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patterns <= '0;
      pass <= 1'b0;
      aborted <= 1'b0;
      fail <= 1'b0;
    end else begin
      fail <= finish[2] && !match;
      if (start_word || armed_abort) begin
        patterns <= '0;
        pass <= 1'b0;
        aborted <= armed_abort;
      end else begin
        if (window_done) patterns <= patterns + LBIST_PATTERNS_W'(1);
        if (run_abort) aborted <= 1'b1;
        if (finish[2]) pass <= match;
      end
    end
  end

  assign status = '{
          patterns: patterns,
          reserved_hi: '0,
          aborted: aborted,
          pass: pass,
          reserved_lo: '0,
          host: NODE_W'(INDEX)
      };
  assign signature = misr;

  // Raise busy while armed, running or finishing, from registers
  assign hold = (record_state == RECORD_ARMED) || running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= 1'b0;
    else
      busy <= (record_next == RECORD_ARMED) || running_next || (sample_next != '0) ||
          (finish_next != '0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(shift_request && capture_request))
  else $error("cpn_lbist %0d: shift and capture requested together", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) busy == (hold || sample != '0 || finish != '0))
  else $error("cpn_lbist %0d: busy flag out of step with the run", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) finish[0] |-> ##4 (busy == hold))
  else $error("cpn_lbist %0d: busy still high four cycles after the last shift", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> $stable(cfg))
  else $error("cpn_lbist %0d: configuration changed during a run", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) running |-> cfg.active)
  else $error("cpn_lbist %0d: run on an inactive host", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) seed_word |-> record_state == RECORD_NONE)
  else $error("cpn_lbist %0d: seed word while a record is held", INDEX);

endmodule
