// Repair search against its mutant

module miter_bira_search
  import cpn_pkg::*;
#(
    parameter int unsigned ROWS = 18,
    parameter int unsigned COLS = 20,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 4,
    localparam int unsigned ROW_SLOT_W = $clog2(ROWS + 1),
    localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  go,
    input logic [           2:0]                 geom_spare_cols,
    input logic [           1:0]                 geom_spare_rows,
    input logic [      ROWS-1:0]                 rt_valid,
    input logic [      ROWS-1:0]                 rt_must,
    input logic [      ROWS-1:0][      COLS-1:0] rt_cols,
    input logic [      ROWS-1:0][SPARE_COLS-1:0] rt_spare,
    input logic [      COLS-1:0]                 ct_valid,
    input logic [      COLS-1:0]                 ct_must,
    input logic [      COLS-1:0][SPARE_ROWS-1:0] ct_spare,
    input logic [SPARE_COLS-1:0]                 col_bad,
    input logic [SPARE_ROWS-1:0]                 row_bad,
    input logic [SPARE_ROWS-1:0][SPARE_COLS-1:0] cross_fail,
    input logic [ROW_SLOT_W-1:0]                 row_fill
);

  typedef struct packed {
    logic                                   busy;
    logic                                   done;
    logic                                   found;
    logic [SPARE_ROWS-1:0]                  found_spares;
    logic [SPARE_ROWS-1:0][ROW_INDEX_W-1:0] found_row_of_spare;
    logic [COLS-1:0]                        found_needed;
    logic [SPARE_COLS-1:0]                  found_usable;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;
  logic     started = 1'b0;

  cpn_bira_search #(
      .ROWS      (ROWS),
      .COLS      (COLS),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .go                (go),
      .geom_spare_cols   (geom_spare_cols),
      .geom_spare_rows   (geom_spare_rows),
      .rt_valid          (rt_valid),
      .rt_must           (rt_must),
      .rt_cols           (rt_cols),
      .rt_spare          (rt_spare),
      .ct_valid          (ct_valid),
      .ct_must           (ct_must),
      .ct_spare          (ct_spare),
      .col_bad           (col_bad),
      .row_bad           (row_bad),
      .cross_fail        (cross_fail),
      .row_fill          (row_fill),
      .busy              (gold.busy),
      .done              (gold.done),
      .found             (gold.found),
      .found_spares      (gold.found_spares),
      .found_row_of_spare(gold.found_row_of_spare),
      .found_needed      (gold.found_needed),
      .found_usable      (gold.found_usable)
  );

  cpn_bira_search_mutant #(
      .ROWS      (ROWS),
      .COLS      (COLS),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS)
  ) u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .go                (go),
      .geom_spare_cols   (geom_spare_cols),
      .geom_spare_rows   (geom_spare_rows),
      .rt_valid          (rt_valid),
      .rt_must           (rt_must),
      .rt_cols           (rt_cols),
      .rt_spare          (rt_spare),
      .ct_valid          (ct_valid),
      .ct_must           (ct_must),
      .ct_spare          (ct_spare),
      .col_bad           (col_bad),
      .row_bad           (row_bad),
      .cross_fail        (cross_fail),
      .row_fill          (row_fill),
      .busy              (mutant.busy),
      .done              (mutant.done),
      .found             (mutant.found),
      .found_spares      (mutant.found_spares),
      .found_row_of_spare(mutant.found_row_of_spare),
      .found_needed      (mutant.found_needed),
      .found_usable      (mutant.found_usable)
  );

  // Start both from reset, then let the inputs run free
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    if (started) assert (gold == mutant);
  end

endmodule
