// ============================================================================
// model_test.cpp : hand-checked cases for the routing reference model
// ============================================================================
#include <cstdio>
#include <vector>

#include "model.h"
#include "regs.h"
#include "scoreboard.h"
#include "tb_util.h"

using namespace tb;

namespace {

int failures = 0;

struct Case {
  const char* name;
  int in_port;
  int in_vc;
  Header head;
  RouteResult::Kind kind;
  int code;
  int out_port;
  int out_vc;
};

Header hd(uint32_t group, uint32_t sw, uint32_t ep, uint32_t cls = 0) {
  Header h;
  h.dst_group = group;
  h.dst_switch = sw;
  h.dst_endpoint = ep;
  h.src_group = 3;
  h.cls = cls;
  h.length = 2;
  return h;
}

Header nonmin(Header h, uint32_t inter) {
  h.nonminimal = 1;
  h.inter_group = inter;
  return h;
}

Header revised(Header h) {
  h.revised = 1;
  return h;
}

Header with(Header h, uint32_t length, uint32_t src_group) {
  h.length = length;
  h.src_group = src_group;
  return h;
}

void check(const SwitchCfg& cfg, const Case& c) {
  RouteResult r = route(cfg, cfg.bank[0], c.in_port, c.in_vc, c.head.pack());
  bool ok = r.kind == c.kind;
  if (ok && c.kind == RouteResult::kDeliver)
    ok = r.out_port == c.out_port && r.out_vc == c.out_vc;
  if (ok && c.kind == RouteResult::kDrop) ok = r.code == c.code;
  if (!ok) {
    ++failures;
    printf("FAIL %-40s got kind %d code %s out %d vc %d (%s)\n", c.name, r.kind,
           ev_name(r.code), r.out_port, r.out_vc, r.why.c_str());
  }
}

// ----------------------------------------------------------------------------
// Legal sets under adaptive routing
// ----------------------------------------------------------------------------
struct Want {
  RouteResult::Kind kind;
  int code;
  int port;
  int vc;
  bool valiant;
  bool revise;
  std::vector<int> groups;
};

struct AdaptCase {
  const char* name;
  int in_port;
  int in_vc;
  Header head;
  AdaptPoint point;
  std::vector<Want> want;
};

void check_set(const SwitchCfg& cfg, const AdaptCase& c) {
  LegalSet s = legal_routes(cfg, cfg.bank[0], c.in_port, c.in_vc, c.head.pack());
  std::string why;
  if (s.kind != RouteResult::kDeliver) why = "set unknown: " + s.why;
  if (why.empty() && s.point != c.point) why = "adaptive point " + std::to_string(s.point);
  if (why.empty() && s.outcomes.size() != c.want.size())
    why = std::to_string(s.outcomes.size()) + " outcomes, expected " +
          std::to_string(c.want.size());
  for (size_t i = 0; why.empty() && i < c.want.size(); ++i) {
    const Want& w = c.want[i];
    bool found = false;
    for (const Outcome& o : s.outcomes) {
      if (o.kind != w.kind) continue;
      if (w.kind == RouteResult::kDrop) {
        found = found || o.code == w.code;
        continue;
      }
      if (o.out_port != w.port || o.out_vc != w.vc || o.valiant != w.valiant ||
          o.revise != w.revise)
        continue;
      std::bitset<512> g;
      for (int x : w.groups) g.set(size_t(x));
      found = found || o.groups == g;
    }
    if (!found) why = "outcome " + std::to_string(i) + " missing";
  }
  if (!why.empty()) {
    ++failures;
    printf("FAIL %-40s %s\n", c.name, why.c_str());
    for (const Outcome& o : s.outcomes)
      printf("     kind %d code %s out %d vc %d valiant %d revise %d groups %zu\n", o.kind,
             ev_name(o.code), o.out_port, o.out_vc, o.valiant, o.revise, o.groups.count());
  }
}

// Output heads against the legal set: routing state must fit the port.
void check_match(const SwitchCfg& cfg, const char* name, int in_port, int in_vc, Header in,
                 int port, int vc, Header out, bool want_match, bool want_valiant) {
  LegalSet s = legal_routes(cfg, cfg.bank[0], in_port, in_vc, in.pack());
  const Outcome* o = s.match(port, vc, in.pack(), out.pack());
  bool ok = (o != nullptr) == want_match && (!o || o->valiant == want_valiant);
  if (!ok) {
    ++failures;
    printf("FAIL %-40s matched %d valiant %d\n", name, o != nullptr, o ? o->valiant : 0);
  }
}

// ----------------------------------------------------------------------------
// Scoreboard cases
// ----------------------------------------------------------------------------
// One-flit packets into the adaptive switch below, from endpoint input 0
// unless a case names another input VC, with the errors the scoreboard
// raises counted and not printed.
class Board {
 public:
  explicit Board(const SwitchCfg& c) : cfg_(c), sb_(&cfg_) {
    sb_.set_ports(cfg_.num_ports);
    for (int p = 0; p < cfg_.num_ports; ++p) sb_.set_port_down(p, false);
  }

  void send(uint32_t id, Header h, uint64_t cycle, int in_port = 0, int in_vc = 0) {
    g_cycle = cycle;
    TxPacket p;
    p.id = id;
    p.vc = in_vc;
    p.flits.push_back(flit(id, h, in_vc));
    p.sent = 1;
    sb_.head_sent(p, in_port);
    sb_.packet_sent(p, in_port, false);
  }

  void swap_window(bool on) { sb_.set_swap_window(on); }

  int leave(uint32_t id, Header out, int port, int vc, uint64_t cycle) {
    g_cycle = cycle;
    int before = g_errors;
    g_quiet = 1;
    sb_.flit_out(port, flit(id, out, vc));
    g_quiet = 0;
    int raised = g_errors - before;
    g_errors = before;
    return raised;
  }

  int finish(int code, uint64_t cycle) {
    g_cycle = cycle;
    int before = g_errors;
    g_quiet = 1;
    sb_.finish({{code, 0, 0}});
    g_quiet = 0;
    int raised = g_errors - before;
    g_errors = before;
    return raised;
  }

