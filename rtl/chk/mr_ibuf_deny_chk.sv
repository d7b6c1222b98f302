// ============================================================================
// mr_ibuf_deny_chk.sv : cancel, denial and move checks of the window
// ============================================================================

module mr_ibuf_deny_chk
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K
) (
    input logic clk,
    input logic rst_n,

    // intake
    input logic                 wr_valid,
    input logic                 wr_head,
    input logic [HEAD_BITS-1:0] wr_head_bits,
    input logic [SLOT_BITS-1:0] alloc_slot,

    // window
    input logic      [NUM_ENTRIES-1:0] entry_valid,
    input logic      [NUM_ENTRIES-1:0] entry_routed,
    input logic      [NUM_ENTRIES-1:0] entry_requested,
    input logic      [NUM_ENTRIES-1:0] entry_granted,
    input logic      [NUM_ENTRIES-1:0] entry_cancel,
    input logic      [NUM_ENTRIES-1:0] entry_moving,
    input logic      [  SLOT_BITS-1:0] entry_slot     [NUM_ENTRIES],
    input mr_route_t                   entry_route    [NUM_ENTRIES],
    input logic      [NUM_ENTRIES-1:0] grant_hit,
    input logic      [NUM_ENTRIES-1:0] deny_hit,
    input logic      [NUM_ENTRIES-1:0] leave,

    // alternate reads
    input logic                   read_valid,
    input logic [   TAG_BITS-1:0] read_entry,
    input logic [NUM_ENTRIES-1:0] move_hit,

    // request in its issue cycle
    input logic                issue_valid,
    input logic [TAG_BITS-1:0] issue_tag,

    // request bus
    input logic                    req_valid,
    input logic                    req_cancel,
    input logic                    req_has_alt,
    input logic [    TAG_BITS-1:0] req_tag,
    input logic [TIMEOUT_BITS-1:0] reroute_timeout
);

  // --------------------------------------------------------------------------
  // Ordered bit of every stored head
  // --------------------------------------------------------------------------
  logic     [IBUF_FLITS-1:0] ordered_q;
  /* verilator lint_off UNUSEDSIGNAL */
  mr_head_t                  head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = mr_head_t'(wr_head_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ordered_q <= '0;
    end else if (wr_valid && wr_head) begin
      ordered_q[alloc_slot] <= head.ordered;
    end
  end

  // --------------------------------------------------------------------------
  // Request ages on the bus and requests owed after a denial
  // --------------------------------------------------------------------------
  // The timeout that decided a cancel is the one of three cycles before it.
  logic [TIMEOUT_BITS-1:0] timeout_q[          3];
  logic [            31:0] on_bus_q [NUM_ENTRIES];
  logic [ NUM_ENTRIES-1:0] redo_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q[0] <= '0;
      timeout_q[1] <= '0;
      timeout_q[2] <= '0;
      redo_q       <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        on_bus_q[e] <= '0;
      end
    end else begin
      timeout_q[0] <= reroute_timeout;
      timeout_q[1] <= timeout_q[0];
      timeout_q[2] <= timeout_q[1];
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (req_valid && !req_cancel && (req_tag == TAG_BITS'(e))) begin
          on_bus_q[e] <= 32'd1;
          redo_q[e]   <= 1'b0;
        end else if (on_bus_q[e] != '1) begin
          on_bus_q[e] <= on_bus_q[e] + 32'd1;
        end
        if (deny_hit[e]) begin
          redo_q[e] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Denials
  // --------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    a_deny_cancelled :
    assert property (@(posedge clk) disable iff (!rst_n)
        deny_hit[e] |-> entry_valid[e] && entry_requested[e] && !entry_granted[e] && entry_cancel[e])
    else $error("%m: denial of entry %0d without its cancel", e);

    a_deny_and_grant :
    assert property (@(posedge clk) disable iff (!rst_n) !(deny_hit[e] && grant_hit[e]))
    else $error("%m: entry %0d granted and denied", e);

    a_deny_has_alt :
    assert property (@(posedge clk) disable iff (!rst_n) deny_hit[e] |-> entry_route[e].has_alt)
    else $error("%m: denial of entry %0d, which has no alternate", e);

    a_deny_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) deny_hit[e] |-> !ordered_q[entry_slot[e]])
    else $error("%m: denial of ordered packet in entry %0d", e);

    a_denied_requested_again :
    assert property (@(posedge clk) disable iff (!rst_n)
        redo_q[e] |-> !grant_hit[e] && !leave[e] && !deny_hit[e])
    else $error("%m: denied entry %0d granted or gone before it requested again", e);
  end

  a_cancel_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_cancel |->
      (timeout_q[2] != '0) && (on_bus_q[req_tag] >= 32'(timeout_q[2])) && req_has_alt)
  else $error("%m: cancel of tag %0d after %0d cycles", req_tag, on_bus_q[req_tag]);

  // --------------------------------------------------------------------------
  // Moves without a request
  // --------------------------------------------------------------------------
  // A packet with an alternate that has not requested while four other
  // requests of its target are pending, the one in its issue cycle
  // included, is held back. It must move once it
  // has been held back REROUTE_TIMEOUT cycles in a row, and not before. A run
  // in which the timeout changed is not checked.
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] held;
  logic [NUM_ENTRIES-1:0] move_ok;
  logic [NUM_ENTRIES-1:0] run_changed;
  logic [           31:0] held_run_q    [NUM_ENTRIES];
  logic [NUM_ENTRIES-1:0] run_changed_q;
  logic [NUM_ENTRIES-1:0] move_ok_q;
  logic [NUM_ENTRIES-1:0] moving_prev_q;
  logic [NUM_ENTRIES-1:0] deny_prev_q;

  always_comb begin
    pending = entry_valid & entry_requested & ~entry_granted;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      int same;
      same = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((j != e) && (pending[j] || (issue_valid && (issue_tag == TAG_BITS'(j))))
            && (entry_route[j].out_port == entry_route[e].out_port)
            && (entry_route[j].out_vc == entry_route[e].out_vc)) begin
          same++;
        end
      end
      held[e] = entry_valid[e] && entry_routed[e] && !entry_requested[e] && !entry_moving[e]
                && !(issue_valid && (issue_tag == TAG_BITS'(e)))
                && (entry_route[e].drop == DROP_NONE) && entry_route[e].has_alt
                && (same >= REQ_SLOT_DEPTH);
      run_changed[e] = run_changed_q[e] || (reroute_timeout != timeout_q[0]);
      move_ok[e] = held[e] && (timeout_q[0] != '0)
                   && (run_changed[e] || (held_run_q[e] + 32'd1 >= 32'(reroute_timeout)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_changed_q <= '0;
      move_ok_q     <= '0;
      moving_prev_q <= '0;
      deny_prev_q   <= '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        held_run_q[e] <= '0;
      end
    end else begin
      move_ok_q     <= move_ok;
      moving_prev_q <= entry_moving;
      deny_prev_q   <= deny_hit;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (held[e]) begin
          if (held_run_q[e] != '1) begin
            held_run_q[e] <= held_run_q[e] + 32'd1;
          end
          run_changed_q[e] <= run_changed[e];
        end else begin
          held_run_q[e]    <= '0;
          run_changed_q[e] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_held
    a_held_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[e] && (reroute_timeout != '0) && !run_changed[e]
        |-> held_run_q[e] < 32'(reroute_timeout))
    else $error("%m: entry %0d held back %0d cycles without a move", e, held_run_q[e]);

    a_move_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_moving[e] && !moving_prev_q[e] && !deny_prev_q[e] |-> move_ok_q[e])
    else $error("%m: entry %0d moved without a denial before its timeout", e);
  end

  // --------------------------------------------------------------------------
  // Alternate reads
  // --------------------------------------------------------------------------
  // A move waits from its first cycle in moving_q until its alternate is
  // read. Reads go round-robin from the entry read last, so no wait lasts
  // more than NUM_ENTRIES cycles. The tag distances wrap at NUM_ENTRIES,
  // which is 2^TAG_BITS.
  logic [NUM_ENTRIES-1:0] read_waiting;
  logic [NUM_ENTRIES-1:0] read_hit;
  logic [NUM_ENTRIES-1:0] read_passed;
  logic [   TAG_BITS-1:0] read_last_q;
  logic [           31:0] read_run_q   [NUM_ENTRIES];

  always_comb begin
    read_waiting = entry_moving & ~move_hit;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      read_hit[e] = read_valid && (read_entry == TAG_BITS'(e));
      read_passed[e] = read_valid && read_waiting[e]
                       && (TAG_BITS'(TAG_BITS'(e) - read_last_q - 1'b1)
                           < TAG_BITS'(read_entry - read_last_q - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_last_q <= TAG_BITS'(NUM_ENTRIES - 1);
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        read_run_q[e] <= '0;
      end
    end else begin
      if (read_valid) begin
        read_last_q <= read_entry;
      end
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (read_waiting[e] && !read_hit[e]) begin
          read_run_q[e] <= read_run_q[e] + 32'd1;
        end else begin
          read_run_q[e] <= '0;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_read
    a_move_read_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_waiting[e] && !read_hit[e] |-> read_run_q[e] < 32'(NUM_ENTRIES - 1))
    else $error("%m: entry %0d not read in the %0d cycles of its wait", e, read_run_q[e] + 1);
  end

  a_move_read_made :
  assert property (@(posedge clk) disable iff (!rst_n) (read_waiting != '0) |-> read_valid)
  else $error("%m: moves wait and no alternate is read");

  a_move_read_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_waiting[read_entry])
  else $error("%m: alternate read of entry %0d, which waits for none", read_entry);

  a_move_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_passed == '0)
  else
    $error("%m: read of entry %0d passes over a waiting entry after %0d", read_entry, read_last_q);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_local_move :
  cover property (@(posedge clk) disable iff (!rst_n)
      (entry_moving & ~moving_prev_q & ~deny_prev_q) != '0);

  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && req_cancel);

  c_deny_move :
  cover property (@(posedge clk) disable iff (!rst_n) deny_hit != '0);

  c_move_read_above_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_valid && ((read_waiting & ((NUM_ENTRIES'(1) << read_entry) - 1'b1)) != '0));

endmodule

bind mr_ibuf mr_ibuf_deny_chk u_deny_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_valid       (wr.wr_valid),
    .wr_head        (wr.wr_head),
    .wr_head_bits   (wr.wr_data[mr_pkg::HEAD_BITS-1:0]),
    .alloc_slot     (u_store.alloc_slot),
    .entry_valid    (entry_valid),
    .entry_routed   (u_window.u_ctrl.routed_q),
    .entry_requested(u_window.u_ctrl.requested_q),
    .entry_granted  (u_window.u_ctrl.granted_q),
    .entry_cancel   (u_window.u_ctrl.cancel_q),
    .entry_moving   (u_window.u_ctrl.moving_q),
    .entry_slot     (u_window.u_entry.slot_q),
    .entry_route    (u_window.u_entry.route_q),
    .grant_hit      (u_window.u_ctrl.grant_hit),
    .deny_hit       (u_window.u_ctrl.deny_hit),
    .leave          (u_window.u_ctrl.leave),
    .read_valid     (u_window.alt_read_valid),
    .read_entry     (u_window.read_entry),
    .move_hit       (u_window.move_hit),
    .issue_valid    (u_window.u_pick.win_valid_q && !u_window.u_pick.win_cancel_q),
    .issue_tag      (u_window.u_pick.win_tag_q),
    .req_valid      (req_valid),
    .req_cancel     (req.cancel),
    .req_has_alt    (req.has_alt),
    .req_tag        (req.tag),
    .reroute_timeout(cfg.reroute_timeout)
);
