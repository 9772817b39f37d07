// Stand-in SRAM and OTP models

#include <cstdint>
#include <map>
#include <vector>

#include "cpn_dpi.h"

namespace {

constexpr int RAW_WORDS = 5;  // 148 bits

std::map<uint64_t, std::vector<uint32_t>>& plain_sram() {
  static std::map<uint64_t, std::vector<uint32_t>> cells;
  return cells;
}

}  // namespace

// The definitions are weak, so the memory models' own definitions take precedence
extern "C" {

// Plain array, zero where never written; a write shows its data on rdata
__attribute__((weak)) void sram_access(int macro, svBit en, svBit we, int addr,
                                       const svBitVecVal* wdata, svBitVecVal* rdata) {
  if (!en) return;
  uint64_t key = (static_cast<uint64_t>(macro) << 32) | static_cast<uint32_t>(addr);
  auto& word = plain_sram()[key];
  if (word.empty()) word.assign(RAW_WORDS, 0);
  if (we)
    for (int i = 0; i < RAW_WORDS; ++i) word[i] = wdata[i];
  for (int i = 0; i < RAW_WORDS; ++i) rdata[i] = word[i];
}

// OTP of zeros, one word per request on the next edge
static int otp_pending = 0;

__attribute__((weak)) int otp_ready(void) { return 1; }

__attribute__((weak)) void otp_request(int addr) {
  (void)addr;
  ++otp_pending;
}

__attribute__((weak)) void otp_response(svBit* valid, int* data) {
  *valid = otp_pending > 0;
  *data = 0;
  if (otp_pending > 0) --otp_pending;
}

}  // extern "C"
