// ============================================================================
// mr_csr.sv : configuration registers, tables, counters and error log
// ============================================================================

module mr_csr
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    output logic irq,

    // link retrain requests, for PORT_STATUS
    input logic [NUM_PORTS-1:0] link_reset,

    mr_cfg_if.csr cfg[NUM_PORTS]
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int ADDR_BITS = 16;
  localparam int DATA_BITS = 32;

  localparam logic [31:0] ID_VALUE = 32'h4d52_0001;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_SWITCH_ID = 12'h010;
  localparam logic [11:0] REG_GROUP_COUNT = 12'h014;
  localparam logic [11:0] REG_GNT_CAP = 12'h018;
  localparam logic [11:0] REG_RX_TIMEOUT = 12'h01C;
  localparam logic [11:0] REG_BANK_CTRL = 12'h020;
  localparam logic [11:0] REG_TBL_ADDR = 12'h024;
  localparam logic [11:0] REG_TBL_DATA = 12'h028;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_ERRLOG_STATUS = 12'h040;
  localparam logic [11:0] REG_ERRLOG_DATA = 12'h044;
  localparam logic [11:0] REG_ERRLOG_POP = 12'h048;
  localparam logic [11:0] REG_PORT_ROLE0 = 12'h080;
  localparam logic [11:0] REG_PORT_ROLE1 = 12'h084;
  localparam logic [11:0] REG_PORT_ROLE2 = 12'h088;
  localparam logic [11:0] REG_PORT_ROLE3 = 12'h08C;
  localparam logic [11:0] REG_PORT_MASK_LO = 12'h090;
  localparam logic [11:0] REG_PORT_MASK_HI = 12'h094;

  // port blocks at 0x1000 + 0x40 p, registers by word index
  localparam logic [3:0] PAGE_GLOBAL = 4'h0;
  localparam logic [3:0] PAGE_PORT = 4'h1;
  localparam logic [3:0] PREG_CREDIT = 4'd0;
  localparam logic [3:0] PREG_STATUS = 4'd1;
  localparam int PORT_WORDS = 10;
  localparam int NUM_COUNTERS = 8;
  localparam int COUNT_FIRST = 2;

  // fields and reset values
  localparam int SRC_RX = 0;
  localparam int SRC_IBUF = RX_EV_SLOTS;
  localparam int SRC_COL = RX_EV_SLOTS + 1;
  localparam int SRC_TX = RX_EV_SLOTS + 2;
  localparam int NUM_SOURCES = RX_EV_SLOTS + TX_EV_SLOTS + 2;
  localparam int ROLE_PORTS = 16;
  localparam int MASK_PORTS = 32;
  localparam int LOG_COUNT_BITS = 5;
  localparam int LOG_LOST_BITS = 16;
  localparam logic [GCOUNT_BITS-1:0] GROUP_COUNT_RST = 10'd1;
  localparam logic [CREDIT_BITS-1:0] GNT_CAP_RST = 10'd54;
  localparam logic [CREDIT_BITS-1:0] GNT_CAP_MIN = 10'd18;
  localparam logic [15:0] RX_TIMEOUT_RST = 16'h0400;
  localparam logic [SLOT_BITS-1:0] RESERVE_RST = 9'd16;
  localparam logic [CREDIT_BITS-1:0] SHARED_RST = 10'd384;
  localparam int RESERVE_MIN = 9;

  // --------------------------------------------------------------------------
  // AXI4-Lite channels
  // --------------------------------------------------------------------------
  logic                 wr_valid;
  logic [ADDR_BITS-1:0] wr_addr;
  logic [DATA_BITS-1:0] wr_data;
  logic                 wr_err;
  logic                 rd_valid;
  logic [ADDR_BITS-1:0] rd_addr;
  logic [DATA_BITS-1:0] rd_data;
  logic                 rd_err;

  mr_csr_axi #(
      .ADDR_BITS(ADDR_BITS),
      .DATA_BITS(DATA_BITS)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_err       (wr_err),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .rd_err       (rd_err)
  );

  // Protection and byte strobes carry no meaning for this register map.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_axi;
  assign unused_axi = ^{s_axi_awprot, s_axi_arprot, s_axi_wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Port inputs
  // --------------------------------------------------------------------------
  mr_ev_t [NUM_PORTS-1:0][NUM_SOURCES-1:0] ev_in;
  mr_ev_t [NUM_PORTS-1:0][NUM_SOURCES-1:0] ev_q;
  logic   [NUM_PORTS-1:0]                  port_up;
  logic   [NUM_PORTS-1:0]                  rx_buffered;
  logic   [NUM_PORTS-1:0]                  active_bank;
  logic   [NUM_PORTS-1:0]                  order_drained;
  logic   [NUM_PORTS-1:0]                  flit_in;
  logic   [NUM_PORTS-1:0]                  pkt_in;
  logic   [NUM_PORTS-1:0]                  flit_out;
  logic   [NUM_PORTS-1:0]                  pkt_out;
  logic   [NUM_PORTS-1:0]                  nonmin;
  logic   [NUM_PORTS-1:0]                  revised;
  logic   [NUM_PORTS-1:0]                  flit_in_q;
  logic   [NUM_PORTS-1:0]                  pkt_in_q;
  logic   [NUM_PORTS-1:0]                  flit_out_q;
  logic   [NUM_PORTS-1:0]                  pkt_out_q;
  logic   [NUM_PORTS-1:0]                  nonmin_q;
  logic   [NUM_PORTS-1:0]                  revised_q;
  logic   [NUM_PORTS-1:0]                  moved;
  logic   [NUM_PORTS-1:0]                  moved_rev;
  logic   [NUM_PORTS-1:0]                  moved_q;
  logic   [NUM_PORTS-1:0]                  moved_rev_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    assign ev_in[p][SRC_RX+:RX_EV_SLOTS] = cfg[p].rx_ev;
    assign ev_in[p][SRC_IBUF]            = cfg[p].ibuf_ev;
    assign ev_in[p][SRC_COL]             = cfg[p].col_ev;
    assign ev_in[p][SRC_TX+:TX_EV_SLOTS] = cfg[p].tx_ev;
    assign port_up[p]                    = cfg[p].port_up;
    assign rx_buffered[p]                = cfg[p].rx_buffered;
    assign active_bank[p]                = cfg[p].active_bank;
    assign order_drained[p]              = cfg[p].order_drained;
    assign flit_in[p]                    = cfg[p].rx_flit_in;
    assign pkt_in[p]                     = cfg[p].rx_pkt_in;
    assign flit_out[p]                   = cfg[p].tx_flit_out;
    assign pkt_out[p]                    = cfg[p].tx_pkt_out;
    assign nonmin[p]                     = cfg[p].rt_nonmin;
    assign revised[p]                    = cfg[p].rt_revised;
    assign moved[p]                      = cfg[p].move_nonmin;
    assign moved_rev[p]                  = cfg[p].move_revised;
  end

  // Strobes and events are registered once here, because they arrive from
  // every corner of the array.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q        <= '0;
      flit_in_q   <= '0;
      pkt_in_q    <= '0;
      flit_out_q  <= '0;
      pkt_out_q   <= '0;
      nonmin_q    <= '0;
      revised_q   <= '0;
      moved_q     <= '0;
      moved_rev_q <= '0;
    end else begin
      ev_q        <= ev_in;
      flit_in_q   <= flit_in;
      pkt_in_q    <= pkt_in;
      flit_out_q  <= flit_out;
      pkt_out_q   <= pkt_out;
      nonmin_q    <= nonmin;
      revised_q   <= revised;
      moved_q     <= moved;
      moved_rev_q <= moved_rev;
    end
  end

  // --------------------------------------------------------------------------
  // Bank use
  // --------------------------------------------------------------------------
  // Flags are one cycle late. An input only moves onto the selected bank, and
  // a table write comes at least three cycles after a BANK_CTRL write, so a
  // late flag can refuse a table write but never let one through.
  logic [1:0] any_on_q;
  logic [1:0] all_on_q;
  logic       drained_q;
  logic       bank_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_on_q  <= 2'b11;
      all_on_q  <= 2'b01;
      drained_q <= 1'b1;
    end else begin
      any_on_q  <= {|active_bank, ~&active_bank};
      all_on_q  <= {&active_bank, ~|active_bank};
      drained_q <= &order_drained;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [    GROUP_BITS-1:0]                         group_q;
  logic [   SWITCH_BITS-1:0]                         switch_q;
  logic [   GCOUNT_BITS-1:0]                         group_count_q;
  logic [   CREDIT_BITS-1:0]                         gnt_cap_q;
  logic [   CREDIT_BITS-1:0]                         gnt_cap_use_q;
  logic [              15:0]                         rx_timeout_q;
  logic                                              bank_sel_q;
  logic [    GROUP_BITS-1:0]                         tbl_index_q;
  logic [               1:0]                         tbl_sel_q;
  logic                                              tbl_bank_q;
  logic                                              tbl_wr_valid_q;
  logic [    GROUP_BITS-1:0]                         tbl_wr_index_q;
  logic [               1:0]                         tbl_wr_sel_q;
  logic                                              tbl_wr_bank_q;
  logic [ TBL_DATA_BITS-1:0]                         tbl_wr_data_q;
  logic [               1:0]                         irq_enable_q;
  logic                                              overflow_q;
  logic                                              irq_q;
  logic [     NUM_PORTS-1:0][             1:0]       roles_q;
  logic [     NUM_PORTS-1:0]                         port_mask_q;
  logic [     NUM_PORTS-1:0][   SLOT_BITS-1:0]       reserve_q;
  logic [     NUM_PORTS-1:0][ CREDIT_BITS-1:0]       shared_q;

  // --------------------------------------------------------------------------
  // Counters and error log
  // --------------------------------------------------------------------------
  logic [     NUM_PORTS-1:0][NUM_COUNTERS-1:0]       cnt_clear;
  logic [     NUM_PORTS-1:0][NUM_COUNTERS-1:0][31:0] count;
  logic                                              log_pop;
  logic [LOG_COUNT_BITS-1:0]                         log_count;
  logic [              31:0]                         log_head;
  logic [ LOG_LOST_BITS-1:0]                         log_lost;
  logic                                              log_lost_event;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_counters
    mr_csr_counters #(
        .NUM_SOURCES(NUM_SOURCES)
    ) u_counters (
        .clk          (clk),
        .rst_n        (rst_n),
        .flit_in      (flit_in_q[p]),
        .pkt_in       (pkt_in_q[p]),
        .flit_out     (flit_out_q[p]),
        .pkt_out      (pkt_out_q[p]),
        .nonmin       (nonmin_q[p]),
        .revised      (revised_q[p]),
        .moved_nonmin (moved_q[p]),
        .moved_revised(moved_rev_q[p]),
        .ev           (ev_q[p]),
        .clear        (cnt_clear[p]),
        .count        (count[p])
    );
  end

  mr_csr_errlog #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_errlog (
      .clk       (clk),
      .rst_n     (rst_n),
      .ev        (ev_q),
      .pop       (log_pop),
      .count     (log_count),
      .head      (log_head),
      .lost      (log_lost),
      .lost_event(log_lost_event)
  );

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  function automatic logic global_mapped(input logic [11:0] offset);
    case (offset)
      REG_ID, REG_BUILD, REG_SWITCH_ID, REG_GROUP_COUNT, REG_GNT_CAP, REG_RX_TIMEOUT,
          REG_BANK_CTRL, REG_TBL_ADDR, REG_TBL_DATA, REG_IRQ_STATUS, REG_IRQ_ENABLE,
          REG_ERRLOG_STATUS, REG_ERRLOG_DATA, REG_ERRLOG_POP, REG_PORT_ROLE0, REG_PORT_ROLE1,
          REG_PORT_ROLE2, REG_PORT_ROLE3, REG_PORT_MASK_LO, REG_PORT_MASK_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  logic adapt_wr_hit;
  logic adapt_rd_hit;

  function automatic logic is_global(input logic [ADDR_BITS-1:0] addr, input logic adapt_hit);
    return (addr[15:12] == PAGE_GLOBAL) && (global_mapped(addr[11:0]) || adapt_hit);
  endfunction

  function automatic logic is_port(input logic [ADDR_BITS-1:0] addr);
    return (addr[15:12] == PAGE_PORT) && (32'(addr[11:6]) < NUM_PORTS) &&
        (32'(addr[5:2]) < PORT_WORDS) && (addr[1:0] == 2'b00);
  endfunction

  logic [PORT_IDX_BITS-1:0] wr_port;
  logic [              3:0] wr_reg;
  logic [PORT_IDX_BITS-1:0] rd_port;
  logic [              3:0] rd_reg;

  assign wr_port = wr_addr[6+:PORT_IDX_BITS];
  assign wr_reg  = wr_addr[5:2];
  assign rd_port = rd_addr[6+:PORT_IDX_BITS];
  assign rd_reg  = rd_addr[5:2];

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  logic [  SLOT_BITS-1:0] credit_reserve;
  logic [CREDIT_BITS-1:0] credit_shared;
  logic [           12:0] credit_total;
  logic                   credit_ok;
  logic                   tbl_index_ok;
  logic                   tbl_bank_ok;

  assign credit_reserve = wr_data[8:0];
  assign credit_shared = wr_data[25:16];
  assign credit_total = {1'b0, credit_reserve, 3'b000} + 13'(credit_shared);
  // A pool must never hold more flits than a new allocation, so the write is
  // refused while the port is up or its buffer still holds flits.
  assign credit_ok      = (32'(credit_reserve) >= RESERVE_MIN) &&
      (32'(credit_total) <= IBUF_FLITS) && !port_up[wr_port] && !rx_buffered[wr_port];

  always_comb begin
    case (tbl_sel_q)
      TBL_GROUP:    tbl_index_ok = 1'b1;
      TBL_SWITCH:   tbl_index_ok = (32'(tbl_index_q) < SWITCH_ENTRIES);
      TBL_ENDPOINT: tbl_index_ok = (32'(tbl_index_q) < ENDPOINT_ENTRIES);
      default:      tbl_index_ok = 1'b0;
    endcase
  end

  assign tbl_bank_ok = (tbl_bank_q != bank_sel_q) && !any_on_q[tbl_bank_q];

  // A swap is done once every input routes with the selected bank and has
  // seen the ordered packets it routed with the other bank leave. A new swap
  // is refused until then.
  assign bank_done   = all_on_q[bank_sel_q] && drained_q;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------
  logic                 we_switch_id;
  logic                 we_group_count;
  logic                 we_gnt_cap;
  logic                 we_rx_timeout;
  logic                 we_bank_ctrl;
  logic                 we_tbl_addr;
  logic                 we_tbl_data;
  logic                 we_irq_status;
  logic                 we_irq_enable;
  logic [          3:0] we_role;
  logic [          1:0] we_mask;
  logic [NUM_PORTS-1:0] we_credit;

  always_comb begin
    we_switch_id   = 1'b0;
    we_group_count = 1'b0;
    we_gnt_cap     = 1'b0;
    we_rx_timeout  = 1'b0;
    we_bank_ctrl   = 1'b0;
    we_tbl_addr    = 1'b0;
    we_tbl_data    = 1'b0;
    we_irq_status  = 1'b0;
    we_irq_enable  = 1'b0;
    log_pop        = 1'b0;
    we_role        = '0;
    we_mask        = '0;
    we_credit      = '0;
    cnt_clear      = '0;
    wr_err         = 1'b0;

    // wr_err is only looked at in the write cycle
    if (wr_valid && is_global(wr_addr, adapt_wr_hit)) begin
      case (wr_addr[11:0])
        REG_SWITCH_ID:    we_switch_id = 1'b1;
        REG_GROUP_COUNT:  we_group_count = 1'b1;
        REG_GNT_CAP:      we_gnt_cap = 1'b1;
        REG_RX_TIMEOUT:   we_rx_timeout = 1'b1;
        REG_BANK_CTRL: begin
          we_bank_ctrl = bank_done;
          wr_err       = !bank_done;
        end
        REG_TBL_ADDR:     we_tbl_addr = 1'b1;
        REG_TBL_DATA: begin
          we_tbl_data = tbl_index_ok && tbl_bank_ok;
          wr_err      = !(tbl_index_ok && tbl_bank_ok);
        end
        REG_IRQ_STATUS:   we_irq_status = 1'b1;
        REG_IRQ_ENABLE:   we_irq_enable = 1'b1;
        REG_ERRLOG_POP:   log_pop = 1'b1;
        REG_PORT_ROLE0:   we_role[0] = 1'b1;
        REG_PORT_ROLE1:   we_role[1] = 1'b1;
        REG_PORT_ROLE2:   we_role[2] = 1'b1;
        REG_PORT_ROLE3:   we_role[3] = 1'b1;
        REG_PORT_MASK_LO: we_mask[0] = 1'b1;
        REG_PORT_MASK_HI: we_mask[1] = 1'b1;
        default:          wr_err = !adapt_wr_hit;
      endcase
    end else if (wr_valid && is_port(wr_addr)) begin
      if (wr_reg == PREG_CREDIT) begin
        we_credit[wr_port] = credit_ok;
        wr_err             = !credit_ok;
      end else if (wr_reg == PREG_STATUS) begin
        wr_err = 1'b1;
      end else begin
        cnt_clear[wr_port][3'(wr_reg-4'(COUNT_FIRST))] = 1'b1;
      end
    end else begin
      wr_err = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Global registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q        <= '0;
      switch_q       <= '0;
      group_count_q  <= GROUP_COUNT_RST;
      gnt_cap_q      <= GNT_CAP_RST;
      gnt_cap_use_q  <= GNT_CAP_RST;
      rx_timeout_q   <= RX_TIMEOUT_RST;
      bank_sel_q     <= 1'b0;
      tbl_index_q    <= '0;
      tbl_sel_q      <= '0;
      tbl_bank_q     <= 1'b0;
      tbl_wr_valid_q <= 1'b0;
      tbl_wr_index_q <= '0;
      tbl_wr_sel_q   <= '0;
      tbl_wr_bank_q  <= 1'b0;
      tbl_wr_data_q  <= '0;
      irq_enable_q   <= '0;
      overflow_q     <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      if (we_switch_id) begin
        group_q  <= wr_data[8:0];
        switch_q <= wr_data[20:16];
      end
      if (we_group_count) begin
        group_count_q <= wr_data[9:0];
      end
      if (we_gnt_cap) begin
        gnt_cap_q     <= wr_data[9:0];
        gnt_cap_use_q <= (wr_data[9:0] < GNT_CAP_MIN) ? GNT_CAP_MIN : wr_data[9:0];
      end
      if (we_rx_timeout) begin
        rx_timeout_q <= wr_data[15:0];
      end
      if (we_bank_ctrl) begin
        bank_sel_q <= wr_data[0];
      end
      if (we_tbl_addr) begin
        tbl_index_q <= wr_data[8:0];
        tbl_sel_q   <= wr_data[17:16];
        tbl_bank_q  <= wr_data[20];
      end

      // table write strobe, one cycle
      tbl_wr_valid_q <= we_tbl_data;
      if (we_tbl_data) begin
        tbl_wr_index_q <= tbl_index_q;
        tbl_wr_sel_q   <= tbl_sel_q;
        tbl_wr_bank_q  <= tbl_bank_q;
        tbl_wr_data_q  <= wr_data[TBL_DATA_BITS-1:0];
      end

      // interrupt
      if (we_irq_enable) begin
        irq_enable_q <= wr_data[1:0];
      end
      if (log_lost_event) begin
        overflow_q <= 1'b1;
      end else if (we_irq_status && wr_data[1]) begin
        overflow_q <= 1'b0;
      end
      irq_q <= |({overflow_q, log_count != '0} & irq_enable_q);
    end
  end

  // --------------------------------------------------------------------------
  // Adaptive routing and congestion registers
  // --------------------------------------------------------------------------
  logic       [            31:0] adapt_word;
  logic       [   BIAS_BITS-1:0] adapt_bias;
  logic       [   BIAS_BITS-1:0] adapt_hyst;
  logic       [   LFSR_BITS-1:0] lfsr_seed;
  logic                          lfsr_load;
  logic       [TIMEOUT_BITS-1:0] reroute_timeout;
  mr_weight_t                    metric_weight;
  logic       [ CREDIT_BITS-1:0] credit_ref;
  logic       [TIMEOUT_BITS-1:0] cong_interval;
  logic                          cong_use_sel;
  logic       [   NUM_PORTS-1:0] cong_sel;

  mr_csr_adapt u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr_valid && (wr_addr[15:12] == PAGE_GLOBAL)),
      .wr_offset      (wr_addr[11:0]),
      .wr_data        (wr_data),
      .rd_offset      (rd_addr[11:0]),
      .wr_hit         (adapt_wr_hit),
      .rd_hit         (adapt_rd_hit),
      .rd_word        (adapt_word),
      .adapt_bias     (adapt_bias),
      .adapt_hyst     (adapt_hyst),
      .lfsr_seed      (lfsr_seed),
      .lfsr_load      (lfsr_load),
      .reroute_timeout(reroute_timeout),
      .metric_weight  (metric_weight),
      .credit_ref     (credit_ref),
      .cong_interval  (cong_interval),
      .cong_use_sel   (cong_use_sel),
      .cong_sel       (cong_sel)
  );

  // --------------------------------------------------------------------------
  // Port roles, mask and credits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roles_q     <= '0;
      port_mask_q <= '0;
      reserve_q   <= {NUM_PORTS{RESERVE_RST}};
      shared_q    <= {NUM_PORTS{SHARED_RST}};
    end else begin
      for (int n = 0; n < NUM_PORTS; n++) begin
        if (we_role[n/ROLE_PORTS]) begin
          roles_q[n] <= wr_data[2*(n%ROLE_PORTS)+:2];
        end
        if (we_mask[n/MASK_PORTS]) begin
          port_mask_q[n] <= wr_data[n%MASK_PORTS];
        end
        if (we_credit[n]) begin
          reserve_q[n] <= credit_reserve;
          shared_q[n]  <= credit_shared;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read words
  // --------------------------------------------------------------------------
  logic [          3:0][ DATA_BITS-1:0]                role_word;
  logic [          1:0][ DATA_BITS-1:0]                mask_word;
  logic [NUM_PORTS-1:0][PORT_WORDS-1:0][DATA_BITS-1:0] port_word;
  logic [DATA_BITS-1:0]                                global_word;

  always_comb begin
    role_word = '0;
    mask_word = '0;
    for (int n = 0; n < NUM_PORTS; n++) begin
      role_word[n/ROLE_PORTS][2*(n%ROLE_PORTS)+:2] = roles_q[n];
      mask_word[n/MASK_PORTS][n%MASK_PORTS]        = port_mask_q[n];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_word
    assign port_word[p][PREG_CREDIT] = {6'b0, shared_q[p], 7'b0, reserve_q[p]};
    assign port_word[p][PREG_STATUS] = {
      28'b0, rx_buffered[p], active_bank[p], link_reset[p], port_up[p]
    };
    for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_count
      assign port_word[p][COUNT_FIRST+k] = count[p][k];
    end
  end

  always_comb begin
    case (rd_addr[11:0])
      REG_ID:            global_word = ID_VALUE;
      REG_BUILD:         global_word = {16'b0, 8'(NUM_PORTS), 8'(TILE_DIM)};
      REG_SWITCH_ID:     global_word = {11'b0, switch_q, 7'b0, group_q};
      REG_GROUP_COUNT:   global_word = {22'b0, group_count_q};
      REG_GNT_CAP:       global_word = {22'b0, gnt_cap_q};
      REG_RX_TIMEOUT:    global_word = {16'b0, rx_timeout_q};
      REG_BANK_CTRL:     global_word = {23'b0, bank_done, 7'b0, bank_sel_q};
      REG_TBL_ADDR:      global_word = {11'b0, tbl_bank_q, 2'b0, tbl_sel_q, 7'b0, tbl_index_q};
      REG_IRQ_STATUS:    global_word = {30'b0, overflow_q, log_count != '0};
      REG_IRQ_ENABLE:    global_word = {30'b0, irq_enable_q};
      REG_ERRLOG_STATUS: global_word = {log_lost, 8'b0, 3'b0, log_count};
      REG_ERRLOG_DATA:   global_word = log_head;
      REG_PORT_ROLE0:    global_word = role_word[0];
      REG_PORT_ROLE1:    global_word = role_word[1];
      REG_PORT_ROLE2:    global_word = role_word[2];
      REG_PORT_ROLE3:    global_word = role_word[3];
      REG_PORT_MASK_LO:  global_word = mask_word[0];
      REG_PORT_MASK_HI:  global_word = mask_word[1];
      default:           global_word = adapt_rd_hit ? adapt_word : '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------
  // Every value is sampled at the end of the rd_valid cycle, the same edge at
  // which a write accepted together with the read is applied, so the read
  // returns the value before that write. The second cycle picks the word.
  logic                                 ra_err_q;
  logic                                 ra_port_q;
  logic [           3:0]                ra_reg_q;
  logic [ DATA_BITS-1:0]                ra_global_q;
  logic [PORT_WORDS-1:0][DATA_BITS-1:0] ra_port_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ra_err_q  <= 1'b0;
      ra_port_q <= 1'b0;
      ra_reg_q  <= '0;
    end else if (rd_valid) begin
      ra_err_q  <= !is_global(rd_addr, adapt_rd_hit) && !is_port(rd_addr);
      ra_port_q <= is_port(rd_addr);
      ra_reg_q  <= rd_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      ra_global_q    <= global_word;
      ra_port_word_q <= port_word[rd_port];
    end
  end

  always_comb begin
    rd_data = ra_global_q;
    if (ra_port_q) begin
      rd_data = '0;
      for (int k = 0; k < PORT_WORDS; k++) begin
        if (ra_reg_q == 4'(k)) begin
          rd_data = ra_port_word_q[k];
        end
      end
    end
  end

  assign rd_err = ra_err_q;

  // --------------------------------------------------------------------------
  // Port configuration
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cfg
    assign cfg[p].my_group        = group_q;
    assign cfg[p].my_switch       = switch_q;
    assign cfg[p].group_count     = group_count_q;
    assign cfg[p].roles           = roles_q;
    assign cfg[p].port_mask       = port_mask_q;
    assign cfg[p].reserve         = reserve_q[p];
    assign cfg[p].shared          = shared_q[p];
    assign cfg[p].rx_timeout      = rx_timeout_q;
    assign cfg[p].gnt_cap         = gnt_cap_use_q;
    assign cfg[p].adapt_bias      = adapt_bias;
    assign cfg[p].adapt_hyst      = adapt_hyst;
    assign cfg[p].lfsr_seed       = lfsr_seed;
    assign cfg[p].lfsr_load       = lfsr_load;
    assign cfg[p].reroute_timeout = reroute_timeout;
    assign cfg[p].metric_weight   = metric_weight;
    assign cfg[p].credit_ref      = credit_ref;
    assign cfg[p].cong_interval   = cong_interval;
    assign cfg[p].cong_use_sel    = cong_use_sel;
    assign cfg[p].cong_sel        = cong_sel;
    assign cfg[p].tbl_wr_valid    = tbl_wr_valid_q;
    assign cfg[p].tbl_wr_sel      = mr_tbl_e'(tbl_wr_sel_q);
    assign cfg[p].tbl_wr_bank     = tbl_wr_bank_q;
    assign cfg[p].tbl_wr_index    = tbl_wr_index_q;
    assign cfg[p].tbl_wr_data     = tbl_wr_data_q;
    assign cfg[p].tbl_bank        = bank_sel_q;
  end

  assign irq = irq_q;

endmodule
