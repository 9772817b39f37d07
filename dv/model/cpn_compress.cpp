// Test compression reference model

#include "cpn_compress.h"

#include <algorithm>

#include "cpn_lbist_model.h"

namespace cpn {

namespace {

// Rows of bits over GF(2), one vector of words per row
class BitRows {
 public:
  BitRows(int rows, int bits) : words_((bits + 63) / 64), data_(static_cast<size_t>(rows) * words_, 0) {}
  uint64_t* row(int index) { return &data_[static_cast<size_t>(index) * words_]; }
  const uint64_t* row(int index) const { return &data_[static_cast<size_t>(index) * words_]; }
  int words() const { return words_; }

 private:
  int words_;
  std::vector<uint64_t> data_;
};

void xor_into(uint64_t* target, const uint64_t* source, int words) {
  for (int i = 0; i < words; ++i) target[i] ^= source[i];
}

bool test_bit(const uint64_t* row, int bit) { return (row[bit / 64] >> (bit % 64)) & 1; }

void flip_bit(uint64_t* row, int bit) { row[bit / 64] ^= 1ull << (bit % 64); }

int parity_and(const uint64_t* left, const uint64_t* right, int words) {
  uint64_t sum = 0;
  for (int i = 0; i < words; ++i) sum ^= left[i] & right[i];
  return __builtin_parityll(sum);
}

// Register of 32 bits, each a linear form over the input variables
class SymbolicRegister {
 public:
  SymbolicRegister(int variables) : bits_(32, variables), next_(32, variables) {}

  // One used frame: step, then inject the frame's inputs at their stages
  void step(int frame, int inputs, int inputs_log2) {
    const int words = bits_.words();
    for (int b = 0; b < 32; ++b) {
      uint64_t* target = next_.row(b);
      if (b > 0)
        std::copy(bits_.row(b - 1), bits_.row(b - 1) + words, target);
      else
        std::fill(target, target + words, 0);
      if ((LBIST_PRPG_POLY >> b) & 1) xor_into(target, bits_.row(31), words);
    }
    std::swap(bits_, next_);
    const int spacing = 32 >> inputs_log2;
    for (int i = 0; i < inputs; ++i) flip_bit(bits_.row(i * spacing), frame * inputs + i);
  }

  // Linear form of scan_in channel c
  void channel(int c, uint64_t* form) const {
    const int words = bits_.words();
    std::fill(form, form + words, 0);
    const uint32_t taps = lbist_taps(c);
    for (int b = 0; b < 32; ++b)
      if ((taps >> b) & 1) xor_into(form, bits_.row(b), words);
  }

  const uint64_t* bit(int b) const { return bits_.row(b); }

