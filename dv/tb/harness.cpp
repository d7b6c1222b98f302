// ============================================================================
// harness.cpp : clocking, neighbors, register access and end-of-test checks
// ============================================================================
#include "harness.h"

#include <algorithm>
#include <map>

namespace tb {

Harness::Harness(Dut* dut, uint64_t seed)
    : P(dut->num_ports()),
      tile(dut->tile_dim()),
      rng(seed),
      sb(&cfg),
      axi(&rng),
      dut_(dut) {
  cfg.num_ports = P;
  sb.set_ports(P);
  link.resize(P);
  for (int p = 0; p < P; ++p) {
    tx.emplace_back(p, &rng, &sb);
    rx.emplace_back(p, &rng, &sb);
  }
  drv_.resize(P);
  sen_.resize(P);
  seen_low_prev_.assign(P, false);
}

Harness::~Harness() {
  if (trace_) fclose(trace_);
}

// ----------------------------------------------------------------------------
// Clocking
// ----------------------------------------------------------------------------
void Harness::link_change(int port, bool up) {
  debug("port %d %s", port, up ? "up" : "down");
  if (!up) sb.output_cut(port);
  sb.set_port_down(port, !up);
  tx[port].link_change(up);
  rx[port].link_change(up);
}

void Harness::step() {
  g_cycle = cycle;

  // link state of this cycle
  for (int p = 0; p < P; ++p) {
    seen_low_prev_[p] = link[p].seen_low;
    link[p].drive(cycle);
    link[p].update(rst_n, cycle);
    if (link[p].core_up != link[p].core_up_prev) link_change(p, link[p].core_up);
  }

  // drive
  for (int p = 0; p < P; ++p) {
    drv_[p].link_up = link[p].up;
    tx[p].drive(drv_[p], link[p].core_up);
    rx[p].drive(drv_[p], link[p].core_up);
  }
  if (axi_manual)
    adrv_ = axi_pins;
  else
    axi.drive(adrv_, rst_n);
  dut_->drive(rst_n, drv_, adrv_);
  dut_->sense(sen_, asen_);

  // outputs in reset
  // Every rule but irq holds from the first reset cycle, which no clock edge
  // has yet seen with rst_n low. irq comes from a register and is checked
  // from the second cycle.
  if (!rst_n) {
    for (int p = 0; p < P; ++p) {
      const PortSense& s = sen_[p];
      if (!s.link_reset) error("port %d: link_reset low in reset cycle %d", p, reset_cycles_);
      if (s.out_valid) error("port %d: out_valid high in reset cycle %d", p, reset_cycles_);
      if (s.cr_valid) error("port %d: out_cr_valid high in reset cycle %d", p, reset_cycles_);
    }
    const AxiSense& a = asen_;
    if (a.awready || a.wready || a.arready || a.bvalid || a.rvalid)
      error("axi: ready or valid output high in reset cycle %d (aw %d w %d ar %d b %d r %d)",
            reset_cycles_, a.awready, a.wready, a.arready, a.bvalid, a.rvalid);
    if (reset_cycles_ > 0 && a.irq) error("irq high in reset cycle %d", reset_cycles_);
  }

  // observe
  for (int p = 0; p < P; ++p) {
    const PortSense& s = sen_[p];
    if (rst_n && !seen_low_prev_[p] && !s.link_reset)
      error("port %d: link_reset dropped before link_up was seen low", p);
    if (rst_n && !seen_low_prev_[p] && (s.out_valid || s.cr_valid))
      error("port %d: out_valid or out_cr_valid before the port came up after reset", p);
    link[p].sense(s.link_reset);
    if (rst_n) tx[p].sense(s, link[p].core_up, link[p].core_up_prev);
    uint64_t before = rx[p].flits_received;
    rx[p].sense(s, drv_[p], link[p].core_up);
    if (rx[p].flits_received != before) last_progress = cycle;
  }
  if (!axi_manual) axi.sense(asen_, adrv_, rst_n);
  watch_writes();
  if (valiant && rst_n) feed_valiant();
  if (!rst_n) ++reset_cycles_;
  if (trace_ && (trace_started_ || rst_n)) write_trace();
  for (auto& h : hooks) h();
  if (rst_n) log_service_step();

  if (watchdog_on && rst_n && cycle - last_progress > watchdog) {
    if (sb.outstanding_must() > 0) {
      error("watchdog: no output flit for %llu cycles with %d packets owed",
            (unsigned long long)watchdog, sb.outstanding_must());
      sb.report_outstanding(10);
      fprintf(stdout, "FAIL\n");
      fflush(stdout);
      std::exit(1);
    }
    last_progress = cycle;
  }

  dut_->clock();
  ++cycle;
}

void Harness::run(uint64_t n) {
  for (uint64_t i = 0; i < n; ++i) step();
}

bool Harness::run_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (cond()) return true;
    step();
  }
  if (cond()) return true;
  error("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
  return false;
}

