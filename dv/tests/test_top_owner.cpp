// Network owner tests at the top

#include <vector>

#include "../model/mem/cpn_mem_bench.h"
#include "cpn_harness.h"
#include "lbist_util.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::lbist_test;

namespace {

// Whether a response of the type given for the port packet seq has arrived
bool response_seen(Harness& h, int type, uint32_t seq) {
  for (const RxPacket& packet : h.responses()) {
    if (packet.header.type != type) continue;
    if (type == PKT_ACK && decode_ack(packet).seq == seq && decode_ack(packet).source == 0) return true;
    if (type == PKT_ERROR && decode_error(packet).seq == seq) return true;
  }
  return false;
}

// Waits until the port has taken every queued word, and returns that cycle
uint64_t wait_port_taken(Harness& h) {
  h.wait_until([&h] { return h.sender().all_sent() && h.ingress_idle(); }, 200000,
               "the port to take the last word");
  return h.cycle();
}

// Waits for the first shift at the pins after the count given, so that the STREAM behind
// it is being passed into the network and can no longer fall after an owner write
bool wait_dispatch(Harness& h, uint64_t shifts_before, const char* what) {
  return h.check(h.wait_until([&h, shifts_before] { return h.scan().shifts_seen() > shifts_before; }, 200000,
                              "the first shift of the STREAM"),
                 "%s: the STREAM never reached a host", what);
}

// A STREAM sent with ack_req and followed until it is passed into the network
struct DispatchedStream {
  uint32_t seq = 0;
  uint64_t last_word = 0;
  bool dispatched = false;
};

// Sends the session's stream with ack_req, waits for the port to take its last word and
// the given cycles more, then for its first shift at the pins
DispatchedStream send_until_dispatch(ScanSession& scan, const char* what, uint64_t delay = 0) {
  Harness& h = scan.h;
  TxPacket form;
  form.ack_req = true;
  DispatchedStream sent;
  sent.seq = h.sender().next_seq() & 0xFFFF;
  const uint64_t shifts = h.scan().shifts_seen();
  scan.send_stream(MAX_PAYLOAD_WORDS, form);
  sent.last_word = wait_port_taken(h);
  if (delay > 0) h.cycles(delay);
  sent.dispatched = wait_dispatch(h, shifts, what);
  return sent;
}

// Writes NET_OWNER to the mailbox and back in two register accesses, and checks that both
// were answered before the ACK of the STREAM seq, so that they fell inside its dispatch
void away_and_back(Harness& h, uint32_t seq, const char* what) {
  const uint64_t issued = h.cycle();
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, false));
  h.info("%s: owner written away at %llu and back by %llu", what, static_cast<unsigned long long>(issued),
         static_cast<unsigned long long>(h.cycle()));
  h.check(!response_seen(h, PKT_ACK, seq),
          "%s: the ACK of STREAM seq %u came before the second owner write was answered, so the "
          "writes did not fall inside its dispatch",
          what, seq);
}

// A STREAM of one host that the root passes on slowly: P frames of one word, a pattern of
// L = P shifts and a capture window of 16 cycles, so that each pattern holds the network
// for about P + 20 cycles. Returns the configuration's frames.
int configure_slow(ScanSession& scan, int frames, bool compare) {
  Harness& h = scan.h;
  const int channels = std::min(h.cfg().channels, 8);
  for (int c = 0; c < h.cfg().channels; ++c) scan.set_chain(0, c, frames);
  NodeConfig record = ScanSession::node(channels, 0, frames, 16, compare, 0xFFFFFFFFu);
  scan.configure(frames, 32, {{0, record}}, true, true);
  scan.finish(100000);
  return frames;
}

