// Cover points of the ports, the TAP, the registers and the mailbox

module cpn_cover_ground (
    input logic       clk,
    input logic       rst_n,
    input logic       tck,
    input logic       trst_n,
    input logic [3:0] tap_state,
    input logic       tap_queued,
    input logic       tp_in_valid,
    input logic       tp_in_ready,
    input logic       tp_out_valid,
    input logic       tp_out_ready,
    input logic       rx_stage_full,
    input logic       tx_stage_full
);

  localparam logic [3:0] TAP_SHIFT_DR = 4'h2;

  // TAP pins and traffic as they stood at the edge before
  logic       trst_q;
  logic       rst_q;
  logic [3:0] tap_state_q;
  logic       tck_q;
  logic [7:0] tck_still;
  logic [5:0] since_traffic;
  logic       tap_queued_q;
  logic       port_ready_seen;

  always_ff @(posedge clk) begin
    trst_q <= trst_n;
    rst_q <= rst_n;
    tap_state_q <= tap_state;
    tap_queued_q <= tap_queued;
    tck_q <= tck;
    if (tck != tck_q) tck_still <= '0;
    else if (tck_still != '1) tck_still <= tck_still + 8'd1;
    if (tp_in_valid) since_traffic <= '0;
    else if (since_traffic != '1) since_traffic <= since_traffic + 6'd1;
    port_ready_seen <= rst_n && (port_ready_seen || tp_in_ready);
  end

  // Corner case: TCK stopped in Shift-DR, then TRST_N asserted while packets flow
  cp_corner_tck_stop_trst_traffic: cover property (@(posedge clk)
      trst_q && !trst_n && tap_state_q == TAP_SHIFT_DR && tck_still >= 8'd8 &&
      since_traffic != '1 && rst_n);

  // Each reset alone while the other domain is busy
  cp_trst_alone_request_queued: cover property (@(posedge clk)
      trst_q && !trst_n && tap_queued_q && rst_n);
  cp_rst_alone_tap_busy: cover property (@(posedge clk)
      rst_q && !rst_n && trst_n && (tap_queued_q || tap_state_q == TAP_SHIFT_DR));

  // Port backpressure both ways and the adapter stages full
  cp_port_ingress_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
      tp_in_valid && !tp_in_ready && port_ready_seen);
  cp_port_egress_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
      tp_out_valid && !tp_out_ready);
  cp_fifo_port_rx_stage_full: cover property (@(posedge clk) disable iff (!rst_n) rx_stage_full);
  cp_fifo_port_tx_stage_full: cover property (@(posedge clk) disable iff (!rst_n) tx_stage_full);

  // A port word taken in the first cycle the port is ready after rst_n
  cp_rst_first_port_word_ground: cover property (@(posedge clk) disable iff (!rst_n)
      tp_in_valid && tp_in_ready && !port_ready_seen);

endmodule

bind cpn_top_ground cpn_cover_ground u_cover_ground (
    .clk(clk),
    .rst_n(rst_n),
    .tck(tck),
    .trst_n(trst_n),
    .tap_state(4'(u_tap.state)),
    .tap_queued(u_tap.u_req_fifo.wr_bin != u_tap.u_req_fifo.rd_bin ||
        u_tap.u_rsp_fifo.wr_bin != u_tap.u_rsp_fifo.rd_bin),
    .tp_in_valid(tp_in_valid),
    .tp_in_ready(tp_in_ready),
    .tp_out_valid(tp_out_valid),
    .tp_out_ready(tp_out_ready),
    .rx_stage_full(!u_port.rx_stage_ready),
    .tx_stage_full(u_port.u_egress.skid_valid)
);

module cpn_cover_tap (
    input logic tck,
    input logic trst_n,
    input logic tms,
    input logic clk,
    input logic rst_n,
    input logic request_refused,
    input logic lost_captured,
    input logic [2:0] results_queued,
    input logic tlr_by_tms
);

  // The first TCK edge after TRST_N is released
  logic fresh;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) fresh <= 1'b1;
    else fresh <= 1'b0;
  end

  // A TAP access in the first TCK cycle after its reset
  cp_trst_first_tck_access: cover property (@(posedge tck) fresh && !tms);

  // Request FIFO full or in reset, and the lost flag reported
  cp_tap_request_refused: cover property (@(posedge tck) disable iff (!trst_n) request_refused);
  cp_tap_lost_captured: cover property (@(posedge tck) disable iff (!trst_n) lost_captured);

  // Results queued as seen on the clk side while it is live. Every REG_ACCESS
  // scan captures before it updates, and with tck at 40 MHz a result reaches
  // the tck side before the second capture after its request, so two results
  // at most wait.
  cp_tap_result_fifo_full: cover property (@(posedge clk) disable iff (!rst_n)
      results_queued == 3'd2);
  assert property (@(posedge clk) disable iff (!rst_n) results_queued <= 3'd2)
  else $error("cpn_tap: more TAP results wait than the scan rate allows");

  // Test-Logic-Reset through TMS with results still queued
  cp_tap_tlr_by_tms_keeps_queue: cover property (@(posedge tck) disable iff (!trst_n) tlr_by_tms);

endmodule

bind cpn_tap cpn_cover_tap u_cover_tap (
    .tck(tck),
    .trst_n(trst_n),
    .tms(tms),
    .clk(clk),
    .rst_n(rst_n),
    .request_refused(update_request && !req_push_ready),
    .lost_captured(capture_reg && lost_now),
    .results_queued(u_rsp_fifo.wr_live ? 3'(u_rsp_fifo.wr_bin - u_rsp_fifo.rd_bin_at_wr) : 3'd0),
    .tlr_by_tms(state == SELECT_IR_SCAN && tms && (rsp_pop_valid || req_push_valid))
);

module cpn_cover_flight (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic s_tlast,
    input logic m_tvalid,
    input logic m_tready,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic stage_full
);

  // Stream and APB state at the edge before
  logic rst_q;
  logic in_packet_q;
  logic m_valid_q;
  logic psel_q;
  logic access_open;
  logic ready_seen;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    in_packet_q <= rst_n && (s_tvalid && s_tready && !s_tlast ||
        in_packet_q && !(s_tvalid && s_tready && s_tlast));
    m_valid_q <= rst_n && m_tvalid;
    psel_q <= psel && !(penable && pready);
    ready_seen <= rst_n && (ready_seen || s_tready);
  end

  // An APB access held through a reset, ended after the release
  always_ff @(posedge clk) begin
    if (rst_q && !rst_n && psel_q) access_open <= 1'b1;
    else if (psel && penable && pready) access_open <= 1'b0;
  end

  // Resets in mid-traffic on every flight port
  cp_rst_axis_mid_ingress_packet: cover property (@(posedge clk)
      rst_q && !rst_n && in_packet_q);
  cp_rst_axis_mid_egress_word: cover property (@(posedge clk) rst_q && !rst_n && m_valid_q);
  cp_rst_apb_access_through_reset: cover property (@(posedge clk) disable iff (!rst_n)
      access_open && psel && penable && pready);

  // Accesses in the first cycle after the release
  cp_rst_apb_setup_first_cycle: cover property (@(posedge clk)
      rst_n && !rst_q && psel && !penable);
  cp_rst_first_axis_word: cover property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && s_tready && !ready_seen);

  // Backpressure both ways and the slave stage full
  cp_axis_ingress_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && !s_tready && ready_seen);
  cp_axis_egress_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready);
  cp_fifo_axis_stage_full: cover property (@(posedge clk) disable iff (!rst_n) stage_full);

