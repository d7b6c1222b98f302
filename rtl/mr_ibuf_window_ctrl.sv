// ============================================================================
// mr_ibuf_window_ctrl.sv : entry flags, requests, grants, waits and moves
// ============================================================================

module mr_ibuf_window_ctrl
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_PAIRS   = WINDOW_K * (WINDOW_K - 1) / 2,
    localparam int TARGET_BITS = PORT_BITS + VC_BITS
) (
    input logic clk,
    input logic rst_n,

    // window entry write
    input logic                enter_valid,
    input logic [TAG_BITS-1:0] enter_entry,
    input logic                enter_routed,

    // new targets
    input logic [NUM_ENTRIES-1:0] route_hit,
    input logic [TARGET_BITS-1:0] result_target,
    input logic [TARGET_BITS-1:0] desc_target,

    // entry fields
    input logic [NUM_ENTRIES-1:0][TILE_BITS-1:0] entry_col,
    input logic [NUM_ENTRIES-1:0]                entry_drop,
    input logic [NUM_ENTRIES-1:0]                entry_has_alt,
    input logic [NUM_ENTRIES-1:0]                entry_ordered,
    input logic [NUM_ENTRIES-1:0]                entry_bank,

    // entry flags
    output logic [NUM_ENTRIES-1:0] entry_valid,
    output logic [NUM_ENTRIES-1:0] entry_routed,
    output logic [NUM_ENTRIES-1:0] entry_requested,
    output logic [NUM_ENTRIES-1:0] entry_granted,

    // target counts
    input logic [NUM_ENTRIES-1:0] slot_ok,
    input logic [NUM_ENTRIES-1:0] held,
    input logic [NUM_ENTRIES-1:0] promote,
    input logic [NUM_ENTRIES-1:0] desc_same,
    input logic [NUM_ENTRIES-1:0] result_same,

    // request and cancel candidates
    output logic [NUM_ENTRIES-1:0]                req_cand,
    output logic [NUM_ENTRIES-1:0]                cancel_cand,
    output logic [    NUM_VCS-1:0][NUM_PAIRS-1:0] entry_older,
    output logic [NUM_ENTRIES-1:0][ AGE_BITS-1:0] entry_age,

    // chosen request or cancel and its fields
    input logic                      win_valid,
    input logic                      win_cancel,
    input logic      [ TAG_BITS-1:0] win_tag,
    input logic      [PORT_BITS-1:0] req_port,
    input logic      [  VC_BITS-1:0] req_out_vc,
    input logic      [ LEN_BITS-1:0] req_length,
    input logic                      req_has_alt,
    input mr_order_t                 req_order,

    // request bus
    output logic    req_valid,
    output mr_req_t req,

    // grants, per tile column
    input logic    gnt_valid[TILE_DIM],
    input mr_gnt_t gnt      [TILE_DIM],

    // dispatch choice
    output logic [NUM_ENTRIES-1:0] drop_cand,
    output logic [NUM_ENTRIES-1:0] granted_live,
    output logic [NUM_ENTRIES-1:0] granted_new,
    input  logic                   choice_valid,
    input  logic [   TAG_BITS-1:0] choice_tag,
    input  logic                   queue_space,
    output logic                   sel_pool,
    output logic                   sel_epoch,
    output logic [   AGE_BITS-1:0] sel_age,
    output logic                   sel_down,

    // denial
    input  logic [TIMEOUT_BITS-1:0] reroute_timeout,
    output logic [ NUM_ENTRIES-1:0] move_hit,
    input  logic                    move_revises,
    output logic                    alt_read_valid,
    output logic [    TAG_BITS-1:0] read_entry,
    output logic                    move_nonmin,
    output logic                    move_revised,

    // ordered packets across a bank swap
    input  logic [  NUM_VCS-1:0][  NUM_BANKS-1:0] order_hold,
    output logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] order_granted
);

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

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

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  entry_vec_t                                   valid_q;
  entry_vec_t                                   routed_q;
  entry_vec_t                                   requested_q;
  entry_vec_t                                   granted_q;
  entry_vec_t                                   gnt_pool_q;
  entry_vec_t                                   gnt_epoch_q;
  entry_vec_t                                   gnt_drop_q;
  entry_vec_t                                   cancel_q;
  entry_vec_t                                   expire_q;
  logic       [    AGE_BITS-1:0]                age_q       [NUM_ENTRIES];
  logic       [TIMEOUT_BITS-1:0]                wait_q      [NUM_ENTRIES];
  logic       [     NUM_VCS-1:0][NUM_PAIRS-1:0] older_q;

  entry_vec_t                                   enter_hit;
  entry_vec_t                                   grant_hit;
  entry_vec_t                                   deny_hit;
  entry_vec_t                                   leave;

  assign entry_valid     = valid_q;
  assign entry_routed    = routed_q;
  assign entry_requested = requested_q;
  assign entry_granted   = granted_q;
  assign entry_older     = older_q;

  always_comb begin
    enter_hit = onehot(enter_valid, enter_entry);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_age[e] = age_q[e];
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
      col = entry_col[e];
      hit = named[col][e];
      deny_hit[e]    = hit && gnt[col].deny;
      grant_hit[e]   = hit && !gnt[col].deny;
      grant_pool[e]  = gnt[col].pool;
      grant_epoch[e] = gnt[col].epoch;
      grant_drop[e]  = gnt[col].drop;
    end
  end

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
  entry_vec_t                              moving_q;
  entry_vec_t                              from_desc;
  entry_vec_t                              new_route;
  logic                                    result_desc;

  always_comb begin
    from_desc   = (enter_routed ? enter_hit : '0) | (move_hit & ~route_hit);
    new_route   = from_desc | route_hit;
    result_desc = result_target == desc_target;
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
  // Request and cancel candidates
  // --------------------------------------------------------------------------
  // The order rule compares the routes of one VC with each other only. A
  // packet that waits for its alternate has no valid target yet, so it holds
  // back every younger packet of its VC until it has moved. The entry in its
  // issue cycle counts as requested.
  entry_vec_t win_hit;
  entry_vec_t issue_hit;
  entry_vec_t unrequested;
  entry_vec_t order_ok;
  entry_vec_t blocked;
  entry_vec_t local_move;

  always_comb begin
    win_hit   = onehot(win_valid, win_tag);
    issue_hit = onehot(win_valid && !win_cancel, win_tag);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      unrequested[e] = valid_q[e] && routed_q[e] && !entry_drop[e] && !requested_q[e]
                       && !issue_hit[e];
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
      req_cand[e] = unrequested[e] && !moving_q[e] && order_ok[e]
                    && !(entry_ordered[e] && order_hold[e/WINDOW_K][entry_bank[e]]);
      cancel_cand[e] = valid_q[e] && requested_q[e] && !granted_q[e] && !cancel_q[e]
                       && entry_has_alt[e] && expire_q[e] && !win_hit[e];
      blocked[e] = unrequested[e] && !moving_q[e] && !slot_ok[e];
      local_move[e] = blocked[e] && entry_has_alt[e] && expire_q[e];
    end
  end

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------
  // A cancel whose entry was granted in the choice cycle or is granted now
  // is dropped, and the bus stays idle for the cycle.
  logic       cancel_drop;
  entry_vec_t cancel_issue;
  mr_req_t    req_d;

  always_comb begin
    cancel_drop    = win_cancel && (granted_q[win_tag] || grant_hit[win_tag]);
    cancel_issue   = (win_cancel && !cancel_drop) ? win_hit : '0;
    req_d.out_port = req_port;
    req_d.out_vc   = req_out_vc;
    req_d.length   = req_length;
    req_d.tag      = win_tag;
    req_d.has_alt  = req_has_alt;
    req_d.order    = req_order;
    req_d.cancel   = win_valid && win_cancel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req       <= '0;
    end else begin
      req_valid <= win_valid && !cancel_drop;
      req       <= req_d;
    end
  end

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  always_comb begin
    granted_live = valid_q & granted_q & ~gnt_drop_q;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      drop_cand[e] = valid_q[e] && ((routed_q[e] && entry_drop[e])
                                    || (granted_q[e] && gnt_drop_q[e]));
    end
  end

  // fields of the offered packet from its grant registers
  assign sel_pool  = gnt_pool_q[choice_tag];
  assign sel_epoch = gnt_epoch_q[choice_tag];
  assign sel_age   = age_q[choice_tag];
  assign sel_down  = granted_q[choice_tag] && gnt_drop_q[choice_tag];

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  entry_vec_t on_bus;

  always_comb begin
    leave       = onehot(choice_valid && queue_space, choice_tag);
    granted_new = grant_hit & ~grant_drop;
    on_bus      = onehot(req_valid && !req.cancel, req.tag);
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
      older_q     <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        age_q[e] <= '0;
      end
    end else begin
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
          age_q[e]       <= '0;
        end else begin
          if (route_hit[e]) begin
            routed_q[e] <= 1'b1;
          end

          if (issue_hit[e]) begin
            requested_q[e] <= 1'b1;
          end else if (deny_hit[e]) begin
            requested_q[e] <= 1'b0;
          end

          if (grant_hit[e]) begin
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
          if (issue_hit[e]) begin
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
  // A request starts its wait at 1 after its issue cycle, so expire_q is set
  // REROUTE_TIMEOUT - 1 cycles after the issue cycle and its cancel is on
  // the bus REROUTE_TIMEOUT cycles after the request. The wait stops while
  // expire_q is set, which keeps it below the timeout without a saturation
  // test, and goes on if the timeout is raised. An entry that has not
  // requested counts only the cycles in a row that the count rule holds it
  // back.
  logic [TIMEOUT_BITS-1:0] expire_at;
  logic                    timeout_on;
  logic                    timeout_one;
  logic                    timeout_short;

  assign expire_at = (reroute_timeout > TIMEOUT_BITS'(2)) ? reroute_timeout - TIMEOUT_BITS'(2) : '0;
  assign timeout_on = reroute_timeout != '0;
  assign timeout_one = reroute_timeout == TIMEOUT_BITS'(1);
  assign timeout_short = timeout_on && (reroute_timeout <= TIMEOUT_BITS'(2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= '0;
      expire_q <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        wait_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (issue_hit[e]) begin
          wait_q[e]   <= TIMEOUT_BITS'(1);
          expire_q[e] <= timeout_short;
        end else if (enter_hit[e] || (!requested_q[e] && !blocked[e])) begin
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
        end else if (cancel_issue[e]) begin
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

  // move_revises is already gated by the move, that is by alt_valid_q.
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
      move_revised_q <= move_revises;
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
        order_granted[b][e] = grant_hit[e] && entry_ordered[e] && (entry_bank[e] == 1'(b));
      end
    end
  end

endmodule
