// ============================================================================
// test_swap.cpp : ordered flows across bank swaps
// ============================================================================
#include <algorithm>
#include <deque>
#include <map>

#include "test_lib.h"

namespace tb {

static const std::vector<int> kAllEndpoints = {kEndpoint};

// Hang bound: the first packet of a flow on its new output must leave within
// the longest head wait of the performance figures after the old output is
// empty. It is a limit for a hung flow, not a latency figure.
constexpr uint64_t kResumeBound = 640;

// Heads sent this close to a BANK_CTRL write may be routed by either bank.
constexpr uint64_t kSwapMargin = 16;

// ----------------------------------------------------------------------------
// Ordered packets, where they leave and which bank routed them
// ----------------------------------------------------------------------------
class FlowWatch {
 public:
  struct Sent {
    uint32_t id = 0;
    int in = 0;
    int vc = 0;
    int flow = 0;
    uint64_t sent = 0;
    int port = -1;
    int leaves = 0;
    uint64_t head = 0;
    uint64_t tail = 0;
  };

  struct Flow {
    int in = 0;
    int endpoint = 0;
    int cls = 0;
    std::vector<uint32_t> ids;
  };

  // A swap: heads sent from open to close may take either bank, and a
  // flow's output tells the two apart where the banks differ.
  struct Swap {
    uint64_t open = 0;
    uint64_t close = 0;
    std::vector<int> old_port;
    std::vector<int> new_port;
  };

  explicit FlowWatch(Harness& h) : h_(h) {
    h.sb.on_head_out = [this](const Expect& e, int port) {
      auto it = sent_.find(e.id);
      if (it == sent_.end()) return;
      ++it->second.leaves;
      it->second.port = port;
      it->second.head = g_cycle;
    };
    h.sb.on_tail_out = [this](const Expect& e, int) {
      auto it = sent_.find(e.id);
      if (it != sent_.end()) it->second.tail = g_cycle;
    };
    for (int p = 0; p < h.P; ++p) {
      h.tx[size_t(p)].on_head = [this](const TxPacket& pkt) {
        auto it = sent_.find(pkt.id);
        if (it != sent_.end()) it->second.sent = g_cycle;
      };
    }
  }

  int add(int in, int endpoint, int cls) {
    Flow f;
    f.in = in;
    f.endpoint = endpoint;
    f.cls = cls;
    flows_.push_back(f);
    return int(flows_.size()) - 1;
  }

  // queues the next ordered packet of flow f at its sender
  uint32_t send(int f, int length) {
    Flow& fl = flows_[size_t(f)];
    Header hd;
    hd.dst_group = h_.cfg.my_group;
    hd.dst_switch = h_.cfg.my_switch;
    hd.dst_endpoint = uint32_t(fl.endpoint);
    hd = fill_source(h_, hd, fl.in);
    hd.cls = uint32_t(fl.cls);
    hd.length = uint32_t(length);
    hd.ordered = 1;
    TxPacket p = h_.make_packet(hd, fl.cls << 2);
    Sent s;
    s.id = p.id;
    s.in = fl.in;
    s.vc = p.vc;
    s.flow = f;
    sent_[p.id] = s;
    fl.ids.push_back(p.id);
    h_.send(fl.in, std::move(p));
    return s.id;
  }

  void add_swap(const Swap& s) { swaps_.push_back(s); }

  const Flow& flow(int f) const { return flows_[size_t(f)]; }
  const Sent& packet(uint32_t id) const { return sent_.at(id); }
  int count() const { return int(flows_.size()); }
  int size(int f) const { return int(flows_[size_t(f)].ids.size()); }

  int on_port(int f, int port) const {
    int n = 0;
    for (uint32_t id : flows_[size_t(f)].ids)
      if (sent_.at(id).leaves && sent_.at(id).port == port) ++n;
    return n;
  }

  // ordered packets of flows that were sent before `before` and have not left
  int waiting_sent_before(uint64_t before) const {
    int n = 0;
    for (const auto& kv : sent_)
      if (kv.second.sent && kv.second.sent < before && !kv.second.tail) ++n;
    return n;
  }

  // Every packet leaves at most once, and the heads of a flow leave in the
  // order the packets were sent. Returns the number of faults.
  int check_flow(int f) const {
    const Flow& fl = flows_[size_t(f)];
    int faults = 0;
    const Sent* latest = nullptr;
    for (size_t i = 0; i < fl.ids.size(); ++i) {
      const Sent& s = sent_.at(fl.ids[i]);
      if (s.leaves > 1) {
        error("flow in %d to endpoint %d: packet %u leaves %d times", fl.in, fl.endpoint, s.id,
              s.leaves);
        ++faults;
      }
      if (s.leaves == 0) continue;
      if (latest && s.head < latest->head) {
        if (++faults <= 4)
          error("flow in %d to endpoint %d: packet %u (sent %zu of %zu) leaves out %d at %llu, "
                "before packet %u, sent earlier, which left out %d at %llu",
                fl.in, fl.endpoint, s.id, i + 1, fl.ids.size(), s.port,
                (unsigned long long)s.head, latest->id, latest->port,
                (unsigned long long)latest->head);
      }
      if (!latest || s.head > latest->head) latest = &s;
    }
    if (faults > 4) info("flow in %d: %d order faults in all", fl.in, faults);
    return faults;
  }

