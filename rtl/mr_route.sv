// ============================================================================
// mr_route.sv : two-bank route tables and table read
// ============================================================================

module mr_route
  import mr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          mr_rtreq_if.route  rtreq,
          mr_rtcand_if.route cand,
          mr_cfg_if.route    cfg
);

  localparam int NUM_BANKS = 2;
  localparam int GROUP_ADDR_BITS = GROUP_BITS + 1;
  localparam int PORT_ENTRY_BITS = $bits(mr_port_entry_t);

  // --------------------------------------------------------------------------
  // Bank
  // --------------------------------------------------------------------------
  // The tables are read in the request cycle only, so a head never spans a
  // swap and the new bank can be taken on the next edge in every cycle.
  logic active_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
    end else begin
      active_bank_q <= cfg.tbl_bank;
    end
  end

  assign cfg.active_bank = active_bank_q;

  // --------------------------------------------------------------------------
  // Phase and target group
  // --------------------------------------------------------------------------
  // The table read uses only the routing fields of the head.
  /* verilator lint_off UNUSEDSIGNAL */
  mr_head_t                  head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      in_group;
  logic                      at_switch;
  logic                      at_inter;
  logic     [GROUP_BITS-1:0] target_group;

  assign head         = rtreq.head;
  assign in_group     = (head.dst_group == cfg.my_group);
  assign at_switch    = (head.dst_switch == cfg.my_switch);
  assign at_inter     = head.nonminimal && (head.inter_group == cfg.my_group);
  assign target_group = (head.nonminimal && !at_inter) ? head.inter_group : head.dst_group;

  // --------------------------------------------------------------------------
  // Group table
  // --------------------------------------------------------------------------
  logic                       group_wr_en;
  logic [GROUP_ADDR_BITS-1:0] group_wr_addr;
  logic                       group_rd_en;
  logic [GROUP_ADDR_BITS-1:0] group_rd_addr;
  logic [  TBL_DATA_BITS-1:0] group_rd_data;

  assign group_wr_en   = cfg.tbl_wr_valid && (cfg.tbl_wr_sel == TBL_GROUP);
  assign group_wr_addr = {cfg.tbl_wr_bank, cfg.tbl_wr_index};
  assign group_rd_en   = rtreq.valid && !in_group;
  assign group_rd_addr = {active_bank_q, target_group};

  mr_ram_1r1w #(
      .DEPTH(NUM_BANKS * GROUP_ENTRIES),
      .WIDTH(TBL_DATA_BITS)
  ) u_group_table (
      .clk    (clk),
      .wr_en  (group_wr_en),
      .wr_addr(group_wr_addr),
      .wr_data(cfg.tbl_wr_data),
      .rd_en  (group_rd_en),
      .rd_addr(group_rd_addr),
      .rd_data(group_rd_data)
  );

  // --------------------------------------------------------------------------
  // Switch and endpoint tables
  // --------------------------------------------------------------------------
  mr_port_entry_t switch_table  [NUM_BANKS][  SWITCH_ENTRIES];
  mr_port_entry_t endpoint_table[NUM_BANKS][ENDPOINT_ENTRIES];
  mr_port_entry_t wr_entry;

  assign wr_entry = mr_port_entry_t'(cfg.tbl_wr_data[PORT_ENTRY_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < SWITCH_ENTRIES; i++) begin
          switch_table[b][i] <= '0;
        end
        for (int i = 0; i < ENDPOINT_ENTRIES; i++) begin
          endpoint_table[b][i] <= '0;
        end
      end
    end else if (cfg.tbl_wr_valid) begin
      if (cfg.tbl_wr_sel == TBL_SWITCH) begin
        switch_table[cfg.tbl_wr_bank][cfg.tbl_wr_index[SWITCH_BITS-1:0]] <= wr_entry;
      end
      if (cfg.tbl_wr_sel == TBL_ENDPOINT) begin
        endpoint_table[cfg.tbl_wr_bank][cfg.tbl_wr_index[ENDPOINT_BITS-1:0]] <= wr_entry;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidate register
  // --------------------------------------------------------------------------
  logic                            cand_valid_q;
  logic           [   VC_BITS-1:0] cand_vc_q;
  logic                            cand_cls_q;
  logic                            cand_nonminimal_q;
  logic           [GROUP_BITS-1:0] cand_inter_group_q;
  logic                            cand_revised_q;
  logic                            cand_eject_q;
  logic                            cand_dest_q;
  logic                            cand_inter_q;
  mr_port_entry_t                  cand_switch_q;
  mr_port_entry_t                  cand_endpoint_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= rtreq.valid;
    end
  end

  always_ff @(posedge clk) begin
    cand_vc_q          <= rtreq.in_vc;
    cand_cls_q         <= head.cls;
    cand_nonminimal_q  <= head.nonminimal;
    cand_inter_group_q <= head.inter_group;
    cand_revised_q     <= head.revised;
    cand_eject_q       <= in_group && at_switch;
    cand_dest_q        <= in_group && !at_switch;
    cand_inter_q       <= !in_group && at_inter;
    cand_switch_q      <= switch_table[active_bank_q][head.dst_switch];
    cand_endpoint_q    <= endpoint_table[active_bank_q][head.dst_endpoint];
  end

  assign cand.valid          = cand_valid_q;
  assign cand.in_vc          = cand_vc_q;
  assign cand.cls            = cand_cls_q;
  assign cand.nonminimal     = cand_nonminimal_q;
  assign cand.inter_group    = cand_inter_group_q;
  assign cand.revised        = cand_revised_q;
  assign cand.eject          = cand_eject_q;
  assign cand.dest           = cand_dest_q;
  assign cand.inter          = cand_inter_q;
  assign cand.group_entry    = mr_group_entry_t'(group_rd_data);
  assign cand.switch_entry   = cand_switch_q;
  assign cand.endpoint_entry = cand_endpoint_q;
  assign cand.roles          = cfg.roles;
  assign cand.port_mask      = cfg.port_mask;

  // --------------------------------------------------------------------------
  // Routing statistics
  // --------------------------------------------------------------------------
  // Every head keeps its routing state in this release, so no packet is
  // counted as newly nonminimal or revised.
  assign cfg.rt_nonmin       = 1'b0;
  assign cfg.rt_revised      = 1'b0;

endmodule
