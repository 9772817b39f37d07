// Top-level tests of the coverage holes: resets, the TAP and backpressure

#include <set>

#include "../model/mem/cpn_mem_bench.h"
#include "../model/mem/cpn_mem_model.h"
#include "../model/mem/cpn_otp_model.h"
#include "top_util.h"

namespace cpn {

namespace {

using mem::MemBench;
using mem::OtpModel;
using mem::RbOp;
using mem::RepairState;

// A valid repair word for one macro: one spare column on a random IO, and a spare row
// where the macro has one
uint64_t random_word(Harness& h, const RepairGeom& g) {
  uint64_t word = (1ull << 8) | h.random(g.width);
  if (g.spare_rows > 0) word |= (1ull << 48) | (h.random(g.depth / g.col_mux) << 36);
  return word;
}

// The REG_ACCESS scan of a read request of one address
uint64_t reg_read_request(uint32_t address) {
  return (static_cast<uint64_t>(address & 0xFFF) << 32) | (1ull << 45);
}

// One REG_ACCESS capture through the TAP, already in REG_ACCESS, with an optional request
RegResult tap_capture(Harness& h, bool request, uint32_t address) {
  uint64_t shifted = request ? reg_read_request(address) : 0;
  h.tap().shift_dr(TapDriver::to_bits(shifted, TAP_REG_ACCESS_BITS));
  h.tap().run_idle(4);
  h.tap_wait();
  std::vector<bool> samples = h.tap().take_samples();
  return reg_access_result(TapDriver::from_bits(samples, 0, TAP_REG_ACCESS_BITS));
}

// Captures until a result is reported, at most tries times
RegResult tap_poll(Harness& h, int tries) {
  RegResult result;
  for (int attempt = 0; attempt < tries && !result.done; ++attempt) {
    h.tap().run_idle(4);
    result = tap_capture(h, false, 0);
  }
  return result;
}

}  // namespace

// The TAP after each of its resets. An access in the first TCK cycle after trst_n, a
// result kept through Test-Logic-Reset reached with TMS, and a queued result that
// trst_n discards.
CPN_TEST(cover_tap_resets) {
  if (!h.check(!h.flight(), "the TAP exists in the ground build only")) return;
  h.set_watchdog(400000);

  h.info("trst_n, then Run-Test/Idle from the first TCK edge after the release");
  h.trst_pulse(6);
  h.tap().run_idle(2);
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();
  RegResult first = tap_capture(h, true, REG_ID);
  h.check(!first.done && !first.lost, "capture after trst_n: done %d lost %d, nothing queued",
          first.done, first.lost);
  RegResult id = tap_poll(h, 20);
  h.check(id.done && !id.error && id.data == h.cfg().idcode && !id.lost,
          "ID through REG_ACCESS after trst_n: done %d error %d data %08x lost %d", id.done,
          id.error, id.data, id.lost);

  h.info("a result kept through Test-Logic-Reset reached with TMS");
  tap_capture(h, true, REG_SEQ);
  h.tap().run_idle(8);
  h.tap().reset_to_idle();
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();
  RegResult kept = tap_poll(h, 20);
  h.check(kept.done && !kept.error && kept.data == 0 && !kept.lost,
          "SEQ result after Test-Logic-Reset: done %d error %d data %08x lost %d", kept.done,
          kept.error, kept.data, kept.lost);
  RegResult empty = tap_capture(h, false, 0);
  h.check(!empty.done, "no further result after the kept one");

  h.info("trst_n alone with a result queued");
  tap_capture(h, true, REG_ID);
  h.tap().run_idle(8);
  h.tap_wait();
  h.trst_pulse(4);
  h.tap().run_idle(1);
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();
  RegResult after = tap_capture(h, false, 0);
  h.check(!after.done && !after.lost, "capture after trst_n: done %d lost %d, result discarded",
          after.done, after.lost);

  h.info("the register file answers normally afterwards");
  h.trst_pulse(4);
  h.tap().reset_to_idle();
  uint32_t value = h.reg_read(REG_ID);
  h.check(value == h.cfg().idcode, "ID %08x", value);
}

// rst_n in the middle of the boot load and after it. The loader starts again from OTP word
// 0, repair_ready stays low until the new load ends, and the words are the image's.
CPN_TEST(cover_boot_reset) {
  MemBench bench(h);
  h.set_watchdog(400000);
  std::vector<uint32_t> requests;
  OtpModel::instance().on_request = [&](uint32_t addr) { requests.push_back(addr); };

  for (int round = 0; round < 4; ++round) {
    std::vector<uint64_t> image(bench.macros());
    for (int m = 0; m < bench.macros(); ++m) image[m] = random_word(h, bench.geom(m));

    h.info("round %d: rst_n part way through the boot load", round);
    bench.reset_with_image(image);
    h.cycles(10 + h.random(30 + 30 * round));
    h.check(!h.repair_ready(), "repair_ready low before the load can have ended");
    uint64_t release = bench.reset_with_image(image);
    requests.clear();
    bool ready = h.wait_until([&] { return h.repair_ready(); }, 40000, "repair_ready");
    if (!ready) return;
    h.check(!requests.empty() && requests.front() == 0, "the new load starts from OTP word 0");
    std::set<uint32_t> read(requests.begin(), requests.end());
    h.check(read.size() == OtpModel::instance().image().size(),
            "the new load read all %zu image words before repair_ready (%zu read)",
            OtpModel::instance().image().size(), read.size());
    h.info("repair_ready %llu cycles after the release",
           static_cast<unsigned long long>(h.cycle() - release));
    for (int m = 0; m < bench.macros(); ++m)
      bench.state(m).apply(bench.geom(m), RbOp::kLoad, image[m], 0);
    bench.check_repair_words("after a reset in the boot load");
    uint32_t status = h.reg_read(REG_STATUS);
    h.check(((status >> 1) & 3) == 1, "STATUS %08x: boot image clean", status);

    h.info("round %d: rst_n after the image was applied", round);
    bench.reset_with_image({});
    h.check(h.wait_until([&] { return h.repair_ready(); }, 40000, "repair_ready"),
            "zero image loaded");
    bench.check_repair_words("after a reset with a zero image");
  }
  OtpModel::instance().on_request = nullptr;
}

// Responses held at a stopped egress while packets keep arriving: every queue on the
// response path fills, nothing is lost, and every response matches the model once the
// egress runs again
CPN_TEST(cover_egress_stall_burst) {
  ScanSession scan(h);
  h.set_watchdog(3000000);
  setup_network(scan, 6, true);
  scan.finish(200000);

  for (int round = 0; round < 3; ++round) {
    h.info("round %d: egress stopped, short packets with ACKs, errors and status requests",
           round);
    h.set_egress_ready_probability(0.0);
    scan.add_patterns(12, 0.05, 0.0);
    scan.send_stream(2, TxPacket(), [&](TxPacket& packet) {
      packet.ack_req = true;
      if (h.chance(0.1)) packet.flip_body_bits = {0};
    });
    for (int i = 0; i < 24; ++i) {
      TxPacket packet = control(h.chance(0.5) ? 1 : 0, true);
      if (i % 6 == 0) packet.flip_body_bits = {3};
      h.sender().queue(packet);
    }
    h.cycles(6000 + h.random(4000));
    h.info("round %d: egress released", round);
    h.set_egress_ready_probability(round == 1 ? 0.3 : 1.0);
    h.check(scan.finish(1500000), "every packet applied and every pattern checked");
    h.set_egress_ready_probability(1.0);
  }
  h.check(h.link().outstanding() == 0, "no response outstanding: %s",
          h.link().outstanding_text().c_str());
}

// Corner case: TCK stopped in the middle of a REG_ACCESS shift and TRST_N asserted while
// the test port streams. The partly shifted request is never carried out, and every
// scan bit still reaches its core.
CPN_TEST(cover_tck_stop_trst) {
  if (!h.check(!h.flight(), "the TAP exists in the ground build only")) return;
  ScanSession scan(h);
  h.set_watchdog(3000000);
  setup_network(scan, 10, true);
  scan.add_patterns(300, 0.01, 0.0);
  h.set_ingress_valid_probability(0.6);
  scan.send_stream(0);
  h.cycles(200);

  h.info("REG_ACCESS write of CTRL stopped in Shift-DR, then trst_n with TCK stopped");
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  uint64_t request = ctrl_value(true, 3) | (static_cast<uint64_t>(REG_CTRL) << 32) |
                     (1ull << 44) | (1ull << 45);
  h.tap().shift_dr(TapDriver::to_bits(request, TAP_REG_ACCESS_BITS));
  h.cycles(8 * 24);
  h.set_tck_running(false);
  h.cycles(120);
  uint64_t words_before = h.ingress_words_taken();
  h.trst_pulse(4);
  h.cycles(120);
  uint64_t words_during = h.ingress_words_taken() - words_before;
  h.check(words_during > 0, "the port took %llu words around the TRST_N pulse",
          static_cast<unsigned long long>(words_during));
  h.set_tck_running(true);
  h.tap().clear();
  h.tap().reset_to_idle();
  h.tap_wait();

  h.info("the partly shifted write was not carried out");
  uint32_t ctrl = h.reg_read(REG_CTRL);
  h.check(ctrl == ctrl_value(false, 16), "CTRL %08x, the reset value expected", ctrl);
  h.check(scan.finish(2000000), "every pattern of the stream checked");
  h.set_ingress_valid_probability(1.0);
}

// REG_ACCESS scans chained from Update-DR straight to the next Capture-DR, so a capture
// can come before the result of the request just before it. Every result comes back
// once, unchanged and in request order, and none is lost.
CPN_TEST(cover_tap_back_to_back) {
  if (!h.check(!h.flight(), "the TAP exists in the ground build only")) return;
  h.set_watchdog(400000);
  h.tap().reset_to_idle();
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();

  const std::vector<uint32_t> addresses = {REG_ID, REG_CTRL, REG_ID, REG_CTRL, REG_ID, REG_CTRL};
  std::vector<uint32_t> expected;
  std::vector<std::vector<bool>> scans;
  for (uint32_t address : addresses) {
    expected.push_back(address == REG_ID ? h.cfg().idcode : ctrl_value(false, 16));
    scans.push_back(TapDriver::to_bits(reg_read_request(address), TAP_REG_ACCESS_BITS));
  }

  h.info("%zu read requests in chained scans", scans.size());
  h.tap().shift_dr_chain(scans);
  h.tap_wait();
  std::vector<bool> samples = h.tap().take_samples();
  std::vector<RegResult> results;
  int misses = 0;
  for (size_t scan = 0; scan < scans.size(); ++scan) {
    RegResult result = reg_access_result(
        TapDriver::from_bits(samples, scan * TAP_REG_ACCESS_BITS, TAP_REG_ACCESS_BITS));
    h.check(!result.lost && result.zero_bits == 0, "scan %zu: lost %d, zero bits %llx", scan,
            result.lost, static_cast<unsigned long long>(result.zero_bits));
    if (result.done) results.push_back(result);
    else ++misses;
  }
  h.info("%zu results taken in the chained scans, %d captures found none", results.size(),
         misses);

  h.info("the remaining results by polling");
  while (results.size() < expected.size()) {
    RegResult result = tap_poll(h, 20);
    if (!h.check(result.done, "result %zu never arrived", results.size())) return;
    h.check(!result.lost, "result %zu reports lost", results.size());
    results.push_back(result);
  }
  RegResult extra = tap_capture(h, false, 0);
  h.check(!extra.done, "no result beyond the %zu requests", expected.size());
  for (size_t i = 0; i < expected.size(); ++i) {
    h.check(!results[i].error && results[i].data == expected[i],
            "result %zu: error %d data %08x, expected %08x", i, results[i].error, results[i].data,
            expected[i]);
  }
}

// A TAP request whose Update-DR finds the clk side in reset is dropped, and the next
// capture shows lost
CPN_TEST(cover_tap_request_in_reset) {
  if (!h.check(!h.flight(), "the TAP exists in the ground build only")) return;
  h.set_watchdog(400000);
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();

  h.info("request shifted in while rst_n is low");
  h.set_rst_n(false);
  h.cycles(4);
  tap_capture(h, true, REG_CTRL);
  uint64_t write = ctrl_value(true, 5) | (static_cast<uint64_t>(REG_CTRL) << 32) |
                   (1ull << 44) | (1ull << 45);
  h.tap().shift_dr(TapDriver::to_bits(write, TAP_REG_ACCESS_BITS));
  h.tap().run_idle(2);
  h.tap_wait();
  h.tap().take_samples();
  h.set_rst_n(true);
  h.cycles(40);

  RegResult result = tap_capture(h, false, 0);
  h.check(result.lost && !result.done, "capture after the release: lost %d done %d",
          result.lost, result.done);
  uint32_t ctrl = h.reg_read(REG_CTRL);
  h.check(ctrl == ctrl_value(false, 16), "CTRL %08x, the write in reset not carried out", ctrl);

  h.info("rst_n alone with a result waiting in the result FIFO");
  h.tap().shift_dr(TapDriver::to_bits((static_cast<uint64_t>(REG_ID) << 32) | (1ull << 45),
                                      TAP_REG_ACCESS_BITS));
  h.tap().run_idle(8);
  h.tap_wait();
  h.tap().take_samples();
  h.reset(4);
  RegResult after = tap_capture(h, false, 0);
  h.check(after.lost && !after.done, "capture after rst_n: lost %d done %d", after.lost,
          after.done);
  uint32_t id = h.reg_read(REG_ID);
  h.check(id == h.cfg().idcode, "ID %08x after rst_n", id);
}

// Corner case: the active set changes between patterns, with chains one bit apart, and
// every bit checked by the model
CPN_TEST(cover_active_set_change) {
  ScanSession scan(h);
  h.set_watchdog(2000000);
  const int nodes = h.cfg().num_nodes;
  const int base = 5 + static_cast<int>(h.random(20));
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, base + (k % 2));
  const int channels = std::min(h.cfg().channels, 4);

