// Memory model self-check

#include <cstdio>
#include <string>
#include <vector>

#include "cpn_bira_model.h"
#include "cpn_mem_model.h"
#include "cpn_otp_model.h"

using namespace cpn;
using namespace cpn::mem;

namespace {

int failures = 0;

void report(bool ok, const std::string& name) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (!ok) ++failures;
}

const RepairGeom kSmall{64, 8, 4, 1, 0, false};
const RepairGeom kLarge{16384, 144, 16, 4, 2, true};
const RepairGeom kWide{256, 72, 4, 4, 2, false};

// Each fault kind is caught by both programs
void check_fault_kinds() {
  struct Kind {
    const char* name;
    void (*inject)(SramArray&);
  };
  const Kind kinds[] = {
      {"stuck0", [](SramArray& a) { a.add_stuck(5, 9, false); }},
      {"stuck1", [](SramArray& a) { a.add_stuck(7, 30, true); }},
      {"rise", [](SramArray& a) { a.add_transition(3, 12, TransitionKind::kRiseFails); }},
      {"fall", [](SramArray& a) { a.add_transition(11, 2, TransitionKind::kFallFails); }},
      {"coupling_flip",
       [](SramArray& a) {
         a.add_coupling({{4, 6}, CouplingTrigger::kRise, {9, 21}, CouplingEffect::kFlip});
       }},
      {"coupling_force1",
       [](SramArray& a) {
         a.add_coupling({{12, 3}, CouplingTrigger::kFall, {2, 17}, CouplingEffect::kForce1});
       }},
      {"coupling_force0",
       [](SramArray& a) {
         a.add_coupling({{1, 25}, CouplingTrigger::kRise, {6, 25}, CouplingEffect::kForce0});
       }},
  };
  const MarchProgram programs[] = {MarchProgram::march_c_minus(0, false),
                                   MarchProgram::march_six(1, false)};
  for (const MarchProgram& program : programs) {
    for (const Kind& kind : kinds) {
      SramArray array;
      array.configure(kSmall, 3);
      kind.inject(array);
      MacroRun run = run_march(array, nullptr, program, 0);
      report(run.fail, std::string("march") + std::to_string(program.elements[1].ops.size()) +
                           "_catches_" + kind.name);
    }
    SramArray clean;
    clean.configure(kSmall, 3);
    report(!run_march(clean, nullptr, program, 0).fail,
           "march" + std::to_string(program.elements[1].ops.size()) + "_passes_clean");
  }
}

// A checkerboard write leaves a checkerboard in the physical array
void check_checkerboard() {
  for (const RepairGeom& geom : {kSmall, kLarge}) {
    SramArray array;
    array.configure(geom, 5);
    MarchProgram program;
    program.elements.push_back({false, 1, false, {2}});
    run_march(array, nullptr, program, 0);
    bool ok = true;
    for (uint32_t row = 0; row < geom.raw_rows() && ok; row += (row < 40 ? 1 : 97)) {
      for (uint32_t col = 0; col < array.phys_cols(); ++col) {
        if (array.cell(row, col) != (((row ^ col) & 1) != 0)) {
          ok = false;
          std::printf("  row %u col %u breaks the checkerboard\n", row, col);
          break;
        }
      }
    }
    report(ok, "checkerboard_physical_mirror" + std::to_string(geom.mirror));
  }
}

// Search results obey the analyzer's result word rules
void check_rules_on_search(int maps) {
  const RepairGeom table[] = {kSmall, {1024, 39, 8, 2, 1, true}, kLarge, kWide};
  int bad = 0;
  for (int n = 0; n < maps; ++n) {
    const RepairGeom& geom = table[n % 4];
    std::vector<FailCell> fails =
        cells_to_fails(geom, generate_fault_map(geom, static_cast<uint32_t>(n + 77)));
    RepairSolution solution;
    if (!repair_search(geom, fails, &solution)) continue;
    AnalysisCheck check = check_result_word(geom, fails, solution.word);
    if (!check.ok) {
      ++bad;
      if (bad <= 5) std::printf("  map %d: %s, %s\n", n, check.why.c_str(), describe_word(solution.word).c_str());
    }
  }
  report(bad == 0, "search_words_follow_result_rules");
}

// Soft repair steps and steering
void check_repair_state() {
  RepairState state;
  bool ok = true;
  ok &= state.apply(kWide, RbOp::kWrite, encode_repair_word((const int[4]){-1, -1, -1, -1},
                                                             (const int[2]){-1, -1},
                                                             (const bool[4]){true, false, false, false},
                                                             (const bool[2]){false, false}),
                    0) == RbStatus::kOk;
  ok &= state.apply(kWide, RbOp::kAddColumn, 0, 17) == RbStatus::kOk;
  ok &= word_col_en(state.word, 1) && word_col_io(state.word, 1) == 17 && state.pending[1];
  ok &= state.apply(kWide, RbOp::kAddColumn, 0, 17) == RbStatus::kAlready;
  ok &= state.apply(kWide, RbOp::kAddColumn, 0, 72) == RbStatus::kNoSpare;
  RawBits data;
  data.set(17, true);
  RawBits raw = steer_write_data(kWide, state, data);
  ok &= raw.get(72 + 1);
  RawBits back;
  back.set(17, false);
  back.set(73, true);
  ok &= !steer_read_data(kWide, state, back).get(17);
  state.apply(kWide, RbOp::kCommit, 0, 0);
  ok &= !steer_read_data(kWide, state, back).get(17);
  state.apply(kWide, RbOp::kCommit, 0, 0);
  ok &= steer_read_data(kWide, state, back).get(17);
  state.apply(kWide, RbOp::kAddColumn, 0, 3);
  state.apply(kWide, RbOp::kAddColumn, 0, 4);
  ok &= state.apply(kWide, RbOp::kAddColumn, 0, 5) == RbStatus::kNoSpare;
  ok &= !word_col_en(state.word, 0) && word_col_io(state.word, 0) == 0xFF;
  report(ok, "soft_repair_steps");
}

