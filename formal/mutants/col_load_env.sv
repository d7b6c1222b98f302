// ============================================================================
// col_load_env.sv : mr_col_load fed by reset lane registers
// ============================================================================

module col_load_env
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mr_lane_t [NUM_VCS-1:0] lane_d   [TILE_DIM],
    input logic                   gnt_valid[TILE_DIM],
    input mr_cgnt_t               gnt      [TILE_DIM],

    input logic                  charge_valid,
    input logic [FLITS_BITS-1:0] charge_flits,
    input logic                  move,
    input logic                  move_head,
    input logic                  move_tail,
    input logic [  LEN_BITS-1:0] move_length,

    output logic [TERM_BITS-1:0] unsent,
    output logic [TERM_BITS-1:0] waiting
);

  // The lanes leave the tile lane registers, which reset to empty, as in
  // mr_tile_slots. Every other input is left free.
  mr_lane_t [NUM_VCS-1:0] lane_q[TILE_DIM];

  always_ff @(posedge clk) begin
    for (int r = 0; r < TILE_DIM; r++) begin
      if (!rst_n) begin
        lane_q[r] <= '0;
      end else begin
        lane_q[r] <= lane_d[r];
      end
    end
  end

  mr_col_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane        (lane_q),
      .gnt_valid   (gnt_valid),
      .gnt         (gnt),
      .charge_valid(charge_valid),
      .charge_flits(charge_flits),
      .move        (move),
      .move_head   (move_head),
      .move_tail   (move_tail),
      .move_length (move_length),
      .unsent      (unsent),
      .waiting     (waiting)
  );

endmodule
