// ============================================================================
// test_corner.cpp : registers, credits, arbitration and packet error tests
// ============================================================================
#include <algorithm>
#include <map>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

static void expect_read(Harness& h, uint16_t addr, uint32_t want, uint32_t mask = ~0u) {
  int resp;
  uint32_t v = h.read(addr, &resp);
  if (resp != reg::kOkay)
    error("read of 0x%04x answered %d", addr, resp);
  else if ((v & mask) != (want & mask))
    error("0x%04x reads 0x%08x, expected 0x%08x (mask 0x%08x)", addr, v, want, mask);
}

static void expect_slverr_write(Harness& h, uint16_t addr, uint32_t data) {
  int resp = h.write(addr, data);
  if (resp != reg::kSlverr) error("write to 0x%04x answered %d, expected SLVERR", addr, resp);
}

static void clear_counters(Harness& h) {
  const uint16_t offs[] = {reg::kCntFlitsIn, reg::kCntPktsIn, reg::kCntFlitsOut,
                           reg::kCntPktsOut, reg::kCntDrops, reg::kCntErrors,
                           reg::kCntNonmin, reg::kCntRevised};
  for (int p = 0; p < h.P; ++p)
    for (uint16_t off : offs) h.write_ok(reg::port_reg(p, off), 0);
}

