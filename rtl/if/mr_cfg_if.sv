// ============================================================================
// mr_cfg_if.sv : one port's configuration, table writes, events and status
// ============================================================================

interface mr_cfg_if;
  import mr_pkg::*;

  // switch identity and port roles
  logic       [   GROUP_BITS-1:0]      my_group;
  logic       [  SWITCH_BITS-1:0]      my_switch;
  logic       [  GCOUNT_BITS-1:0]      group_count;
  logic       [    NUM_PORTS-1:0][1:0] roles;
  logic       [    NUM_PORTS-1:0]      port_mask;

  // this port
  logic       [    SLOT_BITS-1:0]      reserve;
  logic       [  CREDIT_BITS-1:0]      shared;
  logic       [             15:0]      rx_timeout;
  logic       [  CREDIT_BITS-1:0]      gnt_cap;

  // adaptive routing
  logic       [    BIAS_BITS-1:0]      adapt_bias;
  logic       [    BIAS_BITS-1:0]      adapt_hyst;
  logic       [    LFSR_BITS-1:0]      lfsr_seed;
  logic                                lfsr_load;
  logic       [ TIMEOUT_BITS-1:0]      reroute_timeout;

  // congestion metric and field
  mr_weight_t                          metric_weight;
  logic       [  CREDIT_BITS-1:0]      credit_ref;
  logic       [ TIMEOUT_BITS-1:0]      cong_interval;
  logic                                cong_use_sel;
  logic       [    NUM_PORTS-1:0]      cong_sel;

  // route table writes, same on every port
  logic                                tbl_wr_valid;
  mr_tbl_e                             tbl_wr_sel;
  logic                                tbl_wr_bank;
  logic       [   GROUP_BITS-1:0]      tbl_wr_index;
  logic       [TBL_DATA_BITS-1:0]      tbl_wr_data;
  logic                                tbl_bank;
  logic                                active_bank;
  logic                                order_drained;

  // status and events
  logic                                port_up;
  logic                                rx_buffered;
  mr_ev_t     [  RX_EV_SLOTS-1:0]      rx_ev;
  mr_ev_t                              ibuf_ev;
  mr_ev_t                              col_ev;
  mr_ev_t     [  TX_EV_SLOTS-1:0]      tx_ev;
  logic                                rx_flit_in;
  logic                                rx_pkt_in;
  logic                                tx_flit_out;
  logic                                tx_pkt_out;
  logic                                rt_nonmin;
  logic                                rt_revised;
  logic                                move_nonmin;
  logic                                move_revised;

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
      output adapt_bias,
      output adapt_hyst,
      output lfsr_seed,
      output lfsr_load,
      output reroute_timeout,
      output metric_weight,
      output credit_ref,
      output cong_interval,
      output cong_use_sel,
      output cong_sel,
      output tbl_wr_valid,
      output tbl_wr_sel,
      output tbl_wr_bank,
      output tbl_wr_index,
      output tbl_wr_data,
      output tbl_bank,
      input active_bank,
      input order_drained,
      input port_up,
      input rx_buffered,
      input rx_ev,
      input ibuf_ev,
      input col_ev,
      input tx_ev,
      input rx_flit_in,
      input rx_pkt_in,
      input tx_flit_out,
      input tx_pkt_out,
      input rt_nonmin,
      input rt_revised,
      input move_nonmin,
      input move_revised
  );

  modport rx(
      input my_group,
      input group_count,
      input roles,
      input reserve,
      input shared,
      input rx_timeout,
      output port_up,
      output rx_buffered,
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
      input lfsr_seed,
      input lfsr_load,
      input tbl_wr_valid,
      input tbl_wr_sel,
      input tbl_wr_bank,
      input tbl_wr_index,
      input tbl_wr_data,
      input tbl_bank,
      output active_bank
  );

  modport adapt(input adapt_bias, input adapt_hyst);

  modport vcsel(output rt_nonmin, output rt_revised);

  modport ibuf(
      input reroute_timeout,
      input active_bank,
      output ibuf_ev,
      output move_nonmin,
      output move_revised,
      output order_drained
  );

  modport fabric(input reroute_timeout);

  modport col(input gnt_cap, output col_ev);

  modport tx(
      input metric_weight,
      input credit_ref,
      input cong_interval,
      output tx_ev,
      output tx_flit_out,
      output tx_pkt_out
  );

  modport cong(input roles, input cong_use_sel, input cong_sel);
endinterface
