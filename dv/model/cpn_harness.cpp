// Top-level test harness

#include "cpn_harness.h"

#include <arpa/inet.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <sys/socket.h>
#include <ucontext.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>

#include "cpn_dpi.h"
#include "cpn_link_model.h"
#include "cpn_rs.h"
#include "cpn_scan_model.h"
#include "cpn_tap.h"

namespace cpn {

namespace {

struct TestAbort {};

struct RegisteredTest {
  TestFn function = nullptr;
  bool wrapped = false;
  bool power_up = false;
};

std::map<std::string, RegisteredTest>& registry() {
  static std::map<std::string, RegisteredTest> tests;
  return tests;
}

constexpr size_t COROUTINE_STACK = 64u << 20;
constexpr uint32_t CTRL_ADDRESS = 0x04;
constexpr uint32_t STATUS_ADDRESS = 0x14;
constexpr uint32_t STATUS_NET_DRAINED = 1u << 3;
constexpr uint32_t STATUS_LBIST_RUN = 1u << 6;
constexpr uint32_t PORT_CTRL_ADDRESS = 0x10;
constexpr uint32_t MBX_OUT_DATA_ADDRESS = 0xB0;
constexpr int RESET_QUIET_CYCLES = 2;

}  // namespace

TestRegistration::TestRegistration(const char* name, TestFn function, bool wrapped, bool power_up) {
  registry()[name] = {function, wrapped, power_up};
}

TestFn find_test(const std::string& name) {
  auto it = registry().find(name);
  return it == registry().end() ? nullptr : it->second.function;
}

bool test_wants_wrappers(const std::string& name) {
  auto it = registry().find(name);
  return it != registry().end() && it->second.wrapped;
}

bool test_power_up(const std::string& name) {
  auto it = registry().find(name);
  return it != registry().end() && it->second.power_up;
}

Harness& harness() {
  static Harness instance;
  return instance;
}

struct Harness::Bitbang {
  int listen_fd = -1;
  int fd = -1;
  std::string buffer;
  bool tck = false;
  bool tms = true;
  bool tdi = false;
  bool trst_asserted = false;

  ~Bitbang() {
    if (fd >= 0) close(fd);
    if (listen_fd >= 0) close(listen_fd);
  }
};

struct Harness::Coroutine {
  ucontext_t main_context;
  ucontext_t test_context;
  std::vector<char> stack;
  bool started = false;
};

static void coroutine_entry() { harness().run_test_body(); }

Harness::Harness() : sender_(*this) {}
Harness::~Harness() = default;

// ---------------------------------------------------------------------------
// Run control
// ---------------------------------------------------------------------------

uint64_t Harness::random(uint64_t bound) { return bound ? rng_() % bound : 0; }

bool Harness::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

void Harness::dpi_start(const std::string& test, uint32_t seed) {
  test_name_ = test;
  seed_ = seed;
  rng_.seed(seed * 0x9E3779B97F4A7C15ull + 1);
  repair_words_.assign(cfg_.num_macros, 0);
  resp_rs_ = cfg_.flight();
  trace_tx_ = getenv("CPN_TRACE_TX") != nullptr;
  if (cfg_.flight()) {
    // Gaps on both streams by default in the flight build
    in_valid_probability_ = 0.85;
    out_ready_probability_ = 0.85;
  }
  tap_ = std::make_unique<TapDriver>();
  scan_ = std::make_unique<ScanBench>(cfg_.num_nodes, cfg_.bus_width, cfg_.channels,
                                      cfg_.log_depth,
                                      [this](const std::string& message) { fail("%s", message.c_str()); });
  scan_->set_wrapped(cfg_.wrapped);
  func_samples_.assign(cfg_.num_nodes, {0, 0});
  link_ = std::make_unique<LinkModel>(
      [this](const Packet& packet) { return apply(packet); },
      [this](const std::string& message) { fail("%s", message.c_str()); });
  link_->set_flight(cfg_.flight());
  egress_ = std::make_unique<EgressReceiver>(
      cfg_.flight(), [this](const std::string& message) { fail("%s", message.c_str()); },
      [this](const RxPacket& packet, uint64_t start) { on_response(packet, start); },
      [this](const CutResponse& cut) { on_cut(cut); });
  coroutine_ = std::make_unique<Coroutine>();
  coroutine_->stack.resize(COROUTINE_STACK);
  getcontext(&coroutine_->test_context);
  coroutine_->test_context.uc_stack.ss_sp = coroutine_->stack.data();
  coroutine_->test_context.uc_stack.ss_size = coroutine_->stack.size();
  coroutine_->test_context.uc_link = &coroutine_->main_context;
  makecontext(&coroutine_->test_context, coroutine_entry, 0);
  printf("Test %s, seed %u, configuration %d (%s): %d nodes, B = %d, %d channels, log depth %d, "
         "%d macros\n",
         test.c_str(), seed, cfg_.cfg_sel, cfg_.flight() ? "flight" : "ground", cfg_.num_nodes,
         cfg_.bus_width, cfg_.channels, cfg_.log_depth, cfg_.num_macros);
  fflush(stdout);
}

void Harness::yield() { swapcontext(&coroutine_->test_context, &coroutine_->main_context); }

void Harness::run_test_body() {
  try {
    // Take the DUT out of reset and the TAP to Run-Test/Idle
    const int low_cycles = test_power_up(test_name_) ? 1 + static_cast<int>(random(8)) : 8;
    if (low_cycles != 8) info("rst_n low for %d cycle%s from power-up", low_cycles, low_cycles == 1 ? "" : "s");
    rst_n_ = false;
    cycles(low_cycles);
    rst_n_ = true;
    cycles(RESET_QUIET_CYCLES + 1);
    if (!cfg_.flight()) tap_->reset_to_idle();
    TestFn function = find_test(test_name_);
    function(*this);

    // Let everything in flight finish, then check that nothing is left over
    wait_until([this] { return ingress_idle() && link_->outstanding() == 0 && scan_->idle(); },
               drain_cycles_, "the end of all expected responses and scan activity");
  } catch (const TestAbort&) {
  }
  body_done_ = true;
}

void Harness::cycles(uint64_t count) {
  uint64_t target = cycle_ + count;
  wait_done_ = [this, target] { return cycle_ >= target; };
  wait_deadline_ = target + 1;
  yield();
}

bool Harness::wait_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  if (done()) return true;
  wait_done_ = done;
  wait_deadline_ = cycle_ + max_cycles;
  wait_timed_out_ = false;
  yield();
  if (wait_timed_out_) {
    fail("timeout after %lu cycles waiting for %s", static_cast<unsigned long>(max_cycles), what);
    if (link_->outstanding()) info("model still expects: %s", link_->outstanding_text().c_str());
    if (!scan_->idle()) info("scan model still expects: %s", scan_->pending_text().c_str());
    return false;
  }
  return true;
}

void Harness::info(const char* format, ...) {
  va_list args;
  va_start(args, format);
  printf("[%8lu] ", static_cast<unsigned long>(cycle_));
  vprintf(format, args);
  printf("\n");
  va_end(args);
  fflush(stdout);
}

bool Harness::check(bool ok, const char* format, ...) {
  if (ok) return true;
  ++failures_;
  if (failures_ <= 40) {
    va_list args;
    va_start(args, format);
    printf("[%8lu] ERROR: ", static_cast<unsigned long>(cycle_));
    vprintf(format, args);
    printf("\n");
    va_end(args);
    fflush(stdout);
  }
  return false;
}

void Harness::fail(const char* format, ...) {
  ++failures_;
  if (failures_ > 40) return;
  va_list args;
  va_start(args, format);
  printf("[%8lu] ERROR: ", static_cast<unsigned long>(cycle_));
  vprintf(format, args);
  printf("\n");
  va_end(args);
  fflush(stdout);
}

void Harness::abort_test(const char* reason) {
  fail("test aborted: %s", reason);
  throw TestAbort();
}

void Harness::measure(const char* name, double value, double requirement) {
  printf("%s: %.1f%% (requirement >= %.0f%%)\n", name, value, requirement);
  fflush(stdout);
  if (value < requirement) fail("%s %.1f%% is below its requirement of %.0f%%", name, value, requirement);
}

void Harness::end_run() {
  if (finished_) return;
  finished_ = true;
  if (egress_valid_drops_)
    fail("%s %lu times before its word was taken",
         cfg_.flight() ? "m_axis_tvalid fell or m_axis_tdata or m_axis_tlast changed"
                       : "tp_out_valid fell or tp_out_data changed",
         static_cast<unsigned long>(egress_valid_drops_));
  if (tkeep_errors_)
    fail("m_axis_tkeep was not all ones in %lu words", static_cast<unsigned long>(tkeep_errors_));
  if (tready_follows_valid_)
    fail("s_axis_tready followed s_axis_tvalid within a cycle %lu times",
         static_cast<unsigned long>(tready_follows_valid_));
  if (cfg_.flight())
    info("APB: %lu transfers, at most %d wait states", static_cast<unsigned long>(apb_transfers_),
         apb_max_waits_);
  printf("%s %s%s%s\n", failures_ ? "FAIL" : "PASS", test_name_.c_str(), tag_.empty() ? "" : ".",
         tag_.c_str());
  fflush(stdout);
}

