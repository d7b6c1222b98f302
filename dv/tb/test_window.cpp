// ============================================================================
// test_window.cpp : request window stress tests
// ============================================================================
#include <algorithm>
#include <map>
#include <set>

#include "test_lib.h"

namespace tb {

// ----------------------------------------------------------------------------
// Packet ledger
// ----------------------------------------------------------------------------
struct Record {
  int in_port = 0;
  int in_vc = 0;
  int kind = 0;
  bool started = false;
  bool out = false;
  bool done = false;
  uint64_t t_in = 0;
  uint64_t t_out = 0;
  int out_port = -1;
  int out_vc = -1;
  bool valiant = false;
  int group = -1;
};

class Ledger {
 public:
  explicit Ledger(Harness& h) : h_(h) {
    for (int p = 0; p < h.P; ++p)
      h.tx[p].on_head = [this](const TxPacket& t) {
        auto it = records.find(t.id);
        if (it == records.end()) return;
        it->second.started = true;
        it->second.t_in = h_.cycle;
      };
    h.sb.on_head_out = [this](const Expect& e, int port) {
      auto it = records.find(e.id);
      if (it == records.end()) return;
      Record& r = it->second;
      r.out = true;
      r.t_out = h_.cycle;
      r.out_port = port;
      r.out_vc = e.rx_vc;
      r.valiant = e.rx_valiant == 1;
      if (e.rx_valiant == 2)
        error("packet %u leaves on out %d vc %d, which fits a minimal and a Valiant route", e.id,
              port, e.rx_vc);
      if (on_out) on_out(e.id, r);
    };
    h.sb.on_tail_out = [this](const Expect& e, int) {
      auto it = records.find(e.id);
      if (it != records.end()) it->second.done = true;
    };
  }

  ~Ledger() {
    for (Sender& t : h_.tx) {
      t.on_head = nullptr;
      t.hold = nullptr;
    }
    h_.sb.on_head_out = nullptr;
    h_.sb.on_tail_out = nullptr;
  }

  uint32_t send(int port, TxPacket p, int kind, int group = -1) {
    Record r;
    r.in_port = port;
    r.in_vc = p.vc;
    r.kind = kind;
    r.group = group;
    uint32_t id = p.id;
    records[id] = r;
    h_.send(port, std::move(p));
    return id;
  }

  // head taken, tail not yet out
  int in_flight(int port, int vc, int kind = -1) const {
    int n = 0;
    for (const auto& kv : records) {
      const Record& r = kv.second;
      if (r.in_port == port && (vc < 0 || r.in_vc == vc) && (kind < 0 || r.kind == kind) &&
          r.started && !r.done)
        ++n;
    }
    return n;
  }

  std::map<uint32_t, Record> records;
  std::function<void(uint32_t, const Record&)> on_out;

 private:
  Harness& h_;
};

// ----------------------------------------------------------------------------
// Cycles with out_ready low
// ----------------------------------------------------------------------------
class StallCount {
 public:
  void note(uint64_t cycle, bool ready) {
    if (low_.empty()) base_ = cycle;
    uint32_t before = low_.empty() ? 0 : low_.back();
    while (base_ + low_.size() < cycle) low_.push_back(before);
    low_.push_back(before + (ready ? 0 : 1));
  }

  // low cycles from cycle a up to, not including, cycle b
  uint64_t between(uint64_t a, uint64_t b) const { return at(b) - at(a); }

 private:
  uint64_t at(uint64_t cycle) const {
    if (low_.empty() || cycle <= base_) return 0;
    size_t i = size_t(cycle - base_) - 1;
    return i < low_.size() ? low_[i] : low_.back();
  }

