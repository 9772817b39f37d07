// Repair scrub and soft-repair tests

#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <optional>
#include <set>

#include "../model/cpn_harness.h"
#include "../model/cpn_packet.h"
#include "../model/mem/cpn_mem_bench.h"
#include "../model/mem/cpn_otp_model.h"
#include "../model/mem/cpn_repair_hooks.h"
#include "../model/mem/cpn_scrub_model.h"
#include "repair_util.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::mem;
using namespace cpn::repair_test;

namespace {

// Interrupt bits
constexpr uint32_t kIrqUnrepairable = 1u << 0;
constexpr uint32_t kIrqUncorrectable = 1u << 1;
constexpr uint32_t kIrqScrubMismatch = 1u << 2;
constexpr uint32_t kIrqAll = kIrqUnrepairable | kIrqUncorrectable | kIrqScrubMismatch;

constexpr int kImageT = 16;
constexpr int kOtpLatency = 4;
constexpr uint64_t kPassBound512 = 6500;

bool flight(Harness& h) { return h.cfg().build == 1; }

// Random repair word that uses some of the macro's own spares
uint64_t random_word(Harness& h, const RepairGeom& g) {
  int col_io[4] = {-1, -1, -1, -1};
  int row_addr[2] = {-1, -1};
  const bool none[4] = {false, false, false, false};
  std::set<int> ios;
  for (uint32_t j = 0; j < g.spare_cols; ++j) {
    if (!h.chance(0.6)) continue;
    int io = static_cast<int>(h.random(g.width));
    if (ios.insert(io).second) col_io[j] = io;
  }
  for (uint32_t i = 0; i < g.spare_rows; ++i) {
    if (h.chance(0.5)) row_addr[i] = static_cast<int>(h.random(g.rows()));
  }
  return encode_repair_word(col_io, row_addr, none, none);
}

std::vector<uint64_t> random_image(MemBench& bench) {
  std::vector<uint64_t> words(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) words[m] = random_word(bench.h, bench.geom(m));
  return words;
}

// A different word for the same macro, as an upset of all three copies would leave it
uint64_t other_word(Harness& h, const RepairGeom& g, uint64_t word) {
  for (int attempt = 0; attempt < 20; ++attempt) {
    uint64_t other = random_word(h, g);
    if (other != word) return other;
  }
  return word ^ (uint64_t{1} << 8);
}

// Stores an image, resets and waits for the boot load; the model follows with LOADs.
// Returns the cycle in which repair_ready was first seen, zero on timeout.
uint64_t boot_image(MemBench& bench, const std::vector<uint64_t>& words) {
  Harness& h = bench.h;
  bench.reset_with_image(words);
  bool ready = h.wait_until([&h] { return h.repair_ready(); }, 20000, "repair_ready");
  const uint64_t ready_cycle = h.cycle();
  for (int m = 0; m < bench.macros(); ++m) bench.state(m).apply(bench.geom(m), RbOp::kLoad, words[m], 0);
  h.cycles(2);
  bool ok = bench.check_repair_words("after the boot load");
  return ready && ok ? ready_cycle : 0;
}

// Forces all three copies of a repair word and waits until the port shows it
bool force_word(MemBench& bench, int macro, uint64_t word) {
  Harness& h = bench.h;
  RepairHooks& hooks = RepairHooks::instance();
  if (!h.wait_until([&hooks] { return !hooks.force_busy(); }, 100, "the previous force")) return false;
  hooks.force_word(macro, word);
  bool seen = h.wait_until([&h, macro, word] { return h.repair_word(macro) == word; }, 20,
                           "repair_word to show the forced word");
  bench.state(macro).word = word;
  return h.check(seen, "repair_word[%d] shows the word forced into all three copies", macro);
}

// Reads of a few known addresses in every cycle, for event storms
MemBench::Generator storm_traffic(MemBench& bench, int macro) {
  auto count = std::make_shared<uint32_t>(0);
  MemBench* bench_ptr = &bench;
  return [bench_ptr, macro, count](FuncOp* op) {
    MemBench& b = *bench_ptr;
    const uint32_t addr = (*count < 8) ? *count : static_cast<uint32_t>(b.h.random(8));
    op->we = *count < 8;
    op->addr = addr;
    op->data = op->we ? b.random_data(b.geom(macro).width) : RawBits();
    ++*count;
    return true;
  };
}

// Scrub passes as seen at the OTP port: a pass starts with the request of OTP word 0
// once the boot load has ended
class PassWatch {
 public:
  explicit PassWatch(MemBench& bench) : bench_(bench), h_(bench.h) {
    OtpModel::instance().on_request = [this](uint32_t addr) {
      if (addr != 0) return;
      if (h_.repair_ready()) {
        starts_.push_back(h_.cycle());
      } else {
        ++boot_reads_;
      }
    };
  }
  ~PassWatch() { OtpModel::instance().on_request = nullptr; }

  size_t passes() const { return starts_.size(); }
  uint64_t start(size_t index) const { return starts_.at(index); }
  int boot_reads() const { return boot_reads_; }
  void forget() { starts_.clear(); }

  // Longest pass without other repair-bus traffic, by the formula of the specification
  uint64_t bound() const {
    const uint64_t macros = static_cast<uint64_t>(bench_.macros());
    const uint64_t body = 2 * macros + 1;
    const uint64_t data = static_cast<uint64_t>(rs_data_words(kImageT));
    const uint64_t parity = static_cast<uint64_t>(rs_parity_words(kImageT));
    const uint64_t codewords = (body + data - 1) / data;
    const uint64_t words = 2 + body + parity * codewords;
    const uint64_t last = body - data * (codewords - 1) + parity;
    const uint64_t depth = macros <= 8 ? 0 : macros <= 64 ? 1 : 2;
    return 4 * words + kOtpLatency + 2 * kImageT + last + 3 * macros + 4 * depth + 40;
  }

  // Is the cycle inside a pass, taking each pass at its longest
  bool in_pass(uint64_t cycle) const {
    for (uint64_t start : starts_) {
      if (cycle >= start && cycle < start + bound()) return true;
    }
    return false;
  }

  // Waits until pass index has started and, with settle, until it must have ended
  bool wait_pass(size_t index, uint64_t max_cycles, bool settle = true) {
    bool started = h_.wait_until([this, index] { return starts_.size() > index; }, max_cycles,
                                 "a scrub pass to start");
    if (!started) return false;
    const uint64_t end = start(index) + bound() + 64;
    if (settle && h_.cycle() < end) h_.cycles(end - h_.cycle());
    return true;
  }

