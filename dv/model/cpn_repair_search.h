// Exhaustive repair search
//
// Decides whether a macro with a given fail map can be repaired with its spare
// rows and spare columns, and returns one repair if it can. Fails are given in
// raw coordinates: a raw row (logical rows 0 to D/X - 1, spare row i at
// D/X + i) and a raw IO (logical IOs 0 to W - 1, spare column j at W + j).
// A spare column replaces a whole IO (all X physical columns of it) and a
// spare row one physical row, so a fail is fully described by (row, IO).
//
// A repair is valid when every logical cell, after row remap and column
// substitution, lands on a physical cell without a fail. Fails inside spare
// rows and spare columns therefore count, and a spare is usable exactly when
// its fails fall outside the cells the chosen repair reads through it.
//
// The search is exact: it returns "unrepairable" only if no assignment of
// spares gives a valid repair. Among valid repairs it prefers the one using
// the fewest spares.
//
// C++ use:
//   cpn::RepairGeom geom{16384, 144, 16, 4, 2, true};
//   std::vector<cpn::FailCell> fails = {{300, 7}, {300, 144}, ...};
//   cpn::RepairSolution solution;
//   bool ok = cpn::repair_search(geom, fails, &solution);
//   uint64_t word = solution.word;            // cpn_repair_word_t encoding
//   bool valid = cpn::repair_valid(geom, fails, word);
//
// C / DPI use (one context, not thread safe):
//   import "DPI-C" function void cpn_repair_begin(input int depth, input int width,
//       input int col_mux, input int spare_cols, input int spare_rows, input int mirror);
//   import "DPI-C" function void cpn_repair_add_fail(input int raw_row, input int raw_io);
//   import "DPI-C" function void cpn_repair_add_fail_phys(input int raw_row, input int phys_col);
//   import "DPI-C" function int cpn_repair_solve(output longint unsigned word);
//   import "DPI-C" function int cpn_repair_check(input longint unsigned word);
//   import "DPI-C" function int cpn_repair_num_fails();
//   import "DPI-C" function int cpn_fault_map_generate(input int unsigned seed);
//   import "DPI-C" function int cpn_fault_map_cell(input int index, output int raw_row,
//       output int phys_col);
// cpn_repair_solve returns 1 and the repair word when repairable, 0 otherwise
// (word zero). cpn_repair_check returns 1 when the word is a valid repair of
// the fails added since cpn_repair_begin. cpn_fault_map_generate replaces the
// fails with a seeded random map for the current geometry and returns its
// cell count; cpn_fault_map_cell reads the cells back in physical coordinates
// (raw row, physical column as given by cpn_phys_col over the raw IOs).

#ifndef CPN_REPAIR_SEARCH_H
#define CPN_REPAIR_SEARCH_H

#include <stdint.h>

#ifdef __cplusplus
#include <string>
#include <vector>

namespace cpn {

struct RepairGeom {
  uint32_t depth;       // logical words, power of two
  uint32_t width;       // logical IOs W
  uint32_t col_mux;     // X, 4, 8 or 16
  uint32_t spare_cols;  // 1 to 4
  uint32_t spare_rows;  // 0 to 2
  bool mirror;

  uint32_t rows() const { return depth / col_mux; }
  uint32_t raw_rows() const { return rows() + spare_rows; }
  uint32_t raw_width() const { return width + spare_cols; }
};

struct FailCell {
  uint32_t row;  // raw row
  uint32_t io;   // raw IO
};

struct RepairSolution {
  bool repairable = false;
  int col_io[4] = {-1, -1, -1, -1};  // IO given to spare column j, or -1
  int row_addr[2] = {-1, -1};        // logical row given to spare row i, or -1
  bool col_bad[4] = {false, false, false, false};  // unused and unusable
  bool row_bad[2] = {false, false};
  uint64_t word = 0;                 // cpn_repair_word_t
  uint64_t nodes = 0;                // search nodes visited
  int spares_used() const;
};

// Physical column of raw IO io at column select colsel (cpn_phys_col)
uint32_t phys_col(uint32_t io, uint32_t colsel, uint32_t col_mux, bool mirror);

// Raw IO and column select of a physical column
void phys_to_io(uint32_t phys_col, uint32_t col_mux, bool mirror, uint32_t* io,
                uint32_t* colsel);

// Repair word fields (cpn_repair_word_t)
uint64_t encode_repair_word(const int col_io[4], const int row_addr[2],
                            const bool col_bad[4], const bool row_bad[2]);

// Exact search. Marks unused spares that have a fail in a cell the repair
// would read through them as bad (disabled field, index all ones) when
// mark_bad is set.
bool repair_search(const RepairGeom& geom, const std::vector<FailCell>& fails,
                   RepairSolution* solution, bool mark_bad = true);

// Applies the wrapper's steering to every logical cell and reports whether
// none lands on a fail. Follows the steering rules exactly: lowest matching
// field wins, fields beyond the macro's spares and IOs at or above W are
// ignored. why, if given, receives the first failing logical cell.
bool repair_valid(const RepairGeom& geom, const std::vector<FailCell>& fails,
                  uint64_t word, std::string* why = nullptr);

// Steering of one logical cell under a repair word (pending bits all clear)
uint32_t steer_row(const RepairGeom& geom, uint64_t word, uint32_t row);
uint32_t steer_io(const RepairGeom& geom, uint64_t word, uint32_t io);

// Fault map kinds of the seeded generator
enum class FaultKind { kCell, kCluster, kRowLine, kColumnLine, kSpareRow, kSpareColumn };

struct PhysCell {
  uint32_t row;       // raw row
  uint32_t phys_col;  // physical column over the raw IOs
};

// Seeded random fault map in physical coordinates: single cells, clusters of
// 2 to 8 adjacent cells along a row (crossing column-mux groups), row and
// column line defects, and defects inside spare rows and spare columns.
std::vector<PhysCell> generate_fault_map(const RepairGeom& geom, uint32_t seed);

// Physical cells to (raw row, raw IO) fails, duplicates merged
std::vector<FailCell> cells_to_fails(const RepairGeom& geom,
                                     const std::vector<PhysCell>& cells);

}  // namespace cpn

extern "C" {
#endif

void cpn_repair_begin(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                      int mirror);
void cpn_repair_add_fail(int raw_row, int raw_io);
void cpn_repair_add_fail_phys(int raw_row, int phys_col);
int cpn_repair_num_fails(void);
int cpn_repair_solve(unsigned long long* word);
int cpn_repair_check(unsigned long long word);
int cpn_fault_map_generate(unsigned int seed);
int cpn_fault_map_cell(int index, int* raw_row, int* phys_col);

// Whole-array form for C callers
int cpn_repair_search_c(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                        int mirror, int num_fails, const int* raw_rows, const int* raw_ios,
                        unsigned long long* word);
int cpn_repair_valid_c(int depth, int width, int col_mux, int spare_cols, int spare_rows,
                       int mirror, int num_fails, const int* raw_rows, const int* raw_ios,
                       unsigned long long word);

#ifdef __cplusplus
}
#endif

#endif
