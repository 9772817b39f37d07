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
    // Port abort empties the egress stage
    input  logic                       tx_abort
);
  import cpn_pkg::*;

  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic               enable;
  logic               rx_stage_ready;
  logic               tx_stage_valid;
  logic               tx_stage_ready;
  logic [COUNT_W-1:0] rx_count;
  logic [COUNT_W-1:0] tx_count;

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

  // Register the egress pins; the ground port has no last marker
  cpn_fifo #(
      .T(logic [WORD_W-1:0]),
      .DEPTH(STAGE_DEPTH)
  ) u_tx_stage (
      .clk(clk),
      .rst_n(rst_n),
      .flush(tx_abort),
      .in_valid(tx_valid && enable),
      .in_ready(tx_stage_ready),
      .in_data(tx_data),
      .out_valid(tx_stage_valid),
      .out_ready(tp_out_ready && enable),
      .out_data(tp_out_data),
      .count(tx_count)
  );

  assign tx_ready = tx_stage_ready && enable;
  assign tp_out_valid = tx_stage_valid && enable && !tx_abort;

  // verilator lint_off UNUSEDSIGNAL
  // The last marker and the stage counts are not used by the ground port
  logic unused_ok;
  assign unused_ok = ^{tx_last, rx_count, tx_count};
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tp_in_ready && !tp_out_valid)
  else $error("cpn_port_ground: port active during the reset hold");
  // Port abort discards the word on offer, so valid and data may change with it
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_out_valid && !tp_out_ready |=> tp_out_valid || tx_abort)
  else $error("cpn_port_ground: egress valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) tp_out_valid && !tp_out_ready |=> $stable(
      tp_out_data
  ) || tx_abort)
  else $error("cpn_port_ground: egress data changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid)
  else $error("cpn_port_ground: ingress valid dropped while stalled");

endmodule
