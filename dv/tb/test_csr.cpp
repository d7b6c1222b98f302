// ============================================================================
// test_csr.cpp : register port collisions at exact cycles
// ============================================================================
#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

// ----------------------------------------------------------------------------
// AXI4-Lite driven pin by pin
// ----------------------------------------------------------------------------
struct PinOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  // first cycle of each valid and of the response ready
  uint64_t addr_at = 0;
  uint64_t data_at = 0;
  uint64_t resp_at = 0;

  bool addr_ok = false;
  bool data_ok = false;
  bool done = false;
  uint64_t addr_cycle = 0;
  uint64_t data_cycle = 0;
  uint64_t resp_cycle = 0;
  int resp = -1;
  uint32_t rdata = 0;

  bool accepted() const { return addr_ok && (!write || data_ok); }
  uint64_t accept_cycle() const { return write ? std::max(addr_cycle, data_cycle) : addr_cycle; }
};
using PinOpPtr = std::shared_ptr<PinOp>;

// Valids are raised from their cycle on and held until the handshake. The
// checks are those of the master in axi.cpp, and an address channel must not
// take the next request before the response of the previous one is taken.
class PinAxi {
 public:
  explicit PinAxi(Harness& h) : h_(h) { h_.axi_manual = true; }
  ~PinAxi() { h_.axi_manual = false; }

  PinOpPtr write(uint16_t addr, uint32_t data, uint64_t at = 0, uint8_t strobe = 0xf) {
    auto op = std::make_shared<PinOp>();
    op->write = true;
    op->addr = addr;
    op->data = data;
    op->strobe = strobe;
    op->addr_at = op->data_at = at;
    wr_.push_back(op);
    return op;
  }

  PinOpPtr read(uint16_t addr, uint64_t at = 0) {
    auto op = std::make_shared<PinOp>();
    op->addr = addr;
    op->addr_at = at;
    rd_.push_back(op);
    return op;
  }

  bool busy() const { return !wr_.empty() || !rd_.empty(); }

  void step();

  bool finish(uint64_t limit = 2000) {
    uint64_t t0 = h_.cycle;
    while (busy()) {
      if (h_.cycle - t0 > limit) {
        error("axi pins: access not answered in %llu cycles", (unsigned long long)limit);
        wr_.clear();
        rd_.clear();
        return false;
      }
      step();
    }
    return true;
  }

  int put(uint16_t addr, uint32_t data, uint8_t strobe = 0xf) {
    auto op = write(addr, data, 0, strobe);
    finish();
    return op->resp;
  }

  uint32_t get(uint16_t addr, int* resp = nullptr) {
    auto op = read(addr);
    finish();
    if (resp) *resp = op->resp;
    return op->rdata;
  }

  void put_ok(uint16_t addr, uint32_t data, uint8_t strobe = 0xf) {
    int r = put(addr, data, strobe);
    if (r != reg::kOkay) error("write 0x%08x to 0x%04x answered %d", data, addr, r);
  }

  uint32_t get_ok(uint16_t addr) {
    int r;
    uint32_t v = get(addr, &r);
    if (r != reg::kOkay) error("read of 0x%04x answered %d", addr, r);
    return v;
  }

 private:
  Harness& h_;
  std::deque<PinOpPtr> wr_;
  std::deque<PinOpPtr> rd_;
  bool b_held_ = false;
  uint8_t b_resp_ = 0;
  bool r_held_ = false;
  uint8_t r_resp_ = 0;
  uint32_t r_data_ = 0;
};

void PinAxi::step() {
  uint64_t now = h_.cycle;
  AxiDrive& d = h_.axi_pins;

  // idle values carry noise
  d = AxiDrive();
  d.awaddr = uint16_t(h_.rng.u32());
  d.wdata = h_.rng.u32();
  d.wstrb = uint8_t(h_.rng.range(0, 15));
  d.araddr = uint16_t(h_.rng.u32());

  PinOp* aw = nullptr;
  PinOp* w = nullptr;
  for (auto& op : wr_) {
    if (!aw && !op->addr_ok) aw = op.get();
    if (!w && !op->data_ok) w = op.get();
  }
  PinOp* ar = nullptr;
  for (auto& op : rd_)
    if (!ar && !op->addr_ok) ar = op.get();
  if (aw && now >= aw->addr_at) {
    d.awvalid = true;
    d.awaddr = aw->addr;
  }
  if (w && now >= w->data_at) {
    d.wvalid = true;
    d.wdata = w->data;
    d.wstrb = w->strobe;
  }
  if (ar && now >= ar->addr_at) {
    d.arvalid = true;
    d.araddr = ar->addr;
  }
  PinOpPtr b = wr_.empty() ? nullptr : wr_.front();
  PinOpPtr r = rd_.empty() ? nullptr : rd_.front();
  d.bready = b && b->accepted() && now >= b->resp_at;
  d.rready = r && r->accepted() && now >= r->resp_at;

  h_.step();
  if (!h_.rst_n) return;
  const AxiSense& s = h_.axi_seen();

  // responses
  if (b_held_ && (!s.bvalid || s.bresp != b_resp_))
    error("axi pins: write response changed before it was taken");
  b_held_ = false;
  if (s.bvalid) {
    if (!b || !b->accepted()) {
      error("axi pins: bvalid without an accepted write");
    } else if (d.bready) {
      b->resp = s.bresp;
      b->resp_cycle = now;
      b->done = true;
    } else {
      b_held_ = true;
      b_resp_ = s.bresp;
    }
  }
  if (r_held_ && (!s.rvalid || s.rresp != r_resp_ || s.rdata != r_data_))
    error("axi pins: read response changed before it was taken");
  r_held_ = false;
  if (s.rvalid) {
    if (!r || !r->accepted()) {
      error("axi pins: rvalid without an accepted read");
    } else if (d.rready) {
      r->resp = s.rresp;
      r->rdata = s.rdata;
      r->resp_cycle = now;
      r->done = true;
    } else {
      r_held_ = true;
      r_resp_ = s.rresp;
      r_data_ = s.rdata;
    }
  }

  // Address and data handshakes. The one of the same cycle as the response
  // is let through, since the rule does not say whether that cycle counts.
  if (d.awvalid && s.awready) {
    if (aw != b.get() && !b->done)
      error("axi pins: write address to 0x%04x taken before the previous write response",
            aw->addr);
    aw->addr_ok = true;
    aw->addr_cycle = now;
  }
  if (d.wvalid && s.wready) {
    w->data_ok = true;
    w->data_cycle = now;
  }
  if (d.arvalid && s.arready) {
    if (ar != r.get() && !r->done)
      error("axi pins: read address of 0x%04x taken before the previous read response",
            ar->addr);
    ar->addr_ok = true;
    ar->addr_cycle = now;
  }
  if (b && b->done) wr_.pop_front();
  if (r && r->done) rd_.pop_front();
}

// ----------------------------------------------------------------------------
// Registers of the map
// ----------------------------------------------------------------------------
struct RwReg {
  uint16_t addr;
  uint32_t mask;
  const char* name;
};

static uint32_t port_bits(int P) { return P >= 32 ? ~0u : ((1u << P) - 1); }

static uint32_t role_bits(int P) {
  uint32_t m = 0;
  for (int p = 0; p < std::min(P, 16); ++p) m |= 3u << (2 * p);
  return m;
}

// Read-write registers whose fields take any value. GROUP_COUNT, GNT_CAP,
// LFSR_SEED, TBL_ADDR and PORT_CREDIT get values from legal_value.
static std::vector<RwReg> rw_regs(int P) {
  return {
      {reg::kSwitchId, 0x001f01ff, "SWITCH_ID"},
      {reg::kGroupCount, 0x3ff, "GROUP_COUNT"},
      {reg::kGntCap, 0x3ff, "GNT_CAP"},
      {reg::kRxTimeout, 0xffff, "RX_TIMEOUT"},
      {reg::kTblAddr, 0x001301ff, "TBL_ADDR"},
      {reg::kIrqEnable, 0x3, "IRQ_ENABLE"},
      {reg::kAdaptBias, 0x3ff, "ADAPT_BIAS"},
      {reg::kAdaptHyst, 0x3ff, "ADAPT_HYST"},
      {reg::kLfsrSeed, 0xffff, "LFSR_SEED"},
      {reg::kRerouteTimeout, 0xffff, "REROUTE_TIMEOUT"},
      {reg::kMetricWeight, 0x7777, "METRIC_WEIGHT"},
      {reg::kCreditRef, 0x3ff, "CREDIT_REF"},
      {reg::kCongCtrl, 0x1ffff, "CONG_CTRL"},
      {reg::kCongSelLo, port_bits(P), "CONG_SEL_LO"},
      {reg::kPortRole0, role_bits(P), "PORT_ROLE0"},
      {reg::kPortMaskLo, port_bits(P), "PORT_MASK_LO"},
      {reg::port_reg(0, reg::kPortCredit), 0x03ff01ff, "PORT_CREDIT"},
  };
}

static uint32_t legal_value(Harness& h, const RwReg& r) {
  switch (r.addr) {
    case reg::kGroupCount:
      return uint32_t(h.rng.range(1, 512));
    case reg::kGntCap:
      return uint32_t(h.rng.range(18, 1023));
    case reg::kLfsrSeed:
      return uint32_t(h.rng.range(1, 0xffff));
    case reg::kTblAddr:
      return reg::tbl_addr(h.rng.range(0, 2), h.rng.range(0, 511), h.rng.range(0, 1));
    default:
      break;
  }
  if (r.addr == reg::port_reg(0, reg::kPortCredit)) {
    int reserve = h.rng.range(9, 64);
    return reg::port_credit(reserve, h.rng.range(0, 512 - 8 * reserve));
  }
  return h.rng.u32() & r.mask;
}

// ----------------------------------------------------------------------------
// A read and a write of one register at chosen cycles
// ----------------------------------------------------------------------------
// Shape 0 raises AW, W and AR together. Shapes 1 and 2 hold W or AW back by
// two cycles, so the read is taken before the write can be carried out.
struct Meet {
  PinOpPtr w;
  PinOpPtr r;
};

static Meet meet(Harness& h, PinAxi& a, uint16_t waddr, uint32_t data, uint16_t raddr, int shape,
                 uint8_t strobe = 0xf) {
  uint64_t t = h.cycle + 1;
  Meet m;
  m.w = a.write(waddr, data, t, strobe);
  if (shape == 1) m.w->data_at = t + 2;
  if (shape == 2) m.w->addr_at = t + 2;
  m.r = a.read(raddr, t);
  a.finish();
  return m;
}

// The read must return the old value when it was taken no later than the
// write. For shape 0 both must be taken in one cycle.
static void check_meet(const Meet& m, int shape, uint32_t before, const char* name,
                       bool check_value = true) {
  if (m.w->resp != reg::kOkay) error("%s: write answered %d", name, m.w->resp);
  if (m.r->resp != reg::kOkay) error("%s: read answered %d", name, m.r->resp);
  uint64_t tw = m.w->accept_cycle();
  uint64_t tr = m.r->accept_cycle();
  if (shape == 0 && tw != tr)
    error("%s: read taken @%llu and write @%llu, not in one cycle", name,
          (unsigned long long)tr, (unsigned long long)tw);
  if (check_value && tr <= tw && m.r->rdata != before)
    error("%s: read taken @%llu with the write taken @%llu returns 0x%08x, expected the old "
          "value 0x%08x",
          name, (unsigned long long)tr, (unsigned long long)tw, m.r->rdata, before);
  if (tr != m.r->addr_at)
    error("%s: read raised @%llu taken @%llu, expected in the cycle it was raised (interface "
          "section 7.1)",
          name, (unsigned long long)m.r->addr_at, (unsigned long long)tr);
}

// ----------------------------------------------------------------------------
// Stray flits for error log entries
// ----------------------------------------------------------------------------
static void queue_stray(Harness& h, int port, int vc) {
  TxPacket s;
  s.id = h.next_id++;
  s.vc = vc;
  s.stray = true;
  Flit f;
  for (int w = 0; w < kFlitWords; ++w) f.data[w] = h.rng.u32();
  f.vc = uint8_t(vc);
  f.tail = true;
  s.flits.push_back(f);
  h.sb.expect_event(kStrayFlit, port, vc);
  h.send(port, std::move(s));
}

static void settle_senders(Harness& h, PinAxi& a) {
  uint64_t t0 = h.cycle;
  while (true) {
    bool idle = true;
    for (int p = 0; p < h.P; ++p)
      if (!h.tx[p].idle()) idle = false;
    if (idle) break;
    if (h.cycle - t0 > 20000) {
      error("senders not idle");
      break;
    }
    a.step();
  }
  for (int i = 0; i < 64; ++i) a.step();
}

static uint32_t log_status(int entries, int lost) {
  return uint32_t(entries) | (uint32_t(lost) << 16);
}

struct Logged {
  int port;
  int vc;
};

static void check_entry(uint32_t v, const Logged& want, const char* what) {
  reg::LogEntry e = reg::decode_log(v);
  if (!(v >> 31) || e.code != kStrayFlit || e.port != want.port || e.vc != want.vc)
    error("%s: log entry 0x%08x, expected STRAY_FLIT port %d vc %d", what, v, want.port,
          want.vc);
}

static void run_pins(PinAxi& a, int n) {
  for (int i = 0; i < n; ++i) a.step();
}

// ----------------------------------------------------------------------------
// Events at chosen cycles
// ----------------------------------------------------------------------------
// Runs queue() in cycle at, so that the port's sender puts its next flit on
// the pins in that cycle, and steps until every access is answered and settle
// cycles have passed. Returns the cycle in which the flit went out.
static uint64_t flit_at(Harness& h, PinAxi& a, int port, uint64_t at,
                        const std::function<void()>& queue, uint64_t settle = 60) {
  uint64_t sent = h.tx[port].flits_sent;
  uint64_t seen = 0;
  bool queued = false;
  if (h.cycle > at) error("testbench: flit planned for @%llu, already @%llu",
                          (unsigned long long)at, (unsigned long long)h.cycle);
  while (a.busy() || !queued || h.cycle < at + settle) {
    if (!queued && h.cycle >= at) {
      queue();
      queued = true;
    }
    uint64_t c = h.cycle;
    a.step();
    if (!seen && h.tx[port].flits_sent != sent) seen = c;
  }
  if (seen != at)
    error("testbench: flit of port %d planned for @%llu went out @%llu", port,
          (unsigned long long)at, (unsigned long long)seen);
  return seen;
}

static void check_taken(const PinOpPtr& op, uint64_t at, const char* what) {
  if (!op->accepted() || op->accept_cycle() != at)
    error("testbench: %s raised @%llu taken @%llu", what, (unsigned long long)at,
          (unsigned long long)op->accept_cycle());
}

// A read taken k cycles after the event includes it exactly when k reaches
// the latency that the specification gives.
static void check_latency(const char* what, int k, int latency, bool included, uint32_t seen,
                          const char* section) {
  if (included != (k >= latency))
    error("%s: read taken %d cycles after the event returns 0x%08x, which %s the event, "
          "expected it %s (first read at %d cycles, interface section %s)",
          what, k, seen, included ? "includes" : "does not include",
          k >= latency ? "included" : "not yet included", latency, section);
}