  uint64_t nonmin_most() const {
    uint64_t lo, hi, revised_lo, revised_hi;
    sb_.route_counts(0, &lo, &hi, &revised_lo, &revised_hi);
    return hi;
  }

  void write(uint16_t addr, uint32_t data, uint64_t cycle) {
    sb_.reg_write_begin(addr, data, cycle);
    sb_.reg_write_end(addr, cycle + 4);
  }

 private:
  static Flit flit(uint32_t id, Header h, int vc) {
    Flit f;
    f.set_header(h.pack());
    f.data[2] = id;
    f.head = true;
    f.tail = true;
    f.vc = uint8_t(vc);
    return f;
  }

  SwitchCfg cfg_;
  Scoreboard sb_;
};

void expect_errors(const char* name, int raised, bool want) {
  if ((raised > 0) != want) {
    ++failures;
    printf("FAIL %-40s %d errors\n", name, raised);
  }
}

// Group 1 leaves on global ports 2 and 3, group 2 on port 3 and group 3 on
// local port 4, so through group 3 a head leaves on port 4 at L0.
int scoreboard_cases(const SwitchCfg& c) {
  Header fresh;
  fresh.dst_group = 1;
  fresh.dst_switch = 4;
  fresh.dst_endpoint = 9;
  Header via3 = nonmin(fresh, 3);
  Header via2 = nonmin(fresh, 2);
  int n = 0;

  // order of Valiant heads against REROUTE_TIMEOUT
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.send(2, fresh, 101);
    int raised = b.leave(1, via3, 4, 0, 130) + b.leave(2, via3, 4, 0, 131);
    expect_errors("valiant heads in order", raised, false);
  }
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.send(2, fresh, 101);
    b.leave(2, via3, 4, 0, 130);
    expect_errors("valiant head passed too soon for a move", b.leave(1, via3, 4, 0, 131), true);
  }
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.send(2, fresh, 101);
    b.leave(2, via3, 4, 0, 130);
    expect_errors("valiant head passed after a possible move", b.leave(1, via3, 4, 0, 165),
                  false);
  }
  {
    Board b(c);
    b.write(reg::kRerouteTimeout, 0, 10);
    b.send(1, fresh, 100);
    b.send(2, fresh, 101);
    b.leave(2, via3, 4, 0, 130);
    expect_errors("valiant head passed, REROUTE_TIMEOUT 0", b.leave(1, via3, 4, 0, 400), true);
  }
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.write(reg::kRerouteTimeout, 0, 105);
    b.send(2, fresh, 110);
    b.leave(2, via3, 4, 0, 130);
    expect_errors("valiant head passed, REROUTE_TIMEOUT 64 then 0", b.leave(1, via3, 4, 0, 400),
                  false);
  }
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.send(2, fresh, 101);
    b.leave(2, fresh, 2, 0, 130);
    expect_errors("minimal head passed", b.leave(1, fresh, 2, 0, 400), true);
  }
  n += 6;

  // Valiant routes that only a move can take
  {
    Board b(c);
    b.send(1, fresh, 100);
    expect_errors("valiant on a minimal port, soon", b.leave(1, via2, 3, 0, 130), true);
    b.send(2, fresh, 200);
    expect_errors("valiant on a minimal port, late", b.leave(2, via2, 3, 0, 300), false);
  }
  {
    Board b(c);
    b.write(reg::kAdaptBias, 1023, 10);
    b.send(1, fresh, 100);
    expect_errors("valiant at ADAPT_BIAS 1023, soon", b.leave(1, via3, 4, 0, 130), true);
    b.send(2, fresh, 200);
    expect_errors("valiant at ADAPT_BIAS 1023, late", b.leave(2, via3, 4, 0, 300), false);
  }
  {
    Board b(c);
    b.send(1, fresh, 100);
    b.write(reg::kAdaptBias, 1023, 110);
    expect_errors("valiant while ADAPT_BIAS is written", b.leave(1, via3, 4, 0, 130), false);
  }
  n += 5;

  // heads with one route
  {
    Board b(c);
    b.send(1, via3, 100);
    expect_errors("nonminimal endpoint head on its route", b.leave(1, via3, 4, 0, 130), false);
    b.send(2, via3, 200);
    expect_errors("nonminimal endpoint head on port0", b.leave(2, via3, 2, 0, 230), true);
    b.send(3, via3, 300);
    expect_errors("nonminimal endpoint head re-costed", b.leave(3, via2, 3, 0, 400), true);
  }
  {
    Board b(c);
    Header none = fresh;
    none.dst_group = 4;
    b.send(1, none, 100);
    expect_errors("no usable minimal port, valiant", b.leave(1, nonmin(none, 3), 4, 0, 130),
                  true);
  }
  n += 4;

  // Group 5 leaves on endpoint port 7, which gives a Valiant head no level.
  {
    Board b(c);
    b.send(1, fresh, 100);
    expect_errors("dropped for a Valiant candidate", b.finish(kUnroutable, 500), false);
  }
  {
    Board b(c);
    b.write(reg::kAdaptBias, 1023, 10);
    b.send(1, fresh, 100);
    expect_errors("dropped for a Valiant candidate at ADAPT_BIAS 1023",
                  b.finish(kUnroutable, 500), true);
  }
  {
    Board b(c);
    Header none = fresh;
    none.dst_group = 4;
    b.send(1, none, 100);
    uint64_t unroutable = b.nonmin_most();
    b.send(2, fresh, 110);
    if (unroutable != 0 || b.nonmin_most() != 1) {
      ++failures;
      printf("FAIL %-40s CNT_NONMIN up to %llu and %llu\n", "counts of packets not delivered",
             (unsigned long long)unroutable, (unsigned long long)b.nonmin_most());
    }
  }
  n += 3;

  // Ordered flows are kept in order per input VC only. Endpoint 0 is on
  // port 0 in bank 0 and on port 7 in bank 1.
  Header flow = hd(0, 2, 0);
  flow.ordered = 1;
  flow.src_group = 7;
  flow.src_switch = 2;
  flow.src_endpoint = 11;
  flow.length = 0;
  SwitchCfg swapped = c;
  swapped.bank[1] = c.bank[0];
  swapped.bank[1].ep[0] = PortEntry{7, true, true};
  {
    Board b(c);
    b.send(1, flow, 100, 1, 0);
    b.send(2, flow, 101, 1, 0);
    int raised = b.leave(1, flow, 0, 0, 130) + b.leave(2, flow, 0, 0, 131);
    expect_errors("ordered flow of one input VC in order", raised, false);
  }
  {
    Board b(c);
    b.send(1, flow, 100, 1, 0);
    b.send(2, flow, 101, 1, 0);
    b.leave(2, flow, 0, 0, 130);
    expect_errors("ordered flow of one input VC passed", b.leave(1, flow, 0, 0, 131), true);
  }
  {
    Board b(swapped);
    b.swap_window(true);
    b.send(1, flow, 100, 1, 0);
    b.send(2, flow, 101, 1, 0);
    b.leave(2, flow, 7, 0, 130);
    expect_errors("ordered flow passed across outputs", b.leave(1, flow, 0, 0, 131), true);
  }
  {
    Board b(c);
    b.send(1, flow, 100, 1, 0);
    b.send(2, flow, 101, 1, 3);
    b.leave(2, flow, 0, 0, 130);
    expect_errors("ordered flow on two input VCs passed", b.leave(1, flow, 0, 0, 131), false);
  }
  {
    Board b(c);
    b.send(1, flow, 100, 1, 0);
    b.send(2, flow, 101, 4, 0);
    b.leave(2, flow, 0, 0, 130);
    expect_errors("ordered flow on two inputs passed", b.leave(1, flow, 0, 0, 131), false);
  }
  n += 5;
  return n;
}

