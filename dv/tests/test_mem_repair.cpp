// Memory repair tests

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>

#include "../model/cpn_harness.h"
#include "../model/mem/cpn_mem_bench.h"
#include "../model/mem/cpn_otp_model.h"
#include "../model/cpn_packet.h"

using namespace cpn;
using namespace cpn::mem;

namespace {

// Stuck cells that need every kind of spare the macro has, and a repair for them
uint64_t inject_repairable(MemBench& bench, int macro) {
  Harness& h = bench.h;
  const RepairGeom g = bench.geom(macro);
  SramArray& array = bench.array(macro);

  // column defects in distinct IOs, one fewer than the spare columns when a row is faulty too
  std::set<uint32_t> ios;
  const uint32_t column_faults = g.spare_rows ? std::max<uint32_t>(1, g.spare_cols - 1) : g.spare_cols;
  while (ios.size() < column_faults) ios.insert(static_cast<uint32_t>(h.random(g.width)));
  for (uint32_t io : ios) {
    for (int k = 0; k < 3; ++k) {
      uint32_t row = static_cast<uint32_t>(h.random(g.rows()));
      uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
      array.add_stuck(row, phys_col(io, colsel, g.col_mux, g.mirror), h.chance(0.5));
    }
  }

  // wordline pieces wider than the spare columns, one per spare row
  for (uint32_t i = 0; i < g.spare_rows; ++i) {
    uint32_t row = static_cast<uint32_t>(h.random(g.rows()));
    uint32_t first = static_cast<uint32_t>(h.random(g.width * g.col_mux - 16));
    for (uint32_t c = first; c < first + 12 + g.spare_cols * g.col_mux; ++c) {
      array.add_stuck(row, c % (g.width * g.col_mux), h.chance(0.5));
    }
  }

  std::vector<PhysAddr> cells = array.fault_cells();
  std::vector<PhysCell> phys;
  for (const PhysAddr& cell : cells) phys.push_back({cell.row, cell.col});
  std::vector<FailCell> fails = cells_to_fails(g, phys);
  RepairSolution solution;
  bool ok = repair_search(g, fails, &solution);
  h.check(ok, "macro %d: injected faults are repairable", macro);
  h.info("macro %d (%u x %u mux %u, %u+%u spares): %zu stuck cells, repair %s", macro, g.depth,
         g.width, g.col_mux, g.spare_cols, g.spare_rows, cells.size(),
         describe_word(solution.word).c_str());
  return solution.word;
}

// Every address of the faulty rows and spread addresses of the rest
std::vector<uint32_t> traffic_addresses(MemBench& bench, int macro, int spread) {
  const RepairGeom g = bench.geom(macro);
  std::set<uint32_t> addrs = {0, g.depth - 1};
  for (const PhysAddr& cell : bench.array(macro).fault_cells()) {
    if (cell.row >= g.rows()) continue;
    for (uint32_t c = 0; c < g.col_mux; ++c) addrs.insert(cell.row * g.col_mux + c);
  }
  for (int k = 0; k < spread; ++k) addrs.insert(static_cast<uint32_t>(bench.h.random(g.depth)));
  std::vector<uint32_t> list(addrs.begin(), addrs.end());
  std::shuffle(list.begin(), list.end(), bench.h.rng());
  return list;
}

}  // namespace

// Repairs by REPAIR packet, then functional traffic through the steering
CPN_TEST(mem_func_repair) {
  MemBench bench(h);
  h.set_watchdog(400000);
  h.check(bench.boot(), "boot load ends");

  std::vector<std::pair<int, uint64_t>> entries;
  for (int m = 0; m < bench.macros(); ++m) entries.push_back({m, inject_repairable(bench, m)});
  if (bench.macros() < 512) entries.push_back({bench.macros(), 0x0123456789ULL});
  h.info("sending REPAIR with %zu entries", entries.size());
  bench.repair(entries);

  for (int m = 0; m < bench.macros(); ++m) {
    bench.queue_fill_and_check(m, traffic_addresses(bench, m, bench.geom(m).depth > 1024 ? 600 : 64));
  }
  h.info("running functional traffic");
  bool ok = bench.run_traffic(200000);
  h.info("%llu reads and %llu raw accesses checked",
         static_cast<unsigned long long>(bench.reads_checked()),
         static_cast<unsigned long long>(bench.raw_checked()));
  h.check(ok, "functional reads through the repair match the model");

  // move the repair and check again with the same stuck cells
  for (auto& entry : entries) entry.second = 0;
  entries.resize(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) {
    bench.array(m).clear_faults();
    entries[m].second = inject_repairable(bench, m);
  }
  bench.repair(entries);
  for (int m = 0; m < bench.macros(); ++m) bench.queue_fill_and_check(m, traffic_addresses(bench, m, 64));
  h.check(bench.run_traffic(200000), "functional reads after a second repair match the model");
}

