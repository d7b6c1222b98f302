// ============================================================================
// model_test.cpp : hand-checked cases for the routing reference model
// ============================================================================
#include <cstdio>

#include "model.h"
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
  printf("%d passed, %d failed\n", n - failures, failures);
  return failures ? 1 : 0;
}
