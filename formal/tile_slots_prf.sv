// ============================================================================
// tile_slots_prf.sv : proof harness for the lane order and wait bound
// ============================================================================

module tile_slots_prf
  import mr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic     [TILE_BITS-1:0] col_id,
    input logic     [ TILE_DIM-1:0] req_valid,
    input mr_req_t  [ TILE_DIM-1:0] req,
    input logic     [ TILE_DIM-1:0] cgnt_valid,
    input mr_cgnt_t [ TILE_DIM-1:0] cgnt,
    input logic     [TILE_BITS-1:0] watch_in,
    input logic     [TILE_BITS-1:0] watch_out,
    input logic     [  VC_BITS-1:0] watch_vc
);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  logic                   req_valid_in [TILE_DIM];
  mr_req_t                req_in       [TILE_DIM];
  logic                   cgnt_valid_in[TILE_DIM];
  mr_cgnt_t               cgnt_in      [TILE_DIM];
  mr_lane_t [NUM_VCS-1:0] lane         [TILE_DIM];
  logic                   gnt_valid    [TILE_DIM];
  mr_gnt_t                gnt          [TILE_DIM];

  for (genvar k = 0; k < TILE_DIM; k++) begin : g_port
    assign req_valid_in[k]  = req_valid[k];
    assign req_in[k]        = req[k];
    assign cgnt_valid_in[k] = cgnt_valid[k];
    assign cgnt_in[k]       = cgnt[k];
  end

  mr_tile_slots dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .col_id    (col_id),
      .req_valid (req_valid_in),
      .req       (req_in),
      .cgnt_valid(cgnt_valid_in),
      .cgnt      (cgnt_in),
      .lane      (lane),
      .gnt_valid (gnt_valid),
      .gnt       (gnt)
  );

  // --------------------------------------------------------------------------
  // Reset and constants
  // --------------------------------------------------------------------------
  logic                 init_q = 1'b1;
  logic [TILE_BITS-1:0] col_id_q;
  logic [TILE_BITS-1:0] watch_in_q;
  logic [TILE_BITS-1:0] watch_out_q;
  logic [  VC_BITS-1:0] watch_vc_q;

  always_ff @(posedge clk) begin
    init_q      <= 1'b0;
    col_id_q    <= col_id;
    watch_in_q  <= watch_in;
    watch_out_q <= watch_out;
    watch_vc_q  <= watch_vc;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (col_id == col_id_q);
      assume (watch_in == watch_in_q);
      assume (watch_out == watch_out_q);
      assume (watch_vc == watch_vc_q);
    end
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  // A request waits on its lane while its slot holds an ungranted request
  // and is not off the lane for a cancel.
  logic [TILE_DIM-1:0][TILE_DIM-1:0][NUM_VCS-1:0]               slot_full;
  logic [TILE_DIM-1:0][TILE_DIM-1:0][NUM_VCS-1:0]               lane_req;
  logic [TILE_DIM-1:0][TILE_DIM-1:0][NUM_VCS-1:0][AGE_BITS-1:0] slot_age;

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign slot_full[i][lo][v] = dut.slot_count[i][lo][v] >= REQ_COUNT_BITS'(REQ_SLOT_DEPTH);
        assign lane_req[i][lo][v]  = (dut.slot_count[i][lo][v] != dut.slot_granted[i][lo][v]) &&
            !dut.slot_masked[i][lo][v];
        assign slot_age[i][lo][v] = dut.slot_age[i][lo][v];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request bus
  // --------------------------------------------------------------------------
  // The window counts a request until its grant is on gnt, and the slot
  // drops it one cycle earlier, so a slot that is not full is the weaker
  // rule.
  for (genvar i = 0; i < TILE_DIM; i++) begin : g_req
    logic [TILE_BITS-1:0] out;

    assign out = port_row(req[i].out_port);

    always_comb begin
      if (rst_n && req_valid[i]) begin
        assume (port_exists(req[i].out_port));
        assume (32'(req[i].length) < MAX_PKT_FLITS);
        if ((port_col(req[i].out_port) == col_id) && !req[i].cancel) begin
          assume (!slot_full[i][out][req[i].out_vc]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column grants
  // --------------------------------------------------------------------------
  // A grant follows a lane seen one or two cycles earlier. That view must
  // already reflect every earlier grant of the lane, which shows from two
  // cycles after the grant.
  mr_lane_t [NUM_VCS-1:0] lane_q [TILE_DIM];
  mr_lane_t [NUM_VCS-1:0] lane_qq[TILE_DIM];
  logic     [NUM_VCS-1:0] gnt_q  [TILE_DIM];
  logic     [NUM_VCS-1:0] gnt_qq [TILE_DIM];
  logic     [NUM_VCS-1:0] gnt_qqq[TILE_DIM];
  logic     [NUM_VCS-1:0] gnt_now[TILE_DIM];

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_cgnt
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign gnt_now[lo][v] = cgnt_valid[lo] && (cgnt[lo].vc == VC_BITS'(v));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_q[lo]  <= '0;
        lane_qq[lo] <= '0;
        gnt_q[lo]   <= '0;
        gnt_qq[lo]  <= '0;
        gnt_qqq[lo] <= '0;
      end else begin
        lane_q[lo]  <= lane[lo];
        lane_qq[lo] <= lane_q[lo];
        gnt_q[lo]   <= gnt_now[lo];
        gnt_qq[lo]  <= gnt_q[lo];
        gnt_qqq[lo] <= gnt_qq[lo];
      end
    end

    always_comb begin
      if (rst_n && cgnt_valid[lo]) begin
        mr_lane_t view1;
        mr_lane_t view2;
        logic     ok1;
        logic     ok2;
        view1 = lane_q[lo][cgnt[lo].vc];
        view2 = lane_qq[lo][cgnt[lo].vc];
        ok1 = view1.valid && (view1.in_local == cgnt[lo].in_local) &&
            (view1.two_avail || !cgnt[lo].two) && !gnt_q[lo][cgnt[lo].vc] &&
            !gnt_qq[lo][cgnt[lo].vc];
        ok2 = view2.valid && (view2.in_local == cgnt[lo].in_local) &&
            (view2.two_avail || !cgnt[lo].two) && !gnt_q[lo][cgnt[lo].vc] &&
            !gnt_qq[lo][cgnt[lo].vc] && !gnt_qqq[lo][cgnt[lo].vc];
        assume (ok1 || ok2);
        assume (!cgnt[lo].deny);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane order
  // --------------------------------------------------------------------------
  // A lane shows a request of the cycle before that is at least as old as
  // every request then waiting for that output and VC.
  logic                                  run_q;
  logic     [TILE_DIM-1:0]               watch_req_q;
  logic     [TILE_DIM-1:0][AGE_BITS-1:0] watch_age_q;
  mr_lane_t                              watch_lane;

  always_ff @(posedge clk) begin
    run_q <= rst_n;
    for (int i = 0; i < TILE_DIM; i++) begin
      watch_req_q[i] <= lane_req[i][watch_out][watch_vc];
      watch_age_q[i] <= slot_age[i][watch_out][watch_vc];
    end
  end

  assign watch_lane = lane[watch_out][watch_vc];

  always_comb begin
    if (rst_n && run_q) begin
      assert (watch_lane.valid == (watch_req_q != '0));
      if (watch_lane.valid) begin
        assert (watch_req_q[watch_lane.in_local]);
        assert (watch_lane.age == watch_age_q[watch_lane.in_local]);
        for (int i = 0; i < TILE_DIM; i++) begin
          if (watch_req_q[i]) begin
            assert (watch_lane.age >= watch_age_q[i]);
          end
        end
      end
    end
  end

  // Input 1 shown for being older than input 0
  always_comb begin
    if (rst_n && run_q) begin
      cover (watch_lane.valid && (watch_req_q == '1) && (watch_lane.in_local == TILE_BITS'(1)) &&
             (watch_age_q[1] > watch_age_q[0]));
    end
  end

  // --------------------------------------------------------------------------
  // Wait bound
  // --------------------------------------------------------------------------
  // others_q counts the column grants of the watched lane to the other input
  // since the watched input's request started to wait unmasked.
  localparam int BOUND = 1;

  if (TILE_DIM != 2) begin : g_size
    $error("the wait bound harness is written for TILE_DIM 2");
  end

  logic [TILE_DIM-1:0][NUM_VCS-1:0][TILE_DIM-1:0] after_all;

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_ptr
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign after_all[lo][v] = dut.g_lane[lo].g_vc[v].u_arb.after_q;
    end
  end

  logic     [TILE_BITS-1:0] other;
  logic     [ TILE_DIM-1:0] after;
  logic                     favoured;
  logic                     counting;
  logic                     served;
  logic                     passed;
  logic     [          3:0] others_q;
  logic                     overtaken_q;
  logic     [          2:0] gnt_hist;
  mr_lane_t                 watch_view1;
  mr_lane_t                 watch_view2;

  assign other = ~watch_in;
  assign after = after_all[watch_out][watch_vc];
  assign favoured = (after[watch_in] & ~after[other]) |
      ((after[watch_in] == after[other]) & (watch_in < other));
  assign counting = lane_req[watch_in][watch_out][watch_vc];
  assign served = gnt_now[watch_out][watch_vc] && (cgnt[watch_out].in_local == watch_in);
  assign passed = gnt_now[watch_out][watch_vc] && (cgnt[watch_out].in_local != watch_in);
  assign gnt_hist = {
    gnt_qqq[watch_out][watch_vc], gnt_qq[watch_out][watch_vc], gnt_q[watch_out][watch_vc]
  };
  assign watch_view1 = lane_q[watch_out][watch_vc];
  assign watch_view2 = lane_qq[watch_out][watch_vc];

  always_ff @(posedge clk) begin
    if (!rst_n || !counting || served) begin
      others_q    <= '0;
      overtaken_q <= 1'b0;
    end else if (passed) begin
      if (others_q != '1) begin
        others_q <= others_q + 1'b1;
      end
      overtaken_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && counting) begin
      assert (others_q <= 4'(BOUND));
    end
  end

  // Induction strengthening. After it has overtaken, the other input has
  // restarted its age, the pointer has moved past it and only lane views
  // taken before its grant still show it.
  always_comb begin
    if (rst_n && counting) begin
      assert ((others_q == '0) || overtaken_q);
      if (overtaken_q) begin
        assert (slot_age[other][watch_out][watch_vc] <= slot_age[watch_in][watch_out][watch_vc]);
        assert (favoured);
        if (watch_lane.valid && (watch_lane.in_local == other)) begin
          assert (gnt_hist[0]);
        end
        if (watch_view1.valid && (watch_view1.in_local == other)) begin
          assert (gnt_hist[1:0] != '0);
        end
        if (watch_view2.valid && (watch_view2.in_local == other)) begin
          assert (gnt_hist != '0);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (counting && served && (others_q == 4'(BOUND)));
    end
  end

endmodule
