// ============================================================================
// mr_tile_slot.sv : one four-deep request slot with its age
// ============================================================================

module mr_tile_slot
  import mr_pkg::*;
#(
    localparam int DEPTH       = REQ_SLOT_DEPTH,
    localparam int HOLD_CYCLES = LANE_GNT_CYCLES + 1,
    localparam int HOLD_BITS   = $clog2(HOLD_CYCLES + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         push,
    input  logic      [      LEN_BITS-1:0]               push_length,
    input  logic      [      TAG_BITS-1:0]               push_tag,
    input  logic                                         push_has_alt,
    input  mr_order_t                                    push_order,
    input  logic                                         mark,
    input  logic                                         forward,
    input  logic                                         direct,
    input  logic                                         cgnt_two,
    input  logic                                         cgnt_pool,
    input  logic                                         cgnt_epoch,
    input  logic                                         cgnt_drop,
    input  logic                                         cgnt_deny,
    input  logic                                         cancel,
    input  logic      [      TAG_BITS-1:0]               cancel_tag,
    output logic      [REQ_COUNT_BITS-1:0]               count,
    output logic      [REQ_COUNT_BITS-1:0]               granted,
    output logic      [         DEPTH-1:0][LEN_BITS-1:0] length,
    output logic      [         DEPTH-1:0][TAG_BITS-1:0] tag,
    output logic      [         DEPTH-1:0]               has_alt,
    output mr_order_t [         DEPTH-1:0]               order,
    output logic      [      AGE_BITS-1:0]               age,
    output logic                                         masked,
    output logic                                         deny_go,
    output logic      [         DEPTH-1:0]               cancelled,
    output logic                                         settled,
    output mr_gnt_t                                      head_gnt
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Entries sit in request order, granted ones first. A grant waiting for
  // return keeps its record on its first entry.
  typedef struct packed {
    logic two;
    logic pool;
    logic epoch;
    logic drop;
    logic deny;
  } grant_rec_t;

  typedef logic [REQ_COUNT_BITS-1:0] count_t;
  typedef logic [REQ_INDEX_BITS-1:0] index_t;

  count_t                                   count_q;
  count_t                                   granted_q;
  logic       [ AGE_BITS-1:0]               age_q;
  logic       [    DEPTH-1:0][LEN_BITS-1:0] length_q;
  logic       [    DEPTH-1:0][TAG_BITS-1:0] tag_q;
  logic       [    DEPTH-1:0]               has_alt_q;
  mr_order_t  [    DEPTH-1:0]               order_q;
  grant_rec_t [    DEPTH-1:0]               rec_q;
  logic       [    DEPTH-1:0]               cancel_q;
  logic       [HOLD_BITS-1:0]               hold_q;

  count_t                                   count_d;
  count_t                                   granted_d;
  logic       [ AGE_BITS-1:0]               age_d;
  logic       [    DEPTH-1:0][LEN_BITS-1:0] length_d;
  logic       [    DEPTH-1:0][TAG_BITS-1:0] tag_d;
  logic       [    DEPTH-1:0]               has_alt_d;
  mr_order_t  [    DEPTH-1:0]               order_d;
  grant_rec_t [    DEPTH-1:0]               rec_d;
  logic       [    DEPTH-1:0]               cancel_d;
  logic       [HOLD_BITS-1:0]               hold_d;

  // after the return pop
  logic       [    DEPTH-1:0][LEN_BITS-1:0] length_kept;
  logic       [    DEPTH-1:0][TAG_BITS-1:0] tag_kept;
  logic       [    DEPTH-1:0]               has_alt_kept;
  mr_order_t  [    DEPTH-1:0]               order_kept;
  grant_rec_t [    DEPTH-1:0]               rec_kept;
  logic       [    DEPTH-1:0]               cancel_kept;
  count_t                                   count_kept;
  count_t                                   granted_kept;

  grant_rec_t                               new_rec;
  count_t                                   pop_count;
  index_t                                   deny_index;
  index_t                                   first_index;
  logic                                     deny_first;
  logic                                     restart;
  logic                                     cancel_hit;

  assign new_rec = '{
          two: cgnt_two,
          pool: cgnt_pool,
          epoch: cgnt_epoch,
          drop: cgnt_drop,
          deny: cgnt_deny
      };

  localparam grant_rec_t DENY_REC = '{
      two: 1'b0,
      pool: 1'b0,
      epoch: 1'b0,
      drop: 1'b0,
      deny: 1'b1
  };

  // --------------------------------------------------------------------------
  // Cancel hold
  // --------------------------------------------------------------------------
  // A cancel takes the slot off its lane at once. The cancelled entries are
  // decided only after HOLD_CYCLES, when every column grant that an earlier
  // lane could still produce has arrived. A cancel that comes while the slot
  // is already off the lane joins that hold.
  assign masked  = (hold_q != '0) || (cancel_q != '0);
  assign deny_go = (hold_q == '0) && (cancel_q != '0) && !mark && !direct;

  // --------------------------------------------------------------------------
  // Return pop
  // --------------------------------------------------------------------------
  always_comb begin
    if (forward) begin
      pop_count = rec_q[0].two ? count_t'(2) : count_t'(1);
    end else if (direct) begin
      pop_count = cgnt_two ? count_t'(2) : count_t'(1);
    end else begin
      pop_count = '0;
    end

    length_kept  = length_q;
    tag_kept     = tag_q;
    has_alt_kept = has_alt_q;
    order_kept   = order_q;
    rec_kept     = rec_q;
    cancel_kept  = cancel_q;
    for (int k = 0; k < DEPTH; k++) begin
      if (k + int'(pop_count) < DEPTH) begin
        length_kept[k]  = length_q[k+int'(pop_count)];
        tag_kept[k]     = tag_q[k+int'(pop_count)];
        has_alt_kept[k] = has_alt_q[k+int'(pop_count)];
        order_kept[k]   = order_q[k+int'(pop_count)];
        rec_kept[k]     = rec_q[k+int'(pop_count)];
        cancel_kept[k]  = cancel_q[k+int'(pop_count)];
      end else begin
        cancel_kept[k] = 1'b0;
      end
    end

    count_kept   = count_q - pop_count;
    granted_kept = forward ? granted_q - pop_count : granted_q;
  end

  // --------------------------------------------------------------------------
  // Denial choice
  // --------------------------------------------------------------------------
  // Only ungranted entries hold a cancel, so the first set bit is the first
  // cancelled request.
  always_comb begin
    first_index = index_t'(granted_kept);
    deny_index  = '0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (cancel_kept[k]) begin
        deny_index = index_t'(k);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next state: grant or denial, then cancel and request
  // --------------------------------------------------------------------------
  always_comb begin
    length_d   = length_kept;
    tag_d      = tag_kept;
    has_alt_d  = has_alt_kept;
    order_d    = order_kept;
    rec_d      = rec_kept;
    cancel_d   = cancel_kept;
    granted_d  = granted_kept;
    deny_first = 1'b0;

    if (mark) begin
      rec_d[first_index] = new_rec;
      granted_d = granted_kept + (cgnt_two ? count_t'(2) : count_t'(1));
    end else if (deny_go) begin
      // The denied entry moves up to the first ungranted place and the
      // entries between shift back by one. An earlier first ungranted
      // request therefore stays first and keeps its age.
      for (int k = 0; k < DEPTH; k++) begin
        if (index_t'(k) == first_index) begin
          length_d[k]  = length_kept[deny_index];
          tag_d[k]     = tag_kept[deny_index];
          has_alt_d[k] = has_alt_kept[deny_index];
          order_d[k]   = order_kept[deny_index];
          cancel_d[k]  = 1'b0;
          rec_d[k]     = DENY_REC;
        end else if ((index_t'(k) > first_index) && (index_t'(k) <= deny_index)) begin
          length_d[k]  = length_kept[index_t'(k-1)];
          tag_d[k]     = tag_kept[index_t'(k-1)];
          has_alt_d[k] = has_alt_kept[index_t'(k-1)];
          order_d[k]   = order_kept[index_t'(k-1)];
          cancel_d[k]  = cancel_kept[index_t'(k-1)];
        end
      end
      deny_first = deny_index == first_index;
      granted_d  = granted_kept + count_t'(1);
    end

    for (int k = 0; k < DEPTH; k++) begin
      if ((count_t'(k) < granted_d) || (count_t'(k) >= count_kept)) begin
        cancel_d[k] = 1'b0;
      end
    end

    cancel_hit = 1'b0;
    if (cancel) begin
      for (int k = 0; k < DEPTH; k++) begin
        if ((count_t'(k) >= granted_d) && (count_t'(k) < count_kept) && (tag_d[k] == cancel_tag)) begin
          cancel_d[k] = 1'b1;
          cancel_hit  = 1'b1;
        end
      end
    end

    if (hold_q != '0) begin
      hold_d = hold_q - HOLD_BITS'(1);
    end else begin
      hold_d = '0;
    end
    if (cancel_hit && !masked) begin
      hold_d = HOLD_BITS'(HOLD_CYCLES);
    end

    count_d = count_kept;
    if (push) begin
      length_d[index_t'(count_kept)]  = push_length;
      tag_d[index_t'(count_kept)]     = push_tag;
      has_alt_d[index_t'(count_kept)] = push_has_alt;
      order_d[index_t'(count_kept)]   = push_order;
      count_d                         = count_kept + count_t'(1);
    end

    // A new first ungranted request starts at age zero.
    restart = mark | direct | deny_first | (push & (count_q == granted_q));
    if (restart) begin
      age_d = '0;
    end else if (age_q != AGE_MAX) begin
      age_d = age_q + AGE_BITS'(1);
    end else begin
      age_d = age_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      granted_q <= '0;
      age_q     <= '0;
      cancel_q  <= '0;
      hold_q    <= '0;
    end else begin
      count_q   <= count_d;
      granted_q <= granted_d;
      age_q     <= age_d;
      cancel_q  <= cancel_d;
      hold_q    <= hold_d;
    end
  end

  // Payload, qualified by count and granted
  always_ff @(posedge clk) begin
    length_q  <= length_d;
    tag_q     <= tag_d;
    has_alt_q <= has_alt_d;
    order_q   <= order_d;
    rec_q     <= rec_d;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign count = count_q;
  assign granted = granted_q;
  assign length = length_q;
  assign tag = tag_q;
  assign has_alt = has_alt_q;
  assign order = order_q;
  assign age = age_q;
  assign cancelled = cancel_q;
  assign settled = (hold_q == '0) && (cancel_q != '0);

  assign head_gnt = '{
          two: rec_q[0].two,
          tag0: tag_q[0],
          tag1: rec_q[0].two ? tag_q[1] : '0,
          pool: rec_q[0].pool,
          epoch: rec_q[0].epoch,
          drop: rec_q[0].drop,
          deny: rec_q[0].deny
      };

endmodule
