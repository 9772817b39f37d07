// Core wrapper tests at the top

#include <algorithm>
#include <memory>

#include "cpn_harness.h"
#include "lbist_util.h"
#include "top_util.h"
#include "wrap_util.h"

using namespace cpn;
using namespace cpn::wrap_test;

namespace {

// Every wrapped node under one instruction, each with its own capture window
std::vector<HostPlan> every_wrapped(Harness& h, const WrapSession& wrap, int instruction, int internal,
                                    int min_capture, int max_capture) {
  std::vector<HostPlan> plans;
  for (int k : wrap.nodes) {
    HostPlan plan;
    plan.node = k;
    plan.instruction = instruction;
    plan.internal = internal;
    plan.capture = min_capture + static_cast<int>(h.random(max_capture - min_capture + 1));
    plan.ce_mask = static_cast<uint32_t>(h.random(1ull << 32)) | 1u;
    plans.push_back(plan);
  }
  return plans;
}

HostPlan host(int node, int instruction, int internal, int capture, bool active = true) {
  HostPlan plan;
  plan.node = node;
  plan.instruction = instruction;
  plan.internal = internal;
  plan.capture = capture;
  plan.active = active;
  return plan;
}

// Logic BIST run of the hosts given with the model's signatures, checked entry by entry
bool lbist_checked(Harness& h, const std::vector<int>& hosts, int patterns, int length, int capture,
                   const char* what) {
  h.sender().flush(200000);
  LbistRequest request = lbist_request(h, patterns, hosts);
  const std::vector<uint32_t> signatures = lbist_test::model_signatures(h, request);
  h.send_lbist(request);
  auto result = h.wait_lbist_result(40000 + 4 * lbist_run_cycles(patterns, length, capture));
  const bool ok = lbist_test::check_complete(h, result, request, signatures, what);
  if (result)
    for (const LbistEntry& entry : result->entries) h.info("  %s", entry.describe().c_str());
  return ok;
}

// Values a wrapped node's neighbours take from its outputs: inputs 0 to 4 of the next
// wrapped node and inputs 5 to 7 of the one before (of the last for w_0)
struct HeldWatch {
  int node = 0;
  int down = -1;
  int up = -1;
  uint32_t held = 0;
  uint64_t cycles = 0;
  uint64_t wrong = 0;
  uint64_t input_changes = 0;
  uint32_t last_input = 0;
};

std::shared_ptr<Monitor> watch_held(Harness& h, const WrapSession& wrap, std::shared_ptr<HeldWatch> watch) {
  const auto& nodes = wrap.nodes;
  const int j = static_cast<int>(std::find(nodes.begin(), nodes.end(), watch->node) - nodes.begin());
  const int m = static_cast<int>(nodes.size());
  watch->down = j + 1 < m ? nodes[j + 1] : -1;
  watch->up = j > 0 ? nodes[j - 1] : nodes[m - 1];
  return add_monitor(h, [&h, watch] {
    const FuncSample self = func_sample(h, watch->node);
    bool ok = self.func_out == watch->held;
    if (watch->down >= 0) ok &= (func_sample(h, watch->down).func_in & 0x1F) == (watch->held & 0x1F);
    ok &= ((func_sample(h, watch->up).func_in >> DRIVEN_INPUTS) & 0x7) == (watch->held & 0x7);
    if (!ok && watch->wrong++ < 4)
      h.fail("node %d drives %02x where %02x is held, or a neighbour sees another value", watch->node,
             self.func_out, watch->held);
    if (watch->cycles > 0 && self.func_in != watch->last_input) ++watch->input_changes;
    watch->last_input = self.func_in;
    ++watch->cycles;
  });
}

// Transparency of wrapped nodes: func_out is the core function of func_in and the core
// state that held before the edge
struct Transparency {
  std::vector<int> nodes;
  std::vector<uint32_t> state;
  uint64_t cycles = 0;
  uint64_t wrong = 0;
  uint64_t state_changes = 0;
};

std::shared_ptr<Monitor> watch_transparent(Harness& h, std::shared_ptr<Transparency> watch) {
  return add_monitor(h, [&h, watch] {
    if (watch->state.empty()) {
      for (int k : watch->nodes) watch->state.push_back(h.scan().core_state(k));
      return;
    }
    for (size_t i = 0; i < watch->nodes.size(); ++i) {
      const int k = watch->nodes[i];
      const FuncSample sample = func_sample(h, k);
      const uint32_t want = core_function(sample.func_in, watch->state[i]);
      if (sample.func_out != want && watch->wrong++ < 4)
        h.fail("node %d in cycle %llu: func_out %02x, func_in %02x with core state %02x gives %02x", k,
               static_cast<unsigned long long>(h.cycle()), sample.func_out, sample.func_in,
               watch->state[i], want);
      const uint32_t next = h.scan().core_state(k);
      if (next != watch->state[i]) ++watch->state_changes;
      watch->state[i] = next;
    }
    ++watch->cycles;
  });
}

}  // namespace