// ----------------------------------------------------------------------------
// Register map, reset values and access rules
// ----------------------------------------------------------------------------
void test_regs(Harness& h) {
  int P = h.P;
  h.links_hold(true);
  h.reset(8);

  // reset values
  expect_read(h, reg::kId, reg::kIdValue);
  expect_read(h, reg::kBuild, uint32_t(h.tile) | (uint32_t(P) << 8));
  expect_read(h, reg::kSwitchId, 0);
  expect_read(h, reg::kGroupCount, 1);
  expect_read(h, reg::kGntCap, MR_RST_GNT_CAP);
  expect_read(h, reg::kRxTimeout, 0x400);
  expect_read(h, reg::kBankCtrl, 0, 1);
  expect_read(h, reg::kTblAddr, 0);
  expect_read(h, reg::kTblData, 0);
  expect_read(h, reg::kIrqStatus, 0);
  expect_read(h, reg::kIrqEnable, 0);
  expect_read(h, reg::kErrlogStatus, 0);
  expect_read(h, reg::kErrlogData, 0);
  for (int r = 0; r < 4; ++r) expect_read(h, reg::kPortRole0 + 4 * r, 0);
  expect_read(h, reg::kPortMaskLo, 0);
  expect_read(h, reg::kPortMaskHi, 0);
  for (int p = 0; p < P; ++p) {
    expect_read(h, reg::port_reg(p, reg::kPortCredit), 0x1800010);
    expect_read(h, reg::port_reg(p, reg::kPortStatus), 0, 1);
    for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4)
      expect_read(h, reg::port_reg(p, off), 0);
  }

  // read-write fields
  uint32_t role_mask[4];
  for (int r = 0; r < 4; ++r) {
    role_mask[r] = 0;
    for (int i = 0; i < 16; ++i)
      if (r * 16 + i < P) role_mask[r] |= 3u << (2 * i);
  }
  uint64_t port_bits = P >= 64 ? ~0ULL : ((1ULL << P) - 1);
  struct {
    uint16_t addr;
    uint32_t data;
    uint32_t want;
  } rw[] = {
      {reg::kSwitchId, 0xffffffff, 0x001f01ff},
      {reg::kSwitchId, 0x00120034, 0x00120034},
      {reg::kGroupCount, 512, 512},
      {reg::kGroupCount, 37, 37},
      {reg::kGntCap, 0x3ff, 0x3ff},
      {reg::kGntCap, 0x40, 0x40},
      {reg::kRxTimeout, 0xffffffff, 0xffff},
      {reg::kRxTimeout, 0x123, 0x123},
      {reg::kIrqEnable, 0xffffffff, 0x3},
      {reg::kIrqEnable, 0, 0},
      {reg::kTblAddr, reg::tbl_addr(2, 0x1ff, 1), reg::tbl_addr(2, 0x1ff, 1)},
      {reg::kTblAddr, reg::tbl_addr(1, 5, 0), reg::tbl_addr(1, 5, 0)},
      {reg::kPortRole0, 0xffffffff, role_mask[0]},
      {reg::kPortRole0 + 4, 0xffffffff, role_mask[1]},
      {reg::kPortRole0 + 8, 0xffffffff, role_mask[2]},
      {reg::kPortRole0 + 12, 0xffffffff, role_mask[3]},
      {reg::kPortMaskLo, 0xffffffff, uint32_t(port_bits)},
      {reg::kPortMaskHi, 0xffffffff, uint32_t(port_bits >> 32)},
  };
  for (auto& x : rw) {
    h.write_ok(x.addr, x.data);
    expect_read(h, x.addr, x.want);
  }
  for (int r = 0; r < 4; ++r) h.write_ok(reg::kPortRole0 + 4 * r, 0);
  h.write_ok(reg::kPortMaskLo, 0);
  h.write_ok(reg::kPortMaskHi, 0);

  // byte strobes are ignored
  h.axi.strobe = 0x1;
  h.write_ok(reg::kRxTimeout, 0xabcd);
  h.axi.strobe = 0x0;
  h.write_ok(reg::kGntCap, 0x155);
  h.axi.strobe = 0xf;
  expect_read(h, reg::kRxTimeout, 0xabcd);
  expect_read(h, reg::kGntCap, 0x155);

  // read-only registers refuse writes and keep their value
  expect_slverr_write(h, reg::kId, 0);
  expect_slverr_write(h, reg::kBuild, 0);
  expect_slverr_write(h, reg::kErrlogStatus, 0xffffffff);
  expect_slverr_write(h, reg::kErrlogData, 0xffffffff);
  expect_slverr_write(h, reg::port_reg(0, reg::kPortStatus), 0xffffffff);
  expect_read(h, reg::kId, reg::kIdValue);
  expect_read(h, reg::kBuild, uint32_t(h.tile) | (uint32_t(P) << 8));

  // addresses outside the map
  const uint16_t holes[] = {0x0008,
                            0x000C,
                            0x002C,
                            0x0038,
                            0x004C,
                            0x0098,
                            0x0100,
                            0x0FFC,
                            reg::port_reg(0, 0x28),
                            reg::port_reg(P - 1, 0x3C)};
  for (uint16_t a : holes) {
    int resp;
    uint32_t v = h.read(a, &resp);
    if (resp != reg::kSlverr || v != 0)
      error("read of unmapped 0x%04x answered %d data 0x%08x", a, resp, v);
    expect_slverr_write(h, a, 0xffffffff);
  }

  // PORT_CREDIT limits, accepted while the port is down
  uint16_t pc = reg::port_reg(0, reg::kPortCredit);
  h.write_ok(pc, reg::port_credit(9, 440));
  expect_read(h, pc, reg::port_credit(9, 440));
  expect_slverr_write(h, pc, reg::port_credit(8, 100));
  expect_slverr_write(h, pc, reg::port_credit(20, 353));
  expect_read(h, pc, reg::port_credit(9, 440));
  h.write_ok(pc, reg::port_credit(16, 384));

  // table writes: selected bank and indexes beyond the table are refused
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 3, 0));
  expect_slverr_write(h, reg::kTblData, 0x41);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblSwitch, 32, 1));
  expect_slverr_write(h, reg::kTblData, 0x41);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 64, 1));
  expect_slverr_write(h, reg::kTblData, 0x41);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblGroup, 511, 1));
  h.write_ok(reg::kTblData, 0x8080);
  expect_read(h, reg::kTblData, 0);

  // a read and a write issued together
  h.write_ok(reg::kRxTimeout, 0x123);
  for (int k = 0; k < 8; ++k) {
    uint32_t before = h.read_ok(reg::kRxTimeout);
    uint32_t after = 0x200 + uint32_t(k);
    auto w = h.axi.write(reg::kRxTimeout, after);
    auto r = h.axi.read(reg::kRxTimeout);
    while (!w->done || !r->done) h.step();
    uint32_t want = r->accepted <= w->accepted ? before : after;
    if (r->rdata != want)
      error("read accepted @%llu with write accepted @%llu returns 0x%x, expected 0x%x",
            (unsigned long long)r->accepted, (unsigned long long)w->accepted, r->rdata, want);
  }
  h.write_ok(reg::kRxTimeout, 0x400);

  // bank swap with every port down completes at once
  h.swap_bank(1);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 3, 1));
  expect_slverr_write(h, reg::kTblData, 0x41);
  h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 3, 0));
  h.write_ok(reg::kTblData, 0x41);

  // configure, bring the links up, then PORT_CREDIT is refused
  config_switch(h, kAllEndpoints);
  h.cfg.selected = 1;
  h.program_switch();
  h.program_bank(0);
  h.swap_bank(0);
  h.links_hold(false);
  h.wait_links_up();
  for (int p = 0; p < P; ++p) {
    expect_read(h, reg::port_reg(p, reg::kPortStatus), 1, 1);
    expect_slverr_write(h, reg::port_reg(p, reg::kPortCredit), reg::port_credit(16, 384));
  }
  expect_read(h, reg::port_reg(0, reg::kPortStatus), 0, 4);

  // traffic, counters, clear on write
  for (int i = 0; i < P; ++i)
    for (int k = 0; k < 3; ++k) h.send(i, eject_packet(h, i, (i + k) % P, k & 1, 2 * k));
  h.drain();
  h.check_counters();
  clear_counters(h);
  for (int p = 0; p < P; ++p) {
    for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4)
      expect_read(h, reg::port_reg(p, off), 0);
    h.sb.flits_in[p] = h.sb.pkts_in[p] = h.sb.flits_out[p] = h.sb.pkts_out[p] = 0;
  }
  h.sb.clear_counts();

  // interrupt from the error log
  h.write_ok(reg::kIrqEnable, 1);
  if (h.irq()) error("irq high with an empty log");
  TxPacket bad = eject_packet(h, 0, 1, 0, 1);
  bad.vc = 4;
  h.send(0, std::move(bad));
  h.drain();
  h.run(20);
  expect_read(h, reg::kIrqStatus, 1, 1);
  if (!h.irq()) error("irq low with the log not empty and enabled");
  h.read_log();
  h.write_ok(reg::kIrqStatus, 1);
  h.run(4);
  expect_read(h, reg::kIrqStatus, 0, 1);
  if (h.irq()) error("irq high after the log emptied and the status was cleared");
  h.write_ok(reg::kIrqEnable, 0);
  h.finish();
}

