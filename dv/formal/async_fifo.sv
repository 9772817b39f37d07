// Gray-coded asynchronous FIFO on two unrelated clocks

module async_fifo
  import cpn_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1,
    localparam int unsigned DATA_W = PTR_W + 1
) (
    (* gclk *) input logic step,
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_n,
    input logic rd_rst_n,
    input logic wr_valid,
    input logic rd_ready
);

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [PTR_W-1:0] ptr_t;

  logic  wr_ready;
  logic  rd_valid;
  data_t rd_data;
  logic  wr_in_reset;
  logic  rd_in_reset;
  data_t wr_count;
  data_t rd_count;

  // Write the running count of accepted words, so order, loss and
  // duplication all show up as a wrong word at the read side
  cpn_async_fifo #(
      .T(data_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_count),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .wr_in_reset(wr_in_reset),
      .rd_in_reset(rd_in_reset)
  );

  // Count words in and out of each side, cleared with that side's pointers:
  // by its own reset at once, or on its clock by the other side's request
  logic wr_side_rst_n;
  logic rd_side_rst_n;

  assign wr_side_rst_n = u_fifo.wr_side_rst_n;
  assign rd_side_rst_n = u_fifo.rd_side_rst_n;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_count <= '0;
    else if (u_fifo.rd_clear_req_at_wr) wr_count <= '0;
    else if (wr_valid && wr_ready) wr_count <= wr_count + 1'b1;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_count <= '0;
    else if (u_fifo.wr_clear_req_at_rd) rd_count <= '0;
    else if (rd_valid && rd_ready) rd_count <= rd_count + 1'b1;
  end

  // Start from both resets asserted, as at power-up
  logic started = 1'b0;

  always_ff @(posedge step) started <= 1'b1;

  always_comb begin
    if (!started) assume (!wr_rst_n && !rd_rst_n);
  end

  // Pointers and handshake one step ago
  ptr_t wr_gray_before;
  ptr_t rd_gray_before;
  logic wr_live_before;
  logic rd_live_before;
  logic wr_req_before;
  logic wr_ping_before;
  logic wr_echo_before;
  logic rd_req_before;
  logic rd_ping_before;
  logic rd_echo_before;

  always_ff @(posedge step) begin
    wr_gray_before <= u_fifo.wr_gray;
    rd_gray_before <= u_fifo.rd_gray;
    wr_live_before <= u_fifo.wr_live;
    rd_live_before <= u_fifo.rd_live;
    wr_req_before  <= u_fifo.wr_clear_req;
    wr_ping_before <= u_fifo.wr_ping;
    wr_echo_before <= u_fifo.wr_echo;
    rd_req_before  <= u_fifo.rd_clear_req;
    rd_ping_before <= u_fifo.rd_ping;
    rd_echo_before <= u_fifo.rd_echo;
  end

  // The first stage of each handshake synchronizer may capture either value
  // of a request, ping or echo that has just changed
  logic wr_req_moving;
  logic wr_ping_moving;
  logic wr_echo_moving;
  logic rd_req_moving;
  logic rd_ping_moving;
  logic rd_echo_moving;

  assign wr_req_moving  = u_fifo.wr_clear_req != wr_req_before;
  assign wr_ping_moving = u_fifo.wr_ping != wr_ping_before;
  assign wr_echo_moving = u_fifo.wr_echo != wr_echo_before;
  assign rd_req_moving  = u_fifo.rd_clear_req != rd_req_before;
  assign rd_ping_moving = u_fifo.rd_ping != rd_ping_before;
  assign rd_echo_moving = u_fifo.rd_echo != rd_echo_before;

  // A synchronizer's first stage may capture either value of a pointer bit
  // that has just changed (abstract -state in the job, enabled by these)
  ptr_t moving_to_read;

  for (genvar i = 0; i < PTR_W; i++) begin : g_meta
    logic to_read;
    logic to_write;

    assign to_read  = u_fifo.wr_gray[i] != wr_gray_before[i];
    assign to_write = u_fifo.rd_gray[i] != rd_gray_before[i];
    assign moving_to_read[i] = to_read;
  end

  // Note a read-side edge that met a moving write pointer
  logic rd_clk_before;
  logic meta_seen;

  always_ff @(posedge step) begin
    rd_clk_before <= rd_clk;
    if (!started) meta_seen <= 1'b0;
    else if (rd_clk && !rd_clk_before && moving_to_read != '0) meta_seen <= 1'b1;
  end

  ptr_t occupancy;

  assign occupancy = u_fifo.wr_bin - u_fifo.rd_bin;

  // Check order, bounds and the Gray code
  always_comb begin
    if (started) begin
      // a word leaves only once, in the order it came, and whole, also
      // while a reset of either side crosses
      if (rd_valid) assert (rd_data == rd_count);
      // no overflow, and no read past the write pointer, while both sides
      // are live
      if (u_fifo.wr_live && u_fifo.rd_live) begin
        assert (occupancy <= ptr_t'(DEPTH));
        if (rd_valid) assert (occupancy != '0);
        if (wr_ready) assert (occupancy != ptr_t'(DEPTH));
      end
      // the true pointers stay with the counts
      assert (u_fifo.wr_bin == ptr_t'(wr_count));
      assert (u_fifo.rd_bin == ptr_t'(rd_count));
      // one pointer bit changes per step while the side stays live
      if (u_fifo.wr_live && wr_live_before) begin
        assert ($countones(u_fifo.wr_gray ^ wr_gray_before) <= 1);
      end
      if (u_fifo.rd_live && rd_live_before) begin
        assert ($countones(u_fifo.rd_gray ^ rd_gray_before) <= 1);
      end
      // no side takes or gives a word in its own reset, and none gives one
      // once the other side's request has arrived
      if (!wr_rst_n) assert (!wr_ready);
      if (!rd_rst_n) assert (!rd_valid);
      if (rd_in_reset) assert (!rd_valid);
      // a side is live only once its own clear request has dropped
      if (u_fifo.wr_live) assert (!u_fifo.wr_clear_req);
      if (u_fifo.rd_live) assert (!u_fifo.rd_clear_req);
    end
  end

  // Show a full FIFO, a wrap of the pointers and a word after a reset of
  // either side alone
  logic seen_wr_reset;
  logic seen_rd_reset;
  logic held_words;

  always_ff @(posedge step) begin
    held_words <= started && occupancy != '0;
    if (!started) begin
      seen_wr_reset <= 1'b0;
      seen_rd_reset <= 1'b0;
    end else begin
      if (!wr_rst_n && rd_rst_n && held_words) seen_wr_reset <= 1'b1;
      if (wr_rst_n && !rd_rst_n && held_words) seen_rd_reset <= 1'b1;
    end
  end

  always_comb begin
    if (started) begin
      cover (rd_valid && rd_ready);
      cover (occupancy == ptr_t'(DEPTH));
      cover (rd_valid && rd_ready && rd_count == data_t'(DEPTH + 1));
      cover (rd_valid && rd_ready && seen_wr_reset);
      cover (rd_valid && rd_ready && seen_rd_reset);
      cover (rd_valid && rd_ready && meta_seen && rd_count == data_t'(3));
    end
  end

endmodule
