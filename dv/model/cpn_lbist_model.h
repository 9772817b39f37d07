// Logic BIST reference model

#ifndef CPN_LBIST_MODEL_H
#define CPN_LBIST_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

namespace cpn {

class CoreModel;
struct NodeConfig;

constexpr uint32_t LBIST_PRPG_POLY = 0x00400007u;  // x^32 + x^22 + x^2 + x + 1
constexpr uint32_t LBIST_MISR_POLY = 0x000000AFu;  // x^32 + x^7 + x^5 + x^3 + x^2 + x + 1
constexpr int LBIST_IDLE = 2;                      // idle cycles on each side of a window
constexpr int LBIST_MAX_PATTERNS = 65535;
constexpr int LBIST_START_DELAY = 3;    // start marker leaves the root in t, host k shifts in t + k + 3
constexpr int LBIST_RESULT_LATENCY = 48;  // first header word offered after the later of e and f

// PRPG, phase shifter and MISR
uint32_t lbist_taps(int channel);
uint32_t lbist_prpg_step(uint32_t state);
uint32_t lbist_phase_shifter(uint32_t state, int channels);  // scan_in bits 0 to channels - 1
uint32_t lbist_misr_step(uint32_t misr, uint32_t sample);
// First to last shift cycle of a run, both counted: (N + 1) L + N (C + 4)
uint64_t lbist_run_cycles(int patterns, int length, int capture);

// The pins of one host's run, cycle by cycle from its first shift cycle
class LbistSequence {
 public:
  enum Kind { SHIFT, IDLE, CAPTURE, DONE };

  LbistSequence() = default;
  // channels is the core's channel count; w_k above it is cut to it
  LbistSequence(const NodeConfig& node, int channels, int patterns, uint32_t seed,
                uint32_t misr_mask);

  Kind kind() const;
  uint32_t scan_in() const;  // shift: the phase shifter bits; otherwise the last shift's
  uint32_t ce() const;
  bool sampled() const;  // this shift's scan-out enters the MISR (shift phases 1 to N)
  // End of the current cycle; scan_out is the core's scan-out sampled at its edge
  void step(uint32_t scan_out);

  uint64_t cycle() const { return cycle_; }  // from the first shift cycle
  uint64_t shifts() const { return shifts_; }
  int phase() const;
  int windows_done() const { return windows_; }
  uint32_t misr() const { return misr_; }
  uint32_t prpg() const { return prpg_; }
  uint64_t total_cycles() const { return total_; }
  int patterns() const { return patterns_; }

 private:
  int offset() const;  // cycle within its pattern period
  int length_ = 1;
  int capture_ = 1;
  int patterns_ = 1;
  uint32_t channel_mask_ = 1;
  uint32_t capture_ce_ = 0;
  uint32_t misr_mask_ = 0;
  uint32_t prpg_ = 1;
  uint32_t misr_ = 0;
  uint32_t held_ = 0;
  uint64_t cycle_ = 0;
  uint64_t shifts_ = 0;
  uint64_t total_ = 0;
  int windows_ = 0;
};

// Wrapper around the core of a run. internal_chains of the core's channels are its own;
// the WBR chains of a wrapped core take the two channels above them.
struct LbistWrap {
  bool wrapped = false;
  int instruction = 0;          // decoded: WS_BYPASS, WS_CLAMP, WS_SAFE, WP_EXTEST or WP_INTEST
  int internal_chains = 0;
  uint32_t core_in = 0;         // inputs held through the run (WBR update stage or safe values)
  std::vector<uint8_t> wbr;     // WBR shift stage, cell i, shifted as two chains under WP_ instructions
};

// One cycle of a host's run on its core (and wrapper): the sequence's current cycle, then
// the step to the next
void lbist_core_step(LbistSequence& sequence, CoreModel& core, int channels, LbistWrap* wrap = nullptr);

// Runs one host's whole sequence on a core, which is left as the run leaves it. Returns
// the signature; windows gets the capture windows completed. A wrapped core captures with
// the held inputs, and its WBR is left in wrap->wbr.
uint32_t lbist_run_core(CoreModel& core, const NodeConfig& node, int channels, int patterns,
                        uint32_t seed, uint32_t misr_mask, int* windows = nullptr,
                        LbistWrap* wrap = nullptr);

// One host's record of an LBIST packet
struct LbistRecord {
  int host = 0;
  uint32_t seed = 1;
  uint32_t misr_mask = 0xFFFFFFFFu;
  uint32_t expected = 0;
};

// LBIST payload: global record with the map of the records' hosts, then the records in
// ascending host order. word0_high goes into the ignored bits 31:16 of word 0.
std::vector<uint32_t> lbist_payload(int patterns, std::vector<LbistRecord> records,
                                    uint32_t word0_high = 0);

// An LBIST payload as the root reads it, with the rules of its own payload
struct LbistPayload {
  int patterns = 0;
  uint64_t map = 0;
  std::vector<LbistRecord> records;  // in host order, for as many as the payload holds
  bool length_ok = false;            // 3 + 3 H words
  bool seeds_ok = false;             // no zero seed
};
LbistPayload parse_lbist_payload(const std::vector<uint32_t>& payload);

// LBIST_RESULT
struct LbistEntry {
  int host = 0;
  bool pass = false;
  bool aborted = false;
  uint32_t patterns = 0;
  uint32_t signature = 0;
  std::string describe() const;
};
struct LbistResult {
  bool resend = false;
  std::vector<LbistEntry> entries;
  std::string problem;  // format faults: bits that must be zero, length, host order
};
LbistResult decode_lbist_result(const std::vector<uint32_t>& payload);
std::vector<uint32_t> encode_lbist_result(const LbistResult& result);

}  // namespace cpn

#endif
