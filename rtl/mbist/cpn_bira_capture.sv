// Redundancy analyzer fail table

module cpn_bira_capture
  import cpn_pkg::*;
#(
    parameter int unsigned ROWS = 18,
    parameter int unsigned COLS = 20,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 4,
    localparam int unsigned ROW_SLOT_W = $clog2(ROWS + 1),
    localparam int unsigned COL_SLOT_W = $clog2(COLS + 1)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            clear,
    input  logic           [  IO_INDEX_W:0]                 geom_width,
    input  logic           [  ROW_ADDR_W:0]                 geom_rows,
    input  logic           [           2:0]                 geom_spare_cols,
    input  logic           [           1:0]                 geom_spare_rows,
    // A spare column covers every column select, so the select is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  cpn_bist_fail_t                                  fail,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                            pending,
    output logic                                            any_fail,
    output logic                                            overflow,
    output logic           [      ROWS-1:0]                 rt_valid,
    output logic           [      ROWS-1:0][ROW_ADDR_W-1:0] rt_row,
    output logic           [      ROWS-1:0]                 rt_must,
    output logic           [      ROWS-1:0][      COLS-1:0] rt_cols,
    output logic           [      ROWS-1:0][SPARE_COLS-1:0] rt_spare,
    output logic           [      COLS-1:0]                 ct_valid,
    output logic           [      COLS-1:0][IO_INDEX_W-1:0] ct_io,
    output logic           [      COLS-1:0]                 ct_must,
    output logic           [      COLS-1:0][SPARE_ROWS-1:0] ct_spare,
    output logic           [SPARE_COLS-1:0]                 col_bad,
    output logic           [SPARE_ROWS-1:0]                 row_bad,
    output logic           [SPARE_ROWS-1:0][SPARE_COLS-1:0] cross_fail,
    output logic           [ROW_SLOT_W-1:0]                 row_fill
);

  localparam int unsigned PICKS = 4;
  localparam int unsigned IO_COUNT_W = 3;

  // Extraction stage 1
  logic                                     s1_valid;
  logic [     ROW_ADDR_W:0]                 s1_row;
  logic [MAX_RAW_WIDTH-1:0]                 s1_data;
  logic [   SPARE_COLS-1:0]                 s1_spare;
  logic                                     s1_any;
  logic [   IO_INDEX_W-1:0]                 s1_low;
  logic [   IO_INDEX_W-1:0]                 s1_high;

  // Extraction stage 2
  logic                                     s2_valid;
  logic                                     s2_data_row;
  logic                                     s2_spare_row;
  logic [   ROW_ADDR_W-1:0]                 s2_row;
  logic                                     s2_spare_index;
  logic [   SPARE_COLS-1:0]                 s2_spare;
  logic [        PICKS-1:0]                 s2_pick_valid;
  logic [        PICKS-1:0][IO_INDEX_W-1:0] s2_pick;
  logic                                     s2_more;

  // Table bookkeeping
  logic [         ROWS-1:0][IO_COUNT_W-1:0] rt_ios;
  logic [         COLS-1:0][           1:0] ct_count;
  logic [   COL_SLOT_W-1:0]                 col_fill;
  logic [   SPARE_COLS-1:0][           1:0] spare_col_count;
  logic [   SPARE_ROWS-1:0][IO_COUNT_W-1:0] spare_row_count;

  // Stage 1 inputs
  logic [MAX_RAW_WIDTH-1:0]                 in_data;
  logic [   SPARE_COLS-1:0]                 in_spare;
  logic [MAX_RAW_WIDTH-1:0]                 s1_rest;
  logic                                     s2_any_next;
  logic [   IO_INDEX_W-1:0]                 s2_low_next;
  logic [   IO_INDEX_W-1:0]                 s2_high_next;
  logic [MAX_RAW_WIDTH-1:0]                 s2_rest_next;

  function automatic logic [IO_INDEX_W-1:0] lowest(input logic [MAX_RAW_WIDTH-1:0] vector);
    logic [IO_INDEX_W-1:0] index;
    index = '0;
    for (int i = MAX_RAW_WIDTH - 1; i >= 0; i--) begin
      if (vector[i]) index = IO_INDEX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [IO_INDEX_W-1:0] highest(input logic [MAX_RAW_WIDTH-1:0] vector);
    logic [IO_INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < MAX_RAW_WIDTH; i++) begin
      if (vector[i]) index = IO_INDEX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [MAX_RAW_WIDTH-1:0] one_hot(input logic [IO_INDEX_W-1:0] index);
    logic [MAX_RAW_WIDTH-1:0] vector;
    vector = '0;
    vector[index] = 1'b1;
    return vector;
  endfunction

  // Split logical IOs from spare columns
  always_comb begin
    for (int i = 0; i < MAX_RAW_WIDTH; i++) begin
      in_data[i] = fail.io_fail[i] && (i < int'(geom_width));
    end
    in_spare = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      for (int i = 0; i < MAX_RAW_WIDTH; i++) begin
        if (i == int'(geom_width) + j && j < int'(geom_spare_cols)) in_spare[j] = fail.io_fail[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_row   <= '0;
      s1_data  <= '0;
      s1_spare <= '0;
      s1_any   <= 1'b0;
      s1_low   <= '0;
      s1_high  <= '0;
    end else begin
      s1_valid <= fail.valid && !clear;
      s1_row   <= fail.row;
      s1_data  <= in_data;
      s1_spare <= in_spare;
      s1_any   <= |in_data;
      s1_low   <= lowest(in_data);
      s1_high  <= highest(in_data);
    end
  end

  // Pick the next two IOs from both ends
  assign s1_rest = s1_data & ~one_hot(s1_low) & ~one_hot(s1_high);
  assign s2_any_next = |s1_rest;
  assign s2_low_next = lowest(s1_rest);
  assign s2_high_next = highest(s1_rest);
  assign s2_rest_next = s1_rest & ~one_hot(s2_low_next) & ~one_hot(s2_high_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_data_row <= 1'b0;
      s2_spare_row <= 1'b0;
      s2_row <= '0;
      s2_spare_index <= 1'b0;
      s2_spare <= '0;
      s2_pick_valid <= '0;
      s2_pick <= '0;
      s2_more <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !clear;
      s2_data_row <= s1_row < geom_rows;
      s2_spare_row <= (s1_row >= geom_rows) && (s1_row < geom_rows + (ROW_ADDR_W + 1)'(geom_spare_rows));
      s2_row <= s1_row[ROW_ADDR_W-1:0];
      s2_spare_index <= s1_row[0];
      s2_spare <= s1_spare;
      s2_pick_valid <= {
        s2_any_next && (s2_high_next != s2_low_next),
        s2_any_next,
        s1_any && (s1_high != s1_low),
        s1_any
      };
      s2_pick <= {s2_high_next, s2_low_next, s1_high, s1_low};
      s2_more <= |s2_rest_next;
    end
  end

  assign pending = fail.valid || s1_valid || s2_valid;

  // Table update, one report per cycle
  logic                                  row_hit;
  logic [ROW_SLOT_W-1:0]                 row_slot;
  logic [     PICKS-1:0]                 io_hit;
  logic [     PICKS-1:0][COL_SLOT_W-1:0] io_slot;
  logic [     PICKS-1:0][COL_SLOT_W-1:0] new_slot;
  logic [     PICKS-1:0]                 io_in_row;
  logic [     PICKS-1:0]                 io_in_spare_row;
  logic [           2:0]                 new_ios;
  logic [           2:0]                 added_ios;
  logic [           2:0]                 spare_row_ios;
  logic [  IO_COUNT_W:0]                 union_ios;
  logic                                  row_must_before;
  logic                                  row_must_after;
  logic                                  keep_row;
  logic                                  record_ios;
  logic                                  add_spare_row_ios;
  logic                                  overflow_now;
  logic [SPARE_COLS-1:0]                 set_spare;
  logic [      COLS-1:0]                 row_cols_add;
  logic [      COLS-1:0]                 ct_must_next;
  logic [      COLS-1:0][           1:0] ct_count_next;
  logic [SPARE_COLS-1:0]                 col_bad_next;
  logic [SPARE_COLS-1:0][           1:0] spare_col_count_next;
  logic                                  spare_ok;
  logic [      ROWS-1:0]                 row_match;
  logic [     PICKS-1:0][      COLS-1:0] io_match;
  logic [     PICKS-1:0][      COLS-1:0] slot_match;
  logic [IO_COUNT_W-1:0]                 row_ios_before;
  logic [      COLS-1:0]                 row_cols_before;
  logic [SPARE_COLS-1:0]                 row_spare_before;
  logic [      COLS-1:0]                 spare_row_cols;
  logic                                  spare_row_bad;
  logic [IO_COUNT_W-1:0]                 spare_row_used;

  always_comb begin
    // Look up the row and every picked IO
    row_hit   = 1'b0;
    row_slot  = '0;
    row_match = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (rt_valid[i] && rt_row[i] == s2_row) begin
        row_hit = 1'b1;
        row_slot = ROW_SLOT_W'(i);
        row_match[i] = 1'b1;
      end
    end
    io_hit   = '0;
    io_slot  = '0;
    io_match = '0;
    for (int k = 0; k < PICKS; k++) begin
      for (int j = 0; j < COLS; j++) begin
        if (ct_valid[j] && ct_io[j] == s2_pick[k]) begin
          io_hit[k] = 1'b1;
          io_slot[k] = COL_SLOT_W'(j);
          io_match[k][j] = 1'b1;
        end
      end
    end

    // State of the row found
    row_ios_before   = '0;
    row_must_before  = 1'b0;
    row_cols_before  = '0;
    row_spare_before = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (row_match[i]) begin
        row_ios_before   = row_ios_before | rt_ios[i];
        row_must_before  = row_must_before | rt_must[i];
        row_cols_before  = row_cols_before | rt_cols[i];
        row_spare_before = row_spare_before | rt_spare[i];
      end
    end

    // Spare row addressed, if any
    spare_row_cols = '0;
    spare_row_bad  = 1'b0;
    spare_row_used = '0;
    for (int r = 0; r < SPARE_ROWS; r++) begin
      if (r == int'(s2_spare_index)) begin
        for (int j = 0; j < COLS; j++) spare_row_cols[j] = ct_spare[j][r];
        spare_row_bad  = row_bad[r];
        spare_row_used = spare_row_count[r];
      end
    end

    // Give IOs without an entry the next free slots
    new_ios = '0;
    new_slot = '0;
    slot_match = '0;
    for (int k = 0; k < PICKS; k++) begin
      new_slot[k] = col_fill + COL_SLOT_W'(new_ios);
      if (s2_pick_valid[k] && !io_hit[k]) new_ios = new_ios + 3'd1;
      for (int j = 0; j < COLS; j++) begin
        slot_match[k][j] = io_hit[k] ? io_match[k][j] : (COL_SLOT_W'(j) == new_slot[k]);
      end
    end

    // IOs already recorded for this row or spare row
    for (int k = 0; k < PICKS; k++) begin
      io_in_row[k] = (io_match[k] & row_cols_before) != '0;
      io_in_spare_row[k] = (io_match[k] & spare_row_cols) != '0;
    end

    added_ios = '0;
    for (int k = 0; k < PICKS; k++) begin
      if (s2_pick_valid[k] && !io_in_row[k]) added_ios = added_ios + 3'd1;
    end
    union_ios = (IO_COUNT_W + 1)'(row_ios_before) + (IO_COUNT_W + 1)'(added_ios);
    row_must_after = row_must_before || s2_more || (union_ios > (IO_COUNT_W + 1)'(geom_spare_cols));
    record_ios = s2_data_row && !row_must_after && (s2_pick_valid != '0);

    // Count new rows per IO and mark must-repair IOs
    keep_row = s2_data_row && row_must_after;
    ct_must_next = ct_must;
    ct_count_next = ct_count;
    row_cols_add = '0;
    if (record_ios) begin
      for (int k = 0; k < PICKS; k++) begin
        if (s2_pick_valid[k]) begin
          row_cols_add = row_cols_add | slot_match[k];
          if (!io_in_row[k]) begin
            for (int j = 0; j < COLS; j++) begin
              if (slot_match[k][j]) begin
                if (!io_hit[k]) begin
                  ct_count_next[j] = 2'd0;
                  ct_must_next[j]  = 1'b0;
                end
                if (!ct_must_next[j]) begin
                  if (ct_count_next[j] == 2'(geom_spare_rows)) begin
                    ct_must_next[j] = 1'b1;
                  end else begin
                    ct_count_next[j] = ct_count_next[j] + 2'd1;
                    keep_row = 1'b1;
                  end
                end
              end
            end
          end
        end
      end
    end

    // Spare-column fails in a logical row
    col_bad_next = col_bad;
    spare_col_count_next = spare_col_count;
    set_spare = '0;
    if (s2_data_row) begin
      for (int c = 0; c < SPARE_COLS; c++) begin
        if (s2_spare[c] && !col_bad[c] && !row_spare_before[c]) begin
          if (spare_col_count[c] == 2'(geom_spare_rows)) begin
            col_bad_next[c] = 1'b1;
          end else begin
            spare_col_count_next[c] = spare_col_count[c] + 2'd1;
            set_spare[c] = 1'b1;
            keep_row = 1'b1;
          end
        end
      end
    end

    // Logical-IO fails in a spare row
    spare_ok = s2_spare_row && !spare_row_bad;
    spare_row_ios = '0;
    for (int k = 0; k < PICKS; k++) begin
      if (s2_pick_valid[k] && !io_in_spare_row[k]) spare_row_ios = spare_row_ios + 3'd1;
    end
    add_spare_row_ios = spare_ok && !s2_more &&
        ((IO_COUNT_W + 1)'(spare_row_used) + (IO_COUNT_W + 1)'(spare_row_ios) <=
         (IO_COUNT_W + 1)'(geom_spare_cols));

    // Entries that do not fit mean an unrepairable macro
    overflow_now = 1'b0;
    if (!row_hit && keep_row && row_fill == ROW_SLOT_W'(ROWS)) overflow_now = 1'b1;
    if ((record_ios || add_spare_row_ios) &&
        (COL_SLOT_W + 1)'(col_fill) + (COL_SLOT_W + 1)'(new_ios) > (COL_SLOT_W + 1)'(COLS)) begin
      overflow_now = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_fail <= 1'b0;
      overflow <= 1'b0;
      rt_valid <= '0;
      rt_row <= '0;
      rt_must <= '0;
      rt_cols <= '0;
      rt_spare <= '0;
      rt_ios <= '0;
      row_fill <= '0;
      ct_valid <= '0;
      ct_io <= '0;
      ct_must <= '0;
      ct_count <= '0;
      ct_spare <= '0;
      col_fill <= '0;
      col_bad <= '0;
      row_bad <= '0;
      spare_col_count <= '0;
      spare_row_count <= '0;
      cross_fail <= '0;
    end else if (clear) begin
      any_fail <= 1'b0;
      overflow <= 1'b0;
      rt_valid <= '0;
      rt_must <= '0;
      rt_cols <= '0;
      rt_spare <= '0;
      rt_ios <= '0;
      row_fill <= '0;
      ct_valid <= '0;
      ct_must <= '0;
      ct_count <= '0;
      ct_spare <= '0;
      col_fill <= '0;
      col_bad <= '0;
      row_bad <= '0;
      spare_col_count <= '0;
      spare_row_count <= '0;
      cross_fail <= '0;
    end else if (s2_valid) begin
      any_fail <= 1'b1;
      if (overflow_now) begin
        overflow <= 1'b1;
      end else if (!overflow) begin
        // Logical row
        if (s2_data_row) begin
          col_bad <= col_bad_next;
          spare_col_count <= spare_col_count_next;
          if (record_ios) begin
            ct_must  <= ct_must_next;
            ct_count <= ct_count_next;
          end
          if (row_hit) begin
            rt_must[row_slot]  <= row_must_after;
            rt_spare[row_slot] <= row_spare_before | set_spare;
            if (record_ios) begin
              rt_cols[row_slot] <= row_cols_before | row_cols_add;
              rt_ios[row_slot]  <= IO_COUNT_W'(union_ios);
            end
          end else if (keep_row) begin
            rt_valid[row_fill] <= 1'b1;
            rt_row[row_fill] <= s2_row;
            rt_must[row_fill] <= row_must_after;
            rt_spare[row_fill] <= set_spare;
            rt_cols[row_fill] <= record_ios ? row_cols_add : '0;
            rt_ios[row_fill] <= record_ios ? IO_COUNT_W'(union_ios) : '0;
            row_fill <= row_fill + ROW_SLOT_W'(1);
          end
        end

        // Spare row
        if (s2_spare_row) begin
          for (int r = 0; r < SPARE_ROWS; r++) begin
            if (r == int'(s2_spare_index)) cross_fail[r] <= cross_fail[r] | s2_spare;
          end
          if (spare_ok && !add_spare_row_ios && (s2_pick_valid != '0)) begin
            row_bad[s2_spare_index] <= 1'b1;
          end
          if (add_spare_row_ios) begin
            spare_row_count[s2_spare_index] <= spare_row_used + IO_COUNT_W'(spare_row_ios);
            for (int k = 0; k < PICKS; k++) begin
              if (s2_pick_valid[k]) begin
                if (io_hit[k]) begin
                  ct_spare[io_slot[k]][s2_spare_index] <= 1'b1;
                end else begin
                  ct_spare[new_slot[k]][s2_spare_index] <= 1'b1;
                end
              end
            end
          end
        end

        // New IO entries
        if (record_ios || add_spare_row_ios) begin
          for (int k = 0; k < PICKS; k++) begin
            if (s2_pick_valid[k] && !io_hit[k]) begin
              ct_valid[new_slot[k]] <= 1'b1;
              ct_io[new_slot[k]] <= s2_pick[k];
            end
          end
          col_fill <= col_fill + COL_SLOT_W'(new_ios);
        end
      end
    end
  end

  // Invariants
  assert property (@(posedge clk) disable iff (!rst_n) row_fill <= ROW_SLOT_W'(ROWS))
  else $error("cpn_bira_capture: row table past its size");
  assert property (@(posedge clk) disable iff (!rst_n) col_fill <= COL_SLOT_W'(COLS))
  else $error("cpn_bira_capture: IO table past its size");
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> !(s2_data_row && s2_spare_row))
  else $error("cpn_bira_capture: report in a logical and a spare row");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && !overflow && !overflow_now && s2_data_row && !row_hit && keep_row |=>
      rt_valid[$past(
      row_fill
  )])
  else $error("cpn_bira_capture: new row entry not written");

endmodule
