// ============================================================================
// mr_rx_credit.sv : receive pool occupancy and credit return
// ============================================================================

module mr_rx_credit
  import mr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     port_up,
    input  logic                     port_up_next,
    input  logic [    SLOT_BITS-1:0] reserve,
    input  logic [  CREDIT_BITS-1:0] shared,
    input  logic                     take_valid,
    input  logic                     take_store,
    input  logic [      VC_BITS-1:0] take_vc,
    input  logic                     take_pool,
    input  logic                     free_valid,
    input  logic [      VC_BITS-1:0] free_vc,
    input  logic                     free_pool,
    output logic [        NUM_VCS:0] pool_full,
    output logic                     buf_full,
    output logic                     buffered,
    output logic                     msg_valid,
    output logic [      VC_BITS-1:0] msg_vc,
    output logic                     msg_pool,
    output logic [CR_COUNT_BITS-1:0] msg_count,
    input  logic                     msg_ready
);

  // Pools 0 to NUM_VCS-1 are the VC reserves and pool NUM_VCS is shared.
  localparam int NUM_POOLS = NUM_VCS + 1;
  localparam int POOL_BITS = $clog2(NUM_POOLS);
  localparam logic [CREDIT_BITS-1:0] MSG_MAX = CREDIT_BITS'((1 << CR_COUNT_BITS) - 1);

  function automatic logic [POOL_BITS-1:0] pool_index(input logic pool,
                                                      input logic [VC_BITS-1:0] vc);
    return pool ? POOL_BITS'(NUM_VCS) : POOL_BITS'(vc);
  endfunction

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // held is occupancy plus pending, the part of the allocation that the
  // sender can not use. A pool is full when held reaches the allocation.
  logic [CREDIT_BITS-1:0] allocation [NUM_POOLS];
  logic [CREDIT_BITS-1:0] occupancy_q[NUM_POOLS];
  logic [CREDIT_BITS-1:0] pending_q  [NUM_POOLS];
  logic [CREDIT_BITS-1:0] held_q     [NUM_POOLS];
  logic [CREDIT_BITS-1:0] total_q;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      allocation[p] = (p == NUM_VCS) ? shared : CREDIT_BITS'(reserve);
    end
  end

  // The advertisement is made in the second up cycle, when a PORT_CREDIT
  // write taken just before link-up has reached the allocation, so the
  // amounts sent and the pool checks use the same R and S. The sender holds
  // no credits before it, so every pool is full until then.
  logic advertised_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advertised_q <= 1'b0;
    end else begin
      advertised_q <= port_up && port_up_next;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_full[p] = !advertised_q || (held_q[p] >= allocation[p]);
    end
  end

  assign buf_full = (total_q >= CREDIT_BITS'(IBUF_FLITS));
  assign buffered = (total_q != '0);

  // --------------------------------------------------------------------------
  // Message pick
  // --------------------------------------------------------------------------
  logic [NUM_POOLS-1:0] nonzero;
  logic [NUM_POOLS-1:0] after_last;
  logic [POOL_BITS-1:0] last_q;
  logic [POOL_BITS-1:0] pick;
  logic                 pick_any;
  logic                 load;

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      nonzero[p]    = (pending_q[p] != '0);
      after_last[p] = (POOL_BITS'(p) > last_q);
    end
  end

  // round robin, first pending pool after the last one sent
  always_comb begin
    pick     = '0;
    pick_any = 1'b0;
    for (int p = NUM_POOLS - 1; p >= 0; p--) begin
      if (nonzero[p]) begin
        pick     = POOL_BITS'(p);
        pick_any = 1'b1;
      end
    end
    for (int p = NUM_POOLS - 1; p >= 0; p--) begin
      if (nonzero[p] && after_last[p]) begin
        pick = POOL_BITS'(p);
      end
    end
  end

  assign load = port_up && port_up_next && pick_any && (!msg_valid || msg_ready);

  // --------------------------------------------------------------------------
  // Counter update
  // --------------------------------------------------------------------------
  logic [  POOL_BITS-1:0] take_index;
  logic [  POOL_BITS-1:0] free_index;
  logic [CREDIT_BITS-1:0] occupancy_d[NUM_POOLS];
  logic [CREDIT_BITS-1:0] pending_d  [NUM_POOLS];
  logic [CREDIT_BITS-1:0] held_d     [NUM_POOLS];
  logic [CREDIT_BITS-1:0] total_d;

  assign take_index = pool_index(take_pool, take_vc);
  assign free_index = pool_index(free_pool, free_vc);

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      logic                   stored;
      logic                   returned;
      logic                   freed;
      logic                   sent;
      logic [CREDIT_BITS-1:0] sent_count;
      logic [CREDIT_BITS-1:0] pending_base;
      logic [CREDIT_BITS-1:0] held_base;

      stored         = take_valid && take_store && (take_index == POOL_BITS'(p));
      returned       = take_valid && !take_store && (take_index == POOL_BITS'(p));
      freed          = free_valid && (free_index == POOL_BITS'(p));
      sent           = load && (pick == POOL_BITS'(p));
      sent_count     = (pending_q[p] > MSG_MAX) ? MSG_MAX : pending_q[p];

      pending_base   = sent ? pending_q[p] - sent_count : pending_q[p];
      held_base      = sent ? held_q[p] - sent_count : held_q[p];

      occupancy_d[p] = occupancy_q[p] + CREDIT_BITS'(stored) - CREDIT_BITS'(freed);

      if (!port_up_next || !port_up) begin
        pending_d[p] = '0;
        held_d[p]    = occupancy_d[p];
      end else if (!advertised_q) begin
        // advertisement
        if (occupancy_d[p] >= allocation[p]) begin
          pending_d[p] = '0;
          held_d[p]    = occupancy_d[p];
        end else begin
          pending_d[p] = allocation[p] - occupancy_d[p];
          held_d[p]    = allocation[p];
        end
      end else begin
        pending_d[p] = pending_base + CREDIT_BITS'(freed) + CREDIT_BITS'(returned);
        held_d[p]    = held_base + CREDIT_BITS'(stored) + CREDIT_BITS'(returned);
      end
    end
  end

  always_comb begin
    total_d = total_q;
    if (take_valid && take_store && !free_valid) begin
      total_d = total_q + 1'b1;
    end else if (free_valid && !(take_valid && take_store)) begin
      total_d = total_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        occupancy_q[p] <= '0;
        pending_q[p]   <= '0;
        held_q[p]      <= '0;
      end
      total_q <= '0;
    end else begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        occupancy_q[p] <= occupancy_d[p];
        pending_q[p]   <= pending_d[p];
        held_q[p]      <= held_d[p];
      end
      total_q <= total_d;
    end
  end

  // --------------------------------------------------------------------------
  // Message register
  // --------------------------------------------------------------------------
  logic                     msg_valid_q;
  logic [      VC_BITS-1:0] msg_vc_q;
  logic                     msg_pool_q;
  logic [CR_COUNT_BITS-1:0] msg_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_valid_q <= 1'b0;
      last_q      <= '0;
    end else begin
      if (!port_up_next) begin
        msg_valid_q <= 1'b0;
      end else if (load) begin
        msg_valid_q <= 1'b1;
        last_q      <= pick;
      end else if (msg_ready) begin
        msg_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      msg_pool_q <= (pick == POOL_BITS'(NUM_VCS));
      msg_vc_q <= (pick == POOL_BITS'(NUM_VCS)) ? '0 : pick[VC_BITS-1:0];
      msg_count_q <= (pending_q[pick] > MSG_MAX) ? CR_COUNT_BITS'(MSG_MAX)
                                                 : CR_COUNT_BITS'(pending_q[pick]);
    end
  end

  assign msg_valid = msg_valid_q;
  assign msg_pool  = msg_pool_q;
  assign msg_vc    = msg_vc_q;
  assign msg_count = msg_count_q;

endmodule
