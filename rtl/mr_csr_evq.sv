// ============================================================================
// mr_csr_evq.sv : per-port error event queue, several writes per cycle
// ============================================================================

module mr_csr_evq
  import mr_pkg::*;
#(
    parameter  int NUM_SOURCES = 4,
    localparam int LOST_BITS   = $clog2(NUM_SOURCES + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  mr_ev_t [NUM_SOURCES-1:0] ev,
    input  logic                     pop,
    output mr_ev_t                   head,
    output logic   [  LOST_BITS-1:0] lost
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  localparam int DEPTH = 4;
  localparam int PTR_BITS = 2;
  localparam int COUNT_BITS = 3;

  typedef struct packed {
    mr_ev_code_e        code;
    logic [VC_BITS-1:0] vc;
  } slot_t;

  slot_t                                  mem     [DEPTH];
  logic  [   PTR_BITS-1:0]                wr_q;
  logic  [   PTR_BITS-1:0]                rd_q;
  logic  [ COUNT_BITS-1:0]                count_q;
  logic  [  LOST_BITS-1:0]                lost_q;

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  // Events of one cycle take consecutive slots in source order. The room check
  // uses the count before this cycle's pop, so no path runs from the drain
  // arbiter back to the sources. An event that finds no room is counted lost.
  logic  [NUM_SOURCES-1:0][LOST_BITS-1:0] rank;
  logic  [NUM_SOURCES-1:0]                take;
  logic  [  LOST_BITS-1:0]                arrived;
  logic  [  LOST_BITS-1:0]                taken;

  always_comb begin
    arrived = '0;
    taken   = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      rank[s] = arrived;
      take[s] = ev[s].valid && (32'(count_q) + 32'(rank[s]) < DEPTH);
      arrived = arrived + LOST_BITS'(ev[s].valid);
      taken   = taken + LOST_BITS'(take[s]);
    end
  end

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (take[s]) begin
        mem[wr_q+PTR_BITS'(rank[s])] <= '{code: ev[s].code, vc: ev[s].vc};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers, count, losses
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
      lost_q  <= '0;
    end else begin
      wr_q    <= wr_q + PTR_BITS'(taken);
      rd_q    <= rd_q + PTR_BITS'(pop);
      count_q <= count_q + COUNT_BITS'(taken) - COUNT_BITS'(pop);
      lost_q  <= arrived - taken;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign head.valid = (count_q != '0);
  assign head.code  = mem[rd_q].code;
  assign head.vc    = mem[rd_q].vc;
  assign lost       = lost_q;

endmodule