// ----------------------------------------------------------------------------
// Read and write of one register in one cycle
// ----------------------------------------------------------------------------
void test_csr_same_cycle(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.links_hold(true);

  // first cycle after reset: the read returns the reset value
  struct First {
    uint16_t addr;
    uint32_t reset;
    uint32_t data;
    const char* name;
  } first[] = {
      {reg::kTblAddr, 0, reg::tbl_addr(2, 0x15a, 1), "TBL_ADDR"},
      {reg::kSwitchId, 0, 0x000d0123, "SWITCH_ID"},
      {reg::kGntCap, 0x36, 0x2c5, "GNT_CAP"},
      {reg::kRxTimeout, 0x400, 0x9876, "RX_TIMEOUT"},
      {reg::kLfsrSeed, 1, 0x4321, "LFSR_SEED"},
      {reg::port_reg(0, reg::kPortCredit), 0x1800010, reg::port_credit(12, 300), "PORT_CREDIT"},
  };
  for (const First& f : first) {
    h.reset(8);
    PinAxi a(h);
    uint64_t t = h.cycle;
    auto w = a.write(f.addr, f.data, t);
    auto r = a.read(f.addr, t);
    a.finish();
    if (w->accept_cycle() != t || r->accept_cycle() != t)
      error("%s: first cycle after reset @%llu, write taken @%llu, read taken @%llu", f.name,
            (unsigned long long)t, (unsigned long long)w->accept_cycle(),
            (unsigned long long)r->accept_cycle());
    if (w->resp != reg::kOkay || r->resp != reg::kOkay)
      error("%s: first-cycle accesses answered %d and %d", f.name, w->resp, r->resp);
    if (r->rdata != f.reset)
      error("%s: read in the first cycle after reset with a write returns 0x%08x, expected the "
            "reset value 0x%08x",
            f.name, r->rdata, f.reset);
    uint32_t v = a.get_ok(f.addr);
    if (v != f.data) error("%s: reads 0x%08x after the first-cycle write of 0x%08x", f.name, v,
                           f.data);
  }
  info("first cycle after reset: %zu registers read their reset value beside a write",
       sizeof(first) / sizeof(first[0]));

  // every read-write register, with the three shapes
  h.reset(8);
  {
    PinAxi a(h);
    int meets = 0;
    for (const RwReg& r : rw_regs(P)) {
      uint32_t now = a.get_ok(r.addr);
      for (int round = 0; round < 6; ++round) {
        int shape = round % 3;
        uint32_t v = legal_value(h, r);
        Meet m = meet(h, a, r.addr, v, r.addr, shape, uint8_t(h.rng.range(0, 15)));
        check_meet(m, shape, now, r.name);
        now = a.get_ok(r.addr);
        if (now != v) error("%s: reads 0x%08x after a write of 0x%08x", r.name, now, v);
        ++meets;
      }
    }
    info("%d read and write meetings on %zu registers", meets, rw_regs(P).size());

    // BANK_CTRL with every port down: the old selection and done bit
    // beside the write, the new selection after its response
    for (int round = 0; round < 4; ++round) {
      uint32_t before = a.get_ok(reg::kBankCtrl);
      if (!(before & reg::kBankDone)) error("BANK_CTRL 0x%x without done, every port down", before);
      uint32_t sel = (before & 1) ^ 1;
      Meet m = meet(h, a, reg::kBankCtrl, sel, reg::kBankCtrl, round % 3);
      check_meet(m, round % 3, before, "BANK_CTRL");
      auto after = a.read(reg::kBankCtrl, m.w->resp_cycle + 1);
      a.finish();
      if (after->accept_cycle() != m.w->resp_cycle + 1)
        info("BANK_CTRL: read after the response taken @%llu, response @%llu",
             (unsigned long long)after->accept_cycle(), (unsigned long long)m.w->resp_cycle);
      if ((after->rdata & 1) != sel)
        error("BANK_CTRL reads 0x%x right after the write selecting bank %u", after->rdata, sel);
      uint64_t t0 = h.cycle;
      while (!(a.get_ok(reg::kBankCtrl) & reg::kBankDone))
        if (h.cycle - t0 > 2000) {
          error("BANK_CTRL done bit not set with every port down");
          break;
        }
    }
  }

  // counters of a quiet port: read and clear in one cycle
  h.start();
  for (int i = 0; i < P; ++i)
    for (int k = 0; k < 4; ++k) h.send(i, eject_packet(h, i, (i + k) % P, k & 1, 2 * k + 1));
  h.drain();
  h.check_counters();
  {
    PinAxi a(h);
    const uint16_t offs[] = {reg::kCntFlitsIn,  reg::kCntPktsIn, reg::kCntFlitsOut,
                             reg::kCntPktsOut,  reg::kCntDrops,  reg::kCntErrors,
                             reg::kCntNonmin,   reg::kCntRevised};
    for (int p = 0; p < P; ++p) {
      for (uint16_t off : offs) {
        uint16_t addr = reg::port_reg(p, off);
        uint32_t before = a.get_ok(addr);
        if (off == reg::kCntFlitsIn && before != uint32_t(h.sb.flits_in[p]))
          error("port %d CNT_FLITS_IN %u, expected %llu", p, before,
                (unsigned long long)h.sb.flits_in[p]);
        int shape = h.rng.range(0, 2);
        Meet m = meet(h, a, addr, h.rng.u32(), addr, shape, uint8_t(h.rng.range(0, 15)));
        check_meet(m, shape, before, "counter");
        uint32_t after = a.get_ok(addr);
        if (after != 0) error("port %d counter 0x%02x reads %u after the clear", p, off, after);
      }
      h.sb.flits_in[p] = h.sb.pkts_in[p] = h.sb.flits_out[p] = h.sb.pkts_out[p] = 0;
    }
    h.sb.clear_counts();
  }

  // Counter clear beside an input flit, with a read in the cycle of the
  // clear. A flit two or more cycles before the clear is in the value read
  // and cleared, a later one is counted after the clear.
  {
    PinAxi a(h);
    const int in = 0;
    const int out = 1 % P;
    const int latency = 2;
    uint16_t addr = reg::port_reg(in, reg::kCntFlitsIn);
    for (int d = -4; d <= 12; ++d) {
      uint32_t base = a.get_ok(addr);
      uint64_t t = h.cycle + 40;
      auto w = a.write(addr, 0, t);
      auto r = a.read(addr, t);
      uint64_t f = flit_at(h, a, in, uint64_t(int64_t(t) - d),
                           [&] { h.send(in, eject_packet(h, in, out, 0, 0)); });
      check_taken(w, t, "counter clear");
      check_taken(r, t, "counter read beside the clear");
      uint32_t after = a.get_ok(addr);
      bool before_clear = d >= latency;
      uint32_t want_read = base + (before_clear ? 1 : 0);
      uint32_t want_after = before_clear ? 0 : 1;
      if (r->rdata != want_read || after != want_after)
        error("CNT_FLITS_IN clear %lld cycles after a flit (@%llu): read beside the clear %u "
              "and after it %u, expected %u and %u (interface section 7.3)",
              (long long)(int64_t(t) - int64_t(f)), (unsigned long long)f, r->rdata, after,
              want_read, want_after);
    }
    info("CNT_FLITS_IN clear beside a flit 4 cycles after to 12 before it: every flit counted "
         "once, before the clear from 2 cycles on");

    // first read that includes an input flit and head (2 cycles) and an
    // output flit and head (3 cycles)
    for (uint16_t off : {reg::kCntFlitsIn, reg::kCntPktsIn}) {
      for (int k = latency - 1; k <= latency; ++k) {
        uint16_t at = reg::port_reg(in, off);
        uint32_t base = a.get_ok(at);
        uint64_t f = h.cycle + 20;
        auto r = a.read(at, f + uint64_t(k));
        flit_at(h, a, in, f, [&] { h.send(in, eject_packet(h, in, out, 0, 0)); });
        check_taken(r, f + uint64_t(k), "counter read");
        check_latency(off == reg::kCntFlitsIn ? "CNT_FLITS_IN" : "CNT_PKTS_IN", k, latency,
                      r->rdata != base, r->rdata, "7.3");
      }
    }
    uint64_t release = ~0ull;
    h.rx[out].ready_fn = [&](uint64_t c) { return c >= release; };
    for (uint16_t off : {reg::kCntFlitsOut, reg::kCntPktsOut}) {
      for (int k = 2; k <= 3; ++k) {
        uint16_t at = reg::port_reg(out, off);
        uint32_t base = a.get_ok(at);
        h.send(in, eject_packet(h, in, out, 0, 0));
        run_pins(a, 150);
        uint64_t received = h.rx[out].flits_received;
        release = h.cycle + 20;
        auto r = a.read(at, release + uint64_t(k));
        uint64_t taken = 0;
        while (a.busy() || h.cycle < release + 40) {
          uint64_t c = h.cycle;
          a.step();
          if (!taken && h.rx[out].flits_received != received) taken = c;
        }
        if (taken != release)
          error("testbench: output flit held to @%llu taken @%llu",
                (unsigned long long)release, (unsigned long long)taken);
        release = ~0ull;
        check_taken(r, taken + uint64_t(k), "output counter read");
        check_latency(off == reg::kCntFlitsOut ? "CNT_FLITS_OUT" : "CNT_PKTS_OUT", k, 3,
                      r->rdata != base, r->rdata, "7.3");
      }
    }
    h.rx[out].ready_fn = nullptr;
    info("counters: first read including an input flit at 2 cycles, an output flit at 3");
  }
  h.drain();
  {
    PinAxi a(h);
    for (int p = 0; p < P; ++p) {
      for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4)
        a.put_ok(reg::port_reg(p, off), 0);
      h.sb.flits_in[p] = h.sb.pkts_in[p] = h.sb.flits_out[p] = h.sb.pkts_out[p] = 0;
    }
    h.sb.clear_counts();
  }

  // error log: 16 entries and two lost
  h.allow_log_loss = true;
  std::vector<Logged> order;
  {
    PinAxi a(h);
    for (int k = 0; k < 18; ++k) {
      Logged l = {k % P, (k / P) % 2 ? 4 : 0};
      queue_stray(h, l.port, l.vc);
      if (k < 16) order.push_back(l);
      settle_senders(h, a);
    }
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    if (st != log_status(16, 2)) error("ERRLOG_STATUS 0x%08x, expected 0x%08x", st,
                                       log_status(16, 2));

    // IRQ_STATUS read beside the write that clears the overflow bit
    for (int shape = 0; shape < 3; ++shape) {
      uint32_t before = a.get_ok(reg::kIrqStatus);
      if (before != 3) error("IRQ_STATUS 0x%x before the clear, expected 3", before);
      Meet m = meet(h, a, reg::kIrqStatus, 2, reg::kIrqStatus, shape);
      check_meet(m, shape, 3, "IRQ_STATUS");
      uint32_t after = a.get_ok(reg::kIrqStatus);
      if (after != 1) error("IRQ_STATUS 0x%x after the clear, expected 1", after);
      // one more lost entry sets the bit again
      queue_stray(h, 0, 0);
      settle_senders(h, a);
    }
    uint32_t lost = 5;

    // ERRLOG_DATA and ERRLOG_STATUS read beside a pop
    size_t next = 0;
    int entries = 16;
    for (int round = 0; round < 12; ++round) {
      int shape = round % 3;
      if (round % 2 == 0) {
        Meet m = meet(h, a, reg::kErrlogPop, h.rng.u32(), reg::kErrlogData, shape);
        check_meet(m, shape, 0, "ERRLOG_DATA", false);
        if (m.r->accept_cycle() <= m.w->accept_cycle())
          check_entry(m.r->rdata, order[next], "ERRLOG_DATA beside a pop");
      } else {
        uint32_t before = log_status(entries, int(lost));
        Meet m = meet(h, a, reg::kErrlogPop, h.rng.u32(), reg::kErrlogStatus, shape);
        check_meet(m, shape, before, "ERRLOG_STATUS");
      }
      h.log.push_back({kStrayFlit, order[next].port, order[next].vc});
      ++next;
      --entries;
      uint32_t st2 = a.get_ok(reg::kErrlogStatus);
      if (st2 != log_status(entries, int(lost)))
        error("ERRLOG_STATUS 0x%08x after a pop, expected 0x%08x", st2,
              log_status(entries, int(lost)));
    }
    for (; next < order.size(); ++next) {
      uint32_t v = a.get_ok(reg::kErrlogData);
      check_entry(v, order[next], "remaining entry");
      h.log.push_back(reg::decode_log(v));
      a.put_ok(reg::kErrlogPop, 0);
    }
    if (a.get_ok(reg::kErrlogData) != 0) error("ERRLOG_DATA not zero with the log empty");
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Channel order, held responses, byte strobes and addresses outside the map
// ----------------------------------------------------------------------------
static std::vector<std::pair<uint16_t, uint32_t>> snapshot(Harness& h, PinAxi& a) {
  std::vector<uint16_t> addrs = {reg::kId,         reg::kBuild,         reg::kSwitchId,
                                 reg::kGroupCount, reg::kGntCap,        reg::kRxTimeout,
                                 reg::kBankCtrl,   reg::kTblAddr,       reg::kIrqStatus,
                                 reg::kIrqEnable,  reg::kErrlogStatus,  reg::kErrlogData,
                                 reg::kAdaptBias,  reg::kAdaptHyst,     reg::kLfsrSeed,
                                 reg::kRerouteTimeout, reg::kMetricWeight, reg::kCreditRef,
                                 reg::kCongCtrl,   reg::kCongSelLo,     reg::kCongSelHi};
  for (int r = 0; r < 4; ++r) addrs.push_back(uint16_t(reg::kPortRole0 + 4 * r));
  addrs.push_back(reg::kPortMaskLo);
  addrs.push_back(reg::kPortMaskHi);
  for (int p = 0; p < h.P; ++p)
    for (uint16_t off = reg::kPortCredit; off <= reg::kCntRevised; off += 4)
      addrs.push_back(reg::port_reg(p, off));
  std::vector<std::pair<uint16_t, uint32_t>> out;
  for (uint16_t addr : addrs) out.push_back({addr, a.get_ok(addr)});
  return out;
}

static Header endpoint_head(Harness& h, int in_port, int endpoint, int cls, int length) {
  Header hd;
  hd.dst_group = h.cfg.my_group;
  hd.dst_switch = h.cfg.my_switch;
  hd.dst_endpoint = uint32_t(endpoint);
  hd = fill_source(h, hd, in_port);
  hd.cls = uint32_t(cls);
  hd.length = uint32_t(length);
  return hd;
}

// ----------------------------------------------------------------------------
// PORT_CREDIT against link-up
// ----------------------------------------------------------------------------
// The port is taken down, and PORT_CREDIT is written `ahead` cycles before
// the cycle in which link_up is first seen high again. The write is taken
// when it comes before that cycle and used at this link-up, and refused in
// that cycle. The sender must then hold the advertised R and S. PORT_STATUS
// is read `status` cycles after the cycle in which link_up is first seen low
// and after the one in which it is first seen high.
static void link_credit(Harness& h, PinAxi& a, int port, int ahead, int reserve, bool taken,
                        int status) {
  LinkModel& link = h.link[port];
  Sender& tx = h.tx[port];
  uint16_t addr = reg::port_reg(port, reg::kPortCredit);
  int shared = 384;
  uint32_t old = a.get_ok(addr);
  int want_reserve = taken ? reserve : int(old & 0x1ff);
  int want_shared = taken ? shared : int((old >> 16) & 0x3ff);

  uint16_t status_addr = reg::port_reg(port, reg::kPortStatus);
  uint64_t down_at = h.cycle + 10;
  auto down_read = a.read(status_addr, uint64_t(int64_t(down_at) + status));
  while (h.cycle < down_at) a.step();
  link.hold_down = true;
  run_pins(a, 80);
  if (link.core_up || link.down_since != down_at)
    error("testbench: port %d link_up first low @%llu, planned @%llu", port,
          (unsigned long long)link.down_since, (unsigned long long)down_at);
  check_taken(down_read, uint64_t(int64_t(down_at) + status), "PORT_STATUS read");
  if ((down_read->rdata & 1) != (status < 0 ? 1u : 0u))
    error("port %d PORT_STATUS 0x%x in a read taken %d cycles after link_up was first seen "
          "low, expected the port %s (interface section 7.3)",
          port, down_read->rdata, status, status < 0 ? "up" : "down");
  tx.next_reserve = want_reserve;
  tx.next_shared = want_shared;

  // The link model raises link_up `train` cycles after it is let go, when
  // link_reset is low, so the first cycle of link_up high is known ahead.
  uint64_t release = h.cycle + 20;
  uint64_t up_at = release + uint64_t(link.train) - 1;
  link.hold_down = false;
  link.down_until = release;
  info("port %d: PORT_CREDIT R %d to be written %d cycles before link-up @%llu, expecting %s "
       "and %d credits per VC",
       port, reserve, ahead, (unsigned long long)up_at, taken ? "OKAY" : "SLVERR",
       want_reserve);
  auto w = a.write(addr, reg::port_credit(reserve, shared), up_at - uint64_t(ahead));
  auto up_read = a.read(status_addr, uint64_t(int64_t(up_at) + status));
  while (a.busy() || h.cycle < up_at + 200) a.step();
  check_taken(up_read, uint64_t(int64_t(up_at) + status), "PORT_STATUS read");
  if ((up_read->rdata & 1) != (status < 0 ? 0u : 1u))
    error("port %d PORT_STATUS 0x%x in a read taken %d cycles after link_up was first seen "
          "high, expected the port %s (interface section 7.3)",
          port, up_read->rdata, status, status < 0 ? "down" : "up");
  if (!link.core_up || link.up_since != up_at)
    error("testbench: port %d link_up first high @%llu, planned @%llu", port,
          (unsigned long long)link.up_since, (unsigned long long)up_at);
  check_taken(w, up_at - uint64_t(ahead), "PORT_CREDIT write");
  int want_resp = taken ? reg::kOkay : reg::kSlverr;
  if (w->resp != want_resp)
    error("port %d PORT_CREDIT write accepted %d cycles before link_up was first seen high "
          "answered %d, expected %d (interface section 7.3)",
          port, ahead, w->resp, want_resp);
  uint32_t now = a.get_ok(addr);
  uint32_t want = reg::port_credit(want_reserve, want_shared);
  if (now != want)
    error("port %d PORT_CREDIT reads 0x%08x, expected 0x%08x", port, now, want);
  for (int v = 0; v < kNumVcs; ++v)
    if (tx.credit(v) != want_reserve)
      error("port %d vc %d: %d reserve credits advertised at link-up after PORT_CREDIT R %d "
            "was written %d cycles before it, expected %d (interface section 7.3)",
            port, v, tx.credit(v), reserve, ahead, want_reserve);
  if (tx.credit_shared() != want_shared)
    error("port %d: %d shared credits advertised at link-up, expected %d", port,
          tx.credit_shared(), want_shared);
  info("port %d PORT_CREDIT R %d written %d cycles before link-up: answered %d, %d credits "
       "per VC advertised",
       port, reserve, ahead, w->resp, tx.credit(0));
}

// ----------------------------------------------------------------------------
// Congestion field after register writes
// ----------------------------------------------------------------------------
// With every port idle and the CONG_CTRL interval at 0, a new field goes out
// alone in a count-0 message. A write accepted in cycle A must reach it in
// cycle A + 6 on every port and in no earlier message. The field of an
// output is M >> wm over 16, with M = CREDIT_REF - 512 for an idle output.
static void cong_writes(Harness& h, PinAxi& a) {
  int P = h.P;
  struct Seen {
    uint64_t cycle;
    int field;
  };
  std::vector<std::vector<Seen>> seen(static_cast<size_t>(P));
  for (int p = 0; p < P; ++p) {
    h.tx[p].cong_interval = 0;
    h.tx[p].on_cong = [&seen, p](const CongMsg& m) {
      seen[size_t(p)].push_back({m.cycle, m.field});
    };
  }
  uint32_t roles = a.get_ok(reg::kPortRole0);
  a.put_ok(reg::kMetricWeight, MR_RST_METRIC_WEIGHT);
  a.put_ok(reg::kCreditRef, MR_RST_CREDIT_REF);
  a.put_ok(reg::kCongSelLo, 0);
  a.put_ok(reg::kCongCtrl, 1u << 16);
  run_pins(a, 40);

  struct Step {
    uint16_t addr;
    uint32_t data;
    int field;
    const char* what;
  };
  const uint32_t global1 = (roles & ~(3u << 2)) | (uint32_t(kGlobal) << 2);
  const Step steps[] = {
      {reg::kCongSelLo, 1, 0, "CONG_SEL_LO output 0"},
      {reg::kCreditRef, 1023, 15, "CREDIT_REF 1023"},
      {reg::kMetricWeight, 0x200, 7, "METRIC_WEIGHT wm 2"},
      {reg::kCongSelLo, 0, 0, "CONG_SEL_LO none"},
      {reg::kCongSelLo, 2, 7, "CONG_SEL_LO output 1"},
      {reg::kCongCtrl, 0, 0, "CONG_CTRL by role, no global port"},
      {reg::kPortRole0, global1, 7, "PORT_ROLE0 port 1 global"},
      {reg::kCreditRef, 767, 3, "CREDIT_REF 767"},
      {reg::kPortRole0, roles, 0, "PORT_ROLE0 back"},
      {reg::kCongCtrl, 1u << 16, 3, "CONG_CTRL by CONG_SEL"},
      {reg::kCreditRef, 0x200, 0, "CREDIT_REF 512"},
  };
  int field = 0;
  for (const Step& st : steps) {
    for (auto& v : seen) v.clear();
    uint64_t t = h.cycle + 10;
    auto w = a.write(st.addr, st.data, t);
    while (a.busy() || h.cycle < t + 40) a.step();
    check_taken(w, t, st.what);
    for (int p = 0; p < P; ++p) {
      std::string got;
      bool ok = st.field == field ? seen[size_t(p)].empty() : seen[size_t(p)].size() == 1;
      for (const Seen& m : seen[size_t(p)]) {
        got += " " + std::to_string(m.field) + "@A+" + std::to_string(int64_t(m.cycle - t));
        if (m.cycle != t + 6 || m.field != st.field) ok = false;
      }
      if (!ok)
        error("in %d: %s written at A: messages%s, expected %s (interface section 8)", p,
              st.what, got.empty() ? " none" : got.c_str(),
              st.field == field ? "none"
                                : ("field " + std::to_string(st.field) + " at A+6").c_str());
    }
    field = st.field;
  }
  a.put_ok(reg::kMetricWeight, MR_RST_METRIC_WEIGHT);
  a.put_ok(reg::kCongSelLo, 0);
  a.put_ok(reg::kCongCtrl, MR_RST_CONG_CTRL);
  run_pins(a, 80);
  for (int p = 0; p < P; ++p) {
    h.tx[p].on_cong = nullptr;
    h.tx[p].cong_interval = int(MR_RST_CONG_CTRL);
  }
  info("congestion field: %zu register writes, each seen at A + 6 on every port",
       sizeof(steps) / sizeof(steps[0]));
}

void test_csr_channels(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);

  // PORT_CREDIT written through one byte lane while the ports are down
  h.start([&] {
    PinAxi a(h);
    for (int p = 0; p < P; ++p) {
      int reserve = 20 + p;
      int shared = 300 - 8 * p;
      uint32_t v = reg::port_credit(reserve, shared);
      uint16_t addr = reg::port_reg(p, reg::kPortCredit);
      a.put_ok(addr, v, uint8_t(1u << (p % 4)));
      uint32_t got = a.get_ok(addr);
      if (got != v)
        error("port %d PORT_CREDIT reads 0x%08x after a write of 0x%08x with strobe 0x%x", p,
              got, v, 1u << (p % 4));
      h.tx[p].next_reserve = reserve;
      h.tx[p].next_shared = shared;
    }
  });

  PinAxi a(h);
  const RwReg quiet[] = {{reg::kTblAddr, 0x001301ff, "TBL_ADDR"},
                         {reg::kAdaptHyst, 0x3ff, "ADAPT_HYST"},
                         {reg::kAdaptBias, 0x3ff, "ADAPT_BIAS"},
                         {reg::kLfsrSeed, 0xffff, "LFSR_SEED"}};
  uint32_t saved[4];
  for (int i = 0; i < 4; ++i) saved[i] = a.get_ok(quiet[i].addr);

  // write address and data in either order, up to four cycles apart, with a
  // read of the same register raised with the first of the two
  int n = 0;
  for (int gap = 0; gap <= 4; ++gap) {
    for (int data_first = 0; data_first < 2; ++data_first) {
      const RwReg& r = quiet[size_t(n++) % 4];
      uint32_t before = a.get_ok(r.addr);
      uint32_t v = legal_value(h, r);
      if (v == before) v ^= 1;
      uint64_t t = h.cycle + 1;
      auto w = a.write(r.addr, v, t, uint8_t(h.rng.range(0, 15)));
      if (data_first)
        w->addr_at = t + uint64_t(gap);
      else
        w->data_at = t + uint64_t(gap);
      auto rd = a.read(r.addr, t);
      a.finish();
      if (w->resp != reg::kOkay) error("%s: write answered %d", r.name, w->resp);
      uint64_t tw = w->accept_cycle();
      uint64_t tr = rd->accept_cycle();
      if (std::max(w->addr_cycle, w->data_cycle) - std::min(w->addr_cycle, w->data_cycle) <
          uint64_t(gap))
        error("%s: address @%llu and data @%llu taken closer than they were sent", r.name,
              (unsigned long long)w->addr_cycle, (unsigned long long)w->data_cycle);
      if (tr != t)
        error("%s: read raised @%llu taken @%llu, expected in the cycle it was raised", r.name,
              (unsigned long long)t, (unsigned long long)tr);
      if (tr <= tw && rd->rdata != before)
        error("%s: read taken @%llu before the write completed @%llu returns 0x%08x, expected "
              "0x%08x",
              r.name, (unsigned long long)tr, (unsigned long long)tw, rd->rdata, before);
      uint32_t got = a.get_ok(r.addr);
      if (got != v)
        error("%s: reads 0x%08x after a write of 0x%08x, %s first by %d cycles", r.name, got, v,
              data_first ? "data" : "address", gap);
    }
  }
  info("write address and data in both orders with gaps of 0 to 4 cycles");

  // write response held: the next write address waits, a read goes through
  for (int round = 0; round < 4; ++round) {
    const RwReg& ra = quiet[size_t(round) % 4];
    const RwReg& rb = quiet[size_t(round + 1) % 4];
    const RwReg& rc = quiet[size_t(round + 2) % 4];
    uint32_t va = legal_value(h, ra);
    uint32_t vb = legal_value(h, rb);
    uint32_t vc = a.get_ok(rc.addr);
    uint64_t t = h.cycle + 1;
    uint64_t hold = 40;
    auto w1 = a.write(ra.addr, va, t);
    w1->resp_at = t + hold;
    auto w2 = a.write(rb.addr, vb, t + 1);
    auto rd = a.read(rc.addr, t + 5);
    a.finish();
    if (w1->resp != reg::kOkay || w2->resp != reg::kOkay)
      error("writes with a held response answered %d and %d", w1->resp, w2->resp);
    if (!rd->done || rd->resp_cycle >= w1->resp_cycle)
      error("read of %s answered @%llu, not while the write response was held until @%llu",
            rc.name, (unsigned long long)rd->resp_cycle, (unsigned long long)w1->resp_cycle);
    if (rd->rdata != vc) error("%s reads 0x%08x, expected 0x%08x", rc.name, rd->rdata, vc);
    if (a.get_ok(ra.addr) != va || a.get_ok(rb.addr) != vb)
      error("%s or %s lost a write made behind a held response", ra.name, rb.name);
  }

  // read response held: the next read address waits, a write goes through
  for (int round = 0; round < 4; ++round) {
    const RwReg& ra = quiet[size_t(round) % 4];
    const RwReg& rb = quiet[size_t(round + 1) % 4];
    const RwReg& rc = quiet[size_t(round + 2) % 4];
    uint32_t va = a.get_ok(ra.addr);
    uint32_t vb = a.get_ok(rb.addr);
    uint32_t vc = legal_value(h, rc);
    uint64_t t = h.cycle + 1;
    uint64_t hold = 40;
    auto r1 = a.read(ra.addr, t);
    r1->resp_at = t + hold;
    auto r2 = a.read(rb.addr, t + 1);
    auto w = a.write(rc.addr, vc, t + 5);
    a.finish();
    if (r1->resp != reg::kOkay || r2->resp != reg::kOkay || w->resp != reg::kOkay)
      error("accesses beside a held read response answered %d, %d and %d", r1->resp, r2->resp,
            w->resp);
    if (!w->done || w->resp_cycle >= r1->resp_cycle)
      error("write of %s answered @%llu, not while the read response was held until @%llu",
            rc.name, (unsigned long long)w->resp_cycle, (unsigned long long)r1->resp_cycle);
    if (r1->rdata != va || r2->rdata != vb)
      error("reads behind a held response return 0x%08x and 0x%08x, expected 0x%08x and 0x%08x",
            r1->rdata, r2->rdata, va, vb);
    if (a.get_ok(rc.addr) != vc) error("%s lost a write made beside a held read", rc.name);
  }
  info("write and read responses held for 40 cycles");

  // next write behind a held response, a read between a write and its
  // response, and a read response held across a later write
  {
    const RwReg& r = quiet[0];
    uint32_t v1 = legal_value(h, r);
    uint32_t v2 = v1 ^ 0x100;
    uint64_t t = h.cycle + 1;
    auto w1 = a.write(r.addr, v1, t);
    w1->resp_at = t + 20;
    auto w2 = a.write(r.addr, v2, t + 1);
    a.finish();
    if (w2->addr_cycle != w1->resp_cycle + 1 || w2->data_cycle != w1->resp_cycle + 1)
      error("second write address taken @%llu and data @%llu with the first response taken "
            "@%llu, expected both @%llu (interface section 7.1)",
            (unsigned long long)w2->addr_cycle, (unsigned long long)w2->data_cycle,
            (unsigned long long)w1->resp_cycle, (unsigned long long)(w1->resp_cycle + 1));

    uint32_t old = a.get_ok(r.addr);
    uint32_t v3 = old ^ 0x001;
    t = h.cycle + 1;
    auto w = a.write(r.addr, v3, t);
    w->resp_at = t + 20;
    auto rd = a.read(r.addr, t + 4);
    a.finish();
    if (rd->accept_cycle() <= w->accept_cycle() || rd->accept_cycle() >= w->resp_cycle ||
        rd->rdata != v3)
      error("%s read taken @%llu after the write @%llu and before its response @%llu returns "
            "0x%08x, expected the new value 0x%08x (interface section 7.1)",
            r.name, (unsigned long long)rd->accept_cycle(), (unsigned long long)w->accept_cycle(),
            (unsigned long long)w->resp_cycle, rd->rdata, v3);

    old = a.get_ok(r.addr);
    uint32_t v4 = old ^ 0x002;
    t = h.cycle + 1;
    auto rl = a.read(r.addr, t);
    rl->resp_at = t + 30;
    auto wl = a.write(r.addr, v4, t + 4);
    a.finish();
    if (wl->accept_cycle() <= rl->accept_cycle() || wl->resp_cycle >= rl->resp_cycle ||
        rl->rdata != old)
      error("%s read taken @%llu and held to @%llu, write taken @%llu: read returns 0x%08x, "
            "expected the old value 0x%08x (interface section 7.1)",
            r.name, (unsigned long long)rl->accept_cycle(), (unsigned long long)rl->resp_cycle,
            (unsigned long long)wl->accept_cycle(), rl->rdata, old);
  }
  for (int i = 0; i < 4; ++i) a.put_ok(quiet[i].addr, saved[i]);

  // traffic for the counters, then a clear through no byte lane
  for (int i = 0; i < P; ++i)
    for (int k = 0; k < 3; ++k) h.send(i, eject_packet(h, i, (i + k + 1) % P, k & 1, k));
  h.axi_manual = false;
  h.drain();
  h.axi_manual = true;
  for (int p = 0; p < P; ++p) {
    uint16_t addr = reg::port_reg(p, reg::kCntFlitsIn);
    if (a.get_ok(addr) == 0) error("port %d CNT_FLITS_IN zero after traffic", p);
    a.put_ok(addr, 0xffffffff, 0);
    uint32_t v = a.get_ok(addr);
    if (v != 0) error("port %d CNT_FLITS_IN reads %u after a write with no byte strobe", p, v);
    h.sb.flits_in[p] = 0;
  }

  // IRQ_STATUS and ERRLOG_POP through no byte lane
  h.allow_log_loss = true;
  std::vector<Logged> order;
  for (int k = 0; k < 17; ++k) {
    Logged l = {k % P, 0};
    queue_stray(h, l.port, l.vc);
    if (k < 16) order.push_back(l);
    settle_senders(h, a);
  }
  if (a.get_ok(reg::kIrqStatus) != 3) error("IRQ_STATUS not 3 after an overflow");
  a.put_ok(reg::kIrqStatus, 2, 0);
  uint32_t irq = a.get_ok(reg::kIrqStatus);
  if (irq != 1) error("IRQ_STATUS reads 0x%x after a write of 2 with no byte strobe", irq);
  queue_stray(h, 1 % P, 0);
  settle_senders(h, a);
  for (size_t i = 0; i < order.size(); ++i) {
    uint32_t v = a.get_ok(reg::kErrlogData);
    check_entry(v, order[i], "entry");
    h.log.push_back(reg::decode_log(v));
    a.put_ok(reg::kErrlogPop, h.rng.u32(), uint8_t(i % 2 ? 0 : h.rng.range(0, 15)));
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    if (st != log_status(15 - int(i), 2))
      error("ERRLOG_STATUS 0x%08x after a pop with strobe, expected 0x%08x", st,
            log_status(15 - int(i), 2));
  }

  // table entry and bank selection through partial byte lanes
  int sel = h.cfg.selected;
  int nb = 1 - sel;
  h.axi_manual = false;
  h.program_bank(nb);
  h.axi_manual = true;
  const int endpoint = 17;
  int moved = (endpoint % P + 1) % P;
  a.put_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, endpoint, nb), 0);
  a.put_ok(reg::kTblData, PortEntry{uint8_t(moved), true, true}.encode(), 0x2);
  h.cfg.bank[nb].ep[endpoint] = {uint8_t(moved), true, true};

  a.put_ok(reg::kBankCtrl, uint32_t(nb), 0);
  h.cfg.selected = nb;
  uint64_t t0 = h.cycle;
  uint32_t ctrl;
  while (!((ctrl = a.get_ok(reg::kBankCtrl)) & reg::kBankDone))
    if (h.cycle - t0 > 3000) break;
  if (ctrl != (reg::kBankDone | uint32_t(nb)))
    error("BANK_CTRL reads 0x%x after a write of %d with no byte strobe", ctrl, nb);

  // a refused write to the selected bank changes nothing
  const int kept = 18;
  a.put_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, kept, nb));
  int resp = a.put(reg::kTblData, PortEntry{uint8_t((kept + 2) % P), true, true}.encode());
  if (resp != reg::kSlverr) error("write to the selected bank answered %d", resp);
  for (int i = 0; i < P; ++i) {
    h.send(i, h.make_packet(endpoint_head(h, i, endpoint, 0, 2), 0));
    h.send(i, h.make_packet(endpoint_head(h, i, kept, 1, 1), 4));
  }
  h.axi_manual = false;
  h.drain();
  h.axi_manual = true;

  // addresses outside the map and read-only registers change nothing
  auto before = snapshot(h, a);
  std::vector<uint16_t> holes = {0x0008, 0x000C, 0x002C, 0x0038, 0x003C, 0x004C, 0x006C,
                                 0x0078, 0x007C, 0x0098, 0x009C, 0x00FC, 0x0100, 0x0800,
                                 0x0FFC};
  for (int p = 0; p < P; ++p)
    for (uint16_t off = 0x28; off <= 0x3C; off += 4) holes.push_back(reg::port_reg(p, off));
  for (uint16_t addr : holes) {
    int r;
    uint32_t v = a.get(addr, &r);
    if (r != reg::kSlverr || v != 0)
      error("read of unmapped 0x%04x answered %d data 0x%08x", addr, r, v);
    r = a.put(addr, 0xffffffff, uint8_t(h.rng.range(0, 15)));
    if (r != reg::kSlverr) error("write to unmapped 0x%04x answered %d", addr, r);
  }
  std::vector<uint16_t> read_only = {reg::kId, reg::kBuild, reg::kErrlogStatus,
                                     reg::kErrlogData};
  for (int p = 0; p < P; ++p) read_only.push_back(reg::port_reg(p, reg::kPortStatus));
  for (uint16_t addr : read_only) {
    int r = a.put(addr, h.rng.u32());
    if (r != reg::kSlverr) error("write to read-only 0x%04x answered %d", addr, r);
  }
  auto after = snapshot(h, a);
  for (size_t i = 0; i < before.size(); ++i)
    if (before[i].second != after[i].second)
      error("0x%04x changed from 0x%08x to 0x%08x after refused accesses", before[i].first,
            before[i].second, after[i].second);
  info("%zu unmapped addresses and %zu read-only registers refused, %zu registers unchanged",
       holes.size(), read_only.size(), before.size());

  // addresses outside the map that are not holes of a mapped page, and
  // reads of the write-only registers
  struct Probe {
    uint16_t addr;
    int resp;
    const char* what;
  };
  const Probe probes[] = {
      {uint16_t(reg::port_reg(P, reg::kPortCredit)), reg::kSlverr, "PORT_CREDIT of port P"},
      {uint16_t(reg::port_reg(P, reg::kCntFlitsIn)), reg::kSlverr, "CNT_FLITS_IN of port P"},
      {uint16_t(reg::port_reg(63, reg::kCntFlitsIn)), reg::kSlverr, "CNT_FLITS_IN of port 63"},
      {0x2000, reg::kSlverr, "0x2000"},
      {0xFFFC, reg::kSlverr, "0xFFFC"},
      {uint16_t(reg::kSwitchId + 2), reg::kSlverr, "SWITCH_ID + 2"},
      {uint16_t(reg::port_reg(0, reg::kPortCredit) + 1), reg::kSlverr, "PORT_CREDIT + 1"},
      {reg::kErrlogPop, reg::kOkay, "ERRLOG_POP"},
      {reg::kTblData, reg::kOkay, "TBL_DATA"},
  };
  before = snapshot(h, a);
  for (const Probe& pr : probes) {
    int r;
    uint32_t v = a.get(pr.addr, &r);
    if (r != pr.resp || v != 0)
      error("read of %s (0x%04x) answered %d with 0x%08x, expected %d with zero (interface "
            "section 7.1)",
            pr.what, pr.addr, r, v, pr.resp);
    if (pr.resp == reg::kSlverr) {
      r = a.put(pr.addr, 0xffffffff);
      if (r != reg::kSlverr)
        error("write to %s (0x%04x) answered %d, expected SLVERR", pr.what, pr.addr, r);
    }
  }
  after = snapshot(h, a);
  for (size_t i = 0; i < before.size(); ++i)
    if (before[i].second != after[i].second)
      error("0x%04x changed from 0x%08x to 0x%08x after accesses outside the map",
            before[i].first, before[i].second, after[i].second);

  // bits outside the fields read zero, also for values outside the range
  for (const RwReg& r : rw_regs(P)) {
    if (r.addr == reg::port_reg(0, reg::kPortCredit)) continue;
    uint32_t keep = a.get_ok(r.addr);
    a.put_ok(r.addr, 0xffffffff);
    uint32_t v = a.get_ok(r.addr);
    if (v != r.mask)
      error("%s reads 0x%08x after a write of all ones, expected 0x%08x (interface section 7.2)",
            r.name, v, r.mask);
    if (r.addr == reg::kTblAddr) {
      int resp = a.put(reg::kTblData, 0x3ffff);
      if (resp != reg::kSlverr)
        error("TBL_DATA write with TBL_ADDR 0x%08x (table 3) answered %d, expected SLVERR", v,
              resp);
    }
    a.put_ok(r.addr, keep);
  }
  const std::pair<uint16_t, uint32_t> kept_values[] = {
      {reg::kGroupCount, 0}, {reg::kGroupCount, 600}, {reg::kGntCap, 10},
      {reg::kTblAddr, reg::tbl_addr(3, 5, 0)}};
  for (auto& kv : kept_values) {
    uint32_t keep = a.get_ok(kv.first);
    a.put_ok(kv.first, kv.second);
    uint32_t v = a.get_ok(kv.first);
    if (v != kv.second)
      error("0x%04x reads 0x%08x after a write of 0x%08x, expected the value as written "
            "(interface section 7.2)",
            kv.first, v, kv.second);
    a.put_ok(kv.first, keep);
  }
  info("%zu accesses outside the map or of write-only registers, fields of %zu registers",
       sizeof(probes) / sizeof(probes[0]), rw_regs(P).size() - 1);

  // GROUP_COUNT 0 makes the next head a bad head. The head is on the pins
  // two cycles after the write is accepted, when the value is in force.
  {
    int in = 0;
    int out = 1 % P;
    uint16_t drops = reg::port_reg(in, reg::kCntDrops);
    uint32_t base = a.get_ok(drops);
    TxPacket pkt = eject_packet(h, in, out, 0, 1);
    uint32_t groups = h.cfg.group_count;
    uint64_t t = h.cycle + 20;
    auto w = a.write(reg::kGroupCount, 0, t);
    h.cfg.group_count = 0;
    flit_at(h, a, in, t + 2, [&] { h.send(in, std::move(pkt)); }, 100);
    check_taken(w, t, "GROUP_COUNT write");
    h.cfg.group_count = groups;
    a.put_ok(reg::kGroupCount, h.cfg.group_count);
    uint32_t v = a.get_ok(drops);
    if (v != base + 1)
      error("port %d CNT_DROPS %u after a head 2 cycles after GROUP_COUNT 0 was written, "
            "expected %u (a bad head, interface sections 7.2 and 6)",
            in, v, base + 1);
  }

  // PORT_CREDIT written before link-up and in its cycle
  link_credit(h, a, 0, 2, 9, true, -1);
  link_credit(h, a, 0, 0, 12, false, 0);
  link_credit(h, a, 1 % P, 3, 10, true, 1);

  // congestion field after writes of the metric and selection registers
  cong_writes(h, a);

  h.axi_manual = false;
  h.program_switch();
  h.write_ok(reg::kGntCap, MR_RST_GNT_CAP);
  h.finish();
}

