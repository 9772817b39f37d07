// Shared helpers of the flight top tests

#ifndef CPN_FLIGHT_UTIL_H
#define CPN_FLIGHT_UTIL_H

#include <algorithm>
#include <cstdint>
#include <functional>
#include <utility>
#include <vector>

#include "cpn_harness.h"
#include "lbist_util.h"
#include "top_util.h"

namespace cpn {
namespace flight_test {

using lbist_test::MailboxSource;

// CTRL with responses at t = 16, results routed to the mailbox and the network owned by it
inline uint32_t mailbox_owner_ctrl() { return ctrl_value(true, 16, true, true); }

// Clear every error counter through APB
inline void clear_counters(Harness& h) {
  for (int cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) h.reg_write(REG_ERR_BASE + 4 * cause, 0);
}

// Responses of one type at the port since the last reset of the list
inline int count_type(Harness& h, int type) {
  int count = 0;
  for (const RxPacket& packet : h.responses()) count += packet.header.type == type;
  return count;
}

// Waits for a condition without failing when it does not come
inline bool wait_for(Harness& h, const std::function<bool()>& done, uint64_t max_cycles) {
  for (uint64_t cycle = 0; cycle < max_cycles; ++cycle) {
    if (done()) return true;
    h.cycles(1);
  }
  return done();
}

// Reset alone with transfers in flight: the sender starts again at sequence zero and the
// generator follows the network, which forgot its configuration
inline void reset_and_reopen(Harness& h, ScanSession& scan, int low_cycles) {
  h.set_rst_n(false);
  h.cycles(low_cycles);
  h.sender().restart(0);
  scan.resync();
  h.set_rst_n(true);
}

// Hand the network and the results to the mailbox once the repair image is loaded
inline void mailbox_takes_network(Harness& h) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  h.reg_write(REG_CTRL, mailbox_owner_ctrl());
}

// Mailbox CONFIG of the records, followed by the generator and the model. Returns the
// sequence number it was offered with.
inline uint32_t mailbox_config(ScanSession& scan, MailboxSource& mailbox, int frames, int frame_bits,
                               const std::vector<std::pair<int, NodeConfig>>& records, bool ack_req = false) {
  Harness& h = scan.h;
  NetConfig next = scan.gen.config();
  next.frames = frames;
  next.frame_bits = std::max(frame_bits, h.cfg().bus_width);
  next.node.assign(h.cfg().num_nodes, NodeConfig());
  for (const auto& [k, record] : records) next.node[k] = record;
  scan.gen.set_config(next);
  const std::vector<uint32_t> payload = config_payload(frames, frame_bits, true, records);
  h.check(h.scan().accept_config(payload), "the model refuses the mailbox CONFIG");
  const uint32_t seq = mailbox.seq();
  mailbox.send(PKT_CONFIG, payload, ack_req);
  return seq;
}

// One mailbox STREAM that the model takes first
inline void mailbox_stream_packet(Harness& h, MailboxSource& mailbox, const std::vector<uint32_t>& payload) {
  h.check(h.scan().accept_stream(payload), "the model refuses the mailbox STREAM");
  mailbox.send(PKT_STREAM, payload);
}

// The generated stream in mailbox STREAM packets of up to max_words
inline void mailbox_stream(ScanSession& scan, MailboxSource& mailbox, size_t max_words) {
  for (size_t position = 0; position < scan.stream.size(); position += max_words) {
    const size_t size = std::min(max_words, scan.stream.size() - position);
    const std::vector<uint32_t> payload(scan.stream.begin() + position, scan.stream.begin() + position + size);
    mailbox_stream_packet(scan.h, mailbox, payload);
  }
  scan.stream.clear();
}

// One mailbox LBIST that the model takes first
inline void mailbox_lbist(Harness& h, MailboxSource& mailbox, const std::vector<uint32_t>& payload,
                          bool ack_req = false) {
  const ScanBench::LbistVerdict verdict = h.scan().accept_lbist(payload, h.cycle());
  h.check(!verdict.refused, "the model refuses the mailbox LBIST: %s", verdict.reason.c_str());
  mailbox.send(PKT_LBIST, payload, ack_req);
}

}  // namespace flight_test
}  // namespace cpn

#endif
