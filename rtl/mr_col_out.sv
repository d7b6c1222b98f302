// ============================================================================
// mr_col_out.sv : output arbiter over the column buffers
// ============================================================================

module mr_col_out
  import mr_pkg::*;
#(
    parameter  int NUM_BUFS = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS = (NUM_BUFS > 1) ? $clog2(NUM_BUFS) : 1
) (
    input logic clk,
    input logic rst_n,

    // column buffer fronts
    input  logic         [NUM_BUFS-1:0] front_valid,
    input  mr_fab_flit_t                front      [NUM_BUFS],
    input  logic         [AGE_BITS-1:0] front_age  [NUM_BUFS],
    output logic         [NUM_BUFS-1:0] pop,

    // whole packets to mr_tx
    output logic         out_valid,
    output mr_fab_flit_t out_flit,
    input  logic         out_ready,

    // hand-offs, registered
    output logic                  sent_valid,
    output logic                  done_valid,
    output logic                  done_epoch,
    output logic [FLITS_BITS-1:0] done_refund
);

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------
  logic         [NUM_BUFS-1:0] front_head;
  logic                        can_load;
  logic                        out_valid_q;
  mr_fab_flit_t                out_flit_q;
  logic                        active_q;
  logic         [NUM_BUFS-1:0] source_q;

  always_comb begin
    for (int i = 0; i < NUM_BUFS; i++) begin
      front_head[i] = front_valid[i] & front[i].head;
    end
  end

  assign can_load = !out_valid_q || out_ready;

  // --------------------------------------------------------------------------
  // Packet choice
  // --------------------------------------------------------------------------
  // The full age comparison is registered. A pick made in cycle t is used in
  // t + 1, computed twice: over every head, and without the buffer that may
  // start a packet in t, whose front changes if it does. A lone head with no
  // pick waiting starts at once, which keeps the zero-load path to one cycle.
  logic [NUM_BUFS-1:0] pick_all_q;
  logic [NUM_BUFS-1:0] pick_rest_q;
  logic                started_q;
  logic [NUM_BUFS-1:0] pick;
  logic [NUM_BUFS-1:0] lone;
  logic [NUM_BUFS-1:0] candidate;
  logic [NUM_BUFS-1:0] best_all;
  logic [NUM_BUFS-1:0] best_rest;
  logic [BUF_BITS-1:0] last_q;
  logic [BUF_BITS-1:0] candidate_index;
  logic                start;

  assign pick      = started_q ? pick_rest_q : pick_all_q;
  assign lone      = ((front_head & (front_head - 1'b1)) == '0) ? front_head : '0;
  assign candidate = (pick != '0) ? pick : lone;
  assign start     = !active_q && can_load && (candidate != '0);

  always_comb begin
    candidate_index = '0;
    for (int i = 0; i < NUM_BUFS; i++) begin
      candidate_index = candidate_index | (BUF_BITS'(i) & {BUF_BITS{candidate[i]}});
    end
  end

  mr_col_arb #(
      .N(NUM_BUFS)
  ) u_all_arb (
      .req  (front_head),
      .age  (front_age),
      .last (last_q),
      .grant(best_all)
  );

  mr_col_arb #(
      .N(NUM_BUFS)
  ) u_rest_arb (
      .req  (front_head & ~candidate),
      .age  (front_age),
      .last (last_q),
      .grant(best_rest)
  );

  // --------------------------------------------------------------------------
  // Flit transfer
  // --------------------------------------------------------------------------
  logic         [NUM_BUFS-1:0] select;
  mr_fab_flit_t                select_flit;
  logic                        load;

  assign select = active_q ? source_q : (start ? candidate : '0);
  assign load   = can_load && ((select & front_valid) != '0);
  assign pop    = load ? select : '0;

  always_comb begin
    select_flit = '0;
    for (int i = 0; i < NUM_BUFS; i++) begin
      select_flit = select_flit | (front[i] & {$bits(mr_fab_flit_t) {select[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      active_q    <= 1'b0;
      source_q    <= '0;
      pick_all_q  <= '0;
      pick_rest_q <= '0;
      started_q   <= 1'b0;
      last_q      <= '0;
    end else begin
      pick_all_q  <= best_all;
      pick_rest_q <= best_rest;
      started_q   <= start;
      if (start) begin
        last_q   <= candidate_index;
        source_q <= candidate;
      end
      if (load) begin
        active_q <= !select_flit.tail;
      end
      if (can_load) begin
        out_valid_q <= load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_flit_q <= select_flit;
    end
  end

  assign out_valid = out_valid_q;
  assign out_flit  = out_flit_q;

  // --------------------------------------------------------------------------
  // Hand-off accounting
  // --------------------------------------------------------------------------
  logic                  move;
  logic [FLITS_BITS-1:0] handed_q;
  logic [  LEN_BITS-1:0] length_q;
  logic                  epoch_q;
  logic [  LEN_BITS-1:0] length_now;

  assign move       = out_valid_q && out_ready;
  assign length_now = out_flit_q.head ? out_flit_q.length : length_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_q    <= '0;
      length_q    <= '0;
      epoch_q     <= 1'b0;
      sent_valid  <= 1'b0;
      done_valid  <= 1'b0;
      done_epoch  <= 1'b0;
      done_refund <= '0;
    end else begin
      sent_valid <= move;
      done_valid <= move && out_flit_q.tail;
      if (move) begin
        if (out_flit_q.head) begin
          length_q <= out_flit_q.length;
          epoch_q  <= out_flit_q.epoch;
        end
        if (out_flit_q.tail) begin
          handed_q    <= '0;
          done_epoch  <= out_flit_q.head ? out_flit_q.epoch : epoch_q;
          done_refund <= FLITS_BITS'(length_now) - (out_flit_q.head ? '0 : handed_q);
        end else begin
          handed_q <= (out_flit_q.head ? '0 : handed_q) + 1'b1;
        end
      end
    end
  end

endmodule