// W1: EXTEST between wrapped cores, serial and parallel. The interconnect runs downstream
// and upstream with the first and last wrapped node among them. The fault-free run passes,
// and a stuck-at and a wired-AND bridge each give the failing shifts the model predicts,
// only where the faulted nets' input cells leave their wrappers.
CPN_WRAP_TEST(wrap_w1_extest) {
  WrapSession wrap(h);
  const std::vector<int>& nodes = wrap.nodes;
  const int m = static_cast<int>(nodes.size());
  const int patterns = h.cfg().num_nodes > 8 ? 6 : 10;
  wrap.set_driver(0x0B);

  InterconnectFault stuck;
  stuck.kind = h.random(2) ? InterconnectFault::STUCK_1 : InterconnectFault::STUCK_0;
  stuck.node = wrap.last();
  stuck.bit = static_cast<int>(h.random(UPSTREAM_INPUTS));
  InterconnectFault bridge;
  bridge.kind = InterconnectFault::BRIDGE;
  bridge.node = wrap.first();
  bridge.bit = static_cast<int>(h.random(UPSTREAM_INPUTS));
  bridge.other_node = nodes[m / 2];
  bridge.other_bit = static_cast<int>(h.random(DRIVEN_INPUTS));
  const std::vector<std::pair<const char*, std::vector<InterconnectFault>>> runs = {
      {"fault-free", {}}, {"stuck-at", {stuck}}, {"bridge", {bridge}}};

  std::vector<InterconnectFault> faults_before;
  for (const bool serial : {true, false}) {
    const int instruction = serial ? WS_EXTEST : WP_EXTEST;
    h.info("%s on nodes %d to %d (%d wrapped)", op_name(instruction), wrap.first(), wrap.last(), m);

    // Load every boundary cell in one pattern with the compare off before the first
    // compare, because the WBR shift stage is not reset and its first unload is unknown
    if (serial) {
      std::vector<HostPlan> loading = every_wrapped(h, wrap, instruction, 4, 2, 5);
      for (HostPlan& plan : loading) plan.compare = false;
      wrap.configure(loading, true);
      h.sender().flush(200000);
      h.check(wrap.run(1), "%s: the loading pattern did not finish as the model predicts", op_name(instruction));
    }

    wrap.configure(every_wrapped(h, wrap, instruction, 4, 2, 5), true);
    h.sender().flush(200000);
    for (const auto& [name, faults] : runs) {
      const std::string what = std::string(op_name(instruction)) + " " + name;
      if (!faults.empty()) h.info("%s: %s", what.c_str(), fault_text(faults[0]).c_str());
      set_faults(h, faults);
      h.scan().reset_counters();
      const uint32_t first_pattern = h.scan().patterns_sent();
      if (!h.check(wrap.run(patterns), "%s: the patterns did not finish as the model predicts", what.c_str()))
        break;
      const std::vector<FailingShift> failing = wrap.failing();
      const size_t own =
          check_fault_shifts(h, nodes, failing, faults, faults_before, first_pattern, serial, what.c_str());
      h.info("%s: %zu failing shifts predicted and logged, %zu after the first pattern, %llu FAIL_LOG packets",
             what.c_str(), failing.size(), own, static_cast<unsigned long long>(h.scan().fail_logs_seen()));
      if (faults.empty())
        h.check(own == 0, "%s: %zu failing shifts without a fault", what.c_str(), own);
      else
        h.check(own > 0, "%s: the fault was not found in %d patterns", what.c_str(), patterns);
      wrap.check_registers(what.c_str());
      wrap.clear_sticky();
      faults_before = faults;
    }
    set_faults(h, {});
  }
  wrap.check_registers("end");
}

// W2: WS_INTEST and WP_INTEST on cores with state. Each pair of patterns runs back to back
// with different stimulus, and the responses are the model's, which takes the core's
// inputs from each pattern's own update.
CPN_WRAP_TEST(wrap_w2_intest) {
  WrapSession wrap(h);
  wrap.set_driver(static_cast<uint32_t>(h.random(32)));
  for (const int instruction : {WS_INTEST, WP_INTEST}) {
    for (const int capture : {2, 5}) {
      h.info("%s with C = %d", op_name(instruction), capture);
      std::vector<HostPlan> plans = every_wrapped(h, wrap, instruction, 9, capture, capture);
      if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, 9, 3));
      wrap.configure(plans);
      h.scan().reset_counters();
      wrap.run(2);
      h.check(wrap.failing().empty(), "%s, C = %d: %zu failing shifts in two fault-free patterns",
              op_name(instruction), capture, wrap.failing().size());
      std::vector<std::vector<uint8_t>> first_update;
      for (int k : wrap.nodes) first_update.push_back(h.scan().wrapper(k).update);

      h.info("two more patterns with expect bits flipped at random");
      h.scan().reset_counters();
      wrap.run(2, 0.05);
      int moved = 0;
      for (size_t i = 0; i < wrap.nodes.size(); ++i)
        moved += h.scan().wrapper(wrap.nodes[i]).update != first_update[i];
      h.check(moved > 0, "%s: no wrapper took new stimulus in its update stage", op_name(instruction));
      h.info("%zu failing shifts predicted and logged, %llu windows", wrap.failing().size(),
             static_cast<unsigned long long>(h.scan().windows_seen()));
    }
  }
  wrap.check_registers("end");
}

