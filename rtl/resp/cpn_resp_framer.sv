// Egress response framer

module cpn_resp_framer
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                        clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Merged response payloads
    input  logic                        in_valid,
    output logic                        in_ready,
    input  cpn_resp_beat_t              in_beat,
    // Response coding from the registers
    input  logic                        resp_rs,
    input  logic           [       4:0] resp_t,
    // Port adapter
    output logic                        port_valid,
    input  logic                        port_ready,
    output logic           [WORD_W-1:0] port_data,
    output logic                        port_last,
    // Mailbox
    output logic                        mbx_valid,
    input  logic                        mbx_ready,
    output logic           [WORD_W-1:0] mbx_data,
    output logic                        mbx_last,
    output logic                        mbx_overflow
);

  localparam int unsigned T_MAX = 16;
  localparam int unsigned BODY_W = LEN_W + 1;
  localparam int unsigned PENDING_W = 3;
  localparam bit FLIGHT = CFG.build == BUILD_FLIGHT;

  typedef enum logic [2:0] {
    R_IDLE,
    R_HDR0,
    R_HDR1,
    R_BODY,
    R_CRC
  } state_e;

  state_e                    state;
  cpn_dest_e                 dest;
  logic                      pkt_rs;
  logic      [          4:0] pkt_t;
  logic      [          5:0] pkt_dw;
  logic      [         63:0] header;
  logic      [    SEQ_W-1:0] resp_seq        [    2];
  logic      [   BODY_W-1:0] body_left;
  logic      [          5:0] cw_left;
  logic      [PENDING_W-1:0] enc_pending;
  logic                      final_fed;

  logic      [          5:0] data_words_table[T_MAX];
  logic      [          4:0] start_t;
  logic                      start_rs;
  cpn_hdr_t                  start_hdr;
  logic                      start;

  // Word toward the outputs
  logic                      word_valid;
  logic                      word_ready;
  logic      [   WORD_W-1:0] word_data;
  logic                      word_last;
  logic                      direct_valid;
  logic      [   WORD_W-1:0] direct_data;
  logic                      direct_ready;
  logic                      body_word;
  logic      [   WORD_W-1:0] body_data;
  logic                      body_take;
  logic                      cw_first;
  logic                      cw_end;

  // CRC engine
  logic                      crc_init;
  logic                      crc_valid;
  logic      [   WORD_W-1:0] crc_data;
  logic      [   WORD_W-1:0] crc_value;

  // Encoder
  logic                      enc_in_valid;
  logic                      enc_in_ready;
  logic                      enc_out_valid;
  logic                      enc_out_ready;
  logic      [   WORD_W-1:0] enc_out_data;
  logic                      enc_out_first;
  logic                      enc_out_last;

  for (genvar index = 0; index < T_MAX; index++) begin : g_table
    assign data_words_table[index] = 6'(cpn_rs_data_words(index + 1));
  end

  // Take t from the registers, limited to 1 to 16
  always_comb begin
    if (resp_t == '0) start_t = 5'd1;
    else if (resp_t > 5'd16) start_t = 5'd16;
    else start_t = resp_t;
  end
  assign start_rs = FLIGHT || resp_rs;

  // Build the header of the next packet. Its check byte is added in R_HDR0
  // and the sequence number advanced there, off the arbitration path.
  always_comb begin
    start_hdr = '0;
    start_hdr.sync = SYNC_BYTE;
    start_hdr.ptype = in_beat.desc.ptype;
    start_hdr.rs = start_rs;
    start_hdr.t_minus1 = start_rs ? 4'(start_t - 5'd1) : 4'd0;
    start_hdr.length = in_beat.desc.length;
    start_hdr.seq = resp_seq[in_beat.desc.dest];
  end

  // A packet starts once the encoder has emptied
  assign start = state == R_IDLE && in_valid && enc_pending == '0;

  // Emit header words directly and body words directly or through the encoder
  assign body_word = state == R_BODY || state == R_CRC;
  assign body_data = (state == R_CRC) ? crc_value : in_beat.data;

  always_comb begin
    direct_valid = 1'b0;
    direct_data  = header[63:32];
    case (state)
      R_HDR0:  direct_valid = 1'b1;
      R_HDR1: begin
        direct_valid = 1'b1;
        direct_data  = header[31:0];
      end
      R_BODY: begin
        direct_valid = !pkt_rs && in_valid;
        direct_data  = in_beat.data;
      end
      R_CRC: begin
        direct_valid = !pkt_rs;
        direct_data  = crc_value;
      end
      default: direct_valid = 1'b0;
    endcase
  end

  assign enc_in_valid = pkt_rs && ((state == R_BODY && in_valid) || state == R_CRC);
  assign cw_first = cw_left == '0;
  assign cw_end = body_left == BODY_W'(1) || (cw_first ? pkt_dw == 6'd1 : cw_left == 6'd1);
  assign body_take = body_word && (pkt_rs ? (enc_in_valid && enc_in_ready) :
      (direct_valid && direct_ready));
  assign in_ready = state == R_BODY && (pkt_rs ? enc_in_ready : direct_ready);

  // Feed the CRC with what leaves, header first
  assign crc_init = state == R_HDR0;
  assign crc_valid = (state == R_HDR0 && direct_ready) || (state == R_HDR1 && direct_ready) ||
      (state == R_BODY && body_take);
  assign crc_data = (state == R_HDR0) ? header[63:32] :
      (state == R_HDR1) ? header[31:0] : in_beat.data;

  cpn_crc32 u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (crc_init),
      .valid(crc_valid),
      .data (crc_data),
      .crc  (crc_value)
  );

  cpn_rs_enc #(
      .CFG(CFG)
  ) u_rs_enc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(enc_in_valid),
      .in_ready(enc_in_ready),
      .in_data(body_data),
      .in_first(cw_first),
      .in_last(cw_end),
      .in_t(pkt_t),
      .out_valid(enc_out_valid),
      .out_ready(enc_out_ready),
      .out_data(enc_out_data),
      .out_first(enc_out_first),
      .out_last(enc_out_last)
  );

  // Merge the two word sources; only one is active at a time
  assign word_valid = enc_out_valid || direct_valid;
  assign word_data = enc_out_valid ? enc_out_data : direct_data;
  assign word_last = enc_out_valid ? (enc_out_last && final_fed && enc_pending == PENDING_W'(1)) :
      (state == R_CRC);
  assign enc_out_ready = word_ready;
  assign direct_ready = word_ready && !enc_out_valid;

  // Route by destination. The port is never held by the mailbox, and the port
  // adapter takes every word during a port abort.
  assign port_valid = word_valid && dest == DEST_PORT;
  assign port_data = word_data;
  assign port_last = word_last;
  assign mbx_valid = word_valid && dest == DEST_MAILBOX;
  assign mbx_data = word_data;
  assign mbx_last = word_last;
  assign word_ready = (dest == DEST_MAILBOX) || port_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mbx_overflow <= 1'b0;
    else mbx_overflow <= mbx_valid && !mbx_ready;
  end

  // Packet sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      dest <= DEST_PORT;
      pkt_rs <= 1'b0;
      pkt_t <= 5'd1;
      pkt_dw <= 6'd63;
      header <= '0;
      resp_seq[0] <= '0;
      resp_seq[1] <= '0;
      body_left <= '0;
      cw_left <= '0;
    end else begin
      case (state)
        R_IDLE: begin
          if (start) begin
            state <= R_HDR0;
            dest <= in_beat.desc.dest;
            pkt_rs <= start_rs;
            pkt_t <= start_t;
            pkt_dw <= data_words_table[4'(start_t-5'd1)];
            header <= start_hdr;
            body_left <= BODY_W'(in_beat.desc.length) + BODY_W'(1);
            cw_left <= '0;
          end
        end
        R_HDR0: begin
          header[7:0] <= cpn_crc8(header[63:8]);
          if (direct_ready) begin
            state <= R_HDR1;
            resp_seq[dest] <= resp_seq[dest] + SEQ_W'(1);
          end
        end
        R_HDR1: if (direct_ready) state <= R_BODY;
        default: begin
          if (body_take) begin
            body_left <= body_left - BODY_W'(1);
            if (cw_end) cw_left <= '0;
            else if (cw_first) cw_left <= pkt_dw - 6'd1;
            else cw_left <= cw_left - 6'd1;
            if (state == R_CRC) state <= R_IDLE;
            else if (in_beat.eop) state <= R_CRC;
          end
        end
      endcase
    end
  end

  // Count codewords inside the encoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_pending <= '0;
      final_fed   <= 1'b0;
    end else begin
      enc_pending <= enc_pending + PENDING_W'(enc_in_valid && enc_in_ready && cw_first) -
          PENDING_W'(enc_out_valid && enc_out_ready && enc_out_last);
      if (start) final_fed <= 1'b0;
      else if (state == R_CRC && enc_in_valid && enc_in_ready) final_fed <= 1'b1;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^{enc_out_first, in_beat.sop};
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) !(enc_out_valid && direct_valid))
  else $error("cpn_resp_framer: encoder output met a direct word");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> in_beat.sop)
  else $error("cpn_resp_framer: response started without its first beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == R_BODY && in_valid && in_beat.eop |-> body_left == BODY_W'(2))
  else $error("cpn_resp_framer: payload length differs from the descriptor");
  assert property (@(posedge clk) disable iff (!rst_n) port_valid && !port_ready |=> port_valid)
  else $error("cpn_resp_framer: port valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("cpn_resp_framer: input valid dropped while stalled");

endmodule
