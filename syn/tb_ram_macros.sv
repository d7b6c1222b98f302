// ============================================================================
// tb_ram_macros.sv : RAM wrapper on macros against a reference array
// ============================================================================

module tb_ram_macros;

  logic clk;
  int   errors[5];
  bit   done  [5];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // one shape per macro choice, plus uneven depth and a shallow wide array
  tb_ram_case #(
      .DEPTH(512),
      .WIDTH(256)
  ) u_flits (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  tb_ram_case #(
      .DEPTH(1024),
      .WIDTH(18)
  ) u_groups (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  tb_ram_case #(
      .DEPTH(512),
      .WIDTH(9)
  ) u_links (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  tb_ram_case #(
      .DEPTH(100),
      .WIDTH(45)
  ) u_uneven (
      .clk   (clk),
      .errors(errors[3]),
      .done  (done[3])
  );

  tb_ram_case #(
      .DEPTH(16),
      .WIDTH(300)
  ) u_wide (
      .clk   (clk),
      .errors(errors[4]),
      .done  (done[4])
  );

  always @(posedge clk) begin
    if (done.and()) begin
      if (errors.sum() == 0) begin
        $display("PASS  RAM wrapper on macros, 5 shapes");
      end else begin
        $display("FAIL  RAM wrapper on macros, %0d mismatches", errors.sum());
      end
      $finish;
    end
  end

endmodule
