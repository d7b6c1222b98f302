// ============================================================================
// mr_ibuf_free.sv : input buffer slot allocation and free list
// ============================================================================

module mr_ibuf_free
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot taken by the flit written in this cycle
    input  logic                 alloc,
    output logic [SLOT_BITS-1:0] alloc_slot,

    // slot returned
    input logic                 push_valid,
    input logic [SLOT_BITS-1:0] push_slot
);

  localparam int FILL_BITS = SLOT_BITS + 1;
  localparam int STAGE_DEPTH = 2;
  localparam int STAGE_BITS = 2;

  // --------------------------------------------------------------------------
  // Fill counter
  // --------------------------------------------------------------------------
  // Slots that were never used since reset are handed out in order, so the
  // free list RAM needs no reset load. The list is used once all have gone.
  logic [FILL_BITS-1:0] fill_q;
  logic                 filling;
  logic                 pop;

  assign filling = !fill_q[SLOT_BITS];
  assign pop     = alloc && !filling;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (alloc && filling) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Free list RAM
  // --------------------------------------------------------------------------
  // A FIFO of returned slots. ram_count_q counts entries written before this
  // cycle, so a read never meets the write of the same cycle.
  logic [SLOT_BITS-1:0] ram_rd_q;
  logic [SLOT_BITS-1:0] ram_wr_q;
  logic [FILL_BITS-1:0] ram_count_q;
  logic                 ram_push;
  logic                 ram_read;
  logic [SLOT_BITS-1:0] ram_data;

  mr_ram_1r1w #(
      .DEPTH(IBUF_FLITS),
      .WIDTH(SLOT_BITS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_push),
      .wr_addr(ram_wr_q),
      .wr_data(push_slot),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_q),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_rd_q    <= '0;
      ram_wr_q    <= '0;
      ram_count_q <= '0;
    end else begin
      if (ram_push) begin
        ram_wr_q <= ram_wr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rd_q <= ram_rd_q + 1'b1;
      end
      ram_count_q <= ram_count_q + FILL_BITS'(ram_push) - FILL_BITS'(ram_read);
    end
  end

  // --------------------------------------------------------------------------
  // Staging
  // --------------------------------------------------------------------------
  // The slot handed out comes from a flop. A returned slot goes straight to
  // staging while there is room, so it can be taken again two cycles after
  // its release even when the buffer is full. A RAM read is started only
  // when its data will find room in the next cycle.
  logic [ SLOT_BITS-1:0] stage_q       [STAGE_DEPTH];
  logic [STAGE_BITS-1:0] stage_count_q;
  logic                  land_q;

  logic [ SLOT_BITS-1:0] stage_d       [STAGE_DEPTH];
  logic [STAGE_BITS-1:0] stage_count_d;
  logic                  push_stage;

  always_comb begin
    stage_d       = stage_q;
    stage_count_d = stage_count_q;

    if (pop) begin
      stage_d[0]    = stage_q[1];
      stage_count_d = stage_count_d - 1'b1;
    end

    if (land_q) begin
      stage_d[stage_count_d[0]] = ram_data;
      stage_count_d             = stage_count_d + 1'b1;
    end

    push_stage = push_valid && (stage_count_d != STAGE_BITS'(STAGE_DEPTH));
    if (push_stage) begin
      stage_d[stage_count_d[0]] = push_slot;
      stage_count_d             = stage_count_d + 1'b1;
    end
  end

  assign ram_push   = push_valid && !push_stage;
  assign ram_read   = (ram_count_q != '0) && (stage_count_d != STAGE_BITS'(STAGE_DEPTH));
  assign alloc_slot = filling ? fill_q[SLOT_BITS-1:0] : stage_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count_q <= '0;
      land_q        <= 1'b0;
    end else begin
      stage_count_q <= stage_count_d;
      land_q        <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    stage_q <= stage_d;
  end

endmodule
