// Repair hooks of the top testbench

#include "cpn_repair_hooks.h"

#include <svdpi.h>

#include <cstdio>

namespace cpn {
namespace mem {

RepairHooks& RepairHooks::instance() {
  static RepairHooks hooks;
  return hooks;
}

bool RepairHooks::force_word(int macro, uint64_t word) {
  if (force_macro_ >= 0) return false;
  force_macro_ = macro;
  force_word_ = word;
  return true;
}

void RepairHooks::dpi_poll(int* macro, uint64_t* word) {
  *macro = force_macro_;
  *word = force_word_;
  if (force_macro_ >= 0) ++forces_made_;
  force_macro_ = -1;
}

void RepairHooks::watch_root(int target) {
  if (target != root_target_) root_fresh_ = false;
  root_target_ = target;
}

bool RepairHooks::start_root_upset(int copy, int bit) {
  if (root_stage_ != 0 || root_target_ == kRootNone) return false;
  root_stage_ = 1;
  root_copy_ = copy % 3;
  root_bit_ = bit;
  return true;
}

void RepairHooks::dpi_root_copies(int target, const uint32_t* copy_a, const uint32_t* copy_b,
                                  const uint32_t* copy_c, bool disagree) {
  if (target != root_target_) return;
  const uint32_t* copies[3] = {copy_a, copy_b, copy_c};
  for (int j = 0; j < 3; ++j)
    for (int w = 0; w < kRootWords; ++w) root_last_[j][w] = copies[j][w];
  root_last_disagree_ = disagree;
  root_fresh_ = true;

  // The edge that ends the upset cycle, then the one after the correction
  if (root_stage_ == 2) {
    for (int j = 0; j < 3; ++j) root_during_[j] = root_last_[j];
    root_during_disagree_ = disagree;
    root_stage_ = 3;
  } else if (root_stage_ == 3) {
    check_root_upset();
    root_stage_ = 0;
  }
}

void RepairHooks::dpi_root_poll(int* target, int* copy, int* bit) {
  *target = root_target_;
  *copy = -1;
  *bit = 0;
  if (root_stage_ == 1 && root_fresh_) {
    *copy = root_copy_;
    *bit = root_bit_;
    root_stage_ = 2;
  }
  root_fresh_ = false;
}

// A CONFIG may write the register at the edge before the upset, so the copies are
// judged against each other rather than against their earlier value
void RepairHooks::check_root_upset() {
  ++root_checked_;
  char text[200];
  const char* name = root_target_ == kRootTable ? "root table" : "root geometry";
  const int other = (root_copy_ + 1) % 3;
  const int third = (root_copy_ + 2) % 3;
  bool ok = true;

  // The two other copies agree, the upset copy differs from them in one bit
  int changed = 0;
  for (int w = 0; w < kRootWords; ++w)
    changed += __builtin_popcount(root_during_[root_copy_][w] ^ root_during_[other][w]);
  if (root_during_[other] != root_during_[third]) {
    snprintf(text, sizeof text, "%s: copies %c and %c differ during an upset of copy %c", name,
             'a' + other, 'a' + third, 'a' + root_copy_);
    ok = false;
  } else if (changed != 1) {
    snprintf(text, sizeof text, "%s copy %c: %d bits differ from the other copies, expected 1",
             name, 'a' + root_copy_, changed);
    ok = false;
  } else if (!root_during_disagree_) {
    snprintf(text, sizeof text, "%s: disagree low while copy %c was upset", name, 'a' + root_copy_);
    ok = false;
  }

  // One edge later the copies agree again
  if (ok && (root_last_[0] != root_last_[1] || root_last_[1] != root_last_[2] ||
             root_last_disagree_)) {
    snprintf(text, sizeof text, "%s: copies still differ one edge after an upset of copy %c",
             name, 'a' + root_copy_);
    ok = false;
  }
  if (!ok) {
    ++root_failed_;
    if (root_failure_text_.empty()) root_failure_text_ = text;
  }
}

}  // namespace mem
}  // namespace cpn

// DPI entry points of tb_top_repair.svh

extern "C" {

void cpn_repair_poll(int* force_macro, svBitVecVal* force_word) {
  uint64_t word = 0;
  cpn::mem::RepairHooks::instance().dpi_poll(force_macro, &word);
  force_word[0] = static_cast<svBitVecVal>(word);
  force_word[1] = static_cast<svBitVecVal>(word >> 32);
}

void cpn_repair_ecc_count(int events) { cpn::mem::RepairHooks::instance().dpi_ecc_count(events); }

void cpn_repair_root_copies(int target, const svBitVecVal* copy_a, const svBitVecVal* copy_b,
                            const svBitVecVal* copy_c, svBit disagree) {
  cpn::mem::RepairHooks::instance().dpi_root_copies(target, copy_a, copy_b, copy_c, disagree != 0);
}

void cpn_repair_root_poll(int* target, int* copy, int* bit_index) {
  cpn::mem::RepairHooks::instance().dpi_root_poll(target, copy, bit_index);
}

}  // extern "C"
