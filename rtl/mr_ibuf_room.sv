// ============================================================================
// mr_ibuf_room.sv : row buffer room counters of one input
// ============================================================================

module mr_ibuf_room
  import mr_pkg::*;
#(
    localparam int NUM_BUFS = NUM_CLASSES * TILE_DIM,
    localparam int BUF_BITS = 1 + TILE_BITS
) (
    input logic clk,
    input logic rst_n,

    // room returned by the tiles of the row
    input logic [NUM_CLASSES-1:0] room_ret[TILE_DIM],

    // unused room of a packet that ended short
    input logic                  refund_valid,
    input logic [  BUF_BITS-1:0] refund_buf,
    input logic [FLITS_BITS-1:0] refund_flits,

    // packet chosen for the row bus
    input logic                take_valid,
    input logic [BUF_BITS-1:0] take_buf,
    input logic [LEN_BITS-1:0] take_length,

    // reservation landing in this cycle
    output logic                busy_valid,
    output logic [BUF_BITS-1:0] busy_buf,

    output logic [ROOM_BITS-1:0] room_next[NUM_BUFS]
);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // A reservation lands one cycle after the choice. Adding the inverted
  // length takes length + 1 off.
  logic [ROOM_BITS-1:0] room_q       [NUM_BUFS];
  logic                 sub_valid_q;
  logic [ BUF_BITS-1:0] sub_buf_q;
  logic [ LEN_BITS-1:0] sub_length_q;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      room_next[b] = room_q[b] + ROOM_BITS'(room_ret[b%TILE_DIM][b/TILE_DIM]);
      if (refund_valid && (refund_buf == BUF_BITS'(b))) begin
        room_next[b] = room_next[b] + ROOM_BITS'(refund_flits);
      end
      if (sub_valid_q && (sub_buf_q == BUF_BITS'(b))) begin
        room_next[b] = room_next[b] + ~ROOM_BITS'(sub_length_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        room_q[b] <= ROOM_BITS'(ROW_BUF_FLITS);
      end
      sub_valid_q  <= 1'b0;
      sub_buf_q    <= '0;
      sub_length_q <= '0;
    end else begin
      room_q       <= room_next;
      sub_valid_q  <= take_valid;
      sub_buf_q    <= take_buf;
      sub_length_q <= take_length;
    end
  end

  assign busy_valid = sub_valid_q;
  assign busy_buf   = sub_buf_q;

endmodule
