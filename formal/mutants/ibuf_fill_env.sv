// ============================================================================
// ibuf_fill_env.sv : mr_ibuf_route feeding mr_ibuf_window
// ============================================================================

module ibuf_fill_env
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int BUF_BITS    = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // head arrivals and route results
    input logic                  open_valid,
    input logic [ SLOT_BITS-1:0] open_slot,
    input logic [   VC_BITS-1:0] open_vc,
    input logic [  LEN_BITS-1:0] open_length,
    input logic                  rtres_valid,
    input mr_route_t             rtres_route,

    // row bus and read engine
    input logic                      gnt_valid   [TILE_DIM],
    input mr_gnt_t                   gnt         [TILE_DIM],
    input logic    [NUM_CLASSES-1:0] room_ret    [TILE_DIM],
    input logic                      queue_space,
    input logic                      engine_idle,
    input logic                      queue_empty,
    input logic                      refund_valid,
    input logic    [   BUF_BITS-1:0] refund_buf,
    input logic    [ FLITS_BITS-1:0] refund_flits,
    input logic    [TIMEOUT_BITS-1:0] reroute_timeout,

    // window outputs
    output logic    [NUM_ENTRIES-1:0] entry_valid,
    output logic                      req_valid,
    output mr_req_t                   req,
    output logic                      sel_push,
    output logic    [  SLOT_BITS-1:0] sel_slot,
    output logic    [   LEN_BITS-1:0] sel_length,
    output mr_route_t                 sel_route,
    output logic                      sel_pool,
    output logic                      sel_epoch,
    output logic    [   AGE_BITS-1:0] sel_age,
    output logic                      sel_down,
    output logic                      fast_valid,
    output logic    [  SLOT_BITS-1:0] fast_slot,
    output logic    [   LEN_BITS-1:0] fast_length,
    output mr_route_t                 fast_route,
    output logic                      fast_pool,
    output logic                      fast_epoch,
    output logic    [   AGE_BITS-1:0] fast_age,
    output logic                      move_nonmin,
    output logic                      move_revised,

    // fill outputs that mr_ibuf uses outside the window
    output logic                      enter_valid,
    output logic    [   TAG_BITS-1:0] enter_entry,
    output logic    [  SLOT_BITS-1:0] enter_slot,
    output logic    [   LEN_BITS-1:0] enter_length,
    output logic                      enter_routed,
    output mr_route_t                 enter_route,
    output logic                      result_valid,
    output logic    [  SLOT_BITS-1:0] result_slot,
    output mr_route_t                 result_route
);

  // The two parts are wired as in mr_ibuf. Every other input is left free.
  mr_rtres_if rtres ();

  assign rtres.valid = rtres_valid;
  assign rtres.route = rtres_route;

  logic enter_fresh;

  mr_ibuf_route u_route (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (open_valid),
      .open_slot   (open_slot),
      .open_vc     (open_vc),
      .open_length (open_length),
      .rtres       (rtres),
      .entry_valid (entry_valid),
      .enter_valid (enter_valid),
      .enter_entry (enter_entry),
      .enter_slot  (enter_slot),
      .enter_length(enter_length),
      .enter_routed(enter_routed),
      .enter_route (enter_route),
      .enter_fresh (enter_fresh),
      .result_valid(result_valid),
      .result_slot (result_slot),
      .result_route(result_route)
  );

  mr_ibuf_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_entry    (enter_entry),
      .enter_slot     (enter_slot),
      .enter_length   (enter_length),
      .enter_routed   (enter_routed),
      .enter_route    (enter_route),
      .enter_fresh    (enter_fresh),
      .result_valid   (result_valid),
      .result_slot    (result_slot),
      .result_route   (result_route),
      .entry_valid    (entry_valid),
      .req_valid      (req_valid),
      .req            (req),
      .gnt_valid      (gnt_valid),
      .gnt            (gnt),
      .room_ret       (room_ret),
      .queue_space    (queue_space),
      .engine_idle    (engine_idle),
      .queue_empty    (queue_empty),
      .sel_push       (sel_push),
      .sel_slot       (sel_slot),
      .sel_length     (sel_length),
      .sel_route      (sel_route),
      .sel_pool       (sel_pool),
      .sel_epoch      (sel_epoch),
      .sel_age        (sel_age),
      .sel_down       (sel_down),
      .fast_valid     (fast_valid),
      .fast_slot      (fast_slot),
      .fast_length    (fast_length),
      .fast_route     (fast_route),
      .fast_pool      (fast_pool),
      .fast_epoch     (fast_epoch),
      .fast_age       (fast_age),
      .refund_valid   (refund_valid),
      .refund_buf     (refund_buf),
      .refund_flits   (refund_flits),
      .reroute_timeout(reroute_timeout),
      .move_nonmin    (move_nonmin),
      .move_revised   (move_revised)
  );

endmodule
