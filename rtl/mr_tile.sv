// ============================================================================
// mr_tile.sv : subswitch tile with flat row and column ports
// ============================================================================

module mr_tile
  import mr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TILE_BITS-1:0] col_id,

    // row side, indexed by local input
    input  logic         [TILE_DIM-1:0]                  req_valid,
    input  mr_req_t      [TILE_DIM-1:0]                  req,
    input  logic         [TILE_DIM-1:0]                  flit_valid,
    input  mr_fab_flit_t [TILE_DIM-1:0]                  flit,
    input  logic         [TILE_DIM-1:0][  TILE_BITS-1:0] flit_col,
    output logic         [TILE_DIM-1:0]                  gnt_valid,
    output mr_gnt_t      [TILE_DIM-1:0]                  gnt,
    output logic         [TILE_DIM-1:0][NUM_CLASSES-1:0] room_ret,

    // column side, indexed by local output
    output mr_lane_t     [TILE_DIM-1:0][    NUM_VCS-1:0] lane,
    output logic         [TILE_DIM-1:0]                  cflit_valid,
    output mr_fab_flit_t [TILE_DIM-1:0]                  cflit,
    input  logic         [TILE_DIM-1:0]                  cgnt_valid,
    input  mr_cgnt_t     [TILE_DIM-1:0]                  cgnt,
    input  logic         [TILE_DIM-1:0][NUM_CLASSES-1:0] col_room_ret
);

  // The ports are packed. Verilator 5.052 misplaces the elements of an
  // unpacked array of wide values on the ports of a hierarchical block.

  // --------------------------------------------------------------------------
  // Port arrays
  // --------------------------------------------------------------------------
  logic                           req_valid_in   [TILE_DIM];
  mr_req_t                        req_in         [TILE_DIM];
  logic                           flit_valid_in  [TILE_DIM];
  mr_fab_flit_t                   flit_in        [TILE_DIM];
  logic         [  TILE_BITS-1:0] flit_col_in    [TILE_DIM];
  logic                           gnt_valid_out  [TILE_DIM];
  mr_gnt_t                        gnt_out        [TILE_DIM];
  logic         [NUM_CLASSES-1:0] room_ret_out   [TILE_DIM];

  mr_lane_t     [    NUM_VCS-1:0] lane_out       [TILE_DIM];
  logic                           cflit_valid_out[TILE_DIM];
  mr_fab_flit_t                   cflit_out      [TILE_DIM];
  logic                           cgnt_valid_in  [TILE_DIM];
  mr_cgnt_t                       cgnt_in        [TILE_DIM];
  logic         [NUM_CLASSES-1:0] col_room_in    [TILE_DIM];

  for (genvar k = 0; k < TILE_DIM; k++) begin : g_port
    assign req_valid_in[k]  = req_valid[k];
    assign req_in[k]        = req[k];
    assign flit_valid_in[k] = flit_valid[k];
    assign flit_in[k]       = flit[k];
    assign flit_col_in[k]   = flit_col[k];
    assign gnt_valid[k]     = gnt_valid_out[k];
    assign gnt[k]           = gnt_out[k];
    assign room_ret[k]      = room_ret_out[k];

    assign lane[k]          = lane_out[k];
    assign cflit_valid[k]   = cflit_valid_out[k];
    assign cflit[k]         = cflit_out[k];
    assign cgnt_valid_in[k] = cgnt_valid[k];
    assign cgnt_in[k]       = cgnt[k];
    assign col_room_in[k]   = col_room_ret[k];
  end

  // --------------------------------------------------------------------------
  // Requests and grants
  // --------------------------------------------------------------------------
  mr_tile_slots u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .col_id    (col_id),
      .req_valid (req_valid_in),
      .req       (req_in),
      .cgnt_valid(cgnt_valid_in),
      .cgnt      (cgnt_in),
      .lane      (lane_out),
      .gnt_valid (gnt_valid_out),
      .gnt       (gnt_out)
  );

  // --------------------------------------------------------------------------
  // Flits
  // --------------------------------------------------------------------------
  mr_tile_switch u_switch (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_id      (col_id),
      .flit_valid  (flit_valid_in),
      .flit        (flit_in),
      .flit_col    (flit_col_in),
      .room_ret    (room_ret_out),
      .cflit_valid (cflit_valid_out),
      .cflit       (cflit_out),
      .col_room_ret(col_room_in)
  );

endmodule
