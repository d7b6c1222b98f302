// ============================================================================
// mr_rtres_if.sv : route pipeline result to input buffer, in head order
// ============================================================================

interface mr_rtres_if;
  import mr_pkg::*;

  logic      valid;
  mr_route_t route;

  modport vcsel(output valid, output route);

  modport ibuf(input valid, input route);
endinterface