// ----------------------------------------------------------------------------
// A credit that lands in the cycle one is consumed, swept over the cycle
// ----------------------------------------------------------------------------
static void credit_race(Harness& h, const std::vector<int>& families) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int o = 1 % h.P;
  int a = 0;
  int b = 2 % h.P;
  Receiver& r = h.rx[o];
  h.watchdog = 5000;

  // Families: X is returned while A and B take credits
  //   0  one VC reserve, X, A and B on it
  //   1  shared pool only
  //   2  X on VC 4, A and B on VC 0
  //   3  X in the VC 0 reserve, A and B in the shared pool
  struct Family {
    int reserve_mul;
    int shared_mul;
    int x_cls;
  };
  const Family fam[] = {{2, 0, 0}, {0, 2, 0}, {2, 0, 1}, {1, 2, 0}};
  bool first = true;
  for (int f : families) {
    for (int n : {1, 3}) {
      r.reserve = fam[f].reserve_mul * n;
      r.shared = fam[f].shared_mul * n;
      if (first) {
        h.start();
        first = false;
      } else {
        h.drain();
        h.link[o].down_until = h.cycle + 20;
        h.run(25);
        h.wait_links_up();
      }
      r.manual = true;
      h.drain();
      info("credit race family %d, %d-flit packets", f, n);
      for (int k = 0; k <= 40; ++k) {
        debug("credit race round %d", k);
        h.send(a, eject_packet(h, a, o, fam[f].x_cls, n - 1));
        h.run_until([&] { return r.held_manual() == n; }, 2000, "X at the neighbor");
        h.run(40);
        h.send(a, eject_packet(h, a, o, 0, n - 1));
        h.send(b, eject_packet(h, b, o, 0, n - 1));
        r.give_back(n, h.cycle + uint64_t(k));
        h.run_until([&] { return r.held_manual() == 2 * n; }, 2000, "A and B at the neighbor");
        r.give_back(2 * n, h.cycle + 1);
        h.drain();
      }
      r.manual = false;
      for (int cls = 0; cls < 2; ++cls) {
        if (cls == 1 && fam[f].x_cls == 0) continue;
        Header hd = Header::unpack(eject_packet(h, a, o, cls, 0).flits[0].header());
        h.probe_output(o, cls << 2, hd, cls << 2, {a, b});
      }
    }
  }
  h.finish();
}

void test_credit_race(Harness& h) { credit_race(h, {0}); }
void test_credit_shared(Harness& h) { credit_race(h, {1}); }
void test_credit_cross(Harness& h) { credit_race(h, {2}); }
void test_credit_pool(Harness& h) { credit_race(h, {3}); }

// ----------------------------------------------------------------------------
// Ages saturate while an output has no credits, then every packet leaves
// ----------------------------------------------------------------------------
void test_age_tie(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int o = 0;
  h.rx[o].advertise = false;
  h.start();
  h.watchdog = 100000;
  const int per_input = 6;
  for (int i = 0; i < h.P; ++i)
    for (int k = 0; k < per_input; ++k) h.send(i, eject_packet(h, i, o, 0, 8));
  std::vector<int> order;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port == o) order.push_back(e.in_port);
  };
  h.run(1400);
  if (h.rx[o].flits_received != 0) error("flits left output %d without credits", o);
  h.rx[o].advertise_now();
  h.drain();
  h.sb.on_head_out = nullptr;

  // every input is served early and no input waits behind many turns of others
  int P = h.P;
  if (int(order.size()) != P * per_input)
    error("%zu packets left output %d, expected %d", order.size(), o, P * per_input);
  std::vector<int> seen(size_t(P), 0);
  for (int k = 0; k < std::min(int(order.size()), 2 * P); ++k) seen[size_t(order[size_t(k)])] = 1;
  for (int i = 0; i < P; ++i)
    if (!seen[size_t(i)]) error("input %d not served in the first %d packets after release", i, 2 * P);
  std::vector<int> last(size_t(P), -1);
  for (int k = 0; k < int(order.size()); ++k) {
    int i = order[size_t(k)];
    int prev = last[size_t(i)];
    int rest = 0;
    for (int j = k; j < int(order.size()); ++j)
      if (order[size_t(j)] != i) ++rest;
    if (prev >= 0 && k - prev > 2 * P && rest > 0)
      error("input %d waited %d packets between two of its own", i, k - prev);
    last[size_t(i)] = k;
  }
  std::string s;
  for (int i : order) s += std::to_string(i) + " ";
  info("order after release: %s", s.c_str());
  h.finish();
}