int adaptive_cases() {
  // ports 0 endpoint, 1 local, 2 global, 3 global, 4 local, 5 global masked,
  // 6 global off, 7 endpoint; group 0 of 6, switch 2
  SwitchCfg c;
  c.num_ports = 8;
  c.my_group = 0;
  c.my_switch = 2;
  c.group_count = 6;
  const uint8_t roles[8] = {kEndpoint, kLocal, kGlobal, kGlobal, kLocal, kGlobal, kOff, kEndpoint};
  for (int p = 0; p < 8; ++p) c.role[p] = roles[p];
  c.mask = 1ULL << 5;
  Bank& b = c.bank[0];
  auto ge = [](int p0, bool v0, int p1, bool v1, int hops) {
    GroupEntry g;
    g.port0 = uint8_t(p0);
    g.valid0 = v0;
    g.port1 = uint8_t(p1);
    g.valid1 = v1;
    g.hops = uint8_t(hops);
    g.known = true;
    return g;
  };
  b.group[0] = ge(0, false, 0, false, 0);
  b.group[1] = ge(2, true, 3, true, 1);  // two minimal ports
  b.group[2] = ge(3, true, 2, false, 1);
  b.group[3] = ge(5, true, 4, true, 2);  // port0 masked, falls to local 4
  b.group[4] = ge(6, true, 0, false, 2);  // only an off port
  b.group[5] = ge(7, true, 3, true, 1);  // an endpoint port
  for (int e = 0; e < 64; ++e) b.ep[e] = PortEntry{uint8_t(e % 2 ? 7 : 0), true, true};
  for (int s = 0; s < 32; ++s) b.sw[s] = PortEntry{1, true, true};

  auto head = [](uint32_t dst) {
    Header h;
    h.dst_group = dst;
    h.dst_switch = 4;
    h.dst_endpoint = 9;
    h.src_group = 0;
    h.length = 1;
    return h;
  };
  auto ordered = [](Header h) {
    h.ordered = 1;
    return h;
  };
  auto response = [](Header h) {
    h.cls = 1;
    return h;
  };
  const auto D = RouteResult::kDeliver;
  const auto X = RouteResult::kDrop;

  std::vector<AdaptCase> cases = {
      // source switch: both minimal ports, then intermediate groups by port
      {"source, two minimal ports", 0, 0, head(1), kAtSource,
       {{D, 0, 2, 0, false, false, {}},
        {D, 0, 3, 0, false, false, {}},
        {D, 0, 3, 0, true, false, {2}},
        {D, 0, 4, 0, true, false, {3}},
        {X, kUnroutable, -1, -1, true, false, {}}}},
      {"source, response class", 0, 4, response(head(2)), kAtSource,
       {{D, 0, 3, 4, false, false, {}},
        {D, 0, 2, 4, true, false, {1}},
        {D, 0, 4, 4, true, false, {3}},
        {X, kUnroutable, -1, -1, true, false, {}}}},
      {"source, masked port0 falls back", 0, 0, head(3), kAtSource,
       {{D, 0, 4, 0, false, false, {}},
        {D, 0, 2, 0, true, false, {1}},
        {D, 0, 3, 0, true, false, {2}},
        {X, kUnroutable, -1, -1, true, false, {}}}},
      // no usable minimal port: dropped, never Valiant
      {"source, minimal port off", 0, 0, head(4), kAtSource,
       {{X, kUnroutable, -1, -1, false, false, {}}}},
      {"source, revised head keeps L1", 0, 0, revised(head(2)), kAtSource,
       {{D, 0, 3, 0, false, false, {}},
        {D, 0, 2, 0, true, false, {1}},
        {D, 0, 4, 1, true, false, {3}},
        {X, kUnroutable, -1, -1, true, false, {}}}},
      // a head that arrives nonminimal keeps the route its fields name
      {"source, head already nonminimal", 0, 0, nonmin(head(1), 3), kNotAdaptive,
       {{D, 0, 4, 0, false, false, {}}}},
      // first local hop: Valiant leaves revised, L1 local or G0 global
      {"first local hop", 1, 0, head(1), kAtFirstHop,
       {{D, 0, 2, 0, false, false, {}},
        {D, 0, 3, 0, false, false, {}},
        {D, 0, 3, 0, true, true, {2}},
        {D, 0, 4, 1, true, true, {3}},
        {X, kUnroutable, -1, -1, true, true, {}}}},
      {"first local hop, minimal to local", 1, 0, head(3), kAtFirstHop,
       {{X, kNoLevel, -1, -1, false, false, {}},
        {D, 0, 2, 0, true, true, {1}},
        {D, 0, 3, 0, true, true, {2}},
        {X, kUnroutable, -1, -1, true, true, {}}}},
      // not adaptive: one outcome by section 5.2
      {"ordered stays on port0", 0, 0, ordered(head(1)), kNotAdaptive,
       {{D, 0, 2, 0, false, false, {}}}},
      {"local level 1 is past the first hop", 1, 1, head(1), kNotAdaptive,
       {{D, 0, 2, 0, false, false, {}}}},
      {"local revised head", 1, 0, revised(head(1)), kNotAdaptive,
       {{D, 0, 2, 0, false, false, {}}}},
      {"local nonminimal head", 1, 0, nonmin(head(1), 2), kNotAdaptive,
       {{D, 0, 3, 0, false, false, {}}}},
      {"global input", 2, 0, head(1), kNotAdaptive, {{X, kNoLevel, -1, -1, false, false, {}}}},
      {"own group", 0, 0, head(0), kNotAdaptive, {{D, 0, 1, 3, false, false, {}}}},
  };
  for (const AdaptCase& k : cases) check_set(c, k);
  int n = int(cases.size());

  // fewer than three groups: minimal only
  SwitchCfg two = c;
  two.group_count = 2;
  AdaptCase g2 = {"two groups", 0, 0, head(1), kNotAdaptive, {{D, 0, 2, 0, false, false, {}}}};
  check_set(two, g2);
  ++n;

  // three groups: the only intermediate group is neither G nor dst_group
  SwitchCfg three = c;
  three.group_count = 3;
  AdaptCase g3 = {"three groups", 0, 0, head(1), kAtSource,
                  {{D, 0, 2, 0, false, false, {}},
                   {D, 0, 3, 0, false, false, {}},
                   {D, 0, 3, 0, true, false, {2}}}};
  check_set(three, g3);
  ++n;

  // many groups, nonzero G: never G, never dst_group, never at GROUP_COUNT
  SwitchCfg many = c;
  many.group_count = 300;
  many.my_group = 7;
  for (int g = 6; g < 300; ++g) many.bank[0].group[g] = ge(g % 2 ? 2 : 3, true, 0, false, 2);
  many.bank[0].group[299] = ge(4, true, 0, false, 2);
  std::vector<int> even, odd;
  for (int g = 6; g < 299; ++g) {
    if (g == 7 || g == 100) continue;
    (g % 2 ? odd : even).push_back(g);
  }
  odd.push_back(1);
  even.push_back(2);
  Header hm = head(100);
  hm.src_group = 7;
  AdaptCase gm = {"many groups", 0, 0, hm, kAtSource,
                  {{D, 0, 3, 0, false, false, {}},
                   {D, 0, 2, 0, true, false, odd},
                   {D, 0, 4, 0, true, false, {3, 299}},
                   {X, kUnroutable, -1, -1, true, false, {}}}};
  check_set(many, gm);
  ++n;

  // Candidates on the only minimal port cost at least ADAPT_BIAS more than
  // the minimal route, so they carry the packet only while ADAPT_BIAS is at
  // most ADAPT_HYST. They are never its alternate.
  SwitchCfg flat = many;
  flat.adapt.bias = flat.adapt.hyst;
  AdaptCase gf = {"many groups, ADAPT_BIAS at ADAPT_HYST", 0, 0, hm, kAtSource,
                  {{D, 0, 3, 0, false, false, {}},
                   {D, 0, 2, 0, true, false, odd},
                   {D, 0, 3, 0, true, false, even},
                   {D, 0, 4, 0, true, false, {3, 299}},
                   {X, kUnroutable, -1, -1, true, false, {}}}};
  check_set(flat, gf);
  ++n;

  // the same at the first local hop, where both leave on G0
  AdaptCase gl = {"many groups, first local hop", 1, 0, hm, kAtFirstHop,
                  {{D, 0, 3, 0, false, false, {}},
                   {D, 0, 2, 0, true, true, odd},
                   {D, 0, 4, 1, true, true, {3, 299}},
                   {X, kUnroutable, -1, -1, true, true, {}}}};
  check_set(many, gl);
  ++n;

  // output heads
  Header in = head(1);
  Header v = nonmin(in, 2);
  check_match(c, "minimal head unchanged", 0, 0, in, 2, 0, in, true, false);
  check_match(c, "valiant head via its group", 0, 0, in, 3, 0, v, true, true);
  check_match(c, "valiant head names G", 0, 0, in, 3, 0, nonmin(in, 0), false, false);
  check_match(c, "valiant head names dst_group", 0, 0, in, 3, 0, nonmin(in, 1), false, false);
  check_match(c, "valiant head on the wrong port", 0, 0, in, 2, 0, v, false, false);
  check_match(c, "valiant head without revised", 1, 0, in, 3, 0, v, false, false);
  check_match(c, "revised head at first hop", 1, 0, in, 3, 0, revised(v), true, true);
  check_match(c, "revised head at the source", 0, 0, in, 3, 0, revised(v), false, false);
  check_match(c, "minimal head marked revised", 1, 0, in, 2, 0, revised(in), false, false);
  check_match(c, "ordered head made valiant", 0, 0, ordered(in), 3, 0, ordered(v), false, false);
  n += 10;

  // one minimal port: a Valiant head on it is a move onto the route it had
  Header in2 = head(2);
  Header v2 = nonmin(in2, 4);
  SwitchCfg same = c;
  same.group_count = 6;
  same.bank[0].group[4] = ge(3, true, 0, false, 1);
  check_match(same, "valiant head on the minimal port", 0, 0, in2, 3, 0, v2, false, false);
  check_match(same, "valiant head on the minimal port, revised", 1, 0, in2, 3, 0, revised(v2),
              false, false);
  same.adapt.bias = 0;
  check_match(same, "same, ADAPT_BIAS 0", 0, 0, in2, 3, 0, v2, true, true);
  n += 3;

  // Valiant at the head or only by a move, against ADAPT_BIAS and ADAPT_HYST
  LegalSet two_min = legal_routes(c, c.bank[0], 0, 0, head(1).pack());
  auto valiant_on = [&](int port) {
    for (const Outcome& o : two_min.outcomes)
      if (o.valiant && o.kind == RouteResult::kDeliver && o.out_port == port) return o;
    return Outcome();
  };
  struct HeadCase {
    const char* name;
    int port;
    uint32_t bias, hyst;
    bool want;
  } hd_cases[] = {
      {"valiant on a minimal port, bias above hyst", 3, 32, 8, false},
      {"valiant on a minimal port, bias at hyst", 3, 8, 8, true},
      {"valiant on another port, reset values", 4, 32, 8, true},
      {"valiant on another port, bias at 255 h + hyst", 4, 263, 8, true},
      {"valiant on another port, bias above 255 h + hyst", 4, 264, 8, false},
      {"minimal route", 2, 1023, 0, false},
  };
  for (const HeadCase& x : hd_cases) {
    Outcome o = valiant_on(x.port);
    if (x.port == 2) o = Outcome();
    if ((x.port != 2 && !o.valiant) || valiant_at_head(o, x.bias, x.hyst) != x.want) {
      ++failures;
      printf("FAIL %-40s valiant %d minimal port %d hops %d\n", x.name, o.valiant,
             o.on_minimal_port, o.minimal_hops);
    }
    ++n;
  }

  // metric, field and hysteresis
  AdaptCfg a;
  struct MetricCase {
    int u, w, held, f, want;
  } mc[] = {{0, 0, 512, 0, 0},  {0, 0, 0, 0, 255},   {9, 4, 500, 0, 19},
            {0, 0, 600, 3, 48}, {0, 0, 400, 15, 255}, {0, 0, 312, 0, 100}};
  for (const MetricCase& m : mc) {
    int got = metric_value(a, m.u, m.w, m.held, m.f);
    if (got != m.want) {
      ++failures;
      printf("FAIL metric U %d W %d held %d F %d: %d expected %d\n", m.u, m.w, m.held, m.f, got,
             m.want);
    }
    ++n;
  }
  AdaptCfg shifted;
  shifted.shift_unsent = 1;
  shifted.shift_waiting = 2;
  shifted.shift_missing = 3;
  shifted.shift_remote = 4;
  shifted.credit_ref = 100;
  int got = metric_value(shifted, 9, 9, 20, 7);
  if (got != 4 + 2 + 10 + 7) {
    ++failures;
    printf("FAIL metric with shifts: %d expected 23\n", got);
  }
  ++n;
  std::vector<int> metrics = {250, 40, 33, 47, 0, 200, 255, 16};
  SwitchCfg sel = c;
  int f_role = cong_field(sel, metrics);
  sel.adapt.cong_use_sel = true;
  sel.adapt.cong_sel = 0x82;
  int f_sel = cong_field(sel, metrics);
  sel.adapt.cong_sel = 0;
  int f_none = cong_field(sel, metrics);
  if (f_role != 12 || f_sel != 2 || f_none != 0) {
    ++failures;
    printf("FAIL congestion field %d %d %d expected 12 2 0\n", f_role, f_sel, f_none);
  }
  ++n;
  struct HystCase {
    bool bit;
    int min, val;
    bool want;
  } hc[] = {{false, 50, 41, true}, {false, 50, 42, false}, {true, 50, 58, true},
            {true, 50, 59, false}, {false, 10, 10, false}, {true, 10, 10, true}};
  for (const HystCase& x : hc) {
    if (hyst_update(x.bit, x.min, x.val, 8) != x.want) {
      ++failures;
      printf("FAIL hysteresis bit %d min %d valiant %d\n", x.bit, x.min, x.val);
    }
    ++n;
  }
  n += scoreboard_cases(c);
  return n;
}


