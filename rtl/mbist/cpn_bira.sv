// Redundancy analyzer

module cpn_bira
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic             [MACRO_W-1:0] start_macro,
    input  logic                           start_apply,
    input  cpn_bist_fail_t                 fail,
    input  logic                           finish,
    output logic                           busy,
    output logic                           result_valid,
    input  logic                           result_ready,
    output cpn_bira_result_t               result,
    output logic                           rb_valid,
    input  logic                           rb_ready,
    output cpn_rb_req_t                    rb_req,
    output logic                           unrepairable
);

  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned most_spare_rows(input cpn_cfg_t cfg);
    int unsigned most;
    most = 0;
    for (int t = 0; t < MAX_GEOM_TYPES; t++) begin
      if (cfg.geom[t].spare_rows > most) most = cfg.geom[t].spare_rows;
    end
    return most;
  endfunction

  function automatic int unsigned most_spare_cols(input cpn_cfg_t cfg);
    int unsigned most;
    most = 1;
    for (int t = 0; t < MAX_GEOM_TYPES; t++) begin
      if (cfg.geom[t].spare_cols > most) most = cfg.geom[t].spare_cols;
    end
    return most;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Table sizes cover every repairable fail map, fails in spares included
  localparam int unsigned SR = most_spare_rows(CFG);
  localparam int unsigned SC = most_spare_cols(CFG);
  localparam int unsigned ROWS = (SR == 0) ? 1 : SR + 2 * SC * SR;
  localparam int unsigned COLS = SC + 2 * SR * SC;
  localparam int unsigned SPARE_ROWS = (SR == 0) ? 1 : SR;
  localparam int unsigned SPARE_COLS = SC;
  localparam int unsigned ROW_SLOT_W = $clog2(ROWS + 1);
  localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned COL_INDEX_W = (COLS > 1) ? $clog2(COLS) : 1;
  localparam int unsigned SPARE_INDEX_W = (SPARE_COLS > 1) ? $clog2(SPARE_COLS) : 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_DRAIN,
    ST_SEARCH,
    ST_ASSIGN,
    ST_WRITE,
    ST_RESULT
  } state_e;

  state_e                                                state;
  logic             [      MACRO_W-1:0]                  macro;
  logic                                                  apply;
  logic             [     IO_INDEX_W:0]                  geom_width;
  logic             [     ROW_ADDR_W:0]                  geom_rows;
  logic             [              2:0]                  geom_spare_cols;
  logic             [              1:0]                  geom_spare_rows;
  logic                                                  repairable;
  logic                                                  applied;
  cpn_repair_word_t                                      word;
  logic             [         COLS-1:0]                  remaining_needed;
  logic             [   SPARE_COLS-1:0]                  remaining_usable;
  logic             [   SPARE_COLS-1:0]                  used_cols;

  logic                                                  capture_clear;
  logic                                                  pending;
  logic                                                  any_fail;
  logic                                                  overflow;
  logic             [         ROWS-1:0]                  rt_valid;
  logic             [         ROWS-1:0][ ROW_ADDR_W-1:0] rt_row;
  logic             [         ROWS-1:0]                  rt_must;
  logic             [         ROWS-1:0][       COLS-1:0] rt_cols;
  logic             [         ROWS-1:0][ SPARE_COLS-1:0] rt_spare;
  logic             [         COLS-1:0]                  ct_valid;
  logic             [         COLS-1:0][ IO_INDEX_W-1:0] ct_io;
  logic             [         COLS-1:0]                  ct_must;
  logic             [         COLS-1:0][ SPARE_ROWS-1:0] ct_spare;
  logic             [   SPARE_COLS-1:0]                  col_bad;
  logic             [   SPARE_ROWS-1:0]                  row_bad;
  logic             [   SPARE_ROWS-1:0][ SPARE_COLS-1:0] cross_fail;
  logic             [   ROW_SLOT_W-1:0]                  row_fill;

  logic                                                  search_go;
  logic                                                  search_busy;
  logic                                                  search_done;
  logic                                                  search_found;
  logic             [   SPARE_ROWS-1:0]                  found_spares;
  logic             [   SPARE_ROWS-1:0][ROW_INDEX_W-1:0] found_row_of_spare;
  logic             [         COLS-1:0]                  found_needed;
  logic             [   SPARE_COLS-1:0]                  found_usable;

  logic             [  COL_INDEX_W-1:0]                  next_io_slot;
  logic             [   IO_INDEX_W-1:0]                  next_io;
  logic             [SPARE_INDEX_W-1:0]                  next_spare;
  logic             [              1:0]                  start_type;
  logic             [     IO_INDEX_W:0]                  start_width;
  logic             [     ROW_ADDR_W:0]                  start_rows;
  logic             [              2:0]                  start_spare_cols;
  logic             [              1:0]                  start_spare_rows;

  cpn_bira_capture #(
      .ROWS(ROWS),
      .COLS(COLS),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .clear(capture_clear),
      .geom_width(geom_width),
      .geom_rows(geom_rows),
      .geom_spare_cols(geom_spare_cols),
      .geom_spare_rows(geom_spare_rows),
      .fail(fail),
      .pending(pending),
      .any_fail(any_fail),
      .overflow(overflow),
      .rt_valid(rt_valid),
      .rt_row(rt_row),
      .rt_must(rt_must),
      .rt_cols(rt_cols),
      .rt_spare(rt_spare),
      .ct_valid(ct_valid),
      .ct_io(ct_io),
      .ct_must(ct_must),
      .ct_spare(ct_spare),
      .col_bad(col_bad),
      .row_bad(row_bad),
      .cross_fail(cross_fail),
      .row_fill(row_fill)
  );

  cpn_bira_search #(
      .ROWS(ROWS),
      .COLS(COLS),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .go(search_go),
      .geom_spare_cols(geom_spare_cols),
      .geom_spare_rows(geom_spare_rows),
      .rt_valid(rt_valid),
      .rt_must(rt_must),
      .rt_cols(rt_cols),
      .rt_spare(rt_spare),
      .ct_valid(ct_valid),
      .ct_must(ct_must),
      .ct_spare(ct_spare),
      .col_bad(col_bad),
      .row_bad(row_bad),
      .cross_fail(cross_fail),
      .row_fill(row_fill),
      .busy(search_busy),
      .done(search_done),
      .found(search_found),
      .found_spares(found_spares),
      .found_row_of_spare(found_row_of_spare),
      .found_needed(found_needed),
      .found_usable(found_usable)
  );

  // Geometry of the macro under test, from constants per type
  assign start_type = CFG.macro_type[start_macro];
  always_comb begin
    start_width = '0;
    start_rows = '0;
    start_spare_cols = '0;
    start_spare_rows = '0;
    for (int t = 0; t < MAX_GEOM_TYPES; t++) begin
      if (start_type == 2'(t)) begin
        start_width = (IO_INDEX_W + 1)'(CFG.geom[t].width);
        start_rows = (ROW_ADDR_W + 1)'(CFG.geom[t].depth / CFG.geom[t].col_mux);
        start_spare_cols = 3'(CFG.geom[t].spare_cols);
        start_spare_rows = 2'(CFG.geom[t].spare_rows);
      end
    end
  end
  assign capture_clear = start;
  assign search_go = state == ST_DRAIN && !pending && !overflow && any_fail;

  // Next IO to place and the spare column it takes
  always_comb begin
    next_io_slot = '0;
    next_io = '0;
    for (int j = COLS - 1; j >= 0; j--) begin
      if (remaining_needed[j]) begin
        next_io_slot = COL_INDEX_W'(j);
        next_io = ct_io[j];
      end
    end
    next_spare = '0;
    for (int c = SPARE_COLS - 1; c >= 0; c--) begin
      if (remaining_usable[c]) next_spare = SPARE_INDEX_W'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      macro <= '0;
      apply <= 1'b0;
      geom_width <= '0;
      geom_rows <= '0;
      geom_spare_cols <= '0;
      geom_spare_rows <= '0;
      repairable <= 1'b0;
      applied <= 1'b0;
      word <= '0;
      remaining_needed <= '0;
      remaining_usable <= '0;
      used_cols <= '0;
      unrepairable <= 1'b0;
    end else begin
      unrepairable <= 1'b0;
      case (state)
        // Take the macro and its geometry
        ST_IDLE: begin
          if (start) begin
            state <= ST_CAPTURE;
            macro <= start_macro;
            apply <= start_apply;
            geom_width <= start_width;
            geom_rows <= start_rows;
            geom_spare_cols <= start_spare_cols;
            geom_spare_rows <= start_spare_rows;
            repairable <= 1'b0;
            applied <= 1'b0;
            word <= '0;
            used_cols <= '0;
          end
        end
        ST_CAPTURE: begin
          if (finish) state <= ST_DRAIN;
        end
        // Let the last reports reach the table
        ST_DRAIN: begin
          if (!pending) begin
            if (overflow) begin
              state <= ST_RESULT;
              unrepairable <= 1'b1;
            end else if (!any_fail) begin
              state <= ST_RESULT;
              repairable <= 1'b1;
            end else begin
              state <= ST_SEARCH;
            end
          end
        end
        ST_SEARCH: begin
          if (search_done) begin
            if (search_found) begin
              state <= ST_ASSIGN;
              repairable <= 1'b1;
              remaining_needed <= found_needed;
              remaining_usable <= found_usable;
              for (int s = 0; s < SPARE_ROWS; s++) begin
                if (found_spares[s]) begin
                  word.row[s].en <= 1'b1;
                  for (int i = 0; i < ROWS; i++) begin
                    if (ROW_INDEX_W'(i) == found_row_of_spare[s]) word.row[s].row <= rt_row[i];
                  end
                end
              end
            end else begin
              state <= ST_RESULT;
              unrepairable <= 1'b1;
            end
          end
        end
        // Place one IO per cycle, then mark the bad unused spares
        ST_ASSIGN: begin
          if (remaining_needed != '0) begin
            word.col[next_spare].en <= 1'b1;
            word.col[next_spare].io <= next_io;
            used_cols[next_spare] <= 1'b1;
            remaining_needed[next_io_slot] <= 1'b0;
            remaining_usable[next_spare] <= 1'b0;
          end else begin
            for (int c = 0; c < SPARE_COLS; c++) begin
              if (c < int'(geom_spare_cols) && !used_cols[c] && !found_usable[c]) begin
                word.col[c].io <= IO_BAD_SPARE;
              end
            end
            for (int s = 0; s < SPARE_ROWS; s++) begin
              if (s < int'(geom_spare_rows) && !found_spares[s]) begin
                logic bad;
                bad = row_bad[s] || (cross_fail[s] & used_cols) != '0;
                for (int j = 0; j < COLS; j++) begin
                  if (ct_valid[j] && ct_spare[j][s] && !found_needed[j]) bad = 1'b1;
                end
                if (bad) word.row[s].row <= ROW_BAD_SPARE;
              end
            end
            state <= apply ? ST_WRITE : ST_RESULT;
          end
        end
        ST_WRITE: begin
          if (rb_ready) begin
            state   <= ST_RESULT;
            applied <= 1'b1;
          end
        end
        ST_RESULT: begin
          if (result_ready) state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = state != ST_IDLE;
  assign result_valid = state == ST_RESULT;
  assign result.failed = any_fail;
  assign result.repairable = repairable;
  assign result.overflow = overflow;
  assign result.applied = applied;
  assign result.word = repairable ? word : '0;

  assign rb_valid = state == ST_WRITE;
  always_comb begin
    rb_req = '0;
    rb_req.op = RB_WRITE;
    rb_req.src = RB_SRC_BIRA;
    rb_req.macro = macro;
    rb_req.word = word;
  end

  // Handshakes and sequencing
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE)
  else $error("cpn_bira: started while busy");
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> state == ST_CAPTURE)
  else $error("cpn_bira: finish outside capture");
  assert property (@(posedge clk) disable iff (!rst_n) fail.valid |-> state == ST_CAPTURE)
  else $error("cpn_bira: fail report outside capture");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=> rb_valid && $stable(
      rb_req
  ))
  else $error("cpn_bira: repair write dropped before it was granted");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else $error("cpn_bira: result dropped before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) search_go |-> !search_busy)
  else $error("cpn_bira: search started twice");
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> repairable && any_fail)
  else $error("cpn_bira: write of an unrepairable or fault-free macro");

endmodule
