// Flight port tests

#include <functional>
#include <set>

#include "cpn_harness.h"
#include "flight_util.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::flight_test;

namespace {

// Register offsets that the register map lists
const std::set<uint32_t>& listed_offsets() {
  static const std::set<uint32_t> offsets = [] {
    std::set<uint32_t> listed = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x0B,
                                 0x0C, 0x0D, 0x20, 0x21, 0x22, 0x23, 0x28, 0x29, 0x2A, 0x2C,
                                 0x2D, 0x30, 0x31, 0x32, 0x33, 0x34, 0x35};
    for (uint32_t cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) listed.insert(0x10 + cause);
    return listed;
  }();
  return offsets;
}

// Every error counter against the drops the link model formed since the last reset
void check_counters(Harness& h) {
  h.wait_until([&] { return h.link().outstanding() == 0; }, 100000, "every expected response");
  for (int cause = CAUSE_HEADER; cause <= CAUSE_ABORTED; ++cause) {
    uint32_t count = h.reg_read(REG_ERR_BASE + 4 * cause);
    h.check(count == h.link().cause_count(cause), "ERR_%s reads %u, model counts %u",
            cause_name(cause), count, h.link().cause_count(cause));
  }
}

// Port words of a packet with RS at t and the given payload
int port_words(int payload, int t) { return 2 + rs_framed_words(payload + 1, t); }

// Streams patterns in random packets, spoiling some first transmissions with the mutator
void run_spoiled(ScanSession& scan, int rounds, const std::function<void(TxPacket&)>& mutate) {
  Harness& h = scan.h;
  for (int round = 0; round < rounds; ++round) {
    scan.add_patterns(6, 0.01, 0.05);
    scan.send_stream(0, TxPacket(), mutate, 60);
    if (round % 2) h.sender().queue(control(1, h.chance(0.5)));
  }
  scan.finish(1500000);
}

}  // namespace

// TLAST before the last word of the packet: FRAMING, and the next word starts a packet
CPN_TEST(flight_tlast_early) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  clear_counters(h);
  h.set_flight_rs_t(0);

  int spoiled = 0;
  run_spoiled(scan, 10, [&](TxPacket& packet) {
    if (!h.chance(0.25)) return;
    // Keep at least the header, so the packet is dropped with FRAMING and not HEADER
    packet.truncate_words = 2 + static_cast<int>(h.random(packet.payload.size() + 1));
    ++spoiled;
  });
  h.info("%d packets cut short by TLAST, %u FRAMING drops, %d rewinds", spoiled,
         h.link().cause_count(CAUSE_FRAMING), h.sender().rewinds());
  h.check(h.link().cause_count(CAUSE_FRAMING) >= static_cast<uint32_t>(spoiled),
          "fewer FRAMING drops than packets cut short");

  h.info("a packet of one word and one of two words, each with TLAST");
  TxPacket one = control(1);
  one.truncate_words = 1;
  one.seq = h.sender().next_seq();
  h.send(one);
  TxPacket two = control(1);
  two.truncate_words = 2;
  two.seq = h.sender().next_seq();
  h.send(two);
  h.sender().queue(control(1, true));
  h.sender().flush(100000);
  check_counters(h);
}

// TLAST after the last word: FRAMING, and the words up to TLAST are not counted as hunted
CPN_TEST(flight_tlast_late) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  clear_counters(h);

  int spoiled = 0;
  run_spoiled(scan, 10, [&](TxPacket& packet) {
    if (!h.chance(0.25)) return;
    packet.extra_words = 1 + static_cast<int>(h.random(h.chance(0.2) ? 300 : 5));
    ++spoiled;
  });
  h.info("%d packets with TLAST late, %u FRAMING drops", spoiled,
         h.link().cause_count(CAUSE_FRAMING));
  h.check(h.link().cause_count(CAUSE_FRAMING) >= static_cast<uint32_t>(spoiled),
          "fewer FRAMING drops than packets with TLAST late");
  check_counters(h);
  h.check(h.link().cause_count(CAUSE_HEADER) == 0, "words after a late TLAST counted as hunted");
}

