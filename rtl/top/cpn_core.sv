// Capelin-PSN core

module cpn_core
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Ingress words from the port adapter
    input  logic                                 rx_valid,
    output logic                                 rx_ready,
    input  logic             [       WORD_W-1:0] rx_data,
    input  logic                                 rx_last,
    input  logic                                 rx_keep_ok,
    // Egress words to the port adapter
    output logic                                 tx_valid,
    input  logic                                 tx_ready,
    output logic             [       WORD_W-1:0] tx_data,
    output logic                                 tx_last,
    output logic                                 port_abort,
    // Register access from the TAP or APB
    input  cpn_reg_req_t                         reg_req,
    output cpn_reg_rsp_t                         reg_rsp,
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

  localparam int unsigned N = CFG.num_nodes;
  localparam int unsigned M = CFG.num_macros;
  localparam int unsigned RESP_SOURCES = 3;
  localparam int unsigned RESP_CTL = 0;
  localparam int unsigned RESP_LOG = 1;
  localparam int unsigned RESP_MBIST = 2;

  // Register controls
  logic                              ctrl_resp_rs;
  logic           [             4:0] ctrl_resp_t;
  cpn_dest_e                         ctrl_route;
  cpn_src_e                          net_owner;
  logic                              abort_ctrl;
  logic           [            31:0] scrub_interval;
  logic                              scrub_interval_lowered;
  logic                              image_applied;
  logic           [             7:0] soft_threshold;

  // Mailbox
  logic                              mbx_valid;
  logic                              mbx_ready;
  logic           [      WORD_W-1:0] mbx_data;
  logic                              mbx_last;
  logic                              mbx_rsp_valid;
  logic                              mbx_rsp_ready;
  logic           [      WORD_W-1:0] mbx_rsp_data;
  logic                              mbx_rsp_last;
  logic                              mbx_overflow;

  // Framer to buffer
  logic                              buf_write_valid;
  logic           [      WORD_W-1:0] buf_write_data;
  logic                              buf_commit;
  logic                              buf_rollback;
  cpn_pkt_desc_t                     buf_commit_desc;
  logic           [            11:0] buf_freed_words;
  // The free count is for testbenches and assertions
  // verilator lint_off UNUSEDSIGNAL
  logic           [            11:0] buf_free_words;
  // verilator lint_on UNUSEDSIGNAL
  logic           [             4:0] buf_free_descs;

  // Buffer to dispatcher
  logic                              pkt_valid;
  logic                              pkt_ready;
  cpn_pkt_beat_t                     pkt_beat;

  // Dispatcher to the units
  logic                              net_pkt_valid;
  logic                              net_pkt_ready;
  cpn_pkt_beat_t                     net_pkt;
  logic                              repair_pkt_valid;
  logic                              repair_pkt_ready;
  cpn_pkt_beat_t                     repair_pkt;
  logic                              mbist_pkt_valid;
  logic                              mbist_pkt_ready;
  cpn_pkt_beat_t                     mbist_pkt;

  // Network status
  logic                              net_partial;
  logic                              net_abort_pattern;
  logic                              net_any_active;
  logic                              net_drained;
  logic                              net_lbist_run;
  logic                              lbist_refuse;
  logic                              lbist_read_valid;
  logic                              lbist_read_ready;
  cpn_dest_e                         lbist_read_dest;
  logic                              sticky_clear;
  logic           [   MAX_NODES-1:0] sticky_fail;
  logic           [   MAX_NODES-1:0] wrapper_error;
  logic                              config_refuse;

  // Events and responses
  logic                              framer_evt_valid;
  logic                              framer_evt_ready;
  cpn_ack_evt_t                      framer_evt;
  logic                              ctl_req_valid;
  logic                              ctl_req_ready;
  cpn_ctl_req_t                      ctl_req;
  logic                              writer_ack_valid;
  logic                              writer_ack_ready;
  cpn_ack_evt_t                      writer_ack;
  logic                              mbist_ack_valid;
  logic                              mbist_ack_ready;
  cpn_ack_evt_t                      mbist_ack;
  logic                              resp_valid             [RESP_SOURCES];
  logic                              resp_ready             [RESP_SOURCES];
  cpn_resp_beat_t                    resp_beat              [RESP_SOURCES];
  logic                              merged_valid;
  logic                              merged_ready;
  cpn_resp_beat_t                    merged_beat;

  // Link status
  logic           [       SEQ_W-1:0] expected_port;
  logic           [       SEQ_W-1:0] expected_mailbox;
  logic           [            15:0] err_pulse;
  logic                              pkt_uncorrectable;
  logic                              pkt_refused;
  logic           [      WORD_W-1:0] status_word;

  // Repair bus
  logic                              rb_src_valid           [  RB_SOURCES];
  logic                              rb_src_ready           [  RB_SOURCES];
  cpn_rb_req_t                       rb_src_req             [  RB_SOURCES];
  logic                              rb_rsp_valid;
  cpn_rb_rsp_t                       rb_rsp;
  logic                              wrap_req_valid         [           M];
  cpn_rb_req_t                       wrap_req               [           M];
  logic                              wrap_rsp_valid         [           M];
  cpn_rb_rsp_t                       wrap_rsp               [           M];

  // MBIST to wrappers
  cpn_bist_op_t                      bist_op                [           M];
  logic                              bist_sel               [           M];
  logic                              bist_raw               [           M];
  logic                              bist_clear             [           M];
  cpn_bist_fail_t                    bist_fail              [           M];
  logic                              bist_sticky            [           M];
  logic                              mbist_unrepairable;
  logic           [ MAX_ENGINES-1:0] mbist_busy;

  // Correctable-error events for soft repair, taken only in the flight build
  logic                              ecc_phys_valid         [           M];
  logic           [            15:0] ecc_phys_col           [           M];
  logic                              ecc_phys_ready         [           M];
  logic                              ecc_lost_event         [           M];
  // The wrappers' own loss counts are for testbenches
  // verilator lint_off UNUSEDSIGNAL
  logic           [             7:0] ecc_lost               [           M];
  // verilator lint_on UNUSEDSIGNAL

  // Loader and scrub
  logic                              loader_uncorrectable;
  logic           [             1:0] boot_status;
  logic                              scrub_busy;
  logic                              scrub_pass_end;
  logic                              scrub_pass_bad;
  logic                              scrub_restored;
  logic           [     MACRO_W-1:0] scrub_restored_macro;

  // Soft repair
  logic                              soft_event;
  logic                              soft_dropped;
  logic           [       MACRO_W:0] soft_lost_count;
  logic                              soft_added;
  logic                              soft_already;
  logic                              soft_no_spare;
  logic           [     MACRO_W-1:0] soft_macro;
  logic           [            11:0] soft_col;

  // Scan ports at full channel width
  logic           [MAX_CHANNELS-1:0] net_scan_in            [           N];
  logic           [MAX_CHANNELS-1:0] net_scan_ce            [           N];
  logic           [MAX_CHANNELS-1:0] net_scan_out           [           N];

  // Registers and mailbox
  cpn_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .resp_rs_en(ctrl_resp_rs),
      .resp_t(ctrl_resp_t),
      .result_route(ctrl_route),
      .net_owner(net_owner),
      .port_abort(abort_ctrl),
      .scrub_interval(scrub_interval),
      .scrub_interval_lowered(scrub_interval_lowered),
      .soft_threshold(soft_threshold),
      .repair_ready(repair_ready),
      .boot_status(boot_status),
      .net_drained(net_drained),
      .net_lbist_run(net_lbist_run),
      .mbist_busy(mbist_busy),
      .sticky_fail(sticky_fail),
      .wrapper_error(wrapper_error),
      .expected_seq_port(expected_port),
      .expected_seq_mbx(expected_mailbox),
      .err_pulse(err_pulse),
      .mbx_overflow(mbx_overflow),
      .ev_unrepairable(mbist_unrepairable || soft_no_spare),
      .ev_uncorrectable(pkt_uncorrectable || loader_uncorrectable),
      .ev_scrub_mismatch(scrub_restored),
      .scrub_busy(scrub_busy),
      .scrub_pass_end(scrub_pass_end),
      .scrub_pass_bad(scrub_pass_bad),
      .image_applied(image_applied),
      .scrub_restored_macro(scrub_restored_macro),
      .soft_event(soft_event),
      .soft_dropped(soft_dropped),
      .soft_lost_count(soft_lost_count),
      .soft_added(soft_added),
      .soft_already(soft_already),
      .soft_no_spare(soft_no_spare),
      .soft_macro(soft_macro),
      .soft_col(soft_col),
      .irq_unrepairable(irq_unrepairable),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_scrub_mismatch(irq_scrub_mismatch),
      .status_word(status_word),
      .rb_valid(rb_src_valid[RB_SRC_REGS]),
      .rb_ready(rb_src_ready[RB_SRC_REGS]),
      .rb_req(rb_src_req[RB_SRC_REGS]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .mbx_valid(mbx_valid),
      .mbx_ready(mbx_ready),
      .mbx_data(mbx_data),
      .mbx_last(mbx_last),
      .mbx_rsp_valid(mbx_rsp_valid),
      .mbx_rsp_ready(mbx_rsp_ready),
      .mbx_rsp_data(mbx_rsp_data),
      .mbx_rsp_last(mbx_rsp_last)
  );

  // Register the abort once for the egress side, off the register file's path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_abort <= 1'b0;
    else port_abort <= abort_ctrl;
  end

  // Framer
  cpn_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .port_valid(rx_valid),
      .port_ready(rx_ready),
      .port_data(rx_data),
      .port_last(rx_last),
      .port_keep_ok(rx_keep_ok),
      .port_abort(abort_ctrl),
      .mbx_valid(mbx_valid),
      .mbx_ready(mbx_ready),
      .mbx_data(mbx_data),
      .mbx_last(mbx_last),
      .buf_write_valid(buf_write_valid),
      .buf_write_data(buf_write_data),
      .buf_commit(buf_commit),
      .buf_rollback(buf_rollback),
      .buf_commit_desc(buf_commit_desc),
      .buf_freed_words(buf_freed_words),
      .buf_free_descs(buf_free_descs),
      .evt_valid(framer_evt_valid),
      .evt_ready(framer_evt_ready),
      .evt(framer_evt),
      .refused(pkt_refused),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .err_pulse(err_pulse),
      .uncorrectable(pkt_uncorrectable)
  );

  // Packet buffer
  cpn_pkt_buf u_pkt_buf (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(buf_write_valid),
      .write_data(buf_write_data),
      .commit(buf_commit),
      .rollback(buf_rollback),
      .commit_desc(buf_commit_desc),
      .free_words(buf_free_words),
      .freed_words(buf_freed_words),
      .free_descs(buf_free_descs),
      .out_valid(pkt_valid),
      .out_ready(pkt_ready),
      .out_beat(pkt_beat)
  );

  // Dispatcher
  cpn_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pkt_valid),
      .in_ready(pkt_ready),
      .in_beat(pkt_beat),
      .net_valid(net_pkt_valid),
      .net_ready(net_pkt_ready),
      .net_beat(net_pkt),
      .repair_valid(repair_pkt_valid),
      .repair_ready(repair_pkt_ready),
      .repair_beat(repair_pkt),
      .mbist_valid(mbist_pkt_valid),
      .mbist_ready(mbist_pkt_ready),
      .mbist_beat(mbist_pkt),
      .net_owner(net_owner),
      .abort_pattern(net_abort_pattern),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .config_refuse(config_refuse),
      .sticky_fail(sticky_fail),
      .sticky_clear(sticky_clear),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest(lbist_read_dest),
      .status_word(status_word),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .req_valid(ctl_req_valid),
      .req_ready(ctl_req_ready),
      .req(ctl_req),
      .refused(pkt_refused)
  );

  // ACK, ERROR and STATUS builder
  cpn_ctl_resp u_ctl_resp (
      .clk(clk),
      .rst_n(rst_n),
      .framer_valid(framer_evt_valid),
      .framer_ready(framer_evt_ready),
      .framer_evt(framer_evt),
      .dispatch_valid(ctl_req_valid),
      .dispatch_ready(ctl_req_ready),
      .dispatch_req(ctl_req),
      .writer_valid(writer_ack_valid),
      .writer_ready(writer_ack_ready),
      .writer_evt(writer_ack),
      .mbist_valid(mbist_ack_valid),
      .mbist_ready(mbist_ack_ready),
      .mbist_evt(mbist_ack),
      .out_valid(resp_valid[RESP_CTL]),
      .out_ready(resp_ready[RESP_CTL]),
      .out_beat(resp_beat[RESP_CTL])
  );

  // Response merge
  cpn_resp_arb #(
      .SOURCES(RESP_SOURCES)
  ) u_resp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(resp_valid),
      .in_ready(resp_ready),
      .in_beat(resp_beat),
      .out_valid(merged_valid),
      .out_ready(merged_ready),
      .out_beat(merged_beat)
  );

  // Response framer
  cpn_resp_framer #(
      .CFG(CFG)
  ) u_resp_framer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merged_valid),
      .in_ready(merged_ready),
      .in_beat(merged_beat),
      .resp_rs(ctrl_resp_rs),
      .resp_t(ctrl_resp_t),
      .port_valid(tx_valid),
      .port_ready(tx_ready),
      .port_data(tx_data),
      .port_last(tx_last),
      .mbx_valid(mbx_rsp_valid),
      .mbx_ready(mbx_rsp_ready),
      .mbx_data(mbx_rsp_data),
      .mbx_last(mbx_rsp_last),
      .mbx_overflow(mbx_overflow)
  );

  // Scan network
  cpn_scan_net #(
      .CFG(CFG)
  ) u_scan_net (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(net_pkt_valid),
      .pkt_ready(net_pkt_ready),
      .pkt(net_pkt),
      .abort_pattern(net_abort_pattern),
      .net_partial(net_partial),
      .net_any_active(net_any_active),
      .net_drained(net_drained),
      .net_lbist_run(net_lbist_run),
      .lbist_refuse(lbist_refuse),
      .config_refuse(config_refuse),
      .sticky_clear(sticky_clear),
      .sticky_fail(sticky_fail),
      .wrapper_error(wrapper_error),
      .log_route(ctrl_route),
      .log_valid(resp_valid[RESP_LOG]),
      .log_ready(resp_ready[RESP_LOG]),
      .log(resp_beat[RESP_LOG]),
      .lbist_read_valid(lbist_read_valid),
      .lbist_read_ready(lbist_read_ready),
      .lbist_read_dest(lbist_read_dest),
      .scan_in(net_scan_in),
      .scan_shift(scan_shift),
      .scan_capture(scan_capture),
      .scan_ce(net_scan_ce),
      .scan_out(net_scan_out),
      .wsi(wsi),
      .wso(wso),
      .select_wir(select_wir),
      .shift_wr(shift_wr),
      .capture_wr(capture_wr),
      .update_wr(update_wr)
  );

  // Trim scan ports to the configured channel count
  for (genvar node = 0; node < N; node++) begin : g_scan_port
    assign scan_in[node] = net_scan_in[node][CFG.channels-1:0];
    assign scan_ce[node] = net_scan_ce[node][CFG.channels-1:0];
    assign net_scan_out[node] = MAX_CHANNELS'(scan_out[node]);
  end

  // Give each wrapper the hosts' own reset net, with no flop that an upset could pulse
  for (genvar node = 0; node < N; node++) begin : g_wrapper_reset
    assign wrstn[node] = rst_n;
  end

  // Repair bus
  cpn_repair_bus #(
      .CFG(CFG)
  ) u_repair_bus (
      .clk(clk),
      .rst_n(rst_n),
      .src_valid(rb_src_valid),
      .src_ready(rb_src_ready),
      .src_req(rb_src_req),
      .rsp_valid(rb_rsp_valid),
      .rsp(rb_rsp),
      .repair_ready(repair_ready),
      .wrap_req_valid(wrap_req_valid),
      .wrap_req(wrap_req),
      .wrap_rsp_valid(wrap_rsp_valid),
      .wrap_rsp(wrap_rsp)
  );

  // Repair writer
  cpn_repair_writer #(
      .CFG(CFG)
  ) u_repair_writer (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(repair_pkt_valid),
      .pkt_ready(repair_pkt_ready),
      .pkt(repair_pkt),
      .repair_ready(repair_ready),
      .rb_valid(rb_src_valid[RB_SRC_PACKET]),
      .rb_ready(rb_src_ready[RB_SRC_PACKET]),
      .rb_req(rb_src_req[RB_SRC_PACKET]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .ack_valid(writer_ack_valid),
      .ack_ready(writer_ack_ready),
      .ack(writer_ack)
  );

  // Repair loader
  cpn_repair_loader #(
      .CFG(CFG)
  ) u_repair_loader (
      .clk(clk),
      .rst_n(rst_n),
      .otp_req_valid(otp_req_valid),
      .otp_req_ready(otp_req_ready),
      .otp_req_addr(otp_req_addr),
      .otp_rsp_valid(otp_rsp_valid),
      .otp_rsp_data(otp_rsp_data),
      .rb_valid(rb_src_valid[RB_SRC_LOADER]),
      .rb_ready(rb_src_ready[RB_SRC_LOADER]),
      .rb_req(rb_src_req[RB_SRC_LOADER]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .repair_ready(repair_ready),
      .boot_status(boot_status),
      .uncorrectable(loader_uncorrectable),
      .scrub_interval(scrub_interval),
      .scrub_interval_lowered(scrub_interval_lowered),
      .image_applied(image_applied),
      .scrub_busy(scrub_busy),
      .scrub_pass_end(scrub_pass_end),
      .scrub_pass_bad(scrub_pass_bad),
      .scrub_restored(scrub_restored),
      .scrub_restored_macro(scrub_restored_macro)
  );

  // Soft repair, flight build only
  if (CFG.build == BUILD_FLIGHT) begin : g_soft
    cpn_soft_repair #(
        .CFG(CFG)
    ) u_soft_repair (
        .clk(clk),
        .rst_n(rst_n),
        .threshold(soft_threshold),
        .clear(scrub_pass_end),
        .enable(image_applied),
        .ecc_valid(ecc_phys_valid),
        .ecc_col(ecc_phys_col),
        .ecc_ready(ecc_phys_ready),
        .ecc_lost(ecc_lost_event),
        .rb_valid(rb_src_valid[RB_SRC_SOFT]),
        .rb_ready(rb_src_ready[RB_SRC_SOFT]),
        .rb_req(rb_src_req[RB_SRC_SOFT]),
        .rb_rsp_valid(rb_rsp_valid),
        .rb_rsp(rb_rsp),
        .event_taken(soft_event),
        .event_dropped(soft_dropped),
        .lost_count(soft_lost_count),
        .answer_ok(soft_added),
        .answer_already(soft_already),
        .answer_no_spare(soft_no_spare),
        .answer_macro(soft_macro),
        .answer_col(soft_col)
    );
  end else begin : g_no_soft
    assign rb_src_valid[RB_SRC_SOFT] = 1'b0;
    assign rb_src_req[RB_SRC_SOFT] = '0;
    assign soft_event = 1'b0;
    assign soft_dropped = 1'b0;
    assign soft_lost_count = '0;
    assign soft_added = 1'b0;
    assign soft_already = 1'b0;
    assign soft_no_spare = 1'b0;
    assign soft_macro = '0;
    assign soft_col = '0;

    // Nothing takes the events in the ground build
    logic unused_soft;
    assign unused_soft = ^{soft_threshold, rb_src_ready[RB_SRC_SOFT]};

    for (genvar macro = 0; macro < M; macro++) begin : g_ecc_idle
      logic unused_ecc;
      assign ecc_phys_ready[macro] = 1'b0;
      assign unused_ecc = ^{ecc_phys_valid[macro], ecc_phys_col[macro], ecc_lost_event[macro]};
    end
  end

  // MBIST
  cpn_mbist #(
      .CFG(CFG)
  ) u_mbist (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(mbist_pkt_valid),
      .pkt_ready(mbist_pkt_ready),
      .pkt(mbist_pkt),
      .repair_ready(repair_ready),
      .result_route(ctrl_route),
      .expected_port(expected_port),
      .expected_mailbox(expected_mailbox),
      .bist_op(bist_op),
      .bist_sel(bist_sel),
      .bist_raw(bist_raw),
      .bist_clear(bist_clear),
      .bist_fail(bist_fail),
      .bist_sticky(bist_sticky),
      .rb_valid(rb_src_valid[RB_SRC_BIRA]),
      .rb_ready(rb_src_ready[RB_SRC_BIRA]),
      .rb_req(rb_src_req[RB_SRC_BIRA]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .res_valid(resp_valid[RESP_MBIST]),
      .res_ready(resp_ready[RESP_MBIST]),
      .res(resp_beat[RESP_MBIST]),
      .ack_valid(mbist_ack_valid),
      .ack_ready(mbist_ack_ready),
      .ack(mbist_ack),
      .unrepairable(mbist_unrepairable),
      .busy(mbist_busy)
  );

  // Memory wrappers
  for (genvar macro = 0; macro < M; macro++) begin : g_wrap
    cpn_mem_wrap #(
        .GEOM(cpn_macro_geom(CFG, macro))
    ) u_wrap (
        .clk(clk),
        .rst_n(rst_n),
        .rb_req_valid(wrap_req_valid[macro]),
        .rb_req(wrap_req[macro]),
        .rb_rsp_valid(wrap_rsp_valid[macro]),
        .rb_rsp(wrap_rsp[macro]),
        .bist_op(bist_op[macro]),
        .bist_sel(bist_sel[macro]),
        .bist_raw(bist_raw[macro]),
        .bist_clear(bist_clear[macro]),
        .bist_fail(bist_fail[macro]),
        .bist_sticky(bist_sticky[macro]),
        .func_req(func_req[macro]),
        .func_rdata(func_rdata[macro]),
        .bist_active(bist_active[macro]),
        .raw_req(raw_req[macro]),
        .raw_rdata(raw_rdata[macro]),
        .ecc_event(ecc_event[macro]),
        .repair_word(repair_word[macro]),
        .ecc_phys_valid(ecc_phys_valid[macro]),
        .ecc_phys_col(ecc_phys_col[macro]),
        .ecc_phys_ready(ecc_phys_ready[macro]),
        .ecc_lost(ecc_lost[macro]),
        .ecc_lost_event(ecc_lost_event[macro])
    );

    // Check the repair bus routing
    assert property (@(posedge clk) disable iff (!rst_n)
        wrap_req_valid[macro] |-> wrap_req[macro].macro == MACRO_W'(macro))
    else $error("cpn_core: repair request routed to another macro");
  end

endmodule
