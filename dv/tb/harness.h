// ============================================================================
// harness.h : clocking, neighbors, register access and end-of-test checks
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "axi.h"
#include "model.h"
#include "neighbor.h"
#include "pins.h"
#include "regs.h"
#include "scoreboard.h"

namespace tb {

class Harness {
 public:
  Harness(Dut* dut, uint64_t seed);
  ~Harness();

  int ports() const { return P; }
  bool irq() const { return asen_.irq; }

  // AXI4-Lite pins driven by the test in place of the master, and the
  // slave outputs seen in the last cycle
  bool axi_manual = false;
  AxiDrive axi_pins;
  const AxiSense& axi_seen() const { return asen_; }
  // core outputs of one port seen in the last cycle
  const PortSense& port_seen(int port) const { return sen_[size_t(port)]; }
  int P;
  int tile;
  Rng rng;
  SwitchCfg cfg;
  Scoreboard sb;
  AxiMaster axi;
  std::vector<LinkModel> link;
  std::vector<Sender> tx;
  std::vector<Receiver> rx;
  bool rst_n = false;
  uint64_t cycle = 0;

  // output trace from the first cycle after reset, for runs that must agree
  bool trace_outputs(const char* path);

  // per-cycle hooks, run after the outputs of the cycle are seen
  std::vector<std::function<void()>> hooks;

  // register writes seen on the AXI4-Lite pins, reported in the cycle of
  // acceptance and again in the first cycle of the response
  struct RegWrite {
    uint16_t addr = 0;
    uint32_t data = 0;
    uint64_t accepted = 0;
    int resp = -1;
  };
  std::vector<std::function<void(const RegWrite&)>> write_accept_hooks;
  std::vector<std::function<void(const RegWrite&)>> write_answer_hooks;

  // Valiant draw and slot model, fed from the pins once turned on
  std::unique_ptr<ValiantModel> valiant;
  void valiant_on();

  // watchdog: cycles without an output flit while packets are owed
  uint64_t watchdog = 20000;
  bool watchdog_on = true;
  uint64_t last_progress = 0;

  // end-of-test options
  // With allow_log_loss, entries lost to a full error log are taken from the
  // drop and error counters at the end of the test.
  bool check_out_counters = true;
  bool allow_log_loss = false;
  std::vector<reg::LogEntry> log;
  uint32_t log_lost = 0;

  // error log drained on the interrupt while the test runs
  void log_service(bool on);
  bool log_service_idle() const { return log_state_ == LogState::kIdle; }

  // clocking
  void step();
  void run(uint64_t n);
  bool run_until(const std::function<bool()>& cond, uint64_t limit, const char* what);
  void reset(int cycles);

  // registers
  int write(uint16_t addr, uint32_t data);
  uint32_t read(uint16_t addr, int* resp = nullptr);
  void write_ok(uint16_t addr, uint32_t data);
  uint32_t read_ok(uint16_t addr);

  // configuration from cfg
  void program_switch();
  void program_table_entry(int bank, int table, int index);
  void program_bank(int bank);
  void swap_bank(int bank, bool wait_done = true);
  void set_port_credit(int port, int reserve, int shared);
  void program_adaptive();
  void links_hold(bool hold);
  bool wait_links_up(uint64_t limit = 4000);
  void start(const std::function<void()>& configure = nullptr);

  // traffic
  uint32_t next_id = 1;
  TxPacket make_packet(const Header& h, int vc);
  void send(int port, TxPacket p) { tx[port].queue[p.vc].push_back(std::move(p)); }
  bool find_route(int in_port, int out_port, Phase phase, int cls, Header& h, int& in_vc,
                  bool random_pick = true);

  // end of test
  bool drain(uint64_t limit = 200000);
  void read_log();
  void account_lost_log(std::vector<int>& drops, std::vector<int>& errors);
  void check_counters();
  int finish();
  void probe_output(int out_port, int out_vc, const Header& h, int in_vc,
                    const std::vector<int>& inputs);

 private:
  void link_change(int port, bool up);
  void note_log_lost(uint32_t lost);
  void take_log_entry(uint32_t data);
  void log_service_step();
  void write_trace();
  void watch_writes();
  void feed_valiant();

  enum class LogState { kIdle, kStatus, kTake };
  bool log_service_on_ = false;
  bool log_hold_ = false;
  LogState log_state_ = LogState::kIdle;
  std::shared_ptr<AxiOp> log_status_;
  std::shared_ptr<AxiOp> log_data_;
  std::shared_ptr<AxiOp> log_pop_;
  bool log_popped_ = false;
  int log_left_ = 0;

  std::unique_ptr<Dut> dut_;
  std::vector<PortDrive> drv_;
  std::vector<PortSense> sen_;
  AxiDrive adrv_;
  AxiSense asen_;
  std::vector<bool> seen_low_prev_;
  int reset_cycles_ = 0;
  bool aw_taken_ = false;
  bool w_taken_ = false;
  bool write_open_ = false;
  bool write_answered_ = false;
  RegWrite write_;
  FILE* trace_ = nullptr;
  bool trace_started_ = false;
};

}  // namespace tb
