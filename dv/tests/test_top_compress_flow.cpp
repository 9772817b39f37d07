// Compressed hosts under aborts, resets, upsets, logic BIST and network sizes

#include <algorithm>

#include "compress_util.h"
#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::compress_test;

namespace {

// Hosts 0 to 3 in a mix of modes with chains of L_k, compare on; returns the records
std::vector<std::pair<int, NodeConfig>> configure_mix(Harness& h, ScanSession& scan,
                                                      const int (&inputs)[4], const int (&lengths)[4],
                                                      bool ack_req = false) {
  const int channels = h.cfg().channels;
  std::vector<std::pair<int, NodeConfig>> records;
  for (int k = 0; k < std::min(4, h.cfg().num_nodes); ++k) {
    const int capture = 1 + static_cast<int>(h.random(16));
    const uint32_t ce = static_cast<uint32_t>(h.random(1ull << 32));
    records.push_back({k, inputs[k] ? compressed_node(channels, 0, lengths[k], capture, inputs[k], true, ce)
                                    : ScanSession::node(channels, 0, lengths[k], capture, true, ce)});
    scan.set_all_chains(k, lengths[k]);
  }
  const int frame_bits = pack_slots(records);
  scan.configure(frames_needed(records), frame_bits, records, true, ack_req);
  return records;
}

uint64_t lbist_budget(int patterns, int length) {
  return 30000 + lbist_run_cycles(patterns, length, 16) * 2;
}

}  // namespace

// NET_OWNER changed while a compressed pattern is in its warm-up frames and while it shifts;
// the next pattern starts with a cleared decompressor
CPN_TEST(compress_abort) {
  ScanSession scan(h);
  const int channels = h.cfg().channels;
  const int nodes = std::min(3, h.cfg().num_nodes);
  std::vector<std::pair<int, NodeConfig>> records;
  records.push_back({0, compressed_node(channels, 0, 8, 3, 1, true)});
  if (nodes > 1) records.push_back({1, ScanSession::node(channels, 0, 8, 2, true)});
  if (nodes > 2) records.push_back({2, compressed_node(channels, 0, 6, 1, 4, true)});
  for (const auto& record : records) scan.set_all_chains(record.first, record.second.length);
  const int frame_bits = pack_slots(records);
  const int frames = frames_needed(records);
  scan.configure(frames, frame_bits, records, true, false);
  scan.add_patterns(1, 0.02, 0.0);
  scan.send_stream(0);
  scan.finish(100000);

  // Host 0 warms up in frames 0 to 31 and shifts in 32 to 39; host 2 warms up in 26 to 33
  struct Case {
    const char* name;
    int frames_sent;
  };
  const Case cases[] = {
      {"in the warm-up of host 0", 10},
      {"in the warm-up of hosts 0 and 2", 30},
      {"in the shifts of every host", 36},
  };
  for (const Case& c : cases) {
    scan.add_patterns(1, 0.02, 0.0);
    const std::vector<uint32_t> words = scan.stream;
    const size_t cut = static_cast<size_t>(c.frames_sent) * frame_bits / 32;
    scan.stream.assign(words.begin(), words.begin() + cut);
    h.info("%zu of %zu words of a pattern, then NET_OWNER changed %s", cut, words.size(), c.name);
    scan.send_stream(0);
    h.sender().flush(100000);
    h.cycles(100);
    h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));
    h.cycles(50);
    h.reg_write(REG_CTRL, ctrl_value(false, 16));

    // The generator's cores take what the partial pattern left in the chains
    scan.sync_cores();
    scan.add_patterns(2, 0.02, 0.1);
    scan.send_stream(0);
    scan.finish(100000);
    for (const auto& record : records)
      if (record.second.compressed) check_loaded(h, scan.gen, record.first, record.second, c.name);
  }
  h.info("%lu shifts checked", static_cast<unsigned long>(h.scan().shifts_seen()));
}

