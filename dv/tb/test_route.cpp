// ============================================================================
// test_route.cpp : smoke, directed routing and random traffic tests
// ============================================================================
#include <algorithm>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kMixedRoles = {kEndpoint, kLocal, kGlobal, kLocal};

// ----------------------------------------------------------------------------
// Smoke: one packet per input and output through ejection, then a burst of
// unroutable packets
// ----------------------------------------------------------------------------
void test_smoke(Harness& h) {
  config_switch(h, std::vector<int>(1, kEndpoint));
  // At 64 ports the special endpoint entries are the only ones left for
  // outputs 62 and 63, and the test does not use them as special.
  for (Bank& k : h.cfg.bank)
    for (int e = kEpSpecial; e < h.P; ++e) k.ep[e] = {uint8_t(e), true, true};
  set_neighbor_delays(h);
  h.start();

  // Each input ends with two heads for other groups, whose ports are all
  // endpoints, so they are dropped together. From 16 ports on, this is more
  // than the error log holds, and the drop counters account for the rest.
  h.allow_log_loss = true;
  for (int i = 0; i < h.P; ++i) {
    for (int o = 0; o < h.P; ++o) {
      Header hd;
      hd.dst_group = h.cfg.my_group;
      hd.dst_switch = h.cfg.my_switch;
      hd.dst_endpoint = uint32_t(o);
      hd = fill_source(h, hd, i);
      hd.length = uint32_t((i + o) % 9);
      h.send(i, h.make_packet(hd, 0));
    }
    for (int k = 1; k <= 2; ++k) {
      Header hd;
      hd.dst_group = (h.cfg.my_group + uint32_t(i + k)) % h.cfg.group_count;
      if (hd.dst_group == h.cfg.my_group) hd.dst_group = (hd.dst_group + 1) % h.cfg.group_count;
      hd.dst_switch = uint32_t(k);
      hd.dst_endpoint = uint32_t(i);
      hd.ordered = 1;
      hd = fill_source(h, hd, i);
      hd.length = uint32_t(k);
      TxPacket p = h.make_packet(hd, 0);
      if (predict(h, i, p).code != kUnroutable) error("testbench: smoke drop head routes");
      h.send(i, std::move(p));
    }
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Directed: every input, input VC, output and phase, in five role layouts
// ----------------------------------------------------------------------------
static void plan_pairs(Harness& h, std::vector<Planned>& plan, const std::vector<int>& ins,
                       const std::vector<int>& outs) {
  const Phase phases[] = {kEjection, kDestination, kSource, kSource, kSource, kIntermediate};
  for (int i : ins) {
    int role = h.cfg.role[i];
    for (int o : outs) {
      for (int k = 0; k < 6; ++k) {
        for (int level = 0; level < 4; ++level) {
          // every legal level; an illegal one now and then
          if (input_rank(role, level) < 0 && !h.rng.chance(0.05)) continue;
          Header hd;
          if (!head_for(h, o, phases[k], k == 3, k == 4, hd)) continue;
          int cls = h.rng.range(0, 1);
          int vc = (cls << 2) | level;
          hd = fill_source(h, hd, i);
          hd.cls = uint32_t(cls);
          hd.length = uint32_t(h.rng.range(0, 8));
          hd.ordered = h.rng.chance(0.5);
          TxPacket p = h.make_packet(hd, vc);
          bool drop = may_drop(h, i, p);
          plan.push_back({i, std::move(p), drop});
        }
      }
    }
    // table entries that are invalid, name a missing port or fall back
    for (int k = 0; k < 6; ++k) {
      Header hd;
      hd.cls = uint32_t(h.rng.range(0, 1));
      if (k == 0) {
        hd.dst_group = h.cfg.my_group;
        hd.dst_switch = h.cfg.my_switch;
        hd.dst_endpoint = kEpInvalid;
      } else if (k == 1) {
        hd.dst_group = h.cfg.my_group;
        hd.dst_switch = h.cfg.my_switch;
        hd.dst_endpoint = kEpMissing;
      } else if (k == 2) {
        hd.dst_group = h.cfg.my_group;
        hd.dst_switch = kSwInvalid;
      } else {
        hd.dst_group = (h.cfg.my_group + 1) % h.cfg.group_count;
        hd.nonminimal = 1;
        hd.inter_group = uint32_t(kGrpFallback + (k - 3));
      }
      hd = fill_source(h, hd, i);
      hd.length = uint32_t(h.rng.range(0, 8));
      int level = 0;
      TxPacket p = h.make_packet(hd, int(hd.cls << 2) | level);
      bool drop = may_drop(h, i, p);
      plan.push_back({i, std::move(p), drop});
    }
  }
}

void test_directed(Harness& h) {
  bool full = h.P > 16;
  std::vector<std::vector<int>> layouts;
  for (int r = 0; r < 4; ++r) {
    std::vector<int> roles;
    for (int k = 0; k < 4; ++k) roles.push_back(kMixedRoles[size_t((k + r) % 4)]);
    layouts.push_back(roles);
  }
  layouts.push_back({kEndpoint, kLocal, kOff, kGlobal});

  for (size_t l = 0; l < layouts.size(); ++l) {
    if (l == 0) {
      config_switch(h, layouts[l]);
      set_neighbor_delays(h);
      h.start();
    } else {
      h.drain();
      for (int p = 0; p < h.P; ++p) h.cfg.role[p] = uint8_t(layouts[l][size_t(p) % 4]);
      h.cfg.mask = (l == 4) ? (1ULL << 3) : 0;
      h.program_switch();
      set_neighbor_delays(h);
    }
    info("directed: layout %zu", l);
    std::vector<int> ins, outs;
    for (int p = 0; p < h.P; ++p) {
      ins.push_back(p);
      outs.push_back(p);
    }
    if (full) {
      std::vector<int> a, b;
      for (int k = 0; k < 6; ++k) a.push_back(h.rng.range(0, h.P - 1));
      for (int k = 0; k < 6; ++k) b.push_back(h.rng.range(0, h.P - 1));
      ins = a;
      outs = b;
    }
    std::vector<Planned> plan;
    plan_pairs(h, plan, ins, outs);
    for (size_t k = plan.size(); k > 1; --k)
      std::swap(plan[k - 1], plan[size_t(h.rng.range(0, int(k) - 1))]);
    send_paced(h, plan);
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Random traffic with stalls, gaps, credit delays and mixed allocations
// ----------------------------------------------------------------------------
void test_random(Harness& h) {
  config_switch(h, kMixedRoles);
  set_neighbor_delays(h);
  for (int p = 0; p < h.P; ++p) {
    Receiver& r = h.rx[p];
    r.reserve = h.rng.range(9, 20);
    int choices[] = {0, 64, 200, 384};
    r.shared = choices[h.rng.range(h.cfg.role[p] == kGlobal ? 2 : 0, 3)];
    r.shared = std::min(r.shared, 512 - 8 * r.reserve);
    double stalls[] = {0.0, 0.1, 0.3, 0.6};
    r.stall = stalls[h.rng.range(0, 3)];
    r.zero_msg = 0.01;
    double gaps[] = {0.0, 0.05, 0.3};
    h.tx[p].gap = gaps[h.rng.range(0, 2)];
  }
  h.start([&] {
    for (int p = 0; p < h.P; ++p) {
      int rr = h.rng.range(9, 24);
      int ss = h.rng.range(64, 512 - 8 * rr);
      if (h.rng.chance(0.3)) {
        rr = 16;
        ss = 384;
      }
      h.set_port_credit(p, rr, ss);
    }
  });
  TrafficOpts o;
  o.packets_per_port = h.P <= 4 ? 700 : 250;
  o.drop_rate = 0.01;
  random_traffic(h, o);
  std::vector<int> outs;
  for (int p = 0; p < h.P; p += (h.P <= 4 ? 1 : 5)) outs.push_back(p);
  probe_outputs(h, outs);
  h.finish();
}

}  // namespace tb