 private:
  MemBench& bench_;
  Harness& h_;
  std::vector<uint64_t> starts_;
  int boot_reads_ = 0;
};

// Applies one scrub pass to the model with the image the OTP holds
ScrubPass model_pass(MemBench& bench, bool image_read_clean = true) {
  std::vector<RepairGeom> geoms;
  std::vector<RepairState> states;
  for (int m = 0; m < bench.macros(); ++m) {
    geoms.push_back(bench.geom(m));
    states.push_back(bench.state(m));
  }
  std::optional<std::vector<uint64_t>> image;
  if (image_read_clean) image = decode_otp_image(OtpModel::instance().image(), bench.macros());
  ScrubPass pass = scrub_pass(geoms, states, image);
  for (int m = 0; m < bench.macros(); ++m) bench.state(m) = states[m];
  return pass;
}

uint32_t read_irq(Harness& h) { return h.reg_read(REG_IRQ_STATUS); }

void clear_irq(Harness& h) { h.reg_write(REG_IRQ_STATUS, kIrqAll); }

// Pending and aged bits of one spare column, from a repair-register read
bool spare_state(MemBench& bench, int macro, int spare, bool* pending, bool* aged) {
  uint64_t word = 0;
  uint32_t flags = 0;
  if (!bench.read_repair_register(macro, &word, &flags)) return false;
  *pending = (flags >> (8 + spare)) & 1;
  *aged = (flags >> (12 + spare)) & 1;
  return true;
}

// Every accepted event is taken or lost once the wrappers and the collector are quiet,
// and neither count moves while no event arrives
bool check_event_counts(MemBench& bench, const char* when) {
  Harness& h = bench.h;
  uint64_t accepted = 0;
  for (int m = 0; m < bench.macros(); ++m) accepted += bench.ecc_events_accepted(m);
  const uint64_t levels = bench.macros() <= 8 ? 1 : bench.macros() <= 64 ? 2 : 3;
  const uint64_t at_ports = RepairHooks::instance().ecc_events();
  h.cycles(8 * (1ull << (3 * levels)) + 8);
  const uint64_t taken = h.reg_read(kEccEvents);
  const uint64_t lost = h.reg_read(kEccLost);
  h.info("%s: %llu events accepted, ECC_EVENTS %llu, ECC_LOST %llu", when,
         static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(taken),
         static_cast<unsigned long long>(lost));
  bool ok = h.check(taken + lost == accepted, "%s: ECC_EVENTS %llu + ECC_LOST %llu, expected %llu",
                    when, static_cast<unsigned long long>(taken),
                    static_cast<unsigned long long>(lost), static_cast<unsigned long long>(accepted));
  h.cycles(1000);
  const uint64_t taken_later = h.reg_read(kEccEvents);
  const uint64_t lost_later = h.reg_read(kEccLost);
  ok &= h.check(taken_later == taken && lost_later == lost,
                "%s: ECC_EVENTS %llu and ECC_LOST %llu 1,000 cycles later with no event at the ports",
                when, static_cast<unsigned long long>(taken_later),
                static_cast<unsigned long long>(lost_later));
  ok &= h.check(RepairHooks::instance().ecc_events() == at_ports, "%s: events at the ports while quiet",
                when);
  return ok;
}

}  // namespace

// Ground build: no scrub and no soft repair. A word forced into all three copies stays,
// the interval and threshold change nothing, and the flight registers read zero.
CPN_TEST(repair_ground_no_scrub) {
  MemBench bench(h);
  h.set_watchdog(300000);
  if (!h.check(!flight(h), "this test is for the ground build")) return;
  PassWatch passes(bench);
  std::vector<uint64_t> image = random_image(bench);
  h.check(boot_image(bench, image) != 0, "boot load of a random image");
  const uint64_t boot_requests = OtpModel::instance().requests;

  h.reg_write(REG_IRQ_ENABLE, kIrqAll);
  h.reg_write(kScrubInterval, 1500);
  h.reg_write(kSoftThreshold, 2);
  h.check(h.reg_read(kScrubInterval) == 1500 && h.reg_read(kSoftThreshold) == 2,
          "SCRUB_INTERVAL and SOFT_THRESHOLD read back");
  const int macro = pick_macro(bench, 2, 1024);
  if (!h.check(macro >= 0, "a macro with two spare columns")) return;
  const RepairGeom g = bench.geom(macro);
  const uint64_t forced = other_word(h, g, image[macro]);
  h.info("forcing macro %d from %s to %s", macro, describe_word(image[macro]).c_str(),
         describe_word(forced).c_str());
  force_word(bench, macro, forced);

  // stuck column under live traffic for several intervals
  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
  bench.add_stuck_column(macro, io, colsel, h.chance(0.5));
  bench.set_generator(macro, memory_traffic(bench, macro, 2, std::make_shared<TrafficControl>()));
  RepairHooks::instance().clear_ecc_events();
  bench.start_traffic(false);
  h.cycles(6000);
  bool drained = bench.stop_traffic();
  h.info("%llu reads checked, %llu corrected, %llu ECC events at the ports",
         static_cast<unsigned long long>(bench.reads_checked()),
         static_cast<unsigned long long>(bench.corrected_reads(macro)),
         static_cast<unsigned long long>(RepairHooks::instance().ecc_events()));
  h.check(drained && bench.data_errors() == 0, "every read is right or corrected at the stuck column");
  h.check(bench.corrected_reads(macro) > 10, "only %llu corrected reads",
          static_cast<unsigned long long>(bench.corrected_reads(macro)));
  h.check(RepairHooks::instance().ecc_events() == bench.ecc_events_sent(macro),
          "%llu ECC events at the ports, %llu sent",
          static_cast<unsigned long long>(RepairHooks::instance().ecc_events()),
          static_cast<unsigned long long>(bench.ecc_events_sent(macro)));

  // nothing read the OTP again, restored the word or added a spare
  h.check(passes.passes() == 0 && OtpModel::instance().requests == boot_requests,
          "the OTP was read %llu times after the boot load",
          static_cast<unsigned long long>(OtpModel::instance().requests - boot_requests));
  bench.check_repair_words("after the forced word and the ECC events");
  bench.check_repair_register(macro, "after the forced word");
  h.check(!h.irq_scrub_mismatch() && !h.irq_unrepairable(), "no scrub-mismatch or unrepairable interrupt");
  h.check((read_irq(h) & kIrqAll) == 0, "IRQ_STATUS clear");
  for (uint32_t address = kScrubStatus; address <= kEccLost; address += 4) {
    uint32_t value = h.reg_read(address);
    h.check(value == 0, "register 0x%02x reads %08x in the ground build", address / 4, value);
  }
}

