// Ground test port adapter

module cpn_port_ground (
    input  logic                       clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Test port pins
    input  logic [cpn_pkg::WORD_W-1:0] tp_in_data,
    input  logic                       tp_in_valid,
    output logic                       tp_in_ready,
    output logic [cpn_pkg::WORD_W-1:0] tp_out_data,
    output logic                       tp_out_valid,
    input  logic                       tp_out_ready,
    // Ingress words to the framer
    output logic                       rx_valid,
    input  logic                       rx_ready,
    output logic [cpn_pkg::WORD_W-1:0] rx_data,
    output logic                       rx_last,
    output logic                       rx_keep_ok,
    // Egress words from the response framer
    input  logic                       tx_valid,
    output logic                       tx_ready,
    input  logic [cpn_pkg::WORD_W-1:0] tx_data,
    input  logic                       tx_last,
    // Port abort holds the word on offer and discards the rest
    input  logic                       tx_abort
);
  import cpn_pkg::*;

  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic               enable;
  logic               rx_stage_ready;
  logic [COUNT_W-1:0] rx_count;
  logic               tx_out_last;

  // Hold both directions off for a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable <= 1'b0;
    else enable <= 1'b1;
  end

  // Register the ingress pins
  cpn_fifo #(
      .T(logic [WORD_W-1:0]),
      .DEPTH(STAGE_DEPTH)
  ) u_rx_stage (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(tp_in_valid && enable),
      .in_ready(rx_stage_ready),
      .in_data(tp_in_data),
      .out_valid(rx_valid),
      .out_ready(rx_ready),
      .out_data(rx_data),
      .count(rx_count)
  );

  assign tp_in_ready = rx_stage_ready && enable;
  assign rx_last = 1'b0;
  assign rx_keep_ok = 1'b1;

  // Fill a cut response to its header's length
  cpn_egress_close #(
      .FILL_TO_LENGTH(1'b1)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .tx_abort(tx_abort),
      .out_valid(tp_out_valid),
      .out_ready(tp_out_ready),
      .out_data(tp_out_data),
      .out_last(tx_out_last)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The ingress stage count and the egress last flag are not used
  logic unused_ok;
  assign unused_ok = ^{rx_count, tx_out_last};
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tp_in_ready && !tp_out_valid)
  else $error("cpn_port_ground: port active during the reset hold");
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid)
  else $error("cpn_port_ground: ingress valid dropped while stalled");

endmodule
