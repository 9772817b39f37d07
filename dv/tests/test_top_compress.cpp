// Test compression tests at the top

#include <algorithm>

#include "compress_util.h"
#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::compress_test;

namespace {

const int INPUT_CHOICES[4] = {1, 2, 4, 8};

// Checks every care bit of a cube in the pin-side chains after the pattern
int check_cares(Harness& h, int node, int length, const std::vector<CareBit>& cube) {
  int wrong = 0;
  for (const CareBit& care : cube) {
    const std::vector<uint8_t> chain = h.scan().loaded_chain(node, care.channel);
    const int cell = length - 1 - care.shift;
    if (cell >= static_cast<int>(chain.size()) || chain[cell] != care.value) {
      if (wrong++ < 4)
        h.fail("host %d: care bit of shift %d channel %d is %d in cell %d of a %zu-bit chain, "
               "expected %d",
               node, care.shift, care.channel,
               cell < static_cast<int>(chain.size()) ? chain[cell] : -1, cell, chain.size(),
               care.value);
    }
  }
  return wrong;
}

// Solves a cube with the model's encoder and checks the inputs against the specification's
// own expansion before they are sent
std::optional<std::vector<uint32_t>> encode_checked(Harness& h, int d, int channels, int length,
                                                    const std::vector<CareBit>& cube) {
  auto inputs = encode_cube(d, length, cube, h.rng());
  if (!h.check(inputs.has_value(), "d = %d: no inputs for a consistent cube of %zu care bits", d,
               cube.size()))
    return std::nullopt;
  h.check(static_cast<int>(inputs->size()) == 32 / d + length,
          "d = %d: the encoder gave %zu used frames, expected %d", d, inputs->size(), 32 / d + length);
  const std::vector<uint32_t> scan_in = spec_expand(d, channels, *inputs);
  int missed = 0;
  for (const CareBit& care : cube)
    if (care.shift >= static_cast<int>(scan_in.size()) ||
        ((scan_in[care.shift] >> care.channel) & 1) != static_cast<uint32_t>(care.value))
      ++missed;
  h.check(missed == 0, "d = %d: the encoder's inputs miss %d of %zu care bits in the specification's "
          "expansion", d, missed, cube.size());
  return inputs;
}

// The model's expansion of the last pattern against the specification's
void check_generator(Harness& h, ScanSession& scan, int node, const NodeConfig& record) {
  const std::vector<uint32_t> expected = spec_expand(record.inputs, 32, scan.gen.last_inputs(node));
  const uint32_t width = low_mask(std::min(record.channels, h.cfg().channels));
  // With P below L_k the generator makes only the last P shifts
  const std::vector<uint32_t>& got = scan.gen.last_scan_in(node);
  const size_t made = std::min<size_t>(expected.size(), scan.gen.config().frames);
  bool same = got.size() == made;
  for (size_t j = 0; same && j < got.size(); ++j)
    same = got[j] == (expected[expected.size() - made + j] & width);
  h.check(same, "host %d: the generator's scan_in differs from the specification's expansion", node);
}

}  // namespace

