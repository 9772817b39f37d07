// Scan network, host and core reference models

#include "cpn_scan_model.h"

#include <algorithm>
#include <cstdio>

namespace cpn {

namespace {

uint32_t width_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u); }

// Capture function key of one cell
uint8_t capture_key(int node, int channel, size_t cell) {
  uint32_t x = static_cast<uint32_t>(node * 0x9E3779B1u) ^ static_cast<uint32_t>(channel * 0x85EBCA77u) ^
               static_cast<uint32_t>(cell * 0xC2B2AE3Du);
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  x ^= x >> 12;
  return static_cast<uint8_t>(x & 1);
}

}  // namespace

std::vector<uint32_t> config_payload(int frames, int frame_bits, bool clear_others,
                                     const std::vector<std::pair<int, NodeConfig>>& records) {
  std::vector<uint32_t> words;
  words.push_back((static_cast<uint32_t>(frames - 1) & 0xFFFF) | (clear_others ? 1u << 31 : 0));
  words.push_back(static_cast<uint32_t>(frame_bits) & 0x1FFF);
  for (const auto& [node, record] : records) {
    words.push_back((static_cast<uint32_t>(node) & 0x3F) | (record.active ? 1u << 8 : 0) |
                    (record.compare ? 1u << 9 : 0) |
                    ((static_cast<uint32_t>(record.channels - 1) & 0x1F) << 10) |
                    ((static_cast<uint32_t>(record.slot_offset) & 0x1FFF) << 16));
    const int inputs_log2 = std::max(0, compress_inputs_log2(record.inputs));
    words.push_back((static_cast<uint32_t>(record.length - 1) & 0xFFFF) |
                    ((static_cast<uint32_t>(record.capture - 1) & 0xF) << 16) |
                    (record.compressed ? 1u << 20 : 0) | (static_cast<uint32_t>(inputs_log2) << 21) |
                    ((static_cast<uint32_t>(record.instruction) & 0xF) << 24));
    words.push_back(record.capture_ce_mask);
  }
  return words;
}

// ---------------------------------------------------------------------------
// Core
// ---------------------------------------------------------------------------

CoreModel::CoreModel(int node, int channels, int default_length) : node_(node) {
  ring_.assign(channels, std::vector<uint8_t>(default_length, 0));
  head_.assign(channels, 0);
}

void CoreModel::set_chain_length(int channel, int length) {
  ring_[channel].assign(length, 0);
  head_[channel] = 0;
}

void CoreModel::clear_state() {
  for (auto& ring : ring_) std::fill(ring.begin(), ring.end(), 0);
}

std::vector<uint8_t> CoreModel::chain(int channel) const {
  std::vector<uint8_t> cells;
  if (channel < 0 || channel >= static_cast<int>(ring_.size())) return cells;
  const auto& ring = ring_[channel];
  for (size_t i = 0; i < ring.size(); ++i) cells.push_back(ring[(head_[channel] + i) % ring.size()]);
  return cells;
}

uint32_t CoreModel::scan_out() const {
  uint32_t out = 0;
  for (size_t c = 0; c < ring_.size(); ++c) {
    const auto& ring = ring_[c];
    const size_t last = head_[c] == 0 ? ring.size() - 1 : head_[c] - 1;
    out |= static_cast<uint32_t>(ring[last]) << c;
  }
  if (unknown_channel_ >= 0 && unknown_channel_ < static_cast<int>(ring_.size())) {
    uint64_t x = (unknown_seed_ + shift_count_) * 0x9E3779B97F4A7C15ull;
    x ^= x >> 29;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 32;
    out = (out & ~(1u << unknown_channel_)) | static_cast<uint32_t>(x & 1) << unknown_channel_;
  }
  return out;
}

void CoreModel::shift(uint32_t scan_in, uint32_t ce) {
  ++shift_count_;
  for (size_t c = 0; c < ring_.size(); ++c) {
    if (!((ce >> c) & 1)) continue;
    auto& ring = ring_[c];
    head_[c] = head_[c] == 0 ? ring.size() - 1 : head_[c] - 1;
    ring[head_[c]] = (scan_in >> c) & 1;
  }
}

void CoreModel::capture(uint32_t ce) {
  for (size_t c = 0; c < ring_.size(); ++c) {
    if (!((ce >> c) & 1)) continue;
    auto& ring = ring_[c];
    const size_t length = ring.size();
    scratch_.resize(length);
    // Compute every cell from itself, its neighbour and a fixed key, walking the ring
    // without a divide per cell
    size_t self = head_[c];
    for (size_t i = 0; i < length; ++i) {
      const size_t next = self + 1 == length ? 0 : self + 1;
      scratch_[i] = ring[self] ^ ring[next] ^ capture_key(node_, static_cast<int>(c), i);
      self = next;
    }
    for (const Fault& fault : faults_)
      if (fault.channel == static_cast<int>(c) && fault.cell < static_cast<int>(length))
        scratch_[fault.cell] = static_cast<uint8_t>(fault.value);
    for (size_t i = 0; i < length; ++i) ring[i] = scratch_[i];
    head_[c] = 0;
  }
}

void CoreModel::capture(uint32_t ce, uint32_t core_in, int internal_chains) {
  capture(ce);
  xor_inputs(ce, core_in, internal_chains);
}

void CoreModel::xor_inputs(uint32_t ce, uint32_t core_in, int internal_chains) {
  for (int c = 0; c < internal_chains && c < static_cast<int>(ring_.size()); ++c) {
    if (!((ce >> c) & 1)) continue;
    ring_[c][head_[c]] ^= static_cast<uint8_t>((core_in >> (c % WRAP_INPUTS)) & 1);
  }
}

uint32_t CoreModel::core_state(int internal_chains) const {
  uint32_t state = 0;
  if (internal_chains <= 0) return 0;
  for (int o = 0; o < WRAP_OUTPUTS; ++o) {
    const int c = o % internal_chains;
    if (c >= static_cast<int>(ring_.size())) continue;
    state |= static_cast<uint32_t>(ring_[c][head_[c]]) << o;
  }
  return state;
}

// ---------------------------------------------------------------------------
// Core wrapper of the testbench
// ---------------------------------------------------------------------------

const char* wir_name(int opcode) {
  static const char* const names[] = {"WS_BYPASS", "WS_PRELOAD", "WS_EXTEST", "WS_INTEST",
                                      "WS_CLAMP",  "WS_SAFE",    "WP_EXTEST", "WP_INTEST"};
  return wir_listed(opcode) ? names[opcode] : "unlisted";
}

WrapperState::WrapperState() { reset(); }

void WrapperState::reset() {
  wir = WS_BYPASS;
  wir_shift = 0;
  for (int i = 0; i < WRAP_INPUTS; ++i) update[i] = (WRAP_SAFE_INPUTS >> i) & 1;
  for (int o = 0; o < WRAP_OUTPUTS; ++o) update[WRAP_INPUTS + o] = (WRAP_SAFE_OUTPUTS >> o) & 1;
}

uint32_t WrapperState::update_inputs() const {
  uint32_t bits = 0;
  for (int i = 0; i < WRAP_INPUTS; ++i) bits |= static_cast<uint32_t>(update[i]) << i;
  return bits;
}

uint32_t WrapperState::update_outputs() const {
  uint32_t bits = 0;
  for (int o = 0; o < WRAP_OUTPUTS; ++o) bits |= static_cast<uint32_t>(update[WRAP_INPUTS + o]) << o;
  return bits;
}

uint32_t WrapperState::core_in(uint32_t func_in) const {
  switch (decoded()) {
    case WS_EXTEST:
    case WP_EXTEST:
    case WS_SAFE: return WRAP_SAFE_INPUTS;
    case WS_INTEST:
    case WP_INTEST:
    case WS_CLAMP: return update_inputs();
    default: return func_in & width_mask(WRAP_INPUTS);
  }
}

uint32_t WrapperState::func_out(uint32_t core_out) const {
  switch (decoded()) {
    case WS_EXTEST:
    case WP_EXTEST:
    case WS_CLAMP: return update_outputs();
    case WS_INTEST:
    case WP_INTEST:
    case WS_SAFE: return WRAP_SAFE_OUTPUTS;
    default: return core_out & width_mask(WRAP_OUTPUTS);
  }
}

std::pair<int, int> wbr_chain_cells(int chain) {
  const int q = WRAP_CELLS / WRAP_WBR_CHAINS;
  const int r = WRAP_CELLS % WRAP_WBR_CHAINS;
  const int first = chain * q + std::min(chain, r);
  return {first, chain < r ? q + 1 : q};
}

uint32_t wrap_core_out(uint32_t core_in, uint32_t state) {
  uint32_t out = 0;
  for (int o = 0; o < WRAP_OUTPUTS; ++o) {
    const uint32_t bit = ((core_in >> o) ^ (core_in >> ((o + 1) % WRAP_OUTPUTS)) ^ (state >> o)) & 1;
    out |= bit << o;
  }
  return out;
}

std::vector<uint32_t> interconnect_inputs(uint64_t wrapped, const std::vector<uint32_t>& func_out,
                                          uint32_t driver, const std::vector<InterconnectFault>& faults) {
  const int nodes = static_cast<int>(func_out.size());
  std::vector<int> order;
  for (int k = 0; k < nodes; ++k)
    if ((wrapped >> k) & 1) order.push_back(k);

  // Apply stuck-at faults, then bridges, to the nets
  std::vector<uint32_t> net = func_out;
  for (const InterconnectFault& fault : faults) {
    if (fault.node < 0 || fault.node >= nodes) continue;
    const uint32_t bit = 1u << fault.bit;
    if (fault.kind == InterconnectFault::STUCK_0) net[fault.node] &= ~bit;
    else if (fault.kind == InterconnectFault::STUCK_1) net[fault.node] |= bit;
  }
  for (const InterconnectFault& fault : faults) {
    if (fault.kind != InterconnectFault::BRIDGE) continue;
    if (fault.node < 0 || fault.node >= nodes || fault.other_node < 0 || fault.other_node >= nodes) continue;
    const uint32_t both = (net[fault.node] >> fault.bit) & (net[fault.other_node] >> fault.other_bit) & 1;
    net[fault.node] = (net[fault.node] & ~(1u << fault.bit)) | both << fault.bit;
    net[fault.other_node] = (net[fault.other_node] & ~(1u << fault.other_bit)) | both << fault.other_bit;
  }

  // Link downstream on inputs 0 to 4 and upstream on inputs 5 to 7
  std::vector<uint32_t> func_in(nodes, 0);
  const int m = static_cast<int>(order.size());
  for (int j = 0; j < m; ++j) {
    const uint32_t down = j == 0 ? driver & 0x1F : net[order[j - 1]] & 0x1F;
    const uint32_t up = (j < m - 1 ? net[order[j + 1]] : net[order[0]]) & 0x7;
    func_in[order[j]] = down | up << 5;
  }
  return func_in;
}

// ---------------------------------------------------------------------------
// Wrapped network: shifts, capture windows and the interconnect, for the checker's
// model and the stimulus generator alike
// ---------------------------------------------------------------------------

// Functional outputs of every node from the wrappers and cores, with the interconnect
// settled (a bridge can feed a net back into itself)
std::vector<uint32_t> network_func_out(const NetworkView& net) {
  std::vector<uint32_t> out(net.num_nodes, 0), in(net.num_nodes, 0);
  if (net.wrapped == 0) return out;
  for (int pass = 0; pass < 2 * net.num_nodes + 2; ++pass) {
    std::vector<uint32_t> next(net.num_nodes, 0);
    for (int k = 0; k < net.num_nodes; ++k) {
      if (!((net.wrapped >> k) & 1)) continue;
      const WrapperState& wrapper = (*net.wrappers)[k];
      const uint32_t state = (*net.cores)[k].core_state(net.channels - WRAP_WBR_CHAINS);
      next[k] = wrapper.func_out(wrap_core_out(wrapper.core_in(in[k]), state));
    }
    in = interconnect_inputs(net.wrapped, next, net.driver, *net.faults);
    if (next == out && pass > 0) break;
    out = next;
  }
  return out;
}