// ----------------------------------------------------------------------------
// Error log pops and interrupt clears against new entries
// ----------------------------------------------------------------------------
// A stray payload flit is sent d cycles before a pop (or an IRQ_STATUS clear)
// that is taken at a fixed cycle, for every d of a range wide enough to hold
// the cycle in which the entry reaches the log.
class LogRace {
 public:
  LogRace(Harness& h, PinAxi& a) : h_(h), a_(a) {}

  std::deque<Logged> model;
  uint32_t lost = 0;

  Logged next() {
    Logged l = {serial_ % h_.P, (serial_ / h_.P) % 2 ? 4 : 0};
    ++serial_;
    return l;
  }

  void fill_to(size_t n) {
    while (model.size() < n) {
      Logged l = next();
      queue_stray(h_, l.port, l.vc);
      settle_senders(h_, a_);
      if (model.size() < 16)
        model.push_back(l);
      else
        ++lost;
    }
  }

  void check_status(const char* what) {
    uint32_t st = a_.get_ok(reg::kErrlogStatus);
    if (st != log_status(int(model.size()), int(lost)))
      error("%s: ERRLOG_STATUS 0x%08x, expected 0x%08x", what, st,
            log_status(int(model.size()), int(lost)));
  }

  // takes the oldest entry through a read and a pop
  void take(const char* what) {
    uint32_t v = a_.get_ok(reg::kErrlogData);
    check_entry(v, model.front(), what);
    h_.log.push_back(reg::decode_log(v));
    a_.put_ok(reg::kErrlogPop, 0);
    model.pop_front();
  }

