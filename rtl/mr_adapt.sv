// ============================================================================
// mr_adapt.sv : output port choice, minimal or Valiant by cost
// ============================================================================

module mr_adapt
  import mr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          mr_rtcand_if.adapt cand,
          mr_cong_if.adapt   cong,
          mr_cfg_if.adapt    cfg,
          mr_rtsel_if.adapt  sel
);

  localparam int SLOTS = VALIANT_CANDIDATES;
  localparam int SUM_BITS = COST_BITS + 1;

  typedef logic [COST_BITS-1:0] cost_t;

  // metric times a small hop count, by shift and add
  function automatic cost_t times_hops(input logic [METRIC_BITS-1:0] metric,
                                       input logic [VALIANT_HOPS_BITS-1:0] hops);
    cost_t sum;
    sum = '0;
    for (int b = 0; b < VALIANT_HOPS_BITS; b++) begin
      if (hops[b]) begin
        sum = sum + (cost_t'(metric) << b);
      end
    end
    return sum;
  endfunction

  // Ports that do not exist are never usable, so their metric is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [METRIC_BITS-1:0] metric_of(
      input logic [PORT_BITS-1:0] port, input logic [NUM_PORTS-1:0][METRIC_BITS-1:0] metrics);
    return metrics[port[PORT_IDX_BITS-1:0]];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Stage 1: usable ports and costs
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Minimal ports
  // --------------------------------------------------------------------------
  logic                 first_valid;
  logic [PORT_BITS-1:0] first_port;
  logic                 second_valid;
  logic [PORT_BITS-1:0] second_port;

  always_comb begin
    first_valid  = cand.group_entry.valid0;
    first_port   = cand.group_entry.port0;
    second_valid = cand.group_entry.valid1;
    second_port  = cand.group_entry.port1;
    if (cand.eject) begin
      first_valid  = cand.endpoint_entry.valid;
      first_port   = cand.endpoint_entry.port;
      second_valid = 1'b0;
    end else if (cand.dest) begin
      first_valid  = cand.switch_entry.valid;
      first_port   = cand.switch_entry.port;
      second_valid = 1'b0;
    end
  end

  logic first_usable;
  logic second_usable;

  assign first_usable  = port_usable(first_valid, first_port, cand.port_mask, cand.roles);
  assign second_usable = port_usable(second_valid, second_port, cand.port_mask, cand.roles);

  // --------------------------------------------------------------------------
  // Costs
  // --------------------------------------------------------------------------
  logic  [VALIANT_HOPS_BITS-1:0] min_hops;
  logic  [      METRIC_BITS-1:0] first_metric;
  logic  [      METRIC_BITS-1:0] second_metric;
  cost_t                         first_cost;
  cost_t                         second_cost;
  logic                          second_best;
  logic  [      METRIC_BITS-1:0] valiant_metric[SLOTS];
  cost_t                         valiant_cost  [SLOTS];

  assign min_hops = VALIANT_HOPS_BITS'(cand.group_entry.hops);
  assign first_metric = metric_of(first_port, cong.metrics);
  assign second_metric = metric_of(second_port, cong.metrics);
  assign first_cost = times_hops(first_metric, min_hops);
  assign second_cost = times_hops(second_metric, min_hops);

  // Both minimal ports share the hop count, so the metrics decide the cheaper
  // one without waiting for the products. port0 wins a tie.
  assign second_best = second_usable
                       && (!first_usable || ((min_hops != '0) && (second_metric < first_metric)));

  // candidate ports calmer than the minimal port
  logic [METRIC_BITS-1:0] min_metric;
  logic [      SLOTS-1:0] valiant_calmer;

  assign min_metric = second_best ? second_metric : first_metric;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      valiant_metric[k] = metric_of(cand.valiant_port[k], cong.metrics);
      valiant_calmer[k] = valiant_metric[k] < min_metric;
      valiant_cost[k] = times_hops(valiant_metric[k], min_hops) + times_hops(
          valiant_metric[k], VALIANT_HOPS_BITS'(cand.valiant_hops[k])) + cost_t'(cfg.adapt_bias);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------
  logic                                   cost_valid_q;
  logic  [   VC_BITS-1:0]                 cost_vc_q;
  logic                                   cost_cls_q;
  logic                                   cost_nonminimal_q;
  logic  [GROUP_BITS-1:0]                 cost_inter_group_q;
  logic                                   cost_revised_q;
  logic                                   cost_ordered_q;
  logic                                   cost_bank_q;
  logic                                   cost_eject_q;
  logic                                   cost_dest_q;
  logic                                   cost_inter_q;
  logic                                   cost_adaptive_q;
  logic                                   cost_first_hop_q;
  logic                                   cost_routable_q;
  logic  [ PORT_BITS-1:0]                 cost_port_q;
  cost_t                                  cost_min_q;
  logic  [     SLOTS-1:0]                 cost_valiant_valid_q;
  logic  [     SLOTS-1:0][GROUP_BITS-1:0] cost_valiant_group_q;
  logic  [     SLOTS-1:0][ PORT_BITS-1:0] cost_valiant_port_q;
  logic  [     SLOTS-1:0]                 cost_valiant_calmer_q;
  cost_t                                  cost_valiant_q        [SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= cand.valid;
    end
  end

  // An adaptive head takes the cheaper minimal port, any other head the
  // first usable one.
  always_ff @(posedge clk) begin
    cost_vc_q <= cand.in_vc;
    cost_cls_q <= cand.cls;
    cost_nonminimal_q <= cand.nonminimal;
    cost_inter_group_q <= cand.inter_group;
    cost_revised_q <= cand.revised;
    cost_ordered_q <= cand.ordered;
    cost_bank_q <= cand.bank;
    cost_eject_q <= cand.eject;
    cost_dest_q <= cand.dest;
    cost_inter_q <= cand.inter;
    cost_adaptive_q <= cand.adaptive;
    cost_first_hop_q <= cand.first_hop;
    cost_routable_q <= first_usable || second_usable;
    cost_port_q <= (first_usable && !(cand.adaptive && second_best)) ? first_port : second_port;
    cost_min_q <= second_best ? second_cost : first_cost;
    cost_valiant_valid_q <= cand.valiant_valid;
    cost_valiant_group_q <= cand.valiant_group;
    cost_valiant_port_q <= cand.valiant_port;
    cost_valiant_calmer_q <= valiant_calmer;
    for (int k = 0; k < SLOTS; k++) begin
      cost_valiant_q[k] <= valiant_cost[k];
    end
  end

  // ==========================================================================
  // Stage 2: choice and hysteresis
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Best Valiant candidate
  // --------------------------------------------------------------------------
  logic                  valiant_any;
  logic                  valiant_pick;
  logic [ PORT_BITS-1:0] valiant_best_port;
  logic [GROUP_BITS-1:0] valiant_best_group;

  // the first candidate on a tie
  assign valiant_any = cost_valiant_valid_q != '0;
  assign valiant_pick = cost_valiant_valid_q[1]
                        && (!cost_valiant_valid_q[0] || (cost_valiant_q[1] < cost_valiant_q[0]));
  assign valiant_best_port = cost_valiant_port_q[valiant_pick];
  assign valiant_best_group = cost_valiant_group_q[valiant_pick];

  // --------------------------------------------------------------------------
  // Alternate
  // --------------------------------------------------------------------------
  // A candidate on the minimal port would move the packet onto the output and
  // VC it already waits for, so the other candidate stands in for it. The
  // port alone decides, because at an adaptive head the same port also gives
  // the same VC, except a local port at the first local hop, whose route is
  // dropped for its rank. The stand-in must also be less congested than the
  // minimal port, or a denial on a slow output would move the packet onto a
  // starved one.
  logic [SLOTS-1:0] alt_usable;
  logic             alt_pick;
  logic             alt_any;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      alt_usable[k] = cost_valiant_valid_q[k] && (cost_valiant_port_q[k] != cost_port_q);
    end
  end

  assign alt_pick = alt_usable[valiant_pick] ? valiant_pick : !valiant_pick;
  assign alt_any = alt_usable[alt_pick]
                   && ((alt_pick == valiant_pick) || cost_valiant_calmer_q[alt_pick]);

  // --------------------------------------------------------------------------
  // Hysteresis
  // --------------------------------------------------------------------------
  // Both candidates are compared with the minimal cost at once, and the best
  // one's results are taken afterwards, to keep the compare off the choice.
  logic [NUM_PORTS-1:0] hyst_q;
  logic [    SLOTS-1:0] set_by;
  logic [    SLOTS-1:0] clear_by;
  logic                 compare;
  logic                 bit_now;
  logic                 bit_next;
  logic                 go_valiant;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      set_by[k] = SUM_BITS'(cost_min_q) > SUM_BITS'(cost_valiant_q[k]) + SUM_BITS'(cfg.adapt_hyst);
      clear_by[k] = SUM_BITS'(cost_valiant_q[k])
                    > SUM_BITS'(cost_min_q) + SUM_BITS'(cfg.adapt_hyst);
    end
  end

  assign compare = cost_adaptive_q && cost_routable_q && valiant_any;
  assign bit_now = hyst_q[cost_port_q[PORT_IDX_BITS-1:0]];
  assign bit_next = set_by[valiant_pick] || (bit_now && !clear_by[valiant_pick]);
  assign go_valiant = compare && bit_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hyst_q <= '0;
    end else if (cost_valid_q && compare) begin
      hyst_q[cost_port_q[PORT_IDX_BITS-1:0]] <= bit_next;
    end
  end

  // --------------------------------------------------------------------------
  // Selection register
  // --------------------------------------------------------------------------
  logic                  sel_valid_q;
  logic [   VC_BITS-1:0] sel_vc_q;
  logic                  sel_cls_q;
  logic                  sel_nonminimal_q;
  logic [GROUP_BITS-1:0] sel_inter_group_q;
  logic                  sel_revised_q;
  logic                  sel_ordered_q;
  logic                  sel_bank_q;
  logic                  sel_eject_q;
  logic                  sel_dest_q;
  logic                  sel_inter_q;
  logic                  sel_routable_q;
  logic [ PORT_BITS-1:0] sel_port_q;
  logic                  sel_valiant_q;
  logic                  sel_first_hop_q;
  logic                  sel_has_alt_q;
  logic [ PORT_BITS-1:0] sel_alt_port_q;
  logic [GROUP_BITS-1:0] sel_alt_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= cost_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    sel_vc_q          <= cost_vc_q;
    sel_cls_q         <= cost_cls_q;
    sel_nonminimal_q  <= cost_nonminimal_q || go_valiant;
    sel_inter_group_q <= go_valiant ? valiant_best_group : cost_inter_group_q;
    sel_revised_q     <= cost_revised_q || (go_valiant && cost_first_hop_q);
    sel_ordered_q     <= cost_ordered_q;
    sel_bank_q        <= cost_bank_q;
    sel_eject_q       <= cost_eject_q;
    sel_dest_q        <= cost_dest_q;
    sel_inter_q       <= cost_inter_q;
    sel_routable_q    <= cost_routable_q;
    sel_port_q        <= go_valiant ? valiant_best_port : cost_port_q;
    sel_valiant_q     <= go_valiant;
    sel_first_hop_q   <= cost_first_hop_q;
    sel_has_alt_q     <= compare && !go_valiant && alt_any;
    sel_alt_port_q    <= cost_valiant_port_q[alt_pick];
    sel_alt_group_q   <= cost_valiant_group_q[alt_pick];
  end

  assign sel.valid           = sel_valid_q;
  assign sel.in_vc           = sel_vc_q;
  assign sel.cls             = sel_cls_q;
  assign sel.nonminimal      = sel_nonminimal_q;
  assign sel.inter_group     = sel_inter_group_q;
  assign sel.revised         = sel_revised_q;
  assign sel.ordered         = sel_ordered_q;
  assign sel.bank            = sel_bank_q;
  assign sel.eject           = sel_eject_q;
  assign sel.dest            = sel_dest_q;
  assign sel.inter           = sel_inter_q;
  assign sel.routable        = sel_routable_q;
  assign sel.port            = sel_port_q;
  assign sel.valiant         = sel_valiant_q;
  assign sel.first_hop       = sel_first_hop_q;
  assign sel.has_alt         = sel_has_alt_q;
  assign sel.alt_port        = sel_alt_port_q;
  assign sel.alt_inter_group = sel_alt_group_q;
  assign sel.roles           = cand.roles;

endmodule
