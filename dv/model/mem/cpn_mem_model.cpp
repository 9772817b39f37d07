// Memory repair and MBIST reference model

#include "cpn_mem_model.h"

#include <algorithm>
#include <cstdio>

namespace cpn {
namespace mem {

namespace {

constexpr int kColBits = 9;
constexpr int kRowBase = 36;
constexpr int kRowBits = 13;
constexpr uint32_t kIoAllOnes = 0xFF;
constexpr uint32_t kRowAllOnes = 0xFFF;

uint64_t col_field(uint64_t word, int j) { return (word >> (j * kColBits)) & 0x1FF; }
uint64_t row_field_bits(uint64_t word, int i) { return (word >> (kRowBase + i * kRowBits)) & 0x1FFF; }

uint64_t set_col_field(uint64_t word, int j, bool en, uint32_t io) {
  uint64_t mask = uint64_t{0x1FF} << (j * kColBits);
  uint64_t field = (uint64_t{en} << 8) | (io & 0xFF);
  return (word & ~mask) | (field << (j * kColBits));
}

bool bg_bit(int background, bool polarity, uint32_t row, uint32_t phys) {
  bool value = false;
  switch (background) {
    case 0:
      value = false;
      break;
    case 1:
      value = ((row ^ phys) & 1) != 0;
      break;
    case 2:
      value = (row & 1) != 0;
      break;
    default:
      value = (phys & 1) != 0;
      break;
  }
  return value != polarity;
}

// Enabled spare column of IO k for reads, or -1
int read_spare(const RepairGeom& geom, const RepairState& state, uint32_t io) {
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    if (word_col_en(state.word, j) && word_col_io(state.word, j) == io && io < geom.width &&
        !state.pending[j]) {
      return static_cast<int>(j);
    }
  }
  return -1;
}

}  // namespace

bool word_col_en(uint64_t word, int j) { return (col_field(word, j) >> 8) & 1; }
uint32_t word_col_io(uint64_t word, int j) { return col_field(word, j) & 0xFF; }
bool word_row_en(uint64_t word, int i) { return (row_field_bits(word, i) >> 12) & 1; }
uint32_t word_row(uint64_t word, int i) { return row_field_bits(word, i) & 0xFFF; }

std::string describe_word(uint64_t word) {
  std::string text;
  char part[48];
  for (int j = 0; j < 4; ++j) {
    if (word_col_en(word, j)) {
      std::snprintf(part, sizeof part, "col%d=io%u ", j, word_col_io(word, j));
    } else if (word_col_io(word, j) == kIoAllOnes) {
      std::snprintf(part, sizeof part, "col%d=bad ", j);
    } else {
      continue;
    }
    text += part;
  }
  for (int i = 0; i < 2; ++i) {
    if (word_row_en(word, i)) {
      std::snprintf(part, sizeof part, "row%d=r%u ", i, word_row(word, i));
    } else if (word_row(word, i) == kRowAllOnes) {
      std::snprintf(part, sizeof part, "row%d=bad ", i);
    } else {
      continue;
    }
    text += part;
  }
  std::snprintf(part, sizeof part, "(%016llx)", static_cast<unsigned long long>(word));
  return text + part;
}

RbStatus RepairState::apply(const RepairGeom& geom, RbOp op, uint64_t new_word, uint32_t io) {
  switch (op) {
    case RbOp::kLoad:
      word = new_word;
      modified = false;
      std::fill(pending, pending + 4, false);
      std::fill(aged, aged + 4, false);
      return RbStatus::kOk;
    case RbOp::kRestore:
      if (!modified) {
        word = new_word;
        std::fill(pending, pending + 4, false);
        std::fill(aged, aged + 4, false);
      }
      return RbStatus::kOk;
    case RbOp::kWrite:
      word = new_word;
      modified = true;
      std::fill(pending, pending + 4, false);
      std::fill(aged, aged + 4, false);
      return RbStatus::kOk;
    case RbOp::kAddColumn: {
      const int spares = static_cast<int>(std::min<uint32_t>(geom.spare_cols, 4));
      for (int j = 0; j < spares; ++j) {
        if (word_col_en(word, j) && word_col_io(word, j) == io) return RbStatus::kAlready;
      }
      if (io >= geom.width) return RbStatus::kNoSpare;
      for (int j = 0; j < spares; ++j) {
        if (!word_col_en(word, j) && word_col_io(word, j) != kIoAllOnes) {
          word = set_col_field(word, j, true, io);
          pending[j] = true;
          aged[j] = false;
          modified = true;
          return RbStatus::kOk;
        }
      }
      return RbStatus::kNoSpare;
    }
    case RbOp::kCommit:
      for (int j = 0; j < 4; ++j) {
        if (!pending[j]) continue;
        if (!aged[j]) {
          aged[j] = true;
        } else {
          pending[j] = false;
          aged[j] = false;
        }
      }
      return RbStatus::kOk;
    case RbOp::kRead:
      return RbStatus::kOk;
  }
  return RbStatus::kOk;
}

uint32_t steer_raw_addr(const RepairGeom& geom, const RepairState& state, uint32_t addr) {
  const uint32_t logical = addr % geom.depth;
  const uint32_t row = logical / geom.col_mux;
  const uint32_t colsel = logical % geom.col_mux;
  for (uint32_t i = 0; i < geom.spare_rows && i < 2; ++i) {
    if (word_row_en(state.word, i) && word_row(state.word, i) == row) {
      return (geom.rows() + i) * geom.col_mux + colsel;
    }
  }
  return logical;
}

RawBits steer_write_data(const RepairGeom& geom, const RepairState& state, const RawBits& data) {
  RawBits raw = mask_width(data, geom.width);
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    uint32_t io = word_col_io(state.word, j);
    bool in_use = word_col_en(state.word, j) && io < geom.width;
    raw.set(geom.width + j, in_use && data.get(io));
  }
  return raw;
}

