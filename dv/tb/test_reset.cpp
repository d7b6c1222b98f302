// ============================================================================
// test_reset.cpp : core reset, link edges and error log overflow
// ============================================================================
#include <algorithm>
#include <memory>
#include <set>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

static void expect_reg(Harness& h, uint16_t addr, uint32_t want, const char* name,
                       uint32_t mask = ~0u) {
  int resp;
  uint32_t v = h.read(addr, &resp);
  if (resp != reg::kOkay)
    error("%s (0x%04x) read answered %d", name, addr, resp);
  else if ((v & mask) != (want & mask))
    error("%s (0x%04x) reads 0x%08x, expected 0x%08x (mask 0x%08x)", name, addr, v, want, mask);
}

static uint32_t log_status(int entries, int lost) {
  return uint32_t(entries) | (uint32_t(lost) << 16);
}

// A flit of a packet that the neighbor could send, on any pool, sometimes
// with err, for ports that must not take it.
static Flit noise_flit(Harness& h, int port) {
  int out = h.rng.range(0, h.P - 1);
  TxPacket p = eject_packet(h, port, out, h.rng.range(0, 1), h.rng.range(0, 8));
  Flit f = p.flits[size_t(h.rng.range(0, int(p.flits.size()) - 1))];
  f.pool = h.rng.chance(0.5);
  f.err = h.rng.chance(0.1);
  return f;
}

static CrMsg noise_credit(Harness& h, uint64_t at) {
  return {at, h.rng.range(0, 7), h.rng.range(0, 1), h.rng.range(1, 15), false};
}

