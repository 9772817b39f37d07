// Exhaustive repair search

#include "cpn_repair_search.h"

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdio>
#include <random>

namespace cpn {

namespace {

constexpr int kMaxIo = 160;
using IoSet = std::bitset<kMaxIo>;

struct RowEntry {
  uint32_t row;
  IoSet mask;
};

// Repair word field positions
constexpr int kColBits = 9;
constexpr int kRowBase = 36;
constexpr int kRowBits = 13;
constexpr uint32_t kIoAllOnes = 0xFF;
constexpr uint32_t kRowAllOnes = 0xFFF;

bool col_en(uint64_t word, int j) { return (word >> (j * kColBits + 8)) & 1; }
uint32_t col_io(uint64_t word, int j) { return (word >> (j * kColBits)) & 0xFF; }
bool row_en(uint64_t word, int i) { return (word >> (kRowBase + i * kRowBits + 12)) & 1; }
uint32_t row_field(uint64_t word, int i) {
  return (word >> (kRowBase + i * kRowBits)) & 0xFFF;
}

bool has_row(const std::vector<uint32_t>& rows, uint32_t row) {
  return std::find(rows.begin(), rows.end(), row) != rows.end();
}

// Classic row and column cover of the logical fails, with must-repair first
class Cover {
 public:
  uint64_t nodes = 0;

  bool solve(const std::vector<RowEntry>& list, std::vector<uint32_t>& rows, IoSet& cols,
             int rows_left, int cols_left) {
    ++nodes;

    // collect what is still uncovered
    std::vector<RowEntry> open;
    open.reserve(list.size());
    for (const RowEntry& entry : list) {
      if (has_row(rows, entry.row)) continue;
      IoSet rest = entry.mask & ~cols;
      if (rest.any()) open.push_back({entry.row, rest});
    }
    if (open.empty()) return true;

    // take a row with more fails than free columns
    for (const RowEntry& entry : open) {
      if (static_cast<int>(entry.mask.count()) > cols_left) {
        if (rows_left == 0) return false;
        rows.push_back(entry.row);
        if (solve(open, rows, cols, rows_left - 1, cols_left)) return true;
        rows.pop_back();
        return false;
      }
    }

    // take an IO failing in more rows than free spare rows
    if (static_cast<int>(open.size()) > rows_left) {
      std::array<int, kMaxIo> count{};
      for (const RowEntry& entry : open) {
        for (size_t io = entry.mask._Find_first(); io < kMaxIo; io = entry.mask._Find_next(io)) {
          if (++count[io] > rows_left) {
            if (cols_left == 0) return false;
            cols.set(io);
            if (solve(open, rows, cols, rows_left, cols_left - 1)) return true;
            cols.reset(io);
            return false;
          }
        }
      }
    }

    // finish when only one kind of spare is left
    if (cols_left == 0) {
      if (static_cast<int>(open.size()) > rows_left) return false;
      for (const RowEntry& entry : open) rows.push_back(entry.row);
      return true;
    }
    if (rows_left == 0) {
      IoSet all;
      for (const RowEntry& entry : open) all |= entry.mask;
      if (static_cast<int>(all.count()) > cols_left) return false;
      cols |= all;
      return true;
    }

    // branch: the first open row takes a spare row, or all its IOs take spare columns
    const RowEntry first = open.front();
    rows.push_back(first.row);
    if (solve(open, rows, cols, rows_left - 1, cols_left)) return true;
    rows.pop_back();
    cols |= first.mask;
    if (solve(open, rows, cols, rows_left, cols_left - static_cast<int>(first.mask.count()))) {
      return true;
    }
    cols ^= first.mask;
    return false;
  }
};

struct Combo {
  unsigned row_mask;
  unsigned col_mask;
  int size;
};

uint32_t next_random(std::mt19937& rng, uint32_t range) {
  return range == 0 ? 0 : static_cast<uint32_t>(rng() % range);
}

}  // namespace

int RepairSolution::spares_used() const {
  int used = 0;
  for (int io : col_io) used += io >= 0;
  for (int row : row_addr) used += row >= 0;
  return used;
}

uint32_t phys_col(uint32_t io, uint32_t colsel, uint32_t col_mux, bool mirror) {
  uint32_t select = (mirror && (io & 1)) ? (col_mux - 1 - colsel) : colsel;
  return io * col_mux + select;
}

void phys_to_io(uint32_t phys, uint32_t col_mux, bool mirror, uint32_t* io, uint32_t* colsel) {
  *io = phys / col_mux;
  uint32_t select = phys % col_mux;
  *colsel = (mirror && (*io & 1)) ? (col_mux - 1 - select) : select;
}

uint64_t encode_repair_word(const int col_io_in[4], const int row_addr_in[2],
                            const bool col_bad[4], const bool row_bad[2]) {
  uint64_t word = 0;
  for (int j = 0; j < 4; ++j) {
    uint64_t field = 0;
    if (col_io_in[j] >= 0) {
      field = (1u << 8) | (static_cast<uint32_t>(col_io_in[j]) & 0xFF);
    } else if (col_bad[j]) {
      field = kIoAllOnes;
    }
    word |= field << (j * kColBits);
  }
  for (int i = 0; i < 2; ++i) {
    uint64_t field = 0;
    if (row_addr_in[i] >= 0) {
      field = (1u << 12) | (static_cast<uint32_t>(row_addr_in[i]) & 0xFFF);
    } else if (row_bad[i]) {
      field = kRowAllOnes;
    }
    word |= field << (kRowBase + i * kRowBits);
  }
  return word;
}

uint32_t steer_row(const RepairGeom& geom, uint64_t word, uint32_t row) {
  for (uint32_t i = 0; i < geom.spare_rows && i < 2; ++i) {
    if (row_en(word, i) && row_field(word, i) == row) return geom.rows() + i;
  }
  return row;
}

uint32_t steer_io(const RepairGeom& geom, uint64_t word, uint32_t io) {
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    uint32_t target = col_io(word, j);
    if (col_en(word, j) && target < geom.width && target == io) return geom.width + j;
  }
  return io;
}

