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
    input logic        load_word,
    input logic        load_close
);
  logic out_close;
  logic open;
  logic filling;
  int   count;
  int   total;
  int   words;
  logic pop;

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

  ground_packet_starts_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !open |-> !out_close)
  else $error("cpn_port_ground: a packet starts with a closing word");

  ground_fill_to_length :
  assert property (@(posedge clk) disable iff (!rst_n) pop && filling |-> out_close)
  else $error("cpn_port_ground: a response word inside the fill of a cut packet");

  ground_cut_seen : cover property (@(posedge clk) disable iff (!rst_n) pop && out_close && filling);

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

bind cpn_axis_master cpn_axis_master_abort_props u_abort_props (.*);
bind cpn_port_ground cpn_port_ground_abort_props u_abort_props (.*);
bind cpn_apb_if cpn_apb_if_answer_props u_answer_props (.*);
