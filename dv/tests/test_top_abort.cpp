// Port abort tests at the egress port

#include <climits>
#include <memory>

#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;

namespace {

// What the receiver does once the abort has taken effect
enum class Receiver { Live, Stall, Stopped };

const char* receiver_name(Receiver mode) {
  switch (mode) {
    case Receiver::Live:
      return "live";
    case Receiver::Stall:
      return "stalled for a random time";
    default:
      return "stopped through the abort";
  }
}

// Word of a response that the receiver holds on offer with ready low
enum class Hold { First, Second, Middle, SecondLast, Last, Random };

const char* hold_name(Hold hold) {
  switch (hold) {
    case Hold::First:
      return "header word 0";
    case Hold::Second:
      return "header word 1";
    case Hold::Middle:
      return "a middle word";
    case Hold::SecondLast:
      return "the second-last word";
    case Hold::Last:
      return "the last word";
    default:
      return "a random word";
  }
}

// Receiver that takes one word at a time, lets whole responses pass, and then holds one
// word of the next response with ready low until it is released
struct HoldState {
  int pass = 1;
  Hold hold = Hold::Middle;
  int random_position = 0;
  uint64_t done_base = 0;
  bool holding = false;
  int held_position = -1;
  int held_total = 0;
  uint64_t release_cycle = ULLONG_MAX;
};

int hold_position(const HoldState& state, int total) {
  switch (state.hold) {
    case Hold::First:
      return 0;
    case Hold::Second:
      return 1;
    case Hold::Middle:
      return total / 2;
    case Hold::SecondLast:
      return total - 2;
    case Hold::Last:
      return total - 1;
    default:
      return state.random_position % total;
  }
}

uint64_t responses_done(Harness& h) {
  return h.egress().whole_count() + h.egress().cuts().size();
}

std::shared_ptr<HoldState> start_hold(Harness& h, int pass, Hold hold) {
  auto state = std::make_shared<HoldState>();
  state->pass = pass;
  state->hold = hold;
  state->random_position = static_cast<int>(h.random(1 << 16));
  state->done_base = responses_done(h);
  h.drive_egress_ready([&h, state]() {
    if (h.cycle() >= state->release_cycle) return true;
    if (state->holding) return false;

    // Look at each word before taking it: a word not taken at this edge stays on offer
    if (!h.out_valid() || h.out_taken()) return false;
    const int index = h.egress().words_seen();
    const int total = index == 0 ? response_port_words(h.out_data()) : h.egress().total_words();
    const uint64_t done = responses_done(h) - state->done_base;
    if (done >= static_cast<uint64_t>(state->pass) && index == hold_position(*state, total)) {
      state->holding = true;
      state->held_position = index;
      state->held_total = total;
      return false;
    }
    return true;
  });
  return state;
}

// Response coding for the round: RS off (t zero, ground only) or RS at t
void set_coding(Harness& h, int t) {
  h.reg_write(REG_CTRL, ctrl_value(t > 0 || h.flight(), t > 0 ? t : 16));
}

int random_coding(Harness& h) {
  if (!h.flight() && h.chance(0.5)) return 0;
  return 1 + static_cast<int>(h.random(16));
}

// Waits for the next rising edge of TCK, so that a register access through the TAP takes
// the same number of clk cycles every time
void align_tck(Harness& h) {
  if (h.flight()) return;
  const uint64_t start = h.tap().tck_cycles();
  h.wait_until([&h, start] { return h.tap().tck_cycles() != start; }, 100, "a TCK edge");
}

// Cycles from an aligned register write to the cycle in which it takes effect on the
// egress side. irq_uncorrectable rises in the first cycle after the register file carries
// out an IRQ_ENABLE write, and the egress side of a PORT_CTRL write moves one cycle later
// (Egress under abort). The flight figure follows from the APB timing alone.
int write_effect_delay(Harness& h) {
  if (h.flight()) return 4;
  // Select REG_ACCESS first, so that the timed write shifts no instruction
  h.reg_read(REG_ID);
  TxPacket bad = control(0, true);
  bad.flip_body_bits = {static_cast<int>(h.random(64))};
  h.sender().queue(bad);
  h.sender().flush(100000);
  h.wait_until([&h] { return h.link().outstanding() == 0; }, 50000, "the ERROR CRC and the ACK");
  h.check(!h.irq_uncorrectable(), "irq_uncorrectable high with IRQ_ENABLE clear");

  auto rise = std::make_shared<uint64_t>(0);
  auto watching = std::make_shared<bool>(true);
  h.on_cycle([&h, rise, watching] {
    if (*watching && *rise == 0 && h.irq_uncorrectable()) *rise = h.cycle();
  });
  align_tck(h);
  const uint64_t start = h.cycle();
  h.reg_write(REG_IRQ_ENABLE, 2);
  *watching = false;
  h.reg_write(REG_IRQ_ENABLE, 0);
  h.reg_write(REG_IRQ_STATUS, 2);
  if (!h.check(*rise != 0, "irq_uncorrectable did not rise after IRQ_ENABLE was written")) return 0;
  const int delay = static_cast<int>(*rise + 1 - start);
  h.info("a register write through the TAP takes effect %d cycles after it is issued", delay);
  return delay;
}

// CONTROL through the mailbox while the port is aborted: its ACK must come back
void mailbox_round_trip(Harness& h, uint32_t& mailbox_seq) {
  Packet packet;
  packet.header.type = PKT_CONTROL;
  packet.header.seq = mailbox_seq;
  packet.header.ack_req = true;
  packet.header.length = 1;
  packet.payload = {0};
  h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "mailbox OFFER answered with an error");
  auto response = mailbox_receive(h);
  if (!response) return;
  AckInfo ack = decode_ack(*response);
  h.check(response->crc_good && response->header.type == PKT_ACK && ack.seq == mailbox_seq &&
              ack.source == SRC_MAILBOX,
          "mailbox response %s, expected the ACK of mailbox seq %u", response->describe().c_str(),
          mailbox_seq);
  ++mailbox_seq;
}

