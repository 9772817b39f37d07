// Redundancy analyzer repair search

module cpn_bira_search
  import cpn_pkg::*;
#(
    parameter int unsigned ROWS = 18,
    parameter int unsigned COLS = 20,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 4,
    localparam int unsigned ROW_SLOT_W = $clog2(ROWS + 1),
    localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   go,
    input  logic [           2:0]                  geom_spare_cols,
    input  logic [           1:0]                  geom_spare_rows,
    input  logic [      ROWS-1:0]                  rt_valid,
    input  logic [      ROWS-1:0]                  rt_must,
    input  logic [      ROWS-1:0][       COLS-1:0] rt_cols,
    input  logic [      ROWS-1:0][ SPARE_COLS-1:0] rt_spare,
    input  logic [      COLS-1:0]                  ct_valid,
    input  logic [      COLS-1:0]                  ct_must,
    input  logic [      COLS-1:0][ SPARE_ROWS-1:0] ct_spare,
    input  logic [SPARE_COLS-1:0]                  col_bad,
    input  logic [SPARE_ROWS-1:0]                  row_bad,
    input  logic [SPARE_ROWS-1:0][ SPARE_COLS-1:0] cross_fail,
    input  logic [ROW_SLOT_W-1:0]                  row_fill,
    output logic                                   busy,
    output logic                                   done,
    output logic                                   found,
    output logic [SPARE_ROWS-1:0]                  found_spares,
    output logic [SPARE_ROWS-1:0][ROW_INDEX_W-1:0] found_row_of_spare,
    output logic [      COLS-1:0]                  found_needed,
    output logic [SPARE_COLS-1:0]                  found_usable
);

  localparam int unsigned COUNT_W = $clog2(COLS + 1);

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_EMPTY,
    GEN_SINGLE,
    GEN_PAIR,
    GEN_WAIT
  } gen_state_e;

  gen_state_e                                    gen_state;
  logic       [ROW_INDEX_W-1:0]                  first;
  logic       [ROW_INDEX_W-1:0]                  second;
  logic                                          spare;

  logic                                          node_valid;
  logic       [       ROWS-1:0]                  node_rows;
  logic       [ SPARE_ROWS-1:0]                  node_spares;
  logic       [ SPARE_ROWS-1:0][ROW_INDEX_W-1:0] node_row_of_spare;

  logic                                          e1_valid;
  logic       [       ROWS-1:0]                  e1_rows;
  logic       [ SPARE_ROWS-1:0]                  e1_spares;
  logic       [ SPARE_ROWS-1:0][ROW_INDEX_W-1:0] e1_row_of_spare;

  logic                                          e2_valid;
  logic                                          e2_ok;
  logic       [ SPARE_ROWS-1:0]                  e2_spares;
  logic       [ SPARE_ROWS-1:0][ROW_INDEX_W-1:0] e2_row_of_spare;
  logic       [       COLS-1:0]                  e2_needed;
  logic       [ SPARE_COLS-1:0]                  e2_usable;

  logic       [       COLS-1:0]                  needed;
  logic       [ SPARE_COLS-1:0]                  usable;
  logic                                          must_ok;
  logic                                          spares_ok;
  logic       [    COUNT_W-1:0]                  needed_count;
  logic       [    COUNT_W-1:0]                  usable_count;
  logic                                          hit;
  logic       [ ROW_SLOT_W-1:0]                  first_next;
  logic       [ ROW_SLOT_W-1:0]                  second_next;

  // Emit the current node
  always_comb begin
    node_valid = 1'b0;
    node_rows = '0;
    node_spares = '0;
    node_row_of_spare = '0;
    case (gen_state)
      GEN_EMPTY: node_valid = 1'b1;
      GEN_SINGLE: begin
        node_valid = 1'b1;
        node_rows[first] = 1'b1;
        node_spares[spare] = 1'b1;
        node_row_of_spare[spare] = first;
      end
      GEN_PAIR: begin
        node_valid = 1'b1;
        node_rows[first] = 1'b1;
        node_rows[second] = 1'b1;
        node_spares = '1;
        node_row_of_spare[0] = first;
        node_row_of_spare[SPARE_ROWS-1] = second;
      end
      default:   ;
    endcase
  end

  assign first_next  = ROW_SLOT_W'(first) + ROW_SLOT_W'(1);
  assign second_next = ROW_SLOT_W'(second) + ROW_SLOT_W'(1);

  // Walk the spare-row choices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state <= GEN_IDLE;
      first <= '0;
      second <= '0;
      spare <= 1'b0;
    end else if (go) begin
      gen_state <= GEN_EMPTY;
      first <= '0;
      second <= '0;
      spare <= 1'b0;
    end else if (hit) begin
      gen_state <= GEN_IDLE;
    end else begin
      case (gen_state)
        GEN_EMPTY: begin
          if (geom_spare_rows != 2'd0 && row_fill != '0) gen_state <= GEN_SINGLE;
          else gen_state <= GEN_WAIT;
        end
        GEN_SINGLE: begin
          if (!spare && geom_spare_rows == 2'd2) begin
            spare <= 1'b1;
          end else begin
            spare <= 1'b0;
            if (first_next < row_fill) begin
              first <= ROW_INDEX_W'(first_next);
            end else if (geom_spare_rows == 2'd2 && row_fill >= ROW_SLOT_W'(2)) begin
              gen_state <= GEN_PAIR;
              first <= '0;
              second <= ROW_INDEX_W'(1);
            end else begin
              gen_state <= GEN_WAIT;
            end
          end
        end
        GEN_PAIR: begin
          if (second_next < row_fill) begin
            second <= ROW_INDEX_W'(second_next);
          end else if (first_next + ROW_SLOT_W'(1) < row_fill) begin
            first  <= ROW_INDEX_W'(first_next);
            second <= ROW_INDEX_W'(first_next + ROW_SLOT_W'(1));
          end else begin
            gen_state <= GEN_WAIT;
          end
        end
        GEN_WAIT: begin
          if (!e1_valid && !e2_valid) gen_state <= GEN_IDLE;
        end
        default: ;
      endcase
    end
  end

  // Stage 1: register the node
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e1_rows <= '0;
      e1_spares <= '0;
      e1_row_of_spare <= '0;
    end else begin
      e1_valid <= node_valid && !hit && !go;
      e1_rows <= node_rows;
      e1_spares <= node_spares;
      e1_row_of_spare <= node_row_of_spare;
    end
  end

  // Stage 2: IOs to replace and usable spare columns
  always_comb begin
    needed  = ct_must & ct_valid;
    must_ok = 1'b1;
    for (int i = 0; i < ROWS; i++) begin
      if (rt_valid[i] && !e1_rows[i]) begin
        needed = needed | rt_cols[i];
        if (rt_must[i]) must_ok = 1'b0;
      end
    end
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (e1_spares[s]) begin
        for (int j = 0; j < COLS; j++) begin
          if (ct_valid[j] && ct_spare[j][s]) needed[j] = 1'b1;
        end
      end
    end
    spares_ok = (e1_spares & row_bad) == '0;
    for (int c = 0; c < SPARE_COLS; c++) begin
      usable[c] = (c < int'(geom_spare_cols)) && !col_bad[c];
      for (int i = 0; i < ROWS; i++) begin
        if (rt_valid[i] && rt_spare[i][c] && !e1_rows[i]) usable[c] = 1'b0;
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (e1_spares[s] && cross_fail[s][c]) usable[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
      e2_ok <= 1'b0;
      e2_spares <= '0;
      e2_row_of_spare <= '0;
      e2_needed <= '0;
      e2_usable <= '0;
    end else begin
      e2_valid <= e1_valid && !hit && !go;
      e2_ok <= must_ok && spares_ok;
      e2_spares <= e1_spares;
      e2_row_of_spare <= e1_row_of_spare;
      e2_needed <= needed;
      e2_usable <= usable;
    end
  end

  // Stage 3: enough usable spare columns
  always_comb begin
    needed_count = '0;
    for (int j = 0; j < COLS; j++) needed_count = needed_count + COUNT_W'(e2_needed[j]);
    usable_count = '0;
    for (int c = 0; c < SPARE_COLS; c++) usable_count = usable_count + COUNT_W'(e2_usable[c]);
  end

  assign hit = e2_valid && e2_ok && (needed_count <= usable_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      found <= 1'b0;
      found_spares <= '0;
      found_row_of_spare <= '0;
      found_needed <= '0;
      found_usable <= '0;
    end else begin
      done <= hit || (gen_state == GEN_WAIT && !e1_valid && !e2_valid);
      if (go) found <= 1'b0;
      if (hit) begin
        found <= 1'b1;
        found_spares <= e2_spares;
        found_row_of_spare <= e2_row_of_spare;
        found_needed <= e2_needed;
        found_usable <= e2_usable;
      end
    end
  end

  assign busy = gen_state != GEN_IDLE || e1_valid || e2_valid;

  // Invariants
  assert property (@(posedge clk) disable iff (!rst_n) go |-> gen_state == GEN_IDLE)
  else $error("cpn_bira_search: started while searching");
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("cpn_bira_search: done while nodes remain");
  assert property (@(posedge clk) disable iff (!rst_n) node_valid |-> $countones(node_rows) <= 2)
  else $error("cpn_bira_search: node with more than two rows");

endmodule
