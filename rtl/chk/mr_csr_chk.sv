// ============================================================================
// mr_csr_chk.sv : AXI4-Lite, table write and event checks for mr_csr
// ============================================================================

module mr_csr_chk
  import mr_pkg::*;
#(
    parameter int NUM_SOURCES = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_axi_awvalid,
    input logic                                     s_axi_awready,
    input logic   [          15:0]                  s_axi_awaddr,
    input logic                                     s_axi_wvalid,
    input logic                                     s_axi_wready,
    input logic   [          31:0]                  s_axi_wdata,
    input logic                                     s_axi_bvalid,
    input logic                                     s_axi_bready,
    input logic   [           1:0]                  s_axi_bresp,
    input logic                                     s_axi_arvalid,
    input logic                                     s_axi_arready,
    input logic   [          15:0]                  s_axi_araddr,
    input logic                                     s_axi_rvalid,
    input logic                                     s_axi_rready,
    input logic   [          31:0]                  s_axi_rdata,
    input logic   [           1:0]                  s_axi_rresp,
    input logic                                     wr_valid,
    input logic   [          15:0]                  wr_addr,
    input logic                                     rd_valid,
    input mr_ev_t [ NUM_PORTS-1:0][NUM_SOURCES-1:0] ev_in,
    input logic   [ NUM_PORTS-1:0]                  active_bank,
    input logic   [ NUM_PORTS-1:0]                  order_drained,
    input logic   [ NUM_PORTS-1:0]                  port_up,
    input logic   [ NUM_PORTS-1:0]                  rx_buffered,
    input logic   [ NUM_PORTS-1:0][  SLOT_BITS-1:0] reserve,
    input logic   [ NUM_PORTS-1:0][CREDIT_BITS-1:0] shared,
    input logic                                     bank_sel,
    input logic                                     tbl_wr_valid,
    input logic                                     tbl_wr_bank,
    input logic   [           1:0]                  tbl_wr_sel,
    input logic   [GROUP_BITS-1:0]                  tbl_wr_index,
    input logic   [           4:0]                  log_count,
    input logic   [          15:0]                  log_lost,
    input logic   [ NUM_PORTS-1:0]                  log_queue_pop,
    input mr_ev_t [ NUM_PORTS-1:0]                  log_queue_head
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_bvalid && !s_axi_rvalid);

  // --------------------------------------------------------------------------
  // Master side, checks the environment
  // --------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // --------------------------------------------------------------------------
  // Slave side
  // --------------------------------------------------------------------------
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));

  a_b_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> (s_axi_bresp == RESP_OKAY) || (s_axi_bresp == RESP_SLVERR));

  a_r_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> (s_axi_rresp == RESP_OKAY) || (s_axi_rresp == RESP_SLVERR));

  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && (s_axi_rresp == RESP_SLVERR) |-> (s_axi_rdata == '0));

  // one access per channel until its response is taken
  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && s_axi_awready |=> !s_axi_awready);

  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |=> !s_axi_wready);

  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && s_axi_arready |=> !s_axi_arready);

  a_b_blocks_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> !s_axi_awready && !s_axi_wready);

  a_r_blocks_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !s_axi_arready);

  // one register access per request, answered in the next cycles
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |=> !wr_valid && s_axi_bvalid);

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> !rd_valid ##1 s_axi_rvalid);

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  // A table write reaches the route units in the cycle after this strobe is
  // seen here, so no input may use or be about to take the written bank.
  a_tbl_write_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid |-> (tbl_wr_bank != bank_sel) && !(|(active_bank ^ {NUM_PORTS{!tbl_wr_bank}})));

  // A swap is taken in the cycle after the write, and only when every input
  // used the selected bank and had drained the other one in the cycle before
  // the write.
  logic [1:0] swap_ok_q;
  logic       bank_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_ok_q   <= '1;
      bank_prev_q <= 1'b0;
    end else begin
      swap_ok_q   <= {swap_ok_q[0], (active_bank == {NUM_PORTS{bank_sel}}) && (&order_drained)};
      bank_prev_q <= bank_sel;
    end
  end

  a_swap_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_sel != bank_prev_q) |-> swap_ok_q[1])
  else $error("%m: bank swap taken before the previous one had drained");

  a_tbl_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid |-> (tbl_wr_sel == TBL_GROUP) ||
      ((tbl_wr_sel == TBL_SWITCH) && (32'(tbl_wr_index) < SWITCH_ENTRIES)) ||
      ((tbl_wr_sel == TBL_ENDPOINT) && (32'(tbl_wr_index) < ENDPOINT_ENTRIES)));

  // --------------------------------------------------------------------------
  // Port credit
  // --------------------------------------------------------------------------
  // A credit write to a port that is up or still buffers flits is answered
  // SLVERR and leaves the allocation as it was. The history sits in flops of
  // each copy, because Verilator shares the history of a |=> antecedent
  // between the copies of a generate block.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_credit
    logic                   refused_q;
    logic [  SLOT_BITS-1:0] reserve_before_q;
    logic [CREDIT_BITS-1:0] shared_before_q;

    always_ff @(posedge clk) begin
      refused_q <= rst_n && wr_valid && (wr_addr == 16'(16'h1000 + 16'h40 * p))
          && (port_up[p] || rx_buffered[p]);
      reserve_before_q <= reserve[p];
      shared_before_q <= shared[p];
    end

    a_credit_busy_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        refused_q |-> (s_axi_bresp == RESP_SLVERR)
        && (reserve[p] == reserve_before_q) && (shared[p] == shared_before_q))
    else $error("%m: credit write of port %0d taken while up or buffering", p);
  end

  // --------------------------------------------------------------------------
  // Error log
  // --------------------------------------------------------------------------
  a_log_depth :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 5'd16);

  a_lost_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 log_lost >= $past(log_lost));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_queue_pop_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        log_queue_pop[p] |-> log_queue_head[p].valid);

    for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
      a_event_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_in[p][s].valid |-> (ev_in[p][s].code >= EV_BAD_HEAD) &&
          (ev_in[p][s].code <= EV_STRAY_FLIT));
    end
  end

endmodule

bind mr_csr mr_csr_chk #(
    .NUM_SOURCES(NUM_SOURCES)
) u_mr_csr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_awaddr  (s_axi_awaddr),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_wdata   (s_axi_wdata),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_araddr  (s_axi_araddr),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .wr_valid      (wr_valid),
    .wr_addr       (wr_addr),
    .rd_valid      (rd_valid),
    .ev_in         (ev_in),
    .active_bank   (active_bank),
    .order_drained (order_drained),
    .port_up       (port_up),
    .rx_buffered   (rx_buffered),
    .reserve       (reserve_q),
    .shared        (shared_q),
    .bank_sel      (bank_sel_q),
    .tbl_wr_valid  (tbl_wr_valid_q),
    .tbl_wr_bank   (tbl_wr_bank_q),
    .tbl_wr_sel    (tbl_wr_sel_q),
    .tbl_wr_index  (tbl_wr_index_q),
    .log_count     (log_count),
    .log_lost      (log_lost),
    .log_queue_pop (u_errlog.q_pop),
    .log_queue_head(u_errlog.q_head)
);
