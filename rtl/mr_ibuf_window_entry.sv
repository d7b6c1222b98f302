// ============================================================================
// mr_ibuf_window_entry.sv : slots, lengths and routes of the window entries
// ============================================================================

module mr_ibuf_window_entry
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int BUF_BITS    = 1 + TILE_BITS,
    localparam int TARGET_BITS = PORT_BITS + VC_BITS
) (
    input logic clk,
    input logic rst_n,

    // window entry write
    input logic                      enter_valid,
    input logic      [ TAG_BITS-1:0] enter_entry,
    input logic      [SLOT_BITS-1:0] enter_slot,
    input logic      [ LEN_BITS-1:0] enter_length,
    input logic                      enter_routed,
    input mr_route_t                 enter_route,

    // route result with its head slot
    input logic                      result_valid,
    input logic      [SLOT_BITS-1:0] result_slot,
    input mr_route_t                 result_route,

    // alternate of a moved packet, of which only the alternate fields are read
    input logic      [NUM_ENTRIES-1:0] move_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    input mr_route_t                   alt_route,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry flags
    input logic [NUM_ENTRIES-1:0] entry_valid,
    input logic [NUM_ENTRIES-1:0] entry_routed,

    // new targets
    output logic [NUM_ENTRIES-1:0] route_hit,
    output logic [NUM_ENTRIES-1:0] enter_routed_hit,
    output logic [TARGET_BITS-1:0] desc_target,

    // per-entry fields
    output logic [NUM_ENTRIES-1:0][TARGET_BITS-1:0] entry_target,
    output logic [NUM_ENTRIES-1:0]                  entry_class,
    output logic [NUM_ENTRIES-1:0][   BUF_BITS-1:0] entry_buf,
    output logic [NUM_ENTRIES-1:0][  TILE_BITS-1:0] entry_col,
    output logic [NUM_ENTRIES-1:0][   LEN_BITS-1:0] entry_length,
    output logic [NUM_ENTRIES-1:0]                  entry_drop,
    output logic [NUM_ENTRIES-1:0]                  entry_has_alt,
    output logic [NUM_ENTRIES-1:0]                  entry_ordered,
    output logic [NUM_ENTRIES-1:0]                  entry_bank,
    output logic                                    move_revises,

    // request fields at the tag of win_q
    input  logic      [ TAG_BITS-1:0] win_tag,
    output logic      [PORT_BITS-1:0] req_port,
    output logic      [  VC_BITS-1:0] req_out_vc,
    output logic      [ LEN_BITS-1:0] req_length,
    output logic                      req_has_alt,
    output mr_order_t                 req_order,

    // dispatch choice offered to the read engine
    input logic                choice_valid,
    input logic                choice_drop,
    input logic [TAG_BITS-1:0] choice_tag,
    input logic                queue_space,

    // packet to the dispatch queue
    output logic                      sel_push,
    output logic      [SLOT_BITS-1:0] sel_slot,
    output logic      [ LEN_BITS-1:0] sel_length,
    output mr_route_t                 sel_route,

    // room reservation
    output logic                take_valid,
    output logic [BUF_BITS-1:0] take_buf,
    output logic [LEN_BITS-1:0] take_length,

    // alternate read of a move
    input  logic [ TAG_BITS-1:0] read_entry,
    output logic [SLOT_BITS-1:0] alt_read_slot
);

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // row buffer of a route, class in the upper bit
  function automatic logic [BUF_BITS-1:0] buf_of(input logic [PORT_BITS-1:0] port,
                                                 input logic [VC_BITS-1:0] vc);
    return {vc[VC_BITS-1], port_col(port)};
  endfunction

  // the packet on its alternate, as if routed there
  function automatic mr_route_t moved(input mr_route_t route, input logic [PORT_BITS-1:0] port,
                                      input logic [VC_BITS-1:0] vc,
                                      input logic [GROUP_BITS-1:0] group, input logic revised);
    mr_route_t result;
    result             = route;
    result.out_port    = port;
    result.out_vc      = vc;
    result.nonminimal  = 1'b1;
    result.inter_group = group;
    result.revised     = revised;
    result.has_alt     = 1'b0;
    return result;
  endfunction

  // one-hot of a tag when enabled, through the VC and place halves
  function automatic logic [NUM_ENTRIES-1:0] onehot(input logic enable,
                                                    input logic [TAG_BITS-1:0] tag);
    logic [NUM_VCS-1:0] vc_bits;
    logic [WINDOW_K-1:0] place_bits;
    logic [NUM_ENTRIES-1:0] result;
    vc_bits    = enable ? NUM_VCS'(1) << tag[TAG_BITS-1-:VC_BITS] : '0;
    place_bits = WINDOW_K'(1) << tag[WIN_BITS-1:0];
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      result[e] = vc_bits[e/WINDOW_K] && place_bits[e%WINDOW_K];
    end
    return result;
  endfunction

  // The input VC is given by the tag. The alternate stays in the descriptor
  // RAM, which is read again on a denial.
  function automatic mr_route_t stored(input mr_route_t route, input int e);
    mr_route_t result;
    result                 = route;
    result.in_vc           = VC_BITS'(e / WINDOW_K);
    result.alt_port        = '0;
    result.alt_vc          = '0;
    result.alt_inter_group = '0;
    result.alt_revised     = 1'b0;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------
  logic       [SLOT_BITS-1:0] slot_q    [NUM_ENTRIES];
  logic       [ LEN_BITS-1:0] length_q  [NUM_ENTRIES];
  mr_route_t                  route_q   [NUM_ENTRIES];

  entry_vec_t                 enter_hit;

  always_comb begin
    enter_hit = onehot(enter_valid, enter_entry);
    enter_routed_hit = enter_routed ? enter_hit : '0;
    desc_target      = (move_hit != '0) ? {alt_route.alt_port, alt_route.alt_vc} :
        {enter_route.out_port, enter_route.out_vc};
    move_revises = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      route_hit[e] = result_valid && entry_valid[e] && !entry_routed[e]
                     && (slot_q[e] == result_slot);
      entry_target[e] = {route_q[e].out_port, route_q[e].out_vc};
      entry_class[e] = route_q[e].out_vc[VC_BITS-1];
      entry_buf[e] = buf_of(route_q[e].out_port, route_q[e].out_vc);
      entry_col[e] = port_col(route_q[e].out_port);
      entry_length[e] = length_q[e];
      entry_drop[e] = route_q[e].drop != DROP_NONE;
      entry_has_alt[e] = route_q[e].has_alt;
      entry_ordered[e] = route_q[e].ordered;
      entry_bank[e] = route_q[e].bank;
      move_revises = move_revises | (move_hit[e] && !route_q[e].revised);
    end
    move_revises = move_revises && alt_route.alt_revised;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        slot_q[e]   <= '0;
        length_q[e] <= '0;
        route_q[e]  <= stored('0, e);
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (enter_hit[e]) begin
          slot_q[e]   <= enter_slot;
          length_q[e] <= enter_length;
          route_q[e]  <= stored(enter_route, e);
        end else if (route_hit[e]) begin
          route_q[e] <= stored(result_route, e);
        end else if (move_hit[e]) begin
          route_q[e] <= stored(
              moved(
                  route_q[e],
                  alt_route.alt_port,
                  alt_route.alt_vc,
                  alt_route.alt_inter_group,
                  alt_route.alt_revised
              ),
              e
          );
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request fields
  // --------------------------------------------------------------------------
  always_comb begin
    req_port    = route_q[win_tag].out_port;
    req_out_vc  = route_q[win_tag].out_vc;
    req_length  = length_q[win_tag];
    req_has_alt = route_q[win_tag].has_alt;
    req_order   = {route_q[win_tag].ordered, route_q[win_tag].bank};
  end

  // --------------------------------------------------------------------------
  // Offered packet
  // --------------------------------------------------------------------------
  // The alternate route and the ordered bit are not passed on.
  always_comb begin
    sel_route             = '0;
    sel_route.out_port    = route_q[choice_tag].out_port;
    sel_route.out_vc      = route_q[choice_tag].out_vc;
    sel_route.nonminimal  = route_q[choice_tag].nonminimal;
    sel_route.inter_group = route_q[choice_tag].inter_group;
    sel_route.revised     = route_q[choice_tag].revised;
    sel_route.bank        = route_q[choice_tag].bank;
    sel_route.drop        = route_q[choice_tag].drop;
    sel_route.in_vc       = choice_tag[TAG_BITS-1-:VC_BITS];
  end

  assign sel_push    = choice_valid && queue_space;
  assign sel_slot    = slot_q[choice_tag];
  assign sel_length  = length_q[choice_tag];

  // room reservation
  assign take_valid  = sel_push && !choice_drop;
  assign take_buf    = buf_of(sel_route.out_port, sel_route.out_vc);
  assign take_length = sel_length;

  // move read
  assign alt_read_slot = slot_q[read_entry];

endmodule
