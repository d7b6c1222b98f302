// ============================================================================
// tb_csr.sv : mr_csr testbench with fake port units
// ============================================================================

module tb_csr;
  import mr_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_SWITCH_ID = 16'h0010;
  localparam logic [15:0] A_GROUP_COUNT = 16'h0014;
  localparam logic [15:0] A_GNT_CAP = 16'h0018;
  localparam logic [15:0] A_RX_TIMEOUT = 16'h001C;
  localparam logic [15:0] A_BANK_CTRL = 16'h0020;
  localparam logic [15:0] A_TBL_ADDR = 16'h0024;
  localparam logic [15:0] A_TBL_DATA = 16'h0028;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] A_ERRLOG_STATUS = 16'h0040;
  localparam logic [15:0] A_ERRLOG_DATA = 16'h0044;
  localparam logic [15:0] A_ERRLOG_POP = 16'h0048;
  localparam logic [15:0] A_PORT_ROLE0 = 16'h0080;
  localparam logic [15:0] A_PORT_MASK_LO = 16'h0090;
  localparam logic [15:0] A_PORT_MASK_HI = 16'h0094;
  localparam logic [15:0] A_PORT_BASE = 16'h1000;

  localparam logic [5:0] P_CREDIT = 6'h00;
  localparam logic [5:0] P_STATUS = 6'h04;
  localparam logic [5:0] P_CNT_FIRST = 6'h08;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // intake slots, mr_ibuf, mr_col, then the output slots
  localparam int NUM_SRC = RX_EV_SLOTS + TX_EV_SLOTS + 2;
  localparam int NUM_CNT = 8;
  localparam int NUM_STROBES = 8;
  localparam int CNT_DROPS = 4;
  localparam int CNT_ERRORS = 5;
  localparam logic [31:0] ALL_ONES = 32'hFFFF_FFFF;

  function automatic logic [15:0] port_addr(input int port, input logic [5:0] offset);
    return A_PORT_BASE + 16'(port * 'h40) + 16'(offset);
  endfunction

  // --------------------------------------------------------------------------
  // Clock, reset, bus
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        s_axi_awvalid = 1'b0;
  logic        s_axi_awready;
  logic [15:0] s_axi_awaddr = '0;
  logic [ 2:0] s_axi_awprot = '0;
  logic        s_axi_wvalid = 1'b0;
  logic        s_axi_wready;
  logic [31:0] s_axi_wdata = '0;
  logic [ 3:0] s_axi_wstrb = '0;
  logic        s_axi_bvalid;
  logic        s_axi_bready = 1'b0;
  logic [ 1:0] s_axi_bresp;
  logic        s_axi_arvalid = 1'b0;
  logic        s_axi_arready;
  logic [15:0] s_axi_araddr = '0;
  logic [ 2:0] s_axi_arprot = '0;
  logic        s_axi_rvalid;
  logic        s_axi_rready = 1'b0;
  logic [31:0] s_axi_rdata;
  logic [ 1:0] s_axi_rresp;
  logic        irq;

  // --------------------------------------------------------------------------
  // Port side
  // --------------------------------------------------------------------------
  mr_cfg_if cfg_if[NUM_PORTS] ();

  logic        [  NUM_PORTS-1:0]                  link_reset = '1;
  logic        [  NUM_PORTS-1:0]                  port_up = '0;
  logic        [  NUM_PORTS-1:0]                  rx_buffered = '0;
  logic        [  NUM_PORTS-1:0]                  route_bank;
  logic        [  NUM_PORTS-1:0]                  route_hold = '0;
  logic        [  NUM_PORTS-1:0]                  drain_hold = '0;
  logic        [  NUM_PORTS-1:0]                  tbl_bank;
  mr_ev_t      [  NUM_PORTS-1:0][    NUM_SRC-1:0] ev = '0;
  logic        [  NUM_PORTS-1:0][NUM_STROBES-1:0] strobe = '0;

  // configuration seen by each port
  logic        [ GROUP_BITS-1:0]                  cfg_group        [NUM_PORTS];
  logic        [SWITCH_BITS-1:0]                  cfg_switch       [NUM_PORTS];
  logic        [GCOUNT_BITS-1:0]                  cfg_gcount       [NUM_PORTS];
  logic        [NUM_PORTS*2-1:0]                  cfg_roles        [NUM_PORTS];
  logic        [  NUM_PORTS-1:0]                  cfg_mask         [NUM_PORTS];
  logic        [  SLOT_BITS-1:0]                  cfg_reserve      [NUM_PORTS];
  logic        [CREDIT_BITS-1:0]                  cfg_shared       [NUM_PORTS];
  logic        [           15:0]                  cfg_timeout      [NUM_PORTS];
  logic        [CREDIT_BITS-1:0]                  cfg_gnt_cap      [NUM_PORTS];

  // table writes seen by each port
  logic        [            8:0]                  tbl_data_hi;
  int unsigned                                    tbl_writes       [NUM_PORTS];
  logic        [           31:0]                  tbl_last         [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    int unsigned wait_cycles;

    assign cfg_if[p].port_up       = port_up[p];
    assign cfg_if[p].rx_buffered   = rx_buffered[p];
    assign cfg_if[p].active_bank   = route_bank[p];
    assign cfg_if[p].order_drained = !drain_hold[p];
    assign cfg_if[p].rx_ev         = ev[p][RX_EV_SLOTS-1:0];
    assign cfg_if[p].ibuf_ev       = ev[p][RX_EV_SLOTS];
    assign cfg_if[p].col_ev        = ev[p][RX_EV_SLOTS+1];
    assign cfg_if[p].tx_ev         = ev[p][NUM_SRC-1:RX_EV_SLOTS+2];
    assign cfg_if[p].rx_flit_in    = strobe[p][0];
    assign cfg_if[p].rx_pkt_in     = strobe[p][1];
    assign cfg_if[p].tx_flit_out   = strobe[p][2];
    assign cfg_if[p].tx_pkt_out    = strobe[p][3];
    assign cfg_if[p].rt_nonmin     = strobe[p][4];
    assign cfg_if[p].rt_revised    = strobe[p][5];
    assign cfg_if[p].move_nonmin   = strobe[p][6];
    assign cfg_if[p].move_revised  = strobe[p][7];

    assign tbl_bank[p]             = cfg_if[p].tbl_bank;
    assign cfg_group[p]            = cfg_if[p].my_group;
    assign cfg_switch[p]           = cfg_if[p].my_switch;
    assign cfg_gcount[p]           = cfg_if[p].group_count;
    assign cfg_roles[p]            = cfg_if[p].roles;
    assign cfg_mask[p]             = cfg_if[p].port_mask;
    assign cfg_reserve[p]          = cfg_if[p].reserve;
    assign cfg_shared[p]           = cfg_if[p].shared;
    assign cfg_timeout[p]          = cfg_if[p].rx_timeout;
    assign cfg_gnt_cap[p]          = cfg_if[p].gnt_cap;

    // fake route unit: moves to the selected bank after a random wait
    always @(posedge clk) begin
      if (!rst_n) begin
        route_bank[p] <= 1'b0;
        wait_cycles   <= 0;
      end else if ((cfg_if[p].tbl_bank != route_bank[p]) && !route_hold[p]) begin
        if (wait_cycles == 0) begin
          route_bank[p] <= cfg_if[p].tbl_bank;
          wait_cycles   <= $urandom_range(12, 0);
        end else begin
          wait_cycles <= wait_cycles - 1;
        end
      end
    end

    // table write monitor
    always @(posedge clk) begin
      if (!rst_n) begin
        tbl_writes[p] <= 0;
      end else if (cfg_if[p].tbl_wr_valid) begin
        tbl_writes[p] <= tbl_writes[p] + 1;
        tbl_last[p] <= {
          11'b0,
          cfg_if[p].tbl_wr_bank,
          cfg_if[p].tbl_wr_sel,
          cfg_if[p].tbl_wr_index,
          cfg_if[p].tbl_wr_data[8:0]
        };
        if (cfg_if[p].tbl_wr_data[17:9] != tbl_data_hi) begin
          fail($sformatf("port %0d table data %h", p, cfg_if[p].tbl_wr_data));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  mr_csr dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .irq          (irq),
      .link_reset   (link_reset),
      .cfg          (cfg_if)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Bus tasks, driven and sampled at the falling edge
  // --------------------------------------------------------------------------
  bit random_delays = 1'b1;

  function automatic int pick_delay();
    if (!random_delays) begin
      return 0;
    end
    return ($urandom_range(3, 0) == 0) ? $urandom_range(4, 1) : 0;
  endfunction

  task automatic send_aw(input logic [15:0] addr, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = addr;
    s_axi_awprot  = 3'($urandom);
    while (!s_axi_awready) @(negedge clk);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_awaddr  = 16'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_wvalid = 1'b1;
    s_axi_wdata  = data;
    s_axi_wstrb  = 4'($urandom);
    while (!s_axi_wready) @(negedge clk);
    @(negedge clk);
    s_axi_wvalid = 1'b0;
    s_axi_wdata  = $urandom;
  endtask

  task automatic recv_b(output logic [1:0] resp, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_bready = 1'b1;
    while (!s_axi_bvalid) @(negedge clk);
    resp = s_axi_bresp;
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic send_ar(input logic [15:0] addr, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = addr;
    s_axi_arprot  = 3'($urandom);
    while (!s_axi_arready) @(negedge clk);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_araddr  = 16'($urandom);
  endtask

  task automatic recv_r(output logic [31:0] data, output logic [1:0] resp, input int delay);
    repeat (delay) @(negedge clk);
    s_axi_rready = 1'b1;
    while (!s_axi_rvalid) @(negedge clk);
    data = s_axi_rdata;
    resp = s_axi_rresp;
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  // write response and read data of accesses raised together
  task automatic recv_both(output logic [1:0] bresp, output logic [31:0] data,
                           output logic [1:0] rresp);
    s_axi_bready = 1'b1;
    s_axi_rready = 1'b1;
    fork
      begin
        while (!s_axi_bvalid) @(negedge clk);
        bresp = s_axi_bresp;
      end
      begin
        while (!s_axi_rvalid) @(negedge clk);
        data  = s_axi_rdata;
        rresp = s_axi_rresp;
      end
    join
    @(negedge clk);
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
  endtask

  // One engine per channel pair runs every access, so the channel tasks
  // exist once and callers only queue a request and wait for its ticket.
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
  } request_t;

  request_t        write_queue      [$];
  request_t        read_queue       [$];
  int              writes_done = 0;
  int              reads_done = 0;
  int              writes_asked = 0;
  int              reads_asked = 0;
  logic     [ 1:0] write_resp       [int];
  logic     [31:0] read_data        [int];
  logic     [ 1:0] read_resp        [int];

  initial begin : write_engine
    request_t       request;
    logic     [1:0] resp;
    int             aw_delay;
    int             w_delay;
    int             b_delay;
    forever begin
      wait (write_queue.size() != 0);
      request  = write_queue.pop_front();
      aw_delay = pick_delay();
      w_delay  = pick_delay();
      b_delay  = pick_delay();
      fork
        send_aw(request.addr, aw_delay);
        send_w(request.data, w_delay);
        recv_b(resp, b_delay);
      join
      write_resp[writes_done] = resp;
      writes_done++;
    end
  end

  initial begin : read_engine
    request_t        request;
    logic     [31:0] data;
    logic     [ 1:0] resp;
    int              ar_delay;
    int              r_delay;
    forever begin
      wait (read_queue.size() != 0);
      request  = read_queue.pop_front();
      ar_delay = pick_delay();
      r_delay  = pick_delay();
      fork
        send_ar(request.addr, ar_delay);
        recv_r(data, resp, r_delay);
      join
      read_data[reads_done] = data;
      read_resp[reads_done] = resp;
      reads_done++;
    end
  end

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int ticket = writes_asked++;
    write_queue.push_back('{addr: addr, data: data});
    wait (writes_done > ticket);
    resp = write_resp[ticket];
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int ticket = reads_asked++;
    read_queue.push_back('{addr: addr, data: '0});
    wait (reads_done > ticket);
    data = read_data[ticket];
    resp = read_resp[ticket];
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    check(resp == OKAY, $sformatf("write %h = %h: resp %0d, want OKAY", addr, data, resp));
  endtask

  task automatic write_err(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    check(resp == SLVERR, $sformatf("write %h = %h: resp %0d, want SLVERR", addr, data, resp));
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read %h: resp %0d, want OKAY", addr, resp));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_ok(addr, data);
    check(data == want, $sformatf("read %h = %h, want %h", addr, data, want));
  endtask

  task automatic expect_read_err(input logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == SLVERR && data == '0, $sformatf(
          "read %h: resp %0d data %h, want SLVERR and zero", addr, resp, data));
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Expected counters and log contents
  // --------------------------------------------------------------------------
  longint unsigned exp_cnt        [NUM_PORTS]         [NUM_CNT];
  int unsigned     injected       [logic      [31:0]];
  int unsigned     injected_total;

  function automatic logic is_drop(input mr_ev_code_e code);
    return code inside {EV_BAD_HEAD, EV_UNROUTABLE, EV_NO_LEVEL, EV_DROP_DOWN, EV_EPOCH_DISCARD};
  endfunction

  function automatic logic [31:0] entry_word(input int port, input mr_ev_code_e code,
                                             input logic [VC_BITS-1:0] vc);
    return {1'b1, 3'b0, 4'(code), 2'b0, 6'(port), 5'b0, vc, 8'b0};
  endfunction

  function automatic void count_up(input int port, input int counter, input int amount);
    exp_cnt[port][counter] += longint'(amount);
    if (exp_cnt[port][counter] > 64'(ALL_ONES)) begin
      exp_cnt[port][counter] = 64'(ALL_ONES);
    end
  endfunction

  function automatic void clear_model();
    foreach (exp_cnt[p, k]) exp_cnt[p][k] = 0;
    injected.delete();
    injected_total = 0;
  endfunction

  function automatic mr_ev_code_e random_code();
    return mr_ev_code_e'($urandom_range(13, 1));
  endfunction

  // Events and strobes set here last one cycle. Call at a falling edge.
  function automatic void set_event(input int port, input int source, input mr_ev_code_e code,
                                    input logic [VC_BITS-1:0] vc);
    ev[port][source] = '{valid: 1'b1, code: code, vc: vc};
    count_up(port, is_drop(code) ? CNT_DROPS : CNT_ERRORS, 1);
    injected[entry_word(port, code, vc)]++;
    injected_total++;
  endfunction

  function automatic void set_strobe(input int port, input int which);
    strobe[port][which] = 1'b1;
    // the route and move strobes both count into CNT_NONMIN and CNT_REVISED
    count_up(port, (which < 4) ? which : ((which < 6) ? which + 2 : which), 1);
  endfunction

  task automatic pulse();
    @(negedge clk);
    ev     = '0;
    strobe = '0;
  endtask

  // --------------------------------------------------------------------------
  // Common checks
  // --------------------------------------------------------------------------
  function automatic logic [31:0] role_mask(input int reg_index);
    logic [31:0] mask = '0;
    for (int j = 0; j < 16; j++) begin
      if (reg_index * 16 + j < NUM_PORTS) begin
        mask[2*j+:2] = 2'b11;
      end
    end
    return mask;
  endfunction

  function automatic logic [31:0] port_mask_bits(input int reg_index);
    logic [31:0] mask = '0;
    for (int j = 0; j < 32; j++) begin
      if (reg_index * 32 + j < NUM_PORTS) begin
        mask[j] = 1'b1;
      end
    end
    return mask;
  endfunction

  task automatic check_counters();
    logic [31:0] data;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        read_ok(port_addr(p, P_CNT_FIRST + 6'(4 * k)), data);
        check(64'(data) == exp_cnt[p][k], $sformatf(
              "port %0d counter %0d = %0d, want %0d", p, k, data, exp_cnt[p][k]));
      end
    end
  endtask

  task automatic check_reset_values();
    expect_read(A_ID, 32'h4d52_0001);
    expect_read(A_BUILD, {16'b0, 8'(NUM_PORTS), 8'(TILE_DIM)});
    expect_read(A_SWITCH_ID, 32'h0);
    expect_read(A_GROUP_COUNT, 32'h1);
    expect_read(A_GNT_CAP, 32'h36);
    expect_read(A_RX_TIMEOUT, 32'h400);
    // the fake route units sit on bank 0, so the done bit is set
    expect_read(A_BANK_CTRL, 32'h100);
    expect_read(A_TBL_ADDR, 32'h0);
    expect_read(A_TBL_DATA, 32'h0);
    expect_read(A_IRQ_STATUS, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);
    expect_read(A_ERRLOG_STATUS, 32'h0);
    expect_read(A_ERRLOG_DATA, 32'h0);
    expect_read(A_ERRLOG_POP, 32'h0);
    for (int k = 0; k < 4; k++) begin
      expect_read(A_PORT_ROLE0 + 16'(4 * k), 32'h0);
    end
    expect_read(A_PORT_MASK_LO, 32'h0);
    expect_read(A_PORT_MASK_HI, 32'h0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_read(port_addr(p, P_CREDIT), 32'h0180_0010);
      check(cfg_reserve[p] == 9'd16 && cfg_shared[p] == 10'd384, $sformatf(
            "port %0d credit outputs after reset", p));
      check(cfg_gnt_cap[p] == 10'd54 && cfg_timeout[p] == 16'h400 && cfg_gcount[p] == 10'd1,
            $sformatf("port %0d cap, timeout, group count after reset", p));
      check(cfg_group[p] == '0 && cfg_switch[p] == '0 && cfg_roles[p] == '0 && cfg_mask[p] == '0,
            $sformatf("port %0d identity after reset", p));
      check(tbl_bank[p] == 1'b0, $sformatf("port %0d tbl_bank after reset", p));
    end
    clear_model();
    check_counters();
    check(irq == 1'b0, "irq after reset");
  endtask

  // Holds rst_n low for some cycles, with the bus requesting all along, and
  // checks the first cycle after it: a write and a read are both taken.
  task automatic reset_and_first_access(input int length, input bit traffic);
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [ 1:0] rresp;

    @(negedge clk);
    rst_n         = 1'b0;
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = A_SWITCH_ID;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = 32'h0015_0123;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = A_ID;
    s_axi_bready  = 1'b1;
    s_axi_rready  = 1'b1;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      check(!s_axi_awready && !s_axi_wready && !s_axi_arready, "ready in reset");
      check(!s_axi_bvalid && !s_axi_rvalid, "response valid in reset");
      check(!irq, "irq in reset");

      // ignored while in reset
      if (traffic) begin
        ev     = {NUM_PORTS * NUM_SRC{mr_ev_t'{valid: 1'b1, code: EV_LINK_ERR, vc: 3'd5}}};
        strobe = '1;
      end
    end

    // first cycle after reset
    ev     = '0;
    strobe = '0;
    clear_model();
    rst_n = 1'b1;
    #1;
    check(s_axi_awready && s_axi_wready && s_axi_arready, "ready in the first cycle after reset");
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_arvalid = 1'b0;
    recv_both(resp, data, rresp);
    check(resp == OKAY, "first-cycle write response");
    check(rresp == OKAY && data == 32'h4d52_0001, $sformatf("first-cycle read %h", data));
    expect_read(A_SWITCH_ID, 32'h0015_0123);
    write_ok(A_SWITCH_ID, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [31:0] value_list[] = '{
      32'd0,
      32'd5,
      32'd17,
      32'd18,
      32'd19,
      32'd27,
      32'h3FF,
      32'hFFFF_FC11
  };

  task automatic test_registers();
    logic [31:0] value;

    $display("-- registers");
    for (int i = 0; i < 8; i++) begin
      value = (i == 0) ? ALL_ONES : $urandom;
      write_ok(A_SWITCH_ID, value);
      expect_read(A_SWITCH_ID, value & 32'h001F_01FF);
      check(cfg_group[0] == value[8:0] && cfg_switch[NUM_PORTS-1] == value[20:16],
            "switch id outputs");
      write_ok(A_GROUP_COUNT, value);
      expect_read(A_GROUP_COUNT, value & 32'h3FF);
      check(cfg_gcount[NUM_PORTS-1] == value[9:0], "group count output");
      write_ok(A_RX_TIMEOUT, value);
      expect_read(A_RX_TIMEOUT, value & 32'hFFFF);
      check(cfg_timeout[0] == value[15:0], "rx timeout output");
      write_ok(A_TBL_ADDR, value);
      expect_read(A_TBL_ADDR, value & 32'h0013_01FF);
      write_ok(A_IRQ_ENABLE, value & 32'hFFFF_FFFC);
      expect_read(A_IRQ_ENABLE, 32'h0);
      for (int k = 0; k < 4; k++) begin
        write_ok(A_PORT_ROLE0 + 16'(4 * k), value);
        expect_read(A_PORT_ROLE0 + 16'(4 * k), value & role_mask(k));
      end
      for (int n = 0; n < NUM_PORTS; n++) begin
        logic [31:0] word;
        word = value & role_mask(n / 16);
        check(cfg_roles[NUM_PORTS-1-n%2][2*n+:2] == word[2*(n%16)+:2], $sformatf(
              "role of port %0d", n));
      end
      write_ok(A_PORT_MASK_LO, value);
      write_ok(A_PORT_MASK_HI, ~value);
      expect_read(A_PORT_MASK_LO, value & port_mask_bits(0));
      expect_read(A_PORT_MASK_HI, ~value & port_mask_bits(1));
      for (int n = 0; n < NUM_PORTS; n++) begin
        check(cfg_mask[n%2][n] == ((n < 32) ? value[n%32] : !value[n%32]), $sformatf(
              "mask of port %0d", n));
      end
    end

    // grant cap, read back as written, used as at least 18
    foreach (value_list[i]) begin
      write_ok(A_GNT_CAP, value_list[i]);
      expect_read(A_GNT_CAP, value_list[i] & 32'h3FF);
      check(cfg_gnt_cap[0] == ((value_list[i][9:0] < 18) ? 10'd18 : value_list[i][9:0]), $sformatf(
            "gnt_cap output %0d for %0d", cfg_gnt_cap[0], value_list[i][9:0]));
    end
    write_ok(A_GNT_CAP, 32'h36);

    // bank select and done bit
    write_ok(A_BANK_CTRL, 32'hFFFF_FFFE);
    expect_read(A_BANK_CTRL, 32'h100);

    // port credit read back
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [8:0] reserve;
      logic [9:0] shared;
      reserve = 9'($urandom_range(64, 9));
      shared  = 10'($urandom_range(512 - 8 * int'(reserve), 0));
      value   = {6'($urandom), shared, 7'($urandom), reserve};
      write_ok(port_addr(p, P_CREDIT), value);
      expect_read(port_addr(p, P_CREDIT), value & 32'h03FF_01FF);
      check(cfg_reserve[p] == reserve && cfg_shared[p] == shared, $sformatf(
            "port %0d credit outputs", p));
    end

    // clean state
    write_ok(A_SWITCH_ID, 0);
    write_ok(A_GROUP_COUNT, 1);
    write_ok(A_RX_TIMEOUT, 32'h400);
    write_ok(A_TBL_ADDR, 0);
    for (int k = 0; k < 4; k++) write_ok(A_PORT_ROLE0 + 16'(4 * k), 0);
    write_ok(A_PORT_MASK_LO, 0);
    write_ok(A_PORT_MASK_HI, 0);
  endtask

  // --------------------------------------------------------------------------
  // Refused accesses
  // --------------------------------------------------------------------------
  task automatic test_slverr();
    logic [15:0] unmapped[$] = '{
        16'h0008,
        16'h000C,
        16'h002C,
        16'h0038,
        16'h003C,
        16'h004C,
        16'h006C,
        16'h0078,
        16'h007C,
        16'h0098,
        16'h0100,
        16'h0FFC,
        16'h0011,
        16'h0026,
        16'h1028,
        16'h103C,
        16'h1001,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    logic [31:0] saved;

    $display("-- refused accesses");
    if (NUM_PORTS < 64) begin
      unmapped.push_back(port_addr(NUM_PORTS, P_CREDIT));
      unmapped.push_back(port_addr(NUM_PORTS, P_CNT_FIRST));
      unmapped.push_back(port_addr(63, P_STATUS));
    end
    write_ok(A_SWITCH_ID, 32'h0003_0042);
    foreach (unmapped[i]) begin
      write_err(unmapped[i], ALL_ONES);
      expect_read_err(unmapped[i]);
    end
    expect_read(A_SWITCH_ID, 32'h0003_0042);

    // read-only registers
    write_err(A_ID, 0);
    write_err(A_BUILD, 0);
    write_err(A_ERRLOG_STATUS, ALL_ONES);
    write_err(A_ERRLOG_DATA, ALL_ONES);
    expect_read(A_ID, 32'h4d52_0001);
    expect_read(A_BUILD, {16'b0, 8'(NUM_PORTS), 8'(TILE_DIM)});
    expect_read(A_ERRLOG_STATUS, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_err(port_addr(p, P_STATUS), ALL_ONES);
    end

    // port credit limits
    for (int p = 0; p < NUM_PORTS; p += (NUM_PORTS > 8) ? 7 : 1) begin
      write_ok(port_addr(p, P_CREDIT), {6'b0, 10'd440, 7'b0, 9'd9});
      read_ok(port_addr(p, P_CREDIT), saved);
      write_err(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd8});
      write_err(port_addr(p, P_CREDIT), {6'b0, 10'd441, 7'b0, 9'd9});
      write_err(port_addr(p, P_CREDIT), {6'b0, 10'd1, 7'b0, 9'd64});
      write_err(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd65});
      write_err(port_addr(p, P_CREDIT), {6'b0, 10'd1023, 7'b0, 9'd511});
      expect_read(port_addr(p, P_CREDIT), saved);
      write_ok(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd64});
      expect_read(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd64});

      // refused while the port is up
      port_up[p] = 1'b1;
      write_err(port_addr(p, P_CREDIT), 32'h0180_0010);
      expect_read(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd64});
      check(cfg_reserve[p] == 9'd64, "credit output kept while up");
      port_up[p] = 1'b0;

      // refused while the input buffer holds flits
      rx_buffered[p] = 1'b1;
      write_err(port_addr(p, P_CREDIT), 32'h0180_0010);
      expect_read(port_addr(p, P_CREDIT), {6'b0, 10'd0, 7'b0, 9'd64});
      expect_read(port_addr(p, P_STATUS), {28'b0, 1'b1, route_bank[p], link_reset[p], 1'b0});
      check(cfg_reserve[p] == 9'd64, "credit output kept while buffering");
      rx_buffered[p] = 1'b0;
      write_ok(port_addr(p, P_CREDIT), 32'h0180_0010);
    end
  endtask

  // --------------------------------------------------------------------------
  // Port status
  // --------------------------------------------------------------------------
  task automatic test_port_status();
    $display("-- port status");
    for (int i = 0; i < 3; i++) begin
      port_up     = NUM_PORTS'({$urandom, $urandom});
      link_reset  = NUM_PORTS'({$urandom, $urandom});
      rx_buffered = NUM_PORTS'({$urandom, $urandom});
      cycles(2);
      for (int p = 0; p < NUM_PORTS; p++) begin
        expect_read(port_addr(p, P_STATUS), {
                    28'b0, rx_buffered[p], route_bank[p], link_reset[p], port_up[p]});
      end
    end
    port_up     = '0;
    link_reset  = '0;
    rx_buffered = '0;
  endtask

  // --------------------------------------------------------------------------
  // Port credit against status edges
  // --------------------------------------------------------------------------
  function automatic void set_busy(input int port, input bit buffered, input bit value);
    if (buffered) begin
      rx_buffered[port] = value;
    end else begin
      port_up[port] = value;
    end
  endfunction

  // A PORT_CREDIT write and a PORT_STATUS read are accepted together in cycle
  // A. The port's up or buffered state is from_state up to cycle A, to_state
  // in cycle A + 1 and flips again in A + 2. The write must be refused exactly
  // when the read shows the state set, which is the state of cycle A + 1.
  task automatic credit_edge(input int port, input bit buffered, input bit from_state,
                             input bit to_state);
    logic [31:0] old_value;
    logic [31:0] value;
    logic [31:0] want_status;
    logic [31:0] data;
    logic [ 1:0] bresp;
    logic [ 1:0] rresp;

    read_ok(port_addr(port, P_CREDIT), old_value);
    value = (old_value == 32'h0100_0020) ? 32'h0080_0030 : 32'h0100_0020;
    set_busy(port, buffered, from_state);
    cycles(2);

    // cycle A
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = port_addr(port, P_CREDIT);
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = value;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = port_addr(port, P_STATUS);
    #1;
    check(s_axi_awready && s_axi_wready && s_axi_arready, "credit edge: bus not idle");
    @(negedge clk);

    // cycle A + 1
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_arvalid = 1'b0;
    set_busy(port, buffered, to_state);
    want_status = {28'b0, rx_buffered[port], route_bank[port], link_reset[port], port_up[port]};
    @(negedge clk);

    // cycle A + 2
    set_busy(port, buffered, !to_state);
    recv_both(bresp, data, rresp);
    set_busy(port, buffered, 1'b0);

    check(rresp == OKAY && data == want_status, $sformatf(
          "credit edge port %0d %s %0d to %0d: status %h, want %h",
          port,
          buffered ? "buffered" : "up",
          from_state,
          to_state,
          data,
          want_status
          ));
    check(bresp == (to_state ? SLVERR : OKAY), $sformatf(
          "credit edge port %0d %s %0d to %0d: write resp %0d",
          port,
          buffered ? "buffered" : "up",
          from_state,
          to_state,
          bresp
          ));
    expect_read(port_addr(port, P_CREDIT), to_state ? old_value : value);
  endtask

  task automatic test_credit_edges();
    $display("-- port credit against status edges");
    for (int p = 0; p < NUM_PORTS; p += (NUM_PORTS > 8) ? 9 : 1) begin
      for (int kind = 0; kind < 2; kind++) begin
        credit_edge(p, 1'(kind), 1'b0, 1'b1);
        credit_edge(p, 1'(kind), 1'b1, 1'b0);
        credit_edge(p, 1'(kind), 1'b1, 1'b1);
        credit_edge(p, 1'(kind), 1'b0, 1'b0);
      end
      write_ok(port_addr(p, P_CREDIT), 32'h0180_0010);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tables and bank swap
  // --------------------------------------------------------------------------
  task automatic table_write(input logic bank, input logic [1:0] table_sel, input int index,
                             input logic ok);
    int unsigned saved = tbl_writes[0];
    logic [31:0] data = {$urandom} & 32'h3FFFF;
    logic [31:0] want = {11'b0, bank, table_sel, 9'(index), data[8:0]};
    write_ok(A_TBL_ADDR, {11'b0, bank, 2'b0, table_sel, 7'b0, 9'(index)});
    tbl_data_hi = data[17:9];
    if (ok) begin
      write_ok(A_TBL_DATA, data | 32'hFFFC_0000);
    end else begin
      write_err(A_TBL_DATA, data);
    end
    cycles(2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(tbl_writes[p] == saved + (ok ? 1 : 0), $sformatf(
            "port %0d table writes %0d, want %0d", p, tbl_writes[p], saved + (ok ? 1 : 0)));
      if (ok) begin
        check(tbl_last[p] == want, $sformatf(
              "port %0d table write %h, want %h", p, tbl_last[p], want));
      end
    end
  endtask

  task automatic test_tables();
    logic [31:0] data;
    int          polls;

    $display("-- tables and bank swap");

    // selected bank 0, every input on 0: bank 1 is free
    table_write(1'b1, 2'd0, 0, 1'b1);
    table_write(1'b1, 2'd0, 511, 1'b1);
    table_write(1'b1, 2'd1, 31, 1'b1);
    table_write(1'b1, 2'd1, 32, 1'b0);
    table_write(1'b1, 2'd2, 63, 1'b1);
    table_write(1'b1, 2'd2, 64, 1'b0);
    table_write(1'b1, 2'd2, 511, 1'b0);
    table_write(1'b1, 2'd3, 0, 1'b0);
    table_write(1'b0, 2'd0, 7, 1'b0);
    expect_read(A_TBL_DATA, 0);

    // swap to bank 1 with one input held on bank 0
    route_hold[NUM_PORTS-1] = 1'b1;
    write_ok(A_BANK_CTRL, 32'h1);
    cycles(30);
    expect_read(A_BANK_CTRL, 32'h1);
    table_write(1'b0, 2'd0, 3, 1'b0);
    table_write(1'b1, 2'd0, 3, 1'b0);
    route_hold = '0;
    polls = 0;
    do begin
      read_ok(A_BANK_CTRL, data);
      if (data[8]) begin
        check(&route_bank, "done bit set while an input is on the old bank");
      end
      polls++;
    end while (!data[8] && polls < 100);
    check(data == 32'h101, $sformatf("bank swap done, BANK_CTRL %h", data));
    table_write(1'b0, 2'd0, 9, 1'b1);
    table_write(1'b0, 2'd2, 1, 1'b1);
    table_write(1'b1, 2'd1, 1, 1'b0);

    // swap back with random waits, polling the done bit
    write_ok(A_BANK_CTRL, 32'h0);
    polls = 0;
    do begin
      read_ok(A_BANK_CTRL, data);
      if (data[8]) begin
        check(~|route_bank, "done bit set while an input is on the old bank");
      end
      polls++;
    end while (!data[8] && polls < 100);
    check(data == 32'h100, $sformatf("bank swap back, BANK_CTRL %h", data));
    table_write(1'b1, 2'd0, 100, 1'b1);

    // an input that has not drained its ordered packets of the old bank
    // keeps the done bit low, and a swap until then is refused
    drain_hold[0] = 1'b1;
    cycles(3);
    expect_read(A_BANK_CTRL, 32'h0);
    write_err(A_BANK_CTRL, 32'h1);
    expect_read(A_BANK_CTRL, 32'h0);
    check(tbl_bank == '0, "selected bank changed by a refused swap");
    drain_hold[0] = 1'b0;
    cycles(3);
    expect_read(A_BANK_CTRL, 32'h100);
    write_ok(A_BANK_CTRL, 32'h1);
    drain_hold = '1;
    polls = 0;
    do begin
      read_ok(A_BANK_CTRL, data);
      polls++;
    end while (polls < 20);
    check(data == 32'h1, $sformatf("swap done while inputs have not drained, BANK_CTRL %h", data));
    write_err(A_BANK_CTRL, 32'h0);
    drain_hold = '0;
    polls = 0;
    do begin
      read_ok(A_BANK_CTRL, data);
      polls++;
    end while (!data[8] && polls < 100);
    check(data == 32'h101, $sformatf("swap done after the drain, BANK_CTRL %h", data));
    write_ok(A_BANK_CTRL, 32'h0);
    polls = 0;
    do begin
      read_ok(A_BANK_CTRL, data);
      polls++;
    end while (!data[8] && polls < 100);
    check(data == 32'h100, $sformatf("swap back after the drain, BANK_CTRL %h", data));
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  task automatic test_counters();
    logic [31:0] data;

    $display("-- counters");
    for (int t = 0; t < 300; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < NUM_STROBES; k++) begin
          if ($urandom_range(2, 0) == 0) set_strobe(p, k);
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          if ($urandom_range(5, 0) == 0) set_event(p, s, random_code(), 3'($urandom));
        end
      end
      pulse();
    end
    cycles(40);
    check_counters();

    // every code lands in its class
    for (int c = 1; c <= 13; c++) begin
      set_event(c % NUM_PORTS, c % NUM_SRC, mr_ev_code_e'(c), 3'(c));
      pulse();
    end
    cycles(40);
    check_counters();

    // clear on write, other counters untouched
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_CNT; k += 2) begin
        write_ok(port_addr(p, P_CNT_FIRST + 6'(4 * k)), $urandom);
        exp_cnt[p][k] = 0;
      end
    end
    check_counters();

    // saturation, forced close to the top
    force dut.g_counters[1].u_counters.count_q = {NUM_CNT{32'hFFFF_FFFD}};
    #1 release dut.g_counters[1].u_counters.count_q;
    for (int k = 0; k < NUM_CNT; k++) exp_cnt[1][k] = 64'h0_FFFF_FFFD;
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < NUM_STROBES; k++) set_strobe(1, k);
      for (int s = 0; s < NUM_SRC; s++)
      set_event(1, s, (s < 2) ? EV_DROP_DOWN : EV_LINK_ERR, 3'(s));
      pulse();
    end
    cycles(10);
    for (int k = 0; k < NUM_CNT; k++) begin
      expect_read(port_addr(1, P_CNT_FIRST + 6'(4 * k)), ALL_ONES);
    end
    check_counters();

    // a read and a clear in the same cycle read the value before the clear
    random_delays = 1'b0;
    read_ok(port_addr(1, P_CNT_FIRST), data);
    fork
      begin
        logic [1:0] resp;
        axi_write(port_addr(1, P_CNT_FIRST), 0, resp);
        check(resp == OKAY, "clear response");
      end
      begin
        logic [31:0] same;
        read_ok(port_addr(1, P_CNT_FIRST), same);
        check(same == ALL_ONES, $sformatf("read with clear returned %h", same));
      end
    join
    random_delays = 1'b1;
    exp_cnt[1][0] = 0;
    check_counters();

    // clear everything for the log tests
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        write_ok(port_addr(p, P_CNT_FIRST + 6'(4 * k)), 0);
        exp_cnt[p][k] = 0;
      end
    end
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Error log
  // --------------------------------------------------------------------------
  int unsigned popped_total;
  int unsigned lost_seen;

  // time for every queued event to reach the log or be counted lost
  localparam int DRAIN_CYCLES = 8 * NUM_PORTS + 40;

  // Pops the whole log and checks every entry against the injected events.
  task automatic drain_log(output int unsigned count);
    logic [31:0] status;
    logic [31:0] entry;
    count = 0;
    read_ok(A_ERRLOG_STATUS, status);
    while (status[7:0] != 0) begin
      read_ok(A_ERRLOG_DATA, entry);
      if (injected.exists(entry) && injected[entry] > 0) begin
        injected[entry]--;
      end else begin
        fail($sformatf("log entry %h was never raised", entry));
      end
      write_ok(A_ERRLOG_POP, $urandom);
      count++;
      popped_total++;
      read_ok(A_ERRLOG_STATUS, status);
    end
    lost_seen = 32'(status[31:16]);
    expect_read(A_ERRLOG_DATA, 0);
  endtask

  task automatic test_errlog();
    int unsigned count;
    logic [31:0] data;
    logic [31:0] order[$];

    $display("-- error log");
    popped_total = 0;
    injected.delete();
    injected_total = 0;

    // spaced events keep their order
    for (int i = 0; i < 12; i++) begin
      int          port = (i * 5) % NUM_PORTS;
      mr_ev_code_e code = mr_ev_code_e'(i % 13 + 1);
      set_event(port, i % NUM_SRC, code, 3'(i));
      order.push_back(entry_word(port, code, 3'(i)));
      pulse();
      cycles(5);
    end
    cycles(10);
    expect_read(A_ERRLOG_STATUS, 12);
    foreach (order[i]) begin
      expect_read(A_ERRLOG_DATA, order[i]);
      write_ok(A_ERRLOG_POP, 0);
      injected[order[i]]--;
      popped_total++;
    end
    expect_read(A_ERRLOG_STATUS, 0);
    expect_read(A_ERRLOG_DATA, 0);
    write_ok(A_ERRLOG_POP, 0);
    expect_read(A_ERRLOG_STATUS, 0);

    // one event per cycle from one source: nothing lost
    for (int i = 0; i < 16; i++) begin
      set_event(0, 1, EV_STRAY_FLIT, 3'(i));
      pulse();
    end
    cycles(10);
    expect_read(A_ERRLOG_STATUS, 16);
    drain_log(count);
    check(count == 16 && lost_seen == 0, $sformatf(
          "single source: %0d logged, %0d lost", count, lost_seen));

    // one event per cycle over every source: nothing lost
    for (int i = 0; i < 16; i++) begin
      set_event(i % NUM_PORTS, (i / NUM_PORTS) % NUM_SRC, EV_LEN_LONG, 3'(i));
      pulse();
    end
    cycles(10);
    drain_log(count);
    check(count == 16 && lost_seen == 0, $sformatf(
          "rotating: %0d logged, %0d lost", count, lost_seen));

    // sixteen events in one cycle: nothing lost
    for (int i = 0; i < 16; i++) begin
      set_event(i % NUM_PORTS, (i / NUM_PORTS) % NUM_SRC, EV_POOL_OVF, 3'(i));
    end
    pulse();
    cycles(30);
    drain_log(count);
    check(count == 16 && lost_seen == 0, $sformatf("burst: %0d logged, %0d lost", count, lost_seen
          ));

    // twenty spaced events: sixteen kept, four lost, overflow flagged
    for (int i = 0; i < 20; i++) begin
      set_event(2 % NUM_PORTS, 3, EV_CREDIT_OVF, 3'(i));
      pulse();
      cycles(3);
    end
    cycles(10);
    expect_read(A_ERRLOG_STATUS, {16'd4, 16'd16});
    expect_read(A_IRQ_STATUS, 32'h3);
    drain_log(count);
    check(count == 16, $sformatf("full log: %0d logged", count));
    expect_read(A_IRQ_STATUS, 32'h2);
    write_ok(A_IRQ_STATUS, 32'h2);
    expect_read(A_IRQ_STATUS, 32'h0);

    // storm from every source, then conservation
    for (int t = 0; t < 12; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          set_event(p, s, random_code(), 3'($urandom));
        end
      end
      pulse();
    end
    cycles(DRAIN_CYCLES);
    read_ok(A_ERRLOG_STATUS, data);
    check(data[7:0] == 16, $sformatf("storm: %0d entries", data[7:0]));
    drain_log(count);
    check(popped_total + lost_seen == injected_total, $sformatf(
          "storm: %0d popped + %0d lost != %0d raised", popped_total, lost_seen, injected_total));

    // random events with pops in parallel
    fork
      begin
        for (int t = 0; t < 3000; t++) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            for (int s = 0; s < NUM_SRC; s++) begin
              if ($urandom_range(8 * NUM_PORTS, 0) == 0)
                set_event(p, s, random_code(), 3'($urandom));
            end
          end
          pulse();
        end
      end
      begin
        for (int i = 0; i < 200; i++) begin
          read_ok(A_ERRLOG_DATA, data);
          if (data[31]) begin
            if (injected.exists(data) && injected[data] > 0) begin
              injected[data]--;
            end else begin
              fail($sformatf("log entry %h was never raised", data));
            end
            write_ok(A_ERRLOG_POP, 0);
            popped_total++;
          end
        end
      end
    join
    cycles(DRAIN_CYCLES);
    drain_log(count);
    check(popped_total + lost_seen == injected_total, $sformatf(
          "random: %0d popped + %0d lost != %0d raised", popped_total, lost_seen, injected_total));
    check_counters();
  endtask

  // ==========================================================================
  // Error log, several busy ports of one tile row
  // ==========================================================================
  // Ports 0 to 2 raise one event each per cycle for five cycles, which puts
  // three busy ports in one row from TILE_DIM 4 up. The log has room for all
  // fifteen, so none may be lost.
  task automatic test_errlog_row_share();
    localparam int BUSY_PORTS = 3;
    localparam int BUSY_CYCLES = 5;
    int unsigned count;
    logic [31:0] status;
    int unsigned lost_before;

    $display("-- error log, %0d busy ports of one row", BUSY_PORTS);
    read_ok(A_ERRLOG_STATUS, status);
    check(status[7:0] == 0, $sformatf("row share: log holds %0d entries at the start", status[7:0]
          ));
    lost_before = 32'(status[31:16]);

    for (int t = 0; t < BUSY_CYCLES; t++) begin
      for (int p = 0; p < BUSY_PORTS; p++) begin
        set_event(p, 0, EV_LINK_ERR, 3'(t));
      end
      pulse();
    end

    cycles(30);
    drain_log(count);
    check(count == BUSY_PORTS * BUSY_CYCLES && lost_seen == lost_before, $sformatf(
          "row share: %0d logged, %0d lost", count, lost_seen - lost_before));
  endtask

  // ==========================================================================
  // Error log, two intake events per cycle on one port
  // ==========================================================================
  // Twenty one-flit heads with length 1 and in_err raise LEN_SHORT and
  // LINK_ERR together in twenty cycles. CNT_ERRORS counts all 40. The log
  // keeps 16 and counts the rest lost: an event that finds four earlier
  // events of its port queued is lost at the queue, and the others at the
  // full log.
  task automatic test_errlog_burst();
    localparam int HEADS = 20;
    int unsigned count;
    logic [31:0] status;
    logic [31:0] first;
    int unsigned lost_before;

    $display("-- error log, %0d events in %0d cycles on port 0", 2 * HEADS, HEADS);
    read_ok(A_ERRLOG_STATUS, status);
    check(status[7:0] == 0, $sformatf("burst: log holds %0d entries at the start", status[7:0]));
    lost_before = 32'(status[31:16]);
    expect_read(port_addr(0, P_CNT_FIRST + 6'(4 * CNT_ERRORS)), 32'(exp_cnt[0][CNT_ERRORS]));

    for (int t = 0; t < HEADS; t++) begin
      set_event(0, 2, EV_LEN_SHORT, 3'd0);
      set_event(0, 3, EV_LINK_ERR, 3'd0);
      pulse();
    end
    cycles(30);

    check_counters();
    read_ok(A_ERRLOG_STATUS, status);
    check(status[7:0] == 16 && 32'(status[31:16]) - lost_before == 2 * HEADS - 16, $sformatf(
          "burst: %0d entries and %0d lost, expected 16 and %0d",
          status[7:0],
          32'(status[31:16]) - lost_before,
          2 * HEADS - 16
          ));
    read_ok(A_ERRLOG_DATA, first);
    check(first == entry_word(0, EV_LEN_SHORT, 3'd0), $sformatf("burst: first entry %h", first));
    drain_log(count);
    check(count == 16, $sformatf("burst: %0d entries popped", count));
  endtask

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  task automatic test_irq();
    int unsigned count;

    $display("-- interrupt");
    expect_read(A_IRQ_STATUS, 32'h2);
    write_ok(A_IRQ_STATUS, 32'h3);
    expect_read(A_IRQ_STATUS, 32'h0);
    write_ok(A_IRQ_ENABLE, 32'h3);
    cycles(2);
    check(!irq, "irq with nothing pending");

    // log not empty
    set_event(0, 0, EV_BAD_HEAD, 3'd1);
    pulse();
    cycles(10);
    check(irq, "irq with an entry in the log");
    write_ok(A_IRQ_STATUS, 32'h1);
    expect_read(A_IRQ_STATUS, 32'h1);
    check(irq, "irq after writing 1 to the level bit");
    write_ok(A_IRQ_ENABLE, 32'h2);
    cycles(2);
    check(!irq, "irq with the level bit disabled");
    write_ok(A_IRQ_ENABLE, 32'h1);
    cycles(2);
    check(irq, "irq with the level bit enabled");
    drain_log(count);
    cycles(2);
    check(!irq, "irq after the log emptied");

    // overflow
    write_ok(A_IRQ_ENABLE, 32'h2);
    for (int i = 0; i < 17; i++) begin
      set_event(NUM_PORTS - 1, 2, EV_EPOCH_DISCARD, 3'(i));
      pulse();
      cycles(2);
    end
    cycles(10);
    check(irq, "irq on overflow");
    drain_log(count);
    cycles(2);
    check(irq, "overflow irq stays after the log emptied");
    write_ok(A_IRQ_STATUS, 32'h2);
    cycles(2);
    check(!irq, "irq after clearing overflow");
    write_ok(A_IRQ_ENABLE, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Bus corner cases
  // --------------------------------------------------------------------------
  task automatic test_bus();
    logic [ 1:0] resp;
    logic [31:0] data;

    $display("-- bus");

    // a read and a write in the same cycle: the read sees the old value
    random_delays = 1'b0;
    write_ok(A_SWITCH_ID, 32'h0001_0001);
    fork
      write_ok(A_SWITCH_ID, 32'h0002_0002);
      expect_read(A_SWITCH_ID, 32'h0001_0001);
    join
    expect_read(A_SWITCH_ID, 32'h0002_0002);

    // a read of the log head in the cycle of a pop sees the old head
    set_event(0, 0, EV_LINK_ERR, 3'd2);
    pulse();
    set_event(1 % NUM_PORTS, 1, EV_LEN_SHORT, 3'd3);
    pulse();
    cycles(10);
    fork
      write_ok(A_ERRLOG_POP, 0);
      expect_read(A_ERRLOG_DATA, entry_word(0, EV_LINK_ERR, 3'd2));
    join
    injected[entry_word(0, EV_LINK_ERR, 3'd2)]--;
    popped_total++;
    expect_read(A_ERRLOG_DATA, entry_word(1 % NUM_PORTS, EV_LEN_SHORT, 3'd3));
    random_delays = 1'b1;

    // address before data, data before address, both held back by bready
    fork
      send_w(32'h0000_0123, 0);
      send_aw(A_RX_TIMEOUT, 6);
      recv_b(resp, 9);
    join
    check(resp == OKAY, "data before address");
    fork
      send_aw(A_RX_TIMEOUT, 0);
      send_w(32'h0000_0456, 5);
      recv_b(resp, 0);
    join
    check(resp == OKAY, "address before data");
    expect_read(A_RX_TIMEOUT, 32'h456);

    // no second write while the response waits
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = A_RX_TIMEOUT;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = 32'h789;
    @(negedge clk);
    s_axi_awaddr = A_GROUP_COUNT;
    s_axi_wdata  = 32'h55;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      check(!s_axi_awready && !s_axi_wready, "second write taken before the response");
    end
    s_axi_bready = 1'b1;
    while (!s_axi_bvalid) @(negedge clk);
    @(negedge clk);
    while (!s_axi_awready) @(negedge clk);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    while (!s_axi_bvalid) @(negedge clk);
    @(negedge clk);
    s_axi_bready = 1'b0;
    expect_read(A_RX_TIMEOUT, 32'h789);
    expect_read(A_GROUP_COUNT, 32'h55);

    // no second read while the data waits
    @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = A_RX_TIMEOUT;
    @(negedge clk);
    s_axi_araddr = A_GROUP_COUNT;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      check(!s_axi_arready, "second read taken before the data");
    end
    check(s_axi_rvalid && s_axi_rdata == 32'h789, "held read data");
    s_axi_rready = 1'b1;
    @(negedge clk);
    while (!s_axi_arready) @(negedge clk);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    while (!s_axi_rvalid) @(negedge clk);
    check(s_axi_rdata == 32'h55, "second read data");
    @(negedge clk);
    s_axi_rready = 1'b0;

    write_ok(A_RX_TIMEOUT, 32'h400);
    write_ok(A_GROUP_COUNT, 32'h1);
    write_ok(A_SWITCH_ID, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Lost count saturation
  // --------------------------------------------------------------------------
  task automatic test_lost_saturation();
    int storm_cycles = 65536 / (NUM_SRC * NUM_PORTS - 1) + 20;

    $display("-- lost count saturation (%0d cycles)", storm_cycles);
    for (int t = 0; t < storm_cycles; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          set_event(p, s, EV_DROP_DOWN, 3'(s));
        end
      end
      pulse();
    end
    cycles(20);
    expect_read(A_ERRLOG_STATUS, {16'hFFFF, 16'd16});
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Mid-traffic reset
  // --------------------------------------------------------------------------
  task automatic test_reset_in_traffic();
    $display("-- reset in traffic");
    write_ok(A_SWITCH_ID, 32'h0011_0022);
    write_ok(A_IRQ_ENABLE, 32'h3);
    write_ok(A_BANK_CTRL, 32'h1);
    for (int t = 0; t < 20; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        set_strobe(p, t % NUM_STROBES);
        set_event(p, t % NUM_SRC, random_code(), 3'(t));
      end
      pulse();
    end

    // a write and a read left waiting for their responses
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = A_GROUP_COUNT;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = 32'h7;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = A_ID;
    check(s_axi_awready && s_axi_wready && s_axi_arready, "ready before reset");
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    s_axi_arvalid = 1'b0;
    cycles(4);
    check(s_axi_bvalid && s_axi_rvalid, "responses waiting before reset");

    reset_and_first_access(5, 1'b1);
    cycles(10);
    check_reset_values();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_csr: TILE_DIM %0d, %0d ports, seed %0d", TILE_DIM, NUM_PORTS, seed);

    clear_model();
    reset_and_first_access(4, 1'b0);
    link_reset = '0;
    check_reset_values();
    test_registers();
    test_slverr();
    test_port_status();
    test_credit_edges();
    test_tables();
    test_errlog();
    test_errlog_row_share();
    test_errlog_burst();
    test_irq();
    test_bus();
    test_counters();
    test_reset_in_traffic();
    test_lost_saturation();

    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_csr FAILED");
    end
    $display("tb_csr PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_csr timeout");
  end

endmodule
