// Repair hooks of the top testbench

  import "DPI-C" function void cpn_repair_poll(
    output int force_macro,
    output bit [REPAIR_BITS-1:0] force_word
  );
  import "DPI-C" function void cpn_repair_ecc_count(input int events);

  int               repair_force_macro = -1;
  cpn_repair_word_t repair_force_word;

  // Count ECC events at the ports and take any forced repair word
  always @(posedge clk) begin
    int ecc_events;
    bit [REPAIR_BITS-1:0] force_bits;
    ecc_events = 0;
    for (int m = 0; m < MACROS; m++) begin
      if (ecc_event[m].valid === 1'b1) ecc_events++;
    end
    cpn_repair_ecc_count(ecc_events);
    cpn_repair_poll(repair_force_macro, force_bits);
    repair_force_word = cpn_repair_word_t'(force_bits);
  end

  // Write all three copies of one repair word for a quarter cycle from the falling
  // edge. Each copy then reloads the forced majority, so the change persists. The
  // wrapper's own assertions are held off for two edges, because a word that changes
  // with no write is exactly the fault being forced.
  for (genvar m = 0; m < MACROS; m++) begin : g_repair_force
    always @(negedge clk) begin
      if (repair_force_macro == m) begin
        $assertoff(0, dut.u_core.g_wrap[m].u_wrap);
        force dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a = repair_force_word;
        force dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b = repair_force_word;
        force dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c = repair_force_word;
        #(CLK_HALF_PS / 2);
        release dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a;
        release dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b;
        release dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c;
        repeat (2) @(posedge clk);
        #1;
        $asserton(0, dut.u_core.g_wrap[m].u_wrap);
      end
    end
  end
