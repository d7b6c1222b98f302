// ============================================================================
// mr_ibuf.sv : per-port shared input buffer
// ============================================================================

module mr_ibuf
  import mr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          mr_wr_if.ibuf    wr,
          mr_rtres_if.ibuf rtres,
          mr_row_if.ibuf   row,
          mr_cong_if.ibuf  cong,
          mr_cfg_if.ibuf   cfg
);

  localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K;
  localparam int BUF_BITS = 1 + TILE_BITS;

  // --------------------------------------------------------------------------
  // Nets between the parts
  // --------------------------------------------------------------------------
  logic                                            open_valid;
  logic         [  SLOT_BITS-1:0]                  open_slot;
  logic         [    VC_BITS-1:0]                  open_vc;
  logic         [   LEN_BITS-1:0]                  open_length;

  logic                                            look_valid;
  logic                                            look_new;
  logic         [  SLOT_BITS-1:0]                  look_slot;
  logic         [    VC_BITS-1:0]                  look_vc;
  logic                                            link_valid;
  logic         [  SLOT_BITS-1:0]                  link_next;
  logic                                            link_cut;
  logic                                            side_tail;
  logic                                            side_err;
  logic                                            side_pool;
  logic                                            release_valid;
  logic         [  SLOT_BITS-1:0]                  release_slot;
  logic         [    VC_BITS-1:0]                  release_vc;
  logic                                            release_pool;
  logic                                            rd_en;
  logic         [ FLIT_WIDTH-1:0]                  rd_data;

  logic         [NUM_ENTRIES-1:0]                  entry_valid;
  logic                                            enter_valid;
  logic         [   TAG_BITS-1:0]                  enter_entry;
  logic         [  SLOT_BITS-1:0]                  enter_slot;
  logic         [   LEN_BITS-1:0]                  enter_length;
  logic                                            enter_routed;
  mr_route_t                                       enter_route;
  logic                                            alt_read_valid;
  logic         [  SLOT_BITS-1:0]                  alt_read_slot;
  mr_route_t                                       alt_route;
  logic                                            result_valid;
  logic         [  SLOT_BITS-1:0]                  result_slot;
  mr_route_t                                       result_route;

  logic                                            queue_space;
  logic                                            engine_idle;
  logic                                            queue_empty;
  logic                                            sel_push;
  logic         [  SLOT_BITS-1:0]                  sel_slot;
  logic         [   LEN_BITS-1:0]                  sel_length;
  mr_route_t                                       sel_route;
  logic                                            sel_pool;
  logic                                            sel_epoch;
  logic         [   AGE_BITS-1:0]                  sel_age;
  logic                                            sel_down;
  logic                                            refund_valid;
  logic         [   BUF_BITS-1:0]                  refund_buf;
  logic         [ FLITS_BITS-1:0]                  refund_flits;

  logic                                            req_valid;
  mr_req_t                                         req;
  logic                                            flit_valid;
  mr_fab_flit_t                                    flit;
  logic         [  TILE_BITS-1:0]                  flit_col;
  mr_ev_t                                          ibuf_ev;
  logic                                            move_nonmin;
  logic                                            move_revised;
  logic         [    NUM_VCS-1:0][  NUM_BANKS-1:0] order_hold;
  logic         [    VC_BITS-1:0]                  result_vc;
  logic         [  NUM_BANKS-1:0][NUM_ENTRIES-1:0] order_granted;
  logic                                            order_drained;

  // --------------------------------------------------------------------------
  // Store
  // --------------------------------------------------------------------------
  mr_ibuf_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr           (wr),
      .open_valid   (open_valid),
      .open_slot    (open_slot),
      .open_vc      (open_vc),
      .open_length  (open_length),
      .look_valid   (look_valid),
      .look_new     (look_new),
      .look_slot    (look_slot),
      .look_vc      (look_vc),
      .link_valid   (link_valid),
      .link_next    (link_next),
      .link_cut     (link_cut),
      .side_tail    (side_tail),
      .side_err     (side_err),
      .side_pool    (side_pool),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .release_vc   (release_vc),
      .release_pool (release_pool),
      .rd_en        (rd_en),
      .rd_data      (rd_data)
  );

  // --------------------------------------------------------------------------
  // Descriptors and window fill
  // --------------------------------------------------------------------------
  mr_ibuf_route u_route (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_valid    (open_valid),
      .open_slot     (open_slot),
      .open_vc       (open_vc),
      .open_length   (open_length),
      .rtres         (rtres),
      .entry_valid   (entry_valid),
      .enter_valid   (enter_valid),
      .enter_entry   (enter_entry),
      .enter_slot    (enter_slot),
      .enter_length  (enter_length),
      .enter_routed  (enter_routed),
      .enter_route   (enter_route),
      .alt_read_valid(alt_read_valid),
      .alt_read_slot (alt_read_slot),
      .alt_route     (alt_route),
      .result_valid  (result_valid),
      .result_slot   (result_slot),
      .result_vc     (result_vc),
      .result_route  (result_route)
  );

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------
  mr_ibuf_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_valid    (enter_valid),
      .enter_entry    (enter_entry),
      .enter_slot     (enter_slot),
      .enter_length   (enter_length),
      .enter_routed   (enter_routed),
      .enter_route    (enter_route),
      .result_valid   (result_valid),
      .result_slot    (result_slot),
      .result_route   (result_route),
      .alt_read_valid (alt_read_valid),
      .alt_read_slot  (alt_read_slot),
      .alt_route      (alt_route),
      .entry_valid    (entry_valid),
      .req_valid      (req_valid),
      .req            (req),
      .gnt_valid      (row.gnt_valid),
      .gnt            (row.gnt),
      .room_ret       (row.room_ret),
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
      .refund_valid   (refund_valid),
      .refund_buf     (refund_buf),
      .refund_flits   (refund_flits),
      .reroute_timeout(cfg.reroute_timeout),
      .move_nonmin    (move_nonmin),
      .move_revised   (move_revised),
      .order_hold     (order_hold),
      .order_granted  (order_granted)
  );

  // --------------------------------------------------------------------------
  // Read engine
  // --------------------------------------------------------------------------
  mr_ibuf_dispatch u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .sel_push     (sel_push),
      .sel_slot     (sel_slot),
      .sel_length   (sel_length),
      .sel_route    (sel_route),
      .sel_pool     (sel_pool),
      .sel_epoch    (sel_epoch),
      .sel_age      (sel_age),
      .sel_down     (sel_down),
      .queue_space  (queue_space),
      .engine_idle  (engine_idle),
      .queue_empty  (queue_empty),
      .look_valid   (look_valid),
      .look_new     (look_new),
      .look_slot    (look_slot),
      .look_vc      (look_vc),
      .link_valid   (link_valid),
      .link_next    (link_next),
      .link_cut     (link_cut),
      .side_tail    (side_tail),
      .side_err     (side_err),
      .side_pool    (side_pool),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .release_vc   (release_vc),
      .release_pool (release_pool),
      .rd_en        (rd_en),
      .rd_data      (rd_data),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .flit_col     (flit_col),
      .refund_valid (refund_valid),
      .refund_buf   (refund_buf),
      .refund_flits (refund_flits),
      .ibuf_ev      (ibuf_ev)
  );

  // --------------------------------------------------------------------------
  // Ordered packets across a bank swap
  // --------------------------------------------------------------------------
  mr_ibuf_order u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_ordered(rtres.valid && rtres.route.ordered && (rtres.route.drop == DROP_NONE)),
      .result_vc     (result_vc),
      .result_bank   (rtres.route.bank),
      .granted       (order_granted),
      .active_bank   (cfg.active_bank),
      .busy_any      (cong.order_busy_any),
      .hold          (order_hold),
      .drained       (order_drained)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign row.req_valid     = req_valid;
  assign row.req           = req;
  assign row.flit_valid    = flit_valid;
  assign row.flit          = flit;
  assign row.flit_col      = flit_col;
  assign cfg.ibuf_ev       = ibuf_ev;
  assign cfg.move_nonmin   = move_nonmin;
  assign cfg.move_revised  = move_revised;
  assign cfg.order_drained = order_drained;

endmodule