// TKEEP not all ones on one word of a packet, header words included
CPN_TEST(flight_tkeep) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  clear_counters(h);
  h.set_flight_rs_t(4);

  // One CONTROL packet for each position of the spoiled word
  const int control_words = port_words(1, 4);
  for (int position : {0, 1, 2, 3, control_words - 2, control_words - 1}) {
    h.info("CONTROL of %d port words with TKEEP not all ones on word %d", control_words,
           position);
    TxPacket packet = control(1, true);
    packet.keep_partial_words = {position};
    h.sender().queue(packet);
    h.sender().flush(50000);
    h.wait_until([&] { return h.link().outstanding() == 0; }, 50000, "the responses");
  }

  int spoiled = 0;
  run_spoiled(scan, 10, [&](TxPacket& packet) {
    if (!h.chance(0.25)) return;
    int words = port_words(static_cast<int>(packet.payload.size()), 4);
    packet.keep_partial_words = {static_cast<int>(h.random(words))};
    if (h.chance(0.3)) packet.keep_partial_words.push_back(static_cast<int>(h.random(words)));
    h.info("STREAM of %d port words spoiled on word %d%s", words, packet.keep_partial_words[0],
           packet.keep_partial_words.size() > 1 ? " and another" : "");
    ++spoiled;
  });
  h.info("%d packets with TKEEP not all ones, %u FRAMING drops", spoiled,
         h.link().cause_count(CAUSE_FRAMING));
  h.check(h.link().cause_count(CAUSE_FRAMING) >= static_cast<uint32_t>(spoiled + 6),
          "fewer FRAMING drops than packets with TKEEP not all ones");
  check_counters(h);
}

// RS clear: RS_OFF, also ahead of FRAMING; LENGTH ahead of RS_OFF
CPN_TEST(flight_rs_off) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  clear_counters(h);

  int spoiled = 0;
  run_spoiled(scan, 8, [&](TxPacket& packet) {
    if (!h.chance(0.3)) return;
    packet.rs_clear = true;
    if (h.chance(0.3)) packet.extra_words = 1 + static_cast<int>(h.random(3));
    ++spoiled;
  });
  h.check(h.link().cause_count(CAUSE_RS_OFF) >= static_cast<uint32_t>(spoiled),
          "fewer RS_OFF drops (%u) than packets sent with RS clear (%d)",
          h.link().cause_count(CAUSE_RS_OFF), spoiled);

  h.info("REPAIR of four words with RS clear is dropped with LENGTH");
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  TxPacket repair;
  repair.type = PKT_REPAIR;
  repair.payload = {0, 1, 2, 3};
  repair.rs_clear = true;
  repair.seq = h.sender().next_seq();
  h.send(repair);
  h.sender().queue(control(1, true));
  h.sender().flush(100000);
  check_counters(h);
  for (int m = 0; m < h.cfg().num_macros; ++m)
    h.check(h.repair_word(m) == 0, "repair word of macro %d changed by a dropped REPAIR", m);
}

// A failing header discards to TLAST; ERROR HEADER carries every word discarded
CPN_TEST(flight_header_discard) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  clear_counters(h);

  int spoiled = 0;
  run_spoiled(scan, 12, [&](TxPacket& packet) {
    if (!h.chance(0.2)) return;
    packet.flip_header_bits = {static_cast<int>(h.random(64))};
    ++spoiled;
  });
  h.info("%d headers spoiled, %lu header failures, %d rewinds", spoiled,
         static_cast<unsigned long>(h.link().header_failures()), h.sender().rewinds());
  h.check(h.link().header_failures() >= 1, "no header failure seen");

  h.info("two spoiled headers back to back");
  for (int i = 0; i < 2; ++i) {
    TxPacket broken = control(1);
    broken.flip_header_bits = {static_cast<int>(h.random(64))};
    broken.seq = h.sender().next_seq();
    h.send(broken);
  }
  h.sender().queue(control(1, true));
  h.sender().flush(100000);
  check_counters(h);
}

// PSTRB: a write with any byte enable clear is refused with PSLVERR and changes nothing
CPN_TEST(flight_apb_strobes) {
  h.set_apb_gap_probability(0.5);
  const uint32_t good = ctrl_value(false, 7);
  h.reg_write(REG_CTRL, good);
  for (uint32_t strobe = 0; strobe < 0xF; ++strobe) {
    for (uint32_t address : {REG_CTRL, REG_IRQ_ENABLE, REG_PORT_CTRL}) {
      ApbTransfer write;
      write.address = address;
      write.write = true;
      write.data = address == REG_CTRL ? ctrl_value(false, 1 + static_cast<int>(h.random(16)))
                                       : static_cast<uint32_t>(h.random(1ull << 32)) | 1u;
      write.strobe = strobe;
      write.prot = static_cast<uint32_t>(h.random(8));
      ApbResult result = h.apb_access(write);
      h.check(result.error, "write of 0x%03x with PSTRB %x not answered with PSLVERR", address,
              strobe);
    }
    uint32_t ctrl = h.reg_read(REG_CTRL);
    h.check(ctrl == (good | 1u), "CTRL reads %08x after a write with PSTRB %x, expected %08x", ctrl,
            strobe, good | 1u);
    uint32_t enable = h.reg_read(REG_IRQ_ENABLE);
    h.check(enable == 0, "IRQ_ENABLE reads %08x after a write with PSTRB %x", enable, strobe);
    uint32_t port = h.reg_read(REG_PORT_CTRL);
    h.check(port == 0, "PORT_CTRL reads %08x after a write with PSTRB %x", port, strobe);
  }

  h.info("reads ignore PSTRB");
  for (uint32_t strobe = 1; strobe <= 0xF; ++strobe) {
    ApbResult id = h.apb_access({REG_ID, false, 0, strobe, 0});
    h.check(!id.error && id.data == h.cfg().idcode, "ID read with PSTRB %x: PSLVERR %d data %08x",
            strobe, id.error, id.data);
  }

  h.info("full strobes are taken");
  h.reg_write(REG_IRQ_ENABLE, 0x5);
  h.check(h.reg_read(REG_IRQ_ENABLE) == 0x5, "IRQ_ENABLE not written with PSTRB 0xF");
  h.reg_write(REG_CTRL, ctrl_value(false, 16));
  h.sender().queue(control(1, true));
  h.sender().flush(50000);
}

