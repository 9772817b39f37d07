// Synchronous FIFO

module cpn_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  T entries[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [CNT_W-1:0] used;
  logic push;
  logic pop;

  assign in_ready = (used != CNT_W'(DEPTH));
  assign out_valid = (used != '0);
  assign out_data = entries[read_ptr];
  assign count = used;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      used <= '0;
    end else if (flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      used <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      used <= used + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Store entries; data needs no reset
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n) used <= CNT_W'(DEPTH));
  // A depth that is no power of two leaves pointer codes past the last entry
  if ((2 ** PTR_W) != DEPTH) begin : g_partial_depth
    assert property (@(posedge clk) disable iff (!rst_n)
        read_ptr <= PTR_W'(DEPTH - 1) && write_ptr <= PTR_W'(DEPTH - 1))
    else $error("cpn_fifo: pointer past the last entry");
  end
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid || flush)
  else $error("cpn_fifo: producer dropped valid while stalled");

endmodule
