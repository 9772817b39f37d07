// Top testbench

`timescale 1ps / 1ps

module tb_top;
  import cpn_pkg::*;
  import tb_cfg_pkg::*;

  parameter int CFG_SEL = TB_CFG_DEFAULT;

  localparam cpn_cfg_t CFG = tb_cfg(CFG_SEL);
  localparam int NODES = CFG.num_nodes;
  localparam int MACROS = CFG.num_macros;
  localparam int CHANNELS = CFG.channels;

  // Wrapped core models
  localparam logic [MAX_NODES-1:0] WRAPPED = tb_wrapped_nodes(CFG_SEL);
  localparam cpn_wrapper_cfg_t WRAP_CFG = tb_wrapper_cfg(CHANNELS);
  localparam int WRAP_CHAINS = WRAP_CFG.chains;

  // clk at 320 MHz, TCK at 40 MHz with no common edge
  localparam int CLK_HALF_PS = 1562;
  localparam int TCK_HALF_PS = 12503;

  localparam int REQ_BITS = $bits(cpn_mem_req_t);
  localparam int ECC_BITS = $bits(cpn_ecc_event_t);
  localparam int REPAIR_BITS = $bits(cpn_repair_word_t);

  // Voted registers, as the harness numbers them
  localparam int VOTED_BITS = 128;
  localparam int VOTED_NONE = 0;
  localparam int VOTED_NODE_CFG = 1;
  localparam int VOTED_REPAIR_WORD = 2;
  localparam int VOTED_MODIFIED = 3;
  localparam int VOTED_STATE = 4;
  localparam int VOTED_WIR = 5;
  localparam int NODE_CFG_BITS = $bits(cpn_node_cfg_t);
  localparam int STATE_BITS = 8;

  import "DPI-C" function void cpn_tb_config(
    input int cfg_sel,
    input int build,
    input int num_nodes,
    input int bus_width,
    input int channels,
    input int log_depth,
    input int num_macros,
    input int idcode
  );
  import "DPI-C" function void cpn_tb_geom(
    input int geom_type,
    input int depth,
    input int width,
    input int col_mux,
    input int spare_cols,
    input int spare_rows,
    input int mirror
  );
  import "DPI-C" function void cpn_tb_macro_type(
    input int macro,
    input int macro_type
  );
  import "DPI-C" function void cpn_tb_tag(input string tag);
  import "DPI-C" function int cpn_tb_start(
    input string test,
    input int seed
  );
  import "DPI-C" function int cpn_tb_cycle(
    input  bit tp_in_ready,
    input  bit tp_out_valid,
    input  int tp_out_data,
    input  bit repair_ready,
    input  bit irq_unrepairable,
    input  bit irq_uncorrectable,
    input  bit irq_scrub_mismatch,
    output bit rst_n,
    output bit tp_in_valid,
    output int tp_in_data,
    output bit tp_out_ready,
    output bit func_traffic
  );
  import "DPI-C" function void cpn_tb_flight_in(
    input bit m_axis_tlast,
    input int m_axis_tkeep,
    input bit pready,
    input int prdata,
    input bit pslverr
  );
  import "DPI-C" function void cpn_tb_flight_out(
    output bit s_axis_tlast,
    output int s_axis_tkeep,
    output bit psel,
    output bit penable,
    output bit pwrite,
    output int paddr,
    output int pwdata,
    output int pstrb,
    output int pprot
  );
  import "DPI-C" function void cpn_tb_flight_ready_moved();
  import "DPI-C" function int cpn_tb_finish();
  import "DPI-C" function void cpn_tb_tck(
    input  bit tck_now,
    input  bit tdo,
    input  bit tdo_en,
    output bit tck,
    output bit trst_n,
    output bit tms,
    output bit tdi
  );
  import "DPI-C" function void cpn_tb_scan(
    input int node,
    input bit [31:0] scan_in,
    input bit shift,
    input bit capture,
    input bit [31:0] scan_ce,
    output bit [31:0] scan_out
  );
  import "DPI-C" function int cpn_tb_wants_wrappers(input string test);
  import "DPI-C" function void cpn_tb_wrapped(
    input int mask_low,
    input int mask_high
  );
  import "DPI-C" function void cpn_tb_wsp(
    input int node,
    input bit wsi,
    input bit select_wir,
    input bit shift_wr,
    input bit capture_wr,
    input bit update_wr,
    input bit wso
  );
  import "DPI-C" function void cpn_tb_core(
    input  int        node,
    input  bit [31:0] core_si,
    input  bit        core_shift,
    input  bit        core_capture,
    input  bit [31:0] core_ce,
    input  int        core_in,
    input  int        func_in,
    input  int        func_out
  );
  import "DPI-C" function void cpn_tb_core_now(
    input  int        node,
    output bit [31:0] core_so,
    output int        state_bits
  );
  import "DPI-C" function void cpn_tb_wrap_poll(
    output int driver,
    output int fault_0,
    output int fault_1,
    output int fault_2,
    output int fault_3
  );
  import "DPI-C" function void cpn_tb_wir_glitch(input int node);
  import "DPI-C" function void cpn_tb_wir_force_poll(
    output int node,
    output int opcode
  );
  import "DPI-C" function void cpn_tb_func(
    input int macro,
    input bit [MAX_MEM_WIDTH-1:0] rdata,
    input bit bist_active,
    output bit [REQ_BITS-1:0] req,
    output bit [ECC_BITS-1:0] ecc
  );
  import "DPI-C" function void cpn_tb_repair_word(
    input int macro,
    input bit [REPAIR_BITS-1:0] word
  );
  import "DPI-C" function void cpn_tb_voted_copies(
    input int target,
    input int index,
    input bit [VOTED_BITS-1:0] copy_a,
    input bit [VOTED_BITS-1:0] copy_b,
    input bit [VOTED_BITS-1:0] copy_c,
    input bit disagree
  );
  import "DPI-C" function void cpn_tb_voted_poll(
    output int target,
    output int index,
    output int copy,
    output int bit_index
  );
  import "DPI-C" function void cpn_tb_voted_glitch(input int macro);
  import "DPI-C" function void sram_access(
    input int macro,
    input bit en,
    input bit we,
    input int addr,
    input bit [MAX_RAW_WIDTH-1:0] wdata,
    output bit [MAX_RAW_WIDTH-1:0] rdata
  );
  import "DPI-C" function int otp_ready();
  import "DPI-C" function void otp_request(input int addr);
  import "DPI-C" function void otp_response(
    output bit valid,
    output int data
  );

  // DUT pins
  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic             [       WORD_W-1:0] tp_in_data;
  logic                                 tp_in_valid;
  logic                                 tp_in_ready;
  logic             [       WORD_W-1:0] tp_out_data;
  logic                                 tp_out_valid;
  logic                                 tp_out_ready;
  logic                                 tck = 1'b0;
  logic                                 trst_n;
  logic                                 tms;
  logic                                 tdi;
  logic                                 tdo;
  logic                                 tdo_en;
  logic                                 otp_req_valid;
  logic                                 otp_req_ready;
  logic             [             10:0] otp_req_addr;
  logic                                 otp_rsp_valid;
  logic             [       WORD_W-1:0] otp_rsp_data;
  logic             [     CHANNELS-1:0] scan_in            [ NODES];
  logic                                 scan_shift         [ NODES];
  logic                                 scan_capture       [ NODES];
  logic             [     CHANNELS-1:0] scan_ce            [ NODES];
  logic             [     CHANNELS-1:0] scan_out           [ NODES];
  logic                                 wsi                [ NODES];
  logic                                 wso                [ NODES];
  logic                                 wrstn              [ NODES];
  logic                                 select_wir         [ NODES];
  logic                                 shift_wr           [ NODES];
  logic                                 capture_wr         [ NODES];
  logic                                 update_wr          [ NODES];
  cpn_mem_req_t                         func_req           [MACROS];
  logic             [MAX_MEM_WIDTH-1:0] func_rdata         [MACROS];
  logic                                 bist_active        [MACROS];
  cpn_raw_req_t                         raw_req            [MACROS];
  logic             [MAX_RAW_WIDTH-1:0] raw_rdata          [MACROS];
  cpn_ecc_event_t                       ecc_event          [MACROS];
  cpn_repair_word_t                     repair_word        [MACROS];
  logic                                 repair_ready;
  logic                                 irq_unrepairable;
  logic                                 irq_uncorrectable;
  logic                                 irq_scrub_mismatch;

  // Flight pins
  logic             [       WORD_W-1:0] s_axis_tdata;
  logic             [              3:0] s_axis_tkeep;
  logic                                 s_axis_tlast;
  logic                                 s_axis_tvalid;
  logic                                 s_axis_tready;
  logic             [       WORD_W-1:0] m_axis_tdata;
  logic             [              3:0] m_axis_tkeep;
  logic                                 m_axis_tlast;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tready;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic             [             11:0] paddr;
  logic             [       WORD_W-1:0] pwdata;
  logic             [              3:0] pstrb;
  logic             [              2:0] pprot;
  logic                                 pready;
  logic             [       WORD_W-1:0] prdata;
  logic                                 pslverr;

  // Packet port of either build, as the harness sees it
  logic                                 port_in_ready;
  logic                                 port_out_valid;
  logic             [       WORD_W-1:0] port_out_data;

  // Core models behind the pins or the wrapper's core side
  logic             [     CHANNELS-1:0] core_scan_out      [ NODES];
  logic             [  WRAP_CHAINS-1:0] core_si            [ NODES];
  logic                                 core_shift         [ NODES];
  logic                                 core_capture       [ NODES];
  logic             [  WRAP_CHAINS-1:0] core_ce            [ NODES];
  logic             [TB_WRAP_INPUTS-1:0] func_in           [ NODES];
  logic             [TB_WRAP_INPUTS-1:0] core_in           [ NODES];
  logic             [TB_WRAP_OUTPUTS-1:0] core_out         [ NODES];
  // Outputs 0 to 2 of a wrapped core run back to the node before, so the arrays form a loop
  // although no bit depends on itself: core_out takes only core_in bits 0 to 4.
  /* verilator lint_off UNOPTFLAT */
  logic             [TB_WRAP_OUTPUTS-1:0] func_out         [ NODES];
  /* verilator lint_on UNOPTFLAT */
  logic             [TB_WRAP_OUTPUTS-1:0] core_state       [ NODES];

  // Wrapped nodes in force for this run: the configuration's set for a test that asks for
  // the wrappers, none otherwise. Set once at time zero.
  bit                                   wrap_on;
  logic             [    MAX_NODES-1:0] wrapped_now;

  // WIR opcode the harness forces on one wrapped node, node -1 for none
  int                                   wir_force_node;
  int                                   wir_force_opcode;

  // Interconnect driver and faults, set by the harness
  logic             [              4:0] wrap_driver;
  tb_fault_pkg::tb_net_fault_t          net_fault          [tb_fault_pkg::TB_NET_FAULTS];

  // Testbench state
  cpn_repair_word_t                     last_repair_word   [MACROS];
  bit                                   first_edge;

  // Copies of the voted registers, read through hierarchical references
  logic             [   VOTED_BITS-1:0] node_copy          [ NODES] [3];
  logic                                 node_disagree      [ NODES];
  logic             [   VOTED_BITS-1:0] word_copy          [MACROS] [3];
  logic                                 word_disagree      [MACROS];
  logic             [   VOTED_BITS-1:0] modified_copy      [MACROS] [3];
  logic                                 modified_disagree  [MACROS];
  logic             [   VOTED_BITS-1:0] state_copy         [MACROS] [3];
  logic                                 state_disagree     [MACROS];
  logic             [   VOTED_BITS-1:0] wir_copy           [ NODES] [3];
  logic                                 wir_disagree       [ NODES];
  int                                   voted_target;
  int                                   voted_index;
  int                                   upset_copy;
  int                                   upset_bit;

  // Both branches carry the name g_dut, so the paths below (g_dut.dut.u_core) hold in
  // either build. Names in such paths are resolved against the last branch, so the ground
  // top comes last and a flight build also compiles the ground top.
  if (CFG.build == BUILD_FLIGHT) begin : g_dut
    cpn_top_flight #(
        .CFG(CFG)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_tdata      (s_axis_tdata),
        .s_axis_tkeep      (s_axis_tkeep),
        .s_axis_tlast      (s_axis_tlast),
        .s_axis_tvalid     (s_axis_tvalid),
        .s_axis_tready     (s_axis_tready),
        .m_axis_tdata      (m_axis_tdata),
        .m_axis_tkeep      (m_axis_tkeep),
        .m_axis_tlast      (m_axis_tlast),
        .m_axis_tvalid     (m_axis_tvalid),
        .m_axis_tready     (m_axis_tready),
        .psel              (psel),
        .penable           (penable),
        .pwrite            (pwrite),
        .paddr             (paddr),
        .pwdata            (pwdata),
        .pstrb             (pstrb),
        .pprot             (pprot),
        .pready            (pready),
        .prdata            (prdata),
        .pslverr           (pslverr),
        .otp_req_valid     (otp_req_valid),
        .otp_req_ready     (otp_req_ready),
        .otp_req_addr      (otp_req_addr),
        .otp_rsp_valid     (otp_rsp_valid),
        .otp_rsp_data      (otp_rsp_data),
        .scan_in           (scan_in),
        .scan_shift        (scan_shift),
        .scan_capture      (scan_capture),
        .scan_ce           (scan_ce),
        .scan_out          (scan_out),
        .wsi               (wsi),
        .wso               (wso),
        .wrstn             (wrstn),
        .select_wir        (select_wir),
        .shift_wr          (shift_wr),
        .capture_wr        (capture_wr),
        .update_wr         (update_wr),
        .func_req          (func_req),
        .func_rdata        (func_rdata),
        .bist_active       (bist_active),
        .raw_req           (raw_req),
        .raw_rdata         (raw_rdata),
        .ecc_event         (ecc_event),
        .repair_word       (repair_word),
        .repair_ready      (repair_ready),
        .irq_unrepairable  (irq_unrepairable),
        .irq_uncorrectable (irq_uncorrectable),
        .irq_scrub_mismatch(irq_scrub_mismatch)
    );

    assign port_in_ready  = s_axis_tready;
    assign port_out_valid = m_axis_tvalid;
    assign port_out_data  = m_axis_tdata;
    assign tdo            = 1'b0;
    assign tdo_en         = 1'b0;

    // Release the reset synchronizer at time zero. From a random start it can hold
    // rst_n_sync low, which then has no falling edge when rst_n falls, and the simulator
    // would clear the flops behind it only at the first rising edge of clk. A netlist
    // run starts from unknown values and has no such scope.
`ifndef GATES
    initial begin
      force dut.u_rst_sync.stages = '1;
      release dut.u_rst_sync.stages;
    end
