// Helpers of the test compression tests

#ifndef CPN_COMPRESS_UTIL_H
#define CPN_COMPRESS_UTIL_H

#include <algorithm>
#include <cstdint>
#include <optional>
#include <utility>
#include <vector>

#include "cpn_compress.h"
#include "cpn_harness.h"
#include "top_util.h"

namespace cpn {
namespace compress_test {

// Compactor table of the specification, typed in
constexpr uint8_t SPEC_COMPACTOR_ROWS[32] = {
    0x0B, 0x16, 0x2C, 0x58, 0xB0, 0x61, 0xC2, 0x85, 0x23, 0x46, 0x8C, 0x19, 0x32, 0x64, 0xC8, 0x91,
    0x15, 0x2A, 0x54, 0xA8, 0x51, 0xA2, 0x45, 0x8A, 0x49, 0x92, 0x25, 0x4A, 0x94, 0x29, 0x52, 0xA4};

// Bits of the compression fields in a packed copy of cpn_node_cfg_t: capture_ce_mask 31:0,
// capture_minus1 35:32, length_minus1 51:36, slot_offset 64:52, channels_minus1 69:65
constexpr int NODE_CFG_INPUTS_LOG2_BIT = 70;  // 71:70
constexpr int NODE_CFG_COMPRESSED_BIT = 72;

inline uint32_t low_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : (1u << bits) - 1; }

inline NodeConfig compressed_node(int channels, int offset, int length, int capture, int inputs,
                                  bool compare, uint32_t ce_mask = 0xFFFFFFFFu) {
  NodeConfig record = ScanSession::node(channels, offset, length, capture, compare, ce_mask);
  record.compressed = true;
  record.inputs = inputs;
  return record;
}

// Decompressor step as the specification gives it: the logic BIST PRPG step, then input i
// of the frame at stage i x 32 / d
inline uint32_t spec_step(uint32_t state, uint32_t inputs, int d) {
  uint32_t next = lbist_prpg_step(state);
  for (int i = 0; i < d; ++i)
    if ((inputs >> i) & 1) next ^= 1u << (i * (32 / d));
  return next;
}

inline uint8_t spec_compact(uint32_t sample) {
  uint8_t outputs = 0;
  for (int c = 0; c < 32; ++c)
    if ((sample >> c) & 1) outputs ^= SPEC_COMPACTOR_ROWS[c];
  return outputs;
}

// scan_in of every shift of a pattern that uses all I + L frames
inline std::vector<uint32_t> spec_expand(int d, int channels, const std::vector<uint32_t>& inputs) {
  std::vector<uint32_t> shifts;
  const int warmup = 32 / d;
  uint32_t state = 0;
  for (size_t u = 0; u < inputs.size(); ++u) {
    state = spec_step(state, inputs[u] & low_mask(d), d);
    if (static_cast<int>(u) >= warmup) shifts.push_back(lbist_phase_shifter(state, channels));
  }
  return shifts;
}

// Rank over GF(2) of a set of 32-bit vectors
inline int rank32(std::vector<uint32_t> vectors) {
  int rank = 0;
  for (int bit = 31; bit >= 0; --bit) {
    auto pivot = std::find_if(vectors.begin(), vectors.end(),
                              [bit](uint32_t v) { return (v >> bit) & 1; });
    if (pivot == vectors.end()) continue;
    const uint32_t row = *pivot;
    vectors.erase(pivot);
    for (uint32_t& v : vectors)
      if ((v >> bit) & 1) v ^= row;
    ++rank;
  }
  return rank;
}

// Rank of the map from the I x d warm-up inputs to the register after the warm-up
inline int spec_warmup_rank(int d) {
  const int warmup = 32 / d;
  std::vector<uint32_t> columns;
  for (int u = 0; u < warmup; ++u)
    for (int i = 0; i < d; ++i) {
      uint32_t state = 0;
      for (int v = 0; v < warmup; ++v) state = spec_step(state, v == u ? 1u << i : 0, d);
      columns.push_back(state);
    }
  return rank32(columns);
}

inline int spec_phase_shifter_rank() {
  std::vector<uint32_t> rows;
  for (int c = 0; c < 32; ++c) rows.push_back(lbist_taps(c));
  return rank32(rows);
}

// Fault-free compactor outputs of every shift of a compressed host, from a copy of the
// generator's core, and the core's scan_in per shift
struct Prediction {
  std::vector<uint32_t> scan_in;
  std::vector<uint8_t> outputs;
};

inline Prediction predict(CoreModel core, const NodeConfig& node, int core_channels,
                          const std::vector<uint32_t>& inputs) {
  Prediction result;
  const uint32_t width = low_mask(node.channels) & low_mask(core_channels);
  result.scan_in = spec_expand(node.inputs, 32, inputs);
  for (uint32_t& scan_in : result.scan_in) {
    scan_in &= width;
    result.outputs.push_back(spec_compact(core.scan_out() & width));
    core.shift(scan_in, width);
  }
  return result;
}

inline std::vector<uint32_t> random_inputs(Harness& h, const NodeConfig& node) {
  std::vector<uint32_t> inputs;
  for (int u = 0; u < node.warmup() + node.length; ++u)
    inputs.push_back(static_cast<uint32_t>(h.random(1ull << node.inputs)));
  return inputs;
}

// Expect and mask of every shift: the predicted outputs under one mask
inline std::vector<std::pair<uint8_t, uint8_t>> compare_bytes(const std::vector<uint8_t>& outputs,
                                                              uint8_t mask) {
  std::vector<std::pair<uint8_t, uint8_t>> bytes;
  for (uint8_t outputs_of_shift : outputs) bytes.push_back({outputs_of_shift, mask});
  return bytes;
}

// Place the records' slots back to back from bit 0 and return the frame size
inline int pack_slots(std::vector<std::pair<int, NodeConfig>>& records) {
  int offset = 0;
  for (auto& record : records) {
    record.second.slot_offset = offset;
    offset += record.second.slot_bits();
  }
  return offset;
}

// Frames that every host needs, I + L for a compressed one
inline int frames_needed(const std::vector<std::pair<int, NodeConfig>>& records) {
  int frames = 1;
  for (const auto& record : records)
    if (record.second.active) frames = std::max(frames, record.second.warmup() + record.second.length);
  return frames;
}

// The pin-side chains after the last shift hold the specification's expansion of the
// inputs that the generator placed in the latest pattern
inline bool check_loaded(Harness& h, PatternGen& gen, int node, const NodeConfig& record,
                         const char* what) {
  const std::vector<uint32_t>& inputs = gen.last_inputs(node);
  if (!h.check(static_cast<int>(inputs.size()) == record.warmup() + record.length,
               "%s: host %d: the generator placed %zu used frames, expected %d", what, node,
               inputs.size(), record.warmup() + record.length))
    return false;
  const std::vector<uint32_t> scan_in = spec_expand(record.inputs, 32, inputs);
  const int length = record.length;
  // With P below L_k only the last P shifts are made
  const int shifts = std::min(length, h.scan().config().frames);
  const int channels = std::min(record.channels, h.cfg().channels);
  uint64_t checked = 0;
  for (int c = 0; c < channels; ++c) {
    const std::vector<uint8_t> chain = h.scan().loaded_chain(node, c);
    const int cells = std::min(static_cast<int>(chain.size()), shifts);
    if (!h.check(!chain.empty(), "%s: host %d channel %d: no loaded chain", what, node, c)) return false;
    for (int i = 0; i < cells; ++i) {
      const uint32_t expected = (scan_in[length - 1 - i] >> c) & 1;
      if (chain[i] != expected) {
        h.fail("%s: host %d channel %d cell %d holds %u, expansion of shift %d gives %u", what, node,
               c, i, chain[i], length - 1 - i, expected);
        return false;
      }
      ++checked;
    }
  }
  h.info("%s: host %d: %llu loaded cells match the expansion", what, node,
         static_cast<unsigned long long>(checked));
  return true;
}

// Capture faults that invert what shift j of the next pattern unloads on a channel. Call
// it after the generator made the pattern whose capture the fault must spoil; the chain
// must be L_k long and the host must capture once with the channel enabled.
inline void fault_next_unload(Harness& h, PatternGen& gen, int node, int length, int channel,
                              int shift) {
  const int cell = length - 1 - shift;
  const std::vector<uint8_t> chain = gen.core(node).chain(channel);
  const int good = cell < static_cast<int>(chain.size()) ? chain[cell] : 0;
  h.scan().add_core_fault(node, channel, cell, 1 - good);
}

// One pattern from random inputs with the predicted outputs as expect under the masks given
// per shift (the last mask for the rest), and expect bits flipped where asked. Returns the
// pattern's words.
inline std::vector<uint32_t> compressed_pattern(Harness& h, ScanSession& scan, int node,
                                                const NodeConfig& record,
                                                const std::vector<uint8_t>& masks,
                                                const std::vector<std::pair<int, uint8_t>>& flips = {}) {
  const std::vector<uint32_t> inputs = random_inputs(h, record);
  const Prediction prediction = predict(scan.gen.core(node), record, h.cfg().channels, inputs);
  std::vector<std::pair<uint8_t, uint8_t>> compare;
  for (int j = 0; j < record.length; ++j)
    compare.push_back({prediction.outputs[j], masks[std::min<size_t>(j, masks.size() - 1)]});
  for (const auto& [shift, bits] : flips) compare[shift].first ^= bits;
  scan.gen.set_compressed_inputs(node, inputs);
  scan.gen.set_compressed_compare(node, compare);
  std::vector<uint32_t> words = scan.gen.pattern(0.0, 0.0);
  h.check(scan.gen.last_outputs(node) == prediction.outputs,
          "host %d: the generator's compactor outputs differ from the specification's", node);
  return words;
}

// Dense care bits at shift 0 with free values, and sparse ones later whose values come from
// a second solution of the shift-0 cube, so that the whole cube is consistent
inline std::vector<CareBit> random_cube(Harness& h, int d, int channels, int length,
                                        double later_rate) {
  std::vector<CareBit> cube;
  for (int c = 0; c < channels; ++c) cube.push_back({0, c, static_cast<int>(h.random(2))});
  auto reference = encode_cube(d, length, cube, h.rng());
  if (!h.check(reference.has_value(), "d = %d: the model found no inputs for %d care bits at shift 0", d,
               channels))
    return cube;
  const std::vector<uint32_t> values = spec_expand(d, channels, *reference);
  for (const CareBit& care : cube)
    h.check(((values[0] >> care.channel) & 1) == static_cast<uint32_t>(care.value),
            "d = %d: the model's inputs for shift 0 miss channel %d", d, care.channel);
  for (int j = 1; j < length; ++j) {
    if (!h.chance(later_rate)) continue;
    const int c = static_cast<int>(h.random(channels));
    cube.push_back({j, c, static_cast<int>((values[j] >> c) & 1)});
  }
  return cube;
}

// STATUS responses seen since the test last cleared the list, in order
inline std::vector<std::vector<uint32_t>> status_words(Harness& h) {
  std::vector<std::vector<uint32_t>> found;
  for (const RxPacket& packet : h.responses())
    if (packet.header.type == PKT_STATUS) found.push_back(packet.payload);
  return found;
}

// Entries of one host in the FAIL_LOG packets seen since the list was cleared
struct SeenEntry {
  uint32_t pattern = 0;
  uint32_t word_a = 0;
  uint32_t word_b = 0;
};

inline std::vector<SeenEntry> fail_log_entries(Harness& h, int host) {
  std::vector<SeenEntry> found;
  for (const RxPacket& packet : h.responses()) {
    if (packet.header.type != PKT_FAIL_LOG || packet.payload.empty()) continue;
    const std::vector<uint32_t>& words = packet.payload;
    const uint32_t pattern = words[0] & 0xFFFF;
    size_t position = 1;
    while (position < words.size()) {
      const int record_host = static_cast<int>(words[position] & 0x3F);
      const size_t entries = (words[position] >> 8) & 0x1F;
      for (size_t e = 0; e < entries && position + 2 + 2 * e < words.size(); ++e)
        if (record_host == host)
          found.push_back({pattern, words[position + 1 + 2 * e], words[position + 2 + 2 * e]});
      position += 1 + 2 * entries;
    }
  }
  return found;
}

}  // namespace compress_test
}  // namespace cpn

#endif