// A word changed in all three copies is restored by the next pass, which raises the
// interrupt and reports the count and the first macro. A modified macro is left alone.
// Passes follow the interval, and interval zero stops them.
CPN_TEST(repair_scrub_restore) {
  MemBench bench(h);
  h.set_watchdog(400000);
  PassWatch passes(bench);
  std::vector<uint64_t> image = random_image(bench);
  const uint64_t ready = boot_image(bench, image);
  h.check(ready != 0, "boot load of a random image");
  h.reg_write(REG_IRQ_ENABLE, kIrqAll);

  // force two macros and modify a third by REPAIR
  std::vector<int> forced;
  for (int m = bench.macros() - 1; m >= 0 && forced.size() < 2; m -= 2) forced.push_back(m);
  const uint64_t forced_at = h.cycle();
  for (int m : forced) {
    uint64_t word = other_word(h, bench.geom(m), image[m]);
    h.info("forcing macro %d to %s", m, describe_word(word).c_str());
    force_word(bench, m, word);
  }
  const int modified = bench.macros() > 2 ? 0 : -1;
  if (modified >= 0) bench.repair({{modified, other_word(h, bench.geom(modified), image[modified])}});

  // the first pass starts I + 2 cycles after repair_ready
  const uint32_t interval = static_cast<uint32_t>(h.cycle() - ready) + 3000;
  h.reg_write(kScrubInterval, interval);
  if (!h.check(passes.wait_pass(0, interval + 1000, false), "first scrub pass")) return;
  const int64_t offset = static_cast<int64_t>(passes.start(0) - ready) - (interval + 2);
  h.info("first pass started %llu cycles after repair_ready with an interval of %u",
         static_cast<unsigned long long>(passes.start(0) - ready), interval);
  h.check(offset >= -1 && offset <= 1, "first pass %lld cycles off I + 2 after repair_ready",
          static_cast<long long>(offset));
  ScrubStatus status = read_scrub_status(h);
  h.check(status.busy && status.passes == 0, "SCRUB_STATUS during the pass: busy %d passes %u",
          status.busy, status.passes);
  passes.wait_pass(0, 0);
  ScrubPass pass = model_pass(bench);
  bench.check_repair_words("after the first scrub pass");
  h.check(pass.restored.size() == forced.size(), "model restored %zu macros", pass.restored.size());
  status = read_scrub_status(h);
  h.check(!status.busy && status.last == 1 && status.passes == 1,
          "SCRUB_STATUS after a clean pass: busy %d last %u passes %u", status.busy, status.last,
          status.passes);
  const uint32_t mismatch = h.reg_read(kScrubMismatch);
  h.check((mismatch & 0xFFFF) == forced.size() && (mismatch >> 16 & 0x1FF) == static_cast<uint32_t>(pass.first_mismatch),
          "SCRUB_MISMATCH %08x, expected count %zu and first macro %d", mismatch, forced.size(),
          pass.first_mismatch);
  h.check(h.irq_scrub_mismatch(), "irq_scrub_mismatch after a pass that restored");
  uint32_t irq = read_irq(h);
  h.check((irq & kIrqAll) == kIrqScrubMismatch, "IRQ_STATUS %08x after a restoring pass", irq);
  for (int m : forced) bench.check_repair_register(m, "after the restore");

  // each forced word came back within one interval and one pass of the force, counted
  // from the interval's start at repair_ready
  for (int m : forced) {
    uint64_t restored_at = 0;
    for (const auto& change : bench.word_changes()) {
      if (change.macro == m && change.cycle > forced_at && change.word == image[m]) restored_at = change.cycle;
    }
    h.check(restored_at != 0 && restored_at <= ready + interval + 2 + passes.bound(),
            "macro %d restored at cycle %llu, the interval from repair_ready and one pass end at %llu", m,
            static_cast<unsigned long long>(restored_at),
            static_cast<unsigned long long>(ready + interval + 2 + passes.bound()));
  }
  if (modified >= 0) bench.check_repair_register(modified, "modified macro after a pass");

  // a pass that finds nothing raises nothing
  h.reg_write(kScrubMismatch, 0);
  h.check(h.reg_read(kScrubMismatch) == 0, "SCRUB_MISMATCH cleared by a write");
  clear_irq(h);
  if (!h.check(passes.wait_pass(1, interval + 2000), "second scrub pass")) return;
  pass = model_pass(bench);
  h.check(pass.restored.empty(), "model restored %zu macros in the second pass", pass.restored.size());
  bench.check_repair_words("after the second scrub pass");
  h.check(h.reg_read(kScrubMismatch) == 0, "SCRUB_MISMATCH zero after a pass with nothing to restore");
  h.check(!h.irq_scrub_mismatch() && (read_irq(h) & kIrqAll) == 0,
          "no interrupt after a pass with nothing to restore");
  const uint64_t apart = passes.start(1) - passes.start(0);
  h.check(apart >= interval + 2 && apart <= interval + 2 + passes.bound(),
          "passes %llu cycles apart with an interval of %u", static_cast<unsigned long long>(apart),
          interval);

  // interval zero stops the passes, and a value below the count starts one at once
  h.reg_write(kScrubInterval, 0);
  const size_t seen = passes.passes();
  h.cycles(2 * interval);
  h.check(passes.passes() == seen, "%zu passes started after the interval was set to zero",
          passes.passes() - seen);
  const size_t before = passes.passes();
  const uint64_t written = h.cycle();
  h.reg_write(kScrubInterval, 100);
  h.check(passes.wait_pass(before, 200, false), "a pass at once after an interval below the count");
  if (passes.passes() > before) {
    h.info("pass started %llu cycles after the write returned",
           static_cast<unsigned long long>(passes.start(before) - written));
  }
  h.reg_write(kScrubInterval, 0);
}

// Upsets of one copy of the repair word, modified flag and spare state while patterns
// stream and scrub passes run: voting corrects each, the port never moves and no pass
// restores anything
CPN_TEST(repair_scrub_upset) {
  MemBench bench(h);
  h.set_watchdog(1500000);
  PassWatch passes(bench);
  std::vector<uint64_t> image = random_image(bench);
  h.check(boot_image(bench, image) != 0, "boot load of a random image");
  h.reg_write(REG_IRQ_ENABLE, kIrqAll);
  h.reg_write(kScrubInterval, 300);
  const size_t changes_before = bench.word_changes().size();

  ScanSession scan(h);
  const int frames = 10;
  for (int k = 0; k < h.cfg().num_nodes; ++k) scan.set_all_chains(k, frames - k % 3);
  scan.configure_all(frames, frames, true, 32, true);
  h.sender().flush(50000);
  scan.add_patterns(60, 0.02, 0.05);
  scan.send_stream(0, TxPacket(), nullptr, 96);

  const int targets[3] = {VOTED_REPAIR_WORD, VOTED_MODIFIED, VOTED_STATE};
  int upsets = 0;
  int in_pass = 0;
  while (!(h.sender().all_sent() && h.scan().idle()) && upsets < 600) {
    const int macro = static_cast<int>(h.random(bench.macros()));
    h.watch_voted(targets[upsets % 3], macro);
    h.cycles(2 + h.random(20));
    if (!h.start_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(1 << 16)))) break;
    if (passes.in_pass(h.cycle())) ++in_pass;
    if (!h.wait_until([&h] { return !h.upset_busy(); }, 100, "the upset check")) break;
    ++upsets;
  }
  h.watch_voted(VOTED_NONE, 0);
  scan.finish(400000);
  h.reg_write(kScrubInterval, 0);
  h.info("%d upsets, %d during a scrub pass, %lu checked, %zu passes, %lu shifts checked", upsets,
         in_pass, static_cast<unsigned long>(h.upsets_checked()), passes.passes(),
         static_cast<unsigned long>(h.scan().shifts_seen()));
  h.check(upsets >= 60, "only %d upsets", upsets);
  h.check(in_pass >= 5, "only %d upsets fell in a scrub pass", in_pass);
  h.check(h.upsets_checked() == static_cast<uint64_t>(upsets), "%lu of %d upsets checked",
          static_cast<unsigned long>(h.upsets_checked()), upsets);
  h.check(bench.word_changes().size() == changes_before, "repair_word changed %zu times",
          bench.word_changes().size() - changes_before);
  h.check(h.reg_read(kScrubMismatch) == 0, "SCRUB_MISMATCH zero after upsets");
  h.check(!h.irq_scrub_mismatch() && (read_irq(h) & kIrqAll) == 0, "no interrupt from upsets");
  bench.check_repair_words("after the upsets");
}

