// ============================================================================
// mr_tile_slots.sv : request slots, column lanes and grant return
// ============================================================================

module mr_tile_slots
  import mr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [TILE_BITS-1:0] col_id,
    input  logic                     req_valid [TILE_DIM],
    input  mr_req_t                  req       [TILE_DIM],
    input  logic                     cgnt_valid[TILE_DIM],
    input  mr_cgnt_t                 cgnt      [TILE_DIM],
    output mr_lane_t [  NUM_VCS-1:0] lane      [TILE_DIM],
    output logic                     gnt_valid [TILE_DIM],
    output mr_gnt_t                  gnt       [TILE_DIM]
);

  // --------------------------------------------------------------------------
  // Slot array, indexed [input][local output][VC]
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [LEN_BITS-1:0] length;
    logic [TAG_BITS-1:0] tag;
    logic                has_alt;
    mr_order_t           order;
  } slot_req_t;

  logic      [REQ_COUNT_BITS-1:0]               slot_count    [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [REQ_COUNT_BITS-1:0]               slot_granted  [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [REQ_SLOT_DEPTH-1:0][LEN_BITS-1:0] slot_length   [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [REQ_SLOT_DEPTH-1:0][TAG_BITS-1:0] slot_tag      [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [REQ_SLOT_DEPTH-1:0]               slot_has_alt  [TILE_DIM] [TILE_DIM][NUM_VCS];
  mr_order_t [REQ_SLOT_DEPTH-1:0]               slot_order    [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [      AGE_BITS-1:0]               slot_age      [TILE_DIM] [TILE_DIM][NUM_VCS];
  mr_gnt_t                                      slot_head     [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_masked   [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_deny     [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic      [REQ_SLOT_DEPTH-1:0]               slot_cancelled[TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_settled  [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_cancel   [TILE_DIM] [TILE_DIM][NUM_VCS];

  logic                                         slot_push     [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_select   [TILE_DIM] [TILE_DIM][NUM_VCS];
  slot_req_t                                    slot_req      [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_mark     [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_forward  [TILE_DIM] [TILE_DIM][NUM_VCS];
  logic                                         slot_direct   [TILE_DIM] [TILE_DIM][NUM_VCS];

  // Column grant as seen by each input
  logic      [      TILE_DIM-1:0]               cgnt_to       [TILE_DIM];

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_cgnt_to
    for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
      assign cgnt_to[i][lo] = cgnt_valid[lo] && (cgnt[lo].in_local == TILE_BITS'(i));
    end
  end

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
    logic                 req_here;
    logic                 cancel_here;
    logic [TILE_BITS-1:0] req_out;

    assign req_here = req_valid[i] && (port_col(req[i].out_port) == col_id) && !req[i].cancel;
    assign cancel_here = req_valid[i] && (port_col(req[i].out_port) == col_id) && req[i].cancel;
    assign req_out = port_row(req[i].out_port);

    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign slot_push[i][lo][v] = req_here && (req_out == TILE_BITS'(lo)) &&
            (req[i].out_vc == VC_BITS'(v));
        assign slot_mark[i][lo][v] = cgnt_to[i][lo] && (cgnt[lo].vc == VC_BITS'(v)) &&
            !slot_direct[i][lo][v];
        assign slot_cancel[i][lo][v] = cancel_here && (req_out == TILE_BITS'(lo)) &&
            (req[i].out_vc == VC_BITS'(v));

        // Request fields reach a slot only under its own select, so a bus bit
        // drives one gate per slot rather than two slot pins on a net that
        // synthesis leaves unbuffered. The slot reads them only under push or
        // cancel.
        assign slot_select[i][lo][v] = slot_push[i][lo][v] || slot_cancel[i][lo][v];
        assign slot_req[i][lo][v] = slot_select[i][lo][v] ?
            {req[i].length, req[i].tag, req[i].has_alt, req[i].order} : '0;

        mr_tile_slot u_slot (
            .clk         (clk),
            .rst_n       (rst_n),
            .push        (slot_push[i][lo][v]),
            .push_length (slot_req[i][lo][v].length),
            .push_tag    (slot_req[i][lo][v].tag),
            .push_has_alt(slot_req[i][lo][v].has_alt),
            .push_order  (slot_req[i][lo][v].order),
            .mark        (slot_mark[i][lo][v]),
            .forward     (slot_forward[i][lo][v]),
            .direct      (slot_direct[i][lo][v]),
            .cgnt_two    (cgnt[lo].two),
            .cgnt_pool   (cgnt[lo].pool),
            .cgnt_epoch  (cgnt[lo].epoch),
            .cgnt_drop   (cgnt[lo].drop),
            .cgnt_deny   (cgnt[lo].deny),
            .cancel      (slot_cancel[i][lo][v]),
            .cancel_tag  (slot_req[i][lo][v].tag),
            .count       (slot_count[i][lo][v]),
            .granted     (slot_granted[i][lo][v]),
            .length      (slot_length[i][lo][v]),
            .tag         (slot_tag[i][lo][v]),
            .has_alt     (slot_has_alt[i][lo][v]),
            .order       (slot_order[i][lo][v]),
            .age         (slot_age[i][lo][v]),
            .masked      (slot_masked[i][lo][v]),
            .deny_go     (slot_deny[i][lo][v]),
            .cancelled   (slot_cancelled[i][lo][v]),
            .settled     (slot_settled[i][lo][v]),
            .head_gnt    (slot_head[i][lo][v])
        );
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  // One age arbiter per (local output, VC) over the inputs' first ungranted
  // requests. Its pointer moves past the input named by each column grant.
  // Two requests are offered only while no grant of the slot waits for
  // return, so a two-request grant always takes entries 0 and 1.
  //
  // A second request shows on the lane as soon as it is on the request bus,
  // one cycle before it is in the slot. Requests of one input come one per
  // cycle, so without this the first grant of a flow would always cover one
  // request, and a lane granted every four cycles would stay just under half
  // a packet per cycle.
  mr_lane_t [NUM_VCS-1:0] lane_q[TILE_DIM];

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_lane
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic     [TILE_DIM-1:0]               lane_req;
      logic     [TILE_DIM-1:0][AGE_BITS-1:0] lane_age;
      logic     [TILE_DIM-1:0]               lane_win;
      logic     [TILE_DIM-1:0]               lane_served;
      logic                                  lane_update;
      mr_lane_t                              lane_d;

      for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
        assign lane_req[i] = (slot_count[i][lo][v] != slot_granted[i][lo][v]) &&
            !slot_masked[i][lo][v];
        assign lane_age[i] = slot_age[i][lo][v];
      end

      assign lane_update = cgnt_valid[lo] && (cgnt[lo].vc == VC_BITS'(v));
      assign lane_served = TILE_DIM'(1) << cgnt[lo].in_local;

      mr_age_arb #(
          .N    (TILE_DIM),
          .AGE_W(AGE_BITS)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (lane_req),
          .age   (lane_age),
          .update(lane_update),
          .served(lane_served),
          .gnt   (lane_win)
      );

      always_comb begin
        lane_d           = '0;
        lane_d.valid     = |lane_req;
        lane_d.contended = |(lane_req & ~lane_win);
        for (int i = 0; i < TILE_DIM; i++) begin
          logic      [REQ_INDEX_BITS-1:0] first;
          logic                           idle;
          logic                           two_held;
          logic                           two_new;
          logic      [      LEN_BITS-1:0] second_length;
          mr_order_t                      second_order;
          first = REQ_INDEX_BITS'(slot_granted[i][lo][v]);
          idle = slot_granted[i][lo][v] == '0;
          two_held = idle && (slot_count[i][lo][v] >= REQ_COUNT_BITS'(2));
          two_new = idle && (slot_count[i][lo][v] == REQ_COUNT_BITS'(1)) && slot_push[i][lo][v];
          second_length = two_held ? slot_length[i][lo][v][1] : slot_req[i][lo][v].length;
          second_order = two_held ? slot_order[i][lo][v][1] : slot_req[i][lo][v].order;
          if (lane_win[i]) begin
            lane_d.in_local  = lane_d.in_local | TILE_BITS'(i);
            lane_d.age       = lane_d.age | lane_age[i];
            lane_d.length0   = lane_d.length0 | slot_length[i][lo][v][first];
            lane_d.has_alt   = lane_d.has_alt | slot_has_alt[i][lo][v][first];
            lane_d.two_avail = lane_d.two_avail | two_held | two_new;
            lane_d.length1   = lane_d.length1 | ((two_held || two_new) ? second_length : '0);
            lane_d.order0    = lane_d.order0 | slot_order[i][lo][v][first];
            lane_d.order1    = lane_d.order1 | ((two_held || two_new) ? second_order : '0);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lane_q[lo][v] <= '0;
        end else begin
          lane_q[lo][v] <= lane_d;
        end
      end
    end
  end

  assign lane = lane_q;

  // --------------------------------------------------------------------------
  // Grant return
  // --------------------------------------------------------------------------
  // Grants already waiting in the slots go first, picked round-robin by
  // local output and then by VC. With none waiting, one of this cycle's
  // column grants returns at once and the others wait in their slots.
  logic    gnt_valid_q[TILE_DIM];
  mr_gnt_t gnt_q      [TILE_DIM];

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_ret
    logic    [TILE_DIM-1:0][NUM_VCS-1:0] pend;
    logic    [TILE_DIM-1:0][NUM_VCS-1:0] vc_pick;
    logic    [TILE_DIM-1:0]              pend_out;
    logic                                pend_any;
    logic    [TILE_DIM-1:0]              cand;
    logic    [TILE_DIM-1:0]              out_pick;
    mr_gnt_t                             gnt_d;

    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign pend[lo][v] = slot_granted[i][lo][v] != '0;
        assign slot_forward[i][lo][v] = pend_any && out_pick[lo] && vc_pick[lo][v];
        assign slot_direct[i][lo][v] = !pend_any && out_pick[lo] && (cgnt[lo].vc == VC_BITS'(v));
      end

      assign pend_out[lo] = |pend[lo];

      mr_age_arb #(
          .N    (NUM_VCS),
          .AGE_W(1)
      ) u_vc_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (pend[lo]),
          .age   ('0),
          .update(pend_any && out_pick[lo]),
          .served(vc_pick[lo]),
          .gnt   (vc_pick[lo])
      );
    end

    assign pend_any = |pend_out;
    assign cand     = pend_any ? pend_out : cgnt_to[i];

    mr_age_arb #(
        .N    (TILE_DIM),
        .AGE_W(1)
    ) u_out_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .req   (cand),
        .age   ('0),
        .update(1'b1),
        .served(out_pick),
        .gnt   (out_pick)
    );

    always_comb begin
      gnt_d = '0;
      for (int lo = 0; lo < TILE_DIM; lo++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (slot_forward[i][lo][v]) begin
            gnt_d = gnt_d | slot_head[i][lo][v];
          end
          if (slot_direct[i][lo][v]) begin
            gnt_d = gnt_d | mr_gnt_t'{
                two: cgnt[lo].two,
                tag0: slot_tag[i][lo][v][0],
                tag1: cgnt[lo].two ? slot_tag[i][lo][v][1] : '0,
                pool: cgnt[lo].pool,
                epoch: cgnt[lo].epoch,
                drop: cgnt[lo].drop,
                deny: cgnt[lo].deny
            };
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gnt_valid_q[i] <= 1'b0;
        gnt_q[i]       <= '0;
      end else begin
        gnt_valid_q[i] <= |cand;
        gnt_q[i]       <= gnt_d;
      end
    end

    assign gnt_valid[i] = gnt_valid_q[i];
    assign gnt[i]       = gnt_q[i];
  end

endmodule
