// Test compression on the flight top

#include <algorithm>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "cpn_compress.h"
#include "cpn_harness.h"
#include "flight_util.h"
#include "lbist_util.h"
#include "top_util.h"

using namespace cpn;
using namespace cpn::flight_test;
using namespace cpn::lbist_test;

namespace {

// One active host of a test: compressed with d inputs, or uncompressed when inputs is 0
struct HostPlan {
  int host = 0;
  int inputs = 0;
  bool compare = true;
  int channels = 8;
  int length = 8;
  int capture = 2;
};

// Node records of the plans packed into one frame, and with set_chains chains of L on every
// channel. P covers the warm-up and shifts of every host.
std::vector<std::pair<int, NodeConfig>> plan_records(ScanSession& scan, const std::vector<HostPlan>& plans,
                                                     int& frames, int& frame_bits, bool set_chains = true) {
  Harness& h = scan.h;
  std::vector<std::pair<int, NodeConfig>> records;
  int offset = 0;
  frames = 1;
  for (const HostPlan& plan : plans) {
    if (set_chains) scan.set_all_chains(plan.host, plan.length);
    NodeConfig record = ScanSession::node(std::min(plan.channels, h.cfg().channels), offset, plan.length,
                                          plan.capture, plan.compare,
                                          static_cast<uint32_t>(h.random(1ull << 32)));
    record.compressed = plan.inputs > 0;
    record.inputs = plan.inputs > 0 ? plan.inputs : 1;
    offset += record.slot_bits();
    frames = std::max(frames, record.warmup() + record.length);
    records.push_back({plan.host, record});
  }
  frame_bits = std::max(offset, h.cfg().bus_width);
  return records;
}

std::string describe_plans(const std::vector<HostPlan>& plans) {
  std::string text;
  for (const HostPlan& plan : plans) {
    char part[96];
    if (plan.inputs > 0)
      snprintf(part, sizeof part, "%shost %d compressed d %d, w %d, L %d, compare %d", text.empty() ? "" : "; ",
               plan.host, plan.inputs, plan.channels, plan.length, plan.compare);
    else
      snprintf(part, sizeof part, "%shost %d uncompressed, w %d, L %d, compare %d", text.empty() ? "" : "; ",
               plan.host, plan.channels, plan.length, plan.compare);
    text += part;
  }
  return text;
}

// Entries of FAIL_LOG payloads by host: compacted and plain
struct EntryCount {
  int compacted = 0;
  int plain = 0;
};

void count_entries(const std::vector<uint32_t>& payload, std::map<int, EntryCount>& counts) {
  size_t position = 1;
  while (position < payload.size()) {
    const uint32_t host_word = payload[position++];
    const int host = static_cast<int>(host_word & 0x3F);
    const int logged = static_cast<int>((host_word >> 8) & 0x1F);
    for (int e = 0; e < logged && position < payload.size(); ++e, position += 2) {
      if ((payload[position] >> 21) & 1)
        ++counts[host].compacted;
      else
        ++counts[host].plain;
    }
  }
}

// Every FAIL_LOG at the port from the response given on
std::map<int, EntryCount> port_entries(Harness& h, size_t first_response) {
  std::map<int, EntryCount> counts;
  for (size_t i = first_response; i < h.responses().size(); ++i)
    if (h.responses()[i].header.type == PKT_FAIL_LOG) count_entries(h.responses()[i].payload, counts);
  return counts;
}

// Compressed hosts log compacted entries only and uncompressed hosts plain ones, and each
// failing host named by the plans logged some
void check_entry_kinds(Harness& h, const std::vector<HostPlan>& plans, const std::map<int, EntryCount>& counts,
                       const char* what) {
  for (const HostPlan& plan : plans) {
    auto found = counts.find(plan.host);
    const EntryCount count = found == counts.end() ? EntryCount() : found->second;
    h.info("%s: host %d logged %d compacted and %d plain entries", what, plan.host, count.compacted,
           count.plain);
    if (!plan.compare) {
      h.check(count.compacted + count.plain == 0, "%s: host %d logged entries with compare off", what, plan.host);
    } else if (plan.inputs > 0) {
      h.check(count.compacted > 0 && count.plain == 0, "%s: compressed host %d logged %d compacted and %d plain",
              what, plan.host, count.compacted, count.plain);
    } else {
      h.check(count.plain > 0 && count.compacted == 0, "%s: uncompressed host %d logged %d compacted and %d plain",
              what, plan.host, count.compacted, count.plain);
    }
  }
}

// Random care bits on the host's channels and shifts, solved into decompressor inputs for
// the next pattern. Fewer care bits are tried when a cube is inconsistent.
std::vector<CareBit> place_cube(ScanSession& scan, const HostPlan& plan, double density) {
  Harness& h = scan.h;
  for (int attempt = 0; attempt < 8; ++attempt, density *= 0.7) {
    std::vector<CareBit> cares;
    for (int j = 0; j < plan.length; ++j)
      for (int c = 0; c < plan.channels; ++c)
        if (h.chance(density)) cares.push_back({j, c, static_cast<int>(h.random(2))});
    auto inputs = encode_cube(plan.inputs, plan.length, cares, h.rng());
    if (!inputs) continue;
    h.info("host %d: %zu care bits over %d shifts solved into %zu frames of %d inputs", plan.host, cares.size(),
           plan.length, inputs->size(), plan.inputs);
    scan.gen.set_compressed_inputs(plan.host, *inputs);
    return cares;
  }
  h.fail("no consistent cube for host %d", plan.host);
  return {};
}

// Cell L - 1 - j of chain c holds the care bit of shift j once the pattern has loaded it
void check_cube(Harness& h, const HostPlan& plan, const std::vector<CareBit>& cares) {
  int wrong = 0;
  for (const CareBit& care : cares) {
    const std::vector<uint8_t> chain = h.scan().loaded_chain(plan.host, care.channel);
    const int cell = plan.length - 1 - care.shift;
    if (cell < 0 || cell >= static_cast<int>(chain.size()) || chain[cell] != care.value) {
      if (wrong < 5)
        h.fail("host %d chain %d cell %d: %s, care bit of shift %d is %d", plan.host, care.channel, cell,
               cell < static_cast<int>(chain.size()) ? (chain[cell] ? "1" : "0") : "missing", care.shift,
               care.value);
      ++wrong;
    }
  }
  h.info("host %d: %zu care bits checked in the loaded chains, %d wrong", plan.host, cares.size(), wrong);
}

// Mailbox responses until the model has seen every log and shift, each a FAIL_LOG checked
// against the model with the mailbox limit
void drain_mailbox_logs(Harness& h, std::map<int, EntryCount>& counts, uint64_t max_cycles) {
  const uint64_t limit = h.cycle() + max_cycles;
  while (!h.scan().idle()) {
    if (h.cycle() > limit) {
      h.fail("model not idle %llu cycles after the stream: %s", static_cast<unsigned long long>(max_cycles),
             h.scan().pending_text().c_str());
      return;
    }
    const uint32_t status = h.reg_read(REG_MBX_OUT_STATUS);
    h.check(!(status & MBX_OUT_OVERFLOW), "MBX_OUT_STATUS.OVERFLOW set (%08x)", status);
    if (((status >> 16) & 0xFF) == 0) {
      h.cycles(100);
      continue;
    }
    auto packet = mailbox_receive(h);
    if (!packet) return;
    if (!h.check(packet->header.type == PKT_FAIL_LOG && packet->crc_good && packet->header.rs &&
                     packet->header.t == 16,
                 "mailbox response %s, expected a FAIL_LOG with RS at t = 16", packet->describe().c_str()))
      continue;
    h.check(packet->payload.size() <= 192, "mailbox FAIL_LOG of %zu payload words", packet->payload.size());
    h.scan().on_fail_log(packet->payload, 192);
    count_entries(packet->payload, counts);
  }
}

// Mailbox set-up of the cases with mailbox traffic: the mailbox owns the network and takes
// the results, and a mailbox CONFIG applies the plans
void mailbox_setup(ScanSession& scan, MailboxSource& mailbox, const std::vector<HostPlan>& plans) {
  Harness& h = scan.h;
  mailbox_takes_network(h);
  int frames = 0;
  int frame_bits = 0;
  const auto records = plan_records(scan, plans, frames, frame_bits);
  h.info("%s; P %d, F %d", describe_plans(plans).c_str(), frames, frame_bits);
  mailbox_config(scan, mailbox, frames, frame_bits, records);
}

}  // namespace

