// Reed-Solomon codec unit testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

// Testbench processes sample at the falling edge with blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off PROCASSINIT */

module tb_cpn_rs;
  import cpn_pkg::*;
  import cpn_rs_pkg::*;

  localparam int TAG_W = 8;
  localparam int WATCHDOG_CYCLES = 5000;
  localparam int DETECT_PERMILLE = 999;
  localparam string RATE_NAME[4] = '{"a", "b", "c", "d"};
  localparam int RATE_T[4] = '{16, 8, 1, 4};
  localparam int RATE_D[4] = '{1, 4, 1, 12};

  typedef enum int {
    MODE_DECODE,
    MODE_ENCODE_ALONE,
    MODE_ENCODE_CHAIN
  } mode_e;

  // Expected decoder result of one codeword
  class expect_c;
    int                t;
    int                data_words;
    int                kind;
    int                count;
    logic [ TAG_W-1:0] tag;
    logic [WORD_W-1:0] data       [$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Decoder
  logic                   dec_in_valid;
  logic                   dec_in_ready;
  logic  [    WORD_W-1:0] dec_in_data;
  logic                   dec_in_first;
  logic                   dec_in_last;
  logic  [    RS_T_W-1:0] dec_in_t;
  logic  [RS_WORDS_W-1:0] dec_in_data_words;
  logic  [     TAG_W-1:0] dec_in_tag;
  logic                   dec_out_valid;
  logic  [    WORD_W-1:0] dec_out_data;
  logic                   dec_out_first;
  logic                   dec_out_last;
  logic  [     TAG_W-1:0] dec_out_tag;
  logic                   dec_out_uncorrectable;
  logic  [    RS_T_W-1:0] dec_out_corrected;
  logic                   dec_busy;

  // Encoder
  logic                   enc_in_valid;
  logic                   enc_in_ready;
  logic  [    WORD_W-1:0] enc_in_data;
  logic                   enc_in_first;
  logic                   enc_in_last;
  logic  [    RS_T_W-1:0] enc_in_t;
  logic                   enc_out_valid;
  logic                   enc_out_ready;
  logic  [    WORD_W-1:0] enc_out_data;
  logic                   enc_out_first;
  logic                   enc_out_last;

  // Testbench drivers
  mode_e                  mode;
  logic                   drive_valid;
  logic  [    WORD_W-1:0] drive_data;
  logic                   drive_first;
  logic                   drive_last;
  logic  [    RS_T_W-1:0] drive_t;
  logic  [RS_WORDS_W-1:0] drive_data_words;
  logic  [     TAG_W-1:0] drive_tag;
  logic                   sink_ready;
  logic  [    RS_T_W-1:0] chain_t;
  logic  [RS_WORDS_W-1:0] chain_data_words;
  logic  [     TAG_W-1:0] chain_tag;

  // Route the drivers by mode
  always_comb begin
    enc_in_valid = 1'b0;
    enc_in_data = drive_data;
    enc_in_first = drive_first;
    enc_in_last = drive_last;
    enc_in_t = drive_t;
    enc_out_ready = sink_ready;
    dec_in_valid = drive_valid;
    dec_in_data = drive_data;
    dec_in_first = drive_first;
    dec_in_last = drive_last;
    dec_in_t = drive_t;
    dec_in_data_words = drive_data_words;
    dec_in_tag = drive_tag;
    if (mode != MODE_DECODE) begin
      enc_in_valid = drive_valid;
      dec_in_valid = 1'b0;
    end
    if (mode == MODE_ENCODE_CHAIN) begin
      enc_out_ready = dec_in_ready;
      dec_in_valid = enc_out_valid;
      dec_in_data = enc_out_data;
      dec_in_first = enc_out_first;
      dec_in_last = enc_out_last;
      dec_in_t = chain_t;
      dec_in_data_words = chain_data_words;
      dec_in_tag = chain_tag;
    end
  end

  cpn_rs_dec #(
      .TAG_W(TAG_W)
  ) u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (dec_in_valid),
      .in_ready         (dec_in_ready),
      .in_data          (dec_in_data),
      .in_first         (dec_in_first),
      .in_last          (dec_in_last),
      .in_t             (dec_in_t),
      .in_data_words    (dec_in_data_words),
      .in_tag           (dec_in_tag),
      .out_valid        (dec_out_valid),
      .out_data         (dec_out_data),
      .out_first        (dec_out_first),
      .out_last         (dec_out_last),
      .out_tag          (dec_out_tag),
      .out_uncorrectable(dec_out_uncorrectable),
      .out_corrected    (dec_out_corrected),
      .busy             (dec_busy)
  );

  cpn_rs_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_in_valid),
      .in_ready (enc_in_ready),
      .in_data  (enc_in_data),
      .in_first (enc_in_first),
      .in_last  (enc_in_last),
      .in_t     (enc_in_t),
      .out_valid(enc_out_valid),
      .out_ready(enc_out_ready),
      .out_data (enc_out_data),
      .out_first(enc_out_first),
      .out_last (enc_out_last)
  );

  // Scoreboard state
  expect_c              expected       [         $];
  expect_c              chain_queue    [         $];
  logic    [WORD_W-1:0] enc_expected   [         $];
  logic    [WORD_W-1:0] received       [         $];
  int                   errors;
  int                   detect_total;
  int                   detect_flagged;
  int                   stall_cycles;
  int                   idle_cycles;
  int                   codewords_done;
  int                   encoded_done;
  logic    [ TAG_W-1:0] next_tag;
  logic                 monitor_on;
  logic                 check_latency;
  longint               cycle;
  longint               accept_cycle   [1 << TAG_W];

  function automatic void fail(string message);
    if (errors < 10) $display("  error: %s", message);
    errors++;
  endfunction

  // Time codewords from their last input word to their last output word
  always @(negedge clk) begin
    cycle++;
    if (dec_in_valid && dec_in_ready && dec_in_last) accept_cycle[dec_in_tag] = cycle;
  end

  // Check decoder output words against the expected codeword
  always @(negedge clk) begin
    if (monitor_on && rst_n && dec_out_valid) begin
      expect_c head;
      int latency;
      if (dec_out_first && received.size() != 0) fail("out_first inside a codeword");
      received.push_back(dec_out_data);
      if (dec_out_last) begin
        if (expected.size() == 0) begin
          fail("codeword out with none expected");
        end else begin
          head = expected.pop_front();
          if (dec_out_tag != head.tag) begin
            fail($sformatf("tag %0d, expected %0d", dec_out_tag, head.tag));
          end
          latency = 2 * head.t + head.data_words + (head.t + 1) / 2 + 6;
          if (check_latency && cycle - accept_cycle[head.tag] != longint'(latency)) begin
            fail($sformatf(
                 "t=%0d d=%0d latency %0d", head.t, head.data_words, cycle - accept_cycle[head.tag]
                 ));
          end
          if (head.kind == 1) begin
            detect_total++;
            if (dec_out_uncorrectable) detect_flagged++;
          end else if (dec_out_uncorrectable) begin
            fail($sformatf(
                 "t=%0d d=%0d with %0d errors flagged uncorrectable",
                 head.t,
                 head.data_words,
                 head.count
                 ));
          end else begin
            if (32'(dec_out_corrected) != head.count) begin
              fail($sformatf(
                   "t=%0d d=%0d corrected %0d, expected %0d",
                   head.t,
                   head.data_words,
                   dec_out_corrected,
                   head.count
                   ));
            end
            if (received.size() != head.data.size()) begin
              fail($sformatf("t=%0d d=%0d gave %0d words", head.t, head.data_words, received.size()
                   ));
            end else begin
              foreach (head.data[w]) begin
                if (received[w] !== head.data[w]) begin
                  fail($sformatf(
                       "t=%0d d=%0d errors=%0d word %0d is %08x, expected %08x",
                       head.t,
                       head.data_words,
                       head.count,
                       w,
                       received[w],
                       head.data[w]
                       ));
                end
              end
            end
          end
        end
        received.delete();
        codewords_done++;
      end
    end
  end

  // Check encoder output and feed the decoder its codeword attributes
  always @(negedge clk) begin
    if (monitor_on && rst_n && enc_out_valid && enc_out_ready) begin
      if (enc_expected.size() == 0) begin
        fail("encoder word with none expected");
      end else begin
        logic [WORD_W-1:0] word;
        word = enc_expected.pop_front();
        if (enc_out_data !== word)
          fail($sformatf("encoder gave %08x, expected %08x", enc_out_data, word));
      end
      if (mode == MODE_ENCODE_ALONE && enc_out_last) encoded_done++;
    end
    if (mode == MODE_ENCODE_CHAIN && dec_in_valid && dec_in_ready && dec_in_last) begin
      void'(chain_queue.pop_front());
    end
  end

  always_comb begin
    chain_t = '0;
    chain_data_words = '0;
    chain_tag = '0;
    if (chain_queue.size() != 0) begin
      chain_t = RS_T_W'(chain_queue[0].t);
      chain_data_words = RS_WORDS_W'(chain_queue[0].data_words);
      chain_tag = chain_queue[0].tag;
    end
  end

  // Count stalls and idle time
  always @(negedge clk) begin
    if (rst_n && dec_in_valid && !dec_in_ready) stall_cycles++;
    if (dec_out_valid || (drive_valid && dec_in_ready)) idle_cycles = 0;
    else idle_cycles++;
  end

  // Present one word and wait until it is taken
  task automatic push_word(input logic [WORD_W-1:0] data, input logic first, input logic last,
                           input int gap_percent);
    if ($urandom_range(99) < gap_percent) begin
      drive_valid = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
    end
    drive_valid = 1'b1;
    drive_data  = data;
    drive_first = first;
    drive_last  = last;
    while (!(mode == MODE_DECODE ? dec_in_ready : enc_in_ready)) @(negedge clk);
    @(negedge clk);
    drive_valid = 1'b0;
  endtask

  // Drive every codeword of one vector file
  task automatic run_file(input string path, input mode_e run_mode, input int gap_percent,
                          input int limit, input bit lone = 1'b0);
    int handle;
    int total;
    int t;
    int data_words;
    int kind;
    int count;
    int words;
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] input_words[$];
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail({"cannot open ", path});
      return;
    end
    mode = run_mode;
    void'($fscanf(handle, "%d", total));
    if (limit > 0 && limit < total) total = limit;
    for (int n = 0; n < total; n++) begin
      expect_c item;
      item = new();
      input_words.delete();
      if (run_mode == MODE_DECODE) begin
        void'($fscanf(handle, "%d %d %d %d", t, data_words, kind, count));
        words = data_words + (t + 1) / 2;
        for (int w = 0; w < words; w++) begin
          void'($fscanf(handle, "%h", word));
          input_words.push_back(word);
        end
        for (int w = 0; w < data_words; w++) begin
          void'($fscanf(handle, "%h", word));
          item.data.push_back(word);
        end
      end else begin
        void'($fscanf(handle, "%d %d", t, data_words));
        kind  = 0;
        count = 0;
        for (int w = 0; w < data_words; w++) begin
          void'($fscanf(handle, "%h", word));
          input_words.push_back(word);
          item.data.push_back(word);
        end
        for (int w = 0; w < data_words + (t + 1) / 2; w++) begin
          void'($fscanf(handle, "%h", word));
          enc_expected.push_back(word);
        end
      end
      item.t = t;
      item.data_words = data_words;
      item.kind = kind;
      item.count = count;
      item.tag = next_tag;
      next_tag++;
      if (run_mode != MODE_ENCODE_ALONE) expected.push_back(item);
      if (run_mode == MODE_ENCODE_CHAIN) chain_queue.push_back(item);
      drive_t = RS_T_W'(t);
      drive_data_words = RS_WORDS_W'(data_words);
      drive_tag = item.tag;
      foreach (input_words[w]) begin
        push_word(input_words[w], w == 0, w == input_words.size() - 1, gap_percent);
      end
      if (n % 2000 == 1999) $display("  %0d of %0d codewords sent", n + 1, total);
      while (lone && (expected.size() != 0 || dec_busy)) @(negedge clk);
    end
    $fclose(handle);
  endtask

  // Wait for the decoder and encoder to drain, or give up
  task automatic drain();
    idle_cycles = 0;
    while ((expected.size() != 0 || enc_expected.size() != 0 || dec_busy || enc_out_valid) &&
           idle_cycles < WATCHDOG_CYCLES) begin
      @(negedge clk);
    end
    if (idle_cycles >= WATCHDOG_CYCLES) begin
      fail($sformatf(
           "watchdog: %0d codewords and %0d encoder words still expected",
           expected.size(),
           enc_expected.size()
           ));
    end
    expected.delete();
    enc_expected.delete();
    chain_queue.delete();
    repeat (4) @(negedge clk);
  endtask

  task automatic begin_case(input string name);
    $display("case %s", name);
    errors = 0;
    stall_cycles = 0;
    codewords_done = 0;
    encoded_done = 0;
    detect_total = 0;
    detect_flagged = 0;
  endtask

  function automatic int end_case(input string name);
    $display("%s %s (%0d codewords, %0d stall cycles)", errors == 0 ? "PASS" : "FAIL", name,
             codewords_done + encoded_done, stall_cycles);
    return errors == 0 ? 0 : 1;
  endfunction

  // Random backpressure on the encoder output when it runs alone; it
  // changes after the rising edge so the drivers see it settled
  always @(posedge clk) begin
    if (mode == MODE_ENCODE_ALONE) sink_ready <= ($urandom_range(99) < 70);
    else sink_ready <= 1'b1;
  end

  string dir;
  int    failures;
  int    detect_limit;
  int    seed;

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    if (!$value$plusargs("detect_limit=%d", detect_limit)) detect_limit = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures = 0;
    mode = MODE_DECODE;
    drive_valid = 1'b0;
    drive_data = '0;
    drive_first = 1'b0;
    drive_last = 1'b0;
    drive_t = 5'd1;
    drive_data_words = 6'd1;
    drive_tag = '0;
    next_tag = '0;
    monitor_on = 1'b1;
    check_latency = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (dec_in_ready || enc_in_ready) $display("  error: ready high in reset");
    rst_n = 1'b1;
    @(negedge clk);

    begin_case("enc_alone");
    run_file({dir, "/enc_chain.vec"}, MODE_ENCODE_ALONE, 20, 0);
    drain();
    failures += end_case("enc_alone");

    begin_case("enc_chain");
    run_file({dir, "/enc_chain.vec"}, MODE_ENCODE_CHAIN, 20, 0);
    drain();
    failures += end_case("enc_chain");

    begin_case("dec_single");
    run_file({dir, "/dec_single.vec"}, MODE_DECODE, 0, 0);
    drain();
    failures += end_case("dec_single");

    begin_case("dec_sweep");
    run_file({dir, "/dec_sweep.vec"}, MODE_DECODE, 0, 0);
    drain();
    failures += end_case("dec_sweep");

    begin_case("dec_latency");
    check_latency = 1'b1;
    run_file({dir, "/dec_mixed.vec"}, MODE_DECODE, 0, 60, 1'b1);
    drain();
    check_latency = 1'b0;
    failures += end_case("dec_latency");

    // Time back-to-back codewords of one t and length once the pipeline is full
    begin_case("dec_short_rate");
    foreach (RATE_T[r]) begin
      logic [TAG_W-1:0] first_tag;
      int words;
      int period;
      int sent;
      longint span;
      first_tag = next_tag;
      run_file({dir, "/dec_rate_", RATE_NAME[r], ".vec"}, MODE_DECODE, 0, 0);
      drain();
      sent   = int'(TAG_W'(next_tag - first_tag));
      words  = RATE_D[r] + (RATE_T[r] + 1) / 2;
      period = (words > 2 * RATE_T[r] + 2) ? words : 2 * RATE_T[r] + 2;
      span   = accept_cycle[TAG_W'(next_tag-1)] - accept_cycle[TAG_W'(first_tag+4)];
      if (span != longint'((sent - 5) * period)) begin
        fail($sformatf(
             "t=%0d d=%0d took %0d cycles for %0d codewords, expected %0d each",
             RATE_T[r],
             RATE_D[r],
             span,
             sent - 5,
             period
             ));
      end
    end
    failures += end_case("dec_short_rate");

    begin_case("dec_mixed_gaps");
    run_file({dir, "/dec_mixed.vec"}, MODE_DECODE, 30, 0);
    drain();
    failures += end_case("dec_mixed_gaps");

    begin_case("dec_short_back_to_back");
    run_file({dir, "/dec_short.vec"}, MODE_DECODE, 0, 0);
    drain();
    if (stall_cycles == 0) fail("short codewords never stalled the input");
    failures += end_case("dec_short_back_to_back");

    begin_case("dec_full_rate");
    run_file({dir, "/dec_full_rate.vec"}, MODE_DECODE, 0, 0);
    drain();
    if (stall_cycles != 0) fail("full-length codewords stalled the input");
    failures += end_case("dec_full_rate");

    begin_case("dec_reset_in_traffic");
    fork
      run_file({dir, "/dec_mixed.vec"}, MODE_DECODE, 10, 40);
      begin
        repeat (300) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    monitor_on  = 1'b0;
    drive_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (dec_in_ready || dec_out_valid || enc_in_ready || enc_out_valid) begin
      fail("port active in reset");
    end
    expected.delete();
    received.delete();
    rst_n = 1'b1;
    @(negedge clk);
    if (dec_busy) fail("busy after reset");
    monitor_on = 1'b1;
    run_file({dir, "/dec_mixed.vec"}, MODE_DECODE, 10, 40);
    drain();
    failures += end_case("dec_reset_in_traffic");

    begin_case("dec_detection");
    run_file({dir, "/dec_detect.vec"}, MODE_DECODE, 0, detect_limit);
    drain();
    if (detect_total == 0) begin
      fail("no detection codewords ran");
    end else begin
      $display("RS detection: %0d/%0d = %0.2f%% (requirement >= 99.9%%)", detect_flagged,
               detect_total, 100.0 * detect_flagged / detect_total);
      if (detect_flagged * 1000 < detect_total * DETECT_PERMILLE) fail("detection below 99.9%");
    end
    failures += end_case("dec_detection");

    begin_case("dec_detection_shortened");
    run_file({dir, "/dec_detect_short.vec"}, MODE_DECODE, 0, 0);
    drain();
    if (detect_total == 0) begin
      fail("no detection codewords ran");
    end else begin
      $display("RS detection, shortened codewords: %0d/%0d = %0.2f%% (requirement >= 99.9%%)",
               detect_flagged, detect_total, 100.0 * detect_flagged / detect_total);
      if (detect_flagged * 1000 < detect_total * DETECT_PERMILLE) fail("detection below 99.9%");
    end
    failures += end_case("dec_detection_shortened");

    $display("%s: %0d failing cases", failures == 0 ? "test-rs passed" : "test-rs failed",
             failures);
    if (failures != 0) $fatal(1, "test-rs failed");
    $finish;
  end

endmodule
