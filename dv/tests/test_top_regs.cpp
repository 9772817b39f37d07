// Register, refusal and power-up tests of both tops

#include <cstdint>
#include <iterator>
#include <memory>
#include <optional>
#include <vector>

#include "cpn_harness.h"
#include "lbist_util.h"
#include "top_util.h"

using namespace cpn;

namespace {

// Every read-only offset of the register map
constexpr uint32_t READ_ONLY_OFFSETS[] = {0x00, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0A,
                                          0x0B, 0x21, 0x22, 0x23, 0x2A, 0x2C, 0x30};
constexpr uint32_t REG_REPAIR_SEL = 0x20 * 4;
constexpr uint32_t REG_REPAIR_FLAGS = 0x21 * 4;
constexpr uint32_t MBIST_LOAD = 1u << 19;

struct Access {
  uint32_t address;
  bool write;
  uint32_t data;
};

// Register accesses in order. The ground top pipelines them on the TAP: each DR scan
// shifts in one request and captures the result of the one before, two cycles of
// Run-Test/Idle after its Update-DR, so every capture but the first must be done.
std::vector<RegResult> access_all(Harness& h, const std::vector<Access>& accesses) {
  std::vector<RegResult> results;
  if (h.flight()) {
    for (const Access& access : accesses)
      results.push_back(h.reg_access(access.address, access.write, access.write ? access.data : 0));
    return results;
  }

  // Select REG_ACCESS and drop the samples of the IR scan
  h.tap().shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
  h.tap_wait();
  h.tap().take_samples();
  for (const Access& access : accesses) {
    const uint64_t request = access.data | static_cast<uint64_t>(access.address & 0xFFF) << 32 |
                             static_cast<uint64_t>(access.write) << 44 | 1ull << 45;
    h.tap().shift_dr(TapDriver::to_bits(request, TAP_REG_ACCESS_BITS));
    h.tap().run_idle(2);
  }
  h.tap().shift_dr(TapDriver::to_bits(0, TAP_REG_ACCESS_BITS));
  h.tap().run_idle(2);
  h.tap_wait();
  const std::vector<bool> samples = h.tap().take_samples();
  for (size_t scan = 1; scan <= accesses.size(); ++scan) {
    const RegResult result = reg_access_result(TapDriver::from_bits(
        samples, static_cast<int>(scan) * TAP_REG_ACCESS_BITS, TAP_REG_ACCESS_BITS));
    h.check(result.done && !result.lost && result.zero_bits == 0,
            "REG_ACCESS capture %zu: done %d lost %d bits 45:35 %03llx", scan, result.done,
            result.lost, static_cast<unsigned long long>(result.zero_bits));
    results.push_back(result);
  }
  return results;
}

// Every read-only register refuses a write with an error and keeps its value. The
// registers are given values first where that is cheap: SEQ from two port packets,
// REPAIR_FLAGS from a repair-register read, MBX_IN_STATUS from a pushed word and, on the
// flight top, MBX_OUT_STATUS from a mailbox STATUS.
CPN_TEST(regs_read_only) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  h.sender().queue(control(0, true));
  h.sender().queue(control(0, true));
  h.check(h.sender().flush(100000), "the two port packets were not accepted");

  // The ground top takes every access in one pipelined batch, in which the repair read
  // has ended long before REPAIR_FLAGS is read. The flight top polls for it.
  std::vector<Access> batch = {{REG_REPAIR_SEL, true, 0}, {REG_MBX_IN_DATA, true, 0x12345678u}};
  lbist_test::MailboxSource mailbox(h);
  uint32_t out_status = 0;
  if (h.flight()) {
    h.reg_write(REG_REPAIR_SEL, 0);
    uint32_t flags = 0;
    for (int poll = 0; poll < 20 && !(flags & 1); ++poll) flags = h.reg_read(REG_REPAIR_FLAGS);
    batch.erase(batch.begin());

    h.info("a STATUS and an ACK wait in the outgoing mailbox");
    mailbox.send(PKT_CONTROL, {1}, true);
    for (int poll = 0; poll < 100 && (out_status >> 16 & 0xFF) != 2; ++poll) {
      h.cycles(20);
      out_status = h.reg_read(REG_MBX_OUT_STATUS);
    }
    h.check((out_status >> 16 & 0xFF) == 2, "MBX_OUT_STATUS %08x, expected two responses", out_status);
  }
  const size_t setup = batch.size();

