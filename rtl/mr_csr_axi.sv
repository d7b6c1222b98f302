// ============================================================================
// mr_csr_axi.sv : AXI4-Lite slave channels, one access per channel
// ============================================================================

module mr_csr_axi #(
    parameter int ADDR_BITS = 16,
    parameter int DATA_BITS = 32
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axi_awvalid,
    output logic                 s_axi_awready,
    input  logic [ADDR_BITS-1:0] s_axi_awaddr,
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    input  logic [DATA_BITS-1:0] s_axi_wdata,
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    output logic [          1:0] s_axi_bresp,
    input  logic                 s_axi_arvalid,
    output logic                 s_axi_arready,
    input  logic [ADDR_BITS-1:0] s_axi_araddr,
    output logic                 s_axi_rvalid,
    input  logic                 s_axi_rready,
    output logic [DATA_BITS-1:0] s_axi_rdata,
    output logic [          1:0] s_axi_rresp,

    // register access, write applied at the end of the wr_valid cycle
    output logic                 wr_valid,
    output logic [ADDR_BITS-1:0] wr_addr,
    output logic [DATA_BITS-1:0] wr_data,
    input  logic                 wr_err,

    // register read, data and error in the cycle after rd_valid
    output logic                 rd_valid,
    output logic [ADDR_BITS-1:0] rd_addr,
    input  logic [DATA_BITS-1:0] rd_data,
    input  logic                 rd_err
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  // Address and data are held until the response is taken, so each channel
  // takes its next request only after the previous response. The handshake
  // outputs are gated by rst_n directly, so no transfer happens in any cycle
  // of reset and a request is taken in the first cycle after it.
  logic                 aw_held_q;
  logic                 w_held_q;
  logic [ADDR_BITS-1:0] wr_addr_q;
  logic [DATA_BITS-1:0] wr_data_q;
  logic                 b_valid_q;
  logic                 b_err_q;

  assign s_axi_awready = rst_n && !aw_held_q;
  assign s_axi_wready  = rst_n && !w_held_q;
  assign wr_valid      = aw_held_q && w_held_q && !b_valid_q;
  assign wr_addr       = wr_addr_q;
  assign wr_data       = wr_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_held_q <= 1'b1;
        wr_addr_q <= s_axi_awaddr;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_held_q  <= 1'b1;
        wr_data_q <= s_axi_wdata;
      end
      if (wr_valid) begin
        b_valid_q <= 1'b1;
        b_err_q   <= wr_err;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axi_bvalid = b_valid_q && rst_n;
  assign s_axi_bresp  = b_err_q ? RESP_SLVERR : RESP_OKAY;

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  logic                 ar_held_q;
  logic                 rd_wait_q;
  logic [ADDR_BITS-1:0] rd_addr_q;
  logic                 r_valid_q;
  logic [DATA_BITS-1:0] r_data_q;
  logic                 r_err_q;

  assign s_axi_arready = rst_n && !ar_held_q;
  assign rd_valid      = ar_held_q && !rd_wait_q && !r_valid_q;
  assign rd_addr       = rd_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      rd_wait_q <= 1'b0;
      rd_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_err_q   <= 1'b0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        ar_held_q <= 1'b1;
        rd_addr_q <= s_axi_araddr;
      end
      if (rd_valid) begin
        rd_wait_q <= 1'b1;
      end
      if (rd_wait_q) begin
        rd_wait_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= rd_err ? '0 : rd_data;
        r_err_q   <= rd_err;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axi_rvalid = r_valid_q && rst_n;
  assign s_axi_rdata  = r_data_q;
  assign s_axi_rresp  = r_err_q ? RESP_SLVERR : RESP_OKAY;

endmodule