// W3: a test instruction with C = 1 is refused without a configuration change or a WIR
// load, for every test instruction; C = 2 is taken, and so is C = 1 under the functional
// instructions
CPN_WRAP_TEST(wrap_w3_capture_one) {
  WrapSession wrap(h);
  const int internal = 6;
  std::vector<HostPlan> base;
  for (int k : wrap.nodes) base.push_back(host(k, WS_BYPASS, internal, 1 + static_cast<int>(h.random(4))));
  if (wrap.bare >= 0) base.push_back(host(wrap.bare, WS_BYPASS, internal, 2));
  wrap.configure(base, true);
  wrap.run(1);

  for (size_t i = 0; i < TEST_INSTRUCTIONS.size(); ++i) {
    std::vector<HostPlan> plans = base;
    plans[i % wrap.nodes.size()].instruction = TEST_INSTRUCTIONS[i];
    plans[i % wrap.nodes.size()].capture = 1;
    int frames = 0, frame_bits = 0;
    auto list = wrap.records(plans, &frames, &frame_bits);
    char what[80];
    snprintf(what, sizeof what, "W3: %s with C = 1 at node %d", op_name(TEST_INSTRUCTIONS[i]),
             plans[i % wrap.nodes.size()].node);
    wrap.expect_refused(frames, frame_bits, list, what);
  }
  h.info("the configuration in force still runs");
  h.scan().reset_counters();
  wrap.run(1);
  h.check(wrap.failing().empty(), "%zu failing shifts after the refusals", wrap.failing().size());

  h.info("C = 2 under a serial and a parallel instruction, C = 1 under WS_SAFE and WS_CLAMP");
  const uint64_t loads = h.scan().wir_loads_seen();
  std::vector<HostPlan> taken = base;
  taken[0].instruction = WS_EXTEST;
  taken[0].capture = 2;
  taken[1].instruction = WP_INTEST;
  taken[1].capture = 2;
  taken[2].instruction = WS_SAFE;
  taken[2].capture = 1;
  wrap.configure(taken, true);
  h.scan().reset_counters();
  wrap.run(2);
  h.check(wrap.failing().empty(), "%zu failing shifts with C = 2", wrap.failing().size());
  h.check(h.scan().wir_loads_seen() == loads + 3, "%llu WIR loads for three instruction changes",
          static_cast<unsigned long long>(h.scan().wir_loads_seen() - loads));
  taken[2].instruction = WS_CLAMP;
  wrap.configure(taken, true);
  wrap.run(1);
  wrap.check_registers("end");
}

// W4: logic BIST under WS_SAFE and, after WS_PRELOAD, under WS_CLAMP while the driver on
// the host's inputs toggles every cycle. The signature is the model's, which holds the
// core's inputs, and the neighbours see only the held outputs.
CPN_WRAP_TEST(wrap_w4_lbist_held) {
  WrapSession wrap(h);
  const int node = wrap.first();
  const int length = 12;
  const int capture = 3;
  const int patterns = 20;
  std::vector<HostPlan> plans;
  for (int k : wrap.nodes) plans.push_back(host(k, WS_BYPASS, length, capture, false));

  h.info("WS_SAFE at node %d", node);
  plans[0] = host(node, WS_SAFE, length, capture);
  wrap.configure(plans, true);
  wrap.settle();
  wrap.toggle_driver();
  auto watch = std::make_shared<HeldWatch>();
  watch->node = node;
  watch->held = SAFE_OUTPUTS;
  auto monitor = watch_held(h, wrap, watch);
  monitor->enabled = true;
  lbist_checked(h, {node}, patterns, length, capture, "W4 under WS_SAFE");
  monitor->enabled = false;
  h.info("%llu cycles watched, node %d's inputs changed in %llu", static_cast<unsigned long long>(watch->cycles),
         node, static_cast<unsigned long long>(watch->input_changes));
  h.check(watch->wrong == 0, "neighbours of node %d saw other values than the safe ones in %llu cycles", node,
          static_cast<unsigned long long>(watch->wrong));
  h.check(watch->input_changes * 2 > watch->cycles, "the driver did not toggle node %d's inputs", node);

  h.info("WS_PRELOAD loads the update stage, then WS_CLAMP");
  wrap.sync();
  wrap.set_driver(static_cast<uint32_t>(h.random(32)));
  plans[0] = host(node, WS_PRELOAD, length, 2);
  wrap.configure(plans, true);
  h.scan().reset_counters();
  wrap.run(1);
  h.check(wrap.failing().empty(), "%zu failing shifts in the preload pattern", wrap.failing().size());
  const uint32_t clamped = h.scan().wrapper(node).update_outputs();
  plans[0] = host(node, WS_CLAMP, length, capture);
  wrap.configure(plans, true);
  wrap.settle();
  wrap.toggle_driver();
  watch->held = clamped;
  watch->cycles = watch->wrong = watch->input_changes = 0;
  monitor->enabled = true;
  lbist_checked(h, {node}, patterns, length, capture, "W4 under WS_CLAMP");
  monitor->enabled = false;
  h.check(watch->wrong == 0, "neighbours of node %d saw other values than the clamped %02x in %llu cycles", node,
          clamped, static_cast<unsigned long long>(watch->wrong));
  h.check(watch->input_changes * 2 > watch->cycles, "the driver did not toggle node %d's inputs", node);
  wrap.set_driver(0);
  wrap.check_registers("end");
}