// Compressed hosts at d = 1, 4 and 8 and an uncompressed host in one pattern on the
// AXI4-Stream port with RS at random t, gaps on both streams: a solved cube lands on the
// chains, and compacted and plain entries come back in FAIL_LOG as the model predicts
CPN_TEST(compress_flight_stream) {
  ScanSession scan(h);
  h.set_flight_rs_t(0);
  h.set_ingress_valid_probability(0.8);
  h.set_egress_ready_probability(0.7);
  const std::vector<HostPlan> plans = {
      {0, 0, true, 8, 10, 3},
      {1, 1, true, 8, 10, 2},
      {2, 8, false, 5, 6, 16},
      {3, 4, true, 8, 12, 1},
  };
  int frames = 0;
  int frame_bits = 0;
  const auto records = plan_records(scan, plans, frames, frame_bits);
  h.info("%s; P %d, F %d", describe_plans(plans).c_str(), frames, frame_bits);
  scan.configure(frames, frame_bits, records, true, true);
  scan.finish(100000);

  h.info("pattern with cubes at the d = 1 and d = 4 hosts");
  const std::vector<CareBit> cube_one = place_cube(scan, plans[1], 0.35);
  const std::vector<CareBit> cube_four = place_cube(scan, plans[3], 0.5);
  const size_t first_response = h.responses().size();
  scan.add_patterns(1, 0.1, 0.1);
  scan.send_stream(0, TxPacket(), nullptr, 40);
  scan.finish(200000);
  check_cube(h, plans[1], cube_one);
  check_cube(h, plans[3], cube_four);

  h.info("four patterns with mismatches in random STREAM packets");
  scan.add_patterns(4, 0.1, 0.1);
  scan.send_stream(0, TxPacket(), nullptr, 60);
  h.sender().queue(control(1, true));
  scan.finish(400000);
  check_entry_kinds(h, plans, port_entries(h, first_response), "port FAIL_LOG");

  h.info("modes changed between patterns: host 0 compressed at d = 2, host 1 uncompressed, host 3 at d = 8");
  std::vector<HostPlan> changed = plans;
  changed[0].inputs = 2;
  changed[1].inputs = 0;
  changed[3].inputs = 8;
  const auto changed_records = plan_records(scan, changed, frames, frame_bits, false);
  h.info("%s; P %d, F %d", describe_plans(changed).c_str(), frames, frame_bits);
  scan.configure(frames, frame_bits, changed_records, true, false);
  const size_t changed_response = h.responses().size();
  scan.add_patterns(2, 0.1, 0.1);
  scan.send_stream(0, TxPacket(), nullptr, 60);
  h.sender().queue(control(1, true));
  scan.finish(400000);
  check_entry_kinds(h, changed, port_entries(h, changed_response), "port FAIL_LOG after the change");
  h.info("%lu shifts and %lu failing shifts checked, %lu FAIL_LOG packets",
         static_cast<unsigned long>(h.scan().shifts_seen()), static_cast<unsigned long>(h.scan().failing_shifts()),
         static_cast<unsigned long>(h.scan().fail_logs_seen()));
}

