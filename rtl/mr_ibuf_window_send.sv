// ============================================================================
// mr_ibuf_window_send.sv : grant lists per row buffer and dispatch choice
// ============================================================================

module mr_ibuf_window_send
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_BUFS    = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS    = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic [NUM_ENTRIES-1:0] entry_class,
    input logic [NUM_ENTRIES-1:0] room_fit,
    input logic [NUM_ENTRIES-1:0] drop_cand,
    input logic [NUM_ENTRIES-1:0] granted_live,

    // grants, per tile column
    input logic    gnt_valid[TILE_DIM],
    input mr_gnt_t gnt      [TILE_DIM],

    // read engine and room
    input logic                queue_space,
    input logic                engine_idle,
    input logic                queue_empty,
    input logic                busy_valid,
    input logic [BUF_BITS-1:0] busy_buf,

    // dispatch choice
    output logic                sel_drop,
    output logic                sel_push,
    output logic [TAG_BITS-1:0] sel_entry,

    // fast start
    output logic                fast_valid,
    output logic [TAG_BITS-1:0] fast_entry
);

  logic [TAG_BITS-1:0] next_q    [NUM_ENTRIES];
  logic [TAG_BITS-1:0] head_q    [   NUM_BUFS];
  logic [TAG_BITS-1:0] tail_q    [   NUM_BUFS];
  logic [NUM_BUFS-1:0] nonempty_q;

  // --------------------------------------------------------------------------
  // Fast start
  // --------------------------------------------------------------------------
  // With the read engine idle and nothing granted, a grant starts its packet
  // in the cycle it arrives, which keeps grant to first flit at three cycles.
  logic [TILE_DIM-1:0] fast_ok;
  logic                fast_base;
  logic [TILE_BITS-1:0] fast_col;

  always_comb begin
    fast_base  = engine_idle && queue_empty && (granted_live == '0);
    fast_entry = '0;
    fast_col   = '0;
    for (int c = TILE_DIM - 1; c >= 0; c--) begin
      fast_ok[c] = gnt_valid[c] && !gnt[c].drop && !gnt[c].deny && room_fit[gnt[c].tag0]
                   && !(busy_valid && (busy_buf == {entry_class[gnt[c].tag0], TILE_BITS'(c)}));
      if (fast_ok[c]) begin
        fast_entry = gnt[c].tag0;
        fast_col   = TILE_BITS'(c);
      end
    end
    fast_valid = fast_base && (fast_ok != '0);
  end

  // --------------------------------------------------------------------------
  // Dispatch choice
  // --------------------------------------------------------------------------
  // Drops go first, lowest tag first. Otherwise the list heads whose packet
  // fits are served round-robin over the row buffers.
  logic [ NUM_BUFS-1:0] ready;
  logic [ NUM_BUFS-1:0] ready_after;
  logic [ NUM_BUFS-1:0] ready_from;
  logic [ BUF_BITS-1:0] pick_buf;
  logic [ BUF_BITS-1:0] rr_q;
  logic [ TAG_BITS-1:0] drop_entry;
  logic [ NUM_BUFS-1:0] pop;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      ready[b] = nonempty_q[b] && room_fit[head_q[b]]
                 && !(busy_valid && (busy_buf == BUF_BITS'(b)));
      ready_after[b] = ready[b] && (BUF_BITS'(b) >= rr_q);
    end
    ready_from = (ready_after != '0) ? ready_after : ready;
    pick_buf   = '0;
    for (int b = NUM_BUFS - 1; b >= 0; b--) begin
      if (ready_from[b]) begin
        pick_buf = BUF_BITS'(b);
      end
    end

    drop_entry = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (drop_cand[e]) begin
        drop_entry = TAG_BITS'(e);
      end
    end

    sel_drop  = drop_cand != '0;
    sel_push  = (sel_drop || (ready != '0)) && queue_space;
    sel_entry = sel_drop ? drop_entry : head_q[pick_buf];
    pop       = (sel_push && !sel_drop) ? (NUM_BUFS'(1) << pick_buf) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (pop != '0) begin
      rr_q <= pick_buf + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grant lists
  // --------------------------------------------------------------------------
  // A column appends at most one message per cycle, to the list of its class.
  // The tag taken by a fast start stays out of the lists.
  logic [    NUM_BUFS-1:0] append;
  logic [    NUM_BUFS-1:0] append_two;
  logic [    TAG_BITS-1:0] append_first [NUM_BUFS];
  logic [    TAG_BITS-1:0] append_last  [NUM_BUFS];
  logic [    NUM_BUFS-1:0] single;
  logic [    NUM_BUFS-1:0] empty_after;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      append[b]       = 1'b0;
      append_two[b]   = 1'b0;
      append_first[b] = '0;
      append_last[b]  = '0;
    end
    for (int c = 0; c < TILE_DIM; c++) begin
      logic                take_first;
      logic [BUF_BITS-1:0] b;
      b          = {entry_class[gnt[c].tag0], TILE_BITS'(c)};
      take_first = !(fast_valid && (fast_col == TILE_BITS'(c)));
      if (gnt_valid[c] && !gnt[c].drop && !gnt[c].deny && (take_first || gnt[c].two)) begin
        append[b]       = 1'b1;
        append_two[b]   = take_first && gnt[c].two;
        append_first[b] = take_first ? gnt[c].tag0 : gnt[c].tag1;
        append_last[b]  = gnt[c].two ? gnt[c].tag1 : gnt[c].tag0;
      end
    end
    for (int b = 0; b < NUM_BUFS; b++) begin
      single[b]      = head_q[b] == tail_q[b];
      empty_after[b] = !nonempty_q[b] || (pop[b] && single[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        head_q[b] <= '0;
        tail_q[b] <= '0;
      end
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        next_q[e] <= '0;
      end
    end else begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (append[b]) begin
          nonempty_q[b] <= 1'b1;
          tail_q[b]     <= append_last[b];
          if (empty_after[b]) begin
            head_q[b] <= append_first[b];
          end else begin
            next_q[tail_q[b]] <= append_first[b];
            if (pop[b]) begin
              head_q[b] <= next_q[head_q[b]];
            end
          end
          if (append_two[b]) begin
            next_q[append_first[b]] <= append_last[b];
          end
        end else if (pop[b]) begin
          if (single[b]) begin
            nonempty_q[b] <= 1'b0;
          end else begin
            head_q[b] <= next_q[head_q[b]];
          end
        end
      end
    end
  end

endmodule