void Harness::reset(int cycles) {
  rst_n = false;
  reset_cycles_ = 0;
  step();
  sb.core_reset();
  for (int p = 0; p < P; ++p) {
    for (int v = 0; v < kNumVcs; ++v) tx[p].queue[v].clear();
    tx[p].core_reset();
    rx[p].core_reset();
    tx[p].next_reserve = 16;
    tx[p].next_shared = 384;
    tx[p].cong_interval = int(AdaptCfg().cong_interval);
  }
  axi.core_reset();
  log.clear();
  log_lost = 0;
  log_service_on_ = false;
  log_state_ = LogState::kIdle;
  log_status_.reset();
  log_data_.reset();
  log_pop_.reset();
  cfg.selected = 0;
  run(uint64_t(std::max(cycles - 1, 0)));
  rst_n = true;
  reset_cycles_ = 0;
  last_progress = cycle;
  if (valiant) valiant->core_reset(P, cycle);
}

// ----------------------------------------------------------------------------
// Register writes on the pins
// ----------------------------------------------------------------------------
// A write is accepted in the cycle in which the later of its address and data
// is taken (section 7.1), and it is answered once before the next is taken.
void Harness::watch_writes() {
  if (!rst_n) {
    aw_taken_ = w_taken_ = write_open_ = write_answered_ = false;
    return;
  }
  const AxiDrive& d = adrv_;
  const AxiSense& s = asen_;

  // response of the open write
  if (write_open_ && s.bvalid && !write_answered_) {
    write_.resp = s.bresp;
    write_answered_ = true;
    for (auto& f : write_answer_hooks) f(write_);
  }
  if (write_open_ && s.bvalid && d.bready) write_open_ = write_answered_ = false;

  // address and data
  if (d.awvalid && s.awready) {
    aw_taken_ = true;
    write_.addr = d.awaddr;
  }
  if (d.wvalid && s.wready) {
    w_taken_ = true;
    write_.data = d.wdata;
  }
  if (aw_taken_ && w_taken_) {
    aw_taken_ = w_taken_ = false;
    write_open_ = true;
    write_.accepted = cycle;
    write_.resp = -1;
    for (auto& f : write_accept_hooks) f(write_);
  }
}

// ----------------------------------------------------------------------------
// Valiant model
// ----------------------------------------------------------------------------
// A write acts on the model from its response, which comes in cycle A + 2
// when the value is in force, so the model runs two cycles behind the pins.
// Heads are tagged with the packet id that make_packet puts in data word 2.
void Harness::valiant_on() {
  if (valiant) return;
  valiant = std::make_unique<ValiantModel>();
  valiant->core_reset(P, cycle);
  write_accept_hooks.push_back(
      [this](const RegWrite& w) { valiant->write_accepted(w.addr, w.data, w.accepted); });
  write_answer_hooks.push_back([this](const RegWrite& w) {
    valiant->write_answered(w.addr, w.data, w.accepted, w.resp);
  });
}

void Harness::feed_valiant() {
  for (int p = 0; p < P; ++p)
    if (link[p].core_up && drv_[p].in_valid)
      valiant->flit_taken(p, drv_[p].in, drv_[p].in.data[2], cycle);
  if (cycle >= 2) valiant->run_to(cycle - 2);
}