// A bad image at a scrub pass changes nothing and raises the uncorrectable interrupt.
// The next pass reads a clean image and restores.
CPN_TEST(repair_scrub_bad_image) {
  MemBench bench(h);
  h.set_watchdog(400000);
  PassWatch passes(bench);
  std::vector<uint64_t> image = random_image(bench);
  h.check(boot_image(bench, image) != 0, "boot load of a random image");
  h.reg_write(REG_IRQ_ENABLE, kIrqAll);
  const int macro = static_cast<int>(h.random(bench.macros()));
  force_word(bench, macro, other_word(h, bench.geom(macro), image[macro]));

  // spoil the next read of the first codeword far past t = 16
  std::vector<uint32_t> spoiled = OtpModel::instance().image();
  for (uint32_t k = 0; k < 11; ++k) {
    OtpModel::instance().corrupt_next_read(2 + k, 0x5A5A5A5Au);
    spoiled[2 + k] ^= 0x5A5A5A5Au;
  }
  h.check(!decode_otp_image(spoiled, bench.macros()).has_value(), "the model finds the spoiled image bad");
  const uint32_t interval = 2500;
  h.reg_write(kScrubInterval, interval);
  if (!h.check(passes.wait_pass(0, interval + 8000), "first scrub pass")) return;
  model_pass(bench, false);
  bench.check_repair_words("after a pass with a bad image");
  h.check(h.irq_uncorrectable() && !h.irq_scrub_mismatch(), "uncorrectable interrupt only");
  uint32_t irq = read_irq(h);
  h.check((irq & kIrqAll) == kIrqUncorrectable, "IRQ_STATUS %08x after a bad image", irq);
  ScrubStatus status = read_scrub_status(h);
  h.check(!status.busy && status.last == 2 && status.passes == 1,
          "SCRUB_STATUS after a bad pass: busy %d last %u passes %u", status.busy, status.last,
          status.passes);
  const uint32_t boot = h.reg_read(REG_STATUS);
  h.check((boot & 1) && ((boot >> 1) & 3) == 1, "STATUS %08x keeps repair_ready and a clean boot", boot);
  h.check(h.repair_ready(), "repair_ready stays high");
  for (int cause = 1; cause <= 0xA; ++cause) {
    uint32_t count = h.reg_read(REG_ERR_BASE + 4 * cause);
    h.check(count == 0, "error counter of cause %d reads %u after a bad image", cause, count);
  }
  clear_irq(h);

  // a few corrected symbols make no difference, and this pass restores
  OtpModel::instance().corrupt_next_read(5, 0x00FF0000u);
  if (!h.check(passes.wait_pass(1, interval + 2000), "second scrub pass")) return;
  model_pass(bench);
  bench.check_repair_words("after a pass with a corrected image");
  h.check(h.irq_scrub_mismatch() && !h.irq_uncorrectable(), "scrub-mismatch interrupt only");
  status = read_scrub_status(h);
  h.check(status.last == 1 && status.passes == 2, "SCRUB_STATUS last %u passes %u", status.last,
          status.passes);
  bench.check_repair_register(macro, "after the restore");
  h.reg_write(kScrubInterval, 0);
}

// REPAIR packets and MBIST runs with apply whose WRITE lands during a scrub pass. The
// WRITE sets modified, so the macro keeps the written word whatever the order.
CPN_TEST(repair_scrub_meets_writes) {
  MemBench bench(h);
  h.set_watchdog(4000000);
  PassWatch passes(bench);
  const uint32_t interval = 400;
  const MarchProgram program = MarchProgram::march_c_minus(0, false);
  int in_pass = 0;
  const int rounds = 10;
  for (int round = 0; round < rounds; ++round) {
    std::vector<uint64_t> image = random_image(bench);
    if (!h.check(boot_image(bench, image) != 0, "boot load, round %d", round)) return;
    passes.forget();
    h.reg_write(kScrubInterval, interval);

    // an unmodified macro that differs from the image
    const bool mbist = round % 2 == 1;
    const int macro = mbist ? pick_macro(bench, 1, 1024) : static_cast<int>(h.random(bench.macros()));
    const RepairGeom g = bench.geom(macro);
    const uint64_t forced = other_word(h, g, image[macro]);
    force_word(bench, macro, forced);
    const size_t changes = bench.word_changes().size();

    if (!mbist) {
      // REPAIR at a random point of a pass
      passes.wait_pass(passes.passes(), interval + 2000, false);
      h.cycles(h.random(passes.bound()));
      bench.repair({{macro, other_word(h, g, forced)}}, 20000);
    } else {
      // a stuck column that the analyzer repairs, applied at the end of the run
      bench.array(macro).clear_faults();
      const uint32_t io = static_cast<uint32_t>(h.random(g.width));
      const uint32_t column = phys_col(io, static_cast<uint32_t>(h.random(g.col_mux)), g.col_mux, g.mirror);
      const bool value = h.chance(0.5);
      for (uint32_t row = 0; row < g.raw_rows(); ++row) bench.array(macro).add_stuck(row, column, value);
      MbistOutcome outcome = bench.predict(macro, program, true, true);
      MbistCommand command;
      command.engine_mask = 1u << (macro / 32);
      command.serial = true;
      command.apply = true;
      command.load = true;
      command.macro_mask = 1u << (macro % 32);
      command.program = program;
      passes.wait_pass(passes.passes(), interval + 2000, false);
      h.cycles(h.random(interval));
      bench.send_mbist(command);
      auto result = bench.wait_result(400000);
      if (!h.check(result.has_value(), "MBIST_RESULT of macro %d", macro)) return;
      bench.check_serial_result(*result, macro / 32, macro, true, true, outcome);
      bench.array(macro).clear_faults();
    }

    // where the WRITE landed with respect to the passes
    for (size_t k = changes; k < bench.word_changes().size(); ++k) {
      const auto& change = bench.word_changes()[k];
      if (change.macro != macro || change.word != bench.state(macro).word) continue;
      for (size_t p = 0; p < passes.passes(); ++p) {
        if (change.cycle >= passes.start(p) && change.cycle < passes.start(p) + passes.bound()) {
          ++in_pass;
          h.info("round %d: %s WRITE to macro %d %llu cycles into a pass", round,
                 mbist ? "MBIST" : "REPAIR", macro,
                 static_cast<unsigned long long>(change.cycle - passes.start(p)));
        }
      }
      break;
    }
    passes.wait_pass(passes.passes(), interval + 2000);
    model_pass(bench);
    bench.check_repair_words("after a WRITE during the passes");
    bench.check_repair_register(macro, "after a WRITE during the passes");
  }
  h.info("%d of %d WRITEs landed during a pass", in_pass, rounds);
  h.check(in_pass >= rounds / 4, "only %d WRITEs landed during a pass", in_pass);
  h.reg_write(kScrubInterval, 0);
}

