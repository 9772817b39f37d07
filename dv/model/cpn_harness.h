// Top-level test harness

#ifndef CPN_HARNESS_H
#define CPN_HARNESS_H

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "cpn_egress.h"
#include "cpn_lbist_model.h"
#include "cpn_link_model.h"
#include "cpn_packet.h"
#include "cpn_scan_model.h"
#include "cpn_tap.h"
#include "cpn_wrap_model.h"

namespace cpn {

// Configuration as selected by tb_top's CFG_SEL
struct Geom {
  int depth = 0;
  int width = 0;
  int col_mux = 0;
  int spare_cols = 0;
  int spare_rows = 0;
  bool mirror = false;
};

struct TbConfig {
  int cfg_sel = 0;
  int build = 0;
  int num_nodes = 0;
  int bus_width = 0;
  int channels = 0;
  int log_depth = 0;
  int num_macros = 0;
  uint32_t idcode = 0;
  Geom geom[4];
  std::vector<int> macro_type;
  uint64_t wrapped = 0;  // nodes whose core model sits inside a core wrapper
  const Geom& macro_geom(int macro) const { return geom[macro_type[macro]]; }
  bool flight() const { return build == 1; }
};

// One ingress packet to send. Corruptions apply to this transmission only.
struct TxPacket {
  int type = PKT_CONTROL;
  std::vector<uint32_t> payload;
  bool rs = false;
  int t = 1;
  bool ack_req = false;
  std::optional<uint32_t> seq;  // default: the sender's number, or zero from send()

  // Corruption hooks
  int seq_error = 0;                  // added to the sequence number
  std::vector<int> flip_header_bits;  // 0 to 63, bit 63 is word 0 bit 31
  std::vector<int> flip_body_bits;    // plain body (payload and CRC word), before RS framing
  std::vector<int> flip_port_bits;    // port words after the header, after RS framing
  int rs_errors_per_codeword = 0;     // random symbol errors in every codeword
  std::vector<int> rs_errors_in_codeword;  // per codeword, overrides the above where given
  int truncate_words = -1;            // send only this many port words in all
  std::optional<uint32_t> length_field;  // header length differing from the payload
  std::optional<uint32_t> reserved0;  // header reserved field
  std::vector<uint32_t> raw_words;    // when set, sent as they are

  // Flight port hooks. A flight packet is sent with RS unless rs_clear asks otherwise.
  bool rs_clear = false;               // send with RS clear, dropped with RS_OFF
  int extra_words = 0;                 // words after the last one, TLAST on the final one
  bool no_tlast = false;               // no TLAST at all, as from a sender that stopped
  std::vector<int> keep_partial_words;  // port words sent with TKEEP not all ones
};

// What the model knows about one transmission
struct TxRecord {
  int id = 0;
  TxPacket packet;
  Header header;
  std::vector<uint32_t> words;  // port words as sent
  bool header_good = false;
  bool rs_uncorrectable = false;
  bool crc_bad = false;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

class Harness;

// Go-back-N sender of the port: numbers packets, resends from the expected number on
// every ERROR other than REFUSED, and applies each packet's corruption to its first
// transmission only.
class Sender {
 public:
  explicit Sender(Harness& harness) : harness_(harness) {}
  uint32_t queue(const TxPacket& packet);  // returns the sequence number given
  bool all_sent() const;                   // nothing left to (re)send
  uint32_t next_seq() const { return base_seq_ + static_cast<uint32_t>(entries_.size()); }
  int rewinds() const { return rewinds_; }
  void restart(uint32_t seq);  // after a reset: forget everything, number from seq
  // Sends everything and waits until the DUT's expected number (read by STATUS when
  // needed) covers every queued packet. Returns false on timeout.
  bool flush(uint64_t max_cycles);
  void tick();
  void on_error(const ErrorInfo& error);

