// Scan network tests at the top

#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;

namespace {

// Random active set with packed slots and random gaps; chains up to L
std::vector<std::pair<int, NodeConfig>> random_records(Harness& h, ScanSession& scan, int frames,
                                                       int active_count, int* frame_bits,
                                                       bool one_bit_apart) {
  const int nodes = h.cfg().num_nodes;
  std::vector<int> order(nodes);
  for (int k = 0; k < nodes; ++k) order[k] = k;
  std::shuffle(order.begin(), order.end(), h.rng());
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = static_cast<int>(h.random(5));
  int base_length = std::max(2, frames - static_cast<int>(h.random(frames / 2 + 1)));
  for (int i = 0; i < active_count && i < nodes; ++i) {
    int k = order[i];
    int channels = 1 + static_cast<int>(h.random(std::min(h.cfg().channels, 32)));
    bool compare = h.chance(0.8);
    int length = one_bit_apart ? base_length - (i % 2) : 1 + static_cast<int>(h.random(frames));
    NodeConfig record = ScanSession::node(channels, offset, length,
                                          1 + static_cast<int>(h.random(16)), compare,
                                          static_cast<uint32_t>(h.random(1ull << 32)));
    offset += record.slot_bits() + static_cast<int>(h.random(3));
    // Let some slots overlap the one before, so both hosts read the same bits
    if (i > 0 && h.chance(0.15)) {
      record.slot_offset = std::max(0, record.slot_offset - 1 - static_cast<int>(h.random(8)));
      offset = std::max(offset, record.slot_offset + record.slot_bits());
    }
    records.push_back({k, record});
    for (int c = 0; c < h.cfg().channels; ++c) {
      int chain = one_bit_apart ? length - (c % 2) : 1 + static_cast<int>(h.random(length));
      scan.set_chain(k, c, std::max(1, chain));
    }
  }
  *frame_bits = offset + static_cast<int>(h.random(7));
  if (h.chance(0.1)) *frame_bits = std::min(6144, *frame_bits + static_cast<int>(h.random(3000)));
  return records;
}

// Several active sets, each for a few patterns, with random packet cuts
void run_random_sets(Harness& h, ScanSession& scan, int sets, int max_active, bool one_bit_apart) {
  for (int set = 0; set < sets; ++set) {
    int frames = 2 + static_cast<int>(h.random(24));
    int active = 1 + static_cast<int>(h.random(max_active));
    int frame_bits = 0;
    auto records = random_records(h, scan, frames, active, &frame_bits, one_bit_apart);
    h.info("set %d: %d active hosts, P = %d, F = %d", set, active, frames, frame_bits);
    scan.configure(frames, frame_bits, records, true, h.chance(0.5));
    scan.add_patterns(2 + static_cast<int>(h.random(5)), 0.01, 0.1);
    scan.send_stream(0);
  }
  scan.finish(1000000);
}

}  // namespace

// One node: B = 8, one channel, log depth 1
CPN_TEST(scan_one_node) {
  ScanSession scan(h);
  for (int set = 0; set < 16; ++set) {
    int frames = 1 + static_cast<int>(h.random(40));
    bool compare = set % 3 != 2;
    int length = 1 + static_cast<int>(h.random(frames));
    scan.set_chain(0, 0, 1 + static_cast<int>(h.random(length)));
    NodeConfig record = ScanSession::node(1, static_cast<int>(h.random(5)), length,
                                          1 + static_cast<int>(h.random(16)), compare, 1);
    int frame_bits = set % 2 ? 0 : 8 + static_cast<int>(h.random(30));
    h.info("set %d: P = %d, L = %d, F = %d (B = %d), compare %d", set, frames, length, frame_bits,
           h.cfg().bus_width, compare);
    scan.configure(frames, frame_bits, {{0, record}}, true, true);
    scan.add_patterns(5, 0.2, 0.1);
    scan.send_stream(0);
  }
  h.sender().queue(control(3, true));
  scan.finish(500000);
  h.check(h.scan().fail_logs_seen() > 0, "no FAIL_LOG seen");
}

// Two to eight nodes, up to 32 channels, frames straddling words and packets
CPN_TEST(scan_nodes) {
  ScanSession scan(h);
  run_random_sets(h, scan, 30, h.cfg().num_nodes, false);
  h.sender().queue(control(1));
  scan.finish(200000);
}