RawBits steer_read_data(const RepairGeom& geom, const RepairState& state, const RawBits& raw) {
  RawBits data;
  for (uint32_t io = 0; io < geom.width; ++io) {
    int spare = read_spare(geom, state, io);
    data.set(io, raw.get(spare >= 0 ? geom.width + static_cast<uint32_t>(spare) : io));
  }
  return data;
}

RawBits mask_width(const RawBits& data, uint32_t width) {
  RawBits out;
  for (uint32_t io = 0; io < width; ++io) out.set(io, data.get(io));
  return out;
}

uint32_t MarchElement::encode() const {
  uint32_t value = down ? 1 : 0;
  uint32_t count = static_cast<uint32_t>(ops.size());
  value |= ((count - 1) & 7) << 1;
  value |= (static_cast<uint32_t>(background) & 3) << 4;
  value |= (polarity ? 1u : 0u) << 6;
  for (size_t k = 0; k < ops.size(); ++k) value |= (static_cast<uint32_t>(ops[k]) & 3) << (8 + 2 * k);
  return value;
}

int MarchProgram::operations() const {
  int total = 0;
  for (const MarchElement& element : elements) total += static_cast<int>(element.ops.size());
  return total;
}

MarchProgram MarchProgram::march_c_minus(int background, bool polarity) {
  MarchProgram program;
  auto add = [&](bool down, std::vector<int> ops) {
    program.elements.push_back({down, background, polarity, ops});
  };
  add(false, {2});
  add(false, {0, 3});
  add(false, {1, 2});
  add(true, {0, 3});
  add(true, {1, 2});
  add(false, {0});
  return program;
}

MarchProgram MarchProgram::march_six(int background, bool polarity) {
  MarchProgram program;
  auto add = [&](bool down, std::vector<int> ops) {
    program.elements.push_back({down, background, polarity, ops});
  };
  add(false, {2});
  add(false, {0, 2, 0, 0, 3, 1});
  add(false, {1, 3, 1, 1, 2, 0});
  add(true, {0, 2, 0, 0, 3, 1});
  add(true, {1, 3, 1, 1, 2, 0});
  add(false, {0});
  return program;
}

MarchProgram MarchProgram::solid_write_read(int background, bool polarity) {
  MarchProgram program;
  program.elements.push_back({false, background, polarity, {2}});
  program.elements.push_back({false, background, polarity, {0}});
  return program;
}

std::vector<uint32_t> MbistCommand::payload() const {
  std::vector<uint32_t> words;
  uint32_t word0 = engine_mask & 0xFFFF;
  word0 |= (serial ? 1u : 0u) << 16;
  word0 |= (repaired ? 1u : 0u) << 17;
  word0 |= (apply ? 1u : 0u) << 18;
  word0 |= (load ? 1u : 0u) << 19;
  if (load) word0 |= ((static_cast<uint32_t>(program.elements.size()) - 1) & 0xF) << 20;
  words.push_back(word0);
  words.push_back(macro_mask);
  if (load) {
    for (const MarchElement& element : program.elements) words.push_back(element.encode());
  }
  return words;
}

