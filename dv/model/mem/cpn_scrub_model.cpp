// Repair scrub and soft-repair model

#include "cpn_scrub_model.h"

#include <algorithm>

#include "../cpn_packet.h"
#include "../cpn_rs.h"

namespace cpn {
namespace mem {

namespace {

constexpr int kImageT = 16;
constexpr uint32_t kIoAllOnes = 0xFF;

}  // namespace

std::optional<std::vector<uint64_t>> decode_otp_image(const std::vector<uint32_t>& otp,
                                                      int macros) {
  // Build the header the loader assumes
  Header header;
  header.type = PKT_REPAIR;
  header.rs = true;
  header.t = kImageT;
  header.length = static_cast<uint32_t>(2 * macros);
  uint32_t header_words[2];
  encode_header(header, header_words);

  // Decode the body codeword by codeword
  const int body_words = 2 * macros + 1;
  const int data_per_codeword = rs_data_words(kImageT);
  const int parity = rs_parity_words(kImageT);
  std::vector<uint32_t> body;
  size_t position = 2;
  for (int start = 0; start < body_words; start += data_per_codeword) {
    const int data = std::min(data_per_codeword, body_words - start);
    if (position + static_cast<size_t>(data + parity) > otp.size()) return std::nullopt;
    std::vector<uint32_t> words(otp.begin() + static_cast<long>(position),
                                otp.begin() + static_cast<long>(position + data + parity));
    std::vector<uint8_t> symbols = words_to_symbols(words);
    symbols.resize(static_cast<size_t>(4 * data + 2 * kImageT));
    RsResult result = rs_decode(symbols, 2 * kImageT);
    if (!result.ok) return std::nullopt;
    symbols.resize(static_cast<size_t>(4 * data));
    std::vector<uint32_t> decoded = symbols_to_words(symbols);
    body.insert(body.end(), decoded.begin(), decoded.end());
    position += static_cast<size_t>(data + parity);
  }

  // Check the CRC over the assumed header and the payload
  std::vector<uint32_t> payload(body.begin(), body.end() - 1);
  if (packet_crc32(header_words, payload) != body.back()) return std::nullopt;
  std::vector<uint64_t> words(static_cast<size_t>(macros));
  for (int m = 0; m < macros; ++m) {
    words[m] = payload[2 * m] | (uint64_t{payload[2 * m + 1]} << 32);
  }
  return words;
}

ScrubPass scrub_pass(const std::vector<RepairGeom>& geoms, std::vector<RepairState>& states,
                     const std::optional<std::vector<uint64_t>>& image) {
  ScrubPass pass;
  pass.image_clean = image.has_value();

  // Restore unmodified macros that differ
  for (size_t m = 0; m < states.size() && image; ++m) {
    RepairState& state = states[m];
    const uint64_t word = (*image)[m];
    if (state.modified || state.word == word) continue;
    state.apply(geoms[m], RbOp::kRestore, word, 0);
    pass.restored.push_back(static_cast<int>(m));
    if (pass.first_mismatch < 0) pass.first_mismatch = static_cast<int>(m);
  }

  // Advance the pending spares of every macro
  for (size_t m = 0; m < states.size(); ++m) states[m].apply(geoms[m], RbOp::kCommit, 0, 0);
  return pass;
}

std::optional<SoftRepairTable::AddColumn> SoftRepairTable::take(const RepairGeom& geom, int macro,
                                                                uint32_t phys) {
  ++taken_;
  if (threshold_ == 0) return std::nullopt;

  // Count in the entry of the column, or the lowest free one
  Entry* entry = nullptr;
  for (Entry& candidate : entries_) {
    if (candidate.used && candidate.macro == macro && candidate.phys_col == phys) entry = &candidate;
  }
  if (entry) {
    ++entry->count;
  } else {
    for (Entry& candidate : entries_) {
      if (candidate.used) continue;
      candidate = Entry{true, macro, phys, 1};
      entry = &candidate;
      break;
    }
  }

  // A full table ages every entry and drops the event
  if (!entry) {
    for (Entry& candidate : entries_) {
      if (--candidate.count == 0) candidate.used = false;
    }
    ++dropped_;
    return std::nullopt;
  }
  if (entry->count < threshold_) return std::nullopt;
  entry->used = false;
  return AddColumn{macro, phys / geom.col_mux, phys};
}

void SoftRepairTable::clear() {
  for (Entry& entry : entries_) entry.used = false;
}

int SoftRepairTable::count(int macro, uint32_t phys) const {
  for (const Entry& entry : entries_) {
    if (entry.used && entry.macro == macro && entry.phys_col == phys) return entry.count;
  }
  return 0;
}

uint32_t event_phys_col(const RepairGeom& geom, const RepairState& state, uint32_t addr,
                        uint32_t io) {
  const uint32_t colsel = (addr % geom.depth) % geom.col_mux;
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    if (word_col_en(state.word, j) && word_col_io(state.word, j) == io && !state.pending[j]) {
      return phys_col(geom.width + j, colsel, geom.col_mux, geom.mirror);
    }
  }
  return phys_col(io, colsel, geom.col_mux, geom.mirror);
}

int free_spare(const RepairGeom& geom, uint64_t word) {
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    if (!word_col_en(word, j) && word_col_io(word, j) != kIoAllOnes) return static_cast<int>(j);
  }
  return -1;
}

int spares_on_io(const RepairGeom& geom, uint64_t word, uint32_t io) {
  int count = 0;
  for (uint32_t j = 0; j < geom.spare_cols && j < 4; ++j) {
    if (word_col_en(word, j) && word_col_io(word, j) == io) ++count;
  }
  return count;
}

}  // namespace mem
}  // namespace cpn