 private:
  void rewind_to(size_t index);
  struct Entry {
    TxPacket packet;
    uint32_t seq = 0;
    int sends = 0;
  };
  Harness& harness_;
  std::vector<Entry> entries_;
  uint32_t base_seq_ = 0;
  size_t next_index_ = 0;
  size_t rewind_target_ = 0;
  int rewinds_ = 0;
  uint64_t last_error_cycle_ = 0;
  std::set<int> owned_;  // record ids of the sender's transmissions
  std::map<int, size_t> record_entry_;
};

// One host of an LBIST packet that a test sends
struct LbistHostRequest {
  int host = 0;
  uint32_t seed = 1;
  uint32_t misr_mask = 0xFFFFFFFFu;
  std::optional<uint32_t> expected;  // default: the model's signature
  bool corrupt_expected = false;     // send the expected signature with bit 0 inverted
};

struct LbistRequest {
  int patterns = 1;
  std::vector<LbistHostRequest> hosts;  // put in host order by the builder
  bool ack_req = false;
  uint32_t word0_high = 0;  // ignored bits 31:16 of word 0
};

// Whether a run is in progress where the DUT applies a packet accepted now
enum class LbistBusy { NO, YES, MAYBE };

// Voted registers the testbench reads and upsets at their hierarchical paths
enum VotedTarget {
  VOTED_NONE = 0,
  VOTED_NODE_CFG = 1,     // configuration of node k
  VOTED_REPAIR_WORD = 2,  // repair word of macro m
  VOTED_MODIFIED = 3,     // modified flag of macro m
  VOTED_STATE = 4,        // spare pending and aged bits of macro m
  VOTED_WIR = 5,          // WIR update stage of the wrapper of node k
};

inline bool voted_of_macro(int target) {
  return target == VOTED_REPAIR_WORD || target == VOTED_MODIFIED || target == VOTED_STATE;
}

// The three copies of one voted register as they stand before a clock edge
struct VotedCopies {
  uint32_t copy[3][4] = {};  // copy_a, copy_b, copy_c, bit 0 in the low bit of word 0
  bool disagree = false;
};

// One APB4 transfer of the harness's master
struct ApbTransfer {
  uint32_t address = 0;
  bool write = false;
  uint32_t data = 0;
  uint32_t strobe = 0xF;  // zero for reads
  uint32_t prot = 0;
};

// Outcome of the last APB4 transfer
struct ApbResult {
  bool done = false;
  uint32_t data = 0;
  bool error = false;
  int wait_states = 0;
  uint64_t end_cycle = 0;
};

// Per-cycle view of a functional macro port, for memory tests
using FuncHook = std::function<void(int macro, const uint32_t* rdata, bool bist_active,
                                    uint32_t* req, uint32_t* ecc)>;

class Harness {
 public:
  Harness();
  ~Harness();

