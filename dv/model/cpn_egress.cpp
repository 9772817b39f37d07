// Egress receiver model

#include "cpn_egress.h"

#include <cstdarg>
#include <cstdio>

namespace cpn {

int response_port_words(uint32_t header_word0) {
  const int length = static_cast<int>(header_word0 & 0x7FF);
  const bool rs = (header_word0 >> 19) & 1;
  const int t = static_cast<int>((header_word0 >> 15) & 0xF) + 1;
  return 2 + (rs ? rs_framed_words(length + 1, t) : length + 1);
}

std::string CutResponse::describe() const {
  char text[200];
  snprintf(text, sizeof text, "cut after %d of %d words, %d closing words%s%s", sent, total, closing,
           header_seen ? "" : ", header word 1 not sent", corrected ? ", restored by RS" : "");
  if (header_seen) {
    char seq_text[40];
    snprintf(seq_text, sizeof seq_text, ", seq %u", seq);
    return std::string(text) + seq_text;
  }
  return text;
}

EgressReceiver::EgressReceiver(bool flight, Reporter reporter, Deliver deliver, CutHook on_cut)
    : flight_(flight),
      reporter_(std::move(reporter)),
      deliver_(std::move(deliver)),
      on_cut_(std::move(on_cut)) {}

void EgressReceiver::report(const char* format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  ++errors_;
  reporter_(std::string("egress: ") + text);
}

void EgressReceiver::reset() {
  words_.clear();
  closing_left_ = 0;
  skip_to_last_ = false;
  allowance_ = false;
  set_issued_ = false;
  in_effect_ = false;
  clear_issued_ = false;
  expect_ = Expect::None;
  predicted_ = false;
}

int EgressReceiver::total_words() const {
  return words_.empty() ? 0 : response_port_words(words_[0]);
}

// Abort points

void EgressReceiver::abort_set_issued(uint64_t) {
  allowance_ = true;
  set_issued_ = true;
  in_effect_ = false;
  clear_issued_ = false;
  predicted_ = false;
}

void EgressReceiver::abort_in_effect(uint64_t cycle) {
  if (!set_issued_) return;
  in_effect_ = true;
  in_effect_cycle_ = cycle;
}

void EgressReceiver::abort_clear_issued(uint64_t cycle) {
  clear_issued_ = true;
  clear_issued_cycle_ = cycle;
}

void EgressReceiver::abort_cleared(uint64_t) {
  in_effect_ = false;
  set_issued_ = false;
}

void EgressReceiver::predict(bool offered, bool taken, uint32_t offered_word, uint64_t cycle) {
  int sent = static_cast<int>(words_.size());
  int total = total_words();
  const bool held = offered && !taken;
  if (closing_left_ > 0) return;
  if (held) {
    if (words_.empty()) total = response_port_words(offered_word);
    ++sent;
  }
  predicted_ = true;
  predicted_sent_ = sent;
  if (sent == 0) {
    // Nothing open: this abort cuts nothing
    expect_ = Expect::None;
    predicted_ = false;
    allowance_ = false;
  } else if (sent == total) {
    expect_ = Expect::Whole;
  } else {
    expect_ = Expect::Cut;
  }
  (void)cycle;
}

bool EgressReceiver::cut_allowed() const {
  if (!allowance_) return false;
  return !(clear_issued_ && start_cycle_ > clear_issued_cycle_);
}

void EgressReceiver::check_prediction(bool cut, int sent) {
  if (!predicted_) return;
  predicted_ = false;
  if (expect_ == Expect::Whole && cut)
    report("the held word was the response's last word, but the response was cut after %d words",
           sent);
  if (expect_ == Expect::Cut && !cut)
    report("the abort took effect after %d words of the response, but it arrived whole",
           predicted_sent_);
  if (expect_ == Expect::Cut && cut && sent != predicted_sent_)
    report("the abort took effect after %d words of the response, but it was cut after %d",
           predicted_sent_, sent);
}

// Word path

void EgressReceiver::take(uint32_t word, bool last, uint64_t cycle, uint64_t offered) {
  if (skip_to_last_) {
    if (last) skip_to_last_ = false;
    return;
  }

  // Ground: closing words of a response cut after its header word 0
  if (closing_left_ > 0) {
    if (word != CLOSING_WORD)
      report("closing word %d of a response cut after header word 0 is %08x", pending_cut_.closing,
             word);
    ++pending_cut_.closing;
    if (--closing_left_ == 0) {
      pending_cut_.end_cycle = cycle;
      cuts_.push_back(pending_cut_);
      on_cut_(pending_cut_);
    }
    return;
  }

  // A response opens with the first offer of its header word 0, so a header word 0 held
  // through the abort opened its response before the abort took effect
  if (words_.empty()) {
    start_cycle_ = offered;
    start_in_abort_ = in_effect_ && offered > in_effect_cycle_ &&
                      !(clear_issued_ && offered > clear_issued_cycle_);
  }
  words_.push_back(word);
  word_cycles_.resize(words_.size());
  word_cycles_.back() = cycle;
  const int count = static_cast<int>(words_.size());

  if (count == 1) {
    if (flight_ && last) {
      report("m_axis_tlast on a lone word %08x", word);
      words_.clear();
    }
    return;
  }

  if (count == 2) {
    const uint32_t header[2] = {words_[0], words_[1]};
    if (!header_ok(header)) {
      // A cut after header word 0 fails the header check on the closing word
      const bool plausible = (words_[0] >> 24) == SYNC_BYTE;
      if (word == CLOSING_WORD && plausible && cut_allowed()) {
        const int total = response_port_words(words_[0]);
        if (flight_ && !last) {
          report("a response cut after header word 0 has no TLAST on its closing word");
          resync_after_error(last);
          return;
        }
        if (flight_ || total == 2) {
          finish_cut(1, 1, false, cycle);
          return;
        }
        check_prediction(true, 1);
        allowance_ = false;
        pending_cut_ = CutResponse();
        pending_cut_.start_cycle = start_cycle_;
        pending_cut_.sent = 1;
        pending_cut_.total = total;
        pending_cut_.closing = 1;
        pending_cut_.last_sent_cycle = word_cycles_[0];
        closing_left_ = total - 2;
        words_.clear();
        return;
      }
      report("egress words %08x %08x fail the header check", words_[0], words_[1]);
      resync_after_error(last);
      return;
    }
    if (start_in_abort_) {
      ++started_in_abort_count_;
      report("response seq %u started while PORT_CTRL.ABORT was set, after its write ended",
             decode_header(header).seq);
    }
  }

  const int total = total_words();
  if (!flight_) {
    if (count == total) ground_complete(cycle);
    return;
  }

  // Flight: TLAST ends every packet
  if (last) {
    if (count == total) {
      finish_whole(cycle);
    } else if (count < total && word == CLOSING_WORD && cut_allowed()) {
      finish_cut(count - 1, 1, false, cycle);
    } else if (count == total + 1 && word == CLOSING_WORD && words_[total - 1] == CLOSING_WORD &&
               cut_allowed()) {
      finish_cut(total - 1, 2, false, cycle);
    } else {
      report("m_axis_tlast on word %d (%08x) of a response of %d words%s", count, word, total,
             cut_allowed() ? "" : ", outside a port abort");
      words_.clear();
    }
    return;
  }
  const bool closing_late = word == CLOSING_WORD && cut_allowed();
  if (count == total && !closing_late) {
    report("no m_axis_tlast on the last word of a response of %d words", total);
    resync_after_error(false);
  } else if (count > total) {
    report("no m_axis_tlast on the second closing word of a response cut before its last word");
    resync_after_error(false);
  }
}

void EgressReceiver::resync_after_error(bool last) {
  if (flight_) {
    words_.clear();
    skip_to_last_ = !last;
    return;
  }
  // Ground: hunt on from the second word
  if (words_.size() >= 2) {
    uint32_t keep = words_[1];
    words_.assign(1, keep);
    word_cycles_.assign(1, word_cycles_[1]);
  } else {
    words_.clear();
  }
}

void EgressReceiver::finish_whole(uint64_t cycle) {
  PacketParser parser;
  RxPacket packet;
  bool ended = false;
  for (uint32_t word : words_) ended = parser.push(word, cycle);
  if (!ended) {
    report("internal: a whole response of %zu words did not parse", words_.size());
    words_.clear();
    return;
  }
  packet = parser.last();
  const uint64_t start = start_cycle_;
  words_.clear();
  ++whole_;
  check_prediction(false, 0);
  if (clear_issued_ && start > clear_issued_cycle_) allowance_ = false;
  deliver_(packet, start);
}

void EgressReceiver::finish_cut(int sent, int closing, bool corrected, uint64_t cycle) {
  CutResponse cut;
  cut.start_cycle = start_cycle_;
  cut.end_cycle = cycle;
  cut.sent = sent;
  cut.total = total_words();
  cut.closing = closing;
  cut.header_seen = sent >= 2;
  cut.corrected = corrected;
  if (sent >= 1 && sent <= static_cast<int>(word_cycles_.size()))
    cut.last_sent_cycle = word_cycles_[sent - 1];
  if (cut.header_seen) {
    const uint32_t header[2] = {words_[0], words_[1]};
    cut.seq = decode_header(header).seq;
  }
  if (!corrected) check_prediction(true, sent);
  allowance_ = false;
  words_.clear();
  cuts_.push_back(cut);
  on_cut_(cut);
}

// Ground: every word the header gives has arrived
void EgressReceiver::ground_complete(uint64_t cycle) {
  PacketParser parser;
  bool ended = false;
  for (uint32_t word : words_) ended = parser.push(word, cycle);
  const RxPacket packet = parser.last();
  const int total = static_cast<int>(words_.size());
  if (!ended) {
    report("internal: a response of %d words did not parse", total);
    words_.clear();
    return;
  }
  if (packet.crc_good && packet.rs_good && packet.rs_corrected == 0) {
    finish_whole(cycle);
    return;
  }
  if (!cut_allowed()) {
    report("response %s fails the receiver's checks outside a port abort",
           packet.describe().c_str());
    words_.clear();
    return;
  }

  // Where the closing words start: exact when the test or the flight timing predicted it
  const bool rs = packet.header.rs;
  int sent = 0;
  if (packet.crc_good && packet.rs_good) {
    // The decoder restored every closing symbol. That needs the closing words in the last
    // codeword with at most t symbols differing from the words that were cut.
    Packet plain;
    plain.header = packet.header;
    plain.payload = packet.payload;
    const std::vector<uint32_t> sent_words = encode_packet(plain);
    int first_diff = total;
    int symbols = 0;
    for (int i = 0; i < total; ++i) {
      if (sent_words[i] == words_[i]) continue;
      if (first_diff == total) first_diff = i;
      for (int b = 0; b < 4; ++b)
        symbols += ((sent_words[i] ^ words_[i]) >> (8 * b)) & 0xFF ? 1 : 0;
    }
    const int data = rs_data_words(packet.header.t);
    const int parity = rs_parity_words(packet.header.t);
    const int codewords = (static_cast<int>(packet.header.length) + 1 + data - 1) / data;
    const int last_codeword = 2 + (codewords - 1) * (data + parity);
    bool tail_closing = true;
    for (int i = first_diff; i < total; ++i) tail_closing = tail_closing && words_[i] == CLOSING_WORD;
    if (!tail_closing || first_diff < last_codeword || symbols > packet.header.t)
      report("response %s was restored by RS from words that are not closing words of its last "
             "codeword (first difference at word %d, %d symbols)",
             packet.describe().c_str(), first_diff, symbols);
    sent = first_diff;
    if (predicted_ && expect_ == Expect::Cut) {
      if (predicted_sent_ > first_diff)
        report("the abort took effect after %d words, but word %d already differs", predicted_sent_,
               first_diff);
      sent = predicted_sent_;
    }
    predicted_ = false;
    const uint64_t start = start_cycle_;
    finish_cut(sent, total - sent, true, cycle);
    ++whole_;
    deliver_(packet, start);
    return;
  }

  // Rejected: the closing words run to the end, the last one the complement of the CRC-32
  // with RS off
  const int crc_position = total - 1;
  if (!rs) {
    const uint32_t complement = ~crc32_words(words_.data(), static_cast<size_t>(crc_position));
    if (words_[crc_position] != complement)
      report("cut response ends with %08x, expected the complement of the CRC-32, %08x",
             words_[crc_position], complement);
  } else if (words_[crc_position] != CLOSING_WORD) {
    report("cut RS response ends with %08x, expected a closing word", words_[crc_position]);
  }
  const int closing_end = rs ? total : crc_position;
  if (predicted_ && expect_ == Expect::Cut) {
    sent = predicted_sent_;
    for (int i = sent; i < closing_end; ++i)
      if (words_[i] != CLOSING_WORD) {
        report("word %d of a response cut after %d words is %08x, expected a closing word", i, sent,
               words_[i]);
        break;
      }
  } else {
    sent = closing_end;
    while (sent > 2 && words_[sent - 1] == CLOSING_WORD) --sent;
  }
  finish_cut(sent, total - sent, false, cycle);
}

}  // namespace cpn
