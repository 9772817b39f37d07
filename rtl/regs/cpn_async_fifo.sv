// Asynchronous FIFO with Gray-coded pointers

module cpn_async_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic wr_clk,
    // The checks also read the resets in disable iff, which Verilator
    // counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic wr_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic wr_valid,
    output logic wr_ready,
    input  T     wr_data,
    input  logic rd_clk,
    /* verilator lint_off SYNCASYNCNET */
    input  logic rd_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic rd_valid,
    input  logic rd_ready,
    output T     rd_data,
    output logic wr_in_reset,
    output logic rd_in_reset
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned POINTER_STAGES = 3;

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

  // Reset each side by its own reset only. The other side's reset reaches
  // it through the clear handshake below, on its own clock.
  /* verilator lint_off SYNCASYNCNET */
  logic wr_side_rst_n;
  logic rd_side_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic wr_hold;
  logic rd_hold;

  cpn_rst_sync u_wr_rst_sync (
      .clk(wr_clk),
      .rst_n_in(wr_rst_n),
      .rst_n_out(wr_side_rst_n)
  );

  cpn_rst_sync u_rd_rst_sync (
      .clk(rd_clk),
      .rst_n_in(rd_rst_n),
      .rst_n_out(rd_side_rst_n)
  );

  // Mark each side live once its own clear request has dropped and it sees
  // none from the other side, so that reset is never used as data
  logic wr_live;
  logic rd_live;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_live <= 1'b0;
    else if (wr_hold) wr_live <= 1'b0;
    else wr_live <= 1'b1;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_live <= 1'b0;
    else if (rd_hold) rd_live <= 1'b0;
    else rd_live <= 1'b1;
  end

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
  logic wr_clear_req_at_rd;
  logic rd_clear_req_at_wr;

  // Synchronize the opposite pointer into each side. A pointer that its own
  // side's reset clears, or that a write moves in that reset's window, must
  // never be seen ahead of that side's clear request, so the pointers take
  // one stage more than the request.
  for (genvar i = 0; i < PTR_W; i++) begin : g_sync
    cpn_sync_bit #(
        .STAGES(POINTER_STAGES)
    ) u_rd_to_wr (
        .clk(wr_clk),
        .rst_n(wr_side_rst_n),
        .in(rd_gray[i]),
        .out(rd_gray_at_wr[i])
    );

    cpn_sync_bit #(
        .STAGES(POINTER_STAGES)
    ) u_wr_to_rd (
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
    end else if (rd_clear_req_at_wr) begin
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

  // Read side. The write side's clear request closes it at once, so no word
  // that the write side's reset may have spoiled is read.
  assign rd_valid = rd_live && !wr_clear_req_at_rd && (rd_bin != wr_bin_at_rd);
  assign rd_data = entries[rd_bin[ADDR_W-1:0]];
  assign pop = rd_valid && rd_ready;

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (wr_clear_req_at_rd) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (pop) begin
      rd_bin  <= rd_bin + 1'b1;
      rd_gray <= bin_to_gray(rd_bin + 1'b1);
    end
  end

  // Clear handshake. A side in reset raises its clear request, which the
  // other side obeys on its own clock: it closes, clears its pointers and
  // stays closed while it sees the request. The requesting side drops the
  // request once it has seen the other side return its ping three times,
  // toggling the ping after each return. The other side takes the ping on
  // the same edges as the request. Its three flops on the way can still hold
  // samples from before the reset, but these show at most one change, the
  // reset's own: a ping toggles only a full round trip after the last, and
  // not at all once the request has dropped. So the third return can only
  // be of a ping that the other side took together with this request.
  localparam int unsigned PING_ROUNDS = 3;

  typedef logic [$clog2(PING_ROUNDS)-1:0] round_t;

  logic   wr_clear_req;
  logic   rd_clear_req;
  logic   wr_ping;
  logic   rd_ping;
  round_t wr_rounds;
  round_t rd_rounds;
  logic   wr_echo;
  logic   rd_echo;
  logic   wr_ping_at_rd;
  logic   rd_ping_at_wr;
  logic   wr_echo_at_rd;
  logic   rd_echo_at_wr;

  cpn_sync_bit u_rd_req_to_wr (
      .clk(wr_clk),
      .rst_n(wr_side_rst_n),
      .in(rd_clear_req),
      .out(rd_clear_req_at_wr)
  );

  cpn_sync_bit u_rd_ping_to_wr (
      .clk(wr_clk),
      .rst_n(wr_side_rst_n),
      .in(rd_ping),
      .out(rd_ping_at_wr)
  );

  // The echo synchronizers start at the opposite of the ping's reset value,
  // so that only an echo taken after the reset matches the ping
  cpn_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_rd_echo_to_wr (
      .clk(wr_clk),
      .rst_n(wr_side_rst_n),
      .in(rd_echo),
      .out(rd_echo_at_wr)
  );

  cpn_sync_bit u_wr_req_to_rd (
      .clk(rd_clk),
      .rst_n(rd_side_rst_n),
      .in(wr_clear_req),
      .out(wr_clear_req_at_rd)
  );

  cpn_sync_bit u_wr_ping_to_rd (
      .clk(rd_clk),
      .rst_n(rd_side_rst_n),
      .in(wr_ping),
      .out(wr_ping_at_rd)
  );

  cpn_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_wr_echo_to_rd (
      .clk(rd_clk),
      .rst_n(rd_side_rst_n),
      .in(wr_echo),
      .out(wr_echo_at_rd)
  );

  // Toggle the ping on each return, and drop the request on the last
  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_clear_req <= 1'b1;
      wr_ping <= 1'b0;
      wr_rounds <= '0;
      wr_echo <= 1'b0;
    end else begin
      wr_echo <= rd_ping_at_wr;
      if (wr_clear_req && rd_echo_at_wr == wr_ping) begin
        if (wr_rounds == round_t'(PING_ROUNDS - 1)) begin
          wr_clear_req <= 1'b0;
        end else begin
          wr_ping   <= !wr_ping;
          wr_rounds <= wr_rounds + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_clear_req <= 1'b1;
      rd_ping <= 1'b0;
      rd_rounds <= '0;
      rd_echo <= 1'b0;
    end else begin
      rd_echo <= wr_ping_at_rd;
      if (rd_clear_req && wr_echo_at_rd == rd_ping) begin
        if (rd_rounds == round_t'(PING_ROUNDS - 1)) begin
          rd_clear_req <= 1'b0;
        end else begin
          rd_ping   <= !rd_ping;
          rd_rounds <= rd_rounds + 1'b1;
        end
      end
    end
  end

  assign wr_hold = wr_clear_req || rd_clear_req_at_wr;
  assign rd_hold = rd_clear_req || wr_clear_req_at_rd;

  // Flag a side in reset from the other side's request on
  assign wr_in_reset = !wr_live || rd_clear_req_at_wr;
  assign rd_in_reset = !rd_live || wr_clear_req_at_rd;

  // Keep the checks off from the assertion of a side's reset, or the other
  // side's clear request, until the side is live. The reset input is part of
  // the condition because in simulation a side's synchronized reset and live
  // flag can start high, and they are only cleared at that side's first clock
  // edge when no falling reset edge reaches them.
  logic wr_checks_off;
  logic rd_checks_off;

  assign wr_checks_off = !wr_rst_n || !wr_side_rst_n || wr_in_reset;
  assign rd_checks_off = !rd_rst_n || !rd_side_rst_n || rd_in_reset;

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

  // Handshake checks
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_side_rst_n)
      rd_clear_req_at_wr |=> !wr_live && wr_bin == '0)
  else $error("cpn_async_fifo: write side open under a clear request");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_side_rst_n)
      wr_clear_req_at_rd |=> !rd_live && rd_bin == '0)
  else $error("cpn_async_fifo: read side open under a clear request");

endmodule
