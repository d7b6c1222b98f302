// ============================================================================
// mr_age_arb_chk.sv : assertions for the oldest-first arbiter
// ============================================================================

module mr_age_arb_chk #(
    parameter int N            = 8,
    parameter int AGE_W        = 10,
    parameter bit UPDATE_FIRST = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [N-1:0]            req,
    input logic [N-1:0][AGE_W-1:0] age,
    // Not read with UPDATE_FIRST
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    update,
    input logic [N-1:0]            served,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [N-1:0]            gnt
);

  localparam logic [AGE_W-1:0] AGE_TOP = '1;
  localparam int COUNT_BITS = $clog2(N + 1) + 1;

  // --------------------------------------------------------------------------
  // Grant shape and order
  // --------------------------------------------------------------------------
  a_gnt_one :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & (gnt - 1'b1)) == '0)
  else $error("%m: more than one grant");

  a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("%m: grant without a request");

  a_gnt_any :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (gnt != '0))
  else $error("%m: requests but no grant");

  for (genvar i = 0; i < N; i++) begin : g_order
    for (genvar j = 0; j < N; j++) begin : g_other
      if (i != j) begin : g_pair
        a_gnt_oldest :
        assert property (@(posedge clk) disable iff (!rst_n) gnt[i] && req[j] |-> age[i] >= age[j])
        else $error("%m: requester %0d granted over older requester %0d", i, j);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bounded wait at the saturated age
  // --------------------------------------------------------------------------
  // Counted only while every update serves the current grant, which is the
  // use that the proof covers. Any other update restarts the count.
  for (genvar w = 0; w < (UPDATE_FIRST ? 0 : N); w++) begin : g_wait
    logic                  counting;
    logic                  taken;
    logic [COUNT_BITS-1:0] others_q;

    assign counting = req[w] && (age[w] == AGE_TOP);
    assign taken    = update && (served != '0);

    always_ff @(posedge clk) begin
      if (!rst_n || !counting || (taken && (served != gnt)) || (taken && served[w])) begin
        others_q <= '0;
      end else if (taken && (others_q < COUNT_BITS'(N))) begin
        others_q <= others_q + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) others_q <= COUNT_BITS'(N - 1))
    else $error("%m: saturated requester %0d passed over %0d times", w, others_q);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic [N-1:0] saturated;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      saturated[i] = req[i] && (age[i] == AGE_TOP);
    end
  end

  c_age_tie :
  cover property (@(posedge clk) disable iff (!rst_n) (saturated & (saturated - 1'b1)) != '0);

endmodule

bind mr_age_arb mr_age_arb_chk #(
    .N           (N),
    .AGE_W       (AGE_W),
    .UPDATE_FIRST(UPDATE_FIRST)
) u_mr_age_arb_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .req   (req),
    .age   (age),
    .update(update),
    .served(served),
    .gnt   (gnt)
);
