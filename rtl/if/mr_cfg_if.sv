// ============================================================================
// mr_cfg_if.sv : one port's configuration, table writes, events and status
// ============================================================================

interface mr_cfg_if;
  import mr_pkg::*;

  // switch identity and port roles
  logic    [   GROUP_BITS-1:0]      my_group;
  logic    [  SWITCH_BITS-1:0]      my_switch;
  logic    [  GCOUNT_BITS-1:0]      group_count;
  logic    [    NUM_PORTS-1:0][1:0] roles;
  logic    [    NUM_PORTS-1:0]      port_mask;

  // this port
  logic    [    SLOT_BITS-1:0]      reserve;
  logic    [  CREDIT_BITS-1:0]      shared;
  logic    [             15:0]      rx_timeout;
  logic    [  CREDIT_BITS-1:0]      gnt_cap;

  // route table writes, same on every port
  logic                             tbl_wr_valid;
  mr_tbl_e                          tbl_wr_sel;
  logic                             tbl_wr_bank;
  logic    [   GROUP_BITS-1:0]      tbl_wr_index;
  logic    [TBL_DATA_BITS-1:0]      tbl_wr_data;
  logic                             tbl_bank;
  logic                             active_bank;

  // status and events
  logic                             port_up;
  mr_ev_t                           rx_ev;
  mr_ev_t                           ibuf_ev;
  mr_ev_t                           col_ev;
  mr_ev_t                           tx_ev;
  logic                             rx_flit_in;
  logic                             rx_pkt_in;
  logic                             tx_flit_out;
  logic                             tx_pkt_out;
  logic                             rt_nonmin;
  logic                             rt_revised;

  modport csr(
      output my_group,
      output my_switch,
      output group_count,
      output roles,
      output port_mask,
      output reserve,
      output shared,
      output rx_timeout,
      output gnt_cap,
      output tbl_wr_valid,
      output tbl_wr_sel,
      output tbl_wr_bank,
      output tbl_wr_index,
      output tbl_wr_data,
      output tbl_bank,
      input active_bank,
      input port_up,
      input rx_ev,
      input ibuf_ev,
      input col_ev,
      input tx_ev,
      input rx_flit_in,
      input rx_pkt_in,
      input tx_flit_out,
      input tx_pkt_out,
      input rt_nonmin,
      input rt_revised
  );

  modport rx(
      input my_group,
      input group_count,
      input roles,
      input reserve,
      input shared,
      input rx_timeout,
      output port_up,
      output rx_ev,
      output rx_flit_in,
      output rx_pkt_in
  );

  modport route(
      input my_group,
      input my_switch,
      input group_count,
      input roles,
      input port_mask,
      input tbl_wr_valid,
      input tbl_wr_sel,
      input tbl_wr_bank,
      input tbl_wr_index,
      input tbl_wr_data,
      input tbl_bank,
      output active_bank,
      output rt_nonmin,
      output rt_revised
  );

  modport ibuf(output ibuf_ev);

  modport col(input gnt_cap, output col_ev);

  modport tx(output tx_ev, output tx_flit_out, output tx_pkt_out);
endinterface
