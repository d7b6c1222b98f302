// ============================================================================
// mr_ibuf_window_pick.sv : oldest entry per VC, then oldest VC
// ============================================================================

module mr_ibuf_window_pick
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_PAIRS   = WINDOW_K * (WINDOW_K - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENTRIES-1:0]                cand,
    input logic [    NUM_VCS-1:0][NUM_PAIRS-1:0] older,
    input logic [NUM_ENTRIES-1:0][ AGE_BITS-1:0] age,
    input logic                                  update,

    output logic [NUM_ENTRIES-1:0] win,
    output logic                   any,

    // winning VC and the place of each VC's first candidate
    output logic [NUM_VCS-1:0]               vc_win,
    output logic [NUM_VCS-1:0][WIN_BITS-1:0] vc_place
);

  // place a entered before place b
  function automatic logic place_before(input logic [NUM_PAIRS-1:0] pairs, input int a,
                                        input int b);
    int low;
    int high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return pairs[low*(2*WINDOW_K-low-1)/2+(high-low-1)] ^ (a > b);
  endfunction

  // --------------------------------------------------------------------------
  // Oldest candidate of each VC
  // --------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0]               first;
  logic [    NUM_VCS-1:0]               vc_req;
  logic [    NUM_VCS-1:0][AGE_BITS-1:0] vc_age;
  logic [    NUM_VCS-1:0]               vc_gnt;

  // The first candidate of a VC is one-hot, so its place is the OR of the
  // indices of its bit. The age of a VC without a candidate is not used.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [WIN_BITS-1:0]               place;
      logic [WINDOW_K-1:0][AGE_BITS-1:0] ages;
      place = '0;
      ages  = age[v*WINDOW_K+:WINDOW_K];
      for (int p = 0; p < WINDOW_K; p++) begin
        first[v*WINDOW_K+p] = cand[v*WINDOW_K+p];
        for (int q = 0; q < WINDOW_K; q++) begin
          if ((q != p) && cand[v*WINDOW_K+q] && place_before(older[v], q, p)) begin
            first[v*WINDOW_K+p] = 1'b0;
          end
        end
        if (first[v*WINDOW_K+p]) begin
          place = place | WIN_BITS'(p);
        end
      end
      vc_age[v]   = ages[place];
      vc_place[v] = place;
      vc_req[v]   = cand[v*WINDOW_K+:WINDOW_K] != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Oldest VC
  // --------------------------------------------------------------------------
  mr_age_arb #(
      .N    (NUM_VCS),
      .AGE_W(AGE_BITS)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (vc_req),
      .age   (vc_age),
      .update(update),
      .served(vc_gnt),
      .gnt   (vc_gnt)
  );

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      win[v*WINDOW_K+:WINDOW_K] = vc_gnt[v] ? first[v*WINDOW_K+:WINDOW_K] : '0;
    end
  end

  assign any    = vc_req != '0;
  assign vc_win = vc_gnt;

endmodule
