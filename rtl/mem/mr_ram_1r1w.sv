// ============================================================================
// mr_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// ============================================================================

module mr_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Macro choice, least total area
  // --------------------------------------------------------------------------
  localparam int NUM_MACROS = 3;

  typedef enum int {
    RF_128X64 = 0,
    RF_64X64  = 1,
    RF_32X46  = 2
  } mr_macro_e;

  function automatic int macro_depth(int kind);
    case (kind)
      RF_128X64: return 128;
      RF_64X64:  return 64;
      default:   return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      RF_128X64: return 64;
      RF_64X64:  return 64;
      default:   return 46;
    endcase
  endfunction

  // area in tenths of a square micron, from the macros' Liberty files
  function automatic int macro_area(int kind);
    case (kind)
      RF_128X64: return 2752;
      RF_64X64:  return 2293;
      default:   return 824;
    endcase
  endfunction

  function automatic int tiled_area(int kind);
    int rows;
    int cols;
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return rows * cols * macro_area(kind);
  endfunction

  function automatic int best_macro();
    int best;
    best = RF_128X64;
    for (int kind = 1; kind < NUM_MACROS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // The flow refuses an inferred memory above FLOP_MAX_BITS, so the synthesis
  // build (MR_RAM_MACROS) tiles a larger array from the platform's 1R1W
  // register file macros. Simulation and elaboration keep the behavioral
  // model. SYNTHESIS is not used, because Yosys defines it for every read.
`ifdef MR_RAM_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops

    // ------------------------------------------------------------------------
    // Behavioral model
    // ------------------------------------------------------------------------
    // A read of the address written in the same cycle returns undefined data
    // on the macros, so callers never do it.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

  // The macros are known only to the synthesis build.
`ifdef MR_RAM_MACROS
  if (USE_MACROS) begin : g_macros

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    localparam int KIND = best_macro();
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_BITS = ROW_BITS + MACRO_ADDR_BITS;
    localparam int PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [ FULL_ADDR_BITS-1:0] wr_full;
    logic [ FULL_ADDR_BITS-1:0] rd_full;
    logic [       ROW_BITS-1:0] wr_row;
    logic [       ROW_BITS-1:0] rd_row;
    logic [       ROW_BITS-1:0] rd_row_q;
    logic [MACRO_ADDR_BITS-1:0] wr_word;
    logic [MACRO_ADDR_BITS-1:0] rd_word;
    logic [      PAD_WIDTH-1:0] wr_pad;
    logic [      PAD_WIDTH-1:0] rd_pad   [ROWS];

    assign wr_full = FULL_ADDR_BITS'(wr_addr);
    assign rd_full = FULL_ADDR_BITS'(rd_addr);
    assign wr_row  = wr_full[FULL_ADDR_BITS-1-:ROW_BITS];
    assign rd_row  = rd_full[FULL_ADDR_BITS-1-:ROW_BITS];
    assign wr_word = wr_full[MACRO_ADDR_BITS-1:0];
    assign rd_word = rd_full[MACRO_ADDR_BITS-1:0];
    assign wr_pad  = PAD_WIDTH'(wr_data);

    // read row select
    // It follows the read enable, so rd_data holds between reads as the
    // macros' outputs do.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = WIDTH'(rd_pad[rd_row_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_BITS'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_BITS'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == RF_128X64) begin : g_rf
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rd_pad[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RF_64X64) begin : g_rf
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rd_pad[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_rf
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rdata_out(rd_pad[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end
`endif

endmodule
