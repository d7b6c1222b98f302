// ============================================================================
// mr_ibuf_window_chk.sv : target counts, ranks and grant lists
// ============================================================================

module mr_ibuf_window_chk
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic      [   NUM_ENTRIES-1:0] entry_valid,
    input logic      [   NUM_ENTRIES-1:0] entry_routed,
    input logic      [   NUM_ENTRIES-1:0] entry_requested,
    input logic      [   NUM_ENTRIES-1:0] entry_granted,
    input logic      [   NUM_ENTRIES-1:0] entry_gnt_drop,
    input logic      [   NUM_ENTRIES-1:0] entry_moving,
    input mr_route_t                      entry_route    [NUM_ENTRIES],
    input logic      [REQ_COUNT_BITS-1:0] entry_count    [NUM_ENTRIES],

    // requests and grants
    input logic                      req_valid,
    input logic                      req_cancel,
    input logic    [   TAG_BITS-1:0] req_tag,
    input logic    [NUM_ENTRIES-1:0] issue_hit,
    input logic    [NUM_ENTRIES-1:0] grant_hit,
    input logic                      win_valid,
    input logic                      win_cancel,
    input logic    [   TAG_BITS-1:0] win_tag,
    input logic                      gnt_valid [TILE_DIM],
    input mr_gnt_t                   gnt       [TILE_DIM],

    // window entry, moves and dispatch
    input logic                   enter_valid,
    input logic                   enter_routed,
    input logic [   TAG_BITS-1:0] enter_entry,
    input logic [NUM_ENTRIES-1:0] move_hit,
    input logic                   sel_push,
    input logic                   choice_valid,
    input logic                   choice_drop,
    input logic [   TAG_BITS-1:0] choice_tag,
    input logic [NUM_ENTRIES-1:0] entry_cancel
);

  logic [PORT_BITS-1:0] port[NUM_ENTRIES];
  logic [  VC_BITS-1:0] vc  [NUM_ENTRIES];

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      port[e] = entry_route[e].out_port;
      vc[e]   = entry_route[e].out_vc;
    end
  end

  // --------------------------------------------------------------------------
  // Request and grant order
  // --------------------------------------------------------------------------
  // Requests leave one per cycle and packets enter one per cycle, so the
  // issue cycle or the cycle of entry orders them.
  longint cycle;
  longint req_at  [NUM_ENTRIES];
  longint enter_at[NUM_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        req_at[e]   <= 0;
        enter_at[e] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (issue_hit[e]) begin
          req_at[e] <= cycle;
        end
        if (enter_valid && (enter_entry == TAG_BITS'(e))) begin
          enter_at[e] <= cycle;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counts and ranks
  // --------------------------------------------------------------------------
  // An entry that has not requested counts the pending requests of its
  // target, the one on the bus included. A pending entry holds the number
  // of pending requests of its target that went out before it.
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] count_ok;
  logic [NUM_ENTRIES-1:0] rank_ok;

  always_comb begin
    pending = entry_valid & entry_requested & ~entry_granted;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      int count;
      int rank;
      count = 0;
      rank  = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((j != e) && pending[j] && (port[j] == port[e]) && (vc[j] == vc[e])) begin
          count++;
          if (req_at[j] < req_at[e]) begin
            rank++;
          end
        end
      end
      count_ok[e] = !(entry_valid[e] && entry_routed[e] && !entry_requested[e]
                      && !entry_moving[e] && (entry_route[e].drop == DROP_NONE))
                    || (32'(entry_count[e]) == count);
      rank_ok[e] = !pending[e] || (32'(entry_count[e]) == rank);
    end
  end

  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok == '1)
  else $error("%m: target count wrong for entries %b", ~count_ok);

  a_rank_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ok == '1)
  else $error("%m: rank wrong for entries %b", ~rank_ok);

  // The count and pair compares of an entering route and of a move are
  // shared, because both read the one port of the descriptor RAM.
  a_one_desc_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(enter_valid && enter_routed && (move_hit != '0)))
  else $error("%m: routed packet entered in the cycle of a move");

  a_moving_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_hit & entry_moving) == '0)
  else $error("%m: request before the move to the alternate");

  // --------------------------------------------------------------------------
  // Registered choice
  // --------------------------------------------------------------------------
  // A request is issued only while fewer than REQ_SLOT_DEPTH other requests
  // of its target are pending, so the tile slot cannot overflow.
  int issue_pending;

  always_comb begin
    issue_pending = 0;
    for (int j = 0; j < NUM_ENTRIES; j++) begin
      if (pending[j] && (TAG_BITS'(j) != win_tag) && (port[j] == port[win_tag])
          && (vc[j] == vc[win_tag])) begin
        issue_pending++;
      end
    end
  end

  a_win_not_moving :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> !entry_moving[win_tag])
  else $error("%m: entry %0d in win_q waits for its alternate", win_tag);

  // A cancel winner is always a winner, so the cancel bit never stands alone.
  a_win_cancel_valid :
  assert property (@(posedge clk) disable iff (!rst_n) win_cancel |-> win_valid)
  else $error("%m: cancel bit of win_q set without a winner");

  a_issue_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid && !win_cancel |-> issue_pending < REQ_SLOT_DEPTH)
  else
    $error(
        "%m: request of entry %0d issued with %0d pending for its target", win_tag, issue_pending
    );

  // A cancel in win_q goes on the bus exactly when its entry was granted
  // neither in the choice cycle nor in the issue cycle.
  logic                cancel_seen_q;
  logic                cancel_keep_q;
  logic [TAG_BITS-1:0] cancel_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_seen_q <= 1'b0;
      cancel_keep_q <= 1'b0;
      cancel_tag_q  <= '0;
    end else begin
      cancel_seen_q <= win_valid && win_cancel;
      cancel_keep_q <= !(entry_granted[win_tag] || grant_hit[win_tag]);
      cancel_tag_q  <= win_tag;
    end
  end

  a_cancel_dropped_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_seen_q |-> (req_valid == cancel_keep_q) && (entry_cancel[cancel_tag_q] == cancel_keep_q))
  else $error("%m: cancel of entry %0d dropped or kept against its grant", cancel_tag_q);

  a_choice_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      choice_valid |-> entry_valid[choice_tag] && (entry_granted[choice_tag]
      || (choice_drop && entry_routed[choice_tag] && (entry_route[choice_tag].drop != DROP_NONE))))
  else $error("%m: choice_q names entry %0d, which is neither granted nor dropped", choice_tag);

  // Drop mark only with a grant
  a_drop_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_gnt_drop & ~entry_granted) == '0)
  else $error("%m: drop mark on entries without a grant %b", entry_gnt_drop & ~entry_granted);

  for (genvar c = 0; c < TILE_DIM; c++) begin : g_col
    a_answer_column :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_valid[c] |-> (port_col(
        port[gnt[c].tag0]
    ) == TILE_BITS'(c)) && (!gnt[c].two || (port_col(
        port[gnt[c].tag1]
    ) == TILE_BITS'(c))))
    else $error("%m: column %0d answers a tag of another column", c);

    a_two_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt_valid[c] && gnt[c].two |->
        (port[gnt[c].tag0] == port[gnt[c].tag1]) && (vc[gnt[c].tag0] == vc[gnt[c].tag1])
        && (entry_count[gnt[c].tag1] == entry_count[gnt[c].tag0] + 1'b1))
    else $error("%m: two-tag message of column %0d without consecutive ranks", c);
  end

  // --------------------------------------------------------------------------
  // Dispatch order
  // --------------------------------------------------------------------------
  // A packet sent on the row bus is granted, and no granted packet of its
  // input VC for the same row buffer entered before it.
  logic [NUM_ENTRIES-1:0] live;
  logic                   send_first;

  always_comb begin
    live       = entry_valid & entry_granted & ~entry_gnt_drop;
    send_first = 1'b1;
    for (int p = 0; p < WINDOW_K; p++) begin
      logic [TAG_BITS-1:0] j;
      j = {choice_tag[TAG_BITS-1-:VC_BITS], WIN_BITS'(p)};
      if (live[j] && (j != choice_tag) && (enter_at[j] < enter_at[choice_tag])
          && (vc[j][VC_BITS-1] == vc[choice_tag][VC_BITS-1])
          && (port_col(
              port[j]
          ) == port_col(
              port[choice_tag]
          ))) begin
        send_first = 1'b0;
      end
    end
  end

  a_send_granted :
  assert property (@(posedge clk) disable iff (!rst_n) sel_push && !choice_drop |-> live[choice_tag])
  else $error("%m: entry %0d sent without a live grant", choice_tag);

  a_send_vc_order :
  assert property (@(posedge clk) disable iff (!rst_n) sel_push && !choice_drop |-> send_first)
  else
    $error(
        "%m: entry %0d sent ahead of an older granted packet of its VC and row buffer", choice_tag
    );

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_two_vcs_granted :
  cover property (@(posedge clk) disable iff (!rst_n)
      (live[WINDOW_K-1:0] != '0) && (live[2*WINDOW_K-1:WINDOW_K] != '0));

  c_rank_three :
  cover property (@(posedge clk) disable iff (!rst_n)
      pending != '0 && entry_count[req_tag] == REQ_COUNT_BITS'(3) && req_valid && !req_cancel);

endmodule

bind mr_ibuf_window mr_ibuf_window_chk u_window_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry_valid    (u_ctrl.valid_q),
    .entry_routed   (u_ctrl.routed_q),
    .entry_requested(u_ctrl.requested_q),
    .entry_granted  (u_ctrl.granted_q),
    .entry_gnt_drop (u_ctrl.gnt_drop_q),
    .entry_moving   (u_ctrl.moving_q),
    .entry_route    (u_entry.route_q),
    .entry_count    (u_count.count_q),
    .req_valid      (req_valid),
    .req_cancel     (req.cancel),
    .req_tag        (req.tag),
    .issue_hit      (u_ctrl.issue_hit),
    .grant_hit      (u_ctrl.grant_hit),
    .win_valid      (u_pick.win_valid_q),
    .win_cancel     (u_pick.win_cancel_q),
    .win_tag        (u_pick.win_tag_q),
    .gnt_valid      (gnt_valid),
    .gnt            (gnt),
    .enter_valid    (enter_valid),
    .enter_routed   (enter_routed),
    .enter_entry    (enter_entry),
    .move_hit       (move_hit),
    .sel_push       (sel_push),
    .choice_valid   (u_send.choice_valid_q),
    .choice_drop    (u_send.choice_drop_q),
    .choice_tag     (u_send.choice_tag_q),
    .entry_cancel   (u_ctrl.cancel_q)
);