  for (int set = 0; set < 6; ++set) {
    std::vector<std::pair<int, NodeConfig>> records;
    int offset = 0;
    for (int k = 0; k < nodes; ++k) {
      bool active = ((set + k) % 3) != 0 || k == set % nodes;
      if (!active) continue;
      NodeConfig record = ScanSession::node(channels, offset, base + (k % 2),
                                            1 + static_cast<int>(h.random(16)), true);
      offset += record.slot_bits();
      records.push_back({k, record});
    }
    h.info("set %d: %zu active hosts, chains of %d and %d bits", set, records.size(), base,
           base + 1);
    scan.configure(base + 1, offset, records, true, true);
    scan.add_patterns(3, 0.05, 0.1);
    scan.send_stream(0);
  }
  h.check(scan.finish(1500000), "every pattern of every set checked");
}

// A clearing write that meets the event it clears. A CRC drop is sent, and the write
// that clears ERR_CRC, or IRQ_STATUS.UNCORRECTABLE, is moved one cycle later each time.
// A clear in the cycle of the error or before it leaves the count at one and the bit set,
// and a clear after it leaves zero, so the readings must switch from one to zero exactly
// once as the write moves later.
CPN_TEST(cover_clear_meets_event) {
  if (!h.check(h.flight(), "APB places a write at a chosen cycle, flight build only")) return;
  h.set_watchdog(2000000);
  h.set_apb_gap_probability(0.0);
  h.set_flight_rs_t(16);
  const uint32_t err_crc = REG_ERR_BASE + CAUSE_CRC * 4;
  const uint32_t irq_bit = 1u << 1;

  for (int target = 0; target < 2; ++target) {
    const char* name = target == 0 ? "ERR_CRC" : "IRQ_STATUS.UNCORRECTABLE";
    std::vector<int> readings;
    for (int delay = 0; delay < 140; ++delay) {
      h.reg_write(err_crc, 0);
      h.reg_write(REG_IRQ_STATUS, irq_bit);
      TxPacket packet = control(0);
      packet.flip_body_bits = {5};
      h.send(packet);
      if (!h.wait_ingress_idle(2000)) return;
      h.cycles(delay);
      if (target == 0) h.reg_write(err_crc, 0);
      else h.reg_write(REG_IRQ_STATUS, irq_bit);
      std::optional<ErrorInfo> error = h.wait_error(4000);
      if (!h.check(error.has_value() && error->cause == CAUSE_CRC, "ERROR CRC for delay %d",
                   delay))
        return;
      h.cycles(20);
      uint32_t value = target == 0 ? h.reg_read(err_crc) : (h.reg_read(REG_IRQ_STATUS) & irq_bit) != 0;
      if (!h.check(value <= 1, "%s reads %u after one error", name, value)) return;
      readings.push_back(static_cast<int>(value));
    }
    int switches = 0;
    for (size_t i = 1; i < readings.size(); ++i) {
      h.check(readings[i] <= readings[i - 1], "%s rose from %d to %d as the clear moved later",
              name, readings[i - 1], readings[i]);
      if (readings[i] != readings[i - 1]) ++switches;
    }
    h.check(readings.front() == 1 && readings.back() == 0 && switches == 1,
            "%s: the reading switches from one to zero once (first %d, last %d, %d switches)",
            name, readings.front(), readings.back(), switches);
  }
  h.reg_write(err_crc, 0);
  h.reg_write(REG_IRQ_STATUS, irq_bit);
}

