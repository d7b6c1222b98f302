// ============================================================================
// test_ops.cpp : link drops, reset refill, VC probes and GNT_CAP
// ============================================================================
#include <set>
#include <string>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

static std::vector<int> endpoint_ports(Harness& h) {
  std::vector<int> outs;
  for (int p = 0; p < h.P; ++p)
    if (h.cfg.role[p] == kEndpoint) outs.push_back(p);
  return outs;
}

static int credits_at_sender(Harness& h, int port) {
  int n = h.tx[port].credit_shared();
  for (int v = 0; v < kNumVcs; ++v) n += h.tx[port].credit(v);
  return n;
}

// Sends 8 R + S flits from input a to output out, whose neighbor has
// advertised no credit, so every flit stays in the input buffer. All of them
// must be taken and the sender left with no credit.
static void fill_input(Harness& h, int a, int out,
                       const std::function<TxPacket(int vc, int out, int length)>& packet) {
  Receiver& r = h.rx[out];
  if (!h.tx[a].credits_home()) error("input %d: credits not home before the fill", a);
  uint64_t before = r.flits_received;
  int flits = 0;
  for (int v = 0; v < kNumVcs; ++v)
    for (int k = 0; k < 8; ++k, flits += 8) h.send(a, packet(v, out, 7));
  h.run_until([&] { return h.tx[a].idle(); }, 4000, "the fill sent");
  h.run(300);
  int left = credits_at_sender(h, a);
  info("fill: %d flits in input %d, %d credits left at its sender", flits, a, left);
  if (flits != kIbufFlits || left != 0)
    error("fill: %d flits sent with %d credits left, expected %d and none", flits, left,
          kIbufFlits);
  if (r.flits_received != before) error("fill: out %d took flits with no credits", out);
  r.advertise = true;
  r.advertise_now();
}

// ----------------------------------------------------------------------------
// Input link down after every stored flit has left
// ----------------------------------------------------------------------------
// A packet of 9 flits pauses for 300 cycles after 1 to 8 flits, and its
// input link drops once those flits have left on the output link. The
// packet must then end with an added tail of zero data with err, after its
// stored flits (interface section 6), with TRUNC_DOWN logged for its input
// VC. An input sends one packet at a time on its row bus, so a second open
// packet of the same input could not leave before the first one's tail.
void test_in_down_tail(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.sb.keep_delivered = true;
  int P = h.P;
  int added = 0;

  for (int round = 0; round < 4 * P; ++round) {
    int d = round % P;
    int o = (d + 1 + (round / P) % (P - 1)) % P;
    TxPacket p = eject_packet(h, d, o, (round / 2) & 1, 8);
    int stored = h.rng.range(1, 8);
    p.pause_at = stored - 1;
    p.pause_len = 300;
    uint32_t id = p.id;
    int vc = p.vc;
    h.send(d, std::move(p));

    // the stored flits on the output link
    int seen = 0;
    h.rx[o].on_flit = [&](const Flit& f) {
      if ((f.head ? f.data[2] : f.data[0]) == id) ++seen;
    };
    h.run_until([&] { return seen == stored; }, 2000, "the stored flits at the output");
    h.run(40);
    if (seen != stored)
      error("round %d: %d flits of the open packet left, %d were sent", round, seen, stored);
    info("round %d: input %d down with %d flits of its open packet out on %d", round, d, stored,
         o);

    h.link[d].down_until = h.cycle + uint64_t(h.rng.range(5, 40));
    h.run(2);
    h.wait_links_up();
    h.drain();
    h.read_log();
    h.rx[o].on_flit = nullptr;

    // the pause of the cut packet holds its VC at the sender until it ends
    h.run(300);

    // stored flits, then one added tail
    const Expect* e = nullptr;
    for (const Expect& x : h.sb.done_list)
      if (x.id == id) e = &x;
    if (!e) {
      error("round %d: packet %u of input %d vc %d did not end on out %d", round, id, d, vc, o);
      continue;
    }
    size_t n = e->rx.size();
    const Flit& last = e->rx.back();
    bool ok = n == size_t(stored) + 1 && last.tail && last.err && !last.head && last.zero_data();
    for (size_t i = 0; ok && i + 1 < n; ++i)
      if (e->rx[i].tail || e->rx[i].err) ok = false;
    if (!ok)
      error("round %d: packet %u of input %d vc %d left %zu flits ending with %s, expected its "
            "%d stored flits and an added tail of zero data with err (interface section 6)",
            round, id, d, vc, n, flit_str(last).c_str(), stored);
    else
      ++added;
    h.sb.done_list.clear();
  }
  info("%d packets ended with an added tail", added);
  h.finish();
}

