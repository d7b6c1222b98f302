// ============================================================================
// mr_rtreq_if.sv : intake to route pipeline, one head per cycle
// ============================================================================

interface mr_rtreq_if;
  import mr_pkg::*;

  logic                   valid;
  mr_head_t               head;
  logic     [VC_BITS-1:0] in_vc;

  modport rx(output valid, output head, output in_vc);

  modport route(input valid, input head, input in_vc);
endinterface
