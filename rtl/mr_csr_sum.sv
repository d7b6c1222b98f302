// ============================================================================
// mr_csr_sum.sv : balanced adder tree for small counts
// ============================================================================

module mr_csr_sum #(
    parameter  int N        = 8,
    parameter  int IN_BITS  = 3,
    parameter  int OUT_BITS = 6,
    localparam int LEVELS   = (N > 1) ? $clog2(N) : 0,
    localparam int WIDTH    = 1 << LEVELS
) (
    input  logic [       N-1:0][IN_BITS-1:0] value,
    output logic [OUT_BITS-1:0]              sum
);

  // Level 0 holds the inputs padded to a power of two, level LEVELS the sum.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [OUT_BITS-1:0] node[WIDTH>>l];

    if (l == 0) begin : g_leaf
      for (genvar i = 0; i < WIDTH; i++) begin : g_node
        if (i < N) begin : g_used
          assign node[i] = OUT_BITS'(value[i]);
        end else begin : g_pad
          assign node[i] = '0;
        end
      end
    end else begin : g_add
      for (genvar i = 0; i < (WIDTH >> l); i++) begin : g_node
        assign node[i] = g_level[l-1].node[2*i] + g_level[l-1].node[2*i+1];
      end
    end
  end

  assign sum = g_level[LEVELS].node[0];

endmodule