// ----------------------------------------------------------------------------
// Input buffer refilled after an output link drop
// ----------------------------------------------------------------------------
// Local input a sends 48 packets of 9 flits to output o, which holds
// out_ready low, so that most of them wait in the input buffer. Output o
// then goes down, and 16 more packets for it enter 100 cycles later. Every
// packet for o must be discarded (EPOCH_DISCARD) or dropped (DROP_DOWN), the
// later ones dropped, and the sender's credits must come home while o is
// still down. None of them may leave after o is up again. The input then
// takes 8 R + S flits for another output held at zero credits, which needs
// every slot of the discarded packets back.
void test_out_down_refill(Harness& h) {
  config_switch(h, {kLocal, kEndpoint});
  set_neighbor_delays(h);
  h.start();
  const int a = 0;
  std::vector<int> outs = endpoint_ports(h);
  int o = outs.front();
  int fill_out = outs.back();
  auto packet = [&](int vc, int out, int length) {
    TxPacket p = eject_packet(h, a, out, vc >> 2, length);
    p.vc = vc;
    return p;
  };

  // packets wait behind the stalled output
  h.rx[o].ready_fn = [](uint64_t) { return false; };
  int early = 0;
  for (int v = 0; v < kNumVcs; ++v)
    for (int k = 0; k < 6; ++k, ++early) h.send(a, packet(v, o, 8));
  run_reading(h, 800);
  int buffered = 8 * h.tx[a].reserve + h.tx[a].shared - credits_at_sender(h, a);
  info("output %d stalled, %d flits of input %d not returned", o, buffered, a);

  // output down, later packets for it dropped at the input
  h.link[o].hold_down = true;
  h.run_until([&] { return !h.link[o].core_up; }, 100, "output down");
  h.rx[o].ready_fn = nullptr;
  run_reading(h, 100);
  int late = 0;
  for (int v = 0; v < kNumVcs; ++v)
    for (int k = 0; k < 2; ++k, ++late) h.send(a, packet(v, o, h.rng.range(0, 8)));
  uint64_t t0 = h.cycle;
  while (!(h.tx[a].idle() && h.tx[a].credits_home()) && h.cycle - t0 < 4000) run_reading(h, 20);
  if (!h.tx[a].credits_home())
    error("input %d: credits not home %llu cycles after output %d went down with its packets "
          "waiting",
          a, (unsigned long long)(h.cycle - t0), o);
  run_reading(h, 100);

  int drops = 0, discards = 0;
  for (const reg::LogEntry& e : h.log) {
    if (e.code == kDropDown && e.port == a) ++drops;
    if (e.code == kEpochDiscard && e.port == o) ++discards;
  }
  info("%d packets for output %d: %d EPOCH_DISCARD, %d DROP_DOWN", early + late, o, discards,
       drops);
  if (drops < late)
    error("%d DROP_DOWN events for %d packets that entered while output %d was down", drops,
          late, o);
  if (drops + discards != early + late)
    error("%d EPOCH_DISCARD and %d DROP_DOWN events for %d packets to output %d", discards, drops,
          early + late, o);
  if (h.rx[o].flits_received != 0)
    error("output %d sent %llu flits while its out_ready was low or its link down", o,
          (unsigned long long)h.rx[o].flits_received);

  // up again, nothing of the old packets follows
  h.link[o].hold_down = false;
  h.wait_links_up();
  run_reading(h, 500);
  if (h.rx[o].flits_received != 0)
    error("output %d sent %llu flits of discarded packets after link-up", o,
          (unsigned long long)h.rx[o].flits_received);

  // second output held at zero credits, input filled
  h.rx[fill_out].advertise = false;
  h.link[fill_out].down_until = h.cycle + 20;
  h.run_until([&] { return !h.link[fill_out].core_up; }, 200, "fill output down");
  h.run_until([&] { return h.link[fill_out].core_up; }, 2000, "fill output up");
  fill_input(h, a, fill_out, packet);
  h.finish();
}

