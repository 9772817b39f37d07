// Core wrapper, interconnect and wrapped core models

#include "cpn_wrap_model.h"

#include <algorithm>
#include <cstdio>

#include "cpn_scan_model.h"

namespace cpn {
namespace wrap {

namespace {

uint64_t low_mask(int bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }

int bit_of(uint64_t word, int index) { return static_cast<int>((word >> index) & 1); }

}  // namespace

// ---------------------------------------------------------------------------
// Opcodes
// ---------------------------------------------------------------------------

bool wir_listed(unsigned opcode) { return opcode <= WP_INTEST; }

unsigned wir_decode(unsigned opcode) { return wir_listed(opcode) ? opcode : WS_BYPASS; }

bool wir_serial(unsigned opcode) {
  const unsigned decoded = wir_decode(opcode);
  return decoded == WS_PRELOAD || decoded == WS_EXTEST || decoded == WS_INTEST;
}

bool wir_parallel(unsigned opcode) {
  const unsigned decoded = wir_decode(opcode);
  return decoded == WP_EXTEST || decoded == WP_INTEST;
}

bool wir_test(unsigned opcode) { return wir_serial(opcode) || wir_parallel(opcode); }

bool wir_functional(unsigned opcode) { return !wir_test(opcode); }

const char* wir_name(unsigned opcode) {
  static const char* const names[] = {"WS_BYPASS", "WS_PRELOAD", "WS_EXTEST", "WS_INTEST",
                                      "WS_CLAMP",  "WS_SAFE",    "WP_EXTEST", "WP_INTEST"};
  return wir_listed(opcode) ? names[opcode] : "unlisted";
}

// ---------------------------------------------------------------------------
// Parameters
// ---------------------------------------------------------------------------

int WrapperParams::wbr_chain_length(int c) const {
  const int q = cells() / wbr_chains;
  const int r = cells() % wbr_chains;
  return c < r ? q + 1 : q;
}

int WrapperParams::wbr_chain_first(int c) const {
  const int q = cells() / wbr_chains;
  const int r = cells() % wbr_chains;
  return c * q + std::min(c, r);
}

int WrapperParams::wbr_longest() const { return wbr_chain_length(0); }

uint64_t WrapperParams::input_mask() const { return low_mask(inputs); }

uint64_t WrapperParams::output_mask() const { return low_mask(outputs); }

uint32_t WrapperParams::chain_mask() const { return static_cast<uint32_t>(low_mask(chains)); }

uint32_t WrapperParams::wbr_mask() const {
  return static_cast<uint32_t>(low_mask(channels()) & ~low_mask(chains));
}

std::string WrapperParams::describe() const {
  char text[160];
  std::snprintf(text, sizeof text, "I %d O %d chains %d M %d safe %llx/%llx", inputs, outputs,
                chains, wbr_chains, static_cast<unsigned long long>(safe_inputs),
                static_cast<unsigned long long>(safe_outputs));
  return text;
}

WrapperParams tb_wrapper_params(int channels) {
  WrapperParams params;
  params.inputs = TB_CORE_INPUTS;
  params.outputs = TB_CORE_OUTPUTS;
  params.chains = channels - TB_WBR_CHAINS;
  params.wbr_chains = TB_WBR_CHAINS;
  params.safe_inputs = TB_SAFE_INPUTS;
  params.safe_outputs = TB_SAFE_OUTPUTS;
  return params;
}

// ---------------------------------------------------------------------------
// Wrapper
// ---------------------------------------------------------------------------

WrapperModel::WrapperModel(const WrapperParams& params)
    : params_(params), shift_(params.cells(), 0), update_(params.cells(), 0) {
  reset();
}

void WrapperModel::reset() {
  wir_copy_.fill(WS_BYPASS);
  wir_shift_ = 0;
  for (int i = 0; i < params_.inputs; ++i) update_[i] = static_cast<uint8_t>(bit_of(params_.safe_inputs, i));
  for (int o = 0; o < params_.outputs; ++o)
    update_[params_.inputs + o] = static_cast<uint8_t>(bit_of(params_.safe_outputs, o));
}

unsigned WrapperModel::instruction() const {
  const unsigned a = wir_copy_[0], b = wir_copy_[1], c = wir_copy_[2];
  return (a & b) | (a & c) | (b & c);
}

uint64_t WrapperModel::update_inputs() const {
  uint64_t word = 0;
  for (int i = 0; i < params_.inputs; ++i) word |= static_cast<uint64_t>(update_[i] & 1) << i;
  return word;
}

uint64_t WrapperModel::update_outputs() const {
  uint64_t word = 0;
  for (int o = 0; o < params_.outputs; ++o)
    word |= static_cast<uint64_t>(update_[params_.inputs + o] & 1) << o;
  return word;
}

uint64_t WrapperModel::shift_inputs() const {
  uint64_t word = 0;
  for (int i = 0; i < params_.inputs; ++i) word |= static_cast<uint64_t>(shift_[i] & 1) << i;
  return word;
}

uint64_t WrapperModel::shift_outputs() const {
  uint64_t word = 0;
  for (int o = 0; o < params_.outputs; ++o)
    word |= static_cast<uint64_t>(shift_[params_.inputs + o] & 1) << o;
  return word;
}

void WrapperModel::set_wbr_shift(const std::vector<uint8_t>& cells) {
  for (size_t i = 0; i < shift_.size() && i < cells.size(); ++i) shift_[i] = cells[i] & 1;
}

void WrapperModel::set_wbr_update(const std::vector<uint8_t>& cells) {
  for (size_t i = 0; i < update_.size() && i < cells.size(); ++i) update_[i] = cells[i] & 1;
}

void WrapperModel::set_instruction(unsigned opcode) { wir_copy_.fill(opcode & 0xFu); }

uint64_t WrapperModel::core_in(uint64_t func_in) const {
  switch (decoded()) {
    case WS_BYPASS:
    case WS_PRELOAD:
      return func_in & params_.input_mask();
    case WS_EXTEST:
    case WP_EXTEST:
    case WS_SAFE:
      return params_.safe_inputs & params_.input_mask();
    default:
      return update_inputs();  // WS_INTEST, WP_INTEST, WS_CLAMP
  }
}

uint64_t WrapperModel::func_out(uint64_t core_out) const {
  if (params_.outputs == 0) return 0;
  switch (decoded()) {
    case WS_BYPASS:
    case WS_PRELOAD:
      return core_out & params_.output_mask();
    case WS_INTEST:
    case WP_INTEST:
    case WS_SAFE:
      return params_.safe_outputs & params_.output_mask();
    default:
      return update_outputs();  // WS_EXTEST, WP_EXTEST, WS_CLAMP
  }
}

bool WrapperModel::core_shift(bool wp_shift) const {
  if (params_.chains == 0) return false;
  const unsigned instruction = decoded();
  const bool passes = instruction == WS_BYPASS || instruction == WS_CLAMP ||
                      instruction == WS_SAFE || instruction == WP_INTEST;
  return passes && wp_shift;
}

bool WrapperModel::core_capture(bool wp_capture) const {
  if (params_.chains == 0) return false;
  const unsigned instruction = decoded();
  const bool passes = instruction == WS_BYPASS || instruction == WS_INTEST ||
                      instruction == WS_CLAMP || instruction == WS_SAFE || instruction == WP_INTEST;
  return passes && wp_capture;
}

uint32_t WrapperModel::core_ce(uint32_t wp_ce) const {
  // The clock enables follow the capture strobe's column of the path table
  return core_capture(true) ? wp_ce & params_.chain_mask() : 0;
}

bool WrapperModel::wso(bool select_wir) const {
  if (select_wir) return wir_shift_ & 1;
  if (wir_serial(instruction())) return !shift_.empty() && shift_[0];
  return wby_;
}

uint32_t WrapperModel::wbr_scan_out() const {
  if (!wir_parallel(instruction())) return 0;
  uint32_t out = 0;
  for (int c = 0; c < params_.wbr_chains; ++c) {
    if (params_.wbr_chain_length(c) == 0) continue;
    out |= static_cast<uint32_t>(shift_[params_.wbr_chain_first(c)] & 1) << (params_.chains + c);
  }
  return out;
}

WrapperOut WrapperModel::outputs(const WrapperIn& in) const {
  WrapperOut out;
  if (!in.wrstn) {
    // Reset state shows at once, since wrstn is asynchronous
    WrapperModel held = *this;
    held.reset();
    WrapperIn quiet = in;
    quiet.wrstn = true;
    return held.outputs(quiet);
  }
  out.wso = wso(in.select_wir);
  out.wp_so = (in.core_so & params_.chain_mask()) | wbr_scan_out();
  out.core_si = in.wp_si & params_.chain_mask();
  out.core_shift = core_shift(in.wp_shift);
  out.core_capture = core_capture(in.wp_capture);
  out.core_ce = core_capture(true) ? in.wp_ce & params_.chain_mask() : 0;
  out.core_in = core_in(in.func_in);
  out.func_out = func_out(in.core_out);
  return out;
}

void WrapperModel::step(const WrapperIn& in) {
  if (!in.wrstn) {
    reset();
    return;
  }
  const unsigned instruction = decoded();
  const unsigned voted = this->instruction();
  const int inputs = params_.inputs;
  const int cells = params_.cells();

  // WIR: the update stage takes the shift stage or rewrites every copy with the vote
  if (in.select_wir && in.update_wr)
    wir_copy_.fill(wir_shift_);
  else
    wir_copy_.fill(voted);
  if (in.select_wir && in.capture_wr)
    wir_shift_ = voted;
  else if (in.select_wir && in.shift_wr)
    wir_shift_ = (wir_shift_ >> 1) | (static_cast<unsigned>(in.wsi) << (WIR_W - 1));
  if (in.select_wir) return;

  // WBY sits between WSI and WSO under every instruction that is not serial
  if (!wir_serial(instruction)) {
    if (in.capture_wr)
      wby_ = false;
    else if (in.shift_wr)
      wby_ = in.wsi;
  }
  if (!wir_test(instruction)) return;

  // WBR shift, serial or on the WPP chains
  std::vector<uint8_t> next = shift_;
  if (wir_serial(instruction) && in.shift_wr) {
    for (int i = 0; i + 1 < cells; ++i) next[i] = shift_[i + 1];
    if (cells > 0) next[cells - 1] = in.wsi;
  }
  if (wir_parallel(instruction) && in.wp_shift) {
    for (int c = 0; c < params_.wbr_chains; ++c) {
      const int channel = params_.chains + c;
      if (!((in.wp_ce >> channel) & 1)) continue;
      const int first = params_.wbr_chain_first(c);
      const int length = params_.wbr_chain_length(c);
      if (length == 0) continue;
      for (int i = first; i + 1 < first + length; ++i) next[i] = shift_[i + 1];
      next[first + length - 1] = static_cast<uint8_t>((in.wp_si >> channel) & 1);
    }
  }

  // WBR capture
  if (in.capture_wr) {
    const bool from_update = instruction == WS_INTEST || instruction == WP_INTEST;
    for (int i = 0; i < inputs; ++i)
      next[i] = static_cast<uint8_t>(from_update ? update_[i] : bit_of(in.func_in, i));
    for (int o = 0; o < params_.outputs; ++o) next[inputs + o] = static_cast<uint8_t>(bit_of(in.core_out, o));
  }

  // WBR update, from S as it was before the edge
  if (in.update_wr) update_ = shift_;
  shift_ = next;
}

unsigned WrapperModel::load_instruction(unsigned opcode) {
  WrapperIn in;
  in.select_wir = true;
  in.capture_wr = true;
  step(in);
  unsigned readback = 0;
  in.capture_wr = false;
  in.shift_wr = true;
  for (int b = 0; b < WIR_W; ++b) {
    in.wsi = (opcode >> b) & 1;
    readback |= static_cast<unsigned>(wso(true)) << b;
    step(in);
  }
  in.shift_wr = false;
  in.wsi = false;
  in.update_wr = true;
  step(in);
  return readback;
}

bool WrapperModel::serial_shift(bool wsi) {
  WrapperIn in;
  in.shift_wr = true;
  in.wsi = wsi;
  const bool out = wso(false);
  step(in);
  return out;
}

uint32_t WrapperModel::parallel_shift(uint32_t wp_si, uint32_t wp_ce) {
  WrapperIn in;
  in.wp_shift = true;
  in.wp_si = wp_si;
  in.wp_ce = wp_ce;
  const uint32_t out = wbr_scan_out();
  step(in);
  return out;
}

void WrapperModel::update() {
  WrapperIn in;
  in.update_wr = true;
  step(in);
}

void WrapperModel::capture(uint64_t func_in, uint64_t core_out) {
  WrapperIn in;
  in.capture_wr = true;
  in.func_in = func_in;
  in.core_out = core_out;
  step(in);
}

// ---------------------------------------------------------------------------
// Core function of the testbench's wrapped cores
// ---------------------------------------------------------------------------

uint32_t core_state_bits(const CoreModel& core, int chains) {
  if (chains <= 0) return 0;
  uint32_t bits = 0;
  for (int o = 0; o < TB_CORE_OUTPUTS; ++o) {
    const int channel = o % chains;
    if (channel >= core.channels() || core.chain_length(channel) == 0) continue;
    bits |= static_cast<uint32_t>(core.chain(channel)[0] & 1) << o;
  }
  return bits;
}

uint32_t core_function(uint32_t core_in, uint32_t state_bits) {
  uint32_t out = 0;
  for (int o = 0; o < TB_CORE_OUTPUTS; ++o) {
    const uint32_t bit = ((core_in >> o) ^ (core_in >> ((o + 1) % TB_CORE_OUTPUTS)) ^ (state_bits >> o)) & 1;
    out |= bit << o;
  }
  return out;
}

void core_capture_inputs(CoreModel& core, uint32_t ce, uint32_t core_in, int chains) {
  core.capture(ce);
  for (int c = 0; c < chains && c < core.channels(); ++c) {
    if (!((ce >> c) & 1) || core.chain_length(c) == 0) continue;
    if (!((core_in >> (c % TB_CORE_INPUTS)) & 1)) continue;
    // Flip cell 0 through a one-bit shift: shifting in the flipped bit and back out is not
    // possible, so rebuild the chain with the cell changed
    std::vector<uint8_t> cells = core.chain(c);
    cells[0] ^= 1;
    const int length = static_cast<int>(cells.size());
    // Shift every cell in again from the far end; only chain c is enabled
    for (int i = length - 1; i >= 0; --i) core.shift(static_cast<uint32_t>(cells[i]) << c, 1u << c);
  }
}

// ---------------------------------------------------------------------------
// Interconnect
// ---------------------------------------------------------------------------

std::string NetFault::describe() const {
  char text[96];
  if (kind == BRIDGE_AND)
    std::snprintf(text, sizeof text, "bridge (AND) of node %d out %d and node %d out %d", node, bit,
                  node2, bit2);
  else
    std::snprintf(text, sizeof text, "stuck-at-%d on node %d out %d", kind == STUCK_AT_1 ? 1 : 0, node,
                  bit);
  return text;
}

Interconnect::Interconnect(uint64_t wrapped_mask) : mask_(wrapped_mask), position_(64, -1) {
  for (int k = 0; k < 64; ++k) {
    if (!((mask_ >> k) & 1)) continue;
    position_[k] = static_cast<int>(nodes_.size());
    nodes_.push_back(k);
  }
}

int Interconnect::position(int node) const {
  return node >= 0 && node < 64 && !position_.empty() ? position_[node] : -1;
}

void Interconnect::source(int node, int input, int* source_node, int* source_bit) const {
  *source_node = -1;
  *source_bit = 0;
  const int j = position(node);
  const int m = static_cast<int>(nodes_.size());
  if (j < 0) return;
  if (input < TB_DRIVEN_INPUTS) {
    *source_bit = input;
    *source_node = j == 0 ? -1 : nodes_[j - 1];
    return;
  }
  *source_bit = input - TB_DRIVEN_INPUTS;
  *source_node = j < m - 1 ? nodes_[j + 1] : nodes_[0];
}

bool Interconnect::set_faults(const std::vector<NetFault>& faults) {
  if (faults.size() > MAX_NET_FAULTS) return false;
  for (const NetFault& fault : faults) {
    if (!wrapped(fault.node) || fault.bit < 0 || fault.bit >= TB_CORE_OUTPUTS) return false;
    if (fault.kind == NetFault::BRIDGE_AND &&
        (!wrapped(fault.node2) || fault.bit2 < 0 || fault.bit2 >= TB_CORE_OUTPUTS))
      return false;
  }
  faults_ = faults;
  return true;
}

int Interconnect::net(const std::vector<uint32_t>& func_out, int node, int bit, bool faulty) const {
  auto driven = [&](int n, int b) {
    int value = static_cast<int>((func_out[n] >> b) & 1);
    if (!faulty) return value;
    for (const NetFault& fault : faults_)
      if (fault.kind != NetFault::BRIDGE_AND && fault.node == n && fault.bit == b)
        value = fault.kind == NetFault::STUCK_AT_1 ? 1 : 0;
    return value;
  };
  const int value = driven(node, bit);
  if (!faulty) return value;

  // Bridged nets share the AND of every net joined to them, through up to four bridges
  std::vector<std::pair<int, int>> group{{node, bit}};
  for (int round = 0; round < MAX_NET_FAULTS; ++round) {
    for (const NetFault& fault : faults_) {
      if (fault.kind != NetFault::BRIDGE_AND) continue;
      const std::pair<int, int> a{fault.node, fault.bit};
      const std::pair<int, int> b{fault.node2, fault.bit2};
      const bool has_a = std::find(group.begin(), group.end(), a) != group.end();
      const bool has_b = std::find(group.begin(), group.end(), b) != group.end();
      if (has_a && !has_b) group.push_back(b);
      if (has_b && !has_a) group.push_back(a);
    }
  }
  int joined = 1;
  for (const auto& member : group) joined &= driven(member.first, member.second);
  return joined;
}

uint32_t Interconnect::func_in(const std::vector<uint32_t>& func_out, uint32_t driver, int node,
                               bool faulty) const {
  if (position(node) < 0) return 0;
  uint32_t value = 0;
  for (int i = 0; i < TB_CORE_INPUTS; ++i) {
    int source_node = -1;
    int source_bit = 0;
    source(node, i, &source_node, &source_bit);
    const int bit = source_node < 0 ? static_cast<int>((driver >> source_bit) & 1)
                                    : net(func_out, source_node, source_bit, faulty);
    value |= static_cast<uint32_t>(bit) << i;
  }
  return value;
}

// ---------------------------------------------------------------------------
// System of wrapped nodes
// ---------------------------------------------------------------------------

WrapSystem::WrapSystem(int num_nodes, int channels, uint64_t wrapped_mask)
    : num_nodes_(num_nodes), interconnect_(wrapped_mask & low_mask(num_nodes)) {
  wrappers_.resize(num_nodes);
  for (int k = 0; k < num_nodes; ++k)
    if (interconnect_.wrapped(k)) wrappers_[k] = WrapperModel(tb_wrapper_params(channels));
}

void WrapSystem::reset() {
  for (int k = 0; k < num_nodes_; ++k)
    if (wrapped(k)) wrappers_[k].reset();
}

std::vector<NodeFunction> WrapSystem::evaluate(const std::vector<uint32_t>& state_bits,
                                               bool faulty) const {
  std::vector<NodeFunction> result(num_nodes_);
  std::vector<uint32_t> func_out(num_nodes_, 0);
  const std::vector<int>& nodes = interconnect_.nodes();

  // Settle in chain order; without a bridge one pass suffices, since the upstream inputs
  // 5 .. 7 reach no output
  const int passes = 2 * static_cast<int>(nodes.size()) + 4;
  for (int pass = 0; pass < passes; ++pass) {
    bool changed = false;
    for (int node : nodes) {
      NodeFunction& value = result[node];
      const WrapperModel& wrapper = wrappers_[node];
      value.func_in = interconnect_.func_in(func_out, driver_.value, node, faulty);
      value.core_in = static_cast<uint32_t>(wrapper.core_in(value.func_in));
      value.core_out = core_function(value.core_in, node < static_cast<int>(state_bits.size()) ? state_bits[node] : 0);
      const uint32_t out = static_cast<uint32_t>(wrapper.func_out(value.core_out));
      if (out != func_out[node]) changed = true;
      func_out[node] = out;
      value.func_out = out;
    }
    if (!changed && pass > 0) break;
  }
  return result;
}

}  // namespace wrap
}  // namespace cpn
