// Repair scrub and soft-repair timing tests

#include <cstdio>
#include <functional>
#include <memory>
#include <optional>
#include <vector>

#include "../model/cpn_harness.h"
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

// Cycles OTP word 0 was requested after the boot load, one per scrub pass
class PassStarts {
 public:
  explicit PassStarts(Harness& harness) : h_(harness) {
    OtpModel::instance().on_request = [this](uint32_t addr) {
      if (addr == 0 && h_.repair_ready()) starts_.push_back(h_.cycle());
    };
  }
  ~PassStarts() { OtpModel::instance().on_request = nullptr; }

  size_t count() const { return starts_.size(); }
  uint64_t start(size_t index) const { return starts_.at(index); }
  bool wait(size_t index, uint64_t max_cycles) {
    return h_.wait_until([this, index] { return starts_.size() > index; }, max_cycles,
                         "a scrub pass to start");
  }

 private:
  Harness& h_;
  std::vector<uint64_t> starts_;
};

// Waits for the end of the running pass by polling BUSY, and checks that APPLIED is
// never seen together with BUSY when it was clear before the pass
bool wait_pass_end(Harness& h, bool applied_before, uint64_t max_polls = 4000) {
  for (uint64_t poll = 0; poll < max_polls; ++poll) {
    const ScrubStatus status = read_scrub_status(h);
    if (status.busy && !applied_before && status.applied) {
      h.fail("SCRUB_STATUS.APPLIED set while the pass that applies the image is still busy");
    }
    if (!status.busy) return true;
  }
  h.fail("scrub pass still busy after %llu polls", static_cast<unsigned long long>(max_polls));
  return false;
}

// Runs exactly one scrub pass: an interval of one starts it at once, zero stops the next
bool one_pass(Harness& h, PassStarts& starts, bool applied_before) {
  const size_t index = starts.count();
  h.reg_write(kScrubInterval, 1);
  const bool started = starts.wait(index, 200);
  h.reg_write(kScrubInterval, 0);
  if (!h.check(started, "a scrub pass starts after SCRUB_INTERVAL is written with 1")) return false;
  return wait_pass_end(h, applied_before);
}

// Random repair word that uses some of the macro's own spares
uint64_t random_word(Harness& h, const RepairGeom& g) {
  int col_io[4] = {-1, -1, -1, -1};
  int row_addr[2] = {-1, -1};
  const bool none[4] = {false, false, false, false};
  std::vector<int> used;
  for (uint32_t j = 0; j < g.spare_cols; ++j) {
    if (!h.chance(0.6)) continue;
    const int io = static_cast<int>(h.random(g.width));
    bool taken = false;
    for (int other : used) taken |= other == io;
    if (taken) continue;
    used.push_back(io);
    col_io[j] = io;
  }
  for (uint32_t i = 0; i < g.spare_rows; ++i) {
    if (h.chance(0.5)) row_addr[i] = static_cast<int>(h.random(g.rows()));
  }
  return encode_repair_word(col_io, row_addr, none, none);
}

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

// Pending and aged fields of REPAIR_FLAGS after a repair-register read
bool check_spare_flags(MemBench& bench, int macro, uint32_t pending, uint32_t aged, const char* when) {
  Harness& h = bench.h;
  uint64_t word = 0;
  uint32_t flags = 0;
  if (!h.check(bench.read_repair_register(macro, &word, &flags), "%s: repair-register read of macro %d ends",
               when, macro)) {
    return false;
  }
  h.info("%s: REPAIR_FLAGS %08x, word %s", when, flags, describe_word(word).c_str());
  bool ok = h.check(((flags >> 8) & 0xF) == pending, "%s: REPAIR_FLAGS.PENDING %x, expected %x", when,
                    (flags >> 8) & 0xF, pending);
  ok &= h.check(((flags >> 12) & 0xF) == aged, "%s: REPAIR_FLAGS.AGED %x, expected %x", when,
                (flags >> 12) & 0xF, aged);
  ok &= h.check(((flags >> 4) & 3) == 0, "%s: REPAIR_FLAGS.STATUS %u", when, (flags >> 4) & 3);
  ok &= h.check(word == bench.state(macro).word, "%s: word %s, model %s", when, describe_word(word).c_str(),
                describe_word(bench.state(macro).word).c_str());
  return ok;
}

}  // namespace