// Chains differing by one bit, with the active set changed between patterns
CPN_TEST(scan_chain_diff) {
  ScanSession scan(h);
  run_random_sets(h, scan, 24, h.cfg().num_nodes, true);
}

// 64 nodes, every host failing and overflowing its log (R11), then status and clear (R6)
CPN_TEST(scan_64_overflow) {
  ScanSession scan(h);
  const int frames = 24;
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  for (int k = 0; k < h.cfg().num_nodes; ++k) {
    NodeConfig record = ScanSession::node(h.cfg().channels, offset, frames, 1 + k % 16, true, 0xF);
    offset += record.slot_bits();
    records.push_back({k, record});
    scan.set_all_chains(k, frames - k % 3);
  }
  scan.configure(frames, offset, records, true, true);

  h.info("three patterns in which every host overflows its log");
  scan.add_patterns(3, 0.5, 0.0);
  scan.send_stream(0);
  scan.finish(400000);

  h.info("a failing unload at the last host only, then status and clear at once");
  scan.gen.set_node_mismatch(h.cfg().num_nodes - 1, 1.0);
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  h.sender().queue(control(3));
  h.sender().queue(control(1));
  scan.finish(400000);
  h.check(h.scan().fail_logs_seen() >= 4, "only %lu FAIL_LOG packets",
          static_cast<unsigned long>(h.scan().fail_logs_seen()));
}

// Chains of 1 and 65,536 bits on one host
CPN_TEST(scan_long_chain) {
  ScanSession scan(h);
  const int length = 65536;
  const int channels = std::min(4, h.cfg().channels);
  const int chains[4] = {length, 1, length - 1, 2};
  for (int c = 0; c < channels; ++c) scan.set_chain(0, c, chains[c]);
  scan.configure(length, 3 * channels, {{0, ScanSession::node(channels, 0, length, 3, true, 0xF)}},
                 true, true);
  h.info("two patterns of %d frames", length);
  scan.add_patterns(2, 0.00001, 0.0);
  scan.send_stream(1024);
  scan.finish(2000000);
}

// CONFIG right after a pattern, deactivating a host with C = 16 (R5)
CPN_TEST(scan_config_r5) {
  ScanSession scan(h);
  const int frames = 6;
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, frames);
  for (int round = 0; round < 8; ++round) {
    std::vector<std::pair<int, NodeConfig>> records;
    int offset = 0;
    for (int k = 0; k < h.cfg().num_nodes; ++k) {
      int capture = k == round % h.cfg().num_nodes ? 16 : 1 + static_cast<int>(h.random(4));
      NodeConfig record = ScanSession::node(std::min(4, h.cfg().channels), offset, frames, capture,
                                            true, 0xFFFFFFFFu);
      offset += record.slot_bits();
      records.push_back({k, record});
    }
    scan.configure(frames, offset, records, true, false);
    scan.add_patterns(1, 0.02, 0.0);
    scan.send_stream(0);

    // Deactivate the host with C = 16 straight after its pattern
    int target = round % h.cfg().num_nodes;
    NodeConfig off = records[target].second;
    off.active = false;
    NodeConfig shorter = records[(target + 1) % h.cfg().num_nodes].second;
    shorter.capture = 1;
    scan.configure(frames, offset, {{target, off}, {(target + 1) % h.cfg().num_nodes, shorter}},
                   false, false);
    scan.add_patterns(2, 0.02, 0.0);
    scan.send_stream(0);
  }
  scan.finish(400000);
  h.info("%lu capture windows checked", static_cast<unsigned long>(h.scan().windows_seen()));
}

// A CONFIG in the middle of a pattern and a STREAM with no active host are refused
CPN_TEST(scan_refusals) {
  ScanSession scan(h);
  h.info("STREAM with no host active");
  TxPacket stream;
  stream.type = PKT_STREAM;
  stream.payload = {1, 2, 3};
  h.sender().queue(stream);
  h.sender().flush(50000);

  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, 8);
  scan.configure_all(8, 8, true);
  scan.add_patterns(3, 0.0, 0.0);
  std::vector<uint32_t> words = scan.stream;
  scan.stream.assign(words.begin(), words.begin() + words.size() / 2 + 1);
  scan.send_stream(0);

  h.info("CONFIG in the middle of a pattern");
  TxPacket config;
  config.type = PKT_CONFIG;
  config.payload = config_payload(2, 64, true, {});
  config.ack_req = true;
  h.sender().queue(config);
  scan.stream.assign(words.begin() + words.size() / 2 + 1, words.end());
  scan.send_stream(0);
  h.sender().queue(control(1, true));
  scan.finish(200000);
}