int Harness::dpi_finish() { return failures_ ? 1 : 0; }

// ---------------------------------------------------------------------------
// Resets
// ---------------------------------------------------------------------------

void Harness::set_rst_n(bool level) { rst_n_ = level; }

void Harness::reset(int low_cycles) {
  rst_n_ = false;
  cycles(low_cycles);
  rst_n_ = true;
  cycles(RESET_QUIET_CYCLES + 1);
}

void Harness::set_trst_n(bool level) { trst_n_ = level; }

void Harness::trst_pulse(int half_periods) {
  trst_n_ = false;
  trst_pulse_left_ = half_periods;
  tap_->clear();
  wait_until([this] { return trst_pulse_left_ == 0; }, 100000, "the TRST_N pulse");
  trst_n_ = true;
  tap_ir_ = TAP_IR_IDCODE;
}

void Harness::set_tck_running(bool running) { tap_->set_running(running); }

// Model state that rst_n clears
void Harness::on_reset_asserted() {
  link_->reset();
  scan_->reset();
  egress_->reset();
  response_seq_ = 0;
  seq_gap_open_ = false;
  seq_gap_closing_ = false;
  port_ctrl_pending_ = false;
  in_queue_.clear();
  in_valid_ = false;
  net_owner_mailbox_ = false;
  result_route_mailbox_ = false;
  port_abort_ = false;
  sender_.restart(0);
  resp_rs_ = cfg_.flight();
  resp_t_ = 16;
  resp_rs_before_ = resp_rs_;
  resp_t_before_ = resp_t_;
  reset_quiet_ = RESET_QUIET_CYCLES;
  out_valid_prev_ = false;
}

// ---------------------------------------------------------------------------
// Ingress
// ---------------------------------------------------------------------------

std::vector<uint32_t> Harness::build_words(const TxPacket& given, TxRecord& record) {
  if (!given.raw_words.empty()) return given.raw_words;

  // Flight packets carry RS unless the test asks for it clear
  TxPacket packet = given;
  if (cfg_.flight()) {
    if (packet.rs_clear) {
      packet.rs = false;
    } else if (!packet.rs) {
      packet.rs = true;
      packet.t = flight_t_ > 0 ? flight_t_ : 1 + static_cast<int>(random(16));
    }
    record.packet.rs = packet.rs;
    record.packet.t = packet.t;
  }

  Header header;
  header.type = packet.type;
  header.rs = packet.rs;
  header.t = packet.t;
  header.ack_req = packet.ack_req;
  header.length = packet.length_field ? *packet.length_field : packet.payload.size();
  header.seq = ((packet.seq ? *packet.seq : 0) + packet.seq_error) & 0xFFFF;
  if (packet.reserved0) header.reserved0 = *packet.reserved0;
  uint32_t header_words[2];
  encode_header(header, header_words);
  record.header = header;

  // Build the body, corrupt it and frame it
  std::vector<uint32_t> body = packet.payload;
  body.push_back(packet_crc32(header_words, packet.payload));
  for (int bit : packet.flip_body_bits) body[bit / 32] ^= 1u << (bit % 32);
  std::vector<uint32_t> framed;
  if (packet.rs) {
    framed = rs_frame_body(body, packet.t);
    const int data = rs_data_words(packet.t);
    const int parity = rs_parity_words(packet.t);
    const int codewords = (static_cast<int>(body.size()) + data - 1) / data;
    size_t position = 0;
    for (int cw = 0; cw < codewords; ++cw) {
      int words = std::min(data, static_cast<int>(body.size()) - cw * data);
      int symbols = 4 * words + 2 * packet.t;
      int errors = cw < static_cast<int>(packet.rs_errors_in_codeword.size())
                       ? packet.rs_errors_in_codeword[cw]
                       : packet.rs_errors_per_codeword;
      // Pick distinct symbols of the codeword, padding excluded
      std::vector<int> chosen;
      while (static_cast<int>(chosen.size()) < std::min(errors, symbols)) {
        int symbol = static_cast<int>(random(symbols));
        if (std::find(chosen.begin(), chosen.end(), symbol) == chosen.end()) chosen.push_back(symbol);
      }
      for (int symbol : chosen) {
        uint32_t value = 1 + static_cast<uint32_t>(random(255));
        framed[position + symbol / 4] ^= value << (8 * (symbol % 4));
      }
      position += words + parity;
    }
  } else {
    framed = body;
  }
  for (int bit : packet.flip_port_bits) framed[bit / 32] ^= 1u << (bit % 32);

  for (int bit : packet.flip_header_bits) header_words[bit >= 32 ? 0 : 1] ^= 1u << (bit % 32);
  std::vector<uint32_t> words = {header_words[0], header_words[1]};
  words.insert(words.end(), framed.begin(), framed.end());
  if (packet.truncate_words >= 0 && packet.truncate_words < static_cast<int>(words.size()))
    words.resize(packet.truncate_words);
  return words;
}

int Harness::send(const TxPacket& packet) {
  TxRecord record;
  record.id = static_cast<int>(records_.size());
  record.packet = packet;
  record.packet.payload.clear();
  record.words = build_words(packet, record);
  record.header_good = record.words.size() >= 2 && header_ok(record.words.data());

  // Words after the packet move TLAST later (flight)
  for (int i = 0; i < packet.extra_words; ++i)
    record.words.push_back(static_cast<uint32_t>(random(1ull << 32)));
  for (size_t i = 0; i < record.words.size(); ++i) {
    PortWord word{record.words[i], record.id, !packet.no_tlast && i + 1 == record.words.size()};
    if (std::find(packet.keep_partial_words.begin(), packet.keep_partial_words.end(),
                  static_cast<int>(i)) != packet.keep_partial_words.end())
      word.keep = static_cast<uint32_t>(random(15));
    in_queue_.push_back(word);
  }
  if (trace_tx_)
    info("transmission %d: %s seq %u, RS %d t %d, %zu port words", record.id,
         type_name(record.header.type), record.header.seq, record.header.rs, record.header.t,
         record.words.size());
  records_.push_back(std::move(record));
  records_.back().words.clear();
  records_.back().words.shrink_to_fit();
  return records_.back().id;
}

void Harness::send_words(const std::vector<uint32_t>& words, bool last_marks_end) {
  for (size_t i = 0; i < words.size(); ++i)
    in_queue_.push_back({words[i], -1, last_marks_end && i + 1 == words.size()});
}

bool Harness::ingress_idle() const { return in_queue_.empty() && !in_valid_; }

bool Harness::wait_ingress_idle(uint64_t max_cycles) {
  return wait_until([this] { return ingress_idle(); }, max_cycles, "the ingress queue to empty");
}

// ---------------------------------------------------------------------------
// Egress
// ---------------------------------------------------------------------------

// Response numbers run on by one, except where a port abort discarded responses
void Harness::check_response_seq(uint32_t seq, uint64_t start_cycle, const char* what) {
  if (resync_response_seq_) {
    if (seq != response_seq_) info("response numbers resume at %u after %u", seq, response_seq_);
    response_seq_ = seq;
    resync_response_seq_ = false;
  }
  const uint32_t ahead = (seq - response_seq_) & 0xFFFF;
  if (ahead != 0) {
    check(seq_gap_open_ && ahead < 0x8000,
          "%s carries response sequence number %u, expected %u%s", what, seq, response_seq_,
          seq_gap_open_ ? " or a later one" : "");
    if (seq_gap_open_) response_seq_gap_ += ahead;
  }
  response_seq_ = (seq + 1) & 0xFFFF;
  if (seq_gap_open_ && seq_gap_closing_ && start_cycle > seq_gap_close_cycle_) seq_gap_open_ = false;
}

void Harness::on_cut(const CutResponse& cut) {
  info("egress: response %s", cut.describe().c_str());
  if (cut.header_seen && !cut.corrected) check_response_seq(cut.seq, cut.start_cycle, "cut response");
}

void Harness::on_response(const RxPacket& packet, uint64_t start_cycle) {
  const Header& header = packet.header;
  const bool restored = !egress_->cuts().empty() && egress_->cuts().back().corrected &&
                        egress_->cuts().back().start_cycle == start_cycle;
  check(packet.crc_good, "response %s has a bad CRC-32", packet.describe().c_str());
  check(packet.rs_good && (packet.rs_corrected == 0 || restored), "response %s has RS errors",
        packet.describe().c_str());
  check(!header.ack_req, "response %s has ack_req set", packet.describe().c_str());
  check_response_seq(header.seq, start_cycle, ("response " + packet.describe()).c_str());
  auto coded_as = [&header](bool rs, int t) { return header.rs == rs && (!rs || header.t == t); };
  // Responses started before a CTRL write keep the old coding, so the old coding is
  // accepted until the first response in the new one
  bool new_coding = coded_as(resp_rs_, resp_t_);
  check(new_coding || (old_coding_open_ && coded_as(resp_rs_before_, resp_t_before_)),
        "response %s: RS %d t %d, register CTRL sets RS %d t %d", packet.describe().c_str(),
        header.rs, header.t, resp_rs_, resp_t_);
  if (new_coding) old_coding_open_ = false;
  check(header.length <= static_cast<uint32_t>(MAX_PAYLOAD_WORDS), "response too long");

  switch (header.type) {
    case PKT_ACK:
    case PKT_STATUS:
      link_->on_response(packet);
      break;
    case PKT_ERROR: {
      link_->on_response(packet);
      ErrorInfo error = decode_error(packet);
      sender_.on_error(error);
      break;
    }
    case PKT_FAIL_LOG:
      scan_->on_fail_log(packet.payload, MAX_PAYLOAD_WORDS);
      break;
    case PKT_MBIST_RESULT:
      break;
    case PKT_LBIST_RESULT:
      scan_->on_lbist_result(packet.payload, true, start_cycle);
      break;
    default:
      fail("egress packet of type %s (0x%x)", type_name(header.type), header.type);
  }
  responses_.push_back(packet);
  if (responses_.size() > 20000) responses_.pop_front();
}

