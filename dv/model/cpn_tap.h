// Bit-level TAP driver

#ifndef CPN_TAP_H
#define CPN_TAP_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace cpn {

constexpr int TAP_IR_BITS = 4;
constexpr uint32_t TAP_IR_IDCODE = 0x1;
constexpr uint32_t TAP_IR_REG_ACCESS = 0x8;
constexpr uint32_t TAP_IR_BYPASS = 0xF;
constexpr int TAP_REG_ACCESS_BITS = 46;

// Result of a REG_ACCESS capture
struct RegResult {
  uint32_t data = 0;
  bool done = false;
  bool error = false;
  bool lost = false;
  uint64_t zero_bits = 0;  // bits 45:35, zero by the specification
};

// The fields of one captured REG_ACCESS value
RegResult reg_access_result(uint64_t value);

// Drives tms and tdi on the falling edge of tck and samples tdo before the rising edge.
// Sequences start and end in Run-Test/Idle.
class TapDriver {
 public:
  // One half period of the TCK generator
  void half_period(bool tck_now, bool tdo, bool* tck, bool* tms, bool* tdi);
  bool idle() const { return queue_.empty() && !current_valid_; }
  void set_running(bool running) { running_ = running; }
  bool running() const { return running_; }
  void clear() {
    queue_.clear();
    current_valid_ = false;
  }

  void reset_to_idle();  // five cycles with TMS high, then Run-Test/Idle
  void shift_ir(uint32_t value, int bits);
  void shift_dr(const std::vector<bool>& bits);
  // DR scans from Update-DR straight to the next Capture-DR, then Run-Test/Idle
  void shift_dr_chain(const std::vector<std::vector<bool>>& scans);
  void run_idle(int cycles);
  // Samples of every shift queued since the last take, in order
  std::vector<bool> take_samples();
  uint64_t tck_cycles() const { return cycles_; }

  static std::vector<bool> to_bits(uint64_t value, int bits);
  static uint64_t from_bits(const std::vector<bool>& bits, int first, int count);

 private:
  struct Step {
    bool tms = false;
    bool tdi = false;
    bool sample = false;
  };
  void push(bool tms, bool tdi, bool sample) { queue_.push_back({tms, tdi, sample}); }
  std::deque<Step> queue_;
  Step current_;
  bool current_valid_ = false;
  bool running_ = true;
  bool tms_ = true;
  bool tdi_ = false;
  std::vector<bool> samples_;
  uint64_t cycles_ = 0;
};

}  // namespace cpn

#endif
