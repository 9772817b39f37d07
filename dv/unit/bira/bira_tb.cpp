// Analyzer testbench fault maps and checks

#include <svdpi.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "cpn_repair_search.h"

namespace {

constexpr int kGeomSlots = 8;
constexpr int kRawWords = 5;

struct Report {
  uint32_t row;
  uint32_t colsel;
  uint32_t io_fail[kRawWords];
};

struct Stats {
  long maps = 0;
  long exhaustive = 0;
  long found = 0;
  long invalid = 0;
  long bad_marks = 0;
  long flags = 0;
};

cpn::RepairGeom geoms[kGeomSlots];
std::vector<cpn::FailCell> fails;
std::vector<Report> reports;
Stats totals;
Stats per_geom[kGeomSlots];
Stats per_source[2];
int current_slot = 0;
int current_source = 0;
uint32_t current_seed = 0;
int printed = 0;
bool counted = false;

uint32_t below(std::mt19937& rng, uint32_t range) {
  return range ? static_cast<uint32_t>(rng() % range) : 0;
}

// Defects of the kinds the analyzer must handle, in physical coordinates
std::vector<cpn::PhysCell> own_fault_map(const cpn::RepairGeom& geom, uint32_t seed) {
  std::mt19937 rng(seed ^ 0x5bd1e995u);
  const uint32_t raw_rows = geom.raw_rows();
  const uint32_t phys_cols = geom.raw_width() * geom.col_mux;
  const uint32_t logical_cols = geom.width * geom.col_mux;
  std::vector<cpn::PhysCell> cells;
  uint32_t defects = 1 + below(rng, geom.spare_rows + geom.spare_cols + 2);
  for (uint32_t d = 0; d < defects; ++d) {
    uint32_t kind = below(rng, 100);
    uint32_t row = below(rng, raw_rows);
    uint32_t col = below(rng, phys_cols);
    if (kind < 30) {
      cells.push_back({row, col});
    } else if (kind < 55) {
      // cluster along a row, forced across a column-mux group boundary half the time
      uint32_t length = 2 + below(rng, 7);
      if (below(rng, 2) == 0) {
        uint32_t boundary = geom.col_mux * (1 + below(rng, geom.raw_width() - 1));
        uint32_t back = 1 + below(rng, length - 1);
        col = boundary - back;
      }
      for (uint32_t k = 0; k < length && col + k < phys_cols; ++k) cells.push_back({row, col + k});
    } else if (kind < 62) {
      // wordline defect over the whole raw row
      for (uint32_t c = 0; c < phys_cols; ++c) cells.push_back({row, c});
    } else if (kind < 69) {
      // bitline defect over every raw row
      for (uint32_t r = 0; r < raw_rows; ++r) cells.push_back({r, col});
    } else if (kind < 75) {
      // partial bitline
      uint32_t length = 2 + below(rng, 12);
      for (uint32_t k = 0; k < length && row + k < raw_rows; ++k) cells.push_back({row + k, col});
    } else if (kind < 88) {
      // spare row: a few cells or the whole row
      if (geom.spare_rows == 0) continue;
      uint32_t spare = geom.rows() + below(rng, geom.spare_rows);
      if (below(rng, 4) == 0) {
        for (uint32_t c = 0; c < phys_cols; ++c) cells.push_back({spare, c});
      } else {
        uint32_t count = 1 + below(rng, 4);
        for (uint32_t k = 0; k < count; ++k) cells.push_back({spare, below(rng, phys_cols)});
      }
    } else {
      // spare column: a few cells or a whole bitline
      uint32_t spare = logical_cols + below(rng, geom.spare_cols * geom.col_mux);
      if (below(rng, 4) == 0) {
        for (uint32_t r = 0; r < raw_rows; ++r) cells.push_back({r, spare});
      } else {
        uint32_t count = 1 + below(rng, 3);
        for (uint32_t k = 0; k < count; ++k) cells.push_back({below(rng, raw_rows), spare});
      }
    }
  }
  return cells;
}

// Group failing cells into per-address reports as a March read pass would
void build_reports(const cpn::RepairGeom& geom, const std::vector<cpn::PhysCell>& cells,
                   uint32_t seed) {
  std::map<uint64_t, Report> by_address;
  for (const cpn::PhysCell& cell : cells) {
    uint32_t io;
    uint32_t colsel;
    cpn::phys_to_io(cell.phys_col, geom.col_mux, geom.mirror, &io, &colsel);
    uint64_t address = static_cast<uint64_t>(cell.row) * geom.col_mux + colsel;
    Report& report = by_address[address];
    report.row = cell.row;
    report.colsel = colsel;
    report.io_fail[io / 32] |= 1u << (io % 32);
  }
  reports.clear();
  for (auto& entry : by_address) reports.push_back(entry.second);

  // Later read elements see the same fails again, in either order
  std::mt19937 rng(seed ^ 0x9e3779b9u);
  size_t first_pass = reports.size();
  if (rng() % 2) {
    for (size_t i = first_pass; i-- > 0;) reports.push_back(reports[i]);
  }
}

// Independent check of the steering rules over every failing cell
bool own_valid(const cpn::RepairGeom& geom, const std::vector<cpn::FailCell>& fail_set,
               uint64_t word, std::string* why) {
  const uint32_t rows = geom.rows();
  const uint32_t width = geom.width;
  auto col_en = [&](int j) { return ((word >> (9 * j + 8)) & 1) != 0; };
  auto col_io = [&](int j) { return static_cast<uint32_t>((word >> (9 * j)) & 0xFF); };
  auto row_en = [&](int i) { return ((word >> (36 + 13 * i + 12)) & 1) != 0; };
  auto row_addr = [&](int i) { return static_cast<uint32_t>((word >> (36 + 13 * i)) & 0xFFF); };

  // Spare row i serves a logical row when enabled and not shadowed by a lower field
  auto spare_row_reads = [&](int i) {
    if (!row_en(i) || row_addr(i) >= rows) return false;
    for (int k = 0; k < i; ++k) {
      if (row_en(k) && row_addr(k) == row_addr(i)) return false;
    }
    return true;
  };
  auto spare_col_reads = [&](int j) {
    if (!col_en(j) || col_io(j) >= width) return false;
    for (int k = 0; k < j; ++k) {
      if (col_en(k) && col_io(k) == col_io(j)) return false;
    }
    return true;
  };
  auto row_remapped = [&](uint32_t row) {
    for (int i = 0; i < static_cast<int>(geom.spare_rows); ++i) {
      if (row_en(i) && row_addr(i) == row) return true;
    }
    return false;
  };
  auto io_substituted = [&](uint32_t io) {
    for (int j = 0; j < static_cast<int>(geom.spare_cols); ++j) {
      if (col_en(j) && col_io(j) == io) return true;
    }
    return false;
  };

  for (const cpn::FailCell& cell : fail_set) {
    bool row_read = cell.row < rows ? !row_remapped(cell.row)
                                    : spare_row_reads(static_cast<int>(cell.row - rows));
    bool io_read = cell.io < width ? !io_substituted(cell.io)
                                   : spare_col_reads(static_cast<int>(cell.io - width));
    if (row_read && io_read) {
      if (why) *why = "fail read at row " + std::to_string(cell.row) + " io " +
                      std::to_string(cell.io);
      return false;
    }
  }

  // Fields beyond the macro's spares stay zero
  for (int j = geom.spare_cols; j < 4; ++j) {
    if ((word >> (9 * j)) & 0x1FF) {
      if (why) *why = "field of a missing spare column set";
      return false;
    }
  }
  for (int i = geom.spare_rows; i < 2; ++i) {
    if ((word >> (36 + 13 * i)) & 0x1FFF) {
      if (why) *why = "field of a missing spare row set";
      return false;
    }
  }
  return true;
}

// An unused spare is marked bad exactly when the repair would read one of its fails
bool own_bad_marks(const cpn::RepairGeom& geom, const std::vector<cpn::FailCell>& fail_set,
                   uint64_t word, std::string* why) {
  const uint32_t rows = geom.rows();
  const uint32_t width = geom.width;
  bool col_used[4] = {false, false, false, false};
  bool row_used[2] = {false, false};
  for (int j = 0; j < static_cast<int>(geom.spare_cols); ++j) col_used[j] = (word >> (9 * j + 8)) & 1;
  for (int i = 0; i < static_cast<int>(geom.spare_rows); ++i) {
    row_used[i] = (word >> (36 + 13 * i + 12)) & 1;
  }
  auto row_remapped = [&](uint32_t row) {
    for (int i = 0; i < static_cast<int>(geom.spare_rows); ++i) {
      if (row_used[i] && ((word >> (36 + 13 * i)) & 0xFFF) == row) return true;
    }
    return false;
  };
  auto io_substituted = [&](uint32_t io) {
    for (int j = 0; j < static_cast<int>(geom.spare_cols); ++j) {
      if (col_used[j] && ((word >> (9 * j)) & 0xFF) == io) return true;
    }
    return false;
  };
  bool col_bad[4] = {false, false, false, false};
  bool row_bad[2] = {false, false};
  for (const cpn::FailCell& cell : fail_set) {
    if (cell.io >= width) {
      uint32_t j = cell.io - width;
      bool reached = cell.row < rows ? !row_remapped(cell.row) : row_used[cell.row - rows];
      if (!col_used[j] && reached) col_bad[j] = true;
    }
    if (cell.row >= rows) {
      uint32_t i = cell.row - rows;
      bool reached = cell.io < width ? !io_substituted(cell.io) : col_used[cell.io - width];
      if (!row_used[i] && reached) row_bad[i] = true;
    }
  }
  for (int j = 0; j < static_cast<int>(geom.spare_cols); ++j) {
    if (col_used[j]) continue;
    uint32_t field = (word >> (9 * j)) & 0x1FF;
    uint32_t expected = col_bad[j] ? 0xFF : 0;
    if (field != expected) {
      if (why) *why = "spare column " + std::to_string(j) + " mark " + std::to_string(field);
      return false;
    }
  }
  for (int i = 0; i < static_cast<int>(geom.spare_rows); ++i) {
    if (row_used[i]) continue;
    uint32_t field = (word >> (36 + 13 * i)) & 0x1FFF;
    uint32_t expected = row_bad[i] ? 0xFFF : 0;
    if (field != expected) {
      if (why) *why = "spare row " + std::to_string(i) + " mark " + std::to_string(field);
      return false;
    }
  }
  return true;
}

void print_case(const char* what, const std::string& why, uint64_t word) {
  if (printed >= 20) return;
  ++printed;
  std::printf("  %s: seed %u slot %d source %d word %016llx fails %zu (%s)\n", what, current_seed,
              current_slot, current_source, static_cast<unsigned long long>(word), fails.size(),
              why.c_str());
}

}  // namespace

