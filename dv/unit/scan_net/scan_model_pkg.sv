// Scan network reference model

package scan_model_pkg;
  import tb_prpg_pkg::*;

  localparam int MAX_CH = 32;

  typedef struct {
    bit        active;
    bit        compare;
    int        width;
    int        offset;
    int        length;
    int        capture;
    bit [31:0] ce_mask;
    bit        compressed;
    int        inputs_log2;
    int        instruction;
  } host_cfg_t;

  // Wrapper instruction classes of the specification (Core wrappers)
  function automatic bit wir_test(int opcode);
    return opcode inside {1, 2, 3, 6, 7};
  endfunction

  function automatic bit wir_serial(int opcode);
    return opcode inside {1, 2, 3};
  endfunction

  // A record that breaks a rule of Refusals and resets refuses its CONFIG
  function automatic bit record_refused(host_cfg_t c);
    return c.instruction > 7 || (wir_test(c.instruction) && c.capture == 1) ||
        (wir_serial(c.instruction) && (c.width != 1 || c.compressed));
  endfunction

  typedef enum {
    EV_SHIFT,
    EV_CAPTURE
  } ev_kind_e;

  // A capture event carries the quiet gap of its pattern in index. Events of
  // a logic BIST run have pattern -1 and their cycle in offset, counted from
  // the host's first shift of the run; stream events have offset -1.
  typedef struct {
    ev_kind_e  kind;
    bit [31:0] scan_in;
    bit [31:0] ce;
    int        capture;
    int        pattern;
    int        index;
    int        offset;
  } event_t;

  typedef struct {
    int        host;
    int        index;
    int        channel;
    bit [31:0] xor_vector;
    bit        compacted;
  } fail_t;

  function automatic bit [31:0] low_mask(int width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
  endfunction

  function automatic int first_one(bit [31:0] value);
    for (int i = 0; i < 32; i++) if (value[i]) return i;
    return 0;
  endfunction

  // Behavioral core: one chain per channel, index 0 at the scan-in end
  class core_t;
    int channels;
    bit chain[MAX_CH][$];
    int unknown = -1;

    function new(int channels, int lengths[]);
      this.channels = channels;
      for (int c = 0; c < channels; c++) begin
        chain[c] = {};
        for (int i = 0; i < lengths[c]; i++) chain[c].push_back(1'($urandom_range(0, 1)));
      end
    endfunction

    function core_t clone();
      int lengths[] = new[channels];
      core_t copy;
      for (int c = 0; c < channels; c++) lengths[c] = chain[c].size();
      copy = new(channels, lengths);
      for (int c = 0; c < channels; c++) copy.chain[c] = chain[c];
      return copy;
    endfunction

    // A channel set as unknown shows random values, which a clone does not
    function bit [31:0] outputs();
      bit [31:0] value = '0;
      for (int c = 0; c < channels; c++) value[c] = chain[c][chain[c].size()-1];
      if (unknown >= 0 && unknown < channels) value[unknown] = 1'($urandom_range(0, 1));
      return value;
    endfunction

    function void shift(bit [31:0] scan_in, bit [31:0] ce);
      for (int c = 0; c < channels; c++) begin
        if (ce[c]) begin
          void'(chain[c].pop_back());
          chain[c].push_front(scan_in[c]);
        end
      end
    endfunction

    // Capture function of the behavioral core
    function void capture(bit [31:0] ce);
      for (int c = 0; c < channels; c++) begin
        if (ce[c]) begin
          bit old[$] = chain[c];
          int n = old.size();
          for (int i = 0; i < n; i++)
          chain[c][i] = old[i] ^ old[(i+1)%n] ^ (i % 3 == 0) ^ old[(i+c)%n];
        end
      end
    endfunction
  endclass

  class packet_t;
    bit [31:0] words   [$];
    bit        mailbox;
  endclass

  // Kept result of one host
  typedef struct {
    bit        pass;
    bit        aborted;
    int        patterns;
    bit [31:0] signature;
    bit        signature_known;
  } lbist_result_t;

  // One run of an LBIST packet, with what each named host is predicted to do
  class lbist_run_t;
    int                   patterns;
    int                   hosts            [$];
    bit            [31:0] seed             [$];
    bit            [31:0] misr_mask        [$];
    bit            [31:0] expected         [$];
    lbist_result_t        result           [$];
    core_t                cores_before     [$];
    event_t               run_events       [$] [$];
    bit                   refused;
    bit                   abortable;
    bit                   started;
    bit                   aborted;
    int                   fail_logs_before;
  endclass

  // Expected LBIST_RESULT packet, filled in when it is due
  class lbist_expect_t;
    bit            resend;
    bit            mailbox;
    lbist_run_t    run;
    int            hosts   [$];
    lbist_result_t result  [$];
  endclass

  class net_model_t;
    int nodes;
    int bus;
    int channels;
    int depth;
    host_cfg_t host[];
    core_t pred[];
    int frame_bits;
    int frames;
    int pattern;
    bit route_mailbox;
    bit sticky[];
    event_t events[][$];
    packet_t logs[$];
    int fail_count;
    int shift_count;
    int logs_made;
    lbist_result_t kept[];
    int kept_hosts[$];
    lbist_expect_t lbist_results[$];
    // Outcome of the last CONFIG built: refused, and whether it changed an instruction
    bit last_refused;
    bit last_wir_change;
    // Quiet cycles after the capture marker of every pattern built, and
    // whether a host under a test instruction grew them
    int marker_gaps[$];
    bit marker_grown[$];
    // Opcode each host loaded last, and its wrapper-error flag, for wrappers
    // whose serial output is tied low and so always reads back WS_BYPASS
    int wir_loaded[];
    bit wrapper_error[];

    // Compressed expect choice: outputs whose mask bits are forced clear, and a
    // channel whose errors flip its compactor row in place of random bits
    bit [7:0] masked_outputs;
    int error_channel = -1;
    int injected;

    function new(int nodes, int bus, int channels, int depth);
      this.nodes = nodes;
      this.bus = bus;
      this.channels = channels;
      this.depth = depth;
      host = new[nodes];
      pred = new[nodes];
      sticky = new[nodes];
      wir_loaded = new[nodes];
      wrapper_error = new[nodes];
      events = new[nodes];
      kept = new[nodes];
      foreach (kept[k]) kept[k] = '{default: 0};
      frame_bits = bus;
      frames = 1;
      pattern = 0;
      foreach (host[k]) host[k] = '{default: 0};
    endfunction

    function void attach_core(int k, core_t core);
      pred[k] = core;
    endfunction

    function int pattern_words();
      return (frames * frame_bits + 31) / 32;
    endfunction

    function bit any_active();
      foreach (host[k]) if (host[k].active) return 1;
      return 0;
    endfunction

    function int slot_size(int k);
      if (host[k].compressed) return (1 << host[k].inputs_log2) + (host[k].compare ? 16 : 0);
      return host[k].compare ? 3 * host[k].width : host[k].width;
    endfunction

    // CONFIG payload; the model takes the new configuration at once
    function void config_words(int ids[], host_cfg_t cfgs[], bit clear_others, int p, int f,
                               ref bit [31:0] words[$]);
      bit named[] = new[nodes];
      host_cfg_t next[] = new[nodes];
      foreach (host[k]) next[k] = host[k];
      last_refused = 0;
      last_wir_change = 0;
      words.push_back(32'(p - 1) | (32'(clear_others) << 31));
      words.push_back(32'(f));
      foreach (ids[j]) begin
        host_cfg_t c = cfgs[j];
        words.push_back(
            32'(ids[j]) | (32'(c.active) << 8) | (32'(c.compare) << 9) |
                        (32'(c.width - 1) << 10) | (32'(c.offset) << 16));
        words.push_back(32'(c.length - 1) | (32'(c.capture - 1) << 16) |
                        (32'(c.compressed) << 20) | (32'(c.inputs_log2) << 21) |
                        (32'(c.instruction) << 24));
        words.push_back(c.ce_mask);
        if (record_refused(c)) last_refused = 1;
        if (ids[j] < nodes) begin
          next[ids[j]]  = c;
          named[ids[j]] = 1;
        end
      end
      if (last_refused) return;
      if (clear_others) foreach (next[k]) if (!named[k]) next[k].active = 0;
      foreach (host[k]) begin
        if (next[k].instruction != host[k].instruction) begin
          last_wir_change = 1;
          if (wir_loaded[k] != 0) wrapper_error[k] = 1;
          wir_loaded[k] = next[k].instruction;
        end
        host[k] = next[k];
      end
      frames = p;
      frame_bits = (f < bus) ? bus : f;
    endfunction

    // Build one pattern, predict every host, return its payload words. With
    // cut_words set, only that many words are sent before an abort: a host
    // shifts only on frames whose slot ends inside them, nothing is captured
    // or logged, and the pattern number stays.
    function void make_pattern(int error_permille, int mask_permille, ref bit [31:0] words[$],
                               input int cut_words = -1);
      int total = frames * frame_bits;
      int count = pattern_words();
      bit bits[] = new[count * 32];
      fail_t fails[$];
      int gap = 4;
      bit test_gap = 0;
      foreach (host[k]) if (host[k].active && host[k].capture + 4 > gap) gap = host[k].capture + 4;
      foreach (host[k]) if (host[k].active && wir_test(host[k].instruction)) test_gap = 1;
      if (test_gap) gap += nodes - 1;
      foreach (bits[i]) bits[i] = 1'($urandom_range(0, 1));

      // Choose expect bits from the core's predicted outputs
      for (int k = 0; k < nodes; k++) begin
        if (host[k].active && host[k].compressed && slot_fits(k)) begin
          core_t core = pred[k].clone();
          compressed_frames(k, bits, core, 1'b1, error_permille, mask_permille, -1, fails);
        end else if (host[k].active && host[k].compare && slot_fits(k)) begin
          core_t core = pred[k].clone();
          int w = host[k].width;
          for (int f = 0; f < frames; f++) begin
            if (f >= frames - host[k].length) begin
              int base = f * frame_bits + host[k].offset;
              bit [31:0] scan_in = '0;
              bit [31:0] expected;
              for (int c = 0; c < w; c++) scan_in[c] = bits[base+c];
              expected = core.outputs() & low_mask(channels);
              core.shift(scan_in, low_mask(w) & low_mask(channels));
              for (int c = 0; c < w; c++) begin
                bits[base+w+c]   = expected[c] ^ ($urandom_range(0, 999) < error_permille);
                bits[base+2*w+c] = ($urandom_range(0, 999) < mask_permille);
              end
            end
          end
        end
      end

      // Predict shifts, compares and the capture
      for (int k = 0; k < nodes; k++) begin
        if (host[k].active) begin
          int w = host[k].width;
          bit [31:0] wmask = low_mask(w) & low_mask(channels);
          if (slot_fits(k) && host[k].compressed) begin
            compressed_frames(k, bits, pred[k], 1'b0, 0, 0, cut_words, fails);
          end else if (slot_fits(k)) begin
            for (int f = 0; f < frames; f++) begin
              if (f >= frames - host[k].length &&
                  (cut_words < 0 || f * frame_bits + host[k].offset + slot_size(
                      k
                  ) <= 32 * cut_words)) begin
                int base = f * frame_bits + host[k].offset;
                int index = host[k].length - frames + f;
                bit [31:0] scan_in = '0;
                bit [31:0] expect_bits = '0;
                bit [31:0] mask_bits = '0;
                bit [31:0] out_bits;
                bit [31:0] difference;
                for (int c = 0; c < w; c++) begin
                  scan_in[c] = bits[base+c];
                  if (host[k].compare) begin
                    expect_bits[c] = bits[base+w+c];
                    mask_bits[c]   = bits[base+2*w+c];
                  end
                end
                events[k].push_back('{EV_SHIFT, scan_in & wmask, wmask, 0, pattern, index, -1});
                shift_count++;
                out_bits = pred[k].outputs() & low_mask(channels);
                pred[k].shift(scan_in, wmask);
                difference = (out_bits ^ expect_bits) & mask_bits & wmask;
                if (host[k].compare && difference != 0) begin
                  fails.push_back('{k, index, first_one(difference), difference, 1'b0});
                  sticky[k] = 1;
                  fail_count++;
                end
              end
            end
          end
          // Under a test instruction the core captures one cycle fewer, N - k
          // cycles late, and the next word can reach the host k + 1 - N
          // cycles sooner after its first capture. A capture event carries
          // that delay of its first capture in scan_in.
          if (cut_words < 0) begin
            bit test = wir_test(host[k].instruction);
            int cycles = test ? host[k].capture - 1 : host[k].capture;
            bit [31:0] delay = test ? 32'(nodes - k) : 32'd0;
            events[k].push_back('{EV_CAPTURE, delay, host[k].ce_mask & low_mask(channels), cycles,
                                pattern, test ? gap + k - nodes : gap, -1});
            for (int i = 0; i < cycles; i++) pred[k].capture(host[k].ce_mask & low_mask(channels));
          end
        end
      end

      if (cut_words >= 0) begin
        for (int i = 0; i < cut_words; i++) begin
          bit [31:0] value;
          for (int b = 0; b < 32; b++) value[b] = bits[32*i+b];
          words.push_back(value);
        end
        return;
      end
      add_fail_log(fails);
      marker_gaps.push_back(gap);
      marker_grown.push_back(test_gap);
      for (int i = 0; i < count; i++) begin
        bit [31:0] value;
        for (int b = 0; b < 32; b++) value[b] = bits[32*i+b];
        words.push_back(value);
      end
      if (total < 0) $fatal(1, "bad pattern size");
      pattern = (pattern + 1) % 65536;
    endfunction

    // Walk the used frames of a compressed host. The decompressor is cleared at
    // the first used frame, and frames that would lie before the pattern
    // (I + L above P) step it with zero inputs. With choose set, the expect
    // and mask bits of every shift frame are drawn from the compacted outputs
    // of the core given; otherwise the shifts and compares are predicted and
    // the core is shifted.
    function automatic void compressed_frames(int k, ref bit bits[], input core_t core, bit choose,
                                              int error_permille, int mask_permille,
                                              int cut_words, ref fail_t fails[$]);
      int d = 1 << host[k].inputs_log2;
      int warmup = 32 / d;
      int first_used = frames - warmup - host[k].length;
      int w = host[k].width;
      bit [31:0] wmask = low_mask(w) & low_mask(channels);
      logic [31:0] state = '0;
      for (int u = 0; u < warmup + host[k].length; u++) begin
        int f = first_used + u;
        int base = f * frame_bits + host[k].offset;
        int index = u - warmup;
        logic [7:0] inputs = '0;
        bit [31:0] scan_in;
        bit [31:0] out_bits;
        bit [7:0] outputs;
        bit [7:0] expect_bits;
        bit [7:0] mask_bits;
        bit [7:0] difference;

        // Step the decompressor, with zero inputs before the pattern
        if (f >= 0) for (int i = 0; i < d; i++) inputs[i] = bits[base+i];
        if (f >= 0 && !choose && cut_words >= 0 && base + slot_size(k) > 32 * cut_words) break;
        state = decompress_step(state, inputs, host[k].inputs_log2);
        if (f < 0 || index < 0) continue;

        // Shift j: channels from the phase shifter, scan-out through the compactor
        for (int c = 0; c < 32; c++) scan_in[c] = phase_bit(state, 5'(c));
        scan_in &= wmask;
        out_bits = core.outputs() & low_mask(channels);
        outputs  = compact(out_bits & wmask);
        core.shift(scan_in, wmask);
        if (choose) begin
          if (host[k].compare) begin
            expect_bits = outputs;
            for (int o = 0; o < 8; o++) begin
              if (error_channel < 0) expect_bits[o] ^= ($urandom_range(0, 999) < error_permille);
              mask_bits[o] = ($urandom_range(0, 999) < mask_permille) && !masked_outputs[o];
            end
            if (error_channel >= 0 && $urandom_range(0, 999) < error_permille) begin
              expect_bits ^= COMPACTOR_ROWS[error_channel];
              injected++;
            end
            for (int o = 0; o < 8; o++) begin
              bits[base+d+o]   = expect_bits[o];
              bits[base+d+8+o] = mask_bits[o];
            end
          end
          continue;
        end
        events[k].push_back('{EV_SHIFT, scan_in, wmask, 0, pattern, index, -1});
        shift_count++;
        if (host[k].compare) begin
          for (int o = 0; o < 8; o++) begin
            expect_bits[o] = bits[base+d+o];
            mask_bits[o]   = bits[base+d+8+o];
          end
          difference = (outputs ^ expect_bits) & mask_bits;
          if (difference != 0) begin
            fails.push_back('{k, index, first_one(32'(difference)),
                              32'(difference) | (32'(mask_bits) << 8), 1'b1});
            sticky[k] = 1;
            fail_count++;
          end
        end
      end
    endfunction

    function bit slot_fits(int k);
      return host[k].offset + slot_size(k) <= frame_bits;
    endfunction

    // Cut the pattern's log into FAIL_LOG packets
    function void add_fail_log(fail_t fails[$]);
      bit [31:0] records[$][$];
      int limit = route_mailbox ? 192 : 1024;
      packet_t packet;
      if (fails.size() == 0) return;
      for (int k = 0; k < nodes; k++) begin
        int logged = 0;
        int extra = 0;
        bit [31:0] record[$];
        foreach (fails[i]) begin
          if (fails[i].host == k) begin
            if (logged < depth) begin
              record.push_back(32'(fails[i].index) | (32'(fails[i].channel) << 16) |
                               (32'(fails[i].compacted) << 21));
              record.push_back(fails[i].xor_vector);
              logged++;
            end else if (extra < 65535) begin
              extra++;
            end
          end
        end
        if (logged > 0) begin
          record.push_front(32'(k) | (32'(logged) << 8) | (32'(extra) << 16));
          records.push_back(record);
        end
      end
      packet = new();
      packet.mailbox = route_mailbox;
      packet.words.push_back(32'(pattern));
      foreach (records[r]) begin
        if (packet.words.size() + records[r].size() > limit) begin
          logs.push_back(packet);
          logs_made++;
          packet = new();
          packet.mailbox = route_mailbox;
          packet.words.push_back(32'(pattern));
        end
        foreach (records[r][i]) packet.words.push_back(records[r][i]);
      end
      packet.words[0][16] = 1'b1;
      logs.push_back(packet);
      logs_made++;
    endfunction

    // Run one host's logic BIST on a core: N + 1 shift phases of L shifts
    // with a capture window of C cycles between two idle cycles on each side
    // after every phase but the last. The MISR takes the scan-out of phases
    // 1 to N.
    function automatic void lbist_host(int k, int patterns, bit [31:0] seed, bit [31:0] mask,
                                       core_t core, ref event_t run_events[$],
                                       ref lbist_result_t result);
      int w = host[k].width;
      bit [31:0] wmask = low_mask(w) & low_mask(channels);
      bit [31:0] ce = host[k].ce_mask & low_mask(channels);
      bit [31:0] prpg = seed;
      bit [31:0] misr = 0;
      int offset = 0;
      run_events = {};
      for (int p = 0; p <= patterns; p++) begin
        for (int i = 0; i < host[k].length; i++) begin
          bit [31:0] scan_in = 0;
          bit [31:0] out_bits;
          for (int c = 0; c < w; c++) scan_in[c] = phase_bit(prpg, 5'(c));
          scan_in &= wmask;
          out_bits = core.outputs() & low_mask(channels);
          core.shift(scan_in, wmask);
          run_events.push_back('{EV_SHIFT, scan_in, wmask, 0, -1, p, offset});
          if (p >= 1) misr = misr_step(misr, out_bits & mask & wmask);
          prpg = prpg_step(prpg);
          offset++;
        end
        if (p < patterns) begin
          offset += 2;
          run_events.push_back('{EV_CAPTURE, 0, ce, host[k].capture, -1, host[k].capture + 1, offset
                               });
          for (int i = 0; i < host[k].capture; i++) core.capture(ce);
          offset += host[k].capture + 2;
        end
      end
      result = '{pass: 0, aborted: 0, patterns: patterns, signature: misr, signature_known: 1};
    endfunction

    // Payload of an LBIST packet naming the given hosts, in ascending order.
    // The expected signature comes from the model, flipped where fail is set.
    // The run is predicted here unless the packet is refused or planned to be
    // aborted, in which case the cores are updated when the abort is seen.
    function automatic lbist_run_t lbist_words(int patterns, int hosts[$], bit fail[$], bit refused,
                                               bit abortable, ref bit [31:0] words[$]);
      lbist_run_t run = new();
      bit [63:0] map = 0;
      run.patterns = patterns;
      run.refused = refused;
      run.abortable = abortable;
      run.fail_logs_before = logs_made;
      foreach (hosts[j]) if (hosts[j] < 64) map[hosts[j]] = 1'b1;
      words.push_back(32'(patterns));
      words.push_back(map[31:0]);
      words.push_back(map[63:32]);
      foreach (hosts[j]) begin
        bit [31:0] seed = $urandom();
        bit [31:0] mask = ($urandom_range(0, 3) == 0) ? $urandom() : 32'hFFFF_FFFF;
        bit [31:0] expected = $urandom();
        if (seed == 0) seed = 1;
        if (!refused && hosts[j] < nodes) begin
          lbist_result_t result;
          event_t run_events[$];
          core_t core = pred[hosts[j]].clone();
          lbist_host(hosts[j], patterns, seed, mask, core, run_events, result);
          expected = result.signature ^ (fail[j] ? 32'(1 << $urandom_range(0, 31)) : 0);
          result.pass = !fail[j];
          run.hosts.push_back(hosts[j]);
          run.seed.push_back(seed);
          run.misr_mask.push_back(mask);
          run.expected.push_back(expected);
          run.cores_before.push_back(pred[hosts[j]].clone());
          run.result.push_back(result);
          run.run_events.push_back(run_events);
          if (!abortable) begin
            pred[hosts[j]] = core;
            foreach (run_events[i]) events[hosts[j]].push_back(run_events[i]);
            foreach (run_events[i]) if (run_events[i].kind == EV_SHIFT) shift_count++;
          end
        end
        words.push_back(seed);
        words.push_back(mask);
        words.push_back(expected);
      end
      return run;
    endfunction

    // Take a run as started at its last word: keep its map and results
    function automatic void lbist_accept(lbist_run_t run, bit mailbox);
      lbist_expect_t expect_packet = new();
      kept_hosts = run.hosts;
      foreach (run.hosts[j]) begin
        kept[run.hosts[j]] = run.result[j];
        if (!run.abortable && !run.result[j].pass) sticky[run.hosts[j]] = 1'b1;
      end
      expect_packet.resend = 0;
      expect_packet.mailbox = mailbox;
      expect_packet.run = run;
      lbist_results.push_back(expect_packet);
    endfunction

    // Queue the events of a run planned to be aborted once its START is seen
    function automatic void lbist_start(lbist_run_t run);
      run.started = 1;
      if (!run.abortable) return;
      foreach (run.hosts[j]) begin
        foreach (run.run_events[j][i]) events[run.hosts[j]].push_back(run.run_events[j][i]);
      end
    endfunction

    // Abort a run whose abort marker left the root in cycle abort_cycle. Host
    // k makes no shift or capture cycle from abort_cycle + k + 3 on, and a
    // window open then is cut short. A host whose last cycle of the run comes
    // before that completes its run.
    function automatic void lbist_abort(lbist_run_t run, longint start_cycle, longint abort_cycle);
      run.aborted = 1;
      foreach (run.hosts[j]) begin
        int k = run.hosts[j];
        longint first = start_cycle + k + 3;
        longint cutoff = abort_cycle + k + 3;
        event_t kept_events[$];
        int windows = 0;
        bit cut = !run.started;
        core_t core = run.cores_before[j].clone();
        foreach (run.run_events[j][i]) begin
          event_t ev = run.run_events[j][i];
          longint at = first + ev.offset;
          if (cut || at >= cutoff) begin
            cut = 1;
            break;
          end
          if (ev.kind == EV_CAPTURE && at + ev.capture > cutoff) begin
            ev.capture = int'(cutoff - at);
            cut = 1;
          end
          kept_events.push_back(ev);
          if (ev.kind == EV_SHIFT) begin
            core.shift(ev.scan_in, ev.ce);
            shift_count++;
          end else begin
            for (int c = 0; c < ev.capture; c++) core.capture(ev.ce);
            if (!cut) windows++;
          end
        end

        // Drop the queued events past the cut, which the host has not reached
        if (run.started) begin
          repeat (run.run_events[j].size() - kept_events.size()) void'(events[k].pop_back());
          if (kept_events.size() != 0 && kept_events[$].kind == EV_CAPTURE)
            events[k][events[k].size()-1].capture = kept_events[$].capture;
        end
        pred[k] = core;
        if (cut)
          run.result[j] = '{
              pass: 0,
              aborted: 1,
              patterns: windows,
              signature: 0,
              signature_known: 0
          };
        else if (!run.result[j].pass) sticky[k] = 1'b1;
        kept[k] = run.result[j];
      end
    endfunction

    // A result read sends the kept results as they stand
    function automatic void lbist_read(bit mailbox);
      lbist_expect_t expect_packet = new();
      expect_packet.resend  = 1;
      expect_packet.mailbox = mailbox;
      expect_packet.hosts   = kept_hosts;
      foreach (kept_hosts[j]) expect_packet.result.push_back(kept[kept_hosts[j]]);
      lbist_results.push_back(expect_packet);
    endfunction
  endclass

endpackage
