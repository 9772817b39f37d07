// Shared helpers of the repair scrub and soft-repair tests

#ifndef CPN_REPAIR_UTIL_H
#define CPN_REPAIR_UTIL_H

#include <cstdint>
#include <memory>

#include "../model/cpn_harness.h"
#include "../model/mem/cpn_mem_bench.h"
#include "../model/mem/cpn_mem_model.h"

namespace cpn::repair_test {

using mem::MemBench;

// Register byte addresses
constexpr uint32_t kScrubInterval = 0x02 * 4;
constexpr uint32_t kSoftThreshold = 0x03 * 4;
constexpr uint32_t kScrubStatus = 0x30 * 4;
constexpr uint32_t kScrubMismatch = 0x31 * 4;
constexpr uint32_t kSoftStatus = 0x32 * 4;
constexpr uint32_t kSoftCounts = 0x33 * 4;
constexpr uint32_t kEccEvents = 0x34 * 4;
constexpr uint32_t kEccLost = 0x35 * 4;

// Scrub status fields
struct ScrubStatus {
  bool busy;
  uint32_t last;
  bool applied;
  uint32_t passes;
};

inline ScrubStatus read_scrub_status(Harness& h) {
  const uint32_t value = h.reg_read(kScrubStatus);
  return {(value & 1) != 0, (value >> 1) & 3, ((value >> 3) & 1) != 0, value >> 16};
}

// Open-ended traffic on one macro with the system's memory scrub: one access in every
// scrub_every rewrites the next address with its last value, so every word is rewritten
// once in depth x scrub_every cycles. The rest are random reads and writes. Setting
// paused stops new accesses, and sweeps counts the whole passes over the macro.
struct TrafficControl {
  bool paused = false;
  uint32_t next_scrub = 0;
  uint64_t count = 0;
  uint64_t sweeps = 0;
};

inline MemBench::Generator memory_traffic(MemBench& bench, int macro, int scrub_every,
                                          std::shared_ptr<TrafficControl> control) {
  MemBench* bench_ptr = &bench;
  return [bench_ptr, macro, scrub_every, control](mem::FuncOp* op) {
    if (control->paused) return false;
    MemBench& b = *bench_ptr;
    const RepairGeom g = b.geom(macro);
    const auto& shadow = b.shadow(macro);
    if (++control->count % static_cast<uint64_t>(scrub_every) == 0) {
      const uint32_t addr = control->next_scrub;
      control->next_scrub = (addr + 1) % g.depth;
      if (control->next_scrub == 0) ++control->sweeps;
      auto known = shadow.find(addr);
      op->we = true;
      op->addr = addr;
      op->data = known != shadow.end() ? known->second : b.random_data(g.width);
      return true;
    }
    const uint32_t addr = static_cast<uint32_t>(b.h.random(g.depth));
    op->addr = addr;
    op->we = shadow.find(addr) == shadow.end() || b.h.chance(0.3);
    op->data = op->we ? b.random_data(g.width) : mem::RawBits();
    return true;
  };
}

// First macro with at least min_spares spare columns and at most max_depth words
inline int pick_macro(MemBench& bench, uint32_t min_spares, uint32_t max_depth) {
  for (int m = 0; m < bench.macros(); ++m) {
    const RepairGeom g = bench.geom(m);
    if (g.spare_cols >= min_spares && g.depth <= max_depth) return m;
  }
  return -1;
}

// Spare column that the macro's word gives to io, or -1
inline int spare_of(const RepairGeom& g, uint64_t word, uint32_t io) {
  for (uint32_t j = 0; j < g.spare_cols; ++j) {
    if (mem::word_col_en(word, j) && mem::word_col_io(word, j) == io) return static_cast<int>(j);
  }
  return -1;
}

}  // namespace cpn::repair_test

#endif
