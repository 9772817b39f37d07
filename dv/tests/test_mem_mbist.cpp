// MBIST and redundancy analysis tests

#include <algorithm>

#include "../model/cpn_harness.h"
#include "../model/mem/cpn_mem_bench.h"

using namespace cpn;
using namespace cpn::mem;

namespace {

constexpr uint64_t kRunCycles = 3000000;

// Injects one fault of kind k into a macro, in its logical area
void inject_kind(MemBench& bench, int macro, int kind) {
  Harness& h = bench.h;
  const RepairGeom g = bench.geom(macro);
  SramArray& array = bench.array(macro);
  uint32_t row = static_cast<uint32_t>(h.random(g.rows()));
  uint32_t col = static_cast<uint32_t>(h.random(g.width * g.col_mux));
  uint32_t other_row = (row + 1 + static_cast<uint32_t>(h.random(g.rows() - 1))) % g.rows();
  uint32_t other_col = static_cast<uint32_t>(h.random(g.width * g.col_mux));
  switch (kind % 7) {
    case 0:
      array.add_stuck(row, col, false);
      break;
    case 1:
      array.add_stuck(row, col, true);
      break;
    case 2:
      array.add_transition(row, col, TransitionKind::kRiseFails);
      break;
    case 3:
      array.add_transition(row, col, TransitionKind::kFallFails);
      break;
    case 4:
      array.add_coupling({{row, col}, CouplingTrigger::kRise, {other_row, other_col}, CouplingEffect::kFlip});
      break;
    case 5:
      array.add_coupling({{row, col}, CouplingTrigger::kFall, {other_row, other_col}, CouplingEffect::kForce1});
      break;
    default: {
      // stuck cluster across a column-mux group boundary
      uint32_t io = static_cast<uint32_t>(h.random(g.width - 1));
      uint32_t length = 2 + static_cast<uint32_t>(h.random(7));
      uint32_t start = io * g.col_mux + g.col_mux - 1 - std::min<uint32_t>(length - 2, g.col_mux - 1);
      for (uint32_t k = 0; k < length; ++k) array.add_stuck(row, start + k, (k & 1) != 0);
      break;
    }
  }
}

const char* kind_name(int kind) {
  static const char* names[] = {"stuck-at-0", "stuck-at-1", "rise transition", "fall transition",
                                "coupling flip", "coupling force", "cluster across mux group"};
  return names[kind % 7];
}

uint32_t all_macros_mask(MemBench& bench, int engine) {
  uint32_t mask = 0;
  for (int k = 0; k < 32 && engine * 32 + k < bench.macros(); ++k) mask |= 1u << k;
  return mask;
}

// Runs a serial command on engine 0 and checks every macro's packet
void run_serial(MemBench& bench, const MarchProgram& program, uint32_t macro_mask, bool apply,
                bool load) {
  Harness& h = bench.h;
  std::vector<int> selected;
  std::vector<MbistOutcome> outcomes;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (!(macro_mask >> m & 1)) continue;
    selected.push_back(m);
    outcomes.push_back(bench.predict(m, program, true, true));
  }
  MbistCommand command;
  command.serial = true;
  command.apply = apply;
  command.load = load;
  command.macro_mask = macro_mask;
  command.program = program;
  bench.send_mbist(command);
  for (size_t k = 0; k < selected.size(); ++k) {
    auto result = bench.wait_result(kRunCycles);
    if (!h.check(result.has_value(), "MBIST_RESULT of macro %d", selected[k])) return;
    h.info("macro %d: model %s, %zu fail cells, repairable %d", selected[k],
           outcomes[k].fail ? "fails" : "passes", outcomes[k].run.cells.size(), outcomes[k].repairable);
    bench.check_serial_result(*result, 0, selected[k], apply, k + 1 == selected.size(), outcomes[k]);
  }
  h.cycles(8);
  bench.check_repair_words("after the serial run");
}

}  // namespace