// W5: rst_n in the middle of a pattern under test instructions puts every wrapper back in
// WS_BYPASS on its functional connections, and a CONFIG and pattern from the first cycle
// after run. Then an upset of one WIR copy under WS_CLAMP is outvoted with no output change.
CPN_WRAP_TEST(wrap_w5_reset_upset) {
  WrapSession wrap(h);
  h.set_ingress_valid_probability(1.0);
  wrap.set_driver(0x0D);
  std::vector<HostPlan> plans = {host(wrap.nodes[0], WP_INTEST, 10, 3), host(wrap.nodes[1], WS_EXTEST, 10, 2),
                                 host(wrap.nodes[2], WS_INTEST, 10, 4)};
  if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, 10, 2));
  wrap.configure(plans, true);
  h.sender().flush(100000);
  wrap.scan.add_patterns(12, 0.02, 0.0);
  wrap.scan.send_stream(0);
  const uint64_t shifts = h.scan().shifts_seen();
  h.wait_until([&] { return h.scan().shifts_seen() > shifts + 40; }, 100000, "shifts of the patterns");
  h.cycles(h.random(12));

  h.info("rst_n in cycle %llu, in the middle of the patterns", static_cast<unsigned long long>(h.cycle()));
  auto transparency = std::make_shared<Transparency>();
  transparency->nodes = wrap.nodes;
  auto monitor = watch_transparent(h, transparency);
  h.set_rst_n(false);
  h.cycles(1);
  monitor->enabled = true;
  h.cycles(3);
  h.sender().restart(0);
  wrap.scan.resync();
  wrap.sync();
  wrap.forget_loads();
  h.set_rst_n(true);
  for (int k : wrap.nodes)
    h.check(h.scan().wrapper(k).decoded() == WS_BYPASS, "model wrapper of node %d not in WS_BYPASS after rst_n",
            k);

  h.info("CONFIG and patterns from the first cycle after the release");
  const size_t first_record = h.records().size();
  const uint64_t release = h.cycle();
  plans[0].instruction = WS_EXTEST;
  plans[1].instruction = WP_INTEST;
  wrap.configure(plans);
  wrap.scan.add_patterns(2, 0.0, 0.0);
  wrap.scan.send_stream(0);
  h.cycles(8);
  monitor->enabled = false;
  h.check(transparency->wrong == 0 && transparency->cycles >= 8,
          "functional connections after rst_n: %llu wrong of %llu cycles watched",
          static_cast<unsigned long long>(transparency->wrong), static_cast<unsigned long long>(transparency->cycles));
  h.scan().reset_counters();
  wrap.scan.finish(200000);
  if (h.records().size() > first_record)
    h.info("first word after the release taken in cycle %llu, release in cycle %llu",
           static_cast<unsigned long long>(h.records()[first_record].first_cycle),
           static_cast<unsigned long long>(release));
  h.check(wrap.failing().empty(), "%zu failing shifts in the patterns after rst_n", wrap.failing().size());
  wrap.check_registers("after rst_n");

  const int target = wrap.nodes[1];
  h.info("WS_CLAMP at node %d and one upset in each WIR copy", target);
  std::vector<HostPlan> held;
  for (int k : wrap.nodes) held.push_back(host(k, k == target ? WS_CLAMP : WS_BYPASS, 10, 2, k == target));
  wrap.configure(held, true);
  wrap.settle();
  auto watch = std::make_shared<HeldWatch>();
  watch->node = target;
  watch->held = h.scan().wrapper(target).update_outputs();
  auto held_monitor = watch_held(h, wrap, watch);
  held_monitor->enabled = true;
  int upsets = 0;
  for (int copy = 0; copy < 3; ++copy) {
    h.watch_voted(VOTED_WIR, target);
    h.cycles(2 + h.random(8));
    if (!h.start_upset(copy, static_cast<int>(h.random(WIR_BITS)))) break;
    if (!h.wait_until([&h] { return !h.upset_busy(); }, 100, "the WIR upset check")) break;
    ++upsets;
  }
  h.watch_voted(VOTED_NONE, 0);
  h.cycles(10);
  held_monitor->enabled = false;
  h.check(upsets == 3 && h.upsets_checked() >= 3, "%d WIR upsets made, %llu checked", upsets,
          static_cast<unsigned long long>(h.upsets_checked()));
  h.check(watch->wrong == 0, "node %d's outputs moved during the WIR upsets (%llu cycles)", target,
          static_cast<unsigned long long>(watch->wrong));

  h.info("the next load reads WS_CLAMP back");
  held[1].instruction = WS_SAFE;
  wrap.configure(held, true);
  wrap.settle();
  wrap.check_registers("after the upsets");
  h.check(h.scan().wrapper_error() == 0, "the model flags a wrapper error after outvoted upsets");
}

