// Egress hold, drop and close under port abort

module cpn_egress_close
  import cpn_pkg::*;
#(
    // Close a cut response with words up to its header's length and a failing
    // CRC place (ground), or with a last flag away from its header's last word
    // (flight)
    parameter bit FILL_TO_LENGTH = 1'b0
) (
    input  logic              clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Low for the port's reset hold
    input  logic              enable,
    // Egress words from the response framer
    input  logic              tx_valid,
    output logic              tx_ready,
    input  logic [WORD_W-1:0] tx_data,
    input  logic              tx_last,
    // Port abort holds the word on offer and discards the rest
    input  logic              tx_abort,
    // Words on the port
    output logic              out_valid,
    input  logic              out_ready,
    output logic [WORD_W-1:0] out_data,
    output logic              out_last
);

  localparam logic [WORD_W-1:0] CLOSE_WORD = '1;
  // A response is at most 1,179 port words (RS at t = 16). The flight port
  // only tells one missing word from two or more.
  localparam int unsigned MISSING_W = FILL_TO_LENGTH ? LEN_W + 1 : 2;
  localparam logic [MISSING_W-1:0] MISSING_ONE = MISSING_W'(1);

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
  logic                 close_last;
  logic                 load_close;
  logic                 load_word;
  logic                 load_last;
  logic [   WORD_W-1:0] load_data;
  logic [   WORD_W-1:0] close_data;

  // Discard framer words during the abort and, after it, to the end of the
  // response the framer is in, so no headless tail reaches the port
  assign dropping = tx_abort || drain;
  assign cut = dropping && !dropping_q && out_open && !owe;

  // The framer is never stalled while dropping, and waits behind owed words
  assign tx_ready = enable && (dropping || (!skid_valid && !owe));
  assign take = tx_valid && tx_ready;
  assign push = take && !dropping;
  assign pop = out_valid && out_ready;
  assign out_free = !out_valid || pop;

  // Find the words of the cut response that never reach the port
  assign tail_skid = cut && skid_valid;
  assign tail_active = (cut && !(skid_valid && skid_last)) || cutting;
  assign tail_take = tail_active && take;
  assign tail_end = (tail_skid && skid_last) || (tail_take && tx_last);
  assign missing_base = cut ? '0 : missing;

  // Count the missing words and pick the last closing word
  if (FILL_TO_LENGTH) begin : g_fill
    // Send one closing word for every missing word
    assign close_last = missing == MISSING_ONE;
    assign missing_next = load_close ? missing - MISSING_W'(1) :
        missing_base + MISSING_W'(tail_skid) + MISSING_W'(tail_take);
  end else begin : g_mark
    localparam logic [MISSING_W-1:0] MISSING_MANY = MISSING_W'(2);

    // Count up to two. One missing word takes two closing words, so the last
    // flag never lands where the header puts it.
    assign close_last = missing[1];

    always_comb begin
      missing_next = missing_base;
      if (load_close) missing_next = MISSING_MANY;
      else if (tail_skid && tail_take) missing_next = MISSING_MANY;
      else if (tail_skid || tail_take) begin
        missing_next = (missing_base == '0) ? MISSING_ONE : MISSING_MANY;
      end
    end
  end

  // Close the cut response once its tail has gone by
  assign load_close = enable && owe && !cutting && out_free;
  assign load_word  = load_close || (out_free && !dropping && (skid_valid || push));
  assign load_last  = load_close ? close_last : (skid_valid ? skid_last : tx_last);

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
      else if (load_close && close_last) owe <= 1'b0;
      missing <= missing_next;
    end
  end

  // Pick the closing words
  if (FILL_TO_LENGTH) begin : g_fill_data
    typedef enum logic [1:0] {
      HDR_NONE,
      HDR_WORD0,
      HDR_BOTH
    } hdr_seen_e;

    hdr_seen_e              hdr_seen;
    logic                   resp_rs;
    logic      [WORD_W-1:0] seen_crc;

    // With RS off the word in the CRC place is the complement of the CRC the
    // receiver computes, so its check fails for certain
    assign close_data = (close_last && !resp_rs && hdr_seen == HDR_BOTH) ? ~seen_crc : CLOSE_WORD;

    // Track the header and coding of the response on the port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_seen <= HDR_NONE;
        resp_rs  <= 1'b0;
      end else if (load_word) begin
        if (!out_open) begin
          hdr_seen <= HDR_WORD0;
          resp_rs  <= cpn_hdr_word0_rs(load_data);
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
  end else begin : g_mark_data
    assign close_data = CLOSE_WORD;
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
      out_data <= load_data;
      out_last <= load_last;
    end
    if (push) begin
      skid_data <= tx_data;
      skid_last <= tx_last;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("cpn_egress_close: valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_data, out_last}
  ))
  else $error("cpn_egress_close: data or last flag changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid)
  else $error("cpn_egress_close: word pushed into a full skid register");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("cpn_egress_close: skid register holds a word ahead of the output");
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid)
  else $error("cpn_egress_close: framer dropped valid while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) enable && tx_abort |-> tx_ready)
  else $error("cpn_egress_close: framer stalled during an abort");
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !out_valid && !tx_ready)
  else $error("cpn_egress_close: egress active during the reset hold");
  assert property (@(posedge clk) disable iff (!rst_n) cutting |-> dropping)
  else $error("cpn_egress_close: cut response tail taken outside the drop");
  assert property (@(posedge clk) disable iff (!rst_n) owe |-> !skid_valid)
  else $error("cpn_egress_close: framer word waiting ahead of closing words");
  assert property (@(posedge clk) disable iff (!rst_n) load_close |-> missing != '0)
  else $error("cpn_egress_close: closing word for a response with nothing missing");

endmodule
