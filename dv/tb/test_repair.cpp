// ============================================================================
// test_repair.cpp : PORT_CREDIT refusal, slot release, held-head timeout
// ============================================================================
#include <algorithm>
#include <array>
#include <memory>
#include <string>
#include <vector>

#include "test_lib.h"

namespace tb {

// ----------------------------------------------------------------------------
// Accesses taken in the cycle they are raised
// ----------------------------------------------------------------------------
class PromptAxi {
 public:
  explicit PromptAxi(Harness& h) : h_(h), delay_(h.axi.delay), order_(h.axi.order) {
    h_.axi.delay = 0.0;
    h_.axi.order = 0;
  }
  ~PromptAxi() {
    h_.axi.delay = delay_;
    h_.axi.order = order_;
  }

 private:
  Harness& h_;
  double delay_;
  int order_;
};

static std::shared_ptr<AxiOp> read_at(Harness& h, uint16_t addr, uint64_t at) {
  if (h.cycle > at)
    error("testbench: read of 0x%04x planned for @%llu, already @%llu", addr,
          (unsigned long long)at, (unsigned long long)h.cycle);
  while (h.cycle < at) h.step();
  PromptAxi prompt(h);
  auto op = h.axi.read(addr);
  h.run_until([&] { return op->done; }, 200, "the read");
  if (!op->addr_ok || op->accepted != at)
    error("testbench: read of 0x%04x raised @%llu taken @%llu", addr, (unsigned long long)at,
          (unsigned long long)op->accepted);
  return op;
}

// PORT_CREDIT write and PORT_STATUS read of one port, raised together
struct CreditStatus {
  std::shared_ptr<AxiOp> write;
  std::shared_ptr<AxiOp> read;

  bool together() const { return write->accepted == read->accepted; }
  bool buffered() const { return (read->rdata & reg::kStatusBuffered) != 0; }
  bool up() const { return (read->rdata & reg::kStatusUp) != 0; }
};

static CreditStatus credit_with_status(Harness& h, int port, uint32_t value) {
  PromptAxi prompt(h);
  CreditStatus x;
  x.write = h.axi.write(reg::port_reg(port, reg::kPortCredit), value);
  x.read = h.axi.read(reg::port_reg(port, reg::kPortStatus));
  h.run_until([&] { return x.write->done && x.read->done; }, 200,
              "PORT_CREDIT write beside a PORT_STATUS read");
  if (x.read->resp != reg::kOkay)
    error("port %d PORT_STATUS read answered %d", port, x.read->resp);
  return x;
}

// A refusal follows from bit 0 or bit 3 of a read taken in the same cycle.
static bool agrees(const CreditStatus& x) {
  bool refused = x.write->resp == reg::kSlverr;
  return refused == (x.up() || x.buffered());
}

// ----------------------------------------------------------------------------
// Traffic of one input toward one endpoint output
// ----------------------------------------------------------------------------
static TxPacket eject_on(Harness& h, int in, int out, int vc, int length) {
  TxPacket p = eject_packet(h, in, out, vc >> 2, length);
  p.vc = vc;
  return p;
}

// Output held at zero credits: its link retrains and its neighbor keeps
// back the advertisement until advertise_now.
static void hold_output(Harness& h, int out) {
  h.rx[out].advertise = false;
  h.link[out].down_until = h.cycle + 10;
  h.run_until([&] { return !h.link[out].core_up; }, 100, "the output down");
  h.run_until([&] { return h.link[out].core_up; }, 200, "the output up");
  h.wait_links_up();
}

// Fills every slot of the input: each reserve with packets of up to 8 flits,
// then the shared pool with 8-flit packets spread over the VCs. The sender
// charges a reserve while it holds enough credits, so the split is exact.
static int fill_input(Harness& h, int in, int out, int reserve, int shared) {
  Sender& s = h.tx[in];
  if (!s.credits_home()) error("in %d: credits not home before the fill", in);
  uint64_t before = s.flits_sent;
  uint64_t taken = h.rx[out].flits_received;
  int flits = 0;
  for (int v = 0; v < kNumVcs; ++v)
    for (int left = reserve; left > 0;) {
      int n = std::min(8, left);
      h.send(in, eject_on(h, in, out, v, n - 1));
      left -= n;
      flits += n;
    }
  int k = 0;
  for (int left = shared; left > 0; ++k) {
    int n = std::min(8, left);
    h.send(in, eject_on(h, in, out, k % kNumVcs, n - 1));
    left -= n;
    flits += n;
  }
  h.run_until([&] { return s.idle(); }, 4000, "the fill sent");
  h.run(100);

  int left = s.credit_shared();
  for (int v = 0; v < kNumVcs; ++v) left += s.credit(v);
  if (s.flits_sent - before != uint64_t(kIbufFlits) || left != 0)
    error("fill of in %d: %llu flits sent with %d credits left, expected %d and none", in,
          (unsigned long long)(s.flits_sent - before), left, kIbufFlits);
  if (h.rx[out].flits_received != taken) error("fill: out %d took flits with no credits", out);
  info("in %d holds %d flits, R %d and S %d", in, flits, reserve, shared);
  return flits;
}

// ----------------------------------------------------------------------------
// Neighbor credits against the flits still buffered
// ----------------------------------------------------------------------------
// Every flit of the input goes to one output, and a packet leaves the buffer
// only under a charge of that output's credits, so no more flits than the
// output has been given can have left. The rest are still buffered, and the
// neighbor's credits on a pool plus those flits must stay within the pool.
class BufferedBound {
 public:
  BufferedBound(Harness& h, int in, int out, int reserve, int shared)
      : h_(h), in_(in), out_(out), reserve_(reserve), shared_(shared) {}

  // Taken at the link fall with every sent flit buffered.
  void arm() {
    const Sender& s = h_.tx[in_];
    for (int v = 0; v < kNumVcs; ++v) old_[size_t(v)] = reserve_ - s.credit(v);
    old_[kNumVcs] = shared_ - s.credit_shared();
    charged_.fill(0);
    reported_.fill(false);
    armed_ = true;
  }
  void disarm() { armed_ = false; }
  void charge(const TxPacket& p) {
    if (!armed_) return;
    size_t pool = p.flits[0].pool ? kNumVcs : size_t(p.vc);
    charged_[pool] += int64_t(p.flits.size());
  }

