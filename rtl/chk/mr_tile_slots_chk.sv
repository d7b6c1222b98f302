// ============================================================================
// mr_tile_slots_chk.sv : request slot, lane and grant return checks
// ============================================================================

module mr_tile_slots_chk
  import mr_pkg::*;
#(
    localparam int WAIT_BOUND = 2 * (TILE_DIM - 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic     [     TILE_BITS-1:0] col_id,
    input logic                          req_valid   [TILE_DIM],
    input mr_req_t                       req         [TILE_DIM],
    input logic                          gnt_valid   [TILE_DIM],
    input mr_lane_t [       NUM_VCS-1:0] lane        [TILE_DIM],
    input logic                          cgnt_valid  [TILE_DIM],
    input mr_cgnt_t                      cgnt        [TILE_DIM],
    input logic     [REQ_COUNT_BITS-1:0] slot_count  [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic     [REQ_COUNT_BITS-1:0] slot_granted[TILE_DIM][TILE_DIM][NUM_VCS],
    input logic     [      AGE_BITS-1:0] slot_age    [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_masked [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_forward[TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_direct [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                          slot_deny   [TILE_DIM][TILE_DIM][NUM_VCS]
);

  // Previous values are kept in explicit flops. Verilator 5.052 shares the
  // $past state of an assertion between the instances of a generate loop.

  // --------------------------------------------------------------------------
  // Request slots
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < TILE_DIM; i++) begin : g_req
    logic                      here;
    logic [     TILE_BITS-1:0] out;
    logic [REQ_COUNT_BITS-1:0] count;

    assign here  = req_valid[i] && (port_col(req[i].out_port) == col_id) && !req[i].cancel;
    assign out   = port_row(req[i].out_port);
    assign count = slot_count[i][out][req[i].out_vc];

    a_req_port_exists :
    assert property (@(posedge clk) disable iff (!rst_n) here |-> port_exists(req[i].out_port));

    a_req_slot_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        here |-> count < REQ_COUNT_BITS'(REQ_SLOT_DEPTH));
  end

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_cgnt
    logic [REQ_COUNT_BITS-1:0] count;
    logic [REQ_COUNT_BITS-1:0] granted;

    assign count   = slot_count[cgnt[lo].in_local][lo][cgnt[lo].vc];
    assign granted = slot_granted[cgnt[lo].in_local][lo][cgnt[lo].vc];

    a_cgnt_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        cgnt_valid[lo] |-> (count - granted) >= (cgnt[lo].two ? REQ_COUNT_BITS'(2) : REQ_COUNT_BITS'(1)));
  end

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_slot_in
    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        logic [AGE_BITS-1:0] age;
        logic [AGE_BITS-1:0] age_q;

        assign age = slot_age[i][lo][v];

        always_ff @(posedge clk) begin
          age_q <= age;
        end

        a_slot_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_granted[i][lo][v] <= slot_count[i][lo][v]);

        a_slot_age_step :
        assert property (@(posedge clk) disable iff (!rst_n)
            age != '0 |-> (32'(age) == 32'(age_q) + 1) || (age == AGE_MAX && age_q == AGE_MAX));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant return
  // --------------------------------------------------------------------------
  // Column grants to each input that have not come out yet.
  logic [7:0] owed_q[TILE_DIM];

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_owed
    logic [TILE_DIM*NUM_VCS-1:0] taken;
    logic [                 7:0] arrived;

    always_comb begin
      arrived = '0;
      for (int lo = 0; lo < TILE_DIM; lo++) begin
        arrived = arrived + 8'(cgnt_valid[lo] && (cgnt[lo].in_local == TILE_BITS'(i)));
        for (int v = 0; v < NUM_VCS; v++) begin
          arrived = arrived + 8'(slot_deny[i][lo][v]);
          taken[lo*NUM_VCS+v] = slot_forward[i][lo][v] || slot_direct[i][lo][v];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[i] <= '0;
      end else begin
        owed_q[i] <= owed_q[i] + arrived - 8'(gnt_valid[i]);
      end
    end

    a_gnt_one_per_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

    a_gnt_without_cgnt :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_valid[i] |-> owed_q[i] != '0);
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  // Requests seen minus requests granted, per slot. A lane may still show a
  // request in the cycle after its grant, never later.
  logic [3:0] ungranted_q[TILE_DIM][TILE_DIM][NUM_VCS];
  logic [1:0] taken_q    [TILE_DIM][TILE_DIM][NUM_VCS];

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_shadow_in
    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        logic       push;
        logic [1:0] take;

        assign push = req_valid[i] && (port_col(
            req[i].out_port
        ) == col_id) && (port_row(
            req[i].out_port
        ) == TILE_BITS'(lo)) && (req[i].out_vc == VC_BITS'(v)) && !req[i].cancel;
        assign take = (cgnt_valid[lo] && (cgnt[lo].in_local == TILE_BITS'(i)) &&
            (cgnt[lo].vc == VC_BITS'(v))) ? (cgnt[lo].two ? 2'd2 : 2'd1) :
            2'(slot_deny[i][lo][v]);

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            ungranted_q[i][lo][v] <= '0;
            taken_q[i][lo][v]     <= '0;
          end else begin
            ungranted_q[i][lo][v] <= ungranted_q[i][lo][v] + 4'(push) - 4'(take);
            taken_q[i][lo][v]     <= take;
          end
        end

        a_lane_granted :
        assert property (@(posedge clk) disable iff (!rst_n)
            lane[lo][v].valid && (lane[lo][v].in_local == TILE_BITS'(i)) |->
            (ungranted_q[i][lo][v] + 4'(taken_q[i][lo][v])) >=
            (lane[lo][v].two_avail ? 4'd2 : 4'd1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane order and wait bound
  // --------------------------------------------------------------------------
  // A lane shows a request of the cycle before that is at least as old as
  // every request then waiting in an unmasked slot of its output and VC. A
  // waiting request sees at most WAIT_BOUND column grants of its lane to
  // other inputs before its own. WAIT_BOUND is the arbiter's bound from the
  // start of a wait, because the tighter TILE_DIM - 1 is proved for two
  // inputs only.
  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_order_out
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [ TILE_DIM-1:0] waiting;
      logic [ TILE_DIM-1:0] waiting_q;
      logic                 run_q;
      logic                 lane_gnt;
      logic                 shown_valid;
      logic [TILE_BITS-1:0] shown_in;
      logic [ AGE_BITS-1:0] shown_age;

      assign shown_valid = lane[lo][v].valid;
      assign shown_in    = lane[lo][v].in_local;
      assign shown_age   = lane[lo][v].age;
      assign lane_gnt    = cgnt_valid[lo] && (cgnt[lo].vc == VC_BITS'(v));

      always_ff @(posedge clk) begin
        run_q     <= rst_n;
        waiting_q <= waiting;
      end

      a_lane_valid :
      assert property (@(posedge clk) disable iff (!rst_n || !run_q)
          shown_valid == (waiting_q != '0));

      a_lane_shown :
      assert property (@(posedge clk) disable iff (!rst_n || !run_q)
          shown_valid |-> waiting_q[shown_in]);

      for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
        logic [AGE_BITS-1:0] age_q;
        logic [         3:0] others_q;

        assign waiting[i] = (slot_count[i][lo][v] != slot_granted[i][lo][v]) &&
            !slot_masked[i][lo][v];

        always_ff @(posedge clk) begin
          age_q <= slot_age[i][lo][v];
          if (!rst_n || !waiting[i] || (lane_gnt && (cgnt[lo].in_local == TILE_BITS'(i)))) begin
            others_q <= '0;
          end else if (lane_gnt && (others_q != '1)) begin
            others_q <= others_q + 1'b1;
          end
        end

        a_lane_oldest :
        assert property (@(posedge clk) disable iff (!rst_n || !run_q)
            waiting_q[i] |-> shown_age >= age_q);

        a_lane_age :
        assert property (@(posedge clk) disable iff (!rst_n || !run_q)
            shown_valid && (shown_in == TILE_BITS'(i)) |-> shown_age == age_q);

        a_lane_wait :
        assert property (@(posedge clk) disable iff (!rst_n)
            waiting[i] |-> others_q <= 4'(WAIT_BOUND));
      end
    end
  end

endmodule

bind mr_tile_slots mr_tile_slots_chk u_mr_tile_slots_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .col_id      (col_id),
    .req_valid   (req_valid),
    .req         (req),
    .gnt_valid   (gnt_valid),
    .lane        (lane),
    .cgnt_valid  (cgnt_valid),
    .cgnt        (cgnt),
    .slot_count  (slot_count),
    .slot_granted(slot_granted),
    .slot_age    (slot_age),
    .slot_masked (slot_masked),
    .slot_forward(slot_forward),
    .slot_direct (slot_direct),
    .slot_deny   (slot_deny)
);
