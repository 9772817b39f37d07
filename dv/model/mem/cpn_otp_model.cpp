// OTP model

#include "cpn_otp_model.h"

#include "../cpn_dpi.h"
#include "../cpn_packet.h"

namespace cpn {
namespace mem {

OtpModel& OtpModel::instance() {
  static OtpModel otp;
  return otp;
}

void OtpModel::reset() {
  queue_.clear();
  transient_.clear();
  next_accept_ = 0;
  requests = 0;
  first_request_cycle = 0;
  last_response_cycle = 0;
  cycle = 0;
}

void OtpModel::set_image(const std::vector<uint32_t>& image) { image_ = image; }

void OtpModel::corrupt(uint32_t addr, uint32_t mask) {
  if (addr >= image_.size()) image_.resize(addr + 1, 0);
  image_[addr] ^= mask;
}

void OtpModel::corrupt_next_read(uint32_t addr, uint32_t mask) { transient_[addr] ^= mask; }

bool OtpModel::ready() const { return cycle + 1 >= next_accept_ && queue_.size() < 4; }

void OtpModel::request(uint32_t addr) {
  if (image_.empty() && default_image) image_ = default_image();
  if (on_request) on_request(addr);
  if (requests == 0) first_request_cycle = cycle;
  ++requests;
  queue_.push_back({addr, cycle + static_cast<uint64_t>(interval_) - 1});
  next_accept_ = cycle + static_cast<uint64_t>(interval_);
}

void OtpModel::response(bool* valid, uint32_t* data) {
  *valid = false;
  *data = 0;
  if (queue_.empty() || queue_.front().due > cycle) return;
  uint32_t addr = queue_.front().addr;
  queue_.erase(queue_.begin());
  uint32_t word = addr < image_.size() ? image_[addr] : 0xFFFFFFFFu;
  auto flip = transient_.find(addr);
  if (flip != transient_.end()) {
    word ^= flip->second;
    transient_.erase(flip);
  }
  *valid = true;
  *data = word;
  last_response_cycle = cycle;
}

std::vector<uint32_t> build_otp_image(const std::vector<uint64_t>& words) {
  Packet image;
  image.header.type = PKT_REPAIR;
  image.header.rs = true;
  image.header.t = 16;
  image.header.seq = 0;
  for (uint64_t word : words) {
    image.payload.push_back(static_cast<uint32_t>(word));
    image.payload.push_back(static_cast<uint32_t>(word >> 32));
  }
  image.header.length = static_cast<uint32_t>(image.payload.size());
  return encode_packet(image);
}

}  // namespace mem
}  // namespace cpn

// DPI entry points

extern "C" {

int otp_ready(void) {
  cpn::mem::OtpModel& otp = cpn::mem::OtpModel::instance();
  int ready = otp.ready() ? 1 : 0;
  ++otp.cycle;
  return ready;
}

void otp_request(int addr) { cpn::mem::OtpModel::instance().request(static_cast<uint32_t>(addr)); }

void otp_response(svBit* valid, int* data) {
  bool out_valid;
  uint32_t out_data;
  cpn::mem::OtpModel::instance().response(&out_valid, &out_data);
  *valid = out_valid ? 1 : 0;
  *data = static_cast<int>(out_data);
}

}  // extern "C"