// rst_n and trst_n each in the middle of compressed patterns, with a compressed STREAM
// queued in the first cycle after each
CPN_TEST(compress_resets) {
  ScanSession scan(h);
  const int inputs[4] = {2, 0, 8, 1};
  const int lengths[4] = {10, 10, 9, 4};
  configure_mix(h, scan, inputs, lengths, true);
  scan.add_patterns(12, 0.01, 0.05);
  scan.send_stream(0);
  const uint64_t target = 150 + h.random(100);
  h.wait_until([&] { return h.scan().shifts_seen() >= target; }, 100000, "shifts of the stream");

  h.info("rst_n after %lu shifts, in the middle of a pattern",
         static_cast<unsigned long>(h.scan().shifts_seen()));
  h.set_rst_n(false);
  h.cycles(3);
  h.sender().restart(0);
  scan.resync();
  h.set_rst_n(true);

  h.info("CONFIG and a compressed STREAM queued in the first cycle after the release");
  const uint64_t release = h.cycle();
  const size_t first_record = h.records().size();
  const int other_inputs[4] = {8, 4, 0, 2};
  const auto records = configure_mix(h, scan, other_inputs, lengths);
  scan.add_patterns(4, 0.01, 0.05);
  scan.send_stream(0);
  scan.finish(100000);
  if (h.records().size() > first_record)
    h.info("first word after the release taken in cycle %llu, release in cycle %llu",
           static_cast<unsigned long long>(h.records()[first_record].first_cycle),
           static_cast<unsigned long long>(release));
  for (const auto& record : records)
    if (record.second.compressed) check_loaded(h, scan.gen, record.first, record.second, "after rst_n");

  if (h.flight()) {
    h.info("flight build: no TAP, trst_n case left to the ground build");
    return;
  }
  h.info("trst_n in the middle of compressed patterns");
  scan.add_patterns(12, 0.01, 0.05);
  scan.send_stream(0);
  const uint64_t before = h.scan().shifts_seen();
  h.wait_until([&] { return h.scan().shifts_seen() >= before + 100; }, 100000, "shifts of the stream");
  h.trst_pulse(6);

  h.info("a compressed STREAM queued in the first cycle after trst_n, then a TAP access");
  scan.add_patterns(2, 0.01, 0.05);
  scan.send_stream(0);
  h.tap().reset_to_idle();
  RegResult id = h.reg_access(REG_ID, false, 0);
  h.check(id.done && id.data == h.cfg().idcode && !id.lost, "ID read after trst_n: done %d data %08x",
          id.done, id.data);
  scan.finish(100000);
  for (const auto& record : records)
    if (record.second.compressed) check_loaded(h, scan.gen, record.first, record.second, "after trst_n");
}

// Upsets of the compressed bit and of inputs_log2 in one copy of a node's configuration
// while compressed and uncompressed hosts stream
CPN_TEST(compress_config_upset) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int inputs[4] = {2, 0, 8, 1};
  const int lengths[4] = {10, 11, 10, 6};
  configure_mix(h, scan, inputs, lengths, true);
  h.sender().flush(50000);

  h.info("streaming 30 patterns with upsets in the compression fields");
  scan.add_patterns(30, 0.02, 0.05);
  scan.send_stream(0, TxPacket(), nullptr, 96);
  const int fields[3] = {NODE_CFG_COMPRESSED_BIT, NODE_CFG_INPUTS_LOG2_BIT, NODE_CFG_INPUTS_LOG2_BIT + 1};
  int upsets = 0;
  while (!(h.sender().all_sent() && h.scan().idle()) && upsets < 200) {
    h.watch_voted(VOTED_NODE_CFG, static_cast<int>(h.random(nodes)));
    h.cycles(2 + h.random(20));
    if (!h.start_upset(static_cast<int>(h.random(3)), fields[h.random(3)])) break;
    if (!h.wait_until([&h] { return !h.upset_busy(); }, 100, "the upset check")) break;
    ++upsets;
  }
  h.watch_voted(VOTED_NONE, 0);
  scan.finish(100000);
  h.info("%d upsets, %lu checked, %lu shifts checked", upsets,
         static_cast<unsigned long>(h.upsets_checked()),
         static_cast<unsigned long>(h.scan().shifts_seen()));
  h.check(upsets >= 30, "only %d upsets were made while streaming", upsets);
  h.check(h.upsets_checked() == static_cast<uint64_t>(upsets), "%lu of %d upsets checked",
          static_cast<unsigned long>(h.upsets_checked()), upsets);
}

