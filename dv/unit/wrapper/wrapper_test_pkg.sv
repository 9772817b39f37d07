// Sequences and checks of the core wrapper testbench

// Only rtl/ is counted, so the testbench carries no coverage points
/* verilator coverage_off */

package wrapper_test_pkg;
  import cpn_pkg::WIR_W;
  import cpn_pkg::WIR_LOAD_CYCLES;
  import wrapper_ref_pkg::*;

  localparam int MAX_REPORTS = 12;

  // Runs every case on one wrapper through its pins, compares every output with
  // the model twice a cycle and reports a PASS or FAIL line per case
  class wrapper_test;
    string                        name;
    int                           I;
    int                           O;
    int                           OC;
    int                           C;
    int                           CC;
    int                           M;
    int                           W;
    int                           L;
    functional_bits_t             safe_inputs;
    functional_bits_t             safe_outputs;
    virtual wrapper_pins_if       pins_if;

    wrapper_ref                   model;
    stimulus_random               rng;
    wrapper_inputs_t              pins;

    string                        case_name;
    int                           case_errors;
    int                           errors;
    int                           reports;
    longint                       cycle;
    longint                       compares;

    // Outputs seen before the last rising edge
    logic                         seen_wso;
    channel_bits_t                seen_wp_so;
    functional_bits_t             seen_core_in;
    functional_bits_t             seen_func_out;

    // Upset of one WIR copy asked for the next cycle, and the wrapper-side
    // errors counted when the case began
    int                           upset_copy;
    bit                     [3:0] upset_value;
    int                           upsets;
    int                           upset_errors_before;

    // Cycle-by-cycle pin trace for a failure report, from +trace=NAME, and a
    // suffix of the case names that tells the simulators apart, from +tag=
    bit                           trace;
    string                        tag;

    // Checks start at the first reset, because the wrapper's flops start random
    bit                           settled;

    // Opcode the testbench last loaded, which the next load must read back, and
    // whether a WIR update outside a load has made it stale
    bit                     [3:0] last_loaded;
    bit                           last_loaded_known;
    bit                           in_load;

    // Cycles and WBR events seen under each decoded instruction, and unlisted loads
    int                           cycles_under        [8];
    int                           shifts_under        [8];
    int                           captures_under      [8];
    int                           updates_under       [8];
    int                           unlisted_loads;
    int                           resets_seen;

    // Instruction orders of the directed cases
    bit                     [3:0] serial_order        [3];
    bit                     [3:0] test_order          [5];

    function new(string name, int inputs, int outputs, int chains, int wbr_chains,
                 functional_bits_t safe_inputs, functional_bits_t safe_outputs,
                 virtual wrapper_pins_if pins_if);
      this.name = name;
      I = inputs;
      O = outputs;
      OC = (O > 0) ? O : 1;
      C = chains;
      CC = (C > 0) ? C : 1;
      M = wbr_chains;
      W = C + M;
      L = I + O;
      this.safe_inputs = safe_inputs;
      this.safe_outputs = safe_outputs;
      this.pins_if = pins_if;
      model = new(I, O, C, M, safe_inputs, safe_outputs);
      rng = new(64'(L * 131 + W * 7 + I));
      pins = '{default: '0};
      pins.wrstn = 1'b1;
      apply();
      serial_order = '{OP_WS_PRELOAD, OP_WS_EXTEST, OP_WS_INTEST};
      test_order = '{OP_WS_EXTEST, OP_WP_INTEST, OP_WS_INTEST, OP_WP_EXTEST, OP_WS_PRELOAD};
      errors = 0;
      cycle = 0;
      compares = 0;
      unlisted_loads = 0;
      resets_seen = 0;
      upsets = 0;
      upset_copy = 0;
      upset_value = '0;
      last_loaded = OP_WS_BYPASS;
      last_loaded_known = 1'b1;
      in_load = 1'b0;
      settled = 1'b0;
      begin
        string traced;
        trace = $value$plusargs("trace=%s", traced) && traced == name;
      end
      if (!$value$plusargs("tag=%s", tag)) tag = "";
    endfunction

    function channel_bits_t channel_mask(int width);
      return channel_bits_t'((64'(1) << width) - 1);
    endfunction

    function functional_bits_t functional_mask(int width);
      functional_bits_t mask = '0;
      for (int b = 0; b < width; b++) mask[b] = 1'b1;
      return mask;
    endfunction

    function string instruction_now();
      return opcode_name(model.instruction());
    endfunction

    function void fail(string what);
      case_errors++;
      errors++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("ERROR wrapper_%s_%s: cycle %0d under %s (WIR update 0x%0h): %s", name, case_name,
                 cycle, instruction_now(), model.wir_update, what);
      end
    endfunction

    // Copy the pins into the wrapper's inputs
    function void apply();
      pins_if.wrstn = pins.wrstn;
      pins_if.wsi = pins.wsi;
      pins_if.select_wir = pins.select_wir;
      pins_if.shift_wr = pins.shift_wr;
      pins_if.capture_wr = pins.capture_wr;
      pins_if.update_wr = pins.update_wr;
      pins_if.wp_si = pins.wp_si;
      pins_if.wp_shift = pins.wp_shift;
      pins_if.wp_capture = pins.wp_capture;
      pins_if.wp_ce = pins.wp_ce;
      pins_if.core_so = pins.core_so;
      pins_if.func_in = pins.func_in;
      pins_if.core_out = pins.core_out;
      pins_if.upset_copy = upset_copy;
      pins_if.upset_value = upset_value;
    endfunction

    function void compare_bit(string port, int index, logic seen, bit expected);
      if (seen !== logic'(expected))
        fail($sformatf("%s[%0d] is %b, model expects %b", port, index, seen, expected));
    endfunction

    // Compare every output of the wrapper with the model
    function void check(string where);
      wrapper_outputs_t expected;
      if (!settled) return;
      expected = model.evaluate(pins);
      compares++;
      if (expected.wso_known && pins_if.wso !== logic'(expected.wso))
        fail($sformatf("%s: wso is %b, model expects %b", where, pins_if.wso, expected.wso));
      for (int c = 0; c < W; c++)
      if (expected.wp_so_known[c])
        compare_bit({where, ": wp_so"}, c, pins_if.wp_so[c], expected.wp_so[c]);
      for (int c = 0; c < CC; c++) begin
        compare_bit({where, ": core_si"}, c, pins_if.core_si[c], expected.core_si[c]);
        compare_bit({where, ": core_ce"}, c, pins_if.core_ce[c], expected.core_ce[c]);
      end
      compare_bit({where, ": core_shift"}, 0, pins_if.core_shift, expected.core_shift);
      compare_bit({where, ": core_capture"}, 0, pins_if.core_capture, expected.core_capture);
      for (int i = 0; i < I; i++)
      if (expected.core_in_known[i])
        compare_bit({where, ": core_in"}, i, pins_if.core_in[i], expected.core_in[i]);
      for (int o = 0; o < OC; o++)
      if (expected.func_out_known[o])
        compare_bit({where, ": func_out"}, o, pins_if.func_out[o], expected.func_out[o]);
    endfunction

    // One clock cycle with the pins as set, from a falling edge to the next. The
    // outputs are compared before the rising edge and again after it. wrstn can
    // fall one nanosecond after the falling edge and rise three nanoseconds after
    // it, away from the rising edge, and the outputs are compared after each.
    task run_cycle_wrstn(bit fall, bit rise);
      bit [3:0] op;
      apply();
      if (upset_copy != 0) upsets++;
      upset_copy = 0;
      #1;
      if (fall) begin
        pins.wrstn = 1'b0;
        pins_if.wrstn = 1'b0;
        #0.5;
        settled = 1'b1;
        model.reset();
        last_loaded = OP_WS_BYPASS;
        last_loaded_known = 1'b1;
        resets_seen++;
        check("wrstn just asserted");
      end
      #1;
      check("before the edge");
      if (rise) begin
        pins.wrstn = 1'b1;
        pins_if.wrstn = 1'b1;
        #0.5;
        check("wrstn just released");
      end
      seen_wso = pins_if.wso;
      seen_wp_so = pins_if.wp_so;
      seen_core_in = pins_if.core_in;
      seen_func_out = pins_if.func_out;
      op = model.instruction();
      if (trace) begin
        $write("trace %s %0d %s: wrstn %b select_wir %b shift_wr %b capture_wr %b update_wr %b",
               name, cycle, opcode_name(op), pins.wrstn, pins.select_wir, pins.shift_wr,
               pins.capture_wr, pins.update_wr);
        $write(" wsi %b wso %b wp_shift %b wp_capture %b wp_ce %h wp_si %h wp_so %h", pins.wsi,
               pins_if.wso, pins.wp_shift, pins.wp_capture, pins.wp_ce & channel_mask(W),
               pins.wp_si & channel_mask(W), pins_if.wp_so & channel_mask(W));
        $display(" func_in %h core_out %h core_in %h func_out %h", pins.func_in & functional_mask(I
                 ), pins.core_out & functional_mask(OC), pins_if.core_in & functional_mask(I),
                 pins_if.func_out & functional_mask(OC));
      end
      @(posedge pins_if.clk);
      model.clock(pins);
      if (pins.wrstn && pins.select_wir && pins.update_wr && !in_load) last_loaded_known = 1'b0;
      cycle++;
      cycles_under[op[2:0]]++;
      if (model.wbr_shifted) shifts_under[op[2:0]]++;
      if (model.wbr_captured) captures_under[op[2:0]]++;
      if (model.wbr_updated) updates_under[op[2:0]]++;
      #1;
      check("after the edge");
      @(negedge pins_if.clk);
    endtask

    task run_cycle();
      run_cycle_wrstn(1'b0, 1'b0);
    endtask

    // ---------------------------------------------------------------------------
    // Pin settings
    // ---------------------------------------------------------------------------

    function void randomize_data();
      pins.wsi = rng.chance(50);
      pins.wp_si = rng.channel_bits();
      pins.core_so = rng.channel_bits();
      pins.func_in = rng.functional_bits();
      pins.core_out = rng.functional_bits();
    endfunction

    function void quiet_strobes();
      pins.select_wir = 1'b0;
      pins.shift_wr = 1'b0;
      pins.capture_wr = 1'b0;
      pins.update_wr = 1'b0;
      pins.wp_shift = 1'b0;
      pins.wp_capture = 1'b0;
      pins.wp_ce = '0;
    endfunction

    // Random WPP strobes, with no WBR shift in the same cycle as a WBR capture,
    // whose outcome the specification leaves open
    function void random_wpp_strobes();
      pins.wp_shift = rng.chance(50);
      pins.wp_capture = rng.chance(30);
      pins.wp_ce = rng.chance(40) ? '1 : rng.channel_bits();
      if (is_parallel(model.instruction()) && pins.capture_wr && !pins.select_wir)
        pins.wp_shift = 1'b0;
    endfunction

    // At most one WSP strobe, with select_wir as given
    function void random_wsp_strobe(bit select, int quiet_percent);
      pins.select_wir = select;
      pins.shift_wr   = 1'b0;
      pins.capture_wr = 1'b0;
      pins.update_wr  = 1'b0;
      if (!rng.chance(quiet_percent)) begin
        case (rng.below(
            4
        ))
          0, 1: pins.shift_wr = 1'b1;
          2: pins.capture_wr = 1'b1;
          default: pins.update_wr = 1'b1;
        endcase
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Sequences
    // ---------------------------------------------------------------------------

    // Reset asserted and released away from the rising edge and held over the
    // given edges, at least one, with random strobes. The fabric's reset net is
    // released by a synchronizer, so it never pulses between two edges.
    task reset_wrapper(int cycles);
      for (int k = 0; k <= cycles; k++) begin
        randomize_data();
        random_wsp_strobe(rng.chance(50), 30);
        random_wpp_strobes();
        if (k == cycles) quiet_strobes();
        run_cycle_wrstn(k == 0, k == cycles);
      end
    endtask

    // The host's WIR load: capture, four shifts, update. The readback of the
    // shifts must give the opcode loaded before, independently of the model.
    task load_wir(bit [3:0] opcode);
      bit [3:0] readback;
      in_load = 1'b1;
      for (int step = 0; step < WIR_LOAD_CYCLES; step++) begin
        randomize_data();
        quiet_strobes();
        pins.select_wir = 1'b1;
        pins.capture_wr = step == 0;
        pins.shift_wr   = step >= 1 && step <= WIR_W;
        pins.update_wr  = step == WIR_W + 1;
        random_wpp_strobes();
        if (pins.shift_wr) pins.wsi = opcode[step-1];
        run_cycle();
        if (step >= 1 && step <= WIR_W) readback[step-1] = seen_wso;
      end
      in_load = 1'b0;
      if (last_loaded_known && readback !== last_loaded)
        fail($sformatf("WIR readback 0x%0h, the opcode loaded last was 0x%0h", readback, last_loaded
             ));
      last_loaded = opcode;
      last_loaded_known = 1'b1;
      if (!(opcode inside {[0 : 7]})) unlisted_loads++;
      if (model.wir_update != opcode) fail($sformatf("model did not take opcode 0x%0h", opcode));
      quiet_strobes();
    endtask

    // Functional cycles with random data and quiet strobes
    task quiet_cycles(int cycles);
      repeat (cycles) begin
        randomize_data();
        quiet_strobes();
        run_cycle();
      end
    endtask

    // Cycles of random strobes on both ports outside the WIR
    task random_strobe_cycles(int cycles);
      repeat (cycles) begin
        randomize_data();
        random_wsp_strobe(1'b0, 40);
        random_wpp_strobes();
        run_cycle();
      end
    endtask

    // Shift the whole WBR serially, checking that what leaves is what entered
    // one length before when the WBR held the same bits, and return the bits
    // shifted in and out
    task serial_shift(input bit in_bits[], output bit out_bits[]);
      out_bits = new[in_bits.size()];
      foreach (in_bits[j]) begin
        randomize_data();
        quiet_strobes();
        pins.shift_wr = 1'b1;
        pins.wsi = in_bits[j];
        run_cycle();
        out_bits[j] = seen_wso;
      end
      quiet_strobes();
    endtask

    // One strobe cycle of the WSP with select_wir low
    task wsp_strobe(bit capture, bit update);
      randomize_data();
      quiet_strobes();
      pins.capture_wr = capture;
      pins.update_wr  = update;
      run_cycle();
    endtask

    function bit capture_expected(int position, bit [3:0] op, bit update_bits[],
                                  wrapper_inputs_t at_capture);
      if (position >= I) return at_capture.core_out[position-I];
      if (is_intest(op)) return update_bits[position];
      return at_capture.func_in[position];
    endfunction

    // Serial instruction: shift a pattern in and check it comes back, update and
    // check the held paths, capture and check every cell's source
    task serial_pattern(bit [3:0] op);
      bit stimulus[];
      bit first_out[];
      bit response[];
      bit again[];
      bit stimulus_held[];
      wrapper_inputs_t at_capture;

      stimulus = new[L];
      foreach (stimulus[j]) stimulus[j] = rng.chance(50);
      serial_shift(stimulus, first_out);

      // Shift the same bits through once more: the second pass returns the first
      serial_shift(stimulus, again);
      foreach (again[j])
        if (again[j] !== stimulus[j])
          fail($sformatf(
               "serial shift %0d returned %b, shifted in %b one WBR length before",
               j,
               again[j],
               stimulus[j]
               ));

      // Update and check the paths that hold the update stage
      wsp_strobe(1'b0, 1'b1);
      for (int k = 0; k < 3; k++) begin
        randomize_data();
        run_cycle();
        for (int i = 0; i < I; i++) begin
          logic want;
          want = is_intest(op) ? stimulus[i] : (is_extest(op) ? safe_inputs[i] : pins.func_in[i]);
          if (seen_core_in[i] !== want)
            fail($sformatf("core_in[%0d] is %b after update, expected %b", i, seen_core_in[i], want
                 ));
        end
        for (int o = 0; o < O; o++) begin
          logic want;
          want = is_extest(op) ?
              stimulus[I+o] : (is_intest(op) ? safe_outputs[o] : pins.core_out[o]);
          if (seen_func_out[o] !== want)
            fail($sformatf(
                 "func_out[%0d] is %b after update, expected %b", o, seen_func_out[o], want));
        end
      end

      // Capture and shift the response out
      stimulus_held = stimulus;
      randomize_data();
      quiet_strobes();
      pins.capture_wr = 1'b1;
      at_capture = pins;
      run_cycle();
      foreach (stimulus[j]) stimulus[j] = rng.chance(50);
      serial_shift(stimulus, response);
      foreach (response[j]) begin
        bit want;
        want = capture_expected(j, op, stimulus_held, at_capture);
        if (response[j] !== want)
          fail($sformatf("cell %0d captured %b, expected %b", j, response[j], want));
      end
    endtask

    // Parallel shift of the WBR chains, all chains enabled, for the longest chain's
    // length; returns the bits that left each chain
    task parallel_shift(input bit in_bits[][], output bit out_bits[][]);
      int longest;
      longest  = model.longest_chain();
      out_bits = new[M];
      foreach (out_bits[c]) out_bits[c] = new[longest];
      for (int j = 0; j < longest; j++) begin
        randomize_data();
        quiet_strobes();
        pins.wp_shift = 1'b1;
        pins.wp_ce = rng.channel_bits();
        pins.wp_capture = rng.chance(30);
        for (int c = 0; c < M; c++) begin
          pins.wp_ce[C+c] = 1'b1;
          pins.wp_si[C+c] = in_bits[c][j];
        end
        run_cycle();
        for (int c = 0; c < M; c++) out_bits[c][j] = seen_wp_so[C+c];
      end
      quiet_strobes();
    endtask

    // Parallel instruction: the same steps on the WBR chains, with a pass of
    // random chain enables checked by the model alone
    task parallel_pattern(bit [3:0] op);
      bit stimulus[][];
      bit again[][];
      bit response[][];
      bit cells[];
      wrapper_inputs_t at_capture;
      int longest;

      longest  = model.longest_chain();
      stimulus = new[M];
      foreach (stimulus[c]) begin
        stimulus[c] = new[longest];
        for (int j = 0; j < longest; j++) stimulus[c][j] = rng.chance(50);
      end
      parallel_shift(stimulus, again);
      parallel_shift(stimulus, again);

      // Bits that a chain of the given length shifted in, by cell, and what it
      // returns: a shorter chain returns its own shifts one length late
      cells = new[L];
      for (int c = 0; c < M; c++) begin
        int first = model.chain_first[c];
        int chain_cells = model.chain_length[c];
        for (int k = 0; k < chain_cells; k++) cells[first+k] = stimulus[c][longest-chain_cells+k];
        for (int j = 0; j < longest; j++) begin
          bit want;
          want = (j < chain_cells) ? stimulus[c][longest-chain_cells+j] : stimulus[c][j-chain_cells];
          if (again[c][j] !== want)
            fail($sformatf(
                 "WBR chain %0d shift %0d returned %b, expected %b", c, j, again[c][j], want));
        end
      end

      // Update and check the held paths
      wsp_strobe(1'b0, 1'b1);
      for (int k = 0; k < 3; k++) begin
        randomize_data();
        run_cycle();
        for (int i = 0; i < I; i++) begin
          logic want;
          want = is_intest(op) ? cells[i] : safe_inputs[i];
          if (seen_core_in[i] !== want)
            fail($sformatf("core_in[%0d] is %b after update, expected %b", i, seen_core_in[i], want
                 ));
        end
        for (int o = 0; o < O; o++) begin
          logic want;
          want = is_extest(op) ? cells[I+o] : safe_outputs[o];
          if (seen_func_out[o] !== want)
            fail($sformatf(
                 "func_out[%0d] is %b after update, expected %b", o, seen_func_out[o], want));
        end
      end

      // Capture and shift out, chain by chain
      randomize_data();
      quiet_strobes();
      pins.capture_wr = 1'b1;
      at_capture = pins;
      run_cycle();
      parallel_shift(stimulus, response);
      for (int c = 0; c < M; c++) begin
        int first = model.chain_first[c];
        for (int k = 0; k < model.chain_length[c]; k++) begin
          bit want;
          want = capture_expected(first + k, op, cells, at_capture);
          if (response[c][k] !== want)
            fail($sformatf(
                 "cell %0d (chain %0d) captured %b, expected %b", first + k, c, response[c][k], want
                 ));
        end
      end

      // Shifts with random chain enables, checked by the model
      repeat (2 * longest) begin
        randomize_data();
        quiet_strobes();
        pins.wp_shift = rng.chance(80);
        pins.wp_ce = rng.channel_bits();
        run_cycle();
      end
    endtask

    // Held instruction: functional paths hold the expected values and do not
    // move, whatever the strobes do
    task held_cycles(bit [3:0] op, bit update_bits[], int cycles);
      repeat (cycles) begin
        randomize_data();
        random_wsp_strobe(1'b0, 20);
        random_wpp_strobes();
        run_cycle();
        for (int i = 0; i < I; i++) begin
          logic want;
          want = (op == OP_WS_CLAMP) ? update_bits[i] : safe_inputs[i];
          if (seen_core_in[i] !== want)
            fail($sformatf(
                 "core_in[%0d] is %b under %s, expected %b",
                 i,
                 seen_core_in[i],
                 opcode_name(
                     op
                 ),
                 want
                 ));
        end
        for (int o = 0; o < O; o++) begin
          logic want;
          want = (op == OP_WS_CLAMP) ? update_bits[I+o] : safe_outputs[o];
          if (seen_func_out[o] !== want)
            fail($sformatf(
                 "func_out[%0d] is %b under %s, expected %b",
                 o,
                 seen_func_out[o],
                 opcode_name(
                     op
                 ),
                 want
                 ));
        end
      end
    endtask

    // ---------------------------------------------------------------------------
    // Cases
    // ---------------------------------------------------------------------------

    task begin_case(string title);
      case_name = title;
      case_errors = 0;
      reports = 0;
      upset_errors_before = pins_if.upset_errors;
      $display("wrapper_%s: case %s from cycle %0d", name, title, cycle);
    endtask

    task end_case();
      if (pins_if.upset_errors != upset_errors_before)
        fail($sformatf("%0d upsets not corrected", pins_if.upset_errors - upset_errors_before));
      if (case_errors == 0) $display("PASS wrapper_%s_%s%s", name, case_name, tag);
      else $display("FAIL wrapper_%s_%s%s (%0d errors)", name, case_name, tag, case_errors);
    endtask

    // Paths after reset: WS_BYPASS, the update stage at the safe values
    task case_reset();
      begin_case("reset");
      reset_wrapper(3);
      random_strobe_cycles(40);
      load_wir(OP_WS_CLAMP);
      held_cycles(OP_WS_CLAMP, safe_cells(), 10);
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    function bit_array_t safe_cells();
      bit_array_t cells = new[L];
      for (int i = 0; i < I; i++) cells[i] = safe_inputs[i];
      for (int o = 0; o < O; o++) cells[I+o] = safe_outputs[o];
      return cells;
    endfunction

    // Every opcode: load, readback on the next load, paths and strobe gating
    task case_instructions();
      bit [3:0] order[OPCODES];
      begin_case("instructions");
      foreach (order[k]) order[k] = 4'(k);
      for (int k = OPCODES - 1; k > 0; k--) begin
        int other = rng.below(k + 1);
        bit [3:0] held = order[k];
        order[k] = order[other];
        order[other] = held;
      end
      foreach (order[k]) begin
        load_wir(order[k]);
        quiet_cycles(3);
        random_strobe_cycles(30);
      end
      load_wir(OP_WS_BYPASS);
      load_wir(4'hF);
      load_wir(4'h8);
      random_strobe_cycles(10);
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    task case_serial();
      begin_case("serial");
      foreach (serial_order[k]) begin
        load_wir(serial_order[k]);
        serial_pattern(serial_order[k]);
        serial_pattern(serial_order[k]);
      end
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    task case_parallel();
      begin_case("parallel");
      load_wir(OP_WP_EXTEST);
      parallel_pattern(OP_WP_EXTEST);
      parallel_pattern(OP_WP_EXTEST);
      load_wir(OP_WP_INTEST);
      parallel_pattern(OP_WP_INTEST);
      parallel_pattern(OP_WP_INTEST);
      load_wir(OP_WP_EXTEST);
      parallel_pattern(OP_WP_EXTEST);
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    // WS_PRELOAD then WS_CLAMP and WS_SAFE: held values through shifts
    task case_held();
      bit stimulus[];
      bit out_bits[];
      begin_case("held");
      load_wir(OP_WS_PRELOAD);
      stimulus = new[L];
      foreach (stimulus[j]) stimulus[j] = rng.chance(50);
      serial_shift(stimulus, out_bits);
      wsp_strobe(1'b0, 1'b1);
      load_wir(OP_WS_CLAMP);
      held_cycles(OP_WS_CLAMP, stimulus, 60);
      load_wir(OP_WS_SAFE);
      held_cycles(OP_WS_SAFE, stimulus, 60);
      load_wir(OP_WS_CLAMP);
      held_cycles(OP_WS_CLAMP, stimulus, 20);
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    // Resets in the middle of a pattern and of a WIR load
    task case_reset_mid();
      bit stimulus[];
      bit out_bits[];
      begin_case("reset_mid");
      foreach (test_order[k]) begin
        load_wir(test_order[k]);
        stimulus = new[L];
        foreach (stimulus[j]) stimulus[j] = rng.chance(50);
        if (is_serial(test_order[k])) serial_shift(stimulus, out_bits);
        else random_strobe_cycles(L);
        wsp_strobe(1'b0, 1'b1);
        stimulus = new[(L + 1) / 2];
        foreach (stimulus[j]) stimulus[j] = rng.chance(50);
        if (is_serial(test_order[k])) serial_shift(stimulus, out_bits);
        else random_strobe_cycles(stimulus.size());
        reset_wrapper(1 + rng.below(3));
        quiet_cycles(2);
        // The WIR reads back WS_BYPASS and the update stage holds the safe values
        load_wir(OP_WS_CLAMP);
        held_cycles(OP_WS_CLAMP, safe_cells(), 5);
        load_wir(test_order[k]);
        if (is_serial(test_order[k])) begin
          stimulus = new[L];
          foreach (stimulus[j]) stimulus[j] = rng.chance(50);
          serial_shift(stimulus, out_bits);
        end else begin
          random_strobe_cycles(2 * L);
        end
      end

      // Reset in the middle of a WIR load leaves WS_BYPASS
      for (int step = 1; step < WIR_LOAD_CYCLES; step++) begin
        load_wir(OP_WS_SAFE);
        for (int k = 0; k < step; k++) begin
          randomize_data();
          quiet_strobes();
          pins.select_wir = 1'b1;
          pins.capture_wr = k == 0;
          pins.shift_wr   = k >= 1 && k <= WIR_W;
          run_cycle();
        end
        reset_wrapper(1);
        load_wir(OP_WS_BYPASS);
      end

      // Reset held across edges with every strobe toggling
      load_wir(OP_WP_INTEST);
      reset_wrapper(12);
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    // Every wrong value in every WIR copy under every listed instruction: the
    // outputs do not move, the copy is voted back at the next edge and the next
    // load reads back the instruction
    task case_upset();
      begin_case("upset");
      for (int op = 0; op < 8; op++) begin
        load_wir(4'(op));
        for (int copy = 1; copy <= 3; copy++) begin
          for (int value = 0; value < OPCODES; value++) begin
            if (value == op) continue;
            randomize_data();
            random_wsp_strobe(1'b0, 50);
            random_wpp_strobes();
            upset_copy  = copy;
            upset_value = 4'(value);
            run_cycle();

            // Leave one edge without an upset, because the wrapper's own
            // assertion takes two upsets in consecutive cycles as one that
            // was not corrected
            randomize_data();
            random_wsp_strobe(1'b0, 50);
            random_wpp_strobes();
            run_cycle();
          end
        end
      end
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    // Random operation on a fixed seed
    task case_random(int seed, int cycles_to_run);
      longint stop;
      begin_case($sformatf("random_%0d", seed));
      rng = new(64'(seed) * 64'h1_0000_0001 + 64'(L * 131 + W * 7 + I));
      reset_wrapper(2);
      stop = cycle + cycles_to_run;
      while (cycle < stop) begin
        int choice;
        choice = rng.below(100);
        if (choice < 12) begin
          bit [3:0] opcode;
          opcode = rng.chance(80) ? 4'(rng.below(8)) : 4'(rng.below(16));
          load_wir(opcode);
        end else if (choice < 16) begin
          // Any strobe with the WIR selected, not only the host's load sequence
          repeat (1 + rng.below(
              6
          )) begin
            randomize_data();
            random_wsp_strobe(1'b1, 20);
            random_wpp_strobes();
            run_cycle();
          end
        end else if (choice < 55) begin
          repeat (1 + rng.below(
              2 * L
          )) begin
            randomize_data();
            random_wsp_strobe(1'b0, 20);
            pins.wp_shift = 1'b0;
            pins.wp_capture = rng.chance(20);
            pins.wp_ce = rng.channel_bits();
            run_cycle();
          end
        end else if (choice < 92) begin
          repeat (1 + rng.below(
              2 * model.longest_chain() + 2
          )) begin
            randomize_data();
            random_wsp_strobe(1'b0, 70);
            random_wpp_strobes();
            run_cycle();
          end
        end else if (choice < 97) begin
          quiet_cycles(1 + rng.below(4));
        end else if (choice < 99) begin
          // An upset in one WIR copy while the strobes run
          randomize_data();
          random_wsp_strobe(1'b0, 30);
          random_wpp_strobes();
          upset_copy  = 1 + rng.below(3);
          upset_value = 4'(rng.below(OPCODES));
          run_cycle();
          quiet_cycles(1);
        end else begin
          reset_wrapper(1 + rng.below(3));
        end
      end
      load_wir(OP_WS_BYPASS);
      end_case();
    endtask

    // Every instruction met, and every WBR event under every test instruction
    task case_reach();
      begin_case("reach");
      for (int op = 0; op < 8; op++) begin
        if (cycles_under[op] == 0) fail($sformatf("no cycle under %s", opcode_name(4'(op))));
        if (is_test(4'(op))) begin
          if (shifts_under[op] == 0) fail($sformatf("no WBR shift under %s", opcode_name(4'(op))));
          if (captures_under[op] == 0)
            fail($sformatf("no WBR capture under %s", opcode_name(4'(op))));
          if (updates_under[op] == 0)
            fail($sformatf("no WBR update under %s", opcode_name(4'(op))));
        end
      end
      if (unlisted_loads == 0) fail("no unlisted opcode loaded");
      if (resets_seen < 3) fail("fewer than three resets");
      if (upsets < 3 * 15 * 8) fail("fewer WIR upsets than the upset case gives");
      $display("wrapper_%s: %0d cycles, %0d compares, %0d unlisted loads, %0d resets, %0d upsets",
               name, cycle, compares, unlisted_loads, resets_seen, upsets);
      end_case();
    endtask

    // Every case, with the random case once per seed
    task run(int seeds[$], int random_cycles);
      $display(
          "wrapper_%s: I = %0d, O = %0d, chains = %0d, M = %0d, WBR chains of %0d to %0d cells",
          name, I, O, C, M, model.chain_length[M-1], model.chain_length[0]);
      // Power-on: the fabric's reset net is low before the first edge
      #0.5;
      pins.wrstn = 1'b0;
      apply();
      settled = 1'b1;
      model.reset();
      last_loaded = OP_WS_BYPASS;
      last_loaded_known = 1'b1;
      resets_seen++;
      @(negedge pins_if.clk);
      case_reset();
      case_instructions();
      case_serial();
      case_parallel();
      case_held();
      case_reset_mid();
      case_upset();
      foreach (seeds[k]) case_random(seeds[k], random_cycles);
      case_reach();
    endtask
  endclass

endpackage
