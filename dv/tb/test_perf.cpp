// ============================================================================
// test_perf.cpp : zero-load latency, uniform throughput and hot-spot wait
// ============================================================================
#include <algorithm>
#include <deque>
#include <string>

#include "test_lib.h"

namespace tb {

// One group of one switch with every port an endpoint, so that uniform
// traffic reaches every output.
// ----------------------------------------------------------------------------
// Zero-load latency, head in to head out
// ----------------------------------------------------------------------------
void test_perf_latency(Harness& h) {
  config_flat(h);
  h.start();
  h.drain();
  uint64_t worst = 0, sum = 0, count = 0;
  int worst_in = -1, worst_out = -1;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    uint64_t lat = h.cycle - e.t_in;
    sum += lat;
    ++count;
    if (lat > worst) {
      worst = lat;
      worst_in = e.in_port;
      worst_out = port;
    }
  };
  std::vector<std::pair<int, int>> pairs;
  int P = h.P;
  pairs.push_back({0, 0});
  pairs.push_back({0, P - 1});
  pairs.push_back({P - 1, 0});
  pairs.push_back({P - 1, P - 1});
  for (int k = 0; k < 96; ++k) pairs.push_back({h.rng.range(0, P - 1), h.rng.range(0, P - 1)});
  for (size_t k = 0; k < pairs.size(); ++k) {
    int len = (k % 3 == 0) ? 8 : 0;
    h.send(pairs[k].first, flat_packet(h, pairs[k].first, pairs[k].second, int(k & 1), len));
    uint64_t before = h.sb.delivered;
    h.run_until([&] { return h.sb.delivered > before; }, 500, "the packet");
    h.run(30);
  }
  h.sb.on_head_out = nullptr;
  double mean = count ? double(sum) / double(count) : 0.0;
  fprintf(stdout, "perf-latency: zero-load latency max %llu cycles (in %d to out %d), "
          "mean %.1f over %llu packets, target 24\n",
          (unsigned long long)worst, worst_in, worst_out, mean, (unsigned long long)count);
  if (count != pairs.size()) error("%llu of %zu packets measured", (unsigned long long)count,
                                   pairs.size());
  if (worst > 24) error("zero-load latency %llu cycles above the target of 24",
                        (unsigned long long)worst);
  h.finish();
}

// ----------------------------------------------------------------------------
// Uniform random traffic at full offered load
// ----------------------------------------------------------------------------
void test_perf_uniform(Harness& h) {
  config_flat(h);
  h.start();
  int P = h.P;
  const uint64_t warmup = 5000, window = 20000;
  bool running = true;
  h.hooks.push_back([&] {
    if (!running) return;
    for (int p = 0; p < P; ++p)
      if (h.tx[p].queued() < 3)
        h.send(p, flat_packet(h, p, h.rng.range(0, P - 1), h.rng.range(0, 1), h.rng.range(0, 8)));
  });
  h.run(warmup);
  uint64_t out0 = 0, in0 = 0;
  for (int p = 0; p < P; ++p) {
    out0 += h.rx[p].flits_received;
    in0 += h.tx[p].flits_sent;
  }
  h.run(window);
  uint64_t out1 = 0, in1 = 0;
  for (int p = 0; p < P; ++p) {
    out1 += h.rx[p].flits_received;
    in1 += h.tx[p].flits_sent;
  }
  running = false;
  double accepted = double(out1 - out0) / (double(P) * double(window));
  double injected = double(in1 - in0) / (double(P) * double(window));
  fprintf(stdout, "perf-uniform: offered load 1.00 flits/cycle/port (senders never idle), "
          "injected %.3f, accepted throughput %.3f of port capacity over %llu cycles after "
          "%llu, target 0.90\n",
          injected, accepted, (unsigned long long)window, (unsigned long long)warmup);
  if (accepted < 0.90) error("accepted throughput %.3f below the target of 0.90", accepted);
  h.finish();
}

