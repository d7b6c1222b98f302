// ============================================================================
// model.h : transaction-level routing reference model
// ============================================================================
#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <string>
#include <map>
#include <vector>

#include "tb_util.h"

namespace tb {

// ----------------------------------------------------------------------------
// Roles, phases and event codes
// ----------------------------------------------------------------------------
enum Role : uint8_t { kEndpoint = 0, kLocal = 1, kGlobal = 2, kOff = 3 };

enum Phase : uint8_t { kEjection, kDestination, kIntermediate, kSource };

enum EvCode : uint8_t {
  kEvNone = 0,
  kBadHead = 1,
  kLenLong = 2,
  kLenShort = 3,
  kLinkErr = 4,
  kPoolOvf = 5,
  kTruncDown = 6,
  kTruncTimeout = 7,
  kUnroutable = 8,
  kNoLevel = 9,
  kDropDown = 10,
  kEpochDiscard = 11,
  kCreditOvf = 12,
  kStrayFlit = 13,
};

const char* ev_name(int code);
const char* phase_name(Phase p);
bool ev_is_drop(int code);

// ----------------------------------------------------------------------------
// Route tables, one bank
// ----------------------------------------------------------------------------
struct GroupEntry {
  uint8_t port0 = 0;
  bool valid0 = false;
  uint8_t port1 = 0;
  bool valid1 = false;
  uint8_t hops = 0;
  bool known = false;

  uint32_t encode() const {
    return (port0 & 0x3f) | (uint32_t(valid0) << 7) | (uint32_t(port1 & 0x3f) << 8) |
           (uint32_t(valid1) << 15) | (uint32_t(hops & 3) << 16);
  }
};

struct PortEntry {
  uint8_t port = 0;
  bool valid = false;
  bool known = false;

  uint32_t encode() const { return (port & 0x3f) | (uint32_t(valid) << 6); }
};

struct Bank {
  std::array<GroupEntry, 512> group{};
  std::array<PortEntry, 32> sw{};
  std::array<PortEntry, 64> ep{};
};

// ----------------------------------------------------------------------------
// Adaptive routing and congestion registers, reset values
// ----------------------------------------------------------------------------
struct AdaptCfg {
  uint32_t bias = 0x20;
  uint32_t hyst = 0x8;
  uint32_t lfsr_seed = 0x1;
  uint32_t reroute_timeout = 0x40;
  int shift_unsent = 0;
  int shift_waiting = 0;
  int shift_missing = 1;
  int shift_remote = 0;
  uint32_t credit_ref = 0x200;
  uint32_t cong_interval = 0x40;
  bool cong_use_sel = false;
  uint64_t cong_sel = 0;

  uint32_t metric_weight() const;
  uint32_t cong_ctrl() const;
};

// ----------------------------------------------------------------------------
// Switch configuration
// ----------------------------------------------------------------------------
struct SwitchCfg {
  int num_ports = 4;
  uint32_t my_group = 0;
  uint32_t my_switch = 0;
  uint32_t group_count = 1;
  std::array<uint8_t, 64> role{};
  uint64_t mask = 0;
  Bank bank[2];
  int selected = 0;
  AdaptCfg adapt;

  bool usable(int port) const;
};

// ----------------------------------------------------------------------------
// Route result of one head
// ----------------------------------------------------------------------------
struct RouteResult {
  enum Kind : uint8_t { kDeliver, kDrop, kUnknown } kind = kUnknown;
  int code = kEvNone;
  int out_port = -1;
  int out_vc = -1;
  Phase phase = kSource;
  int in_rank = -1;
  int out_rank = -1;
  std::string why;
};

int input_rank(int role, int level);
int output_rank(int role, int level);
bool bad_head(const SwitchCfg& cfg, int in_port, int in_vc, uint64_t header, std::string* why);
RouteResult route(const SwitchCfg& cfg, const Bank& bank, int in_port, int in_vc,
                  uint64_t header);

// ----------------------------------------------------------------------------
// Legal outcomes of one head under adaptive routing
// ----------------------------------------------------------------------------
enum AdaptPoint : uint8_t { kNotAdaptive, kAtSource, kAtFirstHop };

struct Outcome {
  RouteResult::Kind kind = RouteResult::kUnknown;
  int code = kEvNone;
  int out_port = -1;
  int out_vc = -1;
  int out_rank = -1;
  // Routed through an intermediate group here: the head leaves with
  // nonminimal set, inter_group one of groups, and revised set when revise.
  bool valiant = false;
  bool revise = false;
  std::bitset<512> groups;
  // Valiant only: the port is a usable minimal port, and the hop count h of
  // the group table entry of dst_group
  bool on_minimal_port = false;
  int minimal_hops = 0;
};

// Whether the costs of section 5.5 let a head go Valiant on this outcome at
// any ADAPT_BIAS of at least bias and ADAPT_HYST of at most hyst. Otherwise
// only a move to the alternate can leave on it.
bool valiant_at_head(const Outcome& o, uint32_t bias, uint32_t hyst);

struct LegalSet {
  RouteResult::Kind kind = RouteResult::kDeliver;
  AdaptPoint point = kNotAdaptive;
  int in_rank = -1;
  std::vector<Outcome> outcomes;
  std::string why;