// rst_n at every point of a scrub pass: the pass ends, the boot load starts again from
// OTP word 0, the scrub registers are cleared and no pass follows until the interval is
// written again
CPN_TEST(repair_scrub_reset) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  PassWatch passes(bench);
  const uint32_t interval = 300;
  const int rounds = 8;
  for (int round = 0; round < rounds; ++round) {
    std::vector<uint64_t> image = random_image(bench);
    if (!h.check(boot_image(bench, image) != 0, "boot load, round %d", round)) return;
    passes.forget();
    h.reg_write(REG_IRQ_ENABLE, kIrqAll);
    const int macro = static_cast<int>(h.random(bench.macros()));
    force_word(bench, macro, other_word(h, bench.geom(macro), image[macro]));
    h.reg_write(kScrubInterval, interval);
    passes.wait_pass(0, interval + 2000, false);
    const uint64_t offset = passes.bound() * static_cast<uint64_t>(round) / rounds + h.random(8);
    h.cycles(offset);

    // reset and boot the same image
    const int boot_reads = passes.boot_reads();
    const uint64_t ready = boot_image(bench, image);
    h.info("round %d: rst_n %llu cycles into a pass, boot load ended %s", round,
           static_cast<unsigned long long>(offset), ready ? "clean" : "late");
    h.check(passes.boot_reads() == boot_reads + 1, "the boot load read OTP word 0 once again");
    bench.check_repair_register(macro, "after rst_n in a pass");
    ScrubStatus status = read_scrub_status(h);
    h.check(!status.busy && status.last == 0 && status.passes == 0,
            "SCRUB_STATUS after rst_n: busy %d last %u passes %u", status.busy, status.last,
            status.passes);
    h.check(h.reg_read(kScrubInterval) == 0 && h.reg_read(kScrubMismatch) == 0,
            "SCRUB_INTERVAL and SCRUB_MISMATCH zero after rst_n");
    h.check((read_irq(h) & kIrqAll) == 0 && !h.irq_scrub_mismatch(), "no interrupt after rst_n");
    const size_t seen = passes.passes();
    h.cycles(2 * interval);
    h.check(passes.passes() == seen, "a pass started with SCRUB_INTERVAL zero after rst_n");
  }

  // the scrub runs again once the interval is written
  const size_t seen = passes.passes();
  h.reg_write(kScrubInterval, interval);
  h.check(passes.wait_pass(seen, 4 * interval), "a pass after the interval is written again");
  model_pass(bench);
  bench.check_repair_words("after the last pass");
  h.reg_write(kScrubInterval, 0);
}

namespace {

// A stuck column under live reads and writes: ECC events reach the threshold, the
// spare is added for writes, the first pass ages it and the second switches reads. No
// read ever returns the spare's stale contents. With in_pass, the threshold is written
// at a random point of a pass, so the ADD_COLUMN meets the pass's COMMIT.
void stuck_column_case(Harness& h, bool in_pass) {
  MemBench bench(h);
  h.set_watchdog(900000);
  PassWatch passes(bench);
  h.check(bench.boot(), "boot load ends");
  h.reg_write(REG_IRQ_ENABLE, kIrqAll);
  const int macro = pick_macro(bench, 2, 1024);
  if (!h.check(macro >= 0, "a macro with two spare columns")) return;
  const RepairGeom g = bench.geom(macro);
  const int scrub_every = 2;
  const uint32_t interval = g.depth * scrub_every + 500 + static_cast<uint32_t>(h.random(2000));
  const int threshold = in_pass ? 1 : 2 + static_cast<int>(h.random(5));
  if (!in_pass) h.reg_write(kSoftThreshold, static_cast<uint32_t>(threshold));
  h.reg_write(kScrubInterval, interval);

  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
  const bool value = h.chance(0.5);
  h.info("macro %d: IO %u stuck at %d at column select %u, threshold %d, interval %u", macro, io,
         value, colsel, threshold, interval);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, scrub_every, control));
  h.cycles(h.random(interval));
  bench.start_traffic(false);

  // fill the macro before the column fails, so every read has a known value
  h.wait_until([&] { return control->sweeps >= 1; }, 4 * interval, "the first sweep of the memory scrub");
  bench.add_stuck_column(macro, io, colsel, value);
  if (in_pass) {
    passes.wait_pass(passes.passes(), interval + 2000, false);
    const uint64_t offset = h.random(passes.bound());
    h.cycles(offset);
    h.reg_write(kSoftThreshold, static_cast<uint32_t>(threshold));
    h.info("threshold written %llu cycles into a pass", static_cast<unsigned long long>(offset));
  }

  // the lowest free spare is given for writes only
  const int spare = free_spare(g, bench.state(macro).word);
  bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; }, 3 * interval,
                            "ADD_COLUMN");
  if (!h.check(added, "a spare column given to IO %u", io)) {
    bench.stop_traffic();
    return;
  }
  const uint64_t added_at = h.cycle();
  h.check(spare_of(g, h.repair_word(macro), io) == spare, "spare %d given to IO %u, expected %d",
          spare_of(g, h.repair_word(macro), io), io, spare);
  bench.state(macro).apply(g, RbOp::kAddColumn, 0, io);
  bool pending = false;
  bool aged = false;

  // The first pass after the ADD_COLUMN ages the spare and the second switches reads. A
  // pass under way when the spare was added may count as the first.
  const size_t first = passes.passes();
  const bool ambiguous = passes.in_pass(added_at);
  if (!ambiguous && h.check(spare_state(bench, macro, spare, &pending, &aged), "repair-register read ends")) {
    h.check(pending && !aged, "REPAIR_FLAGS after ADD_COLUMN: pending %d aged %d, expected 1 and 0",
            pending, aged);
  }
  if (!passes.wait_pass(first, interval + 2000)) return;
  model_pass(bench);
  if (h.check(spare_state(bench, macro, spare, &pending, &aged), "repair-register read ends")) {
    h.info("after the first pass: pending %d aged %d", pending, aged);
    h.check(ambiguous ? pending == aged : pending && aged,
            "REPAIR_FLAGS after the first pass: pending %d aged %d", pending, aged);
  }
  const uint64_t corrected_after_first = bench.corrected_reads(macro);
  if (!passes.wait_pass(first + 1, interval + 2000, false)) return;
  const uint64_t corrected_before_second = bench.corrected_reads(macro);
  h.info("spare %d added at cycle %llu, passes at %llu and %llu%s, %llu reads corrected between them",
         spare, static_cast<unsigned long long>(added_at),
         static_cast<unsigned long long>(passes.start(first)),
         static_cast<unsigned long long>(passes.start(first + 1)),
         ambiguous ? " (added during a pass)" : "",
         static_cast<unsigned long long>(corrected_before_second - corrected_after_first));
  if (!ambiguous) {
    h.check(corrected_before_second > corrected_after_first,
            "reads of IO %u still come from its own column between the first and second pass", io);
  }
  passes.wait_pass(first + 1, 0);
  model_pass(bench);
  if (h.check(spare_state(bench, macro, spare, &pending, &aged), "repair-register read ends")) {
    h.check(!pending && !aged, "REPAIR_FLAGS after the second pass: pending %d aged %d, expected 0 and 0",
            pending, aged);
  }
  const uint64_t switched = bench.corrected_reads(macro);

  // one more interval of traffic through the spare
  passes.wait_pass(first + 2, interval + 2000);
  model_pass(bench);
  bool drained = bench.stop_traffic();
  h.info("%llu reads checked, %llu corrected, %llu ECC events",
         static_cast<unsigned long long>(bench.reads_checked()),
         static_cast<unsigned long long>(bench.corrected_reads(macro)),
         static_cast<unsigned long long>(bench.ecc_events_sent(macro)));
  h.check(drained && bench.data_errors() == 0, "no read returned anything but the written data");
  h.check(bench.corrected_reads(macro) == switched, "%llu reads corrected after reads switched",
          static_cast<unsigned long long>(bench.corrected_reads(macro) - switched));
  h.check(spares_on_io(g, h.repair_word(macro), io) == 1, "IO %u has %d spares", io,
          spares_on_io(g, h.repair_word(macro), io));
  bench.check_repair_words("after soft repair");
  bench.check_repair_register(macro, "after soft repair");
  const uint32_t counts = h.reg_read(kSoftCounts);
  h.check((counts & 0xFF) == 1 && ((counts >> 16) & 0xFF) == 0,
          "SOFT_COUNTS %08x: one spare added and no \"no spare\"", counts);
  h.check(!h.irq_unrepairable(), "no unrepairable interrupt");
  check_event_counts(bench, "after soft repair");

  // A column of the spare fails as well. Its events name the spare's own physical
  // column, whose IO index W + j the wrapper answers with "no spare".
  const uint32_t spare_colsel = static_cast<uint32_t>(h.random(g.col_mux));
  const uint32_t spare_column = phys_col(g.width + static_cast<uint32_t>(spare), spare_colsel, g.col_mux, g.mirror);
  h.info("spare %d fails at column select %u (physical column %u)", spare, spare_colsel, spare_column);
  bench.add_stuck_spare(macro, static_cast<uint32_t>(spare), io, spare_colsel, h.chance(0.5));
  bench.start_traffic(false);
  const bool refused = h.wait_until([&h] { return h.irq_unrepairable(); }, 3 * interval,
                                    "\"no spare\" for the spare's column");
  drained = bench.stop_traffic();
  h.check(refused, "a failing spare column raises irq_unrepairable");
  h.check(drained && bench.data_errors() == 0, "no read returned anything but the written data");
  const uint32_t soft = h.reg_read(kSoftStatus);
  h.check((soft & 1) && ((soft >> 4) & 0x1FF) == static_cast<uint32_t>(macro) &&
              ((soft >> 16) & 0xFFF) == spare_column,
          "SOFT_STATUS %08x, expected \"no spare\" for macro %d column %u", soft, macro, spare_column);
  const uint32_t after = h.reg_read(kSoftCounts);
  h.check((after & 0xFF) == 1 && ((after >> 16) & 0xFF) >= 1,
          "SOFT_COUNTS %08x: still one spare added, and a \"no spare\"", after);
  bench.check_repair_words("after \"no spare\" for a spare column");
  h.reg_write(kScrubInterval, 0);
}

}  // namespace

