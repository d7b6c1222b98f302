// ============================================================================
// mr_col_chk.sv : assertions for mr_col
// ============================================================================

module mr_col_chk
  import mr_pkg::*;
#(
    parameter int BLACKOUT = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input mr_lane_t     [    NUM_VCS-1:0] lane           [TILE_DIM],
    input logic                           cflit_valid    [TILE_DIM],
    input mr_fab_flit_t                   cflit          [TILE_DIM],
    input logic                           gnt_valid      [TILE_DIM],
    input mr_cgnt_t                       gnt            [TILE_DIM],
    input logic         [CREDIT_BITS-1:0] cnt_res        [ NUM_VCS],
    input logic         [CREDIT_BITS-1:0] cnt_shared,
    input logic                           port_up,
    input logic                           charge_valid,
    input logic         [    VC_BITS-1:0] charge_vc,
    input logic                           charge_pool,
    input logic         [ FLITS_BITS-1:0] charge_flits,
    input logic                           epoch,
    input logic         [CREDIT_BITS-1:0] gnt_cap,
    input logic                           out_valid,
    input mr_fab_flit_t                   out_flit,
    input logic                           out_ready,
    input logic         [  CREDIT_BITS:0] cur_count,
    input logic         [  CREDIT_BITS:0] old_count,
    input logic         [  CREDIT_BITS:0] unsent,
    input logic                           sent_valid,
    input logic                           done_valid,
    input logic                           done_epoch,
    input logic         [ FLITS_BITS-1:0] done_refund,
    input logic         [    NUM_VCS-1:0] view_res_one,
    input logic         [    NUM_VCS-1:0] view_res_two,
    input logic         [    NUM_VCS-1:0] view_shared_one,
    input logic         [    NUM_VCS-1:0] view_shared_two,
    input logic         [ FLITS_BITS-1:0] pick_one       [ NUM_VCS],
    input logic         [ FLITS_BITS-1:0] pick_two       [ NUM_VCS],
    input logic                           grant_mode,
    input logic                           pick_valid     [ NUM_VCS],
    input logic         [    NUM_VCS-1:0] pick_kill,
    input logic         [    NUM_VCS-1:0] pick_credit,
    input logic         [    NUM_VCS-1:0] pick_fit
);

  localparam int WIDE = 16;
  localparam logic [WIDE-1:0] CAP_MIN = WIDE'(2 * MAX_PKT_FLITS);

  // --------------------------------------------------------------------------
  // Grant view
  // --------------------------------------------------------------------------
  logic     [ TILE_DIM-1:0] gnt_vec;
  logic                     gnt_any;
  mr_cgnt_t                 gnt_sel;
  logic     [TILE_BITS-1:0] gnt_row;

  always_comb begin
    gnt_sel = '0;
    gnt_row = '0;
    for (int r = 0; r < TILE_DIM; r++) begin
      gnt_vec[r] = gnt_valid[r];
      if (gnt_valid[r]) begin
        gnt_sel = gnt[r];
        gnt_row = TILE_BITS'(r);
      end
    end
    gnt_any = (gnt_vec != '0);
  end

  // Lanes as the allocator saw them for the grant now on gnt
  mr_lane_t [NUM_VCS-1:0] lane_d1[TILE_DIM];
  mr_lane_t [NUM_VCS-1:0] lane_d2[TILE_DIM];

  always_ff @(posedge clk) begin
    lane_d1 <= lane;
    lane_d2 <= lane_d1;
  end

  mr_lane_t [ TILE_DIM-1:0] seen_vc;
  logic                     seen_valid;
  logic     [TILE_BITS-1:0] seen_local;
  logic                     seen_two_avail;
  logic                     seen_contended;
  logic                     seen_alone;
  logic                     seen_oldest;
  logic     [     WIDE-1:0] seen_flits;
  logic     [ TILE_DIM-1:0] recent         [ NUM_VCS];
  logic     [ TILE_DIM-1:0] recent_q       [BLACKOUT] [NUM_VCS];

  // Lanes of grants in the blackout are not compared for age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_q <= '{default: '0};
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int r = 0; r < TILE_DIM; r++) begin
          recent_q[0][v][r] <= gnt_valid[r] && (gnt[r].vc == VC_BITS'(v));
        end
        for (int k = 1; k < BLACKOUT; k++) begin
          recent_q[k][v] <= recent_q[k-1][v];
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      recent[v] = '0;
      for (int k = 0; k < BLACKOUT; k++) begin
        recent[v] = recent[v] | recent_q[k][v];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < TILE_DIM; r++) begin
      seen_vc[r] = lane_d2[r][gnt_sel.vc];
    end
    seen_valid     = seen_vc[gnt_row].valid;
    seen_local     = seen_vc[gnt_row].in_local;
    seen_two_avail = seen_vc[gnt_row].two_avail;
    seen_contended = seen_vc[gnt_row].contended;
    seen_alone     = 1'b1;
    seen_oldest    = 1'b1;
    for (int r = 0; r < TILE_DIM; r++) begin
      if ((TILE_BITS'(r) != gnt_row) && seen_vc[r].valid) begin
        seen_alone = 1'b0;
        if (!recent[gnt_sel.vc][r] && (seen_vc[r].age > seen_vc[gnt_row].age)) begin
          seen_oldest = 1'b0;
        end
      end
    end
    seen_flits = WIDE'(seen_vc[gnt_row].length0) + 1'b1;
    if (gnt_sel.two) begin
      seen_flits = seen_flits + WIDE'(seen_vc[gnt_row].length1) + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Own counts of unsent flits and packets in flight
  // --------------------------------------------------------------------------
  logic            move;
  logic            in_packet_q;
  logic [WIDE-1:0] handed_q;
  logic [WIDE-1:0] length_q;
  logic            pkt_epoch_q;
  logic [WIDE-1:0] pkt_length;
  logic            pkt_epoch;
  logic [WIDE-1:0] refund;
  logic [WIDE-1:0] unsent_q;
  logic [WIDE-1:0] flight_q    [2];
  logic [WIDE-1:0] flight_now  [2];
  logic [WIDE-1:0] grant_pkts;
  logic [WIDE-1:0] cur_now;
  logic [WIDE-1:0] old_now;
  logic            port_up_q;
  logic            port_fall;
  logic [WIDE-1:0] cap_q;

  assign move       = out_valid && out_ready;
  assign pkt_length = out_flit.head ? WIDE'(out_flit.length) : length_q;
  assign pkt_epoch  = out_flit.head ? out_flit.epoch : pkt_epoch_q;
  assign refund     = pkt_length - (out_flit.head ? '0 : handed_q);
  assign grant_pkts = (gnt_any && !gnt_sel.drop) ? (gnt_sel.two ? WIDE'(2) : WIDE'(1)) : '0;
  assign port_fall  = port_up_q && !port_up;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      flight_now[e] = flight_q[e] + ((gnt_sel.epoch == e[0]) ? grant_pkts : '0);
    end
    cur_now = flight_now[epoch];
    old_now = flight_now[!epoch];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      handed_q    <= '0;
      length_q    <= '0;
      pkt_epoch_q <= 1'b0;
      unsent_q    <= '0;
      flight_q[0] <= '0;
      flight_q[1] <= '0;
      port_up_q   <= 1'b0;
      cap_q       <= CAP_MIN;
    end else begin
      port_up_q <= port_up;
      cap_q <= (WIDE'(gnt_cap) > CAP_MIN) ? WIDE'(gnt_cap) : CAP_MIN;
      unsent_q  <= unsent_q + (charge_valid ? WIDE'(charge_flits) : '0)
          - WIDE'(move) - ((move && out_flit.tail) ? refund : '0);
      flight_q[0] <= flight_now[0] - WIDE'(move && out_flit.tail && !pkt_epoch);
      flight_q[1] <= flight_now[1] - WIDE'(move && out_flit.tail && pkt_epoch);
      if (move) begin
        in_packet_q <= !out_flit.tail;
        handed_q    <= (out_flit.head ? '0 : handed_q) + 1'b1;
        if (out_flit.head) begin
          length_q    <= WIDE'(out_flit.length);
          pkt_epoch_q <= out_flit.epoch;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_vec))
  else $error("%m: two grants in one cycle");

  for (genvar r = 0; r < TILE_DIM; r++) begin : gen_row_chk
    for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc_chk
      logic hit;
      assign hit = gnt_valid[r] && (gnt[r].vc == VC_BITS'(v));

      a_blackout :
      assert property (@(posedge clk) disable iff (!rst_n) hit |=> !hit [* BLACKOUT])
      else $error("%m: tile %0d VC %0d granted inside the blackout", r, v);

      a_lane_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane[r][v].valid |-> (32'(lane[r][v].length0) < MAX_PKT_FLITS)
          && (!lane[r][v].two_avail || (32'(lane[r][v].length1) < MAX_PKT_FLITS)))
      else $error("%m: tile %0d VC %0d lane length out of range", r, v);
    end
  end

  a_grant_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_any |-> seen_valid && (seen_local == gnt_sel.in_local))
  else $error("%m: grant to a lane that was not valid");

  a_grant_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_any && gnt_sel.two |-> seen_two_avail && !seen_contended && seen_alone && !gnt_sel.drop)
  else $error("%m: two requests granted together where not allowed");

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any |-> seen_oldest)
  else $error("%m: younger lane of a VC granted");

  a_grant_deny :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any |-> !gnt_sel.deny)
  else $error("%m: deny grant");

  a_drop_down :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any && gnt_sel.drop |-> !$past(port_up))
  else $error("%m: drop grant while the link was up");

  // --------------------------------------------------------------------------
  // Credits and cap
  // --------------------------------------------------------------------------
  logic [CREDIT_BITS-1:0] charge_res;

  assign charge_res = cnt_res[charge_vc];

  a_charge_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid && (charge_pool == POOL_RESERVE) |-> charge_res >= CREDIT_BITS'(charge_flits))
  else $error("%m: reserve charged beyond its credits");

  a_charge_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid && (charge_pool == POOL_SHARED) |->
      (cnt_shared >= CREDIT_BITS'(charge_flits)) && (charge_res < CREDIT_BITS'(charge_flits)))
  else $error("%m: shared pool charged against the pool rule");

  a_charge_up :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> port_up)
  else $error("%m: charge while the link is down");

  a_charge_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |=> gnt_any && !gnt_sel.drop && (gnt_sel.vc == $past(
      charge_vc
  )) && (gnt_sel.pool == $past(
      charge_pool
  )) && (seen_flits == WIDE'($past(
      charge_flits
  ))))
  else $error("%m: charge does not match its grant");

  a_grant_charge :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_any && !gnt_sel.drop |-> $past(
      charge_valid
  ))
  else $error("%m: grant without a charge");

  // Stage 2 works from counters a cycle old less the charge in flight. A
  // return can only raise the live counter, so the view must never be above it.
  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_view_chk
    a_view_res :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_up |-> (!view_res_one[v] || (cnt_res[v] >= CREDIT_BITS'(pick_one[v])))
        && (!view_res_two[v] || (cnt_res[v] >= CREDIT_BITS'(pick_two[v]))))
    else $error("%m: VC %0d reserve covers a pick in stage 2 but not in mr_tx", v);

    a_view_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_up |-> (!view_shared_one[v] || (cnt_shared >= CREDIT_BITS'(pick_one[v])))
        && (!view_shared_two[v] || (cnt_shared >= CREDIT_BITS'(pick_two[v]))))
    else $error("%m: VC %0d shared pool covers a pick in stage 2 but not in mr_tx", v);
  end

  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> unsent_q + WIDE'(charge_flits) <= cap_q)
  else $error("%m: grant beyond the cap");

  a_unsent_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      move |-> unsent_q + (charge_valid ? WIDE'(charge_flits) : '0) >= WIDE'(1)
      + (out_flit.tail ? refund : '0))
  else $error("%m: more flits handed than granted");

  // --------------------------------------------------------------------------
  // Epoch
  // --------------------------------------------------------------------------
  a_flip_rule :
  assert property (@(posedge clk) disable iff (!rst_n) port_fall |=> (epoch != $past(
      epoch
  )) == ($past(
      cur_now
  ) != '0))
  else $error("%m: epoch flip does not follow the packets in flight");

  a_flip_only_at_fall :
  assert property (@(posedge clk) disable iff (!rst_n) !port_fall |=> epoch == $past(epoch))
  else $error("%m: epoch flipped without a link drop");

  a_flip_no_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_fall && (cur_now != '0) |-> old_now == '0)
  else $error("%m: epoch flip with old packets in flight");

  a_old_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> old_now == '0)
  else $error("%m: grant while old-epoch packets are in flight");

  a_unsent_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(unsent) + (charge_valid ? 32'(charge_flits) : 0)
      >= 32'(sent_valid) + (done_valid ? 32'(done_refund) : 0))
  else $error("%m: unsent flit count would wrap below zero");

  a_unsent_top :
  assert property (@(posedge clk) disable iff (!rst_n) unsent != '1)
  else $error("%m: unsent flit count at its limit");

  a_cur_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && (done_epoch == epoch) |-> (cur_count != '0) || charge_valid)
  else $error("%m: current packet count would wrap below zero");

  a_old_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && (done_epoch != epoch) |-> old_count != '0)
  else $error("%m: old packet count would wrap below zero");

  a_count_top :
  assert property (@(posedge clk) disable iff (!rst_n) (cur_count != '1) && (old_count != '1))
  else $error("%m: packet count at its limit");

  a_count_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (cur_count == '0) || (old_count == '0))
  else $error("%m: current and old packets in flight together");

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("%m: output flit changed while stalled");

  a_out_head :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> (out_flit.head == !in_packet_q))
  else $error("%m: packets interleaved on the output");

  a_out_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      move && !out_flit.head |-> handed_q <= length_q)
  else $error("%m: packet longer than its length");

  a_out_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      move && !out_flit.head |-> out_flit.epoch == pkt_epoch_q)
  else $error("%m: epoch changed inside a packet");

  // --------------------------------------------------------------------------
  // Column buffers
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < TILE_DIM; r++) begin : gen_buf_row_chk
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_buf_class_chk
      a_buf_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          cflit_valid[r] && (cflit[r].vc[VC_BITS-1] == c[0])
          |-> 32'(gen_row[r].gen_class[c].u_buf.count_q) < COL_BUF_FLITS)
      else $error("%m: column buffer %0d/%0d written when full", r, c);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic lane_after_grant;
  logic cap_held;

  always_comb begin
    lane_after_grant = 1'b0;
    cap_held         = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int r = 0; r < TILE_DIM; r++) begin
        lane_after_grant = lane_after_grant || (recent[v][r] && lane[r][v].valid);
      end
      cap_held = cap_held || (grant_mode && pick_valid[v] && !pick_kill[v] && pick_credit[v]
          && !pick_fit[v]);
    end
  end

  c_lane_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) lane_after_grant);

  c_cap_held :
  cover property (@(posedge clk) disable iff (!rst_n) cap_held);

  c_drop_grant :
  cover property (@(posedge clk) disable iff (!rst_n) gnt_any && gnt_sel.drop);

  c_epoch_flip :
  cover property (@(posedge clk) disable iff (!rst_n) port_fall && (cur_now != '0));

  c_epoch_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      port_fall && (cur_now == '0) && (old_now != '0));

endmodule

bind mr_col mr_col_chk #(
    .BLACKOUT(BLACKOUT)
) u_mr_col_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane           (col.lane),
    .cflit_valid    (col.cflit_valid),
    .cflit          (col.cflit),
    .gnt_valid      (col.gnt_valid),
    .gnt            (col.gnt),
    .cnt_res        (credit.cnt_res),
    .cnt_shared     (credit.cnt_shared),
    .port_up        (credit.port_up),
    .charge_valid   (credit.charge_valid),
    .charge_vc      (credit.charge_vc),
    .charge_pool    (credit.charge_pool),
    .charge_flits   (credit.charge_flits),
    .epoch          (credit.epoch),
    .gnt_cap        (cfg.gnt_cap),
    .out_valid      (out.valid),
    .out_flit       (out.flit),
    .out_ready      (out.ready),
    .cur_count      (u_alloc.cur_count_q),
    .old_count      (u_alloc.old_count_q),
    .unsent         (u_alloc.unsent_q),
    .sent_valid     (sent_valid),
    .done_valid     (done_valid),
    .done_epoch     (done_epoch),
    .done_refund    (done_refund),
    .view_res_one   (u_alloc.res_one),
    .view_res_two   (u_alloc.res_two),
    .view_shared_one(u_alloc.shared_one),
    .view_shared_two(u_alloc.shared_two),
    .pick_one       (u_alloc.s1_one_q),
    .pick_two       (u_alloc.s1_two_q),
    .grant_mode     (!u_alloc.drop_mode && u_alloc.old_clear),
    .pick_valid     (u_alloc.s1_valid_q),
    .pick_kill      (u_alloc.kill),
    .pick_credit    (u_alloc.res_one | u_alloc.shared_one),
    .pick_fit       (u_alloc.fit_one)
);
