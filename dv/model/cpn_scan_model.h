// Scan network, host and core reference models

#ifndef CPN_SCAN_MODEL_H
#define CPN_SCAN_MODEL_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "cpn_compress.h"
#include "cpn_lbist_model.h"

namespace cpn {

constexpr int MAX_NODES = 64;
constexpr int CAPTURE_MARGIN = 4;

// Wrapper instructions (WIR opcodes); 8 to 15 are unlisted and decode as WS_BYPASS
enum WrapperInstruction : int {
  WS_BYPASS = 0,
  WS_PRELOAD = 1,
  WS_EXTEST = 2,
  WS_INTEST = 3,
  WS_CLAMP = 4,
  WS_SAFE = 5,
  WP_EXTEST = 6,
  WP_INTEST = 7
};
constexpr int WIR_BITS = 4;
constexpr int WIR_LOAD_LENGTH = WIR_BITS + 2;  // capture, four shifts, update
constexpr int WIR_ROOT_GAP = 8;                 // root idle cycles after an instruction change
constexpr int WIR_LOAD_DELAY = 3;               // end marker leaves the root in t, load from t + k + 3
inline bool wir_listed(int opcode) { return opcode >= 0 && opcode <= WP_INTEST; }
inline bool wir_serial(int opcode) {
  return opcode == WS_PRELOAD || opcode == WS_EXTEST || opcode == WS_INTEST;
}
inline bool wir_parallel(int opcode) { return opcode == WP_EXTEST || opcode == WP_INTEST; }
inline bool wir_test(int opcode) { return wir_serial(opcode) || wir_parallel(opcode); }
inline bool wir_held(int opcode) { return opcode == WS_CLAMP || opcode == WS_SAFE; }
inline bool wir_extest(int opcode) {
  return opcode == WS_PRELOAD || opcode == WS_EXTEST || opcode == WP_EXTEST;
}
inline bool wir_intest(int opcode) { return opcode == WS_INTEST || opcode == WP_INTEST; }
// The wrapper drives the core's inputs itself: all but WS_BYPASS and WS_PRELOAD. Only then
// does a wrapped core's capture take its inputs, so a core on its functional connections
// captures nothing that depends on its neighbours' timing.
inline bool wrapper_holds_inputs(int opcode) { return opcode != WS_BYPASS && opcode != WS_PRELOAD; }
const char* wir_name(int opcode);

// Wrapper of the testbench's wrapped cores: I = 8, O = 5, M = 2, internal chains on
// channels 0 to channels - 3 and the WBR chains (7 and 6 cells) on the top two
constexpr int WRAP_INPUTS = 8;
constexpr int WRAP_OUTPUTS = 5;
constexpr int WRAP_WBR_CHAINS = 2;
constexpr int WRAP_CELLS = WRAP_INPUTS + WRAP_OUTPUTS;  // L of the WBR
constexpr uint32_t WRAP_SAFE_INPUTS = 0x5Au;
constexpr uint32_t WRAP_SAFE_OUTPUTS = 0x13u;
constexpr int WRAP_MAX_FAULTS = 4;

// One node record of a CONFIG packet
struct NodeConfig {
  bool active = false;
  bool compare = false;
  int channels = 1;  // w
  int slot_offset = 0;
  int length = 1;   // L
  int capture = 1;  // C
  uint32_t capture_ce_mask = 0;
  bool compressed = false;
  int inputs = 1;  // d: 1, 2, 4 or 8
  int instruction = WS_BYPASS;  // record word 1 bits 27:24, any value 0 to 15
  // I: warm-up frames of a compressed host
  int warmup() const { return compressed ? compress_warmup(inputs) : 0; }
  int slot_bits() const {
    if (compressed) return compare ? inputs + 2 * COMPACT_OUTPUTS : inputs;
    return compare ? 3 * channels : channels;
  }
};

struct NetConfig {
  int frames = 1;      // P
  int frame_bits = 8;  // F
  std::vector<NodeConfig> node;
  int pattern_words() const {
    return static_cast<int>((static_cast<uint64_t>(frames) * frame_bits + 31) / 32);
  }
};

// CONFIG payload (the instruction goes into record word 1 bits 27:24)
std::vector<uint32_t> config_payload(int frames, int frame_bits, bool clear_others,
                                     const std::vector<std::pair<int, NodeConfig>>& records);

// A scan core: one chain per channel, a capture function and stuck-at capture faults
class CoreModel {
 public:
  CoreModel() = default;
  CoreModel(int node, int channels, int default_length);
  void set_chain_length(int channel, int length);
  int chain_length(int channel) const { return static_cast<int>(ring_[channel].size()); }
  int channels() const { return static_cast<int>(ring_.size()); }
  // Contents of one chain, cell 0 the last bit shifted in
  std::vector<uint8_t> chain(int channel) const;
  uint32_t scan_out() const;  // every channel as shown now
  void shift(uint32_t scan_in, uint32_t ce);
  void capture(uint32_t ce);
  // Capture of a wrapped core with inputs: the capture above, then cell 0 of every chain c
  // with its enable high XORed with core_in bit (c mod 8), the inputs sampled before the edge
  void capture(uint32_t ce, uint32_t core_in, int internal_chains);
  void xor_inputs(uint32_t ce, uint32_t core_in, int internal_chains);  // the second step alone
  // Cell 0 of internal chain (o mod internal_chains) for o = 0 to 4
  uint32_t core_state(int internal_chains) const;
  // A core inside the testbench wrapper has this many internal chains (-1 for a bare core),
  // so a logic BIST run on a copy of it reaches only those under WS_BYPASS
  void set_wrapped_chains(int chains) { wrapped_chains_ = chains; }
  int wrapped_chains() const { return wrapped_chains_; }
  void add_fault(int channel, int cell, int value) { faults_.push_back({channel, cell, value}); }
  void clear_faults() { faults_.clear(); }
  void clear_state();
  // Test hook: the channel shows values of its own on scan-out, drawn from the seed and the
  // shift count, as a channel that carries unknown values would; -1 for none
  void set_unknown_channel(int channel, uint64_t seed) {
    unknown_channel_ = channel;
    unknown_seed_ = seed;
  }
  int unknown_channel() const { return unknown_channel_; }

