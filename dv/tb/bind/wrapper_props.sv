// Proved properties of the core wrapper, in the simulator

module cpn_wrapper_props
  import cpn_pkg::*;
#(
    parameter cpn_wrapper_cfg_t CFG = CPN_WRAPPER_CFG_DEFAULT
) (
    input logic                                           clk,
    input logic                                           wrstn,
    input logic                                           select_wir,
    input logic                                           shift_wr,
    input logic                                           capture_wr,
    input logic                                           update_wr,
    input logic [                              WIR_W-1:0] opcode,
    input logic [                              WIR_W-1:0] wir_shift,
    input logic [             CFG.inputs+CFG.outputs-1:0] wbr_update,
    input logic [          CFG.chains+CFG.wbr_chains-1:0] wp_si,
    input logic [          CFG.chains+CFG.wbr_chains-1:0] wp_so,
    input logic                                           wp_shift,
    input logic                                           wp_capture,
    input logic [          CFG.chains+CFG.wbr_chains-1:0] wp_ce,
    input logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_si,
    input logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_so,
    input logic                                           core_shift,
    input logic                                           core_capture,
    input logic [  (CFG.chains > 0 ? CFG.chains : 1)-1:0] core_ce,
    input logic [                         CFG.inputs-1:0] func_in,
    input logic [                         CFG.inputs-1:0] core_in,
    input logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] core_out,
    input logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] func_out
);

  localparam int unsigned CHAINS = CFG.chains;
  localparam int unsigned M = CFG.wbr_chains;

  logic bypass;
  logic test;

  // Classes from the opcode as the specification gives them
  assign bypass = opcode == WS_BYPASS || !cpn_wir_listed(opcode);
  assign test   = cpn_wir_test(opcode);

  // The voted instruction changes only at a WIR update, whatever one copy holds
  wrapper_wir_kept :
  assert property (@(posedge clk) disable iff (!wrstn)
      !(select_wir && update_wr) |=> opcode == $past(
      opcode
  ))
  else $error("cpn_wrapper: instruction changed without a WIR update");

  wrapper_wir_loaded :
  assert property (@(posedge clk) disable iff (!wrstn) select_wir && update_wr |=> opcode == $past(
      wir_shift
  ))
  else $error("cpn_wrapper: WIR update not taken");

  // WS_BYPASS and unlisted opcodes leave the core on its functional and scan connections
  if (CFG.outputs > 0) begin : g_bypass_outputs
    wrapper_bypass_outputs :
    assert property (@(posedge clk) disable iff (!wrstn) bypass |-> func_out == core_out)
    else $error("cpn_wrapper: func_out differs from core_out under WS_BYPASS");
  end

  wrapper_bypass_inputs :
  assert property (@(posedge clk) disable iff (!wrstn) bypass |-> core_in == func_in)
  else $error("cpn_wrapper: core_in differs from func_in under WS_BYPASS");

  if (CHAINS > 0) begin : g_bypass_strobes
    wrapper_bypass_strobes :
    assert property (@(posedge clk) disable iff (!wrstn)
        bypass |-> core_shift == wp_shift && core_capture == wp_capture &&
        core_ce == wp_ce[CHAINS-1:0])
    else $error("cpn_wrapper: core strobes differ from the WPP under WS_BYPASS");
  end

  // Internal chains pass through under every instruction
  if (CHAINS > 0) begin : g_chains
    wrapper_chains_through :
    assert property (@(posedge clk) disable iff (!wrstn)
        core_si == wp_si[CHAINS-1:0] && wp_so[CHAINS-1:0] == core_so)
    else $error("cpn_wrapper: internal chains not passed through");
  end

  wrapper_wbr_quiet :
  assert property (@(posedge clk) disable iff (!wrstn)
      !(opcode inside {WP_EXTEST, WP_INTEST}) |-> wp_so[CHAINS+:M] == '0)
  else $error("cpn_wrapper: WBR chain outputs not zero outside WP_EXTEST and WP_INTEST");

  // The WBR update stage changes only at an update under a test instruction
  wrapper_update_only :
  assert property (@(posedge clk) disable iff (!wrstn)
      !(update_wr && !select_wir && test) |=> $stable(
      wbr_update
  ))
  else $error("cpn_wrapper: WBR update stage changed without an update");

endmodule

bind cpn_wrapper cpn_wrapper_props #(
    .CFG(CFG)
) u_wrapper_props (
    .clk         (clk),
    .wrstn       (wrstn),
    .select_wir  (select_wir),
    .shift_wr    (shift_wr),
    .capture_wr  (capture_wr),
    .update_wr   (update_wr),
    .opcode      (opcode),
    .wir_shift   (u_wir.shift_stage),
    .wbr_update  (cell_update_value),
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
