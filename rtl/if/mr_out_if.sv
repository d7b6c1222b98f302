// ============================================================================
// mr_out_if.sv : output arbiter to output stage, valid and ready
// ============================================================================

interface mr_out_if;
  import mr_pkg::*;

  logic         valid;
  mr_fab_flit_t flit;
  logic         ready;

  modport col(output valid, output flit, input ready);

  modport tx(input valid, input flit, output ready);
endinterface
