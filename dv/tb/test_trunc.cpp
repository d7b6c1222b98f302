// ============================================================================
// test_trunc.cpp : truncation of open packets at a link fall
// ============================================================================
#include <algorithm>
#include <map>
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

namespace {

constexpr int kOffsetLo = -24;
constexpr int kOffsetHi = 10;
constexpr int kOffsets = kOffsetHi - kOffsetLo + 1;
constexpr int kStoredLo = 2;
constexpr int kStoredHi = 8;
constexpr int kSingleRounds = kOffsets * (kStoredHi - kStoredLo + 1);
constexpr int kSpreadRounds = 2 * kOffsets;
constexpr int kSeveralRounds = 3 * kOffsets;
constexpr int kSpreadSpan = 20;
constexpr int kStoredPause = 80;
constexpr int kProbeWait = 100;

enum class Rule { kAdded, kStored, kFree };
enum Seen { kAddedSure, kStoredSure, kAddedFree, kStoredFree, kSeenKinds };

struct GrantPacket {
  uint32_t id = 0;
  int vc = 0;
  int stored = 0;
  int flits = 0;
  int out = -1;
  int out_vc = -1;
  int offset = 0;
  Header head;
  uint64_t carried = 0;
  uint64_t credit_at = 0;
  uint64_t offered = 0;
  int heads_out = 0;
};

struct Probe {
  uint32_t id = 0;
  int flits = 0;
  int out = -1;
  int out_vc = -1;
  uint64_t credit_at = 0;
  uint64_t offered = 0;
};

// stored flits in order with no tail or err, then the tail the rule names
bool tail_shape(const Expect& e, int stored, bool added) {
  size_t n = e.rx.size();
  if (n != size_t(stored) + (added ? 1 : 0)) return false;
  for (int i = 0; i < stored; ++i) {
    const Flit& f = e.rx[size_t(i)];
    const Flit& in = e.link[size_t(i)];
    bool last = !added && i == stored - 1;
    bool same = i == 0 ? std::equal(f.data.begin() + 2, f.data.end(), in.data.begin() + 2)
                       : f.data == in.data;
    if (!same || f.head != (i == 0) || f.tail != last || f.err != last) return false;
  }
  if (!added) return true;
  const Flit& t = e.rx.back();
  return t.tail && t.err && !t.head && t.zero_data();
}

}  // namespace