  // Run
  const TbConfig& cfg() const { return cfg_; }
  TbConfig& cfg_mut() { return cfg_; }
  const std::string& test_name() const { return test_name_; }
  void set_tag(const std::string& tag) { tag_ = tag; }
  uint32_t seed() const { return seed_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t random(uint64_t bound);  // 0 to bound - 1
  bool chance(double probability);
  uint64_t cycle() const { return cycle_; }

  // Time, from the test only
  void cycles(uint64_t count);
  bool wait_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  void set_watchdog(uint64_t max_cycles) { watchdog_ = max_cycles; }

  // Checks and report
  void info(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  [[noreturn]] void abort_test(const char* reason);
  int failures() const { return failures_; }
  void measure(const char* name, double value, double requirement);  // percent figures

  // Resets
  void reset(int low_cycles = 4);  // pulses rst_n and waits until the port is ready
  void set_rst_n(bool level);      // raw level, takes effect at the next edge
  void trst_pulse(int half_periods = 4);
  void set_trst_n(bool level);
  void set_tck_running(bool running);

  // Ingress port
  int send(const TxPacket& packet);  // queues one transmission, returns its record id
  // Raw words; in the flight build the last one carries TLAST when last_marks_end is set
  void send_words(const std::vector<uint32_t>& words, bool last_marks_end = false);
  bool ingress_idle() const;
  bool wait_ingress_idle(uint64_t max_cycles);
  void set_ingress_valid_probability(double probability) { in_valid_probability_ = probability; }
  void set_egress_ready_probability(double probability) { out_ready_probability_ = probability; }
  // Egress ready from a test's own receiver, asked once a cycle after the word taken at
  // this edge was seen; nullptr returns to the random ready
  void drive_egress_ready(std::function<bool()> decide) { out_ready_decide_ = std::move(decide); }
  uint64_t ingress_words_taken() const { return in_words_taken_; }
  uint64_t ingress_ready_cycles() const { return in_ready_cycles_; }
  const std::vector<TxRecord>& records() const { return records_; }
  Sender& sender() { return sender_; }

  // Egress port: every response is decoded, checked and kept here in arrival order
  std::deque<RxPacket>& responses() { return responses_; }
  std::optional<RxPacket> wait_response(const std::function<bool(const RxPacket&)>& match,
                                        uint64_t max_cycles, const char* what);
  std::optional<ErrorInfo> wait_error(uint64_t max_cycles);  // next ERROR, consumed
  std::optional<AckInfo> wait_ack(uint32_t seq, uint64_t max_cycles);
  // Sends CONTROL with a status request through the sender and returns the STATUS payload
  std::optional<std::vector<uint32_t>> request_status(uint64_t max_cycles);
  uint64_t egress_words() const { return out_words_; }
  // Takes the next response's sequence number as it comes, after responses were discarded
  void resync_response_seq() { resync_response_seq_ = true; }
  // The responses on their way when PORT_CTRL.ABORT was set may be discarded. Writes to
  // PORT_CTRL already do this, so the call only repeats it.
  void forget_responses();
  // Egress receiver, which frames responses and follows cut responses
  EgressReceiver& egress() { return *egress_; }
  // The receiver holds ready low with a word on offer while an abort takes effect: the
  // word on offer now is the held word. Used where the exact cycle of the abort is unknown.
  void predict_held_word() { egress_->predict(out_valid_, false, out_data_prev_, cycle_); }
  uint32_t out_data() const { return out_data_prev_; }  // egress word on offer before this edge
  bool out_taken() const { return out_taken_; }          // and taken at this edge
  // Response sequence numbers seen across aborts: the last one and the gaps
  uint32_t last_response_seq() const { return (response_seq_ - 1) & 0xFFFF; }
  uint32_t response_seq_gap() const { return response_seq_gap_; }
  void clear_response_seq_gap() { response_seq_gap_ = 0; }
  // Cycle at which the last PORT_CTRL write takes effect on the egress side (flight), or
  // by which it certainly has (ground)
  uint64_t port_ctrl_effect_cycle() const { return port_ctrl_effect_cycle_; }

  // Flight ports. RS of packets sent without RS (0 picks t at random for each packet),
  // and counts of the stream checks at the master and slave.
  bool flight() const { return cfg_.flight(); }
  void set_flight_rs_t(int t) { flight_t_ = t; }
  uint64_t egress_tlast_errors() const { return egress_->errors(); }
  uint64_t egress_tkeep_errors() const { return tkeep_errors_; }
  uint64_t ingress_stalled_offers() const { return in_stalled_offers_; }

  // APB4 master (flight). reg_access uses it with full strobes and random PPROT. The
  // master keeps a transfer going through rst_n, as a processor outside the block would.
  ApbResult apb_access(const ApbTransfer& transfer, uint64_t max_cycles = 20000);
  void apb_start(const ApbTransfer& transfer);  // starts a transfer and returns at once
  bool apb_busy() const { return apb_pending_ || apb_phase_ != 0; }
  bool apb_in_access() const { return apb_phase_ == 2; }  // PENABLE driven this cycle
  const ApbResult& apb_last() const { return apb_last_; }
  void set_apb_gap_probability(double probability) { apb_gap_probability_ = probability; }
  uint64_t apb_transfers() const { return apb_transfers_; }
  int apb_max_wait_states() const { return apb_max_waits_; }
  bool pready() const { return pready_; }

  // Status pins
  bool repair_ready() const { return repair_ready_; }
  bool irq_unrepairable() const { return irq_unrepairable_; }
  bool irq_uncorrectable() const { return irq_uncorrectable_; }
  bool irq_scrub_mismatch() const { return irq_scrub_mismatch_; }
  bool in_ready() const { return in_ready_; }
  bool out_valid() const { return out_valid_; }  // egress valid before this edge
  uint64_t repair_word(int macro) const { return repair_words_.at(macro); }
  void on_repair_word(std::function<void(int macro, uint64_t before, uint64_t after)> hook);

  // Macro and cycle hooks
  void set_func_traffic(bool on) { func_traffic_ = on; }
  void on_func(FuncHook hook) { func_hook_ = std::move(hook); }
  void on_cycle(std::function<void()> hook) { cycle_hooks_.push_back(std::move(hook)); }

  // Core wrappers. The testbench places cpn_wrapper around the core models of the nodes in
  // wrapped_mask() and joins their functional pins through the interconnect. Faults (at
  // most four, on nets of wrapped nodes, output bits 0 to 4) and the driver of the first
  // wrapped node's inputs 0 to 4 go to the testbench and the model alike, and take effect
  // in the cycle after the call. A toggling driver inverts all five bits every cycle from
  // the value given. A bridge between two nodes can close a loop through wrappers that are
  // transparent (WS_BYPASS, WS_PRELOAD), so set one only while that is not the case.
  uint64_t wrapped_mask() const { return cfg_.wrapped; }
  bool is_wrapped(int node) const { return node >= 0 && node < 64 && ((cfg_.wrapped >> node) & 1); }
  bool set_interconnect_faults(const std::vector<InterconnectFault>& faults);
  void set_driver(uint32_t value, bool toggle);
  uint32_t driver_value() const { return driver_value_; }
  // Functional pins of a wrapped node as sampled before the last edge
  void func_sample(int node, uint32_t* func_in, uint32_t* func_out) const;
  // Leaves a wrapped node's wrapper in another instruction: the testbench forces all three
  // WIR copies to the opcode from the coming falling edge to the next one and releases
  // them, and the model's wrapper takes the opcode at once. Call it while the network is
  // idle; returns false for a node that is not wrapped or a force still in progress.
  bool force_wir(int node, int opcode);

  // Voted registers. The testbench reports the copies of the watched register at every
  // edge. start_upset inverts one bit (taken modulo the register's width) of one copy for
  // part of the next cycle, and the harness then checks that only that copy changed, that
  // disagree rose, and that the copies agree on the old value again one cycle later. For a
  // macro's register it also checks that repair_word did not move. Returns false while
  // another upset is in progress.
  void watch_voted(int target, int index);
  bool start_upset(int copy, int bit);
  bool upset_busy() const { return upset_stage_ != 0; }
  uint64_t upsets_checked() const { return upsets_checked_; }
  static const char* voted_name(int target);

  // Logic BIST. The bench checks every run cycle at the pins (ScanBench), and every
  // LBIST_RESULT at the port against the model as it arrives.
  // LBIST payload with the model's expected signatures. Build it once the CONFIG of its
  // hosts has been accepted.
  std::vector<uint32_t> lbist_payload(const LbistRequest& request);
  TxPacket lbist_packet(const LbistRequest& request);
  uint32_t send_lbist(const LbistRequest& request);  // through the sender, returns seq
  // Next LBIST_RESULT at the port, already checked against the model, decoded
  std::optional<LbistResult> wait_lbist_result(uint64_t max_cycles);
  // Checks an LBIST_RESULT that the test read from the mailbox
  bool check_lbist_result(const RxPacket& packet);
  // CONTROL result read (bit 2) through the sender, returns seq
  uint32_t request_lbist_results(bool ack_req = false);
  // Reads STATUS.LBIST_RUN through the registers and checks it against the model
  bool read_lbist_run();
  // A packet accepted now meets a run in progress (YES), none (NO), or the model cannot
  // tell, because the run may end before the DUT applies it (MAYBE). A STREAM, CONFIG,
  // LBIST or CONTROL clear or result read accepted while MAYBE fails the test, which must
  // wait for the LBIST_RESULT first.
  LbistBusy lbist_busy() const;
  // Cycles by which a run must outlast a packet's acceptance to be in progress when the
  // DUT applies it (1,000 by default)
  void set_lbist_margin(uint64_t cycles) { lbist_margin_ = cycles; }
  bool result_route_mailbox() const { return result_route_mailbox_; }

  // TAP and registers (REG_ACCESS through the TAP, one request at a time)
  TapDriver& tap();
  bool tap_wait();  // until every queued TAP step has run
  uint32_t tap_idcode();
  RegResult reg_access(uint32_t address, bool write, uint32_t data);
  uint32_t reg_read(uint32_t address);
  void reg_write(uint32_t address, uint32_t data);
  bool response_rs() const { return resp_rs_; }
  // Hands TCK, TMS, TDI and TRST_N to an OpenOCD remote_bitbang client on a loopback port
  int start_bitbang();  // returns the port, 0 on failure
  void stop_bitbang();
  uint64_t egress_valid_drops() const { return egress_valid_drops_; }

  // Scan network, cores and the link model
  ScanBench& scan();
  LinkModel& link();
  // Replaces the outcome model of one packet type (REPAIR and MBIST models of memory tests)
  void set_applier(int type, std::function<Application(const Packet&)> applier);
  Application apply(const Packet& packet);
  void set_drain_cycles(uint64_t cycles) { drain_cycles_ = cycles; }

  // Called by the DPI layer
  void dpi_start(const std::string& test, uint32_t seed);
  int dpi_cycle(bool tp_in_ready, bool tp_out_valid, uint32_t tp_out_data, bool repair_ready,
                bool irq_unrepairable, bool irq_uncorrectable, bool irq_scrub_mismatch,
                bool* rst_n, bool* tp_in_valid, uint32_t* tp_in_data, bool* tp_out_ready,
                bool* func_traffic);
  void dpi_tck(bool tck_now, bool tdo, bool tdo_en, bool* tck, bool* trst_n, bool* tms,
               bool* tdi);
  void dpi_scan(int node, uint32_t scan_in, bool shift, bool capture, uint32_t scan_ce,
                uint32_t* scan_out);
  void dpi_func(int macro, const uint32_t* rdata, bool bist_active, uint32_t* req,
                uint32_t* ecc);
  void dpi_repair_word(int macro, uint64_t word);
  void dpi_voted_copies(int target, int index, const uint32_t* copy_a, const uint32_t* copy_b,
                        const uint32_t* copy_c, bool disagree);
  void dpi_voted_poll(int* target, int* index, int* copy, int* bit);
  void dpi_voted_glitch(int macro);
  void dpi_wsp(int node, bool wsi, bool select_wir, bool shift_wr, bool capture_wr, bool update_wr,
               bool wso);
  void dpi_core(int node, uint32_t core_si, bool core_shift, bool core_capture, uint32_t core_ce,
                uint32_t core_in, uint32_t func_in, uint32_t func_out);
  void dpi_core_now(int node, uint32_t* core_so, uint32_t* state_bits);
  void dpi_wrap_poll(uint32_t* driver, uint32_t faults[4]);
  void dpi_wir_glitch(int node);
  void dpi_wir_force_poll(int* node, int* opcode);
  void dpi_flight_in(bool m_tlast, uint32_t m_tkeep, bool pready, uint32_t prdata, bool pslverr);
  void dpi_flight_ready_moved() { ++tready_follows_valid_; }
  void dpi_flight_out(bool* s_tlast, uint32_t* s_tkeep, bool* psel, bool* penable, bool* pwrite,
                      uint32_t* paddr, uint32_t* pwdata, uint32_t* pstrb, uint32_t* pprot);
  int dpi_finish();

  // Test body entry, used by the coroutine
  void run_test_body();

 private:
  friend class Sender;
  struct Coroutine;

  void yield();
  void on_reset_asserted();
  void on_response(const RxPacket& packet, uint64_t start_cycle);
  void on_cut(const CutResponse& cut);
  void check_response_seq(uint32_t seq, uint64_t start_cycle, const char* what);
  void port_ctrl_written(bool abort, uint64_t effect_cycle);
  void end_run();
  std::vector<uint32_t> build_words(const TxPacket& packet, TxRecord& record);
  void check_upset();
  void check_interconnect();
  void set_map_faults();
  void apb_edge();
  void note_register_write(uint32_t address, uint32_t data, bool error);
  bool lbist_unsettled(const char* what);

  TbConfig cfg_;
  std::string test_name_;
  std::string tag_;
  uint32_t seed_ = 0;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 2000000;
  int failures_ = 0;
  bool finished_ = false;
  bool body_done_ = false;

  // Wait state
  std::function<bool()> wait_done_;
  uint64_t wait_deadline_ = 0;
  bool wait_timed_out_ = false;

  // Reset and TAP pins
  bool rst_n_ = false;
  bool rst_n_driven_ = false;
  int reset_quiet_ = 0;
  bool trst_n_ = false;
  bool trst_released_ = false;
  int trst_startup_ = 0;
  int trst_pulse_left_ = 0;
  uint32_t tap_ir_ = TAP_IR_IDCODE;
  uint64_t drain_cycles_ = 200000;

  // Register state the models follow. A response whose first word left before the last
  // CTRL write ended may still carry the RS and t of before the write.
  bool resp_rs_ = false;
  int resp_t_ = 16;
  bool resp_rs_before_ = false;
  int resp_t_before_ = 16;
  bool old_coding_open_ = false;  // responses may still carry the coding before CTRL's last write
  bool net_owner_mailbox_ = false;
  bool result_route_mailbox_ = false;
  uint64_t lbist_margin_ = 1000;
  bool port_abort_ = false;
  std::map<int, std::function<Application(const Packet&)>> appliers_;

  // Ingress
  struct PortWord {
    uint32_t data;
    int record;  // -1 for raw words
    bool last;
    uint32_t keep = 0xF;
  };
  std::deque<PortWord> in_queue_;
  bool in_valid_ = false;
  uint32_t in_data_ = 0;
  double in_valid_probability_ = 1.0;
  uint64_t in_words_taken_ = 0;
  uint64_t in_ready_cycles_ = 0;
  std::vector<TxRecord> records_;
  Sender sender_;

  // Egress
  bool out_ready_ = true;
  double out_ready_probability_ = 1.0;
  std::function<bool()> out_ready_decide_;
  bool out_taken_ = false;
  uint64_t out_offer_cycle_ = 0;  // first cycle in which the word on offer was offered
  std::unique_ptr<EgressReceiver> egress_;
  std::deque<RxPacket> responses_;
  uint64_t out_words_ = 0;
  uint32_t response_seq_ = 0;
  bool resync_response_seq_ = false;
  // Sequence numbers may jump forward from the write that sets ABORT until the first
  // response that starts after the clear has taken effect
  bool seq_gap_open_ = false;
  bool seq_gap_closing_ = false;
  uint64_t seq_gap_close_cycle_ = 0;
  uint32_t response_seq_gap_ = 0;
  // Flight: the egress side of a PORT_CTRL write takes effect in a known cycle
  bool port_ctrl_pending_ = false;
  bool port_ctrl_pending_abort_ = false;
  uint64_t port_ctrl_effect_cycle_ = 0;
  bool out_valid_prev_ = false;
  uint32_t out_data_prev_ = 0;
  uint64_t egress_valid_drops_ = 0;

  // Every transmission is printed when CPN_TRACE_TX is set in the environment
  bool trace_tx_ = false;

  // Flight stream pins and checks
  int flight_t_ = 0;
  bool out_last_ = false;
  uint32_t out_keep_ = 0xF;
  bool out_last_prev_ = false;
  uint64_t tkeep_errors_ = 0;
  uint64_t in_stalled_offers_ = 0;
  uint64_t tready_follows_valid_ = 0;

  // APB4 master: phase 0 idle, 1 setup, 2 access, as driven in the cycle now ending
  bool pready_ = false;
  uint32_t prdata_ = 0;
  bool pslverr_ = false;
  int apb_phase_ = 0;
  bool apb_pending_ = false;
  ApbTransfer apb_transfer_;
  ApbResult apb_last_;
  int apb_waits_ = 0;
  bool apb_spanned_reset_ = false;
  uint64_t apb_start_cycle_ = 0;
  uint64_t release_cycle_ = 0;
  double apb_gap_probability_ = 0.3;
  uint64_t apb_transfers_ = 0;
  int apb_max_waits_ = 0;

  // Status
  bool in_ready_ = false;
  bool out_valid_ = false;
  bool repair_ready_ = false;
  bool irq_unrepairable_ = false;
  bool irq_uncorrectable_ = false;
  bool irq_scrub_mismatch_ = false;
  std::vector<uint64_t> repair_words_;
  std::function<void(int, uint64_t, uint64_t)> repair_hook_;
  bool func_traffic_ = false;
  FuncHook func_hook_;
  std::vector<std::function<void()>> cycle_hooks_;

  // Voted registers
  // Core wrappers
  std::vector<InterconnectFault> net_faults_;
  uint32_t driver_value_ = 0;
  uint32_t driver_set_ = 0;
  bool driver_pending_ = false;
  bool driver_toggle_ = false;
  int wir_force_node_ = -1;
  int wir_force_opcode_ = 0;
  std::vector<std::pair<uint32_t, uint32_t>> func_samples_;
  uint32_t driver_in_force_ = 0;  // during the cycle before the coming edge
  std::vector<InterconnectFault> faults_in_force_;
  bool interconnect_failed_ = false;
  bool faults_pending_ = false;  // set by the test, for the testbench from the next poll
  bool faults_changed_ = false;  // in force, not yet in the map
  std::unique_ptr<wrap::Interconnect> interconnect_map_;
  std::vector<uint32_t> map_func_out_;

  int voted_target_ = VOTED_NONE;
  int voted_index_ = 0;
  VotedCopies voted_last_;
  bool voted_fresh_ = false;  // voted_last_ is of the watched register at this edge
  int upset_stage_ = 0;       // 1 requested, 2 forced, 3 waiting for the correction
  int upset_copy_ = 0;
  int upset_bit_ = 0;
  uint64_t upset_cycle_ = 0;
  uint64_t upset_port_word_ = 0;
  VotedCopies upset_before_;
  VotedCopies upset_during_;
  uint64_t upsets_checked_ = 0;

  struct Bitbang;
  std::unique_ptr<Bitbang> bitbang_;
  std::unique_ptr<Coroutine> coroutine_;
  std::unique_ptr<TapDriver> tap_;
  std::unique_ptr<ScanBench> scan_;
  std::unique_ptr<LinkModel> link_;
};

// The one harness of the run
Harness& harness();

// Test registry: a test file adds tests with CPN_TEST(name) { ... } and nothing else.
// A test of the core wrappers registers with CPN_WRAP_TEST and runs with the
// configuration's wrapped nodes; every other test sees every node bare.
using TestFn = void (*)(Harness&);
struct TestRegistration {
  TestRegistration(const char* name, TestFn function, bool wrapped = false, bool power_up = false);
};
TestFn find_test(const std::string& name);
bool test_wants_wrappers(const std::string& name);
bool test_power_up(const std::string& name);

#define CPN_TEST(name)                                                            \
  static void cpn_test_##name(::cpn::Harness& h);                                 \
  static ::cpn::TestRegistration cpn_test_registration_##name(#name, cpn_test_##name); \
  static void cpn_test_##name(::cpn::Harness& h)

#define CPN_WRAP_TEST(name)                                                             \
  static void cpn_test_##name(::cpn::Harness& h);                                       \
  static ::cpn::TestRegistration cpn_test_registration_##name(#name, cpn_test_##name, true); \
  static void cpn_test_##name(::cpn::Harness& h)

// A power-up test starts with rst_n low for 1 to 8 cycles, drawn from the seed, instead of 8
#define CPN_POWER_UP_TEST(name)                                                                \
  static void cpn_test_##name(::cpn::Harness& h);                                              \
  static ::cpn::TestRegistration cpn_test_registration_##name(#name, cpn_test_##name, false, true); \
  static void cpn_test_##name(::cpn::Harness& h)

}  // namespace cpn

#endif