// ----------------------------------------------------------------------------
// Core reset under traffic with flits and credits offered throughout
// ----------------------------------------------------------------------------
void test_reset_busy(Harness& h) {
  std::vector<int> roles = {kEndpoint, kLocal, kGlobal, kLocal};
  config_switch(h, roles);
  set_neighbor_delays(h);
  int P = h.P;
  h.start([&] {
    for (int p = 0; p < P; ++p) h.set_port_credit(p, 20, 320);
  });

  // registers away from their reset values
  AdaptCfg& a = h.cfg.adapt;
  a.bias = 0x31;
  a.hyst = 0x5;
  a.lfsr_seed = 0xbeef;
  a.reroute_timeout = 0x90;
  a.shift_unsent = 1;
  a.shift_waiting = 2;
  a.shift_missing = 3;
  a.shift_remote = 1;
  a.credit_ref = 0x150;
  a.cong_interval = 0x30;
  a.cong_use_sel = true;
  a.cong_sel = 0x5;
  h.program_adaptive();
  h.write_ok(reg::kGntCap, 0x50);
  h.write_ok(reg::kRxTimeout, 0x900);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblSwitch, 7, 0));

  // a full error log with lost entries and the interrupt raised
  const int bad_heads = 20;
  for (int k = 0; k < bad_heads; ++k) {
    TxPacket p = eject_packet(h, 0, 1 % P, 1, 0);
    p.vc = 0;
    h.send(0, std::move(p));
  }
  h.run_until([&] { return h.tx[0].idle(); }, 2000, "bad heads sent");
  h.run(50);
  expect_reg(h, reg::kErrlogStatus, log_status(16, bad_heads - 16), "ERRLOG_STATUS");
  expect_reg(h, reg::kIrqStatus, 3, "IRQ_STATUS");
  h.write_ok(reg::kIrqEnable, 3);
  h.run(4);
  if (!h.irq()) error("irq low before the reset with both status bits set and enabled");

  TrafficOpts o = endless_traffic(4);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  h.run(1000);
  running = false;

  // Even ports keep link_up high through the reset and for a while after
  // it, odd ports drop it, and port 1 raises it again in the first cycle
  // after the reset, before the core has seen it low.
  const int hold = 300;
  for (int p = 0; p < P; ++p) {
    if (p % 2 == 0)
      h.link[p].react = hold;
    else
      h.link[p].hold_down = true;
  }

  // a flit and a credit message on every port in every cycle of the reset
  // and after it while the port is down
  std::vector<uint64_t> offer_until(size_t(P), 0);
  h.hooks.push_back([&] {
    uint64_t next = h.cycle + 1;
    for (int p = 0; p < P; ++p) {
      if (h.rst_n && next >= offer_until[size_t(p)]) continue;
      h.tx[p].raw = noise_flit(h, p);
      h.rx[p].schedule(noise_credit(h, next));
    }
  });
  h.reset(64);
  for (int p = 0; p < P; ++p) offer_until[size_t(p)] = h.cycle + (p == 1 ? 30 : 100);
  h.link[1].hold_down = false;
  h.link[1].up = true;
  h.link[1].react = 40;
  h.step();
  if (h.irq()) error("irq high in the first cycle after the reset");

  // the ports stay down, and port 1 has not yet seen link_up low
  for (int p = 0; p < P; ++p) {
    uint32_t want = p % 2 == 1 && p != 1 ? 0u : 2u;
    uint32_t st = h.read_ok(reg::port_reg(p, reg::kPortStatus));
    if (h.link[p].core_up) error("port %d: testbench link state up after reset", p);
    if ((st & 7) != want)
      error("port %d: PORT_STATUS 0x%x after reset, expected 0x%x (link_up %s)", p, st, want,
            h.link[p].up ? "high" : "low");
  }

  // every register at its reset value
  struct {
    uint16_t addr;
    const char* name;
    uint32_t want;
  } resets[] = {
      {reg::kId, "ID", 0x4d520001},
      {reg::kBuild, "BUILD", uint32_t(h.tile) | (uint32_t(P) << 8)},
      {reg::kSwitchId, "SWITCH_ID", 0},
      {reg::kGroupCount, "GROUP_COUNT", 1},
      {reg::kGntCap, "GNT_CAP", 0x36},
      {reg::kRxTimeout, "RX_TIMEOUT", 0x400},
      {reg::kBankCtrl, "BANK_CTRL", 0x100},
      {reg::kTblAddr, "TBL_ADDR", 0},
      {reg::kTblData, "TBL_DATA", 0},
      {reg::kIrqStatus, "IRQ_STATUS", 0},
      {reg::kIrqEnable, "IRQ_ENABLE", 0},
      {reg::kErrlogStatus, "ERRLOG_STATUS", 0},
      {reg::kErrlogData, "ERRLOG_DATA", 0},
      {reg::kAdaptBias, "ADAPT_BIAS", 0x20},
      {reg::kAdaptHyst, "ADAPT_HYST", 0x8},
      {reg::kLfsrSeed, "LFSR_SEED", 0x1},
      {reg::kRerouteTimeout, "REROUTE_TIMEOUT", 0x40},
      {reg::kMetricWeight, "METRIC_WEIGHT", 0x100},
      {reg::kCreditRef, "CREDIT_REF", 0x200},
      {reg::kCongCtrl, "CONG_CTRL", 0x40},
      {reg::kCongSelLo, "CONG_SEL_LO", 0},
      {reg::kCongSelHi, "CONG_SEL_HI", 0},
      {reg::kPortRole0, "PORT_ROLE0", 0},
      {uint16_t(reg::kPortRole0 + 4), "PORT_ROLE1", 0},
      {uint16_t(reg::kPortRole0 + 8), "PORT_ROLE2", 0},
      {uint16_t(reg::kPortRole0 + 12), "PORT_ROLE3", 0},
      {reg::kPortMaskLo, "PORT_MASK_LO", 0},
      {reg::kPortMaskHi, "PORT_MASK_HI", 0},
  };
  for (auto& r : resets) expect_reg(h, r.addr, r.want, r.name);
  for (int p = 0; p < P; ++p)
    expect_reg(h, reg::port_reg(p, reg::kPortCredit), 0x1800010, "PORT_CREDIT");

  // nothing taken from the offered flits and credits
  h.run(100);
  for (int p = 0; p < P; ++p)
    for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4)
      expect_reg(h, reg::port_reg(p, off), 0, "port counter");
  expect_reg(h, reg::kErrlogStatus, 0, "ERRLOG_STATUS");
  expect_reg(h, reg::kIrqStatus, 0, "IRQ_STATUS");
  if (h.irq()) error("irq high after the reset");

  // retrain, configure again and check the credits of every output
  // ports up again only after link_up was seen low
  h.run_until([&] {
    for (int p = 0; p < P; ++p)
      if ((p % 2 == 0 || p == 1) && !h.link[p].core_up) return false;
    return true;
  }, 2 * hold, "ports with link_up high after reset retrained");
  for (int p = 0; p < P; ++p) {
    h.link[p].react = 2;
    h.link[p].hold_down = false;
  }
  h.cfg.adapt = AdaptCfg();
  reload_tables(h);
  h.wait_links_up();
  probe_all_outputs(h);

  TrafficOpts o2;
  o2.packets_per_port = P <= 4 ? 200 : 60;
  random_traffic(h, o2);
  h.finish();
}