// Care bits at d = 1, 2, 4 and 8: dense at shift 0, sparse later, solved over GF(2) and found
// in the chains; the ranks and the compactor table first
CPN_TEST(compress_care_bits) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int channels = h.cfg().channels;

  h.info("warm-up and phase shifter ranks, compactor table");
  for (int d : INPUT_CHOICES) {
    h.check(warmup_rank(d) == 32, "model: warm-up rank %d at d = %d", warmup_rank(d), d);
    h.check(spec_warmup_rank(d) == 32, "specification: warm-up rank %d at d = %d",
            spec_warmup_rank(d), d);
  }
  h.check(phase_shifter_rank() == 32, "model: phase shifter rank %d", phase_shifter_rank());
  h.check(spec_phase_shifter_rank() == 32, "specification: phase shifter rank %d",
          spec_phase_shifter_rank());
  h.check(compactor_rows_ok(), "model: compactor rows not three ones each and distinct");
  int fan_in[8] = {};
  for (int c = 0; c < 32; ++c) {
    h.check(COMPACTOR_ROWS[c] == SPEC_COMPACTOR_ROWS[c], "compactor row %d: model %02x, table %02x", c,
            COMPACTOR_ROWS[c], SPEC_COMPACTOR_ROWS[c]);
    h.check(__builtin_popcount(SPEC_COMPACTOR_ROWS[c]) == 3, "row %d has %d ones", c,
            __builtin_popcount(SPEC_COMPACTOR_ROWS[c]));
    for (int e = 0; e < c; ++e)
      h.check(SPEC_COMPACTOR_ROWS[c] != SPEC_COMPACTOR_ROWS[e], "rows %d and %d are equal", e, c);
    for (int o = 0; o < 8; ++o) fan_in[o] += (SPEC_COMPACTOR_ROWS[c] >> o) & 1;
  }
  for (int o = 0; o < 8; ++o) h.check(fan_in[o] == 12, "output %d takes %d channels", o, fan_in[o]);

  // Chains as long as L_k, so shift j lands in cell L_k - 1 - j of every chain
  const int lengths[4] = {24, 23, 12, 5};
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, lengths[k]);
  for (int round = 0; round < 4; ++round) {
    const bool compare = round % 2 == 1;
    std::vector<std::pair<int, NodeConfig>> records;
    for (int k = 0; k < nodes; ++k)
      records.push_back({k, compressed_node(channels, 0, lengths[k], 1 + static_cast<int>(h.random(16)),
                                            INPUT_CHOICES[(k + round) % 4], compare,
                                            static_cast<uint32_t>(h.random(1ull << 32)))});
    const int frame_bits = pack_slots(records);
    const int frames = frames_needed(records) + round;
    scan.configure(frames, frame_bits, records, true, round == 0);

    // Solve one cube per host
    std::vector<std::vector<CareBit>> cubes(nodes);
    for (int k = 0; k < nodes; ++k) {
      const NodeConfig& record = records[k].second;
      cubes[k] = random_cube(h, record.inputs, channels, record.length, 0.3);
      auto inputs = encode_checked(h, record.inputs, channels, record.length, cubes[k]);
      if (inputs) scan.gen.set_compressed_inputs(k, *inputs);
      h.info("round %d host %d: d = %d, L = %d, %zu care bits", round, k, record.inputs,
             record.length, cubes[k].size());
    }
    scan.add_patterns(1, compare ? 0.02 : 0.0, 0.1);
    for (int k = 0; k < nodes; ++k) check_generator(h, scan, k, records[k].second);
    scan.send_stream(0);
    scan.finish(60000);

    // Every care bit in the chains, and every loaded cell against the expansion
    for (int k = 0; k < nodes; ++k) {
      h.check(check_cares(h, k, records[k].second.length, cubes[k]) == 0, "round %d host %d: care bits missed",
              round, k);
      check_loaded(h, scan.gen, k, records[k].second, "care bits");
    }
  }
  h.info("%lu shifts and %lu FAIL_LOG packets checked", static_cast<unsigned long>(h.scan().shifts_seen()),
         static_cast<unsigned long>(h.scan().fail_logs_seen()));
}