// Whole patterns and the first frames of one more, in the stream
void add_partial(ScanSession& scan, int whole, int frames_of_next, double mismatch) {
  scan.add_patterns(whole, mismatch, 0.0);
  std::vector<uint32_t> saved = scan.stream;
  scan.stream.clear();
  scan.add_patterns(1, mismatch, 0.0);
  const size_t words = static_cast<size_t>(frames_of_next) * scan.gen.config().pattern_words() /
                       static_cast<size_t>(scan.gen.config().frames);
  saved.insert(saved.end(), scan.stream.begin(), scan.stream.begin() + words);
  scan.stream = saved;
}

// A change of NET_OWNER in the middle of a port pattern aborts the pattern, and
// the mailbox's first STREAM starts a new one under the same configuration
CPN_TEST(scan_owner_abort) {
  ScanSession scan(h);
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, 10);
  scan.configure_all(10, 10, true);
  scan.finish(100000);

  h.info("half a pattern from the port");
  scan.add_patterns(1, 0.0, 0.0);
  std::vector<uint32_t> words = scan.stream;
  scan.stream.assign(words.begin(), words.begin() + words.size() / 2);
  scan.send_stream();
  h.sender().flush(100000);
  h.cycles(200);

  h.info("network handed to the mailbox while the pattern is partly sent");
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));

  h.info("a whole pattern through the mailbox");
  scan.add_patterns(1, 0.02, 0.5);
  Packet packet;
  packet.header.type = PKT_STREAM;
  packet.header.seq = 0;
  packet.header.ack_req = true;
  packet.payload = scan.stream;
  packet.header.length = static_cast<uint32_t>(packet.payload.size());
  scan.stream.clear();
  h.scan().accept_stream(packet.payload);
  h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "mailbox OFFER answered with an error");
  auto ack = mailbox_receive(h);
  if (ack) {
    h.check(ack->header.type == PKT_ACK && decode_ack(*ack).seq == 0 && decode_ack(*ack).source == 1,
            "mailbox response %s, expected ACK of mailbox seq 0", ack->describe().c_str());
  }
  h.check(scan.finish(400000), "the mailbox pattern did not complete");
}

// The same hand-over written while the port's STREAM is still passed into the network:
// the STREAM is applied whole, its last pattern is abandoned, and the mailbox's first
// STREAM starts a new pattern
CPN_TEST(scan_owner_abort_in_packet) {
  h.set_drain_cycles(50000);
  ScanSession scan(h);
  const int frames = 3;
  configure_slow(scan, frames, true);

  h.info("patterns and the first frames of one more from the port");
  add_partial(scan, 300, 1 + static_cast<int>(h.random(frames - 1)), 0.05);
  const DispatchedStream sent = send_until_dispatch(scan, "hand-over");
  if (!sent.dispatched) return;
  const uint32_t seq = sent.seq;
  h.cycles(100 + h.random(1500));

  h.info("network handed to the mailbox while the STREAM is passed into the network");
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));
  h.check(!response_seen(h, PKT_ACK, seq), "the ACK of STREAM seq %u came before the owner write was answered",
          seq);
  h.check(h.wait_ack(seq, 200000).has_value(), "no ACK for the port STREAM seq %u", seq);

  h.info("a whole pattern through the mailbox");
  scan.sync_cores();
  scan.add_patterns(1, 0.05, 0.0);
  Packet packet;
  packet.header.type = PKT_STREAM;
  packet.header.seq = 0;
  packet.header.ack_req = true;
  packet.payload = scan.stream;
  packet.header.length = static_cast<uint32_t>(packet.payload.size());
  scan.stream.clear();
  h.scan().accept_stream(packet.payload);
  h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "mailbox OFFER answered with an error");
  auto ack = mailbox_receive(h);
  if (ack) {
    h.check(ack->header.type == PKT_ACK && decode_ack(*ack).seq == 0 && decode_ack(*ack).source == 1,
            "mailbox response %s, expected ACK of mailbox seq 0", ack->describe().c_str());
  }
  h.check(scan.finish(50000), "the mailbox pattern did not complete");
  h.reg_write(REG_CTRL, ctrl_value(false, 16));
}