// ----------------------------------------------------------------------------
// Bank swap under traffic, with an idle input and a down port
// ----------------------------------------------------------------------------
void test_bank_swap(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int down = P - 1;
  int idle = P - 2;
  // bank 0 moves every endpoint one port up
  Bank& b0 = h.cfg.bank[0];
  for (int e = 0; e < 64; ++e)
    if (b0.ep[e].valid) b0.ep[e].port = uint8_t((e + 1) % P);
  h.start();

  h.link[down].hold_down = true;
  h.run_until([&] { return !h.link[down].core_up; }, 100, "port down");

  TrafficOpts o = endless_traffic(4);
  for (int p = 0; p < P; ++p)
    if (p != down && p != idle) o.inputs.push_back(p);
  for (int p = 0; p < P; ++p)
    if (p != down && (p + 1) % P != down) o.outputs.push_back(p);
  TrafficGen gen(h, o);
  bool running = true;
  tick_while(h, gen, running);
  h.run(300);

  for (int round = 0; round < 4; ++round) {
    int old_bank = h.cfg.selected;
    int nb = 1 - old_bank;
    // the selected bank refuses writes
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 5, old_bank));
    expect_slverr_write(h, reg::kTblData, 0x40 | uint32_t(idle));

    // new bank contents, then the swap with traffic running
    h.program_bank(nb);
    h.sb.set_swap_window(true);
    h.run(64);
    h.swap_bank(nb, false);

    // a write to the old bank right after the swap is refused while an input
    // still uses it; an accepted write must show in later routes
    PortEntry ne = {uint8_t(round % 2 ? 0 : idle), true, true};
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 0, old_bank));
    int resp = h.write(reg::kTblData, ne.encode());
    if (resp == reg::kOkay)
      h.cfg.bank[old_bank].ep[0] = ne;
    else if (resp != reg::kSlverr)
      error("table write answered %d", resp);
    info("bank swap %d -> %d: write to the old bank right after answered %s", old_bank, nb,
         resp == reg::kOkay ? "OKAY" : "SLVERR");

    uint64_t t0 = h.cycle;
    while (!(h.read_ok(reg::kBankCtrl) & reg::kBankDone)) {
      if (h.cycle - t0 > 5000) {
        error("BANK_CTRL done not set %llu cycles after the swap",
              (unsigned long long)(h.cycle - t0));
        break;
      }
    }
    h.sb.set_swap_window(false);
    for (int p = 0; p < P; ++p)
      expect_read(h, reg::port_reg(p, reg::kPortStatus), uint32_t(nb) << 2, 4);

    // the old bank takes writes again
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, 0, old_bank));
    h.write_ok(reg::kTblData, ne.encode());
    h.cfg.bank[old_bank].ep[0] = ne;
    h.run(400);
    h.read_log();
  }
  running = false;
  h.drain();
  h.link[down].hold_down = false;
  h.wait_links_up();
  h.finish();
}

// ----------------------------------------------------------------------------
// out_ready stalls in the middle of packets
// ----------------------------------------------------------------------------
void test_stall(Harness& h) {
  config_switch(h, {kEndpoint, kLocal, kGlobal, kLocal});
  set_neighbor_delays(h);
  for (int p = 0; p < h.P; ++p) {
    switch (p % 4) {
      case 0: h.rx[p].ready_fn = [](uint64_t c) { return c % 2 == 0; }; break;
      case 1: h.rx[p].ready_fn = [](uint64_t c) { return (c / 16) % 2 == 0; }; break;
      case 2: h.rx[p].stall = 0.7; break;
      default: h.rx[p].ready_fn = [](uint64_t c) { return c % 500 > 100; }; break;
    }
  }
  h.start();
  TrafficOpts o;
  o.packets_per_port = h.P <= 4 ? 300 : 120;
  o.min_len = 3;
  random_traffic(h, o);
  h.finish();
}