uint32_t march_count(const RepairGeom& geom, bool raw) {
  return raw ? geom.depth + geom.spare_rows * geom.col_mux : geom.depth;
}

MacroRun run_march(SramArray& array, const RepairState* state, const MarchProgram& program,
                   uint32_t address_count) {
  const RepairGeom& geom = array.geom();
  const bool raw = state == nullptr;
  const uint32_t own = march_count(geom, raw);
  const uint32_t count = address_count ? address_count : own;
  MacroRun run;

  for (const MarchElement& element : program.elements) {
    for (uint32_t step = 0; step < count; ++step) {
      uint32_t addr = element.down ? count - 1 - step : step;
      if (addr >= own) continue;
      const uint32_t row = addr / geom.col_mux;
      const uint32_t colsel = addr % geom.col_mux;
      const uint32_t ios = raw ? geom.raw_width() : geom.width;

      // expected cell data of both polarities
      RawBits expect[2];
      for (int value = 0; value < 2; ++value) {
        for (uint32_t io = 0; io < ios; ++io) {
          bool bit = bg_bit(element.background, element.polarity != (value == 1), row,
                            phys_col(io, colsel, geom.col_mux, geom.mirror));
          expect[value].set(io, bit);
        }
      }

      for (int op : element.ops) {
        ++run.operations;
        const int value = op & 1;
        const bool write = op >= 2;
        if (raw) {
          if (write) {
            array.write(addr, expect[value]);
            continue;
          }
          RawBits got = array.read(addr);
          FailReport report{row, colsel, {}};
          bool any = false;
          for (uint32_t io = 0; io < ios; ++io) {
            if (got.get(io) != expect[value].get(io)) {
              report.io_fail.set(io, true);
              run.cells.push_back({row, io});
              any = true;
            }
          }
          if (any) run.reports.push_back(report);
        } else {
          uint32_t raw_addr = steer_raw_addr(geom, *state, addr);
          if (write) {
            array.write(raw_addr, steer_write_data(geom, *state, expect[value]));
            continue;
          }
          RawBits got = steer_read_data(geom, *state, array.read(raw_addr));
          FailReport report{row, colsel, {}};
          bool any = false;
          for (uint32_t io = 0; io < ios; ++io) {
            if (got.get(io) != expect[value].get(io)) {
              report.io_fail.set(io, true);
              run.cells.push_back({row, io});
              any = true;
            }
          }
          if (any) run.reports.push_back(report);
        }
      }
    }
  }

  std::sort(run.cells.begin(), run.cells.end(), [](const FailCell& x, const FailCell& y) {
    return x.row != y.row ? x.row < y.row : x.io < y.io;
  });
  run.cells.erase(std::unique(run.cells.begin(), run.cells.end(),
                              [](const FailCell& x, const FailCell& y) {
                                return x.row == y.row && x.io == y.io;
                              }),
                  run.cells.end());
  run.fail = !run.reports.empty();
  return run;
}

