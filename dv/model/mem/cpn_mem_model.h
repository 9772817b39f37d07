// Memory repair and MBIST reference model

#ifndef CPN_MEM_MODEL_H
#define CPN_MEM_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "../cpn_repair_search.h"
#include "cpn_sram_model.h"

namespace cpn {
namespace mem {

// Repair bus operations and answers (cpn_rb_op_e, cpn_rb_status_e)
enum class RbOp { kLoad = 0, kRestore = 1, kWrite = 2, kAddColumn = 3, kCommit = 4, kRead = 5 };
enum class RbStatus { kOk = 0, kNoSpare = 1, kAlready = 2, kNoMacro = 3 };

// Repair word fields
bool word_col_en(uint64_t word, int j);
uint32_t word_col_io(uint64_t word, int j);
bool word_row_en(uint64_t word, int i);
uint32_t word_row(uint64_t word, int i);
std::string describe_word(uint64_t word);

// Voted state of one wrapper
struct RepairState {
  uint64_t word = 0;
  bool modified = false;
  bool pending[4] = {false, false, false, false};
  bool aged[4] = {false, false, false, false};

  RbStatus apply(const RepairGeom& geom, RbOp op, uint64_t new_word, uint32_t io);
};

// Functional steering of one access
uint32_t steer_raw_addr(const RepairGeom& geom, const RepairState& state, uint32_t addr);
RawBits steer_write_data(const RepairGeom& geom, const RepairState& state, const RawBits& data);
RawBits steer_read_data(const RepairGeom& geom, const RepairState& state, const RawBits& raw);
// Data bits below W only
RawBits mask_width(const RawBits& data, uint32_t width);

// March program (MBIST packet element encoding)
struct MarchElement {
  bool down = false;
  int background = 0;  // cpn_bg_e
  bool polarity = false;
  std::vector<int> ops;  // 0 r0, 1 r1, 2 w0, 3 w1

  uint32_t encode() const;
};

struct MarchProgram {
  std::vector<MarchElement> elements;

  int operations() const;
  // Standard programs over one background
  static MarchProgram march_c_minus(int background, bool polarity);
  // March with six-operation elements (March SS style)
  static MarchProgram march_six(int background, bool polarity);
  static MarchProgram solid_write_read(int background, bool polarity);
};

// MBIST command word fields
struct MbistCommand {
  uint32_t engine_mask = 1;
  bool serial = false;
  bool repaired = false;
  bool apply = false;
  bool load = false;
  uint32_t macro_mask = 0;
  MarchProgram program;

  std::vector<uint32_t> payload() const;
};

// One compared read with a mismatch
struct FailReport {
  uint32_t row;
  uint32_t colsel;
  RawBits io_fail;
};

struct MacroRun {
  bool fail = false;
  std::vector<FailReport> reports;
  std::vector<FailCell> cells;  // (raw row, raw IO), merged
  uint64_t operations = 0;
};

// Runs a program on an array as the wrapper would see it. With state given, the
// access goes through the repair steering (repaired mode), else raw. Addresses
// at or above limit are skipped; limit zero means the macro's own count.
MacroRun run_march(SramArray& array, const RepairState* state, const MarchProgram& program,
                   uint32_t address_count);

// Address count of a macro in a run
uint32_t march_count(const RepairGeom& geom, bool raw);

// Analyzer outcome rules
struct AnalysisCheck {
  bool ok = true;
  std::string why;
};
// Checks a result word against the observed fails: valid repair, fields of the
// macro's own spares only, unused spares marked bad exactly where the rules ask
AnalysisCheck check_result_word(const RepairGeom& geom, const std::vector<FailCell>& fails,
                                uint64_t word);

// Expected MBIST_RESULT word 0
uint32_t result_word0(int engine, bool serial, bool repaired, bool apply, bool last, int macro,
                      bool analyzed, bool repairable, bool applied, bool overflow);

// REPAIR payload of (macro, word) entries
std::vector<uint32_t> repair_payload(const std::vector<std::pair<int, uint64_t>>& entries);

}  // namespace mem
}  // namespace cpn

#endif