// ----------------------------------------------------------------------------
// Length errors, strays and link errors
// ----------------------------------------------------------------------------
void test_length(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  for (int i = 0; i < P; ++i) {
    int o = (i + 1) % P;
    int vc4 = 4;

    // longer than the length field
    for (int len : {0, 3, 7}) {
      for (int extra : {1, 2}) {
        TxPacket p = eject_packet(h, i, o, 0, std::min(len + extra, 8));
        Header hd = Header::unpack(p.flits[0].header());
        hd.length = uint32_t(len);
        p.flits[0].set_header(hd.pack());
        h.send(i, std::move(p));
      }
    }
    // shorter, ended by a tail
    for (int m : {1, 3, 6}) {
      TxPacket p = eject_packet(h, i, o, 0, 6);
      p.flits.resize(size_t(m));
      p.flits.back().tail = true;
      h.send(i, std::move(p));
    }
    h.drain();
    h.read_log();

    // ended by a new head on the same VC, then stray flits on that VC
    TxPacket a = eject_packet(h, i, o, 1, 5);
    a.flits.resize(2);
    a.open_end = kLenShort;
    h.send(i, std::move(a));
    TxPacket a1 = eject_packet(h, i, o, 1, 0);
    a1.flits[0].tail = false;
    a1.open_end = kLenShort;
    h.send(i, std::move(a1));
    h.send(i, eject_packet(h, i, o, 1, 2));
    TxPacket s = eject_packet(h, i, o, 1, 2);
    s.stray = true;
    s.flits.erase(s.flits.begin());
    for (int k = 0; k < 2; ++k) h.sb.expect_event(kStrayFlit, i, vc4);
    h.send(i, std::move(s));

    // link errors on a middle flit and on a one-flit packet
    TxPacket e1 = eject_packet(h, i, o, 0, 4);
    e1.flits[2].err = true;
    h.send(i, std::move(e1));
    TxPacket e2 = eject_packet(h, i, o, 0, 0);
    e2.flits[0].err = true;
    h.send(i, std::move(e2));
    h.drain();
    h.read_log();
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Bad heads of every kind
// ----------------------------------------------------------------------------
void test_bad_head(Harness& h) {
  config_switch(h, {kEndpoint, kLocal, kGlobal, kOff});
  set_neighbor_delays(h);
  h.start();
  int P = h.P;
  std::vector<Planned> plan;
  auto add = [&](int port, TxPacket p) {
    bool drop = may_drop(h, port, p);
    plan.push_back({port, std::move(p), drop});
  };
  for (int i = 0; i < P; ++i) {
    int role = h.cfg.role[i];
    int legal = role == kOff ? 0 : (role == kGlobal ? 1 : (role == kLocal ? 3 : 0));
    for (int rep = 0; rep < 2; ++rep) {
      int o = h.rng.range(0, P - 1);
      // length above 8
      for (int len = 9; len <= 15; len += 3) {
        Header hd;
        head_for(h, o, kEjection, false, false, hd);
        hd = fill_source(h, hd, i);
        hd.length = 8;
        TxPacket p = h.make_packet(hd, 0);
        p.flits.resize(size_t(h.rng.range(1, 9)));
        p.flits.back().tail = true;
        Header x = Header::unpack(p.flits[0].header());
        x.length = uint32_t(len);
        p.flits[0].set_header(x.pack());
        add(i, std::move(p));
      }
      // class not equal to VC bit 2
      {
        TxPacket p = eject_packet(h, i, o, 1, 2);
        p.vc = h.rng.range(0, legal);
        add(i, std::move(p));
      }
      // level not legal for the role
      for (int level = legal + 1; level < 4; ++level) {
        TxPacket p = eject_packet(h, i, o, level & 1, 1);
        p.vc = ((level & 1) << 2) | level;
        add(i, std::move(p));
      }
      // dst_group not below GROUP_COUNT
      for (uint32_t g : {h.cfg.group_count, 511u}) {
        TxPacket p = eject_packet(h, i, o, 0, 3);
        Header x = Header::unpack(p.flits[0].header());
        x.dst_group = g;
        p.flits[0].set_header(x.pack());
        add(i, std::move(p));
      }
      // src_group on an endpoint input
      {
        TxPacket p = eject_packet(h, i, o, 0, 0);
        Header x = Header::unpack(p.flits[0].header());
        x.src_group = (h.cfg.my_group + 1 + uint32_t(rep)) & 0x1ff;
        p.flits[0].set_header(x.pack());
        add(i, std::move(p));
      }
      // good packets between them
      for (int k = 0; k < 3; ++k) {
        std::vector<Route> rs = deliverable(h, i);
        if (rs.empty()) break;
        const Route& r = rs[size_t(h.rng.range(0, int(rs.size()) - 1))];
        add(i, packet_on(h, i, r, h.rng.range(0, 1), h.rng.range(0, 8)));
      }
    }
  }
  for (size_t k = plan.size(); k > 1; --k)
    std::swap(plan[k - 1], plan[size_t(h.rng.range(0, int(k) - 1))]);
  send_batched(h, plan, 12);
  h.finish();
}

// ----------------------------------------------------------------------------
// A sender that ignores its credits
// ----------------------------------------------------------------------------
void test_pool_ovf(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int a = 0;
  int o = 1 % h.P;
  int b = 2 % h.P;
  Receiver& r = h.rx[o];
  r.reserve = 9;
  r.shared = 0;
  h.watchdog = 100000;
  h.start([&] { h.set_port_credit(a, 9, 2); });

  auto fill_neighbor = [&] {
    r.withhold = true;
    uint64_t base = r.flits_received;
    for (int k = 0; k < 9; ++k) h.send(b, eject_packet(h, b, o, 0, 0));
    h.run_until([&] { return r.flits_received == base + 9; }, 3000, "neighbor full");
  };
  auto drop_as = [&](int vc) {
    return [=](Expect& e, int) {
      Alt d;
      d.code = kPoolOvf;
      d.ev_port = a;
      d.ev_vc = vc;
      e.alts = {d};
      e.body.clear();
      e.events.clear();
    };
  };

  // heads beyond the reserve and beyond the shared pool
  fill_neighbor();
  for (int k = 0; k < 11; ++k) h.send(a, eject_packet(h, a, o, 0, 0));
  h.run_until([&] { return h.tx[a].idle(); }, 3000, "input a sent");
  h.run(200);
  if (h.tx[a].credit(0) != 0 || h.tx[a].credit_shared() != 0)
    error("sender of input %d holds %d reserve and %d shared credits, expected none", a,
          h.tx[a].credit(0), h.tx[a].credit_shared());
  for (int pool = 0; pool < 2; ++pool) {
    TxPacket p = eject_packet(h, a, o, 0, 0);
    p.force_pool = pool;
    p.custom = drop_as(0);
    h.send(a, std::move(p));
  }
  h.run(100);
  r.withhold = false;
  h.drain();
  h.read_log();

  // a tail beyond the shared pool, after the port retrains
  h.link[a].down_until = h.cycle + 20;
  h.run(25);
  h.wait_links_up();
  fill_neighbor();
  for (int k = 0; k < 9; ++k) h.send(a, eject_packet(h, a, o, 0, 0));
  h.run_until([&] { return h.tx[a].idle(); }, 3000, "input a sent");
  h.run(200);
  TxPacket p = eject_packet(h, a, o, 0, 2);
  p.force_pool = 1;
  p.custom = [=](Expect& e, int) {
    e.body.resize(2);
    e.body[1].tail = true;
    e.body[1].err = true;
    e.flex = true;
    e.events = {{kPoolOvf, a, 0}};
  };
  h.send(a, std::move(p));
  h.run(100);
  r.withhold = false;
  h.finish();
}

// ----------------------------------------------------------------------------
// Credits beyond 512 on an output counter
// ----------------------------------------------------------------------------
void test_credit_ovf(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int o = 1 % h.P;
  Receiver& r = h.rx[o];
  h.start();
  h.drain();
  // vc 0 reserve: 16 + 33 * 15 = 511, then 15 more pass 512
  uint64_t t = h.cycle + 5;
  for (int k = 0; k < 33; ++k) r.script.push_back({t++, 0, 0, 15, false});
  r.script.push_back({t++, 0, 0, 15, false});
  // shared: 384 + 9 * 14 + 2 = 512 exactly, then 1 more passes it
  for (int k = 0; k < 9; ++k) r.script.push_back({t++, 0, 1, 14, false});
  r.script.push_back({t++, 0, 1, 2, false});
  r.script.push_back({t++, 3, 1, 1, false});
  h.sb.expect_event(kCreditOvf, o, 0);
  h.sb.expect_event(kCreditOvf, o, 3);
  h.run(t - h.cycle + 5);
  // the neighbor now counts what the core may hold
  r.forfeit(0, 0, 14);
  r.forfeit(0, 1, 1);
  r.extra[0] = 512 - r.reserve;
  r.shared = 512;
  std::vector<int> ins;
  for (int p = 0; p < h.P; ++p)
    if (p != o) ins.push_back(p);
  Header hd = Header::unpack(eject_packet(h, 0, o, 0, 0).flits[0].header());
  h.probe_output(o, 0, hd, 0, ins);
  h.finish();
}

// ----------------------------------------------------------------------------
// Mid-packet timeout
// ----------------------------------------------------------------------------
void test_timeout(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.watchdog = 10000;
  int a = 0;
  int o = 1 % h.P;
  h.write_ok(reg::kRxTimeout, 100);

  // a pause well below the timeout
  TxPacket p = eject_packet(h, a, o, 0, 4);
  p.pause_at = 1;
  p.pause_len = 40;
  h.send(a, std::move(p));
  h.drain();

  // a pause well above it: two flits stored, the rest are strays
  for (int at : {0, 1, 3}) {
    TxPacket q = eject_packet(h, a, o, 0, 4);
    q.pause_at = at;
    q.pause_len = 250;
    q.custom = [=](Expect& e, int) {
      e.body.resize(size_t(at + 1));
      e.body.back().tail = true;
      e.body.back().err = true;
      e.flex = true;
      e.events = {{kTruncTimeout, a, 0}};
    };
    for (int k = at + 1; k < 5; ++k) h.sb.expect_event(kStrayFlit, a, 0);
    h.send(a, std::move(q));
    h.drain();
    h.read_log();
  }

  // timeout off
  h.write_ok(reg::kRxTimeout, 0);
  TxPacket r = eject_packet(h, a, o, 0, 4);
  r.pause_at = 2;
  r.pause_len = 3000;
  h.send(a, std::move(r));
  h.drain();
  h.write_ok(reg::kRxTimeout, 0x400);
  h.finish();
}

// ----------------------------------------------------------------------------
// One flow from one input to one output VC at full rate
// ----------------------------------------------------------------------------
void test_flow(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  int a = 0;
  int o = h.P - 1;
  uint64_t first = 0, last = 0, flits = 0;
  bool any = false;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port != o) return;
    if (!any) first = h.cycle;
    any = true;
    (void)e;
  };
  h.sb.on_tail_out = [&](const Expect& e, int port) {
    if (port != o) return;
    last = h.cycle;
    flits += e.rx.size();
  };
  // One class, then packets alternating between the two classes
  for (int both = 0; both < 2; ++both) {
    const char* mode = both ? "both classes" : "one class";
    for (int n = 1; n <= 9; ++n) {
      any = false;
      flits = 0;
      const int count = 150;
      for (int k = 0; k < count; ++k)
        h.send(a, eject_packet(h, a, o, both ? k % 2 : 0, n - 1));
      h.drain();
      double rate = double(flits) / double(last - first + 1);
      double target = (n >= 2) ? 0.9 : 0.5;
      info("flow of %d-flit packets, %s: %.3f flits per cycle (%llu flits in %llu cycles)", n,
           mode, rate, (unsigned long long)flits, (unsigned long long)(last - first + 1));
      if (rate < target)
        error("flow of %d-flit packets, %s, reaches %.3f of the link rate, expected at least %.1f",
              n, mode, rate, target);
    }
  }
  h.sb.on_head_out = nullptr;
  h.sb.on_tail_out = nullptr;
  h.finish();
}

