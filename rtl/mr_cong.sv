// ============================================================================
// mr_cong.sv : metric broadcast and congestion field
// ============================================================================

module mr_cong
  import mr_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    output logic           [TILE_DIM-1:0][NUM_PORTS-1:0][METRIC_BITS-1:0] row_metrics,
           mr_cong_if.cong                                                cong       [NUM_PORTS],
           mr_cfg_if.cong                                                 cfg
);

  typedef logic [METRIC_BITS-1:0] metric_t;
  typedef logic [CONG_BITS-1:0] field_t;

  // --------------------------------------------------------------------------
  // Output metrics and selection
  // --------------------------------------------------------------------------
  metric_t                 metric   [NUM_PORTS];
  field_t                  out_field[NUM_PORTS];
  logic    [NUM_PORTS-1:0] sel_q;
  logic    [NUM_PORTS-1:0] port_up;

  // The field is the metric divided by 16, its upper bits.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_metric
    assign metric[o]    = cong[o].metric;
    assign out_field[o] = cong[o].metric[METRIC_BITS-1-:CONG_BITS];
    assign port_up[o]   = cong[o].up;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        sel_q[o] <= port_up[o]
            && (cfg.cong_use_sel ? cfg.cong_sel[o] : (mr_role_e'(cfg.roles[o]) == ROLE_GLOBAL));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column stage
  // --------------------------------------------------------------------------
  // Column c holds the metrics of its outputs r * TILE_DIM + c by tile row,
  // and the largest field among the selected ones.
  metric_t col_metric_q[TILE_DIM][TILE_DIM];
  field_t  col_field_q [TILE_DIM];
  field_t  col_field   [TILE_DIM];

  always_comb begin
    for (int c = 0; c < TILE_DIM; c++) begin
      col_field[c] = '0;
      for (int r = 0; r < TILE_DIM; r++) begin
        if (sel_q[r*TILE_DIM+c] && (out_field[r*TILE_DIM+c] > col_field[c])) begin
          col_field[c] = out_field[r*TILE_DIM+c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        col_field_q[c] <= '0;
        for (int r = 0; r < TILE_DIM; r++) begin
          col_metric_q[c][r] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < TILE_DIM; c++) begin
        col_field_q[c] <= col_field[c];
        for (int r = 0; r < TILE_DIM; r++) begin
          col_metric_q[c][r] <= metric[r*TILE_DIM+c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row stage
  // --------------------------------------------------------------------------
  // Every tile row keeps its own copy of all metrics and of the field, which
  // the inputs and outputs of that row read. The metric copies leave on one
  // bus per row, and mr_top wires each bus to the inputs of its row.
  //
  // The copies are equal, and synthesis merges them unless their flops are
  // marked to be kept (syn/pnr/mr_cong.tcl). Each copy is meant to sit at
  // its row, so that the wire across the core ends at a flop.
  logic   [NUM_PORTS-1:0][METRIC_BITS-1:0] row_metric_q[TILE_DIM];
  field_t                                  row_field_q [TILE_DIM];
  field_t                                  all_field;

  always_comb begin
    all_field = '0;
    for (int c = 0; c < TILE_DIM; c++) begin
      if (col_field_q[c] > all_field) begin
        all_field = col_field_q[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < TILE_DIM; r++) begin
        row_metric_q[r] <= '0;
        row_field_q[r]  <= '0;
      end
    end else begin
      for (int r = 0; r < TILE_DIM; r++) begin
        row_field_q[r] <= all_field;
        for (int o = 0; o < NUM_PORTS; o++) begin
          row_metric_q[r][o] <= col_metric_q[o%TILE_DIM][o/TILE_DIM];
        end
      end
    end
  end

  for (genvar r = 0; r < TILE_DIM; r++) begin : g_row
    assign row_metrics[r] = row_metric_q[r];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign cong[p].field = row_field_q[p/TILE_DIM];
  end

  // --------------------------------------------------------------------------
  // Ordered packets in flight
  // --------------------------------------------------------------------------
  // The busy flags of every output take the same two stages as the metrics,
  // ORed down each column and then across the columns, so every input sees
  // them with the same fixed delay.
  typedef logic [NUM_BANKS-1:0] busy_t;

  busy_t out_busy  [NUM_PORTS];
  busy_t col_busy  [ TILE_DIM];
  busy_t col_busy_q[ TILE_DIM];
  busy_t all_busy;
  busy_t row_busy_q[ TILE_DIM];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_busy
    assign out_busy[o] = cong[o].order_busy;
  end

  always_comb begin
    for (int c = 0; c < TILE_DIM; c++) begin
      col_busy[c] = '0;
      for (int r = 0; r < TILE_DIM; r++) begin
        col_busy[c] = col_busy[c] | out_busy[r*TILE_DIM+c];
      end
    end
    all_busy = '0;
    for (int c = 0; c < TILE_DIM; c++) begin
      all_busy = all_busy | col_busy_q[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < TILE_DIM; c++) begin
        col_busy_q[c] <= '0;
      end
      for (int r = 0; r < TILE_DIM; r++) begin
        row_busy_q[r] <= '0;
      end
    end else begin
      for (int c = 0; c < TILE_DIM; c++) begin
        col_busy_q[c] <= col_busy[c];
      end
      for (int r = 0; r < TILE_DIM; r++) begin
        row_busy_q[r] <= all_busy;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_busy
    assign cong[p].order_busy_any = row_busy_q[p/TILE_DIM];
  end

endmodule