  uint64_t base_ = 0;
  std::vector<uint32_t> low_;
};

// ============================================================================
// Window target limit
// ============================================================================
static const std::vector<int> kTargetRoles = {kEndpoint, kLocal, kEndpoint, kEndpoint};
constexpr int kTargetIn = 1;
constexpr int kTargetOut = 0;
constexpr int kSideOut = 2;
constexpr int kPassOut = 3;
constexpr uint32_t kGntCapFloor = 18;
constexpr int kPerVc = 6;
constexpr int kZeroLoad = 24;
constexpr int kLanePeriods = 8;

// One ordered flow set per input VC, so that flows never span VCs.
static TxPacket eject_on(Harness& h, int in_vc, int out_port, int length) {
  Header hd;
  head_for(h, out_port, kEjection, false, false, hd);
  hd = fill_source(h, hd, kTargetIn);
  hd.src_group = uint32_t(100 + in_vc);
  hd.cls = uint32_t(in_vc >> 2);
  hd.length = uint32_t(length);
  hd.ordered = h.rng.chance(0.3);
  TxPacket p = h.make_packet(hd, in_vc);
  RouteResult r = predict(h, kTargetIn, p);
  if (r.kind != RouteResult::kDeliver || r.out_port != out_port)
    error("testbench: packet for output %d from vc %d does not route there", out_port, in_vc);
  return p;
}

struct Backpressure {
  const char* name;
  std::function<bool(uint64_t)> ready;
};

// Every packet waits behind at most 3N others, N being the packets of the
// input in flight: N - 1 older ones, two later ones of the other class for
// each older one (two-request grants), and three at the row buffer turn. Each
// takes at most two ready cycles of the output, the rate of one lane for
// 1-flit packets. The zero-load latency and two lane periods are added.
static uint64_t wait_bound(int in_flight) { return kZeroLoad + kLanePeriods + 2 * 3 * in_flight; }

static void target_phase(Harness& h, const Backpressure& pressure, int min_len, int max_len,
                         int per_vc) {
  Ledger ledger(h);
  StallCount stalls;
  h.rx[kTargetOut].ready_fn = [&](uint64_t c) {
    bool r = pressure.ready(c);
    stalls.note(c, r);
    return r;
  };
  const uint64_t bound = wait_bound(kPerVc * kNumVcs);
  uint64_t worst = 0;
  int late = 0;
  int peak[2] = {0, 0};
  ledger.on_out = [&](uint32_t id, const Record& r) {
    uint64_t wait = r.t_out - r.t_in - stalls.between(r.t_in, r.t_out);
    worst = std::max(worst, wait);
    if (wait > bound && late++ < 5)
      error("%s: packet %u of vc %d waited %llu ready cycles, bound %llu", pressure.name, id,
            r.in_vc, (unsigned long long)wait, (unsigned long long)bound);
  };
  h.tx[kTargetIn].hold = [&](const TxPacket& p) {
    return ledger.in_flight(kTargetIn, p.vc) >= kPerVc;
  };
  h.hooks.push_back([&] {
    for (int cls = 0; cls < 2; ++cls) {
      int n = 0;
      for (int level = 0; level < 4; ++level) n += ledger.in_flight(kTargetIn, cls * 4 + level);
      peak[cls] = std::max(peak[cls], n);
    }
  });

  for (int k = 0; k < per_vc; ++k)
    for (int vc = 0; vc < kNumVcs; ++vc)
      ledger.send(kTargetIn, eject_on(h, vc, kTargetOut, h.rng.range(min_len, max_len)), 0);
  h.drain();

  h.hooks.pop_back();
  h.rx[kTargetOut].ready_fn = nullptr;
  for (const auto& kv : ledger.records)
    if (!kv.second.done) error("%s: packet %u did not leave", pressure.name, kv.first);
  info("%s, %d to %d payload flits: %zu packets, longest wait %llu ready cycles (bound %llu), "
       "at most %d and %d in flight per target",
       pressure.name, min_len, max_len, ledger.records.size(), (unsigned long long)worst,
       (unsigned long long)bound, peak[0], peak[1]);
}

// Output 0 is held by out_ready while every VC has four packets for it ahead
// of packets for outputs 2 and 3. Output 3 is in the other tile column, so
// its packets share no row buffer with output 0 and must leave during the
// hold. Output 2 shares the row buffer of output 0 and may wait.
static void pass_phase(Harness& h) {
  Ledger ledger(h);
  bool blocked = true;
  h.rx[kTargetOut].ready_fn = [&](uint64_t) { return !blocked; };
  const int blocked_per_vc = 4;
  const int pass_per_vc = 6;
  const int side_per_vc = 2;
  int passing = 0;
  for (int vc = 0; vc < kNumVcs; ++vc)
    for (int k = 0; k < blocked_per_vc; ++k)
      ledger.send(kTargetIn, eject_on(h, vc, kTargetOut, h.rng.range(0, 1)), kTargetOut);
  for (int k = 0; k < pass_per_vc; ++k) {
    for (int vc = 0; vc < kNumVcs; ++vc) {
      ledger.send(kTargetIn, eject_on(h, vc, kPassOut, h.rng.range(0, 1)), kPassOut);
      ++passing;
      if (k < side_per_vc)
        ledger.send(kTargetIn, eject_on(h, vc, kSideOut, h.rng.range(0, 1)), kSideOut);
    }
  }
  h.run_until([&] { return h.tx[kTargetIn].idle(); }, 2000, "the passing packets sent");

  // the input serves at least one packet every two cycles
  uint64_t limit = kZeroLoad + kLanePeriods + 2 * uint64_t(passing + side_per_vc * kNumVcs);
  uint64_t sent_at = h.cycle;
  bool all = h.run_until(
      [&] {
        for (const auto& kv : ledger.records)
          if (kv.second.kind == kPassOut && !kv.second.done) return false;
        return true;
      },
      limit, "the packets for output 3 while output 0 is held");
  int blocked_out = 0;
  for (const auto& kv : ledger.records)
    if (kv.second.kind == kTargetOut && kv.second.out) ++blocked_out;
  if (blocked_out) error("%d packets left output 0 while out_ready was low", blocked_out);
  info("pass: %d packets for output 3 %s within %llu cycles of the last flit in, output 0 held",
       passing, all ? "left" : "did not leave", (unsigned long long)(h.cycle - sent_at));

  blocked = false;
  h.drain();
  h.rx[kTargetOut].ready_fn = nullptr;
  for (const auto& kv : ledger.records)
    if (!kv.second.done) error("pass: packet %u did not leave", kv.first);
}

void test_window_target(Harness& h) {
  config_switch(h, kTargetRoles);
  set_neighbor_delays(h);
  // GNT_CAP at its floor keeps most packets in flight ungranted, so more
  // than four requests of one target wait at the window.
  h.start([&] { h.write_ok(reg::kGntCap, kGntCapFloor); });

  std::vector<Backpressure> patterns = {
      {"ready", [](uint64_t) { return true; }},
      {"ready 1 in 3", [](uint64_t c) { return c % 3 == 0; }},
      {"ready 1 in 8", [](uint64_t c) { return c % 8 == 0; }},
      {"random stall", [&h](uint64_t) { return h.rng.chance(0.4); }},
      {"bursts", [](uint64_t c) { return c % 64 >= 48; }},
  };
  for (const Backpressure& pressure : patterns) {
    target_phase(h, pressure, 0, 0, 24);
    target_phase(h, pressure, 1, 1, 24);
    target_phase(h, pressure, 0, 1, 24);
  }
  pass_phase(h);
  pass_phase(h);
  h.finish();
}

// ============================================================================
// Denials
// ============================================================================
constexpr int kEndpointIn = 0;
constexpr int kLocalIn = 1;
constexpr int kGlobalLow = 2;
constexpr int kGlobalHigh = 3;
constexpr uint32_t kBiasMax = 1023;
constexpr int kMoversInFlight = 8;

enum DenyKind { kMover, kWaiter, kBackground };

// Group g of held leaves on port g, every other group on rest.
static void deny_groups(Harness& h, int bank, const std::vector<int>& held, int rest) {
  Bank& k = h.cfg.bank[bank];
  for (uint32_t g = 0; g < 512; ++g) {
    GroupEntry& e = k.group[g];
    e = GroupEntry();
    e.port0 = uint8_t(rest);
    e.valid0 = true;
    e.hops = 1;
    e.known = true;
  }
  for (int port : held) k.group[size_t(port)].port0 = uint8_t(port);
}

// ADAPT_BIAS at its maximum keeps every Valiant cost above any minimal cost,
// so heads always go minimal and keep their alternate, and a packet leaves
// nonminimally only after a denial.
static void deny_config(Harness& h) {
  SwitchCfg& c = h.cfg;
  c.my_group = 0;
  c.my_switch = 0;
  c.group_count = 8;
  c.mask = 0;
  c.adapt = AdaptCfg();
  c.adapt.bias = kBiasMax;
  for (int p = 0; p < 64; ++p) c.role[p] = kEndpoint;
  c.role[kLocalIn] = kLocal;
  c.role[kGlobalLow] = kGlobal;
  c.role[kGlobalHigh] = kGlobal;
  for (int b = 0; b < 2; ++b) {
    Bank& k = c.bank[b];
    k = Bank();
    for (int e = 0; e < 64; ++e) k.ep[e] = {uint8_t(kEndpointIn), true, true};
    for (int s = 0; s < 32; ++s) k.sw[s] = {uint8_t(kLocalIn), true, true};
    deny_groups(h, b, {kGlobalLow}, kGlobalHigh);
  }
  set_neighbor_delays(h);
}

static TxPacket group_packet(Harness& h, int in_port, int in_vc, uint32_t dst_group,
                             bool ordered, bool intermediate) {
  Header hd;
  hd.dst_group = dst_group;
  hd.dst_switch = uint32_t(h.rng.range(0, 31));
  hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
  hd.cls = uint32_t(in_vc >> 2);
  hd.length = uint32_t(h.rng.range(0, 8));
  hd.ordered = ordered;
  if (intermediate) {
    hd.nonminimal = 1;
    hd.inter_group = h.cfg.my_group;
  }
  hd = fill_source(h, hd, in_port);
  return h.make_packet(hd, in_vc);
}

static TxPacket eject_from(Harness& h, int in_port, int in_vc) {
  Header hd;
  head_for(h, kEndpointIn, kEjection, false, false, hd);
  hd = fill_source(h, hd, in_port);
  hd.cls = uint32_t(in_vc >> 2);
  hd.length = uint32_t(h.rng.range(0, 8));
  return h.make_packet(hd, in_vc);
}

// Sends a packet after checking that it delivers and is adaptive exactly
// when it is a mover or background packet of an adaptive input VC.
static void deny_send(Harness& h, Ledger& ledger, int port, TxPacket p, int kind, bool adaptive) {
  uint64_t head = p.flits[0].header();
  int group = int(Header::unpack(head).dst_group);
  LegalSet s = legal_routes(h.cfg, h.cfg.bank[h.cfg.selected], port, p.vc, head);
  if (!s.must_deliver())
    error("testbench: packet from in %d vc %d may be dropped (%s)", port, p.vc, s.why.c_str());
  if ((adapt_point(h.cfg, port, p.vc, head) != kNotAdaptive) != adaptive)
    error("testbench: packet from in %d vc %d is %sadaptive", port, p.vc, adaptive ? "not " : "");
  ledger.send(port, std::move(p), kind, group);
}

// The link is retrained with neighbors that do not advertise, so the outputs
// start from zero counters.
static void starve(Harness& h, const std::vector<int>& ports) {
  h.drain();
  for (int p : ports) {
    h.rx[p].advertise = false;
    h.link[p].down_until = h.cycle + 20;
  }
  h.run_until(
      [&] {
        for (int p : ports)
          if (h.link[p].core_up) return false;
        return true;
      },
      200, "starved ports down");
  h.run_until(
      [&] {
        for (int p : ports)
          if (!h.link[p].core_up) return false;
        return true;
      },
      2000, "starved ports up");
}

static void feed(Harness& h, const std::vector<int>& ports) {
  for (int p : ports) {
    h.rx[p].advertise = true;
    h.rx[p].advertise_now();
  }
}

struct DenyPhase {
  const char* name;
  std::vector<int> held;
  int alternate;
  uint32_t timeout;
};

// Packets without an alternate route to a held output, at most two per
// input for a target that movers share, so that movers keep two slot places.
static void send_waiters(Harness& h, Ledger& ledger, const std::vector<int>& held) {
  for (int g : held) {
    uint32_t group = uint32_t(g);
    for (int k = 0; k < 2; ++k)
      deny_send(h, ledger, kEndpointIn, group_packet(h, kEndpointIn, 4, group, true, false),
                kWaiter, false);
    deny_send(h, ledger, kLocalIn, group_packet(h, kLocalIn, 4, group, true, false), kWaiter,
              false);
    deny_send(h, ledger, kLocalIn, group_packet(h, kLocalIn, 5, group, false, false), kWaiter,
              false);
    for (int vc : {2, 6})
      for (int k = 0; k < 3; ++k)
        deny_send(h, ledger, kLocalIn, group_packet(h, kLocalIn, vc, group, false, true), kWaiter,
                  false);
    int global_in = g == kGlobalLow ? kGlobalHigh : kGlobalLow;
    for (int vc : {0, 4})
      for (int k = 0; k < 3; ++k)
        deny_send(h, ledger, global_in, group_packet(h, global_in, vc, group, false, true),
                  kWaiter, false);
  }
}

static void deny_phase(Harness& h, const DenyPhase& phase, uint64_t traffic_cycles) {
  h.cfg.adapt.reroute_timeout = phase.timeout;
  h.program_adaptive();
  starve(h, phase.held);
  Ledger ledger(h);
  info("%s: outputs held from cycle %llu", phase.name, (unsigned long long)h.cycle);
  const int movers_from[] = {kEndpointIn, kLocalIn};
  uint32_t nonmin_before[2], revised_before[2];
  for (int i = 0; i < 2; ++i) {
    nonmin_before[i] = h.read_ok(reg::port_reg(movers_from[i], reg::kCntNonmin));
    revised_before[i] = h.read_ok(reg::port_reg(movers_from[i], reg::kCntRevised));
  }

  std::vector<uint32_t> other_groups;
  for (uint32_t g = 1; g < h.cfg.group_count; ++g)
    if (std::find(phase.held.begin(), phase.held.end(), int(g)) == phase.held.end())
      other_groups.push_back(g);
  // a local input at level 0 has no legal level toward a local port
  bool background_from_local = h.cfg.role[size_t(phase.alternate)] != kLocal;

  for (int in : movers_from)
    h.tx[size_t(in)].hold = [&ledger, in](const TxPacket& p) {
      auto it = ledger.records.find(p.id);
      return it != ledger.records.end() && it->second.kind == kMover &&
             ledger.in_flight(in, -1, kMover) >= kMoversInFlight;
    };
  send_waiters(h, ledger, phase.held);
  bool running = true;
  h.hooks.push_back([&] {
    if (!running) return;
    for (int in : movers_from) {
      for (int vc : {0, 4}) {
        if (h.tx[size_t(in)].queue[vc].size() > 2) continue;
        if (h.rng.chance(0.04)) {
          uint32_t g = uint32_t(phase.held[size_t(h.rng.range(0, int(phase.held.size()) - 1))]);
          deny_send(h, ledger, in, group_packet(h, in, vc, g, false, false), kMover, true);
        } else if ((in == kEndpointIn || background_from_local) && h.rng.chance(0.02)) {
          uint32_t g = other_groups[size_t(h.rng.range(0, int(other_groups.size()) - 1))];
          deny_send(h, ledger, in, group_packet(h, in, vc, g, false, false), kBackground, true);
        }
      }
    }
    for (int in : {kLocalIn, kGlobalLow, kGlobalHigh}) {
      int vc = h.rng.chance(0.5) ? 3 : 7;
      if (in != kLocalIn) vc -= 2;
      if (h.tx[size_t(in)].queue[vc].empty() && h.rng.chance(0.02))
        deny_send(h, ledger, in, eject_from(h, in, vc), kBackground, false);
    }
  });
  h.run(traffic_cycles);
  running = false;
  h.hooks.pop_back();

  // Movers not yet started never enter the core. A mover moved onto another
  // held output keeps its place in the count, so the senders may not empty.
  for (int in : movers_from) {
    for (auto& queue : h.tx[size_t(in)].queue) {
      auto keep = std::remove_if(queue.begin(), queue.end(), [&](const TxPacket& p) {
        auto it = ledger.records.find(p.id);
        if (it == ledger.records.end() || it->second.kind != kMover) return false;
        ledger.records.erase(it);
        return true;
      });
      queue.erase(keep, queue.end());
    }
  }
  h.run_until([&] { return h.tx[kEndpointIn].idle() && h.tx[kLocalIn].idle(); }, 4000,
              "the queued packets sent");

  // Each input holds at most eight movers. The waiters keep two of the four
  // slot places of a class, so movers are denied in at most four rounds, each
  // of REROUTE_TIMEOUT + 6 cycles and one more per earlier denial or grant
  // (at most 16). With the service of the moved packets at the alternate
  // port, 600 cycles cover them.
  h.run(600);
  uint64_t release = h.cycle;
  std::map<std::pair<int, int>, int> moved;
  int movers = 0, stuck = 0, waiters = 0;
  for (const auto& kv : ledger.records) {
    const Record& r = kv.second;
    if (r.out && std::find(phase.held.begin(), phase.held.end(), r.out_port) != phase.held.end())
      error("%s: packet %u left held output %d at cycle %llu", phase.name, kv.first, r.out_port,
            (unsigned long long)r.t_out);
    if (r.kind == kWaiter) ++waiters;
    if (r.kind != kMover) continue;
    ++movers;
    if (!r.out) {
      if (stuck++ < 8)
        info("%s: mover %u of in %d vc %d for group %d, head in at %llu, still held", phase.name,
             kv.first, r.in_port, r.in_vc, r.group, (unsigned long long)r.t_in);
      continue;
    }
    if (!r.valiant || r.out_port != phase.alternate)
      error("%s: mover %u left on out %d vc %d %s, expected a Valiant route on out %d", phase.name,
            kv.first, r.out_port, r.out_vc, r.valiant ? "Valiant" : "minimal", phase.alternate);
    ++moved[{r.in_port, r.group}];
  }
  info("%s: %d movers, %d still held at cycle %llu, %d waiters", phase.name, movers, stuck,
       (unsigned long long)release, waiters);
  if (phase.held.size() == 1 && stuck)
    error("%s: %d movers still wait at the held output", phase.name, stuck);
  for (int in : movers_from) {
    for (int g : phase.held) {
      int n = moved[{in, g}];
      info("%s: %d movers of in %d for group %d moved", phase.name, n, in, g);
      if (n == 0) error("%s: no mover of in %d for group %d moved", phase.name, in, g);
    }
  }

  std::set<uint32_t> held_ids;
  for (const auto& kv : ledger.records)
    if (kv.second.kind == kMover && !kv.second.out) held_ids.insert(kv.first);
  feed(h, phase.held);
  h.drain();
  int never_moved = 0;
  for (uint32_t id : held_ids)
    if (!ledger.records[id].valiant) ++never_moved;
  if (!held_ids.empty())
    info("%s: of the %zu movers held at the release, %d left minimal and %zu on their alternate",
         phase.name, held_ids.size(), never_moved, held_ids.size() - size_t(never_moved));
  int valiant[2] = {0, 0};
  for (const auto& kv : ledger.records) {
    const Record& r = kv.second;
    if (!r.done) error("%s: packet %u did not leave", phase.name, kv.first);
    if (r.kind == kWaiter && (r.valiant || r.t_out < release))
      error("%s: waiter %u left on out %d at %llu, %s", phase.name, kv.first, r.out_port,
            (unsigned long long)r.t_out, r.valiant ? "Valiant" : "before the release");
    if (r.valiant) ++valiant[r.in_port == kEndpointIn ? 0 : 1];
  }
  for (int i = 0; i < 2; ++i) {
    int in = movers_from[i];
    uint32_t nonmin = h.read_ok(reg::port_reg(in, reg::kCntNonmin)) - nonmin_before[i];
    uint32_t revised = h.read_ok(reg::port_reg(in, reg::kCntRevised)) - revised_before[i];
    uint32_t want_revised = in == kLocalIn ? uint32_t(valiant[i]) : 0;
    if (nonmin != uint32_t(valiant[i]) || revised != want_revised)
      error("%s: in %d CNT_NONMIN rose by %u and CNT_REVISED by %u, %d packets left moved",
            phase.name, in, nonmin, revised, valiant[i]);
  }
}

void test_window_deny(Harness& h) {
  deny_config(h);
  h.start([&] { h.program_adaptive(); });

  deny_phase(h, {"one output", {kGlobalLow}, kGlobalHigh, 8}, 3000);

  // both tile columns of the inputs' row deny, so denials from two tiles
  // reach an input in the same cycles
  h.drain();
  int nb = 1 - h.cfg.selected;
  deny_groups(h, nb, {kGlobalLow, kGlobalHigh}, kLocalIn);
  h.program_bank(nb);
  h.swap_bank(nb);
  deny_phase(h, {"two outputs", {kGlobalLow, kGlobalHigh}, kLocalIn, 5}, 3000);
  h.finish();
}

// ============================================================================
// Random traffic with drops, link events and core resets
// ============================================================================
static const std::vector<int> kMixRoles = {kEndpoint, kLocal, kEndpoint, kGlobal};
constexpr int kMixIn = 1;

static void cut_input(Harness& h) {
  h.run_until([&] { return h.tx[kMixIn].open_count() >= 2; }, 2000, "open packets at the sender");
  info("input %d down with %d packets open", kMixIn, h.tx[kMixIn].open_count());
  h.link[kMixIn].down_until = h.cycle + uint64_t(h.rng.range(5, 60));
}

static void bounce_output(Harness& h) {
  const int outs[] = {0, 2, 3};
  int o = outs[h.rng.range(0, 2)];
  info("output %d down", o);
  h.link[o].down_until = h.cycle + uint64_t(h.rng.range(3, 60));
}

void test_window_mix(Harness& h) {
  config_switch(h, kMixRoles);
  set_neighbor_delays(h);
  h.start();
  h.check_out_counters = false;
  // A link event can log more entries at once than the service drains, so
  // entries lost to a full log are taken from the counters.
  h.allow_log_loss = true;
  h.log_service(true);

  TrafficOpts main_opts;
  main_opts.inputs = {kMixIn};
  main_opts.packets_per_port = 1 << 30;
  main_opts.queue_depth = 8;
  main_opts.drop_rate = 0.15;
  TrafficGen main_gen(h, main_opts);
  TrafficOpts side_opts;
  side_opts.inputs = {0, 2, 3};
  side_opts.packets_per_port = 1 << 30;
  side_opts.queue_depth = 1;
  TrafficGen side_gen(h, side_opts);
  bool running = true;
  h.hooks.push_back([&] {
    if (!running) return;
    main_gen.tick();
    if (h.cycle % 4 == 0) side_gen.tick();
  });

  const int rounds = 4;
  for (int r = 0; r < rounds; ++r) {
    h.tx[kMixIn].gap = 0.3;
    h.run(500);
    cut_input(h);
    h.run(500);
    bounce_output(h);
    h.run(500);
    cut_input(h);
    h.run(300);
    bounce_output(h);
    h.run(300 + uint64_t(h.rng.range(0, 300)));
    if (r + 1 == rounds) break;

    // core reset with packets in flight
    running = false;
    info("core reset at cycle %llu with %d packets in flight", (unsigned long long)h.cycle,
         h.sb.outstanding_any());
    h.start();
    h.check_out_counters = false;
    h.log_service(true);
    running = true;
  }
  running = false;
  h.tx[kMixIn].gap = 0.0;
  h.log_service(false);
  h.finish();
}

}  // namespace tb
