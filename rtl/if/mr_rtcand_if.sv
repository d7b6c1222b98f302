// ============================================================================
// mr_rtcand_if.sv : table read results, route to adapt
// ============================================================================

interface mr_rtcand_if;
  import mr_pkg::*;

  logic                                  valid;
  logic            [   VC_BITS-1:0]      in_vc;

  // head fields passed on
  logic                                  cls;
  logic                                  nonminimal;
  logic            [GROUP_BITS-1:0]      inter_group;
  logic                                  revised;

  // routing case, none set is the source phase
  logic                                  eject;
  logic                                  dest;
  logic                                  inter;

  // table entries of this head
  // Hop counts are carried for the adaptive costing.
  /* verilator lint_off UNUSEDSIGNAL */
  mr_group_entry_t                       group_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  mr_port_entry_t                        switch_entry;
  mr_port_entry_t                        endpoint_entry;

  // switch configuration
  logic            [ NUM_PORTS-1:0][1:0] roles;
  logic            [ NUM_PORTS-1:0]      port_mask;

  modport route(
      output valid,
      output in_vc,
      output cls,
      output nonminimal,
      output inter_group,
      output revised,
      output eject,
      output dest,
      output inter,
      output group_entry,
      output switch_entry,
      output endpoint_entry,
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
      input eject,
      input dest,
      input inter,
      input group_entry,
      input switch_entry,
      input endpoint_entry,
      input roles,
      input port_mask
  );
endinterface
