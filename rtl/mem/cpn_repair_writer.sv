// REPAIR packet writer

module cpn_repair_writer
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic          clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          repair_ready,
    input  logic          pkt_valid,
    output logic          pkt_ready,
    // The start-of-packet flag is not needed, and of a response only its source is
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_pkt_beat_t pkt,
    output logic          rb_valid,
    input  logic          rb_ready,
    output cpn_rb_req_t   rb_req,
    input  logic          rb_rsp_valid,
    input  cpn_rb_rsp_t   rb_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic          ack_valid,
    input  logic          ack_ready,
    output cpn_ack_evt_t  ack
);

  localparam int COUNT_W = 16;
  localparam int OUTSTANDING_W = 4;
  localparam int WORDS_PER_ENTRY = 3;
  localparam int ENTRY_WORD_W = 2;
  localparam logic [ENTRY_WORD_W-1:0] WORD_MACRO = 0;
  localparam logic [ENTRY_WORD_W-1:0] WORD_LOW = 1;
  localparam logic [ENTRY_WORD_W-1:0] WORD_HIGH = ENTRY_WORD_W'(WORDS_PER_ENTRY - 1);

  typedef enum logic [1:0] {
    ST_TAKE,
    ST_DRAIN,
    ST_ACK
  } state_e;

  state_e state;
  logic [ENTRY_WORD_W-1:0] entry_word;
  logic [MACRO_W-1:0] entry_macro;
  logic [WORD_W-1:0] entry_low;
  cpn_pkt_desc_t desc;
  logic [COUNT_W-1:0] count_written;
  logic [COUNT_W-1:0] count_skipped;
  logic [OUTSTANDING_W-1:0] outstanding;

  logic beat_take;
  logic entry_done;
  logic entry_known;
  logic rb_take;
  logic rsp_mine;

  // Take beats after the boot load, one entry ahead of the bus
  assign pkt_ready = repair_ready && state == ST_TAKE && !(entry_word == WORD_HIGH && rb_valid);
  assign beat_take = pkt_valid && pkt_ready;
  assign entry_done = beat_take && !pkt.empty && entry_word == WORD_HIGH;
  assign entry_known = int'(entry_macro) < int'(CFG.num_macros);
  assign rb_take = rb_valid && rb_ready;
  assign rsp_mine = rb_rsp_valid && rb_rsp.src == RB_SRC_PACKET;

  // Collect entries and hand them to the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_TAKE;
      entry_word <= '0;
      entry_macro <= '0;
      entry_low <= '0;
      desc <= '0;
      count_written <= '0;
      count_skipped <= '0;
      rb_valid <= 1'b0;
      rb_req <= '0;
    end else begin
      if (rb_take) rb_valid <= 1'b0;

      if (beat_take && !pkt.empty) begin
        case (entry_word)
          WORD_MACRO: entry_macro <= pkt.data[MACRO_W-1:0];
          WORD_LOW: entry_low <= pkt.data;
          default: ;
        endcase
        entry_word <= entry_done ? WORD_MACRO : entry_word + 1'b1;
      end

      if (entry_done) begin
        if (entry_known) begin
          rb_valid <= 1'b1;
          rb_req <= '0;
          rb_req.op <= RB_WRITE;
          rb_req.src <= RB_SRC_PACKET;
          rb_req.macro <= entry_macro;
          rb_req.word <= cpn_repair_word_t'({pkt.data, entry_low});
          count_written <= count_written + 1'b1;
        end else begin
          count_skipped <= count_skipped + 1'b1;
        end
      end

      case (state)
        ST_TAKE: begin
          if (beat_take && pkt.eop) begin
            desc <= pkt.desc;
            entry_word <= '0;
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!rb_valid && outstanding == '0) begin
            if (desc.ack_req || count_skipped != '0) begin
              state <= ST_ACK;
            end else begin
              state <= ST_TAKE;
              count_written <= '0;
            end
          end
        end
        default: begin
          if (ack_ready) begin
            state <= ST_TAKE;
            count_written <= '0;
            count_skipped <= '0;
          end
        end
      endcase
    end
  end

  // Count writes still waiting for their response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUTSTANDING_W'(rb_take) - OUTSTANDING_W'(rsp_mine);
  end

  assign ack_valid = state == ST_ACK;

  always_comb begin
    ack = '0;
    ack.desc = desc;
    ack.error = 1'b0;
    ack.cause = CAUSE_NONE;
    ack.count_written = count_written;
    ack.count_skipped = count_skipped;
  end

  // Check handshakes and the response count
  assert property (@(posedge clk) disable iff (!rst_n) !repair_ready |-> !pkt_ready)
  else $error("cpn_repair_writer: packet taken before repair_ready");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=> rb_valid)
  else $error("cpn_repair_writer: bus request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=> $stable(rb_req))
  else $error("cpn_repair_writer: bus request changed before the grant");
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=> ack_valid)
  else $error("cpn_repair_writer: ACK dropped");
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=> $stable(ack))
  else $error("cpn_repair_writer: ACK changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_mine |-> outstanding != '0)
  else $error("cpn_repair_writer: response without a request");
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=> pkt_valid)
  else $error("cpn_repair_writer: packet beat withdrawn");

endmodule
