// ============================================================================
// mr_row_if.sv : one input's row bus, request bus and grant returns
// ============================================================================

interface mr_row_if;
  import mr_pkg::*;

  // request bus
  logic                           req_valid;
  mr_req_t                        req;

  // row bus
  logic                           flit_valid;
  mr_fab_flit_t                   flit;
  logic         [  TILE_BITS-1:0] flit_col;

  // per tile of the row, indexed by tile column
  logic                           gnt_valid  [TILE_DIM];
  mr_gnt_t                        gnt        [TILE_DIM];
  logic         [NUM_CLASSES-1:0] room_ret   [TILE_DIM];

  modport ibuf(
      output req_valid,
      output req,
      output flit_valid,
      output flit,
      output flit_col,
      input gnt_valid,
      input gnt,
      input room_ret
  );
endinterface
