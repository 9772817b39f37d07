// Logic BIST probes of the flight top

#include <algorithm>
#include <climits>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "cpn_harness.h"
#include "flight_util.h"
#include "lbist_util.h"
#include "repair_util.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::flight_test;
using namespace cpn::lbist_test;

namespace {

constexpr uint32_t IRQ_UNCORRECTABLE = 1u << 1;

uint64_t budget(int patterns, int length, int capture) {
  return 30000 + 2 * lbist_run_cycles(patterns, length, capture);
}

// One STATUS read over APB, sampled in the first cycle of its access phase
struct FlagSample {
  uint64_t cycle = 0;
  bool run = false;
};

FlagSample read_flag(Harness& h) {
  ApbTransfer transfer;
  transfer.address = REG_STATUS;
  transfer.strobe = 0;
  const ApbResult result = h.apb_access(transfer);
  FlagSample sample;
  sample.cycle = result.end_cycle - 1;
  sample.run = result.data & STATUS_LBIST_RUN;
  h.check(result.done && !result.error, "APB read of STATUS ended with an error");
  return sample;
}

// Port record of the latest transmission of a packet type and sequence number
const TxRecord* last_record(Harness& h, int type, uint32_t seq) {
  const TxRecord* found = nullptr;
  for (const TxRecord& record : h.records())
    if (record.header.type == type && record.header.seq == seq) found = &record;
  return found;
}

// Hosts with their own chain length and capture window, all other nodes inactive
struct HostShape {
  int host = 0;
  int length = 1;
  int capture = 1;
};

void configure_shapes(ScanSession& scan, const std::vector<HostShape>& shapes, bool compare) {
  Harness& h = scan.h;
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  int frames = 1;
  for (const HostShape& shape : shapes) {
    scan.set_all_chains(shape.host, shape.length);
    NodeConfig record = ScanSession::node(h.cfg().channels, offset, shape.length, shape.capture, compare,
                                          static_cast<uint32_t>(h.random(1ull << 32)) | 1u);
    offset += record.slot_bits();
    frames = std::max(frames, shape.length);
    records.push_back({shape.host, record});
  }
  scan.configure(frames, offset, records, true, false);
}

// Next mailbox response number, followed by the cases that read every mailbox response
// since rst_n. Every response stored in the mailbox uses the next number there.
uint32_t* mailbox_numbers = nullptr;

std::optional<RxPacket> receive(Harness& h) {
  auto packet = mailbox_receive(h);
  if (packet && mailbox_numbers) {
    h.check(packet->header.seq == *mailbox_numbers, "mailbox response %s carries number %u, expected %u",
            packet->describe().c_str(), packet->header.seq, *mailbox_numbers);
    *mailbox_numbers = (packet->header.seq + 1) & 0xFFFF;
  }
  return packet;
}

// An LBIST_RESULT read from the mailbox, checked against the model and the request
void mailbox_result(Harness& h, const LbistRequest& request, const std::vector<uint32_t>& signatures,
                    bool resend, const char* what) {
  auto packet = receive(h);
  if (!h.check(packet.has_value(), "%s: nothing in the mailbox", what)) return;
  if (!h.check(packet->header.type == PKT_LBIST_RESULT, "%s: mailbox response %s, expected an LBIST_RESULT",
               what, packet->describe().c_str()))
    return;
  h.check(packet->header.rs && packet->header.t == 16, "%s: %s, expected RS at t = 16", what,
          packet->describe().c_str());
  h.check_lbist_result(*packet);
  LbistResult result = decode_lbist_result(packet->payload);
  h.check(result.resend == resend, "%s: bit 16 %d, expected %d", what, result.resend, resend);
  result.resend = false;
  check_complete(h, result, request, signatures, what);
}

}  // namespace

// STATUS.LBIST_RUN read over APB every few cycles through a run: clear until the root has
// the packet, set from before the first shift to after the last, one rise and one fall,
// clear by the time the LBIST_RESULT is offered. Then refused LBISTs, each with a STREAM
// and a status request behind it, never raise it.
CPN_TEST(lbist_flight_run_flag) {
  ScanSession scan(h);
  h.set_apb_gap_probability(0.0);
  h.set_flight_rs_t(16);
  const int length = 24;
  const int capture = 5;
  const std::vector<int> hosts = first_hosts(h, std::min(3, h.cfg().num_nodes));
  configure_hosts(scan, hosts, length, capture, true);
  h.sender().flush(100000);

  // One polled run: the flag against the port record of the packet and the pins
  auto polled_run = [&](int patterns, const std::vector<int>& named) {
    scan.sync_cores();
    LbistRequest request = lbist_request(h, patterns, named);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    const uint64_t runs = h.scan().lbist_runs();
    const uint32_t seq = h.send_lbist(request);
    h.info("LBIST seq %u, N = %d at %zu hosts, STATUS polled over APB", seq, patterns, named.size());
    std::vector<FlagSample> samples;
    const uint64_t limit = h.cycle() + budget(patterns, length, capture);
    while (h.cycle() < limit) {
      samples.push_back(read_flag(h));
      const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
      if (h.scan().lbist_runs() > runs && run.result_seen && h.cycle() > run.result_cycle + 60) break;
    }
    const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
    const TxRecord* record = last_record(h, PKT_LBIST, seq);
    if (!h.check(run.result_seen && run.started && record, "no complete run with its LBIST_RESULT")) return;
    const uint64_t last_word = record->last_cycle;
    const uint64_t first_shift = static_cast<uint64_t>(run.base) + static_cast<uint64_t>(named.front());
    const uint64_t end = std::max(run.end_cycle, run.marker_cycle);
    h.info("last LBIST word taken at %llu, first shift %llu, last shift %llu, start marker past the last node "
           "at %llu, LBIST_RESULT offered at %llu",
           static_cast<unsigned long long>(last_word), static_cast<unsigned long long>(first_shift),
           static_cast<unsigned long long>(run.end_cycle), static_cast<unsigned long long>(run.marker_cycle),
           static_cast<unsigned long long>(run.result_cycle));
    int edges = 0;
    uint64_t rise = 0, fall = 0;
    for (size_t i = 0; i < samples.size(); ++i) {
      const FlagSample& s = samples[i];
      if (i > 0 && s.run != samples[i - 1].run) {
        ++edges;
        if (s.run && !rise) rise = s.cycle;
        if (!s.run && rise && !fall) fall = s.cycle;
      }
      if (s.cycle <= last_word)
        h.check(!s.run, "STATUS.LBIST_RUN set in cycle %llu, before the LBIST's last word was taken",
                static_cast<unsigned long long>(s.cycle));
      if (s.cycle >= first_shift && s.cycle + 2 <= end)
        h.check(s.run,
                "STATUS.LBIST_RUN clear in cycle %llu, between the first shift and the later of the last shift "
                "and the start marker passing the last node (%llu)",
                static_cast<unsigned long long>(s.cycle), static_cast<unsigned long long>(end));
      if (s.cycle >= run.result_cycle)
        h.check(!s.run, "STATUS.LBIST_RUN set in cycle %llu, after the LBIST_RESULT was offered at %llu",
                static_cast<unsigned long long>(s.cycle), static_cast<unsigned long long>(run.result_cycle));
    }
    h.info("%zu reads: flag rose by cycle %llu (%lld after the last word, %lld before the first shift), "
           "fell by %llu (%lld after the later of the last shift and the marker)",
           samples.size(), static_cast<unsigned long long>(rise), static_cast<long long>(rise - last_word),
           static_cast<long long>(first_shift - rise), static_cast<unsigned long long>(fall),
           static_cast<long long>(fall - end));
    h.check(edges == 2, "STATUS.LBIST_RUN changed %d times in the reads, expected one rise and one fall", edges);
    h.check(run.latency() >= 0 && run.latency() <= LBIST_RESULT_LATENCY,
            "LBIST_RESULT offered %lld cycles after the later of e and f, bound %d",
            static_cast<long long>(run.latency()), LBIST_RESULT_LATENCY);
    check_complete(h, h.wait_lbist_result(1000), request, signatures, "polled run");
  };
  polled_run(40, hosts);
  polled_run(1, {hosts.front()});

  h.info("refused LBISTs, each with a STREAM and a status request right behind it");
  scan.sync_cores();
  const int inactive = h.cfg().num_nodes > 3 ? 3 : -1;
  struct Case {
    const char* name;
    std::function<TxPacket()> make;
  };
  auto good = [&h, &hosts]() { return h.lbist_packet(lbist_request(h, 5, hosts)); };
  std::vector<Case> cases = {
      {"zero seed in the last record", [&]() { TxPacket p = good(); p.payload[p.payload.size() - 3] = 0; return p; }},
      {"length one long", [&]() { TxPacket p = good(); p.payload.push_back(0x12345678u); return p; }},
      {"N = 0", [&]() { TxPacket p = good(); p.payload[0] &= ~0xFFFFu; return p; }},
  };
  if (inactive >= 0)
    cases.push_back({"inactive last host", [&]() {
                       std::vector<int> named = hosts;
                       named.back() = inactive;
                       return h.lbist_packet(lbist_request(h, 5, named));
                     }});
  for (const Case& c : cases) {
    TxPacket bad = c.make();
    const uint32_t bad_seq = h.sender().queue(bad);
    scan.add_patterns(1, 0.0, 0.0);
    scan.send_stream(0);
    h.sender().queue(control(1));
    bool raised = false;
    const uint64_t stop = h.cycle() + 3000;
    while (h.cycle() < stop) raised |= read_flag(h).run;
    h.check(!raised, "%s: STATUS.LBIST_RUN rose for a refused LBIST", c.name);
    check_refusal(h, port_error(h, bad_seq, 20000), PKT_LBIST, false, c.name);
    auto status = h.wait_response([](const RxPacket& p) { return p.header.type == PKT_STATUS; }, 20000,
                                  "the STATUS behind the refused LBIST");
    if (status)
      h.check(status->payload.size() == 4 && !(status->payload[2] & STATUS_LBIST_RUN),
              "%s: STATUS behind the refused LBIST shows LBIST_RUN", c.name);
  }
  scan.finish(200000);
}

