// Repair loader testbench

`timescale 1ns / 1ps

// Models update locals with blocking assignments inside clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_loader #(
    parameter int NUM = 8
);
  import cpn_pkg::*;

  function automatic cpn_cfg_t make_cfg();
    cpn_cfg_t cfg = CPN_CFG_DEFAULT;
    cfg.num_macros = NUM;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = make_cfg();
  localparam int OTP_WORDS = 2048;
  localparam int OTP_RATE = 4;
  localparam int BOOT_LIMIT = 6000;
  localparam int WATCHDOG = 20000;
  localparam logic [63:0] PROBE_WORD = 64'h0000_0000_0001_2345;

  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Case settings
  string case_name;
  string image_name;
  string image_dir;
  bit expect_clean;
  bit measure;
  int latency;
  bit random_timing;
  int reset_read_at;
  bit reset_apply;
  int seed;

  // DUT and bus signals
  logic otp_req_valid;
  logic otp_req_ready;
  logic [10:0] otp_req_addr;
  logic otp_rsp_valid;
  logic [31:0] otp_rsp_data;
  logic src_valid[RB_SOURCES];
  logic src_ready[RB_SOURCES];
  cpn_rb_req_t src_req[RB_SOURCES];
  logic rb_rsp_valid;
  cpn_rb_rsp_t rb_rsp;
  logic repair_ready;
  logic [1:0] boot_status;
  logic uncorrectable;
  logic scrub_mismatch;
  logic wrap_req_valid[NUM];
  cpn_rb_req_t wrap_req[NUM];
  logic wrap_rsp_valid[NUM];
  cpn_rb_rsp_t wrap_rsp[NUM];

  cpn_repair_loader #(
      .CFG(CFG)
  ) u_loader (
      .clk(clk),
      .rst_n(rst_n),
      .otp_req_valid(otp_req_valid),
      .otp_req_ready(otp_req_ready),
      .otp_req_addr(otp_req_addr),
      .otp_rsp_valid(otp_rsp_valid),
      .otp_rsp_data(otp_rsp_data),
      .rb_valid(src_valid[RB_SRC_LOADER]),
      .rb_ready(src_ready[RB_SRC_LOADER]),
      .rb_req(src_req[RB_SRC_LOADER]),
      .rb_rsp_valid(rb_rsp_valid),
      .rb_rsp(rb_rsp),
      .repair_ready(repair_ready),
      .boot_status(boot_status),
      .uncorrectable(uncorrectable),
      .scrub_mismatch(scrub_mismatch)
  );

  cpn_repair_bus #(
      .CFG(CFG)
  ) u_bus (
      .clk(clk),
      .rst_n(rst_n),
      .repair_ready(repair_ready),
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

  // Wrappers that keep their word and answer one cycle later
  cpn_repair_word_t stored[NUM];

  for (genvar m = 0; m < NUM; m++) begin : g_wrap
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored[m] <= '0;
        wrap_rsp_valid[m] <= 1'b0;
        wrap_rsp[m] <= '0;
      end else begin
        wrap_rsp_valid[m] <= wrap_req_valid[m];
        wrap_rsp[m] <= '0;
        if (wrap_req_valid[m]) begin
          if (wrap_req[m].op inside {RB_LOAD, RB_WRITE}) stored[m] <= wrap_req[m].word;
          wrap_rsp[m].src <= wrap_req[m].src;
          wrap_rsp[m].op <= wrap_req[m].op;
          wrap_rsp[m].macro <= wrap_req[m].macro;
          wrap_rsp[m].status <= RB_OK;
          wrap_rsp[m].word <= wrap_req[m].op inside {RB_LOAD, RB_WRITE} ?
              wrap_req[m].word : stored[m];
        end
      end
    end
  end

  logic probe_pending;
  int   probe_grant_cycle;

  // A REPAIR write waiting from the release on; it must follow the boot load
  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (s != int'(RB_SRC_LOADER)) begin
        src_valid[s] = 1'b0;
        src_req[s]   = '0;
      end
    end
    src_valid[RB_SRC_PACKET]    = probe_pending;
    src_req[RB_SRC_PACKET].op   = RB_WRITE;
    src_req[RB_SRC_PACKET].src  = RB_SRC_PACKET;
    src_req[RB_SRC_PACKET].word = PROBE_WORD;
  end

  // OTP model: one request every four cycles, answers in order
  logic [31:0] otp_image[OTP_WORDS];
  logic [31:0] otp_errors[OTP_WORDS];
  int cooldown;
  int otp_due[$];
  logic [31:0] otp_data[$];
  int last_due;
  int cycle;

  assign otp_req_ready = rst_n && cooldown == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cooldown <= 0;
      otp_due.delete();
      otp_data.delete();
      last_due <= 0;
      otp_rsp_valid <= 1'b0;
      otp_rsp_data <= '0;
    end else begin
      int extra;
      int due;
      extra = random_timing ? $urandom_range(0, 3) : 0;
      if (otp_req_valid && otp_req_ready) begin
        due = cycle + (random_timing ? $urandom_range(1, 20) : latency);
        if (due <= last_due) due = last_due + 1;
        last_due <= due;
        otp_due.push_back(due);
        otp_data.push_back(otp_image[otp_req_addr] ^ otp_errors[otp_req_addr]);
        cooldown <= OTP_RATE - 1 + extra;
      end else if (cooldown != 0) begin
        cooldown <= cooldown - 1;
      end
      otp_rsp_valid <= 1'b0;
      if (otp_due.size() != 0 && otp_due[0] <= cycle) begin
        otp_rsp_valid <= 1'b1;
        otp_rsp_data  <= otp_data.pop_front();
        void'(otp_due.pop_front());
      end
    end
  end

  // Scoreboard
  logic [63:0] expected[NUM];
  int next_macro;
  int pulses;
  int errors;
  int ready_cycle;
  int load_started;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      next_macro <= 0;
      pulses <= 0;
      ready_cycle <= -1;
      load_started <= -1;
      probe_pending <= 1'b0;
      probe_grant_cycle <= -1;
    end else begin
      cycle <= cycle + 1;
      if (cycle == 0) probe_pending <= 1'b1;
      if (probe_pending && src_ready[RB_SRC_PACKET]) begin
        probe_pending <= 1'b0;
        probe_grant_cycle <= cycle;
        if (!repair_ready) begin
          $display("ERROR %s: REPAIR write granted before repair_ready", case_name);
          errors++;
        end
      end
      if (src_valid[RB_SRC_LOADER] && src_ready[RB_SRC_LOADER]) begin
        cpn_rb_req_t request;
        request = src_req[RB_SRC_LOADER];
        if (load_started < 0) load_started <= cycle;
        if (!expect_clean) begin
          $display("ERROR %s: LOAD of macro %0d from a bad image", case_name, request.macro);
          errors++;
        end else if (request.op != RB_LOAD || request.src != RB_SRC_LOADER ||
                     int'(request.macro) != next_macro ||
                     request.word != expected[next_macro]) begin
          $display("ERROR %s: LOAD %0d op %0d macro %0d word %016x, expected macro %0d word %016x",
                   case_name, next_macro, request.op, request.macro, request.word, next_macro,
                   expected[next_macro]);
          errors++;
        end
        next_macro <= next_macro + 1;
      end
      if (uncorrectable) pulses <= pulses + 1;
      if (scrub_mismatch) begin
        $display("ERROR %s: scrub_mismatch raised", case_name);
        errors++;
      end
      if (repair_ready && ready_cycle < 0) ready_cycle <= cycle;
    end
  end

  // Load the image and the injected errors
  task automatic read_files();
    int handle;
    int address;
    logic [31:0] mask;
    for (int a = 0; a < OTP_WORDS; a++) begin
      otp_image[a]  = '0;
      otp_errors[a] = '0;
    end
    $readmemh({image_dir, "/", image_name, "_otp.hex"}, otp_image);
    $readmemh({image_dir, "/", image_name, "_words.hex"}, expected);
    handle = $fopen({image_dir, "/", image_name, "_errors.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open the error file of %s", image_name);
    while ($fscanf(handle, "%h %h", address, mask) == 2) otp_errors[address] = mask;
    $fclose(handle);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait for the end of the boot load or the watchdog
  task automatic wait_ready(output bit timed_out);
    int waited;
    waited = 0;
    timed_out = 1'b0;
    while (!repair_ready) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        timed_out = 1'b1;
        return;
      end
      if (waited % 1000 == 0) $display("  %s: cycle %0d, %0d LOADs", case_name, cycle, next_macro);
    end
    @(posedge clk);
  endtask

  task automatic check_outcome();
    int boot_cycles;
    int words_wrong;
    boot_cycles = ready_cycle;
    if (boot_status != (expect_clean ? 2'd1 : 2'd2)) begin
      $display("ERROR %s: boot_status %0d", case_name, boot_status);
      errors++;
    end
    if (expect_clean && next_macro != NUM) begin
      $display("ERROR %s: %0d LOADs granted, expected %0d", case_name, next_macro, NUM);
      errors++;
    end
    words_wrong = 0;
    for (int m = 0; m < NUM; m++) begin
      if (stored[m] != (expect_clean ? expected[m] : 64'h0)) words_wrong++;
    end
    if (words_wrong != 0) begin
      $display("ERROR %s: %0d repair words wrong when repair_ready rose", case_name, words_wrong);
      errors++;
    end
    $display("  %s: repair_ready at cycle %0d, boot_status %0d, first LOAD at cycle %0d",
             case_name, boot_cycles, boot_status, load_started);
    if (measure) begin
      $display("Boot load: %0d cycles for %0d macros at t = 16 (requirement <= %0d)", boot_cycles,
               NUM, BOOT_LIMIT);
      if (boot_cycles > BOOT_LIMIT) begin
        $display("ERROR %s: boot load over %0d cycles", case_name, BOOT_LIMIT);
        errors++;
      end
    end

    // Let the waiting REPAIR write through and check that nothing else moves
    repeat (60) @(posedge clk);
    if (!repair_ready) begin
      $display("ERROR %s: repair_ready fell", case_name);
      errors++;
    end
    if (pulses != (expect_clean ? 0 : 1)) begin
      $display("ERROR %s: %0d uncorrectable pulses", case_name, pulses);
      errors++;
    end
    if (expect_clean && next_macro != NUM) begin
      $display("ERROR %s: LOADs after repair_ready", case_name);
      errors++;
    end
    if (probe_grant_cycle < ready_cycle || stored[0] != PROBE_WORD) begin
      $display("ERROR %s: REPAIR write granted at %0d (ready at %0d), macro 0 holds %016x",
               case_name, probe_grant_cycle, ready_cycle, stored[0]);
      errors++;
    end
  endtask

  initial begin
    bit timed_out;
    string outcome;
    string timing;
    if (!$value$plusargs("image=%s", image_name)) $fatal(1, "no +image given");
    if (!$value$plusargs("name=%s", case_name)) case_name = image_name;
    if (!$value$plusargs("dir=%s", image_dir)) image_dir = ".";
    expect_clean = !$test$plusargs("bad");
    measure = $test$plusargs("measure");
    random_timing = $test$plusargs("random_timing");
    reset_apply = $test$plusargs("reset_apply");
    if (!$value$plusargs("latency=%d", latency)) latency = 4;
    if (!$value$plusargs("reset_read=%d", reset_read_at)) reset_read_at = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;

    // Assert the reset by an edge, before the first clock
    rst_n  = 1'b1;
    #0.5 rst_n = 1'b0;
    read_files();
    outcome = expect_clean ? "clean" : "bad";
    timing  = random_timing ? "random" : $sformatf("%0d", latency);
    $display("Case %s: %0d macros, %s image expected, OTP latency %s", case_name, NUM, outcome,
             timing);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset while the image is read
    if (reset_read_at > 0) begin
      repeat (reset_read_at) @(posedge clk);
      $display("  %s: reset at cycle %0d while reading the image", case_name, cycle);
      apply_reset(3);
    end

    // Reset while the LOADs are sent
    if (reset_apply) begin
      int waited;
      waited = 0;
      while (load_started < 0 && waited < WATCHDOG) begin
        @(posedge clk);
        waited++;
      end
      repeat (NUM / 2) @(posedge clk);
      $display("  %s: reset at cycle %0d after %0d LOADs", case_name, cycle, next_macro);
      apply_reset(3);
    end

    wait_ready(timed_out);
    if (timed_out) begin
      $display("ERROR %s: repair_ready not high after %0d cycles", case_name, WATCHDOG);
      errors++;
    end else begin
      check_outcome();
    end

    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s (%0d errors)", case_name, errors);
    $finish;
  end

endmodule