`endif

    // Invert s_axis_tvalid for 1 ps at every falling edge. A registered s_axis_tready does
    // not move. The value is put back by assignment, because a released variable would
    // keep the forced value.
    always @(negedge clk) begin
      logic valid_now;
      logic ready_now;
      valid_now = s_axis_tvalid;
      ready_now = s_axis_tready;
      force s_axis_tvalid = ~valid_now;
      #1;
      if (s_axis_tready !== ready_now) cpn_tb_flight_ready_moved();
      release s_axis_tvalid;
      s_axis_tvalid = valid_now;
    end
  end else begin : g_dut
    cpn_top_ground #(
        .CFG(CFG)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .tp_in_data        (tp_in_data),
        .tp_in_valid       (tp_in_valid),
        .tp_in_ready       (tp_in_ready),
        .tp_out_data       (tp_out_data),
        .tp_out_valid      (tp_out_valid),
        .tp_out_ready      (tp_out_ready),
        .tck               (tck),
        .trst_n            (trst_n),
        .tms               (tms),
        .tdi               (tdi),
        .tdo               (tdo),
        .tdo_en            (tdo_en),
        .otp_req_valid     (otp_req_valid),
        .otp_req_ready     (otp_req_ready),
        .otp_req_addr      (otp_req_addr),
        .otp_rsp_valid     (otp_rsp_valid),
        .otp_rsp_data      (otp_rsp_data),
        .scan_in           (scan_in),
        .scan_shift        (scan_shift),
        .scan_capture      (scan_capture),
        .scan_ce           (scan_ce),
        .scan_out          (scan_out),
        .wsi               (wsi),
        .wso               (wso),
        .wrstn             (wrstn),
        .select_wir        (select_wir),
        .shift_wr          (shift_wr),
        .capture_wr        (capture_wr),
        .update_wr         (update_wr),
        .func_req          (func_req),
        .func_rdata        (func_rdata),
        .bist_active       (bist_active),
        .raw_req           (raw_req),
        .raw_rdata         (raw_rdata),
        .ecc_event         (ecc_event),
        .repair_word       (repair_word),
        .repair_ready      (repair_ready),
        .irq_unrepairable  (irq_unrepairable),
        .irq_uncorrectable (irq_uncorrectable),
        .irq_scrub_mismatch(irq_scrub_mismatch)
    );

    assign port_in_ready  = tp_in_ready;
    assign port_out_valid = tp_out_valid;
    assign port_out_data  = tp_out_data;

    // Release the reset synchronizers at time zero, as in the flight top, both that of
    // the top and those of each side of the TAP's two FIFOs. A netlist run starts
    // from unknown values and has no such scopes.
`ifndef GATES
    initial begin
      force dut.u_rst_sync.stages = '1;
      force dut.u_tap.u_req_fifo.u_wr_rst_sync.stages = '1;
      force dut.u_tap.u_req_fifo.u_rd_rst_sync.stages = '1;
      force dut.u_tap.u_rsp_fifo.u_wr_rst_sync.stages = '1;
      force dut.u_tap.u_rsp_fifo.u_rd_rst_sync.stages = '1;
      release dut.u_rst_sync.stages;
      release dut.u_tap.u_req_fifo.u_wr_rst_sync.stages;
      release dut.u_tap.u_req_fifo.u_rd_rst_sync.stages;
      release dut.u_tap.u_rsp_fifo.u_wr_rst_sync.stages;
      release dut.u_tap.u_rsp_fifo.u_rd_rst_sync.stages;
    end
