// ============================================================================
// tb_tile.sv : mr_tile unit testbench with its own reference model
// ============================================================================

module tb_tile;
  import mr_pkg::*;

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------
  localparam int COL = TILE_DIM / 2;
  localparam int NUM_BUFS = TILE_DIM * NUM_CLASSES;
  localparam int NUM_SLOTS = TILE_DIM * TILE_DIM * NUM_VCS;
  localparam int NUM_TAGS = 1 << TAG_BITS;
  localparam int AGE_TOP = int'(AGE_MAX);
  localparam int MAX_ERRORS = 10;

  // Long-head rounds: the claim bounds, and the column buffer return of a
  // flit COL_RET cycles after its start, driven two cycles after the flit
  // is seen on the channel
  localparam int COL_RET = 4;
  localparam int RET_LAG = COL_RET - 2;
  localparam int SWITCH_WAIT = (TILE_DIM + 1) * MAX_PKT_FLITS;
  localparam int CLAIM_WAIT = MAX_PKT_FLITS + COL_RET - 1 + SWITCH_WAIT;
  localparam int LONG_LIMIT = 400;
  localparam int LONG_AGE = 300;
  localparam int OTHER_AGE = 150;
  localparam int CLOSE_HOLD = 2 * MAX_PKT_FLITS;
  localparam int MODE_CLOSE = 1;
  localparam int MODE_STEADY = 2;
  localparam int MODE_SLOW = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Driven by the testbench
  logic                                            d_req_valid   [TILE_DIM];
  mr_req_t                                         d_req         [TILE_DIM];
  logic                                            d_flit_valid  [TILE_DIM];
  mr_fab_flit_t                                    d_flit        [TILE_DIM];
  logic         [  TILE_BITS-1:0]                  d_flit_col    [TILE_DIM];
  logic                                            d_cgnt_valid  [TILE_DIM];
  mr_cgnt_t                                        d_cgnt        [TILE_DIM];
  logic         [NUM_CLASSES-1:0]                  d_croom       [TILE_DIM];

  // Seen from the tile
  logic                                            o_gnt_valid   [TILE_DIM];
  mr_gnt_t                                         o_gnt         [TILE_DIM];
  logic         [NUM_CLASSES-1:0]                  o_room_ret    [TILE_DIM];
  mr_lane_t     [    NUM_VCS-1:0]                  o_lane        [TILE_DIM];
  logic                                            o_cflit_valid [TILE_DIM];
  mr_fab_flit_t                                    o_cflit       [TILE_DIM];

  // The tile ports are packed
  logic         [   TILE_DIM-1:0]                  p_req_valid;
  mr_req_t      [   TILE_DIM-1:0]                  p_req;
  logic         [   TILE_DIM-1:0]                  p_flit_valid;
  mr_fab_flit_t [   TILE_DIM-1:0]                  p_flit;
  logic         [   TILE_DIM-1:0][  TILE_BITS-1:0] p_flit_col;
  logic         [   TILE_DIM-1:0]                  p_gnt_valid;
  mr_gnt_t      [   TILE_DIM-1:0]                  p_gnt;
  logic         [   TILE_DIM-1:0][NUM_CLASSES-1:0] p_room_ret;
  mr_lane_t     [   TILE_DIM-1:0][    NUM_VCS-1:0] p_lane;
  logic         [   TILE_DIM-1:0]                  p_cflit_valid;
  mr_fab_flit_t [   TILE_DIM-1:0]                  p_cflit;
  logic         [   TILE_DIM-1:0]                  p_cgnt_valid;
  mr_cgnt_t     [   TILE_DIM-1:0]                  p_cgnt;
  logic         [   TILE_DIM-1:0][NUM_CLASSES-1:0] p_croom;

  for (genvar k = 0; k < TILE_DIM; k++) begin : g_wire
    assign p_req_valid[k]   = d_req_valid[k];
    assign p_req[k]         = d_req[k];
    assign p_flit_valid[k]  = d_flit_valid[k];
    assign p_flit[k]        = d_flit[k];
    assign p_flit_col[k]    = d_flit_col[k];
    assign o_gnt_valid[k]   = p_gnt_valid[k];
    assign o_gnt[k]         = p_gnt[k];
    assign o_room_ret[k]    = p_room_ret[k];

    assign p_cgnt_valid[k]  = d_cgnt_valid[k];
    assign p_cgnt[k]        = d_cgnt[k];
    assign p_croom[k]       = d_croom[k];
    assign o_lane[k]        = p_lane[k];
    assign o_cflit_valid[k] = p_cflit_valid[k];
    assign o_cflit[k]       = p_cflit[k];
  end

  mr_tile dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .col_id      (TILE_BITS'(COL)),
      .req_valid   (p_req_valid),
      .req         (p_req),
      .flit_valid  (p_flit_valid),
      .flit        (p_flit),
      .flit_col    (p_flit_col),
      .gnt_valid   (p_gnt_valid),
      .gnt         (p_gnt),
      .room_ret    (p_room_ret),
      .lane        (p_lane),
      .cflit_valid (p_cflit_valid),
      .cflit       (p_cflit),
      .cgnt_valid  (p_cgnt_valid),
      .cgnt        (p_cgnt),
      .col_room_ret(p_croom)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  // Cycle c of the model is the clock period in which the tile's flops hold
  // state S(c). The testbench looks at the outputs and drives the inputs
  // at the falling edge, so inputs driven in cycle c shape S(c + 1).
  typedef struct {
    int tag;
    int length;
    bit has_alt;
    bit cancelled;
    int cancel_cyc;
    bit hidden;
  } req_entry_t;

  typedef struct {
    int       cyc;
    mr_cgnt_t cgnt;
  } pick_t;

  typedef struct {
    mr_fab_flit_t flit;
    int           pkt;
    int           since;
  } buf_entry_t;

  // Claims and pick of one output as the switch may hold them, with the
  // contest that the pick won
  typedef struct {
    int claim[NUM_CLASSES];
    int pick;
    int rivals;
    bit older;
    bit sat_tie;
    bit sat_claim;
    bit roomless;
  } switch_state_t;

  int           cyc;
  int           errors;

  // Requests: ungranted entries per slot, grants owed per slot
  req_entry_t   slot_q            [NUM_SLOTS] [          $];
  int           slot_first        [NUM_SLOTS];
  mr_gnt_t      due_q             [NUM_SLOTS] [          $];
  int           in_view           [NUM_SLOTS];
  bit           tag_busy          [ TILE_DIM] [   NUM_TAGS];
  int           tag_slot          [ TILE_DIM] [   NUM_TAGS];
  int           owed              [ TILE_DIM];
  int           last_cgnt         [ TILE_DIM] [    NUM_VCS];
  int           lane_wait         [ TILE_DIM] [    NUM_VCS] [TILE_DIM];
  int           rr_last_in        [ TILE_DIM] [    NUM_VCS];
  int           rr_last_cyc       [ TILE_DIM] [    NUM_VCS];
  int           rr_prev_in        [ TILE_DIM] [    NUM_VCS];

  // Cancels: hold cycles left per slot, denials owed from the next cycle,
  // column grants picked and not yet applied
  int           hold_left         [NUM_SLOTS];
  int           deny_new          [ TILE_DIM];
  bit           cancel_sent       [ TILE_DIM] [   NUM_TAGS];
  bit           tag_alt           [ TILE_DIM] [   NUM_TAGS];
  int           granted_cyc       [ TILE_DIM] [   NUM_TAGS];
  pick_t        pick_q            [ TILE_DIM] [          $];
  int           last_apply        [ TILE_DIM] [    NUM_VCS];

  // Lane view of the previous state
  bit           view_has          [NUM_SLOTS];
  int           view_age          [NUM_SLOTS];
  int           view_len0         [NUM_SLOTS];
  bit           view_alt          [NUM_SLOTS];
  bit           view_two          [NUM_SLOTS];
  bit           view_one          [NUM_SLOTS];
  int           view_len1         [NUM_SLOTS];
  bit           mask_s            [NUM_SLOTS];

  // Row buffers, inputs and column side
  buf_entry_t   buf_q             [ NUM_BUFS] [          $];
  int           room_in           [ TILE_DIM] [NUM_CLASSES];
  mr_fab_flit_t tx_q              [ TILE_DIM] [          $];
  int           tx_col            [ TILE_DIM];
  int           tx_cls            [ TILE_DIM];
  int           tx_refund         [ TILE_DIM];
  int           next_pkt;
  int           room_col          [ TILE_DIM] [NUM_CLASSES];
  int           col_fill          [ TILE_DIM] [NUM_CLASSES];
  bit           chan_open         [ TILE_DIM];
  int           chan_pkt          [ TILE_DIM];
  int           chan_need         [ TILE_DIM];
  int           chan_sent         [ TILE_DIM];

  // Heads at the front per local output, [0] for cycle c - 1, [1] for c - 2,
  // their ages, and those of them with room
  int           front_pkt         [        2] [   TILE_DIM] [NUM_BUFS];
  int           front_age         [        2] [   TILE_DIM] [NUM_BUFS];
  int           room_pkt          [        2] [   TILE_DIM] [NUM_BUFS];
  bit           was_free          [ TILE_DIM];
  bit           last_gap          [ TILE_DIM];

  // Heads eligible in every switch state that agrees with the starts seen
  // so far, and the waits of saturated heads
  int           sure_pkt          [        2] [   TILE_DIM] [NUM_BUFS];
  int           sw_wait           [ TILE_DIM] [   NUM_BUFS];
  int           sw_wait_pkt       [ TILE_DIM] [   NUM_BUFS];
  int           states_most;

  // Long-head rounds
  int           long_mode;
  bit           long_feed;
  int           long_input;
  int           long_cls;
  int           long_out;
  int           long_send_at;
  bit           long_sent;
  int           long_pkt;
  int           long_front;
  int           long_pick;
  int           long_claim;
  int           long_room_at;
  int           long_start;
  bit           long_done;
  int           long_passes;
  int           long_other_held;
  int           long_other_starts;
  int           long_bubbles;
  int           long_room_steps;
  bit           long_fits         [        2];
  int           ret_due           [ TILE_DIM] [NUM_CLASSES] [       $];

  // Stimulus knobs
  bit           gen_on;
  bit           hold_grants;
  int           req_pct;
  int           grant_pct;
  int           two_pct;
  int           pkt_pct;
  int           gap_pct;
  int           drain_pct;
  int           other_pct;
  int           short_pct;
  int           len_mode;
  int           age_mode;
  int           hot_pct;
  int           hot_lo;
  int           req_only;
  int           cancel_pct;
  int           grant_delay;

  // Coverage
  int           cov_lane_valid;
  int           cov_lane_tie;
  int           cov_lane_sat_gnt;
  int           cov_lane_wait_max;
  int           cov_two;
  int           cov_collide;
  int           cov_fast;
  int           cov_deny;
  int           cov_cancel_race   [        4];
  int           cov_cancel_same;
  int           cov_cancel_late;
  int           cov_deny_first;
  int           cov_deny_second;
  int           cov_deny_deep;
  int           cov_slot_full;
  int           cov_buf_deep;
  int           cov_deny_hidden;
  int           cov_cancel_joined;
  int           cov_other_req;
  int           cov_other_flit;
  int           cov_lone_arrival;
  int           cov_rule_lone;
  int           cov_rule_idle;
  int           cov_contest;
  int           cov_older;
  int           cov_sw_tie;
  int           cov_sw_wait_max;
  int           cov_short;
  int           cov_nine;
  int           cov_gap;
  int           cov_room_block;
  int           cov_flits;
  int           cov_claim_held;
  int           cov_claim_started;
  int           cov_claim_sat;
  int           cov_claim_first;
  int           cov_claim_idle;
  int           cov_long_other;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int slot_index(int i, int lo, int v);
    return (i * TILE_DIM + lo) * NUM_VCS + v;
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic int sat_age(int age);
    return (age > AGE_TOP) ? AGE_TOP : age;
  endfunction

  localparam int FLIT_BITS = $bits(mr_fab_flit_t);
  localparam int REQ_BITS = $bits(mr_req_t);
  localparam int CGNT_BITS = $bits(mr_cgnt_t);

  function automatic mr_fab_flit_t random_flit();
    logic [FLIT_BITS-1:0] bits;
    bits = '0;
    for (int k = 0; k < FLIT_BITS; k += 32) begin
      bits = (bits << 32) | FLIT_BITS'($urandom);
    end
    return mr_fab_flit_t'(bits);
  endfunction

  function automatic int other_col();
    int col;
    col = $urandom_range(TILE_DIM - 2, 0);
    return (col >= COL) ? col + 1 : col;
  endfunction

  function automatic int pick_out();
    return chance(hot_pct) ? hot_lo : $urandom_range(TILE_DIM - 1, 0);
  endfunction

  function automatic int pick_vc();
    return chance(hot_pct) ? $urandom_range(1, 0) : $urandom_range(NUM_VCS - 1, 0);
  endfunction

  function automatic int pick_len();
    case (len_mode)
      1: return MAX_PKT_FLITS - 1;
      2: return 0;
      default: return $urandom_range(MAX_PKT_FLITS - 1, 0);
    endcase
  endfunction

  function automatic int pick_age();
    case (age_mode)
      1: return AGE_TOP - $urandom_range(2, 0) * $urandom_range(1, 0);
      3: return AGE_TOP;
      2: return $urandom_range(AGE_TOP, 0);
      default: return $urandom_range(60, 0);
    endcase
  endfunction

  function automatic string gnt_text(mr_gnt_t gnt);
    return $sformatf(
        "{two %0b tags %0d %0d pool %0b epoch %0b drop %0b deny %0b}",
        gnt.two,
        gnt.tag0,
        gnt.tag1,
        gnt.pool,
        gnt.epoch,
        gnt.drop,
        gnt.deny
    );
  endfunction

  function automatic string lane_text(mr_lane_t lane);
    return $sformatf(
        "{in %0d age %0d len0 %0d alt %0b two %0b len1 %0d contended %0b}",
        lane.in_local,
        lane.age,
        lane.length0,
        lane.has_alt,
        lane.two_avail,
        lane.length1,
        lane.contended
    );
  endfunction

  function automatic string flit_text(mr_fab_flit_t flit);
    return $sformatf(
        "{pkt %0d flit %0d head %0b tail %0b err %0b vc %0d pool %0b lout %0d len %0d epoch %0b age %0d}",
        flit.data[31:0],
        flit.data[39:32],
        flit.head,
        flit.tail,
        flit.err,
        flit.vc,
        flit.pool,
        flit.lout,
        flit.length,
        flit.epoch,
        flit.age
    );
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "tb_tile: stopped after %0d errors", errors);
    end
  endtask

  // --------------------------------------------------------------------------
  // Grant return
  // --------------------------------------------------------------------------
  // A grant is owed from the cycle after its column grant. The tile must
  // return one every cycle while any is owed, so a lone grant takes exactly
  // one cycle, and it must be the oldest owed grant of its slot.
  task automatic check_returns();
    for (int i = 0; i < TILE_DIM; i++) begin
      if (o_gnt_valid[i] !== (owed[i] > 0)) begin
        fail($sformatf(
             "input %0d: grant return valid %0b with %0d grants owed", i, o_gnt_valid[i], owed[i]));
        continue;
      end
      if (o_gnt_valid[i]) begin
        int      slot;
        mr_gnt_t want;
        if (!tag_busy[i][o_gnt[i].tag0]) begin
          fail($sformatf("input %0d: grant names tag %0d with no request", i, o_gnt[i].tag0));
          continue;
        end
        slot = tag_slot[i][o_gnt[i].tag0];
        if (due_q[slot].size() == 0) begin
          fail($sformatf("input %0d: grant for tag %0d returned twice", i, o_gnt[i].tag0));
          continue;
        end
        want = due_q[slot][0];
        if (o_gnt[i] !== want) begin
          fail($sformatf(
               "input %0d: grant %s, expected %s (slot order or fields)",
               i,
               gnt_text(
                   o_gnt[i]
               ),
               gnt_text(
                   want
               )
               ));
          continue;
        end
        void'(due_q[slot].pop_front());
        owed[i]--;
        tag_busy[i][want.tag0]    = 1'b0;
        cancel_sent[i][want.tag0] = 1'b0;
        in_view[slot]--;
        if (want.two) begin
          tag_busy[i][want.tag1]    = 1'b0;
          cancel_sent[i][want.tag1] = 1'b0;
          in_view[slot]--;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  // The lane in cycle c shows the oldest first ungranted request of S(c-1),
  // so a request seen in cycle r shows from r + 2 and a grant seen in cycle
  // g is reflected from g + 2. Equal ages may show any of the tied inputs.
  task automatic check_lanes();
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        mr_lane_t lane;
        int       top;
        int       count;
        int       ties;
        lane  = o_lane[lo][v];
        top   = -1;
        count = 0;
        ties  = 0;
        for (int i = 0; i < TILE_DIM; i++) begin
          int s;
          s = slot_index(i, lo, v);
          if (view_has[s]) begin
            count++;
            if (view_age[s] > top) begin
              top  = view_age[s];
              ties = 1;
            end else if (view_age[s] == top) begin
              ties++;
            end
          end
        end
        if (lane.valid !== (count > 0)) begin
          fail($sformatf(
               "lane %0d/%0d: valid %0b with %0d requests (lane timing)", lo, v, lane.valid, count
               ));
        end else if (count > 0) begin
          int s;
          s = slot_index(int'(lane.in_local), lo, v);
          cov_lane_valid++;
          if (ties > 1) cov_lane_tie++;
          if (ties > 1 && int'(lane.in_local) != tie_winner(lo, v, top)) begin
            fail($sformatf(
                 "lane %0d/%0d: tie went to input %0d, round-robin gives %0d",
                 lo,
                 v,
                 lane.in_local,
                 tie_winner(
                     lo, v, top
                 )
                 ));
          end else if (!view_has[s]) begin
            fail($sformatf(
                 "lane %0d/%0d: shows input %0d with no ungranted request (lane timing)",
                 lo,
                 v,
                 lane.in_local
                 ));
          end else if (view_age[s] != top || int'(lane.age) != top) begin
            fail($sformatf(
                 "lane %0d/%0d: input %0d age %0d shown %0d, oldest is %0d",
                 lo,
                 v,
                 lane.in_local,
                 view_age[s],
                 lane.age,
                 top
                 ));
          end else if (int'(lane.length0) != view_len0[s] || lane.has_alt !== view_alt[s] ||
                       lane.two_avail !== view_two[s] ||
                       (view_two[s] && int'(lane.length1) != view_len1[s]) ||
                       lane.contended !== (count > 1)) begin
            fail($sformatf(
                 "lane %0d/%0d: %s, expected len0 %0d alt %0b two %0b len1 %0d contended %0b",
                 lo,
                 v,
                 lane_text(
                     lane
                 ),
                 view_len0[s],
                 view_alt[s],
                 view_two[s],
                 view_len1[s],
                 count > 1
                 ));
          end
        end
      end
    end
  endtask

  // Equal ages go to the first tied input after the one last granted, as
  // known to the lane arbiter in the cycle before the lane.
  function automatic int tie_winner(int lo, int v, int top);
    int last;
    last = (rr_last_cyc[lo][v] <= cyc - 2) ? rr_last_in[lo][v] : rr_prev_in[lo][v];
    for (int k = 1; k <= TILE_DIM; k++) begin
      int i;
      i = (last + k) % TILE_DIM;
      if (view_has[slot_index(i, lo, v)] && view_age[slot_index(i, lo, v)] == top) return i;
    end
    return -1;
  endfunction

  function automatic bit slot_masked(int s);
    if (hold_left[s] > 0) return 1'b1;
    foreach (slot_q[s][k]) begin
      if (slot_q[s][k].cancelled) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic save_lane_view();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      mask_s[s]   = slot_masked(s);
      view_has[s] = slot_q[s].size() > 0 && !mask_s[s];
      view_one[s] = view_has[s] && slot_q[s].size() == 1 && due_q[s].size() == 0;
      if (view_has[s]) begin
        view_age[s]  = sat_age(cyc - slot_first[s]);
        view_len0[s] = slot_q[s][0].length;
        view_alt[s]  = slot_q[s][0].has_alt;
        view_two[s]  = slot_q[s].size() > 1 && due_q[s].size() == 0;
        view_len1[s] = view_two[s] ? slot_q[s][1].length : 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Column allocator
  // --------------------------------------------------------------------------
  // Picks a valid lane outside its blackout and applies the grant
  // grant_delay cycles later, as the allocator may. A lane is picked again
  // only once it reflects the last grant applied to it. Among saturated equal
  // ages every waiting input must be served within TILE_DIM - 1 grants of its
  // lane to others.
  task automatic choose_grants();
    int to_input[TILE_DIM];
    for (int i = 0; i < TILE_DIM; i++) to_input[i] = 0;
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      int cands[$];
      d_cgnt_valid[lo] = 1'b0;
      d_cgnt[lo]       = mr_cgnt_t'(CGNT_BITS'($urandom));

      // New pick from this cycle's lanes
      if (!hold_grants && chance(
              grant_pct
          ) && (pick_q[lo].size() == 0 || pick_q[lo][$].cyc < cyc + grant_delay)) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          bit in_flight;
          in_flight = 1'b0;
          foreach (pick_q[lo][k]) begin
            if (int'(pick_q[lo][k].cgnt.vc) == v) in_flight = 1'b1;
          end
          if (o_lane[lo][v].valid && !in_flight && (cyc - last_apply[lo][v] >= 2)) begin
            cands.push_back(v);
          end
        end
      end
      if (cands.size() > 0) begin
        int       v;
        mr_lane_t lane;
        mr_cgnt_t cgnt;
        pick_t    pick;
        v             = cands[$urandom_range(cands.size()-1, 0)];
        lane          = o_lane[lo][v];
        cgnt.vc       = VC_BITS'(v);
        cgnt.in_local = lane.in_local;
        cgnt.two      = lane.two_avail && !lane.contended && chance(two_pct);
        cgnt.pool     = 1'($urandom);
        cgnt.epoch    = 1'($urandom);
        cgnt.drop     = chance(10);
        cgnt.deny     = chance(2);
        pick.cyc      = cyc + grant_delay;
        pick.cgnt     = cgnt;
        pick_q[lo].push_back(pick);
        if (int'(lane.age) == AGE_TOP) cov_lane_sat_gnt++;
        for (int i = 0; i < TILE_DIM; i++) begin
          int s;
          s = slot_index(i, lo, v);
          if (i == int'(lane.in_local) || !view_has[s] || view_age[s] != AGE_TOP) begin
            lane_wait[lo][v][i] = 0;
          end else begin
            lane_wait[lo][v][i]++;
            if (lane_wait[lo][v][i] > cov_lane_wait_max) cov_lane_wait_max = lane_wait[lo][v][i];
            if (lane_wait[lo][v][i] > TILE_DIM - 1) begin
              fail($sformatf(
                   "lane %0d/%0d: saturated input %0d passed over %0d times",
                   lo,
                   v,
                   i,
                   lane_wait[lo][v][i]
                   ));
            end
          end
        end
      end

      // Grant due in this cycle
      if (pick_q[lo].size() > 0 && pick_q[lo][0].cyc == cyc) begin
        mr_cgnt_t cgnt;
        int       v;
        cgnt               = pick_q[lo].pop_front().cgnt;
        v                  = int'(cgnt.vc);
        d_cgnt_valid[lo]   = 1'b1;
        d_cgnt[lo]         = cgnt;
        last_cgnt[lo][v]   = cyc;
        last_apply[lo][v]  = cyc;
        rr_prev_in[lo][v]  = rr_last_in[lo][v];
        rr_last_in[lo][v]  = int'(cgnt.in_local);
        rr_last_cyc[lo][v] = cyc;
        to_input[cgnt.in_local]++;
      end
    end
    for (int i = 0; i < TILE_DIM; i++) begin
      if (to_input[i] > 1) cov_collide++;
      if (to_input[i] > 0 && owed[i] == 0 && deny_new[i] == 0) cov_fast++;
    end
  endtask

  task automatic apply_grants();
    bit granted_now[NUM_SLOTS];
    for (int s = 0; s < NUM_SLOTS; s++) granted_now[s] = 1'b0;
    for (int i = 0; i < TILE_DIM; i++) begin
      owed[i] += deny_new[i];
      deny_new[i] = 0;
    end
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      int       s;
      int       n;
      mr_gnt_t  due;
      mr_cgnt_t cgnt;
      if (!d_cgnt_valid[lo]) continue;
      cgnt = d_cgnt[lo];
      s    = slot_index(int'(cgnt.in_local), lo, int'(cgnt.vc));
      n    = cgnt.two ? 2 : 1;
      if (slot_q[s].size() < n) begin
        fail($sformatf(
             "allocator model: slot %0d holds %0d requests for a grant of %0d",
             s,
             slot_q[s].size(),
             n
             ));
        continue;
      end
      due.two = cgnt.two;
      due.tag0 = TAG_BITS'(slot_q[s][0].tag);
      due.tag1 = cgnt.two ? TAG_BITS'(slot_q[s][1].tag) : '0;
      due.pool = cgnt.pool;
      due.epoch = cgnt.epoch;
      due.drop = cgnt.drop;
      due.deny = cgnt.deny;
      granted_now[s] = 1'b1;
      for (int k = 0; k < n; k++) begin
        req_entry_t entry;
        entry = slot_q[s].pop_front();
        granted_cyc[cgnt.in_local][entry.tag] = cyc;
        if (entry.cancelled) cov_cancel_race[cyc-entry.cancel_cyc]++;
      end
      if (slot_q[s].size() > 0) slot_first[s] = cyc + 1;
      due_q[s].push_back(due);
      owed[cgnt.in_local]++;
      if (cgnt.two) cov_two++;
      if (cgnt.deny) cov_deny++;
    end

    // Denials: the first cancelled entry of a slot whose hold has run out,
    // returned from the cycle after next
    for (int s = 0; s < NUM_SLOTS; s++) begin
      int k;
      k = -1;
      foreach (slot_q[s][j]) begin
        if (k < 0 && slot_q[s][j].cancelled) k = j;
      end
      if (hold_left[s] == 0 && k >= 0 && !granted_now[s]) begin
        mr_gnt_t due;
        int      i;
        i        = s / (TILE_DIM * NUM_VCS);
        due      = '0;
        due.tag0 = TAG_BITS'(slot_q[s][k].tag);
        due.deny = 1'b1;
        due_q[s].push_back(due);
        deny_new[i]++;
        if (slot_q[s][k].hidden) cov_deny_hidden++;
        if (k == 0) begin
          cov_deny_first++;
          if (slot_q[s].size() > 1) slot_first[s] = cyc + 1;
        end else begin
          cov_deny_second++;
          if (k >= 2) cov_deny_deep++;
        end
        slot_q[s].delete(k);
      end
      if (hold_left[s] > 0) hold_left[s]--;
    end
  endtask

  // --------------------------------------------------------------------------
  // Inputs: requests
  // --------------------------------------------------------------------------
  // At most REQ_SLOT_DEPTH requests per slot that the input has not seen
  // granted.
  task automatic drive_requests();
    for (int i = 0; i < TILE_DIM; i++) begin
      int lo;
      int v;
      int s;
      int free_tags[$];
      d_req_valid[i] = 1'b0;
      d_req[i]       = mr_req_t'(REQ_BITS'($urandom));
      if (gen_on && chance(cancel_pct)) begin
        int busy[$];
        int late[$];
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (tag_busy[i][t] && tag_alt[i][t] && !cancel_sent[i][t]) begin
            bit in_slot;
            int ts;
            busy.push_back(t);
            in_slot = 1'b0;
            ts      = tag_slot[i][t];
            foreach (slot_q[ts][j]) begin
              if (slot_q[ts][j].tag == t) in_slot = 1'b1;
            end
            if (!in_slot && granted_cyc[i][t] < cyc) late.push_back(t);
          end
        end
        // Aim some cancels at requests that are granted and wait for return.
        if (late.size() > 0 && chance(80)) busy = late;
        if (busy.size() > 0) begin
          int t;
          int k;
          t                 = busy[$urandom_range(busy.size()-1, 0)];
          s                 = tag_slot[i][t];
          lo                = (s / NUM_VCS) % TILE_DIM;
          v                 = s % NUM_VCS;
          d_req_valid[i]    = 1'b1;
          d_req[i].out_port = PORT_BITS'(lo * TILE_DIM + COL);
          d_req[i].out_vc   = VC_BITS'(v);
          d_req[i].tag      = TAG_BITS'(t);
          d_req[i].has_alt  = 1'b1;
          d_req[i].cancel   = 1'b1;
          cancel_sent[i][t] = 1'b1;
          k                 = -1;
          foreach (slot_q[s][j]) begin
            if (slot_q[s][j].tag == t) k = j;
          end
          if (k < 0) begin
            if (granted_cyc[i][t] == cyc) cov_cancel_same++;
            else cov_cancel_late++;
          end else begin
            slot_q[s][k].cancelled = 1'b1;
            slot_q[s][k].cancel_cyc = cyc;
            slot_q[s][k].hidden = k > 0 || !o_lane[lo][v].valid ||
                int'(o_lane[lo][v].in_local) != i;
            if (mask_s[s]) cov_cancel_joined++;
            else hold_left[s] = LANE_GNT_CYCLES + 1;
          end
          continue;
        end
      end
      if (!gen_on || !chance(req_pct)) continue;
      if (req_only >= 0 && i != req_only) continue;
      lo = pick_out();
      v  = pick_vc();
      if (chance(other_pct)) begin
        d_req_valid[i]    = 1'b1;
        d_req[i].out_port = PORT_BITS'(lo * TILE_DIM + other_col());
        d_req[i].out_vc   = VC_BITS'(v);
        cov_other_req++;
        continue;
      end
      s = slot_index(i, lo, v);
      if (in_view[s] >= REQ_SLOT_DEPTH) continue;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (!tag_busy[i][t]) free_tags.push_back(t);
      end
      if (free_tags.size() == 0) continue;
      begin
        req_entry_t entry;
        entry.tag         = free_tags[$urandom_range(free_tags.size()-1, 0)];
        entry.length      = pick_len();
        entry.has_alt     = 1'($urandom);
        entry.cancelled   = 1'b0;
        entry.cancel_cyc  = 0;
        entry.hidden      = 1'b0;
        d_req_valid[i]    = 1'b1;
        d_req[i].cancel   = 1'b0;
        d_req[i].out_port = PORT_BITS'(lo * TILE_DIM + COL);
        d_req[i].out_vc   = VC_BITS'(v);
        d_req[i].length   = LEN_BITS'(entry.length);
        d_req[i].tag      = TAG_BITS'(entry.tag);
        d_req[i].has_alt  = entry.has_alt;
        if (slot_q[s].size() == 0) slot_first[s] = cyc + 1;
        // A second request shows on the lane one cycle before it is in the
        // slot.
        if (view_one[s]) begin
          view_two[s]  = 1'b1;
          view_len1[s] = entry.length;
        end
        slot_q[s].push_back(entry);
        in_view[s]++;
        if (in_view[s] == REQ_SLOT_DEPTH) cov_slot_full++;
        tag_busy[i][entry.tag] = 1'b1;
        tag_slot[i][entry.tag] = s;
        tag_alt[i][entry.tag]  = entry.has_alt;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Inputs: packets on the row bus
  // --------------------------------------------------------------------------
  // A packet for this tile goes out only while the input holds row buffer
  // room for all of its flits. A short packet refunds the rest at its tail.
  task automatic start_packet(int i);
    int col;
    int cls;
    int lo;
    int len;
    int flits;
    int age;
    col = chance(other_pct) ? other_col() : COL;
    cls = $urandom_range(NUM_CLASSES - 1, 0);
    lo = pick_out();
    len = pick_len();
    flits = len + 1;
    if (len > 0 && chance(short_pct)) flits = $urandom_range(len, 1);
    if (col == COL) begin
      if (room_in[i][cls] < len + 1) return;
      room_in[i][cls] -= len + 1;
      tx_refund[i] = len + 1 - flits;
    end else begin
      tx_refund[i] = 0;
      cov_other_flit++;
    end
    tx_col[i] = col;
    tx_cls[i] = cls;
    age = pick_age();
    queue_packet(i, cls, lo, len, flits, age);
  endtask

  task automatic queue_packet(int i, int cls, int lo, int len, int flits, int age);
    int level;
    bit pool;
    bit epoch;
    level = $urandom_range(3, 0);
    pool  = 1'($urandom);
    epoch = 1'($urandom);
    for (int k = 0; k < flits; k++) begin
      mr_fab_flit_t flit;
      flit             = random_flit();
      flit.data[31:0]  = next_pkt;
      flit.data[39:32] = 8'(k);
      flit.data[47:40] = 8'(i);
      flit.data[48]    = 1'(cls);
      flit.head        = (k == 0);
      flit.tail        = (k == flits - 1);
      flit.err         = flit.tail && chance(10);
      flit.vc          = vc_of(1'(cls), LEVEL_BITS'(level));
      flit.pool        = pool;
      flit.lout        = TILE_BITS'(lo);
      flit.length      = LEN_BITS'(len);
      flit.epoch       = epoch;
      if (k == 0) flit.age = AGE_BITS'(age);
      tx_q[i].push_back(flit);
    end
    next_pkt++;
  endtask

  task automatic drive_flits();
    for (int i = 0; i < TILE_DIM; i++) begin
      d_flit_valid[i] = 1'b0;
      d_flit[i]       = random_flit();
      d_flit_col[i]   = TILE_BITS'($urandom);
      if (tx_q[i].size() == 0) begin
        if (long_mode != 0) start_long_packet(i);
        else if (gen_on && chance(pkt_pct)) start_packet(i);
      end
      if (tx_q[i].size() > 0 && !chance(gap_pct)) begin
        mr_fab_flit_t flit;
        flit            = tx_q[i].pop_front();
        d_flit_valid[i] = 1'b1;
        d_flit[i]       = flit;
        d_flit_col[i]   = TILE_BITS'(tx_col[i]);
        if (tx_col[i] == COL) begin
          buf_entry_t entry;
          int         b;
          b           = i * NUM_CLASSES + tx_cls[i];
          entry.flit  = flit;
          entry.pkt   = int'(flit.data[31:0]);
          entry.since = -1;
          buf_q[b].push_back(entry);
          if (flit.tail) room_in[i][tx_cls[i]] += tx_refund[i];
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Column side
  // --------------------------------------------------------------------------
  task automatic drive_room();
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      d_croom[lo] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit give;
        if (col_fill[lo][c] == 0) continue;
        if (long_mode != 0) give = long_return(lo, c);
        else give = chance(drain_pct);
        if (give) begin
          d_croom[lo][c] = 1'b1;
          col_fill[lo][c]--;
          room_col[lo][c]++;
          if (long_mode != 0) void'(ret_due[lo][c].pop_front());
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Long-head rounds
  // --------------------------------------------------------------------------
  // The input long_input sends one 9-flit packet of class long_cls to local
  // output long_out. Every other input streams 1-flit packets of that class
  // to the same output. In the close mode every input also streams 2-flit
  // packets of the other class there, long_input only those.
  //
  // The long packet is sent only when no state of the switch model holds a
  // claim on the output and its class has room for a few more 1-flit heads,
  // and the 1-flit packets pause until then. In the close mode the room
  // must also be below the long packet's size, and the 1-flit packets go on
  // until it is.
  task automatic start_long_packet(int i);
    int cls;
    int len;
    int age;
    bit is_long;
    bit due;
    if (!long_feed) return;
    is_long = 1'b0;
    due     = !long_sent && cyc >= long_send_at;
    if (i != long_input) begin
      if (due && !(long_mode == MODE_CLOSE && long_fits[0])) return;
      cls = long_cls;
      len = 0;
      age = $urandom_range(60, 0);
      if (long_mode == MODE_CLOSE && chance(50)) begin
        cls = 1 - long_cls;
        len = 1;
      end
    end else if (due && long_clear()) begin
      cls     = long_cls;
      len     = MAX_PKT_FLITS - 1;
      age     = LONG_AGE;
      is_long = 1'b1;
    end else if (long_mode == MODE_CLOSE) begin
      cls = 1 - long_cls;
      len = 1;
      age = OTHER_AGE;
    end else begin
      return;
    end
    if (room_in[i][cls] < len + 1) return;
    if (is_long) begin
      long_pkt  = next_pkt;
      long_sent = 1'b1;
    end
    room_in[i][cls] -= len + 1;
    tx_col[i]    = COL;
    tx_cls[i]    = cls;
    tx_refund[i] = 0;
    queue_packet(i, cls, long_out, len, len + 1, age);
  endtask

  function automatic bit long_clear();
    if (claim_held(long_out, -1)) return 1'b0;
    if (long_mode == MODE_CLOSE && room_col[long_out][long_cls] >= MAX_PKT_FLITS) return 1'b0;
    return room_col[long_out][long_cls] >= TILE_DIM + 2;
  endfunction

  // Every flit is returned COL_RET cycles after its start, except in the
  // close mode for the class of the long packet until it starts. There the
  // room is held at the long packet's length, for at least CLOSE_HOLD
  // cycles after the long head reaches the front so that the other class
  // runs beside the claim. It then reaches length + 1 only while the output
  // sends the last flit of another packet and a short head of the class
  // waits with room. Without the claim that short head is the pick that
  // starts in the next cycle, and it takes the room again.
  function automatic bit long_return(int lo, int c);
    int room;
    bit waiting;
    if (long_mode != MODE_CLOSE || !long_feed || lo != long_out || c != long_cls || long_start >= 0)
      return ret_due[lo][c][0] <= cyc;
    room    = room_col[lo][c];
    waiting = long_front >= 0;
    if (room < MAX_PKT_FLITS - 1) return 1'b1;
    if (room > MAX_PKT_FLITS - 1) return 1'b0;
    if (!waiting || cyc - long_front < CLOSE_HOLD) return 1'b0;
    if (!chan_open[lo] || chan_sent[lo] != chan_need[lo] - 1) return 1'b0;
    for (int b = c; b < NUM_BUFS; b += NUM_CLASSES) begin
      if (b != long_input * NUM_CLASSES + c && room_pkt[0][lo][b] >= 0) begin
        long_room_steps++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Starts on long_out in cycle c - 1 while the long head waits. The long
  // head is the oldest head of the output and is picked in its first cycle
  // at the front. It takes the claim then, or in the next cycle when it
  // had room at the pick and lost it before its start was due. After that
  // no other head of its class may start, and a head of the other class
  // that is eligible in two cycles in a row while the long head has no room
  // must start in the second.
  task automatic check_long_start(bit started, int start_buf, int start_pkt);
    if (!long_sent || long_front < 0 || long_start >= 0) return;
    if (started && start_pkt == long_pkt) begin
      long_start = cyc - 1;
      return;
    end
    if (long_pick < 0) return;
    if (started && cyc - 1 > long_claim) begin
      if (start_buf % NUM_CLASSES == long_cls) long_passes++;
      else long_other_starts++;
    end
    if (last_gap[long_out] && long_room_at >= 0) long_bubbles++;
    if (cyc - 2 > long_claim && !long_fits[0] && !long_fits[1] && was_free[long_out]) begin
      for (int b = 1 - long_cls; b < NUM_BUFS; b += NUM_CLASSES) begin
        if (room_pkt[1][long_out][b] >= 0 && room_pkt[0][long_out][b] == room_pkt[1][long_out][b])
        begin
          cov_long_other++;
          if (!started || start_buf % NUM_CLASSES == long_cls) long_other_held++;
          break;
        end
      end
    end
  endtask

  // Room of the long packet's class in S(c), the first cycle at the front,
  // which is the cycle of the pick when no other head may hold a claim, and
  // the first cycle with room after the pick
  task automatic check_long_room();
    int b;
    long_fits[1] = long_fits[0];
    long_fits[0] = room_col[long_out][long_cls] >= MAX_PKT_FLITS;
    if (!long_sent || long_start >= 0) return;
    b = long_input * NUM_CLASSES + long_cls;
    if (long_front < 0 && buf_q[b].size() > 0 && buf_q[b][0].pkt == long_pkt) begin
      long_front = buf_q[b][0].since;
      long_pick  = cyc;
      long_claim = long_fits[0] ? cyc + 1 : cyc;
      if (claim_held(long_out, long_pkt)) long_pick = -1;
    end else if (long_pick >= 0 && long_room_at < 0 && long_fits[0]) begin
      long_room_at = cyc;
    end
  endtask

  // Channel flits, room returns and the service rules. The tile picks from
  // the heads eligible in the cycle before the start (its age arbiter takes
  // a cycle) or, for a lone eligible head, in the cycle of the start.
  task automatic check_channels();
    bit popped   [TILE_DIM][NUM_CLASSES];
    bit started  [TILE_DIM];
    int start_buf[TILE_DIM];
    int start_pkt[TILE_DIM];

    for (int i = 0; i < TILE_DIM; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) popped[i][c] = 1'b0;
    end

    // Flits that left the row buffers in the cycle before
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      started[lo]  = 1'b0;
      last_gap[lo] = 1'b0;
      if (!o_cflit_valid[lo]) begin
        if (chan_open[lo]) begin
          cov_gap++;
          last_gap[lo] = 1'b1;
        end
        continue;
      end
      begin
        mr_fab_flit_t flit;
        mr_fab_flit_t want;
        buf_entry_t   entry;
        int           in;
        int           cls;
        int           b;
        flit = o_cflit[lo];
        in   = int'(flit.data[47:40]);
        cls  = int'(flit.data[48]);
        b    = in * NUM_CLASSES + cls;
        if (in >= TILE_DIM || buf_q[b].size() == 0) begin
          fail($sformatf(
               "output %0d: flit of packet %0d that no row buffer holds", lo, flit.data[31:0]));
          continue;
        end
        entry = buf_q[b][0];
        want  = entry.flit;
        if (want.head) want.age = AGE_BITS'(sat_age(int'(want.age) + cyc - 1 - entry.since));
        if (flit !== want) begin
          fail($sformatf(
               "output %0d: flit %s, expected %s from row buffer %0d",
               lo,
               flit_text(
                   flit
               ),
               flit_text(
                   want
               ),
               b
               ));
        end
        if (chan_open[lo] && entry.pkt != chan_pkt[lo]) begin
          fail($sformatf(
               "output %0d: packet %0d interleaved into packet %0d", lo, entry.pkt, chan_pkt[lo]));
        end
        if (!chan_open[lo] && !want.head) begin
          fail($sformatf("output %0d: body flit of packet %0d without its head", lo, entry.pkt));
        end
        if (want.head) begin
          if (int'(want.lout) != lo) begin
            fail($sformatf("output %0d: head for local output %0d", lo, want.lout));
          end
          started[lo]   = 1'b1;
          start_buf[lo] = b;
          start_pkt[lo] = entry.pkt;
          chan_pkt[lo]  = entry.pkt;
          chan_need[lo] = int'(want.length) + 1;
          chan_sent[lo] = 0;
          room_col[lo][cls] -= chan_need[lo];
        end
        chan_sent[lo]++;
        cov_flits++;
        col_fill[lo][cls]++;
        if (long_mode != 0) begin
          int due;
          due = cyc + RET_LAG;
          if (long_mode == MODE_SLOW && ret_due[lo][cls].size() > 0) begin
            due = (due > ret_due[lo][cls][$] + 2) ? due : ret_due[lo][cls][$] + 2;
          end
          ret_due[lo][cls].push_back(due);
        end
        if (col_fill[lo][cls] > COL_BUF_FLITS) begin
          fail($sformatf(
               "output %0d: column buffer of class %0d holds %0d flits", lo, cls, col_fill[lo][cls]
               ));
        end
        if (chan_sent[lo] > chan_need[lo]) begin
          fail($sformatf("output %0d: packet %0d longer than its room", lo, entry.pkt));
        end
        if (want.tail) begin
          if (entry.pkt == long_pkt) long_done = 1'b1;
          if (chan_sent[lo] < chan_need[lo]) cov_short++;
          room_col[lo][cls] += chan_need[lo] - chan_sent[lo];
          chan_open[lo] = 1'b0;
        end else begin
          chan_open[lo] = 1'b1;
        end
        void'(buf_q[b].pop_front());
        popped[in][cls] = 1'b1;
      end
    end

    // Room returned to the inputs, one pulse per flit that left
    for (int i = 0; i < TILE_DIM; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_room_ret[i][c] !== popped[i][c]) begin
          fail($sformatf(
               "input %0d class %0d: room return %0b, flit left %0b",
               i,
               c,
               o_room_ret[i][c],
               popped[i][c]
               ));
        end
        if (o_room_ret[i][c]) room_in[i][c]++;
      end
    end

    // Service rules for the starts in cycle c - 1
    for (int lo = 0; lo < TILE_DIM; lo++) begin
      switch_step(lo, started[lo] ? start_buf[lo] : -1);
      check_turns(lo, started[lo], start_buf[lo]);
      if (long_mode != 0 && lo == long_out)
        check_long_start(started[lo], start_buf[lo], start_pkt[lo]);
      was_free[lo] = !chan_open[lo];
    end

    // Heads of S(c) and their eligibility
    // A row buffer may hold the end of one maximum packet and the start of
    // the next, never two whole ones.
    for (int b = 0; b < NUM_BUFS; b++) begin
      bit nine;
      int whole;
      int run;
      if (buf_q[b].size() > ROW_BUF_FLITS) begin
        fail($sformatf("row buffer %0d holds %0d flits", b, buf_q[b].size()));
      end
      if (buf_q[b].size() > 0 && buf_q[b][0].since < 0) buf_q[b][0].since = cyc;
      nine  = 1'b1;
      whole = 0;
      run   = 0;
      foreach (buf_q[b][k]) begin
        if (int'(buf_q[b][k].flit.length) != MAX_PKT_FLITS - 1) nine = 1'b0;
        run = (k == 0 || buf_q[b][k].pkt != buf_q[b][k-1].pkt) ? 1 : run + 1;
        if (run == MAX_PKT_FLITS && int'(buf_q[b][k].flit.length) == MAX_PKT_FLITS - 1) whole++;
      end
      if (whole > 1) begin
        fail($sformatf("row buffer %0d holds %0d whole packets of nine flits", b, whole));
      end
      if (nine && buf_q[b].size() == MAX_PKT_FLITS) cov_nine++;
      if (buf_q[b].size() > MAX_PKT_FLITS) cov_buf_deep++;
    end

    for (int lo = 0; lo < TILE_DIM; lo++) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        front_pkt[1][lo][b] = front_pkt[0][lo][b];
        front_age[1][lo][b] = front_age[0][lo][b];
        room_pkt[1][lo][b]  = room_pkt[0][lo][b];
        front_pkt[0][lo][b] = -1;
        front_age[0][lo][b] = 0;
        room_pkt[0][lo][b]  = -1;
        if (buf_q[b].size() > 0 && buf_q[b][0].flit.head && int'(buf_q[b][0].flit.lout) == lo) begin
          buf_entry_t entry;
          entry = buf_q[b][0];
          front_pkt[0][lo][b] = entry.pkt;
          front_age[0][lo][b] = sat_age(int'(entry.flit.age) + cyc - entry.since);
          if (room_col[lo][b%NUM_CLASSES] >= int'(entry.flit.length) + 1) begin
            room_pkt[0][lo][b] = entry.pkt;
          end else begin
            cov_room_block++;
          end
        end
      end
    end
    if (long_mode != 0) check_long_room();
  endtask

  // --------------------------------------------------------------------------
  // Tile switch model
  // --------------------------------------------------------------------------
  // The claims and the pick of an output cannot be seen at the ports, and
  // the rules leave ties and a few timings open, so the model keeps every
  // state that agrees with the starts seen so far. A state whose start
  // differs from the channel is dropped, and a start that no state allows
  // is an error. The rules are applied to the heads of the cycle of the
  // start (the [0] entries while the service rules run).
  switch_state_t sw_state[TILE_DIM][$];
  switch_state_t next_states[$];

  // Waiting at the front with room, of a class whose claim is free or its own
  function automatic bit eligible(int lo, int b, switch_state_t state);
    int holder;
    if (room_pkt[0][lo][b] < 0) return 1'b0;
    holder = state.claim[b%NUM_CLASSES];
    return holder < 0 || holder == room_pkt[0][lo][b];
  endfunction

  function automatic int front_buf(int lo, int pkt);
    if (pkt < 0) return -1;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (front_pkt[0][lo][b] == pkt) return b;
    end
    return -1;
  endfunction

  // The pick of the cycle before starts if the output is free and the pick
  // is still eligible, and otherwise a lone eligible head starts at once.
  function automatic int expected_start(int lo, switch_state_t state, output bit from_pick);
    int pick_buf;
    int count;
    int lone;
    from_pick = 1'b0;
    if (!was_free[lo]) return -1;
    pick_buf = front_buf(lo, state.pick);
    if (pick_buf >= 0 && eligible(lo, pick_buf, state)) begin
      from_pick = 1'b1;
      return pick_buf;
    end
    count = 0;
    lone  = -1;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (eligible(lo, b, state)) begin
        count++;
        lone = b;
      end
    end
    return (count == 1) ? lone : -1;
  endfunction

  // States after a cycle with the start seen (start_buf, or -1 for none).
  // A claimant that starts from the pick frees its class for the pick of the
  // same cycle. After a lone start the class may or may not be free for that
  // pick, and the head that starts may or may not be a requester of it.
  task automatic add_successors(int lo, switch_state_t state, bit from_pick, int start_buf);
    int start_pkt;
    int freed_cls;
    start_pkt = (start_buf >= 0) ? front_pkt[0][lo][start_buf] : -1;
    freed_cls = -1;
    if (start_buf >= 0 && state.claim[start_buf%NUM_CLASSES] == start_pkt) begin
      freed_cls = start_buf % NUM_CLASSES;
    end
    for (int freed = 0; freed < 2; freed++) begin
      if (freed == 1 && freed_cls < 0) continue;
      if (freed == 0 && freed_cls >= 0 && from_pick) continue;
      for (int with_start = 0; with_start < 2; with_start++) begin
        if (with_start == 1 && start_buf < 0) continue;
        add_picks(lo, state, start_buf, (freed == 1) ? freed_cls : -1, with_start == 1);
      end
    end
  endtask

  // Requesters are the waiting heads of a class whose claim is free, and a
  // claimant with room at the saturated age. Every requester of the largest
  // age may win, and a pick without room claims its class from the next
  // cycle.
  task automatic add_picks(int lo, switch_state_t state, int start_buf, int freed_cls,
                           bit with_start);
    bit            req    [NUM_BUFS];
    int            age    [NUM_BUFS];
    int            top;
    int            count;
    int            winners[       $];
    switch_state_t base;

    top   = -1;
    count = 0;
    for (int b = 0; b < NUM_BUFS; b++) begin
      int pkt;
      int holder;
      pkt    = front_pkt[0][lo][b];
      holder = state.claim[b%NUM_CLASSES];
      if (b % NUM_CLASSES == freed_cls) holder = -1;
      req[b] = 1'b0;
      age[b] = 0;
      if (pkt < 0 || (b == start_buf && !with_start)) continue;
      if (holder < 0) begin
        req[b] = 1'b1;
        age[b] = front_age[0][lo][b];
      end else if (holder == pkt && room_pkt[0][lo][b] >= 0) begin
        req[b] = 1'b1;
        age[b] = AGE_TOP;
      end
      if (req[b]) begin
        count++;
        if (age[b] > top) top = age[b];
      end
    end
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (req[b] && age[b] == top) winners.push_back(b);
    end
    if (winners.size() == 0) winners.push_back(-1);

    base = state;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (start_buf >= 0 && state.claim[c] == front_pkt[0][lo][start_buf]) base.claim[c] = -1;
    end

    foreach (winners[w]) begin
      switch_state_t next;
      int            p;
      p              = winners[w];
      next           = base;
      next.pick      = (p >= 0) ? front_pkt[0][lo][p] : -1;
      next.rivals    = count - 1;
      next.older     = p >= 0 && count > 1 && winners.size() == 1;
      next.sat_tie   = p >= 0 && winners.size() > 1 && top == AGE_TOP;
      next.sat_claim = 1'b0;
      next.roomless  = p >= 0 && room_pkt[0][lo][p] < 0;
      if (p >= 0 && age[p] == AGE_TOP && front_age[0][lo][p] < AGE_TOP) begin
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (b != p && req[b] && front_age[0][lo][b] > front_age[0][lo][p]) next.sat_claim = 1'b1;
        end
      end
      if (next.roomless && next.claim[p%NUM_CLASSES] < 0) begin
        next.claim[p%NUM_CLASSES] = next.pick;
      end
      next_states.push_back(next);
    end
  endtask

  function automatic string state_text(int lo, switch_state_t state, int want);
    string text;
    text = (want >= 0) ? $sformatf("packet %0d", front_pkt[0][lo][want]) : "no start";
    return $sformatf(
        "%s (claims %0d %0d, pick %0d)", text, state.claim[0], state.claim[1], state.pick
    );
  endfunction

  // Heads of the output in cycles t - 1 and t, as buffer:packet/age, with
  // a star for room
  function automatic string heads_text(int lo);
    string text;
    text = "";
    for (int h = 1; h >= 0; h--) begin
      text = {text, (h == 1) ? "heads before" : ", now"};
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (front_pkt[h][lo][b] < 0) continue;
        text = {
          text,
          $sformatf(
              " %0d:%0d/%0d%s",
              b,
              front_pkt[h][lo][b],
              front_age[h][lo][b],
              (room_pkt[h][lo][b] >= 0) ? "*" : ""
          )
        };
      end
    end
    return text;
  endfunction

  function automatic bit claim_held(int lo, int except);
    foreach (sw_state[lo][k]) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (sw_state[lo][k].claim[c] >= 0 && sw_state[lo][k].claim[c] != except) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic switch_step(int lo, int start_buf);
    switch_state_t states     [$];
    switch_state_t agreed     [$];
    switch_state_t first;
    bit            first_pick;
    string         allowed;
    int            start_pkt;

    // The pick of the cycle before claims its class in the cycle it is due
    // to start when it has no room then. Whether it is due while the output
    // is busy is left open.
    foreach (sw_state[lo][k]) begin
      switch_state_t state;
      int            due_buf;
      state   = sw_state[lo][k];
      due_buf = front_buf(lo, state.pick);
      if (due_buf >= 0 && room_pkt[0][lo][due_buf] < 0 && state.claim[due_buf%NUM_CLASSES] < 0)
      begin
        if (!was_free[lo]) states.push_back(state);
        state.claim[due_buf%NUM_CLASSES] = state.pick;
      end
      states.push_back(state);
    end
    next_states.delete();
    allowed   = "";
    start_pkt = (start_buf >= 0) ? front_pkt[0][lo][start_buf] : -1;
    if (start_buf >= 0 && room_pkt[0][lo][start_buf] < 0) begin
      fail($sformatf(
           "output %0d: packet %0d started without room or not at the front", lo, start_pkt));
    end

    foreach (states[k]) begin
      bit from_pick;
      int want;
      want = expected_start(lo, states[k], from_pick);
      if (want != start_buf) begin
        if (k < 4) allowed = {allowed, (k > 0) ? ", " : "", state_text(lo, states[k], want)};
        continue;
      end
      if (agreed.size() == 0) begin
        first      = states[k];
        first_pick = from_pick;
      end
      agreed.push_back(states[k]);
      add_successors(lo, states[k], from_pick, start_buf);
    end

    // Keep going from every state after an error
    if (agreed.size() == 0) begin
      fail($sformatf(
           "output %0d: %s, the switch rules give %s; %s; output %s",
           lo,
           (start_buf >= 0) ? $sformatf(
               "packet %0d started", start_pkt
           ) : "no start",
           allowed,
           heads_text(
               lo
           ),
           was_free[lo] ? "free" : "busy"
           ));
      foreach (states[k]) begin
        agreed.push_back(states[k]);
        add_successors(lo, states[k], states[k].pick == start_pkt, start_buf);
      end
      first      = states[0];
      first_pick = 1'b0;
    end

    // Heads eligible in every state that agrees
    for (int b = 0; b < NUM_BUFS; b++) begin
      sure_pkt[1][lo][b] = sure_pkt[0][lo][b];
      sure_pkt[0][lo][b] = room_pkt[0][lo][b];
      foreach (agreed[k]) begin
        if (!eligible(lo, b, agreed[k])) sure_pkt[0][lo][b] = -1;
      end
    end

    // Coverage from the first state that agrees
    if (first.claim[0] >= 0 || first.claim[1] >= 0) cov_claim_held++;
    if (start_buf >= 0) begin
      if (first.claim[start_buf%NUM_CLASSES] == start_pkt) cov_claim_started++;
      if (first_pick) begin
        cov_rule_idle++;
        if (first.rivals > 0) cov_contest++;
        if (first.older) cov_older++;
        if (first.sat_tie) cov_sw_tie++;
        if (first.sat_claim) cov_claim_sat++;
        if (first.roomless) cov_claim_first++;
      end else begin
        cov_rule_lone++;
        if (front_pkt[1][lo][start_buf] != start_pkt) cov_lone_arrival++;
      end
    end else if (was_free[lo]) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        if (eligible(lo, b, first)) begin
          cov_claim_idle++;
          break;
        end
      end
    end

    // Merge equal states
    sw_state[lo].delete();
    foreach (next_states[k]) begin
      bit seen;
      seen = 1'b0;
      foreach (sw_state[lo][j]) begin
        if (sw_state[lo][j].claim == next_states[k].claim &&
            sw_state[lo][j].pick == next_states[k].pick)
          seen = 1'b1;
      end
      if (!seen) sw_state[lo].push_back(next_states[k]);
    end
    if (sw_state[lo].size() > states_most) states_most = sw_state[lo].size();
  endtask

  // A head with a saturated age that stays eligible sees at most
  // NUM_BUFS - 1 starts of other row buffers before its own
  task automatic check_turns(int lo, bit started, int start_buf);
    for (int b = 0; b < NUM_BUFS; b++) begin
      int p;
      p = sure_pkt[1][lo][b];
      if (p >= 0 && sure_pkt[0][lo][b] == p && front_age[1][lo][b] == AGE_TOP) begin
        if (sw_wait_pkt[lo][b] != p) begin
          sw_wait_pkt[lo][b] = p;
          sw_wait[lo][b]     = 0;
        end
        if (started && start_buf != b) begin
          sw_wait[lo][b]++;
          if (sw_wait[lo][b] > cov_sw_wait_max) cov_sw_wait_max = sw_wait[lo][b];
          if (sw_wait[lo][b] > NUM_BUFS - 1) begin
            fail($sformatf(
                 "output %0d: saturated packet %0d passed over %0d times", lo, p, sw_wait[lo][b]));
          end
        end
      end else begin
        sw_wait_pkt[lo][b] = -1;
        sw_wait[lo][b]     = 0;
      end
    end
  endtask

  // ==========================================================================
  // Grant return arbiter contract
  // ==========================================================================
  // The age arbiter proofs hold in the grant return only if a VC arbiter moves
  // its pointer for the grant that leaves in that cycle and for no other.
  // Sampled at the clock edge, so the values are those the arbiters see.
  int cov_vc_arb_passed = 0;

  for (genvar i = 0; i < TILE_DIM; i++) begin : g_vc_arb_check
    for (genvar lo = 0; lo < TILE_DIM; lo++) begin : g_out
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        always @(posedge clk) begin
          if (rst_n && dut.u_slots.g_ret[i].g_out[lo].u_vc_arb.served[v]) begin
            if (dut.u_slots.g_ret[i].g_out[lo].u_vc_arb.update
                != dut.u_slots.slot_forward[i][lo][v]) begin
              fail($sformatf(
                   "input %0d output %0d VC %0d: grant return arbiter update %0b, grant taken %0b",
                   i,
                   lo,
                   v,
                   dut.u_slots.g_ret[i].g_out[lo].u_vc_arb.update,
                   dut.u_slots.slot_forward[i][lo][v]
                   ));
            end
            if (!dut.u_slots.slot_forward[i][lo][v]) begin
              cov_vc_arb_passed++;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  task automatic step();
    check_returns();
    check_lanes();
    check_channels();
    choose_grants();
    save_lane_view();
    apply_grants();
    drive_room();
    drive_requests();
    drive_flits();
  endtask

  function automatic bit settled();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_q[s].size() > 0 || due_q[s].size() > 0) return 1'b0;
    end
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (buf_q[b].size() > 0) return 1'b0;
    end
    for (int k = 0; k < TILE_DIM; k++) begin
      if (owed[k] > 0 || deny_new[k] > 0 || pick_q[k].size() > 0) return 1'b0;
      if (tx_q[k].size() > 0 || chan_open[k]) return 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (col_fill[k][c] > 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_phase(string name, int cycles);
    $display("phase %-8s from cycle %0d for %0d cycles", name, cyc, cycles);
    repeat (cycles) begin
      @(negedge clk);
      cyc++;
      step();
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cyc++;
    step();
  endtask

  // One long packet against the short stream. A round fails when the long
  // head is passed by its class after its first pick, starts later than its
  // bound or holds back the other class.
  int long_worst_front[MODE_SLOW+1];
  int long_worst_room [MODE_SLOW+1];
  int long_steps_all;

  task automatic long_round(int mode, int round);
    string name;
    string bad;
    int    begin_cyc;
    bit    in_time;
    int    room_at;
    int    wait_front;
    int    wait_claim;
    int    wait_room;

    long_mode         = mode;
    long_feed         = 1'b1;
    long_input        = round % TILE_DIM;
    long_cls          = (round / 2) % NUM_CLASSES;
    long_out          = (round + 1) % TILE_DIM;
    long_send_at      = cyc + 30;
    long_sent         = 1'b0;
    long_pkt          = -1;
    long_front        = -1;
    long_pick         = -1;
    long_claim        = -1;
    long_room_at      = -1;
    long_start        = -1;
    long_done         = 1'b0;
    long_passes       = 0;
    long_other_held   = 0;
    long_other_starts = 0;
    long_bubbles      = 0;
    long_room_steps   = 0;
    long_fits[0]      = 1'b0;
    long_fits[1]      = 1'b0;
    case (mode)
      MODE_CLOSE: name = "long close";
      MODE_STEADY: name = "long steady";
      default: name = "long slow";
    endcase
    $display("phase %-8s from cycle %0d, input %0d class %0d output %0d", name, cyc, long_input,
             long_cls, long_out);

    // Stream until the long head starts or its limit runs out
    begin_cyc = cyc;
    while (long_start < 0 && (long_front < 0 || cyc - long_front < LONG_LIMIT) &&
           cyc - begin_cyc < LONG_LIMIT + 200) begin
      tick();
    end
    in_time   = long_start >= 0;
    long_feed = 1'b0;
    while (!long_done && cyc - begin_cyc < 2 * LONG_LIMIT + 400) tick();

    // Waits and bounds
    room_at    = (long_room_at >= 0) ? long_room_at : long_pick;
    wait_front = long_start - long_front;
    wait_claim = long_start - long_claim;
    wait_room  = long_start - room_at - long_bubbles;
    $display("  packet %0d: front %0d, pick %0d, room %0d, start %0d", long_pkt, long_front,
             long_pick, long_room_at, long_start);
    $display("  waits: %0d cycles from the front and pick, %0d from room", wait_front, wait_room);
    $display("  starts in between: %0d of its class, %0d of the other class, %0d room steps",
             long_passes, long_other_starts, long_room_steps);
    if (long_start >= 0) begin
      if (wait_front > long_worst_front[mode]) long_worst_front[mode] = wait_front;
      if (wait_room > long_worst_room[mode]) long_worst_room[mode] = wait_room;
    end
    long_steps_all += long_room_steps;

    bad = "";
    if (long_front < 0 || !long_done) begin
      bad = ", never reached the channel";
    end else if (long_pick < 0) begin
      bad = ", another head might hold a claim when it reached the front";
    end else if (!in_time) begin
      bad = $sformatf(", did not start within %0d cycles", LONG_LIMIT);
    end
    if (long_passes > 0) begin
      bad = {bad, $sformatf(", passed by %0d packets of its class after its claim", long_passes)};
    end
    if (in_time && wait_room > SWITCH_WAIT) begin
      bad = {bad, $sformatf(", started %0d cycles after room, bound %0d", wait_room, SWITCH_WAIT)};
    end
    if (mode == MODE_STEADY && in_time && wait_claim > CLAIM_WAIT) begin
      bad = {
        bad, $sformatf(", started %0d cycles after its claim, bound %0d", wait_claim, CLAIM_WAIT)
      };
    end
    if (long_other_held > 0) begin
      bad = {bad, $sformatf(", held the other class back %0d times", long_other_held)};
    end
    if (bad != "") fail($sformatf("output %0d: long packet %0d%s", long_out, long_pkt, bad));

    for (int k = 0; k < 2000 && !settled(); k++) tick();
    long_mode = 0;
  endtask

  task automatic set_knobs(int req, int grant, int pkt, int gap, int drain, int short_share,
                           int len, int age, int hot);
    gen_on      = 1'b1;
    hold_grants = 1'b0;
    req_pct     = req;
    grant_pct   = grant;
    pkt_pct     = pkt;
    gap_pct     = gap;
    drain_pct   = drain;
    short_pct   = short_share;
    len_mode    = len;
    age_mode    = age;
    hot_pct     = hot;
    hot_lo      = $urandom_range(TILE_DIM - 1, 0);
    req_only    = -1;
  endtask

  task automatic require(string name, int value, int least);
    $display("  %-28s %0d", name, value);
    if (value < least) fail($sformatf("coverage: %s is %0d, needs %0d", name, value, least));
  endtask

  initial begin
    errors   = 0;
    cyc      = 0;
    next_pkt = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_first[s] = 0;
      in_view[s]    = 0;
      view_has[s]   = 1'b0;
      hold_left[s]  = 0;
      mask_s[s]     = 1'b0;
    end
    for (int k = 0; k < TILE_DIM; k++) begin
      owed[k]      = 0;
      chan_open[k] = 1'b0;
      was_free[k]  = 1'b1;
      deny_new[k]  = 0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_busy[k][t]    = 1'b0;
        cancel_sent[k][t] = 1'b0;
        tag_alt[k][t]     = 1'b0;
        granted_cyc[k][t] = -10;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        last_cgnt[k][v]   = -10;
        last_apply[k][v]  = -10;
        rr_last_in[k][v]  = TILE_DIM - 1;
        rr_prev_in[k][v]  = TILE_DIM - 1;
        rr_last_cyc[k][v] = -10;
        for (int i = 0; i < TILE_DIM; i++) lane_wait[k][v][i] = 0;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        room_in[k][c]  = ROW_BUF_FLITS;
        room_col[k][c] = COL_BUF_FLITS;
        col_fill[k][c] = 0;
      end
      for (int b = 0; b < NUM_BUFS; b++) begin
        front_pkt[0][k][b] = -1;
        front_pkt[1][k][b] = -1;
        front_age[0][k][b] = 0;
        front_age[1][k][b] = 0;
        room_pkt[0][k][b]  = -1;
        room_pkt[1][k][b]  = -1;
        sure_pkt[0][k][b]  = -1;
        sure_pkt[1][k][b]  = -1;
        sw_wait[k][b]      = 0;
        sw_wait_pkt[k][b]  = -1;
      end
      d_req_valid[k]  = 1'b0;
      d_req[k]        = '0;
      d_flit_valid[k] = 1'b0;
      d_flit[k]       = '0;
      d_flit_col[k]   = '0;
      d_cgnt_valid[k] = 1'b0;
      d_cgnt[k]       = '0;
      d_croom[k]      = '0;
    end
    for (int k = 0; k < TILE_DIM; k++) begin
      switch_state_t state;
      state.claim = '{default: -1};
      state.pick = -1;
      state.rivals = 0;
      state.older = 1'b0;
      state.sat_tie = 1'b0;
      state.sat_claim = 1'b0;
      state.roomless = 1'b0;
      sw_state[k].push_back(state);
    end
    states_most = 1;
    for (int mode = 0; mode <= MODE_SLOW; mode++) begin
      long_worst_front[mode] = 0;
      long_worst_room[mode]  = 0;
    end
    long_steps_all = 0;
    long_mode      = 0;
    long_feed      = 1'b0;
    long_sent      = 1'b0;
    long_pkt       = -1;
    long_input     = 0;
    long_cls       = 0;
    long_out       = 0;
    other_pct      = 8;
    two_pct        = 50;
    cancel_pct     = 0;
    grant_delay    = 0;
    set_knobs(0, 0, 0, 0, 0, 0, 0, 0, 0);
    gen_on = 1'b0;

    rst_n  = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset: every input requests and starts a packet,
    // and the model checks that the tile takes them
    set_knobs(100, 40, 100, 0, 70, 0, 0, 0, 0);
    other_pct = 0;
    step();
    for (int i = 0; i < TILE_DIM; i++) begin
      if (!d_req_valid[i] || !d_flit_valid[i]) begin
        fail($sformatf("input %0d: no request or flit in the first cycle after reset", i));
      end
    end
    other_pct = 8;

    //        req grant pkt gap drain short len age hot
    set_knobs(30, 40, 30, 15, 70, 15, 0, 0, 20);
    run_phase("random", 6000);
    set_knobs(4, 60, 3, 5, 100, 10, 0, 2, 0);
    run_phase("sparse", 3000);
    repeat (2) begin
      set_knobs(20, 0, 40, 5, 25, 10, 0, 1, 60);
      hold_grants = 1'b1;
      run_phase("hold", AGE_TOP + 200);
      set_knobs(3, 70, 40, 5, 25, 10, 0, 1, 60);
      run_phase("release", 2000);
    end
    set_knobs(30, 50, 40, 10, 50, 0, 1, 0, 30);
    run_phase("nine", 3000);
    set_knobs(50, 80, 90, 0, 100, 0, 2, 2, 70);
    run_phase("burst", 3000);
    set_knobs(10, 50, 100, 0, 100, 0, 2, 3, 100);
    run_phase("tie", 2000);

    // Cancels around grants applied up to LANE_GNT_CYCLES after the lane
    for (int delay = 0; delay <= LANE_GNT_CYCLES; delay++) begin
      set_knobs(35, 30, 30, 10, 70, 10, 0, 0, 40);
      grant_delay = delay;
      cancel_pct  = 12;
      run_phase("cancel", 4000);
    end
    set_knobs(40, 15, 20, 10, 70, 10, 0, 0, 90);
    grant_delay = LANE_GNT_CYCLES;
    cancel_pct  = 6;
    run_phase("c-hot", 4000);
    cancel_pct = 0;

    // One input alone, so its lanes are never contended and most of its
    // grants cover two requests
    set_knobs(100, 40, 30, 10, 100, 0, 2, 0, 60);
    req_only = 0;
    two_pct  = 100;
    run_phase("one input", 6000);
    two_pct = 50;
    set_knobs(0, 100, 0, 0, 100, 0, 0, 0, 0);
    gen_on = 1'b0;
    $display("phase drain    from cycle %0d", cyc);
    for (int k = 0; k < 20000 && !settled(); k++) begin
      @(negedge clk);
      cyc++;
      step();
    end
    run_phase("idle", 10);

    // Long heads against a stream of short ones, at the bounds of the tile
    // switch claim
    set_knobs(0, 100, 0, 0, 100, 0, 0, 0, 0);
    gen_on = 1'b0;
    for (int mode = MODE_CLOSE; mode <= MODE_SLOW; mode++) begin
      for (int round = 0; round < 4; round++) long_round(mode, round);
    end
    run_phase("idle", 10);

    // Everything returned
    if (!settled()) fail("traffic did not drain");
    for (int k = 0; k < TILE_DIM; k++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (room_in[k][c] != ROW_BUF_FLITS) begin
          fail($sformatf("input %0d class %0d: row room %0d at the end", k, c, room_in[k][c]));
        end
        if (room_col[k][c] != COL_BUF_FLITS) begin
          fail($sformatf("output %0d class %0d: column room %0d at the end", k, c, room_col[k][c]));
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (o_lane[k][v].valid) fail($sformatf("lane %0d/%0d still valid at the end", k, v));
      end
    end

    $display("coverage after %0d cycles, %0d flits", cyc, cov_flits);
    require("lanes checked", cov_lane_valid, 1000);
    require("lane age ties", cov_lane_tie, 20);
    require("saturated lane grants", cov_lane_sat_gnt, 20);
    require("lane round-robin wait", cov_lane_wait_max, 1);
    require("two-request grants", cov_two, 20);
    require("colliding grants", cov_collide, 20);
    require("one-cycle grant returns", cov_fast, 50);
    require("deny grants", cov_deny, 1);
    require("cancels before grant +1", cov_cancel_race[1], 10);
    require("cancels before grant +2", cov_cancel_race[2], 10);
    require("cancels before grant +3", cov_cancel_race[3], 10);
    require("cancels with their grant", cov_cancel_same, 5);
    require("cancels after their grant", cov_cancel_late, 20);
    require("denials of first entries", cov_deny_first, 50);
    require("denials of second entries", cov_deny_second, 20);
    require("denials of third or fourth", cov_deny_deep, 20);
    require("requests filling a slot", cov_slot_full, 50);
    require("denials not on the lane", cov_deny_hidden, 50);
    require("cancels joining a hold", cov_cancel_joined, 10);
    require("requests for other tiles", cov_other_req, 10);
    require("packets for other tiles", cov_other_flit, 10);
    require("lone heads started", cov_lone_arrival, 50);
    require("lone one-cycle rule", cov_rule_lone, 50);
    require("no-idle rule", cov_rule_idle, 20);
    require("contested starts", cov_contest, 50);
    require("older head won", cov_older, 20);
    require("saturated ties", cov_sw_tie, 20);
    require("switch round-robin wait", cov_sw_wait_max, 1);
    require("short packets", cov_short, 20);
    require("full nine-flit buffers", cov_nine, 20);
    require("row buffers past nine flits", cov_buf_deep, 20);
    require("channel bubbles", cov_gap, 20);
    require("heads held for room", cov_room_block, 20);
    require("grant return picks passed over", cov_vc_arb_passed, 20);
    require("cycles with a claim held", cov_claim_held, 20);
    require("claimants started", cov_claim_started, 20);
    require("claimants at the saturated age", cov_claim_sat, 1);
    require("starts picked without room", cov_claim_first, 1);
    $display("  %-28s %0d", "idle beside an eligible head", cov_claim_idle);
    $display("  %-28s %0d", "most switch states", states_most);
    require("other class beside a claim", cov_long_other, 4);
    require("room steps against long heads", long_steps_all, 4);
    $display("  %-28s %0d and %0d cycles", "close: worst front, room",
             long_worst_front[MODE_CLOSE], long_worst_room[MODE_CLOSE]);
    $display("  %-28s %0d cycles", "steady: worst front", long_worst_front[MODE_STEADY]);
    $display("  %-28s %0d and %0d cycles", "slow: worst front, room", long_worst_front[MODE_SLOW],
             long_worst_room[MODE_SLOW]);

    if (errors != 0) $fatal(1, "tb_tile: %0d errors", errors);
    $display("PASS tb_tile TILE_DIM=%0d", TILE_DIM);
    $finish;
  end

endmodule
