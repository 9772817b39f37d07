// Pins of one core wrapper at the testbench's widest sizes

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

interface wrapper_pins_if (
    input logic clk
);
  logic         wrstn;
  logic         wsi;
  logic         wso;
  logic         select_wir;
  logic         shift_wr;
  logic         capture_wr;
  logic         update_wr;
  logic [ 31:0] wp_si;
  logic [ 31:0] wp_so;
  logic         wp_shift;
  logic         wp_capture;
  logic [ 31:0] wp_ce;
  logic [ 31:0] core_si;
  logic [ 31:0] core_so;
  logic         core_shift;
  logic         core_capture;
  logic [ 31:0] core_ce;
  logic [127:0] func_in;
  logic [127:0] core_in;
  logic [127:0] core_out;
  logic [127:0] func_out;

  // Upset of one voted WIR copy in this cycle: 1 to 3 name the copies, 0 none
  int           upset_copy;
  logic [  3:0] upset_value;
  int           upset_errors;
endinterface