// PPROT is ignored: every value gives the same reads and writes
CPN_TEST(flight_apb_prot) {
  for (uint32_t prot = 0; prot < 8; ++prot) {
    ApbTransfer read;
    read.address = REG_ID;
    read.strobe = 0;
    read.prot = prot;
    ApbResult id = h.apb_access(read);
    h.check(!id.error && id.data == h.cfg().idcode, "ID with PPROT %u: error %d data %08x", prot,
            id.error, id.data);

    ApbTransfer write;
    write.address = REG_IRQ_ENABLE;
    write.write = true;
    write.data = prot;
    write.prot = prot;
    ApbResult written = h.apb_access(write);
    h.check(!written.error, "IRQ_ENABLE write with PPROT %u answered with PSLVERR", prot);
    read.address = REG_IRQ_ENABLE;
    read.prot = 7 - prot;
    ApbResult back = h.apb_access(read);
    h.check(!back.error && back.data == (prot & 0x7), "IRQ_ENABLE reads %08x after writing %u",
            back.data, prot);
  }
  h.reg_write(REG_IRQ_ENABLE, 0);
}

// Unlisted addresses answer PSLVERR with zero data; read-only registers ignore writes
CPN_TEST(flight_apb_errors) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  int unlisted = 0;
  for (uint32_t offset = 0; offset < 0x400; ++offset) {
    if (listed_offsets().count(offset)) continue;
    ++unlisted;
    uint32_t address = 4 * offset + static_cast<uint32_t>(h.random(4));
    RegResult read = h.reg_access(address, false, 0);
    h.check(read.error && read.data == 0, "read of unlisted 0x%03x: PSLVERR %d data %08x",
            address, read.error, read.data);
    RegResult write = h.reg_access(address, true, static_cast<uint32_t>(h.random(1ull << 32)));
    h.check(write.error, "write of unlisted 0x%03x not answered with PSLVERR", address);
  }
  h.info("%d unlisted offsets answered with PSLVERR", unlisted);

  h.info("write-only registers read as zero");
  RegResult data = h.reg_access(REG_MBX_IN_DATA, false, 0);
  h.check(!data.error && data.data == 0, "MBX_IN_DATA read: PSLVERR %d data %08x", data.error,
          data.data);
  RegResult ctrl = h.reg_access(REG_MBX_IN_CTRL, false, 0);
  h.check(!ctrl.error && ctrl.data == 0, "MBX_IN_CTRL read: PSLVERR %d data %08x", ctrl.error,
          ctrl.data);
  h.check((h.reg_read(REG_MBX_IN_STATUS) & 0x1FF) == 0, "a read of MBX_IN_DATA pushed a word");
}

// Writes to read-only registers change nothing and end with PSLVERR
CPN_TEST(flight_apb_read_only) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  const uint32_t seq_before = h.reg_read(REG_SEQ);
  for (uint32_t address : {REG_ID, REG_STATUS, REG_STICKY_LO, REG_STICKY_HI, REG_SEQ,
                           static_cast<uint32_t>(0x09 * 4), static_cast<uint32_t>(0x21 * 4),
                           static_cast<uint32_t>(0x22 * 4), static_cast<uint32_t>(0x23 * 4),
                           REG_MBX_IN_STATUS}) {
    RegResult write = h.reg_access(address, true, 0xFFFFFFFFu);
    h.check(write.error, "write of read-only 0x%03x not answered with PSLVERR", address);
  }
  h.check(h.reg_read(REG_ID) == h.cfg().idcode, "ID changed by a write");
  h.check(h.reg_read(REG_SEQ) == seq_before, "SEQ changed by a write");
  h.check(h.reg_read(REG_STICKY_LO) == 0, "STICKY_LO changed by a write");
  uint32_t status = h.reg_read(REG_STATUS);
  h.check((status & 1) == 1, "STATUS.REPAIR_READY clear after a write (%08x)", status);
}

