// Compressed scan hosts at the top, checked against the model

#include <algorithm>
#include <vector>

#include "cpn_compress.h"
#include "cpn_harness.h"
#include "top_util.h"

using namespace cpn;

namespace {

// Hosts of one set: node, compressed, d, w and L
struct HostPlan {
  int node = 0;
  bool compressed = true;
  int inputs = 1;
  int channels = 1;
  int length = 1;
};

// Chains up to L on every channel, unless the cores are still in use, and a CONFIG of the
// planned hosts with compare on and packed slots; P is the longest I_k + L_k plus extra
// frames
void configure_plan(Harness& h, ScanSession& scan, const std::vector<HostPlan>& plan, int extra,
                    bool set_chains = true) {
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  int frames = 1;
  for (const HostPlan& host : plan) {
    for (int c = 0; set_chains && c < h.cfg().channels; ++c)
      scan.set_chain(host.node, c, c == 0 ? host.length : 1 + static_cast<int>(h.random(host.length)));
    NodeConfig record = ScanSession::node(host.channels, offset, host.length, 1 + static_cast<int>(h.random(16)), true,
                                          static_cast<uint32_t>(h.random(1ull << 32)) | 1u);
    record.compressed = host.compressed;
    record.inputs = host.inputs;
    offset += record.slot_bits();
    frames = std::max(frames, record.warmup() + record.length);
    records.push_back({host.node, record});
    h.info("host %d: %s, d = %d, w = %d, L = %d, slot of %d bits", host.node,
           host.compressed ? "compressed" : "uncompressed", host.inputs, host.channels, host.length,
           record.slot_bits());
  }
  frames = std::max(1, frames + extra);
  h.info("P = %d, F = %d", frames, offset);
  scan.configure(frames, offset, records, true, true);
}

// Care bits on the first cells of every active chain of a host: cell i of chain c is
// the bit of shift L - 1 - i
std::vector<CareBit> chain_cube(Harness& h, const HostPlan& host, int cells) {
  std::vector<CareBit> cares;
  for (int c = 0; c < std::min(host.channels, h.cfg().channels); ++c) {
    const int chain = h.scan().pin_core(host.node).chain_length(c);
    for (int i = 0; i < std::min(cells, chain); ++i)
      cares.push_back({host.length - 1 - i, c, static_cast<int>(h.random(2))});
  }
  return cares;
}

// Cells of the loaded chains against the care bits
int check_cube(Harness& h, const HostPlan& host, const std::vector<CareBit>& cares) {
  int wrong = 0;
  for (const CareBit& care : cares) {
    const std::vector<uint8_t> cells = h.scan().loaded_chain(host.node, care.channel);
    const size_t cell = static_cast<size_t>(host.length - 1 - care.shift);
    if (cell >= cells.size() || cells[cell] != care.value) ++wrong;
  }
  h.check(wrong == 0, "host %d (d = %d): %d of %zu care bits wrong in the loaded chains", host.node, host.inputs,
          wrong, cares.size());
  return wrong;
}

// Wait for every predicted shift, window and log, and report the patterns so far
bool finish(Harness& h, ScanSession& scan) {
  const bool done = scan.finish(300000);
  h.info("%u patterns sent, %lu failing shifts and %lu FAIL_LOG packets so far", h.scan().patterns_sent(),
         static_cast<unsigned long>(h.scan().failing_shifts()), static_cast<unsigned long>(h.scan().fail_logs_seen()));
  return done;
}

}  // namespace

