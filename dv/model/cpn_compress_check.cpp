// Test compression model checks

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <random>
#include <string>
#include <vector>

#include "cpn_compress.h"
#include "cpn_scan_model.h"

namespace {

using cpn::CareBit;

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
    std::printf("%s compress_model.%s (%d of %d checks failed, %.2f CPU s)\n", failures_ ? "FAIL" : "PASS", name_,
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

// scan_in bit of every care bit, expanded one used frame at a time
std::vector<int> placed(int inputs, int length, const std::vector<uint32_t>& frames, const std::vector<CareBit>& cares) {
  const int inputs_log2 = cpn::compress_inputs_log2(inputs);
  const int warmup = cpn::compress_warmup(inputs);
  std::vector<uint32_t> states;
  uint32_t state = 0;
  for (int u = 0; u < warmup + length; ++u) {
    state = cpn::decompress_step(state, frames[u], inputs_log2);
    if (u >= warmup) states.push_back(state);
  }
  std::vector<int> bits;
  for (const CareBit& care : cares) bits.push_back(cpn::phase_bit(states[care.shift], care.channel));
  return bits;
}

// Whether the care bits have a solution, by dense elimination over the responses to
// single input bits
bool solvable(int inputs, int length, const std::vector<CareBit>& cares) {
  const int frames = cpn::compress_warmup(inputs) + length;
  const int variables = frames * inputs;
  std::vector<std::vector<uint8_t>> rows(cares.size(), std::vector<uint8_t>(variables + 1, 0));
  for (int v = 0; v < variables; ++v) {
    std::vector<uint32_t> unit(frames, 0);
    unit[v / inputs] = 1u << (v % inputs);
    const std::vector<int> bits = placed(inputs, length, unit, cares);
    for (size_t r = 0; r < cares.size(); ++r) rows[r][v] = static_cast<uint8_t>(bits[r]);
  }
  for (size_t r = 0; r < cares.size(); ++r) rows[r][variables] = static_cast<uint8_t>(cares[r].value & 1);
  size_t rank = 0;
  for (int column = 0; column < variables && rank < rows.size(); ++column) {
    size_t pivot = rank;
    while (pivot < rows.size() && !rows[pivot][column]) ++pivot;
    if (pivot == rows.size()) continue;
    std::swap(rows[rank], rows[pivot]);
    for (size_t r = 0; r < rows.size(); ++r)
      if (r != rank && rows[r][column])
        for (int i = column; i <= variables; ++i) rows[r][i] ^= rows[rank][i];
    ++rank;
  }
  for (size_t r = rank; r < rows.size(); ++r)
    if (rows[r][variables]) return false;
  return true;
}

constexpr int INPUT_CHOICES[4] = {1, 2, 4, 8};

bool check_constants() {
  Section section("constants");
  for (int inputs : INPUT_CHOICES)
    section.expect(cpn::warmup_rank(inputs) == 32, format("warm-up rank at d = %ld is %ld", inputs, cpn::warmup_rank(inputs)));
  section.expect(cpn::phase_shifter_rank() == 32, format("phase shifter rank %ld", cpn::phase_shifter_rank()));
  section.expect(cpn::compactor_rows_ok(), "compactor rows without three ones or repeated");

  // Every output takes twelve channels
  for (int o = 0; o < cpn::COMPACT_OUTPUTS; ++o) {
    int fed = 0;
    for (int c = 0; c < 32; ++c) fed += (cpn::COMPACTOR_ROWS[c] >> o) & 1;
    section.expect(fed == 12, format("output %ld takes %ld channels", o, fed));
  }

  // With the three outputs of one channel masked, any other single channel still shows
  for (int x = 0; x < 32; ++x) {
    const uint8_t mask = static_cast<uint8_t>(~cpn::COMPACTOR_ROWS[x]);
    for (int c = 0; c < 32; ++c)
      if (c != x)
        section.expect((cpn::compact(1u << c) & mask) != 0, format("channel %ld hidden when channel %ld is masked", c, x));
  }

  // After the warm-up, bit i x 32 / d + m is input i of warm-up frame I - 1 - m
  std::mt19937_64 rng(11);
  for (int inputs : INPUT_CHOICES) {
    const int warmup = cpn::compress_warmup(inputs);
    for (int trial = 0; trial < 50; ++trial) {
      std::vector<uint32_t> frames(warmup);
      uint32_t state = 0;
      for (int u = 0; u < warmup; ++u) {
        frames[u] = static_cast<uint32_t>(rng()) & ((1u << inputs) - 1);
        state = cpn::decompress_step(state, frames[u], cpn::compress_inputs_log2(inputs));
      }
      uint32_t want = 0;
      for (int i = 0; i < inputs; ++i)
        for (int m = 0; m < warmup; ++m) want |= ((frames[warmup - 1 - m] >> i) & 1u) << (i * warmup + m);
      section.expect(state == want, format("d = %ld warm-up leaves %08lx, expected %08lx", inputs, state, want));
    }
  }
  return section.finish();
}

// Cubes drawn from one expansion, so they always have a solution
bool check_solvable_cubes(int count) {
  Section section("solvable_cubes");
  std::mt19937_64 rng(21);
  int care_total = 0;
  for (int trial = 0; trial < count; ++trial) {
    const int inputs = INPUT_CHOICES[trial % 4];
    const int width = 1 + static_cast<int>(rng() % 32);
    const int length = trial % 5 == 0 ? 300 + static_cast<int>(rng() % 101) : 1 + static_cast<int>(rng() % 200);
    std::vector<uint32_t> source(cpn::compress_warmup(inputs) + length);
    for (uint32_t& word : source) word = static_cast<uint32_t>(rng()) & ((1u << inputs) - 1);
    const std::vector<uint32_t> words = cpn::expand_inputs(inputs, length, 32, source);

    // Shift 0 fully or partly, later shifts up to d channels each
    std::vector<CareBit> cares;
    const bool full = rng() & 1;
    for (int c = 0; c < width; ++c)
      if (full || (rng() & 1)) cares.push_back({0, c, static_cast<int>((words[0] >> c) & 1)});
    for (int j = 1; j < length; ++j) {
      const int picks = static_cast<int>(rng() % (inputs + 1));
      for (int p = 0; p < picks; ++p) {
        const int c = static_cast<int>(rng() % width);
        cares.push_back({j, c, static_cast<int>((words[j] >> c) & 1)});
      }
    }
    std::shuffle(cares.begin(), cares.end(), rng);
    care_total += static_cast<int>(cares.size());

    const auto frames = cpn::encode_cube(inputs, length, cares, rng);
    section.expect(frames.has_value(), format("d = %ld w = %ld L = %ld: cube of %ld care bits not solved", inputs, width,
                                              length, static_cast<long>(cares.size())));
    if (!frames) continue;
    section.expect(static_cast<int>(frames->size()) == cpn::compress_warmup(inputs) + length,
                   format("d = %ld L = %ld: %ld frames returned", inputs, length, static_cast<long>(frames->size())));
    bool narrow = true;
    for (uint32_t word : *frames) narrow &= word < (1u << inputs);
    section.expect(narrow, format("d = %ld: inputs past d returned", inputs));
    const std::vector<int> bits = placed(inputs, length, *frames, cares);
    int wrong = 0;
    for (size_t i = 0; i < cares.size(); ++i) wrong += bits[i] != cares[i].value;
    section.expect(wrong == 0, format("d = %ld w = %ld L = %ld: %ld care bits not placed", inputs, width, length, wrong));
  }
  std::printf("  solvable_cubes: %d cubes, %d care bits, L up to 400\n", count, care_total);
  return section.finish();
}

// Cubes of random values: a solution places every care bit, and a cube reported
// inconsistent has none
bool check_random_cubes(int count) {
  Section section("random_cubes");
  std::mt19937_64 rng(31);
  int refused = 0;
  for (int trial = 0; trial < count; ++trial) {
    const int inputs = INPUT_CHOICES[trial % 4];
    const int length = 1 + static_cast<int>(rng() % 16);
    const int width = 1 + static_cast<int>(rng() % 32);
    std::vector<CareBit> cares;
    const int total = static_cast<int>(rng() % 48);
    for (int i = 0; i < total; ++i)
      cares.push_back({static_cast<int>(rng() % length), static_cast<int>(rng() % width), static_cast<int>(rng() & 1)});
    const auto frames = cpn::encode_cube(inputs, length, cares, rng);
    const bool truth = solvable(inputs, length, cares);
    section.expect(frames.has_value() == truth, format("d = %ld L = %ld, %ld care bits: encoder says %ld", inputs, length,
                                                       static_cast<long>(cares.size()), frames.has_value()));
    if (!frames) {
      ++refused;
      continue;
    }
    const std::vector<int> bits = placed(inputs, length, *frames, cares);
    int wrong = 0;
    for (size_t i = 0; i < cares.size(); ++i) wrong += bits[i] != cares[i].value;
    section.expect(wrong == 0, format("d = %ld L = %ld: %ld care bits not placed", inputs, length, wrong));
  }

  // A bit cared both ways, and a shift 1 bit that the full shift 0 already fixes
  for (int inputs : INPUT_CHOICES) {
    const int stage_mask = static_cast<int>(cpn::inject_vector(0xFF, cpn::compress_inputs_log2(inputs)));
    section.expect(!cpn::encode_cube(inputs, 4, {{2, 7, 0}, {1, 3, 1}, {2, 7, 1}}, rng),
                   format("d = %ld: a bit cared both ways was solved", inputs));
    int fixed = -1;
    for (int c = 0; c < 32 && fixed < 0; ++c)
      if (!(cpn::lbist_taps(c) & static_cast<uint32_t>(stage_mask))) fixed = c;
    if (fixed < 0) continue;
    std::vector<CareBit> cares;
    for (int c = 0; c < 32; ++c) cares.push_back({0, c, static_cast<int>(rng() & 1)});
    const auto frames = cpn::encode_cube(inputs, 2, cares, rng);
    section.expect(frames.has_value(), format("d = %ld: a full shift 0 was not solved", inputs));
    if (!frames) continue;
    const int implied = cpn::expand_inputs(inputs, 2, 32, *frames)[1] >> fixed & 1;
    cares.push_back({1, fixed, implied ^ 1});
    section.expect(!cpn::encode_cube(inputs, 2, cares, rng),
                   format("d = %ld: shift 1 channel %ld against the full shift 0 was solved", inputs, fixed));
  }
  std::printf("  random_cubes: %d cubes, %d of them inconsistent\n", count, refused);
  return section.finish();
}

// A cube of chain contents, encoded, streamed through the generator and the network
// model, and read back from the pin-side chains
bool check_loaded_chains() {
  Section section("loaded_chains");
  std::mt19937_64 rng(41);
  const int channels = 32;
  int checked = 0, shortened = 0;
  for (int trial = 0; trial < 16; ++trial) {
    const int inputs = INPUT_CHOICES[trial % 4];
    const int width = trial < 4 ? 32 : 1 + static_cast<int>(rng() % 32);
    const int length = 3 + static_cast<int>(rng() % 40);
    int reports = 0;
    cpn::ScanBench bench(2, 32, channels, 4, [&reports](const std::string& message) {
      ++reports;
      std::printf("  loaded_chains: %s\n", message.c_str());
    });
    cpn::PatternGen gen(2, channels, rng());
    std::vector<int> chain(width);
    for (int c = 0; c < width; ++c) {
      chain[c] = 1 + static_cast<int>(rng() % length);
      bench.set_chain_length(1, c, chain[c]);
      gen.core(1).set_chain_length(c, chain[c]);
    }

    // Cell i of chain c takes the bit of shift L - 1 - i
    std::vector<CareBit> cares;
    for (int c = 0; c < width; ++c)
      for (int i = 0; i < chain[c]; ++i)
        if (i == 0 || rng() % 8 == 0) cares.push_back({length - 1 - i, c, static_cast<int>(rng() & 1)});
    const auto frames = cpn::encode_cube(inputs, length, cares, rng);
    if (!frames) {
      ++shortened;
      // Too many care bits for the last shifts: keep the cells of the last shift only
      cares.erase(std::remove_if(cares.begin(), cares.end(), [length](const CareBit& care) { return care.shift != length - 1; }),
                  cares.end());
    }
    const auto solved = frames ? frames : cpn::encode_cube(inputs, length, cares, rng);
    section.expect(solved.has_value(), format("d = %ld: the last shift alone was not solved", inputs));
    if (!solved) continue;

    // Node 1 compressed with compare, its slot past a few unused frame bits
    cpn::NodeConfig node;
    node.active = true;
    node.compare = true;
    node.compressed = true;
    node.inputs = inputs;
    node.channels = width;
    node.slot_offset = static_cast<int>(rng() % 20);
    node.length = length;
    node.capture = 2;
    node.capture_ce_mask = 0xFFFFFFFFu;
    const int frame_bits = node.slot_offset + node.slot_bits();
    const int patterns_frames = node.warmup() + length + static_cast<int>(rng() % 3);
    const std::vector<uint32_t> config = cpn::config_payload(patterns_frames, frame_bits, true, {{1, node}});
    bench.accept_config(config);
    gen.set_config(bench.config());
    gen.set_compressed_inputs(1, *solved);
    const std::vector<uint32_t> payload = gen.pattern();
    section.expect(gen.last_inputs(1) == *solved, format("d = %ld: the generator did not use the given inputs", inputs));
    bench.accept_stream(payload);

    // Pins as the generator drove its own cores
    uint64_t cycle = 10;
    const std::vector<uint32_t>& scan_in = gen.last_scan_in(1);
    const uint32_t width_mask = width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1;
    for (uint32_t word : scan_in) bench.pins(1, word, true, false, width_mask, cycle++);
    for (int i = 0; i < 2; ++i) bench.pins(1, scan_in.back(), false, true, 0xFFFFFFFFu, cycle + 2 + i);
    bench.pins(1, scan_in.back(), false, false, 0, cycle + 4);

    int wrong = 0;
    for (const CareBit& care : cares) {
      const std::vector<uint8_t> cells = bench.loaded_chain(1, care.channel);
      const int cell = length - 1 - care.shift;
      wrong += cell >= static_cast<int>(cells.size()) || cells[cell] != care.value;
      ++checked;
    }
    section.expect(wrong == 0 && reports == 0 && bench.idle(),
                   format("d = %ld w = %ld L = %ld: %ld care bits wrong in the loaded chains", inputs, width, length, wrong));
  }
  std::printf("  loaded_chains: 16 patterns, %d care bits read back, %d cubes cut to the last shift\n", checked,
              shortened);
  return section.finish();
}

}  // namespace

int main(int argc, char** argv) {
  const int cubes = argc > 1 ? std::atoi(argv[1]) : 400;
  bool ok = true;
  ok &= check_constants();
  ok &= check_solvable_cubes(cubes);
  ok &= check_random_cubes(cubes);
  ok &= check_loaded_chains();
  std::printf("Compression model checks %s, %.2f CPU s\n", ok ? "passed" : "FAILED",
              static_cast<double>(std::clock()) / CLOCKS_PER_SEC);
  return ok ? 0 : 1;
}