std::optional<RxPacket> Harness::wait_response(const std::function<bool(const RxPacket&)>& match,
                                               uint64_t max_cycles, const char* what) {
  std::optional<RxPacket> found;
  auto look = [&]() {
    for (auto it = responses_.begin(); it != responses_.end(); ++it) {
      if (match(*it)) {
        found = *it;
        responses_.erase(it);
        return true;
      }
    }
    return false;
  };
  wait_until(look, max_cycles, what);
  return found;
}

std::optional<ErrorInfo> Harness::wait_error(uint64_t max_cycles) {
  auto packet = wait_response([](const RxPacket& p) { return p.header.type == PKT_ERROR; },
                              max_cycles, "an ERROR response");
  if (!packet) return std::nullopt;
  return decode_error(*packet);
}

std::optional<AckInfo> Harness::wait_ack(uint32_t seq, uint64_t max_cycles) {
  auto packet = wait_response(
      [seq](const RxPacket& p) { return p.header.type == PKT_ACK && decode_ack(p).seq == seq; },
      max_cycles, "an ACK");
  if (!packet) return std::nullopt;
  return decode_ack(*packet);
}

std::optional<std::vector<uint32_t>> Harness::request_status(uint64_t max_cycles) {
  TxPacket control;
  control.type = PKT_CONTROL;
  control.payload = {1};
  sender_.queue(control);
  auto packet = wait_response([](const RxPacket& p) { return p.header.type == PKT_STATUS; },
                              max_cycles, "a STATUS response");
  if (!packet) return std::nullopt;
  return packet->payload;
}

void Harness::forget_responses() { link_->mark_may_be_lost(); }

// ---------------------------------------------------------------------------
// Logic BIST
// ---------------------------------------------------------------------------

std::vector<uint32_t> Harness::lbist_payload(const LbistRequest& request) {
  std::vector<LbistRecord> records;
  for (const LbistHostRequest& host : request.hosts) {
    LbistRecord record;
    record.host = host.host;
    record.seed = host.seed;
    record.misr_mask = host.misr_mask;
    if (host.expected) {
      record.expected = *host.expected;
    } else if (host.host >= 0 && host.host < cfg_.num_nodes) {
      record.expected = scan_->lbist_signature(host.host, request.patterns, host.seed, host.misr_mask);
    }
    if (host.corrupt_expected) record.expected ^= 1u;
    records.push_back(record);
  }
  return cpn::lbist_payload(request.patterns, records, request.word0_high);
}

TxPacket Harness::lbist_packet(const LbistRequest& request) {
  TxPacket packet;
  packet.type = PKT_LBIST;
  packet.payload = lbist_payload(request);
  packet.ack_req = request.ack_req;
  return packet;
}

uint32_t Harness::send_lbist(const LbistRequest& request) {
  return sender_.queue(lbist_packet(request));
}

std::optional<LbistResult> Harness::wait_lbist_result(uint64_t max_cycles) {
  auto packet = wait_response([](const RxPacket& p) { return p.header.type == PKT_LBIST_RESULT; },
                              max_cycles, "an LBIST_RESULT");
  if (!packet) return std::nullopt;
  return decode_lbist_result(packet->payload);
}

bool Harness::check_lbist_result(const RxPacket& packet) {
  if (!check(packet.header.type == PKT_LBIST_RESULT && packet.crc_good,
             "mailbox response %s, expected a clean LBIST_RESULT", packet.describe().c_str()))
    return false;
  const int before = failures_;
  scan_->on_lbist_result(packet.payload, false, cycle_);
  return failures_ == before;
}

uint32_t Harness::request_lbist_results(bool ack_req) {
  TxPacket packet;
  packet.type = PKT_CONTROL;
  packet.payload = {4};
  packet.ack_req = ack_req;
  return sender_.queue(packet);
}

bool Harness::read_lbist_run() {
  // The register is sampled somewhere within the access
  const ScanBench::LbistState before = scan_->lbist_state();
  const bool running_before = before == ScanBench::LbistState::RUNNING && scan_->lbist_started() &&
                              !scan_->lbist_abort_possible();
  const uint32_t status = reg_read(STATUS_ADDRESS);
  const bool flag = status & STATUS_LBIST_RUN;
  const ScanBench::LbistState after = scan_->lbist_state();
  if (running_before && after == ScanBench::LbistState::RUNNING && !scan_->lbist_abort_possible())
    check(flag, "STATUS.LBIST_RUN clear while a logic BIST run is in progress (STATUS %08x)", status);
  if (before == ScanBench::LbistState::IDLE && after == ScanBench::LbistState::IDLE)
    check(!flag, "STATUS.LBIST_RUN set with no logic BIST run in progress (STATUS %08x)", status);
  // Every host has ended and the flag is down: the result has left the merger
  if (before == ScanBench::LbistState::ENDING && !flag) scan_->lbist_settle(cycle_);
  return flag;
}

void Harness::on_repair_word(std::function<void(int, uint64_t, uint64_t)> hook) {
  repair_hook_ = std::move(hook);
}

// ---------------------------------------------------------------------------
// Unit outcomes of accepted packets
// ---------------------------------------------------------------------------

LbistBusy Harness::lbist_busy() const {
  switch (scan_->lbist_state()) {
    case ScanBench::LbistState::IDLE: return LbistBusy::NO;
    case ScanBench::LbistState::ENDING: return LbistBusy::MAYBE;
    default: break;
  }
  if (scan_->lbist_abort_possible()) return LbistBusy::MAYBE;
  return scan_->lbist_cycles_left() >= lbist_margin_ ? LbistBusy::YES : LbistBusy::MAYBE;
}

bool Harness::lbist_unsettled(const char* what) {
  fail("lbist: %s accepted where the model cannot tell whether the logic BIST run is still in "
       "progress when it is applied; the test must wait for the run's LBIST_RESULT",
       what);
  return false;
}

Application Harness::apply(const Packet& packet) {
  auto custom = appliers_.find(packet.header.type);
  if (custom != appliers_.end()) return custom->second(packet);

  Application outcome;
  outcome.ack = packet.header.ack_req;
  const LbistBusy busy = lbist_busy();
  auto refuse = [&outcome](int busy_bit) {
    outcome.cause = CAUSE_REFUSED;
    outcome.busy = busy_bit;
    outcome.ack = false;
  };
  switch (packet.header.type) {
    case PKT_STREAM:
      if (busy != LbistBusy::NO) {
        if (busy == LbistBusy::MAYBE && !net_owner_mailbox_) lbist_unsettled("STREAM");
        refuse(busy == LbistBusy::YES ? 1 : -1);
      } else if (net_owner_mailbox_ || !scan_->accept_stream(packet.payload)) {
        refuse(0);
      }
      break;
    case PKT_CONFIG:
      if (busy != LbistBusy::NO) {
        if (busy == LbistBusy::MAYBE && !net_owner_mailbox_) lbist_unsettled("CONFIG");
        refuse(busy == LbistBusy::YES ? 1 : -1);
      } else if (net_owner_mailbox_ || !scan_->accept_config(packet.payload)) {
        refuse(0);
      }
      break;
    case PKT_LBIST:
      if (busy != LbistBusy::NO) {
        if (busy == LbistBusy::MAYBE && !net_owner_mailbox_) lbist_unsettled("LBIST");
        refuse(busy == LbistBusy::YES ? 1 : -1);
      } else if (net_owner_mailbox_) {
        refuse(0);
      } else {
        ScanBench::LbistVerdict verdict = scan_->accept_lbist(packet.payload, cycle_);
        if (verdict.refused) refuse(verdict.busy);
      }
      break;
    case PKT_CONTROL: {
      uint32_t word = packet.payload.empty() ? 0 : packet.payload[0];
      if (word & 1) {
        outcome.status = true;
        uint64_t sticky = scan_->sticky();
        const uint64_t open = busy == LbistBusy::NO ? 0 : scan_->lbist_sticky_open();
        if (busy == LbistBusy::NO)
          outcome.status_words = {static_cast<uint32_t>(sticky), static_cast<uint32_t>(sticky >> 32)};
        uint32_t low = link_->expected_seq();
        outcome.verify = [this, low, busy, sticky, open](const std::vector<uint32_t>& words) -> std::string {
          // Packets accepted after this one may be counted too
          uint32_t port = words[3] & 0xFFFF;
          uint32_t ahead = (port - low) & 0xFFFF;
          uint32_t limit = (link_->expected_seq() - low) & 0xFFFF;
          char text[200];
          if (ahead > limit) {
            snprintf(text, sizeof text, "port expected number %u outside %u to %u", port, low,
                     link_->expected_seq());
            return text;
          }
          const bool run = words[2] & STATUS_LBIST_RUN;
          if (busy == LbistBusy::NO) {
            if (!(words[2] & STATUS_NET_DRAINED))
              return "STATUS.NET_DRAINED clear in a status taken after the drain";
            if (run) return "STATUS.LBIST_RUN set with no logic BIST run in progress";
            return "";
          }
          // During a run the status is taken at once; a host still running may yet fail
          if (busy == LbistBusy::YES && !run)
            return "STATUS.LBIST_RUN clear in a status taken during a logic BIST run";
          const uint64_t got = static_cast<uint64_t>(words[0]) | static_cast<uint64_t>(words[1]) << 32;
          if ((got & ~open) != (sticky & ~open) || (sticky & ~got)) {
            snprintf(text, sizeof text,
                     "sticky fails %016llx during a run, model %016llx with %016llx still open",
                     static_cast<unsigned long long>(got), static_cast<unsigned long long>(sticky),
                     static_cast<unsigned long long>(open));
            return text;
          }
          return "";
        };
      }
      if (word & 6) {
        if (busy != LbistBusy::NO) {
          if (busy == LbistBusy::MAYBE) lbist_unsettled("CONTROL with a clear or a result read");
          refuse(busy == LbistBusy::YES ? 1 : -1);
          break;
        }
        if (word & 2) scan_->clear_sticky();
        if (word & 4) scan_->expect_lbist_resend(false);
      }
      break;
    }
    case PKT_REPAIR: {
      for (size_t e = 0; e + 2 < packet.payload.size(); e += 3) {
        uint32_t macro = packet.payload[e] & 0x1FF;
        if (macro < static_cast<uint32_t>(cfg_.num_macros))
          ++outcome.written;
        else
          ++outcome.skipped;
      }
      if (outcome.skipped) outcome.ack = true;
      break;
    }
    case PKT_MBIST: {
      // Refuse a payload whose length does not match its command
      const uint32_t command = packet.payload.empty() ? 0 : packet.payload[0];
      const size_t length = ((command >> 19) & 1) ? 3 + ((command >> 20) & 0xF) : 2;
      if (packet.payload.size() != length) refuse(0);
      break;
    }
    default:
      break;
  }
  return outcome;
}

