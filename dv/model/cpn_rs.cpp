// Reed-Solomon codec over GF(2^8)

#include "cpn_rs.h"

#include <algorithm>

namespace cpn {

namespace {

struct Tables {
  uint8_t exp[512];
  int log[256];
  Tables() {
    int value = 1;
    for (int i = 0; i < 255; ++i) {
      exp[i] = static_cast<uint8_t>(value);
      log[value] = i;
      value <<= 1;
      if (value & 0x100) value ^= 0x11D;
    }
    for (int i = 255; i < 512; ++i) exp[i] = exp[i - 255];
    log[0] = -1;
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

// Polynomials are held lowest power first inside this file
using Poly = std::vector<uint8_t>;

uint8_t poly_eval(const Poly& poly, uint8_t x) {
  uint8_t result = 0;
  for (size_t i = poly.size(); i-- > 0;) result = Gf256::mul(result, x) ^ poly[i];
  return result;
}

}  // namespace

uint8_t Gf256::mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  const Tables& tab = tables();
  return tab.exp[tab.log[a] + tab.log[b]];
}

uint8_t Gf256::div(uint8_t a, uint8_t b) {
  if (a == 0) return 0;
  const Tables& tab = tables();
  return tab.exp[(tab.log[a] - tab.log[b] + 255) % 255];
}

uint8_t Gf256::inv(uint8_t a) { return div(1, a); }

uint8_t Gf256::pow_alpha(int power) {
  power %= 255;
  if (power < 0) power += 255;
  return tables().exp[power];
}

int Gf256::log(uint8_t a) { return tables().log[a]; }

std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data, int nsym) {
  // Build the generator, highest power first, roots alpha^0 .. alpha^(nsym-1)
  std::vector<uint8_t> generator = {1};
  for (int i = 0; i < nsym; ++i) {
    std::vector<uint8_t> next(generator.size() + 1, 0);
    uint8_t root = Gf256::pow_alpha(i);
    for (size_t j = 0; j < generator.size(); ++j) {
      next[j] ^= generator[j];
      next[j + 1] ^= Gf256::mul(generator[j], root);
    }
    generator = next;
  }

  // Divide data times x^nsym by the generator
  std::vector<uint8_t> remainder(nsym, 0);
  for (uint8_t symbol : data) {
    uint8_t feedback = symbol ^ remainder[0];
    std::rotate(remainder.begin(), remainder.begin() + 1, remainder.end());
    remainder[nsym - 1] = 0;
    if (feedback != 0)
      for (int j = 0; j < nsym; ++j) remainder[j] ^= Gf256::mul(generator[j + 1], feedback);
  }
  return remainder;
}

RsResult rs_decode(std::vector<uint8_t>& codeword, int nsym) {
  RsResult result;
  const int n = static_cast<int>(codeword.size());
  if (n > 255 || nsym <= 0 || nsym >= n) return result;

  // Compute syndromes S_j = c(alpha^j)
  Poly received(n);
  for (int i = 0; i < n; ++i) received[n - 1 - i] = codeword[i];
  Poly syndrome(nsym);
  bool clean = true;
  for (int j = 0; j < nsym; ++j) {
    syndrome[j] = poly_eval(received, Gf256::pow_alpha(j));
    if (syndrome[j]) clean = false;
  }
  if (clean) {
    result.ok = true;
    return result;
  }

  // Solve the key equation by Berlekamp-Massey
  Poly locator = {1};
  Poly previous = {1};
  int length = 0;
  int shift = 1;
  uint8_t previous_discrepancy = 1;
  for (int r = 0; r < nsym; ++r) {
    uint8_t discrepancy = syndrome[r];
    for (int i = 1; i <= length && i < static_cast<int>(locator.size()); ++i)
      discrepancy ^= Gf256::mul(locator[i], syndrome[r - i]);
    if (discrepancy == 0) {
      ++shift;
      continue;
    }
    Poly updated = locator;
    uint8_t scale = Gf256::div(discrepancy, previous_discrepancy);
    if (updated.size() < previous.size() + shift) updated.resize(previous.size() + shift, 0);
    for (size_t i = 0; i < previous.size(); ++i)
      updated[i + shift] ^= Gf256::mul(scale, previous[i]);
    if (2 * length <= r) {
      previous = locator;
      length = r + 1 - length;
      previous_discrepancy = discrepancy;
      shift = 1;
    } else {
      ++shift;
    }
    locator = updated;
  }
  while (locator.size() > 1 && locator.back() == 0) locator.pop_back();
  const int degree = static_cast<int>(locator.size()) - 1;
  if (degree != length || 2 * degree > nsym) return result;

  // Find error positions by Chien search over the shortened length
  std::vector<int> positions;
  for (int power = 0; power < n; ++power) {
    uint8_t x_inverse = Gf256::pow_alpha(-power);
    if (poly_eval(locator, x_inverse) == 0) positions.push_back(power);
  }
  if (static_cast<int>(positions.size()) != degree) return result;

  // Compute magnitudes by Forney, first root 0
  Poly omega(nsym, 0);
  for (int i = 0; i < nsym; ++i)
    for (int j = 0; j < static_cast<int>(locator.size()) && i + j < nsym; ++j)
      omega[i + j] ^= Gf256::mul(syndrome[i], locator[j]);
  Poly derivative;
  for (size_t i = 1; i < locator.size(); ++i) derivative.push_back((i & 1) ? locator[i] : 0);
  for (int power : positions) {
    uint8_t x = Gf256::pow_alpha(power);
    uint8_t x_inverse = Gf256::pow_alpha(-power);
    uint8_t denominator = poly_eval(derivative, x_inverse);
    if (denominator == 0) return result;
    uint8_t magnitude = Gf256::mul(x, Gf256::div(poly_eval(omega, x_inverse), denominator));
    codeword[n - 1 - power] ^= magnitude;
  }

  // Confirm the corrected word is a codeword
  for (int i = 0; i < n; ++i) received[n - 1 - i] = codeword[i];
  for (int j = 0; j < nsym; ++j)
    if (poly_eval(received, Gf256::pow_alpha(j)) != 0) return result;
  result.ok = true;
  result.corrected = degree;
  return result;
}

std::vector<uint8_t> words_to_symbols(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> symbols;
  symbols.reserve(words.size() * 4);
  for (uint32_t word : words)
    for (int b = 0; b < 4; ++b) symbols.push_back(static_cast<uint8_t>(word >> (8 * b)));
  return symbols;
}

std::vector<uint32_t> symbols_to_words(const std::vector<uint8_t>& symbols) {
  std::vector<uint32_t> words((symbols.size() + 3) / 4, 0);
  for (size_t i = 0; i < symbols.size(); ++i)
    words[i / 4] |= static_cast<uint32_t>(symbols[i]) << (8 * (i % 4));
  return words;
}

}  // namespace cpn
