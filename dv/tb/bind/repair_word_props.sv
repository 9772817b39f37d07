// Repair-bus operations in the memory wrapper

module cpn_mem_wrap_props
  import cpn_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rb_req_valid,
    input cpn_rb_req_t      rb_req,
    input logic             rb_rsp_valid,
    input cpn_rb_rsp_t      rb_rsp,
    input logic             bist_sel,
    input logic             modified,
    input cpn_repair_word_t repair_word
);

  logic executing;

  assign executing = rb_req_valid && rst_n;

  // LOAD and WRITE take the word, a RESTORE only while unmodified and out of MBIST
  repair_load_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      executing && rb_req.op == RB_LOAD |=> repair_word == $past(rb_req.word) && !modified)
  else $error("cpn_mem_wrap: LOAD not applied");

  repair_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      executing && rb_req.op == RB_WRITE |=> repair_word == $past(rb_req.word) && modified)
  else $error("cpn_mem_wrap: WRITE not applied");

  repair_restore_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      executing && rb_req.op == RB_RESTORE |=>
      repair_word == ($past(modified || bist_sel) ? $past(repair_word) : $past(rb_req.word)))
  else $error("cpn_mem_wrap: RESTORE applied against the rule");

  // COMMIT, READ and a refused ADD_COLUMN leave the word alone
  repair_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      executing && rb_req.op inside {RB_COMMIT, RB_READ} |=> $stable(repair_word))
  else $error("cpn_mem_wrap: COMMIT or READ changed the word");

  repair_refusal_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rsp_valid && rb_rsp.op == RB_ADD_COLUMN && rb_rsp.status != RB_OK |->
      $stable(repair_word))
  else $error("cpn_mem_wrap: refused ADD_COLUMN changed the word");

  // The answer carries the state after the operation
  repair_answer_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rsp_valid |-> rb_rsp.word == repair_word && rb_rsp.modified == modified)
  else $error("cpn_mem_wrap: answer does not carry the word in force");

  repair_write_seen :
  cover property (@(posedge clk) disable iff (!rst_n) executing && rb_req.op == RB_WRITE);

endmodule

bind cpn_mem_wrap cpn_mem_wrap_props u_wrap_props (.*);