  // Bank generation of a packet: the number of swaps before its head, or -1
  // when its head went in during a swap and its output does not tell.
  int generation(const Sent& s) const {
    int g = 0;
    for (const Swap& w : swaps_) {
      if (s.sent < w.open) return g;
      if (s.sent <= w.close) {
        if (!s.leaves || size_t(s.flow) >= w.old_port.size()) return -1;
        int o = w.old_port[size_t(s.flow)];
        int n = w.new_port[size_t(s.flow)];
        if (o == n) return -1;
        if (s.port == o) return g;
        if (s.port == n) return g + 1;
        return -1;
      }
      ++g;
    }
    return g;
  }

  // At every input VC, a packet routed by the new bank of a swap leaves
  // after the tails of all packets that the input VC routed by the old bank.
  // The hold is per input VC, so flows of one input on two VCs are checked
  // apart.
  int check_inputs(int ports) const {
    int faults = 0;
    for (int in = 0; in < ports; ++in) {
      for (int vc = 0; vc < kNumVcs; ++vc) {
        for (size_t k = 0; k < swaps_.size(); ++k) {
          const Sent* old_last = nullptr;
          const Sent* new_first = nullptr;
          for (const auto& kv : sent_) {
            const Sent& s = kv.second;
            if (s.in != in || s.vc != vc || !s.leaves) continue;
            int g = generation(s);
            if (g == int(k) && (!old_last || s.tail > old_last->tail)) old_last = &s;
            if (g == int(k) + 1 && (!new_first || s.head < new_first->head)) new_first = &s;
          }
          if (!old_last || !new_first || new_first->head > old_last->tail) continue;
          ++faults;
          error("in %d vc %d, swap %zu: new-bank packet %u (flow %d) leaves out %d at %llu, "
                "old-bank packet %u (flow %d) ends on out %d at %llu",
                in, vc, k + 1, new_first->id, new_first->flow, new_first->port,
                (unsigned long long)new_first->head, old_last->id, old_last->flow,
                old_last->port, (unsigned long long)old_last->tail);
        }
      }
    }
    return faults;
  }