 private:
  struct Fault {
    int channel, cell, value;
  };
  int node_ = 0;
  std::vector<std::vector<uint8_t>> ring_;  // cell i is ring[(head + i) % length]
  std::vector<size_t> head_;
  std::vector<Fault> faults_;
  std::vector<uint8_t> scratch_;
  int unknown_channel_ = -1;
  uint64_t unknown_seed_ = 0;
  int wrapped_chains_ = -1;
  uint64_t shift_count_ = 0;
};

// Wrapper of one wrapped node: WIR, WBY and the WBR shift (S) and update (U) stages
struct WrapperState {
  int wir = WS_BYPASS;        // update stage, the opcode as loaded (0 to 15)
  int wir_shift = 0;          // shift stage
  uint8_t wby = 0;
  std::vector<uint8_t> shift = std::vector<uint8_t>(WRAP_CELLS, 0);   // S, cell i
  std::vector<uint8_t> update = std::vector<uint8_t>(WRAP_CELLS, 0);  // U, cell i
  WrapperState();
  void reset();  // wrstn: WS_BYPASS, U at the safe values, WIR shift stage zero
  int decoded() const { return wir_listed(wir) ? wir : WS_BYPASS; }
  // Input and output bits of the update stage
  uint32_t update_inputs() const;
  uint32_t update_outputs() const;
  // core_in and func_out under the instruction, from func_in and core_out
  uint32_t core_in(uint32_t func_in) const;
  uint32_t func_out(uint32_t core_out) const;
};

// Cells of WBR chain c (first cell, count) for the testbench wrapper
std::pair<int, int> wbr_chain_cells(int chain);
// Core function of a wrapped core: out[o] = in[o] ^ in[(o + 1) % 5] ^ s[o]
uint32_t wrap_core_out(uint32_t core_in, uint32_t state);

// Interconnect fault on the net (node, output bit), or a wired-AND bridge of two nets
struct InterconnectFault {
  enum Kind { STUCK_0, STUCK_1, BRIDGE };
  Kind kind = STUCK_0;
  int node = 0;
  int bit = 0;
  int other_node = 0;  // bridge only
  int other_bit = 0;
};

// Interconnect of the wrapped nodes (ascending node order w_0 .. w_m-1): inputs 0 to 4 of
// w_j from outputs 0 to 4 of w_j-1 (the driver for w_0), inputs 5 to 7 of w_j from
// outputs 0 to 2 of w_j+1 (of w_0 for the last). func_out gives every node's outputs
// (zero for a node not wrapped); returns func_in of every node.
std::vector<uint32_t> interconnect_inputs(uint64_t wrapped, const std::vector<uint32_t>& func_out,
                                          uint32_t driver, const std::vector<InterconnectFault>& faults);

struct NetConfig;

// The state of a network's cores and wrappers that shifts and capture windows act on
struct NetworkView {
  int num_nodes = 0;
  int channels = 0;
  uint64_t wrapped = 0;
  uint32_t driver = 0;
  const std::vector<InterconnectFault>* faults = nullptr;
  std::vector<CoreModel>* cores = nullptr;
  std::vector<WrapperState>* wrappers = nullptr;
};
std::vector<uint32_t> network_func_out(const NetworkView& net);
// One shift of a host under its instruction; returns the scan-out it takes
uint32_t network_shift(const NetworkView& net, const NetConfig& config, int node, uint32_t scan_in,
                       uint32_t ce);
// Every capture window of a pattern, with updates, boundary captures and the interconnect
void network_windows(const NetworkView& net, const NetConfig& config);

// One shift or capture window the model expects from a host, in order
struct ExpectedScan {
  bool capture = false;
  uint32_t pattern = 0;
  int index = 0;
  uint32_t scan_in = 0;
  uint32_t ce = 0;
  uint32_t out = 0;  // predicted scan-out during the shift
  int capture_cycles = 0;
  int gap = 0;  // G of the pattern: no word of the next pattern before G + 1 cycles
  bool lbist = false;  // the host's logic BIST run starts here
  bool last = false;   // shift L_k - 1: the chains are loaded after it
  int instruction = WS_BYPASS;  // decoded instruction the host runs this shift or window under
  bool wir_load = false;        // a WIR load of 6 cycles at the WSP (scan_in holds the new opcode,
                                // out the opcode the wrapper is predicted to show)
  bool root_gap = false;        // an instruction change took effect here with no load at this host
};

// A failing shift the model predicted
struct FailingShift {
  uint32_t pattern = 0;
  int node = 0;
  int index = 0;
  uint32_t xor_vector = 0;
};

struct LogEntry {
  int index = 0;
  int first_channel = 0;  // first failing output when compacted
  uint32_t xor_vector = 0;  // compacted: output XOR in 7:0, mask bits in 15:8
  bool compacted = false;
};

struct HostLog {
  std::vector<LogEntry> entries;
  uint32_t not_logged = 0;
};

class ScanBench;

// Stimulus generator: builds pattern bits with expect values from its own fault-free cores
class PatternGen {
 public:
  PatternGen(int num_nodes, int channels, uint64_t seed);
  // A node whose instruction changes has its wrapper's WIR loaded, as the network does
  void set_config(const NetConfig& config);
  const NetConfig& config() const { return config_; }
  CoreModel& core(int node) { return cores_[node]; }

