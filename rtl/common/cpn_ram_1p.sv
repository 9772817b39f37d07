// RAM wrapper, one port

module cpn_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);

  // Read data appears the cycle after a read; a write leaves it unchanged
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (write_en) storage[addr] <= write_data;
      else read_data <= storage[addr];
    end
  end

endmodule
