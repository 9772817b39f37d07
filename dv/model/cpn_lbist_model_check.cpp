// Logic BIST and compression model driver for the Python cross-check

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <iostream>
#include <map>
#include <optional>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "cpn_compress.h"
#include "cpn_lbist_model.h"
#include "cpn_scan_model.h"

namespace {

using cpn::CoreModel;
using cpn::LbistSequence;
using cpn::NodeConfig;

uint32_t low_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u); }

uint32_t hex(const std::string& text) { return static_cast<uint32_t>(std::stoul(text, nullptr, 16)); }

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  if (text == "-") return parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

std::vector<uint32_t> hex_list(const std::string& text) {
  std::vector<uint32_t> words;
  for (const std::string& part : split(text, ',')) words.push_back(hex(part));
  return words;
}

// Run arguments shared by run, pins and bench
struct RunSpec {
  int node = 0;
  int channels = 32;
  int width = 1;
  int patterns = 1;
  int length = 1;
  int capture = 1;
  uint32_t capture_ce = 0;
  uint32_t seed = 1;
  uint32_t misr_mask = 0;
  std::vector<int> lengths;

  NodeConfig config() const {
    NodeConfig node_config;
    node_config.active = true;
    node_config.channels = width;
    node_config.length = length;
    node_config.capture = capture;
    node_config.capture_ce_mask = capture_ce;
    return node_config;
  }
};

RunSpec read_spec(std::istream& in) {
  RunSpec spec;
  std::string ce, seed, mask, lengths;
  in >> spec.node >> spec.channels >> spec.width >> spec.patterns >> spec.length >> spec.capture >>
      ce >> seed >> mask >> lengths;
  spec.capture_ce = hex(ce);
  spec.seed = hex(seed);
  spec.misr_mask = hex(mask);
  for (const std::string& part : split(lengths, ',')) spec.lengths.push_back(std::stoi(part));
  return spec;
}

CoreModel make_core(const RunSpec& spec) {
  CoreModel core(spec.node, spec.channels, 1);
  for (int c = 0; c < spec.channels; ++c) core.set_chain_length(c, spec.lengths.at(c));
  return core;
}

// run: signature, windows, cycles, PRPG after the run and shifts, with preloaded chains,
// capture faults and an unknown channel
void command_run(std::istream& in) {
  RunSpec spec = read_spec(in);
  std::string preload, faults;
  int unknown = -1;
  in >> unknown >> preload >> faults;
  CoreModel core = make_core(spec);
  for (uint32_t word : hex_list(preload)) core.shift(word, low_mask(spec.channels));
  for (const std::string& fault : split(faults, ',')) {
    std::vector<std::string> fields = split(fault, ':');
    core.add_fault(std::stoi(fields.at(0)), std::stoi(fields.at(1)), std::stoi(fields.at(2)));
  }
  if (unknown >= 0) core.set_unknown_channel(unknown, spec.seed ^ 0x5A5Au);

  const NodeConfig node = spec.config();
  LbistSequence sequence(node, spec.channels, spec.patterns, spec.seed, spec.misr_mask);
  while (sequence.kind() != LbistSequence::DONE) sequence.step(0);
  int windows = 0;
  const uint32_t signature =
      cpn::lbist_run_core(core, node, spec.channels, spec.patterns, spec.seed, spec.misr_mask, &windows);
  std::printf("run %08x %d %" PRIu64 " %08x %" PRIu64 "\n", signature, windows,
              sequence.total_cycles(), sequence.prpg(), sequence.shifts());
}

// wrun: a run on a wrapped core under an instruction, with held inputs and the WBR
void command_wrun(std::istream& in) {
  RunSpec spec = read_spec(in);
  std::string inputs, wbr, preload;
  int instruction = 0;
  in >> instruction >> inputs >> wbr >> preload;
  CoreModel core = make_core(spec);
  const int internal = spec.channels - cpn::WRAP_WBR_CHAINS;
  for (uint32_t word : hex_list(preload)) core.shift(word, low_mask(internal));
  cpn::LbistWrap wrap;
  wrap.wrapped = true;
  wrap.instruction = instruction;
  wrap.internal_chains = internal;
  wrap.core_in = hex(inputs);
  const uint32_t cells = hex(wbr);
  for (int i = 0; i < cpn::WRAP_CELLS; ++i) wrap.wbr.push_back((cells >> i) & 1);
  const uint32_t signature = cpn::lbist_run_core(core, spec.config(), spec.channels, spec.patterns, spec.seed,
                                                 spec.misr_mask, nullptr, &wrap);
  uint32_t after = 0;
  for (int i = 0; i < cpn::WRAP_CELLS; ++i) after |= static_cast<uint32_t>(wrap.wbr[i]) << i;
  std::printf("wrun %08x %04x\n", signature, after);
}

