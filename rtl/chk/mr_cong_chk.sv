// ============================================================================
// mr_cong_chk.sv : metric copies, field and congestion-only messages
// ============================================================================

module mr_cong_chk
  import mr_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic       [NUM_PORTS-1:0]                                     out_cr_valid,
    input logic       [NUM_PORTS-1:0][      VC_BITS-1:0]                  out_cr_vc,
    input logic       [NUM_PORTS-1:0]                                     out_cr_pool,
    input logic       [NUM_PORTS-1:0][CR_COUNT_BITS-1:0]                  out_cr_count,
    input logic       [NUM_PORTS-1:0][    CONG_BITS-1:0]                  out_cr_cong,
    input logic       [ TILE_DIM-1:0][    NUM_PORTS-1:0][METRIC_BITS-1:0] row_metrics,
          mr_cong_if                                                      cong        [NUM_PORTS],
          mr_crret_if                                                     crret       [NUM_PORTS],
          mr_cfg_if                                                       cfg
);

  // A copy is two cycles behind the metric register, which is itself one
  // cycle behind its terms, so an input sees a change four cycles after the
  // event that changed a term.
  localparam int COPY_LAG = 2;

  // The history of every value checked per port is kept in flops. Verilator
  // 5.052 gives every copy of a generate block the history of the first
  // copy for a $past, $stable or |=> operand that reads the same in every
  // copy, as the local signals of g_port do.
  localparam int GAP_BITS = TIMEOUT_BITS + 1;
  localparam logic [GAP_BITS-1:0] GAP_MAX = '1;

  // --------------------------------------------------------------------------
  // Metrics and the expected field
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][METRIC_BITS-1:0] metric;
  logic [NUM_PORTS-1:0]                  selected;
  logic [NUM_PORTS-1:0]                  selected_q;
  logic [CONG_BITS-1:0]                  field_now;
  logic [   COPY_LAG:0]                  history_q;
  logic [NUM_PORTS-1:0][METRIC_BITS-1:0] metric_q   [ COPY_LAG];
  logic [CONG_BITS-1:0]                  field_q    [ COPY_LAG];
  logic [NUM_BANKS-1:0]                  out_busy   [NUM_PORTS];
  logic [NUM_BANKS-1:0]                  busy_now;
  logic [NUM_BANKS-1:0]                  busy_q     [ COPY_LAG];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_metric
    assign metric[o] = cong[o].metric;
    assign selected[o] = cong[o].up
        && (cfg.cong_use_sel ? cfg.cong_sel[o] : (mr_role_e'(cfg.roles[o]) == ROLE_GLOBAL));
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_busy
    assign out_busy[o] = cong[o].order_busy;
  end

  always_comb begin
    busy_now = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      busy_now = busy_now | out_busy[o];
    end
  end

  always_comb begin
    field_now = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (selected_q[o] && (metric[o][METRIC_BITS-1-:CONG_BITS] > field_now)) begin
        field_now = metric[o][METRIC_BITS-1-:CONG_BITS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected_q <= '0;
      history_q  <= '0;
      for (int k = 0; k < COPY_LAG; k++) begin
        metric_q[k] <= '0;
        field_q[k]  <= '0;
        busy_q[k]   <= '0;
      end
    end else begin
      selected_q  <= selected;
      history_q   <= {history_q[COPY_LAG-1:0], 1'b1};
      metric_q[0] <= metric;
      field_q[0]  <= field_now;
      busy_q[0]   <= busy_now;
      for (int k = 1; k < COPY_LAG; k++) begin
        metric_q[k] <= metric_q[k-1];
        field_q[k]  <= field_q[k-1];
        busy_q[k]   <= busy_q[k-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row buses
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < TILE_DIM; r++) begin : g_row
    a_row_metrics :
    assert property (@(posedge clk) disable iff (!rst_n || !history_q[COPY_LAG])
        row_metrics[r] == metric_q[COPY_LAG-1])
    else $error("%m: metric bus of tile row %0d is not %0d cycles behind", r, COPY_LAG);
  end

  // --------------------------------------------------------------------------
  // Per port
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                 port_up;
    logic                 zero_msg;
    logic                 up_prev_q;
    logic [CONG_BITS-1:0] sent_q;
    logic [CONG_BITS-1:0] sent_now;
    logic [ GAP_BITS-1:0] gap_q;
    logic [ GAP_BITS-1:0] elapsed;
    logic                 due;
    logic                 due_q;
    logic [CONG_BITS-1:0] field_prev_q;

    assign port_up  = crret[p].port_up;
    assign zero_msg = out_cr_valid[p] && (out_cr_count[p] == '0);

    // copies, through the row bus wiring of mr_top
    a_metric_copy :
    assert property (@(posedge clk) disable iff (!rst_n || !history_q[COPY_LAG])
        cong[p].metrics == metric_q[COPY_LAG-1])
    else $error("%m: metric copy of input %0d is not %0d cycles behind", p, COPY_LAG);

    a_field :
    assert property (@(posedge clk) disable iff (!rst_n || !history_q[COPY_LAG])
        cong[p].field == field_q[COPY_LAG-1])
    else $error("%m: field of port %0d is not the largest selected metric", p);

    // The hold of ordered packets across a swap counts on this lag being
    // exact, the same for every output and every input.
    a_order_busy_copy :
    assert property (@(posedge clk) disable iff (!rst_n || !history_q[COPY_LAG])
        cong[p].order_busy_any == busy_q[COPY_LAG-1])
    else $error("%m: ordered busy flags at input %0d are not %0d cycles behind", p, COPY_LAG);

    // Last field sent on the up port and cycles since the last message, as
    // seen on out_cr, including a message that leaves in this cycle.
    assign sent_now = !up_prev_q ? '0 : (out_cr_valid[p] ? out_cr_cong[p] : sent_q);
    assign elapsed = out_cr_valid[p] ? GAP_BITS'(1) : ((gap_q == GAP_MAX) ? GAP_MAX : gap_q + 1'b1);

    // No message is loaded in the cycle in which link_up is first seen low,
    // while port_up is still high, so due also needs port_up_next.
    assign due = port_up && crret[p].port_up_next && !crret[p].valid
        && (cong[p].field != sent_now) && (elapsed >= GAP_BITS'(cfg.cong_interval));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        up_prev_q    <= 1'b0;
        sent_q       <= '0;
        gap_q        <= GAP_MAX;
        due_q        <= 1'b0;
        field_prev_q <= '0;
      end else begin
        up_prev_q    <= port_up;
        sent_q       <= sent_now;
        gap_q        <= elapsed;
        due_q        <= due;
        field_prev_q <= cong[p].field;
      end
    end

    // messages
    a_cr_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_cr_valid[p] |-> out_cr_cong[p] == field_prev_q)
    else $error("%m: credit message of port %0d without the field", p);

    a_zero_format :
    assert property (@(posedge clk) disable iff (!rst_n)
        zero_msg |-> (out_cr_vc[p] == '0) && (out_cr_pool[p] == POOL_RESERVE))
    else $error("%m: count-0 message of port %0d not on VC 0 and pool 0", p);

    a_zero_sent :
    assert property (@(posedge clk) disable iff (!rst_n) due_q |-> zero_msg)
    else $error("%m: changed field of port %0d not sent", p);

    a_zero_cause :
    assert property (@(posedge clk) disable iff (!rst_n) zero_msg |-> due_q)
    else $error("%m: count-0 message of port %0d without a change, or inside the interval", p);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic metric_saturated;

  always_comb begin
    metric_saturated = 1'b0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      metric_saturated = metric_saturated || (metric[o] == '1);
    end
  end

  c_metric_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) metric_saturated);

endmodule

bind mr_top mr_cong_chk u_mr_cong_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .out_cr_valid(out_cr_valid),
    .out_cr_vc   (out_cr_vc),
    .out_cr_pool (out_cr_pool),
    .out_cr_count(out_cr_count),
    .out_cr_cong (out_cr_cong),
    .row_metrics (row_metrics),
    .cong        (cong_if),
    .crret       (crret_if),
    .cfg         (cfg_if[0])
);
