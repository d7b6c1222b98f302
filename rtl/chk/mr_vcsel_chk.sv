// ============================================================================
// mr_vcsel_chk.sv : rank rise and alternate of every routed packet
// ============================================================================

module mr_vcsel_chk
  import mr_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic      [PORT_IDX_BITS-1:0]      port_id,
    input logic      [    NUM_PORTS-1:0][1:0] roles,
    input logic                               res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input mr_route_t                          res_route
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Ranks from roles and levels
  // --------------------------------------------------------------------------
  // An input level that intake refuses, or a level that no output of that
  // role carries, gives -1.
  function automatic int input_rank(input logic [1:0] role, input logic [LEVEL_BITS-1:0] level);
    case (role)
      2'd0: return 0;
      2'd1: return (level == 2'd0) ? 1 : (level == 2'd1) ? 2 : (level == 2'd2) ? 4 : 6;
      2'd2: return (level == 2'd0) ? 3 : (level == 2'd1) ? 5 : -1;
      default: return -1;
    endcase
  endfunction

  function automatic int output_rank(input logic [1:0] role, input logic [LEVEL_BITS-1:0] level);
    case (role)
      2'd0: return (level == 2'd0) ? 7 : -1;
      2'd1: return (level == 2'd0) ? 1 : (level == 2'd1) ? 2 : (level == 2'd2) ? 4 : 6;
      2'd2: return (level == 2'd0) ? 3 : (level == 2'd1) ? 5 : -1;
      default: return -1;
    endcase
  endfunction

  // The result was computed with the roles of the cycle before.
  logic [NUM_PORTS-1:0][1:0] roles_q;

  always_ff @(posedge clk) begin
    roles_q <= roles;
  end

  function automatic logic [1:0] role_at(input logic [PORT_BITS-1:0] port,
                                         input logic [NUM_PORTS-1:0][1:0] table_roles);
    return port_exists(port) ? table_roles[port[PORT_IDX_BITS-1:0]] : 2'd3;
  endfunction

  int in_rank;
  int out_rank;
  int alt_rank;

  always_comb begin
    in_rank  = input_rank(roles_q[port_id], res_route.in_vc[LEVEL_BITS-1:0]);
    out_rank = output_rank(role_at(res_route.out_port, roles_q), res_route.out_vc[LEVEL_BITS-1:0]);
    alt_rank = output_rank(role_at(res_route.alt_port, roles_q), res_route.alt_vc[LEVEL_BITS-1:0]);
  end

  // --------------------------------------------------------------------------
  // Rank rise
  // --------------------------------------------------------------------------
  a_rank_rises :
  assert property (res_valid && (res_route.drop == DROP_NONE) |->
                   (out_rank >= 0) && (in_rank >= 0) && (out_rank > in_rank))
  else $error("routed packet from rank %0d to rank %0d", in_rank, out_rank);

  a_alt_rank_rises :
  assert property (res_valid && res_route.has_alt |->
                   (res_route.drop == DROP_NONE) && (alt_rank >= 0) && (alt_rank > in_rank))
  else $error("alternate route from rank %0d to rank %0d", in_rank, alt_rank);

  a_alt_differs :
  assert property (res_valid && res_route.has_alt |->
                   ({res_route.alt_port, res_route.alt_vc} != {res_route.out_port, res_route.out_vc}))
  else $error("alternate on output %0d, the output and VC of the route", res_route.alt_port);

  a_class_kept :
  assert property (res_valid && (res_route.drop == DROP_NONE) |->
                   (res_route.out_vc[VC_BITS-1] == res_route.in_vc[VC_BITS-1]))
  else $error("routed packet changed class");

endmodule

bind mr_vcsel mr_vcsel_chk u_vcsel_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .port_id  (port_id),
    .roles    (sel.roles),
    .res_valid(rtres.valid),
    .res_route(rtres.route)
);
