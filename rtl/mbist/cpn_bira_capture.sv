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
  localparam int unsigned PICK_COUNT_W = $clog2(PICKS + 1);

  typedef logic [MAX_RAW_WIDTH-1:0] raw_t;
  typedef logic [PICKS:0][PICKS:0] ahead_t;

  // Input stage
  logic                                    s0_valid;
  logic   [  ROW_ADDR_W:0]                 s0_row;
  raw_t                                    s0_io_fail;
  raw_t                                    width_mask;
  raw_t                                    width_at;

  // Extraction stage 1
  logic                                    s1_valid;
  logic   [  ROW_ADDR_W:0]                 s1_row;
  raw_t                                    s1_rest;
  logic   [SPARE_COLS-1:0]                 s1_spare;
  logic                                    s1_any;
  logic   [IO_INDEX_W-1:0]                 s1_low;
  logic   [IO_INDEX_W-1:0]                 s1_high;

  // Extraction stage 2
  logic                                    s2_valid;
  logic                                    s2_data_row;
  logic                                    s2_spare_row;
  logic   [ROW_ADDR_W-1:0]                 s2_row;
  logic                                    s2_spare_index;
  logic   [SPARE_COLS-1:0]                 s2_spare;
  logic   [     PICKS-1:0]                 s2_pick_valid;
  logic   [     PICKS-1:0][IO_INDEX_W-1:0] s2_pick;
  logic                                    s2_more;

  // Lookup stage
  logic                                    s3_valid;
  logic                                    s3_data_row;
  logic                                    s3_spare_row;
  logic   [ROW_ADDR_W-1:0]                 s3_row;
  logic                                    s3_spare_index;
  logic   [SPARE_COLS-1:0]                 s3_spare;
  logic   [     PICKS-1:0]                 s3_pick_valid;
  logic   [     PICKS-1:0][IO_INDEX_W-1:0] s3_pick;
  logic                                    s3_more;
  logic                                    s3_row_hit;
  logic   [      ROWS-1:0]                 s3_row_match;
  logic   [     PICKS-1:0]                 s3_io_hit;
  logic   [     PICKS-1:0]                 s3_fresh;
  ahead_t                                  s3_ahead;
  logic   [     PICKS-1:0][      COLS-1:0] s3_io_match;
  logic   [IO_COUNT_W-1:0]                 s3_row_ios;
  logic                                    s3_row_must;
  logic   [      COLS-1:0]                 s3_row_cols;
  logic   [SPARE_COLS-1:0]                 s3_row_spare;
  logic   [     PICKS-1:0]                 s3_io_in_row;
  logic   [     PICKS-1:0]                 s3_io_in_spare_row;

  // Table bookkeeping
  logic   [      ROWS-1:0][IO_COUNT_W-1:0] rt_ios;
  logic   [      COLS-1:0][           1:0] ct_count;
  logic   [COL_SLOT_W-1:0]                 col_fill;
  logic   [SPARE_COLS-1:0][           1:0] spare_col_count;
  logic   [SPARE_ROWS-1:0][IO_COUNT_W-1:0] spare_row_count;

  // Extraction
  raw_t                                    in_data;
  logic   [SPARE_COLS-1:0]                 in_spare;
  raw_t                                    in_below;
  raw_t                                    in_above;
  raw_t                                    rest_below;
  raw_t                                    rest_above;

  // Bit i is set when a bit below i is set
  function automatic raw_t any_below(input raw_t vector);
    raw_t seen;
    seen = vector << 1;
    for (int span = 1; span < MAX_RAW_WIDTH; span = span * 2) seen = seen | (seen << span);
    return seen;
  endfunction

  // Bit i is set when a bit above i is set
  function automatic raw_t any_above(input raw_t vector);
    raw_t seen;
    seen = vector >> 1;
    for (int span = 1; span < MAX_RAW_WIDTH; span = span * 2) seen = seen | (seen >> span);
    return seen;
  endfunction

  function automatic logic [IO_INDEX_W-1:0] encode(input raw_t one_hot);
    logic [IO_INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < MAX_RAW_WIDTH; i++) begin
      if (one_hot[i]) index = index | IO_INDEX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [ROWS-1:0] match_rows(input logic [ROWS-1:0] valid,
                                                 input logic [ROWS-1:0][ROW_ADDR_W-1:0] rows,
                                                 input logic [ROW_ADDR_W-1:0] row);
    logic [ROWS-1:0] match;
    for (int i = 0; i < ROWS; i++) match[i] = valid[i] && rows[i] == row;
    return match;
  endfunction

  function automatic logic [COLS-1:0] match_ios(input logic [COLS-1:0] valid,
                                                input logic [COLS-1:0][IO_INDEX_W-1:0] ios,
                                                input logic [IO_INDEX_W-1:0] io);
    logic [COLS-1:0] match;
    for (int j = 0; j < COLS; j++) match[j] = valid[j] && ios[j] == io;
    return match;
  endfunction

  // Count the new IOs ahead of each pick, one-hot
  function automatic ahead_t count_ahead(input logic [PICKS-1:0] fresh);
    ahead_t ahead;
    ahead = '0;
    ahead[0][0] = 1'b1;
    for (int k = 0; k < PICKS; k++) ahead[k+1] = fresh[k] ? ahead[k] << 1 : ahead[k];
    return ahead;
  endfunction

  // Register the report and the width mask. The mask keeps the wide
  // decode of geom_width off the extraction path. geom_width is loaded with
  // clear, so the mask is ready before the first report leaves this stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid   <= 1'b0;
      s0_row     <= '0;
      s0_io_fail <= '0;
      width_mask <= '0;
    end else begin
      s0_valid   <= fail.valid && !clear;
      s0_row     <= fail.row;
      s0_io_fail <= fail.io_fail;
      for (int i = 0; i < MAX_RAW_WIDTH; i++) width_mask[i] <= i < int'(geom_width);
    end
  end

  // Split logical IOs from spare columns
  assign width_at = ~width_mask & {width_mask[MAX_RAW_WIDTH-2:0], 1'b1};

  always_comb begin
    in_data  = s0_io_fail & width_mask;
    in_spare = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      in_spare[j] = j < int'(geom_spare_cols) && (s0_io_fail & (width_at << j)) != '0;
    end
  end

  // Take the lowest and highest IO, keep the rest
  assign in_below = any_below(in_data);
  assign in_above = any_above(in_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_row   <= '0;
      s1_rest  <= '0;
      s1_spare <= '0;
      s1_any   <= 1'b0;
      s1_low   <= '0;
      s1_high  <= '0;
    end else begin
      s1_valid <= s0_valid && !clear;
      s1_row   <= s0_row;
      s1_rest  <= in_data & in_below & in_above;
      s1_spare <= in_spare;
      s1_any   <= |in_data;
      s1_low   <= encode(in_data & ~in_below);
      s1_high  <= encode(in_data & ~in_above);
    end
  end

  // Pick the next two IOs from both ends
  assign rest_below = any_below(s1_rest);
  assign rest_above = any_above(s1_rest);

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
      s2_pick_valid <= {|(s1_rest & rest_below), |s1_rest, s1_any && (s1_high != s1_low), s1_any};
      s2_pick <= {encode(s1_rest & ~rest_above), encode(s1_rest & ~rest_below), s1_high, s1_low};
      s2_more <= |(s1_rest & rest_below & rest_above);
    end
  end

  // Table update, one report per cycle
  logic                                row_hit;
  logic   [       PICKS-1:0]           io_hit;
  logic   [       PICKS-1:0][COLS-1:0] new_slot;
  logic   [       PICKS-1:0][COLS-1:0] fill_at;
  logic   [       PICKS-1:0]           io_in_row;
  logic   [       PICKS-1:0]           io_in_spare_row;
  logic   [PICK_COUNT_W-1:0]           new_ios;
  logic   [         PICKS:0]           ios_fit;
  logic   [             2:0]           added_ios;
  logic   [             2:0]           spare_row_ios;
  logic   [    IO_COUNT_W:0]           union_ios;
  logic                                row_full;
  logic                                row_must_before;
  logic                                row_must_after;
  logic                                keep_row;
  logic                                record_ios;
  logic                                add_spare_row_ios;
  logic                                overflow_now;
  logic   [       PICKS-1:0]           fresh;
  logic   [       PICKS-1:0][COLS-1:0] fresh_slot;
  ahead_t                              ahead;
  logic                                ios_fit_now;
  logic                                row_slot_free;
  logic   [       PICKS-1:0][COLS-1:0] io_slot_write;
  logic                                write_ok;
  logic                                row_new;
  logic                                row_write;
  logic                                cols_write;
  logic                                spare_write;
  logic                                ios_write;
  logic   [       PICKS-1:0]           io_write;
  logic   [       PICKS-1:0][COLS-1:0] io_new;
  logic   [  SPARE_COLS-1:0]           set_spare;
  logic   [        COLS-1:0]           row_cols_add;
  logic   [        COLS-1:0]           slot_touched;
  logic   [        COLS-1:0]           slot_fresh;
  logic   [        COLS-1:0]           ct_must_next;
  logic   [        COLS-1:0][     1:0] ct_count_next;
  logic   [  SPARE_COLS-1:0]           col_bad_next;
  logic   [  SPARE_COLS-1:0][     1:0] spare_col_count_next;
  logic                                spare_ok;
  logic   [  IO_COUNT_W-1:0]           row_ios_before;
  logic   [        COLS-1:0]           row_cols_before;
  logic   [  SPARE_COLS-1:0]           row_spare_before;
  logic   [  IO_COUNT_W-1:0]           row_ios_after;
  logic   [        COLS-1:0]           row_cols_after;
  logic   [  SPARE_COLS-1:0]           row_spare_after;
  logic                                spare_row_bad;
  logic   [  IO_COUNT_W-1:0]           spare_row_used;

  // Slots that the next new IOs would take
  always_comb begin
    for (int c = 0; c < PICKS; c++) begin
      for (int j = 0; j < COLS; j++) begin
        fill_at[c][j] = (COL_SLOT_W + 1)'(j) == (COL_SLOT_W + 1)'(col_fill) + (COL_SLOT_W + 1)'(c);
      end
    end
    for (int c = 0; c <= PICKS; c++) begin
      ios_fit[c] = (COL_SLOT_W + 1)'(col_fill) + (COL_SLOT_W + 1)'(c) <= (COL_SLOT_W + 1)'(COLS);
    end
  end

  always_comb begin
    row_hit = s3_row_hit;
    io_hit = s3_io_hit;
    row_full = row_fill == ROW_SLOT_W'(ROWS);
    row_ios_before = s3_row_ios;
    row_must_before = s3_row_must;
    row_cols_before = s3_row_cols;
    row_spare_before = s3_row_spare;
    io_in_row = s3_io_in_row;
    io_in_spare_row = s3_io_in_spare_row;

    // Spare row addressed, if any
    spare_row_bad = 1'b0;
    spare_row_used = '0;
    for (int r = 0; r < SPARE_ROWS; r++) begin
      if (r == int'(s3_spare_index)) begin
        spare_row_bad  = row_bad[r];
        spare_row_used = spare_row_count[r];
      end
    end

    // Give IOs without an entry the next free slots
    fresh   = s3_fresh;
    ahead   = s3_ahead;
    new_ios = '0;
    for (int k = 0; k < PICKS; k++) begin
      fresh_slot[k] = '0;
      for (int c = 0; c < PICKS; c++) begin
        if (ahead[k][c]) fresh_slot[k] = fresh_slot[k] | fill_at[c];
      end
      new_slot[k] = io_hit[k] ? s3_io_match[k] : fresh_slot[k];
      if (fresh[k]) new_ios = new_ios + PICK_COUNT_W'(1);
    end
    ios_fit_now = (ahead[PICKS] & ios_fit) != '0;

    // Record the IOs unless the row must be repaired
    added_ios   = '0;
    for (int k = 0; k < PICKS; k++) begin
      if (s3_pick_valid[k] && !io_in_row[k]) added_ios = added_ios + 3'd1;
    end
    union_ios = (IO_COUNT_W + 1)'(row_ios_before) + (IO_COUNT_W + 1)'(added_ios);
    row_must_after = row_must_before || s3_more || (union_ios > (IO_COUNT_W + 1)'(geom_spare_cols));
    record_ios = s3_data_row && !row_must_after && (s3_pick_valid != '0);

    // Count new rows per IO and mark must-repair IOs
    row_cols_add = '0;
    slot_touched = '0;
    slot_fresh = '0;
    for (int k = 0; k < PICKS; k++) begin
      if (s3_pick_valid[k]) begin
        row_cols_add = row_cols_add | new_slot[k];
        if (!io_in_row[k]) begin
          slot_touched = slot_touched | new_slot[k];
          if (!io_hit[k]) slot_fresh = slot_fresh | new_slot[k];
        end
      end
    end
    keep_row = s3_data_row && row_must_after;
    ct_must_next = ct_must;
    ct_count_next = ct_count;
    for (int j = 0; j < COLS; j++) begin
      if (slot_touched[j]) begin
        if (slot_fresh[j]) begin
          ct_count_next[j] = 2'd0;
          ct_must_next[j]  = 1'b0;
        end
        if (!ct_must_next[j]) begin
          if (ct_count_next[j] == 2'(geom_spare_rows)) begin
            ct_must_next[j] = 1'b1;
          end else begin
            ct_count_next[j] = ct_count_next[j] + 2'd1;
            if (record_ios) keep_row = 1'b1;
          end
        end
      end
    end

    // Spare-column fails in a logical row
    col_bad_next = col_bad;
    spare_col_count_next = spare_col_count;
    set_spare = '0;
    if (s3_data_row) begin
      for (int c = 0; c < SPARE_COLS; c++) begin
        if (s3_spare[c] && !col_bad[c] && !row_spare_before[c]) begin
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
    spare_ok = s3_spare_row && !spare_row_bad;
    spare_row_ios = '0;
    for (int k = 0; k < PICKS; k++) begin
      if (s3_pick_valid[k] && !io_in_spare_row[k]) spare_row_ios = spare_row_ios + 3'd1;
    end
    add_spare_row_ios = spare_ok && !s3_more &&
        ((IO_COUNT_W + 1)'(spare_row_used) + (IO_COUNT_W + 1)'(spare_row_ios) <=
         (IO_COUNT_W + 1)'(geom_spare_cols));

    // Entries that do not fit mean an unrepairable macro
    overflow_now = (!row_hit && keep_row && row_full) ||
        ((record_ios || add_spare_row_ios) && !ios_fit_now);

    // Row entry as written
    row_ios_after = record_ios ? IO_COUNT_W'(union_ios) : row_ios_before;
    row_cols_after = record_ios ? row_cols_before | row_cols_add : row_cols_before;
    row_spare_after = row_spare_before | set_spare;

    // Write enables, also forwarded to the lookup. They leave out
    // overflow_now to keep it off the enables, so the report that overflows
    // may still write entries that fit. Nothing reads the table after an
    // overflow.
    write_ok = s3_valid && !overflow;
    row_slot_free = write_ok && s3_data_row && !row_hit && !row_full;
    row_new = row_slot_free && keep_row;
    row_write = write_ok && s3_data_row && (row_hit || row_new);
    cols_write = row_write && record_ios;
    spare_write = write_ok && s3_spare_row && add_spare_row_ios;
    ios_write = write_ok && (record_ios || add_spare_row_ios) && ios_fit_now;
    for (int k = 0; k < PICKS; k++) begin
      io_write[k] = ios_write && fresh[k];
      io_new[k] = io_write[k] ? fresh_slot[k] : '0;
      io_slot_write[k] = (write_ok && fresh[k]) ? fresh_slot[k] : '0;
    end
  end

  // Look up the row and every picked IO, and what the table holds of them.
  // The entries written by the report ahead in this same cycle are not in
  // the table yet, so they are forwarded.
  logic                               same_row;
  logic                               same_spare_row;
  logic   [     PICKS-1:0][PICKS-1:0] same_pick;
  logic   [      COLS-1:0]            table_row_cols;
  logic   [      COLS-1:0]            table_spare_cols;
  logic                               row_hit_next;
  logic   [      ROWS-1:0]            row_match_next;
  logic   [IO_COUNT_W-1:0]            row_ios_next;
  logic                               row_must_next;
  logic   [      COLS-1:0]            row_cols_next;
  logic   [SPARE_COLS-1:0]            row_spare_next;
  logic   [     PICKS-1:0]            io_hit_next;
  logic   [     PICKS-1:0]            table_io_hit;
  logic   [     PICKS-1:0]            fresh_kept;
  logic   [     PICKS-1:0]            fresh_written;
  logic   [     PICKS-1:0]            fresh_next;
  ahead_t                             ahead_next;
  logic   [     PICKS-1:0][ COLS-1:0] io_match_next;
  logic   [     PICKS-1:0]            io_in_row_next;
  logic   [     PICKS-1:0]            io_in_spare_row_next;

  always_comb begin
    same_row = s3_row == s2_row;
    same_spare_row = s3_spare_index == s2_spare_index;
    for (int k = 0; k < PICKS; k++) begin
      for (int m = 0; m < PICKS; m++) same_pick[k][m] = s3_pick[m] == s2_pick[k];
    end

    // Read the table
    row_match_next = match_rows(rt_valid, rt_row, s2_row);
    row_ios_next   = '0;
    row_must_next  = 1'b0;
    table_row_cols = '0;
    row_spare_next = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (row_match_next[i]) begin
        row_ios_next   = row_ios_next | rt_ios[i];
        row_must_next  = row_must_next | rt_must[i];
        table_row_cols = table_row_cols | rt_cols[i];
        row_spare_next = row_spare_next | rt_spare[i];
      end
    end
    row_cols_next = table_row_cols;
    table_spare_cols = '0;
    for (int r = 0; r < SPARE_ROWS; r++) begin
      if (r == int'(s2_spare_index)) begin
        for (int j = 0; j < COLS; j++) table_spare_cols[j] = ct_spare[j][r];
      end
    end
    for (int k = 0; k < PICKS; k++) begin
      io_match_next[k] = match_ios(ct_valid, ct_io, s2_pick[k]);
      io_in_row_next[k] = (io_match_next[k] & table_row_cols) != '0;
      io_in_spare_row_next[k] = (io_match_next[k] & table_spare_cols) != '0;
      table_io_hit[k] = io_match_next[k] != '0;
    end

    // Forward the row entry
    row_hit_next = row_match_next != '0 || (row_new && same_row);
    for (int i = 0; i < ROWS; i++) begin
      if (row_new && same_row && row_fill == ROW_SLOT_W'(i)) row_match_next[i] = 1'b1;
    end
    if (row_write && same_row) begin
      row_ios_next   = row_ios_after;
      row_must_next  = row_must_after;
      row_cols_next  = row_cols_after;
      row_spare_next = row_spare_after;
    end

    // Find the new IOs for either outcome of the IO write ahead, so that
    // ios_write only selects between them
    for (int k = 0; k < PICKS; k++) begin
      fresh_kept[k] = s2_pick_valid[k] && !table_io_hit[k];
      fresh_written[k] = fresh_kept[k] && (same_pick[k] & fresh) == '0;
    end
    fresh_next = ios_write ? fresh_written : fresh_kept;
    ahead_next = ios_write ? count_ahead(fresh_written) : count_ahead(fresh_kept);

    // Forward the IO entries and the IOs added to the row or spare row
    for (int k = 0; k < PICKS; k++) begin
      io_hit_next[k] = table_io_hit[k] || (same_pick[k] & io_write) != '0;
      for (int m = 0; m < PICKS; m++) begin
        if (same_pick[k][m]) io_match_next[k] = io_match_next[k] | io_new[m];
      end
      if (cols_write && same_row && (same_pick[k] & s3_pick_valid) != '0) begin
        io_in_row_next[k] = 1'b1;
      end
      if (spare_write && same_spare_row && (same_pick[k] & s3_pick_valid) != '0) begin
        io_in_spare_row_next[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_data_row <= 1'b0;
      s3_spare_row <= 1'b0;
      s3_row <= '0;
      s3_spare_index <= 1'b0;
      s3_spare <= '0;
      s3_pick_valid <= '0;
      s3_pick <= '0;
      s3_more <= 1'b0;
      s3_row_hit <= 1'b0;
      s3_row_match <= '0;
      s3_io_hit <= '0;
      s3_fresh <= '0;
      s3_ahead <= '0;
      s3_io_match <= '0;
      s3_row_ios <= '0;
      s3_row_must <= 1'b0;
      s3_row_cols <= '0;
      s3_row_spare <= '0;
      s3_io_in_row <= '0;
      s3_io_in_spare_row <= '0;
    end else begin
      s3_valid <= s2_valid && !clear;
      s3_data_row <= s2_data_row;
      s3_spare_row <= s2_spare_row;
      s3_row <= s2_row;
      s3_spare_index <= s2_spare_index;
      s3_spare <= s2_spare;
      s3_pick_valid <= s2_pick_valid;
      s3_pick <= s2_pick;
      s3_more <= s2_more;
      s3_row_hit <= row_hit_next;
      s3_row_match <= row_match_next;
      s3_io_hit <= io_hit_next;
      s3_fresh <= fresh_next;
      s3_ahead <= ahead_next;
      s3_io_match <= io_match_next;
      s3_row_ios <= row_ios_next;
      s3_row_must <= row_must_next;
      s3_row_cols <= row_cols_next;
      s3_row_spare <= row_spare_next;
      s3_io_in_row <= io_in_row_next;
      s3_io_in_spare_row <= io_in_spare_row_next;
    end
  end

  assign pending = fail.valid || s0_valid || s1_valid || s2_valid || s3_valid;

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
    end else if (s3_valid) begin
      any_fail <= 1'b1;
      if (overflow_now) overflow <= 1'b1;
      if (!overflow) begin
        // Logical row
        if (s3_data_row) begin
          col_bad <= col_bad_next;
          spare_col_count <= spare_col_count_next;
          if (record_ios) begin
            ct_must  <= ct_must_next;
            ct_count <= ct_count_next;
          end
          for (int i = 0; i < ROWS; i++) begin
            if (s3_row_match[i]) begin
              rt_must[i]  <= row_must_after;
              rt_spare[i] <= row_spare_after;
              rt_cols[i]  <= row_cols_after;
              rt_ios[i]   <= row_ios_after;
            end
          end
          // Fill the free entry whether or not the row is kept, so that only
          // rt_valid and row_fill wait for keep_row. Every reader of the
          // table ignores entries without rt_valid.
          if (row_slot_free) begin
            rt_row[row_fill]   <= s3_row;
            rt_must[row_fill]  <= row_must_after;
            rt_spare[row_fill] <= set_spare;
            rt_cols[row_fill]  <= record_ios ? row_cols_add : '0;
            rt_ios[row_fill]   <= record_ios ? IO_COUNT_W'(union_ios) : '0;
          end
          if (row_new) begin
            rt_valid[row_fill] <= 1'b1;
            row_fill <= row_fill + ROW_SLOT_W'(1);
          end
        end

        // Spare row
        if (s3_spare_row) begin
          for (int r = 0; r < SPARE_ROWS; r++) begin
            if (r == int'(s3_spare_index)) cross_fail[r] <= cross_fail[r] | s3_spare;
          end
          if (spare_ok && !add_spare_row_ios && (s3_pick_valid != '0)) begin
            row_bad[s3_spare_index] <= 1'b1;
          end
          if (add_spare_row_ios) begin
            spare_row_count[s3_spare_index] <= spare_row_used + IO_COUNT_W'(spare_row_ios);
            for (int k = 0; k < PICKS; k++) begin
              for (int j = 0; j < COLS; j++) begin
                if (s3_pick_valid[k] && (io_hit[k] ? s3_io_match[k][j] : io_new[k][j])) begin
                  ct_spare[j][s3_spare_index] <= 1'b1;
                end
              end
            end
          end
        end

        // New IO entries. The IO is written to the free entry even when it is
        // not recorded, and only ct_valid waits for the decision.
        for (int k = 0; k < PICKS; k++) begin
          for (int j = 0; j < COLS; j++) begin
            if (io_slot_write[k][j]) ct_io[j] <= s3_pick[k];
            if (io_new[k][j]) ct_valid[j] <= 1'b1;
          end
        end
        if (ios_write) col_fill <= col_fill + COL_SLOT_W'(new_ios);
      end
    end
  end

  // Table as the lookup stage sees it, for the checks below
  logic [IO_COUNT_W-1:0] check_row_ios;
  logic                  check_row_must;
  logic [      COLS-1:0] check_row_cols;
  logic [SPARE_COLS-1:0] check_row_spare;
  logic [     PICKS-1:0] check_io_in_row;
  logic [     PICKS-1:0] check_io_in_spare_row;
  logic                  slot_shared;

  always_comb begin
    check_row_ios   = '0;
    check_row_must  = 1'b0;
    check_row_cols  = '0;
    check_row_spare = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (rt_valid[i] && rt_row[i] == s3_row) begin
        check_row_ios   = check_row_ios | rt_ios[i];
        check_row_must  = check_row_must | rt_must[i];
        check_row_cols  = check_row_cols | rt_cols[i];
        check_row_spare = check_row_spare | rt_spare[i];
      end
    end
    for (int k = 0; k < PICKS; k++) begin
      check_io_in_row[k] = 1'b0;
      check_io_in_spare_row[k] = 1'b0;
      for (int j = 0; j < COLS; j++) begin
        if (ct_valid[j] && ct_io[j] == s3_pick[k]) begin
          if (check_row_cols[j]) check_io_in_row[k] = 1'b1;
          if (ct_spare[j][s3_spare_index]) check_io_in_spare_row[k] = 1'b1;
        end
      end
    end

    // Picks are distinct IOs, so they never share an entry
    slot_shared = 1'b0;
    for (int k = 0; k < PICKS; k++) begin
      for (int m = k + 1; m < PICKS; m++) begin
        if (s3_pick_valid[k] && s3_pick_valid[m] && (new_slot[k] & new_slot[m]) != '0) begin
          slot_shared = 1'b1;
        end
      end
    end
  end

  // Invariants
  assert property (@(posedge clk) disable iff (!rst_n) row_fill <= ROW_SLOT_W'(ROWS))
  else $error("cpn_bira_capture: row table past its size");
  assert property (@(posedge clk) disable iff (!rst_n) col_fill <= COL_SLOT_W'(COLS))
  else $error("cpn_bira_capture: IO table past its size");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !(s3_data_row && s3_spare_row))
  else $error("cpn_bira_capture: report in a logical and a spare row");
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(geom_width) |-> $past(clear))
  else $error("cpn_bira_capture: width changed outside clear");
  assert property (@(posedge clk) disable iff (!rst_n) row_new |=> rt_valid[$past(row_fill)])
  else $error("cpn_bira_capture: new row entry not written");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> $onehot0(s3_row_match))
  else $error("cpn_bira_capture: row entered twice");
  assert property (@(posedge clk) disable iff (!rst_n) row_slot_free |-> !rt_valid[row_fill])
  else $error("cpn_bira_capture: free row entry in use");
  assert property (@(posedge clk) disable iff (!rst_n)
      ((io_slot_write[0] | io_slot_write[1] | io_slot_write[2] | io_slot_write[3]) & ct_valid) == '0)
  else $error("cpn_bira_capture: free IO entry in use");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !slot_shared)
  else $error("cpn_bira_capture: two picks on one IO entry");

  // Forwarded lookups match the table
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid |-> s3_fresh == (s3_pick_valid & ~s3_io_hit) && s3_ahead == count_ahead(
      s3_fresh
  ))
  else $error("cpn_bira_capture: new IO count differs from the lookup");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_row_match == match_rows(
      rt_valid, rt_row, s3_row
  ) && s3_row_hit == (s3_row_match != '0))
  else $error("cpn_bira_capture: row lookup differs from the table");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_io_match[0] == match_ios(
      ct_valid, ct_io, s3_pick[0]
  ) && s3_io_match[1] == match_ios(
      ct_valid, ct_io, s3_pick[1]
  ) && s3_io_match[2] == match_ios(
      ct_valid, ct_io, s3_pick[2]
  ) && s3_io_match[3] == match_ios(
      ct_valid, ct_io, s3_pick[3]
  ) && s3_io_hit ==
      {s3_io_match[3] != '0, s3_io_match[2] != '0, s3_io_match[1] != '0, s3_io_match[0] != '0})
  else $error("cpn_bira_capture: IO lookup differs from the table");
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && !overflow |-> s3_row_ios == check_row_ios && s3_row_must == check_row_must &&
      s3_row_cols == check_row_cols && s3_row_spare == check_row_spare)
  else $error("cpn_bira_capture: row entry differs from the table");
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && !overflow |-> (s3_io_in_row & s3_pick_valid) == (check_io_in_row & s3_pick_valid) &&
      (s3_io_in_spare_row & s3_pick_valid) == (check_io_in_spare_row & s3_pick_valid))
  else $error("cpn_bira_capture: IOs of the row differ from the table");

endmodule
