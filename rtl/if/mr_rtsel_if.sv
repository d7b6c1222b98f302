// ============================================================================
// mr_rtsel_if.sv : chosen port and phase, adapt to vcsel
// ============================================================================

interface mr_rtsel_if;
  import mr_pkg::*;

  logic                       valid;
  logic [   VC_BITS-1:0]      in_vc;

  // head fields passed on
  logic                       cls;
  logic                       nonminimal;
  logic [GROUP_BITS-1:0]      inter_group;
  logic                       revised;

  // routing phase, none set is the source phase
  logic                       eject;
  logic                       dest;
  logic                       inter;

  // chosen port, routable clear when no candidate is usable
  logic                       routable;
  logic [ PORT_BITS-1:0]      port;

  // switch configuration
  logic [ NUM_PORTS-1:0][1:0] roles;

  modport adapt(
      output valid,
      output in_vc,
      output cls,
      output nonminimal,
      output inter_group,
      output revised,
      output eject,
      output dest,
      output inter,
      output routable,
      output port,
      output roles
  );

  modport vcsel(
      input valid,
      input in_vc,
      input cls,
      input nonminimal,
      input inter_group,
      input revised,
      input eject,
      input dest,
      input inter,
      input routable,
      input port,
      input roles
  );
endinterface
