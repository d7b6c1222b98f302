// ============================================================================
// dut_vl.cpp : Verilator model of mr_top behind the pin interface
// ============================================================================
#include <cstdlib>
#include <cstring>
#include <memory>
#include <type_traits>

#include "Vmr_top.h"
#include "pins.h"
#include "verilated.h"

namespace tb {

// ----------------------------------------------------------------------------
// Bit fields of packed port vectors
// ----------------------------------------------------------------------------
template <typename T>
static inline typename std::enable_if<std::is_integral<T>::value>::type put_bits(T& sig, int lsb,
                                                                                   int width,
                                                                                   uint64_t v) {
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  uint64_t s = uint64_t(sig);
  s = (s & ~(mask << lsb)) | ((v & mask) << lsb);
  sig = T(s);
}

template <std::size_t N>
static inline void put_bits(VlWide<N>& sig, int lsb, int width, uint64_t v) {
  for (int b = 0; b < width;) {
    int bit = lsb + b;
    int word = bit >> 5;
    int off = bit & 31;
    int take = 32 - off;
    if (take > width - b) take = width - b;
    uint32_t mask = (take == 32) ? 0xffffffffu : (((1u << take) - 1) << off);
    uint32_t val = uint32_t((v >> b) << off) & mask;
    sig[word] = (sig[word] & ~mask) | val;
    b += take;
  }
}

template <typename T>
static inline typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(
    const T& sig, int lsb, int width) {
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  return (uint64_t(sig) >> lsb) & mask;
}

template <std::size_t N>
static inline uint64_t get_bits(const VlWide<N>& sig, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width;) {
    int bit = lsb + b;
    int word = bit >> 5;
    int off = bit & 31;
    int take = 32 - off;
    if (take > width - b) take = width - b;
    uint64_t chunk = (sig[word] >> off) & ((take == 32) ? 0xffffffffu : ((1u << take) - 1));
    v |= chunk << b;
    b += take;
  }
  return v;
}

template <std::size_t N>
static inline void put_flit_data(VlWide<N>& sig, int port, const Flit& f) {
  for (int i = 0; i < kFlitWords; ++i) sig[port * kFlitWords + i] = f.data[i];
}

template <std::size_t N>
static inline void get_flit_data(const VlWide<N>& sig, int port, Flit& f) {
  for (int i = 0; i < kFlitWords; ++i) f.data[i] = sig[port * kFlitWords + i];
}

// ----------------------------------------------------------------------------
// Verilated core
// ----------------------------------------------------------------------------
class VlDut : public Dut {
 public:
  VlDut(int argc, char** argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->fatalOnError(false);
    ctx_->randReset(2);
    ctx_->commandArgs(argc, argv);
    top_ = std::make_unique<Vmr_top>(ctx_.get(), "top");
    const char* g = ctx_->commandArgsPlusMatch("rtl_reset_edge_grace");
    reset_grace_ = g && *g;
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    check();
  }

  // A coverage build writes its counts when the model is deleted, which a
  // run that ends on an RTL assertion never reaches.
  ~VlDut() override {
#if VM_COVERAGE
    ctx_->coveragep()->write(ctx_->coverageFilename());
#endif
  }

  int num_ports() const override { return MR_TILE_DIM * MR_TILE_DIM; }
  int tile_dim() const override { return MR_TILE_DIM; }

