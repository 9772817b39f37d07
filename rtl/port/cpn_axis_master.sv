// AXI4-Stream egress adapter

module cpn_axis_master (
    input  logic                       clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Egress words from the response framer
    input  logic                       tx_valid,
    output logic                       tx_ready,
    input  logic [cpn_pkg::WORD_W-1:0] tx_data,
    input  logic                       tx_last,
    // Port abort holds the word on offer and discards the rest
    input  logic                       tx_abort,
    // AXI4-Stream master
    output logic [cpn_pkg::WORD_W-1:0] m_axis_tdata,
    output logic [cpn_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready
);

  logic live;

  // Hold the framer off for a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Close a cut response with TLAST away from the header's last word
  cpn_egress_close #(
      .FILL_TO_LENGTH(1'b0)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .enable(live),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .tx_abort(tx_abort),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data(m_axis_tdata),
      .out_last(m_axis_tlast)
  );

  assign m_axis_tkeep = '1;

  // Sample the reset check on the falling edge, because a simulator may clear
  // a flop whose reset starts low only at the first rising edge
  assert property (@(negedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("cpn_axis_master: TVALID high in reset");

endmodule
