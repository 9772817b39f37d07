// Stream efficiency and compression measurements

#include <map>
#include <string>

#include "compress_util.h"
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

// Streams whole patterns in 1,024-word packets and returns the port words they took, with
// headers and CRC words
uint64_t measured_stream(Harness& h, ScanSession& scan, int patterns) {
  h.sender().flush(50000);
  h.wait_until([&] { return h.scan().idle(); }, 20000, "the network to settle");
  h.set_ingress_valid_probability(1.0);
  h.set_egress_ready_probability(1.0);
  h.scan().reset_counters();
  const uint64_t words_before = h.ingress_words_taken();
  scan.add_patterns(patterns);
  const uint64_t payload = scan.stream.size();
  scan.send_stream(MAX_PAYLOAD_WORDS);
  scan.finish(4000000);
  const uint64_t words = h.ingress_words_taken() - words_before;
  h.check(h.sender().rewinds() == 0, "packets were dropped during the measurement");
  h.info("%llu port words for %llu payload words of %d patterns", static_cast<unsigned long long>(words),
         static_cast<unsigned long long>(payload), patterns);
  return words;
}

}  // namespace

// Scan-in bits loaded into chains per port bit of the STREAM packets, every host compressed
// with all its channels and compare off, at d = 1 and d = 8
CPN_TEST(measure_compress_ratio) {
  using namespace compress_test;
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int channels = h.cfg().channels;
  const int length = 200;
  const int patterns = 4;
  for (int d : {1, 8}) {
    std::vector<std::pair<int, NodeConfig>> records;
    for (int k = 0; k < nodes; ++k) {
      records.push_back({k, compressed_node(channels, 0, length, 1, d, false)});
      scan.set_all_chains(k, length);
    }
    const int frame_bits = std::max(pack_slots(records), h.cfg().bus_width);
    const int frames = frames_needed(records);
    scan.configure(frames, frame_bits, records, true, false);
    const uint64_t port_bits = 32 * measured_stream(h, scan, patterns);
    const uint64_t chain_bits = h.scan().scan_bits_seen();
    const uint64_t expected = static_cast<uint64_t>(patterns) * nodes * length * channels;
    h.check(chain_bits == expected, "%llu scan-in bits loaded, expected %llu",
            static_cast<unsigned long long>(chain_bits), static_cast<unsigned long long>(expected));
    printf("Chain bits per port bit (compressed, d = %d): %.2f (%d hosts of %d channels, L = %d, "
           "P = %d, F = %d; no requirement)\n",
           d, static_cast<double>(chain_bits) / static_cast<double>(port_bits), nodes, channels, length,
           frames, frame_bits);
    fflush(stdout);
  }
}

// Share of the STREAM packets' port bits that reach a chain or a decompressor in a pattern
// of uncompressed hosts with one compressed host at d = 1, each with 500-bit chains
CPN_TEST(measure_compress_mixed) {
  using namespace compress_test;
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int channels = h.cfg().channels;
  const int length = 500;
  const int patterns = 1;
  std::vector<std::pair<int, NodeConfig>> records;
  uint64_t reaching = 0;
  for (int k = 0; k < nodes; ++k) {
    const bool compressed = k == nodes - 1;
    records.push_back({k, compressed ? compressed_node(channels, 0, length, 1, 1, false)
                                     : ScanSession::node(channels, 0, length, 1, false)});
    reaching += compressed ? static_cast<uint64_t>(records.back().second.warmup() + length)
                           : static_cast<uint64_t>(length) * channels;
    scan.set_all_chains(k, length);
  }
  const int frame_bits = std::max(pack_slots(records), h.cfg().bus_width);
  const int frames = frames_needed(records);
  scan.configure(frames, frame_bits, records, true, false);
  h.info("%d uncompressed hosts and one at d = 1, P = %d, F = %d", nodes - 1, frames, frame_bits);
  const uint64_t port_bits = 32 * measured_stream(h, scan, patterns);
  h.check(h.scan().scan_bits_seen() == static_cast<uint64_t>(patterns) * nodes * length * channels,
          "%llu scan-in bits loaded", static_cast<unsigned long long>(h.scan().scan_bits_seen()));
  printf("Stream efficiency (mixed pattern, one host compressed at d = 1): %.1f%% "
         "(%d hosts, L = %d, P = %d; no requirement, bound L / P = %.1f%%)\n",
         100.0 * static_cast<double>(reaching * patterns) / static_cast<double>(port_bits), nodes, length,
         frames, 100.0 * length / frames);
  fflush(stdout);
}

CPN_TEST(measure_stream_crc) {
  double efficiency = stream_efficiency(h, false, 1, 64);
  h.measure("Stream efficiency (CRC only)", efficiency, 95.0);
}

CPN_TEST(measure_stream_rs16) {
  double efficiency = stream_efficiency(h, true, 16, 64);
  h.measure(h.flight() ? "Stream efficiency (flight, RS t = 16)" : "Stream efficiency (RS t = 16)",
            efficiency, 84.0);
}
