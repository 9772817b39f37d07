// Functional part of a wrapped core model

module tb_core_func #(
    parameter int INPUTS  = 8,
    parameter int OUTPUTS = 5
) (
    input  logic [ INPUTS-1:0] core_in,
    input  logic [OUTPUTS-1:0] state_bits,
    output logic [OUTPUTS-1:0] core_out
);

  // XOR each input with its neighbour and one state bit of the core model
  always_comb begin
    for (int o = 0; o < OUTPUTS; o++) begin
      core_out[o] = core_in[o] ^ core_in[(o+1)%OUTPUTS] ^ state_bits[o];
    end
  end

  initial begin
    assert (INPUTS >= OUTPUTS)
    else $fatal(1, "tb_core_func needs at least as many inputs as outputs");
  end

endmodule