// A REPAIR packet that fails its CRC changes no repair register
CPN_TEST(mem_repair_crc_drop) {
  MemBench bench(h);
  h.set_watchdog(100000);
  h.check(bench.boot(), "boot load ends");
  bench.repair({{0, 0x1ULL << 8 | 3}});
  size_t changes_before = bench.word_changes().size();

  TxPacket bad;
  bad.type = PKT_REPAIR;
  bad.ack_req = true;
  std::vector<std::pair<int, uint64_t>> entries;
  for (int m = 0; m < bench.macros(); ++m) entries.push_back({m, 0x1ULL << 8 | 5});
  bad.payload = repair_payload(entries);
  bad.flip_body_bits = {37};
  bad.seq = h.sender().next_seq();
  h.info("sending REPAIR with a CRC error, seq %u", *bad.seq);
  h.send(bad);
  std::optional<ErrorInfo> error = h.wait_error(5000);
  if (h.check(error.has_value(), "ERROR for the bad REPAIR")) {
    h.check(error->cause == CAUSE_CRC, "cause %s, expected CRC", cause_name(error->cause));
  }
  h.cycles(200);
  h.check(bench.word_changes().size() == changes_before, "no repair word changed (%zu changes)",
          bench.word_changes().size() - changes_before);
  bench.check_repair_words("after the dropped REPAIR");
  for (int m = 0; m < bench.macros(); ++m) bench.check_repair_register(m, "after the dropped REPAIR");

  // the same packet sent clean is applied
  h.info("sending the same REPAIR clean");
  bench.repair(entries);
  for (int m = 0; m < bench.macros(); ++m) bench.check_repair_register(m, "after the clean REPAIR");
  uint64_t word = 0;
  uint32_t flags = 0;
  if (h.check(bench.read_repair_register(bench.macros(), &word, &flags), "read of a missing macro ends")) {
    h.check(((flags >> 4) & 3) == 3 && word == 0, "missing macro: status %u word %016llx",
            (flags >> 4) & 3, static_cast<unsigned long long>(word));
  }
}

