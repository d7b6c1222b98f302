// ============================================================================
// mr_col_load.sv : granted and waiting flits of one output
// ============================================================================

module mr_col_load
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lanes and grants of the column, by tile row
    input mr_lane_t [NUM_VCS-1:0] lane     [TILE_DIM],
    input logic                   gnt_valid[TILE_DIM],
    input mr_cgnt_t               gnt      [TILE_DIM],

    // charges and hand-offs to mr_tx
    input logic                  charge_valid,
    input logic [FLITS_BITS-1:0] charge_flits,
    input logic                  move,
    input logic                  move_head,
    input logic                  move_tail,
    input logic [  LEN_BITS-1:0] move_length,

    // metric terms
    output logic [TERM_BITS-1:0] unsent,
    output logic [TERM_BITS-1:0] waiting
);

  // --------------------------------------------------------------------------
  // Granted and unsent flits
  // --------------------------------------------------------------------------
  // A packet that leaves short takes its unsent charge with its tail.
  logic [ TERM_BITS-1:0] unsent_q;
  logic [FLITS_BITS-1:0] handed_q;
  logic [  LEN_BITS-1:0] length_q;
  logic [FLITS_BITS-1:0] handed_before;
  logic [  LEN_BITS-1:0] pkt_length;
  logic [FLITS_BITS-1:0] leaving;

  assign handed_before = move_head ? '0 : handed_q;
  assign pkt_length = move_head ? move_length : length_q;
  assign leaving = move_tail ? FLITS_BITS'(pkt_length) + 1'b1 - handed_before : FLITS_BITS'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_q <= '0;
      handed_q <= '0;
      length_q <= '0;
    end else begin
      unsent_q <= unsent_q + TERM_BITS'(charge_valid ? charge_flits : '0)
          - TERM_BITS'(move ? leaving : '0);
      if (move) begin
        handed_q <= handed_before + 1'b1;
        length_q <= pkt_length;
      end
    end
  end

  assign unsent = unsent_q;

  // --------------------------------------------------------------------------
  // Flits waiting on the lanes
  // --------------------------------------------------------------------------
  // A lane still shows a granted request in the cycle its grant is on gnt and
  // in the next one. Only the part of such a lane that the grant left is
  // counted, which relies on the tile taking exactly two cycles to reflect a
  // grant, as mr_tile does.
  logic                 prev_valid_q [TILE_DIM];
  logic [  VC_BITS-1:0] prev_vc_q    [TILE_DIM];
  logic [TILE_BITS-1:0] prev_local_q [TILE_DIM];
  logic                 prev_two_q   [TILE_DIM];
  logic [  NUM_VCS-1:0] hit          [TILE_DIM];
  logic [  NUM_VCS-1:0] hit_two      [TILE_DIM];
  logic [TERM_BITS-1:0] row_sum      [TILE_DIM];
  logic [TERM_BITS-1:0] waiting_next;
  logic [TERM_BITS-1:0] waiting_q;

  function automatic logic [FLITS_BITS-1:0] lane_flits(
      input logic valid, input logic [LEN_BITS-1:0] length0, input logic two_avail,
      input logic [LEN_BITS-1:0] length1, input logic shown_hit, input logic shown_two);
    logic [FLITS_BITS-1:0] first;
    logic [FLITS_BITS-1:0] second;
    first  = FLITS_BITS'(length0) + 1'b1;
    second = two_avail ? FLITS_BITS'(length1) + 1'b1 : '0;
    if (!valid || (shown_hit && shown_two)) begin
      return '0;
    end
    return shown_hit ? second : first + second;
  endfunction

  always_comb begin
    waiting_next = '0;
    for (int r = 0; r < TILE_DIM; r++) begin
      row_sum[r] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        hit[r][v] = gnt_valid[r] && (gnt[r].vc == VC_BITS'(v))
            && (gnt[r].in_local == lane[r][v].in_local);
        hit_two[r][v] = hit[r][v] && gnt[r].two;
        if (prev_valid_q[r] && (prev_vc_q[r] == VC_BITS'(v))
            && (prev_local_q[r] == lane[r][v].in_local)) begin
          hit[r][v]     = 1'b1;
          hit_two[r][v] = prev_two_q[r];
        end
        row_sum[r] = row_sum[r] + TERM_BITS'(lane_flits(
          lane[r][v].valid,
          lane[r][v].length0,
          lane[r][v].two_avail,
          lane[r][v].length1,
          hit[r][v],
          hit_two[r][v]
        ));
      end
      waiting_next = waiting_next + row_sum[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      for (int r = 0; r < TILE_DIM; r++) begin
        prev_valid_q[r] <= 1'b0;
        prev_vc_q[r]    <= '0;
        prev_local_q[r] <= '0;
        prev_two_q[r]   <= 1'b0;
      end
    end else begin
      waiting_q <= waiting_next;
      for (int r = 0; r < TILE_DIM; r++) begin
        prev_valid_q[r] <= gnt_valid[r];
        prev_vc_q[r]    <= gnt[r].vc;
        prev_local_q[r] <= gnt[r].in_local;
        prev_two_q[r]   <= gnt[r].two;
      end
    end
  end

  assign waiting = waiting_q;

endmodule