 private:
  Harness& h_;
  std::deque<Flow> flows_;
  std::map<uint32_t, Sent> sent_;
  std::vector<Swap> swaps_;
};

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
static void write_entry(Harness& h, int bank, int endpoint, int port) {
  h.cfg.bank[bank].ep[endpoint] = {uint8_t(port), true, true};
  h.program_table_entry(bank, reg::kTblEndpoint, endpoint);
}

// Writes BANK_CTRL with the scoreboard's window open around the write.
static int select_bank(Harness& h, int bank, FlowWatch::Swap* swap) {
  h.sb.set_swap_window(true);
  if (swap) swap->open = h.cycle;
  h.run(kSwapMargin);
  int resp = h.write(reg::kBankCtrl, uint32_t(bank));
  if (resp == reg::kOkay) h.cfg.selected = bank;
  h.run(kSwapMargin);
  if (swap) swap->close = h.cycle;
  h.sb.set_swap_window(false);
  return resp;
}

// cycle of the first BANK_CTRL read with the done bit, 0 when none in limit
static uint64_t wait_done(Harness& h, uint64_t limit, const char* what) {
  uint64_t t0 = h.cycle;
  while (h.cycle - t0 < limit) {
    uint32_t v = h.read_ok(reg::kBankCtrl);
    if ((v & 1) != uint32_t(h.cfg.selected))
      error("%s: BANK_CTRL reads 0x%x, bank %d selected", what, v, h.cfg.selected);
    if (v & reg::kBankDone) return h.cycle;
  }
  error("%s: BANK_CTRL done bit not set in %llu cycles", what, (unsigned long long)limit);
  return 0;
}

static bool ports_use(Harness& h, int bank) {
  bool all = true;
  for (int p = 0; p < h.P; ++p)
    if (((h.read_ok(reg::port_reg(p, reg::kPortStatus)) >> 2) & 1) != uint32_t(bank)) all = false;
  return all;
}

// ----------------------------------------------------------------------------
// Old output stalled for 2,000 cycles across the swap, new output idle
// ----------------------------------------------------------------------------
// The first phase queues more old-bank packets than the request window of
// the input VC holds, the second so few that the new-bank packets request
// while the old output is still stalled.
void test_swap_stall(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int in = 0;
  const int a = 1;
  const int b = 2;
  const int c = 3;
  const int endpoint = 24;
  const int new_count = 24;
  const int other_count = 8;
  const uint64_t stall = 2000;
  h.cfg.bank[1].ep[endpoint].port = uint8_t(a);
  h.cfg.bank[0].ep[endpoint].port = uint8_t(b);
  FlowWatch w(h);
  int f = w.add(in, endpoint, 0);
  h.start();
  h.program_bank(0);
  h.sb.keep_delivered = true;
  const int fresh_count = 4;

  int want = 0;
  int queued = 0;
  h.hooks.push_back([&] {
    if (queued == want || h.tx[in].queue[0].size() >= 2) return;
    w.send(f, h.rng.range(0, 8));
    ++queued;
  });

  // The fresh input routed no ordered packet with the old bank, so its
  // ordered packets to the same endpoint are not held.
  struct Phase {
    int old_port;
    int new_port;
    int old_count;
    int fresh;
  };
  const Phase phases[] = {{a, b, 24, 3}, {b, a, 3, 2}};
  for (const Phase& ph : phases) {
    int nb = 1 - h.cfg.selected;
    int first = queued;

    // flow toward the old output with that output stalled
    uint64_t release = h.cycle + stall;
    h.rx[ph.old_port].ready_fn = [release](uint64_t t) { return t >= release; };
    want += ph.old_count;
    h.run_until([&] { return queued == want && h.tx[in].idle(); }, 4000,
                "the old-bank packets sent");
    h.run(200);

    // swap while the flow keeps going
    FlowWatch::Swap sw;
    sw.old_port = {ph.old_port};
    sw.new_port = {ph.new_port};
    want += new_count;
    if (select_bank(h, nb, &sw) != reg::kOkay) error("BANK_CTRL write refused");
    w.add_swap(sw);

    int fresh = w.add(ph.fresh, endpoint, 0);
    for (int k = 0; k < fresh_count; ++k) w.send(fresh, h.rng.range(0, 8));

    // unordered packets of the same input on another VC are never held
    std::vector<uint32_t> others;
    for (int k = 0; k < other_count; ++k) {
      TxPacket p = eject_packet(h, in, c, 1, h.rng.range(0, 8));
      others.push_back(p.id);
      h.send(in, std::move(p));
    }
    h.run_until([&] { return queued == want && h.tx[in].idle(); }, 4000,
                "the new-bank packets sent");

    // done only once the old-bank packets have left
    uint64_t done_at = wait_done(h, stall + 3000, "swap");

    // every packet out within the hang bound after the release
    uint64_t limit = (release > h.cycle ? release - h.cycle : 0) + 2000;
    const FlowWatch::Flow& fl = w.flow(f);
    h.run_until([&] {
      for (int i = first; i < want; ++i)
        if (!w.packet(fl.ids[size_t(i)]).tail) return false;
      return true;
    }, limit, "every packet of the flow to leave");
    int others_out = 0;
    for (const Expect& e : h.sb.done_list)
      if (std::find(others.begin(), others.end(), e.id) != others.end() && e.t_tail < release)
        ++others_out;
    if (others_out != other_count)
      error("%d of %d unordered packets to output %d left while output %d was stalled",
            others_out, other_count, c, ph.old_port);
    int fresh_out = 0;
    for (uint32_t id : w.flow(fresh).ids)
      if (w.packet(id).tail && w.packet(id).tail < release) ++fresh_out;
    if (fresh_out != fresh_count)
      error("%d of %d ordered packets of input %d, which routed none with the old bank, left "
            "while output %d was stalled",
            fresh_out, fresh_count, ph.fresh, ph.old_port);

    int on_old = 0;
    int on_new = 0;
    uint64_t old_tail = 0;
    uint64_t new_head = ~0ULL;
    for (int i = first; i < want; ++i) {
      const FlowWatch::Sent& s = w.packet(fl.ids[size_t(i)]);
      if (s.port == ph.old_port) {
        ++on_old;
        old_tail = std::max(old_tail, s.tail);
      } else if (s.port == ph.new_port) {
        ++on_new;
        new_head = std::min(new_head, s.head);
      }
    }
    info("output %d stalled until %llu: swap answered at %llu, done read at %llu, %d packets "
         "on %d (last tail %llu), %d on %d (first head %llu)",
         ph.old_port, (unsigned long long)release, (unsigned long long)(sw.close - kSwapMargin),
         (unsigned long long)done_at, on_old, ph.old_port, (unsigned long long)old_tail, on_new,
         ph.new_port, (unsigned long long)new_head);
    if (on_old < ph.old_count)
      error("only %d packets on output %d, %d were routed there before the swap", on_old,
            ph.old_port, ph.old_count);
    if (on_new == 0) error("no packet of the flow on output %d", ph.new_port);
    if (on_new > 0 && on_old > 0) {
      if (new_head <= old_tail)
        error("first packet on output %d leaves at %llu, the last one on output %d ends at %llu",
              ph.new_port, (unsigned long long)new_head, ph.old_port,
              (unsigned long long)old_tail);
      else if (new_head - old_tail > kResumeBound)
        error("flow resumes on output %d %llu cycles after output %d is empty, bound %llu",
              ph.new_port, (unsigned long long)(new_head - old_tail), ph.old_port,
              (unsigned long long)kResumeBound);
      else
        info("flow resumes on output %d %llu cycles after output %d is empty", ph.new_port,
             (unsigned long long)(new_head - old_tail), ph.old_port);
    }
    if (done_at && done_at <= old_tail)
      error("done bit read at %llu, before the last old-bank packet ended at %llu",
            (unsigned long long)done_at, (unsigned long long)old_tail);
    h.rx[ph.old_port].ready_fn = nullptr;
    h.drain();
    h.read_log();
  }
  for (int k = 0; k < w.count(); ++k) w.check_flow(k);
  w.check_inputs(h.P);
  h.finish();
}

// ----------------------------------------------------------------------------
// Two swaps in quick succession, flows moving between three outputs
// ----------------------------------------------------------------------------
// Moving flow k leaves input k % 3 for output 1 + (k + k / 3 + m) % 3 under
// mapping m, so input 0 has two ordered flows on two VCs and two outputs.
// Input 3 keeps one flow on output 0, and every input adds unordered packets.
void test_swap_twice(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int moving = 4;
  const int flow_base = 20;
  const int poison = 8;
  const int fixed = 9;
  const int spare = 10;
  auto out_of = [](int k, int m) { return 1 + (k + k / 3 + m) % 3; };
  int map_of[2] = {0, 0};
  for (int bank = 0; bank < 2; ++bank) {
    for (int k = 0; k < moving; ++k)
      h.cfg.bank[bank].ep[flow_base + k].port = uint8_t(out_of(k, 0));
    h.cfg.bank[bank].ep[fixed].port = 0;
  }
  FlowWatch w(h);
  for (int k = 0; k < moving; ++k) w.add(k % 3, flow_base + k, k & 1);
  w.add(3, fixed, 1);
  h.start();
  h.program_bank(0);

  // stall windows on the flow outputs, short stalls everywhere
  uint64_t stall_until[4] = {0, 0, 0, 0};
  for (int p = 0; p < h.P; ++p) {
    Rng* rng = &h.rng;
    uint64_t* until = &stall_until[p % 4];
    h.rx[p].ready_fn = [rng, until](uint64_t t) { return t >= *until && !rng->chance(0.05); };
  }

  bool running = true;
  std::vector<int> free_endpoints;
  for (int e = 0; e < kEpSpecial; ++e)
    if (e < flow_base || e >= flow_base + moving) free_endpoints.push_back(e);
  h.hooks.push_back([&] {
    if (!running) return;
    for (int f = 0; f < w.count(); ++f) {
      const FlowWatch::Flow& fl = w.flow(f);
      if (h.tx[fl.in].queue[fl.cls << 2].size() < 2 && h.rng.chance(0.2))
        w.send(f, h.rng.range(0, 8));
    }
    for (int p = 0; p < h.P; ++p) {
      if (h.tx[p].queued() >= 4 || !h.rng.chance(0.1)) continue;
      Header hd;
      hd.dst_group = h.cfg.my_group;
      hd.dst_switch = h.cfg.my_switch;
      int pick = h.rng.range(0, int(free_endpoints.size()) - 1);
      hd.dst_endpoint = uint32_t(free_endpoints[size_t(pick)]);
      hd = fill_source(h, hd, p);
      hd.cls = uint32_t(h.rng.range(0, 1));
      hd.length = uint32_t(h.rng.range(0, 8));
      h.send(p, h.make_packet(hd, int(hd.cls << 2)));
    }
  });
  h.run(600);

  auto swap_record = [&](int from, int to) {
    FlowWatch::Swap s;
    for (int k = 0; k < w.count(); ++k) {
      s.old_port.push_back(k < moving ? out_of(k, map_of[from]) : 0);
      s.new_port.push_back(k < moving ? out_of(k, map_of[to]) : 0);
    }
    return s;
  };

  enum Variant { kAfterDone, kBeforeDone, kSingle };
  const Variant plan[] = {kAfterDone, kBeforeDone, kSingle, kAfterDone,
                          kBeforeDone, kSingle,    kAfterDone, kBeforeDone};
  int round = 0;
  int refused = 0;
  for (Variant v : plan) {
    int sel = h.cfg.selected;
    int nb = 1 - sel;

    // the other bank takes a new mapping of the moving flows
    int m = (map_of[sel] + (v == kAfterDone ? 2 : 1)) % 3;
    for (int k = 0; k < moving; ++k) write_entry(h, nb, flow_base + k, out_of(k, m));
    map_of[nb] = m;

    // the current outputs of the flows stall for different times, and for
    // long enough that a second write comes before the done bit
    for (int k = 0; k < moving; ++k) {
      int o = out_of(k, map_of[sel]);
      int low = v == kBeforeDone ? 400 : 0;
      stall_until[o] = h.cycle + uint64_t(h.rng.range(low, 900));
    }
    h.run(uint64_t(h.rng.range(100, 300)));

    FlowWatch::Swap first = swap_record(sel, nb);
    if (select_bank(h, nb, &first) != reg::kOkay)
      error("round %d: BANK_CTRL write answered SLVERR with the done bit set", round);
    w.add_swap(first);

    if (v == kAfterDone) {
      // the second write right after the done bit
      wait_done(h, 5000, "first swap");
      FlowWatch::Swap second = swap_record(nb, sel);
      if (select_bank(h, sel, &second) != reg::kOkay)
        error("round %d: BANK_CTRL write right after the done bit refused", round);
      w.add_swap(second);
    } else if (v == kBeforeDone) {
      // refused while the old-bank packets have not left
      uint64_t t = h.cycle;
      h.sb.set_swap_window(true);
      int resp = h.write(reg::kBankCtrl, uint32_t(sel));
      h.run(kSwapMargin);
      h.sb.set_swap_window(false);
      int waiting = w.waiting_sent_before(first.open);
      info("round %d: second BANK_CTRL write %llu cycles after the first was answered, %d "
           "old-bank ordered packets not left, answered %s",
           round, (unsigned long long)(t - (first.close - kSwapMargin)), waiting,
           resp == reg::kOkay ? "OKAY" : "SLVERR");
      if (resp != reg::kOkay && resp != reg::kSlverr)
        error("round %d: BANK_CTRL write answered %d", round, resp);
      if (resp == reg::kSlverr) {
        ++refused;
      } else if (waiting > 0) {
        error("round %d: BANK_CTRL write accepted with %d old-bank ordered packets not left",
              round, waiting);
        h.cfg.selected = sel;
        FlowWatch::Swap back = swap_record(nb, sel);
        back.open = t;
        back.close = h.cycle;
        w.add_swap(back);
      }
      uint32_t ctrl = h.read_ok(reg::kBankCtrl);
      if ((ctrl & 1) != uint32_t(h.cfg.selected))
        error("round %d: BANK_CTRL reads 0x%x after the refused write", round, ctrl);
    }
    int last = h.cfg.selected;
    int other = 1 - last;

    // the selected bank refuses writes, and a write that took effect would
    // show as a wrong route of the unordered packets to the poison endpoint
    PortEntry pe = h.cfg.bank[last].ep[poison];
    pe.port = uint8_t((pe.port + 1) % h.P);
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, poison, last));
    int resp = h.write(reg::kTblData, pe.encode());
    if (resp != reg::kSlverr)
      error("round %d: write to the selected bank %d answered %d, expected SLVERR", round, last,
            resp);