// rst_n alone in the middle of traffic on both streams, then every port in the first cycle
// after the release
CPN_TEST(flight_reset_streams) {
  ScanSession scan(h);
  setup_network(scan, 10, true);
  scan.finish(100000);

  for (int round = 0; round < 4; ++round) {
    h.info("round %d: streaming with gaps, failing patterns fill the egress", round);
    h.set_egress_ready_probability(0.3);
    scan.add_patterns(30, 0.2, 0.0);
    scan.send_stream(0, TxPacket(), nullptr, 200);
    const uint64_t egress_before = h.egress_words();
    bool in_both = wait_for(
        h, [&] { return h.link().in_packet() && h.egress_words() > egress_before + 3; }, 100000);
    h.cycles(h.random(20));
    h.info("rst_n asserted for %d cycles%s", 2 + round, in_both ? "" : " (traffic not caught)");
    reset_and_reopen(h, scan, 2 + round);

    // Offer a word, an APB read and egress ready from the first cycle after the release
    h.set_egress_ready_probability(1.0);
    h.set_ingress_valid_probability(1.0);
    h.set_apb_gap_probability(0.0);
    const uint64_t release = h.cycle();
    const size_t first_record = h.records().size();
    if (round % 2) {
      // A sender that resumes in the middle of a packet is discarded up to TLAST
      std::vector<uint32_t> tail(3 + h.random(20));
      for (auto& word : tail) word = static_cast<uint32_t>(h.random(1ull << 32));
      h.send_words(tail, true);
    }
    setup_network(scan, 8, true);
    h.apb_start({REG_ID, false, 0, 0, static_cast<uint32_t>(h.random(8))});
    h.wait_until([&] { return !h.apb_busy(); }, 200, "the APB read started at the release");
    const ApbResult& id = h.apb_last();
    h.check(id.done && !id.error && id.data == h.cfg().idcode,
            "APB read of ID from the first cycle after rst_n: done %d error %d data %08x", id.done,
            id.error, id.data);
    h.wait_until([&] { return h.ingress_words_taken() > 0 && h.records().size() > first_record &&
                              h.records()[first_record].first_cycle != 0; },
                 1000, "the first packet after the release");
    const uint64_t first_take = h.records()[first_record].first_cycle;
    h.info("APB read from the release ended after %lu edges, first packet word taken after %lu",
           static_cast<unsigned long>(id.end_cycle - release),
           static_cast<unsigned long>(first_take - release));
    if (round % 2 == 0)
      h.check(first_take == release + 4,
              "first ingress word offered from the release taken at edge %lu, expected 4",
              static_cast<unsigned long>(first_take - release));
    h.set_ingress_valid_probability(0.85);
    h.set_apb_gap_probability(0.3);
    scan.add_patterns(8, 0.05, 0.0);
    scan.send_stream(0);
    h.sender().queue(control(1, true));
    scan.finish(300000);
  }
}

// rst_n alone during an APB transfer: PREADY stays low in reset, and the transfer ends after
// the release exactly once
CPN_TEST(flight_reset_apb) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  for (int round = 0; round < 6; ++round) {
    const bool in_access = round % 2 == 1;
    h.info("round %d: push to the mailbox, rst_n in the %s phase", round,
           in_access ? "access" : "setup");
    h.set_apb_gap_probability(0.0);
    h.apb_start({REG_MBX_IN_DATA, true, 0xC0DE0000u + static_cast<uint32_t>(round), 0xF, 0});
    if (in_access)
      h.wait_until([&] { return h.apb_in_access(); }, 100, "the access phase");
    h.set_rst_n(false);
    h.cycles(2 + h.random(4));
    h.sender().restart(0);
    h.set_rst_n(true);
    h.wait_until([&] { return !h.apb_busy(); }, 2000, "the interrupted transfer to end");
    const ApbResult& push = h.apb_last();
    h.info("transfer ended %s%s after %d wait states", push.done ? "" : "never ",
           push.error ? "with PSLVERR" : "", push.wait_states);
    uint32_t level = h.reg_read(REG_MBX_IN_STATUS) & 0x1FF;
    h.info("MBX_IN_STATUS.LEVEL %u after the reset", level);
    h.check(push.done && !push.error, "the push across rst_n ended %s",
            push.done ? "with PSLVERR" : "never");
    h.check(level == 1, "the push across rst_n was carried out %u times after the release", level);
    h.reg_write(REG_MBX_IN_CTRL, 2);
    h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  }

  h.info("a read of ID and a write of IRQ_ENABLE across rst_n");
  h.apb_start({REG_IRQ_ENABLE, true, 0x3, 0xF, 0});
  h.wait_until([&] { return h.apb_in_access(); }, 100, "the access phase");
  h.set_rst_n(false);
  h.cycles(3);
  h.sender().restart(0);
  h.set_rst_n(true);
  h.wait_until([&] { return !h.apb_busy(); }, 2000, "the interrupted write to end");
  h.check(!h.apb_last().error, "IRQ_ENABLE write across rst_n ended with PSLVERR");
  uint32_t enable = h.reg_read(REG_IRQ_ENABLE);
  h.check(enable == 0x3, "IRQ_ENABLE reads %08x after a write of 3 across rst_n", enable);

  h.info("a read of MBX_OUT_DATA across rst_n finds the mailbox empty");
  h.apb_start({REG_MBX_OUT_DATA, false, 0, 0, 0});
  h.set_rst_n(false);
  h.cycles(4);
  h.set_rst_n(true);
  h.wait_until([&] { return !h.apb_busy(); }, 2000, "the interrupted read to end");
  h.check(h.apb_last().done && h.apb_last().error && h.apb_last().data == 0,
          "MBX_OUT_DATA read across rst_n: PSLVERR %d data %08x", h.apb_last().error,
          h.apb_last().data);
  h.sender().queue(control(1, true));
  h.sender().flush(50000);
}

