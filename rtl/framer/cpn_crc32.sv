// CRC-32 engine, one word per cycle

module cpn_crc32 (
    input  logic        clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        init,
    input  logic        valid,
    input  logic [31:0] data,
    output logic [31:0] crc
);

  // Reflected IEEE 802.3 polynomial
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] SEED = 32'hFFFF_FFFF;

  logic [31:0] state;
  logic [31:0] start;
  logic [31:0] next;

  // Advance 32 bit steps, lowest data bit first
  function automatic logic [31:0] advance(input logic [31:0] value, input logic [31:0] word);
    logic [31:0] result;
    result = value ^ word;
    for (int step = 0; step < 32; step++) begin
      result = result[0] ? ((result >> 1) ^ POLY) : (result >> 1);
    end
    return result;
  endfunction

  // Restart from the seed on init; a word given with init is the first one
  assign start = init ? SEED : state;
  assign next  = advance(start, data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state <= SEED;
    else if (valid) state <= next;
    else if (init) state <= SEED;
  end

  assign crc = ~state;

  assert property (@(posedge clk) disable iff (!rst_n) init && !valid |=> crc == '0)
  else $error("cpn_crc32: state not seeded by init");

endmodule
