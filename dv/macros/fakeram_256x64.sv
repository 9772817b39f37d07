// SRAM macro model, 256 x 64, one port

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned WORD_W = 64;

  // Contents start unknown; a word never written reads as X
  logic [WORD_W-1:0] words[WORDS];

  // Write the whole word, or read it on the rising edge. The output holds
  // while ce_in is low and is unknown after a write.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < WORDS; word++) words[word] <= 'x;
        end else begin
          words[addr_in] <= wd_in;
        end
        rd_out <= 'x;
      end else if ($isunknown(we_in)) begin
        for (int word = 0; word < WORDS; word++) words[word] <= 'x;
        rd_out <= 'x;
      end else begin
        rd_out <= $isunknown(addr_in) ? 'x : words[addr_in];
      end
    end else if ($isunknown(ce_in)) begin
      rd_out <= 'x;
    end
  end

endmodule
