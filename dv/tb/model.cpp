// ============================================================================
// model.cpp : head checks, output port and output VC selection
// ============================================================================
#include "model.h"

#include "tb_util.h"

namespace tb {

const char* ev_name(int code) {
  static const char* names[] = {"NONE",          "BAD_HEAD",   "LEN_LONG",    "LEN_SHORT",
                                "LINK_ERR",      "POOL_OVF",   "TRUNC_DOWN",  "TRUNC_TIMEOUT",
                                "UNROUTABLE",    "NO_LEVEL",   "DROP_DOWN",   "EPOCH_DISCARD",
                                "CREDIT_OVF",    "STRAY_FLIT"};
  if (code < 0 || code > 13) return "?";
  return names[code];
}

const char* phase_name(Phase p) {
  switch (p) {
    case kEjection: return "ejection";
    case kDestination: return "destination";
    case kIntermediate: return "intermediate";
    default: return "source";
  }
}

bool ev_is_drop(int code) {
  return code == kBadHead || code == kUnroutable || code == kNoLevel || code == kDropDown ||
         code == kEpochDiscard;
}

bool SwitchCfg::usable(int port) const {
  if (port < 0 || port >= num_ports) return false;
  if ((mask >> port) & 1) return false;
  return role[port] != kOff;
}

// ----------------------------------------------------------------------------
// Input rank, -1 when the level is not legal for the role
// ----------------------------------------------------------------------------
int input_rank(int role, int level) {
  switch (role) {
    case kEndpoint: return level == 0 ? 0 : -1;
    case kLocal: {
      static const int r[4] = {1, 2, 4, 6};
      return r[level & 3];
    }
    case kGlobal:
      if (level == 0) return 3;
      if (level == 1) return 5;
      return -1;
    default: return -1;
  }
}

// ----------------------------------------------------------------------------
// Intake checks
// ----------------------------------------------------------------------------
bool bad_head(const SwitchCfg& cfg, int in_port, int in_vc, uint64_t header, std::string* why) {
  Header h = Header::unpack(header);
  int role = cfg.role[in_port];
  int level = in_vc & 3;
  if (h.length > 8) {
    if (why) *why = "length above 8";
    return true;
  }
  if (h.cls != uint32_t(in_vc >> 2)) {
    if (why) *why = "class differs from VC bit 2";
    return true;
  }
  if (input_rank(role, level) < 0) {
    if (why) *why = "level not legal for input role";
    return true;
  }
  if (h.dst_group >= cfg.group_count) {
    if (why) *why = "dst_group not below GROUP_COUNT";
    return true;
  }
  if (role == kEndpoint && h.src_group != cfg.my_group) {
    if (why) *why = "src_group differs on endpoint input";
    return true;
  }
  return false;
}

// ----------------------------------------------------------------------------
// Route one head
// ----------------------------------------------------------------------------
RouteResult route(const SwitchCfg& cfg, const Bank& bank, int in_port, int in_vc,
                  uint64_t header) {
  RouteResult r;
  Header h = Header::unpack(header);
  std::string why;

  if (bad_head(cfg, in_port, in_vc, header, &why)) {
    r.kind = RouteResult::kDrop;
    r.code = kBadHead;
    r.why = why;
    return r;
  }
  r.in_rank = input_rank(cfg.role[in_port], in_vc & 3);

  // phase and port
  int port = -1;
  bool found = false;
  if (h.dst_group == cfg.my_group) {
    const PortEntry* e;
    if (h.dst_switch == cfg.my_switch) {
      r.phase = kEjection;
      e = &bank.ep[h.dst_endpoint];
    } else {
      r.phase = kDestination;
      e = &bank.sw[h.dst_switch];
    }
    if (!e->known) {
      r.kind = RouteResult::kUnknown;
      r.why = "table entry not written";
      return r;
    }
    if (e->valid && cfg.usable(e->port)) {
      port = e->port;
      found = true;
    }
  } else {
    uint32_t index;
    if (h.nonminimal && h.inter_group == cfg.my_group) {
      r.phase = kIntermediate;
      index = h.dst_group;
    } else if (h.nonminimal) {
      r.phase = kSource;
      index = h.inter_group;
    } else {
      r.phase = kSource;
      index = h.dst_group;
    }
    const GroupEntry& g = bank.group[index];
    if (!g.known) {
      r.kind = RouteResult::kUnknown;
      r.why = "table entry not written";
      return r;
    }
    if (g.valid0 && cfg.usable(g.port0)) {
      port = g.port0;
      found = true;
    } else if (g.valid1 && cfg.usable(g.port1)) {
      port = g.port1;
      found = true;
    }
  }
  if (!found) {
    r.kind = RouteResult::kDrop;
    r.code = kUnroutable;
    r.why = "no usable port";
    return r;
  }

  // output level from role and phase
  int out_role = cfg.role[port];
  int level = -1;
  int rank = -1;
  if (out_role == kEndpoint && r.phase == kEjection) {
    level = 0;
    rank = 7;
  } else if (out_role == kLocal && r.phase == kSource) {
    level = h.revised ? 1 : 0;
    rank = h.revised ? 2 : 1;
  } else if (out_role == kGlobal && r.phase == kSource) {
    level = 0;
    rank = 3;
  } else if (out_role == kLocal && r.phase == kIntermediate) {
    level = 2;
    rank = 4;
  } else if (out_role == kGlobal && r.phase == kIntermediate) {
    level = 1;
    rank = 5;
  } else if (out_role == kLocal && r.phase == kDestination) {
    level = 3;
    rank = 6;
  }
  r.out_port = port;
  if (level < 0) {
    r.kind = RouteResult::kDrop;
    r.code = kUnroutable;
    r.why = "role and phase combination";
    return r;
  }
  r.out_rank = rank;
  r.out_vc = int(h.cls << 2) | level;
  if (rank <= r.in_rank) {
    r.kind = RouteResult::kDrop;
    r.code = kNoLevel;
    r.why = "output rank not above input rank";
    return r;
  }
  r.kind = RouteResult::kDeliver;
  return r;
}

}  // namespace tb
