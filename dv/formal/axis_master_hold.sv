// Flight master hold and close proof
module axis_master_hold
  import cpn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       offer,
    input logic [2:0] next_length,
    input logic       abort,
    input logic       tready
);
  // Framer words carry their packet's length, packet number and position, so
  // the receiver model can place every word. Bit 31 is zero, so no framer word
  // equals the closing word.
  localparam int unsigned POS_W = 3;
  localparam int unsigned ID_W = 2;
  localparam int unsigned COUNT_W = 4;
  localparam logic [WORD_W-1:0] CLOSE_WORD = '1;

  logic                started = 1'b0;
  logic                tx_valid;
  logic                tx_ready;
  logic [  WORD_W-1:0] tx_data;
  logic                tx_last;
  logic                stalled;
  logic [   POS_W-1:0] gen_pos;
  logic [   POS_W-1:0] gen_length;
  logic [    ID_W-1:0] gen_id;

  logic [  WORD_W-1:0] m_axis_tdata;
  logic [  KEEP_W-1:0] m_axis_tkeep;
  logic                m_axis_tlast;
  logic                m_axis_tvalid;

  // Receiver model
  logic                live;
  logic                pop;
  logic                word_close;
  logic [   POS_W-1:0] word_pos;
  logic [   POS_W-1:0] word_length;
  logic [    ID_W-1:0] word_id;
  logic                rx_open;
  logic                rx_closing;
  logic [ COUNT_W-1:0] rx_count;
  logic [   POS_W-1:0] rx_length;
  logic [    ID_W-1:0] rx_id;
  logic [   POS_W-1:0] rx_next_pos;
  logic [    ID_W-1:0] rx_last_id;
  logic                abort_seen;
  logic                port_stalled;
  logic [  WORD_W-1:0] port_held_data;
  logic                port_held_last;

  // Cover record
  logic                closed_early;
  logic                closed_late;
  logic                held_after_clear;

  cpn_axis_master u_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx_data      (tx_data),
      .tx_last      (tx_last),
      .tx_abort     (abort),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(tready)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer framer words, each held until taken
  assign tx_valid = offer || stalled;
  assign tx_last  = gen_pos == gen_length - POS_W'(1);
  assign tx_data  = WORD_W'({gen_length, gen_id, gen_pos});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      gen_pos    <= '0;
      gen_length <= POS_W'(1);
      gen_id     <= '0;
    end else begin
      stalled <= tx_valid && !tx_ready;
      if (tx_valid && tx_ready) begin
        if (tx_last) begin
          gen_pos    <= '0;
          gen_id     <= gen_id + ID_W'(1);
          gen_length <= (next_length == '0) ? POS_W'(1) : next_length;
        end else begin
          gen_pos <= gen_pos + POS_W'(1);
        end
      end
    end
  end

  // Decode what the receiver takes
  assign pop         = m_axis_tvalid && tready;
  assign word_close  = m_axis_tdata == CLOSE_WORD;
  assign word_pos    = m_axis_tdata[POS_W-1:0];
  assign word_id     = m_axis_tdata[POS_W+:ID_W];
  assign word_length = m_axis_tdata[POS_W+ID_W+:POS_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live           <= 1'b0;
      rx_open        <= 1'b0;
      rx_closing     <= 1'b0;
      rx_count       <= '0;
      rx_length      <= '0;
      rx_id          <= '0;
      rx_next_pos    <= '0;
      rx_last_id     <= '1;
      abort_seen     <= 1'b0;
      port_stalled   <= 1'b0;
      port_held_data <= '0;
      port_held_last <= 1'b0;
    end else begin
      live           <= 1'b1;
      port_stalled   <= m_axis_tvalid && !tready;
      port_held_data <= m_axis_tdata;
      port_held_last <= m_axis_tlast;
      if (abort) abort_seen <= 1'b1;
      if (pop) begin
        rx_open    <= !m_axis_tlast;
        rx_closing <= !m_axis_tlast && (rx_closing || word_close);
        rx_count   <= m_axis_tlast ? '0 : rx_count + COUNT_W'(1);
        if (!word_close) begin
          rx_id       <= word_id;
          rx_length   <= word_length;
          rx_next_pos <= word_pos + POS_W'(1);
          if (m_axis_tlast) rx_last_id <= word_id;
        end
      end
    end
  end

  // Hold TVALID, TDATA and TLAST until TREADY
  always_comb begin
    if (rst_n && port_stalled) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == port_held_data);
      assert (m_axis_tlast == port_held_last);
    end
  end

  // Never stall the framer during an abort
  always_comb begin
    if (rst_n && live && abort) assert (tx_ready);
  end

  // Check every word the receiver takes
  always_comb begin
    if (rst_n && pop) begin
      // A packet starts with its first word, never with a closing word
      if (!rx_open) assert (!word_close && word_pos == '0);
      // Words of one packet follow each other until the closing words
      if (rx_open && !word_close) assert (!rx_closing && word_id == rx_id && word_pos == rx_next_pos);
      // TLAST on a framer word only at the packet's own last word
      if (!word_close) assert (m_axis_tlast == (word_pos == word_length - POS_W'(1)));
      // A cut packet never ends where its length says, and at most two
      // closing words close it
      if (word_close) assert (rx_open);
      if (word_close && !m_axis_tlast) begin
        assert (!rx_closing && rx_count + COUNT_W'(1) == COUNT_W'(rx_length));
      end
      if (word_close && m_axis_tlast) assert (rx_count + COUNT_W'(1) != COUNT_W'(rx_length));
      // Without an abort no packet is lost or closed
      if (!abort_seen) assert (!word_close);
      if (!abort_seen && !rx_open) assert (word_id == rx_last_id + ID_W'(1));
    end
  end

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_early     <= 1'b0;
      closed_late      <= 1'b0;
      held_after_clear <= 1'b0;
    end else begin
      if (pop && word_close && m_axis_tlast && rx_count + COUNT_W'(1) < COUNT_W'(rx_length)) begin
        closed_early <= 1'b1;
      end
      if (pop && word_close && m_axis_tlast && rx_count >= COUNT_W'(rx_length)) begin
        closed_late <= 1'b1;
      end
      if (pop && !word_close && !abort && abort_seen && rx_open && port_stalled) begin
        held_after_clear <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (pop && !word_close);
      cover (closed_early);
      cover (closed_late);
      cover (held_after_clear && closed_early);
      cover (pop && abort && !word_close);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^m_axis_tkeep;
  // verilator lint_on UNUSEDSIGNAL

endmodule
