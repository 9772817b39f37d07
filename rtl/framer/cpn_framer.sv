// Ingress framer

module cpn_framer
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    parameter int unsigned INFO_DEPTH = 4,
    parameter int unsigned BODY_DEPTH = 16,
    parameter int unsigned EVT_DEPTH = 8
) (
    input  logic                       clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Port adapter
    input  logic                       port_valid,
    output logic                       port_ready,
    input  logic          [WORD_W-1:0] port_data,
    input  logic                       port_last,
    input  logic                       port_keep_ok,
    input  logic                       port_abort,
    // Mailbox, one whole packet at a time
    input  logic                       mbx_valid,
    output logic                       mbx_ready,
    input  logic          [WORD_W-1:0] mbx_data,
    input  logic                       mbx_last,
    // Packet buffer
    output logic                       buf_write_valid,
    output logic          [WORD_W-1:0] buf_write_data,
    output logic                       buf_commit,
    output logic                       buf_rollback,
    output cpn_pkt_desc_t              buf_commit_desc,
    input  logic          [      11:0] buf_freed_words,
    input  logic          [       4:0] buf_free_descs,
    // ERROR events
    output logic                       evt_valid,
    input  logic                       evt_ready,
    output cpn_ack_evt_t               evt,
    // Status
    input  logic                       refused,
    output logic          [ SEQ_W-1:0] expected_port,
    output logic          [ SEQ_W-1:0] expected_mailbox,
    output logic          [      15:0] err_pulse,
    output logic                       uncorrectable
);

  localparam int unsigned BODY_W = LEN_W + 1;
  localparam int unsigned HUNT_W = 16;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned CW_COUNT_W = 4;
  localparam int unsigned MAX_CW_WORDS = 64;
  localparam bit FLIGHT = CFG.build == BUILD_FLIGHT;

  typedef enum logic [1:0] {
    S_HDR0,
    S_HDR1,
    S_BODY,
    S_DISCARD
  } state_e;

  state_e                         state;
  logic                           active;
  logic                           abort;
  cpn_src_e                       cur_src;
  cpn_src_e                       last_grant;
  logic          [    WORD_W-1:0] word0;
  logic          [           7:0] word0_crc;
  logic          [           7:0] port_crc_high;
  logic          [           7:0] mailbox_crc_high;
  logic                           hunt_pending          [2];
  logic          [    HUNT_W-1:0] hunt_count            [2];
  logic                           discard_hunt;
  logic                           hunt_cleared          [2];
  logic          [    HUNT_W-1:0] hunt_words            [2];
  logic                           hunt_check;
  logic                           hunt_mark;
  logic                           hunt_step;
  logic                           hunt_two;
  logic          [    HUNT_W-1:0] hunt_plus_one         [2];
  logic          [    HUNT_W-1:0] hunt_plus_two         [2];

  // Body framing
  logic                           body_rs;
  logic                           body_skip;
  logic                           body_fill;
  logic                           body_has_last;
  cpn_cause_e                     late_cause;
  logic          [    BODY_W-1:0] body_left;
  logic          [           5:0] cw_left;
  logic          [           3:0] par_left;
  logic          [           4:0] body_t;
  logic          [           5:0] body_dw;
  logic          [           3:0] body_pw;
  logic          [CW_COUNT_W-1:0] cw_inflight;
  logic          [     TAG_W-1:0] cw_tag;

  // Source selection
  logic                           port_request;
  logic                           mbx_request;
  cpn_src_e                       grant;
  cpn_src_e                       sel_src;
  logic                           sel_valid;
  logic          [    WORD_W-1:0] sel_data;
  logic          [    WORD_W-1:0] first_data;
  logic                           sel_last;
  logic                           sel_keep_ok;
  logic                           sel_has_last;
  logic                           first_last;
  logic                           in_ready;
  logic                           take;
  logic                           header_take;

  // Header check
  logic          [          63:0] header;
  cpn_hdr_t                       hdr;
  logic                           header_ok;
  cpn_cause_e                     early_cause;
  logic          [           4:0] hdr_t;
  logic          [           5:0] hdr_dw;
  logic          [           3:0] hdr_pw;
  logic                           header_fault;

  // Body word position
  logic                           cw_start;
  logic          [           5:0] cw_words;
  logic                           body_end;
  logic                           feed_ok;
  logic                           cw_room;
  logic                           advance;
  logic                           bypass_ok;
  logic          [    WORD_W-1:0] feed_data;
  logic                           port_cut;
  logic                           fill_now;
  logic                           offer_held;
  logic          [    WORD_W-1:0] offer_data;

  // Verdict stage
  logic                           info_push;
  cpn_frm_info_t                  info_entry;
  logic                           info_ready;
  logic                           tail_push;
  cpn_cause_e                     tail_cause;
  logic                           admit_valid;
  logic          [           6:0] admit_words;
  logic          [          12:0] avail_words;
  logic                           bypass_push;
  logic                           body_push;
  logic          [    WORD_W-1:0] body_data;
  logic                           body_uncorrectable;

  // Decoder
  logic                           dec_in_valid;
  logic                           dec_in_ready;
  logic                           dec_in_first;
  logic                           dec_in_last;
  logic                           dec_out_valid;
  logic          [    WORD_W-1:0] dec_out_data;
  logic                           dec_out_first;
  logic                           dec_out_last;
  logic          [     TAG_W-1:0] dec_out_tag;
  logic                           dec_out_uncorrectable;
  logic          [           4:0] dec_out_corrected;
  logic                           dec_busy;

  // Arbitrate between the sources at packet boundaries
  assign port_request = port_valid && !abort;
  assign mbx_request  = mbx_valid;

  always_comb begin
    if (port_request && mbx_request) grant = (last_grant == SRC_PORT) ? SRC_MAILBOX : SRC_PORT;
    else if (mbx_request) grant = SRC_MAILBOX;
    else grant = SRC_PORT;
  end

  assign sel_src   = (state == S_HDR0) ? grant : cur_src;

  assign sel_valid = (sel_src == SRC_MAILBOX) ? mbx_valid : port_valid && !abort;

  // Words after the first of a packet come from the registered source, which
  // keeps the arbiter off the header and body paths
  always_comb begin
    if (cur_src == SRC_MAILBOX) begin
      sel_data = mbx_data;
      sel_last = mbx_last;
      sel_keep_ok = 1'b1;
      sel_has_last = 1'b1;
    end else begin
      sel_data = port_data;
      sel_last = FLIGHT && port_last;
      sel_keep_ok = !FLIGHT || port_keep_ok;
      sel_has_last = FLIGHT;
    end
  end

  assign first_data = (grant == SRC_MAILBOX) ? mbx_data : port_data;
  assign first_last = (grant == SRC_MAILBOX) ? mbx_last : FLIGHT && port_last;

  // Check the header in the window of the last two words
  assign header = {word0, sel_data};
  assign hdr = cpn_hdr_t'(header);

  // Compute the share of word 0 in the header CRC-8 as the word is taken,
  // so that only word 1 is left to the check
  assign port_crc_high = cpn_crc8({port_data, 24'h0});
  assign mailbox_crc_high = cpn_crc8({mbx_data, 24'h0});

  cpn_hdr_check #(
      .CFG(CFG)
  ) u_hdr_check (
      .word0(word0),
      .word0_crc(word0_crc),
      .port_word(port_data),
      .mailbox_word(mbx_data),
      .src(cur_src),
      .header_ok(header_ok),
      .early_cause(early_cause),
      .rs_t(hdr_t),
      .data_words(hdr_dw),
      .parity_words(hdr_pw)
  );

  // Locate the current body word
  assign cw_start = body_rs && cw_left == '0 && par_left == '0;
  assign cw_words = (body_left < BODY_W'(body_dw)) ? body_left[5:0] : body_dw;
  assign body_end = body_rs ? (!cw_start && cw_left == '0 && par_left == 4'd1 && body_left == '0) :
      (body_left == BODY_W'(1));
  assign bypass_ok = cw_inflight == '0 && !dec_busy;

  // Admit a codeword only when the buffer has room for the longest one, which
  // keeps a wide compare off the ready path
  assign cw_room = avail_words >= 13'(MAX_CW_WORDS);

  always_comb begin
    if (body_skip) feed_ok = 1'b1;
    else if (body_rs) feed_ok = dec_in_ready && (!cw_start || cw_room);
    else feed_ok = bypass_ok && avail_words != '0;
  end

  // Register the abort control; it comes from a register bit far away
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort <= 1'b0;
    else abort <= port_abort;
  end

  // Take nothing in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // Words the current state can take
  always_comb begin
    case (state)
      S_HDR0:  in_ready = active;
      S_HDR1:  in_ready = info_ready;
      S_BODY:  in_ready = !body_fill && feed_ok;
      default: in_ready = 1'b1;
    endcase
  end

  assign take = sel_valid && in_ready;

  // Switch the body to filler in the cycle the abort arrives, so that the
  // decoder input never sees a gap between the last port word and the filler
  assign port_cut = (state == S_BODY) && cur_src == SRC_PORT && abort && !body_fill;
  assign fill_now = body_fill || port_cut;

  // Repeat the take of the header and discard states without the body terms,
  // which keeps the codeword logic off the header registers
  always_comb begin
    case (state)
      S_HDR0:  header_take = sel_valid && active;
      S_HDR1:  header_take = sel_valid && info_ready;
      S_BODY:  header_take = 1'b0;
      default: header_take = sel_valid;
    endcase
  end

  assign port_ready = active && (abort || (sel_src == SRC_PORT && in_ready));
  assign mbx_ready = sel_src == SRC_MAILBOX && in_ready;

  // Move through the body, from the port or from filler after a cut
  assign advance = (state == S_BODY) && (fill_now ? feed_ok : take);

  // Keep a word the decoder has not taken on its input when the port is cut.
  // The port discards that word on the abort, but the decoder must see it
  // unchanged until it takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      offer_data <= '0;
    end else begin
      offer_held <= dec_in_valid && !dec_in_ready;
      if (dec_in_valid && !dec_in_ready) offer_data <= feed_data;
    end
  end

  always_comb begin
    if (!fill_now) feed_data = sel_data;
    else if (offer_held) feed_data = offer_data;
    else feed_data = '0;
  end

  assign dec_in_valid = (state == S_BODY) && !body_skip && body_rs &&
      (fill_now ? 1'b1 : sel_valid) && (!cw_start || cw_room);
  assign dec_in_first = cw_start;
  assign dec_in_last = !cw_start && cw_left == '0 && par_left == 4'd1;
  // Spell out the bypass push, which enables every entry of the body queue,
  // so that it stays clear of the codeword logic
  assign bypass_push = (state == S_BODY) && !body_skip && !body_rs && bypass_ok &&
      avail_words != '0 && (fill_now || sel_valid);
  assign admit_valid = advance && !body_skip && (!body_rs || cw_start);
  assign admit_words = body_rs ? {1'b0, cw_words} : 7'd1;

  // Queue the packet for its verdict once its header passes
  assign header_fault = (state == S_HDR1) && header_take && !header_ok && !hunt_pending[cur_src] ||
      (state == S_HDR0) && header_take && first_last && !hunt_pending[grant];
  assign info_push = (state == S_HDR1) && header_take && header_ok;

  always_comb begin
    info_entry.desc.ptype = hdr.ptype;
    info_entry.desc.src = cur_src;
    info_entry.desc.ack_req = hdr.ack_req;
    info_entry.desc.length = hdr.length;
    info_entry.desc.seq = hdr.seq;
    info_entry.header = header;
    info_entry.early_cause = early_cause;
    info_entry.hunt = hunt_pending[cur_src];
    info_entry.hunt_count = hunt_count[cur_src];
  end

  assign tail_push = advance && !body_skip && body_end;

  // Report the worst late fault of the body
  always_comb begin
    tail_cause = late_cause;
    if (port_cut) tail_cause = CAUSE_ABORTED;
    else if (!body_fill && body_has_last && late_cause == CAUSE_NONE) begin
      if (!sel_keep_ok || sel_last != body_end) tail_cause = CAUSE_FRAMING;
    end
  end

  // Saturating count of hunted words
  function automatic logic [HUNT_W-1:0] add_hunt(input logic [HUNT_W-1:0] value,
                                                 input logic [HUNT_W-1:0] words);
    logic [HUNT_W:0] sum;
    sum = {1'b0, value} + {1'b0, words};
    return sum[HUNT_W] ? '1 : sum[HUNT_W-1:0];
  endfunction

  // Decide the hunt step of the source in the header window
  always_comb begin
    hunt_check = 1'b0;
    hunt_mark  = 1'b0;
    hunt_step  = 1'b0;
    hunt_two   = 1'b0;
    case (state)
      S_HDR0: begin
        hunt_mark = header_take && first_last;
        hunt_step = header_take && first_last;
      end
      S_HDR1: begin
        hunt_check = header_take;
        hunt_step  = header_take;
        hunt_two   = sel_has_last;
      end
      S_BODY:  ;
      default: hunt_step = !(cur_src == SRC_PORT && abort) && header_take && discard_hunt;
    endcase
  end

  // Add to both counts ahead of the source select
  always_comb begin
    for (int source = 0; source < 2; source++) begin
      hunt_count[source] = hunt_cleared[source] ? '0 : hunt_words[source];
      hunt_plus_one[source] = add_hunt(hunt_count[source], HUNT_W'(1));
      hunt_plus_two[source] = add_hunt(hunt_count[source], HUNT_W'(2));
    end
  end

  // Count hunted words. A passed header clears the count through a flag,
  // which leaves only the flag and the pending bit behind the header check.
  // An abort drops the port's run in any state, also one whose discard has
  // reached TLAST, so that no ERROR HEADER follows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < 2; source++) begin
        hunt_pending[source] <= 1'b0;
        hunt_cleared[source] <= 1'b1;
        hunt_words[source]   <= '0;
      end
    end else begin
      for (int source = 0; source < 2; source++) begin
        if (cpn_src_e'(source) == SRC_PORT && abort) begin
          hunt_pending[source] <= 1'b0;
          hunt_cleared[source] <= 1'b1;
        end else if (sel_src == cpn_src_e'(source)) begin
          if (hunt_step) begin
            hunt_words[source]   <= hunt_two ? hunt_plus_two[source] : hunt_plus_one[source];
            hunt_cleared[source] <= 1'b0;
          end
          if (hunt_check) begin
            hunt_pending[source] <= !header_ok;
            hunt_cleared[source] <= header_ok;
          end else if (hunt_mark) begin
            hunt_pending[source] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the last word taken in the header window with its CRC-8 share
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word0 <= '0;
      word0_crc <= '0;
    end else if (header_take && (state == S_HDR0 || state == S_HDR1)) begin
      word0 <= (state == S_HDR0) ? first_data : sel_data;
      word0_crc <= (sel_src == SRC_MAILBOX) ? mailbox_crc_high : port_crc_high;
    end
  end

  // Ingress state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_HDR0;
      cur_src <= SRC_PORT;
      last_grant <= SRC_MAILBOX;
      discard_hunt <= 1'b0;
      body_rs <= 1'b0;
      body_skip <= 1'b0;
      body_fill <= 1'b0;
      body_has_last <= 1'b0;
      late_cause <= CAUSE_NONE;
      body_left <= '0;
      cw_left <= '0;
      par_left <= '0;
      body_t <= 5'd1;
      body_dw <= '0;
      body_pw <= '0;
    end else begin
      case (state)
        // First header word
        S_HDR0: begin
          if (header_take) begin
            cur_src <= grant;
            last_grant <= grant;
            if (!first_last) state <= S_HDR1;
          end
        end

        // Second header word
        S_HDR1: begin
          if (cur_src == SRC_PORT && abort) begin
            state <= S_HDR0;
          end else if (header_take) begin
            // Load the body framing on every header, passed or not, because
            // only S_BODY reads it. This keeps the header check off its enables.
            body_rs <= hdr.rs;
            body_t <= hdr_t;
            body_dw <= hdr_dw;
            body_pw <= hdr_pw;
            body_left <= BODY_W'(hdr.length) + BODY_W'(1);
            cw_left <= '0;
            par_left <= '0;
            body_has_last <= sel_has_last;
            body_skip <= early_cause != CAUSE_NONE && !sel_has_last;
            body_fill <= early_cause == CAUSE_NONE && sel_has_last && sel_last;
            late_cause <= (early_cause == CAUSE_NONE && sel_has_last && sel_last) ?
                CAUSE_FRAMING : CAUSE_NONE;
            discard_hunt <= !header_ok;

            // Skip the body by its length or to the last marker, or hunt word by word
            if (sel_has_last && (!header_ok || early_cause != CAUSE_NONE)) begin
              state <= sel_last ? S_HDR0 : S_DISCARD;
            end else if (header_ok) begin
              state <= S_BODY;
            end
          end
        end

        // Body words
        S_BODY: begin
          if (port_cut && body_skip) begin
            state <= S_HDR0;
          end else begin
            if (port_cut) begin
              body_fill  <= 1'b1;
              late_cause <= CAUSE_ABORTED;
            end
            if (advance) begin
              if (cw_start) begin
                cw_left   <= cw_words - 6'd1;
                par_left  <= body_pw;
                body_left <= body_left - BODY_W'(1);
              end else if (!body_rs || cw_left != '0) begin
                cw_left   <= body_rs ? cw_left - 6'd1 : cw_left;
                body_left <= body_left - BODY_W'(1);
              end else begin
                par_left <= par_left - 4'd1;
              end
              if (!body_skip && !fill_now) begin
                late_cause <= tail_cause;
                if (body_has_last && sel_last && !body_end) body_fill <= 1'b1;
              end
              if (body_end) begin
                body_fill <= 1'b0;
                discard_hunt <= 1'b0;
                if (body_has_last && !fill_now && !body_skip && !sel_last) state <= S_DISCARD;
                else state <= S_HDR0;
              end
            end
          end
        end

        // Words up to the last marker
        default: begin
          if (cur_src == SRC_PORT && abort) begin
            state <= S_HDR0;
          end else if (header_take) begin
            if (sel_last) begin
              state <= S_HDR0;
              discard_hunt <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // Count codewords inside the decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_inflight <= '0;
      cw_tag <= '0;
    end else begin
      cw_inflight <= cw_inflight + CW_COUNT_W'(dec_in_valid && dec_in_ready && dec_in_first) -
          CW_COUNT_W'(dec_out_valid && dec_out_last);
      if (dec_in_valid && dec_in_ready && dec_in_first) cw_tag <= cw_tag + TAG_W'(1);
    end
  end

  // Reed-Solomon decoder
  cpn_rs_dec #(
      .CFG  (CFG),
      .TAG_W(TAG_W)
  ) u_rs_dec (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_in_valid),
      .in_ready(dec_in_ready),
      .in_data(feed_data),
      .in_first(dec_in_first),
      .in_last(dec_in_last),
      .in_t(body_t),
      .in_data_words(cw_words),
      .in_tag(cw_tag),
      .out_valid(dec_out_valid),
      .out_data(dec_out_data),
      .out_first(dec_out_first),
      .out_last(dec_out_last),
      .out_tag(dec_out_tag),
      .out_uncorrectable(dec_out_uncorrectable),
      .out_corrected(dec_out_corrected),
      .busy(dec_busy)
  );

  // Merge decoded and bypassed words in packet order
  assign body_push = bypass_push || dec_out_valid;
  assign body_data = dec_out_valid ? dec_out_data : feed_data;
  assign body_uncorrectable = dec_out_valid && dec_out_last && dec_out_uncorrectable;

  // CRC check, verdict and events
  cpn_verdict #(
      .INFO_DEPTH(INFO_DEPTH),
      .BODY_DEPTH(BODY_DEPTH),
      .EVT_DEPTH (EVT_DEPTH)
  ) u_verdict (
      .clk(clk),
      .rst_n(rst_n),
      .info_push(info_push),
      .info_entry(info_entry),
      .info_ready(info_ready),
      .tail_push(tail_push),
      .tail_cause(tail_cause),
      .body_push(body_push),
      .body_data(body_data),
      .body_uncorrectable(body_uncorrectable),
      .admit_valid(admit_valid),
      .admit_words(admit_words),
      .avail_words(avail_words),
      .buf_write_valid(buf_write_valid),
      .buf_write_data(buf_write_data),
      .buf_commit(buf_commit),
      .buf_rollback(buf_rollback),
      .buf_commit_desc(buf_commit_desc),
      .buf_freed_words(buf_freed_words),
      .buf_free_descs(buf_free_descs),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .header_fault(header_fault),
      .refused(refused),
      .port_abort(abort),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .err_pulse(err_pulse),
      .uncorrectable(uncorrectable)
  );

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^{dec_out_first, dec_out_tag, dec_out_corrected, hdr};
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) !(bypass_push && dec_out_valid))
  else $error("cpn_framer: bypassed word met a decoded word");
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid |-> cw_inflight != '0)
  else $error("cpn_framer: decoder output without a codeword in flight");
  assert property (@(posedge clk) disable iff (!rst_n) bypass_push |-> cw_inflight == '0)
  else $error("cpn_framer: bypassed word overtook a codeword");
  assert property (@(posedge clk) disable iff (!rst_n) mbx_valid && !mbx_ready |=> mbx_valid)
  else $error("cpn_framer: mailbox valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_in_valid && !dec_in_ready |=> dec_in_valid)
  else $error("cpn_framer: decoder input dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) dec_in_valid && !dec_in_ready |=> $stable(
      feed_data
  ))
  else $error("cpn_framer: decoder input changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_BODY && body_rs && !body_skip |-> advance == (dec_in_valid && dec_in_ready))
  else $error("cpn_framer: body position and decoder input out of step");
  assert property (@(posedge clk) disable iff (!rst_n) state != S_BODY |-> header_take == take)
  else $error("cpn_framer: header take differs from the take");
  assert property (@(posedge clk) disable iff (!rst_n) port_ready && mbx_ready |-> abort)
  else $error("cpn_framer: both sources taken in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !hunt_pending[SRC_PORT])
  else $error("cpn_framer: failed port header still pending after an abort");

endmodule
