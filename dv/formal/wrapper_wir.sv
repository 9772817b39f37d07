// Voted wrapper instruction register under single upsets

module wrapper_wir
  import cpn_pkg::*;
(
    input logic clk,
    input logic wrstn,
    input logic wsi,
    input logic select_wir,
    input logic shift_wr,
    input logic capture_wr,
    input logic update_wr,
    input logic upset_a,
    input logic upset_b,
    input logic upset_c
);

  logic             serial_out;
  logic [WIR_W-1:0] opcode;

  // Upsets replace one copy with any value at an edge (abstract -state in the job)
  cpn_wrapper_wir u_wir (
      .clk       (clk),
      .wrstn     (wrstn),
      .wsi       (wsi),
      .select_wir(select_wir),
      .shift_wr  (shift_wr),
      .capture_wr(capture_wr),
      .update_wr (update_wr),
      .serial_out(serial_out),
      .opcode    (opcode)
  );

  // Start in reset, upset at most one copy at each edge, and keep the
  // host's rule of one strobe at a time
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!wrstn);
    assume ($countones({upset_a, upset_b, upset_c}) <= 1);
    assume ($countones({shift_wr, capture_wr, update_wr}) <= 1);
  end

  // Reference WIR as the specification gives it
  logic [WIR_W-1:0] model_shift;
  logic [WIR_W-1:0] model_opcode;
  logic             upset_before;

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

  always_ff @(posedge clk) upset_before <= upset_a || upset_b || upset_c;

  always_comb begin
    if (started && wrstn) begin
      assert (opcode == model_opcode);
      assert (serial_out == model_shift[0]);
      if (!upset_before)
        assert (u_wir.u_update.copy_a == model_opcode &&
                                 u_wir.u_update.copy_b == model_opcode &&
                                 u_wir.u_update.copy_c == model_opcode);
    end
  end

  // Show an upset of each copy under a loaded instruction, an upset at the
  // edge of an update, and a readback of the loaded instruction
  logic update_before;

  always_ff @(posedge clk) update_before <= select_wir && update_wr;

  always_comb begin
    if (started && wrstn) begin
      cover (u_wir.u_update.copy_a != model_opcode && model_opcode == WS_EXTEST);
      cover (u_wir.u_update.copy_b != model_opcode && model_opcode == WP_INTEST);
      cover (u_wir.u_update.copy_c != model_opcode && model_opcode == WS_SAFE);
      cover (update_before && upset_before && opcode != WS_BYPASS);
      cover (model_shift == WS_CLAMP && model_opcode == WS_CLAMP && upset_before);
    end
  end

endmodule
