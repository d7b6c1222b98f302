// ============================================================================
// tb_vcsel.sv : output level and rank table of mr_vcsel
// ============================================================================

module tb_vcsel;
  import mr_pkg::*;

  localparam int NUM_ROLES = 4;
  localparam int NUM_PHASES = 4;

  // phases
  localparam int PH_SOURCE = 0;
  localparam int PH_INTER = 1;
  localparam int PH_DEST = 2;
  localparam int PH_EJECT = 3;

  // roles
  localparam int RL_ENDPOINT = 0;
  localparam int RL_LOCAL = 1;
  localparam int RL_GLOBAL = 2;
  localparam int RL_OFF = 3;

  logic clk;
  logic rst_n;
  logic [PORT_IDX_BITS-1:0] port_id;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mr_rtsel_if sel ();
  mr_rtres_if rtres ();
  mr_cfg_if cfg ();

  mr_vcsel dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .port_id(port_id),
      .sel    (sel),
      .rtres  (rtres),
      .cfg    (cfg)
  );

  int checks = 0;
  int errors = 0;
  int cover_drop[3];

  // --------------------------------------------------------------------------
  // Expected result
  // --------------------------------------------------------------------------
  // Input rank: 0 on an endpoint input, 1, 2, 4, 6 for levels 0 to 3 on a
  // local input, 3 and 5 for levels 0 and 1 on a global input.
  function automatic int input_rank(int role, int level);
    case (role)
      RL_ENDPOINT: return 0;
      RL_LOCAL: begin
        case (level)
          0: return 1;
          1: return 2;
          2: return 4;
          default: return 6;
        endcase
      end
      default: return (level == 0) ? 3 : 5;
    endcase
  endfunction

  // Output level and rank, or -1 for a combination that is unroutable.
  function automatic void output_level(input int role, input int phase, input bit revised,
                                       output int level, output int rank);
    level = -1;
    rank  = -1;
    if (role == RL_ENDPOINT && phase == PH_EJECT) begin
      level = 0;
      rank  = 7;
    end else if (role == RL_LOCAL && phase == PH_SOURCE) begin
      level = revised ? 1 : 0;
      rank  = revised ? 2 : 1;
    end else if (role == RL_GLOBAL && phase == PH_SOURCE) begin
      level = 0;
      rank  = 3;
    end else if (role == RL_LOCAL && phase == PH_INTER) begin
      level = 2;
      rank  = 4;
    end else if (role == RL_GLOBAL && phase == PH_INTER) begin
      level = 1;
      rank  = 5;
    end else if (role == RL_LOCAL && phase == PH_DEST) begin
      level = 3;
      rank  = 6;
    end
  endfunction

  // --------------------------------------------------------------------------
  // One head
  // --------------------------------------------------------------------------
  task automatic route_one(int in_role, int in_level, int out_role, int phase, bit revised,
                           bit cls, bit routable);
    int       out_port;
    int       level;
    int       rank;
    mr_drop_e want;

    out_port = (int'(port_id) + 1) % NUM_PORTS;
    cfg.roles = '0;
    cfg.roles[port_id] = 2'(in_role);
    cfg.roles[out_port] = 2'(out_role);

    sel.valid           = 1'b1;
    sel.in_vc           = {cls, 2'(in_level)};
    sel.cls             = cls;
    sel.nonminimal      = 1'b0;
    sel.inter_group     = '0;
    sel.revised         = revised;
    sel.eject           = (phase == PH_EJECT);
    sel.dest            = (phase == PH_DEST);
    sel.inter           = (phase == PH_INTER);
    sel.routable        = routable;
    sel.port            = PORT_BITS'(out_port);
    sel.valiant         = 1'b0;
    sel.first_hop       = 1'b0;
    sel.has_alt         = 1'b0;
    sel.alt_port        = '0;
    sel.alt_inter_group = '0;
    sel.roles           = cfg.roles;
    @(negedge clk);
    sel.valid = 1'b0;

    output_level(out_role, phase, revised, level, rank);
    if (!routable || level < 0) begin
      want = DROP_UNROUTABLE;
    end else if (rank <= input_rank(in_role, in_level)) begin
      want = DROP_NO_LEVEL;
    end else begin
      want = DROP_NONE;
    end

    checks++;
    if (!rtres.valid) begin
      errors++;
      $display("ERROR no result for input role %0d level %0d", in_role, in_level);
    end else if (rtres.route.drop != want
                 || (want == DROP_NONE && rtres.route.out_vc != {cls, 2'(level)})) begin
      errors++;
      $display(
          "ERROR input role %0d level %0d, output role %0d phase %0d revised %0b routable %0b: drop %0d vc %0d, expected drop %0d vc %0d",
          in_role, in_level, out_role, phase, revised, routable, rtres.route.drop,
          rtres.route.out_vc, want, {cls, 2'(level)});
    end
    cover_drop[int'(want)]++;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    port_id   = '0;
    sel.valid = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Intake refuses levels 2 and 3 on a global input and every head on an
    // off input, so those inputs are left out.
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_id = PORT_IDX_BITS'(p);
      for (int in_role = RL_ENDPOINT; in_role <= RL_GLOBAL; in_role++) begin
        for (int in_level = 0; in_level < 4; in_level++) begin
          if (in_role == RL_GLOBAL && in_level > 1) continue;
          for (int out_role = 0; out_role < NUM_ROLES; out_role++) begin
            for (int phase = 0; phase < NUM_PHASES; phase++) begin
              for (int k = 0; k < 4; k++) begin
                route_one(in_role, in_level, out_role, phase, k[0], k[1], 1'b1);
              end
              route_one(in_role, in_level, out_role, phase, 1'b0, 1'b0, 1'b0);
            end
          end
        end
      end
    end

    $display("tb_vcsel: %0d checks, %0d none, %0d unroutable, %0d no level, %0d errors", checks,
             cover_drop[int'(DROP_NONE)], cover_drop[int'(DROP_UNROUTABLE)],
             cover_drop[int'(DROP_NO_LEVEL)], errors);
    if (errors != 0) $fatal(1, "tb_vcsel FAILED");
    $display("PASS tb_vcsel");
    $finish;
  end

endmodule
