// ============================================================================
// mr_ibuf_window_fit.sv : row buffer room fit of every window entry
// ============================================================================

module mr_ibuf_window_fit
  import mr_pkg::*;
#(
    localparam int NUM_ENTRIES = NUM_VCS * WINDOW_K,
    localparam int NUM_BUFS    = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS    = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // entry fields
    input logic [NUM_ENTRIES-1:0][BUF_BITS-1:0] entry_buf,
    input logic [NUM_ENTRIES-1:0][LEN_BITS-1:0] entry_length,

    // room returned by the tiles of the row
    input logic [NUM_CLASSES-1:0] room_ret[TILE_DIM],

    // unused room of a packet that ended short
    input logic                  refund_valid,
    input logic [  BUF_BITS-1:0] refund_buf,
    input logic [FLITS_BITS-1:0] refund_flits,

    // packet taken by the read engine
    input logic                take_valid,
    input logic [BUF_BITS-1:0] take_buf,
    input logic [LEN_BITS-1:0] take_length,

    // reservation landing in this cycle
    output logic                busy_valid,
    output logic [BUF_BITS-1:0] busy_buf,

    output logic [NUM_ENTRIES-1:0] room_fit,
    output logic [NUM_ENTRIES-1:0] room_fit_next
);

  // room > length, that is room >= length + 1 flits, from the lowest bit up
  function automatic logic fits(input logic [ROOM_BITS-1:0] room,
                                input logic [LEN_BITS-1:0] length);
    logic [ROOM_BITS-1:0] limit;
    logic                 result;
    limit  = ROOM_BITS'(length);
    result = 1'b0;
    for (int i = 0; i < ROOM_BITS; i++) begin
      result = limit[i] ? (room[i] & result) : (room[i] | result);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Room counters
  // --------------------------------------------------------------------------
  logic [ROOM_BITS-1:0] room_next[NUM_BUFS];

  mr_ibuf_room u_room (
      .clk         (clk),
      .rst_n       (rst_n),
      .room_ret    (room_ret),
      .refund_valid(refund_valid),
      .refund_buf  (refund_buf),
      .refund_flits(refund_flits),
      .take_valid  (take_valid),
      .take_buf    (take_buf),
      .take_length (take_length),
      .busy_valid  (busy_valid),
      .busy_buf    (busy_buf),
      .room_next   (room_next)
  );

  // --------------------------------------------------------------------------
  // Fit of every entry
  // --------------------------------------------------------------------------
  // room_fit_q lags the counters by a cycle. The fast start, its only user,
  // passes over the buffer whose reservation lands in its cycle, so it never
  // trusts a counter that is about to drop.
  logic [NUM_ENTRIES-1:0] room_fit_q;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      room_fit_next[e] = fits(room_next[entry_buf[e]], entry_length[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_fit_q <= '0;
    end else begin
      room_fit_q <= room_fit_next;
    end
  end

  assign room_fit = room_fit_q;

endmodule
