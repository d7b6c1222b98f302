// ============================================================================
// test_lib.cpp : switch setup, heads and traffic shared by the tests
// ============================================================================
#include "test_lib.h"

#include <algorithm>
#include <set>
#include <string>

namespace tb {

// ----------------------------------------------------------------------------
// Switch setup
// ----------------------------------------------------------------------------
void config_switch(Harness& h, const std::vector<int>& roles) {
  SwitchCfg& c = h.cfg;
  int P = h.P;
  c.my_group = 3;
  c.my_switch = 5;
  c.group_count = uint32_t(std::max(8, 2 * P));
  c.mask = 0;
  for (int p = 0; p < 64; ++p) c.role[p] = p < P ? uint8_t(roles[size_t(p) % roles.size()]) : 0;
  for (int b = 0; b < 2; ++b) {
    Bank& k = c.bank[b];
    k = Bank();
    for (int e = 0; e < 64; ++e) k.ep[e] = {uint8_t(e % P), true, true};
    k.ep[kEpInvalid] = {0, false, true};
    k.ep[kEpMissing] = {uint8_t(P < 64 ? 63 : 0), P < 64, true};
    for (int s = 0; s < 32; ++s) k.sw[s] = {uint8_t(s % P), true, true};
    k.sw[kSwInvalid] = {1, false, true};
    for (uint32_t g = 0; g < c.group_count; ++g) {
      GroupEntry& e = k.group[g];
      e.port0 = uint8_t(g % uint32_t(P));
      e.valid0 = true;
      e.port1 = uint8_t((g + 1) % uint32_t(P));
      e.valid1 = true;
      e.hops = 1;
      e.known = true;
    }
    for (int p = 0; p < P; ++p) {
      GroupEntry& e = k.group[kInterBase + p];
      e = GroupEntry();
      e.port0 = uint8_t(p);
      e.valid0 = true;
      e.hops = 2;
      e.known = true;
    }
    // fallback and unusable entries
    GroupEntry f;
    f.known = true;
    f.port0 = 0;
    f.valid0 = false;
    f.port1 = uint8_t(1 % P);
    f.valid1 = true;
    k.group[kGrpFallback] = f;
    f.valid1 = false;
    k.group[kGrpNone] = f;
    f.port0 = uint8_t(P < 64 ? 62 : 0);
    f.valid0 = P < 64;
    f.valid1 = true;
    f.port1 = uint8_t(2 % P);
    k.group[kGrpMissing] = f;
  }
}

void set_neighbor_delays(Harness& h) {
  for (int p = 0; p < h.P; ++p) {
    if (h.cfg.role[p] == kGlobal) {
      h.rx[p].delay_min = 276;
      h.rx[p].delay_max = 276;
    } else {
      h.rx[p].delay_min = 20;
      h.rx[p].delay_max = 40;
    }
  }
}

void reload_tables(Harness& h) {
  h.program_switch();
  h.program_bank(1);
  h.swap_bank(1);
}

void wait_links_low(Harness& h, uint64_t limit) {
  h.run_until([&] {
    for (int p = 0; p < h.P; ++p)
      if (h.link[p].up) return false;
    return true;
  }, limit, "link_up low");
}

// ----------------------------------------------------------------------------
// Headers
// ----------------------------------------------------------------------------
Header fill_source(Harness& h, Header b, int in_port) {
  b.src_switch = uint32_t(in_port % 32);
  b.src_endpoint = uint32_t(in_port);
  if (h.cfg.role[in_port] == kEndpoint)
    b.src_group = h.cfg.my_group;
  else
    b.src_group = uint32_t(h.rng.range(0, 511));
  return b;
}

// One head toward out_port in the given phase, built from the table layout of
// config_switch; the model decides the outcome.
bool head_for(Harness& h, int out_port, Phase phase, bool nonmin, bool revised, Header& hd) {
  const SwitchCfg& c = h.cfg;
  int P = h.P;
  hd.nonminimal = 0;
  hd.inter_group = uint32_t(h.rng.range(0, 511));
  hd.revised = revised;
  switch (phase) {
    case kEjection: {
      std::vector<int> es;
      for (int e = 0; e < kEpSpecial; ++e)
        if (e % P == out_port) es.push_back(e);
      if (es.empty()) return false;
      hd.dst_group = c.my_group;
      hd.dst_switch = c.my_switch;
      hd.dst_endpoint = uint32_t(es[size_t(h.rng.range(0, int(es.size()) - 1))]);
      return true;
    }
    case kDestination: {
      std::vector<int> ss;
      for (int s = 0; s < kSwInvalid; ++s)
        if (s % P == out_port && uint32_t(s) != c.my_switch) ss.push_back(s);
      if (ss.empty()) return false;
      hd.dst_group = c.my_group;
      hd.dst_switch = uint32_t(ss[size_t(h.rng.range(0, int(ss.size()) - 1))]);
      hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
      return true;
    }
    default: {
      std::vector<uint32_t> gs;
      for (uint32_t g = 0; g < c.group_count; ++g)
        if (int(g % uint32_t(P)) == out_port && g != c.my_group) gs.push_back(g);
      hd.dst_switch = uint32_t(h.rng.range(0, 31));
      hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
      if (phase == kSource && nonmin) {
        hd.nonminimal = 1;
        hd.inter_group = uint32_t(kInterBase + out_port);
        do {
          hd.dst_group = uint32_t(h.rng.range(0, int(c.group_count) - 1));
        } while (hd.dst_group == c.my_group);
        return true;
      }
      if (gs.empty()) return false;
      hd.dst_group = gs[size_t(h.rng.range(0, int(gs.size()) - 1))];
      if (phase == kIntermediate) {
        hd.nonminimal = 1;
        hd.inter_group = c.my_group;
      } else if (hd.inter_group == c.my_group) {
        hd.inter_group = (hd.inter_group + 1) & 0x1ff;
      }
      return true;
    }
  }
}

// Any head the tables know, legal or not.
Header random_head(Harness& h, int in_port) {
  const SwitchCfg& c = h.cfg;
  Header hd;
  int kind = h.rng.range(0, 9);
  if (kind < 3) {
    hd.dst_group = c.my_group;
    hd.dst_switch = c.my_switch;
    hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
  } else if (kind < 5) {
    hd.dst_group = c.my_group;
    hd.dst_switch = uint32_t(h.rng.range(0, 31));
    hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
  } else {
    hd.dst_group = uint32_t(h.rng.range(0, int(c.group_count) + 1));
    hd.dst_switch = uint32_t(h.rng.range(0, 31));
    hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
    if (kind >= 7) {
      hd.nonminimal = 1;
      int pick = h.rng.range(0, 3);
      if (pick == 0)
        hd.inter_group = c.my_group;
      else if (pick == 1)
        hd.inter_group = uint32_t(kGrpFallback + h.rng.range(0, 2));
      else
        hd.inter_group = uint32_t(kInterBase + h.rng.range(0, h.P - 1));
    }
  }
  hd.revised = h.rng.chance(0.2);
  hd.length = uint32_t(h.rng.range(0, 8));
  hd.cls = uint32_t(h.rng.range(0, 1));
  return fill_source(h, hd, in_port);
}

// ----------------------------------------------------------------------------
// Routes that deliver, per input
// ----------------------------------------------------------------------------
std::vector<Route> deliverable(Harness& h, int in_port) {
  std::vector<Route> out;
  const Phase phases[] = {kEjection, kDestination, kSource, kSource, kSource, kIntermediate};
  for (int o = 0; o < h.P; ++o) {
    for (int k = 0; k < 6; ++k) {
      for (int level = 0; level < 4; ++level) {
        if (input_rank(h.cfg.role[in_port], level) < 0) continue;
        Header hd;
        if (!head_for(h, o, phases[k], k == 3, k == 4, hd)) continue;
        hd = fill_source(h, hd, in_port);
        RouteResult r = route(h.cfg, h.cfg.bank[h.cfg.selected], in_port, level, hd.pack());
        if (r.kind != RouteResult::kDeliver) continue;
        out.push_back({o, phases[k], k == 3, k == 4, level});
      }
    }
  }
  return out;
}

TxPacket packet_on(Harness& h, int in_port, const Route& r, int cls, int length) {
  Header hd;
  head_for(h, r.out, r.phase, r.nonmin, r.revised, hd);
  hd = fill_source(h, hd, in_port);
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  hd.ordered = h.rng.chance(0.3);
  return h.make_packet(hd, (cls << 2) | r.level);
}

// Every port an endpoint of group 0, endpoint e on port e mod P
void config_flat(Harness& h) {
  SwitchCfg& c = h.cfg;
  c.my_group = 0;
  c.my_switch = 0;
  c.group_count = 1;
  c.mask = 0;
  for (int p = 0; p < 64; ++p) c.role[p] = kEndpoint;
  for (int b = 0; b < 2; ++b) {
    c.bank[b] = Bank();
    for (int e = 0; e < 64; ++e) c.bank[b].ep[e] = {uint8_t(e % h.P), true, true};
  }
  for (int p = 0; p < h.P; ++p) {
    h.rx[p].delay_min = 20;
    h.rx[p].delay_max = 40;
  }
}

TxPacket flat_packet(Harness& h, int in_port, int out_port, int cls, int length) {
  Header hd;
  hd.dst_endpoint = uint32_t(out_port);
  hd.src_endpoint = uint32_t(in_port);
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  return h.make_packet(hd, cls << 2);
}

TxPacket eject_packet(Harness& h, int in_port, int out_port, int cls, int length) {
  Header hd;
  head_for(h, out_port, kEjection, false, false, hd);
  hd = fill_source(h, hd, in_port);
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  return h.make_packet(hd, cls << 2);
}

RouteResult predict(Harness& h, int in_port, const TxPacket& p) {
  return route(h.cfg, h.cfg.bank[h.cfg.selected], in_port, p.vc, p.flits[0].header());
}

// An adaptive packet may be dropped when any of its legal routes drops it.
bool may_drop(Harness& h, int in_port, const TxPacket& p) {
  LegalSet s = legal_routes(h.cfg, h.cfg.bank[h.cfg.selected], in_port, p.vc,
                            p.flits[0].header());
  return !s.must_deliver();
}

// ----------------------------------------------------------------------------
// Batches that keep the error log from overflowing
// ----------------------------------------------------------------------------
void send_batched(Harness& h, std::vector<Planned>& list, int max_drops) {
  size_t i = 0;
  while (i < list.size()) {
    int drops = 0;
    while (i < list.size() && drops < max_drops) {
      if (list[i].drop) ++drops;
      h.send(list[i].port, std::move(list[i].pkt));
      ++i;
    }
    h.drain();
    h.read_log();
  }
}

// ----------------------------------------------------------------------------
// All inputs at once, drops paced by the error log
// ----------------------------------------------------------------------------
// A packet that may be dropped waits at the front of its VC while the entries
// that could be in the log, counted from the heads sent of such packets less
// those delivered and the entries read, leave no room for its own. The
// interrupt service then reads every event, and the log never overflows.
void send_paced(Harness& h, std::vector<Planned>& list) {
  constexpr int kLogEntries = 16;
  std::set<uint32_t> may_drop_ids;
  for (const Planned& x : list)
    if (x.drop) may_drop_ids.insert(x.pkt.id);
  int64_t started = 0;
  int64_t delivered = 0;
  size_t log_base = h.log.size();
  auto in_log = [&] { return started - delivered - int64_t(h.log.size() - log_base); };

  auto tail_hook = h.sb.on_tail_out;
  h.sb.on_tail_out = [&](const Expect& e, int port) {
    if (may_drop_ids.count(e.id)) ++delivered;
    if (tail_hook) tail_hook(e, port);
  };
  std::vector<std::function<void(const TxPacket&)>> head_hooks;
  for (Sender& t : h.tx) {
    head_hooks.push_back(t.on_head);
    auto chained = t.on_head;
    t.on_head = [&, chained](const TxPacket& p) {
      if (may_drop_ids.count(p.id)) ++started;
      if (chained) chained(p);
    };
    t.hold = [&](const TxPacket& p) {
      return may_drop_ids.count(p.id) && in_log() >= kLogEntries - 1;
    };
  }

  h.log_service(true);
  for (Planned& x : list) h.send(x.port, std::move(x.pkt));
  h.drain();
  h.log_service(false);
  h.read_log();

  for (size_t p = 0; p < h.tx.size(); ++p) {
    h.tx[p].on_head = head_hooks[p];
    h.tx[p].hold = nullptr;
  }
  h.sb.on_tail_out = tail_hook;
}

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------
TrafficGen::TrafficGen(Harness& h, const TrafficOpts& o) : h_(h), o_(o) {
  routes_.resize(size_t(h.P));
  for (int p = 0; p < h.P; ++p) routes_[size_t(p)] = deliverable(h, p);
  left_.assign(size_t(h.P), o.packets_per_port);
  if (o_.inputs.empty())
    for (int p = 0; p < h.P; ++p) o_.inputs.push_back(p);
  if (o_.outputs.empty())
    for (int p = 0; p < h.P; ++p) o_.outputs.push_back(p);
}

bool TrafficGen::done() const {
  for (int p : o_.inputs)
    if (left_[size_t(p)] > 0) return false;
  return true;
}

void TrafficGen::tick() {
  for (int p : o_.inputs) {
    if (left_[size_t(p)] == 0 || !h_.link[p].core_up) continue;
    if (h_.tx[p].queued() >= o_.queue_depth) continue;
    TxPacket pkt;
    const std::vector<Route>& rs = routes_[size_t(p)];
    if (h_.rng.chance(o_.drop_rate)) {
      Header hd = random_head(h_, p);
      int vc = h_.rng.range(0, 7);
      if (h_.rng.chance(0.7)) vc = int(hd.cls << 2) | (vc & 3);
      pkt = h_.make_packet(hd, vc);
    } else {
      int out = o_.outputs[size_t(h_.rng.range(0, int(o_.outputs.size()) - 1))];
      std::vector<const Route*> to;
      for (const Route& r : rs)
        if (r.out == out) to.push_back(&r);
      if (to.empty()) continue;
      const Route& r = *to[size_t(h_.rng.range(0, int(to.size()) - 1))];
      pkt = packet_on(h_, p, r, h_.rng.range(0, 1), h_.rng.range(o_.min_len, o_.max_len));
    }
    h_.send(p, std::move(pkt));
    --left_[size_t(p)];
  }
}

TrafficOpts endless_traffic(int queue_depth) {
  TrafficOpts o;
  o.packets_per_port = 1000000;
  o.queue_depth = queue_depth;
  return o;
}

void tick_while(Harness& h, TrafficGen& gen, const bool& running) {
  h.hooks.push_back([&gen, &running] {
    if (running) gen.tick();
  });
}

void random_traffic(Harness& h, const TrafficOpts& o) {
  TrafficGen gen(h, o);
  uint64_t next_log = h.cycle + 200;
  while (!gen.done()) {
    gen.tick();
    h.step();
    if (h.cycle >= next_log) {
      h.read_log();
      next_log = h.cycle + 200;
    }
  }
}

// ----------------------------------------------------------------------------
// Credit probes of outputs after traffic
// ----------------------------------------------------------------------------
void probe_outputs(Harness& h, const std::vector<int>& outs) {
  for (int o : outs) {
    int role = h.cfg.role[o];
    Phase phase = role == kEndpoint ? kEjection : (role == kLocal ? kDestination : kSource);
    if (role == kOff) continue;
    Header hd;
    if (!head_for(h, o, phase, false, false, hd)) continue;
    hd.src_group = h.cfg.my_group;
    // ordered, so that adaptive routing cannot take the probe elsewhere
    hd.ordered = 1;
    std::vector<int> ins;
    int out_vc = -1;
    for (int i = 0; i < h.P; ++i) {
      RouteResult r = route(h.cfg, h.cfg.bank[h.cfg.selected], i, 0, hd.pack());
      if (r.kind == RouteResult::kDeliver && r.out_port == o && h.link[i].core_up) {
        ins.push_back(i);
        out_vc = r.out_vc;
      }
    }
    if (ins.empty()) continue;
    h.probe_output(o, out_vc, hd, 0, ins);
  }
}

void probe_all_outputs(Harness& h) {
  std::vector<int> outs;
  for (int p = 0; p < h.P; ++p) outs.push_back(p);
  probe_outputs(h, outs);
}

// ----------------------------------------------------------------------------
// Cycles with the event log read
// ----------------------------------------------------------------------------
void run_reading(Harness& h, uint64_t n) {
  uint64_t end = h.cycle + n;
  while (h.cycle < end) {
    h.run(20);
    h.read_log();
  }
}

// ----------------------------------------------------------------------------
// Credit advertisement of one input after link-up
// ----------------------------------------------------------------------------
AdvertWatch::AdvertWatch(Harness& h, int port, int reserve_each, int shared_pool, int quiet)
    : shared(shared_pool), h_(h), port_(port), quiet_(quiet) {
  reserve.fill(reserve_each);
}

bool AdvertWatch::complete() const {
  for (int v = 0; v < kNumVcs; ++v)
    if (got_[size_t(v)] != reserve[size_t(v)]) return false;
  return got_shared_ == shared;
}

void AdvertWatch::tick() {
  uint64_t c = h_.cycle;
  const PortSense& s = h_.port_seen(port_);
  bool credits = s.cr_valid && s.cr_count > 0;
  switch (state_) {
    case State::kWait:
      if (!h_.link[port_].core_up || h_.link[port_].up_since != c) return;
      up_at = c;
      state_ = State::kLead;
      [[fallthrough]];

    case State::kLead:
      if (c < up_at + kAdvertLead) {
        if (credits)
          error("in %d: %d credits on out_cr in cycle U + %llu, expected none before U + %d "
                "(interface section 4.1)",
                port_, s.cr_count, (unsigned long long)(c - up_at), kAdvertLead);
        return;
      }
      state_ = State::kAdvert;
      first_at = c;
      if (!credits)
        error("in %d: no credits on out_cr in cycle U + %d, expected the first of the "
              "advertisement (interface section 4.1)",
              port_, kAdvertLead);
      [[fallthrough]];

    case State::kAdvert: {
      bool due = (c - first_at) % uint64_t(kAdvertPace) == 0;
      if (credits != due && !off_pace_count_++) off_pace_ = c;
      if (credits) {
        ++messages;
        int& got = s.cr_pool ? got_shared_ : got_[s.cr_vc];
        int want = s.cr_pool ? shared : reserve[s.cr_vc];
        got += s.cr_count;
        if (got > want && !over_) {
          over_ = true;
          error("in %d: advertisement reaches %d credits for %s %d, expected %d", port_, got,
                s.cr_pool ? "the shared pool, vc field" : "the reserve of vc", s.cr_vc, want);
        }
      }
      if (complete()) {
        last_at = c;
        state_ = State::kQuiet;
        info("in %d: up at %llu, %d advertisement messages from U + %llu to U + %llu", port_,
             (unsigned long long)up_at, messages, (unsigned long long)(first_at - up_at),
             (unsigned long long)(last_at - up_at));
        if (off_pace_count_)
          error("in %d: %d cycles of the advertisement break the pace of one message in "
                "%d cycles from U + %d, the first at U + %llu (interface section 4.1)",
                port_, off_pace_count_, kAdvertPace, kAdvertLead,
                (unsigned long long)(off_pace_ - up_at));
      } else if (c > up_at + 600) {
        std::string left;
        for (int v = 0; v < kNumVcs; ++v)
          left += " " + std::to_string(got_[size_t(v)]) + "/" + std::to_string(reserve[size_t(v)]);
        error("in %d: advertisement incomplete at U + %llu, reserves%s, shared %d/%d", port_,
              (unsigned long long)(c - up_at), left.c_str(), got_shared_, shared);
        state_ = State::kEnd;
      }
      return;
    }

    case State::kQuiet:
      if (s.cr_valid) extra_ += s.cr_count;
      if (c < last_at + uint64_t(quiet_)) return;
      if (extra_ != 0)
        error("in %d: %d credits on out_cr in the %d cycles after the advertisement, expected "
              "0 with no flit taken",
              port_, extra_, quiet_);
      state_ = State::kEnd;
      return;

    case State::kEnd:
      return;
  }
}

// ----------------------------------------------------------------------------
// Global registers after a reset
// ----------------------------------------------------------------------------
void check_reset_values(Harness& h, const char* when) {
  static const struct {
    uint16_t addr;
    uint32_t value;
    const char* name;
  } kResetValues[] = {
      {reg::kId,              0x4d520001, "ID"},
      {reg::kSwitchId,        0,          "SWITCH_ID"},
      {reg::kGroupCount,      1,          "GROUP_COUNT"},
      {reg::kGntCap,          0x36,       "GNT_CAP"},
      {reg::kRxTimeout,       0x400,      "RX_TIMEOUT"},
      {reg::kBankCtrl,        0x100,      "BANK_CTRL"},
      {reg::kTblAddr,         0,          "TBL_ADDR"},
      {reg::kIrqStatus,       0,          "IRQ_STATUS"},
      {reg::kIrqEnable,       0,          "IRQ_ENABLE"},
      {reg::kErrlogStatus,    0,          "ERRLOG_STATUS"},
      {reg::kErrlogData,      0,          "ERRLOG_DATA"},
      {reg::kAdaptBias,       0x20,       "ADAPT_BIAS"},
      {reg::kAdaptHyst,       0x8,        "ADAPT_HYST"},
      {reg::kLfsrSeed,        0x1,        "LFSR_SEED"},
      {reg::kRerouteTimeout,  0x40,       "REROUTE_TIMEOUT"},
      {reg::kMetricWeight,    0x100,      "METRIC_WEIGHT"},
      {reg::kCreditRef,       0x200,      "CREDIT_REF"},
      {reg::kCongCtrl,        0x40,       "CONG_CTRL"},
      {reg::kCongSelLo,       0,          "CONG_SEL_LO"},
      {reg::kCongSelHi,       0,          "CONG_SEL_HI"},
      {reg::kPortRole0,       0,          "PORT_ROLE0"},
      {reg::kPortMaskLo,      0,          "PORT_MASK_LO"},
      {reg::kPortMaskHi,      0,          "PORT_MASK_HI"},
  };
  for (auto& r : kResetValues) {
    uint32_t v = h.read_ok(r.addr);
    if (v != r.value)
      error("%s reads 0x%x %s, expected 0x%x (interface section 9)", r.name, v, when, r.value);
  }
}

}  // namespace tb
