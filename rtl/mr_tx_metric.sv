// ============================================================================
// mr_tx_metric.sv : congestion metric of one output
// ============================================================================

module mr_tx_metric
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_up,

    // weights and credit reference
    input mr_weight_t                   weight,
    input logic       [CREDIT_BITS-1:0] credit_ref,

    // terms
    input logic [  TERM_BITS-1:0] unsent,
    input logic [  TERM_BITS-1:0] waiting,
    input logic [CREDIT_BITS-1:0] cnt_res   [NUM_VCS],
    input logic [CREDIT_BITS-1:0] cnt_shared,
    input logic                   link_valid,
    input logic [  CONG_BITS-1:0] link_cong,

    output logic [METRIC_BITS-1:0] metric
);

  localparam int HELD_BITS = CREDIT_BITS + 4;
  localparam int SUM_BITS = TERM_BITS + 2;
  localparam int FIELD_SCALE_BITS = 4;
  localparam int REMOTE_BITS = CONG_BITS + FIELD_SCALE_BITS;
  localparam logic [SUM_BITS-1:0] METRIC_MAX = SUM_BITS'((1 << METRIC_BITS) - 1);

  // --------------------------------------------------------------------------
  // Remote field
  // --------------------------------------------------------------------------
  logic [CONG_BITS-1:0] remote_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remote_q <= '0;
    end else if (!port_up) begin
      remote_q <= '0;
    end else if (link_valid) begin
      remote_q <= link_cong;
    end
  end

  // --------------------------------------------------------------------------
  // Missing credits
  // --------------------------------------------------------------------------
  logic [  HELD_BITS-1:0] held;
  logic [CREDIT_BITS-1:0] missing;

  always_comb begin
    held = HELD_BITS'(cnt_shared);
    for (int v = 0; v < NUM_VCS; v++) begin
      held = held + HELD_BITS'(cnt_res[v]);
    end
    missing = (HELD_BITS'(credit_ref) > held) ? CREDIT_BITS'(HELD_BITS'(credit_ref) - held) : '0;
  end

  // --------------------------------------------------------------------------
  // Weighted sum
  // --------------------------------------------------------------------------
  logic [  TERM_BITS-1:0] unsent_part;
  logic [  TERM_BITS-1:0] waiting_part;
  logic [CREDIT_BITS-1:0] missing_part;
  logic [REMOTE_BITS-1:0] remote_part;
  logic [   SUM_BITS-1:0] sum;
  logic [METRIC_BITS-1:0] metric_q;

  assign unsent_part = unsent >> weight.unsent;
  assign waiting_part = waiting >> weight.waiting;
  assign missing_part = missing >> weight.missing;
  assign remote_part = {remote_q, FIELD_SCALE_BITS'(0)} >> weight.remote;
  assign sum = SUM_BITS'(unsent_part) + SUM_BITS'(waiting_part) + SUM_BITS'(missing_part)
      + SUM_BITS'(remote_part);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      metric_q <= '0;
    end else begin
      metric_q <= (sum > METRIC_MAX) ? METRIC_BITS'(METRIC_MAX) : METRIC_BITS'(sum);
    end
  end

  assign metric = metric_q;

endmodule
