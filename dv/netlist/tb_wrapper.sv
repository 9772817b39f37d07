// Core wrapper netlist test

`timescale 1ps / 1ps

module tb_wrapper;
  import cpn_pkg::*;

  localparam cpn_wrapper_cfg_t CFG = cpn_layout_pkg::layout_cfg_wrapper();
  localparam int unsigned INPUTS = CFG.inputs;
  localparam int unsigned OUTPUTS = CFG.outputs;
  localparam int unsigned CHAINS = CFG.chains;
  localparam int unsigned WBR_CHAINS = CFG.wbr_chains;
  localparam int unsigned WIDTH = CHAINS + WBR_CHAINS;
  localparam int unsigned CELLS = INPUTS + OUTPUTS;
  localparam int unsigned CHAIN_CELLS = CELLS / WBR_CHAINS;
  localparam logic [INPUTS-1:0] SAFE_INPUTS = cpn_layout_pkg::WRAPPER_SAFE_INPUTS;
  localparam logic [OUTPUTS-1:0] SAFE_OUTPUTS = cpn_layout_pkg::WRAPPER_SAFE_OUTPUTS;
  localparam time PERIOD = 3125;

  logic                  clk;
  logic                  wrstn;
  logic                  wsi;
  logic                  wso;
  logic                  select_wir;
  logic                  shift_wr;
  logic                  capture_wr;
  logic                  update_wr;
  logic [     WIDTH-1:0] wp_si;
  logic [     WIDTH-1:0] wp_so;
  logic                  wp_shift;
  logic                  wp_capture;
  logic [     WIDTH-1:0] wp_ce;
  logic [    CHAINS-1:0] core_si;
  logic [    CHAINS-1:0] core_so;
  logic                  core_shift;
  logic                  core_capture;
  logic [    CHAINS-1:0] core_ce;
  logic [    INPUTS-1:0] func_in;
  logic [    INPUTS-1:0] core_in;
  logic [   OUTPUTS-1:0] core_out;
  logic [   OUTPUTS-1:0] func_out;

  int unsigned errors;
  int unsigned checks;
  logic [WIR_W-1:0] loaded;

`ifdef GATES
  cpn_wrapper dut (
`else
  cpn_wrapper #(
      .CFG(CFG),
      .SAFE_INPUTS(SAFE_INPUTS),
      .SAFE_OUTPUTS(SAFE_OUTPUTS)
  ) dut (
`endif
      .clk(clk),
      .wrstn(wrstn),
      .wsi(wsi),
      .wso(wso),
      .select_wir(select_wir),
      .shift_wr(shift_wr),
      .capture_wr(capture_wr),
      .update_wr(update_wr),
      .wp_si(wp_si),
      .wp_so(wp_so),
      .wp_shift(wp_shift),
      .wp_capture(wp_capture),
      .wp_ce(wp_ce),
      .core_si(core_si),
      .core_so(core_so),
      .core_shift(core_shift),
      .core_capture(core_capture),
      .core_ce(core_ce),
      .func_in(func_in),
      .core_in(core_in),
      .core_out(core_out),
      .func_out(func_out)
  );

  // Check the control outputs once the reset has been released
  cpn_known_check #(
      .NAME("cpn_wrapper controls"),
      .WIDTH(2 + 2 * CHAINS + WIDTH + INPUTS + OUTPUTS)
  ) u_known (
      .clk(clk),
      .rst_n(wrstn),
      .signals({core_shift, core_capture, core_ce, core_si, wp_so, core_in, func_out})
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Compare one output with its value from the specification
  task automatic expect_bits(input string what, input logic [1023:0] seen, input logic [1023:0] want);
    checks++;
    if (seen !== want) begin
      errors++;
      if (errors <= 20) $error("%s: saw %0h, expected %0h at %0t", what, seen, want, $time);
    end
  endtask

  // Wait for the next edge, then give the inputs a quarter cycle before
  // the outputs are read
  task automatic next_cycle();
    @(posedge clk);
    #(PERIOD / 4);
  endtask

  task automatic wsp_idle();
    select_wir = 1'b0;
    shift_wr = 1'b0;
    capture_wr = 1'b0;
    update_wr = 1'b0;
    wsi = 1'b0;
  endtask

  // Drive new random functional values and WPP strobes
  task automatic random_pins(input logic shift, input logic capture);
    for (int i = 0; i < INPUTS; i += 32) func_in[i+:32] = $urandom;
    for (int o = 0; o < OUTPUTS; o += 32) core_out[o+:32] = $urandom;
    wp_si = WIDTH'($urandom);
    core_so = CHAINS'($urandom);
    wp_ce = WIDTH'($urandom);
    wp_shift = shift;
    wp_capture = capture;
  endtask

  // Check the WPP pass-through of the internal chains and the core's strobes
  task automatic check_wpp(input string what, input logic strobes);
    #1;
    expect_bits({what, " core_si"}, core_si, wp_si[CHAINS-1:0]);
    expect_bits({what, " wp_so"}, wp_so[CHAINS-1:0], core_so);
    expect_bits({what, " core_shift"}, core_shift, strobes ? wp_shift : 1'b0);
    expect_bits({what, " core_capture"}, core_capture, strobes ? wp_capture : 1'b0);
    expect_bits({what, " core_ce"}, core_ce, strobes ? wp_ce[CHAINS-1:0] : '0);
  endtask

  // Check both functional paths
  task automatic check_func(input string what, input logic [INPUTS-1:0] want_in,
                            input logic [OUTPUTS-1:0] want_out);
    #1;
    expect_bits({what, " core_in"}, core_in, want_in);
    expect_bits({what, " func_out"}, func_out, want_out);
  endtask

  // Load an opcode into the WIR and check the opcode read back
  task automatic load_wir(input logic [WIR_W-1:0] opcode);
    $display("tb_wrapper: loading opcode %h at %0t", opcode, $time);
    select_wir = 1'b1;
    capture_wr = 1'b1;
    next_cycle();
    capture_wr = 1'b0;
    for (int bit_index = 0; bit_index < WIR_W; bit_index++) begin
      shift_wr = 1'b1;
      wsi = opcode[bit_index];
      #1;
      expect_bits($sformatf("WIR readback bit %0d", bit_index), wso, loaded[bit_index]);
      next_cycle();
    end
    shift_wr = 1'b0;
    update_wr = 1'b1;
    next_cycle();
    wsp_idle();
    loaded = opcode;
  endtask

  // Shift the whole WBR serially, checking every bit that leaves on wso
  // where its value is known
  task automatic shift_serial(input logic [CELLS-1:0] shift_in, input logic [CELLS-1:0] want_out,
                               input logic check);
    select_wir = 1'b0;
    for (int j = 0; j < CELLS; j++) begin
      shift_wr = 1'b1;
      wsi = shift_in[j];
      #1;
      if (check) expect_bits($sformatf("WBR serial shift %0d", j), wso, want_out[j]);
      next_cycle();
    end
    wsp_idle();
  endtask

  // Shift every WBR chain on the WPP, checking every bit that leaves
  task automatic shift_parallel(input logic [CELLS-1:0] shift_in, input logic [CELLS-1:0] want_out);
    for (int j = 0; j < CHAIN_CELLS; j++) begin
      random_pins(1'b1, 1'b0);
      for (int c = 0; c < WBR_CHAINS; c++) begin
        wp_ce[CHAINS+c] = 1'b1;
        wp_si[CHAINS+c] = shift_in[c*CHAIN_CELLS+j];
      end
      #1;
      for (int c = 0; c < WBR_CHAINS; c++)
        expect_bits($sformatf("WBR chain %0d shift %0d", c, j), wp_so[CHAINS+c], want_out[c*CHAIN_CELLS+j]);
      next_cycle();
    end
    wp_shift = 1'b0;
  endtask

  // Pulse capture_wr or update_wr, with the WPP shift off as in a host's
  // capture window
  task automatic wsp_strobe(input logic capture, input logic update);
    wp_shift = 1'b0;
    select_wir = 1'b0;
    capture_wr = capture;
    update_wr = update;
    next_cycle();
    wsp_idle();
  endtask

  function automatic logic [CELLS-1:0] random_cells();
    logic [CELLS-1:0] value;
    for (int i = 0; i < CELLS; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  logic [CELLS-1:0] preload;
  logic [CELLS-1:0] pattern;
  logic [CELLS-1:0] captured;

  initial begin
    errors = 0;
    checks = 0;
    if (CELLS % WBR_CHAINS != 0) $fatal(1, "tb_wrapper: the WBR chains must be of equal length");

    // Hold the wrapper in reset from unknown state
    $display("tb_wrapper: reset");
    wrstn = 1'b0;
    wsp_idle();
    random_pins(1'b0, 1'b0);
    repeat (4) next_cycle();
    wrstn = 1'b1;
    loaded = WS_BYPASS;
    next_cycle();

    // Functional paths and WPP under WS_BYPASS
    $display("tb_wrapper: WS_BYPASS paths");
    for (int n = 0; n < 8; n++) begin
      random_pins(1'($urandom), 1'($urandom));
      check_func("WS_BYPASS", func_in, core_out);
      check_wpp("WS_BYPASS", 1'b1);
      expect_bits("WS_BYPASS WBR channels", wp_so[WIDTH-1:CHAINS], '0);
      next_cycle();
    end

    // WBY captures zero, then passes wsi one cycle later
    $display("tb_wrapper: WBY");
    wsp_strobe(1'b1, 1'b0);
    #1 expect_bits("WBY after capture", wso, 1'b0);
    for (int n = 0; n < 8; n++) begin
      logic bit_in;
      bit_in = 1'($urandom);
      shift_wr = 1'b1;
      wsi = bit_in;
      next_cycle();
      wsp_idle();
      #1 expect_bits("WBY shift", wso, bit_in);
    end

    // Safe values on both sides
    load_wir(WS_SAFE);
    for (int n = 0; n < 4; n++) begin
      random_pins(1'($urandom), 1'($urandom));
      check_func("WS_SAFE", SAFE_INPUTS, SAFE_OUTPUTS);
      check_wpp("WS_SAFE", 1'b1);
      next_cycle();
    end

    // Preload the WBR serially while the core runs functionally
    load_wir(WS_PRELOAD);
    $display("tb_wrapper: WS_PRELOAD shift of %0d cells", CELLS);
    preload = random_cells();
    random_pins(1'b1, 1'b1);
    check_func("WS_PRELOAD", func_in, core_out);
    check_wpp("WS_PRELOAD", 1'b0);
    shift_serial(preload, '0, 1'b0);
    wsp_strobe(1'b0, 1'b1);

    // Clamp both sides from the update stage
    load_wir(WS_CLAMP);
    for (int n = 0; n < 4; n++) begin
      random_pins(1'($urandom), 1'($urandom));
      check_func("WS_CLAMP", preload[INPUTS-1:0], preload[CELLS-1:INPUTS]);
      check_wpp("WS_CLAMP", 1'b1);
      next_cycle();
    end

    // Capture the interconnect serially and shift a new pattern in
    load_wir(WS_EXTEST);
    $display("tb_wrapper: WS_EXTEST capture and shift");
    random_pins(1'b1, 1'b1);
    check_func("WS_EXTEST", SAFE_INPUTS, preload[CELLS-1:INPUTS]);
    check_wpp("WS_EXTEST", 1'b0);
    captured = {core_out, func_in};
    wsp_strobe(1'b1, 1'b0);
    pattern = random_cells();
    shift_serial(pattern, captured, 1'b1);
    random_pins(1'b1, 1'b1);
    check_func("WS_EXTEST before update", SAFE_INPUTS, preload[CELLS-1:INPUTS]);
    wsp_strobe(1'b0, 1'b1);
    check_func("WS_EXTEST after update", SAFE_INPUTS, pattern[CELLS-1:INPUTS]);

    // Shift the WBR chains on the WPP, update and capture the core's response
    load_wir(WP_INTEST);
    $display("tb_wrapper: WP_INTEST shift, update and capture");
    preload = random_cells();
    shift_parallel(preload, pattern);
    random_pins(1'b0, 1'b0);
    check_func("WP_INTEST before update", pattern[INPUTS-1:0], SAFE_OUTPUTS);
    wsp_strobe(1'b0, 1'b1);
    random_pins(1'($urandom), 1'($urandom));
    check_func("WP_INTEST after update", preload[INPUTS-1:0], SAFE_OUTPUTS);
    check_wpp("WP_INTEST", 1'b1);
    captured = {core_out, preload[INPUTS-1:0]};
    wsp_strobe(1'b1, 1'b0);
    shift_parallel(random_cells(), captured);

    // An unlisted opcode is kept and read back, and decodes as WS_BYPASS
    load_wir(4'hF);
    for (int n = 0; n < 4; n++) begin
      random_pins(1'($urandom), 1'($urandom));
      check_func("unlisted opcode", func_in, core_out);
      check_wpp("unlisted opcode", 1'b1);
      expect_bits("unlisted opcode WBR channels", wp_so[WIDTH-1:CHAINS], '0);
      next_cycle();
    end
    load_wir(WP_EXTEST);
    random_pins(1'b1, 1'b1);
    check_func("WP_EXTEST", SAFE_INPUTS, preload[CELLS-1:INPUTS]);
    check_wpp("WP_EXTEST", 1'b0);

    // A reset returns the WIR to WS_BYPASS and every update stage to its
    // safe value
    $display("tb_wrapper: reset under WP_EXTEST");
    #(PERIOD / 4) wrstn = 1'b0;
    #(PERIOD / 8);
    check_func("in reset", func_in, core_out);
    next_cycle();
    wrstn = 1'b1;
    next_cycle();
    loaded = WS_BYPASS;
    random_pins(1'b1, 1'b0);
    check_func("after reset", func_in, core_out);
    check_wpp("after reset", 1'b1);
    load_wir(WS_CLAMP);
    random_pins(1'b0, 1'b1);
    check_func("WS_CLAMP after reset", SAFE_INPUTS, SAFE_OUTPUTS);
    check_wpp("WS_CLAMP after reset", 1'b1);
    load_wir(WS_BYPASS);
    next_cycle();

    if (errors == 0 && checks > 0) $display("PASS tb_wrapper: %0d checks", checks);
    else $error("FAIL tb_wrapper: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
