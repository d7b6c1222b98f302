// ============================================================================
// mr_csr_adapt.sv : adaptive routing and congestion registers
// ============================================================================

module mr_csr_adapt
  import mr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // global page access, offsets within the page
    input  logic        wr_valid,
    input  logic [11:0] wr_offset,
    input  logic [31:0] wr_data,
    input  logic [11:0] rd_offset,
    output logic        wr_hit,
    output logic        rd_hit,
    output logic [31:0] rd_word,

    // register values
    output logic       [   BIAS_BITS-1:0] adapt_bias,
    output logic       [   BIAS_BITS-1:0] adapt_hyst,
    output logic       [   LFSR_BITS-1:0] lfsr_seed,
    output logic                          lfsr_load,
    output logic       [TIMEOUT_BITS-1:0] reroute_timeout,
    output mr_weight_t                    metric_weight,
    output logic       [ CREDIT_BITS-1:0] credit_ref,
    output logic       [TIMEOUT_BITS-1:0] cong_interval,
    output logic                          cong_use_sel,
    output logic       [   NUM_PORTS-1:0] cong_sel
);

  // --------------------------------------------------------------------------
  // Offsets and reset values
  // --------------------------------------------------------------------------
  localparam logic [11:0] REG_ADAPT_BIAS = 12'h050;
  localparam logic [11:0] REG_ADAPT_HYST = 12'h054;
  localparam logic [11:0] REG_LFSR_SEED = 12'h058;
  localparam logic [11:0] REG_REROUTE_TIMEOUT = 12'h05C;
  localparam logic [11:0] REG_METRIC_WEIGHT = 12'h060;
  localparam logic [11:0] REG_CREDIT_REF = 12'h064;
  localparam logic [11:0] REG_CONG_CTRL = 12'h068;
  localparam logic [11:0] REG_CONG_SEL_LO = 12'h070;
  localparam logic [11:0] REG_CONG_SEL_HI = 12'h074;

  localparam logic [BIAS_BITS-1:0] BIAS_RST = 10'h020;
  localparam logic [BIAS_BITS-1:0] HYST_RST = 10'h008;
  localparam logic [LFSR_BITS-1:0] SEED_RST = 16'h0001;
  localparam logic [TIMEOUT_BITS-1:0] REROUTE_RST = 16'h0040;
  localparam mr_weight_t WEIGHT_RST = '{
      remote: 3'd0,
      missing: 3'd1,
      waiting: 3'd0,
      unsent: 3'd0
  };
  localparam logic [CREDIT_BITS-1:0] CREDIT_REF_RST = 10'h200;
  localparam logic [TIMEOUT_BITS-1:0] INTERVAL_RST = 16'h0040;
  localparam int SEL_WORD_PORTS = 32;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  function automatic logic mapped(input logic [11:0] offset);
    case (offset)
      REG_ADAPT_BIAS, REG_ADAPT_HYST, REG_LFSR_SEED, REG_REROUTE_TIMEOUT, REG_METRIC_WEIGHT,
          REG_CREDIT_REF, REG_CONG_CTRL, REG_CONG_SEL_LO, REG_CONG_SEL_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign wr_hit = mapped(wr_offset);
  assign rd_hit = mapped(rd_offset);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adapt_bias      <= BIAS_RST;
      adapt_hyst      <= HYST_RST;
      lfsr_seed       <= SEED_RST;
      lfsr_load       <= 1'b1;
      reroute_timeout <= REROUTE_RST;
      metric_weight   <= WEIGHT_RST;
      credit_ref      <= CREDIT_REF_RST;
      cong_interval   <= INTERVAL_RST;
      cong_use_sel    <= 1'b0;
      cong_sel        <= '0;
    end else begin
      lfsr_load <= 1'b0;
      if (wr_valid) begin
        case (wr_offset)
          REG_ADAPT_BIAS: adapt_bias <= wr_data[BIAS_BITS-1:0];
          REG_ADAPT_HYST: adapt_hyst <= wr_data[BIAS_BITS-1:0];
          REG_LFSR_SEED: begin
            lfsr_seed <= wr_data[LFSR_BITS-1:0];
            lfsr_load <= 1'b1;
          end
          REG_REROUTE_TIMEOUT: reroute_timeout <= wr_data[TIMEOUT_BITS-1:0];
          REG_METRIC_WEIGHT: begin
            metric_weight.unsent  <= wr_data[2:0];
            metric_weight.waiting <= wr_data[6:4];
            metric_weight.missing <= wr_data[10:8];
            metric_weight.remote  <= wr_data[14:12];
          end
          REG_CREDIT_REF: credit_ref <= wr_data[CREDIT_BITS-1:0];
          REG_CONG_CTRL: begin
            cong_interval <= wr_data[TIMEOUT_BITS-1:0];
            cong_use_sel  <= wr_data[16];
          end
          REG_CONG_SEL_LO: begin
            for (int n = 0; n < NUM_PORTS && n < SEL_WORD_PORTS; n++) begin
              cong_sel[n] <= wr_data[n];
            end
          end
          REG_CONG_SEL_HI: begin
            for (int n = SEL_WORD_PORTS; n < NUM_PORTS; n++) begin
              cong_sel[n] <= wr_data[n-SEL_WORD_PORTS];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read words
  // --------------------------------------------------------------------------
  logic [1:0][31:0] sel_word;

  always_comb begin
    sel_word = '0;
    for (int n = 0; n < NUM_PORTS; n++) begin
      sel_word[n/SEL_WORD_PORTS][n%SEL_WORD_PORTS] = cong_sel[n];
    end
  end

  always_comb begin
    case (rd_offset)
      REG_ADAPT_BIAS:      rd_word = 32'(adapt_bias);
      REG_ADAPT_HYST:      rd_word = 32'(adapt_hyst);
      REG_LFSR_SEED:       rd_word = 32'(lfsr_seed);
      REG_REROUTE_TIMEOUT: rd_word = 32'(reroute_timeout);
      REG_METRIC_WEIGHT: begin
        rd_word = {
          17'b0,
          metric_weight.remote,
          1'b0,
          metric_weight.missing,
          1'b0,
          metric_weight.waiting,
          1'b0,
          metric_weight.unsent
        };
      end
      REG_CREDIT_REF:      rd_word = 32'(credit_ref);
      REG_CONG_CTRL:       rd_word = {15'b0, cong_use_sel, cong_interval};
      REG_CONG_SEL_LO:     rd_word = sel_word[0];
      REG_CONG_SEL_HI:     rd_word = sel_word[1];
      default:             rd_word = '0;
    endcase
  end

endmodule