void Harness::set_applier(int type, std::function<Application(const Packet&)> applier) {
  appliers_[type] = std::move(applier);
}

// ---------------------------------------------------------------------------
// TAP and registers
// ---------------------------------------------------------------------------

TapDriver& Harness::tap() { return *tap_; }
ScanBench& Harness::scan() { return *scan_; }
LinkModel& Harness::link() { return *link_; }

bool Harness::tap_wait() {
  return wait_until([this] { return tap_->idle(); }, 2000000, "the TAP sequence");
}

uint32_t Harness::tap_idcode() {
  tap_->shift_ir(TAP_IR_IDCODE, TAP_IR_BITS);
  tap_->shift_dr(TapDriver::to_bits(0, 32));
  tap_wait();
  std::vector<bool> samples = tap_->take_samples();
  tap_ir_ = TAP_IR_IDCODE;
  return static_cast<uint32_t>(TapDriver::from_bits(samples, TAP_IR_BITS, 32));
}

RegResult Harness::reg_access(uint32_t address, bool write, uint32_t data) {
  // An owner change may abort a logic BIST run before the write is answered
  const bool ctrl_write = write && (address & 0xFFC) == CTRL_ADDRESS;
  if (ctrl_write && (((data >> 13) & 1) != 0) != net_owner_mailbox_) scan_->lbist_abort_expected();
  const bool route = (data >> 12) & 1;
  if (ctrl_write) scan_->route_write_issued(cycle_, route);

  // Follow PORT_CTRL.ABORT ahead of the write, because its effects can show before the
  // result comes back
  const bool port_ctrl_write = write && (address & 0xFFC) == PORT_CTRL_ADDRESS;
  const bool abort = data & 1;
  const bool abort_moves = port_ctrl_write && abort != port_abort_;
  if (port_ctrl_write) {
    if (abort && !port_abort_) {
      link_->abort_packet();
      link_->mark_may_be_lost();
      egress_->abort_set_issued(cycle_);
      seq_gap_open_ = true;
      seq_gap_closing_ = false;
    }
    if (!abort && port_abort_) {
      link_->mark_may_be_lost();
      link_->abort_cleared();
      egress_->abort_clear_issued(cycle_);
    }
    port_abort_ = abort;
  }

  RegResult result;
  if (cfg_.flight()) {
    // APB4 with full strobes for writes and any PPROT
    ApbTransfer transfer;
    transfer.address = address & 0xFFF;
    transfer.write = write;
    transfer.data = write ? data : static_cast<uint32_t>(random(1ull << 32));
    transfer.strobe = write ? 0xF : 0x0;
    transfer.prot = static_cast<uint32_t>(random(8));
    ApbResult apb = apb_access(transfer);
    if (abort_moves) {
      // The egress side moves in the first cycle after the write
      port_ctrl_pending_ = true;
      port_ctrl_pending_abort_ = abort;
      port_ctrl_effect_cycle_ = apb.end_cycle + 1;
    }
    result.done = apb.done;
    result.error = apb.error;
    result.data = write ? 0 : apb.data;
    note_register_write(address, write ? data : 0, !write || apb.error || !apb.done);
    if (ctrl_write) scan_->route_write_answered(cycle_, apb.done && !apb.error, route);
    return result;
  }

  if (tap_ir_ != TAP_IR_REG_ACCESS) {
    tap_->shift_ir(TAP_IR_REG_ACCESS, TAP_IR_BITS);
    tap_ir_ = TAP_IR_REG_ACCESS;
  }
  uint64_t request = data | (static_cast<uint64_t>(address & 0xFFF) << 32) |
                     (static_cast<uint64_t>(write) << 44) | (1ull << 45);
  tap_->shift_dr(TapDriver::to_bits(request, TAP_REG_ACCESS_BITS));
  tap_->run_idle(4);
  tap_wait();
  tap_->take_samples();

  // Poll for the result
  for (int attempt = 0; attempt < 50; ++attempt) {
    tap_->shift_dr(TapDriver::to_bits(0, TAP_REG_ACCESS_BITS));
    tap_->run_idle(2);
    tap_wait();
    std::vector<bool> samples = tap_->take_samples();
    result = reg_access_result(TapDriver::from_bits(samples, 0, TAP_REG_ACCESS_BITS));
    if (result.done) break;
  }
  check(result.done, "no REG_ACCESS result for %s of address 0x%03x", write ? "write" : "read",
        address);
  check(result.zero_bits == 0, "REG_ACCESS result bits 45:35 not zero");
  check(!write || result.data == 0 || !result.done, "REG_ACCESS write result carries data");
  note_register_write(address, data, !write || result.error);
  if (ctrl_write) scan_->route_write_answered(cycle_, result.done && !result.error, route);
  // The write has taken effect by the time its result is back
  if (abort_moves) port_ctrl_written(abort, cycle_);
  return result;
}

void Harness::port_ctrl_written(bool abort, uint64_t effect_cycle) {
  port_ctrl_effect_cycle_ = effect_cycle;
  if (abort) {
    egress_->abort_in_effect(effect_cycle);
  } else {
    egress_->abort_cleared(effect_cycle);
    seq_gap_closing_ = true;
    seq_gap_close_cycle_ = effect_cycle;
  }
}

// Follow CTRL in the models once a write to it was answered without an error
void Harness::note_register_write(uint32_t address, uint32_t data, bool ignored) {
  if (ignored || (address & 0xFFC) != CTRL_ADDRESS) return;
  resp_rs_before_ = resp_rs_;
  resp_t_before_ = resp_t_;
  old_coding_open_ = true;
  resp_rs_ = cfg_.flight() || (data & 1);
  resp_t_ = (data >> 4) & 0x1F;
  bool owner = (data >> 13) & 1;
  if (owner != net_owner_mailbox_) scan_->abort_pattern();
  net_owner_mailbox_ = owner;
  result_route_mailbox_ = (data >> 12) & 1;
}

ApbResult Harness::apb_access(const ApbTransfer& transfer, uint64_t max_cycles) {
  wait_until([this] { return !apb_busy(); }, max_cycles, "the APB master to be free");
  apb_start(transfer);
  wait_until([this] { return !apb_busy(); }, max_cycles, "the end of an APB transfer");
  if (!apb_last_.done)
    fail("APB %s of 0x%03x never ended", transfer.write ? "write" : "read", transfer.address);
  return apb_last_;
}

void Harness::apb_start(const ApbTransfer& transfer) {
  if (apb_busy()) fail("APB transfer started while another is in progress");
  apb_transfer_ = transfer;
  apb_pending_ = true;
  apb_last_ = ApbResult();
}