// PENDING and AGED of REPAIR_FLAGS through the two steps of a soft repair: an
// ADD_COLUMN into spare 0 shows pending 0x1, the first COMMIT ages it, the second
// switches reads and clears both
CPN_TEST(repair_flags_pending_aged) {
  MemBench bench(h);
  h.set_watchdog(600000);
  PassStarts starts(h);
  if (!h.check(bench.boot(), "boot load of the zero image ends")) return;
  const int macro = pick_macro(bench, 1, 1024);
  if (!h.check(macro >= 0, "a macro with a spare column")) return;
  const RepairGeom g = bench.geom(macro);
  check_spare_flags(bench, macro, 0, 0, "after the boot load");

  // stuck column under traffic with a threshold of one and no scrub
  h.reg_write(kSoftThreshold, 1);
  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
  h.info("macro %d: IO %u stuck at column select %u", macro, io, colsel);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, 2, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 20 * g.depth, "the first sweep of the memory scrub");
  bench.add_stuck_column(macro, io, colsel, h.chance(0.5));
  const bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; }, 20000,
                                  "ADD_COLUMN");
  const bool drained = bench.stop_traffic();
  h.check(drained && bench.data_errors() == 0, "every read right or corrected at the stuck column");
  if (!h.check(added, "a spare column given to IO %u", io)) return;
  h.check(spare_of(g, h.repair_word(macro), io) == 0, "IO %u got spare %d, expected spare 0", io,
          spare_of(g, h.repair_word(macro), io));
  bench.state(macro).apply(g, RbOp::kAddColumn, 0, io);
  h.cycles(8);
  check_spare_flags(bench, macro, 0x1, 0x0, "after ADD_COLUMN");

  // first COMMIT ages the spare
  if (!one_pass(h, starts, true)) return;
  model_pass(bench);
  bench.check_repair_words("after the first COMMIT");
  check_spare_flags(bench, macro, 0x1, 0x1, "after one COMMIT");

  // second COMMIT switches reads
  if (!one_pass(h, starts, true)) return;
  model_pass(bench);
  bench.check_repair_words("after the second COMMIT");
  check_spare_flags(bench, macro, 0x0, 0x0, "after two COMMITs");
  const uint32_t counts = h.reg_read(kSoftCounts);
  h.check((counts & 0xFF) == 1, "SOFT_COUNTS %08x, expected one spare added", counts);
}

// A write that lowers a running interval below the count reached restarts the count:
// BUSY rises I + 2 cycles after the first cycle of the write's access phase, and the
// pass requests OTP word 0 one cycle later
CPN_TEST(repair_scrub_interval_lower) {
  MemBench bench(h);
  h.set_watchdog(200000);
  PassStarts starts(h);
  bench.reset_with_image({});
  if (!h.wait_until([&h] { return h.repair_ready(); }, 20000, "repair_ready")) return;
  const uint64_t ready = h.cycle();

  // first pass counted from repair_ready, for reference
  const uint32_t first_interval = 400;
  h.reg_write(kScrubInterval, first_interval);
  if (!h.check(starts.wait(0, first_interval + 100), "first scrub pass")) return;
  h.info("first pass requested OTP word 0 %llu cycles after repair_ready, interval %u (rule I + 2)",
         static_cast<unsigned long long>(starts.start(0) - ready), first_interval);
  h.check(starts.start(0) == ready + first_interval + 2,
          "first pass requested OTP word 0 at repair_ready + %llu, expected I + 2 = %u",
          static_cast<unsigned long long>(starts.start(0) - ready), first_interval + 2);
  wait_pass_end(h, true);

  // raise to 3000, which keeps the count, and let it pass 5 by far
  h.reg_write(kScrubInterval, 3000);
  h.cycles(1000 + h.random(500));
  h.check(starts.count() == 1, "%zu passes before the interval of 3000 ran out", starts.count());

  // lower to 5
  const uint32_t lowered = 5;
  const ApbResult write = h.apb_access({kScrubInterval, true, lowered, 0xF, 0});
  h.check(write.done && !write.error && write.wait_states == 1, "SCRUB_INTERVAL write ends with one wait state");
  const uint64_t access = write.end_cycle - 1;
  if (!h.check(starts.wait(1, 200), "a pass after SCRUB_INTERVAL is lowered to %u", lowered)) return;
  const uint64_t busy_expected = access + lowered + 2;
  h.info("access phase from cycle %llu, OTP word 0 requested at %llu, BUSY expected from %llu",
         static_cast<unsigned long long>(access), static_cast<unsigned long long>(starts.start(1)),
         static_cast<unsigned long long>(busy_expected));
  h.check(starts.start(1) == busy_expected + 1,
          "pass after the lowering write requested OTP word 0 at w + %lld, expected w + I + 3 = w + %u",
          static_cast<long long>(starts.start(1) - access), lowered + 3);
  const ScrubStatus status = read_scrub_status(h);
  h.check(status.busy && status.passes == 1, "SCRUB_STATUS in the second pass: busy %d passes %u",
          status.busy, status.passes);
  h.reg_write(kScrubInterval, 0);
  wait_pass_end(h, true);
  h.cycles(200);
  h.check(starts.count() == 2, "%zu passes after SCRUB_INTERVAL was set to zero", starts.count() - 2);
}

