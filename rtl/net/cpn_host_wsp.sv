// Scan host wrapper serial port

module cpn_host_wsp
  import cpn_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIR_W-1:0] instruction,
    input  logic             serial_shift,
    input  logic             serial_bit,
    input  logic             window_update,
    input  logic             window_capture,
    input  logic             sticky_clear,
    output logic             loading,
    output logic             wsi,
    input  logic             wso,
    output logic             select_wir,
    output logic             shift_wr,
    output logic             capture_wr,
    output logic             update_wr,
    output logic             wrapper_error
);

  localparam int unsigned STEP_W = $clog2(WIR_LOAD_CYCLES);
  localparam logic [STEP_W-1:0] STEP_CAPTURE = '0;
  localparam logic [STEP_W-1:0] STEP_UPDATE = STEP_W'(WIR_LOAD_CYCLES - 1);

  // WIR load sequence
  logic [ WIR_W-1:0] loaded;
  logic [ WIR_W-1:0] opcode;
  logic [ WIR_W-1:0] readback;
  logic [STEP_W-1:0] step;
  logic              change;
  logic              load_capture;
  logic              load_shift;
  logic              load_update;

  // Readback compare
  logic              wso_q;
  logic              sample_valid;
  logic              mismatch;

  // Start a load when the voted instruction differs from the one loaded last
  assign change = (instruction != loaded) && !loading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading <= 1'b0;
      step <= STEP_CAPTURE;
      loaded <= WS_BYPASS;
    end else if (change) begin
      loading <= 1'b1;
      step <= STEP_CAPTURE;
      loaded <= instruction;
    end else if (loading) begin
      loading <= (step != STEP_UPDATE);
      step <= step + STEP_W'(1);
    end
  end

  assign load_capture = loading && (step == STEP_CAPTURE);
  assign load_shift   = loading && (step != STEP_CAPTURE) && (step != STEP_UPDATE);
  assign load_update  = loading && (step == STEP_UPDATE);

  // Shift the new opcode out and the expected readback along with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode   <= WS_BYPASS;
      readback <= WS_BYPASS;
    end else if (change) begin
      opcode   <= instruction;
      readback <= loaded;
    end else begin
      if (load_shift) opcode <= opcode >> 1;
      if (sample_valid) readback <= readback >> 1;
    end
  end

  // Drive the port from registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_wir <= 1'b0;
      shift_wr <= 1'b0;
      capture_wr <= 1'b0;
      update_wr <= 1'b0;
      wsi <= 1'b0;
    end else begin
      select_wir <= loading;
      shift_wr   <= load_shift || serial_shift;
      capture_wr <= load_capture || window_capture;
      update_wr  <= load_update || window_update;
      if (load_shift) wsi <= opcode[0];
      else if (serial_shift) wsi <= serial_bit;
    end
  end

  // Sample wso at the end of every WIR shift and compare it a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wso_q <= 1'b0;
      sample_valid <= 1'b0;
    end else begin
      wso_q <= wso;
      sample_valid <= shift_wr && select_wir;
    end
  end

  assign mismatch = sample_valid && (wso_q != readback[0]);

  // Keep the wrapper-error flag; a mismatch meeting the clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrapper_error <= 1'b0;
    else wrapper_error <= mismatch || (wrapper_error && !sticky_clear);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({shift_wr, capture_wr, update_wr}))
  else $error("cpn_host_wsp %0d: more than one WSP strobe in a cycle", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) select_wir |-> $past(loading))
  else $error("cpn_host_wsp %0d: select_wir outside a WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) loading |->
      !serial_shift && !window_update && !window_capture)
  else $error("cpn_host_wsp %0d: pattern strobe requested during a WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) change |=> loading [* WIR_LOAD_CYCLES]
      ##1 !loading)
  else $error("cpn_host_wsp %0d: WIR load of the wrong length", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> $stable(instruction))
  else $error("cpn_host_wsp %0d: instruction changed during its WIR load", INDEX);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {select_wir, shift_wr, capture_wr, update_wr, wsi}
  ))
  else $error("cpn_host_wsp %0d: unknown WSP output", INDEX);

endmodule