bool repair_valid(const RepairGeom& geom, const std::vector<FailCell>& fails, uint64_t word,
                  std::string* why) {
  const uint32_t rows = geom.rows();

  // physical row to the logical row that reads it, or -1
  auto row_reader = [&](uint32_t raw_row) -> int64_t {
    if (raw_row < rows) return steer_row(geom, word, raw_row) == raw_row ? int64_t{raw_row} : -1;
    uint32_t spare = raw_row - rows;
    if (spare >= geom.spare_rows || !row_en(word, spare)) return -1;
    uint32_t target = row_field(word, spare);
    if (target >= rows) return -1;
    return steer_row(geom, word, target) == raw_row ? int64_t{target} : -1;
  };
  auto io_reader = [&](uint32_t raw_io) -> int64_t {
    if (raw_io < geom.width) return steer_io(geom, word, raw_io) == raw_io ? int64_t{raw_io} : -1;
    uint32_t spare = raw_io - geom.width;
    if (spare >= geom.spare_cols || !col_en(word, spare)) return -1;
    uint32_t target = col_io(word, spare);
    if (target >= geom.width) return -1;
    return steer_io(geom, word, target) == raw_io ? int64_t{target} : -1;
  };

  for (const FailCell& fail : fails) {
    int64_t logical_row = row_reader(fail.row);
    int64_t logical_io = io_reader(fail.io);
    if (logical_row >= 0 && logical_io >= 0) {
      if (why) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "logical row %lld IO %lld reads failing raw row %u IO %u",
                      static_cast<long long>(logical_row), static_cast<long long>(logical_io),
                      fail.row, fail.io);
        *why = text;
      }
      return false;
    }
  }
  return true;
}

