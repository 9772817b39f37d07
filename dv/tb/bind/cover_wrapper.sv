// Cover points of the core wrapper

module cpn_cover_wrapper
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
    input logic                                           wp_shift,
    input logic [          CFG.chains+CFG.wbr_chains-1:0] wp_ce,
    input logic [                         CFG.inputs-1:0] func_in,
    input logic [(CFG.outputs > 0 ? CFG.outputs : 1)-1:0] core_out
);

  localparam int unsigned CHAINS = CFG.chains;
  localparam int unsigned M = CFG.wbr_chains;

  cpn_wir_e instruction;
  logic     serial;
  logic     test;
  logic     wsp_data;

  // Decode as the specification gives it, unlisted opcodes as WS_BYPASS
  assign instruction = cpn_wir_listed(opcode) ? cpn_wir_e'(opcode) : WS_BYPASS;
  assign serial      = cpn_wir_serial(instruction);
  assign test        = cpn_wir_test(instruction);
  assign wsp_data    = wrstn && !select_wir;

  // Instructions in force; WS_BYPASS counts once loaded over another
  cp_wrap_ws_bypass :
  cover property (@(posedge clk) disable iff (!wrstn)
      select_wir && update_wr && wir_shift == WS_BYPASS && opcode != WS_BYPASS);
  cp_wrap_ws_preload :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WS_PRELOAD);
  cp_wrap_ws_extest :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WS_EXTEST);
  cp_wrap_ws_intest :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WS_INTEST);
  cp_wrap_ws_clamp :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WS_CLAMP);
  cp_wrap_ws_safe :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WS_SAFE);
  cp_wrap_wp_extest :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WP_EXTEST);
  cp_wrap_wp_intest :
  cover property (@(posedge clk) disable iff (!wrstn) instruction == WP_INTEST);
  cp_wrap_unlisted :
  cover property (@(posedge clk) disable iff (!wrstn) !cpn_wir_listed(opcode));

  // WIR operations
  cp_wrap_wir_capture :
  cover property (@(posedge clk) disable iff (!wrstn) select_wir && capture_wr);
  cp_wrap_wir_shift :
  cover property (@(posedge clk) disable iff (!wrstn) select_wir && shift_wr);
  cp_wrap_wir_update :
  cover property (@(posedge clk) disable iff (!wrstn)
      select_wir && update_wr && wir_shift != opcode);

  // WBY and WBR shifts
  cp_wrap_wby_shift :
  cover property (@(posedge clk) disable iff (!wrstn) wsp_data && shift_wr && !serial);
  cp_wrap_wbr_shift_serial :
  cover property (@(posedge clk) disable iff (!wrstn) wsp_data && shift_wr && serial);
  cp_wrap_wbr_shift_parallel :
  cover property (@(posedge clk) disable iff (!wrstn)
      instruction inside {WP_EXTEST, WP_INTEST} && wp_shift && wp_ce[CHAINS+:M] != '0);
  cp_wrap_wbr_update :
  cover property (@(posedge clk) disable iff (!wrstn) wsp_data && update_wr && test);

  // Input cells: capture sources and core_in paths
  cp_wrap_in_capture_func :
  cover property (@(posedge clk) disable iff (!wrstn)
      wsp_data && capture_wr && instruction inside {WS_PRELOAD, WS_EXTEST, WP_EXTEST});
  cp_wrap_in_capture_update :
  cover property (@(posedge clk) disable iff (!wrstn)
      wsp_data && capture_wr && instruction inside {WS_INTEST, WP_INTEST});
  cp_wrap_core_in_func :
  cover property (@(posedge clk) disable iff (!wrstn)
      instruction inside {WS_BYPASS, WS_PRELOAD} && $changed(
      func_in
  ));
  cp_wrap_core_in_update :
  cover property (@(posedge clk) disable iff (!wrstn)
      instruction inside {WS_INTEST, WS_CLAMP, WP_INTEST});
  cp_wrap_core_in_safe :
  cover property (@(posedge clk) disable iff (!wrstn)
      instruction inside {WS_EXTEST, WS_SAFE, WP_EXTEST});

  // Output cells: capture and func_out paths
  if (CFG.outputs > 0) begin : g_outputs
    cp_wrap_out_capture :
    cover property (@(posedge clk) disable iff (!wrstn) wsp_data && capture_wr && test);
    cp_wrap_func_out_core :
    cover property (@(posedge clk) disable iff (!wrstn)
        instruction inside {WS_BYPASS, WS_PRELOAD} && $changed(
        core_out
    ));
    cp_wrap_func_out_update :
    cover property (@(posedge clk) disable iff (!wrstn)
        instruction inside {WS_EXTEST, WS_CLAMP, WP_EXTEST});
    cp_wrap_func_out_safe :
    cover property (@(posedge clk) disable iff (!wrstn)
        instruction inside {WS_INTEST, WS_SAFE, WP_INTEST});
  end

endmodule

bind cpn_wrapper cpn_cover_wrapper #(
    .CFG(CFG)
) u_cover_wrapper (
    .clk       (clk),
    .wrstn     (wrstn),
    .select_wir(select_wir),
    .shift_wr  (shift_wr),
    .capture_wr(capture_wr),
    .update_wr (update_wr),
    .opcode    (opcode),
    .wir_shift (u_wir.shift_stage),
    .wp_shift  (wp_shift),
    .wp_ce     (wp_ce),
    .func_in   (func_in),
    .core_out  (core_out)
);