  // One write at cycle now + 40 and one stray flit d cycles before it. The
  // flit's own cycle is returned, and the status is read 80 cycles later.
  PinOpPtr race(uint16_t addr, uint32_t data, int d, const Logged& l, uint64_t* flit_at,
                PinOpPtr* beside = nullptr, uint16_t beside_addr = 0) {
    uint64_t t = h_.cycle + 40;
    uint64_t send_at = uint64_t(int64_t(t) - d);
    auto op = a_.write(addr, data, t, uint8_t(h_.rng.range(0, 15)));
    if (beside) *beside = a_.read(beside_addr, t);
    bool queued = false;
    uint64_t sent_before = h_.tx[l.port].flits_sent;
    *flit_at = 0;
    while (a_.busy() || !queued || h_.cycle < std::max(t, send_at) + 80) {
      if (!queued && h_.cycle == send_at) {
        queue_stray(h_, l.port, l.vc);
        queued = true;
      }
      uint64_t c = h_.cycle;
      a_.step();
      if (!*flit_at && h_.tx[l.port].flits_sent != sent_before) *flit_at = c;
    }
    check_taken(op, t, "write beside a new entry");
    if (beside) check_taken(*beside, t, "read beside a new entry");
    if (*flit_at != send_at)
      error("stray flit queued for @%llu sent @%llu", (unsigned long long)send_at,
            (unsigned long long)*flit_at);
    return op;
  }

 private:
  Harness& h_;
  PinAxi& a_;
  int serial_ = 0;
};

// cycles from a flit on in_valid to a read that shows its entry, and its
// entry lost to a full log
constexpr int kLogCycles = 7;
constexpr int kLostCycles = 9;

// ----------------------------------------------------------------------------
// Event latencies
// ----------------------------------------------------------------------------
// Each column of the latency table is checked with two events, one read
// taken a cycle before the given cycle and one taken in it.
struct Column {
  const char* what;
  int latency;
  // field of the value read that the event raises
  uint32_t (*field)(uint32_t v);
  uint16_t addr;
  bool full;
};

static uint32_t whole(uint32_t v) { return v; }
static uint32_t entries(uint32_t v) { return v & 0xff; }
static uint32_t lost_of(uint32_t v) { return v >> 16; }

