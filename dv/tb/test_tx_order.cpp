// =============================================================================
// test_tx_order.cpp : start latency, decisions, late fields and checksums
// =============================================================================

#include <algorithm>

#include "tmb_regs.h"
#include "tx_bench.h"

namespace tmb_tb {

namespace {

// Payload of 128 bytes with three late fields
TemplateModel field_template(bool compensation) {
  TemplateModel t = TxBench::plain_template(128, 0x30);
  t.field_enable = 0x07;
  t.field_offset[0] = 0;
  t.field_length[0] = 8;
  t.field_offset[1] = 20;
  t.field_length[1] = 4;
  t.field_offset[2] = 60;
  t.field_length[2] = 2;
  t.compensation = compensation;
  t.comp_offset = 100;
  return t;
}

void bring_up(TxBench& bench, int sessions, const SessionSetup& setup = {}) {
  bench.start();
  for (int s = 0; s < sessions; s++) {
    bench.write_template(s, 0, TxBench::plain_template(128, uint8_t(s)));
    bench.write_template(s, 1, field_template(false));
    bench.write_template(s, 2, field_template(true));
    bench.write_template(s, 3, TxBench::plain_template(17, uint8_t(0x80 + s)));
    bench.open_session(s, setup);
  }
  bench.env.step(200);
}

}  // namespace

// =============================================================================
// Start and abort latency on an idle port
// =============================================================================

TB_TEST(test_tx_latency) {
  TxBench bench(env);
  bring_up(bench, 1);

  // Committed order on an idle port
  bench.port.submit(bench.order(1, 0, 0));
  bench.drain();
  uint64_t start = bench.port.start_latency.empty() ? 99 : bench.port.start_latency[0];
  env.target("request_to_start", double(start), 4, "cycles", true, "test-top");

  // Aborts in the middle of the frame and on its last data beat
  bench.port.submit(bench.order(2, 0, 0, 0, DEC_ABORT, {Anchor::START, 12}));
  bench.drain();
  bench.port.submit(bench.order(3, 0, 0, 0, DEC_ABORT, {Anchor::DECISION_DEADLINE, 0}));
  bench.drain();
  uint64_t worst = 99;
  if (!bench.port.abort_latency.empty()) {
    worst = *std::max_element(bench.port.abort_latency.begin(), bench.port.abort_latency.end());
  }
  env.check(bench.port.abort_latency.size() == 2, "abort latency not measured on every abort");
  env.target("abort_to_error", double(worst), 1, "beats", true, "test-top");
  env.check(bench.port.committed() == 1 && bench.port.aborted() == 2, "wrong outcome count");
}

// =============================================================================
// Silence
// =============================================================================

TB_TEST(test_tx_silent) {
  TxBench bench(env);
  bring_up(bench, 1);
  OrderPlan plan = bench.order(1, 0, 0);
  plan.decisions.clear();
  bench.port.submit(plan);
  bench.drain();

  // A commit one cycle after the deadline is still silence
  bench.port.submit(bench.order(2, 0, 0, 0, DEC_COMMIT, {Anchor::DECISION_DEADLINE, 1}));
  bench.drain();

  // Then a committed order takes the sequence number the silent ones left
  bench.port.submit(bench.order(3, 0, 0));
  bench.drain();
  env.check(bench.port.aborted() == 2 && bench.port.committed() == 1, "wrong outcome count");
}

// =============================================================================
// Late fields in both checksum modes
// =============================================================================

TB_TEST(test_tx_late_field) {
  TxBench bench(env);
  bring_up(bench, 1);
  uint8_t tag = 1;

  for (int tpl = 1; tpl <= 2; tpl++) {
    // Every field at the last cycle it is taken
    OrderPlan plan = bench.order(tag++, 0, tpl);
    if (tpl == 1) {
      plan.fields = {{0, 0x1122334455667788ull, {Anchor::FIELD_DEADLINE, -2}},
                     {1, 0xa1b2c3d4ull, {Anchor::FIELD_DEADLINE, -1}},
                     {2, 0xbeefull, {Anchor::FIELD_DEADLINE, 0}}};
    } else {
      plan.fields = {{0, 0x1122334455667788ull, {Anchor::FIELD_DEADLINE, 0}},
                     {1, 0xa1b2c3d4ull, {Anchor::FIELD_DEADLINE, 0}},
                     {2, 0xbeefull, {Anchor::FIELD_DEADLINE, 0}}};
    }
    bench.port.submit(plan);
    bench.drain();

    // Fields before the start, and one field sent twice
    plan = bench.order(tag++, 0, tpl);
    plan.fields = {{1, 0x01020304ull, {Anchor::REQUEST, 2}},
                   {2, 0x5a5aull, {Anchor::REQUEST, 3}},
                   {2, 0x6b6bull, {Anchor::FIELD_DEADLINE, 0}}};
    bench.port.submit(plan);
    bench.drain();

    // Each field one cycle after its deadline
    for (int index = 0; index < 3; index++) {
      plan = bench.order(tag++, 0, tpl);
      plan.fields = {{index, 0xffffffffffffffffull, {Anchor::FIELD_DEADLINE, 1}}};
      bench.port.submit(plan);
      bench.drain();
    }

    // A field and an abort in one cycle for one tag
    plan = bench.order(tag++, 0, tpl, 0, DEC_ABORT, {Anchor::START, 4});
    plan.fields = {{0, 0x77ull, {Anchor::START, 4}}};
    bench.port.submit(plan);
    bench.drain();
  }

  // Fields on a timestamp session shift every deadline by 12 bytes
  env.check(bench.port.committed() == 4, "expected four committed orders");
}

TB_TEST(test_tx_late_field_ts) {
  TxBench      bench(env);
  SessionSetup setup;
  setup.timestamps = true;
  bring_up(bench, 1, setup);
  uint8_t tag = 1;
  for (int tpl = 1; tpl <= 2; tpl++) {
    OrderPlan plan = bench.order(tag++, 0, tpl);
    plan.fields = {{0, 0x0123456789abcdefull, {Anchor::FIELD_DEADLINE, -2}},
                   {1, 0xcafef00dull, {Anchor::FIELD_DEADLINE, -1}},
                   {2, 0x1234ull, {Anchor::FIELD_DEADLINE, 0}}};
    bench.port.submit(plan);
    bench.drain();
    plan = bench.order(tag++, 0, tpl);
    plan.fields = {{2, 0x4321ull, {Anchor::FIELD_DEADLINE, 1}}};
    bench.port.submit(plan);
    bench.drain();
  }
  env.check(bench.port.committed() == 2, "expected two committed orders");
}

// =============================================================================
// Change of template
// =============================================================================

TB_TEST(test_tx_change) {
  TxBench bench(env);
  bring_up(bench, 1);
  uint8_t tag = 1;

  // Idle port: a change in S or S+1 withdraws the frame, which starts again
  // from the new template, and a later one ends the frame
  std::vector<size_t> idle;
  for (int offset = 0; offset <= 3; offset++) {
    OrderPlan plan = bench.order(tag++, 0, 0);
    plan.decisions.insert(plan.decisions.begin(), {DEC_CHANGE, 3, {Anchor::REQUEST, 2 + offset}});
    idle.push_back(bench.port.submit(plan));
    bench.drain();
  }
  for (size_t i = 0; i < idle.size(); i++) {
    const OrderRecord& r = bench.port.record(idle[i]);
    std::string        at = "change at S+" + std::to_string(i) + " on an idle port";
    if (i < 2) {
      env.check(r.ended && r.end_code == END_COMMITTED && r.length == 17 && r.starts == 2,
                at + " not taken with the 17-byte template and a second start");
    } else {
      env.check(r.ended && r.end_code == END_TEMPLATE, at + " did not end TEMPLATE");
      env.check(r.wire_seen, at + ": no frame on the wire");
    }
  }

  // Queued behind a streaming frame: the change is taken with a new admission
  auto queued_pair = [&](int tpl_b, int change_to, std::vector<FieldPlan> fields) {
    uint64_t  now = env.cycle() + 2;
    OrderPlan a = bench.order(tag++, 0, 0, 0, DEC_COMMIT, {Anchor::START, 3});
    a.request_cycle = now;
    size_t    first = bench.port.submit(a);
    OrderPlan b = bench.order(tag++, 0, tpl_b);
    b.request_cycle = now + 1;
    b.fields = std::move(fields);
    b.decisions.insert(b.decisions.begin(), {DEC_CHANGE, change_to, {Anchor::START_OF, 6, first}});
    size_t second = bench.port.submit(b);
    bench.drain();
    return second;
  };

  // Shorter template
  size_t shorter = queued_pair(0, 3, {});
  const OrderRecord& r1 = bench.port.record(shorter);
  env.check(r1.end_code == END_COMMITTED && r1.length == 17,
            "queued change to the 17-byte template not taken");

  // Fields before the change are discarded, a field after it is kept
  size_t fields = queued_pair(1, 2,
                              {{0, 0x1122334455667788ull, {Anchor::REQUEST, 2}},
                               {2, 0x0badull, {Anchor::START_OF, 8, bench.port.records()}}});
  env.check(bench.port.record(fields).end_code == END_COMMITTED,
            "queued change to the compensation template not committed");

  // A queued change that fails admission ends the order without wire activity
  bench.apb.write_ok(TMB_TPL_DESC_BASE(0, 3) + TMB_TREG_CTRL, 0);
  bench.model.sessions[0].templates[3].valid = false;
  size_t refused = queued_pair(0, 3, {});
  const OrderRecord& r3 = bench.port.record(refused);
  env.check(r3.end_code == END_TEMPLATE && !r3.started,
            "queued change to a retracted template did not end TEMPLATE before the start");
}

// =============================================================================
// Speculation off
// =============================================================================

TB_TEST(test_tx_spec_off) {
  TxBench      bench(env);
  SessionSetup setup;
  setup.spec_enable = false;
  bring_up(bench, 1, setup);

  // The frame starts at its commit
  bench.port.submit(bench.order(1, 0, 0, 0, DEC_COMMIT, {Anchor::REQUEST, 40}));
  bench.drain();
  OrderRecord& record = bench.port.record(0);
  env.check(record.started && record.start >= record.request_cycle + 40,
            "speculation off: frame started before its commit");

  // Abort before the start leaves no trace
  bench.port.submit(bench.order(2, 0, 0, 0, DEC_ABORT, {Anchor::REQUEST, 10}));
  bench.drain();
  env.check(!bench.port.record(1).started, "aborted order with speculation off started");
}

}  // namespace tmb_tb
