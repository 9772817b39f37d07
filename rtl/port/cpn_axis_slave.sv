// AXI4-Stream ingress adapter

module cpn_axis_slave (
    input  logic                       clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Stream slave
    input  logic [cpn_pkg::WORD_W-1:0] s_axis_tdata,
    input  logic [cpn_pkg::KEEP_W-1:0] s_axis_tkeep,
    input  logic                       s_axis_tlast,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    // Ingress words to the framer
    output logic                       rx_valid,
    input  logic                       rx_ready,
    output logic [cpn_pkg::WORD_W-1:0] rx_data,
    output logic                       rx_last,
    output logic                       rx_keep_ok,
    // Port abort, during which the framer discards every word
    input  logic                       rx_abort
);
  import cpn_pkg::*;

  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(STAGE_DEPTH + 1);

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              last;
    logic              keep_ok;
  } beat_t;

  logic                keep_bad;
  beat_t               in_beat;
  beat_t               out_beat;
  logic                push;
  logic                pop;
  logic                stage_ready;
  logic  [COUNT_W-1:0] count;
  logic  [COUNT_W-1:0] count_next;

  // Check TKEEP on every word as it is taken. The framer looks at TKEEP on body
  // words only, so a partial header word is carried to the words after it, up
  // to the packet's TLAST. Nothing is carried out of a port abort.
  assign in_beat = '{
          data: s_axis_tdata,
          last: s_axis_tlast,
          keep_ok: &s_axis_tkeep && !keep_bad
      };
  assign push = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) keep_bad <= 1'b0;
    else if (rx_abort) keep_bad <= 1'b0;
    else if (push) keep_bad <= !in_beat.keep_ok && !s_axis_tlast;
  end

  assign pop = rx_valid && rx_ready;

  cpn_fifo #(
      .T(beat_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push),
      .in_ready(stage_ready),
      .in_data(in_beat),
      .out_valid(rx_valid),
      .out_ready(rx_ready),
      .out_data(out_beat),
      .count(count)
  );

  assign rx_data = out_beat.data;
  assign rx_last = out_beat.last;
  assign rx_keep_ok = out_beat.keep_ok;

  // Register TREADY from the stage level after this edge, so that a word
  // offered while it is high always finds a free entry
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axis_tready <= 1'b0;
    else s_axis_tready <= count_next < COUNT_W'(STAGE_DEPTH);
  end

  assert property (@(posedge clk) disable iff (!rst_n) push |-> stage_ready)
  else $error("cpn_axis_slave: word taken with the stage full");
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid)
  else $error("cpn_axis_slave: ingress valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> $stable(out_beat))
  else $error("cpn_axis_slave: ingress word changed while stalled");
  // Sample the reset check on the falling edge, because a simulator may clear
  // a flop whose reset starts low only at the first rising edge
  assert property (@(negedge clk) !rst_n |-> !s_axis_tready)
  else $error("cpn_axis_slave: TREADY high in reset");

endmodule
