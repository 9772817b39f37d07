// Egress framing across port aborts, and APB answers

// Port words of a packet whose header word 0 is given
// verilator lint_off UNUSEDSIGNAL
function automatic int port_abort_total_words(input logic [31:0] word0);
  int length;
  int t;
  int body;
  int data_words;
  length = int'(word0[10:0]);
  t = int'(word0[18:15]) + 1;
  body = length + 1;
  if (!word0[19]) return 2 + body;
  data_words = (255 - 2 * t) / 4;
  return 2 + body + ((body + data_words - 1) / data_words) * ((2 * t + 3) / 4);
endfunction
// verilator lint_on UNUSEDSIGNAL

// IEEE 802.3 CRC-32 register after one more word, lowest byte first. The
// register starts at all ones and the CRC-32 is its complement.
function automatic logic [31:0] port_abort_crc_step(input logic [31:0] state,
                                                    input logic [31:0] word);
  logic [31:0] next;
  next = state ^ word;
  for (int step = 0; step < 32; step++) begin
    next = next[0] ? (next >> 1) ^ 32'hEDB8_8320 : next >> 1;
  end
  return next;
endfunction

module cpn_axis_master_abort_props (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        load_word,
    input logic        load_close
);
  logic out_close;
  logic open;
  int   count;
  int   total;
  logic pop;

  assign pop = m_axis_tvalid && m_axis_tready;

  // Mark the closing words and count the words of each packet the receiver takes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_close <= 1'b0;
      open <= 1'b0;
      count <= 0;
      total <= 0;
    end else begin
      if (load_word) out_close <= load_close;
      if (pop) begin
        open  <= !m_axis_tlast;
        count <= m_axis_tlast ? 0 : count + 1;
        if (!open) total <= port_abort_total_words(m_axis_tdata);
      end
    end
  end

  axis_packet_starts_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !open |-> !out_close)
  else $error("cpn_axis_master: a packet starts with a closing word");

  axis_tlast_at_header_end :
  assert property (@(posedge clk) disable iff (!rst_n) pop && open && !out_close && m_axis_tlast |->
      count + 1 == total)
  else $error("cpn_axis_master: TLAST of a whole packet away from its header's length");

  axis_cut_misses_header_end :
  assert property (@(posedge clk) disable iff (!rst_n) pop && out_close && m_axis_tlast |->
      count + 1 != total)
  else $error("cpn_axis_master: a cut packet ends where its header says");

  axis_cut_seen : cover property (@(posedge clk) disable iff (!rst_n) pop && out_close && m_axis_tlast);

endmodule

module cpn_port_ground_abort_props (
    input logic        clk,
    input logic        rst_n,
    input logic        tp_out_valid,
    input logic        tp_out_ready,
    input logic [31:0] tp_out_data,
    input logic        tx_abort,
    input logic        load_word,
    input logic        load_close
);
  localparam logic [31:0] CLOSE_WORD = '1;
  localparam int RS_BIT = 19;

  logic        out_close;
  logic        open;
  logic        filling;
  int          count;
  int          total;
  int          words;
  logic        pop;

  // Cut as the receiver sees it
  logic        abort_q;
  logic        cut;
  logic        owing;
  int          fill_from;
  logic        resp_rs;
  logic [31:0] crc_state;
  logic        fill_word;
  logic        crc_place;

  assign pop   = tp_out_valid && tp_out_ready;
  assign total = open ? words : port_abort_total_words(tp_out_data);

  // Frame packets by the length in header word 0, as a ground receiver does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_close <= 1'b0;
      open <= 1'b0;
      filling <= 1'b0;
      count <= 0;
      words <= 0;
    end else begin
      if (load_word) out_close <= load_close;
      if (pop) begin
        open <= count + 1 != total;
        filling <= count + 1 != total && (filling || out_close);
        count <= (count + 1 == total) ? 0 : count + 1;
        if (!open) words <= total;
      end
    end
  end

  // A response is cut when the abort takes effect while one of its words is
  // held short of its last word, or while it is open with no word held
  assign cut = tx_abort && !abort_q && !owing && (tp_out_valid ? count + 1 != total : open);

  // Words after the held word run to the header's length as closing words.
  // With RS off and both header words sent, the last one is the CRC register
  // over the words taken, which is the complement of their CRC-32.
  assign fill_word = owing && count >= fill_from;
  assign crc_place = fill_word && count + 1 == total && !resp_rs && fill_from >= 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= 1'b0;
      owing     <= 1'b0;
      fill_from <= 0;
      resp_rs   <= 1'b0;
      crc_state <= '1;
    end else begin
      abort_q <= tx_abort;
      if (cut) begin
        owing     <= 1'b1;
        fill_from <= tp_out_valid ? count + 1 : count;
      end else if (pop && count + 1 == total) begin
        owing <= 1'b0;
      end
      if (pop) begin
        if (!open) resp_rs <= tp_out_data[RS_BIT];
        crc_state <= port_abort_crc_step(open ? crc_state : '1, tp_out_data);
      end
    end
  end

  ground_packet_starts_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !open |-> !out_close)
  else $error("cpn_port_ground: a packet starts with a closing word");

  ground_fill_to_length :
  assert property (@(posedge clk) disable iff (!rst_n) pop && filling |-> out_close)
  else $error("cpn_port_ground: a response word inside the fill of a cut packet");

  ground_cut_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pop && fill_word && !crc_place |->
      tp_out_data == CLOSE_WORD)
  else $error("cpn_port_ground: word %0d of a cut packet is %08h, not a closing word", count,
              tp_out_data);

  ground_cut_crc_place :
  assert property (@(posedge clk) disable iff (!rst_n) pop && crc_place |->
      tp_out_data == crc_state)
  else $error("cpn_port_ground: CRC place of a cut packet is %08h, expected %08h", tp_out_data,
              crc_state);

  ground_cut_seen : cover property (@(posedge clk) disable iff (!rst_n) pop && out_close && filling);

  ground_crc_place_seen : cover property (@(posedge clk) disable iff (!rst_n) pop && crc_place);

endmodule

module cpn_apb_if_answer_props (
    input logic clk,
    input logic rst_n,
    input logic pready,
    input logic pslverr,
    input logic psel,
    input logic penable
);
  apb_error_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready && psel && penable)
  else $error("cpn_apb_if: PSLVERR outside an answer");

endmodule

bind cpn_axis_master cpn_axis_master_abort_props u_abort_props (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .load_word(u_egress.load_word),
    .load_close(u_egress.load_close)
);
bind cpn_port_ground cpn_port_ground_abort_props u_abort_props (
    .clk(clk),
    .rst_n(rst_n),
    .tp_out_valid(tp_out_valid),
    .tp_out_ready(tp_out_ready),
    .tp_out_data(tp_out_data),
    .tx_abort(tx_abort),
    .load_word(u_egress.load_word),
    .load_close(u_egress.load_close)
);
bind cpn_apb_if cpn_apb_if_answer_props u_answer_props (.*);