// ----------------------------------------------------------------------------
// Cut-through, whole-packet charge and the two classes at one output
// ----------------------------------------------------------------------------
// The neighbor of output o advertises a reserve of 16 per VC and no shared
// pool. A 9-flit packet whose payload pauses for 100 cycles at its input
// must leave o before its tail has arrived. The neighbor then holds every
// flit, so 7 credits of VC 0 stay after one request, and no further request
// head may leave o. Responses sent behind the waiting requests on the same
// inputs must still reach o on VC 4.
void test_class_block(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int o = 1 % h.P;
  Receiver& r = h.rx[o];
  r.reserve = 16;
  r.shared = 0;
  h.start();
  h.watchdog = 100000;
  std::vector<int> ins;
  for (int p = 0; p < h.P; ++p)
    if (p != o) ins.push_back(p);
  int a = ins[0];

  // cut-through
  uint64_t head_out = 0, tail_in = 0;
  uint64_t base = h.tx[a].flits_sent;
  TxPacket slow = eject_packet(h, a, o, 0, 8);
  slow.pause_at = 1;
  slow.pause_len = 100;
  uint32_t slow_id = slow.id;
  h.sb.on_head_out = [&](const Expect& e, int) {
    if (e.id == slow_id) head_out = h.cycle;
  };
  h.hooks.push_back([&] {
    if (tail_in == 0 && h.tx[a].flits_sent == base + 9) tail_in = h.cycle;
  });
  h.send(a, std::move(slow));
  h.drain();
  h.sb.on_head_out = nullptr;
  info("cut-through: head out at %llu, tail in at %llu", (unsigned long long)head_out,
       (unsigned long long)tail_in);
  if (head_out == 0 || tail_in == 0 || head_out >= tail_in)
    error("cut-through: head of the paused packet left at cycle %llu, its tail entered at %llu",
          (unsigned long long)head_out, (unsigned long long)tail_in);

  // requests past the reserve of VC 0
  int heads = 0, tails = 0;
  r.on_flit = [&](const Flit& f) {
    if (f.head) ++heads;
    if (f.tail) ++tails;
  };
  r.manual = true;
  for (int in : ins)
    for (int k = 0; k < 4; ++k) h.send(in, eject_packet(h, in, o, 0, 8));
  h.run_until([&] { return r.held_manual() >= 9; }, 2000, "the first request at the neighbor");
  h.run(300);
  if (r.held_manual() != 9 || heads != 1 || tails != 1)
    error("requests: %d flits, %d heads and %d tails reached out %d with 7 credits left, "
          "expected one 9-flit packet",
          r.held_manual(), heads, tails, o);

  // responses behind them
  int responses = 0;
  for (int in : ins)
    for (int k = 0; k < 5; ++k, ++responses) h.send(in, eject_packet(h, in, o, 1, 0));
  uint64_t t0 = h.cycle;
  h.run_until([&] { return r.held_manual() == 9 + responses; }, 1000,
              "responses past the waiting requests");
  info("classes: %d responses reached out %d in %llu cycles with %zu requests waiting",
       r.held_manual() - 9, o, (unsigned long long)(h.cycle - t0), 4 * ins.size() - 1);
  if (heads != 1 + responses)
    error("classes: %d heads at out %d, expected %d", heads, o, 1 + responses);

  // release
  r.manual = false;
  r.give_back(r.held_manual(), h.cycle + 1);
  r.on_flit = nullptr;
  h.finish();
}

