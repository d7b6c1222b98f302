// ============================================================================
// mr_top_chk.sv : port rules, output framing and grant tags of mr_top
// ============================================================================

module mr_top_chk
  import mr_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic     [NUM_PORTS-1:0]                 out_valid,
    input logic     [NUM_PORTS-1:0][FLIT_WIDTH-1:0] out_data,
    input logic     [NUM_PORTS-1:0][   VC_BITS-1:0] out_vc,
    input logic     [NUM_PORTS-1:0]                 out_head,
    input logic     [NUM_PORTS-1:0]                 out_tail,
    input logic     [NUM_PORTS-1:0]                 out_err,
    input logic     [NUM_PORTS-1:0]                 out_pool,
    input logic     [NUM_PORTS-1:0]                 out_ready,
    input logic     [NUM_PORTS-1:0]                 out_cr_valid,
    input logic     [NUM_PORTS-1:0]                 link_up,
    input logic     [NUM_PORTS-1:0]                 link_reset,
          mr_row_if                                 rows        [NUM_PORTS],
          mr_col_if                                 cols        [NUM_PORTS]
);

  localparam int NUM_TAGS = 1 << TAG_BITS;
  localparam int UP_BITS = 2;
  localparam logic [UP_BITS-1:0] UP_SETTLE = 2'd3;
  localparam int OUT_BITS = FLIT_WIDTH + VC_BITS + 4;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_link_reset_in_reset :
  assert property (@(posedge clk) !rst_n |-> &link_reset);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(|out_valid) && !(|out_cr_valid));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                fire;
    logic                open_q;
    logic [ VC_BITS-1:0] vc_q;
    logic                pool_q;
    logic [ UP_BITS-1:0] up_q;
    logic                reset_up_q;
    logic                stall_q;
    logic [OUT_BITS-1:0] out_word;
    logic [OUT_BITS-1:0] out_word_q;

    // ------------------------------------------------------------------------
    // Link
    // ------------------------------------------------------------------------
    // Each port keeps its previous cycle in flops rather than in $past,
    // $stable or |=>. Verilator 5.052 gives every copy of a generate block
    // the history of the first copy for such an operand when it reads the
    // same in every copy, as a local signal like fire does.
    assign out_word = {out_data[p], out_vc[p], out_head[p], out_tail[p], out_err[p], out_pool[p]};

    always_ff @(posedge clk) begin
      reset_up_q <= rst_n && link_reset[p] && link_up[p];
      stall_q    <= rst_n && out_valid[p] && !out_ready[p];
      out_word_q <= out_word;
    end

    // link_reset only falls after link_up has been seen low
    a_link_reset_hold :
    assert property (@(posedge clk) disable iff (!rst_n) reset_up_q |-> link_reset[p])
    else $error("%m: link_reset of port %0d fell while link_up was high", p);

    a_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        stall_q |-> out_valid[p] && (out_word == out_word_q))
    else $error("%m: output flit of port %0d changed while stalled", p);

    // ------------------------------------------------------------------------
    // Output framing
    // ------------------------------------------------------------------------
    // A packet cut by a link drop never gets its tail, so the framing state is
    // cleared while link_up is low and checked once the link has been up for
    // a few cycles.
    assign fire = out_valid[p] && out_ready[p];

    always_ff @(posedge clk) begin
      if (!rst_n || !link_up[p]) begin
        open_q <= 1'b0;
        up_q   <= '0;
      end else begin
        if (up_q != UP_SETTLE) begin
          up_q <= up_q + 1'b1;
        end
        if (fire && out_head[p]) begin
          open_q <= !out_tail[p];
          vc_q   <= out_vc[p];
          pool_q <= out_pool[p];
        end else if (fire && out_tail[p]) begin
          open_q <= 1'b0;
        end
      end
    end

    a_head_after_tail :
    assert property (@(posedge clk) disable iff (!rst_n || up_q != UP_SETTLE)
        fire && out_head[p] |-> !open_q);

    a_payload_in_packet :
    assert property (@(posedge clk) disable iff (!rst_n || up_q != UP_SETTLE)
        fire && !out_head[p] |-> open_q && (out_vc[p] == vc_q) && (out_pool[p] == pool_q));

    // ------------------------------------------------------------------------
    // Grant tags of input p
    // ------------------------------------------------------------------------
    // A tag is pending from its request to its grant. A grant names only
    // pending tags, and no tag is granted twice in one cycle.
    logic [NUM_TAGS-1:0] pending_q;
    logic [NUM_TAGS-1:0] granted;
    logic                twice;

    always_comb begin
      granted = '0;
      twice   = 1'b0;
      for (int c = 0; c < TILE_DIM; c++) begin
        if (rows[p].gnt_valid[c]) begin
          twice                        = twice || granted[rows[p].gnt[c].tag0];
          granted[rows[p].gnt[c].tag0] = 1'b1;
          if (rows[p].gnt[c].two) begin
            twice                        = twice || granted[rows[p].gnt[c].tag1];
            granted[rows[p].gnt[c].tag1] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q & ~granted;
        if (rows[p].req_valid && !rows[p].req.cancel) begin
          pending_q[rows[p].req.tag] <= 1'b1;
        end
      end
    end

    a_grant_pending :
    assert property (@(posedge clk) disable iff (!rst_n) (granted & ~pending_q) == '0);

    a_grant_once :
    assert property (@(posedge clk) disable iff (!rst_n) !twice);

    a_request_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows[p].req_valid && !rows[p].req.cancel
        |-> !pending_q[rows[p].req.tag] || granted[rows[p].req.tag]);

    // A cancel names a request that is still waiting for its grant, or one
    // whose grant reached the input in the cycle before, because the input
    // decides a cancel from its registered state.
    logic [NUM_TAGS-1:0] granted_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        granted_q <= '0;
      end else begin
        granted_q <= granted;
      end
    end

    a_cancel_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows[p].req_valid && rows[p].req.cancel
        |-> pending_q[rows[p].req.tag] || granted_q[rows[p].req.tag]);

    // ------------------------------------------------------------------------
    // Column grants of column slot p
    // ------------------------------------------------------------------------
    logic [TILE_DIM-1:0] col_grants;

    for (genvar r = 0; r < TILE_DIM; r++) begin : g_tile
      assign col_grants[r] = cols[p].gnt_valid[r];
    end

    a_one_column_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_grants));
  end

endmodule

bind mr_top mr_top_chk u_mr_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .out_vc      (out_vc),
    .out_head    (out_head),
    .out_tail    (out_tail),
    .out_err     (out_err),
    .out_pool    (out_pool),
    .out_ready   (out_ready),
    .out_cr_valid(out_cr_valid),
    .link_up     (link_up),
    .link_reset  (link_reset),
    .rows        (row_if),
    .cols        (col_if)
);
