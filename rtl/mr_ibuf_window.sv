// ============================================================================
// mr_ibuf_window.sv : request window, grant intake and dispatch choice
// ============================================================================

module mr_ibuf_window
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int BUF_BITS    = 1 + TILE_BITS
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

    // alternate route of a denied packet from the descriptor RAM, of which
    // only the alternate fields are read
    output logic                      alt_read_valid,
    output logic      [SLOT_BITS-1:0] alt_read_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mr_route_t                 alt_route,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_ENTRIES-1:0] entry_valid,

    // request bus
    output logic    req_valid,
    output mr_req_t req,

    // grants and room returns, per tile column
    input logic                      gnt_valid[TILE_DIM],
    input mr_gnt_t                   gnt      [TILE_DIM],
    input logic    [NUM_CLASSES-1:0] room_ret [TILE_DIM],

    // read engine state
    input logic queue_space,
    input logic engine_idle,
    input logic queue_empty,

    // packet to the dispatch queue
    output logic                      sel_push,
    output logic      [SLOT_BITS-1:0] sel_slot,
    output logic      [ LEN_BITS-1:0] sel_length,
    output mr_route_t                 sel_route,
    output logic                      sel_pool,
    output logic                      sel_epoch,
    output logic      [ AGE_BITS-1:0] sel_age,
    output logic                      sel_down,

    // unused room of a packet that ended short
    input logic                  refund_valid,
    input logic [  BUF_BITS-1:0] refund_buf,
    input logic [FLITS_BITS-1:0] refund_flits,

    // denial
    input  logic [TIMEOUT_BITS-1:0] reroute_timeout,
    output logic                    move_nonmin,
    output logic                    move_revised,

    // ordered packets across a bank swap
    input  logic [  NUM_VCS-1:0][  NUM_BANKS-1:0] order_hold,
    output logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] order_granted
);

  localparam int NUM_PAIRS = WINDOW_K * (WINDOW_K - 1) / 2;
  localparam int TARGET_BITS = PORT_BITS + VC_BITS;

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------
  entry_vec_t                                    entry_routed;
  entry_vec_t                                    entry_requested;
  entry_vec_t                                    entry_granted;
  entry_vec_t                                    route_hit;
  entry_vec_t                                    enter_routed_hit;
  entry_vec_t                                    move_hit;
  logic       [TARGET_BITS-1:0]                  desc_target;
  logic       [NUM_ENTRIES-1:0][TARGET_BITS-1:0] entry_target;
  entry_vec_t                                    entry_class;
  logic       [NUM_ENTRIES-1:0][   BUF_BITS-1:0] entry_buf;
  logic       [NUM_ENTRIES-1:0][  TILE_BITS-1:0] entry_col;
  logic       [NUM_ENTRIES-1:0][   LEN_BITS-1:0] entry_length;
  entry_vec_t                                    entry_drop;
  entry_vec_t                                    entry_has_alt;
  entry_vec_t                                    entry_ordered;
  entry_vec_t                                    entry_bank;
  logic                                          move_revises;

  logic                                          win_valid;
  logic                                          win_cancel;
  logic       [   TAG_BITS-1:0]                  win_tag;
  logic       [  PORT_BITS-1:0]                  req_port;
  logic       [    VC_BITS-1:0]                  req_out_vc;
  logic       [   LEN_BITS-1:0]                  req_length;
  logic                                          req_has_alt;
  mr_order_t                                     req_order;

  logic                                          choice_valid;
  logic                                          choice_drop;
  logic       [   TAG_BITS-1:0]                  choice_tag;
  logic                                          take_valid;
  logic       [   BUF_BITS-1:0]                  take_buf;
  logic       [   LEN_BITS-1:0]                  take_length;
  logic       [   TAG_BITS-1:0]                  read_entry;

  mr_ibuf_window_entry u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .enter_valid     (enter_valid),
      .enter_entry     (enter_entry),
      .enter_slot      (enter_slot),
      .enter_length    (enter_length),
      .enter_routed    (enter_routed),
      .enter_route     (enter_route),
      .result_valid    (result_valid),
      .result_slot     (result_slot),
      .result_route    (result_route),
      .move_hit        (move_hit),
      .alt_route       (alt_route),
      .entry_valid     (entry_valid),
      .entry_routed    (entry_routed),
      .route_hit       (route_hit),
      .enter_routed_hit(enter_routed_hit),
      .desc_target     (desc_target),
      .entry_target    (entry_target),
      .entry_class     (entry_class),
      .entry_buf       (entry_buf),
      .entry_col       (entry_col),
      .entry_length    (entry_length),
      .entry_drop      (entry_drop),
      .entry_has_alt   (entry_has_alt),
      .entry_ordered   (entry_ordered),
      .entry_bank      (entry_bank),
      .move_revises    (move_revises),
      .win_tag         (win_tag),
      .req_port        (req_port),
      .req_out_vc      (req_out_vc),
      .req_length      (req_length),
      .req_has_alt     (req_has_alt),
      .req_order       (req_order),
      .choice_valid    (choice_valid),
      .choice_drop     (choice_drop),
      .choice_tag      (choice_tag),
      .queue_space     (queue_space),
      .sel_push        (sel_push),
      .sel_slot        (sel_slot),
      .sel_length      (sel_length),
      .sel_route       (sel_route),
      .take_valid      (take_valid),
      .take_buf        (take_buf),
      .take_length     (take_length),
      .read_entry      (read_entry),
      .alt_read_slot   (alt_read_slot)
  );

  // --------------------------------------------------------------------------
  // Target counts
  // --------------------------------------------------------------------------
  entry_vec_t slot_ok;
  entry_vec_t held;
  entry_vec_t promote;
  entry_vec_t desc_same;
  entry_vec_t result_same;

  mr_ibuf_window_count u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (entry_valid),
      .entry_routed   (entry_routed),
      .entry_requested(entry_requested),
      .entry_granted  (entry_granted),
      .entry_target   (entry_target),
      .enter_hit      (enter_routed_hit),
      .move_hit       (move_hit),
      .enter_target   ({enter_route.out_port, enter_route.out_vc}),
      .alt_target     ({alt_route.alt_port, alt_route.alt_vc}),
      .route_hit      (route_hit),
      .result_target  ({result_route.out_port, result_route.out_vc}),
      .win_valid      (win_valid),
      .win_cancel     (win_cancel),
      .win_tag        (win_tag),
      .gnt_valid      (gnt_valid),
      .gnt            (gnt),
      .slot_ok        (slot_ok),
      .held           (held),
      .promote        (promote),
      .desc_same      (desc_same),
      .result_same    (result_same)
  );

  // --------------------------------------------------------------------------
  // Request choice
  // --------------------------------------------------------------------------
  entry_vec_t                                  req_cand;
  entry_vec_t                                  cancel_cand;
  logic       [    NUM_VCS-1:0][NUM_PAIRS-1:0] entry_older;
  logic       [NUM_ENTRIES-1:0][ AGE_BITS-1:0] entry_age;

  mr_ibuf_window_pick u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_cand   (req_cand),
      .cancel_cand(cancel_cand),
      .slot_ok    (slot_ok),
      .older      (entry_older),
      .age        (entry_age),
      .win_valid  (win_valid),
      .win_cancel (win_cancel),
      .win_tag    (win_tag)
  );

  // --------------------------------------------------------------------------
  // Row buffer room
  // --------------------------------------------------------------------------
  logic                      busy_valid;
  logic       [BUF_BITS-1:0] busy_buf;
  entry_vec_t                room_fit;
  entry_vec_t                room_fit_next;

  mr_ibuf_window_fit u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_buf    (entry_buf),
      .entry_length (entry_length),
      .room_ret     (room_ret),
      .refund_valid (refund_valid),
      .refund_buf   (refund_buf),
      .refund_flits (refund_flits),
      .take_valid   (take_valid),
      .take_buf     (take_buf),
      .take_length  (take_length),
      .busy_valid   (busy_valid),
      .busy_buf     (busy_buf),
      .room_fit     (room_fit),
      .room_fit_next(room_fit_next)
  );

  // --------------------------------------------------------------------------
  // Dispatch choice and fast start
  // --------------------------------------------------------------------------
  entry_vec_t granted_live;
  entry_vec_t granted_new;
  entry_vec_t drop_cand;

  mr_ibuf_window_send u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_class  (entry_class),
      .entry_buf    (entry_buf),
      .room_fit     (room_fit),
      .room_fit_next(room_fit_next),
      .drop_cand    (drop_cand),
      .granted_live (granted_live),
      .granted_new  (granted_new),
      .older        (entry_older),
      .gnt_valid    (gnt_valid),
      .gnt          (gnt),
      .queue_space  (queue_space),
      .engine_idle  (engine_idle),
      .queue_empty  (queue_empty),
      .busy_valid   (busy_valid),
      .busy_buf     (busy_buf),
      .choice_valid (choice_valid),
      .choice_drop  (choice_drop),
      .choice_tag   (choice_tag)
  );

  // --------------------------------------------------------------------------
  // Entry flags, requests, grants, waits and moves
  // --------------------------------------------------------------------------
  mr_ibuf_window_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_entry    (enter_entry),
      .enter_routed   (enter_routed),
      .route_hit      (route_hit),
      .result_target  ({result_route.out_port, result_route.out_vc}),
      .desc_target    (desc_target),
      .entry_col      (entry_col),
      .entry_drop     (entry_drop),
      .entry_has_alt  (entry_has_alt),
      .entry_ordered  (entry_ordered),
      .entry_bank     (entry_bank),
      .entry_valid    (entry_valid),
      .entry_routed   (entry_routed),
      .entry_requested(entry_requested),
      .entry_granted  (entry_granted),
      .slot_ok        (slot_ok),
      .held           (held),
      .promote        (promote),
      .desc_same      (desc_same),
      .result_same    (result_same),
      .req_cand       (req_cand),
      .cancel_cand    (cancel_cand),
      .entry_older    (entry_older),
      .entry_age      (entry_age),
      .win_valid      (win_valid),
      .win_cancel     (win_cancel),
      .win_tag        (win_tag),
      .req_port       (req_port),
      .req_out_vc     (req_out_vc),
      .req_length     (req_length),
      .req_has_alt    (req_has_alt),
      .req_order      (req_order),
      .req_valid      (req_valid),
      .req            (req),
      .gnt_valid      (gnt_valid),
      .gnt            (gnt),
      .drop_cand      (drop_cand),
      .granted_live   (granted_live),
      .granted_new    (granted_new),
      .choice_valid   (choice_valid),
      .choice_tag     (choice_tag),
      .queue_space    (queue_space),
      .sel_pool       (sel_pool),
      .sel_epoch      (sel_epoch),
      .sel_age        (sel_age),
      .sel_down       (sel_down),
      .reroute_timeout(reroute_timeout),
      .move_hit       (move_hit),
      .move_revises   (move_revises),
      .alt_read_valid (alt_read_valid),
      .read_entry     (read_entry),
      .move_nonmin    (move_nonmin),
      .move_revised   (move_revised),
      .order_hold     (order_hold),
      .order_granted  (order_granted)
  );

endmodule