// wseq: CONFIGs on a bench of wrapped nodes, with forced WIRs, sticky clears and resets.
// Prints for each step whether it was applied, whether an instruction changed, every
// node's loaded instruction and the wrapper-error flags.
void command_wseq(std::istream& in) {
  int nodes = 4;
  std::string mask, step;
  in >> nodes >> mask;
  cpn::ScanBench bench(nodes, 32, 8, 8, [](const std::string&) {});
  bench.set_wrapped(hex(mask));
  std::string line = "wseq";
  while (in >> step) {
    std::vector<std::string> fields = split(step, ':');
    bool applied = true;
    if (fields.at(0) == "c") {
      std::vector<uint32_t> words;
      for (const std::string& word : split(fields.at(1), ',')) words.push_back(hex(word));
      applied = bench.accept_config(words);
    } else if (fields.at(0) == "f") {
      bench.set_wrapper_wir(std::stoi(fields.at(1)), std::stoi(fields.at(2)));
    } else if (fields.at(0) == "x") {
      bench.clear_sticky();
    } else if (fields.at(0) == "r") {
      bench.reset();
    }
    char item[64];
    std::snprintf(item, sizeof item, " %c:%d:", applied ? 'A' : 'R',
                  applied && fields.at(0) == "c" && bench.config_changed_instruction() ? 1 : 0);
    line += item;
    for (int k = 0; k < nodes; ++k) line += "0123456789abcdef"[bench.loaded_instruction(k) & 0xF];
    std::snprintf(item, sizeof item, ":%" PRIx64, bench.wrapper_error());
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// ---------------------------------------------------------------------------
// Wrapped hosts at the pins
// ---------------------------------------------------------------------------

// The testbench wrapper at the pins, written from the tables of Core wrapper
struct PinWrapper {
  int wir = 0, wir_shift = 0;
  int wby = 0;
  uint8_t s[cpn::WRAP_CELLS] = {};
  uint8_t u[cpn::WRAP_CELLS] = {};
  int internal = 6;

  void reset() {
    wir = 0;
    wir_shift = 0;
    for (int i = 0; i < cpn::WRAP_CELLS; ++i)
      u[i] = i < 8 ? (0x5A >> i) & 1 : (0x13 >> (i - 8)) & 1;
  }
  int op() const { return wir <= 7 ? wir : 0; }
  bool serial() const { return op() >= 1 && op() <= 3; }
  bool parallel() const { return op() == 6 || op() == 7; }
  bool test() const { return serial() || parallel(); }
  uint32_t u_in() const {
    uint32_t v = 0;
    for (int i = 0; i < 8; ++i) v |= static_cast<uint32_t>(u[i]) << i;
    return v;
  }
  uint32_t u_out() const {
    uint32_t v = 0;
    for (int o = 0; o < 5; ++o) v |= static_cast<uint32_t>(u[8 + o]) << o;
    return v;
  }
  uint32_t core_in(uint32_t func_in) const {
    switch (op()) {
      case 0: case 1: return func_in & 0xFF;
      case 2: case 5: case 6: return 0x5A;
      default: return u_in();
    }
  }
  uint32_t func_out(uint32_t core_out) const {
    switch (op()) {
      case 0: case 1: return core_out & 0x1F;
      case 2: case 4: case 6: return u_out();
      default: return 0x13;
    }
  }
  bool core_shift(bool wp_shift) const { return (op() == 0 || op() == 4 || op() == 5 || op() == 7) && wp_shift; }
  bool core_capture(bool wp_capture) const { return (op() == 0 || op() == 3 || op() == 4 || op() == 5 || op() == 7) && wp_capture; }
  // Chain 0 holds cells 0 to 6, chain 1 cells 7 to 12
  uint32_t wbr_so() const { return parallel() ? (static_cast<uint32_t>(s[0]) << internal) | (static_cast<uint32_t>(s[7]) << (internal + 1)) : 0; }
  bool wso(bool select_wir) const { return select_wir ? wir_shift & 1 : serial() ? s[0] : wby; }

  void edge(bool wsi, bool select_wir, bool shift_wr, bool capture_wr, bool update_wr, uint32_t wp_si,
            bool wp_shift, uint32_t wp_ce, uint32_t func_in, uint32_t core_out) {
    if (select_wir) {
      if (capture_wr) wir_shift = wir;
      if (shift_wr) wir_shift = (wir_shift >> 1) | (wsi ? 8 : 0);
      if (update_wr) wir = wir_shift;
      return;
    }
    if (!serial()) {
      if (shift_wr) wby = wsi;
      if (capture_wr) wby = 0;
    }
    if (serial() && shift_wr) {
      for (int i = 0; i + 1 < cpn::WRAP_CELLS; ++i) s[i] = s[i + 1];
      s[cpn::WRAP_CELLS - 1] = wsi;
    }
    if (parallel() && wp_shift) {
      const int bounds[2][2] = {{0, 7}, {7, 13}};
      for (int c = 0; c < 2; ++c) {
        if (!((wp_ce >> (internal + c)) & 1)) continue;
        for (int i = bounds[c][0]; i + 1 < bounds[c][1]; ++i) s[i] = s[i + 1];
        s[bounds[c][1] - 1] = (wp_si >> (internal + c)) & 1;
      }
    }
    if (test() && capture_wr) {
      const bool extest = op() == 1 || op() == 2 || op() == 6;
      for (int i = 0; i < 8; ++i) s[i] = extest ? (func_in >> i) & 1 : u[i];
      for (int o = 0; o < 5; ++o) s[8 + o] = (core_out >> o) & 1;
    }
    if (test() && update_wr)
      for (int i = 0; i < cpn::WRAP_CELLS; ++i) u[i] = s[i];
  }
};

struct HostDrive {
  bool set = false;
  bool wsi = false, select_wir = false, shift_wr = false, capture_wr = false, update_wr = false;
  uint32_t scan_in = 0;
  bool shift = false, capture = false;
  bool scan_in_low = false;  // a serial shift: scan_in goes low
  uint32_t ce = 0;
};

// Root and hosts that keep the specification's timing, cycle by cycle, around testbench
// wrappers at the pins, with the model checking every pin. mode 1 sets interconnect faults
// in the model only, 2 on both sides, 3 sends host 0's update_wr a cycle late, 4 the
// last node's WIR load a cycle late and 5 resumes the root four cycles early after an
// instruction change.
struct Flow {
  int nodes;
  uint64_t mask;
  int mode;
  int channels = 8, internal = 6, frame_bits = 128;
  std::vector<std::string> reports;
  cpn::ScanBench bench;
  cpn::PatternGen gen;
  std::mt19937_64 rng;
  std::vector<std::map<uint64_t, HostDrive>> drive;
  std::vector<cpn::InterconnectFault> faults;
  std::vector<int> order;
  uint64_t root = 10;
  uint64_t last_config_end = 0;
  uint64_t now = 0;  // next cycle to run
  std::vector<HostDrive> held;
  uint32_t driver = 0;
  bool toggle = false;  // the driver inverts every cycle

  Flow(int nodes_, uint64_t mask_, int seed, int mode_)
      : nodes(nodes_),
        mask(mask_),
        mode(mode_),
        bench(nodes_, 32, 8, 8, [this](const std::string& m) { reports.push_back(m); }),
        gen(nodes_, 8, static_cast<uint64_t>(seed) * 7 + 1),
        rng(static_cast<uint64_t>(seed)),
        drive(nodes_) {
    bench.set_wrapped(mask);
    gen.set_wrapped(mask);
    for (int k = 0; k < nodes; ++k)
      for (int c = 0; c < internal; ++c) {
        const int length = 3 + static_cast<int>(rng() % 6);
        bench.set_chain_length(k, c, length);
        gen.core(k).set_chain_length(c, length);
      }
    for (int k = 0; k < nodes; ++k)
      if ((mask >> k) & 1) order.push_back(k);
    if ((mode == 1 || mode == 2) && order.size() >= 3) {
      cpn::InterconnectFault stuck;
      stuck.kind = cpn::InterconnectFault::STUCK_1;
      stuck.node = order[0];
      stuck.bit = 1;
      cpn::InterconnectFault bridge;
      bridge.kind = cpn::InterconnectFault::BRIDGE;
      bridge.node = order[1];
      bridge.bit = 0;
      bridge.other_node = order.back();
      bridge.other_bit = 2;
      faults = {stuck, bridge};
      bench.set_interconnect_faults(faults);
    }
  }

  // Instruction of each active node; every other node inactive at WS_BYPASS
  void send_config(const std::map<int, int>& instructions, int capture) {
    std::vector<std::pair<int, NodeConfig>> records;
    int offset = 0;
    for (const auto& [k, instruction] : instructions) {
      NodeConfig record;
      record.active = true;
      record.instruction = instruction;
      const bool serial = cpn::wir_serial(instruction);
      record.channels = serial ? 1 : cpn::wir_parallel(instruction) || nodes <= 4 ? channels : 4;
      record.length = serial ? cpn::WRAP_CELLS : 9;
      record.capture = capture;
      record.capture_ce_mask = 0xFF;
      record.compare = true;
      record.slot_offset = offset;
      offset += record.slot_bits();
      records.push_back({k, record});
    }
    const int frames = nodes > 4 ? nodes : 16;
    std::vector<uint32_t> payload = cpn::config_payload(frames, frame_bits, true, records);
    std::vector<int> before(nodes), after(nodes, 0);
    for (int k = 0; k < nodes; ++k) before[k] = bench.loaded_instruction(k);
    for (const auto& [k, instruction] : instructions) after[k] = instruction;
    if (!bench.accept_config(payload)) {
      reports.push_back("config refused: " + bench.config_refusal());
      return;
    }
    cpn::NetConfig next;
    next.frames = frames;
    next.frame_bits = frame_bits;
    next.node.assign(nodes, NodeConfig());
    for (const auto& [k, record] : records) next.node[k] = record;
    gen.set_config(next);
    root += payload.size();  // the records go down the chain
    const uint64_t end = root;
    bool changed = false;
    for (int k = 0; k < nodes; ++k) {
      if (after[k] == before[k]) continue;
      changed = true;
      const uint64_t late = mode == 4 && k == nodes - 1 ? 1 : 0;
      for (int step = 0; step < cpn::WIR_LOAD_LENGTH; ++step) {
        HostDrive& d = drive[k][end + k + 3 + step + late];
        d.set = true;
        d.select_wir = true;
        d.capture_wr = step == 0;
        d.shift_wr = step >= 1 && step <= 4;
        d.update_wr = step == 5;
        d.wsi = d.shift_wr && ((after[k] >> (step - 1)) & 1);
      }
    }
    root = end + (changed ? (mode == 5 ? 5 : 9) : 1);
    last_config_end = end;
  }

  void send_pattern() {
    const cpn::NetConfig& config = bench.config();
    const int frames = config.frames;
    const std::vector<uint32_t> words = gen.pattern();
    bench.accept_stream(words);
    bool test = false;
    int max_capture = 0;
    for (int k = 0; k < nodes; ++k) {
      const NodeConfig& node = config.node[k];
      if (!node.active) continue;
      test = test || cpn::wir_test(node.instruction);
      max_capture = std::max(max_capture, node.capture);
      const bool serial = cpn::wir_serial(node.instruction);
      for (int f = frames - node.length; f < frames; ++f) {
        // The host shifts when the word that completes its slot has reached it
        const uint64_t first_bit = static_cast<uint64_t>(f) * frame_bits + node.slot_offset;
        const uint64_t last_word = (first_bit + node.slot_bits() - 1) / 32;
        HostDrive& d = drive[k][root + last_word + k + 3];
        d.set = true;
        uint32_t bits = 0;
        for (int c = 0; c < node.channels; ++c)
          bits |= ((words[(first_bit + c) / 32] >> ((first_bit + c) % 32)) & 1) << c;
        if (serial) {
          d.shift_wr = true;
          d.wsi = bits & 1;
          d.scan_in_low = true;
        } else {
          d.shift = true;
          d.scan_in = bits;
          d.ce = low_mask(node.channels);
        }
      }
    }
    const uint64_t marker = root + words.size();
    for (int k = 0; k < nodes; ++k) {
      const NodeConfig& node = config.node[k];
      if (!node.active) continue;
      if (cpn::wir_test(node.instruction)) {
        HostDrive& update = drive[k][marker + nodes + 2 + (mode == 3 && k == 0 ? 1 : 0)];
        update.set = true;
        update.update_wr = true;
        for (int i = 0; i < node.capture - 1; ++i) {
          HostDrive& d = drive[k][marker + nodes + 3 + i];
          d.set = true;
          d.capture_wr = i == 0;
          d.capture = true;
          d.ce = node.capture_ce_mask;
        }
      } else {
        for (int i = 0; i < node.capture; ++i) {
          HostDrive& d = drive[k][marker + k + 3 + i];
          d.set = true;
          d.capture = true;
          d.ce = node.capture_ce_mask;
        }
      }
    }
    root = marker + max_capture + cpn::CAPTURE_MARGIN + (test ? nodes - 1 : 0) + 1;
  }

  // A logic BIST run of the hosts given; returns false if the model refused it
  bool send_lbist(const std::vector<cpn::LbistRecord>& records, int patterns) {
    cpn::ScanBench::LbistVerdict verdict = bench.accept_lbist(cpn::lbist_payload(patterns, records), root);
    if (verdict.refused) return false;
    const cpn::NetConfig& config = bench.config();
    uint64_t last = root;
    for (const cpn::LbistRecord& record : records) {
      const int k = record.host;
      LbistSequence sequence(config.node[k], channels, patterns, record.seed, record.misr_mask);
      uint64_t cycle = root + k + cpn::LBIST_START_DELAY;
      uint32_t held = 0;
      while (sequence.kind() != LbistSequence::DONE) {
        HostDrive& d = drive[k][cycle];
        d.set = true;
        d.shift = sequence.kind() == LbistSequence::SHIFT;
        d.capture = sequence.kind() == LbistSequence::CAPTURE;
        d.scan_in = d.shift ? sequence.scan_in() : held;
        d.ce = sequence.ce();
        if (d.shift) held = d.scan_in;
        sequence.step(0);
        ++cycle;
      }
      last = std::max(last, cycle);
    }
    root = last + 1;
    return true;
  }

  // Every cycle up to the end of what was sent: hosts hold wsi and scan_in between shifts
  void run(std::vector<PinWrapper>& wrappers) { run_until(wrappers, root + nodes + 40); }

  void run_until(std::vector<PinWrapper>& wrappers, uint64_t end) {
    held.resize(nodes);
    for (uint64_t cycle = now; cycle < end; ++cycle) {
      if (toggle) driver ^= 0x1F;
      bench.set_driver(driver);
      std::vector<HostDrive> now(nodes);
      for (int k = 0; k < nodes; ++k) {
        auto it = drive[k].find(cycle);
        HostDrive d = it == drive[k].end() ? HostDrive() : it->second;
        if (!d.shift_wr) d.wsi = held[k].wsi;
        if (!d.shift && !d.scan_in_low) d.scan_in = held[k].scan_in;
        held[k].wsi = d.wsi;
        held[k].scan_in = d.scan_in;
        now[k] = d;
      }

      // Interconnect before the edge
      std::vector<uint32_t> out(nodes, 0), func_in(nodes, 0);
      const std::vector<cpn::InterconnectFault> pin_faults =
          mode == 2 ? faults : std::vector<cpn::InterconnectFault>();
      for (int pass = 0; pass < nodes + 2; ++pass) {
        for (int k : order) {
          const uint32_t core_in = wrappers[k].core_in(func_in[k]);
          out[k] = wrappers[k].func_out(cpn::wrap_core_out(core_in, bench.core_state(k)));
        }
        func_in = cpn::interconnect_inputs(mask, out, driver, pin_faults);
      }
      for (int k = 0; k < nodes; ++k) {
        const HostDrive& d = now[k];
        PinWrapper& w = wrappers[k];
        const bool wrapped = (mask >> k) & 1;
        bench.wsp_pins(k, d.wsi, d.select_wir, d.shift_wr, d.capture_wr, d.update_wr,
                       wrapped && w.wso(d.select_wir), cycle);
        if (!wrapped) {
          bench.pins(k, d.scan_in, d.shift, d.capture, d.ce, cycle);
          continue;
        }
        const uint32_t core_in = w.core_in(func_in[k]);
        const uint32_t core_out = cpn::wrap_core_out(core_in, bench.core_state(k));
        const bool core_shift = w.core_shift(d.shift);
        const bool core_capture = w.core_capture(d.capture);
        const uint32_t core_ce = (core_shift || core_capture) ? d.ce & low_mask(internal) : 0;
        bench.core_pins(k, d.scan_in & low_mask(internal), core_shift, core_capture, core_ce, cycle);
        bench.core_io(k, core_in, cycle);
        bench.func_pins(k, func_in[k], w.func_out(core_out), cycle);
        bench.pins(k, d.scan_in, d.shift, d.capture, d.ce, cycle);
        w.edge(d.wsi, d.select_wir, d.shift_wr, d.capture_wr, d.update_wr, d.scan_in, d.shift, d.ce, func_in[k],
               core_out);
      }
    }
    now = end;
    root = std::max(root, end);
  }

  // rst_n in the cycle reached: the network and every wrapper reset, what was sent is lost,
  // and the root is free in the next cycle
  void reset(std::vector<PinWrapper>& wrappers) {
    for (auto& schedule : drive) schedule.erase(schedule.lower_bound(now), schedule.end());
    for (PinWrapper& w : wrappers) w.reset();
    held.assign(nodes, HostDrive());
    bench.reset();
    cpn::NetConfig reset_config;
    reset_config.frame_bits = 32;
    reset_config.node.assign(nodes, NodeConfig());
    gen.set_config(reset_config);
    gen.sync(bench);
    root = now;
  }

  // Pin wrappers and cores that differ from the model's, or from its mirror of the pins, at
  // the end
  int differ(const std::vector<PinWrapper>& wrappers) const {
    int count = 0;
    for (int k : order) {
      const cpn::WrapperState& model = bench.wrapper(k);
      const cpn::WrapperState& mirror = bench.pin_wrapper(k);
      for (int i = 0; i < cpn::WRAP_CELLS; ++i)
        count += (model.shift[i] != wrappers[k].s[i]) + (model.update[i] != wrappers[k].u[i]) +
                 (mirror.shift[i] != wrappers[k].s[i]) + (mirror.update[i] != wrappers[k].u[i]);
      count += model.wir != wrappers[k].wir;
      for (int c = 0; c < internal; ++c) count += bench.model_core(k).chain(c) != bench.pin_core(k).chain(c);
    }
    return count;
  }

  std::string summary(const std::vector<PinWrapper>& wrappers) const {
    // Idle here means every shift, window and run seen; failure logs and results have no
    // egress port to go to
    const bool idle = bench.pending_text().find("pending") == std::string::npos &&
                      bench.lbist_state() != cpn::ScanBench::LbistState::RUNNING;
    char item[200];
    std::snprintf(item, sizeof item,
                  " reports %zu idle %d loads %" PRIu64 " serial %" PRIu64 " updates %" PRIu64
                  " differ %d failing %zu",
                  reports.size(), idle ? 1 : 0, bench.wir_loads_seen(), bench.serial_shifts_seen(),
                  bench.updates_seen(), differ(wrappers), bench.failing_shift_list().size());
    std::string text = item;
    for (size_t r = 0; r < reports.size() && r < 5; ++r) text += " | " + reports[r];
    return text;
  }

  std::vector<PinWrapper> wrappers() const {
    std::vector<PinWrapper> list(nodes);
    for (PinWrapper& w : list) {
      w.internal = internal;
      w.reset();
    }
    return list;
  }
};

// wflow: CONFIGs and patterns under every class of instruction, mixed wrapped and bare
// hosts; with 64 nodes the wrapped ones and node 3
void command_wflow(std::istream& in) {
  int nodes = 4, seed = 1, mode = 0;
  std::string mask_text;
  in >> nodes >> mask_text >> seed >> mode;
  Flow flow(nodes, std::stoull(mask_text, nullptr, 16), seed, mode);
  std::vector<PinWrapper> wrappers = flow.wrappers();
  auto pick = [&](int wrapped_instruction, int other) {
    std::map<int, int> chosen;
    for (int k = 0; k < std::min(nodes, 4); ++k) chosen[k] = (flow.mask >> k) & 1 ? wrapped_instruction : other;
    for (int k : flow.order) chosen[k] = wrapped_instruction;
    return chosen;
  };
  if (nodes == 4) {
    flow.send_config({{0, cpn::WP_INTEST}, {1, cpn::WS_EXTEST}, {2, cpn::WS_BYPASS}, {3, cpn::WS_INTEST}}, 3);
    flow.send_pattern();
    flow.send_pattern();

    // rst_n in the middle of a pattern under test instructions, then the same again at once
    const uint64_t start = flow.root;
    flow.send_pattern();
    flow.run_until(wrappers, start + (flow.root - start) / 2);
    flow.reset(wrappers);
    flow.send_config({{0, cpn::WP_INTEST}, {1, cpn::WS_EXTEST}, {2, cpn::WS_BYPASS}, {3, cpn::WS_INTEST}}, 3);
    flow.send_pattern();
    flow.send_config({{0, cpn::WP_EXTEST}, {1, cpn::WS_CLAMP}, {2, cpn::WS_BYPASS}, {3, cpn::WP_INTEST}}, 2);
    flow.send_pattern();
    flow.send_pattern();
    flow.send_config({{0, cpn::WS_PRELOAD}, {1, cpn::WS_SAFE}, {2, cpn::WS_BYPASS}, {3, cpn::WP_EXTEST}}, 2);
    flow.send_pattern();
    flow.send_config({{0, cpn::WS_CLAMP}, {1, cpn::WS_SAFE}, {2, cpn::WS_BYPASS}, {3, cpn::WP_EXTEST}}, 2);
    flow.send_config({{0, cpn::WS_PRELOAD}, {1, cpn::WS_SAFE}, {2, cpn::WS_BYPASS}, {3, cpn::WP_EXTEST}}, 2);
    flow.send_pattern();
    flow.send_config({{0, cpn::WS_BYPASS}, {1, cpn::WS_BYPASS}, {2, cpn::WS_BYPASS}, {3, cpn::WS_BYPASS}}, 2);
    flow.send_pattern();
    flow.send_pattern();
  } else {
    flow.send_config(pick(cpn::WS_EXTEST, cpn::WS_BYPASS), 2);
    flow.send_pattern();
    flow.send_pattern();
    std::map<int, int> mixed = pick(cpn::WS_EXTEST, cpn::WS_BYPASS);
    mixed[flow.order.front()] = cpn::WP_EXTEST;
    mixed[flow.order.back()] = cpn::WS_INTEST;
    flow.send_config(mixed, 3);
    flow.send_pattern();
    flow.send_config(pick(cpn::WS_BYPASS, cpn::WS_BYPASS), 2);
    flow.send_pattern();
    flow.send_pattern();
  }

  // A wrapper left in another instruction while the network is idle, which the next load
  // reads back
  flow.run(wrappers);
  const int forced = flow.order[1];
  wrappers[forced].wir = cpn::WP_INTEST;
  flow.bench.set_wrapper_wir(forced, cpn::WP_INTEST);

  // A logic BIST run right behind an instruction change
  flow.send_config(pick(cpn::WS_SAFE, cpn::WS_BYPASS), 2);
  std::vector<cpn::LbistRecord> records;
  for (const auto& [k, instruction] : pick(cpn::WS_SAFE, cpn::WS_BYPASS)) {
    cpn::LbistRecord record;
    record.host = k;
    record.seed = static_cast<uint32_t>(flow.rng()) | 1u;
    records.push_back(record);
  }
  const std::vector<uint32_t> joint = flow.bench.lbist_signatures(records, 2);
  for (size_t r = 0; r < records.size(); ++r) records[r].expected = joint[r];
  const bool accepted = flow.send_lbist(records, 2);
  flow.run(wrappers);
  int lbist_bad = accepted ? 0 : 1;
  for (size_t r = 0; r < records.size() && accepted; ++r) {
    const std::optional<cpn::LbistEntry> kept = flow.bench.lbist_kept(records[r].host);
    lbist_bad += !(kept && kept->pass && kept->signature == joint[r]);
  }
  std::printf("wflow lbist_bad %d wrapper_error %" PRIu64 "%s\n", lbist_bad, flow.bench.wrapper_error(),
              flow.summary(wrappers).c_str());
}

// wlbist: a logic BIST run of every host of a 4-node network with nodes 0, 1 and 3
// wrapped, under the instructions given (one per node) after a pattern, with the driver
// toggling wherever node 0 holds its inputs and outputs and captures none. Prints whether
// the run was accepted, for each host whether its kept signature equals the prediction of
// the whole run, whether that equals its own prediction and whether it passed, then the
// model's reports.
void command_wlbist(std::istream& in) {
  int seed = 1, patterns = 3;
  std::string list;
  in >> seed >> patterns >> list;
  Flow flow(4, 0xB, seed, 0);
  std::vector<PinWrapper> wrappers = flow.wrappers();
  std::map<int, int> instructions;
  std::vector<std::string> names = split(list, ',');
  for (int k = 0; k < 4; ++k) instructions[k] = std::stoi(names.at(k));
  flow.toggle = instructions[0] == cpn::WS_CLAMP || instructions[0] == cpn::WS_SAFE ||
                instructions[0] == cpn::WP_INTEST;
  flow.send_config(instructions, 2);
  flow.send_pattern();
  std::vector<cpn::LbistRecord> records;
  for (int k = 0; k < 4; ++k) {
    cpn::LbistRecord record;
    record.host = k;
    record.seed = static_cast<uint32_t>(flow.rng()) | 1u;
    record.misr_mask = 0xFFFFFFFFu;
    records.push_back(record);
  }
  // Predict once the pattern before the run is in the model
  const std::vector<uint32_t> joint = flow.bench.lbist_signatures(records, patterns);
  std::vector<uint32_t> single;
  for (const cpn::LbistRecord& record : records)
    single.push_back(flow.bench.lbist_signature(record.host, patterns, record.seed, record.misr_mask));
  for (size_t r = 0; r < records.size(); ++r) records[r].expected = joint[r];
  const bool accepted = flow.send_lbist(records, patterns);
  flow.run(wrappers);
  std::string text = "wlbist";
  text += accepted ? " accepted" : " refused";
  for (size_t r = 0; r < records.size() && accepted; ++r) {
    const std::optional<cpn::LbistEntry> kept = flow.bench.lbist_kept(records[r].host);
    char item[64];
    std::snprintf(item, sizeof item, " %d:%d%d%d", records[r].host, kept && kept->signature == joint[r] ? 1 : 0,
                  joint[r] == single[r] ? 1 : 0, kept && kept->pass ? 1 : 0);
    text += item;
  }
  text += flow.summary(wrappers);
  std::printf("%s\n", text.c_str());
}

// pins: every cycle of the sequence as kind, scan_in, ce and whether it is sampled
void command_pins(std::istream& in) {
  RunSpec spec = read_spec(in);
  CoreModel core = make_core(spec);
  LbistSequence sequence(spec.config(), spec.channels, spec.patterns, spec.seed, spec.misr_mask);
  std::string line = "pins";
  char item[40];
  while (sequence.kind() != LbistSequence::DONE) {
    const LbistSequence::Kind kind = sequence.kind();
    const char letter = kind == LbistSequence::SHIFT ? 'S' : kind == LbistSequence::CAPTURE ? 'C' : 'I';
    std::snprintf(item, sizeof item, " %c:%08x:%08x:%d:%d", letter, sequence.scan_in(), sequence.ce(),
                  sequence.sampled() ? 1 : 0, sequence.phase());
    line += item;
    if (kind == LbistSequence::SHIFT) {
      const uint32_t scan_in = sequence.scan_in();
      const uint32_t ce = sequence.ce();
      sequence.step(core.scan_out());
      core.shift(scan_in, ce);
    } else {
      if (kind == LbistSequence::CAPTURE) core.capture(sequence.ce());
      sequence.step(0);
    }
  }
  std::printf("%s\n", line.c_str());
}

// bench: the network model's signature after a CONFIG, and the kept result after its
// pin-side run is driven with the sequence's own pins, up to an abort before run cycle
// abort when that is not negative
void command_bench(std::istream& in) {
  int nodes = 1;
  int64_t abort = -1;
  std::string expected;
  in >> nodes;
  RunSpec spec = read_spec(in);
  in >> expected >> abort;
  int reports = 0;
  cpn::ScanBench bench(nodes, 32, spec.channels, 4, [&reports](const std::string& message) {
    ++reports;
    std::fprintf(stderr, "bench: %s\n", message.c_str());
  });
  for (int c = 0; c < spec.channels; ++c) bench.set_chain_length(spec.node, c, spec.lengths.at(c));
  const NodeConfig node = spec.config();
  bench.accept_config(cpn::config_payload(spec.length, 32, true, {{spec.node, node}}));
  const uint32_t signature = bench.lbist_signature(spec.node, spec.patterns, spec.seed, spec.misr_mask);

  cpn::LbistRecord record;
  record.host = spec.node;
  record.seed = spec.seed;
  record.misr_mask = spec.misr_mask;
  record.expected = hex(expected);
  const cpn::ScanBench::LbistVerdict verdict =
      bench.accept_lbist(cpn::lbist_payload(spec.patterns, {record}), 10);
  LbistSequence sequence(node, spec.channels, spec.patterns, spec.seed, spec.misr_mask);
  uint64_t cycle = 100;
  uint32_t held = 0;
  while (sequence.kind() != LbistSequence::DONE) {
    if (abort >= 0 && sequence.cycle() == static_cast<uint64_t>(abort)) {
      bench.abort_pattern();
      break;
    }
    const LbistSequence::Kind kind = sequence.kind();
    const uint32_t scan_in = sequence.scan_in();
    const uint32_t ce = sequence.ce();
    sequence.step(0);
    bench.pins(spec.node, scan_in, kind == LbistSequence::SHIFT, kind == LbistSequence::CAPTURE, ce,
               cycle++);
    held = scan_in;
  }

  // Hold the pins quiet until the host has ended its run
  for (int i = 0; i < 8 && !bench.lbist_kept(spec.node); ++i)
    bench.pins(spec.node, held, false, false, 0, cycle++);
  const auto kept = bench.lbist_kept(spec.node);
  std::printf("bench %08x %d %d %d %d %u %08x %d\n", signature, verdict.refused ? 1 : 0,
              kept ? 1 : 0, kept && kept->pass ? 1 : 0, kept && kept->aborted ? 1 : 0,
              kept ? kept->patterns : 0u, kept ? kept->signature : 0u, reports);
}

// payload: the LBIST payload of N and records host:seed:mask:expected
void command_payload(std::istream& in) {
  int patterns = 0;
  std::string records, high;
  in >> patterns >> records >> high;
  std::vector<cpn::LbistRecord> list;
  for (const std::string& text : split(records, ',')) {
    std::vector<std::string> fields = split(text, ':');
    cpn::LbistRecord record;
    record.host = std::stoi(fields.at(0));
    record.seed = hex(fields.at(1));
    record.misr_mask = hex(fields.at(2));
    record.expected = hex(fields.at(3));
    list.push_back(record);
  }
  std::string line = "payload";
  char item[16];
  for (uint32_t word : cpn::lbist_payload(patterns, list, hex(high))) {
    std::snprintf(item, sizeof item, " %08x", word);
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// parse: N, map, the two rule flags and the records the root reads from a payload
void command_parse(std::istream& in) {
  std::string words;
  in >> words;
  const cpn::LbistPayload parsed = cpn::parse_lbist_payload(hex_list(words));
  std::printf("parse %d %016" PRIx64 " %d %d", parsed.patterns, parsed.map, parsed.length_ok ? 1 : 0,
              parsed.seeds_ok ? 1 : 0);
  for (const cpn::LbistRecord& record : parsed.records)
    std::printf(" %d:%08x:%08x:%08x", record.host, record.seed, record.misr_mask, record.expected);
  std::printf("\n");
}

// result: the LBIST_RESULT payload of entries host:pass:aborted:patterns:signature
void command_result(std::istream& in) {
  int resend = 0;
  std::string entries;
  in >> resend >> entries;
  cpn::LbistResult result;
  result.resend = resend != 0;
  for (const std::string& text : split(entries, ',')) {
    std::vector<std::string> fields = split(text, ':');
    cpn::LbistEntry entry;
    entry.host = std::stoi(fields.at(0));
    entry.pass = std::stoi(fields.at(1)) != 0;
    entry.aborted = std::stoi(fields.at(2)) != 0;
    entry.patterns = static_cast<uint32_t>(std::stoul(fields.at(3)));
    entry.signature = hex(fields.at(4));
    result.entries.push_back(entry);
  }
  std::string line = "result";
  char item[16];
  for (uint32_t word : cpn::encode_lbist_result(result)) {
    std::snprintf(item, sizeof item, " %08x", word);
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// decode: the fields the testbench reads from an LBIST_RESULT payload, and whether it
// found a format fault
void command_decode(std::istream& in) {
  std::string words;
  in >> words;
  const cpn::LbistResult result = cpn::decode_lbist_result(hex_list(words));
  std::printf("decode %d %d", result.resend ? 1 : 0, result.problem.empty() ? 0 : 1);
  for (const cpn::LbistEntry& entry : result.entries)
    std::printf(" %d:%d:%d:%u:%08x", entry.host, entry.pass ? 1 : 0, entry.aborted ? 1 : 0,
                entry.patterns, entry.signature);
  std::printf("\n");
}

// Test compression

// cexpand: scan_in of every shift from the inputs of each used frame
void command_cexpand(std::istream& in) {
  int inputs = 1, length = 1, channels = 32;
  std::string words;
  in >> inputs >> length >> channels >> words;
  std::string line = "cexpand";
  char item[16];
  for (uint32_t word : cpn::expand_inputs(inputs, length, channels, hex_list(words))) {
    std::snprintf(item, sizeof item, " %08x", word);
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// cencode: inputs per used frame that place the care bits shift:channel:value, or none
void command_cencode(std::istream& in) {
  int inputs = 1, length = 1;
  uint64_t seed = 1;
  std::string cares;
  in >> inputs >> length >> seed >> cares;
  std::vector<cpn::CareBit> list;
  for (const std::string& text : split(cares, ',')) {
    std::vector<std::string> fields = split(text, ':');
    list.push_back({std::stoi(fields.at(0)), std::stoi(fields.at(1)), std::stoi(fields.at(2))});
  }
  std::mt19937_64 rng(seed);
  const auto solution = cpn::encode_cube(inputs, length, list, rng);
  if (!solution) {
    std::printf("cencode none\n");
    return;
  }
  std::string line = "cencode";
  char item[16];
  for (uint32_t word : *solution) {
    std::snprintf(item, sizeof item, " %x", word);
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// Node record node:active:compare:w:offset:L:C:ce:compressed:d
std::pair<int, NodeConfig> node_record(const std::string& text) {
  std::vector<std::string> fields = split(text, ':');
  NodeConfig node;
  node.active = std::stoi(fields.at(1)) != 0;
  node.compare = std::stoi(fields.at(2)) != 0;
  node.channels = std::stoi(fields.at(3));
  node.slot_offset = std::stoi(fields.at(4));
  node.length = std::stoi(fields.at(5));
  node.capture = std::stoi(fields.at(6));
  node.capture_ce_mask = hex(fields.at(7));
  node.compressed = std::stoi(fields.at(8)) != 0;
  node.inputs = std::stoi(fields.at(9));
  return {std::stoi(fields.at(0)), node};
}

// cconfig: CONFIG payload of records, and the slot size and warm-up of each
void command_cconfig(std::istream& in) {
  int frames = 1, frame_bits = 8, clear = 0;
  std::string records;
  in >> frames >> frame_bits >> clear >> records;
  std::vector<std::pair<int, NodeConfig>> list;
  for (const std::string& text : split(records, ',')) list.push_back(node_record(text));
  std::string line = "cconfig";
  char item[24];
  for (uint32_t word : cpn::config_payload(frames, frame_bits, clear != 0, list)) {
    std::snprintf(item, sizeof item, " %08x", word);
    line += item;
  }
  for (const auto& [node, record] : list) {
    std::snprintf(item, sizeof item, " %d/%d", record.slot_bits(), record.warmup());
    line += item;
  }
  std::printf("%s\n", line.c_str());
}

// Chain lengths node:channel:length
void set_lengths(const std::string& text, const std::function<void(int, int, int)>& set) {
  for (const std::string& item : split(text, ',')) {
    std::vector<std::string> fields = split(item, ':');
    set(std::stoi(fields.at(0)), std::stoi(fields.at(1)), std::stoi(fields.at(2)));
  }
}

// cgen: patterns of the generator under a CONFIG, with given inputs and compare bytes
// for the first pattern only
void command_cgen(std::istream& in) {
  int nodes = 1, channels = 32, count = 1;
  uint64_t seed = 1;
  double mismatch = 0.0, unmask = 0.0;
  std::string config, lengths, given_inputs, given_compare;
  in >> nodes >> channels >> seed >> config >> lengths >> given_inputs >> given_compare >> mismatch >>
      unmask >> count;
  cpn::ScanBench bench(nodes, 32, channels, 4, [](const std::string&) {});
  bench.accept_config(hex_list(config));
  cpn::PatternGen gen(nodes, channels, seed);
  gen.set_config(bench.config());
  set_lengths(lengths, [&gen](int node, int channel, int length) { gen.core(node).set_chain_length(channel, length); });
  for (const std::string& item : split(given_inputs, ';')) {
    std::vector<std::string> fields = split(item, '=');
    std::vector<uint32_t> list;
    for (const std::string& word : split(fields.at(1), '.')) list.push_back(hex(word));
    gen.set_compressed_inputs(std::stoi(fields.at(0)), list);
  }
  for (const std::string& item : split(given_compare, ';')) {
    std::vector<std::string> fields = split(item, '=');
    std::vector<std::pair<uint8_t, uint8_t>> list;
    for (const std::string& pair : split(fields.at(1), '.')) {
      std::vector<std::string> bytes = split(pair, '/');
      list.push_back({static_cast<uint8_t>(hex(bytes.at(0))), static_cast<uint8_t>(hex(bytes.at(1)))});
    }
    gen.set_compressed_compare(std::stoi(fields.at(0)), list);
  }
  std::string line = "cgen";
  for (int p = 0; p < count; ++p) {
    line += p ? " /" : "";
    for (uint32_t word : gen.pattern(mismatch, unmask)) {
      char item[16];
      std::snprintf(item, sizeof item, " %x", word);
      line += item;
    }
  }
  std::printf("%s\n", line.c_str());
}

// cbench: steps of CONFIG (C=words), pattern (P=words;abort;pins;fail_log), logic BIST
// run (L=N;node:seed:mask:expected,...) and reset (R) on the network model, whose pins
// are driven as the caller expects them. Pins of a pattern are
// node:scan_in.scan_in...:ce:C:capture_ce joined by '|'.
void command_cbench(std::istream& in) {
  int nodes = 1, channels = 32, log_depth = 4;
  std::string lengths;
  in >> nodes >> channels >> log_depth >> lengths;
  int reports = 0;
  cpn::ScanBench bench(nodes, 32, channels, log_depth, [&reports](const std::string& message) {
    ++reports;
    std::fprintf(stderr, "cbench: %s\n", message.c_str());
  });
  set_lengths(lengths, [&bench](int node, int channel, int length) { bench.set_chain_length(node, channel, length); });
  uint64_t cycle = 100;
  std::vector<uint32_t> held(nodes, 0);
  std::string passes;
  std::string step;
  while (in >> step) {
    if (step == "R") {
      // rst_n clears scan_in
      bench.reset();
      std::fill(held.begin(), held.end(), 0);
      continue;
    }
    const char kind = step.at(0);
    const std::string body = step.substr(2);
    if (kind == 'C') {
      if (!bench.accept_config(hex_list(body))) std::fprintf(stderr, "cbench: CONFIG refused\n"), ++reports;
      continue;
    }
    if (kind == 'P') {
      std::vector<std::string> parts = split(body, ';');
      std::vector<uint32_t> words = hex_list(parts.at(0));
      const int abort = std::stoi(parts.at(1));
      if (abort >= 0) words.resize(abort);
      if (!bench.accept_stream(words)) std::fprintf(stderr, "cbench: STREAM refused\n"), ++reports;
      if (abort >= 0) bench.abort_pattern();

      // Shifts of every node, node k one cycle after node k - 1, then the windows
      const uint64_t base = cycle;
      uint64_t window = base;
      struct Pins {
        int node;
        std::vector<uint32_t> scan_in;
        uint32_t ce;
        int capture;
        uint32_t capture_ce;
      };
      std::vector<Pins> list;
      for (const std::string& text : split(parts.at(2), '|')) {
        std::vector<std::string> fields = split(text, ':');
        Pins pins;
        pins.node = std::stoi(fields.at(0));
        for (const std::string& word : split(fields.at(1), '.')) pins.scan_in.push_back(hex(word));
        pins.ce = hex(fields.at(2));
        pins.capture = std::stoi(fields.at(3));
        pins.capture_ce = hex(fields.at(4));
        window = std::max<uint64_t>(window, base + pins.scan_in.size() + 2);
        list.push_back(pins);
      }
      for (const Pins& pins : list) {
        uint64_t at = base + pins.node;
        for (uint32_t word : pins.scan_in) {
          bench.pins(pins.node, word, true, false, pins.ce, at++);
          held[pins.node] = word;
        }
        at = window + pins.node;
        for (int i = 0; i < pins.capture; ++i) bench.pins(pins.node, held[pins.node], false, true, pins.capture_ce, at++);
        bench.pins(pins.node, held[pins.node], false, false, 0, at);
      }
      cycle = window + nodes + 40;
      if (parts.size() > 3 && parts[3] != "-") bench.on_fail_log(hex_list(parts[3]), 1024);
      continue;
    }
    if (kind == 'L') {
      std::vector<std::string> parts = split(body, ';');
      const int patterns = std::stoi(parts.at(0));
      std::vector<cpn::LbistRecord> records;
      for (const std::string& text : split(parts.at(1), ',')) {
        std::vector<std::string> fields = split(text, ':');
        cpn::LbistRecord record;
        record.host = std::stoi(fields.at(0));
        record.seed = hex(fields.at(1));
        record.misr_mask = hex(fields.at(2));
        record.expected = hex(fields.at(3));
        records.push_back(record);
      }
      const cpn::ScanBench::LbistVerdict verdict = bench.accept_lbist(cpn::lbist_payload(patterns, records), cycle);
      if (verdict.refused) std::fprintf(stderr, "cbench: LBIST refused: %s\n", verdict.reason.c_str()), ++reports;
      const uint64_t base = cycle + 10;
      uint64_t end = base;
      for (const cpn::LbistRecord& record : records) {
        const int k = record.host;
        LbistSequence sequence(bench.config().node[k], channels, patterns, record.seed, record.misr_mask);
        uint64_t at = base + k;
        while (sequence.kind() != LbistSequence::DONE) {
          const LbistSequence::Kind now = sequence.kind();
          const uint32_t scan_in = sequence.scan_in();
          const uint32_t ce = sequence.ce();
          sequence.step(0);
          bench.pins(k, scan_in, now == LbistSequence::SHIFT, now == LbistSequence::CAPTURE, ce, at++);
          held[k] = scan_in;
        }
        for (int i = 0; i < 8 && !(bench.lbist_kept(k) && bench.lbist_state() != cpn::ScanBench::LbistState::RUNNING); ++i)
          bench.pins(k, held[k], false, false, 0, at++);
        end = std::max(end, at);
      }
      cycle = end + 40;
      cpn::LbistResult result;
      for (const cpn::LbistRecord& record : records) {
        const auto kept = bench.lbist_kept(record.host);
        if (kept) result.entries.push_back(*kept);
        passes += (passes.empty() ? "" : ",") + std::to_string(record.host) + ":" + (kept && kept->pass ? "1" : "0");
      }
      bench.on_lbist_result(cpn::encode_lbist_result(result), true, cycle);
      cycle += 10;
      continue;
    }
    std::fprintf(stderr, "cbench: unknown step %s\n", step.c_str());
    ++reports;
  }

  // Loaded chains of every node and channel as cell strings
  std::string chains;
  for (int k = 0; k < nodes; ++k) {
    for (int c = 0; c < channels; ++c) {
      const std::vector<uint8_t> cells = bench.loaded_chain(k, c);
      if (cells.empty()) continue;
      chains += (chains.empty() ? "" : ",") + std::to_string(k) + "." + std::to_string(c) + "=";
      for (uint8_t cell : cells) chains += static_cast<char>('0' + cell);
    }
  }
  std::printf("cbench %d %016" PRIx64 " %d %s %s\n", reports, bench.sticky(), bench.idle() ? 1 : 0,
              passes.empty() ? "-" : passes.c_str(), chains.empty() ? "-" : chains.c_str());
}

}  // namespace

int main() {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string command;
    if (!(in >> command)) continue;
    try {
      if (command == "taps") {
        std::printf("taps");
        for (int c = 0; c < 32; ++c) std::printf(" %08x", cpn::lbist_taps(c));
        std::printf("\n");
      } else if (command == "prpg") {
        std::string seed;
        int count = 0;
        in >> seed >> count;
        uint32_t state = hex(seed);
        std::printf("prpg %08x", state);
        for (int i = 0; i < count; ++i) {
          state = cpn::lbist_prpg_step(state);
          std::printf(" %08x", state);
        }
        std::printf("\n");
      } else if (command == "phase") {
        std::string state;
        int channels = 32;
        in >> state >> channels;
        std::printf("phase %08x\n", cpn::lbist_phase_shifter(hex(state), channels));
      } else if (command == "misr") {
        std::string misr, sample;
        in >> misr >> sample;
        std::printf("misr %08x\n", cpn::lbist_misr_step(hex(misr), hex(sample)));
      } else if (command == "cycles") {
        int patterns = 0, length = 0, capture = 0;
        in >> patterns >> length >> capture;
        std::printf("cycles %" PRIu64 "\n", cpn::lbist_run_cycles(patterns, length, capture));
      } else if (command == "run") {
        command_run(in);
      } else if (command == "wlbist") {
        command_wlbist(in);
      } else if (command == "wflow") {
        command_wflow(in);
      } else if (command == "wseq") {
        command_wseq(in);
      } else if (command == "wrun") {
        command_wrun(in);
      } else if (command == "pins") {
        command_pins(in);
      } else if (command == "bench") {
        command_bench(in);
      } else if (command == "payload") {
        command_payload(in);
      } else if (command == "parse") {
        command_parse(in);
      } else if (command == "result") {
        command_result(in);
      } else if (command == "decode") {
        command_decode(in);
      } else if (command == "cstep") {
        std::string state, inputs;
        int inputs_log2 = 0;
        in >> state >> inputs >> inputs_log2;
        std::printf("cstep %08x\n", cpn::decompress_step(hex(state), hex(inputs), inputs_log2));
      } else if (command == "compact") {
        std::string sample;
        in >> sample;
        std::printf("compact %02x\n", cpn::compact(hex(sample)));
      } else if (command == "cexpand") {
        command_cexpand(in);
      } else if (command == "cencode") {
        command_cencode(in);
      } else if (command == "cconfig") {
        command_cconfig(in);
      } else if (command == "cgen") {
        command_cgen(in);
      } else if (command == "cbench") {
        command_cbench(in);
      } else {
        std::printf("error unknown command %s\n", command.c_str());
      }
    } catch (const std::exception& error) {
      std::printf("error %s: %s\n", command.c_str(), error.what());
    }
    std::fflush(stdout);
  }
  return 0;
}