// A logic BIST run right behind compressed patterns, and compressed patterns right after it
CPN_TEST(compress_lbist) {
  ScanSession scan(h);
  const int inputs[4] = {1, 0, 4, 8};
  const int lengths[4] = {12, 11, 7, 3};
  const auto records = configure_mix(h, scan, inputs, lengths);
  std::vector<int> hosts;
  for (const auto& record : records) hosts.push_back(record.first);

  h.info("three compressed patterns, then a run of 6 patterns at every host");
  scan.add_patterns(3, 0.02, 0.1);
  scan.send_stream(0);
  run_lbist(h, lbist_request(h, 6, hosts), lbist_budget(6, 12));

  h.info("three compressed patterns right after the run");
  scan.sync_cores();
  scan.add_patterns(3, 0.02, 0.1);
  scan.send_stream(0);
  scan.finish(100000);
  for (const auto& record : records)
    if (record.second.compressed) check_loaded(h, scan.gen, record.first, record.second, "after the run");
  h.info("%lu stream shifts and %lu run shifts checked", static_cast<unsigned long>(h.scan().shifts_seen()),
         static_cast<unsigned long>(h.scan().lbist_shifts_seen()));
}

// One node, B = 8, one channel, log depth 1: every d with care bits at shift 0, and
// overflowing logs
CPN_TEST(compress_one_node) {
  ScanSession scan(h);
  for (int round = 0; round < 8; ++round) {
    const int d = 1 << (round % 4);
    const int length = 1 + static_cast<int>(h.random(20));
    const bool compare = round % 3 != 2;
    scan.finish(100000);
    scan.set_chain(0, 0, length);
    const int offset = static_cast<int>(h.random(5));
    NodeConfig record = compressed_node(1, offset, length, 1 + static_cast<int>(h.random(16)), d, compare, 1);
    const int frames = record.warmup() + length + static_cast<int>(h.random(3));
    const int frame_bits = std::max(offset + record.slot_bits(), round % 2 ? 0 : 8 + static_cast<int>(h.random(30)));
    h.info("round %d: d = %d, L = %d, P = %d, F = %d, compare %d", round, d, length, frames, frame_bits, compare);
    scan.configure(frames, frame_bits, {{0, record}}, true, true);

    std::vector<CareBit> cube = random_cube(h, d, 1, length, 0.4);
    auto solved = encode_cube(d, length, cube, h.rng());
    if (h.check(solved.has_value(), "round %d: no inputs for a consistent cube", round))
      scan.gen.set_compressed_inputs(0, *solved);
    scan.add_patterns(1, 0.3, 0.1);
    scan.send_stream(0);
    scan.finish(100000);
    for (const CareBit& care : cube) {
      const std::vector<uint8_t> chain = h.scan().loaded_chain(0, 0);
      const int cell = length - 1 - care.shift;
      h.check(cell < static_cast<int>(chain.size()) && chain[cell] == care.value,
              "round %d: care bit of shift %d missing", round, care.shift);
    }
    check_loaded(h, scan.gen, 0, record, "one node");
    scan.add_patterns(3, 0.3, 0.1);
    scan.send_stream(0);
  }
  h.sender().queue(control(3, true));
  scan.finish(200000);
  h.check(h.scan().fail_logs_seen() > 0, "no FAIL_LOG seen");
}

