// OTP model

#ifndef CPN_OTP_MODEL_H
#define CPN_OTP_MODEL_H

#include <cstdint>
#include <functional>
#include <unordered_map>
#include <vector>

namespace cpn {
namespace mem {

// OTP array: one word per four cycles, responses in request order
class OtpModel {
 public:
  static OtpModel& instance();
  void reset();
  void set_image(const std::vector<uint32_t>& image);
  const std::vector<uint32_t>& image() const { return image_; }
  // Flips bits of a word in the stored image
  void corrupt(uint32_t addr, uint32_t mask);
  // Flips bits of the next read of addr only
  void corrupt_next_read(uint32_t addr, uint32_t mask);
  void set_interval(int cycles) { interval_ = cycles; }
  // Image used when none was set, built on the first request
  std::vector<uint32_t> (*default_image)() = nullptr;
  // Called for every request taken, before it is queued
  std::function<void(uint32_t addr)> on_request;

  bool ready() const;
  void request(uint32_t addr);
  void response(bool* valid, uint32_t* data);

  uint64_t requests = 0;
  uint64_t first_request_cycle = 0;
  uint64_t last_response_cycle = 0;
  uint64_t cycle = 0;

 private:
  struct Pending {
    uint32_t addr;
    uint64_t due;
  };
  std::vector<uint32_t> image_;
  std::unordered_map<uint32_t, uint32_t> transient_;
  std::vector<Pending> queue_;
  uint64_t next_accept_ = 0;
  int interval_ = 4;
};

// OTP image of repair words: a REPAIR packet with RS at t = 16, two payload
// words per macro
std::vector<uint32_t> build_otp_image(const std::vector<uint64_t>& words);

}  // namespace mem
}  // namespace cpn

#endif
