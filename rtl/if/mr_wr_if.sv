// ============================================================================
// mr_wr_if.sv : intake to input buffer, flit writes and slot frees
// ============================================================================

interface mr_wr_if;
  import mr_pkg::*;

  // flit write
  logic                  wr_valid;
  logic [   VC_BITS-1:0] wr_vc;
  logic [FLIT_WIDTH-1:0] wr_data;
  logic                  wr_head;
  logic                  wr_tail;
  logic                  wr_err;
  logic                  wr_pool;

  // end the open packet of a VC without a flit
  logic                  trunc_valid;
  logic [   VC_BITS-1:0] trunc_vc;

  // slot released by the buffer
  logic                  free_valid;
  logic [   VC_BITS-1:0] free_vc;
  logic                  free_pool;

  modport rx(
      output wr_valid,
      output wr_vc,
      output wr_data,
      output wr_head,
      output wr_tail,
      output wr_err,
      output wr_pool,
      output trunc_valid,
      output trunc_vc,
      input free_valid,
      input free_vc,
      input free_pool
  );

  modport ibuf(
      input wr_valid,
      input wr_vc,
      input wr_data,
      input wr_head,
      input wr_tail,
      input wr_err,
      input wr_pool,
      input trunc_valid,
      input trunc_vc,
      output free_valid,
      output free_vc,
      output free_pool
  );
endinterface