    // the other bank refuses writes only while an input still uses it
    bool done_before = h.read_ok(reg::kBankCtrl) & reg::kBankDone;
    pe = h.cfg.bank[other].ep[poison];
    pe.port = uint8_t((pe.port + 1) % h.P);
    h.write_ok(reg::kTblAddr, reg::tbl_addr(reg::kTblEndpoint, poison, other));
    resp = h.write(reg::kTblData, pe.encode());
    bool moved = ports_use(h, last);
    if (resp == reg::kOkay) {
      h.cfg.bank[other].ep[poison] = pe;
      if (!moved)
        error("round %d: write to bank %d accepted while an input still used it", round, other);
    } else if (resp == reg::kSlverr) {
      if (done_before) error("round %d: write to bank %d refused after the done bit", round, other);
    } else {
      error("round %d: table write answered %d", round, resp);
    }

    // done, then the other bank takes writes again
    wait_done(h, 5000, "last swap of the round");
    if (!ports_use(h, last))
      error("round %d: an input does not use bank %d after done", round, last);
    write_entry(h, other, spare, round % h.P);
    info("round %d: %s, bank %d selected, table write to bank %d right after the swap "
         "answered %s",
         round,
         v == kSingle       ? "one swap"
         : v == kAfterDone  ? "second swap after done"
                            : "second swap before done",
         last, other, resp == reg::kOkay ? "OKAY" : "SLVERR");
    h.run(uint64_t(h.rng.range(600, 1000)));
    h.read_log();
    ++round;
  }
  running = false;
  for (auto& t : stall_until) t = 0;
  h.drain();

  int faults = 0;
  for (int f = 0; f < w.count(); ++f) {
    faults += w.check_flow(f);
    const FlowWatch::Flow& fl = w.flow(f);
    std::string outs;
    for (int p = 0; p < h.P; ++p) outs += " " + std::to_string(w.on_port(f, p));
    info("flow in %d to endpoint %d: %d packets, per output%s", fl.in, fl.endpoint, w.size(f),
         outs.c_str());
  }
  faults += w.check_inputs(h.P);
  for (int k = 0; k < moving; ++k) {
    int used = 0;
    for (int p = 1; p < 4; ++p) used += w.on_port(k, p) > 0;
    if (used < 3) error("flow %d left on %d outputs only, expected 3", k, used);
  }
  info("order faults in ordered packets: %d, BANK_CTRL writes refused before done: %d", faults,
       refused);
  h.finish();
}

