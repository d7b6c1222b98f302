// ============================================================================
// pins.h : per-cycle values on the core ports
// ============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "tb_util.h"

namespace tb {

// ----------------------------------------------------------------------------
// One port, testbench to core
// ----------------------------------------------------------------------------
struct PortDrive {
  bool in_valid = false;
  Flit in;
  bool out_ready = false;
  bool cr_valid = false;
  uint8_t cr_vc = 0;
  bool cr_pool = false;
  uint8_t cr_count = 0;
  uint8_t cr_cong = 0;
  bool link_up = false;
};

// ----------------------------------------------------------------------------
// One port, core to testbench
// ----------------------------------------------------------------------------
struct PortSense {
  bool out_valid = false;
  Flit out;
  bool cr_valid = false;
  uint8_t cr_vc = 0;
  bool cr_pool = false;
  uint8_t cr_count = 0;
  uint8_t cr_cong = 0;
  bool link_reset = false;
};

// ----------------------------------------------------------------------------
// AXI4-Lite
// ----------------------------------------------------------------------------
struct AxiDrive {
  bool awvalid = false;
  uint16_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint16_t araddr = 0;
  bool rready = false;
};

struct AxiSense {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
  bool irq = false;
};

// ----------------------------------------------------------------------------
// Core under test
// ----------------------------------------------------------------------------
class Dut {
 public:
  virtual ~Dut() {}
  virtual int num_ports() const = 0;
  virtual int tile_dim() const = 0;
  // Inputs of this cycle, then settle combinational outputs.
  virtual void drive(bool rst_n, const std::vector<PortDrive>& ports, const AxiDrive& axi) = 0;
  virtual void sense(std::vector<PortSense>& ports, AxiSense& axi) = 0;
  // Rising clock edge.
  virtual void clock() = 0;
  virtual void finish() {}
};

Dut* make_dut(int argc, char** argv);

}  // namespace tb
