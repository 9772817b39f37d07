// Capelin-PSN flight top

module cpn_top_flight
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_FLIGHT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // AXI4-Stream packets in
    input  logic             [       WORD_W-1:0] s_axis_tdata,
    input  logic             [       KEEP_W-1:0] s_axis_tkeep,
    input  logic                                 s_axis_tlast,
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    // AXI4-Stream responses out
    output logic             [       WORD_W-1:0] m_axis_tdata,
    output logic             [       KEEP_W-1:0] m_axis_tkeep,
    output logic                                 m_axis_tlast,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    // APB4 registers
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic             [   REG_ADDR_W-1:0] paddr,
    input  logic             [       WORD_W-1:0] pwdata,
    input  logic             [       KEEP_W-1:0] pstrb,
    input  logic             [              2:0] pprot,
    output logic                                 pready,
    output logic             [       WORD_W-1:0] prdata,
    output logic                                 pslverr,
    // OTP read port
    output logic                                 otp_req_valid,
    input  logic                                 otp_req_ready,
    output logic             [             10:0] otp_req_addr,
    input  logic                                 otp_rsp_valid,
    input  logic             [       WORD_W-1:0] otp_rsp_data,
    // Scan ports per core
    output logic             [ CFG.channels-1:0] scan_in           [ CFG.num_nodes],
    output logic                                 scan_shift        [ CFG.num_nodes],
    output logic                                 scan_capture      [ CFG.num_nodes],
    output logic             [ CFG.channels-1:0] scan_ce           [ CFG.num_nodes],
    input  logic             [ CFG.channels-1:0] scan_out          [ CFG.num_nodes],
    // Wrapper serial ports per core
    output logic                                 wsi               [ CFG.num_nodes],
    input  logic                                 wso               [ CFG.num_nodes],
    output logic                                 wrstn             [ CFG.num_nodes],
    output logic                                 select_wir        [ CFG.num_nodes],
    output logic                                 shift_wr          [ CFG.num_nodes],
    output logic                                 capture_wr        [ CFG.num_nodes],
    output logic                                 update_wr         [ CFG.num_nodes],
    // Macro ports
    input  cpn_mem_req_t                         func_req          [CFG.num_macros],
    output logic             [MAX_MEM_WIDTH-1:0] func_rdata        [CFG.num_macros],
    output logic                                 bist_active       [CFG.num_macros],
    output cpn_raw_req_t                         raw_req           [CFG.num_macros],
    input  logic             [MAX_RAW_WIDTH-1:0] raw_rdata         [CFG.num_macros],
    input  cpn_ecc_event_t                       ecc_event         [CFG.num_macros],
    output cpn_repair_word_t                     repair_word       [CFG.num_macros],
    // Status and interrupts
    output logic                                 repair_ready,
    output logic                                 irq_unrepairable,
    output logic                                 irq_uncorrectable,
    output logic                                 irq_scrub_mismatch
);

  // Refuse a ground configuration, whose port rules differ
  if (CFG.build != BUILD_FLIGHT) begin : g_build_check
    $fatal(1, "cpn_top_flight: CFG.build must be BUILD_FLIGHT");
  end

  logic                      rst_n_sync;
  logic                      rx_valid;
  logic                      rx_ready;
  logic         [WORD_W-1:0] rx_data;
  logic                      rx_last;
  logic                      rx_keep_ok;
  logic                      tx_valid;
  logic                      tx_ready;
  logic         [WORD_W-1:0] tx_data;
  logic                      tx_last;
  logic                      port_abort;
  cpn_reg_req_t              reg_req;
  cpn_reg_rsp_t              reg_rsp;

  // Synchronize the fabric reset release
  cpn_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Packets in
  cpn_axis_slave u_axis_in (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_data(rx_data),
      .rx_last(rx_last),
      .rx_keep_ok(rx_keep_ok),
      .rx_abort(port_abort)
  );

  // Responses out
  cpn_axis_master u_axis_out (
      .clk(clk),
      .rst_n(rst_n_sync),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .tx_abort(port_abort),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // Register access
  cpn_apb_if #(
      .REQ_T(cpn_reg_req_t),
      .RSP_T(cpn_reg_rsp_t)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n_sync),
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

  // Core
  cpn_core #(
      .CFG(CFG)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_data(rx_data),
      .rx_last(rx_last),
      .rx_keep_ok(rx_keep_ok),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .port_abort(port_abort),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .otp_req_valid(otp_req_valid),
      .otp_req_ready(otp_req_ready),
      .otp_req_addr(otp_req_addr),
      .otp_rsp_valid(otp_rsp_valid),
      .otp_rsp_data(otp_rsp_data),
      .scan_in(scan_in),
      .scan_shift(scan_shift),
      .scan_capture(scan_capture),
      .scan_ce(scan_ce),
      .scan_out(scan_out),
      .wsi(wsi),
      .wso(wso),
      .wrstn(wrstn),
      .select_wir(select_wir),
      .shift_wr(shift_wr),
      .capture_wr(capture_wr),
      .update_wr(update_wr),
      .func_req(func_req),
      .func_rdata(func_rdata),
      .bist_active(bist_active),
      .raw_req(raw_req),
      .raw_rdata(raw_rdata),
      .ecc_event(ecc_event),
      .repair_word(repair_word),
      .repair_ready(repair_ready),
      .irq_unrepairable(irq_unrepairable),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_scrub_mismatch(irq_scrub_mismatch)
  );

  // Check the port rules at the pins. The reset check samples on the falling
  // edge, because a simulator may clear a flop whose reset starts low only at
  // the first rising edge.
  assert property (@(negedge clk) !rst_n_sync |-> !s_axis_tready && !m_axis_tvalid && !pready)
  else $error("cpn_top_flight: port live while the logic is in reset");
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("cpn_top_flight: TVALID dropped before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tlast}
  ))
  else $error("cpn_top_flight: TDATA or TLAST changed before TREADY");
  assert property (@(posedge clk) disable iff (!rst_n_sync) m_axis_tvalid |-> m_axis_tkeep == '1)
  else $error("cpn_top_flight: partial egress word");

endmodule