// W6: two instruction-changing CONFIGs back to back, then patterns; and an LBIST right
// behind a CONFIG that changes instructions
CPN_WRAP_TEST(wrap_w6_back_to_back) {
  WrapSession wrap(h);
  const int internal = 8;
  wrap.set_driver(0x16);
  auto plans_of = [&](int a, int b, int c) {
    std::vector<HostPlan> plans = {host(wrap.nodes[0], a, internal, 2 + static_cast<int>(h.random(3))),
                                   host(wrap.nodes[1], b, internal, 2 + static_cast<int>(h.random(3))),
                                   host(wrap.nodes[2], c, internal, 2 + static_cast<int>(h.random(3)))};
    if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, internal, 3));
    return plans;
  };

  h.info("two CONFIGs back to back, each changing every wrapped node's instruction");
  const uint64_t loads = h.scan().wir_loads_seen();
  wrap.configure(plans_of(WS_EXTEST, WP_INTEST, WS_SAFE));
  wrap.configure(plans_of(WP_EXTEST, WS_INTEST, WS_CLAMP));
  h.scan().reset_counters();
  wrap.run(3);
  h.check(h.scan().wir_loads_seen() == loads + 6, "%llu WIR loads for two CONFIGs of three changes",
          static_cast<unsigned long long>(h.scan().wir_loads_seen() - loads));
  h.check(wrap.failing().empty(), "%zu failing shifts after the back-to-back CONFIGs", wrap.failing().size());
  wrap.check_registers("back-to-back CONFIGs");

  h.info("LBIST right behind a CONFIG that changes every instruction");
  const int patterns = 8;
  const int capture = 3;
  std::vector<HostPlan> plans = plans_of(WS_CLAMP, WP_INTEST, WS_SAFE);
  for (HostPlan& plan : plans) plan.capture = capture;
  int frames = 0, frame_bits = 0;
  auto list = wrap.records(plans, &frames, &frame_bits);
  wrap.expect_loads(list);
  wrap.scan.configure(frames, frame_bits, list, true, false);
  std::vector<int> hosts;
  for (const auto& entry : list) hosts.push_back(entry.first);
  LbistRequest request = lbist_request(h, patterns, hosts);
  std::sort(request.hosts.begin(), request.hosts.end(),
            [](const LbistHostRequest& a, const LbistHostRequest& b) { return a.host < b.host; });
  std::vector<uint32_t> signatures;
  for (LbistHostRequest& entry : request.hosts) {
    const auto record = std::find_if(list.begin(), list.end(), [&](const auto& r) { return r.first == entry.host; });
    entry.expected = h.scan().lbist_signature(entry.host, record->second, patterns, entry.seed, entry.misr_mask);
    signatures.push_back(*entry.expected);
  }
  const uint64_t before = h.scan().wir_loads_seen();
  h.send_lbist(request);
  const int longest = std::max(internal, WBR_CHAIN_CELLS[0]);
  auto result = h.wait_lbist_result(40000 + 4 * lbist_run_cycles(patterns, longest, capture));
  lbist_test::check_complete(h, result, request, signatures, "W6 LBIST behind a CONFIG");
  h.check(h.scan().wir_loads_seen() == before + 3, "%llu WIR loads for the CONFIG before the LBIST",
          static_cast<unsigned long long>(h.scan().wir_loads_seen() - before));
  wrap.check_registers("end");
}

// WS_PRELOAD loads the boundary while the core stays on its functional connections, and
// WS_CLAMP then holds the preloaded values while other hosts stream
CPN_WRAP_TEST(wrap_preload_clamp) {
  WrapSession wrap(h);
  const int target = wrap.nodes[1];
  const int internal = 7;
  auto transparency = std::make_shared<Transparency>();
  transparency->nodes = {target};
  auto monitor = watch_transparent(h, transparency);

  h.info("WS_PRELOAD at node %d, functional paths watched", target);
  std::vector<HostPlan> plans;
  for (int k : wrap.nodes) plans.push_back(host(k, k == target ? WS_PRELOAD : WS_BYPASS, internal, 2));
  if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, internal, 2));
  wrap.configure(plans, true);
  wrap.settle();
  wrap.toggle_driver();
  monitor->enabled = true;
  h.scan().reset_counters();
  wrap.run(3);
  monitor->enabled = false;
  h.check(transparency->wrong == 0, "node %d was not transparent under WS_PRELOAD", target);
  h.check(wrap.failing().empty(), "%zu failing shifts under WS_PRELOAD", wrap.failing().size());
  const uint32_t outputs = h.scan().wrapper(target).update_outputs();
  const uint32_t inputs = h.scan().wrapper(target).update_inputs();
  h.info("update stage after the preload: inputs %02x, outputs %02x", inputs, outputs);

  h.info("WS_CLAMP at node %d while the other hosts stream", target);
  for (HostPlan& plan : plans) {
    if (plan.node == target) plan.instruction = WS_CLAMP;
    else if (wrap.wrapped(plan.node)) plan.instruction = plan.node == wrap.first() ? WP_INTEST : WS_INTEST;
  }
  wrap.configure(plans, true);
  wrap.settle();
  h.check(h.scan().predicted_core_in(target) == inputs, "model core inputs %02x under WS_CLAMP, preloaded %02x",
          h.scan().predicted_core_in(target), inputs);
  auto watch = std::make_shared<HeldWatch>();
  watch->node = target;
  watch->held = outputs;
  auto held_monitor = watch_held(h, wrap, watch);
  held_monitor->enabled = true;
  h.scan().reset_counters();
  wrap.run(3, 0.02);
  held_monitor->enabled = false;
  h.check(watch->wrong == 0 && watch->cycles > 0, "node %d did not hold %02x under WS_CLAMP (%llu of %llu cycles)",
          target, outputs, static_cast<unsigned long long>(watch->wrong),
          static_cast<unsigned long long>(watch->cycles));
  wrap.set_driver(0);
  wrap.check_registers("end");
}

