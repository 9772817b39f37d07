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
  import cpn_pkg::*;

  localparam logic [WORD_W-1:0] CLOSE_WORD = '1;
  localparam int unsigned MISSING_W = 2;
  localparam logic [MISSING_W-1:0] MISSING_ONE = MISSING_W'(1);
  localparam logic [MISSING_W-1:0] MISSING_MANY = MISSING_W'(2);

  logic                 live;
  logic                 out_valid;
  logic [   WORD_W-1:0] out_data;
  logic                 out_last;
  logic                 skid_valid;
  logic [   WORD_W-1:0] skid_data;
  logic                 skid_last;
  logic                 take;
  logic                 push;
  logic                 pop;
  logic                 out_free;

  // Abort state
  logic                 drain;
  logic                 dropping;
  logic                 dropping_q;
  logic                 in_open;
  logic                 out_open;
  logic                 cut;
  logic                 cutting;
  logic                 owe;
  logic [MISSING_W-1:0] missing;
  logic                 tail_skid;
  logic                 tail_active;
  logic                 tail_take;
  logic                 tail_end;
  logic [MISSING_W-1:0] missing_base;
  logic [MISSING_W-1:0] missing_next;
  logic                 load_close;
  logic                 load_word;
  logic                 load_last;

  // Hold the framer off for a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Discard framer words during the abort and, after it, to the end of the
  // response the framer is in, so no headless tail reaches the port
  assign dropping = tx_abort || drain;
  assign cut = dropping && !dropping_q && out_open && !owe;

  // The framer is never stalled while dropping, and waits behind owed words
  assign tx_ready = live && (dropping || (!skid_valid && !owe));
  assign take = tx_valid && tx_ready;
  assign push = take && !dropping;
  assign pop = m_axis_tvalid && m_axis_tready;
  assign out_free = !out_valid || pop;

  // Count the words of the cut response that never reach the port, up to two
  assign tail_skid = cut && skid_valid;
  assign tail_active = (cut && !(skid_valid && skid_last)) || cutting;
  assign tail_take = tail_active && take;
  assign tail_end = (tail_skid && skid_last) || (tail_take && tx_last);
  assign missing_base = cut ? '0 : missing;

  always_comb begin
    missing_next = missing_base;
    if (tail_skid && tail_take) missing_next = MISSING_MANY;
    else if (tail_skid || tail_take) begin
      missing_next = (missing_base == '0) ? MISSING_ONE : MISSING_MANY;
    end
  end

  // Close the cut response once its tail has gone by. One missing word takes
  // two closing words, so TLAST never lands where the header puts it.
  assign load_close = live && owe && !cutting && out_free;
  assign load_word = load_close || (out_free && !dropping && (skid_valid || push));
  assign load_last = load_close ? missing[1] : (skid_valid ? skid_last : tx_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain      <= 1'b0;
      dropping_q <= 1'b0;
      in_open    <= 1'b0;
      out_open   <= 1'b0;
      cutting    <= 1'b0;
      owe        <= 1'b0;
      missing    <= '0;
    end else begin
      dropping_q <= dropping;
      if (take) in_open <= !tx_last;
      drain <= dropping && (take ? !tx_last : in_open);
      if (load_word) out_open <= !load_last;
      cutting <= (cut || cutting) && !tail_end;
      if (cut) owe <= 1'b1;
      else if (load_close && missing[1]) owe <= 1'b0;
      if (load_close) missing <= MISSING_MANY;
      else missing <= missing_next;
    end
  end

  // Move words through the output and skid registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_free) begin
      out_valid  <= load_word;
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= !dropping && (skid_valid || push);
    end
  end

  // Load data only where a word moves, without reset
  always_ff @(posedge clk) begin
    if (load_word) begin
      out_last <= load_last;
      if (load_close) out_data <= CLOSE_WORD;
      else if (skid_valid) out_data <= skid_data;
      else out_data <= tx_data;
    end
    if (push) begin
      skid_data <= tx_data;
      skid_last <= tx_last;
    end
  end

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_data;
  assign m_axis_tlast  = out_last;
  assign m_axis_tkeep  = '1;

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("cpn_axis_master: TVALID dropped before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tlast}
  ))
  else $error("cpn_axis_master: TDATA or TLAST changed before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid)
  else $error("cpn_axis_master: word pushed into a full skid register");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("cpn_axis_master: skid register holds a word ahead of the output");
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid)
  else $error("cpn_axis_master: framer dropped valid while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) live && tx_abort |-> tx_ready)
  else $error("cpn_axis_master: framer stalled during an abort");
  assert property (@(posedge clk) disable iff (!rst_n) cutting |-> dropping)
  else $error("cpn_axis_master: cut response tail taken outside the drop");
  assert property (@(posedge clk) disable iff (!rst_n) owe |-> !skid_valid)
  else $error("cpn_axis_master: framer word waiting ahead of closing words");
  assert property (@(posedge clk) disable iff (!rst_n) load_close |-> missing != '0)
  else $error("cpn_axis_master: closing word for a response with nothing missing");
  // Sample the reset check on the falling edge, because a simulator may clear
  // a flop whose reset starts low only at the first rising edge
  assert property (@(negedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("cpn_axis_master: TVALID high in reset");

endmodule
