// Repair register of one memory wrapper against the operations table

module repair_word
  import cpn_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rb_req_valid,
    input cpn_rb_req_t                        rb_req,
    input cpn_bist_op_t                       bist_op,
    input logic                               bist_sel,
    input logic                               bist_raw,
    input logic                               bist_clear,
    input cpn_mem_req_t                       func_req,
    input logic         [MAX_RAW_WIDTH-1:0]   raw_rdata,
    input cpn_ecc_event_t                     ecc_event,
    input logic                               ecc_phys_ready,
    input logic                               upset_word_a,
    input logic                               upset_word_b,
    input logic                               upset_word_c,
    input logic                               upset_modified_a,
    input logic                               upset_modified_b,
    input logic                               upset_modified_c,
    input logic                               upset_state_a,
    input logic                               upset_state_b,
    input logic                               upset_state_c
);

  // Two spare columns and one spare row, so two IOs can ask for a spare and
  // the fields above the macro's own spares are present
  localparam cpn_geom_t GEOM = '{
      depth: 64,
      width: 8,
      col_mux: 4,
      spare_cols: 2,
      spare_rows: 1,
      mirror: 1'b0
  };
  localparam int WIDTH = 8;
  localparam int SPARE_COLS = 2;

  logic                                rb_rsp_valid;
  cpn_rb_rsp_t                         rb_rsp;
  cpn_bist_fail_t                      bist_fail;
  logic                                bist_sticky;
  logic             [MAX_MEM_WIDTH-1:0] func_rdata;
  logic                                bist_active;
  cpn_raw_req_t                        raw_req;
  cpn_repair_word_t                    repair_word_out;
  logic                                ecc_phys_valid;
  logic             [              15:0] ecc_phys_col;
  logic             [               7:0] ecc_lost;
  logic                                ecc_lost_event;
  logic             [               2:0] upset_word;
  logic             [               2:0] upset_modified;
  logic             [               2:0] upset_state;

  assign upset_word = {upset_word_c, upset_word_b, upset_word_a};
  assign upset_modified = {upset_modified_c, upset_modified_b, upset_modified_a};
  assign upset_state = {upset_state_c, upset_state_b, upset_state_a};

  // Upsets replace one copy of a register with any value at an edge
  // (abstract -state in the job)
  cpn_mem_wrap #(
      .GEOM(GEOM)
  ) u_wrap (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req_valid(rb_req_valid),
      .rb_req(rb_req),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .bist_op(bist_op),
      .bist_sel(bist_sel),
      .bist_raw(bist_raw),
      .bist_clear(bist_clear),
      .bist_fail(bist_fail),
      .bist_sticky(bist_sticky),
      .func_req(func_req),
      .func_rdata(func_rdata),
      .bist_active(bist_active),
      .raw_req(raw_req),
      .raw_rdata(raw_rdata),
      .ecc_event(ecc_event),
      .repair_word(repair_word_out),
      .ecc_phys_valid(ecc_phys_valid),
      .ecc_phys_col(ecc_phys_col),
      .ecc_phys_ready(ecc_phys_ready),
      .ecc_lost(ecc_lost),
      .ecc_lost_event(ecc_lost_event)
  );

  // Start in reset, use only the listed operations, and upset at most one
  // copy of each register at each edge
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (rb_req_valid) assume (rb_req.op <= RB_READ);
    assume ($countones(upset_word) <= 1);
    assume ($countones(upset_modified) <= 1);
    assume ($countones(upset_state) <= 1);
  end

  // Reference model of the operations table
  cpn_repair_word_t                      model_word;
  logic                                  model_modified;
  logic             [MAX_SPARE_COLS-1:0] model_pending;
  logic             [MAX_SPARE_COLS-1:0] model_aged;

  cpn_repair_word_t                      next_word;
  logic                                  next_modified;
  logic             [MAX_SPARE_COLS-1:0] next_pending;
  logic             [MAX_SPARE_COLS-1:0] next_aged;
  cpn_rb_status_e                        next_status;
  logic                                  owned;
  logic                                  found;
  int                                    free_spare;

  always_comb begin
    next_word = model_word;
    next_modified = model_modified;
    next_pending = model_pending;
    next_aged = model_aged;
    next_status = RB_OK;
    owned = 1'b0;
    found = 1'b0;
    free_spare = 0;
    if (rb_req_valid) begin
      case (rb_req.op)
        RB_LOAD: begin
          next_word = rb_req.word;
          next_modified = 1'b0;
          next_pending = '0;
          next_aged = '0;
        end
        RB_RESTORE: begin
          if (bist_sel) begin
            next_status = RB_ALREADY;
          end else if (!model_modified) begin
            next_word = rb_req.word;
            next_pending = '0;
            next_aged = '0;
          end
        end
        RB_WRITE: begin
          next_word = rb_req.word;
          next_modified = 1'b1;
          next_pending = '0;
          next_aged = '0;
        end
        RB_ADD_COLUMN: begin
          for (int j = 0; j < SPARE_COLS; j++) begin
            if (model_word.col[j].en && model_word.col[j].io == rb_req.io) owned = 1'b1;
          end
          for (int j = SPARE_COLS - 1; j >= 0; j--) begin
            if (!model_word.col[j].en && model_word.col[j].io != IO_BAD_SPARE) begin
              found = 1'b1;
              free_spare = j;
            end
          end
          if (owned) begin
            next_status = RB_ALREADY;
          end else if (int'(rb_req.io) >= WIDTH || !found) begin
            next_status = RB_NO_SPARE;
          end else begin
            next_word.col[free_spare].en = 1'b1;
            next_word.col[free_spare].io = rb_req.io;
            next_pending[free_spare] = 1'b1;
            next_aged[free_spare] = 1'b0;
            next_modified = 1'b1;
          end
        end
        RB_COMMIT: begin
          for (int j = 0; j < MAX_SPARE_COLS; j++) begin
            if (model_pending[j]) begin
              next_pending[j] = !model_aged[j];
              next_aged[j] = !model_aged[j];
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_word <= '0;
      model_modified <= 1'b0;
      model_pending <= '0;
      model_aged <= '0;
    end else begin
      model_word <= next_word;
      model_modified <= next_modified;
      model_pending <= next_pending;
      model_aged <= next_aged;
    end
  end

  // Expected response, one cycle after the request
  logic        expect_valid;
  cpn_rb_rsp_t expect_rsp;
  logic        upset_before;
  logic        word_upset_before;
  logic        modified_upset_before;
  logic        state_upset_before;

  always_ff @(posedge clk) begin
    word_upset_before <= |upset_word;
    modified_upset_before <= |upset_modified;
    state_upset_before <= |upset_state;
  end

  assign upset_before = word_upset_before || modified_upset_before || state_upset_before;

  // Copies that differ in the cycle an operation is executed
  logic copies_differ;

  assign copies_differ =
      u_wrap.u_word_reg.copy_a != u_wrap.u_word_reg.copy_b ||
      u_wrap.u_word_reg.copy_b != u_wrap.u_word_reg.copy_c ||
      u_wrap.u_word_reg.copy_a != u_wrap.u_word_reg.copy_c ||
      u_wrap.u_modified_reg.copy_a != u_wrap.u_modified_reg.copy_b ||
      u_wrap.u_modified_reg.copy_b != u_wrap.u_modified_reg.copy_c ||
      u_wrap.u_modified_reg.copy_a != u_wrap.u_modified_reg.copy_c ||
      u_wrap.u_state_reg.copy_a != u_wrap.u_state_reg.copy_b ||
      u_wrap.u_state_reg.copy_b != u_wrap.u_state_reg.copy_c ||
      u_wrap.u_state_reg.copy_a != u_wrap.u_state_reg.copy_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      expect_rsp <= '0;
    end else begin
      expect_valid <= rb_req_valid;
      expect_rsp <= '0;
      if (rb_req_valid) begin
        expect_rsp.src <= rb_req.src;
        expect_rsp.op <= rb_req.op;
        expect_rsp.macro <= rb_req.macro;
        expect_rsp.status <= next_status;
        expect_rsp.modified <= next_modified;
        expect_rsp.disagree <= copies_differ;
        expect_rsp.pending <= next_pending;
        expect_rsp.aged <= next_aged;
        expect_rsp.word <= next_word;
      end
    end
  end

  // The voted values follow the model whatever single upsets happen, so the
  // steering decoded from them never changes under an upset
  always_comb begin
    if (started && rst_n) begin
      assert (repair_word_out == model_word);
      assert (u_wrap.modified == model_modified);
      assert (u_wrap.spare_state.pending == model_pending);
      assert (u_wrap.spare_state.aged == model_aged);
      assert (rb_rsp_valid == expect_valid);
      assert (rb_rsp == expect_rsp);
      // copies differ only after an upset, and every copy is rewritten at
      // the first edge without one
      if (copies_differ) assert (upset_before);
      if (!word_upset_before) assert (!u_wrap.word_disagree);
      if (!modified_upset_before) assert (!u_wrap.modified_disagree);
      if (!state_upset_before) assert (!u_wrap.state_disagree);
    end
  end

  // Show each operation answered, a soft repair committed and a response
  // that reports an upset
  logic [1:0] commits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commits <= '0;
    else if (rb_req_valid && rb_req.op == RB_COMMIT && model_pending[0] && commits != 2'd3)
      commits <= commits + 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (rb_rsp_valid && rb_rsp.op == RB_LOAD && rb_rsp.word != '0);
      cover (rb_rsp_valid && rb_rsp.op == RB_RESTORE && rb_rsp.word != '0 && !rb_rsp.modified);
      cover (rb_rsp_valid && rb_rsp.op == RB_RESTORE && rb_rsp.status == RB_ALREADY);
      cover (rb_rsp_valid && rb_rsp.op == RB_WRITE && rb_rsp.modified);
      cover (rb_rsp_valid && rb_rsp.op == RB_ADD_COLUMN && rb_rsp.status == RB_OK &&
             rb_rsp.word.col[1].en);
      cover (rb_rsp_valid && rb_rsp.op == RB_ADD_COLUMN && rb_rsp.status == RB_ALREADY);
      cover (rb_rsp_valid && rb_rsp.op == RB_ADD_COLUMN && rb_rsp.status == RB_NO_SPARE &&
             rb_rsp.word.col[0].io == IO_BAD_SPARE);
      cover (rb_rsp_valid && rb_rsp.op == RB_COMMIT && commits == 2'd2 && !rb_rsp.pending[0] &&
             rb_rsp.word.col[0].en);
      cover (rb_rsp_valid && rb_rsp.op == RB_READ && rb_rsp.disagree && rb_rsp.word != '0);
      cover (u_wrap.word_disagree && repair_word_out.col[0].en && raw_req.en);
    end
  end

endmodule
