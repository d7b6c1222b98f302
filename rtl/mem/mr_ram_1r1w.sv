// ============================================================================
// mr_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// ============================================================================

module mr_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

  // Behavioral model. The synthesis build maps this body to the platform's
  // 1R1W macros. A read of the address written in the same cycle returns
  // undefined data on the macros, so callers never do it.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
