// Redundancy analyzer unit testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

module tb_bira;
  import cpn_pkg::*;

  // Second configuration with other spare counts
  localparam cpn_geom_t GEOM_A0 = '{
      depth: 512,
      width: 16,
      col_mux: 16,
      spare_cols: 3,
      spare_rows: 1,
      mirror: 1'b1
  };
  localparam cpn_geom_t GEOM_A1 = '{
      depth: 2048,
      width: 32,
      col_mux: 8,
      spare_cols: 1,
      spare_rows: 2,
      mirror: 1'b0
  };
  localparam cpn_geom_t GEOM_A2 = '{
      depth: 128,
      width: 100,
      col_mux: 4,
      spare_cols: 2,
      spare_rows: 2,
      mirror: 1'b1
  };
  localparam cpn_geom_t GEOM_A3 = '{
      depth: 4096,
      width: 64,
      col_mux: 16,
      spare_cols: 4,
      spare_rows: 1,
      mirror: 1'b0
  };
  localparam cpn_cfg_t CFG_ALT = '{
      build: BUILD_GROUND,
      num_nodes: 1,
      bus_width: 32,
      channels: 1,
      log_depth: 1,
      num_macros: 4,
      geom: '{GEOM_A3, GEOM_A2, GEOM_A1, GEOM_A0},
      macro_type: {{(MAX_MACROS - 4) {2'd0}}, 2'd3, 2'd2, 2'd1, 2'd0},
      idcode: 32'h1CA5_E001
  };

  localparam int CONFIGS = 2;
  localparam int CYCLE_LIMIT = 20_000_000;

  import "DPI-C" function void bira_tb_geom(
    input int slot,
    input int depth,
    input int width,
    input int col_mux,
    input int spare_cols,
    input int spare_rows,
    input int mirror
  );
  import "DPI-C" function int bira_tb_map(
    input int slot,
    input int seed,
    input int source
  );
  import "DPI-C" function int bira_tb_directed(
    input int slot,
    input int which
  );
  import "DPI-C" function void bira_tb_report(
    input int index,
    output int row,
    output int colsel,
    output bit [MAX_RAW_WIDTH-1:0] io_fail
  );
  import "DPI-C" function int bira_tb_check(
    input int failed,
    input int repairable,
    input int overflow,
    input longint word
  );
  import "DPI-C" function void bira_tb_progress(input int done);
  import "DPI-C" function int bira_tb_summary();

  logic                           clk;
  logic                           rst_n;
  logic                           start             [CONFIGS];
  logic             [MACRO_W-1:0] start_macro;
  logic                           start_apply;
  cpn_bist_fail_t                 fail              [CONFIGS];
  logic                           finish            [CONFIGS];
  logic                           busy              [CONFIGS];
  logic                           result_valid      [CONFIGS];
  logic                           result_ready      [CONFIGS];
  cpn_bira_result_t               result            [CONFIGS];
  logic                           rb_valid          [CONFIGS];
  logic                           rb_ready          [CONFIGS];
  cpn_rb_req_t                    rb_req            [CONFIGS];
  logic                           unrepairable      [CONFIGS];

  longint unsigned                cycle;
  int                             unrepairable_seen;

  cpn_bira #(
      .CFG(CPN_CFG_DEFAULT)
  ) u_bira_default (
      .clk(clk),
      .rst_n(rst_n),
      .start(start[0]),
      .start_macro(start_macro),
      .start_apply(start_apply),
      .fail(fail[0]),
      .finish(finish[0]),
      .busy(busy[0]),
      .result_valid(result_valid[0]),
      .result_ready(result_ready[0]),
      .result(result[0]),
      .rb_valid(rb_valid[0]),
      .rb_ready(rb_ready[0]),
      .rb_req(rb_req[0]),
      .unrepairable(unrepairable[0])
  );

  cpn_bira #(
      .CFG(CFG_ALT)
  ) u_bira_alt (
      .clk(clk),
      .rst_n(rst_n),
      .start(start[1]),
      .start_macro(start_macro),
      .start_apply(start_apply),
      .fail(fail[1]),
      .finish(finish[1]),
      .busy(busy[1]),
      .result_valid(result_valid[1]),
      .result_ready(result_ready[1]),
      .result(result[1]),
      .rb_valid(rb_valid[1]),
      .rb_ready(rb_ready[1]),
      .rb_req(rb_req[1]),
      .unrepairable(unrepairable[1])
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL bira_watchdog (no progress after %0d cycles)", cycle);
      $finish;
    end
    for (int c = 0; c < CONFIGS; c++) begin
      if (unrepairable[c]) unrepairable_seen <= unrepairable_seen + 1;
    end
  end

  int directed_errors = 0;

  function automatic void check_case(input string name, input logic ok);
    $display("%s %s", ok ? "PASS" : "FAIL", name);
    if (!ok) directed_errors++;
  endfunction

  task automatic idle_inputs();
    for (int c = 0; c < CONFIGS; c++) begin
      start[c] <= 1'b0;
      fail[c] <= '0;
      finish[c] <= 1'b0;
      result_ready[c] <= 1'b0;
      rb_ready[c] <= 1'b0;
    end
  endtask

  // Run one map through the analyzer and check its answer
  task automatic run_map(input int index, input int seed, output int status);
    int slot;
    int reports;
    slot = index % (CONFIGS * MAX_GEOM_TYPES);
    reports = bira_tb_map(slot, seed + index, (index / 8) % 2);
    run_reports(index, slot, reports, status);
  endtask

  // Feed the current map to the analyzer of its slot and check the answer
  task automatic run_reports(input int index, input int slot, input int reports, output int status);
    int config_index;
    int row;
    int colsel;
    bit [MAX_RAW_WIDTH-1:0] io_fail;
    int wait_cycles;
    int write_seen;
    int gap;
    int unrepairable_before;

    config_index = slot / MAX_GEOM_TYPES;
    unrepairable_before = unrepairable_seen;

    // Start
    @(posedge clk);
    start[config_index] <= 1'b1;
    start_macro <= MACRO_W'(slot % MAX_GEOM_TYPES);
    start_apply <= 1'((index / 3) % 2);
    @(posedge clk);
    start[config_index] <= 1'b0;

    // Feed the reports, mostly back to back
    for (int i = 0; i < reports; i++) begin
      bira_tb_report(i, row, colsel, io_fail);
      fail[config_index].valid <= 1'b1;
      fail[config_index].row <= (ROW_ADDR_W + 1)'(row);
      fail[config_index].colsel <= 4'(colsel);
      fail[config_index].io_fail <= io_fail;
      @(posedge clk);
      fail[config_index] <= '0;
      gap = $urandom_range(0, 7) == 0 ? $urandom_range(1, 3) : 0;
      repeat (gap) @(posedge clk);
    end
    finish[config_index] <= 1'b1;
    @(posedge clk);
    finish[config_index] <= 1'b0;

    // Grant a repair write after a random delay and wait for the result
    write_seen  = 0;
    wait_cycles = 0;
    while (!result_valid[config_index]) begin
      rb_ready[config_index] <= rb_valid[config_index] && ($urandom_range(0, 3) == 0);
      if (rb_valid[config_index] && rb_ready[config_index]) begin
        write_seen = 1;
        if (rb_req[config_index].op != RB_WRITE || rb_req[config_index].src != RB_SRC_BIRA ||
            rb_req[config_index].macro != MACRO_W'(slot % MAX_GEOM_TYPES)) begin
          $display("  map %0d: repair write with a wrong header", index);
          write_seen = 2;
        end
      end
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) begin
        $display("FAIL bira_result_timeout (map %0d)", index);
        $finish;
      end
    end
    rb_ready[config_index] <= 1'b0;

    status = bira_tb_check(
        int'(result[config_index].failed),
        int'(result[config_index].repairable),
        int'(result[config_index].overflow),
        longint'(result[config_index].word)
    );

    // Repair write and unrepairable pulse follow the outcome
    if (write_seen == 2 ||
        (write_seen == 1) != (start_apply && result[config_index].failed &&
                              result[config_index].repairable) ||
        result[config_index].applied != (write_seen == 1)) begin
      $display("  map %0d: apply %0d failed %0d repairable %0d write %0d applied %0d", index,
               start_apply, result[config_index].failed, result[config_index].repairable,
               write_seen, result[config_index].applied);
      status = 1;
    end
    result_ready[config_index] <= 1'b1;
    @(posedge clk);
    result_ready[config_index] <= 1'b0;
    @(posedge clk);
    if ((unrepairable_seen != unrepairable_before) != !result[config_index].repairable) begin
      $display(
          "  map %0d: unrepairable pulse does not match the result (%0d to %0d, repairable %0d)",
          index, unrepairable_before, unrepairable_seen, result[config_index].repairable);
      status = 1;
    end

  endtask

  initial begin
    int maps;
    int seed;
    int status;
    int errors;
    int reports;
    cpn_cfg_t configs[CONFIGS];

    if (!$value$plusargs("maps=%d", maps)) maps = 10000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    configs[0] = CPN_CFG_DEFAULT;
    configs[1] = CFG_ALT;
    for (int c = 0; c < CONFIGS; c++) begin
      for (int t = 0; t < MAX_GEOM_TYPES; t++) begin
        bira_tb_geom(c * MAX_GEOM_TYPES + t, int'(configs[c].geom[t].depth),
                     int'(configs[c].geom[t].width), int'(configs[c].geom[t].col_mux),
                     int'(configs[c].geom[t].spare_cols), int'(configs[c].geom[t].spare_rows),
                     int'(configs[c].geom[t].mirror));
      end
    end
    $display("bira: %0d seeded fault maps, seed %0d", maps, seed);

    cycle = 0;
    unrepairable_seen = 0;
    start_macro = '0;
    start_apply = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed cases
    run_reports(0, 0, bira_tb_directed(3, 0), status);
    check_case("bira_no_fail",
               status == 0 && !result[0].failed && result[0].repairable && result[0].word == '0);
    run_reports(0, 2, bira_tb_directed(2, 1), status);
    check_case("bira_lines_through_spares", status == 0 && result[0].repairable);
    run_reports(0, 6, bira_tb_directed(6, 1), status);
    check_case("bira_lines_through_spares_alt", status == 0 && result[1].repairable);
    run_reports(0, 1, bira_tb_directed(1, 2), status);
    check_case("bira_table_overflow", status == 0 && result[0].overflow && !result[0].repairable);

    // Reset in the middle of a capture, then a clean map
    reports = bira_tb_directed(2, 1);
    start[0] <= 1'b1;
    start_macro <= MACRO_W'(2);
    @(posedge clk);
    start[0] <= 1'b0;
    fail[0].valid <= 1'b1;
    fail[0].row <= (ROW_ADDR_W + 1)'(5);
    fail[0].io_fail <= '1;
    repeat (3) @(posedge clk);
    rst_n   <= 1'b0;
    fail[0] <= '0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_case("bira_reset_mid_capture", !busy[0] && !result_valid[0] && !rb_valid[0]);
    run_reports(0, 2, bira_tb_directed(2, 1), status);
    check_case("bira_after_reset", status == 0 && result[0].repairable);

    errors = 0;
    for (int index = 0; index < maps; index++) begin
      run_map(index, seed * 100_000, status);
      if (status != 0) errors++;
      if ((index + 1) % 1000 == 0) bira_tb_progress(index + 1);
    end
    $display("%s bira_maps (%0d maps, %0d with a wrong answer)", errors == 0 ? "PASS" : "FAIL",
             maps, errors);
    if (bira_tb_summary() != 0 || errors != 0 || directed_errors != 0) begin
      $display("bira: FAILED");
      $fatal(1);
    end
    $display("bira: all checks passed in %0d cycles", cycle);
    $finish;
  end

endmodule
