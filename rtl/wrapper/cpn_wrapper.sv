// Core wrapper

module cpn_wrapper
  import cpn_pkg::*;
#(
    parameter cpn_wrapper_cfg_t CFG = CPN_WRAPPER_CFG_DEFAULT,
    parameter logic [CFG.inputs-1:0] SAFE_INPUTS = '0,
    parameter logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] SAFE_OUTPUTS = '0
) (
    input  logic                                           clk,
    input  logic                                           wrstn,
    input  logic                                           wsi,
    output logic                                           wso,
    input  logic                                           select_wir,
    input  logic                                           shift_wr,
    input  logic                                           capture_wr,
    input  logic                                           update_wr,
    input  logic [          CFG.chains+CFG.wbr_chains-1:0] wp_si,
    output logic [          CFG.chains+CFG.wbr_chains-1:0] wp_so,
    input  logic                                           wp_shift,
    input  logic                                           wp_capture,
    input  logic [          CFG.chains+CFG.wbr_chains-1:0] wp_ce,
    output logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_si,
    input  logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_so,
    output logic                                           core_shift,
    output logic                                           core_capture,
    output logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_ce,
    input  logic [                         CFG.inputs-1:0] func_in,
    output logic [                         CFG.inputs-1:0] core_in,
    input  logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] core_out,
    output logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] func_out
);

  localparam int unsigned I = CFG.inputs;
  localparam int unsigned O = CFG.outputs;
  localparam int unsigned CHAINS = CFG.chains;
  localparam int unsigned M = CFG.wbr_chains;
  localparam int unsigned L = I + O;
  localparam int unsigned CHAIN_CELLS = L / M;
  localparam int unsigned LONG_CHAINS = L % M;
  localparam logic [I+$bits(SAFE_OUTPUTS)-1:0] SAFE_CELLS = {SAFE_OUTPUTS, SAFE_INPUTS};

  // Check the sizes
  if (I < 1) begin : g_inputs_check
    $fatal(1, "cpn_wrapper: CFG.inputs must be 1 or more");
  end

  if (CHAINS > MAX_CHANNELS - 1) begin : g_chains_check
    $fatal(1, "cpn_wrapper: CFG.chains must be 0 to %0d", MAX_CHANNELS - 1);
  end

  if (M < 1 || M > L) begin : g_wbr_chains_check
    $fatal(1, "cpn_wrapper: CFG.wbr_chains must be 1 to inputs + outputs");
  end

  if (CHAINS + M > MAX_CHANNELS) begin : g_channels_check
    $fatal(1, "cpn_wrapper: CFG.chains + CFG.wbr_chains must be %0d at most", MAX_CHANNELS);
  end

  // First cell of WBR chain c; the first LONG_CHAINS chains hold one cell more
  function automatic int unsigned chain_start(input int unsigned chain);
    return chain * CHAIN_CELLS + (chain > LONG_CHAINS ? LONG_CHAINS : chain);
  endfunction

  function automatic int unsigned chain_of(input int unsigned position);
    int unsigned chain;
    chain = 0;
    for (int unsigned c = 1; c < M; c++) if (position >= chain_start(c)) chain = c;
    return chain;
  endfunction

  // Instruction classes: the register between WSI and WSO, what the cells
  // capture and drive, and which core strobes pass
  typedef struct packed {
    logic test;
    logic serial;
    logic parallel;
    logic capture_update;
    logic inputs_update;
    logic inputs_safe;
    logic outputs_update;
    logic outputs_safe;
    logic core_shift;
    logic core_capture;
  } mode_t;

  function automatic mode_t decode(input cpn_wir_e instruction);
    mode_t mode;
    unique case (instruction)
      WS_PRELOAD: mode = '{test: 1'b1, serial: 1'b1, default: 1'b0};
      WS_EXTEST:
      mode = '{
          test: 1'b1,
          serial: 1'b1,
          inputs_safe: 1'b1,
          outputs_update: 1'b1,
          default: 1'b0
      };
      WS_INTEST:
      mode = '{
          test: 1'b1,
          serial: 1'b1,
          capture_update: 1'b1,
          inputs_update: 1'b1,
          outputs_safe: 1'b1,
          core_capture: 1'b1,
          default: 1'b0
      };
      WS_CLAMP:
      mode = '{
          inputs_update: 1'b1,
          outputs_update: 1'b1,
          core_shift: 1'b1,
          core_capture: 1'b1,
          default: 1'b0
      };
      WS_SAFE:
      mode = '{
          inputs_safe: 1'b1,
          outputs_safe: 1'b1,
          core_shift: 1'b1,
          core_capture: 1'b1,
          default: 1'b0
      };
      WP_EXTEST:
      mode = '{
          test: 1'b1,
          parallel: 1'b1,
          inputs_safe: 1'b1,
          outputs_update: 1'b1,
          default: 1'b0
      };
      WP_INTEST:
      mode = '{
          test: 1'b1,
          parallel: 1'b1,
          capture_update: 1'b1,
          inputs_update: 1'b1,
          outputs_safe: 1'b1,
          core_shift: 1'b1,
          core_capture: 1'b1,
          default: 1'b0
      };
      default: mode = '{core_shift: 1'b1, core_capture: 1'b1, default: 1'b0};
    endcase
    return mode;
  endfunction

  logic     [WIR_W-1:0] opcode;
  cpn_wir_e             instruction;
  mode_t                mode;
  logic                 wir_out;
  logic                 bypass;
  logic                 wbr_shift_serial;
  logic                 wbr_shift_parallel;
  logic                 wbr_capture;
  logic                 wbr_update;
  logic     [    L-1:0] cell_shift_en;
  logic     [    L-1:0] cell_shift_in;
  logic     [    L-1:0] cell_shift_out;
  logic     [    L-1:0] cell_update_value;

  // Instruction register
  cpn_wrapper_wir u_wir (
      .clk       (clk),
      .wrstn     (wrstn),
      .wsi       (wsi),
      .select_wir(select_wir),
      .shift_wr  (shift_wr),
      .capture_wr(capture_wr),
      .update_wr (update_wr),
      .serial_out(wir_out),
      .opcode    (opcode)
  );

  // Decode the instruction, unlisted opcodes as WS_BYPASS
  assign instruction        = cpn_wir_listed(opcode) ? cpn_wir_e'(opcode) : WS_BYPASS;

  assign mode               = decode(instruction);

  // Strobes of the data registers
  assign wbr_shift_serial   = mode.serial && shift_wr && !select_wir;
  assign wbr_shift_parallel = mode.parallel && wp_shift;
  assign wbr_capture        = mode.test && capture_wr && !select_wir;
  assign wbr_update         = mode.test && update_wr && !select_wir;

  // Bypass register
  always_ff @(posedge clk or negedge wrstn) begin
    if (!wrstn) bypass <= 1'b0;
    else if (!select_wir && !mode.serial && shift_wr) bypass <= wsi;
    else if (!select_wir && !mode.serial && capture_wr) bypass <= 1'b0;
  end

  // Boundary cells
  for (genvar i = 0; i < L; i++) begin : g_cell
    localparam int unsigned CHAIN = chain_of(i);
    localparam bit CHAIN_TOP = (i + 1 == L) || (chain_of(i + 1) != CHAIN);
    localparam bit IS_INPUT = i < I;

    logic pin;
    logic drive;

    assign cell_shift_en[i] = wbr_shift_serial || (wbr_shift_parallel && wp_ce[CHAINS+CHAIN]);

    // Enter the chain's scan-in at its top cell, WSI at the last cell
    if (CHAIN_TOP && i + 1 == L) begin : g_last
      assign cell_shift_in[i] = mode.parallel ? wp_si[CHAINS+CHAIN] : wsi;
    end else if (CHAIN_TOP) begin : g_top
      assign cell_shift_in[i] = mode.parallel ? wp_si[CHAINS+CHAIN] : cell_shift_out[i+1];
    end else begin : g_inner
      assign cell_shift_in[i] = cell_shift_out[i+1];
    end

    if (IS_INPUT) begin : g_input
      assign pin        = func_in[i];
      assign core_in[i] = drive;
    end else begin : g_output
      assign pin           = core_out[i-I];
      assign func_out[i-I] = drive;
    end

    cpn_wrapper_cell #(
        .SAFE_VALUE(SAFE_CELLS[i])
    ) u_cell (
        .clk           (clk),
        .wrstn         (wrstn),
        .shift_en      (cell_shift_en[i]),
        .shift_in      (cell_shift_in[i]),
        .capture_en    (wbr_capture),
        .capture_update(IS_INPUT && mode.capture_update),
        .update_en     (wbr_update),
        .pin           (pin),
        .drive_update  (IS_INPUT ? mode.inputs_update : mode.outputs_update),
        .drive_safe    (IS_INPUT ? mode.inputs_safe : mode.outputs_safe),
        .shift_out     (cell_shift_out[i]),
        .update_value  (cell_update_value[i]),
        .drive         (drive)
    );
  end

  // No output: one functional output, driven low
  if (O == 0) begin : g_no_output
    // verilator lint_off UNUSEDSIGNAL
    logic unused_core_out;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_core_out = core_out[0];
    assign func_out        = 1'b0;
  end

  // Serial output
  always_comb begin
    if (select_wir) wso = wir_out;
    else if (mode.serial) wso = cell_shift_out[0];
    else wso = bypass;
  end

  // WBR chains on the WPP
  for (genvar c = 0; c < M; c++) begin : g_wbr_chain
    assign wp_so[CHAINS+c] = mode.parallel && cell_shift_out[chain_start(c)];
  end

  // Internal chains
  if (CHAINS > 0) begin : g_core
    assign core_si           = wp_si[CHAINS-1:0];
    assign wp_so[CHAINS-1:0] = core_so;
    assign core_shift        = mode.core_shift && wp_shift;
    assign core_capture      = mode.core_capture && wp_capture;
    assign core_ce           = mode.core_capture ? wp_ce[CHAINS-1:0] : '0;
  end else begin : g_no_core
    // verilator lint_off UNUSEDSIGNAL
    logic unused_core_side;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_core_side = ^{core_so, wp_capture, mode.core_shift, mode.core_capture};
    assign core_si          = 1'b0;
    assign core_shift       = 1'b0;
    assign core_capture     = 1'b0;
    assign core_ce          = 1'b0;
  end

  // The linter counts the reset in disable iff as a synchronous use
  // verilator lint_off SYNCASYNCNET

  // Host guarantees
  assert property (@(posedge clk) disable iff (!wrstn) $onehot0({shift_wr, capture_wr, update_wr}))
  else $error("cpn_wrapper: more than one of shift_wr, capture_wr and update_wr");

  // Update stage of the WBR
  assert property (@(posedge clk) disable iff (!wrstn)
      !(update_wr && !select_wir && mode.test) |=> $stable(
      cell_update_value
  ))
  else $error("cpn_wrapper: WBR update stage changed without an update");

  // Core held under the EXTEST and PRELOAD instructions
  assert property (@(posedge clk) disable iff (!wrstn)
      instruction inside {WS_PRELOAD, WS_EXTEST, WP_EXTEST} |->
      !core_shift && !core_capture && core_ce == '0)
  else $error("cpn_wrapper: core strobed under %s", instruction.name());

  // Classes as the package defines them
  assert property (@(posedge clk) disable iff (!wrstn) mode.test == cpn_wir_test(
      instruction
  ) && mode.serial == cpn_wir_serial(
      instruction
  ))
  else $error("cpn_wrapper: classes of %s differ from the package", instruction.name());

  // WBR chain outputs quiet outside the parallel instructions
  assert property (@(posedge clk) disable iff (!wrstn) !mode.parallel |-> wp_so[CHAINS+:M] == '0)
  else $error("cpn_wrapper: WBR chain output under %s", instruction.name());
  // verilator lint_on SYNCASYNCNET

endmodule
