// Memory unit test cases

task automatic clear_faults(int m);
  col_stuck1[m] = '0;
  col_stuck0[m] = '0;
  cell_stuck1[m].delete();
endtask

// Stick some cells of one raw row at one
task automatic stick_row(int m, int raw_row, raw_word_t bits);
  for (int c = 0; c < geo_x[m]; c++) cell_stuck1[m][raw_row*geo_x[m]+c] = bits;
endtask

task automatic expect_word(int m, cpn_repair_word_t word, bit modified);
  cpn_rb_rsp_t answer;
  rb_op(RB_SRC_REGS, RB_READ, m, 0, '0, answer);
  if (answer.word != word || answer.modified != modified || answer.status != RB_OK) begin
    fail($sformatf(
         "macro %0d READ %h modified %0d, expected %h %0d",
         m,
         answer.word,
         answer.modified,
         word,
         modified
         ));
  end
endtask

task automatic ecc_pulse(int m, int addr, int bit_index);
  @(negedge clk);
  ecc_event[m] = '{valid: 1'b1, addr: MEM_ADDR_W'(addr), bit_index: IO_INDEX_W'(bit_index)};
  @(negedge clk);
  ecc_event[m] = '0;
endtask

task automatic run_cases();
  cpn_rb_rsp_t answer;
  cpn_repair_word_t words[$];
  cpn_repair_word_t fix[M];
  int checked;

  // -------------------------------------------------------------------------
  begin_case("reset_defaults");
  for (int m = 0; m < M; m++) begin
    rb_op(RB_SRC_LOADER, RB_READ, m, 0, '0, answer);
    if (answer.word != '0 || answer.modified || answer.disagree || answer.status != RB_OK) begin
      fail($sformatf("macro %0d not zero after reset", m));
    end
  end
  rb_expect(RB_SRC_LOADER, RB_READ, M + 5, 0, '0, RB_NO_MACRO);
  rb_expect(RB_SRC_LOADER, RB_LOAD, MAX_MACROS - 1, 0, '1, RB_NO_MACRO);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("repair_ready_gate");
  begin
    cpn_repair_word_t early_packet = word_of('{-1, 4}, no_list);
    cpn_repair_word_t early_bira = word_of('{7, -1, 9}, '{300});
    fork
      send_repair('{1}, '{early_packet}, 1'b1, 1);
      rb_op(RB_SRC_BIRA, RB_WRITE, 2, 0, early_bira, answer);
      begin
        // Boot load first, with the writers held off
        for (int m = 0; m < M; m++) begin
          rb_expect(RB_SRC_LOADER, RB_LOAD, m, 0, word_of('{m}, no_list), RB_OK);
        end
        for (int i = 0; i < 40; i++) begin
          @(posedge clk);
          if (pkt_ready) fail("writer took a packet before repair_ready");
          for (int s = 1; s < RB_SOURCES; s++) begin
            if (src_ready[s]) fail($sformatf("source %0d granted before repair_ready", s));
          end
        end
        @(negedge clk);
        repair_ready = 1'b1;
      end
    join
    expect_ack(1, 0, 1);
    if (repair_word[1] != early_packet) fail("early REPAIR packet lost to the boot load");
    if (repair_word[2] != early_bira) fail("early analyzer write lost to the boot load");
    expect_word(1, early_packet, 1'b1);
    expect_word(0, word_of('{0}, no_list), 1'b0);
  end
  end_case();

  // -------------------------------------------------------------------------
  begin_case("functional_plain");
  for (int m = 0; m < M; m++) begin
    rb_expect(RB_SRC_LOADER, RB_LOAD, m, 0, '0, RB_OK);
    check_data[m]   = 1;
    data_checked[m] = 0;
  end
  fork
    traffic(0, 1500, 50, 0);
    traffic(1, 1500, 50, 0);
    traffic(2, 1500, 50, 0);
    traffic(3, 1500, 50, 0);
  join
  for (int m = 0; m < M; m++) begin
    if (data_checked[m] < 100)
      fail($sformatf("macro %0d only %0d reads checked", m, data_checked[m]));
  end
  end_case();

  // -------------------------------------------------------------------------
  begin_case("repair_packet_faults");
  fix[0] = word_of('{3}, no_list);
  fix[1] = word_of('{5, 38}, '{17});
  fix[2] = word_of('{0, 77, 143, 64}, '{5, 1000});
  fix[3] = word_of('{1, 70, -2, 33}, '{2, 63});
  send_repair('{0, 1, 2, 9, 3}, '{fix[0], fix[1], fix[2], '1, fix[3]}, 1'b0, 2);
  expect_ack(4, 1, 2);
  for (int m = 0; m < M; m++) begin
    if (repair_word[m] != fix[m]) fail($sformatf("macro %0d word not written", m));

    // Spares enabled at once hold stale data until rewritten
    lmem[m].delete();
  end
  set_hot(1, '{17, 16});
  set_hot(2, '{5, 1000, 4});
  set_hot(3, '{2, 63});

  // Faults that the words repair
  col_stuck1[0][3]  = 1'b1;
  col_stuck0[1][5]  = 1'b1;
  col_stuck1[1][38] = 1'b1;
  stick_row(1, 17, raw_word_t'(41'h1_0000_0F0F));
  col_stuck1[2][0]   = 1'b1;
  col_stuck0[2][77]  = 1'b1;
  col_stuck1[2][143] = 1'b1;
  col_stuck0[2][64]  = 1'b1;
  stick_row(2, 5, raw_word_t'(1) << 100);
  stick_row(2, 1000, '1);
  col_stuck1[3][1] = 1'b1;
  col_stuck0[3][70] = 1'b1;
  col_stuck1[3][33] = 1'b1;
  col_stuck1[3][72+2] = 1'b1;
  stick_row(3, 2, raw_word_t'(3) << 20);
  stick_row(3, 63, raw_word_t'(1) << 71);
  for (int m = 0; m < M; m++) data_checked[m] = 0;
  fork
    begin
      fill(0);
      traffic(0, 2500, 40, 0);
    end
    begin
      fill(1);
      traffic(1, 2500, 40, 0);
    end
    begin
      fill_hot(2);
      traffic(2, 3000, 40, 0);
    end
    begin
      fill(3);
      traffic(3, 2500, 40, 0);
    end
  join
  for (int m = 0; m < M; m++) begin
    if (data_checked[m] < 300)
      fail($sformatf("macro %0d only %0d reads checked", m, data_checked[m]));
  end

  // ACK rules of the writer
  send_repair('{0}, '{fix[0]}, 1'b1, 3);
  expect_ack(1, 0, 3);
  send_repair('{0, 1}, '{fix[0], fix[1]}, 1'b0, 4);
  wait_cycles(40);
  if (ack_log.size() != 0) fail("ACK without ack_req or a skipped entry");
  send_repair(no_list, no_words, 1'b1, 5);
  expect_ack(0, 0, 5);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("load_restore_write");
  check_data[1] = 0;
  begin
    cpn_repair_word_t w[7];
    for (int i = 0; i < 7; i++) w[i] = word_of('{i, 30 - i}, '{100 + i});
    rb_op(RB_SRC_LOADER, RB_LOAD, 1, 0, w[1], answer);
    if (answer.word != w[1] || answer.modified) fail("LOAD");
    rb_op(RB_SRC_LOADER, RB_RESTORE, 1, 0, w[2], answer);
    if (answer.word != w[2] || answer.modified) fail("RESTORE on an unmodified macro");
    rb_op(RB_SRC_BIRA, RB_WRITE, 1, 0, w[3], answer);
    if (answer.word != w[3] || !answer.modified) fail("WRITE");
    rb_op(RB_SRC_LOADER, RB_RESTORE, 1, 0, w[4], answer);
    if (answer.word != w[3] || !answer.modified) fail("RESTORE on a modified macro");
    rb_op(RB_SRC_LOADER, RB_LOAD, 1, 0, w[5], answer);
    if (answer.word != w[5] || answer.modified) fail("LOAD after WRITE");
    rb_op(RB_SRC_LOADER, RB_RESTORE, 1, 0, w[6], answer);
    if (answer.word != w[6] || answer.modified) fail("RESTORE after LOAD");

    // Collide every kind of write on one macro; the model follows grant order
    for (int round = 0; round < 6; round++) begin
      cpn_rb_rsp_t a_load;
      cpn_rb_rsp_t a_write;
      cpn_rb_rsp_t a_restore;
      cpn_rb_rsp_t a_add;
      cpn_rb_rsp_t a_read;
      fork
        rb_op(RB_SRC_LOADER, round % 2 ? RB_RESTORE : RB_LOAD, 1, 0, w[round], a_load);
        rb_op(RB_SRC_BIRA, RB_WRITE, 1, 0, w[round+1], a_write);
        rb_op(RB_SRC_SOFT, RB_ADD_COLUMN, 1, round, '0, a_add);
        rb_op(RB_SRC_REGS, RB_READ, 1, 0, '0, a_read);
        begin
          if (round >= 3) send_repair('{1}, '{w[6-round]}, 1'b0, 10 + round);
        end
      join
    end
  end
  rb_expect(RB_SRC_LOADER, RB_LOAD, 1, 0, fix[1], RB_OK);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("add_column_spares");
  check_data[3] = 1;
  clear_faults(3);
  col_stuck1[3][72+0] = 1'b1;
  rb_expect(RB_SRC_LOADER, RB_LOAD, 3, 0, word_of('{-2, -1, 10, -1}, no_list), RB_OK);
  fork
    begin
      fill(3);
      traffic(3, 3000, 40, 0);
    end
    begin
      wait_cycles(300);
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 20, '0, RB_OK);
      if (repair_word[3].col[1] != cpn_spare_col_t'{en: 1'b1, io: 8'd20})
        fail("ADD_COLUMN did not take spare 1");
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 20, '0, RB_ALREADY);
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 10, '0, RB_ALREADY);
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 30, '0, RB_OK);
      if (repair_word[3].col[3] != cpn_spare_col_t'{en: 1'b1, io: 8'd30})
        fail("ADD_COLUMN did not take spare 3");
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 40, '0, RB_NO_SPARE);
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 72, '0, RB_NO_SPARE);
      rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 3, 30, '0, RB_ALREADY);
      if (repair_word[3].col[0] != cpn_spare_col_t'{en: 1'b0, io: IO_BAD_SPARE})
        fail("bad spare was touched");
      expect_word(3, repair_word[3], 1'b1);
    end
  join
  clear_faults(0);
  rb_expect(RB_SRC_LOADER, RB_LOAD, 0, 0, '0, RB_OK);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 0, 2, '0, RB_OK);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 0, 3, '0, RB_NO_SPARE);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 0, 2, '0, RB_ALREADY);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 0, 8, '0, RB_NO_SPARE);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("commit_two_step");
  clear_faults(1);
  rb_expect(RB_SRC_LOADER, RB_LOAD, 1, 0, '0, RB_OK);
  check_data[1]   = 1;
  data_checked[1] = 0;
  fill(1);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 1, 7, '0, RB_OK);
  traffic(1, 600, 40, 0);

  // First COMMIT only ages the spare, so reads of stale words stay correct
  rb_expect(RB_SRC_LOADER, RB_COMMIT, 1, 0, '0, RB_OK);
  col_stuck1[1][39] = 1'b1;
  traffic(1, 600, 40, 0);
  sweep_read(1);
  col_stuck1[1][39] = 1'b0;

  // Rewrite every word under live traffic, then switch reads
  traffic(1, 800, 30, 1);
  rb_expect(RB_SRC_LOADER, RB_COMMIT, 1, 0, '0, RB_OK);
  col_stuck1[1][7] = 1'b1;
  traffic(1, 600, 40, 0);
  sweep_read(1);
  rb_expect(RB_SRC_LOADER, RB_COMMIT, 1, 0, '0, RB_OK);
  expect_word(1, word_of('{7}, no_list), 1'b1);
  if (data_checked[1] < 2500) fail($sformatf("only %0d reads checked", data_checked[1]));

  // The same on the largest macro, reads switching only at the second COMMIT
  check_data[2] = 1;
  rb_expect(RB_SRC_LOADER, RB_LOAD, 2, 0, fix[2], RB_OK);
  rb_expect(RB_SRC_LOADER, RB_LOAD, 2, 0, word_of('{0, 77, -1, 64}, '{5, 1000}), RB_OK);
  col_stuck1[2][143] = 1'b0;
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 2, 143, '0, RB_OK);
  rb_expect(RB_SRC_LOADER, RB_COMMIT, 2, 0, '0, RB_OK);
  traffic(2, 500, 40, 0);
  traffic(2, 500, 30, 1);
  rb_expect(RB_SRC_LOADER, RB_COMMIT, 2, 0, '0, RB_OK);
  col_stuck1[2][143] = 1'b1;
  traffic(2, 2000, 30, 0);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("voted_register_upset");
  check_data[2]   = 1;
  data_checked[2] = 0;
  fork
    traffic(2, 1500, 40, 0);
    begin
      wait_cycles(100);
      upset(1, 64'h0000_0000_0000_00FF, 1'b1);
      wait_cycles(1);
      if (!copies_agree()) fail("copy b not corrected after one cycle");
      wait_cycles(100);
      upset(0, 64'h0001_0000_0001_0100, 1'b1);
      wait_cycles(1);
      if (!copies_agree()) fail("copy a not corrected");
      wait_cycles(100);
      upset(2, 64'h3FFF_FFFF_FFFF_FFFF, 1'b1);
      wait_cycles(1);
      if (!copies_agree()) fail("copy c not corrected");
      wait_cycles(100);
      upset(3, '0, 1'b1);
      wait_cycles(1);
      if (!copies_agree()) fail("modified copy not corrected");
      wait_cycles(100);
      upset(4, 64'hFF, 1'b1);
      wait_cycles(1);
      if (!copies_agree()) fail("spare state copy not corrected");

      // An upset in the cycle a READ executes is reported
      fork
        rb_op(RB_SRC_REGS, RB_READ, 2, 0, '0, answer);
        begin
          @(negedge clk iff wrap_req_valid[2]);
          upset(1, 64'h10, 1'b0);
        end
      join
      if (!answer.disagree) fail("READ did not report the disagreeing copies");
      if (answer.word != ref_word[2]) fail("READ returned an upset word");
    end
  join
  if (data_checked[2] < 300) fail("too few reads checked");
  end_case();

  // -------------------------------------------------------------------------
  begin_case("bist_raw_parallel");
  for (int m = 0; m < M; m++) fails_seen[m] = 0;
  bist_pass(4'b1001, 1'b1, BG_CHECKERBOARD, 1'b0, 1'b1, 264, 1'b1);
  bist_pass(4'b1001, 1'b1, BG_CHECKERBOARD, 1'b0, 1'b0, 264, 1'b1);
  if (fails_seen[3] == 0) fail("raw pass found no fail on macro 3");
  if (fails_seen[0] != 0) fail("raw pass failed on fault-free macro 0");
  @(negedge clk);
  bist_clear[3] = 1'b1;
  @(negedge clk);
  bist_clear[3] = 1'b0;
  wait_cycles(2);
  if (bist_sticky[3]) fail("sticky not cleared");
  bist_pass(4'b1001, 1'b1, BG_ROW_STRIPE, 1'b1, 1'b1, 264, 1'b0);
  bist_pass(4'b1001, 1'b1, BG_ROW_STRIPE, 1'b1, 1'b0, 264, 1'b0);
  bist_pass(4'b1001, 1'b1, BG_COL_STRIPE, 1'b0, 1'b1, 264, 1'b0);
  bist_pass(4'b1001, 1'b1, BG_COL_STRIPE, 1'b0, 1'b0, 264, 1'b0);
  bist_release();
  end_case();

  begin_case("bist_repaired");
  clear_faults(3);
  col_stuck1[3][33] = 1'b1;
  col_stuck0[3][1]  = 1'b1;
  stick_row(3, 2, raw_word_t'(3) << 20);
  rb_expect(RB_SRC_LOADER, RB_LOAD, 3, 0, fix[3], RB_OK);
  fails_seen[3] = 0;
  bist_pass(4'b1000, 1'b0, BG_CHECKERBOARD, 1'b1, 1'b1, 256, 1'b1);
  bist_pass(4'b1000, 1'b0, BG_CHECKERBOARD, 1'b1, 1'b0, 256, 1'b1);
  bist_pass(4'b1000, 1'b0, BG_SOLID, 1'b1, 1'b1, 300, 1'b0);
  bist_pass(4'b1000, 1'b0, BG_SOLID, 1'b1, 1'b0, 300, 1'b0);
  if (fails_seen[3] != 0) fail("repaired pass failed with every fault repaired");
  col_stuck0[3][50] = 1'b1;
  bist_pass(4'b1000, 1'b0, BG_SOLID, 1'b1, 1'b0, 256, 1'b0);
  if (fails_seen[3] != 256)
    fail($sformatf("%0d fails for a stuck IO, expected 256", fails_seen[3]));
  bist_release();
  clear_faults(3);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("ecc_events");
  ecc_pulse(1, 2, 5);
  ecc_pulse(1, 3, 4);
  ecc_pulse(1, 3, 50);
  @(negedge clk);
  ecc_phys_ready[1] = 1'b1;
  @(negedge clk);
  ecc_phys_ready[1] = 1'b0;
  ecc_pulse(1, 3, 7);
  ecc_pulse(0, 5, 6);
  ecc_pulse(2, 16383, 143);
  @(negedge clk);
  ecc_phys_ready[1] = 1'b1;
  ecc_event[1] = '{valid: 1'b1, addr: 14'd9, bit_index: 8'd38};
  @(negedge clk);
  ecc_event[1] = '{valid: 1'b1, addr: 14'd10, bit_index: 8'd0};
  @(negedge clk);
  ecc_event[1] = '0;
  ecc_phys_ready[1] = 1'b0;
  for (int i = 0; i < 300; i++) begin
    ecc_event[1] = '{valid: 1'b1, addr: 14'(i), bit_index: 8'(i % 39)};
    @(negedge clk);
  end
  ecc_event[1] = '0;
  wait_cycles(2);
  if (ecc_lost[1] != 8'hFF) fail("lost count did not saturate");
  end_case();

  // -------------------------------------------------------------------------
  begin_case("bus_round_robin");
  for (int m = 0; m < M; m++) check_data[m] = 0;
  fork
    for (int i = 0; i < 30; i++) begin
      cpn_rb_rsp_t a;
      rb_op(RB_SRC_LOADER, RB_READ, i % (M + 2), 0, '0, a);
    end
    for (int i = 0; i < 30; i++) begin
      cpn_rb_rsp_t a;
      rb_op(RB_SRC_BIRA, RB_WRITE, (i * 3) % M, 0, word_of('{i % 8}, no_list), a);
    end
    for (int i = 0; i < 30; i++) begin
      cpn_rb_rsp_t a;
      rb_op(RB_SRC_SOFT, RB_ADD_COLUMN, i % M, i % 9, '0, a);
    end
    for (int i = 0; i < 30; i++) begin
      cpn_rb_rsp_t a;
      rb_op(RB_SRC_REGS, RB_READ, (i * 5) % (M + 1), 0, '0, a);
    end
    send_repair('{0, 1, 2, 3, 4, 0, 1, 2, 3, 0}, '{'0, '0, '0, '0, '0, '1, '1, '1, '1, '0}, 1'b1,
                20);
  join
  expect_ack(9, 1, 20);
  end_case();

  // -------------------------------------------------------------------------
  begin_case("reset_mid_traffic");
  // Repairs change under this traffic, so only the steering itself is checked
  for (int m = 0; m < M; m++) begin
    clear_faults(m);
    check_data[m] = 0;
  end
  fork
    traffic(0, 100000, 50, 0);
    traffic(1, 100000, 50, 0);
    traffic(2, 100000, 50, 0);
    traffic(3, 100000, 50, 0);
    send_repair('{0, 1, 2, 3, 0, 1, 2, 3}, '{fix[0], fix[1], fix[2], fix[3], '1, '1, '1, '1}, 1'b1,
                30);
    begin
      // Keep every testbench source busy, then pull reset under it
      bit took[RB_SOURCES];
      for (int s = 0; s < RB_SOURCES; s++) took[s] = 1;
      for (int i = 0; i < 40 && rst_n; i++) begin
        @(negedge clk);
        for (int s = 0; s < RB_SOURCES; s++) begin
          if (s != int'(RB_SRC_PACKET) && took[s]) begin
            tb_src_valid[s] = 1'b1;
            tb_src_req[s] = '{
                op: cpn_rb_op_e'($urandom_range(5)),
                src: cpn_rb_src_e'(s),
                macro: MACRO_W'($urandom_range(M)),
                io: IO_INDEX_W'($urandom_range(9)),
                word: word_of('{$urandom_range(7)}, no_list)
            };
          end
        end
        if (i == 37) begin
          rst_n = 1'b0;
          stop_traffic = 1;
        end
        @(posedge clk);
        for (int s = 0; s < RB_SOURCES; s++) took[s] = tb_src_valid[s] && src_ready[s];
      end
    end
  join
  @(negedge clk);
  for (int s = 0; s < RB_SOURCES; s++) tb_src_valid[s] = 1'b0;
  for (int m = 0; m < M; m++) func_req[m] = '0;
  repair_ready = 1'b0;
  stop_traffic = 0;
  wait_cycles(2);
  for (int m = 0; m < M; m++) begin
    if (repair_word[m] != '0) fail($sformatf("macro %0d repair word not cleared by reset", m));
    if (bist_sticky[m] || ecc_phys_valid[m] || ecc_lost[m] != 0) fail("wrapper state not reset");
  end
  if (pkt_ready || ack_valid) fail("writer not idle in reset");

  // A request waiting at release is granted one cycle later, and a
  // functional write in the first cycle is kept
  check_data[0] = 1;
  data_checked[0] = 0;
  tb_src_req[RB_SRC_LOADER] = '{
      op: RB_LOAD,
      src: RB_SRC_LOADER,
      macro: 9'd1,
      io: '0,
      word: word_of('{3}, no_list)
  };
  tb_src_valid[RB_SRC_LOADER] = 1'b1;
  func_req[0] = '{en: 1'b1, we: 1'b1, addr: 14'd5, wdata: 144'hA5};
  rst_n = 1'b1;
  @(posedge clk);
  if (src_ready[RB_SRC_LOADER]) fail("granted in the first cycle after reset");
  @(negedge clk);
  func_req[0] = '{en: 1'b1, we: 1'b0, addr: 14'd5, wdata: '0};
  do @(posedge clk); while (!src_ready[RB_SRC_LOADER]);
  @(negedge clk);
  tb_src_valid[RB_SRC_LOADER] = 1'b0;
  func_req[0] = '0;
  while (rsp_log[RB_SRC_LOADER].size() == 0) @(negedge clk);
  answer = rsp_log[RB_SRC_LOADER].pop_front();
  if (answer.status != RB_OK || answer.modified) fail("first LOAD after reset");
  if (data_checked[0] != 1) fail("first-cycle write was not read back");
  repair_ready = 1'b1;
  send_repair('{2, 7}, '{fix[2], fix[3]}, 1'b0, 31);
  expect_ack(1, 1, 31);
  if (repair_word[2] != fix[2] || repair_word[1] != word_of('{3}, no_list))
    fail("writes after reset");
  end_case();

  // -------------------------------------------------------------------------
  begin_case("duplicate_and_foreign_fields");
  repair_ready = 1'b1;
  for (int m = 0; m < M; m++) begin
    clear_faults(m);
    check_data[m] = 0;
  end

  // Two spare columns and two spare rows naming the same IO and row
  rb_expect(RB_SRC_LOADER, RB_LOAD, 3, 0, word_of('{5, 5, -1, -1}, '{9, 9}), RB_OK);
  col_stuck1[3][72+1] = 1'b1;
  stick_row(3, 64 + 1, '1);
  col_stuck0[3][5] = 1'b1;
  set_hot(3, '{9, 8});

  // Fields outside the geometry steer nothing
  begin
    cpn_repair_word_t foreign = word_of('{200, -1, 3, 4}, '{2, 3});
    rb_expect(RB_SRC_LOADER, RB_LOAD, 0, 0, foreign, RB_OK);
  end
  rb_expect(RB_SRC_LOADER, RB_LOAD, 1, 0, word_of('{-1, -1}, '{130, 12}), RB_OK);
  for (int m = 0; m < M; m++) begin
    if (m != 2) begin
      lmem[m].delete();
      check_data[m]   = 1;
      data_checked[m] = 0;
    end
  end
  fork
    begin
      fill(0);
      traffic(0, 1500, 40, 0);
    end
    begin
      fill(1);
      traffic(1, 1500, 40, 0);
    end
    begin
      fill(3);
      traffic(3, 1500, 40, 0);
    end
  join
  if (data_checked[3] < 300) fail("too few reads checked on macro 3");

  // A BIST operation with both write and read set is a write
  bist_sel[0] = 1'b1;
  bist_raw[0] = 1'b1;
  for (int addr = 0; addr < 8; addr++) begin
    @(negedge clk);
    bist_op[0] = '{
        valid: 1'b1,
        we: 1'b1,
        re: 1'b1,
        addr: RAW_ADDR_W'(addr),
        bg: BG_SOLID,
        polarity: 1'b1
    };
  end
  @(negedge clk);
  bist_op[0] = '0;
  bist_release();
  end_case();

  // -------------------------------------------------------------------------
  begin_case("restore_under_bist_and_spare_flags");
  clear_faults(1);
  check_data[1] = 0;
  rb_expect(RB_SRC_LOADER, RB_LOAD, 1, 0, '0, RB_OK);

  // A RESTORE during an MBIST run changes nothing, and the next one applies
  bist_sel[1] = 1'b1;
  begin
    cpn_rb_rsp_t answer;
    cpn_repair_word_t image = word_of('{9, -1}, '{300, -1});
    rb_op(RB_SRC_LOADER, RB_RESTORE, 1, 0, image, answer);
    if (answer.status != RB_ALREADY || answer.word != '0 || answer.modified)
      fail("RESTORE under MBIST was applied or answered RB_OK");
    bist_release();
    rb_op(RB_SRC_LOADER, RB_RESTORE, 1, 0, image, answer);
    if (answer.status != RB_OK || answer.word != image) fail("RESTORE after MBIST not applied");
  end

  // The READ answer carries the pending and aged bits of a new spare
  rb_expect(RB_SRC_LOADER, RB_LOAD, 1, 0, '0, RB_OK);
  rb_expect(RB_SRC_SOFT, RB_ADD_COLUMN, 1, 17, '0, RB_OK);
  begin
    cpn_rb_rsp_t answer;
    rb_op(RB_SRC_REGS, RB_READ, 1, 0, '0, answer);
    if (answer.pending != 4'b0001 || answer.aged != 4'b0000) fail("pending not in READ answer");
    rb_expect(RB_SRC_LOADER, RB_COMMIT, 1, 0, '0, RB_OK);
    rb_op(RB_SRC_REGS, RB_READ, 1, 0, '0, answer);
    if (answer.pending != 4'b0001 || answer.aged != 4'b0001) fail("aged not in READ answer");
  end

  // Events for IO 17 around the COMMIT that switches its reads are dropped and counted
  fork
    rb_expect(RB_SRC_LOADER, RB_COMMIT, 1, 0, '0, RB_OK);
    for (int i = 0; i < 40; i++) begin
      ecc_event[1] = '{valid: 1'b1, addr: 14'(i), bit_index: 8'd17};
      ecc_phys_ready[1] = 1'b1;
      @(negedge clk);
    end
  join
  ecc_event[1] = '0;
  ecc_phys_ready[1] = 1'b0;
  wait_cycles(4);
  end_case();
endtask
