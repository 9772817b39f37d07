// Memory wrapper BIST access and compare

module cpn_mem_bist_port
  import cpn_pkg::*;
#(
    parameter cpn_geom_t GEOM = GEOM_MID,
    localparam int WIDTH = int'(GEOM.width),
    localparam int MUX_W = $clog2(GEOM.col_mux),
    localparam int ROW_W = $clog2(GEOM.depth) - MUX_W
) (
    input  logic                               clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  cpn_bist_op_t                       bist_op,
    input  logic                               bist_sel,
    input  logic                               bist_raw,
    input  logic                               bist_clear,
    output logic                               access,
    output logic                               logical_en,
    output logic                               logical_we,
    output logic           [        ROW_W-1:0] logical_row,
    output logic           [        MUX_W-1:0] logical_colsel,
    output logic           [        WIDTH-1:0] logical_wdata,
    output cpn_raw_req_t                       raw_req,
    input  logic           [MAX_RAW_WIDTH-1:0] raw_rdata,
    input  logic           [        WIDTH-1:0] steered_rdata,
    output cpn_bist_fail_t                     bist_fail,
    output logic                               bist_sticky
);

  localparam int RAW_WIDTH = int'(cpn_raw_width(GEOM));
  localparam int RAW_DEPTH = int'(cpn_raw_depth(GEOM));
  localparam int DEPTH = int'(GEOM.depth);
  localparam int COL_MUX = int'(GEOM.col_mux);
  localparam bit MIRROR = GEOM.mirror;
  localparam int RAW_ROW_W = ROW_W + 1;

  // Data of every raw IO at one row and column select
  function automatic logic [MAX_RAW_WIDTH-1:0] pattern(
      input cpn_bg_e bg, input logic polarity, input logic row_lsb, input logic [MUX_W-1:0] colsel);
    logic [MAX_RAW_WIDTH-1:0] data;
    data = '0;
    for (int k = 0; k < RAW_WIDTH; k++) begin
      data[k] =
          cpn_bg_bit(bg, polarity, row_lsb, 1'(cpn_phys_col(k, int'(colsel), COL_MUX, MIRROR)));
    end
    return data;
  endfunction

  logic in_range;
  logic [RAW_ROW_W-1:0] op_row;
  logic [MUX_W-1:0] op_colsel;
  logic op_write;
  logic op_read;
  logic [MAX_RAW_WIDTH-1:0] op_data;

  logic compare_valid;
  logic compare_raw;
  logic [RAW_ROW_W-1:0] compare_row;
  logic [MUX_W-1:0] compare_colsel;
  cpn_bg_e compare_bg;
  logic compare_polarity;
  logic [MAX_RAW_WIDTH-1:0] expected;
  logic [MAX_RAW_WIDTH-1:0] actual;
  logic [MAX_RAW_WIDTH-1:0] compare_mask;
  logic [MAX_RAW_WIDTH-1:0] mismatch;
  logic fail_now;

  // Decode the broadcast operation
  assign in_range = bist_raw ? int'(bist_op.addr) < RAW_DEPTH : int'(bist_op.addr) < DEPTH;
  assign op_row = bist_op.addr[MUX_W+:RAW_ROW_W];
  assign op_colsel = bist_op.addr[MUX_W-1:0];
  assign op_write = bist_sel && bist_op.valid && in_range && bist_op.we;
  assign op_read = bist_sel && bist_op.valid && in_range && bist_op.re && !bist_op.we;
  assign op_data = pattern(bist_op.bg, bist_op.polarity, op_row[0], op_colsel);
  assign access = op_write || op_read;

  // Repaired mode goes through remap and steering
  assign logical_en = access && !bist_raw;
  assign logical_we = op_write;
  assign logical_row = op_row[ROW_W-1:0];
  assign logical_colsel = op_colsel;
  assign logical_wdata = op_data[WIDTH-1:0];

  // Raw mode drives the array directly
  always_comb begin
    raw_req = '0;
    if (access && bist_raw) begin
      raw_req.en = 1'b1;
      raw_req.we = op_write;
      raw_req.addr = RAW_ADDR_W'({op_row, op_colsel});
      raw_req.wdata = op_write ? op_data : '0;
    end
  end

  // Register the read for the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      compare_raw <= 1'b0;
      compare_row <= '0;
      compare_colsel <= '0;
      compare_bg <= BG_SOLID;
      compare_polarity <= 1'b0;
    end else begin
      compare_valid <= op_read;
      if (op_read) begin
        compare_raw <= bist_raw;
        compare_row <= op_row;
        compare_colsel <= op_colsel;
        compare_bg <= bist_op.bg;
        compare_polarity <= bist_op.polarity;
      end
    end
  end

  // Compare the returned data
  assign expected = pattern(compare_bg, compare_polarity, compare_row[0], compare_colsel);
  assign actual = compare_raw ? raw_rdata : MAX_RAW_WIDTH'(steered_rdata);
  assign compare_mask = compare_raw ? MAX_RAW_WIDTH'({RAW_WIDTH{1'b1}}) :
      MAX_RAW_WIDTH'({WIDTH{1'b1}});
  assign mismatch = (actual ^ expected) & compare_mask;
  assign fail_now = compare_valid && |mismatch;

  // Report the fail and keep it sticky
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_fail   <= '0;
      bist_sticky <= 1'b0;
    end else begin
      bist_fail <= '0;
      if (fail_now) begin
        bist_fail.valid <= 1'b1;
        bist_fail.row <= (ROW_ADDR_W + 1)'(compare_row);
        bist_fail.colsel <= 4'(compare_colsel);
        bist_fail.io_fail <= mismatch;
      end
      bist_sticky <= (bist_sticky && !bist_clear) || fail_now;
    end
  end

  // Check the fail report
  assert property (@(posedge clk) disable iff (!rst_n) bist_fail.valid |-> bist_sticky)
  else $error("cpn_mem_bist_port: fail reported without sticky");
  assert property (@(posedge clk) disable iff (!rst_n) bist_fail.valid |-> $past(compare_valid))
  else $error("cpn_mem_bist_port: fail without a compared read");
  assert property (@(posedge clk) disable iff (!rst_n) !bist_sel |-> !access)
  else $error("cpn_mem_bist_port: access while not selected");

endmodule