// Results go to RESULT_ROUTE at the end of a run and to the source of a result read, with
// the run started from either source
CPN_TEST(lbist_flight_sources) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  uint32_t numbers = 0;
  mailbox_numbers = &numbers;
  const int length = 10;
  const int capture = 3;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  h.info("port owns the network, results to the mailbox: a port LBIST");
  h.reg_write(REG_CTRL, ctrl_value(true, 16, true, false));
  LbistRequest request = lbist_request(h, 7, hosts);
  request.ack_req = true;
  std::vector<uint32_t> signatures = model_signatures(h, request);
  const uint32_t seq = h.send_lbist(request);
  h.check(h.wait_ack(seq, 50000).has_value(), "no ACK of the port LBIST at the port");
  mailbox_result(h, request, signatures, false, "run of the port LBIST, routed to the mailbox");
  h.check(count_type(h, PKT_LBIST_RESULT) == 0, "an LBIST_RESULT reached the port with RESULT_ROUTE at the mailbox");

  h.info("result read from the port, then from the mailbox");
  h.request_lbist_results();
  auto again = h.wait_lbist_result(50000);
  if (h.check(again.has_value(), "no LBIST_RESULT at the port for its result read")) {
    h.check(again->resend, "port result read without bit 16");
    again->resend = false;
    check_complete(h, again, request, signatures, "port result read");
  }
  h.scan().expect_lbist_resend(true);
  mailbox.send(PKT_CONTROL, {4});
  mailbox_result(h, request, signatures, true, "mailbox result read");

  h.info("mailbox owns the network, results to the port: a mailbox LBIST with ack_req");
  h.reg_write(REG_CTRL, ctrl_value(true, 16, false, true));
  request = lbist_request(h, 9, hosts);
  signatures = model_signatures(h, request);
  const uint32_t mailbox_seq = mailbox.seq();
  mailbox_lbist(h, mailbox, h.lbist_payload(request), true);
  auto ack = receive(h);
  if (h.check(ack.has_value(), "no ACK of the mailbox LBIST")) {
    const AckInfo info = decode_ack(*ack);
    h.check(ack->header.type == PKT_ACK && info.type == PKT_LBIST && info.source == SRC_MAILBOX &&
                info.seq == mailbox_seq,
            "mailbox response %s, expected the ACK of the mailbox LBIST seq %u", ack->describe().c_str(),
            mailbox_seq);
  }
  check_complete(h, h.wait_lbist_result(budget(9, length, capture)), request, signatures,
                 "run of the mailbox LBIST, routed to the port");
  const uint32_t out = h.reg_read(REG_MBX_OUT_STATUS);
  h.check((out & 0x1FF) == 0, "MBX_OUT_STATUS %08x, the mailbox holds more than the ACK", out);

  h.info("result read from the port, which does not own the network");
  h.request_lbist_results(true);
  again = h.wait_lbist_result(50000);
  if (h.check(again.has_value(), "no LBIST_RESULT at the port for its result read")) {
    again->resend = false;
    check_complete(h, again, request, signatures, "port result read, mailbox owner");
  }

  h.info("status and result read in one mailbox CONTROL");
  h.scan().expect_lbist_resend(true);
  mailbox.send(PKT_CONTROL, {5});
  bool status_seen = false;
  bool result_seen = false;
  for (int i = 0; i < 2; ++i) {
    auto packet = receive(h);
    if (!packet) break;
    if (packet->header.type == PKT_STATUS) {
      status_seen = true;
      h.check(packet->payload.size() == 4 && !(packet->payload[2] & STATUS_LBIST_RUN),
              "mailbox STATUS after the run shows LBIST_RUN");
    } else if (packet->header.type == PKT_LBIST_RESULT) {
      result_seen = true;
      h.check_lbist_result(*packet);
      LbistResult result = decode_lbist_result(packet->payload);
      h.check(result.resend, "mailbox result read without bit 16");
      result.resend = false;
      check_complete(h, result, request, signatures, "mailbox status and result read");
    } else {
      h.fail("mailbox response %s to a status and result read", packet->describe().c_str());
    }
  }
  h.check(status_seen && result_seen, "status and result read: STATUS %d, LBIST_RESULT %d", status_seen,
          result_seen);

  h.info("a port LBIST while the mailbox owns the network is refused");
  const uint32_t refused = h.send_lbist(lbist_request(h, 3, hosts));
  check_refusal(h, port_error(h, refused, 50000), PKT_LBIST, false, "port LBIST, mailbox owner");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
  h.cycles(200);
  h.check(count_type(h, PKT_LBIST_RESULT) == 0, "an LBIST_RESULT came for a refused LBIST");
  mailbox_numbers = nullptr;
}

// RESULT_ROUTE written during a run: the LBIST_RESULT goes where CTRL points when the
// merger starts it, not where it pointed at the LBIST
CPN_TEST(lbist_flight_route_mid_run) {
  ScanSession scan(h);
  const int length = 12;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  const int patterns = 300;
  LbistRequest request = lbist_request(h, patterns, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
  h.cycles(500);
  h.info("RESULT_ROUTE set to the mailbox with %llu run cycles left",
         static_cast<unsigned long long>(h.scan().lbist_cycles_left()));
  h.reg_write(REG_CTRL, ctrl_value(true, 16, true, false));
  h.wait_until([&h] { return h.scan().lbist_state() == ScanBench::LbistState::ENDING; },
               budget(patterns, length, capture), "the end of the run at the pins");
  h.cycles(300);
  h.check(count_type(h, PKT_LBIST_RESULT) == 0,
          "the LBIST_RESULT went to the port, where RESULT_ROUTE pointed at the LBIST");
  const uint32_t out = h.reg_read(REG_MBX_OUT_STATUS);
  h.info("MBX_OUT_STATUS %08x after the run", out);
  if (h.check(((out >> 16) & 0xFF) == 1, "MBX_OUT_STATUS %08x, expected the LBIST_RESULT in the mailbox", out)) {
    auto packet = receive(h);
    if (packet && h.check(packet->header.type == PKT_LBIST_RESULT, "mailbox response %s",
                          packet->describe().c_str())) {
      h.check_lbist_result(*packet);
      LbistResult result = decode_lbist_result(packet->payload);
      check_complete(h, result, request, signatures, "LBIST_RESULT in the mailbox");
    }
  }
  h.reg_write(REG_CTRL, ctrl_value(true, 16));

  h.info("the next run with its result at the port again");
  LbistRequest next = lbist_request(h, 4, hosts);
  check_complete(h, run_lbist(h, next, budget(4, length, capture)), next, model_signatures(h, next),
                 "run after the route came back");
}

// An LBIST with a link fault is dropped with its cause, starts no run, and its resend runs
// once: TKEEP low on a record word, TLAST early and late, RS errors beyond t, a CRC fault
// and a failing header. A correctable LBIST runs at once. Counters and interrupts follow.
CPN_TEST(lbist_flight_link_faults) {
  ScanSession scan(h);
  h.set_flight_rs_t(4);
  const int length = 6;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  clear_counters(h);
  h.reg_write(REG_IRQ_STATUS, 7);
  h.reg_write(REG_IRQ_ENABLE, IRQ_UNCORRECTABLE);
  uint32_t before[16];
  for (int cause = 0; cause < 16; ++cause) before[cause] = h.link().cause_count(cause);

  struct Case {
    const char* name;
    int cause;
    std::function<void(TxPacket&)> spoil;
  };
  const std::vector<Case> cases = {
      {"TKEEP low on a record word", CAUSE_FRAMING,
       [&h](TxPacket& p) { p.keep_partial_words = {2 + 3 + static_cast<int>(h.random(3))}; }},
      {"TKEEP low on header word 0", CAUSE_FRAMING, [](TxPacket& p) { p.keep_partial_words = {0}; }},
      {"TKEEP low on the TLAST word", CAUSE_FRAMING,
       [&hosts](TxPacket& p) { p.keep_partial_words = {2 + rs_framed_words(4 + 3 * static_cast<int>(hosts.size()), 4) - 1}; }},
      {"TLAST early", CAUSE_FRAMING,
       [&h, &hosts](TxPacket& p) { p.truncate_words = 3 + static_cast<int>(h.random(3 * hosts.size())); }},
      {"TLAST late", CAUSE_FRAMING, [&h](TxPacket& p) { p.extra_words = 1 + static_cast<int>(h.random(4)); }},
      {"RS errors beyond t", CAUSE_RS, [](TxPacket& p) { p.rs_errors_in_codeword = {4 + 3}; }},
      {"CRC fault", CAUSE_CRC, [&h](TxPacket& p) { p.flip_body_bits = {static_cast<int>(32 * 3 + h.random(32))}; }},
      {"header fault", CAUSE_HEADER, [](TxPacket& p) { p.flip_header_bits = {40}; }},
  };
  bool uncorrectable = false;
  for (const Case& c : cases) {
    LbistRequest request = lbist_request(h, 4, hosts);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    TxPacket packet = h.lbist_packet(request);
    c.spoil(packet);
    const uint32_t drops = h.link().cause_count(c.cause);
    const int rewinds = h.sender().rewinds();
    const uint32_t seq = h.sender().queue(packet);
    h.info("%s: LBIST seq %u", c.name, seq);
    h.sender().flush(200000);
    auto result = h.wait_lbist_result(budget(4, length, capture));
    check_complete(h, result, request, signatures, c.name);
    h.check(h.link().cause_count(c.cause) == drops + 1, "%s: the model counts %u drops with %s, expected %u",
            c.name, h.link().cause_count(c.cause), cause_name(c.cause), drops + 1);
    h.info("%s: %d resends", c.name, h.sender().rewinds() - rewinds);
    h.cycles(300);
    h.check(count_type(h, PKT_LBIST_RESULT) == 0, "%s: a second LBIST_RESULT for one LBIST", c.name);
    uncorrectable |= c.cause == CAUSE_RS || c.cause == CAUSE_CRC;
    const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
    h.check(((irq & IRQ_UNCORRECTABLE) != 0) == uncorrectable && (irq & ~IRQ_UNCORRECTABLE) == 0,
            "%s: IRQ_STATUS %08x, uncorrectable expected %d", c.name, irq, uncorrectable);
    h.check(h.irq_uncorrectable() == uncorrectable, "%s: irq_uncorrectable %d, expected %d", c.name,
            h.irq_uncorrectable(), uncorrectable);
  }

  h.info("an LBIST with t symbol errors in every codeword is corrected and runs at once");
  LbistRequest request = lbist_request(h, 4, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  TxPacket packet = h.lbist_packet(request);
  packet.rs_errors_per_codeword = 4;
  const int rewinds = h.sender().rewinds();
  h.sender().queue(packet);
  check_complete(h, h.wait_lbist_result(budget(4, length, capture)), request, signatures, "correctable LBIST");
  h.check(h.sender().rewinds() == rewinds, "the correctable LBIST was resent");

  h.wait_until([&h] { return h.link().outstanding() == 0; }, 100000, "every expected response");
  for (int cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) {
    const uint32_t count = h.reg_read(REG_ERR_BASE + 4 * cause);
    const uint32_t want = h.link().cause_count(cause) - before[cause];
    h.check(count == want, "ERR_%s reads %u, the model counts %u since the clear", cause_name(cause), count, want);
  }
  h.reg_write(REG_IRQ_ENABLE, 0);
  h.reg_write(REG_IRQ_STATUS, 7);
}

// Every refusal judged during a run carries BUSY, also where the packet breaks another
// rule: port LBISTs with payload faults, and mailbox packets from the source that does not
// own the network. Then the same from the port while a mailbox run holds the network.
CPN_TEST(lbist_flight_busy_refusals) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  h.set_watchdog(4000000);
  const int length = 8;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, std::min(3, h.cfg().num_nodes));
  const int inactive = h.cfg().num_nodes > 3 ? 3 : -1;
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  h.reg_write(REG_ERR_REFUSED, 0);
  h.reg_write(REG_IRQ_STATUS, 7);
  uint32_t refusals = 0;

  const int patterns = 4000;
  LbistRequest request = lbist_request(h, patterns, hosts);
  std::vector<uint32_t> signatures = model_signatures(h, request);
  h.info("port run of N = %d, %llu cycles", patterns,
         static_cast<unsigned long long>(lbist_run_cycles(patterns, length, capture)));
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");

  auto good = [&h, &hosts]() { return h.lbist_packet(lbist_request(h, 5, hosts)); };
  struct Case {
    const char* name;
    std::function<TxPacket()> make;
  };
  std::vector<Case> cases = {
      {"N = 0", [&]() { TxPacket p = good(); p.payload[0] &= ~0xFFFFu; return p; }},
      {"empty map", [&]() { TxPacket p = good(); p.payload = {5, 0, 0}; return p; }},
      {"zero seed", [&]() { TxPacket p = good(); p.payload[3] = 0; return p; }},
      {"length one short", [&]() { TxPacket p = good(); p.payload.pop_back(); return p; }},
      {"host at num_nodes", [&]() {
         std::vector<int> named = hosts;
         named.back() = h.cfg().num_nodes;
         return h.lbist_packet(lbist_request(h, 5, named));
       }},
  };
  if (inactive >= 0)
    cases.push_back({"inactive host", [&]() {
                       std::vector<int> named = hosts;
                       named.back() = inactive;
                       return h.lbist_packet(lbist_request(h, 5, named));
                     }});
  for (const Case& c : cases) {
    const uint32_t seq = h.sender().queue(c.make());
    check_refusal(h, port_error(h, seq, 20000), PKT_LBIST, true, c.name);
    ++refusals;
  }
  TxPacket empty_stream;
  empty_stream.type = PKT_STREAM;
  const uint32_t empty_seq = h.sender().queue(empty_stream);
  check_refusal(h, port_error(h, empty_seq, 20000), PKT_STREAM, true, "STREAM of no words during the run");
  ++refusals;

  h.info("mailbox packets during the port's run");
  struct MailboxCase {
    const char* name;
    int type;
    std::vector<uint32_t> payload;
  };
  const std::vector<MailboxCase> mailbox_cases = {
      {"mailbox STREAM", PKT_STREAM, {1, 2, 3}},
      {"mailbox CONFIG", PKT_CONFIG, config_payload(length, 32, true, {})},
      {"mailbox LBIST", PKT_LBIST, h.lbist_payload(lbist_request(h, 2, hosts))},
      {"mailbox LBIST with N = 0", PKT_LBIST, {0, 1, 0, 5, 0xFFFFFFFFu, 0}},
      {"mailbox clear", PKT_CONTROL, {2}},
      {"mailbox result read", PKT_CONTROL, {4}},
  };
  for (const MailboxCase& c : mailbox_cases) {
    const uint32_t sent = mailbox.seq();
    mailbox.send(c.type, c.payload);
    auto error = mailbox.error();
    if (check_refusal(h, error, c.type, true, c.name))
      h.check(error->source == SRC_MAILBOX && error->seq == sent && error->expected == ((sent + 1) & 0xFFFF),
              "%s: ERROR with source %u seq %u expected %u, sent as seq %u", c.name, error->source, error->seq,
              error->expected, sent);
    ++refusals;
  }
  h.info("mailbox status request with a result read during the run");
  mailbox.send(PKT_CONTROL, {5});
  auto status = receive(h);
  if (h.check(status.has_value() && status->header.type == PKT_STATUS, "no STATUS first in the mailbox"))
    h.check(status->payload.size() == 4 && (status->payload[2] & STATUS_LBIST_RUN),
            "mailbox STATUS during the run without LBIST_RUN");
  check_refusal(h, mailbox.error(), PKT_CONTROL, true, "mailbox status and result read");
  ++refusals;
  h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING,
          "the port run ended before the refusals were all checked");
  check_complete(h, h.wait_lbist_result(budget(patterns, length, capture)), request, signatures, "port run");
  h.check(h.reg_read(REG_ERR_REFUSED) == refusals, "ERR_REFUSED %u, expected %u", h.reg_read(REG_ERR_REFUSED),
          refusals);

  h.info("mailbox owns the network and runs; port packets during its run");
  h.reg_write(REG_CTRL, ctrl_value(true, 16, false, true));
  request = lbist_request(h, patterns, hosts);
  signatures = model_signatures(h, request);
  mailbox_lbist(h, mailbox, h.lbist_payload(request));
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the mailbox run");
  TxPacket stream;
  stream.type = PKT_STREAM;
  stream.payload = {1, 2, 3};
  TxPacket config;
  config.type = PKT_CONFIG;
  config.payload = config_payload(length, 32, true, {});
  const std::vector<std::pair<const char*, TxPacket>> port_cases = {
      {"port STREAM, mailbox owner", stream},
      {"port CONFIG, mailbox owner", config},
      {"port LBIST, mailbox owner", good()},
      {"port clear, mailbox owner", control(2)},
      {"port result read, mailbox owner", control(4)},
  };
  for (const auto& [name, packet] : port_cases) {
    const uint32_t seq = h.sender().queue(packet);
    auto error = port_error(h, seq, 20000);
    if (h.check(error.has_value(), "%s: no ERROR", name))
      h.check(error->cause == CAUSE_REFUSED && error->busy,
              "%s: ERROR cause %s BUSY %d, expected REFUSED with BUSY (judged during a run)", name,
              cause_name(error->cause), error->busy);
    ++refusals;
  }
  check_complete(h, h.wait_lbist_result(budget(patterns, length, capture)), request, signatures, "mailbox run");
  h.check(h.reg_read(REG_ERR_REFUSED) == refusals, "ERR_REFUSED %u, expected %u", h.reg_read(REG_ERR_REFUSED),
          refusals);
  const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check(irq == 0, "IRQ_STATUS %08x after refusals only", irq);
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// Failing patterns and an LBIST right behind them with the response stream held: the
// LBIST_RESULT leaves after every FAIL_LOG, and the ACKs and STATUS queued behind arrive
CPN_TEST(lbist_flight_result_stall) {
  ScanSession scan(h);
  const int length = 8;
  const int capture = 16;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, true);
  h.sender().flush(100000);

  // The mailbox round needs the logs of two patterns to fit the mailbox's 256 words
  const int rounds = h.cfg().num_nodes <= 8 ? 3 : 2;
  for (int round = 0; round < rounds; ++round) {
    const bool mailbox_logs = round == 2;
    h.info("round %d: two failing patterns and an LBIST behind them, response stream held%s", round,
           mailbox_logs ? ", logs and results to the mailbox" : "");
    if (mailbox_logs) h.reg_write(REG_CTRL, ctrl_value(true, 16, true, false));
    scan.sync_cores();
    auto release = std::make_shared<uint64_t>(ULLONG_MAX);
    h.drive_egress_ready([&h, release] { return h.cycle() >= *release; });
    scan.add_patterns(2, 0.3, 0.0);
    scan.send_stream(0);
    const int patterns = 2 + round;
    LbistRequest request = lbist_request(h, patterns, hosts);
    request.ack_req = true;
    h.sender().queue(h.lbist_packet(request));
    h.sender().queue(control(0, true));
    h.sender().queue(control(1, true));
    h.wait_until([&h] { return h.scan().lbist_state() == ScanBench::LbistState::ENDING; },
                 budget(patterns, length, capture), "the end of the run at the pins");
    h.cycles(1000 + h.random(1000));
    h.info("response stream released");
    *release = h.cycle();
    if (mailbox_logs) {
      int logs = 0;
      bool result = false;
      for (int i = 0; i < 8 && !result; ++i) {
        auto packet = receive(h);
        if (!packet) break;
        if (packet->header.type == PKT_FAIL_LOG) {
          ++logs;
          h.scan().on_fail_log(packet->payload, 192);
        } else if (packet->header.type == PKT_LBIST_RESULT) {
          result = true;
          h.check_lbist_result(*packet);
          h.check(logs > 0 && h.scan().idle(), "the LBIST_RESULT reached the mailbox ahead of a FAIL_LOG "
                  "of a pattern sent before the LBIST (%d logs before it): %s", logs,
                  h.scan().pending_text().c_str());
        } else {
          h.fail("mailbox response %s", packet->describe().c_str());
        }
      }
      h.check(result, "no LBIST_RESULT in the mailbox");
    } else {
      auto result = h.wait_lbist_result(50000);
      h.check(result.has_value() && result->entries.size() == hosts.size(), "LBIST_RESULT after the stall");
    }
    h.sender().flush(100000);
    h.wait_until([&h] { return h.link().outstanding() == 0 && h.scan().idle(); }, 100000,
                 "every response after the stall");
    h.drive_egress_ready(nullptr);
    if (mailbox_logs) h.reg_write(REG_CTRL, ctrl_value(true, 16));
  }
}