// ----------------------------------------------------------------------------
// Valiant draws and slots
// ----------------------------------------------------------------------------
// Writes reach the model as the harness reports them: accepted in cycle A
// and answered OKAY in A + 2.
void model_write(ValiantModel& m, uint16_t addr, uint32_t data, uint64_t accepted) {
  m.write_accepted(addr, data, accepted);
  m.write_answered(addr, data, accepted, reg::kOkay);
}

void expect_true(const char* name, bool ok) {
  if (!ok) {
    ++failures;
    printf("FAIL %s\n", name);
  }
}

int lfsr_cases() {
  int n = 0;
  expect_true("lfsr one step from 1", lfsr_step(1, 1) == 0xB400);
  ++n;
  uint16_t s = 1;
  int period = 0;
  do {
    s = lfsr_step(s, 1);
    ++period;
  } while (s != 1 && period < 70000);
  expect_true("lfsr period 65535", period == 65535);
  ++n;

  // reset: 1 in R, the reset seed in R + 1, then 16 steps a cycle
  ValiantModel m;
  m.core_reset(4, 10);
  model_write(m, reg::kLfsrSeed, 0x1234, 20);
  model_write(m, reg::kLfsrSeed, 0, 40);
  m.run_to(60);
  expect_true("lfsr after reset", m.lfsr(10) == 1 && m.lfsr(11) == 1 &&
                                      m.lfsr(12) == lfsr_step(1, 16) &&
                                      m.lfsr(22) == lfsr_step(1, 16 * 11));
  expect_true("lfsr seed in A + 3", m.lfsr(23) == 0x1234 && m.lfsr(24) == lfsr_step(0x1234, 16));
  expect_true("lfsr seed 0 loads as 1",
              m.lfsr(43) == 1 && m.lfsr(42) == lfsr_step(0x1234, 16 * 19));
  n += 3;
  return n;
}

