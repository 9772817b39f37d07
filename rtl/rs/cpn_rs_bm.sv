// Reed-Solomon key-equation solver

module cpn_rs_bm
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         synd_valid,
    output logic                         synd_ready,
    input  cpn_gf_t                      syndrome  [ RS_MAX_PARITY],
    input  cpn_rs_cw_t                   synd_cw,
    input  logic       [      TAG_W-1:0] synd_tag,
    output logic                         key_valid,
    input  logic                         key_ready,
    output cpn_gf_t                      locator   [RS_LOCATOR_LEN],
    output cpn_gf_t                      evaluator [      RS_MAX_T],
    output logic       [RS_DEGREE_W-1:0] key_degree,
    output cpn_rs_cw_t                   key_cw,
    output logic       [      TAG_W-1:0] key_tag,
    output logic                         busy
);

  localparam int ITER_W = $clog2(RS_MAX_PARITY);

  typedef enum logic [1:0] {
    BM_IDLE = 2'd0,
    BM_RUN  = 2'd1,
    BM_DONE = 2'd2
  } bm_state_e;

  bm_state_e                           state;
  logic              [     ITER_W-1:0] iteration;
  logic              [     ITER_W-1:0] last_iteration;
  logic              [RS_DEGREE_W-1:0] degree;
  logic                                load;
  logic                                step;

  // Polynomials: Lambda, its partner B, Omega, and x times Omega's partner
  cpn_gf_t                             lambda         [RS_LOCATOR_LEN];
  cpn_gf_t                             partner        [RS_LOCATOR_LEN];
  cpn_gf_t                             omega          [      RS_MAX_T];
  cpn_gf_t                             theta          [      RS_MAX_T];
  // Gamma is kept as its eight multiples by alpha^k, which cuts the logic
  // depth and spreads the fanout of the gamma products on the critical path
  cpn_gf_multiples_t                   gamma;

  // Coefficients r + i of Lambda * S and of B * S. The discrepancy of
  // iteration r is the first of them, so it comes straight from a register.
  cpn_gf_t                             lambda_synd    [ RS_MAX_PARITY];
  cpn_gf_t                             partner_synd   [ RS_MAX_PARITY];

  cpn_gf_t                             discrepancy;
  logic                                swap;

  assign synd_ready = (state == BM_IDLE);
  assign load = synd_valid && synd_ready;
  assign step = (state == BM_RUN);
  assign key_valid = (state == BM_DONE);
  assign last_iteration = ITER_W'({key_cw.t, 1'b0} - 1'b1);

  // Discrepancy of iteration r
  assign discrepancy = lambda_synd[0];

  // Swap when the discrepancy is nonzero and 2L <= r
  assign swap = (discrepancy != '0) &&
      ({degree, 1'b0} <= {{(RS_DEGREE_W + 1 - ITER_W) {1'b0}}, iteration});

  // Step the solver state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= BM_IDLE;
      iteration <= '0;
      degree    <= '0;
      key_cw    <= '0;
      key_tag   <= '0;
    end else begin
      unique case (state)
        BM_IDLE: begin
          if (load) begin
            state     <= BM_RUN;
            iteration <= '0;
            degree    <= '0;
            key_cw    <= synd_cw;
            key_tag   <= synd_tag;
          end
        end
        BM_RUN: begin
          iteration <= iteration + 1'b1;
          if (swap) degree <= RS_DEGREE_W'(iteration) + 1'b1 - degree;
          if (iteration == last_iteration) state <= BM_DONE;
        end
        BM_DONE: begin
          if (key_ready) state <= BM_IDLE;
        end
        default: state <= BM_IDLE;
      endcase
    end
  end

  // Load the syndromes and run one inversion-less iteration per cycle.
  // Omega is updated alongside Lambda, so Omega = Lambda * S mod x^2t is ready
  // with Lambda and needs no pass of its own. Theta holds x times Omega's
  // partner and therefore starts at 1, not 0.
  always_ff @(posedge clk) begin
    if (load) begin
      gamma <= cpn_gf_multiples(8'h01);
      for (int i = 0; i < RS_LOCATOR_LEN; i++) begin
        lambda[i]  <= (i == 0) ? 8'h01 : 8'h00;
        partner[i] <= (i == 0) ? 8'h01 : 8'h00;
      end
      for (int i = 0; i < RS_MAX_T; i++) begin
        omega[i] <= 8'h00;
        theta[i] <= (i == 0) ? 8'h01 : 8'h00;
      end
      for (int i = 0; i < RS_MAX_PARITY; i++) begin
        lambda_synd[i]  <= syndrome[i];
        partner_synd[i] <= syndrome[i];
      end
    end else if (step) begin
      // Lambda' = gamma * Lambda - delta * x * B
      for (int i = 0; i < RS_LOCATOR_LEN; i++) begin
        lambda[i] <= cpn_gf_mul_multiples(lambda[i], gamma) ^
            ((i == 0) ? 8'h00 : cpn_gf_mul(discrepancy, partner[i-1]));
      end

      // Omega' = gamma * Omega - delta * Theta
      for (int i = 0; i < RS_MAX_T; i++) begin
        omega[i] <= cpn_gf_mul_multiples(omega[i], gamma) ^ cpn_gf_mul(discrepancy, theta[i]);
      end

      // B' = Lambda or x * B, Theta' = x * Omega or x * Theta
      for (int i = 0; i < RS_LOCATOR_LEN; i++) begin
        if (swap) partner[i] <= lambda[i];
        else partner[i] <= (i == 0) ? 8'h00 : partner[i-1];
      end
      for (int i = 0; i < RS_MAX_T; i++) begin
        if (i == 0) theta[i] <= 8'h00;
        else theta[i] <= swap ? omega[i-1] : theta[i-1];
      end
      if (swap) gamma <= cpn_gf_multiples(discrepancy);

      // Follow both products one coefficient on, as Lambda and B move
      for (int i = 0; i < RS_MAX_PARITY - 1; i++) begin
        cpn_gf_t scaled;
        scaled = cpn_gf_mul_multiples(lambda_synd[i+1], gamma);
        lambda_synd[i] <= scaled ^ cpn_gf_mul(discrepancy, partner_synd[i]);
        if (swap) partner_synd[i] <= lambda_synd[i+1];
      end
      lambda_synd[RS_MAX_PARITY-1] <= cpn_gf_mul(discrepancy, partner_synd[RS_MAX_PARITY-1]);
      if (swap) partner_synd[RS_MAX_PARITY-1] <= 8'h00;
    end
  end

  assign locator = lambda;
  assign evaluator = omega;
  assign key_degree = degree;
  assign busy = (state != BM_IDLE);

  // Exactly 2t iterations per codeword
  assert property (@(posedge clk) disable iff (!rst_n) step |-> 32'(iteration) < 2 * 32'(key_cw.t))
  else $error("cpn_rs_bm: iteration count exceeds 2t");
  assert property (@(posedge clk) disable iff (!rst_n) load |=> step && iteration == '0)
  else $error("cpn_rs_bm: solver did not start");
  assert property (@(posedge clk) disable iff (!rst_n) step |=> step || key_valid)
  else $error("cpn_rs_bm: solver left its iterations early");
  assert property (@(posedge clk) disable iff (!rst_n) step && iteration == last_iteration |=> key_valid)
  else $error("cpn_rs_bm: solver did not finish after 2t iterations");
  assert property (@(posedge clk) disable iff (!rst_n) key_valid && !key_ready |=> key_valid)
  else $error("cpn_rs_bm: result withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) step |-> degree <= RS_DEGREE_W'(RS_MAX_PARITY))
  else $error("cpn_rs_bm: locator length out of range");

endmodule
