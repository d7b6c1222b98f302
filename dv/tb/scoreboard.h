// ============================================================================
// scoreboard.h : packet expectations, output checks and event accounting
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <unordered_map>
#include <vector>

#include "model.h"
#include "regs.h"
#include "tb_util.h"

namespace tb {

// ----------------------------------------------------------------------------
// Packet as the neighbor puts it on an input link
// ----------------------------------------------------------------------------
struct Expect;

struct TxPacket {
  uint32_t id = 0;
  int vc = 0;
  std::vector<Flit> flits;
  // Charge this pool without looking at the credits (a cheating sender).
  int force_pool = -1;
  // Packet without a head: no expectation, the test adds its events.
  bool stray = false;
  // Expected code when the last planned flit carries no tail.
  int open_end = kLenShort;
  // Rewrites the expectation once the packet has been sent.
  std::function<void(Expect&, int sent)> custom;
  // idle cycles on this VC after flit pause_at, and after each flit before it
  int pause_at = -1;
  int pause_len = 0;
  int spread = 0;
  int sent = 0;
};

// ----------------------------------------------------------------------------
// Expected outcome of one packet
// ----------------------------------------------------------------------------
struct Alt {
  bool deliver = false;
  int port = -1;
  int vc = -1;
  int code = kEvNone;
  int ev_port = -1;
  int ev_vc = -1;
  // delivery through an intermediate group chosen here
  Outcome route;
};

struct Expect {
  uint32_t id = 0;
  int in_port = 0;
  int in_vc = 0;
  uint64_t header = 0;
  uint64_t t_in = 0;
  uint64_t seq = 0;
  std::vector<Alt> alts;
  std::vector<Flit> link;
  AdaptPoint point = kNotAdaptive;
  int in_rank = -1;

  // known once the sender is done with the packet
  bool sent_done = false;
  std::vector<Flit> body;
  bool flex = false;
  std::vector<reg::LogEntry> events;

  // output side
  int rx_state = 0;
  int rx_port = -1;
  int rx_vc = -1;
  int rx_pool = -1;
  uint64_t rx_header = 0;
  // 0 minimal, 1 Valiant here, 2 either
  int rx_valiant = 0;
  std::vector<Flit> rx;
  uint64_t t_out = 0;
  uint64_t t_tail = 0;

  bool may_deliver() const;
  bool must_deliver() const;
};

// ----------------------------------------------------------------------------
// Scoreboard
// ----------------------------------------------------------------------------
class Scoreboard {
 public:
  enum RxState { kRxNone = 0, kRxOpen = 1, kRxDone = 2, kRxCut = 3 };

  explicit Scoreboard(SwitchCfg* cfg) : cfg_(cfg) { reset_traces(); }
  void set_ports(int n);

  // routing state
  // While a swap is near, a head may be routed by either bank.
  void set_swap_window(bool on) { swap_window_ = on; }
  void set_port_down(int port, bool down);

  // input side
  void head_sent(const TxPacket& pkt, int port);
  void flit_sent(int port, const Flit& f);
  void packet_sent(const TxPacket& pkt, int port, bool aborted);

  // output side
  void flit_out(int port, const Flit& f);
  void output_cut(int port);

  // Writes of ADAPT_BIAS, ADAPT_HYST and REROUTE_TIMEOUT. The old value may
  // still apply until the write has been answered.
  void reg_write_begin(uint16_t addr, uint32_t data, uint64_t cycle);
  void reg_write_end(uint16_t addr, uint64_t cycle);

  // events expected by the test beyond the packets
  void expect_event(int code, int port, int vc) { extra_events_.push_back({code, port, vc}); }

  void core_reset();
  int outstanding_must() const;
  int outstanding_any() const;
  void report_outstanding(int limit) const;
  // Matches the log against the packets; returns errors found. Events that
  // the log lost are given per port as counts of drops and of other errors.
  int finish(const std::vector<reg::LogEntry>& log, const std::vector<int>& lost_drops = {},
             const std::vector<int>& lost_errors = {});

  // statistics
  uint64_t flits_in[64] = {};
  uint64_t pkts_in[64] = {};
  uint64_t flits_out[64] = {};
  uint64_t pkts_out[64] = {};
  uint64_t delivered = 0;
  uint64_t delivered_flits = 0;
  uint64_t injected = 0;
  // CNT_NONMIN and CNT_REVISED per input: packets known to be routed
  // nonminimally or revised here, and those that may have been
  uint64_t nonmin_sure[64] = {};
  uint64_t nonmin_maybe[64] = {};
  uint64_t revised_sure[64] = {};
  uint64_t revised_maybe[64] = {};
  void route_counts(int port, uint64_t* nonmin_lo, uint64_t* nonmin_hi, uint64_t* revised_lo,
                    uint64_t* revised_hi) const;
  void clear_counts();
  std::function<void(const Expect&, int port)> on_head_out;
  std::function<void(const Expect&, int port)> on_tail_out;
  // keeps delivered packets for inspection by a test
  bool keep_delivered = false;
  std::vector<Expect> done_list;

 private:
  void build_alts(Expect& e);
  void build_body(Expect& e, const TxPacket& pkt, bool aborted);
  void check_done(Expect& e);
  void retire(Expect& e);

  struct OutOpen {
    bool open = false;
    uint32_t id = 0;
  };

  SwitchCfg* cfg_;
  int num_ports_ = 0;
  bool swap_window_ = false;
  std::vector<bool> port_down_;
  std::vector<OutOpen> out_open_;
  std::unordered_map<uint32_t, Expect> pending_;
  uint64_t seq_ = 0;
  // Register values with the cycles in which each may apply
  struct RegSpan {
    uint64_t from;
    uint64_t until;
    uint32_t value;
  };
  struct RegTrace {
    std::vector<RegSpan> spans;
    size_t previous = 0;
  };
  RegTrace bias_trace_, hyst_trace_, timeout_trace_;
  RegTrace* trace_of(uint16_t addr);
  void reset_traces();
  void cost_window(uint64_t from, uint64_t to, uint32_t* bias_min, uint32_t* hyst_max) const;
  bool may_have_moved(const Expect& e, uint32_t* bias_min, uint32_t* hyst_max) const;

  // youngest packet that has left, per input VC and output VC
  std::map<uint64_t, uint64_t> order_last_;
  uint64_t valiant_soon_ = 0;
  uint64_t valiant_late_ = 0;
  uint64_t passed_as_move_ = 0;
  // youngest ordered packet that has left, per flow and input VC
  struct FlowLast {
    uint64_t seq = 0;
    uint32_t id = 0;
  };
  std::map<std::vector<uint32_t>, FlowLast> flow_last_;
  std::vector<reg::LogEntry> extra_events_;
  std::vector<reg::LogEntry> shape_events_;
  std::vector<Expect> unresolved_;
};

}  // namespace tb
