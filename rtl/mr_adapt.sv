// ============================================================================
// mr_adapt.sv : output port choice, deterministic minimal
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

  // --------------------------------------------------------------------------
  // Candidate ports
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

  // --------------------------------------------------------------------------
  // Usable ports
  // --------------------------------------------------------------------------
  // A port is usable when its entry is valid, the port exists on this array,
  // it is not masked and its role is not off.
  function automatic logic port_usable(input logic valid, input logic [PORT_BITS-1:0] port,
                                       input logic [NUM_PORTS-1:0] mask,
                                       input logic [NUM_PORTS-1:0][1:0] roles);
    logic [PORT_IDX_BITS-1:0] index;
    index = port[PORT_IDX_BITS-1:0];
    return valid && port_exists(port) && !mask[index] && (mr_role_e'(roles[index]) != ROLE_OFF);
  endfunction

  logic first_usable;
  logic second_usable;

  assign first_usable  = port_usable(first_valid, first_port, cand.port_mask, cand.roles);
  assign second_usable = port_usable(second_valid, second_port, cand.port_mask, cand.roles);

  // --------------------------------------------------------------------------
  // Selection register
  // --------------------------------------------------------------------------
  logic                  sel_valid_q;
  logic [   VC_BITS-1:0] sel_vc_q;
  logic                  sel_cls_q;
  logic                  sel_nonminimal_q;
  logic [GROUP_BITS-1:0] sel_inter_group_q;
  logic                  sel_revised_q;
  logic                  sel_eject_q;
  logic                  sel_dest_q;
  logic                  sel_inter_q;
  logic                  sel_routable_q;
  logic [ PORT_BITS-1:0] sel_port_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= cand.valid;
    end
  end

  always_ff @(posedge clk) begin
    sel_vc_q          <= cand.in_vc;
    sel_cls_q         <= cand.cls;
    sel_nonminimal_q  <= cand.nonminimal;
    sel_inter_group_q <= cand.inter_group;
    sel_revised_q     <= cand.revised;
    sel_eject_q       <= cand.eject;
    sel_dest_q        <= cand.dest;
    sel_inter_q       <= cand.inter;
    sel_routable_q    <= first_usable || second_usable;
    sel_port_q        <= first_usable ? first_port : second_port;
  end

  assign sel.valid       = sel_valid_q;
  assign sel.in_vc       = sel_vc_q;
  assign sel.cls         = sel_cls_q;
  assign sel.nonminimal  = sel_nonminimal_q;
  assign sel.inter_group = sel_inter_group_q;
  assign sel.revised     = sel_revised_q;
  assign sel.eject       = sel_eject_q;
  assign sel.dest        = sel_dest_q;
  assign sel.inter       = sel_inter_q;
  assign sel.routable    = sel_routable_q;
  assign sel.port        = sel_port_q;
  assign sel.roles       = cand.roles;

endmodule
