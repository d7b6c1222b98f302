// ============================================================================
// mr_col.sv : output allocator, column buffers and output arbiter
// ============================================================================

module mr_col
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mr_col_if.col col,
    mr_credit_if.col credit,
    mr_out_if.col out,
    mr_cfg_if.col cfg
);

  localparam int NUM_BUFS = NUM_CLASSES * TILE_DIM;

  // A grant on gnt in cycle g shows in the tile lane from g + LANE_LAG, and a
  // lane reaches gnt two cycles after it is seen. BLACKOUT is the number of
  // cycles after a grant in which the same tile lane and VC get no grant.
  localparam int LANE_LAG = 2;
  localparam int BLACKOUT = LANE_LAG + 1;

  // --------------------------------------------------------------------------
  // Credit allocator
  // --------------------------------------------------------------------------
  logic                  sent_valid;
  logic                  done_valid;
  logic                  done_epoch;
  logic [FLITS_BITS-1:0] done_refund;

  mr_col_alloc #(
      .BLACKOUT(BLACKOUT)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane         (col.lane),
      .cnt_res      (credit.cnt_res),
      .cnt_shared   (credit.cnt_shared),
      .port_up      (credit.port_up),
      .gnt_cap      (cfg.gnt_cap),
      .gnt_valid    (col.gnt_valid),
      .gnt          (col.gnt),
      .charge_valid (credit.charge_valid),
      .charge_vc    (credit.charge_vc),
      .charge_pool  (credit.charge_pool),
      .charge_flits (credit.charge_flits),
      .epoch        (credit.epoch),
      .order_granted(credit.order_granted),
      .sent_valid   (sent_valid),
      .done_valid   (done_valid),
      .done_epoch   (done_epoch),
      .done_refund  (done_refund)
  );

  assign cfg.col_ev = '0;

  // --------------------------------------------------------------------------
  // Metric terms
  // --------------------------------------------------------------------------
  mr_col_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane        (col.lane),
      .gnt_valid   (col.gnt_valid),
      .gnt         (col.gnt),
      .charge_valid(credit.charge_valid),
      .charge_flits(credit.charge_flits),
      .move        (out.valid && out.ready),
      .move_head   (out.flit.head),
      .move_tail   (out.flit.tail),
      .move_length (out.flit.length),
      .unsent      (credit.unsent),
      .waiting     (credit.waiting)
  );

  // --------------------------------------------------------------------------
  // Column buffers, one per tile row and class
  // --------------------------------------------------------------------------
  logic         [NUM_BUFS-1:0] buf_pop;
  logic         [NUM_BUFS-1:0] buf_valid;
  mr_fab_flit_t                buf_front [NUM_BUFS];
  logic         [AGE_BITS-1:0] buf_age   [NUM_BUFS];
  logic         [NUM_BUFS-1:0] room_q;

  for (genvar r = 0; r < TILE_DIM; r++) begin : gen_row
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
      localparam int INDEX = r * NUM_CLASSES + c;

      mr_col_buf u_buf (
          .clk        (clk),
          .rst_n      (rst_n),
          .wr_valid   (col.cflit_valid[r] && (col.cflit[r].vc[VC_BITS-1] == c[0])),
          .wr_flit    (col.cflit[r]),
          .rd_pop     (buf_pop[INDEX]),
          .front_valid(buf_valid[INDEX]),
          .front      (buf_front[INDEX]),
          .front_age  (buf_age[INDEX])
      );

      assign col.room_ret[r][c] = room_q[INDEX];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= '0;
    end else begin
      room_q <= buf_pop;
    end
  end

  // --------------------------------------------------------------------------
  // Output arbiter
  // --------------------------------------------------------------------------
  mr_col_out #(
      .NUM_BUFS(NUM_BUFS)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .front_valid(buf_valid),
      .front      (buf_front),
      .front_age  (buf_age),
      .pop        (buf_pop),
      .out_valid  (out.valid),
      .out_flit   (out.flit),
      .out_ready  (out.ready),
      .sent_valid (sent_valid),
      .done_valid (done_valid),
      .done_epoch (done_epoch),
      .done_refund(done_refund)
  );

endmodule
