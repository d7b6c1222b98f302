// ============================================================================
// tile_switch_prf.sv : proof harness for the tile switch wait bound
// ============================================================================

module tile_switch_prf
  import mr_pkg::*;
#(
    localparam int NUM_BUFS = TILE_DIM * NUM_CLASSES,
    localparam int BOUND    = NUM_BUFS - 1,
    localparam int BUF_BITS = $clog2(NUM_BUFS),
    localparam int ROOM_W   = 5,
    localparam int COUNT_W  = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [TILE_BITS-1:0]                  col_id,
    input logic         [ TILE_DIM-1:0]                  flit_valid,
    input mr_fab_flit_t [ TILE_DIM-1:0]                  flit,
    input logic         [ TILE_DIM-1:0][  TILE_BITS-1:0] flit_col,
    input logic         [ TILE_DIM-1:0][NUM_CLASSES-1:0] col_room_ret,
    input logic         [TILE_BITS-1:0]                  watch_out,
    input logic         [ BUF_BITS-1:0]                  watch_buf
);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  logic                           flit_valid_in[TILE_DIM];
  mr_fab_flit_t                   flit_in      [TILE_DIM];
  logic         [  TILE_BITS-1:0] flit_col_in  [TILE_DIM];
  logic         [NUM_CLASSES-1:0] col_room_in  [TILE_DIM];
  logic         [NUM_CLASSES-1:0] room_ret     [TILE_DIM];
  logic                           cflit_valid  [TILE_DIM];
  mr_fab_flit_t                   cflit        [TILE_DIM];

  for (genvar k = 0; k < TILE_DIM; k++) begin : g_port
    assign flit_valid_in[k] = flit_valid[k];
    assign flit_in[k]       = flit[k];
    assign flit_col_in[k]   = flit_col[k];
    assign col_room_in[k]   = col_room_ret[k];
  end

  mr_tile_switch dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_id      (col_id),
      .flit_valid  (flit_valid_in),
      .flit        (flit_in),
      .flit_col    (flit_col_in),
      .room_ret    (room_ret),
      .cflit_valid (cflit_valid),
      .cflit       (cflit),
      .col_room_ret(col_room_in)
  );

  // --------------------------------------------------------------------------
  // Reset and constants
  // --------------------------------------------------------------------------
  logic                 init_q = 1'b1;
  logic [TILE_BITS-1:0] col_id_q;
  logic [TILE_BITS-1:0] watch_out_q;
  logic [ BUF_BITS-1:0] watch_buf_q;

  always_ff @(posedge clk) begin
    init_q      <= 1'b0;
    col_id_q    <= col_id;
    watch_out_q <= watch_out;
    watch_buf_q <= watch_buf;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (col_id == col_id_q);
      assume (watch_out == watch_out_q);
      assume (watch_buf == watch_buf_q);
    end
  end

  // --------------------------------------------------------------------------
  // Row bus: packets and row buffer room
  // --------------------------------------------------------------------------
  // Each input sends whole packets to this tile one at a time, at most
  // length + 1 flits, and a head only when the row buffer of its class has
  // room for all of them.
  for (genvar i = 0; i < TILE_DIM; i++) begin : g_row
    logic                               here;
    logic                               cls;
    logic                               open_q;
    logic                               cls_q;
    logic [ FLITS_BITS-1:0]             need_q;
    logic [ FLITS_BITS-1:0]             sent_q;
    logic [ FLITS_BITS-1:0]             need;
    logic [ FLITS_BITS-1:0]             sent;
    logic [NUM_CLASSES-1:0][ROOM_W-1:0] room_q;

    assign here = flit_valid[i] && (flit_col[i] == col_id);
    assign cls  = flit[i].vc[VC_BITS-1];
    assign need = flit[i].head ? FLITS_BITS'(flit[i].length) + FLITS_BITS'(1) : need_q;
    assign sent = flit[i].head ? FLITS_BITS'(1) : sent_q + FLITS_BITS'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        cls_q  <= 1'b0;
        need_q <= '0;
        sent_q <= '0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          room_q[c] <= ROOM_W'(ROW_BUF_FLITS);
        end
      end else begin
        if (here) begin
          open_q <= !flit[i].tail;
          cls_q  <= cls;
          need_q <= need;
          sent_q <= sent;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          room_q[c] <= room_q[c] + ROOM_W'(room_ret[i][c])
              - ((here && flit[i].head && (cls == 1'(c))) ? ROOM_W'(need) : '0)
              + ((here && flit[i].tail && (cls == 1'(c))) ? ROOM_W'(need - sent) : '0);
        end
      end
    end

    always_comb begin
      if (rst_n && here) begin
        assume (flit[i].head == !open_q);
        assume (sent <= need);
        assume ((sent != need) || flit[i].tail);
        if (flit[i].head) begin
          assume (32'(flit[i].length) < MAX_PKT_FLITS);
          assume (32'(flit[i].lout) < TILE_DIM);
          assume (room_q[cls] >= ROOM_W'(need));
        end else begin
          assume (cls == cls_q);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column buffers: room returns
  // --------------------------------------------------------------------------
  // A flit is returned only after it has arrived on the column channel.
  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_col
    logic [NUM_CLASSES-1:0][ROOM_W-1:0] held_q;
    logic                               cls;

    assign cls = cflit[lo].vc[VC_BITS-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          held_q[c] <= held_q[c] + ROOM_W'(cflit_valid[lo] && (cls == 1'(c)))
              - ROOM_W'(col_room_ret[lo][c]);
        end
      end
    end

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (held_q[c] == '0) begin
          assume (!col_room_ret[lo][c]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watched head
  // --------------------------------------------------------------------------
  // A head is eligible for its output when the column buffer of its class
  // has room for the whole packet.
  logic [TILE_DIM-1:0][NUM_BUFS-1:0] elig;
  logic [TILE_DIM-1:0][NUM_BUFS-1:0] start;

  for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_tap
    for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
      assign elig[lo][b] = dut.buf_ready[b] && dut.buf_is_head[b] &&
          (dut.buf_lout[b] == TILE_BITS'(lo)) &&
          (dut.out_room[lo][b%NUM_CLASSES] > ROOM_BITS'(dut.buf_length[b]));
    end

    assign start[lo] = dut.g_out[lo].start;
  end

  logic [NUM_BUFS-1:0] watch_mask;
  logic                counting;
  logic                served;
  logic                passed;

  assign watch_mask = NUM_BUFS'(1) << watch_buf;
  assign counting   = ((elig[watch_out] & watch_mask) != '0) && (dut.buf_age[watch_buf] == AGE_MAX);
  assign served     = (start[watch_out] & watch_mask) != '0;
  assign passed     = (start[watch_out] & ~watch_mask) != '0;

  // --------------------------------------------------------------------------
  // Wait bound
  // --------------------------------------------------------------------------
  // others_q counts the packets of other row buffers that started on the
  // watched output since the watched head became eligible with a saturated
  // age.
  logic [COUNT_W-1:0] others_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !counting || served) begin
      others_q <= '0;
    end else if (passed && (others_q != '1)) begin
      others_q <= others_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && counting) begin
      assert (others_q <= COUNT_W'(BOUND));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (counting && served && (others_q == COUNT_W'(BOUND)));
    end
  end

endmodule