  // Wrapped nodes: the expect bits follow each host's instruction, through the wrappers
  // and the fault-free interconnect with the driver given (kept constant)
  void set_wrapped(uint64_t mask);
  void set_driver(uint32_t value) { driver_ = value & 0x1F; }
  WrapperState& wrapper(int node) { return wrappers_[node]; }
  // Takes cores and wrappers from the checker's model, after a logic BIST run or rst_n
  void sync(const ScanBench& bench);
  // Payload words of one pattern; expect bits flip with mismatch_rate, mask bits are
  // zero with unmask_rate
  std::vector<uint32_t> pattern(double mismatch_rate = 0.0, double unmask_rate = 0.0);
  // Mismatch rate of one node, used where it is above the pattern's own
  void set_node_mismatch(int node, double rate) { node_mismatch_[node] = rate; }
  uint64_t scan_bits_per_pattern() const;

  // Compressed hosts. Inputs of the next pattern only, one entry per used frame (I_k + L_k,
  // bit i = input i); missing entries are drawn at random, and entries of frames that fall
  // before the pattern (I_k + L_k greater than P) are taken as zero, as the host takes them.
  void set_compressed_inputs(int node, std::vector<uint32_t> inputs_per_used_frame);
  // Expect and mask bytes of the next pattern only, one pair per shift j from 0; shifts
  // past the list are generated as usual
  void set_compressed_compare(int node, std::vector<std::pair<uint8_t, uint8_t>> expect_mask_per_shift);
  // What the last pattern gave a compressed host: its inputs per used frame, and scan_in
  // and the compactor outputs of its own core for each shift j
  const std::vector<uint32_t>& last_inputs(int node) const { return last_inputs_[node]; }
  const std::vector<uint32_t>& last_scan_in(int node) const { return last_scan_in_[node]; }
  const std::vector<uint8_t>& last_outputs(int node) const { return last_outputs_[node]; }