// ----------------------------------------------------------------------------
// Hot spot: every other input sends 9-flit packets to one output
// ----------------------------------------------------------------------------
static void run_hotspot(Harness& h, const char* name, uint32_t cap, uint64_t bound) {
  config_flat(h);
  h.start();
  int P = h.P;
  if (cap) h.write_ok(reg::kGntCap, cap);
  uint32_t in_force = h.read_ok(reg::kGntCap) & 0x3ff;
  if (cap && in_force != cap) error("GNT_CAP reads back %u after a write of %u", in_force, cap);
  int hot = 0;
  const uint64_t warmup = 3000, window = 20000;
  struct Wait {
    uint32_t id;
    uint64_t start;
    bool started;
  };
  std::vector<std::deque<Wait>> waiting;
  waiting.resize(size_t(P));
  uint64_t t_begin = 0, t_end = 0;
  uint64_t worst = 0, sum = 0, count = 0;
  int worst_in = -1;
  for (int i = 0; i < P; ++i) {
    if (i == hot) continue;
    h.tx[i].on_head = [&, i](const TxPacket& p) {
      auto& w = waiting[size_t(i)];
      w.push_back({p.id, h.cycle, w.empty()});
    };
  }
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port != hot) return;
    auto& w = waiting[size_t(e.in_port)];
    if (w.empty() || w.front().id != e.id) {
      error("hot spot: packet %u of input %d leaves out of its input's order", e.id, e.in_port);
      return;
    }
    uint64_t wait = h.cycle - w.front().start;
    w.pop_front();
    if (!w.empty()) {
      w.front().start = h.cycle;
      w.front().started = true;
    }
    if (h.cycle >= t_begin && h.cycle < t_end) {
      sum += wait;
      ++count;
      if (wait > worst) {
        worst = wait;
        worst_in = e.in_port;
      }
    }
  };
  bool running = true;
  h.hooks.push_back([&] {
    if (!running) return;
    for (int p = 0; p < P; ++p)
      if (p != hot && h.tx[p].queued() < 3) h.send(p, flat_packet(h, p, hot, 0, 8));
  });
  t_begin = h.cycle + warmup;
  t_end = t_begin + window;
  h.run(warmup + window);
  running = false;

  // A head still waiting at the end of the window has waited at least this
  // long, so a starved input is not missed.
  int still = 0;
  for (int i = 0; i < P; ++i) {
    const auto& w = waiting[size_t(i)];
    if (w.empty() || !w.front().started) continue;
    ++still;
    uint64_t wait = h.cycle - w.front().start;
    if (wait > worst) {
      worst = wait;
      worst_in = i;
    }
  }
  double mean = count ? double(sum) / double(count) : 0.0;
  fprintf(stdout, "%s: %d to 1, 9-flit packets, GNT_CAP %u, longest head wait %llu cycles "
          "(input %d), mean %.1f over %llu packets, %d heads still waiting, bound %llu\n",
          name, P - 1, in_force, (unsigned long long)worst, worst_in, mean,
          (unsigned long long)count, still, (unsigned long long)bound);
  if (count == 0) error("no packet measured");
  if (worst > bound) error("longest head wait %llu cycles above the bound of %llu",
                           (unsigned long long)worst, (unsigned long long)bound);
  h.watchdog = 100000;
  h.finish();
}

void test_perf_hotspot(Harness& h) { run_hotspot(h, "perf-hotspot", 0, 640); }

// Hot spot with GNT_CAP at 128, held to 9 (S - 1) + c + 28 cycles for S
// senders, 714 at full size. The 640-cycle target does not apply above 54.
void test_hotspot_cap(Harness& h) {
  const uint32_t cap = 128;
  const uint64_t senders = uint64_t(h.P - 1);
  run_hotspot(h, "hotspot-cap", cap, uint64_t(kMaxPktFlits) * (senders - 1) + cap + 28);
}

