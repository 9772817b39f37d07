// Core wrapper model checks

#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <random>
#include <string>
#include <vector>

#include "cpn_scan_model.h"
#include "cpn_wrap_model.h"

namespace {

namespace wrap = cpn::wrap;
using wrap::NetFault;
using wrap::WrapperIn;
using wrap::WrapperModel;
using wrap::WrapperOut;
using wrap::WrapperParams;

class Section {
 public:
  explicit Section(const char* name) : name_(name), started_(std::clock()) {
    std::printf("Checking %s\n", name);
    std::fflush(stdout);
  }

  void expect(bool condition, const std::string& text) {
    ++count_;
    if (condition) return;
    if (++failures_ <= 10) std::printf("  %s: %s\n", name_, text.c_str());
  }

  bool finish() const {
    const double seconds = static_cast<double>(std::clock() - started_) / CLOCKS_PER_SEC;
    std::printf("%s wrap_model.%s (%d of %d checks failed, %.2f CPU s)\n", failures_ ? "FAIL" : "PASS", name_,
                failures_, count_, seconds);
    std::fflush(stdout);
    return failures_ == 0;
  }

 private:
  const char* name_;
  std::clock_t started_;
  int count_ = 0;
  int failures_ = 0;
};

std::string format(const char* pattern, long a = 0, long b = 0, long c = 0, long d = 0) {
  char text[200];
  std::snprintf(text, sizeof text, pattern, a, b, c, d);
  return text;
}

// Sizes at the ends of the parameter ranges, and the testbench's own
std::vector<WrapperParams> sizes() {
  std::vector<WrapperParams> list;
  list.push_back(wrap::tb_wrapper_params(8));
  list.push_back(wrap::tb_wrapper_params(4));
  WrapperParams one{1, 0, 0, 1, 0x1, 0x0};
  list.push_back(one);
  WrapperParams no_chain{3, 4, 0, 3, 0x5, 0xA};
  list.push_back(no_chain);
  WrapperParams uneven{7, 6, 2, 4, 0x55, 0x2A};
  list.push_back(uneven);
  WrapperParams every_cell{2, 2, 1, 4, 0x2, 0x1};
  list.push_back(every_cell);
  return list;
}

// Opcode classes, against the instruction table
bool check_opcodes() {
  Section section("opcodes");
  const bool serial[16] = {0, 1, 1, 1, 0, 0, 0, 0};
  const bool parallel[16] = {0, 0, 0, 0, 0, 0, 1, 1};
  for (unsigned op = 0; op < 16; ++op) {
    section.expect(wrap::wir_listed(op) == (op < 8), format("listed %ld", op));
    section.expect(wrap::wir_decode(op) == (op < 8 ? op : 0u), format("decode %ld", op));
    section.expect(wrap::wir_serial(op) == serial[op], format("serial %ld", op));
    section.expect(wrap::wir_parallel(op) == parallel[op], format("parallel %ld", op));
    section.expect(wrap::wir_test(op) == (serial[op] || parallel[op]), format("test %ld", op));
  }
  return section.finish();
}

// WBR chain split: consecutive cells, q + 1 for the first r chains
bool check_split() {
  Section section("split");
  for (int cells = 1; cells <= 40; ++cells) {
    for (int chains = 1; chains <= cells && chains <= 32; ++chains) {
      WrapperParams params{cells, 0, 0, chains, 0, 0};
      int next = 0;
      for (int c = 0; c < chains; ++c) {
        section.expect(params.wbr_chain_first(c) == next, format("L %ld M %ld chain %ld first", cells, chains, c));
        const int length = params.wbr_chain_length(c);
        section.expect(length == cells / chains || length == cells / chains + 1,
                       format("L %ld M %ld chain %ld length", cells, chains, c));
        section.expect((length == cells / chains + 1) == (c < cells % chains),
                       format("L %ld M %ld chain %ld remainder", cells, chains, c));
        next += length;
      }
      section.expect(next == cells, format("L %ld M %ld cover", cells, chains));
    }
  }
  WrapperParams tb = wrap::tb_wrapper_params(8);
  section.expect(tb.cells() == 13 && tb.wbr_chain_length(0) == 7 && tb.wbr_chain_length(1) == 6 &&
                     tb.chains == 6 && tb.channels() == 8,
                 "testbench wrapper at 8 channels");
  return section.finish();
}

// Reset values, WIR load and readback, voting
bool check_wir() {
  Section section("wir");
  for (const WrapperParams& params : sizes()) {
    WrapperModel wrapper(params);
    section.expect(wrapper.instruction() == wrap::WS_BYPASS && wrapper.wir_shift() == 0, "reset WIR");
    section.expect(wrapper.update_inputs() == (params.safe_inputs & params.input_mask()) &&
                       wrapper.update_outputs() == (params.safe_outputs & params.output_mask()),
                   "reset U at the safe values");
    unsigned previous = wrap::WS_BYPASS;
    for (unsigned op : {3u, 7u, 12u, 5u, 0u, 15u, 6u, 1u, 2u, 4u}) {
      const unsigned readback = wrapper.load_instruction(op);
      section.expect(readback == previous, format("readback %ld after %ld, expected %ld", readback, op, previous));
      section.expect(wrapper.instruction() == op, format("instruction %ld", op));
      section.expect(wrapper.decoded() == (op < 8 ? op : 0u), format("decoded %ld", op));
      previous = op;
    }

    // One copy upset: the vote holds and the next edge rewrites it
    wrapper.load_instruction(wrap::WP_INTEST);
    for (int copy = 0; copy < 3; ++copy) {
      wrapper.upset_wir_copy(copy, wrap::WS_BYPASS);
      section.expect(wrapper.instruction() == wrap::WP_INTEST, format("vote with copy %ld upset", copy));
      wrapper.step(WrapperIn{});
      section.expect(wrapper.wir_copy(copy) == wrap::WP_INTEST, format("copy %ld rewritten", copy));
    }

    // Reset from any state
    wrapper.step(WrapperIn{false});
    section.expect(wrapper.instruction() == wrap::WS_BYPASS && wrapper.wir_shift() == 0, "wrstn");

    // The WIR ignores the three strobes without select_wir
    WrapperIn strobe;
    strobe.update_wr = true;
    wrapper.load_instruction(wrap::WS_SAFE);
    strobe.select_wir = false;
    wrapper.step(strobe);
    section.expect(wrapper.instruction() == wrap::WS_SAFE, "update_wr without select_wir");
  }
  return section.finish();
}

// WBY under every functional and parallel instruction
bool check_wby() {
  Section section("wby");
  std::mt19937_64 rng(11);
  for (unsigned op : {0u, 4u, 5u, 6u, 7u, 9u}) {
    WrapperModel wrapper(wrap::tb_wrapper_params(8));
    wrapper.load_instruction(op);
    bool last = false;
    for (int i = 0; i < 40; ++i) {
      const bool bit = rng() & 1;
      const bool out = wrapper.serial_shift(bit);
      if (i > 0) section.expect(out == last, format("op %ld shift %ld", op, i));
      last = bit;
    }
    wrapper.step(WrapperIn{true, false, false, false, true});
    section.expect(!wrapper.wso(false), format("op %ld capture zero", op));
  }
  return section.finish();
}

// Serial path: L shifts in, the bit of shift j in cell j and out in shift j
bool check_serial() {
  Section section("serial");
  std::mt19937_64 rng(12);
  for (const WrapperParams& params : sizes()) {
    for (unsigned op : {1u, 2u, 3u}) {
      WrapperModel wrapper(params);
      wrapper.load_instruction(op);
      const int cells = params.cells();
      std::vector<uint8_t> before(cells), bits(cells);
      for (auto& b : before) b = rng() & 1;
      for (auto& b : bits) b = rng() & 1;
      wrapper.set_wbr_shift(before);
      for (int j = 0; j < cells; ++j) {
        const bool out = wrapper.serial_shift(bits[j]);
        section.expect(out == before[j], format("op %ld shift %ld out", op, j));
      }
      for (int j = 0; j < cells; ++j) section.expect(wrapper.wbr_shift()[j] == bits[j], format("op %ld cell %ld", op, j));
      // Update copies S into U, and the WPP sees nothing
      wrapper.update();
      section.expect(wrapper.wbr_update() == wrapper.wbr_shift(), format("op %ld update", op));
      section.expect(wrapper.wbr_scan_out() == 0, format("op %ld wp_so", op));
    }
  }
  return section.finish();
}

// Parallel path: each WBR chain shifts on its own channel and clock enable
bool check_parallel() {
  Section section("parallel");
  std::mt19937_64 rng(13);
  for (const WrapperParams& params : sizes()) {
    for (unsigned op : {6u, 7u}) {
      WrapperModel wrapper(params);
      wrapper.load_instruction(op);
      std::vector<uint8_t> before(params.cells());
      for (auto& b : before) b = rng() & 1;
      wrapper.set_wbr_shift(before);
      const int shifts = params.wbr_longest();
      std::vector<uint32_t> scan_in(shifts);
      for (auto& word : scan_in) word = static_cast<uint32_t>(rng()) & params.wbr_mask();
      for (int j = 0; j < shifts; ++j) {
        const uint32_t out = wrapper.parallel_shift(scan_in[j], 0xFFFFFFFFu);
        for (int c = 0; c < params.wbr_chains; ++c) {
          const int first = params.wbr_chain_first(c);
          const int length = params.wbr_chain_length(c);
          const int channel = params.chains + c;
          // Cell first + j leaves in shift j while the chain still holds old bits
          if (j < length)
            section.expect(((out >> channel) & 1) == before[first + j], format("op %ld chain %ld shift %ld", op, c, j));
        }
      }
      for (int c = 0; c < params.wbr_chains; ++c) {
        const int first = params.wbr_chain_first(c);
        const int length = params.wbr_chain_length(c);
        const int channel = params.chains + c;
        for (int i = 0; i < length; ++i) {
          const int shift = shifts - length + i;  // the last length shifts remain
          section.expect(wrapper.wbr_shift()[first + i] == ((scan_in[shift] >> channel) & 1),
                         format("op %ld chain %ld cell %ld", op, c, i));
        }
      }
      // A chain with its clock enable low holds; shift_wr moves no WBR cell
      const std::vector<uint8_t> held = wrapper.wbr_shift();
      wrapper.parallel_shift(params.wbr_mask(), 0);
      wrapper.serial_shift(true);
      section.expect(wrapper.wbr_shift() == held, format("op %ld hold", op));
    }
  }
  return section.finish();
}

// Every path of the table under every instruction, with random values
bool check_paths() {
  Section section("paths");
  std::mt19937_64 rng(14);
  for (const WrapperParams& params : sizes()) {
    for (unsigned op = 0; op < 16; ++op) {
      WrapperModel wrapper(params);
      std::vector<uint8_t> update(params.cells()), shift(params.cells());
      for (auto& b : update) b = rng() & 1;
      for (auto& b : shift) b = rng() & 1;
      wrapper.load_instruction(op);
      wrapper.set_wbr_update(update);
      wrapper.set_wbr_shift(shift);
      const unsigned d = wrap::wir_decode(op);
      const uint64_t func_in = rng() & params.input_mask();
      const uint64_t core_out = rng() & params.output_mask();
      const uint64_t u_in = wrapper.update_inputs();
      const uint64_t u_out = wrapper.update_outputs();
      const uint64_t safe_in = params.safe_inputs & params.input_mask();
      const uint64_t safe_out = params.safe_outputs & params.output_mask();

      uint64_t want_in = func_in;
      if (d == wrap::WS_EXTEST || d == wrap::WP_EXTEST || d == wrap::WS_SAFE) want_in = safe_in;
      if (d == wrap::WS_INTEST || d == wrap::WP_INTEST || d == wrap::WS_CLAMP) want_in = u_in;
      uint64_t want_out = core_out;
      if (d == wrap::WS_EXTEST || d == wrap::WP_EXTEST || d == wrap::WS_CLAMP) want_out = u_out;
      if (d == wrap::WS_INTEST || d == wrap::WP_INTEST || d == wrap::WS_SAFE) want_out = safe_out;
      if (params.outputs == 0) want_out = 0;
      const bool shift_passes = params.chains > 0 && (d == 0 || d == 4 || d == 5 || d == 7);
      const bool capture_passes = params.chains > 0 && (d == 0 || d == 3 || d == 4 || d == 5 || d == 7);

      WrapperIn in;
      in.func_in = func_in;
      in.core_out = core_out;
      in.wp_shift = true;
      in.wp_capture = true;
      in.wp_ce = static_cast<uint32_t>(rng());
      in.wp_si = static_cast<uint32_t>(rng());
      in.core_so = static_cast<uint32_t>(rng());
      const WrapperOut out = wrapper.outputs(in);
      section.expect(out.core_in == want_in, std::string("core_in ") + wrap::wir_name(op) + " " + params.describe());
      section.expect(out.func_out == want_out, std::string("func_out ") + wrap::wir_name(op) + " " + params.describe());
      section.expect(out.core_shift == shift_passes, std::string("core_shift ") + wrap::wir_name(op));
      section.expect(out.core_capture == capture_passes, std::string("core_capture ") + wrap::wir_name(op));
      section.expect(out.core_ce == (capture_passes ? in.wp_ce & params.chain_mask() : 0u),
                     std::string("core_ce ") + wrap::wir_name(op));
      section.expect(out.core_si == (in.wp_si & params.chain_mask()), "core_si");
      section.expect((out.wp_so & params.chain_mask()) == (in.core_so & params.chain_mask()), "wp_so chains");
      section.expect((out.wp_so & ~params.chain_mask() & ~params.wbr_mask()) == 0, "wp_so above W");
      if (!wrap::wir_parallel(op)) section.expect((out.wp_so & params.wbr_mask()) == 0, "wp_so WBR zero");

      // Capture: inputs from func_in or U, outputs from core_out; nothing outside test
      WrapperIn capture;
      capture.capture_wr = true;
      capture.func_in = func_in;
      capture.core_out = core_out;
      WrapperModel captured = wrapper;
      captured.step(capture);
      uint64_t want_s_in = wrapper.shift_inputs();
      uint64_t want_s_out = wrapper.shift_outputs();
      if (wrap::wir_test(op)) {
        want_s_in = (d == wrap::WS_INTEST || d == wrap::WP_INTEST) ? u_in : func_in;
        want_s_out = core_out;
      }
      section.expect(captured.shift_inputs() == want_s_in, std::string("capture inputs ") + wrap::wir_name(op));
      section.expect(captured.shift_outputs() == want_s_out, std::string("capture outputs ") + wrap::wir_name(op));
      section.expect(captured.update_inputs() == u_in && captured.update_outputs() == u_out,
                     std::string("capture leaves U ") + wrap::wir_name(op));

      // Update only under a test instruction, and only on update_wr
      WrapperModel updated = wrapper;
      updated.update();
      const bool updates = wrap::wir_test(op);
      section.expect(updated.wbr_update() == (updates ? shift : update), std::string("update ") + wrap::wir_name(op));
      WrapperModel other = wrapper;
      WrapperIn noise = in;
      noise.update_wr = false;
      noise.wsi = true;
      other.step(noise);
      section.expect(other.wbr_update() == update, std::string("U held without update_wr ") + wrap::wir_name(op));
    }
  }
  return section.finish();
}

// Core function and capture with inputs
bool check_core() {
  Section section("core");
  std::mt19937_64 rng(15);
  for (uint32_t core_in = 0; core_in < 256; ++core_in) {
    for (uint32_t s = 0; s < 32; ++s) {
      const uint32_t out = wrap::core_function(core_in, s);
      for (int o = 0; o < 5; ++o) {
        const uint32_t want = ((core_in >> o) ^ (core_in >> ((o + 1) % 5)) ^ (s >> o)) & 1;
        section.expect(((out >> o) & 1) == want, format("function in %ld s %ld out %ld", core_in, s, o));
      }
      section.expect(out < 32, "five outputs");
    }
  }

  for (int channels : {4, 8}) {
    const int chains = channels - 2;
    cpn::CoreModel core(3, channels, 9);
    cpn::CoreModel plain(3, channels, 9);
    for (int c = 0; c < channels; ++c) {
      core.set_chain_length(c, 5 + c);
      plain.set_chain_length(c, 5 + c);
    }
    for (int step = 0; step < 20; ++step) {
      const uint32_t scan_in = static_cast<uint32_t>(rng());
      core.shift(scan_in, 0xFF);
      plain.shift(scan_in, 0xFF);
      const uint32_t ce = static_cast<uint32_t>(rng()) & ((1u << channels) - 1);
      const uint32_t core_in = static_cast<uint32_t>(rng()) & 0xFF;
      wrap::core_capture_inputs(core, ce, core_in, chains);
      plain.capture(ce);
      for (int c = 0; c < channels; ++c) {
        std::vector<uint8_t> want = plain.chain(c);
        if (c < chains && ((ce >> c) & 1)) want[0] ^= (core_in >> (c % 8)) & 1;
        section.expect(core.chain(c) == want, format("capture channels %ld chain %ld step %ld", channels, c, step));
      }
      plain = core;
      uint32_t s = 0;
      for (int o = 0; o < 5; ++o) s |= static_cast<uint32_t>(core.chain(o % chains)[0]) << o;
      section.expect(wrap::core_state_bits(core, chains) == s, "state bits");
    }
  }
  return section.finish();
}

// Interconnect map and faults
bool check_interconnect() {
  Section section("interconnect");
  const uint64_t mask4 = 0xB;  // nodes 0, 1 and 3
  const uint64_t mask64 = (1ull << 0) | (1ull << 1) | (1ull << 2) | (1ull << 31) | (1ull << 32) |
                          (1ull << 62) | (1ull << 63);
  std::mt19937_64 rng(16);
  for (uint64_t mask : {mask4, mask64}) {
    wrap::Interconnect net(mask);
    const std::vector<int>& nodes = net.nodes();
    const int m = static_cast<int>(nodes.size());
    section.expect(m == __builtin_popcountll(mask), "node count");
    std::vector<uint32_t> func_out(64, 0);
    for (int node : nodes) func_out[node] = static_cast<uint32_t>(rng()) & 0x1F;
    const uint32_t driver = static_cast<uint32_t>(rng()) & 0x1F;
    for (int j = 0; j < m; ++j) {
      const uint32_t got = net.func_in(func_out, driver, nodes[j]);
      const uint32_t low = j == 0 ? driver : func_out[nodes[j - 1]];
      const uint32_t high = (j < m - 1 ? func_out[nodes[j + 1]] : func_out[nodes[0]]) & 0x7;
      section.expect(got == (low | high << 5), format("mask %ld position %ld", m, j));
    }

    // Stuck-at on every net: exactly its sinks change
    for (int node : nodes) {
      for (int bit = 0; bit < 5; ++bit) {
        for (int value = 0; value < 2; ++value) {
          const NetFault fault{value ? NetFault::STUCK_AT_1 : NetFault::STUCK_AT_0, node, bit};
          section.expect(net.set_faults({fault}), "stuck-at accepted");
          for (int sink : nodes) {
            const uint32_t clean = net.func_in(func_out, driver, sink, false);
            const uint32_t faulty = net.func_in(func_out, driver, sink, true);
            uint32_t want = clean;
            for (int i = 0; i < 8; ++i) {
              int source_node, source_bit;
              net.source(sink, i, &source_node, &source_bit);
              if (source_node == node && source_bit == bit) want = (want & ~(1u << i)) | static_cast<uint32_t>(value) << i;
            }
            section.expect(faulty == want, format("stuck-at node %ld bit %ld sink %ld", node, bit, sink));
          }
        }
      }
    }

    // A bridge: the sinks of both nets see the AND
    const NetFault bridge{NetFault::BRIDGE_AND, nodes[0], 1, nodes[m - 1], 2};
    section.expect(net.set_faults({bridge}), "bridge accepted");
    for (uint32_t a = 0; a < 2; ++a) {
      for (uint32_t b = 0; b < 2; ++b) {
        func_out[nodes[0]] = (func_out[nodes[0]] & ~2u) | a << 1;
        func_out[nodes[m - 1]] = (func_out[nodes[m - 1]] & ~4u) | b << 2;
        section.expect(net.net(func_out, nodes[0], 1) == static_cast<int>(a & b), "bridge first net");
        section.expect(net.net(func_out, nodes[m - 1], 2) == static_cast<int>(a & b), "bridge second net");
        section.expect(net.net(func_out, nodes[0], 1, false) == static_cast<int>(a), "fault-free net");
      }
    }
    section.expect(!net.set_faults({bridge, bridge, bridge, bridge, bridge}), "five faults refused");
    section.expect(!net.set_faults({NetFault{NetFault::STUCK_AT_0, 5, 0}}), "bare node refused");
    section.expect(!net.set_faults({NetFault{NetFault::STUCK_AT_0, nodes[0], 5}}), "bit 5 refused");
  }
  return section.finish();
}

// Functional values through wrappers and interconnect
bool check_system() {
  Section section("system");
  std::mt19937_64 rng(17);
  wrap::WrapSystem system(4, 8, 0xB);
  std::vector<uint32_t> s(4);
  for (auto& bits : s) bits = static_cast<uint32_t>(rng()) & 0x1F;
  system.driver().set(0x15);

  // All transparent: node 0 from the driver, node 1 from node 0, node 3 from node 1
  std::vector<wrap::NodeFunction> value = system.evaluate(s);
  const uint32_t out0 = wrap::core_function(0x15 | (value[0].func_in & 0xE0), s[0]);
  section.expect(value[0].func_out == out0, "node 0 transparent");
  section.expect((value[1].func_in & 0x1F) == out0, "node 1 sees node 0");
  section.expect((value[3].func_in & 0x1F) == value[1].func_out, "node 3 sees node 1");
  section.expect((value[0].func_in >> 5) == (value[1].func_out & 7), "node 0 sees node 1 upstream");
  section.expect((value[3].func_in >> 5) == (value[0].func_out & 7), "node 3 sees node 0 upstream");
  section.expect(value[2].func_out == 0 && value[2].func_in == 0, "bare node");

  // Held outputs do not follow the driver
  system.wrapper(1).load_instruction(wrap::WS_SAFE);
  system.driver().start_toggle();
  for (int cycle = 0; cycle < 4; ++cycle) {
    value = system.evaluate(s);
    section.expect(value[1].func_out == 0x13 && value[1].core_in == 0x5A, "WS_SAFE holds");
    system.driver().step();
  }

  // A bridge through transparent nodes settles
  system.wrapper(1).load_instruction(wrap::WS_BYPASS);
  system.interconnect().set_faults({NetFault{NetFault::BRIDGE_AND, 0, 0, 3, 0}});
  value = system.evaluate(s);
  std::vector<uint32_t> outs(64, 0);
  for (int k = 0; k < 4; ++k) outs[k] = value[k].func_out;
  for (int node : {0, 1, 3}) {
    const uint32_t func_in = system.interconnect().func_in(outs, system.driver().value, node);
    section.expect(func_in == value[node].func_in, format("bridge settled at node %ld", node));
  }
  return section.finish();
}

}  // namespace

int main() {
  bool pass = true;
  pass &= check_opcodes();
  pass &= check_split();
  pass &= check_wir();
  pass &= check_wby();
  pass &= check_serial();
  pass &= check_parallel();
  pass &= check_paths();
  pass &= check_core();
  pass &= check_interconnect();
  pass &= check_system();
  std::printf("%s wrap_model\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
