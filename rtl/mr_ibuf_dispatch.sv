// ============================================================================
// mr_ibuf_dispatch.sv : input buffer read engine, row bus and drop path
// ============================================================================

module mr_ibuf_dispatch
  import mr_pkg::*;
#(
    localparam int BUF_BITS = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // packet from the window choice
    input logic                      sel_push,
    input logic      [SLOT_BITS-1:0] sel_slot,
    input logic      [ LEN_BITS-1:0] sel_length,
    input mr_route_t                 sel_route,
    input logic                      sel_pool,
    input logic                      sel_epoch,
    input logic      [ AGE_BITS-1:0] sel_age,
    input logic                      sel_down,

    output logic queue_space,
    output logic engine_idle,
    output logic queue_empty,

    // slot held in the next cycle
    output logic                 look_valid,
    output logic                 look_new,
    output logic [SLOT_BITS-1:0] look_slot,
    output logic [  VC_BITS-1:0] look_vc,

    // link and sideband of the held slot
    input logic                 link_valid,
    input logic [SLOT_BITS-1:0] link_next,
    input logic                 link_cut,
    input logic                 side_tail,
    input logic                 side_err,
    input logic                 side_pool,

    // release of the held slot
    output logic                 release_valid,
    output logic [SLOT_BITS-1:0] release_slot,
    output logic [  VC_BITS-1:0] release_vc,
    output logic                 release_pool,

    // flit read
    output logic                  rd_en,
    input  logic [FLIT_WIDTH-1:0] rd_data,

    // row bus
    output logic                         flit_valid,
    output mr_fab_flit_t                 flit,
    output logic         [TILE_BITS-1:0] flit_col,

    // unused room of a packet that ended short
    output logic                  refund_valid,
    output logic [  BUF_BITS-1:0] refund_buf,
    output logic [FLITS_BITS-1:0] refund_flits,

    output mr_ev_t ibuf_ev
);

  // The alternate route travels with the packet but is not read here in
  // this release.
  /* verilator lint_off UNUSEDSIGNAL */
  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    logic [LEN_BITS-1:0]  length;
    mr_route_t            route;
    logic                 pool;
    logic                 epoch;
    logic [AGE_BITS-1:0]  age;
    logic                 down;
  } pkt_t;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_drop(input logic down, input mr_drop_e drop);
    return down || (drop != DROP_NONE);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch queue
  // --------------------------------------------------------------------------
  // Two chosen packets wait here, so the choice of the next packet overlaps
  // the last flits of the current one. Their room is already reserved.
  localparam int QUEUE_DEPTH = 2;

  pkt_t       queue_q       [QUEUE_DEPTH];
  logic       queue_rd_q;
  logic       queue_wr_q;
  logic [1:0] queue_count_q;
  pkt_t       sel_pkt;

  assign queue_space = queue_count_q != 2'(QUEUE_DEPTH);
  assign queue_empty = queue_count_q == '0;

  always_comb begin
    sel_pkt.slot   = sel_slot;
    sel_pkt.length = sel_length;
    sel_pkt.route  = sel_route;
    sel_pkt.pool   = sel_pool;
    sel_pkt.epoch  = sel_epoch;
    sel_pkt.age    = sel_age;
    sel_pkt.down   = sel_down;
  end

  // --------------------------------------------------------------------------
  // Read engine
  // --------------------------------------------------------------------------
  // slot_q is the slot read last. It stays allocated until its link word is
  // seen, because the write side may still link to it. new_q is set in the
  // cycle after the engine moved to a slot, when the sideband of that flit
  // is on hand. A slot is a tail only then, so the pool is kept for later.
  logic                  active_q;
  // The running packet's read position is slot_q, so its head slot is not
  // read again.
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t                  cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ SLOT_BITS-1:0] slot_q;
  logic                  new_q;
  logic                  pool_q;
  logic [FLITS_BITS-1:0] remain_q;
  logic                  r1_valid_q;
  logic                  r1_head_q;

  logic                  cur_drop;
  logic                  slot_tail;
  logic                  slot_cut;
  logic                  end_seen;
  logic                  link_seen;
  logic                  extra;
  logic                  can_start;
  logic                  start_queue;
  logic                  start_sel;
  logic                  queue_push;
  pkt_t                  queue_in;
  logic                  start;
  pkt_t                  start_pkt;
  logic                  start_drop;
  logic [FLITS_BITS-1:0] unused_room;

  assign cur_drop      = is_drop(cur_q.down, cur_q.route.drop);
  assign slot_tail     = new_q && side_tail;
  assign slot_cut      = link_valid && link_cut && !slot_tail;
  assign end_seen      = active_q && (slot_tail || slot_cut);
  assign link_seen     = active_q && !end_seen && link_valid;

  assign release_valid = end_seen || link_seen;
  assign release_slot  = slot_q;
  assign release_vc    = cur_q.route.in_vc;
  assign release_pool  = new_q ? side_pool : pool_q;

  // A truncation seen after the last stored flit left needs a closing flit.
  assign extra         = end_seen && !new_q && !cur_drop;

  assign can_start     = !active_q || end_seen;
  // A packet offered while the queue is empty and the engine is free starts
  // at once. This takes a cycle off the row buffer room loop.
  assign start_queue   = can_start && (queue_count_q != '0);
  assign start_sel     = can_start && (queue_count_q == '0) && sel_push;
  assign start         = start_queue || start_sel;
  assign queue_push    = sel_push && !start_sel;
  assign queue_in      = sel_pkt;
  assign start_pkt     = start_queue ? queue_q[queue_rd_q] : sel_pkt;

  assign start_drop    = is_drop(start_pkt.down, start_pkt.route.drop);

  assign look_valid    = start || (active_q && !end_seen);
  assign look_new      = start || link_seen;
  assign look_slot     = start ? start_pkt.slot : (link_seen ? link_next : slot_q);
  assign look_vc       = start ? start_pkt.route.in_vc : cur_q.route.in_vc;

  assign rd_en         = (link_seen && !cur_drop) || (start && !start_drop);
  assign engine_idle   = !active_q;

  // remain_q counts the reserved row buffer flits not yet sent
  assign unused_room   = remain_q - FLITS_BITS'(extra);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      cur_q      <= '0;
      slot_q     <= '0;
      new_q      <= 1'b0;
      pool_q     <= 1'b0;
      remain_q   <= '0;
      r1_valid_q <= 1'b0;
      r1_head_q  <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        cur_q    <= start_pkt;
        slot_q   <= start_pkt.slot;
        remain_q <= FLITS_BITS'(start_pkt.length);
      end else if (end_seen) begin
        active_q <= 1'b0;
      end else if (link_seen) begin
        slot_q   <= link_next;
        remain_q <= remain_q - 1'b1;
      end

      if (new_q) begin
        pool_q <= side_pool;
      end

      new_q      <= look_new;
      r1_valid_q <= rd_en;
      r1_head_q  <= start && !start_drop;
    end
  end

  // queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_q[i] <= '0;
      end
      queue_rd_q    <= 1'b0;
      queue_wr_q    <= 1'b0;
      queue_count_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_q[i].age != AGE_MAX) begin
          queue_q[i].age <= queue_q[i].age + 1'b1;
        end
      end
      if (queue_push) begin
        queue_q[queue_wr_q] <= queue_in;
        queue_wr_q          <= !queue_wr_q;
      end
      if (start_queue) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(start_queue);
    end
  end

  // --------------------------------------------------------------------------
  // Row bus
  // --------------------------------------------------------------------------
  mr_head_t     head_out;
  mr_fab_flit_t flit_d;

  always_comb begin
    head_out             = mr_head_t'(rd_data[HEAD_BITS-1:0]);
    head_out.nonminimal  = cur_q.route.nonminimal;
    head_out.inter_group = cur_q.route.inter_group;
    head_out.revised     = cur_q.route.revised;

    flit_d               = '0;
    flit_d.vc            = cur_q.route.out_vc;
    flit_d.pool          = cur_q.pool;
    flit_d.lout          = port_row(cur_q.route.out_port);
    flit_d.length        = cur_q.length;
    flit_d.epoch         = cur_q.epoch;
    flit_d.bank          = cur_q.route.bank;
    flit_d.age           = cur_q.age;
    if (r1_valid_q) begin
      flit_d.data = rd_data;
      if (r1_head_q) begin
        flit_d.data[HEAD_BITS-1:0] = head_out;
      end
      flit_d.head = r1_head_q;
      flit_d.tail = slot_tail || slot_cut;
      flit_d.err  = side_err || slot_cut;
    end else begin
      flit_d.tail = 1'b1;
      flit_d.err  = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_valid <= 1'b0;
      flit_col   <= '0;
    end else begin
      flit_valid <= r1_valid_q || extra;
      flit_col   <= port_col(cur_q.route.out_port);
    end
  end

  always_ff @(posedge clk) begin
    flit <= flit_d;
  end

  // --------------------------------------------------------------------------
  // Refund and events
  // --------------------------------------------------------------------------
  // Drop packets hold no room. Every drop is counted once, when it is chosen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refund_valid <= 1'b0;
      refund_buf   <= '0;
      refund_flits <= '0;
      ibuf_ev      <= '0;
    end else begin
      refund_valid <= end_seen && !cur_drop && (unused_room != '0);
      refund_buf   <= {cur_q.route.out_vc[VC_BITS-1], port_col(cur_q.route.out_port)};
      refund_flits <= unused_room;

      ibuf_ev.valid <= sel_push && (sel_down || (sel_route.drop != DROP_NONE));
      ibuf_ev.vc    <= sel_route.in_vc;
      if (sel_down) begin
        ibuf_ev.code <= EV_DROP_DOWN;
      end else if (sel_route.drop == DROP_UNROUTABLE) begin
        ibuf_ev.code <= EV_UNROUTABLE;
      end else begin
        ibuf_ev.code <= EV_NO_LEVEL;
      end
    end
  end

endmodule
