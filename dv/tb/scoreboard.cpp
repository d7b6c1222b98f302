// ============================================================================
// scoreboard.cpp : packet expectations, output checks and event accounting
// ============================================================================
#include "scoreboard.h"

#include <algorithm>
#include <functional>
#include <tuple>

namespace tb {

bool Expect::may_deliver() const {
  for (const Alt& a : alts)
    if (a.deliver) return true;
  return false;
}

bool Expect::must_deliver() const {
  for (const Alt& a : alts)
    if (!a.deliver) return false;
  return !alts.empty();
}

static int first_group(const std::bitset<512>& g) {
  for (size_t i = 0; i < g.size(); ++i)
    if (g[i]) return int(i);
  return -1;
}

static std::string alts_str(const Expect& e) {
  std::string s;
  char buf[96];
  for (const Alt& a : e.alts) {
    if (a.deliver && a.route.valiant)
      snprintf(buf, sizeof buf, " [out %d vc %d valiant%s, %zu groups from %d]", a.port, a.vc,
               a.route.revise ? " revised" : "", a.route.groups.count(),
               first_group(a.route.groups));
    else if (a.deliver)
      snprintf(buf, sizeof buf, " [out %d vc %d]", a.port, a.vc);
    else
      snprintf(buf, sizeof buf, " [%s port %d vc %d]", ev_name(a.code), a.ev_port, a.ev_vc);
    s += buf;
  }
  return s;
}

static std::string pkt_str(const Expect& e) {
  char buf[200];
  Header h = Header::unpack(e.header);
  snprintf(buf, sizeof buf,
           "pkt %u (in %d vc %d, head in @%llu, len %u, dst %u.%u.%u, nonmin %u, inter %u, "
           "revised %u)",
           e.id, e.in_port, e.in_vc, (unsigned long long)e.t_in, h.length, h.dst_group,
           h.dst_switch, h.dst_endpoint, h.nonminimal, h.inter_group, h.revised);
  return buf;
}

void Scoreboard::set_ports(int n) {
  num_ports_ = n;
  port_down_.assign(n, true);
  out_open_.assign(n, OutOpen());
}

// ----------------------------------------------------------------------------
// Output link state
// ----------------------------------------------------------------------------
void Scoreboard::set_port_down(int port, bool down) {
  port_down_[port] = down;
  if (!down) return;
  for (auto& kv : pending_) {
    Expect& e = kv.second;
    if (e.rx_state == kRxDone) continue;
    std::vector<Alt> extra;
    for (const Alt& a : e.alts) {
      if (!a.deliver || a.port != port) continue;
      Alt d;
      d.code = kEpochDiscard;
      d.ev_port = port;
      d.ev_vc = a.vc;
      extra.push_back(d);
      d.code = kDropDown;
      d.ev_port = e.in_port;
      d.ev_vc = e.in_vc;
      extra.push_back(d);
    }
    e.alts.insert(e.alts.end(), extra.begin(), extra.end());
  }
}

void Scoreboard::output_cut(int port) {
  OutOpen& o = out_open_[port];
  if (!o.open) return;
  o.open = false;
  auto it = pending_.find(o.id);
  if (it == pending_.end()) return;
  it->second.rx_state = kRxCut;
}

// ----------------------------------------------------------------------------
// Adaptive registers
// ----------------------------------------------------------------------------
Scoreboard::RegTrace* Scoreboard::trace_of(uint16_t addr) {
  if (addr == reg::kAdaptBias) return &bias_trace_;
  if (addr == reg::kAdaptHyst) return &hyst_trace_;
  if (addr == reg::kRerouteTimeout) return &timeout_trace_;
  return nullptr;
}

// No packet stays in the core across a reset, so the reset values may start
// at cycle 0.
void Scoreboard::reset_traces() {
  const uint64_t never = ~0ULL;
  bias_trace_ = {{{0, never, MR_RST_ADAPT_BIAS}}, 0};
  hyst_trace_ = {{{0, never, MR_RST_ADAPT_HYST}}, 0};
  timeout_trace_ = {{{0, never, MR_RST_REROUTE_TIMEOUT}}, 0};
}

void Scoreboard::reg_write_begin(uint16_t addr, uint32_t data, uint64_t cycle) {
  RegTrace* t = trace_of(addr);
  if (!t) return;
  uint32_t mask = addr == reg::kRerouteTimeout ? MR_REROUTE_TIMEOUT_MASK : MR_ADAPT_BIAS_MASK;
  t->previous = t->spans.size() - 1;
  t->spans.push_back({cycle, ~0ULL, data & mask});
}

void Scoreboard::reg_write_end(uint16_t addr, uint64_t cycle) {
  RegTrace* t = trace_of(addr);
  if (!t || t->spans.size() < 2) return;
  t->spans[t->previous].until = cycle;
}

// A move follows a wait of REROUTE_TIMEOUT cycles that starts after the head
// has entered, so a head that leaves sooner was routed Valiant at the head.
// The values that may have applied while the packet was in the core count.
void Scoreboard::cost_window(uint64_t from, uint64_t to, uint32_t* bias_min,
                             uint32_t* hyst_max) const {
  *bias_min = ~0u;
  *hyst_max = 0;
  for (const RegSpan& r : bias_trace_.spans)
    if (r.from <= to && r.until >= from) *bias_min = std::min(*bias_min, r.value);
  for (const RegSpan& r : hyst_trace_.spans)
    if (r.from <= to && r.until >= from) *hyst_max = std::max(*hyst_max, r.value);
}

bool Scoreboard::may_have_moved(const Expect& e, uint32_t* bias_min, uint32_t* hyst_max) const {
  auto in_window = [&](const RegSpan& r) { return r.from <= g_cycle && r.until >= e.t_in; };
  cost_window(e.t_in, g_cycle, bias_min, hyst_max);
  uint32_t timeout = 0;
  for (const RegSpan& r : timeout_trace_.spans)
    if (in_window(r) && r.value != 0 && (timeout == 0 || r.value < timeout)) timeout = r.value;
  if (e.point == kNotAdaptive || timeout == 0) return false;
  return g_cycle - e.t_in > timeout;
}

// ----------------------------------------------------------------------------
// Input side
// ----------------------------------------------------------------------------
void Scoreboard::build_alts(Expect& e) {
  std::vector<LegalSet> sets;
  sets.push_back(legal_routes(*cfg_, cfg_->bank[cfg_->selected], e.in_port, e.in_vc, e.header));
  if (swap_window_)
    sets.push_back(
        legal_routes(*cfg_, cfg_->bank[1 - cfg_->selected], e.in_port, e.in_vc, e.header));
  for (const LegalSet& s : sets) {
    if (s.kind == RouteResult::kUnknown) {
      error("testbench: %s routes through an unwritten table entry (%s)", pkt_str(e).c_str(),
            s.why.c_str());
      continue;
    }
    e.in_rank = s.in_rank;
    if (s.point != kNotAdaptive) e.point = s.point;
    for (const Outcome& o : s.outcomes) {
      Alt a;
      a.route = o;
      if (o.kind == RouteResult::kDeliver) {
        a.deliver = true;
        a.port = o.out_port;
        a.vc = o.out_vc;
      } else {
        a.code = o.code;
        a.ev_port = e.in_port;
        a.ev_vc = e.in_vc;
      }
      e.alts.push_back(a);
      if (a.deliver && port_down_[a.port]) {
        Alt d;
        d.code = kDropDown;
        d.ev_port = e.in_port;
        d.ev_vc = e.in_vc;
        e.alts.push_back(d);
        d.code = kEpochDiscard;
        d.ev_port = a.port;
        d.ev_vc = a.vc;
        e.alts.push_back(d);
      }
    }
  }
}

void Scoreboard::head_sent(const TxPacket& pkt, int port) {
  if (pkt.stray) return;
  Expect e;
  e.id = pkt.id;
  e.in_port = port;
  e.in_vc = pkt.vc;
  e.header = pkt.flits[0].header();
  e.t_in = g_cycle;
  e.seq = ++seq_;
  e.link = pkt.flits;
  build_alts(e);
  ++injected;
  if (pending_.count(e.id)) error("testbench: packet id %u used twice", e.id);
  pending_[e.id] = std::move(e);
}

void Scoreboard::flit_sent(int port, const Flit& f) {
  ++flits_in[port];
  if (f.head) ++pkts_in[port];
}

void Scoreboard::build_body(Expect& e, const TxPacket& pkt, bool aborted) {
  int m = pkt.sent;
  Header h = Header::unpack(e.header);
  int len = int(h.length);
  bool bad = false;
  for (const Alt& a : e.alts)
    if (!a.deliver && a.code == kBadHead) bad = true;
  e.body.clear();
  e.flex = false;
  if (bad) return;

  bool tail = m > 0 && pkt.flits[m - 1].tail;
  int stored;
  int code = kEvNone;
  if (aborted) {
    stored = std::min(m, len + 1);
    e.flex = true;
    code = m > len + 1 ? kLenLong : kTruncDown;
  } else if (m > len + 1 || (!tail && m == len + 1)) {
    // flit length + 1 without a tail is already too long
    stored = len + 1;
    code = kLenLong;
  } else if (!tail) {
    stored = m;
    e.flex = true;
    code = pkt.open_end;
  } else if (m < len + 1) {
    stored = m;
    code = kLenShort;
  } else {
    stored = m;
  }
  bool link_err = false;
  for (int i = 0; i < stored; ++i) {
    Flit f = pkt.flits[i];
    if (f.err) link_err = true;
    f.head = (i == 0);
    f.tail = (i == stored - 1);
    f.err = false;
    e.body.push_back(f);
  }
  bool err = link_err || code != kEvNone;
  e.body.back().err = err;
  if (link_err) e.events.push_back({kLinkErr, e.in_port, e.in_vc});
  if (code != kEvNone) e.events.push_back({code, e.in_port, e.in_vc});
}

void Scoreboard::packet_sent(const TxPacket& pkt, int port, bool aborted) {
  if (pkt.stray) return;
  auto it = pending_.find(pkt.id);
  if (it == pending_.end()) return;
  Expect& e = it->second;
  build_body(e, pkt, aborted);
  if (pkt.custom) pkt.custom(e, pkt.sent);
  e.sent_done = true;
  (void)port;
  check_done(e);
}

// ----------------------------------------------------------------------------
// Output side
// ----------------------------------------------------------------------------
void Scoreboard::flit_out(int port, const Flit& f) {
  ++flits_out[port];
  OutOpen& o = out_open_[port];
  if (!o.open) {
    if (!f.head) {
      error("out %d: flit with no open packet: %s", port, flit_str(f).c_str());
      return;
    }
    ++pkts_out[port];
    uint32_t id = f.data[2];
    auto it = pending_.find(id);
    if (it == pending_.end()) {
      error("out %d: head of an unknown or finished packet %u: %s", port, id,
            flit_str(f).c_str());
      return;
    }
    Expect& e = it->second;
    if (e.rx_state != kRxNone) {
      error("out %d: %s leaves a second time", port, pkt_str(e).c_str());
      return;
    }
    // port, VC and routing state against the legal set
    // A Valiant route that the costs rule out at the head is legal only for
    // a packet that may have moved to its alternate.
    uint64_t out_header = f.header();
    uint32_t bias_min, hyst_max;
    bool may_move = may_have_moved(e, &bias_min, &hyst_max);
    bool minimal = false;
    bool valiant = false;
    bool revise = false;
    bool move_only = false;
    for (const Alt& a : e.alts) {
      if (!a.deliver || a.port != port || a.vc != f.vc) continue;
      LegalSet one;
      one.outcomes.push_back(a.route);
      if (!one.match(port, f.vc, e.header, out_header)) continue;
      if (a.route.valiant) {
        if (!may_move && !valiant_at_head(a.route, bias_min, hyst_max)) {
          move_only = true;
          continue;
        }
        valiant = true;
        revise = revise || a.route.revise;
      } else {
        minimal = true;
      }
    }
    if (!minimal && !valiant) {
      Header oh = Header::unpack(out_header);
      std::string why;
      if (move_only)
        why = " after " + std::to_string(g_cycle - e.t_in) +
              " cycles, on a Valiant route that ADAPT_BIAS keeps from the head and that a "
              "move cannot reach so soon";
      error("out %d vc %d: %s expected%s; head leaves with nonmin %u, inter %u, revised %u%s",
            port, f.vc, pkt_str(e).c_str(), alts_str(e).c_str(), oh.nonminimal, oh.inter_group,
            oh.revised, why.c_str());
    }
    int out_rank = output_rank(cfg_->role[port], f.vc & 3);
    if (out_rank <= e.in_rank)
      error("out %d vc %d: %s leaves at rank %d, not above its input rank %d", port, f.vc,
            pkt_str(e).c_str(), out_rank, e.in_rank);
    Flit in_head = e.link[0];
    Flit out_head = f;
    in_head.set_header(e.header & ~kRouteStateMask);
    out_head.set_header(out_header & ~kRouteStateMask);
    if (out_head.data != in_head.data)
      error("out %d: head data of %s changed: %s", port, pkt_str(e).c_str(),
            flit_str(f).c_str());
    e.rx_header = out_header;
    e.rx_valiant = valiant ? (minimal ? 2 : 1) : 0;
    if (e.point != kNotAdaptive && e.in_port < 64) {
      if (valiant && !minimal) ++nonmin_sure[e.in_port];
      if (valiant) ++nonmin_maybe[e.in_port];
      if (valiant && revise && !minimal) ++revised_sure[e.in_port];
      if (valiant && revise) ++revised_maybe[e.in_port];
    }

    // order per input VC and output VC
    // Only a packet that moved to its alternate may leave after a younger
    // one. A Valiant head that left too soon for a move was routed so at
    // its head and keeps its place.
    bool maybe_moved = valiant && !minimal && may_move;
    uint64_t key = (uint64_t(e.in_port) << 24) | (uint64_t(e.in_vc) << 16) |
                   (uint64_t(port) << 8) | uint64_t(f.vc);
    if (valiant && !minimal) ++(may_move ? valiant_late_ : valiant_soon_);
    uint64_t& youngest = order_last_[key];
    if (youngest > e.seq && maybe_moved) ++passed_as_move_;
    if (youngest > e.seq && !maybe_moved)
      error("out %d vc %d: %s leaves after a younger packet of the same input VC%s", port, f.vc,
            pkt_str(e).c_str(),
            valiant ? " (Valiant, too soon after its head entered for a move)" : "");
    youngest = std::max(youngest, e.seq);

    // ordered flows
    // The core orders a flow only within one input VC, so the input port
    // and VC are part of the key.
    Header h = Header::unpack(e.header);
    if (h.ordered) {
      std::vector<uint32_t> flow = {uint32_t(e.in_port), uint32_t(e.in_vc), h.src_group,
                                    h.src_switch, h.src_endpoint, h.dst_group,
                                    h.dst_switch, h.dst_endpoint, h.cls};
      FlowLast& last = flow_last_[flow];
      if (last.seq > e.seq)
        error("out %d: ordered %s leaves after pkt %u, sent after it in its flow", port,
              pkt_str(e).c_str(), last.id);
      if (e.seq > last.seq) last = {e.seq, e.id};
    }

    e.rx_state = kRxOpen;
    e.rx_port = port;
    e.rx_vc = f.vc;
    e.rx_pool = f.pool;
    e.t_out = g_cycle;
    e.rx.push_back(f);
    o.open = true;
    o.id = id;
    if (on_head_out) on_head_out(e, port);
  } else {
    auto it = pending_.find(o.id);
    if (it == pending_.end()) {
      o.open = false;
      return;
    }
    Expect& e = it->second;
    if (f.head) {
      error("out %d: head of another packet inside %s: %s", port, pkt_str(e).c_str(),
            flit_str(f).c_str());
      e.rx_state = kRxCut;
      o.open = false;
      flit_out(port, f);
      return;
    }
    if (f.vc != e.rx_vc || f.pool != e.rx_pool)
      error("out %d: %s changes VC or pool inside the packet: %s (head vc %d pool %d)", port,
            pkt_str(e).c_str(), flit_str(f).c_str(), e.rx_vc, e.rx_pool);
    size_t idx = e.rx.size();
    bool added = f.tail && f.err && f.zero_data();
    if (!added && (idx >= e.link.size() || f.data != e.link[idx].data))
      error("out %d: flit %zu of %s differs: %s", port, idx, pkt_str(e).c_str(),
            flit_str(f).c_str());
    e.rx.push_back(f);
  }
  if (f.tail) {
    Expect& e = pending_[o.id];
    o.open = false;
    e.rx_state = kRxDone;
    e.t_tail = g_cycle;
    if (on_tail_out) on_tail_out(e, port);
    check_done(e);
  }
}

void Scoreboard::check_done(Expect& e) {
  if (!e.sent_done || e.rx_state != kRxDone) return;
  // the head's routing state was checked when it left
  std::vector<Flit> b = e.body;
  const std::vector<Flit>& r = e.rx;
  if (!b.empty() && !r.empty()) b[0].set_header(r[0].header());
  bool ok = true;
  std::string why;
  if (b.empty()) {
    ok = false;
    why = "packet should have been dropped";
  } else if (!e.flex) {
    if (r.size() != b.size()) {
      ok = false;
      why = "flit count " + std::to_string(r.size()) + " expected " + std::to_string(b.size());
    }
    for (size_t i = 0; ok && i < r.size(); ++i) {
      if (r[i].data != b[i].data || r[i].head != b[i].head || r[i].tail != b[i].tail ||
          r[i].err != b[i].err) {
        ok = false;
        why = "flit " + std::to_string(i) + " is " + flit_str(r[i]) + " expected " +
              flit_str(b[i]);
      }
    }
  } else {
    size_t k = b.size();
    if (r.size() != k && r.size() != k + 1) {
      ok = false;
      why = "truncated packet has " + std::to_string(r.size()) + " flits, stored " +
            std::to_string(k);
    }
    for (size_t i = 0; ok && i < k; ++i) {
      bool last = (i + 1 == r.size());
      if (r[i].data != b[i].data || r[i].head != (i == 0) || r[i].tail != last ||
          r[i].err != last) {
        ok = false;
        why = "flit " + std::to_string(i) + " is " + flit_str(r[i]);
      }
    }
    if (ok && r.size() == k + 1) {
      const Flit& a = r[k];
      if (!a.zero_data() || a.head || !a.tail || !a.err) {
        ok = false;
        why = "added tail is " + flit_str(a);
      }
    }
  }
  if (!ok) error("out %d: %s: %s", e.rx_port, pkt_str(e).c_str(), why.c_str());
  retire(e);
}

void Scoreboard::retire(Expect& e) {
  ++delivered;
  delivered_flits += e.rx.size();
  for (const reg::LogEntry& ev : e.events) shape_events_.push_back(ev);
  if (keep_delivered) done_list.push_back(e);
  pending_.erase(e.id);
}

// ----------------------------------------------------------------------------
// Reset and end of test
// ----------------------------------------------------------------------------
void Scoreboard::core_reset() {
  pending_.clear();
  order_last_.clear();
  reset_traces();
  flow_last_.clear();
  extra_events_.clear();
  shape_events_.clear();
  for (auto& o : out_open_) o = OutOpen();
  for (int p = 0; p < 64; ++p) flits_in[p] = pkts_in[p] = flits_out[p] = pkts_out[p] = 0;
  clear_counts();
}

void Scoreboard::clear_counts() {
  for (int p = 0; p < 64; ++p)
    nonmin_sure[p] = nonmin_maybe[p] = revised_sure[p] = revised_maybe[p] = 0;
}

// Packets that never left may have been counted before they were dropped.
void Scoreboard::route_counts(int port, uint64_t* nonmin_lo, uint64_t* nonmin_hi,
                              uint64_t* revised_lo, uint64_t* revised_hi) const {
  // Only a packet with a Valiant route that it can leave on is counted.
  uint64_t open_nonmin = 0, open_revised = 0;
  for (const auto& kv : pending_) {
    const Expect& e = kv.second;
    if (e.in_port != port || e.point == kNotAdaptive || e.rx_state != kRxNone) continue;
    bool nonmin = false, revised = false;
    for (const Alt& a : e.alts) {
      if (!a.deliver || !a.route.valiant) continue;
      nonmin = true;
      revised = revised || a.route.revise;
    }
    if (nonmin) ++open_nonmin;
    if (revised) ++open_revised;
  }
  *nonmin_lo = nonmin_sure[port];
  *nonmin_hi = nonmin_maybe[port] + open_nonmin;
  *revised_lo = revised_sure[port];
  *revised_hi = revised_maybe[port] + open_revised;
}

int Scoreboard::outstanding_must() const {
  int n = 0;
  for (const auto& kv : pending_) {
    const Expect& e = kv.second;
    if (!e.sent_done || e.rx_state == kRxOpen) {
      ++n;
      continue;
    }
    if (e.must_deliver() && e.rx_state != kRxCut) ++n;
  }
  return n;
}

int Scoreboard::outstanding_any() const { return int(pending_.size()); }

void Scoreboard::report_outstanding(int limit) const {
  int n = 0;
  for (const auto& kv : pending_) {
    const Expect& e = kv.second;
    if (e.must_deliver() || !e.sent_done || e.rx_state == kRxOpen) {
      info("  outstanding %s sent_done %d rx_state %d rx %zu flits, expected%s",
           pkt_str(e).c_str(), e.sent_done, e.rx_state, e.rx.size(), alts_str(e).c_str());
      if (++n >= limit) break;
    }
  }
}

int Scoreboard::finish(const std::vector<reg::LogEntry>& log, const std::vector<int>& lost_drops,
                       const std::vector<int>& lost_errors) {
  int before = g_errors;
  info("order check: %llu Valiant heads too soon for a move, %llu that may have moved, %llu "
       "after a younger packet as moves",
       (unsigned long long)valiant_soon_, (unsigned long long)valiant_late_,
       (unsigned long long)passed_as_move_);

  // Events in classes of equal entries: one class per code, port and VC in
  // the log, and one per port for the drops, and for the other errors, that
  // the log lost and the counters hold.
  struct Class {
    reg::LogEntry ev;
    bool lost;
    bool drop;
    int count;
    std::vector<int> owners;
  };
  std::vector<Class> classes;
  std::map<std::tuple<int, int, int>, int> logged;
  std::map<std::pair<int, bool>, int> counted;
  for (const reg::LogEntry& ev : log) {
    auto key = std::make_tuple(ev.code, ev.port, ev.vc);
    auto it = logged.find(key);
    if (it == logged.end()) {
      it = logged.emplace(key, int(classes.size())).first;
      classes.push_back({ev, false, false, 0, {}});
    }
    ++classes[size_t(it->second)].count;
  }
  for (int drop = 0; drop < 2; ++drop) {
    const std::vector<int>& n = drop ? lost_drops : lost_errors;
    for (size_t p = 0; p < n.size(); ++p) {
      if (n[p] <= 0) continue;
      counted[{int(p), drop != 0}] = int(classes.size());
      classes.push_back({{kEvNone, int(p), 0}, true, drop != 0, n[p], {}});
    }
  }
  auto fits = [&](int code, int port, int vc, std::vector<int>& c) {
    auto it = logged.find(std::make_tuple(code, port, vc));
    if (it != logged.end()) c.push_back(it->second);
    auto jt = counted.find({port, ev_is_drop(code)});
    if (jt != counted.end()) c.push_back(jt->second);
  };

  // definite events, then undelivered packets with the events that could
  // explain them
  std::vector<reg::LogEntry> need = extra_events_;
  need.insert(need.end(), shape_events_.begin(), shape_events_.end());
  for (const auto& kv : pending_)
    for (const reg::LogEntry& ev : kv.second.events) need.push_back(ev);
  std::vector<const Expect*> left;
  for (const auto& kv : pending_) {
    const Expect* e = &kv.second;
    if (e->rx_state == kRxOpen || (e->rx_state == kRxDone && !e->sent_done)) {
      error("%s is incomplete at the end (rx %zu flits, sent_done %d)", pkt_str(*e).c_str(),
            e->rx.size(), e->sent_done);
      continue;
    }
    left.push_back(e);
  }
  std::sort(left.begin(), left.end(),
            [](const Expect* a, const Expect* b) { return a->id < b->id; });

  std::vector<std::vector<int>> cand(need.size() + left.size());
  for (size_t i = 0; i < need.size(); ++i) fits(need[i].code, need[i].port, need[i].vc, cand[i]);
  // A Valiant candidate with no legal level drops its head only when the
  // costs let the head choose it, since an alternate is kept only with a
  // legal level.
  for (size_t i = 0; i < left.size(); ++i) {
    const Expect* e = left[i];
    uint32_t bias_min, hyst_max;
    cost_window(e->t_in, g_cycle, &bias_min, &hyst_max);
    for (const Alt& a : e->alts) {
      if (a.deliver) continue;
      if (a.route.valiant && !valiant_at_head(a.route, bias_min, hyst_max)) continue;
      if (e->rx_state == kRxCut && a.code != kEpochDiscard) continue;
      fits(a.code, a.ev_port, a.ev_vc, cand[need.size() + i]);
    }
  }

  // bipartite matching with a capacity per class
  std::function<bool(int, std::vector<char>&)> augment = [&](int i, std::vector<char>& seen) {
    for (int c : cand[size_t(i)]) {
      Class& k = classes[size_t(c)];
      if (int(k.owners.size()) < k.count) {
        k.owners.push_back(i);
        return true;
      }
    }
    for (int c : cand[size_t(i)]) {
      if (seen[size_t(c)]) continue;
      seen[size_t(c)] = 1;
      Class& k = classes[size_t(c)];
      for (size_t m = 0; m < k.owners.size(); ++m) {
        int other = k.owners[m];
        k.owners[m] = i;
        if (augment(other, seen)) return true;
        k.owners[m] = other;
      }
    }
    return false;
  };
  const char* by_counter = counted.empty() ? "" : " or counter";
  for (size_t i = 0; i < cand.size(); ++i) {
    std::vector<char> seen(classes.size(), 0);
    if (augment(int(i), seen)) continue;
    if (i < need.size()) {
      error("missing log event %s port %d vc %d", ev_name(need[i].code), need[i].port,
            need[i].vc);
    } else {
      const Expect* e = left[i - need.size()];
      error("%s was not delivered and no log event%s explains it; expected%s%s",
            pkt_str(*e).c_str(), by_counter, alts_str(*e).c_str(),
            e->rx_state == kRxCut ? " (cut at output link down)" : "");
    }
  }

  // events that nothing explains
  for (const Class& k : classes) {
    int n = k.count - int(k.owners.size());
    if (n <= 0) continue;
    if (k.lost) {
      error("port %d counts %d %s beyond the log that no packet or event explains", k.ev.port, n,
            k.drop ? "drops" : "errors");
      continue;
    }
    for (int m = 0; m < n; ++m)
      error("unexpected log event %s port %d vc %d", ev_name(k.ev.code), k.ev.port, k.ev.vc);
  }
  return g_errors - before;
}

}  // namespace tb