// takes every entry of the log into the harness list
static void empty_log(Harness& h, PinAxi& a) {
  for (int i = 0; i < 64; ++i) {
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    if (entries(st) == 0) return;
    h.log.push_back(reg::decode_log(a.get_ok(reg::kErrlogData)));
    a.put_ok(reg::kErrlogPop, 0);
  }
  error("error log does not empty");
}

// Cycles from a cause to irq, with the log empty (bit 0) or full with bit 1
// clear (bit 1). cause() returns the cycle of the cause.
static void check_irq(Harness& h, PinAxi& a, int bit, int latency, const char* what,
                      const std::function<uint64_t()>& cause) {
  a.put_ok(reg::kIrqStatus, 2);
  a.put_ok(reg::kIrqEnable, 1u << bit);
  run_pins(a, 8);
  if (h.irq()) error("testbench: irq high before the %s", what);
  uint64_t at = cause();
  uint64_t rose = 0;
  for (int i = 0; i < 80 && !rose; ++i) {
    uint64_t c = h.cycle;
    a.step();
    if (h.irq()) rose = c;
  }
  if (rose != at + uint64_t(latency))
    error("%s: irq rose %lld cycles after the cause with IRQ_ENABLE bit %d, expected %d "
          "(interface section 7.4)",
          what, rose ? (long long)(rose - at) : -1ll, bit, latency);
  a.put_ok(reg::kIrqEnable, 0);
  run_pins(a, 40);
}

static void event_latencies(Harness& h, PinAxi& a, LogRace& lr) {
  int P = h.P;
  const int in = 0;
  const int o = 1 % P;

  // stray flit on in_valid
  Logged l0 = lr.next();
  const Column stray[] = {
      {"stray flit, CNT_ERRORS", 5, whole, reg::port_reg(l0.port, reg::kCntErrors), false},
      {"stray flit, log entry", kLogCycles, entries, reg::kErrlogStatus, false},
      {"stray flit, lost count", kLostCycles, lost_of, reg::kErrlogStatus, true},
  };
  for (const Column& c : stray) {
    for (int k = c.latency - 1; k <= c.latency; ++k) {
      lr.fill_to(c.full ? 16 : 4);
      uint32_t base = a.get_ok(c.addr);
      uint64_t f = h.cycle + 20;
      auto r = a.read(c.addr, f + uint64_t(k));
      flit_at(h, a, l0.port, f, [&] { queue_stray(h, l0.port, l0.vc); }, 80);
      check_taken(r, f + uint64_t(k), c.what);
      check_latency(c.what, k, c.latency, c.field(r->rdata) != c.field(base), r->rdata, "7.4");
      if (lr.model.size() < 16)
        lr.model.push_back(l0);
      else
        ++lr.lost;
      lr.check_status(c.what);
    }
  }
  lr.fill_to(16);
  check_irq(h, a, 1, 11, "stray flit on a full log", [&] {
    uint64_t f = h.cycle + 10;
    flit_at(h, a, l0.port, f, [&] { queue_stray(h, l0.port, l0.vc); }, 0);
    ++lr.lost;
    return f;
  });
  while (!lr.model.empty()) lr.take("entry after the latency rounds");
  lr.check_status("log emptied after the stray latencies");

  // Credit message on in_cr beyond 512. The VC 0 counter of output o is
  // filled to 512 first, and each later message of one credit overflows.
  Receiver& r = h.rx[o];
  uint64_t t = h.cycle + 5;
  for (int k = 0; k < 33; ++k) r.script.push_back({t++, 0, 0, 15, false});
  r.script.push_back({t++, 0, 0, 1, false});
  while (h.cycle < t + 20) a.step();
  auto overflow_at = [&](uint64_t at) {
    r.script.push_back({at, 0, 0, 1, false});
    r.forfeit(0, 0, 1);
    h.sb.expect_event(kCreditOvf, o, 0);
  };
  const Column credit[] = {
      {"credit overflow, CNT_ERRORS", 3, whole, reg::port_reg(o, reg::kCntErrors), false},
      {"credit overflow, log entry", 5, entries, reg::kErrlogStatus, false},
      {"credit overflow, lost count", 7, lost_of, reg::kErrlogStatus, true},
  };
  for (const Column& c : credit) {
    for (int k = c.latency - 1; k <= c.latency; ++k) {
      if (c.full) lr.fill_to(16);
      uint32_t base = a.get_ok(c.addr);
      uint64_t at = h.cycle + 20;
      overflow_at(at);
      auto rd = a.read(c.addr, at + uint64_t(k));
      while (a.busy() || h.cycle < at + 60) a.step();
      check_taken(rd, at + uint64_t(k), c.what);
      check_latency(c.what, k, c.latency, c.field(rd->rdata) != c.field(base), rd->rdata, "7.4");
      if (c.full) ++lr.lost;
      if (!c.full) empty_log(h, a);
    }
  }
  while (!lr.model.empty()) lr.take("entry after the credit latencies");
  lr.check_status("log emptied after the credit latencies");
  check_irq(h, a, 0, 7, "credit overflow", [&] {
    uint64_t at = h.cycle + 10;
    overflow_at(at);
    return at;
  });
  empty_log(h, a);
  lr.fill_to(16);
  check_irq(h, a, 1, 9, "credit overflow on a full log", [&] {
    uint64_t at = h.cycle + 10;
    overflow_at(at);
    ++lr.lost;
    return at;
  });
  while (!lr.model.empty()) lr.take("entry after the credit irq");
  r.extra[0] = 512 - r.reserve;

  // mid-packet timeout, RX_TIMEOUT cycles after the head of an open packet
  const uint32_t timeout = 30;
  uint32_t saved = a.get_ok(reg::kRxTimeout);
  a.put_ok(reg::kRxTimeout, timeout);
  const Column trunc[] = {
      {"timeout, CNT_ERRORS", 6, whole, reg::port_reg(in, reg::kCntErrors), false},
      {"timeout, log entry", 8, entries, reg::kErrlogStatus, false},
      {"timeout, lost count", 10, lost_of, reg::kErrlogStatus, true},
  };
  for (const Column& c : trunc) {
    for (int k = c.latency - 1; k <= c.latency; ++k) {
      if (c.full) lr.fill_to(16);
      uint32_t base = a.get_ok(c.addr);
      TxPacket p = eject_packet(h, in, o, 0, 3);
      p.flits.resize(1);
      p.open_end = kTruncTimeout;
      uint64_t f = h.cycle + 20;
      uint64_t cause = f + timeout;
      auto rd = a.read(c.addr, cause + uint64_t(k));
      flit_at(h, a, in, f, [&] { h.send(in, std::move(p)); }, timeout + 60);
      check_taken(rd, cause + uint64_t(k), c.what);
      check_latency(c.what, k, c.latency, c.field(rd->rdata) != c.field(base), rd->rdata, "7.4");
      if (c.full) ++lr.lost;
      if (!c.full) empty_log(h, a);
    }
    h.axi_manual = false;
    h.drain();
    h.axi_manual = true;
  }
  while (!lr.model.empty()) lr.take("entry after the timeout latencies");
  a.put_ok(reg::kRxTimeout, saved);

  // A lower RX_TIMEOUT written 40 cycles after the head of an open packet
  // ends it in cycle A + 2, when the value is in force.
  for (int k = 7; k <= 8; ++k) {
    uint16_t addr = reg::port_reg(in, reg::kCntErrors);
    uint32_t base = a.get_ok(addr);
    TxPacket p = eject_packet(h, in, o, 0, 3);
    p.flits.resize(1);
    p.open_end = kTruncTimeout;
    uint64_t f = h.cycle + 20;
    uint64_t at = f + 40;
    auto w = a.write(reg::kRxTimeout, 10, at);
    auto rd = a.read(addr, at + uint64_t(k));
    flit_at(h, a, in, f, [&] { h.send(in, std::move(p)); }, 80);
    check_taken(w, at, "RX_TIMEOUT write");
    check_taken(rd, at + uint64_t(k), "CNT_ERRORS read");
    check_latency("RX_TIMEOUT lowered below the wait of an open packet, CNT_ERRORS", k, 8,
                  rd->rdata != base, rd->rdata, "7.2 and 7.4");
    a.put_ok(reg::kRxTimeout, saved);
    empty_log(h, a);
  }
  h.axi_manual = false;
  h.drain();
  h.axi_manual = true;

  // IRQ_ENABLE acts on irq in cycle A + 3
  lr.fill_to(1);
  for (uint32_t enable : {1u, 0u}) {
    uint64_t at = h.cycle + 10;
    auto w = a.write(reg::kIrqEnable, enable, at);
    uint64_t changed = 0;
    bool was = h.irq();
    while (a.busy() || h.cycle < at + 10) {
      uint64_t c = h.cycle;
      a.step();
      if (!changed && h.irq() != was) changed = c;
    }
    check_taken(w, at, "IRQ_ENABLE write");
    if (changed != at + 3 || h.irq() != (enable != 0))
      error("IRQ_ENABLE %u written @%llu with the log not empty: irq %s @%llu, expected it to "
            "change @%llu (interface section 7.2)",
            enable, (unsigned long long)at, h.irq() ? "high" : "low",
            (unsigned long long)changed, (unsigned long long)(at + 3));
  }
  lr.take("entry for the IRQ_ENABLE check");

  // link_up first seen low with a packet open, ten cycles after its head
  const Column down[] = {
      {"link down, CNT_ERRORS", 6, whole, reg::port_reg(in, reg::kCntErrors), false},
      {"link down, log entry", 8, entries, reg::kErrlogStatus, false},
      {"link down, lost count", 10, lost_of, reg::kErrlogStatus, true},
  };
  for (const Column& c : down) {
    for (int k = c.latency - 1; k <= c.latency; ++k) {
      if (c.full) lr.fill_to(16);
      uint32_t base = a.get_ok(c.addr);
      TxPacket p = eject_packet(h, in, o, 0, 3);
      p.flits.resize(1);
      p.open_end = kTruncDown;
      uint64_t f = h.cycle + 20;
      uint64_t cause = f + 10;
      auto rd = a.read(c.addr, cause + uint64_t(k));
      uint64_t sent = h.tx[in].flits_sent;
      uint64_t head_at = 0;
      while (a.busy() || h.cycle < cause + 40) {
        if (h.cycle == f) h.send(in, std::move(p));
        if (h.cycle == cause) h.link[in].hold_down = true;
        uint64_t cy = h.cycle;
        a.step();
        if (!head_at && h.tx[in].flits_sent != sent) head_at = cy;
      }
      if (head_at != f || h.link[in].down_since != cause)
        error("testbench: head @%llu and link down @%llu, planned @%llu and @%llu",
              (unsigned long long)head_at, (unsigned long long)h.link[in].down_since,
              (unsigned long long)f, (unsigned long long)cause);
      check_taken(rd, cause + uint64_t(k), c.what);
      check_latency(c.what, k, c.latency, c.field(rd->rdata) != c.field(base), rd->rdata, "7.4");
      if (c.full) ++lr.lost;
      if (!c.full) empty_log(h, a);
      h.link[in].hold_down = false;
      uint64_t t0 = h.cycle;
      while (!h.link[in].core_up || !h.tx[in].credits_home()) {
        if (h.cycle - t0 > 4000) {
          error("port %d not back up 4,000 cycles after the link was let go", in);
          break;
        }
        a.step();
      }
    }
  }
  while (!lr.model.empty()) lr.take("entry after the link down latencies");
  lr.check_status("log emptied after the latency table");
  info("latency table: stray flit, credit overflow, timeout and link down, counter, log, lost "
       "and irq");
}

