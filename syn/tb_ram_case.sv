// ============================================================================
// tb_ram_case.sv : random traffic on one RAM wrapper shape
// ============================================================================

module tb_ram_case #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output int   errors,
    output bit   done
);

  localparam int CYCLES = 20000;

  logic                 wr_en;
  logic [ADDR_BITS-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;
  logic                 rd_en;
  logic [ADDR_BITS-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;
  logic [    WIDTH-1:0] model    [DEPTH];
  logic [    WIDTH-1:0] expected;
  bit                   known;
  int                   cycle;

  mr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, 32'($urandom)});
    end
    return word;
  endfunction

  // fill every word, then mix reads and writes
  // A read never hits the address written in the same cycle, as callers
  // never do it.
  initial begin
    done   = 1'b0;
    errors = 0;
    known  = 1'b0;
    wr_en  = 1'b0;
    rd_en  = 1'b0;
    for (cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_BITS'(cycle);
        rd_en   = 1'b0;
      end else begin
        wr_en   = ($urandom_range(0, 1) == 1);
        wr_addr = ADDR_BITS'($urandom_range(0, DEPTH - 1));
        rd_en   = ($urandom_range(0, 2) != 0);
        rd_addr = ADDR_BITS'($urandom_range(0, DEPTH - 1));
        if (wr_en && rd_addr == wr_addr) begin
          rd_addr = ADDR_BITS'((int'(rd_addr) + 1) % DEPTH);
        end
      end
      wr_data = random_word();
      @(posedge clk);
      if (rd_en) begin
        expected = model[rd_addr];
        known = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
      #0.5;
      if (known && rd_data !== expected) begin
        if (errors < 10) begin
          $display("FAIL  %0d x %0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rd_data,
                   expected);
        end
        errors++;
      end
    end
    done = 1'b1;
  end

endmodule
