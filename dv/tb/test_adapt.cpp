// ============================================================================
// test_adapt.cpp : adaptive routing and congestion field tests
// ============================================================================
#include <algorithm>
#include <map>

#include "test_lib.h"

namespace tb {

// ----------------------------------------------------------------------------
// Switch with endpoint, local and global ports and one minimal port per group
// ----------------------------------------------------------------------------
struct Topo {
  std::vector<int> endpoints;
  std::vector<int> locals;
  std::vector<int> globals;
  std::vector<int> sources;
};

// With a held group, that group alone leaves on the first global port and
// every other group on the rest, so no Valiant candidate of the held group
// shares its port. Otherwise group g leaves on global port g mod (global
// ports) in bank 0 and on the next one in bank 1. Every entry below 512 is
// written, so GROUP_COUNT can change without new table writes.
static void map_groups(Harness& h, const Topo& t, int bank, int held_group) {
  Bank& k = h.cfg.bank[bank];
  size_t n = t.globals.size();
  for (uint32_t g = 0; g < 512; ++g) {
    GroupEntry& e = k.group[g];
    if (held_group < 0)
      e.port0 = uint8_t(t.globals[(g + uint32_t(bank)) % n]);
    else if (g == uint32_t(held_group))
      e.port0 = uint8_t(t.globals[0]);
    else
      e.port0 = uint8_t(t.globals[1 + g % (n - 1)]);
    e.valid0 = true;
    e.valid1 = false;
    e.hops = 1;
    e.known = true;
  }
}

static Topo config_adaptive(Harness& h, uint32_t groups, uint32_t my_group, int held_group = -1) {
  SwitchCfg& c = h.cfg;
  int P = h.P;
  Topo t;
  int quarter = std::max(1, P / 4);
  for (int p = 0; p < P; ++p) {
    if (p < quarter)
      t.endpoints.push_back(p);
    else if (p < 2 * quarter)
      t.locals.push_back(p);
    else
      t.globals.push_back(p);
  }
  t.sources = t.endpoints;
  t.sources.insert(t.sources.end(), t.locals.begin(), t.locals.end());
  c.my_group = my_group;
  c.my_switch = 0;
  c.group_count = groups;
  c.mask = 0;
  c.adapt = AdaptCfg();
  for (int p = 0; p < 64; ++p) c.role[p] = kEndpoint;
  for (int p : t.locals) c.role[p] = kLocal;
  for (int p : t.globals) c.role[p] = kGlobal;
  for (int b = 0; b < 2; ++b) {
    Bank& k = c.bank[b];
    k = Bank();
    for (int e = 0; e < 64; ++e)
      k.ep[e] = {uint8_t(t.endpoints[size_t(e) % t.endpoints.size()]), true, true};
    for (int s = 0; s < 32; ++s)
      k.sw[s] = {uint8_t(t.locals[size_t(s) % t.locals.size()]), true, true};
    map_groups(h, t, b, held_group);
  }
  set_neighbor_delays(h);
  return t;
}

static void set_groups(Harness& h, uint32_t groups, uint32_t my_group) {
  h.cfg.group_count = groups;
  h.cfg.my_group = my_group;
  h.write_ok(reg::kSwitchId, my_group & 0x1ff);
  h.write_ok(reg::kGroupCount, groups);
}

// Groups other than G whose minimal port in the selected bank is port.
static std::vector<uint32_t> groups_via(Harness& h, int port) {
  std::vector<uint32_t> out;
  const Bank& b = h.cfg.bank[h.cfg.selected];
  for (uint32_t g = 0; g < h.cfg.group_count; ++g)
    if (g != h.cfg.my_group && b.group[g].port0 == port) out.push_back(g);
  return out;
}

static TxPacket adaptive_packet(Harness& h, int in_port, uint32_t dst_group, int cls, int length,
                                bool ordered) {
  Header hd;
  hd.dst_group = dst_group;
  hd.dst_switch = uint32_t(h.rng.range(0, 31));
  hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  hd.ordered = ordered;
  hd = fill_source(h, hd, in_port);
  return h.make_packet(hd, cls << 2);
}

static uint32_t other_group(Harness& h) {
  uint32_t g;
  do {
    g = uint32_t(h.rng.range(0, int(h.cfg.group_count) - 1));
  } while (g == h.cfg.my_group);
  return g;
}

// ----------------------------------------------------------------------------
// Holding an output at zero credits
// ----------------------------------------------------------------------------
// The link is retrained with a neighbor that does not advertise, so the
// output starts from zero counters (section 4.3). Nothing may be owed to the
// port at that time. Returns the cycle the port is up again.
static uint64_t hold_port(Harness& h, int port) {
  h.drain();
  h.rx[port].advertise = false;
  h.link[port].down_until = h.cycle + 20;
  h.run_until([&] { return !h.link[port].core_up; }, 200, "held port down");
  h.run_until([&] { return h.link[port].core_up; }, 2000, "held port up");
  return h.link[port].up_since;
}

static void release_port(Harness& h, int port) {
  h.rx[port].advertise = true;
  h.rx[port].advertise_now();
}

// Credits the core holds for an output, as its neighbor counts them.
static int held_credits(Harness& h, int port) {
  int64_t held = h.rx[port].given_shared() - h.rx[port].taken_shared();
  for (int v = 0; v < kNumVcs; ++v) held += h.rx[port].given(v) - h.rx[port].taken(v);
  return int(held);
}

// Waits until the neighbor's field has reached the core.
static void set_remote_field(Harness& h, int port, int value) {
  h.rx[port].set_cong(value);
  h.run_until([&] { return h.rx[port].cong_seen() == value; }, 500, "congestion field sent");
  h.run(8);
}

// ----------------------------------------------------------------------------
// Packet log of a test
// ----------------------------------------------------------------------------
struct Seen {
  uint32_t group = 0;
  int in_port = 0;
  bool ordered = false;
  bool adaptive = false;
  uint64_t t_in = 0;
  uint64_t t_head = 0;
  uint64_t t_out = 0;
  bool out = false;
  int out_port = -1;
  bool valiant = false;
  uint32_t inter = 0;
};

class Tracker {
 public:
  explicit Tracker(Harness& h) : h_(h) {
    h.sb.on_head_out = [this](const Expect& e, int port) {
      auto it = seen.find(e.id);
      if (it == seen.end()) return;
      Seen& s = it->second;
      s.out = true;
      s.t_head = e.t_in;
      s.t_out = h_.cycle;
      s.out_port = port;
      s.valiant = e.rx_valiant == 1;
      s.inter = Header::unpack(e.rx_header).inter_group;
    };
  }
  ~Tracker() { h_.sb.on_head_out = nullptr; }

  void send(int port, TxPacket p) {
    Header hd = Header::unpack(p.flits[0].header());
    Seen s;
    s.group = hd.dst_group;
    s.in_port = port;
    s.ordered = hd.ordered;
    s.adaptive = adapt_point(h_.cfg, port, p.vc, p.flits[0].header()) != kNotAdaptive;
    s.t_in = h_.cycle;
    seen[p.id] = s;
    h_.send(port, std::move(p));
  }

  std::map<uint32_t, Seen> seen;

 private:
  Harness& h_;
};

// Low-rate adaptive traffic from every source to the given groups, at most
// one packet queued per source.
static void low_rate(Harness& h, Tracker& tr, const Topo& t, const std::vector<uint32_t>& groups,
                     double rate, int max_len) {
  for (int p : t.sources) {
    if (!h.link[p].core_up || h.tx[p].queued() > 0 || !h.rng.chance(rate)) continue;
    uint32_t g = groups[size_t(h.rng.range(0, int(groups.size()) - 1))];
    tr.send(p, adaptive_packet(h, p, g, h.rng.range(0, 1), h.rng.range(0, max_len), false));
  }
}

static std::vector<uint32_t> all_other_groups(Harness& h) {
  std::vector<uint32_t> gs;
  for (uint32_t g = 0; g < h.cfg.group_count; ++g)
    if (g != h.cfg.my_group) gs.push_back(g);
  return gs;
}

static uint32_t cnt_nonmin_total(Harness& h) {
  uint32_t n = 0;
  for (int p = 0; p < h.P; ++p) n += h.read_ok(reg::port_reg(p, reg::kCntNonmin));
  return n;
}

// ----------------------------------------------------------------------------
// Idle switch: adaptive packets at low rate stay minimal
// ----------------------------------------------------------------------------
// Requirement: with every port idle at most 2 % of the packets go
// nonminimal. At a packet every 100 cycles per source the few credits in
// flight keep every metric far below ADAPT_BIAS.
static double idle_phase(Harness& h, const Topo& t, int packets) {
  Tracker tr(h);
  uint32_t cnt_before = cnt_nonmin_total(h);
  std::vector<uint32_t> groups = all_other_groups(h);
  int sent = 0;
  while (sent < packets) {
    size_t before = tr.seen.size();
    low_rate(h, tr, t, groups, 0.01, 8);
    sent += int(tr.seen.size() - before);
    h.step();
  }
  h.drain();
  int adaptive = 0, nonmin = 0;
  for (auto& kv : tr.seen) {
    if (!kv.second.adaptive) continue;
    ++adaptive;
    if (!kv.second.out) error("idle: packet %u to group %u did not leave", kv.first,
                              kv.second.group);
    if (kv.second.valiant) ++nonmin;
  }
  uint32_t cnt = cnt_nonmin_total(h) - cnt_before;
  if (cnt != uint32_t(nonmin))
    error("idle: CNT_NONMIN rose by %u, the scoreboard saw %d packets routed nonminimally", cnt,
          nonmin);
  double frac = adaptive ? double(nonmin) / double(adaptive) : 1.0;
  info("idle: %d of %d adaptive packets nonminimal (%.2f %%), CNT_NONMIN %u", nonmin, adaptive,
       100.0 * frac, cnt);
  if (adaptive < packets) error("idle: only %d adaptive packets measured", adaptive);
  return frac;
}

// ----------------------------------------------------------------------------
// Minimal global port held at zero credits
// ----------------------------------------------------------------------------
// Requirement: at least 80 % of the new packets to a group whose minimal
// global port is held at zero credits go nonminimal within 100 cycles. The
// hold starts when the port comes up with no credits advertised. A packet is
// new when its head enters after that, and it counts as nonminimal when its
// head has left on a Valiant route by 100 cycles after it entered. Every
// such packet is judged, whatever its route.
static double zero_phase(Harness& h, const Topo& t, int held, uint64_t window) {
  std::vector<uint32_t> to_held = groups_via(h, held);
  std::vector<uint32_t> groups = all_other_groups(h);
  // half of the packets go to the held port's groups
  std::vector<uint32_t> mix = groups;
  while (mix.size() < 2 * groups.size()) mix.insert(mix.end(), to_held.begin(), to_held.end());

  // minimal traffic before the hold
  {
    Tracker warm(h);
    uint64_t end = h.cycle + 2000;
    while (h.cycle < end) {
      low_rate(h, warm, t, groups, 0.05, 8);
      h.step();
    }
    h.drain();
    int to = 0, minimal = 0;
    for (auto& kv : warm.seen) {
      if (std::find(to_held.begin(), to_held.end(), kv.second.group) == to_held.end()) continue;
      ++to;
      if (!kv.second.valiant) ++minimal;
    }
    info("zero: before the hold %d of %d packets to the held port's groups went minimal",
         minimal, to);
  }

  uint64_t t0 = hold_port(h, held);
  info("zero: output %d held at zero credits from cycle %llu", held, (unsigned long long)t0);
  Tracker tr(h);
  uint64_t end = h.cycle + window;
  while (h.cycle < end) {
    low_rate(h, tr, t, mix, 0.03, 8);
    h.step();
  }
  h.run(100);
  int judged = 0, nonmin = 0, late = 0;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (std::find(to_held.begin(), to_held.end(), s.group) == to_held.end()) continue;
    if (s.t_in < t0) continue;
    ++judged;
    if (s.out && s.valiant && s.t_out <= s.t_in + 100)
      ++nonmin;
    else if (s.out && s.valiant)
      ++late;
  }
  release_port(h, held);
  h.drain();
  double frac = judged ? double(nonmin) / double(judged) : 0.0;
  info("zero: %d of %d new packets to the held port's groups nonminimal within 100 cycles "
       "(%.1f %%), %d more later",
       nonmin, judged, 100.0 * frac, late);
  if (judged < 50) error("zero: only %d packets judged", judged);
  return frac;
}

void test_adaptive_idle(Harness& h) {
  Topo t = config_adaptive(h, 8, 0);
  h.start([&] { h.program_adaptive(); });
  double frac = idle_phase(h, t, h.P <= 4 ? 1000 : 4000);
  if (frac > 0.02) error("idle: %.2f %% nonminimal, requirement at most 2 %%", 100.0 * frac);
  h.finish();
}

