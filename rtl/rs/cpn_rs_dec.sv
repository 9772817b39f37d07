// Reed-Solomon decoder

module cpn_rs_dec
  import cpn_pkg::*;
  import cpn_rs_pkg::*;
#(
    // Kept so every unit instantiates alike; the decoder has no size options
    /* verilator lint_off UNUSEDPARAM */
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned TAG_W = 8
) (
    input  logic                  clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [    WORD_W-1:0] in_data,
    input  logic                  in_first,
    input  logic                  in_last,
    input  logic [    RS_T_W-1:0] in_t,
    input  logic [RS_WORDS_W-1:0] in_data_words,
    input  logic [     TAG_W-1:0] in_tag,
    output logic                  out_valid,
    output logic [    WORD_W-1:0] out_data,
    output logic                  out_first,
    output logic                  out_last,
    output logic [     TAG_W-1:0] out_tag,
    output logic                  out_uncorrectable,
    output logic [    RS_T_W-1:0] out_corrected,
    output logic                  busy
);

  logic                         ram_write_en;
  logic       [  RS_ADDR_W-1:0] ram_write_addr;
  logic       [     WORD_W-1:0] ram_write_data;
  logic                         ram_read_en;
  logic       [  RS_ADDR_W-1:0] ram_read_addr;
  logic       [     WORD_W-1:0] ram_read_data;

  logic                         synd_valid;
  logic                         synd_ready;
  cpn_gf_t                      syndrome       [ RS_MAX_PARITY];
  cpn_rs_cw_t                   synd_cw;
  logic       [      TAG_W-1:0] synd_tag;
  logic                         synd_busy;

  logic                         key_valid;
  logic                         key_ready;
  cpn_gf_t                      locator        [RS_LOCATOR_LEN];
  cpn_gf_t                      evaluator      [      RS_MAX_T];
  logic       [RS_DEGREE_W-1:0] key_degree;
  cpn_rs_cw_t                   key_cw;
  logic       [      TAG_W-1:0] key_tag;
  logic                         key_busy;

  logic                         search_busy;

  cpn_rs_syndrome #(
      .TAG_W(TAG_W)
  ) u_syndrome (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_data       (in_data),
      .in_first      (in_first),
      .in_last       (in_last),
      .in_t          (in_t),
      .in_data_words (in_data_words),
      .in_tag        (in_tag),
      .ram_write_en  (ram_write_en),
      .ram_write_addr(ram_write_addr),
      .ram_write_data(ram_write_data),
      .synd_valid    (synd_valid),
      .synd_ready    (synd_ready),
      .syndrome      (syndrome),
      .synd_cw       (synd_cw),
      .synd_tag      (synd_tag),
      .busy          (synd_busy)
  );

  cpn_rs_bm #(
      .TAG_W(TAG_W)
  ) u_bm (
      .clk       (clk),
      .rst_n     (rst_n),
      .synd_valid(synd_valid),
      .synd_ready(synd_ready),
      .syndrome  (syndrome),
      .synd_cw   (synd_cw),
      .synd_tag  (synd_tag),
      .key_valid (key_valid),
      .key_ready (key_ready),
      .locator   (locator),
      .evaluator (evaluator),
      .key_degree(key_degree),
      .key_cw    (key_cw),
      .key_tag   (key_tag),
      .busy      (key_busy)
  );

  cpn_rs_chien #(
      .TAG_W(TAG_W)
  ) u_chien (
      .clk              (clk),
      .rst_n            (rst_n),
      .key_valid        (key_valid),
      .key_ready        (key_ready),
      .locator          (locator),
      .evaluator        (evaluator),
      .key_degree       (key_degree),
      .key_cw           (key_cw),
      .key_tag          (key_tag),
      .ram_read_en      (ram_read_en),
      .ram_read_addr    (ram_read_addr),
      .ram_read_data    (ram_read_data),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_tag          (out_tag),
      .out_uncorrectable(out_uncorrectable),
      .out_corrected    (out_corrected),
      .busy             (search_busy)
  );

  // Data delay buffer
  cpn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RS_RAM_DEPTH)
  ) u_delay (
      .clk       (clk),
      .write_en  (ram_write_en),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read_en   (ram_read_en),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

  assign busy = synd_busy || key_busy || search_busy;

  // At most three codewords in the delay buffer, so writes never pass reads
  logic [RS_ADDR_W:0] buffered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffered <= '0;
    else buffered <= buffered + (RS_ADDR_W + 1)'(ram_write_en) - (RS_ADDR_W + 1)'(ram_read_en);
  end

  assert property (@(posedge clk) disable iff (!rst_n) buffered <= (RS_ADDR_W + 1)'(3 * 63))
  else $error("cpn_rs_dec: delay buffer over three codewords");
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> buffered == '0)
  else $error("cpn_rs_dec: idle with data left in the delay buffer");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |-> in_first)
  else $error("cpn_rs_dec: ready dropped inside a codeword");

endmodule
