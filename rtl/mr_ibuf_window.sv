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

    // alternate route of a denied packet from the descriptor RAM, of which
    // only the alternate fields are read
    output logic                      alt_read_valid,
    output logic      [SLOT_BITS-1:0] alt_read_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mr_route_t                 alt_route,
    /* verilator lint_on UNUSEDSIGNAL */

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

  localparam int NUM_PAIRS = WINDOW_K * (WINDOW_K - 1) / 2;
  localparam int TARGET_BITS = PORT_BITS + VC_BITS;

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // row buffer of a route, class in the upper bit
  function automatic logic [BUF_BITS-1:0] buf_of(input logic [PORT_BITS-1:0] port,
                                                 input logic [VC_BITS-1:0] vc);
    return {vc[VC_BITS-1], port_col(port)};
  endfunction

  // the packet on its alternate, as if routed there
  function automatic mr_route_t moved(input mr_route_t route, input logic [PORT_BITS-1:0] port,
                                      input logic [VC_BITS-1:0] vc,
                                      input logic [GROUP_BITS-1:0] group, input logic revised);
    mr_route_t result;
    result             = route;
    result.out_port    = port;
    result.out_vc      = vc;
    result.nonminimal  = 1'b1;
    result.inter_group = group;
    result.revised     = revised;
    result.has_alt     = 1'b0;
    return result;
  endfunction

  // one-hot of a tag when enabled, through the VC and place halves
  function automatic logic [NUM_ENTRIES-1:0] onehot(input logic enable,
                                                    input logic [TAG_BITS-1:0] tag);
    logic [NUM_VCS-1:0] vc_bits;
    logic [WINDOW_K-1:0] place_bits;
    logic [NUM_ENTRIES-1:0] result;
    vc_bits    = enable ? NUM_VCS'(1) << tag[TAG_BITS-1-:VC_BITS] : '0;
    place_bits = WINDOW_K'(1) << tag[WIN_BITS-1:0];
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      result[e] = vc_bits[e/WINDOW_K] && place_bits[e%WINDOW_K];
    end
    return result;
  endfunction

  // bit of the pair (low, high) in the order flags of one VC
  function automatic int pair_index(input int low, input int high);
    return low * (2 * WINDOW_K - low - 1) / 2 + (high - low - 1);
  endfunction

  // The input VC is given by the tag. The alternate stays in the descriptor
  // RAM, which is read again on a denial.
  function automatic mr_route_t stored(input mr_route_t route, input int e);
    mr_route_t result;
    result                 = route;
    result.in_vc           = VC_BITS'(e / WINDOW_K);
    result.alt_port        = '0;
    result.alt_vc          = '0;
    result.alt_inter_group = '0;
    result.alt_revised     = 1'b0;
    return result;
  endfunction

  // The per-entry counters and compares are built bit by bit, with two
  // gates a bit for an increment and three for a compare, because the
  // generic adders cost several times that in every one of the 64 entries.
  function automatic logic [TIMEOUT_BITS-1:0] wait_plus_one(input logic [TIMEOUT_BITS-1:0] count);
    logic [TIMEOUT_BITS-1:0] result;
    logic                    carry;
    carry = 1'b1;
    for (int i = 0; i < TIMEOUT_BITS; i++) begin
      result[i] = count[i] ^ carry;
      carry     = carry & count[i];
    end
    return result;
  endfunction

  function automatic logic [AGE_BITS-1:0] age_plus_one(input logic [AGE_BITS-1:0] count);
    logic [AGE_BITS-1:0] result;
    logic                carry;
    carry = 1'b1;
    for (int i = 0; i < AGE_BITS; i++) begin
      result[i] = count[i] ^ carry;
      carry     = carry & count[i];
    end
    return result;
  endfunction

  // count >= limit, from the lowest bit up
  function automatic logic at_least(input logic [TIMEOUT_BITS-1:0] count,
                                    input logic [TIMEOUT_BITS-1:0] limit);
    logic result;
    result = 1'b1;
    for (int i = 0; i < TIMEOUT_BITS; i++) begin
      result = limit[i] ? (count[i] & result) : (count[i] | result);
    end
    return result;
  endfunction

  // room > length, that is room >= length + 1 flits
  function automatic logic fits(input logic [ROOM_BITS-1:0] room,
                                input logic [LEN_BITS-1:0] length);
    logic [ROOM_BITS-1:0] limit;
    logic                 result;
    limit  = ROOM_BITS'(length);
    result = 1'b0;
    for (int i = 0; i < ROOM_BITS; i++) begin
      result = limit[i] ? (room[i] & result) : (room[i] | result);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  entry_vec_t                                     valid_q;
  entry_vec_t                                     routed_q;
  entry_vec_t                                     requested_q;
  entry_vec_t                                     granted_q;
  entry_vec_t                                     gnt_pool_q;
  entry_vec_t                                     gnt_epoch_q;
  entry_vec_t                                     gnt_drop_q;
  entry_vec_t                                     room_fit_q;
  entry_vec_t                                     cancel_q;
  entry_vec_t                                     expire_q;
  logic       [   SLOT_BITS-1:0]                  slot_q      [NUM_ENTRIES];
  logic       [    LEN_BITS-1:0]                  length_q    [NUM_ENTRIES];
  mr_route_t                                      route_q     [NUM_ENTRIES];
  logic       [    AGE_BITS-1:0]                  age_q       [NUM_ENTRIES];
  logic       [TIMEOUT_BITS-1:0]                  wait_q      [NUM_ENTRIES];
  logic       [     NUM_VCS-1:0][  NUM_PAIRS-1:0] older_q;

  entry_vec_t                                     enter_hit;
  entry_vec_t                                     route_hit;
  entry_vec_t                                     grant_hit;
  entry_vec_t                                     deny_hit;
  entry_vec_t                                     leave;
  logic       [ NUM_ENTRIES-1:0][TARGET_BITS-1:0] target;
  logic       [ NUM_ENTRIES-1:0][   AGE_BITS-1:0] age_vec;
  logic       [ TARGET_BITS-1:0]                  desc_target;
  entry_vec_t                                     desc_same;
  entry_vec_t                                     result_same;
  entry_vec_t                                     entry_class;
  logic       [ NUM_ENTRIES-1:0][   BUF_BITS-1:0] entry_buf;

  assign entry_valid = valid_q;

  always_comb begin
    enter_hit = onehot(enter_valid, enter_entry);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      route_hit[e]   = result_valid && valid_q[e] && !routed_q[e] && (slot_q[e] == result_slot);
      target[e]      = {route_q[e].out_port, route_q[e].out_vc};
      age_vec[e]     = age_q[e];
      entry_class[e] = route_q[e].out_vc[VC_BITS-1];
      entry_buf[e]   = buf_of(route_q[e].out_port, route_q[e].out_vc);
    end
  end

  // --------------------------------------------------------------------------
  // Grant intake
  // --------------------------------------------------------------------------
  entry_vec_t grant_pool;
  entry_vec_t grant_epoch;
  entry_vec_t grant_drop;

  // A tag is answered only by the column of its output, so the flags of an
  // entry come from that column's message.
  logic [NUM_ENTRIES-1:0] named[TILE_DIM];

  always_comb begin
    for (int c = 0; c < TILE_DIM; c++) begin
      named[c] = onehot(gnt_valid[c], gnt[c].tag0) |
          onehot(gnt_valid[c] && gnt[c].two, gnt[c].tag1);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [TILE_BITS-1:0] col;
      logic                 hit;
      col = port_col(route_q[e].out_port);
      hit = named[col][e];
      deny_hit[e]    = hit && gnt[col].deny;
      grant_hit[e]   = hit && !gnt[col].deny;
      grant_pool[e]  = gnt[col].pool;
      grant_epoch[e] = gnt[col].epoch;
      grant_drop[e]  = gnt[col].drop;
    end
  end

  // --------------------------------------------------------------------------
  // Target counts
  // --------------------------------------------------------------------------
  entry_vec_t moving_q;
  entry_vec_t move_hit;
  entry_vec_t slot_ok;
  entry_vec_t held;
  entry_vec_t promote;
  logic       bus_request;

  assign bus_request = req_valid && !req.cancel;
  assign desc_target = (move_hit != '0) ? {alt_route.alt_port, alt_route.alt_vc} :
      {enter_route.out_port, enter_route.out_vc};

  mr_ibuf_window_count u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (valid_q),
      .entry_routed   (routed_q),
      .entry_requested(requested_q),
      .entry_granted  (granted_q),
      .entry_target   (target),
      .enter_hit      (enter_routed ? enter_hit : '0),
      .desc_target    (desc_target),
      .route_hit      (route_hit),
      .result_target  ({result_route.out_port, result_route.out_vc}),
      .move_hit       (move_hit),
      .bus_valid      (bus_request),
      .bus_target     ({req.out_port, req.out_vc}),
      .gnt_valid      (gnt_valid),
      .gnt            (gnt),
      .answered       (grant_hit | deny_hit),
      .slot_ok        (slot_ok),
      .held           (held),
      .promote        (promote),
      .desc_same      (desc_same),
      .result_same    (result_same)
  );

  // --------------------------------------------------------------------------
  // Target pairs within a VC
  // --------------------------------------------------------------------------
  // same_q holds, for every pair of places of a VC that are both routed,
  // whether their stored targets are equal. A pair is written only in the
  // cycle a routed place takes a new route, from the compares of the target
  // counts, so the order rule needs no compares of its own. A place that
  // enters without its route is written again when the result arrives. Two
  // places of one VC can take their routes in one cycle, one from the route
  // result and one from the descriptor RAM, and then the two new targets are
  // compared with each other.
  logic       [NUM_VCS-1:0][NUM_PAIRS-1:0] same_q;
  entry_vec_t                              from_desc;
  entry_vec_t                              new_route;
  logic                                    result_desc;

  always_comb begin
    from_desc   = (enter_routed ? enter_hit : '0) | (move_hit & ~route_hit);
    new_route   = from_desc | route_hit;
    result_desc = {result_route.out_port, result_route.out_vc} == desc_target;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_q <= '1;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int low = 0; low < WINDOW_K; low++) begin
          for (int high = low + 1; high < WINDOW_K; high++) begin
            logic [TAG_BITS-1:0] l;
            logic [TAG_BITS-1:0] h;
            l = TAG_BITS'(v * WINDOW_K + low);
            h = TAG_BITS'(v * WINDOW_K + high);
            if (new_route[l] && new_route[h]) begin
              same_q[v][pair_index(low, high)] <= result_desc;
            end else if (new_route[h]) begin
              same_q[v][pair_index(low, high)] <= from_desc[h] ? desc_same[l] : result_same[l];
            end else if (new_route[l]) begin
              same_q[v][pair_index(low, high)] <= from_desc[l] ? desc_same[h] : result_same[h];
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request choice
  // --------------------------------------------------------------------------
  // The order rule compares the routes of one VC with each other only. A
  // packet that waits for its alternate has no valid target yet, so it holds
  // back every younger packet of its VC until it has moved.
  entry_vec_t unrequested;
  entry_vec_t order_ok;
  entry_vec_t req_cand;
  entry_vec_t req_win;
  entry_vec_t cancel_cand;
  entry_vec_t cancel_win;
  entry_vec_t blocked;
  entry_vec_t local_move;
  logic       req_any;
  logic       cancel_any;
  mr_req_t    req_d;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      unrequested[e] = valid_q[e] && routed_q[e] && (route_q[e].drop == DROP_NONE)
                       && !requested_q[e];
    end

    for (int v = 0; v < NUM_VCS; v++) begin
      for (int p = 0; p < WINDOW_K; p++) begin
        order_ok[v*WINDOW_K+p] = 1'b1;
      end
      for (int low = 0; low < WINDOW_K; low++) begin
        for (int high = low + 1; high < WINDOW_K; high++) begin
          logic same;
          logic low_first;
          same = same_q[v][pair_index(low, high)];
          low_first = older_q[v][pair_index(low, high)];
          if ((same || moving_q[v*WINDOW_K+low]) && unrequested[v*WINDOW_K+low] && low_first) begin
            order_ok[v*WINDOW_K+high] = 1'b0;
          end
          if ((same || moving_q[v*WINDOW_K+high]) && unrequested[v*WINDOW_K+high] && !low_first)
          begin
            order_ok[v*WINDOW_K+low] = 1'b0;
          end
        end
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      req_cand[e] = unrequested[e] && !moving_q[e] && slot_ok[e] && order_ok[e]
                    && !(route_q[e].ordered && order_hold[e/WINDOW_K][route_q[e].bank]);
      cancel_cand[e] = valid_q[e] && requested_q[e] && !granted_q[e] && !cancel_q[e]
                       && route_q[e].has_alt && expire_q[e];
      blocked[e] = unrequested[e] && !moving_q[e] && !slot_ok[e];
      local_move[e] = blocked[e] && route_q[e].has_alt && expire_q[e];
    end
  end

  // Cancels go ahead of requests and share one choice with them.
  entry_vec_t                             pick_cand;
  entry_vec_t                             pick_win;
  logic       [NUM_VCS-1:0]               pick_vc;
  logic       [NUM_VCS-1:0][WIN_BITS-1:0] pick_place;

  assign cancel_any = cancel_cand != '0;
  assign pick_cand  = cancel_any ? cancel_cand : req_cand;

  mr_ibuf_window_pick u_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .cand    (pick_cand),
      .older   (older_q),
      .age     (age_vec),
      .update  (1'b1),
      .win     (pick_win),
      .any     (req_any),
      .vc_win  (pick_vc),
      .vc_place(pick_place)
  );

  // Each VC's first candidate is read out by its place while the VCs are
  // arbitrated, and the winning VC then selects one of the eight.
  always_comb begin
    req_win    = cancel_any ? '0 : pick_win;
    cancel_win = cancel_any ? pick_win : '0;
    req_d      = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [TAG_BITS-1:0] e;
      e = {VC_BITS'(v), pick_place[v]};
      if (pick_vc[v]) begin
        req_d.out_port = req_d.out_port | route_q[e].out_port;
        req_d.out_vc   = req_d.out_vc | route_q[e].out_vc;
        req_d.length   = req_d.length | length_q[e];
        req_d.tag      = req_d.tag | e;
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
      req_valid <= req_any;
      req       <= req_d;
    end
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
      room_fit_d[e] = fits(room_d[entry_buf[e]], length_q[e]);
    end
  end

  // --------------------------------------------------------------------------
  // Dispatch choice and fast start
  // --------------------------------------------------------------------------
  entry_vec_t                 granted_live;
  entry_vec_t                 granted_new;
  entry_vec_t                 drop_cand;
  logic                       sel_drop;
  logic       [ TAG_BITS-1:0] sel_entry;
  logic       [ TAG_BITS-1:0] fast_entry;
  logic       [TILE_BITS-1:0] fast_col;

  always_comb begin
    granted_live = valid_q & granted_q & ~gnt_drop_q;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      drop_cand[e] = valid_q[e] && ((routed_q[e] && (route_q[e].drop != DROP_NONE))
                                    || (granted_q[e] && gnt_drop_q[e]));
    end
  end

  mr_ibuf_window_send u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_class  (entry_class),
      .entry_buf    (entry_buf),
      .room_fit     (room_fit_q),
      .room_fit_next(room_fit_d),
      .drop_cand    (drop_cand),
      .granted_live (granted_live),
      .granted_new  (granted_new),
      .older        (older_q),
      .gnt_valid    (gnt_valid),
      .gnt          (gnt),
      .queue_space  (queue_space),
      .engine_idle  (engine_idle),
      .queue_empty  (queue_empty),
      .busy_valid   (busy_valid),
      .busy_buf     (busy_buf),
      .sel_drop     (sel_drop),
      .sel_push     (sel_push),
      .sel_entry    (sel_entry),
      .fast_valid   (fast_valid),
      .fast_entry   (fast_entry),
      .fast_col     (fast_col)
  );

  // Outputs
  // A fast start and a choice of a packet that is not dropped never meet,
  // because a fast start needs no packet granted. The fields that only a
  // sent packet uses are therefore read once, from the fast entry when there
  // is one. The alternate route and the ordered bit are not passed on.
  logic      [TAG_BITS-1:0] send_entry;
  mr_route_t                send_route;

  assign send_entry = fast_valid ? fast_entry : sel_entry;

  always_comb begin
    send_route             = '0;
    send_route.out_port    = route_q[send_entry].out_port;
    send_route.out_vc      = route_q[send_entry].out_vc;
    send_route.nonminimal  = route_q[send_entry].nonminimal;
    send_route.inter_group = route_q[send_entry].inter_group;
    send_route.revised     = route_q[send_entry].revised;
    send_route.bank        = route_q[send_entry].bank;

    sel_route              = send_route;
    sel_route.drop         = route_q[sel_entry].drop;
    sel_route.in_vc        = sel_entry[TAG_BITS-1-:VC_BITS];
    fast_route             = send_route;
    fast_route.in_vc       = fast_entry[TAG_BITS-1-:VC_BITS];
  end

  assign sel_slot = slot_q[sel_entry];
  assign sel_length = length_q[sel_entry];
  assign sel_pool = gnt_pool_q[send_entry];
  assign sel_epoch = gnt_epoch_q[send_entry];
  assign sel_age = age_q[send_entry];
  assign sel_down = granted_q[sel_entry] && gnt_drop_q[sel_entry];

  assign fast_slot = slot_q[fast_entry];
  assign fast_length = length_q[fast_entry];
  assign fast_age = age_q[send_entry];
  assign fast_pool = gnt[fast_col].pool;
  assign fast_epoch = gnt[fast_col].epoch;

  // room reservation
  assign take_valid = fast_valid || (sel_push && !sel_drop);
  assign take_buf = fast_valid ? buf_of(
      fast_route.out_port, fast_route.out_vc
  ) : buf_of(
      sel_route.out_port, sel_route.out_vc
  );
  assign take_length = fast_valid ? fast_length : sel_length;

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  entry_vec_t grant_take;
  entry_vec_t on_bus;

  entry_vec_t fast_hit;

  always_comb begin
    fast_hit    = onehot(fast_valid, fast_entry);
    leave       = onehot(sel_push, sel_entry) | fast_hit;
    grant_take  = grant_hit & ~fast_hit;
    granted_new = grant_take & ~grant_drop;
    on_bus      = onehot(bus_request, req.tag);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      routed_q    <= '0;
      requested_q <= '0;
      granted_q   <= '0;
      gnt_pool_q  <= '0;
      gnt_epoch_q <= '0;
      gnt_drop_q  <= '0;
      room_fit_q  <= '0;
      older_q     <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        slot_q[e]   <= '0;
        length_q[e] <= '0;
        route_q[e]  <= stored('0, e);
        age_q[e]    <= '0;
      end
    end else begin
      room_fit_q <= room_fit_d;

      // order of entry within each VC
      if (enter_valid) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int low = 0; low < WINDOW_K; low++) begin
            for (int high = low + 1; high < WINDOW_K; high++) begin
              if (enter_hit[v*WINDOW_K+high]) begin
                older_q[v][pair_index(low, high)] <= 1'b1;
              end else if (enter_hit[v*WINDOW_K+low]) begin
                older_q[v][pair_index(low, high)] <= 1'b0;
              end
            end
          end
        end
      end

      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (enter_hit[e]) begin
          valid_q[e]     <= 1'b1;
          routed_q[e]    <= enter_routed;
          requested_q[e] <= 1'b0;
          granted_q[e]   <= 1'b0;
          gnt_drop_q[e]  <= 1'b0;
          slot_q[e]      <= enter_slot;
          length_q[e]    <= enter_length;
          route_q[e]     <= stored(enter_route, e);
          age_q[e]       <= '0;
        end else begin
          if (route_hit[e]) begin
            routed_q[e] <= 1'b1;
            route_q[e]  <= stored(result_route, e);
          end else if (move_hit[e]) begin
            route_q[e] <= stored(
                moved(
                    route_q[e],
                    alt_route.alt_port,
                    alt_route.alt_vc,
                    alt_route.alt_inter_group,
                    alt_route.alt_revised
                ),
                e
            );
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
            age_q[e] <= on_bus[e] ? AGE_BITS'(1) : AGE_BITS'(2);
          end else if (valid_q[e] && !held[e] && !(&age_q[e])) begin
            age_q[e] <= age_plus_one(age_q[e]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request wait
  // --------------------------------------------------------------------------
  // expire_q is set once the request has been on the bus REROUTE_TIMEOUT - 1
  // cycles, so its cancel goes out REROUTE_TIMEOUT cycles after it. The wait
  // stops while expire_q is set, which keeps it below the timeout without a
  // saturation test, and goes on if the timeout is raised. An entry that has
  // not requested counts only the cycles in a row that the slot rule holds
  // it back.
  logic [TIMEOUT_BITS-1:0] expire_at;
  logic                    timeout_on;
  logic                    timeout_one;

  assign expire_at = (reroute_timeout > TIMEOUT_BITS'(2)) ? reroute_timeout - TIMEOUT_BITS'(2) : '0;
  assign timeout_on = reroute_timeout != '0;
  assign timeout_one = reroute_timeout == TIMEOUT_BITS'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= '0;
      expire_q <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        wait_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (req_win[e] || enter_hit[e] || (!requested_q[e] && !blocked[e])) begin
          wait_q[e]   <= '0;
          expire_q[e] <= timeout_one;
        end else begin
          if (!expire_q[e]) begin
            wait_q[e] <= wait_plus_one(wait_q[e]);
          end
          expire_q[e] <= timeout_on && at_least(wait_q[e], expire_at);
        end

        if (enter_hit[e] || grant_hit[e] || deny_hit[e]) begin
          cancel_q[e] <= 1'b0;
        end else if (cancel_win[e]) begin
          cancel_q[e] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Moves
  // --------------------------------------------------------------------------
  // A denied packet waits in moving_q until its alternate has been read, one
  // packet per cycle, in round-robin order from the entry read last. The
  // route and the target count are written together in the cycle the RAM
  // word arrives. A packet that the slot rule held back for REROUTE_TIMEOUT
  // cycles moves the same way without a request, because four requests that
  // are never denied can fill its slot.
  logic       [TAG_BITS-1:0] read_entry;
  logic       [TAG_BITS-1:0] last_read_q;
  logic                      alt_valid_q;
  logic       [TAG_BITS-1:0] alt_entry_q;
  logic                      move_nonmin_q;
  logic                      move_revised_q;
  entry_vec_t                read_wait;
  entry_vec_t                read_after;

  // An entry above the last one read goes first, else the lowest waiting one.
  always_comb begin
    move_hit   = alt_valid_q ? (NUM_ENTRIES'(1) << alt_entry_q) : '0;
    read_wait  = moving_q & ~move_hit;
    read_entry = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      read_after[e] = read_wait[e] && (TAG_BITS'(e) > last_read_q);
    end
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (read_wait[e]) begin
        read_entry = TAG_BITS'(e);
      end
    end
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (read_after[e]) begin
        read_entry = TAG_BITS'(e);
      end
    end
    alt_read_valid = read_wait != '0;
  end

  assign alt_read_slot = slot_q[read_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moving_q       <= '0;
      last_read_q    <= TAG_BITS'(NUM_ENTRIES - 1);
      alt_valid_q    <= 1'b0;
      alt_entry_q    <= '0;
      move_nonmin_q  <= 1'b0;
      move_revised_q <= 1'b0;
    end else begin
      moving_q       <= (moving_q & ~move_hit) | deny_hit | local_move;
      alt_valid_q    <= alt_read_valid;
      alt_entry_q    <= read_entry;
      move_nonmin_q  <= alt_valid_q;
      move_revised_q <= alt_valid_q && alt_route.alt_revised && !route_q[alt_entry_q].revised;
      if (alt_read_valid) begin
        last_read_q <= read_entry;
      end
    end
  end

  assign move_nonmin  = move_nonmin_q;
  assign move_revised = move_revised_q;

  // ordered packets granted, by bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        order_granted[b][e] = grant_hit[e] && route_q[e].ordered && (route_q[e].bank == 1'(b));
      end
    end
  end

endmodule
