// RAM wrapper, one read and one write port

module cpn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [WIDTH-1:0]         write_data,
    input  logic                     read_en,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [WIDTH-1:0]         read_data
);

  // Read data appears the cycle after read_en. A read of the address being
  // written in the same cycle returns the old contents.
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (write_en) storage[write_addr] <= write_data;
  end

  always_ff @(posedge clk) begin
    if (read_en) read_data <= storage[read_addr];
  end

endmodule