// A REPAIR_SEL write while the read it started is under way is refused and changes
// nothing. Before repair_ready the read waits for the end of the boot load.
CPN_TEST(cover_repair_sel_busy) {
  if (!h.check(h.flight(), "APB reaches the registers within the boot load, flight build only"))
    return;
  h.set_watchdog(400000);
  h.set_apb_gap_probability(0.0);
  const uint32_t repair_sel = 0x20 * 4;
  const uint32_t repair_flags = 0x21 * 4;
  h.reset(4);
  h.check(!h.repair_ready(), "the boot load runs");
  const uint32_t first = h.cfg().num_macros - 1;
  RegResult start = h.reg_access(repair_sel, true, first);
  h.check(!start.error, "REPAIR_SEL write answered with an error");
  RegResult again = h.reg_access(repair_sel, true, 0);
  h.check(again.error, "second REPAIR_SEL write while BUSY not answered with an error");
  uint32_t flags = h.reg_read(repair_flags);
  h.check((flags & 0x9) == 0x8, "REPAIR_FLAGS %08x: BUSY without DONE before repair_ready", flags);
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  h.cycles(40);
  flags = h.reg_read(repair_flags);
  h.check((flags & 0x9) == 0x1 && ((flags >> 4) & 3) == 0, "REPAIR_FLAGS %08x: DONE, status OK",
          flags);
  uint32_t selected = h.reg_read(repair_sel);
  h.check(selected == first, "REPAIR_SEL reads %u, the macro of the read started", selected);
}