// PORT_CTRL.ABORT with the LBIST_RESULT's first word held on the stream, and with the
// abort in effect when the result is formed: the run has ended either way (LBIST_RUN
// clear, a new LBIST runs) and a result read from the mailbox fetches the kept results
CPN_TEST(lbist_flight_abort_result) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const int length = 10;
  const int capture = 3;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);

  for (int round = 0; round < 2; ++round) {
    const bool held = round == 0;
    configure_hosts(scan, hosts, length, capture, false);
    h.sender().flush(100000);
    const int patterns = 30;
    LbistRequest request = lbist_request(h, patterns, hosts);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    struct Hold {
      bool holding = false;
      uint64_t release = ULLONG_MAX;
    };
    auto hold = std::make_shared<Hold>();
    if (held) {
      h.info("round 0: the LBIST_RESULT's header word held on offer, then ABORT");
      h.drive_egress_ready([&h, hold]() {
        if (h.cycle() >= hold->release) return true;
        if (hold->holding) return false;
        if (!h.out_valid() || h.out_taken()) return false;
        const uint32_t word = h.out_data();
        if (h.egress().words_seen() == 0 && (word >> 24) == SYNC_BYTE &&
            ((word >> 20) & 0xF) == PKT_LBIST_RESULT) {
          hold->holding = true;
          return false;
        }
        return true;
      });
    } else {
      h.info("round 1: ABORT set during the run, before the LBIST_RESULT is formed");
    }
    h.send_lbist(request);
    h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
    const size_t cuts_before = h.egress().cuts().size();
    if (held) {
      if (!h.wait_until([hold] { return hold->holding; }, budget(patterns, length, capture),
                        "the LBIST_RESULT on offer"))
        return;
      h.reg_write(REG_PORT_CTRL, 1);
      h.scan().lbist_result_may_be_cut(h.cycle());
    } else {
      h.wait_until([&h] { return !h.egress().open() && !h.out_valid(); }, 20000, "an idle response stream");
      h.reg_write(REG_PORT_CTRL, 1);
      h.scan().lbist_result_may_be_cut(h.cycle());
      h.wait_until([&h] { return h.scan().lbist_state() == ScanBench::LbistState::ENDING; },
                   budget(patterns, length, capture), "the end of the run at the pins");
    }
    h.cycles(300);
    const FlagSample flag = read_flag(h);
    h.check(!flag.run, "STATUS.LBIST_RUN set %s", held ? "with the LBIST_RESULT held on the stream"
                                                      : "after the run, its LBIST_RESULT discarded by ABORT");
    h.reg_write(REG_PORT_CTRL, 0);
    hold->release = h.cycle();
    h.wait_until([&h] { return !h.egress().open() && !h.out_valid(); }, 20000, "the held word and closing words");
    h.cycles(100);
    h.check(count_type(h, PKT_LBIST_RESULT) == 0, "the LBIST_RESULT arrived whole across the abort");
    if (held) {
      const size_t cuts = h.egress().cuts().size() - cuts_before;
      h.check(cuts == 1 && h.egress().cuts().back().sent == 1,
              "%zu cut responses, expected the LBIST_RESULT cut after its held header word", cuts);
    }
    h.drive_egress_ready(nullptr);
    if (!flag.run) h.scan().lbist_settle(h.cycle());

    h.info("result read from the mailbox");
    h.scan().expect_lbist_resend(true);
    mailbox.send(PKT_CONTROL, {4});
    mailbox_result(h, request, signatures, true, "mailbox result read after the abort");
  }

  h.info("a run after the aborts");
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  LbistRequest request = lbist_request(h, 5, hosts);
  check_complete(h, run_lbist(h, request, budget(5, length, capture)), request, model_signatures(h, request),
                 "run after the aborts");
}