// Flight: CONFIG with P = 600, F = 32 and host 0 alone (w = 8, L = 600, C = 1, compare
// clear), a STREAM of 650 to 1,000 words with ack_req, and NET_OWNER written to the
// mailbox and back over APB 60 to 500 cycles after the port took its last word. The first
// change falls after the STREAM and abandons pattern 1, and the port's next pattern, in a
// new STREAM, lands from frame 0.
CPN_TEST(owner_flight_away_back) {
  h.set_drain_cycles(50000);
  ScanSession scan(h);
  const int frames = 600;
  for (int c = 0; c < h.cfg().channels; ++c) scan.set_chain(0, c, frames);
  NodeConfig record = ScanSession::node(std::min(h.cfg().channels, 8), 0, frames, 1, false, 0xFFFFFFFFu);

  for (int round = 0; round < 3; ++round) {
    const int words = 650 + static_cast<int>(h.random(351));
    const uint64_t delay = 60 + h.random(441);
    h.info("round %d: CONFIG, then a STREAM of %d words, owner away and back %llu cycles after its last word",
           round, words, static_cast<unsigned long long>(delay));
    const uint32_t config_seq = scan.configure(frames, 32, {{0, record}}, true, true);
    h.check(h.wait_ack(config_seq, 100000).has_value(), "no ACK for the CONFIG seq %u", config_seq);

    scan.add_patterns(2, 0.0, 0.0);
    scan.stream.resize(static_cast<size_t>(words));
    const DispatchedStream sent = send_until_dispatch(scan, "flight", delay);
    if (!sent.dispatched) return;
    const uint32_t seq = sent.seq;
    const uint64_t last_word = sent.last_word;
    if (h.cycle() > last_word + delay)
      h.info("  the STREAM reached host 0 only %llu cycles after its last word",
             static_cast<unsigned long long>(h.cycle() - last_word));
    away_and_back(h, seq, "flight");
    h.check(h.wait_ack(seq, 100000).has_value(), "no ACK for the STREAM seq %u", seq);

    h.info("round %d: the next pattern from frame 0 in a new STREAM", round);
    scan.add_patterns(1, 0.0, 0.0);
    TxPacket form;
    form.ack_req = true;
    scan.send_stream(MAX_PAYLOAD_WORDS, form);
    if (!h.check(scan.finish(20000), "round %d: the restarted pattern did not complete", round)) return;
  }
}

// Ground: two TAP writes of CTRL.NET_OWNER, to the mailbox and back, while one long
// STREAM is passed into the network. Its last pattern is abandoned, and the next STREAM
// starts from frame 0 with every bit on its own shift.
CPN_TEST(owner_tap_away_back) {
  h.set_drain_cycles(50000);
  ScanSession scan(h);
  for (int round = 0; round < 2; ++round) {
    const int frames = 2 + static_cast<int>(h.random(3));
    configure_slow(scan, frames, true);
    const int part = 1 + static_cast<int>(h.random(frames - 1));
    const int whole = 1000 / frames - 1;
    h.info("round %d: %d patterns of %d frames and %d frames of one more in one STREAM", round, whole, frames, part);
    add_partial(scan, whole, part, 0.05);
    const DispatchedStream sent = send_until_dispatch(scan, "TAP");
    if (!sent.dispatched) return;
    const uint32_t seq = sent.seq;
    h.cycles(100 + h.random(2000));
    away_and_back(h, seq, "TAP");
    h.check(h.wait_ack(seq, 200000).has_value(), "no ACK for the STREAM seq %u", seq);

    h.info("round %d: patterns from frame 0 in a new STREAM", round);
    scan.sync_cores();
    scan.add_patterns(3, 0.05, 0.0);
    scan.send_stream(MAX_PAYLOAD_WORDS);
    if (!h.check(scan.finish(50000), "round %d: the patterns after the owner writes did not complete", round))
      return;
  }
}

