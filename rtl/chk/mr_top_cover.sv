// ============================================================================
// mr_top_cover.sv : cover points at the ports of mr_top
// ============================================================================

module mr_top_cover
  import mr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] link_up,
    input logic [NUM_PORTS-1:0] link_reset,
    input logic                 s_axi_bvalid,
    input logic [          1:0] s_axi_bresp,
    input logic                 irq
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Link reset after a core reset
  // --------------------------------------------------------------------------
  c_link_reset_up :
  cover property ((link_reset & link_up) != '0);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  c_write_slverr :
  cover property (s_axi_bvalid && (s_axi_bresp == RESP_SLVERR));

  c_irq :
  cover property (irq);

endmodule

bind mr_top mr_top_cover u_mr_top_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_up     (link_up),
    .link_reset  (link_reset),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bresp (s_axi_bresp),
    .irq         (irq)
);
