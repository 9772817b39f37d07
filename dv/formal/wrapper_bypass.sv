// Functional paths of the core wrapper under WS_BYPASS

module wrapper_bypass
  import cpn_pkg::*;
#(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned OUTPUTS = 2,
    parameter int unsigned CHAINS = 2,
    parameter int unsigned WBR_CHAINS = 2
) (
    input logic                         clk,
    input logic                         wrstn,
    input logic                         wsi,
    input logic                         select_wir,
    input logic                         shift_wr,
    input logic                         capture_wr,
    input logic                         update_wr,
    input logic [CHAINS+WBR_CHAINS-1:0] wp_si,
    input logic                         wp_shift,
    input logic                         wp_capture,
    input logic [CHAINS+WBR_CHAINS-1:0] wp_ce,
    input logic [           CHAINS-1:0] core_so,
    input logic [           INPUTS-1:0] func_in,
    input logic [          OUTPUTS-1:0] core_out
);

  localparam cpn_wrapper_cfg_t CFG = '{
      inputs: INPUTS,
      outputs: OUTPUTS,
      chains: CHAINS,
      wbr_chains: WBR_CHAINS
  };

  logic                         wso;
  logic [CHAINS+WBR_CHAINS-1:0] wp_so;
  logic [           CHAINS-1:0] core_si;
  logic                         core_shift;
  logic                         core_capture;
  logic [           CHAINS-1:0] core_ce;
  logic [           INPUTS-1:0] core_in;
  logic [          OUTPUTS-1:0] func_out;

  cpn_wrapper #(
      .CFG         (CFG),
      .SAFE_INPUTS (3'b101),
      .SAFE_OUTPUTS(2'b10)
  ) u_wrapper (
      .clk         (clk),
      .wrstn       (wrstn),
      .wsi         (wsi),
      .wso         (wso),
      .select_wir  (select_wir),
      .shift_wr    (shift_wr),
      .capture_wr  (capture_wr),
      .update_wr   (update_wr),
      .wp_si       (wp_si),
      .wp_so       (wp_so),
      .wp_shift    (wp_shift),
      .wp_capture  (wp_capture),
      .wp_ce       (wp_ce),
      .core_si     (core_si),
      .core_so     (core_so),
      .core_shift  (core_shift),
      .core_capture(core_capture),
      .core_ce     (core_ce),
      .func_in     (func_in),
      .core_in     (core_in),
      .core_out    (core_out),
      .func_out    (func_out)
  );

  // Start in reset and keep the host's rule of one strobe at a time
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!wrstn);
    assume ($countones({shift_wr, capture_wr, update_wr}) <= 1);
  end

  // Reference WIR as the specification gives it
  logic [WIR_W-1:0] model_shift;
  logic [WIR_W-1:0] model_opcode;
  logic             bypass;

  always_ff @(posedge clk or negedge wrstn) begin
    if (!wrstn) begin
      model_shift  <= '0;
      model_opcode <= WS_BYPASS;
    end else if (select_wir) begin
      if (capture_wr) model_shift <= model_opcode;
      if (shift_wr) model_shift <= {wsi, model_shift[WIR_W-1:1]};
      if (update_wr) model_opcode <= model_shift;
    end
  end

  // Unlisted opcodes act as WS_BYPASS
  assign bypass = model_opcode == WS_BYPASS || !cpn_wir_listed(model_opcode);

  always_comb begin
    if (started && bypass) begin
      assert (func_out == core_out);
      assert (core_in == func_in);
      assert (core_shift == wp_shift);
      assert (core_capture == wp_capture);
      assert (core_ce == wp_ce[CHAINS-1:0]);
      assert (core_si == wp_si[CHAINS-1:0]);
      assert (wp_so == {{WBR_CHAINS{1'b0}}, core_so});
    end
  end

  // Show both kinds of bypass after a load, and a load away from it
  always_comb begin
    if (started && wrstn) begin
      cover (model_opcode == 4'hB && func_in == 3'b010 && core_out == 2'b01);
      cover (model_opcode == WS_BYPASS && model_shift == WS_SAFE && core_shift && core_ce == 2'b11);
      cover (model_opcode == WS_EXTEST && func_out != core_out);
    end
  end

endmodule
