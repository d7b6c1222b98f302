// ============================================================================
// mr_col_if.sv : one output's column channels, lanes and grants
// ============================================================================

interface mr_col_if;
  import mr_pkg::*;

  // per tile of the column, indexed by tile row
  mr_lane_t     [    NUM_VCS-1:0] lane       [TILE_DIM];
  logic                           cflit_valid[TILE_DIM];
  mr_fab_flit_t                   cflit      [TILE_DIM];

  logic                           gnt_valid  [TILE_DIM];
  mr_cgnt_t                       gnt        [TILE_DIM];
  logic         [NUM_CLASSES-1:0] room_ret   [TILE_DIM];

  modport col(
      input lane,
      input cflit_valid,
      input cflit,
      output gnt_valid,
      output gnt,
      output room_ret
  );
endinterface
