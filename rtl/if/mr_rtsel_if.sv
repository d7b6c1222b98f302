// ============================================================================
// mr_rtsel_if.sv : chosen port and phase, adapt to vcsel
// ============================================================================

interface mr_rtsel_if;
  import mr_pkg::*;

  logic                       valid;
  logic [   VC_BITS-1:0]      in_vc;

  // routing state after this switch
  logic                       cls;
  logic                       nonminimal;
  logic [GROUP_BITS-1:0]      inter_group;
  logic                       revised;
  logic                       ordered;
  logic                       bank;

  // routing phase, none set is the source phase
  logic                       eject;
  logic                       dest;
  logic                       inter;

  // chosen port, routable clear when no candidate is usable
  logic                       routable;
  logic [ PORT_BITS-1:0]      port;

  // routed Valiant here, and whether this is the first local hop
  logic                       valiant;
  logic                       first_hop;

  // best Valiant candidate of a packet that stayed minimal
  logic                       has_alt;
  logic [ PORT_BITS-1:0]      alt_port;
  logic [GROUP_BITS-1:0]      alt_inter_group;

  // switch configuration
  logic [ NUM_PORTS-1:0][1:0] roles;

  modport adapt(
      output valid,
      output in_vc,
      output cls,
      output nonminimal,
      output inter_group,
      output revised,
      output ordered,
      output bank,
      output eject,
      output dest,
      output inter,
      output routable,
      output port,
      output valiant,
      output first_hop,
      output has_alt,
      output alt_port,
      output alt_inter_group,
      output roles
  );

  modport vcsel(
      input valid,
      input in_vc,
      input cls,
      input nonminimal,
      input inter_group,
      input revised,
      input ordered,
      input bank,
      input eject,
      input dest,
      input inter,
      input routable,
      input port,
      input valiant,
      input first_hop,
      input has_alt,
      input alt_port,
      input alt_inter_group,
      input roles
  );
endinterface