// Every group other than G below GROUP_COUNT is drawn at least once in any
// 17 (GROUP_COUNT - 1) consecutive cycles, and every draw is valid.
int coverage_case(uint32_t count, uint32_t group) {
  ValiantModel m;
  m.core_reset(4, 10);
  model_write(m, reg::kGroupCount, count, 10);
  model_write(m, reg::kSwitchId, group, 14);
  uint64_t from = 20;
  uint64_t span = 17 * uint64_t(count - 1);
  uint64_t to = from + 65535 + span;
  m.run_to(to);
  std::vector<uint64_t> last(count, from - 1);
  bool ok = true;
  for (uint64_t t = from; t <= to && ok; ++t) {
    const Draw* d = m.draw(t);
    if (!d || !d->valid || d->group == group || d->group >= count) ok = false;
    if (ok) {
      if (t - last[d->group] > span) ok = false;
      last[d->group] = t;
    }
  }
  for (uint32_t g = 0; g < count && ok; ++g)
    if (g != group && to - last[g] >= span) ok = false;
  char name[96];
  snprintf(name, sizeof name, "draws cover GROUP_COUNT %u, G %u", count, group);
  expect_true(name, ok);
  return 1;
}

// Design review case C4: draws of A + 2 and A + 3 scaled by the old
// GROUP_COUNT, and the draw of A + 2 stepping over the old G.
int write_cases() {
  int n = 0;
  {
    ValiantModel m;
    m.core_reset(4, 10);
    model_write(m, reg::kGroupCount, 4, 12);
    model_write(m, reg::kLfsrSeed, 0x8000, 30);
    model_write(m, reg::kGroupCount, 8, 33);
    m.run_to(40);
    const Draw* d = m.draw(35);
    expect_true("GROUP_COUNT 4 to 8, S(A) 0x8000", m.lfsr(33) == 0x8000 && d && d->valid &&
                                                      d->group == 2 && d->plain_valid &&
                                                      d->plain_group == 4);
    uint32_t j3 = uint32_t((uint64_t(m.lfsr(34)) * 3) >> 16);
    uint32_t j7 = uint32_t((uint64_t(m.lfsr(35)) * 7) >> 16);
    expect_true("GROUP_COUNT 4 to 8, A + 3 old scale",
                m.draw(36)->group == j3 + 1 && m.draw(36)->valid);
    expect_true("GROUP_COUNT 4 to 8, A + 4 new scale", m.draw(37)->group == j7 + 1);
    n += 3;
  }
  {
    // a draw of A + 2 at 5 tested against the old count of 8
    ValiantModel m;
    m.core_reset(4, 10);
    model_write(m, reg::kGroupCount, 8, 12);
    model_write(m, reg::kLfsrSeed, 0xA000, 30);
    model_write(m, reg::kGroupCount, 4, 33);
    m.run_to(40);
    const Draw* d = m.draw(35);
    expect_true("GROUP_COUNT 8 to 4, A + 2 tested against 8",
                d && d->valid && d->group == 5 && d->plain_valid && d->plain_group == 2);
    n += 1;
  }
  {
    ValiantModel m;
    m.core_reset(4, 10);
    model_write(m, reg::kGroupCount, 8, 12);
    model_write(m, reg::kLfsrSeed, 0x3000, 30);
    model_write(m, reg::kSwitchId, 2, 33);
    m.run_to(40);
    const Draw* d = m.draw(35);
    expect_true("SWITCH_ID 0 to 2, A + 2 draws the new G",
                d && d->valid && d->group == 2 && d->plain_group == 1);
    uint32_t j = uint32_t((uint64_t(m.lfsr(34)) * 7) >> 16);
    expect_true("SWITCH_ID 0 to 2, A + 3 steps over the new G",
                m.draw(36)->group == (j >= 2 ? j + 1 : j));
    n += 2;
  }
  return n;
}

