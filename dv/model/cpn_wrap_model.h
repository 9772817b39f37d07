// Core wrapper, interconnect and wrapped core models

#ifndef CPN_WRAP_MODEL_H
#define CPN_WRAP_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace cpn {

class CoreModel;

// The scan model declares opcodes of its own, so these names live one level down
namespace wrap {

// WIR opcodes
constexpr int WIR_W = 4;
constexpr int WIR_LOAD_CYCLES = WIR_W + 2;
constexpr int WIR_GAP = 8;

enum WirOpcode : unsigned {
  WS_BYPASS = 0x0,
  WS_PRELOAD = 0x1,
  WS_EXTEST = 0x2,
  WS_INTEST = 0x3,
  WS_CLAMP = 0x4,
  WS_SAFE = 0x5,
  WP_EXTEST = 0x6,
  WP_INTEST = 0x7,
};

bool wir_listed(unsigned opcode);
// Decoded instruction: an unlisted opcode acts as WS_BYPASS
unsigned wir_decode(unsigned opcode);
// Classes of the decoded instruction
bool wir_test(unsigned opcode);        // serial or parallel test
bool wir_serial(unsigned opcode);      // WS_PRELOAD, WS_EXTEST, WS_INTEST
bool wir_parallel(unsigned opcode);    // WP_EXTEST, WP_INTEST
bool wir_functional(unsigned opcode);  // WS_BYPASS, WS_CLAMP, WS_SAFE and unlisted
const char* wir_name(unsigned opcode);

// Sizes and safe values of one wrapper. The model takes up to 64 inputs, 64 outputs and
// 32 WPP channels.
struct WrapperParams {
  int inputs = 8;       // I, 1 or more
  int outputs = 5;      // O, 0 or more
  int chains = 6;       // internal chains, 0 to 31
  int wbr_chains = 2;   // M, 1 to I + O
  uint64_t safe_inputs = 0x5A;
  uint64_t safe_outputs = 0x13;

  int cells() const { return inputs + outputs; }        // L
  int channels() const { return chains + wbr_chains; }  // W
  // WBR chain c: cells first .. first + length - 1, on WPP channel chains + c
  int wbr_chain_first(int c) const;
  int wbr_chain_length(int c) const;
  int wbr_longest() const;
  uint64_t input_mask() const;
  uint64_t output_mask() const;
  uint32_t chain_mask() const;  // WPP channels 0 .. chains - 1
  uint32_t wbr_mask() const;    // WPP channels chains .. W - 1
  std::string describe() const;
};

// Ports of one cycle, as sampled before the rising edge that ends it
struct WrapperIn {
  bool wrstn = true;
  bool wsi = false;
  bool select_wir = false;
  bool shift_wr = false;
  bool capture_wr = false;
  bool update_wr = false;
  uint32_t wp_si = 0;
  bool wp_shift = false;
  bool wp_capture = false;
  uint32_t wp_ce = 0;
  uint32_t core_so = 0;
  uint64_t func_in = 0;
  uint64_t core_out = 0;
};

// Outputs of one cycle, combinational from the state and WrapperIn
struct WrapperOut {
  bool wso = false;
  uint32_t wp_so = 0;
  uint32_t core_si = 0;
  bool core_shift = false;
  bool core_capture = false;
  uint32_t core_ce = 0;
  uint64_t core_in = 0;
  uint64_t func_out = 0;
};

// Cycle model of cpn_wrapper
class WrapperModel {
 public:
  WrapperModel() = default;
  explicit WrapperModel(const WrapperParams& params);
  const WrapperParams& params() const { return params_; }

  // wrstn low: update stage WS_BYPASS, WIR shift stage zero, every U its safe value.
  // S and WBY are not reset and keep their values.
  void reset();
  WrapperOut outputs(const WrapperIn& in) const;
  // Rising edge of clk with the cycle's inputs; wrstn low resets instead
  void step(const WrapperIn& in);

  // Functional paths under the current instruction
  uint64_t core_in(uint64_t func_in) const;
  uint64_t func_out(uint64_t core_out) const;
  // Core strobes under the current instruction
  bool core_shift(bool wp_shift) const;
  bool core_capture(bool wp_capture) const;
  uint32_t core_ce(uint32_t wp_ce) const;
  // wso with select_wir as given
  bool wso(bool select_wir) const;
  // WPP channels chains .. W - 1 of wp_so (the WBR chains under a parallel instruction)
  uint32_t wbr_scan_out() const;

