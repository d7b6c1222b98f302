// ============================================================================
// mr_csr_counters.sv : one port's saturating status counters
// ============================================================================

module mr_csr_counters
  import mr_pkg::*;
#(
    parameter  int NUM_SOURCES  = 4,
    localparam int NUM_COUNTERS = 8,
    localparam int COUNT_BITS   = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flit_in,
    input  logic                                      pkt_in,
    input  logic                                      flit_out,
    input  logic                                      pkt_out,
    input  logic                                      nonmin,
    input  logic                                      revised,
    input  logic                                      moved_nonmin,
    input  logic                                      moved_revised,
    input  mr_ev_t [ NUM_SOURCES-1:0]                 ev,
    input  logic   [NUM_COUNTERS-1:0]                 clear,
    output logic   [NUM_COUNTERS-1:0][COUNT_BITS-1:0] count
);

  // --------------------------------------------------------------------------
  // Counter order, same as the port register block
  // --------------------------------------------------------------------------
  localparam int CNT_FLITS_IN = 0;
  localparam int CNT_PKTS_IN = 1;
  localparam int CNT_FLITS_OUT = 2;
  localparam int CNT_PKTS_OUT = 3;
  localparam int CNT_DROPS = 4;
  localparam int CNT_ERRORS = 5;
  localparam int CNT_NONMIN = 6;
  localparam int CNT_REVISED = 7;

  localparam int INC_BITS = $clog2(NUM_SOURCES + 1);

  // --------------------------------------------------------------------------
  // Event classes
  // --------------------------------------------------------------------------
  function automatic logic is_drop(input mr_ev_code_e code);
    return (code == EV_BAD_HEAD) || (code == EV_UNROUTABLE) || (code == EV_NO_LEVEL) ||
        (code == EV_DROP_DOWN) || (code == EV_EPOCH_DISCARD);
  endfunction

  logic [INC_BITS-1:0] drops;
  logic [INC_BITS-1:0] errors;
  logic [INC_BITS-1:0] drops_q;
  logic [INC_BITS-1:0] errors_q;

  always_comb begin
    drops  = '0;
    errors = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (ev[s].valid && is_drop(ev[s].code)) begin
        drops = drops + 1'b1;
      end
      if (ev[s].valid && !is_drop(ev[s].code)) begin
        errors = errors + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_q  <= '0;
      errors_q <= '0;
    end else begin
      drops_q  <= drops;
      errors_q <= errors;
    end
  end

  // --------------------------------------------------------------------------
  // Increments
  // --------------------------------------------------------------------------
  logic [NUM_COUNTERS-1:0][INC_BITS-1:0] inc;

  assign inc[CNT_FLITS_IN]  = INC_BITS'(flit_in);
  assign inc[CNT_PKTS_IN]   = INC_BITS'(pkt_in);
  assign inc[CNT_FLITS_OUT] = INC_BITS'(flit_out);
  assign inc[CNT_PKTS_OUT]  = INC_BITS'(pkt_out);
  assign inc[CNT_DROPS]     = drops_q;
  assign inc[CNT_ERRORS]    = errors_q;
  assign inc[CNT_NONMIN]    = INC_BITS'(nonmin) + INC_BITS'(moved_nonmin);
  assign inc[CNT_REVISED]   = INC_BITS'(revised) + INC_BITS'(moved_revised);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // A clear keeps the increment of its own cycle, so no event is lost to it.
  logic [NUM_COUNTERS-1:0][COUNT_BITS-1:0] count_q;

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic [COUNT_BITS:0] sum;

    assign sum = {1'b0, count_q[k]} + (COUNT_BITS + 1)'(inc[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[k] <= '0;
      end else if (clear[k]) begin
        count_q[k] <= COUNT_BITS'(inc[k]);
      end else if (sum[COUNT_BITS]) begin
        count_q[k] <= '1;
      end else begin
        count_q[k] <= sum[COUNT_BITS-1:0];
      end
    end
  end

  assign count = count_q;

endmodule
