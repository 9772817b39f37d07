// Repair hooks of the top testbench

#ifndef CPN_REPAIR_HOOKS_H
#define CPN_REPAIR_HOOKS_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace cpn {
namespace mem {

// State shared with tb_top_repair.svh through its DPI functions
class RepairHooks {
 public:
  static RepairHooks& instance();

  // Writes word into all three copies of the macro's repair register at the next
  // falling edge of clk, so voting cannot correct it. One request at a time.
  bool force_word(int macro, uint64_t word);
  bool force_busy() const { return force_macro_ >= 0; }
  uint64_t forces_made() const { return forces_made_; }

  // ECC events seen valid at the DUT's ecc_event ports, over all macros
  uint64_t ecc_events() const { return ecc_events_; }
  void clear_ecc_events() { ecc_events_ = 0; }

  // Root registers: 1 the per-node table, 2 the pattern geometry, 0 none. An upset
  // inverts one bit of one copy for part of the next cycle. The check that follows wants
  // the other two copies equal, the upset copy one bit away from them with disagree high,
  // and all three copies equal with disagree low one edge later.
  enum RootTarget { kRootNone = 0, kRootTable = 1, kRootGeometry = 2 };
  void watch_root(int target);
  bool start_root_upset(int copy, int bit);
  bool root_upset_busy() const { return root_stage_ != 0; }
  uint64_t root_upsets_checked() const { return root_checked_; }
  uint64_t root_upsets_failed() const { return root_failed_; }
  const std::string& root_failure() const { return root_failure_text_; }

  // Called by the DPI layer
  void dpi_poll(int* macro, uint64_t* word);
  void dpi_ecc_count(int events) { ecc_events_ += static_cast<uint64_t>(events); }
  void dpi_root_copies(int target, const uint32_t* copy_a, const uint32_t* copy_b,
                       const uint32_t* copy_c, bool disagree);
  void dpi_root_poll(int* target, int* copy, int* bit);

 private:
  static constexpr int kRootWords = 20;
  using RootCopy = std::array<uint32_t, kRootWords>;
  void check_root_upset();

  int root_target_ = kRootNone;
  int root_stage_ = 0;  // 1 requested, 2 forced, 3 waiting for the correction
  int root_copy_ = 0;
  int root_bit_ = 0;
  bool root_fresh_ = false;
  RootCopy root_last_[3] = {};
  bool root_last_disagree_ = false;
  RootCopy root_during_[3] = {};
  bool root_during_disagree_ = false;
  uint64_t root_checked_ = 0;
  uint64_t root_failed_ = 0;
  std::string root_failure_text_;

  int force_macro_ = -1;
  uint64_t force_word_ = 0;
  uint64_t forces_made_ = 0;
  uint64_t ecc_events_ = 0;
};

}  // namespace mem
}  // namespace cpn

#endif