 private:
  int channels_;
  NetConfig config_;
  std::vector<CoreModel> cores_;
  uint64_t wrapped_ = 0;
  uint32_t driver_ = 0;
  std::vector<WrapperState> wrappers_;
  std::vector<InterconnectFault> no_faults_;
  NetworkView view();
  std::vector<double> node_mismatch_;
  std::mt19937_64 rng_;
  void compressed_slots(int node, double mismatch_rate, double unmask_rate, std::vector<uint32_t>& words);
  std::map<int, std::vector<uint32_t>> given_inputs_;
  std::map<int, std::vector<std::pair<uint8_t, uint8_t>>> given_compare_;
  std::vector<std::vector<uint32_t>> last_inputs_;
  std::vector<std::vector<uint32_t>> last_scan_in_;
  std::vector<std::vector<uint8_t>> last_outputs_;
};

// Reference model of root, nodes, hosts and merger. It predicts from the accepted stream
// every shift and capture window of every host, every failing shift, the sticky fails and
// the FAIL_LOG packets, and checks them at the pins and the egress port.
class ScanBench {
 public:
  using Reporter = std::function<void(const std::string& message)>;

  ScanBench(int num_nodes, int bus_width, int channels, int log_depth, Reporter reporter);

  // Link side, in acceptance order: true applied, false refused
  bool accept_stream(const std::vector<uint32_t>& payload);
  // A CONFIG is refused (false, nothing changes) when a partly sent pattern is pending, or a
  // record has an unlisted instruction, a test instruction with C = 1, or a serial
  // instruction with w other than 1 or compression on. An accepted CONFIG that changes
  // the instruction of a node queues its WIR load at that host's WSP.
  bool accept_config(const std::vector<uint32_t>& payload);
  // Why the last CONFIG was refused, empty when accepted
  const std::string& config_refusal() const { return config_refusal_; }
  // The last accepted CONFIG changed some instruction (the root keeps WIR_ROOT_GAP idle cycles)
  bool config_changed_instruction() const { return instruction_changed_; }
  bool partial() const { return !pattern_bits_.empty(); }
  bool any_active() const;
  uint64_t sticky() const { return sticky_; }
  // A sticky-fail clear clears the sticky fails and the wrapper-error flags alike
  void clear_sticky() {
    sticky_ = 0;
    wrapper_error_ = 0;
  }
  // rst_n: every node inactive at WS_BYPASS, every wrapper reset (WS_BYPASS, U safe, S kept)
  void reset();
  // NET_OWNER changed while a pattern was partly sent: the hosts abandon it
  void abort_pattern();

  // Pin side, every clk edge for every node; returns scan_out for after the edge
  uint32_t pins(int node, uint32_t scan_in, bool shift, bool capture, uint32_t ce,
                uint64_t cycle);