// Upsets in one copy of the repair word, modified flag and spare state under functional
// traffic. The steering and repair_word must not move, and each copy is reloaded at the
// next edge.
CPN_TEST(mem_repair_upset) {
  MemBench bench(h);
  h.set_watchdog(400000);
  h.check(bench.boot(), "boot load ends");
  std::vector<std::pair<int, uint64_t>> entries;
  for (int m = 0; m < bench.macros(); ++m) entries.push_back({m, inject_repairable(bench, m)});
  bench.repair(entries);

  // Queue three rounds of traffic per macro, and more rounds while the longest queue is
  // short of kMinOps accesses. One access issues per macro and cycle, so the queue
  // length sets how long the upsets run, and a lone 64-word macro would otherwise end
  // its traffic before 30 upsets are made.
  constexpr size_t kMinOps = 1000;
  std::vector<size_t> queued(bench.macros(), 0);
  auto queue_round = [&bench, &queued](int m) {
    std::vector<uint32_t> addrs = traffic_addresses(bench, m, 200);
    bench.queue_fill_and_check(m, addrs);
    queued[m] += 2 * addrs.size();
  };
  for (int m = 0; m < bench.macros(); ++m) {
    for (int round = 0; round < 3; ++round) queue_round(m);
  }
  int extra_rounds = 0;
  while (*std::max_element(queued.begin(), queued.end()) < kMinOps) {
    for (int m = 0; m < bench.macros(); ++m) queue_round(m);
    ++extra_rounds;
  }
  h.info("%zu accesses queued at the busiest macro, %d rounds added",
         *std::max_element(queued.begin(), queued.end()), extra_rounds);
  const size_t changes_before = bench.word_changes().size();

  // Inject from a cycle hook while run_traffic waits. The hook outlives the test body, so
  // its state is shared and switched off at the end.
  struct Plan {
    bool active = true;
    int made = 0;
    uint64_t next = 0;
  };
  auto plan = std::make_shared<Plan>();
  const int macros = bench.macros();
  const int targets[3] = {VOTED_REPAIR_WORD, VOTED_MODIFIED, VOTED_STATE};
  h.on_cycle([&h, plan, macros, targets] {
    if (!plan->active || h.upset_busy() || h.cycle() < plan->next) return;
    int target = targets[plan->made % 3];
    h.watch_voted(target, static_cast<int>(h.random(macros)));
    if (h.start_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(1 << 16)))) {
      ++plan->made;
      plan->next = h.cycle() + 6 + h.random(20);
    }
  });
  h.info("running functional traffic with upsets");
  bool ok = bench.run_traffic(200000);
  plan->active = false;
  h.wait_until([&h] { return !h.upset_busy(); }, 100, "the last upset check");
  h.watch_voted(VOTED_NONE, 0);
  h.info("%d upsets, %lu checked, %llu reads and %llu raw accesses checked", plan->made,
         static_cast<unsigned long>(h.upsets_checked()),
         static_cast<unsigned long long>(bench.reads_checked()),
         static_cast<unsigned long long>(bench.raw_checked()));
  h.check(ok, "functional reads and raw accesses under upsets match the model");
  h.check(plan->made >= 30, "only %d upsets were made under traffic", plan->made);
  h.check(h.upsets_checked() == static_cast<uint64_t>(plan->made), "%lu of %d upsets checked",
          static_cast<unsigned long>(h.upsets_checked()), plan->made);
  h.check(bench.word_changes().size() == changes_before, "repair_word changed %zu times",
          bench.word_changes().size() - changes_before);
  bench.check_repair_words("after the upsets");
  for (int m = 0; m < bench.macros(); ++m) bench.check_repair_register(m, "after the upsets");
}

// REPAIR sent in the first cycles after reset takes effect after the boot load
CPN_TEST(mem_repair_early) {
  MemBench bench(h);
  h.set_watchdog(100000);
  std::vector<uint64_t> image(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) image[m] = 0x1ULL << 8 | ((m + 3) % 8);
  uint64_t release = bench.reset_with_image(image);
  std::vector<std::pair<int, uint64_t>> entries;
  for (int m = 0; m < bench.macros(); ++m) entries.push_back({m, 0x1ULL << 8 | (m % 8)});

  // queue every entry at once, at most 341 entries to a packet
  std::vector<uint32_t> seqs;
  for (size_t first = 0; first < entries.size(); first += 341) {
    std::vector<std::pair<int, uint64_t>> part(
        entries.begin() + first, entries.begin() + std::min(entries.size(), first + 341));
    TxPacket packet;
    packet.type = PKT_REPAIR;
    packet.payload = repair_payload(part);
    packet.ack_req = true;
    seqs.push_back(h.sender().queue(packet));
  }
  h.info("%zu REPAIR packets queued %llu cycles after the release", seqs.size(),
         static_cast<unsigned long long>(h.cycle() - release));

  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  uint64_t ready_cycle = h.cycle();
  h.info("repair_ready at cycle %llu", static_cast<unsigned long long>(ready_cycle - release));
  for (uint32_t seq : seqs) {
    std::optional<AckInfo> ack = h.wait_ack(seq, 20000);
    h.check(ack.has_value(), "ACK of the early REPAIR seq %u", seq);
  }

  // LOADs land before repair_ready, the packet's WRITEs after it
  int early = 0;
  for (const auto& change : bench.word_changes()) {
    if (change.cycle <= release) continue;
    bool before = change.cycle < ready_cycle;
    uint64_t expected = before ? image[change.macro] : entries[change.macro].second;
    if (change.word != expected && ++early <= 5) {
      h.fail("repair_word[%d] became %s at cycle %llu (%s repair_ready), expected %s", change.macro,
             describe_word(change.word).c_str(), static_cast<unsigned long long>(change.cycle),
             before ? "before" : "after", describe_word(expected).c_str());
    }
  }
  for (const auto& entry : entries) {
    bench.state(entry.first).apply(bench.geom(entry.first), RbOp::kWrite, entry.second, 0);
  }
  h.cycles(4);
  bench.check_repair_words("after the early REPAIR");
  bench.check_repair_register(0, "after the early REPAIR");
}

