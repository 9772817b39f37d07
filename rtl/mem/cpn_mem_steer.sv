// Memory row remap and column steering

module cpn_mem_steer
  import cpn_pkg::*;
#(
    parameter cpn_geom_t GEOM = GEOM_MID,
    localparam int WIDTH = int'(GEOM.width),
    localparam int MUX_W = $clog2(GEOM.col_mux),
    localparam int ROW_W = $clog2(GEOM.depth) - MUX_W
) (
    // The reserved bits of the word steer nothing
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_repair_word_t                      word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [MAX_SPARE_COLS-1:0] pending,
    output logic             [MAX_SPARE_COLS-1:0] read_spare_en,
    input  logic                                  access_en,
    input  logic                                  access_we,
    input  logic             [         ROW_W-1:0] access_row,
    input  logic             [         MUX_W-1:0] access_colsel,
    input  logic             [         WIDTH-1:0] access_wdata,
    output cpn_raw_req_t                          raw_req,
    input  logic             [ MAX_RAW_WIDTH-1:0] raw_rdata,
    output logic             [         WIDTH-1:0] rdata
);

  localparam int SPARE_COLS = int'(GEOM.spare_cols);
  localparam int SPARE_ROWS = int'(GEOM.spare_rows);
  localparam int ROWS = int'(GEOM.depth / GEOM.col_mux);
  localparam int RAW_ROW_W = ROW_W + 1;
  localparam int IO_SPACE = 2 ** IO_INDEX_W;

  logic [MAX_SPARE_ROWS-1:0] row_hit;
  logic [RAW_ROW_W-1:0] raw_row;
  logic [MAX_SPARE_COLS-1:0] write_spare_en;
  logic [MAX_SPARE_COLS-1:0] spare_wdata;
  logic [IO_SPACE-1:0] wdata_wide;
  logic [MAX_RAW_WIDTH-1:0] raw_wdata;

  // Match enabled spare rows
  always_comb begin
    row_hit = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      row_hit[i] = word.row[i].en && word.row[i].row == ROW_ADDR_W'(access_row);
    end
  end

  // Remap to the lowest matching spare row
  always_comb begin
    raw_row = {1'b0, access_row};
    for (int i = SPARE_ROWS - 1; i >= 0; i--) begin
      if (row_hit[i]) raw_row = RAW_ROW_W'(ROWS + i);
    end
  end

  // Decode spare columns usable for writes and reads
  always_comb begin
    write_spare_en = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      write_spare_en[j] = word.col[j].en && int'(word.col[j].io) < WIDTH;
    end
  end

  assign read_spare_en = write_spare_en & ~pending;

  // Copy the replaced IO into each spare in use
  assign wdata_wide = IO_SPACE'(access_wdata);

  always_comb begin
    spare_wdata = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      spare_wdata[j] = write_spare_en[j] && wdata_wide[word.col[j].io];
    end
  end

  always_comb begin
    raw_wdata = '0;
    raw_wdata[WIDTH-1:0] = access_wdata;
    for (int j = 0; j < SPARE_COLS; j++) begin
      raw_wdata[WIDTH+j] = spare_wdata[j];
    end
  end

  // Drive the raw port, all zero when idle
  always_comb begin
    raw_req = '0;
    if (access_en) begin
      raw_req.en = 1'b1;
      raw_req.we = access_we;
      raw_req.addr = RAW_ADDR_W'({raw_row, access_colsel});
      raw_req.wdata = access_we ? raw_wdata : '0;
    end
  end

  // Take each replaced IO from its spare, lowest field first
  always_comb begin
    rdata = raw_rdata[WIDTH-1:0];
    for (int k = 0; k < WIDTH; k++) begin
      for (int j = SPARE_COLS - 1; j >= 0; j--) begin
        if (read_spare_en[j] && int'(word.col[j].io) == k) rdata[k] = raw_rdata[WIDTH+j];
      end
    end
  end

  // Check the raw address stays inside the array
  always_comb begin
    if (access_en) begin
      assert final (int'(raw_req.addr) < int'(cpn_raw_depth(GEOM)))
      else $error("cpn_mem_steer: raw address past the array");
    end
  end

endmodule