  void drive(bool rst_n, const std::vector<PortDrive>& ports, const AxiDrive& axi) override {
    Vmr_top& t = *top_;
    first_reset_edge_ = !rst_n && (last_rst_n_ || edges_ == 0);
    last_rst_n_ = rst_n;
    t.rst_n = rst_n;
    for (int p = 0; p < num_ports(); ++p) {
      const PortDrive& d = ports[p];
      put_bits(t.in_valid, p, 1, d.in_valid);
      put_flit_data(t.in_data, p, d.in);
      put_bits(t.in_vc, p * 3, 3, d.in.vc);
      put_bits(t.in_head, p, 1, d.in.head);
      put_bits(t.in_tail, p, 1, d.in.tail);
      put_bits(t.in_err, p, 1, d.in.err);
      put_bits(t.in_pool, p, 1, d.in.pool);
      put_bits(t.out_ready, p, 1, d.out_ready);
      put_bits(t.in_cr_valid, p, 1, d.cr_valid);
      put_bits(t.in_cr_vc, p * 3, 3, d.cr_vc);
      put_bits(t.in_cr_pool, p, 1, d.cr_pool);
      put_bits(t.in_cr_count, p * 4, 4, d.cr_count);
      put_bits(t.in_cr_cong, p * 4, 4, d.cr_cong);
      put_bits(t.link_up, p, 1, d.link_up);
    }
    t.s_axi_awvalid = axi.awvalid;
    t.s_axi_awaddr = axi.awaddr;
    t.s_axi_awprot = 0;
    t.s_axi_wvalid = axi.wvalid;
    t.s_axi_wdata = axi.wdata;
    t.s_axi_wstrb = axi.wstrb;
    t.s_axi_bready = axi.bready;
    t.s_axi_arvalid = axi.arvalid;
    t.s_axi_araddr = axi.araddr;
    t.s_axi_arprot = 0;
    t.s_axi_rready = axi.rready;
    t.eval();
    check();
  }

  void sense(std::vector<PortSense>& ports, AxiSense& axi) override {
    Vmr_top& t = *top_;
    for (int p = 0; p < num_ports(); ++p) {
      PortSense& s = ports[p];
      s.out_valid = get_bits(t.out_valid, p, 1);
      get_flit_data(t.out_data, p, s.out);
      s.out.vc = get_bits(t.out_vc, p * 3, 3);
      s.out.head = get_bits(t.out_head, p, 1);
      s.out.tail = get_bits(t.out_tail, p, 1);
      s.out.err = get_bits(t.out_err, p, 1);
      s.out.pool = get_bits(t.out_pool, p, 1);
      s.cr_valid = get_bits(t.out_cr_valid, p, 1);
      s.cr_vc = get_bits(t.out_cr_vc, p * 3, 3);
      s.cr_pool = get_bits(t.out_cr_pool, p, 1);
      s.cr_count = get_bits(t.out_cr_count, p * 4, 4);
      s.cr_cong = get_bits(t.out_cr_cong, p * 4, 4);
      s.link_reset = get_bits(t.link_reset, p, 1);
    }
    axi.awready = t.s_axi_awready;
    axi.wready = t.s_axi_wready;
    axi.bvalid = t.s_axi_bvalid;
    axi.bresp = t.s_axi_bresp;
    axi.arready = t.s_axi_arready;
    axi.rvalid = t.s_axi_rvalid;
    axi.rdata = t.s_axi_rdata;
    axi.rresp = t.s_axi_rresp;
    axi.irq = t.irq;
  }

  void clock() override {
    ++edges_;
    ctx_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    check();
    ctx_->timeInc(1);
    top_->clk = 0;
  }

  void finish() override { top_->final(); }

 private:
  void check() {
    // With +rtl_reset_edge_grace an RTL assertion that fails at the first
    // clock edge of a reset is reported and the run goes on.
    if (ctx_->gotError() && reset_grace_ && first_reset_edge_) {
      fprintf(stdout, "WARNING @%llu: RTL assertion failed at the first edge of reset\n",
              (unsigned long long)g_cycle);
      ctx_->gotError(false);
      ctx_->gotFinish(false);
      return;
    }
    if (ctx_->gotError()) {
      error("simulation stopped by an assertion or $fatal in the RTL");
      fprintf(stdout, "FAIL\n");
      fflush(stdout);
      std::exit(1);
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmr_top> top_;
  uint64_t edges_ = 0;
  bool reset_grace_ = false;
  bool first_reset_edge_ = false;
  bool last_rst_n_ = false;
};

Dut* make_dut(int argc, char** argv) { return new VlDut(argc, argv); }

}  // namespace tb