bool repair_search(const RepairGeom& geom, const std::vector<FailCell>& fails_in,
                   RepairSolution* solution, bool mark_bad) {
  *solution = RepairSolution();
  const uint32_t rows = geom.rows();
  const uint32_t width = geom.width;
  const int spare_rows = static_cast<int>(std::min<uint32_t>(geom.spare_rows, 2));
  const int spare_cols = static_cast<int>(std::min<uint32_t>(geom.spare_cols, 4));

  // sort fails into the logical array and the spares
  std::vector<FailCell> fails = fails_in;
  std::sort(fails.begin(), fails.end(), [](const FailCell& x, const FailCell& y) {
    return x.row != y.row ? x.row < y.row : x.io < y.io;
  });
  std::vector<RowEntry> logical;
  IoSet spare_row_fails[2];
  std::vector<uint32_t> spare_col_rows[4];
  bool cross[2][4] = {};
  for (const FailCell& fail : fails) {
    bool row_spare = fail.row >= rows;
    bool io_spare = fail.io >= width;
    if (fail.row >= rows + spare_rows || fail.io >= width + spare_cols) continue;
    if (!row_spare && !io_spare) {
      if (logical.empty() || logical.back().row != fail.row) logical.push_back({fail.row, {}});
      logical.back().mask.set(fail.io);
    } else if (row_spare && !io_spare) {
      spare_row_fails[fail.row - rows].set(fail.io);
    } else if (!row_spare && io_spare) {
      std::vector<uint32_t>& list = spare_col_rows[fail.io - width];
      if (list.empty() || list.back() != fail.row) list.push_back(fail.row);
    } else {
      cross[fail.row - rows][fail.io - width] = true;
    }
  }

  // must-repair over the whole budget until nothing changes
  std::vector<char> taken(logical.size(), 0);
  std::vector<uint32_t> must_rows;
  IoSet must_cols;
  int must_col_count = 0;
  for (bool changed = true; changed;) {
    changed = false;
    int rows_left = spare_rows - static_cast<int>(must_rows.size());
    int cols_left = spare_cols - must_col_count;
    for (size_t k = 0; k < logical.size(); ++k) {
      if (taken[k]) continue;
      if (static_cast<int>((logical[k].mask & ~must_cols).count()) > cols_left) {
        taken[k] = 1;
        must_rows.push_back(logical[k].row);
        --rows_left;
        changed = true;
      }
    }
    if (rows_left < 0) return false;
    std::vector<int> count(width, 0);
    for (size_t k = 0; k < logical.size(); ++k) {
      if (taken[k]) continue;
      IoSet rest = logical[k].mask & ~must_cols;
      for (size_t io = rest._Find_first(); io < kMaxIo; io = rest._Find_next(io)) ++count[io];
    }
    for (uint32_t io = 0; io < width; ++io) {
      if (count[io] > rows_left) {
        must_cols.set(io);
        ++must_col_count;
        changed = true;
      }
    }
    if (must_col_count > spare_cols) return false;
  }
  std::vector<RowEntry> reduced;
  for (size_t k = 0; k < logical.size(); ++k) {
    if (taken[k]) continue;
    IoSet rest = logical[k].mask & ~must_cols;
    if (rest.any()) reduced.push_back({logical[k].row, rest});
  }
  {
    int rows_left = spare_rows - static_cast<int>(must_rows.size());
    int cols_left = spare_cols - must_col_count;
    if (static_cast<int>(reduced.size()) > rows_left + cols_left * rows_left) return false;
  }

  // rule out spares whose own fails can never be covered
  bool row_usable[2] = {false, false};
  bool col_usable[4] = {false, false, false, false};
  for (int i = 0; i < spare_rows; ++i) {
    row_usable[i] = static_cast<int>(spare_row_fails[i].count()) <= spare_cols;
  }
  for (int j = 0; j < spare_cols; ++j) {
    col_usable[j] = static_cast<int>(spare_col_rows[j].size()) <= spare_rows;
  }

  // try every set of spares in use, fewest first
  std::vector<Combo> combos;
  for (unsigned row_mask = 0; row_mask < (1u << spare_rows); ++row_mask) {
    for (unsigned col_mask = 0; col_mask < (1u << spare_cols); ++col_mask) {
      combos.push_back({row_mask, col_mask,
                        __builtin_popcount(row_mask) + __builtin_popcount(col_mask)});
    }
  }
  std::stable_sort(combos.begin(), combos.end(),
                   [](const Combo& x, const Combo& y) { return x.size < y.size; });

  Cover cover;
  for (const Combo& combo : combos) {
    int row_budget = __builtin_popcount(combo.row_mask);
    int col_budget = __builtin_popcount(combo.col_mask);
    if (row_budget < static_cast<int>(must_rows.size()) || col_budget < must_col_count) continue;

    bool possible = true;
    std::vector<uint32_t> chosen_rows = must_rows;
    IoSet chosen_cols = must_cols;
    for (int i = 0; i < spare_rows && possible; ++i) {
      if (!(combo.row_mask >> i & 1)) continue;
      if (!row_usable[i]) possible = false;
      chosen_cols |= spare_row_fails[i];
      for (int j = 0; j < spare_cols; ++j) {
        if ((combo.col_mask >> j & 1) && cross[i][j]) possible = false;
      }
    }
    for (int j = 0; j < spare_cols && possible; ++j) {
      if (!(combo.col_mask >> j & 1)) continue;
      if (!col_usable[j]) {
        possible = false;
        break;
      }
      for (uint32_t row : spare_col_rows[j]) {
        if (!has_row(chosen_rows, row)) chosen_rows.push_back(row);
      }
    }
    if (!possible) continue;
    int rows_left = row_budget - static_cast<int>(chosen_rows.size());
    int cols_left = col_budget - static_cast<int>(chosen_cols.count());
    if (rows_left < 0 || cols_left < 0) continue;

    if (!cover.solve(reduced, chosen_rows, chosen_cols, rows_left, cols_left)) continue;

    // hand out the chosen spares in index order
    solution->repairable = true;
    size_t next_row = 0;
    for (int i = 0; i < spare_rows; ++i) {
      if ((combo.row_mask >> i & 1) && next_row < chosen_rows.size()) {
        solution->row_addr[i] = static_cast<int>(chosen_rows[next_row++]);
      }
    }
    int next_io = static_cast<int>(chosen_cols._Find_first());
    for (int j = 0; j < spare_cols; ++j) {
      if ((combo.col_mask >> j & 1) && next_io < kMaxIo) {
        solution->col_io[j] = next_io;
        next_io = static_cast<int>(chosen_cols._Find_next(next_io));
      }
    }
    break;
  }
  solution->nodes = cover.nodes;
  if (!solution->repairable) return false;

  // mark unused spares that would read a fail
  if (mark_bad) {
    auto row_replaced = [&](uint32_t row) {
      for (int i = 0; i < spare_rows; ++i) {
        if (solution->row_addr[i] == static_cast<int>(row)) return true;
      }
      return false;
    };
    auto io_replaced = [&](uint32_t io) {
      for (int j = 0; j < spare_cols; ++j) {
        if (solution->col_io[j] == static_cast<int>(io)) return true;
      }
      return false;
    };
    for (int j = 0; j < spare_cols; ++j) {
      if (solution->col_io[j] >= 0) continue;
      bool bad = false;
      for (uint32_t row : spare_col_rows[j]) bad = bad || !row_replaced(row);
      for (int i = 0; i < spare_rows; ++i) bad = bad || (solution->row_addr[i] >= 0 && cross[i][j]);
      solution->col_bad[j] = bad;
    }
    for (int i = 0; i < spare_rows; ++i) {
      if (solution->row_addr[i] >= 0) continue;
      bool bad = false;
      const IoSet& mask = spare_row_fails[i];
      for (size_t io = mask._Find_first(); io < kMaxIo; io = mask._Find_next(io)) {
        bad = bad || !io_replaced(io);
      }
      for (int j = 0; j < spare_cols; ++j) bad = bad || (solution->col_io[j] >= 0 && cross[i][j]);
      solution->row_bad[i] = bad;
    }
  }
  solution->word =
      encode_repair_word(solution->col_io, solution->row_addr, solution->col_bad, solution->row_bad);
  return true;
}