// The same mix through the mailbox: the mailbox owns the network, CONFIG and STREAM are
// pushed over APB, and the FAIL_LOGs routed to the mailbox are read back over APB and
// checked entry by entry against the model
CPN_TEST(compress_flight_mailbox) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const std::vector<HostPlan> plans = {
      {0, 2, true, 8, 8, 2},
      {1, 0, true, 6, 8, 4},
      {3, 8, true, 8, 8, 1},
  };
  mailbox_setup(scan, mailbox, plans);

  std::map<int, EntryCount> counts;
  for (int pattern = 0; pattern < 3; ++pattern) {
    scan.add_patterns(1, pattern == 0 ? 0.3 : 0.08, 0.2);
    h.info("pattern %d: %zu payload words through the mailbox", pattern, scan.stream.size());
    mailbox_stream(scan, mailbox, 24);
    drain_mailbox_logs(h, counts, 200000);
  }
  check_entry_kinds(h, plans, counts, "mailbox FAIL_LOG");
  const uint64_t sticky = read_sticky(h);
  h.check(sticky == h.scan().sticky(), "STICKY reads %016llx, model %016llx", static_cast<unsigned long long>(sticky),
          static_cast<unsigned long long>(h.scan().sticky()));
  const int port_logs = count_type(h, PKT_FAIL_LOG);
  h.check(port_logs == 0, "%d FAIL_LOG packets at the port with RESULT_ROUTE at the mailbox", port_logs);
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// A logic BIST run through the mailbox on a host configured compressed runs its w channels
// from the seed, and the compressed pattern streamed after it starts from a cleared
// decompressor
CPN_TEST(compress_flight_lbist) {
  ScanSession scan(h);
  MailboxSource mailbox(h);
  const std::vector<HostPlan> plans = {
      {1, 4, true, 8, 9, 3},
      {2, 0, true, 8, 9, 2},
  };
  mailbox_setup(scan, mailbox, plans);

  std::map<int, EntryCount> counts;
  h.info("a compressed pattern before the run");
  scan.add_patterns(1, 0.1, 0.0);
  mailbox_stream(scan, mailbox, 40);
  drain_mailbox_logs(h, counts, 200000);

  h.info("LBIST through the mailbox at both hosts, result routed to the mailbox");
  LbistRequest request = lbist_request(h, 3, {1, 2});
  const std::vector<uint32_t> signatures = model_signatures(h, request);
  mailbox_lbist(h, mailbox, h.lbist_payload(request));
  auto packet = mailbox_receive(h);
  if (h.check(packet.has_value() && packet->header.type == PKT_LBIST_RESULT,
              "mailbox response %s, expected the LBIST_RESULT",
              packet ? packet->describe().c_str() : "missing")) {
    h.check_lbist_result(*packet);
    check_complete(h, decode_lbist_result(packet->payload), request, signatures, "run at a compressed host");
    for (const LbistEntry& entry : decode_lbist_result(packet->payload).entries)
      h.info("  %s", entry.describe().c_str());
  }
  scan.sync_cores();

  h.info("two compressed patterns after the run");
  scan.add_patterns(2, 0.1, 0.0);
  mailbox_stream(scan, mailbox, 40);
  drain_mailbox_logs(h, counts, 200000);
  check_entry_kinds(h, plans, counts, "mailbox FAIL_LOG");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
}

