// ============================================================================
// mr_top.sv : router core, flat ports and unit arrays
// ============================================================================

module mr_top
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // input links
    input logic [NUM_PORTS-1:0]                 in_valid,
    input logic [NUM_PORTS-1:0][FLIT_WIDTH-1:0] in_data,
    input logic [NUM_PORTS-1:0][   VC_BITS-1:0] in_vc,
    input logic [NUM_PORTS-1:0]                 in_head,
    input logic [NUM_PORTS-1:0]                 in_tail,
    input logic [NUM_PORTS-1:0]                 in_err,
    input logic [NUM_PORTS-1:0]                 in_pool,

    // output links
    output logic [NUM_PORTS-1:0]                 out_valid,
    output logic [NUM_PORTS-1:0][FLIT_WIDTH-1:0] out_data,
    output logic [NUM_PORTS-1:0][   VC_BITS-1:0] out_vc,
    output logic [NUM_PORTS-1:0]                 out_head,
    output logic [NUM_PORTS-1:0]                 out_tail,
    output logic [NUM_PORTS-1:0]                 out_err,
    output logic [NUM_PORTS-1:0]                 out_pool,
    input  logic [NUM_PORTS-1:0]                 out_ready,

    // credits for the outputs
    input logic [NUM_PORTS-1:0]                    in_cr_valid,
    input logic [NUM_PORTS-1:0][      VC_BITS-1:0] in_cr_vc,
    input logic [NUM_PORTS-1:0]                    in_cr_pool,
    input logic [NUM_PORTS-1:0][CR_COUNT_BITS-1:0] in_cr_count,
    input logic [NUM_PORTS-1:0][    CONG_BITS-1:0] in_cr_cong,

    // credits for the inputs
    output logic [NUM_PORTS-1:0]                    out_cr_valid,
    output logic [NUM_PORTS-1:0][      VC_BITS-1:0] out_cr_vc,
    output logic [NUM_PORTS-1:0]                    out_cr_pool,
    output logic [NUM_PORTS-1:0][CR_COUNT_BITS-1:0] out_cr_count,
    output logic [NUM_PORTS-1:0][    CONG_BITS-1:0] out_cr_cong,

    // link state
    input  logic [NUM_PORTS-1:0] link_up,
    output logic [NUM_PORTS-1:0] link_reset,

    // AXI4-Lite slave
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    output logic irq
);

  // --------------------------------------------------------------------------
  // Interfaces
  // --------------------------------------------------------------------------
  // Column interfaces are placed by column * TILE_DIM + local output, so that
  // every tile takes a contiguous slice. The others are indexed by port.
  mr_wr_if wr_if[NUM_PORTS] ();
  mr_rtreq_if rtreq_if[NUM_PORTS] ();
  mr_rtcand_if rtcand_if[NUM_PORTS] ();
  mr_rtsel_if rtsel_if[NUM_PORTS] ();
  mr_rtres_if rtres_if[NUM_PORTS] ();
  mr_crret_if crret_if[NUM_PORTS] ();
  mr_cfg_if cfg_if[NUM_PORTS] ();
  mr_row_if row_if[NUM_PORTS] ();
  mr_col_if col_if[NUM_PORTS] ();
  mr_credit_if credit_if[NUM_PORTS] ();
  mr_out_if out_if[NUM_PORTS] ();
  mr_cong_if cong_if[NUM_PORTS] ();

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int COL_SLOT = (p % TILE_DIM) * TILE_DIM + p / TILE_DIM;

    // intake
    mr_rx u_rx (
        .port_id   (PORT_IDX_BITS'(p)),
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid[p]),
        .in_data   (in_data[p]),
        .in_vc     (in_vc[p]),
        .in_head   (in_head[p]),
        .in_tail   (in_tail[p]),
        .in_err    (in_err[p]),
        .in_pool   (in_pool[p]),
        .link_up   (link_up[p]),
        .link_reset(link_reset[p]),
        .wr        (wr_if[p]),
        .rtreq     (rtreq_if[p]),
        .crret     (crret_if[p]),
        .cfg       (cfg_if[p])
    );

    // route pipeline
    mr_route u_route (
        .clk    (clk),
        .rst_n  (rst_n),
        .port_id(PORT_IDX_BITS'(p)),
        .rtreq  (rtreq_if[p]),
        .cand   (rtcand_if[p]),
        .cfg    (cfg_if[p])
    );

    mr_adapt u_adapt (
        .clk  (clk),
        .rst_n(rst_n),
        .cand (rtcand_if[p]),
        .cong (cong_if[p]),
        .cfg  (cfg_if[p]),
        .sel  (rtsel_if[p])
    );

    mr_vcsel u_vcsel (
        .port_id(PORT_IDX_BITS'(p)),
        .clk(clk),
        .rst_n(rst_n),
        .sel(rtsel_if[p]),
        .rtres(rtres_if[p]),
        .cfg(cfg_if[p])
    );

    // input buffer
    mr_ibuf u_ibuf (
        .clk  (clk),
        .rst_n(rst_n),
        .wr   (wr_if[p]),
        .rtres(rtres_if[p]),
        .row  (row_if[p]),
        .cong (cong_if[p]),
        .cfg  (cfg_if[p])
    );

    // output
    mr_col u_col (
        .clk   (clk),
        .rst_n (rst_n),
        .col   (col_if[COL_SLOT]),
        .credit(credit_if[p]),
        .out   (out_if[p]),
        .cfg   (cfg_if[p])
    );

    mr_tx u_tx (
        .clk         (clk),
        .rst_n       (rst_n),
        .out         (out_if[p]),
        .credit      (credit_if[p]),
        .crret       (crret_if[p]),
        .cfg         (cfg_if[p]),
        .cong        (cong_if[p]),
        .out_valid   (out_valid[p]),
        .out_data    (out_data[p]),
        .out_vc      (out_vc[p]),
        .out_head    (out_head[p]),
        .out_tail    (out_tail[p]),
        .out_err     (out_err[p]),
        .out_pool    (out_pool[p]),
        .out_ready   (out_ready[p]),
        .in_cr_valid (in_cr_valid[p]),
        .in_cr_vc    (in_cr_vc[p]),
        .in_cr_pool  (in_cr_pool[p]),
        .in_cr_count (in_cr_count[p]),
        .in_cr_cong  (in_cr_cong[p]),
        .out_cr_valid(out_cr_valid[p]),
        .out_cr_vc   (out_cr_vc[p]),
        .out_cr_pool (out_cr_pool[p]),
        .out_cr_count(out_cr_count[p]),
        .out_cr_cong (out_cr_cong[p])
    );
  end

  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------
  // Tile (r, c) takes local input i from row interface r * TILE_DIM + i and
  // local output lo from column interface c * TILE_DIM + lo. Its ports are
  // flat, so that one tile module serves every position.
  for (genvar r = 0; r < TILE_DIM; r++) begin : g_row
    for (genvar c = 0; c < TILE_DIM; c++) begin : g_col
      logic         [TILE_DIM-1:0]                  req_valid;
      mr_req_t      [TILE_DIM-1:0]                  req;
      logic         [TILE_DIM-1:0]                  flit_valid;
      mr_fab_flit_t [TILE_DIM-1:0]                  flit;
      logic         [TILE_DIM-1:0][  TILE_BITS-1:0] flit_col;
      logic         [TILE_DIM-1:0]                  gnt_valid;
      mr_gnt_t      [TILE_DIM-1:0]                  gnt;
      logic         [TILE_DIM-1:0][NUM_CLASSES-1:0] room_ret;
      mr_lane_t     [TILE_DIM-1:0][    NUM_VCS-1:0] lane;
      logic         [TILE_DIM-1:0]                  cflit_valid;
      mr_fab_flit_t [TILE_DIM-1:0]                  cflit;
      logic         [TILE_DIM-1:0]                  cgnt_valid;
      mr_cgnt_t     [TILE_DIM-1:0]                  cgnt;
      logic         [TILE_DIM-1:0][NUM_CLASSES-1:0] col_room_ret;

      // row side
      for (genvar i = 0; i < TILE_DIM; i++) begin : g_in
        assign req_valid[i]                      = row_if[r*TILE_DIM+i].req_valid;
        assign req[i]                            = row_if[r*TILE_DIM+i].req;
        assign flit_valid[i]                     = row_if[r*TILE_DIM+i].flit_valid;
        assign flit[i]                           = row_if[r*TILE_DIM+i].flit;
        assign flit_col[i]                       = row_if[r*TILE_DIM+i].flit_col;

        assign row_if[r*TILE_DIM+i].gnt_valid[c] = gnt_valid[i];
        assign row_if[r*TILE_DIM+i].gnt[c]       = gnt[i];
        assign row_if[r*TILE_DIM+i].room_ret[c]  = room_ret[i];
      end

      // column side
      for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
        assign col_if[c*TILE_DIM+lo].lane[r]        = lane[lo];
        assign col_if[c*TILE_DIM+lo].cflit_valid[r] = cflit_valid[lo];
        assign col_if[c*TILE_DIM+lo].cflit[r]       = cflit[lo];

        assign cgnt_valid[lo]                       = col_if[c*TILE_DIM+lo].gnt_valid[r];
        assign cgnt[lo]                             = col_if[c*TILE_DIM+lo].gnt[r];
        assign col_room_ret[lo]                     = col_if[c*TILE_DIM+lo].room_ret[r];
      end

      mr_tile u_tile (
          .clk         (clk),
          .rst_n       (rst_n),
          .col_id      (TILE_BITS'(c)),
          .req_valid   (req_valid),
          .req         (req),
          .flit_valid  (flit_valid),
          .flit        (flit),
          .flit_col    (flit_col),
          .gnt_valid   (gnt_valid),
          .gnt         (gnt),
          .room_ret    (room_ret),
          .lane        (lane),
          .cflit_valid (cflit_valid),
          .cflit       (cflit),
          .cgnt_valid  (cgnt_valid),
          .cgnt        (cgnt),
          .col_room_ret(col_room_ret)
      );
    end
  end

  // --------------------------------------------------------------------------
  // Congestion metrics and field
  // --------------------------------------------------------------------------
  logic [TILE_DIM-1:0][NUM_PORTS-1:0][METRIC_BITS-1:0] row_metrics;

  mr_cong u_cong (
      .clk        (clk),
      .rst_n      (rst_n),
      .row_metrics(row_metrics),
      .cong       (cong_if),
      .cfg        (cfg_if[0])
  );

  // row bus to the inputs of its row
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_metrics
    assign cong_if[p].metrics = row_metrics[p/TILE_DIM];
  end

  // --------------------------------------------------------------------------
  // Configuration and status
  // --------------------------------------------------------------------------
  mr_csr u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .irq          (irq),
      .link_reset   (link_reset),
      .cfg          (cfg_if)
  );

endmodule
