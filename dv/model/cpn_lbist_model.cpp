// Logic BIST reference model

#include "cpn_lbist_model.h"

#include <algorithm>
#include <cstdio>

#include "cpn_scan_model.h"

namespace cpn {

namespace {

uint32_t low_mask(int bits) { return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u); }

}  // namespace

uint32_t lbist_taps(int channel) {
  const int c = channel & 31;
  return (1u << c) | (1u << ((5 * c + 3) % 32)) | (1u << ((13 * c + 17) % 32));
}

uint32_t lbist_prpg_step(uint32_t state) {
  return (state << 1) ^ ((state >> 31) ? LBIST_PRPG_POLY : 0u);
}

uint32_t lbist_phase_shifter(uint32_t state, int channels) {
  uint32_t bits = 0;
  for (int c = 0; c < channels && c < 32; ++c)
    bits |= static_cast<uint32_t>(__builtin_parity(state & lbist_taps(c))) << c;
  return bits;
}

uint32_t lbist_misr_step(uint32_t misr, uint32_t sample) {
  return (misr << 1) ^ ((misr >> 31) ? LBIST_MISR_POLY : 0u) ^ sample;
}

uint64_t lbist_run_cycles(int patterns, int length, int capture) {
  return static_cast<uint64_t>(patterns + 1) * length +
         static_cast<uint64_t>(patterns) * (capture + 2 * LBIST_IDLE);
}

// ---------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------

LbistSequence::LbistSequence(const NodeConfig& node, int channels, int patterns, uint32_t seed,
                             uint32_t misr_mask)
    : length_(node.length),
      capture_(node.capture),
      patterns_(patterns),
      prpg_(seed) {
  const int width = std::min(node.channels, channels);
  channel_mask_ = low_mask(width);
  capture_ce_ = node.capture_ce_mask & low_mask(channels);
  misr_mask_ = misr_mask & channel_mask_;
  total_ = lbist_run_cycles(patterns, length_, capture_);
}

int LbistSequence::offset() const {
  const uint64_t period = static_cast<uint64_t>(length_) + capture_ + 2 * LBIST_IDLE;
  return static_cast<int>(cycle_ % period);
}

int LbistSequence::phase() const {
  const uint64_t period = static_cast<uint64_t>(length_) + capture_ + 2 * LBIST_IDLE;
  return static_cast<int>(cycle_ / period);
}

LbistSequence::Kind LbistSequence::kind() const {
  if (cycle_ >= total_) return DONE;
  const int o = offset();
  if (o < length_) return SHIFT;
  if (o < length_ + LBIST_IDLE) return IDLE;
  if (o < length_ + LBIST_IDLE + capture_) return CAPTURE;
  return IDLE;
}

uint32_t LbistSequence::scan_in() const {
  if (kind() != SHIFT) return held_;
  return lbist_phase_shifter(prpg_, 32) & channel_mask_;
}

uint32_t LbistSequence::ce() const {
  switch (kind()) {
    case SHIFT: return channel_mask_;
    case CAPTURE: return capture_ce_;
    default: return 0;
  }
}

bool LbistSequence::sampled() const { return kind() == SHIFT && phase() >= 1; }

void LbistSequence::step(uint32_t scan_out) {
  const Kind now = kind();
  if (now == DONE) return;
  if (now == SHIFT) {
    if (phase() >= 1) misr_ = lbist_misr_step(misr_, scan_out & misr_mask_);
    held_ = scan_in();
    prpg_ = lbist_prpg_step(prpg_);
    ++shifts_;
  } else if (now == CAPTURE && offset() == length_ + LBIST_IDLE + capture_ - 1) {
    ++windows_;
  }
  ++cycle_;
}

void lbist_core_step(LbistSequence& sequence, CoreModel& core, int channels, LbistWrap* wrap) {
  // A wrapped core with no wrapper given runs under WS_BYPASS
  LbistWrap bypass;
  if (!wrap && core.wrapped_chains() >= 0) {
    bypass.wrapped = true;
    bypass.internal_chains = core.wrapped_chains();
    wrap = &bypass;
  }
  const bool wrapped = wrap && wrap->wrapped;
  const int internal = wrapped ? wrap->internal_chains : channels;
  const uint32_t internal_mask = low_mask(internal);
  const int opcode = wrapped ? wrap->instruction : 0;
  const bool core_clocked = opcode != WP_EXTEST;
  if (wrapped && wrap->wbr.size() < static_cast<size_t>(WRAP_CELLS)) wrap->wbr.resize(WRAP_CELLS, 0);
  switch (sequence.kind()) {
    case LbistSequence::SHIFT: {
      const uint32_t in = sequence.scan_in();
      const uint32_t ce = sequence.ce();
      if (!wrapped) {
        sequence.step(core.scan_out());
        core.shift(in, ce);
        break;
      }
      // Internal chains on the low channels; under a parallel instruction each WBR chain is
      // a shift register of its own length on the channel above them
      uint32_t out = core.scan_out() & internal_mask;
      if (opcode == WP_INTEST || opcode == WP_EXTEST) {
        for (int c = 0; c < WRAP_WBR_CHAINS; ++c) {
          const auto [first, count] = wbr_chain_cells(c);
          const int channel = internal + c;
          out |= static_cast<uint32_t>(wrap->wbr[first]) << channel;
          if (!((ce >> channel) & 1)) continue;
          for (int i = first; i + 1 < first + count; ++i) wrap->wbr[i] = wrap->wbr[i + 1];
          wrap->wbr[first + count - 1] = (in >> channel) & 1;
        }
      }
      sequence.step(out);
      if (core_clocked) core.shift(in & internal_mask, ce & internal_mask);
      break;
    }
    case LbistSequence::CAPTURE:
      if (!wrapped)
        core.capture(sequence.ce());
      else if (core_clocked)
        core.capture(sequence.ce() & internal_mask, wrapper_holds_inputs(opcode) ? wrap->core_in : 0, internal);
      sequence.step(0);
      break;
    case LbistSequence::DONE:
      break;
    default:
      sequence.step(0);
      break;
  }
}