// One node, B = 8: a mailbox LBIST and owner changes to the port swept across its
// verdict, its records and the start marker. An LBIST judged before the change is refused
// as the port's, one judged after it runs and is aborted, a host that never started
// reports zeros, and the outcomes follow the order of the change. A change after
// STATUS.LBIST_RUN rose never refuses the LBIST.
CPN_TEST(lbist_flight_owner_records) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  h.set_ingress_valid_probability(1.0);
  h.set_apb_gap_probability(0.0);
  const int length = 20;
  const int capture = 3;
  const int period = run_period(length, capture);
  const int patterns = 6;
  const std::vector<int> hosts = {0};
  configure_hosts(scan, hosts, length, capture, true);
  h.sender().flush(100000);
  const uint32_t mailbox_owner = mailbox_owner_ctrl();
  const uint32_t port_owner = ctrl_value(true, 16, true, false);
  h.reg_write(REG_CTRL, mailbox_owner);
  clear_counters(h);
  h.reg_write(REG_IRQ_STATUS, 7);

  // Offers a mailbox LBIST that the model takes, and returns the cycle after the OFFER
  auto offer = [&](const LbistRequest& request) {
    const std::vector<uint32_t> payload = h.lbist_payload(request);
    mailbox_lbist(h, mailbox, payload);
    return h.cycle();
  };

  h.info("a complete mailbox run that fails, for a sticky fail, the flag and the start time");
  LbistRequest first = lbist_request(h, patterns, hosts);
  first.hosts[0].corrupt_expected = true;
  const std::vector<uint32_t> first_signatures = model_signatures(h, first);
  const uint64_t offered = offer(first);
  uint64_t rise_low = offered, rise_high = 0;
  while (h.cycle() < offered + 3000 && !rise_high) {
    const FlagSample sample = read_flag(h);
    if (sample.run)
      rise_high = sample.cycle;
    else
      rise_low = sample.cycle;
  }
  h.check(rise_high != 0, "STATUS.LBIST_RUN never rose for the mailbox LBIST");
  auto packet = receive(h);
  if (h.check(packet.has_value() && packet->header.type == PKT_LBIST_RESULT, "no LBIST_RESULT in the mailbox")) {
    h.check_lbist_result(*packet);
    check_complete(h, decode_lbist_result(packet->payload), first, first_signatures, "first run", {0});
  }
  const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
  const int64_t marker = run.base - 3 - static_cast<int64_t>(offered);
  const int64_t rise = static_cast<int64_t>(rise_high) - static_cast<int64_t>(offered);
  h.info("after the OFFER: LBIST_RUN rose in cycles %lld to %lld, the start marker left the root at %lld",
         static_cast<long long>(rise_low - offered), static_cast<long long>(rise), static_cast<long long>(marker));
  const uint64_t sticky = read_sticky(h);
  h.check(sticky == 1, "sticky fails %llx after the failing run", static_cast<unsigned long long>(sticky));

  h.info("abort in shift phase 2, for the delay of the write");
  int64_t delay = 5;
  {
    scan.sync_cores();
    LbistRequest request = lbist_request(h, patterns, hosts);
    offer(request);
    h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift");
    const int64_t at = run.base + 2 * period + length / 2 - 5;
    if (at > static_cast<int64_t>(h.cycle())) h.cycles(static_cast<uint64_t>(at) - h.cycle());
    const uint64_t write = h.cycle();
    h.reg_write(REG_CTRL, port_owner);
    auto result = receive(h);
    if (h.check(result.has_value() && result->header.type == PKT_LBIST_RESULT, "no LBIST_RESULT of the aborted run")) {
      h.check_lbist_result(*result);
      check_aborted(h, decode_lbist_result(result->payload), request, "abort in a shift phase");
    }
    delay = static_cast<int64_t>(run.last_shift[0]) + 1 - 3 - static_cast<int64_t>(write);
    h.info("abort marker left the root %lld cycles after the write started", static_cast<long long>(delay));
  }

  // Outcome of each offset: 0 refused, 1 aborted before the start, 2 aborted after it
  std::vector<std::pair<int64_t, int>> outcomes;
  for (int64_t offset = -16; offset <= 4; ++offset) {
    h.reg_write(REG_CTRL, mailbox_owner);
    scan.sync_cores();
    LbistRequest request = lbist_request(h, patterns, hosts);
    const uint64_t at_offer = offer(request);
    const int64_t at = static_cast<int64_t>(at_offer) + marker + offset - delay;
    if (at <= static_cast<int64_t>(h.cycle())) {
      h.fail("offset %lld: the write would start in the past", static_cast<long long>(offset));
      break;
    }
    h.cycles(static_cast<uint64_t>(at) - h.cycle());
    h.reg_write(REG_CTRL, port_owner);
    auto response = receive(h);
    if (!response) break;
    int outcome = -1;
    if (response->header.type == PKT_ERROR) {
      const ErrorInfo error = decode_error(*response);
      h.check(error.cause == CAUSE_REFUSED && error.type == PKT_LBIST && !error.busy,
              "offset %lld: ERROR cause %s type %s BUSY %d, expected the LBIST refused for its source",
              static_cast<long long>(offset), cause_name(error.cause), type_name(error.type), error.busy);
      h.scan().lbist_result_lost(h.cycle());
      outcome = 0;
    } else if (response->header.type == PKT_LBIST_RESULT) {
      h.check_lbist_result(*response);
      const LbistResult result = decode_lbist_result(response->payload);
      check_aborted(h, result, request, "owner change near the start marker");
      check_unstarted(h, result, "owner change near the start marker");
      outcome = h.scan().lbist_last_run().started ? 2 : 1;
    } else {
      h.fail("offset %lld: mailbox response %s", static_cast<long long>(offset), response->describe().c_str());
      break;
    }
    static const char* const names[] = {"refused for its source", "aborted before the start marker",
                                        "aborted after the start marker"};
    h.info("offset %lld (abort marker %lld cycles after the OFFER): %s", static_cast<long long>(offset),
           static_cast<long long>(marker + offset), names[outcome]);
    outcomes.push_back({marker + offset, outcome});
    // A change that the dispatcher takes after the flag rose finds the LBIST applied
    if (outcome == 0)
      h.check(marker + offset - delay + 2 <= rise,
              "offset %lld: LBIST refused for a change written %lld cycles after the OFFER, after STATUS.LBIST_RUN "
              "rose (by %lld)",
              static_cast<long long>(offset), static_cast<long long>(marker + offset - delay),
              static_cast<long long>(rise));
    h.check(read_sticky(h) == sticky, "offset %lld: sticky fails changed", static_cast<long long>(offset));
  }
  int counts[3] = {0, 0, 0};
  for (size_t i = 0; i < outcomes.size(); ++i) {
    ++counts[outcomes[i].second];
    if (i > 0)
      h.check(outcomes[i].second >= outcomes[i - 1].second,
              "a later owner change (abort marker at %lld) gave an earlier outcome than the one before it",
              static_cast<long long>(outcomes[i].first));
  }
  h.info("%d refused, %d aborted before the start marker, %d after it", counts[0], counts[1], counts[2]);
  h.check(counts[2] > 0, "no owner change in the sweep came after the start marker");
  for (int cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) {
    const uint32_t count = h.reg_read(REG_ERR_BASE + 4 * cause);
    const uint32_t want = cause == CAUSE_REFUSED ? static_cast<uint32_t>(counts[0]) : 0;
    h.check(count == want, "ERR_%s reads %u after the aborted runs, expected %u", cause_name(cause), count, want);
  }
  const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check(irq == 0, "IRQ_STATUS %08x after aborted runs", irq);

  h.info("a port run and streaming after the sweep");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
  scan.sync_cores();
  LbistRequest last = lbist_request(h, 3, hosts);
  check_complete(h, run_lbist(h, last, budget(3, length, capture)), last, model_signatures(h, last),
                 "run after the sweep");
  scan.sync_cores();
  scan.add_patterns(3, 0.02, 0.1);
  scan.send_stream(0);
  scan.finish(400000);
}

// 64 nodes with hosts 0, 31, 32 and 63 active at different lengths: maps across the two
// map words, a failing host in the upper word, the result latency against the start
// marker passing the last node, and the kept results of the last map
CPN_TEST(lbist_flight_sparse_map) {
  ScanSession scan(h);
  h.set_egress_ready_probability(1.0);
  const int nodes = h.cfg().num_nodes;
  std::vector<HostShape> shapes = {{0, 5, 1}, {31, 9, 16}, {32, 3, 4}, {63, 7, 2}};
  shapes.erase(std::remove_if(shapes.begin(), shapes.end(), [nodes](const HostShape& s) { return s.host >= nodes; }),
               shapes.end());
  configure_shapes(scan, shapes, false);
  h.sender().flush(100000);
  std::vector<int> hosts;
  for (const HostShape& s : shapes) hosts.push_back(s.host);
  const int upper = hosts.size() > 2 ? hosts[2] : hosts.back();

  auto latency = [&h](const char* what) {
    const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
    h.info("%s: LBIST_RESULT %lld cycles after the later of e = %llu and f = %llu", what,
           static_cast<long long>(run.latency()), static_cast<unsigned long long>(run.end_cycle),
           static_cast<unsigned long long>(run.marker_cycle));
    h.check(run.result_at_port && run.latency() >= 0 && run.latency() <= LBIST_RESULT_LATENCY,
            "%s: LBIST_RESULT offered %lld cycles after the later of e and f, bound %d", what,
            static_cast<long long>(run.latency()), LBIST_RESULT_LATENCY);
  };

  h.info("every active host, host %d failing", upper);
  LbistRequest request = lbist_request(h, 6, hosts);
  for (LbistHostRequest& host : request.hosts) host.corrupt_expected = host.host == upper;
  check_complete(h, run_lbist(h, request, budget(6, 9, 16), {upper}), request, model_signatures(h, request),
                 "every active host", {upper});
  latency("every active host");
  const uint64_t sticky = read_sticky(h);
  h.check(sticky == 1ull << upper, "STICKY %016llx, expected host %d only", static_cast<unsigned long long>(sticky),
          upper);
  if (upper >= 32) {
    const uint32_t high = h.reg_read(REG_STICKY_HI);
    const uint32_t low = h.reg_read(REG_STICKY_LO);
    h.check(high == 1u << (upper - 32) && low == 0, "STICKY_HI %08x STICKY_LO %08x, expected host %d only", high,
            low, upper);
  }
  const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check(irq == 0, "IRQ_STATUS %08x after a failing run, which raises no interrupt", irq);

  const std::vector<std::vector<int>> maps = {{0}, {hosts.size() > 1 ? hosts[1] : 0}, {upper}, {hosts.back()}, {0, hosts.back()}};
  for (const std::vector<int>& map : maps) {
    scan.sync_cores();
    LbistRequest one = lbist_request(h, 1 + static_cast<int>(h.random(3)), map);
    std::string name = "map of host";
    for (int k : map) name += " " + std::to_string(k);
    check_complete(h, run_lbist(h, one, budget(4, 9, 16)), one, model_signatures(h, one), name.c_str());
    latency(name.c_str());
  }

  h.info("result read: the last run's hosts only");
  const std::vector<int> last_map = maps.back();
  h.request_lbist_results();
  auto again = h.wait_lbist_result(50000);
  if (h.check(again.has_value(), "no LBIST_RESULT for the result read"))
    h.check(again->resend && again->entries.size() == last_map.size(), "result read: %zu entries, expected %zu",
            again->entries.size(), last_map.size());

  if (nodes > 33) {
    h.info("a map naming inactive host 33 is refused");
    const uint32_t seq = h.send_lbist(lbist_request(h, 2, {0, 33}));
    check_refusal(h, port_error(h, seq, 50000), PKT_LBIST, false, "inactive host 33");
  }
  h.check(read_sticky(h) == sticky, "sticky fails changed by passing runs");

  h.info("owner change in the middle of a run at every active host: each stops one cycle after the one before");
  scan.sync_cores();
  LbistRequest doomed = lbist_request(h, 400, hosts);
  h.send_lbist(doomed);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
  h.cycles(300 + h.random(300));
  h.reg_write(REG_CTRL, ctrl_value(true, 16, false, true));
  auto aborted = h.wait_lbist_result(budget(400, 9, 16));
  check_aborted(h, aborted, doomed, "run aborted at 64 nodes");
  latency("aborted run");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
  h.check(read_sticky(h) == sticky, "sticky fails changed by an aborted run");
}