// WS_BYPASS at a wrapped node that streams its internal chains is transparent cycle by
// cycle while the other hosts stream under test instructions
CPN_WRAP_TEST(wrap_bypass_transparent) {
  WrapSession wrap(h);
  const int target = wrap.first();
  auto transparency = std::make_shared<Transparency>();
  transparency->nodes = {target};
  auto monitor = watch_transparent(h, transparency);
  auto drive = add_monitor(h, [&h] { h.set_driver(static_cast<uint32_t>(h.random(32)), false); });

  std::vector<HostPlan> plans = {host(wrap.nodes[0], WS_BYPASS, 11, 1), host(wrap.nodes[1], WP_INTEST, 9, 3),
                                 host(wrap.nodes[2], WS_INTEST, 9, 2)};
  plans[0].ce_mask = static_cast<uint32_t>(h.random(1ull << 32)) | 1u;
  if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, 12, 4));
  wrap.configure(plans, true);
  wrap.settle();
  drive->enabled = true;
  monitor->enabled = true;
  h.scan().reset_counters();
  wrap.run(4, 0.02);
  monitor->enabled = false;
  drive->enabled = false;
  wrap.set_driver(0);
  h.info("%llu cycles watched, core state of node %d changed in %llu", static_cast<unsigned long long>(transparency->cycles),
         target, static_cast<unsigned long long>(transparency->state_changes));
  h.check(transparency->wrong == 0, "node %d under WS_BYPASS was not transparent in %llu cycles", target,
          static_cast<unsigned long long>(transparency->wrong));
  h.check(transparency->state_changes > 10, "node %d's core state changed in only %llu cycles", target,
          static_cast<unsigned long long>(transparency->state_changes));
  wrap.check_registers("end");
}

// A wrapped host switched between serial and parallel instructions between patterns, with
// a bare host in every pattern
CPN_WRAP_TEST(wrap_switch_serial_parallel) {
  WrapSession wrap(h);
  wrap.set_driver(static_cast<uint32_t>(h.random(32)));
  const int rounds[][3] = {{WS_INTEST, WP_INTEST, WS_EXTEST},
                           {WP_INTEST, WS_INTEST, WP_EXTEST},
                           {WS_EXTEST, WP_EXTEST, WS_INTEST},
                           {WP_EXTEST, WS_PRELOAD, WP_INTEST},
                           {WS_INTEST, WP_INTEST, WS_EXTEST}};
  int previous[3] = {WS_BYPASS, WS_BYPASS, WS_BYPASS};
  uint64_t changes = 0;
  const uint64_t loads = h.scan().wir_loads_seen();
  for (const auto& round : rounds) {
    std::vector<HostPlan> plans;
    for (int i = 0; i < 3; ++i) {
      plans.push_back(host(wrap.nodes[i], round[i], 5 + static_cast<int>(h.random(6)),
                           2 + static_cast<int>(h.random(4))));
      changes += round[i] != previous[i];
      previous[i] = round[i];
    }
    if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, 6, 2));
    h.info("round: %s, %s, %s", op_name(round[0]), op_name(round[1]), op_name(round[2]));
    wrap.configure(plans);
    wrap.run(2, 0.03);
  }
  h.check(h.scan().wir_loads_seen() == loads + changes, "%llu WIR loads for %llu instruction changes",
          static_cast<unsigned long long>(h.scan().wir_loads_seen() - loads),
          static_cast<unsigned long long>(changes));
  wrap.check_registers("end");
}

// Wrapped hosts under a parallel, a serial and a functional instruction and a bare host in
// one pattern, with C = 1 at the functional one
CPN_WRAP_TEST(wrap_mixed_hosts) {
  WrapSession wrap(h);
  wrap.set_driver(0x09);
  std::vector<HostPlan> plans = {host(wrap.nodes[0], WP_INTEST, 6, 2), host(wrap.nodes[1], WS_EXTEST, 6, 3),
                                 host(wrap.nodes[2], WS_BYPASS, 11, 1)};
  if (wrap.bare >= 0) {
    HostPlan bare = host(wrap.bare, WS_BYPASS, 9, 5);
    bare.ce_mask = static_cast<uint32_t>(h.random(1ull << 32));
    plans.push_back(bare);
  }
  wrap.configure(plans, true);
  h.scan().reset_counters();
  wrap.run(4, 0.03);
  std::set<int> failing_hosts;
  for (const FailingShift& shift : wrap.failing()) failing_hosts.insert(shift.node);
  h.info("%zu failing shifts predicted and logged at %zu hosts, %llu windows", wrap.failing().size(),
         failing_hosts.size(), static_cast<unsigned long long>(h.scan().windows_seen()));
  h.check(failing_hosts.size() >= 2, "mismatches at only %zu hosts", failing_hosts.size());

  h.info("the same hosts with the instructions rotated");
  plans[0].instruction = WS_BYPASS;
  plans[1].instruction = WP_EXTEST;
  plans[2].instruction = WS_INTEST;
  plans[2].capture = 2;
  wrap.configure(plans, true);
  wrap.run(3, 0.03);
  wrap.check_registers("end");
}