// ----------------------------------------------------------------------------
// Port down and up under traffic, with transfers at both edges
// ----------------------------------------------------------------------------
// While the port is down its input is offered flits and its output credit
// messages, which must be ignored. In the cycle link_up is first seen high
// the neighbor's first credit message must count. With edge_flits, a whole
// packet is offered in the cycle link_up is first seen low, which must be
// ignored, and one in the cycle it is first seen high, charged to a pool
// before the core has returned any credit, which must overflow that pool.
static void link_edge(Harness& h, bool edge_flits) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.check_out_counters = false;
  int P = h.P;
  for (int p = 0; p < P; ++p) h.tx[p].gap = 0.6;

  TrafficOpts o = endless_traffic(3);
  TrafficGen gen(h, o);
  bool running = true;
  int noisy = -1;
  uint64_t noise_from = 0;
  uint64_t noise_to = 0;
  h.hooks.push_back([&] {
    if (running) gen.tick();
    uint64_t next = h.cycle + 1;
    if (noisy < 0 || next < noise_from || next >= noise_to) return;
    if (h.rng.chance(0.5)) h.tx[noisy].raw = noise_flit(h, noisy);
    if (h.rng.chance(0.4)) h.rx[noisy].schedule(noise_credit(h, next));
  });

  for (int round = 0; round < 2 * P; ++round) {
    int p = round % P;
    int first_pool = round / P;
    Receiver& r = h.rx[p];
    running = true;
    run_reading(h, 300);

    // down now, up at up_at
    uint64_t t0 = h.cycle;
    uint64_t until = t0 + uint64_t(h.rng.range(20, 60));
    uint64_t up_at = until + uint64_t(h.link[p].train) - 1;
    h.link[p].down_until = until;
    h.tx[p].gap = 0.0;
    noisy = p;
    noise_from = t0 + 1;
    noise_to = up_at;
    info("port %d down at %llu, up at %llu, first credit to the %s", p,
         (unsigned long long)t0, (unsigned long long)up_at,
         first_pool ? "shared pool" : "vc 0 reserve");

    // a packet taken in the first down cycle leaves unknown to the scoreboard
    if (edge_flits) h.tx[p].raw = eject_packet(h, p, (p + 2) % P, 0, 0).flits[0];

    // The neighbor's advertisement starts in the first up cycle, with the
    // pool that the probe below checks.
    r.advertise = false;
    std::vector<std::pair<int, int>> adv;
    if (first_pool) adv.push_back({kNumVcs, r.shared});
    for (int v = 0; v < kNumVcs; ++v) adv.push_back({v, r.allocation(v)});
    if (!first_pool) adv.push_back({kNumVcs, r.shared});
    uint64_t at = up_at;
    for (auto [v, total] : adv) {
      for (int left = total; left > 0; left -= 15) {
        int vc = v == kNumVcs ? (left & 7) : v;
        at = r.schedule({at, vc, v == kNumVcs ? 1 : 0, std::min(left, 15), false}) + 1;
      }
    }

    // one-flit packet for the first up cycle, charged without credits
    uint64_t forced_at = 0;
    if (edge_flits) {
      TxPacket f = eject_packet(h, p, (p + 1) % P, 0, 0);
      f.force_pool = first_pool;
      f.custom = [p](Expect& e, int) {
        Alt d;
        d.code = kPoolOvf;
        d.ev_port = p;
        d.ev_vc = 0;
        e.alts = {d};
        e.body.clear();
        e.events.clear();
      };
      uint32_t forced = f.id;
      h.tx[p].on_head = [&, forced](const TxPacket& pk) {
        if (pk.id == forced) forced_at = h.cycle;
      };
      h.tx[p].queue[0].push_front(std::move(f));
    }

    run_reading(h, up_at + 400 - h.cycle);
    noisy = -1;
    h.tx[p].on_head = nullptr;
    h.tx[p].gap = 0.6;
    r.advertise = true;
    if (h.link[p].up_since != up_at)
      error("testbench: port %d came up at %llu, planned %llu", p,
            (unsigned long long)h.link[p].up_since, (unsigned long long)up_at);
    if (edge_flits && forced_at != up_at)
      error("testbench: port %d first-cycle flit sent at %llu, planned %llu", p,
            (unsigned long long)forced_at, (unsigned long long)up_at);

    // the output counters equal the advertisement, first message included
    running = false;
    h.drain();
    h.read_log();
    probe_outputs(h, {p});
  }
  h.finish();
}

void test_link_edge_credit(Harness& h) { link_edge(h, false); }
void test_link_edge_flit(Harness& h) { link_edge(h, true); }

