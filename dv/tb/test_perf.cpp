// ============================================================================
// test_perf.cpp : zero-load latency, uniform throughput and hot-spot wait
// ============================================================================
#include <algorithm>
#include <deque>

#include "test_lib.h"

namespace tb {

// One group of one switch with every port an endpoint, so that uniform
// traffic reaches every output.
static void config_flat(Harness& h) {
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

static TxPacket flat_packet(Harness& h, int in_port, int out_port, int cls, int length) {
  Header hd;
  hd.dst_endpoint = uint32_t(out_port);
  hd.src_endpoint = uint32_t(in_port);
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  return h.make_packet(hd, cls << 2);
}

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
void test_perf_hotspot(Harness& h) {
  config_flat(h);
  h.start();
  int P = h.P;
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
  fprintf(stdout, "perf-hotspot: %d to 1, 9-flit packets, longest head wait %llu cycles "
          "(input %d), mean %.1f over %llu packets, %d heads still waiting, target 640\n",
          P - 1, (unsigned long long)worst, worst_in, mean, (unsigned long long)count, still);
  if (count == 0) error("no packet measured");
  if (worst > 640) error("longest head wait %llu cycles above the target of 640",
                         (unsigned long long)worst);
  h.watchdog = 100000;
  h.finish();
}

}  // namespace tb
