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

// CONFIG payload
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
  uint64_t shift_count_ = 0;
};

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

// Stimulus generator: builds pattern bits with expect values from its own fault-free cores
class PatternGen {
 public:
  PatternGen(int num_nodes, int channels, uint64_t seed);
  void set_config(const NetConfig& config) { config_ = config; }
  const NetConfig& config() const { return config_; }
  CoreModel& core(int node) { return cores_[node]; }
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
  bool accept_config(const std::vector<uint32_t>& payload);
  bool partial() const { return !pattern_bits_.empty(); }
  bool any_active() const;
  uint64_t sticky() const { return sticky_; }
  void clear_sticky() { sticky_ = 0; }
  void reset();  // rst_n
  // NET_OWNER changed while a pattern was partly sent: the hosts abandon it
  void abort_pattern();

  // Pin side, every clk edge for every node; returns scan_out for after the edge
  uint32_t pins(int node, uint32_t scan_in, bool shift, bool capture, uint32_t ce,
                uint64_t cycle);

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
  // pattern and of a run in progress. busy: 0 clear, 1 set, -1 either (two reasons meet).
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
  // before it has been accepted.
  uint32_t lbist_signature(int node, int patterns, uint32_t seed, uint32_t misr_mask) const;
  uint32_t lbist_signature(int node, const NodeConfig& node_config, int patterns, uint32_t seed,
                           uint32_t misr_mask) const;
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
};

}  // namespace cpn

#endif