// The boot load of every macro from the OTP image, and its time
CPN_TEST(mem_boot_load_time) {
  MemBench bench(h);
  h.set_watchdog(100000);

  // image of a random repair word per macro
  std::vector<uint64_t> words(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) {
    const RepairGeom g = bench.geom(m);
    int col_io[4] = {-1, -1, -1, -1};
    int row_addr[2] = {-1, -1};
    const bool none[4] = {false, false, false, false};
    col_io[0] = static_cast<int>(h.random(g.width));
    if (g.spare_rows) row_addr[0] = static_cast<int>(h.random(g.rows()));
    words[m] = encode_repair_word(col_io, row_addr, none, none);
  }
  OtpModel::instance().set_image(build_otp_image(words));
  h.info("OTP image of %zu words for %d macros", OtpModel::instance().image().size(), bench.macros());

  // reset and time the load from the release
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  uint64_t release = h.cycle();
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  uint64_t took = h.cycle() - release;
  std::printf("Boot load: %llu cycles for %d macros (requirement 6000)\n",
              static_cast<unsigned long long>(took), bench.macros());
  h.check(took <= 6000, "boot load took %llu cycles", static_cast<unsigned long long>(took));
  h.check(OtpModel::instance().requests == OtpModel::instance().image().size(),
          "the loader read %llu OTP words of %zu", static_cast<unsigned long long>(OtpModel::instance().requests),
          OtpModel::instance().image().size());

  // every word is in place when repair_ready is seen
  for (int m = 0; m < bench.macros(); ++m) bench.state(m).apply(bench.geom(m), RbOp::kLoad, words[m], 0);
  bench.check_repair_words("when repair_ready rises");
  h.check(!h.irq_uncorrectable(), "no uncorrectable interrupt after a clean image");
  uint32_t status = h.reg_read(0x05 * 4);
  h.check((status & 1) == 1 && ((status >> 1) & 3) == 1, "STATUS %08x: ready and boot clean", status);
  bench.check_repair_register(bench.macros() - 1, "after the boot load");
}

// A bad OTP image leaves every repair word zero and raises the interrupt
CPN_TEST(mem_boot_bad_image) {
  MemBench bench(h);
  h.set_watchdog(100000);
  std::vector<uint64_t> words(bench.macros(), 0x1ULL << 8 | 2);
  std::vector<uint32_t> image = build_otp_image(words);

  // a flipped stored header bit is ignored and one body symbol error is corrected
  image[1] ^= 0x40;
  image[5] ^= 0x100;
  OtpModel::instance().set_image(image);
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  for (int m = 0; m < bench.macros(); ++m) bench.state(m).apply(bench.geom(m), RbOp::kLoad, words[m], 0);
  bench.check_repair_words("after a clean image with one corrected symbol");
  h.check(!h.irq_uncorrectable(), "no uncorrectable interrupt after a corrected image");

  // spoil 44 symbols of the first codeword, far past t = 16
  for (int k = 0; k < 11; ++k) image[2 + k] ^= 0x5A5A5A5Au;
  OtpModel::instance().set_image(image);
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");
  for (int m = 0; m < bench.macros(); ++m) bench.state(m) = RepairState();
  h.cycles(2);
  bench.check_repair_words("after a bad image");
  uint32_t status = h.reg_read(0x05 * 4);
  h.check(((status >> 1) & 3) == 2, "STATUS %08x: boot image bad", status);
  uint32_t irq = h.reg_read(0x0C * 4);
  h.check((irq >> 1) & 1, "IRQ_STATUS %08x has UNCORRECTABLE", irq);
}
