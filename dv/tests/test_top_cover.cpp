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

// One REG_ACCESS capture through the TAP, already in REG_ACCESS, with an optional request
RegResult tap_capture(Harness& h, bool request, uint32_t address) {
  uint64_t shifted = request ? (static_cast<uint64_t>(address & 0xFFF) << 32) | (1ull << 45) : 0;
  h.tap().shift_dr(TapDriver::to_bits(shifted, TAP_REG_ACCESS_BITS));
  h.tap().run_idle(4);
  h.tap_wait();
  std::vector<bool> samples = h.tap().take_samples();
  uint64_t value = TapDriver::from_bits(samples, 0, TAP_REG_ACCESS_BITS);
  RegResult result;
  result.data = static_cast<uint32_t>(value);
  result.done = (value >> 32) & 1;
  result.error = (value >> 33) & 1;
  result.lost = (value >> 34) & 1;
  result.zero_bits = value >> 35;
  return result;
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

}  // namespace cpn
