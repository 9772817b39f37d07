// Cover points of the wrapper serial port

module cpn_cover_wsp #(
    parameter int unsigned INDEX = 0,
    parameter int unsigned NODES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic load_start,
    input logic active,
    input logic mismatch,
    input logic select_wir,
    input logic shift_wr,
    input logic update_wr,
    input logic wrapper_error
);

  // A WIR load ends with its update
  cp_wsp_wir_load :
  cover property (@(posedge clk) disable iff (!rst_n) update_wr && select_wir);

  // The instruction of an inactive node changes
  cp_wsp_config_inactive :
  cover property (@(posedge clk) disable iff (!rst_n) load_start && !active);

  cp_wsp_readback_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch);

  cp_wsp_serial_shift :
  cover property (@(posedge clk) disable iff (!rst_n) shift_wr && !select_wir);

  cp_wsp_error_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(wrapper_error));

  // The update of a test-instruction window at the first node, which waits
  // the longest, and at the last, which does not wait
  if (INDEX == 0) begin : g_first
    cp_wsp_window_first_node :
    cover property (@(posedge clk) disable iff (!rst_n) update_wr && !select_wir);
  end

  if (INDEX == NODES - 1) begin : g_last
    cp_wsp_window_last_node :
    cover property (@(posedge clk) disable iff (!rst_n) update_wr && !select_wir);
  end

endmodule

bind cpn_scan_host cpn_cover_wsp #(
    .INDEX(INDEX),
    .NODES(CFG.num_nodes)
) u_cover_wsp (
    .clk(clk),
    .rst_n(rst_n),
    .load_start(u_wsp.change),
    .active(cfg.active),
    .mismatch(u_wsp.mismatch),
    .select_wir(select_wir),
    .shift_wr(shift_wr),
    .update_wr(update_wr),
    .wrapper_error(wrapper_error)
);