  // Read, write all ones, read again. MBX_OUT_DATA takes a word when read, so it
  // is only written.
  std::vector<Access> reads;
  for (uint32_t offset : READ_ONLY_OFFSETS)
    if (offset != 0x2C) reads.push_back({offset * 4, false, 0});
  const size_t first_write = setup + reads.size();
  const size_t first_after = first_write + std::size(READ_ONLY_OFFSETS);
  batch.insert(batch.end(), reads.begin(), reads.end());
  for (uint32_t offset : READ_ONLY_OFFSETS) batch.push_back({offset * 4, true, 0xFFFFFFFFu});
  batch.insert(batch.end(), reads.begin(), reads.end());
  h.info("a write to each of %zu read-only registers", std::size(READ_ONLY_OFFSETS));
  const std::vector<RegResult> results = access_all(h, batch);
  for (size_t i = 0; i < setup; ++i)
    h.check(!results[i].error, "setup write to offset 0x%02X answered with an error", batch[i].address / 4);
  for (size_t i = 0; i < reads.size(); ++i)
    if (reads[i].address == REG_REPAIR_FLAGS)
      h.check(results[setup + i].data & 1, "REPAIR_FLAGS.DONE clear after the read of macro 0 (%08x)",
              results[setup + i].data);

  for (size_t i = first_write; i < first_after; ++i)
    h.check(results[i].done && results[i].error,
            "write to read-only offset 0x%02X answered without an error (done %d)",
            batch[i].address / 4, results[i].done);
  for (size_t i = 0; i < reads.size(); ++i) {
    const RegResult& before = results[setup + i];
    const RegResult& after = results[first_after + i];
    h.check(after.data == before.data && after.error == before.error,
            "read-only offset 0x%02X reads %08x (error %d) after the write, %08x (error %d) before",
            reads[i].address / 4, after.data, after.error, before.data, before.error);
  }

  h.info("the mailboxes are as they were");
  h.check((h.reg_read(REG_MBX_IN_STATUS) & 0x1FF) == 1, "MBX_IN_STATUS.LEVEL moved");
  h.reg_write(REG_MBX_IN_CTRL, 2);
  if (h.flight()) {
    h.check(h.reg_read(REG_MBX_OUT_STATUS) == out_status, "MBX_OUT_STATUS moved from %08x",
            out_status);
    auto status = mailbox_receive(h);
    h.check(status && status->crc_good && status->header.type == PKT_STATUS,
            "first mailbox response %s, expected a STATUS", status ? status->describe().c_str() : "none");
    auto ack = mailbox_receive(h);
    h.check(ack && ack->crc_good && ack->header.type == PKT_ACK,
            "second mailbox response %s, expected an ACK", ack ? ack->describe().c_str() : "none");
  }
}

// Pushes a mailbox packet and offers it with pipelined accesses. The ground top's TAP is
// slow enough for the framer to take the packet before; the flight top waits for it.
void mailbox_offer(Harness& h, lbist_test::MailboxSource& mailbox, int type,
                   const std::vector<uint32_t>& payload, uint32_t seq) {
  if (h.flight()) mailbox.wait_free();
  std::vector<Access> accesses;
  for (uint32_t word : mailbox.words(type, payload, false, seq))
    accesses.push_back({REG_MBX_IN_DATA, true, word});
  accesses.push_back({REG_MBX_IN_CTRL, true, 1});
  const std::vector<RegResult> results = access_all(h, accesses);
  for (size_t i = 0; i < results.size(); ++i)
    h.check(!results[i].error, "mailbox %s seq %u: access %zu answered with an error", type_name(type),
            seq, i);
}

// Next ERROR at the port, printed, checked as REFUSED of an MBIST packet
void expect_refusal(Harness& h, uint32_t seq, uint32_t expected) {
  auto packet = h.wait_response([](const RxPacket& p) { return p.header.type == PKT_ERROR; }, 20000,
                                "ERROR REFUSED of the MBIST packet");
  if (!packet || packet->payload.size() < 2) return;
  const ErrorInfo error = decode_error(*packet);
  h.info("port ERROR words %08x %08x", packet->payload[0], packet->payload[1]);
  h.check(error.cause == CAUSE_REFUSED && error.type == PKT_MBIST && error.source == 0 &&
              error.seq == seq && error.expected == expected,
          "port ERROR %s for %s seq %u source %u with expected number %u, expected REFUSED for "
          "MBIST seq %u with expected number %u",
          cause_name(error.cause), type_name(error.type), error.seq, error.source, error.expected,
          seq, expected);
}