// After a bad boot image, ECC events are counted but start no repair. The first pass
// that reads a clean image restores every differing macro, and APPLIED is set from the
// cycle after it ends.
CPN_TEST(repair_scrub_applied_after_bad_boot) {
  MemBench bench(h);
  h.set_watchdog(600000);
  PassStarts starts(h);

  // boot an image whose first codeword is past correction
  std::vector<uint64_t> words(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) words[m] = random_word(h, bench.geom(m));
  const int macro = pick_macro(bench, 1, 1024);
  if (!h.check(macro >= 0, "a macro with a spare column")) return;
  words[macro] = 0;
  const std::vector<uint32_t> clean = build_otp_image(words);
  std::vector<uint32_t> spoiled = clean;
  for (int k = 0; k < 11; ++k) spoiled[2 + k] ^= 0x5A5A5A5Au;
  h.check(!decode_otp_image(spoiled, bench.macros()).has_value(), "the model finds the spoiled image bad");
  OtpModel::instance().set_image(spoiled);
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  if (!h.wait_until([&h] { return h.repair_ready(); }, 20000, "repair_ready")) return;
  for (int m = 0; m < bench.macros(); ++m) bench.state(m) = RepairState();
  h.cycles(2);
  bench.check_repair_words("after a bad boot image");
  const uint32_t boot = h.reg_read(REG_STATUS);
  h.check(((boot >> 1) & 3) == 2, "STATUS %08x: boot image bad", boot);
  ScrubStatus status = read_scrub_status(h);
  h.check(!status.applied && !status.busy && status.last == 0,
          "SCRUB_STATUS after a bad boot: applied %d busy %d last %u", status.applied, status.busy,
          status.last);

  // a stuck column before any image is applied, with a threshold of one
  const RepairGeom g = bench.geom(macro);
  h.reg_write(kSoftThreshold, 1);
  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t colsel = static_cast<uint32_t>(h.random(g.col_mux));
  h.info("macro %d: IO %u stuck at column select %u", macro, io, colsel);
  auto control = std::make_shared<TrafficControl>();
  bench.set_generator(macro, memory_traffic(bench, macro, 2, control));
  bench.start_traffic(false);
  h.wait_until([&] { return control->sweeps >= 1; }, 20 * g.depth, "the first sweep of the memory scrub");
  bench.add_stuck_column(macro, io, colsel, h.chance(0.5));
  h.wait_until([&] { return bench.ecc_events_accepted(macro) >= 20; }, 40000, "20 ECC events");
  const bool drained = bench.stop_traffic();
  h.check(drained && bench.data_errors() == 0, "every read right or corrected at the stuck column");
  h.cycles(8 * 8 + 8);
  const uint32_t taken = h.reg_read(kEccEvents);
  const uint32_t lost = h.reg_read(kEccLost);
  h.info("%llu events accepted, ECC_EVENTS %u, ECC_LOST %u",
         static_cast<unsigned long long>(bench.ecc_events_accepted(macro)), taken, lost);
  h.check(taken > 0 && taken + lost == bench.ecc_events_accepted(macro),
          "ECC_EVENTS %u + ECC_LOST %u, expected %llu events with ECC_EVENTS above zero", taken, lost,
          static_cast<unsigned long long>(bench.ecc_events_accepted(macro)));
  const uint32_t counts = h.reg_read(kSoftCounts);
  h.check(counts == 0, "SOFT_COUNTS %08x before an image is applied, expected zero", counts);
  bench.check_repair_words("after ECC events before an image is applied");
  status = read_scrub_status(h);
  h.check(!status.applied, "SCRUB_STATUS.APPLIED clear before the first clean pass");

  // one pass with the clean image
  OtpModel::instance().set_image(clean);
  if (!one_pass(h, starts, false)) return;
  const ScrubPass pass = model_pass(bench);
  bench.check_repair_words("after the first clean pass");
  status = read_scrub_status(h);
  h.check(status.applied && !status.busy && status.last == 1 && status.passes == 1,
          "SCRUB_STATUS after the clean pass: applied %d busy %d last %u passes %u", status.applied,
          status.busy, status.last, status.passes);
  const uint32_t mismatch = h.reg_read(kScrubMismatch);
  h.info("model restored %zu macros, SCRUB_MISMATCH %08x", pass.restored.size(), mismatch);
  h.check((mismatch & 0xFFFF) == pass.restored.size() &&
              (pass.restored.empty() || ((mismatch >> 16) & 0x1FF) == static_cast<uint32_t>(pass.first_mismatch)),
          "SCRUB_MISMATCH %08x, expected count %zu and first macro %d", mismatch, pass.restored.size(),
          pass.first_mismatch);
  h.check(h.reg_read(kSoftCounts) == 0, "SOFT_COUNTS still zero after the pass");

  // the same column now starts a soft repair
  bench.start_traffic(false);
  const bool added = h.wait_until([&] { return spare_of(g, h.repair_word(macro), io) >= 0; }, 20000,
                                  "ADD_COLUMN once the image is applied");
  const bool stopped = bench.stop_traffic();
  h.check(stopped && bench.data_errors() == 0, "every read right or corrected after the pass");
  if (h.check(added, "a spare column given to IO %u once the image is applied", io)) {
    bench.state(macro).apply(g, RbOp::kAddColumn, 0, io);
  }
  h.cycles(16);
  bench.check_repair_words("after the soft repair");
  const uint32_t after = h.reg_read(kSoftCounts);
  h.check((after & 0xFF) == 1, "SOFT_COUNTS %08x once the image is applied, expected one spare added", after);
  h.reg_write(kSoftThreshold, 0);
}

