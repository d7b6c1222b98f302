// ============================================================================
// test_repair.cpp : PORT_CREDIT with flits buffered, timeout after a held head
// ============================================================================
#include <algorithm>
#include <array>
#include <memory>
#include <string>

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

}  // namespace tb
