// Cover points of the memory wrappers, MBIST, the loader, the scrub and soft repair

module cpn_cover_mem_wrap
  import cpn_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           commit_switch,
    input logic           add_out_of_range,
    input logic           add_ok,
    input logic           func_en,
    input logic           ecc_stale,
    input logic           ecc_busy_lost,
    input logic           bist_repaired,
    input cpn_bist_fail_t bist_fail,
    input logic           upset_word
);

  // Functional traffic seen in the last 16 cycles
  logic [3:0] since_traffic;
  logic       traffic_recent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_traffic <= '1;
    else if (func_en) since_traffic <= '0;
    else if (since_traffic != '1) since_traffic <= since_traffic + 4'd1;
  end

  assign traffic_recent = since_traffic != '1;

  // Two-step soft repair: reads switch at the second COMMIT
  cp_review_s1_commit_switches_reads: cover property (@(posedge clk) disable iff (!rst_n)
      commit_switch);
  cp_review_r8_add_column_under_traffic: cover property (@(posedge clk) disable iff (!rst_n)
      add_ok && traffic_recent);
  cp_mem_add_column_io_out_of_range: cover property (@(posedge clk) disable iff (!rst_n)
      add_out_of_range);

  // ECC events lost around a steering change and behind a held event
  cp_review_n11_ecc_lost_at_switch: cover property (@(posedge clk) disable iff (!rst_n)
      ecc_stale);
  cp_mem_ecc_lost_held: cover property (@(posedge clk) disable iff (!rst_n) ecc_busy_lost);

  // MBIST through the repair steering
  cp_mem_bist_repaired_mode: cover property (@(posedge clk) disable iff (!rst_n) bist_repaired);

  // Corner case: a fail report with upsets in two adjacent IOs, a cluster across the
  // boundary of two column-mux groups
  cp_corner_cluster_crosses_mux_group: cover property (@(posedge clk) disable iff (!rst_n)
      bist_fail.valid && (bist_fail.io_fail & (bist_fail.io_fail >> 1)) != '0);

  // Upset of a repair-word copy
  cp_mem_repair_word_upset: cover property (@(posedge clk) disable iff (!rst_n) upset_word);

endmodule

bind cpn_mem_wrap cpn_cover_mem_wrap u_cover_mem_wrap (
    .clk(clk),
    .rst_n(rst_n),
    .commit_switch(rb_req_valid && rb_req.op == RB_COMMIT &&
        (spare_state.pending & spare_state.aged) != '0),
    .add_out_of_range(rb_req_valid && rb_req.op == RB_ADD_COLUMN && !already && !io_in_range),
    .add_ok(rb_req_valid && rb_req.op == RB_ADD_COLUMN && status == RB_OK),
    .func_en(func_req.en),
    .ecc_stale(ecc_stale),
    .ecc_busy_lost(ecc_keep && ecc_phys_valid && !ecc_take),
    .bist_repaired(bist_sel && !bist_raw && bist_op.valid),
    .bist_fail(bist_fail),
    .upset_word(word_disagree)
);

module cpn_cover_soft_repair (
    input logic clk,
    input logic rst_n,
    input logic reached,
    input logic dropping,
    input logic queue_full,
    input logic sent_at_bound,
    input logic take_disabled,
    input logic take_at_clear,
    input logic table_take,
    input logic threshold_zero_take
);

  // Threshold reached, table full, the ADD_COLUMN queue full, and as many
  // ADD_COLUMNs awaiting their answers as the bus latency allows
  cp_soft_threshold_reached: cover property (@(posedge clk) disable iff (!rst_n) reached);
  cp_soft_table_full_drop: cover property (@(posedge clk) disable iff (!rst_n) dropping);
  cp_fifo_soft_queue_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  cp_fifo_soft_sent_full: cover property (@(posedge clk) disable iff (!rst_n) sent_at_bound);
  cp_soft_threshold_zero: cover property (@(posedge clk) disable iff (!rst_n)
      threshold_zero_take);

  // Review cases of the flight repair
  cp_review_n2_events_before_applied: cover property (@(posedge clk) disable iff (!rst_n)
      take_disabled);
  cp_review_n9_event_at_pass_end: cover property (@(posedge clk) disable iff (!rst_n)
      take_at_clear);
  cp_review_n5_event_storm: cover property (@(posedge clk) disable iff (!rst_n)
      table_take [* 32]);

endmodule

bind cpn_soft_repair cpn_cover_soft_repair u_cover_soft_repair (
    .clk(clk),
    .rst_n(rst_n),
    .reached(reached),
    .dropping(dropping),
    .queue_full(slot_valid[LEVELS][0] && queue_count == QUEUE_COUNT_W'(QUEUE_DEPTH)),
    .sent_at_bound(32'(sent_count) == SENT_BOUND),
    .take_disabled(table_take && !enable && threshold != '0),
    .take_at_clear(table_take && clear && counting),
    .table_take(table_take),
    .threshold_zero_take(table_take && enable && threshold == '0)
);

module cpn_cover_scrub (
    input logic clk,
    input logic rst_n,
    input logic pass_end,
    input logic pass_bad,
    input logic restore_full,
    input logic lowered_waiting,
    input logic lowered_in_pass
);

  // Scrub passes with a clean and a bad image
  cp_scrub_pass_clean: cover property (@(posedge clk) disable iff (!rst_n) pass_end && !pass_bad);
  cp_scrub_pass_bad: cover property (@(posedge clk) disable iff (!rst_n) pass_end && pass_bad);
  cp_fifo_scrub_restore_full: cover property (@(posedge clk) disable iff (!rst_n) restore_full);

  // Interval lowered between passes and during one
  cp_review_n3_interval_lowered: cover property (@(posedge clk) disable iff (!rst_n)
      lowered_waiting);
  cp_scrub_interval_write_in_pass: cover property (@(posedge clk) disable iff (!rst_n)
      lowered_in_pass);

endmodule

bind cpn_repair_scrub cpn_cover_scrub u_cover_scrub (
    .clk(clk),
    .rst_n(rst_n),
    .pass_end(pass_end),
    .pass_bad(pass_bad),
    .restore_full(32'(reads_open) + 32'(restore_count) == RESTORE_DEPTH),
    .lowered_waiting(interval_lowered && state == PASS_WAIT),
    .lowered_in_pass(interval_lowered && state != PASS_WAIT)
);

module cpn_cover_loader #(
    parameter logic [63:0] HEADER = '0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rsp_at_bound,
    input logic        load_at_bound,
    input logic        header_word0,
    input logic        header_word1,
    input logic [31:0] data
);

  // Queues of the loader at the occupancy their rates allow
  cp_fifo_loader_otp_full: cover property (@(posedge clk) disable iff (!rst_n) rsp_at_bound);
  cp_fifo_loader_load_full: cover property (@(posedge clk) disable iff (!rst_n) load_at_bound);

  // A stored header word that differs from the one the loader builds
  cp_review_s3_bad_stored_header: cover property (@(posedge clk) disable iff (!rst_n)
      header_word0 && data != HEADER[63:32] || header_word1 && data != HEADER[31:0]);

endmodule

bind cpn_repair_loader cpn_cover_loader #(
    .HEADER({
      8'hC5,
      4'h3,
      1'b1,
      4'hF,
      1'b0,
      3'b000,
      11'(2 * CFG.num_macros),
      24'h0,
      cpn_pkg::cpn_crc8({8'hC5, 4'h3, 1'b1, 4'hF, 1'b0, 3'b000, 11'(2 * CFG.num_macros), 24'h0})
    })
) u_cover_loader (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_at_bound(32'(rsp_count) == RSP_BOUND),
    .load_at_bound(32'(load_count) == LOAD_BOUND),
    .header_word0(otp_rsp_valid && header_left == 2'd2),
    .header_word1(otp_rsp_valid && header_left == 2'd1),
    .data(otp_rsp_data)
);

module cpn_cover_bira (
    input logic clk,
    input logic rst_n,
    input logic overflow_result,
    input logic search_unrepairable
);

  // Unrepairable by table overflow and by an exhausted search
  cp_bira_overflow: cover property (@(posedge clk) disable iff (!rst_n) overflow_result);
  cp_bira_search_unrepairable: cover property (@(posedge clk) disable iff (!rst_n)
      search_unrepairable);

endmodule

bind cpn_bira cpn_cover_bira u_cover_bira (
    .clk(clk),
    .rst_n(rst_n),
    .overflow_result(unrepairable && overflow),
    .search_unrepairable(unrepairable && !overflow)
);

module cpn_cover_mbist (
    input logic clk,
    input logic rst_n,
    input logic load_waits
);

  // A program load held while an engine or analyzer runs
  cp_review_s4_load_waits_for_engines: cover property (@(posedge clk) disable iff (!rst_n)
      load_waits);

endmodule

bind cpn_mbist cpn_cover_mbist u_cover_mbist (
    .clk(clk),
    .rst_n(rst_n),
    .load_waits(pkt_valid && parse_state == P_HEAD && head.load && !all_idle && repair_ready)
);