// Long TREADY stalls on the egress stream: every word is held stable with TLAST
CPN_TEST(flight_egress_stall) {
  ScanSession scan(h);
  setup_network(scan, 12, true);
  scan.finish(100000);
  for (double ready : {0.05, 0.5, 0.9}) {
    h.info("egress ready %.0f%% of cycles, failing patterns and acknowledged packets",
           100.0 * ready);
    h.set_egress_ready_probability(ready);
    scan.add_patterns(20, 0.1, 0.0);
    scan.send_stream(0, TxPacket(), [&](TxPacket& packet) { packet.ack_req = h.chance(0.5); }, 100);
    scan.finish(1000000);
  }
  h.info("%lu egress words, %lu ingress offers held by TREADY low",
         static_cast<unsigned long>(h.egress_words()),
         static_cast<unsigned long>(h.ingress_stalled_offers()));
  h.check(h.egress_words() > 500, "too few egress words to judge the stalls");
}

// Software paths through APB: status, interrupts, indirect repair read and the mailbox
CPN_TEST(flight_software) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  uint32_t status = h.reg_read(REG_STATUS);
  h.check(status & 1, "STATUS.REPAIR_READY clear after repair_ready (%08x)", status);

  h.info("uncorrectable packet: IRQ_STATUS, the pin under IRQ_ENABLE, and a clear");
  h.reg_write(REG_IRQ_STATUS, 0x7);
  h.reg_write(REG_IRQ_ENABLE, 0x0);
  TxPacket bad = control(1);
  bad.rs = true;
  bad.t = 2;
  bad.rs_errors_in_codeword = {5};
  h.sender().queue(bad);
  h.sender().flush(50000);
  h.cycles(10);
  uint32_t irq = h.reg_read(REG_IRQ_STATUS);
  h.check(irq & 2, "IRQ_STATUS.UNCORRECTABLE clear after an RS failure (%08x)", irq);
  h.check(!h.irq_uncorrectable(), "irq_uncorrectable high while disabled");
  h.reg_write(REG_IRQ_ENABLE, 0x2);
  h.cycles(4);
  h.check(h.irq_uncorrectable(), "irq_uncorrectable low while enabled and set");
  h.reg_write(REG_IRQ_STATUS, 0x2);
  h.cycles(4);
  h.check(!h.irq_uncorrectable(), "irq_uncorrectable high after IRQ_STATUS was cleared");
  h.check((h.reg_read(REG_IRQ_STATUS) & 2) == 0, "IRQ_STATUS.UNCORRECTABLE not cleared");

  h.info("SEQ follows the accepted packets");
  uint32_t seq = h.reg_read(REG_SEQ);
  h.check((seq & 0xFFFF) == h.link().expected_seq(), "SEQ port number %u, model %u", seq & 0xFFFF,
          h.link().expected_seq());

  h.info("REPAIR packet, then every word read back through REPAIR_SEL");
  std::vector<uint64_t> words(h.cfg().num_macros);
  TxPacket repair;
  repair.type = PKT_REPAIR;
  repair.ack_req = true;
  for (int m = 0; m < h.cfg().num_macros; ++m) {
    words[m] = h.random(1ull << 62);
    repair.payload.push_back(static_cast<uint32_t>(m));
    repair.payload.push_back(static_cast<uint32_t>(words[m]));
    repair.payload.push_back(static_cast<uint32_t>(words[m] >> 32));
    // Send at most 300 entries a packet
    if (repair.payload.size() == 900 || m + 1 == h.cfg().num_macros) {
      h.sender().queue(repair);
      repair.payload.clear();
    }
  }
  h.sender().flush(200000);
  h.wait_until([&] { return h.link().outstanding() == 0; }, 200000, "the ACK of every REPAIR");
  // The repair bus depth K, and the cycles after which a read has ended
  const int depth = h.cfg().num_macros <= 8 ? 0 : h.cfg().num_macros <= 64 ? 1 : 2;
  for (int m = 0; m < h.cfg().num_macros; ++m) {
    h.reg_write(0x20 * 4, static_cast<uint32_t>(m));
    h.cycles(8 + 2 * depth);
    uint32_t flags = h.reg_read(0x21 * 4);
    uint64_t word = h.reg_read(0x22 * 4) | static_cast<uint64_t>(h.reg_read(0x23 * 4)) << 32;
    h.check((flags & 0x3F) == 0x3, "REPAIR_FLAGS %08x for macro %d, expected DONE and MODIFIED",
            flags, m);
    h.check(word == words[m], "macro %d reads %016llx through REPAIR_SEL, REPAIR wrote %016llx", m,
            static_cast<unsigned long long>(word), static_cast<unsigned long long>(words[m]));
  }
  if (h.cfg().num_macros < 512) {
    const uint32_t missing = static_cast<uint32_t>(h.cfg().num_macros);
    h.reg_write(0x20 * 4, missing);
    uint32_t flags = h.reg_read(0x21 * 4);
    h.check((flags & 1) && ((flags >> 4) & 3) == 3, "REPAIR_FLAGS %08x for macro %u", flags,
            missing);
  }

  h.info("CONTROL through the mailbox, answered in the mailbox");
  Packet packet;
  packet.header.type = PKT_CONTROL;
  packet.header.ack_req = true;
  packet.payload = {1};
  packet.header.length = 1;
  h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "mailbox OFFER answered with an error");
  auto first = mailbox_receive(h);
  auto second = mailbox_receive(h);
  h.check(first && first->header.type == PKT_STATUS && first->header.rs && first->header.t == 16,
          "first mailbox response %s, expected STATUS with RS at t = 16",
          first ? first->describe().c_str() : "missing");
  h.check(second && second->header.type == PKT_ACK && decode_ack(*second).source == 1,
          "second mailbox response %s, expected ACK from the mailbox",
          second ? second->describe().c_str() : "missing");

  h.info("a mailbox packet with RS clear is dropped with RS_OFF");
  packet.header.seq = 1;
  h.check(mailbox_send(h, encode_packet(packet)), "mailbox OFFER answered with an error");
  auto error = mailbox_receive(h);
  if (error) {
    ErrorInfo info = decode_error(*error);
    h.check(error->header.type == PKT_ERROR && info.cause == CAUSE_RS_OFF && info.source == 1,
            "mailbox response %s, expected ERROR RS_OFF", error->describe().c_str());
  }
  h.reg_write(REG_IRQ_ENABLE, 0);
}