 private:
  BitRows bits_;
  BitRows next_;
};

int rank_of(std::vector<uint32_t> rows) {
  int rank = 0;
  for (int bit = 0; bit < 32; ++bit) {
    auto pivot = std::find_if(rows.begin() + rank, rows.end(), [bit](uint32_t r) { return (r >> bit) & 1; });
    if (pivot == rows.end()) continue;
    std::iter_swap(rows.begin() + rank, pivot);
    for (size_t r = 0; r < rows.size(); ++r)
      if (static_cast<int>(r) != rank && ((rows[r] >> bit) & 1)) rows[r] ^= rows[rank];
    ++rank;
  }
  return rank;
}

}  // namespace

int compress_inputs_log2(int inputs) {
  switch (inputs) {
    case 1: return 0;
    case 2: return 1;
    case 4: return 2;
    case 8: return 3;
    default: return -1;
  }
}

uint32_t inject_vector(uint32_t inputs, int inputs_log2) {
  const int count = 1 << inputs_log2;
  const int spacing = 32 >> inputs_log2;
  uint32_t vector = 0;
  for (int i = 0; i < count; ++i) vector |= ((inputs >> i) & 1u) << (i * spacing);
  return vector;
}

uint32_t decompress_step(uint32_t state, uint32_t inputs, int inputs_log2) {
  return lbist_prpg_step(state) ^ inject_vector(inputs, inputs_log2);
}

int phase_bit(uint32_t state, int channel) { return __builtin_parity(state & lbist_taps(channel)); }

uint32_t decompress_channels(uint32_t state, int channels) { return lbist_phase_shifter(state, channels); }

uint8_t compact(uint32_t sample) {
  uint8_t outputs = 0;
  for (int c = 0; c < 32; ++c)
    if ((sample >> c) & 1) outputs ^= COMPACTOR_ROWS[c];
  return outputs;
}

std::vector<uint32_t> expand_inputs(int inputs, int length, int channels,
                                    const std::vector<uint32_t>& inputs_per_used_frame) {
  const int inputs_log2 = compress_inputs_log2(inputs);
  const int warmup = compress_warmup(inputs);
  std::vector<uint32_t> scan_in;
  uint32_t state = 0;
  for (int u = 0; u < warmup + length; ++u) {
    const uint32_t frame = u < static_cast<int>(inputs_per_used_frame.size()) ? inputs_per_used_frame[u] : 0;
    state = decompress_step(state, frame, inputs_log2);
    if (u >= warmup) scan_in.push_back(decompress_channels(state, channels));
  }
  return scan_in;
}

std::optional<std::vector<uint32_t>> encode_cube(int inputs, int length, const std::vector<CareBit>& cares,
                                                 std::mt19937_64& rng) {
  const int inputs_log2 = compress_inputs_log2(inputs);
  if (inputs_log2 < 0 || length < 1) return std::nullopt;
  const int warmup = compress_warmup(inputs);
  const int frames = warmup + length;
  const int variables = frames * inputs;

  // Care bits in shift order
  std::vector<CareBit> sorted = cares;
  std::stable_sort(sorted.begin(), sorted.end(), [](const CareBit& a, const CareBit& b) { return a.shift < b.shift; });
  for (const CareBit& care : sorted)
    if (care.shift < 0 || care.shift >= length || care.channel < 0 || care.channel >= 32) return std::nullopt;

  // Reduce each care bit's equation against the rows taken so far
  SymbolicRegister state(variables);
  BitRows rows(static_cast<int>(sorted.size()), variables + 1);
  const int words = rows.words();
  std::vector<int> pivots;
  std::vector<uint8_t> rhs;
  std::vector<uint64_t> form(words);
  size_t next = 0;
  for (int u = 0; u < frames && next < sorted.size(); ++u) {
    state.step(u, inputs, inputs_log2);
    if (u < warmup) continue;
    for (; next < sorted.size() && sorted[next].shift == u - warmup; ++next) {
      state.channel(sorted[next].channel, form.data());
      uint8_t value = static_cast<uint8_t>(sorted[next].value & 1);
      for (size_t r = 0; r < pivots.size(); ++r) {
        if (!test_bit(form.data(), pivots[r])) continue;
        xor_into(form.data(), rows.row(static_cast<int>(r)), words);
        value ^= rhs[r];
      }
      int pivot = -1;
      for (int i = 0; i < words && pivot < 0; ++i)
        if (form[i]) pivot = i * 64 + __builtin_ctzll(form[i]);
      if (pivot < 0) {
        if (value) return std::nullopt;
        continue;
      }
      std::copy(form.begin(), form.end(), rows.row(static_cast<int>(pivots.size())));
      pivots.push_back(pivot);
      rhs.push_back(value);
    }
  }

  // Draw the free variables, then fix the pivots from the last row back
  std::vector<uint64_t> solution(words, 0);
  for (int v = 0; v < variables; ++v)
    if (rng() & 1) flip_bit(solution.data(), v);
  for (int r = static_cast<int>(pivots.size()) - 1; r >= 0; --r) {
    const int pivot = pivots[r];
    if (test_bit(solution.data(), pivot)) flip_bit(solution.data(), pivot);
    const int value = rhs[r] ^ parity_and(rows.row(r), solution.data(), words);
    if (value) flip_bit(solution.data(), pivot);
  }

  std::vector<uint32_t> frame_inputs(frames, 0);
  for (int u = 0; u < frames; ++u)
    for (int i = 0; i < inputs; ++i)
      if (test_bit(solution.data(), u * inputs + i)) frame_inputs[u] |= 1u << i;
  return frame_inputs;
}

int warmup_rank(int inputs) {
  const int inputs_log2 = compress_inputs_log2(inputs);
  if (inputs_log2 < 0) return 0;
  const int warmup = compress_warmup(inputs);
  SymbolicRegister state(warmup * inputs);
  for (int u = 0; u < warmup; ++u) state.step(u, inputs, inputs_log2);
  std::vector<uint32_t> rows;
  for (int b = 0; b < 32; ++b) rows.push_back(static_cast<uint32_t>(state.bit(b)[0]));
  return rank_of(rows);
}

int phase_shifter_rank() {
  std::vector<uint32_t> rows;
  for (int c = 0; c < 32; ++c) rows.push_back(lbist_taps(c));
  return rank_of(rows);
}

bool compactor_rows_ok() {
  for (int c = 0; c < 32; ++c) {
    if (__builtin_popcount(COMPACTOR_ROWS[c]) != 3) return false;
    for (int other = 0; other < c; ++other)
      if (COMPACTOR_ROWS[other] == COMPACTOR_ROWS[c]) return false;
  }
  return true;
}

}  // namespace cpn