// R4: a mailbox STREAM while the port owns the network is refused
CPN_TEST(scan_mailbox_r4) {
  ScanSession scan(h);
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, 10);
  scan.configure_all(10, 10, true);
  scan.add_patterns(12, 0.01, 0.0);
  scan.send_stream(16);

  h.info("mailbox STREAM in the middle of the port's patterns");
  Packet packet;
  packet.header.type = PKT_STREAM;
  packet.header.seq = 0;
  packet.payload = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};
  packet.header.length = static_cast<uint32_t>(packet.payload.size());
  h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "mailbox OFFER answered with an error");
  auto response = mailbox_receive(h);
  if (response) {
    h.check(response->header.type == PKT_ERROR, "mailbox got %s, expected ERROR REFUSED",
            response->describe().c_str());
    ErrorInfo error = decode_error(*response);
    h.check(error.cause == CAUSE_REFUSED && error.source == 1 && error.seq == 0,
            "mailbox ERROR cause %s source %u seq %u, expected REFUSED from the mailbox for seq 0",
            cause_name(error.cause), error.source, error.seq);
    h.check(response->header.seq == 0, "first mailbox response carries response number %u",
            response->header.seq);
  }
  scan.finish(400000);
  uint32_t seq = h.reg_read(REG_SEQ);
  h.check((seq >> 16) == 1, "mailbox expected sequence number %u after one accepted packet",
          seq >> 16);
}

// Egress backpressure stalls the merger and then the root; nothing is lost
CPN_TEST(scan_egress_stall) {
  ScanSession scan(h);
  h.set_egress_ready_probability(0.02);
  run_random_sets(h, scan, 4, h.cfg().num_nodes, false);
  h.set_egress_ready_probability(1.0);
}

// R12: a 256-word mailbox packet is applied, a 257-word one never reaches the framer
CPN_TEST(mbx_limits) {
  ScanSession scan(h);
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, 4);
  scan.configure_all(4, 4, true);
  scan.finish(100000);

  h.info("network handed to the mailbox");
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));

  // Patterns whose words fill the longest mailbox payload exactly, 253 words, or 219 with
  // the RS at t = 16 of the flight build
  const size_t longest = h.flight() ? 219 : 253;
  std::vector<uint32_t> words;
  while (words.size() < longest) {
    scan.add_patterns(1, 0.0, 0.0);
    words.insert(words.end(), scan.stream.begin(), scan.stream.end());
    scan.stream.clear();
  }
  size_t pattern_words = static_cast<size_t>(scan.gen.config().pattern_words());
  std::vector<uint32_t> payload(words.begin(), words.begin() + longest);
  std::vector<uint32_t> rest(words.begin() + longest, words.end());

  Packet packet;
  packet.header.type = PKT_STREAM;
  packet.header.seq = 0;
  packet.header.ack_req = true;
  packet.header.length = static_cast<uint32_t>(payload.size());
  packet.payload = payload;
  std::vector<uint32_t> port_words = mailbox_packet_words(h, packet);
  // At t = 16 the 219-word payload and its CRC fill four codewords, 254 port words in all
  const size_t packet_words = h.flight() ? 254 : 256;
  h.check(port_words.size() == packet_words, "mailbox packet of %zu words", port_words.size());
  h.info("256-word STREAM through the mailbox (%zu-word patterns)", pattern_words);
  h.scan().accept_stream(payload);
  h.check(mailbox_send(h, port_words), "OFFER of a 256-word packet answered with an error");
  auto ack = mailbox_receive(h);
  if (ack) {
    h.check(ack->header.type == PKT_ACK && decode_ack(*ack).seq == 0 && decode_ack(*ack).source == 1,
            "mailbox response %s, expected ACK of mailbox seq 0", ack->describe().c_str());
  }

  h.info("257 words pushed: the last push and the OFFER are refused");
  Packet longer = packet;
  longer.header.seq = 1;
  longer.header.length = static_cast<uint32_t>(longest + 1);
  longer.payload = rest;
  longer.payload.resize(longest + 1, 0);
  std::vector<uint32_t> long_words = mailbox_packet_words(h, longer);
  for (size_t i = 0; i < 256; ++i) h.reg_write(REG_MBX_IN_DATA, long_words[i]);
  RegResult overrun = h.reg_access(REG_MBX_IN_DATA, true, long_words[256]);
  h.check(overrun.error, "push of word 257 not answered with an error");
  uint32_t in_status = h.reg_read(REG_MBX_IN_STATUS);
  h.check((in_status >> 17) & 1, "MBX_IN_STATUS.OVERRUN clear after word 257 (%08x)", in_status);
  RegResult offer = h.reg_access(REG_MBX_IN_CTRL, true, 1);
  h.check(offer.error, "OFFER with OVERRUN set not answered with an error");
  in_status = h.reg_read(REG_MBX_IN_STATUS);
  h.check((in_status & 0x1FF) == 0 && !((in_status >> 17) & 1),
          "MBX_IN_STATUS %08x after the refused OFFER, expected LEVEL and OVERRUN zero", in_status);
  h.cycles(2000);
  uint32_t seq = h.reg_read(REG_SEQ);
  h.check((seq >> 16) == 1, "mailbox expected number %u, the long packet must use none", seq >> 16);

  h.info("network back to the port");
  h.reg_write(REG_CTRL, ctrl_value(false, 16));
  scan.finish(200000);
}