// rst_n in mid-run with a CTRL write (mailbox owner, results to the mailbox) held in its
// access phase through it, and a port LBIST from the first ingress cycle. The write is
// carried out once after the release, the port LBIST is refused, and a mailbox CONFIG and
// LBIST run with their result in the mailbox.
CPN_TEST(lbist_flight_reset_first_cycle) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  h.set_watchdog(3000000);
  h.set_apb_gap_probability(0.0);
  h.set_ingress_valid_probability(1.0);
  const int length = 12;
  const int capture = 3;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  h.info("a long port run, and rst_n with a CTRL write in its access phase");
  h.send_lbist(lbist_request(h, 300, hosts));
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
  h.cycles(400);
  const uint32_t ctrl = mailbox_owner_ctrl();
  h.apb_start({REG_CTRL, true, ctrl, 0xF, 0});
  h.wait_until([&h] { return h.apb_in_access(); }, 100, "the access phase");
  reset_and_reopen(h, scan, 3);
  mailbox.restart();
  const uint32_t refused_seq = h.send_lbist(lbist_request(h, 4, hosts));
  h.wait_until([&h] { return !h.apb_busy(); }, 2000, "the CTRL write across rst_n to end");
  h.check(h.apb_last().done && !h.apb_last().error, "the CTRL write across rst_n ended %s",
          h.apb_last().done ? "with PSLVERR" : "never");
  // Bring the models along with the write the block carried out after the release
  h.reg_write(REG_CTRL, ctrl);
  check_refusal(h, port_error(h, refused_seq, 50000), PKT_LBIST, false, "port LBIST from the first cycle");
  const uint32_t read = h.reg_read(REG_CTRL);
  h.check((read & (CTRL_RESULT_ROUTE | CTRL_NET_OWNER)) == (CTRL_RESULT_ROUTE | CTRL_NET_OWNER),
          "CTRL %08x after the write across rst_n", read);

  h.info("mailbox CONFIG and LBIST after the reset");
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  for (int k : hosts) {
    NodeConfig record = ScanSession::node(h.cfg().channels, offset, length, capture, false,
                                          static_cast<uint32_t>(h.random(1ull << 32)) | 1u);
    offset += record.slot_bits();
    records.push_back({k, record});
  }
  const uint32_t config_seq = mailbox_config(scan, mailbox, length, offset, records, true);
  auto ack = receive(h);
  if (h.check(ack.has_value(), "no ACK of the mailbox CONFIG"))
    h.check(ack->header.type == PKT_ACK && decode_ack(*ack).seq == config_seq &&
                decode_ack(*ack).type == PKT_CONFIG,
            "mailbox response %s, expected the ACK of the CONFIG", ack->describe().c_str());
  LbistRequest request = lbist_request(h, 6, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  mailbox_lbist(h, mailbox, h.lbist_payload(request));
  mailbox_result(h, request, signatures, false, "mailbox run after rst_n");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
  h.request_lbist_results();
  auto again = h.wait_lbist_result(50000);
  if (h.check(again.has_value(), "no LBIST_RESULT for the port result read")) {
    again->resend = false;
    check_complete(h, again, request, signatures, "port result read after the mailbox run");
  }
}

namespace {

// Queues a CONFIG of the shapes given, with channel counts of their own, and returns the
// node records for the signatures of an LBIST queued right behind it
std::vector<std::pair<int, NodeConfig>> configure_records(ScanSession& scan, int frames, int frame_bits,
                                                          const std::vector<HostShape>& shapes,
                                                          const std::vector<int>& widths) {
  Harness& h = scan.h;
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  for (size_t i = 0; i < shapes.size(); ++i) {
    scan.set_all_chains(shapes[i].host, shapes[i].length);
    NodeConfig record = ScanSession::node(widths[i], offset, shapes[i].length, shapes[i].capture, false,
                                          static_cast<uint32_t>(h.random(1ull << 32)));
    offset += record.slot_bits();
    records.push_back({shapes[i].host, record});
  }
  scan.configure(frames, frame_bits > 0 ? frame_bits : offset, records, true, false);
  return records;
}

// LBIST for the hosts given, its expected signatures taken under the records given
LbistRequest request_under(Harness& h, int patterns, const std::vector<int>& hosts,
                           const std::vector<std::pair<int, NodeConfig>>& records,
                           std::vector<uint32_t>& signatures) {
  LbistRequest request = lbist_request(h, patterns, hosts);
  signatures.clear();
  for (LbistHostRequest& host : request.hosts) {
    // Random channels out of the MISR, one in four hosts
    if (h.chance(0.25)) host.misr_mask = static_cast<uint32_t>(h.random(1ull << 32));
    for (const auto& [k, record] : records) {
      if (k != host.host) continue;
      host.expected = h.scan().lbist_signature(k, record, patterns, host.seed, host.misr_mask);
      signatures.push_back(*host.expected);
    }
  }
  return request;
}

}  // namespace

// LBIST queued right behind a CONFIG: the run takes the new w, L, C and capture mask, a
// host the CONFIG has just activated can be named and one it has just made inactive
// cannot, the ignored bits of word 0 are ignored, and hosts whose configuration is an
// error for streaming (w above the channels, L above P, a slot beyond F) still run
CPN_TEST(lbist_flight_config_behind) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  if (!h.check(nodes >= 4, "the case needs four nodes")) return;
  configure_hosts(scan, {0, 1}, 6, 2, false);
  h.sender().flush(100000);

  h.info("CONFIG with new shapes at hosts 0 to 3, and an LBIST at hosts 0, 2 and 3 right behind it");
  std::vector<uint32_t> signatures;
  auto records = configure_records(scan, 12, 0, {{0, 9, 5}, {1, 4, 1}, {2, 12, 16}, {3, 2, 3}},
                                   {h.cfg().channels, 3, h.cfg().channels, 1});
  LbistRequest request = request_under(h, 7, {0, 2, 3}, records, signatures);
  request.word0_high = 0xABCD0000u;
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(budget(7, 12, 16)), request, signatures, "run behind the CONFIG");

  h.info("CONFIG that makes host 3 inactive, an LBIST naming it right behind, then one at hosts 1 and 2");
  scan.sync_cores();
  records = configure_records(scan, 8, 0, {{0, 3, 2}, {1, 8, 4}, {2, 5, 7}}, {2, h.cfg().channels, 4});
  std::vector<uint32_t> unused;
  const uint32_t refused = h.send_lbist(request_under(h, 3, {1, 3}, records, unused));
  request = request_under(h, 5, {1, 2}, records, signatures);
  h.send_lbist(request);
  check_refusal(h, port_error(h, refused, 50000), PKT_LBIST, false, "LBIST naming a host just made inactive");
  check_complete(h, h.wait_lbist_result(budget(5, 8, 7)), request, signatures, "run at hosts 1 and 2");

  h.info("streaming errors: w = 32 above %d channels at host 0, L above P at host 1, host 2's slot beyond F",
         h.cfg().channels);
  scan.sync_cores();
  std::vector<std::pair<int, NodeConfig>> odd;
  scan.set_all_chains(0, 6);
  odd.push_back({0, ScanSession::node(32, 0, 6, 3, false, 0xFFFFFFFFu)});
  scan.set_all_chains(1, 10);
  odd.push_back({1, ScanSession::node(2, 32, 10, 2, false, 0x3u)});
  scan.set_all_chains(2, 7);
  odd.push_back({2, ScanSession::node(4, 60, 7, 4, false, 0x5u)});
  scan.configure(8, 48, odd, true, false);
  request = request_under(h, 6, {0, 1, 2}, odd, signatures);
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(budget(6, 10, 4)), request, signatures, "run under streaming errors");
}

// The ends of the ranges: L = 65,536 with N = 1, then N = 65,535 with L = 1 and C = 1,
// the patterns field full in the result, and STATUS.LBIST_RUN read during each run
CPN_TEST(lbist_flight_limits) {
  ScanSession scan(h);
  h.set_watchdog(8000000);
  const int target = h.cfg().num_nodes - 1;

  h.info("host %d with chains of 65,536 bits, N = 1", target);
  configure_hosts(scan, {target}, 65536, 16, false);
  h.sender().flush(200000);
  LbistRequest request = lbist_request(h, 1, {target});
  std::vector<uint32_t> signatures = model_signatures(h, request);
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift");
  h.cycles(65536 + 10);
  h.check(h.read_lbist_run(), "STATUS.LBIST_RUN clear in the second shift phase of a 65,536-bit chain");
  check_complete(h, h.wait_lbist_result(budget(1, 65536, 16)), request, signatures, "L = 65,536");
  const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
  h.check(run.last_shift[target] - run.first_shift[target] + 1 == run.expected_cycles[target],
          "L = 65,536: %llu cycles from first to last shift, formula %llu",
          static_cast<unsigned long long>(run.last_shift[target] - run.first_shift[target] + 1),
          static_cast<unsigned long long>(run.expected_cycles[target]));

  h.info("host %d with chains of one bit, N = 65,535", target);
  scan.sync_cores();
  configure_hosts(scan, {target}, 1, 1, false);
  h.sender().flush(200000);
  request = lbist_request(h, 65535, {target});
  request.word0_high = 0xFFFF0000u;
  signatures = model_signatures(h, request);
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift");
  h.cycles(300000);
  h.check(h.read_lbist_run(), "STATUS.LBIST_RUN clear late in a run of 65,535 patterns");
  check_complete(h, h.wait_lbist_result(budget(65535, 1, 1)), request, signatures, "N = 65,535");
  h.check(run.last_shift[target] - run.first_shift[target] + 1 == run.expected_cycles[target],
          "N = 65,535: %llu cycles from first to last shift, formula %llu",
          static_cast<unsigned long long>(run.last_shift[target] - run.first_shift[target] + 1),
          static_cast<unsigned long long>(run.expected_cycles[target]));
  h.check(run.latency() >= 0 && run.latency() <= LBIST_RESULT_LATENCY, "LBIST_RESULT %lld cycles after the run",
          static_cast<long long>(run.latency()));
}

