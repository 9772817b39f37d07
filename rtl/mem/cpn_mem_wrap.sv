// Memory wrapper with voted repair register

module cpn_mem_wrap
  import cpn_pkg::*;
#(
    parameter cpn_geom_t GEOM = GEOM_MID,
    localparam int PHYS_COL_W = 16,
    localparam int LOST_W = 8
) (
    input  logic                                 clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 rb_req_valid,
    input  cpn_rb_req_t                          rb_req,
    output logic                                 rb_rsp_valid,
    output cpn_rb_rsp_t                          rb_rsp,
    input  cpn_bist_op_t                         bist_op,
    input  logic                                 bist_sel,
    input  logic                                 bist_raw,
    input  logic                                 bist_clear,
    output cpn_bist_fail_t                       bist_fail,
    output logic                                 bist_sticky,
    input  cpn_mem_req_t                         func_req,
    output logic             [MAX_MEM_WIDTH-1:0] func_rdata,
    output logic                                 bist_active,
    output cpn_raw_req_t                         raw_req,
    input  logic             [MAX_RAW_WIDTH-1:0] raw_rdata,
    input  cpn_ecc_event_t                       ecc_event,
    output cpn_repair_word_t                     repair_word,
    output logic                                 ecc_phys_valid,
    output logic             [   PHYS_COL_W-1:0] ecc_phys_col,
    input  logic                                 ecc_phys_ready,
    output logic             [       LOST_W-1:0] ecc_lost,
    output logic                                 ecc_lost_event
);

  localparam int WIDTH = int'(GEOM.width);
  localparam int COL_MUX = int'(GEOM.col_mux);
  localparam int SPARE_COLS = int'(GEOM.spare_cols);
  localparam bit MIRROR = GEOM.mirror;
  localparam int MUX_W = $clog2(GEOM.col_mux);
  localparam int ADDR_W = $clog2(GEOM.depth);
  localparam int ROW_W = ADDR_W - MUX_W;
  localparam int SPARE_INDEX_W = $clog2(MAX_SPARE_COLS);
  localparam logic [LOST_W-1:0] LOST_MAX = '1;

  typedef struct packed {
    logic [MAX_SPARE_COLS-1:0] pending;
    logic [MAX_SPARE_COLS-1:0] aged;
  } spare_state_t;

  // Voted registers
  cpn_repair_word_t word;
  logic modified;
  spare_state_t spare_state;
  logic word_disagree;
  logic modified_disagree;
  logic state_disagree;

  logic word_write;
  cpn_repair_word_t word_next;
  logic modified_write;
  logic modified_next;
  logic state_write;
  spare_state_t state_next;
  cpn_rb_status_e status;

  // Soft repair decode
  logic [MAX_SPARE_COLS-1:0] col_owned;
  logic [MAX_SPARE_COLS-1:0] col_free;
  logic [SPARE_INDEX_W-1:0] free_index;
  logic already;
  logic io_in_range;

  // Access paths
  logic bist_access;
  logic bist_logical_en;
  logic bist_logical_we;
  logic [ROW_W-1:0] bist_logical_row;
  logic [MUX_W-1:0] bist_logical_colsel;
  logic [WIDTH-1:0] bist_logical_wdata;
  cpn_raw_req_t bist_raw_req;
  logic access_en;
  logic access_we;
  logic [ROW_W-1:0] access_row;
  logic [MUX_W-1:0] access_colsel;
  logic [WIDTH-1:0] access_wdata;
  cpn_raw_req_t steered_req;
  logic [WIDTH-1:0] steered_rdata;
  logic [MAX_SPARE_COLS-1:0] read_spare_en;

  // ECC event capture
  logic ecc_take;
  logic ecc_accept;
  logic [IO_INDEX_W-1:0] ecc_io;
  logic [MUX_W-1:0] ecc_colsel;
  logic [PHYS_COL_W-1:0] ecc_col_next;

  cpn_tmr_reg #(
      .T(cpn_repair_word_t),
      .RESET_VALUE('0)
  ) u_word_reg (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(word_write),
      .write_data(word_next),
      .value(word),
      .disagree(word_disagree)
  );

  cpn_tmr_reg #(
      .T(logic),
      .RESET_VALUE(1'b0)
  ) u_modified_reg (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(modified_write),
      .write_data(modified_next),
      .value(modified),
      .disagree(modified_disagree)
  );

  cpn_tmr_reg #(
      .T(spare_state_t),
      .RESET_VALUE('0)
  ) u_state_reg (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(state_write),
      .write_data(state_next),
      .value(spare_state),
      .disagree(state_disagree)
  );

  assign repair_word = word;

  // Find the spare columns owned by the IO and the lowest free one
  always_comb begin
    col_owned = '0;
    col_free  = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      col_owned[j] = word.col[j].en && word.col[j].io == rb_req.io;
      col_free[j]  = !word.col[j].en && word.col[j].io != IO_BAD_SPARE;
    end
  end

  always_comb begin
    free_index = '0;
    for (int j = MAX_SPARE_COLS - 1; j >= 0; j--) begin
      if (col_free[j]) free_index = SPARE_INDEX_W'(j);
    end
  end

  assign already = |col_owned;
  assign io_in_range = int'(rb_req.io) < WIDTH;

  // Execute the repair-bus operation
  always_comb begin
    word_write = 1'b0;
    word_next = rb_req.word;
    modified_write = 1'b0;
    modified_next = 1'b0;
    state_write = 1'b0;
    state_next = '0;
    status = RB_OK;
    if (rb_req_valid) begin
      case (rb_req.op)
        RB_LOAD: begin
          word_write = 1'b1;
          modified_write = 1'b1;
          state_write = 1'b1;
        end
        RB_RESTORE: begin
          // Refuse a RESTORE under MBIST, so a run never sees its steering change
          if (bist_sel) status = RB_ALREADY;
          word_write = !modified && !bist_sel;
          modified_write = !modified && !bist_sel;
          state_write = !modified && !bist_sel;
        end
        RB_WRITE: begin
          word_write = 1'b1;
          modified_write = 1'b1;
          modified_next = 1'b1;
          state_write = 1'b1;
        end
        RB_ADD_COLUMN: begin
          if (already) begin
            status = RB_ALREADY;
          end else if (!io_in_range || col_free == '0) begin
            status = RB_NO_SPARE;
          end else begin
            word_next = word;
            word_next.col[free_index].en = 1'b1;
            word_next.col[free_index].io = rb_req.io;
            word_write = 1'b1;
            modified_next = 1'b1;
            modified_write = 1'b1;
            state_next = spare_state;
            state_next.pending[free_index] = 1'b1;
            state_next.aged[free_index] = 1'b0;
            state_write = 1'b1;
          end
        end
        RB_COMMIT: begin
          // A pending spare is aged at its first COMMIT and read at its second
          state_next.pending = spare_state.pending & ~spare_state.aged;
          state_next.aged = spare_state.pending & ~spare_state.aged;
          state_write = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_rsp_valid <= 1'b0;
      rb_rsp <= '0;
    end else begin
      rb_rsp_valid <= rb_req_valid;
      rb_rsp <= '0;
      if (rb_req_valid) begin
        rb_rsp.src <= rb_req.src;
        rb_rsp.op <= rb_req.op;
        rb_rsp.macro <= rb_req.macro;
        rb_rsp.status <= status;
        rb_rsp.modified <= modified_write ? modified_next : modified;
        rb_rsp.disagree <= word_disagree || modified_disagree || state_disagree;
        rb_rsp.word <= word_write ? word_next : word;
        rb_rsp.pending <= state_write ? state_next.pending : spare_state.pending;
        rb_rsp.aged <= state_write ? state_next.aged : spare_state.aged;
      end
    end
  end

  cpn_mem_bist_port #(
      .GEOM(GEOM)
  ) u_bist_port (
      .clk(clk),
      .rst_n(rst_n),
      .bist_op(bist_op),
      .bist_sel(bist_sel),
      .bist_raw(bist_raw),
      .bist_clear(bist_clear),
      .access(bist_access),
      .logical_en(bist_logical_en),
      .logical_we(bist_logical_we),
      .logical_row(bist_logical_row),
      .logical_colsel(bist_logical_colsel),
      .logical_wdata(bist_logical_wdata),
      .raw_req(bist_raw_req),
      .raw_rdata(raw_rdata),
      .steered_rdata(steered_rdata),
      .bist_fail(bist_fail),
      .bist_sticky(bist_sticky)
  );

  assign bist_active = bist_sel;

  // Select BIST or the functional port ahead of the steering
  always_comb begin
    if (bist_sel) begin
      access_en = bist_logical_en;
      access_we = bist_logical_we;
      access_row = bist_logical_row;
      access_colsel = bist_logical_colsel;
      access_wdata = bist_logical_wdata;
    end else begin
      access_en = func_req.en;
      access_we = func_req.we;
      access_row = func_req.addr[MUX_W+:ROW_W];
      access_colsel = func_req.addr[MUX_W-1:0];
      access_wdata = func_req.wdata[WIDTH-1:0];
    end
  end

  cpn_mem_steer #(
      .GEOM(GEOM)
  ) u_steer (
      .word(word),
      .pending(spare_state.pending),
      .read_spare_en(read_spare_en),
      .access_en(access_en),
      .access_we(access_we),
      .access_row(access_row),
      .access_colsel(access_colsel),
      .access_wdata(access_wdata),
      .raw_req(steered_req),
      .raw_rdata(raw_rdata),
      .rdata(steered_rdata)
  );

  assign raw_req = (bist_sel && bist_raw) ? bist_raw_req : steered_req;
  assign func_rdata = MAX_MEM_WIDTH'(steered_rdata);

  // Map the corrected bit to the physical column it is read from
  assign ecc_colsel = ecc_event.addr[MUX_W-1:0];

  always_comb begin
    ecc_io = ecc_event.bit_index;
    for (int j = SPARE_COLS - 1; j >= 0; j--) begin
      if (read_spare_en[j] && word.col[j].io == ecc_event.bit_index) begin
        ecc_io = IO_INDEX_W'(WIDTH + j);
      end
    end
  end

  assign ecc_col_next = PHYS_COL_W'(cpn_phys_col(int'(ecc_io), int'(ecc_colsel), COL_MUX, MIRROR));

  // Note a change of the read steering of the spare columns
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic steer_change;
  logic [SETTLE_W-1:0] steer_settle;
  logic ecc_stale;
  logic ecc_keep;
  logic ecc_lose;

  assign steer_change = (word_write && word_next.col != word.col) ||
      (state_write && state_next.pending != spare_state.pending);

  // An event soon after a steering change may belong to a read made before it, so it
  // cannot be mapped to a column and is counted as lost instead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) steer_settle <= '0;
    else if (steer_change) steer_settle <= SETTLE_W'(SETTLE_CYCLES);
    else if (steer_settle != '0) steer_settle <= steer_settle - 1'b1;
  end

  // Hold one event until soft repair takes it
  assign ecc_take   = ecc_phys_valid && ecc_phys_ready;
  assign ecc_accept = ecc_event.valid && int'(ecc_event.bit_index) < WIDTH;
  assign ecc_stale  = ecc_accept && steer_settle != '0;
  assign ecc_keep   = ecc_accept && steer_settle == '0;
  assign ecc_lose   = ecc_stale || (ecc_keep && ecc_phys_valid && !ecc_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_phys_valid <= 1'b0;
      ecc_phys_col <= '0;
      ecc_lost <= '0;
      ecc_lost_event <= 1'b0;
    end else begin
      ecc_lost_event <= ecc_lose;
      if (ecc_keep && (!ecc_phys_valid || ecc_take)) begin
        ecc_phys_valid <= 1'b1;
        ecc_phys_col   <= ecc_col_next;
      end else if (ecc_take) begin
        ecc_phys_valid <= 1'b0;
      end
      if (ecc_lose && ecc_lost != LOST_MAX) begin
        ecc_lost <= ecc_lost + 1'b1;
      end
    end
  end

  // Check requests, voted outputs and the BIST mux
  logic ecc_held;

  assign ecc_held = ecc_phys_valid && !ecc_phys_ready;

  assert property (@(posedge clk) disable iff (!rst_n) rb_req_valid |=> rb_rsp_valid)
  else $error("cpn_mem_wrap: request without a response");
  assert property (@(posedge clk) disable iff (!rst_n) !rb_req_valid |=> !rb_rsp_valid)
  else $error("cpn_mem_wrap: response without a request");
  assert property (@(posedge clk) disable iff (!rst_n) !rb_rsp_valid |-> rb_rsp == '0)
  else $error("cpn_mem_wrap: response not zero while idle");
  assert property (@(posedge clk) disable iff (!rst_n) !word_write |=> $stable(repair_word))
  else $error("cpn_mem_wrap: repair word changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) !modified_write |=> $stable(modified))
  else $error("cpn_mem_wrap: modified changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) !state_write |=> $stable(spare_state))
  else $error("cpn_mem_wrap: spare state changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) bist_sel && !bist_access |-> !raw_req.en)
  else $error("cpn_mem_wrap: functional access reached the raw port under BIST");
  assert property (@(posedge clk) disable iff (!rst_n) bist_active == bist_sel)
  else $error("cpn_mem_wrap: bist_active does not follow bist_sel");
  assert property (@(posedge clk) disable iff (!rst_n) ecc_held |=> ecc_phys_valid)
  else $error("cpn_mem_wrap: held ECC event dropped");
  assert property (@(posedge clk) disable iff (!rst_n) ecc_held |=> $stable(ecc_phys_col))
  else $error("cpn_mem_wrap: held ECC event changed");
  assert property (@(posedge clk) disable iff (!rst_n) ecc_stale |=> !$rose(ecc_phys_valid))
  else $error("cpn_mem_wrap: ECC event kept during a steering change");
  assert property (@(posedge clk) disable iff (!rst_n) rb_req_valid && rb_req.op == RB_RESTORE &&
      bist_sel |-> !word_write)
  else $error("cpn_mem_wrap: RESTORE applied under MBIST");

endmodule
