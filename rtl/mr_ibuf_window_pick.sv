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

    // candidates
    input logic [NUM_ENTRIES-1:0]                req_cand,
    input logic [NUM_ENTRIES-1:0]                cancel_cand,
    input logic [NUM_ENTRIES-1:0]                slot_ok,
    input logic [    NUM_VCS-1:0][NUM_PAIRS-1:0] older,
    input logic [NUM_ENTRIES-1:0][ AGE_BITS-1:0] age,

    // registered winner
    output logic                win_valid,
    output logic                win_cancel,
    output logic [TAG_BITS-1:0] win_tag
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
  // Candidate set
  // --------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0] cand;
  logic                   cancel_any;

  assign cancel_any = cancel_cand != '0;
  assign cand       = cancel_any ? cancel_cand : (req_cand & slot_ok);

  // --------------------------------------------------------------------------
  // Oldest candidate of each VC
  // --------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0]               first;
  logic [    NUM_VCS-1:0]               vc_req;
  logic [    NUM_VCS-1:0][AGE_BITS-1:0] vc_age;
  logic [    NUM_VCS-1:0][WIN_BITS-1:0] vc_place;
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
      .update(1'b1),
      .served(vc_gnt),
      .gnt   (vc_gnt)
  );

  // --------------------------------------------------------------------------
  // Winner register
  // --------------------------------------------------------------------------
  logic                win_valid_q;
  logic                win_cancel_q;
  logic [TAG_BITS-1:0] win_tag_q;
  logic [TAG_BITS-1:0] tag_d;

  always_comb begin
    tag_d = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (vc_gnt[v]) begin
        tag_d = tag_d | {VC_BITS'(v), vc_place[v]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid_q  <= 1'b0;
      win_cancel_q <= 1'b0;
      win_tag_q    <= '0;
    end else begin
      win_valid_q  <= vc_req != '0;
      win_cancel_q <= cancel_any;
      win_tag_q    <= tag_d;
    end
  end

  assign win_valid  = win_valid_q;
  assign win_cancel = win_cancel_q;
  assign win_tag    = win_tag_q;

endmodule
