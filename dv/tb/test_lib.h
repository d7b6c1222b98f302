// ============================================================================
// test_lib.h : switch setup, heads and traffic shared by the tests
// ============================================================================
#pragma once

#include <array>
#include <vector>

#include "harness.h"

namespace tb {

// ----------------------------------------------------------------------------
// Table layout of config_switch
// ----------------------------------------------------------------------------
constexpr int kEpSpecial   = 62;
constexpr int kEpInvalid   = 62;
constexpr int kEpMissing   = 63;
constexpr int kSwInvalid   = 30;
constexpr int kInterBase   = 200;
constexpr int kGrpFallback = 400;
constexpr int kGrpNone     = 401;
constexpr int kGrpMissing  = 402;

struct Route {
  int out;
  Phase phase;
  bool nonmin;
  bool revised;
  int level;
};

struct Planned {
  int port;
  TxPacket pkt;
  bool drop;
};

struct TrafficOpts {
  int packets_per_port = 200;
  int queue_depth = 6;
  double drop_rate = 0.0;
  int min_len = 0;
  int max_len = 8;
  std::vector<int> inputs;
  std::vector<int> outputs;
};

class TrafficGen {
 public:
  TrafficGen(Harness& h, const TrafficOpts& o);
  void tick();
  bool done() const;

 private:
  Harness& h_;
  TrafficOpts o_;
  std::vector<std::vector<Route>> routes_;
  std::vector<int> left_;
};

// ----------------------------------------------------------------------------
// Credit advertisement of one input after link-up
// ----------------------------------------------------------------------------
// Ticked from a hook in every cycle. From the cycle U in which the port comes
// up, the first credits must leave on out_cr in U + 4 and a message with
// credits in every cycle after it until the pools hold exactly the expected
// free space. The test keeps the input's sender quiet meanwhile, so no other
// credit may leave in the quiet cycles that follow.
constexpr int kAdvertLead = 4;
constexpr int kAdvertPace = 1;

class AdvertWatch {
 public:
  AdvertWatch(Harness& h, int port, int reserve, int shared, int quiet = 40);
  std::array<int, kNumVcs> reserve;
  int shared;
  void tick();
  bool ended() const { return state_ == State::kEnd; }
  uint64_t up_at = 0;
  uint64_t first_at = 0;
  uint64_t last_at = 0;
  int messages = 0;

 private:
  enum class State { kWait, kLead, kAdvert, kQuiet, kEnd };
  bool complete() const;
  Harness& h_;
  int port_;
  int quiet_;
  State state_ = State::kWait;
  std::array<int, kNumVcs> got_{};
  int got_shared_ = 0;
  int extra_ = 0;
  bool over_ = false;
  uint64_t off_pace_ = 0;
  int off_pace_count_ = 0;
};

void config_switch(Harness& h, const std::vector<int>& roles);
void set_neighbor_delays(Harness& h);
void reload_tables(Harness& h);
void wait_links_low(Harness& h, uint64_t limit);
Header fill_source(Harness& h, Header b, int in_port);
bool head_for(Harness& h, int out_port, Phase phase, bool nonmin, bool revised, Header& hd);
Header random_head(Harness& h, int in_port);
std::vector<Route> deliverable(Harness& h, int in_port);
TxPacket packet_on(Harness& h, int in_port, const Route& r, int cls, int length);
RouteResult predict(Harness& h, int in_port, const TxPacket& p);
bool may_drop(Harness& h, int in_port, const TxPacket& p);
void send_batched(Harness& h, std::vector<Planned>& list, int max_drops);
void send_paced(Harness& h, std::vector<Planned>& list);
TrafficOpts endless_traffic(int queue_depth);
void tick_while(Harness& h, TrafficGen& gen, const bool& running);
void random_traffic(Harness& h, const TrafficOpts& o);
void probe_outputs(Harness& h, const std::vector<int>& outs);
void probe_all_outputs(Harness& h);
void run_reading(Harness& h, uint64_t n);
void check_reset_values(Harness& h, const char* when);
TxPacket eject_packet(Harness& h, int in_port, int out_port, int cls, int length);
void config_flat(Harness& h);
TxPacket flat_packet(Harness& h, int in_port, int out_port, int cls, int length);

}  // namespace tb
