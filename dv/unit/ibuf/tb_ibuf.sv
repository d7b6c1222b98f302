// ============================================================================
// tb_ibuf.sv : mr_ibuf unit testbench
// ============================================================================

module tb_ibuf;
  import mr_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int MAX_PKTS = 40000;
  localparam int NUM_BUFS = NUM_CLASSES * TILE_DIM;
  localparam int NUM_TARGETS = NUM_PORTS * NUM_VCS;
  localparam int NUM_KEYS = NUM_VCS * NUM_TARGETS;
  localparam int NUM_TAGS = NUM_VCS * WINDOW_K;

  localparam int KIND_NORMAL = 0;
  localparam int KIND_EARLY = 1;
  localparam int KIND_TRUNC = 2;

  localparam int FORM_NONE = 0;
  localparam int FORM_TAIL = 1;
  localparam int FORM_EXTRA = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  mr_wr_if wr ();
  mr_rtres_if rtres ();
  mr_row_if row ();
  mr_cong_if cong ();
  mr_cfg_if cfg ();

  // Every packet is routed with bank 0 and no output holds ordered packets,
  // so no ordered packet is held here.
  assign cfg.active_bank = 1'b0;
  assign cong.order_busy_any = '0;

  mr_ibuf dut (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (wr),
      .rtres(rtres),
      .row  (row),
      .cong (cong),
      .cfg  (cfg)
  );

  // --------------------------------------------------------------------------
  // Packet table
  // --------------------------------------------------------------------------
  int npkts;
  int p_vc               [   MAX_PKTS];
  int p_len              [   MAX_PKTS];
  int p_nflits           [   MAX_PKTS];
  int p_kind             [   MAX_PKTS];
  int p_trunc_delay      [   MAX_PKTS];
  int p_drop             [   MAX_PKTS];
  int p_port             [   MAX_PKTS];
  int p_ovc              [   MAX_PKTS];
  int p_igroup           [   MAX_PKTS];
  bit p_nonmin           [   MAX_PKTS];
  bit p_revised          [   MAX_PKTS];
  bit p_pool             [   MAX_PKTS];
  bit p_err              [   MAX_PKTS];
  bit p_has_alt          [   MAX_PKTS];
  bit p_ordered          [   MAX_PKTS];
  int p_alt_port         [   MAX_PKTS];
  int p_alt_ovc          [   MAX_PKTS];
  int p_alt_igroup       [   MAX_PKTS];
  bit p_alt_rev          [   MAX_PKTS];
  bit p_moved            [   MAX_PKTS];
  int p_held_run         [   MAX_PKTS];
  bit p_movable          [   MAX_PKTS];
  int p_cancel_cyc       [   MAX_PKTS];
  int p_move_cyc         [   MAX_PKTS];

  bit p_requested        [   MAX_PKTS];
  bit p_granted          [   MAX_PKTS];
  bit p_gdrop            [   MAX_PKTS];
  bit p_gpool            [   MAX_PKTS];
  bit p_gepoch           [   MAX_PKTS];
  bit p_dispatched       [   MAX_PKTS];
  bit p_done             [   MAX_PKTS];
  int p_tag              [   MAX_PKTS];
  int p_route_cyc        [   MAX_PKTS];
  int p_req_cyc          [   MAX_PKTS];
  int p_first_cyc        [   MAX_PKTS];
  int p_gnt_cyc          [   MAX_PKTS];
  int p_head_cyc         [   MAX_PKTS];
  int p_write_cyc        [   MAX_PKTS];
  int p_ready_at         [   MAX_PKTS];
  int p_form             [   MAX_PKTS];
  int n_finished;

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  int cyc;
  int last_progress;
  bit verbose;

  // intake driver
  int tx_q               [    NUM_VCS] [      $];
  int cur_id             [    NUM_VCS];
  int cur_k              [    NUM_VCS];
  bit trunc_pending      [    NUM_VCS];
  int trunc_at           [    NUM_VCS];
  bit rx_en;
  int gap_pct;
  int writes;
  int frees;
  int reserved;
  int max_occ;
  int vc_occ             [    NUM_VCS];
  int min_vc_occ_at_full;
  int write_count        [    NUM_VCS] [      2];
  int free_count         [    NUM_VCS] [      2];

  // route pipeline, three cycles
  bit rt_v               [          3];
  int rt_id              [          3];

  // tiles
  int vc_list            [    NUM_VCS] [      $];
  int vc_first           [    NUM_VCS];
  int target_q           [NUM_TARGETS] [      $];
  int target_gnt_cyc     [NUM_TARGETS];
  int answer_q           [NUM_TARGETS] [      $];
  int answer_target      [   MAX_PKTS];
  int answer_next        [NUM_TARGETS];
  bit tag_busy           [   NUM_TAGS];
  bit grant_en;
  int gnt_min;
  int lane_gap;
  int gnt_max;
  int two_pct;
  int gdrop_pct;
  int rb_count           [   NUM_BUFS];
  bit drain_en;
  int drain_pct;

  // denial: cancels seen, denials owed per tile column, moves expected
  int tag_id             [   NUM_TAGS];
  int deny_q             [   TILE_DIM] [      $];
  int deny_at            [   TILE_DIM] [      $];
  int alt_pct;
  int deny_pct;
  int timeout;
  int n_moves;
  int n_moves_rev;
  int n_strobe;
  int n_strobe_rev;
  int cov_cancel_exact;
  int cov_cancel_kept;
  int cov_cancel_crossed;
  int cov_cancel_behind;
  int cov_deny;
  int cov_deny_same;
  int cov_rerequest;
  int cov_moved_sent;
  int cov_local_move;

  // move reads: wait starts of denied moves for the bound at the ports, and
  // the round-robin read model of the denial stream
  int p_deny_cyc         [   MAX_PKTS];
  bit deny_hold;
  int move_start_q       [          $];
  int port_pulses;
  int port_due;
  bit rr_on;
  int rr_start           [   NUM_TAGS];
  bit rr_wait            [int];
  int rr_last            [   NUM_TAGS];
  int rr_read            [int];
  int rr_pulse_q         [          $];
  int rr_reads;

  // VC turn of each row buffer: packets granted and not yet sent, and the
  // VC and grant cycle of the packet sent last
  int rb_granted         [   NUM_BUFS] [      $];
  int rb_last_vc         [   NUM_BUFS];
  int rb_last_gnt        [   NUM_BUFS];
  int cov_turn;

  // scoreboard
  int key_q              [   NUM_KEYS] [      $];
  int bus_id;
  int bus_k;
  int bus_age;
  int bus_flits;
  int ev_seen            [         16] [NUM_VCS];
  int ev_expect          [         16] [NUM_VCS];
  int cov_fill;
  int cov_fast;
  int cov_fast_drop;
  int cov_two;
  int cov_two_held;
  int cov_two_older;
  int cov_gdrop;
  int cov_rdrop;
  int cov_early;
  int cov_form_tail;
  int cov_form_extra;
  int cov_slot_full;
  int cov_queue_full;
  int lat_rr_min;
  int lat_rr_max;
  int lat_gf_min;
  int lat_gf_max;
  int f_write_cyc        [int];
  int bus_prev_cyc;
  int tail_cyc;
  int tail_buf;
  int gap_count;
  int gap_min;
  int gap_max;
  int lat_ct_count;
  int lat_ct_max;
  int cov_reuse;
  int cov_jump;
  int cov_link_hold;
  int cov_cut_hold;
  int cov_cut_ram;
  int cov_cut_wait;
  int cov_cut_first;
  int cov_drop_trunc;
  int cov_head_cut;
  bit first_flit_en;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic logic [31:0] mix(input int id, input int k, input int w);
    logic [31:0] x;
    x = 32'(id) * 32'h9E37_79B1 ^ 32'(k) * 32'h85EB_CA6B ^ 32'(w) * 32'hC2B2_AE35 ^ 32'h27D4_EB2F;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  // flit as written by the intake
  function automatic logic [FLIT_WIDTH-1:0] gen_data(input int id, input int k);
    logic     [FLIT_WIDTH-1:0] data;
    mr_head_t                  head;
    for (int w = 0; w < FLIT_WIDTH / 32; w++) begin
      data[w*32+:32] = mix(id, k, w);
    end
    data[95:64]  = 32'(id);
    data[103:96] = 8'(k);
    if (k == 0) begin
      head                = mr_head_t'(data[HEAD_BITS-1:0]);
      head.length         = LEN_BITS'(p_len[id]);
      head.ordered        = p_ordered[id];
      data[HEAD_BITS-1:0] = head;
    end
    return data;
  endfunction

  // flit as the row bus must carry it
  function automatic logic [FLIT_WIDTH-1:0] expect_data(input int id, input int k);
    logic     [FLIT_WIDTH-1:0] data;
    mr_head_t                  head;
    data = gen_data(id, k);
    if (k == 0) begin
      head                = mr_head_t'(data[HEAD_BITS-1:0]);
      head.nonminimal     = p_nonmin[id];
      head.inter_group    = GROUP_BITS'(p_igroup[id]);
      head.revised        = p_revised[id];
      data[HEAD_BITS-1:0] = head;
    end
    return data;
  endfunction

  function automatic int target_of(input int port, input int ovc);
    return port * NUM_VCS + ovc;
  endfunction

  function automatic int buf_of(input int port, input int ovc);
    return (ovc / 4) * TILE_DIM + port % TILE_DIM;
  endfunction

  function automatic int age_cap(input int cycles);
    return (cycles > int'(AGE_MAX)) ? int'(AGE_MAX) : cycles;
  endfunction

  function automatic int occupancy();
    return writes - frees;
  endfunction

  // --------------------------------------------------------------------------
  // Packet creation
  // --------------------------------------------------------------------------
  function automatic int add_pkt(input int vc, input int len, input int nflits, input int kind,
                                 input int drop, input int port, input int ovc);
    int id;
    if (npkts >= MAX_PKTS) $fatal(1, "tb_ibuf: packet table full");
    id                = npkts;
    npkts             = npkts + 1;
    p_vc[id]          = vc;
    p_len[id]         = len;
    p_nflits[id]      = nflits;
    p_kind[id]        = kind;
    p_trunc_delay[id] = chance(30) ? urand(20, 600) : urand(0, 20);
    p_drop[id]        = drop;
    p_port[id]        = port;
    p_ovc[id]         = ovc;
    p_igroup[id]      = urand(0, GROUP_ENTRIES - 1);
    p_nonmin[id]      = chance(50);
    p_revised[id]     = chance(50);
    p_pool[id]        = chance(50);
    p_err[id]         = (kind == KIND_NORMAL) && chance(5);
    p_has_alt[id]     = chance(alt_pct);
    p_ordered[id]     = !p_has_alt[id] && chance(30);
    p_alt_port[id]    = urand(0, NUM_PORTS - 1);
    p_alt_ovc[id]     = urand(0, NUM_VCS - 1);
    p_alt_igroup[id]  = urand(0, GROUP_ENTRIES - 1);
    p_alt_rev[id]     = chance(50);
    p_moved[id]       = 1'b0;
    p_held_run[id]    = 0;
    p_movable[id]     = 1'b0;
    p_cancel_cyc[id]  = -1;
    p_move_cyc[id]    = -10;
    p_deny_cyc[id]    = -1;
    p_requested[id]   = 1'b0;
    p_granted[id]     = 1'b0;
    p_gdrop[id]       = 1'b0;
    p_gpool[id]       = 1'b0;
    p_gepoch[id]      = 1'b0;
    p_dispatched[id]  = 1'b0;
    p_done[id]        = 1'b0;
    p_tag[id]         = -1;
    p_route_cyc[id]   = -1;
    p_req_cyc[id]     = -1;
    p_first_cyc[id]   = -1;
    p_gnt_cyc[id]     = -1;
    p_head_cyc[id]    = -1;
    p_write_cyc[id]   = -1;
    p_ready_at[id]    = 0;
    p_form[id]        = FORM_NONE;
    if (drop == 1) ev_expect[EV_UNROUTABLE][vc]++;
    if (drop == 2) ev_expect[EV_NO_LEVEL][vc]++;
    if (drop != 0) begin
      n_finished++;
      cov_rdrop++;
    end
    tx_q[vc].push_back(id);
    return id;
  endfunction

  function automatic int rand_pkt(input int vc, input int drop_pct, input int short_pct);
    int len;
    int nflits;
    int kind;
    int drop;
    len    = urand(0, MAX_PKT_FLITS - 1);
    nflits = len + 1;
    kind   = KIND_NORMAL;
    if (len > 0 && chance(short_pct)) begin
      kind   = chance(50) ? KIND_EARLY : KIND_TRUNC;
      nflits = urand(1, len);
    end
    drop = chance(drop_pct) ? urand(1, 2) : 0;
    return add_pkt(vc, len, nflits, kind, drop, urand(0, NUM_PORTS - 1), urand(0, NUM_VCS - 1));
  endfunction

  // --------------------------------------------------------------------------
  // Model reset
  // --------------------------------------------------------------------------
  task automatic model_clear();
    npkts      = 0;
    n_finished = 0;
    writes     = 0;
    frees      = 0;
    reserved   = 0;
    max_occ    = 0;
    bus_id     = -1;
    bus_k      = 0;
    bus_flits  = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      tx_q[v].delete();
      vc_list[v].delete();
      vc_first[v]      = 0;
      cur_id[v]        = -1;
      cur_k[v]         = 0;
      trunc_pending[v] = 1'b0;
      trunc_at[v]      = 0;
      vc_occ[v]        = 0;
      for (int pool = 0; pool < 2; pool++) begin
        write_count[v][pool] = 0;
        free_count[v][pool]  = 0;
      end
      for (int code = 0; code < 16; code++) begin
        ev_seen[code][v]   = 0;
        ev_expect[code][v] = 0;
      end
    end
    for (int i = 0; i < 3; i++) begin
      rt_v[i]  = 1'b0;
      rt_id[i] = 0;
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      target_q[t].delete();
      target_gnt_cyc[t] = -100;
      answer_q[t].delete();
      answer_next[t] = 0;
    end
    for (int k = 0; k < NUM_KEYS; k++) key_q[k].delete();
    f_write_cyc.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_busy[t] = 1'b0;
      tag_id[t]   = -1;
    end
    for (int b = 0; b < NUM_BUFS; b++) begin
      rb_count[b]    = 0;
      rb_granted[b].delete();
      rb_last_vc[b]  = -1;
      rb_last_gnt[b] = 0;
    end
    for (int c = 0; c < TILE_DIM; c++) begin
      deny_q[c].delete();
      deny_at[c].delete();
    end
    move_start_q.delete();
    port_pulses = 0;
    port_due    = 0;
  endtask

  // --------------------------------------------------------------------------
  // Request and flit checks
  // --------------------------------------------------------------------------
  // A cancel must name a request that waited at least the timeout, or one
  // whose grant crossed it. The tile model denies most of them, after a
  // random delay, and lets the rest be granted.
  task automatic take_cancel(input mr_req_t req);
    int target;
    int id;
    int pos;
    target = target_of(int'(req.out_port), int'(req.out_vc));
    id     = tag_id[req.tag];
    if (timeout == 0) $fatal(1, "tb_ibuf: cancel of tag %0d with denial off", req.tag);
    if (id < 0) $fatal(1, "tb_ibuf: cancel of tag %0d, which never requested", req.tag);
    pos = -1;
    foreach (target_q[target][k]) begin
      if (target_q[target][k] == id) pos = k;
    end
    if (pos < 0) begin
      if (!p_granted[id] || p_gnt_cyc[id] < cyc - 1)
        $fatal(1, "tb_ibuf: cycle %0d cancel of tag %0d matches no waiting request", cyc, req.tag);
      cov_cancel_crossed++;
      return;
    end
    if (!p_has_alt[id]) $fatal(1, "tb_ibuf: cancel of packet %0d without an alternate", id);
    if (p_cancel_cyc[id] >= 0) $fatal(1, "tb_ibuf: packet %0d cancelled twice", id);
    if (cyc - p_req_cyc[id] < timeout)
      $fatal(
          1,
          "tb_ibuf: packet %0d cancelled %0d cycles after its request, timeout %0d",
          id,
          cyc - p_req_cyc[id],
          timeout
      );
    if (cyc - p_req_cyc[id] == timeout) cov_cancel_exact++;
    if (pos > 0 && !p_has_alt[target_q[target][0]]) cov_cancel_behind++;
    p_cancel_cyc[id] = cyc;
    if (chance(deny_pct)) begin
      int c;
      c = int'(req.out_port) % TILE_DIM;
      target_q[target].delete(pos);
      deny_q[c].push_back(id);
      deny_at[c].push_back(deny_hold ? 32'h7fff_ffff : cyc + urand(1, 8));
    end else begin
      cov_cancel_kept++;
    end
  endtask

  // Requests not yet answered on gnt, per target in request order. A packet
  // ages from its request when none is ahead of it. Otherwise it ages from
  // the cycle before the first grant or denial for its target that reaches
  // the input after it, as the tile slot does, but never from before its
  // request.
  function automatic int age_start(input int id, input int at);
    return (at - 1 > p_req_cyc[id]) ? at - 1 : p_req_cyc[id];
  endfunction

  task automatic answer(input int id, input int at);
    int target;
    target = answer_target[id];
    answer_next[target]++;
    foreach (answer_q[target][k]) begin
      if (answer_q[target][k] == id) begin
        answer_q[target].delete(k);
        break;
      end
    end
    if (p_first_cyc[id] < 0) p_first_cyc[id] = age_start(id, at);
    if (answer_q[target].size() != 0 && p_first_cyc[answer_q[target][0]] < 0)
      p_first_cyc[answer_q[target][0]] = age_start(answer_q[target][0], at);
  endtask

  // The packet takes its alternate, as the input must on a denial.
  task automatic move_packet(input int id);
    int key;
    key = p_vc[id] * NUM_TARGETS + target_of(p_port[id], p_ovc[id]);
    foreach (key_q[key][k]) begin
      if (key_q[key][k] == id) begin
        key_q[key].delete(k);
        break;
      end
    end
    n_moves++;
    if (p_alt_rev[id] && !p_revised[id]) n_moves_rev++;
    p_port[id]       = p_alt_port[id];
    p_ovc[id]        = p_alt_ovc[id];
    p_nonmin[id]     = 1'b1;
    p_igroup[id]     = p_alt_igroup[id];
    p_revised[id]    = p_alt_rev[id];
    p_has_alt[id]    = 1'b0;
    p_moved[id]      = 1'b1;
    p_move_cyc[id]   = cyc + 1;
    p_requested[id]  = 1'b0;
    p_cancel_cyc[id] = -1;
    if (p_tag[id] >= 0) tag_busy[p_tag[id]] = 1'b0;
    vc_first[p_vc[id]] = 0;
  endtask

  task automatic take_request(input mr_req_t req);
    int v;
    int target;
    int id;
    if (req.cancel) begin
      take_cancel(req);
      return;
    end
    v      = int'(req.tag) / WINDOW_K;
    target = target_of(int'(req.out_port), int'(req.out_vc));
    if (int'(req.out_port) >= NUM_PORTS) $fatal(1, "tb_ibuf: request for port %0d", req.out_port);
    if (tag_busy[req.tag]) $fatal(1, "tb_ibuf: tag %0d requested twice before its grant", req.tag);

    while (vc_first[v] < vc_list[v].size()
           && (p_requested[vc_list[v][vc_first[v]]] || p_drop[vc_list[v][vc_first[v]]] != 0)) begin
      vc_first[v]++;
    end

    // The request must be the oldest packet of its VC and target not yet
    // requested. A packet denied in the cycle this request was chosen, or
    // later, did not have its new target yet.
    id = -1;
    for (int i = vc_first[v]; i < vc_list[v].size(); i++) begin
      int c;
      c = vc_list[v][i];
      if (id < 0 && !p_requested[c] && p_drop[c] == 0 && p_move_cyc[c] + 3 <= cyc && target_of(
              p_port[c], p_ovc[c]
          ) == target) begin
        id = c;
      end
    end

    // A request without an alternate can also come from a packet that its
    // target count held back for the timeout, and that moved to its
    // alternate without a request. Such a packet up to the match above has
    // moved, the match itself when its alternate names its own target.
    if (!req.has_alt) begin
      for (int i = vc_first[v]; i < vc_list[v].size(); i++) begin
        int c;
        c = vc_list[v][i];
        if (!p_requested[c] && p_drop[c] == 0 && p_has_alt[c] && p_movable[c] && target_of(
                p_alt_port[c], p_alt_ovc[c]
            ) == target) begin
          move_packet(c);
          p_move_cyc[c] = cyc - 2;
          cov_local_move++;
          id = c;
          break;
        end
        if (c == id) break;
      end
    end
    if (id < 0)
      $fatal(
          1, "tb_ibuf: cycle %0d request for VC %0d target %0d matches no packet", cyc, v, target
      );
    if (p_route_cyc[id] < 0 || p_route_cyc[id] >= cyc)
      $fatal(1, "tb_ibuf: packet %0d requested before its route result", id);
    if (int'(req.length) != p_len[id])
      $fatal(
          1, "tb_ibuf: packet %0d requested length %0d, head says %0d", id, req.length, p_len[id]
      );
    if (req.has_alt != p_has_alt[id])
      $fatal(
          1,
          "tb_ibuf: packet %0d requested with has_alt %0b, held back %0d cycles, movable %0b",
          id,
          req.has_alt,
          p_held_run[id],
          p_movable[id]
      );
    if (p_moved[id]) cov_rerequest++;
    if (target_q[target].size() >= REQ_SLOT_DEPTH)
      $fatal(1, "tb_ibuf: more outstanding requests for target %0d than a slot holds", target);
    if (target_q[target].size() == REQ_SLOT_DEPTH - 1) cov_slot_full++;

    p_requested[id]   = 1'b1;
    p_req_cyc[id]     = cyc;
    p_first_cyc[id]   = (answer_q[target].size() == 0) ? cyc : -1;
    answer_target[id] = target;
    answer_q[target].push_back(id);
    p_tag[id]         = int'(req.tag);
    p_ready_at[id]    = cyc + urand(gnt_min, gnt_max);
    tag_busy[req.tag] = 1'b1;
    tag_id[req.tag]   = id;
    target_q[target].push_back(id);

    if (cyc - p_route_cyc[id] < lat_rr_min) lat_rr_min = cyc - p_route_cyc[id];
    if (cyc - p_route_cyc[id] > lat_rr_max) lat_rr_max = cyc - p_route_cyc[id];
  endtask

  // Each row buffer serves the input VCs in turn, so after a packet of one
  // VC the next packet on its row buffer comes from another VC whenever one
  // holds a granted packet for it. Only packets granted before the grant of
  // the previous packet are counted, because those were in the window when
  // that packet was chosen, and the fast start does not move the turn.
  task automatic check_turn(input int id);
    int rb;
    bit waited;
    rb = buf_of(p_port[id], p_ovc[id]);
    foreach (rb_granted[rb][k]) begin
      if (rb_granted[rb][k] == id) begin
        rb_granted[rb].delete(k);
        break;
      end
    end

    waited = 1'b0;
    foreach (rb_granted[rb][k]) begin
      int other;
      other = rb_granted[rb][k];
      if (rb_last_vc[rb] >= 0 && p_vc[other] != rb_last_vc[rb]
          && p_gnt_cyc[other] < rb_last_gnt[rb]) begin
        waited = 1'b1;
        if (p_vc[id] == rb_last_vc[rb])
          $fatal(
              1,
              "tb_ibuf: cycle %0d packet %0d of VC %0d follows its VC on row buffer %0d before packet %0d of VC %0d",
              cyc,
              id,
              p_vc[id],
              rb,
              other,
              p_vc[other]
          );
      end
    end
    if (waited) cov_turn++;

    rb_last_vc[rb]  = p_vc[id];
    rb_last_gnt[rb] = p_gnt_cyc[id];
  endtask

  task automatic take_flit(input mr_fab_flit_t flit, input logic [TILE_BITS-1:0] col);
    int id;
    int k;
    int b;
    int key;
    b = int'(flit.vc[VC_BITS-1]) * TILE_DIM + int'(col);
    rb_count[b]++;
    if (rb_count[b] > ROW_BUF_FLITS) $fatal(1, "tb_ibuf: row buffer %0d overflow", b);
    bus_flits++;

    if (flit.head) begin
      if (bus_id >= 0) $fatal(1, "tb_ibuf: head while packet %0d is open on the row bus", bus_id);
      if (b == tail_buf) begin
        gap_count++;
        if (cyc - tail_cyc < gap_min) gap_min = cyc - tail_cyc;
        if (cyc - tail_cyc > gap_max) gap_max = cyc - tail_cyc;
      end
      id = int'(flit.data[95:64]);
      if (id < 0 || id >= npkts) $fatal(1, "tb_ibuf: head with unknown packet %0d", id);
      if (!p_granted[id] || p_gdrop[id] || p_drop[id] != 0)
        $fatal(1, "tb_ibuf: packet %0d on the row bus without a send grant", id);
      if (p_dispatched[id]) $fatal(1, "tb_ibuf: packet %0d dispatched twice", id);

      // A moved packet has left the order of its first target.
      key = p_vc[id] * NUM_TARGETS + target_of(p_port[id], p_ovc[id]);
      while (key_q[key].size() != 0 && p_gdrop[key_q[key][0]]) void'(key_q[key].pop_front());
      if (p_moved[id]) begin
        cov_moved_sent++;
      end else begin
        if (key_q[key].size() == 0 || key_q[key][0] != id)
          $fatal(1, "tb_ibuf: packet %0d overtakes an older packet of its VC and target", id);
        void'(key_q[key].pop_front());
      end

      check_turn(id);

      // The packet aged at least from the start of its age to its grant, and
      // never before its request became the first unanswered one of its target.
      if (p_first_cyc[id] < 0) $fatal(1, "tb_ibuf: packet %0d sent without an age start", id);
      if (int'(flit.age) < age_cap(
              p_gnt_cyc[id] - p_first_cyc[id]
          ) || int'(flit.age) > age_cap(
              cyc - p_first_cyc[id]
          ))
        $fatal(
            1,
            "tb_ibuf: packet %0d age %0d outside %0d..%0d",
            id,
            flit.age,
            age_cap(
                p_gnt_cyc[id] - p_first_cyc[id]
            ),
            age_cap(
                cyc - p_first_cyc[id]
            )
        );
      bus_age      = int'(flit.age);
      bus_prev_cyc = cyc;
      if (cyc - p_gnt_cyc[id] < lat_gf_min) lat_gf_min = cyc - p_gnt_cyc[id];
      if (cyc - p_gnt_cyc[id] > lat_gf_max) lat_gf_max = cyc - p_gnt_cyc[id];
      p_dispatched[id] = 1'b1;
      p_head_cyc[id]   = cyc;
      bus_id           = id;
      bus_k            = 0;
    end else begin
      if (bus_id < 0) $fatal(1, "tb_ibuf: body flit outside a packet");
      bus_k++;

      // The previous flit was read two cycles before it reached the row bus.
      // A flit written in that cycle or later found the read engine waiting.
      if (bus_k < p_nflits[bus_id] && f_write_cyc[bus_id*16+bus_k] + 2 >= bus_prev_cyc) begin
        lat_ct_count++;
        if (cyc - f_write_cyc[bus_id*16+bus_k] > lat_ct_max)
          lat_ct_max = cyc - f_write_cyc[bus_id*16+bus_k];
      end
      bus_prev_cyc = cyc;
    end

    id = bus_id;
    k  = bus_k;
    if (int'(flit.vc) != p_ovc[id] || int'(col) != p_port[id] % TILE_DIM
        || int'(flit.lout) != p_port[id] / TILE_DIM || int'(flit.length) != p_len[id]
        || flit.pool != p_gpool[id] || flit.epoch != p_gepoch[id] || int'(flit.age) != bus_age)
      $fatal(1, "tb_ibuf: packet %0d flit %0d carries wrong routing fields", id, k);

    if (k < p_nflits[id]) begin
      bit last;
      last = k == p_nflits[id] - 1;
      if (flit.data != expect_data(id, k))
        $fatal(1, "tb_ibuf: packet %0d flit %0d data mismatch", id, k);
      if (flit.head != (k == 0)) $fatal(1, "tb_ibuf: packet %0d flit %0d head flag", id, k);
      if (p_kind[id] == KIND_TRUNC) begin
        if (last && flit.tail) begin
          if (!flit.err) $fatal(1, "tb_ibuf: truncated packet %0d tail without err", id);
          p_form[id] = FORM_TAIL;
        end else if (flit.tail || flit.err) begin
          $fatal(1, "tb_ibuf: packet %0d flit %0d tail or err too early", id, k);
        end
      end else begin
        if (flit.tail != last) $fatal(1, "tb_ibuf: packet %0d flit %0d tail flag", id, k);
        if (flit.err != (last && (p_err[id] || p_kind[id] == KIND_EARLY)))
          $fatal(1, "tb_ibuf: packet %0d flit %0d err flag", id, k);
      end
    end else if (k == p_nflits[id] && p_kind[id] == KIND_TRUNC) begin
      if (flit.data != '0 || flit.head || !flit.tail || !flit.err)
        $fatal(1, "tb_ibuf: packet %0d closing flit malformed", id);
      p_form[id] = FORM_EXTRA;
    end else begin
      $fatal(1, "tb_ibuf: packet %0d has too many flits", id);
    end

    if (flit.tail) begin
      if (p_form[id] == FORM_TAIL) cov_form_tail++;
      if (p_form[id] == FORM_EXTRA) cov_form_extra++;
      if (p_kind[id] == KIND_EARLY) cov_early++;
      if (verbose && p_kind[id] == KIND_TRUNC)
        $display(
            "trunc pkt %0d: delay %0d route %0d req %0d gnt %0d head %0d tail %0d form %0d",
            id,
            p_trunc_delay[id],
            p_route_cyc[id],
            p_req_cyc[id],
            p_gnt_cyc[id],
            p_head_cyc[id],
            cyc,
            p_form[id]
        );
      p_done[id] = 1'b1;
      n_finished++;
      bus_id   = -1;
      tail_cyc = cyc;
      tail_buf = b;
    end
  endtask

  // --------------------------------------------------------------------------
  // Move reads
  // --------------------------------------------------------------------------
  // A move whose wait starts in cycle s is read by s + NUM_TAGS - 1, and its
  // move_nonmin pulse follows two cycles after the read. Only denied moves
  // are counted here. A move without a request adds a pulse that is not
  // expected, so the count can fall short only through a late read.
  task automatic check_move_reads();
    if (cfg.move_nonmin) port_pulses++;
    while (move_start_q.size() != 0 && move_start_q[0] + NUM_TAGS + 1 <= cyc) begin
      void'(move_start_q.pop_front());
      port_due++;
    end
    if (port_pulses < port_due)
      $fatal(
          1,
          "tb_ibuf: cycle %0d %0d moves are past their read bound with %0d move pulses",
          cyc,
          port_due,
          port_pulses
      );
    if (rr_on) rr_step();
  endtask

  // Round-robin read order. The read pointer at the start of a run is not
  // known, so the model follows every start value at once.
  task automatic rr_clear();
    for (int h = 0; h < NUM_TAGS; h++) begin
      rr_last[h] = h;
      for (int t = 0; t < NUM_TAGS; t++) begin
        rr_wait[rr_key(h, t)] = 1'b0;
        rr_read[rr_key(h, t)] = -1;
      end
    end
    rr_pulse_q.delete();
    rr_pulse_q.push_back(0);
    rr_pulse_q.push_back(0);
    rr_reads = 0;
  endtask

  function automatic int rr_key(input int start_value, input int tag);
    return start_value * NUM_TAGS + tag;
  endfunction

  task automatic rr_add(input int tag, input int start);
    rr_start[tag] = start;
    for (int h = 0; h < NUM_TAGS; h++) rr_wait[rr_key(h, tag)] = 1'b1;
  endtask

  // A read is made in every cycle in which a move waits, and its pulse is
  // due two cycles later.
  task automatic rr_step();
    int read_now;
    int want;
    read_now = 0;
    for (int h = 0; h < NUM_TAGS; h++) begin
      for (int k = 1; k <= NUM_TAGS; k++) begin
        int t;
        t = (rr_last[h] + k) % NUM_TAGS;
        if (rr_wait[rr_key(h, t)] && rr_start[t] <= cyc) begin
          rr_wait[rr_key(h, t)] = 1'b0;
          rr_last[h]            = t;
          rr_read[rr_key(h, t)] = cyc;
          read_now              = 1;
          break;
        end
      end
    end
    rr_reads += read_now;
    rr_pulse_q.push_back(read_now);
    want = rr_pulse_q.pop_front();
    if (int'(cfg.move_nonmin) != want)
      $fatal(
          1,
          "tb_ibuf: cycle %0d move_nonmin %0b, a read %0s two cycles before",
          cyc,
          cfg.move_nonmin,
          (want != 0) ? "was due" : "had no waiting move"
      );
  endtask

  // --------------------------------------------------------------------------
  // Stall report
  // --------------------------------------------------------------------------
  task automatic dump_state();
    $display("tb_ibuf: cycle %0d occupancy %0d finished %0d of %0d grant_en %0d drain_en %0d", cyc,
             occupancy(), n_finished, npkts, grant_en, drain_en);
    for (int v = 0; v < NUM_VCS; v++) begin
      $display("  VC %0d: tx_q %0d cur %0d k %0d trunc %0d", v, tx_q[v].size(), cur_id[v],
               cur_k[v], trunc_pending[v]);
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      if (target_q[t].size() != 0) $display("  target %0d: %0d outstanding", t, target_q[t].size());
    end
    for (int b = 0; b < NUM_BUFS; b++) $display("  row buffer %0d: %0d", b, rb_count[b]);
    for (int e = 0; e < NUM_TAGS; e++) begin
      $display(
          "  entry %0d: valid %0d routed %0d requested %0d granted %0d slot %0d drop %0d port %0d vc %0d room_fit %0d",
          e, dut.u_window.u_ctrl.valid_q[e], dut.u_window.u_ctrl.routed_q[e],
          dut.u_window.u_ctrl.requested_q[e], dut.u_window.u_ctrl.granted_q[e],
          dut.u_window.u_entry.slot_q[e], dut.u_window.u_entry.route_q[e].drop,
          dut.u_window.u_entry.route_q[e].out_port, dut.u_window.u_entry.route_q[e].out_vc,
          dut.u_window.u_fit.room_fit_q[e]);
    end
    $display("  engine active %0d prev %0d queue %0d", dut.u_dispatch.active_q,
             dut.u_dispatch.slot_q, dut.u_dispatch.queue_count_q);
    for (int v = 0; v < NUM_VCS; v++) begin
      $display("  wait list %0d: any %0d head %0d", v, dut.u_route.wait_any_q[v],
               dut.u_route.wait_head_q[v]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Intake driver
  // --------------------------------------------------------------------------
  // Drives the flit or truncation that the unit takes in cycle at.
  task automatic drive_intake(input int at);
    int trunc_vc;
    int eligible [$];

    wr.wr_valid    <= 1'b0;
    wr.trunc_valid <= 1'b0;
    trunc_vc = -1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (trunc_vc < 0 && trunc_pending[v] && trunc_at[v] <= at) trunc_vc = v;
    end
    if (trunc_vc >= 0) begin
      wr.trunc_valid <= 1'b1;
      wr.trunc_vc    <= VC_BITS'(trunc_vc);
      trunc_pending[trunc_vc] = 1'b0;
    end

    // Like the upstream sender, a packet starts only when the buffer can
    // take all length + 1 flits that its head announces.
    if (rx_en && occupancy() < IBUF_FLITS && !chance(gap_pct)) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (v != trunc_vc
            && ((cur_id[v] >= 0)
                || (!trunc_pending[v] && tx_q[v].size() != 0
                    && occupancy() + reserved + p_len[tx_q[v][0]] + 1 <= IBUF_FLITS))) begin
          eligible.push_back(v);
        end
      end
      if (eligible.size() != 0) begin
        int v;
        int id;
        int k;
        bit tail;
        v = eligible[urand(0, eligible.size()-1)];
        if (cur_id[v] < 0) begin
          cur_id[v] = tx_q[v].pop_front();
          cur_k[v]  = 0;
          reserved  = reserved + p_len[cur_id[v]] + 1;
        end
        id   = cur_id[v];
        k    = cur_k[v];
        tail = p_kind[id] != KIND_TRUNC && k == p_nflits[id] - 1;
        wr.wr_valid <= 1'b1;
        wr.wr_vc    <= VC_BITS'(v);
        wr.wr_data  <= gen_data(id, k);
        wr.wr_head  <= k == 0;
        wr.wr_tail  <= tail;
        wr.wr_err   <= tail && (p_err[id] || p_kind[id] == KIND_EARLY);
        wr.wr_pool  <= p_pool[id];
        writes++;
        reserved--;
        vc_occ[v]++;
        write_count[v][p_pool[id]]++;
        f_write_cyc[id*16+k] = at;
        if (occupancy() > max_occ) max_occ = occupancy();
        if (occupancy() == IBUF_FLITS) begin
          int lowest;
          lowest = IBUF_FLITS;
          for (int u = 0; u < NUM_VCS; u++) if (vc_occ[u] < lowest) lowest = vc_occ[u];
          if (lowest > min_vc_occ_at_full) min_vc_occ_at_full = lowest;
        end
        if (k == 0) begin
          p_write_cyc[id] = at;
          rt_v[0] = 1'b1;
          rt_id[0] = id;
          vc_list[v].push_back(id);
          if (p_drop[id] == 0) key_q[v*NUM_TARGETS+target_of(p_port[id], p_ovc[id])].push_back(id);
        end
        cur_k[v]++;
        if (cur_k[v] == p_nflits[id]) begin
          cur_id[v] = -1;
          reserved  = reserved - (p_len[id] + 1 - p_nflits[id]);
          if (p_kind[id] == KIND_TRUNC) begin
            trunc_pending[v] = 1'b1;
            trunc_at[v]      = at + 1 + p_trunc_delay[id];
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle models
  // --------------------------------------------------------------------------
  // Outputs of the cycle that just ended are taken first, then the inputs of
  // the next cycle are driven.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr.wr_valid    <= 1'b0;
      wr.wr_vc       <= '0;
      wr.wr_data     <= '0;
      wr.wr_head     <= 1'b0;
      wr.wr_tail     <= 1'b0;
      wr.wr_err      <= 1'b0;
      wr.wr_pool     <= 1'b0;
      wr.trunc_valid <= 1'b0;
      wr.trunc_vc    <= '0;
      rtres.valid    <= 1'b0;
      rtres.route    <= '0;
      for (int c = 0; c < TILE_DIM; c++) begin
        row.gnt_valid[c] <= 1'b0;
        row.gnt[c]       <= '0;
        row.room_ret[c]  <= '0;
      end
      cyc <= 0;
      last_progress = 0;
      if (first_flit_en) begin
        drive_intake(0);
        first_flit_en = 1'b0;
      end
    end else begin
      logic [NUM_CLASSES-1:0] ret[TILE_DIM];

      // ---- outputs of cycle cyc
      if (wr.free_valid) begin
        frees++;
        vc_occ[wr.free_vc]--;
        free_count[wr.free_vc][wr.free_pool]++;
        if (free_count[wr.free_vc][wr.free_pool] > write_count[wr.free_vc][wr.free_pool])
          $fatal(
              1, "tb_ibuf: VC %0d pool %0d freed more slots than written", wr.free_vc, wr.free_pool
          );
      end
      if (cfg.ibuf_ev.valid) ev_seen[cfg.ibuf_ev.code][cfg.ibuf_ev.vc]++;
      if (cfg.move_nonmin) n_strobe++;
      if (cfg.move_revised) n_strobe_rev++;
      check_move_reads();
      if (row.req_valid) take_request(row.req);
      if (row.flit_valid) take_flit(row.flit, row.flit_col);

      // ---- target counts that hold back packets with an alternate
      // The count of cycle cyc still holds the answers on gnt in that cycle.
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int i = vc_first[v]; i < vc_list[v].size(); i++) begin
          int c;
          int t;
          c = vc_list[v][i];
          t = target_of(p_port[c], p_ovc[c]);
          if (p_route_cyc[c] >= 0 && p_route_cyc[c] < cyc && !p_requested[c] && p_drop[c] == 0
              && p_has_alt[c] && answer_q[t].size() + answer_next[t] >= REQ_SLOT_DEPTH) begin
            p_held_run[c]++;
            if (timeout != 0 && p_held_run[c] >= timeout) p_movable[c] = 1'b1;
          end else begin
            p_held_run[c] = 0;
          end
        end
      end
      for (int t = 0; t < NUM_TARGETS; t++) answer_next[t] = 0;

      // ---- route results for cycle cyc + 1
      rtres.valid <= rt_v[2];
      if (rt_v[2]) begin
        mr_route_t route;
        int        id;
        id                    = rt_id[2];
        route.drop            = mr_drop_e'(p_drop[id]);
        route.out_port        = PORT_BITS'(p_port[id]);
        route.out_vc          = VC_BITS'(p_ovc[id]);
        route.nonminimal      = p_nonmin[id];
        route.inter_group     = GROUP_BITS'(p_igroup[id]);
        route.revised         = p_revised[id];
        route.has_alt         = p_has_alt[id];
        route.alt_port        = PORT_BITS'(p_alt_port[id]);
        route.alt_vc          = VC_BITS'(p_alt_ovc[id]);
        route.alt_inter_group = GROUP_BITS'(p_alt_igroup[id]);
        route.alt_revised     = p_alt_rev[id];
        route.ordered         = p_ordered[id];
        route.in_vc           = VC_BITS'(p_vc[id]);
        rtres.route <= route;
        p_route_cyc[id] = cyc + 1;
      end
      rt_v[2]  = rt_v[1];
      rt_id[2] = rt_id[1];
      rt_v[1]  = rt_v[0];
      rt_id[1] = rt_id[0];
      rt_v[0]  = 1'b0;

      // ---- intake for cycle cyc + 1
      drive_intake(cyc + 1);

      // ---- grants for cycle cyc + 1
      // A cancelled request with no grant must have been cancelled within
      // the timeout plus one cycle per other cancel of the window.
      if (timeout != 0) begin
        for (int t = 0; t < NUM_TARGETS; t++) begin
          foreach (target_q[t][k]) begin
            int id;
            id = target_q[t][k];
            if (p_has_alt[id] && p_cancel_cyc[id] < 0 && cyc - p_req_cyc[id] > timeout + NUM_TAGS)
              $fatal(
                  1,
                  "tb_ibuf: packet %0d waits %0d cycles without a cancel",
                  id,
                  cyc - p_req_cyc[id]
              );
          end
        end
      end
      begin
        int denied;
        denied = 0;
        for (int c = 0; c < TILE_DIM; c++) begin
          if (deny_q[c].size() != 0 && deny_at[c][0] <= cyc + 1) denied++;
        end
        if (denied > 1) cov_deny_same++;
      end
      for (int c = 0; c < TILE_DIM; c++) begin
        int cands[$];
        cands.delete();
        row.gnt_valid[c] <= 1'b0;
        if (deny_q[c].size() != 0 && deny_at[c][0] <= cyc + 1) begin
          mr_gnt_t grant;
          int      id;
          id = deny_q[c].pop_front();
          void'(deny_at[c].pop_front());
          grant      = '0;
          grant.tag0 = TAG_BITS'(p_tag[id]);
          grant.deny = 1'b1;
          answer(id, cyc + 1);
          move_packet(id);
          p_deny_cyc[id] = cyc + 1;
          move_start_q.push_back(cyc + 2);
          if (rr_on) rr_add(p_tag[id], cyc + 2);
          cov_deny++;
          row.gnt_valid[c] <= 1'b1;
          row.gnt[c]       <= grant;
          continue;
        end
        if (grant_en) begin
          for (int t = 0; t < NUM_TARGETS; t++) begin
            if ((t / NUM_VCS) % TILE_DIM == c && target_q[t].size() != 0
                && p_ready_at[target_q[t][0]] <= cyc + 1
                && cyc + 1 >= target_gnt_cyc[t] + lane_gap) begin
              cands.push_back(t);
            end
          end
        end
        if (cands.size() != 0) begin
          mr_gnt_t grant;
          int      t;
          int      id0;
          int      id1;
          bit      skip_deny;
          t                 = cands[urand(0, cands.size()-1)];
          id0               = target_q[t].pop_front();
          id1               = -1;
          target_gnt_cyc[t] = cyc + 1;
          grant             = '0;
          grant.tag0        = TAG_BITS'(p_tag[id0]);
          grant.pool        = chance(50);
          grant.epoch       = chance(50);
          grant.drop        = chance(gdrop_pct);
          // The slot of a cancelled request is off its lane until the denial,
          // so no grant passes over it to a later request of its target.
          skip_deny         = 1'b0;
          foreach (deny_q[c][k]) begin
            if (answer_target[deny_q[c][k]] == t && p_req_cyc[deny_q[c][k]] > p_req_cyc[id0])
              skip_deny = 1'b1;
          end
          if (skip_deny) cov_two_held++;
          if (target_q[t].size() != 0 && !skip_deny
              && p_ready_at[target_q[t][0]] <= cyc + 1 + int'(lane_gap != 0) && chance(
                  two_pct
              )) begin
            id1        = target_q[t].pop_front();
            grant.two  = 1'b1;
            grant.tag1 = TAG_BITS'(p_tag[id1]);
            cov_two++;
            if (p_vc[id1] == p_vc[id0] && id1 < id0) cov_two_older++;
          end
          if (grant.drop) cov_gdrop++;
          for (int n = 0; n < 2; n++) begin
            int id;
            id = (n == 0) ? id0 : id1;
            if (id >= 0) begin
              p_granted[id] = 1'b1;
              p_gdrop[id] = grant.drop;
              p_gpool[id] = grant.pool;
              p_gepoch[id] = grant.epoch;
              p_gnt_cyc[id] = cyc + 1;
              tag_busy[p_tag[id]] = 1'b0;
              if (!grant.drop) rb_granted[buf_of(p_port[id], p_ovc[id])].push_back(id);
              answer(id, cyc + 1);
              if (grant.drop) begin
                ev_expect[EV_DROP_DOWN][p_vc[id]]++;
                n_finished++;
              end
            end
          end
          row.gnt_valid[c] <= 1'b1;
          row.gnt[c]       <= grant;
        end
      end

      // ---- row buffer drain for cycle cyc + 1
      for (int c = 0; c < TILE_DIM; c++) ret[c] = '0;
      if (drain_en) begin
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (rb_count[b] > 0 && chance(drain_pct)) begin
            rb_count[b]--;
            ret[b%TILE_DIM][b/TILE_DIM] = 1'b1;
          end
        end
      end
      for (int c = 0; c < TILE_DIM; c++) row.room_ret[c] <= ret[c];

      if (dut.u_route.fill_valid_q) cov_fill++;
      if (dut.u_window.u_send.fast_valid) cov_fast++;
      if (dut.u_window.u_send.fast_valid && dut.u_dispatch.start_sel) cov_fast_drop++;
      if (dut.u_dispatch.queue_count_q == 2'd2) cov_queue_full++;
      if (dut.u_store.u_free.pop) cov_reuse++;
      if (dut.u_dispatch.link_seen && dut.u_dispatch.link_next != dut.u_dispatch.slot_q + 1'b1)
        cov_jump++;
      if (dut.u_store.link_take) cov_link_hold++;
      if (dut.u_store.cut_take) cov_cut_hold++;
      if (dut.u_dispatch.slot_cut && dut.u_store.link_rd_q) cov_cut_ram++;
      if (dut.u_store.cut_pend_q != '0 && dut.u_store.link_we) cov_cut_wait++;
      if (dut.u_store.cut_we && dut.u_store.w1_valid_q
          && dut.u_store.cut_vc == dut.u_store.w1_vc_q
          && (dut.u_store.cut_pend_q & ((8'(1) << dut.u_store.w1_vc_q) - 8'(1))) != '0)
        cov_cut_first++;
      if (dut.u_dispatch.slot_cut && dut.u_dispatch.active_q && dut.u_dispatch.cur_drop)
        cov_drop_trunc++;
      if (dut.u_dispatch.slot_cut && dut.u_dispatch.active_q
          && dut.u_dispatch.slot_q == dut.u_dispatch.cur_q.slot)
        cov_head_cut++;

      if (wr.free_valid || row.flit_valid || row.req_valid) last_progress = cyc;
      if (cyc - last_progress > 5000) begin
        dump_state();
        $fatal(1, "tb_ibuf: no progress for 5000 cycles");
      end
      if (verbose && cyc % 1000 == 0) $display("tb_ibuf: cycle %0d", cyc);
      cyc <= cyc + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Phase helpers
  // --------------------------------------------------------------------------
  task automatic settings(input int gap, input int gmin, input int gmax, input int two,
                          input int gdrop, input int drain);
    gap_pct   = gap;
    gnt_min   = gmin;
    gnt_max   = gmax;
    two_pct   = two;
    gdrop_pct = gdrop;
    drain_pct = drain;
  endtask

  function automatic bit quiet();
    bit idle;
    idle = occupancy() == 0 && bus_id < 0 && n_finished == npkts;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (tx_q[v].size() != 0 || cur_id[v] >= 0 || trunc_pending[v]) idle = 1'b0;
    end
    for (int b = 0; b < NUM_BUFS; b++) if (rb_count[b] != 0) idle = 1'b0;
    return idle;
  endfunction

  task automatic wait_quiet(input string phase, input int limit);
    int start;
    start = cyc;
    while (!quiet()) begin
      @(negedge clk);
      if (cyc - start > limit) begin
        $display("tb_ibuf: %s stuck: occupancy %0d, finished %0d of %0d, bus packet %0d", phase,
                 occupancy(), n_finished, npkts, bus_id);
        $fatal(1, "tb_ibuf: %s did not drain in %0d cycles", phase, limit);
      end
    end
    repeat (4) @(negedge clk);
    check_events(phase);
    check_slots(phase);
  endtask

  // Every slot is back: never used since reset, or on the free list.
  task automatic check_slots(input string phase);
    int unused;
    int listed;
    unused = IBUF_FLITS - int'(dut.u_store.u_free.fill_q);
    listed = int'(dut.u_store.u_free.ram_count_q) + int'(dut.u_store.u_free.stage_count_q)
             + int'(dut.u_store.u_free.land_q);
    if (unused + listed != IBUF_FLITS)
      $fatal(
          1,
          "tb_ibuf: %s idle with %0d unused and %0d listed slots, not %0d",
          phase,
          unused,
          listed,
          IBUF_FLITS
      );
  endtask

  task automatic check_events(input string phase);
    for (int code = 0; code < 16; code++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (ev_seen[code][v] != ev_expect[code][v])
          $fatal(
              1,
              "tb_ibuf: %s event %0d VC %0d seen %0d, expected %0d",
              phase,
              code,
              v,
              ev_seen[code][v],
              ev_expect[code][v]
          );
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int pool = 0; pool < 2; pool++) begin
        if (free_count[v][pool] != write_count[v][pool])
          $fatal(
              1,
              "tb_ibuf: %s VC %0d pool %0d wrote %0d flits, freed %0d",
              phase,
              v,
              pool,
              write_count[v][pool],
              free_count[v][pool]
          );
      end
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  int  lat_route_req;
  int  lat_grant_flit;
  real drain_rate;

  // one packet on an idle unit
  task automatic phase_zero_load();
    int id;
    settings(0, 3, 3, 0, 0, 100);
    grant_en = 1'b1;
    drain_en = 1'b1;
    id = add_pkt(3, 2, 3, KIND_NORMAL, 0, NUM_PORTS - 1, 5);
    wait_quiet("zero load", 200);
    lat_route_req  = p_req_cyc[id] - p_route_cyc[id];
    lat_grant_flit = p_head_cyc[id] - p_gnt_cyc[id];
    $display(
        "tb_ibuf: zero load: route result to request %0d cycles, grant to first flit %0d cycles",
        lat_route_req, lat_grant_flit);
    if (lat_route_req > 3) $fatal(1, "tb_ibuf: route result to request over 3 cycles");
    if (lat_grant_flit > 3) $fatal(1, "tb_ibuf: grant to first flit over 3 cycles");
  endtask

  // Three packets to one row buffer with the drain held. The first ends
  // short, its refund must let the second through, and the third must wait.
  task automatic refund_case(input string name, input int vc, input int kind, input int stored,
                             input int delay, input int sent, input bit hold_grants,
                             input int want_form);
    int first;
    int second;
    int third;
    int room_left;
    settings(0, 1, 1, 0, 0, 100);
    drain_en = 1'b0;
    grant_en = !hold_grants;
    first = add_pkt(vc, 8, stored, kind, 0, 0, 1);
    p_trunc_delay[first] = delay;
    wait_cycles(stored + delay + 20);
    grant_en  = 1'b1;
    room_left = ROW_BUF_FLITS - sent;
    second    = add_pkt(vc, room_left - 1, room_left, KIND_NORMAL, 0, 0, 1);
    third     = add_pkt(vc, 0, 1, KIND_NORMAL, 0, 0, 1);
    wait_cycles(80);
    if (!p_done[first] || p_form[first] != want_form)
      $fatal(
          1,
          "tb_ibuf: %s first packet done %0d form %0d, expected form %0d",
          name,
          p_done[first],
          p_form[first],
          want_form
      );
    if (!p_done[second])
      $fatal(1, "tb_ibuf: %s refund did not free room for a %0d flit packet", name, room_left);
    if (!p_granted[third] || p_dispatched[third])
      $fatal(
          1,
          "tb_ibuf: %s third packet granted %0d dispatched %0d with the row buffer full",
          name,
          p_granted[third],
          p_dispatched[third]
      );
    drain_en = 1'b1;
    wait_quiet(name, 400);
    $display("tb_ibuf: %s: %0d flits sent of 9 reserved, room refund checked", name, sent);
  endtask

  task automatic phase_refund();
    refund_case("early tail", 0, KIND_EARLY, 2, 0, 2, 1'b0, FORM_NONE);
    refund_case("truncation before dispatch", 1, KIND_TRUNC, 3, 2, 3, 1'b1, FORM_TAIL);
    refund_case("truncation after dispatch", 2, KIND_TRUNC, 3, 40, 4, 1'b0, FORM_EXTRA);
  endtask

  // random traffic with holds, drops, truncation and two-tag grants
  task automatic phase_random(input int count);
    int made;
    int start;
    int load_pct;
    settings(20, 1, 12, 50, 5, 70);
    grant_en = 1'b1;
    drain_en = 1'b1;
    made     = 0;
    start    = cyc;
    load_pct = 60;
    while (made < count) begin
      if (cyc - start > 200 * count) $fatal(1, "tb_ibuf: random traffic stalled");
      if ((cyc - start) % 1000 == 0) load_pct = chance(50) ? 60 : 2;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (tx_q[v].size() < 3 && made < count && chance(load_pct)) begin
          void'(rand_pkt(v, 6, 20));
          made++;
        end
      end
      if (chance(2)) grant_en = !grant_en;
      if (chance(2)) drain_en = !drain_en;
      if (chance(1)) gap_pct = urand(0, 60);
      wait_cycles(1);
    end
    grant_en = 1'b1;
    drain_en = 1'b1;
    wait_quiet("random", 20000);
    $display(
        "tb_ibuf: random: %0d packets in %0d cycles, peak occupancy %0d, route to request %0d..%0d, grant to flit %0d..%0d",
        count, cyc - start, max_occ, lat_rr_min, lat_rr_max, lat_gf_min, lat_gf_max);
  endtask

  // Requests that wait past the timeout are cancelled, most are denied and
  // move to their alternate, the rest are granted after the cancel.
  task automatic phase_deny(input string name, input int limit, input int count);
    int made;
    int start;
    int moves_before;
    int revised_before;
    moves_before   = n_moves;
    revised_before = n_moves_rev;
    settings(10, 1, 4 * limit + 20, 30, 0, 80);
    alt_pct             = 60;
    deny_pct            = 75;
    timeout             = limit;
    cfg.reroute_timeout = TIMEOUT_BITS'(limit);
    grant_en            = 1'b1;
    drain_en            = 1'b1;
    made                = 0;
    start               = cyc;
    while (made < count) begin
      if (cyc - start > 200 * count) $fatal(1, "tb_ibuf: %s traffic stalled", name);
      for (int v = 0; v < NUM_VCS; v++) begin
        if (tx_q[v].size() < 3 && made < count && chance(40)) begin
          void'(rand_pkt(v, 0, 10));
          made++;
        end
      end
      wait_cycles(1);
    end
    wait_quiet(name, 40000);
    timeout             = 0;
    cfg.reroute_timeout = '0;
    alt_pct             = 30;
    wait_cycles(2 * NUM_TAGS);
    if (n_strobe != n_moves || n_strobe_rev != n_moves_rev)
      $fatal(
          1,
          "tb_ibuf: %s: %0d nonminimal and %0d revised strobes for %0d and %0d moves",
          name,
          n_strobe,
          n_strobe_rev,
          n_moves,
          n_moves_rev
      );
    $display("tb_ibuf: %s: timeout %0d, %0d packets, %0d moved, %0d of them revised", name, limit,
             count, n_moves - moves_before, n_moves_rev - revised_before);
  endtask

  // Four input VCs share one target, and requests without an alternate wait
  // long for their grants, so they fill the slot and hold back the packets
  // with an alternate behind them.
  task automatic phase_held(input string name, input int limit, input int count);
    int made;
    int start;
    int moves_before;
    int local_before;
    moves_before = n_moves;
    local_before = cov_local_move;
    settings(10, 1, 40 * limit, 30, 0, 80);
    alt_pct             = 50;
    deny_pct            = 100;
    timeout             = limit;
    cfg.reroute_timeout = TIMEOUT_BITS'(limit);
    grant_en            = 1'b1;
    drain_en            = 1'b1;
    made                = 0;
    start               = cyc;
    while (made < count) begin
      if (cyc - start > 400 * count) $fatal(1, "tb_ibuf: %s traffic stalled", name);
      for (int v = 0; v < 4; v++) begin
        if (tx_q[v].size() < 3 && made < count && chance(40)) begin
          int len;
          len = urand(0, MAX_PKT_FLITS - 1);
          void'(add_pkt(v, len, len + 1, KIND_NORMAL, 0, 1, 2));
          made++;
        end
      end
      wait_cycles(1);
    end
    wait_quiet(name, 80000);
    timeout             = 0;
    cfg.reroute_timeout = '0;
    alt_pct             = 30;
    deny_pct            = 0;
    wait_cycles(2 * NUM_TAGS);
    if (n_strobe != n_moves || n_strobe_rev != n_moves_rev)
      $fatal(
          1,
          "tb_ibuf: %s: %0d nonminimal and %0d revised strobes for %0d and %0d moves",
          name,
          n_strobe,
          n_strobe_rev,
          n_moves,
          n_moves_rev
      );
    if (cov_local_move == local_before)
      $fatal(1, "tb_ibuf: %s: no packet moved without a request", name);
    $display("tb_ibuf: %s: timeout %0d, %0d packets, %0d moved, %0d of them without a request",
             name, limit, count, n_moves - moves_before, cov_local_move - local_before);
  endtask

  // Denials on the low tags in falling tag order, one per tile column and
  // cycle, while two packets of the top VC wait for their moves among them.
  // The low packets move to a target that four packets without an
  // alternate keep full, so the request bus is free for the top VC and its
  // packets request again three cycles after their reads.
  task automatic phase_deny_stream(input string name, input int limit);
    int blockers[$];
    int low[$];
    int probes[$];
    int order[$];
    int targets[$];
    int block_target;
    int probe_alt[2];
    int start;
    int first;
    int n;
    settings(0, 1, 1, 0, 0, 100);
    timeout             = limit;
    cfg.reroute_timeout = TIMEOUT_BITS'(limit);
    deny_pct            = 100;
    deny_hold           = 1'b1;
    grant_en            = 1'b0;
    drain_en            = 1'b1;
    block_target        = target_of(NUM_PORTS - 1, 3);
    probe_alt[0]        = target_of(NUM_PORTS - 1, 5);
    probe_alt[1]        = target_of(NUM_PORTS - 2, 6);
    for (int t = 0; t < NUM_TARGETS; t++) begin
      if (t != block_target && t != probe_alt[0] && t != probe_alt[1]) targets.push_back(t);
    end

    // Slot of the block target full
    for (int k = 0; k < REQ_SLOT_DEPTH; k++) begin
      int id;
      id = add_pkt(6, 0, 1, KIND_NORMAL, 0, block_target / NUM_VCS, block_target % NUM_VCS);
      p_has_alt[id] = 1'b0;
      p_ordered[id] = 1'b0;
      blockers.push_back(id);
    end
    start = cyc;
    foreach (blockers[k]) begin
      while (!p_requested[blockers[k]]) begin
        if (cyc - start > 500) $fatal(1, "tb_ibuf: %s blockers did not request", name);
        wait_cycles(1);
      end
    end

    // Low VCs full, then the top VC
    n = 0;
    for (int v = 0; v < 6; v++) begin
      for (int k = 0; k < WINDOW_K; k++) begin
        int id;
        int t;
        t = targets[n%targets.size()];
        n++;
        id = add_pkt(v, 0, 1, KIND_NORMAL, 0, t / NUM_VCS, t % NUM_VCS);
        p_has_alt[id] = 1'b1;
        p_ordered[id] = 1'b0;
        p_alt_port[id] = block_target / NUM_VCS;
        p_alt_ovc[id] = block_target % NUM_VCS;
        low.push_back(id);
      end
    end
    for (int k = 0; k < 2; k++) begin
      int id;
      int t;
      t = targets[n%targets.size()];
      n++;
      id = add_pkt(NUM_VCS - 1, 0, 1, KIND_NORMAL, 0, t / NUM_VCS, t % NUM_VCS);
      p_has_alt[id] = 1'b1;
      p_ordered[id] = 1'b0;
      p_alt_port[id] = probe_alt[k] / NUM_VCS;
      p_alt_ovc[id] = probe_alt[k] % NUM_VCS;
      probes.push_back(id);
    end

    // Every request cancelled, every denial held
    start = cyc;
    foreach (low[k]) begin
      while (p_cancel_cyc[low[k]] < 0) begin
        if (cyc - start > 2000) $fatal(1, "tb_ibuf: %s low packets were not cancelled", name);
        wait_cycles(1);
      end
    end
    foreach (probes[k]) begin
      while (p_cancel_cyc[probes[k]] < 0) begin
        if (cyc - start > 2000) $fatal(1, "tb_ibuf: %s top packets were not cancelled", name);
        wait_cycles(1);
      end
    end
    wait_cycles(4);

    // Stream: the low ones in falling tag order, two per cycle from the two
    // tile columns, the first top packet with the first denial and the
    // second in the middle
    low.rsort() with (p_tag[item]);
    order = low;
    order.insert(order.size() / 2, probes[1]);
    order.insert(0, probes[0]);
    n = 0;
    for (int c = 0; c < TILE_DIM; c++) begin
      n += deny_q[c].size();
      deny_q[c].delete();
      deny_at[c].delete();
    end
    if (n != order.size())
      $fatal(1, "tb_ibuf: %s holds %0d denials for %0d packets", name, n, order.size());
    rr_clear();
    rr_on = 1'b1;
    first = cyc + 4;
    foreach (order[k]) begin
      int c;
      c = p_port[order[k]] % TILE_DIM;
      deny_at[c].push_back((deny_q[c].size() == 0) ? first : deny_at[c][$] + 1);
      deny_q[c].push_back(order[k]);
    end
    deny_hold = 1'b0;

    // Every move read, then the top packets request on their alternates
    start = cyc;
    while (rr_reads < order.size() || !p_moved[probes[0]] || !p_requested[probes[0]]
           || !p_moved[probes[1]] || !p_requested[probes[1]]) begin
      if (cyc - start > order.size() + 2 * NUM_TAGS + 20)
        $fatal(1, "tb_ibuf: %s moves not all read or requested again", name);
      wait_cycles(1);
    end
    wait_cycles(4);
    rr_on = 1'b0;

    // Read cycle of each top packet, four cycles before its request
    n = 0;
    foreach (probes[k]) begin
      int id;
      int wait_start;
      int read_at;
      int turn_first;
      int turn_last;
      id         = probes[k];
      wait_start = p_deny_cyc[id] + 1;
      read_at    = p_req_cyc[id] - 4;
      turn_first = cyc;
      turn_last  = 0;
      for (int h = 0; h < NUM_TAGS; h++) begin
        int at;
        at = rr_read[rr_key(h, p_tag[id])];
        if (at < turn_first) turn_first = at;
        if (at > turn_last) turn_last = at;
      end
      $display(
          "tb_ibuf: %s: tag %0d denied in cycle %0d, read by cycle %0d, waited %0d cycles, round-robin turn after %0d to %0d, bound %0d",
          name, p_tag[id], p_deny_cyc[id], read_at, read_at - wait_start, turn_first - wait_start,
          turn_last - wait_start, NUM_TAGS - 1);
      if (!p_moved[id] || p_req_cyc[id] <= p_deny_cyc[id]) begin
        $display("tb_ibuf: %s: tag %0d did not request on its alternate", name, p_tag[id]);
        n++;
      end else if (read_at - wait_start > NUM_TAGS - 1) begin
        $display("tb_ibuf: %s: tag %0d read past its bound", name, p_tag[id]);
        n++;
      end else if (read_at > turn_last) begin
        $display("tb_ibuf: %s: tag %0d read %0d cycles after its round-robin turn", name,
                 p_tag[id], read_at - turn_last);
        n++;
      end
    end
    if (n != 0) $fatal(1, "tb_ibuf: %s: %0d moves of the top VC read late", name, n);

    grant_en = 1'b1;
    wait_quiet(name, 20000);
    timeout             = 0;
    cfg.reroute_timeout = '0;
    deny_pct            = 0;
    wait_cycles(2 * NUM_TAGS);
    if (n_strobe != n_moves || n_strobe_rev != n_moves_rev)
      $fatal(
          1,
          "tb_ibuf: %s: %0d nonminimal and %0d revised strobes for %0d and %0d moves",
          name,
          n_strobe,
          n_strobe_rev,
          n_moves,
          n_moves_rev
      );
    $display("tb_ibuf: %s: timeout %0d, %0d denials in a stream of %0d cycles", name, limit,
             order.size(), order.size());
  endtask

  // fill all 512 slots with every VC holding at least a maximum packet
  task automatic phase_full(input string name);
    int total;
    settings(0, 1, 6, 50, 0, 80);
    grant_en           = 1'b0;
    drain_en           = 1'b1;
    max_occ            = occupancy();
    min_vc_occ_at_full = 0;
    total              = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      void'(add_pkt(v, 8, 9, KIND_NORMAL, 0, urand(0, NUM_PORTS - 1), urand(0, NUM_VCS - 1)));
      total = total + 9;
    end
    while (total < IBUF_FLITS) begin
      int len;
      len = urand(0, MAX_PKT_FLITS - 1);
      if (total + len + 1 > IBUF_FLITS) len = IBUF_FLITS - total - 1;
      void'(add_pkt(
          urand(
              0, NUM_VCS - 1
          ),
          len,
          len + 1,
          KIND_NORMAL,
          0,
          urand(
              0, NUM_PORTS - 1
          ),
          urand(
              0, NUM_VCS - 1)
      ));
      total = total + len + 1;
    end
    wait_cycles(IBUF_FLITS + 100);
    if (max_occ != IBUF_FLITS) $fatal(1, "tb_ibuf: %s reached only %0d slots", name, max_occ);
    if (min_vc_occ_at_full < MAX_PKT_FLITS)
      $fatal(1, "tb_ibuf: %s a VC held only %0d slots at full", name, min_vc_occ_at_full);
    grant_en = 1'b1;
    wait_quiet(name, 20000);
    $display("tb_ibuf: %s: reached %0d slots, every VC held at least %0d", name, max_occ,
             min_vc_occ_at_full);
  endtask

  // one or two VCs backlogged, grants prompt and row room always available
  // The flits of two VCs interleave at intake, so their lists do in the RAM.
  task automatic phase_drain(input int vcs, input int min_len, input int max_len,
                             input real target);
    int first_flit;
    int flits_before;
    int window;
    int total;
    int count;
    settings(0, 1, 1, 50, 0, 100);
    grant_en = 1'b0;
    drain_en = 1'b1;
    total    = 0;
    count    = 0;
    while (total < 470) begin
      int len;
      int vc;
      int port;
      int ovc;
      len  = urand(min_len, max_len);
      vc   = (vcs == 2 && count % 2 == 1) ? 6 : 1;
      port = urand(0, NUM_PORTS - 1);
      ovc  = urand(0, NUM_VCS - 1);
      void'(add_pkt(vc, len, len + 1, KIND_NORMAL, 0, port, ovc));
      total = total + len + 1;
      count = count + 1;
    end
    wait_cycles(total + 50);
    window       = 300;
    flits_before = bus_flits;
    grant_en     = 1'b1;
    first_flit   = cyc;
    while (bus_flits == flits_before) wait_cycles(1);
    first_flit = cyc - first_flit;
    wait_cycles(10);
    flits_before = bus_flits;
    wait_cycles(window);
    drain_rate = real'(bus_flits - flits_before) / real'(window);
    if (occupancy() < 40) $fatal(1, "tb_ibuf: %0d VC drain ran out of backlog", vcs);
    wait_quiet("drain", 5000);
    $display(
        "tb_ibuf: %0d VC drain, %0d to %0d flit packets: %0.3f flits per cycle over %0d cycles",
        vcs, min_len + 1, max_len + 1, drain_rate, window);
    if (drain_rate < target) begin
      $fatal(1, "tb_ibuf: %0d VC drain rate %0.3f below %0.2f", vcs, drain_rate, target);
    end
  endtask

  // One flow to one output VC at link rate, or alternating between the two
  // classes. Grants follow the lane timing of the tile and the allocator. A
  // request shows on the lane two cycles after the request bus, a second
  // request one cycle after it, and a lane is granted two cycles after it
  // was seen, at most every four cycles and for two requests when it shows
  // two.
  task automatic phase_flow(input bit both, input int len, input real target);
    int  count;
    int  start_flits;
    int  first_cyc;
    real rate;
    settings(0, 5, 5, 100, 0, 100);
    lane_gap = 4;
    grant_en = 1'b1;
    drain_en = 1'b1;
    count = 150;
    start_flits = bus_flits;
    for (int k = 0; k < count; k++) begin
      int cls;
      cls = both ? k % 2 : 0;
      void'(add_pkt(cls * 4, len, len + 1, KIND_NORMAL, 0, NUM_PORTS - 1, cls * 4));
    end
    first_cyc = -1;
    while (bus_flits - start_flits < count * (len + 1)) begin
      wait_cycles(1);
      if (first_cyc < 0 && bus_flits != start_flits) first_cyc = cyc;
    end
    rate = real'(count * (len + 1)) / real'(cyc - first_cyc + 1);
    wait_quiet("flow", 5000);
    lane_gap = 0;
    $display("tb_ibuf: flow of %0d-flit packets, %s: %0.3f flits per cycle", len + 1,
             both ? "both classes" : "one class", rate);
    if (rate < target) begin
      $fatal(1, "tb_ibuf: flow of %0d-flit packets below %0.2f", len + 1, target);
    end
  endtask

  // One VC written at about half rate while its packets are granted at once,
  // so the read engine catches up and waits at the last stored flit. Each
  // flit it waited for must be on the row bus four cycles after its write,
  // the same as a flit read from the RAM the cycle after it was linked.
  task automatic phase_stream();
    int count_before;
    settings(50, 1, 1, 0, 0, 100);
    grant_en     = 1'b1;
    drain_en     = 1'b1;
    count_before = lat_ct_count;
    lat_ct_max   = 0;
    for (int n = 0; n < 60; n++) begin
      void'(add_pkt(
          2,
          MAX_PKT_FLITS - 1,
          MAX_PKT_FLITS,
          KIND_NORMAL,
          0,
          urand(
              0, NUM_PORTS - 1
          ),
          urand(
              0, NUM_VCS - 1)
      ));
    end
    wait_quiet("stream", 5000);
    $display(
        "tb_ibuf: stream: %0d flits found the read engine waiting, write to row bus at most %0d cycles",
        lat_ct_count - count_before, lat_ct_max);
    if (lat_ct_count - count_before < 50)
      $fatal(1, "tb_ibuf: stream waited for only %0d flits", lat_ct_count - count_before);
    if (lat_ct_max > 4)
      $fatal(1, "tb_ibuf: stream flit took %0d cycles from write to row bus", lat_ct_max);
  endtask

  // Maximum packets back to back into one row buffer, which holds exactly
  // one of them. Each head must wait for the room of the previous tail. The
  // testbench returns room in the cycle after a flit arrives, one cycle
  // sooner than a tile, so the tail to head gap here is four cycles.
  task automatic phase_room_loop();
    settings(0, 1, 1, 0, 0, 100);
    grant_en  = 1'b1;
    drain_en  = 1'b1;
    tail_buf  = -1;
    gap_count = 0;
    gap_min   = 1000;
    gap_max   = 0;
    for (int n = 0; n < 40; n++) begin
      void'(add_pkt(3, MAX_PKT_FLITS - 1, MAX_PKT_FLITS, KIND_NORMAL, 0, 0, 1));
    end
    wait_quiet("room loop", 5000);
    $display("tb_ibuf: room loop: tail to next head %0d..%0d cycles over %0d packets", gap_min,
             gap_max, gap_count);
    if (gap_count < 30) $fatal(1, "tb_ibuf: room loop saw only %0d packet pairs", gap_count);
    if (gap_max > 4) $fatal(1, "tb_ibuf: room loop gap of %0d cycles", gap_max);
  endtask

  // Pairs of packets to two tile columns with half of the grants drops. A
  // drop granted one cycle ahead of the other packet starts at once, and
  // the fast start of the other packet must wait in the queue behind it.
  task automatic phase_fast_drop(input int rounds);
    int hits;
    settings(0, 1, 3, 0, 50, 100);
    grant_en = 1'b1;
    drain_en = 1'b1;
    hits     = cov_fast_drop;
    for (int n = 0; n < rounds; n++) begin
      int len;
      len = urand(0, MAX_PKT_FLITS - 1);
      void'(add_pkt(0, len, len + 1, KIND_NORMAL, 0, 0, urand(0, NUM_VCS - 1)));
      len = urand(0, MAX_PKT_FLITS - 1);
      void'(add_pkt(1, len, len + 1, KIND_NORMAL, 0, 1, urand(0, NUM_VCS - 1)));
      wait_quiet("fast start behind a drop", 500);
    end
    hits = cov_fast_drop - hits;
    $display("tb_ibuf: fast start behind a drop: %0d of %0d packet pairs", hits, rounds);
    if (hits == 0) $fatal(1, "tb_ibuf: no fast start met a drop");
  endtask

  // Short truncated packets on every VC at full intake rate, so truncations
  // wait for the link RAM port and meet the read engine at every point.
  task automatic phase_trunc_storm(input int count);
    settings(0, 1, 6, 30, 10, 90);
    grant_en = 1'b1;
    drain_en = 1'b1;
    for (int n = 0; n < count; n++) begin
      int id;
      int len;
      int vc;
      vc = urand(0, NUM_VCS - 1);
      len = urand(1, MAX_PKT_FLITS - 1);
      id = add_pkt(
          vc,
          len,
          urand(
              1, len
          ),
          chance(
              80
          ) ? KIND_TRUNC : KIND_EARLY,
          chance(
              10
          ) ? urand(
              1, 2
          ) : 0,
          urand(
              0, NUM_PORTS - 1
          ),
          urand(
              0, NUM_VCS - 1)
      );
      p_trunc_delay[id] = chance(70) ? urand(0, 2) : urand(3, 30);
    end
    wait_quiet("truncation storm", 40000);
    $display("tb_ibuf: truncation storm: %0d packets", count);
  endtask

  // The unit must take a flit in the first cycle after reset. Its RAMs still
  // hold the words of the traffic before the reset.
  task automatic phase_first_flit();
    settings(0, 1, 4, 30, 0, 100);
    grant_en = 1'b1;
    drain_en = 1'b1;
    rst_n    = 1'b0;
    wait_cycles(3);
    model_clear();
    for (int n = 0; n < 40; n++) void'(rand_pkt(urand(0, NUM_VCS - 1), 0, 20));
    first_flit_en = 1'b1;
    wait_cycles(1);
    rst_n = 1'b1;
    if (!wr.wr_valid || !wr.wr_head) $fatal(1, "tb_ibuf: no head in the first cycle after reset");
    wait_quiet("first flit", 5000);
    $display("tb_ibuf: flit taken in the first cycle after reset");
  endtask

  // reset in mid-traffic, then the unit must work from a clean state
  task automatic phase_reset();
    settings(10, 1, 8, 50, 5, 70);
    grant_en = 1'b1;
    drain_en = 1'b1;
    for (int n = 0; n < 200; n++) void'(rand_pkt(urand(0, NUM_VCS - 1), 6, 20));
    wait_cycles(300);
    if (occupancy() == 0) $fatal(1, "tb_ibuf: reset phase found the buffer empty");
    $display("tb_ibuf: reset in mid-traffic with %0d slots in use", occupancy());
    rst_n = 1'b0;
    wait_cycles(3);
    model_clear();
    rst_n = 1'b1;
    for (int n = 0; n < 300; n++) void'(rand_pkt(urand(0, NUM_VCS - 1), 6, 20));
    wait_quiet("after reset", 20000);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int count;
    if (!$value$plusargs("pkts=%d", count)) count = 4000;
    verbose             = $test$plusargs("verbose");
    cov_fill            = 0;
    cov_fast            = 0;
    cov_fast_drop       = 0;
    cov_two             = 0;
    cov_two_held        = 0;
    cov_two_older       = 0;
    cov_gdrop           = 0;
    cov_rdrop           = 0;
    cov_early           = 0;
    cov_form_tail       = 0;
    cov_form_extra      = 0;
    cov_slot_full       = 0;
    cov_queue_full      = 0;
    cov_reuse           = 0;
    cov_jump            = 0;
    cov_link_hold       = 0;
    cov_cut_hold        = 0;
    cov_cut_ram         = 0;
    cov_cut_wait        = 0;
    cov_cut_first       = 0;
    cov_drop_trunc      = 0;
    cov_head_cut        = 0;
    cov_turn            = 0;
    lat_ct_count        = 0;
    lat_ct_max          = 0;
    first_flit_en       = 1'b0;
    alt_pct             = 30;
    deny_pct            = 0;
    timeout             = 0;
    n_moves             = 0;
    n_moves_rev         = 0;
    n_strobe            = 0;
    n_strobe_rev        = 0;
    deny_hold           = 1'b0;
    rr_on               = 1'b0;
    cfg.reroute_timeout = '0;
    lat_rr_min          = 1000;
    lat_rr_max          = 0;
    lat_gf_min          = 1000;
    lat_gf_max          = 0;
    rx_en               = 1'b1;
    grant_en            = 1'b0;
    drain_en            = 1'b0;
    settings(0, 1, 1, 0, 0, 100);
    model_clear();

    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    phase_zero_load();
    phase_refund();
    phase_random(count);
    phase_full("full buffer");
    phase_drain(2, 0, MAX_PKT_FLITS - 1, 0.95);
    phase_drain(2, 1, 1, 0.95);
    phase_drain(1, 0, MAX_PKT_FLITS - 1, 0.95);
    // One VC fills its window at most every other cycle, which is the rate
    // two-flit packets need with nothing to spare.
    phase_drain(1, 1, 1, 0.85);
    // Single-flit packets are bound by the window turnover, so this run only
    // reports the rate.
    if ($test$plusargs("short_drain")) phase_drain(2, 0, 0, 0.0);
    // Link-rate targets of one flow, 0.5 for 1-flit packets and 0.9 above
    for (int both = 0; both < 2; both++) begin
      for (int len = 0; len < MAX_PKT_FLITS; len++) begin
        phase_flow(1'(both), len, (len == 0) ? 0.5 : 0.9);
      end
    end
    phase_stream();
    phase_room_loop();
    phase_fast_drop(200);
    phase_trunc_storm(1500);
    phase_reset();
    phase_first_flit();
    phase_deny("denial", 12, 3000);
    phase_deny("denial at once", 1, 1500);
    phase_held("denial behind requests without an alternate", 12, 1000);
    phase_deny_stream("denial stream", 6);
    phase_full("full buffer at the end");

    $display(
        "tb_ibuf: coverage: window fills %0d, fast starts %0d, fast starts behind a drop %0d, queue full %0d",
        cov_fill, cov_fast, cov_fast_drop, cov_queue_full);
    $display(
        "tb_ibuf: coverage: two-tag grants %0d, held behind a denial %0d, with tag1 older %0d, drop grants %0d, route drops %0d, requests that fill a slot %0d",
        cov_two, cov_two_held, cov_two_older, cov_gdrop, cov_rdrop, cov_slot_full);
    $display("tb_ibuf: coverage: early tails %0d, truncation on last flit %0d, closing flits %0d",
             cov_early, cov_form_tail, cov_form_extra);
    $display(
        "tb_ibuf: coverage: slots from the free list %0d, chase to a non-adjacent slot %0d, link taken in its write cycle %0d",
        cov_reuse, cov_jump, cov_link_hold);
    $display(
        "tb_ibuf: coverage: truncation taken while waiting %0d, from the RAM %0d, waiting for the port %0d, ahead of an older one %0d",
        cov_cut_hold, cov_cut_ram, cov_cut_wait, cov_cut_first);
    $display("tb_ibuf: coverage: truncated drops %0d, truncation after the head alone %0d",
             cov_drop_trunc, cov_head_cut);
    $display("tb_ibuf: coverage: row buffer turns taken while another VC waited %0d", cov_turn);
    if (cov_fill == 0 || cov_fast == 0 || cov_queue_full == 0 || cov_two == 0
        || cov_gdrop == 0 || cov_rdrop == 0 || cov_slot_full == 0 || cov_early == 0
        || cov_form_tail == 0 || cov_form_extra == 0 || cov_reuse == 0 || cov_jump == 0
        || cov_link_hold == 0 || cov_cut_hold == 0 || cov_cut_ram == 0 || cov_cut_wait == 0
        || cov_drop_trunc == 0 || cov_head_cut == 0 || cov_turn == 0)
      $fatal(1, "tb_ibuf: a coverage point was never hit");
    $display(
        "tb_ibuf: coverage: cancels at the timeout %0d, kept %0d, crossing a grant %0d, behind a request without alternate %0d",
        cov_cancel_exact, cov_cancel_kept, cov_cancel_crossed, cov_cancel_behind);
    $display(
        "tb_ibuf: coverage: denials %0d, in one cycle from two tiles %0d, requested again %0d, moved packets sent %0d",
        cov_deny, cov_deny_same, cov_rerequest, cov_moved_sent);
    $display("tb_ibuf: coverage: moves without a request %0d", cov_local_move);
    if (cov_cancel_exact == 0 || cov_cancel_kept == 0 || cov_cancel_behind == 0 || cov_deny == 0
        || cov_deny_same == 0 || cov_rerequest == 0 || cov_moved_sent == 0)
      $fatal(1, "tb_ibuf: a denial coverage point was never hit");
    $display("tb_ibuf: PASS (TILE_DIM %0d)", TILE_DIM);
    $finish;
  end

endmodule
