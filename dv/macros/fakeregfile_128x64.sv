// Register file macro model, 128 x 64, one read and one write port

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned ROWS = 128;
  localparam int unsigned ROW_W = 64;

  // Contents start unknown; a row never written reads as X
  logic [ROW_W-1:0] rows[ROWS];

  // Write the masked bits; a mask bit of one writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      if ($isunknown(waddr_in)) begin
        for (int row = 0; row < ROWS; row++) rows[row] <= 'x;
      end else begin
        rows[waddr_in] <= (rows[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if ($isunknown(wen_in)) begin
      for (int row = 0; row < ROWS; row++) rows[row] <= 'x;
    end
  end

  // Read on the rising edge; the output holds while ren_in is low.
  // A read of the row written at the same edge returns the old contents.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= $isunknown(raddr_in) ? 'x : rows[raddr_in];
    end else if ($isunknown(ren_in)) begin
      rdata_out <= 'x;
    end
  end

endmodule
