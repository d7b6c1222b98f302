// ============================================================================
// mr_ibuf_chk.sv : assertions for mr_ibuf
// ============================================================================

module mr_ibuf_chk
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_BUFS    = NUM_CLASSES * TILE_DIM,
    localparam int NUM_RAMS    = 6,
    localparam int FILL_BITS   = SLOT_BITS + 1,
    localparam int NUM_PAIRS   = WINDOW_K * (WINDOW_K - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // intake
    input logic               wr_valid,
    input logic [VC_BITS-1:0] wr_vc,
    input logic               wr_head,
    input logic               wr_tail,
    input logic               trunc_valid,
    input logic [VC_BITS-1:0] trunc_vc,
    input logic               free_valid,

    // store
    input logic [SLOT_BITS-1:0] alloc_slot,
    input logic                 release_valid,
    input logic [SLOT_BITS-1:0] release_slot,
    input logic                 push_valid,
    input logic [SLOT_BITS-1:0] push_slot,

    // free list
    input logic [FILL_BITS-1:0] fill,
    input logic [FILL_BITS-1:0] list_ram_count,
    input logic [          1:0] list_stage_count,
    input logic                 list_land,

    // link lookup
    input logic                 open_valid,
    input logic [SLOT_BITS-1:0] open_slot,
    input logic                 w1_valid,
    input logic [SLOT_BITS-1:0] w1_slot,
    input logic                 look_valid,
    input logic [SLOT_BITS-1:0] look_slot,
    input logic                 link_from_ram,
    input logic                 link_used,
    input logic [SLOT_BITS-1:0] held_slot,

    // RAM ports, where the lookup above does not give them
    input logic                 flit_rd_en,
    input logic                 side_rd_en,
    input logic                 link_wr_en,
    input logic [SLOT_BITS-1:0] link_wr_addr,
    input logic                 link_rd_en,
    input logic                 list_wr_en,
    input logic [SLOT_BITS-1:0] list_wr_addr,
    input logic                 list_rd_en,
    input logic [SLOT_BITS-1:0] list_rd_addr,
    input logic                 desc_wr_en,
    input logic [SLOT_BITS-1:0] desc_wr_addr,
    input logic                 desc_rd_en,
    input logic [SLOT_BITS-1:0] desc_rd_addr,
    input logic                 wait_wr_en,
    input logic [SLOT_BITS-1:0] wait_wr_addr,
    input logic                 wait_rd_en,
    input logic [SLOT_BITS-1:0] wait_rd_addr,

    // window fill
    input logic                 fill_valid,
    input logic [SLOT_BITS-1:0] fill_slot,
    input logic [SLOT_BITS-1:0] result_slot,

    // route results
    input logic               rtres_valid,
    input logic [VC_BITS-1:0] rtres_vc,

    // window
    input logic      [NUM_ENTRIES-1:0]                entry_valid,
    input logic      [NUM_ENTRIES-1:0]                entry_routed,
    input logic      [NUM_ENTRIES-1:0]                entry_requested,
    input logic      [NUM_ENTRIES-1:0]                entry_granted,
    input logic      [NUM_ENTRIES-1:0]                route_hit,
    input logic      [    NUM_VCS-1:0][NUM_PAIRS-1:0] entry_older,
    input mr_route_t                                  entry_route    [NUM_ENTRIES],
    input logic      [   AGE_BITS-1:0]                entry_age      [NUM_ENTRIES],
    input logic      [  ROOM_BITS-1:0]                room           [   NUM_BUFS],

    // read engine
    input logic [FLITS_BITS-1:0] engine_remain,
    input logic                  engine_link,
    input logic                  engine_drop,
    input logic                  engine_idle,
    input logic                  queue_empty,
    input logic                  fast_valid,
    input logic                  sel_push,
    input logic                  start_sel,

    // row interface
    input logic                      req_valid,
    input logic    [  PORT_BITS-1:0] req_out_port,
    input logic    [    VC_BITS-1:0] req_out_vc,
    input logic    [   TAG_BITS-1:0] req_tag,
    input logic                      req_cancel,
    input logic                      gnt_valid   [TILE_DIM],
    input mr_gnt_t                   gnt         [TILE_DIM],
    input logic    [NUM_CLASSES-1:0] room_ret    [TILE_DIM],
    input logic                      flit_valid,
    input logic                      flit_head,
    input logic                      flit_tail,
    input logic    [    VC_BITS-1:0] flit_vc,
    input logic    [  TILE_BITS-1:0] flit_col
);

  // place a of a VC entered the window before place b
  function automatic logic place_before(input logic [NUM_PAIRS-1:0] pairs, input int a,
                                        input int b);
    int low;
    int high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return (a < b) ? pairs[low*(2*WINDOW_K-low-1)/2+(high-low-1)]
        : !pairs[low*(2*WINDOW_K-low-1)/2+(high-low-1)];
  endfunction

  // --------------------------------------------------------------------------
  // Slot ownership shadow
  // --------------------------------------------------------------------------
  logic        [IBUF_FLITS-1:0] allocated;
  int unsigned                  used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      used      <= 0;
    end else begin
      if (wr_valid) begin
        allocated[alloc_slot] <= 1'b1;
      end
      if (release_valid) begin
        allocated[release_slot] <= 1'b0;
      end
      used <= used + 32'(wr_valid) - 32'(release_valid);
    end
  end

  a_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> used < IBUF_FLITS)
  else $error("%m: write into a full buffer (free list popped empty)");

  a_release_not_all_free :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> used > 0)
  else $error("%m: free list pushed while full");

  a_alloc_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !allocated[alloc_slot])
  else $error("%m: slot %0d allocated twice", alloc_slot);

  a_release_is_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> allocated[release_slot])
  else $error("%m: released slot %0d was not allocated", release_slot);

  a_read_is_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) flit_rd_en |-> allocated[look_slot])
  else $error("%m: read of free slot %0d", look_slot);

  // RAMs of the flit, sideband, link, free list, descriptor and wait words.
  // The macros return undefined data for a read of the address written in
  // the same cycle, while the RAM model returns the old word, so only this
  // check shows it.
  logic [NUM_RAMS-1:0]                ram_wr_en;
  logic [NUM_RAMS-1:0][SLOT_BITS-1:0] ram_wr_addr;
  logic [NUM_RAMS-1:0]                ram_rd_en;
  logic [NUM_RAMS-1:0][SLOT_BITS-1:0] ram_rd_addr;

  assign ram_wr_en = {wait_wr_en, desc_wr_en, list_wr_en, link_wr_en, wr_valid, wr_valid};
  assign ram_wr_addr = {
    wait_wr_addr, desc_wr_addr, list_wr_addr, link_wr_addr, alloc_slot, alloc_slot
  };
  assign ram_rd_en = {wait_rd_en, desc_rd_en, list_rd_en, link_rd_en, side_rd_en, flit_rd_en};
  assign ram_rd_addr = {wait_rd_addr, desc_rd_addr, list_rd_addr, look_slot, look_slot, look_slot};

  for (genvar r = 0; r < NUM_RAMS; r++) begin : gen_ram
    a_read_not_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ram_rd_en[r] && ram_wr_en[r] && (ram_rd_addr[r] == ram_wr_addr[r])))
    else $error("%m: RAM %0d address %0d read in the cycle it is written", r, ram_rd_addr[r]);
  end

  a_free_follows_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |=> free_valid)
  else $error("%m: release without free_valid");

  // --------------------------------------------------------------------------
  // Free list shadow
  // --------------------------------------------------------------------------
  // Every slot is in exactly one place: not yet handed out by the fill
  // counter, allocated, on its way from release to the list, or listed. The
  // listed count must match what the list holds.
  logic        [IBUF_FLITS-1:0] listed;
  logic                         filling;
  logic                         pop;
  logic                         one_place;
  int unsigned                  listed_count;

  assign filling = !fill[SLOT_BITS];
  assign pop     = wr_valid && !filling;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
    end else begin
      if (push_valid) begin
        listed[push_slot] <= 1'b1;
      end
      if (pop) begin
        listed[alloc_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    one_place    = 1'b1;
    listed_count = 0;
    for (int s = 0; s < IBUF_FLITS; s++) begin
      int places;
      places = int'(FILL_BITS'(s) >= fill) + int'(allocated[s]) + int'(listed[s])
               + int'(push_valid && (push_slot == SLOT_BITS'(s)));
      if (places != 1) one_place = 1'b0;
      listed_count = listed_count + 32'(listed[s]);
    end
  end

  a_slot_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) one_place)
  else $error("%m: a slot is lost or in two places");

  a_list_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      listed_count == 32'(list_ram_count) + 32'(list_stage_count) + 32'(list_land))
  else
    $error(
        "%m: free list holds %0d slots, %0d were returned",
        32'(list_ram_count) + 32'(list_stage_count) + 32'(list_land),
        listed_count
    );

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && filling |-> FILL_BITS'(alloc_slot) == fill)
  else $error("%m: fill counter handed out slot %0d", alloc_slot);

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> listed[alloc_slot] && (list_stage_count != '0))
  else $error("%m: free list gave slot %0d, which was not returned", alloc_slot);

  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !listed[push_slot])
  else $error("%m: slot %0d returned twice", push_slot);

  // --------------------------------------------------------------------------
  // Link words
  // --------------------------------------------------------------------------
  // A link word that the read engine takes from the RAM was written after
  // the slot was last allocated.
  logic [IBUF_FLITS-1:0] link_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_written <= '0;
    end else begin
      if (link_wr_en) begin
        link_written[link_wr_addr] <= 1'b1;
      end
      if (wr_valid) begin
        link_written[alloc_slot] <= 1'b0;
      end
    end
  end

  a_link_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_used && link_from_ram |-> link_written[held_slot])
  else $error("%m: link word of slot %0d used before it was written", held_slot);

  a_look_after_write_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(look_valid && w1_valid && (look_slot == w1_slot)))
  else $error("%m: slot %0d looked up while still in the write stage", look_slot);

  // --------------------------------------------------------------------------
  // Window fill
  // --------------------------------------------------------------------------
  // A filled entry is always routed, because results come three cycles
  // after the head and a fill takes at least that long.
  logic [IBUF_FLITS-1:0] routed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      routed <= '0;
    end else begin
      if (open_valid) begin
        routed[open_slot] <= 1'b0;
      end
      if (rtres_valid) begin
        routed[result_slot] <= 1'b1;
      end
    end
  end

  a_fill_routed :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> routed[fill_slot])
  else $error("%m: window fill of slot %0d before its route result", fill_slot);

  // --------------------------------------------------------------------------
  // Intake rules
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0] open_vcs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_vcs <= '0;
    end else begin
      if (wr_valid) begin
        open_vcs[wr_vc] <= !wr_tail;
      end
      if (trunc_valid) begin
        open_vcs[trunc_vc] <= 1'b0;
      end
    end
  end

  a_head_on_closed_vc :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_head == !open_vcs[wr_vc]))
  else $error("%m: VC %0d write breaks the one-open-packet rule", wr_vc);

  a_trunc_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_valid |-> open_vcs[trunc_vc] && !(wr_valid && (wr_vc == trunc_vc)))
  else $error("%m: trunc of VC %0d without an open packet", trunc_vc);

  // --------------------------------------------------------------------------
  // Route results
  // --------------------------------------------------------------------------
  logic [VC_BITS-1:0] head_vcs[$];

  always_ff @(posedge clk) begin
    if (rst_n && wr_valid && wr_head) begin
      head_vcs.push_back(wr_vc);
    end
    if (rst_n && rtres_valid && (head_vcs.size() != 0)) begin
      void'(head_vcs.pop_front());
    end
    if (!rst_n) begin
      head_vcs.delete();
    end
  end

  a_result_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) rtres_valid |-> head_vcs.size() != 0)
  else $error("%m: route result without a head");

  a_result_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtres_valid && (head_vcs.size() != 0) |-> rtres_vc == head_vcs[0])
  else $error("%m: route result VC %0d does not match its head", rtres_vc);

  a_result_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(route_hit))
  else $error("%m: route result matches two window entries");

  // A routed entry implies every older entry of its VC is routed, because
  // results come in head order.
  logic routed_in_order;

  always_comb begin
    routed_in_order = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int p = 0; p < WINDOW_K; p++) begin
        for (int q = 0; q < WINDOW_K; q++) begin
          if (entry_valid[v*WINDOW_K+p] && entry_valid[v*WINDOW_K+q]
              && entry_routed[v*WINDOW_K+p] && !entry_routed[v*WINDOW_K+q]
              && (p != q) && place_before(
                  entry_older[v], q, p
              )) begin
            routed_in_order = 1'b0;
          end
        end
      end
    end
  end

  a_routed_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) routed_in_order)
  else $error("%m: window entry routed before an older one");

  // --------------------------------------------------------------------------
  // Requests and grants
  // --------------------------------------------------------------------------
  // Outstanding requests per target, from the request and grant streams.
  int   pending_count;
  logic grant_tags_ok;
  logic grant_tags_unique;

  always_comb begin
    logic [NUM_ENTRIES-1:0] seen;
    seen              = '0;
    grant_tags_ok     = 1'b1;
    grant_tags_unique = 1'b1;
    for (int c = 0; c < TILE_DIM; c++) begin
      if (gnt_valid[c]) begin
        if (seen[gnt[c].tag0]) grant_tags_unique = 1'b0;
        seen[gnt[c].tag0] = 1'b1;
        if (!(entry_valid[gnt[c].tag0] && entry_requested[gnt[c].tag0]
              && !entry_granted[gnt[c].tag0])) begin
          grant_tags_ok = 1'b0;
        end
        if (gnt[c].two) begin
          if (seen[gnt[c].tag1]) grant_tags_unique = 1'b0;
          seen[gnt[c].tag1] = 1'b1;
          if (!(entry_valid[gnt[c].tag1] && entry_requested[gnt[c].tag1]
                && !entry_granted[gnt[c].tag1])) begin
            grant_tags_ok = 1'b0;
          end
        end
      end
    end

    pending_count = 0;
    if (req_valid) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (entry_valid[e] && entry_requested[e] && !entry_granted[e]
            && (entry_route[e].out_port == req_out_port)
            && (entry_route[e].out_vc == req_out_vc)
            && (TAG_BITS'(e) != req_tag)) begin
          pending_count = pending_count + 1;
        end
      end
    end
  end

  a_grant_tag_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_tags_ok)
  else $error("%m: grant for a tag that is not requested or already granted");

  a_grant_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n) grant_tags_unique)
  else $error("%m: one tag granted twice in a cycle");

  a_request_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> pending_count < REQ_SLOT_DEPTH)
  else $error("%m: more outstanding requests for one target than a slot holds");

  // --------------------------------------------------------------------------
  // Request ages
  // --------------------------------------------------------------------------
  // A requested entry is never older than its request. While any request of
  // the same target that went out before it is still pending, its age stays
  // at zero. The order is taken from the request and grant streams.
  logic        [NUM_ENTRIES-1:0] answered;
  logic        [NUM_ENTRIES-1:0] ahead_q           [NUM_ENTRIES];
  logic        [NUM_ENTRIES-1:0] ahead_d           [NUM_ENTRIES];
  logic                          age_after_request;
  logic                          age_held;
  int unsigned                   since_request     [NUM_ENTRIES];
  int unsigned                   since_request_q   [NUM_ENTRIES];

  always_comb begin
    logic [NUM_ENTRIES-1:0] pending;
    answered = '0;
    for (int c = 0; c < TILE_DIM; c++) begin
      if (gnt_valid[c]) begin
        answered[gnt[c].tag0] = 1'b1;
        if (gnt[c].two) begin
          answered[gnt[c].tag1] = 1'b1;
        end
      end
    end
    pending           = entry_valid & entry_requested & ~entry_granted;

    age_after_request = 1'b1;
    age_held          = 1'b1;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ahead_d[e] = ahead_q[e] & pending & ~answered;
      if (req_valid && !req_cancel && (req_tag == TAG_BITS'(e))) begin
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          ahead_d[e][j] = (j != e) && pending[j] && !answered[j]
              && (entry_route[j].out_port == req_out_port)
              && (entry_route[j].out_vc == req_out_vc);
        end
      end

      if (pending[e] && (32'(entry_age[e]) > since_request[e])) begin
        age_after_request = 1'b0;
      end
      if (pending[e] && (ahead_q[e] != '0) && (entry_age[e] != '0)) begin
        age_held = 1'b0;
      end
    end
  end

  // cycles since the request was on the bus, zero in that cycle
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      since_request[e] = (req_valid && !req_cancel && (req_tag == TAG_BITS'(e))) ? 0
          : since_request_q[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        ahead_q[e]         <= '0;
        since_request_q[e] <= 0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        ahead_q[e]         <= ahead_d[e];
        since_request_q[e] <= since_request[e] + 1;
      end
    end
  end

  a_age_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) age_after_request)
  else $error("%m: requested entry older than its request");

  a_age_held_behind :
  assert property (@(posedge clk) disable iff (!rst_n) age_held)
  else $error("%m: entry ages behind a pending request of its target");

  // --------------------------------------------------------------------------
  // Row buffer room
  // --------------------------------------------------------------------------
  int occupancy[NUM_BUFS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (!rst_n) begin
        occupancy[b] <= 0;
      end else begin
        occupancy[b] <= occupancy[b] - int'(room_ret[b%TILE_DIM][b/TILE_DIM])
                        + int'(flit_valid && ({flit_vc[VC_BITS-1], flit_col} == (1 + TILE_BITS)'(b)));
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_buf
    a_room_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(room[b]) <= ROW_BUF_FLITS)
    else $error("%m: row room %0d out of range", b);

    a_row_buffer_room :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[b] <= ROW_BUF_FLITS)
    else $error("%m: flit into full row buffer %0d", b);
  end

  // --------------------------------------------------------------------------
  // Row bus
  // --------------------------------------------------------------------------
  logic                 in_packet;
  logic [  VC_BITS-1:0] packet_vc;
  logic [TILE_BITS-1:0] packet_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      packet_vc  <= '0;
      packet_col <= '0;
    end else if (flit_valid) begin
      in_packet  <= !flit_tail;
      packet_vc  <= flit_vc;
      packet_col <= flit_col;
    end
  end

  a_flit_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid |-> (flit_head == !in_packet))
  else $error("%m: row bus packets interleave");

  a_flit_same_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && !flit_head |-> (flit_vc == packet_vc) && (flit_col == packet_col))
  else $error("%m: packet changes target on the row bus");

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_link && !engine_drop |-> engine_remain != '0)
  else $error("%m: packet longer than its head length");

  // --------------------------------------------------------------------------
  // Fast start
  // --------------------------------------------------------------------------
  a_fast_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid |-> engine_idle && queue_empty)
  else $error("%m: fast start while the read engine is busy or the queue holds a packet");

  // The fast packet is offered in the cycle after its grant and starts at
  // once unless a drop was offered before it.
  a_fast_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid |=> sel_push)
  else $error("%m: fast start not offered in the cycle after its grant");

  a_fast_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) fast_valid && !sel_push |=> start_sel)
  else $error("%m: fast start did not start in the cycle after its grant");

