// ============================================================================
// mr_ibuf_order.sv : ordered packets held across a bank swap
// ============================================================================

module mr_ibuf_order
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int SETTLE_BITS = $clog2(ORDER_SETTLE_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,

    // route result of an ordered packet that is not dropped, with its input VC
    input logic               result_ordered,
    input logic [VC_BITS-1:0] result_vc,
    input logic               result_bank,

    // window entries of ordered packets granted in this cycle, by bank
    input logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] granted,

    // bank this input routes with, and any output's busy flags
    input logic                 active_bank,
    input logic [NUM_BANKS-1:0] busy_any,

    // ordered packets of an input VC and bank that may not request
    output logic [NUM_VCS-1:0][NUM_BANKS-1:0] hold,

    // every ordered packet routed with the other bank has left
    output logic drained
);

  // A head in stage R of the route pipeline when the bank changes delivers
  // its result this many cycles later.
  localparam int ROUTE_CYCLES = 4;
  localparam int GUARD_BITS = $clog2(ROUTE_CYCLES + 1);

  typedef logic [ORDER_COUNT_BITS-1:0] count_t;

  // set bits of one VC's window entries, by an adder tree
  function automatic count_t ones(input logic [WINDOW_K-1:0] bits);
    count_t sum[WINDOW_K];
    for (int e = 0; e < WINDOW_K; e++) begin
      sum[e] = count_t'(bits[e]);
    end
    for (int width = WINDOW_K / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // --------------------------------------------------------------------------
  // Per input VC and bank: routed and not granted, settle time, drained
  // --------------------------------------------------------------------------
  // A bank is drained for an input VC once every ordered packet that the VC
  // routed with it has been granted and the busy flags of every output have
  // then been seen clear. The flags are trusted only ORDER_SETTLE_CYCLES
  // after the last grant has been registered, because the outputs count a
  // grant no later than the input sees it and the flags take two more cycles
  // to arrive. The hold is kept per input VC, so that a packet never waits
  // for an ungranted packet of a lower VC level, which could close a credit
  // loop through other switches.
  logic   [NUM_BANKS-1:0][NUM_ENTRIES-1:0]                  granted_q;
  count_t [  NUM_VCS-1:0][  NUM_BANKS-1:0]                  taken_q;
  count_t [  NUM_VCS-1:0][  NUM_BANKS-1:0]                  pending_q;
  logic   [  NUM_VCS-1:0][  NUM_BANKS-1:0][SETTLE_BITS-1:0] settle_q;
  logic   [  NUM_VCS-1:0][  NUM_BANKS-1:0]                  drained_q;
  logic   [  NUM_VCS-1:0][  NUM_BANKS-1:0]                  routed;
  logic   [  NUM_VCS-1:0][  NUM_BANKS-1:0]                  clear;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        routed[v][b] = result_ordered && (result_vc == VC_BITS'(v)) && (result_bank == 1'(b));
        clear[v][b]  = (pending_q[v][b] == '0) && (settle_q[v][b] == '0) && !busy_any[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
      taken_q   <= '0;
      pending_q <= '0;
      settle_q  <= '0;
      drained_q <= '1;
    end else begin
      granted_q <= granted;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          taken_q[v][b]   <= ones(granted_q[b][v*WINDOW_K+:WINDOW_K]);
          pending_q[v][b] <= pending_q[v][b] + count_t'(routed[v][b]) - taken_q[v][b];

          if (granted_q[b][v*WINDOW_K+:WINDOW_K] != '0) begin
            settle_q[v][b] <= SETTLE_BITS'(ORDER_SETTLE_CYCLES);
          end else if (settle_q[v][b] != '0) begin
            settle_q[v][b] <= settle_q[v][b] - 1'b1;
          end

          if (routed[v][b]) begin
            drained_q[v][b] <= 1'b0;
          end else if (clear[v][b]) begin
            drained_q[v][b] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hold
  // --------------------------------------------------------------------------
  // Only packets of the bank in use wait, and only for the other bank of
  // their own input VC. A swap is refused until the other bank has drained
  // at every input, so the other bank never holds packets younger than
  // those of the bank in use.
  logic [NUM_BANKS-1:0] other_drained;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      other_drained[b] = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        hold[v][b] = (active_bank == 1'(b)) && !drained_q[v][!1'(b)];
        other_drained[b] &= drained_q[v][!1'(b)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain report
  // --------------------------------------------------------------------------
  // Heads routed with the old bank are still in the route pipeline for
  // ROUTE_CYCLES after the input moves, so the report waits for them.
  logic                  bank_q;
  logic [GUARD_BITS-1:0] guard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q  <= 1'b0;
      guard_q <= '0;
    end else begin
      bank_q <= active_bank;
      if (active_bank != bank_q) begin
        guard_q <= GUARD_BITS'(ROUTE_CYCLES);
      end else if (guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end
    end
  end

  assign drained = other_drained[active_bank] && (active_bank == bank_q) && (guard_q == '0);

endmodule