endmodule

bind cpn_top_flight cpn_cover_flight u_cover_flight (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_axis_tvalid),
    .s_tready(s_axis_tready),
    .s_tlast(s_axis_tlast),
    .m_tvalid(m_axis_tvalid),
    .m_tready(m_axis_tready),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .stage_full(!u_axis_in.stage_ready)
);

module cpn_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic write_read_only,
    input logic ctrl_bad,
    input logic repair_sel_busy,
    input logic counter_clear_meets_error,
    input logic irq_clear_meets_event
);

  // Register accesses answered with an error
  cp_review_n8_read_only_write: cover property (@(posedge clk) disable iff (!rst_n)
      write_read_only);
  cp_regs_ctrl_bad_t: cover property (@(posedge clk) disable iff (!rst_n) ctrl_bad);
  cp_regs_repair_sel_busy: cover property (@(posedge clk) disable iff (!rst_n) repair_sel_busy);

  // Clears that meet the event they clear
  cp_regs_counter_clear_meets_error: cover property (@(posedge clk) disable iff (!rst_n)
      counter_clear_meets_error);
  cp_regs_irq_clear_meets_event: cover property (@(posedge clk) disable iff (!rst_n)
      irq_clear_meets_event);

endmodule

bind cpn_regs cpn_cover_regs u_cover_regs (
    .clk(clk),
    .rst_n(rst_n),
    .write_read_only(do_write && !writable && known),
    .ctrl_bad(do_write && offset == REG_CTRL && ctrl_bad),
    .repair_sel_busy(do_write && offset == REG_REPAIR_SEL && repair_busy),
    .counter_clear_meets_error(do_write && offset >= REG_ERR_BASE + 10'd1 &&
        offset <= REG_ERR_BASE + 10'd10 && err_pulse[offset - REG_ERR_BASE]),
    .irq_clear_meets_event((irq_clear & {ev_scrub_mismatch, ev_uncorrectable, ev_unrepairable})
        != '0)
);

module cpn_cover_mailbox (
    input logic clk,
    input logic rst_n,
    input logic overrun,
    input logic in_full_offer,
    input logic out_drop,
    input logic stage_full
);

  // Mailbox full both ways
  cp_review_r12_mailbox_overrun: cover property (@(posedge clk) disable iff (!rst_n) overrun);
  cp_mailbox_256_words_offered: cover property (@(posedge clk) disable iff (!rst_n)
      in_full_offer);
  cp_mailbox_out_overflow: cover property (@(posedge clk) disable iff (!rst_n) out_drop);
  cp_fifo_mailbox_stage_full: cover property (@(posedge clk) disable iff (!rst_n) stage_full);

endmodule

bind cpn_mailbox cpn_cover_mailbox u_cover_mailbox (
    .clk(clk),
    .rst_n(rst_n),
    .overrun(in_push && !in_busy && in_full),
    .in_full_offer(offer_accept && in_full),
    .out_drop(rsp_take && dropping),
    .stage_full(!stage_ready)
);

module cpn_cover_ctl_resp (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] queue_full
);

  // Queues of the ACK, ERROR and STATUS builder, one per source
  cp_fifo_ctl_framer_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full[0]);
  cp_fifo_ctl_dispatch_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full[1]);
  cp_fifo_ctl_writer_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full[2]);
  cp_fifo_ctl_mbist_full: cover property (@(posedge clk) disable iff (!rst_n) queue_full[3]);

endmodule

bind cpn_ctl_resp cpn_cover_ctl_resp u_cover_ctl_resp (
    .clk(clk),
    .rst_n(rst_n),
    .queue_full({!queue_in_ready[3], !queue_in_ready[2], !queue_in_ready[1], !queue_in_ready[0]})
);
