// Bit-level TAP driver

#include "cpn_tap.h"

namespace cpn {

RegResult reg_access_result(uint64_t value) {
  RegResult result;
  result.data = static_cast<uint32_t>(value);
  result.done = (value >> 32) & 1;
  result.error = (value >> 33) & 1;
  result.lost = (value >> 34) & 1;
  result.zero_bits = value >> 35;
  return result;
}

void TapDriver::half_period(bool tck_now, bool tdo, bool* tck, bool* tms, bool* tdi) {
  if (!running_) {
    *tck = tck_now;
    *tms = tms_;
    *tdi = tdi_;
    return;
  }
  if (tck_now) {
    // Falling edge: present the next step
    if (!queue_.empty()) {
      current_ = queue_.front();
      queue_.pop_front();
      current_valid_ = true;
      tms_ = current_.tms;
      tdi_ = current_.tdi;
    } else {
      // Stay in Run-Test/Idle
      current_valid_ = false;
      tms_ = false;
      tdi_ = false;
    }
    *tck = false;
  } else {
    // Rising edge: take tdo of this step first
    if (current_valid_ && current_.sample) samples_.push_back(tdo);
    current_valid_ = false;
    ++cycles_;
    *tck = true;
  }
  *tms = tms_;
  *tdi = tdi_;
}

void TapDriver::reset_to_idle() {
  for (int i = 0; i < 5; ++i) push(true, false, false);
  push(false, false, false);
}

void TapDriver::shift_ir(uint32_t value, int bits) {
  // Select-DR, Select-IR, Capture-IR, Shift-IR
  push(true, false, false);
  push(true, false, false);
  push(false, false, false);
  push(false, false, false);
  for (int i = 0; i < bits; ++i) push(i == bits - 1, (value >> i) & 1, true);
  // Update-IR, Run-Test/Idle
  push(true, false, false);
  push(false, false, false);
}

void TapDriver::shift_dr(const std::vector<bool>& bits) {
  // Select-DR, Capture-DR, Shift-DR
  push(true, false, false);
  push(false, false, false);
  push(false, false, false);
  for (size_t i = 0; i < bits.size(); ++i) push(i + 1 == bits.size(), bits[i], true);
  // Update-DR, Run-Test/Idle
  push(true, false, false);
  push(false, false, false);
}

void TapDriver::shift_dr_chain(const std::vector<std::vector<bool>>& scans) {
  // Select-DR once, then Capture-DR, Shift-DR and Update-DR for each scan
  push(true, false, false);
  for (size_t scan = 0; scan < scans.size(); ++scan) {
    const std::vector<bool>& bits = scans[scan];
    push(false, false, false);
    push(false, false, false);
    for (size_t i = 0; i < bits.size(); ++i) push(i + 1 == bits.size(), bits[i], true);
    push(true, false, false);
    // Select-DR for the next scan, or Run-Test/Idle after the last
    push(scan + 1 < scans.size(), false, false);
  }
}

void TapDriver::run_idle(int cycles) {
  for (int i = 0; i < cycles; ++i) push(false, false, false);
}

std::vector<bool> TapDriver::take_samples() {
  std::vector<bool> out;
  out.swap(samples_);
  return out;
}

std::vector<bool> TapDriver::to_bits(uint64_t value, int bits) {
  std::vector<bool> out(bits);
  for (int i = 0; i < bits; ++i) out[i] = (value >> i) & 1;
  return out;
}

uint64_t TapDriver::from_bits(const std::vector<bool>& bits, int first, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count && first + i < static_cast<int>(bits.size()); ++i)
    if (bits[first + i]) value |= 1ull << i;
  return value;
}

}  // namespace cpn