  void tick() {
    if (!armed_ || !h_.link[in_].core_up) return;
    const Sender& s = h_.tx[in_];
    const Receiver& r = h_.rx[out_];
    int64_t left_max = r.given_shared();
    for (int v = 0; v < kNumVcs; ++v) left_max += r.given(v);
    for (size_t pool = 0; pool <= kNumVcs; ++pool) {
      bool shared = pool == kNumVcs;
      int allocation = shared ? shared_ : reserve_;
      int held = shared ? s.credit_shared() : s.credit(int(pool));
      int64_t buffered = std::max<int64_t>(0, old_[pool] + charged_[pool] - left_max);
      if (held + buffered <= allocation || reported_[pool]) continue;
      reported_[pool] = true;
      std::string name = shared ? "shared pool" : "vc " + std::to_string(pool) + " reserve";
      error("in %d %s: neighbor holds %d credits with at least %lld flits buffered, "
            "allocation %d (interface section 4.1)",
            in_, name.c_str(), held, (long long)buffered, allocation);
    }
  }

 private:
  Harness& h_;
  int in_;
  int out_;
  int reserve_;
  int shared_;
  bool armed_ = false;
  std::array<int64_t, kNumVcs + 1> old_{};
  std::array<int64_t, kNumVcs + 1> charged_{};
  std::array<bool, kNumVcs + 1> reported_{};
};

// ----------------------------------------------------------------------------
// PORT_CREDIT written while the input buffer holds flits
// ----------------------------------------------------------------------------
// Local input 1 fills its 512 slots at R 16 and S 384 toward endpoint
// output 0, whose neighbor gives no credits. Five cycles after link_up[1]
// falls, PORT_CREDIT is written with R 11 and S 424 beside a PORT_STATUS
// read, and must be refused with bit 3 set. At the next link-up every pool
// is full, so nothing may be advertised. Output 0 then gets credits, more
// packets follow within the credits, and every packet must leave once with
// no pool overflow. With the buffer empty the same write is taken and
// advertised at the next link-up, and the input fills at the new allocation.
// Last, the buffer drains while the port is down and PORT_CREDIT writes are
// raised with PORT_STATUS reads until bit 3 has fallen. Every pair taken in
// one cycle must agree on bit 3, and both outcomes must be seen.
void test_credit_buffered(Harness& h) {
  config_switch(h, {kEndpoint, kLocal});
  set_neighbor_delays(h);
  const int in = 1;
  const int out = 0;
  const uint16_t credit_reg = reg::port_reg(in, reg::kPortCredit);
  const uint16_t status_reg = reg::port_reg(in, reg::kPortStatus);
  const uint32_t old_credit = reg::port_credit(16, 384);
  const uint32_t new_credit = reg::port_credit(11, 424);
  Sender& src = h.tx[in];
  Receiver& sink = h.rx[out];

  // A small allocation at output 0 lets few flits of the input leave the
  // buffer ahead of their credits, which keeps the buffered bound tight.
  sink.reserve = 9;
  sink.shared = 0;
  sink.advertise = false;
  h.start();
  h.watchdog = 100000;

  BufferedBound bound(h, in, out, 16, 384);
  std::unique_ptr<AdvertWatch> adv;
  h.hooks.push_back([&] {
    bound.tick();
    if (adv) adv->tick();
  });
  src.on_head = [&](const TxPacket& p) { bound.charge(p); };

  // fill at the reset allocation
  fill_input(h, in, out, 16, 384);
  uint32_t st = h.read_ok(status_reg);
  if (!(st & reg::kStatusUp) || !(st & reg::kStatusBuffered))
    error("port %d PORT_STATUS 0x%x with 512 flits buffered, expected up and bit 3 set "
          "(interface section 7.3)",
          in, st);

  // refused five cycles after the fall
  bound.arm();
  h.link[in].hold_down = true;
  h.run_until([&] { return !h.link[in].core_up; }, 100, "input down");
  uint64_t fall = h.link[in].down_since;
  while (h.cycle < fall + 5) h.step();
  CreditStatus first = credit_with_status(h, in, new_credit);
  if (!first.together() || first.write->accepted != fall + 5)
    error("testbench: PORT_CREDIT write taken @%llu and PORT_STATUS read @%llu, planned @%llu",
          (unsigned long long)first.write->accepted, (unsigned long long)first.read->accepted,
          (unsigned long long)(fall + 5));
  if (first.write->resp != reg::kSlverr)
    error("port %d PORT_CREDIT R 11 S 424 written 5 cycles after the link fall with 512 flits "
          "buffered answered %d, expected SLVERR (interface section 7.3)",
          in, first.write->resp);
  if (first.up() || !first.buffered())
    error("port %d PORT_STATUS 0x%x beside the write, expected down with bit 3 set (interface "
          "section 7.3)",
          in, first.read->rdata);
  uint32_t credit = h.read_ok(credit_reg);
  if (credit != old_credit)
    error("port %d PORT_CREDIT reads 0x%08x after the refused write, expected 0x%08x", in,
          credit, old_credit);

  // nothing free to advertise
  h.link[in].hold_down = false;
  h.run_until([&] { return h.link[in].core_up; }, 200, "input up");
  uint64_t up_at = h.link[in].up_since;
  h.run(100);
  int advertised = src.credit_shared();
  for (int v = 0; v < kNumVcs; ++v) advertised += src.credit(v);
  if (advertised != 0)
    error("in %d: %d credits advertised in the 100 cycles after link-up with every slot "
          "buffered, expected none (interface section 4.1)",
          in, advertised);
  st = h.read_ok(status_reg);
  if (!(st & reg::kStatusUp) || !(st & reg::kStatusBuffered))
    error("port %d PORT_STATUS 0x%x after link-up with the buffer full, expected up and bit 3 "
          "set",
          in, st);
  info("in %d up @%llu with every slot buffered", in, (unsigned long long)up_at);

  // output 0 takes the old packets, new ones follow within the credits
  uint64_t delivered = h.sb.delivered;
  uint64_t injected = h.sb.injected;
  sink.advertise = true;
  sink.advertise_now();
  for (int k = 0; k < 60; ++k)
    h.send(in, eject_on(h, in, out, h.rng.range(0, kNumVcs - 1), h.rng.range(0, 8)));
  h.drain();
  h.read_log();
  bound.disarm();
  uint64_t sent = h.sb.injected - injected + 64;
  if (h.sb.delivered - delivered != sent)
    error("in %d: %llu packets delivered after the link-up, expected %llu", in,
          (unsigned long long)(h.sb.delivered - delivered), (unsigned long long)sent);
  int overflows = 0;
  for (const reg::LogEntry& e : h.log) overflows += e.code == kPoolOvf;
  if (overflows)
    error("%d POOL_OVF entries after the refused PORT_CREDIT write, expected none", overflows);

  // taken with the buffer empty
  st = h.read_ok(status_reg);
  if (!(st & reg::kStatusUp) || (st & reg::kStatusBuffered))
    error("port %d PORT_STATUS 0x%x with the buffer drained, expected up and bit 3 clear", in,
          st);
  hold_output(h, out);
  h.link[in].hold_down = true;
  h.run_until([&] { return !h.link[in].core_up; }, 100, "input down");
  h.run(5);
  CreditStatus taken = credit_with_status(h, in, new_credit);
  if (taken.write->resp != reg::kOkay || taken.up() || taken.buffered())
    error("port %d PORT_CREDIT R 11 S 424 with the port down and the buffer empty answered "
          "%d beside PORT_STATUS 0x%x, expected OKAY with bits 0 and 3 clear",
          in, taken.write->resp, taken.read->rdata);
  credit = h.read_ok(credit_reg);
  if (credit != new_credit)
    error("port %d PORT_CREDIT reads 0x%08x, expected 0x%08x", in, credit, new_credit);
  src.next_reserve = 11;
  src.next_shared = 424;
  adv = std::make_unique<AdvertWatch>(h, in, 11, 424);
  h.link[in].hold_down = false;
  h.run_until([&] { return adv->ended(); }, 2000, "the advertisement of R 11 and S 424");
  adv.reset();

  // new allocation in use
  fill_input(h, in, out, 11, 424);
  st = h.read_ok(status_reg);
  if (!(st & reg::kStatusBuffered))
    error("port %d PORT_STATUS 0x%x with the buffer full, expected bit 3 set", in, st);

  // drained while down, pairs around the fall of bit 3
  uint64_t drained_at = sink.flits_received + uint64_t(kIbufFlits);
  h.link[in].hold_down = true;
  h.run_until([&] { return !h.link[in].core_up; }, 100, "input down");
  int pairs = 0;
  int together = 0;
  int refused = 0;
  int accepted = 0;
  int after_fall = 0;
  while (after_fall < 4 && pairs < 1000) {
    if (pairs == 3) sink.advertise_now();
    CreditStatus x = credit_with_status(h, in, new_credit);
    ++pairs;
    if (x.up()) error("port %d PORT_STATUS 0x%x with link_up low", in, x.read->rdata);
    if (!x.buffered()) ++after_fall;
    if (!x.together()) continue;
    ++together;
    if (!agrees(x))
      error("port %d PORT_CREDIT write answered %d beside PORT_STATUS 0x%x taken in the same "
            "cycle @%llu (interface section 7.3)",
            in, x.write->resp, x.read->rdata, (unsigned long long)x.read->accepted);
    if (x.buffered())
      ++refused;
    else
      ++accepted;
  }
  info("%d PORT_CREDIT writes beside PORT_STATUS reads, %d in one cycle: %d with bit 3 set, "
       "%d with it clear",
       pairs, together, refused, accepted);
  if (refused == 0 || accepted == 0)
    error("PORT_CREDIT writes beside PORT_STATUS reads while the buffer drained: %d with bit 3 "
          "set and %d with it clear, expected both",
          refused, accepted);
  credit = h.read_ok(credit_reg);
  if (credit != new_credit)
    error("port %d PORT_CREDIT reads 0x%08x, expected 0x%08x", in, credit, new_credit);
  h.run_until([&] { return sink.flits_received >= drained_at; }, 5000, "the fill drained");

  // flits that left while down return nothing, so every pool is free again
  adv = std::make_unique<AdvertWatch>(h, in, 11, 424);
  h.link[in].hold_down = false;
  h.run_until([&] { return adv->ended(); }, 2000, "the advertisement after the drain");
  adv.reset();
  TrafficOpts o;
  o.packets_per_port = 150;
  random_traffic(h, o);
  h.finish();
}

// ----------------------------------------------------------------------------
// Mid-packet timeout of a head held by intake
// ----------------------------------------------------------------------------
// On one VC of input 1, the head of packet X (length 3, no tail) comes
// `lead` cycles before the head of P (length 1) in cycle c, and the second
// flit of P comes in c + gap. With lead 1 the head of P ends X (LEN_SHORT),
// and with lead RX_TIMEOUT + 1 it meets the pending timeout of X. Either way
// intake holds it for one cycle. P must time out RX_TIMEOUT cycles after c,
// counted from the pins, and its second flit is a stray. The output VC of
// both packets gets its credits in c + 20, so each leaves as its head alone,
// with err. CNT_ERRORS is read RX_TIMEOUT + 5 cycles after c, before the
// timeout of P shows, and one cycle later, when it and the stray must show.
struct HeldCase {
  int timeout;
  int lead;
  int gap;
  int x_code;
  bool p_cut;
  const char* what;
};

const HeldCase kHeldCases[] = {
    {1, 1, 2, kLenShort, true, "head ends open packet"},
    {1, 2, 2, kTruncTimeout, true, "head meets pending timeout"},
    {2, 1, 3, kLenShort, true, "head ends open packet"},
    {2, 3, 3, kTruncTimeout, true, "head meets pending timeout"},
    {1, 1, 1, kLenShort, false, "second flit next cycle"},
};

static void cut_to_head(Expect& e, int code) {
  e.body.resize(1);
  e.body[0].tail = true;
  e.body[0].err = true;
  e.flex = false;
  e.events = {{code, e.in_port, e.in_vc}};
}

void test_timeout_held(Harness& h) {
  config_switch(h, {kEndpoint, kLocal});
  set_neighbor_delays(h);
  const int in = 1;
  const int out = 0;
  const uint16_t errors_reg = reg::port_reg(in, reg::kCntErrors);
  h.start();
  Sender& src = h.tx[in];

  std::vector<uint64_t> flit_cycles;
  uint64_t flits_seen = src.flits_sent;
  h.hooks.push_back([&] {
    if (src.flits_sent != flits_seen) flit_cycles.push_back(h.cycle);
    flits_seen = src.flits_sent;
  });

  for (const HeldCase& hc : kHeldCases) {
    for (int late = 0; late < 2; ++late) {
      int vc = h.rng.range(0, kNumVcs - 1);
      hold_output(h, out);
      h.write_ok(reg::kRxTimeout, uint32_t(hc.timeout));
      uint32_t base = h.read_ok(errors_reg);
      size_t log_base = h.log.size();

      // stimulus
      uint64_t t0 = h.cycle + 20;
      uint64_t c = t0 + uint64_t(hc.lead);
      TxPacket x = eject_on(h, in, out, vc, 3);
      x.flits.resize(1);
      x.open_end = hc.x_code;
      x.custom = [code = hc.x_code](Expect& e, int) { cut_to_head(e, code); };
      TxPacket p = eject_on(h, in, out, vc, 1);
      p.pause_at = 0;
      p.pause_len = hc.gap - 1;
      if (hc.p_cut) {
        p.custom = [](Expect& e, int) { cut_to_head(e, kTruncTimeout); };
        h.sb.expect_event(kStrayFlit, in, vc);
      }
      uint32_t x_id = x.id;
      uint32_t p_id = p.id;
      src.hold = [&, x_id, p_id, t0, c](const TxPacket& k) {
        return (k.id == x_id && h.cycle < t0) || (k.id == p_id && h.cycle < c);
      };
      flit_cycles.clear();
      h.send(in, std::move(x));
      h.send(in, std::move(p));

      // CNT_ERRORS before and at the timeout of P
      uint64_t at = c + uint64_t(hc.timeout) + 5 + uint64_t(late);
      auto op = read_at(h, errors_reg, at);
      uint32_t want = base + 1 + (late && hc.p_cut ? 2 : 0);
      if (op->rdata != want)
        error("%s, RX_TIMEOUT %d, vc %d: CNT_ERRORS %u in a read taken @c+%llu, expected %u "
              "(interface sections 7.3 and 7.4)",
              hc.what, hc.timeout, vc, op->rdata, (unsigned long long)(at - c), want);

      // credits no earlier than c + 20
      while (h.cycle < c + 20) h.step();
      h.rx[out].advertise = true;
      h.rx[out].advertise_now();
      h.drain();
      h.read_log();
      src.hold = nullptr;

      // stimulus as planned
      std::vector<uint64_t> plan = {t0, c, c + uint64_t(hc.gap)};
      if (flit_cycles != plan) {
        std::string got;
        for (uint64_t t : flit_cycles) got += " @" + std::to_string(t);
        error("testbench: flits of input %d at%s, planned @%llu @%llu @%llu", in, got.c_str(),
              (unsigned long long)plan[0], (unsigned long long)plan[1],
              (unsigned long long)plan[2]);
      }

      // log entries of this case
      std::vector<int> codes = {hc.x_code};
      if (hc.p_cut) {
        codes.push_back(kTruncTimeout);
        codes.push_back(kStrayFlit);
      }
      std::vector<int> seen;
      bool elsewhere = false;
      for (size_t i = log_base; i < h.log.size(); ++i) {
        const reg::LogEntry& e = h.log[i];
        seen.push_back(e.code);
        if (e.port != in || e.vc != vc) elsewhere = true;
      }
      std::sort(codes.begin(), codes.end());
      std::sort(seen.begin(), seen.end());
      if (seen != codes || elsewhere) {
        std::string got, wanted;
        for (size_t i = log_base; i < h.log.size(); ++i)
          got += std::string(" ") + ev_name(h.log[i].code) + "/" +
                 std::to_string(h.log[i].port) + "/" + std::to_string(h.log[i].vc);
        for (int code : codes) wanted += std::string(" ") + ev_name(code);
        error("%s, RX_TIMEOUT %d, vc %d: log holds%s, expected%s of port %d vc %d "
              "(interface sections 6 and 7.4)",
              hc.what, hc.timeout, vc, got.empty() ? " nothing" : got.c_str(), wanted.c_str(),
              in, vc);
      }
      uint32_t errors = h.read_ok(errors_reg) - base;
      if (errors != uint32_t(codes.size()))
        error("%s, RX_TIMEOUT %d: CNT_ERRORS rose by %u, expected %zu", hc.what, hc.timeout,
              errors, codes.size());
      info("%s, RX_TIMEOUT %d, vc %d, read at c+%llu: %zu events", hc.what, hc.timeout, vc,
           (unsigned long long)(at - c), seen.size());
    }
  }
  h.write_ok(reg::kRxTimeout, MR_RST_RX_TIMEOUT);
  h.finish();
}

// ----------------------------------------------------------------------------
// Slot release around PORT_CREDIT writes
// ----------------------------------------------------------------------------
namespace {

const uint32_t kPairCredit = reg::port_credit(11, 424);
constexpr int kPairsOpen = 3;
constexpr int kPairsDown = 4;
constexpr int kPairSpan = 6;
constexpr int kPollLimit = 40;
constexpr int kSweepRounds = 16;
constexpr int kTailTries = 4;
constexpr uint64_t kCountedWait = 64;
constexpr uint32_t kLongTimeout = 5000;

struct ReleaseBench {
  explicit ReleaseBench(Harness& harness, int in_port, int out_port)
      : h(harness),
        in(in_port),
        out(out_port),
        credit_reg(reg::port_reg(in_port, reg::kPortCredit)),
        status_reg(reg::port_reg(in_port, reg::kPortStatus)) {}