// An MBIST packet refused for its length carries the expected number of its source, taken
// when it is refused: from the port without and with load, then from the mailbox while the
// port's number differs
CPN_TEST(mbist_refused_expected) {
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");

  h.info("port packets 0 and 1 accepted");
  h.sender().queue(control(0, true));
  h.sender().queue(control(0, true));
  h.check(h.sender().flush(100000), "the two port packets were not accepted");

  h.info("port MBIST seq 2 of three words without load");
  TxPacket mbist;
  mbist.type = PKT_MBIST;
  mbist.payload = {0x00000001u, 0x00000001u, 0x00000000u};
  h.check(h.sender().queue(mbist) == 2, "the MBIST packet was not given seq 2");
  expect_refusal(h, 2, 3);

  h.info("port MBIST seq 3 with load of two elements and one element word");
  mbist.payload = {0x00000001u | MBIST_LOAD | 1u << 20, 0x00000001u, 0x00000000u};
  h.check(h.sender().queue(mbist) == 3, "the MBIST packet was not given seq 3");
  expect_refusal(h, 3, 4);
  h.check(h.sender().flush(100000), "the port packets were not all judged");

  h.info("mailbox packets 0 and 1, then MBIST seq 2 of three words without load");
  lbist_test::MailboxSource mailbox(h);
  mailbox_offer(h, mailbox, PKT_CONTROL, {0}, 0);
  mailbox_offer(h, mailbox, PKT_CONTROL, {0}, 1);
  mailbox_offer(h, mailbox, PKT_MBIST, {0x00000001u, 0x00000001u, 0x00000000u}, 2);

  // Read the ERROR with one status poll and then one pipelined read a word
  uint32_t out_status = 0;
  for (int poll = 0; poll < 100 && !(out_status >> 16 & 0xFF); ++poll) {
    if (poll) h.cycles(100);
    out_status = h.reg_read(REG_MBX_OUT_STATUS);
  }
  std::optional<ErrorInfo> error;
  std::vector<Access> reads(out_status & 0x1FF, Access{REG_MBX_OUT_DATA, false, 0});
  PacketParser parser;
  bool whole = false;
  for (const RegResult& word : access_all(h, reads)) whole = parser.push(word.data, h.cycle()) || whole;
  if (h.check(whole && (out_status >> 16 & 0xFF) == 1 && parser.last().crc_good &&
                  parser.last().header.type == PKT_ERROR,
              "outgoing mailbox %08x: %s, expected one ERROR", out_status,
              whole ? parser.last().describe().c_str() : "no whole response"))
    error = decode_error(parser.last());
  if (error) {
    h.info("mailbox ERROR words %08x %08x", parser.last().payload[0], parser.last().payload[1]);
    h.check(error->cause == CAUSE_REFUSED && error->type == PKT_MBIST && error->source == 1 &&
                error->seq == 2 && error->expected == 3,
            "mailbox ERROR %s for %s seq %u source %u with expected number %u, expected REFUSED "
            "for MBIST seq 2 with expected number 3",
            cause_name(error->cause), type_name(error->type), error->seq, error->source,
            error->expected);
  }
}

// Power-up from random register values, rst_n low for 1 to 8 cycles, and no traffic. Every
// assertion of the design must hold, nothing may leave the egress port and no interrupt
// may rise.
CPN_POWER_UP_TEST(power_up_idle) {
  auto quiet = std::make_shared<bool>(true);
  h.on_cycle([&h, quiet] {
    if (h.out_valid() || h.irq_unrepairable() || h.irq_uncorrectable() || h.irq_scrub_mismatch())
      *quiet = false;
  });
  h.cycles(400);
  h.check(*quiet && h.egress_words() == 0,
          "egress valid or an interrupt after a reset with no traffic (%llu words)",
          static_cast<unsigned long long>(h.egress_words()));
  h.check(h.in_ready(), "ingress ready low 400 cycles after the release");
}

}  // namespace