// Compressed and uncompressed hosts in one pattern with chains differing by one bit, and
// hosts switched between modes as the active set changes
CPN_TEST(compress_mixed_sets) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int channels = h.cfg().channels;

  // Mode of each host per set: 0 inactive, -1 uncompressed, d compressed
  const int plan[6][4] = {{4, -1, 1, 0}, {-1, 8, 0, 2}, {2, 0, -1, 8},
                          {0, 1, 4, -1}, {8, 2, -1, 1}, {-1, -1, 2, 0}};
  for (int set = 0; set < 6; ++set) {
    const int base = 6 + static_cast<int>(h.random(10));
    std::vector<std::pair<int, NodeConfig>> records;
    std::string modes;
    for (int k = 0; k < nodes; ++k) {
      const int mode = plan[set][k];
      modes += mode == 0 ? " off" : mode < 0 ? " plain" : " d" + std::to_string(mode);
      if (mode == 0) continue;
      const int length = base - static_cast<int>(records.size() % 2);
      const int width = 1 + static_cast<int>(h.random(channels));
      const bool compare = h.chance(0.8);
      const int capture = 1 + static_cast<int>(h.random(16));
      const uint32_t ce = static_cast<uint32_t>(h.random(1ull << 32));
      records.push_back({k, mode < 0 ? ScanSession::node(width, 0, length, capture, compare, ce)
                                     : compressed_node(width, 0, length, capture, mode, compare, ce)});
      for (int c = 0; c < channels; ++c) scan.set_chain(k, c, std::max(1, length - (c % 2)));
    }
    const int frame_bits = pack_slots(records);
    const int frames = frames_needed(records) + static_cast<int>(h.random(3));
    h.info("set %d:%s, P = %d, F = %d", set, modes.c_str(), frames, frame_bits);
    scan.configure(frames, frame_bits, records, true, h.chance(0.5));
    scan.add_patterns(2 + static_cast<int>(h.random(2)), 0.02, 0.1);
    scan.send_stream(0);

    // Switch the first host's mode alone, with a CONFIG that names only it
    if (set % 2 == 1 && !records.empty()) {
      NodeConfig switched = records[0].second;
      switched.compressed = !switched.compressed;
      switched.inputs = INPUT_CHOICES[h.random(4)];
      switched.slot_offset = frame_bits;
      const int wider = frame_bits + switched.slot_bits();
      const int longer = std::max(frames, switched.warmup() + switched.length);
      h.info("set %d: host %d switched to %s alone, P = %d, F = %d", set, records[0].first,
             switched.compressed ? "compressed" : "uncompressed", longer, wider);
      scan.configure(longer, wider, {{records[0].first, switched}}, false, false);
      scan.add_patterns(2, 0.02, 0.1);
      scan.send_stream(0);
    }

    // Chains change only once the set's patterns are through
    scan.finish(100000);
  }

  // Every shift of a compressed host failing, past the log depth
  const int overflow_host = static_cast<int>(h.random(nodes));
  std::vector<std::pair<int, NodeConfig>> records = {
      {overflow_host, compressed_node(channels, 0, 20, 2, 4, true)}};
  scan.set_all_chains(overflow_host, 20);
  scan.configure(frames_needed(records), pack_slots(records), records, true, false);
  h.info("host %d compressed, every shift failing", overflow_host);
  scan.gen.set_node_mismatch(overflow_host, 1.0);
  scan.add_patterns(2, 0.0, 0.0);
  scan.gen.set_node_mismatch(overflow_host, 0.0);
  scan.send_stream(0);
  scan.finish(100000);
  h.info("%lu shifts, %lu capture windows and %lu FAIL_LOG packets checked",
         static_cast<unsigned long>(h.scan().shifts_seen()),
         static_cast<unsigned long>(h.scan().windows_seen()),
         static_cast<unsigned long>(h.scan().fail_logs_seen()));
}

// One channel and every channel of the core, and L_k = 1, at d = 1 and 8
CPN_TEST(compress_widths) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int channels = h.cfg().channels;
  struct Host {
    int width, length, inputs;
  };
  const Host rounds[3][4] = {
      {{1, 1, 1}, {1, 7, 8}, {channels, 1, 8}, {channels, 9, 1}},
      {{channels, 1, 1}, {1, 1, 8}, {1, 12, 1}, {channels, 2, 2}},
      {{channels, 6, 8}, {channels, 1, 4}, {1, 3, 2}, {1, 1, 1}},
  };
  for (int round = 0; round < 3; ++round) {
    const bool compare = round != 1;
    std::vector<std::pair<int, NodeConfig>> records;
    for (int k = 0; k < nodes; ++k) {
      const Host& host = rounds[round][k];
      scan.set_all_chains(k, host.length);
      records.push_back({k, compressed_node(host.width, 0, host.length, 1 + static_cast<int>(h.random(16)),
                                            host.inputs, compare,
                                            static_cast<uint32_t>(h.random(1ull << 32)))});
    }
    const int frame_bits = pack_slots(records);
    const int frames = frames_needed(records);
    scan.configure(frames, frame_bits, records, true, false);

    // Every channel cared at shift 0
    std::vector<std::vector<CareBit>> cubes(nodes);
    for (int k = 0; k < nodes; ++k) {
      const NodeConfig& record = records[k].second;
      for (int c = 0; c < record.channels; ++c)
        cubes[k].push_back({0, c, static_cast<int>(h.random(2))});
      auto inputs = encode_checked(h, record.inputs, record.channels, record.length, cubes[k]);
      if (inputs) scan.gen.set_compressed_inputs(k, *inputs);
      h.info("round %d host %d: w = %d, L = %d, d = %d", round, k, record.channels, record.length,
             record.inputs);
    }
    scan.add_patterns(1, compare ? 0.05 : 0.0, 0.1);
    for (int k = 0; k < nodes; ++k) check_generator(h, scan, k, records[k].second);
    scan.send_stream(0);
    scan.finish(60000);
    for (int k = 0; k < nodes; ++k) {
      h.check(check_cares(h, k, records[k].second.length, cubes[k]) == 0, "round %d host %d: care bits missed",
              round, k);
      check_loaded(h, scan.gen, k, records[k].second, "widths");
    }

    // A few random patterns in the same configuration
    scan.add_patterns(3, compare ? 0.05 : 0.0, 0.1);
    scan.send_stream(0);
    scan.finish(60000);
  }
}

