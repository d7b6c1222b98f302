// ============================================================================
// test_link.cpp : link down and up, and core reset under traffic
// ============================================================================
#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

// ----------------------------------------------------------------------------
// Input link down with packets open
// ----------------------------------------------------------------------------
void test_in_down(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  for (int round = 0; round < 3 * P; ++round) {
    int d = round % P;
    h.tx[d].gap = 0.6;
    for (int k = 0; k < 8; ++k) {
      int o = (d + 1 + k % (P - 1)) % P;
      h.send(d, eject_packet(h, d, o, k & 1, 8));
    }
    h.run_until([&] { return h.tx[d].open_count() >= 1 + (round & 1); }, 2000,
                "open packets at the sender");
    h.run(uint64_t(h.rng.range(0, 3)));
    info("input %d down with %d packets open", d, h.tx[d].open_count());
    h.link[d].down_until = h.cycle + uint64_t(h.rng.range(5, 60));
    h.run(2);
    h.wait_links_up();
    h.tx[d].gap = 0.0;
    h.drain();
    h.read_log();
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Output link down and up with packets in flight, twice in a row
// ----------------------------------------------------------------------------
void test_out_down(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.check_out_counters = false;
  int P = h.P;
  int d = 2 % P;

  for (int p = 0; p < P; ++p) h.tx[p].gap = 0.6;
  TrafficOpts o = endless_traffic(3);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  run_reading(h, 600);
  for (int rep = 0; rep < 3; ++rep) {
    info("output %d down", d);
    h.link[d].down_until = h.cycle + uint64_t(rep == 1 ? 3 : 40);
    run_reading(h, 60);
    while (!h.link[d].core_up) run_reading(h, 20);
    info("output %d up", d);
    run_reading(h, rep == 0 ? 30 : 400);
  }
  running = false;
  h.drain();
  h.finish();
}

// ----------------------------------------------------------------------------
// Output link down while granted packets wait for out_ready
// ----------------------------------------------------------------------------
void test_out_down_stall(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.check_out_counters = false;
  int P = h.P;
  int d = 2 % P;

  // packets held at a stalled output when its link goes down
  h.rx[d].ready_fn = [](uint64_t) { return false; };
  int held = 0;
  for (int i = 0; i < P; ++i) {
    if (i == d) continue;
    for (int k = 0; k < 2; ++k, ++held) h.send(i, eject_packet(h, i, d, k, 4));
  }
  h.run(200);
  info("output %d down with %d packets waiting for out_ready", d, held);
  h.link[d].down_until = h.cycle + 40;
  h.run(20);

  // the link layer takes the held flit while the link is down
  h.rx[d].ready_fn = nullptr;
  h.run(40);
  h.wait_links_up();
  if (h.rx[d].flits_while_down != 1)
    error("output %d: %llu flits taken while the port was down, expected the held one", d,
          (unsigned long long)h.rx[d].flits_while_down);
  for (int i = 0; i < P; ++i)
    if (i != d) h.send(i, eject_packet(h, i, d, 0, 2));
  h.drain();
  h.read_log();
  if (h.rx[d].flits_received != uint64_t(3 * (P - 1)))
    error("output %d: %llu flits after the link came back, expected %d", d,
          (unsigned long long)h.rx[d].flits_received, 3 * (P - 1));
  h.finish();
}

// ----------------------------------------------------------------------------
// Core reset under traffic with link_up held high
// ----------------------------------------------------------------------------
void test_core_reset(Harness& h) {
  std::vector<int> roles = {kEndpoint, kLocal, kGlobal, kLocal};
  config_switch(h, roles);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  TrafficOpts o = endless_traffic(4);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  h.run(1000);
  running = false;

  // the link layer keeps link_up high for a while after link_reset rises
  const int hold = 300;
  for (int p = 0; p < P; ++p) h.link[p].react = hold;
  h.reset(6);

  // first cycle after reset: an AXI read and write are taken, flits and
  // credits are ignored
  const uint32_t table_address = 0x001200a5;
  h.axi.delay = 0.0;
  h.axi.order = 0;
  auto op = h.axi.read(reg::kId);
  auto write_op = h.axi.write(reg::kTblAddr, table_address);
  for (int p = 0; p < P; ++p) {
    TxPacket pk = eject_packet(h, (p + 1) % P, p, 0, 0);
    h.tx[p].raw = pk.flits[0];
    h.rx[p].schedule({h.cycle, 0, 1, 15, false});
  }
  h.step();
  if (!op->addr_ok) error("AXI read not taken in the first cycle after reset");
  if (!write_op->addr_ok || !write_op->data_ok)
    error("AXI write not taken in the first cycle after reset (address %d, data %d)",
          write_op->addr_ok, write_op->data_ok);
  h.run_until([&] { return op->done && write_op->done; }, 100, "the first accesses after reset");
  if (op->resp != reg::kOkay || op->rdata != reg::kIdValue)
    error("first read after reset: resp %d data 0x%08x", op->resp, op->rdata);
  if (write_op->resp != reg::kOkay) error("first write after reset answered %d", write_op->resp);
  uint32_t readback = h.read_ok(reg::kTblAddr);
  if (readback != table_address)
    error("TBL_ADDR reads 0x%08x after the first-cycle write of 0x%08x", readback,
          table_address);
  h.axi.order = -1;
  h.axi.delay = 0.25;

  // ports stay down while link_up has not been seen low
  h.run(100);
  for (int p = 0; p < P; ++p) {
    if (!h.link[p].up || h.link[p].core_up) error("port %d: link state after reset", p);
    uint32_t st = h.read_ok(reg::port_reg(p, reg::kPortStatus));
    if ((st & 3) != 2) error("port %d: PORT_STATUS 0x%x while link_up is held high", p, st);
  }
  wait_links_low(h, 2 * hold);
  for (int p = 0; p < P; ++p) h.link[p].react = 2;

  // tables are undefined after reset
  config_switch(h, roles);
  reload_tables(h);
  h.wait_links_up();
  for (int p = 0; p < P; ++p)
    if (h.read_ok(reg::port_reg(p, reg::kCntFlitsIn)) != 0)
      error("port %d counts input flits before any was sent", p);

  // A shared credit counted in the first cycle would let more than R + S
  // flits through the probe of its output.
  probe_all_outputs(h);

  TrafficOpts o2;
  o2.packets_per_port = P <= 4 ? 200 : 60;
  random_traffic(h, o2);
  h.finish();
}

// ----------------------------------------------------------------------------
// Input buffer filled to its allocation after links dropped mid-packet
// ----------------------------------------------------------------------------
// Input a is a local port, so all eight VCs can eject. It loses its link
// with packets open, every other time while the outputs hold out_ready low
// so that the cut packets wait in the buffer. Its output is then retrained
// with no credits, and the sender fills all 8 R + S = 512 flits of the input
// buffer. Every slot of the cut packets must have come back for these to fit.
void test_down_refill(Harness& h) {
  config_switch(h, {kLocal, kEndpoint});
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  int a = 0;
  std::vector<int> outs;
  for (int p = 0; p < P; ++p)
    if (h.cfg.role[p] == kEndpoint) outs.push_back(p);
  auto packet = [&](int vc, int out, int length) {
    TxPacket p = eject_packet(h, a, out, vc >> 2, length);
    p.vc = vc;
    return p;
  };

  for (int round = 0; round < 12; ++round) {
    bool stalled = round & 1;
    if (stalled)
      for (int o : outs) h.rx[o].ready_fn = [](uint64_t) { return false; };
    h.tx[a].gap = 0.6;
    for (int v = 0; v < kNumVcs; ++v) h.send(a, packet(v, outs[size_t(v) % outs.size()], 8));
    h.run_until([&] { return h.tx[a].open_count() >= 2 + (round % 3); }, 2000,
                "open packets at the sender");
    h.run(uint64_t(h.rng.range(0, 3)));
    info("round %d: input %d down with %d packets open%s", round, a, h.tx[a].open_count(),
         stalled ? ", outputs stalled" : "");
    h.link[a].down_until = h.cycle + uint64_t(h.rng.range(5, 60));
    h.run(2);
    h.wait_links_up();
    h.tx[a].gap = 0.0;
    for (int o : outs) h.rx[o].ready_fn = nullptr;
    h.drain();
    h.read_log();
  }

  // output held at zero credits, input filled
  int o = outs[0];
  h.rx[o].advertise = false;
  h.link[o].down_until = h.cycle + 20;
  h.run_until([&] { return !h.link[o].core_up; }, 200, "output down");
  h.run_until([&] { return h.link[o].core_up; }, 2000, "output up");
  if (!h.tx[a].credits_home()) error("input %d: credits not home before the fill", a);
  uint64_t before = h.rx[o].flits_received;
  int flits = 0;
  for (int v = 0; v < kNumVcs; ++v)
    for (int k = 0; k < 8; ++k, flits += 8) h.send(a, packet(v, o, 7));
  h.run_until([&] { return h.tx[a].idle(); }, 4000, "the fill sent");
  h.run(300);
  int left = h.tx[a].credit_shared();
  for (int v = 0; v < kNumVcs; ++v) left += h.tx[a].credit(v);
  info("fill: %d flits in input %d, %d credits left at its sender", flits, a, left);
  if (flits != kIbufFlits || left != 0)
    error("fill: %d flits sent with %d credits left, expected %d and none", flits, left,
          kIbufFlits);
  if (h.rx[o].flits_received != before)
    error("fill: out %d took flits with no credits", o);

  h.rx[o].advertise = true;
  h.rx[o].advertise_now();
  h.finish();
}

}  // namespace tb
