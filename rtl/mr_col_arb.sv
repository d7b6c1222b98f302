// ============================================================================
// mr_col_arb.sv : oldest-first matrix arbiter, round-robin ties
// ============================================================================

module mr_col_arb
  import mr_pkg::*;
#(
    parameter  int N        = 8,
    localparam int IDX_BITS = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] req,
    input  logic [AGE_BITS-1:0] age  [N],
    input  logic [IDX_BITS-1:0] last,
    output logic [       N-1:0] grant
);

  // --------------------------------------------------------------------------
  // Pairwise order
  // --------------------------------------------------------------------------
  // Requester i beats j when it is older, or equally old and nearer after the
  // last winner. The order is total, so exactly one requester wins.
  logic [N-1:0] after;
  logic [N-1:0] beats [N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      after[i] = (IDX_BITS'(i) > last);
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (age[i] != age[j]) begin
          beats[i][j] = (age[i] > age[j]);
        end else if (after[i] != after[j]) begin
          beats[i][j] = after[i];
        end else begin
          beats[i][j] = (i < j);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Winner
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant[i] = req[i] & (&(~req | beats[i]));
    end
  end

endmodule