std::vector<FailCell> cells_to_fails(const RepairGeom& geom, const std::vector<PhysCell>& cells) {
  std::vector<FailCell> fails;
  fails.reserve(cells.size());
  for (const PhysCell& cell : cells) {
    uint32_t io;
    uint32_t colsel;
    phys_to_io(cell.phys_col, geom.col_mux, geom.mirror, &io, &colsel);
    fails.push_back({cell.row, io});
  }
  std::sort(fails.begin(), fails.end(), [](const FailCell& x, const FailCell& y) {
    return x.row != y.row ? x.row < y.row : x.io < y.io;
  });
  fails.erase(std::unique(fails.begin(), fails.end(),
                          [](const FailCell& x, const FailCell& y) {
                            return x.row == y.row && x.io == y.io;
                          }),
              fails.end());
  return fails;
}

std::vector<PhysCell> generate_fault_map(const RepairGeom& geom, uint32_t seed) {
  std::mt19937 rng(seed * 2654435761u + 12345u);
  const uint32_t raw_rows = geom.raw_rows();
  const uint32_t phys_cols = geom.raw_width() * geom.col_mux;
  const uint32_t logical_phys_cols = geom.width * geom.col_mux;
  std::vector<PhysCell> cells;

  // pick a defect count and a kind for each
  uint32_t defects = 1 + next_random(rng, 6);
  for (uint32_t d = 0; d < defects; ++d) {
    uint32_t kind = next_random(rng, 100);
    uint32_t row = next_random(rng, raw_rows);
    uint32_t col = next_random(rng, phys_cols);
    if (kind < 30) {
      cells.push_back({row, col});
    } else if (kind < 60) {
      // run along a row, often starting just below a column-mux group boundary
      uint32_t length = 2 + next_random(rng, 7);
      if (next_random(rng, 2) == 0) {
        uint32_t group = next_random(rng, geom.raw_width());
        uint32_t back = next_random(rng, length - 1);
        col = group * geom.col_mux + geom.col_mux - 1 >= back ?
                  group * geom.col_mux + geom.col_mux - 1 - back : 0;
      }
      for (uint32_t k = 0; k < length && col + k < phys_cols; ++k) cells.push_back({row, col + k});
    } else if (kind < 68) {
      // block of two rows
      uint32_t length = 1 + next_random(rng, 4);
      for (uint32_t r = row; r < row + 2 && r < raw_rows; ++r) {
        for (uint32_t k = 0; k < length && col + k < phys_cols; ++k) cells.push_back({r, col + k});
      }
    } else if (kind < 74) {
      // run down a physical column
      uint32_t length = 2 + next_random(rng, 7);
      for (uint32_t k = 0; k < length && row + k < raw_rows; ++k) cells.push_back({row + k, col});
    } else if (kind < 80) {
      // wordline defect
      for (uint32_t c = 0; c < phys_cols; ++c) cells.push_back({row, c});
    } else if (kind < 86) {
      // bitline defect
      for (uint32_t r = 0; r < raw_rows; ++r) cells.push_back({r, col});
    } else if (kind < 93) {
      // defect inside a spare row, or a logical cell when there is none
      uint32_t spare = geom.spare_rows ? geom.rows() + next_random(rng, geom.spare_rows) : row;
      uint32_t count = 1 + next_random(rng, 3);
      for (uint32_t k = 0; k < count; ++k) cells.push_back({spare, next_random(rng, phys_cols)});
    } else {
      // defect inside a spare column
      uint32_t spare = logical_phys_cols + next_random(rng, geom.spare_cols * geom.col_mux);
      uint32_t count = 1 + next_random(rng, 3);
      for (uint32_t k = 0; k < count; ++k) cells.push_back({next_random(rng, raw_rows), spare});
    }
  }
  return cells;
}

}  // namespace cpn