  bool can_deliver() const;
  bool must_deliver() const;
  const Outcome* match(int port, int vc, uint64_t in_header, uint64_t out_header) const;
};

constexpr uint64_t kRouteStateMask = 0x01ffc00000000000ULL;  // bits 56:46

AdaptPoint adapt_point(const SwitchCfg& cfg, int in_port, int in_vc, uint64_t header);
LegalSet legal_routes(const SwitchCfg& cfg, const Bank& bank, int in_port, int in_vc,
                      uint64_t header);

// ----------------------------------------------------------------------------
// Congestion metric, field and the minimal versus Valiant choice
// ----------------------------------------------------------------------------
int metric_value(const AdaptCfg& a, int unsent, int waiting, int credits_held, int remote_field);
bool cong_selected(const SwitchCfg& cfg, int port);
int cong_field(const SwitchCfg& cfg, const std::vector<int>& metric_by_port);
bool hyst_update(bool bit, int min_cost, int valiant_cost, int hyst);

// ----------------------------------------------------------------------------
// Valiant draws and slots
// ----------------------------------------------------------------------------
uint16_t lfsr_step(uint16_t state, int steps);

// Register values in force in one cycle, as the draws and slots use them
struct DrawRegs {
  uint32_t group = 0;
  uint32_t group_count = 1;
  int selected = 0;
  int input_bank = 0;
  std::array<uint8_t, 64> role{};
  uint64_t mask = 0;
};

// The draw of one cycle, and the draw that the values of that cycle alone
// would give
struct Draw {
  bool valid = false;
  uint32_t group = 0;
  bool plain_valid = false;
  uint32_t plain_group = 0;

  bool plain_differs() const {
    return valid != plain_valid || (valid && group != plain_group);
  }
};

struct Slot {
  bool full = false;
  uint32_t group = 0;
  uint32_t entry = 0;
  bool entry_known = false;
  int bank = 0;
  bool costed = false;
  uint64_t drawn = 0;
};

struct Candidate {
  int slot = 0;
  uint32_t group = 0;
  int port = -1;
  int hops = 0;
  uint64_t drawn = 0;
};

// One head as the model routes it. Candidates are in slot order.
struct HeadDraws {
  uint32_t tag = 0;
  int port = 0;
  uint64_t taken = 0;
  uint64_t routed = 0;
  bool adaptive = false;
  bool known = true;
  std::array<Slot, 2> slots{};
  std::array<bool, 2> costed{};
  int count = 0;
  std::array<Candidate, 2> candidates{};
};

// Follows the LFSR, the draw of every cycle and the two slots of every input
// from the pins: register writes with their accept cycle and response, and
// every flit taken on an input link. Cycles are processed in order once every
// write that can act on them has been answered. Truncations are not modelled,
// so a head that meets an open packet on its VC leaves its input unknown.
class ValiantModel {
 public:
  void core_reset(int num_ports, uint64_t first_high);
  void write_accepted(uint16_t addr, uint32_t data, uint64_t accepted);
  void write_answered(uint16_t addr, uint32_t data, uint64_t accepted, int resp);
  void flit_taken(int port, const Flit& f, uint32_t tag, uint64_t cycle);
  void run_to(uint64_t cycle);

  uint64_t processed() const { return next_; }
  const HeadDraws* head(uint32_t tag) const;
  const Draw* draw(uint64_t cycle) const;
  uint16_t lfsr(uint64_t cycle) const;
  const std::array<Slot, 2>& slots(int port) const { return inputs_[size_t(port)].slots; }
  bool input_known(int port) const { return inputs_[size_t(port)].known; }
  // SWITCH_ID group and GROUP_COUNT in force in a cycle, from the writes
  // accepted so far
  uint32_t group_in_force(uint64_t cycle) const;
  uint32_t group_count_in_force(uint64_t cycle) const;
  // writes and flits that arrived after their cycle had been processed
  int late = 0;

 private:
  struct Event {
    uint16_t addr;
    uint32_t data;
    uint32_t table_addr;
    bool input_bank;
    bool seed;
  };
  struct Fetch {
    bool on = false;
    int slot = 0;
    uint32_t group = 0;
    uint32_t entry = 0;
    bool entry_known = false;
    int bank = 0;
    uint64_t drawn = 0;
  };
  struct PendingHead {
    uint32_t tag;
    int vc;
    uint64_t header;
    uint64_t taken;
  };
  struct Input {
    bool known = true;
    std::array<Slot, 2> slots{};
    Fetch landing[2];
    std::array<bool, kNumVcs> open{};
    std::vector<PendingHead> heads;
  };

  void schedule(uint64_t at, const Event& e);
  void apply(const Event& e);
  bool usable(int port) const;
  bool bad_head(int port, int vc, uint64_t header) const;
  bool adaptive(int port, int vc, uint64_t header) const;
  void route_head(Input& in, int port, const PendingHead& ph, uint64_t t);
  void fetch(Input& in, uint64_t t);
  Draw make_draw(uint64_t t) const;

  int num_ports_ = 0;
  uint64_t first_ = 0;
  uint64_t next_ = 0;
  DrawRegs regs_;
  DrawRegs history_[3];
  uint16_t state_ = 1;
  uint16_t state_history_[3] = {1, 1, 1};
  uint32_t table_addr_ = 0;
  std::array<std::array<uint32_t, 512>, 2> group_table_{};
  std::array<std::array<bool, 512>, 2> group_known_{};
  std::multimap<uint64_t, Event> events_;
  std::vector<std::pair<uint64_t, uint32_t>> group_writes_;
  std::vector<std::pair<uint64_t, uint32_t>> count_writes_;
  std::vector<Input> inputs_;
  std::vector<Draw> draws_;
  std::vector<uint16_t> states_;
  std::map<uint32_t, HeadDraws> heads_;
};

}  // namespace tb