// Ports 0 endpoint, 1 local, 2 and 3 global. Bank 1 sends group 1 to port 2
// and every other group to port 3, and group 6 has no valid port.
void slot_setup(ValiantModel& m, uint64_t& t, uint32_t count) {
  m.core_reset(4, 10);
  t = 10;
  auto w = [&](uint16_t addr, uint32_t data) {
    model_write(m, addr, data, t);
    t += 4;
  };
  w(reg::kPortRole0, (1u << 2) | (2u << 4) | (2u << 6));
  w(reg::kGroupCount, count);
  for (uint32_t g = 0; g < count; ++g) {
    w(reg::kTblAddr, reg::tbl_addr(reg::kTblGroup, int(g), 1));
    uint32_t entry = g == 6 ? 0 : (g == 1 ? 2u : 3u) | 0x80 | (1u << 16);
    w(reg::kTblData, entry);
  }
  w(reg::kBankCtrl, 1);
  t += 50;
  m.run_to(t - 1);
}

void head_flit(ValiantModel& m, int port, uint32_t tag, uint32_t dst, uint64_t cycle) {
  Header h;
  h.dst_group = dst;
  h.src_group = 0;
  Flit f;
  f.set_header(h.pack());
  f.head = true;
  f.tail = true;
  m.flit_taken(port, f, tag, cycle);
}

