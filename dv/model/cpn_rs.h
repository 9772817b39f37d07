// Reed-Solomon codec over GF(2^8)

#ifndef CPN_RS_H
#define CPN_RS_H

#include <cstdint>
#include <vector>

namespace cpn {

// Primitive polynomial 0x11D, generator 2, first consecutive root 0
class Gf256 {
 public:
  static uint8_t mul(uint8_t a, uint8_t b);
  static uint8_t div(uint8_t a, uint8_t b);
  static uint8_t inv(uint8_t a);
  static uint8_t pow_alpha(int power);
  static int log(uint8_t a);
};

// Parity symbols of a systematic codeword; symbols[0] is the highest power
std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data, int nsym);

struct RsResult {
  bool ok = false;
  int corrected = 0;
};

// Corrects a codeword (data followed by nsym parity) in place
RsResult rs_decode(std::vector<uint8_t>& codeword, int nsym);

// Codeword bytes of data words, lowest byte first
std::vector<uint8_t> words_to_symbols(const std::vector<uint32_t>& words);
std::vector<uint32_t> symbols_to_words(const std::vector<uint8_t>& symbols);

}  // namespace cpn

#endif
