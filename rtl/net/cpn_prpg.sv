// Scan host PRPG and phase shifter

module cpn_prpg
  import cpn_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           seed_valid,
    input  logic [             WORD_W-1:0] seed,
    input  logic                           run_step,
    input  logic                           stream_clear,
    input  logic                           stream_step,
    input  logic [MAX_COMPRESS_INPUTS-1:0] stream_inputs,
    input  logic [                    1:0] inputs_log2,
    output logic [       MAX_CHANNELS-1:0] run_bits,
    output logic [       MAX_CHANNELS-1:0] stream_bits
);

  logic [      WORD_W-1:0] state;
  logic [      WORD_W-1:0] base;
  logic [      WORD_W-1:0] stepped;
  logic [      WORD_W-1:0] injected;
  logic [      WORD_W-1:0] stream_next;
  logic [MAX_CHANNELS-1:0] stepped_bits;
  logic [MAX_CHANNELS-1:0] injected_bits;
  logic                    stream_fresh;

  function automatic logic [WORD_W-1:0] step(input logic [WORD_W-1:0] value);
    return {value[WORD_W-2:0], 1'b0} ^ (value[WORD_W-1] ? LBIST_PRPG_POLY : '0);
  endfunction

  // Start a pattern's stream from zero
  assign base = stream_clear ? '0 : state;
  assign stepped = step(base);
  assign injected = cpn_inject(stream_inputs, inputs_log2);
  assign stream_next = stepped ^ injected;

  // Phase shift the current state, and the next stream state as two terms.
  // The stepped term comes from registers, so the frame's input bits pass
  // only the injection taps and one XOR on their way to the channels.
  for (genvar c = 0; c < MAX_CHANNELS; c++) begin : g_phase_shifter
    localparam logic [WORD_W-1:0] TAPS = cpn_lbist_taps(c);
    assign run_bits[c] = ^(state & TAPS);
    assign stepped_bits[c] = ^(stepped & TAPS);
    assign injected_bits[c] = ^(injected & TAPS);
  end

  assign stream_bits = stepped_bits ^ injected_bits;

  // Load the seed, step for a run shift or a used frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state <= '0;
    else if (seed_valid) state <= seed;
    else if (run_step) state <= step(state);
    else if (stream_step) state <= stream_next;
    else if (stream_clear) state <= '0;
  end

  // Track a pattern start not yet followed by a used frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stream_fresh <= 1'b0;
    else if (seed_valid || run_step || stream_step) stream_fresh <= 1'b0;
    else if (stream_clear) stream_fresh <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(run_step && stream_step))
  else $error("cpn_prpg %0d: run shift and used frame step together", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !(run_step && stream_clear))
  else $error("cpn_prpg %0d: pattern start during a run shift", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seed_valid && (run_step || stream_step || stream_clear)))
  else $error("cpn_prpg %0d: seed meets a step or a pattern start", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) stream_step && stream_fresh |-> state == '0)
  else $error("cpn_prpg %0d: first used frame of a pattern not stepped from zero", INDEX);

endmodule
