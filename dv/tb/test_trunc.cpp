// ============================================================================
// test_trunc.cpp : truncation of eight open VCs at a link fall
// ============================================================================
#include <algorithm>
#include <memory>
#include <numeric>
#include <set>

#include "test_lib.h"

namespace tb {

namespace {

constexpr int kTruncInput = 0;
constexpr int kTruncRounds = 10;
constexpr int kHeadPause = 200;
constexpr int kCounterLead = 6;
constexpr int kLogLead = 8;
constexpr int kPollFrom = 3;
constexpr int kPollTo = 24;
constexpr int kEarlyGap = 30;

const std::vector<int> kTruncRoles = {kLocal, kEndpoint, kLocal, kGlobal};

// route per input level, each on its own output VC
struct LevelRoute {
  int out;
  Phase phase;
};
const LevelRoute kLevelRoute[4] = {
    {3, kSource},
    {3, kIntermediate},
    {2, kDestination},
    {1, kEjection},
};

enum class Case { kAdded, kHeadTail, kEither };

struct CutPacket {
  uint32_t id = 0;
  int vc = 0;
  int flits = 0;
  int out = -1;
  int out_vc = -1;
  bool early = false;
  uint64_t credit_at = 0;
  uint64_t head_in = 0;
  uint64_t offered = 0;
  int heads_out = 0;
};

struct Poll {
  uint64_t accepted;
  uint16_t addr;
  uint32_t data;
};

}  // namespace

// ----------------------------------------------------------------------------
// Eight heads cut by a link fall, credits staggered around each boundary
// ----------------------------------------------------------------------------
// Local input a holds an open packet on every VC with only its head stored
// (length 1 to 8) when link_up is first seen low in cycle T. The eight
// packets use eight different output reserves, held at zero credits, and
// the n credits each one needs arrive on in_cr in cycle T + 2 + pi(v) for a
// permutation pi. With all eight VCs open, VC v is truncated in
// C = T + v + 1, so the boundary of the second case of interface section 6
// is T + v + 2. Round 0 takes pi(v) = v, every packet exactly on its
// boundary, and round 1 the reverse order. In odd rounds one VC gets its
// credits before its head arrives, so that its head is offered in T or
// earlier (first case). Outcomes between the two cases are counted.
// Section 7.4 gives the eight TRUNC_DOWN events one cycle apart, in the
// counter from T + 6 and in the log from T + 8.
void test_trunc_eight(Harness& h) {
  config_switch(h, kTruncRoles);
  set_neighbor_delays(h);
  h.start();
  h.sb.keep_delivered = true;
  const int a = kTruncInput;
  const uint16_t errors_reg = reg::port_reg(a, reg::kCntErrors);
  std::vector<int> outs;
  for (const LevelRoute& r : kLevelRoute)
    if (std::find(outs.begin(), outs.end(), r.out) == outs.end()) outs.push_back(r.out);

  // round state, seen by the hook
  std::vector<CutPacket> cut(kNumVcs);
  uint64_t t_fall = ~0ULL;
  bool polling = false;
  uint64_t poll_end = 0;
  int poll_turn = 0;
  std::shared_ptr<AxiOp> poll_op;
  std::vector<Poll> polls;
  std::unique_ptr<AdvertWatch> adv;

  auto find_cut = [&](uint32_t id) -> CutPacket* {
    for (CutPacket& c : cut)
      if (c.id == id) return &c;
    return nullptr;
  };

  auto delivered = [&](uint32_t id) {
    for (const Expect& x : h.sb.done_list)
      if (x.id == id) return true;
    return false;
  };

  h.hooks.push_back([&] {
    // first cycle each head is offered on out_valid
    for (int p = 0; p < h.P; ++p) {
      const PortSense& s = h.port_seen(p);
      if (!s.out_valid || !s.out.head) continue;
      CutPacket* c = find_cut(s.out.data[2]);
      if (c && c->offered == 0) c->offered = h.cycle;
    }

    // counter and log reads, back to back
    if (polling) {
      if (poll_op && poll_op->done) {
        if (poll_op->resp != reg::kOkay)
          error("read of 0x%04x answered %d", poll_op->addr, poll_op->resp);
        polls.push_back({poll_op->accepted, poll_op->addr, poll_op->rdata});
        poll_op.reset();
      }
      if (!poll_op && h.cycle + 1 < poll_end) {
        poll_op = h.axi.read(poll_turn ? reg::kErrlogStatus : errors_reg);
        poll_turn ^= 1;
      }
    }
    if (adv) adv->tick();
  });
  h.tx[a].on_head = [&](const TxPacket& p) {
    CutPacket* c = find_cut(p.id);
    if (c) c->head_in = h.cycle;
  };
  for (int o : outs) {
    h.rx[o].on_flit = [&](const Flit& f) {
      if (!f.head) return;
      CutPacket* c = find_cut(f.data[2]);
      if (c) ++c->heads_out;
    };
  }

  int count[4] = {};
  for (int round = 0; round < kTruncRounds; ++round) {
    // outputs retrained with no credits
    for (int o : outs) {
      h.rx[o].advertise = false;
      h.link[o].down_until = h.cycle + 20;
    }
    h.run(2);
    h.wait_links_up();
    h.drain();
    h.read_log();
    size_t log_base = h.log.size();
    uint32_t errors_base = h.read_ok(errors_reg);
    uint32_t log_entries = h.read_ok(reg::kErrlogStatus);
    if (log_entries != 0)
      error("round %d: ERRLOG_STATUS reads 0x%08x before the fall", round, log_entries);

    // permutation of the credit cycles
    std::vector<int> perm(kNumVcs);
    std::iota(perm.begin(), perm.end(), 0);
    if (round == 1) std::reverse(perm.begin(), perm.end());
    if (round >= 2)
      for (int i = kNumVcs - 1; i > 0; --i)
        std::swap(perm[size_t(i)], perm[size_t(h.rng.range(0, i))]);
    int early = (round & 1) ? h.rng.range(0, kNumVcs - 1) : -1;

    // one packet per VC, each on its own output reserve
    std::set<std::pair<int, int>> used;
    for (int v = 0; v < kNumVcs; ++v) {
      const LevelRoute& r = kLevelRoute[v & 3];
      Header hd;
      if (!head_for(h, r.out, r.phase, false, false, hd))
        error("testbench: no head for out %d in phase %s", r.out, phase_name(r.phase));
      hd = fill_source(h, hd, a);
      hd.cls = uint32_t(v >> 2);
      hd.length = uint32_t(h.rng.range(1, 8));
      hd.ordered = 1;
      TxPacket p = h.make_packet(hd, v);
      p.pause_at = 0;
      p.pause_len = kHeadPause;
      RouteResult x = predict(h, a, p);
      bool own = used.insert({x.out_port, x.out_vc}).second;
      if (x.kind != RouteResult::kDeliver || x.out_port != r.out || !own)
        error("testbench: packet of input VC %d routes to out %d vc %d (%s)", v, x.out_port,
              x.out_vc, x.why.c_str());
      CutPacket& c = cut[size_t(v)];
      c = CutPacket();
      c.id = p.id;
      c.vc = v;
      c.flits = int(p.flits.size());
      c.out = x.out_port;
      c.out_vc = x.out_vc;
      c.early = v == early;
      if (c.early)
        c.credit_at = h.rx[c.out].schedule({h.cycle + 2, c.out_vc, 0, c.flits, false});
      h.send(a, std::move(p));
    }

    // heads in, then the fall
    h.run_until(
        [&] {
          for (const CutPacket& c : cut)
            if (c.head_in == 0) return false;
          return true;
        },
        400, "the eight heads sent");
    if (h.tx[a].open_count() != kNumVcs)
      error("round %d: %d packets open at the sender, expected %d", round,
            h.tx[a].open_count(), kNumVcs);
    // the last head one cycle before the fall in round 2
    int gap = early >= 0 ? h.rng.range(kEarlyGap, kEarlyGap + 20) : h.rng.range(1, 40);
    if (round == 2) gap = 1;
    t_fall = h.cycle + uint64_t(gap) - 1;
    for (CutPacket& c : cut) {
      if (c.early) continue;
      uint64_t at = t_fall + 2 + uint64_t(perm[size_t(c.vc)]);
      c.credit_at = h.rx[c.out].schedule({at, c.out_vc, 0, c.flits, false});
      if (c.credit_at != at)
        error("testbench: credits of input VC %d moved from %llu to %llu", c.vc,
              (unsigned long long)at, (unsigned long long)c.credit_at);
    }
    adv = std::make_unique<AdvertWatch>(h, a, h.tx[a].reserve, h.tx[a].shared);
    h.axi.delay = 0.0;
    polls.clear();
    poll_turn = h.rng.range(0, 1);
    poll_end = t_fall + kPollTo;
    while (h.cycle + kPollFrom < t_fall) h.step();
    polling = true;
    h.run(t_fall - h.cycle);
    h.link[a].hold_down = true;
    h.step();
    if (h.link[a].down_since != t_fall)
      error("testbench: input %d went down in %llu, planned %llu", a,
            (unsigned long long)h.link[a].down_since, (unsigned long long)t_fall);

    // every packet out before the link comes back
    h.run_until(
        [&] {
          if (h.cycle < poll_end || poll_op) return false;
          for (const CutPacket& c : cut)
            if (!delivered(c.id)) return false;
          return true;
        },
        600, "the eight packets out");
    polling = false;
    h.axi.delay = 0.25;
    h.run(uint64_t(h.rng.range(0, 20)));
    h.link[a].hold_down = false;
    h.run_until([&] { return adv->ended(); }, 2000, "the advertisement of the input");
    adv.reset();
    h.drain();
    h.read_log();

    // shape of each packet
    info("round %d: fall in %llu, %d cycles after the last head%s", round,
         (unsigned long long)t_fall, gap, early >= 0 ? ", credits of one VC early" : "");
    for (const CutPacket& c : cut) {
      const Expect* e = nullptr;
      for (const Expect& x : h.sb.done_list)
        if (x.id == c.id) e = &x;
      uint64_t carried = t_fall + uint64_t(c.vc) + 1;
      uint64_t boundary = std::max(t_fall + 2, carried + 1);
      Case want = Case::kEither;
      if (c.offered != 0 && c.offered <= t_fall)
        want = Case::kAdded;
      else if (c.credit_at >= boundary)
        want = Case::kHeadTail;
      if (c.heads_out != 1 || !e) {
        error("round %d: packet %u of input VC %d left %d times on out %d", round, c.id, c.vc,
              c.heads_out, c.out);
        continue;
      }
      size_t n = e->rx.size();
      const Flit& last = e->rx.back();
      bool place = e->rx_port == c.out && e->rx_vc == c.out_vc;
      bool head_tail = n == 1 && last.head && last.tail && last.err;
      bool added = n == 2 && !e->rx[0].tail && !e->rx[0].err && last.tail && last.err &&
                   !last.head && last.zero_data();
      info("  vc %d: %d flits charged, credits in T %+lld, boundary T %+lld, head offered in "
           "T %+lld, %zu flits out on %d vc %d",
           c.vc, c.flits, (long long)(c.credit_at - t_fall), (long long)(boundary - t_fall),
           (long long)(c.offered - t_fall), n, e->rx_port, e->rx_vc);
      if (!place)
        error("round %d: packet of input VC %d left on out %d vc %d, expected out %d vc %d",
              round, c.vc, e->rx_port, e->rx_vc, c.out, c.out_vc);
      if (want == Case::kAdded && !added)
        error("round %d: packet of input VC %d, head offered in T %+lld, left %zu flits ending "
              "with %s, expected its head and an added tail of zero data with err "
              "(interface section 6, first case)",
              round, c.vc, (long long)(c.offered - t_fall), n, flit_str(last).c_str());
      if (want == Case::kHeadTail && !head_tail)
        error("round %d: packet of input VC %d, credits in T %+lld and C = T + %d, left %zu "
              "flits ending with %s, expected its head as the tail with err (interface "
              "section 6, second case)",
              round, c.vc, (long long)(c.credit_at - t_fall), c.vc + 1, n,
              flit_str(last).c_str());
      if (want == Case::kEither && !head_tail && !added)
        error("round %d: packet of input VC %d left %zu flits ending with %s, expected the "
              "head as the tail or an added tail (interface section 6)",
              round, c.vc, n, flit_str(last).c_str());
      if (want == Case::kAdded)
        ++count[0];
      else if (want == Case::kHeadTail)
        ++count[1];
      else
        ++count[added ? 2 : 3];
    }
    h.sb.done_list.clear();

    // TRUNC_DOWN events: log order, counter and log timing
    std::vector<reg::LogEntry> got(h.log.begin() + long(log_base), h.log.end());
    bool order = got.size() == size_t(kNumVcs);
    for (size_t i = 0; order && i < got.size(); ++i)
      order = got[i].code == kTruncDown && got[i].port == a && got[i].vc == int(i);
    if (!order) {
      std::string s;
      for (const reg::LogEntry& x : got)
        s += std::string(" ") + ev_name(x.code) + "/" + std::to_string(x.port) + "/" +
             std::to_string(x.vc);
      error("round %d: log after the fall holds%s, expected TRUNC_DOWN of port %d for VC 0 to "
            "7 in order",
            round, s.c_str(), a);
    }
    for (const Poll& p : polls) {
      bool counter = p.addr == errors_reg;
      int lead = counter ? kCounterLead : kLogLead;
      int shown = 0;
      for (int v = 0; v < kNumVcs; ++v)
        if (p.accepted >= t_fall + uint64_t(lead + v)) ++shown;
      uint32_t want = counter ? errors_base + uint32_t(shown) : uint32_t(shown);
      if (p.data != want)
        error("round %d: %s read accepted in T %+lld returns 0x%08x, expected 0x%08x "
              "(interface section 7.4)",
              round, counter ? "CNT_ERRORS" : "ERRLOG_STATUS",
              (long long)(p.accepted - t_fall), p.data, want);
    }
    info("round %d: %zu counter and log reads from T %+lld to T %+lld", round, polls.size(),
         polls.empty() ? 0LL : (long long)(polls.front().accepted - t_fall),
         polls.empty() ? 0LL : (long long)(polls.back().accepted - t_fall));
    uint32_t errors_now = h.read_ok(errors_reg);
    if (errors_now != errors_base + kNumVcs)
      error("round %d: CNT_ERRORS of port %d rose by %u, expected %d", round, a,
            errors_now - errors_base, kNumVcs);

    // the paused VCs of the sender free again
    h.run(kHeadPause);
  }
  info("outcomes: %d first case, %d second case, %d free with an added tail, %d free with the "
       "head as tail",
       count[0], count[1], count[2], count[3]);
  if (count[0] == 0 || count[1] == 0)
    error("testbench: a case of interface section 6 was never reached (%d first, %d second)",
          count[0], count[1]);

  // outputs advertised again for the end checks
  for (int o : outs) {
    h.rx[o].on_flit = nullptr;
    h.rx[o].advertise = true;
    h.link[o].down_until = h.cycle + 20;
  }
  h.tx[a].on_head = nullptr;
  h.run(2);
  h.wait_links_up();
  h.finish();
}

}  // namespace tb
