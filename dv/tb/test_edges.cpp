// ============================================================================
// test_edges.cpp : one-cycle reset from power-up, link fall before count-0
// ============================================================================
#include <algorithm>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

// ----------------------------------------------------------------------------
// One-cycle reset from the random power-up state
// ----------------------------------------------------------------------------
// The first clock edge of the run is the only one with rst_n low, so every
// register leaves its random start value in that edge. The links are held
// low from R on and every flit and credit input stays idle, while a write and
// a read of GNT_CAP are raised in R.
void test_reset_one(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);

  // reset edge
  h.links_hold(true);
  h.axi.delay = 0.0;
  h.axi.order = 0;
  h.reset(1);
  const uint64_t r0 = h.cycle;
  info("one reset edge from the power-up state, R is cycle %llu", (unsigned long long)r0);

  // link_reset high in R only, irq low
  bool watch_irq = true;
  int irq_wrong = 0;
  std::vector<int> reset_wrong(size_t(P), 0);
  h.hooks.push_back([&] {
    uint64_t c = h.cycle;
    if (watch_irq && h.irq() && !irq_wrong++)
      error("irq high in R + %llu, expected low from R on (interface section 9)",
            (unsigned long long)(c - r0));
    for (int p = 0; p < P; ++p) {
      bool want = c == r0;
      if (h.port_seen(p).link_reset != want && !reset_wrong[size_t(p)]++)
        error("port %d: link_reset %s in R + %llu with link_up low from R, expected %s "
              "(interface section 4.3)",
              p, want ? "low" : "high", (unsigned long long)(c - r0), want ? "high" : "low");
    }
  });

  // write and read raised in R
  auto write = h.axi.write(reg::kGntCap, 0x40);
  auto read = h.axi.read(reg::kGntCap);
  h.run_until([&] { return write->done && read->done; }, 40, "the accesses raised in R");
  if (!write->done || write->accepted != r0 || write->resp != reg::kOkay)
    error("GNT_CAP write raised in R: accepted in R + %lld, answered %d, expected OKAY and "
          "taken in R (interface section 9)",
          (long long)(write->accepted - r0), write->resp);
  if (!read->done || read->accepted != r0 || read->resp != reg::kOkay || read->rdata != 0x36)
    error("GNT_CAP read raised in R: accepted in R + %lld, answered %d with 0x%x, expected OKAY "
          "with the reset value 0x36, taken in R (interface sections 7.1 and 9)",
          (long long)(read->accepted - r0), read->resp, read->rdata);
  h.axi.delay = 0.25;
  h.axi.order = -1;
  uint32_t cap = h.read_ok(reg::kGntCap);
  if (cap != 0x40) error("GNT_CAP reads 0x%x after the write of R, expected 0x40", cap);
  h.write_ok(reg::kGntCap, 0x36);

  // reset values
  check_reset_values(h, "after the one-cycle reset");

  // ports down, nothing counted
  for (int p = 0; p < P; ++p) {
    uint32_t credit = h.read_ok(reg::port_reg(p, reg::kPortCredit));
    if (credit != 0x1800010)
      error("port %d: PORT_CREDIT reads 0x%x after the one-cycle reset, expected 0x1800010", p,
            credit);
    uint32_t status = h.read_ok(reg::port_reg(p, reg::kPortStatus)) & 0xf;
    if (status != 0)
      error("port %d: PORT_STATUS reads 0x%x with link_up low from R, expected 0 (down, "
            "link_reset low, bank 0, buffer empty)",
            p, status);
    for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4) {
      uint32_t v = h.read_ok(reg::port_reg(p, off));
      if (v != 0)
        error("port %d: counter at 0x%02x reads %u after the one-cycle reset, expected 0", p, off,
              v);
    }
  }

  // ports up, then traffic
  watch_irq = false;
  reload_tables(h);
  h.links_hold(false);
  h.wait_links_up();
  TrafficOpts o;
  o.packets_per_port = 100;
  random_traffic(h, o);
  probe_all_outputs(h);
  h.finish();
}

// ----------------------------------------------------------------------------
// Port down just before its count-0 message is due
// ----------------------------------------------------------------------------
// Only output 2 is selected and F is the only term of its metric, so the
// field of every port is the field last received on in_cr of port 2. A first
// change of it leaves on port 0 as a count-0 message in cycle L, and a
// second change falls due in L + 20 by the interval. link_up of port 0 is
// first seen low in L + k for k from 15 to 23, and port 0 must then send
// the second field in L + 20 only when k is 20 or more. The port is retrained
// between the steps and its first message after link-up must carry the field.
namespace {
struct CreditMsg {
  uint64_t cycle;
  int vc;
  int pool;
  int count;
  int field;
};
}  // namespace