  // Core wrappers, pin side. The testbench gives its wrapped-node mask once at start. For a
  // wrapped node, pins() takes the wrapper's WPP (the host's scan ports) and the pin-side
  // core follows core_pins(). At every clk edge, for every node, call in this order:
  // wsp_pins, then for a wrapped node core_pins, core_io and func_pins, then pins.
  void set_wrapped(uint64_t mask);
  uint64_t wrapped() const { return wrapped_; }
  bool is_wrapped(int node) const { return (wrapped_ >> node) & 1; }
  // Host k's WSP as sampled before the edge (wso is the wrapper's, sampled like scan_out);
  // checks the WIR loads, serial shifts, update_wr and capture_wr against the model
  void wsp_pins(int node, bool wsi, bool select_wir, bool shift_wr, bool capture_wr, bool update_wr,
                bool wso, uint64_t cycle);
  // The wrapper's core side: shifts or captures the pin-side core (the capture without
  // inputs) and returns its scan-out for after the edge
  uint32_t core_pins(int node, uint32_t core_si, bool core_shift, bool core_capture, uint32_t core_ce,
                     uint64_t cycle);
  // core_in as sampled before the edge: completes the capture of core_pins in this cycle
  // with the inputs where the wrapper holds them (wrapper_holds_inputs of the instruction
  // in force), and returns s[0..4] for after the edge
  uint32_t core_io(int node, uint32_t core_in, uint64_t cycle);
  // Scan-out and s[0..4] of the pin-side core now (after core_pins and core_io)
  uint32_t core_scan_out(int node) const { return pin_cores_[node].scan_out(); }
  uint32_t core_state(int node) const;
  // Functional pins of a wrapped node as sampled before the edge; held values are checked
  // under WS_CLAMP, WS_SAFE and the test instructions, transparency under WS_BYPASS
  void func_pins(int node, uint32_t func_in, uint32_t func_out, uint64_t cycle);

  // Interconnect: the driver of w_0's inputs 0 to 4 and up to four faults, set in the
  // model as in the testbench
  void set_driver(uint32_t value) { driver_ = value & 0x1F; }
  uint32_t driver() const { return driver_; }
  void set_interconnect_faults(const std::vector<InterconnectFault>& faults) { faults_ = faults; }
  const std::vector<InterconnectFault>& interconnect_faults() const { return faults_; }

  // Core wrappers, model side
  int instruction(int node) const { return config_.node[node].instruction; }  // in force
  int loaded_instruction(int node) const { return hosts_[node].loaded_opcode; }
  // The model's wrapper of a node. set_wrapper_wir mirrors a test that leaves the
  // testbench's wrapper in another instruction (a force on its WIR), reset_wrapper one that
  // resets it alone (its wrstn); call them while the network is idle.
  const WrapperState& wrapper(int node) const { return model_wrappers_[node]; }
  const WrapperState& pin_wrapper(int node) const { return pin_wrappers_[node]; }
  void set_wrapper_wir(int node, int opcode);
  void reset_wrapper(int node);
  // Sticky wrapper-error flags predicted by the readback, one bit per host
  uint64_t wrapper_error() const { return wrapper_error_; }
  // Functional outputs and core inputs the model's wrappers drive now
  uint32_t predicted_func_out(int node) const;
  uint32_t predicted_core_in(int node) const;
  // The failing shifts predicted since the last reset_counters, the first FAILING_LIST_LIMIT
  static constexpr size_t FAILING_LIST_LIMIT = 1u << 16;
  const std::vector<FailingShift>& failing_shift_list() const { return failing_list_; }
  uint64_t wir_loads_seen() const { return wir_loads_seen_; }
  uint64_t serial_shifts_seen() const { return serial_shifts_seen_; }
  uint64_t updates_seen() const { return updates_seen_; }

  // Egress side
  void on_fail_log(const std::vector<uint32_t>& payload, uint32_t max_words);

  bool idle() const;  // every predicted shift, window and log seen
  std::string pending_text() const;

  // Faults go into the pin-side core and the model's core alike
  void add_core_fault(int node, int channel, int cell, int value);
  void clear_core_faults(int node);
  void set_chain_length(int node, int channel, int length);
  // Unknown values on one channel of both cores (CoreModel::set_unknown_channel)
  void set_unknown_channel(int node, int channel, uint64_t seed);
  // Pin-side chain contents (cell 0 the last bit shifted in) right after the host's last
  // shift, index L_k - 1, of its latest pattern, before capture; empty before any
  std::vector<uint8_t> loaded_chain(int node, int channel) const;