void test_csr_log_race(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.allow_log_loss = true;
  PinAxi a(h);
  LogRace lr(h, a);
  const int d_lo = -4;
  const int d_hi = 30;

  // cycles from a stray flit to irq, for the report
  a.put_ok(reg::kIrqEnable, 1);
  {
    Logged l = lr.next();
    queue_stray(h, l.port, l.vc);
    uint64_t sent_before = h.tx[l.port].flits_sent;
    uint64_t flit_at = 0;
    uint64_t irq_at = 0;
    for (int i = 0; i < 200 && !irq_at; ++i) {
      uint64_t c = h.cycle;
      a.step();
      if (!flit_at && h.tx[l.port].flits_sent != sent_before) flit_at = c;
      if (flit_at && h.irq()) irq_at = c;
    }
    if (irq_at != flit_at + 9)
      error("irq rose %lld cycles after a stray flit with IRQ_ENABLE bit 0, expected 9 "
            "(interface section 7.4)",
            (long long)(irq_at - flit_at));
    lr.model.push_back(l);
    lr.take("first entry");
  }
  a.put_ok(reg::kIrqEnable, 0);

  // log neither empty nor full: the pop takes the oldest, the new entry stays
  lr.fill_to(4);
  for (int d = d_lo; d <= d_hi; ++d) {
    uint32_t v = a.get_ok(reg::kErrlogData);
    check_entry(v, lr.model.front(), "oldest before the pop");
    Logged l = lr.next();
    uint64_t flit_at;
    auto op = lr.race(reg::kErrlogPop, h.rng.u32(), d, l, &flit_at);
    if (op->resp != reg::kOkay) error("pop answered %d", op->resp);
    h.log.push_back(reg::decode_log(v));
    lr.model.pop_front();
    lr.model.push_back(l);
    lr.check_status("pop beside a new entry, 4 entries");
  }
  info("pop and new entry with 4 entries: %d offsets, every entry kept in order",
       d_hi - d_lo + 1);

  // full log: the new entry is either kept or lost, never both or neither
  lr.fill_to(16);
  int kept = 0;
  int dropped = 0;
  std::string seen;
  for (int d = d_lo; d <= d_hi; ++d) {
    uint32_t v = a.get_ok(reg::kErrlogData);
    check_entry(v, lr.model.front(), "oldest before the pop");
    Logged l = lr.next();
    uint64_t flit_at;
    auto op = lr.race(reg::kErrlogPop, h.rng.u32(), d, l, &flit_at);
    if (op->resp != reg::kOkay) error("pop answered %d", op->resp);
    h.log.push_back(reg::decode_log(v));
    lr.model.pop_front();
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    bool keep = d < kLogCycles;
    uint32_t want = keep ? log_status(16, int(lr.lost)) : log_status(15, int(lr.lost) + 1);
    if (st != want)
      error("full log, pop %d cycles after the flit: ERRLOG_STATUS 0x%08x, expected 0x%08x "
            "(entry %s, interface section 7.4)",
            d, st, want, keep ? "kept" : "lost");
    if (st == log_status(16, int(lr.lost))) {
      lr.model.push_back(l);
      ++kept;
      seen += 'k';
    } else if (st == log_status(15, int(lr.lost) + 1)) {
      ++lr.lost;
      ++dropped;
      seen += 'l';
    }
    lr.fill_to(16);
  }
  info("pop and new entry with 16 entries, d %d to %d: %s (%d kept, %d lost)", d_lo, d_hi,
       seen.c_str(), kept, dropped);
  while (!lr.model.empty()) lr.take("entry after the full-log rounds");
  lr.check_status("log emptied");

  // empty log: a pop before the entry's log cycle changes nothing, one in
  // or after it removes the entry
  seen.clear();
  for (int d = d_lo; d <= d_hi; ++d) {
    Logged l = lr.next();
    uint64_t flit_at;
    auto op = lr.race(reg::kErrlogPop, h.rng.u32(), d, l, &flit_at);
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    bool keep = d < kLogCycles;
    uint32_t want = log_status(keep ? 1 : 0, int(lr.lost));
    if (op->resp != reg::kOkay || st != want)
      error("empty log, pop %d cycles after the flit: answered %d, ERRLOG_STATUS 0x%08x, "
            "expected OKAY and 0x%08x (interface section 7.4)",
            d, op->resp, st, want);
    if (st == log_status(1, int(lr.lost))) {
      lr.model.push_back(l);
      lr.take("entry after a pop of the empty log");
      seen += op->resp == reg::kOkay ? 'k' : 'K';
    } else if (st == log_status(0, int(lr.lost))) {
      // taken out by the pop without a read
      h.log.push_back({kStrayFlit, l.port, l.vc});
      seen += op->resp == reg::kOkay ? 'p' : 'P';
    } else {
      error("empty log, pop %d cycles after the flit: ERRLOG_STATUS 0x%08x", d, st);
    }
  }
  info("pop and new entry with the log empty, d %d to %d: %s (k kept, p popped, capital "
       "letters for SLVERR)",
       d_lo, d_hi, seen.c_str());

  // events of two ports in one cycle with room for one or for two
  for (int round = 0; round < 6; ++round) {
    int room = 1 + round % 2;
    lr.fill_to(size_t(16 - room));
    Logged l1 = lr.next();
    Logged l2 = lr.next();
    l1.port = round % P;
    l2.port = (round + 1 + round / 2) % P;
    if (l2.port == l1.port) l2.port = (l1.port + 1) % P;
    uint64_t s1 = h.tx[l1.port].flits_sent;
    uint64_t s2 = h.tx[l2.port].flits_sent;
    queue_stray(h, l1.port, l1.vc);
    queue_stray(h, l2.port, l2.vc);
    a.step();
    if (h.tx[l1.port].flits_sent == s1 || h.tx[l2.port].flits_sent == s2)
      error("the two stray flits did not leave in one cycle");
    settle_senders(h, a);
    uint32_t st = a.get_ok(reg::kErrlogStatus);
    uint32_t want = log_status(16, int(lr.lost) + 2 - room);
    if (st != want)
      error("two events in one cycle with room for %d: ERRLOG_STATUS 0x%08x, expected 0x%08x",
            room, st, want);
    lr.lost += uint32_t(2 - room);
    size_t old = lr.model.size();
    std::vector<uint32_t> got;
    while (lr.model.size() > 0) lr.take("entry before the pair");
    for (size_t i = old; i < 16; ++i) {
      uint32_t v = a.get_ok(reg::kErrlogData);
      reg::LogEntry e = reg::decode_log(v);
      bool one = e.port == l1.port && e.vc == l1.vc;
      bool two = e.port == l2.port && e.vc == l2.vc;
      if (!(v >> 31) || e.code != kStrayFlit || (!one && !two))
        error("entry 0x%08x is not one of the pair (ports %d and %d)", v, l1.port, l2.port);
      got.push_back(v);
      h.log.push_back(e);
      a.put_ok(reg::kErrlogPop, 0);
    }
    if (got.size() == 2 && got[0] == got[1]) error("the pair was logged twice as one entry");
  }
  info("events of two ports in one cycle: 6 rounds with room for one or two entries");

  // IRQ_STATUS clear against a new overflow, with ERRLOG_STATUS read in the
  // cycle of the clear. The clear takes the overflows that this read shows,
  // so the bit stays set exactly when the read misses the new one.
  lr.fill_to(16);
  seen.clear();
  for (int d = d_lo; d <= d_hi; ++d) {
    a.put_ok(reg::kIrqStatus, 2);
    uint32_t irq = a.get_ok(reg::kIrqStatus);
    if (irq != 1 && lr.lost > 0) error("IRQ_STATUS 0x%x after the clear, expected 1", irq);
    Logged l = lr.next();
    uint64_t flit_at;
    PinOpPtr beside;
    auto op = lr.race(reg::kIrqStatus, 2, d, l, &flit_at, &beside, reg::kErrlogStatus);
    if (op->resp != reg::kOkay) error("IRQ_STATUS write answered %d", op->resp);
    bool shown = beside->rdata == log_status(16, int(lr.lost) + 1);
    bool want_shown = d >= kLostCycles;
    ++lr.lost;
    lr.check_status("overflow beside an IRQ_STATUS clear");
    irq = a.get_ok(reg::kIrqStatus);
    bool set = (irq & 2) != 0;
    if (shown != want_shown || set != !want_shown)
      error("IRQ_STATUS clear %d cycles after the flit of an overflow: ERRLOG_STATUS beside it "
            "0x%08x, IRQ_STATUS after it 0x%x, expected the overflow %s and bit 1 %s "
            "(interface sections 7.2 and 7.4)",
            d, beside->rdata, irq, want_shown ? "shown" : "not shown",
            want_shown ? "clear" : "set");
    seen += set ? 's' : 'c';
  }
  info("IRQ_STATUS clear and overflow, d %d to %d: %s (s set, c clear)", d_lo, d_hi,
       seen.c_str());

  while (!lr.model.empty()) lr.take("entry before the latency table");
  event_latencies(h, a, lr);

  // the overflow bit stays set for the end checks
  lr.fill_to(16);
  Logged l = lr.next();
  queue_stray(h, l.port, l.vc);
  settle_senders(h, a);
  ++lr.lost;
  while (!lr.model.empty()) lr.take("last entries");
  lr.check_status("end");
  h.axi_manual = false;
  h.finish();
}

