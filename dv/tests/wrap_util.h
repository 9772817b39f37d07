// Helpers of the core wrapper tests

#ifndef CPN_WRAP_UTIL_H
#define CPN_WRAP_UTIL_H

#include <algorithm>
#include <cstdint>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cpn_harness.h"
#include "lbist_util.h"
#include "top_util.h"

namespace cpn {
namespace wrap_test {

using lbist_test::check_refusal;
using lbist_test::port_error;
using lbist_test::REG_ERR_REFUSED;

// Registers and bits of the specification, typed in
constexpr uint32_t REG_WRAP_ERR_LO = 0x0A * 4;
constexpr uint32_t REG_WRAP_ERR_HI = 0x0B * 4;
constexpr uint32_t STATUS_WRAPPER_ERROR = 1u << 7;
constexpr uint32_t CONTROL_STATUS = 1u << 0;
constexpr uint32_t CONTROL_CLEAR = 1u << 1;

// Testbench wrapper of the contract: 8 inputs, 5 outputs, WBR chains of 7 and 6 cells
constexpr int CORE_INPUTS = 8;
constexpr int CORE_OUTPUTS = 5;
constexpr int WBR_CELLS = CORE_INPUTS + CORE_OUTPUTS;
constexpr int WBR_CHAIN_CELLS[2] = {7, 6};
constexpr uint32_t SAFE_INPUTS = 0x5A;
constexpr uint32_t SAFE_OUTPUTS = 0x13;
constexpr int DRIVEN_INPUTS = 5;
constexpr int UPSTREAM_INPUTS = 3;

// The test instructions: every one but WS_BYPASS, WS_CLAMP and WS_SAFE
const std::vector<int> TEST_INSTRUCTIONS = {WS_PRELOAD, WS_EXTEST, WS_INTEST, WP_EXTEST, WP_INTEST};

inline bool is_serial(int op) { return op == WS_PRELOAD || op == WS_EXTEST || op == WS_INTEST; }
inline bool is_parallel(int op) { return op == WP_EXTEST || op == WP_INTEST; }
inline bool is_test(int op) { return is_serial(op) || is_parallel(op); }
inline const char* op_name(int op) {
  static const char* names[8] = {"WS_BYPASS", "WS_PRELOAD", "WS_EXTEST", "WS_INTEST",
                                 "WS_CLAMP",  "WS_SAFE",    "WP_EXTEST", "WP_INTEST"};
  return op >= 0 && op < 8 ? names[op] : "unlisted";
}

// Wrapped nodes of the testbench by configuration selection, as the contract lists them
inline std::vector<int> contract_wrapped(int cfg_sel) {
  if (cfg_sel == 0 || cfg_sel == 8) return {0, 1, 3};
  if (cfg_sel == 3 || cfg_sel == 10) return {0, 1, 2, 31, 32, 62, 63};
  return {};
}

// Core function of a wrapped core: out[o] = in[o] ^ in[(o + 1) % 5] ^ s[o]
inline uint32_t core_function(uint32_t core_in, uint32_t state) {
  uint32_t out = 0;
  for (int o = 0; o < CORE_OUTPUTS; ++o) {
    const uint32_t bit = ((core_in >> o) ^ (core_in >> ((o + 1) % CORE_OUTPUTS)) ^ (state >> o)) & 1;
    out |= bit << o;
  }
  return out;
}

// One input of a wrapped node that a net reaches
struct Sink {
  int node;
  int input;
  bool operator<(const Sink& other) const {
    return node != other.node ? node < other.node : input < other.input;
  }
};

// Sinks of net (node, bit) under the contract's interconnect: outputs 0 to 4 of w_j go to
// inputs 0 to 4 of w_(j+1), outputs 0 to 2 to inputs 5 to 7 of w_(j-1), or of the last
// wrapped node for w_0
inline std::vector<Sink> net_sinks(const std::vector<int>& nodes, int node, int bit) {
  std::vector<Sink> sinks;
  const int m = static_cast<int>(nodes.size());
  const int j = static_cast<int>(std::find(nodes.begin(), nodes.end(), node) - nodes.begin());
  if (j >= m) return sinks;
  if (bit < DRIVEN_INPUTS && j + 1 < m) sinks.push_back({nodes[j + 1], bit});
  if (bit < UPSTREAM_INPUTS) sinks.push_back({j > 0 ? nodes[j - 1] : nodes[m - 1], DRIVEN_INPUTS + bit});
  return sinks;
}

// Shift index and channel at which input cell i leaves a wrapper under EXTEST: serial, the
// whole WBR on channel 0; parallel, chain 0 (cells 0 to 6) and chain 1 (cells 7 to 12) on
// the two top channels
inline std::pair<int, int> input_cell_exit(int input, bool serial, int channels) {
  if (serial) return {input, 0};
  if (input < WBR_CHAIN_CELLS[0]) return {input, channels - 2};
  return {input - WBR_CHAIN_CELLS[0], channels - 1};
}

// Harness access to the testbench's wrapper side. Every setting goes to the testbench and
// the model alike.
inline bool set_faults(Harness& h, const std::vector<InterconnectFault>& faults) {
  return h.check(h.set_interconnect_faults(faults), "the harness refused %zu interconnect faults", faults.size());
}

struct FuncSample {
  uint32_t func_in = 0;
  uint32_t func_out = 0;
};
// Functional pins of a wrapped node as sampled before the last edge
inline FuncSample func_sample(Harness& h, int node) {
  FuncSample sample;
  h.func_sample(node, &sample.func_in, &sample.func_out);
  return sample;
}

inline std::string fault_text(const InterconnectFault& fault) {
  char text[96];
  if (fault.kind == InterconnectFault::BRIDGE)
    snprintf(text, sizeof text, "wired-AND bridge of nets (%d, %d) and (%d, %d)", fault.node, fault.bit,
             fault.other_node, fault.other_bit);
  else
    snprintf(text, sizeof text, "stuck-at-%d on net (%d, %d)", fault.kind == InterconnectFault::STUCK_1,
             fault.node, fault.bit);
  return text;
}

// A cycle hook that stays registered and runs while enabled
struct Monitor {
  bool enabled = false;
  std::function<void()> body;
};
inline std::shared_ptr<Monitor> add_monitor(Harness& h, std::function<void()> body) {
  auto monitor = std::make_shared<Monitor>();
  monitor->body = std::move(body);
  h.on_cycle([monitor] {
    if (monitor->enabled) monitor->body();
  });
  return monitor;
}

// One host of a configuration: a wrapped host takes its width and length from its
// instruction (Core wrapper, Integration), a bare one from width and internal
struct HostPlan {
  int node = 0;
  int instruction = WS_BYPASS;
  int internal = 8;  // length of every internal chain
  int width = 0;     // functional or bare host: active channels, 0 for every internal chain
  int capture = 2;
  bool compare = true;
  uint32_t ce_mask = 0xFFFFFFFFu;
  bool compressed = false;
  int inputs = 1;
  bool active = true;  // an inactive record still sets the node's instruction
};

class WrapSession {
 public:
  explicit WrapSession(Harness& harness) : h(harness), scan(harness) {
    for (int k = 0; k < h.cfg().num_nodes; ++k)
      if (h.scan().is_wrapped(k)) nodes.push_back(k);
    h.check(nodes == contract_wrapped(h.cfg().cfg_sel) && h.wrapped_mask() == h.scan().wrapped(),
            "wrapped-node mask %016llx of the testbench (model %016llx) differs from the contract's "
            "list for configuration %d",
            static_cast<unsigned long long>(h.wrapped_mask()),
            static_cast<unsigned long long>(h.scan().wrapped()), h.cfg().cfg_sel);
    for (int k = 0; k < h.cfg().num_nodes && bare < 0; ++k)
      if (!h.scan().is_wrapped(k)) bare = k;
    scan.gen.set_wrapped(h.wrapped_mask());
  }