void test_cong_down(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  const int port = 0;
  const int selected = 2;
  const int interval = 20;
  const int lead = 5;

  // interval 20, output 2 by CONG_SEL, F alone
  AdaptCfg& a = h.cfg.adapt;
  a.cong_interval = interval;
  a.cong_use_sel = true;
  a.cong_sel = 1ULL << selected;
  a.credit_ref = 0;
  a.shift_unsent = 7;
  a.shift_waiting = 7;
  a.shift_missing = 7;
  a.shift_remote = 0;
  h.program_adaptive();
  uint32_t ctrl = h.read_ok(reg::kCongCtrl);
  if (ctrl != 0x10014) error("testbench: CONG_CTRL reads 0x%x, expected 0x10014", ctrl);

  std::vector<CreditMsg> sent;
  h.hooks.push_back([&] {
    const PortSense& s = h.port_seen(port);
    if (s.cr_valid) sent.push_back({h.cycle, s.cr_vc, s.cr_pool, s.cr_count, s.cr_cong});
  });
  auto show = [](const CreditMsg& m, uint64_t base) {
    char text[96];
    snprintf(text, sizeof text, "L + %lld (vc %d pool %d count %d field %d)",
             (long long)(m.cycle - base), m.vc, m.pool, m.count, m.field);
    return std::string(text);
  };
  Receiver& neighbor = h.rx[selected];

  for (int k = 15; k <= 23; ++k) {
    int first = 4 + k % 3;
    int second = 12 - k % 3;
    h.run(4 * interval);
    if (!sent.empty() && sent.back().cycle + uint64_t(interval) >= h.cycle)
      error("testbench: port %d sent a message in cycle %llu, within the interval", port,
            (unsigned long long)sent.back().cycle);

    // first change, sent in L
    size_t mark = sent.size();
    neighbor.set_cong(first);
    if (!h.run_until([&] { return sent.size() > mark; }, 100, "the first count-0 message"))
      break;
    CreditMsg at_l = sent[mark];
    uint64_t l = at_l.cycle;
    uint64_t t1 = neighbor.cong_sent_at;
    info("k %d: field %d on in_cr of port %d in cycle %llu, count-0 message in L = %llu", k, first,
         selected, (unsigned long long)t1, (unsigned long long)l);
    if (l != t1 + uint64_t(lead) || at_l.count != 0 || at_l.vc != 0 || at_l.pool != 0 ||
        at_l.field != first)
      error("k %d: port %d sent %s for field %d on in_cr of port %d in L - %lld, expected "
            "count 0, vc 0, pool 0 with that field in the cycle %d after it (interface "
            "section 8)",
            k, port, show(at_l, l).c_str(), first, selected, (long long)(l - t1), lead);

    // second change, and link_up low from L + k
    neighbor.set_cong(second, l + uint64_t(lead) - g_cycle);
    uint64_t down_at = l + uint64_t(k);
    uint64_t back_at = down_at + 24;
    h.link[port].pin = [down_at, back_at](uint64_t c) {
      return c >= down_at && c < back_at ? 0 : -1;
    };
    h.run_until([&] { return h.link[port].core_up && h.cycle > back_at; }, 200, "port up again");
    uint64_t t2 = neighbor.cong_sent_at;
    uint64_t up_at = h.link[port].up_since;
    if (t2 + uint64_t(lead) > l + uint64_t(interval) || h.link[port].down_since != down_at)
      error("testbench: k %d field sent on port %d in L + %lld and link_up first seen low in "
            "L + %lld",
            k, selected, (long long)(t2 - l), (long long)(h.link[port].down_since - l));
    h.wait_links_up();
    h.link[port].pin = nullptr;

    // messages from L + 1 until the port is up again
    bool due = k >= interval;
    bool found = false;
    for (size_t i = mark + 1; i < sent.size() && sent[i].cycle < up_at; ++i) {
      const CreditMsg& m = sent[i];
      bool expected = due && !found && m.cycle == l + uint64_t(interval) && m.count == 0 &&
                      m.vc == 0 && m.pool == 0 && m.field == second;
      if (expected)
        found = true;
      else
        error("k %d: port %d sent %s with link_up first seen low in L + %d, expected %s "
              "(interface sections 4.3 and 8)",
              k, port, show(m, l).c_str(), k,
              due ? "only count 0, vc 0, pool 0 with the second field in L + 20" : "none");
    }
    if (due && !found)
      error("k %d: port %d sent no count-0 message with field %d in L + 20, with link_up first "
            "seen low in L + %d (interface sections 4.3 and 8)",
            k, port, second, k);

    // first message after link-up
    auto next = std::find_if(sent.begin() + long(mark), sent.end(),
                             [&](const CreditMsg& m) { return m.cycle >= up_at; });
    if (next == sent.end() || next->cycle < up_at + 2 || next->cycle > up_at + 4 ||
        next->field != second)
      error("k %d: first message of port %d after link-up in U + %lld with field %d, expected "
            "U + 2 to U + 4 with field %d (interface sections 4.1 and 8)",
            k, port, next == sent.end() ? -1LL : (long long)(next->cycle - up_at),
            next == sent.end() ? -1 : next->field, second);
    info("k %d: second field on in_cr in L + %lld, %s in L + 20, up again in L + %lld", k,
         (long long)(t2 - l), found ? "count-0 message" : "nothing", (long long)(up_at - l));
  }
  h.finish();
}

}  // namespace tb