// ----------------------------------------------------------------------------
// Output counters across output link drops
// ----------------------------------------------------------------------------
// Every output goes down twice under traffic, the second time with out_ready
// held low so that a flit waits on out_valid, which the link layer then
// takes while the port is down. CNT_FLITS_OUT and CNT_PKTS_OUT must count
// only the flits and heads taken while the port was up (interface sections
// 4.3 and 7.3), which the end checks compare with the scoreboard.
void test_out_down_count(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;

  // The discards of one drop can pass the four queued events of a port, so
  // lost entries are taken from the drop and error counters at the end.
  h.allow_log_loss = true;
  for (int p = 0; p < P; ++p) h.tx[p].gap = 0.6;
  TrafficOpts o = endless_traffic(3);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  run_reading(h, 600);

  uint64_t taken_down = 0;
  for (int round = 0; round < 2 * P; ++round) {
    int d = round % P;
    bool stalled = round >= P;
    if (stalled) {
      h.rx[d].ready_fn = [](uint64_t) { return false; };
      run_reading(h, 100);
    }
    uint64_t before = h.rx[d].flits_while_down;
    h.link[d].down_until = h.cycle + uint64_t(h.rng.range(3, 40));
    h.run(1);
    h.rx[d].ready_fn = nullptr;
    run_reading(h, 60);
    while (!h.link[d].core_up) run_reading(h, 20);
    uint64_t n = h.rx[d].flits_while_down - before;
    taken_down += n;
    info("output %d down%s, %llu flits taken while down", d, stalled ? " with out_ready low" : "",
         (unsigned long long)n);
    run_reading(h, 200);
  }
  running = false;
  h.drain();
  if (taken_down == 0) error("testbench: no flit was taken while its port was down");
  h.finish();
}

// ----------------------------------------------------------------------------
// Input buffer filled right after a core reset under traffic
// ----------------------------------------------------------------------------
// The core is reset with its input buffers holding packets behind stalled
// outputs and PORT_CREDIT away from its reset value. Every link is low in
// the reset and trains in one cycle once link_reset falls. The tables are
// written at once with the switch at its reset identity (group 0, switch 0,
// one group), and input a then fills its whole buffer toward an output with
// no credits. Every slot must be free and every pool advertised at its
// reset value, with no wait after the reset beyond the link-up.
void test_reset_refill(Harness& h) {
  config_switch(h, {kLocal, kEndpoint});
  set_neighbor_delays(h);
  int P = h.P;
  h.start([&] {
    for (int p = 0; p < P; ++p) h.set_port_credit(p, 20, 320);
  });
  const int a = 0;
  const int o = endpoint_ports(h).front();

  // traffic, then every output stalled so the input buffers fill
  TrafficOpts opts = endless_traffic(6);
  TrafficGen gen(h, opts);
  bool running = true;
  tick_while(h, gen, running);
  h.run(800);
  for (int p = 0; p < P; ++p) h.rx[p].ready_fn = [](uint64_t) { return false; };
  h.run(600);
  running = false;
  int buffered = 8 * h.tx[a].reserve + h.tx[a].shared - credits_at_sender(h, a);
  info("input %d holds %d flits at the reset", a, buffered);

  for (int p = 0; p < P; ++p) h.link[p].hold_down = true;
  h.rx[o].advertise = false;
  h.reset(4);
  uint64_t t0 = h.cycle;
  for (int p = 0; p < P; ++p) {
    h.link[p].hold_down = false;
    h.link[p].train = 1;
    h.rx[p].ready_fn = nullptr;
  }

  // reset identity, local input a, endpoint table of bank 1
  SwitchCfg& c = h.cfg;
  c.my_group = 0;
  c.my_switch = 0;
  c.group_count = 1;
  c.mask = 0;
  for (int p = 0; p < 64; ++p) c.role[p] = p == a ? kLocal : kEndpoint;
  c.bank[0] = Bank();
  c.bank[1] = Bank();
  for (int e = 0; e < P; ++e) c.bank[1].ep[e] = {uint8_t(e), true, true};
  h.axi.delay = 0.0;
  reload_tables(h);
  uint64_t tables = h.cycle - t0;
  h.axi.delay = 0.25;
  h.run_until([&] { return h.link[a].core_up && h.tx[a].credits_home(); }, 400,
              "input credits advertised");
  info("after the reset: input %d up at %llu, tables written at %llu, credits home at %llu "
       "cycles",
       a, (unsigned long long)(h.link[a].up_since - t0), (unsigned long long)tables,
       (unsigned long long)(h.cycle - t0));

  auto packet = [&](int vc, int out, int length) {
    Header hd;
    hd.dst_group = 0;
    hd.dst_switch = 0;
    hd.dst_endpoint = uint32_t(out);
    hd.src_group = uint32_t(h.rng.range(0, 511));
    hd.src_endpoint = uint32_t(h.rng.range(0, 63));
    hd.cls = uint32_t(vc >> 2);
    hd.length = uint32_t(length);
    return h.make_packet(hd, vc);
  };
  fill_input(h, a, o, packet);
  info("fill done %llu cycles after the reset", (unsigned long long)(h.cycle - t0));
  h.finish();
}