// I_k + L_k above P: the host takes every frame as if the pattern began with I_k + L_k - P
// more frames of zero inputs, also with P at most L_k; beside it, a compressed slot past F
// and w_k above the core's channels
CPN_TEST(compress_config_error) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int channels = h.cfg().channels;
  struct Case {
    const char* name;
    int frames;
    int length;
    int inputs;
  };
  const Case cases[] = {
      {"I + L above P, warm-up cut short", 20, 10, 1},
      {"P below L, no warm-up frame", 6, 10, 2},
      {"I + L one above P", 12, 9, 8},
  };
  for (const Case& c : cases) {
    h.info("%s: P = %d, L = %d, d = %d", c.name, c.frames, c.length, c.inputs);
    std::vector<std::pair<int, NodeConfig>> records;
    scan.set_all_chains(0, c.length);
    records.push_back({0, compressed_node(channels, 0, c.length, 2, c.inputs, true)});
    if (nodes > 1) {
      scan.set_all_chains(1, std::min(c.length, c.frames));
      records.push_back({1, ScanSession::node(channels, 0, std::min(c.length, c.frames), 3, true)});
    }
    if (nodes > 2) {
      scan.set_all_chains(2, 4);
      records.push_back({2, compressed_node(std::min(32, channels + 2), 0, 4, 1, 1, true)});
    }
    int frame_bits = pack_slots(records);
    if (nodes > 3) {
      // Slot past the end of the frame: no step, shift or compare, but a capture window
      scan.set_all_chains(3, 3);
      NodeConfig past = compressed_node(channels, frame_bits + 5, 3, 4, 4, true);
      records.push_back({3, past});
    }
    scan.configure(c.frames, frame_bits, records, true, false);
    scan.add_patterns(3, 0.05, 0.1);
    check_generator(h, scan, 0, records[0].second);
    scan.send_stream(0);
    if (!scan.finish(100000)) h.fail("case '%s' did not finish as the model predicts", c.name);
    check_loaded(h, scan.gen, 0, records[0].second, c.name);
  }
}