endmodule

bind mr_ibuf mr_ibuf_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_valid        (wr.wr_valid),
    .wr_vc           (wr.wr_vc),
    .wr_head         (wr.wr_head),
    .wr_tail         (wr.wr_tail),
    .trunc_valid     (wr.trunc_valid),
    .trunc_vc        (wr.trunc_vc),
    .free_valid      (wr.free_valid),
    .alloc_slot      (u_store.alloc_slot),
    .release_valid   (release_valid),
    .release_slot    (release_slot),
    .push_valid      (u_store.free_valid_q),
    .push_slot       (u_store.free_slot_q),
    .fill            (u_store.u_free.fill_q),
    .list_ram_count  (u_store.u_free.ram_count_q),
    .list_stage_count(u_store.u_free.stage_count_q),
    .list_land       (u_store.u_free.land_q),
    .open_valid      (open_valid),
    .open_slot       (open_slot),
    .w1_valid        (u_store.w1_valid_q),
    .w1_slot         (u_store.w1_slot_q),
    .look_valid      (look_valid),
    .look_slot       (look_slot),
    .link_from_ram   (u_store.link_rd_q),
    .link_used       (u_dispatch.link_seen || u_dispatch.slot_cut),
    .held_slot       (u_dispatch.slot_q),
    .flit_rd_en      (u_store.u_ram.rd_en),
    .side_rd_en      (u_store.u_side.rd_en),
    .link_wr_en      (u_store.u_link.wr_en),
    .link_wr_addr    (u_store.u_link.wr_addr),
    .link_rd_en      (u_store.u_link.rd_en),
    .list_wr_en      (u_store.u_free.u_ram.wr_en),
    .list_wr_addr    (u_store.u_free.u_ram.wr_addr),
    .list_rd_en      (u_store.u_free.u_ram.rd_en),
    .list_rd_addr    (u_store.u_free.u_ram.rd_addr),
    .desc_wr_en      (u_route.u_desc.wr_en),
    .desc_wr_addr    (u_route.u_desc.wr_addr),
    .desc_rd_en      (u_route.u_desc.rd_en),
    .desc_rd_addr    (u_route.u_desc.rd_addr),
    .wait_wr_en      (u_route.u_wait.wr_en),
    .wait_wr_addr    (u_route.u_wait.wr_addr),
    .wait_rd_en      (u_route.u_wait.rd_en),
    .wait_rd_addr    (u_route.u_wait.rd_addr),
    .fill_valid      (u_route.fill_valid_q),
    .fill_slot       (u_route.fill_slot_q),
    .result_slot     (result_slot),
    .rtres_valid     (rtres.valid),
    .rtres_vc        (rtres.route.in_vc),
    .entry_valid     (entry_valid),
    .entry_routed    (u_window.u_ctrl.routed_q),
    .entry_requested (u_window.u_ctrl.requested_q),
    .entry_granted   (u_window.u_ctrl.granted_q),
    .route_hit       (u_window.route_hit),
    .entry_older     (u_window.u_ctrl.older_q),
    .entry_route     (u_window.u_entry.route_q),
    .entry_age       (u_window.u_ctrl.age_q),
    .room            (u_window.u_fit.u_room.room_q),
    .engine_remain   (u_dispatch.remain_q),
    .engine_link     (u_dispatch.link_seen),
    .engine_drop     (u_dispatch.cur_drop),
    .engine_idle     (u_dispatch.engine_idle),
    .queue_empty     (u_dispatch.queue_empty),
    .fast_valid      (u_window.u_send.fast_valid),
    .sel_push        (u_dispatch.sel_push),
    .start_sel       (u_dispatch.start_sel),
    .req_valid       (req_valid),
    .req_out_port    (req.out_port),
    .req_out_vc      (req.out_vc),
    .req_tag         (req.tag),
    .req_cancel      (req.cancel),
    .gnt_valid       (row.gnt_valid),
    .gnt             (row.gnt),
    .room_ret        (row.room_ret),
    .flit_valid      (flit_valid),
    .flit_head       (flit.head),
    .flit_tail       (flit.tail),
    .flit_vc         (flit.vc),
    .flit_col        (flit_col)
);