// ----------------------------------------------------------------------------
// GNT_CAP across its field under traffic
// ----------------------------------------------------------------------------
// GNT_CAP keeps every value of its 10-bit field (interface section 7.2), so
// random traffic runs for 1,500 cycles at each value below, written while
// the previous one is in force, and every packet must leave as the model
// says with no assertion of the bound checkers failing.
void test_gnt_cap_range(Harness& h) {
  config_switch(h, {kEndpoint, kLocal, kGlobal, kLocal});
  set_neighbor_delays(h);
  h.start();
  TrafficOpts o = endless_traffic(6);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  const uint32_t caps[] = {18, 54, 128, 54, 255, 18, 400, 512, 1023, 255, 10, 54};
  for (uint32_t cap : caps) {
    auto op = h.axi.write(reg::kGntCap, cap);
    while (!op->done) h.step();
    if (op->resp != reg::kOkay) error("GNT_CAP write of %u answered %d", cap, op->resp);
    info("GNT_CAP %u taken @%llu", cap, (unsigned long long)op->accepted);
    run_reading(h, 1500);
  }
  running = false;
  h.drain();
  h.finish();
}

// ----------------------------------------------------------------------------
// Credit probe of every output VC after link drops and a core reset
// ----------------------------------------------------------------------------
// One head for each output VC that the roles allow: ejection on the
// endpoint port, L0 to L3 on the local ports (L1 from a revised head) and G0
// and G1 on the global port, ordered where it would otherwise be adaptive.
struct VcProbe {
  int out;
  int out_vc;
  int in;
  int in_vc;
  Header head;
};

static std::vector<VcProbe> output_vcs(Harness& h) {
  std::vector<VcProbe> list;
  std::set<std::pair<int, int>> have;
  const Phase phases[] = {kEjection, kDestination, kIntermediate, kSource};
  for (int o = 0; o < h.P; ++o)
    for (Phase phase : phases)
      for (int cls = 0; cls < 2; ++cls)
        for (int in = 0; in < h.P; ++in)
          for (int revised = 0; revised < 2; ++revised) {
            if (in == o) continue;
            Header hd;
            int in_vc;
            if (!h.find_route(in, o, phase, cls, hd, in_vc, false)) continue;
            hd.revised = uint32_t(revised);
            hd.ordered = phase == kSource;
            RouteResult r = route(h.cfg, h.cfg.bank[h.cfg.selected], in, in_vc, hd.pack());
            if (r.kind != RouteResult::kDeliver || r.out_port != o) continue;
            if (!have.insert({o, r.out_vc}).second) continue;
            list.push_back({o, r.out_vc, in, in_vc, hd});
          }
  return list;
}

static void probe_vcs(Harness& h, const char* when) {
  std::vector<VcProbe> list = output_vcs(h);
  std::string names;
  for (const VcProbe& p : list) {
    h.probe_output(p.out, p.out_vc, p.head, p.in_vc, {p.in});
    names += " " + std::to_string(p.out) + "." + std::to_string(p.out_vc);
  }
  info("%s: %zu output VCs probed (out.vc):%s", when, list.size(), names.c_str());
}

// Every output goes down and up once under traffic, then the core is reset
// under traffic with link_up still high. After each, every output VC must
// pass exactly its reserve plus the shared pool to a neighbor that holds its
// credits (interface sections 4.2, 4.3 and 9).
void test_probe_vcs(Harness& h) {
  std::vector<int> roles = {kEndpoint, kLocal, kGlobal, kLocal};
  config_switch(h, roles);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  TrafficOpts o = endless_traffic(4);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);

  // Output links dropped one at a time under traffic. A drop discards a
  // burst of packets beyond the room of the log, so the lost entries are
  // taken from the counters at the end.
  h.allow_log_loss = true;
  run_reading(h, 600);
  for (int p = 0; p < P; ++p) {
    h.link[p].down_until = h.cycle + uint64_t(h.rng.range(3, 40));
    run_reading(h, 60);
    while (!h.link[p].core_up) run_reading(h, 20);
    run_reading(h, 200);
  }
  running = false;
  h.drain();
  h.read_log();
  probe_vcs(h, "after output link drops");

  // core reset under traffic, link_up held high for a while after it
  running = true;
  run_reading(h, 800);
  running = false;
  for (int p = 0; p < P; ++p) h.link[p].react = 200;
  h.reset(6);
  wait_links_low(h, 600);
  for (int p = 0; p < P; ++p) h.link[p].react = 2;
  config_switch(h, roles);
  reload_tables(h);
  h.wait_links_up();
  probe_vcs(h, "after a core reset");
  h.finish();
}

}  // namespace tb