namespace {

// One ECC event at the port of one macro in each chosen cycle
struct EventSchedule {
  int macro = -1;
  uint32_t word = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t spacing = 1;
  uint64_t sent = 0;
};

// Boots the zero image and has soft repair give spare 0 to io through one event at a
// threshold of one. Leaves the threshold at zero, so later events are only counted.
bool add_spare(Harness& h, EventSchedule& events, const RepairGeom& g, uint32_t io) {
  OtpModel::instance().set_image(build_otp_image(std::vector<uint64_t>(h.cfg().num_macros, 0)));
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  if (!h.wait_until([&h] { return h.repair_ready(); }, 20000, "repair_ready")) return false;
  h.reg_write(kSoftThreshold, 1);
  events.first = h.cycle() + 2;
  events.last = events.first;
  events.spacing = 1;
  const bool added = h.wait_until([&] { return spare_of(g, h.repair_word(events.macro), io) == 0; }, 200,
                                  "ADD_COLUMN into spare 0");
  h.reg_write(kSoftThreshold, 0);
  return h.check(added, "spare 0 given to IO %u", io);
}

}  // namespace

// An event that arrives in the four cycles after the COMMIT that switches reads to a
// spare is lost. Events every ten cycles through the switching pass, at each of ten
// phases, put exactly one event in that window for four of the phases. The pass that
// only ages the spare loses nothing.
CPN_TEST(repair_ecc_lost_at_switch) {
  h.set_watchdog(400000);
  PassStarts starts(h);
  int macro = -1;
  for (int m = 0; m < h.cfg().num_macros && macro < 0; ++m) {
    if (macro_geom(h.cfg(), m).spare_cols >= 1) macro = m;
  }
  if (!h.check(macro >= 0, "a macro with a spare column")) return;
  const RepairGeom g = macro_geom(h.cfg(), macro);
  const uint32_t io = static_cast<uint32_t>(h.random(g.width));
  const uint32_t addr = static_cast<uint32_t>(h.random(g.depth));
  EventSchedule events;
  events.macro = macro;
  events.word = (1u << 22) | ((addr & 0x3FFF) << 8) | io;
  h.on_func([&](int m, const uint32_t*, bool, uint32_t*, uint32_t* ecc) {
    const uint64_t now = h.cycle();
    if (m != events.macro || now < events.first || now > events.last) return;
    if ((now - events.first) % events.spacing != 0) return;
    ecc[0] = events.word;
    ++events.sent;
  });
  struct HookGuard {
    Harness& h;
    ~HookGuard() {
      h.set_func_traffic(false);
      h.on_func(nullptr);
    }
  } guard{h};
  h.set_func_traffic(true);
  h.info("macro %d: events for IO %u at address %u", macro, io, addr);

  const uint64_t spacing = 10;
  const uint64_t span = 400;
  int lost_in_switch = 0;
  std::vector<bool> phase_lost(spacing, false);
  for (uint64_t phase = 0; phase < spacing; ++phase) {
    if (!add_spare(h, events, g, io)) break;

    // aging pass, then the switching pass, each under events
    uint32_t lost[2] = {0, 0};
    for (int pass = 0; pass < 2; ++pass) {
      h.cycles(64);
      const uint32_t lost_before = h.reg_read(kEccLost);
      const uint32_t taken_before = h.reg_read(kEccEvents);
      const uint64_t sent_before = events.sent;
      const size_t index = starts.count();
      h.reg_write(kScrubInterval, 1);
      if (!h.check(starts.wait(index, 200), "pass %d of phase %llu", pass,
                   static_cast<unsigned long long>(phase))) {
        return;
      }
      h.reg_write(kScrubInterval, 0);
      events.first = starts.start(index) + phase;
      events.last = starts.start(index) + span;
      events.spacing = spacing;
      wait_pass_end(h, true);
      h.check(h.cycle() < events.last, "pass %d ended %llu cycles after its start, within the events",
              pass, static_cast<unsigned long long>(h.cycle() - starts.start(index)));
      if (h.cycle() < events.last) h.cycles(events.last - h.cycle());
      h.cycles(8 * 8 + 8);
      lost[pass] = h.reg_read(kEccLost) - lost_before;
      const uint32_t taken = h.reg_read(kEccEvents) - taken_before;
      const uint64_t sent = events.sent - sent_before;
      h.check(taken + lost[pass] == sent, "phase %llu pass %d: %u taken and %u lost of %llu events",
              static_cast<unsigned long long>(phase), pass, taken, lost[pass],
              static_cast<unsigned long long>(sent));
    }
    uint64_t word = h.repair_word(macro);
    h.check(spare_of(g, word, io) == 0, "spare 0 still gives IO %u", io);
    h.info("phase %llu: %u events lost in the aging pass, %u in the switching pass",
           static_cast<unsigned long long>(phase), lost[0], lost[1]);
    h.check(lost[0] == 0, "phase %llu: %u events lost in the pass that only ages the spare",
            static_cast<unsigned long long>(phase), lost[0]);
    h.check(lost[1] <= 1, "phase %llu: %u events lost in the switching pass, at most one expected",
            static_cast<unsigned long long>(phase), lost[1]);
    lost_in_switch += static_cast<int>(lost[1]);
    phase_lost[phase] = lost[1] != 0;
  }

  // the four phases that lost an event are consecutive, modulo the spacing
  int runs = 0;
  for (uint64_t phase = 0; phase < spacing; ++phase) {
    if (phase_lost[phase] && !phase_lost[(phase + spacing - 1) % spacing]) ++runs;
  }
  h.check(runs == 1, "phases that lost an event form %d runs, expected one window", runs);
  h.info("%d of %llu phases lost an event in the switching pass", lost_in_switch,
         static_cast<unsigned long long>(spacing));
  h.check(lost_in_switch == 4, "%d phases lost an event at the switching COMMIT, expected 4 (cycles e + 1 to e + 4)",
          lost_in_switch);
}