// REPAIR and MBIST ACKs held at a stopped egress. Each writer takes its next packet once
// the ACK of the one before is handed on, so their ACK queues fill. Every ACK arrives
// once the egress runs, and every word is written in packet order.
CPN_TEST(cover_ack_queues_full) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.check(bench.boot(), "boot load ends");

  h.info("REPAIR packets with ACK requests at a stopped egress");
  h.set_egress_ready_probability(0.0);
  std::vector<std::pair<uint32_t, std::pair<int, uint64_t>>> repairs;
  for (int i = 0; i < 12; ++i) {
    int macro = static_cast<int>(h.random(bench.macros()));
    uint64_t word = random_word(h, bench.geom(macro));
    TxPacket packet;
    packet.type = PKT_REPAIR;
    packet.payload = mem::repair_payload({{macro, word}});
    packet.ack_req = true;
    repairs.push_back({h.sender().queue(packet), {macro, word}});
  }
  h.cycles(3000);
  h.set_egress_ready_probability(1.0);
  for (const auto& [seq, entry] : repairs) {
    std::optional<AckInfo> ack = h.wait_ack(seq, 20000);
    if (!h.check(ack.has_value(), "ACK of REPAIR seq %u", seq)) return;
    bench.state(entry.first).apply(bench.geom(entry.first), RbOp::kWrite, entry.second, 0);
  }
  bench.check_repair_words("after the REPAIR packets held at the egress");

  h.info("MBIST packets that only load a program, at a stopped egress");
  h.set_egress_ready_probability(0.0);
  std::vector<uint32_t> loads;
  for (int i = 0; i < 10; ++i) {
    mem::MbistCommand command;
    command.engine_mask = 0;
    command.load = true;
    command.program = mem::MarchProgram::march_c_minus(static_cast<int>(h.random(4)), h.chance(0.5));
    loads.push_back(bench.send_mbist(command, true));
  }
  h.cycles(3000);
  h.set_egress_ready_probability(1.0);
  for (uint32_t seq : loads) {
    std::optional<AckInfo> ack = h.wait_ack(seq, 20000);
    if (!h.check(ack.has_value(), "ACK of the MBIST load seq %u", seq)) return;
  }
  h.check(h.reg_read(0x09 * 4) == 0, "no engine started by a load without engines");
  h.check(h.sender().flush(100000), "every packet accepted");
}

// Responses to a full outgoing mailbox are dropped whole and set OVERFLOW. Those already
// stored are kept, and every dropped response uses its sequence number.
CPN_TEST(cover_mailbox_overflow) {
  if (!h.check(h.flight(), "APB fills the mailbox quickly, flight build only")) return;
  h.set_watchdog(2000000);
  const int requests = 40;
  for (int i = 0; i < requests; ++i) {
    Packet packet;
    packet.header.type = PKT_CONTROL;
    packet.header.seq = static_cast<uint32_t>(i);
    packet.header.length = 1;
    packet.payload = {1};
    if (!h.check(mailbox_send(h, mailbox_packet_words(h, packet)), "OFFER of request %d", i))
      return;
    int polls = 0;
    while ((h.reg_read(REG_MBX_IN_STATUS) & (1u << 16)) != 0 && polls < 2000) ++polls;
    if (!h.check(polls < 2000, "the framer took mailbox packet %d", i)) return;
  }
  h.cycles(2000);
  uint32_t out = h.reg_read(REG_MBX_OUT_STATUS);
  uint32_t stored = (out >> 16) & 0xFF;
  h.info("MBX_OUT_STATUS %08x after %d status requests", out, requests);
  h.check(out >> 31, "OVERFLOW set after %d responses", requests);
  h.check(stored > 0 && stored < static_cast<uint32_t>(requests), "%u responses stored", stored);
  h.check((h.reg_read(REG_STATUS) >> 5) & 1, "STATUS.MBX_OVERFLOW set");

  for (uint32_t k = 0; k < stored; ++k) {
    std::optional<RxPacket> response = mailbox_receive(h);
    if (!h.check(response.has_value(), "stored response %u", k)) return;
    h.check(response->header.type == PKT_STATUS && response->crc_good &&
                response->header.seq == k && response->payload.size() == 4,
            "response %u: type %d seq %u, %zu words", k, response->header.type,
            response->header.seq, response->payload.size());
    if (response->payload.size() == 4)
      h.check((response->payload[3] >> 16) == k + 1, "STATUS %u shows mailbox expected %u", k,
              response->payload[3] >> 16);
  }
  h.check(((h.reg_read(REG_MBX_OUT_STATUS) >> 16) & 0xFF) == 0, "mailbox drained");

  h.info("the next response carries the number after every dropped one");
  Packet packet;
  packet.header.type = PKT_CONTROL;
  packet.header.seq = requests;
  packet.header.length = 1;
  packet.payload = {1};
  mailbox_send(h, mailbox_packet_words(h, packet));
  std::optional<RxPacket> next = mailbox_receive(h);
  h.check(next.has_value() && next->header.seq == static_cast<uint32_t>(requests),
          "response sequence number %u after %d responses",
          next.has_value() ? next->header.seq : 0u, requests);
  h.reg_write(REG_MBX_OUT_STATUS, 1u << 31);
  h.check((h.reg_read(REG_MBX_OUT_STATUS) >> 31) == 0, "OVERFLOW cleared by writing one");
}

// A mailbox packet with a failing header is discarded to its last word, and the next
// good header of the mailbox brings ERROR HEADER with the count of discarded words
CPN_TEST(cover_mailbox_bad_header) {
  if (!h.check(h.flight(), "APB reaches the mailbox quickly, flight build only")) return;
  h.set_watchdog(400000);
  const uint32_t err_header = REG_ERR_BASE + CAUSE_HEADER * 4;
  h.reg_write(err_header, 0);

  Packet request;
  request.header.type = PKT_CONTROL;
  request.header.seq = 0;
  request.header.length = 1;
  request.payload = {1};
  std::vector<uint32_t> bad = mailbox_packet_words(h, request);
  bad[0] ^= 1u << (3 + h.random(8));
  h.info("mailbox packet of %zu words with a failing header, then a good one", bad.size());
  mailbox_send(h, bad);
  h.cycles(400);
  mailbox_send(h, mailbox_packet_words(h, request));

  std::optional<RxPacket> first = mailbox_receive(h);
  if (!h.check(first.has_value(), "first mailbox response")) return;
  h.check(first->header.type == PKT_ERROR && first->payload.size() == 2,
          "first response: type %d, %zu words, ERROR expected", first->header.type,
          first->payload.size());
  if (first->payload.size() == 2) {
    ErrorInfo error = decode_error(*first);
    h.check(error.cause == CAUSE_HEADER && error.source == 1 && error.seq == 0 &&
                error.expected == 0 && error.discarded == bad.size(),
            "ERROR HEADER: cause %u source %u seq %u expected %u discarded %u (%zu)", error.cause,
            error.source, error.seq, error.expected, error.discarded, bad.size());
  }
  std::optional<RxPacket> second = mailbox_receive(h);
  if (!h.check(second.has_value(), "second mailbox response")) return;
  h.check(second->header.type == PKT_STATUS && second->payload.size() == 4 &&
              (second->payload[3] >> 16) == 1,
          "STATUS of the good packet, mailbox expected number one");
  h.check(h.reg_read(err_header) == 1, "ERR_HEADER counts the discarded run once");
}

