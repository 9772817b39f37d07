// Order and bounds of the asynchronous FIFO

module cpn_async_fifo_props #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PTR_W = 3
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             wr_side_rst_n,
    input logic             rd_side_rst_n,
    input logic             rd_clear_req_at_wr,
    input logic             wr_clear_req_at_rd,
    input logic             wr_live,
    input logic             rd_live,
    input logic             wr_checks_off,
    input logic             rd_checks_off,
    input logic             push,
    input logic             pop,
    input logic [WIDTH-1:0] wr_data,
    input logic [WIDTH-1:0] rd_data,
    input logic [PTR_W-1:0] wr_bin,
    input logic [PTR_W-1:0] rd_bin
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned SLOT_W = $clog2(2 * DEPTH);

  // Count words in and out of each side, cleared with its pointers, and
  // keep each word at its own count
  logic [COUNT_W-1:0] wr_count;
  logic [COUNT_W-1:0] rd_count;
  logic [WIDTH-1:0]   words    [2*DEPTH];
  logic [COUNT_W-1:0] occupancy;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_count <= '0;
    else if (rd_clear_req_at_wr) wr_count <= '0;
    else if (push) wr_count <= wr_count + 1'b1;
  end

  always_ff @(posedge wr_clk) begin
    if (push) words[wr_count[SLOT_W-1:0]] <= wr_data;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_count <= '0;
    else if (wr_clear_req_at_rd) rd_count <= '0;
    else if (pop) rd_count <= rd_count + 1'b1;
  end

  assign occupancy = wr_count - rd_count;

  // Words leave once each, in the order they came, and never overflow. A
  // read side that has not yet seen the write side's reset may still pop
  // the words from before it, so the count of words held is checked only
  // while both sides are live.
  fifo_word_order :
  assert property (@(posedge rd_clk) disable iff (rd_checks_off)
      pop |-> (!wr_live || occupancy != '0) && rd_data == words[rd_count[SLOT_W-1:0]])
  else $error("cpn_async_fifo: word out of order, lost or repeated");

  fifo_no_overflow :
  assert property (@(posedge wr_clk) disable iff (wr_checks_off || !rd_live)
      occupancy <= COUNT_W'(DEPTH))
  else $error("cpn_async_fifo: more words than entries");

  fifo_pointers_follow :
  assert property (@(posedge wr_clk) disable iff (wr_checks_off)
      wr_bin == wr_count[PTR_W-1:0])
  else $error("cpn_async_fifo: write pointer lost a word");

  fifo_word_popped : cover property (@(posedge rd_clk) disable iff (rd_checks_off) pop);

endmodule

bind cpn_async_fifo cpn_async_fifo_props #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_props (.*);