// ----------------------------------------------------------------------------
// Bank swap held by an ordered packet, table writes beside it
// ----------------------------------------------------------------------------
void test_csr_bank(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int in = 0;
  const int endpoint = 9;
  const int written = 13;
  const int refused = 21;
  int old_out = endpoint % P;
  int new_out = (old_out + 1) % P;
  h.cfg.bank[0].ep[endpoint].port = uint8_t(new_out);
  h.start();
  h.program_bank(0);

  // an ordered packet routed by bank 1 waits at its output
  h.rx[old_out].ready_fn = [](uint64_t) { return false; };
  Header hd = endpoint_head(h, in, endpoint, 0, 3);
  hd.ordered = 1;
  h.send(in, h.make_packet(hd, 0));
  PinAxi a(h);
  run_pins(a, 300);

  for (int p = 0; p < P; ++p) {
    uint32_t st = a.get_ok(reg::port_reg(p, reg::kPortStatus));
    if (((st >> 2) & 1) != 1) error("port %d PORT_STATUS 0x%x, expected bank 1 in use", p, st);
  }

  // The swap with BANK_CTRL read beside it, a table write to the old bank
  // right behind its response and an unordered head three cycles after it.
  // The write must be taken, the head routed by the new bank, and the read
  // after the response must show the new bank without done.
  const int early = 25;
  PortEntry early_entry = {uint8_t((early + 3) % P), true, true};
  a.put_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, early, 1));
  uint32_t before = a.get_ok(reg::kBankCtrl);
  if (before != (reg::kBankDone | 1)) error("BANK_CTRL 0x%x before the swap", before);
  int head_in = 1 % P;
  TxPacket probe = h.make_packet(endpoint_head(h, head_in, endpoint, 1, 0), 4);
  uint64_t t = h.cycle + 5;
  Meet m;
  m.w = a.write(reg::kBankCtrl, 0, t);
  m.r = a.read(reg::kBankCtrl, t);
  auto table = a.write(reg::kTblData, early_entry.encode(), t);
  auto next = a.read(reg::kBankCtrl, t + 3);
  flit_at(h, a, head_in, t + 3, [&] {
    h.cfg.selected = 0;
    h.send(head_in, std::move(probe));
  }, 0);
  check_meet(m, 0, before, "BANK_CTRL");
  if (table->accept_cycle() != m.w->resp_cycle + 1 || table->resp != reg::kOkay)
    error("table write to the old bank taken @%llu after the swap taken @%llu answered %d, "
          "expected OKAY in the cycle after the swap response @%llu (interface section 5.4)",
          (unsigned long long)table->accept_cycle(), (unsigned long long)m.w->accept_cycle(),
          table->resp, (unsigned long long)m.w->resp_cycle);
  else
    h.cfg.bank[1].ep[early] = early_entry;
  if (next->accept_cycle() <= m.w->resp_cycle || next->rdata != 0)
    error("BANK_CTRL read @%llu after the response @%llu returns 0x%x, expected bank 0 without "
          "done while an ordered packet of bank 1 waits",
          (unsigned long long)next->accept_cycle(), (unsigned long long)m.w->resp_cycle,
          next->rdata);
  for (int p = 0; p < P; ++p) {
    auto st = a.read(reg::port_reg(p, reg::kPortStatus));
    a.finish();
    if ((st->rdata >> 2) & 1)
      error("port %d PORT_STATUS 0x%x in a read taken %llu cycles after the swap, expected bank "
            "0 from 2 cycles on (interface section 5.4)",
            p, st->rdata, (unsigned long long)(st->accept_cycle() - m.w->accept_cycle()));
  }

  // done stays clear while the packet waits, and BANK_CTRL refuses writes
  for (int i = 0; i < 20; ++i) {
    uint32_t v = a.get_ok(reg::kBankCtrl);
    if (v != 0) error("BANK_CTRL 0x%x while the old ordered packet waits", v);
    run_pins(a, 10);
  }
  for (uint32_t sel : {1u, 0u}) {
    int r = a.put(reg::kBankCtrl, sel);
    if (r != reg::kSlverr) error("BANK_CTRL write of %u with done clear answered %d", sel, r);
    uint32_t v = a.get_ok(reg::kBankCtrl);
    if (v != 0) error("BANK_CTRL 0x%x after a refused write", v);
  }

  // the selected bank refuses table writes
  a.put_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, refused, 0));
  int r = a.put(reg::kTblData, PortEntry{uint8_t((refused + 1) % P), true, true}.encode());
  if (r != reg::kSlverr) error("table write to the selected bank answered %d", r);

  // once no input uses bank 1 it takes writes, although done is still clear
  uint64_t t0 = h.cycle;
  while (true) {
    bool all = true;
    for (int p = 0; p < P; ++p)
      if ((a.get_ok(reg::port_reg(p, reg::kPortStatus)) >> 2) & 1) all = false;
    if (all) break;
    if (h.cycle - t0 > 2000) {
      error("inputs still use bank 1 2,000 cycles after the swap");
      break;
    }
  }
  if (a.get_ok(reg::kBankCtrl) != 0) error("BANK_CTRL done set with the ordered packet held");
  PortEntry ne = {uint8_t((written + 2) % P), true, true};
  a.put_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, written, 1));
  r = a.put(reg::kTblData, ne.encode());
  info("table write to bank 1, used by no input, done clear: %s",
       r == reg::kOkay ? "OKAY" : "SLVERR");
  if (r != reg::kOkay)
    error("table write to bank 1 answered %d with every input on bank 0 (PORT_STATUS bit 2)",
          r);
  else
    h.cfg.bank[1].ep[written] = ne;

  // release: the packet leaves, done rises, and bank 0 routes as written
  uint64_t held_until = h.cycle;
  h.rx[old_out].ready_fn = nullptr;
  t0 = h.cycle;
  uint32_t v;
  while ((v = a.get_ok(reg::kBankCtrl)) != reg::kBankDone)
    if (h.cycle - t0 > 2000) {
      error("BANK_CTRL 0x%x 2,000 cycles after the release", v);
      break;
    }
  info("done %llu cycles after out_ready was released",
       (unsigned long long)(h.cycle - held_until));

  // selecting the selected bank with done set changes nothing
  auto w = a.write(reg::kBankCtrl, 0, h.cycle + 1);
  auto rd = a.read(reg::kBankCtrl, h.cycle + 1);
  a.finish();
  auto after = a.read(reg::kBankCtrl, w->resp_cycle + 1);
  a.finish();
  if (w->resp != reg::kOkay)
    error("BANK_CTRL write of the selected bank with done set answered %d, expected OKAY "
          "(interface section 5.4)",
          w->resp);
  if (rd->rdata != reg::kBankDone || after->rdata != reg::kBankDone)
    error("BANK_CTRL reads 0x%x and 0x%x around a write of the selected bank, expected 0x%x",
          rd->rdata, after->rdata, reg::kBankDone);

  for (int i = 0; i < P; ++i) {
    h.send(i, h.make_packet(endpoint_head(h, i, endpoint, 0, 1), 0));
    h.send(i, h.make_packet(endpoint_head(h, i, refused, 1, 0), 4));
  }
  h.axi_manual = false;
  h.drain();

  // back to bank 1, where the accepted write shows
  h.swap_bank(1);
  for (int i = 0; i < P; ++i) {
    h.send(i, h.make_packet(endpoint_head(h, i, early, 1, 1), 4));
    h.send(i, h.make_packet(endpoint_head(h, i, written, 0, 2), 0));
    h.send(i, h.make_packet(endpoint_head(h, i, endpoint, 1, 0), 4));
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// PORT_CREDIT accepted in the cycle before link-up
// ----------------------------------------------------------------------------
void test_csr_link_credit(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  {
    PinAxi a(h);
    link_credit(h, a, 0, 1, 9, true, 0);
    link_credit(h, a, 1 % h.P, 1, 12, true, -1);
  }
  for (int i = 0; i < h.P; ++i)
    for (int k = 0; k < 4; ++k) h.send(i, eject_packet(h, i, (i + k) % h.P, k & 1, 2 * k));
  h.finish();
}

// ----------------------------------------------------------------------------
// Burst of error events on one port
// ----------------------------------------------------------------------------
// Twenty one-flit heads with length 1 and in_err in twenty cycles give a
// LEN_SHORT and a LINK_ERR each. Every event must be counted, and either
// logged or counted lost.
void test_csr_burst(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.allow_log_loss = true;
  const int in = 0;
  const int out = 1 % h.P;
  const int heads = 20;
  PinAxi a(h);
  uint32_t errors0 = a.get_ok(reg::port_reg(in, reg::kCntErrors));
  uint32_t st0 = a.get_ok(reg::kErrlogStatus);
  if (st0 != 0) error("ERRLOG_STATUS 0x%08x before the burst, expected 0", st0);

  for (int k = 0; k < heads; ++k) {
    TxPacket p = eject_packet(h, in, out, k & 1, 1);
    p.flits.resize(1);
    p.flits[0].tail = true;
    p.flits[0].err = true;
    h.send(in, std::move(p));
  }
  std::vector<uint64_t> cycles;
  uint64_t sent = h.tx[in].flits_sent;
  for (int i = 0; i < 400; ++i) {
    uint64_t c = h.cycle;
    a.step();
    if (h.tx[in].flits_sent != sent) cycles.push_back(c);
    sent = h.tx[in].flits_sent;
  }
  if (cycles.size() != size_t(heads) || cycles.back() - cycles.front() != uint64_t(heads - 1))
    error("testbench: %zu heads sent from @%llu to @%llu, expected %d in a row", cycles.size(),
          (unsigned long long)(cycles.empty() ? 0 : cycles.front()),
          (unsigned long long)(cycles.empty() ? 0 : cycles.back()), heads);

  uint32_t errors = a.get_ok(reg::port_reg(in, reg::kCntErrors)) - errors0;
  uint32_t st = a.get_ok(reg::kErrlogStatus);
  uint32_t logged = entries(st);
  uint32_t lost = lost_of(st);
  if (errors != uint32_t(2 * heads) || logged + lost != uint32_t(2 * heads))
    error("burst of %d one-flit heads with length 1 and in_err: CNT_ERRORS rose by %u, log "
          "holds %u entries with %u lost, expected CNT_ERRORS %d and entries plus lost %d "
          "(interface sections 7.3 and 7.4)",
          heads, errors, logged, lost, 2 * heads, 2 * heads);
  int link_err = 0;
  int len_short = 0;
  for (uint32_t i = 0; i < logged; ++i) {
    uint32_t v = a.get_ok(reg::kErrlogData);
    reg::LogEntry e = reg::decode_log(v);
    if (e.port != in || (e.code != kLinkErr && e.code != kLenShort))
      error("burst entry 0x%08x, expected LINK_ERR or LEN_SHORT of port %d", v, in);
    link_err += e.code == kLinkErr;
    len_short += e.code == kLenShort;
    h.log.push_back(e);
    a.put_ok(reg::kErrlogPop, 0);
  }
  info("burst of %d heads: CNT_ERRORS %u, %u entries (%d LINK_ERR, %d LEN_SHORT), %u lost",
       heads, errors, logged, link_err, len_short, lost);
  h.axi_manual = false;
  h.finish();
}

// ----------------------------------------------------------------------------
// PORT_CREDIT written around link-up
// ----------------------------------------------------------------------------
// Port 0 goes down and a PORT_CREDIT write with a new R is accepted 2 or 1
// cycles before, or in, the cycle in which link_up is first seen high. The
// first two must be answered OKAY and advertised at that link-up, the last
// refused and the old value advertised. The sending neighbor fails on any
// reserve credit above the R that it expects.
void test_credit_edge(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  const int p = 0;
  const int shared = 384;
  int in_force = 16;
  const int offsets[] = {-2, -1, 0};
  const int reserves[] = {10, 9, 12};

  for (int k = 0; k < 3; ++k) {
    int off = offsets[k];
    int reserve = reserves[k];
    uint16_t addr = reg::port_reg(p, reg::kPortCredit);
    {
      PinAxi a(h);
      settle_senders(h, a);
      uint64_t until = h.cycle + 30;
      uint64_t up_at = until + uint64_t(h.link[p].train) - 1;
      h.link[p].down_until = until;
      while (h.cycle + 1 < up_at + uint64_t(off)) a.step();
      uint64_t at = up_at + uint64_t(off);
      auto w = a.write(addr, reg::port_credit(reserve, shared), at);
      int want = off < 0 ? reg::kOkay : reg::kSlverr;
      if (off < 0) in_force = reserve;
      h.tx[p].next_reserve = in_force;
      h.tx[p].next_shared = shared;
      a.finish();
      if (h.link[p].up_since != up_at)
        error("testbench: port %d came up at %llu, planned %llu", p,
              (unsigned long long)h.link[p].up_since, (unsigned long long)up_at);
      if (w->accept_cycle() != at)
        error("testbench: PORT_CREDIT write accepted at %llu, planned %llu",
              (unsigned long long)w->accept_cycle(), (unsigned long long)at);
      if (w->resp != want)
        error("PORT_CREDIT write %d cycles from link-up answered %d, expected %d", off, w->resp,
              want);
      uint32_t got = a.get_ok(addr);
      if (got != reg::port_credit(in_force, shared))
        error("PORT_CREDIT reads 0x%08x after a write %d cycles from link-up", got, off);
    }
    h.wait_links_up();
    if (!h.tx[p].credits_home() || h.tx[p].credit(0) != in_force)
      error("write %d cycles from link-up: vc 0 reserve advertised %d, R in force %d", off,
            h.tx[p].credit(0), in_force);
    info("write %d cycles from link-up: %s, vc 0 reserve advertised %d", off,
         off < 0 ? "taken" : "refused", h.tx[p].credit(0));

    // the pools are checked against the same values
    TrafficOpts o;
    o.packets_per_port = 40;
    random_traffic(h, o);
    h.drain();
    h.read_log();
  }
  h.finish();
}

// ----------------------------------------------------------------------------
// Two intake events per cycle on one port
// ----------------------------------------------------------------------------
// Twenty one-flit heads with length 1 and in_err raise LEN_SHORT and
// LINK_ERR each. CNT_ERRORS must count all 40, and the log must keep 16 and
// count the other 24 lost.
void test_event_burst(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();
  h.allow_log_loss = true;
  const int p = 0;
  const int heads = 20;
  h.tx[p].gap = 0.0;
  for (int k = 0; k < heads; ++k) {
    TxPacket t = eject_packet(h, p, (p + 1) % h.P, 0, 1);
    t.flits.resize(1);
    t.flits.back().tail = true;
    t.flits.back().err = true;
    h.send(p, std::move(t));
  }
  h.drain();
  uint32_t errors = h.read_ok(reg::port_reg(p, reg::kCntErrors));
  uint32_t st = h.read_ok(reg::kErrlogStatus);
  int entries = int(st & 0xff);
  int lost = int(st >> 16);
  if (errors != uint32_t(2 * heads) || entries + lost != 2 * heads || entries != 16)
    error("event burst: CNT_ERRORS %u, log %d entries and %d lost, expected 40, 16 and 24",
          errors, entries, lost);
  info("event burst: CNT_ERRORS %u, log %d entries, %d lost", errors, entries, lost);
  h.read_log();
  h.finish();
}

// ----------------------------------------------------------------------------
// Core reset with register accesses half done
// ----------------------------------------------------------------------------
// Each round leaves one access state open on the pins when rst_n falls,
// under traffic and while a bank swap waits for an ordered packet held by
// out_ready. Round 0 has a write address taken without its data, round 1
// write data taken without its address, round 2 a write response held by
// bready, and every round a read response held by rready. Through the reset
// every valid and response ready is held high. The first cycle after the
// reset then carries a new write and read, which must be taken in that
// cycle and answered at A + 2 and R + 3 (interface sections 7.1 and 9),
// with nothing of the access cut off by the reset carried out.
struct ResetRound {
  uint16_t waddr;
  uint32_t wdata;
  uint64_t data_delay;
  uint16_t raddr;
  uint32_t rwant;
};

static void open_access(Harness& h, int round) {
  PinAxi a(h);
  uint64_t t = h.cycle;
  PinOpPtr w = a.write(round == 2 ? reg::kGntCap : reg::kRxTimeout, 0x2aa + uint32_t(round), t);
  if (round == 0) w->data_at = ~0ULL;
  if (round == 1) w->addr_at = ~0ULL;
  if (round == 2) w->resp_at = ~0ULL;
  PinOpPtr r = a.read(reg::kBankCtrl, t);
  r->resp_at = ~0ULL;
  for (int i = 0; i < 40; ++i) {
    bool open = round == 0 ? w->addr_ok : (round == 1 ? w->data_ok : w->accepted());
    if (open && r->addr_ok && i >= 8) break;
    a.step();
  }
  bool want_addr = round != 1;
  bool want_data = round != 0;
  if (w->addr_ok != want_addr || w->data_ok != want_data || !r->addr_ok)
    error("round %d: before the reset, write address %d data %d and read address %d taken, "
          "expected %d, %d and 1",
          round, w->addr_ok, w->data_ok, r->addr_ok, want_addr, want_data);
  info("round %d: reset with write address %d and data %d taken, %s, read response held",
       round, w->addr_ok, w->data_ok, round == 2 ? "write response held" : "no response due");
}

void test_reset_axi(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int in = 0;
  const int held_out = 1 % P;
  const int endpoint = 5;
  h.cfg.bank[0].ep[endpoint].port = uint8_t(held_out);
  h.cfg.bank[1].ep[endpoint].port = uint8_t(held_out);
  h.start();

  TrafficOpts o = endless_traffic(4);
  for (int p = 0; p < P; ++p)
    if (p != held_out) o.outputs.push_back(p);
  TrafficGen gen(h, o);
  bool running = false;
  bool watch = false;
  int reset_cycles = 0;
  h.hooks.push_back([&] {
    if (running) gen.tick();
    if (!watch || h.rst_n) return;
    const AxiSense& s = h.axi_seen();
    if (s.awready || s.wready || s.arready || s.bvalid || s.rvalid)
      error("reset cycle %d: awready %d wready %d arready %d bvalid %d rvalid %d, expected all "
            "low (interface section 9)",
            reset_cycles, s.awready, s.wready, s.arready, s.bvalid, s.rvalid);
    ++reset_cycles;
  });

  const ResetRound rounds[] = {
      {reg::kGntCap, 0x40, 0, reg::kRxTimeout, 0x400},
      {reg::kRxTimeout, 0x321, 4, reg::kBankCtrl, 0x100},
      {reg::kBankCtrl, 1, 0, reg::kBankCtrl, 0x100},
  };
  for (int round = 0; round < 3; ++round) {
    const ResetRound& rr = rounds[round];

    // traffic, and a swap held open by an ordered packet at a stalled output
    running = true;
    h.run(300);
    int nb = 1 - h.cfg.selected;
    h.program_bank(nb);
    h.rx[held_out].ready_fn = [](uint64_t) { return false; };
    Header hd = endpoint_head(h, in, endpoint, 0, 4);
    hd.ordered = 1;
    h.send(in, h.make_packet(hd, 0));
    h.run(200);
    h.write_ok(reg::kRxTimeout, 0x700 + uint32_t(round));
    h.write_ok(reg::kGntCap, 0x44 + uint32_t(round));
    h.sb.set_swap_window(true);
    h.write_ok(reg::kBankCtrl, uint32_t(nb));
    h.cfg.selected = nb;
    h.run(20);
    uint32_t bank = h.read_ok(reg::kBankCtrl);
    if (bank != uint32_t(nb))
      error("round %d: BANK_CTRL 0x%x with the ordered packet held, expected 0x%x", round, bank,
            nb);

    // the access state, then the reset with every valid and ready held high
    open_access(h, round);
    running = false;
    h.axi_manual = true;
    AxiDrive hold;
    hold.awvalid = true;
    hold.awaddr = reg::kRxTimeout;
    hold.wvalid = true;
    hold.wdata = 0x5a5;
    hold.wstrb = 0xf;
    hold.arvalid = true;
    hold.araddr = reg::kGntCap;
    hold.bready = true;
    hold.rready = true;
    h.axi_pins = hold;
    watch = true;
    reset_cycles = 0;
    h.reset(8);
    watch = false;
    h.rx[held_out].ready_fn = nullptr;
    h.sb.set_swap_window(false);

    // first cycle after the reset
    {
      PinAxi a(h);
      uint64_t t = h.cycle;
      PinOpPtr w = a.write(rr.waddr, rr.wdata, t);
      w->data_at = t + rr.data_delay;
      PinOpPtr r = a.read(rr.raddr, t);
      a.finish();
      uint64_t taken = t + rr.data_delay;
      if (!w->addr_ok || w->addr_cycle != t || w->accept_cycle() != taken)
        error("round %d: write to 0x%04x after the reset, address taken @%llu and write taken "
              "@%llu, expected @%llu and @%llu",
              round, rr.waddr, (unsigned long long)w->addr_cycle,
              (unsigned long long)w->accept_cycle(), (unsigned long long)t,
              (unsigned long long)taken);
      if (w->resp != reg::kOkay || w->resp_cycle != taken + 2)
        error("round %d: write to 0x%04x answered %d @%llu, expected OKAY @%llu (interface "
              "section 7.1)",
              round, rr.waddr, w->resp, (unsigned long long)w->resp_cycle,
              (unsigned long long)(taken + 2));
      if (!r->addr_ok || r->addr_cycle != t)
        error("round %d: read of 0x%04x in the first cycle after the reset taken @%llu", round,
              rr.raddr, (unsigned long long)r->addr_cycle);
      if (r->resp != reg::kOkay || r->resp_cycle != t + 3 || r->rdata != rr.rwant)
        error("round %d: read of 0x%04x answered %d @%llu with 0x%08x, expected OKAY @%llu "
              "with the reset value 0x%08x",
              round, rr.raddr, r->resp, (unsigned long long)r->resp_cycle, r->rdata,
              (unsigned long long)(t + 3), rr.rwant);

      // nothing of the cut access was carried out
      struct {
        uint16_t addr;
        uint32_t want;
        const char* name;
      } after[] = {
          {reg::kRxTimeout, rr.waddr == reg::kRxTimeout ? rr.wdata : 0x400u, "RX_TIMEOUT"},
          {reg::kGntCap, rr.waddr == reg::kGntCap ? rr.wdata : 0x36u, "GNT_CAP"},
      };
      for (auto& x : after) {
        uint32_t v = a.get_ok(x.addr);
        if (v != x.want)
          error("round %d: %s reads 0x%x after the reset, expected 0x%x", round, x.name, v,
                x.want);
      }
      if (rr.waddr == reg::kBankCtrl) {
        h.cfg.selected = 1;
        uint32_t v = 0;
        for (int i = 0; i < 20 && !(v & reg::kBankDone); ++i) v = a.get_ok(reg::kBankCtrl);
        if (v != (reg::kBankDone | 1))
          error("round %d: BANK_CTRL 0x%x after the first-cycle swap, expected 0x%x", round, v,
                reg::kBankDone | 1);
      } else {
        uint32_t v = a.get_ok(reg::kBankCtrl);
        if (v != reg::kBankDone)
          error("round %d: BANK_CTRL 0x%x after the reset, expected 0x%x", round, v,
                reg::kBankDone);
      }
    }

    // tables are undefined after a reset, so both banks are written again
    h.program_switch();
    h.program_bank(1 - h.cfg.selected);
    h.swap_bank(1 - h.cfg.selected);
    h.program_bank(1 - h.cfg.selected);
    h.wait_links_up();
  }

  running = true;
  h.run(500);
  running = false;
  h.drain();
  probe_all_outputs(h);
  h.finish();
}

// ----------------------------------------------------------------------------
// One-cycle core reset under traffic
// ----------------------------------------------------------------------------
// Link_up of each port from the reset cycle Z on, as levels from Z to the
// cycle in which it is high for good. The first index from R = Z + 1 with
// link_up low is the cycle after which link_reset must fall.
struct LinkPlan {
  std::vector<int> levels;
  uint64_t low_at = 0;
  uint64_t up_at = 0;
};

// 0: low in R, up in R + 1. 1: low in Z and high in R, which the core must
// not sample, then low in R + 1 and up in R + 2. 2: high for a few cycles
// after the reset, then low. 3: low from Z on for a few cycles.
static LinkPlan link_plan(Harness& h, int shape, uint64_t z) {
  LinkPlan lp;
  std::vector<int>& v = lp.levels;
  switch (shape) {
    case 0:
      v = {h.rng.range(0, 1), 0};
      break;
    case 1:
      v = {0, 1, 0};
      break;
    case 2:
      v.assign(size_t(1 + h.rng.range(1, 6)), 1);
      v.insert(v.end(), size_t(h.rng.range(1, 8)), 0);
      break;
    default:
      v.assign(size_t(1 + h.rng.range(2, 10)), 0);
      break;
  }
  v.push_back(1);
  for (size_t i = 1; i < v.size(); ++i)
    if (!v[i]) {
      lp.low_at = z + i;
      break;
    }
  lp.up_at = z + v.size() - 1;
  return lp;
}

static Flit offered_flit(Harness& h, int port) {
  TxPacket p = eject_packet(h, port, h.rng.range(0, h.P - 1), h.rng.range(0, 1), 0);
  Flit f = p.flits[0];
  f.pool = h.rng.chance(0.5);
  return f;
}

// The core is reset for the single cycle Z under traffic, with irq high and
// a register access under way, and R = Z + 1 (interface sections 4.3 and 9).
// In Z every out_valid, out_cr_valid and AXI4-Lite ready and valid output
// must be low and every link_reset high, and irq must be low from R on. A
// write and a read raised in R must be taken in R. The read returns the reset
// value of a register written before the reset, and the write sets
// PORT_CREDIT of a port that is not yet up, to be used at its link-up
// (section 7.3). In round 0 the access is cut in the cycle after it is
// taken, in round 1 with both responses held, and in rounds 2 and 3 with
// only the write address or only the write data taken, which the write of R
// must not be paired with. Each port drives link_up in one of the shapes of
// link_plan and is offered a flit and a credit message in every cycle in
// which it is down. link_reset must fall the cycle after link_up is first
// seen low from R on, and every input must then advertise its pools as
// AdvertWatch checks, with R + 1 the earliest link-up. Traffic, the credit
// probe of every output and the end checks follow.
void test_reset_pulse(Harness& h) {
  int P = h.P;
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  h.start();

  TrafficOpts o = endless_traffic(4);
  TrafficGen gen(h, o);
  bool running = false;
  bool watch = false;
  uint64_t z = 0;
  std::vector<LinkPlan> plan(static_cast<size_t>(P));
  std::vector<std::unique_ptr<AdvertWatch>> adv(static_cast<size_t>(P));
  int irq_high = 0;
  std::vector<int> reset_wrong(size_t(P), 0);
  h.hooks.push_back([&] {
    if (running) gen.tick();
    if (!watch) return;
    uint64_t c = h.cycle;

    // offered while the port is down
    for (int p = 0; p < P; ++p) {
      if (c + 1 >= plan[size_t(p)].up_at) continue;
      h.tx[p].raw = offered_flit(h, p);
      h.rx[p].schedule({c + 1, h.rng.range(0, 7), h.rng.range(0, 1), h.rng.range(1, 15), false});
    }

    // reset cycle
    if (c == z) {
      for (int p = 0; p < P; ++p) {
        const PortSense& s = h.port_seen(p);
        if (s.out_valid != false)
          error("reset cycle: out_valid[%d] high, expected low (interface section 9)", p);
        if (s.cr_valid != false)
          error("reset cycle: out_cr_valid[%d] high, expected low (interface section 9)", p);
        if (s.link_reset != true)
          error("reset cycle: link_reset[%d] low, expected high (interface sections 4.3 and 9)",
                p);
      }
      const AxiSense& a = h.axi_seen();
      bool any = a.awready || a.wready || a.arready || a.bvalid || a.rvalid;
      if (any != false)
        error("reset cycle: awready %d wready %d arready %d bvalid %d rvalid %d, expected all "
              "low (interface section 9)",
              a.awready, a.wready, a.arready, a.bvalid, a.rvalid);
    }

    // after the reset
    if (c > z && h.irq() != false && !irq_high++)
      error("irq high in cycle R + %llu, expected low from R on (interface section 9)",
            (unsigned long long)(c - z - 1));
    for (int p = 0; p < P; ++p) {
      bool want = c <= plan[size_t(p)].low_at;
      if (h.port_seen(p).link_reset != want && !reset_wrong[size_t(p)]++)
        error("port %d: link_reset %s in cycle R + %lld, expected %s, with link_up first seen "
              "low from R on in R + %llu (interface section 4.3)",
              p, want ? "low" : "high", (long long)(c - z - 1), want ? "high" : "low",
              (unsigned long long)(plan[size_t(p)].low_at - z - 1));
      if (adv[size_t(p)]) adv[size_t(p)]->tick();
    }
  });

  const int rounds = 4;
  for (int round = 0; round < rounds; ++round) {
    // registers away from their reset values, irq raised by a bad head
    h.write_ok(reg::kGntCap, 0x50);
    h.write_ok(reg::kRxTimeout, 0x900);
    h.write_ok(reg::kAdaptBias, 0x31);
    h.write_ok(reg::kLfsrSeed, 0xbeef);
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblSwitch, 7, 0));
    TxPacket bad = eject_packet(h, 0, 1 % P, 1, 0);
    bad.vc = 0;
    h.send(0, std::move(bad));
    h.run_until([&] { return h.tx[0].idle(); }, 2000, "bad head sent");
    h.run(40);
    h.write_ok(reg::kIrqEnable, 1);
    h.run(4);
    if (!h.irq()) error("testbench: irq low before the reset with an entry in the log");

    // traffic, and an access under way
    running = true;
    h.run(600);
    {
      PinAxi a(h);
      uint64_t t = h.cycle;
      PinOpPtr w = a.write(reg::kGntCap, 0x77, t);
      PinOpPtr r = a.read(reg::kRxTimeout, t);
      w->resp_at = ~0ULL;
      r->resp_at = ~0ULL;
      if (round == 2) w->data_at = ~0ULL;
      if (round == 3) w->addr_at = ~0ULL;
      auto ready = [&] {
        if (round == 2) return w->addr_ok;
        if (round == 3) return w->data_ok;
        return w->accepted() && r->addr_ok;
      };
      while (!ready() && h.cycle < t + 40) a.step();
      if (round == 1) run_pins(a, 6);
      if (round >= 2) run_pins(a, h.rng.range(0, 3));
      const AxiSense& s = h.axi_seen();
      info("round %d: reset with write address %d, write data %d and read address %d taken, "
           "awready %d wready %d arready %d bvalid %d rvalid %d in the cycle before",
           round, w->addr_ok, w->data_ok, r->addr_ok, s.awready, s.wready, s.arready, s.bvalid,
           s.rvalid);
      if (!ready() || (round == 1 && !(s.bvalid && s.rvalid)))
        error("testbench: round %d access not in its planned state at the reset", round);
    }
    running = false;
    int busy = 0;
    for (int p = 0; p < P; ++p) busy += h.port_seen(p).out_valid;
    info("round %d: %d outputs with a flit on out_valid in the cycle before the reset", round,
         busy);

    // valids low and readies high in the reset
    h.axi_manual = true;
    h.axi_pins = AxiDrive();
    h.axi_pins.bready = true;
    h.axi_pins.rready = true;

    // link_up shapes, one of each where the ports allow
    const int credit_shape[rounds] = {0, 3, 1, 2};
    z = h.cycle;
    int first = h.rng.range(0, P - 1);
    int credit_port = -1;
    for (int p = 0; p < P; ++p) {
      int shape = (p - first + P) % P % 4;
      plan[size_t(p)] = link_plan(h, shape, z);
      if (shape == credit_shape[round]) credit_port = p;
      std::vector<int> levels = plan[size_t(p)].levels;
      h.link[p].pin = [levels, zc = z](uint64_t c) {
        return c >= zc && c - zc < levels.size() ? levels[size_t(c - zc)] : -1;
      };
      h.tx[p].raw = offered_flit(h, p);
      h.rx[p].schedule({z, h.rng.range(0, 7), h.rng.range(0, 1), h.rng.range(1, 15), false});
      info("round %d: port %d link_up shape %d, first low from R at R + %llu, up at R + %llu",
           round, p, shape, (unsigned long long)(plan[size_t(p)].low_at - z - 1),
           (unsigned long long)(plan[size_t(p)].up_at - z - 1));
    }
    if (credit_port < 0) credit_port = first;
    const int new_reserve = 20;
    const int new_shared = 320;
    for (int p = 0; p < P; ++p) {
      bool written = p == credit_port;
      adv[size_t(p)] = std::make_unique<AdvertWatch>(h, p, written ? new_reserve : 16,
                                                     written ? new_shared : 384);
    }
    irq_high = 0;
    std::fill(reset_wrong.begin(), reset_wrong.end(), 0);
    watch = true;
    h.reset(1);

    // write and read raised in R
    uint64_t r0 = h.cycle;
    for (int p = 0; p < P; ++p) h.tx[p].stop = true;
    h.tx[credit_port].next_reserve = new_reserve;
    h.tx[credit_port].next_shared = new_shared;
    {
      PinAxi a(h);
      uint16_t credit_reg = reg::port_reg(credit_port, reg::kPortCredit);
      PinOpPtr w = a.write(credit_reg, reg::port_credit(new_reserve, new_shared), r0);
      PinOpPtr r = a.read(reg::kGntCap, r0);
      a.finish();
      if (w->addr_cycle != r0 || w->data_cycle != r0 || !w->accepted())
        error("write raised in R: address taken in R + %lld and data in R + %lld, expected "
              "both in R (interface section 9)",
              (long long)(w->addr_cycle - r0), (long long)(w->data_cycle - r0));
      if (w->resp != reg::kOkay || w->resp_cycle != r0 + 2)
        error("write of PORT_CREDIT[%d] in R answered %d in R + %lld, expected OKAY in R + 2 "
              "(interface section 7.1)",
              credit_port, w->resp, (long long)(w->resp_cycle - r0));
      if (!r->addr_ok || r->addr_cycle != r0)
        error("read raised in R taken in R + %lld, expected in R (interface section 9)",
              (long long)(r->addr_cycle - r0));
      if (r->resp != reg::kOkay || r->resp_cycle != r0 + 3 || r->rdata != 0x36)
        error("read of GNT_CAP in R answered %d in R + %lld with 0x%x, expected OKAY in R + 3 "
              "with the reset value 0x36 (interface sections 7.1 and 9)",
              r->resp, (long long)(r->resp_cycle - r0), r->rdata);
    }
    h.axi_manual = false;

    // every input advertised, then the ports up and link_reset low
    h.run_until([&] {
      for (auto& w : adv)
        if (!w->ended()) return false;
      return true;
    }, 2000, "the advertisement of every input");
    watch = false;
    for (int p = 0; p < P; ++p) {
      if (h.link[p].up_since != plan[size_t(p)].up_at)
        error("testbench: port %d up at R + %lld, planned R + %llu", p,
              (long long)(h.link[p].up_since - r0),
              (unsigned long long)(plan[size_t(p)].up_at - r0));
      uint32_t st = h.read_ok(reg::port_reg(p, reg::kPortStatus)) & 3;
      if (st != 1)
        error("port %d: PORT_STATUS bits 1:0 read %u after the advertisement, expected 1 (up, "
              "link_reset low)",
              p, st);
      h.link[p].pin = nullptr;
      adv[size_t(p)].reset();
    }

    // every register at its reset value and no flit counted
    std::string when = "after the one-cycle reset of round " + std::to_string(round);
    check_reset_values(h, when.c_str());
    for (int p = 0; p < P; ++p) {
      uint32_t credit = h.read_ok(reg::port_reg(p, reg::kPortCredit));
      uint32_t want = p == credit_port ? reg::port_credit(new_reserve, new_shared) : 0x1800010;
      if (credit != want)
        error("round %d: PORT_CREDIT[%d] reads 0x%x after the one-cycle reset, expected 0x%x",
              round, p, credit, want);
      for (uint16_t off = reg::kCntFlitsIn; off <= reg::kCntRevised; off += 4) {
        uint32_t v = h.read_ok(reg::port_reg(p, off));
        if (v != 0)
          error("round %d: port %d counter at 0x%02x reads %u with no flit sent since the "
                "reset, expected 0",
                round, p, off, v);
      }
    }

    // tables are undefined after a reset
    reload_tables(h);
    for (int p = 0; p < P; ++p) h.tx[p].stop = false;
    running = true;
    h.run(1500);
    running = false;
    h.drain();
    h.read_log();
  }

  probe_all_outputs(h);
  h.finish();
}

