// ============================================================================
// model.cpp : head checks, output port and output VC selection
// ============================================================================
#include "model.h"

#include <algorithm>

#include "regs.h"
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

// Rank of a VC level as the neighbor on an output of this role sees it.
int output_rank(int role, int level) {
  if (role == kEndpoint) return level == 0 ? 7 : -1;
  return input_rank(role, level);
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
// Output level and rank from the role of the output and the phase
// ----------------------------------------------------------------------------
static void out_level(int out_role, Phase phase, bool revised, int* level, int* rank) {
  *level = -1;
  *rank = -1;
  if (out_role == kEndpoint && phase == kEjection) {
    *level = 0;
    *rank = 7;
  } else if (out_role == kLocal && phase == kSource) {
    *level = revised ? 1 : 0;
    *rank = revised ? 2 : 1;
  } else if (out_role == kGlobal && phase == kSource) {
    *level = 0;
    *rank = 3;
  } else if (out_role == kLocal && phase == kIntermediate) {
    *level = 2;
    *rank = 4;
  } else if (out_role == kGlobal && phase == kIntermediate) {
    *level = 1;
    *rank = 5;
  } else if (out_role == kLocal && phase == kDestination) {
    *level = 3;
    *rank = 6;
  }
}

// ----------------------------------------------------------------------------
// Route one head by section 5.2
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
  int level = -1;
  int rank = -1;
  out_level(cfg.role[port], r.phase, h.revised, &level, &rank);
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

// ----------------------------------------------------------------------------
// Register images
// ----------------------------------------------------------------------------
uint32_t AdaptCfg::metric_weight() const {
  return uint32_t(shift_unsent & 7) | (uint32_t(shift_waiting & 7) << 4) |
         (uint32_t(shift_missing & 7) << 8) | (uint32_t(shift_remote & 7) << 12);
}

uint32_t AdaptCfg::cong_ctrl() const {
  return (cong_interval & 0xffff) | (uint32_t(cong_use_sel) << 16);
}

// ----------------------------------------------------------------------------
// Where a head is adaptive
// ----------------------------------------------------------------------------
AdaptPoint adapt_point(const SwitchCfg& cfg, int in_port, int in_vc, uint64_t header) {
  if (bad_head(cfg, in_port, in_vc, header, nullptr)) return kNotAdaptive;
  Header h = Header::unpack(header);
  if (h.dst_group == cfg.my_group || h.ordered || cfg.group_count < 3) return kNotAdaptive;
  int role = cfg.role[in_port];
  if (role == kEndpoint && !h.nonminimal) return kAtSource;
  if (role == kLocal && (in_vc & 3) == 0 && !h.nonminimal && !h.revised) return kAtFirstHop;
  return kNotAdaptive;
}

// ----------------------------------------------------------------------------
// Legal set
// ----------------------------------------------------------------------------
bool LegalSet::can_deliver() const {
  for (const Outcome& o : outcomes)
    if (o.kind == RouteResult::kDeliver) return true;
  return false;
}

bool LegalSet::must_deliver() const {
  for (const Outcome& o : outcomes)
    if (o.kind != RouteResult::kDeliver) return false;
  return !outcomes.empty();
}

static bool fits(const Outcome& o, int port, int vc, uint64_t in_header, uint64_t out_header) {
  if (o.kind != RouteResult::kDeliver || o.out_port != port || o.out_vc != vc) return false;
  Header in = Header::unpack(in_header);
  Header out = Header::unpack(out_header);
  if (!o.valiant) return ((in_header ^ out_header) & kRouteStateMask) == 0;
  if (!out.nonminimal || !o.groups[out.inter_group]) return false;
  return out.revised == (o.revise ? 1u : in.revised);
}

const Outcome* LegalSet::match(int port, int vc, uint64_t in_header,
                               uint64_t out_header) const {
  for (const Outcome& o : outcomes)
    if (fits(o, port, vc, in_header, out_header)) return &o;
  return nullptr;
}

// A Valiant candidate costs at least ADAPT_BIAS and the minimal cost is at
// most 255 h, or at most the metric of a minimal port times h when the
// candidate is on that port. A bias that exceeds the gap by more than
// ADAPT_HYST clears the hysteresis bit, so the head stays minimal.
bool valiant_at_head(const Outcome& o, uint32_t bias, uint32_t hyst) {
  if (!o.valiant) return false;
  if (bias <= hyst) return true;
  if (o.on_minimal_port) return false;
  return bias <= 255u * uint32_t(o.minimal_hops) + hyst;
}

// Adds an outcome, merging Valiant deliveries on one port and VC and drops
// with one code. Drops of Valiant candidates stay apart from the others,
// because the costs can rule them out.
static void add_outcome(LegalSet& s, const Outcome& n, int group) {
  for (Outcome& o : s.outcomes) {
    if (o.kind != n.kind) continue;
    if (n.kind == RouteResult::kDrop && o.code == n.code && o.valiant == n.valiant &&
        o.on_minimal_port == n.on_minimal_port && o.minimal_hops == n.minimal_hops)
      return;
    if (n.kind == RouteResult::kDeliver && o.out_port == n.out_port && o.out_vc == n.out_vc &&
        o.valiant == n.valiant && o.revise == n.revise &&
        o.on_minimal_port == n.on_minimal_port && o.minimal_hops == n.minimal_hops) {
      if (group >= 0) o.groups.set(size_t(group));
      return;
    }
  }
  s.outcomes.push_back(n);
  if (group >= 0 && n.kind == RouteResult::kDeliver) s.outcomes.back().groups.set(size_t(group));
}

static Outcome from_result(const RouteResult& r) {
  Outcome o;
  o.kind = r.kind;
  o.code = r.code;
  o.out_port = r.out_port;
  o.out_vc = r.out_vc;
  o.out_rank = r.out_rank;
  return o;
}

// One candidate port in the source phase, with its level and rank check.
static Outcome source_candidate(const SwitchCfg& cfg, int port, int cls, bool revised,
                                int in_rank) {
  Outcome o;
  int level, rank;
  out_level(cfg.role[port], kSource, revised, &level, &rank);
  o.out_port = port;
  if (level < 0) {
    o.kind = RouteResult::kDrop;
    o.code = kUnroutable;
    return o;
  }
  o.out_vc = (cls << 2) | level;
  o.out_rank = rank;
  if (rank <= in_rank) {
    o.kind = RouteResult::kDrop;
    o.code = kNoLevel;
    return o;
  }
  o.kind = RouteResult::kDeliver;
  return o;
}

LegalSet legal_routes(const SwitchCfg& cfg, const Bank& bank, int in_port, int in_vc,
                      uint64_t header) {
  LegalSet s;
  Header h = Header::unpack(header);
  s.point = adapt_point(cfg, in_port, in_vc, header);
  if (s.point == kNotAdaptive) {
    RouteResult r = route(cfg, bank, in_port, in_vc, header);
    s.in_rank = r.in_rank;
    if (r.kind == RouteResult::kUnknown) {
      s.kind = RouteResult::kUnknown;
      s.why = r.why;
      return s;
    }
    s.outcomes.push_back(from_result(r));
    return s;
  }
  s.in_rank = input_rank(cfg.role[in_port], in_vc & 3);
  int cls = int(h.cls);

  // minimal candidates
  const GroupEntry& d = bank.group[h.dst_group];
  if (!d.known) {
    s.kind = RouteResult::kUnknown;
    s.why = "group entry of dst_group not written";
    return s;
  }
  int minimal_ports = 0;
  Outcome minimal;
  if (d.valid0 && cfg.usable(d.port0)) {
    minimal = source_candidate(cfg, d.port0, cls, h.revised, s.in_rank);
    add_outcome(s, minimal, -1);
    ++minimal_ports;
  }
  if (d.valid1 && cfg.usable(d.port1)) {
    minimal = source_candidate(cfg, d.port1, cls, h.revised, s.in_rank);
    add_outcome(s, minimal, -1);
    ++minimal_ports;
  }
  if (minimal_ports == 0) {
    Outcome o;
    o.kind = RouteResult::kDrop;
    o.code = kUnroutable;
    add_outcome(s, o, -1);
    return s;
  }

  // Valiant candidates
  // A candidate on the port of the only minimal route never carries the
  // packet. Its cost exceeds the minimal cost by at least ADAPT_BIAS, so
  // with ADAPT_BIAS above ADAPT_HYST the head stays minimal, and it is no
  // alternate because it names the port of the route.
  int same_port = -1;
  if (minimal_ports == 1 && minimal.kind == RouteResult::kDeliver &&
      cfg.adapt.bias > cfg.adapt.hyst)
    same_port = minimal.out_port;
  bool revise = s.point == kAtFirstHop;
  for (uint32_t g = 0; g < cfg.group_count && g < 512; ++g) {
    if (g == cfg.my_group || g == h.dst_group) continue;
    const GroupEntry& e = bank.group[g];
    if (!e.known) {
      s.kind = RouteResult::kUnknown;
      s.why = "group entry of intermediate group " + std::to_string(g) + " not written";
      return s;
    }
    int port = -1;
    if (e.valid0 && cfg.usable(e.port0))
      port = e.port0;
    else if (e.valid1 && cfg.usable(e.port1))
      port = e.port1;
    if (port < 0 || port == same_port) continue;
    Outcome o = source_candidate(cfg, port, cls, h.revised || revise, s.in_rank);
    o.valiant = true;
    o.revise = revise;
    o.on_minimal_port = (d.valid0 && cfg.usable(d.port0) && port == d.port0) ||
                        (d.valid1 && cfg.usable(d.port1) && port == d.port1);
    o.minimal_hops = d.hops;
    add_outcome(s, o, int(g));
  }
  return s;
}

// ----------------------------------------------------------------------------
// Congestion
// ----------------------------------------------------------------------------
int metric_value(const AdaptCfg& a, int unsent, int waiting, int credits_held, int remote_field) {
  int missing = std::max(0, int(a.credit_ref) - credits_held);
  int m = (unsent >> a.shift_unsent) + (waiting >> a.shift_waiting) + (missing >> a.shift_missing) +
          ((16 * remote_field) >> a.shift_remote);
  return std::min(255, m);
}

bool cong_selected(const SwitchCfg& cfg, int port) {
  if (port < 0 || port >= cfg.num_ports) return false;
  if (cfg.adapt.cong_use_sel) return (cfg.adapt.cong_sel >> port) & 1;
  return cfg.role[port] == kGlobal;
}

int cong_field(const SwitchCfg& cfg, const std::vector<int>& metric_by_port) {
  int field = 0;
  for (int p = 0; p < cfg.num_ports && p < int(metric_by_port.size()); ++p)
    if (cong_selected(cfg, p)) field = std::max(field, metric_by_port[size_t(p)] / 16);
  return field;
}

bool hyst_update(bool bit, int min_cost, int valiant_cost, int hyst) {
  if (min_cost > valiant_cost + hyst) return true;
  if (valiant_cost > min_cost + hyst) return false;
  return bit;
}

// ----------------------------------------------------------------------------
// LFSR
// ----------------------------------------------------------------------------
uint16_t lfsr_step(uint16_t state, int steps) {
  for (int i = 0; i < steps; ++i) {
    bool out = state & 1;
    state = uint16_t(state >> 1);
    if (out) state ^= 0xB400;
  }
  return state;
}

// ----------------------------------------------------------------------------
// Valiant model: reset and register writes
// ----------------------------------------------------------------------------
constexpr int kLfsrStepsPerCycle = 16;

void ValiantModel::core_reset(int num_ports, uint64_t first_high) {
  num_ports_ = num_ports;
  first_ = first_high;
  next_ = first_high;
  regs_ = DrawRegs();
  for (DrawRegs& r : history_) r = regs_;
  state_ = 1;
  for (uint16_t& s : state_history_) s = 1;
  table_addr_ = 0;
  for (auto& k : group_known_) k.fill(false);
  events_.clear();
  inputs_.assign(size_t(num_ports), Input());
  draws_.clear();
  states_.clear();
  group_writes_.assign(1, {0, MR_RST_SWITCH_ID & MR_SWITCH_ID_GROUP_MASK});
  count_writes_.assign(1, {0, MR_RST_GROUP_COUNT});

  // The LFSR holds 1 in cycle R and the reset seed in R + 1.
  Event seed = {reg::kLfsrSeed, MR_RST_LFSR_SEED, 0, false, true};
  schedule(first_high + 1, seed);
}

void ValiantModel::schedule(uint64_t at, const Event& e) {
  if (at < next_) ++late;
  events_.insert({at, e});
}

void ValiantModel::write_accepted(uint16_t addr, uint32_t data, uint64_t accepted) {
  if (addr == reg::kSwitchId)
    group_writes_.push_back({accepted + 2, data & MR_SWITCH_ID_GROUP_MASK});
  if (addr == reg::kGroupCount)
    count_writes_.push_back({accepted + 2, data & MR_GROUP_COUNT_MASK});
}

// A write acts from cycle A + 2 (section 7.1), a BANK_CTRL write on the
// inputs from A + 3 (section 5.4) and a seed in A + 3 (section 7.2).
void ValiantModel::write_answered(uint16_t addr, uint32_t data, uint64_t accepted, int resp) {
  if (resp != reg::kOkay) return;
  Event e = {addr, data, table_addr_, false, false};
  switch (addr) {
    case reg::kSwitchId:
    case reg::kGroupCount:
    case reg::kPortMaskLo:
    case reg::kPortMaskHi:
    case reg::kTblData:
      schedule(accepted + 2, e);
      break;
    case reg::kBankCtrl:
      schedule(accepted + 2, e);
      e.input_bank = true;
      schedule(accepted + 3, e);
      break;
    case reg::kLfsrSeed:
      e.seed = true;
      schedule(accepted + 3, e);
      break;
    case reg::kTblAddr:
      table_addr_ = data;
      break;
    default:
      if (addr >= reg::kPortRole0 && addr < reg::kPortRole0 + 16) schedule(accepted + 2, e);
      break;
  }
}

void ValiantModel::apply(const Event& e) {
  if (e.seed) return;
  if (e.addr == reg::kSwitchId) {
    regs_.group = e.data & MR_SWITCH_ID_GROUP_MASK;
  } else if (e.addr == reg::kGroupCount) {
    regs_.group_count = e.data & MR_GROUP_COUNT_MASK;
  } else if (e.addr == reg::kBankCtrl) {
    (e.input_bank ? regs_.input_bank : regs_.selected) = int(e.data & MR_BANK_CTRL_SEL_MASK);
  } else if (e.addr == reg::kTblData) {
    uint32_t table = (e.table_addr & MR_TBL_ADDR_TABLE_MASK) >> MR_TBL_ADDR_TABLE_SHIFT;
    uint32_t index = (e.table_addr & MR_TBL_ADDR_INDEX_MASK) >> MR_TBL_ADDR_INDEX_SHIFT;
    int bank = (e.table_addr & MR_TBL_ADDR_BANK_MASK) ? 1 : 0;
    if (table != uint32_t(reg::kTblGroup)) return;
    group_table_[size_t(bank)][index] = e.data & 0x3ffff;
    group_known_[size_t(bank)][index] = true;
  } else if (e.addr == reg::kPortMaskLo || e.addr == reg::kPortMaskHi) {
    int base = e.addr == reg::kPortMaskLo ? 0 : 32;
    for (int i = 0; i < 32; ++i) {
      int p = base + i;
      if (p >= num_ports_) break;
      regs_.mask = (regs_.mask & ~(1ULL << p)) | (uint64_t((e.data >> i) & 1) << p);
    }
  } else {
    int base = 16 * ((e.addr - reg::kPortRole0) / 4);
    for (int i = 0; i < 16; ++i) {
      int p = base + i;
      if (p >= num_ports_) break;
      regs_.role[size_t(p)] = uint8_t((e.data >> (2 * i)) & 3);
    }
  }
}

uint32_t ValiantModel::group_in_force(uint64_t cycle) const {
  uint32_t v = 0;
  for (const auto& w : group_writes_)
    if (w.first <= cycle) v = w.second;
  return v;
}

uint32_t ValiantModel::group_count_in_force(uint64_t cycle) const {
  uint32_t v = 0;
  for (const auto& w : count_writes_)
    if (w.first <= cycle) v = w.second;
  return v;
}

// ----------------------------------------------------------------------------
// Valiant model: heads taken on the input links
// ----------------------------------------------------------------------------
void ValiantModel::flit_taken(int port, const Flit& f, uint32_t tag, uint64_t cycle) {
  if (cycle < next_) ++late;
  Input& in = inputs_[size_t(port)];
  int vc = f.vc & (kNumVcs - 1);
  if (f.head) {
    if (in.open[size_t(vc)]) in.known = false;
    in.heads.push_back({tag, vc, f.header(), cycle});
    in.open[size_t(vc)] = !f.tail;
  } else if (f.tail) {
    in.open[size_t(vc)] = false;
  }
}

bool ValiantModel::usable(int port) const {
  if (port < 0 || port >= num_ports_) return false;
  if ((regs_.mask >> port) & 1) return false;
  return regs_.role[size_t(port)] != kOff;
}

bool ValiantModel::bad_head(int port, int vc, uint64_t header) const {
  Header h = Header::unpack(header);
  int role = regs_.role[size_t(port)];
  if (h.length > 8 || h.cls != uint32_t(vc >> 2)) return true;
  if (input_rank(role, vc & 3) < 0) return true;
  if (h.dst_group >= regs_.group_count) return true;
  return role == kEndpoint && h.src_group != regs_.group;
}

bool ValiantModel::adaptive(int port, int vc, uint64_t header) const {
  Header h = Header::unpack(header);
  if (h.dst_group == regs_.group || h.ordered || h.nonminimal || regs_.group_count < 3)
    return false;
  int role = regs_.role[size_t(port)];
  if (role == kEndpoint) return true;
  return role == kLocal && (vc & 3) == 0 && !h.revised;
}

// ----------------------------------------------------------------------------
// Valiant model: one cycle
// ----------------------------------------------------------------------------
// J takes GROUP_COUNT of cycle t - 2, and the step over G and the validity
// test take G and GROUP_COUNT of cycle t - 1.
Draw ValiantModel::make_draw(uint64_t t) const {
  uint16_t s = state_history_[(t - 2) % 3];
  const DrawRegs& r2 = history_[(t - 2) % 3];
  const DrawRegs& r1 = history_[(t - 1) % 3];
  const DrawRegs& r0 = history_[t % 3];
  auto pick = [s](uint32_t scale, uint32_t group, uint32_t count, bool* valid) {
    uint32_t j = uint32_t((uint64_t(s) * ((scale - 1) & MR_GROUP_COUNT_MASK)) >> 16);
    uint32_t i = j >= group ? j + 1 : j;
    *valid = count >= 3 && i < count && i < 512;
    return i;
  };
  Draw d;
  d.group = pick(r2.group_count, r1.group, r1.group_count, &d.valid);
  d.plain_group = pick(r0.group_count, r0.group, r0.group_count, &d.plain_valid);
  return d;
}

void ValiantModel::route_head(Input& in, int port, const PendingHead& ph, uint64_t t) {
  HeadDraws r;
  r.tag = ph.tag;
  r.port = port;
  r.taken = ph.taken;
  r.routed = t;
  r.known = in.known;
  r.slots = in.slots;
  r.adaptive = adaptive(port, ph.vc, ph.header);
  uint32_t dst = Header::unpack(ph.header).dst_group;
  for (int k = 0; k < 2 && r.adaptive; ++k) {
    Slot& s = in.slots[size_t(k)];

    // tests 1 and 2 decide the cost
    if (!s.full || s.bank != regs_.input_bank) continue;
    if (s.group == regs_.group || s.group >= regs_.group_count) continue;
    s.costed = true;
    r.costed[size_t(k)] = true;

    // tests 3 and 4
    if (s.group == dst) continue;
    if (!s.entry_known) {
      r.known = false;
      continue;
    }
    GroupEntry e;
    e.port0 = uint8_t(s.entry & 0x3f);
    e.valid0 = (s.entry >> 7) & 1;
    e.port1 = uint8_t((s.entry >> 8) & 0x3f);
    e.valid1 = (s.entry >> 15) & 1;
    int out = -1;
    if (e.valid0 && usable(e.port0))
      out = e.port0;
    else if (e.valid1 && usable(e.port1))
      out = e.port1;
    if (out < 0) continue;
    Candidate& c = r.candidates[size_t(r.count++)];
    c.slot = k;
    c.group = s.group;
    c.port = out;
    c.hops = int((s.entry >> 16) & 3);
    c.drawn = s.drawn;
  }
  heads_[r.tag] = r;
}

// An empty or stale slot goes before a costed one, slot 0 before slot 1,
// and the slot already being fetched is passed over.
void ValiantModel::fetch(Input& in, uint64_t t) {
  const Draw& d = draws_.back();
  const Fetch& busy = in.landing[0];
  int pick = -1;
  for (int pass = 0; pass < 2 && pick < 0; ++pass) {
    for (int k = 0; k < 2 && pick < 0; ++k) {
      if (busy.on && busy.slot == k) continue;
      const Slot& s = in.slots[size_t(k)];
      bool stale = !s.full || s.bank != regs_.selected || s.group == regs_.group ||
                   s.group >= regs_.group_count;
      if (pass == 0 ? stale : s.costed) pick = k;
    }
  }
  if (pick < 0 || !d.valid) return;
  const Slot& other = in.slots[size_t(1 - pick)];
  if (other.full && other.group == d.group) return;
  if (busy.on && busy.group == d.group) return;

  Fetch& f = in.landing[1];
  f.on = true;
  f.slot = pick;
  f.group = d.group;
  f.bank = regs_.selected;
  f.entry = group_table_[size_t(f.bank)][d.group];
  f.entry_known = group_known_[size_t(f.bank)][d.group];
  f.drawn = t;
}

void ValiantModel::run_to(uint64_t cycle) {
  for (; next_ <= cycle; ++next_) {
    uint64_t t = next_;

    // registers in force and the LFSR
    bool seed = false;
    uint16_t seed_value = 1;
    while (!events_.empty() && events_.begin()->first <= t) {
      const Event& e = events_.begin()->second;
      if (e.seed) {
        seed = true;
        seed_value = uint16_t(e.data & MR_LFSR_SEED_MASK);
        if (seed_value == 0) seed_value = 1;
      }
      apply(e);
      events_.erase(events_.begin());
    }
    history_[t % 3] = regs_;
    if (seed)
      state_ = seed_value;
    else if (t > first_)
      state_ = lfsr_step(state_, kLfsrStepsPerCycle);
    state_history_[t % 3] = state_;
    states_.push_back(state_);
    draws_.push_back(make_draw(t));

    for (int p = 0; p < num_ports_; ++p) {
      Input& in = inputs_[size_t(p)];

      // fetch issued in t - 2 lands
      if (in.landing[0].on) {
        const Fetch& f = in.landing[0];
        Slot& s = in.slots[size_t(f.slot)];
        s.full = true;
        s.group = f.group;
        s.entry = f.entry;
        s.entry_known = f.entry_known;
        s.bank = f.bank;
        s.costed = false;
        s.drawn = f.drawn;
      }
      in.landing[0] = in.landing[1];
      in.landing[1] = Fetch();

      // heads: intake checks of this cycle, routing of the last
      bool routed = false;
      for (auto it = in.heads.begin(); it != in.heads.end();) {
        if (it->taken + 1 == t) {
          route_head(in, p, *it, t);
          routed = true;
          it = in.heads.erase(it);
        } else if (it->taken == t && !bad_head(p, it->vc, it->header)) {
          ++it;
        } else if (it->taken > t) {
          ++it;
        } else {
          it = in.heads.erase(it);
        }
      }
      if (!routed) fetch(in, t);

      // A slot of neither bank is emptied only after this cycle's fetch,
      // because it still holds its group for the test against the other slot.
      for (Slot& s : in.slots)
        if (s.full && s.bank != regs_.input_bank && s.bank != regs_.selected) s.full = false;
    }
  }
}

const HeadDraws* ValiantModel::head(uint32_t tag) const {
  auto it = heads_.find(tag);
  return it == heads_.end() ? nullptr : &it->second;
}

const Draw* ValiantModel::draw(uint64_t cycle) const {
  if (cycle < first_ || cycle - first_ >= draws_.size()) return nullptr;
  return &draws_[size_t(cycle - first_)];
}

uint16_t ValiantModel::lfsr(uint64_t cycle) const {
  if (cycle < first_ || cycle - first_ >= states_.size()) return 0;
  return states_[size_t(cycle - first_)];
}

}  // namespace tb
