// Reed-Solomon encoder

module cpn_rs_enc
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    // Kept so every unit instantiates alike; the encoder has no size options
    /* verilator lint_off UNUSEDPARAM */
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic              clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [WORD_W-1:0] in_data,
    input  logic              in_first,
    input  logic              in_last,
    input  logic [RS_T_W-1:0] in_t,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [WORD_W-1:0] out_data,
    output logic              out_first,
    output logic              out_last
);

  typedef logic [RS_MAX_PARITY-1:0][RS_SYMBOL_W-1:0] fold_row_t;
  typedef fold_row_t [RS_LANES-1:0] fold_set_t;

  typedef fold_set_t [RS_MAX_T-1:0] fold_table_t;

  // Coefficients of x^(2t+k) mod g_t(x) for k = 0 to 3, aligned so that the
  // coefficient of x^(2t-1) sits at index 31 whatever t is
  function automatic fold_set_t fold_set(input int t);
    cpn_gf_t   generator[RS_MAX_PARITY+1];
    cpn_gf_t   remainder[  RS_MAX_PARITY];
    cpn_gf_t   root;
    cpn_gf_t   top;
    fold_set_t set;
    int        parity;
    parity = 2 * t;
    set = '0;
    for (int d = 0; d <= RS_MAX_PARITY; d++) generator[d] = '0;
    for (int d = 0; d < RS_MAX_PARITY; d++) remainder[d] = '0;

    // Build g_t(x) as the product of (x + alpha^i), i = 0 to 2t - 1
    generator[0] = 8'h01;
    root = 8'h01;
    for (int i = 0; i < parity; i++) begin
      for (int d = i + 1; d >= 1; d--) begin
        generator[d] = generator[d-1] ^ cpn_gf_mul(generator[d], root);
      end
      generator[0] = cpn_gf_mul(generator[0], root);
      root = cpn_gf_xtime(root);
    end

    // Step x^(2t) mod g_t(x) on by one power of x per lane
    for (int d = 0; d < parity; d++) remainder[d] = generator[d];
    for (int k = 0; k < RS_LANES; k++) begin
      for (int d = 0; d < parity; d++) set[k][d+RS_MAX_PARITY-parity] = remainder[d];
      top = remainder[parity-1];
      for (int d = parity - 1; d >= 1; d--) begin
        remainder[d] = remainder[d-1] ^ cpn_gf_mul(top, generator[d]);
      end
      remainder[0] = cpn_gf_mul(top, generator[0]);
    end
    return set;
  endfunction

  function automatic fold_table_t fold_table();
    fold_table_t table_value;
    for (int t = 1; t <= RS_MAX_T; t++) table_value[t-1] = fold_set(t);
    return table_value;
  endfunction

  localparam fold_table_t FOLD = fold_table();

  logic                       ready_enable;
  logic                       parity_phase;
  logic      [RS_WORDS_W-1:0] parity_left;
  logic      [    RS_T_W-1:0] t_held;
  logic      [    RS_T_W-1:0] t_now;
  logic                       advance;
  logic                       accept;
  logic                       in_codeword;
  fold_set_t                  fold;
  cpn_gf_t                    remainder     [RS_MAX_PARITY];
  cpn_gf_t                    base          [RS_MAX_PARITY];
  cpn_gf_t                    feedback      [     RS_LANES];
  cpn_gf_t                    next_remainder[RS_MAX_PARITY];
  cpn_gf_t                    parity_source [RS_MAX_PARITY];
  logic                       absorb_valid;
  logic                       absorb_first;
  logic      [    RS_T_W-1:0] absorb_t;
  logic      [    WORD_W-1:0] absorb_data;

  assign advance = !out_valid || out_ready;
  assign in_ready = ready_enable && !parity_phase && advance;
  assign accept = in_valid && in_ready;
  assign t_now = in_first ? in_t : t_held;

  // Register the word for the remainder update. The update then starts from
  // registers only, and the first parity word bypasses the remainder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      absorb_valid <= 1'b0;
      absorb_first <= 1'b0;
      absorb_t     <= '0;
    end else begin
      absorb_valid <= accept;
      if (accept) begin
        absorb_first <= in_first;
        absorb_t     <= t_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) absorb_data <= in_data;
  end

  // Select the folding coefficients of this codeword's t
  always_comb begin
    fold = '0;
    for (int t = 1; t <= RS_MAX_T; t++) begin
      if (absorb_t == RS_T_W'(t)) fold = FOLD[t-1];
    end
  end

  // Absorb four symbols: R' = R_low * x^4 + sum of u_k * (x^(2t+k) mod g)
  always_comb begin
    for (int i = 0; i < RS_MAX_PARITY; i++) base[i] = absorb_first ? '0 : remainder[i];
    for (int k = 0; k < RS_LANES; k++) begin
      feedback[k] = base[RS_MAX_PARITY-RS_LANES+k] ^
          absorb_data[RS_SYMBOL_W*(RS_LANES-1-k)+:RS_SYMBOL_W];
    end
    for (int i = 0; i < RS_MAX_PARITY; i++) begin
      next_remainder[i] = (i >= RS_LANES) ? base[i-RS_LANES] : '0;
      for (int k = 0; k < RS_LANES; k++) begin
        next_remainder[i] ^= cpn_gf_mul(feedback[k], fold[k][i]);
      end
    end
  end

  // Pass data through, then shift the parity out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable <= 1'b0;
      in_codeword  <= 1'b0;
      parity_phase <= 1'b0;
      parity_left  <= '0;
      t_held       <= '0;
      out_valid    <= 1'b0;
      out_first    <= 1'b0;
      out_last     <= 1'b0;
    end else begin
      ready_enable <= 1'b1;
      if (accept) begin
        in_codeword <= !in_last;
        out_valid   <= 1'b1;
        out_first   <= in_first;
        out_last    <= 1'b0;
        if (in_first) t_held <= in_t;
        if (in_last) begin
          parity_phase <= 1'b1;
          parity_left  <= cpn_rs_parity_count(t_now);
        end
      end else if (parity_phase && advance) begin
        out_valid   <= 1'b1;
        out_first   <= 1'b0;
        out_last    <= (parity_left == RS_WORDS_W'(1));
        parity_left <= parity_left - 1'b1;
        if (parity_left == RS_WORDS_W'(1)) parity_phase <= 1'b0;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < RS_MAX_PARITY; i++) begin
      parity_source[i] = absorb_valid ? next_remainder[i] : remainder[i];
    end
  end

  always_ff @(posedge clk) begin
    if (accept) out_data <= in_data;
    else if (parity_phase && advance) begin
      for (int b = 0; b < RS_LANES; b++) begin
        out_data[RS_SYMBOL_W*b+:RS_SYMBOL_W] <= parity_source[RS_MAX_PARITY-1-b];
      end
    end

    if (parity_phase && advance) begin
      for (int i = 0; i < RS_MAX_PARITY; i++) begin
        remainder[i] <= (i >= RS_LANES) ? parity_source[i-RS_LANES] : '0;
      end
    end else if (absorb_valid) begin
      for (int i = 0; i < RS_MAX_PARITY; i++) remainder[i] <= next_remainder[i];
    end
  end

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("cpn_rs_enc: out_valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_data, out_first, out_last}
  ))
  else $error("cpn_rs_enc: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("cpn_rs_enc: in_valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_first == !in_codeword)
  else $error("cpn_rs_enc: in_first out of place");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_first |-> in_t >= 1 && in_t <= RS_T_W'(RS_MAX_T))
  else $error("cpn_rs_enc: t out of range");
  assert property (@(posedge clk) disable iff (!rst_n) parity_phase |-> !in_ready);

endmodule
