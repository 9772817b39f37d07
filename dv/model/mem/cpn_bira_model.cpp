// Redundancy analyzer model following the fail-table rules

#include "cpn_bira_model.h"

#include <algorithm>
#include <map>

namespace cpn {
namespace mem {

BiraModel::BiraModel(const RepairGeom& geom, uint32_t max_spare_rows, uint32_t max_spare_cols)
    : geom_(geom),
      row_capacity_(max_spare_rows + 2 * max_spare_cols * max_spare_rows),
      io_capacity_(max_spare_cols + 2 * max_spare_rows * max_spare_cols) {}

BiraModel::RowEntry* BiraModel::find_row(uint32_t row) {
  for (RowEntry& entry : rows_) {
    if (entry.row == row) return &entry;
  }
  return nullptr;
}

BiraModel::IoEntry* BiraModel::find_io(uint32_t io) {
  for (IoEntry& entry : ios_) {
    if (entry.io == io) return &entry;
  }
  return nullptr;
}

BiraModel::IoEntry* BiraModel::io_entry(uint32_t io) {
  IoEntry* entry = find_io(io);
  if (entry) return entry;
  if (ios_.size() >= io_capacity_) {
    overflow_ = true;
    return nullptr;
  }
  IoEntry added;
  added.io = io;
  ios_.push_back(added);
  return &ios_.back();
}

void BiraModel::prune() {
  uint32_t dead_cols = 0;
  for (uint32_t j = 0; j < 4; ++j) dead_cols |= (col_unusable_[j] ? 1u : 0u) << j;
  uint32_t dead_rows = (row_unusable_[0] ? 1u : 0u) | (row_unusable_[1] ? 2u : 0u);
  for (RowEntry& entry : rows_) entry.spare_cols &= ~dead_cols;
  rows_.erase(std::remove_if(rows_.begin(), rows_.end(),
                             [](const RowEntry& entry) {
                               return !entry.must && entry.ios.none() && entry.spare_cols == 0;
                             }),
              rows_.end());
  for (IoEntry& entry : ios_) entry.spare_rows &= ~dead_rows;
  ios_.erase(std::remove_if(ios_.begin(), ios_.end(),
                            [](const IoEntry& entry) {
                              return !entry.must && entry.count == 0 && entry.spare_rows == 0;
                            }),
             ios_.end());
}

void BiraModel::report(uint32_t raw_row, const RawBits& io_fail) {
  const uint32_t rows = geom_.rows();
  std::vector<uint32_t> logical;
  uint32_t spare_cols = 0;
  for (uint32_t io = 0; io < geom_.raw_width(); ++io) {
    if (!io_fail.get(io)) continue;
    if (io < geom_.width) {
      logical.push_back(io);
    } else {
      spare_cols |= 1u << (io - geom_.width);
    }
  }
  if (prune_unusable_) {
    for (uint32_t j = 0; j < 4; ++j) {
      if (col_unusable_[j]) spare_cols &= ~(1u << j);
    }
    if (raw_row >= rows && row_unusable_[raw_row - rows]) return;
  }

  // spare row: its IOs and crossings
  if (raw_row >= rows) {
    uint32_t spare = raw_row - rows;
    if (prune_unusable_) {
      // judge the whole report before it takes any entry
      uint32_t fresh = 0;
      for (uint32_t io : logical) {
        IoEntry* entry = find_io(io);
        fresh += !(entry && (entry->spare_rows >> spare & 1));
      }
      if (row_count_[spare] + fresh > geom_.spare_cols) {
        row_unusable_[spare] = true;
        prune();
        return;
      }
    }
    for (uint32_t io : logical) {
      IoEntry* entry = io_entry(io);
      if (!entry) continue;
      if (!(entry->spare_rows >> spare & 1)) {
        entry->spare_rows |= 1u << spare;
        if (++row_count_[spare] > geom_.spare_cols) row_unusable_[spare] = true;
      }
    }
    for (uint32_t j = 0; j < 4; ++j) {
      if (spare_cols >> j & 1) cross_[spare][j] = true;
    }
    if (prune_unusable_) prune();
    return;
  }

  RowEntry* row = find_row(raw_row);

  // spare columns failing in this logical row
  for (uint32_t j = 0; j < 4; ++j) {
    if (!(spare_cols >> j & 1)) continue;
    if (row && (row->spare_cols >> j & 1)) continue;
    if (++col_count_[j] > geom_.spare_rows) col_unusable_[j] = true;
  }

  // a row that turns must-repair records none of its further IOs
  IoSet merged = row ? row->ios : IoSet();
  for (uint32_t io : logical) merged.set(io);
  bool must_row = (row && row->must) || merged.count() > geom_.spare_cols;

  // logical IOs of this row
  bool all_must = true;
  if (!must_row) {
    for (uint32_t io : logical) {
      if (row && row->ios.test(io)) continue;
      IoEntry* entry = io_entry(io);
      if (!entry) continue;
      if (!entry->must && ++entry->count > geom_.spare_rows) entry->must = true;
      all_must = all_must && entry->must;
    }
  } else {
    all_must = false;
  }

  // row entry
  if (!row) {
    if (all_must && spare_cols == 0 && !must_row) return;
    if (rows_.size() >= row_capacity_) {
      overflow_ = true;
      return;
    }
    RowEntry added;
    added.row = raw_row;
    rows_.push_back(added);
    row = &rows_.back();
  }
  if (!must_row) {
    for (uint32_t io : logical) row->ios.set(io);
  }
  row->must = must_row;
  row->spare_cols |= spare_cols;
  if (prune_unusable_) prune();
}

void BiraModel::report_cells(const std::vector<FailCell>& cells) {
  std::map<uint32_t, RawBits> by_row;
  for (const FailCell& cell : cells) by_row[cell.row].set(cell.io, true);
  for (const auto& row : by_row) report(row.first, row.second);
}

bool BiraModel::node_valid(const std::vector<int>& chosen, const int spare_of[2], uint64_t* word) {
  const int spare_rows = static_cast<int>(geom_.spare_rows);
  const int spare_cols = static_cast<int>(geom_.spare_cols);
  bool used_row[2] = {false, false};
  std::vector<bool> repaired(rows_.size(), false);
  for (size_t k = 0; k < chosen.size(); ++k) {
    repaired[chosen[k]] = true;
    used_row[spare_of[k]] = true;
  }
  for (int i = 0; i < spare_rows; ++i) {
    if (used_row[i] && row_unusable_[i]) return false;
  }
  for (size_t k = 0; k < rows_.size(); ++k) {
    if (rows_[k].must && !repaired[k]) return false;
  }

  // IOs that need a spare column
  IoSet need;
  for (size_t k = 0; k < rows_.size(); ++k) {
    if (!repaired[k]) need |= rows_[k].ios;
  }
  for (const IoEntry& entry : ios_) {
    if (entry.must) need.set(entry.io);
    for (int i = 0; i < spare_rows; ++i) {
      if (used_row[i] && (entry.spare_rows >> i & 1)) need.set(entry.io);
    }
  }

  // usable spare columns
  bool usable[4] = {false, false, false, false};
  int free_cols = 0;
  for (int j = 0; j < spare_cols; ++j) {
    bool ok = !col_unusable_[j];
    for (size_t k = 0; k < rows_.size() && ok; ++k) {
      if ((rows_[k].spare_cols >> j & 1) && !repaired[k]) ok = false;
    }
    for (int i = 0; i < spare_rows && ok; ++i) {
      if (used_row[i] && cross_[i][j]) ok = false;
    }
    usable[j] = ok;
    free_cols += ok;
  }
  if (static_cast<int>(need.count()) > free_cols) return false;

  // result word
  int col_io[4] = {-1, -1, -1, -1};
  int row_addr[2] = {-1, -1};
  bool col_bad[4] = {false, false, false, false};
  bool row_bad[2] = {false, false};
  size_t io = need._Find_first();
  for (int j = 0; j < spare_cols; ++j) {
    if (usable[j] && io < need.size()) {
      col_io[j] = static_cast<int>(io);
      io = need._Find_next(io);
    }
  }
  for (size_t k = 0; k < chosen.size(); ++k) row_addr[spare_of[k]] = static_cast<int>(rows_[chosen[k]].row);
  for (int j = 0; j < spare_cols; ++j) col_bad[j] = col_io[j] < 0 && !usable[j];
  for (int i = 0; i < spare_rows; ++i) {
    if (used_row[i]) continue;
    bool bad = false;
    for (const IoEntry& entry : ios_) {
      if (!(entry.spare_rows >> i & 1)) continue;
      bool replaced = false;
      for (int j = 0; j < spare_cols; ++j) replaced = replaced || col_io[j] == static_cast<int>(entry.io);
      if (!replaced) bad = true;
    }
    for (int j = 0; j < spare_cols; ++j) bad = bad || (col_io[j] >= 0 && cross_[i][j]);
    row_bad[i] = bad || row_unusable_[i];
  }
  *word = encode_repair_word(col_io, row_addr, col_bad, row_bad);
  return true;
}

bool BiraModel::analyze(uint64_t* word, int* nodes) {
  *word = 0;
  *nodes = 0;
  if (overflow_) return false;
  const int spare_rows = static_cast<int>(geom_.spare_rows);
  const int count = static_cast<int>(rows_.size());

  // no repaired row, one row on either spare, two rows on both
  ++*nodes;
  int none[2] = {0, 0};
  if (node_valid({}, none, word)) return true;
  for (int a = 0; a < count; ++a) {
    for (int i = 0; i < spare_rows; ++i) {
      ++*nodes;
      int spare_of[2] = {i, 0};
      if (node_valid({a}, spare_of, word)) return true;
    }
  }
  if (spare_rows == 2) {
    for (int a = 0; a < count; ++a) {
      for (int b = a + 1; b < count; ++b) {
        ++*nodes;
        int spare_of[2] = {0, 1};
        if (node_valid({a, b}, spare_of, word)) return true;
      }
    }
  }
  return false;
}

}  // namespace mem
}  // namespace cpn
