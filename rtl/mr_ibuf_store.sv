// ============================================================================
// mr_ibuf_store.sv : input buffer flit RAM, free list and slot links
// ============================================================================

module mr_ibuf_store
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mr_wr_if.ibuf wr,

    // packet opened by the write stage
    output logic                 open_valid,
    output logic [SLOT_BITS-1:0] open_slot,
    output logic [  VC_BITS-1:0] open_vc,
    output logic [ LEN_BITS-1:0] open_length,

    // slot lookup for the read engine
    input  logic [SLOT_BITS-1:0] look_slot,
    output logic [SLOT_BITS-1:0] look_next,
    output logic                 look_linked,
    output logic                 look_tail,
    output logic                 look_cut,
    output logic                 look_err,

    // release of the looked-up slot
    input logic release_valid,

    // flit read
    input  logic                  rd_en,
    input  logic [ SLOT_BITS-1:0] rd_addr,
    output logic [FLIT_WIDTH-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------
  // A FIFO of slot numbers that resets full, entry i holding slot i, so the
  // buffer takes a flit in the first cycle after reset.
  typedef logic [SLOT_BITS-1:0] slot_list_t[IBUF_FLITS];

  function automatic slot_list_t all_slots();
    slot_list_t list;
    for (int i = 0; i < IBUF_FLITS; i++) begin
      list[i] = SLOT_BITS'(i);
    end
    return list;
  endfunction

  localparam slot_list_t FREE_INIT = all_slots();

  slot_list_t                 free_slot_q;
  logic       [SLOT_BITS-1:0] free_rd_q;
  logic       [SLOT_BITS-1:0] free_wr_q;
  logic       [SLOT_BITS-1:0] alloc_slot;

  assign alloc_slot = free_slot_q[free_rd_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_rd_q <= '0;
      free_wr_q <= '0;
    end else begin
      if (wr.wr_valid) begin
        free_rd_q <= free_rd_q + 1'b1;
      end
      if (release_valid) begin
        free_wr_q <= free_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_slot_q <= FREE_INIT;
    end else if (release_valid) begin
      free_slot_q[free_wr_q] <= look_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Flit RAM
  // --------------------------------------------------------------------------
  // The flit is written in the cycle it arrives, to the slot at the head of
  // the free list. Sideband and links follow one cycle later, and the reader
  // waits for them, so it never reads a slot in the cycle it is written.
  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(FLIT_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr.wr_valid),
      .wr_addr(alloc_slot),
      .wr_data(wr.wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // --------------------------------------------------------------------------
  // Write stage
  // --------------------------------------------------------------------------
  // Only the length field of the head is taken at intake.
  /* verilator lint_off UNUSEDSIGNAL */
  mr_head_t                 head_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     w1_valid_q;
  logic                     w1_head_q;
  logic                     w1_tail_q;
  logic                     w1_err_q;
  logic                     w1_pool_q;
  logic     [  VC_BITS-1:0] w1_vc_q;
  logic     [SLOT_BITS-1:0] w1_slot_q;
  logic     [ LEN_BITS-1:0] w1_length_q;
  logic                     cut1_valid_q;
  logic     [  VC_BITS-1:0] cut1_vc_q;

  assign head_in = mr_head_t'(wr.wr_data[HEAD_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_q   <= 1'b0;
      w1_head_q    <= 1'b0;
      w1_tail_q    <= 1'b0;
      w1_err_q     <= 1'b0;
      w1_pool_q    <= 1'b0;
      w1_vc_q      <= '0;
      w1_slot_q    <= '0;
      w1_length_q  <= '0;
      cut1_valid_q <= 1'b0;
      cut1_vc_q    <= '0;
    end else begin
      w1_valid_q   <= wr.wr_valid;
      w1_head_q    <= wr.wr_head;
      w1_tail_q    <= wr.wr_tail;
      w1_err_q     <= wr.wr_err;
      w1_pool_q    <= wr.wr_pool;
      w1_vc_q      <= wr.wr_vc;
      w1_slot_q    <= alloc_slot;
      w1_length_q  <= head_in.length;
      cut1_valid_q <= wr.trunc_valid;
      cut1_vc_q    <= wr.trunc_vc;
    end
  end

  assign open_valid  = w1_valid_q & w1_head_q;
  assign open_slot   = w1_slot_q;
  assign open_vc     = w1_vc_q;
  assign open_length = w1_length_q;

  // --------------------------------------------------------------------------
  // Sideband and links
  // --------------------------------------------------------------------------
  // linked marks that the slot's successor in its packet is stored and next
  // names it. cut marks the last stored flit of a truncated packet.
  logic [SLOT_BITS-1:0] last_q     [   NUM_VCS];
  logic [SLOT_BITS-1:0] next_q     [IBUF_FLITS];
  logic                 linked_q   [IBUF_FLITS];
  logic                 cut_q      [IBUF_FLITS];
  logic                 tail_q     [IBUF_FLITS];
  logic                 err_q      [IBUF_FLITS];
  logic                 pool_q     [IBUF_FLITS];
  logic [  VC_BITS-1:0] vc_q       [IBUF_FLITS];

  logic [SLOT_BITS-1:0] link_slot;
  logic [SLOT_BITS-1:0] cut_slot;
  logic                 link_valid;

  assign link_slot  = last_q[w1_vc_q];
  assign cut_slot   = last_q[cut1_vc_q];
  assign link_valid = w1_valid_q && !w1_head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        last_q[v] <= '0;
      end
    end else if (w1_valid_q) begin
      last_q[w1_vc_q] <= w1_slot_q;
    end
  end

  // The truncated packet's last flit is still held by the reader if it was
  // already read, so its slot is never free when cut is set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q   <= '{default: '0};
      linked_q <= '{default: 1'b0};
      cut_q    <= '{default: 1'b0};
      tail_q   <= '{default: 1'b0};
      err_q    <= '{default: 1'b0};
      pool_q   <= '{default: 1'b0};
      vc_q     <= '{default: '0};
    end else begin
      if (w1_valid_q) begin
        linked_q[w1_slot_q] <= 1'b0;
        cut_q[w1_slot_q]    <= 1'b0;
        tail_q[w1_slot_q]   <= w1_tail_q;
        err_q[w1_slot_q]    <= w1_err_q;
        pool_q[w1_slot_q]   <= w1_pool_q;
        vc_q[w1_slot_q]     <= w1_vc_q;
      end
      if (link_valid) begin
        next_q[link_slot]   <= w1_slot_q;
        linked_q[link_slot] <= 1'b1;
      end
      if (cut1_valid_q) begin
        cut_q[cut_slot] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookup and release
  // --------------------------------------------------------------------------
  assign look_next   = next_q[look_slot];
  assign look_linked = linked_q[look_slot];
  assign look_tail   = tail_q[look_slot];
  assign look_cut    = cut_q[look_slot];
  assign look_err    = err_q[look_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.free_valid <= 1'b0;
      wr.free_vc    <= '0;
      wr.free_pool  <= 1'b0;
    end else begin
      wr.free_valid <= release_valid;
      wr.free_vc    <= vc_q[look_slot];
      wr.free_pool  <= pool_q[look_slot];
    end
  end

endmodule