`endif
  end

  // Egress stream handshake of either master. A word on offer stays on offer, unchanged,
  // until it is taken, through a port abort too. Only rst_n withdraws it.
  if (CFG.build == BUILD_FLIGHT) begin : g_egress_checks
    a_egress_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
        $stable(m_axis_tlast) && $stable(m_axis_tkeep))
    else
      $error("m_axis_tvalid fell or m_axis_tdata, m_axis_tlast or m_axis_tkeep changed before %s",
             "the word was taken");

    a_egress_keep :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tkeep == 4'hF)
    else $error("m_axis_tkeep not all ones on a word on offer");
  end else begin : g_egress_checks
    a_egress_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        tp_out_valid && !tp_out_ready |=> tp_out_valid && $stable(tp_out_data))
    else $error("tp_out_valid fell or tp_out_data changed before the word was taken");
  end

  // Drive every testbench-owned pin from time zero. Both resets fall at 1 ps, and the
  // reset synchronizers are released at time zero (in g_dut), so every asynchronous reset
  // falls at 1 ps and clears its flops even where registers start from random values, as
  // silicon holds them clear from power-up. The clocks start low in their declarations,
  // which gives no clock edge at time zero.
  initial begin
    rst_n = 1'b1;
    tp_in_data = '0;
    tp_in_valid = 1'b0;
    tp_out_ready = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '1;
    s_axis_tlast = 1'b0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    first_edge = 1'b1;
    voted_target = VOTED_NONE;
    voted_index = 0;
    upset_copy = -1;
    upset_bit = 0;
    trst_n = 1'b1;
    tms = 1'b1;
    tdi = 1'b0;
    otp_req_ready = 1'b0;
    otp_rsp_valid = 1'b0;
    otp_rsp_data = '0;
    for (int k = 0; k < NODES; k++) begin
      core_scan_out[k] = '0;
      core_state[k] = '0;
    end
    wrap_driver = '0;
    wir_force_node = -1;
    wir_force_opcode = 0;
    for (int f = 0; f < tb_fault_pkg::TB_NET_FAULTS; f++) net_fault[f] = '0;
    for (int m = 0; m < MACROS; m++) begin
      func_req[m]  = '0;
      raw_rdata[m] = '0;
      ecc_event[m] = '0;
    end
    #1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  always #(CLK_HALF_PS) clk = ~clk;

  // Pass the configuration and start the test
  string test_name;
  string tag;
  int seed;
  initial begin
    cpn_tb_config(CFG_SEL, int'(CFG.build), CFG.num_nodes, CFG.bus_width, CFG.channels,
                  CFG.log_depth, CFG.num_macros, CFG.idcode);
    for (int g = 0; g < MAX_GEOM_TYPES; g++)
    cpn_tb_geom(g, CFG.geom[g].depth, CFG.geom[g].width, CFG.geom[g].col_mux,
                CFG.geom[g].spare_cols, CFG.geom[g].spare_rows, int'(CFG.geom[g].mirror));
    for (int m = 0; m < MACROS; m++) cpn_tb_macro_type(m, int'(CFG.macro_type[m]));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    wrap_on = cpn_tb_wants_wrappers(test_name) != 0;
    wrapped_now = wrap_on ? WRAPPED : '0;
    cpn_tb_wrapped(int'(wrapped_now[31:0]), int'(wrapped_now[63:32]));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("tag=%s", tag)) cpn_tb_tag(tag);
    if (cpn_tb_start(test_name, seed) != 0) $fatal(1, "unknown test %s", test_name);
  end

  // Clock-edge exchange with the C++ harness

  always @(posedge clk) begin
    bit [31:0] scan_in_bits;
    bit [31:0] scan_ce_bits;
    bit [31:0] scan_out_bits;
    bit [31:0] core_si_bits;
    bit [31:0] core_ce_bits;
    bit [31:0] core_so_bits;
    int state_word;
    int driver_word;
    int fault_word[tb_fault_pkg::TB_NET_FAULTS];
    int force_node;
    int force_opcode;
    bit [REQ_BITS-1:0] req_bits;
    bit [ECC_BITS-1:0] ecc_bits;
    bit [MAX_RAW_WIDTH-1:0] raw_bits;
    bit [MAX_MEM_WIDTH-1:0] func_bits;
    bit otp_valid_bit;
    int otp_data_word;
    bit next_rst_n;
    bit next_in_valid;
    int next_in_data;
    bit next_out_ready;
    bit func_traffic;
    bit next_tlast;
    int next_tkeep;
    bit next_psel;
    bit next_penable;
    bit next_pwrite;
    int next_paddr;
    int next_pwdata;
    int next_pstrb;
    int next_pprot;
    int done;

    // Report the watched voted register as it stands before this edge
    case (voted_target)
      VOTED_NODE_CFG:
      if (voted_index < NODES)
        cpn_tb_voted_copies(voted_target, voted_index, node_copy[voted_index][0],
                            node_copy[voted_index][1], node_copy[voted_index][2],
                            node_disagree[voted_index] === 1'b1);
      VOTED_REPAIR_WORD:
      if (voted_index < MACROS)
        cpn_tb_voted_copies(voted_target, voted_index, word_copy[voted_index][0],
                            word_copy[voted_index][1], word_copy[voted_index][2],
                            word_disagree[voted_index] === 1'b1);
      VOTED_MODIFIED:
      if (voted_index < MACROS)
        cpn_tb_voted_copies(voted_target, voted_index, modified_copy[voted_index][0],
                            modified_copy[voted_index][1], modified_copy[voted_index][2],
                            modified_disagree[voted_index] === 1'b1);
      VOTED_STATE:
      if (voted_index < MACROS)
        cpn_tb_voted_copies(voted_target, voted_index, state_copy[voted_index][0],
                            state_copy[voted_index][1], state_copy[voted_index][2],
                            state_disagree[voted_index] === 1'b1);
      VOTED_WIR:
      if (voted_index < NODES && wrapped_now[voted_index])
        cpn_tb_voted_copies(voted_target, voted_index, wir_copy[voted_index][0],
                            wir_copy[voted_index][1], wir_copy[voted_index][2],
                            wir_disagree[voted_index] === 1'b1);
      default: ;
    endcase

    // Exchange the wrapper serial ports, the wrapped cores' sides and the scan pins with the
    // core models, in the order the model takes them
    for (int k = 0; k < NODES; k++) begin
      cpn_tb_wsp(k, wsi[k] === 1'b1, select_wir[k] === 1'b1, shift_wr[k] === 1'b1,
                 capture_wr[k] === 1'b1, update_wr[k] === 1'b1, wso[k] === 1'b1);
      if (wrapped_now[k]) begin
        core_si_bits = '0;
        core_ce_bits = '0;
        core_si_bits[WRAP_CHAINS-1:0] = core_si[k];
        core_ce_bits[WRAP_CHAINS-1:0] = core_ce[k];
        cpn_tb_core(k, core_si_bits, core_shift[k] === 1'b1, core_capture[k] === 1'b1,
                    core_ce_bits, int'(core_in[k]), int'(func_in[k]), int'(func_out[k]));
      end
      scan_in_bits = '0;
      scan_ce_bits = '0;
      scan_in_bits[CHANNELS-1:0] = scan_in[k];
      scan_ce_bits[CHANNELS-1:0] = scan_ce[k];
      cpn_tb_scan(k, scan_in_bits, scan_shift[k], scan_capture[k], scan_ce_bits, scan_out_bits);
      if (!wrapped_now[k]) core_scan_out[k] <= scan_out_bits[CHANNELS-1:0];
    end

    // Serve the raw macro ports
    for (int m = 0; m < MACROS; m++) begin
      if (raw_req[m].en === 1'b1) begin
        sram_access(m, 1'b1, raw_req[m].we, int'(raw_req[m].addr), raw_req[m].wdata, raw_bits);
        raw_rdata[m] <= raw_bits;
      end
    end

    // Serve the OTP port
    if (otp_req_valid === 1'b1 && otp_req_ready) otp_request(int'(otp_req_addr));
    otp_response(otp_valid_bit, otp_data_word);
    otp_rsp_valid <= otp_valid_bit;
    otp_rsp_data  <= otp_data_word;
    otp_req_ready <= otp_ready() != 0;

    // Report repair words that changed
    for (int m = 0; m < MACROS; m++) begin
      if (first_edge || repair_word[m] !== last_repair_word[m]) begin
        cpn_tb_repair_word(m, repair_word[m]);
        last_repair_word[m] <= repair_word[m];
      end
    end
    first_edge <= 1'b0;

    // Packet port, resets and the test itself
    if (CFG.build == BUILD_FLIGHT)
      cpn_tb_flight_in(m_axis_tlast === 1'b1, int'(m_axis_tkeep), pready === 1'b1, prdata,
                       pslverr === 1'b1);
    done = cpn_tb_cycle(
      port_in_ready === 1'b1,
      port_out_valid === 1'b1,
      port_out_data,
      repair_ready === 1'b1,
      irq_unrepairable === 1'b1,
      irq_uncorrectable === 1'b1,
      irq_scrub_mismatch === 1'b1,
      next_rst_n,
      next_in_valid,
      next_in_data,
      next_out_ready,
      func_traffic
    );
    rst_n <= next_rst_n;
    if (CFG.build == BUILD_FLIGHT) begin
      cpn_tb_flight_out(next_tlast, next_tkeep, next_psel, next_penable, next_pwrite, next_paddr,
                        next_pwdata, next_pstrb, next_pprot);
      s_axis_tvalid <= next_in_valid;
      s_axis_tdata <= next_in_data;
      s_axis_tlast <= next_tlast;
      s_axis_tkeep <= 4'(next_tkeep);
      m_axis_tready <= next_out_ready;
      psel <= next_psel;
      penable <= next_penable;
      pwrite <= next_pwrite;
      paddr <= 12'(next_paddr);
      pwdata <= next_pwdata;
      pstrb <= 4'(next_pstrb);
      pprot <= 3'(next_pprot);
    end else begin
      tp_in_valid <= next_in_valid;
      tp_in_data <= next_in_data;
      tp_out_ready <= next_out_ready;
    end

    // Take the register to watch and any upset for the coming falling edge
    cpn_tb_voted_poll(voted_target, voted_index, upset_copy, upset_bit);

    // Take the wrapped core models as the edge and the test left them, since a test can
    // change a core model between the exchange above and this point
    for (int k = 0; k < NODES; k++) begin
      if (wrapped_now[k]) begin
        cpn_tb_core_now(k, core_so_bits, state_word);
        core_scan_out[k] <= core_so_bits[CHANNELS-1:0];
        core_state[k] <= TB_WRAP_OUTPUTS'(state_word);
      end
    end

    // Take the interconnect driver and faults for the coming cycle
    cpn_tb_wrap_poll(driver_word, fault_word[0], fault_word[1], fault_word[2], fault_word[3]);
    wrap_driver <= driver_word[4:0];

    // Take a WIR force for the coming falling edge
    cpn_tb_wir_force_poll(force_node, force_opcode);
    wir_force_node <= force_node;
    wir_force_opcode <= force_opcode;
    for (int f = 0; f < tb_fault_pkg::TB_NET_FAULTS; f++)
      net_fault[f] <= tb_fault_pkg::tb_net_fault_t'(fault_word[f]);

    // Functional traffic, only while a test asks for it
    for (int m = 0; m < MACROS; m++) begin
      if (func_traffic) begin
        func_bits = func_rdata[m];
        cpn_tb_func(m, func_bits, bist_active[m] === 1'b1, req_bits, ecc_bits);
        func_req[m]  <= cpn_mem_req_t'(req_bits);
        ecc_event[m] <= cpn_ecc_event_t'(ecc_bits);
      end else begin
        func_req[m]  <= '0;
        ecc_event[m] <= '0;
      end
    end

    if (done != 0) begin
      if (cpn_tb_finish() != 0) $fatal(1, "test %s failed", test_name);
      $finish;
    end
  end

  // Wrapped core models sit behind cpn_wrapper, the others on the scan pins with wso low.
  // A run without the wrappers keeps the instances but takes every node's pins bare.
  for (genvar k = 0; k < NODES; k++) begin : g_core
    if (WRAPPED[k]) begin : g_wrapped
      bit upset_open;
      logic [CHANNELS-1:0] wrapper_so;
      logic wrapper_wso;

      // Select the wrapper or the bare core model
      assign scan_out[k] = wrap_on ? wrapper_so : core_scan_out[k];
      assign wso[k] = wrap_on ? wrapper_wso : 1'b0;

      cpn_wrapper #(
          .CFG         (WRAP_CFG),
          .SAFE_INPUTS (TB_WRAP_SAFE_INPUTS),
          .SAFE_OUTPUTS(TB_WRAP_SAFE_OUTPUTS)
      ) u_wrapper (
          .clk         (clk),
          .wrstn       (wrstn[k]),
          .wsi         (wsi[k]),
          .wso         (wrapper_wso),
          .select_wir  (select_wir[k]),
          .shift_wr    (shift_wr[k]),
          .capture_wr  (capture_wr[k]),
          .update_wr   (update_wr[k]),
          .wp_si       (scan_in[k]),
          .wp_so       (wrapper_so),
          .wp_shift    (scan_shift[k]),
          .wp_capture  (scan_capture[k]),
          .wp_ce       (scan_ce[k]),
          .core_si     (core_si[k]),
          .core_so     (core_scan_out[k][WRAP_CHAINS-1:0]),
          .core_shift  (core_shift[k]),
          .core_capture(core_capture[k]),
          .core_ce     (core_ce[k]),
          .func_in     (func_in[k]),
          .core_in     (core_in[k]),
          .core_out    (core_out[k]),
          .func_out    (func_out[k])
      );

      tb_core_func #(
          .INPUTS (TB_WRAP_INPUTS),
          .OUTPUTS(TB_WRAP_OUTPUTS)
      ) u_core_func (
          .core_in   (core_in[k]),
          .state_bits(core_state[k]),
          .core_out  (core_out[k])
      );

      // Voted WIR copies. An upset inverts one bit of one copy from the falling edge for a
      // quarter cycle, and no pin of the wrapper's core or functional side may move then.
      assign wir_copy[k][0] = VOTED_BITS'(u_wrapper.u_wir.u_update.copy_a);
      assign wir_copy[k][1] = VOTED_BITS'(u_wrapper.u_wir.u_update.copy_b);
      assign wir_copy[k][2] = VOTED_BITS'(u_wrapper.u_wir.u_update.copy_c);
      assign wir_disagree[k] = u_wrapper.u_wir.u_update.disagree;

      always @(func_out[k] or core_in[k] or core_shift[k] or core_capture[k] or core_ce[k] or
               scan_out[k] or wso[k]) begin
        if (upset_open) cpn_tb_wir_glitch(k);
      end

      always @(negedge clk) begin
        if (voted_target == VOTED_WIR && voted_index == k && upset_copy >= 0) begin
          logic [WIR_W-1:0] upset_value;
          upset_open = 1'b1;
          upset_value = wir_copy[k][upset_copy][WIR_W-1:0] ^ (WIR_W'(1) << (upset_bit % WIR_W));
          case (upset_copy)
            0: force u_wrapper.u_wir.u_update.copy_a = upset_value;
            1: force u_wrapper.u_wir.u_update.copy_b = upset_value;
            default: force u_wrapper.u_wir.u_update.copy_c = upset_value;
          endcase
          #(CLK_HALF_PS / 2);
          case (upset_copy)
            0: release u_wrapper.u_wir.u_update.copy_a;
            1: release u_wrapper.u_wir.u_update.copy_b;
            default: release u_wrapper.u_wir.u_update.copy_c;
          endcase
          #1;
          upset_open = 1'b0;
        end
      end

      // Leave the wrapper in another instruction: all three copies forced over one rising
      // edge, which reloads them from their own majority. The WIR's own check that the
      // instruction changes only on update_wr is off for that edge, since the force breaks
      // it on purpose.
      always @(negedge clk) begin
        if (wir_force_node == k) begin
          logic [WIR_W-1:0] force_value;
          force_value = WIR_W'(wir_force_opcode);
          $assertoff(0, u_wrapper.u_wir);
          force u_wrapper.u_wir.u_update.copy_a = force_value;
          force u_wrapper.u_wir.u_update.copy_b = force_value;
          force u_wrapper.u_wir.u_update.copy_c = force_value;
          @(negedge clk);
          release u_wrapper.u_wir.u_update.copy_a;
          release u_wrapper.u_wir.u_update.copy_b;
          release u_wrapper.u_wir.u_update.copy_c;
          $asserton(0, u_wrapper.u_wir);
        end
      end
    end else begin : g_bare
      assign scan_out[k] = core_scan_out[k];
      assign wso[k] = 1'b0;
      assign core_si[k] = '0;
      assign core_shift[k] = 1'b0;
      assign core_capture[k] = 1'b0;
      assign core_ce[k] = '0;
      assign core_in[k] = '0;
      assign core_out[k] = '0;
      assign func_out[k] = '0;
      assign wir_copy[k][0] = '0;
      assign wir_copy[k][1] = '0;
      assign wir_copy[k][2] = '0;
      assign wir_disagree[k] = 1'b0;
    end
  end

  tb_interconnect #(
      .NODES   (NODES),
      .WRAPPED (WRAPPED),
      .INPUTS  (TB_WRAP_INPUTS),
      .OUTPUTS (TB_WRAP_OUTPUTS),
      .DRIVEN  (5),
      .UPSTREAM(3),
      .FAULTS  (tb_fault_pkg::TB_NET_FAULTS)
  ) u_interconnect (
      .func_out(func_out),
      .driver  (wrap_driver),
      .fault   (net_fault),
      .func_in (func_in)
  );

  // Voted copies of every node. An upset inverts one bit of one copy from the falling edge
  // for a quarter cycle. Released, the copy keeps the inverted bit until the next rising
  // edge reloads it from the majority.
  for (genvar k = 0; k < NODES; k++) begin : g_node_voted
    cpn_node_cfg_t upset_value;

    assign node_copy[k][0]  = VOTED_BITS'(g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_a);
    assign node_copy[k][1]  = VOTED_BITS'(g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_b);
    assign node_copy[k][2]  = VOTED_BITS'(g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_c);
    assign node_disagree[k] = g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.disagree;

    always @(negedge clk) begin
      if (voted_target == VOTED_NODE_CFG && voted_index == k && upset_copy >= 0) begin
        upset_value = cpn_node_cfg_t'(node_copy[k][upset_copy][NODE_CFG_BITS-1:0] ^
                                      (NODE_CFG_BITS'(1) << (upset_bit % NODE_CFG_BITS)));
        case (upset_copy)
          0: force g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_a = upset_value;
          1: force g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_b = upset_value;
          default: force g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_c = upset_value;
        endcase
        #(CLK_HALF_PS / 2);
        case (upset_copy)
          0: release g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_a;
          1: release g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_b;
          default: release g_dut.dut.u_core.u_scan_net.g_node[k].u_node.u_cfg.copy_c;
        endcase
      end
    end
  end

  // Voted copies of every macro: repair word, modified flag and spare state
  for (genvar m = 0; m < MACROS; m++) begin : g_macro_voted
    cpn_repair_word_t upset_word;
    logic upset_modified;
    logic [STATE_BITS-1:0] upset_state;
    bit upset_open;

    assign word_copy[m][0] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a);
    assign word_copy[m][1] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b);
    assign word_copy[m][2] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c);
    assign word_disagree[m] = g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.disagree;
    assign modified_copy[m][0] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_a);
    assign modified_copy[m][1] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_b);
    assign modified_copy[m][2] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_c);
    assign modified_disagree[m] = g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.disagree;
    assign state_copy[m][0] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_a);
    assign state_copy[m][1] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_b);
    assign state_copy[m][2] = VOTED_BITS'(g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_c);
    assign state_disagree[m] = g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.disagree;

    // Report any move of the port while a copy is upset
    always @(repair_word[m]) begin
      if (upset_open) cpn_tb_voted_glitch(m);
    end

    always @(negedge clk) begin
      if (voted_target inside {VOTED_REPAIR_WORD, VOTED_MODIFIED, VOTED_STATE} &&
          voted_index == m && upset_copy >= 0) begin
        upset_open = 1'b1;
        case (voted_target)
          VOTED_REPAIR_WORD: begin
            upset_word = cpn_repair_word_t'(word_copy[m][upset_copy][REPAIR_BITS-1:0] ^
                                            (REPAIR_BITS'(1) << (upset_bit % REPAIR_BITS)));
            case (upset_copy)
              0: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a = upset_word;
              1: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b = upset_word;
              default: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c = upset_word;
            endcase
            #(CLK_HALF_PS / 2);
            case (upset_copy)
              0: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a;
              1: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b;
              default: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c;
            endcase
          end
          VOTED_MODIFIED: begin
            upset_modified = ~modified_copy[m][upset_copy][0];
            case (upset_copy)
              0: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_a = upset_modified;
              1: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_b = upset_modified;
              default: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_c = upset_modified;
            endcase
            #(CLK_HALF_PS / 2);
            case (upset_copy)
              0: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_a;
              1: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_b;
              default: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_modified_reg.copy_c;
            endcase
          end
          VOTED_STATE: begin
            upset_state = state_copy[m][upset_copy][STATE_BITS-1:0] ^
                          (STATE_BITS'(1) << (upset_bit % STATE_BITS));
            case (upset_copy)
              0: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_a = upset_state;
              1: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_b = upset_state;
              default: force g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_c = upset_state;
            endcase
            #(CLK_HALF_PS / 2);
            case (upset_copy)
              0: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_a;
              1: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_b;
              default: release g_dut.dut.u_core.g_wrap[m].u_wrap.u_state_reg.copy_c;
            endcase
          end
          default: ;
        endcase
        #1;
        upset_open = 1'b0;
      end
    end
  end

  // Repair, scrub and soft-repair hooks of the top-level tests
`include "dv/tb/tb_top_repair.svh"

  // TCK generator, run by the harness every half period
  initial begin
    #(TCK_HALF_PS / 2);
    forever begin
      bit next_tck;
      bit next_trst_n;
      bit next_tms;
      bit next_tdi;
      #(TCK_HALF_PS);
      cpn_tb_tck(tck, tdo === 1'b1, tdo_en === 1'b1, next_tck, next_trst_n, next_tms, next_tdi);
      tck = next_tck;
      trst_n = next_trst_n;
      tms = next_tms;
      tdi = next_tdi;
    end
  end

endmodule
