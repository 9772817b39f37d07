// Stream efficiency measurements

#include <map>
#include <string>

#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;

namespace {

// Stream 4 KiB packets over slots that fill every frame and return the share of port bits
// that reached a chain in steady state
double stream_efficiency(Harness& h, bool rs, int t, int packets) {
  ScanSession scan(h);
  const int bus = h.cfg().bus_width;
  const int nodes = h.cfg().num_nodes;
  const int per_node = std::max(1, bus / nodes);
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  const int frames = 4096;
  for (int k = 0; k < nodes && offset < bus; ++k) {
    int channels = std::min({per_node, h.cfg().channels, bus - offset});
    records.push_back({k, ScanSession::node(channels, offset, frames, 1, false, 0xFFFFFFFFu)});
    offset += channels;
    scan.set_all_chains(k, frames);
  }
  h.check(offset == 32, "measurement needs slots filling a 32-bit frame, got %d bits", offset);
  scan.configure(frames, 32, records, true, false);
  h.sender().flush(50000);
  h.wait_until([&] { return h.scan().idle(); }, 10000, "the network to settle");

  // Send whole patterns in 1,024-word packets
  const int patterns = packets * MAX_PAYLOAD_WORDS / frames;
  scan.add_patterns(patterns);
  TxPacket form;
  form.rs = rs;
  form.t = t;
  const size_t first_record = h.records().size();
  h.scan().reset_counters();

  // The port is measured without gaps, which the flight runs otherwise add
  h.set_ingress_valid_probability(1.0);
  h.set_egress_ready_probability(1.0);

  // Record where the port held ready low while a word waited
  uint64_t stall_cycles = 0, stalls = 0, longest = 0, run = 0;
  std::map<uint64_t, uint64_t> stall_lengths;
  bool measuring = true;
  h.on_cycle([&] {
    if (!measuring) return;
    if (!h.ingress_idle() && !h.in_ready()) {
      ++stall_cycles;
      ++run;
    } else if (run) {
      ++stalls;
      longest = std::max(longest, run);
      ++stall_lengths[run];
      run = 0;
    }
  });
  scan.send_stream(MAX_PAYLOAD_WORDS, form);
  scan.finish(4000000);
  measuring = false;
  std::string histogram;
  for (const auto& [length, count] : stall_lengths)
    histogram += " " + std::to_string(count) + "x" + std::to_string(length);
  h.info("port stalls: %lu cycles in %lu stalls, longest %lu; count x length:%s",
         static_cast<unsigned long>(stall_cycles), static_cast<unsigned long>(stalls),
         static_cast<unsigned long>(longest), histogram.c_str());
  if (h.records().size() <= first_record) return 0.0;

  // Steady state: from the first shift to the last, so the one-packet latency of the commit
  // buffer at the start is not counted
  const uint64_t first_word = h.records()[first_record].first_cycle;
  const uint64_t start = h.scan().first_shift_cycle();
  const uint64_t end = h.scan().last_shift_cycle();
  const double port_bits = 32.0 * static_cast<double>(end - start + 1);
  const double chain_bits = static_cast<double>(h.scan().scan_bits_seen());
  h.info("%.0f bits reached chains in %lu cycles from the first shift to the last (%d patterns, "
         "%d packets, %d rewinds)",
         chain_bits, static_cast<unsigned long>(end - start + 1), patterns, packets,
         h.sender().rewinds());
  h.info("from the first STREAM word to the last shift: %lu cycles, %.1f%%",
         static_cast<unsigned long>(end - first_word + 1),
         100.0 * chain_bits / (32.0 * static_cast<double>(end - first_word + 1)));
  h.check(h.sender().rewinds() == 0, "packets were dropped during the measurement");
  return 100.0 * chain_bits / port_bits;
}

}  // namespace

CPN_TEST(measure_stream_crc) {
  double efficiency = stream_efficiency(h, false, 1, 64);
  h.measure("Stream efficiency (CRC only)", efficiency, 95.0);
}

CPN_TEST(measure_stream_rs16) {
  double efficiency = stream_efficiency(h, true, 16, 64);
  h.measure(h.flight() ? "Stream efficiency (flight, RS t = 16)" : "Stream efficiency (RS t = 16)",
            efficiency, 84.0);
}