// ----------------------------------------------------------------------------
// Hot spot with a late input
// ----------------------------------------------------------------------------
void test_hotspot_late(Harness& h) {
  config_flat(h);
  h.start();
  int P = h.P;
  const int hot = 0;
  const int late = P - 1;
  const int senders = P - 1;
  const uint64_t round = uint64_t(kMaxPktFlits) * uint64_t(senders);
  const uint64_t late_start = 5000;
  const uint64_t late_run = std::max<uint64_t>(4000, 16 * round);

  // Wait bound. Once a request reaches the allocator, at most GNT_CAP flits
  // are granted and unsent, and every other sender gets at most one more
  // grant ahead of it, because the request is older than every request that
  // became the first ungranted of its slot later. At one flit per cycle that
  // takes 9 (senders - 1) + GNT_CAP cycles. The requirement of 640 cycles at
  // 63 senders and a cap of 54 leaves 28 cycles for the way of the request to
  // the allocator and of the head to the output (19 at zero load), and that
  // share does not depend on the array size. Ages saturate only after 1023
  // cycles, above every bound here, so no saturated tie adds a grant.
  uint32_t cap = std::max<uint32_t>(h.read_ok(reg::kGntCap) & 0x3ff, 18);
  const uint64_t path = 640 - 9 * 62 - 54;
  const uint64_t bound =
      std::min<uint64_t>(640, uint64_t(kMaxPktFlits) * uint64_t(senders - 1) + cap + path);

  struct Wait {
    uint32_t id;
    uint64_t start;
  };
  struct Stats {
    uint64_t worst = 0;
    uint32_t worst_id = 0;
    uint64_t sum = 0;
    uint64_t count = 0;
  };
  std::vector<std::deque<Wait>> waiting;
  std::vector<Stats> stats;
  waiting.resize(size_t(P));
  stats.resize(size_t(P));
  uint64_t t_late = 0;
  uint32_t late_first = 0;
  uint64_t late_first_wait = 0;
  bool late_first_done = false;
  int ahead_of_late = 0;
  std::vector<int> ahead_by_input(size_t(P), 0);
  int over = 0;

  // arrivals
  for (int i = 0; i < P; ++i) {
    if (i == hot) continue;
    h.tx[i].on_head = [&, i](const TxPacket& p) {
      auto& w = waiting[size_t(i)];
      w.push_back({p.id, h.cycle});
      if (i != late || late_first) return;
      late_first = p.id;
      debug("hot spot: first packet %u of the late input arrives", p.id);
      for (int j = 0; j < P; ++j)
        if (j != hot && j != late && waiting[size_t(j)].empty())
          error("hot spot: input %d has no head waiting when the late input starts", j);
    };
  }

  // head out of the hot output
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port != hot) return;
    auto& w = waiting[size_t(e.in_port)];
    if (w.empty() || w.front().id != e.id) {
      error("hot spot: packet %u of input %d leaves out of its input's order", e.id, e.in_port);
      return;
    }
    uint64_t wait = h.cycle - w.front().start;
    w.pop_front();
    if (!w.empty()) w.front().start = h.cycle;
    debug("hot spot: packet %u of input %d out after %llu cycles", e.id, e.in_port,
          (unsigned long long)wait);

    Stats& s = stats[size_t(e.in_port)];
    s.sum += wait;
    ++s.count;
    if (wait > s.worst) {
      s.worst = wait;
      s.worst_id = e.id;
    }
    if (wait > bound && ++over <= 10)
      error("hot spot: packet %u of input %d waited %llu cycles, bound %llu", e.id, e.in_port,
            (unsigned long long)wait, (unsigned long long)bound);

    if (e.in_port == late && e.id == late_first) {
      late_first_wait = wait;
      late_first_done = true;
    } else if (late_first && !late_first_done && e.in_port != late) {
      ++ahead_of_late;
      ++ahead_by_input[size_t(e.in_port)];
    }
  };

  // traffic
  bool running = true;
  h.hooks.push_back([&] {
    if (!running) return;
    for (int p = 0; p < P; ++p) {
      if (p == hot || (p == late && h.cycle < t_late)) continue;
      if (h.tx[p].queued() < 3) h.send(p, flat_packet(h, p, hot, 0, 8));
    }
  });
  t_late = h.cycle + late_start;
  h.run(late_start + late_run);
  running = false;
  h.watchdog = 100000;
  h.finish();
  h.sb.on_head_out = nullptr;

  // results
  uint64_t worst = 0;
  int worst_in = -1;
  for (int i = 0; i < P; ++i) {
    if (i == hot) continue;
    const Stats& s = stats[size_t(i)];
    double mean = s.count ? double(s.sum) / double(s.count) : 0.0;
    info("input %d%s: longest head wait %llu cycles (packet %u), mean %.1f over %llu packets", i,
         i == late ? " (late)" : "", (unsigned long long)s.worst, s.worst_id, mean,
         (unsigned long long)s.count);
    if (s.count == 0) error("hot spot: no packet of input %d measured", i);
    if (!waiting[size_t(i)].empty())
      error("hot spot: %zu heads of input %d never left", waiting[size_t(i)].size(), i);
    if (i != late && s.worst > worst) {
      worst = s.worst;
      worst_in = i;
    }
  }
  std::string ahead;
  for (int i = 0; i < P; ++i)
    if (ahead_by_input[size_t(i)])
      ahead += " " + std::to_string(i) + "x" + std::to_string(ahead_by_input[size_t(i)]);
  info("heads ahead of the first packet of the late input, by input:%s", ahead.c_str());
  const Stats& ls = stats[size_t(late)];
  fprintf(stdout,
          "hotspot-late: %d to 1, 9-flit packets, GNT_CAP %u, input %d from cycle %llu: first "
          "packet waited %llu cycles behind %d heads of other inputs, longest %llu; others "
          "longest %llu (input %d); bound %llu, %d heads above it\n",
          senders, cap, late, (unsigned long long)t_late, (unsigned long long)late_first_wait,
          ahead_of_late, (unsigned long long)ls.worst, (unsigned long long)worst, worst_in,
          (unsigned long long)bound, over);
  if (!late_first_done) error("hot spot: the first packet of the late input never left");
  if (late_first_wait > bound)
    error("hot spot: the first packet of the late input waited %llu cycles, bound %llu",
          (unsigned long long)late_first_wait, (unsigned long long)bound);
  if (late_first_done && ahead_of_late == 0)
    error("hot spot: the first packet of the late input waited behind no other input");
}

}  // namespace tb
