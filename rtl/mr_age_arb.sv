// ============================================================================
// mr_age_arb.sv : oldest-first arbiter, round-robin among equal ages
// ============================================================================

module mr_age_arb #(
    parameter int N            = 8,
    parameter int AGE_W        = 10,
    parameter bit UPDATE_FIRST = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [N-1:0]            req,
    input  logic [N-1:0][AGE_W-1:0] age,
    input  logic                    update,
    input  logic [N-1:0]            served,
    output logic [N-1:0]            gnt
);

  // --------------------------------------------------------------------------
  // Round-robin pointer
  // --------------------------------------------------------------------------
  // Kept as a mask of the requesters at or after the pointer. On a tie, a
  // masked requester goes first, then the lower index. With UPDATE_FIRST an
  // update already orders the ties of its own cycle, so served must not
  // depend on gnt.
  logic [N-1:0] after_q;
  logic [N-1:0] after_d;
  logic [N-1:0] after;

  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int k = 0; k < N; k++) begin
      after_d[k] = passed;
      passed     = passed | served[k];
    end
  end

  assign after = (UPDATE_FIRST && update && (served != '0)) ? after_d : after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_q <= '1;
    end else if (update && (served != '0)) begin
      after_q <= after_d;
    end
  end

  // --------------------------------------------------------------------------
  // Pairwise matrix
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N; i++) begin
      gnt[i] = req[i];
      for (int j = 0; j < N; j++) begin
        if (j != i) begin
          logic first;
          logic beats;
          first  = (after[i] & ~after[j]) | ((after[i] == after[j]) & (i < j));
          beats  = (age[i] > age[j]) | ((age[i] == age[j]) & first);
          gnt[i] = gnt[i] & (~req[j] | beats);
        end
      end
    end
  end

endmodule
