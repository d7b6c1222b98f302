// ============================================================================
// mr_route_chk.sv : route pipeline stage order and table assertions
// ============================================================================

// One instance is bound to each unit of the route pipeline. Every unit takes
// one head per cycle and hands it on LATENCY cycles later, so together they
// give one result per request, in order, four cycles after it.
module mr_route_chk
  import mr_pkg::*;
#(
    parameter int ADDR_BITS = 1,
    parameter int LATENCY   = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic [  VC_BITS-1:0] in_vc,
    input logic                 out_valid,
    input logic [  VC_BITS-1:0] out_vc,
    input logic                 ram_wr_en,
    input logic [ADDR_BITS-1:0] ram_wr_addr,
    input logic                 ram_rd_en,
    input logic [ADDR_BITS-1:0] ram_rd_addr,
    input logic                 bank_idle,
    input logic                 bank_request,
    input logic                 bank_active,

    // Valiant draws, connected in mr_route only
    input logic                          draw_many,
    input logic [       GCOUNT_BITS-1:0] draw_index,
    input logic [        GROUP_BITS-1:0] my_group,
    input logic                          head_adaptive,
    input logic [        GROUP_BITS-1:0] head_dst_group,
    input logic [VALIANT_CANDIDATES-1:0] slot_valid,
    input logic [        GROUP_BITS-1:0] slot_group    [VALIANT_CANDIDATES],
    input logic                          slot_bank     [VALIANT_CANDIDATES],
    input logic [VALIANT_CANDIDATES-1:0] slot_used,
    input logic [       GCOUNT_BITS-1:0] group_count,
    input logic                          fetch_valid,
    input logic                          fetch_slot
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Stage order
  // --------------------------------------------------------------------------
  logic [31:0] in_count_q;
  logic [31:0] out_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + 32'(in_valid);
      out_count_q <= out_count_q + 32'(out_valid);
    end
  end

  a_one_result :
  assert property (in_valid |-> ##LATENCY out_valid && out_vc == $past(in_vc, LATENCY))
  else $error("head on vc %0d lost or reordered in the stage", $past(in_vc, LATENCY));

  a_no_extra :
  assert property (!in_valid |-> ##LATENCY !out_valid)
  else $error("stage result without a request");

  a_count :
  assert property (out_count_q <= in_count_q && out_count_q + LATENCY >= in_count_q)
  else $error("stage counts %0d requests and %0d results", in_count_q, out_count_q);

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  a_ram_collision :
  assert property (ram_wr_en && ram_rd_en |-> ram_wr_addr != ram_rd_addr)
  else $error("group table read and write of address %0h in one cycle", ram_rd_addr);

  a_bank_swap :
  assert property (bank_idle |=> bank_active == $past(bank_request))
  else $error("idle port did not take the requested bank");

  // --------------------------------------------------------------------------
  // Valiant slots
  // --------------------------------------------------------------------------
  // A fetch that lands in the cycle of the head replaces the costed group, so
  // the new group starts uncosted. The slots are checked as one mask, because
  // in a generate loop the 5.052 release of Verilator mixes up their signals.
  logic [VALIANT_CANDIDATES-1:0] dest_seen;
  logic [VALIANT_CANDIDATES-1:0] must_cost;

  always_comb begin
    for (int k = 0; k < VALIANT_CANDIDATES; k++) begin
      dest_seen[k] = in_valid && head_adaptive && slot_valid[k] && (slot_bank[k] == bank_active)
                     && (slot_group[k] == head_dst_group) && (slot_group[k] != my_group)
                     && (GCOUNT_BITS'(slot_group[k]) < group_count);
      must_cost[k] = dest_seen[k] && !(fetch_valid && (fetch_slot == 1'(k)));
    end
  end

  a_cost_destination :
  assert property ((must_cost != '0) |=> ($past(must_cost) & ~slot_used) == '0)
  else $error("slots %b holding the destination group were not costed", $past(must_cost));

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic slot_dest;

  always_comb begin
    slot_dest = 1'b0;
    for (int k = 0; k < VALIANT_CANDIDATES; k++) begin
      slot_dest = slot_dest || (slot_valid[k] && (slot_group[k] == head_dst_group));
    end
  end

  c_swap_mid_route :
  cover property (in_valid && (bank_request != bank_active));

  c_swap_idle :
  cover property (bank_idle && (bank_request != bank_active));

  // The scaled draw is an index among the other groups, so an index equal to
  // this group is the draw that steps over it.
  c_draw_source :
  cover property (draw_many && (draw_index == GCOUNT_BITS'(my_group)));

  c_draw_destination :
  cover property (in_valid && head_adaptive && slot_dest);

endmodule

bind mr_route mr_route_chk #(
    .ADDR_BITS(GROUP_BITS + 1)
) u_route_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (rtreq.valid),
    .in_vc         (rtreq.in_vc),
    .out_valid     (cand.valid),
    .out_vc        (cand.in_vc),
    .ram_wr_en     (group_wr_en),
    .ram_wr_addr   (group_wr_addr),
    .ram_rd_en     (group_rd_en),
    .ram_rd_addr   (group_rd_addr),
    .bank_idle     (!rtreq.valid),
    .bank_request  (cfg.tbl_bank),
    .bank_active   (cfg.active_bank),
    .draw_many     (many_groups),
    .draw_index    (scaled_q),
    .my_group      (cfg.my_group),
    .head_adaptive (adaptive),
    .head_dst_group(head.dst_group),
    .slot_valid    (slot_valid_q),
    .slot_group    (slot_group_q),
    .slot_bank     (slot_bank_q),
    .slot_used     (slot_used_q),
    .group_count   (cfg.group_count),
    .fetch_valid   (fetch_valid_q),
    .fetch_slot    (fetch_slot_q)
);

bind mr_adapt mr_route_chk #(
    .LATENCY(2)
) u_route_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (cand.valid),
    .in_vc         (cand.in_vc),
    .out_valid     (sel.valid),
    .out_vc        (sel.in_vc),
    .ram_wr_en     (1'b0),
    .ram_wr_addr   (1'b0),
    .ram_rd_en     (1'b0),
    .ram_rd_addr   (1'b0),
    .bank_idle     (1'b0),
    .bank_request  (1'b0),
    .bank_active   (1'b0),
    .draw_many     (1'b0),
    .draw_index    ('0),
    .my_group      ('0),
    .head_adaptive (1'b0),
    .head_dst_group('0),
    .slot_valid    ('0),
    .slot_group    ('{default: '0}),
    .slot_bank     ('{default: '0}),
    .slot_used     ('0),
    .group_count   ('0),
    .fetch_valid   (1'b0),
    .fetch_slot    (1'b0)
);

bind mr_vcsel mr_route_chk u_route_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (sel.valid),
    .in_vc         (sel.in_vc),
    .out_valid     (rtres.valid),
    .out_vc        (rtres.route.in_vc),
    .ram_wr_en     (1'b0),
    .ram_wr_addr   (1'b0),
    .ram_rd_en     (1'b0),
    .ram_rd_addr   (1'b0),
    .bank_idle     (1'b0),
    .bank_request  (1'b0),
    .bank_active   (1'b0),
    .draw_many     (1'b0),
    .draw_index    ('0),
    .my_group      ('0),
    .head_adaptive (1'b0),
    .head_dst_group('0),
    .slot_valid    ('0),
    .slot_group    ('{default: '0}),
    .slot_bank     ('{default: '0}),
    .slot_used     ('0),
    .group_count   ('0),
    .fetch_valid   (1'b0),
    .fetch_slot    (1'b0)
);
