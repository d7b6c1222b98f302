// ============================================================================
// mr_credit_if.sv : downstream credit counters and allocator charges
// ============================================================================

interface mr_credit_if;
  import mr_pkg::*;

  logic [CREDIT_BITS-1:0]      cnt_res       [NUM_VCS];
  logic [CREDIT_BITS-1:0]      cnt_shared;
  logic                        port_up;

  logic                        charge_valid;
  logic [    VC_BITS-1:0]      charge_vc;
  logic                        charge_pool;
  logic [ FLITS_BITS-1:0]      charge_flits;
  logic                        epoch;

  // ordered packets of each bank in the grant on the column grant bus
  logic [  NUM_BANKS-1:0][1:0] order_granted;

  // metric terms, registered in mr_col
  logic [  TERM_BITS-1:0]      unsent;
  logic [  TERM_BITS-1:0]      waiting;

  modport tx(
      output cnt_res,
      output cnt_shared,
      output port_up,
      input charge_valid,
      input charge_vc,
      input charge_pool,
      input charge_flits,
      input epoch,
      input order_granted,
      input unsent,
      input waiting
  );

  modport col(
      input cnt_res,
      input cnt_shared,
      input port_up,
      output charge_valid,
      output charge_vc,
      output charge_pool,
      output charge_flits,
      output epoch,
      output order_granted,
      output unsent,
      output waiting
  );
endinterface