// One compressed host at each d with short chains: random patterns with failing and masked
// outputs, a pattern of encoded care bits, a mixed pattern, a mode change, a short
// pattern and a logic BIST run between compressed patterns
CPN_TEST(compress_model_smoke) {
  ScanSession scan(h);
  const int nodes = std::min(4, h.cfg().num_nodes);
  const int channels = h.cfg().channels;
  std::vector<HostPlan> plan;
  for (int k = 0; k < nodes; ++k) {
    HostPlan host;
    host.node = k;
    host.inputs = 1 << (k % 4);
    host.channels = k == 0 ? channels : 1 + static_cast<int>(h.random(channels));
    host.length = 4 + static_cast<int>(h.random(9));
    plan.push_back(host);
  }

  h.info("compressed hosts at d = 1, 2, 4 and 8: three random patterns");
  configure_plan(h, scan, plan, static_cast<int>(h.random(3)));
  scan.add_patterns(3, 0.03, 0.1);

  h.info("one pattern of encoded care bits at every host");
  std::vector<std::vector<CareBit>> cubes(nodes);
  for (const HostPlan& host : plan) {
    std::vector<CareBit>& cares = cubes[host.node];
    std::optional<std::vector<uint32_t>> inputs;
    for (int cells = 3; cells >= 1 && !inputs; --cells) {
      cares = chain_cube(h, host, cells);
      inputs = encode_cube(host.inputs, host.length, cares, h.rng());
    }
    if (!h.check(inputs.has_value(), "host %d: no inputs for the last shift's care bits", host.node)) return;
    h.info("host %d: %zu care bits in %zu frames", host.node, cares.size(), inputs->size());
    scan.gen.set_compressed_inputs(host.node, *inputs);
  }
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  if (!finish(h, scan)) return;
  for (const HostPlan& host : plan) check_cube(h, host, cubes[host.node]);
  const uint64_t compressed_logs = h.scan().fail_logs_seen();

  h.info("mixed pattern: hosts 1 and 3 uncompressed, then every host compressed again");
  std::vector<HostPlan> mixed = plan;
  for (HostPlan& host : mixed)
    if (host.node % 2) host.compressed = false;
  configure_plan(h, scan, mixed, 0);
  scan.add_patterns(2, 0.03, 0.1);
  scan.send_stream(0);
  configure_plan(h, scan, plan, 1, false);
  scan.add_patterns(1, 0.03, 0.0);
  scan.send_stream(0);
  if (!finish(h, scan)) return;

  h.info("patterns shorter than I + L at the d = 1 host, P = L + 16 and P = L - 2");
  std::vector<HostPlan> shorter = {plan[0]};
  configure_plan(h, scan, shorter, -16);
  scan.add_patterns(1, 0.05, 0.0);
  scan.send_stream(0);
  configure_plan(h, scan, shorter, -34, false);
  scan.add_patterns(1, 0.05, 0.0);
  scan.send_stream(0);
  if (!finish(h, scan)) return;

  h.info("logic BIST run on the compressed hosts, then compressed patterns");
  configure_plan(h, scan, plan, 0);
  scan.add_patterns(1, 0.0, 0.0);
  scan.send_stream(0);
  h.sender().flush(100000);
  std::vector<int> hosts;
  for (const HostPlan& host : plan) hosts.push_back(host.node);
  run_lbist(h, lbist_request(h, 3, hosts), 60000);
  scan.sync_cores();
  scan.add_patterns(2, 0.03, 0.1);
  scan.send_stream(0);
  h.sender().queue(control(3));
  h.sender().queue(control(1));
  finish(h, scan);

  h.check(compressed_logs > 0, "no FAIL_LOG from the compressed patterns");
  h.info("%lu shifts, %lu capture windows, %lu failing shifts and %lu FAIL_LOG packets checked",
         static_cast<unsigned long>(h.scan().shifts_seen()), static_cast<unsigned long>(h.scan().windows_seen()),
         static_cast<unsigned long>(h.scan().failing_shifts()), static_cast<unsigned long>(h.scan().fail_logs_seen()));
}