// March C- in parallel raw mode finds each fault kind in its own macro
CPN_TEST(mem_mbist_march_c) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 2);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(0, false);
  uint32_t mask = all_macros_mask(bench, 0);
  uint32_t expect = 0;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (m % 2 == 0) inject_kind(bench, m, m / 2);
    bool fail = bench.predict(m, program, true, false).fail;
    if (fail) expect |= 1u << m;
    h.info("macro %d: %s", m, m % 2 == 0 ? kind_name(m / 2) : "no fault");
  }
  MbistCommand command;
  command.load = true;
  command.macro_mask = mask;
  command.program = program;
  bench.send_mbist(command, true);
  auto result = bench.wait_result(kRunCycles);
  if (h.check(result.has_value(), "MBIST_RESULT of the parallel run")) {
    bench.check_parallel_result(*result, 0, false, expect);
  }
}

// A March with six-operation elements catches every fault kind, serially with analysis
CPN_TEST(mem_mbist_march_six_kinds) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 4);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_six(1, false);
  for (int round = 0; round < 7; round += bench.macros()) {
    for (int m = 0; m < bench.macros() && m < 32; ++m) {
      bench.array(m).clear_faults();
      inject_kind(bench, m, round + m);
      h.info("macro %d: %s", m, kind_name(round + m));
      h.check(bench.predict(m, program, true, false).fail, "model catches %s", kind_name(round + m));
    }
    run_serial(bench, program, all_macros_mask(bench, 0), false, round == 0);
  }
}

// A checkerboard written by MBIST is a checkerboard in the physical array
CPN_TEST(mem_mbist_checkerboard) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program;
  program.elements.push_back({false, 1, false, {2}});
  program.elements.push_back({true, 1, false, {0}});
  MbistCommand command;
  command.load = true;
  command.macro_mask = all_macros_mask(bench, 0);
  command.program = program;
  bench.send_mbist(command);
  auto result = bench.wait_result(kRunCycles);
  if (h.check(result.has_value(), "MBIST_RESULT")) bench.check_parallel_result(*result, 0, false, 0);
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    SramArray& array = bench.array(m);
    const RepairGeom g = bench.geom(m);
    int wrong = 0;
    for (uint32_t row = 0; row < g.raw_rows(); ++row) {
      for (uint32_t col = 0; col < array.phys_cols(); ++col) {
        if (array.cell(row, col) != (((row ^ col) & 1) != 0) && ++wrong <= 3) {
          h.fail("macro %d (mirror %d): physical cell row %u column %u breaks the checkerboard", m,
                 g.mirror, row, col);
        }
      }
    }
    h.check(wrong == 0, "macro %d: checkerboard over %u rows and %u physical columns", m,
            g.raw_rows(), array.phys_cols());
  }
}

// Serial and parallel runs over macros of different sizes in one engine
CPN_TEST(mem_mbist_serial_parallel) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 4);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(3, true);
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (m % 2 == 1) inject_kind(bench, m, static_cast<int>(h.random(7)));
  }
  uint32_t mask = all_macros_mask(bench, 0);
  uint32_t expect = 0;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (bench.predict(m, program, true, false).fail) expect |= 1u << m;
  }
  MbistCommand command;
  command.load = true;
  command.macro_mask = mask;
  command.program = program;
  bench.send_mbist(command);
  auto result = bench.wait_result(kRunCycles);
  if (h.check(result.has_value(), "parallel MBIST_RESULT")) bench.check_parallel_result(*result, 0, false, expect);
  run_serial(bench, program, mask, false, false);
}

// Two engines run at once
CPN_TEST(mem_mbist_two_engines) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 2);
  if (!h.check(bench.macros() > 32, "configuration has a second engine")) return;
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(1, false);
  uint32_t expect[2] = {0, 0};
  inject_kind(bench, 3, 0);
  inject_kind(bench, 32 + 7, 2);
  for (int e = 0; e < 2; ++e) {
    for (int k = 0; k < 32; ++k) {
      if (bench.predict(e * 32 + k, program, true, false).fail) expect[e] |= 1u << k;
    }
  }
  MbistCommand command;
  command.engine_mask = 3;
  command.load = true;
  command.macro_mask = 0xFFFFFFFFu;
  command.program = program;
  bench.send_mbist(command);
  bool seen[2] = {false, false};
  for (int n = 0; n < 2; ++n) {
    auto result = bench.wait_result(kRunCycles);
    if (!h.check(result.has_value(), "MBIST_RESULT %d of two", n + 1)) return;
    int engine = (*result)[0] & 0xF;
    if (!h.check(engine < 2 && !seen[engine], "result of engine %d", engine)) continue;
    seen[engine] = true;
    bench.check_parallel_result(*result, engine, false, expect[engine]);
  }
}