void test_adaptive_zero(Harness& h) {
  Topo t = config_adaptive(h, 8, 0, 2);
  h.start([&] { h.program_adaptive(); });
  double frac = zero_phase(h, t, t.globals[0], 6000);
  if (frac < 0.80)
    error("zero: %.1f %% of new packets nonminimal within 100 cycles, requirement 80 %%",
          100.0 * frac);
  h.finish();
}

void test_perf_adaptive(Harness& h) {
  uint32_t groups = h.P <= 4 ? 8 : 64;
  Topo t = config_adaptive(h, groups, 1, 0);
  h.start([&] { h.program_adaptive(); });
  double idle = idle_phase(h, t, h.P <= 4 ? 1000 : 4000);
  double zero = zero_phase(h, t, t.globals[0], h.P <= 4 ? 6000 : 10000);
  fprintf(stdout,
          "perf-adaptive: every port idle, %.2f %% of packets nonminimal, target at most 2 %%\n"
          "perf-adaptive: minimal global port held at zero credits, %.1f %% of new packets to "
          "its groups nonminimal within 100 cycles, target 80 %%\n",
          100.0 * idle, 100.0 * zero);
  if (idle > 0.02) error("idle: %.2f %% nonminimal above the target of 2 %%", 100.0 * idle);
  if (zero < 0.80) error("zero: %.1f %% nonminimal below the target of 80 %%", 100.0 * zero);
  h.finish();
}

// ----------------------------------------------------------------------------
// Valiant draws for 1, 2, 3 and many groups
// ----------------------------------------------------------------------------
// Group dst alone leaves on the first global port, whose neighbor reports
// field 15, so its metric is at least 240 and every Valiant candidate is on
// another port. At most four packets in flight keep that port's metric low,
// so the cost rule sends every adaptive packet Valiant when three or more
// groups exist. The scoreboard rejects any intermediate group that is G,
// dst_group or not below GROUP_COUNT.
static void draw_phase(Harness& h, const Topo& t, uint32_t groups, uint32_t my_group,
                       uint32_t dst, int packets) {
  h.drain();
  int nb = 1 - h.cfg.selected;
  map_groups(h, t, nb, int(dst));
  h.program_bank(nb);
  h.swap_bank(nb);
  set_groups(h, groups, my_group);
  int congested = t.globals[0];
  for (int g : t.globals) set_remote_field(h, g, g == congested ? 15 : 0);

  Tracker tr(h);
  int sent = 0;
  int most = std::min(4, int(t.sources.size()));
  uint64_t worst_missing = 0;
  while (sent < packets) {
    for (int p : t.sources) {
      if (sent >= packets || h.tx[p].queued() > 0 || h.sb.outstanding_any() >= most) continue;
      tr.send(p, adaptive_packet(h, p, dst, h.rng.range(0, 1), h.rng.range(0, 4), false));
      ++sent;
    }
    h.step();
    for (int g : t.globals) {
      if (g == congested) continue;
      worst_missing = std::max<uint64_t>(
          worst_missing, uint64_t(std::max(0, 512 - held_credits(h, g))));
    }
  }
  h.drain();

  int adaptive = 0, valiant = 0;
  std::map<uint32_t, int> inter;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (!s.out) continue;
    if (s.adaptive) ++adaptive;
    if (s.valiant) {
      ++valiant;
      ++inter[s.inter];
    }
  }
  std::string hist;
  for (auto& kv : inter) hist += " " + std::to_string(kv.first) + ":" + std::to_string(kv.second);
  info("draw: %u groups, G %u, dst %u, %zu packets, %d adaptive, %d Valiant, at most %llu "
       "credits missing on the other global ports, intermediate groups%s",
       groups, my_group, dst, tr.seen.size(), adaptive, valiant,
       (unsigned long long)worst_missing, hist.c_str());
  if (groups < 3 && (adaptive || valiant))
    error("draw: %u groups, %d packets adaptive and %d Valiant, expected all minimal", groups,
          adaptive, valiant);
  if (groups >= 3) {
    // the premise of the cost argument
    if (worst_missing > 100)
      error("draw: a Valiant port missed %llu credits, the test keeps it below 100",
            (unsigned long long)worst_missing);
    if (adaptive != packets || valiant != adaptive)
      error("draw: %u groups, %d of %d adaptive packets Valiant with the minimal port at "
            "field 15, expected all %d",
            groups, valiant, adaptive, packets);
  }
  for (int g : t.globals) set_remote_field(h, g, 0);
}

void test_valiant_draw(Harness& h) {
  Topo t = config_adaptive(h, 512, 0);
  h.start([&] { h.program_adaptive(); });
  int n = h.P <= 4 ? 150 : 400;
  draw_phase(h, t, 1, 0, 0, n / 3);
  draw_phase(h, t, 2, 0, 1, n);
  draw_phase(h, t, 2, 1, 0, n);
  draw_phase(h, t, 3, 0, 2, n);
  draw_phase(h, t, 3, 2, 1, n);
  draw_phase(h, t, 4, 1, 3, n);
  draw_phase(h, t, 37, 5, 20, n);
  draw_phase(h, t, 512, 511, 0, n);
  draw_phase(h, t, 512, 6, 400, n);
  h.finish();
}

// ----------------------------------------------------------------------------
// Ordered packets under adaptive load, with saturated ages
// ----------------------------------------------------------------------------
// Ordered packets from an endpoint and a local input to one group wait at an
// output held at zero credits for longer than ages take to saturate
// (AGE_BITS 10), while unordered packets from the same inputs move to
// Valiant routes. The scoreboard allows ordered packets only their minimal
// port and checks their order per flow.
void test_ordered_adaptive(Harness& h) {
  Topo t = config_adaptive(h, 8, 0, 2);
  h.start([&] { h.program_adaptive(); });
  int held = t.globals[0];
  std::vector<uint32_t> to_held = groups_via(h, held);
  std::vector<uint32_t> groups = all_other_groups(h);
  uint32_t flow_group = to_held[0];

  uint64_t t0 = hold_port(h, held);
  Tracker tr(h);
  for (int k = 0; k < 6; ++k)
    for (int p : t.sources)
      tr.send(p, adaptive_packet(h, p, flow_group, 1, h.rng.range(0, 8), true));
  uint64_t hold_len = 1500;
  const uint64_t settle = 300;
  uint64_t release_at = t0 + hold_len;
  while (h.cycle < release_at) {
    for (int p : t.sources) {
      if (h.tx[p].queue[0].size() > 1 || !h.rng.chance(0.05)) continue;
      uint32_t g = groups[size_t(h.rng.range(0, int(groups.size()) - 1))];
      tr.send(p, adaptive_packet(h, p, g, 0, h.rng.range(0, 8), false));
    }
    h.step();
  }

  // unordered packets must not wait behind the ordered ones
  int stuck = 0, moved = 0;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (s.ordered) {
      if (s.out) error("ordered packet %u left while its output had no credits", kv.first);
      continue;
    }
    if (std::find(to_held.begin(), to_held.end(), s.group) == to_held.end()) continue;
    if (s.t_in + settle > release_at) continue;
    if (s.out)
      ++moved;
    else
      ++stuck;
  }
  info("ordered: %d unordered packets to the held port's groups moved away, %d still waiting",
       moved, stuck);
  if (stuck) error("ordered: %d unordered packets wait at the held output", stuck);
  if (moved == 0) error("ordered: no unordered packet to the held port's groups was measured");

  release_port(h, held);
  h.drain();
  int ordered = 0;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (!s.ordered) continue;
    ++ordered;
    if (!s.out || s.out_port != held || s.valiant)
      error("ordered packet %u from input %d: out %d valiant %d, expected minimal on %d",
            kv.first, s.in_port, s.out_port, s.valiant, held);
  }
  info("ordered: %d ordered packets left minimal after %llu cycles at zero credits", ordered,
       (unsigned long long)hold_len);
  h.finish();
}

// ----------------------------------------------------------------------------
// Congestion field on out_cr
// ----------------------------------------------------------------------------
// With no packet waiting, U and W are zero, so the metric of each output
// follows from the credits the core holds (the neighbor's count) and the
// neighbor's field. Every up port must send the new field within the
// CONG_CTRL interval plus kFieldLatency cycles of the event.
static const uint64_t kFieldLatency = 16;

static int expected_field(Harness& h) {
  std::vector<int> metric(size_t(h.P), 0);
  for (int p = 0; p < h.P; ++p)
    metric[size_t(p)] = metric_value(h.cfg.adapt, 0, 0, held_credits(h, p), h.rx[p].cong_seen());
  return cong_field(h.cfg, metric);
}

// Checks that every up port reports the expected field by the deadline, and
// that it keeps it while nothing changes.
static void check_field(Harness& h, const char* step, uint64_t event) {
  int want = expected_field(h);
  uint64_t deadline = event + h.cfg.adapt.cong_interval + kFieldLatency;
  std::vector<int> ports;
  for (int p = 0; p < h.P; ++p)
    if (h.link[p].core_up) ports.push_back(p);
  h.run_until(
      [&] {
        for (int p : ports)
          if (h.tx[p].field != want) return false;
        return true;
      },
      deadline > h.cycle ? deadline - h.cycle : 0, "the congestion field");
  for (int p : ports)
    if (h.tx[p].field != want)
      error("%s: port %d reports field %d by cycle %llu, expected %d", step, p, h.tx[p].field,
            (unsigned long long)h.cycle, want);
  uint64_t stable_from = h.cycle;
  bool changed = false;
  for (int p : ports)
    h.tx[p].on_cong = [&, p](const CongMsg& m) {
      if (m.field != want && !changed) {
        error("%s: port %d field %d at cycle %llu, expected %d to hold", step, p, m.field,
              (unsigned long long)m.cycle, want);
        changed = true;
      }
    };
  h.run(2 * h.cfg.adapt.cong_interval + 64);
  for (int p : ports) h.tx[p].on_cong = nullptr;
  info("%s: expected field %d, event at cycle %llu, held from cycle %llu", step, want,
       (unsigned long long)event, (unsigned long long)stable_from);
}

// Ejection traffic keeps credit messages going on the endpoint and local
// ports, so the field also rides on credit messages there.
static void background(Harness& h, const Topo& t, const bool* running) {
  h.hooks.push_back([&h, &t, running] {
    if (!*running) return;
    for (int p : t.sources) {
      if (h.tx[p].queued() > 0 || !h.rng.chance(0.05)) continue;
      int out = t.endpoints[size_t(h.rng.range(0, int(t.endpoints.size()) - 1))];
      Header hd;
      head_for(h, out, kEjection, false, false, hd);
      hd = fill_source(h, hd, p);
      hd.length = uint32_t(h.rng.range(0, 8));
      h.send(p, h.make_packet(hd, 0));
    }
  });
}

