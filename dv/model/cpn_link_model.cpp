// Link layer reference model

#include "cpn_link_model.h"

#include <algorithm>
#include <cstdio>

#include "cpn_rs.h"

namespace cpn {

LinkModel::LinkModel(Applier applier, Reporter reporter)
    : applier_(std::move(applier)), reporter_(std::move(reporter)) {}

void LinkModel::reset() {
  state_ = State::Hunt;
  pending_status_.reset();
  framing_bad_ = false;
  header_keep_bad_ = false;
  window_.clear();
  body_.clear();
  hunting_ = false;
  hunt_discarded_ = 0;
  last_accepted_ = false;
  expected_seq_ = 0;
  drops_.clear();
  ordered_.clear();
  for (auto& count : cause_counts_) count = 0;
}

void LinkModel::on_port_word(uint32_t word) {
  if (state_ == State::Body) {
    body_.push_back(word);
    if (body_.size() == body_words_) packet_done();
    return;
  }

  // Look for a header word by word
  window_.push_back(word);
  if (window_.size() < 2) return;
  header_[0] = window_[0];
  header_[1] = window_[1];
  if (header_ok(header_)) {
    window_.clear();
    header_found();
    return;
  }
  if (!hunting_) ++header_failures_;
  hunting_ = true;
  if (hunt_discarded_ < 0xFFFF) ++hunt_discarded_;
  window_.pop_front();
}

void LinkModel::on_port_word(uint32_t word, bool last, bool keep_ok) {
  if (!flight_) {
    on_port_word(word);
    return;
  }
  switch (state_) {
    case State::Skip:
      if (last) state_ = State::Hunt;
      return;

    case State::Discard:
      if (hunt_discarded_ < 0xFFFF) ++hunt_discarded_;
      if (last) state_ = State::Hunt;
      return;

    case State::Body:
      body_.push_back(word);
      if (!keep_ok) framing_bad_ = true;
      if (body_.size() < body_words_) {
        // TLAST before the last word the header gives: the next word starts a packet
        if (last) {
          expect_drop(header_fields_, CAUSE_FRAMING);
          last_accepted_ = false;
          state_ = State::Hunt;
        }
        return;
      }
      // The last word without TLAST: the words up to TLAST are not counted
      if (!last) framing_bad_ = true;
      packet_done();
      if (!last) state_ = State::Skip;
      return;

    case State::Hunt:
      break;
  }

  // Header words
  if (window_.empty()) header_keep_bad_ = false;
  window_.push_back(word);
  if (!keep_ok) header_keep_bad_ = true;
  if (window_.size() < 2) {
    // A packet of one word fails its header check
    if (last) header_failed(1);
    return;
  }
  header_[0] = window_[0];
  header_[1] = window_[1];
  window_.clear();
  if (!header_ok(header_)) {
    header_failed(2);
    if (!last) state_ = State::Discard;
    return;
  }
  framing_bad_ = header_keep_bad_;
  header_found();
  if (early_cause_ != CAUSE_NONE) {
    state_ = last ? State::Hunt : State::Skip;
    return;
  }
  if (last) {
    expect_drop(header_fields_, CAUSE_FRAMING);
    last_accepted_ = false;
    state_ = State::Hunt;
  }
}

void LinkModel::header_failed(size_t words) {
  window_.clear();
  if (!hunting_) {
    ++header_failures_;
  }
  hunting_ = true;
  hunt_discarded_ = std::min<uint32_t>(0xFFFF, hunt_discarded_ + static_cast<uint32_t>(words));
}

void LinkModel::header_found() {
  header_fields_ = decode_header(header_);
  if (hunting_) {
    ExpectedResponse error;
    error.type = PKT_ERROR;
    error.cause = CAUSE_HEADER;
    error.discarded = hunt_discarded_;

    // The expected number is taken when this header passes. The verdict of the packet
    // before the hunt can still be on its way then (an RS body), so that packet may or
    // may not be counted yet.
    error.expected = expected_seq_;
    error.expected_low = last_accepted_ ? (expected_seq_ - 1) & 0xFFFF : expected_seq_;
    error.what = "ERROR HEADER after a hunt";
    drops_.push_back(error);
    ++dropped_;
    if (cause_counts_[CAUSE_HEADER] < 0xFFFF) ++cause_counts_[CAUSE_HEADER];
    hunting_ = false;
    hunt_discarded_ = 0;
  }
  const uint32_t body = header_fields_.length + 1;
  body_words_ = header_fields_.rs ? rs_framed_words(body, header_fields_.t) : body;
  body_.clear();
  state_ = State::Body;

  // Length and type are known from the header, so their ERROR does not wait for the body
  early_cause_ = CAUSE_NONE;
  if (header_fields_.length > length_limit_ ||
      (header_fields_.type == PKT_REPAIR && header_fields_.length % 3 != 0))
    early_cause_ = CAUSE_LENGTH;
  else if (!is_ingress_type(header_fields_.type))
    early_cause_ = CAUSE_TYPE;
  else if (flight_ && !header_fields_.rs)
    early_cause_ = CAUSE_RS_OFF;
  if (early_cause_ != CAUSE_NONE) expect_drop(header_fields_, early_cause_);
}

void LinkModel::expect_drop(const Header& header, int cause) {
  ExpectedResponse error;
  error.type = PKT_ERROR;
  error.cause = cause;
  error.seq = header.seq;
  error.expected = expected_seq_;
  error.packet_type = header.type;
  char text[120];
  snprintf(text, sizeof text, "ERROR %s for %s seq %u", cause_name(cause), type_name(header.type),
           header.seq);
  error.what = text;
  drops_.push_back(error);
  ++dropped_;
  if (cause_counts_[cause] < 0xFFFF) ++cause_counts_[cause];
}

bool LinkModel::abort_packet() {
  bool dropped = state_ == State::Body;
  if (dropped) {
    if (cause_counts_[CAUSE_ABORTED] < 0xFFFF) ++cause_counts_[CAUSE_ABORTED];
    aborted_pending_ = true;
    aborted_header_ = header_fields_;
  }
  state_ = State::Hunt;
  window_.clear();
  body_.clear();
  hunting_ = false;
  hunt_discarded_ = 0;
  framing_bad_ = false;
  return dropped;
}

void LinkModel::abort_cleared() {
  if (!aborted_pending_) return;
  aborted_pending_ = false;
  ExpectedResponse error;
  error.type = PKT_ERROR;
  error.cause = CAUSE_ABORTED;
  error.seq = aborted_header_.seq;
  error.expected = expected_seq_;
  error.packet_type = aborted_header_.type;
  error.what = "ERROR ABORTED after the clear";
  drops_.push_back(error);
  ++dropped_;
}

void LinkModel::packet_done() {
  state_ = State::Hunt;
  const Header& header = header_fields_;
  if (early_cause_ != CAUSE_NONE) return;
  if (framing_bad_) {
    framing_bad_ = false;
    expect_drop(header, CAUSE_FRAMING);
    last_accepted_ = false;
    return;
  }

  // Decode the body as any bounded-distance decoder would
  std::vector<uint32_t> plain;
  bool rs_failed = false;
  if (header.rs) {
    const int t = header.t;
    const int data = rs_data_words(t);
    const int parity = rs_parity_words(t);
    size_t position = 0;
    int remaining = static_cast<int>(header.length) + 1;
    while (remaining > 0) {
      int words = std::min(remaining, data);
      std::vector<uint32_t> chunk(body_.begin() + position, body_.begin() + position + words);
      std::vector<uint32_t> parity_words(body_.begin() + position + words,
                                         body_.begin() + position + words + parity);
      std::vector<uint8_t> codeword = words_to_symbols(chunk);
      std::vector<uint8_t> parity_symbols = words_to_symbols(parity_words);
      codeword.insert(codeword.end(), parity_symbols.begin(), parity_symbols.begin() + 2 * t);
      if (!rs_decode(codeword, 2 * t).ok) rs_failed = true;
      codeword.resize(4 * words);
      std::vector<uint32_t> decoded = symbols_to_words(codeword);
      plain.insert(plain.end(), decoded.begin(), decoded.end());
      position += words + parity;
      remaining -= words;
    }
  } else {
    plain = body_;
  }
  uint32_t crc = plain.back();
  plain.pop_back();
  bool crc_failed = packet_crc32(header_, plain) != crc;

  // Form the verdict in cause order
  int cause = CAUSE_NONE;
  if (rs_failed)
    cause = CAUSE_RS;
  else if (crc_failed)
    cause = CAUSE_CRC;
  else if (header.seq != expected_seq_)
    cause = CAUSE_SEQ;
  if (cause != CAUSE_NONE) {
    expect_drop(header, cause);
    last_accepted_ = false;
    return;
  }

  // Accept, then ask the unit models for the outcome
  expected_seq_ = (expected_seq_ + 1) & 0xFFFF;
  last_accepted_ = true;
  ++accepted_;
  Packet packet;
  packet.header = header;
  packet.payload = plain;
  Application outcome = applier_(packet);
  char text[120];
  if (outcome.status) {
    ExpectedResponse status;
    status.type = PKT_STATUS;
    status.seq = header.seq;
    status.words = outcome.status_words;
    status.verify = outcome.verify;
    snprintf(text, sizeof text, "STATUS for CONTROL seq %u", header.seq);
    status.what = text;
    ordered_.push_back(status);
  }
  if (outcome.cause == CAUSE_REFUSED) {
    ExpectedResponse error;
    error.type = PKT_ERROR;
    error.cause = CAUSE_REFUSED;
    error.seq = header.seq;
    error.packet_type = header.type;
    error.check_expected = false;
    error.busy = outcome.busy;
    snprintf(text, sizeof text, "ERROR REFUSED%s for %s seq %u",
             outcome.busy == 1 ? " BUSY" : "", type_name(header.type), header.seq);
    error.what = text;
    ordered_.push_back(error);
    if (cause_counts_[CAUSE_REFUSED] < 0xFFFF) ++cause_counts_[CAUSE_REFUSED];
    return;
  }
  accepted_log_.push_back({header.type, header.seq});
  if (outcome.ack) {
    ExpectedResponse ack;
    ack.type = PKT_ACK;
    ack.seq = header.seq;
    ack.packet_type = header.type;
    ack.written = outcome.written;
    ack.skipped = outcome.skipped;
    snprintf(text, sizeof text, "ACK for %s seq %u", type_name(header.type), header.seq);
    ack.what = text;
    ordered_.push_back(ack);
  }
}

void LinkModel::mark_may_be_lost() {
  for (auto& want : drops_) want.may_be_lost = true;
  for (auto& want : ordered_) want.may_be_lost = true;
}

size_t LinkModel::outstanding() const {
  size_t count = 0;
  for (const auto& want : drops_) count += want.may_be_lost ? 0 : 1;
  for (const auto& want : ordered_) count += want.may_be_lost ? 0 : 1;
  // A STATUS waiting for its ACK stands for one expected STATUS
  if (pending_status_) {
    for (const auto& want : ordered_) {
      if (!want.may_be_lost && want.type == PKT_STATUS) {
        --count;
        break;
      }
    }
  }
  return count;
}

// More than one STATUS expected ahead of the first response that must still arrive, the
// first of them one that an abort may have discarded
bool LinkModel::status_ambiguous() const {
  int candidates = 0;
  bool first_lost = false;
  for (const auto& want : ordered_) {
    if (want.type == PKT_STATUS) {
      if (candidates == 0) first_lost = want.may_be_lost;
      ++candidates;
    }
    if (!want.may_be_lost) break;
  }
  return first_lost && candidates > 1;
}

// Match the waiting STATUS: to the STATUS of the CONTROL whose ACK came next, where that is
// still expected, or else to the first STATUS expected
bool LinkModel::resolve_status(std::optional<uint32_t> ack_seq) {
  RxPacket status = *pending_status_;
  pending_status_.reset();
  if (ack_seq) {
    auto it = ordered_.begin();
    while (it != ordered_.end() && !(it->type == PKT_STATUS && it->seq == *ack_seq)) {
      if (!it->may_be_lost) {
        it = ordered_.end();
        break;
      }
      ++it;
    }
    if (it != ordered_.end()) ordered_.erase(ordered_.begin(), it);
  }
  return match_ordered(status);
}

// Identity of a response, without its checked contents
bool LinkModel::same_response(const ExpectedResponse& want, const RxPacket& packet) {
  const int type = packet.header.type;
  if (type != want.type) return false;
  if (type == PKT_ERROR) {
    ErrorInfo error = decode_error(packet);
    if (error.cause != static_cast<uint32_t>(want.cause)) return false;
    return want.cause == CAUSE_HEADER || error.seq == want.seq;
  }
  if (type == PKT_ACK) return decode_ack(packet).seq == want.seq;
  return true;
}

// Drop the responses that PORT_CTRL.ABORT may have discarded ahead of this one
void LinkModel::pass_over_lost(std::deque<ExpectedResponse>& queue, const RxPacket& packet) {
  auto match = std::find_if(queue.begin(), queue.end(), [&packet](const ExpectedResponse& want) {
    return same_response(want, packet);
  });
  if (match == queue.end()) {
    // Not expected at all: leave the queue for the mismatch report
    return;
  }
  for (auto it = queue.begin(); it != match;) {
    if (!it->may_be_lost) return;
    ++it;
  }
  queue.erase(queue.begin(), match);
}

bool LinkModel::on_response(const RxPacket& packet) {
  char text[300];
  const int type = packet.header.type;
  if (type != PKT_ACK && type != PKT_ERROR && type != PKT_STATUS) return true;

  if (type == PKT_ERROR) {
    ErrorInfo error = decode_error(packet);
    std::deque<ExpectedResponse>& queue = error.cause == CAUSE_REFUSED ? ordered_ : drops_;
    if (error.cause == CAUSE_REFUSED && pending_status_) resolve_status(std::nullopt);
    if (error.cause != CAUSE_HEADER) pass_over_lost(queue, packet);
    auto it = queue.begin();
    if (error.cause == CAUSE_HEADER) {
      while (it != queue.end() && it->cause != CAUSE_HEADER) ++it;
    }
    if (it == queue.end() || it->type != PKT_ERROR) {
      snprintf(text, sizeof text, "link: unexpected ERROR %s seq %u expected %u type %s%s%s",
               cause_name(error.cause), error.seq, error.expected, type_name(error.type),
               queue.empty() ? "" : ", model expects ", queue.empty() ? "" : queue.front().what.c_str());
      reporter_(text);
      return false;
    }
    const ExpectedResponse& want = *it;
    bool match = error.cause == static_cast<uint32_t>(want.cause) && error.source == 0 &&
                 packet.payload.size() == 2;
    if (want.cause == CAUSE_HEADER) {
      match = match && error.seq == 0 && error.type == 0;
      uint32_t above_low = (error.expected - want.expected_low) & 0xFFFF;
      uint32_t span = (want.expected - want.expected_low) & 0xFFFF;
      if (above_low > span) {
        snprintf(text, sizeof text,
                 "link: ERROR HEADER carries expected number %u, model %u to %u", error.expected,
                 want.expected_low, want.expected);
        reporter_(text);
        match = false;
      }
      if (error.discarded != want.discarded) {
        snprintf(text, sizeof text,
                 "link: ERROR HEADER reports %u words discarded while hunting, model %u",
                 error.discarded, want.discarded);
        reporter_(text);
      }
    } else {
      match = match && error.seq == want.seq && error.type == want.packet_type;
      if (want.check_expected) match = match && error.expected == want.expected;
      // A refusal takes the expected number after its own packet was accepted
      const uint32_t lowest = (want.seq + 1) & 0xFFFF;
      if (want.cause == CAUSE_REFUSED &&
          ((error.expected - lowest) & 0xFFFF) > ((expected_seq_ - lowest) & 0xFFFF)) {
        snprintf(text, sizeof text,
                 "link: ERROR REFUSED for %s seq %u carries expected number %u, model %u to %u",
                 type_name(error.type), error.seq, error.expected, lowest, expected_seq_);
        reporter_(text);
        match = false;
      }
      if (want.cause == CAUSE_REFUSED && want.busy >= 0 && error.busy != (want.busy == 1)) {
        snprintf(text, sizeof text, "link: ERROR REFUSED for %s seq %u has BUSY %d, model %d",
                 type_name(error.type), error.seq, error.busy, want.busy);
        reporter_(text);
        match = false;
      }
      if (want.cause != CAUSE_REFUSED && error.busy) {
        snprintf(text, sizeof text, "link: ERROR %s for seq %u has BUSY set",
                 cause_name(error.cause), error.seq);
        reporter_(text);
        match = false;
      }
    }
    if (!match) {
      snprintf(text, sizeof text,
               "link: got ERROR %s seq %u expected %u type %s source %u, model expects %s (expected "
               "number %u)",
               cause_name(error.cause), error.seq, error.expected, type_name(error.type),
               error.source, want.what.c_str(), want.expected);
      reporter_(text);
    }
    queue.erase(it);
    return match;
  }

  if (type == PKT_STATUS) {
    bool match = true;
    if (pending_status_) match = resolve_status(std::nullopt);
    if (status_ambiguous()) {
      pending_status_ = packet;
      return match;
    }
    return match_ordered(packet) && match;
  }
  bool match = true;
  if (pending_status_) match = resolve_status(decode_ack(packet).seq);
  return match_ordered(packet) && match;
}

bool LinkModel::match_ordered(const RxPacket& packet) {
  char text[300];
  const int type = packet.header.type;
  // ACK and STATUS in acceptance order; those of one CONTROL may come either way round
  pass_over_lost(ordered_, packet);
  auto it = ordered_.begin();
  if (it != ordered_.end() && it->type != type) {
    auto next = it + 1;
    if (next != ordered_.end() && next->type == type && next->seq == it->seq) it = next;
  }
  if (it == ordered_.end() || it->type != type) {
    snprintf(text, sizeof text, "link: unexpected %s%s%s", type_name(type),
             ordered_.empty() ? "" : ", model expects ",
             ordered_.empty() ? "" : ordered_.front().what.c_str());
    reporter_(text);
    return false;
  }
  const ExpectedResponse& want = *it;
  bool match = true;
  if (type == PKT_ACK) {
    AckInfo ack = decode_ack(packet);
    match = ack.seq == want.seq && ack.type == want.packet_type && ack.source == 0 &&
            ack.written == want.written && ack.skipped == want.skipped &&
            packet.payload.size() == 2;
    if (!match) {
      snprintf(text, sizeof text,
               "link: got ACK seq %u type %s source %u written %u skipped %u (%zu words), model "
               "expects %s written %u skipped %u",
               ack.seq, type_name(ack.type), ack.source, ack.written, ack.skipped,
               packet.payload.size(), want.what.c_str(), want.written, want.skipped);
      reporter_(text);
    }
  } else {
    if (packet.payload.size() != 4) {
      snprintf(text, sizeof text, "link: STATUS of %zu words, expected 4", packet.payload.size());
      reporter_(text);
      match = false;
    } else {
      for (size_t i = 0; i < want.words.size() && i < 4; ++i) {
        if (packet.payload[i] != want.words[i]) {
          snprintf(text, sizeof text, "link: %s word %zu is %08x, model %08x", want.what.c_str(), i,
                   packet.payload[i], want.words[i]);
          reporter_(text);
          match = false;
        }
      }
      if (want.verify) {
        std::string problem = want.verify(packet.payload);
        if (!problem.empty()) {
          reporter_("link: " + want.what + ": " + problem);
          match = false;
        }
      }
    }
  }
  ordered_.erase(it);
  return match;
}

std::string LinkModel::outstanding_text() const {
  std::string text;
  for (const auto& want : drops_) text += want.what + "; ";
  for (const auto& want : ordered_) text += want.what + "; ";
  return text;
}

}  // namespace cpn