  // State
  unsigned instruction() const;  // opcode in the voted update stage, unlisted kept
  unsigned decoded() const { return wir_decode(instruction()); }
  unsigned wir_shift() const { return wir_shift_; }
  unsigned wir_copy(int copy) const { return wir_copy_[copy]; }
  bool wby() const { return wby_; }
  const std::vector<uint8_t>& wbr_shift() const { return shift_; }   // S of cells 0 .. L - 1
  const std::vector<uint8_t>& wbr_update() const { return update_; }  // U of cells 0 .. L - 1
  uint64_t update_inputs() const;   // U of the input cells, bit i for cell i
  uint64_t update_outputs() const;  // U of the output cells, bit o for cell I + o
  uint64_t shift_inputs() const;
  uint64_t shift_outputs() const;

  // Test hooks: a start state for S, WBY and the WIR, and an upset of one WIR copy, which the
  // vote outvotes and the next edge rewrites
  void set_wbr_shift(const std::vector<uint8_t>& cells);
  void set_wbr_update(const std::vector<uint8_t>& cells);
  void set_wby(bool value) { wby_ = value; }
  void set_instruction(unsigned opcode);
  void upset_wir_copy(int copy, unsigned value) { wir_copy_[copy] = value & 0xFu; }

  // Host-level operations, each one or more whole cycles with every other input low
  // WIR load of WIR_LOAD_CYCLES cycles; returns the four bits read back on wso
  unsigned load_instruction(unsigned opcode);
  // One serial shift (select_wir low, shift_wr); returns wso before the edge
  bool serial_shift(bool wsi);
  // One WPP shift with wp_shift and the clock enables given; the WBR part only (the core's
  // chains are the caller's). Returns wp_so bits chains .. W - 1 before the edge.
  uint32_t parallel_shift(uint32_t wp_si, uint32_t wp_ce);
  // update_wr alone, then capture_wr with the functional values at its edge
  void update();
  void capture(uint64_t func_in, uint64_t core_out);

 private:
  bool select_cells(const WrapperIn& in, bool serial_event) const;
  WrapperParams params_;
  std::array<unsigned, 3> wir_copy_{{WS_BYPASS, WS_BYPASS, WS_BYPASS}};
  unsigned wir_shift_ = 0;
  bool wby_ = false;
  std::vector<uint8_t> shift_;
  std::vector<uint8_t> update_;
};

// Testbench wrapping: every wrapped core of the testbench has these sizes, with chains =
// the build's channels - 2 and the WBR chains on the two top channels
constexpr int TB_CORE_INPUTS = 8;
constexpr int TB_CORE_OUTPUTS = 5;
constexpr int TB_WBR_CHAINS = 2;
constexpr uint64_t TB_SAFE_INPUTS = 0x5A;
constexpr uint64_t TB_SAFE_OUTPUTS = 0x13;
constexpr int TB_DRIVEN_INPUTS = 5;   // inputs 0 .. 4 from the node before, or the driver
constexpr int TB_UPSTREAM_INPUTS = 3;  // inputs 5 .. 7 from outputs 0 .. 2 of the node after
WrapperParams tb_wrapper_params(int channels);

// Core functional function: s[o] is cell 0 of internal chain o mod chains (0 when there is
// no chain), core_out[o] = core_in[o] ^ core_in[(o + 1) % 5] ^ s[o]
uint32_t core_state_bits(const CoreModel& core, int chains);
uint32_t core_function(uint32_t core_in, uint32_t state_bits);
// Capture of a wrapped core: the core model's capture, then cell 0 of every chain c below
// chains with ce bit c high XORed with core_in[c mod 8] (core_in sampled before the edge)
void core_capture_inputs(CoreModel& core, uint32_t ce, uint32_t core_in, int chains);

// One fault on the interconnect. A net is (source node, output bit).
struct NetFault {
  enum Kind { STUCK_AT_0 = 0, STUCK_AT_1 = 1, BRIDGE_AND = 2 };
  Kind kind = STUCK_AT_0;
  int node = 0;
  int bit = 0;
  int node2 = 0;  // second net of a bridge
  int bit2 = 0;
  std::string describe() const;
};
constexpr int MAX_NET_FAULTS = 4;

// Interconnect of the wrapped nodes w_0 < w_1 < ... < w_(m-1):
//   func_in[w_j][i]     = func_out[w_(j-1)][i] for i = 0 .. 4, j > 0; the driver for j = 0
//   func_in[w_j][5 + x] = func_out[w_(j+1)][x] for x = 0 .. 2, j < m - 1; func_out[w_0][x]
//                         for j = m - 1
class Interconnect {
 public:
  Interconnect() = default;
  explicit Interconnect(uint64_t wrapped_mask);
  uint64_t wrapped_mask() const { return mask_; }
  const std::vector<int>& nodes() const { return nodes_; }  // w_0 .. w_(m-1)
  int position(int node) const;  // j of a wrapped node, -1 for a bare one
  bool wrapped(int node) const { return node >= 0 && node < 64 && ((mask_ >> node) & 1); }
  // Source net of func_in[node][input]: source node and output bit, node -1 for the driver
  void source(int node, int input, int* source_node, int* source_bit) const;