CPN_TEST(repair_soft_stuck_column) { stuck_column_case(h, false); }

// The same with the ADD_COLUMN placed inside a scrub pass
CPN_TEST(repair_soft_add_in_pass) { stuck_column_case(h, true); }

// Threshold zero turns soft repair off; the events are still counted
CPN_TEST(repair_soft_threshold_zero) {
  MemBench bench(h);
  h.set_watchdog(400000);
  PassWatch passes(bench);
  h.check(bench.boot(), "boot load ends");
  const int macro = pick_macro(bench, 1, 1024);
  const RepairGeom g = bench.geom(macro);
  const uint32_t interval = 2 * g.depth + 1000;
  h.reg_write(kScrubInterval, interval);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, 2, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 4 * interval, "the first sweep of the memory scrub");
  bench.add_stuck_column(macro, static_cast<uint32_t>(h.random(g.width)),
                         static_cast<uint32_t>(h.random(g.col_mux)), h.chance(0.5));
  passes.wait_pass(passes.passes() + 2, 4 * interval);
  bench.stop_traffic();
  h.info("%llu ECC events with threshold zero over %zu passes",
         static_cast<unsigned long long>(bench.ecc_events_sent(macro)), passes.passes());
  h.check(bench.ecc_events_sent(macro) > 20, "only %llu ECC events",
          static_cast<unsigned long long>(bench.ecc_events_sent(macro)));
  h.check(bench.data_errors() == 0, "every read right or corrected");
  bench.check_repair_words("after ECC events with threshold zero");
  h.check(h.reg_read(kSoftCounts) == 0, "SOFT_COUNTS zero with threshold zero");
  check_event_counts(bench, "threshold zero");
  h.reg_write(kScrubInterval, 0);
}