// READ answers with DISAGREE when it meets an upset of one copy of the repair word. The
// upset is moved one cycle later each time, across the cycle in which the READ runs, so
// exactly one of the reads reports it.
CPN_TEST(cover_read_disagree) {
  if (!h.check(h.flight(), "APB places the REPAIR_SEL write at a chosen cycle, flight build only"))
    return;
  MemBench bench(h);
  h.set_watchdog(400000);
  h.set_apb_gap_probability(0.0);
  const uint32_t repair_sel = 0x20 * 4;
  const uint32_t repair_flags = 0x21 * 4;
  std::vector<uint64_t> image(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) image[m] = random_word(h, bench.geom(m));
  bench.reset_with_image(image);
  if (!h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready")) return;
  for (int m = 0; m < bench.macros(); ++m)
    bench.state(m).apply(bench.geom(m), RbOp::kLoad, image[m], 0);

  const int macro = static_cast<int>(h.random(bench.macros()));
  h.watch_voted(VOTED_REPAIR_WORD, macro);
  int disagreed = 0;
  for (int delay = 0; delay < 16; ++delay) {
    ApbTransfer select;
    select.address = repair_sel;
    select.write = true;
    select.data = static_cast<uint32_t>(macro);
    h.apb_start(select);
    h.cycles(delay);
    h.check(h.start_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(62))),
            "upset started");
    h.wait_until([&] { return !h.upset_busy() && !h.apb_busy(); }, 100, "the upset check");
    h.cycles(20);
    uint32_t flags = h.reg_read(repair_flags);
    uint64_t word = h.reg_read(0x22 * 4) | (uint64_t{h.reg_read(0x23 * 4)} << 32);
    h.check((flags & 1) && word == image[macro],
            "delay %d: REPAIR_FLAGS %08x, word %016llx, image %016llx", delay, flags,
            static_cast<unsigned long long>(word), static_cast<unsigned long long>(image[macro]));
    if ((flags >> 2) & 1) ++disagreed;
  }
  h.check(disagreed == 1, "%d of 16 reads report DISAGREE, one expected", disagreed);
  h.watch_voted(VOTED_NONE, 0);
  bench.check_repair_words("after the upsets");
}

// Every repair-bus source but soft repair requests at once: a long REPAIR packet, scrub
// passes and repair-register reads. Each read returns one of the words its macro held.
CPN_TEST(cover_repair_bus_contention) {
  if (!h.check(h.flight(), "the scrub runs in the flight build only")) return;
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.set_apb_gap_probability(0.0);
  h.check(bench.boot(), "boot load ends");
  const uint32_t scrub_interval = 0x02 * 4;
  const uint32_t repair_sel = 0x20 * 4;
  const uint32_t repair_flags = 0x21 * 4;
  h.reg_write(scrub_interval, 16);

  std::vector<std::set<uint64_t>> held(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) held[m].insert(0);
  int reads = 0;
  for (int round = 0; round < 6; ++round) {
    std::vector<std::pair<int, uint64_t>> entries;
    for (int e = 0; e < 120; ++e) {
      int macro = static_cast<int>(h.random(bench.macros()));
      uint64_t word = random_word(h, bench.geom(macro));
      entries.push_back({macro, word});
      held[macro].insert(word);
    }
    TxPacket packet;
    packet.type = PKT_REPAIR;
    packet.payload = mem::repair_payload(entries);
    packet.ack_req = true;
    uint32_t seq = h.sender().queue(packet);
    for (int k = 0; k < 12; ++k) {
      int macro = static_cast<int>(h.random(bench.macros()));
      h.reg_write(repair_sel, macro);
      uint32_t flags = 0;
      for (int poll = 0; poll < 50 && !(flags & 1); ++poll) flags = h.reg_read(repair_flags);
      uint64_t word = h.reg_read(0x22 * 4) | (uint64_t{h.reg_read(0x23 * 4)} << 32);
      h.check((flags & 1) && held[macro].count(word),
              "round %d: macro %d read %016llx, a word it never held", round, macro,
              static_cast<unsigned long long>(word));
      ++reads;
    }
    if (!h.check(h.wait_ack(seq, 40000).has_value(), "ACK of the REPAIR packet %u", seq)) return;
    for (const auto& entry : entries)
      bench.state(entry.first).apply(bench.geom(entry.first), RbOp::kWrite, entry.second, 0);
    for (int m = 0; m < bench.macros(); ++m) {
      held[m].clear();
      held[m].insert(bench.state(m).word);
    }
  }
  h.reg_write(scrub_interval, 0);
  h.cycles(400);
  h.info("%d repair-register reads during REPAIR writes and scrub passes", reads);
  bench.check_repair_words("after the contention");
  for (int m = 0; m < bench.macros(); ++m) bench.check_repair_register(m, "after the contention");
}