// One shift of a host under its instruction; returns the scan-out it takes
uint32_t network_shift(const NetworkView& net, const NetConfig& config, int node, uint32_t scan_in,
                       uint32_t ce) {
  CoreModel& core = (*net.cores)[node];
  const int opcode = config.node[node].instruction;
  if (!((net.wrapped >> node) & 1)) {
    // A bare core under a serial instruction sees nothing, and its wso is tied low
    if (wir_serial(opcode)) return 0;
    const uint32_t out = core.scan_out();
    core.shift(scan_in, ce);
    return out;
  }
  WrapperState& wrapper = (*net.wrappers)[node];
  const int internal = net.channels - WRAP_WBR_CHAINS;
  const uint32_t internal_mask = width_mask(internal);

  // Serial: the whole WBR between wsi and wso
  if (wir_serial(opcode)) {
    const uint32_t out = wrapper.shift[0];
    for (int i = 0; i + 1 < WRAP_CELLS; ++i) wrapper.shift[i] = wrapper.shift[i + 1];
    wrapper.shift[WRAP_CELLS - 1] = scan_in & 1;
    return out;
  }

  // Internal chains on the low channels, WBR chains above them under a parallel instruction
  uint32_t out = core.scan_out() & internal_mask;
  if (opcode != WP_EXTEST) core.shift(scan_in & internal_mask, ce & internal_mask);
  if (wir_parallel(opcode)) {
    for (int c = 0; c < WRAP_WBR_CHAINS; ++c) {
      const auto [first, count] = wbr_chain_cells(c);
      const int channel = internal + c;
      out |= static_cast<uint32_t>(wrapper.shift[first]) << channel;
      if (!((ce >> channel) & 1)) continue;
      for (int i = first; i + 1 < first + count; ++i) wrapper.shift[i] = wrapper.shift[i + 1];
      wrapper.shift[first + count - 1] = (scan_in >> channel) & 1;
    }
  }
  return out;
}

// Every capture window of a pattern in absolute order from the capture marker leaving
// the root (cycle 0): a host under a functional instruction captures in cycles k + 3 to
// k + 2 + C_k, one under a test instruction updates in N + 2 and captures in N + 3 to
// N + 1 + C_k. Wrapped cores capture with their inputs, so the interconnect is evaluated
// before every edge.
void network_windows(const NetworkView& net, const NetConfig& config) {
  const int internal = net.channels - WRAP_WBR_CHAINS;
  const uint32_t channel_mask = width_mask(net.channels);
  const int nodes = net.num_nodes;
  int last = 0;
  for (int k = 0; k < nodes; ++k) {
    const NodeConfig& node = config.node[k];
    if (node.active) last = std::max(last, (wir_test(node.instruction) ? nodes + 1 : k + 2) + node.capture);
  }
  for (int u = 3; u <= last; ++u) {
    const std::vector<uint32_t> func_in =
        interconnect_inputs(net.wrapped, network_func_out(net), net.driver, *net.faults);
    std::vector<std::pair<int, uint32_t>> captured;
    for (int k = 0; k < nodes; ++k) {
      const NodeConfig& node = config.node[k];
      if (!node.active) continue;
      const int opcode = node.instruction;
      const bool test = wir_test(opcode);
      const int first = test ? nodes + 3 : k + 3;
      const int final_cycle = test ? nodes + 1 + node.capture : k + 2 + node.capture;
      if (!((net.wrapped >> k) & 1)) {
        if (u >= first && u <= final_cycle) (*net.cores)[k].capture(node.capture_ce_mask & channel_mask);
        continue;
      }
      WrapperState& wrapper = (*net.wrappers)[k];
      const uint32_t core_in = wrapper.core_in(func_in[k]);
      const uint32_t core_out = wrap_core_out(core_in, (*net.cores)[k].core_state(internal));

      // Update alone, then the boundary's capture with the core's first
      if (test && u == nodes + 2) wrapper.update = wrapper.shift;
      if (test && u == first) {
        for (int i = 0; i < WRAP_INPUTS; ++i)
          wrapper.shift[i] = wir_extest(opcode) ? (func_in[k] >> i) & 1 : wrapper.update[i];
        for (int o = 0; o < WRAP_OUTPUTS; ++o) wrapper.shift[WRAP_INPUTS + o] = (core_out >> o) & 1;
      }
      if (!wir_extest(opcode) && u >= first && u <= final_cycle)
        captured.push_back({k, wrapper_holds_inputs(wrapper.decoded()) ? core_in : 0});
    }

    // The cores capture at the edge that ends the cycle
    for (const auto& [k, core_in] : captured)
      (*net.cores)[k].capture(config.node[k].capture_ce_mask & channel_mask & width_mask(internal), core_in,
                              internal);
  }
}

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------

PatternGen::PatternGen(int num_nodes, int channels, uint64_t seed) : channels_(channels), rng_(seed) {
  for (int k = 0; k < num_nodes; ++k) cores_.emplace_back(k, channels, 1);
  wrappers_.resize(num_nodes);
  config_.node.resize(num_nodes);
  node_mismatch_.assign(num_nodes, 0.0);
  last_inputs_.resize(num_nodes);
  last_scan_in_.resize(num_nodes);
  last_outputs_.resize(num_nodes);
}

void PatternGen::set_config(const NetConfig& config) {
  for (size_t k = 0; k < config.node.size() && k < wrappers_.size(); ++k)
    if (k < config_.node.size() && config.node[k].instruction != config_.node[k].instruction)
      wrappers_[k].wir = config.node[k].instruction;
  config_ = config;
}

void PatternGen::set_wrapped(uint64_t mask) {
  wrapped_ = mask;
  for (size_t k = 0; k < cores_.size(); ++k)
    cores_[k].set_wrapped_chains((mask >> k) & 1 ? channels_ - WRAP_WBR_CHAINS : -1);
}

void PatternGen::sync(const ScanBench& bench) {
  for (size_t k = 0; k < cores_.size(); ++k) {
    cores_[k] = bench.model_core(static_cast<int>(k));
    wrappers_[k] = bench.wrapper(static_cast<int>(k));
  }
}

NetworkView PatternGen::view() {
  return {static_cast<int>(cores_.size()), channels_, wrapped_, driver_, &no_faults_, &cores_, &wrappers_};
}

void PatternGen::set_compressed_inputs(int node, std::vector<uint32_t> inputs_per_used_frame) {
  given_inputs_[node] = std::move(inputs_per_used_frame);
}

void PatternGen::set_compressed_compare(int node,
                                        std::vector<std::pair<uint8_t, uint8_t>> expect_mask_per_shift) {
  given_compare_[node] = std::move(expect_mask_per_shift);
}

uint64_t PatternGen::scan_bits_per_pattern() const {
  uint64_t bits = 0;
  for (const NodeConfig& node : config_.node) {
    if (!node.active || node.slot_offset + node.slot_bits() > config_.frame_bits) continue;
    bits += static_cast<uint64_t>(std::min(node.length, config_.frames)) *
            std::min(node.channels, channels_);
  }
  return bits;
}

std::vector<uint32_t> PatternGen::pattern(double mismatch_rate, double unmask_rate) {
  const int frames = config_.frames;
  const int frame_bits = config_.frame_bits;
  std::vector<uint32_t> words(config_.pattern_words(), 0);
  auto set_bit = [&](uint64_t bit, uint32_t value) {
    if (value) words[bit / 32] |= 1u << (bit % 32);
  };
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const uint32_t channel_mask = width_mask(channels_);

  // Fill every bit at random first, then write each host's slots over it
  for (auto& word : words) word = static_cast<uint32_t>(rng_());
  uint64_t used = static_cast<uint64_t>(frames) * frame_bits;
  if (used % 32) words.back() &= width_mask(static_cast<int>(used % 32));

  for (size_t k = 0; k < config_.node.size(); ++k) {
    const NodeConfig& node = config_.node[k];
    if (!node.active || node.slot_offset + node.slot_bits() > frame_bits) continue;
    const int w = node.channels;
    const uint32_t ce = width_mask(w) & channel_mask;
    const double node_rate = std::max(mismatch_rate, node_mismatch_[k]);
    if (node.compressed) {
      compressed_slots(static_cast<int>(k), node_rate, unmask_rate, words);
      continue;
    }
    int first_frame = std::max(0, frames - node.length);
    for (int f = first_frame; f < frames; ++f) {
      uint64_t base = static_cast<uint64_t>(f) * frame_bits + node.slot_offset;
      uint32_t scan_in = static_cast<uint32_t>(rng_()) & width_mask(w);
      const uint32_t out = network_shift(view(), config_, static_cast<int>(k), scan_in & channel_mask, ce);
      for (int c = 0; c < w; ++c) {
        words[(base + c) / 32] &= ~(1u << ((base + c) % 32));
        set_bit(base + c, (scan_in >> c) & 1);
      }
      if (node.compare) {
        for (int c = 0; c < w; ++c) {
          uint32_t expect = (out >> c) & 1;
          if (uniform(rng_) < node_rate) expect ^= 1;
          uint32_t mask = uniform(rng_) < unmask_rate ? 0 : 1;
          uint64_t e = base + w + c;
          uint64_t m = base + 2 * w + c;
          words[e / 32] &= ~(1u << (e % 32));
          words[m / 32] &= ~(1u << (m % 32));
          set_bit(e, expect);
          set_bit(m, mask);
        }
      }
    }
  }

  // Capture in every active host
  network_windows(view(), config_);
  given_inputs_.clear();
  given_compare_.clear();
  return words;
}

