// ============================================================================
// mr_tile_slot.sv : one two-deep request slot with its age
// ============================================================================

module mr_tile_slot
  import mr_pkg::*;
#(
    localparam int HOLD_CYCLES = LANE_GNT_CYCLES + 1,
    localparam int HOLD_BITS   = $clog2(HOLD_CYCLES + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 push,
    input  logic    [LEN_BITS-1:0]               push_length,
    input  logic    [TAG_BITS-1:0]               push_tag,
    input  logic                                 push_has_alt,
    input  logic                                 mark,
    input  logic                                 forward,
    input  logic                                 direct,
    input  logic                                 cgnt_two,
    input  logic                                 cgnt_pool,
    input  logic                                 cgnt_epoch,
    input  logic                                 cgnt_drop,
    input  logic                                 cgnt_deny,
    input  logic                                 cancel,
    input  logic    [TAG_BITS-1:0]               cancel_tag,
    output logic    [         1:0]               count,
    output logic    [         1:0]               granted,
    output logic    [         1:0][LEN_BITS-1:0] length,
    output logic    [         1:0][TAG_BITS-1:0] tag,
    output logic    [         1:0]               has_alt,
    output logic    [AGE_BITS-1:0]               age,
    output logic                                 masked,
    output logic                                 deny_go,
    output logic    [         1:0]               cancelled,
    output logic                                 settled,
    output mr_gnt_t                              head_gnt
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

  logic       [          1:0]               count_q;
  logic       [          1:0]               granted_q;
  logic       [ AGE_BITS-1:0]               age_q;
  logic       [          1:0][LEN_BITS-1:0] length_q;
  logic       [          1:0][TAG_BITS-1:0] tag_q;
  logic       [          1:0]               has_alt_q;
  grant_rec_t [          1:0]               rec_q;
  logic       [          1:0]               cancel_q;
  logic       [HOLD_BITS-1:0]               hold_q;

  logic       [          1:0]               count_d;
  logic       [          1:0]               granted_d;
  logic       [ AGE_BITS-1:0]               age_d;
  logic       [          1:0][LEN_BITS-1:0] length_d;
  logic       [          1:0][TAG_BITS-1:0] tag_d;
  logic       [          1:0]               has_alt_d;
  grant_rec_t [          1:0]               rec_d;
  logic       [          1:0]               cancel_d;
  logic       [HOLD_BITS-1:0]               hold_d;

  grant_rec_t                               new_rec;
  logic       [          1:0]               pop_count;
  logic       [          1:0]               count_kept;
  logic       [          1:0]               granted_kept;
  logic                                     restart;
  logic       [          1:0]               cancel_kept;
  logic                                     deny_first;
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
  // Next state: return, then grant or denial, then cancel and request
  // --------------------------------------------------------------------------
  always_comb begin
    length_d  = length_q;
    tag_d     = tag_q;
    has_alt_d = has_alt_q;
    rec_d     = rec_q;

    if (forward) begin
      pop_count = rec_q[0].two ? 2'd2 : 2'd1;
    end else if (direct) begin
      pop_count = cgnt_two ? 2'd2 : 2'd1;
    end else begin
      pop_count = 2'd0;
    end

    cancel_kept = cancel_q;
    if (pop_count == 2'd1) begin
      length_d[0]  = length_q[1];
      tag_d[0]     = tag_q[1];
      has_alt_d[0] = has_alt_q[1];
      rec_d[0]     = rec_q[1];
      cancel_kept  = {1'b0, cancel_q[1]};
    end else if (pop_count == 2'd2) begin
      cancel_kept = '0;
    end
    count_kept   = count_q - pop_count;
    granted_kept = forward ? granted_q - pop_count : granted_q;

    // Grant or denial
    granted_d    = granted_kept;
    deny_first   = 1'b0;
    if (mark) begin
      rec_d[granted_kept[0]] = new_rec;
      granted_d = granted_kept + (cgnt_two ? 2'd2 : 2'd1);
    end else if (deny_go) begin
      if (cancel_kept[granted_kept[0]]) begin
        deny_first = 1'b1;
        rec_d[granted_kept[0]] = DENY_REC;
        granted_d = granted_kept + 2'd1;
      end else begin
        // The second entry is denied ahead of the first, which stays the
        // first ungranted request and keeps its age.
        length_d    = {length_q[0], length_q[1]};
        tag_d       = {tag_q[0], tag_q[1]};
        has_alt_d   = {has_alt_q[0], has_alt_q[1]};
        cancel_kept = {cancel_kept[0], cancel_kept[1]};
        rec_d[0]    = DENY_REC;
        granted_d   = 2'd1;
      end
    end

    // Only ungranted entries keep a cancel
    for (int k = 0; k < 2; k++) begin
      cancel_d[k] = cancel_kept[k] && (2'(k) >= granted_d) && (2'(k) < count_kept);
    end

    cancel_hit = 1'b0;
    if (cancel) begin
      for (int k = 0; k < 2; k++) begin
        if ((2'(k) >= granted_d) && (2'(k) < count_kept) && (tag_d[k] == cancel_tag)) begin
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
      length_d[count_kept[0]]  = push_length;
      tag_d[count_kept[0]]     = push_tag;
      has_alt_d[count_kept[0]] = push_has_alt;
      count_d                  = count_kept + 2'd1;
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
