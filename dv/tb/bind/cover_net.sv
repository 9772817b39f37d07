// Cover points of the scan network

module cpn_cover_net
  import cpn_pkg::*;
#(
    parameter int unsigned N = 1
) (
    input logic           clk,
    input logic           rst_n,
    input cpn_node_cfg_t  node_cfg     [N],
    input logic           cfg_disagree [N],
    input logic           scan_capture [N],
    input logic           net_partial,
    input logic           root_queue_full,
    input logic           root_gate_closed,
    input logic           abort_send,
    input logic           merger_pending_full,
    input logic           merger_desc_full,
    input logic           merger_out_full,
    input logic           log_start,
    input cpn_resp_beat_t log_beat
);

  // Configuration as it stood one edge before, and the cycles since any capture
  logic [N-1:0] active_q;
  logic [N-1:0] long_window_q;
  logic [7:0]   since_capture;
  logic         captured_once;
  logic [N-1:0] active_now;
  logic         upset_now;
  logic         capturing;
  logic         one_bit_apart;

  always_comb begin
    upset_now = 1'b0;
    capturing = 1'b0;
    for (int k = 0; k < N; k++) begin
      active_now[k] = node_cfg[k].active;
      if (cfg_disagree[k]) upset_now = 1'b1;
      if (scan_capture[k]) capturing = 1'b1;
    end
  end

  // Compare chain lengths only when the active set changes, because the pairs
  // of a 64-node network cost more simulation time than the network itself
  always_comb begin
    one_bit_apart = 1'b0;
    if (active_now != active_q) begin
      for (int k = 0; k < N; k++) begin
        for (int j = 0; j < N; j++)
        if (node_cfg[k].active && node_cfg[j].active &&
            node_cfg[j].length_minus1 == node_cfg[k].length_minus1 + 1'b1)
          one_bit_apart = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      long_window_q <= '0;
      since_capture <= '1;
      captured_once <= 1'b0;
    end else begin
      active_q <= active_now;
      for (int k = 0; k < N; k++)
      long_window_q[k] <= node_cfg[k].active && node_cfg[k].capture_minus1 == 4'd15;
      if (capturing) begin
        since_capture <= '0;
        captured_once <= 1'b1;
      end else if (since_capture != '1) begin
        since_capture <= since_capture + 8'd1;
      end
    end
  end

  // Corner case: the active set changes between patterns, with chains one bit apart
  cp_corner_active_set_change: cover property (@(posedge clk) disable iff (!rst_n)
      captured_once && active_now != active_q && active_now != '0 && one_bit_apart);

  // Corner case: a voted node register upset while a pattern streams
  cp_corner_upset_while_streaming: cover property (@(posedge clk) disable iff (!rst_n)
      upset_now && net_partial);

  // A host with a 16-cycle window deactivated right after a pattern
  cp_review_r5_deactivate_after_capture: cover property (@(posedge clk) disable iff (!rst_n)
      (long_window_q & active_q & ~active_now) != '0 && since_capture < 8'd64);

  // Queues and flow control of the network
  cp_fifo_root_queue_full: cover property (@(posedge clk) disable iff (!rst_n) root_queue_full);
  cp_root_waits_for_logs: cover property (@(posedge clk) disable iff (!rst_n) root_gate_closed);
  cp_fifo_merger_pending_full: cover property (@(posedge clk) disable iff (!rst_n)
      merger_pending_full);
  cp_fifo_merger_desc_full: cover property (@(posedge clk) disable iff (!rst_n)
      merger_desc_full);
  cp_fifo_merger_out_full: cover property (@(posedge clk) disable iff (!rst_n) merger_out_full);

  // Pattern abort marker sent down the chain
  cp_abort_marker_sent: cover property (@(posedge clk) disable iff (!rst_n) abort_send);

  // A pattern's log split over packets, to the port and to the mailbox
  cp_review_r11_log_split_port: cover property (@(posedge clk) disable iff (!rst_n)
      log_start && !log_beat.data[16] && log_beat.desc.dest == DEST_PORT);
  cp_review_r12_log_split_mailbox: cover property (@(posedge clk) disable iff (!rst_n)
      log_start && !log_beat.data[16] && log_beat.desc.dest == DEST_MAILBOX);

endmodule

bind cpn_scan_net cpn_cover_net #(
    .N(N)
) u_cover_net (
    .clk(clk),
    .rst_n(rst_n),
    .node_cfg(node_cfg),
    .cfg_disagree(cfg_disagree),
    .scan_capture(scan_capture),
    .net_partial(net_partial),
    .root_queue_full(!u_root.op_ready),
    .root_gate_closed(!u_root.gate_open && u_root.op_valid),
    .abort_send(u_root.abort_send),
    .merger_pending_full(u_merger.pend_valid),
    .merger_desc_full(u_merger.pattern_state == 2'd3 && u_merger.size_vector != '0 &&
        u_merger.desc_count > 4'd3),
    .merger_out_full(!u_merger.can_issue && u_merger.emit_state != 2'd0),
    .log_start(log_valid && log_ready && log.sop),
    .log_beat(log)
);

module cpn_cover_host_log (
    input logic clk,
    input logic rst_n,
    input logic write_valid,
    input logic write_full
);

  // Failing shifts past the log depth are counted only
  cp_host_log_full: cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_full);

endmodule

bind cpn_host_log cpn_cover_host_log u_cover_host_log (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_full(full[write_bank])
);
