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
          mr_rtres_if.vcsel                     rtres
);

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
  mr_role_e                  out_role;
  logic                      out_legal;
  logic     [LEVEL_BITS-1:0] out_level;
  mr_rank_e                  out_rank;

  assign out_role = port_exists(
      sel.port
  ) ? mr_role_e'(sel.roles[sel.port[PORT_IDX_BITS-1:0]]) : ROLE_OFF;

  always_comb begin
    out_legal = 1'b0;
    out_level = 2'd0;
    out_rank  = RANK_INJECT;
    unique case (out_role)
      ROLE_ENDPOINT: begin
        out_legal = sel.eject;
        out_rank  = RANK_EJECT;
      end
      ROLE_LOCAL: begin
        out_legal = !sel.eject;
        if (sel.dest) begin
          out_level = 2'd3;
          out_rank  = RANK_L3;
        end else if (sel.inter) begin
          out_level = 2'd2;
          out_rank  = RANK_L2;
        end else if (sel.revised) begin
          out_level = 2'd1;
          out_rank  = RANK_L1;
        end else begin
          out_level = 2'd0;
          out_rank  = RANK_L0;
        end
      end
      ROLE_GLOBAL: begin
        out_legal = !sel.eject && !sel.dest;
        if (sel.inter) begin
          out_level = 2'd1;
          out_rank  = RANK_G1;
        end else begin
          out_level = 2'd0;
          out_rank  = RANK_G0;
        end
      end
      default: out_legal = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  mr_drop_e  drop;
  mr_route_t route;

  always_comb begin
    if (!sel.routable || !out_legal) begin
      drop = DROP_UNROUTABLE;
    end else if (out_rank <= in_rank) begin
      drop = DROP_NO_LEVEL;
    end else begin
      drop = DROP_NONE;
    end
  end

  always_comb begin
    route             = '0;
    route.drop        = drop;
    route.out_port    = sel.port;
    route.out_vc      = vc_of(sel.cls, out_level);
    route.nonminimal  = sel.nonminimal;
    route.inter_group = sel.inter_group;
    route.revised     = sel.revised;
    route.has_alt     = 1'b0;
    route.in_vc       = sel.in_vc;
  end

  logic      res_valid_q;
  mr_route_t res_route_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= sel.valid;
    end
  end

  always_ff @(posedge clk) begin
    res_route_q <= route;
  end

  assign rtres.valid = res_valid_q;
  assign rtres.route = res_route_q;

endmodule