int slot_cases() {
  int n = 0;
  ValiantModel m;
  uint64_t t;
  slot_setup(m, t, 8);
  expect_true("slots filled from the selected bank",
              m.slots(0)[0].full && m.slots(0)[0].bank == 1 && m.slots(0)[1].full &&
                  m.slots(0)[1].bank == 1 && m.slots(0)[0].group != m.slots(0)[1].group);
  ++n;

  // heads every six cycles until a slot holds dst_group 1, then one more
  uint32_t tag = 1;
  int found = -1;
  uint64_t found_at = 0;
  std::array<Slot, 2> before{};
  for (int k = 0; k < 400 && found < 0; ++k) {
    before = m.slots(0);
    head_flit(m, 0, tag, 1, t);
    m.run_to(t + 1);
    const HeadDraws* r = m.head(tag);
    for (int j = 0; j < 2 && r; ++j)
      if (r->slots[size_t(j)].group == 1 && r->costed[size_t(j)]) {
        found = j;
        found_at = t + 1;
      }
    if (r) {
      bool ok = r->adaptive && r->routed == t + 1;
      for (int j = 0; j < 2; ++j) {
        const Slot& s = before[size_t(j)];
        bool cand = s.group != 1 && s.group != 6;
        bool listed = false;
        for (int c = 0; c < r->count; ++c) listed |= r->candidates[size_t(c)].slot == j;
        ok = ok && r->costed[size_t(j)] && listed == cand;
      }
      if (!ok) {
        expect_true("head costs both slots and lists the candidates", false);
        break;
      }
    }
    ++tag;
    t += 6;
    m.run_to(t - 1);
  }
  expect_true("a slot holds dst_group at a head", found >= 0);
  n += 2;
  if (found >= 0) {
    const Slot& s = m.slots(0)[size_t(found)];
    expect_true("slot holding dst_group fetched again",
                s.drawn > found_at && s.drawn <= found_at + 4);
    ++n;
  }

  // back-to-back heads share their candidates
  head_flit(m, 0, tag, 1, t);
  head_flit(m, 0, tag + 1, 1, t + 1);
  m.run_to(t + 4);
  const HeadDraws* a = m.head(tag);
  const HeadDraws* b = m.head(tag + 1);
  bool same = a && b && a->count == b->count;
  for (int c = 0; same && c < a->count; ++c)
    same = a->candidates[size_t(c)].group == b->candidates[size_t(c)].group;
  expect_true("back-to-back heads have the same candidates", same && b->routed == t + 2);
  n += 1;
  t += 10;
  m.run_to(t - 1);

  // a bad head routes nothing, so its cycle fetches
  {
    Header h;
    h.dst_group = 1;
    h.src_group = 5;
    Flit f;
    f.set_header(h.pack());
    f.head = f.tail = true;
    m.flit_taken(0, f, 9000, t);
    m.run_to(t + 3);
    expect_true("bad head not routed", m.head(9000) == nullptr);
    ++n;
    t += 10;
    m.run_to(t - 1);
  }

  // a swap leaves the slots stale until fetched again from the new bank
  // The input routes with the old bank in A + 2 and with the new one from
  // A + 3, where the slots of the old bank are emptied.
  model_write(m, reg::kBankCtrl, 0, t);
  head_flit(m, 0, 9001, 1, t + 1);
  head_flit(m, 0, 9002, 1, t + 2);
  head_flit(m, 0, 9003, 1, t + 3);
  m.run_to(t + 10);
  expect_true("heads after a swap have no candidate",
              m.head(9002) && m.head(9002)->count == 0 && m.head(9003) &&
                  m.head(9003)->count == 0 && m.head(9002)->adaptive);
  expect_true("slots of the old bank kept while the input uses it",
              m.head(9001) && m.head(9001)->count > 0);
  n += 2;

  // the two slots never hold one group
  bool apart = true;
  t += 10;
  for (int k = 0; k < 3000; ++k) {
    ++t;
    if (k % 3 == 0) head_flit(m, 1, 10000 + uint32_t(k), 1, t);
    m.run_to(t - 1);
    const auto& s = m.slots(1);
    if (s[0].full && s[1].full && s[0].group == s[1].group) apart = false;
  }
  expect_true("slots never hold one group", apart);
  expect_true("no head or write reached the model late", m.late == 0);
  n += 2;
  return n;
}

// In the cycle in which a slot of the old bank is emptied, a fetch into the
// other slot is still tested against its group.
int emptied_slot_case() {
  ValiantModel m;
  uint64_t t;
  slot_setup(m, t, 4);
  int emptied = 0, held = 0;
  bool apart = true;
  uint32_t bank = 1;
  for (int round = 0; round < 200; ++round) {
    model_write(m, reg::kLfsrSeed, 0x1000 + uint32_t(round) * 0x137, t);
    t += 8;
    m.run_to(t - 1);
    bank ^= 1;
    model_write(m, reg::kBankCtrl, bank, t);
    for (uint64_t e = t; e < t + 10; ++e) {
      std::array<Slot, 2> before = m.slots(0);
      m.run_to(e);
      std::array<Slot, 2> during = m.slots(0);
      for (int k = 0; k < 2; ++k) {
        if (!before[size_t(k)].full || during[size_t(k)].full) continue;
        ++emptied;
        const Draw* d = m.draw(e);
        if (!d || !d->valid || d->group != during[size_t(k)].group) continue;
        ++held;
        m.run_to(e + 2);
        const Slot& other = m.slots(0)[size_t(1 - k)];
        if (other.full && other.drawn == e) apart = false;
      }
    }
    t += 20;
    m.run_to(t - 1);
  }
  expect_true("slots of the old bank emptied after swaps", emptied > 0);
  expect_true("draw equal to an emptied slot met", held > 0);
  expect_true("no fetch of the group of a slot emptied in its cycle", apart);
  return 3;
}

int valiant_cases() {
  int n = lfsr_cases();
  n += coverage_case(3, 0);
  n += coverage_case(3, 2);
  n += coverage_case(4, 1);
  n += coverage_case(8, 0);
  n += coverage_case(37, 5);
  n += coverage_case(512, 511);
  n += coverage_case(512, 6);
  n += write_cases();
  n += slot_cases();
  n += emptied_slot_case();
  return n;
}

}  // namespace

