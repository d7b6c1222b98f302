// ============================================================================
// mr_rtcand_if.sv : table read results, route to adapt
// ============================================================================

interface mr_rtcand_if;
  import mr_pkg::*;

  logic                                                     valid;
  logic            [           VC_BITS-1:0]                 in_vc;

  // head fields passed on
  logic                                                     cls;
  logic                                                     nonminimal;
  logic            [        GROUP_BITS-1:0]                 inter_group;
  logic                                                     revised;
  logic                                                     ordered;

  // bank that routed the head
  logic                                                     bank;

  // routing case, none set is the source phase
  logic                                                     eject;
  logic                                                     dest;
  logic                                                     inter;

  // adaptive head, at the source switch or at the first local hop
  logic                                                     adaptive;
  logic                                                     first_hop;

  // table entries of this head
  /* verilator lint_off UNUSEDSIGNAL */
  mr_group_entry_t                                          group_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  mr_port_entry_t                                           switch_entry;
  mr_port_entry_t                                           endpoint_entry;

  // Valiant candidates, each with the port and hop count of its group entry
  logic            [VALIANT_CANDIDATES-1:0]                 valiant_valid;
  logic            [VALIANT_CANDIDATES-1:0][GROUP_BITS-1:0] valiant_group;
  logic            [VALIANT_CANDIDATES-1:0][ PORT_BITS-1:0] valiant_port;
  logic            [VALIANT_CANDIDATES-1:0][ HOPS_BITS-1:0] valiant_hops;

  // switch configuration
  logic            [         NUM_PORTS-1:0][           1:0] roles;
  logic            [         NUM_PORTS-1:0]                 port_mask;

  modport route(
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
      output adaptive,
      output first_hop,
      output group_entry,
      output switch_entry,
      output endpoint_entry,
      output valiant_valid,
      output valiant_group,
      output valiant_port,
      output valiant_hops,
      output roles,
      output port_mask
  );

  modport adapt(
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
      input adaptive,
      input first_hop,
      input group_entry,
      input switch_entry,
      input endpoint_entry,
      input valiant_valid,
      input valiant_group,
      input valiant_port,
      input valiant_hops,
      input roles,
      input port_mask
  );
endinterface