// The edge that ends the cycle in which the master drove apb_phase_
void Harness::apb_edge() {
  if (apb_phase_ == 2) {
    if (pready_) {
      apb_last_.done = true;
      apb_last_.data = prdata_;
      apb_last_.error = pslverr_;
      apb_last_.wait_states = apb_waits_;
      apb_last_.end_cycle = cycle_;
      ++apb_transfers_;
      apb_max_waits_ = std::max(apb_max_waits_, apb_waits_);
      // One wait state, two for a read of MBX_OUT_DATA that finds a word. An access held
      // through rst_n, or set up in the first cycle after it, ends at the fifth edge.
      const char* kind = apb_transfer_.write ? "write" : "read";
      if (apb_spanned_reset_ || apb_start_cycle_ == release_cycle_) {
        check(cycle_ == release_cycle_ + 5,
              "APB %s of 0x%03x across rst_n ended %ld edges after the release, expected 5", kind,
              apb_transfer_.address, static_cast<long>(cycle_ - release_cycle_));
      } else if (apb_start_cycle_ > release_cycle_ + RESET_QUIET_CYCLES) {
        bool mailbox_word = !apb_transfer_.write &&
                            (apb_transfer_.address & 0xFFC) == MBX_OUT_DATA_ADDRESS && !pslverr_;
        int expected = mailbox_word ? 2 : 1;
        check(apb_waits_ == expected, "APB %s of 0x%03x took %d wait states, expected %d", kind,
              apb_transfer_.address, apb_waits_, expected);
      }
      apb_phase_ = 0;
    } else {
      ++apb_waits_;
      if (!rst_n_driven_) apb_spanned_reset_ = true;
    }
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }
}

uint32_t Harness::reg_read(uint32_t address) {
  RegResult result = reg_access(address, false, 0);
  check(!result.error, "register read of 0x%03x answered with an error", address);
  return result.data;
}

void Harness::reg_write(uint32_t address, uint32_t data) {
  RegResult result = reg_access(address, true, data);
  check(!result.error, "register write of 0x%03x answered with an error", address);
}

// ---------------------------------------------------------------------------
// Sender
// ---------------------------------------------------------------------------

uint32_t Sender::queue(const TxPacket& packet) {
  Entry entry;
  entry.packet = packet;
  entry.seq = packet.seq ? *packet.seq : next_seq() & 0xFFFF;
  entries_.push_back(entry);
  return entry.seq;
}

void Sender::restart(uint32_t seq) {
  // Forget transmissions that have not started
  auto& queue = harness_.in_queue_;
  int presented = queue.empty() ? -2 : queue.front().record;
  std::deque<Harness::PortWord> kept;
  for (const auto& word : queue)
    if (!owned_.count(word.record)) kept.push_back(word);
  queue.swap(kept);
  if (queue.empty() || queue.front().record != presented) harness_.in_valid_ = false;
  entries_.clear();
  record_entry_.clear();
  base_seq_ = seq;
  next_index_ = 0;
  rewind_target_ = 0;
  last_error_cycle_ = harness_.cycle();
}

bool Sender::all_sent() const {
  if (next_index_ < entries_.size()) return false;
  for (const auto& word : harness_.in_queue_)
    if (owned_.count(word.record)) return false;
  return true;
}

void Sender::tick() {
  // Keep about one long packet queued ahead of the port
  while (next_index_ < entries_.size() && harness_.in_queue_.size() < 1500) {
    Entry& entry = entries_[next_index_];
    TxPacket packet = entry.packet;
    packet.seq = entry.seq;
    if (entry.sends > 0) {
      // Resend clean
      packet.flip_header_bits.clear();
      packet.flip_body_bits.clear();
      packet.flip_port_bits.clear();
      packet.rs_errors_per_codeword = 0;
      packet.rs_errors_in_codeword.clear();
      packet.truncate_words = -1;
      packet.seq_error = 0;
      packet.length_field.reset();
      packet.reserved0.reset();
      packet.rs_clear = false;
      packet.extra_words = 0;
      packet.no_tlast = false;
      packet.keep_partial_words.clear();
    }
    int id = harness_.send(packet);
    owned_.insert(id);
    record_entry_[id] = next_index_;
    ++entry.sends;
    ++next_index_;
  }
}

void Sender::rewind_to(size_t index) {
  // Drop queued transmissions of the sender that have not started
  auto& queue = harness_.in_queue_;
  int presented = harness_.in_valid_ && !queue.empty() ? queue.front().record : -2;
  std::deque<Harness::PortWord> kept;
  std::set<int> purged;
  for (const auto& word : queue) {
    bool started = word.record == presented ||
                   (word.record >= 0 && harness_.records_[word.record].first_cycle != 0);
    if (!owned_.count(word.record) || started)
      kept.push_back(word);
    else
      purged.insert(word.record);
  }
  queue.swap(kept);

  // A transmission that never started keeps its corruption for the next one
  for (int record : purged) {
    auto it = record_entry_.find(record);
    if (it != record_entry_.end() && it->second < entries_.size() && entries_[it->second].sends > 0)
      --entries_[it->second].sends;
  }
  next_index_ = index;
  rewind_target_ = index;
  ++rewinds_;
}

void Sender::on_error(const ErrorInfo& error) {
  last_error_cycle_ = harness_.cycle();
  if (error.cause == CAUSE_REFUSED || entries_.empty()) return;
  size_t index = (error.expected - base_seq_) & 0xFFFF;
  size_t failed = (error.seq - base_seq_) & 0xFFFF;
  if (index >= next_index_ || index > entries_.size()) return;
  bool fresh = index > rewind_target_ || failed == index || error.cause == CAUSE_HEADER;
  if (!fresh && rewinds_ > 0) return;
  harness_.info("sender: %s for seq %u, resending from %u", cause_name(error.cause), error.seq,
                error.expected);
  rewind_to(index);
}

bool Sender::flush(uint64_t max_cycles) {
  uint64_t deadline = harness_.cycle() + max_cycles;
  while (harness_.cycle() < deadline) {
    if (!harness_.wait_until([this] { return all_sent(); }, deadline - harness_.cycle(),
                             "the sender to send everything"))
      return false;
    // Wait for verdicts to settle
    harness_.wait_until(
        [this] { return harness_.cycle() > last_error_cycle_ + 400 && all_sent(); },
        deadline - harness_.cycle(), "the verdicts to settle");
    if (!all_sent()) continue;
    size_t accepted = (harness_.link().expected_seq() - base_seq_) & 0xFFFF;
    if (accepted >= entries_.size()) return true;
    // Nothing told the sender of a loss at the tail: resend on the timer
    harness_.info("sender: timer resend from index %zu", accepted);
    rewind_to(accepted);
    last_error_cycle_ = harness_.cycle();
  }
  harness_.fail("sender did not finish within %lu cycles", static_cast<unsigned long>(max_cycles));
  return false;
}

// ---------------------------------------------------------------------------
// DPI cycle
// ---------------------------------------------------------------------------