void test_cong_field(Harness& h) {
  Topo t = config_adaptive(h, 8, 0, 2);
  h.start([&] { h.program_adaptive(); });
  AdaptCfg& a = h.cfg.adapt;
  int g0 = t.globals[0];
  int g1 = t.globals[1];
  bool busy = true;
  background(h, t, &busy);
  check_field(h, "idle", h.cycle);

  // credit reference
  a.credit_ref = 1000;
  h.program_adaptive();
  check_field(h, "CREDIT_REF 1000", h.cycle);
  a.credit_ref = 700;
  h.program_adaptive();
  check_field(h, "CREDIT_REF 700", h.cycle);
  a.credit_ref = 600;
  h.program_adaptive();
  check_field(h, "CREDIT_REF 600", h.cycle);

  // shift of the missing credits
  a.shift_missing = 0;
  h.program_adaptive();
  check_field(h, "missing shift 0", h.cycle);
  a.shift_missing = 3;
  h.program_adaptive();
  check_field(h, "missing shift 3", h.cycle);
  a.shift_missing = 1;
  a.credit_ref = 512;
  h.program_adaptive();
  check_field(h, "defaults", h.cycle);

  // neighbor field and its shift
  h.rx[g1].set_cong(9);
  h.run_until([&] { return h.rx[g1].cong_seen() == 9; }, 500, "field 9 sent");
  check_field(h, "neighbor field 9", h.rx[g1].cong_sent_at);
  a.shift_remote = 2;
  h.program_adaptive();
  check_field(h, "remote shift 2", h.cycle);
  a.shift_remote = 0;
  h.program_adaptive();
  check_field(h, "remote shift 0", h.cycle);

  // selection by CONG_SEL, including a local port and no port
  int local = t.locals[0];
  h.rx[local].set_cong(12);
  h.run_until([&] { return h.rx[local].cong_seen() == 12; }, 500, "field 12 sent");
  check_field(h, "local port not selected", h.rx[local].cong_sent_at);
  a.cong_use_sel = true;
  a.cong_sel = 1ULL << local;
  h.program_adaptive();
  check_field(h, "CONG_SEL local port", h.cycle);
  a.cong_sel = 0;
  h.program_adaptive();
  check_field(h, "CONG_SEL empty", h.cycle);
  a.cong_sel = (1ULL << g1) | (1ULL << local);
  h.program_adaptive();
  check_field(h, "CONG_SEL two ports", h.cycle);
  a.cong_use_sel = false;
  a.cong_sel = 0;
  h.program_adaptive();
  h.rx[local].set_cong(0);
  h.rx[g1].set_cong(0);
  h.run(8);
  check_field(h, "selection by role", h.cycle);

  // credits held by the neighbor: ordered packets use up some of g0's credits
  h.rx[g0].withhold = true;
  std::vector<uint32_t> to_g0 = groups_via(h, g0);
  int flits = 0;
  uint64_t before = h.rx[g0].flits_received;
  for (int k = 0; k < 20; ++k) {
    int len = h.rng.range(0, 8);
    flits += len + 1;
    h.send(t.endpoints[0], adaptive_packet(h, t.endpoints[0], to_g0[0], 1, len, true));
  }
  h.run_until([&] { return h.rx[g0].flits_received - before == uint64_t(flits); }, 5000,
              "held flits at the neighbor");
  check_field(h, "credits held", h.rx[g0].last_flit);
  h.rx[g0].withhold = false;
  h.run_until([&] { return held_credits(h, g0) == 512; }, 5000, "credits returned");
  check_field(h, "credits returned", h.cycle);

  // count-0 interval 0 and a long interval
  for (uint32_t interval : {0u, 300u}) {
    a.cong_interval = interval;
    h.program_adaptive();
    h.rx[g1].set_cong(7);
    h.run_until([&] { return h.rx[g1].cong_seen() == 7; }, 500, "field 7 sent");
    check_field(h, interval ? "interval 300, field up" : "interval 0, field up",
                h.rx[g1].cong_sent_at);
    h.rx[g1].set_cong(0);
    h.run_until([&] { return h.rx[g1].cong_seen() == 0; }, 500, "field 0 sent");
    check_field(h, interval ? "interval 300, field down" : "interval 0, field down",
                h.rx[g1].cong_sent_at);
  }
  a.cong_interval = 0x40;
  h.program_adaptive();
  busy = false;
  h.drain();

  // recovery: field 15 moves traffic off the port, the neighbor recovers with
  // no credit due, the field falls within the interval, then traffic goes
  // minimal again
  h.rx[g0].set_cong(15);
  h.run_until([&] { return h.rx[g0].cong_seen() == 15; }, 500, "field 15 sent");
  uint64_t cong_at = h.rx[g0].cong_sent_at;
  check_field(h, "neighbor field 15", cong_at);
  {
    Tracker tr(h);
    uint64_t end = h.cycle + 3000;
    while (h.cycle < end) {
      low_rate(h, tr, t, to_g0, 0.02, 4);
      h.step();
    }
    h.drain();
    int on_port = 0, total = 0;
    for (auto& kv : tr.seen) {
      ++total;
      if (kv.second.out_port == g0) ++on_port;
    }
    info("recovery: %d of %d packets for port %d's groups used it at field 15", on_port, total,
         g0);
    if (on_port) error("recovery: %d packets used an output whose neighbor reports 15", on_port);
  }
  h.run_until([&] { return h.rx[g0].quiet(); }, 5000, "no credit due at the neighbor");
  uint64_t zero_before = h.rx[g0].cong_sent_at;
  h.rx[g0].set_cong(0);
  h.run_until([&] { return h.rx[g0].cong_seen() == 0; }, 500, "recovered field sent");
  if (h.rx[g0].cong_sent_at == zero_before) error("recovery: the neighbor sent no new field");
  check_field(h, "neighbor recovered", h.rx[g0].cong_sent_at);
  {
    Tracker tr(h);
    uint64_t end = h.cycle + 3000;
    while (h.cycle < end) {
      low_rate(h, tr, t, to_g0, 0.01, 4);
      h.step();
    }
    h.drain();
    int nonmin = 0;
    for (auto& kv : tr.seen)
      if (kv.second.valiant) ++nonmin;
    info("recovery: %d of %zu idle packets nonminimal after recovery", nonmin, tr.seen.size());
    if (nonmin) error("recovery: %d idle packets nonminimal after the field fell", nonmin);
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Adaptive and congestion registers
// ----------------------------------------------------------------------------
static void expect_reg(Harness& h, uint16_t addr, uint32_t want, const char* name) {
  int resp;
  uint32_t v = h.read(addr, &resp);
  if (resp != reg::kOkay || v != want)
    error("%s (0x%04x) reads 0x%08x answer %d, expected 0x%08x", name, addr, v, resp, want);
}

void test_regs_adapt(Harness& h) {
  int P = h.P;
  h.links_hold(true);
  h.reset(8);
  uint64_t port_bits = P >= 64 ? ~0ULL : ((1ULL << P) - 1);
  struct Reg {
    uint16_t addr;
    const char* name;
    uint32_t reset;
    uint32_t mask;
  } regs[] = {
      {reg::kAdaptBias, "ADAPT_BIAS", MR_RST_ADAPT_BIAS, MR_ADAPT_BIAS_MASK},
      {reg::kAdaptHyst, "ADAPT_HYST", MR_RST_ADAPT_HYST, MR_ADAPT_HYST_MASK},
      {reg::kLfsrSeed, "LFSR_SEED", MR_RST_LFSR_SEED, MR_LFSR_SEED_MASK},
      {reg::kRerouteTimeout, "REROUTE_TIMEOUT", MR_RST_REROUTE_TIMEOUT, MR_REROUTE_TIMEOUT_MASK},
      {reg::kMetricWeight, "METRIC_WEIGHT", MR_RST_METRIC_WEIGHT, 0x7777},
      {reg::kCreditRef, "CREDIT_REF", MR_RST_CREDIT_REF, MR_CREDIT_REF_MASK},
      {reg::kCongCtrl, "CONG_CTRL", MR_RST_CONG_CTRL, 0x1ffff},
      {reg::kCongSelLo, "CONG_SEL_LO", MR_RST_CONG_SEL, uint32_t(port_bits)},
      {reg::kCongSelHi, "CONG_SEL_HI", MR_RST_CONG_SEL, uint32_t(port_bits >> 32)},
  };

  // reset values
  for (const Reg& r : regs) expect_reg(h, r.addr, r.reset, r.name);
  for (int p = 0; p < P; ++p) {
    expect_reg(h, reg::port_reg(p, reg::kCntNonmin), 0, "CNT_NONMIN");
    expect_reg(h, reg::port_reg(p, reg::kCntRevised), 0, "CNT_REVISED");
  }

  // read-back of every field, ones, zeros and a pattern
  for (const Reg& r : regs) {
    for (uint32_t v : {0xffffffffu, 0u, 0xa5a5a5a5u, 0x5a5a5a5au}) {
      h.write_ok(r.addr, v);
      expect_reg(h, r.addr, v & r.mask, r.name);
    }
    h.write_ok(r.addr, r.reset);
    expect_reg(h, r.addr, r.reset, r.name);
  }

  // holes next to the new registers
  for (uint16_t a : {uint16_t(0x004C), uint16_t(0x006C), uint16_t(0x0078), uint16_t(0x007C)}) {
    int resp;
    uint32_t v = h.read(a, &resp);
    if (resp != reg::kSlverr || v != 0)
      error("read of unmapped 0x%04x answered %d data 0x%08x", a, resp, v);
    resp = h.write(a, 0xffffffff);
    if (resp != reg::kSlverr) error("write to unmapped 0x%04x answered %d", a, resp);
  }

  // routing counters are read-clear like the others
  for (int p = 0; p < P; ++p) {
    h.write_ok(reg::port_reg(p, reg::kCntNonmin), 0xffffffff);
    h.write_ok(reg::port_reg(p, reg::kCntRevised), 0x1);
    expect_reg(h, reg::port_reg(p, reg::kCntNonmin), 0, "CNT_NONMIN after a write");
    expect_reg(h, reg::port_reg(p, reg::kCntRevised), 0, "CNT_REVISED after a write");
  }

  // the values stay through link-up, and a reset restores them
  for (const Reg& r : regs) h.write_ok(r.addr, 0x12345 & r.mask);
  config_adaptive(h, 8, 0);
  reload_tables(h);
  h.links_hold(false);
  h.wait_links_up();
  for (const Reg& r : regs) expect_reg(h, r.addr, 0x12345 & r.mask, r.name);
  h.links_hold(true);
  h.reset(8);

  // first cycle after reset: a read sees the reset value and a write is taken
  const Reg& first = regs[0];
  const Reg& second = regs[1];
  const uint32_t pattern = 0x2a5 & second.mask;
  h.axi.delay = 0.0;
  h.axi.order = 0;
  auto read_op = h.axi.read(first.addr);
  auto write_op = h.axi.write(second.addr, pattern);
  h.step();
  if (!read_op->addr_ok || !write_op->addr_ok || !write_op->data_ok)
    error("first cycle after reset: read taken %d, write address %d, data %d", read_op->addr_ok,
          write_op->addr_ok, write_op->data_ok);
  h.run_until([&] { return read_op->done && write_op->done; }, 100,
              "the first accesses after reset");
  if (read_op->resp != reg::kOkay || read_op->rdata != first.reset)
    error("%s read in the first cycle after reset: answer %d data 0x%08x, expected 0x%08x",
          first.name, read_op->resp, read_op->rdata, first.reset);
  if (write_op->resp != reg::kOkay)
    error("%s write in the first cycle after reset answered %d", second.name, write_op->resp);
  h.axi.order = -1;
  h.axi.delay = 0.25;
  expect_reg(h, second.addr, pattern, second.name);
  h.write_ok(second.addr, second.reset);

  for (const Reg& r : regs) expect_reg(h, r.addr, r.reset, r.name);
  h.finish();
}

// ----------------------------------------------------------------------------
// Bank swap with adaptive routing, packets in flight and on Valiant routes
// ----------------------------------------------------------------------------
// The banks send every group out of different global ports, and one global
// neighbor reports field 15, so packets take Valiant routes in both banks.
void test_adaptive_swap(Harness& h) {
  Topo t = config_adaptive(h, 8, 0);
  h.start([&] { h.program_adaptive(); });
  set_remote_field(h, t.globals[0], 15);
  std::vector<uint32_t> groups = all_other_groups(h);
  bool running = true;
  Tracker tr(h);
  h.hooks.push_back([&] {
    if (!running) return;
    for (int p : t.sources) {
      if (h.tx[p].queued() > 2 || !h.rng.chance(0.1)) continue;
      uint32_t g = groups[size_t(h.rng.range(0, int(groups.size()) - 1))];
      tr.send(p, adaptive_packet(h, p, g, h.rng.range(0, 1), h.rng.range(0, 8), false));
    }
  });
  h.run(500);
  for (int round = 0; round < 6; ++round) {
    int nb = 1 - h.cfg.selected;
    h.program_bank(nb);
    h.sb.set_swap_window(true);
    h.run(64);
    h.run_until([&] { return h.sb.outstanding_any() > 0; }, 1000, "a packet in flight");
    int in_flight = h.sb.outstanding_any();
    h.swap_bank(nb, true);
    h.sb.set_swap_window(false);
    info("swap %d to bank %d with %d packets in flight", round, nb, in_flight);
    for (int p = 0; p < h.P; ++p) {
      uint32_t st = h.read_ok(reg::port_reg(p, reg::kPortStatus));
      if (((st >> 2) & 1) != uint32_t(nb)) error("port %d uses bank %u after the swap", p, (st >> 2) & 1);
    }
    h.run(400 + uint64_t(h.rng.range(0, 200)));
    h.read_log();
  }
  running = false;
  h.drain();
  int valiant = 0;
  for (auto& kv : tr.seen)
    if (kv.second.valiant) ++valiant;
  info("adaptive swap: %zu packets, %d Valiant", tr.seen.size(), valiant);
  if (valiant == 0) error("adaptive swap: no packet took a Valiant route");
  h.finish();
}

// ----------------------------------------------------------------------------
// Valiant candidate on the target of the minimal route
// ----------------------------------------------------------------------------
// Groups 1 to 4 leave on the first global port and groups 5 to 7 on the
// second. The first global port is held at zero credits, so packets to group
// 1 wait there, and the candidates of groups 2 to 4 name that same port and
// VC (G0 from an endpoint and, revised, from a local input at level 0). Such
// a candidate is no alternate. With three groups, group 2 is the only
// candidate, so no packet to group 1 has an alternate and none may move.
// With eight groups, groups 5 to 7 have hop count 3 behind a neighbor that
// reports field 15, so they cost more than the candidates on the held port,
// and one of them becomes the alternate whenever the input's slots hold it.
// ADAPT_BIAS above ADAPT_HYST keeps every packet minimal at its head, so a
// packet can leave nonminimally only by a move.
constexpr uint32_t kAltDst   = 1;
constexpr uint32_t kAltOther = 5;
constexpr int kAltGap        = 24;

static bool alt_other(uint32_t group) { return group >= kAltOther && group < 8; }

static void alt_tables(Harness& h, const Topo& t) {
  for (int b = 0; b < 2; ++b) {
    for (uint32_t g = 0; g < 512; ++g) {
      GroupEntry& e = h.cfg.bank[b].group[g];
      e = GroupEntry();
      e.port0 = uint8_t(alt_other(g) ? t.globals[1] : t.globals[0]);
      e.valid0 = true;
      e.hops = alt_other(g) ? 3 : 1;
      e.known = true;
    }
  }
}

struct AltPacket {
  int in_port = 0;
  RouteResult minimal;
  bool out = false;
  int out_port = -1;
  int out_vc = -1;
  Header head;
};

static void alt_phase(Harness& h, const Topo& t, uint32_t groups, int per_input,
                      uint64_t hold_len) {
  int held = t.globals[0];
  int other = t.globals[1];
  std::vector<int> inputs = {t.endpoints[0], t.locals[0]};
  h.drain();
  set_groups(h, groups, 0);
  set_remote_field(h, other, groups > 3 ? 15 : 0);
  uint64_t t0 = hold_port(h, held);

  uint32_t nonmin_before[2], revised_before[2];
  for (int i = 0; i < 2; ++i) {
    nonmin_before[i] = h.read_ok(reg::port_reg(inputs[size_t(i)], reg::kCntNonmin));
    revised_before[i] = h.read_ok(reg::port_reg(inputs[size_t(i)], reg::kCntRevised));
  }
  std::map<uint32_t, AltPacket> pkts;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    auto it = pkts.find(e.id);
    if (it == pkts.end()) return;
    AltPacket& a = it->second;
    a.out = true;
    a.out_port = port;
    a.out_vc = e.rx_vc;
    a.head = Header::unpack(e.rx_header);
  };

  // one packet per input every kAltGap cycles, so the Valiant slots refill
  int sent = 0;
  uint64_t release_at = t0 + hold_len;
  while (h.cycle < release_at) {
    if (sent < per_input && h.cycle % kAltGap == 0) {
      for (int in : inputs) {
        TxPacket p = adaptive_packet(h, in, kAltDst, sent & 1, h.rng.range(0, 8), false);
        uint64_t head = p.flits[0].header();
        if (adapt_point(h.cfg, in, p.vc, head) == kNotAdaptive)
          error("testbench: packet from in %d is not adaptive", in);
        AltPacket a;
        a.in_port = in;
        a.minimal = route(h.cfg, h.cfg.bank[h.cfg.selected], in, p.vc, head);
        if (a.minimal.kind != RouteResult::kDeliver || a.minimal.out_port != held)
          error("testbench: packet from in %d does not route minimally to out %d", in, held);
        pkts[p.id] = a;
        h.send(in, std::move(p));
      }
      ++sent;
    }
    h.step();
  }

  // during the hold: moves only, onto the other global port
  int moved[2] = {0, 0};
  int waiting[2] = {0, 0};
  for (const auto& kv : pkts) {
    const AltPacket& a = kv.second;
    int i = a.in_port == inputs[0] ? 0 : 1;
    if (!a.out) {
      ++waiting[i];
      continue;
    }
    ++moved[i];
    if (groups == 3)
      error("alt-same, %u groups: packet %u from in %d left on out %d vc %d during the hold, "
            "with no alternate that differs from its route",
            groups, kv.first, a.in_port, a.out_port, a.out_vc);
    else if (a.out_port != other || !a.head.nonminimal || !alt_other(a.head.inter_group))
      error("alt-same, %u groups: packet %u from in %d left on out %d vc %d nonmin %u inter %u "
            "during the hold, expected its alternate on out %d through group %u to 7",
            groups, kv.first, a.in_port, a.out_port, a.out_vc, a.head.nonminimal,
            a.head.inter_group, other, kAltOther);
  }
  info("alt-same, %u groups: after %llu cycles at zero credits, in %d moved %d and kept %d, "
       "in %d moved %d and kept %d",
       groups, (unsigned long long)hold_len, inputs[0], moved[0], waiting[0], inputs[1],
       moved[1], waiting[1]);
  if (groups > 3)
    for (int i = 0; i < 2; ++i)
      if (moved[i] == 0)
        error("alt-same, %u groups: no packet of in %d moved to its alternate", groups,
              inputs[size_t(i)]);

  release_port(h, held);
  h.drain();
  h.sb.on_head_out = nullptr;

  // after the release: nothing moved onto the target it had
  int nonmin[2] = {0, 0};
  int minimal_out = 0, same_out = 0;
  for (const auto& kv : pkts) {
    const AltPacket& a = kv.second;
    int i = a.in_port == inputs[0] ? 0 : 1;
    if (!a.out) {
      error("alt-same, %u groups: packet %u from in %d did not leave", groups, kv.first,
            a.in_port);
      continue;
    }
    if (a.head.nonminimal) ++nonmin[i];
    bool on_route = a.out_port == a.minimal.out_port && a.out_vc == a.minimal.out_vc;
    if (on_route && !a.head.nonminimal) ++minimal_out;
    if (on_route && a.head.nonminimal) {
      ++same_out;
      error("alt-same, %u groups: packet %u from in %d left nonminimal on out %d vc %d, the "
            "port and VC of its minimal route (inter %u, revised %u)",
            groups, kv.first, a.in_port, a.out_port, a.out_vc, a.head.inter_group,
            a.head.revised);
    }
  }
  fprintf(stdout,
          "alt-same: %u groups: %d packets moved during the hold, after the release %d left "
          "minimal and %d nonminimally on the port and VC of their minimal route\n",
          groups, moved[0] + moved[1], minimal_out, same_out);
  for (int i = 0; i < 2; ++i) {
    int in = inputs[size_t(i)];
    uint32_t dn = h.read_ok(reg::port_reg(in, reg::kCntNonmin)) - nonmin_before[i];
    uint32_t dr = h.read_ok(reg::port_reg(in, reg::kCntRevised)) - revised_before[i];
    uint32_t want_revised = h.cfg.role[size_t(in)] == kLocal ? uint32_t(nonmin[i]) : 0;
    if (dn != uint32_t(nonmin[i]) || dr != want_revised)
      error("alt-same, %u groups: in %d CNT_NONMIN rose by %u and CNT_REVISED by %u, %d "
            "packets left nonminimal",
            groups, in, dn, dr, nonmin[i]);
  }
}

void test_alt_same(Harness& h) {
  Topo t = config_adaptive(h, 3, 0);
  alt_tables(h, t);
  if (h.cfg.adapt.bias <= h.cfg.adapt.hyst)
    error("testbench: ADAPT_BIAS %u not above ADAPT_HYST %u", h.cfg.adapt.bias,
          h.cfg.adapt.hyst);
  h.start([&] { h.program_adaptive(); });
  alt_phase(h, t, 3, 12, 1200);
  alt_phase(h, t, 8, 16, 1500);
  h.finish();
}

// ----------------------------------------------------------------------------
// Shared setup of the choice tests
// ----------------------------------------------------------------------------
// Group kChoiceDst alone leaves on the first global port, every other group
// on the second, so the minimal route of a head to kChoiceDst and all of its
// Valiant candidates are on different ports. Both global neighbors return
// credits after 20 to 40 cycles, and packets are sent one per source at a
// time, so the metric of a port stays near 16 times its neighbor's field.
constexpr uint32_t kChoiceDst = 2;

static Topo config_choice(Harness& h) {
  Topo t = config_adaptive(h, 8, 0, int(kChoiceDst));
  for (int g : t.globals) {
    h.rx[g].delay_min = 20;
    h.rx[g].delay_max = 40;
  }
  return t;
}

struct ChoiceCount {
  int sent = 0;
  int valiant = 0;
  int minimal = 0;
};

// One packet from every source at a time, each drained before the next.
static ChoiceCount choice_round(Harness& h, const Topo& t, const char* step, int per_source,
                                bool want_valiant) {
  int minimal_port = t.globals[0];
  int valiant_port = t.globals[1];
  Tracker tr(h);
  for (int k = 0; k < per_source; ++k) {
    for (int p : t.sources)
      tr.send(p, adaptive_packet(h, p, kChoiceDst, h.rng.range(0, 1), h.rng.range(0, 4), false));
    h.drain();
  }
  ChoiceCount c;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    ++c.sent;
    if (!s.out) {
      error("%s: packet %u from in %d did not leave", step, kv.first, s.in_port);
      continue;
    }
    if (s.valiant && s.out_port == valiant_port)
      ++c.valiant;
    else if (!s.valiant && s.out_port == minimal_port)
      ++c.minimal;
    if (s.valiant != want_valiant)
      error("%s: packet %u from in %d left %s on out %d, expected %s", step, kv.first, s.in_port,
            s.valiant ? "Valiant" : "minimal", s.out_port, want_valiant ? "Valiant" : "minimal");
  }
  info("%s: %d packets, %d Valiant, %d minimal", step, c.sent, c.valiant, c.minimal);
  return c;
}

