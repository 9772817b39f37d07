// Memory test bench on the top-level harness

#include "cpn_mem_bench.h"

#include <algorithm>

#include "cpn_otp_model.h"

namespace cpn {
namespace mem {

namespace {

constexpr int kReqWords = 5;

void pack_request(uint32_t* req, bool we, uint32_t addr, const RawBits& data) {
  for (int k = 0; k < kReqWords; ++k) req[k] = 0;
  for (int k = 0; k < 4; ++k) req[k] = data.word[k];
  req[4] = data.word[4] & 0xFFFF;
  req[4] |= (addr & 0x3FFF) << 16;
  req[4] |= (we ? 1u : 0u) << 30;
  req[4] |= 1u << 31;
}

}  // namespace

RepairGeom macro_geom(const TbConfig& cfg, int macro) {
  const Geom& geom = cfg.macro_geom(macro);
  return RepairGeom{static_cast<uint32_t>(geom.depth), static_cast<uint32_t>(geom.width),
                    static_cast<uint32_t>(geom.col_mux), static_cast<uint32_t>(geom.spare_cols),
                    static_cast<uint32_t>(geom.spare_rows), geom.mirror};
}

MemBench::MemBench(Harness& harness) : h(harness) {
  const int count = macros();
  states_.resize(count);
  traffic_.resize(count);

  // configure the raw macros from the running configuration
  for (int m = 0; m < count; ++m) {
    SramBank::instance().configure(m, geom(m), h.seed() * 1000u + static_cast<uint32_t>(m) + 1u);
  }
  OtpModel::instance().reset();

  h.on_func([this](int macro, const uint32_t* rdata, bool bist_active, uint32_t* req,
                   uint32_t* ecc) { on_func(macro, rdata, bist_active, req, ecc); });
  SramBank::instance().observer = [this](int macro, bool we, uint32_t addr, const RawBits& wdata) {
    on_raw(macro, we, addr, wdata);
  };
  h.on_repair_word([this](int macro, uint64_t, uint64_t after) {
    word_changes_.push_back({h.cycle(), macro, after});
  });
}

// Drop the hooks, since the harness outlives the bench
MemBench::~MemBench() {
  SramBank::instance().observer = nullptr;
  h.on_func(nullptr);
  h.on_repair_word(nullptr);
}

RawBits MemBench::random_data(uint32_t width) {
  RawBits data;
  for (int k = 0; k < kRawWords; ++k) data.word[k] = static_cast<uint32_t>(h.random(1ull << 32));
  return mask_width(data, width);
}

uint64_t MemBench::reset_with_image(const std::vector<uint64_t>& words) {
  OtpModel::instance().set_image(
      build_otp_image(words.empty() ? std::vector<uint64_t>(macros(), 0) : words));
  h.set_rst_n(false);
  h.cycles(4);
  OtpModel::instance().reset();
  h.set_rst_n(true);
  uint64_t release = h.cycle();
  h.cycles(3);
  for (RepairState& state : states_) state = RepairState();
  return release;
}

bool MemBench::boot(uint64_t max_cycles) {
  reset_with_image({});
  bool ready = h.wait_until([this] { return h.repair_ready(); }, max_cycles, "repair_ready");
  h.info("boot load ended at cycle %llu", static_cast<unsigned long long>(h.cycle()));
  return ready;
}

bool MemBench::repair(const std::vector<std::pair<int, uint64_t>>& entries, uint64_t max_cycles) {
  TxPacket packet;
  packet.type = PKT_REPAIR;
  packet.payload = repair_payload(entries);
  packet.ack_req = true;
  uint32_t seq = h.sender().queue(packet);
  std::optional<AckInfo> ack = h.wait_ack(seq, max_cycles);
  if (!h.check(ack.has_value(), "ACK of REPAIR seq %u", seq)) return false;

  // update the model in entry order
  uint32_t written = 0;
  uint32_t skipped = 0;
  for (const auto& entry : entries) {
    if (entry.first >= macros()) {
      ++skipped;
      continue;
    }
    ++written;
    states_[entry.first].apply(geom(entry.first), RbOp::kWrite, entry.second, 0);
  }
  bool ok = h.check(ack->written == written && ack->skipped == skipped,
                    "REPAIR ACK counts written %u skipped %u, expected %u and %u", ack->written,
                    ack->skipped, written, skipped);
  h.cycles(4);
  return check_repair_words("after REPAIR") && ok;
}

bool MemBench::check_repair_words(const char* when) {
  bool ok = true;
  for (int m = 0; m < macros(); ++m) {
    ok &= h.check(h.repair_word(m) == states_[m].word, "%s: repair_word[%d] %s, expected %s", when,
                  m, describe_word(h.repair_word(m)).c_str(),
                  describe_word(states_[m].word).c_str());
  }
  return ok;
}

bool MemBench::read_repair_register(int macro, uint64_t* word, uint32_t* flags) {
  // byte addresses, four times the word offsets
  constexpr uint32_t kRepairSel = 0x20 * 4;
  constexpr uint32_t kRepairFlags = 0x21 * 4;
  constexpr uint32_t kRepairLo = 0x22 * 4;
  constexpr uint32_t kRepairHi = 0x23 * 4;
  h.reg_write(kRepairSel, static_cast<uint32_t>(macro));
  for (int poll = 0; poll < 50; ++poll) {
    *flags = h.reg_read(kRepairFlags);
    if (*flags & 1) {
      *word = h.reg_read(kRepairLo) | (uint64_t{h.reg_read(kRepairHi)} << 32);
      return true;
    }
  }
  return false;
}

bool MemBench::check_repair_register(int macro, const char* when) {
  uint64_t word = 0;
  uint32_t flags = 0;
  if (!h.check(read_repair_register(macro, &word, &flags), "%s: repair-register read of macro %d ends",
               when, macro)) {
    return false;
  }
  const RepairState& state = states_.at(macro);
  bool ok = h.check(word == state.word, "%s: REPAIR_LO/HI of macro %d %s, expected %s", when, macro,
                    describe_word(word).c_str(), describe_word(state.word).c_str());
  ok &= h.check(((flags >> 1) & 1) == (state.modified ? 1u : 0u),
                "%s: REPAIR_FLAGS.MODIFIED of macro %d is %u", when, macro, (flags >> 1) & 1);
  ok &= h.check(((flags >> 2) & 1) == 0 && ((flags >> 4) & 3) == 0,
                "%s: REPAIR_FLAGS of macro %d %02x, expected no disagreement and status OK", when,
                macro, flags);
  return ok;
}

void MemBench::queue(int macro, const FuncOp& op) { traffic_.at(macro).ops.push_back(op); }

void MemBench::queue_fill_and_check(int macro, const std::vector<uint32_t>& addrs) {
  const uint32_t width = geom(macro).width;
  for (uint32_t addr : addrs) queue(macro, {true, addr, random_data(width)});
  for (uint32_t addr : addrs) queue(macro, {false, addr, {}});
}

bool MemBench::run_traffic(uint64_t max_cycles) {
  checking_raw_ = true;
  h.set_func_traffic(true);
  bool done = h.wait_until(
      [this] {
        for (const MacroTraffic& t : traffic_) {
          if (!t.ops.empty() || !t.reads.empty() || !t.raw.empty()) return false;
        }
        return true;
      },
      max_cycles, "functional traffic");
  h.set_func_traffic(false);
  h.cycles(2);
  checking_raw_ = false;
  for (MacroTraffic& t : traffic_) {
    t.ops.clear();
    t.reads.clear();
    t.raw.clear();
  }
  return done && data_errors_ == 0;
}

bool MemBench::corrected_read(const MacroTraffic& t, const RepairGeom& g, const Pending& pending,
                              const RawBits& got, uint32_t* bit) const {
  int wrong = -1;
  for (uint32_t io = 0; io < g.width; ++io) {
    if (got.get(io) == pending.expect.get(io)) continue;
    if (wrong >= 0) return false;
    wrong = static_cast<int>(io);
  }
  if (wrong < 0) return false;
  const uint32_t colsel = pending.addr % g.col_mux;
  for (const StuckColumn& stuck : t.stuck) {
    if (stuck.io == static_cast<uint32_t>(wrong) && stuck.colsel == colsel &&
        got.get(stuck.io) == stuck.value) {
      *bit = stuck.io;
      return true;
    }
  }
  return false;
}

void MemBench::on_func(int macro, const uint32_t* rdata, bool bist_active, uint32_t* req,
                       uint32_t* ecc) {
  MacroTraffic& t = traffic_.at(macro);
  const RepairGeom g = geom(macro);
  const uint64_t call = t.calls++;
  ecc[0] = 0;

  // compare read data due in this cycle
  while (!t.reads.empty() && t.reads.front().due <= call) {
    Pending pending = t.reads.front();
    t.reads.pop_front();
    RawBits got;
    for (int k = 0; k < kRawWords; ++k) got.word[k] = rdata[k];
    got.word[4] &= 0xFFFF;
    ++reads_checked_;
    uint32_t bit = 0;
    if (pending.due == call && got != pending.expect && corrected_read(t, g, pending, got, &bit)) {
      ++t.corrected;
      t.last_corrected = h.cycle();
      ++t.events;
      ++t.accepted;
      ecc[0] = (1u << 22) | ((pending.addr & 0x3FFF) << 8) | (bit & 0xFF);
    } else if (pending.due != call || got != pending.expect) {
      ++data_errors_;
      if (data_errors_ <= 10) {
        h.fail("macro %d read of address %u: got %s, expected %s (repair %s)", macro, pending.addr,
               got.hex(g.width).c_str(), pending.expect.hex(g.width).c_str(),
               describe_word(states_[macro].word).c_str());
      }
    } else if (t.storm) {
      const bool outside = h.random(8) == 0;
      const uint32_t storm_bit = outside ? g.width + static_cast<uint32_t>(h.random(256 - g.width))
                                         : static_cast<uint32_t>(h.random(g.width));
      ++t.events;
      if (!outside) ++t.accepted;
      ecc[0] = (1u << 22) | ((pending.addr & 0x3FFF) << 8) | storm_bit;
    }
  }

  // issue the next access
  for (int k = 0; k < kReqWords; ++k) req[k] = 0;
  if (bist_active) return;
  if (t.ops.empty() && generating_ && t.generator) {
    FuncOp next;
    if (t.generator(&next)) t.ops.push_back(next);
  }
  if (t.ops.empty()) return;
  FuncOp op = t.ops.front();
  t.ops.pop_front();
  const uint32_t addr = op.addr % g.depth;
  const RepairState& state = states_[macro];
  pack_request(req, op.we, addr, mask_width(op.data, g.width));
  RawExpect expect{op.we, steer_raw_addr(g, state, addr), {}};
  if (op.we) {
    expect.data = steer_write_data(g, state, op.data);
    t.shadow[addr] = mask_width(op.data, g.width);
  } else {
    auto known = t.shadow.find(addr);
    if (known != t.shadow.end()) t.reads.push_back({call + 2, addr, known->second});
  }
  if (checking_raw_) t.raw.push_back(expect);
}

void MemBench::add_stuck_column(int macro, uint32_t io, uint32_t colsel, bool value) {
  const RepairGeom g = geom(macro);
  const uint32_t column = phys_col(io, colsel, g.col_mux, g.mirror);
  for (uint32_t row = 0; row < g.raw_rows(); ++row) array(macro).add_stuck(row, column, value);
  traffic_.at(macro).stuck.push_back({io, colsel, value});
}

void MemBench::add_stuck_spare(int macro, uint32_t spare, uint32_t io, uint32_t colsel, bool value) {
  const RepairGeom g = geom(macro);
  const uint32_t column = phys_col(g.width + spare, colsel, g.col_mux, g.mirror);
  for (uint32_t row = 0; row < g.raw_rows(); ++row) array(macro).add_stuck(row, column, value);
  traffic_.at(macro).stuck.push_back({io, colsel, value});
}

void MemBench::start_traffic(bool check_raw) {
  checking_raw_ = check_raw;
  generating_ = true;
  h.set_func_traffic(true);
}

bool MemBench::stop_traffic(uint64_t max_cycles) {
  generating_ = false;
  bool done = h.wait_until(
      [this] {
        for (const MacroTraffic& t : traffic_) {
          if (!t.ops.empty() || !t.reads.empty()) return false;
        }
        return true;
      },
      max_cycles, "the last functional reads");
  h.set_func_traffic(false);
  h.cycles(2);
  checking_raw_ = false;
  for (MacroTraffic& t : traffic_) {
    t.ops.clear();
    t.reads.clear();
    t.raw.clear();
  }
  return done;
}

void MemBench::on_raw(int macro, bool we, uint32_t addr, const RawBits& wdata) {
  if (!checking_raw_) return;
  MacroTraffic& t = traffic_.at(macro);
  const RepairGeom g = geom(macro);
  ++raw_checked_;
  if (t.raw.empty()) {
    ++data_errors_;
    if (data_errors_ <= 10) h.fail("macro %d: raw access to %u with no functional request", macro, addr);
    return;
  }
  RawExpect expect = t.raw.front();
  t.raw.pop_front();
  RawBits data = mask_width(wdata, g.raw_width());
  // a read carries zero write data
  bool ok = expect.we == we && expect.addr == addr && data == expect.data;
  if (!ok) {
    ++data_errors_;
    if (data_errors_ <= 10) {
      h.fail("macro %d raw %s at %u data %s, expected %s at %u data %s", macro, we ? "write" : "read",
             addr, data.hex(g.raw_width()).c_str(), expect.we ? "write" : "read", expect.addr,
             expect.data.hex(g.raw_width()).c_str());
    }
  }
}

MbistOutcome MemBench::predict(int macro, const MarchProgram& program, bool raw, bool analyze) {
  SramArray copy = array(macro);
  MbistOutcome outcome;
  outcome.run = run_march(copy, raw ? nullptr : &states_[macro], program, 0);
  outcome.fail = outcome.run.fail;
  if (analyze) {
    RepairSolution solution;
    outcome.repairable = repair_search(geom(macro), outcome.run.cells, &solution);
    outcome.word = solution.word;
  }
  return outcome;
}

uint32_t MemBench::send_mbist(const MbistCommand& command, bool ack_req) {
  TxPacket packet;
  packet.type = PKT_MBIST;
  packet.payload = command.payload();
  packet.ack_req = ack_req;
  return h.sender().queue(packet);
}

std::optional<std::vector<uint32_t>> MemBench::wait_result(uint64_t max_cycles) {
  auto find = [this]() {
    std::deque<RxPacket>& responses = h.responses();
    for (auto it = responses.begin(); it != responses.end(); ++it) {
      if (it->header.type == PKT_MBIST_RESULT) return it;
    }
    return responses.end();
  };
  bool seen = h.wait_until([&] { return find() != h.responses().end(); }, max_cycles,
                           "MBIST_RESULT");
  if (!seen) return std::nullopt;
  auto it = find();
  std::vector<uint32_t> payload = it->payload;
  h.responses().erase(it);
  h.check(payload.size() == 4, "MBIST_RESULT payload of %zu words, expected 4", payload.size());
  payload.resize(4, 0);
  return payload;
}

bool MemBench::check_serial_result(const std::vector<uint32_t>& result, int engine, int macro,
                                   bool apply, bool last, const MbistOutcome& outcome) {
  const RepairGeom g = geom(macro);
  const bool overflow = (result[0] >> 20) & 1;
  const bool dut_repairable = (result[0] >> 18) & 1;
  const uint64_t word = result[2] | (uint64_t{result[3]} << 32);
  bool ok = true;

  uint32_t expect0 = result_word0(engine, true, false, apply, last, macro, true, outcome.repairable,
                                  apply && outcome.fail && outcome.repairable, overflow);
  ok &= h.check(result[0] == expect0, "macro %d result word 0 %08x, expected %08x", macro, result[0],
                expect0);
  ok &= h.check(!(overflow && dut_repairable), "macro %d overflow with repairable set", macro);
  uint32_t expect1 = outcome.fail ? 1u << (macro % 32) : 0u;
  ok &= h.check(result[1] == expect1, "macro %d result fail word %08x, expected %08x", macro,
                result[1], expect1);
  if (dut_repairable) {
    AnalysisCheck check = check_result_word(g, outcome.run.cells, word);
    ok &= h.check(check.ok, "macro %d repair word %s: %s", macro, describe_word(word).c_str(),
                  check.why.c_str());
    if (!outcome.fail) ok &= h.check(word == 0, "macro %d passed but its repair word is %016llx",
                                     macro, static_cast<unsigned long long>(word));
  }
  if (!outcome.repairable || !dut_repairable) {
    h.info("macro %d: %zu fail cells, exhaustive search %s, analyzer %s%s", macro,
           outcome.run.cells.size(), outcome.repairable ? "repairable" : "unrepairable",
           dut_repairable ? "repairable" : "unrepairable", overflow ? " (overflow)" : "");
  }
  if (apply && outcome.fail && dut_repairable) states_[macro].apply(g, RbOp::kWrite, word, 0);
  return ok;
}

bool MemBench::check_parallel_result(const std::vector<uint32_t>& result, int engine,
                                     bool repaired, uint32_t fail_mask) {
  uint32_t expect0 = result_word0(engine, false, repaired, false, true, 0, false, false, false, false);
  bool ok = h.check(result[0] == expect0, "engine %d parallel result word 0 %08x, expected %08x",
                    engine, result[0], expect0);
  ok &= h.check(result[1] == fail_mask, "engine %d parallel fail mask %08x, expected %08x", engine,
                result[1], fail_mask);
  ok &= h.check(result[2] == 0 && result[3] == 0, "engine %d parallel repair words not zero",
                engine);
  return ok;
}

}  // namespace mem
}  // namespace cpn
