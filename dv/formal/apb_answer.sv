// APB4 answer proof
module apb_answer
  import cpn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [REG_ADDR_W-1:0] paddr,
    input logic [    WORD_W-1:0] pwdata,
    input logic [    KEEP_W-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  rf_slow,
    input logic                  rf_error,
    input logic [    WORD_W-1:0] rf_rdata
);
  logic                  started = 1'b0;
  logic                  pready;
  logic [    WORD_W-1:0] prdata;
  logic                  pslverr;
  cpn_reg_req_t          reg_req;
  cpn_reg_rsp_t          reg_rsp;

  // APB4 master, which keeps its access through a reset of the block
  logic                  was_setup = 1'b0;
  logic                  was_waiting = 1'b0;
  logic                  was_write = 1'b0;
  logic [REG_ADDR_W-1:0] was_addr = '0;
  logic [    WORD_W-1:0] was_wdata = '0;
  logic [    KEEP_W-1:0] was_strb = '0;
  logic                  partial;

  // Register file, answering each request one or two cycles later
  logic                  rf_pending;
  logic                  rf_waited;
  logic                  rf_slow_q;
  logic [           1:0] access_requests;

  // Cover record
  logic                  slow_answer;

  cpn_apb_if u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

  // Start in reset; rst_n may fall again at any cycle
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Follow the APB4 phases: the access phase comes after the setup phase and
  // holds its request until PREADY
  always_ff @(posedge clk) begin
    was_setup   <= psel && !penable;
    was_waiting <= psel && penable && !(rst_n && pready);
    was_write   <= pwrite;
    was_addr    <= paddr;
    was_wdata   <= pwdata;
    was_strb    <= pstrb;
  end

  always_comb begin
    if (penable) assume (psel);
    if (penable) assume (was_setup || was_waiting);
    if (was_setup || was_waiting) begin
      assume (psel && penable);
      assume (pwrite == was_write && paddr == was_addr && pwdata == was_wdata && pstrb == was_strb);
    end
  end

  assign partial = pwrite && pstrb != '1;

  // Answer each request of the register file once
  always_comb begin
    reg_rsp = '0;
    reg_rsp.valid = rf_pending && (!rf_slow_q || rf_waited);
    reg_rsp.error = rf_error;
    reg_rsp.rdata = rf_rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_pending      <= 1'b0;
      rf_waited       <= 1'b0;
      rf_slow_q       <= 1'b0;
      access_requests <= '0;
      slow_answer     <= 1'b0;
    end else begin
      if (reg_req.valid) begin
        rf_pending <= 1'b1;
        rf_waited  <= 1'b0;
        rf_slow_q  <= rf_slow;
      end else if (reg_rsp.valid) begin
        rf_pending <= 1'b0;
      end else if (rf_pending) begin
        rf_waited <= 1'b1;
      end
      if (psel && penable && pready) access_requests <= '0;
      else if (reg_req.valid) access_requests <= access_requests + 2'd1;
      if (pready && rf_slow_q && !partial) slow_answer <= 1'b1;
    end
  end

  // No answer outside the access phase, and each access gets one request of
  // the register file, none for a refused partial write, and one answer
  always_comb begin
    if (rst_n) begin
      assert (!pready || (psel && penable));
      assert (!pslverr || pready);
      assert (!(reg_req.valid && rf_pending));
      assert (access_requests + 2'(reg_req.valid) <= 2'd1);
      if (pready) assert (partial ? access_requests == '0 : access_requests == 2'd1);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (pready && !pslverr);
      cover (pready && partial);
      cover (slow_answer);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_ok;
  assign unused_ok = ^prdata;
  // verilator lint_on UNUSEDSIGNAL

endmodule
