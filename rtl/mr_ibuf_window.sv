// ============================================================================
// mr_ibuf_window.sv : request window, grant intake and dispatch choice
// ============================================================================

module mr_ibuf_window
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_BUFS    = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS    = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // window entry write
    input logic                      enter_valid,
    input logic      [ TAG_BITS-1:0] enter_entry,
    input logic      [SLOT_BITS-1:0] enter_slot,
    input logic      [ LEN_BITS-1:0] enter_length,
    input logic                      enter_routed,
    input mr_route_t                 enter_route,

    // route result with its head slot
    input logic                      result_valid,
    input logic      [SLOT_BITS-1:0] result_slot,
    input mr_route_t                 result_route,

    output logic [NUM_ENTRIES-1:0] entry_valid,

    // request bus
    output logic    req_valid,
    output mr_req_t req,

    // grants and room returns, per tile column
    input logic                      gnt_valid[TILE_DIM],
    input mr_gnt_t                   gnt      [TILE_DIM],
    input logic    [NUM_CLASSES-1:0] room_ret [TILE_DIM],

    // read engine state
    input logic queue_space,
    input logic engine_idle,
    input logic queue_empty,

    // packet to the dispatch queue
    output logic                      sel_push,
    output logic      [SLOT_BITS-1:0] sel_slot,
    output logic      [ LEN_BITS-1:0] sel_length,
    output mr_route_t                 sel_route,
    output logic                      sel_pool,
    output logic                      sel_epoch,
    output logic      [ AGE_BITS-1:0] sel_age,
    output logic                      sel_down,

    // packet straight to the idle read engine
    output logic                      fast_valid,
    output logic      [SLOT_BITS-1:0] fast_slot,
    output logic      [ LEN_BITS-1:0] fast_length,
    output mr_route_t                 fast_route,
    output logic                      fast_pool,
    output logic                      fast_epoch,
    output logic      [ AGE_BITS-1:0] fast_age,

    // unused room of a packet that ended short
    input logic                  refund_valid,
    input logic [  BUF_BITS-1:0] refund_buf,
    input logic [FLITS_BITS-1:0] refund_flits,

    // denial
    input  logic [TIMEOUT_BITS-1:0] reroute_timeout,
    output logic                    move_nonmin,
    output logic                    move_revised,

    // ordered packets across a bank swap
    input  logic [  NUM_VCS-1:0][  NUM_BANKS-1:0] order_hold,
    output logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] order_granted
);

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // row buffer of a route, class in the upper bit
  function automatic logic [BUF_BITS-1:0] buf_of(input logic [PORT_BITS-1:0] port,
                                                 input logic [VC_BITS-1:0] vc);
    return {vc[VC_BITS-1], port_col(port)};
  endfunction

  // set bits of a vector, saturating at REQ_SLOT_DEPTH
  function automatic logic [REQ_COUNT_BITS-1:0] outstanding(input entry_vec_t bits);
    logic [REQ_COUNT_BITS-1:0] sum[NUM_ENTRIES];
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      sum[i] = REQ_COUNT_BITS'(bits[i]);
    end
    for (int width = NUM_ENTRIES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (sum[2*i] + sum[2*i+1] >= REQ_COUNT_BITS'(REQ_SLOT_DEPTH)) begin
          sum[i] = REQ_COUNT_BITS'(REQ_SLOT_DEPTH);
        end else begin
          sum[i] = sum[2*i] + sum[2*i+1];
        end
      end
    end
    return sum[0];
  endfunction

  // the packet on its alternate, as if routed there
  function automatic mr_route_t moved(input mr_route_t route);
    mr_route_t result;
    result             = route;
    result.out_port    = route.alt_port;
    result.out_vc      = route.alt_vc;
    result.nonminimal  = 1'b1;
    result.inter_group = route.alt_inter_group;
    result.revised     = route.alt_revised;
    result.has_alt     = 1'b0;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  // older_q[e] holds the entries that entered the window before e. Entries
  // enter one per cycle, so this is the order of time in the window.
  entry_vec_t                      valid_q;
  entry_vec_t                      routed_q;
  entry_vec_t                      requested_q;
  entry_vec_t                      granted_q;
  entry_vec_t                      gnt_pool_q;
  entry_vec_t                      gnt_epoch_q;
  entry_vec_t                      gnt_drop_q;
  entry_vec_t                      room_fit_q;
  logic       [REQ_COUNT_BITS-1:0] target_count_q[NUM_ENTRIES];
  logic       [     SLOT_BITS-1:0] slot_q        [NUM_ENTRIES];
  logic       [      LEN_BITS-1:0] length_q      [NUM_ENTRIES];
  mr_route_t                       route_q       [NUM_ENTRIES];
  logic       [      AGE_BITS-1:0] age_q         [NUM_ENTRIES];
  entry_vec_t                      behind_q;
  entry_vec_t                      older_q       [NUM_ENTRIES];
  entry_vec_t                      same_target_q [NUM_ENTRIES];
  entry_vec_t                      same_buf_q    [NUM_ENTRIES];
  entry_vec_t                      cancel_q;
  entry_vec_t                      expire_q;
  logic       [  TIMEOUT_BITS-1:0] wait_q        [NUM_ENTRIES];
  entry_vec_t                      cancel_ok;
  entry_vec_t                      cancel_win;
  logic                            cancel_any;

  assign entry_valid = valid_q;

  // --------------------------------------------------------------------------
  // Route results
  // --------------------------------------------------------------------------
  entry_vec_t route_hit;
  entry_vec_t grant_hit;
  entry_vec_t deny_hit;
  mr_route_t  route_n      [NUM_ENTRIES];
  entry_vec_t same_target_d[NUM_ENTRIES];
  entry_vec_t same_buf_d   [NUM_ENTRIES];

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      route_hit[e] = result_valid && valid_q[e] && !routed_q[e] && (slot_q[e] == result_slot);
      if (enter_valid && (enter_entry == TAG_BITS'(e))) begin
        route_n[e] = enter_route;
      end else if (route_hit[e]) begin
        route_n[e] = result_route;
      end else if (deny_hit[e]) begin
        route_n[e] = moved(route_q[e]);
      end else begin
        route_n[e] = route_q[e];
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      same_target_d[e][e] = 1'b1;
      same_buf_d[e][e]    = 1'b1;
      for (int j = 0; j < e; j++) begin
        same_target_d[e][j] = {route_n[e].out_port, route_n[e].out_vc} == {route_n[j].out_port, route_n[j].out_vc};
        same_buf_d[e][j] = buf_of(route_n[e].out_port, route_n[e].out_vc) ==
            buf_of(route_n[j].out_port, route_n[j].out_vc);
        same_target_d[j][e] = same_target_d[e][j];
        same_buf_d[j][e] = same_buf_d[e][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request choice
  // --------------------------------------------------------------------------
  // The target counts are taken from the route of this cycle, so a packet
  // may request in the cycle after it enters or is routed. They lag the
  // request bus by one cycle, and the request in flight is added through
  // last_same.
  //
  // A grant leaves the count in the cycle it is on gnt. Counting it one
  // cycle later holds back the requests that a single flow needs for a
  // two-request grant on its lane every four cycles.
  entry_vec_t                      pending;
  entry_vec_t                      unrequested;
  entry_vec_t                      vc_mask       [NUM_ENTRIES];
  entry_vec_t                      req_ok;
  entry_vec_t                      req_win;
  logic       [REQ_COUNT_BITS-1:0] target_count_d[NUM_ENTRIES];
  logic                            last_same     [NUM_ENTRIES];
  logic                            slot_ok       [NUM_ENTRIES];
  mr_req_t                         req_d;

  always_comb begin
    pending = valid_q & requested_q & ~granted_q & ~grant_hit & ~deny_hit;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      unrequested[e] = valid_q[e] && routed_q[e] && (route_q[e].drop == DROP_NONE)
                       && !requested_q[e];
      vc_mask[e] = '0;
      vc_mask[e][(e/WINDOW_K)*WINDOW_K+:WINDOW_K] = '1;
      target_count_d[e] = outstanding(pending & same_target_d[e]);
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      last_same[e] = req_valid && !req.cancel && (route_q[e].out_port == req.out_port)
                     && (route_q[e].out_vc == req.out_vc);
      slot_ok[e] = (target_count_q[e] + REQ_COUNT_BITS'(last_same[e]))
                   < REQ_COUNT_BITS'(REQ_SLOT_DEPTH);
      req_ok[e] = unrequested[e] && slot_ok[e]
                  && ((unrequested & vc_mask[e] & older_q[e] & same_target_q[e]) == '0)
                  && !(route_q[e].ordered && order_hold[e/WINDOW_K][route_q[e].bank]);
    end

    req_d = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      req_win[e] = req_ok[e] && ((req_ok & older_q[e]) == '0) && !cancel_any;
      if (req_win[e] || cancel_win[e]) begin
        req_d.out_port = req_d.out_port | route_q[e].out_port;
        req_d.out_vc   = req_d.out_vc | route_q[e].out_vc;
        req_d.length   = req_d.length | length_q[e];
        req_d.tag      = req_d.tag | TAG_BITS'(e);
        req_d.has_alt  = req_d.has_alt | route_q[e].has_alt;
        req_d.order    = req_d.order | {route_q[e].ordered, route_q[e].bank};
      end
    end
    req_d.cancel = cancel_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req       <= '0;
    end else begin
      req_valid <= (req_win != '0) || cancel_any;
      req       <= req_d;
    end
  end

  // --------------------------------------------------------------------------
  // Grant intake
  // --------------------------------------------------------------------------
  entry_vec_t grant_pool;
  entry_vec_t grant_epoch;
  entry_vec_t grant_drop;

  always_comb begin
    grant_hit   = '0;
    grant_pool  = '0;
    grant_epoch = '0;
    grant_drop  = '0;
    deny_hit    = '0;
    for (int c = 0; c < TILE_DIM; c++) begin
      if (gnt_valid[c] && gnt[c].deny) begin
        deny_hit[gnt[c].tag0] = 1'b1;
        if (gnt[c].two) begin
          deny_hit[gnt[c].tag1] = 1'b1;
        end
      end else if (gnt_valid[c]) begin
        grant_hit[gnt[c].tag0]   = 1'b1;
        grant_pool[gnt[c].tag0]  = gnt[c].pool;
        grant_epoch[gnt[c].tag0] = gnt[c].epoch;
        grant_drop[gnt[c].tag0]  = gnt[c].drop;
        if (gnt[c].two) begin
          grant_hit[gnt[c].tag1]   = 1'b1;
          grant_pool[gnt[c].tag1]  = gnt[c].pool;
          grant_epoch[gnt[c].tag1] = gnt[c].epoch;
          grant_drop[gnt[c].tag1]  = gnt[c].drop;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request age
  // --------------------------------------------------------------------------
  // A packet ages only while its request is the first ungranted one of this
  // input for its output and VC, as in the tile slot, and carries that age
  // into the fabric. A request that goes out behind pending ones of the same
  // target holds its age at zero until every one of them has been granted or
  // denied. ahead_q keeps those requests, because up to four are pending for
  // one target and a moved packet can request after younger ones.
  entry_vec_t ahead_q [NUM_ENTRIES];
  entry_vec_t promote;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      promote[e] = behind_q[e] && ((ahead_q[e] & pending) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_q <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        ahead_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (enter_valid && (enter_entry == TAG_BITS'(e))) begin
          behind_q[e] <= 1'b0;
          ahead_q[e]  <= '0;
        end else if (req_win[e]) begin
          behind_q[e] <= (pending & same_target_q[e]) != '0;
          ahead_q[e]  <= pending & same_target_q[e];
        end else begin
          ahead_q[e] <= ahead_q[e] & pending;
          if (promote[e]) begin
            behind_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cancel choice
  // --------------------------------------------------------------------------
  // A request that has waited REROUTE_TIMEOUT cycles without a grant, and
  // whose packet has an alternate, is cancelled at its tile. The cancel takes
  // the request bus ahead of any request, oldest entry first. A cancel that
  // crosses its grant is ignored by the tile, which no longer holds the tag.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      cancel_ok[e] = valid_q[e] && requested_q[e] && !granted_q[e] && !cancel_q[e]
                     && route_q[e].has_alt && expire_q[e];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      cancel_win[e] = cancel_ok[e] && ((cancel_ok & older_q[e]) == '0);
    end
    cancel_any = cancel_ok != '0;
  end

  // --------------------------------------------------------------------------
  // Row buffer room
  // --------------------------------------------------------------------------
  // In the cycle a reservation lands in its counter the buffer is busy and
  // nothing else is chosen for it, so the registered fit flags never see a
  // counter that is about to drop.
  logic       [ROOM_BITS-1:0] room_d      [NUM_BUFS];
  logic                       take_valid;
  logic       [ BUF_BITS-1:0] take_buf;
  logic       [ LEN_BITS-1:0] take_length;
  logic                       busy_valid;
  logic       [ BUF_BITS-1:0] busy_buf;
  entry_vec_t                 busy;
  entry_vec_t                 room_fit_d;

  mr_ibuf_room u_room (
      .clk         (clk),
      .rst_n       (rst_n),
      .room_ret    (room_ret),
      .refund_valid(refund_valid),
      .refund_buf  (refund_buf),
      .refund_flits(refund_flits),
      .take_valid  (take_valid),
      .take_buf    (take_buf),
      .take_length (take_length),
      .busy_valid  (busy_valid),
      .busy_buf    (busy_buf),
      .room_next   (room_d)
  );

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      busy[e] = busy_valid && (buf_of(route_q[e].out_port, route_q[e].out_vc) == busy_buf);
      room_fit_d[e] = room_d[buf_of(route_q[e].out_port, route_q[e].out_vc)] >
          ROOM_BITS'(length_q[e]);
    end
  end

  // --------------------------------------------------------------------------
  // Dispatch choice
  // --------------------------------------------------------------------------
  // Drop packets go first, since they only need the read path. A granted
  // packet is a candidate when its row buffer has room and no older granted
  // packet of this input waits for the same row buffer. That test is taken
  // from registers one cycle old, so the buffer chosen last cycle and grants
  // taken last cycle are masked in again here.
  entry_vec_t granted_live;
  entry_vec_t send_ready_d;
  entry_vec_t send_ready_q;
  entry_vec_t grant_new_q;
  entry_vec_t drop_cand;
  entry_vec_t send_cand;
  entry_vec_t sel_pool_vec;
  entry_vec_t sel_win;
  logic       sel_any;
  logic       sel_drop;

  always_comb begin
    granted_live = valid_q & granted_q & ~gnt_drop_q;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      drop_cand[e] = valid_q[e] && ((routed_q[e] && (route_q[e].drop != DROP_NONE))
                                    || (granted_q[e] && gnt_drop_q[e]));
      send_ready_d[e] = granted_live[e] && room_fit_d[e]
                        && ((granted_live & older_q[e] & same_buf_q[e]) == '0);
      send_cand[e] = send_ready_q[e] && valid_q[e] && !busy[e]
                     && ((grant_new_q & older_q[e] & same_buf_q[e]) == '0);
    end

    sel_drop     = drop_cand != '0;
    sel_pool_vec = sel_drop ? drop_cand : send_cand;
    sel_any      = sel_pool_vec != '0;
    sel_push     = sel_any && queue_space;

    sel_slot     = '0;
    sel_length   = '0;
    sel_route    = '0;
    sel_pool     = 1'b0;
    sel_epoch    = 1'b0;
    sel_age      = '0;
    sel_down     = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      sel_win[e] = sel_pool_vec[e] && ((sel_pool_vec & older_q[e]) == '0);
      if (sel_win[e]) begin
        sel_slot   = sel_slot | slot_q[e];
        sel_length = sel_length | length_q[e];
        sel_route  = sel_route | route_q[e];
        sel_pool   = sel_pool | gnt_pool_q[e];
        sel_epoch  = sel_epoch | gnt_epoch_q[e];
        sel_age    = sel_age | age_q[e];
        sel_down   = sel_down | (granted_q[e] & gnt_drop_q[e]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fast start
  // --------------------------------------------------------------------------
  // With the read engine idle and nothing granted, a grant starts its packet
  // in the cycle it arrives, which keeps grant to first flit at two cycles.
  logic                fast_base;
  logic [TILE_DIM-1:0] fast_ok;
  logic [TAG_BITS-1:0] fast_entry;

  always_comb begin
    fast_base  = engine_idle && queue_empty && (granted_live == '0);
    fast_valid = 1'b0;
    fast_entry = '0;
    fast_pool  = 1'b0;
    fast_epoch = 1'b0;
    for (int c = TILE_DIM - 1; c >= 0; c--) begin
      fast_ok[c] = gnt_valid[c] && !gnt[c].drop && !gnt[c].deny && room_fit_q[gnt[c].tag0]
                   && !busy[gnt[c].tag0];
      if (fast_ok[c]) begin
        fast_valid = fast_base;
        fast_entry = gnt[c].tag0;
        fast_pool  = gnt[c].pool;
        fast_epoch = gnt[c].epoch;
      end
    end
    fast_slot   = slot_q[fast_entry];
    fast_length = length_q[fast_entry];
    fast_route  = route_q[fast_entry];
    fast_age    = age_q[fast_entry];
  end

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  entry_vec_t leave;
  entry_vec_t grant_take;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      leave[e] = (sel_push && sel_win[e]) || (fast_valid && (fast_entry == TAG_BITS'(e)));
      grant_take[e] = grant_hit[e] && !(fast_valid && (fast_entry == TAG_BITS'(e)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q      <= '0;
      routed_q     <= '0;
      requested_q  <= '0;
      granted_q    <= '0;
      gnt_pool_q   <= '0;
      gnt_epoch_q  <= '0;
      gnt_drop_q   <= '0;
      room_fit_q   <= '0;
      send_ready_q <= '0;
      grant_new_q  <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        target_count_q[e] <= '0;
        slot_q[e]         <= '0;
        length_q[e]       <= '0;
        route_q[e]        <= '0;
        age_q[e]          <= '0;
        older_q[e]        <= '0;
        same_target_q[e]  <= '0;
        same_buf_q[e]     <= '0;
      end
    end else begin
      room_fit_q   <= room_fit_d;
      send_ready_q <= send_ready_d;
      grant_new_q  <= grant_take & ~grant_drop;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        target_count_q[e] <= target_count_d[e];
        same_target_q[e] <= same_target_d[e];
        same_buf_q[e]    <= same_buf_d[e];
      end

      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (enter_valid && (enter_entry == TAG_BITS'(e))) begin
          valid_q[e]     <= 1'b1;
          routed_q[e]    <= enter_routed;
          requested_q[e] <= 1'b0;
          granted_q[e]   <= 1'b0;
          gnt_drop_q[e]  <= 1'b0;
          slot_q[e]      <= enter_slot;
          length_q[e]    <= enter_length;
          route_q[e]     <= enter_route;
          age_q[e]       <= '0;
          older_q[e]     <= valid_q;
        end else begin
          if (enter_valid) begin
            older_q[e][enter_entry] <= 1'b0;
          end

          if (route_hit[e]) begin
            routed_q[e] <= 1'b1;
            route_q[e]  <= result_route;
          end else if (deny_hit[e]) begin
            route_q[e] <= moved(route_q[e]);
          end

          if (req_win[e]) begin
            requested_q[e] <= 1'b1;
          end else if (deny_hit[e]) begin
            requested_q[e] <= 1'b0;
          end

          if (grant_take[e]) begin
            granted_q[e]   <= 1'b1;
            gnt_pool_q[e]  <= grant_pool[e];
            gnt_epoch_q[e] <= grant_epoch[e];
            gnt_drop_q[e]  <= grant_drop[e];
          end

          if (leave[e]) begin
            valid_q[e] <= 1'b0;
          end

          // The tile restarted its slot age one cycle before the grant got
          // here, so a promoted entry starts at 2 to stay one cycle ahead of
          // the slot, as it does from a request. It starts at 1 when the
          // grant arrives while its own request is on the bus.
          if (req_win[e]) begin
            age_q[e] <= '0;
          end else if (promote[e]) begin
            age_q[e] <= (wait_q[e] == '0) ? AGE_BITS'(1) : AGE_BITS'(2);
          end else if (valid_q[e] && !behind_q[e] && (age_q[e] != AGE_MAX)) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request wait and moves
  // --------------------------------------------------------------------------
  // expire_q is set once the request has been on the bus REROUTE_TIMEOUT - 1
  // cycles, so its cancel goes out REROUTE_TIMEOUT cycles after it.
  localparam int OWED_BITS = TAG_BITS + 1;

  logic [   OWED_BITS-1:0] nonmin_owed_q;
  logic [   OWED_BITS-1:0] revised_owed_q;
  logic [   OWED_BITS-1:0] nonmin_new;
  logic [   OWED_BITS-1:0] revised_new;
  logic [TIMEOUT_BITS:0] wait_ahead [NUM_ENTRIES];

  always_comb begin
    nonmin_new  = '0;
    revised_new = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      wait_ahead[e] = (TIMEOUT_BITS + 1)'(wait_q[e]) + (TIMEOUT_BITS + 1)'(2);
      nonmin_new = nonmin_new + OWED_BITS'(deny_hit[e]);
      revised_new = revised_new + OWED_BITS'(deny_hit[e] && route_q[e].alt_revised
                                             && !route_q[e].revised);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q       <= '0;
      expire_q       <= '0;
      nonmin_owed_q  <= '0;
      revised_owed_q <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        wait_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (req_win[e]) begin
          wait_q[e]   <= '0;
          expire_q[e] <= reroute_timeout == TIMEOUT_BITS'(1);
        end else begin
          if (wait_q[e] != '1) begin
            wait_q[e] <= wait_q[e] + 1'b1;
          end
          expire_q[e] <= (reroute_timeout != '0)
              && (wait_ahead[e] >= (TIMEOUT_BITS + 1)'(reroute_timeout));
        end

        if (enter_valid && (enter_entry == TAG_BITS'(e))) begin
          cancel_q[e] <= 1'b0;
        end else if (grant_hit[e] || deny_hit[e]) begin
          cancel_q[e] <= 1'b0;
        end else if (cancel_win[e]) begin
          cancel_q[e] <= 1'b1;
        end
      end

      // One strobe per cycle, so moves that arrive together are counted in
      // the following cycles.
      nonmin_owed_q  <= nonmin_owed_q + nonmin_new - OWED_BITS'(nonmin_owed_q != '0);
      revised_owed_q <= revised_owed_q + revised_new - OWED_BITS'(revised_owed_q != '0);
    end
  end

  assign move_nonmin = nonmin_owed_q != '0;
  assign move_revised = revised_owed_q != '0;

  // room reservation
  assign take_valid = fast_valid || (sel_push && !sel_drop);
  assign take_buf = fast_valid ? buf_of(
      fast_route.out_port, fast_route.out_vc
  ) : buf_of(
      sel_route.out_port, sel_route.out_vc
  );
  assign take_length = fast_valid ? fast_length : sel_length;

  // ordered packets granted, by bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        order_granted[b][e] = grant_hit[e] && route_q[e].ordered && (route_q[e].bank == 1'(b));
      end
    end
  end

endmodule