// S4: an MBIST packet that loads a program waits until the running engine is idle, so
// the run keeps its program. The run's program finds a stuck cell only in its last
// element, and the loaded program has no read.
CPN_TEST(cover_load_waits_for_run) {
  MemBench bench(h);
  h.set_watchdog(3000000);
  h.check(bench.boot(), "boot load ends");
  const int macro = 0;
  const RepairGeom g = bench.geom(macro);
  bench.array(macro).add_stuck(static_cast<uint32_t>(h.random(g.rows())),
                               static_cast<uint32_t>(h.random(g.width * g.col_mux)), false);
  mem::MarchProgram three;
  for (int op : {2, 3}) {
    mem::MarchElement element;
    element.ops = {op};
    three.elements.push_back(element);
  }
  mem::MarchElement check;
  check.ops = {1};
  three.elements.push_back(check);
  mem::MarchProgram writes;
  mem::MarchElement write;
  write.ops = {2};
  writes.elements.push_back(write);

  mem::MbistCommand run;
  run.load = true;
  run.macro_mask = 1u << macro;
  run.program = three;
  bench.send_mbist(run, true);
  mem::MbistCommand load;
  load.engine_mask = 0;
  load.load = true;
  load.program = writes;
  uint32_t load_seq = bench.send_mbist(load, true);
  mem::MbistCommand again;
  again.macro_mask = 1u << macro;
  bench.send_mbist(again, true);

  std::optional<std::vector<uint32_t>> first = bench.wait_result(1000000);
  if (!h.check(first.has_value(), "result of the first run")) return;
  h.check(bench.predict(macro, three, true, false).fail, "the model finds the stuck cell");
  bench.check_parallel_result(*first, 0, false, 1u << macro);
  h.check(h.wait_ack(load_seq, 100000).has_value(), "ACK of the program load");
  std::optional<std::vector<uint32_t>> second = bench.wait_result(1000000);
  if (!h.check(second.has_value(), "result of the run of the loaded program")) return;
  bench.check_parallel_result(*second, 0, false, 0);
}

// A serial run with analysis on a macro whose fails overflow the analyzer's fail table.
// Each of 24 rows fails in one IO of its own, so no row or IO is a must-repair and every
// report needs a row entry, more than the 18 of the table of two spare rows and four
// spare columns. The result must be unrepairable with overflow set, as the exhaustive
// search of the model agrees, and irq_unrepairable rises.
CPN_TEST(cover_bira_overflow) {
  MemBench bench(h);
  h.set_watchdog(3000000);
  h.check(bench.boot(), "boot load ends");
  h.reg_write(REG_IRQ_ENABLE, 1);
  const mem::MarchProgram program = mem::MarchProgram::march_c_minus(0, false);
  int macro = -1;
  for (int m = 0; m < bench.macros() && macro < 0; ++m) {
    const RepairGeom g = bench.geom(m);
    if (g.width >= 24 && g.rows() >= 24 && g.spare_rows >= 1) macro = m;
  }
  if (!h.check(macro >= 0, "a macro of at least 24 rows and IOs with a spare row")) return;
  const RepairGeom g = bench.geom(macro);
  bench.array(macro).clear_faults();
  for (uint32_t k = 0; k < 24; ++k) bench.array(macro).add_stuck(2 * k, k * g.col_mux, true);
  const mem::MbistOutcome outcome = bench.predict(macro, program, true, true);
  h.check(outcome.fail && !outcome.repairable, "the model finds the macro unrepairable");
  h.info("macro %d: a fail in each of 24 rows, each in another IO", macro);

  mem::MbistCommand command;
  command.serial = true;
  command.load = true;
  command.macro_mask = 1u << macro;
  command.program = program;
  bench.send_mbist(command, true);
  std::optional<std::vector<uint32_t>> result = bench.wait_result(2000000);
  if (!h.check(result.has_value(), "MBIST_RESULT of the serial run")) return;
  bench.check_serial_result(*result, 0, macro, false, true, outcome);
  h.check(((*result)[0] >> 20) & 1, "overflow set in the result");
  h.cycles(20);
  h.check(h.irq_unrepairable(), "irq_unrepairable after an unrepairable macro");
}