  // Driver of w_0's inputs 0 to 4, in the testbench, the model and the generator. The
  // generator takes the driver as constant, so no pattern whose expect bits depend on it
  // runs while it toggles.
  void set_driver(uint32_t value) {
    h.set_driver(value & 0x1F, false);
    scan.gen.set_driver(value & 0x1F);
  }
  void toggle_driver() { h.set_driver(h.driver_value(), true); }

  // The generator takes cores and wrappers from the model, after a logic BIST run or rst_n
  void sync() { scan.gen.sync(h.scan()); }

  int chains() const { return h.cfg().channels - 2; }
  int first() const { return nodes.front(); }
  int last() const { return nodes.back(); }
  bool wrapped(int node) const { return h.scan().is_wrapped(node); }

  // Every chain of a node one length. A chain that has the length already is left alone,
  // because setting it changes the core's state between edges.
  void set_chains(int node, int length) {
    for (int c = 0; c < h.cfg().channels; ++c)
      if (h.scan().pin_core(node).chain_length(c) != length || scan.gen.core(node).chain_length(c) != length)
        scan.set_chain(node, c, length);
  }

  NodeConfig record(const HostPlan& plan, int offset) const {
    if (!plan.active) {
      NodeConfig node;
      node.instruction = plan.instruction;
      node.capture = plan.capture;
      return node;
    }
    const int channels = h.cfg().channels;
    int width = plan.width > 0 ? plan.width : (wrapped(plan.node) ? chains() : channels);
    int length = plan.internal;
    if (wrapped(plan.node) && is_serial(plan.instruction)) {
      width = 1;
      length = WBR_CELLS;
    } else if (wrapped(plan.node) && is_parallel(plan.instruction)) {
      width = channels;
      length = std::max(plan.internal, WBR_CHAIN_CELLS[0]);
    }
    NodeConfig node = ScanSession::node(width, offset, length, plan.capture, plan.compare, plan.ce_mask);
    node.instruction = plan.instruction;
    node.compressed = plan.compressed;
    node.inputs = plan.inputs;
    return node;
  }