  Harness& h;
  int in;
  int out;
  uint16_t credit_reg;
  uint16_t status_reg;

  // cycles in which the input took a flit, head and tail first offered and
  // tail taken at the output
  std::vector<uint64_t> stored;
  uint32_t watched = 0;
  uint64_t offered = 0;
  uint64_t tail_offered = 0;
  uint64_t tail_out = 0;
  std::unique_ptr<AdvertWatch> adv;

  // read that first showed the drop, and the pairs of the current case
  uint64_t counted_at = 0;
  int pairs = 0;
  int pairs_set = 0;
};

}  // namespace

// Packet held at the sender until t0, then one flit per cycle
static void send_from(ReleaseBench& b, TxPacket p, uint64_t t0) {
  Harness& h = b.h;
  uint32_t id = p.id;
  h.tx[b.in].hold = [&h, id, t0](const TxPacket& k) { return k.id == id && h.cycle < t0; };
  b.watched = id;
  b.offered = 0;
  b.tail_offered = 0;
  b.tail_out = 0;
  b.stored.clear();
  b.pairs = 0;
  b.pairs_set = 0;
  h.send(b.in, std::move(p));
}

static void check_flits(ReleaseBench& b, uint64_t t0, int n, const char* what) {
  b.h.tx[b.in].hold = nullptr;
  std::vector<uint64_t> plan;
  for (int i = 0; i < n; ++i) plan.push_back(t0 + uint64_t(i));
  if (b.stored == plan) return;
  std::string got;
  for (uint64_t t : b.stored) got += " @" + std::to_string(t);
  error("testbench: %s: flits of input %d at%s, planned %d from @%llu", what, b.in,
        got.empty() ? " none" : got.c_str(), n, (unsigned long long)t0);
}

static void lower_bound(ReleaseBench& b, uint64_t at, const char* what) {
  auto op = read_at(b.h, b.status_reg, at);
  if (std::find(b.stored.begin(), b.stored.end(), at) == b.stored.end())
    error("testbench: %s: no flit of input %d stored @%llu", what, b.in, (unsigned long long)at);
  if (!(op->rdata & reg::kStatusBuffered))
    error("%s: port %d PORT_STATUS 0x%x in a read accepted in a cycle in which the input "
          "stores a flit, expected bit 3 set (interface section 7.3)",
          what, b.in, op->rdata);
}

static CreditStatus pair(ReleaseBench& b, uint32_t value, const char* what) {
  CreditStatus x = credit_with_status(b.h, b.in, value);
  if (!x.together()) {
    error("testbench: %s: PORT_CREDIT write taken @%llu and PORT_STATUS read @%llu", what,
          (unsigned long long)x.write->accepted, (unsigned long long)x.read->accepted);
    return x;
  }
  if (!agrees(x))
    error("%s: port %d PORT_CREDIT write answered %d beside PORT_STATUS 0x%x taken in the "
          "same cycle @%llu (interface section 7.3)",
          what, b.in, x.write->resp, x.read->rdata, (unsigned long long)x.read->accepted);
  ++b.pairs;
  if (x.buffered()) ++b.pairs_set;
  return x;
}

static CreditStatus pair_at(ReleaseBench& b, uint32_t value, uint64_t at, const char* what) {
  Harness& h = b.h;
  if (h.cycle > at)
    error("testbench: %s: pair planned for @%llu, already @%llu", what, (unsigned long long)at,
          (unsigned long long)h.cycle);
  while (h.cycle < at) h.step();
  CreditStatus x = pair(b, value, what);
  if (x.read->accepted != at)
    error("testbench: %s: pair planned for @%llu taken @%llu", what, (unsigned long long)at,
          (unsigned long long)x.read->accepted);
  return x;
}

static void pairs_between(ReleaseBench& b, int n, const char* what) {
  for (int k = 0; k < n; ++k) pair(b, kPairCredit, what);
}

// Pairs that end before cycle at, leaving it free for a planned pair
static void pairs_before(ReleaseBench& b, uint64_t at, const char* what) {
  while (b.h.cycle + kPairSpan < at) pair(b, kPairCredit, what);
}

static void check_credit(ReleaseBench& b, uint32_t value, const char* what) {
  uint32_t credit = b.h.read_ok(b.credit_reg);
  if (credit != value)
    error("%s: port %d PORT_CREDIT reads 0x%08x, expected 0x%08x", what, b.in, credit, value);
}

// Pair taken in or after the first cycle in which bit 3 must read 0
static void past_bound(ReleaseBench& b, const CreditStatus& x, uint64_t bound, bool up,
                       const char* what) {
  int resp = up ? reg::kSlverr : reg::kOkay;
  if (x.write->resp == resp && x.up() == up && !x.buffered()) return;
  error("%s: port %d PORT_CREDIT write answered %d beside PORT_STATUS 0x%x @%llu, bound "
        "@%llu, expected %s with bit 0 %s and bit 3 clear (interface section 7.3)",
        what, b.in, x.write->resp, x.read->rdata, (unsigned long long)x.read->accepted,
        (unsigned long long)bound, up ? "SLVERR" : "OKAY", up ? "set" : "clear");
}

// Pairs while the input holds one packet with its tail still to come, one of
// them raised in the planned cycle. Every pair taken in or after the first
// offer of the tail is past the bound. Returns true when one was taken in
// that very cycle.
static bool tail_bound(ReleaseBench& b, uint32_t value, uint64_t planned, bool up,
                       const char* what) {
  std::vector<CreditStatus> taken;
  while (b.h.cycle + kPairSpan < planned) taken.push_back(pair(b, kPairCredit, what));
  taken.push_back(pair_at(b, value, planned, what));
  for (int k = 0; b.tail_offered == 0 || taken.back().read->accepted < b.tail_offered; ++k) {
    if (k == kPollLimit) {
      error("%s: tail not offered on out_valid of port %d within %d pairs", what, b.out,
            kPollLimit);
      return false;
    }
    taken.push_back(pair(b, value, what));
  }

  bool hit = false;
  for (const CreditStatus& x : taken) {
    if (x.read->accepted < b.tail_offered) continue;
    past_bound(b, x, b.tail_offered, up, what);
    hit = hit || x.read->accepted == b.tail_offered;
  }
  return hit;
}

// Pairs, each followed by CNT_DROPS reads of the watched ports, until one
// of them shows the drop. Returns the index of that port.
struct DropWatch {
  int port;
  uint32_t base;
};

static int pairs_until_counted(ReleaseBench& b, const std::vector<DropWatch>& watch,
                               const char* what) {
  for (int k = 0; k < kPollLimit; ++k) {
    pair(b, kPairCredit, what);
    int shown = -1;
    uint32_t rise = 0;
    for (size_t i = 0; i < watch.size(); ++i) {
      auto op = b.h.axi.read(reg::port_reg(watch[i].port, reg::kCntDrops));
      b.h.run_until([&] { return op->done; }, 200, "the CNT_DROPS read");
      if (op->resp != reg::kOkay)
        error("port %d CNT_DROPS read answered %d", watch[i].port, op->resp);
      uint32_t drops = op->rdata;
      if (drops == watch[i].base) continue;
      rise += drops - watch[i].base;
      if (shown >= 0) continue;
      shown = int(i);
      b.counted_at = op->accepted;
    }
    if (shown < 0) continue;
    if (rise != 1) error("%s: CNT_DROPS rose by %u in all, expected 1", what, rise);
    return shown;
  }
  error("%s: no CNT_DROPS rise after %d reads", what, kPollLimit);
  return -1;
}

// Slots of a dropped packet can outlast its count by some cycles. The bound
// lies 64 cycles after the later of the counting read and the link fall.
static uint64_t drop_bound(const ReleaseBench& b) {
  return std::max(b.counted_at, b.h.link[b.in].down_since) + kCountedWait;
}

// Pairs up to the bound, then one in it with the R and S of the next link-up
static void upper_bound(ReleaseBench& b, int reserve, int shared, uint64_t bound,
                        const char* what) {
  uint32_t value = reg::port_credit(reserve, shared);
  pairs_before(b, bound, what);
  CreditStatus x = pair_at(b, value, bound, what);
  past_bound(b, x, bound, false, what);
  check_credit(b, value, what);
}

// The advertisement follows the R and S that PORT_CREDIT holds, so a refused
// write fails once and not again in every later check of the sender.
static void come_up(ReleaseBench& b, const char* what) {
  Harness& h = b.h;
  uint32_t credit = h.read_ok(b.credit_reg);
  int reserve = int((credit & MR_PORT_CREDIT_RESERVE_MASK) >> MR_PORT_CREDIT_RESERVE_SHIFT);
  int shared = int((credit & MR_PORT_CREDIT_SHARED_MASK) >> MR_PORT_CREDIT_SHARED_SHIFT);
  h.tx[b.in].next_reserve = reserve;
  h.tx[b.in].next_shared = shared;
  b.adv = std::make_unique<AdvertWatch>(h, b.in, reserve, shared);
  h.link[b.in].hold_down = false;
  h.run_until([&] { return b.adv->ended(); }, 2000, what);
  b.adv.reset();
  h.drain();
  h.read_log();
}

static void input_down(ReleaseBench& b) {
  b.h.link[b.in].hold_down = true;
  b.h.run_until([&] { return !b.h.link[b.in].core_up; }, 100, "the input down");
}

// ----------------------------------------------------------------------------
// Open packet cut by the link fall
// ----------------------------------------------------------------------------
// The added tail has no fixed distance from the fall. A try whose planned
// pair misses the first offer of the tail is repeated with the distance that
// try saw.
static void release_open(ReleaseBench& b) {
  const char* what = "open packet";
  Harness& h = b.h;
  Receiver& sink = h.rx[b.out];
  int vc = h.rng.range(0, kNumVcs - 1);
  uint64_t delay = 0;
  for (int attempt = 0; attempt < kTailTries; ++attempt) {
    TxPacket p = eject_on(h, b.in, b.out, vc, 8);
    p.flits.resize(3);
    p.open_end = kTruncDown;
    p.custom = [](Expect& e, int) {
      for (Flit& f : e.body) {
        f.tail = false;
        f.err = false;
      }
      Flit added;
      added.tail = true;
      added.err = true;
      e.body.push_back(added);
      e.flex = false;
    };
    uint64_t taken = sink.flits_received;
    uint64_t t0 = h.cycle + 20;
    send_from(b, std::move(p), t0);
    lower_bound(b, t0 + uint64_t(h.rng.range(0, 2)), what);
    h.run_until([&] { return sink.flits_received >= taken + 3; }, 500,
                "the three flits of the open packet out");
    check_flits(b, t0, 3, what);

    // granted and open, so the last stored flit keeps its slot
    sink.ready_fn = [](uint64_t) { return false; };
    for (int k = 0; k < kPairsOpen; ++k) {
      CreditStatus x = pair(b, kPairCredit, what);
      if (!x.up() || !x.buffered())
        error("%s: port %d PORT_STATUS 0x%x @%llu with three flits of an open packet sent, "
              "expected up with bit 3 set because the last stored flit keeps its slot "
              "(interface section 7.3)",
              what, b.in, x.read->rdata, (unsigned long long)x.read->accepted);
    }

    // fall, added tail held at the output
    int reserve = 12 + attempt;
    uint32_t value = reg::port_credit(reserve, kIbufFlits - 8 * reserve);
    uint64_t fall = h.cycle + 10;
    while (h.cycle < fall) h.step();
    h.link[b.in].hold_down = true;
    bool hit = tail_bound(b, value, fall + delay, false, what);
    if (h.link[b.in].down_since != fall)
      error("testbench: %s: input %d down @%llu, planned @%llu", what, b.in,
            (unsigned long long)h.link[b.in].down_since, (unsigned long long)fall);
    check_credit(b, value, what);
    sink.ready_fn = nullptr;
    h.run_until([&] { return b.tail_out != 0; }, 200, "the tail of the open packet");
    info("%s on vc %d, try %d: fall @T, pair planned @T%+lld, tail offered @T%+lld and "
         "taken @T%+lld, %d pairs, %d with bit 3 set",
         what, vc, attempt, (long long)delay, (long long)(b.tail_offered - fall),
         (long long)(b.tail_out - fall), b.pairs, b.pairs_set);
    come_up(b, "the advertisement after the open packet");
    if (hit) return;
    delay = b.tail_offered - fall;
  }
  error("testbench: %s: no pair taken in the cycle the tail was first offered in %d tries",
        what, kTailTries);
}

// ----------------------------------------------------------------------------
// Unroutable packet alone in a down input
// ----------------------------------------------------------------------------
static void release_unroutable(ReleaseBench& b) {
  const char* what = "unroutable packet";
  Harness& h = b.h;
  int vc = h.rng.range(0, kNumVcs - 1);
  TxPacket p = eject_on(h, b.in, b.out, vc, 8);
  Header head = Header::unpack(p.flits[0].header());
  head.dst_endpoint = kEpInvalid;
  p.flits[0].set_header(head.pack());
  RouteResult r = predict(h, b.in, p);
  if (r.kind != RouteResult::kDrop || r.code != kUnroutable)
    error("testbench: %s is not unroutable (%s)", what, r.why.c_str());
  int n = int(p.flits.size());

  uint32_t base = h.read_ok(reg::port_reg(b.in, reg::kCntDrops));
  uint64_t t0 = h.cycle + 20;
  send_from(b, std::move(p), t0);
  lower_bound(b, t0 + uint64_t(h.rng.range(0, 3)), what);

  // link_up first seen low in the cycle after the tail
  uint64_t fall = t0 + uint64_t(n);
  while (h.cycle < fall) h.step();
  h.link[b.in].hold_down = true;
  h.step();
  if (h.link[b.in].down_since != fall)
    error("testbench: input %d down @%llu, planned @%llu", b.in,
          (unsigned long long)h.link[b.in].down_since, (unsigned long long)fall);
  check_flits(b, t0, n, what);

  pairs_until_counted(b, {{b.in, base}}, what);
  int counted = b.pairs;
  int counted_set = b.pairs_set;
  upper_bound(b, 10, 400, drop_bound(b), what);
  info("%s on vc %d: fall @%llu, counted @F%+lld, %d pairs before the count and %d after, "
       "%d and %d with bit 3 set",
       what, vc, (unsigned long long)fall, (long long)(b.counted_at - fall), counted,
       b.pairs - counted, counted_set, b.pairs_set - counted_set);
  come_up(b, "the advertisement after the unroutable packet");
}

// ----------------------------------------------------------------------------
// Granted packet discarded at a down output
// ----------------------------------------------------------------------------
static void release_discarded(ReleaseBench& b) {
  const char* what = "discarded packet";
  Harness& h = b.h;
  Receiver& sink = h.rx[b.out];
  uint32_t base = h.read_ok(reg::port_reg(b.out, reg::kCntDrops));
  sink.ready_fn = [](uint64_t) { return false; };
  int vc = h.rng.range(0, kNumVcs - 1);
  TxPacket p = eject_on(h, b.in, b.out, vc, 8);
  int n = int(p.flits.size());
  uint64_t t0 = h.cycle + 20;
  send_from(b, std::move(p), t0);
  lower_bound(b, t0 + uint64_t(h.rng.range(0, n - 1)), what);
  h.run_until([&] { return b.offered != 0 && h.cycle >= t0 + uint64_t(n); }, 500,
              "the head offered at the output");
  check_flits(b, t0, n, what);

  // input down first, then the output with the head held on out_valid
  input_down(b);
  pairs_between(b, kPairsDown, what);
  h.link[b.out].hold_down = true;
  h.run_until([&] { return !h.link[b.out].core_up; }, 100, "the output down");
  uint64_t fall = h.link[b.out].down_since;
  sink.ready_fn = nullptr;

  pairs_until_counted(b, {{b.out, base}}, what);
  int counted_set = b.pairs_set;
  upper_bound(b, 14, 392, drop_bound(b), what);
  info("%s on vc %d: head offered @%llu, output down @%llu, counted @%llu, %d pairs, %d with "
       "bit 3 set, %d of them after the count",
       what, vc, (unsigned long long)b.offered, (unsigned long long)fall,
       (unsigned long long)b.counted_at, b.pairs, b.pairs_set, b.pairs_set - counted_set);
  h.link[b.out].hold_down = false;
  h.run_until([&] { return h.link[b.out].core_up; }, 200, "the output up");
  come_up(b, "the advertisement after the discarded packet");
}

// The output falls from two cycles after the input on, one cycle later in
// each round, so that some discards meet flits not yet read out of the input
// buffer. A fall before the grant drops the packet at its input instead.
static void release_discard_sweep(ReleaseBench& b) {
  const char* what = "discard sweep";
  Harness& h = b.h;
  Receiver& sink = h.rx[b.out];
  int discards = 0;
  int drops = 0;
  int still_set = 0;
  int set_after_count = 0;
  for (int round = 0; round < kSweepRounds; ++round) {
    std::vector<DropWatch> watch = {
        {b.out, h.read_ok(reg::port_reg(b.out, reg::kCntDrops))},
        {b.in, h.read_ok(reg::port_reg(b.in, reg::kCntDrops))},
    };
    sink.ready_fn = [](uint64_t) { return false; };
    int vc = h.rng.range(0, kNumVcs - 1);
    TxPacket p = eject_on(h, b.in, b.out, vc, 8);
    int n = int(p.flits.size());
    uint64_t t0 = h.cycle + 20;
    send_from(b, std::move(p), t0);
    lower_bound(b, t0 + uint64_t(h.rng.range(0, 4)), what);

    // input down after the tail, output some cycles later
    uint64_t in_fall = t0 + uint64_t(n);
    uint64_t out_fall = in_fall + 1 + uint64_t(round);
    while (h.cycle < in_fall) h.step();
    h.link[b.in].hold_down = true;
    h.step();
    check_flits(b, t0, n, what);
    pairs_before(b, out_fall, what);
    while (h.cycle < out_fall) h.step();
    h.link[b.out].hold_down = true;
    h.step();
    if (h.link[b.in].down_since != in_fall || h.link[b.out].down_since != out_fall)
      error("testbench: %s round %d: input down @%llu, output @%llu, planned @%llu and @%llu",
            what, round, (unsigned long long)h.link[b.in].down_since,
            (unsigned long long)h.link[b.out].down_since, (unsigned long long)in_fall,
            (unsigned long long)out_fall);
    sink.ready_fn = nullptr;

    int first = b.pairs;
    int set_before = b.pairs_set;
    int shown = pairs_until_counted(b, watch, what);
    if (shown == 0) ++discards;
    if (shown == 1) ++drops;
    if (b.pairs > first && b.pairs_set > set_before) ++still_set;
    int counted_set = b.pairs_set;
    int reserve = 9 + round % 8;
    int shared = kIbufFlits - 8 * reserve;
    upper_bound(b, reserve, shared, drop_bound(b), what);
    if (b.pairs_set > counted_set) ++set_after_count;
    std::string offered = "never";
    if (b.offered) offered = "@F" + std::to_string(int64_t(b.offered) - int64_t(out_fall));
    debug("%s round %d: output down @F, head offered %s, %s counted @F%+lld", what, round,
          offered.c_str(), shown == 0 ? "EPOCH_DISCARD" : "DROP_DOWN",
          (long long)(b.counted_at - out_fall));
    h.link[b.out].hold_down = false;
    h.run_until([&] { return h.link[b.out].core_up; }, 200, "the output up");
    come_up(b, "the advertisement after a sweep round");
  }
  info("%s: %d rounds, %d EPOCH_DISCARD, %d DROP_DOWN, %d with bit 3 set after the output "
       "fell, %d after the count",
       what, kSweepRounds, discards, drops, still_set, set_after_count);
  if (discards == 0)
    error("testbench: %s: no round ended in EPOCH_DISCARD", what);
}

// ----------------------------------------------------------------------------
// Writes on the cycles of the link edges
// ----------------------------------------------------------------------------
static void release_edges(ReleaseBench& b) {
  const char* what = "link edges";
  Harness& h = b.h;
  Receiver& sink = h.rx[b.out];

  // both bounds with the port up
  // The held flits should leave one per cycle once out_ready rises. A try
  // that misses the tail is repeated with the distance it saw.
  int vc = h.rng.range(0, kNumVcs - 1);
  int length = h.rng.range(1, 8);
  int64_t late = 0;
  bool hit = false;
  for (int attempt = 0; attempt < kTailTries && !hit; ++attempt) {
    sink.ready_fn = [](uint64_t) { return false; };
    TxPacket p = eject_on(h, b.in, b.out, vc, length);
    int n = int(p.flits.size());
    uint64_t t0 = h.cycle + 20;
    send_from(b, std::move(p), t0);
    lower_bound(b, t0 + uint64_t(h.rng.range(0, n - 1)), what);
    h.run_until([&] { return h.cycle >= t0 + uint64_t(n) && b.offered != 0; }, 200,
                "the packet sent and its head offered");
    check_flits(b, t0, n, what);
    pairs_between(b, 2, what);

    uint64_t release = h.cycle + 2;
    sink.ready_fn = [release](uint64_t c) { return c >= release; };
    uint64_t planned = release + uint64_t(n - 1 + late);
    hit = tail_bound(b, kPairCredit, planned, true, what);
    h.run_until([&] { return b.tail_out != 0; }, 500, "the tail out");
    info("%s, try %d: %d flits released @R, pair planned @R%+lld, tail offered @R%+lld", what,
         attempt, n, (long long)(planned - release), (long long)(b.tail_offered - release));
    late = int64_t(b.tail_offered) - int64_t(release) - (n - 1);
  }
  if (!hit)
    error("testbench: %s: no pair taken in the cycle the tail was first offered in %d tries",
          what, kTailTries);
  auto op = h.axi.read(b.status_reg);
  h.run_until([&] { return op->done; }, 200, "the read");
  if (!(op->rdata & reg::kStatusUp) || (op->rdata & reg::kStatusBuffered))
    error("%s: port %d PORT_STATUS 0x%x after the tail left, expected up with bit 3 clear "
          "(interface section 7.3)",
          what, b.in, op->rdata);

  // taken in the cycle link_up is first seen low
  const uint32_t low_credit = reg::port_credit(9, 440);
  uint64_t fall = h.cycle + 5;
  while (h.cycle < fall) h.step();
  h.link[b.in].hold_down = true;
  CreditStatus x = pair(b, low_credit, what);
  if (x.read->accepted != fall || h.link[b.in].down_since != fall)
    error("testbench: %s: pair taken @%llu with link_up first seen low @%llu, planned @%llu",
          what, (unsigned long long)x.read->accepted,
          (unsigned long long)h.link[b.in].down_since, (unsigned long long)fall);
  if (x.write->resp != reg::kOkay || x.up() || x.buffered())
    error("%s: PORT_CREDIT R 9 S 440 in the cycle link_up is first seen low answered %d "
          "beside PORT_STATUS 0x%x, expected OKAY with bits 0 and 3 clear (interface section "
          "7.3)",
          what, x.write->resp, x.read->rdata);
  check_credit(b, low_credit, what);
  h.run(20);

  // taken in the cycle before link_up is first seen high, in use at that link-up
  const uint32_t high_credit = reg::port_credit(16, 384);
  uint64_t rise = h.cycle + 10;
  h.link[b.in].pin = [rise](uint64_t c) { return c >= rise ? 1 : 0; };
  h.link[b.in].hold_down = false;
  while (h.cycle + 1 < rise) h.step();
  h.tx[b.in].next_reserve = 16;
  h.tx[b.in].next_shared = 384;
  b.adv = std::make_unique<AdvertWatch>(h, b.in, 16, 384);
  CreditStatus y = pair(b, high_credit, what);
  if (y.read->accepted + 1 != rise)
    error("testbench: %s: pair taken @%llu, planned @%llu", what,
          (unsigned long long)y.read->accepted, (unsigned long long)(rise - 1));
  if (y.write->resp != reg::kOkay || y.up() || y.buffered())
    error("%s: PORT_CREDIT R 16 S 384 in the cycle before link_up is first seen high answered "
          "%d beside PORT_STATUS 0x%x, expected OKAY with bits 0 and 3 clear (interface "
          "section 7.3)",
          what, y.write->resp, y.read->rdata);
  h.run_until([&] { return b.adv->ended(); }, 2000, "the advertisement after the edges");
  if (b.adv->up_at != rise)
    error("testbench: %s: input %d up @%llu, planned @%llu", what, b.in,
          (unsigned long long)b.adv->up_at, (unsigned long long)rise);
  b.adv.reset();
  h.link[b.in].pin = nullptr;
  check_credit(b, high_credit, what);
  info("%s: taken @%llu as link_up fell and @%llu before it rose", what,
       (unsigned long long)fall, (unsigned long long)(rise - 1));
  h.drain();
  h.read_log();
}

// Sub-cases of the bounds of PORT_STATUS bit 3 on local input 1 toward
// endpoint output 0. Each one reads bit 3 in a cycle that stores a flit and
// raises PORT_CREDIT writes beside PORT_STATUS reads between the bounds. In
// the first cycle in which bit 3 must read 0, it then writes a new R and S
// that the next link-up must advertise.
void test_credit_release(Harness& h) {
  config_switch(h, {kEndpoint, kLocal});
  set_neighbor_delays(h);
  h.start();
  ReleaseBench b(h, 1, 0);
  Sender& src = h.tx[b.in];
  h.write_ok(reg::kRxTimeout, kLongTimeout);

  uint64_t flits_seen = src.flits_sent;
  h.hooks.push_back([&] {
    if (src.flits_sent != flits_seen) b.stored.push_back(h.cycle);
    flits_seen = src.flits_sent;
    const PortSense& s = h.port_seen(b.out);
    if (b.offered == 0 && s.out_valid && s.out.head && s.out.data[2] == b.watched)
      b.offered = h.cycle;
    if (b.offered != 0 && b.tail_offered == 0 && s.out_valid && s.out.tail)
      b.tail_offered = h.cycle;
    if (b.adv) b.adv->tick();
  });
  h.rx[b.out].on_flit = [&](const Flit& f) {
    if (f.tail) b.tail_out = h.cycle;
  };

  release_open(b);
  release_unroutable(b);
  release_discarded(b);
  release_discard_sweep(b);
  release_edges(b);

  // traffic after the cases
  // Its unroutable packets can fill the 16-entry error log between two reads
  // of the traffic loop, so the log is served on irq as well.
  h.rx[b.out].on_flit = nullptr;
  h.write_ok(reg::kRxTimeout, MR_RST_RX_TIMEOUT);
  TrafficOpts o;
  o.packets_per_port = 100;
  h.log_service(true);
  random_traffic(h, o);
  h.log_service(false);
  h.finish();
}

}  // namespace tb
