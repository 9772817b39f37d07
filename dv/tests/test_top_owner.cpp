// Network owner tests at the top

#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;

namespace {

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

}  // namespace
