// Logic BIST and compression model driver for the Python cross-check

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <iostream>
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
