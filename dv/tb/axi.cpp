// ============================================================================
// axi.cpp : AXI4-Lite master with protocol checks
// ============================================================================
#include "axi.h"

namespace tb {

std::shared_ptr<AxiOp> AxiMaster::write(uint16_t addr, uint32_t data) {
  auto op = std::make_shared<AxiOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  wq_.push_back(op);
  return op;
}

std::shared_ptr<AxiOp> AxiMaster::read(uint16_t addr) {
  auto op = std::make_shared<AxiOp>();
  op->addr = addr;
  rq_.push_back(op);
  return op;
}

void AxiMaster::core_reset() {
  if (wr_) {
    wr_->done = true;
    wr_->resp = -2;
  }
  if (rd_) {
    rd_->done = true;
    rd_->resp = -2;
  }
  wr_.reset();
  rd_.reset();
  b_held_ = false;
  r_held_ = false;
}

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------
void AxiMaster::drive(AxiDrive& d, bool rst_n) {
  // idle values carry noise so that a slave that ignores valid is caught
  d.awaddr = uint16_t(rng_->u32());
  d.wdata = rng_->u32();
  d.araddr = uint16_t(rng_->u32());
  d.wstrb = uint8_t(rng_->range(0, 15));
  bool keep_aw = d.awvalid && wr_ && !wr_->addr_ok;
  bool keep_w = d.wvalid && wr_ && !wr_->data_ok;
  bool keep_ar = d.arvalid && rd_ && !rd_->addr_ok;
  d.awvalid = false;
  d.wvalid = false;
  d.arvalid = false;
  d.bready = rng_->chance(1.0 - delay);
  d.rready = rng_->chance(1.0 - delay);
  if (!rst_n) return;

  if (!wr_ && !wq_.empty()) {
    wr_ = wq_.front();
    wq_.pop_front();
    aw_first_ = order >= 0 ? order : rng_->range(0, 2);
  }
  if (!rd_ && !rq_.empty()) {
    rd_ = rq_.front();
    rq_.pop_front();
  }

  if (wr_) {
    bool aw_go = keep_aw || (!wr_->addr_ok && (aw_first_ != 2 || wr_->data_ok) &&
                             !rng_->chance(delay));
    bool w_go = keep_w || (!wr_->data_ok && (aw_first_ != 1 || wr_->addr_ok) &&
                           !rng_->chance(delay));
    if (aw_first_ == 0 && !keep_aw && !keep_w && aw_go != w_go) {
      aw_go = w_go = aw_go && w_go;
    }
    if (aw_go) {
      d.awvalid = true;
      d.awaddr = wr_->addr;
    }
    if (w_go) {
      d.wvalid = true;
      d.wdata = wr_->data;
      d.wstrb = strobe;
    }
  }
  if (rd_ && (keep_ar || (!rd_->addr_ok && !rng_->chance(delay)))) {
    d.arvalid = true;
    d.araddr = rd_->addr;
  }
}

// ----------------------------------------------------------------------------
// Sense
// ----------------------------------------------------------------------------
void AxiMaster::sense(const AxiSense& s, const AxiDrive& d, bool rst_n) {
  // the harness checks the outputs in reset
  if (!rst_n) {
    b_held_ = r_held_ = false;
    return;
  }

  // responses, checked before this cycle's address handshakes
  if (b_held_ && (!s.bvalid || s.bresp != b_resp_))
    error("axi: write response changed before it was taken");
  b_held_ = false;
  if (s.bvalid) {
    if (!wr_ || !wr_->addr_ok || !wr_->data_ok) {
      error("axi: bvalid without an accepted write");
    } else if (d.bready) {
      wr_->resp = s.bresp;
      wr_->done = true;
      wr_.reset();
    } else {
      b_held_ = true;
      b_resp_ = s.bresp;
    }
  }
  if (r_held_ && (!s.rvalid || s.rresp != r_resp_ || s.rdata != r_data_))
    error("axi: read response changed before it was taken");
  r_held_ = false;
  if (s.rvalid) {
    if (!rd_ || !rd_->addr_ok) {
      error("axi: rvalid without an accepted read");
    } else if (d.rready) {
      rd_->resp = s.rresp;
      rd_->rdata = s.rdata;
      rd_->done = true;
      rd_.reset();
    } else {
      r_held_ = true;
      r_resp_ = s.rresp;
      r_data_ = s.rdata;
    }
  }

  // address and data handshakes
  if (wr_) {
    if (d.awvalid && s.awready) {
      wr_->addr_ok = true;
      if (wr_->data_ok || (d.wvalid && s.wready)) wr_->accepted = g_cycle;
    }
    if (d.wvalid && s.wready) {
      wr_->data_ok = true;
      if (wr_->addr_ok) wr_->accepted = g_cycle;
    }
  }
  if (rd_ && d.arvalid && s.arready) {
    rd_->addr_ok = true;
    rd_->accepted = g_cycle;
  }
}

}  // namespace tb