// Upsets in one copy of a node configuration while streaming. Every shift, capture window
// and failure log is still checked against the model, and the copies are read back.
CPN_TEST(scan_config_upset) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int frames = 12;
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, frames - k % 3);
  scan.configure_all(frames, frames, true, 32, true);
  h.sender().flush(50000);

  h.info("streaming 80 patterns with upsets in the node configurations");
  scan.add_patterns(80, 0.02, 0.05);
  scan.send_stream(0, TxPacket(), nullptr, 96);
  int upsets = 0;
  while (!(h.sender().all_sent() && h.scan().idle()) && upsets < 400) {
    h.watch_voted(VOTED_NODE_CFG, static_cast<int>(h.random(nodes)));
    h.cycles(2 + h.random(30));
    if (!h.start_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(1 << 16)))) break;
    if (!h.wait_until([&h] { return !h.upset_busy(); }, 100, "the upset check")) break;
    ++upsets;
  }
  h.watch_voted(VOTED_NONE, 0);
  scan.finish(400000);
  h.info("%d upsets, %lu checked, %lu shifts checked", upsets,
         static_cast<unsigned long>(h.upsets_checked()),
         static_cast<unsigned long>(h.scan().shifts_seen()));
  h.check(upsets >= 40, "only %d upsets were made while streaming", upsets);
  h.check(h.upsets_checked() == static_cast<uint64_t>(upsets), "%lu of %d upsets checked",
          static_cast<unsigned long>(h.upsets_checked()), upsets);
}

// CONFIG corner rules: nodes out of range, a node named twice, a trailing partial record,
// short CONFIGs, F below B, and the three configuration errors
CPN_TEST(scan_config_rules) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, 6);
  for (int round = 0; round < 6; ++round) {
    const int frames = 4 + static_cast<int>(h.random(6));
    std::vector<std::pair<int, NodeConfig>> records;
    int offset = 0;
    for (int k = 0; k < nodes; ++k) {
      NodeConfig record = ScanSession::node(1 + static_cast<int>(h.random(4)), offset,
                                            2 + static_cast<int>(h.random(6)),
                                            1 + static_cast<int>(h.random(16)), h.chance(0.7),
                                            static_cast<uint32_t>(h.random(1ull << 32)));
      offset += record.slot_bits();
      records.push_back({k, record});
    }
    // Errors: a slot past F, L over P, more channels than the core has
    NodeConfig past = records[0].second;
    past.slot_offset = offset + 40;
    NodeConfig wide = records[nodes - 1].second;
    wide.channels = std::min(32, h.cfg().channels + 2);
    wide.length = frames + 3;
    records.push_back({0, past});            // node 0 named twice, the later record wins
    records.push_back({nodes - 1, wide});
    records.push_back({nodes + 3, records[1].second});  // out of range, ignored
    std::vector<uint32_t> payload = config_payload(frames, round % 2 ? 1 : offset, true, records);
    payload.push_back(0x00000101u);  // a partial trailing record, ignored
    TxPacket config;
    config.type = PKT_CONFIG;
    config.payload = payload;
    config.ack_req = true;
    h.sender().queue(config);

    // A zero-word STREAM between patterns is applied and changes nothing
    TxPacket nothing;
    nothing.type = PKT_STREAM;
    nothing.ack_req = true;
    h.sender().queue(nothing);
    h.sender().flush(100000);
    scan.gen.set_config(h.scan().config());
    h.info("round %d: P = %d, F = %d", round, h.scan().config().frames, h.scan().config().frame_bits);
    scan.add_patterns(3, 0.02, 0.1);
    scan.send_stream(0);
    scan.finish(200000);

    // A one-word CONFIG changes nothing, a two-word one with clear_others empties the network
    TxPacket short_config;
    short_config.type = PKT_CONFIG;
    short_config.payload = {0x80000003u};
    h.sender().queue(short_config);
    h.sender().flush(100000);
  }
  TxPacket empty;
  empty.type = PKT_CONFIG;
  empty.payload = config_payload(2, 8, true, {});
  empty.ack_req = true;
  h.sender().queue(empty);
  TxPacket stream;
  stream.type = PKT_STREAM;
  stream.payload = {1, 2};
  h.sender().queue(stream);

  // With no host active, a zero-word STREAM is refused too
  TxPacket nothing;
  nothing.type = PKT_STREAM;
  nothing.ack_req = true;
  h.sender().queue(nothing);
  scan.finish(100000);
}