// 64 nodes in a mix of modes, then the design-review case C1: the last node compressed, its
// only mismatch on its last shift, then a status request with a sticky-fail clear at once
CPN_TEST(compress_64_nodes) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int channels = h.cfg().channels;
  const int last = nodes - 1;
  std::vector<std::pair<int, NodeConfig>> records;
  for (int k = 0; k < nodes; ++k) {
    const int length = 6 + k % 3;
    const bool compressed = k % 5 != 4 || k == last;
    const int capture = 1 + k % 16;
    records.push_back({k, compressed ? compressed_node(channels, 0, length, capture, 1 << (k % 4), true, 0xF)
                                     : ScanSession::node(channels, 0, length, capture, true, 0xF)});
    scan.set_all_chains(k, length);
  }
  const int frame_bits = pack_slots(records);
  const int frames = frames_needed(records);
  h.info("%d hosts, %d compressed, P = %d, F = %d", nodes, nodes - nodes / 5, frames, frame_bits);
  scan.configure(frames, frame_bits, records, true, true);
  scan.add_patterns(2, 0.01, 0.05);
  scan.send_stream(0);
  h.sender().queue(control(2));
  scan.finish(400000);

  h.info("host %d compressed, one mismatch on its last shift, then status and clear at once", last);
  const NodeConfig& record = records[last].second;
  const int output = static_cast<int>(h.random(8));
  h.responses().clear();
  scan.stream = compressed_pattern(h, scan, last, record, {0xFF},
                                   {{record.length - 1, static_cast<uint8_t>(1u << output)}});
  const uint32_t pattern = h.scan().patterns_sent();
  scan.send_stream(0);
  h.sender().queue(control(3));
  h.sender().queue(control(1));
  scan.finish(400000);

  // The harness checks both STATUS responses against the model; say what they showed
  const auto statuses = status_words(h);
  if (h.check(statuses.size() == 2, "%zu STATUS responses, expected two", statuses.size())) {
    const uint64_t first = statuses[0][0] | static_cast<uint64_t>(statuses[0][1]) << 32;
    const uint64_t second = statuses[1][0] | static_cast<uint64_t>(statuses[1][1]) << 32;
    h.check(first == 1ull << last, "status before the clear: sticky fails %016llx, expected host %d only",
            static_cast<unsigned long long>(first), last);
    h.check(second == 0, "status after the clear: sticky fails %016llx",
            static_cast<unsigned long long>(second));
  }
  const auto entries = fail_log_entries(h, last);
  const uint32_t word_a = static_cast<uint32_t>(record.length - 1) | static_cast<uint32_t>(output) << 16 | 1u << 21;
  const uint32_t word_b = (1u << output) | 0xFF00u;
  h.check(entries.size() == 1 && entries[0].pattern == pattern && entries[0].word_a == word_a &&
              entries[0].word_b == word_b,
          "FAIL_LOG of pattern %u: %zu entries of host %d, first %08x %08x, expected %08x %08x", pattern,
          entries.size(), last, entries.empty() ? 0 : entries[0].word_a,
          entries.empty() ? 0 : entries[0].word_b, word_a, word_b);
}

