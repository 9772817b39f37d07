// APB4 register interface

module cpn_apb_if #(
    parameter type REQ_T = cpn_pkg::cpn_reg_req_t,
    parameter type RSP_T = cpn_pkg::cpn_reg_rsp_t
) (
    input  logic                           clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // APB4 slave
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [cpn_pkg::REG_ADDR_W-1:0] paddr,
    input  logic [    cpn_pkg::WORD_W-1:0] pwdata,
    input  logic [    cpn_pkg::KEEP_W-1:0] pstrb,
    // Protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                    2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           pready,
    output logic [    cpn_pkg::WORD_W-1:0] prdata,
    output logic                           pslverr,
    // Register file
    output REQ_T                           reg_req,
    input  RSP_T                           reg_rsp
);
  import cpn_pkg::*;

  logic issued;
  logic start;
  logic partial;
  logic refused;
  logic refuse_answer;
  logic done;

  // Open one request per access, in its setup phase or, after a reset in the
  // middle of an access, in the first cycle the logic is out of reset
  assign start   = psel && !issued;
  assign partial = pwrite && (pstrb != '1);
  assign done    = psel && penable && pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued <= 1'b0;
    else if (start) issued <= 1'b1;
    else if (done) issued <= 1'b0;
  end

  // Register the request, and keep a partial write from the register file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req <= '0;
      refused <= 1'b0;
    end else begin
      reg_req.valid <= start && !partial;
      refused <= start && partial;
      if (start) begin
        reg_req.write <= pwrite;
        reg_req.addr  <= paddr;
        reg_req.wdata <= pwdata;
      end
    end
  end

  // Answer a refused write one cycle later, as the register file would
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refuse_answer <= 1'b0;
    else refuse_answer <= refused;
  end

  assign pready  = reg_rsp.valid || refuse_answer;
  assign pslverr = refuse_answer || (reg_rsp.valid && reg_rsp.error);
  assign prdata  = reg_rsp.rdata;

  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid || refused |-> $rose(issued))
  else $error("cpn_apb_if: second request in one access");
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable && issued)
  else $error("cpn_apb_if: answer outside the access phase");
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_rsp.valid && refuse_answer))
  else $error("cpn_apb_if: register file and refusal answered together");
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("cpn_apb_if: PENABLE without PSEL");
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=>
      psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("cpn_apb_if: access changed before PREADY");
  // Sample the reset check on the falling edge, because a simulator may clear
  // a flop whose reset starts low only at the first rising edge
  assert property (@(negedge clk) !rst_n |-> !pready)
  else $error("cpn_apb_if: PREADY high in reset");

endmodule