int Harness::dpi_cycle(bool tp_in_ready, bool tp_out_valid, uint32_t tp_out_data, bool repair_ready,
                       bool irq_unrepairable, bool irq_uncorrectable, bool irq_scrub_mismatch,
                       bool* rst_n, bool* tp_in_valid, uint32_t* tp_in_data, bool* tp_out_ready,
                       bool* func_traffic) {
  in_ready_ = tp_in_ready;
  out_valid_ = tp_out_valid;
  repair_ready_ = repair_ready;
  irq_unrepairable_ = irq_unrepairable;
  irq_uncorrectable_ = irq_uncorrectable;
  irq_scrub_mismatch_ = irq_scrub_mismatch;

  // Ports must be closed in reset and for two cycles after it. The check
  // skips the very first edge, because a flop whose reset net starts low in a
  // random-start simulation is cleared only by that edge.
  bool quiet = !rst_n_driven_ || reset_quiet_ > 0;
  if (quiet && cycle_ > 0) {
    check(!tp_in_ready, "tp_in_ready high during reset or within two cycles of its release");
    check(!tp_out_valid, "tp_out_valid high during reset or within two cycles of its release");
    if (cfg_.flight()) check(!pready_, "pready high during reset or within two cycles of its release");
    check(!repair_ready && !irq_unrepairable && !irq_uncorrectable && !irq_scrub_mismatch,
          "repair_ready or an interrupt high during reset or within two cycles of its release");
  }
  if (rst_n_driven_ && reset_quiet_ > 0) --reset_quiet_;

  // Ingress transfer
  if (in_valid_ && tp_in_ready) {
    PortWord word = in_queue_.front();
    in_queue_.pop_front();
    ++in_words_taken_;
    if (word.record >= 0) {
      TxRecord& record = records_[word.record];
      if (record.first_cycle == 0) record.first_cycle = cycle_;
      if (word.last) record.last_cycle = cycle_;
    }
    if (!port_abort_) {
      if (cfg_.flight())
        link_->on_port_word(word.data, word.last, word.keep == 0xF);
      else
        link_->on_port_word(word.data);
    }
    in_valid_ = false;
  } else if (in_valid_) {
    ++in_stalled_offers_;
  }
  if (tp_in_ready) ++in_ready_cycles_;

  // Egress transfer
  if (tp_out_valid && cfg_.flight() && out_keep_ != 0xF) ++tkeep_errors_;
  // Nothing is taken while the port must be closed, so a random start value of the
  // valid flop in the very first edge is not read as a word
  const bool taken = tp_out_valid && out_ready_ && !quiet;
  out_taken_ = taken;
  if (tp_out_valid && !out_valid_prev_) out_offer_cycle_ = cycle_;
  if (taken) {
    ++out_words_;
    egress_->take(tp_out_data, cfg_.flight() && out_last_, cycle_, out_offer_cycle_);
  }
  if (port_ctrl_pending_ && cycle_ == port_ctrl_effect_cycle_) {
    // The cycle in which a PORT_CTRL write takes effect on the flight egress side
    port_ctrl_pending_ = false;
    if (port_ctrl_pending_abort_) egress_->predict(tp_out_valid, taken, tp_out_data, cycle_);
    port_ctrl_written(port_ctrl_pending_abort_, cycle_);
  }
  // A word offered and not taken in the cycle before must still be offered, port abort
  // included. Only rst_n may withdraw it.
  if (out_valid_prev_ &&
      (!tp_out_valid || tp_out_data != out_data_prev_ ||
       (cfg_.flight() && out_last_ != out_last_prev_)))
    ++egress_valid_drops_;
  out_valid_prev_ = tp_out_valid && !out_ready_ && !quiet;
  out_data_prev_ = tp_out_data;
  out_last_prev_ = out_last_;

  // APB transfer ending at this edge
  if (cfg_.flight()) apb_edge();

  sender_.tick();
  for (auto& hook : cycle_hooks_) hook();

  // Resume the test once its wait has ended
  if (!body_done_) {
    bool resume = false;
    if (!coroutine_->started) {
      coroutine_->started = true;
      resume = true;
    } else if (wait_done_ && wait_done_()) {
      resume = true;
    } else if (cycle_ >= wait_deadline_) {
      wait_timed_out_ = true;
      resume = true;
    }
    if (resume) {
      wait_done_ = nullptr;
      swapcontext(&coroutine_->main_context, &coroutine_->test_context);
      sender_.tick();
    }
  }
  if (cycle_ >= watchdog_ && !body_done_) {
    fail("watchdog: test still running after %lu cycles", static_cast<unsigned long>(watchdog_));
    end_run();
    return 1;
  }
  if (body_done_) {
    end_run();
    return 1;
  }

  // Drive the pins for the next cycle
  if (rst_n_driven_ && !rst_n_) on_reset_asserted();
  if (!rst_n_driven_ && rst_n_) {
    reset_quiet_ = RESET_QUIET_CYCLES;
    release_cycle_ = cycle_;
  }
  rst_n_driven_ = rst_n_;
  if (!in_valid_ && !in_queue_.empty() && chance(in_valid_probability_)) in_valid_ = true;
  if (in_valid_) in_data_ = in_queue_.front().data;
  *rst_n = rst_n_;
  *tp_in_valid = in_valid_;
  *tp_in_data = in_data_;
  out_ready_ = out_ready_decide_ ? out_ready_decide_() : chance(out_ready_probability_);
  *tp_out_ready = out_ready_;
  *func_traffic = func_traffic_;

  // Start a waiting APB transfer, after a random number of idle cycles
  if (cfg_.flight() && apb_phase_ == 0 && apb_pending_ && !chance(apb_gap_probability_)) {
    apb_pending_ = false;
    apb_phase_ = 1;
    apb_waits_ = 0;
    apb_start_cycle_ = cycle_;
    apb_spanned_reset_ = !rst_n_driven_;
  }
  ++cycle_;
  return 0;
}

void Harness::dpi_flight_in(bool m_tlast, uint32_t m_tkeep, bool pready, uint32_t prdata,
                            bool pslverr) {
  out_last_ = m_tlast;
  out_keep_ = m_tkeep & 0xF;
  pready_ = pready;
  prdata_ = prdata;
  pslverr_ = pslverr;
}

void Harness::dpi_flight_out(bool* s_tlast, uint32_t* s_tkeep, bool* psel, bool* penable,
                             bool* pwrite, uint32_t* paddr, uint32_t* pwdata, uint32_t* pstrb,
                             uint32_t* pprot) {
  bool offered = in_valid_ && !in_queue_.empty();
  *s_tlast = offered && in_queue_.front().last;
  *s_tkeep = offered ? in_queue_.front().keep : 0xF;
  *psel = apb_phase_ != 0;
  *penable = apb_phase_ == 2;
  *pwrite = apb_transfer_.write;
  *paddr = apb_transfer_.address & 0xFFF;
  *pwdata = apb_transfer_.data;
  *pstrb = apb_transfer_.strobe & 0xF;
  *pprot = apb_transfer_.prot & 0x7;
}

int Harness::start_bitbang() {
  auto server = std::make_unique<Bitbang>();
  server->listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (server->listen_fd < 0) return 0;
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = 0;
  socklen_t length = sizeof address;
  if (bind(server->listen_fd, reinterpret_cast<sockaddr*>(&address), sizeof address) != 0 ||
      listen(server->listen_fd, 1) != 0 ||
      getsockname(server->listen_fd, reinterpret_cast<sockaddr*>(&address), &length) != 0)
    return 0;
  fcntl(server->listen_fd, F_SETFL, O_NONBLOCK);
  bitbang_ = std::move(server);
  return ntohs(address.sin_port);
}

void Harness::stop_bitbang() { bitbang_.reset(); }

void Harness::dpi_tck(bool tck_now, bool tdo, bool tdo_en, bool* tck, bool* trst_n, bool* tms,
                      bool* tdi) {
  (void)tdo_en;
  if (bitbang_) {
    Bitbang& server = *bitbang_;
    if (server.fd < 0) {
      server.fd = accept(server.listen_fd, nullptr, nullptr);
      if (server.fd >= 0) fcntl(server.fd, F_SETFL, O_NONBLOCK);
    }
    if (server.fd >= 0) {
      char chunk[4096];
      ssize_t got = recv(server.fd, chunk, sizeof chunk, 0);
      if (got > 0) server.buffer.append(chunk, static_cast<size_t>(got));
      // Answer reads, then apply at most one pin write per half period
      size_t used = 0;
      while (used < server.buffer.size()) {
        char command = server.buffer[used++];
        if (command == 'R') {
          char level = tdo ? '1' : '0';
          if (::send(server.fd, &level, 1, MSG_NOSIGNAL) != 1) fail("remote_bitbang: send failed");
        } else if (command >= '0' && command <= '7') {
          int value = command - '0';
          server.tck = value & 4;
          server.tms = value & 2;
          server.tdi = value & 1;
          break;
        } else if (command >= 'r' && command <= 'u') {
          server.trst_asserted = command == 't' || command == 'u';
        } else if (command == 'Q') {
          close(server.fd);
          server.fd = -2;
          break;
        }
      }
      server.buffer.erase(0, used);
    }
    *tck = server.tck;
    *tms = server.tms;
    *tdi = server.tdi;
    *trst_n = !server.trst_asserted;
    return;
  }
  if (trst_pulse_left_ > 0) --trst_pulse_left_;
  if (!trst_released_) {
    // Hold TRST_N low for the first few half periods
    if (++trst_startup_ >= 4) {
      trst_released_ = true;
      trst_n_ = true;
    }
  }
  tap_->half_period(tck_now, tdo, tck, tms, tdi);
  *trst_n = trst_n_;
}

void Harness::dpi_scan(int node, uint32_t scan_in, bool shift, bool capture, uint32_t scan_ce,
                       uint32_t* scan_out) {
  *scan_out = scan_->pins(node, scan_in, shift, capture, scan_ce, cycle_);
}

void Harness::dpi_func(int macro, const uint32_t* rdata, bool bist_active, uint32_t* req,
                       uint32_t* ecc) {
  for (int i = 0; i < 5; ++i) req[i] = 0;
  ecc[0] = 0;
  if (func_hook_) func_hook_(macro, rdata, bist_active, req, ecc);
}

void Harness::dpi_repair_word(int macro, uint64_t word) {
  if (macro < 0 || macro >= static_cast<int>(repair_words_.size())) return;
  uint64_t before = repair_words_[macro];
  repair_words_[macro] = word;
  if (repair_hook_) repair_hook_(macro, before, word);
}

// ---------------------------------------------------------------------------
// Voted registers
// ---------------------------------------------------------------------------

const char* Harness::voted_name(int target) {
  switch (target) {
    case VOTED_NODE_CFG: return "node configuration";
    case VOTED_REPAIR_WORD: return "repair word";
    case VOTED_MODIFIED: return "modified flag";
    case VOTED_STATE: return "spare state";
    case VOTED_WIR: return "wrapper instruction";
    default: return "nothing";
  }
}

void Harness::watch_voted(int target, int index) {
  if (upset_stage_ != 0) {
    fail("watch of the %s of %d while an upset is in progress", voted_name(target), index);
    return;
  }
  if (target != voted_target_ || index != voted_index_) voted_fresh_ = false;
  voted_target_ = target;
  voted_index_ = index;
}

bool Harness::start_upset(int copy, int bit) {
  if (upset_stage_ != 0 || voted_target_ == VOTED_NONE) return false;
  upset_stage_ = 1;
  upset_copy_ = copy % 3;
  upset_bit_ = bit;
  return true;
}

