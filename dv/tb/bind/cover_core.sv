// Cover points of the core: errors, responses, repair bus and resets

module cpn_cover_core
  import cpn_pkg::*;
#(
    parameter int unsigned MACROS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        15:0] err_pulse,
    input logic                merged_valid,
    input logic                merged_ready,
    input cpn_resp_beat_t      merged_beat,
    input logic                rb_rsp_valid,
    input cpn_rb_rsp_t         rb_rsp,
    input logic                rb_src_valid      [RB_SOURCES],
    input logic                rb_src_ready      [RB_SOURCES],
    input cpn_rb_req_t         rb_src_req        [RB_SOURCES],
    input logic                rx_valid,
    input logic                rx_ready,
    input logic                tx_valid,
    input logic                tx_last,
    input logic                framer_busy,
    input logic                pkt_uncorrectable,
    input logic                loader_uncorrectable,
    input logic                mbist_unrepairable,
    input logic                soft_no_spare,
    input logic                scrub_restored,
    input logic                scrub_busy,
    input logic                repair_ready,
    input logic [         1:0] boot_status,
    input logic                image_applied,
    input logic                otp_req_valid,
    input logic                net_partial,
    input logic                repair_pkt_valid,
    input logic                mbist_pkt_valid,
    input logic                mbist_pkt_ready,
    input logic [MAX_ENGINES-1:0] mbist_busy,
    input logic [        11:0] buf_free_words
);

  // Track what stood before each edge, because an asynchronous reset has
  // already cleared the design's own state by the edge that sees it
  logic rst_q;
  logic framer_busy_q;
  logic egress_open_q;
  logic net_partial_q;
  logic loading_q;
  logic scrub_busy_q;
  logic load_started;
  logic rs_drop_recent;
  logic [8:0] rs_drop_age;
  logic [9:0] load_run;
  logic applied_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    framer_busy_q <= rst_n && framer_busy;
    egress_open_q <= rst_n && (tx_valid || egress_open_q && !(tx_valid && tx_last));
    net_partial_q <= rst_n && net_partial;
    loading_q <= rst_n && load_started && !repair_ready;
    scrub_busy_q <= rst_n && scrub_busy;
    applied_q <= rst_n && image_applied;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_started <= 1'b0;
      rs_drop_age <= '0;
      load_run <= '0;
    end else begin
      if (otp_req_valid) load_started <= 1'b1;
      if (err_pulse[CAUSE_RS]) rs_drop_age <= 9'd1;
      else if (rs_drop_age != '0 && rs_drop_age != '1) rs_drop_age <= rs_drop_age + 9'd1;
      if (rb_src_valid[RB_SRC_LOADER] && rb_src_ready[RB_SRC_LOADER] &&
          rb_src_req[RB_SRC_LOADER].op == RB_LOAD)
        load_run <= load_run + 10'd1;
      else if (!repair_ready) load_run <= '0;
    end
  end

  assign rs_drop_recent = rs_drop_age != '0 && rs_drop_age < 9'd400;

  // Error causes
  cp_err_header: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_HEADER]);
  cp_err_length: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_LENGTH]);
  cp_err_type: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_TYPE]);
  cp_err_seq: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_SEQ]);
  cp_err_crc: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_CRC]);
  cp_err_rs: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_RS]);
  cp_err_rs_off: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_RS_OFF]);
  cp_err_framing: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_FRAMING]);
  cp_err_refused: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_REFUSED]);
  cp_err_aborted: cover property (@(posedge clk) disable iff (!rst_n) err_pulse[CAUSE_ABORTED]);

  // Response types, counted at the first word of each response
  logic response_start;
  assign response_start = merged_valid && merged_ready && merged_beat.sop;

  cp_resp_ack: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.ptype == PKT_ACK);
  cp_resp_error: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.ptype == PKT_ERROR);
  cp_resp_status: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.ptype == PKT_STATUS);
  cp_resp_fail_log: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.ptype == PKT_FAIL_LOG);
  cp_resp_mbist_result: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.ptype == PKT_MBIST_RESULT);
  cp_resp_to_mailbox: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.dest == DEST_MAILBOX);
  cp_resp_error_to_mailbox: cover property (@(posedge clk) disable iff (!rst_n)
      response_start && merged_beat.desc.dest == DEST_MAILBOX &&
      merged_beat.desc.ptype == PKT_ERROR);

  // Interrupt events
  cp_irq_uncorrectable_packet: cover property (@(posedge clk) disable iff (!rst_n)
      pkt_uncorrectable);
  cp_irq_uncorrectable_image: cover property (@(posedge clk) disable iff (!rst_n)
      loader_uncorrectable);
  cp_irq_unrepairable_bira: cover property (@(posedge clk) disable iff (!rst_n)
      mbist_unrepairable);
  cp_irq_unrepairable_soft: cover property (@(posedge clk) disable iff (!rst_n) soft_no_spare);
  cp_irq_scrub_mismatch: cover property (@(posedge clk) disable iff (!rst_n) scrub_restored);

  // Repair-bus operations and their answers
  function automatic logic answer(input cpn_rb_op_e op, input cpn_rb_status_e status);
    return rb_rsp_valid && rb_rsp.op == op && rb_rsp.status == status;
  endfunction

  // A disabled column field whose index is all ones marks a bad spare
  function automatic logic has_bad_spare(input cpn_repair_word_t word);
    logic found;
    found = 1'b0;
    for (int j = 0; j < MAX_SPARE_COLS; j++)
    if (!word.col[j].en && word.col[j].io == IO_BAD_SPARE) found = 1'b1;
    return found;
  endfunction

  cp_rb_load_ok: cover property (@(posedge clk) disable iff (!rst_n) answer(RB_LOAD, RB_OK));
  cp_rb_restore_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_RESTORE, RB_OK) && !rb_rsp.modified);
  cp_rb_restore_modified: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_RESTORE, RB_OK) && rb_rsp.modified);
  cp_rb_restore_already: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_RESTORE, RB_ALREADY));
  cp_rb_write_packet_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_WRITE, RB_OK) && rb_rsp.src == RB_SRC_PACKET);
  cp_rb_write_bira_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_WRITE, RB_OK) && rb_rsp.src == RB_SRC_BIRA);
  cp_rb_add_column_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_ADD_COLUMN, RB_OK));
  cp_rb_add_column_no_spare: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_ADD_COLUMN, RB_NO_SPARE));
  cp_rb_add_column_already: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_ADD_COLUMN, RB_ALREADY));
  cp_rb_commit_ok: cover property (@(posedge clk) disable iff (!rst_n) answer(RB_COMMIT, RB_OK));
  cp_rb_commit_ages: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_COMMIT, RB_OK) && rb_rsp.aged != '0);
  cp_rb_read_loader_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_READ, RB_OK) && rb_rsp.src == RB_SRC_LOADER);
  cp_rb_read_regs_ok: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_READ, RB_OK) && rb_rsp.src == RB_SRC_REGS);
  cp_rb_read_disagree: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_READ, RB_OK) && rb_rsp.disagree);

  // Round robin with three or more sources requesting at once
  logic [2:0] requesting;
  always_comb begin
    requesting = '0;
    for (int s = 0; s < RB_SOURCES; s++) requesting = requesting + 3'(rb_src_valid[s]);
  end

  cp_rb_three_sources: cover property (@(posedge clk) disable iff (!rst_n) requesting >= 3'd3);

  // Resets in mid-traffic, seen at the first edge with the reset low
  logic reset_edge;
  assign reset_edge = !rst_n && rst_q;

  cp_rst_mid_ingress_packet: cover property (@(posedge clk) reset_edge && framer_busy_q);
  cp_rst_mid_egress_packet: cover property (@(posedge clk) reset_edge && egress_open_q);
  cp_rst_mid_pattern: cover property (@(posedge clk) reset_edge && net_partial_q);
  cp_rst_mid_boot_load: cover property (@(posedge clk) reset_edge && loading_q);
  cp_rst_mid_scrub_pass: cover property (@(posedge clk) reset_edge && scrub_busy_q);
  cp_rst_after_applied: cover property (@(posedge clk) reset_edge && applied_q);

  // Ingress held by a full packet buffer
  cp_fifo_pkt_buf_full: cover property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready && buf_free_words < 12'd64);

  // Review cases seen at the core
  cp_review_r1_drop_then_seq: cover property (@(posedge clk) disable iff (!rst_n)
      rs_drop_recent && err_pulse[CAUSE_SEQ]);
  cp_review_r3_mbist_waits_busy: cover property (@(posedge clk) disable iff (!rst_n)
      repair_ready && mbist_pkt_valid && !mbist_pkt_ready && mbist_busy != '0);
  cp_review_r7_repair_waits_boot: cover property (@(posedge clk) disable iff (!rst_n)
      repair_pkt_valid && !repair_ready);
  cp_review_r7_mbist_waits_boot: cover property (@(posedge clk) disable iff (!rst_n)
      mbist_pkt_valid && !repair_ready);
  cp_review_r7_early_source_held: cover property (@(posedge clk) disable iff (!rst_n)
      !repair_ready && (rb_src_valid[RB_SRC_PACKET] || rb_src_valid[RB_SRC_BIRA] ||
      rb_src_valid[RB_SRC_REGS]));
  cp_review_r9_no_spare_with_bad_spare: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_ADD_COLUMN, RB_NO_SPARE) && has_bad_spare(rb_rsp.word));
  cp_review_r10_bira_marks_bad_spare: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_WRITE, RB_OK) && rb_rsp.src == RB_SRC_BIRA && has_bad_spare(rb_rsp.word));
  cp_review_r13_loads_back_to_back: cover property (@(posedge clk) disable iff (!rst_n)
      load_run == 10'(MACROS) && !repair_ready);
  cp_review_n1_applied_after_bad_boot: cover property (@(posedge clk) disable iff (!rst_n)
      image_applied && !applied_q && boot_status == 2'd2);
  cp_review_n4_restore_under_mbist: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_RESTORE, RB_ALREADY) && rb_rsp.src == RB_SRC_LOADER);
  cp_review_n7_repair_read_answered: cover property (@(posedge clk) disable iff (!rst_n)
      rb_rsp_valid && rb_rsp.src == RB_SRC_REGS && rb_rsp.op == RB_READ && repair_ready);
  cp_review_n13_read_shows_pending: cover property (@(posedge clk) disable iff (!rst_n)
      answer(RB_READ, RB_OK) && rb_rsp.src == RB_SRC_REGS && rb_rsp.pending != '0);

endmodule

bind cpn_core cpn_cover_core #(
    .MACROS(CFG.num_macros)
) u_cover_core (
    .clk(clk),
    .rst_n(rst_n),
    .err_pulse(err_pulse),
    .merged_valid(merged_valid),
    .merged_ready(merged_ready),
    .merged_beat(merged_beat),
    .rb_rsp_valid(rb_rsp_valid),
    .rb_rsp(rb_rsp),
    .rb_src_valid(rb_src_valid),
    .rb_src_ready(rb_src_ready),
    .rb_src_req(rb_src_req),
    .rx_valid(rx_valid),
    .rx_ready(rx_ready),
    .tx_valid(tx_valid),
    .tx_last(tx_last),
    .framer_busy(u_framer.state != 2'd0),
    .pkt_uncorrectable(pkt_uncorrectable),
    .loader_uncorrectable(loader_uncorrectable),
    .mbist_unrepairable(mbist_unrepairable),
    .soft_no_spare(soft_no_spare),
    .scrub_restored(scrub_restored),
    .scrub_busy(scrub_busy),
    .repair_ready(repair_ready),
    .boot_status(boot_status),
    .image_applied(image_applied),
    .otp_req_valid(otp_req_valid),
    .net_partial(net_partial),
    .repair_pkt_valid(repair_pkt_valid),
    .mbist_pkt_valid(mbist_pkt_valid),
    .mbist_pkt_ready(mbist_pkt_ready),
    .mbist_busy(mbist_busy),
    .buf_free_words(buf_free_words)
);
