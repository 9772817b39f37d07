// Egress receiver model

#ifndef CPN_EGRESS_H
#define CPN_EGRESS_H

#include <cstdint>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "cpn_packet.h"

namespace cpn {

// The closing word of a response cut by PORT_CTRL.ABORT
constexpr uint32_t CLOSING_WORD = 0xFFFFFFFFu;

// Port words of a response whose header word 0 is given, header included
int response_port_words(uint32_t header_word0);

// A response cut by PORT_CTRL.ABORT, as the receiver saw it
struct CutResponse {
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  uint64_t last_sent_cycle = 0;  // cycle at which its last word before the closing words was taken
  int sent = 0;          // words of the response before the closing words
  int total = 0;         // port words its header gives
  int closing = 0;       // closing words seen
  bool header_seen = false;
  uint32_t seq = 0;
  bool corrected = false;  // ground RS: the decoder restored the words that were cut
  std::string describe() const;
};

// Frames the egress words as a receiver of the port does: by TLAST on the flight top, by
// the header's length on the ground top. Every response must arrive whole and clean,
// except the one response that a port abort cuts, which must be closed exactly as the
// specification's Egress under abort gives and must be rejected by the receiver.
class EgressReceiver {
 public:
  using Reporter = std::function<void(const std::string& message)>;
  using Deliver = std::function<void(const RxPacket& packet, uint64_t start_cycle)>;
  using CutHook = std::function<void(const CutResponse& cut)>;

  EgressReceiver(bool flight, Reporter reporter, Deliver deliver, CutHook on_cut);

  void reset();  // rst_n: a response partly seen is dropped
  // offered is the cycle in which the word was first offered
  void take(uint32_t word, bool last, uint64_t cycle, uint64_t offered);

  // Abort points, as the register writes go. in_effect is the first cycle by which the
  // abort has certainly taken effect on the egress side.
  void abort_set_issued(uint64_t cycle);
  void abort_in_effect(uint64_t cycle);
  void abort_clear_issued(uint64_t cycle);
  void abort_cleared(uint64_t cycle);
  // Flight: the cycle in which the abort takes effect is known. Called after the word
  // taken in it, with what the port offered in it.
  void predict(bool offered, bool taken, uint32_t offered_word, uint64_t cycle);

  bool open() const { return !words_.empty() || closing_left_ > 0; }
  int words_seen() const { return static_cast<int>(words_.size()); }
  int total_words() const;  // of the open response, 0 before its first word
  uint64_t whole_count() const { return whole_; }
  const std::vector<CutResponse>& cuts() const { return cuts_; }
  uint64_t errors() const { return errors_; }
  uint64_t started_in_abort() const { return started_in_abort_count_; }

 private:
  enum class Expect { None, Cut, Whole };
  void report(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool cut_allowed() const;
  void finish_whole(uint64_t cycle);
  void finish_cut(int sent, int closing, bool corrected, uint64_t cycle);
  void ground_complete(uint64_t cycle);
  void resync_after_error(bool last);
  void check_prediction(bool cut, int sent);

  bool flight_;
  Reporter reporter_;
  Deliver deliver_;
  CutHook on_cut_;

  std::vector<uint32_t> words_;
  std::vector<uint64_t> word_cycles_;
  uint64_t start_cycle_ = 0;  // first offer of header word 0
  bool start_in_abort_ = false;
  int closing_left_ = 0;    // ground: closing words still due after a cut after word 0
  CutResponse pending_cut_;
  bool skip_to_last_ = false;  // flight: discard after an error up to TLAST

  // Abort state
  bool allowance_ = false;  // one cut per abort
  bool set_issued_ = false;
  bool in_effect_ = false;
  uint64_t in_effect_cycle_ = 0;
  bool clear_issued_ = false;
  uint64_t clear_issued_cycle_ = 0;
  Expect expect_ = Expect::None;
  bool predicted_ = false;
  int predicted_sent_ = 0;

  uint64_t whole_ = 0;
  uint64_t errors_ = 0;
  uint64_t started_in_abort_count_ = 0;
  std::vector<CutResponse> cuts_;
};

}  // namespace cpn

#endif