void Harness::dpi_voted_copies(int target, int index, const uint32_t* copy_a,
                               const uint32_t* copy_b, const uint32_t* copy_c, bool disagree) {
  if (target != voted_target_ || index != voted_index_) return;
  const uint32_t* copies[3] = {copy_a, copy_b, copy_c};
  for (int j = 0; j < 3; ++j)
    for (int w = 0; w < 4; ++w) voted_last_.copy[j][w] = copies[j][w];
  voted_last_.disagree = disagree;
  voted_fresh_ = true;

  // The edge that ends the upset cycle, then the one after the correction
  if (upset_stage_ == 2) {
    upset_during_ = voted_last_;
    upset_stage_ = 3;
  } else if (upset_stage_ == 3) {
    check_upset();
    upset_stage_ = 0;
  }
}

void Harness::dpi_voted_poll(int* target, int* index, int* copy, int* bit) {
  *target = voted_target_;
  *index = voted_index_;
  *copy = -1;
  *bit = 0;
  if (upset_stage_ == 1 && voted_fresh_) {
    upset_before_ = voted_last_;
    upset_cycle_ = cycle_;
    bool macro = voted_of_macro(voted_target_);
    upset_port_word_ = macro ? repair_words_.at(voted_index_) : 0;
    *copy = upset_copy_;
    *bit = upset_bit_;
    upset_stage_ = 2;
  }
  voted_fresh_ = false;
}

void Harness::dpi_voted_glitch(int macro) {
  fail("repair_word[%d] changed while a copy of its voted register was upset", macro);
}

// ---------------------------------------------------------------------------
// Core wrappers
// ---------------------------------------------------------------------------

bool Harness::set_interconnect_faults(const std::vector<InterconnectFault>& faults) {
  auto net_ok = [this](int node, int bit) {
    return node >= 0 && node < cfg_.num_nodes && is_wrapped(node) && bit >= 0 && bit < 5;
  };
  bool ok = faults.size() <= 4;
  for (const InterconnectFault& fault : faults) {
    ok = ok && net_ok(fault.node, fault.bit);
    if (fault.kind == InterconnectFault::BRIDGE) ok = ok && net_ok(fault.other_node, fault.other_bit);
  }
  if (!check(ok, "interconnect faults: %zu given, at most 4 on output bits 0 to 4 of wrapped nodes",
             faults.size()))
    return false;
  net_faults_ = faults;
  faults_pending_ = true;
  scan_->set_interconnect_faults(faults);
  return true;
}

void Harness::set_driver(uint32_t value, bool toggle) {
  driver_set_ = value & 0x1F;
  driver_pending_ = true;
  driver_toggle_ = toggle;
}

void Harness::func_sample(int node, uint32_t* func_in, uint32_t* func_out) const {
  *func_in = 0;
  *func_out = 0;
  if (node < 0 || node >= static_cast<int>(func_samples_.size())) return;
  *func_in = func_samples_[node].first;
  *func_out = func_samples_[node].second;
}

void Harness::dpi_wsp(int node, bool wsi, bool select_wir, bool shift_wr, bool capture_wr,
                      bool update_wr, bool wso) {
  scan_->wsp_pins(node, wsi, select_wir, shift_wr, capture_wr, update_wr, wso, cycle_);
}

void Harness::dpi_core(int node, uint32_t core_si, bool core_shift, bool core_capture,
                       uint32_t core_ce, uint32_t core_in, uint32_t func_in, uint32_t func_out) {
  scan_->core_pins(node, core_si, core_shift, core_capture, core_ce, cycle_);
  scan_->core_io(node, core_in, cycle_);
  scan_->func_pins(node, func_in, func_out, cycle_);
  if (static_cast<int>(func_samples_.size()) <= node) func_samples_.resize(node + 1);
  func_samples_[node] = {func_in, func_out};
}

void Harness::dpi_core_now(int node, uint32_t* core_so, uint32_t* state_bits) {
  *core_so = scan_->core_scan_out(node);
  *state_bits = scan_->core_state(node);
}

// Driver and faults for the cycle after this edge, each fault packed as tb_fault_pkg
// takes it: valid 31, kind 19:18, node 17:12, bit 11:9, node2 8:3, bit2 2:0
void Harness::dpi_wrap_poll(uint32_t* driver, uint32_t faults[4]) {
  check_interconnect();
  if (driver_pending_)
    driver_value_ = driver_set_;
  else if (driver_toggle_)
    driver_value_ ^= 0x1F;
  driver_pending_ = false;
  driver_in_force_ = driver_value_;
  if (faults_pending_) {
    faults_in_force_ = net_faults_;
    faults_pending_ = false;
    faults_changed_ = true;
  }
  scan_->set_driver(driver_value_);
  *driver = driver_value_;
  for (int f = 0; f < 4; ++f) {
    faults[f] = 0;
    if (f >= static_cast<int>(net_faults_.size())) continue;
    const InterconnectFault& fault = net_faults_[f];
    const uint32_t kind = fault.kind == InterconnectFault::STUCK_0   ? 0
                          : fault.kind == InterconnectFault::STUCK_1 ? 1
                                                                     : 2;
    faults[f] = 1u << 31 | kind << 18 | static_cast<uint32_t>(fault.node & 63) << 12 |
                static_cast<uint32_t>(fault.bit & 7) << 9 |
                static_cast<uint32_t>(fault.other_node & 63) << 3 |
                static_cast<uint32_t>(fault.other_bit & 7);
  }
}

// The faults in force, in the map's terms
void Harness::set_map_faults() {
  std::vector<wrap::NetFault> faults;
  for (const InterconnectFault& fault : faults_in_force_) {
    wrap::NetFault item;
    item.kind = fault.kind == InterconnectFault::STUCK_0   ? wrap::NetFault::STUCK_AT_0
                : fault.kind == InterconnectFault::STUCK_1 ? wrap::NetFault::STUCK_AT_1
                                                           : wrap::NetFault::BRIDGE_AND;
    item.node = fault.node;
    item.bit = fault.bit;
    item.node2 = fault.other_node;
    item.bit2 = fault.other_bit;
    faults.push_back(item);
  }
  interconnect_map_->set_faults(faults);
  faults_changed_ = false;
}

// The testbench's interconnect, checked against the map at every edge: the functional
// inputs sampled before it follow from the outputs, the driver and the faults in force
void Harness::check_interconnect() {
  if (cfg_.wrapped == 0 || interconnect_failed_) return;
  if (!interconnect_map_) interconnect_map_ = std::make_unique<wrap::Interconnect>(cfg_.wrapped);
  wrap::Interconnect& map = *interconnect_map_;
  if (faults_changed_) set_map_faults();
  std::vector<uint32_t>& func_out = map_func_out_;
  func_out.assign(64, 0);
  for (int node : map.nodes()) func_out[node] = func_samples_[node].second;
  for (int node : map.nodes()) {
    const uint32_t want = map.func_in(func_out, driver_in_force_, node);
    if (!check(func_samples_[node].first == want,
               "interconnect: node %d func_in %02x in cycle %llu, expected %02x from the outputs "
               "%s and driver %02x",
               node, func_samples_[node].first, static_cast<unsigned long long>(cycle_), want,
               [&] {
                 std::string text;
                 for (int k : map.nodes()) {
                   char item[16];
                   snprintf(item, sizeof item, "%s%d:%02x", text.empty() ? "" : " ", k, func_out[k]);
                   text += item;
                 }
                 return text;
               }().c_str(),
               driver_in_force_)) {
      interconnect_failed_ = true;
      return;
    }
  }
}

bool Harness::force_wir(int node, int opcode) {
  if (!is_wrapped(node) || node >= cfg_.num_nodes || wir_force_node_ >= 0) return false;
  wir_force_node_ = node;
  wir_force_opcode_ = opcode & 0xF;
  scan_->set_wrapper_wir(node, wir_force_opcode_);
  return true;
}

void Harness::dpi_wir_force_poll(int* node, int* opcode) {
  *node = wir_force_node_;
  *opcode = wir_force_opcode_;
  wir_force_node_ = -1;
}

void Harness::dpi_wir_glitch(int node) {
  fail("wrapper %d moved a core or functional pin while a copy of its WIR was upset", node);
}

void Harness::check_upset() {
  const VotedCopies& before = upset_before_;
  const VotedCopies& during = upset_during_;
  const VotedCopies& after = voted_last_;
  char name[64];
  snprintf(name, sizeof name, "%s of %s %d, copy %c", voted_name(voted_target_),
           voted_of_macro(voted_target_) ? "macro" : "node", voted_index_, 'a' + upset_copy_);
  auto same = [](const uint32_t* x, const uint32_t* y) {
    return std::equal(x, x + 4, y);
  };
  auto text = [](const uint32_t* x) {
    char buffer[40];
    snprintf(buffer, sizeof buffer, "%08x_%08x_%08x_%08x", x[3], x[2], x[1], x[0]);
    return std::string(buffer);
  };

  // The copies agreed before the upset
  const uint32_t* value = before.copy[0];
  bool agreed = same(before.copy[1], value) && same(before.copy[2], value) && !before.disagree;
  if (!check(agreed, "%s: copies or disagree not settled before the upset", name)) return;

  // Only the upset copy moved, by one bit, and disagree rose
  int flipped = 0;
  for (int w = 0; w < 4; ++w)
    flipped += __builtin_popcount(during.copy[upset_copy_][w] ^ value[w]);
  check(flipped == 1, "%s: %d bits of the copy changed during the upset, expected 1 (%s, was %s)",
        name, flipped, text(during.copy[upset_copy_]).c_str(), text(value).c_str());
  for (int j = 0; j < 3; ++j) {
    if (j == upset_copy_) continue;
    check(same(during.copy[j], value), "%s: copy %c changed during the upset (%s, was %s)", name,
          'a' + j, text(during.copy[j]).c_str(), text(value).c_str());
  }
  check(during.disagree, "%s: disagree low while the copies differ", name);

  // One cycle later every copy holds the old value again
  for (int j = 0; j < 3; ++j)
    check(same(after.copy[j], value), "%s: copy %c is %s one cycle after the upset, expected %s",
          name, 'a' + j, text(after.copy[j]).c_str(), text(value).c_str());
  check(!after.disagree, "%s: disagree still high one cycle after the upset", name);
  if (voted_of_macro(voted_target_))
    check(repair_words_.at(voted_index_) == upset_port_word_,
          "%s: repair_word moved from %016llx to %016llx", name,
          static_cast<unsigned long long>(upset_port_word_),
          static_cast<unsigned long long>(repair_words_.at(voted_index_)));
  ++upsets_checked_;
}

}  // namespace cpn

