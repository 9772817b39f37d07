// Logic BIST and compression constants of the testbench

// The values are typed from the interface specification, not taken from the
// design's package, so that benches, binds and proofs check the design against
// the specification.
package tb_prpg_pkg;

  // PRPG x^32 + x^22 + x^2 + x + 1 and MISR x^32 + x^7 + x^5 + x^3 + x^2 + x + 1
  localparam logic [31:0] PRPG_POLY = 32'h0040_0007;
  localparam logic [31:0] MISR_POLY = 32'h0000_00AF;

  // Phase shifter taps of channels 0 to 31
  localparam logic [31:0] PHASE_TAPS[32] = '{
      32'h0002_0009,
      32'h4000_0102,
      32'h0000_2804,
      32'h0104_0008,
      32'h0080_0030,
      32'h1004_0020,
      32'h8000_0042,
      32'h0000_10C0,
      32'h0200_0900,
      32'h0001_0240,
      32'h0028_0400,
      32'h0400_0801,
      32'h8000_3000,
      32'h0400_2010,
      32'h0000_4280,
      32'h0010_C000,
      32'h0009_0002,
      32'h0102_4000,
      32'h2804_0000,
      32'h0008_0104,
      32'h0030_0080,
      32'h0020_1004,
      32'h0042_8000,
      32'h10C0_0000,
      32'h0900_0200,
      32'h0240_0001,
      32'h0400_0028,
      32'h0801_0400,
      32'h3000_8000,
      32'h2010_0400,
      32'h4280_0000,
      32'hC000_0010
  };

  // Compactor outputs fed by channels 0 to 31
  localparam logic [7:0] COMPACTOR_ROWS[32] = '{
      8'h0B,
      8'h16,
      8'h2C,
      8'h58,
      8'hB0,
      8'h61,
      8'hC2,
      8'h85,
      8'h23,
      8'h46,
      8'h8C,
      8'h19,
      8'h32,
      8'h64,
      8'hC8,
      8'h91,
      8'h15,
      8'h2A,
      8'h54,
      8'hA8,
      8'h51,
      8'hA2,
      8'h45,
      8'h8A,
      8'h49,
      8'h92,
      8'h25,
      8'h4A,
      8'h94,
      8'h29,
      8'h52,
      8'hA4
  };

  // Step the PRPG once
  function automatic logic [31:0] prpg_step(input logic [31:0] state);
    return {state[30:0], 1'b0} ^ (state[31] ? PRPG_POLY : 32'h0);
  endfunction

  // Step the MISR once with a sample
  function automatic logic [31:0] misr_step(input logic [31:0] state, input logic [31:0] sample);
    return {state[30:0], 1'b0} ^ (state[31] ? MISR_POLY : 32'h0) ^ sample;
  endfunction

  // Phase shifter bit of one channel
  function automatic logic phase_bit(input logic [31:0] state, input logic [4:0] channel);
    return ^(state & PHASE_TAPS[channel]);
  endfunction

  // Decompressor step of one used frame with d = 2^inputs_log2 inputs
  function automatic logic [31:0] decompress_step(input logic [31:0] state, input logic [7:0] inputs,
                                                  input int unsigned inputs_log2);
    logic [31:0] next;
    next = prpg_step(state);
    for (int i = 0; i < (1 << inputs_log2); i++) next[i*(32>>inputs_log2)] ^= inputs[i];
    return next;
  endfunction

  // Compactor outputs of a scan-out sample
  function automatic logic [7:0] compact(input logic [31:0] sample);
    logic [7:0] outputs;
    outputs = '0;
    for (int c = 0; c < 32; c++) if (sample[c]) outputs ^= COMPACTOR_ROWS[c];
    return outputs;
  endfunction

endpackage