// A REPAIR WRITE that meets the scrub's READ and RESTORE of its macro. The OTP is given a
// new image after the boot load, so the pass restores every macro, and the REPAIR packet
// is sent one cycle later each time. Whatever the order, the macro ends with the word
// written. The RESTORE of that macro is counted only when the WRITE comes after it, so
// SCRUB_MISMATCH.COUNT is M - 1 or M, and both must be seen. The OTP's own rhythm moves
// the pass by a few cycles from one boot to the next, so the count is not monotonic in
// the delay.
CPN_TEST(cover_scrub_meets_repair) {
  if (!h.check(h.flight(), "the scrub runs in the flight build only")) return;
  MemBench bench(h);
  h.set_watchdog(4000000);
  h.set_apb_gap_probability(0.0);
  const uint32_t scrub_interval = 0x02 * 4;
  const uint32_t scrub_status = 0x30 * 4;
  const uint32_t scrub_mismatch = 0x31 * 4;
  const int macros = bench.macros();
  const int macro = macros - 1;
  std::vector<uint64_t> boot(macros);
  std::vector<uint64_t> next(macros);
  for (int m = 0; m < macros; ++m) {
    boot[m] = random_word(h, bench.geom(m));
    do next[m] = random_word(h, bench.geom(m));
    while (next[m] == boot[m]);
  }

  std::vector<int> counts;
  for (int delay = 0; delay < 200; ++delay) {
    bench.reset_with_image(boot);
    if (!h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready")) return;
    OtpModel::instance().set_image(mem::build_otp_image(next));
    h.reg_write(scrub_interval, 8);
    h.cycles(delay);
    uint64_t written;
    do written = random_word(h, bench.geom(macro));
    while (written == next[macro] || written == boot[macro]);
    TxPacket packet;
    packet.type = PKT_REPAIR;
    packet.payload = mem::repair_payload({{macro, written}});
    packet.ack_req = true;
    uint32_t seq = h.sender().queue(packet);
    if (!h.check(h.wait_ack(seq, 20000).has_value(), "ACK of the REPAIR at delay %d", delay))
      return;
    uint32_t status = 0;
    for (int poll = 0; poll < 400 && ((status >> 16) == 0 || (status & 1)); ++poll)
      status = h.reg_read(scrub_status);
    h.reg_write(scrub_interval, 0);
    if (!h.check((status >> 16) >= 1 && !(status & 1), "delay %d: a pass ended (%08x)", delay,
                 status))
      return;
    const uint32_t count = h.reg_read(scrub_mismatch) & 0xFFFF;
    counts.push_back(static_cast<int>(count));
    bool words_ok = true;
    for (int m = 0; m < macros; ++m) {
      const uint64_t expect = m == macro ? written : next[m];
      words_ok &= h.repair_word(m) == expect;
    }
    h.check(words_ok, "delay %d: every macro restored and macro %d keeps the word written", delay,
            macro);
    h.check(count + 1 >= static_cast<uint32_t>(macros) && count <= static_cast<uint32_t>(macros),
            "delay %d: SCRUB_MISMATCH.COUNT %u", delay, count);
    if (!words_ok) return;
  }
  int before = 0;
  for (int count : counts) before += count == macros - 1;
  h.check(before > 0 && before < static_cast<int>(counts.size()),
          "the WRITE landed ahead of the RESTORE %d times and after it %d times", before,
          static_cast<int>(counts.size()) - before);
}

// An ECC storm on every macro while scrub passes free the counter table. Every event
// accepted at a wrapper ends in ECC_EVENTS or ECC_LOST exactly once.
CPN_TEST(cover_ecc_storm_passes) {
  if (!h.check(h.flight(), "soft repair exists in the flight build only")) return;
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.check(bench.boot(), "boot load ends");
  const uint32_t scrub_interval = 0x02 * 4;
  const uint32_t soft_threshold = 0x03 * 4;
  const uint32_t ecc_events = 0x34 * 4;
  const uint32_t ecc_lost = 0x35 * 4;
  h.reg_write(soft_threshold, 255);
  h.reg_write(scrub_interval, 30);
  for (int m = 0; m < bench.macros(); ++m) {
    auto count = std::make_shared<uint32_t>(0);
    MemBench* bench_ptr = &bench;
    bench.set_generator(m, [bench_ptr, m, count](mem::FuncOp* op) {
      MemBench& b = *bench_ptr;
      op->we = *count < 8;
      op->addr = op->we ? *count : static_cast<uint32_t>(b.h.random(8));
      op->data = op->we ? b.random_data(b.geom(m).width) : mem::RawBits();
      ++*count;
      return true;
    });
    bench.set_ecc_storm(m, true);
  }
  bench.start_traffic(false);
  h.cycles(5000);
  bench.stop_traffic();
  h.reg_write(scrub_interval, 0);
  h.cycles(8 * 8 + 400);
  uint64_t accepted = 0;
  for (int m = 0; m < bench.macros(); ++m) accepted += bench.ecc_events_accepted(m);
  const uint64_t taken = h.reg_read(ecc_events);
  const uint64_t lost = h.reg_read(ecc_lost);
  h.info("%llu events accepted, ECC_EVENTS %llu, ECC_LOST %llu",
         static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(taken),
         static_cast<unsigned long long>(lost));
  h.check(taken + lost == accepted && taken > 0, "ECC_EVENTS + ECC_LOST %llu, %llu accepted",
          static_cast<unsigned long long>(taken + lost), static_cast<unsigned long long>(accepted));
  h.check((h.reg_read(0x33 * 4) & 0xFFFFFF) == 0, "no ADD_COLUMN at a threshold of 255");
  bench.check_repair_words("after the storm");
}

// REPAIR packets without an ACK request: the words are written in order and no ACK
// follows, and a later packet with an ACK request is still answered
CPN_TEST(cover_repair_no_ack) {
  MemBench bench(h);
  h.set_watchdog(400000);
  h.check(bench.boot(), "boot load ends");
  for (int round = 0; round < 4; ++round) {
    std::vector<std::pair<int, uint64_t>> entries;
    for (int e = 0; e < 3; ++e) {
      int macro = static_cast<int>(h.random(bench.macros()));
      entries.push_back({macro, random_word(h, bench.geom(macro))});
    }
    TxPacket packet;
    packet.type = PKT_REPAIR;
    packet.payload = mem::repair_payload(entries);
    h.sender().queue(packet);
    for (const auto& entry : entries)
      bench.state(entry.first).apply(bench.geom(entry.first), RbOp::kWrite, entry.second, 0);
    if (!h.check(h.sender().flush(20000), "REPAIR packet %d accepted", round)) return;
    h.cycles(100);
    bench.check_repair_words("after a REPAIR without an ACK request");
  }
  h.check(bench.repair({{0, random_word(h, bench.geom(0))}}), "REPAIR with an ACK request");
  bench.check_repair_words("after the last REPAIR");
}

// MBIST packets whose length does not match their command are refused with REFUSED,
// change nothing and start no engine
CPN_TEST(cover_mbist_bad_length) {
  MemBench bench(h);
  h.set_watchdog(400000);
  h.check(bench.boot(), "boot load ends");
  h.set_applier(PKT_MBIST, [](const Packet& packet) {
    Application outcome;
    outcome.ack = packet.header.ack_req;
    const uint32_t command = packet.payload.empty() ? 0 : packet.payload[0];
    const bool load = (command >> 19) & 1;
    const uint32_t expected = load ? 3 + ((command >> 20) & 0xF) : 2;
    if (packet.payload.size() != expected) {
      outcome.cause = CAUSE_REFUSED;
      outcome.ack = false;
    }
    return outcome;
  });
  const uint32_t refused_before = h.reg_read(REG_ERR_BASE + CAUSE_REFUSED * 4);

  mem::MbistCommand run;
  run.macro_mask = 1;
  std::vector<uint32_t> payload = run.payload();
  payload.push_back(0);
  TxPacket extra;
  extra.type = PKT_MBIST;
  extra.payload = payload;
  extra.ack_req = true;
  h.sender().queue(extra);

  mem::MbistCommand load;
  load.engine_mask = 0;
  load.load = true;
  load.program = mem::MarchProgram::march_c_minus(0, false);
  payload = load.payload();
  payload.pop_back();
  TxPacket short_load = extra;
  short_load.payload = payload;
  h.sender().queue(short_load);

  TxPacket empty = extra;
  empty.payload.clear();
  h.sender().queue(empty);
  if (!h.check(h.sender().flush(40000), "every MBIST packet accepted")) return;
  h.cycles(200);
  const uint32_t refused_after = h.reg_read(REG_ERR_BASE + CAUSE_REFUSED * 4);
  h.check(refused_after == refused_before + 3,
          "ERR_REFUSED went from %u to %u, the three refused MBIST packets not counted",
          refused_before, refused_after);
  h.check(h.reg_read(0x09 * 4) == 0, "no engine started by a refused packet");
  uint32_t seq = bench.send_mbist(load, true);
  h.check(h.wait_ack(seq, 20000).has_value(), "a well-formed load is answered afterwards");
}

// PORT_CTRL.ABORT while the framer holds half a header, and while it hunts (ground) or
// discards to TLAST (flight) after a failing header. Neither sends an ERROR, and the port
// carries packets normally once ABORT is cleared.
CPN_TEST(cover_abort_in_header) {
  h.set_watchdog(400000);
  const uint32_t err_header = REG_ERR_BASE + CAUSE_HEADER * 4;
  const uint32_t err_aborted = REG_ERR_BASE + CAUSE_ABORTED * 4;
  h.reg_write(err_header, 0);
  h.reg_write(err_aborted, 0);
  size_t errors = 0;
  auto count_errors = [&] {
    size_t count = 0;
    for (const RxPacket& packet : h.responses()) count += packet.header.type == PKT_ERROR;
    return count;
  };

  for (int round = 0; round < 2; ++round) {
    if (round == 0) {
      h.info("first header word only, then ABORT");
      Packet packet;
      packet.header.type = PKT_CONTROL;
      packet.header.length = 1;
      packet.header.seq = h.sender().next_seq();
      packet.payload = {0};
      if (h.flight()) {
        packet.header.rs = true;
        packet.header.t = 16;
      }
      h.send_words({encode_packet(packet)[0]});
    } else {
      h.info("words that fail the header check and have no end, then ABORT");
      h.send_words(std::vector<uint32_t>(6, 0x12345678u));
    }
    h.wait_ingress_idle(2000);
    h.cycles(40);
    errors = count_errors();
    h.reg_write(REG_PORT_CTRL, 1);
    h.cycles(40);
    h.reg_write(REG_PORT_CTRL, 0);
    h.cycles(40);
    uint32_t seq = h.sender().queue(control(1, true));
    h.check(h.wait_ack(seq, 20000).has_value(), "ACK of the packet after ABORT, round %d", round);
    h.check(count_errors() == errors, "no ERROR for the words ABORT dropped, round %d", round);
  }
  h.check(h.reg_read(err_aborted) == 0, "ERR_ABORTED zero, no header had passed");
  h.check(h.reg_read(err_header) == 1, "ERR_HEADER counts the failed header once");
}

// An MBIST run whose macro mask names no macro of the engine sends one MBIST_RESULT with
// no macro, no fail and last set
CPN_TEST(cover_mbist_no_macro) {
  MemBench bench(h);
  h.set_watchdog(400000);
  h.check(bench.boot(), "boot load ends");
  if (!h.check(bench.macros() < 32, "a macro index beyond the engine's macros exists")) return;
  mem::MbistCommand command;
  command.load = true;
  command.program = mem::MarchProgram::march_c_minus(0, false);
  command.macro_mask = 1u << 31;
  bench.send_mbist(command, true);
  std::optional<std::vector<uint32_t>> result = bench.wait_result(100000);
  if (!h.check(result.has_value(), "MBIST_RESULT of the run with no macro")) return;
  bench.check_parallel_result(*result, 0, false, 0);
  h.check(h.reg_read(0x09 * 4) == 0, "the engine is idle again");
}

// Soft repair at a threshold of one under an ECC storm on every macro, while a scrub pass
// and repair-register reads share the repair bus. Every macro ends with at most its own
// spare columns in use, each on an IO of its own, ADDED counts them, and the "no spare"
// answers raise the interrupt. The storm stops before a second COMMIT could switch reads
// to a spare that the storm never filled.
CPN_TEST(cover_soft_repair_contention) {
  if (!h.check(h.flight(), "soft repair exists in the flight build only")) return;
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.set_apb_gap_probability(0.0);
  h.check(bench.boot(), "boot load ends");
  const uint32_t scrub_interval = 0x02 * 4;
  const uint32_t soft_threshold = 0x03 * 4;
  const uint32_t soft_status = 0x32 * 4;
  const uint32_t soft_counts = 0x33 * 4;
  const uint32_t ecc_events = 0x34 * 4;
  const uint32_t ecc_lost = 0x35 * 4;
  h.reg_write(REG_IRQ_ENABLE, 1);
  h.reg_write(soft_threshold, 1);
  for (int m = 0; m < bench.macros(); ++m) {
    auto count = std::make_shared<uint32_t>(0);
    MemBench* bench_ptr = &bench;
    bench.set_generator(m, [bench_ptr, m, count](mem::FuncOp* op) {
      MemBench& b = *bench_ptr;
      op->we = *count < 8;
      op->addr = op->we ? *count : static_cast<uint32_t>(b.h.random(8));
      op->data = op->we ? b.random_data(b.geom(m).width) : mem::RawBits();
      ++*count;
      return true;
    });
    bench.set_ecc_storm(m, true);
  }
  // One pass runs inside the storm, so its COMMIT only ages the spares added before it
  h.reg_write(scrub_interval, 200);
  bench.start_traffic(false);
  const uint64_t storm_end = h.cycle() + 600;
  while (h.cycle() < storm_end) {
    h.reg_write(0x20 * 4, static_cast<uint32_t>(h.random(bench.macros())));
    for (int poll = 0; poll < 20 && !(h.reg_read(0x21 * 4) & 1); ++poll) {
    }
  }
  bench.stop_traffic();
  h.reg_write(scrub_interval, 0);
  h.cycles(600);

  uint32_t added = 0;
  for (int m = 0; m < bench.macros(); ++m) {
    const RepairGeom g = bench.geom(m);
    const uint64_t word = h.repair_word(m);
    std::set<uint32_t> ios;
    for (uint32_t j = 0; j < g.spare_cols; ++j) {
      if (!((word >> (9 * j + 8)) & 1)) continue;
      const uint32_t io = (word >> (9 * j)) & 0xFF;
      h.check(io < g.width && ios.insert(io).second, "macro %d spare %u on IO %u", m, j, io);
      ++added;
    }
  }
  const uint32_t counts = h.reg_read(soft_counts);
  h.info("SOFT_COUNTS %08x, %u spare columns in use", counts, added);
  h.check((counts & 0xFF) == added, "SOFT_COUNTS.ADDED %u, %u spare columns in use", counts & 0xFF,
          added);
  if ((counts >> 16) & 0xFF) {
    h.check(h.reg_read(soft_status) & 1, "SOFT_STATUS.NO_SPARE after a no-spare answer");
    h.check(h.irq_unrepairable(), "irq_unrepairable after a no-spare answer");
  }
  uint64_t accepted = 0;
  for (int m = 0; m < bench.macros(); ++m) accepted += bench.ecc_events_accepted(m);
  const uint64_t taken = h.reg_read(ecc_events);
  const uint64_t lost = h.reg_read(ecc_lost);
  h.check(taken + lost == accepted, "ECC_EVENTS %llu + ECC_LOST %llu, %llu accepted",
          static_cast<unsigned long long>(taken), static_cast<unsigned long long>(lost),
          static_cast<unsigned long long>(accepted));
}

}  // namespace cpn
