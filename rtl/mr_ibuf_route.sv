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
    output logic                      enter_fresh,

    // route result with its head slot
    output logic                      result_valid,
    output logic      [SLOT_BITS-1:0] result_slot,
    output mr_route_t                 result_route
);

  // --------------------------------------------------------------------------
  // Route pending FIFO
  // --------------------------------------------------------------------------
  // Results come three cycles after the head is written, so at most three
  // heads wait here.
  localparam int PEND_DEPTH = 4;
  localparam int PEND_BITS = 2;

  logic [SLOT_BITS-1:0] pend_slot_q[PEND_DEPTH];
  logic [PEND_BITS-1:0] pend_rd_q;
  logic [PEND_BITS-1:0] pend_wr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PEND_DEPTH; i++) begin
        pend_slot_q[i] <= '0;
      end
      pend_rd_q <= '0;
      pend_wr_q <= '0;
    end else begin
      if (open_valid) begin
        pend_slot_q[pend_wr_q] <= open_slot;
        pend_wr_q              <= pend_wr_q + 1'b1;
      end
      if (rtres.valid) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
    end
  end

  assign result_valid = rtres.valid;
  assign result_slot  = pend_slot_q[pend_rd_q];
  assign result_route = rtres.route;

  // --------------------------------------------------------------------------
  // Packet descriptors
  // --------------------------------------------------------------------------
  // Route, length and the wait list link are payload written before they are
  // read, so only the routed flag is reset.
  mr_route_t                 desc_route_q [IBUF_FLITS];
  logic                      desc_routed_q[IBUF_FLITS];
  logic      [ LEN_BITS-1:0] desc_length_q[IBUF_FLITS];
  logic      [SLOT_BITS-1:0] wait_next_q  [IBUF_FLITS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_routed_q <= '{default: 1'b0};
    end else begin
      if (open_valid) begin
        desc_routed_q[open_slot] <= 1'b0;
      end
      if (rtres.valid) begin
        desc_routed_q[result_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) begin
      desc_length_q[open_slot] <= open_length;
    end
    if (rtres.valid) begin
      desc_route_q[result_slot] <= rtres.route;
    end
  end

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
  // through wait_next. Stage A takes the oldest waiting packet of one VC and
  // stage B writes it into the window with its descriptor. The VC's list
  // head is known again only after stage B, so one VC fills at most every
  // other cycle.
  logic [SLOT_BITS-1:0] wait_head_q  [NUM_VCS];
  logic [SLOT_BITS-1:0] wait_tail_q  [NUM_VCS];
  logic [  NUM_VCS-1:0] wait_any_q;

  logic                 fill_valid_q;
  logic [  VC_BITS-1:0] fill_vc_q;
  logic [ WIN_BITS-1:0] fill_place_q;
  logic [SLOT_BITS-1:0] fill_slot_q;
  logic [  VC_BITS-1:0] fill_rr_q;

  logic [  NUM_VCS-1:0] fill_ok;
  logic [  NUM_VCS-1:0] fill_after;
  logic [  NUM_VCS-1:0] fill_from;
  logic                 pick_valid;
  logic [  VC_BITS-1:0] pick_vc;
  logic                 direct;
  logic                 append;
  logic                 bypass;

  // stage A choice, round-robin after the last VC filled
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      fill_ok[v] = wait_any_q[v] && (place_free[v] != '0)
                   && !(fill_valid_q && (fill_vc_q == VC_BITS'(v)));
      fill_after[v] = fill_ok[v] && (VC_BITS'(v) > fill_rr_q);
    end

    fill_from  = (fill_after != '0) ? fill_after : fill_ok;
    pick_valid = fill_ok != '0;
    pick_vc    = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (fill_from[v]) begin
        pick_vc = VC_BITS'(v);
      end
    end
  end

  // A head goes straight into the window when its VC has nothing waiting and
  // the window write is not taken by stage B.
  assign direct = open_valid && !wait_any_q[open_vc] && (place_free[open_vc] != '0)
                  && !fill_valid_q;
  assign append = open_valid && !direct;
  assign bypass = rtres.valid && (result_slot == fill_slot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_vc_q    <= '0;
      fill_place_q <= '0;
      fill_slot_q  <= '0;
      fill_rr_q    <= '0;
    end else begin
      fill_valid_q <= pick_valid;
      if (pick_valid) begin
        fill_vc_q    <= pick_vc;
        fill_place_q <= place_first[pick_vc];
        fill_slot_q  <= wait_head_q[pick_vc];
        fill_rr_q    <= pick_vc;
      end
    end
  end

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
          wait_head_q[v] <= wait_next_q[fill_slot_q];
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

  always_ff @(posedge clk) begin
    if (append && wait_any_q[open_vc]) begin
      wait_next_q[wait_tail_q[open_vc]] <= open_slot;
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
    enter_fresh  = 1'b0;
    if (fill_valid_q) begin
      enter_valid  = 1'b1;
      enter_entry  = {fill_vc_q, fill_place_q};
      enter_slot   = fill_slot_q;
      enter_length = desc_length_q[fill_slot_q];
      enter_routed = desc_routed_q[fill_slot_q] | bypass;
      enter_route  = bypass ? rtres.route : desc_route_q[fill_slot_q];
      enter_fresh  = 1'b1;
    end else if (direct) begin
      enter_valid  = 1'b1;
      enter_entry  = {open_vc, place_first[open_vc]};
      enter_slot   = open_slot;
      enter_length = open_length;
    end
  end

endmodule
