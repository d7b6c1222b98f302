// ============================================================================
// tb_rx.sv : intake, receive credit and route pipeline unit test
// ============================================================================

module tb_rx;
  import mr_pkg::*;

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------
  localparam int DUT_PORT = 1;
  localparam int NUM_POOLS = NUM_VCS + 1;
  localparam int SHARED = NUM_VCS;
  localparam int NUM_CODES = 16;
  localparam logic [GROUP_BITS-1:0] MY_GROUP = 9'd5;
  localparam logic [SWITCH_BITS-1:0] MY_SWITCH = 5'd3;
  localparam int GROUPS = 8;
  localparam int ROUTE_LATENCY = 4;
  localparam int SLOTS = VALIANT_CANDIDATES;

  // rank order used by the expectation, lowest first
  localparam int R_INJECT = 0;
  localparam int R_L0 = 1;
  localparam int R_L1 = 2;
  localparam int R_G0 = 3;
  localparam int R_L2 = 4;
  localparam int R_G1 = 5;
  localparam int R_L3 = 6;
  localparam int R_EJECT = 7;

  typedef enum int {
    PH_EJECT,
    PH_DEST,
    PH_INTER,
    PH_SOURCE
  } phase_e;

  typedef enum int {
    S_IDLE,
    S_OPEN,
    S_DROP,
    S_SKIP
  } ref_state_e;

  typedef struct {
    bit                    valid;
    logic [FLIT_WIDTH-1:0] data;
    logic [VC_BITS-1:0]    vc;
    bit                    head;
    bit                    tail;
    bit                    err;
    bit                    pool;
  } flit_t;

  class packet_rec;
    logic [FLIT_WIDTH-1:0] data[$];
    bit                    pool[$];
    bit                    err;
  endclass

  typedef struct {
    mr_route_t route;
    longint    due;
    bit        nonmin;
    bit        revised;
  } route_exp_t;

  typedef struct {
    mr_head_t           head;
    logic [VC_BITS-1:0] vc;
    bit                 bank;
    mr_route_t          minimal;
  } head_rec_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic                  in_valid;
  logic [FLIT_WIDTH-1:0] in_data;
  logic [   VC_BITS-1:0] in_vc;
  logic                  in_head;
  logic                  in_tail;
  logic                  in_err;
  logic                  in_pool;
  logic                  link_up;
  logic                  link_reset;

  mr_wr_if wr ();
  mr_rtreq_if rtreq ();
  mr_rtres_if rtres ();
  mr_crret_if crret ();
  mr_cfg_if cfg ();
  mr_rtcand_if cand ();
  mr_rtsel_if sel ();
  mr_cong_if cong ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mr_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_id   (PORT_IDX_BITS'(DUT_PORT)),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_vc     (in_vc),
      .in_head   (in_head),
      .in_tail   (in_tail),
      .in_err    (in_err),
      .in_pool   (in_pool),
      .link_up   (link_up),
      .link_reset(link_reset),
      .wr        (wr.rx),
      .rtreq     (rtreq.rx),
      .crret     (crret.rx),
      .cfg       (cfg.rx)
  );

  mr_route u_route (
      .clk    (clk),
      .rst_n  (rst_n),
      .port_id(PORT_IDX_BITS'(DUT_PORT)),
      .rtreq  (rtreq.route),
      .cand   (cand.route),
      .cfg    (cfg.route)
  );

  mr_adapt u_adapt (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (cand.adapt),
      .cong (cong.adapt),
      .cfg  (cfg.adapt),
      .sel  (sel.adapt)
  );

  mr_vcsel u_vcsel (
      .clk    (clk),
      .rst_n  (rst_n),
      .port_id(PORT_IDX_BITS'(DUT_PORT)),
      .sel    (sel.vcsel),
      .rtres  (rtres.vcsel),
      .cfg    (cfg.vcsel)
  );

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  longint                     cycle;
  bit                         running;
  int                         errors;

  // stimulus controls, changed by the test between edges
  bit                         link_req;
  bit                         sender_on;
  bit                         sender_stop;
  bit                         sender_errors;
  int                         send_pct;
  int                         same_vc_pct;
  int                         last_vc;
  int                         ready_pct;
  bit                         frees_on;
  int                         free_delay_max;
  int                         head_mix;
  flit_t                      dir_q          [$];

  // table shadow and pending writes
  logic   [TBL_DATA_BITS-1:0] group_table    [2] [   GROUP_ENTRIES];
  logic   [              6:0] switch_table   [2] [  SWITCH_ENTRIES];
  logic   [              6:0] endpoint_table [2] [ENDPOINT_ENTRIES];
  typedef struct {
    mr_tbl_e                  sel;
    bit                       bank;
    int                       index;
    logic [TBL_DATA_BITS-1:0] data;
  } table_write_t;
  table_write_t table_writes                         [            $];

  // reference intake model
  ref_state_e   ref_state                            [      NUM_VCS];
  int           ref_count                            [      NUM_VCS];
  int           ref_length                           [      NUM_VCS];
  bit           ref_err                              [      NUM_VCS];
  bit           ref_logged                           [      NUM_VCS];
  longint       ref_last                             [      NUM_VCS];
  packet_rec    exp_open                             [      NUM_VCS];
  packet_rec    exp_done                             [      NUM_VCS] [      $];
  packet_rec    obs_open                             [      NUM_VCS];
  int           exp_ev                               [    NUM_CODES] [NUM_VCS];
  int           ev_total                             [    NUM_CODES];
  int           obs_ev                               [    NUM_CODES] [NUM_VCS];
  int           packets_checked;
  int           flits_checked;

  // credit model
  int           credits                              [    NUM_POOLS];
  int           reserved                             [    NUM_POOLS];
  int           occupancy                            [    NUM_POOLS];
  int           owed                                 [    NUM_POOLS];
  int           handed                               [    NUM_POOLS];
  int           total_occ;
  bit           port_up_prev;

  // frees
  longint       free_due                             [            $];
  int           free_vc                              [            $];
  bit           free_pool                            [            $];

  // link model
  int           link_model;  // 0 reset, 1 down, 2 up
  bit           exp_port_up;
  bit           taken_prev;
  bit           taken_head_prev;
  bit           exp_link_reset;

  // route model
  head_rec_t    head_q                               [            $];
  route_exp_t   route_q                              [            $];
  int           offer_log                            [            $];
  bit           hyst_bit                             [    NUM_PORTS];
  int           metric_every;
  bit           seen_group                           [GROUP_ENTRIES];
  int           cover_adapt                          [           16];
  mr_route_t    route_log                            [            $];
  int           routes_checked;
  bit           bank_prev;
  bit           tbl_bank_prev;
  bit           rtreq_prev;

  // coverage of the cases the checks depend on
  int           cover_drop                           [            4];
  int           cover_level                          [            4] [      4];
  int           cover_hold;
  int           cover_inband;
  int           cover_inband_ovf;
  int           cover_trunc_now;
  int           cover_head_wait;
  int           cover_trunc_later;
  int           cover_full_msg;
  int           cover_buf_full;
  int           cover_fire_held;

  // random sender
  flit_t        send_flits                           [      NUM_VCS] [      $];
  bit           send_pool                            [      NUM_VCS];

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    errors++;
    $fatal(1, "tb_rx failed");
  endfunction

  function automatic int pool_of(bit pool, logic [VC_BITS-1:0] vc);
    return pool ? SHARED : int'(vc);
  endfunction

  function automatic int allocation_of(int p);
    return (p == SHARED) ? int'(cfg.shared) : int'(cfg.reserve);
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic logic [FLIT_WIDTH-1:0] rnd_data();
    logic [FLIT_WIDTH-1:0] d;
    for (int i = 0; i < FLIT_WIDTH / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [FLIT_WIDTH-1:0] head_flit(mr_head_t h);
    logic [FLIT_WIDTH-1:0] d;
    d = rnd_data();
    d[HEAD_BITS-1:0] = h;
    return d;
  endfunction

  function automatic mr_head_t make_head(int dst_group, int dst_switch, int dst_endpoint,
                                         int src_group, bit cls, int length, bit nonminimal,
                                         int inter_group, bit revised);
    mr_head_t h;
    h              = '0;
    h.dst_group    = GROUP_BITS'(dst_group);
    h.dst_switch   = SWITCH_BITS'(dst_switch);
    h.dst_endpoint = ENDPOINT_BITS'(dst_endpoint);
    h.src_group    = GROUP_BITS'(src_group);
    h.src_switch   = SWITCH_BITS'($urandom);
    h.src_endpoint = ENDPOINT_BITS'($urandom);
    h.cls          = cls;
    h.length       = LEN_BITS'(length);
    h.ordered      = 1'($urandom);
    h.nonminimal   = nonminimal;
    h.inter_group  = GROUP_BITS'(inter_group);
    h.revised      = revised;
    return h;
  endfunction

  function automatic int role_of(int port);
    return int'(cfg.roles[port]);
  endfunction

  // levels that intake accepts on this port
  function automatic bit level_legal(int level);
    case (role_of(
        DUT_PORT
    ))
      0: return level == 0;
      1: return 1'b1;
      2: return level < 2;
      default: return 1'b0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Route expectation
  // --------------------------------------------------------------------------
  function automatic bit usable(logic [6:0] entry);
    int port;
    port = int'(entry[5:0]);
    if (!entry[6]) return 1'b0;
    if (port >= NUM_PORTS) return 1'b0;
    if (cfg.port_mask[port]) return 1'b0;
    return role_of(port) != 3;
  endfunction

  function automatic int rank_of_input(int role, int level);
    if (role == 0) return R_INJECT;
    if (role == 1) begin
      case (level)
        0: return R_L0;
        1: return R_L1;
        2: return R_L2;
        default: return R_L3;
      endcase
    end
    if (role == 2 && level == 0) return R_G0;
    if (role == 2 && level == 1) return R_G1;
    return R_EJECT;
  endfunction

  // A port given in force_port replaces the port of the table rule.
  function automatic mr_route_t expect_route(mr_head_t h, logic [VC_BITS-1:0] vc, bit bank,
                                             int force_port = -1);
    mr_route_t                     r;
    phase_e                        phase;
    int                            target;
    logic      [              6:0] c0;
    logic      [              6:0] c1;
    int                            port;
    int                            out_role;
    int                            level;
    int                            rank_out;
    bit                            legal;
    logic      [TBL_DATA_BITS-1:0] entry;

    r             = '0;
    r.in_vc       = vc;
    r.nonminimal  = h.nonminimal;
    r.inter_group = h.inter_group;
    r.revised     = h.revised;
    c1            = '0;
    if (h.dst_group == cfg.my_group && h.dst_switch == cfg.my_switch) begin
      phase = PH_EJECT;
      c0    = endpoint_table[bank][h.dst_endpoint];
    end else if (h.dst_group == cfg.my_group) begin
      phase = PH_DEST;
      c0    = switch_table[bank][h.dst_switch];
    end else begin
      if (h.nonminimal && h.inter_group == cfg.my_group) begin
        phase  = PH_INTER;
        target = int'(h.dst_group);
      end else begin
        phase  = PH_SOURCE;
        target = h.nonminimal ? int'(h.inter_group) : int'(h.dst_group);
      end
      entry = group_table[bank][target];
      c0 = {entry[7], entry[5:0]};
      c1 = {entry[15], entry[13:8]};
    end

    if (force_port >= 0) port = force_port;
    else if (usable(c0)) port = int'(c0[5:0]);
    else if (usable(c1)) port = int'(c1[5:0]);
    else begin
      r.drop = DROP_UNROUTABLE;
      return r;
    end
    r.out_port = PORT_BITS'(port);

    out_role = role_of(port);
    legal    = 1'b1;
    level    = 0;
    rank_out = R_EJECT;
    case (out_role)
      0: begin
        legal    = (phase == PH_EJECT);
        rank_out = R_EJECT;
      end
      1: begin
        legal = (phase != PH_EJECT);
        if (phase == PH_DEST) begin
          level    = 3;
          rank_out = R_L3;
        end else if (phase == PH_INTER) begin
          level    = 2;
          rank_out = R_L2;
        end else if (h.revised) begin
          level    = 1;
          rank_out = R_L1;
        end else begin
          level    = 0;
          rank_out = R_L0;
        end
      end
      2: begin
        legal = (phase == PH_INTER || phase == PH_SOURCE);
        if (phase == PH_INTER) begin
          level    = 1;
          rank_out = R_G1;
        end else begin
          level    = 0;
          rank_out = R_G0;
        end
      end
      default: legal = 1'b0;
    endcase
    r.out_vc = {h.cls, 2'(level)};
    if (!legal) begin
      r.drop = DROP_UNROUTABLE;
    end else if (rank_out <= rank_of_input(role_of(DUT_PORT), int'(vc[1:0]))) begin
      r.drop = DROP_NO_LEVEL;
    end else begin
      r.drop = DROP_NONE;
    end
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Adaptive expectation
  // --------------------------------------------------------------------------
  // Valiant draws are free, so the testbench takes the offered groups from the
  // candidate interface, checks each against the rules of a legal draw and
  // its group table entry, and predicts the choice from there.
  function automatic bit is_first_hop(mr_head_t h, logic [VC_BITS-1:0] vc);
    return role_of(DUT_PORT) == 1 && vc[1:0] == 2'd0 && !h.nonminimal && !h.revised;
  endfunction

  function automatic bit is_adaptive(mr_head_t h, logic [VC_BITS-1:0] vc);
    bit at_source;
    at_source = role_of(DUT_PORT) == 0 && !h.nonminimal;
    return (at_source || is_first_hop(
        h, vc
    )) && h.dst_group != cfg.my_group && !h.ordered && int'(cfg.group_count) >= 3;
  endfunction

  function automatic mr_head_t valiant_head(mr_head_t h, int group, bit first_hop);
    mr_head_t v;
    v             = h;
    v.nonminimal  = 1'b1;
    v.inter_group = GROUP_BITS'(group);
    v.revised     = h.revised || first_hop;
    return v;
  endfunction

  function automatic int table_port(logic [TBL_DATA_BITS-1:0] entry);
    if (usable({entry[7], entry[5:0]})) return int'(entry[5:0]);
    if (usable({entry[15], entry[13:8]})) return int'(entry[13:8]);
    return -1;
  endfunction

  // Runs in the cycle the candidates of the oldest head are on the candidate
  // interface, after the metrics of that cycle are applied.
  function automatic void predict_route();
    head_rec_t                      p;
    route_exp_t                     e;
    mr_head_t                       h;
    bit                             adaptive;
    bit                             first_hop;
    logic       [TBL_DATA_BITS-1:0] entry;
    int                             port0;
    int                             port1;
    int                             hops;
    int                             cost0;
    int                             cost1;
    int                             min_port;
    int                             min_cost;
    int                             offered;
    bit                             offer     [SLOTS];
    int                             group     [SLOTS];
    int                             port      [SLOTS];
    int                             cost      [SLOTS];
    int                             best;
    int                             alt_pick;
    bit                             hyst_old;
    bit                             hyst_new;
    mr_route_t                      alt;

    if (head_q.size() == 0) fail("route candidates without a head");
    p         = head_q.pop_front();
    h         = p.head;
    adaptive  = is_adaptive(h, p.vc);
    first_hop = is_first_hop(h, p.vc);
    e.route   = p.minimal;
    e.due     = cycle + longint'(ROUTE_LATENCY) - 1;
    e.nonmin  = 1'b0;
    e.revised = 1'b0;

    // offered candidates
    offered   = 0;
    for (int k = 0; k < SLOTS; k++) begin
      offer[k] = cand.valiant_valid[k];
      group[k] = int'(cand.valiant_group[k]);
      port[k]  = -1;
      cost[k]  = 0;
      if (!offer[k]) continue;
      offered++;
      if (!adaptive) fail("Valiant candidate for a head that is not adaptive");
      if (group[k] == int'(cfg.my_group)) fail("Valiant candidate is this switch's group");
      if (group[k] == int'(h.dst_group)) fail("Valiant candidate is the destination group");
      if (group[k] >= int'(cfg.group_count)) fail("Valiant candidate not below GROUP_COUNT");
      entry   = group_table[p.bank][group[k]];
      port[k] = table_port(entry);
      if (port[k] < 0) fail($sformatf("Valiant group %0d offered without a usable port", group[k]));
      if (int'(cand.valiant_port[k]) != port[k] || cand.valiant_hops[k] != entry[17:16])
        fail($sformatf(
             "Valiant group %0d offered with port %0d hops %0d, bank %0d has %0d %0d",
             group[k],
             cand.valiant_port[k],
             cand.valiant_hops[k],
             p.bank,
             port[k],
             entry[17:16]
             ));
      seen_group[group[k]] = 1'b1;
    end
    if (offer[0] && offer[1] && group[0] == group[1]) fail("Valiant candidates not distinct");
    if (adaptive) offer_log.push_back(offered);
    if (!adaptive) begin
      route_q.push_back(e);
      return;
    end
    cover_adapt[0]++;
    if (offered == 2) cover_adapt[8]++;

    // minimal candidates
    entry = group_table[p.bank][int'(h.dst_group)];
    port0 = usable({entry[7], entry[5:0]}) ? int'(entry[5:0]) : -1;
    port1 = usable({entry[15], entry[13:8]}) ? int'(entry[13:8]) : -1;
    if (port0 < 0 && port1 < 0) begin
      route_q.push_back(e);
      return;
    end
    hops  = int'(entry[17:16]);
    cost0 = (port0 >= 0) ? int'(cong.metrics[port0]) * hops : 0;
    cost1 = (port1 >= 0) ? int'(cong.metrics[port1]) * hops : 0;
    if (port1 >= 0 && (port0 < 0 || cost1 < cost0)) begin
      min_port = port1;
      min_cost = cost1;
      if (port0 >= 0) cover_adapt[9]++;
    end else begin
      min_port = port0;
      min_cost = cost0;
    end
    if (offered == 0) begin
      e.route = expect_route(h, p.vc, p.bank, min_port);
      route_q.push_back(e);
      return;
    end

    // Valiant candidates and hysteresis
    for (int k = 0; k < SLOTS; k++) begin
      if (offer[k])
        cost[k] = int'(cong.metrics[port[k]]) * (hops + int'(cand.valiant_hops[k]))
            + int'(cfg.adapt_bias);
    end
    best = (offer[1] && (!offer[0] || cost[1] < cost[0])) ? 1 : 0;
    hyst_old = hyst_bit[min_port];
    hyst_new = hyst_old;
    if (min_cost > cost[best] + int'(cfg.adapt_hyst)) hyst_new = 1'b1;
    else if (cost[best] > min_cost + int'(cfg.adapt_hyst)) hyst_new = 1'b0;
    else cover_adapt[hyst_old?4 : 5]++;
    if (hyst_new && !hyst_old) cover_adapt[6]++;
    if (!hyst_new && hyst_old) cover_adapt[7]++;
    hyst_bit[min_port] = hyst_new;

    if (hyst_new) begin
      e.route   = expect_route(valiant_head(h, group[best], first_hop), p.vc, p.bank);
      e.nonmin  = (e.route.drop == DROP_NONE);
      e.revised = e.nonmin && first_hop;
      cover_adapt[first_hop?2 : 1]++;
      if (e.route.drop != DROP_NONE) cover_adapt[11]++;
    end else begin
      // A candidate on the minimal port is no alternate, and the other one
      // stands in when it is offered on another port that is less congested
      // than the minimal port.
      e.route  = expect_route(h, p.vc, p.bank, min_port);
      alt_pick = best;
      if (port[best] == min_port) begin
        alt_pick = (offer[1-best] && port[1-best] != min_port
                    && cong.metrics[port[1-best]] < cong.metrics[min_port]) ? 1 - best : -1;
        cover_adapt[(alt_pick<0)?13 : 14]++;
      end
      if (alt_pick >= 0) begin
        alt = expect_route(valiant_head(h, group[alt_pick], first_hop), p.vc, p.bank);
      end
      if (alt_pick >= 0 && e.route.drop == DROP_NONE && alt.drop == DROP_NONE) begin
        e.route.has_alt         = 1'b1;
        e.route.alt_port        = alt.out_port;
        e.route.alt_vc          = alt.out_vc;
        e.route.alt_inter_group = GROUP_BITS'(group[alt_pick]);
        cover_adapt[3]++;
      end else begin
        cover_adapt[10]++;
      end
    end
    route_q.push_back(e);
  endfunction

  // --------------------------------------------------------------------------
  // Reference intake
  // --------------------------------------------------------------------------
  function automatic void add_event(mr_ev_code_e code, int vc);
    exp_ev[int'(code)][vc]++;
  endfunction

  function automatic void exp_start(int vc, logic [FLIT_WIDTH-1:0] data, bit pool);
    exp_open[vc] = new();
    exp_open[vc].data.push_back(data);
    exp_open[vc].pool.push_back(pool);
  endfunction

  function automatic void exp_close(int vc, bit err);
    if (exp_open[vc] == null) fail($sformatf("reference closes vc %0d with no packet", vc));
    exp_open[vc].err = err;
    exp_done[vc].push_back(exp_open[vc]);
    exp_open[vc] = null;
  endfunction

  function automatic void store_flit(int p);
    credits[p]--;
    occupancy[p]++;
    total_occ++;
  endfunction

  function automatic void credit_drop(int p);
    credits[p]--;
    owed[p]++;
  endfunction

  function automatic bit ref_overflow(int p);
    int inflight;
    inflight = 0;
    if (crret.valid && pool_of(crret.pool, crret.vc) == p) inflight = int'(crret.count);
    return (credits[p] + inflight <= 0) || (total_occ >= IBUF_FLITS);
  endfunction

  function automatic bit head_good(mr_head_t h, logic [VC_BITS-1:0] vc);
    if (!level_legal(int'(vc[1:0]))) return 1'b0;
    if (int'(h.length) > MAX_PKT_FLITS - 1) return 1'b0;
    if (h.cls != vc[2]) return 1'b0;
    if (int'(h.dst_group) >= int'(cfg.group_count)) return 1'b0;
    if (role_of(DUT_PORT) == 0 && h.src_group != cfg.my_group) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void ref_flit(flit_t f);
    int       v;
    int       p;
    bit       full;
    mr_head_t h;
    int       n;
    bit       last;

    v    = int'(f.vc);
    p    = pool_of(f.pool, f.vc);
    full = ref_overflow(p);
    h    = f.data[HEAD_BITS-1:0];
    ref_last[v] = cycle;

    if (f.head) begin
      if (ref_state[v] == S_OPEN) begin
        exp_close(v, 1'b1);
        add_event(EV_LEN_SHORT, v);
      end
      if (!head_good(h, f.vc)) begin
        add_event(EV_BAD_HEAD, v);
        if (!full) credit_drop(p);
        ref_state[v] = f.tail ? S_IDLE : S_DROP;
      end else if (full) begin
        add_event(EV_POOL_OVF, v);
        ref_state[v] = f.tail ? S_IDLE : S_DROP;
      end else begin
        store_flit(p);
        exp_start(v, f.data, f.pool);
        ref_count[v]  = 1;
        ref_length[v] = int'(h.length);
        ref_err[v]    = f.err;
        ref_logged[v] = f.err;
        if (f.err) add_event(EV_LINK_ERR, v);
        if (f.tail) begin
          exp_close(v, f.err || ref_length[v] != 0);
          if (ref_length[v] != 0) add_event(EV_LEN_SHORT, v);
          ref_state[v] = S_IDLE;
        end else if (ref_length[v] == 0) begin
          exp_close(v, 1'b1);
          add_event(EV_LEN_LONG, v);
          ref_state[v] = S_SKIP;
        end else begin
          ref_state[v] = S_OPEN;
        end
      end
      return;
    end

    case (ref_state[v])
      S_IDLE: begin
        add_event(EV_STRAY_FLIT, v);
        if (!full) credit_drop(p);
      end
      S_DROP, S_SKIP: begin
        if (!full) credit_drop(p);
        if (f.tail) ref_state[v] = S_IDLE;
      end
      default: begin
        n    = ref_count[v] + 1;
        last = (n == ref_length[v] + 1);
        if (f.err && !ref_logged[v]) begin
          add_event(EV_LINK_ERR, v);
          ref_logged[v] = 1'b1;
        end
        ref_err[v] = ref_err[v] || f.err;
        if (full) begin
          add_event(EV_POOL_OVF, v);
          ref_err[v] = 1'b1;
          if (f.tail || last) begin
            exp_close(v, 1'b1);
            if (!f.tail) add_event(EV_LEN_LONG, v);
            ref_state[v] = f.tail ? S_IDLE : S_SKIP;
          end else begin
            ref_count[v] = n;
          end
        end else begin
          store_flit(p);
          exp_open[v].data.push_back(f.data);
          exp_open[v].pool.push_back(f.pool);
          if (f.tail) begin
            exp_close(v, ref_err[v] || !last);
            if (!last) add_event(EV_LEN_SHORT, v);
            ref_state[v] = S_IDLE;
          end else if (last) begin
            exp_close(v, 1'b1);
            add_event(EV_LEN_LONG, v);
            ref_state[v] = S_SKIP;
          end else begin
            ref_count[v] = n;
          end
        end
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Observed stream
  // --------------------------------------------------------------------------
  function automatic void obs_close(int vc, bit err);
    packet_rec e;
    packet_rec o;
    o            = obs_open[vc];
    o.err        = err;
    obs_open[vc] = null;
    if (exp_done[vc].size() == 0) fail($sformatf("vc %0d packet ended with none expected", vc));
    e = exp_done[vc].pop_front();
    if (e.data.size() != o.data.size())
      fail($sformatf("vc %0d packet has %0d flits, expected %0d", vc, o.data.size(), e.data.size()
           ));
    for (int i = 0; i < e.data.size(); i++) begin
      if (e.data[i] !== o.data[i]) fail($sformatf("vc %0d flit %0d data differs", vc, i));
      if (e.pool[i] !== o.pool[i]) fail($sformatf("vc %0d flit %0d pool differs", vc, i));
    end
    if (e.err != o.err) fail($sformatf("vc %0d packet err %0d, expected %0d", vc, o.err, e.err));
    packets_checked++;
    flits_checked += o.data.size();
  endfunction

  function automatic void observe_stream();
    int v;
    if (wr.trunc_valid) begin
      v = int'(wr.trunc_vc);
      if (obs_open[v] == null) fail($sformatf("trunc of vc %0d with no open packet", v));
      obs_close(v, 1'b1);
    end
    if (wr.wr_valid) begin
      v = int'(wr.wr_vc);
      if (wr.wr_head) begin
        if (obs_open[v] != null) fail($sformatf("head on vc %0d with a packet open", v));
        obs_open[v] = new();
      end else if (obs_open[v] == null) begin
        fail($sformatf("body flit on vc %0d with no packet open", v));
      end
      if (!wr.wr_tail && wr.wr_err) fail("err on a flit that is not a tail");
      obs_open[v].data.push_back(wr.wr_data);
      obs_open[v].pool.push_back(wr.wr_pool);
      if (wr.wr_tail) obs_close(v, wr.wr_err);
      free_due.push_back(cycle + longint'(rnd(1, free_delay_max)));
      free_vc.push_back(v);
      free_pool.push_back(wr.wr_pool);
    end
    if (rtreq.valid !== (wr.wr_valid && wr.wr_head)) fail("route request without a head write");
    if (cfg.rx_flit_in !== taken_prev) fail("flit strobe differs from the flits taken");
    if (cfg.rx_pkt_in !== (taken_prev && taken_head_prev))
      fail("packet strobe differs from the heads taken");
  endfunction

  // --------------------------------------------------------------------------
  // Route results
  // --------------------------------------------------------------------------
  function automatic void observe_routes();
    route_exp_t e;
    head_rec_t  r;
    bit         nonmin_due;
    bit         revised_due;
    if (rtreq.valid) begin
      r.head    = rtreq.head;
      r.vc      = rtreq.in_vc;
      r.bank    = cfg.active_bank;
      r.minimal = expect_route(r.head, r.vc, r.bank);
      head_q.push_back(r);
    end
    nonmin_due  = 1'b0;
    revised_due = 1'b0;
    if (route_q.size() != 0 && route_q[0].due == cycle) begin
      if (!rtres.valid) fail("route result missing");
      e = route_q.pop_front();
      nonmin_due = e.nonmin;
      revised_due = e.revised;
      if (rtres.route.drop != e.route.drop)
        fail($sformatf("route drop %0d, expected %0d", rtres.route.drop, e.route.drop));
      if (e.route.drop != DROP_UNROUTABLE && rtres.route.out_port != e.route.out_port)
        fail($sformatf("route port %0d, expected %0d", rtres.route.out_port, e.route.out_port));
      if (e.route.drop == DROP_NONE && rtres.route.out_vc != e.route.out_vc)
        fail($sformatf("route vc %0d, expected %0d", rtres.route.out_vc, e.route.out_vc));
      if (rtres.route.in_vc != e.route.in_vc || rtres.route.nonminimal != e.route.nonminimal
          || rtres.route.inter_group != e.route.inter_group
          || rtres.route.revised != e.route.revised)
        fail($sformatf(
             "route state %0d %0d %0d, expected %0d %0d %0d",
             rtres.route.nonminimal,
             rtres.route.inter_group,
             rtres.route.revised,
             e.route.nonminimal,
             e.route.inter_group,
             e.route.revised
             ));
      if (rtres.route.has_alt != e.route.has_alt)
        fail($sformatf("route has_alt %0d, expected %0d", rtres.route.has_alt, e.route.has_alt));
      if (e.route.has_alt && (rtres.route.alt_port != e.route.alt_port
                              || rtres.route.alt_vc != e.route.alt_vc
                              || rtres.route.alt_inter_group != e.route.alt_inter_group))
        fail($sformatf(
             "alternate %0d %0d %0d, expected %0d %0d %0d",
             rtres.route.alt_port,
             rtres.route.alt_vc,
             rtres.route.alt_inter_group,
             e.route.alt_port,
             e.route.alt_vc,
             e.route.alt_inter_group
             ));
      route_log.push_back(rtres.route);
      routes_checked++;
      cover_drop[int'(rtres.route.drop)]++;
      if (rtres.route.drop == DROP_NONE)
        cover_level[role_of(int'(rtres.route.out_port))][int'(rtres.route.out_vc[1:0])]++;
    end else if (rtres.valid) begin
      fail("route result without a request");
    end
    if (cfg.rt_nonmin !== nonmin_due || cfg.rt_revised !== revised_due)
      fail($sformatf(
           "routing strobes %0d %0d, expected %0d %0d",
           cfg.rt_nonmin,
           cfg.rt_revised,
           nonmin_due,
           revised_due
           ));

    // an idle table-read stage takes the requested bank on the next edge
    if (!rtreq_prev && cfg.active_bank != tbl_bank_prev) fail("idle port kept the old bank");
    if (cfg.active_bank != bank_prev && cfg.active_bank != tbl_bank_prev)
      fail("bank changed to a bank not requested");
    bank_prev     = cfg.active_bank;
    tbl_bank_prev = cfg.tbl_bank;
    rtreq_prev    = rtreq.valid;
  endfunction

  // --------------------------------------------------------------------------
  // Credits and link
  // --------------------------------------------------------------------------
  function automatic void check_counters();
    if (cfg.rx_buffered !== (total_occ != 0))
      fail($sformatf("buffered flag %0d with %0d flits stored", cfg.rx_buffered, total_occ));
    for (int p = 0; p < NUM_POOLS; p++) begin
      int inflight;
      inflight = 0;
      if (crret.valid && pool_of(crret.pool, crret.vc) == p) inflight = int'(crret.count);
      if (int'(u_rx.u_credit.occupancy_q[p]) != occupancy[p])
        fail($sformatf(
             "pool %0d occupancy %0d, model %0d", p, u_rx.u_credit.occupancy_q[p], occupancy[p]));
      if (int'(u_rx.u_credit.pending_q[p]) != owed[p] - handed[p] - inflight)
        fail($sformatf(
             "pool %0d pending %0d, model %0d",
             p,
             u_rx.u_credit.pending_q[p],
             owed[p] - handed[p] - inflight
             ));
      // sender credits, credits in flight, stored flits and credits still
      // owed add up to the allocation
      if (cfg.port_up && port_up_prev && credits[p] + inflight + int'(u_rx.u_credit.occupancy_q[p])
          + int'(u_rx.u_credit.pending_q[p]) != allocation_of(
              p
          ))
        fail($sformatf(
             "pool %0d credits not conserved: sender %0d, in flight %0d", p, credits[p], inflight));
    end
  endfunction

  function automatic void observe_link();
    if (link_reset !== exp_link_reset) fail("link_reset differs from the link model");
    if (cfg.port_up !== exp_port_up) fail("port_up differs from the link model");
    if (crret.port_up !== cfg.port_up) fail("credit port_up differs");
    if (crret.valid) begin
      if (!cfg.port_up) fail("credit message while down");
      if (crret.count == 0) fail("credit count out of range");
      if (crret.pool && crret.vc != 0) fail("shared credit with a vc");
    end
    for (int s = 0; s < RX_EV_SLOTS; s++) begin
      if (cfg.rx_ev[s].valid) obs_ev[int'(cfg.rx_ev[s].code)][int'(cfg.rx_ev[s].vc)]++;
    end
  endfunction

  function automatic bit any_event();
    for (int s = 0; s < RX_EV_SLOTS; s++) begin
      if (cfg.rx_ev[s].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void link_step();
    case (link_model)
      0: if (!link_up) link_model = 1;
      1: if (link_up) link_model = 2;
      default: if (!link_up) link_model = 1;
    endcase
    exp_link_reset = (link_model == 0);
    exp_port_up    = (link_model == 2);
  endfunction

  // --------------------------------------------------------------------------
  // Random sender
  // --------------------------------------------------------------------------
  function automatic int pick_level();
    int level;
    do level = rnd(0, 3); while (!level_legal(level));
    return level;
  endfunction

  function automatic mr_head_t random_head(bit cls, int length);
    int dst_group;
    int dst_switch;
    int src_group;
    dst_group  = (rnd(0, 99) < head_mix) ? int'(cfg.my_group) : rnd(0, GROUPS - 1);
    dst_switch = (rnd(0, 1) == 0) ? int'(MY_SWITCH) : rnd(0, SWITCH_ENTRIES - 1);
    src_group  = (role_of(DUT_PORT) == 0) ? int'(cfg.my_group) : rnd(0, GROUPS - 1);
    return make_head(
        dst_group,
        dst_switch,
        rnd(
            0, ENDPOINT_ENTRIES - 1
        ),
        src_group,
        cls,
        length,
        1'(rnd(
            0, 1
        )),
        (rnd(
            0, 3
        ) == 0) ? int'(cfg.my_group) : rnd(
            0, GROUPS - 1
        ),
        1'(rnd(
            0, 1))
    );
  endfunction

  // Builds the next packet of a VC. With sender_errors set, packets may be
  // short, long, carry link errors or bad heads, or be lone stray flits.
  function automatic bit build_packet(int v);
    int       length;
    int       count;
    int       kind;
    int       p;
    mr_head_t h;
    flit_t    f;
    bit       stray;

    length = rnd(0, MAX_PKT_FLITS - 1);
    count  = length + 1;
    kind   = sender_errors ? rnd(0, 99) : 100;
    stray  = (kind < 4);
    if (kind >= 4 && kind < 10) count = rnd(1, MAX_PKT_FLITS);
    if (kind >= 10 && kind < 15) count = length + 1 + rnd(1, 3);
    if (stray) count = 1;

    p = SHARED;
    if (credits[v] - reserved[v] >= count) p = v;
    else if (credits[SHARED] - reserved[SHARED] < count) return 1'b0;

    h = random_head(1'(v >> 2), length);
    if (kind >= 15 && kind < 19) begin
      case (rnd(
          0, 3
      ))
        0: h.length = LEN_BITS'(rnd(MAX_PKT_FLITS, 15));
        1: h.cls = ~h.cls;
        2: h.dst_group = GROUP_BITS'(rnd(GROUPS, GROUP_ENTRIES - 1));
        default: h.src_group = h.src_group + 1'b1;
      endcase
    end
    send_pool[v] = (p == SHARED);
    reserved[p] += count;
    for (int i = 0; i < count; i++) begin
      f.valid = 1'b1;
      f.vc    = VC_BITS'(v);
      f.head  = (i == 0) && !stray;
      f.tail  = (i == count - 1);
      f.err   = sender_errors && (rnd(0, 99) < 3);
      f.pool  = (p == SHARED);
      f.data  = f.head ? head_flit(h) : rnd_data();
      send_flits[v].push_back(f);
    end
    return 1'b1;
  endfunction

  function automatic void abandon(int v);
    int p;
    p = send_pool[v] ? SHARED : v;
    reserved[p] -= send_flits[v].size();
    send_flits[v].delete();
  endfunction

  function automatic flit_t sender_pick();
    flit_t f;
    int    v;
    int    p;
    f.valid = 1'b0;
    if (!sender_on || !cfg.port_up || rnd(0, 99) >= send_pct) return f;
    v = (same_vc_pct != 0 && rnd(0, 99) < same_vc_pct) ? last_vc : rnd(0, NUM_VCS - 1);
    last_vc = v;
    if (!level_legal(int'(v[1:0]))) return f;
    if (send_flits[v].size() == 0 || (sender_errors && rnd(0, 99) < 2)) begin
      if (sender_stop) return f;
      abandon(v);
      if (!build_packet(v)) return f;
    end
    f = send_flits[v].pop_front();
    p = send_pool[v] ? SHARED : v;
    reserved[p]--;
    return f;
  endfunction

  function automatic bit sender_busy();
    for (int v = 0; v < NUM_VCS; v++) if (send_flits[v].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle process
  // --------------------------------------------------------------------------
  // Everything runs at the falling edge: outputs of the current cycle are
  // checked, inputs for the next rising edge are applied and the models
  // take the cycle. Tests change their controls a little after the rising
  // edge, so nothing races the edges.
  task automatic cycle_step();
    flit_t f;
    int    free_index;
    bit    port_up_now;
    bit    port_up_next;
    bit    port_fall;
    bit    fire;
    bit    advertise;

    cycle++;
    port_up_now = cfg.port_up;

    // The advertisement is taken in the first cycle with port_up high, with
    // the allocation of that cycle and the frees up to its end.
    advertise   = port_up_now && !port_up_prev;

    // outputs of this cycle
    observe_link();
    if (advertise) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        credits[p]  = 0;
        reserved[p] = 0;
        handed[p]   = 0;
        owed[p]     = 0;
      end
    end
    if (!port_up_now) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        credits[p]  = 0;
        reserved[p] = 0;
        owed[p]     = 0;
        handed[p]   = 0;
      end
      for (int v = 0; v < NUM_VCS; v++) send_flits[v].delete();
    end
    check_counters();
    observe_stream();
    observe_routes();

    // inputs of this cycle
    link_up = link_req;
    port_up_next = (link_model != 0) && link_up;
    crret.ready = (rnd(0, 99) < ready_pct);
    wr.free_valid = 1'b0;
    free_index = -1;
    if (frees_on) begin
      for (int i = 0; i < free_due.size(); i++) begin
        if (free_due[i] <= cycle && (free_index < 0 || free_due[i] < free_due[free_index]))
          free_index = i;
      end
    end
    if (free_index >= 0) begin
      wr.free_valid = 1'b1;
      wr.free_vc    = VC_BITS'(free_vc[free_index]);
      wr.free_pool  = free_pool[free_index];
      free_due.delete(free_index);
      free_vc.delete(free_index);
      free_pool.delete(free_index);
    end else begin
      wr.free_vc   = VC_BITS'($urandom);
      wr.free_pool = 1'($urandom);
    end

    if (dir_q.size() != 0) f = dir_q.pop_front();
    else f = sender_pick();
    in_valid        = f.valid;
    in_data         = f.valid ? f.data : rnd_data();
    in_vc           = f.valid ? f.vc : VC_BITS'($urandom);
    in_head         = f.valid ? f.head : 1'($urandom);
    in_tail         = f.valid ? f.tail : 1'($urandom);
    in_err          = f.valid ? f.err : 1'($urandom);
    in_pool         = f.valid ? f.pool : 1'($urandom);
    taken_prev      = in_valid && port_up_next && rst_n;
    taken_head_prev = in_head;

    if (metric_every > 0 && rnd(0, metric_every - 1) == 0) begin
      for (int p = 0; p < NUM_PORTS; p++)
      cong.metrics[p] = METRIC_BITS'((rnd(0, 1) == 0) ? rnd(0, 40) : rnd(0, 255));
    end

    cfg.tbl_wr_valid = 1'b0;
    if (table_writes.size() != 0) begin
      table_write_t t;
      t = table_writes.pop_front();
      if (t.bank == cfg.active_bank || t.bank == cfg.tbl_bank) fail("table write to a bank in use");
      cfg.tbl_wr_valid = 1'b1;
      cfg.tbl_wr_sel   = t.sel;
      cfg.tbl_wr_bank  = t.bank;
      cfg.tbl_wr_index = GROUP_BITS'(t.index);
      cfg.tbl_wr_data  = t.data;
      case (t.sel)
        TBL_GROUP:  group_table[t.bank][t.index] = t.data;
        TBL_SWITCH: switch_table[t.bank][t.index] = t.data[6:0];
        default:    endpoint_table[t.bank][t.index] = t.data[6:0];
      endcase
    end

    if (cand.valid) predict_route();

    // models take the cycle
    port_fall = port_up_now && !port_up_next;
    for (int v = 0; v < NUM_VCS; v++) begin
      fire = port_up_now && !port_fall && cfg.rx_timeout != 0 && ref_state[v] != S_IDLE
          && (cycle - ref_last[v] >= longint'(cfg.rx_timeout))
          && !(f.valid && int'(f.vc) == v);
      if (fire) begin
        if (ref_state[v] == S_OPEN) begin
          exp_close(v, 1'b1);
          add_event(EV_TRUNC_TIMEOUT, v);
        end
        ref_state[v] = S_IDLE;
      end
    end
    if (f.valid && port_up_next) ref_flit(f);
    if (port_fall) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (ref_state[v] == S_OPEN) begin
          exp_close(v, 1'b1);
          add_event(EV_TRUNC_DOWN, v);
        end
        ref_state[v] = S_IDLE;
      end
    end
    if (crret.valid && crret.ready) begin
      int p;
      p = pool_of(crret.pool, crret.vc);
      credits[p] += int'(crret.count);
      handed[p] += int'(crret.count);
      if (handed[p] > owed[p]) fail($sformatf("pool %0d got more credits than it was owed", p));
    end
    if (wr.free_valid) begin
      int p;
      p = pool_of(wr.free_pool, wr.free_vc);
      occupancy[p]--;
      total_occ--;
      if (port_up_now && !advertise) owed[p]++;
    end
    if (advertise) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        owed[p] = (occupancy[p] >= allocation_of(p)) ? 0 : allocation_of(p) - occupancy[p];
      end
    end
    link_step();
    port_up_prev = port_up_now;
  endtask

  always @(negedge clk) begin
    if (running) cycle_step();
  end

  // intake decisions settle once the inputs of the cycle are applied
  always @(negedge clk) begin
    #1;
    if (running && rst_n) begin
      cover_hold += int'(u_rx.hold_valid_q);
      cover_inband += int'(u_rx.end_inband);
      cover_inband_ovf += int'(u_rx.end_inband && u_rx.overflow);
      cover_trunc_now += int'(u_rx.trunc_now);
      cover_head_wait += int'(u_rx.head_wait);
      cover_trunc_later += int'(u_rx.trunc_valid && !u_rx.trunc_ahead);
      cover_full_msg += int'(crret.valid && crret.count == 15);
      cover_buf_full += int'(u_rx.buf_full);
      cover_fire_held += int'(u_rx.hold_valid_q && u_rx.fire[u_rx.hold_q.vc]);
    end
  end

  // --------------------------------------------------------------------------
  // Test tasks
  // --------------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic model_reset();
    for (int v = 0; v < NUM_VCS; v++) begin
      ref_state[v] = S_IDLE;
      exp_open[v]  = null;
      obs_open[v]  = null;
      exp_done[v].delete();
      send_flits[v].delete();
      ref_last[v] = 0;
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      credits[p]   = 0;
      reserved[p]  = 0;
      occupancy[p] = 0;
      owed[p]      = 0;
      handed[p]    = 0;
    end
    total_occ = 0;
    free_due.delete();
    free_vc.delete();
    free_pool.delete();
    route_q.delete();
    head_q.delete();
    dir_q.delete();
    for (int p = 0; p < NUM_PORTS; p++) hyst_bit[p] = 1'b0;
    link_model     = 0;
    taken_prev     = 1'b0;
    exp_port_up    = 1'b0;
    exp_link_reset = 1'b1;
    port_up_prev   = 1'b0;
    bank_prev      = 1'b0;
    tbl_bank_prev  = cfg.tbl_bank;
    rtreq_prev     = 1'b0;
  endtask

  task automatic send(flit_t f);
    dir_q.push_back(f);
    while (dir_q.size() != 0) tick();
  endtask

  task automatic send_flit(int vc, logic [FLIT_WIDTH-1:0] data, bit head, bit tail, bit err = 0,
                           bit pool = 1);
    flit_t f;
    f.valid = 1'b1;
    f.vc    = VC_BITS'(vc);
    f.data  = data;
    f.head  = head;
    f.tail  = tail;
    f.err   = err;
    f.pool  = pool;
    dir_q.push_back(f);
  endtask

  task automatic send_gap(int n);
    flit_t f;
    f.valid = 1'b0;
    repeat (n) dir_q.push_back(f);
  endtask

  task automatic flush_dir();
    while (dir_q.size() != 0) tick();
    tick(2);
  endtask

  // Sends one whole packet from the shared pool once its credits are there.
  task automatic send_packet(int vc, mr_head_t h, int flits = -1, int err_at = -1);
    int n;
    n = (flits < 0) ? int'(h.length) + 1 : flits;
    while (credits[SHARED] - reserved[SHARED] < n + 4) tick();
    for (int i = 0; i < n; i++) begin
      send_flit(vc, (i == 0) ? head_flit(h) : rnd_data(), i == 0, i == n - 1, i == err_at, 1'b1);
    end
    flush_dir();
  endtask

  task automatic table_write(mr_tbl_e tsel, bit bank, int index, logic [TBL_DATA_BITS-1:0] data);
    table_write_t t;
    t.sel   = tsel;
    t.bank  = bank;
    t.index = index;
    t.data  = data;
    table_writes.push_back(t);
  endtask

  function automatic logic [TBL_DATA_BITS-1:0] group_entry(bit v0, int p0, bit v1, int p1);
    mr_group_entry_t e;
    e        = '0;
    e.valid0 = v0;
    e.port0  = PORT_BITS'(p0);
    e.valid1 = v1;
    e.port1  = PORT_BITS'(p1);
    e.hops   = 2'($urandom);
    return e;
  endfunction

  function automatic logic [TBL_DATA_BITS-1:0] port_entry(bit v, int p);
    return TBL_DATA_BITS'({v, 6'(p)});
  endfunction

  // mostly ports of the array, sometimes one that does not exist
  function automatic int rnd_port();
    return (rnd(0, 9) == 0) ? rnd(NUM_PORTS, 63) : rnd(0, NUM_PORTS - 1);
  endfunction

  // Entries mostly point where the default roles make sense (endpoints on
  // port 0, switches on local ports), so that most heads are forwarded.
  task automatic fill_tables(bit bank);
    for (int g = 0; g < GROUPS; g++) begin
      table_write(TBL_GROUP, bank, g, group_entry(
                  rnd(0, 9) != 0, rnd_port(), rnd(0, 2) != 0, rnd_port()));
    end
    for (int s = 0; s < SWITCH_ENTRIES; s++) begin
      table_write(TBL_SWITCH, bank, s, port_entry(rnd(0, 9) != 0, (rnd(0, 2) != 0) ? 3 : rnd_port()
                  ));
    end
    for (int e = 0; e < ENDPOINT_ENTRIES; e++) begin
      table_write(TBL_ENDPOINT, bank, e, port_entry(
                  rnd(0, 9) != 0, (rnd(0, 2) != 0) ? 0 : rnd_port()));
    end
    while (table_writes.size() != 0) tick();
  endtask

  task automatic set_bank(bit bank);
    cfg.tbl_bank = bank;
    tick(2);
  endtask

  task automatic link_cycle(int down_cycles);
    link_req = 1'b0;
    tick(down_cycles);
    link_req = 1'b1;
    tick(2);
  endtask

  // Waits for the sender to finish, the buffer to drain and every credit to
  // come home, then checks streams, events and credits.
  task automatic drain(string name);
    int quiet;
    sender_stop = 1'b1;
    while (sender_busy() || dir_q.size() != 0) tick();
    sender_on   = 1'b0;
    sender_stop = 1'b0;
    frees_on    = 1'b1;
    ready_pct   = 100;
    quiet       = 0;
    while (quiet < 40) begin
      tick();
      if (crret.valid || free_due.size() != 0 || wr.wr_valid || wr.trunc_valid) quiet = 0;
      else quiet++;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (exp_done[v].size() != 0) fail($sformatf("%s: vc %0d has packets never written", name, v));
      if ((exp_open[v] == null) != (obs_open[v] == null))
        fail($sformatf("%s: vc %0d open packet differs", name, v));
    end
    for (int c = 0; c < NUM_CODES; c++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (exp_ev[c][v] != obs_ev[c][v])
          fail($sformatf(
               "%s: event %0d vc %0d seen %0d times, expected %0d",
               name,
               c,
               v,
               obs_ev[c][v],
               exp_ev[c][v]
               ));
      end
    end
    if (cfg.port_up) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (occupancy[p] != 0) fail($sformatf("%s: pool %0d not drained", name, p));
        if (credits[p] != allocation_of(p))
          fail($sformatf(
               "%s: pool %0d sender holds %0d credits of %0d", name, p, credits[p], allocation_of(p)
               ));
      end
    end
    $display("[%0d] %s done: %0d packets, %0d flits, %0d routes checked", cycle, name,
             packets_checked, flits_checked, routes_checked);
  endtask

  task automatic expect_event(mr_ev_code_e code, int vc, int base, int count);
    if (exp_ev[int'(code)][vc] - base != count)
      fail($sformatf(
           "directed case: event %0d vc %0d counted %0d, expected %0d",
           code,
           vc,
           exp_ev[int'(code)][vc] - base,
           count
           ));
  endtask

  task automatic run_random(string name, int cycles, bit errors_on);
    sender_on     = 1'b1;
    sender_errors = errors_on;
    tick(cycles);
    drain(name);
    sender_errors = 1'b0;
  endtask

  // checks one literal route result from the log
  task automatic expect_route_log(int index, mr_drop_e drop, int port, int vc);
    mr_route_t r;
    if (route_log.size() <= index) fail("directed route missing");
    r = route_log[index];
    if (r.drop != drop || (drop != DROP_UNROUTABLE && int'(r.out_port) != port)
        || (drop == DROP_NONE && int'(r.out_vc) != vc))
      fail($sformatf(
           "directed route %0d: drop %0d port %0d vc %0d, expected %0d %0d %0d",
           index,
           r.drop,
           r.out_port,
           r.out_vc,
           drop,
           port,
           vc
           ));
  endtask

  task automatic route_head(int vc, int dst_group, int dst_switch, int dst_endpoint, bit nonmin,
                            int inter, bit revised);
    mr_head_t h;
    int src_group;
    src_group = (role_of(DUT_PORT) == 0) ? int'(cfg.my_group) : 2;
    h = make_head(dst_group, dst_switch, dst_endpoint, src_group, 1'(vc >> 2), 0, nonmin, inter,
                  revised);
    send_packet(vc, h);
    tick(4);
  endtask

  // --------------------------------------------------------------------------
  // Adaptive routing
  // --------------------------------------------------------------------------
  function automatic logic [TBL_DATA_BITS-1:0] group_hops(bit v0, int p0, bit v1, int p1, int hops);
    mr_group_entry_t e;
    e      = group_entry(v0, p0, v1, p1);
    e.hops = 2'(hops);
    return e;
  endfunction

  // Writes every group below count into the bank that is not in use, with
  // the given entry except for the listed groups, then selects that bank.
  task automatic load_groups(int count, logic [TBL_DATA_BITS-1:0] others, int g_a = -1,
                             logic [TBL_DATA_BITS-1:0] e_a = '0, int g_b = -1,
                             logic [TBL_DATA_BITS-1:0] e_b = '0);
    bit bank;
    bank = !cfg.tbl_bank;
    for (int g = 0; g < count; g++) begin
      table_write(TBL_GROUP, bank, g, (g == g_a) ? e_a : (g == g_b) ? e_b : others);
    end
    while (table_writes.size() != 0) tick();
    set_bank(bank);
    tick(8);
  endtask

  task automatic adapt_head(int vc, int dst_group, bit ordered = 0, bit nonmin = 0,
                            bit revised = 0);
    mr_head_t h;
    int       src_group;
    src_group = (role_of(DUT_PORT) == 0) ? int'(cfg.my_group) : 2;
    h = make_head(dst_group, 0, 0, src_group, 1'(vc >> 2), 0, nonmin, 0, revised);
    h.ordered = ordered;
    send_packet(vc, h);
    tick(6);
  endtask

  task automatic set_metrics(int m0, int m1, int m2, int m3);
    cong.metrics[0] = METRIC_BITS'(m0);
    cong.metrics[1] = METRIC_BITS'(m1);
    cong.metrics[2] = METRIC_BITS'(m2);
    cong.metrics[3] = METRIC_BITS'(m3);
  endtask

  task automatic set_adapt(int bias, int hyst);
    cfg.adapt_bias = BIAS_BITS'(bias);
    cfg.adapt_hyst = BIAS_BITS'(hyst);
  endtask

  // checks one literal routed result from the log
  task automatic expect_adapt(int index, int port, int vc, bit nonmin, bit revised, bit has_alt,
                              int alt_port = 0, int alt_vc = 0);
    mr_route_t r;
    if (route_log.size() <= index) fail("adaptive route missing");
    r = route_log[index];
    if (r.drop != DROP_NONE || int'(r.out_port) != port || int'(r.out_vc) != vc
        || r.nonminimal != nonmin || r.revised != revised || r.has_alt != has_alt
        || (has_alt && (int'(r.alt_port) != alt_port || int'(r.alt_vc) != alt_vc)))
      fail($sformatf(
           {
             "adaptive route %0d: drop %0d port %0d vc %0d nonmin %0d revised %0d alt %0d %0d %0d,",
             " expected port %0d vc %0d nonmin %0d revised %0d alt %0d %0d %0d"
           },
           index,
           r.drop,
           r.out_port,
           r.out_vc,
           r.nonminimal,
           r.revised,
           r.has_alt,
           r.alt_port,
           r.alt_vc,
           port,
           vc,
           nonmin,
           revised,
           has_alt,
           alt_port,
           alt_vc
           ));
  endtask

  // A slot may hold the destination group, so a head is sure of one
  // candidate only.
  task automatic expect_offers(int index, int low, int high);
    if (offer_log.size() <= index) fail("adaptive head missing from the offer log");
    if (offer_log[index] < low || offer_log[index] > high)
      fail($sformatf(
           "adaptive head %0d saw %0d Valiant candidates, expected %0d to %0d",
           index,
           offer_log[index],
           low,
           high
           ));
  endtask

  task automatic test_adaptive();
    int base;
    int offers;
    int distinct;
    int low;
    int high;
    logic [TBL_DATA_BITS-1:0] valiant_entry;

    // ports: 0 endpoint, 1 this input, 2 global, 3 local
    metric_every = 0;
    set_metrics(0, 0, 0, 0);
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    cfg.port_mask = '0;
    valiant_entry = group_hops(1, 3, 0, 0, 1);
    load_groups(GROUPS, valiant_entry, 2, group_hops(1, 2, 0, 0, 1));

    // first local hop: minimal on G0 or revised on L1
    base   = route_log.size();
    offers = offer_log.size();
    set_adapt(32, 8);
    adapt_head(0, 2);
    set_metrics(0, 0, 200, 0);
    set_adapt(0, 8);
    adapt_head(0, 2);
    set_metrics(0, 0, 10, 0);
    set_adapt(0, 20);
    adapt_head(0, 2);
    // a difference of exactly ADAPT_HYST holds the bit both ways
    set_metrics(0, 0, 0, 0);
    set_adapt(20, 20);
    adapt_head(0, 2);
    set_metrics(0, 0, 0, 0);
    set_adapt(40, 20);
    adapt_head(0, 2);
    set_metrics(0, 0, 30, 0);
    set_adapt(20, 20);
    adapt_head(0, 2);
    set_metrics(0, 0, 40, 0);
    adapt_head(0, 2);
    // the Valiant cost counts the hops of both entries
    set_metrics(0, 0, 115, 50);
    set_adapt(0, 10);
    adapt_head(4, 2);
    set_metrics(0, 0, 89, 50);
    adapt_head(4, 2);
    // ordered, revised and nonminimal heads keep the minimal rule
    set_metrics(0, 0, 200, 0);
    set_adapt(0, 8);
    adapt_head(0, 2, 1);
    adapt_head(0, 2, 0, 0, 1);
    // bias wins over a congested minimal port
    set_adapt(1023, 8);
    adapt_head(0, 2);
    // masked Valiant port
    set_adapt(0, 8);
    cfg.port_mask = 4'b1000;
    adapt_head(0, 2);
    cfg.port_mask = '0;
    expect_adapt(base + 0, 2, 0, 0, 0, 1, 3, 1);
    expect_adapt(base + 1, 3, 1, 1, 1, 0);
    expect_adapt(base + 2, 3, 1, 1, 1, 0);
    expect_adapt(base + 3, 3, 1, 1, 1, 0);
    expect_adapt(base + 4, 2, 0, 0, 0, 1, 3, 1);
    expect_adapt(base + 5, 2, 0, 0, 0, 1, 3, 1);
    expect_adapt(base + 6, 2, 0, 0, 0, 1, 3, 1);
    expect_adapt(base + 7, 3, 5, 1, 1, 0);
    expect_adapt(base + 8, 2, 4, 0, 0, 1, 3, 5);
    expect_adapt(base + 9, 2, 0, 0, 0, 0);
    expect_adapt(base + 10, 2, 0, 0, 1, 0);
    expect_adapt(base + 11, 2, 0, 0, 0, 1, 3, 1);
    expect_adapt(base + 12, 2, 0, 0, 0, 0);
    for (int i = 0; i < 10; i++) expect_offers(offers + i, 1, 2);
    expect_offers(offers + 10, 0, 0);
    drain("adaptive first hop");

    // source switch: two minimal ports, one hysteresis bit each
    cfg.roles = {2'd1, 2'd2, 2'd0, 2'd1};
    load_groups(GROUPS, group_hops(1, 0, 0, 0, 1), 4, group_hops(1, 2, 1, 3, 1));
    base = route_log.size();
    set_adapt(1000, 30);
    set_metrics(0, 0, 100, 50);
    adapt_head(0, 4);
    set_metrics(0, 0, 50, 50);
    adapt_head(0, 4);
    set_adapt(0, 30);
    set_metrics(0, 0, 20, 100);
    adapt_head(0, 4);
    set_metrics(0, 0, 200, 100);
    adapt_head(0, 4);
    set_metrics(0, 0, 20, 100);
    adapt_head(0, 4);
    set_metrics(0, 0, 100, 20);
    adapt_head(0, 4);
    // equal costs when the hop count is zero
    load_groups(GROUPS, group_hops(1, 0, 0, 0, 1), 4, group_hops(1, 2, 1, 3, 0));
    set_adapt(1000, 30);
    set_metrics(0, 0, 100, 50);
    adapt_head(0, 4);
    expect_adapt(base + 0, 3, 0, 0, 0, 1, 0, 0);
    expect_adapt(base + 1, 2, 0, 0, 0, 1, 0, 0);
    expect_adapt(base + 2, 2, 0, 0, 0, 1, 0, 0);
    expect_adapt(base + 3, 0, 0, 1, 0, 0);
    expect_adapt(base + 4, 2, 0, 0, 0, 1, 0, 0);
    expect_adapt(base + 5, 0, 0, 1, 0, 0);
    expect_adapt(base + 6, 2, 0, 0, 0, 1, 0, 0);
    drain("adaptive source switch");

    // Fewer than three groups: every packet minimal. With three, the one
    // legal intermediate group.
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    set_metrics(0, 0, 200, 0);
    set_adapt(0, 8);
    cfg.my_group = 9'd0;
    cfg.group_count = 10'd2;
    load_groups(2, valiant_entry, 1, group_hops(1, 2, 0, 0, 1));
    base   = route_log.size();
    offers = offer_log.size();
    adapt_head(0, 1);
    expect_adapt(base, 2, 0, 0, 0, 0);
    if (offer_log.size() != offers) fail("adaptive head with two groups");
    cfg.group_count = 10'd1;
    tick(8);
    adapt_head(0, 0);
    if (offer_log.size() != offers) fail("adaptive head with one group");
    cfg.my_group = 9'd1;
    cfg.group_count = 10'd3;
    set_metrics(0, 0, 0, 0);
    set_adapt(32, 8);
    load_groups(3, group_hops(1, 2, 0, 0, 1));
    base = route_log.size();
    for (int i = 0; i < 12; i++) adapt_head(0, (i % 2) * 2);
    for (int i = 0; i < 12; i++) begin
      if (route_log[base+i].has_alt)
        fail($sformatf(
             "three groups: head %0d has an alternate on its minimal port %0d",
             i,
             route_log[base+i].alt_port
             ));
    end
    // A second global port that is cheaper takes the minimal route, and the
    // one legal intermediate group becomes the alternate on port 2.
    cfg.roles = {2'd2, 2'd2, 2'd1, 2'd0};
    set_metrics(0, 0, 20, 0);
    load_groups(3, group_hops(1, 2, 1, 3, 1));
    base = route_log.size();
    for (int i = 0; i < 12; i++) adapt_head(0, (i % 2) * 2);
    for (int i = 0; i < 12; i++) begin
      if (route_log[base+i].alt_inter_group != GROUP_BITS'(2 - (i % 2) * 2)
          || !route_log[base+i].has_alt || route_log[base+i].out_port != 3
          || route_log[base+i].alt_port != 2)
        fail($sformatf(
             "three groups: head %0d on port %0d has alternate %0d on port %0d through group %0d",
             i,
             route_log[base+i].out_port,
             route_log[base+i].has_alt,
             route_log[base+i].alt_port,
             route_log[base+i].alt_inter_group
             ));
    end
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    drain("two and three groups");

    // 512 groups: draws spread over the whole range
    cfg.my_group = 9'd5;
    cfg.group_count = 10'd512;
    set_metrics(0, 0, 200, 0);
    set_adapt(0, 8);
    load_groups(GROUP_ENTRIES, valiant_entry, 2, group_hops(1, 2, 0, 0, 1));
    for (int g = 0; g < GROUP_ENTRIES; g++) seen_group[g] = 1'b0;
    for (int i = 0; i < 150; i++) adapt_head(0, 2);
    distinct = 0;
    low = GROUP_ENTRIES;
    high = 0;
    for (int g = 0; g < GROUP_ENTRIES; g++) begin
      if (seen_group[g]) begin
        distinct++;
        if (g < low) low = g;
        if (g > high) high = g;
      end
    end
    $display("512 groups: %0d distinct Valiant groups from %0d to %0d", distinct, low, high);
    if (distinct < 100 || low > 40 || high < 470) fail("Valiant draws do not cover 512 groups");
    drain("512 groups");

    // bank swap between back-to-back heads, then refetch from the new bank
    cfg.group_count = GCOUNT_BITS'(GROUPS);
    load_groups(GROUPS, group_hops(1, 3, 1, 2, 2), 2, group_hops(1, 2, 0, 0, 1));
    load_groups(GROUPS, valiant_entry, 2, group_hops(1, 2, 0, 0, 1));
    offers = offer_log.size();
    while (credits[SHARED] < 20) tick();
    for (int i = 0; i < 8; i++) begin
      mr_head_t h;
      h = make_head(2, 0, 0, 2, 0, 0, 0, 0, 0);
      h.ordered = 1'b0;
      send_flit(0, head_flit(h), 1, 1);
    end
    while (dir_q.size() != 4) tick();
    cfg.tbl_bank = !cfg.tbl_bank;
    flush_dir();
    tick(10);
    adapt_head(0, 2);
    if (offer_log.size() != offers + 9) fail("bank swap: adaptive heads missing");
    for (int i = 0; i < 8; i++) begin
      if (offer_log[offers+i] == 0) cover_adapt[12]++;
    end
    expect_offers(offers + 8, 1, 2);

    // a zero seed still draws
    cfg.lfsr_seed = '0;
    cfg.lfsr_load = 1'b1;
    tick();
    cfg.lfsr_load = 1'b0;
    for (int i = 0; i < 4; i++) adapt_head(0, 2);
    expect_offers(offers + 12, 1, 2);
    drain("adaptive bank swap");
    set_metrics(0, 0, 0, 0);
    set_adapt(32, 8);
    set_bank(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_link_reset();
    // link_up stays high through reset, so the port must wait for it to drop
    link_req = 1'b1;
    tick(20);
    if (!link_reset || cfg.port_up) fail("link left reset without link_up low");
    link_req = 1'b0;
    tick(3);
    if (link_reset) fail("link_reset held after link_up low");
    link_req = 1'b1;
    tick(3);
    if (!cfg.port_up) fail("port did not come up");
    tick(200);
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (credits[p] != allocation_of(p)) fail($sformatf("pool %0d advertised %0d", p, credits[p]));
    end
    $display("[%0d] link reset and advertisement done", cycle);
  endtask

  task automatic test_routes();
    int base;
    mr_group_entry_t e;
    // ports: 0 endpoint, 1 this input, 2 global, 3 local
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    cfg.port_mask = '0;
    fill_tables(1'b1);
    set_bank(1'b1);
    fill_tables(1'b0);
    table_write(TBL_GROUP, 0, 2, group_entry(1, 2, 1, 3));
    table_write(TBL_GROUP, 0, 4, group_entry(1, 3, 1, 2));
    table_write(TBL_GROUP, 0, 6, group_entry(1, 5, 1, 2));
    table_write(TBL_GROUP, 0, 7, group_entry(0, 2, 0, 3));
    table_write(TBL_GROUP, 0, 1, group_entry(1, 2, 1, 3));
    table_write(TBL_GROUP, 0, 0, group_entry(1, 2, 0, 0));
    table_write(TBL_SWITCH, 0, 9, port_entry(1, 3));
    table_write(TBL_SWITCH, 0, 10, port_entry(1, 2));
    table_write(TBL_SWITCH, 0, 11, port_entry(0, 3));
    table_write(TBL_ENDPOINT, 0, 7, port_entry(1, 0));
    table_write(TBL_ENDPOINT, 0, 8, port_entry(1, 3));
    while (table_writes.size() != 0) tick();
    set_bank(1'b0);
    table_write(TBL_GROUP, 1, 2, group_entry(1, 3, 1, 2));
    while (table_writes.size() != 0) tick();

    base = route_log.size();
    route_head(0, 5, 3, 7, 0, 0, 0);  // eject
    route_head(1, 5, 9, 0, 0, 0, 0);  // destination local
    route_head(1, 5, 10, 0, 0, 0, 0);  // destination to global
    route_head(1, 5, 11, 0, 0, 0, 0);  // invalid entry
    route_head(0, 5, 3, 8, 0, 0, 0);  // eject to local
    route_head(0, 2, 0, 0, 0, 0, 0);  // source global
    route_head(3, 2, 0, 0, 0, 0, 0);  // source global from L3
    route_head(0, 4, 0, 0, 0, 0, 0);  // source local L0 from L0
    route_head(0, 4, 0, 0, 0, 0, 1);  // revised, L1
    route_head(1, 4, 0, 0, 1, 5, 0);  // intermediate local L2
    route_head(0, 6, 0, 0, 1, 2, 0);  // Valiant source to group 2
    route_head(4, 6, 0, 0, 0, 0, 0);  // port 5 does not exist
    route_head(0, 7, 0, 0, 0, 0, 0);  // no valid entry
    route_head(5, 0, 0, 0, 1, 5, 0);  // intermediate global G1
    route_head(7, 0, 0, 0, 1, 5, 0);  // G1 from L3
    expect_route_log(base + 0, DROP_NONE, 0, 0);
    expect_route_log(base + 1, DROP_NONE, 3, 3);
    expect_route_log(base + 2, DROP_UNROUTABLE, 0, 0);
    expect_route_log(base + 3, DROP_UNROUTABLE, 0, 0);
    expect_route_log(base + 4, DROP_UNROUTABLE, 0, 0);
    expect_route_log(base + 5, DROP_NONE, 2, 0);
    expect_route_log(base + 6, DROP_NO_LEVEL, 2, 0);
    expect_route_log(base + 7, DROP_NO_LEVEL, 3, 0);
    expect_route_log(base + 8, DROP_NONE, 3, 1);
    expect_route_log(base + 9, DROP_NONE, 3, 2);
    expect_route_log(base + 10, DROP_NONE, 2, 0);
    expect_route_log(base + 11, DROP_NONE, 2, 4);
    expect_route_log(base + 12, DROP_UNROUTABLE, 0, 0);
    expect_route_log(base + 13, DROP_NONE, 2, 5);
    expect_route_log(base + 14, DROP_NO_LEVEL, 2, 0);

    // masked and off ports
    base = route_log.size();
    cfg.port_mask = 4'b0100;
    route_head(0, 1, 0, 0, 0, 0, 1);
    cfg.port_mask = 4'b1100;
    route_head(0, 1, 0, 0, 0, 0, 1);
    cfg.port_mask = '0;
    cfg.roles = {2'd1, 2'd3, 2'd1, 2'd0};
    route_head(0, 2, 0, 0, 0, 0, 1);
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    expect_route_log(base + 0, DROP_NONE, 3, 1);
    expect_route_log(base + 1, DROP_UNROUTABLE, 0, 0);
    expect_route_log(base + 2, DROP_NONE, 3, 1);

    // global input: G1 may only climb to L3
    base = route_log.size();
    cfg.roles = {2'd1, 2'd2, 2'd2, 2'd0};
    route_head(1, 5, 9, 0, 0, 0, 0);
    route_head(1, 2, 0, 0, 0, 0, 0);
    route_head(1, 4, 0, 0, 1, 5, 0);
    route_head(0, 4, 0, 0, 1, 5, 0);
    route_head(0, 4, 0, 0, 0, 0, 1);
    expect_route_log(base + 0, DROP_NONE, 3, 3);
    expect_route_log(base + 1, DROP_NO_LEVEL, 2, 0);
    expect_route_log(base + 2, DROP_NO_LEVEL, 3, 0);
    expect_route_log(base + 3, DROP_NONE, 3, 2);
    expect_route_log(base + 4, DROP_NO_LEVEL, 3, 0);

    // endpoint input injects at any rank
    base = route_log.size();
    cfg.roles = {2'd1, 2'd2, 2'd0, 2'd0};
    route_head(0, 4, 0, 0, 0, 0, 0);
    route_head(0, 5, 3, 7, 0, 0, 0);
    expect_route_log(base + 0, DROP_NONE, 3, 0);
    expect_route_log(base + 1, DROP_NONE, 0, 0);

    // bank swap between heads, back to back and spaced
    base = route_log.size();
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    route_head(0, 2, 0, 0, 0, 0, 0);
    cfg.tbl_bank = 1'b1;
    route_head(0, 2, 0, 0, 0, 0, 1);
    cfg.tbl_bank = 1'b0;
    while (credits[SHARED] < 8) tick();
    send_flit(0, head_flit(make_head(2, 0, 0, 2, 0, 0, 0, 0, 1)), 1, 1);
    send_flit(1, head_flit(make_head(2, 0, 0, 2, 0, 0, 0, 0, 1)), 1, 1);
    send_flit(2, head_flit(make_head(2, 0, 0, 2, 0, 0, 0, 0, 1)), 1, 1);
    while (dir_q.size() != 1) tick();
    cfg.tbl_bank = 1'b1;
    flush_dir();
    tick(6);
    expect_route_log(base + 0, DROP_NONE, 2, 0);
    expect_route_log(base + 1, DROP_NONE, 3, 1);
    e = group_table[1][2];
    if (route_log[base+2].out_port != 2 || route_log[base+4].out_port != 3 || e.port0 != 3)
      fail("bank swap between back-to-back heads");
    set_bank(1'b0);
    drain("directed routes");
  endtask

  task automatic test_errors();
    int       b;
    mr_head_t h;
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};
    frees_on = 1'b1;

    // bad heads of each kind, each followed by its body
    b = exp_ev[EV_BAD_HEAD][2];
    h = make_head(1, 0, 0, 2, 0, 9, 0, 0, 0);
    send_packet(2, h, 4);
    h = make_head(1, 0, 0, 2, 1, 2, 0, 0, 0);
    send_packet(2, h);
    h = make_head(GROUPS, 0, 0, 2, 0, 2, 0, 0, 0);
    send_packet(2, h);
    expect_event(EV_BAD_HEAD, 2, b, 3);
    cfg.roles = {2'd1, 2'd2, 2'd2, 2'd0};
    b = exp_ev[EV_BAD_HEAD][2];
    h = make_head(1, 0, 0, 2, 0, 2, 0, 0, 0);
    send_packet(2, h);
    expect_event(EV_BAD_HEAD, 2, b, 1);
    cfg.roles = {2'd1, 2'd2, 2'd0, 2'd0};
    b = exp_ev[EV_BAD_HEAD][0];
    h = make_head(1, 0, 0, 4, 0, 2, 0, 0, 0);
    send_packet(0, h);
    h = make_head(1, 0, 0, 5, 0, 2, 0, 0, 0);
    send_packet(0, h);
    expect_event(EV_BAD_HEAD, 0, b, 1);
    cfg.roles = {2'd1, 2'd2, 2'd3, 2'd0};
    b = exp_ev[EV_BAD_HEAD][0];
    h = make_head(1, 0, 0, 4, 0, 1, 0, 0, 0);
    send_packet(0, h);
    expect_event(EV_BAD_HEAD, 0, b, 1);
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};

    // long and short packets
    b = exp_ev[EV_LEN_LONG][1];
    send_packet(1, make_head(1, 0, 0, 2, 0, 2, 0, 0, 0), 6);
    send_packet(1, make_head(1, 0, 0, 2, 0, 0, 0, 0, 0), 3);
    expect_event(EV_LEN_LONG, 1, b, 2);
    b = exp_ev[EV_LEN_SHORT][1];
    send_packet(1, make_head(1, 0, 0, 2, 0, 6, 0, 0, 0), 3);
    send_packet(1, make_head(1, 0, 0, 2, 0, 3, 0, 0, 0), 1);
    expect_event(EV_LEN_SHORT, 1, b, 2);

    // link errors, once per packet
    b = exp_ev[EV_LINK_ERR][3];
    send_packet(3, make_head(1, 0, 0, 2, 0, 4, 0, 0, 0), -1, 2);
    send_packet(3, make_head(1, 0, 0, 2, 0, 0, 0, 0, 0), -1, 0);
    expect_event(EV_LINK_ERR, 3, b, 2);

    // stray flits
    b = exp_ev[EV_STRAY_FLIT][5];
    while (credits[SHARED] < 8) tick();
    send_flit(5, rnd_data(), 0, 0);
    send_flit(5, rnd_data(), 0, 1);
    flush_dir();
    expect_event(EV_STRAY_FLIT, 5, b, 2);

    // head on an open VC, with a gap, then back to back through the hold
    b = exp_ev[EV_LEN_SHORT][6];
    while (credits[SHARED] < 40) tick();
    send_flit(6, head_flit(make_head(1, 0, 0, 2, 1, 4, 0, 0, 0)), 1, 0);
    send_flit(6, rnd_data(), 0, 0);
    send_gap(3);
    send_flit(6, head_flit(make_head(1, 0, 0, 2, 1, 3, 0, 0, 0)), 1, 0);
    send_flit(7, head_flit(make_head(1, 0, 0, 2, 1, 2, 0, 0, 0)), 1, 0);
    send_flit(6, head_flit(make_head(1, 0, 0, 2, 1, 2, 0, 0, 0)), 1, 0);
    send_flit(6, head_flit(make_head(1, 0, 0, 2, 1, 2, 0, 0, 0)), 1, 0);
    send_flit(7, rnd_data(), 0, 0);
    send_flit(6, rnd_data(), 0, 0);
    send_flit(6, rnd_data(), 0, 1);
    send_flit(7, rnd_data(), 0, 1);
    flush_dir();
    expect_event(EV_LEN_SHORT, 6, b, 3);
    drain("directed errors");
  endtask

  task automatic test_overflow();
    int b;
    int n;
    // stop frees and credit returns, use up the reserve of VC 2, then cheat
    frees_on  = 1'b0;
    ready_pct = 0;
    tick(4);
    b = exp_ev[EV_POOL_OVF][2];
    n = credits[2];
    for (int i = 0; i < n; i++)
      send_flit(2, (i % 3 == 0) ? head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)) : rnd_data(),
                i % 3 == 0, i % 3 == 2, 0, 0);
    flush_dir();
    if (n % 3 != 0) fail("reserve not a multiple of three");
    // a middle flit, a tail and a head overflow
    send_flit(2, head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)), 1, 0, 0, 1);
    send_flit(2, rnd_data(), 0, 0, 0, 0);
    send_flit(2, rnd_data(), 0, 1, 0, 0);
    send_flit(2, head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)), 1, 0, 0, 0);
    send_flit(2, rnd_data(), 0, 0, 0, 1);
    send_flit(2, rnd_data(), 0, 1, 0, 1);
    flush_dir();
    expect_event(EV_POOL_OVF, 2, b, 3);

    // A tail that overflows while the next head of its VC is in the hold
    // register. The head waits there because it truncates the open packet.
    b = exp_ev[EV_POOL_OVF][2];
    n = cover_inband_ovf;
    send_flit(2, head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)), 1, 0, 0, 1);
    send_flit(2, head_flit(make_head(1, 0, 0, 2, 0, 1, 0, 0, 0)), 1, 0, 0, 1);
    send_flit(2, rnd_data(), 0, 1, 0, 0);
    flush_dir();
    expect_event(EV_POOL_OVF, 2, b, 1);
    if (cover_inband_ovf == n) fail("overflowing tail did not end the held packet");
    frees_on  = 1'b1;
    ready_pct = 70;
    drain("overflow");
  endtask

  task automatic test_timeout();
    int b;
    cfg.rx_timeout = 16'd12;
    b = exp_ev[EV_TRUNC_TIMEOUT][1];
    while (credits[SHARED] < 30) tick();
    // gap of exactly the timeout survives, one more cycle does not
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 3, 0, 0, 0)), 1, 0);
    send_gap(11);
    send_flit(1, rnd_data(), 0, 0);
    send_gap(12);
    send_flit(1, rnd_data(), 0, 0);
    send_flit(1, rnd_data(), 0, 1);
    // dropped packet times out silently
    send_flit(3, head_flit(make_head(1, 0, 0, 2, 1, 3, 0, 0, 0)), 1, 0);
    send_gap(20);
    send_flit(3, rnd_data(), 0, 1);
    flush_dir();
    tick(20);
    expect_event(EV_TRUNC_TIMEOUT, 1, b, 1);
    expect_event(EV_TRUNC_TIMEOUT, 3, 0, 0);
    drain("timeout");

    // Timeouts of VCs 0 to 3 wait while heads on the open VCs 4 to 7 take
    // the trunc port, and a new head on VC 0 must wait for the late trunc.
    while (credits[SHARED] < 40) tick();
    b = cover_head_wait;
    for (int v = 4; v < 8; v++) send_flit(v, head_flit(make_head(1, 0, 0, 2, 1, 8, 0, 0, 0)), 1, 0);
    for (int v = 0; v < 4; v++) send_flit(v, head_flit(make_head(1, 0, 0, 2, 0, 8, 0, 0, 0)), 1, 0);
    for (int v = 4; v < 8; v++) send_flit(v, rnd_data(), 0, 0);
    send_gap(4);
    for (int v = 4; v < 8; v++) send_flit(v, head_flit(make_head(1, 0, 0, 2, 1, 8, 0, 0, 0)), 1, 0);
    send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 0, 0, 0, 0)), 1, 1);
    flush_dir();
    tick(30);
    if (cover_head_wait == b) fail("head did not wait for the trunc of its VC");
    drain("late trunc ahead of a head");

    // With the timeout off, a packet stays open past the range of the timer.
    // A timeout written while the timer is saturated then fires at once.
    cfg.rx_timeout = 16'd0;
    b = exp_ev[EV_TRUNC_TIMEOUT][1];
    while (credits[SHARED] < 30) tick();
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)), 1, 0);
    flush_dir();
    tick(70000);
    if (u_rx.vc_timer_q[1] != '1) fail("intake timer not saturated");
    send_flit(1, rnd_data(), 0, 0);
    send_flit(1, rnd_data(), 0, 1);
    flush_dir();
    expect_event(EV_TRUNC_TIMEOUT, 1, b, 0);
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 2, 0, 0, 0)), 1, 0);
    flush_dir();
    tick(70000);
    cfg.rx_timeout = 16'hffff;
    tick(4);
    expect_event(EV_TRUNC_TIMEOUT, 1, b, 1);
    cfg.rx_timeout = 16'd0;
    drain("timeout off and saturated timer");

    // timeouts under random traffic
    cfg.rx_timeout = 16'd6;
    send_pct = 10;
    run_random("random with timeouts", 4000, 1'b1);
    send_pct = 80;
    cfg.rx_timeout = 16'd0;

    test_timeout_one();
  endtask

  // With RX_TIMEOUT 1, a head that intake holds for a cycle times out in
  // the next cycle all the same, and the flit after a one-cycle gap is a
  // stray. The head is held once because it ends an open packet of its VC
  // and once because the timeout truncation of its VC is pending.
  task automatic test_timeout_one();
    int timeout_base;
    int short_base;
    int stray_base;
    int wait_base;
    int held_base;

    cfg.rx_timeout = 16'd1;
    while (credits[SHARED] < 30) tick();

    // head ends the open packet
    timeout_base = exp_ev[EV_TRUNC_TIMEOUT][1];
    short_base   = exp_ev[EV_LEN_SHORT][1];
    stray_base   = exp_ev[EV_STRAY_FLIT][1];
    held_base    = cover_fire_held;
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 3, 0, 0, 0)), 1, 0);
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 1, 0, 0, 0)), 1, 0);
    send_gap(1);
    send_flit(1, rnd_data(), 0, 1);
    flush_dir();
    tick(4);
    expect_event(EV_LEN_SHORT, 1, short_base, 1);
    expect_event(EV_TRUNC_TIMEOUT, 1, timeout_base, 1);
    expect_event(EV_STRAY_FLIT, 1, stray_base, 1);
    if (cover_fire_held == held_base) fail("timeout one: the ending head was not held");
    drain("timeout one after a head that ends a packet");

    // head waits for the pending truncation of its VC
    while (credits[SHARED] < 30) tick();
    timeout_base = exp_ev[EV_TRUNC_TIMEOUT][1];
    stray_base   = exp_ev[EV_STRAY_FLIT][1];
    wait_base    = cover_head_wait;
    held_base    = cover_fire_held;
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 3, 0, 0, 0)), 1, 0);
    send_gap(1);
    send_flit(1, head_flit(make_head(1, 0, 0, 2, 0, 1, 0, 0, 0)), 1, 0);
    send_gap(1);
    send_flit(1, rnd_data(), 0, 1);
    flush_dir();
    tick(4);
    expect_event(EV_TRUNC_TIMEOUT, 1, timeout_base, 2);
    expect_event(EV_STRAY_FLIT, 1, stray_base, 1);
    if (cover_head_wait == wait_base) fail("timeout one: the head did not wait for the trunc");
    if (cover_fire_held == held_base) fail("timeout one: the waiting head was not held");
    drain("timeout one after a head that waits for a trunc");

    // Random runs of the two cases, with gaps of 0 to 2 cycles after the
    // held head and flits of another VC between.
    held_base = cover_fire_held;
    for (int i = 0; i < 200; i++) begin
      int v;
      int other;
      int length;
      v     = pick_level();
      other = pick_level() + 4;
      while (credits[SHARED] < 30) tick();
      send_flit(v, head_flit(make_head(1, 0, 0, 2, 0, 7, 0, 0, 0)), 1, 0);
      repeat (rnd(0, 2)) send_flit(v, rnd_data(), 0, 0);
      if (rnd(0, 1) == 0) send_gap(1);
      length = rnd(1, 7);
      send_flit(v, head_flit(make_head(1, 0, 0, 2, 0, length, 0, 0, 0)), 1, 0);
      if (rnd(0, 2) == 0) begin
        send_flit(other, head_flit(make_head(1, 0, 0, 2, 1, 0, 0, 0, 0)), 1, 1);
      end else begin
        send_gap(rnd(0, 2));
      end
      for (int k = 0; k < length; k++) send_flit(v, rnd_data(), 0, k == length - 1);
      flush_dir();
    end
    if (cover_fire_held - held_base < 50)
      fail($sformatf("timeout one: %0d held heads timed out", cover_fire_held - held_base));
    drain("timeout one, random cases");

    // random traffic, heads often held behind truncations
    send_pct    = 60;
    same_vc_pct = 60;
    run_random("random with timeout one", 4000, 1'b1);
    send_pct    = 80;
    same_vc_pct = 0;
    cfg.rx_timeout = 16'd0;
  endtask

  task automatic test_link_down();
    int b;
    b = exp_ev[EV_TRUNC_DOWN][0] + exp_ev[EV_TRUNC_DOWN][4];
    while (credits[SHARED] < 30) tick();
    send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 5, 0, 0, 0)), 1, 0);
    send_flit(4, head_flit(make_head(1, 0, 0, 2, 1, 5, 0, 0, 0)), 1, 0);
    send_flit(0, rnd_data(), 0, 0);
    send_flit(5, head_flit(make_head(1, 0, 0, 2, 0, 5, 0, 0, 0)), 1, 0);
    send_flit(4, rnd_data(), 0, 0);
    flush_dir();
    link_cycle(6);
    if (exp_ev[EV_TRUNC_DOWN][0] + exp_ev[EV_TRUNC_DOWN][4] - b != 2) fail("link down truncs");
    drain("link down");

    // a short drop with every VC open, then a head on the VC truncated last
    while (credits[SHARED] < 30) tick();
    for (int v = 0; v < NUM_VCS; v++) begin
      send_flit(v, head_flit(make_head(1, 0, 0, 2, 1'(v >> 2), 6, 0, 0, 0)), 1, 0);
    end
    flush_dir();
    link_req = 1'b0;
    tick();
    link_req = 1'b1;
    while (credits[SHARED] < 2) tick();
    send_flit(7, head_flit(make_head(1, 0, 0, 2, 1, 0, 0, 0, 0)), 1, 1);
    flush_dir();
    drain("link drop with every VC open");

    // link flaps in random traffic, with frees running through them
    send_pct = 90;
    sender_on = 1'b1;
    sender_errors = 1'b1;
    for (int i = 0; i < 12; i++) begin
      tick(rnd(100, 600));
      link_cycle(rnd(1, 30));
    end
    drain("random with link flaps");
    sender_errors = 1'b0;
  endtask

  // A one-flit packet in the cycle link_up is first seen low is ignored, and
  // one in the cycle it is first seen high is taken and overflows its pool.
  task automatic test_link_edges();
    int trunc_base;
    int short_base;
    int ovf_base;

    // falling edge with a packet open on VC 0
    while (credits[SHARED] < 30) tick();
    send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 5, 0, 0, 0)), 1, 0);
    send_flit(0, rnd_data(), 0, 0);
    flush_dir();
    trunc_base = exp_ev[EV_TRUNC_DOWN][0];
    short_base = exp_ev[EV_LEN_SHORT][0];
    link_req   = 1'b0;
    send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 0, 0, 0, 0)), 1, 1);
    tick();
    if (dir_q.size() != 0) fail("falling-edge flit not driven");
    if (cfg.rx_flit_in || cfg.rx_pkt_in) fail("flit taken in the first down cycle");
    tick(6);
    expect_event(EV_TRUNC_DOWN, 0, trunc_base, 1);
    expect_event(EV_LEN_SHORT, 0, short_base, 0);

    // rising edge, once with each pool
    for (int pool = 0; pool < 2; pool++) begin
      ovf_base = exp_ev[EV_POOL_OVF][0];
      link_req = 1'b1;
      send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 0, 0, 0, 0)), 1, 1, 0, 1'(pool));
      tick();
      if (dir_q.size() != 0) fail("rising-edge flit not driven");
      if (!cfg.rx_flit_in || !cfg.rx_pkt_in) fail("flit ignored in the first up cycle");
      tick(3);
      expect_event(EV_POOL_OVF, 0, ovf_base, 1);
      if (pool == 0) begin
        link_req = 1'b0;
        tick(5);
      end
    end
    drain("link edges");
  endtask

  // A PORT_CREDIT write taken in the cycle before link_up is first seen high
  // reaches the allocation at the end of that cycle, as mr_csr writes it,
  // and the port must advertise it and check its pools against it.
  task automatic test_credit_edge();
    link_req = 1'b0;
    tick(4);
    drain("port down");
    link_req = 1'b1;
    tick();
    if (!cfg.port_up) fail("credit edge: port not up after the link-up cycle");
    cfg.reserve = 9'd9;
    cfg.shared  = 10'd200;
    ready_pct   = 100;
    tick(60);
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (credits[p] != allocation_of(p))
        fail($sformatf(
             "credit edge: pool %0d advertised %0d credits, allocation %0d",
             p,
             credits[p],
             allocation_of(
                 p
             )
             ));
    end
    // the pool checks of the random run follow the credit model
    run_random("credit edge", 2000, 1'b0);
    link_req = 1'b0;
    tick(4);
    drain("port down");
    cfg.reserve = 9'd24;
    cfg.shared  = 10'd300;
    link_req    = 1'b1;
    tick(200);
  endtask

  // Twenty one-flit heads in a row, each with length 1 and in_err, raise
  // LEN_SHORT and LINK_ERR in every cycle. Every one of the 40 events must
  // leave mr_rx.
  task automatic test_event_burst();
    localparam int HEADS = 20;
    int short_base;
    int link_base;

    while (credits[SHARED] < HEADS + 10) tick();
    short_base = obs_ev[EV_LEN_SHORT][0];
    link_base  = obs_ev[EV_LINK_ERR][0];
    for (int i = 0; i < HEADS; i++) begin
      send_flit(0, head_flit(make_head(1, 0, 0, 2, 0, 1, 0, 0, 0)), 1, 1, 1, 1);
    end
    flush_dir();
    tick(10);
    if (obs_ev[EV_LEN_SHORT][0] - short_base != HEADS
        || obs_ev[EV_LINK_ERR][0] - link_base != HEADS)
      fail($sformatf(
           "event burst: %0d LEN_SHORT and %0d LINK_ERR left mr_rx, %0d of each raised",
           obs_ev[EV_LEN_SHORT][0] - short_base,
           obs_ev[EV_LINK_ERR][0] - link_base,
           HEADS
           ));
    drain("event burst");
  endtask

  task automatic test_buffer_full();
    // the allocations add up to more than the buffer
    link_req = 1'b0;
    tick(4);
    drain("port down");
    cfg.reserve = 9'd40;
    cfg.shared = 10'd300;
    link_req = 1'b1;
    tick(200);
    frees_on  = 1'b0;
    send_pct  = 100;
    sender_on = 1'b1;
    while (total_occ < IBUF_FLITS) tick();
    sender_stop = 1'b1;
    tick(200);
    frees_on = 1'b1;
    send_pct = 80;
    drain("buffer full");
    if (exp_ev[EV_POOL_OVF][0] + exp_ev[EV_POOL_OVF][1] + exp_ev[EV_POOL_OVF][2]
        + exp_ev[EV_POOL_OVF][3] + exp_ev[EV_POOL_OVF][4] + exp_ev[EV_POOL_OVF][5]
        + exp_ev[EV_POOL_OVF][6] + exp_ev[EV_POOL_OVF][7] == 0)
      fail("full buffer dropped nothing");
    link_req = 1'b0;
    tick(4);
    drain("port down");
    cfg.reserve = 9'd24;
    cfg.shared = 10'd300;
    link_req = 1'b1;
    tick(200);
  endtask

  // Every case below must have been reached, or the run fails.
  task automatic report_cover();
    string names[4];
    names = '{"endpoint", "local", "global", "off"};
    $display("routes: %0d forwarded, %0d unroutable, %0d no level", cover_drop[0], cover_drop[1],
             cover_drop[2]);
    for (int r = 0; r < 3; r++) begin
      $display("  to %s ports by level: %0d %0d %0d %0d", names[r], cover_level[r][0],
               cover_level[r][1], cover_level[r][2], cover_level[r][3]);
    end
    $display("intake: %0d cycles held, %0d ended in the hold, %0d truncs ahead of a flit",
             cover_hold, cover_inband, cover_trunc_now);
    $display("        %0d heads waited for a late trunc, %0d late truncs", cover_head_wait,
             cover_trunc_later);
    $display("credits: %0d messages of 15, %0d cycles with the buffer full", cover_full_msg,
             cover_buf_full);
    $display("timeouts: %0d of a VC whose flit was in the hold register", cover_fire_held);
    for (int c = 1; c < NUM_CODES; c++) begin
      int n;
      n = ev_total[c];
      for (int v = 0; v < NUM_VCS; v++) n += exp_ev[c][v];
      $display("event %0d: %0d", c, n);
      if (n == 0 && c <= int'(EV_TRUNC_TIMEOUT)) fail("intake event not covered");
      if (n == 0 && c == int'(EV_STRAY_FLIT)) fail("intake event not covered");
    end
    if (cover_drop[0] == 0 || cover_drop[1] == 0 || cover_drop[2] == 0)
      fail("route drop not covered");
    if (cover_level[0][0] == 0 || cover_level[2][0] == 0 || cover_level[2][1] == 0)
      fail("output level not covered");
    for (int l = 0; l < 4; l++) if (cover_level[1][l] == 0) fail("local level not covered");
    if (cover_hold == 0 || cover_inband == 0 || cover_trunc_now == 0 || cover_trunc_later == 0)
      fail("intake issue case not covered");
    if (cover_full_msg == 0 || cover_buf_full == 0) fail("credit case not covered");
    if (cover_fire_held == 0) fail("timeout of a held flit not covered");
    $display("adaptive: %0d heads, %0d Valiant at the source, %0d revised, %0d kept an alternate",
             cover_adapt[0], cover_adapt[1], cover_adapt[2], cover_adapt[3]);
    $display("  hysteresis: %0d held set, %0d held clear, %0d set, %0d cleared", cover_adapt[4],
             cover_adapt[5], cover_adapt[6], cover_adapt[7]);
    $display("  %0d with two candidates, %0d took port1, %0d alternates refused,", cover_adapt[8],
             cover_adapt[9], cover_adapt[10]);
    $display("  %0d Valiant choices dropped, %0d heads without candidates after a swap",
             cover_adapt[11], cover_adapt[12]);
    $display("  best candidate on the minimal port: %0d without an alternate, %0d took the other",
             cover_adapt[13], cover_adapt[14]);
    for (int c = 0; c <= 14; c++) begin
      if (c != 11 && cover_adapt[c] == 0) fail($sformatf("adaptive case %0d not covered", c));
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n             = 1'b0;
    running           = 1'b0;
    cycle             = 0;
    errors            = 0;
    link_req          = 1'b1;
    sender_on         = 1'b0;
    sender_stop       = 1'b0;
    sender_errors     = 1'b0;
    send_pct          = 80;
    same_vc_pct       = 0;
    last_vc           = 0;
    ready_pct         = 70;
    frees_on          = 1'b1;
    free_delay_max    = 40;
    head_mix          = 40;
    packets_checked   = 0;
    cover_drop        = '{default: 0};
    cover_level       = '{default: '{default: 0}};
    cover_hold        = 0;
    cover_inband      = 0;
    cover_inband_ovf  = 0;
    cover_trunc_now   = 0;
    cover_head_wait   = 0;
    cover_trunc_later = 0;
    cover_full_msg    = 0;
    cover_buf_full    = 0;
    cover_fire_held   = 0;
    flits_checked     = 0;
    routes_checked    = 0;
    in_valid          = 1'b0;
    link_up           = 1'b1;
    crret.ready       = 1'b0;
    wr.free_valid     = 1'b0;
    for (int c = 0; c < NUM_CODES; c++) begin
      ev_total[c] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        exp_ev[c][v] = 0;
        obs_ev[c][v] = 0;
      end
    end

    cfg.my_group     = MY_GROUP;
    cfg.my_switch    = MY_SWITCH;
    cfg.group_count  = GCOUNT_BITS'(GROUPS);
    cfg.roles        = {2'd1, 2'd2, 2'd1, 2'd0};
    cfg.port_mask    = '0;
    cfg.reserve      = 9'd24;
    cfg.shared       = 10'd300;
    cfg.rx_timeout   = '0;
    cfg.gnt_cap      = 10'd27;
    cfg.tbl_wr_valid = 1'b0;
    cfg.tbl_wr_sel   = TBL_GROUP;
    cfg.tbl_wr_bank  = 1'b0;
    cfg.tbl_wr_index = '0;
    cfg.tbl_wr_data  = '0;
    cfg.tbl_bank     = 1'b0;
    cfg.adapt_bias   = 10'd32;
    cfg.adapt_hyst   = 10'd8;
    cfg.lfsr_seed    = LFSR_BITS'(seed);
    cfg.lfsr_load    = 1'b1;
    cong.metrics     = '0;
    metric_every     = 0;
    cover_adapt      = '{default: 0};
    for (int g = 0; g < GROUP_ENTRIES; g++) seen_group[g] = 1'b0;

    repeat (5) @(posedge clk);
    #2;
    model_reset();
    running = 1'b1;
    rst_n   = 1'b1;
    tick();
    cfg.lfsr_load = 1'b0;

    test_link_reset();
    test_routes();
    test_adaptive();
    metric_every = 25;
    set_adapt(24, 6);

    fill_tables(1'b1);
    set_bank(1'b1);
    fill_tables(1'b0);
    run_random("random local input", 20000, 1'b0);
    cfg.roles = {2'd1, 2'd2, 2'd0, 2'd0};
    cfg.port_mask = 4'b0100;
    run_random("random endpoint input", 8000, 1'b0);
    cfg.roles = {2'd3, 2'd2, 2'd2, 2'd0};
    cfg.port_mask = 4'b0000;
    set_bank(1'b0);
    run_random("random global input", 8000, 1'b0);
    cfg.roles = {2'd1, 2'd2, 2'd1, 2'd0};

    test_errors();
    test_overflow();
    test_timeout();
    test_link_down();
    test_link_edges();
    test_credit_edge();
    test_event_burst();
    test_buffer_full();

    free_delay_max = 300;
    run_random("random with errors", 20000, 1'b1);
    free_delay_max = 40;

    // core reset in mid-traffic with link_up held high
    sender_on = 1'b1;
    tick(500);
    running = 1'b0;
    rst_n   = 1'b0;
    tick(3);
    sender_on = 1'b0;
    model_reset();
    for (int c = 0; c < NUM_CODES; c++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        ev_total[c] += exp_ev[c][v];
        exp_ev[c][v] = 0;
        obs_ev[c][v] = 0;
      end
    end
    // reset clears the switch and endpoint tables, the group table RAM keeps
    // its contents
    for (int b = 0; b < 2; b++) begin
      foreach (switch_table[b][i]) switch_table[b][i] = '0;
      foreach (endpoint_table[b][i]) endpoint_table[b][i] = '0;
    end
    // first cycle after reset: link_up is still high but was not seen low,
    // so the port is down and the flit must be ignored
    send_flit(0, head_flit(make_head(2, 0, 0, 2, 0, 0, 0, 0, 0)), 1, 1);
    running = 1'b1;
    rst_n   = 1'b1;
    for (int i = 0; i < 4; i++) begin
      tick();
      if (wr.wr_valid || rtreq.valid || any_event() || cfg.rx_flit_in || crret.valid)
        fail($sformatf("flit taken in the first cycle after reset (seen %0d cycles later)", i));
    end
    if (dir_q.size() != 0) fail("first-cycle flit not driven");
    test_link_reset();
    sender_on = 1'b1;
    tick(300);
    drain("cleared tables");
    fill_tables(1'b1);
    set_bank(1'b1);
    run_random("random after reset", 5000, 1'b1);

    $display("%0d packets, %0d flits and %0d routes checked in %0d cycles", packets_checked,
             flits_checked, routes_checked, cycle);
    report_cover();
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
