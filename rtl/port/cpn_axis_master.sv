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
    // Port abort empties the stage
    input  logic                       tx_abort,
    // AXI4-Stream master
    output logic [cpn_pkg::WORD_W-1:0] m_axis_tdata,
    output logic [cpn_pkg::KEEP_W-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready
);
  import cpn_pkg::*;

  logic              live;
  logic              out_valid;
  logic [WORD_W-1:0] out_data;
  logic              out_last;
  logic              skid_valid;
  logic [WORD_W-1:0] skid_data;
  logic              skid_last;
  logic              push;
  logic              pop;

  // Hold the framer off for a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign tx_ready = live && !skid_valid;
  assign push = tx_valid && tx_ready;
  assign pop = m_axis_tvalid && m_axis_tready;

  // Move words through the output and skid registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (tx_abort) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (!out_valid || pop) begin
      out_valid  <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  // Load data only where a word moves, without reset
  always_ff @(posedge clk) begin
    if (!out_valid || pop) begin
      if (skid_valid) begin
        out_data <= skid_data;
        out_last <= skid_last;
      end else if (push) begin
        out_data <= tx_data;
        out_last <= tx_last;
      end
    end
    if (push) begin
      skid_data <= tx_data;
      skid_last <= tx_last;
    end
  end

  // Withdraw the word on offer during a port abort, as the ground port does
  assign m_axis_tvalid = out_valid && !tx_abort;
  assign m_axis_tdata  = out_data;
  assign m_axis_tlast  = out_last;
  assign m_axis_tkeep  = '1;

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid || tx_abort)
  else $error("cpn_axis_master: TVALID dropped before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> tx_abort || $stable(
      {m_axis_tdata, m_axis_tlast}
  ))
  else $error("cpn_axis_master: TDATA or TLAST changed before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid)
  else $error("cpn_axis_master: word pushed into a full skid register");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("cpn_axis_master: skid register holds a word ahead of the output");
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid || tx_abort)
  else $error("cpn_axis_master: framer dropped valid while stalled");
  // Sample the reset check on the falling edge, because a simulator may clear
  // a flop whose reset starts low only at the first rising edge
  assert property (@(negedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("cpn_axis_master: TVALID high in reset");

endmodule