// ----------------------------------------------------------------------------
// Older head first at one output
// ----------------------------------------------------------------------------
// Output o is retrained with no credits, and two 9-flit packets of one class
// arrive from two inputs kAgeStep cycles apart, for every ordered pair of
// inputs. Ages stay below saturation (AGE_BITS 10). Once the credits arrive,
// the allocator, and then the tile switch for two inputs of one tile row or
// the output arbiter for two rows, must prefer the older head. Three heads
// are not used, because a head from another row can lead while a head of
// the same row and class waits for column buffer room behind the first.
constexpr int kAgeStep = 120;

void test_age_order(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  int o = 1 % h.P;
  h.start();
  std::vector<int> ins;
  for (int p = 0; p < h.P; ++p)
    if (p != o) ins.push_back(p);
  std::vector<int> order;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port == o) order.push_back(e.in_port);
  };

  int round = 0;
  for (int first : ins) {
    for (int second : ins) {
      if (first == second) continue;
      int cls = round & 1;
      h.drain();
      h.rx[o].advertise = false;
      h.link[o].down_until = h.cycle + 20;
      h.run_until([&] { return !h.link[o].core_up; }, 200, "output down");
      h.run_until([&] { return h.link[o].core_up; }, 2000, "output up");
      order.clear();
      h.send(first, eject_packet(h, first, o, cls, 8));
      h.run(kAgeStep);
      h.send(second, eject_packet(h, second, o, cls, 8));
      h.run(kAgeStep);
      h.rx[o].advertise = true;
      h.rx[o].advertise_now();
      h.drain();
      std::vector<int> want = {first, second};
      bool same_row = first / h.tile == second / h.tile;
      std::string seen;
      for (int in : order) seen += " " + std::to_string(in);
      info("round %d, class %d, %s: arrival %d %d, left%s", round, cls,
           same_row ? "one tile row" : "two tile rows", first, second, seen.c_str());
      if (order != want)
        error("round %d: heads from inputs %d and %d, %d cycles apart, did not leave out %d in "
              "that order",
              round, first, second, kAgeStep, o);
      ++round;
    }
  }
  h.sb.on_head_out = nullptr;
  h.finish();
}

// ----------------------------------------------------------------------------
// One input VC without credits fills the input, the other seven pass
// ----------------------------------------------------------------------------
// Input a is a local port, so all eight VCs are legal on it. In each round
// the packets of input VC v go to an output whose neighbor advertises every
// reserve except that of their output VC, and no shared pool. They wait for
// credits and fill the reserve of v and the shared pool of input a. Every
// packet is ordered, so it takes the one route of section 5.2, and each
// input VC carries its own source group, so no ordered flow spans two input
// VCs. Packets of the other seven input VCs, on routes that avoid the
// starved output VC and on its output where they can, must all leave while
// v still waits.
static const std::vector<int> kBlockRoles = {kEndpoint, kLocal, kGlobal, kLocal};

static TxPacket fixed_packet(Harness& h, int in, const Route& r, int cls, int length,
                             uint32_t src_group) {
  TxPacket p = packet_on(h, in, r, cls, length);
  Header hd = Header::unpack(p.flits[0].header());
  hd.ordered = 1;
  hd.src_group = src_group;
  p.flits[0].set_header(hd.pack());
  return p;
}

static void retrain_output(Harness& h, int port) {
  h.drain();
  h.rx[port].advertise = false;
  h.link[port].down_until = h.cycle + 20;
  h.run_until([&] { return !h.link[port].core_up; }, 200, "output down");
  h.run_until([&] { return h.link[port].core_up; }, 2000, "output up");
}

static void script_credits(Harness& h, int port, int vc, int pool, int n) {
  Receiver& r = h.rx[port];
  while (n > 0) {
    int count = std::min(n, 15);
    r.schedule({h.cycle + 4, vc, pool, count, false});
    n -= count;
  }
}

