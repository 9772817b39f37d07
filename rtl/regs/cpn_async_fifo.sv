// Asynchronous FIFO with Gray-coded pointers

module cpn_async_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic wr_clk,
    input  logic wr_rst_n,
    input  logic wr_valid,
    output logic wr_ready,
    input  T     wr_data,
    input  logic rd_clk,
    input  logic rd_rst_n,
    output logic rd_valid,
    input  logic rd_ready,
    output T     rd_data,
    output logic wr_in_reset,
    output logic rd_in_reset
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(input ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(input ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = int'(PTR_W) - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // Reset both sides together. Assertion reaches both pointer sets at once,
  // and each side leaves reset on its own clock.
  // The resets also feed the disable condition of the checks, which Verilator
  // counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic fifo_rst_n;
  logic wr_side_rst_n;
  logic rd_side_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  assign fifo_rst_n = wr_rst_n & rd_rst_n;

  cpn_rst_sync u_wr_rst_sync (
      .clk(wr_clk),
      .rst_n_in(fifo_rst_n),
      .rst_n_out(wr_side_rst_n)
  );

  cpn_rst_sync u_rd_rst_sync (
      .clk(rd_clk),
      .rst_n_in(fifo_rst_n),
      .rst_n_out(rd_side_rst_n)
  );

  // Mark each side live one edge after its reset ends, so that reset is
  // never used as data
  logic wr_live;
  logic rd_live;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_live <= 1'b0;
    else wr_live <= 1'b1;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_live <= 1'b0;
    else rd_live <= 1'b1;
  end

  assign wr_in_reset = !wr_live;
  assign rd_in_reset = !rd_live;

  // Storage
  T entries[DEPTH];

  ptr_t wr_bin;
  ptr_t wr_gray;
  ptr_t rd_bin;
  ptr_t rd_gray;
  ptr_t rd_gray_at_wr;
  ptr_t wr_gray_at_rd;
  ptr_t rd_bin_at_wr;
  ptr_t wr_bin_at_rd;
  logic push;
  logic pop;

  // Synchronize the opposite pointer into each side
  for (genvar i = 0; i < PTR_W; i++) begin : g_sync
    cpn_sync_bit u_rd_to_wr (
        .clk(wr_clk),
        .rst_n(wr_side_rst_n),
        .in(rd_gray[i]),
        .out(rd_gray_at_wr[i])
    );

    cpn_sync_bit u_wr_to_rd (
        .clk(rd_clk),
        .rst_n(rd_side_rst_n),
        .in(wr_gray[i]),
        .out(wr_gray_at_rd[i])
    );
  end

  assign rd_bin_at_wr = gray_to_bin(rd_gray_at_wr);
  assign wr_bin_at_rd = gray_to_bin(wr_gray_at_rd);

  // Write side
  assign wr_ready = wr_live && ((wr_bin - rd_bin_at_wr) != ptr_t'(DEPTH));
  assign push = wr_valid && wr_ready;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else if (push) begin
      wr_bin  <= wr_bin + 1'b1;
      wr_gray <= bin_to_gray(wr_bin + 1'b1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) entries[wr_bin[ADDR_W-1:0]] <= wr_data;
  end

  // Read side
  assign rd_valid = rd_live && (rd_bin != wr_bin_at_rd);
  assign rd_data = entries[rd_bin[ADDR_W-1:0]];
  assign pop = rd_valid && rd_ready;

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (pop) begin
      rd_bin  <= rd_bin + 1'b1;
      rd_gray <= bin_to_gray(rd_bin + 1'b1);
    end
  end

  // Keep the checks off from the assertion of either reset until the side is live.
  // The combined reset is part of the condition because in simulation a side's
  // synchronized reset and live flag can start high, and they are only cleared
  // at that side's first clock edge when no falling reset edge reaches them.
  logic wr_checks_off;
  logic rd_checks_off;

  assign wr_checks_off = !fifo_rst_n || !wr_side_rst_n || !wr_live;
  assign rd_checks_off = !fifo_rst_n || !rd_side_rst_n || !rd_live;

  // Pointer checks
  assert property (@(posedge wr_clk) disable iff (wr_checks_off)
      (wr_bin - rd_bin_at_wr) <= ptr_t'(DEPTH))
  else $error("cpn_async_fifo: overflow");

  assert property (@(posedge rd_clk) disable iff (rd_checks_off)
      (wr_bin_at_rd - rd_bin) <= ptr_t'(DEPTH))
  else $error("cpn_async_fifo: underflow");

  assert property (@(posedge wr_clk) disable iff (wr_checks_off) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("cpn_async_fifo: write Gray pointer moved more than one bit");

  assert property (@(posedge rd_clk) disable iff (rd_checks_off) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("cpn_async_fifo: read Gray pointer moved more than one bit");

  assert property (@(posedge wr_clk) disable iff (wr_checks_off) wr_valid && !wr_ready |=> wr_valid)
  else $error("cpn_async_fifo: producer dropped valid while stalled");

  assert property (@(posedge rd_clk) disable iff (rd_checks_off) rd_valid && !rd_ready |=> rd_valid)
  else $error("cpn_async_fifo: read valid dropped before the pop");

endmodule
