// ============================================================================
// test_switch.cpp : tile switch claim of a long head
// ============================================================================
#include <algorithm>
#include <string>

#include "test_lib.h"

namespace tb {

// ----------------------------------------------------------------------------
// Bounds of the tile switch and the paths around it
// ----------------------------------------------------------------------------
// A start is on the column channel one cycle later, then takes two cycles
// through mr_col and one in the mr_tx output register.
constexpr uint64_t kColReturn   = 4;  // COL_RET
constexpr uint64_t kStartToLink = 4;
constexpr uint64_t kReadyPeriod = 3;  // out_ready high one cycle in three
constexpr uint64_t kWarmup      = 600;
constexpr uint64_t kStreamAfter = 2000;
constexpr int kLongLength       = 8;
constexpr int kStreamQueue      = 4;

struct LongHeadPhase {
  int row;
  int out;
  int cls;
  int long_in;
};

static TxPacket eject_to(Harness& h, int in_port, int out_port, int cls, int length) {
  TxPacket p = flat_packet(h, in_port, out_port, cls, length);
  RouteResult r = predict(h, in_port, p);
  if (r.kind != RouteResult::kDeliver || r.out_port != out_port)
    error("testbench: packet from in %d does not route to out %d", in_port, out_port);
  return p;
}

// ----------------------------------------------------------------------------
// One phase: a 9-flit head behind a stream of 1-flit packets
// ----------------------------------------------------------------------------
// The other inputs of the row stream 1-flit packets to the output with no
// gap, and out_ready is high one cycle in three, so the column buffer of the
// class stays full and gains room one flit at a time. The long packet then
// enters from the remaining input of the row.
//
// Once the long head holds the claim, no packet of its class starts on the
// output before it, so the stream packets that leave after it entered are
// those granted before it: at most GNT_CAP of one flit each, plus the older
// stream requests granted while the long head was routed and shown on its
// lane (8). After the last of them has left, the room of the class exceeds
// the length within COL_RET cycles and the head starts within SWITCH_WAIT,
// then takes the path to the link and waits for out_ready.
static void long_head_phase(Harness& h, const LongHeadPhase& ph, uint32_t cap) {
  std::vector<int> stream;
  for (int i = ph.row * h.tile; i < (ph.row + 1) * h.tile; ++i)
    if (i != ph.long_in) stream.push_back(i);
  int long_vc = ph.cls << 2;

  uint64_t ready_cycles = 0;
  h.rx[ph.out].ready_fn = [&](uint64_t c) {
    bool r = c % kReadyPeriod == 0;
    if (r) ++ready_cycles;
    return r;
  };

  // departures on the output
  uint32_t long_id = 0;
  uint64_t long_in_at = 0, long_out_at = 0, long_sent_at = 0;
  uint64_t last_before = 0;
  uint64_t ready_at_in = 0, ready_at_out = 0;
  int passed = 0;
  bool long_out = false;
  h.sb.on_head_out = [&](const Expect& e, int port) {
    if (port != ph.out) return;
    if (e.id == long_id) {
      long_out = true;
      long_out_at = h.cycle;
      ready_at_out = ready_cycles;
      return;
    }
    if (long_id && !long_out && h.cycle > long_in_at) ++passed;
  };
  h.sb.on_tail_out = [&](const Expect& e, int port) {
    if (port == ph.out && long_id && !long_out && e.id != long_id) last_before = h.cycle;
  };
  h.tx[ph.long_in].on_head = [&](const TxPacket& p) {
    if (p.id != long_id) return;
    long_in_at = h.cycle;
    ready_at_in = ready_cycles;
  };

  bool streaming = true;
  h.hooks.push_back([&] {
    if (streaming)
      for (int i : stream)
        while (h.tx[i].queue[long_vc].size() < kStreamQueue)
          h.send(i, eject_to(h, i, ph.out, ph.cls, 0));

    // the long packet has left its input once its credits are back
    if (long_id && long_in_at && !long_sent_at && h.cycle > long_in_at &&
        h.tx[ph.long_in].credit(long_vc) == h.tx[ph.long_in].reserve)
      long_sent_at = h.cycle;
  });

  h.run(kWarmup);
  TxPacket lp = eject_to(h, ph.long_in, ph.out, ph.cls, kLongLength);
  long_id = lp.id;
  h.send(ph.long_in, std::move(lp));
  h.run_until([&] { return long_in_at > 0; }, 200, "the long head on its input");
  uint64_t stop_at = long_in_at + kStreamAfter;
  h.run_until([&] { return long_out || h.cycle >= stop_at; }, kStreamAfter + 10,
              "the long head or the end of the stream");
  bool left_in_stream = long_out;
  streaming = false;
  h.run_until([&] { return long_out; }, 20000, "the long head after the stream");
  h.drain();
  h.hooks.pop_back();
  h.rx[ph.out].ready_fn = nullptr;
  h.sb.on_head_out = nullptr;
  h.sb.on_tail_out = nullptr;
  h.tx[ph.long_in].on_head = nullptr;

  // measured wait
  uint64_t wait = long_out_at - long_in_at;
  uint64_t wait_ready = ready_at_out - ready_at_in;
  uint64_t after_last = last_before ? long_out_at - std::min(last_before, long_out_at) : 0;

  // COL_RET for the return of the last flit ahead, SWITCH_WAIT of
  // (TILE_DIM + 1) x MAX_PKT_FLITS from room to start, the path to the link
  // and two cycles of out_ready low: 4 + 27 + 4 + 2 = 37 at TILE_DIM 2
  uint64_t switch_wait = uint64_t(h.tile + 1) * kMaxPktFlits;
  uint64_t after_bound = kColReturn + switch_wait + kStartToLink + kReadyPeriod - 1;

  std::string ins;
  for (int i : stream) ins += " " + std::to_string(i);
  info("long head: row %d, out %d, class %d, long packet from in %d, stream from in%s", ph.row,
       ph.out, ph.cls, ph.long_in, ins.c_str());
  fprintf(stdout,
          "long-head: out %d class %d: head in at %llu, left its input by %llu, out at %llu, "
          "wait %llu cycles (%llu with out_ready high), %d stream packets passed it, "
          "%llu cycles after the last packet before it (bound %llu)\n",
          ph.out, ph.cls, (unsigned long long)long_in_at, (unsigned long long)long_sent_at,
          (unsigned long long)long_out_at, (unsigned long long)wait,
          (unsigned long long)wait_ready, passed, (unsigned long long)after_last,
          (unsigned long long)after_bound);

  // checks
  int pass_bound = int(cap) + 8;
  if (!left_in_stream)
    error("long head: out %d class %d still waiting after %llu cycles of the stream", ph.out,
          ph.cls, (unsigned long long)kStreamAfter);
  if (passed > pass_bound)
    error("long head: out %d class %d: %d stream packets left before it, at most %d were "
          "granted ahead of it",
          ph.out, ph.cls, passed, pass_bound);
  if (after_last > after_bound)
    error("long head: out %d class %d left %llu cycles after the last packet before it, "
          "bound %llu",
          ph.out, ph.cls, (unsigned long long)after_last, (unsigned long long)after_bound);
  if (passed == 0) error("long head: out %d class %d: no stream packet was ahead of it", ph.out,
                         ph.cls);
}

void test_long_head(Harness& h) {
  config_flat(h);
  h.start();
  uint32_t cap = std::max<uint32_t>(h.read_ok(reg::kGntCap) & 0x3ff, 18);
  int t = h.tile;
  int rows = h.P / t;

  // both local outputs of a tile, both classes and both ends of the row
  std::vector<LongHeadPhase> phases = {
      {0, 0, 0, t - 1},
      {0, t, 1, 0},
      {rows - 1, 1 % t, 1, h.P - 1},
      {rows - 1, (1 % t) + t, 0, (rows - 1) * t},
  };
  for (const LongHeadPhase& ph : phases) long_head_phase(h, ph, cap);
  h.finish();
}

}  // namespace tb