// After the clear: fresh responses arrive whole and carry the numbers after the gap
void check_fresh_responses(Harness& h, uint32_t expected_next_seq) {
  h.drive_egress_ready(nullptr);
  const int fresh = 2;
  for (int i = 0; i < fresh; ++i) h.sender().queue(control(0, true));
  h.sender().flush(100000);
  h.wait_until([&h] { return h.link().outstanding() == 0 && !h.egress().open(); }, 50000,
               "the ACKs sent after the clear");
  const uint32_t last = h.last_response_seq();
  h.check(last == ((expected_next_seq + fresh - 1) & 0xFFFF),
          "the last ACK after the clear carries response number %u, expected %u", last,
          (expected_next_seq + fresh - 1) & 0xFFFF);
}

struct HoldRound {
  Hold hold = Hold::Middle;
  Receiver mode = Receiver::Live;
  bool live_at_effect = false;  // ready high when the abort takes effect
  bool mailbox = false;
  int t = 0;
  int acks = 3;
  int pass = 1;  // whole responses before the held one
};

struct Tally {
  int cuts = 0;
  int whole = 0;
  int nothing = 0;
  int taken_past_hold = 0;  // cuts after words the receiver took once released
};

// ACKs on their way. The receiver takes the first whole, holds one word of the second and
// the abort takes effect. The rest are discarded behind the held word.
void hold_round(Harness& h, const HoldRound& round, uint32_t& mailbox_seq, int effect_delay,
                Tally& tally) {
  set_coding(h, round.t);
  h.wait_until([&h] { return !h.egress().open() && !h.out_valid(); }, 20000, "an idle port");
  const uint32_t base_seq = h.last_response_seq();
  auto state = start_hold(h, round.pass, round.hold);
  const int acks = round.acks;
  for (int i = 0; i < acks; ++i) h.sender().queue(control(0, true));
  h.sender().flush(100000);
  if (!h.wait_until([state] { return state->holding; }, 50000, "the receiver to hold its word")) {
    h.drive_egress_ready(nullptr);
    return;
  }
  const int position = state->held_position;
  const int total = state->held_total;
  const size_t cuts_before = h.egress().cuts().size();
  const uint64_t whole_before = h.egress().whole_count();
  h.info("holding word %d of %d (%s), RS t %d, receiver %s%s", position, total,
         hold_name(round.hold), round.t, receiver_name(round.mode),
         round.live_at_effect ? ", ready high at the abort" : "");

  // Set ABORT. With the receiver live at the abort, ready rises some cycles before the
  // abort takes effect, so more words are taken first. Where the cycle of the abort is
  // known from the TAP timing only, the lead is longer, so the cut shows that cycle.
  align_tck(h);
  const uint64_t issued = h.cycle();
  const uint64_t effect = issued + effect_delay;
  if (round.live_at_effect)
    state->release_cycle = effect - 1 - (h.flight() ? h.random(8) : 10 + h.random(100));
  h.reg_write(REG_PORT_CTRL, 1);
  const uint64_t set_effect = h.flight() ? h.port_ctrl_effect_cycle() : effect;
  if (!round.live_at_effect && !h.flight()) h.predict_held_word();

  // Receiver during the abort
  if (round.mode == Receiver::Live) {
    state->release_cycle = std::min<uint64_t>(state->release_cycle, h.cycle());
  } else if (round.mode == Receiver::Stall) {
    state->release_cycle = h.cycle() + 1 + h.random(1500);
  }
  if (round.mailbox)
    mailbox_round_trip(h, mailbox_seq);
  else
    h.cycles(200 + h.random(1000));
  if (round.mode == Receiver::Stall)
    h.wait_until([&h, state] { return h.cycle() > state->release_cycle; }, 5000, "the stall");

  // Clear, then let a stopped receiver go on
  h.reg_write(REG_PORT_CTRL, 0);
  state->release_cycle = std::min<uint64_t>(state->release_cycle, h.cycle());
  h.wait_until([&h] { return !h.egress().open() && !h.out_valid(); }, 20000,
               "the held word and the closing words");
  h.cycles(50);

  // Outcome of the cut
  const size_t new_cuts = h.egress().cuts().size() - cuts_before;
  if (!round.live_at_effect) {
    if (position + 1 < total) {
      h.check(new_cuts == 1, "%zu responses cut after holding word %d of %d, expected one",
              new_cuts, position, total);
      if (new_cuts == 1)
        h.check(h.egress().cuts().back().sent == position + 1,
                "the response was cut after %d words, the held word was word %d",
                h.egress().cuts().back().sent, position);
    } else {
      h.check(new_cuts == 0 && h.egress().whole_count() == whole_before + 1,
              "holding the last word: %zu cuts, %lu whole responses, expected the response whole",
              new_cuts, static_cast<unsigned long>(h.egress().whole_count() - whole_before));
    }
  }
  if (new_cuts > 0 && h.egress().cuts().back().sent > position + 1) {
    // The last word before the closing words was taken in the cycle of the abort, unless
    // the port had no word on offer then
    ++tally.taken_past_hold;
    const CutResponse& cut = h.egress().cuts().back();
    const uint64_t expected = set_effect;
    h.info("last word before the cut taken at cycle %lu, the abort takes effect at %lu",
           static_cast<unsigned long>(cut.last_sent_cycle), static_cast<unsigned long>(expected));
    h.check(cut.last_sent_cycle <= expected + 1 && cut.last_sent_cycle + 2 >= expected,
            "the live receiver took its last word before the cut at cycle %lu, the abort takes "
            "effect at cycle %lu",
            static_cast<unsigned long>(cut.last_sent_cycle), static_cast<unsigned long>(expected));
  }
  if (new_cuts > 0)
    ++tally.cuts;
  else if (h.egress().whole_count() > whole_before)
    ++tally.whole;
  else
    ++tally.nothing;

  check_fresh_responses(h, base_seq + acks + 1);
}

