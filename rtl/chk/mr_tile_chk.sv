// ============================================================================
// mr_tile_chk.sv : slot, lane, row buffer and column channel checks
// ============================================================================

module mr_tile_chk
  import mr_pkg::*;
#(
    localparam int NUM_BUFS   = TILE_DIM * NUM_CLASSES,
    localparam int COUNT_BITS = $clog2(ROW_BUF_FLITS + 1)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [  TILE_BITS-1:0]                col_id,
    // row side
    input logic                                          req_valid   [TILE_DIM],
    input mr_req_t                                       req         [TILE_DIM],
    input logic                                          gnt_valid   [TILE_DIM],
    // column side
    input mr_lane_t     [    NUM_VCS-1:0]                lane        [TILE_DIM],
    input logic                                          cflit_valid [TILE_DIM],
    input mr_fab_flit_t                                  cflit       [TILE_DIM],
    input logic                                          cgnt_valid  [TILE_DIM],
    input mr_cgnt_t                                      cgnt        [TILE_DIM],
    input logic         [NUM_CLASSES-1:0]                col_room_ret[TILE_DIM],
    // slots
    input logic         [            1:0]                slot_count  [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic         [            1:0]                slot_granted[TILE_DIM][TILE_DIM][NUM_VCS],
    input logic         [   AGE_BITS-1:0]                slot_age    [TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                                          slot_forward[TILE_DIM][TILE_DIM][NUM_VCS],
    input logic                                          slot_direct [TILE_DIM][TILE_DIM][NUM_VCS],
    // row buffers and local outputs
    input logic         [   NUM_BUFS-1:0]                buf_write,
    input logic         [   NUM_BUFS-1:0]                buf_pop,
    input logic         [ COUNT_BITS-1:0]                buf_count   [NUM_BUFS],
    input logic         [   NUM_BUFS-1:0][ AGE_BITS-1:0] buf_age,
    input logic         [   NUM_BUFS-1:0]                out_from    [TILE_DIM],
    input logic         [NUM_CLASSES-1:0][ROOM_BITS-1:0] out_room    [TILE_DIM]
);

  // Previous values are kept in explicit flops. Verilator 5.052 shares the
  // $past state of an assertion between the instances of a generate loop.

  // --------------------------------------------------------------------------
  // Request slots
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < TILE_DIM; i++) begin : g_req
    logic                 here;
    logic [TILE_BITS-1:0] out;
    logic [          1:0] count;

    assign here  = req_valid[i] && (port_col(req[i].out_port) == col_id);
    assign out   = port_row(req[i].out_port);
    assign count = slot_count[i][out][req[i].out_vc];

    a_req_port_exists :
    assert property (@(posedge clk) disable iff (!rst_n) here |-> port_exists(req[i].out_port));

    a_req_slot_full :
    assert property (@(posedge clk) disable iff (!rst_n) here |-> count < 2'd2);
  end

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_cgnt
    logic [1:0] count;
    logic [1:0] granted;

    assign count   = slot_count[cgnt[lo].in_local][lo][cgnt[lo].vc];
    assign granted = slot_granted[cgnt[lo].in_local][lo][cgnt[lo].vc];

    a_cgnt_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        cgnt_valid[lo] |-> (count - granted) >= (cgnt[lo].two ? 2'd2 : 2'd1));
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
  logic [2:0] ungranted_q[TILE_DIM][TILE_DIM][NUM_VCS];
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
        ) == TILE_BITS'(lo)) && (req[i].out_vc == VC_BITS'(v));
        assign take = (cgnt_valid[lo] && (cgnt[lo].in_local == TILE_BITS'(i)) &&
            (cgnt[lo].vc == VC_BITS'(v))) ? (cgnt[lo].two ? 2'd2 : 2'd1) : 2'd0;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            ungranted_q[i][lo][v] <= '0;
            taken_q[i][lo][v]     <= '0;
          end else begin
            ungranted_q[i][lo][v] <= ungranted_q[i][lo][v] + 3'(push) - 3'(take);
            taken_q[i][lo][v]     <= take;
          end
        end

        a_lane_granted :
        assert property (@(posedge clk) disable iff (!rst_n)
            lane[lo][v].valid && (lane[lo][v].in_local == TILE_BITS'(i)) |->
            (ungranted_q[i][lo][v] + 3'(taken_q[i][lo][v])) >=
            (lane[lo][v].two_avail ? 3'd2 : 3'd1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row buffers
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    logic [TILE_DIM-1:0] feeders;
    logic [AGE_BITS-1:0] age;
    logic [AGE_BITS-1:0] age_q;
    logic                held_q;

    assign age = buf_age[b];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= (buf_count[b] != '0) && !buf_pop[b];
      end
      age_q <= age;
    end

    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      assign feeders[lo] = out_from[lo][b];
    end

    a_buf_write_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_write[b] |-> buf_count[b] < COUNT_BITS'(ROW_BUF_FLITS));

    a_buf_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) buf_pop[b] |-> buf_count[b] != '0);

    a_buf_one_feeder :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(feeders));

    a_buf_age_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q |-> (32'(age) == 32'(age_q) + 1) || (age == AGE_MAX && age_q == AGE_MAX));
  end

  // --------------------------------------------------------------------------
  // Column channels
  // --------------------------------------------------------------------------
  // Room is tracked from the channel itself: a head takes length + 1, a
  // returned flit gives one back and a short packet refunds the rest.
  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_chan
    logic                               open_q;
    logic        [ FLITS_BITS-1:0]      need_q;
    logic        [ FLITS_BITS-1:0]      sent_q;
    logic signed [NUM_CLASSES-1:0][7:0] room_q;
    logic                               cls;
    logic        [ FLITS_BITS-1:0]      need;
    logic        [ FLITS_BITS-1:0]      sent;

    assign cls  = cflit[lo].vc[VC_BITS-1];
    assign need = cflit[lo].head ? FLITS_BITS'(cflit[lo].length) + FLITS_BITS'(1) : need_q;
    assign sent = cflit[lo].head ? FLITS_BITS'(1) : sent_q + FLITS_BITS'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        need_q <= '0;
        sent_q <= '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          room_q[c] <= 8'(COL_BUF_FLITS);
        end
      end else begin
        if (cflit_valid[lo]) begin
          open_q <= !cflit[lo].tail;
          need_q <= need;
          sent_q <= sent;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          room_q[c] <= room_q[c] + 8'(col_room_ret[lo][c])
              - ((cflit_valid[lo] && cflit[lo].head && (cls == 1'(c))) ? 8'(need) : 8'd0)
              + ((cflit_valid[lo] && cflit[lo].tail && (cls == 1'(c))) ? 8'(need - sent) : 8'd0);
        end
      end
    end

    a_chan_interleave :
    assert property (@(posedge clk) disable iff (!rst_n)
        cflit_valid[lo] |-> (cflit[lo].head == !open_q));

    a_chan_lout :
    assert property (@(posedge clk) disable iff (!rst_n)
        cflit_valid[lo] && cflit[lo].head |-> cflit[lo].lout == TILE_BITS'(lo));

    a_chan_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        cflit_valid[lo] && cflit[lo].head |-> room_q[cls] >= 8'(need));

    a_chan_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) cflit_valid[lo] |-> sent <= need);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      a_room_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_room[lo][c] <= ROOM_BITS'(COL_BUF_FLITS));
    end
  end

endmodule

bind mr_tile mr_tile_chk u_mr_tile_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .col_id      (TILE_BITS'(COL)),
    .req_valid   (req_valid),
    .req         (req),
    .gnt_valid   (gnt_valid),
    .lane        (lane),
    .cflit_valid (cflit_valid),
    .cflit       (cflit),
    .cgnt_valid  (cgnt_valid),
    .cgnt        (cgnt),
    .col_room_ret(col_room_ret),
    .slot_count  (u_slots.slot_count),
    .slot_granted(u_slots.slot_granted),
    .slot_age    (u_slots.slot_age),
    .slot_forward(u_slots.slot_forward),
    .slot_direct (u_slots.slot_direct),
    .buf_write   (u_switch.buf_write),
    .buf_pop     (u_switch.buf_pop),
    .buf_count   (u_switch.buf_count),
    .buf_age     (u_switch.buf_age),
    .out_from    (u_switch.out_from),
    .out_room    (u_switch.out_room)
);