  // Records with packed slots, P the longest L_k (and warm-up) and F the slots' total
  std::vector<std::pair<int, NodeConfig>> records(const std::vector<HostPlan>& plans, int* frames,
                                                  int* frame_bits) {
    std::vector<std::pair<int, NodeConfig>> list;
    int offset = 0;
    *frames = 1;
    for (const HostPlan& plan : plans) {
      set_chains(plan.node, plan.internal);
      NodeConfig node = record(plan, offset);
      if (node.active) {
        offset += node.slot_bits();
        *frames = std::max(*frames, node.length + node.warmup());
      }
      list.push_back({plan.node, node});
    }
    *frame_bits = std::max(offset, 1);
    return list;
  }

  // Queues a CONFIG in which exactly the planned hosts are active; instructions of nodes
  // not named go back to WS_BYPASS unless kept
  uint32_t configure(const std::vector<HostPlan>& plans, bool ack_req = false) {
    int frames = 0, frame_bits = 0;
    auto list = records(plans, &frames, &frame_bits);
    expect_loads(list);
    for (const auto& [k, node] : list)
      if (node.active)
        h.info("  host %d: %s, w = %d, L = %d, C = %d%s%s", k, op_name(node.instruction), node.channels,
             node.length, node.capture, node.compare ? ", compare" : "",
             node.compressed ? ", compressed" : "");
    return scan.configure(frames, frame_bits, list, true, ack_req);
  }

  // Counts the WIR loads a CONFIG will make: one at every named node whose instruction
  // differs from the one queued before
  void expect_loads(const std::vector<std::pair<int, NodeConfig>>& list) {
    if (queued.empty()) {
      queued.resize(h.cfg().num_nodes);
      for (int k = 0; k < h.cfg().num_nodes; ++k) queued[k] = h.scan().instruction(k);
      loads_due = h.scan().wir_loads_seen();
    }
    for (const auto& [k, node] : list) {
      if (k >= h.cfg().num_nodes) continue;
      loads_due += node.instruction != queued[k];
      queued[k] = node.instruction;
    }
  }
  // After rst_n every node is at WS_BYPASS again
  void forget_loads() { queued.clear(); }

  // Waits until every CONFIG queued has been sent and every WIR load it makes has ended
  bool settle(uint64_t max_cycles = 100000) {
    h.sender().flush(max_cycles);
    const bool done = h.wait_until([this] { return h.scan().wir_loads_seen() >= loads_due; }, max_cycles,
                                   "the WIR loads of the CONFIGs sent");
    h.cycles(4);
    return h.check(done && h.scan().wir_loads_seen() == loads_due, "%llu WIR loads seen, %llu expected",
                   static_cast<unsigned long long>(h.scan().wir_loads_seen()),
                   static_cast<unsigned long long>(loads_due));
  }

  // Streams patterns and waits until the model has seen every shift, window and log
  bool run(int patterns, double mismatch_rate = 0.0, uint64_t max_cycles = 400000) {
    scan.add_patterns(patterns, mismatch_rate, 0.0);
    scan.send_stream(0);
    return scan.finish(max_cycles);
  }

  // Failing shifts the model predicted since the last reset of its counters
  std::vector<FailingShift> failing() const { return h.scan().failing_shift_list(); }

  // Sticky fails and wrapper-error flags of the registers against the model's
  bool check_registers(const char* what) {
    const uint64_t sticky = lbist_test::read_sticky(h);
    const uint64_t flags = static_cast<uint64_t>(h.reg_read(REG_WRAP_ERR_LO)) |
                           static_cast<uint64_t>(h.reg_read(REG_WRAP_ERR_HI)) << 32;
    const uint32_t status = h.reg_read(REG_STATUS);
    bool ok = h.check(sticky == h.scan().sticky(), "%s: sticky fails %016llx, model %016llx", what,
                      static_cast<unsigned long long>(sticky),
                      static_cast<unsigned long long>(h.scan().sticky()));
    ok &= h.check(flags == h.scan().wrapper_error(), "%s: WRAP_ERR %016llx, model %016llx", what,
                  static_cast<unsigned long long>(flags),
                  static_cast<unsigned long long>(h.scan().wrapper_error()));
    ok &= h.check(((status & STATUS_WRAPPER_ERROR) != 0) == (flags != 0),
                  "%s: STATUS %08x with WRAPPER_ERROR %d, WRAP_ERR %016llx", what, status,
                  (status & STATUS_WRAPPER_ERROR) != 0, static_cast<unsigned long long>(flags));
    return ok;
  }

