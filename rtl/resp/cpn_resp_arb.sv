// Packet-granular merge of response streams

module cpn_resp_arb
  import cpn_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input  logic           clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           in_valid [SOURCES],
    output logic           in_ready [SOURCES],
    input  cpn_resp_beat_t in_beat  [SOURCES],
    output logic           out_valid,
    input  logic           out_ready,
    output cpn_resp_beat_t out_beat
);

  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned SLOTS = 1 << SRC_W;

  logic                       locked;
  logic                       mid_packet;
  logic           [SRC_W-1:0] owner;
  logic           [SRC_W-1:0] last_owner;
  logic           [SRC_W-1:0] pick;
  logic                       pick_valid;
  logic           [SRC_W-1:0] select;

  // Pad the inputs to a power of two so every index is in range
  logic                       slot_valid [SLOTS];
  cpn_resp_beat_t             slot_beat  [SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (slot < SOURCES) begin : g_used
      assign slot_valid[slot] = in_valid[slot];
      assign slot_beat[slot]  = in_beat[slot];
    end else begin : g_spare
      assign slot_valid[slot] = 1'b0;
      assign slot_beat[slot]  = '0;
    end
  end

  // Pick round robin among sources offering a packet start
  always_comb begin
    pick = last_owner;
    pick_valid = 1'b0;
    for (int offset = 1; offset <= SOURCES; offset++) begin
      logic [SRC_W:0] candidate;
      candidate = {1'b0, last_owner} + (SRC_W + 1)'(offset);
      if (candidate >= (SRC_W + 1)'(SOURCES)) candidate = candidate - (SRC_W + 1)'(SOURCES);
      if (!pick_valid && slot_valid[candidate[SRC_W-1:0]]) begin
        pick = candidate[SRC_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign select = locked ? owner : pick;
  assign out_valid = locked ? slot_valid[owner] : pick_valid;
  assign out_beat = slot_beat[select];

  for (genvar source = 0; source < SOURCES; source++) begin : g_ready
    assign in_ready[source] = out_ready && out_valid && select == SRC_W'(source);
  end

  // Hold the source from its first offer to its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner <= '0;
      last_owner <= SRC_W'(SOURCES - 1);
      mid_packet <= 1'b0;
    end else if (out_valid) begin
      locked <= !(out_ready && out_beat.eop);
      owner  <= select;
      if (!locked) last_owner <= select;
      if (out_ready) mid_packet <= !out_beat.eop;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("cpn_resp_arb: output valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_beat
  ))
  else $error("cpn_resp_arb: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_beat.sop == !mid_packet)
  else $error("cpn_resp_arb: packet split by another source");

endmodule