  // Logic BIST, link side. accept_lbist takes an LBIST from the network owner (the caller
  // checks the owner) and applies the refusal rules of the payload, of a partly sent
  // pattern, of a run in progress and of a host named under a serial instruction. busy: 0
  // clear, 1 set, -1 either (two reasons meet).
  struct LbistVerdict {
    bool refused = false;
    int busy = 0;
    std::string reason;
  };
  LbistVerdict accept_lbist(const std::vector<uint32_t>& payload, uint64_t cycle);
  // IDLE, RUNNING from acceptance until every armed host has ended its run at the pins,
  // ENDING from then until the run's LBIST_RESULT has been seen or the run settled
  enum class LbistState { IDLE, RUNNING, ENDING };
  LbistState lbist_state() const;
  bool lbist_in_progress() const { return lbist_state() != LbistState::IDLE; }
  // Some armed host has started its run at the pins
  bool lbist_started() const;
  // Fewest cycles the run can still take at the pins: what is left at each started host,
  // and the whole run of each armed host that has not started
  uint64_t lbist_cycles_left() const;
  bool lbist_abort_possible() const { return abort_possible_; }
  // A NET_OWNER change is on its way, so an armed host may stop or never start from now on
  void lbist_abort_expected();
  // The run's LBIST_RESULT has left the merger where the harness could not see it
  void lbist_settle(uint64_t cycle);
  // CTRL writes, for RESULT_ROUTE. A run's LBIST_RESULT goes where the route points when
  // the merger starts it. A write counts from the cycle it was issued until it was
  // answered, and a result started in that time may take either route.
  void route_write_issued(uint64_t cycle, bool mailbox);
  void route_write_answered(uint64_t cycle, bool taken, bool mailbox);
  bool result_route() const { return route_mailbox_; }
  // A CONTROL result read was applied: the kept results come again at its source
  void expect_lbist_resend(bool mailbox);
  // Checks one LBIST_RESULT against the model. start_cycle is the first offer of its
  // header word (port) or the cycle the test read it (mailbox).
  bool on_lbist_result(const std::vector<uint32_t>& payload, bool at_port, uint64_t start_cycle);
  // The oldest LBIST_RESULT expected at the mailbox was dropped there (a full mailbox)
  void lbist_result_lost(uint64_t cycle);
  // The oldest LBIST_RESULT expected at the port may be cut or discarded by
  // PORT_CTRL.ABORT. If it still arrives whole it is checked, and otherwise the next
  // result at the port passes over it.
  void lbist_result_may_be_cut(uint64_t cycle);
  size_t lbist_results_pending(bool mailbox) const;
  // Signature of a run at one host, from a copy of the model's core with unknown values
  // left out, under the configuration given or the one in force. Call it once the CONFIG
  // before it has been accepted. A wrapped host runs under its instruction: held inputs
  // under WS_CLAMP and WS_SAFE, WBR chains as shift registers under WP_INTEST and
  // WP_EXTEST, internal chains held under WP_EXTEST.
  uint32_t lbist_signature(int node, int patterns, uint32_t seed, uint32_t misr_mask) const;
  uint32_t lbist_signature(int node, const NodeConfig& node_config, int patterns, uint32_t seed,
                           uint32_t misr_mask) const;
  // Signatures of a whole run (records of every armed host, any order), in host order
  std::vector<uint32_t> lbist_signatures(std::vector<LbistRecord> records, int patterns,
                                         const NetConfig* config = nullptr) const;
  std::optional<LbistEntry> lbist_kept(int node) const { return kept_[node]; }
  uint64_t lbist_kept_map() const { return kept_map_; }
  // Sticky bits a run in progress can still set
  uint64_t lbist_sticky_open() const;

  // Pin-side record of the latest run, for the measurements
  struct LbistRunInfo {
    bool valid = false;
    int patterns = 0;
    uint64_t map = 0;
    uint64_t accepted_cycle = 0;
    bool started = false;
    int64_t base = 0;  // first shift cycle of host k is base + k
    std::vector<uint64_t> first_shift;      // per node, armed and started hosts only
    std::vector<uint64_t> last_shift;       // per node
    std::vector<uint64_t> expected_cycles;  // (N + 1) L_k + N (C_k + 4), armed hosts only
    bool aborted = false;
    uint64_t end_cycle = 0;     // e: the last shift or stop of the last armed host
    uint64_t marker_cycle = 0;  // f: the start marker passes the last node
    bool result_seen = false;
    bool result_at_port = false;
    uint64_t result_cycle = 0;
    int64_t latency() const {
      return static_cast<int64_t>(result_cycle) -
             static_cast<int64_t>(std::max(end_cycle, marker_cycle));
    }
  };
  const LbistRunInfo& lbist_last_run() const { return run_; }
  uint64_t lbist_runs() const { return lbist_runs_; }
  uint64_t lbist_shifts_seen() const { return lbist_shifts_; }
  uint64_t lbist_results_seen() const { return lbist_results_; }