  // Sticky-fail clear through the port, applied once the network has drained
  void clear_sticky() {
    h.sender().queue(control(CONTROL_CLEAR, true));
    h.sender().flush(100000);
    h.wait_until([this] { return h.link().outstanding() == 0; }, 100000, "the ACK of the clear");
  }

  // Queues a CONFIG that the specification refuses and checks the ERROR, the error
  // counter, the model's verdict and that the configuration in force did not move
  bool expect_refused(int frames, int frame_bits, const std::vector<std::pair<int, NodeConfig>>& list,
                      const char* what) {
    h.sender().flush(200000);
    scan.finish(200000);
    const uint32_t refused_before = h.reg_read(REG_ERR_REFUSED);
    const NetConfig before = h.scan().config();
    const uint64_t loads = h.scan().wir_loads_seen();
    TxPacket packet;
    packet.type = PKT_CONFIG;
    packet.payload = config_payload(frames, frame_bits, true, list);
    const uint32_t seq = h.sender().queue(packet);
    h.sender().flush(100000);
    bool ok = check_refusal(h, port_error(h, seq, 50000), PKT_CONFIG, false, what);
    ok &= h.check(!h.scan().config_refusal().empty(), "%s: the model took the CONFIG", what);
    h.cycles(40);
    const uint32_t refused_after = h.reg_read(REG_ERR_REFUSED);
    ok &= h.check(refused_after == refused_before + 1, "%s: ERR_REFUSED went from %u to %u", what,
                  refused_before, refused_after);
    const NetConfig& after = h.scan().config();
    for (int k = 0; k < h.cfg().num_nodes; ++k)
      ok &= h.check(after.node[k].instruction == before.node[k].instruction &&
                        after.node[k].active == before.node[k].active,
                    "%s: node %d changed in the model", what, k);
    ok &= h.check(h.scan().wir_loads_seen() == loads, "%s: %llu WIR loads after the refused CONFIG", what,
                  static_cast<unsigned long long>(h.scan().wir_loads_seen() - loads));
    h.info("%s: refused (%s)", what, h.scan().config_refusal().c_str());
    return ok;
  }

  Harness& h;
  ScanSession scan;
  std::vector<int> nodes;  // wrapped nodes in chain order
  int bare = -1;           // first bare node
  std::vector<int> queued;  // instruction of every node after the CONFIGs queued
  uint64_t loads_due = 0;
};

// Input cells that a fault set reaches, as (node, shift, channel mask) exits
inline std::set<Sink> fault_sinks(const std::vector<int>& nodes, const std::vector<InterconnectFault>& faults) {
  std::set<Sink> sinks;
  for (const InterconnectFault& fault : faults) {
    for (const Sink& sink : net_sinks(nodes, fault.node, fault.bit)) sinks.insert(sink);
    if (fault.kind == InterconnectFault::BRIDGE)
      for (const Sink& sink : net_sinks(nodes, fault.other_node, fault.other_bit)) sinks.insert(sink);
  }
  return sinks;
}

// Model failing shifts of an EXTEST run checked against the sinks the contract gives the
// faults: every failing shift is at a sink node, at the shift and channel where one of the
// node's faulted input cells leaves the wrapper. A pattern unloads the capture of the one
// before, so the run's first pattern (first_pattern) answers to the faults of the run
// before. Returns the failing shifts of the later patterns, which show this run's faults.
inline size_t check_fault_shifts(Harness& h, const std::vector<int>& nodes,
                                 const std::vector<FailingShift>& failing,
                                 const std::vector<InterconnectFault>& faults,
                                 const std::vector<InterconnectFault>& faults_before, uint32_t first_pattern,
                                 bool serial, const char* what) {
  const std::set<Sink> sinks = fault_sinks(nodes, faults);
  const std::set<Sink> sinks_before = fault_sinks(nodes, faults_before);
  int stray = 0;
  size_t own = 0;
  for (const FailingShift& shift : failing) {
    const bool first = shift.pattern == first_pattern;
    own += !first;
    uint32_t allowed = 0;
    for (const Sink& sink : first ? sinks_before : sinks) {
      if (sink.node != shift.node) continue;
      const auto [index, channel] = input_cell_exit(sink.input, serial, h.cfg().channels);
      if (index == shift.index) allowed |= 1u << channel;
    }
    if ((shift.xor_vector & ~allowed) != 0 && stray++ < 4)
      h.fail("%s: the model predicts a failing shift %d of pattern %u at host %d with XOR %08x, "
             "outside the faulted input cells",
             what, shift.index, shift.pattern, shift.node, shift.xor_vector);
  }
  return own;
}

}  // namespace wrap_test
}  // namespace cpn

#endif
