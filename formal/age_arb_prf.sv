// ============================================================================
// age_arb_prf.sv : proof harness for the oldest-first arbiter
// ============================================================================

module age_arb_prf #(
    parameter int N         = 4,
    parameter int AGE_W     = 3,
    parameter bit SPEC_AGES = 1'b0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [        N-1:0]            req,
    input logic [        N-1:0][AGE_W-1:0] age,
    input logic                            update,
    input logic [$clog2(N)-1:0]            watch
);

  localparam logic [AGE_W-1:0] AGE_TOP = '1;
  localparam int COUNT_W = $clog2(N) + 2;
  localparam int BOUND = SPEC_AGES ? 2 * (N - 1) : N - 1;

  logic [N-1:0] gnt;
  logic         taken;

  mr_age_arb #(
      .N    (N),
      .AGE_W(AGE_W)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .age   (age),
      .update(update),
      .served(gnt),
      .gnt   (gnt)
  );

  assign taken = update && (gnt != '0);

  // --------------------------------------------------------------------------
  // Reset and previous cycle
  // --------------------------------------------------------------------------
  logic                    init_q = 1'b1;
  logic [N-1:0]            waited_q;
  logic [N-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk) begin
    init_q   <= 1'b0;
    age_q    <= age;
    waited_q <= req & ~(taken ? gnt : '0);
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // --------------------------------------------------------------------------
  // Environment: saturating ages
  // --------------------------------------------------------------------------
  // A requester that waited keeps requesting and a saturated age stays
  // saturated. With SPEC_AGES every request starts at zero and counts up by
  // one per cycle while it waits, as the request slots do.
  always_comb begin
    if (rst_n && !init_q) begin
      for (int i = 0; i < N; i++) begin
        if (waited_q[i] && req[i] && (age_q[i] == AGE_TOP)) begin
          assume (age[i] == AGE_TOP);
        end
        if (SPEC_AGES) begin
          if (req[i] && !waited_q[i]) begin
            assume (age[i] == '0);
          end
          if (req[i] && waited_q[i] && (age_q[i] != AGE_TOP)) begin
            assume (age[i] == age_q[i] + 1'b1);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant shape and order
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req) == '0);
      assert ((req == '0) || (gnt != '0));
      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < N; j++) begin
          if (gnt[i] && req[j]) begin
            assert (age[i] >= age[j]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bounded wait of the watched requester
  // --------------------------------------------------------------------------
  // others_q counts grants to other requesters since the watched one started
  // to wait, or since its age saturated without SPEC_AGES. From the start of
  // the wait the bound doubles, because a requester served once can reach the
  // saturated age again and then win the tie on the pointer.
  logic               waiting_q;
  logic [COUNT_W-1:0] others_q;
  logic               counting;

  assign counting = req[watch] && (SPEC_AGES || (age[watch] == AGE_TOP));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      others_q  <= '0;
    end else if (!counting || (taken && gnt[watch])) begin
      waiting_q <= 1'b0;
      others_q  <= '0;
    end else begin
      waiting_q <= 1'b1;
      if (taken && (others_q != '1)) begin
        others_q <= others_q + 1'b1;
      end
    end
  end

  logic [$clog2(N)-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch == watch_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (others_q <= COUNT_W'(BOUND));
      cover (waiting_q && (others_q == COUNT_W'(SPEC_AGES ? N : N - 1)) && taken && gnt[watch]);
    end
  end

endmodule
