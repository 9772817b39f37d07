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
  localparam logic [WORD_W-1:0] CLOSE_WORD = '1;
  // A response is at most 1,179 port words (RS at t = 16)
  localparam int unsigned MISSING_W = LEN_W + 1;
  localparam logic [MISSING_W-1:0] MISSING_ONE = MISSING_W'(1);
  localparam int unsigned RS_BIT = 19;

  typedef enum logic [1:0] {
    HDR_NONE,
    HDR_WORD0,
    HDR_BOTH
  } hdr_seen_e;

  logic                 enable;
  logic                 rx_stage_ready;
  logic [  COUNT_W-1:0] rx_count;

  logic                 out_valid;
  logic [   WORD_W-1:0] out_data;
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
  logic                 load_close;
  logic                 load_word;
  logic                 load_last;
  logic [   WORD_W-1:0] load_data;
  logic [   WORD_W-1:0] close_data;

  // Response on the port, for the CRC replacement
  hdr_seen_e            hdr_seen;
  logic                 resp_rs;
  logic [   WORD_W-1:0] seen_crc;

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

  // Discard framer words during the abort and, after it, to the end of the
  // response the framer is in, so no headless tail reaches the port
  assign dropping = tx_abort || drain;
  assign cut = dropping && !dropping_q && out_open && !owe;

  // The framer is never stalled while dropping, and waits behind owed words
  assign tx_ready = enable && (dropping || (!skid_valid && !owe));
  assign take = tx_valid && tx_ready;
  assign push = take && !dropping;
  assign pop = tp_out_valid && tp_out_ready;
  assign out_free = !out_valid || pop;

  // Count the words of the cut response that never reach the port
  assign tail_skid = cut && skid_valid;
  assign tail_active = (cut && !(skid_valid && skid_last)) || cutting;
  assign tail_take = tail_active && take;
  assign tail_end = (tail_skid && skid_last) || (tail_take && tx_last);
  assign missing_base = cut ? '0 : missing;

  // Fill the cut response to its length once its tail has gone by. With RS
  // off the word in the CRC place is the complement of the CRC the receiver
  // computes, so its check fails for certain.
  assign close_data = (missing == MISSING_ONE && !resp_rs && hdr_seen == HDR_BOTH) ?
      ~seen_crc : CLOSE_WORD;
  assign load_close = enable && owe && !cutting && out_free;
  assign load_word = load_close || (out_free && !dropping && (skid_valid || push));
  assign load_last = load_close ? missing == MISSING_ONE : (skid_valid ? skid_last : tx_last);

  always_comb begin
    if (load_close) load_data = close_data;
    else if (skid_valid) load_data = skid_data;
    else load_data = tx_data;
  end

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
      else if (load_close && load_last) owe <= 1'b0;
      if (load_close) missing <= missing - MISSING_W'(1);
      else missing <= missing_base + MISSING_W'(tail_skid) + MISSING_W'(tail_take);
    end
  end

  // Track the header and coding of the response on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_seen <= HDR_NONE;
      resp_rs  <= 1'b0;
    end else if (load_word) begin
      if (!out_open) begin
        hdr_seen <= HDR_WORD0;
        resp_rs  <= load_data[RS_BIT];
      end else if (hdr_seen == HDR_WORD0 && !load_close) begin
        hdr_seen <= HDR_BOTH;
      end
    end
  end

  // Follow the CRC of every word put on the port
  cpn_crc32 u_seen_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (load_word && !out_open),
      .valid(load_word),
      .data (load_data),
      .crc  (seen_crc)
  );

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
    if (load_word) out_data <= load_data;
    if (push) begin
      skid_data <= tx_data;
      skid_last <= tx_last;
    end
  end

  assign tp_out_valid = out_valid;
  assign tp_out_data  = out_data;

  // verilator lint_off UNUSEDSIGNAL
  // The ingress stage count is not used
  logic unused_ok;
  assign unused_ok = ^rx_count;
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tp_in_ready && !tp_out_valid)
  else $error("cpn_port_ground: port active during the reset hold");
  assert property (@(posedge clk) disable iff (!rst_n) tp_out_valid && !tp_out_ready |=> tp_out_valid)
  else $error("cpn_port_ground: egress valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) tp_out_valid && !tp_out_ready |=> $stable(
      tp_out_data
  ))
  else $error("cpn_port_ground: egress data changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid)
  else $error("cpn_port_ground: ingress valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid)
  else $error("cpn_port_ground: word pushed into a full skid register");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("cpn_port_ground: skid register holds a word ahead of the output");
  assert property (@(posedge clk) disable iff (!rst_n) enable && tx_abort |-> tx_ready)
  else $error("cpn_port_ground: framer stalled during an abort");
  assert property (@(posedge clk) disable iff (!rst_n) cutting |-> dropping)
  else $error("cpn_port_ground: cut response tail taken outside the drop");
  assert property (@(posedge clk) disable iff (!rst_n) owe |-> !skid_valid)
  else $error("cpn_port_ground: framer word waiting ahead of closing words");
  assert property (@(posedge clk) disable iff (!rst_n) load_close |-> missing != '0)
  else $error("cpn_port_ground: closing word for a response with nothing missing");

endmodule