// Patterns of one frame with a capture gap each, so the network stays busy for thousands
// of cycles while the port is idle
void busy_network(ScanSession& scan, int patterns) {
  scan.add_patterns(patterns, 0.0, 0.0);
  scan.send_stream(MAX_PAYLOAD_WORDS);
}

}  // namespace

// ABORT set while no response is open and none is on offer. The ACKs formed during the
// abort are discarded whole and use their numbers, and nothing reaches the port.
CPN_TEST(abort_before_response) {
  ScanSession scan(h);
  setup_network(scan, 1, true);
  scan.finish(100000);
  uint32_t mailbox_seq = 0;
  const Receiver modes[] = {Receiver::Live, Receiver::Stall, Receiver::Stopped};
  for (int round = 0; round < 6; ++round) {
    const Receiver mode = modes[round % 3];
    const int t = random_coding(h);
    const int acks = 1 + static_cast<int>(h.random(3));
    h.info("round %d: receiver %s, RS t %d, %d ACKs formed during the abort", round,
           receiver_name(mode), t, acks);
    set_coding(h, t);
    h.wait_until([&h] { return !h.egress().open() && !h.out_valid(); }, 20000, "an idle port");
    const uint32_t last_seq = h.last_response_seq();

    busy_network(scan, 300);
    for (int i = 0; i < acks; ++i) h.sender().queue(control(0, true));
    h.sender().flush(100000);

    // Receiver around the abort
    auto release = std::make_shared<uint64_t>(ULLONG_MAX);
    if (mode == Receiver::Live) *release = 0;
    if (mode == Receiver::Stall) *release = h.cycle() + 100 + h.random(3000);
    h.drive_egress_ready([&h, release] { return h.cycle() >= *release; });

    h.check(!h.scan().idle(), "the network drained before the abort, so the ACKs left first");
    h.check(!h.egress().open() && !h.out_valid(), "a response was open before the abort");
    const size_t cuts_before = h.egress().cuts().size();
    h.reg_write(REG_PORT_CTRL, 1);
    const uint64_t words_at_abort = h.egress_words();
    mailbox_round_trip(h, mailbox_seq);
    h.wait_until([&h] { return h.scan().idle(); }, 200000, "the network to drain");
    h.cycles(1000);
    h.check(h.egress_words() == words_at_abort,
            "%lu response words reached the port while ABORT was set and no response was open",
            static_cast<unsigned long>(h.egress_words() - words_at_abort));

    h.reg_write(REG_PORT_CTRL, 0);
    *release = 0;
    h.check(h.egress().cuts().size() == cuts_before, "a response was cut with none open");
    check_fresh_responses(h, last_seq + acks + 1);
  }
}

