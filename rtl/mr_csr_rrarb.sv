// ============================================================================
// mr_csr_rrarb.sv : round-robin arbiter, one grant per cycle
// ============================================================================

module mr_csr_rrarb #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] req,
    output logic [WIDTH-1:0] grant
);

  // Requests at or above the bit after the last grant go first. The lowest
  // set bit is isolated with x & -x, so the pick is a carry chain, not a scan.
  logic [WIDTH-1:0] mask_q;
  logic [WIDTH-1:0] masked;

  assign masked = req & mask_q;
  assign grant  = (|masked) ? (masked & (~masked + 1'b1)) : (req & (~req + 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (|req) begin
      mask_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
