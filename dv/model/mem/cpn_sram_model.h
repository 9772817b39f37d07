// SRAM macro model

#ifndef CPN_SRAM_MODEL_H
#define CPN_SRAM_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "../cpn_repair_search.h"

namespace cpn {
namespace mem {

constexpr int kMaxMacros = 512;
constexpr int kMaxRawWidth = 148;
constexpr int kRawWords = (kMaxRawWidth + 31) / 32;
constexpr int kMaxMemWidth = 144;

// Raw data word of one macro access, bit k is raw IO k
struct RawBits {
  uint32_t word[kRawWords] = {0, 0, 0, 0, 0};
  bool get(uint32_t bit) const { return (word[bit / 32] >> (bit % 32)) & 1; }
  void set(uint32_t bit, bool value) {
    if (value) {
      word[bit / 32] |= 1u << (bit % 32);
    } else {
      word[bit / 32] &= ~(1u << (bit % 32));
    }
  }
  bool operator==(const RawBits& other) const;
  bool operator!=(const RawBits& other) const { return !(*this == other); }
  std::string hex(uint32_t bits) const;
};

enum class StuckKind { kNone, kStuck0, kStuck1 };
enum class TransitionKind { kNone, kRiseFails, kFallFails };
enum class CouplingTrigger { kRise, kFall, kAnyTransition };
enum class CouplingEffect { kFlip, kForce0, kForce1 };

struct PhysAddr {
  uint32_t row;
  uint32_t col;  // physical column over the raw IOs
  bool operator==(const PhysAddr& other) const { return row == other.row && col == other.col; }
};

struct Coupling {
  PhysAddr aggressor;
  CouplingTrigger trigger;
  PhysAddr victim;
  CouplingEffect effect;
};

// One raw macro in physical coordinates
class SramArray {
 public:
  void configure(const RepairGeom& geom, uint32_t init_seed);
  const RepairGeom& geom() const { return geom_; }
  bool configured() const { return configured_; }
  uint32_t raw_depth() const { return geom_.depth + geom_.spare_rows * geom_.col_mux; }
  uint32_t phys_cols() const { return geom_.raw_width() * geom_.col_mux; }

  // Raw port: address row x X + colsel, data by raw IO
  void write(uint32_t raw_addr, const RawBits& data);
  RawBits read(uint32_t raw_addr);

  // Cell access without fault effects on write (test setup), read with stuck-at
  bool cell(uint32_t row, uint32_t col) const;
  void set_cell(uint32_t row, uint32_t col, bool value);
  void fill(bool value);

  // Faults
  void add_stuck(uint32_t row, uint32_t col, bool value);
  void add_transition(uint32_t row, uint32_t col, TransitionKind kind);
  void add_coupling(const Coupling& coupling);
  // Flips count adjacent cells now, along the row (horizontal) or down the column
  void upset(uint32_t row, uint32_t col, uint32_t count, bool horizontal);
  void clear_faults();
  // Every cell that carries a hard fault, victims of coupling included
  std::vector<PhysAddr> fault_cells() const;

  uint64_t reads = 0;
  uint64_t writes = 0;

 private:
  struct CellFault {
    StuckKind stuck = StuckKind::kNone;
    TransitionKind transition = TransitionKind::kNone;
  };

  static uint64_t key(uint32_t row, uint32_t col) { return (uint64_t{row} << 32) | col; }
  std::vector<uint8_t>& row_cells(uint32_t row);
  bool initial_value(uint32_t row, uint32_t col) const;

  RepairGeom geom_{64, 8, 4, 1, 0, false};
  bool configured_ = false;
  uint32_t init_seed_ = 0;
  std::unordered_map<uint32_t, std::vector<uint8_t>> rows_;
  std::unordered_map<uint64_t, CellFault> faults_;
  std::unordered_multimap<uint64_t, Coupling> couplings_;
};

// Every macro of the testbench, in configuration order
class SramBank {
 public:
  static SramBank& instance();
  SramArray& macro(int index);
  void configure(int index, const RepairGeom& geom, uint32_t init_seed = 1);
  // Geometry of CPN_CFG_DEFAULT for a macro never configured
  static RepairGeom default_geom(int index);
  // Where a macro never configured takes its geometry from, when set
  bool (*geometry_source)(int index, RepairGeom* geom) = nullptr;

  // Called for every raw access before the model applies it
  std::function<void(int macro, bool we, uint32_t addr, const RawBits& wdata)> observer;
  uint64_t accesses = 0;
  uint64_t out_of_range = 0;

 private:
  std::vector<SramArray> macros_ = std::vector<SramArray>(kMaxMacros);
  std::vector<RawBits> held_ = std::vector<RawBits>(kMaxMacros);
  friend void access(int macro, bool we, uint32_t addr, const RawBits& wdata, RawBits* rdata);
};

// Raw access as tb_top makes it; rdata is held across writes
void access(int macro, bool we, uint32_t addr, const RawBits& wdata, RawBits* rdata);

}  // namespace mem
}  // namespace cpn

#endif