// 32 channels with every channel cared at shift 0, L_k = 1, three failing channels whose
// outputs give a fourth channel's row, an X channel masked beside a failing channel that
// shares two of its outputs, and chains of 1 and 65,536 bits on one host with
// L_k = 65,536 and 65,532
CPN_TEST(compress_wide_long) {
  ScanSession scan(h);
  const int channels = h.cfg().channels;
  if (!h.check(channels == 32, "the test needs 32 channels, the configuration has %d", channels)) return;

  struct Round {
    int inputs, length;
  };
  const Round rounds[] = {{8, 20}, {1, 20}, {2, 1}};
  for (const Round& round : rounds) {
    scan.set_all_chains(0, round.length);
    std::vector<std::pair<int, NodeConfig>> records = {
        {0, compressed_node(32, 0, round.length, 1, round.inputs, true)}};
    scan.configure(frames_needed(records), pack_slots(records), records, true, false);
    std::vector<CareBit> cube;
    for (int c = 0; c < 32; ++c) cube.push_back({0, c, static_cast<int>(h.random(2))});
    auto solved = encode_cube(round.inputs, round.length, cube, h.rng());
    if (h.check(solved.has_value(), "d = %d: no inputs for 32 care bits at shift 0", round.inputs))
      scan.gen.set_compressed_inputs(0, *solved);
    h.info("w = 32, d = %d, L = %d: every channel cared at shift 0", round.inputs, round.length);
    scan.add_patterns(1, 0.01, 0.1);
    scan.send_stream(0);
    scan.finish(100000);
    int wrong = 0;
    for (const CareBit& care : cube) {
      const std::vector<uint8_t> chain = h.scan().loaded_chain(0, care.channel);
      const int cell = round.length - 1;
      wrong += !(cell < static_cast<int>(chain.size()) && chain[cell] == care.value);
    }
    h.check(wrong == 0, "d = %d: %d of 32 care bits at shift 0 missing", round.inputs, wrong);
    check_loaded(h, scan.gen, 0, records[0].second, "32 channels");
  }

  // Channels 0, 1 and 3 give the row of channel 22
  {
    const int length = 10;
    const int shift = 4;
    const int three[3] = {0, 1, 3};
    const uint8_t outputs = SPEC_COMPACTOR_ROWS[0] ^ SPEC_COMPACTOR_ROWS[1] ^ SPEC_COMPACTOR_ROWS[3];
    h.check(outputs == SPEC_COMPACTOR_ROWS[22], "rows 0, 1 and 3 give %02x, row 22 is %02x", outputs,
            SPEC_COMPACTOR_ROWS[22]);
    scan.set_all_chains(0, length);
    std::vector<std::pair<int, NodeConfig>> records = {{0, compressed_node(32, 0, length, 1, 4, true)}};
    scan.configure(frames_needed(records), pack_slots(records), records, true, false);
    scan.add_patterns(1, 0.0, 0.0);
    for (int channel : three) fault_next_unload(h, scan.gen, 0, length, channel, shift);
    scan.send_stream(0);
    h.responses().clear();
    h.info("channels 0, 1 and 3 failing in shift %d", shift);
    scan.add_patterns(1, 0.0, 0.0);
    scan.send_stream(0);
    scan.finish(100000);
    const auto entries = fail_log_entries(h, 0);
    const uint32_t word_a = static_cast<uint32_t>(shift) | static_cast<uint32_t>(__builtin_ctz(outputs)) << 16 | 1u << 21;
    const uint32_t word_b = outputs | 0xFF00u;
    h.check(entries.size() == 1 && entries[0].word_a == word_a && entries[0].word_b == word_b,
            "%zu entries, first %08x %08x, expected %08x %08x (the row of channel 22)", entries.size(),
            entries.empty() ? 0 : entries[0].word_a, entries.empty() ? 0 : entries[0].word_b, word_a,
            word_b);
    h.scan().clear_core_faults(0);
    scan.sync_cores();
  }

  // X on channel 0 masked while channel 8, which shares two of its outputs, fails
  {
    const int length = 10;
    const int shift = 6;
    const uint8_t x_mask = static_cast<uint8_t>(~SPEC_COMPACTOR_ROWS[0]);
    const uint8_t outputs = SPEC_COMPACTOR_ROWS[8] & x_mask;
    h.check(__builtin_popcount(outputs) == 1, "rows 0 and 8 share %d outputs, expected two",
            3 - __builtin_popcount(outputs));
    scan.set_all_chains(0, length);
    std::vector<std::pair<int, NodeConfig>> records = {{0, compressed_node(32, 0, length, 1, 2, true)}};
    scan.configure(frames_needed(records), pack_slots(records), records, true, false);
    h.scan().set_unknown_channel(0, 0, h.random(1ull << 40));
    h.info("X on channel 0 masked, channel 8 failing in shift %d on output %d alone", shift,
           __builtin_ctz(outputs));
    scan.stream = compressed_pattern(h, scan, 0, records[0].second, {x_mask});
    fault_next_unload(h, scan.gen, 0, length, 8, shift);
    scan.send_stream(0);
    h.responses().clear();
    scan.stream = compressed_pattern(h, scan, 0, records[0].second, {x_mask});
    scan.send_stream(0);
    scan.finish(100000);
    const auto entries = fail_log_entries(h, 0);
    const uint32_t word_a = static_cast<uint32_t>(shift) | static_cast<uint32_t>(__builtin_ctz(outputs)) << 16 | 1u << 21;
    const uint32_t word_b = outputs | static_cast<uint32_t>(x_mask) << 8;
    h.check(entries.size() == 1 && entries[0].word_a == word_a && entries[0].word_b == word_b,
            "%zu entries, first %08x %08x, expected %08x %08x", entries.size(),
            entries.empty() ? 0 : entries[0].word_a, entries.empty() ? 0 : entries[0].word_b, word_a,
            word_b);
    h.scan().set_unknown_channel(0, -1, 0);
    h.scan().clear_core_faults(0);
    scan.sync_cores();
  }

  // P is at most 65,536, so a compressed host with L_k = 65,536 gets no warm-up frame and
  // starts its shifts from a cleared register; L_k = 65,532 at d = 8 fits a full warm-up
  const int longest = 65536;
  const int chains[4] = {longest, 1, longest - 1, 2};
  for (int c = 0; c < channels; ++c) scan.set_chain(0, c, chains[c % 4]);
  for (int length : {longest, longest - 4}) {
    std::vector<std::pair<int, NodeConfig>> records = {{0, compressed_node(32, 0, length, 3, 8, true, 0xF)}};
    scan.configure(longest, pack_slots(records), records, true, true);
    h.info("one pattern of %d frames, L = %d, chains of 1 to %d bits", longest, length, longest);
    scan.add_patterns(1, 0.00001, 0.0);
    scan.send_stream(1024);
    scan.finish(400000);
    check_loaded(h, scan.gen, 0, records[0].second, "long chains");
  }
}
