// ============================================================================
// mr_ibuf_store.sv : input buffer flit RAM, slot links and sideband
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

    // slot held by the read engine in the next cycle
    input logic                 look_valid,
    input logic                 look_new,
    input logic [SLOT_BITS-1:0] look_slot,
    input logic [  VC_BITS-1:0] look_vc,

    // link and sideband of the held slot
    output logic                 link_valid,
    output logic [SLOT_BITS-1:0] link_next,
    output logic                 link_cut,
    output logic                 side_tail,
    output logic                 side_err,
    output logic                 side_pool,

    // release of the held slot
    input logic                 release_valid,
    input logic [SLOT_BITS-1:0] release_slot,
    input logic [  VC_BITS-1:0] release_vc,
    input logic                 release_pool,

    // flit read
    input  logic                  rd_en,
    output logic [FLIT_WIDTH-1:0] rd_data
);

  typedef struct packed {
    logic tail;
    logic err;
    logic pool;
  } side_t;

  typedef struct packed {
    logic [SLOT_BITS-1:0] next;
    logic                 cut;
  } link_t;

  localparam int SIDE_BITS = $bits(side_t);
  localparam int LINK_BITS = $bits(link_t);

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  logic                 free_valid_q;
  logic [SLOT_BITS-1:0] free_slot_q;
  logic [SLOT_BITS-1:0] alloc_slot;

  mr_ibuf_free u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (wr.wr_valid),
      .alloc_slot(alloc_slot),
      .push_valid(free_valid_q),
      .push_slot (free_slot_q)
  );

  // --------------------------------------------------------------------------
  // Flit and sideband RAMs
  // --------------------------------------------------------------------------
  // Both are written in the cycle the flit arrives and read when the read
  // engine moves to the slot, at the earliest one cycle later.
  side_t side_in;
  side_t side_out;

  assign side_in.tail = wr.wr_tail;
  assign side_in.err  = wr.wr_err;
  assign side_in.pool = wr.wr_pool;
  assign side_tail    = side_out.tail;
  assign side_err     = side_out.err;
  assign side_pool    = side_out.pool;

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(FLIT_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr.wr_valid),
      .wr_addr(alloc_slot),
      .wr_data(wr.wr_data),
      .rd_en  (rd_en),
      .rd_addr(look_slot),
      .rd_data(rd_data)
  );

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(SIDE_BITS)
  ) u_side (
      .clk    (clk),
      .wr_en  (wr.wr_valid),
      .wr_addr(alloc_slot),
      .wr_data(side_in),
      .rd_en  (look_new),
      .rd_addr(look_slot),
      .rd_data(side_out)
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
      w1_vc_q      <= '0;
      w1_slot_q    <= '0;
      w1_length_q  <= '0;
      cut1_valid_q <= 1'b0;
      cut1_vc_q    <= '0;
    end else begin
      w1_valid_q   <= wr.wr_valid;
      w1_head_q    <= wr.wr_head;
      w1_tail_q    <= wr.wr_tail;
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
  // Last stored flit of each VC
  // --------------------------------------------------------------------------
  // hang_q marks that the last flit's link word has no writer yet: its
  // packet is open and neither the next flit nor a truncation has come.
  // A truncation leaves its word in cut_slot_q until the link RAM port is
  // free or the read engine takes it.
  logic [SLOT_BITS-1:0] last_q     [NUM_VCS];
  logic [  NUM_VCS-1:0] hang_q;
  logic [  NUM_VCS-1:0] cut_pend_q;
  logic [SLOT_BITS-1:0] cut_slot_q [NUM_VCS];

  logic                 link_we;
  logic [SLOT_BITS-1:0] link_wa;
  logic                 cut_we;
  logic [  VC_BITS-1:0] cut_vc;
  logic                 cut_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hang_q <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        last_q[v] <= '0;
      end
    end else begin
      if (w1_valid_q) begin
        last_q[w1_vc_q] <= w1_slot_q;
        hang_q[w1_vc_q] <= !w1_tail_q;
      end
      if (cut1_valid_q) begin
        hang_q[cut1_vc_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_pend_q <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        cut_slot_q[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (cut1_valid_q && (cut1_vc_q == VC_BITS'(v))) begin
          cut_pend_q[v] <= 1'b1;
          cut_slot_q[v] <= last_q[v];
        end else if ((cut_we && (cut_vc == VC_BITS'(v)))
                     || (cut_take && (look_vc == VC_BITS'(v)))) begin
          cut_pend_q[v] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link RAM
  // --------------------------------------------------------------------------
  // A slot's word is written once, by the next flit of its packet or by the
  // truncation that ends it, and a head writes nothing. Flits come one per
  // cycle, so a waiting truncation finds the port free at the latest when
  // the next head of its VC is in the write stage, and that VC goes first
  // then. A VC cannot be truncated again before that head.
  link_t link_wr;
  link_t link_out;
  logic  link_rd;

  assign link_we = w1_valid_q && !w1_head_q;
  assign link_wa = last_q[w1_vc_q];
  assign cut_we  = !link_we && (cut_pend_q != '0);

  always_comb begin
    cut_vc = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (cut_pend_q[v]) begin
        cut_vc = VC_BITS'(v);
      end
    end
    if (w1_valid_q && cut_pend_q[w1_vc_q]) begin
      cut_vc = w1_vc_q;
    end

    link_wr.next = w1_slot_q;
    link_wr.cut  = 1'b0;
    if (!link_we) begin
      link_wr.next = '0;
      link_wr.cut  = 1'b1;
    end
  end

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(LINK_BITS)
  ) u_link (
      .clk    (clk),
      .wr_en  (link_we || cut_we),
      .wr_addr(link_we ? link_wa : cut_slot_q[cut_vc]),
      .wr_data(link_wr),
      .rd_en  (link_rd),
      .rd_addr(look_slot),
      .rd_data(link_out)
  );

  // --------------------------------------------------------------------------
  // Link lookup
  // --------------------------------------------------------------------------
  // The word of the slot that the read engine will hold is read from the RAM
  // only when it was written in an earlier cycle. A word written in this
  // cycle or still waiting as a truncation is taken into hold_q instead,
  // and a slot that hangs gets nothing, so the engine asks again.
  logic  hang_hit;
  logic  link_hit;
  logic  cut_hit;
  logic  link_take;
  logic  hold_valid_q;
  link_t hold_q;
  logic  link_rd_q;

  assign hang_hit  = hang_q[look_vc] && (last_q[look_vc] == look_slot);
  assign link_hit  = link_we && (link_wa == look_slot);
  assign cut_hit   = cut_pend_q[look_vc] && (cut_slot_q[look_vc] == look_slot);
  assign link_take = look_valid && link_hit;
  assign cut_take  = look_valid && !link_hit && cut_hit;
  assign link_rd   = look_valid && !link_hit && !cut_hit && !hang_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      link_rd_q    <= 1'b0;
    end else begin
      hold_valid_q <= link_take || cut_take;
      link_rd_q    <= link_rd;
    end
  end

  always_ff @(posedge clk) begin
    hold_q.next <= w1_slot_q;
    hold_q.cut  <= !link_take;
  end

  assign link_valid = hold_valid_q || link_rd_q;
  assign link_next  = hold_valid_q ? hold_q.next : link_out.next;
  assign link_cut   = hold_valid_q ? hold_q.cut : link_out.cut;

  // --------------------------------------------------------------------------
  // Release
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
      wr.free_vc   <= '0;
      wr.free_pool <= 1'b0;
    end else begin
      free_valid_q <= release_valid;
      free_slot_q  <= release_slot;
      wr.free_vc   <= release_vc;
      wr.free_pool <= release_pool;
    end
  end

  assign wr.free_valid = free_valid_q;

endmodule
