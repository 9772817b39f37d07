// Repair scrub and soft-repair model

#ifndef CPN_SCRUB_MODEL_H
#define CPN_SCRUB_MODEL_H

#include <cstdint>
#include <optional>
#include <utility>
#include <vector>

#include "cpn_mem_model.h"

namespace cpn {
namespace mem {

// Decodes an OTP image the way the loader checks it: the stored header words are
// skipped, the body is RS-decoded at t = 16, and the CRC-32 is taken over the header
// built from the configuration. Returns the repair words of a clean image, or nothing.
std::optional<std::vector<uint64_t>> decode_otp_image(const std::vector<uint32_t>& otp,
                                                      int macros);

// Outcome of one scrub pass
struct ScrubPass {
  bool image_clean = false;
  std::vector<int> restored;  // macros that got an applied RESTORE, ascending
  int first_mismatch = -1;
};

// One pass over every wrapper. A clean image restores each unmodified macro whose word
// differs. Every macro is then committed, after a bad image too.
ScrubPass scrub_pass(const std::vector<RepairGeom>& geoms, std::vector<RepairState>& states,
                     const std::optional<std::vector<uint64_t>>& image);

// Soft-repair counter table of 16 entries, in the order the collector delivers events
class SoftRepairTable {
 public:
  static constexpr int kEntries = 16;
  struct AddColumn {
    int macro;
    uint32_t io;
    uint32_t phys_col;
  };

  void set_threshold(int threshold) { threshold_ = threshold; }
  int threshold() const { return threshold_; }

  // Takes one event; returns the ADD_COLUMN it queues, if any. The entry is freed when
  // its count reaches the threshold, whatever the answer will be.
  std::optional<AddColumn> take(const RepairGeom& geom, int macro, uint32_t phys_col);
  // Frees every entry, as the end of a scrub pass does
  void clear();
  int count(int macro, uint32_t phys_col) const;
  uint64_t taken() const { return taken_; }
  uint64_t dropped() const { return dropped_; }

 private:
  struct Entry {
    bool used = false;
    int macro = 0;
    uint32_t phys_col = 0;
    int count = 0;
  };
  int threshold_ = 0;
  uint64_t taken_ = 0;
  uint64_t dropped_ = 0;
  Entry entries_[kEntries];
};

// Physical column that holds data bit io of a read at addr, after the read substitution
uint32_t event_phys_col(const RepairGeom& geom, const RepairState& state, uint32_t addr,
                        uint32_t io);

// Spare column j that the first ADD_COLUMN for io would take, or -1 for "no spare"
int free_spare(const RepairGeom& geom, uint64_t word);

// Count of col fields of the macro's own spares that are enabled and name io
int spares_on_io(const RepairGeom& geom, uint64_t word, uint32_t io);

}  // namespace mem
}  // namespace cpn

#endif