// ----------------------------------------------------------------------------
// Packets of several stored flits granted around a link fall
// ----------------------------------------------------------------------------
// Local input a holds open packets with 2 to 8 flits stored and no tail
// sent, on one VC or on several, when link_up is first seen low in cycle T.
// Every packet has an output reserve of its own, held at zero credits until
// the n credits of the whole packet arrive on in_cr in cycle T + d, with d
// from -24 to 10 so that some heads are offered by T. The first rounds take
// every pair of d and stored flits once on one VC. In the spread rounds the
// stored flits of one VC come 20 to 30 cycles apart from first to last, the
// last 1 to 3 cycles before T, so a head can be offered before its last
// stored flit is in. The other rounds take a random set of VCs with d swept
// on one of them. out_ready of the outputs stays high, falls in a window
// around T, or is low at random. Interface section 6 then gives an added
// tail to every packet whose head is offered by T, and the last stored flit
// as the tail to every packet whose credits arrive no earlier than the
// later of T + 2 and C + 1. Outcomes between the two are counted per d.
//
// The charge of each packet leaves n minus its flits sent in its reserve
// (section 4.2). The outputs hold every flit they take, so a probe of one
// flit more on the same output VC must wait until one more credit comes,
// and then leave on the reserve.
void test_trunc_granted(Harness& h) {
  config_switch(h, kTruncRoles);
  set_neighbor_delays(h);
  h.start();
  h.sb.keep_delivered = true;
  const int a = kTruncInput;
  const uint16_t errors_reg = reg::port_reg(a, reg::kCntErrors);
  std::vector<int> outs;
  for (const LevelRoute& r : kLevelRoute)
    if (std::find(outs.begin(), outs.end(), r.out) == outs.end()) outs.push_back(r.out);

  // round state, seen by the hooks
  std::vector<GrantPacket> cut;
  std::vector<Probe> probes;
  uint64_t t_fall = ~0ULL;
  uint64_t sent = h.tx[a].flits_sent;
  uint64_t last_in = 0;
  bool polling = false;
  uint64_t poll_end = 0;
  int poll_turn = 0;
  std::shared_ptr<AxiOp> poll_op;
  std::vector<Poll> polls;
  std::unique_ptr<AdvertWatch> adv;

  auto find_cut = [&](uint32_t id) -> GrantPacket* {
    for (GrantPacket& c : cut)
      if (c.id == id) return &c;
    return nullptr;
  };
  auto find_probe = [&](uint32_t id) -> Probe* {
    for (Probe& q : probes)
      if (q.id == id) return &q;
    return nullptr;
  };
  auto delivered = [&](uint32_t id) -> const Expect* {
    for (const Expect& x : h.sb.done_list)
      if (x.id == id) return &x;
    return nullptr;
  };

  h.hooks.push_back([&] {
    // last flit taken from the sender
    if (h.tx[a].flits_sent != sent) {
      sent = h.tx[a].flits_sent;
      last_in = h.cycle;
    }

    // first cycle each head is offered on out_valid
    for (int p = 0; p < h.P; ++p) {
      const PortSense& s = h.port_seen(p);
      if (!s.out_valid || !s.out.head) continue;
      GrantPacket* c = find_cut(s.out.data[2]);
      if (c && c->offered == 0) c->offered = h.cycle;
      Probe* q = find_probe(s.out.data[2]);
      if (q && q->offered == 0) q->offered = h.cycle;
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
  for (int o : outs) {
    h.rx[o].on_flit = [&](const Flit& f) {
      if (!f.head) return;
      GrantPacket* c = find_cut(f.data[2]);
      if (c) ++c->heads_out;
    };
  }

  std::map<int, std::array<int, kSeenKinds>> by_offset;
  int count[kSeenKinds] = {};
  int stall_rounds[3] = {};
  for (int round = 0; round < kSingleRounds + kSpreadRounds + kSeveralRounds; ++round) {
    bool spread = round >= kSingleRounds && round < kSingleRounds + kSpreadRounds;
    bool single = round < kSingleRounds + kSpreadRounds;

    // outputs retrained with no credits, holding every flit they take
    for (int o : outs) {
      h.rx[o].advertise = false;
      h.rx[o].manual = true;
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

    // VCs, stored flits and credit offsets
    std::vector<int> vcs;
    if (single) {
      vcs.push_back(h.rng.range(0, kNumVcs - 1));
    } else {
      std::vector<int> all(kNumVcs);
      std::iota(all.begin(), all.end(), 0);
      for (int i = kNumVcs - 1; i > 0; --i)
        std::swap(all[size_t(i)], all[size_t(h.rng.range(0, i))]);
      vcs.assign(all.begin(), all.begin() + h.rng.range(2, kNumVcs));
      std::sort(vcs.begin(), vcs.end());
    }
    int sweep = kOffsetLo + round % kOffsets;
    int swept = h.rng.range(0, int(vcs.size()) - 1);

    // one packet per VC, each on its own output reserve
    cut.assign(vcs.size(), GrantPacket());
    std::vector<TxPacket> pkts;
    std::set<std::pair<int, int>> used;
    int total = 0;
    int span = 0;
    for (size_t i = 0; i < vcs.size(); ++i) {
      int v = vcs[i];
      const LevelRoute& r = kLevelRoute[v & 3];
      Header hd;
      if (!head_for(h, r.out, r.phase, false, false, hd))
        error("testbench: no head for out %d in phase %s", r.out, phase_name(r.phase));
      hd = fill_source(h, hd, a);
      hd.cls = uint32_t(v >> 2);
      int stored = single && !spread ? kStoredLo + round / kOffsets
                                     : h.rng.range(kStoredLo, kStoredHi);
      hd.length = uint32_t(h.rng.range(stored, kMaxPktFlits - 1));
      hd.ordered = 1;
      TxPacket p = h.make_packet(hd, v);
      p.pause_at = stored - 1;
      p.pause_len = kStoredPause;
      if (spread) p.spread = (kSpreadSpan + stored - 2) / (stored - 1) - 1 + h.rng.range(0, 1);
      RouteResult x = predict(h, a, p);
      bool own = used.insert({x.out_port, x.out_vc}).second;
      if (x.kind != RouteResult::kDeliver || x.out_port != r.out || !own)
        error("testbench: packet of input VC %d routes to out %d vc %d (%s)", v, x.out_port,
              x.out_vc, x.why.c_str());
      GrantPacket& c = cut[i];
      c.id = p.id;
      c.vc = v;
      c.stored = stored;
      c.flits = int(p.flits.size());
      c.out = x.out_port;
      c.out_vc = x.out_vc;
      c.offset = int(i) == swept ? sweep : h.rng.range(kOffsetLo, kOffsetHi);
      c.head = hd;
      total += stored;
      span += (stored - 1) * (p.spread + 1) + 1;
      pkts.push_back(std::move(p));
    }

    // The sender takes one stored flit per cycle from the send on, or one
    // per spread + 1 cycles from a lone VC, so the last one is in
    // start + span - 1, gap cycles before the fall. The send waits until
    // the earliest credits can be scheduled.
    if (!spread) span = total;
    int gap = spread || h.rng.chance(0.5) ? h.rng.range(1, 4) : h.rng.range(5, 24);
    const uint64_t start = h.cycle + uint64_t(std::max(0, 1 - span - gap - kOffsetLo));
    t_fall = start + uint64_t(span - 1 + gap);
    for (size_t i = 0; i < cut.size(); ++i) {
      GrantPacket& c = cut[i];
      c.carried = t_fall + i + 1;
      uint64_t at = uint64_t(int64_t(t_fall) + c.offset);
      c.credit_at = h.rx[c.out].schedule({at, c.out_vc, 0, c.flits, false});
    }
    while (h.cycle < start) h.step();
    const uint64_t sent_base = h.tx[a].flits_sent;
    for (TxPacket& p : pkts) h.send(a, std::move(p));

    // out_ready high, low around the fall, or low at random
    int stall = h.rng.range(0, 2);
    ++stall_rounds[stall];
    uint64_t stall_from = t_fall - uint64_t(h.rng.range(0, 8));
    uint64_t stall_to = t_fall + uint64_t(h.rng.range(1, 16));
    for (int o : outs) {
      if (stall == 1)
        h.rx[o].ready_fn = [stall_from, stall_to](uint64_t c) {
          return c < stall_from || c > stall_to;
        };
      if (stall == 2) h.rx[o].stall = 0.5;
    }

    // stored flits in, then the fall
    adv = std::make_unique<AdvertWatch>(h, a, h.tx[a].reserve, h.tx[a].shared);
    h.axi.delay = 0.0;
    polls.clear();
    poll_turn = h.rng.range(0, 1);
    poll_end = t_fall + kPollTo;
    while (h.cycle + kPollFrom < t_fall) h.step();
    polling = true;
    h.run(t_fall - h.cycle);
    if (h.tx[a].flits_sent - sent_base != uint64_t(total) || last_in != start + span - 1)
      error("testbench: %llu flits sent, the last in T %+lld, planned %d and T %+d",
            (unsigned long long)(h.tx[a].flits_sent - sent_base),
            (long long)(last_in - t_fall), total, -gap);
    if (h.tx[a].open_count() != int(cut.size()))
      error("round %d: %d packets open at the sender, expected %zu", round,
            h.tx[a].open_count(), cut.size());
    h.link[a].hold_down = true;
    h.step();
    if (h.link[a].down_since != t_fall)
      error("testbench: input %d went down in %llu, planned %llu", a,
            (unsigned long long)h.link[a].down_since, (unsigned long long)t_fall);

    // every packet out before the link comes back
    h.run_until(
        [&] {
          if (h.cycle < poll_end || poll_op) return false;
          for (const GrantPacket& c : cut)
            if (!delivered(c.id)) return false;
          return true;
        },
        800, "the cut packets out");
    polling = false;
    h.axi.delay = 0.25;
    for (int o : outs) {
      h.rx[o].ready_fn = nullptr;
      h.rx[o].stall = 0.0;
    }
    h.run(uint64_t(h.rng.range(0, 20)));
    h.link[a].hold_down = false;
    h.run_until([&] { return adv->ended(); }, 2000, "the advertisement of the input");
    adv.reset();
    h.read_log();

    // shape of each packet
    static const char* const kStallName[3] = {"", ", out_ready low around T",
                                              ", out_ready low at random"};
    info("round %d: %zu VCs, %d stored flits in %d cycles, fall %d cycles after the last%s",
         round, cut.size(), total, span, gap, kStallName[stall]);
    for (const GrantPacket& c : cut) {
      const Expect* e = delivered(c.id);
      uint64_t boundary = std::max(t_fall + 2, c.carried + 1);
      Rule want = Rule::kFree;
      if (c.offered != 0 && c.offered <= t_fall)
        want = Rule::kAdded;
      else if (c.credit_at >= boundary)
        want = Rule::kStored;
      long long credit = (long long)(c.credit_at - t_fall);
      long long offered = c.offered ? (long long)(c.offered - t_fall) : 0;
      if (c.offered != 0 && c.offered <= c.credit_at)
        error("round %d: head of input VC %d offered in T %+lld, its credits arrived in T %+lld "
              "(interface section 4.2)",
              round, c.vc, offered, credit);
      if (c.heads_out != 1 || !e) {
        error("round %d: packet %u of input VC %d left %d times on out %d", round, c.id, c.vc,
              c.heads_out, c.out);
        continue;
      }
      bool added = tail_shape(*e, c.stored, true);
      bool stored_tail = tail_shape(*e, c.stored, false);
      info("  vc %d: %d stored of %d, credits in T %+lld, C = T + %llu, head offered in T "
           "%+lld, %zu flits out on %d vc %d pool %d",
           c.vc, c.stored, c.flits, credit, (unsigned long long)(c.carried - t_fall), offered,
           e->rx.size(), e->rx_port, e->rx_vc, e->rx_pool);
      if (e->rx_port != c.out || e->rx_vc != c.out_vc)
        error("round %d: packet of input VC %d left on out %d vc %d, expected out %d vc %d",
              round, c.vc, e->rx_port, e->rx_vc, c.out, c.out_vc);
      if (e->rx_pool != 0)
        error("round %d: packet of input VC %d left on pool %d, its reserve held all %d "
              "credits (interface section 4.2)",
              round, c.vc, e->rx_pool, c.flits);
      const Flit& last = e->rx.back();
      if (want == Rule::kAdded && !added)
        error("round %d: packet of input VC %d with %d stored flits, head offered in T %+lld, "
              "left %zu flits ending with %s, expected its stored flits and an added tail of "
              "zero data with err (interface section 6, first case)",
              round, c.vc, c.stored, offered, e->rx.size(), flit_str(last).c_str());
      if (want == Rule::kStored && !stored_tail)
        error("round %d: packet of input VC %d with %d stored flits, credits in T %+lld and "
              "C = T + %llu, left %zu flits ending with %s, expected its last stored flit as "
              "the tail with err (interface section 6, second case)",
              round, c.vc, c.stored, credit, (unsigned long long)(c.carried - t_fall),
              e->rx.size(), flit_str(last).c_str());
      if (want == Rule::kFree && !added && !stored_tail)
        error("round %d: packet of input VC %d with %d stored flits left %zu flits ending with "
              "%s, expected the stored flits with the last as the tail or an added tail "
              "(interface section 6)",
              round, c.vc, c.stored, e->rx.size(), flit_str(last).c_str());
      Seen kind = want == Rule::kAdded    ? kAddedSure
                  : want == Rule::kStored ? kStoredSure
                  : added                 ? kAddedFree
                                          : kStoredFree;
      ++count[kind];
      by_offset[int(credit)][kind]++;
    }

    // TRUNC_DOWN events: log order, counter and log timing
    std::vector<reg::LogEntry> got(h.log.begin() + long(log_base), h.log.end());
    bool order = got.size() == cut.size();
    for (size_t i = 0; order && i < got.size(); ++i)
      order = got[i].code == kTruncDown && got[i].port == a && got[i].vc == cut[i].vc;
    if (!order) {
      std::string s, want;
      for (const reg::LogEntry& x : got)
        s += std::string(" ") + ev_name(x.code) + "/" + std::to_string(x.port) + "/" +
             std::to_string(x.vc);
      for (const GrantPacket& c : cut) want += " " + std::to_string(c.vc);
      error("round %d: log after the fall holds%s, expected TRUNC_DOWN of port %d for VCs%s in "
            "order",
            round, s.c_str(), a, want.c_str());
    }
    for (const Poll& p : polls) {
      bool counter = p.addr == errors_reg;
      int lead = counter ? kCounterLead : kLogLead;
      int shown = 0;
      for (size_t i = 0; i < cut.size(); ++i)
        if (p.accepted >= t_fall + uint64_t(lead) + i) ++shown;
      uint32_t want = counter ? errors_base + uint32_t(shown) : uint32_t(shown);
      if (p.data != want)
        error("round %d: %s read accepted in T %+lld returns 0x%08x, expected 0x%08x "
              "(interface section 7.4)",
              round, counter ? "CNT_ERRORS" : "ERRLOG_STATUS",
              (long long)(p.accepted - t_fall), p.data, want);
    }
    uint32_t errors_now = h.read_ok(errors_reg);
    if (errors_now != errors_base + uint32_t(cut.size()))
      error("round %d: CNT_ERRORS of port %d rose by %u, expected %zu", round, a,
            errors_now - errors_base, cut.size());

    // reserve left by each charge, once the paused VCs are free again
    while (h.cycle <= start + uint64_t(span + kStoredPause) + 1) h.step();
    probes.clear();
    for (const GrantPacket& c : cut) {
      const Expect* e = delivered(c.id);
      if (!e) continue;
      int left = c.flits - int(e->rx.size());
      if (left < 0 || left >= kMaxPktFlits) {
        error("round %d: packet of input VC %d sent %zu flits on a charge of %d", round, c.vc,
              e->rx.size(), c.flits);
        continue;
      }
      Header hd = c.head;
      hd.length = uint32_t(left);
      TxPacket p = h.make_packet(hd, c.vc);
      Probe q;
      q.id = p.id;
      q.flits = left + 1;
      q.out = c.out;
      q.out_vc = c.out_vc;
      probes.push_back(q);
      h.send(a, std::move(p));
    }
    h.run(kProbeWait);
    for (Probe& q : probes) {
      if (q.offered != 0)
        error("round %d: probe of %d flits on out %d vc %d offered with no credit beyond the "
              "%d that the cut packet left (interface section 4.2)",
              round, q.flits, q.out, q.out_vc, q.flits - 1);
      q.credit_at = h.rx[q.out].schedule({h.cycle, q.out_vc, 0, 1, false});
    }
    h.run_until(
        [&] {
          for (const Probe& q : probes)
            if (!delivered(q.id)) return false;
          return true;
        },
        600, "the probes out");
    for (const Probe& q : probes) {
      const Expect* e = delivered(q.id);
      if (!e) continue;
      if (q.offered <= q.credit_at)
        error("round %d: probe of %d flits on out %d vc %d offered in %llu, before its last "
              "credit arrived in %llu (interface section 4.2)",
              round, q.flits, q.out, q.out_vc, (unsigned long long)q.offered,
              (unsigned long long)q.credit_at);
      if (e->rx_port != q.out || e->rx_vc != q.out_vc || e->rx_pool != 0)
        error("round %d: probe left on out %d vc %d pool %d, expected out %d vc %d pool 0", round,
              e->rx_port, e->rx_vc, e->rx_pool, q.out, q.out_vc);
    }
    h.sb.done_list.clear();
  }

  info("stalls: %d rounds with out_ready high, %d low around T, %d low at random",
       stall_rounds[0], stall_rounds[1], stall_rounds[2]);
  info("outcomes by credit cycle: first case, second case, free with an added tail, free "
       "with the last stored flit as tail");
  for (const auto& kv : by_offset)
    info("  T %+3d: %3d %3d %3d %3d", kv.first, kv.second[kAddedSure], kv.second[kStoredSure],
         kv.second[kAddedFree], kv.second[kStoredFree]);
  info("outcomes: %d first case, %d second case, %d free with an added tail, %d free with the "
       "last stored flit as tail",
       count[kAddedSure], count[kStoredSure], count[kAddedFree], count[kStoredFree]);
  if (count[kAddedSure] == 0 || count[kStoredSure] == 0)
    error("testbench: a case of interface section 6 was never reached (%d first, %d second)",
          count[kAddedSure], count[kStoredSure]);

  // outputs advertised again for the end checks
  for (int o : outs) {
    h.rx[o].on_flit = nullptr;
    h.rx[o].advertise = true;
    h.rx[o].manual = false;
    h.link[o].down_until = h.cycle + 20;
  }
  h.run(2);
  h.wait_links_up();
  h.finish();
}

}  // namespace tb
