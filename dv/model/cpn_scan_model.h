// Scan network, host and core reference models

#ifndef CPN_SCAN_MODEL_H
#define CPN_SCAN_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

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
  int slot_bits() const { return compare ? 3 * channels : channels; }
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
  uint32_t scan_out() const;  // every channel as shown now
  void shift(uint32_t scan_in, uint32_t ce);
  void capture(uint32_t ce);
  void add_fault(int channel, int cell, int value) { faults_.push_back({channel, cell, value}); }
  void clear_faults() { faults_.clear(); }
  void clear_state();

 private:
  struct Fault {
    int channel, cell, value;
  };
  int node_ = 0;
  std::vector<std::vector<uint8_t>> ring_;  // cell i is ring[(head + i) % length]
  std::vector<size_t> head_;
  std::vector<Fault> faults_;
  std::vector<uint8_t> scratch_;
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
};

struct LogEntry {
  int index = 0;
  int first_channel = 0;
  uint32_t xor_vector = 0;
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

 private:
  int channels_;
  NetConfig config_;
  std::vector<CoreModel> cores_;
  std::vector<double> node_mismatch_;
  std::mt19937_64 rng_;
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
  void set_chain_length(int node, int channel, int length);

  const NetConfig& config() const { return config_; }
  const CoreModel& pin_core(int node) const { return pin_cores_[node]; }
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
  };
  struct PatternLog {
    std::map<int, HostLog> hosts;
  };

  void take_frames(bool pattern_complete);
  void finish_pattern();
  void report(const std::string& message);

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
};

}  // namespace cpn

#endif
