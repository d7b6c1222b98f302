// ============================================================================
// mr_col_alloc.sv : output credit allocator, cap and epoch
// ============================================================================

module mr_col_alloc
  import mr_pkg::*;
#(
    parameter int BLACKOUT = 3
) (
    input logic clk,
    input logic rst_n,

    // lanes of the column, by tile row
    input mr_lane_t [NUM_VCS-1:0] lane[TILE_DIM],

    // downstream credits and link
    input logic [CREDIT_BITS-1:0] cnt_res   [NUM_VCS],
    input logic [CREDIT_BITS-1:0] cnt_shared,
    input logic                   port_up,
    input logic [CREDIT_BITS-1:0] gnt_cap,

    // grants, by tile row
    output logic     gnt_valid[TILE_DIM],
    output mr_cgnt_t gnt      [TILE_DIM],

    // charge and epoch
    output logic                  charge_valid,
    output logic [   VC_BITS-1:0] charge_vc,
    output logic                  charge_pool,
    output logic [FLITS_BITS-1:0] charge_flits,
    output logic                  epoch,

    // ordered packets of each bank in the grant on gnt
    output logic [NUM_BANKS-1:0][1:0] order_granted,

    // hand-offs to mr_tx, one cycle after the transfer
    input logic                  sent_valid,
    input logic                  done_valid,
    input logic                  done_epoch,
    input logic [FLITS_BITS-1:0] done_refund
);

  // --------------------------------------------------------------------------
  // Widths and limits
  // --------------------------------------------------------------------------
  localparam int MASK_DEPTH = BLACKOUT - 1;

  localparam int UNSENT_BITS = CREDIT_BITS + 1;
  localparam int HEADROOM_BITS = CREDIT_BITS + 2;
  localparam int COUNT_BITS = CREDIT_BITS + 1;
  localparam logic [CREDIT_BITS-1:0] CAP_MIN = CREDIT_BITS'(2 * MAX_PKT_FLITS);

  // A charge is at most two maximum packets, below SPARE_MAX
  localparam int SPARE_BITS = FLITS_BITS;
  localparam logic [SPARE_BITS-1:0] SPARE_MAX = '1;

  if (2 * MAX_PKT_FLITS > int'(SPARE_MAX)) begin : gen_spare_check
    $error("SPARE_BITS cannot hold a two-packet charge");
  end

  // --------------------------------------------------------------------------
  // Recent grants
  // --------------------------------------------------------------------------
  // Entry 0 is the grant decided in the previous cycle, now on gnt. Stage 1
  // masks the lanes of every entry. Stage 2 also drops a stage 1 pick that
  // names entry 0, because that grant was decided after the pick was made.
  logic                 hist_valid_q[MASK_DEPTH];
  logic [TILE_BITS-1:0] hist_row_q  [MASK_DEPTH];
  logic [  VC_BITS-1:0] hist_vc_q   [MASK_DEPTH];
  logic [  NUM_VCS-1:0] black       [  TILE_DIM];

  always_comb begin
    for (int r = 0; r < TILE_DIM; r++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        black[r][v] = 1'b0;
        for (int k = 0; k < MASK_DEPTH; k++) begin
          if (hist_valid_q[k] && (hist_row_q[k] == TILE_BITS'(r))
              && (hist_vc_q[k] == VC_BITS'(v))) begin
            black[r][v] = 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: oldest lane of each VC among the tiles
  // --------------------------------------------------------------------------
  logic     [  TILE_DIM-1:0] tile_req   [NUM_VCS];
  logic     [  TILE_DIM-1:0] tile_valid [NUM_VCS];
  logic     [  AGE_BITS-1:0] tile_age   [NUM_VCS] [TILE_DIM];
  logic     [  TILE_DIM-1:0] tile_win   [NUM_VCS];
  logic     [ TILE_BITS-1:0] tile_last_q[NUM_VCS];
  mr_lane_t                  pick_lane  [NUM_VCS];
  logic     [ TILE_BITS-1:0] pick_row   [NUM_VCS];
  logic                      pick_alone [NUM_VCS];
  logic     [FLITS_BITS-1:0] pick_one   [NUM_VCS];
  logic     [FLITS_BITS-1:0] pick_two   [NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int r = 0; r < TILE_DIM; r++) begin
        tile_valid[v][r] = lane[r][v].valid;
        tile_req[v][r]   = lane[r][v].valid & ~black[r][v];
        tile_age[v][r]   = lane[r][v].age;
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : gen_tile_arb
    mr_col_arb #(
        .N(TILE_DIM)
    ) u_tile_arb (
        .req  (tile_req[v]),
        .age  (tile_age[v]),
        .last (tile_last_q[v]),
        .grant(tile_win[v])
    );
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      pick_lane[v] = '0;
      pick_row[v]  = '0;
      for (int r = 0; r < TILE_DIM; r++) begin
        pick_lane[v] = pick_lane[v] | (lane[r][v] & {$bits(mr_lane_t) {tile_win[v][r]}});
        pick_row[v]  = pick_row[v] | (TILE_BITS'(r) & {TILE_BITS{tile_win[v][r]}});
      end
      pick_alone[v] = ((tile_valid[v] & ~tile_win[v]) == '0);
      pick_one[v]   = FLITS_BITS'(pick_lane[v].length0) + 1'b1;
      pick_two[v]   = pick_one[v] + FLITS_BITS'(pick_lane[v].length1) + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: credit compares against the registered counters
  // --------------------------------------------------------------------------
  // spare is what a counter keeps after the pick, held at SPARE_MAX. Stage 2
  // compares it with the charge of the cycle before, which the counters seen
  // here do not hold yet.
  logic [  NUM_VCS-1:0] res_one_cover;
  logic [  NUM_VCS-1:0] res_two_cover;
  logic [  NUM_VCS-1:0] shared_one_cover;
  logic [  NUM_VCS-1:0] shared_two_cover;
  logic [SPARE_BITS-1:0] res_one_spare   [NUM_VCS];
  logic [SPARE_BITS-1:0] res_two_spare   [NUM_VCS];
  logic [SPARE_BITS-1:0] shared_one_spare[NUM_VCS];
  logic [SPARE_BITS-1:0] shared_two_spare[NUM_VCS];

  function automatic logic [SPARE_BITS:0] credit_spare(input logic [CREDIT_BITS-1:0] count,
                                                       input logic [FLITS_BITS-1:0] need);
    logic [CREDIT_BITS:0] diff;
    diff = {1'b0, count} - (CREDIT_BITS + 1)'(need);
    if (diff[CREDIT_BITS]) begin
      return '0;
    end else if (diff > (CREDIT_BITS + 1)'(SPARE_MAX)) begin
      return {1'b1, SPARE_MAX};
    end else begin
      return {1'b1, SPARE_BITS'(diff)};
    end
  endfunction

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      {res_one_cover[v], res_one_spare[v]}       = credit_spare(cnt_res[v], pick_one[v]);
      {res_two_cover[v], res_two_spare[v]}       = credit_spare(cnt_res[v], pick_two[v]);
      {shared_one_cover[v], shared_one_spare[v]} = credit_spare(cnt_shared, pick_one[v]);
      {shared_two_cover[v], shared_two_spare[v]} = credit_spare(cnt_shared, pick_two[v]);
    end
  end

  // Stage 1 registers
  logic                       s1_valid_q           [NUM_VCS];
  logic      [ TILE_BITS-1:0] s1_row_q             [NUM_VCS];
  logic      [ TILE_BITS-1:0] s1_local_q           [NUM_VCS];
  logic      [  AGE_BITS-1:0] s1_age_q             [NUM_VCS];
  logic      [FLITS_BITS-1:0] s1_one_q             [NUM_VCS];
  logic      [FLITS_BITS-1:0] s1_two_q             [NUM_VCS];
  logic                       s1_two_ok_q          [NUM_VCS];
  mr_order_t                  s1_order0_q          [NUM_VCS];
  mr_order_t                  s1_order1_q          [NUM_VCS];
  logic      [   NUM_VCS-1:0] s1_res_one_q;
  logic      [   NUM_VCS-1:0] s1_res_two_q;
  logic      [   NUM_VCS-1:0] s1_shared_one_q;
  logic      [   NUM_VCS-1:0] s1_shared_two_q;
  logic      [SPARE_BITS-1:0] s1_res_one_spare_q   [NUM_VCS];
  logic      [SPARE_BITS-1:0] s1_res_two_spare_q   [NUM_VCS];
  logic      [SPARE_BITS-1:0] s1_shared_one_spare_q[NUM_VCS];
  logic      [SPARE_BITS-1:0] s1_shared_two_spare_q[NUM_VCS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_res_one_q    <= '0;
      s1_res_two_q    <= '0;
      s1_shared_one_q <= '0;
      s1_shared_two_q <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        s1_valid_q[v]            <= 1'b0;
        s1_row_q[v]              <= '0;
        s1_local_q[v]            <= '0;
        s1_age_q[v]              <= '0;
        s1_one_q[v]              <= '0;
        s1_two_q[v]              <= '0;
        s1_two_ok_q[v]           <= 1'b0;
        s1_order0_q[v]           <= '0;
        s1_order1_q[v]           <= '0;
        s1_res_one_spare_q[v]    <= '0;
        s1_res_two_spare_q[v]    <= '0;
        s1_shared_one_spare_q[v] <= '0;
        s1_shared_two_spare_q[v] <= '0;
      end
    end else begin
      s1_res_one_q    <= res_one_cover;
      s1_res_two_q    <= res_two_cover;
      s1_shared_one_q <= shared_one_cover;
      s1_shared_two_q <= shared_two_cover;
      for (int v = 0; v < NUM_VCS; v++) begin
        s1_valid_q[v] <= (tile_win[v] != '0);
        s1_row_q[v] <= pick_row[v];
        s1_local_q[v] <= pick_lane[v].in_local;
        s1_age_q[v] <= pick_lane[v].age;
        s1_one_q[v] <= pick_one[v];
        s1_two_q[v] <= pick_two[v];
        s1_two_ok_q[v] <= pick_lane[v].two_avail & ~pick_lane[v].contended & pick_alone[v];
        s1_order0_q[v] <= pick_lane[v].order0;
        s1_order1_q[v] <= pick_lane[v].order1;
        s1_res_one_spare_q[v] <= res_one_spare[v];
        s1_res_two_spare_q[v] <= res_two_spare[v];
        s1_shared_one_spare_q[v] <= shared_one_spare[v];
        s1_shared_two_spare_q[v] <= shared_two_spare[v];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: charge in flight, cap and VC choice
  // --------------------------------------------------------------------------
  logic                            epoch_q;
  logic        [   COUNT_BITS-1:0] cur_count_q;
  logic        [   COUNT_BITS-1:0] old_count_q;
  logic        [  UNSENT_BITS-1:0] unsent_q;
  logic signed [HEADROOM_BITS-1:0] room_q;

  logic                            charge_valid_q;
  logic        [      VC_BITS-1:0] charge_vc_q;
  logic                            charge_pool_q;
  logic        [   FLITS_BITS-1:0] charge_flits_q;

  logic                            drop_mode;
  logic                            old_clear;
  logic        [      NUM_VCS-1:0] res_hit;
  logic                            shared_hit;
  logic        [      NUM_VCS-1:0] kill;
  logic        [      NUM_VCS-1:0] res_one;
  logic        [      NUM_VCS-1:0] res_two;
  logic        [      NUM_VCS-1:0] shared_one;
  logic        [      NUM_VCS-1:0] shared_two;
  logic        [      NUM_VCS-1:0] fit_one;
  logic        [      NUM_VCS-1:0] fit_two;
  logic        [   FLITS_BITS-1:0] pick_flits     [NUM_VCS];
  logic        [      NUM_VCS-1:0] grant_req;
  logic        [      NUM_VCS-1:0] drop_req;
  logic        [      NUM_VCS-1:0] grant_win;
  logic        [      NUM_VCS-1:0] drop_win;
  logic        [      VC_BITS-1:0] vc_last_q;

  assign drop_mode  = !port_up;
  assign old_clear  = (old_count_q == '0);
  assign shared_hit = charge_valid_q && (charge_pool_q == POOL_SHARED);

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      res_hit[v] = charge_valid_q && (charge_pool_q == POOL_RESERVE)
          && (charge_vc_q == VC_BITS'(v));
      kill[v] = hist_valid_q[0] && (hist_vc_q[0] == VC_BITS'(v)) && (hist_row_q[0] == s1_row_q[v]);

      res_one[v] = s1_res_one_q[v] & (!res_hit[v] | (s1_res_one_spare_q[v] >= charge_flits_q));
      res_two[v] = s1_res_two_q[v] & (!res_hit[v] | (s1_res_two_spare_q[v] >= charge_flits_q));
      shared_one[v] = s1_shared_one_q[v]
          & (!shared_hit | (s1_shared_one_spare_q[v] >= charge_flits_q));
      shared_two[v] = s1_shared_two_q[v]
          & (!shared_hit | (s1_shared_two_spare_q[v] >= charge_flits_q));

      fit_one[v] = (res_one[v] | shared_one[v]) & ($signed(HEADROOM_BITS'(s1_one_q[v])) <= room_q);
      fit_two[v] = s1_two_ok_q[v] & (res_two[v] | shared_two[v]) &
          ($signed(HEADROOM_BITS'(s1_two_q[v])) <= room_q);
      pick_flits[v] = fit_two[v] ? s1_two_q[v] : s1_one_q[v];

      grant_req[v] = s1_valid_q[v] & ~kill[v] & old_clear & (fit_one[v] | fit_two[v]);
      drop_req[v] = s1_valid_q[v] & ~kill[v];
    end
  end

  // The link state arrives late, so credit grants and drop grants are
  // arbitrated apart and port_up only picks the result.
  mr_col_arb #(
      .N(NUM_VCS)
  ) u_vc_arb (
      .req  (grant_req),
      .age  (s1_age_q),
      .last (vc_last_q),
      .grant(grant_win)
  );

  mr_col_arb #(
      .N(NUM_VCS)
  ) u_drop_arb (
      .req  (drop_req),
      .age  (s1_age_q),
      .last (vc_last_q),
      .grant(drop_win)
  );

  // Decision
  logic                       grant_any;
  logic      [   VC_BITS-1:0] grant_vc;
  logic      [ TILE_BITS-1:0] grant_row;
  logic      [ TILE_BITS-1:0] grant_local;
  logic                       grant_two;
  logic      [FLITS_BITS-1:0] grant_flits;
  mr_order_t                  grant_order0;
  mr_order_t                  grant_order1;
  logic                       drop_any;
  logic      [   VC_BITS-1:0] drop_vc;
  logic      [ TILE_BITS-1:0] drop_row;
  logic      [ TILE_BITS-1:0] drop_local;

  always_comb begin
    grant_any    = (grant_req != '0);
    grant_vc     = '0;
    grant_row    = '0;
    grant_local  = '0;
    grant_two    = 1'b0;
    grant_flits  = '0;
    grant_order0 = '0;
    grant_order1 = '0;
    drop_any     = (drop_req != '0);
    drop_vc      = '0;
    drop_row     = '0;
    drop_local   = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      grant_vc = grant_vc | (VC_BITS'(v) & {VC_BITS{grant_win[v]}});
      grant_row = grant_row | (s1_row_q[v] & {TILE_BITS{grant_win[v]}});
      grant_local = grant_local | (s1_local_q[v] & {TILE_BITS{grant_win[v]}});
      grant_two = grant_two | (grant_win[v] & fit_two[v]);
      grant_flits = grant_flits | (pick_flits[v] & {FLITS_BITS{grant_win[v]}});
      grant_order0 = grant_order0 | (s1_order0_q[v] & {$bits(mr_order_t) {grant_win[v]}});
      grant_order1 = grant_order1 |
          (s1_order1_q[v] & {$bits(mr_order_t) {grant_win[v] & fit_two[v]}});
      drop_vc = drop_vc | (VC_BITS'(v) & {VC_BITS{drop_win[v]}});
      drop_row = drop_row | (s1_row_q[v] & {TILE_BITS{drop_win[v]}});
      drop_local = drop_local | (s1_local_q[v] & {TILE_BITS{drop_win[v]}});
    end
  end

  // Pool rule on the live counters
  // The reserve is compared again with the counter of this cycle, so that the
  // pool follows the rule exactly even when the stage 1 view missed a return.
  // The counter arrives late, so the winner's counter is selected first and
  // only one compare follows it.
  logic [CREDIT_BITS-1:0] win_res;
  logic                   win_res_cover;

  always_comb begin
    win_res = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      win_res = win_res | (cnt_res[v] & {CREDIT_BITS{grant_win[v]}});
    end
    win_res_cover = (win_res[CREDIT_BITS-1:FLITS_BITS] != '0)
        || (win_res[FLITS_BITS-1:0] >= grant_flits);
  end

  logic                 win_any;
  logic [  VC_BITS-1:0] win_vc;
  logic [TILE_BITS-1:0] win_row;
  logic [TILE_BITS-1:0] win_local;

  assign win_any      = drop_mode ? drop_any : grant_any;
  assign win_vc       = drop_mode ? drop_vc : grant_vc;
  assign win_row      = drop_mode ? drop_row : grant_row;
  assign win_local    = drop_mode ? drop_local : grant_local;

  assign charge_valid = grant_any && !drop_mode;
  assign charge_vc    = grant_vc;
  assign charge_pool  = win_res_cover ? POOL_RESERVE : POOL_SHARED;
  assign charge_flits = grant_flits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_valid_q <= 1'b0;
      charge_vc_q    <= '0;
      charge_pool_q  <= 1'b0;
      charge_flits_q <= '0;
    end else begin
      charge_valid_q <= charge_valid;
      charge_vc_q    <= charge_vc;
      charge_pool_q  <= charge_pool;
      charge_flits_q <= charge_flits;
    end
  end

  // Ordered packets of each bank that a credit grant covers. Drop grants
  // never reach the output, so they are not counted.
  logic [NUM_BANKS-1:0][1:0] order_d;
  logic [NUM_BANKS-1:0][1:0] order_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      order_d[b] = '0;
      if (charge_valid) begin
        order_d[b] = 2'(grant_order0.ordered && (grant_order0.bank == 1'(b)))
            + 2'(grant_order1.ordered && (grant_order1.bank == 1'(b)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q <= '0;
    end else begin
      order_q <= order_d;
    end
  end

  assign order_granted = order_q;

  // --------------------------------------------------------------------------
  // Grant register and pointers
  // --------------------------------------------------------------------------
  mr_cgnt_t                gnt_q;
  logic     [TILE_DIM-1:0] gnt_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_valid_q <= '0;
      gnt_q       <= '0;
      vc_last_q   <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        tile_last_q[v] <= '0;
      end
      for (int k = 0; k < MASK_DEPTH; k++) begin
        hist_valid_q[k] <= 1'b0;
        hist_row_q[k]   <= '0;
        hist_vc_q[k]    <= '0;
      end
    end else begin
      for (int r = 0; r < TILE_DIM; r++) begin
        gnt_valid_q[r] <= win_any && (win_row == TILE_BITS'(r));
      end
      gnt_q.vc       <= win_vc;
      gnt_q.in_local <= win_local;
      gnt_q.two      <= grant_two & ~drop_mode;
      gnt_q.pool     <= drop_mode ? POOL_RESERVE : charge_pool;
      gnt_q.epoch    <= epoch_q;
      gnt_q.drop     <= drop_mode;
      gnt_q.deny     <= 1'b0;

      if (win_any) begin
        vc_last_q           <= win_vc;
        tile_last_q[win_vc] <= win_row;
      end

      hist_valid_q[0] <= win_any;
      hist_row_q[0]   <= win_row;
      hist_vc_q[0]    <= win_vc;
      for (int k = 1; k < MASK_DEPTH; k++) begin
        hist_valid_q[k] <= hist_valid_q[k-1];
        hist_row_q[k]   <= hist_row_q[k-1];
        hist_vc_q[k]    <= hist_vc_q[k-1];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < TILE_DIM; r++) begin
      gnt_valid[r] = gnt_valid_q[r];
      gnt[r]       = gnt_q;
    end
  end

  // --------------------------------------------------------------------------
  // Cap on granted and unsent flits
  // --------------------------------------------------------------------------
  // The headroom is kept in a register so that stage 2 only compares. It is
  // negative while a lowered GNT_CAP is below the unsent flits, so the
  // compares of stage 2 must be signed.
  logic [CREDIT_BITS-1:0] cap;
  logic [UNSENT_BITS-1:0] unsent_next;

  assign cap = (gnt_cap > CAP_MIN) ? gnt_cap : CAP_MIN;
  assign unsent_next = unsent_q + UNSENT_BITS'(charge_valid ? charge_flits : '0)
      - UNSENT_BITS'(sent_valid) - UNSENT_BITS'(done_valid ? done_refund : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_q <= '0;
      room_q   <= HEADROOM_BITS'(CAP_MIN);
    end else begin
      unsent_q <= unsent_next;
      room_q   <= $signed(HEADROOM_BITS'(cap)) - $signed(HEADROOM_BITS'(unsent_next));
    end
  end

  // --------------------------------------------------------------------------
  // Epoch and packets in flight
  // --------------------------------------------------------------------------
  logic                  port_up_q;
  logic                  port_fall;
  logic                  flip;
  logic [COUNT_BITS-1:0] cur_after;
  logic [COUNT_BITS-1:0] old_after;

  assign port_fall = port_up_q && !port_up;
  assign cur_after = cur_count_q + COUNT_BITS'(charge_valid) + COUNT_BITS'(charge_valid && grant_two)
      - COUNT_BITS'(done_valid && (done_epoch == epoch_q));
  assign old_after = old_count_q - COUNT_BITS'(done_valid && (done_epoch != epoch_q));
  assign flip = port_fall && (cur_after != '0);
  assign epoch = epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_up_q   <= 1'b0;
      epoch_q     <= 1'b0;
      cur_count_q <= '0;
      old_count_q <= '0;
    end else begin
      port_up_q <= port_up;
      if (flip) begin
        epoch_q     <= !epoch_q;
        cur_count_q <= '0;
        old_count_q <= old_after + cur_after;
      end else begin
        cur_count_q <= cur_after;
        old_count_q <= old_after;
      end
    end
  end

endmodule
