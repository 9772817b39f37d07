// Ground top from its netlist

`timescale 1ps / 1ps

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

  localparam int unsigned NODES = CFG.num_nodes;
  localparam int unsigned MACROS = CFG.num_macros;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned REQ_W = $bits(cpn_mem_req_t);
  localparam int unsigned RAW_REQ_W = $bits(cpn_raw_req_t);
  localparam int unsigned ECC_W = $bits(cpn_ecc_event_t);
  localparam int unsigned REPAIR_W = $bits(cpn_repair_word_t);

  logic [NODES*CHANNELS-1:0] scan_in_bits;
  logic [NODES-1:0] scan_shift_bits;
  logic [NODES-1:0] scan_capture_bits;
  logic [NODES*CHANNELS-1:0] scan_ce_bits;
  logic [NODES*CHANNELS-1:0] scan_out_bits;
  logic [NODES-1:0] wsi_bits;
  logic [NODES-1:0] wso_bits;
  logic [NODES-1:0] wrstn_bits;
  logic [NODES-1:0] select_wir_bits;
  logic [NODES-1:0] shift_wr_bits;
  logic [NODES-1:0] capture_wr_bits;
  logic [NODES-1:0] update_wr_bits;
  logic [MACROS*REQ_W-1:0] func_req_bits;
  logic [MACROS*MAX_MEM_WIDTH-1:0] func_rdata_bits;
  logic [MACROS-1:0] bist_active_bits;
  logic [MACROS*RAW_REQ_W-1:0] raw_req_bits;
  logic [MACROS*MAX_RAW_WIDTH-1:0] raw_rdata_bits;
  logic [MACROS*ECC_W-1:0] ecc_event_bits;
  logic [MACROS*REPAIR_W-1:0] repair_word_bits;

  cpn_top_ground_gates gates (
      .clk(clk),
      .rst_n(rst_n),
      .tp_in_data(tp_in_data),
      .tp_in_valid(tp_in_valid),
      .tp_in_ready(tp_in_ready),
      .tp_out_data(tp_out_data),
      .tp_out_valid(tp_out_valid),
      .tp_out_ready(tp_out_ready),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .otp_req_valid(otp_req_valid),
      .otp_req_ready(otp_req_ready),
      .otp_req_addr(otp_req_addr),
      .otp_rsp_valid(otp_rsp_valid),
      .otp_rsp_data(otp_rsp_data),
      .scan_in(scan_in_bits),
      .scan_shift(scan_shift_bits),
      .scan_capture(scan_capture_bits),
      .scan_ce(scan_ce_bits),
      .scan_out(scan_out_bits),
      .wsi(wsi_bits),
      .wso(wso_bits),
      .wrstn(wrstn_bits),
      .select_wir(select_wir_bits),
      .shift_wr(shift_wr_bits),
      .capture_wr(capture_wr_bits),
      .update_wr(update_wr_bits),
      .func_req(func_req_bits),
      .func_rdata(func_rdata_bits),
      .bist_active(bist_active_bits),
      .raw_req(raw_req_bits),
      .raw_rdata(raw_rdata_bits),
      .ecc_event(ecc_event_bits),
      .repair_word(repair_word_bits),
      .repair_ready(repair_ready),
      .irq_unrepairable(irq_unrepairable),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_scrub_mismatch(irq_scrub_mismatch)
  );

  // Unpack the per-core and per-macro arrays. Synthesis flattens an unpacked
  // array with element 0 in the highest bits.
  for (genvar k = 0; k < NODES; k++) begin : g_core
    localparam int unsigned SLOT = NODES - 1 - k;
    assign scan_in[k] = scan_in_bits[SLOT*CHANNELS+:CHANNELS];
    assign scan_shift[k] = scan_shift_bits[SLOT];
    assign scan_capture[k] = scan_capture_bits[SLOT];
    assign scan_ce[k] = scan_ce_bits[SLOT*CHANNELS+:CHANNELS];
    assign scan_out_bits[SLOT*CHANNELS+:CHANNELS] = scan_out[k];
    assign wsi[k] = wsi_bits[SLOT];
    assign wso_bits[SLOT] = wso[k];
    assign wrstn[k] = wrstn_bits[SLOT];
    assign select_wir[k] = select_wir_bits[SLOT];
    assign shift_wr[k] = shift_wr_bits[SLOT];
    assign capture_wr[k] = capture_wr_bits[SLOT];
    assign update_wr[k] = update_wr_bits[SLOT];
  end

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    localparam int unsigned SLOT = MACROS - 1 - m;
    assign func_req_bits[SLOT*REQ_W+:REQ_W] = func_req[m];
    assign func_rdata[m] = func_rdata_bits[SLOT*MAX_MEM_WIDTH+:MAX_MEM_WIDTH];
    assign bist_active[m] = bist_active_bits[SLOT];
    assign raw_req[m] = raw_req_bits[SLOT*RAW_REQ_W+:RAW_REQ_W];
    assign raw_rdata_bits[SLOT*MAX_RAW_WIDTH+:MAX_RAW_WIDTH] = raw_rdata[m];
    assign ecc_event_bits[SLOT*ECC_W+:ECC_W] = ecc_event[m];
    assign repair_word[m] = repair_word_bits[SLOT*REPAIR_W+:REPAIR_W];
  end

  // Control outputs must be known once the reset has been released
  logic [2*MACROS-1:0] raw_controls;
  for (genvar m = 0; m < MACROS; m++) begin : g_raw_control
    assign raw_controls[2*m+:2] = raw_req_bits[m*RAW_REQ_W+RAW_REQ_W-2+:2];
  end

  localparam int unsigned FABRIC_CONTROL_W = 2 + 1 + 8 * NODES + NODES * CHANNELS + MACROS
    + 2 * MACROS + MACROS * REPAIR_W + 4;

  cpn_known_check #(
      .NAME("cpn_top_ground fabric controls"),
      .WIDTH(FABRIC_CONTROL_W)
  ) u_known_fabric (
      .clk(clk),
      .rst_n(rst_n),
      .signals({
        tp_in_ready,
        tp_out_valid,
        otp_req_valid,
        scan_shift_bits,
        scan_capture_bits,
        scan_ce_bits,
        wsi_bits,
        wrstn_bits,
        select_wir_bits,
        shift_wr_bits,
        capture_wr_bits,
        update_wr_bits,
        bist_active_bits,
        raw_controls,
        repair_word_bits,
        repair_ready,
        irq_unrepairable,
        irq_uncorrectable,
        irq_scrub_mismatch
      })
  );

  cpn_known_check #(
      .NAME("cpn_top_ground TAP controls"),
      .WIDTH(1)
  ) u_known_tap (
      .clk(tck),
      .rst_n(trst_n),
      .signals(tdo_en)
  );

  // Voted copies under their RTL names, for the upset tests
`include "voted_mirror.svh"

endmodule