// Random sets of compressed and uncompressed hosts: w past the core's channels, slots past
// the frame, patterns shorter than I + L, random packet cuts, a pattern aborted by an owner
// change, rst_n in the middle of a pattern and a logic BIST run
CPN_TEST(compress_model_random) {
  ScanSession scan(h);
  const int nodes = h.cfg().num_nodes;
  const int channels = h.cfg().channels;

  // Draw one set of hosts and configure it, with chains up to each host's L
  auto draw_set = [&](bool set_chains) {
    std::vector<std::pair<int, NodeConfig>> records;
    int offset = static_cast<int>(h.random(4));
    int frames = 1;
    for (int k = 0; k < nodes; ++k) {
      if (!h.chance(0.8)) continue;
      NodeConfig record = ScanSession::node(h.chance(0.1) ? channels + 1 + static_cast<int>(h.random(4))
                                                          : 1 + static_cast<int>(h.random(channels)),
                                            offset, 1 + static_cast<int>(h.random(16)),
                                            1 + static_cast<int>(h.random(16)), h.chance(0.8),
                                            static_cast<uint32_t>(h.random(1ull << 32)));
      record.compressed = h.chance(0.6);
      record.inputs = 1 << h.random(4);
      offset += record.slot_bits() + static_cast<int>(h.random(3));
      frames = std::max(frames, record.warmup() + record.length);
      records.push_back({k, record});
      for (int c = 0; set_chains && c < channels; ++c)
        scan.set_chain(k, c, 1 + static_cast<int>(h.random(record.length)));
    }
    if (records.empty()) {
      NodeConfig record = ScanSession::node(channels, 0, 4, 1, true);
      record.compressed = true;
      record.inputs = 8;
      offset = record.slot_bits();
      frames = record.warmup() + record.length;
      records.push_back({0, record});
    }
    int frame_bits = offset;
    if (h.chance(0.15)) frame_bits = std::max(1, offset - 1 - static_cast<int>(h.random(8)));
    if (h.chance(0.2)) frames = 1 + static_cast<int>(h.random(frames));
    else frames += static_cast<int>(h.random(3));
    std::string text;
    for (const auto& [k, record] : records) {
      char item[80];
      std::snprintf(item, sizeof item, " %d:%s d %d w %d L %d", k, record.compressed ? "c" : "u", record.inputs,
                    record.channels, record.length);
      text += item;
    }
    h.info("P = %d, F = %d, hosts%s", frames, frame_bits, text.c_str());
    scan.configure(frames, frame_bits, records, true, h.chance(0.5));
  };

  for (int set = 0; set < 12; ++set) {
    draw_set(true);
    scan.add_patterns(1 + static_cast<int>(h.random(3)), 0.03, 0.2);
    scan.send_stream(0, TxPacket(), nullptr, 40);
    if (set % 4 == 3) h.sender().queue(control(3));
    if (!finish(h, scan)) return;
  }

  // The dispatcher takes an owner change between packets, so each change waits until the
  // packet before it has gone, or the two changes would cancel
  h.info("a pattern cut by an owner change and back, then whole ones");
  draw_set(true);
  scan.add_patterns(1, 0.03, 0.2);
  std::vector<uint32_t> words = scan.stream;
  const size_t cut = words.size() > 1 ? 1 + h.random(words.size() - 1) : 1;
  h.info("%zu of %zu words sent before the abort", cut, words.size());
  scan.stream.assign(words.begin(), words.begin() + cut);
  scan.send_stream();
  h.sender().flush(100000);
  h.cycles(200 + cut);
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, true));
  h.cycles(100);
  h.reg_write(REG_CTRL, ctrl_value(false, 16, false, false));
  scan.sync_cores();
  scan.stream.clear();
  scan.add_patterns(2, 0.03, 0.2);
  scan.send_stream(0);
  if (!finish(h, scan)) return;

  h.info("rst_n in the middle of a pattern, then a new set");
  draw_set(true);
  scan.add_patterns(2, 0.03, 0.2);
  words = scan.stream;
  scan.stream.assign(words.begin(), words.begin() + std::max<size_t>(1, words.size() * 3 / 4));
  scan.send_stream();
  h.sender().flush(100000);
  h.cycles(h.random(40));
  h.set_rst_n(false);
  h.cycles(3);
  h.sender().restart(0);
  scan.resync();
  h.set_rst_n(true);
  h.cycles(40);
  draw_set(false);
  scan.add_patterns(2, 0.03, 0.2);
  scan.send_stream(0);
  if (!finish(h, scan)) return;

  h.info("logic BIST run on every active host, then compressed patterns");
  std::vector<int> hosts;
  for (int k = 0; k < nodes; ++k)
    if (h.scan().config().node[k].active) hosts.push_back(k);
  run_lbist(h, lbist_request(h, 2, hosts), 80000);
  scan.sync_cores();
  scan.add_patterns(2, 0.03, 0.2);
  scan.send_stream(0);
  h.sender().queue(control(3));
  finish(h, scan);
  h.info("%lu shifts, %lu capture windows, %lu failing shifts and %lu FAIL_LOG packets checked",
         static_cast<unsigned long>(h.scan().shifts_seen()), static_cast<unsigned long>(h.scan().windows_seen()),
         static_cast<unsigned long>(h.scan().failing_shifts()), static_cast<unsigned long>(h.scan().fail_logs_seen()));
}