// ABORT set while the receiver holds a word in the middle of a response: the word stays
// on offer until taken, then the closing words follow
CPN_TEST(abort_mid_response) {
  h.set_apb_gap_probability(0.0);
  uint32_t mailbox_seq = 0;
  Tally tally;
  const int delay = write_effect_delay(h);
  const Hold holds[] = {Hold::Second, Hold::Middle, Hold::SecondLast, Hold::First};
  const Receiver modes[] = {Receiver::Live, Receiver::Stall, Receiver::Stopped};
  int round = 0;
  for (Hold hold : holds) {
    for (Receiver mode : modes) {
      HoldRound spec;
      spec.hold = hold;
      spec.mode = mode;
      spec.mailbox = round == 4;
      spec.t = random_coding(h);
      h.info("round %d", round++);
      hold_round(h, spec, mailbox_seq, delay, tally);
    }
  }

  // Receiver live when the abort takes effect, a few words into a response
  Tally live;
  for (int i = 0; i < 6; ++i) {
    HoldRound spec;
    spec.hold = Hold::Second;
    spec.live_at_effect = true;
    spec.t = 16;
    spec.acks = h.flight() ? 3 : 12;
    h.info("round %d", round++);
    hold_round(h, spec, mailbox_seq, delay, live);
  }
  h.info("receiver live at the abort: %d cut (%d after words taken live), %d whole, %d with "
         "nothing open",
         live.cuts, live.taken_past_hold, live.whole, live.nothing);
  h.check(live.taken_past_hold > 0,
          "no abort took effect while the receiver was taking the words of a response");
}

// ABORT set while the receiver holds the last word of a response: that response arrives
// whole and no closing word follows
CPN_TEST(abort_last_word) {
  h.set_apb_gap_probability(0.0);
  uint32_t mailbox_seq = 0;
  Tally tally;
  const int delay = write_effect_delay(h);
  const Receiver modes[] = {Receiver::Live, Receiver::Stall, Receiver::Stopped};
  int round = 0;
  for (int repeat = 0; repeat < 2; ++repeat) {
    for (Receiver mode : modes) {
      HoldRound spec;
      spec.hold = Hold::Last;
      spec.mode = mode;
      spec.mailbox = round == 2;
      spec.t = random_coding(h);
      h.info("round %d", round++);
      hold_round(h, spec, mailbox_seq, delay, tally);
    }
  }

  // Receiver live when the abort takes effect, on or next to the last word
  Tally live;
  for (int i = 0; i < 6; ++i) {
    HoldRound spec;
    spec.hold = i % 2 ? Hold::Last : Hold::SecondLast;
    spec.live_at_effect = true;
    spec.t = random_coding(h);
    h.info("round %d", round++);
    hold_round(h, spec, mailbox_seq, delay, live);
  }
  h.info("receiver live at the abort: %d cut, %d whole, %d with nothing open", live.cuts,
         live.whole, live.nothing);
  h.check(live.whole > 0, "no abort with the receiver live left a response whole");
}

// ABORT set while the receiver holds TREADY low on a random word of a response, then
// takes it at once, after a random stall, or only after the clear
CPN_TEST(abort_ready_low) {
  h.set_apb_gap_probability(0.0);
  uint32_t mailbox_seq = 0;
  Tally tally;
  const int delay = write_effect_delay(h);
  const Receiver modes[] = {Receiver::Live, Receiver::Stall, Receiver::Stopped};
  for (int round = 0; round < 9; ++round) {
    HoldRound spec;
    spec.hold = Hold::Random;
    spec.mode = modes[round % 3];
    spec.mailbox = round % 3 == 2;
    spec.t = random_coding(h);
    h.info("round %d", round);
    hold_round(h, spec, mailbox_seq, delay, tally);
  }
  h.info("%d cut, %d whole", tally.cuts, tally.whole);
}