uint32_t lbist_run_core(CoreModel& core, const NodeConfig& node, int channels, int patterns,
                        uint32_t seed, uint32_t misr_mask, int* windows, LbistWrap* wrap) {
  LbistSequence sequence(node, channels, patterns, seed, misr_mask);
  while (sequence.kind() != LbistSequence::DONE) lbist_core_step(sequence, core, channels, wrap);
  if (windows) *windows = sequence.windows_done();
  return sequence.misr();
}

// ---------------------------------------------------------------------------
// Packets
// ---------------------------------------------------------------------------

std::vector<uint32_t> lbist_payload(int patterns, std::vector<LbistRecord> records,
                                    uint32_t word0_high) {
  std::sort(records.begin(), records.end(),
            [](const LbistRecord& a, const LbistRecord& b) { return a.host < b.host; });
  uint64_t map = 0;
  for (const LbistRecord& record : records) map |= 1ull << (record.host & 63);
  std::vector<uint32_t> words = {(static_cast<uint32_t>(patterns) & 0xFFFF) | (word0_high << 16),
                                 static_cast<uint32_t>(map), static_cast<uint32_t>(map >> 32)};
  for (const LbistRecord& record : records) {
    words.push_back(record.seed);
    words.push_back(record.misr_mask);
    words.push_back(record.expected);
  }
  return words;
}

LbistPayload parse_lbist_payload(const std::vector<uint32_t>& payload) {
  LbistPayload parsed;
  auto word = [&payload](size_t i) { return i < payload.size() ? payload[i] : 0u; };
  parsed.patterns = static_cast<int>(word(0) & 0xFFFF);
  parsed.map = static_cast<uint64_t>(word(1)) | static_cast<uint64_t>(word(2)) << 32;
  const size_t hosts = static_cast<size_t>(__builtin_popcountll(parsed.map));
  parsed.length_ok = payload.size() == 3 + 3 * hosts;
  parsed.seeds_ok = true;
  size_t j = 0;
  for (int k = 0; k < 64; ++k) {
    if (!((parsed.map >> k) & 1)) continue;
    if (3 + 3 * j + 2 >= payload.size()) break;
    LbistRecord record;
    record.host = k;
    record.seed = payload[3 + 3 * j];
    record.misr_mask = payload[4 + 3 * j];
    record.expected = payload[5 + 3 * j];
    if (record.seed == 0) parsed.seeds_ok = false;
    parsed.records.push_back(record);
    ++j;
  }
  return parsed;
}

std::string LbistEntry::describe() const {
  char text[120];
  snprintf(text, sizeof text, "host %d pass %d aborted %d patterns %u signature %08x", host, pass,
           aborted, patterns, signature);
  return text;
}

LbistResult decode_lbist_result(const std::vector<uint32_t>& payload) {
  LbistResult result;
  char text[160];
  if (payload.empty()) {
    result.problem = "LBIST_RESULT without payload";
    return result;
  }
  const uint32_t word0 = payload[0];
  const size_t count = word0 & 0x7F;
  result.resend = (word0 >> 16) & 1;
  if (word0 & ~0x1007Fu) {
    snprintf(text, sizeof text, "word 0 %08x has bits set outside 6:0 and 16", word0);
    result.problem += text;
  }
  if (count > 64) {
    snprintf(text, sizeof text, "%s%zu entries, at most 64", result.problem.empty() ? "" : "; ",
             count);
    result.problem += text;
  }
  if (payload.size() != 1 + 2 * count) {
    snprintf(text, sizeof text, "%s%zu payload words for %zu entries, expected %zu",
             result.problem.empty() ? "" : "; ", payload.size(), count, 1 + 2 * count);
    result.problem += text;
  }
  for (size_t e = 0; e < count && 2 + 2 * e < payload.size(); ++e) {
    const uint32_t a = payload[1 + 2 * e];
    LbistEntry entry;
    entry.host = static_cast<int>(a & 0x3F);
    entry.pass = (a >> 8) & 1;
    entry.aborted = (a >> 9) & 1;
    entry.patterns = a >> 16;
    entry.signature = payload[2 + 2 * e];
    if (a & 0xFCC0u) {
      snprintf(text, sizeof text, "%sentry %zu word a %08x has bits set outside 5:0, 9:8, 31:16",
               result.problem.empty() ? "" : "; ", e, a);
      result.problem += text;
    }
    if (!result.entries.empty() && entry.host <= result.entries.back().host) {
      snprintf(text, sizeof text, "%sentry %zu for host %d out of host order",
               result.problem.empty() ? "" : "; ", e, entry.host);
      result.problem += text;
    }
    result.entries.push_back(entry);
  }
  return result;
}

std::vector<uint32_t> encode_lbist_result(const LbistResult& result) {
  std::vector<uint32_t> words = {static_cast<uint32_t>(result.entries.size() & 0x7F) |
                                 (result.resend ? 1u << 16 : 0u)};
  for (const LbistEntry& entry : result.entries) {
    words.push_back((static_cast<uint32_t>(entry.host) & 0x3F) | (entry.pass ? 1u << 8 : 0u) |
                    (entry.aborted ? 1u << 9 : 0u) | (entry.patterns << 16));
    words.push_back(entry.signature);
  }
  return words;
}

}  // namespace cpn