void test_vc_block(Harness& h) {
  config_switch(h, kBlockRoles);
  set_neighbor_delays(h);
  h.start();
  h.watchdog = 100000;
  const int a = 1;
  std::vector<Route> routes = deliverable(h, a);
  const int fill_packets = 48;
  const int per_vc = 4;

  for (int v = 0; v < kNumVcs; ++v) {
    int level = v & 3;
    int cls = v >> 2;
    const uint32_t fill_group = 500;

    // Route of the starved VC, on an output other than the input's own port.
    // A level 3 route reaches only the endpoint port, so a route is taken
    // only when every other VC keeps a route beside its output VC.
    std::vector<const Route*> own;
    for (const Route& r : routes)
      if (r.level == level && r.out != a) own.push_back(&r);
    int ob = -1, u = -1;
    const Route* rv = nullptr;
    std::vector<std::vector<const Route*>> pools;
    while (!own.empty() && !rv) {
      size_t pick = size_t(h.rng.range(0, int(own.size()) - 1));
      const Route* r0 = own[pick];
      own.erase(own.begin() + long(pick));
      RouteResult want = predict(h, a, fixed_packet(h, a, *r0, cls, 8, fill_group));
      pools.assign(kNumVcs, {});
      bool all = true;
      for (int w = 0; w < kNumVcs && all; ++w) {
        if (w == v) continue;
        std::vector<const Route*> same, any;
        for (const Route& r : routes) {
          if (r.level != (w & 3)) continue;
          RouteResult x = predict(h, a, fixed_packet(h, a, r, w >> 2, 0, uint32_t(w + 1)));
          if (x.kind != RouteResult::kDeliver ||
              (x.out_port == want.out_port && x.out_vc == want.out_vc))
            continue;
          (x.out_port == want.out_port ? same : any).push_back(&r);
        }
        pools[size_t(w)] = same.empty() ? any : same;
        all = !pools[size_t(w)].empty();
      }
      if (!all) continue;
      rv = r0;
      ob = want.out_port;
      u = want.out_vc;
    }
    if (!rv) {
      error("testbench: no route for input VC %d that leaves the others a route", v);
      continue;
    }

    // packets of the other VCs, on the starved output where possible
    std::vector<TxPacket> others;
    for (int w = 0; w < kNumVcs; ++w) {
      if (w == v) continue;
      const std::vector<const Route*>& pool = pools[size_t(w)];
      for (int k = 0; k < per_vc; ++k) {
        const Route& r = *pool[size_t(h.rng.range(0, int(pool.size()) - 1))];
        others.push_back(fixed_packet(h, a, r, w >> 2, h.rng.range(0, 8), uint32_t(w + 1)));
      }
    }

    // output without credits for VC u
    retrain_output(h, ob);
    for (int x = 0; x < kNumVcs; ++x)
      if (x != u) script_credits(h, ob, x, 0, h.rx[ob].reserve);

    // fill
    std::map<uint32_t, bool> fill_ids;
    for (int k = 0; k < fill_packets; ++k) {
      TxPacket p = fixed_packet(h, a, *rv, cls, 8, fill_group);
      RouteResult x = predict(h, a, p);
      if (x.kind != RouteResult::kDeliver || x.out_port != ob || x.out_vc != u)
        error("testbench: fill packet of input VC %d not routed to out %d vc %d", v, ob, u);
      fill_ids[p.id] = true;
      h.send(a, std::move(p));
    }
    Sender& tx = h.tx[a];
    h.run_until(
        [&] {
          return !tx.queue[v].empty() && tx.credit(v) < 9 && tx.credit_shared() < 9 &&
                 tx.open_count() == 0;
        },
        3000, "the input filled by the starved VC");

    // the other VCs
    int fill_out = 0;
    std::map<uint32_t, bool> other_ids;
    for (const TxPacket& p : others) other_ids[p.id] = false;
    int left = int(others.size());
    h.sb.on_head_out = [&](const Expect& e, int) {
      if (fill_ids.count(e.id)) ++fill_out;
    };
    h.sb.on_tail_out = [&](const Expect& e, int) {
      auto it = other_ids.find(e.id);
      if (it != other_ids.end() && !it->second) {
        it->second = true;
        --left;
      }
    };
    uint64_t t0 = h.cycle;
    for (TxPacket& p : others) h.send(a, std::move(p));
    h.run_until([&] { return left == 0; }, 5000, "the other VCs past the starved one");
    uint64_t took = h.cycle - t0;
    if (left > 0)
      error("input VC %d starved on out %d vc %d: %d of %zu packets of the other VCs did not "
            "leave in %llu cycles",
            v, ob, u, left, other_ids.size(), (unsigned long long)took);
    if (fill_out > 0)
      error("input VC %d: %d packets left out %d without credits on vc %d", v, fill_out, ob, u);
    info("input VC %d on out %d vc %d: sender left with %d shared and %d vc %d credits, %zu "
         "packets of 7 VCs out in %llu cycles",
         v, ob, u, tx.credit_shared(), tx.credit(v), v, other_ids.size(),
         (unsigned long long)took);

    // release
    h.sb.on_head_out = nullptr;
    h.sb.on_tail_out = nullptr;
    script_credits(h, ob, u, 0, h.rx[ob].reserve);
    script_credits(h, ob, 0, 1, h.rx[ob].shared);
    h.drain();
    h.rx[ob].advertise = true;
  }
  h.finish();
}

}  // namespace tb
