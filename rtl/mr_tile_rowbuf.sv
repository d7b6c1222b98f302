// ============================================================================
// mr_tile_rowbuf.sv : row buffer of one input and class
// ============================================================================

module mr_tile_rowbuf
  import mr_pkg::*;
#(
    localparam int COUNT_BITS = $clog2(ROW_BUF_FLITS + 1),
    localparam int PTR_BITS   = $clog2(ROW_BUF_FLITS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          write,
    input  mr_fab_flit_t                  write_flit,
    input  logic                          pop,
    output logic         [COUNT_BITS-1:0] count,
    output logic                          ready,
    output logic                          is_head,
    output logic         [ TILE_BITS-1:0] lout,
    output logic         [  LEN_BITS-1:0] length,
    output logic         [  AGE_BITS-1:0] age,
    output mr_fab_flit_t                  head_flit
);

  // --------------------------------------------------------------------------
  // Storage and pointers
  // --------------------------------------------------------------------------
  mr_fab_flit_t                  mem     [ROW_BUF_FLITS];
  logic         [  PTR_BITS-1:0] rd_q;
  logic         [  PTR_BITS-1:0] wr_q;
  logic         [COUNT_BITS-1:0] count_q;
  logic         [  PTR_BITS-1:0] rd_next;

  function automatic logic [PTR_BITS-1:0] ptr_inc(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(ROW_BUF_FLITS - 1)) ? '0 : ptr + PTR_BITS'(1);
  endfunction

  assign rd_next = ptr_inc(rd_q);

  always_ff @(posedge clk) begin
    if (write) begin
      mem[wr_q] <= write_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        rd_q <= rd_next;
      end
      if (write) begin
        wr_q <= ptr_inc(wr_q);
      end
      count_q <= count_q + COUNT_BITS'(write) - COUNT_BITS'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Head fields and age
  // --------------------------------------------------------------------------
  // The fields that the switch arbitrates on are kept in flops, loaded from
  // the entry that becomes the head. The age counts on while it waits.
  logic                 is_head_q;
  logic [TILE_BITS-1:0] lout_q;
  logic [ LEN_BITS-1:0] length_q;
  logic [ AGE_BITS-1:0] age_q;
  logic                 drained;
  logic                 next_is_head;
  logic [TILE_BITS-1:0] next_lout;
  logic [ LEN_BITS-1:0] next_length;
  logic [ AGE_BITS-1:0] next_age;

  assign drained      = (count_q == '0) || ((count_q == COUNT_BITS'(1)) && pop);
  assign next_is_head = drained ? write_flit.head : mem[rd_next].head;
  assign next_lout    = drained ? write_flit.lout : mem[rd_next].lout;
  assign next_length  = drained ? write_flit.length : mem[rd_next].length;
  assign next_age     = drained ? write_flit.age : mem[rd_next].age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_head_q <= 1'b0;
      lout_q    <= '0;
      length_q  <= '0;
      age_q     <= '0;
    end else if (drained || pop) begin
      is_head_q <= next_is_head;
      lout_q    <= next_lout;
      length_q  <= next_length;
      age_q     <= next_age;
    end else if (age_q != AGE_MAX) begin
      age_q <= age_q + AGE_BITS'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    head_flit = mem[rd_q];
    if (is_head_q) begin
      head_flit.age = age_q;
    end
  end

  assign count   = count_q;
  assign ready   = count_q != '0;
  assign is_head = is_head_q;
  assign lout    = lout_q;
  assign length  = length_q;
  assign age     = age_q;

endmodule
