// Soft repair testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

// Models update locals with blocking assignments inside clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_soft_repair #(
    parameter int NUM = 9
);
  import cpn_pkg::*;

  function automatic cpn_cfg_t make_cfg();
    cpn_cfg_t cfg = CPN_CFG_DEFAULT;
    cfg.build = BUILD_FLIGHT;
    cfg.num_macros = NUM;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = make_cfg();
  localparam int ENTRIES = 16;
  localparam int LEVELS = (NUM <= 8) ? 1 : (NUM <= 64) ? 2 : 3;
  localparam int WAIT_LIMIT = 8 ** LEVELS;
  localparam int WATCHDOG = 200000;

  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Case settings
  string case_name;
  int seed;
  int cycles;
  int rate;
  int hot_share;
  int threshold_setting;
  int clear_every;
  bit storm;
  bit contend;
  bit bad_spares;
  bit reset_mid;
  bit threshold_changes;
  int enable_at;

  // DUT, bus and wrapper slots
  logic [7:0] threshold;
  logic clear;
  logic enable;
  logic ecc_valid[NUM];
  logic [15:0] ecc_col[NUM];
  logic ecc_ready[NUM];
  logic ecc_lost[NUM];
  logic src_valid[RB_SOURCES];
  logic src_ready[RB_SOURCES];
  cpn_rb_req_t src_req[RB_SOURCES];
  logic rb_rsp_valid;
  cpn_rb_rsp_t rb_rsp;
  logic wrap_req_valid[NUM];
  cpn_rb_req_t wrap_req[NUM];
  logic wrap_rsp_valid[NUM];
  cpn_rb_rsp_t wrap_rsp[NUM];
  logic event_taken;
  logic event_dropped;
  logic [MACRO_W:0] lost_count;
  logic answer_ok;
  logic answer_already;
  logic answer_no_spare;
  logic [MACRO_W-1:0] answer_macro;
  logic [11:0] answer_col;

  cpn_soft_repair #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .threshold(threshold),
      .clear(clear),
      .enable(enable),
      .ecc_valid(ecc_valid),
      .ecc_col(ecc_col),
      .ecc_ready(ecc_ready),
      .ecc_lost(ecc_lost),
      .rb_valid(src_valid[RB_SRC_SOFT]),
      .rb_ready(src_ready[RB_SRC_SOFT]),
      .rb_req(src_req[RB_SRC_SOFT]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .event_taken(event_taken),
      .event_dropped(event_dropped),
      .lost_count(lost_count),
      .answer_ok(answer_ok),
      .answer_already(answer_already),
      .answer_no_spare(answer_no_spare),
      .answer_macro(answer_macro),
      .answer_col(answer_col)
  );

  cpn_repair_bus #(
      .CFG(CFG)
  ) u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .repair_ready(1'b1),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_req(src_req),
      .rsp_valid(rb_rsp_valid),
      .rsp(rb_rsp),
      .wrap_req_valid(wrap_req_valid),
      .wrap_req(wrap_req),
      .wrap_rsp_valid(wrap_rsp_valid),
      .wrap_rsp(wrap_rsp)
  );

  // Other sources read in every cycle while contending
  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (s != int'(RB_SRC_SOFT)) begin
        src_valid[s] = contend && s != int'(RB_SRC_LOADER);
        src_req[s] = '0;
        src_req[s].op = RB_READ;
        src_req[s].src = cpn_rb_src_e'(s);
      end
    end
  end

  // Wrapper spare columns: IO taken by each spare, enable and bad marks
  int spare_io[NUM][MAX_SPARE_COLS];
  bit spare_en[NUM][MAX_SPARE_COLS];
  bit spare_bad[NUM][MAX_SPARE_COLS];
  int answers_expected[4];
  int last_no_spare_macro;
  int last_no_spare_col;

  // Model every wrapper in one process, because a process per macro made most of
  // the generated C++ at 512 macros
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM; m++) begin
        wrap_rsp_valid[m] <= 1'b0;
        wrap_rsp[m] <= '0;
        for (int j = 0; j < MAX_SPARE_COLS; j++) spare_en[m][j] = 1'b0;
      end
    end else begin
      for (int m = 0; m < NUM; m++) begin
        cpn_rb_status_e status;
        cpn_rb_rsp_t response;
        status = RB_OK;
        if (wrap_req_valid[m] && wrap_req[m].op == RB_ADD_COLUMN) begin
          cpn_geom_t geom;
          int io;
          int free;
          geom = cpn_macro_geom(CFG, m);
          io = int'(wrap_req[m].io);
          free = -1;
          for (int j = int'(geom.spare_cols) - 1; j >= 0; j--) begin
            if (!spare_en[m][j] && !spare_bad[m][j]) free = j;
          end
          status = RB_OK;
          for (int j = 0; j < int'(geom.spare_cols); j++) begin
            if (spare_en[m][j] && spare_io[m][j] == io) status = RB_ALREADY;
          end
          if (status == RB_OK && (io >= int'(geom.width) || free < 0)) status = RB_NO_SPARE;
          if (status == RB_OK) begin
            spare_en[m][free] = 1'b1;
            spare_io[m][free] = io;
          end
        end
        wrap_rsp_valid[m] <= wrap_req_valid[m];
        response = '0;
        if (wrap_req_valid[m]) begin
          response.src = wrap_req[m].src;
          response.op = wrap_req[m].op;
          response.macro = wrap_req[m].macro;
          response.status = status;
        end
        wrap_rsp[m] <= response;
      end
    end
  end

  // Wrapper ECC slots: one held event, later arrivals lost while it waits
  logic arrive[NUM];
  logic [15:0] arrive_col[NUM];
  int accepted;
  int wait_cycles[NUM];
  int longest_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM; m++) begin
        ecc_valid[m] <= 1'b0;
        ecc_col[m] <= '0;
        ecc_lost[m] <= 1'b0;
        wait_cycles[m] <= 0;
      end
    end else begin
      for (int m = 0; m < NUM; m++) begin
        logic take;
        take = ecc_valid[m] && ecc_ready[m];
        if (arrive[m] && (!ecc_valid[m] || take)) begin
          ecc_valid[m] <= 1'b1;
          ecc_col[m] <= arrive_col[m];
        end else if (take) begin
          ecc_valid[m] <= 1'b0;
        end
        ecc_lost[m] <= arrive[m] && ecc_valid[m] && !take;
        if (ecc_valid[m] && !take) wait_cycles[m] <= wait_cycles[m] + 1;
        else wait_cycles[m] <= 0;
        if (wait_cycles[m] + 1 > longest_wait && ecc_valid[m]) longest_wait = wait_cycles[m] + 1;
      end
    end
  end

  // Reference table, fed in the order the table takes the events
  bit model_valid[ENTRIES];
  int model_macro[ENTRIES];
  int model_col[ENTRIES];
  int model_count[ENTRIES];
  int expected_macro[$];
  int expected_io[$];
  int expected_col[$];
  int model_dropped;
  int errors;
  int cycle;
  int taken_count;
  int lost_total;
  int dropped_count;
  int requests_seen;
  int answers_seen[4];
  int sent_col[$];

  function automatic int column_io(int macro, int col);
    return col / int'(cpn_macro_geom(CFG, macro).col_mux);
  endfunction

  task automatic model_event(int macro, int col, int limit);
    int hit;
    int free;
    hit  = -1;
    free = -1;
    if (limit == 0) return;
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_valid[i] && model_macro[i] == macro && model_col[i] == col) hit = i;
    end
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!model_valid[i]) free = i;
    end
    if (hit >= 0) begin
      model_count[hit]++;
      if (model_count[hit] >= limit) begin
        model_valid[hit] = 1'b0;
        expected_macro.push_back(macro);
        expected_col.push_back(col);
        expected_io.push_back(column_io(macro, col));
      end
    end else if (free >= 0) begin
      if (limit <= 1) begin
        expected_macro.push_back(macro);
        expected_col.push_back(col);
        expected_io.push_back(column_io(macro, col));
      end else begin
        model_valid[free] = 1'b1;
        model_macro[free] = macro;
        model_col[free] = col;
        model_count[free] = 1;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        model_count[i]--;
        if (model_count[i] == 0) model_valid[i] = 1'b0;
      end
      model_dropped++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int i = 0; i < ENTRIES; i++) model_valid[i] = 1'b0;
      expected_macro.delete();
      expected_io.delete();
      expected_col.delete();
      sent_col.delete();
    end else begin
      cycle <= cycle + 1;

      // Follow the table input and the clear of the same cycle
      if (u_dut.table_take) begin
        model_event(int'(u_dut.incoming.macro), int'(u_dut.incoming.col),
                    enable ? int'(threshold) : 0);
      end
      if (clear) begin
        for (int i = 0; i < ENTRIES; i++) model_valid[i] = 1'b0;
      end

      // Every granted ADD_COLUMN is the next one the model queued
      if (src_valid[RB_SRC_SOFT] && src_ready[RB_SRC_SOFT]) begin
        cpn_rb_req_t request;
        request = src_req[RB_SRC_SOFT];
        requests_seen++;
        if (expected_macro.size() == 0) begin
          $display("ERROR %s: ADD_COLUMN macro %0d IO %0d not expected", case_name, request.macro,
                   request.io);
          errors++;
        end else begin
          int macro;
          int io;
          int col;
          macro = expected_macro.pop_front();
          io = expected_io.pop_front();
          col = expected_col.pop_front();
          sent_col.push_back(col);
          if (request.op != RB_ADD_COLUMN || int'(request.macro) != macro ||
              int'(request.io) != io) begin
            $display("ERROR %s: ADD_COLUMN macro %0d IO %0d, expected macro %0d IO %0d",
                     case_name, request.macro, request.io, macro, io);
            errors++;
          end
        end
      end

      // Answers reported, then the answer the wrapper model gives now
      if (answer_ok) answers_seen[RB_OK]++;
      if (answer_already) answers_seen[RB_ALREADY]++;
      if (answer_no_spare) begin
        answers_seen[RB_NO_SPARE]++;
        if (int'(answer_macro) != last_no_spare_macro || int'(answer_col) != last_no_spare_col)
        begin
          $display("ERROR %s: no spare reported for macro %0d column %0d, expected %0d %0d",
                   case_name, answer_macro, answer_col, last_no_spare_macro, last_no_spare_col);
          errors++;
        end
      end

      if (rb_rsp_valid && rb_rsp.src == RB_SRC_SOFT) begin
        int col;
        col = sent_col.pop_front();
        answers_expected[int'(rb_rsp.status)]++;
        if (rb_rsp.status == RB_NO_SPARE) begin
          last_no_spare_macro = int'(rb_rsp.macro);
          last_no_spare_col = col;
        end
      end
      if (event_taken) taken_count++;
      if (event_dropped) dropped_count++;
      lost_total += int'(lost_count);
    end
  end

  // Hold the table off until the clean image is applied
  assign enable = cycle >= enable_at;

  // Event sources: a few hot columns and scattered noise
  bit traffic_on;
  int hot_macro[4];
  int hot_col[4];

  function automatic int random_col(int macro);
    cpn_geom_t geom;
    geom = cpn_macro_geom(CFG, macro);
    return $urandom_range(0, int'((geom.width + geom.spare_cols) * geom.col_mux) - 1);
  endfunction

  always @(negedge clk) begin
    for (int m = 0; m < NUM; m++) begin
      arrive[m] = 1'b0;
      arrive_col[m] = '0;
    end
    if (rst_n && traffic_on) begin
      if (storm) begin
        for (int m = 0; m < NUM; m++) begin
          arrive[m] = 1'b1;
          arrive_col[m] = 16'(random_col(m));
        end
      end else if ($urandom_range(0, 99) < rate) begin
        int pick;
        int macro;
        int col;
        pick = $urandom_range(0, 99);
        if (pick < hot_share) begin
          macro = hot_macro[pick % 4];
          col = hot_col[pick % 4];
        end else begin
          macro = $urandom_range(0, NUM - 1);
          col = random_col(macro);
        end
        arrive[macro] = 1'b1;
        arrive_col[macro] = 16'(col);
      end
    end
    for (int m = 0; m < NUM; m++) if (arrive[m] && rst_n) accepted++;
  end

  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic clear_counts();
    accepted = 0;
    taken_count = 0;
    lost_total = 0;
    dropped_count = 0;
    model_dropped = 0;
    requests_seen = 0;
    longest_wait = 0;
    for (int k = 0; k < 4; k++) begin
      answers_expected[k] = 0;
      answers_seen[k] = 0;
    end
  endtask

  // Wait until nothing is in flight
  task automatic settle();
    int quiet;
    traffic_on = 1'b0;
    quiet = 0;
    while (quiet < WAIT_LIMIT + 64) begin
      @(negedge clk);
      quiet++;
      if (src_valid[RB_SRC_SOFT] || event_taken) quiet = 0;
    end
  endtask

  task automatic check_counts(string when);
    if (taken_count + lost_total != accepted) begin
      $display("ERROR %s: %0d events accepted, %0d taken and %0d lost %s", case_name, accepted,
               taken_count, lost_total, when);
      errors++;
    end
    if (dropped_count != model_dropped) begin
      $display("ERROR %s: %0d events dropped, model %0d", case_name, dropped_count,
               model_dropped);
      errors++;
    end
    if (expected_macro.size() != 0) begin
      $display("ERROR %s: %0d ADD_COLUMNs never sent", case_name, expected_macro.size());
      errors++;
    end
    for (int k = 0; k < 3; k++) begin
      if (answers_seen[k] != answers_expected[k]) begin
        $display("ERROR %s: %0d answers of status %0d reported, %0d given", case_name,
                 answers_seen[k], k, answers_expected[k]);
        errors++;
      end
    end
  endtask

  initial begin
    int clear_at;
    if (!$value$plusargs("name=%s", case_name)) case_name = "soft_repair";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("rate=%d", rate)) rate = 30;
    if (!$value$plusargs("hot=%d", hot_share)) hot_share = 60;
    if (!$value$plusargs("threshold=%d", threshold_setting)) threshold_setting = 8;
    if (!$value$plusargs("clear_every=%d", clear_every)) clear_every = 0;
    storm = $test$plusargs("storm");
    contend = $test$plusargs("contend");
    bad_spares = $test$plusargs("bad_spares");
    reset_mid = $test$plusargs("reset_mid");
    threshold_changes = $test$plusargs("threshold_changes");
    if (!$value$plusargs("enable_at=%d", enable_at)) enable_at = 0;
    void'($urandom(seed));
    errors = 0;
    traffic_on = 1'b0;
    clear = 1'b0;
    threshold = 8'(threshold_setting);
    clear_counts();
    last_no_spare_macro = -1;
    last_no_spare_col = -1;

    // Spares marked bad by an earlier analyzer result
    for (int m = 0; m < NUM; m++) begin
      for (int j = 0; j < MAX_SPARE_COLS; j++) spare_bad[m][j] = bad_spares && j == 0;
    end
    for (int h = 0; h < 4; h++) begin
      hot_macro[h] = $urandom_range(0, NUM - 1);
      hot_col[h] = random_col(hot_macro[h]);
    end

    $display("Case %s: %0d macros, %0d levels, threshold %0d, %0d cycles%s%s", case_name, NUM,
             LEVELS, threshold_setting, cycles, storm ? ", storm" : "",
             contend ? ", contended bus" : "");

    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    traffic_on = 1'b1;
    clear_at = clear_every;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      clear = clear_every != 0 && c == clear_at;
      if (clear) clear_at += clear_every + $urandom_range(0, clear_every);
      if (threshold_changes && c % 3000 == 2999) threshold = 8'($urandom_range(0, 12));
      if (reset_mid && c == cycles / 2) begin
        settle();
        check_counts("before the reset");
        clear = 1'b0;
        apply_reset(3);
        $display("  %s: reset at cycle %0d", case_name, cycle);
        clear_counts();
        traffic_on = 1'b1;
      end
      if (c % 5000 == 4999) begin
        $display("  %s: cycle %0d, %0d events taken, %0d lost, %0d ADD_COLUMNs", case_name, c + 1,
                 taken_count, lost_total, requests_seen);
      end
    end
    @(negedge clk);
    clear = 1'b0;
    settle();
    check_counts("at the end");

    $display("  %s: %0d events accepted, %0d taken, %0d lost, %0d dropped by a full table",
             case_name, accepted, taken_count, lost_total, dropped_count);
    $display("  %s: %0d ADD_COLUMNs, answers ok %0d, already %0d, no spare %0d", case_name,
             requests_seen, answers_seen[RB_OK], answers_seen[RB_ALREADY],
             answers_seen[RB_NO_SPARE]);
    $display("  %s: longest wait of a held event %0d cycles (limit %0d)", case_name,
             longest_wait, WAIT_LIMIT);
    if (longest_wait > WAIT_LIMIT && !contend) begin
      $display("ERROR %s: a held event waited %0d cycles", case_name, longest_wait);
      errors++;
    end

    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s (%0d errors)", case_name, errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 3.125ns);
    $display("FAIL %s (watchdog)", case_name);
    $finish;
  end

endmodule