// A scrub pass during a repaired-mode MBIST run finds the macro's word different from
// the image. Its RESTORE is refused and not counted, the run sees no change of
// steering, and the next pass restores the word.
CPN_TEST(repair_scrub_restore_under_mbist) {
  MemBench bench(h);
  h.set_watchdog(2000000);
  PassStarts starts(h);

  // boot a random image
  std::vector<uint64_t> image(bench.macros());
  for (int m = 0; m < bench.macros(); ++m) image[m] = random_word(h, bench.geom(m));
  bench.reset_with_image(image);
  if (!h.wait_until([&h] { return h.repair_ready(); }, 20000, "repair_ready")) return;
  for (int m = 0; m < bench.macros(); ++m) bench.state(m).apply(bench.geom(m), RbOp::kLoad, image[m], 0);
  h.cycles(2);
  bench.check_repair_words("after the boot load");
  h.reg_write(REG_IRQ_ENABLE, 1u << 2);

  // change the word of the deepest macro with a spare, whose run outlasts a pass
  int macro = -1;
  for (int m = 0; m < bench.macros(); ++m) {
    if (bench.geom(m).spare_cols >= 1 && (macro < 0 || bench.geom(m).depth > bench.geom(macro).depth)) macro = m;
  }
  if (!h.check(macro >= 0, "a macro with a spare column")) return;
  const RepairGeom g = bench.geom(macro);
  uint64_t forced = image[macro];
  for (int attempt = 0; attempt < 20 && forced == image[macro]; ++attempt) forced = random_word(h, g);
  if (forced == image[macro]) forced ^= uint64_t{1} << 8;
  RepairHooks& hooks = RepairHooks::instance();
  hooks.force_word(macro, forced);
  const bool shown = h.wait_until([&] { return h.repair_word(macro) == forced; }, 50, "the forced word");
  if (!h.check(shown, "repair_word[%d] shows the forced word", macro)) return;
  bench.state(macro).word = forced;
  h.info("macro %d forced from %s to %s", macro, describe_word(image[macro]).c_str(),
         describe_word(forced).c_str());

  // repaired-mode run on that macro
  for (int m = 0; m < bench.macros(); ++m) bench.array(m).clear_faults();
  const MarchProgram program = MarchProgram::march_c_minus(0, false);
  const uint32_t expect = bench.predict(macro, program, false, false).fail ? 1u << (macro % 32) : 0u;
  MbistCommand command;
  command.engine_mask = 1u << (macro / 32);
  command.repaired = true;
  command.load = true;
  command.macro_mask = 1u << (macro % 32);
  command.program = program;
  bench.send_mbist(command);
  bool running = false;
  for (int poll = 0; poll < 5000 && !running; ++poll) running = (h.reg_read(REG_STATUS) >> 4) & 1;
  if (!h.check(running, "the MBIST run starts")) return;
  h.info("repaired-mode run on macro %d of depth %u seen at cycle %llu", macro, g.depth,
         static_cast<unsigned long long>(h.cycle()));

  // a pass during the run refuses the RESTORE
  h.reg_write(kScrubMismatch, 0);
  if (!one_pass(h, starts, true)) return;
  const bool still_running = (h.reg_read(REG_STATUS) >> 4) & 1;
  h.check(still_running, "the MBIST run outlasts the scrub pass");
  bench.check_repair_words("after a pass during the run");
  h.check(h.repair_word(macro) == forced, "macro %d keeps the forced word through the run", macro);
  uint32_t mismatch = h.reg_read(kScrubMismatch);
  h.check((mismatch & 0xFFFF) == 0, "SCRUB_MISMATCH %08x after a RESTORE refused under MBIST", mismatch);
  h.check(!h.irq_scrub_mismatch(), "no scrub-mismatch interrupt for a refused RESTORE");
  ScrubStatus status = read_scrub_status(h);
  h.check(status.last == 1 && status.passes == 1, "SCRUB_STATUS last %u passes %u", status.last,
          status.passes);

  // the run sees one steering throughout
  auto result = bench.wait_result(2000000);
  if (h.check(result.has_value(), "repaired-mode MBIST_RESULT")) {
    bench.check_parallel_result(*result, macro / 32, true, expect);
  }
  h.check(!((h.reg_read(REG_STATUS) >> 4) & 1), "STATUS.MBIST_BUSY clear after the result");

  // the next pass restores the word
  if (!one_pass(h, starts, true)) return;
  const ScrubPass pass = model_pass(bench);
  bench.check_repair_words("after the pass that follows the run");
  h.check(h.repair_word(macro) == image[macro], "macro %d restored to the image word", macro);
  mismatch = h.reg_read(kScrubMismatch);
  h.check(pass.restored.size() == 1 && (mismatch & 0xFFFF) == 1 && ((mismatch >> 16) & 0x1FF) == static_cast<uint32_t>(macro),
          "SCRUB_MISMATCH %08x, expected one RESTORE of macro %d (model restored %zu)", mismatch, macro,
          pass.restored.size());
  h.check(h.irq_scrub_mismatch(), "scrub-mismatch interrupt after the RESTORE");
}