  const NetConfig& config() const { return config_; }
  const CoreModel& pin_core(int node) const { return pin_cores_[node]; }
  const CoreModel& model_core(int node) const { return model_cores_[node]; }
  uint32_t patterns_sent() const { return pattern_count_; }
  uint64_t shifts_seen() const { return shifts_seen_; }
  uint64_t scan_bits_seen() const { return scan_bits_seen_; }
  uint64_t fail_logs_seen() const { return fail_logs_seen_; }
  uint64_t failing_shifts() const { return failing_shifts_; }
  uint64_t windows_seen() const { return windows_seen_; }
  uint64_t first_shift_cycle() const { return first_shift_cycle_; }
  uint64_t last_shift_cycle() const { return last_shift_cycle_; }
  void reset_counters();

 private:
  struct HostState {
    std::deque<ExpectedScan> queue;
    int next_frame = 0;  // next frame of the current pattern this host has not taken
    bool window_open = false;
    int window_cycles = 0;
    int window_expected = 0;
    uint32_t window_ce = 0;
    uint32_t last_scan_in = 0;
    bool reported_ce = false;
    uint64_t window_start = 0;
    int window_gap = -1;  // gap to check at the next shift, -1 when none
    // Logic BIST run of this host
    bool armed = false;
    bool started = false;
    bool ended = false;
    LbistRecord record;
    NodeConfig node;
    LbistSequence sequence;
    uint64_t last_activity = 0;
    uint64_t stop_cycle = 0;
    bool stopped = false;
    // Decompressor of a compressed host in the current pattern
    uint32_t decompressor = 0;
    std::vector<std::vector<uint8_t>> loaded;
    // Wrapper serial port
    int loaded_opcode = WS_BYPASS;  // opcode the host loaded last
    int wir_step = -1;              // cycle within a WIR load at the pins, -1 outside
    int wir_opcode = 0;
    int wir_readback = 0;
    uint64_t wir_end = 0;           // last cycle of the latest load
    int64_t wir_config = -1;        // CONFIG of the load in progress
    int64_t gap_config = -1;        // CONFIG whose root gap the host's next action must respect
    bool last_wsi = false;
    bool update_seen = false;       // test window: update_wr seen, capture_wr next
    uint64_t update_cycle = 0;
    uint32_t core_ce_pending = 0;   // pin-side capture of this cycle, waiting for core_in
    uint64_t core_cycle = UINT64_MAX;
    uint32_t core_state_before = 0;  // s before the edge of core_cycle
    uint32_t core_in_seen = 0;       // core_in of core_cycle
    uint32_t core_scan_before = 0;   // scan-out before the edge of core_cycle
    int pin_opcode = WS_BYPASS;     // opcode in force at the pins (after the last load's update)
    int pin_opcode_before = WS_BYPASS;
    uint64_t serial_cycle = UINT64_MAX;  // latest serial shift at the WSP
    uint64_t boundary_capture = UINT64_MAX;  // capture_wr of a test window, completed by func_pins
    bool reported_func = false;
  };
  struct PendingResult {
    bool resend = false;
    std::vector<LbistEntry> entries;  // resend: the kept results when it was applied
    uint32_t patterns_before = 0;     // run end: FAIL_LOGs of earlier patterns come first
    int destination = 0;              // 0 port, 1 mailbox, -1 by RESULT_ROUTE at its start
    uint64_t due = 0;                 // run end: earliest cycle the merger can start it
    bool settled = false;             // run end: its run has ended at every host
    bool may_be_cut = false;          // port: PORT_CTRL.ABORT may cut or discard it
  };
  struct RouteWrite {
    uint64_t issued = 0;
    uint64_t answered = UINT64_MAX;
    bool before = false;
    bool after = false;
  };
  struct PatternLog {
    std::map<int, HostLog> hosts;
  };

