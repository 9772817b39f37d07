// WBR update stage of the core wrapper

module wrapper_update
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

  // Update stage before each edge, and whether an update was allowed there
  localparam int unsigned L = INPUTS + OUTPUTS;

  logic [L-1:0] update_before;
  logic         allowed_before;
  logic         running_before;
  logic         strobe_before;

  always_ff @(posedge clk) begin
    update_before  <= u_wrapper.cell_update_value;
    allowed_before <= update_wr && !select_wir && cpn_wir_test(model_opcode);
    running_before <= started && wrstn;
    strobe_before  <= update_wr && !select_wir;
  end

  always_comb begin
    if (started && wrstn && running_before && !allowed_before) begin
      assert (u_wrapper.cell_update_value == update_before);
    end
  end

  // Show an update under each class of test instruction that changes the
  // stage, and an update strobe under WS_CLAMP that does not
  always_comb begin
    if (started && wrstn && running_before) begin
      cover (allowed_before && model_opcode == WS_EXTEST &&
             u_wrapper.cell_update_value != update_before);
      cover (allowed_before && model_opcode == WP_INTEST &&
             u_wrapper.cell_update_value != update_before);
      cover (!allowed_before && model_opcode == WS_CLAMP && strobe_before);
    end
  end

endmodule