// X on one channel masked in every shift while another channel fails, three channels
// failing in one shift, and an error on fully masked outputs that must not be reported
CPN_TEST(compress_x_masking) {
  ScanSession scan(h);
  const int channels = h.cfg().channels;
  const int length = 12;
  const int node = 0;
  if (!h.check(channels >= 4, "the test needs at least four channels")) return;
  const NodeConfig record = compressed_node(channels, 0, length, 1, 2, true);
  std::vector<std::pair<int, NodeConfig>> records = {{node, record}};
  if (h.cfg().num_nodes > 1) {
    records.push_back({1, ScanSession::node(channels, 0, length, 2, true)});
    scan.set_all_chains(1, length);
  }
  scan.set_all_chains(node, length);
  const int frame_bits = pack_slots(records);
  scan.configure(frames_needed(records), frame_bits, records, true, true);
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  scan.finish(100000);
  const std::vector<uint8_t> all_ones(1, 0xFF);

  // Unknown values on one channel with its outputs masked, a capture fault on another
  const int unknown = static_cast<int>(h.random(channels));
  const int failing = (unknown + 1 + static_cast<int>(h.random(channels - 1))) % channels;
  const int shift = 1 + static_cast<int>(h.random(length - 1));
  const uint8_t x_mask = static_cast<uint8_t>(~SPEC_COMPACTOR_ROWS[unknown]);
  h.info("X on channel %d (outputs %02x masked), channel %d failing in shift %d", unknown,
         SPEC_COMPACTOR_ROWS[unknown], failing, shift);
  h.responses().clear();
  h.scan().set_unknown_channel(node, unknown, h.random(1ull << 40));
  scan.stream = compressed_pattern(h, scan, node, record, {x_mask});
  fault_next_unload(h, scan.gen, node, length, failing, shift);
  scan.send_stream(0);
  std::vector<uint32_t> words = compressed_pattern(h, scan, node, record, {x_mask});
  scan.stream = words;
  scan.send_stream(0);
  scan.finish(100000);
  {
    const uint8_t outputs = SPEC_COMPACTOR_ROWS[failing] & x_mask;
    const uint32_t word_b = outputs | static_cast<uint32_t>(x_mask) << 8;
    const auto entries = fail_log_entries(h, node);
    h.check(entries.size() == 1, "%zu FAIL_LOG entries of host %d, expected one", entries.size(), node);
    if (!entries.empty())
      h.check((entries[0].word_a & 0x3FFFFF) ==
                      (static_cast<uint32_t>(shift) | static_cast<uint32_t>(__builtin_ctz(outputs)) << 16 |
                       1u << 21) &&
                  entries[0].word_b == word_b,
              "entry %08x %08x, expected shift %d output %d compacted, word b %08x",
              entries[0].word_a, entries[0].word_b, shift, __builtin_ctz(outputs), word_b);
  }
  h.scan().set_unknown_channel(node, -1, 0);
  h.scan().clear_core_faults(node);
  scan.sync_cores();

  // Three channels failing in one shift, every output compared
  int three[3] = {0, 1, 2};
  for (int a = 0; a < channels; ++a)
    for (int b = a + 1; b < channels; ++b)
      for (int c = b + 1; c < channels; ++c)
        for (int e = 0; e < channels; ++e)
          if (e != a && e != b && e != c &&
              (SPEC_COMPACTOR_ROWS[a] ^ SPEC_COMPACTOR_ROWS[b] ^ SPEC_COMPACTOR_ROWS[c]) ==
                  SPEC_COMPACTOR_ROWS[e]) {
            three[0] = a, three[1] = b, three[2] = c;
          }
  const uint8_t three_xor =
      SPEC_COMPACTOR_ROWS[three[0]] ^ SPEC_COMPACTOR_ROWS[three[1]] ^ SPEC_COMPACTOR_ROWS[three[2]];
  const int alias = static_cast<int>(std::find(SPEC_COMPACTOR_ROWS, SPEC_COMPACTOR_ROWS + channels, three_xor) -
                                     SPEC_COMPACTOR_ROWS);
  h.info("channels %d, %d and %d failing in shift %d: outputs %02x%s", three[0], three[1], three[2],
         shift, three_xor,
         alias < channels ? (", the row of channel " + std::to_string(alias)).c_str()
                          : ", no row of a channel");
  h.responses().clear();
  scan.stream = compressed_pattern(h, scan, node, record, all_ones);
  for (int channel : three) fault_next_unload(h, scan.gen, node, length, channel, shift);
  scan.send_stream(0);
  scan.stream = compressed_pattern(h, scan, node, record, all_ones);
  scan.send_stream(0);
  scan.finish(100000);
  {
    const uint32_t word_b = three_xor | 0xFF00u;
    const auto entries = fail_log_entries(h, node);
    h.check(entries.size() == 1 && (entries[0].word_a & 0xFFFF) == static_cast<uint32_t>(shift) &&
                ((entries[0].word_a >> 16) & 0x1F) == static_cast<uint32_t>(__builtin_ctz(three_xor)) &&
                ((entries[0].word_a >> 21) & 1) && entries[0].word_b == word_b,
            "three failing channels: %zu entries, first %08x %08x, expected shift %d, word b %08x",
            entries.size(), entries.empty() ? 0 : entries[0].word_a,
            entries.empty() ? 0 : entries[0].word_b, shift, word_b);
  }
  h.scan().clear_core_faults(node);
  scan.sync_cores();

  // A failing channel whose three outputs are masked in that shift only
  h.sender().queue(control(2));
  const int hidden = static_cast<int>(h.random(channels));
  std::vector<uint8_t> masks(length, 0xFF);
  masks[shift] = static_cast<uint8_t>(~SPEC_COMPACTOR_ROWS[hidden]);
  h.info("channel %d failing in shift %d with its outputs %02x masked", hidden, shift,
         SPEC_COMPACTOR_ROWS[hidden]);
  scan.stream = compressed_pattern(h, scan, node, record, all_ones);
  fault_next_unload(h, scan.gen, node, length, hidden, shift);
  scan.send_stream(0);
  h.responses().clear();
  scan.stream = compressed_pattern(h, scan, node, record, masks);
  scan.send_stream(0);
  scan.finish(100000);
  h.check(fail_log_entries(h, node).empty(), "a fail on masked outputs was logged");
  auto status = h.request_status(50000);
  if (status) h.check(!((*status)[0] & 1u << node), "sticky fail of host %d set by masked outputs", node);
  h.scan().clear_core_faults(node);
  scan.finish(100000);
}