// ----------------------------------------------------------------------------
// Error log depth, order, overflow count, interrupts and saturation
// ----------------------------------------------------------------------------
void test_log_full(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.allow_log_loss = true;
  int P = h.P;
  std::vector<uint64_t> strays(size_t(P), 0);
  uint64_t events = 0;

  // stray payload flits, one STRAY_FLIT event each, credits returned
  auto stray = [&](int port, int vc, int n) {
    TxPacket s;
    s.id = h.next_id++;
    s.vc = vc;
    s.stray = true;
    for (int i = 0; i < n; ++i) {
      Flit f;
      for (int w = 0; w < kFlitWords; ++w) f.data[w] = h.rng.u32();
      f.vc = uint8_t(vc);
      f.tail = (i == n - 1);
      s.flits.push_back(f);
      h.sb.expect_event(kStrayFlit, port, vc);
    }
    strays[size_t(port)] += uint64_t(n);
    events += uint64_t(n);
    h.send(port, std::move(s));
  };
  auto settle = [&] {
    h.run_until([&] {
      for (int p = 0; p < P; ++p)
        if (!h.tx[p].idle()) return false;
      return true;
    }, 200000, "strays sent");
    h.run(50);
  };
  auto expect_irq = [&](bool want, const char* when) {
    h.run(4);
    if (h.irq() != want) error("irq %s %s", h.irq() ? "high" : "low", when);
  };
  auto check_error_counters = [&] {
    for (int p = 0; p < P; ++p) {
      expect_reg(h, reg::port_reg(p, reg::kCntErrors), uint32_t(strays[size_t(p)]), "CNT_ERRORS");
      expect_reg(h, reg::port_reg(p, reg::kCntDrops), 0, "CNT_DROPS");
    }
  };

  // sixteen events one at a time fill the log
  struct Logged {
    int port;
    int vc;
  };
  std::vector<Logged> order;
  for (int k = 0; k < 16; ++k) {
    int p = k % P;
    int vc = (k / P) % 2 ? 4 : 0;
    stray(p, vc, 1);
    order.push_back({p, vc});
    settle();
    expect_reg(h, reg::kErrlogStatus, log_status(k + 1, 0), "ERRLOG_STATUS");
  }
  expect_reg(h, reg::kIrqStatus, 1, "IRQ_STATUS");
  expect_irq(false, "with IRQ_ENABLE 0");
  h.write_ok(reg::kIrqEnable, 1);
  expect_irq(true, "with the log not empty and enabled");
  h.write_ok(reg::kIrqEnable, 2);
  expect_irq(false, "with only the overflow bit enabled and no overflow");

  // five more are lost
  for (int k = 1; k <= 5; ++k) {
    stray(k % P, 0, 1);
    settle();
    expect_reg(h, reg::kErrlogStatus, log_status(16, k), "ERRLOG_STATUS");
  }
  expect_reg(h, reg::kIrqStatus, 3, "IRQ_STATUS");
  expect_irq(true, "after an overflow with the overflow bit enabled");
  check_error_counters();

  // the log holds the first sixteen, oldest first
  for (int i = 0; i < 16; ++i) {
    uint32_t v = h.read_ok(reg::kErrlogData);
    reg::LogEntry e = reg::decode_log(v);
    if (!(v >> 31) || e.code != kStrayFlit || e.port != order[size_t(i)].port ||
        e.vc != order[size_t(i)].vc)
      error("log entry %d reads 0x%08x, expected STRAY_FLIT port %d vc %d", i, v,
            order[size_t(i)].port, order[size_t(i)].vc);
    h.log.push_back(e);
    h.write_ok(reg::kErrlogPop, 0);
    expect_reg(h, reg::kErrlogStatus, log_status(15 - i, 5), "ERRLOG_STATUS");
  }
  expect_reg(h, reg::kErrlogData, 0, "ERRLOG_DATA");

  // the overflow bit is sticky and cleared by writing 1
  expect_reg(h, reg::kIrqStatus, 2, "IRQ_STATUS");
  expect_irq(true, "with the overflow bit set and the log empty");
  h.write_ok(reg::kIrqStatus, 1);
  expect_reg(h, reg::kIrqStatus, 2, "IRQ_STATUS");
  h.write_ok(reg::kIrqStatus, 2);
  expect_reg(h, reg::kIrqStatus, 0, "IRQ_STATUS");
  expect_irq(false, "after the overflow bit was cleared");
  expect_reg(h, reg::kErrlogStatus, log_status(0, 5), "ERRLOG_STATUS");

  // a burst from every port at once
  h.write_ok(reg::kIrqEnable, 1);
  expect_irq(false, "with the log empty");
  for (int p = 0; p < P; ++p)
    for (int k = 0; k < 4; ++k) stray(p, (k & 1) ? 4 : 0, 4);
  settle();
  expect_reg(h, reg::kErrlogStatus, log_status(16, int(events) - 32), "ERRLOG_STATUS");
  expect_reg(h, reg::kIrqStatus, 3, "IRQ_STATUS");
  expect_irq(true, "with the log full");
  check_error_counters();

  // The lost count is 16 bits wide and must stop at all ones. A wrap would
  // show as a small count after the second half.
  const uint64_t target = 16 + 0xffff + 64;
  uint64_t per_port = (target - events + uint64_t(P) - 1) / uint64_t(P);
  for (int half = 0; half < 2; ++half) {
    for (int p = 0; p < P; ++p)
      for (uint64_t n = 0; n < per_port / 2; n += 8) stray(p, (n / 8) % 2 ? 4 : 0, 8);
    settle();
    uint64_t lost = events - 32;
    info("%llu stray events in all, %llu beyond the log", (unsigned long long)events,
         (unsigned long long)lost);
    expect_reg(h, reg::kErrlogStatus, log_status(16, int(std::min<uint64_t>(lost, 0xffff))),
               "ERRLOG_STATUS");
    check_error_counters();
  }
  if (events - 32 <= 0xffff) error("testbench: %llu events do not pass the lost count limit",
                                   (unsigned long long)events);
  expect_reg(h, reg::kIrqStatus, 3, "IRQ_STATUS");
  h.finish();
}

