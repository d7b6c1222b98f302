// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 register file macro
// ============================================================================

// The platform ships a Liberty view of this macro but no model with its pins.
// A read of the address written in the same cycle returns X, as the macro
// gives no defined result for it. Sizes are written out without parameters,
// because synthesis would pass parameters on to the Liberty cell.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && (raddr_in == waddr_in)) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
