// Decompressor steps of a compressed scan host

module cpn_compress_props
  import tb_prpg_pkg::decompress_step;
  import tb_prpg_pkg::phase_bit;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned INDEX = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        pattern_start,
    input logic        used_frame,
    input logic [ 7:0] frame_inputs,
    input logic [ 1:0] inputs_log2,
    input logic        seed_valid,
    input logic        run_step,
    input logic [31:0] state,
    input logic        shift,
    input logic        compressed,
    input logic [ 5:0] width,
    input logic [31:0] scan_in
);

  localparam logic [31:0] BUILD_MASK = 32'((64'd1 << CHANNELS) - 1);

  logic        fresh;
  logic [31:0] base;
  logic        step_q;
  logic        idle_q;
  logic        start_q;
  logic [31:0] expected;
  logic [31:0] state_q;
  logic        compressed_shift_q;
  logic [31:0] used_q;
  logic [31:0] phase_bits;

  // Track a pattern whose first used frame has not come yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh <= 1'b0;
    else if (used_frame || seed_valid || run_step) fresh <= 1'b0;
    else if (pattern_start) fresh <= 1'b1;
  end

  // Step from zero at the first used frame of a pattern, else from the register
  assign base = (fresh || pattern_start) ? '0 : state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
      idle_q <= 1'b0;
      start_q <= 1'b0;
      compressed_shift_q <= 1'b0;
    end else begin
      step_q <= used_frame;
      idle_q <= !used_frame && !seed_valid && !run_step;
      start_q <= pattern_start;
      compressed_shift_q <= shift && compressed;
    end
  end

  always_ff @(posedge clk) begin
    expected <= decompress_step(base, frame_inputs, 32'(inputs_log2));
    state_q  <= state;
    used_q   <= 32'((64'd1 << width) - 1) & BUILD_MASK;
  end

  // Take the channels of a compressed shift from the stepped register
  for (genvar c = 0; c < 32; c++) begin : g_phase_bits
    assign phase_bits[c] = phase_bit(state, 5'(c));
  end

  compress_inputs_injected :
  assert property (@(posedge clk) disable iff (!rst_n) step_q |-> state == expected)
  else $error("cpn_scan_host %0d: decompressor step differs from the frame's inputs", INDEX);

  // The register may clear at a pattern's first word instead of its first used frame
  compress_register_kept :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |->
      state == state_q || (start_q && state == '0))
  else $error("cpn_scan_host %0d: decompressor changed outside a used frame", INDEX);

  compress_shift_channels :
  assert property (@(posedge clk) disable iff (!rst_n) compressed_shift_q |->
      scan_in == (phase_bits & used_q))
  else $error("cpn_scan_host %0d: compressed shift differs from the phase shifter", INDEX);

  compress_step_nonzero :
  cover property (@(posedge clk) disable iff (!rst_n) step_q && !start_q && state_q != '0);

endmodule

bind cpn_scan_host cpn_compress_props #(
    .CHANNELS(CFG.channels),
    .INDEX   (INDEX)
) u_compress_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .pattern_start(a_first),
    .used_frame   (a_step),
    .frame_inputs (frame[7:0]),
    .inputs_log2  (a_inputs_log2),
    .seed_valid   (seed_valid),
    .run_step     (run_shift),
    .state        (u_prpg.state),
    .shift        (a_shift),
    .compressed   (a_compressed),
    .width        (a_width),
    .scan_in      (scan_in)
);