// ----------------------------------------------------------------------------
// Old output down with the flow granted toward it, and the swap around it
// ----------------------------------------------------------------------------
void test_swap_down(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int in = 0;
  const int a = 1;
  const int b = 2;
  const int c = 3;
  const int endpoint = 24;
  const int batch = 10;
  const int few = 3;
  h.cfg.bank[1].ep[endpoint].port = uint8_t(a);
  FlowWatch w(h);
  int f = w.add(in, endpoint, 0);
  h.start();
  // A step can raise more events than the 16 entries of the log hold, when
  // short packets put many heads into the swap window, so lost entries are
  // taken from the drop counters.
  h.allow_log_loss = true;

  int want = 0;
  int queued = 0;
  h.hooks.push_back([&] {
    if (queued == want || h.tx[in].queue[0].size() >= 2) return;
    w.send(f, h.rng.range(0, 8));
    ++queued;
  });
  auto drops_of = [&](int port) {
    return int64_t(h.read_ok(reg::port_reg(port, reg::kCntDrops)));
  };

  // a few old-bank packets let the new-bank ones request before the drop
  struct Step {
    int old_port;
    int new_port;
    bool down_first;
    int old_count;
  };
  const Step steps[] = {{a, b, true, batch}, {b, c, false, few}, {c, a, false, batch}};
  for (const Step& st : steps) {
    int sel = h.cfg.selected;
    int nb = 1 - sel;
    int first_old = queued;
    size_t log_before = h.log.size();
    uint32_t lost_before = h.log_lost;
    int64_t out_drops_before = drops_of(st.old_port);
    int64_t in_drops_before = drops_of(in);
    write_entry(h, nb, endpoint, st.new_port);

    // flow toward the old output, which holds it granted and unsent
    h.rx[st.old_port].ready_fn = [](uint64_t) { return false; };
    want += st.old_count;
    h.run_until([&] { return queued == want && h.tx[in].idle(); }, 4000, "the old-bank packets");
    h.run(200);

    auto take_down = [&] {
      h.link[st.old_port].hold_down = true;
      h.run_until([&] { return !h.link[st.old_port].core_up; }, 100, "the old output down");
      // the link layer takes and drops what is offered while the port is down
      h.rx[st.old_port].ready_fn = nullptr;
      info("output %d down at %llu", st.old_port,
           (unsigned long long)h.link[st.old_port].down_since);
    };
    if (st.down_first) take_down();

    // swap, and the flow goes on
    FlowWatch::Swap sw;
    sw.old_port = {st.old_port};
    sw.new_port = {st.new_port};
    want += 2 * batch;
    if (select_bank(h, nb, &sw) != reg::kOkay) error("BANK_CTRL write refused");
    w.add_swap(sw);
    int first_sure = queued;
    if (!st.down_first) {
      h.run(100);
      take_down();
    }
    uint64_t done_at = wait_done(h, 5000, "swap");
    h.read_log();
    uint64_t down_at = h.link[st.old_port].down_since;
    uint64_t from = std::max(sw.close, down_at);
    h.run_until([&] { return queued == want && h.tx[in].idle(); }, 4000, "the new-bank packets");

    // packets sent after the swap all leave on the new output
    const FlowWatch::Flow& fl = w.flow(f);
    h.run_until([&] {
      for (int i = first_sure; i < want; ++i)
        if (!w.packet(fl.ids[size_t(i)]).tail) return false;
      return true;
    }, 4000, "the new-bank packets to leave");
    h.read_log();
    uint64_t resume = ~0ULL;
    for (int i = first_old; i < want; ++i) {
      const FlowWatch::Sent& s = w.packet(fl.ids[size_t(i)]);
      if (!s.leaves) continue;
      if (s.port == st.old_port)
        error("packet %u leaves on output %d, which was stalled and then down", s.id, st.old_port);
      if (i >= first_sure && s.port != st.new_port)
        error("packet %u sent after the swap leaves on output %d, expected %d", s.id, s.port,
              st.new_port);
      if (s.port == st.new_port) resume = std::min(resume, s.head);
    }
    info("output %d down %s the swap at %llu, done read at %llu, flow resumes on %d at %llu",
         st.old_port, st.down_first ? "before" : "after", (unsigned long long)down_at,
         (unsigned long long)done_at, st.new_port, (unsigned long long)resume);
    if (done_at && done_at <= down_at)
      error("done bit read at %llu, before the old-bank packets were discarded at %llu",
            (unsigned long long)done_at, (unsigned long long)down_at);
    if (resume == ~0ULL)
      error("the flow does not resume on output %d", st.new_port);
    else if (resume <= down_at)
      error("packet on output %d at %llu, before the old-bank packets were discarded at %llu",
            st.new_port, (unsigned long long)resume, (unsigned long long)down_at);
    else if (resume > from + kResumeBound)
      error("the flow resumes on output %d %llu cycles after the swap and the link drop, "
            "bound %llu",
            st.new_port, (unsigned long long)(resume - from), (unsigned long long)kResumeBound);

    // the old output comes back before the next step
    h.link[st.old_port].hold_down = false;
    h.wait_links_up();
    h.drain();
    h.read_log();

    // one event for every packet of the flow that did not leave
    int lost = 0;
    for (int i = first_old; i < want; ++i)
      if (!w.packet(fl.ids[size_t(i)]).leaves) ++lost;
    int discards = 0;
    int drops = 0;
    for (size_t k = log_before; k < h.log.size(); ++k) {
      if (h.log[k].code == kEpochDiscard && h.log[k].port == st.old_port) ++discards;
      if (h.log[k].code == kDropDown && h.log[k].port == in) ++drops;
    }
    int log_lost = int(h.log_lost - lost_before);
    info("%d of %d packets not delivered, %d EPOCH_DISCARD, %d DROP_DOWN, %d entries lost", lost,
         want - first_old, discards, drops, log_lost);
    if (discards + drops + log_lost != lost)
      error("%d packets of the flow not delivered, %d EPOCH_DISCARD and %d DROP_DOWN events, %d "
            "entries lost",
            lost, discards, drops, log_lost);

    // the drop counters of the old output and the input count every event
    int64_t out_drops = drops_of(st.old_port) - out_drops_before;
    int64_t in_drops = drops_of(in) - in_drops_before;
    if (out_drops == 0) error("no packet was granted to output %d when it went down", st.old_port);
    if (out_drops + in_drops != lost)
      error("%d packets of the flow not delivered, CNT_DROPS counts %lld on output %d and %lld "
            "on input %d",
            lost, (long long)out_drops, st.old_port, (long long)in_drops, in);
    if (out_drops < discards || in_drops < drops)
      error("CNT_DROPS counts fewer events than the log holds (%lld and %lld, %d and %d)",
            (long long)out_drops, (long long)in_drops, discards, drops);
  }
  w.check_flow(f);
  w.check_inputs(h.P);
  h.finish();
}