// An analyzer result with a bad spare, then soft repair on the same macro: the bad
// spare is never used, and the third failing IO gets "no spare"
CPN_TEST(repair_soft_bad_spare) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  PassWatch passes(bench);
  h.check(bench.boot(), "boot load ends");
  h.reg_write(REG_IRQ_ENABLE, kIrqAll);
  const int macro = pick_macro(bench, 3, 1024);
  if (!h.check(macro >= 0 && macro < 32, "a macro of engine 0 with three spare columns")) return;
  const RepairGeom g = bench.geom(macro);

  // a bitline in spare column 0 and a stuck column of IO a
  std::vector<uint32_t> ios;
  while (ios.size() < 4) {
    uint32_t io = static_cast<uint32_t>(h.random(g.width));
    if (std::find(ios.begin(), ios.end(), io) == ios.end()) ios.push_back(io);
  }
  SramArray& array = bench.array(macro);
  const uint32_t spare_column = phys_col(g.width, static_cast<uint32_t>(h.random(g.col_mux)), g.col_mux, g.mirror);
  const uint32_t data_column = phys_col(ios[0], static_cast<uint32_t>(h.random(g.col_mux)), g.col_mux, g.mirror);
  for (uint32_t row = 0; row < g.raw_rows(); ++row) {
    array.add_stuck(row, spare_column, true);
    array.add_stuck(row, data_column, false);
  }
  const MarchProgram program = MarchProgram::march_c_minus(0, false);
  MbistOutcome outcome = bench.predict(macro, program, true, true);
  MbistCommand command;
  command.serial = true;
  command.apply = true;
  command.load = true;
  command.macro_mask = 1u << macro;
  command.program = program;
  bench.send_mbist(command);
  auto result = bench.wait_result(400000);
  if (!h.check(result.has_value(), "MBIST_RESULT of macro %d", macro)) return;
  bench.check_serial_result(*result, 0, macro, true, true, outcome);
  h.cycles(8);
  const uint64_t analyzed = h.repair_word(macro);
  const size_t analyzed_changes = bench.word_changes().size();
  h.info("analyzer result %s", describe_word(analyzed).c_str());
  if (!h.check(!word_col_en(analyzed, 0) && word_col_io(analyzed, 0) == 0xFF,
               "spare column 0 recorded as bad")) {
    return;
  }
  bench.check_repair_words("after the analyzer result");

  // soft repair of three more IOs, one after another
  const int scrub_every = 2;
  const uint32_t interval = g.depth * scrub_every + 1000;
  h.reg_write(kSoftThreshold, 3);
  h.reg_write(kScrubInterval, interval);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, scrub_every, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 4 * interval, "the first sweep of the memory scrub");
  // Each IO fails at its own column select, so no word has two wrong bits for the
  // system's SECDED while a spare is pending
  std::vector<uint32_t> colsels;
  for (uint32_t c = 0; c < g.col_mux; ++c) colsels.push_back(c);
  std::shuffle(colsels.begin(), colsels.end(), h.rng());
  uint32_t last_column = 0;
  for (int k = 1; k <= 3; ++k) {
    const uint32_t io = ios[k];
    const uint32_t colsel = colsels[k - 1];
    last_column = phys_col(io, colsel, g.col_mux, g.mirror);
    const int expected = free_spare(g, bench.state(macro).word);
    h.info("IO %u fails at column select %u, expecting %s", io, colsel,
           expected < 0 ? "\"no spare\"" : (std::string("spare ") + std::to_string(expected)).c_str());
    bench.add_stuck_column(macro, io, colsel, h.chance(0.5));
    if (expected >= 0) {
      bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; },
                                4 * interval, "ADD_COLUMN");
      h.check(added && spare_of(g, h.repair_word(macro), io) == expected,
              "IO %u got spare %d, expected %d", io, spare_of(g, h.repair_word(macro), io), expected);
      bench.state(macro).apply(g, RbOp::kAddColumn, 0, io);
    } else {
      bool refused = h.wait_until([&] { return h.irq_unrepairable(); }, 4 * interval,
                                  "the unrepairable interrupt");
      h.check(refused, "\"no spare\" raises irq_unrepairable");
    }
  }

  // two more passes switch the reads of the added spares
  passes.wait_pass(passes.passes() + 1, 2 * interval + 2000);
  bench.stop_traffic();
  h.check(bench.data_errors() == 0, "no read returned anything but the written data");
  const uint32_t soft = h.reg_read(kSoftStatus);
  h.check((soft & 1) && ((soft >> 4) & 0x1FF) == static_cast<uint32_t>(macro) &&
              ((soft >> 16) & 0xFFF) == last_column,
          "SOFT_STATUS %08x, expected \"no spare\" for macro %d column %u", soft, macro, last_column);
  const uint32_t counts = h.reg_read(kSoftCounts);
  h.check((counts & 0xFF) == 2 && ((counts >> 16) & 0xFF) >= 1,
          "SOFT_COUNTS %08x: two spares added, at least one \"no spare\"", counts);
  h.check(read_irq(h) & kIrqUnrepairable, "IRQ_STATUS.UNREPAIRABLE set");
  for (size_t k = analyzed_changes; k < bench.word_changes().size(); ++k) {
    const auto& change = bench.word_changes()[k];
    if (change.macro != macro) continue;
    h.check(!word_col_en(change.word, 0) && word_col_io(change.word, 0) == 0xFF,
            "repair_word[%d] %s at cycle %llu uses the bad spare", macro,
            describe_word(change.word).c_str(), static_cast<unsigned long long>(change.cycle));
  }
  bench.check_repair_words("after soft repair next to a bad spare");
  h.reg_write(kSoftStatus, 1);
  h.check((h.reg_read(kSoftStatus) & 1) == 0, "SOFT_STATUS.NO_SPARE cleared by writing one");
  h.reg_write(kScrubInterval, 0);
}

// rst_n before, during and after an ADD_COLUMN: the table, queue and counts are cleared,
// a granted ADD_COLUMN is undone with the repair registers, and soft repair works again
CPN_TEST(repair_soft_reset) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.check(bench.boot(), "boot load ends");
  const int macro = pick_macro(bench, 1, 1024);
  const RepairGeom g = bench.geom(macro);
  const int threshold = 2;
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, 2, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 10 * g.depth, "the first sweep of the memory scrub");
  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  bench.add_stuck_column(macro, io, static_cast<uint32_t>(h.random(g.col_mux)), h.chance(0.5));
  int before = 0;
  int after = 0;
  for (int round = 0; round < 16; ++round) {
    const uint64_t sent = bench.ecc_events_sent(macro);
    h.reg_write(kSoftThreshold, threshold);
    control->paused = false;
    bool reached = h.wait_until([&] { return bench.ecc_events_sent(macro) >= sent + threshold; },
                                20000, "the threshold's events");
    if (!reached) break;
    const uint64_t offset = static_cast<uint64_t>(round);
    control->paused = true;
    h.cycles(1 + offset);
    if (spare_of(g, h.repair_word(macro), io) >= 0) {
      ++after;
    } else {
      ++before;
    }
    bench.boot();
    h.check(h.repair_word(macro) == 0, "rst_n %llu cycles after the threshold: repair_word %s",
            static_cast<unsigned long long>(offset), describe_word(h.repair_word(macro)).c_str());
    h.check(h.reg_read(kSoftThreshold) == 0 && h.reg_read(kSoftCounts) == 0 &&
                h.reg_read(kSoftStatus) == 0 && h.reg_read(kEccEvents) == 0 && h.reg_read(kEccLost) == 0,
            "soft-repair registers zero after rst_n");
    h.cycles(100);
    h.check(h.repair_word(macro) == 0, "no ADD_COLUMN after rst_n");
  }
  h.info("rst_n came before the ADD_COLUMN %d times and after it %d times", before, after);
  h.check(before > 0 && after > 0, "rst_n fell both before and after an ADD_COLUMN");

  // soft repair works again
  h.reg_write(kSoftThreshold, threshold);
  control->paused = false;
  bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; }, 40000,
                            "ADD_COLUMN after the resets");
  h.check(added, "soft repair adds a spare after the resets");
  bench.stop_traffic();
  h.check(bench.data_errors() == 0, "no read returned anything but the written data");
}

namespace {

// ECC events from every macro at once: every accepted event is taken or lost
void ecc_storm_case(Harness& h) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  h.check(bench.boot(), "boot load ends");
  RepairHooks::instance().clear_ecc_events();
  for (int m = 0; m < bench.macros(); ++m) {
    bench.set_generator(m, storm_traffic(bench, m));
    bench.set_ecc_storm(m, true);
  }

