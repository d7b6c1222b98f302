// ============================================================================
// mr_tile_deny_chk.sv : cancel and denial checks of the request slots
// ============================================================================

module mr_tile_deny_chk
  import mr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input mr_lane_t [       NUM_VCS-1:0] lane          [TILE_DIM],
    input logic     [REQ_SLOT_DEPTH-1:0] slot_has_alt  [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_mark     [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_direct   [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_masked   [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_deny     [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic     [REQ_SLOT_DEPTH-1:0] slot_cancelled[TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_settled  [TILE_DIM][TILE_DIM][NUM_VCS]
);

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        logic granting;
        logic masked_q;

        assign granting = slot_mark[i][lo][v] || slot_direct[i][lo][v];

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            masked_q <= 1'b0;
          end else begin
            masked_q <= slot_masked[i][lo][v];
          end
        end

        // A grant after the hold would land on a request that is about to
        // be denied, or on the one behind it.
        a_grant_after_hold :
        assert property (@(posedge clk) disable iff (!rst_n) granting |-> !slot_settled[i][lo][v])
        else $error("%m: column grant for a slot whose cancel hold has run out");

        a_deny_and_grant :
        assert property (@(posedge clk) disable iff (!rst_n) slot_deny[i][lo][v] |-> !granting)
        else $error("%m: slot granted and denied in one cycle");

        a_deny_has_alt :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_deny[i][lo][v] |-> (slot_cancelled[i][lo][v] & ~slot_has_alt[i][lo][v]) == '0)
        else $error("%m: denial of a request without an alternate");

        a_lane_masked :
        assert property (@(posedge clk) disable iff (!rst_n)
            masked_q && lane[lo][v].valid |-> lane[lo][v].in_local != TILE_BITS'(i))
        else $error("%m: lane shows a slot that a cancel took off");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic deny_any;
  logic deny_second;

  always_comb begin
    deny_any    = 1'b0;
    deny_second = 1'b0;
    for (int i = 0; i < TILE_DIM; i++) begin
      for (int lo = 0; lo < TILE_DIM; lo++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          deny_any = deny_any || slot_deny[i][lo][v];
          deny_second = deny_second || (slot_deny[i][lo][v] && !slot_cancelled[i][lo][v][0]
              && (slot_cancelled[i][lo][v] != '0));
        end
      end
    end
  end

  c_tile_deny :
  cover property (@(posedge clk) disable iff (!rst_n) deny_any);

  c_tile_deny_second :
  cover property (@(posedge clk) disable iff (!rst_n) deny_second);

endmodule

bind mr_tile_slots mr_tile_deny_chk u_mr_tile_deny_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane          (lane),
    .slot_has_alt  (slot_has_alt),
    .slot_mark     (slot_mark),
    .slot_direct   (slot_direct),
    .slot_masked   (slot_masked),
    .slot_deny     (slot_deny),
    .slot_cancelled(slot_cancelled),
    .slot_settled  (slot_settled)
);