// Serial run with apply repairs the macros, and a repaired-mode run then passes
CPN_TEST(mem_mbist_apply_repaired) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 4);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(1, false);
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    inject_kind(bench, m, 0);
    if (bench.geom(m).spare_cols >= 2) inject_kind(bench, m, 6);
    if (bench.geom(m).spare_rows >= 1) inject_kind(bench, m, 1);
  }
  uint32_t mask = all_macros_mask(bench, 0);
  run_serial(bench, program, mask, true, true);

  uint32_t expect = 0;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (bench.predict(m, program, false, false).fail) {
      expect |= 1u << m;
      h.info("model: macro %d still fails through its repair", m);
    }
  }
  MbistCommand command;
  command.repaired = true;
  command.macro_mask = mask;
  bench.send_mbist(command);
  auto result = bench.wait_result(kRunCycles);
  if (h.check(result.has_value(), "repaired-mode MBIST_RESULT")) {
    bench.check_parallel_result(*result, 0, true, expect);
  }
}

// An MBIST packet sent while its engine runs waits, then runs
CPN_TEST(mem_mbist_wait_busy) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 2);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(0, false);
  inject_kind(bench, 0, 1);
  uint32_t expect = bench.predict(0, program, true, false).fail ? 1u : 0u;
  MbistCommand first;
  first.load = true;
  first.macro_mask = all_macros_mask(bench, 0);
  first.program = program;
  uint32_t seq_first = bench.send_mbist(first, true);
  MbistCommand second;
  second.macro_mask = 1;
  uint32_t seq_second = bench.send_mbist(second, true);

  auto ack_first = h.wait_ack(seq_first, 20000);
  h.check(ack_first.has_value(), "ACK of the first MBIST packet at its start");
  auto result_first = bench.wait_result(kRunCycles);
  uint64_t first_end = h.cycle();
  if (h.check(result_first.has_value(), "first MBIST_RESULT")) {
    uint32_t expect_all = 0;
    for (int m = 0; m < bench.macros() && m < 32; ++m) {
      if (bench.predict(m, program, true, false).fail) expect_all |= 1u << m;
    }
    bench.check_parallel_result(*result_first, 0, false, expect_all);
  }
  auto ack_second = h.wait_ack(seq_second, kRunCycles);
  h.check(ack_second.has_value(), "ACK of the waiting MBIST packet");
  auto result_second = bench.wait_result(kRunCycles);
  if (h.check(result_second.has_value(), "second MBIST_RESULT")) {
    h.check(h.cycle() > first_end, "second run ends after the first");
    bench.check_parallel_result(*result_second, 0, false, expect);
  }
}

// MBIST with apply sent in the first cycles after reset writes after the boot load
CPN_TEST(mem_mbist_early_apply) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 2);
  std::vector<uint64_t> image(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) image[m] = 0x1ULL << 8 | ((m + 5) % 8);
  MarchProgram program = MarchProgram::march_c_minus(0, false);
  inject_kind(bench, 0, 0);
  MbistOutcome outcome = bench.predict(0, program, true, true);
  uint64_t release = bench.reset_with_image(image);
  MbistCommand command;
  command.serial = true;
  command.apply = true;
  command.load = true;
  command.macro_mask = 1;
  command.program = program;
  bench.send_mbist(command);
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  uint64_t ready_cycle = h.cycle();
  for (int m = 0; m < bench.macros(); ++m) bench.state(m).apply(bench.geom(m), RbOp::kLoad, image[m], 0);
  auto result = bench.wait_result(kRunCycles);
  uint64_t word = 0;
  if (h.check(result.has_value(), "MBIST_RESULT")) {
    bench.check_serial_result(*result, 0, 0, true, true, outcome);
    word = (*result)[2] | (uint64_t{(*result)[3]} << 32);
  }

  // the analyzer's WRITE comes after every LOAD
  for (const auto& change : bench.word_changes()) {
    if (change.cycle <= release || change.macro != 0) continue;
    bool before = change.cycle < ready_cycle;
    h.check(change.word == (before ? image[0] : word),
            "repair_word[0] became %s at cycle %llu (%s repair_ready)", describe_word(change.word).c_str(),
            static_cast<unsigned long long>(change.cycle), before ? "before" : "after");
  }
  h.cycles(8);
  bench.check_repair_words("after the early MBIST");
}

