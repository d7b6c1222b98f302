// ============================================================================
// ibuf_free_prf.sv : proof harness for the input buffer free list
// ============================================================================

module ibuf_free_prf
  import mr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 alloc,
    input logic                 push_valid,
    input logic [SLOT_BITS-1:0] push_slot
);

  localparam int COUNT_BITS = SLOT_BITS + 2;

  logic [SLOT_BITS-1:0] alloc_slot;

  mr_ibuf_free dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .alloc_slot(alloc_slot),
      .push_valid(push_valid),
      .push_slot (push_slot)
  );

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Shadow occupancy
  // --------------------------------------------------------------------------
  // A slot is owned from the cycle after it is handed out until it is pushed
  // back.
  logic [IBUF_FLITS-1:0] owned_q;
  logic [COUNT_BITS-1:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int s = 0; s < IBUF_FLITS; s++) begin
      owned_count = owned_count + COUNT_BITS'(owned_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (push_valid) begin
        owned_q[push_slot] <= 1'b0;
      end
      if (alloc) begin
        owned_q[alloc_slot] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The intake writes only while fewer than IBUF_FLITS flits are buffered,
  // counting releases seen before this cycle. The read side releases only a
  // slot that holds a flit, once.
  always_comb begin
    if (rst_n) begin
      if (alloc) begin
        assume (owned_count < COUNT_BITS'(IBUF_FLITS));
      end
      if (push_valid) begin
        assume (owned_q[push_slot]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Free list properties
  // --------------------------------------------------------------------------
  // The free count adds the slots never handed out, the staged slots, the
  // list entries in the RAM and a RAM read about to land.
  logic [COUNT_BITS-1:0] free_count;

  assign free_count = (dut.filling ? COUNT_BITS'(IBUF_FLITS) - COUNT_BITS'(dut.fill_q) : '0)
      + COUNT_BITS'(dut.stage_count_q) + COUNT_BITS'(dut.ram_count_q) + COUNT_BITS'(dut.land_q);

  always_comb begin
    if (rst_n && !init_q) begin
      if (alloc) begin
        assert (!owned_q[alloc_slot]);
      end
      assert (free_count + owned_count == COUNT_BITS'(IBUF_FLITS));
      assert (!(dut.ram_read && dut.ram_push && (dut.ram_rd_q == dut.ram_wr_q)));
    end
  end

  // --------------------------------------------------------------------------
  // Every slot owned or free exactly once
  // --------------------------------------------------------------------------
  // copies counts each slot over the never used slots, the staging flops, the
  // live RAM entries and the RAM read that lands in this cycle. These also
  // make the properties above inductive.
  logic [COUNT_BITS-1:0] copies[IBUF_FLITS];

  always_comb begin
    for (int s = 0; s < IBUF_FLITS; s++) begin
      copies[s] = COUNT_BITS'(dut.filling && (SLOT_BITS'(s) >= dut.fill_q[SLOT_BITS-1:0]));
      for (int k = 0; k < 2; k++) begin
        if ((k < int'(dut.stage_count_q)) && (dut.stage_q[k] == SLOT_BITS'(s))) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      for (int a = 0; a < IBUF_FLITS; a++) begin
        if ((a < int'(dut.ram_count_q))
            && (dut.u_ram.g_flops.mem[SLOT_BITS'(dut.ram_rd_q + SLOT_BITS'(a))] == SLOT_BITS'(s))) begin
          copies[s] = copies[s] + 1'b1;
        end
      end
      if (dut.land_q && (dut.ram_data == SLOT_BITS'(s))) begin
        copies[s] = copies[s] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      assert (dut.stage_count_q <= 2'd2);
      assert (dut.ram_wr_q == SLOT_BITS'(dut.ram_rd_q + SLOT_BITS'(dut.ram_count_q)));
      for (int s = 0; s < IBUF_FLITS; s++) begin
        assert (copies[s] + COUNT_BITS'(owned_q[s]) == COUNT_BITS'(1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !init_q) begin
      cover (owned_count == COUNT_BITS'(IBUF_FLITS));
      cover (alloc && !dut.filling && (dut.ram_count_q != '0));
      cover (alloc && push_valid && (owned_count == COUNT_BITS'(IBUF_FLITS - 1)));
    end
  end

endmodule
