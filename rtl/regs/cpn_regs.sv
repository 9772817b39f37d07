// Register file

module cpn_regs
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                           clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  cpn_reg_req_t                   reg_req,
    output cpn_reg_rsp_t                   reg_rsp,
    output logic                           resp_rs_en,
    output logic         [            4:0] resp_t,
    output cpn_dest_e                      result_route,
    output cpn_src_e                       net_owner,
    output logic                           port_abort,
    output logic         [           31:0] scrub_interval,
    output logic                           scrub_interval_lowered,
    output logic         [            7:0] soft_threshold,
    input  logic                           repair_ready,
    input  logic         [            1:0] boot_status,
    input  logic                           net_drained,
    input  logic                           net_lbist_run,
    input  logic         [MAX_ENGINES-1:0] mbist_busy,
    input  logic         [  MAX_NODES-1:0] sticky_fail,
    input  logic         [  MAX_NODES-1:0] wrapper_error,
    input  logic         [      SEQ_W-1:0] expected_seq_port,
    input  logic         [      SEQ_W-1:0] expected_seq_mbx,
    // Codes without a cause are never pulsed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [           15:0] err_pulse,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           mbx_overflow,
    input  logic                           ev_unrepairable,
    input  logic                           ev_uncorrectable,
    input  logic                           ev_scrub_mismatch,
    input  logic                           scrub_busy,
    input  logic                           scrub_pass_end,
    input  logic                           scrub_pass_bad,
    input  logic                           image_applied,
    input  logic         [    MACRO_W-1:0] scrub_restored_macro,
    input  logic                           soft_event,
    input  logic                           soft_dropped,
    input  logic         [      MACRO_W:0] soft_lost_count,
    input  logic                           soft_added,
    input  logic                           soft_already,
    input  logic                           soft_no_spare,
    input  logic         [    MACRO_W-1:0] soft_macro,
    input  logic         [           11:0] soft_col,
    output logic                           irq_unrepairable,
    output logic                           irq_uncorrectable,
    output logic                           irq_scrub_mismatch,
    output logic         [     WORD_W-1:0] status_word,
    output logic                           rb_valid,
    input  logic                           rb_ready,
    output cpn_rb_req_t                    rb_req,
    input  logic                           rb_rsp_valid,
    input  cpn_rb_rsp_t                    rb_rsp,
    output logic                           mbx_valid,
    input  logic                           mbx_ready,
    output logic         [     WORD_W-1:0] mbx_data,
    output logic                           mbx_last,
    input  logic                           mbx_rsp_valid,
    output logic                           mbx_rsp_ready,
    input  logic         [     WORD_W-1:0] mbx_rsp_data,
    input  logic                           mbx_rsp_last
);

  localparam int OFFSET_W = REG_ADDR_W - 2;

  typedef logic [OFFSET_W-1:0] offset_t;

  // Word offsets
  localparam offset_t REG_ID = 'h00;
  localparam offset_t REG_CTRL = 'h01;
  localparam offset_t REG_SCRUB_INTERVAL = 'h02;
  localparam offset_t REG_SOFT_THRESHOLD = 'h03;
  localparam offset_t REG_PORT_CTRL = 'h04;
  localparam offset_t REG_STATUS = 'h05;
  localparam offset_t REG_STICKY_LO = 'h06;
  localparam offset_t REG_STICKY_HI = 'h07;
  localparam offset_t REG_SEQ = 'h08;
  localparam offset_t REG_MBIST_BUSY = 'h09;
  localparam offset_t REG_WRAP_ERR_LO = 'h0A;
  localparam offset_t REG_WRAP_ERR_HI = 'h0B;
  localparam offset_t REG_IRQ_STATUS = 'h0C;
  localparam offset_t REG_IRQ_ENABLE = 'h0D;
  localparam offset_t REG_ERR_BASE = 'h10;
  localparam offset_t REG_REPAIR_SEL = 'h20;
  localparam offset_t REG_REPAIR_FLAGS = 'h21;
  localparam offset_t REG_REPAIR_LO = 'h22;
  localparam offset_t REG_REPAIR_HI = 'h23;
  localparam offset_t REG_MBX_IN_DATA = 'h28;
  localparam offset_t REG_MBX_IN_CTRL = 'h29;
  localparam offset_t REG_MBX_IN_STATUS = 'h2A;
  localparam offset_t REG_MBX_OUT_DATA = 'h2C;
  localparam offset_t REG_MBX_OUT_STATUS = 'h2D;
  localparam offset_t REG_SCRUB_STATUS = 'h30;
  localparam offset_t REG_SCRUB_MISMATCH = 'h31;
  localparam offset_t REG_SOFT_STATUS = 'h32;
  localparam offset_t REG_SOFT_COUNTS = 'h33;
  localparam offset_t REG_ECC_EVENTS = 'h34;
  localparam offset_t REG_ECC_LOST = 'h35;

  // CTRL fields
  localparam int CTRL_RS_BIT = 0;
  localparam int CTRL_T_LSB = 4;
  localparam int CTRL_T_W = 5;
  localparam int CTRL_ROUTE_BIT = 12;
  localparam int CTRL_OWNER_BIT = 13;
  localparam logic [CTRL_T_W-1:0] RESET_T = 5'd16;
  localparam logic [CTRL_T_W-1:0] MAX_T = 5'd16;

  // Interrupt bits
  localparam int IRQ_W = 3;
  localparam int IRQ_UNREPAIRABLE = 0;
  localparam int IRQ_UNCORRECTABLE = 1;
  localparam int IRQ_SCRUB_MISMATCH = 2;

  // Error counters, one per cause code from HEADER to ABORTED
  localparam int FIRST_CAUSE = int'(CAUSE_HEADER);
  localparam int LAST_CAUSE = int'(CAUSE_ABORTED);
  localparam int COUNT_W = 16;

  localparam logic [1:0] REPAIR_NO_MACRO = 2'd3;

  // Scrub outcomes in SCRUB_STATUS.LAST
  localparam logic [1:0] PASS_NONE = 2'd0;
  localparam logic [1:0] PASS_CLEAN = 2'd1;
  localparam logic [1:0] PASS_BAD = 2'd2;
  localparam int PASSES_W = 16;
  localparam int MISMATCH_W = 16;
  localparam int SOFT_COUNT_W = 8;
  localparam int ECC_COUNT_W = 32;
  localparam int MBX_OUT_OVERFLOW_BIT = 31;
  localparam logic IS_FLIGHT = (CFG.build == BUILD_FLIGHT);

  offset_t offset;
  logic    do_write;
  logic    do_read;

  assign offset   = reg_req.addr[REG_ADDR_W-1:2];
  assign do_write = reg_req.valid && reg_req.write;
  assign do_read  = reg_req.valid && !reg_req.write;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  logic                resp_rs_q;
  logic [CTRL_T_W-1:0] resp_t_q;
  logic                route_q;
  logic                owner_q;
  logic                abort_q;
  logic [        31:0] scrub_q;
  logic [         7:0] threshold_q;
  logic [CTRL_T_W-1:0] write_t;
  logic                ctrl_bad;

  assign write_t  = reg_req.wdata[CTRL_T_LSB+:CTRL_T_W];
  assign ctrl_bad = (write_t == '0) || (write_t > MAX_T);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_rs_q <= 1'b0;
      resp_t_q <= RESET_T;
      route_q <= 1'b0;
      owner_q <= 1'b0;
      abort_q <= 1'b0;
      scrub_q <= '0;
      threshold_q <= '0;
    end else if (do_write) begin
      case (offset)
        REG_CTRL: begin
          if (!ctrl_bad) begin
            resp_rs_q <= reg_req.wdata[CTRL_RS_BIT];
            resp_t_q  <= write_t;
            route_q   <= reg_req.wdata[CTRL_ROUTE_BIT];
            owner_q   <= reg_req.wdata[CTRL_OWNER_BIT];
          end
        end
        REG_SCRUB_INTERVAL: scrub_q <= reg_req.wdata;
        REG_SOFT_THRESHOLD: threshold_q <= reg_req.wdata[7:0];
        REG_PORT_CTRL: abort_q <= reg_req.wdata[0];
        default: ;
      endcase
    end
  end

  assign resp_rs_en = IS_FLIGHT || resp_rs_q;
  assign resp_t = resp_t_q;
  assign result_route = cpn_dest_e'(route_q);
  assign net_owner = cpn_src_e'(owner_q);
  assign port_abort = abort_q;
  assign scrub_interval = scrub_q;

  // Flag a write that lowers a running interval, which restarts the scrub's count
  assign scrub_interval_lowered = do_write && offset == REG_SCRUB_INTERVAL &&
      reg_req.wdata != '0 && scrub_q != '0 && reg_req.wdata < scrub_q;
  assign soft_threshold = threshold_q;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_q;

  assign irq_events = {ev_scrub_mismatch, ev_uncorrectable, ev_unrepairable};
  assign irq_clear = (do_write && offset == REG_IRQ_STATUS) ? reg_req.wdata[IRQ_W-1:0] : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_events;
  assign irq_enable_next = (do_write && offset == REG_IRQ_ENABLE) ?
      reg_req.wdata[IRQ_W-1:0] : irq_enable_q;

  // Register the outputs from the next values to keep them glitch free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= '0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= irq_status_next & irq_enable_next;
    end
  end

  assign irq_unrepairable   = irq_q[IRQ_UNREPAIRABLE];
  assign irq_uncorrectable  = irq_q[IRQ_UNCORRECTABLE];
  assign irq_scrub_mismatch = irq_q[IRQ_SCRUB_MISMATCH];

  // ---------------------------------------------------------------------------
  // Error counters
  // ---------------------------------------------------------------------------

  // Sized to every value of the 4-bit cause so the read index stays inside
  logic [COUNT_W-1:0] err_count[16];

  for (genvar c = 0; c < 16; c++) begin : g_err
    if (c < FIRST_CAUSE || c > LAST_CAUSE) begin : g_none
      assign err_count[c] = '0;
    end else begin : g_count
      logic clear;
      logic [COUNT_W-1:0] base;

      // Clear first, then count the event of the same cycle
      assign clear = do_write && (offset == REG_ERR_BASE + offset_t'(c));
      assign base  = clear ? '0 : err_count[c];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) err_count[c] <= '0;
        else if (err_pulse[c] && base != '1) err_count[c] <= base + 1'b1;
        else err_count[c] <= base;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Repair-register read
  // ---------------------------------------------------------------------------

  logic             [       MACRO_W-1:0] repair_macro;
  logic                                  repair_busy;
  logic                                  repair_done;
  logic                                  repair_modified;
  logic                                  repair_disagree;
  logic             [MAX_SPARE_COLS-1:0] repair_pending;
  logic             [MAX_SPARE_COLS-1:0] repair_aged;
  logic             [               1:0] repair_status;
  cpn_repair_word_t                      repair_word;
  logic                                  repair_start;
  logic                                  repair_bad_macro;
  logic                                  repair_answer;

  assign repair_start = do_write && (offset == REG_REPAIR_SEL) && !repair_busy;
  assign repair_bad_macro = (32'(reg_req.wdata[MACRO_W-1:0]) >= CFG.num_macros);
  assign repair_answer = repair_busy && !rb_valid && rb_rsp_valid && rb_rsp.src == RB_SRC_REGS &&
      rb_rsp.op == RB_READ && rb_rsp.macro == repair_macro;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_macro <= '0;
      repair_busy <= 1'b0;
      repair_done <= 1'b0;
      repair_modified <= 1'b0;
      repair_disagree <= 1'b0;
      repair_pending <= '0;
      repair_aged <= '0;
      repair_status <= '0;
      repair_word <= '0;
      rb_valid <= 1'b0;
    end else begin
      if (rb_valid && rb_ready) rb_valid <= 1'b0;

      if (repair_start) begin
        repair_macro <= reg_req.wdata[MACRO_W-1:0];
        repair_modified <= 1'b0;
        repair_disagree <= 1'b0;
        repair_pending <= '0;
        repair_aged <= '0;
        repair_word <= '0;
        if (repair_bad_macro) begin
          repair_done   <= 1'b1;
          repair_status <= REPAIR_NO_MACRO;
        end else begin
          repair_done <= 1'b0;
          repair_busy <= 1'b1;
          repair_status <= '0;
          rb_valid <= 1'b1;
        end
      end

      if (repair_answer) begin
        repair_busy <= 1'b0;
        repair_done <= 1'b1;
        repair_modified <= rb_rsp.modified;
        repair_disagree <= rb_rsp.disagree;
        repair_pending <= rb_rsp.pending;
        repair_aged <= rb_rsp.aged;
        repair_status <= rb_rsp.status;
        repair_word <= rb_rsp.word;
      end
    end
  end

  assign rb_req = '{op: RB_READ, src: RB_SRC_REGS, macro: repair_macro, io: '0, word: '0};

  // ---------------------------------------------------------------------------
  // Scrub and soft-repair status
  // ---------------------------------------------------------------------------

  logic [             1:0] scrub_last;
  logic [    PASSES_W-1:0] scrub_passes;
  logic [  MISMATCH_W-1:0] mismatch_count;
  logic [     MACRO_W-1:0] mismatch_first;
  logic [  MISMATCH_W-1:0] mismatch_base;
  logic                    mismatch_clear;
  logic                    no_spare_flag;
  logic [     MACRO_W-1:0] no_spare_macro;
  logic [            11:0] no_spare_col;
  logic                    soft_counts_clear;
  logic [SOFT_COUNT_W-1:0] soft_count        [4];
  logic [             3:0] soft_count_event;
  logic                    events_clear;
  logic                    lost_clear;
  logic [ ECC_COUNT_W-1:0] ecc_events;
  logic [ ECC_COUNT_W-1:0] ecc_lost;
  logic [ ECC_COUNT_W-1:0] events_base;
  logic [ ECC_COUNT_W-1:0] lost_base;
  logic [   ECC_COUNT_W:0] lost_sum;

  assign mismatch_clear = do_write && offset == REG_SCRUB_MISMATCH;
  assign soft_counts_clear = do_write && offset == REG_SOFT_COUNTS;
  assign events_clear = do_write && offset == REG_ECC_EVENTS;
  assign lost_clear = do_write && offset == REG_ECC_LOST;

  // Count passes and keep the outcome of the last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_last   <= PASS_NONE;
      scrub_passes <= '0;
    end else if (scrub_pass_end) begin
      scrub_last <= scrub_pass_bad ? PASS_BAD : PASS_CLEAN;
      if (scrub_passes != '1) scrub_passes <= scrub_passes + 1'b1;
    end
  end

  // Count applied RESTOREs after a clear of the same cycle, and keep the first
  assign mismatch_base = mismatch_clear ? '0 : mismatch_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_count <= '0;
      mismatch_first <= '0;
    end else begin
      mismatch_count <= mismatch_base;
      if (mismatch_clear) mismatch_first <= '0;
      if (ev_scrub_mismatch) begin
        if (mismatch_base != '1) mismatch_count <= mismatch_base + 1'b1;
        if (mismatch_base == '0) mismatch_first <= scrub_restored_macro;
      end
    end
  end

  // Keep the last "no spare" answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_spare_flag  <= 1'b0;
      no_spare_macro <= '0;
      no_spare_col   <= '0;
    end else begin
      if (do_write && offset == REG_SOFT_STATUS && reg_req.wdata[0]) no_spare_flag <= 1'b0;
      if (soft_no_spare) begin
        no_spare_flag  <= 1'b1;
        no_spare_macro <= soft_macro;
        no_spare_col   <= soft_col;
      end
    end
  end

  // Saturating answer and drop counts
  assign soft_count_event = {soft_dropped, soft_no_spare, soft_already, soft_added};

  for (genvar k = 0; k < 4; k++) begin : g_soft_count
    logic [SOFT_COUNT_W-1:0] base;

    assign base = soft_counts_clear ? '0 : soft_count[k];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) soft_count[k] <= '0;
      else if (soft_count_event[k] && base != '1) soft_count[k] <= base + 1'b1;
      else soft_count[k] <= base;
    end
  end

  // Events taken and events lost, both stopping at the top
  assign events_base = events_clear ? '0 : ecc_events;
  assign lost_base = lost_clear ? '0 : ecc_lost;
  assign lost_sum = {1'b0, lost_base} + (ECC_COUNT_W + 1)'(soft_lost_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_events <= '0;
      ecc_lost   <= '0;
    end else begin
      if (soft_event && events_base != '1) ecc_events <= events_base + 1'b1;
      else ecc_events <= events_base;
      ecc_lost <= lost_sum[ECC_COUNT_W] ? '1 : lost_sum[ECC_COUNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Mailbox
  // ---------------------------------------------------------------------------

  logic                     in_push;
  logic                     in_offer;
  logic                     in_clear;
  logic                     in_error;
  logic [  MBX_LEVEL_W-1:0] in_level;
  logic                     in_busy;
  logic                     in_overrun;
  logic                     out_pop;
  logic                     out_empty;
  logic                     out_pop_valid;
  logic [       WORD_W-1:0] out_pop_data;
  logic [  MBX_LEVEL_W-1:0] out_level;
  logic [MBX_PACKETS_W-1:0] out_packets;
  logic                     out_dropped;
  logic                     overflow_q;
  logic                     overflow_clear;

  assign in_push  = do_write && (offset == REG_MBX_IN_DATA);
  assign in_offer = do_write && (offset == REG_MBX_IN_CTRL) && reg_req.wdata[0];
  assign in_clear = do_write && (offset == REG_MBX_IN_CTRL) && reg_req.wdata[1];
  assign out_pop  = do_read && (offset == REG_MBX_OUT_DATA);

  cpn_mailbox u_mailbox (
      .clk(clk),
      .rst_n(rst_n),
      .in_push(in_push),
      .in_push_data(reg_req.wdata),
      .in_offer(in_offer),
      .in_clear(in_clear),
      .in_error(in_error),
      .in_level(in_level),
      .in_busy(in_busy),
      .in_overrun(in_overrun),
      .mbx_valid(mbx_valid),
      .mbx_ready(mbx_ready),
      .mbx_data(mbx_data),
      .mbx_last(mbx_last),
      .mbx_rsp_valid(mbx_rsp_valid),
      .mbx_rsp_ready(mbx_rsp_ready),
      .mbx_rsp_data(mbx_rsp_data),
      .mbx_rsp_last(mbx_rsp_last),
      .out_pop(out_pop),
      .out_empty(out_empty),
      .out_pop_valid(out_pop_valid),
      .out_pop_data(out_pop_data),
      .out_level(out_level),
      .out_packets(out_packets),
      .out_dropped(out_dropped)
  );

  // Hold the overflow flag until software clears it
  assign overflow_clear = do_write && (offset == REG_MBX_OUT_STATUS) &&
      reg_req.wdata[MBX_OUT_OVERFLOW_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) overflow_q <= 1'b0;
    else overflow_q <= (overflow_q && !overflow_clear) || out_dropped || mbx_overflow;
  end

  // ---------------------------------------------------------------------------
  // Read data and responses
  // ---------------------------------------------------------------------------

  assign status_word = {
    24'd0,
    |wrapper_error,
    net_lbist_run,
    overflow_q,
    |mbist_busy,
    net_drained,
    boot_status,
    repair_ready
  };

  logic [WORD_W-1:0] read_data;
  logic              known;
  logic              err_offset;
  logic              access_error;

  assign err_offset = offset > REG_ERR_BASE && offset <= REG_ERR_BASE + offset_t'(LAST_CAUSE);

  always_comb begin
    read_data = '0;
    known = 1'b1;
    case (offset)
      REG_ID: read_data = CFG.idcode;
      REG_CTRL: begin
        read_data[CTRL_RS_BIT] = resp_rs_en;
        read_data[CTRL_T_LSB+:CTRL_T_W] = resp_t_q;
        read_data[CTRL_ROUTE_BIT] = route_q;
        read_data[CTRL_OWNER_BIT] = owner_q;
      end
      REG_SCRUB_INTERVAL: read_data = scrub_q;
      REG_SOFT_THRESHOLD: read_data[7:0] = threshold_q;
      REG_PORT_CTRL: read_data[0] = abort_q;
      REG_STATUS: read_data = status_word;
      REG_STICKY_LO: read_data = sticky_fail[31:0];
      REG_STICKY_HI: read_data = sticky_fail[63:32];
      REG_SEQ: read_data = {expected_seq_mbx, expected_seq_port};
      REG_MBIST_BUSY: read_data[MAX_ENGINES-1:0] = mbist_busy;
      REG_WRAP_ERR_LO: read_data = wrapper_error[31:0];
      REG_WRAP_ERR_HI: read_data = wrapper_error[63:32];
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      REG_REPAIR_SEL: read_data[MACRO_W-1:0] = repair_macro;
      REG_REPAIR_FLAGS: begin
        read_data[0] = repair_done;
        read_data[1] = repair_modified;
        read_data[2] = repair_disagree;
        read_data[3] = repair_busy;
        read_data[5:4] = repair_status;
        read_data[8+:MAX_SPARE_COLS] = repair_pending;
        read_data[12+:MAX_SPARE_COLS] = repair_aged;
      end
      REG_REPAIR_LO: read_data = repair_word[31:0];
      REG_REPAIR_HI: read_data = repair_word[63:32];
      REG_MBX_IN_DATA: ;
      REG_MBX_IN_CTRL: ;
      REG_MBX_IN_STATUS: begin
        read_data[MBX_LEVEL_W-1:0] = in_level;
        read_data[16] = in_busy;
        read_data[17] = in_overrun;
      end
      REG_MBX_OUT_DATA: ;
      REG_MBX_OUT_STATUS: begin
        read_data[MBX_LEVEL_W-1:0] = out_level;
        read_data[16+:MBX_PACKETS_W] = out_packets;
        read_data[MBX_OUT_OVERFLOW_BIT] = overflow_q;
      end
      REG_SCRUB_STATUS: begin
        read_data[0] = scrub_busy;
        read_data[2:1] = scrub_last;
        read_data[3] = IS_FLIGHT && image_applied;
        read_data[31:16] = scrub_passes;
      end
      REG_SCRUB_MISMATCH: begin
        read_data[15:0] = mismatch_count;
        read_data[16+:MACRO_W] = mismatch_first;
      end
      REG_SOFT_STATUS: begin
        read_data[0] = no_spare_flag;
        read_data[4+:MACRO_W] = no_spare_macro;
        read_data[27:16] = no_spare_col;
      end
      REG_SOFT_COUNTS: begin
        read_data = {soft_count[3], soft_count[2], soft_count[1], soft_count[0]};
      end
      REG_ECC_EVENTS: read_data = ecc_events;
      REG_ECC_LOST: read_data = ecc_lost;
      default: begin
        if (err_offset) begin
          read_data[COUNT_W-1:0] = err_count[4'(offset-REG_ERR_BASE)];
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  // Name the offsets that take writes, so that a register missing here
  // refuses writes rather than taking them without an error
  logic writable;

  assign writable = err_offset || offset inside {REG_CTRL, REG_SCRUB_INTERVAL, REG_SOFT_THRESHOLD,
      REG_PORT_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_REPAIR_SEL, REG_MBX_IN_DATA,
      REG_MBX_IN_CTRL, REG_MBX_OUT_STATUS, REG_SCRUB_MISMATCH, REG_SOFT_STATUS, REG_SOFT_COUNTS,
      REG_ECC_EVENTS, REG_ECC_LOST};

  // Flag refused accesses
  always_comb begin
    access_error = !known;
    if (do_write && !writable) access_error = 1'b1;
    if (do_write && offset == REG_CTRL && ctrl_bad) access_error = 1'b1;
    if (do_write && offset == REG_REPAIR_SEL && repair_busy) access_error = 1'b1;
    if (in_error) access_error = 1'b1;
    if (out_pop && out_empty) access_error = 1'b1;
  end

  // Answer in the next cycle, or after the RAM read for a pop
  logic pop_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp  <= '0;
      pop_wait <= 1'b0;
    end else begin
      reg_rsp.valid <= 1'b0;
      pop_wait <= 1'b0;
      if (reg_req.valid && out_pop && !out_empty) begin
        pop_wait <= 1'b1;
      end else if (reg_req.valid) begin
        reg_rsp <= '{valid: 1'b1, error: access_error, rdata: do_read ? read_data : '0};
      end
      if (pop_wait) begin
        reg_rsp <= '{valid: 1'b1, error: 1'b0, rdata: out_pop_data};
      end
    end
  end

  // Protocol checks
  logic pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 1'b0;
    else if (reg_req.valid) pending <= 1'b1;
    else if (reg_rsp.valid) pending <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |-> !pending)
  else $error("cpn_regs: request before the previous response");

  assert property (@(posedge clk) disable iff (!rst_n) pop_wait |-> out_pop_valid)
  else $error("cpn_regs: mailbox pop returned no data");

  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=> rb_valid)
  else $error("cpn_regs: repair-bus request withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> repair_busy)
  else $error("cpn_regs: repair-bus request outside a read");

  assert property (@(posedge clk) disable iff (!rst_n) ev_scrub_mismatch |-> scrub_busy)
  else $error("cpn_regs: scrub mismatch outside a pass");

  assert property (@(posedge clk) disable iff (!rst_n)
      ev_scrub_mismatch && !mismatch_clear && mismatch_count != '1 |=>
      mismatch_count == $past(
      mismatch_count
  ) + 1'b1)
  else $error("cpn_regs: applied RESTORE not counted");

endmodule