// The ACK of an LBIST comes once its records are in the network, ahead of the refusals
// and the STATUS of the packets behind it and long before the run ends. A RESP_T written
// during a run codes the run's LBIST_RESULT.
CPN_TEST(lbist_flight_ack_order) {
  ScanSession scan(h);
  const int length = 8;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  const int patterns = 300;
  LbistRequest request = lbist_request(h, patterns, hosts);
  request.ack_req = true;
  std::vector<uint32_t> signatures = model_signatures(h, request);
  const uint32_t seq = h.send_lbist(request);
  TxPacket stream;
  stream.type = PKT_STREAM;
  stream.payload = {1, 2, 3};
  const uint32_t stream_seq = h.sender().queue(stream);
  h.sender().queue(control(1));
  const uint32_t read_seq = h.sender().queue(control(4, true));
  h.info("LBIST seq %u with ack_req, then a STREAM, a status request and a result read", seq);
  auto ack = h.wait_ack(seq, lbist_run_cycles(patterns, length, capture));
  if (h.check(ack.has_value(), "no ACK of the LBIST")) {
    const ScanBench::LbistRunInfo& run = h.scan().lbist_last_run();
    h.info("ACK of the LBIST at cycle %llu, first shift at %lld, %llu run cycles left",
           static_cast<unsigned long long>(h.cycle()), static_cast<long long>(run.base),
           static_cast<unsigned long long>(h.scan().lbist_cycles_left()));
    h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING &&
                h.scan().lbist_cycles_left() > lbist_run_cycles(patterns, length, capture) / 2,
            "the ACK of the LBIST came only late in the run");
    h.check(ack->type == PKT_LBIST && ack->source == SRC_PORT, "ACK of type %u source %u", ack->type, ack->source);
  }
  check_refusal(h, port_error(h, stream_seq, 20000), PKT_STREAM, true, "STREAM behind the LBIST");
  check_refusal(h, port_error(h, read_seq, 20000), PKT_CONTROL, true, "result read behind the LBIST");
  auto status = h.wait_response([](const RxPacket& p) { return p.header.type == PKT_STATUS; }, 20000,
                                "the STATUS behind the LBIST");
  if (status) h.check(status->payload[2] & STATUS_LBIST_RUN, "STATUS behind the LBIST without LBIST_RUN");

  h.info("RESP_T written to 5 during the run, and a refused write of 0");
  h.check(h.reg_access(REG_CTRL, true, ctrl_value(true, 0)).error, "CTRL write with RESP_T 0 not refused");
  h.reg_write(REG_CTRL, ctrl_value(true, 5));
  auto packet = h.wait_response([](const RxPacket& p) { return p.header.type == PKT_LBIST_RESULT; },
                                2 * lbist_run_cycles(patterns, length, capture), "the LBIST_RESULT");
  if (h.check(packet.has_value(), "no LBIST_RESULT")) {
    h.check(packet->header.rs && packet->header.t == 5, "LBIST_RESULT %s, expected RS at t = 5",
            packet->describe().c_str());
    check_complete(h, decode_lbist_result(packet->payload), request, signatures, "run with RESP_T written");
  }
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// Upsets of single copies of the voted node configurations during runs: the run reads the
// voted value, so every signature and every pin cycle stays the model's
CPN_TEST(lbist_flight_config_upset) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int length = 14;
  const int capture = 6;
  const std::vector<int> hosts = first_hosts(h, nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  int upsets = 0;
  for (int round = 0; round < 3; ++round) {
    scan.sync_cores();
    const int patterns = 150;
    LbistRequest request = lbist_request(h, patterns, hosts);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    const bool before_start = round == 2;
    h.info("round %d: run of N = %d with upsets %s", round, patterns,
           before_start ? "from its acceptance on, records and start marker included" : "during the run");
    h.send_lbist(request);
    if (before_start)
      h.wait_until([&h] { return h.scan().lbist_in_progress(); }, 50000, "the LBIST to be accepted");
    else
      h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift");
    while (h.scan().lbist_state() == ScanBench::LbistState::RUNNING && h.scan().lbist_cycles_left() > 60) {
      h.watch_voted(VOTED_NODE_CFG, static_cast<int>(h.random(nodes)));
      h.cycles(1 + h.random(before_start ? 3 : 25));
      if (!h.start_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(1 << 16)))) break;
      if (!h.wait_until([&h] { return !h.upset_busy(); }, 100, "the upset check")) break;
      ++upsets;
    }
    h.watch_voted(VOTED_NONE, 0);
    check_complete(h, h.wait_lbist_result(budget(patterns, length, capture)), request, signatures,
                   "run with upsets");
  }
  h.info("%d upsets, %lu checked", upsets, static_cast<unsigned long>(h.upsets_checked()));
  h.check(upsets >= 60 && h.upsets_checked() == static_cast<uint64_t>(upsets), "%d upsets made, %lu checked",
          upsets, static_cast<unsigned long>(h.upsets_checked()));
}

// Repair traffic during a long run goes ahead: scrub passes, a soft repair of a column
// that fails under functional traffic, a REPAIR write and an MBIST run, each checked,
// and the run's result is the model's
CPN_TEST(lbist_flight_repair_traffic) {
  using namespace cpn::repair_test;
  MemBench bench(h);
  h.set_watchdog(4000000);
  if (!h.check(bench.boot(), "boot load ends")) return;
  ScanSession scan(h);
  const int length = 8;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  const int macro = pick_macro(bench, 2, 1024);
  if (!h.check(macro >= 0 && bench.macros() >= 3, "a macro with two spare columns and two others")) return;
  const RepairGeom g = bench.geom(macro);
  const uint32_t interval = 2 * g.depth + 1500;
  h.reg_write(REG_IRQ_STATUS, 7);
  h.reg_write(kSoftThreshold, 2);
  h.reg_write(kScrubInterval, interval);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, 2, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 4 * interval, "the first sweep of the memory scrub");

  const int patterns = 5000;
  LbistRequest request = lbist_request(h, patterns, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  h.info("run of N = %d (%llu cycles), scrub interval %u, soft repair on macro %d", patterns,
         static_cast<unsigned long long>(lbist_run_cycles(patterns, length, capture)), interval, macro);
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
  const uint32_t passes_before = read_scrub_status(h).passes;

  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
  bench.add_stuck_column(macro, io, colsel, h.chance(0.5));
  const bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; }, 3 * interval,
                                  "ADD_COLUMN during the run");
  h.check(added && h.scan().lbist_state() == ScanBench::LbistState::RUNNING,
          "soft repair of IO %u during the run: added %d", io, added);
  if (added) bench.state(macro).apply(g, mem::RbOp::kAddColumn, 0, io);

  const int repaired = (macro + 1) % bench.macros();
  const uint64_t word = h.random(1ull << 62);
  h.info("REPAIR of macro %d during the run", repaired);
  h.check(bench.repair({{repaired, word}}, 20000), "REPAIR during the run");
  h.cycles(8);
  h.check(h.repair_word(repaired) == word, "macro %d repair word %016llx after the REPAIR, expected %016llx",
          repaired, static_cast<unsigned long long>(h.repair_word(repaired)), static_cast<unsigned long long>(word));

  int mbist_macro = (macro + 2) % bench.macros();
  const mem::MarchProgram program = mem::MarchProgram::solid_write_read(0, false);
  const uint32_t mbist_fails = bench.predict(mbist_macro, program, true, false).fail ? 1u << mbist_macro : 0;
  mem::MbistCommand command;
  command.load = true;
  command.macro_mask = 1u << mbist_macro;
  command.program = program;
  h.info("MBIST of macro %d during the run", mbist_macro);
  bench.send_mbist(command, true);
  auto mbist = bench.wait_result(lbist_run_cycles(patterns, length, capture));
  if (h.check(mbist.has_value(), "MBIST_RESULT during the run")) bench.check_parallel_result(*mbist, 0, false, mbist_fails);
  h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING, "the run ended before the MBIST_RESULT came");

  check_complete(h, h.wait_lbist_result(budget(patterns, length, capture)), request, signatures,
                 "run with repair traffic");
  const uint32_t passes_after = read_scrub_status(h).passes;
  const uint64_t run_cycles = lbist_run_cycles(patterns, length, capture);
  h.info("scrub passes %u before the run's first shift, %u after its result", passes_before, passes_after);
  h.check(passes_after >= passes_before + run_cycles / (interval + 4000),
          "only %u scrub passes during a run of %llu cycles at an interval of %u", passes_after - passes_before,
          static_cast<unsigned long long>(run_cycles), interval);
  const bool drained = bench.stop_traffic();
  h.check(drained && bench.data_errors() == 0, "a functional read returned wrong data");
  const uint32_t counts = h.reg_read(kSoftCounts);
  h.check((counts & 0xFF) == 1 && ((counts >> 16) & 0xFF) == 0, "SOFT_COUNTS %08x, expected one spare added",
          counts);
  const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check((irq & 1) == 0 && !h.irq_unrepairable(), "IRQ_STATUS %08x: unrepairable set", irq);
  h.reg_write(kScrubInterval, 0);
  h.reg_write(kSoftThreshold, 0);
}

