// Ground egress hold and fill proof
module ground_egress_hold
  import cpn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                offer,
    input logic [         2:0] next_length,
    input logic                next_rs,
    input logic                abort,
    input logic                tready,
    input logic [WORD_W-1:0]   tp_in_data,
    input logic                tp_in_valid,
    input logic                rx_ready
);
  // Framer words carry their packet's RS flag (bit 19, as in header word 0),
  // length, packet number and position. Bit 31 is zero, so no framer word
  // equals the fill word.
  localparam int unsigned POS_W = 3;
  localparam int unsigned ID_W = 2;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned RS_BIT = 19;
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
  logic                gen_rs;

  logic                tp_in_ready;
  logic [  WORD_W-1:0] tp_out_data;
  logic                tp_out_valid;
  logic                rx_valid;
  logic [  WORD_W-1:0] rx_data;
  logic                rx_last;
  logic                rx_keep_ok;

  // Receiver model, framing by length
  logic                live;
  logic                pop;
  logic                word_close;
  logic [   POS_W-1:0] word_pos;
  logic [   POS_W-1:0] word_length;
  logic [    ID_W-1:0] word_id;
  logic                word_end;
  logic                word_expected;
  logic [ COUNT_W-1:0] fill_from;
  logic                crc_place;
  logic                rx_open;
  logic                rx_filling;
  logic                rx_rs;
  logic [ COUNT_W-1:0] rx_count;
  logic [ COUNT_W-1:0] rx_fill_from;
  logic [   POS_W-1:0] rx_length;
  logic [    ID_W-1:0] rx_id;
  logic [    ID_W-1:0] rx_last_id;
  logic                abort_seen;
  logic                port_stalled;
  logic [  WORD_W-1:0] port_held_data;

  // Cover record
  logic                filled;
  logic                filled_crc;

  cpn_port_ground u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .tp_in_data  (tp_in_data),
      .tp_in_valid (tp_in_valid),
      .tp_in_ready (tp_in_ready),
      .tp_out_data (tp_out_data),
      .tp_out_valid(tp_out_valid),
      .tp_out_ready(tready),
      .rx_valid    (rx_valid),
      .rx_ready    (rx_ready),
      .rx_data     (rx_data),
      .rx_last     (rx_last),
      .rx_keep_ok  (rx_keep_ok),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_last     (tx_last),
      .tx_abort    (abort)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer framer words, each held until taken
  assign tx_valid = offer || stalled;
  assign tx_last = gen_pos == gen_length - POS_W'(1);

  always_comb begin
    tx_data = WORD_W'({gen_length, gen_id, gen_pos});
    tx_data[RS_BIT] = gen_rs;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      gen_pos    <= '0;
      gen_length <= POS_W'(1);
      gen_id     <= '0;
      gen_rs     <= 1'b0;
    end else begin
      stalled <= tx_valid && !tx_ready;
      if (tx_valid && tx_ready) begin
        if (tx_last) begin
          gen_pos    <= '0;
          gen_id     <= gen_id + ID_W'(1);
          gen_length <= (next_length == '0) ? POS_W'(1) : next_length;
          gen_rs     <= next_rs;
        end else begin
          gen_pos <= gen_pos + POS_W'(1);
        end
      end
    end
  end

  // Decode what the receiver takes. The receiver ends a packet by its length.
  assign pop         = tp_out_valid && tready;
  assign word_close  = tp_out_data == CLOSE_WORD;
  assign word_pos    = tp_out_data[POS_W-1:0];
  assign word_id     = tp_out_data[POS_W+:ID_W];
  assign word_length = tp_out_data[POS_W+ID_W+:POS_W];
  assign word_end    = rx_open ? rx_count + COUNT_W'(1) == COUNT_W'(rx_length) :
      word_length == POS_W'(1);
  assign word_expected = rx_open && !rx_filling && word_id == rx_id &&
      COUNT_W'(word_pos) == rx_count;
  assign fill_from = rx_filling ? rx_fill_from : rx_count;
  assign crc_place = word_end && !rx_rs && fill_from >= COUNT_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live           <= 1'b0;
      rx_open        <= 1'b0;
      rx_filling     <= 1'b0;
      rx_rs          <= 1'b0;
      rx_count       <= '0;
      rx_fill_from   <= '0;
      rx_length      <= '0;
      rx_id          <= '0;
      rx_last_id     <= '1;
      abort_seen     <= 1'b0;
      port_stalled   <= 1'b0;
      port_held_data <= '0;
    end else begin
      live           <= 1'b1;
      port_stalled   <= tp_out_valid && !tready;
      port_held_data <= tp_out_data;
      if (abort) abort_seen <= 1'b1;
      if (pop) begin
        rx_open  <= !word_end;
        rx_count <= word_end ? '0 : rx_count + COUNT_W'(1);
        if (!rx_open) begin
          rx_length <= word_length;
          rx_rs     <= tp_out_data[RS_BIT];
          rx_id     <= word_id;
        end
        if (word_end) rx_filling <= 1'b0;
        else if (rx_open && !word_expected) begin
          rx_filling   <= 1'b1;
          rx_fill_from <= rx_count;
        end
        if (word_end && (!rx_open || word_expected)) rx_last_id <= word_id;
      end
    end
  end

  // Hold valid and data until ready
  always_comb begin
    if (rst_n && port_stalled) begin
      assert (tp_out_valid);
      assert (tp_out_data == port_held_data);
    end
  end

  // Never stall the framer during an abort
  always_comb begin
    if (rst_n && live && abort) assert (tx_ready);
  end

  // Check every word the receiver takes
  always_comb begin
    if (rst_n && pop) begin
      // A packet starts with its first word
      if (!rx_open) assert (!word_close && word_pos == '0);
      // Words of one packet follow each other until the fill starts, and
      // fill words follow to the packet's length. Fill words are all ones,
      // except the CRC place of an RS-off packet whose header was sent whole.
      if (rx_open && !word_expected) assert (word_close || crc_place);
      // Without an abort no packet is lost or filled
      if (!abort_seen) assert (!rx_open || word_expected);
      if (!abort_seen && !rx_open) assert (word_id == rx_last_id + ID_W'(1));
    end
  end

  // Record what the run reached, for the cover task
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled     <= 1'b0;
      filled_crc <= 1'b0;
    end else if (pop && rx_open && !word_expected && word_end) begin
      filled <= 1'b1;
      if (crc_place) filled_crc <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (pop && !word_close);
      cover (filled);
      cover (filled_crc);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^{tp_in_ready, rx_valid, rx_data, rx_last, rx_keep_ok};
  // verilator lint_on UNUSEDSIGNAL

endmodule
