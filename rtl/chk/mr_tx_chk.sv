// ============================================================================
// mr_tx_chk.sv : assertions for mr_tx
// ============================================================================

module mr_tx_chk
  import mr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       port_up,
    input logic                       port_up_next,
    input logic   [  CREDIT_BITS-1:0] cnt_res     [NUM_VCS],
    input logic   [  CREDIT_BITS-1:0] cnt_shared,
    input logic                       charge_valid,
    input logic   [      VC_BITS-1:0] charge_vc,
    input logic                       charge_pool,
    input logic   [   FLITS_BITS-1:0] charge_flits,
    input logic                       ret_valid,
    input logic   [      VC_BITS-1:0] ret_vc,
    input logic                       ret_pool,
    input logic   [CR_COUNT_BITS-1:0] ret_count,
    input logic                       refund_valid,
    input logic   [      VC_BITS-1:0] refund_vc,
    input logic                       refund_pool,
    input logic   [   FLITS_BITS-1:0] refund_count,
    input mr_ev_t [  TX_EV_SLOTS-1:0] events,
    input logic                       epoch,
    input logic                       take_valid,
    input logic                       take_ready,
    input logic                       take_head,
    input logic                       take_epoch,
    input logic                       send,
    input logic                       link_lost,
    input logic   [   FLITS_BITS-1:0] pkt_sent,
    input logic   [     LEN_BITS-1:0] pkt_length,
    input logic                       out_valid,
    input logic   [   FLIT_WIDTH-1:0] out_data,
    input logic   [      VC_BITS-1:0] out_vc,
    input logic                       out_head,
    input logic                       out_tail,
    input logic                       out_err,
    input logic                       out_pool,
    input logic                       out_ready,
    input logic                       cr_valid,
    input logic   [      VC_BITS-1:0] cr_vc,
    input logic                       cr_pool,
    input logic   [CR_COUNT_BITS-1:0] cr_count,
    input logic                       cr_ready,
    input logic                       out_cr_valid,
    input logic   [      VC_BITS-1:0] out_cr_vc,
    input logic                       out_cr_pool,
    input logic   [CR_COUNT_BITS-1:0] out_cr_count,

    // ordered packets in flight
    input logic [NUM_BANKS-1:0][                 1:0] order_granted,
    input logic [NUM_BANKS-1:0][ORDER_COUNT_BITS-1:0] order_count,
    input logic [NUM_BANKS-1:0][ORDER_COUNT_BITS-1:0] order_count_next,
    input logic [NUM_BANKS-1:0]                       order_busy,
    input logic                                       order_last,
    input logic                                       order_last_left
);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [CREDIT_BITS-1:0] charge_count;
  logic                   down_q;

  assign charge_count = (charge_pool == POOL_RESERVE) ? cnt_res[charge_vc] : cnt_shared;

  always_ff @(posedge clk) begin
    down_q <= rst_n && !port_up_next;
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> CREDIT_BITS'(charge_flits) <= charge_count)
  else $error("%m: charge beyond the counter");

  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc_chk
    a_res_limit :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(cnt_res[v]) <= IBUF_FLITS)
    else $error("%m: VC %0d reserve counter past the limit", v);

    a_res_down :
    assert property (@(posedge clk) disable iff (!rst_n) down_q |-> cnt_res[v] == '0)
    else $error("%m: VC %0d reserve counter not held at zero", v);
  end

  a_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cnt_shared) <= IBUF_FLITS)
  else $error("%m: shared counter past the limit");

  a_shared_down :
  assert property (@(posedge clk) disable iff (!rst_n) down_q |-> cnt_shared == '0)
  else $error("%m: shared counter not held at zero");

  // --------------------------------------------------------------------------
  // Exact update and overflow event
  // --------------------------------------------------------------------------
  // The sum is taken wide, so a counter that would wrap shows as a mismatch.
  localparam int WIDE = CREDIT_BITS + 4;
  localparam logic [WIDE-1:0] LIMIT = WIDE'(IBUF_FLITS);

  logic [       WIDE-1:0] res_wide      [NUM_VCS];
  logic [CREDIT_BITS-1:0] res_expect    [NUM_VCS];
  logic [    NUM_VCS-1:0] res_over;
  logic [       WIDE-1:0] shared_wide;
  logic [CREDIT_BITS-1:0] shared_expect;
  logic                   shared_over;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic here;
      here          = (ret_valid && (ret_pool == POOL_RESERVE) && (ret_vc == VC_BITS'(v)));
      res_wide[v]   = WIDE'(cnt_res[v]) + (here ? WIDE'(ret_count) : '0);
      here          = (refund_valid && (refund_pool == POOL_RESERVE) && (refund_vc == VC_BITS'(v)));
      res_wide[v]   = res_wide[v] + (here ? WIDE'(refund_count) : '0);
      here          = (charge_valid && (charge_pool == POOL_RESERVE) && (charge_vc == VC_BITS'(v)));
      res_wide[v]   = res_wide[v] - (here ? WIDE'(charge_flits) : '0);
      res_over[v]   = port_up && (res_wide[v] > LIMIT);
      res_expect[v] = res_over[v] ? CREDIT_BITS'(IBUF_FLITS) : CREDIT_BITS'(res_wide[v]);
    end

    shared_wide = WIDE'(cnt_shared)
        + ((ret_valid && (ret_pool == POOL_SHARED)) ? WIDE'(ret_count) : '0)
        + ((refund_valid && (refund_pool == POOL_SHARED)) ? WIDE'(refund_count) : '0)
        - ((charge_valid && (charge_pool == POOL_SHARED)) ? WIDE'(charge_flits) : '0);
    shared_over = port_up && (shared_wide > LIMIT);
    shared_expect = shared_over ? CREDIT_BITS'(IBUF_FLITS) : CREDIT_BITS'(shared_wide);
  end

  // Previous values in flops. Verilator 5.052 shares the history of a $past
  // or |=> operand between the copies of a generate block whenever the
  // operand reads the same in every copy.
  logic [CREDIT_BITS-1:0] res_expect_q    [NUM_VCS];
  logic [    NUM_VCS-1:0] res_over_q;
  logic [CREDIT_BITS-1:0] shared_expect_q;
  logic                   shared_over_q;
  logic                   check_q;

  // The overflow flags are cleared at a reset edge, because a_ovf_event reads
  // them in the first cycle after a one-cycle reset.
  always_ff @(posedge clk) begin
    res_expect_q    <= res_expect;
    res_over_q      <= rst_n ? res_over : '0;
    shared_expect_q <= shared_expect;
    shared_over_q   <= rst_n && shared_over;
    check_q         <= rst_n && port_up_next;
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc_exact
    a_res_exact :
    assert property (@(posedge clk) disable iff (!rst_n) check_q |-> cnt_res[v] == res_expect_q[v])
    else $error("%m: VC %0d reserve counter %0d, expected %0d", v, cnt_res[v], res_expect_q[v]);
  end

  a_shared_exact :
  assert property (@(posedge clk) disable iff (!rst_n) check_q |-> cnt_shared == shared_expect_q)
  else $error("%m: shared counter %0d, expected %0d", cnt_shared, shared_expect_q);

  // Every counter that passes the limit gives exactly one event in the next
  // cycle, naming its VC, and the discard slot carries only discards.
  logic [TX_EV_SLOTS-1:0] ovf_slot;
  logic [TX_EV_SLOTS-1:0] ovf_named;

  for (genvar s = 0; s < TX_EV_SLOTS; s++) begin : gen_event
    assign ovf_slot[s]  = events[s].valid && (events[s].code == EV_CREDIT_OVF);
    assign ovf_named[s] = !ovf_slot[s] || shared_over_q || res_over_q[events[s].vc];

    a_event_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        events[s].valid |-> events[s].code == ((s == 0) ? EV_EPOCH_DISCARD : EV_CREDIT_OVF))
    else $error("%m: event code %0d in slot %0d", events[s].code, s);
  end

  a_ovf_event :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ovf_slot
  ) == $countones(
      {shared_over_q, res_over_q}
  ))
  else
    $error(
        "%m: %0d credit overflow events for %0d counters past the limit",
        $countones(
            ovf_slot
        ),
        $countones(
            {shared_over_q, res_over_q}
        )
    );

  a_ovf_vc :
  assert property (@(posedge clk) disable iff (!rst_n) &ovf_named)
  else $error("%m: credit overflow event names a VC whose counter did not pass the limit");

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  logic take;
  logic link_move;
  logic link_live;
  logic link_packet_q;
  logic held_down_q;

  // A flit held over a link drop is taken but never sent, so framing skips it.
  assign take      = take_valid && take_ready;
  assign link_move = out_valid && out_ready;
  assign link_live = link_move && port_up && !held_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_down_q <= 1'b0;
    end else if (link_move) begin
      held_down_q <= 1'b0;
    end else if (out_valid && !port_up) begin
      held_down_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !port_up) begin
      link_packet_q <= 1'b0;
    end else if (link_live) begin
      link_packet_q <= !out_tail;
    end
  end

  a_down_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !port_up && !link_lost |-> take_ready)
  else $error("%m: not ready while the link is down");

  a_down_old :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_head && !port_up && !$past(
      port_up
  ) |-> take_epoch != epoch)
  else $error("%m: current-epoch head arrived while the link was down");

  a_down_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_up && (!out_valid || out_ready) |=> !out_valid)
  else $error("%m: new flit on the link while it is down");

  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=>
      out_valid && $stable(
      out_data
  ) && $stable(
      out_vc
  ) && $stable(
      out_head
  ) && $stable(
      out_tail
  ) && $stable(
      out_err
  ) && $stable(
      out_pool
  ))
  else $error("%m: link flit changed while stalled");

  a_link_order :
  assert property (@(posedge clk) disable iff (!rst_n) link_live |-> (out_head == !link_packet_q))
  else $error("%m: packets interleaved on the link");

  a_send_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |-> 32'(pkt_sent) <= 32'(pkt_length) + 1)
  else $error("%m: packet longer than its length");

  a_send_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) send && take_head |-> take_epoch == epoch)
  else $error("%m: old-epoch packet sent");

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  a_cr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cr_ready)
  else $error("%m: credit return not ready");

  // A message that mr_rx did not hand over carries only the congestion field.
  a_cr_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      cr_valid && port_up_next
  ) |-> out_cr_valid && (out_cr_vc == $past(
      cr_vc
  )) && (out_cr_pool == $past(
      cr_pool
  )) && (out_cr_count == $past(
      cr_count
  )))
  else $error("%m: credit message not passed on");

  a_cr_invented :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_cr_valid && !$past(
      cr_valid
  ) |-> out_cr_count == '0)
  else $error("%m: credit message with credits that were not returned");

  a_cr_down :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 out_cr_valid |-> $past(port_up_next))
  else $error("%m: credit message after the link went down");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic charge_to_zero;
  logic return_meets_charge;

  assign charge_to_zero = charge_valid && (CREDIT_BITS'(charge_flits) == charge_count);
  assign return_meets_charge = ret_valid && (ret_pool == charge_pool)
      && ((charge_pool == POOL_SHARED) || (ret_vc == charge_vc));

  c_credit_zero_race :
  cover property (@(posedge clk) disable iff (!rst_n) charge_to_zero && return_meets_charge);

  c_out_down_mid_packet :
  cover property (@(posedge clk) disable iff (!rst_n) link_packet_q && !port_up_next);

  c_count_zero_message :
  cover property (@(posedge clk) disable iff (!rst_n) out_cr_valid && (out_cr_count == '0));

  c_short_refund :
  cover property (@(posedge clk) disable iff (!rst_n) refund_valid);

  // --------------------------------------------------------------------------
  // Ordered packets in flight
  // --------------------------------------------------------------------------
  // A tail that leaves must have been counted at its grant, so no count
  // falls below zero, and the busy flag follows its count.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_order_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ORDER_COUNT_BITS + 1)'(order_count_next[b])
        <= (ORDER_COUNT_BITS + 1)'(order_count[b]) + (ORDER_COUNT_BITS + 1)'(order_granted[b]))
    else $error("%m: ordered packet of bank %0d left without a grant", b);

    a_order_busy :
    assert property (@(posedge clk) disable iff (!rst_n) order_busy[b] == (order_count[b] != '0))
    else $error("%m: ordered busy flag of bank %0d does not follow its count", b);
  end

  c_order_tail_down :
  cover property (@(posedge clk) disable iff (!rst_n) order_last_left && !out_ready);

  c_order_busy :
  cover property (@(posedge clk) disable iff (!rst_n) order_busy != '0 && order_last);

endmodule

bind mr_tx mr_tx_chk u_mr_tx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_up         (crret.port_up),
    .port_up_next    (crret.port_up_next),
    .cnt_res         (credit.cnt_res),
    .cnt_shared      (credit.cnt_shared),
    .charge_valid    (credit.charge_valid),
    .charge_vc       (credit.charge_vc),
    .charge_pool     (credit.charge_pool),
    .charge_flits    (credit.charge_flits),
    .ret_valid       (ret_valid),
    .ret_vc          (in_cr_vc),
    .ret_pool        (in_cr_pool),
    .ret_count       (in_cr_count),
    .refund_valid    (refund_valid_q),
    .refund_vc       (refund_vc_q),
    .refund_pool     (refund_pool_q),
    .refund_count    (refund_count_q),
    .events          (cfg.tx_ev),
    .epoch           (credit.epoch),
    .take_valid      (out.valid),
    .take_ready      (out.ready),
    .take_head       (out.flit.head),
    .take_epoch      (out.flit.epoch),
    .send            (send),
    .link_lost       (link_lost),
    .pkt_sent        (pkt_sent),
    .pkt_length      (pkt_length),
    .out_valid       (out_valid),
    .out_data        (out_data),
    .out_vc          (out_vc),
    .out_head        (out_head),
    .out_tail        (out_tail),
    .out_err         (out_err),
    .out_pool        (out_pool),
    .out_ready       (out_ready),
    .cr_valid        (crret.valid),
    .cr_vc           (crret.vc),
    .cr_pool         (crret.pool),
    .cr_count        (crret.count),
    .cr_ready        (crret.ready),
    .out_cr_valid    (out_cr_valid),
    .out_cr_vc       (out_cr_vc),
    .out_cr_pool     (out_cr_pool),
    .out_cr_count    (out_cr_count),
    .order_granted   (credit.order_granted),
    .order_count     (order_count_q),
    .order_count_next(order_count_d),
    .order_busy      (order_busy_q),
    .order_last      (last_q),
    .order_last_left (last_left)
);
