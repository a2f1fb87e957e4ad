// =============================================================================
// test_cfg_urgency.cpp : urgency table writes against a frame's build
// =============================================================================

#include <cstdio>
#include <string>

#include "tmb_regs.h"
#include "tx_bench.h"

namespace tmb_tb {

namespace {

constexpr int ORDER_SESSION = 6;
constexpr int ORDER_LENGTH  = 40;

// Tag and DSCP values a frame shows on XGMII TX
struct TagValues {
  bool    tagged = false;
  uint8_t pcp = 0;
  bool    dei = false;
  uint8_t outer_pcp = 0;
  bool    outer_dei = false;
  uint8_t dscp = 0;
};

TagValues tag_values(const Bytes& bytes) {
  TagValues seen;
  size_t    at = 12;
  while (at + 4 <= bytes.size() && (get16(bytes, at) == TYPE_STAG || get16(bytes, at) == TYPE_CTAG)) {
    uint16_t tci = get16(bytes, at + 2);
    if (get16(bytes, at) == TYPE_STAG) {
      seen.outer_pcp = uint8_t(tci >> 13);
      seen.outer_dei = (tci >> 12 & 1) != 0;
    } else {
      seen.tagged = true;
      seen.pcp = uint8_t(tci >> 13);
      seen.dei = (tci >> 12 & 1) != 0;
    }
    at += 4;
  }
  if (at + 4 <= bytes.size() && get16(bytes, at) == TYPE_IPV4) seen.dscp = uint8_t(bytes[at + 3] >> 2);
  return seen;
}

bool shows(const TagValues& seen, const UrgencyModel& u) {
  return seen.tagged && seen.pcp == u.pcp && seen.dei == u.dei && seen.outer_pcp == u.pcp &&
         seen.outer_dei == u.dei && seen.dscp == u.dscp;
}

}  // namespace

// =============================================================================
// Urgency write around the offer cycle
// =============================================================================

// An order of urgency class c is requested in cycle R on an idle port, so it
// is offered in O = R + 1 and granted in S = R + 2 (interface sections 3.3
// and 6.5). A write of URGENCY[c] with new PCP, DEI and DSCP has its last
// access cycle A swept from R - 2 to R + 2. It takes effect at the edge that
// ends A (section 6.1), so the frame must carry the new values in both tags
// and the IP header when A <= R and the old ones when A >= R + 1. The
// session sends S-tag and C-tag with DSCP rewrite on, over several classes.
TB_TEST(cfg_urgency_edge) {
  TxBench bench(env);
  bench.start();
  bench.configure(true, 0);
  for (int c = 0; c < 8; c++)
    bench.set_urgency(c, uint8_t(c), false, uint8_t(8 * c + 1));
  bench.write_template(ORDER_SESSION, 0, TxBench::plain_template(ORDER_LENGTH, 0x2E));
  SessionSetup setup;
  setup.tag_mode = TMB_TAG_STAG;
  setup.vid = 0x123;
  setup.svid = 0x456;
  bench.open_session(ORDER_SESSION, setup);
  bench.model.urgency_written(env.cycle());
  env.step(200);

  // Cycles from posting a global write to its last access cycle
  ApbResult probe;
  bool      probe_done = false;
  uint64_t  posted = env.cycle();
  bench.apb.post(true, TMB_REG_URGENCY(0), 0x0100, [&](const ApbResult& r) {
    probe = r;
    probe_done = true;
  });
  env.wait_until([&] { return probe_done; }, 64, "probe URGENCY write");
  const uint64_t lead = probe.cycle - posted;
  if (probe.error || lead != 2)
    env.fail(text("probe URGENCY write failed or took %llu cycles, not 2", (unsigned long long)lead));
  env.step(8);

  const int classes[] = {5, 2, 7, 0};
  uint8_t   tag = 1;
  int       runs = 0;
  int       wrong = 0;
  int       old_expected = 0;
  for (int c : classes) {
    for (int delta = -2; delta <= 2; delta++) {
      uint64_t  request = env.cycle() + 16;
      OrderPlan plan = bench.order(tag, ORDER_SESSION, 0, c, DEC_COMMIT,
                                   {Anchor::DECISION_DEADLINE, -2});
      plan.request_cycle = request;
      size_t index = bench.port.submit(plan);

      // New values differ in every field
      UrgencyModel old_value = bench.model.global.urgency[size_t(c)];
      UrgencyModel new_value;
      new_value.pcp = uint8_t((old_value.pcp + 1 + env.random(0, 6)) & 7);
      new_value.dei = !old_value.dei;
      new_value.dscp = uint8_t((old_value.dscp + 1 + env.random(0, 62)) & 0x3F);
      uint32_t data = uint32_t(new_value.pcp) << TMB_URGENCY_PCP_SHIFT |
                      (new_value.dei ? TMB_URGENCY_DEI_MASK : 0) |
                      uint32_t(new_value.dscp) << TMB_URGENCY_DSCP_SHIFT;

      // Write with its last access cycle in R + delta
      uint64_t access = uint64_t(int64_t(request) + delta);
      if (env.cycle() + lead > access) env.fail("URGENCY write planned in the past");
      env.step(access - lead - env.cycle());
      if (!bench.apb.idle()) env.fail("APB busy before a timed URGENCY write");
      ApbResult result;
      bool      done = false;
      bench.apb.post(true, TMB_REG_URGENCY(c), data, [&](const ApbResult& r) {
        result = r;
        done = true;
      });
      env.step(lead);
      bench.model.global.urgency[size_t(c)] = new_value;
      bench.model.urgency_written(access);
      env.wait_until([&] { return done; }, 64, "timed URGENCY write");
      bench.drain();

      std::string name = text("class %d, URGENCY written in R%+d", c, delta);
      env.check(!result.error && result.cycle == access,
                name + text(": write refused or in cycle %llu, planned %llu",
                            (unsigned long long)result.cycle, (unsigned long long)access));
      const OrderRecord& record = bench.port.record(index);
      if (record.request_cycle != request) env.error(name + ": request not taken in its cycle");
      if (!record.started || record.start != request + 2)
        env.error(name + ": frame not granted two cycles after its request");
      if (!record.wire_seen || record.end_code != END_COMMITTED) {
        env.error(name + ": order not committed on the wire");
        tag++;
        continue;
      }
      runs++;
      bool         expect_new = access <= request;
      old_expected += !expect_new;
      TagValues    seen = tag_values(record.wire.payload_without_fcs());
      const char*  shown = shows(seen, new_value)   ? "new"
                           : shows(seen, old_value) ? "old"
                                                    : "neither";
      env.note("%s: %s values expected, %s seen (PCP %u DEI %d DSCP %u)", name.c_str(),
               expect_new ? "new" : "old", shown, seen.pcp, int(seen.dei), seen.dscp);
      if (!shows(seen, expect_new ? new_value : old_value) && wrong++ < 8)
        env.error(text("%s (A = %llu, O = %llu, S = %llu): frame carries the %s values, "
                       "expected the %s ones",
                       name.c_str(), (unsigned long long)access, (unsigned long long)(request + 1),
                       (unsigned long long)record.start, shown, expect_new ? "new" : "old"));
      tag++;
    }
  }
  env.note("%d orders, %d expected to carry the old values, %d wrong", runs, old_expected, wrong);
}

}  // namespace tmb_tb
