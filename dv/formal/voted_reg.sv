// Voted register under single upsets

module voted_reg (
    input logic       clk,
    input logic       rst_n,
    input logic       write_en,
    input logic [7:0] write_data,
    input logic       upset_a,
    input logic       upset_b,
    input logic       upset_c
);

  localparam logic [7:0] RESET_VALUE = 8'hA5;

  logic [7:0] value;
  logic       disagree;

  // Upsets replace one copy with any value at an edge (abstract -state in the job)
  cpn_tmr_reg #(
      .T(logic [7:0]),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_en),
      .write_data(write_data),
      .value(value),
      .disagree(disagree)
  );

  // Start in reset, and upset at most one copy at each edge
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume ($countones({upset_a, upset_b, upset_c}) <= 1);
  end

  // Expected value: the last write, else the reset value
  logic [7:0] expected;
  logic       upset_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected <= RESET_VALUE;
    else if (write_en) expected <= write_data;
  end

  always_ff @(posedge clk) upset_before <= upset_a || upset_b || upset_c;

  always_comb begin
    if (started && rst_n) begin
      assert (value == expected);
      if (!upset_before) assert (!disagree);
      if (!upset_before) assert (u_reg.copy_a == expected && u_reg.copy_b == expected &&
                                 u_reg.copy_c == expected);
    end
  end

  // Show an upset of each copy, one during a write, and upsets on
  // consecutive edges
  logic upset_a_before;
  logic upset_c_before;

  always_ff @(posedge clk) begin
    upset_a_before <= upset_a;
    upset_c_before <= upset_c;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (disagree && u_reg.copy_a != expected);
      cover (disagree && u_reg.copy_b != expected);
      cover (disagree && u_reg.copy_c != expected && value != 8'hA5);
      cover (upset_a_before && upset_c && disagree);
      cover (disagree && upset_c_before && u_reg.copy_c != RESET_VALUE && expected != RESET_VALUE);
    end
  end

endmodule
