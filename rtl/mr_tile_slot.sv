// ============================================================================
// mr_tile_slot.sv : one two-deep request slot with its age
// ============================================================================

module mr_tile_slot
  import mr_pkg::*;
(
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
    output logic    [         1:0]               count,
    output logic    [         1:0]               granted,
    output logic    [         1:0][LEN_BITS-1:0] length,
    output logic    [         1:0][TAG_BITS-1:0] tag,
    output logic    [         1:0]               has_alt,
    output logic    [AGE_BITS-1:0]               age,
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

  logic       [         1:0]               count_q;
  logic       [         1:0]               granted_q;
  logic       [AGE_BITS-1:0]               age_q;
  logic       [         1:0][LEN_BITS-1:0] length_q;
  logic       [         1:0][TAG_BITS-1:0] tag_q;
  logic       [         1:0]               has_alt_q;
  grant_rec_t [         1:0]               rec_q;

  logic       [         1:0]               count_d;
  logic       [         1:0]               granted_d;
  logic       [AGE_BITS-1:0]               age_d;
  logic       [         1:0][LEN_BITS-1:0] length_d;
  logic       [         1:0][TAG_BITS-1:0] tag_d;
  logic       [         1:0]               has_alt_d;
  grant_rec_t [         1:0]               rec_d;

  grant_rec_t                              new_rec;
  logic       [         1:0]               pop_count;
  logic       [         1:0]               count_kept;
  logic       [         1:0]               granted_kept;
  logic                                    restart;

  assign new_rec = '{
          two: cgnt_two,
          pool: cgnt_pool,
          epoch: cgnt_epoch,
          drop: cgnt_drop,
          deny: cgnt_deny
      };

  // --------------------------------------------------------------------------
  // Next state: return, then grant, then request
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

    if (pop_count == 2'd1) begin
      length_d[0]  = length_q[1];
      tag_d[0]     = tag_q[1];
      has_alt_d[0] = has_alt_q[1];
      rec_d[0]     = rec_q[1];
    end
    count_kept   = count_q - pop_count;
    granted_kept = forward ? granted_q - pop_count : granted_q;

    granted_d    = granted_kept;
    if (mark) begin
      rec_d[granted_kept[0]] = new_rec;
      granted_d = granted_kept + (cgnt_two ? 2'd2 : 2'd1);
    end

    count_d = count_kept;
    if (push) begin
      length_d[count_kept[0]]  = push_length;
      tag_d[count_kept[0]]     = push_tag;
      has_alt_d[count_kept[0]] = push_has_alt;
      count_d                  = count_kept + 2'd1;
    end

    // A new first ungranted request starts at age zero.
    restart = mark | direct | (push & (count_q == granted_q));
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
    end else begin
      count_q   <= count_d;
      granted_q <= granted_d;
      age_q     <= age_d;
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