// rst_n in the middle of compressed patterns, then from the first cycle after the release
// a STREAM that finds no active host, a compressed CONFIG and compressed STREAM packets
CPN_TEST(compress_flight_reset) {
  ScanSession scan(h);
  h.set_flight_rs_t(0);
  const std::vector<HostPlan> plans = {
      {0, 1, true, 8, 12, 2},
      {2, 8, true, 7, 12, 5},
      {3, 0, true, 8, 12, 1},
  };
  int frames = 0;
  int frame_bits = 0;
  const auto records = plan_records(scan, plans, frames, frame_bits);
  h.info("%s; P %d, F %d", describe_plans(plans).c_str(), frames, frame_bits);
  scan.configure(frames, frame_bits, records, true, false);
  scan.finish(100000);

  for (int round = 0; round < 2; ++round) {
    h.info("round %d: compressed patterns in short packets, rst_n mid-pattern", round);
    h.set_ingress_valid_probability(0.7);
    scan.add_patterns(4, 0.1, 0.0);
    scan.send_stream(0, TxPacket(), nullptr, 20);
    const uint64_t shifts_before = h.scan().shifts_seen();
    const bool caught = wait_for(
        h, [&] { return h.scan().partial() && h.scan().shifts_seen() > shifts_before + 8 + 20 * round; }, 200000);
    h.info("rst_n asserted %s, %lu shifts after the stream started", caught ? "mid-pattern" : "(pattern not caught)",
           static_cast<unsigned long>(h.scan().shifts_seen() - shifts_before));
    h.check(caught, "no partly sent pattern to reset");
    reset_and_reopen(h, scan, 2 + round);

    // Offer the packets from the first cycle after the release
    h.set_ingress_valid_probability(1.0);
    const uint64_t release = h.cycle();
    const size_t first_record = h.records().size();
    TxPacket early;
    early.type = PKT_STREAM;
    early.payload = {0x12345678u, 0x9ABCDEF0u};
    h.sender().queue(early);
    scan.configure(frames, frame_bits, records, true, false);
    scan.add_patterns(2, 0.1, 0.0);
    scan.send_stream(0);
    h.wait_until([&] { return h.records().size() > first_record && h.records()[first_record].first_cycle != 0; },
                 1000, "the first packet after the release");
    h.info("first STREAM word taken %lu cycles after the release",
           static_cast<unsigned long>(h.records()[first_record].first_cycle - release));
    auto error = h.wait_error(50000);
    if (h.check(error.has_value(), "no ERROR for the STREAM with no active host"))
      h.check(error->cause == CAUSE_REFUSED && error->type == PKT_STREAM,
              "ERROR cause %s type %s, expected REFUSED for the STREAM", cause_name(error->cause),
              type_name(error->type));
    h.sender().queue(control(1, true));
    scan.finish(300000);
  }
}
