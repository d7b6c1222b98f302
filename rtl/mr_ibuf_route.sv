// ============================================================================
// mr_ibuf_route.sv : input buffer descriptors, route pairing, window fill
// ============================================================================

module mr_ibuf_route
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K
) (
    input logic clk,
    input logic rst_n,

    // packet opened by the write stage
    input logic                 open_valid,
    input logic [SLOT_BITS-1:0] open_slot,
    input logic [  VC_BITS-1:0] open_vc,
    input logic [ LEN_BITS-1:0] open_length,

    mr_rtres_if.ibuf rtres,

    // window occupancy
    input logic [NUM_ENTRIES-1:0] entry_valid,

    // window entry write
    output logic                      enter_valid,
    output logic      [ TAG_BITS-1:0] enter_entry,
    output logic      [SLOT_BITS-1:0] enter_slot,
    output logic      [ LEN_BITS-1:0] enter_length,
    output logic                      enter_routed,
    output mr_route_t                 enter_route,

    // alternate route of a denied packet, read one cycle after the request
    input  logic                      alt_read_valid,
    input  logic      [SLOT_BITS-1:0] alt_read_slot,
    output mr_route_t                 alt_route,

    // route result with its head slot
    output logic                      result_valid,
    output logic      [SLOT_BITS-1:0] result_slot,
    output logic      [  VC_BITS-1:0] result_vc,
    output mr_route_t                 result_route
);

  // --------------------------------------------------------------------------
  // Route pending FIFO
  // --------------------------------------------------------------------------
  // Results come four cycles after the head is written, so at most four
  // heads wait here. The head length waits with its slot, so the descriptor
  // is written once, with the result.
  localparam int PEND_DEPTH = 4;
  localparam int PEND_BITS = 2;

  logic [SLOT_BITS-1:0] pend_slot_q[PEND_DEPTH];
  logic [LEN_BITS-1:0] pend_length_q[PEND_DEPTH];
  logic [VC_BITS-1:0] pend_vc_q[PEND_DEPTH];
  logic [PEND_BITS-1:0] pend_rd_q;
  logic [PEND_BITS-1:0] pend_wr_q;
  logic [PEND_DEPTH-1:0] pend_valid_q;
  logic [LEN_BITS-1:0] result_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PEND_DEPTH; i++) begin
        pend_slot_q[i]   <= '0;
        pend_length_q[i] <= '0;
        pend_vc_q[i]     <= '0;
      end
      pend_rd_q    <= '0;
      pend_wr_q    <= '0;
      pend_valid_q <= '0;
    end else begin
      if (rtres.valid) begin
        pend_valid_q[pend_rd_q] <= 1'b0;
      end
      if (open_valid) begin
        pend_valid_q[pend_wr_q] <= 1'b1;
      end
      if (open_valid) begin
        pend_slot_q[pend_wr_q]   <= open_slot;
        pend_length_q[pend_wr_q] <= open_length;
        pend_vc_q[pend_wr_q]     <= open_vc;
        pend_wr_q                <= pend_wr_q + 1'b1;
      end
      if (rtres.valid) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
    end
  end

  assign result_valid  = rtres.valid;
  assign result_slot   = pend_slot_q[pend_rd_q];
  assign result_length = pend_length_q[pend_rd_q];
  assign result_vc     = pend_vc_q[pend_rd_q];
  assign result_route  = rtres.route;

  // A slot still waits for its result when it is pending and its result is
  // not on the route bus in this cycle.
  function automatic logic unrouted(input logic [SLOT_BITS-1:0] slot);
    logic found;
    found = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (pend_valid_q[i] && (pend_slot_q[i] == slot)
          && !(rtres.valid && (PEND_BITS'(i) == pend_rd_q))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // --------------------------------------------------------------------------
  // Free window places
  // --------------------------------------------------------------------------
  logic [WINDOW_K-1:0] place_free [NUM_VCS];
  logic [WIN_BITS-1:0] place_first[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      place_free[v]  = ~entry_valid[v*WINDOW_K+:WINDOW_K];
      place_first[v] = '0;
      for (int p = WINDOW_K - 1; p >= 0; p--) begin
        if (place_free[v][p]) begin
          place_first[v] = WIN_BITS'(p);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window fill
  // --------------------------------------------------------------------------
  // A VC whose window is full queues its packets on a wait list linked
  // through the wait RAM. Stage A takes the oldest waiting packet of one VC
  // and reads its descriptor and list link, and stage B writes it into the
  // window. The VC's list head is known again only after stage B, so one VC
  // fills at most every other cycle.
  typedef struct packed {
    logic [LEN_BITS-1:0] length;
    mr_route_t           route;
  } desc_t;

  logic  [SLOT_BITS-1:0] wait_head_q     [NUM_VCS];
  logic  [SLOT_BITS-1:0] wait_tail_q     [NUM_VCS];
  logic  [  NUM_VCS-1:0] wait_any_q;

  logic                  fill_valid_q;
  logic  [  VC_BITS-1:0] fill_vc_q;
  logic  [ WIN_BITS-1:0] fill_place_q;
  logic  [SLOT_BITS-1:0] fill_slot_q;
  logic  [  VC_BITS-1:0] fill_rr_q;
  logic                  fill_desc_hit_q;
  desc_t                 fill_desc_q;
  logic                  fill_next_hit_q;
  logic  [SLOT_BITS-1:0] fill_next_q;

  logic  [  NUM_VCS-1:0] fill_ok;
  logic  [  NUM_VCS-1:0] fill_after;
  logic  [  NUM_VCS-1:0] fill_from;
  logic                  pick_valid;
  logic  [  VC_BITS-1:0] pick_vc;
  logic  [SLOT_BITS-1:0] pick_slot;
  logic                  direct;
  logic                  append;
  logic                  link_we;
  logic  [SLOT_BITS-1:0] link_wa;
  desc_t                 desc_in;
  desc_t                 desc_out;
  desc_t                 fill_desc;
  logic  [SLOT_BITS-1:0] wait_next;

  // stage A choice, round-robin after the last VC filled
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      fill_ok[v] = wait_any_q[v] && (place_free[v] != '0)
                   && !(fill_valid_q && (fill_vc_q == VC_BITS'(v)))
                   && !unrouted(wait_head_q[v]);
      fill_after[v] = fill_ok[v] && (VC_BITS'(v) > fill_rr_q);
    end

    fill_from  = (fill_after != '0) ? fill_after : fill_ok;
    pick_valid = (fill_ok != '0) && !alt_read_valid;
    pick_vc    = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (fill_from[v]) begin
        pick_vc = VC_BITS'(v);
      end
    end
  end

  assign pick_slot = wait_head_q[pick_vc];

  // A head goes straight into the window when its VC has nothing waiting and
  // the window write is not taken by stage B.
  assign direct    = open_valid && !wait_any_q[open_vc] && (place_free[open_vc] != '0)
                  && !fill_valid_q;
  assign append = open_valid && !direct;
  assign link_we = append && wait_any_q[open_vc];
  assign link_wa = wait_tail_q[open_vc];

  // --------------------------------------------------------------------------
  // Descriptor and wait RAMs
  // --------------------------------------------------------------------------
  // Both are read in stage A. A word written in that same cycle is kept in
  // a flop for stage B instead. A denied packet takes the descriptor read
  // port for its alternate, and the fill waits for that cycle. Its slot is
  // never written meanwhile, because it is held until the packet leaves.
  assign desc_in.length = result_length;
  assign desc_in.route = rtres.route;

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .clk    (clk),
      .wr_en  (rtres.valid),
      .wr_addr(result_slot),
      .wr_data(desc_in),
      .rd_en  (alt_read_valid || (pick_valid && !(rtres.valid && (result_slot == pick_slot)))),
      .rd_addr(alt_read_valid ? alt_read_slot : pick_slot),
      .rd_data(desc_out)
  );

  assign alt_route = desc_out.route;

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(SLOT_BITS)
  ) u_wait (
      .clk    (clk),
      .wr_en  (link_we),
      .wr_addr(link_wa),
      .wr_data(open_slot),
      .rd_en  (pick_valid && !(link_we && (link_wa == pick_slot))),
      .rd_addr(pick_slot),
      .rd_data(wait_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q    <= 1'b0;
      fill_vc_q       <= '0;
      fill_place_q    <= '0;
      fill_slot_q     <= '0;
      fill_rr_q       <= '0;
      fill_desc_hit_q <= 1'b0;
      fill_next_hit_q <= 1'b0;
    end else begin
      fill_valid_q <= pick_valid;
      if (pick_valid) begin
        fill_vc_q       <= pick_vc;
        fill_place_q    <= place_first[pick_vc];
        fill_slot_q     <= pick_slot;
        fill_rr_q       <= pick_vc;
        fill_desc_hit_q <= rtres.valid && (result_slot == pick_slot);
        fill_next_hit_q <= link_we && (link_wa == pick_slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    fill_desc_q <= desc_in;
    fill_next_q <= open_slot;
  end

  assign fill_desc = fill_desc_hit_q ? fill_desc_q : desc_out;

  // wait lists
  // A list empties when its only packet is taken, seen as head equal to tail.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_any_q <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        wait_head_q[v] <= '0;
        wait_tail_q[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (append && (open_vc == VC_BITS'(v))) begin
          wait_any_q[v] <= 1'b1;
        end else if (pick_valid && (pick_vc == VC_BITS'(v))
                     && (wait_head_q[v] == wait_tail_q[v])) begin
          wait_any_q[v] <= 1'b0;
        end

        if (fill_valid_q && (fill_vc_q == VC_BITS'(v)) && wait_any_q[v]) begin
          wait_head_q[v] <= fill_next_hit_q ? fill_next_q : wait_next;
        end

        if (append && (open_vc == VC_BITS'(v))) begin
          if (!wait_any_q[v]) begin
            wait_head_q[v] <= open_slot;
          end
          wait_tail_q[v] <= open_slot;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window entry write
  // --------------------------------------------------------------------------
  always_comb begin
    enter_valid  = 1'b0;
    enter_entry  = '0;
    enter_slot   = '0;
    enter_length = '0;
    enter_routed = 1'b0;
    enter_route  = '0;
    if (fill_valid_q) begin
      enter_valid  = 1'b1;
      enter_entry  = {fill_vc_q, fill_place_q};
      enter_slot   = fill_slot_q;
      enter_length = fill_desc.length;
      enter_routed = 1'b1;
      enter_route  = fill_desc.route;
    end else if (direct) begin
      enter_valid  = 1'b1;
      enter_entry  = {open_vc, place_first[open_vc]};
      enter_slot   = open_slot;
      enter_length = open_length;
    end
  end

endmodule
