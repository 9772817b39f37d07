// MBIST sequencer

module cpn_mbist
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    localparam int unsigned M = CFG.num_macros,
    localparam int unsigned E = cpn_num_engines(CFG)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pkt_valid,
    output logic                             pkt_ready,
    input  cpn_pkt_beat_t                    pkt,
    input  logic                             repair_ready,
    input  cpn_dest_e                        result_route,
    input  logic           [      SEQ_W-1:0] expected_port,
    input  logic           [      SEQ_W-1:0] expected_mailbox,
    output cpn_bist_op_t                     bist_op         [M],
    output logic                             bist_sel        [M],
    output logic                             bist_raw        [M],
    output logic                             bist_clear      [M],
    input  cpn_bist_fail_t                   bist_fail       [M],
    input  logic                             bist_sticky     [M],
    output logic                             rb_valid,
    input  logic                             rb_ready,
    output cpn_rb_req_t                      rb_req,
    input  logic                             rb_rsp_valid,
    // A write is complete once granted, so responses are only checked
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_rb_rsp_t                      rb_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             res_valid,
    input  logic                             res_ready,
    output cpn_resp_beat_t                   res,
    output logic                             ack_valid,
    input  logic                             ack_ready,
    output cpn_ack_evt_t                     ack,
    output logic                             unrepairable,
    output logic           [MAX_ENGINES-1:0] busy
);

  localparam int unsigned LOCAL = MACROS_PER_ENGINE;
  localparam int unsigned RESULT_WORDS = 4;
  localparam int unsigned ENGINE_INDEX_W = (E > 1) ? $clog2(E) : 1;

  typedef enum logic [0:0] {
    P_HEAD,
    P_BODY
  } parse_state_e;

  // Packet parse
  parse_state_e                           parse_state;
  cpn_mbist_head_t                        head;
  // The reserved bits of the command are ignored
  // verilator lint_off UNUSEDSIGNAL
  cpn_mbist_head_t                        command;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   length_ok;
  logic                                   head_length_ok;
  cpn_pkt_desc_t                          desc;
  cpn_pkt_desc_t                          end_desc;
  logic              [         LEN_W-1:0] word_index;
  logic              [         LOCAL-1:0] macro_mask;
  logic              [             E-1:0] head_engines;
  logic              [             E-1:0] engines_busy;
  logic                                   all_idle;
  logic                                   head_can_go;
  logic                                   beat_taken;
  logic                                   repair_ready_q;

  // Program store
  cpn_march_elem_t                        march             [MARCH_ELEMS];
  logic              [    ELEM_INDEX_W:0] march_length;
  logic                                   march_write;

  // Engine start
  logic              [             E-1:0] start;
  cpn_mbist_cmd_t                         start_cmd;
  logic                                   ack_pending;

  // Engines and analyzers
  logic                                   engine_busy       [          E];
  cpn_bist_op_t                           engine_op         [          E] [LOCAL];
  logic                                   engine_sel        [          E] [LOCAL];
  logic                                   engine_raw        [          E] [LOCAL];
  logic                                   engine_clear      [          E] [LOCAL];
  cpn_bist_fail_t                         engine_fail       [          E] [LOCAL];
  logic                                   engine_sticky     [          E] [LOCAL];
  logic                                   bira_start        [          E];
  logic              [       MACRO_W-1:0] bira_macro        [          E];
  logic                                   bira_apply        [          E];
  cpn_bist_fail_t                         bira_fail         [          E];
  logic                                   bira_finish       [          E];
  logic                                   bira_busy         [          E];
  logic                                   bira_result_valid [          E];
  logic                                   bira_result_ready [          E];
  cpn_bira_result_t                       bira_result       [          E];
  logic                                   bira_rb_valid     [          E];
  logic                                   bira_rb_ready     [          E];
  cpn_rb_req_t                            bira_rb_req       [          E];
  logic                                   bira_unrepairable [          E];
  logic                                   report_valid      [          E];
  logic                                   report_ready      [          E];
  cpn_mbist_report_t                      report            [          E];

  // Result packets
  logic                                   builder_full;
  cpn_mbist_report_t                      builder_report;
  cpn_dest_e                              builder_dest;
  logic              [               1:0] builder_word;
  logic              [ENGINE_INDEX_W-1:0] report_pointer;
  logic                                   report_pick_valid;
  logic              [ENGINE_INDEX_W-1:0] report_pick;

  // Repair-bus writes
  logic                                   rb_held;
  logic              [ENGINE_INDEX_W-1:0] rb_owner;
  logic              [ENGINE_INDEX_W-1:0] rb_pointer;
  logic                                   rb_pick_valid;
  logic              [ENGINE_INDEX_W-1:0] rb_pick;
  int                                     report_index;
  int                                     rb_index;

  // Decide whether the head word may enter
  assign head = cpn_mbist_head_t'(pkt.data);
  assign head_length_ok = cpn_mbist_length_ok(pkt);
  assign end_desc = (parse_state == P_HEAD) ? pkt.desc : desc;

  always_comb begin
    all_idle = 1'b1;
    for (int e = 0; e < E; e++) begin
      engines_busy[e] = engine_busy[e] || bira_busy[e] || start[e];
      head_engines[e] = head.engine_mask[e];
      if (engines_busy[e]) all_idle = 1'b0;
    end
  end

  // The head waits on repair_ready a cycle late, which keeps the port off the
  // path into pkt_ready and the command flops. It rises once after rst_n, so
  // the only change is a head taken one cycle after the rise.
  assign head_can_go = repair_ready_q && !ack_pending &&
      (head.load ? all_idle : (head_engines & engines_busy) == '0);
  assign pkt_ready = (parse_state == P_HEAD) ? head_can_go : 1'b1;
  assign beat_taken = pkt_valid && pkt_ready;
  assign march_write = beat_taken && parse_state == P_BODY && length_ok && command.load &&
      word_index >= LEN_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state <= P_HEAD;
      command <= '0;
      length_ok <= 1'b0;
      desc <= '0;
      word_index <= '0;
      macro_mask <= '0;
      march_length <= '0;
      start <= '0;
      start_cmd <= '0;
      repair_ready_q <= 1'b0;
      ack_pending <= 1'b0;
      ack <= '0;
      for (int j = 0; j < MARCH_ELEMS; j++) march[j] <= '0;
    end else begin
      start <= '0;
      repair_ready_q <= repair_ready;
      if (ack_valid && ack_ready) ack_pending <= 1'b0;

      if (beat_taken) begin
        word_index <= word_index + 1'b1;
        if (parse_state == P_HEAD) begin
          command <= head;
          length_ok <= head_length_ok;
          desc <= pkt.desc;
          word_index <= LEN_W'(1);
        end
        if (parse_state == P_BODY && word_index == LEN_W'(1)) macro_mask <= pkt.data;
        if (march_write) begin
          march[ELEM_INDEX_W'(word_index-LEN_W'(2))] <= cpn_march_elem_t'(pkt.data);
        end
        parse_state <= pkt.eop ? P_HEAD : P_BODY;

        // Start the run, or refuse a packet of the wrong length
        // A good packet always ends in the body, since it has at least two words
        if (pkt.eop) begin
          ack <= '0;
          ack.desc <= end_desc;
          if (parse_state == P_BODY && length_ok) begin
            if (command.load) begin
              march_length <= (ELEM_INDEX_W + 1)'(command.elements_minus1) + 1'b1;
            end
            for (int e = 0; e < E; e++) start[e] <= command.engine_mask[e];
            start_cmd.serial <= command.serial;
            start_cmd.repaired <= command.repaired;
            start_cmd.apply <= command.apply;
            start_cmd.macro_mask <= (word_index == LEN_W'(1)) ? pkt.data : macro_mask;
            ack_pending <= desc.ack_req;
          end else begin
            ack.error <= 1'b1;
            ack.cause <= CAUSE_REFUSED;
            ack.count_written <= (end_desc.src == SRC_MAILBOX) ? expected_mailbox : expected_port;
            ack_pending <= 1'b1;
          end
        end
      end
    end
  end

  assign ack_valid = ack_pending;

  // Engines with their analyzers
  for (genvar e = 0; e < E; e++) begin : g_engine
    for (genvar k = 0; k < LOCAL; k++) begin : g_macro
      if (e * LOCAL + k < M) begin : g_present
        assign bist_op[e*LOCAL+k] = engine_op[e][k];
        assign bist_sel[e*LOCAL+k] = engine_sel[e][k];
        assign bist_raw[e*LOCAL+k] = engine_raw[e][k];
        assign bist_clear[e*LOCAL+k] = engine_clear[e][k];
        assign engine_fail[e][k] = bist_fail[e*LOCAL+k];
        assign engine_sticky[e][k] = bist_sticky[e*LOCAL+k];
      end else begin : g_absent
        assign engine_fail[e][k]   = '0;
        assign engine_sticky[e][k] = 1'b0;
      end
    end

    cpn_mbist_engine #(
        .CFG(CFG),
        .ENGINE(e)
    ) u_engine (
        .clk(clk),
        .rst_n(rst_n),
        .start(start[e]),
        .cmd(start_cmd),
        .march(march),
        .march_length(march_length),
        .busy(engine_busy[e]),
        .bist_op(engine_op[e]),
        .bist_sel(engine_sel[e]),
        .bist_raw(engine_raw[e]),
        .bist_clear(engine_clear[e]),
        .bist_fail(engine_fail[e]),
        .bist_sticky(engine_sticky[e]),
        .bira_start(bira_start[e]),
        .bira_macro(bira_macro[e]),
        .bira_apply(bira_apply[e]),
        .bira_fail(bira_fail[e]),
        .bira_finish(bira_finish[e]),
        .bira_busy(bira_busy[e]),
        .bira_result_valid(bira_result_valid[e]),
        .bira_result_ready(bira_result_ready[e]),
        .bira_result(bira_result[e]),
        .report_valid(report_valid[e]),
        .report_ready(report_ready[e]),
        .report(report[e])
    );

    cpn_bira #(
        .CFG(CFG)
    ) u_bira (
        .clk(clk),
        .rst_n(rst_n),
        .start(bira_start[e]),
        .start_macro(bira_macro[e]),
        .start_apply(bira_apply[e]),
        .fail(bira_fail[e]),
        .finish(bira_finish[e]),
        .busy(bira_busy[e]),
        .result_valid(bira_result_valid[e]),
        .result_ready(bira_result_ready[e]),
        .result(bira_result[e]),
        .rb_valid(bira_rb_valid[e]),
        .rb_ready(bira_rb_ready[e]),
        .rb_req(bira_rb_req[e]),
        .unrepairable(bira_unrepairable[e])
    );
  end

  always_comb begin
    busy = '0;
    for (int e = 0; e < E; e++) busy[e] = engine_busy[e] || bira_busy[e];
  end

  // Pick the next engine report and repair write round robin
  always_comb begin
    report_pick_valid = 1'b0;
    report_pick = '0;
    rb_pick_valid = 1'b0;
    rb_pick = '0;
    for (int offset = E - 1; offset >= 0; offset--) begin
      report_index = int'(report_pointer) + offset;
      if (report_index >= E) report_index = report_index - E;
      rb_index = int'(rb_pointer) + offset;
      if (rb_index >= E) rb_index = rb_index - E;
      for (int e = 0; e < E; e++) begin
        if (e == report_index && report_valid[e]) begin
          report_pick_valid = 1'b1;
          report_pick = ENGINE_INDEX_W'(e);
        end
        if (e == rb_index && bira_rb_valid[e]) begin
          rb_pick_valid = 1'b1;
          rb_pick = ENGINE_INDEX_W'(e);
        end
      end
    end
  end

  // Build MBIST_RESULT packets of four words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builder_full   <= 1'b0;
      builder_dest   <= DEST_PORT;
      builder_report <= '0;
      builder_word   <= '0;
      report_pointer <= '0;
    end else begin
      if (!builder_full && report_pick_valid) begin
        builder_full <= 1'b1;
        builder_dest <= result_route;
        for (int e = 0; e < E; e++) begin
          if (int'(report_pick) == e) builder_report <= report[e];
        end
        builder_word   <= '0;
        report_pointer <= (int'(report_pick) == E - 1) ? '0 : report_pick + 1'b1;
      end
      if (res_valid && res_ready) begin
        builder_word <= builder_word + 1'b1;
        if (builder_word == 2'(RESULT_WORDS - 1)) builder_full <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < E; e++) begin
      report_ready[e] = !builder_full && report_pick_valid && int'(report_pick) == e;
    end
  end

  assign res_valid = builder_full;
  always_comb begin
    res = '0;
    res.desc.ptype = PKT_MBIST_RESULT;
    res.desc.dest = builder_dest;
    res.desc.length = LEN_W'(RESULT_WORDS);
    res.sop = builder_word == 2'd0;
    res.eop = builder_word == 2'(RESULT_WORDS - 1);
    case (builder_word)
      2'd0: begin
        res.data[3:0] = builder_report.engine;
        res.data[4] = builder_report.serial;
        res.data[5] = builder_report.repaired;
        res.data[6] = builder_report.apply;
        res.data[7] = builder_report.last;
        res.data[16:8] = builder_report.macro;
        res.data[17] = builder_report.analyzed;
        res.data[18] = builder_report.repairable;
        res.data[19] = builder_report.applied;
        res.data[20] = builder_report.overflow;
      end
      2'd1: res.data = builder_report.fail;
      2'd2: res.data = builder_report.word[31:0];
      default: res.data = builder_report.word[63:32];
    endcase
  end

  // Hold one analyzer write on the bus until granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_held <= 1'b0;
      rb_owner <= '0;
      rb_pointer <= '0;
      unrepairable <= 1'b0;
    end else begin
      if (!rb_held && rb_pick_valid) begin
        rb_held <= 1'b1;
        rb_owner <= rb_pick;
        rb_pointer <= (int'(rb_pick) == E - 1) ? '0 : rb_pick + 1'b1;
      end
      if (rb_valid && rb_ready) rb_held <= 1'b0;
      unrepairable <= 1'b0;
      for (int e = 0; e < E; e++) begin
        if (bira_unrepairable[e]) unrepairable <= 1'b1;
      end
    end
  end

  assign rb_valid = rb_held;
  always_comb begin
    rb_req = '0;
    for (int e = 0; e < E; e++) begin
      if (int'(rb_owner) == e) rb_req = bira_rb_req[e];
    end
  end
  always_comb begin
    for (int e = 0; e < E; e++) bira_rb_ready[e] = rb_held && rb_ready && int'(rb_owner) == e;
  end

  // Handshakes and the march store
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=>
      pkt_valid && $stable(
      pkt
  ))
  else $error("cpn_mbist: packet beat dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=>
      ack_valid && $stable(
      ack
  ))
  else $error("cpn_mbist: ACK dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready |=>
      res_valid && $stable(
      res
  ))
  else $error("cpn_mbist: result beat dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=>
      rb_valid && $stable(
      rb_req
  ))
  else $error("cpn_mbist: repair write dropped before it was granted");
  assert property (@(posedge clk) disable iff (!rst_n) march_write |-> all_idle)
  else $error("cpn_mbist: march written while an engine runs");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_taken && parse_state == P_HEAD |-> repair_ready)
  else $error("cpn_mbist: packet taken before the boot load ended");
  assert property (@(posedge clk) disable iff (!rst_n) repair_ready_q |-> repair_ready)
  else $error("cpn_mbist: repair_ready fell without a reset");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> rb_req.src == RB_SRC_BIRA)
  else $error("cpn_mbist: repair write from the wrong source");
  assert property (@(posedge clk) disable iff (!rst_n) rb_rsp_valid && rb_rsp.src == RB_SRC_BIRA |->
      rb_rsp.op == RB_WRITE)
  else $error("cpn_mbist: unexpected repair-bus response to the analyzer");

endmodule