// C entry points

namespace {

struct CContext {
  cpn::RepairGeom geom{64, 8, 4, 1, 0, false};
  std::vector<cpn::FailCell> fails;
  std::vector<cpn::PhysCell> cells;
};

CContext& context() {
  static CContext instance;
  return instance;
}

cpn::RepairGeom make_geom(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                          int mirror) {
  return cpn::RepairGeom{static_cast<uint32_t>(depth), static_cast<uint32_t>(width),
                         static_cast<uint32_t>(col_mux), static_cast<uint32_t>(spare_cols),
                         static_cast<uint32_t>(spare_rows), mirror != 0};
}

std::vector<cpn::FailCell> make_fails(int num_fails, const int* raw_rows, const int* raw_ios) {
  std::vector<cpn::FailCell> fails;
  for (int k = 0; k < num_fails; ++k) {
    fails.push_back({static_cast<uint32_t>(raw_rows[k]), static_cast<uint32_t>(raw_ios[k])});
  }
  return fails;
}

}  // namespace

extern "C" {

void cpn_repair_begin(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                      int mirror) {
  context().geom = make_geom(depth, width, col_mux, spare_cols, spare_rows, mirror);
  context().fails.clear();
  context().cells.clear();
}

void cpn_repair_add_fail(int raw_row, int raw_io) {
  context().fails.push_back({static_cast<uint32_t>(raw_row), static_cast<uint32_t>(raw_io)});
}

void cpn_repair_add_fail_phys(int raw_row, int phys_col) {
  uint32_t io;
  uint32_t colsel;
  cpn::phys_to_io(static_cast<uint32_t>(phys_col), context().geom.col_mux, context().geom.mirror,
                  &io, &colsel);
  context().fails.push_back({static_cast<uint32_t>(raw_row), io});
}

int cpn_repair_num_fails(void) { return static_cast<int>(context().fails.size()); }

int cpn_repair_solve(unsigned long long* word) {
  cpn::RepairSolution solution;
  bool ok = cpn::repair_search(context().geom, context().fails, &solution);
  *word = ok ? solution.word : 0;
  return ok ? 1 : 0;
}

int cpn_repair_check(unsigned long long word) {
  return cpn::repair_valid(context().geom, context().fails, word) ? 1 : 0;
}

int cpn_fault_map_generate(unsigned int seed) {
  CContext& ctx = context();
  ctx.cells = cpn::generate_fault_map(ctx.geom, seed);
  ctx.fails = cpn::cells_to_fails(ctx.geom, ctx.cells);
  return static_cast<int>(ctx.cells.size());
}

int cpn_fault_map_cell(int index, int* raw_row, int* phys_col) {
  const CContext& ctx = context();
  if (index < 0 || index >= static_cast<int>(ctx.cells.size())) return 0;
  *raw_row = static_cast<int>(ctx.cells[index].row);
  *phys_col = static_cast<int>(ctx.cells[index].phys_col);
  return 1;
}

int cpn_repair_search_c(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                        int mirror, int num_fails, const int* raw_rows, const int* raw_ios,
                        unsigned long long* word) {
  cpn::RepairSolution solution;
  bool ok = cpn::repair_search(make_geom(depth, width, col_mux, spare_cols, spare_rows, mirror),
                               make_fails(num_fails, raw_rows, raw_ios), &solution);
  *word = ok ? solution.word : 0;
  return ok ? 1 : 0;
}

int cpn_repair_valid_c(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                       int mirror, int num_fails, const int* raw_rows, const int* raw_ios,
                       unsigned long long word) {
  return cpn::repair_valid(make_geom(depth, width, col_mux, spare_cols, spare_rows, mirror),
                           make_fails(num_fails, raw_rows, raw_ios), word)
             ? 1
             : 0;
}

}  // extern "C"
