// Commit and rollback of the packet buffer

module cpn_pkt_buf_props #(
    parameter int unsigned PTR_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             write_valid,
    input logic             commit,
    input logic             rollback,
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic [PTR_W-1:0] read_ptr,
    input logic             issue,
    input logic             issue_empty
);

  pkt_rollback_drops_words :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |=>
      write_ptr == $past(commit_ptr) && commit_ptr == $past(commit_ptr))
  else $error("cpn_pkt_buf: rollback kept words of the bad packet");

  pkt_read_committed_only :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !issue_empty |->
      commit_ptr != read_ptr && PTR_W'(commit_ptr - read_ptr) <= PTR_W'(write_ptr - read_ptr))
  else $error("cpn_pkt_buf: read of a word that is not committed");

  pkt_verdict_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback) &&
      !((commit || rollback) && write_valid))
  else $error("cpn_pkt_buf: verdict together with a write or the other verdict");

  pkt_rollback_seen : cover property (@(posedge clk) disable iff (!rst_n)
      rollback && write_ptr != commit_ptr);

endmodule

bind cpn_pkt_buf cpn_pkt_buf_props #(.PTR_W(PTR_W)) u_pkt_buf_props (.*);