  void take_frames(bool pattern_complete);
  // Model-side shift of one host under its instruction; returns the predicted scan-out
  uint32_t model_shift(int node, uint32_t scan_in, uint32_t ce);
  // Model-side capture window of a pattern at every active host, in absolute order
  void model_windows();
  std::vector<uint32_t> model_func_out() const;
  NetworkView model_view() const;
  LbistWrap lbist_wrap(int node, int opcode) const;
  uint32_t mirror_shift(int node, uint32_t scan_in, uint32_t ce);
  void note_activity(int node, uint64_t cycle, const char* what);
  void check_gaps();
  uint32_t run_core_in(int node, int opcode) const;
  void compressed_frames(int node, size_t available);
  void finish_pattern();
  void report(const std::string& message);
  bool run_cycle(int node, uint32_t scan_in, bool shift, bool capture, uint32_t ce,
                 uint64_t cycle);
  void end_host(int node, uint64_t cycle, bool complete);
  void settle_run(uint64_t cycle);
  bool check_lbist_entries(const std::vector<LbistEntry>& want, const LbistResult& got,
                           const char* what);
  uint64_t run_due() const;
  void routes_between(uint64_t low, uint64_t high, bool* port, bool* mailbox) const;
  bool may_go(const PendingResult& pending, bool mailbox, uint64_t cycle) const;
  std::deque<PendingResult>::iterator next_result(bool mailbox, uint64_t cycle);

  int num_nodes_;
  int bus_width_;
  int channels_;
  int log_depth_;
  Reporter reporter_;
  NetConfig config_;
  std::vector<uint8_t> pattern_bits_;  // bits of the pattern being received
  uint32_t pattern_count_ = 0;
  std::vector<CoreModel> model_cores_;
  std::vector<CoreModel> pin_cores_;
  std::vector<HostState> hosts_;
  uint64_t sticky_ = 0;
  std::map<uint32_t, PatternLog> logs_;  // patterns with a failing shift, by number
  std::map<uint32_t, int64_t> window_base_;  // capture window start minus node index
  uint32_t logged_through_ = 0;          // patterns before this one are fully reported
  bool log_open_ = false;
  uint32_t log_pattern_ = 0;
  int log_last_host_ = -1;
  size_t log_last_packet_words_ = 0;
  uint32_t log_last_max_ = 0;
  uint64_t shifts_seen_ = 0;
  uint64_t scan_bits_seen_ = 0;
  uint64_t fail_logs_seen_ = 0;
  uint64_t failing_shifts_ = 0;
  uint64_t windows_seen_ = 0;
  uint64_t first_shift_cycle_ = 0;
  uint64_t last_shift_cycle_ = 0;
  int reports_ = 0;

  // Logic BIST
  bool run_active_ = false;
  bool abort_possible_ = false;
  bool route_mailbox_ = false;  // after the last write issued
  bool route_base_ = false;     // before the first write kept
  std::vector<RouteWrite> route_writes_;
  LbistRunInfo run_;
  std::optional<LbistEntry> kept_[MAX_NODES];
  uint64_t kept_map_ = 0;
  std::deque<PendingResult> results_;  // both destinations, in the order they were due
  uint64_t lbist_runs_ = 0;
  uint64_t lbist_shifts_ = 0;
  uint64_t lbist_results_ = 0;

  // Core wrappers
  uint64_t wrapped_ = 0;
  std::vector<WrapperState> model_wrappers_;
  std::vector<WrapperState> pin_wrappers_;  // the WBR as the pins drive it, for S across rst_n
  uint64_t wrapper_error_ = 0;
  uint32_t driver_ = 0;
  std::vector<InterconnectFault> faults_;
  std::string config_refusal_;
  bool instruction_changed_ = false;
  uint32_t config_count_ = 0;
  std::vector<FailingShift> failing_list_;
  uint64_t wir_loads_seen_ = 0;
  uint64_t serial_shifts_seen_ = 0;
  uint64_t updates_seen_ = 0;
  std::map<uint32_t, int64_t> wir_base_;  // per CONFIG: first WIR load cycle minus node index
  // Hosts' first actions after an instruction change, waiting for the CONFIG's base cycle
  struct PendingGap {
    int64_t config;
    int node;
    uint64_t cycle;
    const char* what;
  };
  std::vector<PendingGap> pending_gaps_;
};

}  // namespace cpn

#endif