AnalysisCheck check_result_word(const RepairGeom& geom, const std::vector<FailCell>& fails,
                                uint64_t word) {
  AnalysisCheck check;
  char text[200];
  auto fail = [&](const std::string& why) {
    if (check.ok) check.why = why;
    check.ok = false;
  };
  const int spare_cols = static_cast<int>(geom.spare_cols);
  const int spare_rows = static_cast<int>(geom.spare_rows);
  const uint32_t rows = geom.rows();

  // validity
  std::string why;
  if (!repair_valid(geom, fails, word, &why)) fail("not a valid repair: " + why);

  // fields of absent spares and the reserved bits
  if (word >> 62) fail("reserved bits set");
  for (int j = spare_cols; j < 4; ++j) {
    if (col_field(word, j)) fail("field of an absent spare column set");
  }
  for (int i = spare_rows; i < 2; ++i) {
    if (row_field_bits(word, i)) fail("field of an absent spare row set");
  }

  // used spares point inside the array, each at a different line
  for (int j = 0; j < spare_cols; ++j) {
    if (!word_col_en(word, j)) continue;
    if (word_col_io(word, j) >= geom.width) fail("spare column names an IO beyond the width");
    for (int k = 0; k < j; ++k) {
      if (word_col_en(word, k) && word_col_io(word, k) == word_col_io(word, j)) {
        fail("two spare columns for one IO");
      }
    }
  }
  for (int i = 0; i < spare_rows; ++i) {
    if (!word_row_en(word, i)) continue;
    if (word_row(word, i) >= rows) fail("spare row names a row beyond the array");
    if (i == 1 && word_row_en(word, 0) && word_row(word, 0) == word_row(word, 1)) {
      fail("two spare rows for one row");
    }
  }

  // unused spares: bad exactly when the repair would read a fail through them
  auto row_repaired = [&](uint32_t row) {
    for (int i = 0; i < spare_rows; ++i) {
      if (word_row_en(word, i) && word_row(word, i) == row) return true;
    }
    return false;
  };
  auto io_repaired = [&](uint32_t io) {
    for (int j = 0; j < spare_cols; ++j) {
      if (word_col_en(word, j) && word_col_io(word, j) == io) return true;
    }
    return false;
  };
  for (int j = 0; j < spare_cols; ++j) {
    if (word_col_en(word, j)) continue;
    bool bad = false;
    for (const FailCell& cell : fails) {
      if (cell.io != geom.width + static_cast<uint32_t>(j)) continue;
      if (cell.row < rows && !row_repaired(cell.row)) bad = true;
      if (cell.row >= rows && cell.row < rows + geom.spare_rows &&
          word_row_en(word, static_cast<int>(cell.row - rows))) {
        bad = true;
      }
    }
    uint64_t expected = bad ? kIoAllOnes : 0;
    if (col_field(word, j) != expected) {
      std::snprintf(text, sizeof text, "spare column %d field %03llx, expected %03llx", j,
                    static_cast<unsigned long long>(col_field(word, j)),
                    static_cast<unsigned long long>(expected));
      fail(text);
    }
  }
  for (int i = 0; i < spare_rows; ++i) {
    if (word_row_en(word, i)) continue;
    bool bad = false;
    for (const FailCell& cell : fails) {
      if (cell.row != rows + static_cast<uint32_t>(i)) continue;
      if (cell.io < geom.width && !io_repaired(cell.io)) bad = true;
      if (cell.io >= geom.width && cell.io < geom.raw_width() &&
          word_col_en(word, static_cast<int>(cell.io - geom.width))) {
        bad = true;
      }
    }
    uint64_t expected = bad ? kRowAllOnes : 0;
    if (row_field_bits(word, i) != expected) {
      std::snprintf(text, sizeof text, "spare row %d field %04llx, expected %04llx", i,
                    static_cast<unsigned long long>(row_field_bits(word, i)),
                    static_cast<unsigned long long>(expected));
      fail(text);
    }
  }

  // replaced IOs take the lowest usable spare columns
  int highest_used = -1;
  for (int j = 0; j < spare_cols; ++j) {
    if (word_col_en(word, j)) highest_used = j;
  }
  for (int j = 0; j < highest_used; ++j) {
    if (!word_col_en(word, j) && col_field(word, j) != kIoAllOnes) {
      fail("a usable spare column was skipped");
    }
  }
  return check;
}

uint32_t result_word0(int engine, bool serial, bool repaired, bool apply, bool last, int macro,
                      bool analyzed, bool repairable, bool applied, bool overflow) {
  uint32_t word = static_cast<uint32_t>(engine) & 0xF;
  word |= (serial ? 1u : 0u) << 4;
  word |= (repaired ? 1u : 0u) << 5;
  word |= (apply ? 1u : 0u) << 6;
  word |= (last ? 1u : 0u) << 7;
  word |= (static_cast<uint32_t>(macro) & 0x1FF) << 8;
  word |= (analyzed ? 1u : 0u) << 17;
  word |= (repairable ? 1u : 0u) << 18;
  word |= (applied ? 1u : 0u) << 19;
  word |= (overflow ? 1u : 0u) << 20;
  return word;
}

std::vector<uint32_t> repair_payload(const std::vector<std::pair<int, uint64_t>>& entries) {
  std::vector<uint32_t> words;
  for (const auto& entry : entries) {
    words.push_back(static_cast<uint32_t>(entry.first) & 0x1FF);
    words.push_back(static_cast<uint32_t>(entry.second));
    words.push_back(static_cast<uint32_t>(entry.second >> 32));
  }
  return words;
}

}  // namespace mem
}  // namespace cpn