// The configuration errors one at a time: more channels than the core has, L over P, and a
// slot past the end of the frame
CPN_TEST(scan_config_errors) {
  ScanSession scan(h);
  const int channels = h.cfg().channels;
  struct Case {
    const char* name;
    int width, length, frames, offset;
  };
  const Case cases[] = {
      {"w above channels", std::min(32, channels + 2), 6, 8, 0},
      {"L above P", std::min(channels, 4), 11, 8, 0},
      {"slot past F", std::min(channels, 4), 6, 8, 200},
  };
  for (const Case& c : cases) {
    h.info("%s: w = %d, L = %d, P = %d, o = %d", c.name, c.width, c.length, c.frames, c.offset);
    for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, std::min(c.length, 6));
    NodeConfig record = ScanSession::node(c.width, c.offset, c.length, 3, true, 0xFFFFFFFFu);
    scan.configure(c.frames, 3 * c.width, {{0, record}}, true, false);
    scan.add_patterns(4, 0.3, 0.0);
    scan.send_stream(0);
    if (!scan.finish(60000)) h.fail("case '%s' did not finish as the model predicts", c.name);
    h.reset();
    scan.resync();
  }
}

// R12: a FAIL_LOG routed to the mailbox is cut at 192 payload words, between host records
CPN_TEST(mbx_fail_log) {
  ScanSession scan(h);
  const int frames = 20;
  const int failing_hosts = std::min(6, h.cfg().num_nodes);
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  for (int k = 0; k < h.cfg().num_nodes; ++k) {
    NodeConfig record = ScanSession::node(h.cfg().channels, offset, frames, 2, true, 0xF);
    offset += record.slot_bits();
    records.push_back({k, record});
    scan.set_all_chains(k, frames);
    scan.gen.set_node_mismatch(k, k < failing_hosts ? 1.0 : 0.0);
  }
  scan.configure(frames, offset, records, true, false);
  scan.finish(100000);

  h.info("FAIL_LOG routed to the mailbox, %d hosts failing every shift", failing_hosts);
  h.reg_write(REG_CTRL, ctrl_value(false, 16, true, false));
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  h.sender().flush(100000);

  // Read the parts back and check them like port FAIL_LOGs, with the mailbox limit
  int parts = 0;
  for (int i = 0; i < 8 && !h.scan().idle(); ++i) {
    auto part = mailbox_receive(h);
    if (!part) break;
    h.check(part->header.type == PKT_FAIL_LOG, "mailbox response %s", part->describe().c_str());
    h.check(part->payload.size() <= 192, "mailbox FAIL_LOG of %zu payload words", part->payload.size());
    h.scan().on_fail_log(part->payload, 192);
    ++parts;
  }
  h.info("%d FAIL_LOG parts read from the mailbox", parts);
  h.check(parts >= 2, "the log came in %d parts, expected at least two", parts);
  uint32_t out_status = h.reg_read(REG_MBX_OUT_STATUS);
  h.check(!(out_status >> 31), "MBX_OUT_STATUS.OVERFLOW set (%08x)", out_status);
  h.reg_write(REG_CTRL, ctrl_value(false, 16));
  scan.finish(100000);
}