// Every port fault of both builds at random, with gaps on both streams and register reads
// between the packets
CPN_TEST(flight_fault_mix) {
  ScanSession scan(h);
  setup_network(scan, 10, true);
  scan.finish(100000);
  clear_counters(h);
  h.set_egress_ready_probability(0.6);
  auto mutate = [&](TxPacket& packet) {
    packet.ack_req = h.chance(0.2);
    packet.rs = true;
    packet.t = 1 + static_cast<int>(h.random(16));
    const int words = port_words(static_cast<int>(packet.payload.size()), packet.t);
    switch (h.random(12)) {
      case 0:
        packet.flip_header_bits = {static_cast<int>(h.random(64))};
        break;
      case 1:
        packet.flip_body_bits = {static_cast<int>(h.random(32 * (packet.payload.size() + 1)))};
        break;
      case 2:
        packet.seq_error = 1 + static_cast<int>(h.random(50));
        break;
      case 3:
        packet.rs_errors_per_codeword = packet.t + 1 + static_cast<int>(h.random(3));
        break;
      case 4:
        packet.truncate_words = 1 + static_cast<int>(h.random(words - 1));
        break;
      case 5:
        packet.extra_words = 1 + static_cast<int>(h.random(8));
        break;
      case 6:
        packet.keep_partial_words = {static_cast<int>(h.random(words))};
        break;
      case 7:
        packet.rs_clear = true;
        break;
      case 8:
        // Two faults in one packet, decided by the order of causes
        packet.keep_partial_words = {static_cast<int>(h.random(words))};
        packet.truncate_words = 2 + static_cast<int>(h.random(words - 2));
        if (h.chance(0.5)) packet.rs_errors_per_codeword = packet.t + 1;
        break;
      default:
        packet.rs_errors_per_codeword = static_cast<int>(h.random(packet.t + 1));
        break;
    }
  };
  for (int burst = 0; burst < 30; ++burst) {
    scan.add_patterns(4, 0.01, 0.05);
    scan.send_stream(0, TxPacket(), mutate, 40);
    if (burst % 3 == 1) h.sender().queue(control(1, h.chance(0.5)));
    uint32_t id = h.reg_read(REG_ID);
    h.check(id == h.cfg().idcode, "ID reads %08x while packets flow", id);
    h.reg_read(REG_STATUS);
  }
  scan.finish(3000000);
  h.set_egress_ready_probability(0.85);
  check_counters(h);
  h.info("%lu header failures, %lu drops, %d rewinds, %lu shifts checked",
         static_cast<unsigned long>(h.link().header_failures()),
         static_cast<unsigned long>(h.link().dropped_count()), h.sender().rewinds(),
         static_cast<unsigned long>(h.scan().shifts_seen()));
}

