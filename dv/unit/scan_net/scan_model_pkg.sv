// Scan network reference model

package scan_model_pkg;

  localparam int MAX_CH = 32;

  typedef struct {
    bit        active;
    bit        compare;
    int        width;
    int        offset;
    int        length;
    int        capture;
    bit [31:0] ce_mask;
  } host_cfg_t;

  typedef enum {
    EV_SHIFT,
    EV_CAPTURE
  } ev_kind_e;

  // A capture event carries the quiet gap of its pattern in index
  typedef struct {
    ev_kind_e  kind;
    bit [31:0] scan_in;
    bit [31:0] ce;
    int        capture;
    int        pattern;
    int        index;
  } event_t;

  typedef struct {
    int        host;
    int        index;
    int        channel;
    bit [31:0] xor_vector;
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

    function bit [31:0] outputs();
      bit [31:0] value = '0;
      for (int c = 0; c < channels; c++) value[c] = chain[c][chain[c].size()-1];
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

    function new(int nodes, int bus, int channels, int depth);
      this.nodes = nodes;
      this.bus = bus;
      this.channels = channels;
      this.depth = depth;
      host = new[nodes];
      pred = new[nodes];
      sticky = new[nodes];
      events = new[nodes];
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
      return host[k].compare ? 3 * host[k].width : host[k].width;
    endfunction

    // CONFIG payload; the model takes the new configuration at once
    function void config_words(int ids[], host_cfg_t cfgs[], bit clear_others, int p, int f,
                               ref bit [31:0] words[$]);
      bit named[] = new[nodes];
      words.push_back(32'(p - 1) | (32'(clear_others) << 31));
      words.push_back(32'(f));
      foreach (ids[j]) begin
        host_cfg_t c = cfgs[j];
        words.push_back(
            32'(ids[j]) | (32'(c.active) << 8) | (32'(c.compare) << 9) |
                        (32'(c.width - 1) << 10) | (32'(c.offset) << 16));
        words.push_back(32'(c.length - 1) | (32'(c.capture - 1) << 16));
        words.push_back(c.ce_mask);
        if (ids[j] < nodes) begin
          host[ids[j]]  = c;
          named[ids[j]] = 1;
        end
      end
      if (clear_others) foreach (host[k]) if (!named[k]) host[k].active = 0;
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
      foreach (host[k]) if (host[k].active && host[k].capture + 4 > gap) gap = host[k].capture + 4;
      foreach (bits[i]) bits[i] = 1'($urandom_range(0, 1));

      // Choose expect bits from the core's predicted outputs
      for (int k = 0; k < nodes; k++) begin
        if (host[k].active && host[k].compare && slot_fits(k)) begin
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
          if (slot_fits(k)) begin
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
                events[k].push_back('{EV_SHIFT, scan_in & wmask, wmask, 0, pattern, index});
                shift_count++;
                out_bits = pred[k].outputs() & low_mask(channels);
                pred[k].shift(scan_in, wmask);
                difference = (out_bits ^ expect_bits) & mask_bits & wmask;
                if (host[k].compare && difference != 0) begin
                  fails.push_back('{k, index, first_one(difference), difference});
                  sticky[k] = 1;
                  fail_count++;
                end
              end
            end
          end
          if (cut_words < 0) begin
            events[k].push_back('{EV_CAPTURE, 0, host[k].ce_mask & low_mask(channels),
                                host[k].capture, pattern, gap});
            for (int i = 0; i < host[k].capture; i++)
            pred[k].capture(host[k].ce_mask & low_mask(channels));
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
      for (int i = 0; i < count; i++) begin
        bit [31:0] value;
        for (int b = 0; b < 32; b++) value[b] = bits[32*i+b];
        words.push_back(value);
      end
      if (total < 0) $fatal(1, "bad pattern size");
      pattern = (pattern + 1) % 65536;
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
              record.push_back(32'(fails[i].index) | (32'(fails[i].channel) << 16));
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
          packet = new();
          packet.mailbox = route_mailbox;
          packet.words.push_back(32'(pattern));
        end
        foreach (records[r][i]) packet.words.push_back(records[r][i]);
      end
      packet.words[0][16] = 1'b1;
      logs.push_back(packet);
    endfunction
  endclass

endpackage