// ----------------------------------------------------------------------------
// PORT_MASK against a head in the cycle the value is in force
// ----------------------------------------------------------------------------
// An ordered head from the endpoint input to group g, whose entry holds a
// local port0 and a global port1, is on the pins 2 or 3 cycles after a
// PORT_MASK write is accepted, so it must see the new mask (interface
// sections 5.2 and 7.2). With port0 masked it leaves on port1, and with the
// mask cleared again on port0. A head from a local input to an endpoint
// whose entry names the masked endpoint port must be dropped as unroutable.
void test_csr_mask(Harness& h) {
  int P = h.P;
  config_switch(h, {kEndpoint, kLocal, kGlobal, kLocal});
  set_neighbor_delays(h);
  h.start();
  h.sb.keep_delivered = true;
  const int source = 0;
  const int local_in = 1;
  const uint32_t group = 1;
  const int port0 = int(group) % P;
  const int port1 = int(group + 1) % P;
  const int endpoint = 4;
  const int endpoint_port = endpoint % P;
  auto a_ptr = std::make_unique<PinAxi>(h);
  PinAxi& a = *a_ptr;

  auto group_head = [&] {
    Header hd;
    hd.dst_group = group;
    hd.dst_switch = uint32_t(h.rng.range(0, 31));
    hd.dst_endpoint = uint32_t(h.rng.range(0, 63));
    hd = fill_source(h, hd, source);
    hd.cls = uint32_t(h.rng.range(0, 1));
    hd.length = uint32_t(h.rng.range(0, 8));
    hd.ordered = 1;
    return h.make_packet(hd, int(hd.cls) << 2);
  };
  auto left_on = [&](uint32_t id) {
    for (const Expect& e : h.sb.done_list)
      if (e.id == id) return e.rx_port;
    return -1;
  };

  int checked = 0;
  for (int k = 2; k <= 3; ++k) {
    for (int masked = 1; masked >= 0; --masked) {
      uint64_t mask = masked ? (1ULL << port0) | (1ULL << endpoint_port) : 0;
      settle_senders(h, a);
      uint32_t drops = a.get_ok(reg::port_reg(local_in, reg::kCntDrops));
      uint64_t t = h.cycle + 20;
      auto w = a.write(reg::kPortMaskLo, uint32_t(mask), t);
      h.cfg.mask = mask;

      // the group head at t + k, the endpoint head one cycle later
      TxPacket g = group_head();
      uint32_t id = g.id;
      TxPacket e = eject_packet(h, local_in, endpoint_port, 0, h.rng.range(0, 8));
      Header eh = Header::unpack(e.flits[0].header());
      eh.dst_endpoint = endpoint;
      TxPacket ep = h.make_packet(eh, 0);
      uint32_t eid = ep.id;
      flit_at(h, a, source, t + uint64_t(k), [&] { h.send(source, std::move(g)); }, 0);
      flit_at(h, a, local_in, t + uint64_t(k) + 1, [&] { h.send(local_in, std::move(ep)); },
              100);
      check_taken(w, t, "PORT_MASK_LO write");
      settle_senders(h, a);
      run_pins(a, 200);

      int want = masked ? port1 : port0;
      int port = left_on(id);
      if (port != want)
        error("head on the pins %d cycles after PORT_MASK_LO 0x%llx was taken left on out %d, "
              "expected out %d (interface sections 5.2 and 7.2)",
              k, (unsigned long long)mask, port, want);
      int eport = left_on(eid);
      uint32_t now = a.get_ok(reg::port_reg(local_in, reg::kCntDrops));
      if (masked && (eport >= 0 || now != drops + 1))
        error("head to masked endpoint port %d %d cycles after the write left on out %d with "
              "CNT_DROPS of input %d at %u, expected a drop as unroutable and %u",
              endpoint_port, k + 1, eport, local_in, now, drops + 1);
      if (!masked && eport != endpoint_port)
        error("head to endpoint port %d %d cycles after the mask was cleared left on out %d",
              endpoint_port, k + 1, eport);
      checked += 2;
    }
  }
  info("%d heads routed under the mask in force", checked);
  a_ptr.reset();
  h.finish();
}

}  // namespace tb
