// ============================================================================
// mr_vcsel.sv : output VC level and rank check
// ============================================================================

module mr_vcsel
  import mr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic             [PORT_IDX_BITS-1:0] port_id,
          mr_rtsel_if.vcsel                     sel,
          mr_rtres_if.vcsel                     rtres,
          mr_cfg_if.vcsel                       cfg
);

  typedef struct packed {
    logic                  legal;
    logic [LEVEL_BITS-1:0] level;
    mr_rank_e              rank;
  } level_t;

  function automatic mr_role_e role_of(input logic [PORT_BITS-1:0] port,
                                       input logic [NUM_PORTS-1:0][1:0] roles);
    return port_exists(port) ? mr_role_e'(roles[port[PORT_IDX_BITS-1:0]]) : ROLE_OFF;
  endfunction

  // level and rank on an output of the given role in the given phase
  function automatic level_t level_of(input mr_role_e role, input logic eject, input logic dest,
                                      input logic inter, input logic revised);
    level_t result;
    result = '{legal: 1'b0, level: 2'd0, rank: RANK_INJECT};
    unique case (role)
      ROLE_ENDPOINT: begin
        result.legal = eject;
        result.rank  = RANK_EJECT;
      end
      ROLE_LOCAL: begin
        result.legal = !eject;
        if (dest) begin
          result.level = 2'd3;
          result.rank  = RANK_L3;
        end else if (inter) begin
          result.level = 2'd2;
          result.rank  = RANK_L2;
        end else if (revised) begin
          result.level = 2'd1;
          result.rank  = RANK_L1;
        end else begin
          result.level = 2'd0;
          result.rank  = RANK_L0;
        end
      end
      ROLE_GLOBAL: begin
        result.legal = !eject && !dest;
        if (inter) begin
          result.level = 2'd1;
          result.rank  = RANK_G1;
        end else begin
          result.level = 2'd0;
          result.rank  = RANK_G0;
        end
      end
      default: result.legal = 1'b0;
    endcase
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Input rank
  // --------------------------------------------------------------------------
  mr_role_e                  in_role;
  logic     [LEVEL_BITS-1:0] in_level;
  mr_rank_e                  in_rank;

  assign in_role  = mr_role_e'(sel.roles[port_id]);
  assign in_level = sel.in_vc[LEVEL_BITS-1:0];

  // Levels that intake refuses on a port rank as ejection, so nothing can
  // climb above them.
  always_comb begin
    in_rank = RANK_EJECT;
    unique case (in_role)
      ROLE_ENDPOINT: in_rank = RANK_INJECT;
      ROLE_LOCAL: begin
        unique case (in_level)
          2'd0:    in_rank = RANK_L0;
          2'd1:    in_rank = RANK_L1;
          2'd2:    in_rank = RANK_L2;
          default: in_rank = RANK_L3;
        endcase
      end
      ROLE_GLOBAL: begin
        if (in_level == 2'd0) begin
          in_rank = RANK_G0;
        end else if (in_level == 2'd1) begin
          in_rank = RANK_G1;
        end
      end
      default: in_rank = RANK_EJECT;
    endcase
  end

  // --------------------------------------------------------------------------
  // Output level and rank
  // --------------------------------------------------------------------------
  // The alternate is a Valiant route from the source phase. Taken at the
  // first local hop it is the packet's revision, elsewhere it keeps the
  // head's revised bit.
  level_t out;
  level_t alt;

  assign out = level_of(role_of(sel.port, sel.roles), sel.eject, sel.dest, sel.inter, sel.revised);
  assign alt = level_of(
      role_of(sel.alt_port, sel.roles), 1'b0, 1'b0, 1'b0, sel.revised || sel.first_hop
  );

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  mr_drop_e  drop;
  logic      alt_ok;
  mr_route_t route;

  always_comb begin
    if (!sel.routable || !out.legal) begin
      drop = DROP_UNROUTABLE;
    end else if (out.rank <= in_rank) begin
      drop = DROP_NO_LEVEL;
    end else begin
      drop = DROP_NONE;
    end
  end

  assign alt_ok = sel.has_alt && alt.legal && (alt.rank > in_rank) && (drop == DROP_NONE);

  always_comb begin
    route                 = '0;
    route.drop            = drop;
    route.out_port        = sel.port;
    route.out_vc          = vc_of(sel.cls, out.level);
    route.nonminimal      = sel.nonminimal;
    route.inter_group     = sel.inter_group;
    route.revised         = sel.revised;
    route.has_alt         = alt_ok;
    route.alt_port        = alt_ok ? sel.alt_port : '0;
    route.alt_vc          = alt_ok ? vc_of(sel.cls, alt.level) : '0;
    route.alt_inter_group = alt_ok ? sel.alt_inter_group : '0;
    route.alt_revised     = alt_ok && (sel.revised || sel.first_hop);
    route.ordered         = sel.ordered;
    route.bank            = sel.bank;
    route.in_vc           = sel.in_vc;
  end

  logic      res_valid_q;
  mr_route_t res_route_q;
  logic      nonmin_q;
  logic      revised_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      nonmin_q    <= 1'b0;
      revised_q   <= 1'b0;
    end else begin
      res_valid_q <= sel.valid;
      nonmin_q    <= sel.valid && sel.valiant && (drop == DROP_NONE);
      revised_q   <= sel.valid && sel.valiant && sel.first_hop && (drop == DROP_NONE);
    end
  end

  always_ff @(posedge clk) begin
    res_route_q <= route;
  end

  assign rtres.valid = res_valid_q;
  assign rtres.route = res_route_q;

  // --------------------------------------------------------------------------
  // Routing statistics
  // --------------------------------------------------------------------------
  // Only packets that are sent count, so the strobes wait for the drop check.
  assign cfg.rt_nonmin = nonmin_q;
  assign cfg.rt_revised = revised_q;

endmodule
