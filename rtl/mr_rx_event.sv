// ============================================================================
// mr_rx_event.sv : intake event queue, one event out per cycle
// ============================================================================

module mr_rx_event
  import mr_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int DEPTH = 8
) (
    input  logic   clk,
    input  logic   rst_n,
    input  mr_ev_t ev_in [SLOTS],
    output mr_ev_t ev_out
);

  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int SLOT_COUNT_BITS = $clog2(SLOTS + 1);

  // the pointers wrap on their own
  if (DEPTH != (1 << PTR_BITS)) begin : g_depth
    $error("mr_rx_event: DEPTH must be a power of two");
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  mr_ev_t stage_q[SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        stage_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        stage_q[i] <= ev_in[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  // Events of one cycle are packed in slot order. Events that find the queue
  // full are lost, which only an error on nearly every flit can cause.
  mr_ev_t                       mem_q    [DEPTH];
  logic   [       PTR_BITS-1:0] wr_ptr_q;
  logic   [       PTR_BITS-1:0] rd_ptr_q;
  logic   [     COUNT_BITS-1:0] count_q;
  mr_ev_t                       out_q;

  logic   [     COUNT_BITS-1:0] space;
  logic                         pop;
  logic   [SLOT_COUNT_BITS-1:0] pushed;
  logic                         accept   [SLOTS];
  logic   [       PTR_BITS-1:0] place    [SLOTS];

  assign space = COUNT_BITS'(DEPTH) - count_q;
  assign pop   = (count_q != '0);

  always_comb begin
    pushed = '0;
    for (int i = 0; i < SLOTS; i++) begin
      accept[i] = stage_q[i].valid && (COUNT_BITS'(pushed) < space);
      place[i]  = wr_ptr_q + PTR_BITS'(pushed);
      if (accept[i]) begin
        pushed = pushed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      out_q    <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_BITS'(pushed);
      rd_ptr_q <= rd_ptr_q + PTR_BITS'(pop);
      count_q  <= count_q + COUNT_BITS'(pushed) - COUNT_BITS'(pop);
      out_q    <= pop ? mem_q[rd_ptr_q] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (accept[i]) begin
        mem_q[place[i]] <= stage_q[i];
      end
    end
  end

  assign ev_out = out_q;

endmodule
