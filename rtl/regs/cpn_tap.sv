// TAP controller with register access

module cpn_tap
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic         tck,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic         trst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         tms,
    input  logic         tdi,
    output logic         tdo,
    output logic         tdo_en,
    input  logic         clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output cpn_reg_req_t reg_req,
    input  cpn_reg_rsp_t reg_rsp
);

  localparam int IR_W = 4;
  localparam int IDCODE_W = 32;
  localparam int REG_DR_W = 46;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REG_ACCESS = 4'h8;

  // Register-access data register fields
  localparam int DR_DATA_LSB = 0;
  localparam int DR_ADDR_LSB = 32;
  localparam int DR_WRITE_BIT = 44;
  localparam int DR_REQUEST_BIT = 45;
  localparam int DR_DONE_BIT = 32;
  localparam int DR_ERROR_BIT = 33;
  localparam int DR_LOST_BIT = 34;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE    = 4'hC,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'hE,
    SHIFT_IR         = 4'hA,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hB,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hD
  } tap_state_e;

  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [WORD_W-1:0]     wdata;
  } tap_req_t;

  typedef struct packed {
    logic              error;
    logic [WORD_W-1:0] rdata;
  } tap_rsp_t;

  tap_state_e state;
  tap_state_e state_next;
  logic [IR_W-1:0] ir;
  logic [IR_W-1:0] ir_shift;
  logic [REG_DR_W-1:0] dr_shift;
  logic select_idcode;
  logic select_reg;

  // Next state
  always_comb begin
    case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_next = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) state <= TEST_LOGIC_RESET;
    else state <= state_next;
  end

  // Instruction register
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir <= IR_IDCODE;
      ir_shift <= '0;
    end else begin
      case (state)
        TEST_LOGIC_RESET: ir <= IR_IDCODE;
        CAPTURE_IR:       ir_shift <= IR_CAPTURE;
        SHIFT_IR:         ir_shift <= {tdi, ir_shift[IR_W-1:1]};
        UPDATE_IR:        ir <= ir_shift;
        default:          ;
      endcase
    end
  end

  assign select_idcode = (ir == IR_IDCODE);
  assign select_reg = (ir == IR_REG_ACCESS);

  // Crossings
  logic     req_push_valid;
  logic     req_push_ready;
  tap_req_t req_push_data;
  logic     req_pop_valid;
  logic     req_pop_ready;
  tap_req_t req_pop_data;
  logic     req_tck_in_reset;
  logic     req_clk_in_reset;
  logic     rsp_push_valid;
  logic     rsp_push_ready;
  tap_rsp_t rsp_push_data;
  logic     rsp_pop_valid;
  logic     rsp_pop_ready;
  tap_rsp_t rsp_pop_data;
  logic     rsp_clk_in_reset;
  logic     rsp_tck_in_reset;

  cpn_async_fifo #(
      .T(tap_req_t),
      .DEPTH(4)
  ) u_req_fifo (
      .wr_clk(tck),
      .wr_rst_n(trst_n),
      .wr_valid(req_push_valid),
      .wr_ready(req_push_ready),
      .wr_data(req_push_data),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .rd_valid(req_pop_valid),
      .rd_ready(req_pop_ready),
      .rd_data(req_pop_data),
      .wr_in_reset(req_tck_in_reset),
      .rd_in_reset(req_clk_in_reset)
  );

  cpn_async_fifo #(
      .T(tap_rsp_t),
      .DEPTH(4)
  ) u_rsp_fifo (
      .wr_clk(clk),
      .wr_rst_n(rst_n),
      .wr_valid(rsp_push_valid),
      .wr_ready(rsp_push_ready),
      .wr_data(rsp_push_data),
      .rd_clk(tck),
      .rd_rst_n(trst_n),
      .rd_valid(rsp_pop_valid),
      .rd_ready(rsp_pop_ready),
      .rd_data(rsp_pop_data),
      .wr_in_reset(rsp_clk_in_reset),
      .rd_in_reset(rsp_tck_in_reset)
  );

  // Push a request at Update-DR, or note its loss
  logic update_request;
  logic capture_reg;
  logic lost;
  logic lost_set;
  logic lost_now;
  logic fifo_in_reset;
  logic fifo_in_reset_before;

  assign update_request = (state == UPDATE_DR) && select_reg && dr_shift[DR_REQUEST_BIT];
  assign req_push_valid = update_request && req_push_ready;
  assign req_push_data = '{
          write: dr_shift[DR_WRITE_BIT],
          addr: dr_shift[DR_ADDR_LSB+:REG_ADDR_W],
          wdata: dr_shift[DR_DATA_LSB+:WORD_W]
      };

  assign capture_reg = (state == CAPTURE_DR) && select_reg;
  assign rsp_pop_ready = capture_reg;

  // The tck side flags rise on a tck edge once the clk side's clear request
  // after rst_n has crossed, and stay high for several edges while the FIFOs
  // clear. Only their rise counts as a loss, so a capture in that time does
  // not report it twice. Their release after trst_n is no loss.
  assign fifo_in_reset = req_tck_in_reset || rsp_tck_in_reset;
  assign lost_set = (update_request && !req_push_ready) || (fifo_in_reset && !fifo_in_reset_before);
  assign lost_now = lost || lost_set;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      fifo_in_reset_before <= 1'b1;
      lost <= 1'b0;
    end else begin
      fifo_in_reset_before <= fifo_in_reset;
      lost <= capture_reg ? 1'b0 : lost_now;
    end
  end

  // Data registers
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_shift <= '0;
    end else begin
      case (state)
        CAPTURE_DR: begin
          dr_shift <= '0;
          if (select_idcode) begin
            dr_shift[IDCODE_W-1:0] <= CFG.idcode;
          end else if (select_reg) begin
            dr_shift[DR_LOST_BIT] <= lost_now;
            if (rsp_pop_valid) begin
              dr_shift[DR_DONE_BIT] <= 1'b1;
              dr_shift[DR_ERROR_BIT] <= rsp_pop_data.error;
              dr_shift[DR_DATA_LSB+:WORD_W] <= rsp_pop_data.rdata;
            end
          end
        end
        SHIFT_DR: begin
          if (select_reg) begin
            dr_shift <= {tdi, dr_shift[REG_DR_W-1:1]};
          end else if (select_idcode) begin
            dr_shift[IDCODE_W-1:0] <= {tdi, dr_shift[IDCODE_W-1:1]};
          end else begin
            dr_shift[0] <= tdi;
          end
        end
        default: ;
      endcase
    end
  end

  // Drive tdo on the falling edge
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= (state == SHIFT_IR) ? ir_shift[0] : dr_shift[0];
      tdo_en <= (state == SHIFT_IR) || (state == SHIFT_DR);
    end
  end

  // Issue requests to the register file one at a time
  logic busy;
  logic orphan;
  logic rsp_taken;

  assign req_pop_ready = !busy && rsp_push_ready;
  assign rsp_taken = reg_rsp.valid && busy;
  assign rsp_push_valid = rsp_taken && !orphan && rsp_push_ready;
  assign rsp_push_data = '{error: reg_rsp.error, rdata: reg_rsp.rdata};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      orphan <= 1'b0;
      reg_req <= '0;
    end else begin
      reg_req.valid <= 1'b0;
      if (req_pop_valid && req_pop_ready) begin
        busy <= 1'b1;
        reg_req <= '{
            valid: 1'b1,
            write: req_pop_data.write,
            addr: req_pop_data.addr,
            wdata: req_pop_data.wdata
        };
      end else if (rsp_taken) begin
        busy <= 1'b0;
      end

      // Drop the result of a request issued before a FIFO reset
      if (rsp_taken) orphan <= 1'b0;
      else if (busy && (req_clk_in_reset || rsp_clk_in_reset)) orphan <= 1'b1;
    end
  end

  // Handshakes and protocol
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |-> busy)
  else $error("cpn_tap: request issued while idle");

  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> !reg_req.valid)
  else $error("cpn_tap: request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |-> busy)
  else $error("cpn_tap: response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) busy && !rsp_taken |=> busy)
  else $error("cpn_tap: request abandoned");

  assert property (@(posedge tck) disable iff (!trst_n) req_push_valid |-> req_push_ready)
  else $error("cpn_tap: request pushed into a full FIFO");

endmodule
