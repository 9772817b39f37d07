// Cover points of test compression

// Frames, shifts and compares of a compressed host
module cpn_cover_compress_host (
    input logic       clk,
    input logic       rst_n,
    input logic       used_frame,
    input logic       warmup_frame,
    input logic       shift,
    input logic       compressed,
    input logic [1:0] inputs_log2,
    input logic       pattern_start,
    input logic       short_pattern,
    input logic       compare,
    input logic       compare_compressed,
    input logic [7:0] output_mask
);

  logic last_compressed;
  logic started_once;

  // Remember the mode of the last pattern the host took part in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_compressed <= 1'b0;
      started_once <= 1'b0;
    end else if (pattern_start) begin
      last_compressed <= compressed;
      started_once <= 1'b1;
    end
  end

  // A used frame at each number of decompressor inputs
  cp_compress_used_frame_d1: cover property (@(posedge clk) disable iff (!rst_n)
      used_frame && inputs_log2 == 2'd0);
  cp_compress_used_frame_d2: cover property (@(posedge clk) disable iff (!rst_n)
      used_frame && inputs_log2 == 2'd1);
  cp_compress_used_frame_d4: cover property (@(posedge clk) disable iff (!rst_n)
      used_frame && inputs_log2 == 2'd2);
  cp_compress_used_frame_d8: cover property (@(posedge clk) disable iff (!rst_n)
      used_frame && inputs_log2 == 2'd3);

  cp_compress_warmup_frame: cover property (@(posedge clk) disable iff (!rst_n) warmup_frame);
  cp_compress_shift: cover property (@(posedge clk) disable iff (!rst_n) shift && compressed);

  // An output left out of a compressed compare
  cp_compress_masked_output: cover property (@(posedge clk) disable iff (!rst_n)
      compare && compare_compressed && output_mask != 8'hFF);

  // The host changes mode between two of its patterns
  cp_compress_mode_switch: cover property (@(posedge clk) disable iff (!rst_n)
      pattern_start && started_once && compressed != last_compressed);

  // A compressed host whose I + L exceeds P
  cp_compress_short_pattern: cover property (@(posedge clk) disable iff (!rst_n) short_pattern);

endmodule

bind cpn_scan_host cpn_cover_compress_host u_cover_compress_host (
    .clk(clk),
    .rst_n(rst_n),
    .used_frame(a_step),
    .warmup_frame(a_warmup),
    .shift(a_shift),
    .compressed(a_compressed),
    .inputs_log2(a_inputs_log2),
    .pattern_start(a_first && a_valid),
    .short_pattern(is_data && word.first && cfg.compressed && !use_base[USE_W-1] &&
                   use_base != '0),
    .compare(c_valid),
    .compare_compressed(c_compressed),
    .output_mask(c_output_mask)
);

// Compacted log entries
module cpn_cover_compress_log
  import cpn_pkg::*;
  import tb_prpg_pkg::COMPACTOR_ROWS;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    write_valid,
    input logic                    write_compacted,
    input logic [MAX_CHANNELS-1:0] write_xor
);

  logic [7:0] outputs;
  logic [7:0] mask;
  logic       names_channel;

  // An entry names a channel only with every output compared and the XOR one row
  assign outputs = write_xor[7:0];
  assign mask = write_xor[15:8];

  always_comb begin
    names_channel = 1'b0;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (outputs == COMPACTOR_ROWS[c]) names_channel = 1'b1;
    end
  end

  cp_compress_log_compacted: cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_compacted);

  // Several channels failing in one shift, with no output masked
  cp_compress_log_several_channels: cover property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_compacted && mask == 8'hFF && $countones(outputs) > 1 &&
      !names_channel);

endmodule

bind cpn_host_log cpn_cover_compress_log u_cover_compress_log (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_compacted(write_compacted),
    .write_xor(write_xor)
);

// Logic BIST on a host configured compressed
module cpn_cover_compress_lbist (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic compressed
);

  cp_compress_lbist_start: cover property (@(posedge clk) disable iff (!rst_n) start && compressed);

endmodule

bind cpn_lbist cpn_cover_compress_lbist u_cover_compress_lbist (
    .clk(clk),
    .rst_n(rst_n),
    .start(start_word),
    .compressed(cfg.compressed)
);
