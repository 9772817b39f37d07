// Synchronous FIFO

module cpn_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4,
    parameter bit REGISTERED_OUT = 1'b0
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
  logic [PTR_W-1:0] read_next;
  logic [CNT_W-1:0] used;
  logic push;
  logic pop;

  assign in_ready = (used != CNT_W'(DEPTH));
  assign out_valid = (used != '0);
  assign count = used;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign read_next = (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;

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
      if (pop) read_ptr <= read_next;
      used <= used + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Store entries; data needs no reset
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

  // Give the head from the array, or from a register that takes the entry
  // about to become the head. The register keeps the read decode off the
  // paths of a consumer with a wide fanout.
  if (REGISTERED_OUT) begin : g_head_reg
    T     head;
    T     next_head;
    logic load_head;

    // Take the next entry on a pop, else the word pushed into an empty queue
    assign load_head = pop || (used == '0);
    assign next_head = (pop && used > CNT_W'(1)) ? entries[read_next] : in_data;

    always_ff @(posedge clk) begin
      if (load_head) head <= next_head;
    end

    assign out_data = head;
  end else begin : g_head_mux
    assign out_data = entries[read_ptr];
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
  if (REGISTERED_OUT) begin : g_head_check
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == entries[read_ptr])
    else $error("cpn_fifo: head register differs from the head entry");
  end

endmodule
