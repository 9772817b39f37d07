// Core wrapper tests of the flight top

#include <algorithm>

#include "cpn_harness.h"
#include "flight_util.h"
#include "lbist_util.h"
#include "top_util.h"
#include "wrap_util.h"

using namespace cpn;
using namespace cpn::wrap_test;
using flight_test::MailboxSource;

// The flight top through AXI4-Stream and then the mailbox: EXTEST with a stuck-at found
// through the stream port, WP_INTEST and WS_SAFE configured and streamed through the
// mailbox with the FAIL_LOGs at the port, a logic BIST under WS_SAFE from the mailbox, and
// the wrapper-error flags over APB
CPN_WRAP_TEST(wrap_flight_mailbox) {
  WrapSession wrap(h);
  MailboxSource mailbox(h);
  h.wait_until([&] { return h.repair_ready(); }, 20000, "repair_ready");

  h.info("WS_EXTEST through AXI4-Stream with a stuck-at on net (%d, 1)", wrap.first());
  std::vector<HostPlan> plans;
  for (int k : wrap.nodes) {
    HostPlan plan;
    plan.node = k;
    plan.instruction = WS_EXTEST;
    plan.internal = 5;
    plan.capture = 2 + static_cast<int>(h.random(3));
    plans.push_back(plan);
  }
  wrap.configure(plans, true);
  wrap.settle();
  InterconnectFault stuck;
  stuck.kind = InterconnectFault::STUCK_0;
  stuck.node = wrap.first();
  stuck.bit = 1;
  set_faults(h, {stuck});
  wrap.set_driver(0x1F);
  h.scan().reset_counters();
  const uint32_t first_pattern = h.scan().patterns_sent();
  wrap.run(8);
  const std::vector<FailingShift> failing = wrap.failing();
  const size_t own = check_fault_shifts(h, wrap.nodes, failing, {stuck}, {}, first_pattern, true, "flight EXTEST");
  h.info("%zu failing shifts predicted and logged, %zu after the first pattern", failing.size(), own);
  h.check(own > 0, "the stuck-at was not found through the stream port");
  wrap.check_registers("EXTEST through the stream port");
  set_faults(h, {});
  wrap.clear_sticky();

  h.info("network handed to the mailbox, results kept at the port");
  h.reg_write(REG_CTRL, ctrl_value(true, 16, false, true));
  plans.clear();
  const int target = wrap.nodes[1];
  for (int k : wrap.nodes) {
    HostPlan plan;
    plan.node = k;
    plan.instruction = k == target ? WS_SAFE : WP_INTEST;
    plan.internal = 6;
    plan.capture = 3;
    plans.push_back(plan);
  }
  int frames = 0, frame_bits = 0;
  auto list = wrap.records(plans, &frames, &frame_bits);
  const uint64_t loads = h.scan().wir_loads_seen();
  wrap.expect_loads(list);
  flight_test::mailbox_config(wrap.scan, mailbox, frames, frame_bits, list, true);
  auto ack = mailbox_receive(h);
  h.check(ack && ack->header.type == PKT_ACK && decode_ack(*ack).type == PKT_CONFIG,
          "mailbox response %s, expected the ACK of the CONFIG", ack ? ack->describe().c_str() : "missing");
  h.scan().reset_counters();
  wrap.scan.add_patterns(3, 0.03, 0.0);
  flight_test::mailbox_stream(wrap.scan, mailbox, 120);
  wrap.scan.finish(200000);
  h.info("%zu failing shifts predicted, FAIL_LOG at the port", wrap.failing().size());
  h.check(h.scan().wir_loads_seen() == loads + wrap.nodes.size(), "%llu WIR loads for %zu changes",
          static_cast<unsigned long long>(h.scan().wir_loads_seen() - loads), wrap.nodes.size());

  h.info("LBIST of node %d under WS_SAFE from the mailbox", target);
  LbistRequest request = lbist_request(h, 12, {target});
  const std::vector<uint32_t> payload = h.lbist_payload(request);
  const std::vector<uint32_t> signatures = lbist_test::model_signatures(h, request);
  flight_test::mailbox_lbist(h, mailbox, payload);
  auto result = h.wait_lbist_result(40000 + 4 * lbist_run_cycles(12, 6, 3));
  lbist_test::check_complete(h, result, request, signatures, "mailbox LBIST under WS_SAFE");

  h.info("two instruction changes at the bare node %d from the mailbox, flags over APB", wrap.bare);
  plans[1].instruction = WS_INTEST;
  HostPlan bare;
  bare.node = wrap.bare;
  bare.active = false;
  for (const int instruction : {WS_EXTEST, WS_SAFE}) {
    bare.instruction = instruction;
    std::vector<HostPlan> with_bare = plans;
    with_bare.push_back(bare);
    list = wrap.records(with_bare, &frames, &frame_bits);
    wrap.expect_loads(list);
    flight_test::mailbox_config(wrap.scan, mailbox, frames, frame_bits, list, false);
    wrap.settle();
  }
  h.check(h.scan().wrapper_error() == 1ull << wrap.bare, "model flags %016llx, expected host %d",
          static_cast<unsigned long long>(h.scan().wrapper_error()), wrap.bare);
  wrap.check_registers("readback mismatch after a mailbox CONFIG");

  h.info("network back to the port, sticky-fail clear");
  h.reg_write(REG_CTRL, ctrl_value(true, 16));
  wrap.clear_sticky();
  wrap.check_registers("end");
}