// OTP rate and order
void check_otp() {
  OtpModel& otp = OtpModel::instance();
  otp.reset();
  otp.set_image({1, 2, 3, 4, 5, 6, 7, 8});
  otp.corrupt_next_read(5, 0x100);
  std::vector<uint32_t> data;
  std::vector<uint64_t> when;
  bool ready = false;
  uint32_t addr = 0;
  for (int edge = 0; edge < 60; ++edge) {
    if (ready && addr < 8) otp.request(addr++);
    bool valid;
    uint32_t word;
    otp.response(&valid, &word);
    if (valid) {
      data.push_back(word);
      when.push_back(otp.cycle);
    }
    ready = otp.ready();
    ++otp.cycle;
  }
  bool ok = data.size() == 8;
  for (size_t k = 0; ok && k < 8; ++k) {
    ok = data[k] == (k == 5 ? 6u ^ 0x100u : k + 1) && (k == 0 || when[k] - when[k - 1] >= 4);
  }
  report(ok, "otp_rate_order_and_error");

  // image sizes and header words given by the specification
  std::vector<uint32_t> image = build_otp_image(std::vector<uint64_t>(512, 0));
  std::vector<uint32_t> small = build_otp_image(std::vector<uint64_t>(8, 0));
  std::printf("  image of 512 macros: %zu words, header %08x %08x\n", image.size(), image[0], image[1]);
  report(image.size() == 1179 && image[0] == 0xC53F8400u && image[1] == 0x00000048u &&
             small[0] == 0xC53F8010u && small[1] == 0x000000A0u,
         "otp_image_format");
}

// Analyzer fail-table rules against the exhaustive search
void check_bira_rules(int maps) {
  const RepairGeom table[] = {kSmall, {1024, 39, 8, 2, 1, true}, kLarge, kWide};
  int repairable = 0;
  int found = 0;
  int found_pruned = 0;
  int overflowed = 0;
  int invalid = 0;
  int shown = 0;
  for (int n = 0; n < maps; ++n) {
    const RepairGeom& geom = table[n % 4];
    std::vector<FailCell> fails =
        cells_to_fails(geom, generate_fault_map(geom, static_cast<uint32_t>(n)));
    RepairSolution solution;
    bool exhaustive = repair_search(geom, fails, &solution);
    BiraModel bira(geom, 2, 4);
    bira.report_cells(fails);
    uint64_t word = 0;
    int nodes = 0;
    bool rules = bira.analyze(&word, &nodes);
    BiraModel pruned(geom, 2, 4);
    pruned.set_prune_unusable(true);
    pruned.report_cells(fails);
    uint64_t pruned_word = 0;
    bool pruned_rules = pruned.analyze(&pruned_word, &nodes);
    if (pruned_rules && !check_result_word(geom, fails, pruned_word).ok) ++invalid;
    found_pruned += exhaustive && pruned_rules;
    repairable += exhaustive;
    found += exhaustive && rules;
    overflowed += exhaustive && bira.overflow();
    if (rules) {
      AnalysisCheck check = check_result_word(geom, fails, word);
      if (!check.ok) {
        ++invalid;
        if (invalid <= 3) std::printf("  map %d: rules word %s: %s\n", n, describe_word(word).c_str(), check.why.c_str());
      }
    }
    if (exhaustive && !rules && shown < 4) {
      ++shown;
      std::printf("  map %d (%u x %u, %u+%u spares): %zu fail cells, exhaustive %s, rules %s\n", n,
                  geom.depth, geom.width, geom.spare_cols, geom.spare_rows, fails.size(),
                  describe_word(solution.word).c_str(), bira.overflow() ? "overflow" : "no node");
    }
  }
  double coverage = repairable ? 100.0 * found / repairable : 100.0;
  std::printf("Analyzer rules model: coverage %.2f%% of %d repairable maps, %d lost to overflow\n",
              coverage, repairable, overflowed);
  std::printf("Analyzer rules model with unusable spares pruned: coverage %.2f%%\n",
              repairable ? 100.0 * found_pruned / repairable : 100.0);
  report(invalid == 0, "bira_rules_words_valid");

  // line defects confined to one spare
  for (int kind = 0; kind < 2; ++kind) {
    std::vector<FailCell> fails;
    if (kind == 0) {
      for (uint32_t r = 0; r < kLarge.raw_rows(); ++r) fails.push_back({r, kLarge.width});
    } else {
      for (uint32_t io = 0; io < kLarge.raw_width(); ++io) fails.push_back({kLarge.rows(), io});
    }
    RepairSolution solution;
    bool exhaustive = repair_search(kLarge, fails, &solution);
    BiraModel bira(kLarge, 2, 4);
    bira.report_cells(fails);
    uint64_t word = 0;
    int nodes = 0;
    bool rules = bira.analyze(&word, &nodes);
    std::printf("  %s: exhaustive %s, rules %s\n",
                kind == 0 ? "bitline in spare column 0" : "wordline in spare row 0",
                exhaustive ? describe_word(solution.word).c_str() : "unrepairable",
                rules ? describe_word(word).c_str() : (bira.overflow() ? "overflow" : "unrepairable"));
  }
}

}  // namespace

int main() {
  std::printf("Memory model self-check\n");
  check_fault_kinds();
  check_checkerboard();
  check_rules_on_search(4000);
  check_repair_state();
  check_otp();
  check_bira_rules(10000);
  std::printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
