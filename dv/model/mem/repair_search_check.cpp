// Repair search self-check

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "../cpn_repair_search.h"

namespace {

int failures = 0;

void report(bool ok, const std::string& name) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (!ok) ++failures;
}

// Try every repair word of a tiny geometry
bool brute_force(const cpn::RepairGeom& geom, const std::vector<cpn::FailCell>& fails) {
  const int rows = static_cast<int>(geom.rows());
  const int width = static_cast<int>(geom.width);
  int col_choice[4] = {-1, -1, -1, -1};
  int row_choice[2] = {-1, -1};
  const bool none_bad[4] = {false, false, false, false};
  const int sc = static_cast<int>(geom.spare_cols);
  const int sr = static_cast<int>(geom.spare_rows);
  long total = 1;
  for (int j = 0; j < sc; ++j) total *= width + 1;
  for (int i = 0; i < sr; ++i) total *= rows + 1;
  for (long index = 0; index < total; ++index) {
    long rest = index;
    for (int j = 0; j < sc; ++j) {
      col_choice[j] = static_cast<int>(rest % (width + 1)) - 1;
      rest /= width + 1;
    }
    for (int i = 0; i < sr; ++i) {
      row_choice[i] = static_cast<int>(rest % (rows + 1)) - 1;
      rest /= rows + 1;
    }
    uint64_t word = cpn::encode_repair_word(col_choice, row_choice, none_bad, none_bad);
    if (cpn::repair_valid(geom, fails, word)) return true;
  }
  return false;
}

// Search against brute force on tiny arrays
void check_brute_force(int maps) {
  int disagree = 0;
  int invalid = 0;
  int repairable = 0;
  for (int n = 0; n < maps; ++n) {
    cpn::RepairGeom geom{static_cast<uint32_t>(4 * (3 + n % 3)), static_cast<uint32_t>(3 + n % 4),
                         4, static_cast<uint32_t>(1 + n % 3), static_cast<uint32_t>(n % 3),
                         (n & 1) != 0};
    std::vector<cpn::FailCell> fails;
    uint32_t state = 0x9E3779B9u * (n + 1);
    auto next = [&](uint32_t range) {
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state % range;
    };
    uint32_t count = 1 + next(9);
    for (uint32_t k = 0; k < count; ++k) fails.push_back({next(geom.raw_rows()), next(geom.raw_width())});
    if (n % 5 == 0) {
      std::vector<cpn::PhysCell> cells = cpn::generate_fault_map(geom, n);
      fails = cpn::cells_to_fails(geom, cells);
    }
    cpn::RepairSolution solution;
    bool found = cpn::repair_search(geom, fails, &solution);
    bool exists = brute_force(geom, fails);
    repairable += exists;
    if (found != exists) {
      ++disagree;
      if (disagree <= 5) std::printf("  map %d: search %d, brute force %d\n", n, found, exists);
    }
    std::string why;
    if (found && !cpn::repair_valid(geom, fails, solution.word, &why)) {
      ++invalid;
      if (invalid <= 5) std::printf("  map %d: invalid result: %s\n", n, why.c_str());
    }
  }
  std::printf("  %d tiny maps, %d repairable, %d disagree, %d invalid\n", maps, repairable,
              disagree, invalid);
  report(disagree == 0 && invalid == 0, "search_matches_brute_force");
}

// Line defects reaching into the spares
void check_line_defects() {
  cpn::RepairGeom geom{16384, 144, 16, 2, 1, true};
  std::vector<cpn::PhysCell> cells;
  const uint32_t phys_cols = geom.raw_width() * geom.col_mux;
  for (uint32_t c = 0; c < phys_cols; ++c) cells.push_back({300, c});
  for (uint32_t r = 0; r < geom.raw_rows(); ++r) {
    cells.push_back({r, cpn::phys_col(7, 5, geom.col_mux, geom.mirror)});
  }
  std::vector<cpn::FailCell> fails = cpn::cells_to_fails(geom, cells);
  cpn::RepairSolution solution;
  bool found = cpn::repair_search(geom, fails, &solution);
  std::string why;
  bool valid = found && cpn::repair_valid(geom, fails, solution.word, &why);
  std::printf("  wordline 300 and bitline IO 7: found %d, row %d, col %d, word %016llx\n", found,
              solution.row_addr[0], solution.col_io[0],
              static_cast<unsigned long long>(solution.word));
  report(found && valid && solution.row_addr[0] == 300 && solution.col_io[0] == 7,
         "wordline_and_bitline_into_spares");

  // a bad spare row crossing a needed spare column cell
  cpn::RepairGeom small{64, 8, 4, 1, 1, false};
  std::vector<cpn::FailCell> cross = {{3, 2}, {5, 2}, {16, 8}, {3, 6}};
  found = cpn::repair_search(small, cross, &solution);
  report(!found, "spare_cross_fail_unrepairable");
  cross.pop_back();
  cross.push_back({16, 8});
  found = cpn::repair_search(small, cross, &solution);
  report(found && cpn::repair_valid(small, cross, solution.word), "spare_cross_fail_unused_row");
}

// Speed and validity over seeded maps at every geometry of the default table
void check_speed(int maps) {
  const cpn::RepairGeom table[] = {
      {64, 8, 4, 1, 0, false},       {1024, 39, 8, 2, 1, true}, {16384, 144, 16, 4, 2, true},
      {256, 72, 4, 4, 2, false},     {64, 8, 4, 4, 2, true},    {16384, 144, 16, 1, 0, false},
  };
  auto start = std::chrono::steady_clock::now();
  int invalid = 0;
  int repairable = 0;
  uint64_t nodes = 0;
  for (int n = 0; n < maps; ++n) {
    const cpn::RepairGeom& geom = table[n % 6];
    std::vector<cpn::FailCell> fails =
        cpn::cells_to_fails(geom, cpn::generate_fault_map(geom, static_cast<uint32_t>(n)));
    cpn::RepairSolution solution;
    bool found = cpn::repair_search(geom, fails, &solution);
    nodes += solution.nodes;
    repairable += found;
    std::string why;
    if (found && !cpn::repair_valid(geom, fails, solution.word, &why)) {
      ++invalid;
      if (invalid <= 5) std::printf("  map %d: %s\n", n, why.c_str());
    }
    if ((n + 1) % 2500 == 0) std::printf("  %d maps searched\n", n + 1);
  }
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  %d maps, %d repairable, %llu nodes, %.2f s\n", maps, repairable,
              static_cast<unsigned long long>(nodes), seconds);
  report(invalid == 0 && seconds < 30.0, "seeded_maps_valid_and_fast");
}

}  // namespace

int main(int argc, char** argv) {
  int maps = argc > 1 ? std::atoi(argv[1]) : 10000;
  std::printf("Repair search self-check\n");
  check_brute_force(3000);
  check_line_defects();
  check_speed(maps);
  std::printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
