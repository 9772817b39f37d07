// Repair loader and scrub testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

`timescale 1ns / 1ps

// Models update locals with blocking assignments inside clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_loader #(
    parameter int NUM = 8,
    parameter bit FLIGHT = 1'b0
);
  import cpn_pkg::*;

  function automatic cpn_cfg_t make_cfg();
    cpn_cfg_t cfg = CPN_CFG_DEFAULT;
    cfg.build = FLIGHT ? BUILD_FLIGHT : BUILD_GROUND;
    cfg.num_macros = NUM;
    return cfg;
  endfunction

  localparam cpn_cfg_t CFG = make_cfg();
  localparam int OTP_WORDS = 2048;
  localparam int OTP_RATE = 4;
  localparam int BOOT_LIMIT = 6000;
  localparam int PASS_LIMIT = 6500;
  localparam int CONTENDED_PASS_LIMIT = 12800;
  localparam int GRANT_WAIT_LIMIT = 4;
  localparam int WATCHDOG = 20000;
  localparam int PASS_WATCHDOG = 40000;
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
  bit measure_scrub;
  int latency;
  bit random_timing;
  int reset_read_at;
  bit reset_apply;
  int seed;
  int passes_wanted;
  int interval;
  bit corrupt_all;
  bit modify_some;
  bit scrub_bad_first;
  bit contend;
  bit reset_in_pass;
  int lower_interval;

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
  logic [31:0] scrub_interval;
  logic scrub_interval_lowered;
  logic image_applied;
  logic scrub_busy;
  logic scrub_pass_end;
  logic scrub_pass_bad;
  logic scrub_restored;
  logic [MACRO_W-1:0] scrub_restored_macro;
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
      .scrub_interval(scrub_interval),
      .scrub_interval_lowered(scrub_interval_lowered),
      .image_applied(image_applied),
      .scrub_busy(scrub_busy),
      .scrub_pass_end(scrub_pass_end),
      .scrub_pass_bad(scrub_pass_bad),
      .scrub_restored(scrub_restored),
      .scrub_restored_macro(scrub_restored_macro)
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

  // Wrappers with the word, the modified flag and a COMMIT count
  cpn_repair_word_t stored[NUM];
  logic modified[NUM];
  int commits[NUM];
  int corrupt_request;
  int corrupt_done;
  logic [63:0] corrupt_mask[NUM];

  // Model every wrapper in one process, because a process per macro made most of
  // the generated C++ at 512 macros
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM; m++) begin
        stored[m] <= '0;
        modified[m] <= 1'b0;
        commits[m] <= 0;
        wrap_rsp_valid[m] <= 1'b0;
        wrap_rsp[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NUM; m++) begin
        cpn_repair_word_t word_after;
        logic modified_after;
        cpn_rb_rsp_t response;
        word_after = stored[m];
        modified_after = modified[m];
        if (corrupt_request != corrupt_done) word_after = word_after ^ corrupt_mask[m];
        if (wrap_req_valid[m]) begin
          case (wrap_req[m].op)
            RB_LOAD: begin
              word_after = wrap_req[m].word;
              modified_after = 1'b0;
            end
            RB_WRITE: begin
              word_after = wrap_req[m].word;
              modified_after = 1'b1;
            end
            RB_RESTORE: begin
              if (!modified_after) word_after = wrap_req[m].word;
            end
            RB_COMMIT: commits[m] <= commits[m] + 1;
            default: ;
          endcase
        end
        stored[m] <= word_after;
        modified[m] <= modified_after;
        wrap_rsp_valid[m] <= wrap_req_valid[m];
        response = '0;
        if (wrap_req_valid[m]) begin
          response.src = wrap_req[m].src;
          response.op = wrap_req[m].op;
          response.macro = wrap_req[m].macro;
          response.status = RB_OK;
          response.modified = modified_after;
          response.word = word_after;
        end
        wrap_rsp[m] <= response;
      end
    end
  end

  always @(posedge clk) begin
    if (corrupt_request != corrupt_done) corrupt_done <= corrupt_request;
  end

  // Other sources: one early REPAIR write, later WRITEs of chosen macros, and
  // READs in every cycle while contending
  logic probe_pending;
  int probe_grant_cycle;
  int write_macro;
  logic write_pending;
  int wait_start[RB_SOURCES];
  int longest_wait;

  always_comb begin
    for (int s = 0; s < RB_SOURCES; s++) begin
      if (s != int'(RB_SRC_LOADER)) begin
        src_valid[s] = 1'b0;
        src_req[s]   = '0;
      end
    end
    src_valid[RB_SRC_PACKET]    = probe_pending || write_pending;
    src_req[RB_SRC_PACKET].op   = RB_WRITE;
    src_req[RB_SRC_PACKET].src  = RB_SRC_PACKET;
    src_req[RB_SRC_PACKET].macro = probe_pending ? '0 : MACRO_W'(write_macro);
    src_req[RB_SRC_PACKET].word = probe_pending ? PROBE_WORD : ~PROBE_WORD;
    if (contend && repair_ready) begin
      for (int s = int'(RB_SRC_PACKET); s < RB_SOURCES; s++) begin
        src_valid[s] = 1'b1;
        src_req[s].op = RB_READ;
        src_req[s].src = cpn_rb_src_e'(s);
        src_req[s].macro = MACRO_W'(s);
      end
    end
  end

  // OTP model: one request every four cycles, answers in order
  logic [31:0] otp_image[OTP_WORDS];
  logic [31:0] otp_errors[OTP_WORDS];
  logic [31:0] scrub_errors[OTP_WORDS];
  bit use_scrub_errors;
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
      logic [31:0] flips;
      extra = random_timing ? $urandom_range(0, 3) : 0;
      if (otp_req_valid && otp_req_ready) begin
        due = cycle + (random_timing ? $urandom_range(1, 20) : latency);
        if (due <= last_due) due = last_due + 1;
        last_due <= due;
        otp_due.push_back(due);
        flips = use_scrub_errors ? scrub_errors[otp_req_addr] : otp_errors[otp_req_addr];
        otp_data.push_back(otp_image[otp_req_addr] ^ flips);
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

  // Scoreboard of the boot load
  logic [63:0] expected[NUM];
  int next_macro;
  int pulses;
  int errors;
  int ready_cycle;
  int load_started;

  // Scoreboard of the scrub passes
  int pass_count;
  int pass_start;
  int pass_end_cycle;
  bit clean_pass_seen;
  int first_request;
  int next_read;
  int next_commit;
  int reads_answered;
  bit restore_due[NUM];
  int restores_granted;
  int restored_pulses;
  int first_restored;
  int longest_pass;
  int scrub_requests;
  bit pass_image_bad;
  bit in_pass;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      next_macro <= 0;
      pulses <= 0;
      ready_cycle <= -1;
      load_started <= -1;
      probe_pending <= 1'b0;
      probe_grant_cycle <= -1;
      write_pending <= 1'b0;
      pass_start <= -1;
      pass_end_cycle <= -1;
      clean_pass_seen = 1'b0;
      first_request <= -1;
      next_read <= 0;
      next_commit <= 0;
      reads_answered <= 0;
      restores_granted <= 0;
      in_pass <= 1'b0;
      for (int m = 0; m < NUM; m++) restore_due[m] <= 1'b0;
      for (int s = 0; s < RB_SOURCES; s++) wait_start[s] <= -1;
    end else begin
      cycle <= cycle + 1;
      if (cycle == 0 && passes_wanted == 0) probe_pending <= 1'b1;
      if (probe_pending && src_ready[RB_SRC_PACKET]) begin
        probe_pending <= 1'b0;
        probe_grant_cycle <= cycle;
        if (!repair_ready) begin
          $display("ERROR %s: REPAIR write granted before repair_ready", case_name);
          errors++;
        end
      end else if (write_pending && src_ready[RB_SRC_PACKET]) begin
        write_pending <= 1'b0;
      end

      // Longest wait of any other source for its grant
      for (int s = 1; s < RB_SOURCES; s++) begin
        if (src_valid[s] && repair_ready) begin
          int started_at;
          started_at = (wait_start[s] < 0) ? cycle : wait_start[s];
          if (cycle - started_at > longest_wait) longest_wait = cycle - started_at;
          wait_start[s] <= src_ready[s] ? -1 : started_at;
        end else begin
          wait_start[s] <= -1;
        end
      end

      // Boot LOADs
      if (src_valid[RB_SRC_LOADER] && src_ready[RB_SRC_LOADER] &&
          src_req[RB_SRC_LOADER].op == RB_LOAD) begin
        cpn_rb_req_t request;
        request = src_req[RB_SRC_LOADER];
        if (load_started < 0) load_started <= cycle;
        if (!expect_clean) begin
          $display("ERROR %s: LOAD of macro %0d from a bad image", case_name, request.macro);
          errors++;
        end else if (request.src != RB_SRC_LOADER || int'(request.macro) != next_macro ||
                     request.word != expected[next_macro] || repair_ready) begin
          $display("ERROR %s: LOAD %0d macro %0d word %016x, expected macro %0d word %016x",
                   case_name, next_macro, request.macro, request.word, next_macro,
                   expected[next_macro]);
          errors++;
        end
        next_macro <= next_macro + 1;
      end
      if (uncorrectable) pulses <= pulses + 1;
      if (repair_ready && ready_cycle < 0) ready_cycle <= cycle;

      // Pass start, interval and the first OTP request
      if (scrub_busy && !in_pass) begin
        int reference;
        in_pass <= 1'b1;
        pass_start <= cycle;
        first_request <= -1;
        next_read <= 0;
        next_commit <= 0;
        reads_answered <= 0;
        restores_granted <= 0;
        pass_image_bad <= use_scrub_errors;
        reference = (pass_end_cycle >= 0) ? pass_end_cycle : ready_cycle;
        if (!FLIGHT) begin
          $display("ERROR %s: scrub pass started in the ground build", case_name);
          errors++;
        end else if (cycle - reference != interval + 1) begin
          $display("ERROR %s: pass started %0d cycles after the last end, interval %0d",
                   case_name, cycle - reference, interval);
          errors++;
        end
      end
      if (in_pass && first_request < 0 && otp_req_valid) begin
        first_request <= cycle;
        if (cycle != pass_start + 1 || otp_req_addr != '0) begin
          $display("ERROR %s: first OTP request of the pass at %0d, pass started at %0d",
                   case_name, cycle, pass_start);
          errors++;
        end
      end
      if (otp_req_valid && repair_ready && !scrub_busy) begin
        $display("ERROR %s: OTP request outside a pass at cycle %0d", case_name, cycle);
        errors++;
      end

      // Scrub requests, checked in pass order
      if (src_valid[RB_SRC_LOADER] && src_req[RB_SRC_LOADER].op != RB_LOAD) begin
        if (!scrub_busy) begin
          $display("ERROR %s: scrub request outside a pass", case_name);
          errors++;
        end
      end
      if (src_valid[RB_SRC_LOADER] && src_ready[RB_SRC_LOADER] &&
          src_req[RB_SRC_LOADER].op != RB_LOAD) begin
        cpn_rb_req_t request;
        int macro;
        request = src_req[RB_SRC_LOADER];
        macro = int'(request.macro);
        scrub_requests++;
        case (request.op)
          RB_READ: begin
            if (pass_image_bad || macro != next_read) begin
              $display("ERROR %s: READ of macro %0d, expected %0d", case_name, macro, next_read);
              errors++;
            end
            next_read <= next_read + 1;
          end
          RB_RESTORE: begin
            if (macro >= NUM || !restore_due[macro] || request.word != expected[macro]) begin
              $display("ERROR %s: RESTORE of macro %0d not due or with word %016x", case_name,
                       macro, request.word);
              errors++;
            end else begin
              restore_due[macro] <= 1'b0;
            end
            restores_granted <= restores_granted + 1;
          end
          RB_COMMIT: begin
            bit restores_open;
            restores_open = 1'b0;
            for (int m = 0; m < NUM; m++) restores_open |= restore_due[m];
            if (macro != next_commit || restores_open ||
                (!pass_image_bad && reads_answered != NUM)) begin
              $display("ERROR %s: COMMIT of macro %0d early or out of order", case_name, macro);
              errors++;
            end
            next_commit <= next_commit + 1;
          end
          default: begin
            $display("ERROR %s: scrub sent operation %0d", case_name, request.op);
            errors++;
          end
        endcase
      end

      // A READ answer with modified clear and a wrong word must lead to a RESTORE
      if (rb_rsp_valid && rb_rsp.src == RB_SRC_LOADER && rb_rsp.op == RB_READ) begin
        reads_answered <= reads_answered + 1;
        if (!rb_rsp.modified && rb_rsp.word != expected[rb_rsp.macro]) begin
          restore_due[rb_rsp.macro] <= 1'b1;
        end
      end
      if (scrub_restored) begin
        if (restored_pulses == 0) first_restored = int'(scrub_restored_macro);
        restored_pulses++;
      end

      // An interval write restarts the count as a pass end does
      if (scrub_interval_lowered) pass_end_cycle <= cycle + 1;

      // A clean image is applied by the boot load or by a clean pass
      if (image_applied != (boot_status == 2'd1 || clean_pass_seen)) begin
        $display("ERROR %s: image_applied %0d at cycle %0d, boot %0d, clean pass seen %0d",
                 case_name, image_applied, cycle, boot_status, clean_pass_seen);
        errors++;
      end
      if (scrub_pass_end && !scrub_pass_bad) clean_pass_seen = 1'b1;

      // Pass end
      if (scrub_pass_end) begin
        in_pass <= 1'b0;
        pass_count++;
        pass_end_cycle <= cycle;
        if (cycle - pass_start > longest_pass) longest_pass = cycle - pass_start;
        $display("  %s: pass %0d from cycle %0d to %0d, %0s image, %0d restores", case_name,
                 pass_count, pass_start, cycle, scrub_pass_bad ? "bad" : "clean",
                 restores_granted);
        if (scrub_pass_bad != pass_image_bad || next_commit != NUM ||
            (!pass_image_bad && next_read != NUM)) begin
          $display("ERROR %s: pass ended with bad %0d, %0d READs and %0d COMMITs", case_name,
                   scrub_pass_bad, next_read, next_commit);
          errors++;
        end
        for (int m = 0; m < NUM; m++) begin
          if (commits[m] != pass_count) begin
            $display("ERROR %s: macro %0d has %0d COMMITs after %0d passes", case_name, m,
                     commits[m], pass_count);
            errors++;
          end
        end
      end
    end
  end

  // Load the image and the injected errors
  task automatic read_errors(string name, ref logic [31:0] table_out[OTP_WORDS]);
    int handle;
    int address;
    logic [31:0] mask;
    for (int a = 0; a < OTP_WORDS; a++) table_out[a] = '0;
    handle = $fopen({image_dir, "/", name}, "r");
    if (handle == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(handle, "%h %h", address, mask) == 2) table_out[address] = mask;
    $fclose(handle);
  endtask

  task automatic read_files();
    for (int a = 0; a < OTP_WORDS; a++) otp_image[a] = '0;
    $readmemh({image_dir, "/", image_name, "_otp.hex"}, otp_image);
    $readmemh({image_dir, "/", image_name, "_words.hex"}, expected);
    read_errors({image_name, "_errors.txt"}, otp_errors);
    if (scrub_bad_first) read_errors({image_name, "_scrub_errors.txt"}, scrub_errors);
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
    if (passes_wanted == 0 && (probe_grant_cycle < ready_cycle || stored[0] != PROBE_WORD)) begin
      $display("ERROR %s: REPAIR write granted at %0d (ready at %0d), macro 0 holds %016x",
               case_name, probe_grant_cycle, ready_cycle, stored[0]);
      errors++;
    end
  endtask

  // Wait for the end of the next pass
  task automatic wait_pass(output bit timed_out);
    int waited;
    int passes_before;
    passes_before = pass_count;
    waited = 0;
    timed_out = 1'b0;
    while (pass_count == passes_before) begin
      @(posedge clk);
      waited++;
      if (waited > PASS_WATCHDOG) begin
        timed_out = 1'b1;
        return;
      end
    end
  endtask

  // Change macro words behind the loader's back, or write some of them
  task automatic disturb(output int changed, output bit changed_macro[NUM]);
    changed = 0;
    for (int m = 0; m < NUM; m++) begin
      changed_macro[m] = 1'b0;
      corrupt_mask[m] = '0;
      if (!modified[m] && (corrupt_all || m % 3 != 1)) begin
        corrupt_mask[m] = {$urandom(), $urandom()} | 64'h1;
        changed_macro[m] = 1'b1;
        changed++;
      end
    end
    @(negedge clk);
    corrupt_request++;
    @(negedge clk);
    if (modify_some) begin
      for (int m = 1; m < NUM; m += 2) begin
        write_macro = m;
        write_pending = 1'b1;
        while (write_pending) @(negedge clk);
        if (changed_macro[m]) changed--;
        changed_macro[m] = 1'b0;
      end
    end
  endtask

  // Run the scrub passes of a flight case
  task automatic run_scrub();
    bit timed_out;
    int changed;
    bit changed_macro[NUM];
    int restores_before;
    int wrong;
    for (int pass = 0; pass < passes_wanted; pass++) begin
      // Lower the interval well after the count has passed the new value
      if (lower_interval > 0 && pass == 1) begin
        repeat (lower_interval + 100) @(negedge clk);
        $display("  %s: interval lowered to %0d at cycle %0d", case_name, lower_interval, cycle);
        // The register takes the new value at the edge that ends the write cycle
        interval = lower_interval;
        scrub_interval_lowered = 1'b1;
        @(negedge clk);
        scrub_interval = lower_interval;
        scrub_interval_lowered = 1'b0;
      end
      disturb(changed, changed_macro);
      restores_before = restored_pulses;
      if (reset_in_pass && pass == 0) begin
        while (next_read < NUM / 2) @(negedge clk);
        $display("  %s: reset at cycle %0d in a scrub pass", case_name, cycle);
        pass_count = 0;
        restored_pulses = 0;
        scrub_interval = 0;
        apply_reset(3);
        wait_ready(timed_out);
        check_outcome();
        return;
      end
      wait_pass(timed_out);
      use_scrub_errors = 1'b0;
      if (timed_out) begin
        $display("ERROR %s: no pass ended within %0d cycles", case_name, PASS_WATCHDOG);
        errors++;
        return;
      end
      if (scrub_bad_first && pass == 0) begin
        if (restored_pulses != restores_before || pulses != 1) begin
          $display("ERROR %s: bad scrub image restored %0d macros, %0d uncorrectable pulses",
                   case_name, restored_pulses - restores_before, pulses);
          errors++;
        end
        continue;
      end
      if (restored_pulses - restores_before != changed) begin
        $display("ERROR %s: %0d restores in pass %0d, expected %0d", case_name,
                 restored_pulses - restores_before, pass + 1, changed);
        errors++;
      end
      wrong = 0;
      for (int m = 0; m < NUM; m++) begin
        if (!modified[m] && stored[m] != expected[m]) wrong++;
        if (modified[m] && stored[m] != ((m == 0) ? PROBE_WORD : ~PROBE_WORD)) wrong++;
      end
      if (wrong != 0) begin
        $display("ERROR %s: %0d repair words wrong after pass %0d", case_name, wrong, pass + 1);
        errors++;
      end
    end
    if (restored_pulses != 0 && first_restored != 0) begin
      $display("ERROR %s: first restored macro %0d", case_name, first_restored);
      errors++;
    end
    if (measure_scrub) begin
      $display("Scrub pass: %0d cycles for %0d macros, every macro restored (specification <= %0d)",
               longest_pass, NUM, contend ? CONTENDED_PASS_LIMIT : PASS_LIMIT);
      if (longest_pass > (contend ? CONTENDED_PASS_LIMIT : PASS_LIMIT)) begin
        $display("ERROR %s: scrub pass over its limit", case_name);
        errors++;
      end
    end
    if (contend) begin
      $display("  %s: longest wait of another source for its grant %0d cycles", case_name,
               longest_wait);
    end
    if (longest_wait > GRANT_WAIT_LIMIT) begin
      $display("ERROR %s: another source waited %0d cycles for its grant", case_name,
               longest_wait);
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
    measure_scrub = $test$plusargs("scrub_measure");
    random_timing = $test$plusargs("random_timing");
    reset_apply = $test$plusargs("reset_apply");
    if (!$value$plusargs("latency=%d", latency)) latency = 4;
    if (!$value$plusargs("reset_read=%d", reset_read_at)) reset_read_at = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("passes=%d", passes_wanted)) passes_wanted = 0;
    if (!$value$plusargs("interval=%d", interval)) interval = 100;
    corrupt_all = $test$plusargs("corrupt_all");
    modify_some = $test$plusargs("modify_some");
    scrub_bad_first = $test$plusargs("scrub_bad_first");
    contend = $test$plusargs("contend");
    reset_in_pass = $test$plusargs("reset_in_pass");
    if (!$value$plusargs("lower_interval=%d", lower_interval)) lower_interval = 0;
    void'($urandom(seed));
    errors = 0;
    corrupt_request = 0;
    corrupt_done = 0;
    pass_count = 0;
    restored_pulses = 0;
    longest_pass = 0;
    longest_wait = 0;
    scrub_requests = 0;
    use_scrub_errors = 1'b0;
    write_macro = 0;

    // The interval counts from the end of the boot load. The ground build
    // ignores it, so it is set there too.
    scrub_interval = (passes_wanted > 0) ? interval : (FLIGHT ? 0 : 7);
    scrub_interval_lowered = 1'b0;

    // Assert the reset by an edge, before the first clock
    rst_n  = 1'b1;
    #0.5 rst_n = 1'b0;
    read_files();
    outcome = expect_clean ? "clean" : "bad";
    timing  = random_timing ? "random" : $sformatf("%0d", latency);
    $display("Case %s: %0d macros, %s build, %s image expected, OTP latency %s, %0d passes",
             case_name, NUM, FLIGHT ? "flight" : "ground", outcome, timing, passes_wanted);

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

    // The OTP goes bad after the boot load, before the first pass reads it
    if (scrub_bad_first) use_scrub_errors = 1'b1;
    if (timed_out) begin
      $display("ERROR %s: repair_ready not high after %0d cycles", case_name, WATCHDOG);
      errors++;
    end else begin
      check_outcome();
      if (passes_wanted > 0) run_scrub();
    end

    // Nothing of the scrub may move in the ground build
    if (!FLIGHT) begin
      repeat (200) @(posedge clk);
      if (scrub_requests != 0 || pass_count != 0 || restored_pulses != 0) begin
        $display("ERROR %s: scrub activity in the ground build", case_name);
        errors++;
      end
    end

    if (errors == 0) $display("PASS %s", case_name);
    else $display("FAIL %s (%0d errors)", case_name, errors);
    $finish;
  end

endmodule