extern "C" {

void bira_tb_geom(int slot, int depth, int width, int col_mux, int spare_cols, int spare_rows,
                  int mirror) {
  geoms[slot] = cpn::RepairGeom{static_cast<uint32_t>(depth), static_cast<uint32_t>(width),
                                static_cast<uint32_t>(col_mux), static_cast<uint32_t>(spare_cols),
                                static_cast<uint32_t>(spare_rows), mirror != 0};
}

// New map for a geometry slot; returns the number of fail reports
int bira_tb_map(int slot, int seed, int source) {
  current_slot = slot;
  current_source = source;
  current_seed = static_cast<uint32_t>(seed);
  counted = true;
  const cpn::RepairGeom& geom = geoms[slot];
  std::vector<cpn::PhysCell> cells = source ? cpn::generate_fault_map(geom, current_seed)
                                            : own_fault_map(geom, current_seed);
  fails = cpn::cells_to_fails(geom, cells);
  build_reports(geom, cells, current_seed);
  return static_cast<int>(reports.size());
}

// Directed maps: 0 no fail, 1 wordline and bitline through the spares,
// 2 cells scattered over more rows and IOs than any repair covers
int bira_tb_directed(int slot, int which) {
  current_slot = slot;
  current_source = 0;
  current_seed = static_cast<uint32_t>(which);
  counted = false;
  const cpn::RepairGeom& geom = geoms[slot];
  const uint32_t phys_cols = geom.raw_width() * geom.col_mux;
  std::vector<cpn::PhysCell> cells;
  if (which == 1) {
    uint32_t row = 300 % geom.rows();
    uint32_t col = cpn::phys_col(7 % geom.width, 0, geom.col_mux, geom.mirror);
    for (uint32_t c = 0; c < phys_cols; ++c) cells.push_back({row, c});
    for (uint32_t r = 0; r < geom.raw_rows(); ++r) cells.push_back({r, col});
  } else if (which == 2) {
    for (uint32_t k = 0; k < geom.width && k < geom.rows(); ++k) {
      uint32_t io = k;
      cells.push_back({(k * 5) % geom.rows(), cpn::phys_col(io, k % geom.col_mux, geom.col_mux,
                                                            geom.mirror)});
    }
  }
  fails = cpn::cells_to_fails(geom, cells);
  build_reports(geom, cells, current_seed);
  return static_cast<int>(reports.size());
}

void bira_tb_report(int index, int* row, int* colsel, svBitVecVal* io_fail) {
  const Report& report = reports[index];
  *row = static_cast<int>(report.row);
  *colsel = static_cast<int>(report.colsel);
  for (int w = 0; w < kRawWords; ++w) io_fail[w] = report.io_fail[w];
}

// Check one analyzer answer; returns 0 when it is acceptable
int bira_tb_check(int failed, int repairable, int overflow, long long word_in) {
  const cpn::RepairGeom& geom = geoms[current_slot];
  uint64_t word = static_cast<uint64_t>(word_in);
  cpn::RepairSolution solution;
  bool exhaustive = cpn::repair_search(geom, fails, &solution);
  int status = 0;
  Stats ignored;
  Stats* groups[3] = {&totals, &per_geom[current_slot], &per_source[current_source]};
  if (!counted) groups[0] = groups[1] = groups[2] = &ignored;
  for (Stats* group : groups) {
    group->maps++;
    if (exhaustive) group->exhaustive++;
    if (exhaustive && repairable) group->found++;
  }

  if ((failed != 0) != !fails.empty() || (overflow && repairable) || (!repairable && word)) {
    for (Stats* group : groups) group->flags++;
    print_case("flags", "failed " + std::to_string(failed) + " repairable " +
                            std::to_string(repairable) + " overflow " + std::to_string(overflow),
               word);
    status = 1;
  }
  if (repairable) {
    std::string why;
    bool valid = own_valid(geom, fails, word, &why);
    std::string model_why;
    bool model_valid = cpn::repair_valid(geom, fails, word, &model_why);
    if (!valid || !model_valid) {
      for (Stats* group : groups) group->invalid++;
      print_case("invalid repair", why.empty() ? model_why : why, word);
      status = 1;
    } else if (!own_bad_marks(geom, fails, word, &why)) {
      for (Stats* group : groups) group->bad_marks++;
      print_case("bad-spare marks", why, word);
      status = 1;
    }
  } else if (exhaustive && printed < 20) {
    print_case("missed repair", "exhaustive word " + std::to_string(solution.word), word);
  }
  return status;
}

void bira_tb_progress(int done) {
  std::printf("  %d maps, found %ld of %ld exhaustive repairs, %ld invalid\n", done, totals.found,
              totals.exhaustive, totals.invalid);
  std::fflush(stdout);
}

// Print the measurement; returns the number of failed checks
int bira_tb_summary() {
  for (int slot = 0; slot < kGeomSlots; ++slot) {
    const Stats& s = per_geom[slot];
    const cpn::RepairGeom& g = geoms[slot];
    std::printf("  geometry %d (%u x %u, mux %u, %u spare columns, %u spare rows): %ld maps, "
                "%ld of %ld repairs found\n",
                slot, g.depth, g.width, g.col_mux, g.spare_cols, g.spare_rows, s.maps, s.found,
                s.exhaustive);
  }
  for (int source = 0; source < 2; ++source) {
    const Stats& s = per_source[source];
    std::printf("  %s generator: %ld maps, %ld of %ld repairs found\n",
                source ? "model" : "testbench", s.maps, s.found, s.exhaustive);
  }
  double coverage = totals.exhaustive ? 100.0 * totals.found / totals.exhaustive : 100.0;
  std::printf("BIRA coverage: found/exhaustive = %.2f%% (requirement >= 98%%)\n", coverage);
  std::printf("  %ld maps, %ld repairable, %ld invalid repairs, %ld wrong bad-spare marks, "
              "%ld wrong flags\n",
              totals.maps, totals.exhaustive, totals.invalid, totals.bad_marks, totals.flags);
  int failures = 0;
  std::printf("%s bira_coverage\n", coverage >= 98.0 ? "PASS" : "FAIL");
  if (coverage < 98.0) failures++;
  std::printf("%s bira_valid_repairs\n", totals.invalid == 0 ? "PASS" : "FAIL");
  if (totals.invalid) failures++;
  std::printf("%s bira_bad_spare_marks\n", totals.bad_marks == 0 ? "PASS" : "FAIL");
  if (totals.bad_marks) failures++;
  std::printf("%s bira_result_flags\n", totals.flags == 0 ? "PASS" : "FAIL");
  if (totals.flags) failures++;
  std::fflush(stdout);
  return failures;
}

}  // extern "C"
