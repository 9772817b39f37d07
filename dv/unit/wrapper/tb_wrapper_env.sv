// Core wrapper of one parameter set, run by the test class

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

module tb_wrapper_env
  import cpn_pkg::*;
  import wrapper_ref_pkg::*;
  import wrapper_test_pkg::*;
#(
    parameter string NAME = "mid",
    parameter int unsigned INPUTS = 8,
    parameter int unsigned OUTPUTS = 5,
    parameter int unsigned CHAINS = 6,
    parameter int unsigned WBR_CHAINS = 2,
    parameter logic [INPUTS-1:0] SAFE_INPUTS = '0,
    parameter logic [((OUTPUTS > 0) ? OUTPUTS : 1)-1:0] SAFE_OUTPUTS = '0
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam int OC = (OUTPUTS > 0) ? OUTPUTS : 1;
  localparam int CC = (CHAINS > 0) ? CHAINS : 1;
  localparam int W = CHAINS + WBR_CHAINS;

  localparam cpn_wrapper_cfg_t CFG = '{
      inputs: INPUTS,
      outputs: OUTPUTS,
      chains: CHAINS,
      wbr_chains: WBR_CHAINS
  };

  wrapper_pins_if pins_if (.clk(clk));

  // Wrapper under test on the low bits of the pins
  logic [W-1:0] wp_so;
  logic [CC-1:0] core_si;
  logic [CC-1:0] core_ce;
  logic [INPUTS-1:0] core_in;
  logic [OC-1:0] func_out;

  cpn_wrapper #(
      .CFG(CFG),
      .SAFE_INPUTS(SAFE_INPUTS),
      .SAFE_OUTPUTS(SAFE_OUTPUTS)
  ) u_wrapper (
      .clk(clk),
      .wrstn(pins_if.wrstn),
      .wsi(pins_if.wsi),
      .wso(pins_if.wso),
      .select_wir(pins_if.select_wir),
      .shift_wr(pins_if.shift_wr),
      .capture_wr(pins_if.capture_wr),
      .update_wr(pins_if.update_wr),
      .wp_si(pins_if.wp_si[W-1:0]),
      .wp_so(wp_so),
      .wp_shift(pins_if.wp_shift),
      .wp_capture(pins_if.wp_capture),
      .wp_ce(pins_if.wp_ce[W-1:0]),
      .core_si(core_si),
      .core_so(pins_if.core_so[CC-1:0]),
      .core_shift(pins_if.core_shift),
      .core_capture(pins_if.core_capture),
      .core_ce(core_ce),
      .func_in(pins_if.func_in[INPUTS-1:0]),
      .core_in(core_in),
      .core_out(pins_if.core_out[OC-1:0]),
      .func_out(func_out)
  );

  assign pins_if.wp_so = 32'(wp_so);
  assign pins_if.core_si = 32'(core_si);
  assign pins_if.core_ce = 32'(core_ce);
  assign pins_if.core_in = 128'(core_in);
  assign pins_if.func_out = 128'(func_out);

  // Upset one WIR copy just after the falling edge that the test asks for,
  // and check that the next rising edge has voted it back
  initial begin
    pins_if.upset_errors = 0;
    forever begin
      @(negedge clk);
      #0.1;
      if (pins_if.upset_copy != 0) begin
        case (pins_if.upset_copy)
          1: force u_wrapper.u_wir.u_update.copy_a = pins_if.upset_value;
          2: force u_wrapper.u_wir.u_update.copy_b = pins_if.upset_value;
          default: force u_wrapper.u_wir.u_update.copy_c = pins_if.upset_value;
        endcase
        #0.3;
        case (pins_if.upset_copy)
          1: release u_wrapper.u_wir.u_update.copy_a;
          2: release u_wrapper.u_wir.u_update.copy_b;
          default: release u_wrapper.u_wir.u_update.copy_c;
        endcase
        @(posedge clk);
        #0.5;
        if (u_wrapper.u_wir.u_update.copy_a != u_wrapper.u_wir.u_update.copy_b ||
            u_wrapper.u_wir.u_update.copy_b != u_wrapper.u_wir.u_update.copy_c) begin
          $display("ERROR wrapper_%s: WIR copy %0d still differs after the edge", NAME,
                   pins_if.upset_copy);
          pins_if.upset_errors++;
        end
      end
    end
  end

  wrapper_test test;

  // Read the seed list, run every case, then report
  initial begin
    string seed_list;
    int seeds[$];
    int random_cycles;
    int value;
    bit any;
    done = 1'b0;
    errors = 0;
    pins_if.wrstn = 1'b1;
    if (!$value$plusargs("seeds=%s", seed_list)) seed_list = "1";
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = 4000;
    value = 0;
    any   = 1'b0;
    for (int k = 0; k <= seed_list.len(); k++) begin
      if (k < seed_list.len() && seed_list[k] inside {["0" : "9"]}) begin
        value = value * 10 + int'(seed_list[k]) - int'("0");
        any   = 1'b1;
      end else if (any) begin
        seeds.push_back(value);
        value = 0;
        any   = 1'b0;
      end
    end
    test = new(
        NAME,
        INPUTS,
        OUTPUTS,
        CHAINS,
        WBR_CHAINS,
        functional_bits_t'(SAFE_INPUTS),
        functional_bits_t'(SAFE_OUTPUTS),
        pins_if
    );
    test.run(seeds, random_cycles);
    errors = test.errors;
    done   = 1'b1;
  end

endmodule