// A logic BIST run in progress while the dispatcher holds an MBIST packet that waits for
// its engine: NET_OWNER written away and back in that time ends the run at every host,
// which report aborted
CPN_TEST(owner_lbist_away_back) {
  mem::MemBench bench(h);
  h.set_watchdog(4000000);
  if (!h.check(bench.boot(), "boot load ends")) return;
  ScanSession scan(h);
  const int length = 32;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, 4);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  // Run MBIST on the largest macro of engine 0 below 2,048 words
  int macro = 0;
  for (int m = 1; m < bench.macros() && m < 32; ++m)
    if (bench.geom(m).depth <= 2048 && (bench.geom(m).depth > bench.geom(macro).depth || bench.geom(macro).depth > 2048))
      macro = m;
  mem::MbistCommand load;
  load.load = true;
  load.macro_mask = 1u << macro;
  load.program = mem::MarchProgram::march_c_minus(0, false);
  mem::MbistCommand again;
  again.macro_mask = 1u << macro;
  const uint64_t operations = static_cast<uint64_t>(bench.geom(macro).depth) * load.program.operations();

  const int patterns = static_cast<int>(std::max<uint64_t>(2000, 8 * operations / (length + capture + 4)));
  LbistRequest request = lbist_request(h, patterns, hosts);
  h.info("run of N = %d at %zu hosts, MBIST of macro %d with %llu operations", patterns, hosts.size(), macro,
         static_cast<unsigned long long>(operations));
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");

  h.info("an MBIST run, and a second MBIST of the same engine that waits for it");
  const uint32_t first = bench.send_mbist(load, true);
  h.check(h.wait_ack(first, 50000).has_value(), "no ACK for the first MBIST");
  const uint32_t second = bench.send_mbist(again, true);
  h.sender().flush(50000);
  h.cycles(100 + h.random(400));
  h.check(!response_seen(h, PKT_ACK, second), "the second MBIST started before the owner writes");

  h.info("owner away and back while the second MBIST waits");
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, false));
  h.check(!response_seen(h, PKT_ACK, second),
          "the second MBIST started before the owner writes were answered, so they did not fall inside it");
  h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING, "the run ended before the owner writes");

  auto result = h.wait_lbist_result(2 * lbist_run_cycles(patterns, length, capture) + 100000);
  check_aborted(h, result, request, "run with the owner away and back");
  h.check(h.wait_ack(second, 200000).has_value(), "no ACK for the second MBIST");
  for (int run = 0; run < 2; ++run)
    h.check(bench.wait_result(200000).has_value(), "no MBIST_RESULT for MBIST run %d", run);

  h.info("a complete run after the aborted one");
  scan.sync_cores();
  LbistRequest after = lbist_request(h, 3, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, after);
  h.send_lbist(after);
  check_complete(h, h.wait_lbist_result(200000), after, signatures, "run after the aborted one");
}

// A pattern abandoned by an owner change and back inside the STREAM that carries its first
// frames, an LBIST right behind the second write, then streaming from frame 0
CPN_TEST(owner_lbist_after_abort_in_packet) {
  h.set_drain_cycles(50000);
  ScanSession scan(h);
  const int frames = 3;
  configure_slow(scan, frames, true);

  h.info("patterns and half of one more, and the network to the mailbox and back inside the STREAM");
  add_partial(scan, 300, 1 + static_cast<int>(h.random(frames - 1)), 0.0);
  const DispatchedStream sent = send_until_dispatch(scan, "LBIST behind");
  if (!sent.dispatched) return;
  const uint32_t seq = sent.seq;
  h.cycles(100 + h.random(1500));
  away_and_back(h, seq, "LBIST behind");

  h.info("an LBIST at once, then patterns");
  scan.sync_cores();
  LbistRequest request = lbist_request(h, 5, {0});
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(50000), request, signatures, "run after the abandoned pattern");
  scan.sync_cores();
  scan.add_patterns(3, 0.03, 0.0);
  scan.send_stream(0);
  h.check(scan.finish(50000), "the patterns after the run did not complete");
}

}  // namespace
