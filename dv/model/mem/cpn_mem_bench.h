// Memory test bench on the top-level harness

#ifndef CPN_MEM_BENCH_H
#define CPN_MEM_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <vector>

#include "../cpn_harness.h"
#include "cpn_mem_model.h"

namespace cpn {
namespace mem {

// Geometry of a macro of the running configuration
RepairGeom macro_geom(const TbConfig& cfg, int macro);

// One functional access
struct FuncOp {
  bool we = false;
  uint32_t addr = 0;
  RawBits data;
};

struct MbistOutcome {
  bool fail = false;
  bool repairable = true;
  bool overflow = false;
  uint64_t word = 0;
  MacroRun run;
};

class MemBench {
 public:
  explicit MemBench(Harness& harness);
  ~MemBench();

  Harness& h;
  int macros() const { return h.cfg().num_macros; }
  RepairGeom geom(int macro) const { return macro_geom(h.cfg(), macro); }
  SramArray& array(int macro) { return SramBank::instance().macro(macro); }
  RepairState& state(int macro) { return states_.at(macro); }

  // Resets the DUT and waits for the boot load to end
  bool boot(uint64_t max_cycles = 20000);
  // Stores an OTP image of these words (zero image when empty), pulses rst_n with
  // the OTP's outstanding reads dropped, and returns the cycle of the release
  uint64_t reset_with_image(const std::vector<uint64_t>& words);

  // REPAIR packet through the sender; waits for its ACK and updates the model
  bool repair(const std::vector<std::pair<int, uint64_t>>& entries, uint64_t max_cycles = 5000);
  // Compares every repair_word port with the model
  bool check_repair_words(const char* when);
  // Indirect repair-register read through the registers; false on timeout
  bool read_repair_register(int macro, uint64_t* word, uint32_t* flags);
  // Same read, compared with the model
  bool check_repair_register(int macro, const char* when);
  // Every change of a repair word seen at the ports: cycle, macro, new value
  struct WordChange {
    uint64_t cycle;
    int macro;
    uint64_t word;
  };
  const std::vector<WordChange>& word_changes() const { return word_changes_; }

  // Functional traffic: queue ops per macro, then run until all are done and read back
  void queue(int macro, const FuncOp& op);
  void queue_fill_and_check(int macro, const std::vector<uint32_t>& addrs);
  bool run_traffic(uint64_t max_cycles);
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t raw_checked() const { return raw_checked_; }
  int data_errors() const { return data_errors_; }

  // Open-ended traffic: each macro takes its next access from its generator whenever its
  // queue is empty. Stopping lets the reads in flight return.
  using Generator = std::function<bool(FuncOp* op)>;
  void set_generator(int macro, Generator generator) { traffic_.at(macro).generator = std::move(generator); }
  void start_traffic(bool check_raw);
  bool stop_traffic(uint64_t max_cycles = 200);
  // Last value written to each address, as the traffic knows it
  const std::map<uint32_t, RawBits>& shadow(int macro) const { return traffic_.at(macro).shadow; }

  // SECDED of the system: a stuck physical column of IO io at column select colsel.
  // A read whose only wrong bit is io, at that column select and with the stuck value,
  // is taken as corrected and reported on ecc_event in the next cycle. Any other wrong
  // read is a data error.
  void add_stuck_column(int macro, uint32_t io, uint32_t colsel, bool value);
  // Same for the physical column of spare column spare at colsel, read in place of io
  void add_stuck_spare(int macro, uint32_t spare, uint32_t io, uint32_t colsel, bool value);
  uint64_t corrected_reads(int macro) const { return traffic_.at(macro).corrected; }
  uint64_t last_corrected_cycle(int macro) const { return traffic_.at(macro).last_corrected; }
  // Storm mode: every read of the macro that returns the right data also reports an
  // event, for a random bit below W or, one time in eight, a bit at or above W
  void set_ecc_storm(int macro, bool on) { traffic_.at(macro).storm = on; }
  uint64_t ecc_events_sent(int macro) const { return traffic_.at(macro).events; }
  // Events sent for a bit below W, which the wrapper accepts
  uint64_t ecc_events_accepted(int macro) const { return traffic_.at(macro).accepted; }

  // MBIST: predicted outcome of a run of program on each selected macro
  MbistOutcome predict(int macro, const MarchProgram& program, bool raw, bool analyze);
  // Sends an MBIST command through the sender; returns its sequence number
  uint32_t send_mbist(const MbistCommand& command, bool ack_req = false);
  // Waits for the next MBIST_RESULT and returns its payload
  std::optional<std::vector<uint32_t>> wait_result(uint64_t max_cycles);
  // Checks a result packet against the prediction of its macro
  bool check_serial_result(const std::vector<uint32_t>& result, int engine, int macro,
                           bool apply, bool last, const MbistOutcome& outcome);
  bool check_parallel_result(const std::vector<uint32_t>& result, int engine, bool repaired,
                             uint32_t fail_mask);

  // Seeded random logical data
  RawBits random_data(uint32_t width);

 private:
  struct Pending {
    uint64_t due;
    uint32_t addr;
    RawBits expect;
  };
  struct RawExpect {
    bool we;
    uint32_t addr;
    RawBits data;
  };
  struct StuckColumn {
    uint32_t io;
    uint32_t colsel;
    bool value;
  };
  struct MacroTraffic {
    std::deque<FuncOp> ops;
    std::deque<Pending> reads;
    std::deque<RawExpect> raw;
    std::map<uint32_t, RawBits> shadow;
    uint64_t calls = 0;
    Generator generator;
    std::vector<StuckColumn> stuck;
    bool storm = false;
    uint64_t corrected = 0;
    uint64_t last_corrected = 0;
    uint64_t events = 0;
    uint64_t accepted = 0;
  };

  bool corrected_read(const MacroTraffic& t, const RepairGeom& g, const Pending& pending,
                      const RawBits& got, uint32_t* bit) const;

  void on_func(int macro, const uint32_t* rdata, bool bist_active, uint32_t* req, uint32_t* ecc);
  void on_raw(int macro, bool we, uint32_t addr, const RawBits& wdata);

  std::vector<RepairState> states_;
  std::vector<MacroTraffic> traffic_;
  std::vector<WordChange> word_changes_;
  bool checking_raw_ = false;
  bool generating_ = false;
  uint64_t reads_checked_ = 0;
  uint64_t raw_checked_ = 0;
  int data_errors_ = 0;
};

}  // namespace mem
}  // namespace cpn

#endif
