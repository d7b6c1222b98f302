// ============================================================================
// mr_crret_if.sv : input credit returns and link state to the output stage
// ============================================================================

interface mr_crret_if;
  import mr_pkg::*;

  logic                     valid;
  logic [      VC_BITS-1:0] vc;
  logic                     pool;
  logic [CR_COUNT_BITS-1:0] count;
  logic                     ready;
  logic                     port_up;
  logic                     port_up_next;

  modport rx(
      output valid,
      output vc,
      output pool,
      output count,
      input ready,
      output port_up,
      output port_up_next
  );

  modport tx(
      input valid,
      input vc,
      input pool,
      input count,
      output ready,
      input port_up,
      input port_up_next
  );
endinterface
