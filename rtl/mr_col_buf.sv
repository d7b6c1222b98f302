// ============================================================================
// mr_col_buf.sv : column buffer FIFO with head age
// ============================================================================

module mr_col_buf
  import mr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        wr_valid,
    input  mr_fab_flit_t                wr_flit,
    input  logic                        rd_pop,
    output logic                        front_valid,
    output mr_fab_flit_t                front,
    output logic         [AGE_BITS-1:0] front_age
);

  localparam int PTR_BITS = $clog2(COL_BUF_FLITS);
  localparam int COUNT_BITS = $clog2(COL_BUF_FLITS + 1);
  localparam logic [PTR_BITS-1:0] LAST_PTR = PTR_BITS'(COL_BUF_FLITS - 1);

  // --------------------------------------------------------------------------
  // Storage and pointers
  // --------------------------------------------------------------------------
  mr_fab_flit_t                  mem      [COL_BUF_FLITS];
  logic         [  PTR_BITS-1:0] wr_ptr_q;
  logic         [  PTR_BITS-1:0] rd_ptr_q;
  logic         [  PTR_BITS-1:0] rd_next;
  logic         [COUNT_BITS-1:0] count_q;
  logic         [  AGE_BITS-1:0] age_q;

  assign rd_next     = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
  assign front_valid = (count_q != '0);
  assign front       = mem[rd_ptr_q];
  assign front_age   = age_q;

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      mem[wr_ptr_q] <= wr_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (wr_valid) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_pop) begin
        rd_ptr_q <= rd_next;
      end
      count_q <= count_q + COUNT_BITS'(wr_valid) - COUNT_BITS'(rd_pop);
    end
  end

  // --------------------------------------------------------------------------
  // Head age
  // --------------------------------------------------------------------------
  // The age of the front flit is kept in a register so that the output
  // arbiter compares flops. It loads the flit's own age when a new flit
  // reaches the front and counts on, saturating, while it stays there.
  logic                front_changes;
  logic [AGE_BITS-1:0] front_next_age;

  assign front_changes = rd_pop | (!front_valid & wr_valid);

  always_comb begin
    if (rd_pop && (count_q > COUNT_BITS'(1))) begin
      front_next_age = mem[rd_next].age;
    end else begin
      front_next_age = wr_flit.age;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (front_changes) begin
      age_q <= front_next_age;
    end else if (age_q != AGE_MAX) begin
      age_q <= age_q + 1'b1;
    end
  end

endmodule
