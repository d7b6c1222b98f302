// ============================================================================
// mr_ibuf_window_count.sv : pending request counts and ranks per entry
// ============================================================================

module mr_ibuf_window_count
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int TARGET_BITS = PORT_BITS + VC_BITS
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic [NUM_ENTRIES-1:0]                  entry_valid,
    input logic [NUM_ENTRIES-1:0]                  entry_routed,
    input logic [NUM_ENTRIES-1:0]                  entry_requested,
    input logic [NUM_ENTRIES-1:0]                  entry_granted,
    input logic [NUM_ENTRIES-1:0][TARGET_BITS-1:0] entry_target,

    // new targets
    input logic [NUM_ENTRIES-1:0] enter_hit,
    input logic [NUM_ENTRIES-1:0] move_hit,
    input logic [TARGET_BITS-1:0] enter_target,
    input logic [TARGET_BITS-1:0] alt_target,
    input logic [NUM_ENTRIES-1:0] route_hit,
    input logic [TARGET_BITS-1:0] result_target,

    // issued request and answers
    input logic                   win_valid,
    input logic                   win_cancel,
    input logic    [TAG_BITS-1:0] win_tag,
    input logic                   gnt_valid [TILE_DIM],
    input mr_gnt_t                gnt       [TILE_DIM],

    output logic [NUM_ENTRIES-1:0] slot_ok,
    output logic [NUM_ENTRIES-1:0] held,
    output logic [NUM_ENTRIES-1:0] promote,

    // stored targets equal to each new target
    output logic [NUM_ENTRIES-1:0] desc_same,
    output logic [NUM_ENTRIES-1:0] result_same
);

  typedef logic [REQ_COUNT_BITS-1:0] count_t;

  // set bits of a vector, saturating at REQ_SLOT_DEPTH
  function automatic count_t count_bits(input logic [NUM_ENTRIES-1:0] bits);
    count_t sum[NUM_ENTRIES];
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      sum[i] = count_t'(bits[i]);
    end
    for (int width = NUM_ENTRIES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (sum[2*i] + sum[2*i+1] >= count_t'(REQ_SLOT_DEPTH)) begin
          sum[i] = count_t'(REQ_SLOT_DEPTH);
        end else begin
          sum[i] = sum[2*i] + sum[2*i+1];
        end
      end
    end
    return sum[0];
  endfunction

  // one-hot of a tag when enabled, through the VC and place halves
  function automatic logic [NUM_ENTRIES-1:0] onehot(input logic enable,
                                                    input logic [TAG_BITS-1:0] tag);
    logic [NUM_VCS-1:0] vc_bits;
    logic [WINDOW_K-1:0] place_bits;
    logic [NUM_ENTRIES-1:0] result;
    vc_bits    = enable ? NUM_VCS'(1) << tag[TAG_BITS-1-:VC_BITS] : '0;
    place_bits = WINDOW_K'(1) << tag[WIN_BITS-1:0];
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      result[e] = vc_bits[e/WINDOW_K] && place_bits[e%WINDOW_K];
    end
    return result;
  endfunction

  count_t                   count_q      [NUM_ENTRIES];
  logic   [NUM_ENTRIES-1:0] pending;
  logic   [NUM_ENTRIES-1:0] counted;

  // --------------------------------------------------------------------------
  // Issued request
  // --------------------------------------------------------------------------
  // The request in its issue cycle is read from win_q here, so that the
  // count rule and the counts see it without a path from the choice.
  logic                     issue_valid;
  logic   [NUM_ENTRIES-1:0] issue_hit;
  logic   [TARGET_BITS-1:0] issue_target;
  logic   [NUM_ENTRIES-1:0] issue_same;

  always_comb begin
    issue_valid  = win_valid && !win_cancel;
    issue_hit    = onehot(issue_valid, win_tag);
    issue_target = entry_target[win_tag];
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      issue_same[e] = issue_valid && (issue_target == entry_target[e]);
    end
  end

  // --------------------------------------------------------------------------
  // Answers per tile column
  // --------------------------------------------------------------------------
  // Both tags of a message come from one slot, so they share the target of
  // tag0 and hold consecutive ranks. The output column of that target is the
  // column of the message, so only its row and VC are looked up.
  localparam int ROW_VC_BITS = TILE_BITS + VC_BITS;

  logic   [NUM_ENTRIES-1:0] named        [   TILE_DIM];
  logic   [NUM_ENTRIES-1:0] answered;
  logic   [  TILE_BITS-1:0] entry_col    [NUM_ENTRIES];
  logic   [ROW_VC_BITS-1:0] row_vc       [NUM_ENTRIES];
  logic   [ROW_VC_BITS-1:0] answer_row_vc[   TILE_DIM];
  count_t                   answer_rank  [   TILE_DIM];

  always_comb begin
    for (int c = 0; c < TILE_DIM; c++) begin
      named[c] = onehot(gnt_valid[c], gnt[c].tag0) |
          onehot(gnt_valid[c] && gnt[c].two, gnt[c].tag1);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_col[e] = port_col(entry_target[e][TARGET_BITS-1-:PORT_BITS]);
      row_vc[e] = {
        port_row(entry_target[e][TARGET_BITS-1-:PORT_BITS]), entry_target[e][VC_BITS-1:0]
      };
      answered[e] = named[entry_col[e]][e];
    end
    for (int c = 0; c < TILE_DIM; c++) begin
      answer_row_vc[c] = row_vc[gnt[c].tag0];
      answer_rank[c]   = count_q[gnt[c].tag0];
    end
  end

  // --------------------------------------------------------------------------
  // Full compares
  // --------------------------------------------------------------------------
  // The set counted is the one that count_q holds in the next cycle: pending
  // requests and the issued one, less those answered now. A routed packet
  // that enters and a packet that moves take their targets from the one
  // read port of the descriptor RAM, so they never meet and share one
  // compare.
  logic   [TARGET_BITS-1:0] desc_target;
  count_t                   desc_count;
  count_t                   result_count;

  always_comb begin
    pending     = entry_valid & entry_requested & ~entry_granted;
    counted     = (pending | issue_hit) & ~answered;
    desc_target = (move_hit != '0) ? alt_target : enter_target;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      desc_same[e]   = entry_target[e] == desc_target;
      result_same[e] = entry_target[e] == result_target;
    end
    desc_count   = count_bits(counted & desc_same);
    result_count = count_bits(counted & result_same);
  end

  // --------------------------------------------------------------------------
  // Updates
  // --------------------------------------------------------------------------
  count_t                   count_update[NUM_ENTRIES];
  count_t                   count_d     [NUM_ENTRIES];
  logic   [NUM_ENTRIES-1:0] fresh;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic   hit;
      logic   two;
      count_t rank;
      count_t drop;

      hit  = gnt_valid[entry_col[e]] && (answer_row_vc[entry_col[e]] == row_vc[e]);
      two  = gnt[entry_col[e]].two;
      rank = answer_rank[entry_col[e]];

      // An entry that has not requested counts every answer of its target,
      // a requested one only those ranked ahead of it. The issued entry is
      // not requested yet, so its rank is its count less every answer.
      drop = '0;
      if (hit && !entry_requested[e]) begin
        drop = two ? count_t'(2) : count_t'(1);
      end else if (hit) begin
        drop = count_t'(rank < count_q[e]) + count_t'(two && ((rank + 1'b1) < count_q[e]));
      end

      count_update[e] = count_q[e] - drop;
      if (!entry_requested[e] && !issue_hit[e] && issue_same[e]) begin
        count_update[e] = count_update[e] + 1'b1;
      end

      fresh[e]   = enter_hit[e] || route_hit[e] || move_hit[e];
      count_d[e] = count_update[e];
      if (enter_hit[e]) begin
        count_d[e] = desc_count;
      end else if (route_hit[e]) begin
        count_d[e] = result_count;
      end else if (move_hit[e]) begin
        count_d[e] = desc_count;
      end

      // A compare never concerns a pending entry, so the promote flag is
      // taken from the update and the new targets end at count_q.
      slot_ok[e] = (count_q[e] + count_t'(issue_same[e])) < count_t'(REQ_SLOT_DEPTH);
      held[e]    = pending[e] && (count_q[e] != '0);
      promote[e] = held[e] && (count_update[e] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (fresh[e] || (entry_valid[e] && entry_routed[e])) begin
          count_q[e] <= count_d[e];
        end
      end
    end
  end

endmodule
