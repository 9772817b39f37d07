// Reed-Solomon Chien search, Forney and correction

module cpn_rs_chien
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         key_valid,
    output logic                         key_ready,
    input  cpn_gf_t                      locator          [RS_LOCATOR_LEN],
    input  cpn_gf_t                      evaluator        [      RS_MAX_T],
    input  logic       [RS_DEGREE_W-1:0] key_degree,
    input  cpn_rs_cw_t                   key_cw,
    input  logic       [      TAG_W-1:0] key_tag,
    output logic                         ram_read_en,
    output logic       [  RS_ADDR_W-1:0] ram_read_addr,
    input  logic       [     WORD_W-1:0] ram_read_data,
    output logic                         out_valid,
    output logic       [     WORD_W-1:0] out_data,
    output logic                         out_first,
    output logic                         out_last,
    output logic       [      TAG_W-1:0] out_tag,
    output logic                         out_uncorrectable,
    output logic       [     RS_T_W-1:0] out_corrected,
    output logic                         busy
);

  // Search position, one word of four symbols per cycle
  logic                         active;
  logic       [ RS_WORDS_W-1:0] word;
  logic       [   RS_WORDS_W:0] total_words;
  logic                         final_word;
  logic                         load;
  cpn_rs_cw_t                   cw;
  logic       [RS_DEGREE_W-1:0] degree;
  logic       [      TAG_W-1:0] tag;
  cpn_gf_t                      locator_term      [RS_LOCATOR_LEN];
  cpn_gf_t                      evaluator_term    [      RS_MAX_T];
  cpn_gf_t                      tap_even          [      RS_LANES];
  cpn_gf_t                      tap_odd           [      RS_LANES];
  cpn_gf_t                      tap_evaluator     [      RS_LANES];

  // Root detection stage
  logic                         root_valid;
  cpn_gf_t                      root_even         [      RS_LANES];
  cpn_gf_t                      root_odd          [      RS_LANES];
  cpn_gf_t                      root_evaluator    [      RS_LANES];
  logic       [   RS_LANES-1:0] root_lane_ok;
  logic                         root_data_word;
  logic                         root_last_data;
  logic                         root_first_word;
  logic                         root_final_word;
  logic       [RS_DEGREE_W-1:0] root_degree;
  logic       [     RS_T_W-1:0] root_t;
  logic       [      TAG_W-1:0] root_tag;
  logic       [   RS_LANES-1:0] root_found;
  cpn_gf_t                      root_inverse      [      RS_LANES];
  logic       [            2:0] root_lane_count;
  logic       [RS_DEGREE_W-1:0] root_count;

  // Correction stage
  logic                         fix_valid;
  logic                         fix_first;
  logic                         fix_last;
  logic                         fix_verdict;
  logic       [RS_DEGREE_W-1:0] fix_degree;
  logic       [     RS_T_W-1:0] fix_t;
  logic       [      TAG_W-1:0] fix_tag;
  logic       [   RS_LANES-1:0] fix_root;
  cpn_gf_t                      fix_inverse       [      RS_LANES];
  cpn_gf_t                      fix_evaluator     [      RS_LANES];
  logic       [     WORD_W-1:0] fix_data;
  logic       [     WORD_W-1:0] fix_error;
  logic                         fix_uncorrectable;

  // Last data word waits for the verdict
  logic                         hold_full;
  logic       [     WORD_W-1:0] hold_data;
  logic                         hold_first;
  logic       [      TAG_W-1:0] hold_tag;

  logic                         out_open;

  assign final_word = ({1'b0, word} == total_words - 1'b1);
  assign key_ready = !active || final_word;
  assign load = key_valid && key_ready;

  // Step through the codeword, taking the next locator without a bubble
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      word        <= '0;
      total_words <= '0;
      cw          <= '0;
      degree      <= '0;
      tag         <= '0;
    end else begin
      if (load) begin
        active      <= 1'b1;
        word        <= '0;
        total_words <= {1'b0, key_cw.data_words} + {1'b0, cpn_rs_parity_count(key_cw.t)};
        cw          <= key_cw;
        degree      <= key_degree;
        tag         <= key_tag;
      end else if (active) begin
        word <= word + 1'b1;
        if (final_word) active <= 1'b0;
      end
    end
  end

  // Advance every term by four positions
  for (genvar i = 0; i < RS_LOCATOR_LEN; i++) begin : g_locator
    localparam cpn_gf_matrix_t STEP = cpn_gf_matrix(cpn_gf_pow(RS_LANES * i));
    always_ff @(posedge clk) begin
      if (load) locator_term[i] <= locator[i];
      else if (active) locator_term[i] <= cpn_gf_scale(locator_term[i], STEP);
    end
  end

  for (genvar i = 0; i < RS_MAX_T; i++) begin : g_evaluator
    localparam cpn_gf_matrix_t STEP = cpn_gf_matrix(cpn_gf_pow(RS_LANES * i));
    always_ff @(posedge clk) begin
      if (load) evaluator_term[i] <= evaluator[i];
      else if (active) evaluator_term[i] <= cpn_gf_scale(evaluator_term[i], STEP);
    end
  end

  // Evaluate even and odd locator parts and the evaluator at alpha^q
  for (genvar j = 0; j < RS_LANES; j++) begin : g_tap
    cpn_gf_t locator_product[RS_LOCATOR_LEN];
    cpn_gf_t evaluator_product[RS_MAX_T];

    for (genvar i = 0; i < RS_LOCATOR_LEN; i++) begin : g_locator_product
      localparam cpn_gf_matrix_t FACTOR = cpn_gf_matrix(cpn_gf_pow(i * j));
      assign locator_product[i] = cpn_gf_scale(locator_term[i], FACTOR);
    end

    for (genvar i = 0; i < RS_MAX_T; i++) begin : g_evaluator_product
      localparam cpn_gf_matrix_t FACTOR = cpn_gf_matrix(cpn_gf_pow(i * j));
      assign evaluator_product[i] = cpn_gf_scale(evaluator_term[i], FACTOR);
    end

    always_comb begin
      tap_even[j] = '0;
      tap_odd[j] = '0;
      tap_evaluator[j] = '0;
      for (int i = 0; i < RS_LOCATOR_LEN; i++) begin
        if (i % 2 == 0) tap_even[j] ^= locator_product[i];
        else tap_odd[j] ^= locator_product[i];
      end
      for (int i = 0; i < RS_MAX_T; i++) tap_evaluator[j] ^= evaluator_product[i];
    end
  end

  // Read the data word from the delay buffer alongside
  assign ram_read_en   = active && (word < cw.data_words);
  assign ram_read_addr = cw.base + RS_ADDR_W'(word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid      <= 1'b0;
      root_lane_ok    <= '0;
      root_data_word  <= 1'b0;
      root_last_data  <= 1'b0;
      root_first_word <= 1'b0;
      root_final_word <= 1'b0;
      root_degree     <= '0;
      root_t          <= '0;
      root_tag        <= '0;
    end else begin
      root_valid <= active;
      if (active) begin
        // Padding lanes of odd t lie past the codeword
        root_lane_ok    <= (final_word && cw.t[0]) ? 4'b0011 : 4'b1111;
        root_data_word  <= word < cw.data_words;
        root_last_data  <= word == cw.data_words - 1'b1;
        root_first_word <= word == '0;
        root_final_word <= final_word;
        root_degree     <= degree;
        root_t          <= cw.t;
        root_tag        <= tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      root_even      <= tap_even;
      root_odd       <= tap_odd;
      root_evaluator <= tap_evaluator;
    end
  end

  // Find roots and invert the odd part for Forney
  for (genvar j = 0; j < RS_LANES; j++) begin : g_root
    assign root_found[j] = root_lane_ok[j] && ((root_even[j] ^ root_odd[j]) == '0);

    cpn_rs_gf_inv u_inverse (
        .value  (root_odd[j]),
        .inverse(root_inverse[j])
    );
  end

  assign root_lane_count = 3'(root_found[0]) + 3'(root_found[1]) + 3'(root_found[2]) +
      3'(root_found[3]);

  // Count roots over the codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count <= '0;
    end else if (root_valid) begin
      root_count <= (root_first_word ? '0 : root_count) + RS_DEGREE_W'(root_lane_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid   <= 1'b0;
      fix_first   <= 1'b0;
      fix_last    <= 1'b0;
      fix_verdict <= 1'b0;
      fix_degree  <= '0;
      fix_t       <= '0;
      fix_tag     <= '0;
      fix_root    <= '0;
    end else begin
      fix_valid   <= root_valid && root_data_word;
      fix_verdict <= root_valid && root_final_word;
      if (root_valid) begin
        fix_first  <= root_first_word;
        fix_last   <= root_last_data;
        fix_degree <= root_degree;
        fix_t      <= root_t;
        fix_tag    <= root_tag;
        fix_root   <= root_found;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (root_valid) begin
      fix_inverse   <= root_inverse;
      fix_evaluator <= root_evaluator;
      fix_data      <= ram_read_data;
    end
  end

  // Error value Omega(alpha^q) / Lambda_odd(alpha^q) at each root
  always_comb begin
    for (int j = 0; j < RS_LANES; j++) begin
      fix_error[RS_SYMBOL_W*j+:RS_SYMBOL_W] = fix_root[j] ?
          cpn_gf_mul(fix_evaluator[j], fix_inverse[j]) : '0;
    end
  end

  // Every root must lie in the codeword and their number equal the degree
  assign fix_uncorrectable = (fix_degree > RS_DEGREE_W'(fix_t)) || (root_count != fix_degree);

  // Hold the last data word for the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_full  <= 1'b0;
      hold_first <= 1'b0;
      hold_tag   <= '0;
    end else begin
      if (fix_valid && fix_last) begin
        hold_full  <= 1'b1;
        hold_first <= fix_first;
        hold_tag   <= fix_tag;
      end else if (fix_verdict) begin
        hold_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fix_valid && fix_last) hold_data <= fix_data ^ fix_error;
  end

  // Drive the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid         <= 1'b0;
      out_data          <= '0;
      out_first         <= 1'b0;
      out_last          <= 1'b0;
      out_tag           <= '0;
      out_uncorrectable <= 1'b0;
      out_corrected     <= '0;
    end else begin
      out_valid         <= fix_verdict || (fix_valid && !fix_last);
      out_uncorrectable <= 1'b0;
      out_corrected     <= '0;
      if (fix_verdict) begin
        out_data          <= hold_data;
        out_first         <= hold_first;
        out_last          <= 1'b1;
        out_tag           <= hold_tag;
        out_uncorrectable <= fix_uncorrectable;
        out_corrected     <= fix_uncorrectable ? '0 : RS_T_W'(root_count);
      end else if (fix_valid && !fix_last) begin
        out_data  <= fix_data ^ fix_error;
        out_first <= fix_first;
        out_last  <= 1'b0;
        out_tag   <= fix_tag;
      end
    end
  end

  assign busy = active || root_valid || fix_valid || fix_verdict || hold_full;

  // Codewords leave whole and in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_open <= 1'b0;
    else if (out_valid) out_open <= !out_last;
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_first == !out_open)
  else $error("cpn_rs_chien: codeword words out of order");
  assert property (@(posedge clk) disable iff (!rst_n) !(fix_verdict && fix_valid))
  else $error("cpn_rs_chien: verdict collides with a data word");
  assert property (@(posedge clk) disable iff (!rst_n) fix_verdict |-> hold_full)
  else $error("cpn_rs_chien: verdict without a held word");
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid && fix_last |-> !hold_full)
  else $error("cpn_rs_chien: held word overwritten");
  assert property (@(posedge clk) disable iff (!rst_n) load |-> key_cw.data_words != '0);

endmodule