// Mailbox LBISTs with link faults, each dropped with its cause and ERROR to the mailbox,
// starting no run, and the good packet after each runs once: the last word missing, RS
// errors beyond t, a CRC fault, a sequence number ahead, a length over the mailbox limit
// and a failing header (ERROR HEADER ahead of the next packet)
CPN_TEST(lbist_flight_mailbox_faults) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const int length = 6;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  h.reg_write(REG_CTRL, mailbox_owner_ctrl());
  clear_counters(h);
  h.reg_write(REG_IRQ_STATUS, 7);
  uint32_t counts[16] = {};

  // Port words of a mailbox LBIST with t = 16, the CRC word inverted when asked
  auto build = [&h](const std::vector<uint32_t>& payload, uint32_t seq, uint32_t length_field, bool bad_crc) {
    Header header;
    header.type = PKT_LBIST;
    header.rs = true;
    header.t = 16;
    header.seq = seq;
    header.length = length_field;
    uint32_t words[2];
    encode_header(header, words);
    std::vector<uint32_t> body = payload;
    body.push_back(packet_crc32(words, payload) ^ (bad_crc ? 1u : 0u));
    std::vector<uint32_t> out = {words[0], words[1]};
    const std::vector<uint32_t> framed = rs_frame_body(body, 16);
    out.insert(out.end(), framed.begin(), framed.end());
    (void)h;
    return out;
  };
  struct Case {
    const char* name;
    int cause;
    std::function<std::vector<uint32_t>(const std::vector<uint32_t>&, uint32_t)> make;
  };
  const std::vector<Case> cases = {
      {"last word missing", CAUSE_FRAMING,
       [&](const std::vector<uint32_t>& p, uint32_t seq) {
         auto w = build(p, seq, static_cast<uint32_t>(p.size()), false);
         w.pop_back();
         return w;
       }},
      {"RS errors beyond t", CAUSE_RS,
       [&](const std::vector<uint32_t>& p, uint32_t seq) {
         auto w = build(p, seq, static_cast<uint32_t>(p.size()), false);
         for (int i = 2; i < 7; ++i) w[i] ^= 0xA5C3E1F7u;
         return w;
       }},
      {"CRC fault", CAUSE_CRC,
       [&](const std::vector<uint32_t>& p, uint32_t seq) { return build(p, seq, static_cast<uint32_t>(p.size()), true); }},
      {"sequence number ahead", CAUSE_SEQ,
       [&](const std::vector<uint32_t>& p, uint32_t seq) {
         return build(p, (seq + 1) & 0xFFFF, static_cast<uint32_t>(p.size()), false);
       }},
      {"length over the mailbox limit", CAUSE_LENGTH,
       [&](const std::vector<uint32_t>& p, uint32_t seq) { return build(p, seq, 300, false); }},
      {"failing header", CAUSE_HEADER,
       [&](const std::vector<uint32_t>& p, uint32_t seq) {
         auto w = build(p, seq, static_cast<uint32_t>(p.size()), false);
         w[1] ^= 0x1u;
         return w;
       }},
  };
  for (const Case& c : cases) {
    scan.sync_cores();
    LbistRequest request = lbist_request(h, 3, hosts);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    const std::vector<uint32_t> payload = h.lbist_payload(request);
    const uint32_t seq = mailbox.seq();
    const std::vector<uint32_t> words = c.make(payload, seq);
    h.info("%s: mailbox LBIST seq %u, %zu words", c.name, seq, words.size());
    for (uint32_t word : words) h.reg_write(REG_MBX_IN_DATA, word);
    h.check(!h.reg_access(REG_MBX_IN_CTRL, true, 1).error, "%s: OFFER answered with an error", c.name);
    ++counts[c.cause];
    if (c.cause != CAUSE_HEADER) {
      auto error = mailbox.error();
      if (h.check(error.has_value(), "%s: no ERROR in the mailbox", c.name))
        h.check(error->cause == static_cast<uint32_t>(c.cause) && error->type == PKT_LBIST &&
                    error->source == SRC_MAILBOX && error->seq == (c.cause == CAUSE_SEQ ? seq + 1 : seq) &&
                    error->expected == seq,
                "%s: ERROR cause %s type %s source %u seq %u expected %u, expected %s for seq %u expecting %u",
                c.name, cause_name(error->cause), type_name(error->type), error->source, error->seq,
                error->expected, cause_name(c.cause), seq, seq);
      h.cycles(200);
      const uint32_t out = h.reg_read(REG_MBX_OUT_STATUS);
      h.check(((out >> 16) & 0xFF) == 0, "%s: MBX_OUT_STATUS %08x, a response after the ERROR", c.name, out);
    }
    mailbox_lbist(h, mailbox, payload);
    if (c.cause == CAUSE_HEADER) {
      auto error = mailbox.error();
      if (h.check(error.has_value(), "%s: no ERROR HEADER ahead of the next packet", c.name))
        h.check(error->cause == CAUSE_HEADER && error->source == SRC_MAILBOX && error->discarded == words.size(),
                "%s: ERROR cause %s source %u discarded %u, expected HEADER with %zu words", c.name,
                cause_name(error->cause), error->source, error->discarded, words.size());
    }
    mailbox_result(h, request, signatures, false, c.name);
  }
  for (int cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) {
    const uint32_t count = h.reg_read(REG_ERR_BASE + 4 * cause);
    h.check(count == counts[cause], "ERR_%s reads %u, expected %u", cause_name(cause), count, counts[cause]);
  }
  const uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check(irq == IRQ_UNCORRECTABLE, "IRQ_STATUS %08x, expected the uncorrectable bit alone", irq);
  h.reg_write(REG_IRQ_STATUS, 7);
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// A full mailbox drops the LBIST_RESULT of a run and the number it used shows as a gap,
// while the result reads stored before it keep theirs; a result read then fetches the
// dropped run's results
CPN_TEST(lbist_flight_mailbox_numbers) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  uint32_t numbers = 0;
  mailbox_numbers = &numbers;
  const int length = 6;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  h.reg_write(REG_CTRL, ctrl_value(true, 16, true, false));

  h.info("run 1 with its result in the mailbox");
  LbistRequest first = lbist_request(h, 4, hosts);
  const std::vector<uint32_t> first_signatures = model_signatures(h, first);
  h.send_lbist(first);
  mailbox_result(h, first, first_signatures, false, "run 1");
  const int result_words = 2 + rs_framed_words(2 + 2 * static_cast<int>(hosts.size()), 16);

  const int reads = MAILBOX_WORDS / result_words;
  h.info("%d result reads of %d words each from the mailbox, left unread", reads, result_words);
  for (int i = 0; i < reads; ++i) {
    mailbox.send(PKT_CONTROL, {4});
  }
  uint32_t out = 0;
  for (int poll = 0; poll < 100; ++poll) {
    out = h.reg_read(REG_MBX_OUT_STATUS);
    if (((out >> 16) & 0xFF) == static_cast<uint32_t>(reads)) break;
    h.cycles(100);
  }
  h.check(((out >> 16) & 0xFF) == static_cast<uint32_t>(reads) && !(out & MBX_OUT_OVERFLOW),
          "MBX_OUT_STATUS %08x, expected %d results stored", out, reads);

  h.info("run 2, whose result finds the mailbox full");
  LbistRequest second = lbist_request(h, 4, hosts);
  const std::vector<uint32_t> second_signatures = model_signatures(h, second);
  h.send_lbist(second);
  h.sender().flush(100000);
  h.wait_until([&h] { return h.scan().lbist_state() == ScanBench::LbistState::ENDING; }, budget(4, length, capture),
               "the end of run 2 at the pins");
  // The mailbox sees the whole response before it drops it, 156 words at 64 hosts
  bool dropped = false;
  for (int poll = 0; poll < 100 && !dropped; ++poll) {
    dropped = h.reg_read(REG_MBX_OUT_STATUS) & MBX_OUT_OVERFLOW;
    if (!dropped) h.cycles(20);
  }
  h.check(dropped, "MBX_OUT_STATUS.OVERFLOW clear 2,000 cycles after run 2");
  h.scan().lbist_result_lost(h.cycle());
  h.check(!read_flag(h).run, "STATUS.LBIST_RUN set after run 2's result was dropped");

  h.info("the stored results, numbered before the gap");
  for (int i = 0; i < reads; ++i) {
    auto packet = receive(h);
    if (!h.check(packet.has_value() && packet->header.type == PKT_LBIST_RESULT, "stored result %d", i)) break;
    LbistResult result = decode_lbist_result(packet->payload);
    h.check(result.resend, "stored result %d without bit 16", i);
    result.resend = false;
    check_complete(h, result, first, first_signatures, "stored result read");
  }
  h.reg_write(REG_MBX_OUT_STATUS, MBX_OUT_OVERFLOW);
  ++numbers;  // the dropped result used its number
  h.info("a result read after the drop");
  h.scan().expect_lbist_resend(true);
  mailbox.send(PKT_CONTROL, {4});
  mailbox_result(h, second, second_signatures, true, "result read after the drop");
  mailbox_numbers = nullptr;
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// A pattern in which every host of 64 fails every shift, so its log spans several
// FAIL_LOG packets, with an LBIST at hosts 0 and 63 right behind it and the response
// stream held: the LBIST_RESULT leaves after the last part of the log
CPN_TEST(lbist_flight_log_split) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int length = 16;
  const int capture = 2;
  configure_hosts(scan, first_hosts(h, nodes), length, capture, true);
  h.sender().flush(200000);

  for (int round = 0; round < 2; ++round) {
    const bool held = round == 1;
    h.info("round %d: a pattern failing at all %d hosts, an LBIST behind it%s", round, nodes,
           held ? ", response stream held" : "");
    scan.sync_cores();
    for (int k = 0; k < nodes; ++k) scan.gen.set_node_mismatch(k, 1.0);
    scan.add_patterns(1, 0.0, 0.0);
    for (int k = 0; k < nodes; ++k) scan.gen.set_node_mismatch(k, 0.0);
    auto release = std::make_shared<uint64_t>(held ? ULLONG_MAX : 0);
    h.drive_egress_ready([&h, release] { return h.cycle() >= *release; });
    const uint64_t logs_before = h.scan().fail_logs_seen();
    scan.send_stream(0);
    LbistRequest request = lbist_request(h, 2, {0, nodes - 1});
    h.sender().queue(h.lbist_packet(request));
    h.wait_until([&h] { return h.scan().lbist_in_progress(); }, 100000, "the LBIST to be accepted");
    h.wait_until([&h] { return h.scan().lbist_state() != ScanBench::LbistState::RUNNING; }, 100000,
                 "the end of the run at the pins");
    if (held) {
      h.cycles(500);
      h.info("response stream released");
      *release = h.cycle();
    }
    auto result = h.wait_lbist_result(100000);
    h.check(result.has_value() && result->entries.size() == 2, "LBIST_RESULT after the split log");
    h.info("%llu FAIL_LOG packets before the LBIST_RESULT",
           static_cast<unsigned long long>(h.scan().fail_logs_seen() - logs_before));
    h.check(h.scan().fail_logs_seen() - logs_before >= 2, "the log of 64 failing hosts did not span packets");
    h.sender().flush(100000);
    h.wait_until([&h] { return h.scan().idle(); }, 100000, "every log");
    h.drive_egress_ready(nullptr);
  }
}

// The root's view of the active hosts follows the CONFIG rules for an LBIST queued right
// behind: a node named twice takes its later record, a record beyond the node count and
// an incomplete trailing record are ignored, a CONFIG of one word changes nothing, and a
// CONFIG of two words with clear_others leaves every node inactive
CPN_TEST(lbist_flight_active_tracking) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  if (!h.check(nodes == 4, "the case is written for four nodes")) return;
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, 5 + k);
  const int channels = h.cfg().channels;
  auto node = [&](int k, bool active, int offset) {
    NodeConfig record = ScanSession::node(channels, offset, 5 + k, 1 + k, false, 0xFFFFFFFFu);
    record.active = active;
    return std::make_pair(k, record);
  };
  auto config_packet = [](const std::vector<uint32_t>& payload) {
    TxPacket packet;
    packet.type = PKT_CONFIG;
    packet.payload = payload;
    return packet;
  };
  std::vector<uint32_t> signatures;

  h.info("CONFIG: node 0 active, node 2 active then inactive, node 5 active, a trailing record of node 3");
  const auto zero = node(0, true, 0);
  std::vector<std::pair<int, NodeConfig>> records = {zero, node(2, true, 8), node(2, false, 8), node(5, true, 16)};
  std::vector<uint32_t> payload = config_payload(8, 64, true, records);
  payload.push_back((3u << 0) | (1u << 8) | (static_cast<uint32_t>(channels - 1) << 10) | (24u << 16));
  payload.push_back(4u);
  h.sender().queue(config_packet(payload));
  for (int named : {1, 2, 3}) {
    const uint32_t seq = h.send_lbist(request_under(h, 2, {named}, {}, signatures));
    check_refusal(h, port_error(h, seq, 50000), PKT_LBIST, false,
                  named == 1 ? "LBIST at node 1 after a record for node 5"
                             : named == 2 ? "LBIST at node 2, its later record inactive"
                                          : "LBIST at node 3, named by an incomplete record");
  }
  LbistRequest request = request_under(h, 3, {0}, {zero}, signatures);
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(budget(3, 8, 4)), request, signatures, "LBIST at node 0");

  h.info("CONFIG of one word, then an LBIST at node 0");
  scan.sync_cores();
  h.sender().queue(config_packet({0x80000003u}));
  request = request_under(h, 2, {0}, {zero}, signatures);
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(budget(2, 8, 4)), request, signatures, "LBIST after a one-word CONFIG");

  h.info("node 2 named inactive then active with L = 7, and an LBIST at it right behind");
  scan.sync_cores();
  const auto two = node(2, true, 8);
  h.sender().queue(config_packet(config_payload(8, 64, false, {node(2, false, 8), two})));
  request = request_under(h, 4, {0, 2}, {zero, two}, signatures);
  h.send_lbist(request);
  check_complete(h, h.wait_lbist_result(budget(4, 8, 4)), request, signatures, "LBIST at nodes 0 and 2");

  h.info("CONFIG of two words with clear_others, then an LBIST at node 0");
  h.sender().queue(config_packet({0x80000007u, 64}));
  const uint32_t seq = h.send_lbist(request_under(h, 2, {0}, {}, signatures));
  check_refusal(h, port_error(h, seq, 50000), PKT_LBIST, false, "LBIST after a CONFIG that cleared every node");
}

// CONTROL packets that neither clear nor read during a long run: one with no bits set,
// one with no payload and a status request with a word after the first are answered
// while the run goes on, and a REPAIR behind them goes ahead
CPN_TEST(lbist_flight_control_plain) {
  mem::MemBench bench(h);
  h.set_watchdog(3000000);
  if (!h.check(bench.boot(), "boot load ends")) return;
  ScanSession scan(h);
  const int length = 8;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  const int patterns = 4000;
  LbistRequest request = lbist_request(h, patterns, hosts);
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  h.send_lbist(request);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");

  const uint64_t asked = h.cycle();
  const uint32_t zero_seq = h.sender().queue(control(0, true));
  TxPacket empty;
  empty.type = PKT_CONTROL;
  empty.ack_req = true;
  const uint32_t empty_seq = h.sender().queue(empty);
  TxPacket status = control(1);
  status.payload.push_back(0xFFFFFFFFu);
  h.sender().queue(status);
  h.info("CONTROL with no bits, CONTROL with no payload and a status request with two words during the run");
  auto zero_ack = h.wait_ack(zero_seq, 5000);
  h.check(zero_ack.has_value(), "no ACK of the CONTROL with no bits within 5,000 cycles of a run of %llu",
          static_cast<unsigned long long>(lbist_run_cycles(patterns, length, capture)));
  auto empty_ack = h.wait_ack(empty_seq, 5000);
  h.check(empty_ack.has_value(), "no ACK of the CONTROL with no payload within 5,000 cycles");
  auto answer = h.wait_response([](const RxPacket& p) { return p.header.type == PKT_STATUS; }, 5000,
                                "the STATUS of the two-word request");
  if (answer) h.check(answer->payload[2] & STATUS_LBIST_RUN, "STATUS during the run without LBIST_RUN");
  h.info("answers %llu cycles after the requests", static_cast<unsigned long long>(h.cycle() - asked));
  h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING, "the CONTROL packets were answered only after the run");

  const int macro = static_cast<int>(h.random(bench.macros()));
  const uint64_t word = h.random(1ull << 62);
  h.check(bench.repair({{macro, word}}, 20000), "REPAIR behind the CONTROL packets during the run");
  h.check(h.scan().lbist_state() == ScanBench::LbistState::RUNNING, "the REPAIR was applied only after the run");
  check_complete(h, h.wait_lbist_result(budget(patterns, length, capture)), request, signatures, "long run");
}

