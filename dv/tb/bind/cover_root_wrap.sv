// Cover points of the root for core wrappers

module cpn_cover_root_wrap (
    input logic clk,
    input logic rst_n,
    input logic config_eop,
    input logic config_take,
    input logic config_refuse,
    input logic record_check,
    input logic record_done,
    input logic opcode_unlisted,
    input logic test_short,
    input logic serial_wide,
    input logic wir_gap_start,
    input logic cancel_sent,
    input logic grown_gap_start
);

  // Reasons of the record being read, and of the complete records so far
  logic [2:0] record_reasons;
  logic [2:0] config_reasons;
  logic [2:0] reasons_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_reasons <= '0;
      config_reasons <= '0;
    end else begin
      if (record_check) record_reasons <= {serial_wide, test_short, opcode_unlisted};
      if (config_eop) config_reasons <= '0;
      else if (record_done) config_reasons <= config_reasons | record_reasons;
    end
  end

  assign reasons_now = config_reasons | (record_done ? record_reasons : 3'b000);

  // CONFIG refused for each rule of its records
  cp_root_refuse_unlisted :
  cover property (@(posedge clk) disable iff (!rst_n)
      config_take && config_refuse && reasons_now[0]);
  cp_root_refuse_test_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      config_take && config_refuse && reasons_now[1]);
  cp_root_refuse_serial_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      config_take && config_refuse && reasons_now[2]);

  // End marker with cancel set leaves the root
  cp_root_cancel_marker :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_sent);

  // WIR gap after an instruction change
  cp_root_wir_gap_start :
  cover property (@(posedge clk) disable iff (!rst_n) wir_gap_start);

  // Capture gap grown by N - 1 for a host under a test instruction
  cp_root_grown_gap :
  cover property (@(posedge clk) disable iff (!rst_n) grown_gap_start);

endmodule

bind cpn_net_root cpn_cover_root_wrap u_cover_root_wrap (
    .clk(clk),
    .rst_n(rst_n),
    .config_eop(config_eop),
    .config_take(config_take),
    .config_refuse(config_refuse),
    .record_check(record_check),
    .record_done(record_done),
    .opcode_unlisted(opcode_unlisted),
    .test_short(test_short),
    .serial_wide(serial_wide),
    .wir_gap_start(geometry_write && op_end.wir_change),
    .cancel_sent(op_valid && op_pop && op.kind == 3'd2 && op_end.cancel),
    .grown_gap_start(marker_pending && geometry.test_gap)
);

module cpn_cover_lbist_serial
  import cpn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 last_take,
    input logic                 lbist_refuse,
    input logic [MAX_NODES-1:0] done_map,
    input logic [MAX_NODES-1:0] serial
);

  // LBIST refused because its map names a host under a serial instruction
  cp_root_lbist_refuse_serial :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_take && lbist_refuse && (done_map & serial) != '0);

endmodule

bind cpn_lbist_root cpn_cover_lbist_serial u_cover_lbist_serial (
    .clk(clk),
    .rst_n(rst_n),
    .last_take(last_take),
    .lbist_refuse(lbist_refuse),
    .done_map(done_map),
    .serial(MAX_NODES'(node_serial))
);
