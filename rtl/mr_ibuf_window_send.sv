// ============================================================================
// mr_ibuf_window_send.sv : dispatch choice and fast start
// ============================================================================

module mr_ibuf_window_send
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_BUFS    = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS    = 1 + TILE_BITS,
    localparam int NUM_PAIRS   = WINDOW_K * (WINDOW_K - 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic [NUM_ENTRIES-1:0]                entry_class,
    input logic [NUM_ENTRIES-1:0][ BUF_BITS-1:0] entry_buf,
    input logic [NUM_ENTRIES-1:0]                room_fit,
    input logic [NUM_ENTRIES-1:0]                room_fit_next,
    input logic [NUM_ENTRIES-1:0]                drop_cand,
    input logic [NUM_ENTRIES-1:0]                granted_live,
    input logic [NUM_ENTRIES-1:0]                granted_new,
    input logic [    NUM_VCS-1:0][NUM_PAIRS-1:0] older,

    // grants, per tile column
    input logic    gnt_valid[TILE_DIM],
    input mr_gnt_t gnt      [TILE_DIM],

    // read engine and room
    input logic                queue_space,
    input logic                engine_idle,
    input logic                queue_empty,
    input logic                busy_valid,
    input logic [BUF_BITS-1:0] busy_buf,

    // registered choice
    output logic                choice_valid,
    output logic                choice_drop,
    output logic [TAG_BITS-1:0] choice_tag
);

  // place a of a VC entered before place b
  function automatic logic place_before(input logic [NUM_PAIRS-1:0] pairs, input int a,
                                        input int b);
    int low;
    int high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return pairs[low*(2*WINDOW_K-low-1)/2+(high-low-1)] ^ (a > b);
  endfunction

  // index of the lowest set bit, by a tree of halves
  function automatic logic [TAG_BITS-1:0] lowest(input logic [NUM_ENTRIES-1:0] bits);
    logic [NUM_ENTRIES-1:0] any;
    logic [   TAG_BITS-1:0] index[NUM_ENTRIES];
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      any[i]   = bits[i];
      index[i] = '0;
    end
    for (int level = 0; level < TAG_BITS; level++) begin
      for (int i = 0; i < (NUM_ENTRIES >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : (index[2*i+1] | (TAG_BITS'(1) << level));
        any[i]   = any[2*i] | any[2*i+1];
      end
    end
    return any[0] ? index[0] : '0;
  endfunction

  // --------------------------------------------------------------------------
  // Offer of the registered choice
  // --------------------------------------------------------------------------
  logic                   choice_valid_q;
  logic                   choice_drop_q;
  logic                   choice_fast_q;
  logic [   TAG_BITS-1:0] choice_tag_q;

  logic                   take;
  logic                   take_send;
  logic                   take_turn;
  logic [   BUF_BITS-1:0] take_buf;
  logic [NUM_ENTRIES-1:0] taken;

  always_comb begin
    take      = choice_valid_q && queue_space;
    take_send = take && !choice_drop_q;
    take_turn = take_send && !choice_fast_q;
    take_buf  = entry_buf[choice_tag_q];
    taken     = take ? (NUM_ENTRIES'(1) << choice_tag_q) : '0;
  end

  // --------------------------------------------------------------------------
  // Candidates per row buffer
  // --------------------------------------------------------------------------
  // Within an input VC the granted packets of one row buffer leave in the
  // order they entered. Across VCs each row buffer serves the VCs in turn,
  // and the VC whose turn it is holds the buffer until its packet fits. A
  // grant taken in this cycle is seen one cycle later, and it holds back a
  // younger candidate of its VC and row buffer meanwhile. The buffer of a
  // packet taken now offers nothing, because its reservation lands only in
  // the next cycle.
  logic [NUM_ENTRIES-1:0]               first;
  logic [NUM_ENTRIES-1:0]               behind;
  logic [NUM_ENTRIES-1:0][NUM_BUFS-1:0] first_hot;
  logic [   NUM_BUFS-1:0][ NUM_VCS-1:0] buf_vcs;
  logic [    NUM_VCS-1:0][NUM_BUFS-1:0] vc_turn;
  logic [    VC_BITS-1:0]               turn_q    [NUM_BUFS];
  logic [NUM_ENTRIES-1:0]               ready;

  always_comb begin
    first  = granted_live;
    behind = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int low = 0; low < WINDOW_K; low++) begin
        for (int high = low + 1; high < WINDOW_K; high++) begin
          logic same;
          logic low_first;
          same = entry_buf[v*WINDOW_K+low] == entry_buf[v*WINDOW_K+high];
          low_first = place_before(older[v], low, high);
          if (same && granted_live[v*WINDOW_K+low] && granted_live[v*WINDOW_K+high]) begin
            if (low_first) begin
              first[v*WINDOW_K+high] = 1'b0;
            end else begin
              first[v*WINDOW_K+low] = 1'b0;
            end
          end
          if (same && granted_new[v*WINDOW_K+low] && low_first) begin
            behind[v*WINDOW_K+high] = 1'b1;
          end
          if (same && granted_new[v*WINDOW_K+high] && !low_first) begin
            behind[v*WINDOW_K+low] = 1'b1;
          end
        end
      end
    end

    // row buffer of each first packet, decoded by class and column
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic [NUM_CLASSES-1:0] class_first;
      logic [   TILE_DIM-1:0] col_hot;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        class_first[k] = first[e] && (entry_buf[e][BUF_BITS-1] == 1'(k));
      end
      for (int c = 0; c < TILE_DIM; c++) begin
        col_hot[c] = entry_buf[e][TILE_BITS-1:0] == TILE_BITS'(c);
      end
      for (int k = 0; k < NUM_CLASSES; k++) begin
        for (int c = 0; c < TILE_DIM; c++) begin
          first_hot[e][k*TILE_DIM+c] = class_first[k] && col_hot[c];
        end
      end
    end

    for (int b = 0; b < NUM_BUFS; b++) begin
      logic [NUM_VCS-1:0] after;
      logic [NUM_VCS-1:0] turn;
      logic               seen;
      for (int v = 0; v < NUM_VCS; v++) begin
        buf_vcs[b][v] = 1'b0;
        for (int p = 0; p < WINDOW_K; p++) begin
          buf_vcs[b][v] = buf_vcs[b][v] || first_hot[v*WINDOW_K+p][b];
        end
        after[v] = buf_vcs[b][v] && (VC_BITS'(v) >= turn_q[b]);
      end
      after = (after != '0) ? after : buf_vcs[b];
      seen  = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        turn[v] = after[v] && !seen;
        seen    = seen || after[v];
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_turn[v][b] = turn[v];
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ready[e] = first[e] && vc_turn[e/WINDOW_K][entry_buf[e]] && room_fit_next[e] && !behind[e]
                 && !taken[e] && !(take_send && (entry_buf[e] == take_buf));
    end
  end

  // --------------------------------------------------------------------------
  // Dispatch choice
  // --------------------------------------------------------------------------
  // Drops go first, lowest tag first. Ready packets, at most one per row
  // buffer, are taken round-robin from the entry after the last one sent.
  // The pointer of a take in this cycle already counts.
  logic [NUM_ENTRIES-1:0] drops;
  logic                   drop_any;
  logic [NUM_ENTRIES-1:0] ready_after;
  logic [NUM_ENTRIES-1:0] ready_from;
  logic [   TAG_BITS-1:0] ready_entry;
  logic [   TAG_BITS-1:0] drop_entry;
  logic [   TAG_BITS-1:0] last_q;
  logic [   TAG_BITS-1:0] last;

  logic [    NUM_VCS-1:0] vc_after;
  logic [    NUM_VCS-1:0] vc_last;
  logic [   WINDOW_K-1:0] place_after;

  always_comb begin
    last = take_turn ? choice_tag_q : last_q;
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_after[v] = VC_BITS'(v) > last[TAG_BITS-1-:VC_BITS];
      vc_last[v]  = VC_BITS'(v) == last[TAG_BITS-1-:VC_BITS];
    end
    for (int p = 0; p < WINDOW_K; p++) begin
      place_after[p] = WIN_BITS'(p) > last[WIN_BITS-1:0];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ready_after[e] = ready[e] && (vc_after[e/WINDOW_K] || (vc_last[e/WINDOW_K]
                                                              && place_after[e%WINDOW_K]));
    end
    ready_from  = (ready_after != '0) ? ready_after : ready;
    ready_entry = lowest(ready_from);

    drops       = drop_cand & ~taken;
    drop_any    = drops != '0;
    drop_entry  = lowest(drops);
  end

  // --------------------------------------------------------------------------
  // Fast start
  // --------------------------------------------------------------------------
  // With the read engine idle and nothing granted, a grant is written into
  // choice_q in the cycle it arrives. It is refused when tag1 of the message
  // is older in the same input VC, because that packet must leave first.
  logic [TILE_DIM-1:0] fast_ok;
  logic                fast_valid;
  logic [TAG_BITS-1:0] fast_entry;

  always_comb begin
    fast_entry = '0;
    for (int c = TILE_DIM - 1; c >= 0; c--) begin
      logic [ TAG_BITS-1:0] tag0;
      logic [ TAG_BITS-1:0] tag1;
      logic [NUM_PAIRS-1:0] vc_older;
      logic                 older_behind;
      tag0 = gnt[c].tag0;
      tag1 = gnt[c].tag1;
      vc_older = older[tag0[TAG_BITS-1-:VC_BITS]];
      older_behind = 1'b0;
      for (int p = 0; p < WINDOW_K; p++) begin
        for (int q = 0; q < WINDOW_K; q++) begin
          if ((p != q) && (tag1[WIN_BITS-1:0] == WIN_BITS'(p))
              && (tag0[WIN_BITS-1:0] == WIN_BITS'(q))) begin
            older_behind = place_before(vc_older, p, q);
          end
        end
      end
      older_behind = older_behind && gnt[c].two
                     && (tag1[TAG_BITS-1-:VC_BITS] == tag0[TAG_BITS-1-:VC_BITS]);
      fast_ok[c] = gnt_valid[c] && !gnt[c].drop && !gnt[c].deny && room_fit[tag0]
                   && !(busy_valid && (busy_buf == {entry_class[tag0], TILE_BITS'(c)}))
                   && !older_behind;
      if (fast_ok[c]) begin
        fast_entry = tag0;
      end
    end
    fast_valid = engine_idle && queue_empty && (granted_live == '0) && !drop_any && (fast_ok != '0);
  end

  // --------------------------------------------------------------------------
  // Choice register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice_valid_q <= 1'b0;
      choice_drop_q  <= 1'b0;
      choice_fast_q  <= 1'b0;
      choice_tag_q   <= '0;
    end else begin
      choice_valid_q <= fast_valid || drop_any || (ready != '0);
      choice_drop_q  <= !fast_valid && drop_any;
      choice_fast_q  <= fast_valid;
      choice_tag_q   <= fast_valid ? fast_entry : (drop_any ? drop_entry : ready_entry);
    end
  end

  assign choice_valid = choice_valid_q;
  assign choice_drop  = choice_drop_q;
  assign choice_tag   = choice_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        turn_q[b] <= '0;
      end
    end else if (take_turn) begin
      last_q <= choice_tag_q;
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (take_buf == BUF_BITS'(b)) begin
          turn_q[b] <= VC_BITS'(choice_tag_q / WINDOW_K) + 1'b1;
        end
      end
    end
  end

endmodule
