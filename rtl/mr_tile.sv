// ============================================================================
// mr_tile.sv : subswitch tile at one row and column of the array
// ============================================================================

module mr_tile
  import mr_pkg::*;
#(
    parameter int ROW = 0,
    parameter int COL = 0
) (
    input logic          clk,
    input logic          rst_n,
          mr_row_if.tile rows [TILE_DIM],
          mr_col_if.tile cols [TILE_DIM]
);

  // --------------------------------------------------------------------------
  // Row side
  // --------------------------------------------------------------------------
  logic                           req_valid [TILE_DIM];
  mr_req_t                        req       [TILE_DIM];
  logic                           flit_valid[TILE_DIM];
  mr_fab_flit_t                   flit      [TILE_DIM];
  logic         [  TILE_BITS-1:0] flit_col  [TILE_DIM];
  logic                           gnt_valid [TILE_DIM];
  mr_gnt_t                        gnt       [TILE_DIM];
  logic         [NUM_CLASSES-1:0] room_ret  [TILE_DIM];

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_row
    assign req_valid[i]           = rows[i].req_valid;
    assign req[i]                 = rows[i].req;
    assign flit_valid[i]          = rows[i].flit_valid;
    assign flit[i]                = rows[i].flit;
    assign flit_col[i]            = rows[i].flit_col;

    assign rows[i].gnt_valid[COL] = gnt_valid[i];
    assign rows[i].gnt[COL]       = gnt[i];
    assign rows[i].room_ret[COL]  = room_ret[i];
  end

  // --------------------------------------------------------------------------
  // Column side
  // --------------------------------------------------------------------------
  mr_lane_t     [    NUM_VCS-1:0] lane        [TILE_DIM];
  logic                           cflit_valid [TILE_DIM];
  mr_fab_flit_t                   cflit       [TILE_DIM];
  logic                           cgnt_valid  [TILE_DIM];
  mr_cgnt_t                       cgnt        [TILE_DIM];
  logic         [NUM_CLASSES-1:0] col_room_ret[TILE_DIM];

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_col
    assign cols[lo].lane[ROW]        = lane[lo];
    assign cols[lo].cflit_valid[ROW] = cflit_valid[lo];
    assign cols[lo].cflit[ROW]       = cflit[lo];

    assign cgnt_valid[lo]            = cols[lo].gnt_valid[ROW];
    assign cgnt[lo]                  = cols[lo].gnt[ROW];
    assign col_room_ret[lo]          = cols[lo].room_ret[ROW];
  end

  // --------------------------------------------------------------------------
  // Requests and grants
  // --------------------------------------------------------------------------
  mr_tile_slots u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .col_id    (TILE_BITS'(COL)),
      .req_valid (req_valid),
      .req       (req),
      .cgnt_valid(cgnt_valid),
      .cgnt      (cgnt),
      .lane      (lane),
      .gnt_valid (gnt_valid),
      .gnt       (gnt)
  );

  // --------------------------------------------------------------------------
  // Flits
  // --------------------------------------------------------------------------
  mr_tile_switch u_switch (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_id      (TILE_BITS'(COL)),
      .flit_valid  (flit_valid),
      .flit        (flit),
      .flit_col    (flit_col),
      .room_ret    (room_ret),
      .cflit_valid (cflit_valid),
      .cflit       (cflit),
      .col_room_ret(col_room_ret)
  );

endmodule
