// ============================================================================
// axi.h : AXI4-Lite master with protocol checks
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <memory>

#include "pins.h"
#include "tb_util.h"

namespace tb {

struct AxiOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  int resp = -1;
  uint32_t rdata = 0;
  bool done = false;
  // address (and data) accepted
  uint64_t accepted = 0;
  bool addr_ok = false;
  bool data_ok = false;
  int wait = 0;
};

class AxiMaster {
 public:
  explicit AxiMaster(Rng* rng) : rng_(rng) {}

  // Chance of holding back a valid or a ready for one more cycle.
  double delay = 0.25;
  // Byte strobes driven with write data; the core ignores them.
  uint8_t strobe = 0xf;
  // Write channel order: -1 random, 0 together, 1 address first, 2 data first.
  int order = -1;

  std::shared_ptr<AxiOp> write(uint16_t addr, uint32_t data);
  std::shared_ptr<AxiOp> read(uint16_t addr);
  bool busy() const { return wr_ || rd_ || !wq_.empty() || !rq_.empty(); }

  void drive(AxiDrive& d, bool rst_n);
  void sense(const AxiSense& s, const AxiDrive& d, bool rst_n);
  void core_reset();

 private:
  Rng* rng_;
  std::deque<std::shared_ptr<AxiOp>> wq_;
  std::deque<std::shared_ptr<AxiOp>> rq_;
  std::shared_ptr<AxiOp> wr_;
  std::shared_ptr<AxiOp> rd_;
  int aw_first_ = 0;
  bool b_held_ = false;
  uint8_t b_resp_ = 0;
  bool r_held_ = false;
  uint8_t r_resp_ = 0;
  uint32_t r_data_ = 0;
};

}  // namespace tb
