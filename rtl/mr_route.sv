// ============================================================================
// mr_route.sv : route tables, table read and Valiant prefetch
// ============================================================================

module mr_route
  import mr_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic              [PORT_IDX_BITS-1:0] port_id,
          mr_rtreq_if.route                      rtreq,
          mr_rtcand_if.route                     cand,
          mr_cfg_if.route                        cfg
);

  localparam int GROUP_ADDR_BITS = GROUP_BITS + 1;
  localparam int PORT_ENTRY_BITS = $bits(mr_port_entry_t);
  localparam int SLOTS = VALIANT_CANDIDATES;
  localparam int PRODUCT_BITS = LFSR_BITS + GCOUNT_BITS;
  localparam logic [LFSR_BITS-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [LFSR_BITS-1:0] LFSR_ONE = 16'h0001;

  // --------------------------------------------------------------------------
  // Bank
  // --------------------------------------------------------------------------
  // A head reads the tables and takes its Valiant candidates in the request
  // cycle only, so a head never spans a swap and the new bank can be taken
  // on the next edge in every cycle.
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
  // Adaptive heads
  // --------------------------------------------------------------------------
  // A head from an endpoint that already names a Valiant route keeps it.
  mr_role_e                  in_role;
  logic     [LEVEL_BITS-1:0] in_level;
  logic                      many_groups;
  logic                      at_source;
  logic                      first_hop;
  logic                      adaptive;

  assign in_role = mr_role_e'(cfg.roles[port_id]);
  assign in_level = rtreq.in_vc[LEVEL_BITS-1:0];
  assign many_groups = (cfg.group_count >= GCOUNT_BITS'(MIN_ADAPT_GROUPS));
  assign at_source = (in_role == ROLE_ENDPOINT) && !head.nonminimal;
  assign first_hop   = (in_role == ROLE_LOCAL) && (in_level == '0) && !head.nonminimal
                       && !head.revised;
  assign adaptive = (at_source || first_hop) && !in_group && !head.ordered && many_groups;

  // --------------------------------------------------------------------------
  // Draws
  // --------------------------------------------------------------------------
  // A seed of zero would stop the LFSR, so it loads as one. The LFSR moves
  // a whole word per cycle, because draws in successive cycles would
  // otherwise be shifted copies of each other.
  logic [   LFSR_BITS-1:0] lfsr_q;
  logic [   LFSR_BITS-1:0] lfsr_next;
  logic [   LFSR_BITS-1:0] seed;
  logic [ GCOUNT_BITS-1:0] scale;
  // The low half of the product is the fraction that the scaling drops.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_BITS-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ GCOUNT_BITS-1:0] scaled_q;
  logic [ GCOUNT_BITS-1:0] skipped;
  logic                    draw_valid_q;
  logic [  GROUP_BITS-1:0] draw_group_q;

  assign seed = (cfg.lfsr_seed == '0) ? LFSR_ONE : cfg.lfsr_seed;

  always_comb begin
    lfsr_next = lfsr_q;
    for (int i = 0; i < LFSR_BITS; i++) begin
      lfsr_next = {1'b0, lfsr_next[LFSR_BITS-1:1]} ^ (lfsr_next[0] ? LFSR_TAPS : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_ONE;
    end else if (cfg.lfsr_load) begin
      lfsr_q <= seed;
    end else begin
      lfsr_q <= lfsr_next;
    end
  end

  // scale to the groups other than this one, then step over this one
  assign scale   = cfg.group_count - 1'b1;
  assign product = PRODUCT_BITS'(lfsr_q) * PRODUCT_BITS'(scale);
  assign skipped = scaled_q + GCOUNT_BITS'(scaled_q >= GCOUNT_BITS'(cfg.my_group));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_q     <= '0;
      draw_valid_q <= 1'b0;
      draw_group_q <= '0;
    end else begin
      scaled_q <= product[PRODUCT_BITS-1:LFSR_BITS];
      draw_valid_q <= many_groups && (skipped < cfg.group_count)
                      && (skipped < GCOUNT_BITS'(GROUP_ENTRIES));
      draw_group_q <= skipped[GROUP_BITS-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Valiant slots
  // --------------------------------------------------------------------------
  // Each slot holds a drawn group with its group table entry and the bank it
  // was read from. A slot is refetched when it is empty, when its bank is not
  // the selected bank, when SWITCH_ID or GROUP_COUNT has made its group
  // illegal, or after a head has costed it. A slot whose bank is neither in
  // use nor selected is emptied, because software may then write that bank.
  logic            [GROUP_BITS-1:0] slot_group_q   [SLOTS];
  mr_group_entry_t                  slot_entry_q   [SLOTS];
  logic                             slot_bank_q    [SLOTS];
  logic            [     SLOTS-1:0] slot_valid_q;
  logic            [     SLOTS-1:0] slot_used_q;

  logic                             fetch_valid_q;
  logic                             fetch_slot_q;
  logic            [GROUP_BITS-1:0] fetch_group_q;
  logic                             fetch_bank_q;

  logic            [     SLOTS-1:0] slot_stale;
  logic            [     SLOTS-1:0] slot_want;
  logic            [     SLOTS-1:0] slot_keep;
  logic            [     SLOTS-1:0] slot_taken;
  logic                             fetch_slot;
  logic                             fetch_distinct;
  logic                             fetch_issue;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_stale[k] = !slot_valid_q[k] || (slot_bank_q[k] != cfg.tbl_bank)
                      || (slot_group_q[k] == cfg.my_group)
                      || (GCOUNT_BITS'(slot_group_q[k]) >= cfg.group_count);
      slot_want[k]  = (slot_stale[k] || slot_used_q[k])
                      && !(fetch_valid_q && (fetch_slot_q == 1'(k)));
      slot_keep[k] = (slot_bank_q[k] == active_bank_q) || (slot_bank_q[k] == cfg.tbl_bank);
    end
  end

  // stale slots first
  always_comb begin
    if (slot_want[0] && slot_stale[0]) begin
      fetch_slot = 1'b0;
    end else if (slot_want[1] && slot_stale[1]) begin
      fetch_slot = 1'b1;
    end else begin
      fetch_slot = !slot_want[0];
    end
  end

  // the new group differs from the group kept in the other slot
  always_comb begin
    fetch_distinct = 1'b1;
    if (slot_valid_q[!fetch_slot] && (slot_group_q[!fetch_slot] == draw_group_q)) begin
      fetch_distinct = 1'b0;
    end
    if (fetch_valid_q && (fetch_slot_q != fetch_slot) && (fetch_group_q == draw_group_q)) begin
      fetch_distinct = 1'b0;
    end
  end

  assign fetch_issue = !rtreq.valid && draw_valid_q && (slot_want != '0) && fetch_distinct;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= fetch_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      fetch_slot_q  <= fetch_slot;
      fetch_group_q <= draw_group_q;
      fetch_bank_q  <= cfg.tbl_bank;
    end
  end

  // --------------------------------------------------------------------------
  // Group table
  // --------------------------------------------------------------------------
  // A prefetch reads the selected bank, which the next head will use and
  // which software never writes.
  logic                       group_wr_en;
  logic [GROUP_ADDR_BITS-1:0] group_wr_addr;
  logic                       head_rd_en;
  logic                       group_rd_en;
  logic [GROUP_ADDR_BITS-1:0] group_rd_addr;
  logic [  TBL_DATA_BITS-1:0] group_rd_data;

  assign group_wr_en = cfg.tbl_wr_valid && (cfg.tbl_wr_sel == TBL_GROUP);
  assign group_wr_addr = {cfg.tbl_wr_bank, cfg.tbl_wr_index};
  assign head_rd_en = rtreq.valid && !in_group;
  assign group_rd_en = head_rd_en || fetch_issue;
  assign group_rd_addr = rtreq.valid ? {active_bank_q, target_group} : {cfg.tbl_bank, draw_group_q};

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
  // Valiant candidates of the head
  // --------------------------------------------------------------------------
  logic            [    SLOTS-1:0] slot_cost;
  logic            [    SLOTS-1:0] offer;
  logic            [    SLOTS-1:0] offer_usable;
  logic            [PORT_BITS-1:0] offer_port   [SLOTS];
  /* verilator lint_off UNUSEDSIGNAL */
  mr_group_entry_t                 offer_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            usable0;
  logic                            usable1;

  // A slot holding the destination group is costed without being offered,
  // so a run of heads to one group does not keep that group in the slot.
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_cost[k] = adaptive && slot_valid_q[k] && (slot_bank_q[k] == active_bank_q)
                     && (slot_group_q[k] != cfg.my_group)
                     && (GCOUNT_BITS'(slot_group_q[k]) < cfg.group_count);
      offer[k] = slot_cost[k] && (slot_group_q[k] != head.dst_group);
      offer_entry = slot_entry_q[k];
      usable0 = port_usable(offer_entry.valid0, offer_entry.port0, cfg.port_mask, cfg.roles);
      usable1 = port_usable(offer_entry.valid1, offer_entry.port1, cfg.port_mask, cfg.roles);
      offer_usable[k] = usable0 || usable1;
      offer_port[k] = usable0 ? offer_entry.port0 : offer_entry.port1;
    end
  end

  assign slot_taken = (rtreq.valid ? slot_cost : '0);

  // --------------------------------------------------------------------------
  // Slot update
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_used_q  <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (fetch_valid_q && (fetch_slot_q == 1'(k))) begin
          slot_valid_q[k] <= (fetch_bank_q == active_bank_q) || (fetch_bank_q == cfg.tbl_bank);
          slot_used_q[k]  <= 1'b0;
        end else begin
          slot_valid_q[k] <= slot_valid_q[k] && slot_keep[k];
          slot_used_q[k]  <= slot_used_q[k] || slot_taken[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (fetch_valid_q && (fetch_slot_q == 1'(k))) begin
        slot_group_q[k] <= fetch_group_q;
        slot_entry_q[k] <= mr_group_entry_t'(group_rd_data);
        slot_bank_q[k]  <= fetch_bank_q;
      end
    end
  end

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
  logic                                            cand_valid_q;
  logic           [   VC_BITS-1:0]                 cand_vc_q;
  logic                                            cand_cls_q;
  logic                                            cand_nonminimal_q;
  logic           [GROUP_BITS-1:0]                 cand_inter_group_q;
  logic                                            cand_revised_q;
  logic                                            cand_eject_q;
  logic                                            cand_dest_q;
  logic                                            cand_inter_q;
  logic                                            cand_adaptive_q;
  logic                                            cand_first_hop_q;
  logic                                            cand_ordered_q;
  logic                                            cand_bank_q;
  mr_port_entry_t                                  cand_switch_q;
  mr_port_entry_t                                  cand_endpoint_q;
  logic           [     SLOTS-1:0]                 cand_valiant_valid_q;
  logic           [     SLOTS-1:0][GROUP_BITS-1:0] cand_valiant_group_q;
  logic           [     SLOTS-1:0][ PORT_BITS-1:0] cand_valiant_port_q;
  logic           [     SLOTS-1:0][ HOPS_BITS-1:0] cand_valiant_hops_q;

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
    cand_adaptive_q    <= adaptive;
    cand_first_hop_q   <= first_hop;
    cand_ordered_q     <= head.ordered;
    cand_bank_q        <= active_bank_q;
    cand_switch_q      <= switch_table[active_bank_q][head.dst_switch];
    cand_endpoint_q    <= endpoint_table[active_bank_q][head.dst_endpoint];
    for (int k = 0; k < SLOTS; k++) begin
      cand_valiant_valid_q[k] <= offer[k] && offer_usable[k];
      cand_valiant_group_q[k] <= slot_group_q[k];
      cand_valiant_port_q[k]  <= offer_port[k];
      cand_valiant_hops_q[k]  <= slot_entry_q[k].hops;
    end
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
  assign cand.adaptive       = cand_adaptive_q;
  assign cand.first_hop      = cand_first_hop_q;
  assign cand.ordered        = cand_ordered_q;
  assign cand.bank           = cand_bank_q;
  assign cand.group_entry    = mr_group_entry_t'(group_rd_data);
  assign cand.switch_entry   = cand_switch_q;
  assign cand.endpoint_entry = cand_endpoint_q;
  assign cand.valiant_valid  = cand_valiant_valid_q;
  assign cand.valiant_group  = cand_valiant_group_q;
  assign cand.valiant_port   = cand_valiant_port_q;
  assign cand.valiant_hops   = cand_valiant_hops_q;
  assign cand.roles          = cfg.roles;
  assign cand.port_mask      = cfg.port_mask;

endmodule