// Slots of one compressed host, and its core's shifts
void PatternGen::compressed_slots(int k, double mismatch_rate, double unmask_rate,
                                  std::vector<uint32_t>& words) {
  const NodeConfig& node = config_.node[k];
  const int frames = config_.frames;
  const int frame_bits = config_.frame_bits;
  const int inputs = node.inputs;
  const int inputs_log2 = std::max(0, compress_inputs_log2(inputs));
  const int warmup = node.warmup();
  const int used = warmup + node.length;
  const int first_used = frames - used;  // negative: frames before the pattern
  const uint32_t channel_mask = width_mask(channels_);
  const uint32_t width = width_mask(node.channels);
  const uint32_t ce = width & channel_mask;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  auto put = [&](uint64_t bit, uint32_t value) {
    words[bit / 32] = (words[bit / 32] & ~(1u << (bit % 32))) | ((value & 1u) << (bit % 32));
  };
  const auto given_inputs = given_inputs_.find(k);
  const auto given_compare = given_compare_.find(k);
  last_inputs_[k].assign(used, 0);
  last_scan_in_[k].clear();
  last_outputs_[k].clear();

  uint32_t state = 0;
  for (int u = 0; u < used; ++u) {
    const int f = first_used + u;

    // Inputs of the frame, zero for frames before the pattern
    uint32_t frame_inputs = 0;
    if (f >= 0) {
      if (given_inputs != given_inputs_.end() && u < static_cast<int>(given_inputs->second.size()))
        frame_inputs = given_inputs->second[u];
      else
        frame_inputs = static_cast<uint32_t>(rng_());
      frame_inputs &= width_mask(inputs);
    }
    last_inputs_[k][u] = frame_inputs;
    state = decompress_step(state, frame_inputs, inputs_log2);
    if (f < 0) continue;
    const uint64_t base = static_cast<uint64_t>(f) * frame_bits + node.slot_offset;
    for (int i = 0; i < inputs; ++i) put(base + i, frame_inputs >> i);
    if (u < warmup) {
      // Warm-up frames carry expect and mask bits that nothing reads
      continue;
    }

    // Shift j: scan_in from the register, compare on the compacted scan-out
    const int j = u - warmup;
    const uint32_t scan_in = decompress_channels(state, 32) & width & channel_mask;
    const uint8_t outputs = compact(network_shift(view(), config_, k, scan_in, ce) & width);
    last_scan_in_[k].push_back(scan_in);
    last_outputs_[k].push_back(outputs);
    if (node.compare) {
      uint8_t expect = outputs, mask = 0;
      if (given_compare != given_compare_.end() && j < static_cast<int>(given_compare->second.size())) {
        expect = given_compare->second[j].first;
        mask = given_compare->second[j].second;
      } else {
        for (int o = 0; o < COMPACT_OUTPUTS; ++o) {
          if (uniform(rng_) < mismatch_rate) expect ^= static_cast<uint8_t>(1u << o);
          if (!(uniform(rng_) < unmask_rate)) mask |= static_cast<uint8_t>(1u << o);
        }
      }
      for (int o = 0; o < COMPACT_OUTPUTS; ++o) {
        put(base + inputs + o, expect >> o);
        put(base + inputs + COMPACT_OUTPUTS + o, mask >> o);
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Network
// ---------------------------------------------------------------------------

ScanBench::ScanBench(int num_nodes, int bus_width, int channels, int log_depth, Reporter reporter)
    : num_nodes_(num_nodes),
      bus_width_(bus_width),
      channels_(channels),
      log_depth_(log_depth),
      reporter_(std::move(reporter)) {
  for (int k = 0; k < num_nodes; ++k) {
    model_cores_.emplace_back(k, channels, 1);
    pin_cores_.emplace_back(k, channels, 1);
  }
  hosts_.resize(num_nodes);
  model_wrappers_.resize(num_nodes);
  pin_wrappers_.resize(num_nodes);
  reset();
}

void ScanBench::report(const std::string& message) {
  if (++reports_ <= 20) reporter_(message);
  if (reports_ == 21) reporter_("scan: further scan mismatches not printed");
}

void ScanBench::reset() {
  config_ = NetConfig();
  config_.frame_bits = bus_width_;
  config_.node.assign(num_nodes_, NodeConfig());
  pattern_bits_.clear();
  pattern_count_ = 0;
  sticky_ = 0;
  logs_.clear();
  logged_through_ = 0;
  window_base_.clear();
  log_open_ = false;
  // The cores keep their contents, and so do the snapshots of their loaded chains
  for (auto& host : hosts_) {
    std::vector<std::vector<uint8_t>> loaded = std::move(host.loaded);
    host = HostState();
    host.loaded = std::move(loaded);
  }
  for (int k = 0; k < num_nodes_; ++k) {
    hosts_[k].next_frame = -1;
    model_cores_[k] = pin_cores_[k];
  }
  // wrstn takes every wrapper back to WS_BYPASS with U at the safe values; S keeps what
  // the pins left in it
  for (int k = 0; k < num_nodes_; ++k) {
    pin_wrappers_[k].reset();
    model_wrappers_[k] = pin_wrappers_[k];
  }
  wrapper_error_ = 0;
  wir_base_.clear();
  pending_gaps_.clear();
  config_refusal_.clear();
  instruction_changed_ = false;
  run_active_ = false;
  abort_possible_ = false;
  route_mailbox_ = false;
  route_base_ = false;
  route_writes_.clear();
  for (auto& kept : kept_) kept.reset();
  kept_map_ = 0;
  results_.clear();
}

void ScanBench::abort_pattern() {
  if (run_active_) {
    // The run ends at every armed host; each host's pins tell where
    abort_possible_ = true;
    run_.aborted = true;
  }
  if (!partial()) return;
  // Shifts of words already taken still happen; the log goes, the sticky fail stays
  logs_.erase(pattern_count_);
  pattern_bits_.clear();
  for (auto& host : hosts_) host.next_frame = -1;
}

void ScanBench::reset_counters() {
  shifts_seen_ = 0;
  scan_bits_seen_ = 0;
  first_shift_cycle_ = 0;
  last_shift_cycle_ = 0;
  failing_list_.clear();
}

void ScanBench::add_core_fault(int node, int channel, int cell, int value) {
  model_cores_[node].add_fault(channel, cell, value);
  pin_cores_[node].add_fault(channel, cell, value);
}

void ScanBench::clear_core_faults(int node) {
  model_cores_[node].clear_faults();
  pin_cores_[node].clear_faults();
}

void ScanBench::set_unknown_channel(int node, int channel, uint64_t seed) {
  model_cores_[node].set_unknown_channel(channel, seed);
  pin_cores_[node].set_unknown_channel(channel, seed);
}

std::vector<uint8_t> ScanBench::loaded_chain(int node, int channel) const {
  const auto& loaded = hosts_[node].loaded;
  if (channel < 0 || channel >= static_cast<int>(loaded.size())) return {};
  return loaded[channel];
}

void ScanBench::set_chain_length(int node, int channel, int length) {
  model_cores_[node].set_chain_length(channel, length);
  pin_cores_[node].set_chain_length(channel, length);
}

bool ScanBench::any_active() const {
  for (const NodeConfig& node : config_.node)
    if (node.active) return true;
  return false;
}

bool ScanBench::accept_config(const std::vector<uint32_t>& payload) {
  config_refusal_.clear();
  if (partial()) {
    config_refusal_ = "a pattern is partly sent";
    return false;
  }
  // Refuse the whole CONFIG on any record's instruction, whatever its node
  for (size_t j = 0; 2 + 3 * j + 2 < payload.size(); ++j) {
    const uint32_t w0 = payload[2 + 3 * j];
    const uint32_t w1 = payload[3 + 3 * j];
    const int opcode = static_cast<int>((w1 >> 24) & 0xF);
    const int capture = static_cast<int>((w1 >> 16) & 0xF) + 1;
    const int channels = static_cast<int>((w0 >> 10) & 0x1F) + 1;
    const bool compressed = (w1 >> 20) & 1;
    char text[160];
    if (!wir_listed(opcode))
      snprintf(text, sizeof text, "record %zu has the unlisted instruction %d", j, opcode);
    else if (wir_test(opcode) && capture < 2)
      snprintf(text, sizeof text, "record %zu has %s with C = 1", j, wir_name(opcode));
    else if (wir_serial(opcode) && (channels != 1 || compressed))
      snprintf(text, sizeof text, "record %zu has %s with w = %d%s", j, wir_name(opcode), channels,
               compressed ? " and compression" : "");
    else
      continue;
    config_refusal_ = text;
    return false;
  }
  instruction_changed_ = false;
  if (payload.size() < 2) return true;
  NetConfig next = config_;
  next.frames = static_cast<int>(payload[0] & 0xFFFF) + 1;
  bool clear_others = (payload[0] >> 31) & 1;
  next.frame_bits = std::max(static_cast<int>(payload[1] & 0x1FFF), bus_width_);
  std::vector<bool> named(num_nodes_, false);
  for (size_t j = 0; 2 + 3 * j + 2 < payload.size(); ++j) {
    uint32_t w0 = payload[2 + 3 * j];
    uint32_t w1 = payload[3 + 3 * j];
    uint32_t w2 = payload[4 + 3 * j];
    int node = w0 & 0x3F;
    if (node >= num_nodes_) continue;
    NodeConfig record;
    record.active = (w0 >> 8) & 1;
    record.compare = (w0 >> 9) & 1;
    record.channels = static_cast<int>((w0 >> 10) & 0x1F) + 1;
    record.slot_offset = static_cast<int>((w0 >> 16) & 0x1FFF);
    record.length = static_cast<int>(w1 & 0xFFFF) + 1;
    record.capture = static_cast<int>((w1 >> 16) & 0xF) + 1;
    record.capture_ce_mask = w2;
    record.compressed = (w1 >> 20) & 1;
    record.inputs = 1 << ((w1 >> 21) & 3);
    record.instruction = static_cast<int>((w1 >> 24) & 0xF);
    next.node[node] = record;
    named[node] = true;
  }
  if (clear_others)
    for (int k = 0; k < num_nodes_; ++k)
      if (!named[k]) next.node[k].active = false;
  config_ = next;
  for (auto& host : hosts_) host.next_frame = -1;

  // Load the WIR of every node whose instruction changes, reading back the one it holds
  for (int k = 0; k < num_nodes_; ++k) {
    HostState& host = hosts_[k];
    const int opcode = config_.node[k].instruction;
    if (opcode == host.loaded_opcode) continue;
    instruction_changed_ = true;
    WrapperState& wrapper = model_wrappers_[k];
    const int readback = is_wrapped(k) ? wrapper.wir : 0;
    if (readback != host.loaded_opcode) wrapper_error_ |= 1ull << k;
    ExpectedScan load;
    load.wir_load = true;
    load.pattern = config_count_;
    load.scan_in = static_cast<uint32_t>(opcode);
    load.out = static_cast<uint32_t>(readback);
    load.instruction = opcode;
    host.queue.push_back(load);
    host.loaded_opcode = opcode;
    if (is_wrapped(k)) {
      wrapper.wir = opcode;
      wrapper.wir_shift = opcode;
    }
  }
  if (instruction_changed_)
    for (int k = 0; k < num_nodes_; ++k) {
      HostState& host = hosts_[k];
      if (!host.queue.empty() && host.queue.back().wir_load && host.queue.back().pattern == config_count_) continue;
      ExpectedScan gap;
      gap.root_gap = true;
      gap.pattern = config_count_;
      host.queue.push_back(gap);
    }
  ++config_count_;
  return true;
}

// The first word a host sees after an instruction change: the end marker left the root in
// cycle t = base - 3, and the root sent nothing before t + 9, so the host acts no earlier
// than base + k + 9. The check waits until some host's load has given the base.
void ScanBench::note_activity(int node, uint64_t cycle, const char* what) {
  HostState& host = hosts_[node];
  if (host.gap_config < 0) return;
  pending_gaps_.push_back({host.gap_config, node, cycle, what});
  host.gap_config = -1;
  check_gaps();
}

void ScanBench::check_gaps() {
  char text[256];
  for (auto it = pending_gaps_.begin(); it != pending_gaps_.end();) {
    auto known = wir_base_.find(static_cast<uint32_t>(it->config));
    if (known == wir_base_.end()) {
      ++it;
      continue;
    }
    const int64_t earliest = known->second + it->node + WIR_ROOT_GAP + 1;
    if (static_cast<int64_t>(it->cycle) < earliest) {
      snprintf(text, sizeof text,
               "scan: host %d %s in cycle %lu, inside the root's gap after an instruction change "
               "(nothing before cycle %ld)",
               it->node, it->what, static_cast<unsigned long>(it->cycle), static_cast<long>(earliest));
      report(text);
    }
    it = pending_gaps_.erase(it);
  }
}

bool ScanBench::accept_stream(const std::vector<uint32_t>& payload) {
  if (!any_active()) return false;
  const size_t pattern_bits = static_cast<size_t>(config_.pattern_words()) * 32;
  size_t position = 0;
  while (position < payload.size()) {
    size_t words = std::min(payload.size() - position, (pattern_bits - pattern_bits_.size()) / 32);
    for (size_t i = 0; i < words; ++i) {
      uint32_t word = payload[position + i];
      for (int b = 0; b < 32; ++b) pattern_bits_.push_back((word >> b) & 1);
    }
    position += words;
    bool complete = pattern_bits_.size() == pattern_bits;
    take_frames(complete);
    if (complete) finish_pattern();
  }
  return true;
}

void ScanBench::take_frames(bool pattern_complete) {
  const int frames = config_.frames;
  const int frame_bits = config_.frame_bits;
  const uint32_t channel_mask = width_mask(channels_);
  const size_t available = pattern_bits_.size();
  (void)pattern_complete;

  for (int k = 0; k < num_nodes_; ++k) {
    const NodeConfig& node = config_.node[k];
    HostState& host = hosts_[k];
    if (!node.active || node.slot_offset + node.slot_bits() > frame_bits) continue;
    const int w = node.channels;
    if (node.compressed) {
      compressed_frames(k, available);
      continue;
    }
    if (host.next_frame < 0) host.next_frame = std::max(0, frames - node.length);
    while (host.next_frame < frames) {
      const int f = host.next_frame;
      const size_t base = static_cast<size_t>(f) * frame_bits + node.slot_offset;
      if (base + node.slot_bits() > available) break;
      uint32_t scan_in = 0, expect = 0, mask = 0;
      for (int c = 0; c < w; ++c) {
        scan_in |= static_cast<uint32_t>(pattern_bits_[base + c]) << c;
        if (node.compare) {
          expect |= static_cast<uint32_t>(pattern_bits_[base + w + c]) << c;
          mask |= static_cast<uint32_t>(pattern_bits_[base + 2 * w + c]) << c;
        }
      }
      ExpectedScan shift;
      shift.pattern = pattern_count_;
      shift.index = node.length <= frames ? f - (frames - node.length) : node.length - frames + f;
      shift.scan_in = scan_in & channel_mask;
      shift.ce = width_mask(w) & channel_mask;
      shift.instruction = node.instruction;
      shift.out = model_shift(k, shift.scan_in, shift.ce);
      shift.last = shift.index == node.length - 1;
      host.queue.push_back(shift);

      // Compare under mask; channels at and above the core's own are not compared
      if (node.compare) {
        uint32_t xor_vector = (shift.out ^ expect) & mask & width_mask(w) & channel_mask;
        if (xor_vector) {
          ++failing_shifts_;
          if (failing_list_.size() < FAILING_LIST_LIMIT) failing_list_.push_back({pattern_count_, k, shift.index, xor_vector});
          sticky_ |= 1ull << k;
          HostLog& log = logs_[pattern_count_].hosts[k];
          if (static_cast<int>(log.entries.size()) < log_depth_) {
            LogEntry entry;
            entry.index = shift.index & 0xFFFF;
            entry.first_channel = __builtin_ctz(xor_vector);
            entry.xor_vector = xor_vector;
            log.entries.push_back(entry);
          } else if (log.not_logged < 0xFFFF) {
            ++log.not_logged;
          }
        }
      }
      ++host.next_frame;
    }
  }
}

// Frames of one compressed host: warm-up frames step the decompressor only, and each
// shift frame steps it, shifts its channels and compares the compacted scan-out
void ScanBench::compressed_frames(int k, size_t available) {
  const NodeConfig& node = config_.node[k];
  HostState& host = hosts_[k];
  const int frames = config_.frames;
  const int frame_bits = config_.frame_bits;
  const int inputs = node.inputs;
  const int inputs_log2 = std::max(0, compress_inputs_log2(inputs));
  const int warmup = node.warmup();
  const int first_used = frames - warmup - node.length;
  const uint32_t channel_mask = width_mask(channels_);
  const uint32_t width = width_mask(node.channels);

  // Cleared at the first used frame; frames before the pattern bring zero inputs
  if (host.next_frame < 0) {
    host.next_frame = std::max(0, first_used);
    host.decompressor = 0;
    for (int f = first_used; f < 0; ++f) host.decompressor = decompress_step(host.decompressor, 0, inputs_log2);
  }
  while (host.next_frame < frames) {
    const int f = host.next_frame;
    const size_t base = static_cast<size_t>(f) * frame_bits + node.slot_offset;
    if (base + node.slot_bits() > available) break;
    uint32_t frame_inputs = 0;
    uint8_t expect = 0, mask = 0;
    for (int i = 0; i < inputs; ++i) frame_inputs |= static_cast<uint32_t>(pattern_bits_[base + i]) << i;
    if (node.compare) {
      for (int o = 0; o < COMPACT_OUTPUTS; ++o) {
        expect |= static_cast<uint8_t>(pattern_bits_[base + inputs + o] << o);
        mask |= static_cast<uint8_t>(pattern_bits_[base + inputs + COMPACT_OUTPUTS + o] << o);
      }
    }
    host.decompressor = decompress_step(host.decompressor, frame_inputs, inputs_log2);
    ++host.next_frame;
    const int u = f - first_used;
    if (u < warmup) continue;

    ExpectedScan shift;
    shift.pattern = pattern_count_;
    shift.index = u - warmup;
    shift.scan_in = decompress_channels(host.decompressor, 32) & width & channel_mask;
    shift.ce = width & channel_mask;
    shift.instruction = node.instruction;
    shift.out = model_shift(k, shift.scan_in, shift.ce);
    shift.last = shift.index == node.length - 1;
    host.queue.push_back(shift);

    // Compare the compacted scan-out under the mask bits
    if (node.compare) {
      const uint8_t outputs = compact(shift.out & width & channel_mask);
      const uint8_t xor_vector = static_cast<uint8_t>((outputs ^ expect) & mask);
      if (xor_vector) {
        ++failing_shifts_;
        if (failing_list_.size() < FAILING_LIST_LIMIT) failing_list_.push_back({pattern_count_, k, shift.index, xor_vector});
        sticky_ |= 1ull << k;
        HostLog& log = logs_[pattern_count_].hosts[k];
        if (static_cast<int>(log.entries.size()) < log_depth_) {
          LogEntry entry;
          entry.index = shift.index & 0xFFFF;
          entry.first_channel = __builtin_ctz(xor_vector);
          entry.xor_vector = xor_vector | static_cast<uint32_t>(mask) << 8;
          entry.compacted = true;
          log.entries.push_back(entry);
        } else if (log.not_logged < 0xFFFF) {
          ++log.not_logged;
        }
      }
    }
  }
}

void ScanBench::finish_pattern() {
  const uint32_t channel_mask = width_mask(channels_);
  int max_capture = 0;
  bool test = false;
  for (const NodeConfig& node : config_.node) {
    if (!node.active) continue;
    max_capture = std::max(max_capture, node.capture);
    test = test || wir_test(node.instruction);
  }
  for (int k = 0; k < num_nodes_; ++k) {
    const NodeConfig& node = config_.node[k];
    if (!node.active) continue;
    ExpectedScan window;
    window.capture = true;
    window.pattern = pattern_count_;
    window.instruction = node.instruction;
    window.capture_cycles = wir_test(node.instruction) ? node.capture - 1 : node.capture;
    window.gap = max_capture + CAPTURE_MARGIN + (test ? num_nodes_ - 1 : 0);
    window.ce = node.capture_ce_mask & channel_mask;
    hosts_[k].queue.push_back(window);
  }
  model_windows();
  for (auto& host : hosts_) host.next_frame = -1;
  pattern_bits_.clear();
  ++pattern_count_;
}

uint32_t ScanBench::pins(int node, uint32_t scan_in, bool shift, bool capture, uint32_t ce,
                         uint64_t cycle) {
  HostState& host = hosts_[node];
  CoreModel& core = pin_cores_[node];
  char text[256];
  // A wrapped core follows core_pins, which has already acted on this edge
  const bool wrapped = is_wrapped(node);
  const uint32_t internal_mask = wrapped ? width_mask(channels_ - WRAP_WBR_CHAINS) : 0xFFFFFFFFu;
  const uint32_t core_before = wrapped && host.core_cycle == cycle ? host.core_scan_before : core.scan_out();
  while (!host.queue.empty() && host.queue.front().root_gap) {
    host.gap_config = static_cast<int64_t>(host.queue.front().pattern);
    host.queue.pop_front();
  }

  // Nothing on the WPP while the WSP loads the WIR or shifts serially
  if ((shift || capture) && host.wir_step >= 0) {
    snprintf(text, sizeof text, "scan: host %d shifts or captures during its WIR load (cycle %lu)", node,
             static_cast<unsigned long>(cycle));
    report(text);
  }
  if (host.serial_cycle == cycle && (shift || capture || scan_in != 0 || ce != 0)) {
    snprintf(text, sizeof text,
             "scan: host %d drives scan_shift %d scan_capture %d scan_in %08x scan_ce %08x in a serial "
             "shift cycle, expected all low (cycle %lu)",
             node, shift, capture, scan_in, ce, static_cast<unsigned long>(cycle));
    report(text);
  }

  // Close a capture window that has ended
  if (host.window_open && !capture) {
    if (host.window_cycles != host.window_expected) {
      snprintf(text, sizeof text, "scan: host %d capture window of %d cycles, expected %d (cycle %lu)",
               node, host.window_cycles, host.window_expected, static_cast<unsigned long>(cycle));
      report(text);
    }
    host.window_open = false;
    ++windows_seen_;
  }

  if (shift && capture) {
    snprintf(text, sizeof text, "scan: host %d shifts while its capture window is open (cycle %lu)",
             node, static_cast<unsigned long>(cycle));
    report(text);
  }

  // Logic BIST run: its first shift starts it, and from then on every cycle is fixed
  if (host.armed && !host.ended) {
    bool at_marker = !host.queue.empty() && host.queue.front().lbist;
    if (!host.started && at_marker && shift) {
      host.started = true;
      note_activity(node, cycle, "starts a logic BIST run");
      run_cycle(node, scan_in, shift, capture, ce, cycle);
      return core.scan_out();
    }
    if (host.started && run_cycle(node, scan_in, shift, capture, ce, cycle)) return core.scan_out();
    if (!host.started && at_marker && capture && !host.window_open) {
      snprintf(text, sizeof text,
               "scan: host %d raises scan_capture before its logic BIST run has started (cycle %lu)",
               node, static_cast<unsigned long>(cycle));
      report(text);
    }
  }

  if (shift) {
    bool loaded = false;
    if (host.queue.empty() || host.queue.front().capture || host.queue.front().lbist ||
        host.queue.front().wir_load || wir_serial(host.queue.front().instruction)) {
      snprintf(text, sizeof text, "scan: host %d shifts with no shift expected (cycle %lu)%s", node,
               static_cast<unsigned long>(cycle),
               host.queue.empty()                  ? ""
               : host.queue.front().lbist          ? ", a logic BIST run was expected"
               : host.queue.front().wir_load       ? ", a WIR load was expected"
               : host.queue.front().capture        ? ", a capture window was expected"
                                                   : ", a serial shift on the WSP was expected");
      report(text);
    } else {
      const ExpectedScan& expected = host.queue.front();
      loaded = expected.last;
      if (scan_in != expected.scan_in || ce != expected.ce) {
        snprintf(text, sizeof text,
                 "scan: host %d pattern %u shift %d: scan_in %08x ce %08x, expected scan_in %08x "
                 "ce %08x (cycle %lu)",
                 node, expected.pattern, expected.index, scan_in, ce, expected.scan_in,
                 expected.ce, static_cast<unsigned long>(cycle));
        report(text);
      }
      if ((core_before & internal_mask) != (expected.out & internal_mask)) {
        snprintf(text, sizeof text,
                 "scan: core %d shows scan_out %08x at pattern %u shift %d, model %08x", node,
                 core_before & internal_mask, expected.pattern, expected.index,
                 expected.out & internal_mask);
        report(text);
      }
      host.queue.pop_front();
    }
    note_activity(node, cycle, "shifts");
    // Check the quiet gap after the previous capture marker
    if (host.window_gap >= 0) {
      if (cycle < host.window_start + host.window_gap + 1) {
        snprintf(text, sizeof text,
                 "scan: host %d shifts %lu cycles after its capture window opened, gap G = %d",
                 node, static_cast<unsigned long>(cycle - host.window_start), host.window_gap);
        report(text);
      }
      host.window_gap = -1;
    }
    if (!wrapped) core.shift(scan_in, ce);
    if (wrapped) mirror_shift(node, scan_in, ce);
    if (loaded) {
      host.loaded.resize(core.channels());
      for (int c = 0; c < core.channels(); ++c) host.loaded[c] = core.chain(c);
    }
    if (shifts_seen_ == 0) first_shift_cycle_ = cycle;
    last_shift_cycle_ = cycle;
    ++shifts_seen_;
    scan_bits_seen_ += __builtin_popcount(ce);
    host.last_scan_in = scan_in;
  } else if (capture) {
    uint64_t start_offset = 0;
    if (!host.window_open) {
      if (host.queue.empty() || !host.queue.front().capture) {
        snprintf(text, sizeof text, "scan: host %d opens a capture window with %s (cycle %lu)",
                 node,
                 host.queue.empty()               ? "nothing expected"
                 : host.queue.front().lbist ? "a logic BIST run expected"
                                            : "shifts still expected",
                 static_cast<unsigned long>(cycle));
        if (!(host.queue.empty() ? false : host.queue.front().lbist)) report(text);
        host.window_expected = 0;
        host.window_ce = ce;
      } else {
        const ExpectedScan& window = host.queue.front();
        const bool test = wir_test(window.instruction);
        host.window_expected = window.capture_cycles;
        host.window_ce = window.ce;
        host.window_gap = window.gap;
        if (test && !(host.update_cycle + 1 == cycle && updates_seen_ > 0)) {
          snprintf(text, sizeof text,
                   "scan: host %d opens its window under %s without update_wr alone in the cycle "
                   "before (cycle %lu)",
                   node, wir_name(window.instruction), static_cast<unsigned long>(cycle));
          report(text);
        }
        note_activity(node, test ? cycle - num_nodes_ + node : cycle, "opens a capture window");

        // Every host sees the marker one cycle after the host before it, and one under a
        // test instruction opens its window as node N - 1 would
        int64_t base = static_cast<int64_t>(cycle) - (test ? num_nodes_ : node);
        if (test) start_offset = static_cast<uint64_t>(num_nodes_ - node);
        auto known = window_base_.find(window.pattern);
        if (known == window_base_.end()) {
          window_base_[window.pattern] = base;
          if (window_base_.size() > 64) window_base_.erase(window_base_.begin());
        } else if (known->second != base) {
          snprintf(text, sizeof text,
                   "scan: pattern %u capture window opens at host %d in cycle %lu, %ld cycles off "
                   "the one-cycle-per-node timing of other hosts",
                   window.pattern, node, static_cast<unsigned long>(cycle),
                   static_cast<long>(base - known->second));
          report(text);
        }
        host.queue.pop_front();
      }
      host.window_open = true;
      host.window_cycles = 0;
      // The gap counts from where the window of the pattern's marker would open at this host
      host.window_start = cycle - start_offset;
    }
    if (ce != host.window_ce) {
      snprintf(text, sizeof text, "scan: host %d capture ce %08x, expected %08x (cycle %lu)", node,
               ce, host.window_ce, static_cast<unsigned long>(cycle));
      report(text);
    }
    ++host.window_cycles;
    if (!wrapped) core.capture(ce);
  } else {
    if (ce != 0 && !host.reported_ce) {
      snprintf(text, sizeof text, "scan: host %d scan_ce %08x outside shift and capture (cycle %lu)",
               node, ce, static_cast<unsigned long>(cycle));
      report(text);
      host.reported_ce = true;
    }
    // A serial shift takes scan_in low, checked above
    if (host.serial_cycle == cycle) host.last_scan_in = scan_in;
    if (scan_in != host.last_scan_in) {
      snprintf(text, sizeof text, "scan: host %d scan_in changed to %08x without a shift (cycle %lu)",
               node, scan_in, static_cast<unsigned long>(cycle));
      report(text);
      host.last_scan_in = scan_in;
    }
  }
  return core.scan_out();
}

void ScanBench::on_fail_log(const std::vector<uint32_t>& payload, uint32_t max_words) {
  char text[256];
  ++fail_logs_seen_;
  if (payload.empty()) {
    report("scan: empty FAIL_LOG");
    return;
  }
  if (payload.size() > max_words) {
    snprintf(text, sizeof text, "scan: FAIL_LOG of %zu words over the limit of %u", payload.size(),
             max_words);
    report(text);
  }
  const uint32_t pattern_field = payload[0] & 0xFFFF;
  const bool last = (payload[0] >> 16) & 1;
  if (payload[0] >> 17) report("scan: FAIL_LOG pattern word has bits set above 16");

  // Find the pattern this packet must belong to
  auto it = logs_.lower_bound(logged_through_);
  if (it == logs_.end()) {
    snprintf(text, sizeof text, "scan: FAIL_LOG for pattern %u with no failing pattern predicted",
             pattern_field);
    report(text);
    return;
  }
  const uint32_t pattern = it->first;
  if ((pattern & 0xFFFF) != pattern_field) {
    snprintf(text, sizeof text, "scan: FAIL_LOG for pattern %u, expected pattern %u", pattern_field,
             pattern & 0xFFFF);
    report(text);
  }
  PatternLog& predicted = it->second;

  // A continued pattern must not have had room for this packet's first record
  size_t position = 1;
  bool first_record = true;
  while (position < payload.size()) {
    uint32_t host_word = payload[position];
    int host = host_word & 0x3F;
    int entries = (host_word >> 8) & 0x1F;
    uint32_t not_logged = host_word >> 16;
    if (host_word & 0xE0C0) report("scan: FAIL_LOG host word has reserved bits set");
    size_t record_words = 1 + 2 * static_cast<size_t>(entries);
    if (first_record && log_open_ && log_pattern_ == pattern &&
        log_last_packet_words_ + record_words <= log_last_max_) {
      snprintf(text, sizeof text,
               "scan: pattern %u log split early: host %d record of %zu words fitted the previous "
               "packet of %zu words",
               pattern, host, record_words, log_last_packet_words_);
      report(text);
    }
    first_record = false;
    if (log_open_ && log_pattern_ == pattern && host <= log_last_host_) {
      snprintf(text, sizeof text, "scan: pattern %u host %d record out of host order", pattern,
               host);
      report(text);
    }
    log_last_host_ = host;
    auto host_it = predicted.hosts.find(host);
    if (host_it == predicted.hosts.end()) {
      snprintf(text, sizeof text, "scan: pattern %u has a record for host %d with no failing shift",
               pattern, host);
      report(text);
    } else {
      const HostLog& log = host_it->second;
      if (entries != static_cast<int>(log.entries.size()) || not_logged != log.not_logged) {
        snprintf(text, sizeof text,
                 "scan: pattern %u host %d: %d entries and %u not logged, expected %zu and %u",
                 pattern, host, entries, not_logged, log.entries.size(), log.not_logged);
        report(text);
      }
      for (int e = 0; e < entries && e < static_cast<int>(log.entries.size()); ++e) {
        if (position + 2 + 2 * e >= payload.size()) break;
        uint32_t word_a = payload[position + 1 + 2 * e];
        uint32_t word_b = payload[position + 2 + 2 * e];
        const LogEntry& entry = log.entries[e];
        if ((word_a & 0xFFFF) != static_cast<uint32_t>(entry.index) ||
            ((word_a >> 16) & 0x1F) != static_cast<uint32_t>(entry.first_channel) ||
            ((word_a >> 21) & 1) != (entry.compacted ? 1u : 0u) || (word_a >> 22) != 0 ||
            word_b != entry.xor_vector) {
          snprintf(text, sizeof text,
                   "scan: pattern %u host %d entry %d: %08x %08x, expected shift %d %s %d%s xor "
                   "%08x",
                   pattern, host, e, word_a, word_b, entry.index,
                   entry.compacted ? "output" : "channel", entry.first_channel,
                   entry.compacted ? " compacted" : "", entry.xor_vector);
          report(text);
        }
      }
      predicted.hosts.erase(host_it);
    }
    position += record_words;
  }
  if (position != payload.size()) report("scan: FAIL_LOG ends inside a host record");

  if (last) {
    if (!predicted.hosts.empty()) {
      snprintf(text, sizeof text, "scan: pattern %u log ended without %zu host records", pattern,
               predicted.hosts.size());
      report(text);
    }
    logs_.erase(pattern);
    logged_through_ = pattern + 1;
    log_open_ = false;
    log_last_host_ = -1;
  } else {
    log_open_ = true;
    log_pattern_ = pattern;
    log_last_packet_words_ = payload.size();
    log_last_max_ = max_words;
  }
}

bool ScanBench::idle() const {
  for (const auto& host : hosts_)
    if (!host.queue.empty() || host.window_open) return false;
  for (const PendingResult& pending : results_)
    if (!pending.may_be_cut) return false;
  return logs_.empty() && !log_open_ && !run_active_;
}

std::string ScanBench::pending_text() const {
  std::string text;
  char line[160];
  if (run_active_) {
    snprintf(line, sizeof line, "logic BIST run %s (map %016llx); ",
             lbist_state() == LbistState::RUNNING ? "running" : "ended at the pins, no LBIST_RESULT",
             static_cast<unsigned long long>(run_.map));
    text += line;
  }
  for (const PendingResult& pending : results_) {
    if (pending.may_be_cut) continue;
    snprintf(line, sizeof line, "an LBIST_RESULT %s expected at the %s; ",
             pending.resend ? "of a result read" : "of a run",
             pending.destination < 0 ? "destination RESULT_ROUTE gives"
                                     : pending.destination ? "mailbox" : "port");
    text += line;
  }
  for (int k = 0; k < num_nodes_; ++k) {
    const HostState& host = hosts_[k];
    if (host.queue.empty() && !host.window_open) continue;
    snprintf(line, sizeof line, "host %d: %zu shifts or windows pending%s; ", k, host.queue.size(),
             host.window_open ? ", window open" : "");
    text += line;
  }
  if (!logs_.empty()) {
    snprintf(line, sizeof line, "%zu failing patterns not reported (first %u", logs_.size(),
             logs_.begin()->first);
    text += line;
    for (const auto& [host, log] : logs_.begin()->second.hosts) {
      snprintf(line, sizeof line, ", host %d with %zu entries", host, log.entries.size());
      text += line;
      for (const LogEntry& entry : log.entries) {
        snprintf(line, sizeof line, " [shift %d xor %08x]", entry.index, entry.xor_vector);
        text += line;
      }
    }
    text += "); ";
  }
  return text;
}

// ---------------------------------------------------------------------------
// Core wrappers
// ---------------------------------------------------------------------------

void ScanBench::set_wrapped(uint64_t mask) {
  wrapped_ = num_nodes_ >= 64 ? mask : mask & ((1ull << num_nodes_) - 1);
  for (int k = 0; k < num_nodes_; ++k) {
    const int chains = is_wrapped(k) ? channels_ - WRAP_WBR_CHAINS : -1;
    model_cores_[k].set_wrapped_chains(chains);
    pin_cores_[k].set_wrapped_chains(chains);
  }
}

void ScanBench::set_wrapper_wir(int node, int opcode) {
  model_wrappers_[node].wir = opcode & 0xF;
  pin_wrappers_[node].wir = opcode & 0xF;
  hosts_[node].pin_opcode = opcode & 0xF;
}

void ScanBench::reset_wrapper(int node) {
  model_wrappers_[node].reset();
  pin_wrappers_[node].reset();
  hosts_[node].pin_opcode = WS_BYPASS;
}

uint32_t ScanBench::core_state(int node) const {
  return pin_cores_[node].core_state(channels_ - WRAP_WBR_CHAINS);
}

std::vector<uint32_t> ScanBench::model_func_out() const { return network_func_out(model_view()); }

uint32_t ScanBench::model_shift(int node, uint32_t scan_in, uint32_t ce) {
  return network_shift(model_view(), config_, node, scan_in, ce);
}

void ScanBench::model_windows() { network_windows(model_view(), config_); }

NetworkView ScanBench::model_view() const {
  return {num_nodes_, channels_, wrapped_, driver_, &faults_,
          const_cast<std::vector<CoreModel>*>(&model_cores_),
          const_cast<std::vector<WrapperState>*>(&model_wrappers_)};
}

uint32_t ScanBench::predicted_func_out(int node) const { return model_func_out()[node]; }

uint32_t ScanBench::predicted_core_in(int node) const {
  const std::vector<uint32_t> in = interconnect_inputs(wrapped_, model_func_out(), driver_, faults_);
  return model_wrappers_[node].core_in(in[node]);
}

void ScanBench::wsp_pins(int node, bool wsi, bool select_wir, bool shift_wr, bool capture_wr,
                         bool update_wr, bool wso, uint64_t cycle) {
  HostState& host = hosts_[node];
  char text[256];
  const unsigned long at = static_cast<unsigned long>(cycle);

  // The configuration of an instruction change has taken effect at a host with no load
  while (!host.queue.empty() && host.queue.front().root_gap) {
    host.gap_config = static_cast<int64_t>(host.queue.front().pattern);
    host.queue.pop_front();
  }
  if (static_cast<int>(shift_wr) + capture_wr + update_wr > 1) {
    snprintf(text, sizeof text, "wsp: host %d raises more than one of shift_wr, capture_wr, update_wr (cycle %lu)",
             node, at);
    report(text);
  }

  // WIR load: capture, four shifts with the opcode LSB first, update, all with select_wir
  if (host.wir_step >= 0 || (select_wir && !host.queue.empty() && host.queue.front().wir_load)) {
    if (host.wir_step < 0) {
      const ExpectedScan& load = host.queue.front();
      host.wir_step = 0;
      host.wir_opcode = static_cast<int>(load.scan_in);
      host.wir_readback = static_cast<int>(load.out);
      host.wir_config = static_cast<int64_t>(load.pattern);
      note_activity(node, cycle, "starts a WIR load");
      const int64_t base = static_cast<int64_t>(cycle) - node;
      auto known = wir_base_.find(load.pattern);
      if (known == wir_base_.end()) {
        wir_base_[load.pattern] = base;
        if (wir_base_.size() > 64) wir_base_.erase(wir_base_.begin());
        check_gaps();
      } else if (known->second != base) {
        snprintf(text, sizeof text,
                 "wsp: host %d starts its WIR load in cycle %lu, %ld cycles off the one-cycle-per-node "
                 "timing of other hosts",
                 node, at, static_cast<long>(base - known->second));
        report(text);
      }
      host.queue.pop_front();
    }
    const int step = host.wir_step;
    const bool want_shift = step >= 1 && step <= WIR_BITS;
    const bool want_wsi = want_shift ? (host.wir_opcode >> (step - 1)) & 1 : wsi;
    if (!select_wir || capture_wr != (step == 0) || shift_wr != want_shift ||
        update_wr != (step == WIR_LOAD_LENGTH - 1) || wsi != want_wsi) {
      snprintf(text, sizeof text,
               "wsp: host %d WIR load of %s cycle %d: select_wir %d capture_wr %d shift_wr %d update_wr %d "
               "wsi %d (cycle %lu)",
               node, wir_name(host.wir_opcode), step, select_wir, capture_wr, shift_wr, update_wr, wsi, at);
      report(text);
    }
    if (want_shift && is_wrapped(node) && wso != (((host.wir_readback >> (step - 1)) & 1) != 0)) {
      snprintf(text, sizeof text, "wsp: host %d WIR readback bit %d is %d, model %d (cycle %lu)", node,
               step - 1, wso, (host.wir_readback >> (step - 1)) & 1, at);
      report(text);
    }
    if (++host.wir_step == WIR_LOAD_LENGTH) {
      host.wir_step = -1;
      host.wir_end = cycle;
      host.gap_config = host.wir_config;
      host.pin_opcode_before = host.pin_opcode;
      host.pin_opcode = host.wir_opcode;
      ++wir_loads_seen_;
    }
    host.last_wsi = wsi;
    return;
  }
  if (select_wir) {
    snprintf(text, sizeof text, "wsp: host %d raises select_wir outside a WIR load (cycle %lu)", node, at);
    report(text);
  }

  // Serial shift of channel 0 through the WSP
  if (shift_wr) {
    if (host.queue.empty() || host.queue.front().capture || host.queue.front().lbist ||
        host.queue.front().wir_load || !wir_serial(host.queue.front().instruction)) {
      snprintf(text, sizeof text, "wsp: host %d raises shift_wr with no serial shift expected (cycle %lu)",
               node, at);
      report(text);
    } else {
      const ExpectedScan& expected = host.queue.front();
      if (wsi != ((expected.scan_in & 1) != 0)) {
        snprintf(text, sizeof text, "wsp: host %d pattern %u serial shift %d: wsi %d, expected %u (cycle %lu)",
                 node, expected.pattern, expected.index, wsi, expected.scan_in & 1, at);
        report(text);
      }
      if (wso != ((expected.out & 1) != 0)) {
        snprintf(text, sizeof text, "wsp: wrapper %d shows wso %d at pattern %u serial shift %d, model %u (cycle %lu)",
                 node, wso, expected.pattern, expected.index, expected.out & 1, at);
        report(text);
      }
      if (host.window_gap >= 0) {
        if (cycle < host.window_start + host.window_gap + 1) {
          snprintf(text, sizeof text, "wsp: host %d shifts %lu cycles after its capture window opened, gap G = %d",
                   node, static_cast<unsigned long>(cycle - host.window_start), host.window_gap);
          report(text);
        }
        host.window_gap = -1;
      }
      note_activity(node, cycle, "shifts on the WSP");
      host.queue.pop_front();
      ++serial_shifts_seen_;
      host.serial_cycle = cycle;
      ++shifts_seen_;
      ++scan_bits_seen_;
      if (shifts_seen_ == 1) first_shift_cycle_ = cycle;
      last_shift_cycle_ = cycle;
    }
  } else if (wsi != host.last_wsi && !update_wr && !capture_wr) {
    snprintf(text, sizeof text, "wsp: host %d wsi changed without a shift (cycle %lu)", node, at);
    report(text);
  }
  host.last_wsi = wsi;

  // The pin-side WBR follows the WSP: serial shifts, the update and the capture (which
  // func_pins completes with this edge's functional values)
  if (is_wrapped(node)) {
    WrapperState& mirror = pin_wrappers_[node];
    mirror.wir = host.pin_opcode;
    const int opcode = mirror.decoded();
    if (shift_wr && wir_serial(opcode)) {
      for (int i = 0; i + 1 < WRAP_CELLS; ++i) mirror.shift[i] = mirror.shift[i + 1];
      mirror.shift[WRAP_CELLS - 1] = wsi;
    }
    if (update_wr && wir_test(opcode)) mirror.update = mirror.shift;
    if (capture_wr && wir_test(opcode)) host.boundary_capture = cycle;
  }

  // Update alone in the cycle before the window's first capture
  if (update_wr) {
    const bool expected = !host.queue.empty() && host.queue.front().capture &&
                          wir_test(host.queue.front().instruction) && !host.window_open;
    if (!expected) {
      snprintf(text, sizeof text, "wsp: host %d raises update_wr outside a test window (cycle %lu)", node, at);
      report(text);
    }
    host.update_seen = true;
    host.update_cycle = cycle;
    ++updates_seen_;
  }
  if (capture_wr) {
    const bool expected = host.update_seen && host.update_cycle + 1 == cycle;
    if (!expected) {
      snprintf(text, sizeof text, "wsp: host %d raises capture_wr not right after update_wr (cycle %lu)", node, at);
      report(text);
    }
    host.update_seen = false;
  }
}

// A WPP shift at the pins moves the pin-side WBR chains under a parallel instruction;
// returns their part of scan_out before the edge
uint32_t ScanBench::mirror_shift(int node, uint32_t scan_in, uint32_t ce) {
  WrapperState& mirror = pin_wrappers_[node];
  mirror.wir = hosts_[node].pin_opcode;
  if (!wir_parallel(mirror.decoded())) return 0;
  const int internal = channels_ - WRAP_WBR_CHAINS;
  uint32_t out = 0;
  for (int c = 0; c < WRAP_WBR_CHAINS; ++c) {
    const auto [first, count] = wbr_chain_cells(c);
    const int channel = internal + c;
    out |= static_cast<uint32_t>(mirror.shift[first]) << channel;
    if (!((ce >> channel) & 1)) continue;
    for (int i = first; i + 1 < first + count; ++i) mirror.shift[i] = mirror.shift[i + 1];
    mirror.shift[first + count - 1] = (scan_in >> channel) & 1;
  }
  return out;
}

uint32_t ScanBench::core_pins(int node, uint32_t core_si, bool core_shift, bool core_capture,
                              uint32_t core_ce, uint64_t cycle) {
  HostState& host = hosts_[node];
  CoreModel& core = pin_cores_[node];
  const int internal = channels_ - WRAP_WBR_CHAINS;
  const uint32_t internal_mask = width_mask(internal);
  host.core_cycle = cycle;
  host.core_state_before = core.core_state(internal);
  host.core_scan_before = core.scan_out();
  host.core_ce_pending = 0;
  if (core_shift)
    core.shift(core_si & internal_mask, core_ce & internal_mask);
  else if (core_capture) {
    core.capture(core_ce & internal_mask);
    host.core_ce_pending = core_ce & internal_mask;
  }
  return core.scan_out() & internal_mask;
}

uint32_t ScanBench::core_io(int node, uint32_t core_in, uint64_t cycle) {
  HostState& host = hosts_[node];
  CoreModel& core = pin_cores_[node];
  const int internal = channels_ - WRAP_WBR_CHAINS;
  host.core_in_seen = core_in;
  if (host.core_cycle == cycle && host.core_ce_pending) {
    // Complete the capture of core_pins in this cycle with the inputs sampled before the
    // edge, where the wrapper holds them
    const int in_force = host.wir_end == cycle && wir_loads_seen_ > 0 ? host.pin_opcode_before : host.pin_opcode;
    if (wrapper_holds_inputs(wir_listed(in_force) ? in_force : WS_BYPASS))
      core.xor_inputs(host.core_ce_pending, core_in, internal);
    host.core_ce_pending = 0;
  }
  return core.core_state(internal);
}

void ScanBench::func_pins(int node, uint32_t func_in, uint32_t func_out, uint64_t cycle) {
  HostState& host = hosts_[node];
  char text[256];
  if (!is_wrapped(node)) return;
  if (host.boundary_capture == cycle && host.core_cycle == cycle) {
    WrapperState& mirror = pin_wrappers_[node];
    const uint32_t core_out = wrap_core_out(host.core_in_seen, host.core_state_before);
    for (int i = 0; i < WRAP_INPUTS; ++i)
      mirror.shift[i] = wir_extest(mirror.decoded()) ? (func_in >> i) & 1 : mirror.update[i];
    for (int o = 0; o < WRAP_OUTPUTS; ++o) mirror.shift[WRAP_INPUTS + o] = (core_out >> o) & 1;
  }
  if (host.reported_func) return;
  // A load's update acts at the edge that ends its last cycle
  const int in_force = host.wir_end == cycle && wir_loads_seen_ > 0 ? host.pin_opcode_before : host.pin_opcode;
  const int opcode = wir_listed(in_force) ? in_force : WS_BYPASS;
  const uint32_t in_mask = width_mask(WRAP_INPUTS);
  const uint32_t out_mask = width_mask(WRAP_OUTPUTS);
  const uint32_t core_in = host.core_cycle == cycle ? host.core_in_seen : 0;
  const bool have_core = host.core_cycle == cycle;
  std::string problem;
  switch (opcode) {
    case WS_BYPASS:
    case WS_PRELOAD:
      if (have_core && (core_in & in_mask) != (func_in & in_mask)) problem = "core_in differs from func_in";
      else if (have_core && (func_out & out_mask) != wrap_core_out(core_in, host.core_state_before))
        problem = "func_out differs from the core's outputs";
      break;
    case WS_SAFE:
      if ((func_out & out_mask) != WRAP_SAFE_OUTPUTS) problem = "func_out is not the safe value";
      else if (have_core && (core_in & in_mask) != WRAP_SAFE_INPUTS) problem = "core_in is not the safe value";
      break;
    case WS_CLAMP:
      // The model's U is valid while the model runs the same instruction
      if (config_.node[node].instruction == WS_CLAMP && host.queue.empty()) {
        const WrapperState& wrapper = model_wrappers_[node];
        if ((func_out & out_mask) != wrapper.update_outputs()) problem = "func_out is not the clamped value";
        else if (have_core && (core_in & in_mask) != wrapper.update_inputs()) problem = "core_in is not the clamped value";
      }
      break;
    case WS_INTEST:
    case WP_INTEST:
      if ((func_out & out_mask) != WRAP_SAFE_OUTPUTS) problem = "func_out is not the safe value";
      break;
    default:
      if (have_core && (core_in & in_mask) != WRAP_SAFE_INPUTS) problem = "core_in is not the safe value";
      break;
  }
  if (!problem.empty()) {
    snprintf(text, sizeof text, "wrap: node %d under %s: %s (func_in %02x func_out %02x core_in %02x, cycle %lu)",
             node, wir_name(opcode), problem.c_str(), func_in, func_out, core_in,
             static_cast<unsigned long>(cycle));
    report(text);
    host.reported_func = true;
  }
}

// ---------------------------------------------------------------------------
// Logic BIST
// ---------------------------------------------------------------------------

ScanBench::LbistVerdict ScanBench::accept_lbist(const std::vector<uint32_t>& payload,
                                                uint64_t cycle) {
  LbistVerdict verdict;
  const LbistPayload parsed = parse_lbist_payload(payload);

  // Rules of the payload and of the network
  std::string reason;
  if (parsed.patterns == 0) reason = "N is zero";
  else if (parsed.map == 0) reason = "the map is empty";
  else if (!parsed.length_ok) reason = "the length is not 3 + 3 H";
  else if (!parsed.seeds_ok) reason = "a seed is zero";
  else if (partial()) reason = "a pattern is partly sent";
  for (int k = 0; reason.empty() && k < 64; ++k) {
    if (!((parsed.map >> k) & 1)) continue;
    if (k >= num_nodes_) reason = "the map names a host beyond the node count";
    else if (!config_.node[k].active) reason = "the map names an inactive host";
    else if (wir_serial(config_.node[k].instruction)) reason = "the map names a host under a serial instruction";
  }
  if (run_active_) {
    verdict.refused = true;
    verdict.busy = reason.empty() ? 1 : -1;
    verdict.reason = "a logic BIST run is in progress" + (reason.empty() ? "" : ", and " + reason);
    return verdict;
  }
  if (!reason.empty()) {
    verdict.refused = true;
    verdict.reason = reason;
    return verdict;
  }

  // Arm the hosts of the map behind whatever they still have to shift
  run_ = LbistRunInfo();
  run_.valid = true;
  run_.patterns = parsed.patterns;
  run_.map = parsed.map;
  run_.accepted_cycle = cycle;
  run_.first_shift.assign(num_nodes_, 0);
  run_.last_shift.assign(num_nodes_, 0);
  run_.expected_cycles.assign(num_nodes_, 0);
  for (int k = 0; k < num_nodes_; ++k) {
    HostState& host = hosts_[k];
    host.armed = host.started = host.ended = host.stopped = false;
  }
  for (const LbistRecord& record : parsed.records) {
    HostState& host = hosts_[record.host];
    const NodeConfig& node = config_.node[record.host];
    host.armed = true;
    host.record = record;
    host.node = node;
    host.sequence = LbistSequence(node, channels_, parsed.patterns, record.seed, record.misr_mask);
    host.last_activity = 0;
    ExpectedScan marker;
    marker.lbist = true;
    marker.pattern = pattern_count_;
    host.queue.push_back(marker);
    run_.expected_cycles[record.host] = lbist_run_cycles(parsed.patterns, node.length, node.capture);
  }
  run_active_ = true;
  abort_possible_ = false;
  kept_map_ = parsed.map;

  // Pass over the results of earlier runs that an abort may have taken
  results_.erase(std::remove_if(results_.begin(), results_.end(),
                                [](const PendingResult& p) { return p.may_be_cut && !p.resend; }),
                 results_.end());
  PendingResult pending;
  pending.patterns_before = pattern_count_;
  pending.destination = -1;
  pending.due = cycle;
  results_.push_back(pending);
  ++lbist_runs_;
  return verdict;
}

ScanBench::LbistState ScanBench::lbist_state() const {
  if (!run_active_) return LbistState::IDLE;
  for (const HostState& host : hosts_)
    if (host.armed && !host.ended) return LbistState::RUNNING;
  return LbistState::ENDING;
}

bool ScanBench::lbist_started() const {
  if (!run_active_) return false;
  for (const HostState& host : hosts_)
    if (host.armed && host.started) return true;
  return false;
}

uint64_t ScanBench::lbist_cycles_left() const {
  uint64_t left = 0;
  if (!run_active_) return 0;
  for (const HostState& host : hosts_) {
    if (!host.armed || host.ended) continue;
    left = std::max(left, host.sequence.total_cycles() - host.sequence.cycle());
  }
  return left;
}

uint64_t ScanBench::lbist_sticky_open() const {
  uint64_t open = 0;
  if (!run_active_) return 0;
  for (int k = 0; k < num_nodes_; ++k)
    if (hosts_[k].armed && !hosts_[k].ended) open |= 1ull << k;
  return open;
}

void ScanBench::lbist_abort_expected() {
  if (run_active_) abort_possible_ = true;
}

uint32_t ScanBench::lbist_signature(int node, int patterns, uint32_t seed,
                                    uint32_t misr_mask) const {
  return lbist_signature(node, config_.node[node], patterns, seed, misr_mask);
}

uint32_t ScanBench::lbist_signature(int node, const NodeConfig& node_config, int patterns,
                                    uint32_t seed, uint32_t misr_mask) const {
  CoreModel core = model_cores_[node];
  core.set_unknown_channel(-1, 0);
  if (!is_wrapped(node)) return lbist_run_core(core, node_config, channels_, patterns, seed, misr_mask);
  LbistWrap wrap = lbist_wrap(node, node_config.instruction);
  return lbist_run_core(core, node_config, channels_, patterns, seed, misr_mask, nullptr, &wrap);
}

// Every armed host's run; the hosts do not act on each other, since a wrapped core takes
// its inputs into a capture only while its wrapper holds them
std::vector<uint32_t> ScanBench::lbist_signatures(std::vector<LbistRecord> records, int patterns,
                                                  const NetConfig* net_config) const {
  const NetConfig& config = net_config ? *net_config : config_;
  std::sort(records.begin(), records.end(),
            [](const LbistRecord& a, const LbistRecord& b) { return a.host < b.host; });
  std::vector<uint32_t> signatures;
  for (const LbistRecord& record : records)
    signatures.push_back(
        lbist_signature(record.host, config.node.at(record.host), patterns, record.seed, record.misr_mask));
  return signatures;
}

// Inputs a wrapped core takes into a capture of a run: those its wrapper holds, none on
// its functional connections
uint32_t ScanBench::run_core_in(int node, int opcode) const {
  WrapperState wrapper = model_wrappers_[node];
  wrapper.wir = opcode;
  return wrapper_holds_inputs(wrapper.decoded()) ? wrapper.core_in(0) : 0;
}

// The wrapper of a run, with the inputs it holds
LbistWrap ScanBench::lbist_wrap(int node, int opcode) const {
  LbistWrap wrap;
  wrap.wrapped = true;
  wrap.instruction = wir_listed(opcode) ? opcode : WS_BYPASS;
  wrap.internal_chains = channels_ - WRAP_WBR_CHAINS;
  WrapperState wrapper = model_wrappers_[node];
  wrapper.wir = wrap.instruction;
  wrap.core_in = wrapper_holds_inputs(wrapper.decoded()) ? wrapper.core_in(0) : 0;
  wrap.wbr = wrapper.shift;
  return wrap;
}

// One cycle of a started run at one host. Returns false when the host has stopped at an
// abort, and the cycle is then left to the ordinary checks.
bool ScanBench::run_cycle(int node, uint32_t scan_in, bool shift, bool capture, uint32_t ce,
                          uint64_t cycle) {
  HostState& host = hosts_[node];
  LbistSequence& sequence = host.sequence;
  CoreModel& pin = pin_cores_[node];
  CoreModel& model = model_cores_[node];
  const LbistSequence::Kind want = sequence.kind();
  char text[256];
  const bool wrapped = is_wrapped(node);
  const int internal = wrapped ? channels_ - WRAP_WBR_CHAINS : channels_;
  const uint32_t internal_mask = width_mask(internal);
  const uint32_t pin_before = wrapped && host.core_cycle == cycle ? host.core_scan_before : pin.scan_out();

  // The first shift fixes the start of every armed host, one cycle per node
  if (sequence.cycle() == 0) {
    const int64_t base = static_cast<int64_t>(cycle) - node;
    if (!run_.started) {
      run_.started = true;
      run_.base = base;
      run_.marker_cycle = static_cast<uint64_t>(base - LBIST_START_DELAY + num_nodes_);
    } else if (base != run_.base) {
      snprintf(text, sizeof text,
               "lbist: host %d starts its run in cycle %lu, %ld cycles off the start of the "
               "other armed hosts (host k one cycle after host k - 1)",
               node, static_cast<unsigned long>(cycle), static_cast<long>(base - run_.base));
      report(text);
    }
    run_.first_shift[node] = cycle;

    // The start marker follows the quiet gap after the last capture marker
    if (host.window_gap >= 0) {
      if (cycle < host.window_start + host.window_gap + 1) {
        snprintf(text, sizeof text,
                 "lbist: host %d starts its run %lu cycles after its capture window opened, gap "
                 "G = %d",
                 node, static_cast<unsigned long>(cycle - host.window_start), host.window_gap);
        report(text);
      }
      host.window_gap = -1;
    }
  }

  // A host stops at an abort: its next shift or capture cycle does not come
  const bool active = shift || capture;
  if (abort_possible_ && !active && (want == LbistSequence::SHIFT || want == LbistSequence::CAPTURE)) {
    host.stopped = true;
    end_host(node, cycle, false);
    return false;
  }

  // Check the pins against the run's cycle
  const uint32_t want_in = sequence.scan_in();
  const uint32_t want_ce = sequence.ce();
  const int phase = sequence.phase();
  const unsigned long at = static_cast<unsigned long>(sequence.cycle());
  switch (want) {
    case LbistSequence::SHIFT:
      if (!shift || capture || scan_in != want_in || ce != want_ce) {
        snprintf(text, sizeof text,
                 "lbist: host %d run cycle %lu (shift phase %d): shift %d capture %d scan_in %08x "
                 "ce %08x, expected a shift with scan_in %08x ce %08x (cycle %lu)",
                 node, at, phase, shift, capture, scan_in, ce, want_in, want_ce,
                 static_cast<unsigned long>(cycle));
        report(text);
      }
      if ((pin_before & internal_mask) != (model.scan_out() & internal_mask)) {
        snprintf(text, sizeof text,
                 "lbist: core %d shows scan_out %08x in run cycle %lu, model %08x", node,
                 pin_before & internal_mask, at, model.scan_out() & internal_mask);
        report(text);
      }
      break;
    case LbistSequence::CAPTURE:
      if (shift || !capture || ce != want_ce || scan_in != host.last_scan_in) {
        snprintf(text, sizeof text,
                 "lbist: host %d run cycle %lu (capture window after shift phase %d): shift %d "
                 "capture %d scan_in %08x ce %08x, expected capture with ce %08x and scan_in "
                 "held at %08x (cycle %lu)",
                 node, at, phase, shift, capture, scan_in, ce, want_ce, host.last_scan_in,
                 static_cast<unsigned long>(cycle));
        report(text);
      }
      break;
    default:
      if (shift || capture || ce != 0 || scan_in != host.last_scan_in) {
        snprintf(text, sizeof text,
                 "lbist: host %d run cycle %lu (idle after shift phase %d): shift %d capture %d "
                 "scan_in %08x ce %08x, expected idle with scan_in held at %08x (cycle %lu)",
                 node, at, phase, shift, capture, scan_in, ce, host.last_scan_in,
                 static_cast<unsigned long>(cycle));
        report(text);
      }
      break;
  }

  // The pin-side core follows the pins, the model's core the run, and the MISR takes what
  // the pin-side core shows
  uint32_t sample = pin_before;
  if (!wrapped) {
    if (shift)
      pin.shift(scan_in, ce);
    else if (capture)
      pin.capture(ce);
    if (want == LbistSequence::SHIFT)
      model.shift(want_in, want_ce);
    else if (want == LbistSequence::CAPTURE)
      model.capture(want_ce);
  } else {
    // The WBR chains' part of the scan-out comes from the pin-side WBR, and the model's
    // WBR follows the run
    const int opcode = config_.node[node].instruction;
    WrapperState& wrapper = model_wrappers_[node];
    sample &= internal_mask;
    if (shift) sample |= mirror_shift(node, scan_in, ce);
    if (wir_parallel(opcode) && want == LbistSequence::SHIFT) {
      for (int c = 0; c < WRAP_WBR_CHAINS; ++c) {
        const auto [first, count] = wbr_chain_cells(c);
        const int channel = internal + c;
        if (!((want_ce >> channel) & 1)) continue;
        for (int i = first; i + 1 < first + count; ++i) wrapper.shift[i] = wrapper.shift[i + 1];
        wrapper.shift[first + count - 1] = (want_in >> channel) & 1;
      }
    }
    if (opcode != WP_EXTEST) {
      if (want == LbistSequence::SHIFT)
        model.shift(want_in & internal_mask, want_ce & internal_mask);
      else if (want == LbistSequence::CAPTURE)
        model.capture(want_ce & internal_mask, run_core_in(node, opcode), internal);
    }
  }
  if (shift) {
    host.last_scan_in = scan_in;
    run_.last_shift[node] = cycle;
    ++lbist_shifts_;
  }
  if (active) host.last_activity = cycle;
  sequence.step(want == LbistSequence::SHIFT ? sample : 0);
  if (sequence.kind() == LbistSequence::DONE) end_host(node, cycle, true);
  return true;
}

// A host's run has ended at the pins: keep its result and pass on to what follows
void ScanBench::end_host(int node, uint64_t cycle, bool complete) {
  HostState& host = hosts_[node];
  host.ended = true;
  host.stop_cycle = cycle;
  LbistEntry entry;
  entry.host = node;
  entry.aborted = !complete;
  entry.patterns = static_cast<uint32_t>(host.started ? host.sequence.windows_done() : 0);
  entry.signature = host.started ? host.sequence.misr() : 0;
  entry.pass = complete && entry.signature == host.record.expected;
  if (complete && !entry.pass) sticky_ |= 1ull << node;
  kept_[node] = entry;
  if (!host.queue.empty() && host.queue.front().lbist) host.queue.pop_front();
  const uint64_t end = complete ? run_.last_shift[node] : cycle;
  run_.end_cycle = std::max(run_.end_cycle, end);
}

// The run's result has left the merger: every armed host has ended
void ScanBench::settle_run(uint64_t cycle) {
  if (!run_active_) return;
  char text[200];
  for (auto it = results_.rbegin(); it != results_.rend(); ++it) {
    if (it->resend || it->settled) continue;
    it->due = run_due();
    it->settled = true;
    break;
  }
  bool any_started = false;
  for (int k = 0; k < num_nodes_; ++k) any_started |= hosts_[k].armed && hosts_[k].started;
  for (int k = 0; k < num_nodes_; ++k) {
    HostState& host = hosts_[k];
    if (!host.armed || host.ended) continue;
    if (!abort_possible_) {
      snprintf(text, sizeof text, "lbist: the run ended with host %d %s", k,
               host.started ? "still running" : "armed and never started");
      report(text);
    } else if (!host.started && any_started) {
      snprintf(text, sizeof text,
               "lbist: host %d never started its run while other armed hosts did", k);
      report(text);
    }
    host.stopped = host.started;
    end_host(k, cycle, false);
  }

  // Every host stopped at one abort marker passing one node per cycle
  if (abort_possible_ && any_started) {
    int64_t low = INT64_MIN, high = INT64_MAX;
    for (int k = 0; k < num_nodes_; ++k) {
      const HostState& host = hosts_[k];
      if (!host.armed || !host.started) continue;
      const int64_t after = static_cast<int64_t>(host.last_activity) + 1 - k;
      low = std::max(low, after);
      if (host.stopped) high = std::min(high, static_cast<int64_t>(host.stop_cycle) - k);
    }
    if (low > high) {
      snprintf(text, sizeof text,
               "lbist: the hosts stopped at points that no single abort marker explains "
               "(abort after cycle %ld and by cycle %ld, node 0 time)",
               static_cast<long>(low - 1), static_cast<long>(high));
      report(text);
    }
  }
  run_active_ = false;
  abort_possible_ = false;
}

void ScanBench::lbist_settle(uint64_t cycle) { settle_run(cycle); }

void ScanBench::expect_lbist_resend(bool mailbox) {
  PendingResult pending;
  pending.resend = true;
  pending.destination = mailbox ? 1 : 0;
  for (int k = 0; k < num_nodes_; ++k) {
    if (!((kept_map_ >> k) & 1)) continue;
    if (kept_[k]) pending.entries.push_back(*kept_[k]);
  }
  results_.push_back(pending);
}

// Earliest cycle at which the merger can start the result of the run in progress: after
// the last host has ended, or stopped after its last activity
uint64_t ScanBench::run_due() const {
  uint64_t due = run_.accepted_cycle;
  for (const HostState& host : hosts_) {
    if (!host.armed) continue;
    if (host.ended)
      due = std::max(due, host.stop_cycle);
    else if (host.started)
      due = std::max(due, host.last_activity + 1);
  }
  return due;
}

void ScanBench::route_write_issued(uint64_t cycle, bool mailbox) {
  RouteWrite write;
  write.issued = cycle;
  write.before = route_mailbox_;
  write.after = mailbox;
  route_writes_.push_back(write);
  route_mailbox_ = mailbox;
}

void ScanBench::route_write_answered(uint64_t cycle, bool taken, bool mailbox) {
  for (RouteWrite& write : route_writes_) {
    if (write.answered != UINT64_MAX) continue;
    write.answered = cycle;
    if (!taken) write.after = write.before;
    route_mailbox_ = route_writes_.back().after;
    return;
  }

  // A write issued before rst_n and carried out after it
  if (!taken) return;
  route_write_issued(cycle, mailbox);
  route_writes_.back().answered = cycle;
}

// Routes in force at some cycle from low to high, a write counting as either value from
// its issue to its answer
void ScanBench::routes_between(uint64_t low, uint64_t high, bool* port, bool* mailbox) const {
  bool value = route_base_;
  *port = *mailbox = false;
  for (const RouteWrite& write : route_writes_) {
    if (write.answered < low) {
      value = write.after;
      continue;
    }
    if (write.issued > high) break;
    (write.before ? *mailbox : *port) = true;
    (write.after ? *mailbox : *port) = true;
  }
  (value ? *mailbox : *port) = true;
}

bool ScanBench::may_go(const PendingResult& pending, bool mailbox, uint64_t cycle) const {
  if (pending.destination >= 0) return pending.destination == (mailbox ? 1 : 0);
  const uint64_t low = pending.settled ? pending.due : run_due();
  bool port = false, box = false;
  routes_between(low, std::max(low, cycle), &port, &box);
  return mailbox ? box : port;
}

std::deque<ScanBench::PendingResult>::iterator ScanBench::next_result(bool mailbox, uint64_t cycle) {
  return std::find_if(results_.begin(), results_.end(),
                      [&](const PendingResult& p) { return may_go(p, mailbox, cycle); });
}

size_t ScanBench::lbist_results_pending(bool mailbox) const {
  return static_cast<size_t>(std::count_if(results_.begin(), results_.end(), [mailbox](const PendingResult& p) {
    return p.destination < 0 || p.destination == (mailbox ? 1 : 0);
  }));
}

void ScanBench::lbist_result_lost(uint64_t cycle) {
  auto it = next_result(true, cycle);
  if (it == results_.end()) {
    report("lbist: no LBIST_RESULT was expected at the mailbox");
    return;
  }
  if (!it->resend && !it->settled) settle_run(cycle);
  results_.erase(it);
}

void ScanBench::lbist_result_may_be_cut(uint64_t cycle) {
  auto it = next_result(false, cycle);
  if (it == results_.end()) {
    report("lbist: no LBIST_RESULT was expected at the port");
    return;
  }
  it->may_be_cut = true;
  it->destination = 0;
}

bool ScanBench::check_lbist_entries(const std::vector<LbistEntry>& want, const LbistResult& got,
                                    const char* what) {
  char text[300];
  bool ok = true;
  if (got.entries.size() != want.size()) {
    snprintf(text, sizeof text, "lbist: %s has %zu entries, model %zu", what, got.entries.size(),
             want.size());
    report(text);
    ok = false;
  }
  for (size_t e = 0; e < got.entries.size() && e < want.size(); ++e) {
    const LbistEntry& g = got.entries[e];
    const LbistEntry& w = want[e];
    bool same = g.host == w.host && g.pass == w.pass && g.aborted == w.aborted &&
                g.patterns == w.patterns && (w.aborted || g.signature == w.signature);
    if (!same) {
      snprintf(text, sizeof text, "lbist: %s entry %zu: %s, model %s%s", what, e,
               g.describe().c_str(), w.describe().c_str(),
               w.aborted ? " (signature of an aborted run not compared)" : "");
      report(text);
      ok = false;
    }
  }
  return ok;
}

bool ScanBench::on_lbist_result(const std::vector<uint32_t>& payload, bool at_port,
                                uint64_t start_cycle) {
  char text[300];
  ++lbist_results_;
  const LbistResult got = decode_lbist_result(payload);
  bool ok = true;
  if (!got.problem.empty()) {
    report("lbist: LBIST_RESULT format: " + got.problem);
    ok = false;
  }
  auto it = next_result(!at_port, start_cycle);

  // Pass over results at the port that PORT_CTRL.ABORT has taken
  while (at_port && it != results_.end() && it->may_be_cut && it->resend != got.resend) {
    if (!it->resend && !it->settled) settle_run(start_cycle);
    it = results_.erase(it);
    it = std::find_if(it, results_.end(), [&](const PendingResult& p) { return may_go(p, false, start_cycle); });
  }
  if (it == results_.end()) {
    snprintf(text, sizeof text, "lbist: LBIST_RESULT (%zu entries%s) at the %s, none expected there%s",
             got.entries.size(), got.resend ? ", sent again" : "", at_port ? "port" : "mailbox",
             results_.empty() ? "" : " (one is expected at the other destination)");
    report(text);
    return false;
  }
  PendingResult pending = *it;
  results_.erase(it);
  if (got.resend != pending.resend) {
    snprintf(text, sizeof text, "lbist: LBIST_RESULT with bit 16 %s, expected the %s", 
             got.resend ? "set" : "clear",
             pending.resend ? "result of a CONTROL result read" : "result at the end of a run");
    report(text);
    ok = false;
  }
  if (pending.resend) return check_lbist_entries(pending.entries, got, "resent LBIST_RESULT") && ok;

  // End of a run: it has ended at every host
  settle_run(start_cycle);
  run_.result_seen = true;
  run_.result_at_port = at_port;
  run_.result_cycle = start_cycle;
  if (at_port) {
    for (const auto& [pattern, log] : logs_) {
      if (pattern < pending.patterns_before) {
        snprintf(text, sizeof text,
                 "lbist: LBIST_RESULT left before the FAIL_LOG of pattern %u, sent before the run",
                 pattern);
        report(text);
        ok = false;
        break;
      }
    }
  }
  std::vector<LbistEntry> want;
  for (int k = 0; k < num_nodes_; ++k)
    if (((run_.map >> k) & 1) && kept_[k]) want.push_back(*kept_[k]);
  return check_lbist_entries(want, got, "LBIST_RESULT") && ok;
}

}  // namespace cpn