// PORT_CTRL.ABORT with a response on offer and a sender stopped in a packet: the master
// sends the held word and the closing words of the cut response and then nothing until the
// clear, the slave takes every word from the second cycle after the write, and both
// streams resume whole after the clear
CPN_TEST(port_abort_responses) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  h.reg_write(REG_ERR_BASE + 4 * CAUSE_ABORTED, 0);

  for (int round = 0; round < 3; ++round) {
    h.info("round %d: responses held by TREADY low, a STREAM cut after its header", round);
    h.set_egress_ready_probability(0.0);
    for (int i = 0; i < 3; ++i) h.sender().queue(control(1, true));
    h.sender().flush(50000);
    scan.add_patterns(2, 0.0, 0.0);
    TxPacket whole;
    whole.type = PKT_STREAM;
    whole.payload = scan.stream;
    scan.stream.clear();
    whole.seq = h.sender().next_seq();
    TxPacket cut = whole;
    cut.truncate_words = 3 + static_cast<int>(h.random(4));
    cut.no_tlast = true;
    h.send(cut);
    h.wait_ingress_idle(10000);
    h.wait_until([&] { return h.out_valid(); }, 10000, "a response on offer");

    // Count the cycles after the write in which each port still moved
    uint64_t after = 0, valid_late = 0, ready_late = 0, quiet = 0;
    bool watching = false;
    h.on_cycle([&] {
      if (!watching) return;
      ++after;
      quiet = h.out_valid() ? 0 : quiet + 1;
      if (h.out_valid()) ++valid_late;
      if (after >= 2 && !h.in_ready()) ++ready_late;
    });
    h.reg_write(REG_PORT_CTRL, 1);
    watching = true;
    h.forget_responses();
    h.set_egress_ready_probability(0.5);
    h.send_words(std::vector<uint32_t>(20 + h.random(30), 0xC5C5C5C5u));
    h.wait_ingress_idle(20000);

    // The held word and the closing words leave first, then no response starts until the
    // clear; the egress receiver of the model checks each of those words
    h.wait_until([&] { return quiet >= 200; }, 40000, "the held word and the closing words");
    valid_late = 0;
    h.cycles(300);
    watching = false;
    h.check(valid_late == 0, "m_axis_tvalid high in %lu cycles once the cut response closed",
            static_cast<unsigned long>(valid_late));
    h.check(ready_late == 0, "s_axis_tready low in %lu cycles from the second after the write",
            static_cast<unsigned long>(ready_late));

    h.info("ABORT cleared: ERROR ABORTED, then the packet resent whole");
    h.reg_write(REG_PORT_CTRL, 0);
    h.sender().queue(whole);
    h.sender().queue(control(1, true));
    h.sender().flush(100000);
    h.wait_until([&] { return h.scan().idle() && h.link().outstanding() == 0; }, 100000,
                 "the resent patterns and every response");
  }
  uint32_t aborted = h.reg_read(REG_ERR_BASE + 4 * CAUSE_ABORTED);
  h.check(aborted == 3, "ERR_ABORTED reads %u after three aborts", aborted);
}

// Acknowledged CONTROL packets with RS at random t while the egress stream is held, then
// released: every STATUS and ACK arrives, and nothing is dropped at the framer
CPN_TEST(flight_held_responses) {
  for (int round = 0; round < 8; ++round) {
    const int packets = 2 + static_cast<int>(h.random(12));
    h.info("round %d: %d acknowledged CONTROL packets with egress held", round, packets);
    h.set_egress_ready_probability(0.0);
    for (int i = 0; i < packets; ++i) {
      TxPacket packet = control(1, true);
      packet.rs = true;
      packet.t = 1 + static_cast<int>(h.random(16));
      h.sender().queue(packet);
    }
    h.sender().flush(50000);
    h.cycles(200 + h.random(800));
    h.set_egress_ready_probability(h.chance(0.5) ? 1.0 : 0.3);
    h.wait_until([&] { return h.link().outstanding() == 0; }, 100000, "every response");
  }
}

