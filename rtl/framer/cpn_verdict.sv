// Ingress CRC check and verdict

module cpn_verdict
  import cpn_pkg::*;
#(
    parameter int unsigned INFO_DEPTH = 4,
    parameter int unsigned BODY_DEPTH = 16,
    parameter int unsigned EVT_DEPTH = 8,
    parameter int unsigned BUF_WORDS = 2048,
    parameter int unsigned BUF_COUNT_W = 12,
    parameter int unsigned DESC_COUNT_W = 5
) (
    input  logic                             clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Packets from the header stage, in order
    input  logic                             info_push,
    input  cpn_frm_info_t                    info_entry,
    output logic                             info_ready,
    input  logic                             tail_push,
    input  cpn_cause_e                       tail_cause,
    // Decoded body words, in packet order
    input  logic                             body_push,
    input  logic          [      WORD_W-1:0] body_data,
    input  logic                             body_uncorrectable,
    // Buffer space for words admitted to the decoder or its bypass
    input  logic                             admit_valid,
    input  logic          [             6:0] admit_words,
    output logic          [   BUF_COUNT_W:0] avail_words,
    // Packet buffer
    output logic                             buf_write_valid,
    output logic          [      WORD_W-1:0] buf_write_data,
    output logic                             buf_commit,
    output logic                             buf_rollback,
    output cpn_pkt_desc_t                    buf_commit_desc,
    input  logic          [ BUF_COUNT_W-1:0] buf_freed_words,
    input  logic          [DESC_COUNT_W-1:0] buf_free_descs,
    // ERROR events
    output logic                             evt_valid,
    input  logic                             evt_ready,
    output cpn_ack_evt_t                     evt,
    // Status
    input  logic                             header_fault,
    input  logic                             refused,
    input  logic                             port_abort,
    output logic          [       SEQ_W-1:0] expected_port,
    output logic          [       SEQ_W-1:0] expected_mailbox,
    output logic          [            15:0] err_pulse,
    output logic                             uncorrectable
);

  localparam int unsigned INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam int unsigned BODY_COUNT_W = $clog2(BODY_DEPTH + 1);
  localparam int unsigned EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned RESERVE_W = EVT_COUNT_W + 1;
  localparam int unsigned BODY_W = LEN_W + 1;
  // The body queue never holds more than BODY_BOUND words. One entry stays
  // spare, because the FIFO refuses a word in a cycle in which it is full,
  // even when the verdict takes one.
  localparam int unsigned BODY_BOUND = BODY_DEPTH - 1;
  localparam int unsigned ROOM_W = BODY_COUNT_W + 2;

  typedef enum logic [1:0] {
    V_HEAD,
    V_HDR1,
    V_BODY
  } state_e;

  typedef struct packed {
    logic              uncorrectable;
    logic [WORD_W-1:0] data;
  } body_word_t;

  state_e                           state;
  logic                             hunt_sent;
  logic          [      BODY_W-1:0] words_left;
  logic                             any_uncorrectable;
  logic          [       SEQ_W-1:0] expected_seq      [2];
  logic          [   RESERVE_W-1:0] evt_reserved;
  logic          [   BUF_COUNT_W:0] credit_words;
  logic                             abort_pending;
  cpn_ack_evt_t                     abort_evt;
  logic          [BODY_COUNT_W-1:0] owed_cycles;

  // FIFO ports
  logic                             info_fifo_ready;
  logic                             info_valid;
  logic                             info_pop;
  cpn_frm_info_t                    head;
  logic          [INFO_COUNT_W-1:0] info_count;
  logic                             tail_fifo_ready;
  logic                             tail_valid;
  logic                             tail_pop;
  cpn_cause_e                       tail_head;
  logic          [INFO_COUNT_W-1:0] tail_count;
  logic                             body_fifo_ready;
  logic                             body_valid;
  logic                             body_pop;
  body_word_t                       body_head;
  logic          [BODY_COUNT_W-1:0] body_count;
  logic                             evt_push;
  cpn_ack_evt_t                     evt_entry;
  logic                             evt_fifo_ready;
  logic          [ EVT_COUNT_W-1:0] evt_count;

  // CRC engine
  logic                             crc_init;
  logic                             crc_valid;
  logic          [      WORD_W-1:0] crc_data;
  logic          [      WORD_W-1:0] header_word;
  logic          [      WORD_W-1:0] crc_value;

  // Verdict of the head packet
  logic                             verdict;
  logic                             verdict_has_body;
  cpn_cause_e                       cause;
  logic                             seq_ok;
  logic                             head_src;
  logic          [   RESERVE_W-1:0] head_reserve;
  logic          [   RESERVE_W-1:0] push_reserve;
  logic                             hunt_evt;
  logic                             drop_evt;
  logic                             abort_evt_send;

  // Body queue bound
  logic                             header_cycle;
  logic                             idle_cycle;
  logic          [             1:0] admit_cycles;
  logic                             body_room;

  // Packet queue
  cpn_fifo #(
      .T(cpn_frm_info_t),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(info_push),
      .in_ready(info_fifo_ready),
      .in_data(info_entry),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data(head),
      .count(info_count)
  );

  // Late causes, one per packet with a body
  cpn_fifo #(
      .T(cpn_cause_e),
      .DEPTH(INFO_DEPTH)
  ) u_tail_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(tail_push),
      .in_ready(tail_fifo_ready),
      .in_data(tail_cause),
      .out_valid(tail_valid),
      .out_ready(tail_pop),
      .out_data(tail_head),
      .count(tail_count)
  );

  // Decoded words; the decoder cannot be stalled, so a header is admitted
  // only while the queue has room for what its header cycles can leave behind
  cpn_fifo #(
      .T(body_word_t),
      .DEPTH(BODY_DEPTH),
      .REGISTERED_OUT(1'b1)
  ) u_body_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(body_push),
      .in_ready(body_fifo_ready),
      .in_data({body_uncorrectable, body_data}),
      .out_valid(body_valid),
      .out_ready(body_pop),
      .out_data(body_head),
      .count(body_count)
  );

  // Outgoing events
  cpn_fifo #(
      .T(cpn_ack_evt_t),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(evt_push),
      .in_ready(evt_fifo_ready),
      .in_data(evt_entry),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(evt_count)
  );

  // Admit a packet only when its events, its descriptor and its body words
  // have room. One event slot stays free for a deferred ABORTED report.
  assign push_reserve = info_entry.hunt ? RESERVE_W'(2) : RESERVE_W'(1);
  assign head_reserve = head.hunt ? RESERVE_W'(2) : RESERVE_W'(1);
  assign info_ready = info_fifo_ready &&
      (RESERVE_W'(evt_count) + evt_reserved + RESERVE_W'(3) <= RESERVE_W'(EVT_DEPTH)) &&
      (DESC_COUNT_W'(info_count) + DESC_COUNT_W'(1) < buf_free_descs) && body_room;

  // Bound the body queue. Words arrive at one a cycle at most, and the
  // verdict takes one a cycle outside its header cycles (a hunt event, the
  // head, and the second header word of a packet with a body), so the queue
  // grows only in those cycles or in an idle cycle, which finds it empty. An
  // admitted packet owes three header cycles with a hunt and two without, and
  // one dropped at the header gives back the one it does not use. Words queued
  // plus cycles owed then rise only at an admission, by what the packet owes,
  // and by one in an idle cycle, so a header is admitted only while that sum
  // stays within BODY_BOUND.
  assign header_cycle = (state == V_HEAD && info_valid) || state == V_HDR1;
  assign idle_cycle = !header_cycle && !(state == V_BODY && body_valid);
  assign admit_cycles = info_entry.hunt ? 2'd3 : 2'd2;
  assign body_room = ROOM_W'(body_count) + ROOM_W'(owed_cycles) + ROOM_W'(admit_cycles) +
      ROOM_W'(idle_cycle) <= ROOM_W'(BODY_BOUND);

  // CRC over the header and the payload
  cpn_crc32 u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .init (crc_init),
      .valid(crc_valid),
      .data (crc_data),
      .crc  (crc_value)
  );

  assign head_src = head.desc.src;
  assign seq_ok = head.desc.seq == expected_seq[head_src];

  // Feed the CRC the two header words, then the body
  assign header_word = (state == V_HDR1) ? head.header[31:0] : head.header[63:32];
  assign crc_data = (state == V_BODY) ? body_head.data : header_word;

  // Step through the head packet
  always_comb begin
    crc_init = 1'b0;
    crc_valid = 1'b0;
    body_pop = 1'b0;
    info_pop = 1'b0;
    tail_pop = 1'b0;
    verdict = 1'b0;
    verdict_has_body = 1'b0;
    hunt_evt = 1'b0;
    buf_write_valid = 1'b0;
    cause = CAUSE_NONE;
    case (state)
      V_HEAD: begin
        if (info_valid) begin
          if (head.hunt && !hunt_sent) begin
            hunt_evt = 1'b1;
          end else if (head.early_cause != CAUSE_NONE) begin
            verdict = 1'b1;
            info_pop = 1'b1;
            cause = head.early_cause;
          end else begin
            crc_init  = 1'b1;
            crc_valid = 1'b1;
          end
        end
      end
      V_HDR1: begin
        crc_valid = 1'b1;
      end
      default: begin
        if (body_valid) begin
          body_pop = 1'b1;
          if (words_left != BODY_W'(1)) begin
            crc_valid = 1'b1;
            buf_write_valid = 1'b1;
          end else begin
            verdict = 1'b1;
            verdict_has_body = 1'b1;
            info_pop = 1'b1;
            tail_pop = 1'b1;
            if (tail_head != CAUSE_NONE) cause = tail_head;
            else if (any_uncorrectable || body_head.uncorrectable) cause = CAUSE_RS;
            else if (crc_value != body_head.data) cause = CAUSE_CRC;
            else if (!seq_ok) cause = CAUSE_SEQ;
          end
        end
      end
    endcase
  end

  assign buf_write_data = body_head.data;

  // Pick the event of this cycle; a deferred ABORTED report waits for a free slot
  assign drop_evt = verdict && cause != CAUSE_NONE && cause != CAUSE_ABORTED;
  assign abort_evt_send = abort_pending && !port_abort && !hunt_evt && !drop_evt;
  assign evt_push = hunt_evt || drop_evt || abort_evt_send;

  always_comb begin
    evt_entry = '0;
    evt_entry.desc = head.desc;
    evt_entry.error = 1'b1;
    evt_entry.cause = cause;
    evt_entry.count_written = expected_seq[head_src];
    if (hunt_evt) begin
      evt_entry.desc.ptype = cpn_pkt_type_e'(4'h0);
      evt_entry.desc.ack_req = 1'b0;
      evt_entry.desc.length = '0;
      evt_entry.desc.seq = '0;
      evt_entry.cause = CAUSE_HEADER;
      evt_entry.count_skipped = head.hunt_count;
    end else if (!drop_evt) begin
      evt_entry = abort_evt;
      evt_entry.count_written = expected_seq[SRC_PORT];
    end
  end

  // Advance the packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= V_HEAD;
      hunt_sent <= 1'b0;
      words_left <= '0;
      any_uncorrectable <= 1'b0;
    end else begin
      case (state)
        V_HEAD: begin
          if (hunt_evt) hunt_sent <= 1'b1;
          else if (info_pop) hunt_sent <= 1'b0;
          else if (crc_init) state <= V_HDR1;
        end
        V_HDR1: begin
          state <= V_BODY;
          words_left <= BODY_W'(head.desc.length) + BODY_W'(1);
          any_uncorrectable <= 1'b0;
        end
        default: begin
          if (body_pop) begin
            words_left <= words_left - BODY_W'(1);
            any_uncorrectable <= any_uncorrectable || body_head.uncorrectable;
            if (verdict) begin
              state <= V_HEAD;
              hunt_sent <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // Apply the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq[0] <= '0;
      expected_seq[1] <= '0;
      buf_commit <= 1'b0;
      buf_rollback <= 1'b0;
      buf_commit_desc <= '0;
      uncorrectable <= 1'b0;
      abort_pending <= 1'b0;
      abort_evt <= '0;
    end else begin
      buf_commit   <= verdict && cause == CAUSE_NONE;
      buf_rollback <= verdict && verdict_has_body && cause != CAUSE_NONE;
      if (verdict) buf_commit_desc <= head.desc;
      uncorrectable <= verdict && (cause == CAUSE_RS || cause == CAUSE_CRC);
      if (verdict && cause == CAUSE_NONE) begin
        expected_seq[head_src] <= expected_seq[head_src] + SEQ_W'(1);
      end
      if (abort_evt_send) abort_pending <= 1'b0;
      if (verdict && cause == CAUSE_ABORTED && !abort_pending) begin
        abort_pending <= 1'b1;
        abort_evt <= '{
            desc: head.desc,
            error: 1'b1,
            cause: CAUSE_ABORTED,
            busy: 1'b0,
            count_written: '0,
            count_skipped: '0
        };
      end
    end
  end

  // Track header cycles owed by queued packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_cycles <= '0;
    else
      owed_cycles <= owed_cycles + (info_push ? BODY_COUNT_W'(admit_cycles) : '0) -
          BODY_COUNT_W'(header_cycle) - BODY_COUNT_W'(state == V_HEAD && info_pop);
  end

  // Track event slots promised to queued packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_reserved <= '0;
    else
      evt_reserved <= evt_reserved + (info_push ? push_reserve : '0) -
          (info_pop ? head_reserve : '0);
  end

  // Count buffer words neither stored nor promised to words in flight. A
  // word is promised when admitted to the decoder or its bypass and comes
  // back when the buffer frees it, or at once for the unstored CRC word. The
  // buffer reports freed words a cycle late, so the count errs low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_words <= (BUF_COUNT_W + 1)'(BUF_WORDS);
    else
      credit_words <= credit_words - (admit_valid ? (BUF_COUNT_W + 1)'(admit_words) : '0) +
          (BUF_COUNT_W + 1)'(verdict && verdict_has_body) + (BUF_COUNT_W + 1)'(buf_freed_words);
  end

  assign avail_words = credit_words;

  // Pulse one error line per cause for the register counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pulse <= '0;
    end else begin
      err_pulse <= '0;
      if (verdict && cause != CAUSE_NONE) err_pulse[cause] <= 1'b1;
      if (header_fault) err_pulse[CAUSE_HEADER] <= 1'b1;
      if (refused) err_pulse[CAUSE_REFUSED] <= 1'b1;
    end
  end

  assign expected_port = expected_seq[SRC_PORT];
  assign expected_mailbox = expected_seq[SRC_MAILBOX];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^{tail_count};
  // verilator lint_on UNUSEDSIGNAL

  assert property (@(posedge clk) disable iff (!rst_n) body_push |-> body_fifo_ready)
  else $error("cpn_verdict: decoded word lost, body queue full");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(body_count) + 32'(owed_cycles) <= BODY_BOUND)
  else $error("cpn_verdict: body words and owed header cycles exceed the bound");
  assert property (@(posedge clk) disable iff (!rst_n) !info_valid |-> owed_cycles == '0)
  else $error("cpn_verdict: header cycles owed with no packet queued");
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_ready)
  else $error("cpn_verdict: packet pushed without room");
  assert property (@(posedge clk) disable iff (!rst_n) tail_push |-> tail_fifo_ready)
  else $error("cpn_verdict: tail queue full");
  assert property (@(posedge clk) disable iff (!rst_n) evt_push |-> evt_fifo_ready)
  else $error("cpn_verdict: event queue full");
  // Events queued, promised to queued packets and deferred fit the queue. A
  // hunt event already sent still counts in its packet's reservation.
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(evt_count) + 32'(evt_reserved) + 32'(abort_pending) <= EVT_DEPTH + 32'(hunt_sent))
  else $error("cpn_verdict: more ERROR events promised than the queue holds");
  assert property (@(posedge clk) disable iff (!rst_n) verdict && verdict_has_body |-> tail_valid)
  else $error("cpn_verdict: body ended before its tail entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_words <= (BUF_COUNT_W + 1)'(BUF_WORDS))
  else $error("cpn_verdict: buffer space counted twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> credit_words >= (BUF_COUNT_W + 1)'(admit_words))
  else $error("cpn_verdict: more words in flight than buffer space");
  assert property (@(posedge clk) disable iff (!rst_n) state != V_HEAD |-> info_valid)
  else $error("cpn_verdict: packet state without a queued packet");
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid)
  else $error("cpn_verdict: event valid dropped");

endmodule
