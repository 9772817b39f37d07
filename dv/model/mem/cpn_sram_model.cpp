// SRAM macro model

#include "cpn_sram_model.h"

#include <algorithm>
#include <cstdio>

#include "../cpn_dpi.h"

namespace cpn {
namespace mem {

bool RawBits::operator==(const RawBits& other) const {
  for (int k = 0; k < kRawWords; ++k) {
    if (word[k] != other.word[k]) return false;
  }
  return true;
}

std::string RawBits::hex(uint32_t bits) const {
  std::string text;
  int nibbles = static_cast<int>((bits + 3) / 4);
  for (int n = nibbles - 1; n >= 0; --n) {
    uint32_t value = (word[n / 8] >> ((n % 8) * 4)) & 0xF;
    text += "0123456789abcdef"[value];
  }
  return text;
}

void SramArray::configure(const RepairGeom& geom, uint32_t init_seed) {
  geom_ = geom;
  init_seed_ = init_seed;
  configured_ = true;
  rows_.clear();
  faults_.clear();
  couplings_.clear();
  reads = 0;
  writes = 0;
}

// Unwritten cells hold a seeded pattern, so a missing write shows up
bool SramArray::initial_value(uint32_t row, uint32_t col) const {
  uint32_t hash = (row * 0x9E3779B1u) ^ (col * 0x85EBCA77u) ^ (init_seed_ * 0xC2B2AE3Du);
  hash ^= hash >> 15;
  hash *= 0x2C1B3C6Du;
  hash ^= hash >> 12;
  return (hash >> 7) & 1;
}

std::vector<uint8_t>& SramArray::row_cells(uint32_t row) {
  auto found = rows_.find(row);
  if (found != rows_.end()) return found->second;
  std::vector<uint8_t>& cells = rows_[row];
  cells.resize(phys_cols());
  for (uint32_t col = 0; col < phys_cols(); ++col) cells[col] = initial_value(row, col);
  return cells;
}

bool SramArray::cell(uint32_t row, uint32_t col) const {
  auto fault = faults_.find(key(row, col));
  if (fault != faults_.end()) {
    if (fault->second.stuck == StuckKind::kStuck0) return false;
    if (fault->second.stuck == StuckKind::kStuck1) return true;
  }
  auto found = rows_.find(row);
  if (found == rows_.end()) return initial_value(row, col);
  return found->second[col];
}

void SramArray::set_cell(uint32_t row, uint32_t col, bool value) { row_cells(row)[col] = value; }

void SramArray::fill(bool value) {
  for (uint32_t row = 0; row < geom_.raw_rows(); ++row) {
    std::vector<uint8_t>& cells = row_cells(row);
    std::fill(cells.begin(), cells.end(), value ? 1 : 0);
  }
}

void SramArray::write(uint32_t raw_addr, const RawBits& data) {
  ++writes;
  const uint32_t row = raw_addr / geom_.col_mux;
  const uint32_t colsel = raw_addr % geom_.col_mux;
  std::vector<uint8_t>& cells = row_cells(row);
  const bool faulty = !faults_.empty();
  const bool coupled = !couplings_.empty();
  std::vector<std::pair<uint64_t, bool>> transitions;

  // write every raw IO through its own cell faults
  for (uint32_t io = 0; io < geom_.raw_width(); ++io) {
    uint32_t col = phys_col(io, colsel, geom_.col_mux, geom_.mirror);
    bool old_value = cells[col];
    bool new_value = data.get(io);
    if (faulty) {
      auto fault = faults_.find(key(row, col));
      if (fault != faults_.end()) {
        if (fault->second.transition == TransitionKind::kRiseFails && !old_value && new_value) {
          new_value = false;
        }
        if (fault->second.transition == TransitionKind::kFallFails && old_value && !new_value) {
          new_value = true;
        }
      }
    }
    cells[col] = new_value;
    if (coupled && old_value != new_value) transitions.push_back({key(row, col), new_value});
  }

  // apply coupling from every aggressor that changed
  for (const auto& change : transitions) {
    auto range = couplings_.equal_range(change.first);
    for (auto it = range.first; it != range.second; ++it) {
      const Coupling& coupling = it->second;
      bool rising = change.second;
      bool triggered = coupling.trigger == CouplingTrigger::kAnyTransition ||
                       (coupling.trigger == CouplingTrigger::kRise && rising) ||
                       (coupling.trigger == CouplingTrigger::kFall && !rising);
      if (!triggered) continue;
      std::vector<uint8_t>& victim_row = row_cells(coupling.victim.row);
      uint8_t& victim = victim_row[coupling.victim.col];
      switch (coupling.effect) {
        case CouplingEffect::kFlip:
          victim ^= 1;
          break;
        case CouplingEffect::kForce0:
          victim = 0;
          break;
        case CouplingEffect::kForce1:
          victim = 1;
          break;
      }
    }
  }
}

RawBits SramArray::read(uint32_t raw_addr) {
  ++reads;
  RawBits data;
  const uint32_t row = raw_addr / geom_.col_mux;
  const uint32_t colsel = raw_addr % geom_.col_mux;

  // Look the row up once, and the faults only where there are any; cell() gives the same
  // value bit by bit
  auto found = rows_.find(row);
  const std::vector<uint8_t>* cells = found == rows_.end() ? nullptr : &found->second;
  const bool faulty = !faults_.empty();
  for (uint32_t io = 0; io < geom_.raw_width(); ++io) {
    const uint32_t col = phys_col(io, colsel, geom_.col_mux, geom_.mirror);
    if (faulty) {
      data.set(io, cell(row, col));
    } else {
      data.set(io, cells ? (*cells)[col] != 0 : initial_value(row, col));
    }
  }
  return data;
}

void SramArray::add_stuck(uint32_t row, uint32_t col, bool value) {
  faults_[key(row, col)].stuck = value ? StuckKind::kStuck1 : StuckKind::kStuck0;
}

void SramArray::add_transition(uint32_t row, uint32_t col, TransitionKind kind) {
  faults_[key(row, col)].transition = kind;
}

void SramArray::add_coupling(const Coupling& coupling) {
  couplings_.insert({key(coupling.aggressor.row, coupling.aggressor.col), coupling});
}

void SramArray::upset(uint32_t row, uint32_t col, uint32_t count, bool horizontal) {
  for (uint32_t k = 0; k < count; ++k) {
    uint32_t r = horizontal ? row : row + k;
    uint32_t c = horizontal ? col + k : col;
    if (r >= geom_.raw_rows() || c >= phys_cols()) break;
    row_cells(r)[c] ^= 1;
  }
}

void SramArray::clear_faults() {
  faults_.clear();
  couplings_.clear();
}

std::vector<PhysAddr> SramArray::fault_cells() const {
  std::vector<PhysAddr> cells;
  for (const auto& fault : faults_) {
    cells.push_back({static_cast<uint32_t>(fault.first >> 32),
                     static_cast<uint32_t>(fault.first & 0xFFFFFFFFu)});
  }
  for (const auto& coupling : couplings_) cells.push_back(coupling.second.victim);
  std::sort(cells.begin(), cells.end(), [](const PhysAddr& x, const PhysAddr& y) {
    return x.row != y.row ? x.row < y.row : x.col < y.col;
  });
  cells.erase(std::unique(cells.begin(), cells.end()), cells.end());
  return cells;
}

SramBank& SramBank::instance() {
  static SramBank bank;
  return bank;
}

RepairGeom SramBank::default_geom(int index) {
  static const RepairGeom table[4] = {
      {64, 8, 4, 1, 0, false},
      {1024, 39, 8, 2, 1, true},
      {16384, 144, 16, 4, 2, true},
      {256, 72, 4, 4, 2, false},
  };
  return index >= 0 && index < 4 ? table[index] : table[0];
}

SramArray& SramBank::macro(int index) {
  SramArray& array = macros_.at(index);
  if (!array.configured()) {
    RepairGeom geom = default_geom(index);
    if (geometry_source) geometry_source(index, &geom);
    array.configure(geom, static_cast<uint32_t>(index + 1));
  }
  return array;
}

void SramBank::configure(int index, const RepairGeom& geom, uint32_t init_seed) {
  macros_.at(index).configure(geom, init_seed);
  held_.at(index) = RawBits();
}

void access(int macro, bool we, uint32_t addr, const RawBits& wdata, RawBits* rdata) {
  SramBank& bank = SramBank::instance();
  SramArray& array = bank.macro(macro);
  ++bank.accesses;
  if (bank.observer) bank.observer(macro, we, addr, wdata);
  if (addr >= array.raw_depth()) {
    ++bank.out_of_range;
    *rdata = bank.held_[macro];
    return;
  }
  if (we) {
    array.write(addr, wdata);
  } else {
    bank.held_[macro] = array.read(addr);
  }
  *rdata = bank.held_[macro];
}

}  // namespace mem
}  // namespace cpn

// DPI entry points

extern "C" {

void sram_access(int macro, svBit en, svBit we, int addr, const svBitVecVal* wdata,
                 svBitVecVal* rdata) {
  cpn::mem::RawBits in;
  cpn::mem::RawBits out;
  for (int k = 0; k < cpn::mem::kRawWords; ++k) in.word[k] = wdata[k];
  in.word[cpn::mem::kRawWords - 1] &= (1u << (cpn::mem::kMaxRawWidth % 32)) - 1;
  if (en) {
    cpn::mem::access(macro, we != 0, static_cast<uint32_t>(addr), in, &out);
  }
  for (int k = 0; k < cpn::mem::kRawWords; ++k) rdata[k] = out.word[k];
}

}  // extern "C"