// Short RS codewords back to back, then a sender that stops a few words into a packet.
// The decoder can stall on the short codewords while the framer's input runs dry.
CPN_TEST(flight_decoder_stall_cut) {
  ScanSession scan(h);
  setup_network(scan, 8, true);
  scan.finish(100000);
  for (int round = 0; round < 40; ++round) {
    const int controls = 1 + static_cast<int>(h.random(4));
    const int cut_t = 1 + static_cast<int>(h.random(16));
    const int cut_words = 3 + static_cast<int>(h.random(4));
    h.info("round %d: %d short CONTROL packets, then a STREAM at t = %d cut after %d words",
           round, controls, cut_t, cut_words);
    h.set_egress_ready_probability(h.chance(0.5) ? 0.0 : 0.85);
    h.set_ingress_valid_probability(h.chance(0.3) ? 1.0 : 0.85);
    for (int i = 0; i < controls; ++i) {
      TxPacket packet = control(1, true);
      packet.rs = true;
      packet.t = 1 + static_cast<int>(h.random(16));
      h.sender().queue(packet);
    }
    h.sender().flush(50000);
    h.cycles(h.random(60));
    scan.add_patterns(2, 0.0, 0.0);
    TxPacket whole;
    whole.type = PKT_STREAM;
    whole.rs = true;
    whole.t = cut_t;
    whole.payload = scan.stream;
    scan.stream.clear();
    whole.seq = h.sender().next_seq();
    TxPacket cut = whole;
    cut.truncate_words = cut_words;
    cut.no_tlast = true;
    h.send(cut);
    h.wait_ingress_idle(10000);
    h.cycles(100);

    // Drain the cut packet with ABORT, then resend it whole
    h.reg_write(REG_PORT_CTRL, 1);
    h.forget_responses();
    h.cycles(200);
    h.reg_write(REG_PORT_CTRL, 0);
    h.set_egress_ready_probability(1.0);
    h.sender().queue(whole);
    h.sender().queue(control(1, true));
    h.sender().flush(100000);
    h.wait_until([&] { return h.scan().idle() && h.link().outstanding() == 0; }, 100000,
                 "the resent patterns and every response");
  }
}

// Short codewords back to back at t = 16: the decoder takes one every 2t + 2 = 34 cycles,
// which is the one case where s_axis_tready falls with room in the packet buffer
CPN_TEST(flight_short_codewords) {
  h.set_ingress_valid_probability(1.0);
  const int packets = 40;
  const size_t first_record = h.records().size();
  for (int i = 0; i < packets; ++i) {
    TxPacket packet = control(0);
    packet.rs = true;
    packet.t = 16;
    h.sender().queue(packet);
  }
  h.sender().flush(100000);
  const TxRecord& first = h.records()[first_record];
  const TxRecord& last = h.records().back();
  const double per_packet =
      static_cast<double>(last.last_cycle - first.first_cycle + 1) / packets;
  h.info("%d CONTROL packets of 12 port words at t = 16 took %.1f cycles each", packets,
         per_packet);
  h.check(per_packet <= 34.0 + 1.0, "%.1f cycles a packet, the decoder takes one every 34",
          per_packet);
  h.check(h.sender().rewinds() == 0, "short codewords were dropped");
}

// A REPAIR_FLAGS read whose access phase starts 8 + 2K cycles after the cycle in which
// PREADY ended the REPAIR_SEL write sees DONE
CPN_TEST(flight_repair_read_bound) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  const int depth = h.cfg().num_macros <= 8 ? 0 : h.cfg().num_macros <= 64 ? 1 : 2;
  h.set_apb_gap_probability(0.0);
  for (int round = 0; round < 20; ++round) {
    const uint32_t macro = static_cast<uint32_t>(h.random(h.cfg().num_macros));
    h.apb_access({0x20 * 4, true, macro, 0xF, 0});
    // The setup phase follows 6 + 2K cycles on, the access phase one cycle later
    h.cycles(6 + 2 * depth);
    ApbResult flags = h.apb_access({0x21 * 4, false, 0, 0, 0});
    h.check(!flags.error && (flags.data & 1) && !(flags.data & 8),
            "REPAIR_FLAGS %08x at the bound for macro %u, expected DONE", flags.data, macro);
  }
}