// ----------------------------------------------------------------------------
// Output trace
// ----------------------------------------------------------------------------
// One line per cycle: the valid, ready and reset outputs as bit masks by
// port, then the payload of each valid only. A payload under a low valid may
// come from a register without reset, so it is left out.
bool Harness::trace_outputs(const char* path) {
  trace_ = fopen(path, "w");
  if (!trace_) return false;
  setvbuf(trace_, nullptr, _IOFBF, 1 << 20);
  return true;
}

void Harness::write_trace() {
  trace_started_ = true;
  uint64_t link_reset = 0, out_valid = 0, cr_valid = 0;
  for (int p = 0; p < P; ++p) {
    link_reset |= uint64_t(sen_[p].link_reset) << p;
    out_valid |= uint64_t(sen_[p].out_valid) << p;
    cr_valid |= uint64_t(sen_[p].cr_valid) << p;
  }
  const AxiSense& a = asen_;
  fprintf(trace_,
          "%llu link_reset=%llx out_valid=%llx out_cr_valid=%llx awready=%d wready=%d bvalid=%d "
          "arready=%d rvalid=%d irq=%d",
          (unsigned long long)cycle, (unsigned long long)link_reset, (unsigned long long)out_valid,
          (unsigned long long)cr_valid, a.awready, a.wready, a.bvalid, a.arready, a.rvalid, a.irq);

  // out_vc, out_head, out_tail, out_err, out_pool, then out_data
  for (int p = 0; p < P; ++p) {
    const PortSense& s = sen_[p];
    if (!s.out_valid) continue;
    fprintf(trace_, " out%d=%d%d%d%d%d:", p, s.out.vc, s.out.head, s.out.tail, s.out.err,
            s.out.pool);
    for (int w = kFlitWords - 1; w >= 0; --w) fprintf(trace_, "%08x", s.out.data[w]);
  }

  // out_cr_vc, out_cr_pool, out_cr_count, out_cr_cong
  for (int p = 0; p < P; ++p) {
    const PortSense& s = sen_[p];
    if (s.cr_valid)
      fprintf(trace_, " out_cr%d=%d%d%x%x", p, s.cr_vc, s.cr_pool, s.cr_count, s.cr_cong);
  }

  if (a.bvalid) fprintf(trace_, " bresp=%d", a.bresp);
  if (a.rvalid) fprintf(trace_, " rresp=%d rdata=%08x", a.rresp, a.rdata);
  fputc('\n', trace_);
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
int Harness::write(uint16_t addr, uint32_t data) {
  auto op = axi.write(addr, data);
  uint64_t t0 = cycle;
  sb.reg_write_begin(addr, data, cycle);
  while (!op->done) {
    step();
    if (cycle - t0 > 2000) {
      error("axi: write to 0x%04x not answered", addr);
      return -1;
    }
  }
  sb.reg_write_end(addr, cycle);
  return op->resp;
}

uint32_t Harness::read(uint16_t addr, int* resp) {
  auto op = axi.read(addr);
  uint64_t t0 = cycle;
  while (!op->done) {
    step();
    if (cycle - t0 > 2000) {
      error("axi: read of 0x%04x not answered", addr);
      if (resp) *resp = -1;
      return 0;
    }
  }
  if (resp) *resp = op->resp;
  return op->rdata;
}

void Harness::write_ok(uint16_t addr, uint32_t data) {
  int r = write(addr, data);
  if (r != reg::kOkay) error("axi: write 0x%08x to 0x%04x answered %d", data, addr, r);
}

uint32_t Harness::read_ok(uint16_t addr) {
  int r;
  uint32_t v = read(addr, &r);
  if (r != reg::kOkay) error("axi: read of 0x%04x answered %d", addr, r);
  return v;
}

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
void Harness::program_switch() {
  write_ok(reg::kSwitchId, (cfg.my_group & 0x1ff) | ((cfg.my_switch & 0x1f) << 16));
  write_ok(reg::kGroupCount, cfg.group_count);
  for (int r = 0; r < 4; ++r) {
    uint32_t v = 0;
    for (int i = 0; i < 16; ++i) {
      int p = r * 16 + i;
      if (p < P) v |= uint32_t(cfg.role[p] & 3) << (2 * i);
    }
    if (r * 16 < P || rng.chance(0.5)) write_ok(reg::kPortRole0 + 4 * r, v);
  }
  write_ok(reg::kPortMaskLo, uint32_t(cfg.mask));
  write_ok(reg::kPortMaskHi, uint32_t(cfg.mask >> 32));
}

void Harness::program_table_entry(int bank, int table, int index) {
  uint32_t data;
  if (table == reg::kTblGroup)
    data = cfg.bank[bank].group[index].encode();
  else if (table == reg::kTblSwitch)
    data = cfg.bank[bank].sw[index].encode();
  else
    data = cfg.bank[bank].ep[index].encode();
  write_ok(reg::kTblAddr, reg::tbl_addr(table, index, bank));
  write_ok(reg::kTblData, data);
}

void Harness::program_bank(int bank) {
  const Bank& b = cfg.bank[bank];
  for (int i = 0; i < 512; ++i)
    if (b.group[i].known) program_table_entry(bank, reg::kTblGroup, i);
  for (int i = 0; i < 32; ++i)
    if (b.sw[i].known) program_table_entry(bank, reg::kTblSwitch, i);
  for (int i = 0; i < 64; ++i)
    if (b.ep[i].known) program_table_entry(bank, reg::kTblEndpoint, i);
}

void Harness::swap_bank(int bank, bool wait_done) {
  write_ok(reg::kBankCtrl, uint32_t(bank & 1));
  cfg.selected = bank & 1;
  if (!wait_done) return;
  uint64_t t0 = cycle;
  while (true) {
    uint32_t v = read_ok(reg::kBankCtrl);
    if ((v & 1) != uint32_t(bank & 1)) error("BANK_CTRL reads 0x%x after selecting %d", v, bank);
    if (v & reg::kBankDone) break;
    if (cycle - t0 > 5000) {
      error("BANK_CTRL done bit not set %llu cycles after the swap",
            (unsigned long long)(cycle - t0));
      break;
    }
  }
}

void Harness::program_adaptive() {
  const AdaptCfg& a = cfg.adapt;
  // A count-0 message can leave under the old interval while the new one is
  // written, so the shorter of the two applies until the writes have settled.
  for (auto& t : tx) t.cong_interval = std::min(t.cong_interval, int(a.cong_interval));
  write_ok(reg::kAdaptBias, a.bias);
  write_ok(reg::kAdaptHyst, a.hyst);
  write_ok(reg::kLfsrSeed, a.lfsr_seed);
  write_ok(reg::kRerouteTimeout, a.reroute_timeout);
  write_ok(reg::kMetricWeight, a.metric_weight());
  write_ok(reg::kCreditRef, a.credit_ref);
  write_ok(reg::kCongSelLo, uint32_t(a.cong_sel));
  write_ok(reg::kCongSelHi, uint32_t(a.cong_sel >> 32));
  write_ok(reg::kCongCtrl, a.cong_ctrl());
  run(8);
  for (auto& t : tx) t.cong_interval = int(a.cong_interval);
}

void Harness::set_port_credit(int port, int reserve, int shared) {
  write_ok(reg::port_reg(port, reg::kPortCredit), reg::port_credit(reserve, shared));
  tx[port].next_reserve = reserve;
  tx[port].next_shared = shared;
}

void Harness::links_hold(bool hold) {
  for (auto& l : link) l.hold_down = hold;
}

bool Harness::wait_links_up(uint64_t limit) {
  return run_until(
      [&] {
        for (int p = 0; p < P; ++p)
          if (!link[p].hold_down && cycle >= link[p].down_until &&
              (!link[p].core_up || !tx[p].credits_home()))
            return false;
        return true;
      },
      limit, "links up and credits advertised");
}

void Harness::start(const std::function<void()>& configure) {
  links_hold(true);
  reset(8);
  program_switch();
  program_bank(1);
  swap_bank(1);
  if (configure) configure();
  links_hold(false);
  wait_links_up();
}

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------
TxPacket Harness::make_packet(const Header& h, int vc) {
  TxPacket p;
  p.id = next_id++;
  p.vc = vc;
  int n = int(std::min<uint32_t>(h.length, 8)) + 1;
  for (int i = 0; i < n; ++i) {
    Flit f;
    for (int w = 0; w < kFlitWords; ++w) f.data[w] = rng.u32();
    if (i == 0) {
      f.set_header(h.pack());
      f.data[2] = p.id;
      f.data[3] = ~p.id;
      f.head = true;
    } else {
      f.data[0] = p.id;
      f.data[1] = 0x5a5a5a00u | uint32_t(i);
    }
    f.vc = uint8_t(vc);
    f.tail = (i == n - 1);
    p.flits.push_back(f);
  }
  return p;
}

bool Harness::find_route(int in_port, int out_port, Phase phase, int cls, Header& h, int& in_vc,
                         bool random_pick) {
  struct Cand {
    Header h;
    int vc;
  };
  std::vector<Cand> found;
  const Bank& bank = cfg.bank[cfg.selected];
  int role = cfg.role[in_port];
  for (int level = 0; level < 4; ++level) {
    if (input_rank(role, level) < 0) continue;
    int vc = (cls << 2) | level;
    std::vector<Header> tries;
    Header b = h;
    b.cls = uint32_t(cls);
    if (role == kEndpoint) b.src_group = cfg.my_group;
    if (phase == kEjection) {
      for (int e = 0; e < 64; ++e) {
        if (!bank.ep[e].known || bank.ep[e].port != out_port) continue;
        Header t = b;
        t.dst_group = cfg.my_group;
        t.dst_switch = cfg.my_switch;
        t.dst_endpoint = uint32_t(e);
        tries.push_back(t);
      }
    } else if (phase == kDestination) {
      for (int s = 0; s < 32; ++s) {
        if (!bank.sw[s].known || bank.sw[s].port != out_port) continue;
        Header t = b;
        t.dst_group = cfg.my_group;
        t.dst_switch = uint32_t(s);
        tries.push_back(t);
      }
    } else {
      for (uint32_t g = 0; g < 512; ++g) {
        if (!bank.group[g].known || g == cfg.my_group) continue;
        Header t = b;
        if (phase == kIntermediate) {
          if (g >= cfg.group_count) continue;
          t.nonminimal = 1;
          t.inter_group = cfg.my_group;
          t.dst_group = g;
        } else if (b.nonminimal) {
          t.inter_group = g;
          t.dst_group = (g + 1) % cfg.group_count;
          if (t.dst_group == cfg.my_group) t.dst_group = (t.dst_group + 1) % cfg.group_count;
          if (t.dst_group == cfg.my_group) continue;
        } else {
          if (g >= cfg.group_count) continue;
          t.dst_group = g;
        }
        tries.push_back(t);
      }
    }
    for (const Header& t : tries) {
      RouteResult r = route(cfg, bank, in_port, vc, t.pack());
      if (r.kind == RouteResult::kDeliver && r.out_port == out_port && r.phase == phase)
        found.push_back({t, vc});
    }
  }
  if (found.empty()) return false;
  const Cand& c = random_pick ? found[size_t(rng.range(0, int(found.size()) - 1))] : found[0];
  h = c.h;
  in_vc = c.vc;
  return true;
}

// ----------------------------------------------------------------------------
// End of test
// ----------------------------------------------------------------------------
bool Harness::drain(uint64_t limit) {
  int quiet = 0;
  bool ok = run_until(
      [&] {
        // the scoreboard walks every packet it holds, so it is asked last
        bool busy = false;
        for (int p = 0; p < P && !busy; ++p) {
          if (!tx[p].idle()) busy = true;
          if (link[p].core_up && (!tx[p].credits_home() || !rx[p].quiet())) busy = true;
        }
        if (!busy) busy = sb.outstanding_must() > 0;
        quiet = busy ? 0 : quiet + 1;
        return quiet >= 64;
      },
      limit, "the core to drain");
  if (!ok) {
    sb.report_outstanding(12);
    for (int p = 0; p < P; ++p) {
      if (!tx[p].idle()) info("  in %d: sender holds %d packets", p, tx[p].queued());
      if (link[p].core_up && !tx[p].credits_home()) {
        std::string s;
        for (int v = 0; v < kNumVcs; ++v)
          s += " " + std::to_string(tx[p].credit(v) + tx[p].deficit(v));
        info("  in %d: credits at the sender%s shared %d (R %d S %d)", p, s.c_str(),
             tx[p].credit_shared() + tx[p].deficit_shared(), tx[p].reserve, tx[p].shared);
      }
    }
  }
  return ok;
}

void Harness::note_log_lost(uint32_t lost) {
  if (lost == log_lost) return;
  if (!allow_log_loss) error("error log lost %u entries", lost);
  log_lost = lost;
}

void Harness::take_log_entry(uint32_t data) {
  if (!(data >> 31)) error("error log entry 0x%08x without the valid bit", data);
  reg::LogEntry e = reg::decode_log(data);
  debug("log: %s port %d vc %d", ev_name(e.code), e.port, e.vc);
  log.push_back(e);
}

void Harness::read_log() {
  // let the interrupt service finish the entry it is on
  log_hold_ = true;
  run_until([&] { return log_state_ == LogState::kIdle; }, 2000, "the error log service");
  for (int round = 0; round < 64; ++round) {
    uint32_t st = read_ok(reg::kErrlogStatus);
    int n = int(st & 0xff);
    note_log_lost(st >> 16);
    if (n == 0) {
      log_hold_ = false;
      return;
    }
    if (n > 16) error("ERRLOG_STATUS counts %d entries", n);
    for (int i = 0; i < n; ++i) {
      take_log_entry(read_ok(reg::kErrlogData));
      write_ok(reg::kErrlogPop, 0);
    }
  }
  log_hold_ = false;
  error("error log does not empty");
}

// ----------------------------------------------------------------------------
// Error log service on the interrupt
// ----------------------------------------------------------------------------
// Reads ERRLOG_STATUS when irq is high, then takes that many entries without
// holding up the test. The pop of an entry is issued once the read of its
// data has been accepted, and the next data read once the pop has been
// accepted, so that reads and pops overlap. A read accepted with or before a
// write returns the value before it (interface section 7.1).
void Harness::log_service(bool on) {
  if (on == log_service_on_) return;
  if (!on) {
    log_hold_ = true;
    run_until([&] { return log_state_ == LogState::kIdle; }, 2000, "the error log service");
    log_hold_ = false;
  }
  log_service_on_ = on;
  write_ok(reg::kIrqEnable, on ? 1u : 0u);
}

void Harness::log_service_step() {
  auto answered = [&](std::shared_ptr<AxiOp>& op) {
    if (!op || !op->done) return false;
    if (op->resp != reg::kOkay)
      error("axi: error log service access to 0x%04x answered %d", op->addr, op->resp);
    return true;
  };
  auto accepted = [](const std::shared_ptr<AxiOp>& op) {
    return !op || op->done || (op->addr_ok && (!op->write || op->data_ok));
  };
  switch (log_state_) {
    case LogState::kIdle:
      if (log_service_on_ && !log_hold_ && asen_.irq) {
        log_status_ = axi.read(reg::kErrlogStatus);
        log_state_ = LogState::kStatus;
      }
      break;

    case LogState::kStatus:
      if (!answered(log_status_)) break;
      log_left_ = int(log_status_->rdata & 0xff);
      note_log_lost(log_status_->rdata >> 16);
      log_status_.reset();
      if (log_left_ > 16) error("ERRLOG_STATUS counts %d entries", log_left_);
      log_state_ = log_left_ > 0 ? LogState::kTake : LogState::kIdle;
      break;

    case LogState::kTake:
      if (answered(log_pop_)) log_pop_.reset();
      if (log_data_ && log_popped_ && answered(log_data_)) {
        take_log_entry(log_data_->rdata);
        log_data_.reset();
        --log_left_;
      }

      // data read, after the previous pop
      if (!log_data_ && log_left_ > 0 && accepted(log_pop_)) {
        log_data_ = axi.read(reg::kErrlogData);
        log_popped_ = false;
      }

      // pop, after the data read
      if (log_data_ && !log_popped_ && log_data_->addr_ok && !log_pop_) {
        log_pop_ = axi.write(reg::kErrlogPop, 0);
        log_popped_ = true;
      }
      if (log_left_ == 0 && !log_data_ && !log_pop_) log_state_ = LogState::kIdle;
      break;
  }
}

// ----------------------------------------------------------------------------
// Lost log entries from the counters
// ----------------------------------------------------------------------------
// The drop and error counters of each port, less the entries of that port in
// the log, give the events that the log lost. Their sum must equal the lost
// count of ERRLOG_STATUS unless that count has saturated.
void Harness::account_lost_log(std::vector<int>& drops, std::vector<int>& errors) {
  drops.assign(size_t(P), 0);
  errors.assign(size_t(P), 0);
  for (const reg::LogEntry& e : log) {
    if (e.port >= P) continue;
    if (ev_is_drop(e.code))
      --drops[size_t(e.port)];
    else
      --errors[size_t(e.port)];
  }
  int64_t beyond = 0;
  for (int p = 0; p < P; ++p) {
    drops[size_t(p)] += int(read_ok(reg::port_reg(p, reg::kCntDrops)));
    errors[size_t(p)] += int(read_ok(reg::port_reg(p, reg::kCntErrors)));
    if (drops[size_t(p)] < 0 || errors[size_t(p)] < 0) {
      error("port %d counts fewer drops or errors than the log holds (%d, %d beyond it)", p,
            drops[size_t(p)], errors[size_t(p)]);
      drops[size_t(p)] = std::max(drops[size_t(p)], 0);
      errors[size_t(p)] = std::max(errors[size_t(p)], 0);
    }
    beyond += drops[size_t(p)] + errors[size_t(p)];
  }
  if (log_lost < 0xffff && beyond != int64_t(log_lost))
    error("error log lost %u entries, but the counters hold %lld events beyond the log",
          log_lost, (long long)beyond);
  if (!(read_ok(reg::kIrqStatus) & 2)) error("IRQ_STATUS overflow bit clear after a lost entry");
  info("error log lost %u entries, taken from the drop and error counters", log_lost);
}

void Harness::check_counters() {
  std::vector<int> drops(P, 0), errors(P, 0);
  for (const reg::LogEntry& e : log) {
    if (e.port >= P) {
      error("log entry for port %d, which does not exist", e.port);
      continue;
    }
    if (ev_is_drop(e.code))
      ++drops[e.port];
    else
      ++errors[e.port];
  }
  for (int p = 0; p < P; ++p) {
    struct {
      uint16_t off;
      uint64_t want;
      const char* name;
      bool check;
    } c[] = {
        {reg::kCntFlitsIn, sb.flits_in[p], "CNT_FLITS_IN", true},
        {reg::kCntPktsIn, sb.pkts_in[p], "CNT_PKTS_IN", true},
        {reg::kCntFlitsOut, sb.flits_out[p], "CNT_FLITS_OUT", check_out_counters},
        {reg::kCntPktsOut, sb.pkts_out[p], "CNT_PKTS_OUT", check_out_counters},
        {reg::kCntDrops, uint64_t(drops[p]), "CNT_DROPS", log_lost == 0},
        {reg::kCntErrors, uint64_t(errors[p]), "CNT_ERRORS", log_lost == 0},
    };
    for (auto& x : c) {
      uint32_t v = read_ok(reg::port_reg(p, x.off));
      if (x.check && v != uint32_t(x.want))
        error("port %d %s reads %u, expected %llu", p, x.name, v, (unsigned long long)x.want);
    }

    // routing counters, within what the scoreboard could tell
    uint64_t nonmin_lo, nonmin_hi, revised_lo, revised_hi;
    sb.route_counts(p, &nonmin_lo, &nonmin_hi, &revised_lo, &revised_hi);
    uint32_t nonmin = read_ok(reg::port_reg(p, reg::kCntNonmin));
    uint32_t revised = read_ok(reg::port_reg(p, reg::kCntRevised));
    if (nonmin < nonmin_lo || nonmin > nonmin_hi)
      error("port %d CNT_NONMIN reads %u, expected %llu to %llu", p, nonmin,
            (unsigned long long)nonmin_lo, (unsigned long long)nonmin_hi);
    if (revised < revised_lo || revised > revised_hi)
      error("port %d CNT_REVISED reads %u, expected %llu to %llu", p, revised,
            (unsigned long long)revised_lo, (unsigned long long)revised_hi);
  }
}

int Harness::finish() {
  drain();
  read_log();
  uint32_t empty = read_ok(reg::kErrlogData);
  if (empty != 0) error("ERRLOG_DATA reads 0x%08x with the log empty", empty);
  std::map<std::pair<int, int>, int> summary;
  for (const reg::LogEntry& e : log) ++summary[{e.port, e.code}];
  for (auto& kv : summary)
    info("log: port %d %s x%d", kv.first.first, ev_name(kv.first.second), kv.second);
  std::vector<int> lost_drops, lost_errors;
  if (log_lost > 0) account_lost_log(lost_drops, lost_errors);
  sb.finish(log, lost_drops, lost_errors);
  check_counters();

  // credits on every up link: the sender holds its allocation, and the
  // receiver has handed back every flit it took
  for (int p = 0; p < P; ++p) {
    if (!link[p].core_up) continue;
    if (!tx[p].credits_home()) error("in %d: sender credits not back at R and S", p);
    for (int v = 0; v < kNumVcs; ++v)
      if (rx[p].given(v) - rx[p].taken(v) != rx[p].allocation(v))
        error("out %d vc %d: core holds %lld reserve credits, allocation %d", p, v,
              (long long)(rx[p].given(v) - rx[p].taken(v)), rx[p].allocation(v));
    if (rx[p].given_shared() - rx[p].taken_shared() != rx[p].shared)
      error("out %d: core holds %lld shared credits, allocation %d", p,
            (long long)(rx[p].given_shared() - rx[p].taken_shared()), rx[p].shared);
  }
  info("end: %llu packets in, %llu delivered, %zu log events, %d errors",
       (unsigned long long)sb.injected, (unsigned long long)sb.delivered, log.size(), g_errors);
  return g_errors;
}

// Holds the neighbor's credits of one output and offers more one-flit packets
// than the neighbor's allocation: exactly R + S flits must arrive, which shows
// that the core's counters for the output equal the advertised allocation.
void Harness::probe_output(int out_port, int out_vc, const Header& head, int in_vc,
                           const std::vector<int>& inputs) {
  Receiver& r = rx[out_port];
  drain();
  r.withhold = true;
  uint64_t start = r.flits_received;
  int want = r.allocation(out_vc) + r.shared;
  int offered = want + 4;
  bool wd = watchdog_on;
  watchdog_on = false;
  for (int i = 0; i < offered; ++i) {
    int in = inputs[size_t(i) % inputs.size()];
    Header h = head;
    h.length = 0;
    // one flow per input, for heads that are ordered
    h.src_endpoint = uint32_t(in);
    TxPacket p = make_packet(h, in_vc);
    send(in, std::move(p));
  }
  uint64_t last = r.flits_received;
  uint64_t still = 0;
  while (still < 600) {
    step();
    if (r.flits_received != last) {
      last = r.flits_received;
      still = 0;
    } else {
      ++still;
    }
  }
  int got = int(r.flits_received - start);
  if (got != want)
    error("probe out %d vc %d: %d flits arrived with the neighbor holding its credits, "
          "allocation %d",
          out_port, out_vc, got, want);
  else
    info("probe out %d vc %d: %d flits as allocated", out_port, out_vc, got);
  r.withhold = false;
  watchdog_on = wd;
  drain();
}

}  // namespace tb
