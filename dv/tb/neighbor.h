// ============================================================================
// neighbor.h : link layer, sending neighbor and receiving neighbor per port
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <vector>

#include "pins.h"
#include "scoreboard.h"
#include "tb_util.h"

namespace tb {

// ----------------------------------------------------------------------------
// Link layer of one port
// ----------------------------------------------------------------------------
class LinkModel {
 public:
  int react = 2;
  int train = 8;
  bool hold_down = false;
  uint64_t down_until = 0;
  // link_up driven by the test in the cycles where this returns 0 or 1
  std::function<int(uint64_t)> pin;

  bool up = false;
  // core view: up from link_up high after it was seen low out of reset
  bool seen_low = false;
  bool core_up = false;
  bool core_up_prev = false;
  uint64_t up_since = 0;
  uint64_t down_since = 0;

  void drive(uint64_t cycle);
  void update(bool rst_n, uint64_t cycle);
  void sense(bool link_reset) { last_reset_ = link_reset; }
  bool last_reset() const { return last_reset_; }

 private:
  bool last_reset_ = true;
  int high_count_ = 0;
  int low_count_ = 0;
};

// ----------------------------------------------------------------------------
// Credit message from the core, kept for the congestion checks
// ----------------------------------------------------------------------------
struct CongMsg {
  uint64_t cycle;
  int count;
  int field;
};

// ----------------------------------------------------------------------------
// Neighbor that sends into an input of the core
// ----------------------------------------------------------------------------
class Sender {
 public:
  Sender(int port, Rng* rng, Scoreboard* sb) : port_(port), rng_(rng), sb_(sb) {}

  int reserve = 16;
  int shared = 384;
  int next_reserve = 16;
  int next_shared = 384;
  double gap = 0.0;
  bool stop = false;

  std::deque<TxPacket> queue[kNumVcs];
  std::optional<Flit> raw;

  void link_change(bool up);
  void core_reset();
  void drive(PortDrive& d, bool core_up);
  void sense(const PortSense& s, bool core_up, bool core_up_prev);

  bool idle() const;
  bool credits_home() const;
  int queued() const;
  int open_count() const;
  int credit(int vc) const { return cnt_[vc]; }
  int credit_shared() const { return cnt_s_; }
  int deficit(int vc) const { return deficit_[vc]; }
  int deficit_shared() const { return deficit_s_; }
  uint64_t credits_received = 0;
  uint64_t flits_sent = 0;
  std::function<void(const TxPacket&)> on_head;
  // the packet at the front of a VC waits while this returns true
  std::function<bool(const TxPacket&)> hold;

  // congestion field on out_cr
  int cong_interval = 0x40;
  int field = -1;
  uint64_t zero_msgs = 0;
  uint64_t last_msg = 0;
  bool any_msg = false;
  bool log_cong = false;
  std::vector<CongMsg> cong_log;
  std::function<void(const CongMsg&)> on_cong;

 private:
  bool can_start(int vc) const;
  void start(int vc);

  int port_;
  Rng* rng_;
  Scoreboard* sb_;
  bool active_[kNumVcs] = {};
  TxPacket open_[kNumVcs];
  int cnt_[kNumVcs] = {};
  int cnt_s_ = 0;
  int deficit_[kNumVcs] = {};
  int deficit_s_ = 0;
  uint64_t resume_[kNumVcs] = {};
};

// ----------------------------------------------------------------------------
// Neighbor that receives from an output of the core
// ----------------------------------------------------------------------------
struct CrMsg {
  uint64_t cycle;
  int vc;
  int pool;
  int count;
  // the message frees flits of the neighbor's buffer
  bool frees;
};

class Receiver {
 public:
  Receiver(int port, Rng* rng, Scoreboard* sb) : port_(port), rng_(rng), sb_(sb) {}

  int reserve = 16;
  int shared = 384;
  // reserve beyond R for single VCs
  std::array<int, kNumVcs> extra{};
  int allocation(int vc) const { return reserve + extra[size_t(vc)]; }
  int delay_min = 20;
  int delay_max = 40;
  int adv_delay_max = 3;
  double stall = 0.0;
  double zero_msg = 0.0;
  bool withhold = false;
  bool advertise = true;
  std::function<bool(uint64_t)> ready_fn;
  std::deque<CrMsg> script;
  // Flits are held until give_back instead of leaving after the delay.
  bool manual = false;

  // Congestion field sent on every message from delay cycles on, and
  // alone in a count-0 message when it changes and no credit is due.
  int cong = 0;
  int cong_interval = 0;
  bool cong_zero_msgs = true;
  uint64_t cong_sent_at = 0;
  void set_cong(int value, uint64_t delay = 0);
  int cong_seen() const { return cong_sent_; }

  void give_back(int n, uint64_t at);
  // inserts in cycle order and returns the cycle the message goes out
  uint64_t schedule(CrMsg m);
  // credits the core drops beyond its counter limit
  void forfeit(int vc, int pool, int n) {
    if (pool)
      given_s_ -= n;
    else
      given_[vc] -= n;
  }
  void advertise_now();
  int held_manual() const { return int(held_.size()); }

  void link_change(bool up);
  void core_reset();
  void drive(PortDrive& d, bool core_up);
  void sense(const PortSense& s, const PortDrive& d, bool core_up);

  bool quiet() const;
  int held() const;
  int occupancy(int vc) const { return occ_[vc]; }
  int occupancy_shared() const { return occ_s_; }
  // credits handed to the core since the link came up, per pool
  int64_t given(int vc) const { return given_[vc]; }
  int64_t given_shared() const { return given_s_; }
  int64_t taken(int vc) const { return taken_[vc]; }
  int64_t taken_shared() const { return taken_s_; }
  uint64_t flits_received = 0;
  uint64_t flits_while_down = 0;
  uint64_t last_flit = 0;
  std::function<void(const Flit&)> on_flit;

 private:
  int port_;
  Rng* rng_;
  Scoreboard* sb_;
  int occ_[kNumVcs] = {};
  int occ_s_ = 0;
  std::multimap<uint64_t, std::pair<int, int>> returns_;
  int ready_[kNumVcs] = {};
  int ready_s_ = 0;
  bool adv_pending_ = false;
  uint64_t adv_at_ = 0;
  int64_t given_[kNumVcs] = {};
  int64_t given_s_ = 0;
  int64_t taken_[kNumVcs] = {};
  int64_t taken_s_ = 0;
  std::deque<std::pair<int, int>> held_;
  bool stalled_ = false;
  Flit stalled_flit_;
  std::deque<std::pair<uint64_t, int>> cong_plan_;
  int cong_sent_ = 0;
  uint64_t last_msg_at_ = 0;

  void drive_credits(PortDrive& d, bool core_up);
};

}  // namespace tb