// ----------------------------------------------------------------------------
// Held ordered packets filling the request window of their input VC
// ----------------------------------------------------------------------------
// Packets queued behind the held ones on the same input VC cannot enter the
// window, so none of them may leave before the old output has drained.
void test_hold_window(Harness& h) {
  config_switch(h, kAllEndpoints);
  set_neighbor_delays(h);
  const int in = 0;
  const int a = 1;
  const int b = 2;
  const int c = 3;
  const int endpoint = 24;
  const int old_count = 2;
  const int window_places = 8;
  const int late_ordered = 2;
  const int late_per_output = 3;
  const int other_count = 4;
  const uint64_t stall = 1500;
  h.cfg.bank[1].ep[endpoint].port = uint8_t(a);
  h.cfg.bank[0].ep[endpoint].port = uint8_t(b);
  FlowWatch w(h);
  int f = w.add(in, endpoint, 0);
  h.start();
  h.program_bank(0);

  // head and tail of the unordered packets
  struct Seen {
    int port = -1;
    uint64_t head = 0;
    uint64_t tail = 0;
  };
  std::map<uint32_t, Seen> loose;
  auto head_chain = h.sb.on_head_out;
  auto tail_chain = h.sb.on_tail_out;
  h.sb.on_head_out = [&, head_chain](const Expect& e, int port) {
    head_chain(e, port);
    auto it = loose.find(e.id);
    if (it == loose.end()) return;
    it->second.port = port;
    it->second.head = h.cycle;
  };
  h.sb.on_tail_out = [&, tail_chain](const Expect& e, int port) {
    tail_chain(e, port);
    auto it = loose.find(e.id);
    if (it != loose.end()) it->second.tail = h.cycle;
  };
  auto send_loose = [&](int out, int cls, std::vector<uint32_t>& ids) {
    TxPacket p = eject_packet(h, in, out, cls, h.rng.range(0, 8));
    ids.push_back(p.id);
    loose[p.id] = Seen();
    h.send(in, std::move(p));
  };

  // old-bank packets of the flow, held at a stalled output
  bool stalled = true;
  h.rx[a].ready_fn = [&stalled](uint64_t) { return !stalled; };
  for (int k = 0; k < old_count; ++k) w.send(f, h.rng.range(0, 2));
  h.run_until([&] { return h.tx[in].idle(); }, 2000, "the old-bank packets sent");
  h.run(200);

  // swap, so the flow moves to the new output
  FlowWatch::Swap sw;
  sw.old_port = {a};
  sw.new_port = {b};
  if (select_bank(h, 0, &sw) != reg::kOkay) error("BANK_CTRL write refused");
  w.add_swap(sw);

  // Held packets fill the window and later ones queue behind them on VC 0.
  // The unordered packet sent after the seventh held one still has a window
  // place, so it must leave while the output is stalled.
  std::vector<uint32_t> held;
  std::vector<uint32_t> early;
  for (int k = 0; k < window_places; ++k) {
    if (k == window_places - 1) send_loose(c, 0, early);
    held.push_back(w.send(f, h.rng.range(0, 8)));
  }
  std::vector<uint32_t> late_ids;
  std::vector<uint32_t> late_flow;
  for (int k = 0; k < late_per_output; ++k) {
    send_loose(c, 0, late_ids);
    send_loose(b, 0, late_ids);
    if (k < late_ordered) late_flow.push_back(w.send(f, h.rng.range(0, 8)));
  }

  // unordered packets of the same input on VC 4 are not behind the window
  std::vector<uint32_t> others;
  for (int k = 0; k < other_count; ++k) send_loose(c, 1, others);
  h.run_until([&] { return h.tx[in].idle(); }, 2000, "the new packets sent");
  uint64_t all_sent = h.cycle;

  // stall, with the done bit clear
  h.run(stall);
  uint32_t ctrl = h.read_ok(reg::kBankCtrl);
  if (ctrl & reg::kBankDone)
    error("BANK_CTRL reads 0x%x with old-bank packets held at output %d", ctrl, a);
  int late_out = 0;
  for (uint32_t id : late_ids)
    if (loose[id].head) ++late_out;
  for (uint32_t id : held)
    if (w.packet(id).leaves) ++late_out;
  for (uint32_t id : late_flow)
    if (w.packet(id).leaves) ++late_out;
  if (late_out)
    error("%d packets of input %d VC 0 behind the swap left while output %d was stalled",
          late_out, in, a);
  int others_out = 0;
  for (uint32_t id : others)
    if (loose[id].tail) ++others_out;
  if (others_out != other_count)
    error("%d of %d unordered packets of input %d VC 4 left while output %d was stalled",
          others_out, other_count, in, a);
  for (uint32_t id : early)
    if (!loose[id].tail)
      error("unordered packet %u in the window of input %d VC 0 did not leave while output %d "
            "was stalled",
            id, in, a);

  // release the old output
  stalled = false;
  uint64_t release = h.cycle;
  const FlowWatch::Flow& fl = w.flow(f);
  h.run_until([&] {
    for (uint32_t id : fl.ids)
      if (!w.packet(id).tail) return false;
    for (uint32_t id : late_ids)
      if (!loose[id].tail) return false;
    return true;
  }, 4000, "every packet of input 0 to leave");
  uint64_t done_at = wait_done(h, 2000, "swap");

  // old packets on the old output, all others after its last tail
  uint64_t old_tail = 0;
  for (int i = 0; i < old_count; ++i) {
    const FlowWatch::Sent& s = w.packet(fl.ids[size_t(i)]);
    if (s.leaves && s.port != a)
      error("old-bank packet %u leaves on output %d, expected %d", s.id, s.port, a);
    old_tail = std::max(old_tail, s.tail);
  }
  uint64_t first_new = ~0ULL;
  uint64_t last_new = 0;
  for (size_t i = size_t(old_count); i < fl.ids.size(); ++i) {
    const FlowWatch::Sent& s = w.packet(fl.ids[i]);
    if (!s.leaves) continue;
    if (s.port != b) error("new-bank packet %u leaves on output %d, expected %d", s.id, s.port, b);
    if (s.head <= old_tail)
      error("ordered packet %u leaves at %llu, before the last old-bank tail at %llu", s.id,
            (unsigned long long)s.head, (unsigned long long)old_tail);
    first_new = std::min(first_new, s.head);
    last_new = std::max(last_new, s.head);
  }
  uint64_t first_late = ~0ULL;
  for (uint32_t id : late_ids) {
    const Seen& s = loose[id];
    if (!s.head) continue;
    if (s.head <= old_tail)
      error("unordered packet %u leaves output %d at %llu, before the last old-bank tail at %llu",
            id, s.port, (unsigned long long)s.head, (unsigned long long)old_tail);
    first_late = std::min(first_late, s.head);
  }
  if (first_new != ~0ULL && first_new - old_tail > kResumeBound)
    error("flow resumes on output %d %llu cycles after output %d is empty, bound %llu", b,
          (unsigned long long)(first_new - old_tail), a, (unsigned long long)kResumeBound);
  if (done_at && done_at <= old_tail)
    error("done bit read at %llu, before the last old-bank packet ended at %llu",
          (unsigned long long)done_at, (unsigned long long)old_tail);
  info("sent by %llu, unordered packet in the window out at %llu, output %d released at %llu, "
       "last old tail %llu, first new head %llu, last new head %llu, first unordered head "
       "behind the window %llu, done read at %llu",
       (unsigned long long)all_sent, (unsigned long long)loose[early[0]].head, a,
       (unsigned long long)release, (unsigned long long)old_tail,
       (unsigned long long)first_new, (unsigned long long)last_new,
       (unsigned long long)first_late, (unsigned long long)done_at);

  h.rx[a].ready_fn = nullptr;
  w.check_flow(f);
  w.check_inputs(h.P);
  h.finish();
}

}  // namespace tb