// ----------------------------------------------------------------------------
// Credit advertisement after a link-up without core reset
// ----------------------------------------------------------------------------
// Each input in turn goes down and up, with its sender holding back new
// packets from before the drop until its advertisement has ended. In the
// first P rounds its buffer is empty and traffic runs on the other ports, so
// it must advertise R for every VC and S. In the next P rounds it holds
// packets for an output whose out_ready is low, beyond what GNT_CAP lets
// leave the buffer, and it must advertise only the free space, which is the
// credit its sender held before the drop (interface section 4.1).
// AdvertWatch checks U + 4, one message per cycle and the pools.
void test_link_advert(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  h.allow_log_loss = true;

  TrafficOpts o = endless_traffic(3);
  TrafficGen gen(h, o);
  bool running = false;
  std::unique_ptr<AdvertWatch> adv;
  h.hooks.push_back([&] {
    if (running) gen.tick();
    if (adv) adv->tick();
  });

  for (int round = 0; round < 2 * P; ++round) {
    int p = round % P;
    bool held = round >= P;
    int q = (p + 1 + round / P) % P;
    Sender& s = h.tx[p];
    std::set<uint32_t> directed;
    s.hold = [&directed](const TxPacket& pk) { return !directed.count(pk.id); };
    running = !held;
    run_reading(h, 200);
    h.run_until([&] { return s.open_count() == 0 && s.credits_home(); }, 4000,
                "the input empty");

    // packets for the stalled output, more than GNT_CAP lets leave the buffer
    if (held) {
      h.drain();
      h.rx[q].ready_fn = [](uint64_t) { return false; };
      uint64_t before = s.flits_sent;
      int flits = 0;
      int n = h.rng.range(6, 9);
      for (int k = 0; k < n; ++k) {
        TxPacket pk = eject_packet(h, p, q, h.rng.range(0, 1), 8);
        flits += int(pk.flits.size());
        directed.insert(pk.id);
        s.queue[pk.vc].push_front(std::move(pk));
      }
      h.run_until([&] { return s.flits_sent - before == uint64_t(flits); }, 2000,
                  "the held packets sent");
      int last = -1;
      for (int i = 0; i < 40; ++i) {
        run_reading(h, 20);
        int now = s.credit_shared();
        for (int v = 0; v < kNumVcs; ++v) now += s.credit(v);
        if (now == last) break;
        last = now;
      }
    }

    // free space at the drop
    adv = std::make_unique<AdvertWatch>(h, p, s.reserve, s.shared);
    int free_space = s.credit_shared();
    for (int v = 0; v < kNumVcs; ++v) {
      adv->reserve[size_t(v)] = s.credit(v);
      free_space += s.credit(v);
    }
    adv->shared = s.credit_shared();
    info("round %d: input %d down with %d of %d slots free%s", round, p, free_space,
         8 * s.reserve + s.shared, held ? ", packets held for the stalled output" : "");
    h.link[p].down_until = h.cycle + uint64_t(h.rng.range(3, 40));
    h.run_until([&] { return adv->ended(); }, 2000, "the advertisement");
    adv.reset();

    directed.clear();
    s.hold = nullptr;
    h.rx[q].ready_fn = nullptr;
    running = false;
    h.drain();
    h.read_log();
  }
  probe_all_outputs(h);
  h.finish();
}

}  // namespace tb