// ----------------------------------------------------------------------------
// ADAPT_BIAS and the hysteresis bit
// ----------------------------------------------------------------------------
// With ADAPT_BIAS 64 and ADAPT_HYST 40 a Valiant cost is 64 to about 100
// (hop count 2), and the minimal cost is about 16 F. Field 12 (192) sets the
// bit, field 0 clears it, and field 4 (64) lies inside the band, so there
// the choice follows the bit left by the packets before. ADAPT_BIAS 1023
// then keeps every packet minimal at field 12.
void test_adapt_hyst(Harness& h) {
  Topo t = config_choice(h);
  AdaptCfg& a = h.cfg.adapt;
  a.bias = 64;
  a.hyst = 40;
  h.start([&] { h.program_adaptive(); });
  int congested = t.globals[0];
  const int n = 8;

  struct Step {
    const char* name;
    int field;
    uint32_t bias;
    bool valiant;
  };
  const Step steps[] = {
      {"field 4 after reset, bit clear", 4, 64, false},
      {"field 12, bit set", 12, 64, true},
      {"field 4, bit held set", 4, 64, true},
      {"field 0, bit cleared", 0, 64, false},
      {"field 4, bit held clear", 4, 64, false},
      {"field 12 with ADAPT_BIAS 1023", 12, 1023, false},
      {"field 12 with ADAPT_BIAS 64", 12, 64, true},
      {"field 4 after the bias step, bit held set", 4, 64, true},
  };
  for (const Step& s : steps) {
    if (s.bias != a.bias) {
      a.bias = s.bias;
      h.program_adaptive();
    }
    set_remote_field(h, congested, s.field);
    choice_round(h, t, s.name, n, s.valiant);
  }
  set_remote_field(h, congested, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// One revision at the first local hop
// ----------------------------------------------------------------------------
// The minimal port of kChoiceDst reports field 15, so a fresh adaptive head
// goes Valiant there. Heads that are not adaptive by section 5.5 of the
// Interface Specification must leave on the route their fields name, with
// the routing state unchanged, even when that route is the congested port.
struct FixedCase {
  const char* name;
  bool local;
  int level;
  uint32_t dst;
  uint32_t nonminimal;
  uint32_t inter;
  uint32_t revised;
  uint32_t ordered;
};

void test_adapt_once(Harness& h) {
  Topo t = config_choice(h);
  h.start([&] { h.program_adaptive(); });
  int congested = t.globals[0];
  int endpoint = t.endpoints[0];
  int local = t.locals[0];
  uint32_t far = 5;
  set_remote_field(h, congested, 15);

  // fresh heads at both points go Valiant, revised at the first local hop
  {
    Tracker tr(h);
    for (int k = 0; k < 6; ++k)
      for (int p : {endpoint, local})
        tr.send(p, adaptive_packet(h, p, kChoiceDst, k & 1, h.rng.range(0, 8), false));
    h.drain();
    for (auto& kv : tr.seen) {
      const Seen& s = kv.second;
      if (!s.out || !s.valiant)
        error("fresh head %u from in %d did not go Valiant with its minimal port at field 15",
              kv.first, s.in_port);
    }
  }

  const FixedCase cases[] = {
      {"local L1, revised Valiant head", true, 1, far, 1, kChoiceDst, 1, 0},
      {"local L0, revised minimal head", true, 0, kChoiceDst, 0, 0, 1, 0},
      {"local L0, Valiant head from its source", true, 0, far, 1, kChoiceDst, 0, 0},
      {"local L0, ordered head", true, 0, kChoiceDst, 0, 0, 0, 1},
      {"local L2, head in its intermediate group", true, 2, kChoiceDst, 1, 0, 0, 0},
      {"endpoint, head already nonminimal", false, 0, far, 1, kChoiceDst, 0, 0},
      {"endpoint, ordered head", false, 0, kChoiceDst, 0, 0, 0, 1},
  };
  struct Sent {
    const FixedCase* c;
    int in_port;
    uint64_t header;
    RouteResult want;
  };
  std::map<uint32_t, Sent> sent;
  std::map<uint32_t, std::pair<int, uint64_t>> left;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (sent.count(e.id)) left[e.id] = {port, e.rx_header};
  };
  for (const FixedCase& c : cases) {
    int in = c.local ? local : endpoint;
    for (int k = 0; k < 6; ++k) {
      int cls = k & 1;
      TxPacket p = adaptive_packet(h, in, c.dst, cls, h.rng.range(0, 8), c.ordered);
      Header hd = Header::unpack(p.flits[0].header());
      hd.nonminimal = c.nonminimal;
      hd.inter_group = c.inter;
      hd.revised = c.revised;
      p.flits[0].set_header(hd.pack());
      p.vc = (cls << 2) | c.level;
      uint64_t head = p.flits[0].header();
      if (adapt_point(h.cfg, in, p.vc, head) != kNotAdaptive)
        error("testbench: %s is adaptive", c.name);
      RouteResult r = route(h.cfg, h.cfg.bank[h.cfg.selected], in, p.vc, head);
      if (r.kind != RouteResult::kDeliver || r.out_port != congested)
        error("testbench: %s does not route to out %d", c.name, congested);
      sent[p.id] = {&c, in, head, r};
      h.send(in, std::move(p));
    }
    h.drain();
  }
  h.sb.on_head_out = nullptr;

  std::map<std::string, int> kept;
  for (auto& kv : sent) {
    const Sent& s = kv.second;
    auto it = left.find(kv.first);
    if (it == left.end()) {
      error("%s: packet %u did not leave", s.c->name, kv.first);
      continue;
    }
    int port = it->second.first;
    uint64_t out_header = it->second.second;
    if (port != s.want.out_port || out_header != s.header) {
      Header o = Header::unpack(out_header);
      error("%s: packet %u from in %d left on out %d with nonmin %u inter %u revised %u, "
            "expected out %d with its routing state unchanged",
            s.c->name, kv.first, s.in_port, port, o.nonminimal, o.inter_group, o.revised,
            s.want.out_port);
      continue;
    }
    ++kept[s.c->name];
  }
  for (const FixedCase& c : cases)
    info("%s: %d of 6 packets on the route their fields name", c.name, kept[c.name]);
  set_remote_field(h, congested, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// One-hop group tables
// ----------------------------------------------------------------------------
static void one_hop_groups(Bank& bank, const std::function<int(uint32_t)>& port_of) {
  for (uint32_t g = 0; g < 512; ++g) {
    GroupEntry& e = bank.group[g];
    e = GroupEntry();
    e.known = true;
    e.hops = 1;
    e.valid0 = true;
    e.port0 = uint8_t(port_of(g));
  }
}

// ----------------------------------------------------------------------------
// Masked ports in the candidate sets
// ----------------------------------------------------------------------------
// Group kChoiceDst leaves on the first global port at field 15. Groups 3 and
// 4 leave on the second global port, or on the local port when that one is
// not usable, and groups 1, 5, 6 and 7 on the local port. Every packet is
// drained before PORT_MASK changes.
static void mask_tables(Harness& h, const Topo& t) {
  int first = t.globals[0];
  int second = t.globals[1];
  int local = t.locals[0];
  for (int b = 0; b < 2; ++b) {
    one_hop_groups(h.cfg.bank[b], [&](uint32_t g) {
      if (g == kChoiceDst) return first;
      if (g == 3 || g == 4 || g >= 8) return second;
      return local;
    });
    for (uint32_t g : {3u, 4u}) {
      GroupEntry& e = h.cfg.bank[b].group[g];
      e.port1 = uint8_t(local);
      e.valid1 = true;
    }
  }
}

static void set_mask(Harness& h, uint64_t mask) {
  h.drain();
  h.cfg.mask = mask;
  h.write_ok(reg::kPortMaskLo, uint32_t(mask));
  h.write_ok(reg::kPortMaskHi, uint32_t(mask >> 32));
  h.run(8);
}

void test_adapt_mask(Harness& h) {
  Topo t = config_choice(h);
  mask_tables(h, t);
  h.start([&] { h.program_adaptive(); });
  int first = t.globals[0];
  int second = t.globals[1];
  int local = t.locals[0];
  set_remote_field(h, first, 15);

  // A head whose two Valiant slots hold groups without a usable port has no
  // Valiant candidate and stays minimal, so where some groups are unusable a
  // minimal packet is allowed.
  struct Step {
    const char* name;
    uint64_t mask;
    int valiant_port;
    bool any_port;
    bool minimal_allowed;
    bool dropped;
  };
  const Step steps[] = {
      {"no port masked", 0, -1, true, false, false},
      {"second global port masked", 1ULL << second, local, false, false, false},
      {"local port masked", 1ULL << local, second, false, true, false},
      {"both Valiant ports masked", (1ULL << second) | (1ULL << local), -1, false, true, false},
      {"minimal port masked", 1ULL << first, -1, false, false, true},
      {"mask cleared", 0, -1, true, false, false},
  };
  for (const Step& s : steps) {
    set_mask(h, s.mask);
    Tracker tr(h);
    for (int k = 0; k < 8; ++k) {
      for (int p : t.sources)
        tr.send(p, adaptive_packet(h, p, kChoiceDst, k & 1, h.rng.range(0, 4), false));
      h.drain();
    }
    h.read_log();
    int valiant = 0, minimal = 0, gone = 0;
    for (auto& kv : tr.seen) {
      const Seen& x = kv.second;
      if (!x.out) {
        ++gone;
        if (!s.dropped)
          error("%s: packet %u from in %d did not leave", s.name, kv.first, x.in_port);
        continue;
      }
      if (s.dropped) {
        error("%s: packet %u from in %d left on out %d, expected a drop as unroutable", s.name,
              kv.first, x.in_port, x.out_port);
        continue;
      }
      if (x.valiant)
        ++valiant;
      else
        ++minimal;
      if ((s.mask >> x.out_port) & 1)
        error("%s: packet %u from in %d left on masked out %d", s.name, kv.first, x.in_port,
              x.out_port);
      bool ok;
      if (!x.valiant)
        ok = s.minimal_allowed && x.out_port == first;
      else
        ok = s.any_port || x.out_port == s.valiant_port;
      if (!ok)
        error("%s: packet %u from in %d left %s on out %d", s.name, kv.first, x.in_port,
              x.valiant ? "Valiant" : "minimal", x.out_port);
    }
    info("%s: %zu packets, %d Valiant, %d minimal, %d not delivered", s.name, tr.seen.size(),
         valiant, minimal, gone);
    if (s.valiant_port >= 0 && valiant == 0)
      error("%s: no packet went Valiant on out %d", s.name, s.valiant_port);
  }
  set_remote_field(h, first, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Age of the congestion metric at the inputs
// ----------------------------------------------------------------------------
// The neighbor of the minimal port raises its field from 0 to 15 on a
// count-0 message in cycle T, and a single adaptive head enters in cycle
// T + d. The metric of an event in cycle t must reach the inputs by t + 4.
// A head on in_data in cycle s reads the metrics in stage A1, in cycle
// s + 2 (mr_rx one cycle, stage R one cycle, Microarchitecture document,
// sections 4 and 9.1), so every head from d = 2 on must go Valiant.
// Before each head the field is 0 and a minimal packet clears the bit.
void test_cong_stale(Harness& h) {
  Topo t = config_choice(h);
  h.start([&] { h.program_adaptive(); });
  int congested = t.globals[0];
  Receiver& r = h.rx[congested];
  const int first_offset = -3;
  const int last_offset = 8;
  const int must_from = 2;

  for (int p : t.sources) {
    int crossover = last_offset + 1;
    for (int d = first_offset; d <= last_offset; ++d) {
      set_remote_field(h, congested, 0);
      {
        Tracker clear(h);
        clear.send(p, adaptive_packet(h, p, kChoiceDst, 0, 0, false));
        h.drain();
        for (auto& kv : clear.seen)
          if (!kv.second.out || kv.second.valiant)
            error("in %d: head before offset %d did not leave minimal at field 0", p, d);
      }
      h.run_until([&] { return r.quiet() && held_credits(h, congested) == 512; }, 2000,
                  "the minimal port idle");

      // g_cycle is the cycle of the last step, in which set_cong is counted
      uint64_t at = g_cycle + 40;
      uint64_t enter = uint64_t(int64_t(at) + d);
      uint64_t head_at = 0;
      r.set_cong(15, 40);
      Tracker tr(h);
      h.tx[p].hold = [&](const TxPacket&) { return h.cycle < enter; };
      h.tx[p].on_head = [&](const TxPacket&) { head_at = g_cycle; };
      tr.send(p, adaptive_packet(h, p, kChoiceDst, 1, 2, false));
      h.run_until([&] { return h.tx[p].idle(); }, 200, "the head sent");
      h.tx[p].hold = nullptr;
      h.tx[p].on_head = nullptr;
      h.drain();

      if (r.cong_sent_at != at)
        error("testbench: field 15 sent in cycle %llu, planned for %llu",
              (unsigned long long)r.cong_sent_at, (unsigned long long)at);
      const Seen& s = tr.seen.begin()->second;
      if (head_at != enter)
        error("testbench: head entered in cycle %llu, planned for %llu",
              (unsigned long long)head_at, (unsigned long long)enter);
      if (!s.out) {
        error("in %d, offset %d: the head did not leave", p, d);
        continue;
      }
      debug("in %d, offset %d: %s", p, d, s.valiant ? "Valiant" : "minimal");
      if (s.valiant && crossover > d) crossover = d;
      if (d >= must_from && !s.valiant)
        error("in %d: head entering %d cycles after the field message left minimal on out %d",
              p, d, s.out_port);
    }
    info("in %d: first Valiant head at offset %d, required from offset %d", p, crossover,
         must_from);
  }
  set_remote_field(h, congested, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Hop counts in the costs
// ----------------------------------------------------------------------------
// ADAPT_BIAS 64 and ADAPT_HYST 40 as in adapt-hyst. Each case starts from a
// clear bit. At field 5 the minimal cost of 80 is inside the band with hop
// count 1 and above it with hop count 2. At field 13 against a Valiant port
// at field 2 (metric 32), the Valiant cost is about 128 with candidate hop
// count 1 (1 + 1) and about 192 with hop count 3 (3 + 1).
static void hop_tables(Harness& h, const Topo& t, int bank, int dst_hops, int other_hops) {
  map_groups(h, t, bank, int(kChoiceDst));
  for (uint32_t g = 0; g < 512; ++g)
    h.cfg.bank[bank].group[g].hops = uint8_t(g == kChoiceDst ? dst_hops : other_hops);
  h.program_bank(bank);
  h.swap_bank(bank);
}

void test_adapt_hops(Harness& h) {
  Topo t = config_choice(h);
  AdaptCfg& a = h.cfg.adapt;
  a.bias = 64;
  a.hyst = 40;
  h.start([&] { h.program_adaptive(); });
  int minimal_port = t.globals[0];
  int valiant_port = t.globals[1];

  struct Case {
    const char* name;
    int dst_hops;
    int other_hops;
    int minimal_field;
    int valiant_field;
    bool valiant;
  };
  const Case cases[] = {
      {"minimal hop count 1, field 5", 1, 1, 5, 0, false},
      {"minimal hop count 2, field 5", 2, 1, 5, 0, true},
      {"Valiant hop count 1 + 1, fields 13 and 2", 1, 1, 13, 2, true},
      {"Valiant hop count 3 + 1, fields 13 and 2", 1, 3, 13, 2, false},
      {"minimal hop count 3, field 5", 3, 1, 5, 0, true},
  };
  for (const Case& c : cases) {
    h.drain();
    hop_tables(h, t, 1 - h.cfg.selected, c.dst_hops, c.other_hops);
    set_remote_field(h, minimal_port, 0);
    set_remote_field(h, valiant_port, 0);
    choice_round(h, t, "clear", 2, false);
    set_remote_field(h, valiant_port, c.valiant_field);
    set_remote_field(h, minimal_port, c.minimal_field);
    choice_round(h, t, c.name, 8, c.valiant);
  }
  set_remote_field(h, minimal_port, 0);
  set_remote_field(h, valiant_port, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Queue depth in the metric
// ----------------------------------------------------------------------------
// The minimal port of kChoiceDst holds out_ready low while ordered responses
// from both sources are granted to it, with GNT_CAP at 144. Missing credits
// are shifted by 7, so they add at most 4 to the metric, and the neighbor's
// field is 0, so the field that the core reports comes from the granted and
// waiting flits. Once it reaches 6 (metric 96 against a Valiant cost near
// 32), adaptive requests must go Valiant. After the stall they go minimal.
void test_adapt_queue(Harness& h) {
  Topo t = config_choice(h);
  h.cfg.adapt.shift_missing = 7;
  h.start([&] {
    h.program_adaptive();
    h.write_ok(reg::kGntCap, 144);
  });
  int minimal_port = t.globals[0];
  int valiant_port = t.globals[1];
  choice_round(h, t, "idle before the stall", 4, false);

  h.rx[minimal_port].ready_fn = [](uint64_t) { return false; };
  Tracker ordered(h);
  for (int k = 0; k < 8; ++k)
    for (int p : t.sources) ordered.send(p, adaptive_packet(h, p, kChoiceDst, 1, 8, true));
  h.run_until(
      [&] {
        for (int p : t.sources)
          if (h.tx[p].field < 6) return false;
        return true;
      },
      3000, "field 6 from the queue at the stalled port");
  int field = h.tx[t.sources[0]].field;
  info("queue: field %d reported with the minimal port stalled", field);

  Tracker tr(h);
  for (int k = 0; k < 6; ++k) {
    for (int p : t.sources) {
      TxPacket pk = adaptive_packet(h, p, kChoiceDst, 0, h.rng.range(0, 4), false);
      uint32_t id = pk.id;
      tr.send(p, std::move(pk));
      h.run_until([&] { return tr.seen[id].out; }, 1000, "the adaptive packet out");
    }
  }
  int valiant = 0;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (s.out && s.valiant && s.out_port == valiant_port)
      ++valiant;
    else
      error("queue: packet %u from in %d %s on out %d with the minimal port queue at field %d",
            kv.first, s.in_port, s.out ? "left" : "did not leave", s.out_port, field);
  }
  info("queue: %d of %zu adaptive packets Valiant", valiant, tr.seen.size());
  for (auto& kv : ordered.seen)
    if (kv.second.out && kv.second.out_port != minimal_port)
      error("queue: ordered packet %u left on out %d", kv.first, kv.second.out_port);

  h.rx[minimal_port].ready_fn = nullptr;
  h.drain();
  h.run(2 * h.cfg.adapt.cong_interval);
  choice_round(h, t, "idle after the stall", 4, false);
  h.finish();
}

// ----------------------------------------------------------------------------
// Cheaper of two minimal ports
// ----------------------------------------------------------------------------
// Group kChoiceDst has both global ports as minimal ports. ADAPT_BIAS 1023
// keeps every head minimal and REROUTE_TIMEOUT 0 keeps it off its alternate,
// so an adaptive head must take the port of the lower metric, and port0 when
// both metrics are 0. Ordered heads always take port0 (section 5.2).
void test_adapt_min_port(Harness& h) {
  Topo t = config_choice(h);
  int first = t.globals[0];
  int second = t.globals[1];
  for (int b = 0; b < 2; ++b) {
    GroupEntry& e = h.cfg.bank[b].group[kChoiceDst];
    e.port0 = uint8_t(first);
    e.valid0 = true;
    e.port1 = uint8_t(second);
    e.valid1 = true;
  }
  AdaptCfg& a = h.cfg.adapt;
  a.bias = 1023;
  a.reroute_timeout = 0;
  h.start([&] { h.program_adaptive(); });

  auto idle = [&] {
    h.run_until(
        [&] {
          return h.rx[first].quiet() && h.rx[second].quiet() &&
                 held_credits(h, first) == 512 && held_credits(h, second) == 512;
        },
        3000, "both minimal ports idle");
    h.run(8);
  };

  struct Step {
    const char* name;
    int first_field;
    int second_field;
    int want;
    bool single;
  };
  const Step steps[] = {
      {"port0 at field 15", 15, 0, second, false},
      {"port1 at field 15", 0, 15, first, false},
      {"both at field 0, tie", 0, 0, first, true},
      {"port0 at field 9, port1 at field 3", 9, 3, second, false},
  };
  for (const Step& s : steps) {
    set_remote_field(h, first, s.first_field);
    set_remote_field(h, second, s.second_field);
    Tracker tr(h);
    for (int k = 0; k < 8; ++k) {
      for (int p : t.sources) {
        if (s.single) idle();
        tr.send(p, adaptive_packet(h, p, kChoiceDst, k & 1, h.rng.range(0, 4), false));
        if (!s.single)
          tr.send(p, adaptive_packet(h, p, kChoiceDst, 1 - (k & 1), h.rng.range(0, 4), true));
        if (s.single) h.drain();
      }
      h.drain();
    }
    int adaptive = 0, ordered = 0;
    for (auto& kv : tr.seen) {
      const Seen& x = kv.second;
      int want = x.ordered ? first : s.want;
      if (!x.out || x.valiant || x.out_port != want) {
        error("%s: %s packet %u from in %d %s on out %d%s, expected minimal on out %d", s.name,
              x.ordered ? "ordered" : "adaptive", kv.first, x.in_port,
              x.out ? "left" : "did not leave", x.out_port, x.valiant ? " Valiant" : "", want);
        continue;
      }
      ++(x.ordered ? ordered : adaptive);
    }
    info("%s: %d adaptive packets on out %d, %d ordered on out %d", s.name, adaptive, s.want,
         ordered, first);
  }
  set_remote_field(h, first, 0);
  set_remote_field(h, second, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// One hysteresis bit per input and minimal port
// ----------------------------------------------------------------------------
// Group 2 leaves on the first global port, group 3 on the second and every
// other group on the local port, all with hop count 1. ADAPT_BIAS 64 and
// ADAPT_HYST 40 as in adapt-hyst, so field 12 sets the bit of a minimal port,
// field 0 clears it and field 4 lies inside the band. A Valiant candidate on
// the other global port is either as cheap as the local one (field 0) or
// dearer than the band (field 12), so every head inside the band must follow
// the bit of its own input and minimal port.
constexpr uint32_t kBitFirst  = 2;
constexpr uint32_t kBitSecond = 3;

static void bit_tables(Harness& h, const Topo& t) {
  for (int b = 0; b < 2; ++b) {
    one_hop_groups(h.cfg.bank[b], [&](uint32_t g) {
      if (g == kBitFirst) return t.globals[0];
      if (g == kBitSecond) return t.globals[1];
      return t.locals[0];
    });
  }
}

static void bit_round(Harness& h, const std::vector<int>& sources, uint32_t group,
                      const char* step, bool want_valiant) {
  int minimal_port = h.cfg.bank[h.cfg.selected].group[group].port0;
  Tracker tr(h);
  for (int k = 0; k < 6; ++k) {
    for (int p : sources)
      tr.send(p, adaptive_packet(h, p, group, k & 1, h.rng.range(0, 2), false));
    h.drain();
  }
  int valiant = 0;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (!s.out) {
      error("%s: packet %u from in %d did not leave", step, kv.first, s.in_port);
      continue;
    }
    if (s.valiant) ++valiant;
    if (s.valiant != want_valiant || (!s.valiant && s.out_port != minimal_port))
      error("%s: packet %u to group %u from in %d left %s on out %d, expected %s", step,
            kv.first, group, s.in_port, s.valiant ? "Valiant" : "minimal", s.out_port,
            want_valiant ? "Valiant" : "minimal");
  }
  info("%s: %zu packets to group %u, %d Valiant", step, tr.seen.size(), group, valiant);
}

void test_adapt_hyst_ports(Harness& h) {
  Topo t = config_choice(h);
  bit_tables(h, t);
  AdaptCfg& a = h.cfg.adapt;
  a.bias = 64;
  a.hyst = 40;
  a.reroute_timeout = 0;
  h.start([&] { h.program_adaptive(); });
  int first = t.globals[0];
  int second = t.globals[1];
  std::vector<int> both = t.sources;
  std::vector<int> endpoint = {t.endpoints[0]};
  std::vector<int> local = {t.locals[0]};

  auto fields = [&](int f0, int f1) {
    set_remote_field(h, first, f0);
    set_remote_field(h, second, f1);
  };

  // per minimal port
  fields(0, 0);
  bit_round(h, both, kBitFirst, "clear, first port", false);
  bit_round(h, both, kBitSecond, "clear, second port", false);
  fields(12, 0);
  bit_round(h, both, kBitFirst, "first port at field 12", true);
  fields(12, 4);
  bit_round(h, both, kBitSecond, "second port in the band, its bit clear", false);
  fields(4, 0);
  bit_round(h, both, kBitFirst, "first port in the band, its bit still set", true);
  fields(0, 12);
  bit_round(h, both, kBitSecond, "second port at field 12", true);
  bit_round(h, both, kBitFirst, "first port at field 0", false);
  fields(4, 12);
  bit_round(h, both, kBitFirst, "first port in the band, its bit clear", false);
  fields(0, 4);
  bit_round(h, both, kBitSecond, "second port in the band, its bit still set", true);

  // per input
  const std::vector<int>* order[2][2] = {{&endpoint, &local}, {&local, &endpoint}};
  for (auto& pair : order) {
    const std::vector<int>& setter = *pair[0];
    const std::vector<int>& other = *pair[1];
    fields(0, 0);
    bit_round(h, both, kBitFirst, "clear before the input step", false);
    fields(12, 0);
    bit_round(h, setter, kBitFirst, "first port at field 12 from one input", true);
    fields(4, 0);
    bit_round(h, other, kBitFirst, "first port in the band from the other input", false);
    bit_round(h, setter, kBitFirst, "first port in the band from the input that set it", true);
  }
  fields(0, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Cheaper of two Valiant candidates
// ----------------------------------------------------------------------------
// GROUP_COUNT 4 and G 0, so a head to group 1 has groups 2 and 3 as its only
// Valiant candidates. Group 1 leaves on the first global port and both
// global neighbors report field 15. One candidate group leaves on the second
// global port, whose cost (metric 240 or more, hop count 2) exceeds the
// minimal cost by more than ADAPT_HYST, and the other on the idle local port.
// A head may go Valiant only through the local candidate, and it stays
// minimal when that candidate is not among its slots.
void test_adapt_valiant_pick(Harness& h) {
  Topo t = config_adaptive(h, 4, 0);
  int first = t.globals[0];
  int second = t.globals[1];
  int local = t.locals[0];
  for (int b = 0; b < 2; ++b) {
    one_hop_groups(h.cfg.bank[b], [&](uint32_t g) { return g <= 1 ? first : local; });
    // bank 1 sends group 2 through the second global port, bank 0 group 3
    h.cfg.bank[b].group[b == 1 ? 2 : 3].port0 = uint8_t(second);
  }
  for (int g : t.globals) {
    h.rx[g].delay_min = 20;
    h.rx[g].delay_max = 40;
  }
  h.cfg.adapt.reroute_timeout = 0;
  h.start([&] { h.program_adaptive(); });
  set_remote_field(h, first, 15);
  set_remote_field(h, second, 15);

  for (int phase = 0; phase < 2; ++phase) {
    if (phase == 1) {
      h.drain();
      h.program_bank(0);
      h.swap_bank(0);
    }
    uint32_t dear = h.cfg.selected == 1 ? 2 : 3;
    uint32_t cheap = 5 - dear;
    Tracker tr(h);
    for (int k = 0; k < 24; ++k) {
      for (int p : t.sources)
        tr.send(p, adaptive_packet(h, p, 1, k & 1, h.rng.range(0, 2), false));
      h.drain();
    }
    int via_cheap = 0, minimal = 0;
    for (auto& kv : tr.seen) {
      const Seen& s = kv.second;
      if (!s.out) {
        error("bank %d: packet %u from in %d did not leave", h.cfg.selected, kv.first,
              s.in_port);
        continue;
      }
      if (!s.valiant && s.out_port == first)
        ++minimal;
      else if (s.valiant && s.inter == cheap && s.out_port == local)
        ++via_cheap;
      else
        error("bank %d: packet %u from in %d left on out %d, %s through group %u, expected "
              "minimal on out %d or Valiant through group %u on out %d",
              h.cfg.selected, kv.first, s.in_port, s.out_port,
              s.valiant ? "Valiant" : "minimal", s.inter, first, cheap, local);
    }
    info("bank %d: %zu packets to group 1, %d Valiant through group %u, %d minimal, none "
         "through group %u",
         h.cfg.selected, tr.seen.size(), via_cheap, cheap, minimal, dear);
    if (via_cheap == 0)
      error("bank %d: no packet went Valiant through group %u", h.cfg.selected, cheap);
  }
  set_remote_field(h, first, 0);
  set_remote_field(h, second, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Age of the missing credit term at the inputs
// ----------------------------------------------------------------------------
// CREDIT_REF 15 with every shift 0 gives the minimal port a metric of 15 at
// zero credits and 0 once it holds 15. With ADAPT_BIAS 4 and ADAPT_HYST 2 a
// head goes Valiant on the idle Valiant port at zero credits and stays
// minimal at 15. The minimal port is retrained with no advertisement before
// each head, its neighbor returns 15 credits of VC 4 in one message in cycle
// T, and a one-flit response enters in cycle T + d. As in cong-stale, every
// head from d = 2 on must stay minimal. Each port in turn is the minimal
// port, with the endpoint and local sources on the two ports after the
// global ones, so every output is measured from two inputs.
static void retrain(Harness& h, int port, bool advertise) {
  h.drain();
  h.rx[port].advertise = advertise;
  h.link[port].down_until = h.cycle + 20;
  h.run_until([&] { return !h.link[port].core_up; }, 200, "port down");
  h.run_until([&] { return h.link[port].core_up; }, 2000, "port up");
}

static void script_shared(Harness& h, int port, int n) {
  while (n > 0) {
    int count = std::min(n, 15);
    h.rx[port].schedule({h.cycle + 4, 0, 1, count, false});
    n -= count;
  }
}

static void stale_layout(Harness& h, int minimal_port, int valiant_port, int endpoint, int local) {
  h.drain();
  SwitchCfg& c = h.cfg;
  for (int p = 0; p < h.P; ++p) c.role[p] = kGlobal;
  c.role[endpoint] = kEndpoint;
  c.role[local] = kLocal;
  h.program_switch();
  int nb = 1 - c.selected;
  one_hop_groups(c.bank[nb],
                 [&](uint32_t g) { return g == kChoiceDst ? minimal_port : valiant_port; });
  h.program_bank(nb);
  h.swap_bank(nb);
}

void test_cong_stale_credit(Harness& h) {
  config_choice(h);
  AdaptCfg& a = h.cfg.adapt;
  a.credit_ref = 15;
  a.shift_missing = 0;
  a.bias = 4;
  a.hyst = 2;
  a.reroute_timeout = 0;
  for (int p = 0; p < h.P; ++p) {
    h.rx[p].delay_min = 20;
    h.rx[p].delay_max = 40;
  }
  h.start([&] { h.program_adaptive(); });
  const int first_offset = -3;
  const int last_offset = 8;
  const int must_from = 2;
  const int vc = 4;

  int layouts = std::min(h.P, 4);
  for (int k = 0; k < layouts; ++k) {
    int minimal_port = (k + 2) % h.P;
    int valiant_port = (k + 3) % h.P;
    std::vector<int> sources = {k, (k + 1) % h.P};
    stale_layout(h, minimal_port, valiant_port, sources[0], sources[1]);
    Receiver& r = h.rx[minimal_port];

    for (int p : sources) {
      int crossover = last_offset + 1;
      for (int d = first_offset; d <= last_offset; ++d) {
        retrain(h, minimal_port, false);
        h.run_until(
            [&] { return h.rx[valiant_port].quiet() && held_credits(h, valiant_port) == 512; },
            2000, "the Valiant port idle");
        h.run(8);
        if (held_credits(h, minimal_port) != 0)
          error("testbench: minimal port holds %d credits before the message",
                held_credits(h, minimal_port));

        uint64_t at = r.schedule({g_cycle + 40, vc, 0, 15, false});
        uint64_t enter = uint64_t(int64_t(at) + d);
        uint64_t head_at = 0;
        Tracker tr(h);
        h.tx[p].hold = [&](const TxPacket&) { return h.cycle < enter; };
        h.tx[p].on_head = [&](const TxPacket&) { head_at = g_cycle; };
        tr.send(p, adaptive_packet(h, p, kChoiceDst, vc >> 2, 0, false));
        h.run_until([&] { return h.tx[p].idle(); }, 200, "the head sent");
        h.tx[p].hold = nullptr;
        h.tx[p].on_head = nullptr;
        h.drain();

        if (head_at != enter)
          error("testbench: head entered in cycle %llu, planned for %llu",
                (unsigned long long)head_at, (unsigned long long)enter);
        const Seen& s = tr.seen.begin()->second;
        if (!s.out) {
          error("in %d, offset %d: the head did not leave", p, d);
          continue;
        }
        debug("in %d, offset %d: %s", p, d, s.valiant ? "Valiant" : "minimal");
        if (!s.valiant && crossover > d) crossover = d;
        if (d >= must_from && s.valiant)
          error("out %d to in %d: head entering %d cycles after 15 credits reached the minimal "
                "port left Valiant on out %d",
                minimal_port, p, d, s.out_port);
      }
      info("out %d to in %d: first minimal head at offset %d, required from offset %d",
           minimal_port, p, crossover, must_from);
    }
    retrain(h, minimal_port, true);
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Valiant choice without a legal level
// ----------------------------------------------------------------------------
// Group kChoiceDst leaves on the first global port at field 15, and every
// other group on the endpoint port, where a head in its source phase has no
// level (section 5.3). A head whose costs choose a Valiant candidate is
// therefore dropped as unroutable, and one whose slots hold no candidate
// stays minimal. Dropped heads are not counted in CNT_NONMIN or CNT_REVISED
// (section 5.5). Ordered heads to the same group are never dropped.
void test_adapt_no_level(Harness& h) {
  Topo t = config_choice(h);
  int endpoint = t.endpoints[0];
  int first = t.globals[0];
  for (int b = 0; b < 2; ++b)
    for (uint32_t g = 0; g < 512; ++g)
      if (g != kChoiceDst) h.cfg.bank[b].group[g].port0 = uint8_t(endpoint);
  h.cfg.adapt.reroute_timeout = 0;
  h.start([&] { h.program_adaptive(); });
  set_remote_field(h, first, 15);

  std::vector<uint32_t> nonmin_before, revised_before;
  for (int p : t.sources) {
    nonmin_before.push_back(h.read_ok(reg::port_reg(p, reg::kCntNonmin)));
    revised_before.push_back(h.read_ok(reg::port_reg(p, reg::kCntRevised)));
  }
  size_t log_base = h.log.size();
  Tracker tr(h);
  for (int k = 0; k < 8; ++k) {
    for (int round = 0; round < 2; ++round)
      for (int p : t.sources)
        tr.send(p, adaptive_packet(h, p, kChoiceDst, round, h.rng.range(0, 4), k & 1));
    h.drain();
    h.read_log();
  }

  std::map<int, int> dropped, minimal, ordered;
  for (auto& kv : tr.seen) {
    const Seen& s = kv.second;
    if (s.ordered) {
      if (!s.out || s.valiant || s.out_port != first)
        error("ordered packet %u from in %d %s on out %d, expected minimal on out %d", kv.first,
              s.in_port, s.out ? "left" : "did not leave", s.out_port, first);
      else
        ++ordered[s.in_port];
      continue;
    }
    if (!s.out)
      ++dropped[s.in_port];
    else if (!s.valiant && s.out_port == first)
      ++minimal[s.in_port];
    else
      error("packet %u from in %d left on out %d%s, expected minimal on out %d or a drop",
            kv.first, s.in_port, s.out_port, s.valiant ? " Valiant" : "", first);
  }
  std::map<int, int> logged;
  for (size_t i = log_base; i < h.log.size(); ++i)
    if (h.log[i].code == kUnroutable) ++logged[h.log[i].port];
  for (size_t i = 0; i < t.sources.size(); ++i) {
    int p = t.sources[i];
    uint32_t dn = h.read_ok(reg::port_reg(p, reg::kCntNonmin)) - nonmin_before[i];
    uint32_t dr = h.read_ok(reg::port_reg(p, reg::kCntRevised)) - revised_before[i];
    info("in %d: %d adaptive packets dropped, %d minimal, %d ordered minimal, %d UNROUTABLE "
         "entries, CNT_NONMIN +%u, CNT_REVISED +%u",
         p, dropped[p], minimal[p], ordered[p], logged[p], dn, dr);
    if (dropped[p] == 0) error("in %d: no adaptive packet was dropped", p);
    if (logged[p] != dropped[p])
      error("in %d: %d UNROUTABLE entries for %d dropped packets", p, logged[p], dropped[p]);
    if (dn != 0 || dr != 0)
      error("in %d: CNT_NONMIN rose by %u and CNT_REVISED by %u with no packet sent "
            "nonminimally",
            p, dn, dr);
  }
  set_remote_field(h, first, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Edges of the hysteresis band
// ----------------------------------------------------------------------------
// CREDIT_REF 100 with every shift 0, ADAPT_BIAS 20 and ADAPT_HYST 5. The
// Valiant port is idle, so every Valiant cost is exactly 20, and the
// minimal cost is 100 less the credits that the minimal port holds in its
// shared pool. Its neighbor holds every flit it takes, so ordered one-flit
// packets lower those credits one at a time and give_back raises them. The
// bit is set only above a minimal cost of 25 and cleared only below 15.
void test_adapt_hyst_edge(Harness& h) {
  Topo t = config_choice(h);
  AdaptCfg& a = h.cfg.adapt;
  a.credit_ref = 100;
  a.shift_missing = 0;
  a.bias = 20;
  a.hyst = 5;
  a.reroute_timeout = 0;
  h.start([&] { h.program_adaptive(); });
  int first = t.globals[0];
  int second = t.globals[1];
  Receiver& r = h.rx[first];
  const int vc = 4;

  auto settle = [&](int credits) {
    h.run_until(
        [&] {
          return held_credits(h, first) == credits && r.script.empty() &&
                 h.rx[second].quiet() && held_credits(h, second) == 512;
        },
        2000, "the credits of the step");
    h.run(8);
  };
  auto head = [&](int p, int credits, const char* step, bool want_valiant) {
    settle(credits);
    Tracker tr(h);
    TxPacket pk = adaptive_packet(h, p, kChoiceDst, vc >> 2, 0, false);
    uint32_t id = pk.id;
    tr.send(p, std::move(pk));
    h.run_until([&] { return tr.seen[id].out; }, 2000, "the head out");
    const Seen& s = tr.seen[id];
    info("in %d, %s: minimal cost %d, %s", p, step, 100 - credits,
         s.valiant ? "Valiant" : "minimal");
    if (s.valiant != want_valiant)
      error("in %d, %s: head left %s on out %d with minimal cost %d and Valiant cost 20, "
            "expected %s",
            p, step, s.valiant ? "Valiant" : "minimal", s.out_port, 100 - credits,
            want_valiant ? "Valiant" : "minimal");
    if (s.out && !s.valiant) {
      h.run_until([&] { return r.held_manual() > 0; }, 200, "the head at the neighbor");
      r.give_back(1, h.cycle + 1);
    }
  };
  auto consume = [&](int p, int n) {
    int before = r.held_manual();
    for (int k = 0; k < n; ++k) h.send(p, adaptive_packet(h, p, kChoiceDst, vc >> 2, 0, true));
    h.run_until([&] { return r.held_manual() == before + n; }, 2000, "the ordered flits held");
  };

  for (int p : t.sources) {
    retrain(h, first, false);
    r.manual = true;
    script_shared(h, first, 86);
    head(p, 86, "cost 14 from a clear bit", false);
    consume(p, 11);
    head(p, 75, "cost 25, at the upper edge", false);
    consume(p, 1);
    head(p, 74, "cost 26, above the upper edge", true);
    r.give_back(11, h.cycle + 1);
    head(p, 85, "cost 15, at the lower edge", true);
    r.give_back(1, h.cycle + 1);
    head(p, 86, "cost 14, below the lower edge", false);
    settle(86);
    r.manual = false;
  }
  retrain(h, first, true);
  h.finish();
}

// ----------------------------------------------------------------------------
// Valiant slots against the draw model
// ----------------------------------------------------------------------------
// Group kSlotDst alone leaves on the first global port, whose neighbor
// reports field 15, and every other group leaves on the second global port
// with hop count 1. Every Valiant candidate then costs the same and far less
// than the minimal route, so a head with a candidate goes Valiant through the
// group of its first candidate in slot order (slot 0 wins the tie), and a
// head with none stays minimal. Credits of the global ports return after 20
// to 40 cycles, which keeps the metric of the second port low.
constexpr uint32_t kSlotDst = 1;

static Topo config_slots(Harness& h, uint32_t groups) {
  Topo t = config_adaptive(h, groups, 0, int(kSlotDst));
  for (int g : t.globals) {
    h.rx[g].delay_min = 20;
    h.rx[g].delay_max = 40;
  }
  return t;
}

struct SlotTally {
  int judged = 0;
  int valiant = 0;
  int minimal = 0;
  int not_candidate = 0;
  int wrong_choice = 0;
  int wrong_kind = 0;
  int unknown = 0;
};

// One adaptive packet against the head record of the model: a Valiant
// intermediate group must be a candidate, and it must be the first one.
static const HeadDraws* judge_head(Harness& h, const char* name, uint32_t id, const Seen& s,
                                   SlotTally& n) {
  const HeadDraws* r = h.valiant->head(id);
  if (!r || !r->known || !r->adaptive || (s.out && r->taken != s.t_head)) {
    ++n.unknown;
    error("%s: packet %u from in %d (head in @%llu) has no adaptive head record in the model",
          name, id, s.in_port, (unsigned long long)s.t_head);
    return nullptr;
  }
  if (!s.out) {
    error("%s: packet %u from in %d did not leave", name, id, s.in_port);
    return nullptr;
  }
  ++n.judged;
  uint32_t group = h.valiant->group_in_force(r->routed);
  for (int k = 0; k < r->count; ++k) {
    const Candidate& c = r->candidates[size_t(k)];
    if (c.group == group || c.group == s.group)
      error("%s: model gives packet %u candidate group %u with G %u and dst_group %u", name, id,
            c.group, group, s.group);
    if (c.port != r->candidates[0].port || c.hops != r->candidates[0].hops)
      error("testbench: candidates of packet %u differ in port or hop count", id);
  }
  std::string cands;
  for (int k = 0; k < r->count; ++k)
    cands += " " + std::to_string(r->candidates[size_t(k)].group) + " (slot " +
             std::to_string(r->candidates[size_t(k)].slot) + ", drawn @" +
             std::to_string(r->candidates[size_t(k)].drawn) + ")";
  if (s.valiant) {
    ++n.valiant;
    bool member = false;
    for (int k = 0; k < r->count; ++k) member |= r->candidates[size_t(k)].group == s.inter;
    if (!member) {
      ++n.not_candidate;
      error("%s: packet %u from in %d routed @%llu went Valiant through group %u, model "
            "candidates:%s",
            name, id, s.in_port, (unsigned long long)r->routed, s.inter,
            cands.empty() ? " none" : cands.c_str());
    } else if (s.inter != r->candidates[0].group) {
      ++n.wrong_choice;
      error("%s: packet %u from in %d routed @%llu went through group %u, expected the first "
            "candidate of%s",
            name, id, s.in_port, (unsigned long long)r->routed, s.inter, cands.c_str());
    }
  } else {
    ++n.minimal;
    if (r->count > 0) {
      ++n.wrong_kind;
      error("%s: packet %u from in %d routed @%llu stayed minimal with candidates%s", name, id,
            s.in_port, (unsigned long long)r->routed, cands.c_str());
    }
  }
  return r;
}

// Packets of the tracker in the order their heads were routed, per input.
static std::map<int, std::vector<std::pair<uint32_t, const HeadDraws*>>> by_input(
    Harness& h, const Tracker& tr) {
  std::map<int, std::vector<std::pair<uint32_t, const HeadDraws*>>> out;
  for (const auto& kv : tr.seen) {
    const HeadDraws* r = h.valiant->head(kv.first);
    if (r) out[kv.second.in_port].push_back({kv.first, r});
  }
  for (auto& kv : out)
    std::sort(kv.second.begin(), kv.second.end(),
              [](const auto& a, const auto& b) { return a.second->routed < b.second->routed; });
  return out;
}

// Adaptive heads from the endpoint and the local input to group kSlotDst,
// with GROUP_COUNT 8 and G 0, so a slot holds kSlotDst after about one fetch
// in seven. Such a slot is costed by the next head and fetched again before
// the head after it, which then has it as a candidate again. The LFSR runs
// from its reset seed.
void test_valiant_slot(Harness& h) {
  Topo t = config_slots(h, 8);
  h.valiant_on();
  h.start();
  set_remote_field(h, t.globals[0], 15);

  const int per_input = 300;
  const int first_few = 4;
  std::vector<int> inputs = {t.endpoints[0], t.locals[0]};
  std::vector<int> sent(inputs.size(), 0);
  std::vector<uint64_t> next_at(inputs.size(), 0);
  Tracker tr(h);
  bool more = true;
  while (more) {
    more = false;
    for (size_t i = 0; i < inputs.size(); ++i) {
      int in = inputs[i];
      if (sent[i] >= per_input) continue;
      more = true;
      if (h.tx[in].queued() > 0 || h.cycle < next_at[i]) continue;
      tr.send(in, adaptive_packet(h, in, kSlotDst, h.rng.range(0, 1), h.rng.range(0, 2), false));
      ++sent[i];
      next_at[i] = h.cycle + uint64_t(h.rng.range(1, 9));
    }
    h.step();
  }
  h.drain();

  SlotTally n;
  int counted = 0, two = 0, one = 0, none = 0;
  int held_dst = 0, refetched = 0, decided = 0;
  for (auto& kv : by_input(h, tr)) {
    const auto& list = kv.second;
    for (size_t k = 0; k < list.size(); ++k) {
      uint32_t id = list[k].first;
      const HeadDraws* r = judge_head(h, "valiant-slot", id, tr.seen.at(id), n);
      if (!r) continue;
      if (k >= size_t(first_few)) {
        ++counted;
        (r->count == 2 ? two : r->count == 1 ? one : none)++;
      }
      if (k == 0) continue;

      // a slot that held dst_group at the last head
      const HeadDraws* last = list[k - 1].second;
      for (int j = 0; j < 2; ++j) {
        const Slot& was = last->slots[size_t(j)];
        if (!last->costed[size_t(j)] || was.group != kSlotDst) continue;
        ++held_dst;
        const Slot& now = r->slots[size_t(j)];
        if (now.drawn == was.drawn) continue;
        ++refetched;
        if (r->count > 0 && r->candidates[0].slot == j) ++decided;
      }
    }
  }
  fprintf(stdout,
          "valiant-slot: %d heads judged, %d Valiant, %d minimal; after the first %d of each "
          "input %d heads had two candidates, %d one and %d none; %d slots held dst_group at "
          "a head, %d of them fetched again by the next head, %d times its first candidate\n",
          n.judged, n.valiant, n.minimal, first_few, two, one, none, held_dst, refetched,
          decided);
  if (n.judged != 2 * per_input)
    error("valiant-slot: %d of %d heads judged", n.judged, 2 * per_input);
  if (two * 2 < counted)
    error("valiant-slot: only %d of %d heads after the first few had two candidates", two,
          counted);
  if (n.valiant < per_input)
    error("valiant-slot: only %d packets went Valiant", n.valiant);
  if (held_dst < 40 || refetched < 30 || decided < 15)
    error("valiant-slot: too few slots holding dst_group seen (%d held, %d fetched again, %d "
          "decided the route)",
          held_dst, refetched, decided);
  if (h.valiant->late)
    error("valiant-slot: %d writes or flits reached the model after their cycle", h.valiant->late);
  set_remote_field(h, t.globals[0], 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// Draws around GROUP_COUNT and SWITCH_ID writes
// ----------------------------------------------------------------------------
// Adaptive heads to group kSlotDst from the endpoint and the local input
// arrive every one to four cycles, so the slots are costed by nearly every
// head and fetched in the idle cycles between. In the middle of this traffic
// GROUP_COUNT is written from 4 to 8 and back and SWITCH_ID from group 0 to 2
// and back, and LFSR_SEED now and then. The draws of cycles A + 2 and A + 3
// after a write accepted in cycle A still use the old GROUP_COUNT, and that
// of A + 2 the old G. Every packet is judged against the model, and a packet
// counts as compared in a window when a slot that it saw was filled by a draw
// of cycles A to A + 4.
struct DrawWindow {
  uint64_t accepted;
  uint16_t addr;
  uint32_t data;
};

void test_draw_write(Harness& h) {
  Topo t = config_slots(h, 4);
  h.cfg.adapt.lfsr_seed = 0xace1;
  h.cfg.adapt.reroute_timeout = 0;
  h.valiant_on();
  h.start([&] { h.program_adaptive(); });
  set_remote_field(h, t.globals[0], 15);

  // The scoreboard and the sources take a value from the cycle it is in
  // force, so endpoint heads carry the G of their cycle as src_group.
  std::vector<DrawWindow> windows;
  std::vector<DrawWindow> pending;
  h.write_accept_hooks.push_back([&](const Harness::RegWrite& w) {
    if (w.addr != reg::kSwitchId && w.addr != reg::kGroupCount) return;
    windows.push_back({w.accepted, w.addr, w.data});
    pending.push_back({w.accepted, w.addr, w.data});
  });
  std::vector<int> inputs = {t.endpoints[0], t.locals[0]};
  std::vector<uint64_t> next_at(inputs.size(), 0);
  Tracker tr(h);
  bool running = true;
  h.hooks.push_back([&] {
    for (auto it = pending.begin(); it != pending.end();) {
      if (it->accepted + 2 > h.cycle + 1) {
        ++it;
        continue;
      }
      if (it->addr == reg::kSwitchId)
        h.cfg.my_group = it->data & MR_SWITCH_ID_GROUP_MASK;
      else
        h.cfg.group_count = it->data & MR_GROUP_COUNT_MASK;
      it = pending.erase(it);
    }
    if (running) {
      for (size_t i = 0; i < inputs.size(); ++i) {
        int in = inputs[i];
        if (h.tx[in].queued() > 0 || h.cycle < next_at[i]) continue;
        tr.send(in,
                adaptive_packet(h, in, kSlotDst, h.rng.range(0, 1), h.rng.range(0, 1), false));
        next_at[i] = h.cycle + uint64_t(h.rng.range(1, 4));
      }
    }
    uint32_t group = h.valiant->group_in_force(h.cycle + 1);
    for (auto& queue : h.tx[t.endpoints[0]].queue) {
      for (TxPacket& p : queue) {
        Header hd = Header::unpack(p.flits[0].header());
        hd.src_group = group;
        p.flits[0].set_header(hd.pack());
      }
    }
  });

  const int rounds = 40;
  auto settle = [&] { h.run(uint64_t(h.rng.range(30, 120))); };
  h.run(200);
  for (int round = 0; round < rounds; ++round) {
    h.write_ok(reg::kGroupCount, 8);
    settle();
    h.write_ok(reg::kGroupCount, 4);
    settle();
    h.write_ok(reg::kSwitchId, 2);
    settle();
    h.write_ok(reg::kSwitchId, 0);
    settle();
    if (round % 8 == 7) {
      h.write_ok(reg::kLfsrSeed, round == 15 ? 0 : h.rng.u32() & 0xffff);
      settle();
    }
  }
  running = false;
  h.drain();

  // every packet against the model
  SlotTally n;
  int compared = 0, compared_valiant = 0, differs = 0;
  int by_offset[5] = {};
  for (auto& kv : tr.seen) {
    const HeadDraws* r = judge_head(h, "draw-write", kv.first, kv.second, n);
    if (!r) continue;
    bool in_window = false, plain = false;
    for (int j = 0; j < 2; ++j) {
      const Slot& s = r->slots[size_t(j)];
      if (!s.full) continue;
      for (const DrawWindow& w : windows) {
        if (s.drawn < w.accepted || s.drawn > w.accepted + 4) continue;
        in_window = true;
        ++by_offset[s.drawn - w.accepted];
        const Draw* d = h.valiant->draw(s.drawn);
        if (d && d->plain_differs()) plain = true;
      }
    }
    if (!in_window) continue;
    ++compared;
    if (kv.second.valiant) ++compared_valiant;
    if (plain) ++differs;
  }
  fprintf(stdout,
          "draw-write: %zu windows, %d heads judged (%d Valiant, %d minimal), %d saw a slot "
          "filled in a window (%d of them Valiant), %d a draw that the values of its own "
          "cycle would have changed; slots by cycle A to A + 4: %d %d %d %d %d\n",
          windows.size(), n.judged, n.valiant, n.minimal, compared, compared_valiant, differs,
          by_offset[0], by_offset[1], by_offset[2], by_offset[3], by_offset[4]);
  if (windows.size() != size_t(4 * rounds))
    error("draw-write: %zu writes seen, %d made", windows.size(), 4 * rounds);
  if (n.judged != int(tr.seen.size()))
    error("draw-write: %d of %zu heads judged", n.judged, tr.seen.size());
  if (compared_valiant < 100 || differs < 20 || by_offset[2] < 10 || by_offset[3] < 10)
    error("draw-write: too few packets compared in the windows (%d Valiant, %d with a changed "
          "draw, %d and %d from A + 2 and A + 3)",
          compared_valiant, differs, by_offset[2], by_offset[3]);
  if (h.valiant->late)
    error("draw-write: %d writes or flits reached the model after their cycle", h.valiant->late);
  set_remote_field(h, t.globals[0], 0);
  h.finish();
}

}  // namespace tb
