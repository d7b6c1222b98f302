// ============================================================================
// model.h : transaction-level routing reference model
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>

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
bool bad_head(const SwitchCfg& cfg, int in_port, int in_vc, uint64_t header, std::string* why);
RouteResult route(const SwitchCfg& cfg, const Bank& bank, int in_port, int in_vc,
                  uint64_t header);

}  // namespace tb