  // Faults, at most MAX_NET_FAULTS; set_faults refuses (false) a longer list or a net of a
  // bare node or of an output bit at or above 5
  bool set_faults(const std::vector<NetFault>& faults);
  void clear_faults() { faults_.clear(); }
  const std::vector<NetFault>& faults() const { return faults_; }

  // Value of net (node, bit) as its sinks see it, with or without the faults; func_out is
  // indexed by node
  int net(const std::vector<uint32_t>& func_out, int node, int bit, bool faulty = true) const;
  // func_in of one wrapped node
  uint32_t func_in(const std::vector<uint32_t>& func_out, uint32_t driver, int node,
                   bool faulty = true) const;

 private:
  uint64_t mask_ = 0;
  std::vector<int> nodes_;
  std::vector<int> position_;
  std::vector<NetFault> faults_;
};

// The 5-bit driver of w_0's inputs 0 .. 4: a register that holds a value or, toggling,
// inverts all five bits at every edge
struct DriverModel {
  uint32_t value = 0;
  bool toggle = false;
  void set(uint32_t new_value) { value = new_value & 0x1Fu; toggle = false; }
  void start_toggle() { toggle = true; }
  void step() {
    if (toggle) value ^= 0x1Fu;
  }
};

// Functional values of one wrapped node in one cycle
struct NodeFunction {
  uint32_t func_in = 0;
  uint32_t core_in = 0;
  uint32_t core_out = 0;
  uint32_t func_out = 0;
};

// Every wrapped node of a build with its wrapper and the interconnect. The core models stay
// with the caller; the caller gives each node's state bits s.
class WrapSystem {
 public:
  WrapSystem() = default;
  WrapSystem(int num_nodes, int channels, uint64_t wrapped_mask);
  int num_nodes() const { return num_nodes_; }
  uint64_t wrapped_mask() const { return interconnect_.wrapped_mask(); }
  bool wrapped(int node) const { return interconnect_.wrapped(node); }
  WrapperModel& wrapper(int node) { return wrappers_[node]; }
  const WrapperModel& wrapper(int node) const { return wrappers_[node]; }
  Interconnect& interconnect() { return interconnect_; }
  const Interconnect& interconnect() const { return interconnect_; }
  DriverModel& driver() { return driver_; }
  const DriverModel& driver() const { return driver_; }
  void reset();  // rst_n: every wrapper reset, driver kept

  // Settles the functional paths of every node for one cycle. state_bits[k] is s of node k
  // (ignored for bare nodes); the result is indexed by node, zero for bare nodes. Where a
  // bridge closes a loop through cores under a transparent instruction, the values are
  // iterated to a fixed point.
  std::vector<NodeFunction> evaluate(const std::vector<uint32_t>& state_bits,
                                     bool faulty = true) const;

 private:
  int num_nodes_ = 0;
  std::vector<WrapperModel> wrappers_;
  Interconnect interconnect_;
  DriverModel driver_;
};

}  // namespace wrap
}  // namespace cpn

#endif
