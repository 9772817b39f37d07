// Redundancy analyzer model following the fail-table rules

#ifndef CPN_BIRA_MODEL_H
#define CPN_BIRA_MODEL_H

#include <bitset>
#include <cstdint>
#include <vector>

#include "cpn_mem_model.h"

namespace cpn {
namespace mem {

// Fail table and row-only search as the analyzer rules describe them. Used to
// see where the rules, read literally, give up on a repairable macro.
class BiraModel {
 public:
  // table_rows and table_cols are the largest spare rows and columns of the configuration
  BiraModel(const RepairGeom& geom, uint32_t max_spare_rows, uint32_t max_spare_cols);

  // Frees the entries kept only for a spare that has become unusable, and
  // records nothing more for it (a candidate fix of the table rules)
  void set_prune_unusable(bool prune) { prune_unusable_ = prune; }

  void report(uint32_t raw_row, const RawBits& io_fail);
  // Reports in address order from a set of failing cells
  void report_cells(const std::vector<FailCell>& cells);

  bool overflow() const { return overflow_; }
  // Runs the search; returns repairable and the word
  bool analyze(uint64_t* word, int* nodes);

 private:
  using IoSet = std::bitset<160>;
  struct RowEntry {
    uint32_t row;
    bool must = false;
    IoSet ios;
    uint32_t spare_cols = 0;
  };
  struct IoEntry {
    uint32_t io;
    bool must = false;
    uint32_t count = 0;
    uint32_t spare_rows = 0;
  };

  RowEntry* find_row(uint32_t row);
  IoEntry* find_io(uint32_t io);
  IoEntry* io_entry(uint32_t io);
  bool node_valid(const std::vector<int>& rows, const int spare_of[2], uint64_t* word);

  RepairGeom geom_;
  size_t row_capacity_;
  size_t io_capacity_;
  std::vector<RowEntry> rows_;
  std::vector<IoEntry> ios_;
  uint32_t col_count_[4] = {0, 0, 0, 0};
  bool col_unusable_[4] = {false, false, false, false};
  uint32_t row_count_[2] = {0, 0};
  bool row_unusable_[2] = {false, false};
  bool cross_[2][4] = {};
  bool overflow_ = false;
  bool prune_unusable_ = false;

  void prune();
};

}  // namespace mem
}  // namespace cpn

#endif