// Compressed streaming under WP_INTEST, with the WBR chains among the compressed channels,
// beside a compressed functional host and an uncompressed bare one
CPN_WRAP_TEST(wrap_compressed_intest) {
  WrapSession wrap(h);
  wrap.set_driver(0x12);
  for (const int inputs : {4, 8, 1}) {
    std::vector<HostPlan> plans = {host(wrap.nodes[0], WP_INTEST, 10, 3), host(wrap.nodes[1], WS_BYPASS, 8, 2),
                                   host(wrap.nodes[2], WP_INTEST, 6, 2)};
    plans[0].compressed = plans[2].compressed = plans[1].compressed = true;
    plans[0].inputs = inputs;
    plans[1].inputs = 2;
    plans[2].inputs = inputs == 8 ? 1 : 8;
    if (wrap.bare >= 0) plans.push_back(host(wrap.bare, WS_BYPASS, 7, 2));
    h.info("compressed WP_INTEST with d = %d and %d", plans[0].inputs, plans[2].inputs);
    wrap.configure(plans, true);
    h.scan().reset_counters();
    wrap.run(3, 0.02);
    h.info("%zu failing shifts predicted and logged", wrap.failing().size());
  }
  wrap.check_registers("end");
}

// Refusals: an unlisted opcode (also in a record past the last node), a serial instruction
// with w = 2 or with compression, and an LBIST naming a host under a serial instruction
CPN_WRAP_TEST(wrap_refusals) {
  WrapSession wrap(h);
  const int internal = 6;
  std::vector<HostPlan> base = {host(wrap.nodes[0], WP_INTEST, internal, 2), host(wrap.nodes[1], WS_BYPASS, internal, 2),
                                host(wrap.nodes[2], WS_SAFE, internal, 2)};
  if (wrap.bare >= 0) base.push_back(host(wrap.bare, WS_BYPASS, internal, 2));
  wrap.configure(base, true);
  wrap.run(1);

  int frames = 0, frame_bits = 0;
  {
    std::vector<HostPlan> plans = base;
    plans[1].instruction = 8 + static_cast<int>(h.random(8));
    auto list = wrap.records(plans, &frames, &frame_bits);
    char what[64];
    snprintf(what, sizeof what, "opcode %d at node %d", plans[1].instruction, plans[1].node);
    wrap.expect_refused(frames, frame_bits, list, what);
  }
  if (h.cfg().num_nodes < MAX_NODES) {
    auto list = wrap.records(base, &frames, &frame_bits);
    NodeConfig past = list[0].second;
    past.instruction = 15;
    list.push_back({h.cfg().num_nodes + static_cast<int>(h.random(MAX_NODES - h.cfg().num_nodes)), past});
    wrap.expect_refused(frames, frame_bits, list, "opcode 15 in a record past the last node");
  }
  {
    auto list = wrap.records(base, &frames, &frame_bits);
    NodeConfig& wide = list[2].second;
    wide.instruction = WS_EXTEST;
    wide.channels = 2;
    wide.length = WBR_CELLS;
    frames = std::max(frames, WBR_CELLS);
    frame_bits = std::max(frame_bits, wide.slot_offset + wide.slot_bits());
    wrap.expect_refused(frames, frame_bits, list, "WS_EXTEST with w = 2");
  }
  {
    auto list = wrap.records(base, &frames, &frame_bits);
    NodeConfig& packed = list[0].second;
    packed.instruction = WS_INTEST;
    packed.channels = 1;
    packed.length = WBR_CELLS;
    packed.compressed = true;
    packed.inputs = 1;
    frames = std::max(frames, WBR_CELLS + packed.warmup());
    wrap.expect_refused(frames, frame_bits, list, "compressed WS_INTEST");
  }
  h.info("the configuration in force still runs");
  h.scan().reset_counters();
  wrap.run(1);
  h.check(wrap.failing().empty(), "%zu failing shifts after the refusals", wrap.failing().size());

  h.info("LBIST naming a host under WS_INTEST");
  std::vector<HostPlan> serial = base;
  serial[1].instruction = WS_INTEST;
  wrap.configure(serial, true);
  h.sender().flush(100000);
  wrap.scan.finish(100000);
  LbistRequest refused = lbist_request(h, 4, {wrap.nodes[0], wrap.nodes[1]});
  for (LbistHostRequest& entry : refused.hosts) entry.expected = 0;
  const uint32_t seq = h.send_lbist(refused);
  check_refusal(h, port_error(h, seq, 50000), PKT_LBIST, false, "LBIST naming a host under WS_INTEST");
  lbist_checked(h, {wrap.nodes[0]}, 4, std::max(internal, WBR_CHAIN_CELLS[0]), 2,
                "LBIST of the WP_INTEST host beside it");
  wrap.check_registers("end");
}