  // soft repair off, then with a threshold the storm cannot reach
  for (int phase = 0; phase < 2; ++phase) {
    h.reg_write(kSoftThreshold, phase ? 255 : 0);
    bench.start_traffic(false);
    h.cycles(bench.macros() > 64 ? 1500 : 4000);
    bench.stop_traffic();
    uint64_t sent = 0;
    for (int m = 0; m < bench.macros(); ++m) sent += bench.ecc_events_sent(m);
    h.check(RepairHooks::instance().ecc_events() == sent, "%llu events at the ports, %llu sent",
            static_cast<unsigned long long>(RepairHooks::instance().ecc_events()),
            static_cast<unsigned long long>(sent));
    check_event_counts(bench, phase ? "storm with threshold 255" : "storm with soft repair off");
    const uint32_t counts = h.reg_read(kSoftCounts);
    h.info("SOFT_COUNTS %08x", counts);
    if (phase == 0) h.check(counts == 0, "SOFT_COUNTS %08x with soft repair off", counts);
    if (phase == 1) h.check((counts >> 24) > 0, "the full table dropped events (SOFT_COUNTS %08x)", counts);
    h.check(h.reg_read(kEccLost) > 0, "the storm lost events");
  }
  bench.check_repair_words("after the storms");
}

}  // namespace

CPN_TEST(repair_ecc_storm) { ecc_storm_case(h); }

// The same through the three collector levels of 512 macros
CPN_TEST(repair_ecc_storm_512) {
  if (h.check(h.cfg().num_macros == 512, "this test is for 512 macros")) ecc_storm_case(h);
}

// The longest scrub pass: every one of the macros restored. The OTP is given a new
// image that differs in every word, so no register needs to be forced and the test
// also runs where $assertoff is not honoured.
CPN_TEST(repair_scrub_pass_time) {
  MemBench bench(h);
  h.set_watchdog(400000);
  PassWatch passes(bench);
  std::vector<uint64_t> image = random_image(bench);
  const uint64_t ready = boot_image(bench, image);
  h.check(ready != 0, "boot load of a random image");
  std::vector<uint64_t> next(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) next[m] = other_word(h, bench.geom(m), image[m]);
  OtpModel::instance().set_image(build_otp_image(next));

  // Time the pass from its first OTP request to its end, which is I + 2 cycles before
  // the next pass's first request. A short interval written during the pass applies
  // from its end.
  const uint32_t interval = static_cast<uint32_t>(h.cycle() - ready) + 200;
  const uint32_t next_interval = 50;
  h.reg_write(kScrubInterval, interval);
  if (!passes.wait_pass(0, interval + 1000, false)) return;
  h.reg_write(kScrubInterval, next_interval);
  const uint64_t deadline = passes.start(0) + 4 * passes.bound();
  bool busy = true;
  while (busy && h.cycle() < deadline) busy = read_scrub_status(h).busy;
  const uint64_t busy_fell = h.cycle();
  if (!h.check(!busy, "SCRUB_STATUS.BUSY falls within %llu cycles",
               static_cast<unsigned long long>(4 * passes.bound()))) {
    return;
  }
  ScrubPass pass = model_pass(bench);
  bench.check_repair_words("after the pass");
  if (!passes.wait_pass(1, next_interval + 1000, false)) return;
  h.reg_write(kScrubInterval, 0);
  const uint64_t end = passes.start(1) - next_interval - 2;
  const uint64_t took = end - passes.start(0);
  const uint64_t specified = bench.macros() == 512 ? kPassBound512 : passes.bound();
  std::printf("Scrub pass: %llu cycles for %d macros with every macro restored (at most %llu)\n",
              static_cast<unsigned long long>(took), bench.macros(),
              static_cast<unsigned long long>(specified));
  h.check(busy_fell >= end && busy_fell <= end + 40,
          "SCRUB_STATUS.BUSY seen low at cycle %llu, the pass ended at %llu",
          static_cast<unsigned long long>(busy_fell), static_cast<unsigned long long>(end));
  h.check(took <= specified, "pass of %llu cycles, at most %llu",
          static_cast<unsigned long long>(took), static_cast<unsigned long long>(specified));

  // every macro restored, from macro 0
  h.check(pass.restored.size() == static_cast<size_t>(bench.macros()), "model restored %zu of %d macros",
          pass.restored.size(), bench.macros());
  const uint32_t mismatch = h.reg_read(kScrubMismatch);
  h.check((mismatch & 0xFFFF) == pass.restored.size() && (mismatch >> 16 & 0x1FF) == 0,
          "SCRUB_MISMATCH %08x after restoring %zu macros from macro 0", mismatch,
          pass.restored.size());
}

// Upsets of one copy of the root's per-node table and pattern geometry while patterns
// stream, STREAMs are refused for want of an active host and CONFIGs rewrite both
CPN_TEST(repair_root_upset) {
  ScanSession scan(h);
  RepairHooks& hooks = RepairHooks::instance();
  h.set_watchdog(3000000);
  const int nodes = h.cfg().num_nodes;
  const int frames = 10;
  for (int k = 0; k < nodes; ++k) scan.set_all_chains(k, frames - k % 3);
  int upsets = 0;
  int refused = 0;

  auto upset_while = [&](const std::function<bool()>& busy) {
    while (busy() && upsets < 2000) {
      hooks.watch_root(upsets % 3 == 2 ? RepairHooks::kRootGeometry : RepairHooks::kRootTable);
      h.cycles(2 + h.random(12));
      if (!hooks.start_root_upset(static_cast<int>(h.random(3)), static_cast<int>(h.random(1 << 16)))) break;
      if (!h.wait_until([&hooks] { return !hooks.root_upset_busy(); }, 100, "the root upset check")) break;
      ++upsets;
    }
  };

  for (int round = 0; round < 4; ++round) {
    // patterns with every node active
    scan.configure_all(frames, frames, true, 32, true);
    scan.add_patterns(15, 0.02, 0.05);
    scan.send_stream(0, TxPacket(), nullptr, 64);
    upset_while([&] { return !(h.sender().all_sent() && h.scan().idle()); });
    scan.finish(400000);

    // no node active: a STREAM is refused however the table is upset
    scan.configure(frames, frames, {}, true, true);
    TxPacket stream;
    stream.type = PKT_STREAM;
    stream.payload.assign(8, 0x5A5A5A5Au);
    stream.ack_req = true;
    h.sender().queue(stream);
    ++refused;
    upset_while([&] { return !h.sender().all_sent() || h.link().outstanding() != 0; });
    h.sender().flush(100000);
  }
  hooks.watch_root(RepairHooks::kRootNone);
  h.info("%d root upsets, %llu checked, %d STREAMs refused, %lu shifts checked", upsets,
         static_cast<unsigned long long>(hooks.root_upsets_checked()), refused,
         static_cast<unsigned long>(h.scan().shifts_seen()));
  h.check(upsets >= 100, "only %d root upsets", upsets);
  h.check(hooks.root_upsets_checked() == static_cast<uint64_t>(upsets), "%llu of %d root upsets checked",
          static_cast<unsigned long long>(hooks.root_upsets_checked()), upsets);
  h.check(hooks.root_upsets_failed() == 0, "%llu root upsets failed, first: %s",
          static_cast<unsigned long long>(hooks.root_upsets_failed()), hooks.root_failure().c_str());
}
