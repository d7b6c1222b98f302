// ============================================================================
// mr_rx_chk.sv : intake protocol and receive credit assertions
// ============================================================================

module mr_rx_chk
  import mr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       port_up,
    input logic                       port_up_next,
    input logic                       link_reset,
    input logic                       in_valid,
    input logic                       take,
    input logic                       take_store,
    input logic                       take_credit,
    input logic                       wr_valid,
    input logic   [      VC_BITS-1:0] wr_vc,
    input logic                       wr_head,
    input logic                       wr_tail,
    input logic                       trunc_valid,
    input logic   [      VC_BITS-1:0] trunc_vc,
    input logic                       rt_valid,
    input logic   [      VC_BITS-1:0] rt_vc,
    input logic                       free_valid,
    input logic   [      VC_BITS-1:0] free_vc,
    input logic                       free_pool,
    input logic   [  CREDIT_BITS-1:0] allocation  [NUM_VCS+1],
    input logic   [  CREDIT_BITS-1:0] occupancy   [NUM_VCS+1],
    input logic   [  CREDIT_BITS-1:0] pending     [NUM_VCS+1],
    input logic   [  CREDIT_BITS-1:0] held        [NUM_VCS+1],
    input logic   [  CREDIT_BITS-1:0] total,
    input logic                       msg_valid,
    input logic                       msg_ready,
    input logic   [      VC_BITS-1:0] msg_vc,
    input logic                       msg_pool,
    input logic   [CR_COUNT_BITS-1:0] msg_count,
    input logic                       head_wait,
    input logic                       op_head,
    input logic                       trunc_ahead,
    input logic                       hold_valid,
    input logic   [      VC_BITS-1:0] hold_vc,
    input logic   [      VC_BITS-1:0] in_vc,
    input logic                       advertised,
    input mr_ev_t [  RX_EV_SLOTS-1:0] ev_raised,
    input mr_ev_t [  RX_EV_SLOTS-1:0] ev_sent
);

  localparam int NUM_POOLS = NUM_VCS + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Pool counters
  // --------------------------------------------------------------------------
  logic [CREDIT_BITS+3:0] occupancy_sum;

  always_comb begin
    occupancy_sum = '0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      occupancy_sum = occupancy_sum + (CREDIT_BITS + 4)'(occupancy[p]);
    end
  end

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_occupancy_max :
    assert property (occupancy[p] <= allocation[p])
    else $error("pool %0d occupancy %0d above allocation %0d", p, occupancy[p], allocation[p]);

    a_held_sum :
    assert property (held[p] == occupancy[p] + pending[p])
    else $error("pool %0d held %0d is not occupancy plus pending", p, held[p]);

    a_credit_bound :
    assert property ((CREDIT_BITS + 1)'(occupancy[p]) + (CREDIT_BITS + 1)'(pending[p])
                     <= (CREDIT_BITS + 1)'(allocation[p]))
    else
      $error(
          "pool %0d occupancy %0d plus pending %0d above allocation %0d",
          p,
          occupancy[p],
          pending[p],
          allocation[p]
      );

    a_no_pending_down :
    assert property (!port_up |-> pending[p] == '0)
    else $error("pool %0d has pending credits while the port is down", p);
  end

  a_free_underflow :
  assert property (free_valid |-> occupancy[free_pool?NUM_VCS : 32'(free_vc)] != '0)
  else $error("free of vc %0d pool %0d with zero occupancy", free_vc, free_pool);

  a_total :
  assert property ((CREDIT_BITS + 4)'(total) == occupancy_sum && total <= CREDIT_BITS'(IBUF_FLITS))
  else $error("total occupancy %0d does not match the pools", total);

  // --------------------------------------------------------------------------
  // Credit messages
  // --------------------------------------------------------------------------
  a_msg_count :
  assert property (msg_valid |-> msg_count != '0)
  else $error("credit message with count 0");

  a_msg_port_up :
  assert property (msg_valid |-> port_up)
  else $error("credit message while the port is down");

  a_msg_shared_vc :
  assert property (msg_valid && msg_pool |-> msg_vc == '0)
  else $error("shared credit message with vc %0d", msg_vc);

  a_msg_hold :
  assert property (msg_valid && !msg_ready |=> !port_up || (msg_valid && $stable(
      msg_vc
  ) && $stable(
      msg_pool
  ) && $stable(
      msg_count
  )))
  else $error("credit message changed while not taken");

  // --------------------------------------------------------------------------
  // Write protocol
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (wr_valid && wr_vc == VC_BITS'(v)) begin
          open_q[v] <= !wr_tail;
        end
        if (trunc_valid && trunc_vc == VC_BITS'(v)) begin
          open_q[v] <= 1'b0;
        end
      end
    end
  end

  a_head_closed :
  assert property (wr_valid && wr_head |-> !open_q[wr_vc])
  else $error("head written on vc %0d with a packet open", wr_vc);

  a_body_open :
  assert property (wr_valid && !wr_head |-> open_q[wr_vc])
  else $error("body flit written on vc %0d with no packet open", wr_vc);

  a_trunc_open :
  assert property (trunc_valid |-> open_q[trunc_vc])
  else $error("trunc of vc %0d with no packet open", trunc_vc);

  a_trunc_write :
  assert property (trunc_valid && wr_valid |-> trunc_vc != wr_vc)
  else $error("trunc and write of vc %0d in one cycle", wr_vc);

  a_route_request :
  assert property (rt_valid == (wr_valid && wr_head))
  else $error("route request does not match the written head");

  a_route_vc :
  assert property (rt_valid |-> rt_vc == wr_vc)
  else $error("route request vc %0d differs from the written head vc %0d", rt_vc, wr_vc);

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  a_wait_head :
  assert property (head_wait |-> op_head)
  else $error("flit other than a head waits for a trunc");

  a_trunc_hold :
  assert property (trunc_ahead && hold_valid |-> hold_vc != in_vc)
  else $error("trunc of vc %0d while its own flit is held", in_vc);

  // --------------------------------------------------------------------------
  // Link and events
  // --------------------------------------------------------------------------
  a_reset_down :
  assert property (link_reset |-> !port_up)
  else $error("port up while link_reset is asserted");

  a_take_down :
  assert property (!port_up_next |-> !take && !take_store && !take_credit)
  else $error("flit taken while the port is down");

  a_take_first_up :
  assert property (take && !port_up |-> !take_store && !take_credit)
  else $error("flit stored or credited before the advertisement");

  a_take_advertised :
  assert property (take_store || take_credit |-> advertised)
  else $error("flit stored or credited before the advertisement");

  // port down with an empty buffer
  // A reset edge counts as idle, because the register block takes its reset
  // allocation there while allocation_q still holds the value from before.
  logic idle_q;

  always_ff @(posedge clk) begin
    idle_q <= !rst_n || (!port_up && (total == '0));
  end

  // The advertisement fills every pool with the allocation in force in its
  // own cycle, which a_credit_bound then holds against the next cycles.
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_advert
    logic [CREDIT_BITS-1:0] allocation_q;

    always_ff @(posedge clk) begin
      allocation_q <= allocation[p];
    end

    a_advert_whole :
    assert property (port_up && port_up_next && !advertised |=> held[p] >= allocation_q)
    else $error("pool %0d advertised below its allocation %0d", p, allocation_q);

    // The register block takes a new allocation only while the port is down
    // and the buffer is empty, so no pool is ever caught above it.
    a_allocation_idle :
    assert property (allocation[p] != allocation_q |-> idle_q)
    else $error("pool %0d allocation changed while the port was up or buffering", p);
  end

  // Every intake event reaches the register block, in its own slot and
  // three cycles after it is raised.
  for (genvar s = 0; s < RX_EV_SLOTS; s++) begin : g_event
    a_event_code :
    assert property (ev_sent[s].valid |-> ev_sent[s].code != EV_NONE)
    else $error("event without a code in slot %0d", s);

    a_event_kept :
    assert property (##3 ev_sent[s] == $past(ev_raised[s], 3))
    else $error("event of slot %0d lost or changed on its way out", s);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  function automatic logic sent(input mr_ev_t [RX_EV_SLOTS-1:0] ev, input mr_ev_code_e code);
    for (int s = 0; s < RX_EV_SLOTS; s++) begin
      if (ev[s].valid && (ev[s].code == code)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  c_trunc_down :
  cover property (sent(ev_sent, EV_TRUNC_DOWN));

  c_length_long :
  cover property (sent(ev_sent, EV_LEN_LONG));

  c_length_short :
  cover property (sent(ev_sent, EV_LEN_SHORT));

  c_flit_first_down :
  cover property (in_valid && port_up && !port_up_next);

  c_take_first_up :
  cover property (take && !port_up);

endmodule

bind mr_rx mr_rx_chk u_rx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_up     (port_up_q),
    .port_up_next(port_up_d),
    .link_reset  (link_reset_q),
    .in_valid    (in_valid),
    .take        (take),
    .take_store  (store),
    .take_credit (credit),
    .wr_valid    (out_valid_q),
    .wr_vc       (out_q.vc),
    .wr_head     (out_q.head),
    .wr_tail     (out_q.tail),
    .trunc_valid (trunc_valid_q),
    .trunc_vc    (trunc_vc_q),
    .rt_valid    (rtreq.valid),
    .rt_vc       (rtreq.in_vc),
    .free_valid  (wr.free_valid),
    .free_vc     (wr.free_vc),
    .free_pool   (wr.free_pool),
    .allocation  (u_credit.allocation),
    .occupancy   (u_credit.occupancy_q),
    .pending     (u_credit.pending_q),
    .held        (u_credit.held_q),
    .total       (u_credit.total_q),
    .msg_valid   (crret.valid),
    .msg_ready   (crret.ready),
    .msg_vc      (crret.vc),
    .msg_pool    (crret.pool),
    .msg_count   (crret.count),
    .head_wait   (head_wait),
    .op_head     (op.head),
    .trunc_ahead (trunc_ahead),
    .hold_valid  (hold_valid_q),
    .hold_vc     (hold_q.vc),
    .in_vc       (in_vc),
    .advertised  (u_credit.advertised_q),
    .ev_raised   (events),
    .ev_sent     (cfg.rx_ev)
);
