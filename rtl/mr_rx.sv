// ============================================================================
// mr_rx.sv : link intake, packet tracking and head checks
// ============================================================================

module mr_rx
  import mr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic          [PORT_IDX_BITS-1:0] port_id,
    input  logic                              in_valid,
    input  logic          [   FLIT_WIDTH-1:0] in_data,
    input  logic          [      VC_BITS-1:0] in_vc,
    input  logic                              in_head,
    input  logic                              in_tail,
    input  logic                              in_err,
    input  logic                              in_pool,
    input  logic                              link_up,
    output logic                              link_reset,
           mr_wr_if.rx                        wr,
           mr_rtreq_if.rx                     rtreq,
           mr_crret_if.rx                     crret,
           mr_cfg_if.rx                       cfg
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LINK_RESET = 2'd0,
    LINK_DOWN  = 2'd1,
    LINK_UP    = 2'd2
  } link_state_e;

  typedef enum logic [1:0] {
    VC_IDLE = 2'd0,
    VC_OPEN = 2'd1,
    VC_DROP = 2'd2,
    VC_SKIP = 2'd3
  } vc_state_e;

  typedef struct packed {
    logic [FLIT_WIDTH-1:0] data;
    logic [VC_BITS-1:0]    vc;
    logic                  head;
    logic                  tail;
    logic                  err;
    logic                  pool;
  } flit_op_t;

  localparam int POOL_BITS = $clog2(NUM_VCS + 1);
  localparam int TIMER_BITS = 16;
  localparam logic [LEN_BITS-1:0] MAX_LENGTH = LEN_BITS'(MAX_PKT_FLITS - 1);

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  link_state_e link_state_q;
  link_state_e link_state_d;
  logic        link_reset_q;
  logic        port_up_q;
  logic        port_up_d;
  logic        port_fall;

  always_comb begin
    link_state_d = link_state_q;
    unique case (link_state_q)
      LINK_RESET: if (!link_up) link_state_d = LINK_DOWN;
      LINK_DOWN:  if (link_up) link_state_d = LINK_UP;
      LINK_UP:    if (!link_up) link_state_d = LINK_DOWN;
      default:    link_state_d = LINK_RESET;
    endcase
  end

  assign port_up_d = (link_state_d == LINK_UP);
  assign port_fall = port_up_q && !port_up_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_state_q <= LINK_RESET;
      link_reset_q <= 1'b1;
      port_up_q    <= 1'b0;
    end else begin
      link_state_q <= link_state_d;
      link_reset_q <= (link_state_d == LINK_RESET);
      port_up_q    <= port_up_d;
    end
  end

  assign link_reset    = link_reset_q || !rst_n;
  assign cfg.port_up   = port_up_q;
  assign crret.port_up = port_up_q;
  assign crret.port_up_next = port_up_d;

  // --------------------------------------------------------------------------
  // Per-VC packet state
  // --------------------------------------------------------------------------
  vc_state_e                  vc_state_q      [NUM_VCS];
  logic      [FLITS_BITS-1:0] vc_count_q      [NUM_VCS];
  logic      [  LEN_BITS-1:0] vc_length_q     [NUM_VCS];
  logic                       vc_err_q        [NUM_VCS];
  logic                       vc_logged_q     [NUM_VCS];
  logic      [TIMER_BITS-1:0] vc_timer_q      [NUM_VCS];
  logic      [   NUM_VCS-1:0] trunc_pending_q;
  logic      [   NUM_VCS-1:0] trunc_down_q;

  // held write, used when a trunc must go out ahead of a flit
  logic                       hold_valid_q;
  flit_op_t                   hold_q;

  // --------------------------------------------------------------------------
  // Head checks
  // --------------------------------------------------------------------------
  // Intake reads only the checked fields of the head.
  /* verilator lint_off UNUSEDSIGNAL */
  mr_head_t                   head;
  /* verilator lint_on UNUSEDSIGNAL */
  mr_role_e                   role;
  logic      [LEVEL_BITS-1:0] level;
  logic                       level_ok;
  logic                       head_ok;

  assign head  = mr_head_t'(in_data[HEAD_BITS-1:0]);
  assign role  = mr_role_e'(cfg.roles[port_id]);
  assign level = in_vc[LEVEL_BITS-1:0];

  always_comb begin
    unique case (role)
      ROLE_ENDPOINT: level_ok = (level == 2'd0);
      ROLE_LOCAL:    level_ok = 1'b1;
      ROLE_GLOBAL:   level_ok = !level[1];
      default:       level_ok = 1'b0;
    endcase
  end

  assign head_ok = level_ok
                && (head.length <= MAX_LENGTH)
                && (head.cls == in_vc[VC_BITS-1])
                && (GCOUNT_BITS'(head.dst_group) < cfg.group_count)
                && ((role != ROLE_ENDPOINT) || (head.src_group == cfg.my_group));

  // --------------------------------------------------------------------------
  // Intake decision
  // --------------------------------------------------------------------------
  logic                         take;
  logic        [     NUM_VCS:0] pool_full;
  logic                         buf_full;
  logic        [ POOL_BITS-1:0] pool_index;
  logic                         overflow;
  logic                         hold_same;

  vc_state_e                    vc_state;
  logic        [FLITS_BITS-1:0] vc_count;
  logic        [  LEN_BITS-1:0] vc_length;
  logic                         vc_err;
  logic                         vc_logged;
  logic        [FLITS_BITS-1:0] count_plus;
  logic                         last;

  logic                         op_valid;
  flit_op_t                     op;
  logic                         store;
  logic                         credit;
  logic                         end_inband;
  logic                         trunc_now;
  vc_state_e                    next_state;
  logic        [FLITS_BITS-1:0] next_count;
  logic        [  LEN_BITS-1:0] next_length;
  logic                         next_err;
  logic                         next_logged;
  mr_ev_code_e                  event_first;
  mr_ev_code_e                  event_main;
  logic                         event_link;

  // Intake follows link_up of the same cycle, as the credit input of mr_tx
  // does, so both directions of the port agree on the edge cycles.
  assign take       = in_valid && port_up_d;
  assign pool_index = in_pool ? POOL_BITS'(NUM_VCS) : POOL_BITS'(in_vc);
  assign overflow   = pool_full[pool_index] || buf_full;
  assign hold_same  = hold_valid_q && (hold_q.vc == in_vc);
  assign vc_state   = vc_state_q[in_vc];
  assign vc_count   = vc_count_q[in_vc];
  assign vc_length  = vc_length_q[in_vc];
  assign vc_err     = vc_err_q[in_vc];
  assign vc_logged  = vc_logged_q[in_vc];
  assign count_plus = vc_count + 1'b1;
  assign last       = (count_plus == FLITS_BITS'(vc_length) + 1'b1);

  always_comb begin
    op_valid    = 1'b0;
    op.data     = in_data;
    op.vc       = in_vc;
    op.head     = in_head;
    op.tail     = 1'b0;
    op.err      = 1'b0;
    op.pool     = in_pool;
    store       = 1'b0;
    credit      = 1'b0;
    end_inband  = 1'b0;
    trunc_now   = 1'b0;
    next_state  = vc_state;
    next_count  = vc_count;
    next_length = vc_length;
    next_err    = vc_err;
    next_logged = vc_logged;
    event_first = EV_NONE;
    event_main  = EV_NONE;
    event_link  = 1'b0;

    if (take && in_head) begin
      // end the open packet of this VC first
      if (vc_state == VC_OPEN) begin
        event_first = EV_LEN_SHORT;
        if (hold_same) begin
          end_inband = 1'b1;
        end else begin
          trunc_now = 1'b1;
        end
      end

      next_count  = FLITS_BITS'(1);
      next_length = head.length;
      next_err    = in_err;
      next_logged = in_err;

      if (!head_ok) begin
        event_main = EV_BAD_HEAD;
        credit     = !overflow;
        next_state = in_tail ? VC_IDLE : VC_DROP;
      end else if (overflow) begin
        event_main = EV_POOL_OVF;
        next_state = in_tail ? VC_IDLE : VC_DROP;
      end else begin
        store      = 1'b1;
        op_valid   = 1'b1;
        event_link = in_err;
        if (in_tail) begin
          op.tail    = 1'b1;
          op.err     = in_err || (head.length != '0);
          event_main = (head.length != '0) ? EV_LEN_SHORT : EV_NONE;
          next_state = VC_IDLE;
        end else if (head.length == '0) begin
          op.tail    = 1'b1;
          op.err     = 1'b1;
          event_main = EV_LEN_LONG;
          next_state = VC_SKIP;
        end else begin
          next_state = VC_OPEN;
        end
      end
    end else if (take) begin
      unique case (vc_state)
        VC_IDLE: begin
          event_main = EV_STRAY_FLIT;
          credit     = !overflow;
        end
        VC_DROP, VC_SKIP: begin
          credit = !overflow;
          if (in_tail) begin
            next_state = VC_IDLE;
          end
        end
        default: begin
          next_count  = count_plus;
          event_link  = in_err && !vc_logged;
          next_logged = vc_logged || in_err;
          next_err    = vc_err || in_err;
          if (overflow) begin
            // a dropped tail or flit L ends the packet here
            event_main = EV_POOL_OVF;
            next_err   = 1'b1;
            if (in_tail || last) begin
              if (hold_same) begin
                end_inband = 1'b1;
              end else begin
                trunc_now = 1'b1;
              end
              next_state  = in_tail ? VC_IDLE : VC_SKIP;
              event_first = in_tail ? EV_NONE : EV_LEN_LONG;
            end
          end else begin
            store    = 1'b1;
            op_valid = 1'b1;
            if (in_tail) begin
              op.tail    = 1'b1;
              op.err     = vc_err || in_err || !last;
              event_main = last ? EV_NONE : EV_LEN_SHORT;
              next_state = VC_IDLE;
            end else if (last) begin
              op.tail    = 1'b1;
              op.err     = 1'b1;
              event_main = EV_LEN_LONG;
              next_state = VC_SKIP;
            end
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Timeouts and link down
  // --------------------------------------------------------------------------
  logic      [NUM_VCS-1:0] flit_here;
  logic      [NUM_VCS-1:0] fire;
  logic      [NUM_VCS-1:0] new_pending;
  vc_state_e               state_flit  [NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      flit_here[v] = take && (in_vc == VC_BITS'(v));
      state_flit[v] = flit_here[v] ? next_state : vc_state_q[v];
      fire[v] = port_up_q && !port_fall
             && (cfg.rx_timeout != '0)
             && (vc_state_q[v] != VC_IDLE)
             && (vc_timer_q[v] >= cfg.rx_timeout)
             && !flit_here[v];
      new_pending[v] = (port_fall || fire[v]) && (vc_state_q[v] == VC_OPEN);
    end
  end

  // --------------------------------------------------------------------------
  // Write and trunc issue
  // --------------------------------------------------------------------------
  // A trunc and a write of the same VC never share a cycle. A flit that must
  // follow a trunc of its own VC waits one cycle in the hold register, and
  // later flits pass through it until the link leaves a gap.
  logic                      head_wait;
  logic                      trunc_ahead;
  logic                      write_valid;
  flit_op_t                  write_op;
  logic                      hold_valid_next;
  logic                      trunc_valid;
  logic        [VC_BITS-1:0] trunc_vc;
  logic        [NUM_VCS-1:0] trunc_clear;
  mr_ev_code_e               trunc_event;
  logic        [NUM_VCS-1:0] eligible;

  assign head_wait   = op_valid && trunc_pending_q[in_vc];
  assign trunc_ahead = trunc_now || head_wait;

  always_comb begin
    write_valid     = 1'b0;
    write_op        = hold_q;
    hold_valid_next = 1'b0;
    if (hold_valid_q) begin
      write_valid     = 1'b1;
      hold_valid_next = op_valid;
      if (end_inband) begin
        write_op.tail = 1'b1;
        write_op.err  = 1'b1;
      end
    end else if (op_valid && !trunc_ahead) begin
      write_valid = 1'b1;
      write_op    = op;
    end else begin
      hold_valid_next = op_valid;
    end
  end

  always_comb begin
    trunc_valid = 1'b0;
    trunc_vc    = in_vc;
    trunc_clear = '0;
    trunc_event = EV_NONE;
    eligible    = trunc_pending_q;
    if (write_valid) begin
      eligible[write_op.vc] = 1'b0;
    end
    if (trunc_ahead) begin
      trunc_valid = 1'b1;
      if (head_wait) begin
        trunc_clear[in_vc] = 1'b1;
        trunc_event        = trunc_down_q[in_vc] ? EV_TRUNC_DOWN : EV_TRUNC_TIMEOUT;
      end
    end else begin
      for (int v = NUM_VCS - 1; v >= 0; v--) begin
        if (eligible[v]) begin
          trunc_valid = 1'b1;
          trunc_vc    = VC_BITS'(v);
        end
      end
      if (trunc_valid) begin
        trunc_clear[trunc_vc] = 1'b1;
        trunc_event           = trunc_down_q[trunc_vc] ? EV_TRUNC_DOWN : EV_TRUNC_TIMEOUT;
      end
    end
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_state_q[v]  <= VC_IDLE;
        vc_count_q[v]  <= '0;
        vc_length_q[v] <= '0;
        vc_err_q[v]    <= 1'b0;
        vc_logged_q[v] <= 1'b0;
        vc_timer_q[v]  <= '0;
      end
      trunc_pending_q <= '0;
      trunc_down_q    <= '0;
      hold_valid_q    <= 1'b0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_state_q[v] <= (fire[v] || port_fall) ? VC_IDLE : state_flit[v];
        if (flit_here[v]) begin
          vc_count_q[v]  <= next_count;
          vc_length_q[v] <= next_length;
          vc_err_q[v]    <= next_err;
          vc_logged_q[v] <= next_logged;
          vc_timer_q[v]  <= TIMER_BITS'(1);
        end else if (vc_state_q[v] == VC_IDLE) begin
          vc_timer_q[v] <= '0;
        end else if (vc_timer_q[v] != '1) begin
          vc_timer_q[v] <= vc_timer_q[v] + 1'b1;
        end
        if (new_pending[v]) begin
          trunc_down_q[v] <= port_fall;
        end
      end
      trunc_pending_q <= (trunc_pending_q & ~trunc_clear) | new_pending;
      hold_valid_q    <= hold_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      hold_q <= op;
    end
  end

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  logic                   out_valid_q;
  logic                   rt_valid_q;
  flit_op_t               out_q;
  logic                   trunc_valid_q;
  logic     [VC_BITS-1:0] trunc_vc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      rt_valid_q    <= 1'b0;
      trunc_valid_q <= 1'b0;
    end else begin
      out_valid_q   <= write_valid;
      rt_valid_q    <= write_valid && write_op.head;
      trunc_valid_q <= trunc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      out_q <= write_op;
    end
    if (trunc_valid) begin
      trunc_vc_q <= trunc_vc;
    end
  end

  assign wr.wr_valid    = out_valid_q;
  assign wr.wr_vc       = out_q.vc;
  assign wr.wr_data     = out_q.data;
  assign wr.wr_head     = out_q.head;
  assign wr.wr_tail     = out_q.tail;
  assign wr.wr_err      = out_q.err;
  assign wr.wr_pool     = out_q.pool;
  assign wr.trunc_valid = trunc_valid_q;
  assign wr.trunc_vc    = trunc_vc_q;

  assign rtreq.valid    = rt_valid_q;
  assign rtreq.head     = mr_head_t'(out_q.data[HEAD_BITS-1:0]);
  assign rtreq.in_vc    = out_q.vc;

  // link counters, every flit taken whether stored or dropped
  logic flit_taken_q;
  logic head_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_taken_q <= 1'b0;
      head_taken_q <= 1'b0;
    end else begin
      flit_taken_q <= take;
      head_taken_q <= take && in_head;
    end
  end

  assign cfg.rx_flit_in = flit_taken_q;
  assign cfg.rx_pkt_in  = head_taken_q;

  // --------------------------------------------------------------------------
  // Receive credits
  // --------------------------------------------------------------------------
  mr_rx_credit u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_up     (port_up_q),
      .port_up_next(port_up_d),
      .reserve     (cfg.reserve),
      .shared      (cfg.shared),
      .take_valid  (store || credit),
      .take_store  (store),
      .take_vc     (in_vc),
      .take_pool   (in_pool),
      .free_valid  (wr.free_valid),
      .free_vc     (wr.free_vc),
      .free_pool   (wr.free_pool),
      .pool_full   (pool_full),
      .buf_full    (buf_full),
      .buffered    (cfg.rx_buffered),
      .msg_valid   (crret.valid),
      .msg_vc      (crret.vc),
      .msg_pool    (crret.pool),
      .msg_count   (crret.count),
      .msg_ready   (crret.ready)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  mr_ev_t [RX_EV_SLOTS-1:0] events;

  always_comb begin
    events[0] = '{valid: (trunc_event != EV_NONE), code: trunc_event, vc: trunc_vc};
    events[1] = '{valid: (event_first != EV_NONE), code: event_first, vc: in_vc};
    events[2] = '{valid: (event_main != EV_NONE), code: event_main, vc: in_vc};
    events[3] = '{valid: event_link, code: EV_LINK_ERR, vc: in_vc};
  end

  mr_rx_event #(
      .SLOTS(RX_EV_SLOTS)
  ) u_event (
      .clk   (clk),
      .rst_n (rst_n),
      .ev_in (events),
      .ev_out(cfg.rx_ev)
  );

endmodule
