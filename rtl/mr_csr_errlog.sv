// ============================================================================
// mr_csr_errlog.sv : error event collection, log FIFO and loss count
// ============================================================================

module mr_csr_errlog
  import mr_pkg::*;
#(
    parameter  int NUM_SOURCES = 4,
    localparam int COUNT_BITS  = 5,
    localparam int LOST_BITS   = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  mr_ev_t [ NUM_PORTS-1:0][NUM_SOURCES-1:0] ev,
    input  logic                                     pop,
    output logic   [COUNT_BITS-1:0]                  count,
    output logic   [          31:0]                  head,
    output logic   [ LOST_BITS-1:0]                  lost,
    output logic                                     lost_event
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The ports are drained in groups of one tile row: a round-robin pick per
  // group into a two-entry group FIFO, then a round-robin pick among the
  // groups into the log, one event per cycle.
  localparam int GROUP_PORTS = TILE_DIM;
  localparam int NUM_GROUPS = NUM_PORTS / GROUP_PORTS;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_PTR_BITS = 4;
  localparam int QLOST_BITS = $clog2(NUM_SOURCES + 1);
  localparam int GLOST_BITS = $clog2(NUM_SOURCES * GROUP_PORTS + 1);
  localparam int TLOST_BITS = $clog2(NUM_SOURCES * NUM_PORTS + 2);
  localparam int GFIFO_DEPTH = 2;

  typedef struct packed {
    logic [PORT_BITS-1:0] port;
    mr_ev_code_e          code;
    logic [VC_BITS-1:0]   vc;
  } entry_t;

  // --------------------------------------------------------------------------
  // Port queues
  // --------------------------------------------------------------------------
  mr_ev_t [NUM_PORTS-1:0]                 q_head;
  logic   [NUM_PORTS-1:0]                 q_pop;
  logic   [NUM_PORTS-1:0][QLOST_BITS-1:0] q_lost;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    mr_csr_evq #(
        .NUM_SOURCES(NUM_SOURCES)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .ev   (ev[p]),
        .pop  (q_pop[p]),
        .head (q_head[p]),
        .lost (q_lost[p])
    );
  end

  // --------------------------------------------------------------------------
  // Group drain
  // --------------------------------------------------------------------------
  entry_t [NUM_GROUPS-1:0]                 g_head;
  logic   [NUM_GROUPS-1:0]                 g_valid;
  logic   [NUM_GROUPS-1:0]                 g_pop;
  logic   [NUM_GROUPS-1:0][GLOST_BITS-1:0] g_lost_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic   [GROUP_PORTS-1:0] req;
    logic   [GROUP_PORTS-1:0] grant;
    entry_t                   pick;
    logic   [ GLOST_BITS-1:0] lost_sum;
    entry_t                   mem      [GFIFO_DEPTH];
    logic                     wr_q;
    logic                     rd_q;
    logic   [            1:0] count_q;

    // pick a port
    for (genvar i = 0; i < GROUP_PORTS; i++) begin : g_req
      assign req[i] = q_head[g*GROUP_PORTS+i].valid && (count_q < 2'(GFIFO_DEPTH));
    end

    mr_csr_rrarb #(
        .WIDTH(GROUP_PORTS)
    ) u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (req),
        .grant(grant)
    );

    assign q_pop[g*GROUP_PORTS+:GROUP_PORTS] = grant;

    always_comb begin
      pick = '0;
      for (int i = 0; i < GROUP_PORTS; i++) begin
        if (grant[i]) begin
          pick = pick | entry_t'{
              port: PORT_BITS'(g * GROUP_PORTS + i),
              code: q_head[g*GROUP_PORTS+i].code,
              vc: q_head[g*GROUP_PORTS+i].vc
          };
        end
      end
    end

    // group FIFO
    always_ff @(posedge clk) begin
      if (|grant) begin
        mem[wr_q] <= pick;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_q    <= 1'b0;
        rd_q    <= 1'b0;
        count_q <= '0;
      end else begin
        wr_q    <= wr_q ^ (|grant);
        rd_q    <= rd_q ^ g_pop[g];
        count_q <= count_q + 2'(|grant) - 2'(g_pop[g]);
      end
    end

    assign g_head[g]  = mem[rd_q];
    assign g_valid[g] = (count_q != '0);

    // losses of the group's queues
    mr_csr_sum #(
        .N       (GROUP_PORTS),
        .IN_BITS (QLOST_BITS),
        .OUT_BITS(GLOST_BITS)
    ) u_lost_sum (
        .value(q_lost[g*GROUP_PORTS+:GROUP_PORTS]),
        .sum  (lost_sum)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        g_lost_q[g] <= '0;
      end else begin
        g_lost_q[g] <= lost_sum;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group pick
  // --------------------------------------------------------------------------
  logic   [NUM_GROUPS-1:0] f_grant;
  entry_t                  f_pick;
  logic                    lw_valid_q;
  entry_t                  lw_entry_q;

  mr_csr_rrarb #(
      .WIDTH(NUM_GROUPS)
  ) u_group_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (g_valid),
      .grant(f_grant)
  );

  assign g_pop = f_grant;

  always_comb begin
    f_pick = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (f_grant[g]) begin
        f_pick = f_pick | g_head[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= |f_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (|f_grant) begin
      lw_entry_q <= f_pick;
    end
  end

  // --------------------------------------------------------------------------
  // Log FIFO
  // --------------------------------------------------------------------------
  // The collection never waits for the log. An entry that meets a full log is
  // lost and counted, which keeps losses tied to the log being full.
  entry_t                    log_mem     [LOG_DEPTH];
  logic   [LOG_PTR_BITS-1:0] log_wr_q;
  logic   [LOG_PTR_BITS-1:0] log_rd_q;
  logic   [  COUNT_BITS-1:0] log_count_q;
  logic                      log_pop;
  logic                      log_push;
  logic                      log_drop;
  logic                      log_drop_q;

  assign log_pop  = pop && (log_count_q != '0);
  assign log_push = lw_valid_q && ((log_count_q != COUNT_BITS'(LOG_DEPTH)) || log_pop);
  assign log_drop = lw_valid_q && !log_push;

  always_ff @(posedge clk) begin
    if (log_push) begin
      log_mem[log_wr_q] <= lw_entry_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_wr_q    <= '0;
      log_rd_q    <= '0;
      log_count_q <= '0;
      log_drop_q  <= 1'b0;
    end else begin
      log_wr_q    <= log_wr_q + LOG_PTR_BITS'(log_push);
      log_rd_q    <= log_rd_q + LOG_PTR_BITS'(log_pop);
      log_count_q <= log_count_q + COUNT_BITS'(log_push) - COUNT_BITS'(log_pop);
      log_drop_q  <= log_drop;
    end
  end

  // --------------------------------------------------------------------------
  // Loss count
  // --------------------------------------------------------------------------
  logic [TLOST_BITS-1:0] group_lost;
  logic [TLOST_BITS-1:0] total_lost_q;
  logic [LOST_BITS:0] lost_sum;
  logic [LOST_BITS-1:0] lost_q;

  mr_csr_sum #(
      .N       (NUM_GROUPS),
      .IN_BITS (GLOST_BITS),
      .OUT_BITS(TLOST_BITS)
  ) u_total_sum (
      .value(g_lost_q),
      .sum  (group_lost)
  );

  assign lost_sum = {1'b0, lost_q} + (LOST_BITS + 1)'(total_lost_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_lost_q <= '0;
      lost_q       <= '0;
    end else begin
      total_lost_q <= group_lost + TLOST_BITS'(log_drop_q);
      lost_q       <= lost_sum[LOST_BITS] ? '1 : lost_sum[LOST_BITS-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  entry_t log_head;

  assign log_head   = log_mem[log_rd_q];
  assign count      = log_count_q;
  assign lost       = lost_q;
  assign lost_event = (total_lost_q != '0);

  always_comb begin
    head = '0;
    if (log_count_q != '0) begin
      head[31]    = 1'b1;
      head[27:24] = log_head.code;
      head[21:16] = log_head.port;
      head[10:8]  = log_head.vc;
    end
  end

endmodule