// A readback that differs from the instruction last loaded: the bare node, whose wso is
// tied low, always reads back WS_BYPASS, so its second instruction change sets its host's
// flag, WRAP_ERR_LO and STATUS.WRAPPER_ERROR. The new instruction of every other host
// still takes effect, and a sticky-fail clear clears the flags.
CPN_WRAP_TEST(wrap_readback_error) {
  WrapSession wrap(h);
  if (!h.check(wrap.bare >= 0, "no bare node in this configuration")) return;
  const int internal = 6;
  const int bare = wrap.bare;
  wrap.set_driver(0x05);
  auto plans_of = [&](int bare_instruction, int wrapped_instruction) {
    std::vector<HostPlan> plans;
    for (int k : wrap.nodes) plans.push_back(host(k, wrapped_instruction, internal, 2));
    plans.push_back(host(bare, bare_instruction, internal, 2, false));
    return plans;
  };

  h.info("WS_EXTEST at the bare node %d reads back WS_BYPASS, which it loaded last", bare);
  wrap.configure(plans_of(WS_EXTEST, WP_INTEST), true);
  wrap.settle();
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after the first load",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.check_registers("first load");

  h.info("WS_SAFE at node %d reads back WS_BYPASS where WS_EXTEST was loaded", bare);
  wrap.configure(plans_of(WS_SAFE, WS_INTEST), true);
  wrap.settle();
  h.check(h.scan().wrapper_error() == 1ull << bare, "model flags %016llx, expected host %d from the readback",
          static_cast<unsigned long long>(h.scan().wrapper_error()), bare);
  wrap.check_registers("after the readback mismatch");
  h.scan().reset_counters();
  wrap.run(2);
  h.check(wrap.failing().empty(), "%zu failing shifts under the WS_INTEST loaded beside the mismatch",
          wrap.failing().size());

  h.info("sticky-fail clear");
  wrap.clear_sticky();
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after the clear",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.check_registers("after the clear");

  h.info("a mismatch again, then a load that reads back what was loaded");
  wrap.configure(plans_of(WS_CLAMP, WP_EXTEST), true);
  wrap.settle();
  wrap.check_registers("second mismatch");
  h.check(h.scan().wrapper_error() == 1ull << bare, "model flags %016llx after the second mismatch",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.clear_sticky();
  wrap.configure(plans_of(WS_CLAMP, WS_EXTEST), true);
  wrap.configure(plans_of(WS_CLAMP, WS_BYPASS), true);
  wrap.settle();
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after loads at the wrapped nodes only",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.check_registers("after clean loads");
}

// A wrapper left in another instruction: the testbench forces all three WIR copies of one
// wrapped node to WS_SAFE, and the next CONFIG that changes the node's instruction reads
// back WS_SAFE where WP_INTEST was loaded. The host's flag, WRAP_ERR_LO and
// STATUS.WRAPPER_ERROR are set, the new instruction takes effect, and a sticky-fail clear
// clears the flags.
CPN_WRAP_TEST(wrap_readback_forced) {
  WrapSession wrap(h);
  const int internal = 6;
  const int node = wrap.last();
  wrap.set_driver(0x0B);
  auto plans_of = [&](int node_instruction) {
    std::vector<HostPlan> plans;
    for (int k : wrap.nodes) plans.push_back(host(k, k == node ? node_instruction : WP_INTEST, internal, 2));
    return plans;
  };

  h.info("load WP_INTEST at every wrapped node");
  wrap.configure(plans_of(WP_INTEST), true);
  wrap.settle();
  wrap.check_registers("first load");
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after the first load",
          static_cast<unsigned long long>(h.scan().wrapper_error()));

  h.info("force the WIR copies of node %d to WS_SAFE", node);
  h.check(h.force_wir(node, WS_SAFE), "the harness refused the WIR force at node %d", node);
  h.cycles(8);
  wrap.check_registers("after the force");

  h.info("change node %d to WS_INTEST, reading back WS_SAFE", node);
  wrap.configure(plans_of(WS_INTEST), true);
  wrap.settle();
  h.check(h.scan().wrapper_error() == 1ull << node, "model flags %016llx, expected host %d from the readback",
          static_cast<unsigned long long>(h.scan().wrapper_error()), node);
  h.check(h.scan().wrapper(node).wir == WS_INTEST && h.scan().pin_wrapper(node).wir == WS_INTEST,
          "node %d holds opcode %d (pins %d) after loading WS_INTEST", node, h.scan().wrapper(node).wir,
          h.scan().pin_wrapper(node).wir);
  wrap.check_registers("after the readback mismatch");
  h.scan().reset_counters();
  wrap.run(2);
  h.check(wrap.failing().empty(), "%zu failing shifts under the WS_INTEST loaded over the forced WIR",
          wrap.failing().size());

  h.info("sticky-fail clear");
  wrap.clear_sticky();
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after the clear",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.check_registers("after the clear");

  h.info("back to WP_INTEST at node %d, which reads back what was loaded", node);
  wrap.configure(plans_of(WP_INTEST), true);
  wrap.settle();
  h.check(h.scan().wrapper_error() == 0, "model flags %016llx after a clean load",
          static_cast<unsigned long long>(h.scan().wrapper_error()));
  wrap.check_registers("after the clean load");
}
