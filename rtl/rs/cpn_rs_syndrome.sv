// Reed-Solomon syndrome stage

module cpn_rs_syndrome
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic       [    WORD_W-1:0] in_data,
    input  logic                        in_first,
    input  logic                        in_last,
    input  logic       [    RS_T_W-1:0] in_t,
    input  logic       [RS_WORDS_W-1:0] in_data_words,
    input  logic       [     TAG_W-1:0] in_tag,
    output logic                        ram_write_en,
    output logic       [ RS_ADDR_W-1:0] ram_write_addr,
    output logic       [    WORD_W-1:0] ram_write_data,
    output logic                        synd_valid,
    input  logic                        synd_ready,
    output cpn_gf_t                     syndrome      [RS_MAX_PARITY],
    output cpn_rs_cw_t                  synd_cw,
    output logic       [     TAG_W-1:0] synd_tag,
    output logic                        busy
);

  // Port side
  logic                     ready_enable;
  logic                     in_codeword;
  logic    [RS_WORDS_W-1:0] word_index;
  logic    [    RS_T_W-1:0] port_t;
  logic    [RS_WORDS_W-1:0] port_data_words;
  logic    [     TAG_W-1:0] port_tag;
  logic                     accept;
  logic                     pending;
  logic    [RS_WORDS_W-1:0] index_now;
  logic    [RS_WORDS_W-1:0] data_words_now;
  logic    [    RS_T_W-1:0] t_now;
  logic    [  RS_WORDS_W:0] last_index_now;

  // Input register
  logic                     stage_valid;
  logic    [    WORD_W-1:0] stage_data;
  logic                     stage_first;
  logic                     stage_last;
  logic                     stage_pad;
  logic                     stage_data_word;
  logic    [    RS_T_W-1:0] stage_t;
  logic    [RS_WORDS_W-1:0] stage_data_words;
  logic    [     TAG_W-1:0] stage_tag;
  logic    [ RS_ADDR_W-1:0] write_ptr;
  logic    [ RS_ADDR_W-1:0] base_ptr;

  // Accumulators
  cpn_gf_t                  accumulator      [RS_MAX_PARITY];
  cpn_gf_t                  power            [RS_MAX_PARITY];
  cpn_gf_t                  lane             [     RS_LANES];

  // Hold a finished syndrome set back from the next codeword unless the
  // solver takes it by the time that codeword's first word accumulates
  assign pending = synd_valid || (stage_valid && stage_last);
  assign in_ready = ready_enable && (in_codeword || !pending || synd_ready);
  assign accept = in_valid && in_ready;

  assign index_now = in_first ? '0 : word_index;
  assign data_words_now = in_first ? in_data_words : port_data_words;
  assign t_now = in_first ? in_t : port_t;
  assign last_index_now = {1'b0, data_words_now} + {1'b0, cpn_rs_parity_count(t_now)} - 1'b1;

  // Track the codeword at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable    <= 1'b0;
      in_codeword     <= 1'b0;
      word_index      <= '0;
      port_t          <= '0;
      port_data_words <= '0;
      port_tag        <= '0;
    end else begin
      ready_enable <= 1'b1;
      if (accept) begin
        in_codeword <= !in_last;
        word_index  <= index_now + 1'b1;
        if (in_first) begin
          port_t          <= in_t;
          port_data_words <= in_data_words;
          port_tag        <= in_tag;
        end
      end
    end
  end

  // Register the accepted word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid      <= 1'b0;
      stage_first      <= 1'b0;
      stage_last       <= 1'b0;
      stage_pad        <= 1'b0;
      stage_data_word  <= 1'b0;
      stage_t          <= '0;
      stage_data_words <= '0;
      stage_tag        <= '0;
    end else begin
      stage_valid <= accept;
      if (accept) begin
        stage_first      <= in_first;
        stage_last       <= in_last;
        stage_pad        <= in_last && t_now[0];
        stage_data_word  <= index_now < data_words_now;
        stage_t          <= t_now;
        stage_data_words <= data_words_now;
        stage_tag        <= in_first ? in_tag : port_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) stage_data <= in_data;
  end

  // Write data words to the delay buffer
  assign ram_write_en   = stage_valid && stage_data_word;
  assign ram_write_addr = write_ptr;
  assign ram_write_data = stage_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      base_ptr  <= '0;
    end else begin
      if (ram_write_en) write_ptr <= write_ptr + 1'b1;
      if (stage_valid && stage_first) base_ptr <= write_ptr;
    end
  end

  // Split the word into symbols; padding of odd t never reaches the sums
  always_comb begin
    for (int b = 0; b < RS_LANES; b++) begin
      lane[b] = stage_data[RS_SYMBOL_W*b+:RS_SYMBOL_W];
      if (stage_pad && b >= 2) lane[b] = '0;
    end
  end

  // Accumulate S_j as the sum of r_q * alpha^(-j*q), q counting symbols from
  // the first one sent. The error positions then count from the codeword
  // start, so the search begins at q = 0 for every length and a shortened
  // codeword needs no offset.
  for (genvar j = 0; j < RS_MAX_PARITY; j++) begin : g_syndrome
    localparam cpn_gf_t STEP = cpn_gf_pow(-RS_LANES * j);
    localparam cpn_gf_matrix_t STEP_MATRIX = cpn_gf_matrix(STEP);
    localparam cpn_gf_matrix_t TAP1 = cpn_gf_matrix(cpn_gf_pow(-j));
    localparam cpn_gf_matrix_t TAP2 = cpn_gf_matrix(cpn_gf_pow(-2 * j));
    localparam cpn_gf_matrix_t TAP3 = cpn_gf_matrix(cpn_gf_pow(-3 * j));

    cpn_gf_t word_sum;

    assign word_sum = lane[0] ^ cpn_gf_scale(
        lane[1], TAP1
    ) ^ cpn_gf_scale(
        lane[2], TAP2
    ) ^ cpn_gf_scale(
        lane[3], TAP3
    );

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        if (stage_first) begin
          accumulator[j] <= word_sum;
          power[j]       <= STEP;
        end else begin
          accumulator[j] <= accumulator[j] ^ cpn_gf_mul(word_sum, power[j]);
          power[j]       <= cpn_gf_scale(power[j], STEP_MATRIX);
        end
      end
    end

    assign syndrome[j] = accumulator[j];
  end

  // Offer the finished set to the solver
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synd_valid <= 1'b0;
      synd_cw    <= '0;
      synd_tag   <= '0;
    end else begin
      if (stage_valid && stage_last) begin
        synd_valid         <= 1'b1;
        synd_cw.t          <= stage_t;
        synd_cw.data_words <= stage_data_words;
        synd_cw.base       <= base_ptr;
        synd_tag           <= stage_tag;
      end else if (synd_ready) begin
        synd_valid <= 1'b0;
      end
    end
  end

  assign busy = in_codeword || stage_valid || synd_valid;

  // Port protocol
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("cpn_rs_syndrome: in_valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_data, in_first, in_last}
  ))
  else $error("cpn_rs_syndrome: input changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_first == !in_codeword))
  else $error("cpn_rs_syndrome: in_first out of place");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |->
      in_t >= 1 && in_t <= RS_T_W'(RS_MAX_T) && in_data_words != '0 &&
      4 * 32'(in_data_words) <= 255 - 2 * 32'(in_t))
  else $error("cpn_rs_syndrome: t or data word count out of range");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |->
      in_last == ({1'b0, index_now} == last_index_now))
  else $error("cpn_rs_syndrome: in_last does not match the codeword length");

  // Ready drops only at a codeword start
  assert property (@(posedge clk) disable iff (!rst_n) in_codeword |-> in_ready);

  // Never overwrite an untaken syndrome set
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_first |-> !synd_valid || synd_ready)
  else $error("cpn_rs_syndrome: syndrome set overwritten");
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_last |-> !synd_valid || synd_ready);

endmodule