int main() {
  // ports 0 endpoint, 1 local, 2 global, 3 local, 4 off, 5 local masked,
  // 6 endpoint, 7 global; eight ports exist
  SwitchCfg c;
  c.num_ports = 8;
  c.my_group = 3;
  c.my_switch = 5;
  c.group_count = 8;
  const uint8_t roles[8] = {kEndpoint, kLocal, kGlobal, kLocal, kOff, kLocal, kEndpoint, kGlobal};
  for (int p = 0; p < 8; ++p) c.role[p] = roles[p];
  c.mask = 1ULL << 5;
  Bank& b = c.bank[0];
  auto pe = [](int port, bool valid) { return PortEntry{uint8_t(port), valid, true}; };
  b.ep[0] = pe(0, true);
  b.ep[1] = pe(1, true);
  b.ep[2] = pe(4, true);
  b.ep[3] = pe(5, true);
  b.ep[4] = pe(9, true);
  b.ep[5] = pe(0, false);
  b.ep[6] = pe(6, true);
  b.sw[1] = pe(1, true);
  b.sw[2] = pe(2, true);
  b.sw[3] = pe(0, true);
  auto ge = [](int p0, bool v0, int p1, bool v1) {
    GroupEntry g;
    g.port0 = uint8_t(p0);
    g.valid0 = v0;
    g.port1 = uint8_t(p1);
    g.valid1 = v1;
    g.known = true;
    return g;
  };
  b.group[0] = ge(2, true, 7, true);
  b.group[1] = ge(1, true, 3, true);
  b.group[2] = ge(1, false, 2, true);
  b.group[6] = ge(5, true, 1, true);
  b.group[7] = ge(1, false, 2, false);
  b.group[4] = ge(4, true, 3, true);
  b.group[100] = ge(3, true, 1, true);

  const auto D = RouteResult::kDeliver;
  const auto X = RouteResult::kDrop;
  const Case cases[] = {
      // ejection
      {"eject to endpoint", 0, 0, hd(3, 5, 0), D, 0, 0, 0},
      {"eject response class", 0, 4, hd(3, 5, 6, 1), D, 0, 6, 4},
      {"eject to a local port", 0, 0, hd(3, 5, 1), X, kUnroutable, 0, 0},
      {"eject to an off port", 0, 0, hd(3, 5, 2), X, kUnroutable, 0, 0},
      {"eject to a masked port", 0, 0, hd(3, 5, 3), X, kUnroutable, 0, 0},
      {"eject to a missing port", 0, 0, hd(3, 5, 4), X, kUnroutable, 0, 0},
      {"eject through an invalid entry", 0, 0, hd(3, 5, 5), X, kUnroutable, 0, 0},
      {"eject from global level 1", 2, 1, hd(3, 5, 0), D, 0, 0, 0},
      {"eject from local level 3", 1, 3, hd(3, 5, 6), D, 0, 6, 0},
      // destination group
      {"destination local hop L3", 0, 0, hd(3, 1, 9), D, 0, 1, 3},
      {"destination toward global", 0, 0, hd(3, 2, 9), X, kUnroutable, 0, 0},
      {"destination toward endpoint", 0, 0, hd(3, 3, 9), X, kUnroutable, 0, 0},
      {"destination from local L3", 3, 3, hd(3, 1, 9), X, kNoLevel, 0, 0},
      {"destination from local L2", 3, 2, hd(3, 1, 9), D, 0, 1, 3},
      {"destination from global G1", 2, 1, hd(3, 1, 9), D, 0, 1, 3},
      // source group, minimal
      {"source global hop G0", 0, 0, hd(0, 1, 1), D, 0, 2, 0},
      {"source G0 from local L1", 1, 1, hd(0, 1, 1), D, 0, 2, 0},
      {"source G0 from local L2", 1, 2, hd(0, 1, 1), X, kNoLevel, 0, 0},
      {"source G0 from global G0", 7, 0, hd(0, 1, 1), X, kNoLevel, 0, 0},
      {"source local hop L0", 0, 4, hd(1, 1, 1, 1), D, 0, 1, 4},
      {"source local hop L1 revised", 0, 0, revised(hd(1, 1, 1)), D, 0, 1, 1},
      {"source L0 from local L0", 3, 0, hd(1, 1, 1), X, kNoLevel, 0, 0},
      {"source L1 from local L0", 3, 0, revised(hd(1, 1, 1)), D, 0, 1, 1},
      {"group fallback to port1", 0, 0, hd(2, 0, 0), D, 0, 2, 0},
      {"group port0 masked", 0, 0, hd(6, 0, 0), D, 0, 1, 0},
      {"group port0 off", 0, 0, hd(4, 0, 0), D, 0, 3, 0},
      {"group no usable port", 0, 0, hd(7, 0, 0), X, kUnroutable, 0, 0},
      // source group, nonminimal
      {"valiant source to inter group", 0, 0, nonmin(hd(0, 0, 0), 100), D, 0, 3, 0},
      {"valiant inter group by port0", 0, 0, nonmin(hd(0, 0, 0), 0), D, 0, 2, 0},
      // intermediate group
      {"intermediate global G1", 7, 0, nonmin(hd(0, 0, 0), 3), D, 0, 2, 1},
      {"intermediate G1 from global G1", 7, 1, nonmin(hd(0, 0, 0), 3), X, kNoLevel, 0, 0},
      {"intermediate local L2", 1, 1, nonmin(hd(1, 0, 0), 3), D, 0, 1, 2},
      {"intermediate L2 from global G1", 2, 1, nonmin(hd(1, 0, 0), 3), X, kNoLevel, 0, 0},
      {"intermediate L2 response", 2, 4, nonmin(hd(1, 0, 0, 1), 3), D, 0, 1, 6},
      // bad heads
      {"length 9", 0, 0, with(hd(3, 5, 0), 9, 3), X, kBadHead, 0, 0},
      {"class differs from VC", 0, 4, hd(3, 5, 0), X, kBadHead, 0, 0},
      {"endpoint input level 1", 0, 1, hd(3, 5, 0), X, kBadHead, 0, 0},
      {"global input level 2", 2, 2, hd(3, 5, 0), X, kBadHead, 0, 0},
      {"off input", 4, 0, hd(3, 5, 0), X, kBadHead, 0, 0},
      {"dst_group at GROUP_COUNT", 1, 0, hd(8, 0, 0), X, kBadHead, 0, 0},
      {"endpoint src_group not G", 0, 0, with(hd(3, 5, 0), 2, 4), X, kBadHead, 0, 0},
      {"local src_group not G", 1, 0, with(hd(3, 5, 0), 2, 4), D, 0, 0, 0},
  };
  int n = 0;
  for (const Case& k : cases) {
    check(c, k);
    ++n;
  }
  n += adaptive_cases();
  n += valiant_cases();
  printf("%d passed, %d failed\n", n - failures, failures);
  return failures ? 1 : 0;
}