// ---------------------------------------------------------------------------
// DPI entry points
// ---------------------------------------------------------------------------

using cpn::harness;

extern "C" {

void cpn_tb_config(int cfg_sel, int build, int num_nodes, int bus_width, int channels,
                   int log_depth, int num_macros, int idcode) {
  cpn::TbConfig& cfg = harness().cfg_mut();
  cfg.cfg_sel = cfg_sel;
  cfg.build = build;
  cfg.num_nodes = num_nodes;
  cfg.bus_width = bus_width;
  cfg.channels = channels;
  cfg.log_depth = log_depth;
  cfg.num_macros = num_macros;
  cfg.idcode = static_cast<uint32_t>(idcode);
  cfg.macro_type.assign(num_macros, 0);
}

void cpn_tb_geom(int type, int depth, int width, int col_mux, int spare_cols, int spare_rows,
                 int mirror) {
  cpn::Geom& geom = harness().cfg_mut().geom[type & 3];
  geom.depth = depth;
  geom.width = width;
  geom.col_mux = col_mux;
  geom.spare_cols = spare_cols;
  geom.spare_rows = spare_rows;
  geom.mirror = mirror != 0;
}

void cpn_tb_macro_type(int macro, int type) {
  cpn::TbConfig& cfg = harness().cfg_mut();
  if (macro >= 0 && macro < static_cast<int>(cfg.macro_type.size())) cfg.macro_type[macro] = type;
}

void cpn_tb_tag(const char* tag) { harness().set_tag(tag); }

int cpn_tb_start(const char* test, int seed) {
  if (!cpn::find_test(test)) {
    printf("FAIL %s (no such test)\n", test);
    return 1;
  }
  harness().dpi_start(test, static_cast<uint32_t>(seed));
  return 0;
}

int cpn_tb_cycle(svBit tp_in_ready, svBit tp_out_valid, int tp_out_data, svBit repair_ready,
                 svBit irq_unrepairable, svBit irq_uncorrectable, svBit irq_scrub_mismatch,
                 svBit* rst_n, svBit* tp_in_valid, int* tp_in_data, svBit* tp_out_ready,
                 svBit* func_traffic) {
  bool rst = false, valid = false, ready = false, func = false;
  uint32_t data = 0;
  int done = harness().dpi_cycle(tp_in_ready, tp_out_valid, static_cast<uint32_t>(tp_out_data),
                                 repair_ready, irq_unrepairable, irq_uncorrectable,
                                 irq_scrub_mismatch, &rst, &valid, &data, &ready, &func);
  *rst_n = rst;
  *tp_in_valid = valid;
  *tp_in_data = static_cast<int>(data);
  *tp_out_ready = ready;
  *func_traffic = func;
  return done;
}

int cpn_tb_finish(void) { return harness().dpi_finish(); }

void cpn_tb_tck(svBit tck_now, svBit tdo, svBit tdo_en, svBit* tck, svBit* trst_n, svBit* tms,
                svBit* tdi) {
  bool next_tck = false, next_trst = false, next_tms = false, next_tdi = false;
  harness().dpi_tck(tck_now, tdo, tdo_en, &next_tck, &next_trst, &next_tms, &next_tdi);
  *tck = next_tck;
  *trst_n = next_trst;
  *tms = next_tms;
  *tdi = next_tdi;
}

void cpn_tb_scan(int node, const svBitVecVal* scan_in, svBit shift, svBit capture,
                 const svBitVecVal* scan_ce, svBitVecVal* scan_out) {
  uint32_t out = 0;
  harness().dpi_scan(node, scan_in[0], shift, capture, scan_ce[0], &out);
  scan_out[0] = out;
}

void cpn_tb_func(int macro, const svBitVecVal* rdata, svBit bist_active, svBitVecVal* req,
                 svBitVecVal* ecc) {
  harness().dpi_func(macro, rdata, bist_active, req, ecc);
}

void cpn_tb_voted_copies(int target, int index, const svBitVecVal* copy_a,
                         const svBitVecVal* copy_b, const svBitVecVal* copy_c, svBit disagree) {
  harness().dpi_voted_copies(target, index, copy_a, copy_b, copy_c, disagree);
}

void cpn_tb_voted_poll(int* target, int* index, int* copy, int* bit_index) {
  harness().dpi_voted_poll(target, index, copy, bit_index);
}

void cpn_tb_voted_glitch(int macro) { harness().dpi_voted_glitch(macro); }

int cpn_tb_wants_wrappers(const char* test) { return cpn::test_wants_wrappers(test) ? 1 : 0; }

void cpn_tb_wrapped(int mask_low, int mask_high) {
  harness().cfg_mut().wrapped =
      static_cast<uint32_t>(mask_low) | static_cast<uint64_t>(static_cast<uint32_t>(mask_high)) << 32;
}

void cpn_tb_wsp(int node, svBit wsi, svBit select_wir, svBit shift_wr, svBit capture_wr,
                svBit update_wr, svBit wso) {
  harness().dpi_wsp(node, wsi, select_wir, shift_wr, capture_wr, update_wr, wso);
}

void cpn_tb_core(int node, const svBitVecVal* core_si, svBit core_shift, svBit core_capture,
                 const svBitVecVal* core_ce, int core_in, int func_in, int func_out) {
  harness().dpi_core(node, core_si[0], core_shift, core_capture, core_ce[0],
                     static_cast<uint32_t>(core_in), static_cast<uint32_t>(func_in),
                     static_cast<uint32_t>(func_out));
}

void cpn_tb_core_now(int node, svBitVecVal* core_so, int* state_bits) {
  uint32_t so = 0, state = 0;
  harness().dpi_core_now(node, &so, &state);
  core_so[0] = so;
  *state_bits = static_cast<int>(state);
}

void cpn_tb_wrap_poll(int* driver, int* fault_0, int* fault_1, int* fault_2, int* fault_3) {
  uint32_t value = 0;
  uint32_t faults[4] = {};
  harness().dpi_wrap_poll(&value, faults);
  *driver = static_cast<int>(value);
  *fault_0 = static_cast<int>(faults[0]);
  *fault_1 = static_cast<int>(faults[1]);
  *fault_2 = static_cast<int>(faults[2]);
  *fault_3 = static_cast<int>(faults[3]);
}

void cpn_tb_wir_glitch(int node) { harness().dpi_wir_glitch(node); }

void cpn_tb_wir_force_poll(int* node, int* opcode) { harness().dpi_wir_force_poll(node, opcode); }

void cpn_tb_flight_ready_moved(void) { harness().dpi_flight_ready_moved(); }

// Flight pins: the inputs before cpn_tb_cycle at each edge, the outputs after it
void cpn_tb_flight_in(svBit m_axis_tlast, int m_axis_tkeep, svBit pready, int prdata,
                      svBit pslverr) {
  harness().dpi_flight_in(m_axis_tlast, static_cast<uint32_t>(m_axis_tkeep), pready,
                          static_cast<uint32_t>(prdata), pslverr);
}

void cpn_tb_flight_out(svBit* s_axis_tlast, int* s_axis_tkeep, svBit* psel, svBit* penable,
                       svBit* pwrite, int* paddr, int* pwdata, int* pstrb, int* pprot) {
  bool last = false, select = false, enable = false, write = false;
  uint32_t keep = 0, address = 0, data = 0, strobe = 0, prot = 0;
  harness().dpi_flight_out(&last, &keep, &select, &enable, &write, &address, &data, &strobe,
                           &prot);
  *s_axis_tlast = last;
  *s_axis_tkeep = static_cast<int>(keep);
  *psel = select;
  *penable = enable;
  *pwrite = write;
  *paddr = static_cast<int>(address);
  *pwdata = static_cast<int>(data);
  *pstrb = static_cast<int>(strobe);
  *pprot = static_cast<int>(prot);
}

void cpn_tb_repair_word(int macro, const svBitVecVal* word) {
  harness().dpi_repair_word(macro, static_cast<uint64_t>(word[0]) | static_cast<uint64_t>(word[1]) << 32);
}

}  // extern "C"
