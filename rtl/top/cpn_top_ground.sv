// Capelin-PSN ground top

module cpn_top_ground
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Test port
    input  logic             [       WORD_W-1:0] tp_in_data,
    input  logic                                 tp_in_valid,
    output logic                                 tp_in_ready,
    output logic             [       WORD_W-1:0] tp_out_data,
    output logic                                 tp_out_valid,
    input  logic                                 tp_out_ready,
    // TAP
    input  logic                                 tck,
    input  logic                                 trst_n,
    input  logic                                 tms,
    input  logic                                 tdi,
    output logic                                 tdo,
    output logic                                 tdo_en,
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

  // Test port adapter
  cpn_port_ground u_port (
      .clk(clk),
      .rst_n(rst_n_sync),
      .tp_in_data(tp_in_data),
      .tp_in_valid(tp_in_valid),
      .tp_in_ready(tp_in_ready),
      .tp_out_data(tp_out_data),
      .tp_out_valid(tp_out_valid),
      .tp_out_ready(tp_out_ready),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_data(rx_data),
      .rx_last(rx_last),
      .rx_keep_ok(rx_keep_ok),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_data(tx_data),
      .tx_last(tx_last),
      .tx_abort(port_abort)
  );

  // TAP and its register crossing
  cpn_tap #(
      .CFG(CFG)
  ) u_tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .clk(clk),
      .rst_n(rst_n_sync),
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

endmodule