// WRITE from a REPAIR packet and from the analyzer meet on one macro
CPN_TEST(mem_mbist_write_meets_repair) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 2);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(0, false);
  inject_kind(bench, 0, 1);
  MbistOutcome outcome = bench.predict(0, program, true, true);
  MbistCommand command;
  command.serial = true;
  command.apply = true;
  command.load = true;
  command.macro_mask = 1;
  command.program = program;
  bench.send_mbist(command);
  bench.repair({{0, 0}});
  auto result = bench.wait_result(kRunCycles);
  if (h.check(result.has_value(), "MBIST_RESULT")) {
    bench.check_serial_result(*result, 0, 0, true, true, outcome);
  }
  h.cycles(8);
  bench.check_repair_words("after the REPAIR and the analyzer WRITE");
}

// Seeded fault maps through serial runs, repairability against the exhaustive search
CPN_TEST(mem_mbist_fault_maps) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 20);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(1, false);
  uint32_t mask = 0;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (bench.geom(m).depth <= 1024) mask |= 1u << m;
  }
  int maps = 0;
  for (int round = 0; round < 6; ++round) {
    for (int m = 0; m < 32; ++m) {
      if (!(mask >> m & 1)) continue;
      SramArray& array = bench.array(m);
      array.clear_faults();
      for (const PhysCell& cell : generate_fault_map(bench.geom(m), h.seed() * 100 + round * 32 + m)) {
        array.add_stuck(cell.row, cell.phys_col, (cell.row ^ cell.phys_col) & 1);
      }
      ++maps;
    }
    run_serial(bench, program, mask, round % 2 == 1, round == 0);
  }
  h.info("%d fault maps analyzed", maps);
}

// Line defects that reach into the spares, analyzed against the exhaustive search
CPN_TEST(mem_mbist_spare_line_defects) {
  MemBench bench(h);
  h.set_watchdog(kRunCycles * 4);
  h.check(bench.boot(), "boot load ends");
  MarchProgram program = MarchProgram::march_c_minus(0, false);

  // pick the engine 0 macros that have spare rows and at most 1,024 words
  uint32_t mask = 0;
  for (int m = 0; m < bench.macros() && m < 32; ++m) {
    if (bench.geom(m).spare_rows && bench.geom(m).depth <= 1024) mask |= 1u << m;
  }
  if (!h.check(mask != 0, "a macro with spare rows")) return;

  const char* cases[] = {"bitline in spare column 0", "wordline in the last spare row",
                         "wordline across the spare columns and bitline across the spare rows"};
  for (int kind = 0; kind < 3; ++kind) {
    for (int m = 0; m < 32; ++m) {
      if (!(mask >> m & 1)) continue;
      const RepairGeom g = bench.geom(m);
      SramArray& array = bench.array(m);
      array.clear_faults();
      const uint32_t phys_cols = g.raw_width() * g.col_mux;
      if (kind == 0) {
        for (uint32_t r = 0; r < g.raw_rows(); ++r) array.add_stuck(r, g.width * g.col_mux + 1, true);
      } else if (kind == 1) {
        for (uint32_t c = 0; c < phys_cols; ++c) array.add_stuck(g.raw_rows() - 1, c, c & 1);
      } else {
        uint32_t row = g.rows() / 3;
        for (uint32_t c = 0; c < phys_cols; ++c) array.add_stuck(row, c, true);
        uint32_t col = phys_col(g.width / 2, 1, g.col_mux, g.mirror);
        for (uint32_t r = 0; r < g.raw_rows(); ++r) array.add_stuck(r, col, false);
      }
      h.info("macro %d: %s", m, cases[kind]);
    }
    run_serial(bench, program, mask, false, kind == 0);
  }
}