// rst_n swept over the life of an LBIST: in its verdict, while the records go down the
// chain, at the start marker, in the run, after the last shift and while the
// LBIST_RESULT is on the stream. After each release STATUS.LBIST_RUN is clear, no host
// shifts, no LBIST_RESULT comes, and a result read finds no kept result.
CPN_TEST(lbist_flight_reset_sweep) {
  ScanSession scan(h);
  h.set_watchdog(4000000);
  h.set_ingress_valid_probability(1.0);
  h.set_apb_gap_probability(0.0);
  h.set_flight_rs_t(8);
  const int length = 10;
  const int capture = 3;
  const int patterns = 4;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  const uint64_t run = lbist_run_cycles(patterns, length, capture);

  // Offsets from the model's acceptance of the packet, first to learn the timing
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  h.send_lbist(lbist_request(h, patterns, hosts));
  h.wait_until([&h] { return h.scan().lbist_in_progress(); }, 50000, "the LBIST to be accepted");
  const uint64_t accepted = h.cycle();
  auto first = h.wait_lbist_result(budget(patterns, length, capture));
  h.check(first.has_value(), "no LBIST_RESULT of the timing run");
  const ScanBench::LbistRunInfo& info = h.scan().lbist_last_run();
  const int64_t start = info.base - static_cast<int64_t>(accepted);
  const int64_t result = static_cast<int64_t>(info.result_cycle) - static_cast<int64_t>(accepted);
  h.info("first shift %lld and LBIST_RESULT %lld cycles after the acceptance", static_cast<long long>(start),
         static_cast<long long>(result));

  std::vector<int64_t> offsets;
  for (int64_t at = 0; at < start + 6; at += 5) offsets.push_back(at);
  for (int64_t at = start + 6; at < start + static_cast<int64_t>(run); at += static_cast<int64_t>(run) / 4)
    offsets.push_back(at);
  for (int64_t at = result - 30; at <= result + 12; at += 3) offsets.push_back(at);
  for (int64_t offset : offsets) {
    scan.sync_cores();
    configure_hosts(scan, hosts, length, capture, false);
    h.sender().flush(100000);
    h.send_lbist(lbist_request(h, patterns, hosts));
    h.wait_until([&h] { return h.scan().lbist_in_progress(); }, 50000, "the LBIST to be accepted");
    h.cycles(static_cast<uint64_t>(std::max<int64_t>(0, offset)));
    const auto state = h.scan().lbist_state();
    const int whole = count_type(h, PKT_LBIST_RESULT);
    reset_and_reopen(h, scan, static_cast<int>(2 + h.random(3)));
    const FlagSample flag = read_flag(h);
    h.check(!flag.run, "offset %lld: STATUS.LBIST_RUN set after rst_n", static_cast<long long>(offset));
    h.cycles(300);
    h.check(count_type(h, PKT_LBIST_RESULT) == whole, "offset %lld: an LBIST_RESULT after rst_n",
            static_cast<long long>(offset));
    auto& kept = h.responses();
    kept.erase(std::remove_if(kept.begin(), kept.end(),
                              [](const RxPacket& p) { return p.header.type == PKT_LBIST_RESULT; }),
               kept.end());
    h.request_lbist_results();
    auto empty = h.wait_lbist_result(20000);
    if (h.check(empty.has_value(), "offset %lld: no LBIST_RESULT for the result read", static_cast<long long>(offset)))
      h.check(empty->resend && empty->entries.empty(), "offset %lld: result read after rst_n with %zu entries",
              static_cast<long long>(offset), empty->entries.size());
    h.info("offset %lld (%s at the reset): clean", static_cast<long long>(offset),
           state == ScanBench::LbistState::IDLE ? "no run" : state == ScanBench::LbistState::RUNNING ? "running" : "ending");
  }
}

// An LBIST for every host through the mailbox at several t, odd t with its padding
// symbols included: each fits the mailbox and runs, with its result in the mailbox
CPN_TEST(lbist_flight_mailbox_t) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const int length = 4;
  const int capture = 1;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);
  h.reg_write(REG_CTRL, mailbox_owner_ctrl());
  uint32_t seq = 0;
  for (int t : {1, 3, 8, 13, 16}) {
    scan.sync_cores();
    LbistRequest request = lbist_request(h, 2, hosts);
    request.ack_req = true;
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    Packet packet;
    packet.header.type = PKT_LBIST;
    packet.header.rs = true;
    packet.header.t = t;
    packet.header.ack_req = true;
    packet.header.seq = seq;
    packet.payload = h.lbist_payload(request);
    packet.header.length = static_cast<uint32_t>(packet.payload.size());
    const std::vector<uint32_t> words = encode_packet(packet);
    h.info("t = %d: LBIST of %zu payload words in %zu mailbox words", t, packet.payload.size(), words.size());
    h.check(words.size() <= static_cast<size_t>(MAILBOX_WORDS), "t = %d: %zu mailbox words", t, words.size());
    const ScanBench::LbistVerdict verdict = h.scan().accept_lbist(packet.payload, h.cycle());
    h.check(!verdict.refused, "the model refuses the LBIST: %s", verdict.reason.c_str());
    h.check(mailbox_send(h, words), "t = %d: OFFER answered with an error", t);
    ++seq;
    auto ack = receive(h);
    if (h.check(ack.has_value(), "t = %d: no ACK", t))
      h.check(ack->header.type == PKT_ACK && decode_ack(*ack).type == PKT_LBIST, "t = %d: mailbox response %s", t,
              ack->describe().c_str());
    mailbox_result(h, request, signatures, false, "mailbox LBIST");
  }
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// A failing pattern, half of another, an owner change that aborts it and a mailbox LBIST
// right behind: the LBIST is taken (no pattern is partly sent), its result follows the
// complete pattern's FAIL_LOG and waits for nothing of the aborted one, and a mailbox
// pattern after the run starts afresh
CPN_TEST(lbist_flight_after_pattern_abort) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const int length = 10;
  const int capture = 2;
  // A pattern of every host must fit one mailbox packet
  if (!h.check(h.cfg().num_nodes <= 8, "the case is written for up to eight nodes")) return;
  const std::vector<int> hosts = first_hosts(h, h.cfg().num_nodes);
  configure_hosts(scan, hosts, length, capture, true);
  h.sender().flush(100000);

  for (int round = 0; round < 2; ++round) {
    const bool to_mailbox = round == 0;
    h.info("round %d: a failing pattern and half of another from %s", round, to_mailbox ? "the port" : "the mailbox");
    scan.sync_cores();
    scan.add_patterns(1, 0.4, 0.0);
    const std::vector<uint32_t> whole = scan.stream;
    scan.stream.clear();
    scan.add_patterns(1, 0.4, 0.0);
    std::vector<uint32_t> half(scan.stream.begin(), scan.stream.begin() + scan.stream.size() / 2);
    scan.stream.clear();
    if (to_mailbox) {
      TxPacket a;
      a.type = PKT_STREAM;
      a.payload = whole;
      h.sender().queue(a);
      TxPacket b;
      b.type = PKT_STREAM;
      b.payload = half;
      h.sender().queue(b);
      h.sender().flush(100000);
    } else {
      for (const std::vector<uint32_t>& payload : {whole, half}) mailbox_stream_packet(h, mailbox, payload);
    }
    h.cycles(300);
    h.info("network handed to the %s, which sends an LBIST at once", to_mailbox ? "mailbox" : "port");
    h.reg_write(REG_CTRL, ctrl_value(true, 16, false, to_mailbox));
    scan.sync_cores();
    LbistRequest request = lbist_request(h, 6, hosts);
    const std::vector<uint32_t> signatures = model_signatures(h, request);
    if (to_mailbox) {
      mailbox_lbist(h, mailbox, h.lbist_payload(request));
    } else {
      h.send_lbist(request);
    }
    check_complete(h, h.wait_lbist_result(budget(6, length, capture)), request, signatures,
                   "LBIST after a pattern abort");

    h.info("a whole pattern from the new owner after the run");
    scan.sync_cores();
    scan.add_patterns(1, 0.1, 0.0);
    if (to_mailbox) {
      mailbox_stream_packet(h, mailbox, scan.stream);
      scan.stream.clear();
    } else {
      scan.send_stream(0);
    }
    h.check(scan.finish(200000), "the pattern after the run did not complete");
  }
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// Refused LBISTs naming other hosts than the last run leave the kept map alone: a zero
// seed in the last record (refused after the records went down the chain), a length one
// long and one refused during a run. After rst_n a refused LBIST leaves no kept result.
CPN_TEST(lbist_flight_refused_keeps_map) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  if (!h.check(nodes >= 4, "the case needs four nodes")) return;
  const int length = 8;
  const int capture = 2;
  const std::vector<int> hosts = first_hosts(h, nodes);
  configure_hosts(scan, hosts, length, capture, false);
  h.sender().flush(100000);

  h.info("a run at hosts 0 and 1, host 1 failing");
  LbistRequest first = lbist_request(h, 5, {0, 1});
  first.hosts[1].corrupt_expected = true;
  const std::vector<uint32_t> signatures = model_signatures(h, first);
  auto kept = run_lbist(h, first, budget(5, length, capture), {1});
  if (!h.check(kept.has_value(), "no result of the first run")) return;

  auto read_back = [&](const char* what) {
    h.request_lbist_results();
    auto again = h.wait_lbist_result(50000);
    if (!h.check(again.has_value(), "%s: no LBIST_RESULT for the result read", what)) return;
    again->resend = false;
    check_complete(h, again, first, signatures, what, {1});
  };

  LbistRequest other = lbist_request(h, 5, {2, 3});
  TxPacket zero_seed = h.lbist_packet(other);
  zero_seed.payload[zero_seed.payload.size() - 3] = 0;
  check_refusal(h, port_error(h, h.sender().queue(zero_seed), 50000), PKT_LBIST, false,
                "zero seed in the last record at hosts 2 and 3");
  read_back("after a refused LBIST at hosts 2 and 3 (zero seed)");

  TxPacket long_one = h.lbist_packet(lbist_request(h, 5, {1, 2, 3}));
  long_one.payload.push_back(7);
  check_refusal(h, port_error(h, h.sender().queue(long_one), 50000), PKT_LBIST, false, "length one long");
  read_back("after a refused LBIST at hosts 1 to 3 (length)");

  h.info("a run at hosts 0 and 1 again, and an LBIST at hosts 2 and 3 refused during it");
  scan.sync_cores();
  first = lbist_request(h, 2000, {0, 1});
  first.hosts[1].corrupt_expected = true;
  const std::vector<uint32_t> long_signatures = model_signatures(h, first);
  h.send_lbist(first);
  h.wait_until([&h] { return h.scan().lbist_started(); }, 50000, "the first shift of the run");
  check_refusal(h, port_error(h, h.send_lbist(other), 50000), PKT_LBIST, true, "LBIST at hosts 2 and 3 during a run");
  check_complete(h, h.wait_lbist_result(budget(2000, length, capture)), first, long_signatures, "long run", {1});
  h.request_lbist_results();
  auto again = h.wait_lbist_result(50000);
  if (h.check(again.has_value(), "no LBIST_RESULT for the result read after the long run")) {
    again->resend = false;
    check_complete(h, again, first, long_signatures, "result read after the long run", {1});
  }

  h.info("rst_n, a CONFIG and a refused LBIST (zero seed), then a result read");
  h.reset();
  scan.resync();
  configure_hosts(scan, hosts, length, capture, false);
  TxPacket after = h.lbist_packet(lbist_request(h, 3, {0, 1}));
  after.payload[3] = 0;
  check_refusal(h, port_error(h, h.sender().queue(after), 50000), PKT_LBIST, false, "zero seed after rst_n");
  h.request_lbist_results();
  auto empty = h.wait_lbist_result(50000);
  if (h.check(empty.has_value(), "no LBIST_RESULT for the result read after rst_n"))
    h.check(empty->resend && empty->entries.empty(), "result read after rst_n and a refused LBIST: %zu entries",
            empty->entries.size());
}
