-- ============================================================================
-- mr_req_grant.m : request, grant and credit pipeline to one output
-- ============================================================================

-- Two tiles of one column, each with one input, share one output. The clock
-- rule advances every register by one cycle. Packet arrivals, credit returns
-- and link_up changes are separate rules, so they fall between clock edges.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_TILES   : 2;
  NUM_VCS     : 2;
  WINDOW      : 2;
  SLOT_DEPTH  : 2;
  RESERVE     : 2;
  MAX_LEN     : 2;
  CAP         : 3;
  FABRIC_PKTS : 3;
  MAX_LIVE    : 5;

  -- Between two idle points the model takes PACKETS packets and one link
  -- drop, or PACKETS - 1 packets and DROPS link drops
  PACKETS     : 3;
  DROPS       : 2;

  -- Grant decided in cycle t reaches the allocator's lane view in t+4
  BLACKOUT    : 3;

type
  tile_t   : 0..NUM_TILES-1;
  src_t    : 0..NUM_TILES;
  vc_t     : 0..NUM_VCS-1;
  len_t    : 1..MAX_LEN;
  sent_t   : 0..MAX_LEN;
  two_t    : 1..2;
  flits_t  : 0..2 * MAX_LEN;
  credit_t : 0..RESERVE;
  unsent_t : 0..CAP;
  fly_t    : 0..FABRIC_PKTS;
  rank_t   : 0..MAX_LIVE-1;
  epoch_t  : 0..1;
  black_t  : 0..BLACKOUT;
  act_t    : enum { IDLE, GRANT, DENY, DROP };

  win_pkt_t : record
    len   : len_t;
    short : boolean;
    alt   : boolean;
    req   : boolean;
    rank  : rank_t;
  end;

  req_t : record
    valid : boolean;
    vc    : vc_t;
    len   : len_t;
    alt   : boolean;
  end;

  -- granted is a model-only mark set when the allocator decides
  slot_ent_t : record
    len     : len_t;
    alt     : boolean;
    granted : boolean;
  end;

  -- stale is a model-only mark for a lane that shows an answered entry
  lane_t : record
    valid : boolean;
    len0  : len_t;
    two   : boolean;
    len1  : len_t;
    alt0  : boolean;
    stale : boolean;
  end;

  -- flits and old_session are model-only
  gnt_t : record
    valid       : boolean;
    kind        : act_t;
    vc          : vc_t;
    count       : two_t;
    epoch       : epoch_t;
    flits       : flits_t;
    old_session : boolean;
  end;

  fab_pkt_t : record
    vc          : vc_t;
    len         : len_t;
    short       : boolean;
    epoch       : epoch_t;
    sent        : sent_t;
    rank        : rank_t;
    old_session : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- inputs
  win       : array [tile_t] of array [vc_t] of array [1..WINDOW] of win_pkt_t;
  win_n     : array [tile_t] of array [vc_t] of 0..WINDOW;
  req       : array [tile_t] of req_t;

  -- tiles
  slot      : array [tile_t] of array [vc_t] of array [1..SLOT_DEPTH] of slot_ent_t;
  slot_n    : array [tile_t] of array [vc_t] of 0..SLOT_DEPTH;
  tile_lane : array [tile_t] of array [vc_t] of lane_t;
  tile_gnt  : array [tile_t] of gnt_t;

  -- column allocator
  col_lane  : array [tile_t] of array [vc_t] of lane_t;
  col_gnt   : array [tile_t] of gnt_t;
  blackout  : array [tile_t] of array [vc_t] of black_t;
  unsent    : unsent_t;
  epoch     : epoch_t;
  inflight  : array [epoch_t] of fly_t;
  up_seen   : boolean;

  -- row and column buffers of one input, one queue
  fabric    : array [tile_t] of array [1..FABRIC_PKTS] of fab_pkt_t;
  fabric_n  : array [tile_t] of 0..FABRIC_PKTS;

  -- output stage
  out_src   : src_t;
  link_up   : boolean;
  port_up   : boolean;
  cnt       : array [vc_t] of credit_t;

  -- downstream credits held or still to return in this link session
  owed      : array [vc_t] of credit_t;

  -- packets and link drops since the model was last idle
  injected  : 0..PACKETS;
  drops     : 0..DROPS;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function visible(j : tile_t; v : vc_t) : boolean;
begin
  return col_lane[j][v].valid & blackout[j][v] = 0;
end;

function waiting_old() : boolean;
begin
  return inflight[1 - epoch] > 0;
end;

function grantable(j : tile_t; v : vc_t) : boolean;
begin
  if !port_up | waiting_old() | !col_lane[j][v].valid then
    return false;
  endif;
  return cnt[v] >= col_lane[j][v].len0 & unsent + col_lane[j][v].len0 <= CAP;
end;

-- Both entries of a slot when the sum fits and no other tile waits on v
function grant_both(j : tile_t; v : vc_t) : boolean;
var
  sum : flits_t;
begin
  if !col_lane[j][v].two then
    return false;
  endif;
  if exists k : tile_t do k != j & visible(k, v) endexists then
    return false;
  endif;
  sum := col_lane[j][v].len0 + col_lane[j][v].len1;
  return cnt[v] >= sum & unsent + sum <= CAP;
end;

-- Ages are not modeled, so any visible lane can be the oldest of its VC.
-- A VC may idle only when it has no grantable lane, or when it has a lane
-- that cannot be granted and could be its oldest.
function may_idle() : boolean;
begin
  if !port_up then
    return !exists k : tile_t do exists u : vc_t do visible(k, u) endexists endexists;
  endif;
  return forall u : vc_t do
    !(exists k : tile_t do visible(k, u) & grantable(k, u) endexists)
    | (exists k : tile_t do visible(k, u) & !grantable(k, u) endexists)
  endforall;
end;

-- Allocator actions. A grant needs credits and room under the cap, a
-- denial needs an alternate route, drop grants come while the port is down.
function allowed(j : tile_t; v : vc_t; a : act_t) : boolean;
begin
  switch a
  case IDLE:
    return j = 0 & v = 0 & may_idle();
  case GRANT:
    return visible(j, v) & grantable(j, v);
  case DENY:
    if port_up & visible(j, v) then
      return col_lane[j][v].alt0 & !grantable(j, v);
    endif;
    return false;
  case DROP:
    return !port_up & visible(j, v);
  endswitch;
end;

function flits_of(p : fab_pkt_t) : len_t;
begin
  if p.short then
    return p.len - 1;
  else
    return p.len;
  endif;
end;

function live(i : tile_t; v : vc_t) : 0..MAX_LIVE;
var
  n : 0..MAX_LIVE;
begin
  n := win_n[i][v];
  for k : 1..FABRIC_PKTS do
    if k <= fabric_n[i] then
      if fabric[i][k].vc = v then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- Input 0 sends on both VCs and input 1 on VC 0. Only input 1 has
-- alternate routes and only input 0 VC 1 sends short packets.
function stream_kind(i : tile_t; v : vc_t; l : len_t; short : boolean; alt : boolean) : boolean;
begin
  if i = 1 & v = 1 then
    return false;
  endif;
  if short & (l = 1 | i != 0 | v != 1) then
    return false;
  endif;
  return !alt | i = 1;
end;

-- Model-only rank update when a packet of (i, v) leaves
procedure retire_rank(i : tile_t; v : vc_t; r : rank_t);
begin
  for k : 1..WINDOW do
    if k <= win_n[i][v] then
      if win[i][v][k].rank > r then
        win[i][v][k].rank := win[i][v][k].rank - 1;
      endif;
    endif;
  endfor;
  for k : 1..FABRIC_PKTS do
    if k <= fabric_n[i] then
      if fabric[i][k].vc = v & fabric[i][k].rank > r then
        fabric[i][k].rank := fabric[i][k].rank - 1;
      endif;
    endif;
  endfor;
end;

-- Credits of VC v charged in the current epoch and not yet sent
function charged(v : vc_t) : 0..31;
var
  sum : 0..31;
begin
  sum := 0;
  for j : tile_t do
    if col_gnt[j].valid then
      if col_gnt[j].kind = GRANT & col_gnt[j].vc = v & col_gnt[j].epoch = epoch then
        sum := sum + col_gnt[j].flits;
      endif;
    endif;
    if tile_gnt[j].valid then
      if tile_gnt[j].kind = GRANT & tile_gnt[j].vc = v & tile_gnt[j].epoch = epoch then
        sum := sum + tile_gnt[j].flits;
      endif;
    endif;
    for k : 1..FABRIC_PKTS do
      if k <= fabric_n[j] then
        if fabric[j][k].vc = v & fabric[j][k].epoch = epoch then
          sum := sum + fabric[j][k].len - fabric[j][k].sent;
        endif;
      endif;
    endfor;
  endfor;
  return sum;
end;

-- Flits granted and not yet past the output, any epoch
function granted_flits() : 0..31;
var
  sum : 0..31;
begin
  sum := 0;
  for j : tile_t do
    if col_gnt[j].valid then
      if col_gnt[j].kind = GRANT then
        sum := sum + col_gnt[j].flits;
      endif;
    endif;
    if tile_gnt[j].valid then
      if tile_gnt[j].kind = GRANT then
        sum := sum + tile_gnt[j].flits;
      endif;
    endif;
    for k : 1..FABRIC_PKTS do
      if k <= fabric_n[j] then
        sum := sum + fabric[j][k].len - fabric[j][k].sent;
      endif;
    endfor;
  endfor;
  return sum;
end;

-- Packets of one epoch granted and not yet past the output
function granted_pkts(e : epoch_t) : 0..31;
var
  sum : 0..31;
begin
  sum := 0;
  for j : tile_t do
    if col_gnt[j].valid then
      if col_gnt[j].kind = GRANT & col_gnt[j].epoch = e then
        sum := sum + col_gnt[j].count;
      endif;
    endif;
    if tile_gnt[j].valid then
      if tile_gnt[j].kind = GRANT & tile_gnt[j].epoch = e then
        sum := sum + tile_gnt[j].count;
      endif;
    endif;
    for k : 1..FABRIC_PKTS do
      if k <= fabric_n[j] then
        if fabric[j][k].epoch = e then
          sum := sum + 1;
        endif;
      endif;
    endfor;
  endfor;
  return sum;
end;

function quiescent() : boolean;
begin
  return link_up & port_up & unsent = 0 & out_src = NUM_TILES
    & inflight[0] = 0 & inflight[1] = 0
    & forall v : vc_t do cnt[v] = RESERVE & owed[v] = 0 endforall
    & forall j : tile_t do
        !req[j].valid & !col_gnt[j].valid & !tile_gnt[j].valid & fabric_n[j] = 0
        & forall v : vc_t do
            win_n[j][v] = 0 & slot_n[j][v] = 0
            & !tile_lane[j][v].valid & !col_lane[j][v].valid
          endforall
      endforall;
end;

procedure clear_lane(var l : lane_t);
begin
  undefine l;
  l.valid := false;
end;

procedure clear_gnt(var g : gnt_t);
begin
  undefine g;
  g.valid := false;
end;

-- Lane register input, the slot's first entries in this cycle
procedure capture_lane(var l : lane_t; j : tile_t; v : vc_t);
begin
  undefine l;
  l.valid := slot_n[j][v] > 0;
  if l.valid then
    l.len0 := slot[j][v][1].len;
    l.alt0 := slot[j][v][1].alt;
    l.two := slot_n[j][v] = 2;
    if l.two then
      l.len1 := slot[j][v][2].len;
    endif;
    l.stale := slot[j][v][1].granted;
  endif;
end;

procedure pop_window(i : tile_t; v : vc_t);
begin
  for k : 1..WINDOW do
    if k < win_n[i][v] then
      win[i][v][k] := win[i][v][k+1];
    endif;
  endfor;
  undefine win[i][v][win_n[i][v]];
  win_n[i][v] := win_n[i][v] - 1;
end;

procedure pop_fabric(i : tile_t);
begin
  for k : 1..FABRIC_PKTS do
    if k < fabric_n[i] then
      fabric[i][k] := fabric[i][k+1];
    endif;
  endfor;
  undefine fabric[i][fabric_n[i]];
  fabric_n[i] := fabric_n[i] - 1;
end;

procedure pop_slot(j : tile_t; v : vc_t);
begin
  assert slot_n[j][v] > 0 "grant for an empty slot";
  assert slot[j][v][1].granted "slot entry popped without a grant";
  for k : 1..SLOT_DEPTH do
    if k < slot_n[j][v] then
      slot[j][v][k] := slot[j][v][k+1];
    endif;
  endfor;
  undefine slot[j][v][slot_n[j][v]];
  slot_n[j][v] := slot_n[j][v] - 1;
end;

-- ----------------------------------------------------------------------------
-- Start state, empty with the link up and credits owed
-- ----------------------------------------------------------------------------
startstate "link up, empty"
begin
  undefine win;
  undefine slot;
  undefine fabric;
  for j : tile_t do
    clear_gnt(col_gnt[j]);
    clear_gnt(tile_gnt[j]);
    undefine req[j];
    req[j].valid := false;
    fabric_n[j] := 0;
    for v : vc_t do
      win_n[j][v] := 0;
      slot_n[j][v] := 0;
      clear_lane(tile_lane[j][v]);
      clear_lane(col_lane[j][v]);
      blackout[j][v] := 0;
    endfor;
  endfor;
  unsent := 0;
  epoch := 0;
  inflight[0] := 0;
  inflight[1] := 0;
  up_seen := true;
  out_src := NUM_TILES;
  link_up := true;
  port_up := true;
  for v : vc_t do
    cnt[v] := 0;
    owed[v] := RESERVE;
  endfor;
  injected := 0;
  drops := 0;
end;

-- ----------------------------------------------------------------------------
-- Environment
-- ----------------------------------------------------------------------------

-- Packet enters an input VC's window
ruleset i : tile_t; v : vc_t; l : len_t; short : boolean; alt : boolean do
  rule "packet arrives"
    win_n[i][v] < WINDOW & stream_kind(i, v, l, short, alt)
    & injected < (drops = DROPS ? PACKETS - 1 : PACKETS)
  ==>
  var
    n : 0..WINDOW;
  begin
    n := win_n[i][v] + 1;
    win[i][v][n].len := l;
    win[i][v][n].short := short;
    win[i][v][n].alt := alt;
    win[i][v][n].req := false;
    win[i][v][n].rank := live(i, v);
    win_n[i][v] := n;
    injected := injected + 1;
  end;
end;

ruleset v : vc_t do
  rule "credit returns"
    port_up & owed[v] > 0
  ==>
  begin
    assert cnt[v] < RESERVE "credit counter beyond allocation";
    owed[v] := owed[v] - 1;
    cnt[v] := cnt[v] + 1;
  end;
end;

rule "link_up falls"
  link_up & drops < DROPS & !(drops = DROPS - 1 & injected = PACKETS)
==>
begin
  link_up := false;
  drops := drops + 1;
end;

rule "link_up rises"
  !link_up
==>
begin
  link_up := true;
end;

-- Budget renewed once everything has drained
rule "drained"
  quiescent() & (injected > 0 | drops > 0)
==>
begin
  injected := 0;
  drops := 0;
end;

-- ----------------------------------------------------------------------------
-- Clock, one cycle of every unit
-- ----------------------------------------------------------------------------
ruleset j : tile_t; v : vc_t; a : act_t do
  rule "clock"
    allowed(j, v, a)
  ==>
  var
    gnt       : gnt_t;
    charge    : array [vc_t] of flits_t;
    refund    : array [vc_t] of flits_t;
    fly_start : array [epoch_t] of fly_t;
    src       : src_t;
    p         : fab_pkt_t;
    valid     : boolean;
    nreq      : req_t;
    found     : boolean;
    w         : vc_t;
    k         : 0..WINDOW;
  begin
    fly_start[0] := inflight[0];
    fly_start[1] := inflight[1];
    for u : vc_t do
      charge[u] := 0;
      refund[u] := 0;
    endfor;

    -- Allocator decision from the registered lanes
    clear_gnt(gnt);
    if a != IDLE then
      assert !col_lane[j][v].stale "slot entry granted twice";
      gnt.valid := true;
      gnt.kind := a;
      gnt.vc := v;
      gnt.epoch := epoch;
      gnt.old_session := false;
      if a = GRANT & grant_both(j, v) then
        gnt.count := 2;
        gnt.flits := col_lane[j][v].len0 + col_lane[j][v].len1;
      else
        gnt.count := 1;
        gnt.flits := col_lane[j][v].len0;
      endif;
      if a != GRANT then
        gnt.flits := 0;
      endif;
      for e : 1..SLOT_DEPTH do
        if e <= gnt.count then
          assert e <= slot_n[j][v] "grant covers more than the slot holds";
          slot[j][v][e].granted := true;
        endif;
      endfor;
      if tile_lane[j][v].valid then
        tile_lane[j][v].stale := true;
      endif;
      if col_lane[j][v].valid then
        col_lane[j][v].stale := true;
      endif;
    endif;

    -- Output stage, one flit per cycle, tile 0 first
    src := out_src;
    if src = NUM_TILES then
      if fabric_n[0] > 0 then
        src := 0;
      elsif fabric_n[1] > 0 then
        src := 1;
      endif;
    endif;
    if src != NUM_TILES then
      p := fabric[src][1];
      valid := port_up & p.epoch = epoch;
      if valid then
        assert !p.old_session "packet of an old link session sent as valid";
        if p.sent = 0 then
          assert p.rank = 0 "packet overtook an older one of its input VC";
        endif;
        assert owed[p.vc] < RESERVE "flit sent without a credit";
        owed[p.vc] := owed[p.vc] + 1;
      endif;
      unsent := unsent - 1;
      p.sent := p.sent + 1;
      if p.sent = flits_of(p) then
        if p.short then
          unsent := unsent - (p.len - p.sent);
          if valid then
            refund[p.vc] := p.len - p.sent;
          endif;
        endif;
        assert inflight[p.epoch] > 0 "in-flight count underflow";
        inflight[p.epoch] := inflight[p.epoch] - 1;
        pop_fabric(src);
        retire_rank(src, p.vc, p.rank);
        out_src := NUM_TILES;
      else
        fabric[src][1] := p;
        out_src := src;
      endif;
    endif;

    -- Inputs take the grant forwarded last cycle
    for i : tile_t do
      if tile_gnt[i].valid then
        w := tile_gnt[i].vc;
        for e : 1..2 do
          if e <= tile_gnt[i].count then
            assert win_n[i][w] > 0 "grant for an empty window";
            assert win[i][w][1].req "grant for a packet not requested";
            if tile_gnt[i].kind = GRANT then
              assert fabric_n[i] < FABRIC_PKTS "fabric queue overflow";
              fabric_n[i] := fabric_n[i] + 1;
              fabric[i][fabric_n[i]].vc := w;
              fabric[i][fabric_n[i]].len := win[i][w][1].len;
              fabric[i][fabric_n[i]].short := win[i][w][1].short;
              fabric[i][fabric_n[i]].epoch := tile_gnt[i].epoch;
              fabric[i][fabric_n[i]].sent := 0;
              fabric[i][fabric_n[i]].rank := win[i][w][1].rank;
              fabric[i][fabric_n[i]].old_session := tile_gnt[i].old_session;
              pop_window(i, w);
            else
              -- drop grant discards, denial moves the packet to its alternate
              k := win[i][w][1].rank;
              pop_window(i, w);
              retire_rank(i, w, k);
            endif;
          endif;
        endfor;
      endif;
    endfor;

    -- Tiles
    for i : tile_t do
      for u : vc_t do
        col_lane[i][u] := tile_lane[i][u];
        capture_lane(tile_lane[i][u], i, u);
      endfor;
      if col_gnt[i].valid then
        for e : 1..2 do
          if e <= col_gnt[i].count then
            pop_slot(i, col_gnt[i].vc);
          endif;
        endfor;
      endif;
      if req[i].valid then
        w := req[i].vc;
        assert slot_n[i][w] < SLOT_DEPTH "slot overflow";
        slot_n[i][w] := slot_n[i][w] + 1;
        slot[i][w][slot_n[i][w]].len := req[i].len;
        slot[i][w][slot_n[i][w]].alt := req[i].alt;
        slot[i][w][slot_n[i][w]].granted := false;
      endif;
      tile_gnt[i] := col_gnt[i];
    endfor;

    -- Next request, lowest VC first
    for i : tile_t do
      undefine nreq;
      nreq.valid := false;
      found := false;
      for u : vc_t do
        if !found then
          k := 0;
          for e : 1..WINDOW do
            if e <= win_n[i][u] then
              if win[i][u][e].req then
                k := k + 1;
              endif;
            endif;
          endfor;
          if k < SLOT_DEPTH & k < win_n[i][u] then
            found := true;
            win[i][u][k+1].req := true;
            nreq.valid := true;
            nreq.vc := u;
            nreq.len := win[i][u][k+1].len;
            nreq.alt := win[i][u][k+1].alt;
          endif;
        endif;
      endfor;
      req[i] := nreq;
    endfor;

    -- Allocator outputs
    for i : tile_t do
      clear_gnt(col_gnt[i]);
      for u : vc_t do
        if blackout[i][u] > 0 then
          blackout[i][u] := blackout[i][u] - 1;
        endif;
      endfor;
    endfor;
    if gnt.valid then
      col_gnt[j] := gnt;
      blackout[j][v] := BLACKOUT;
      if gnt.kind = GRANT then
        charge[v] := gnt.flits;
        unsent := unsent + gnt.flits;
        inflight[epoch] := inflight[epoch] + gnt.count;
      endif;
    endif;

    -- Output stage counters and link state
    if !link_up then
      if port_up then
        for i : tile_t do
          if col_gnt[i].valid then
            col_gnt[i].old_session := true;
          endif;
          if tile_gnt[i].valid then
            tile_gnt[i].old_session := true;
          endif;
          for e : 1..FABRIC_PKTS do
            if e <= fabric_n[i] then
              fabric[i][e].old_session := true;
            endif;
          endfor;
        endfor;
      endif;
      for u : vc_t do
        cnt[u] := 0;
        owed[u] := 0;
      endfor;
    elsif !port_up then
      for u : vc_t do
        assert cnt[u] = 0 "counter not cleared at link up";
        owed[u] := RESERVE;
      endfor;
    else
      for u : vc_t do
        assert cnt[u] + refund[u] >= charge[u] "credit counter underflow";
        assert cnt[u] + refund[u] - charge[u] <= RESERVE "credit counter beyond allocation";
        cnt[u] := cnt[u] + refund[u] - charge[u];
      endfor;
    endif;

    -- Epoch flips when the allocator first sees the port down, and only
    -- when packets of the current epoch are in flight
    if up_seen & !port_up & fly_start[epoch] > 0 then
      epoch := 1 - epoch;
    endif;
    up_seen := port_up;
    port_up := link_up;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "credit conservation"
  port_up -> forall v : vc_t do cnt[v] + charged(v) + owed[v] = RESERVE endforall;

invariant "counters clear while down"
  !port_up -> forall v : vc_t do cnt[v] = 0 & owed[v] = 0 endforall;

invariant "unsent count matches granted flits"
  unsent = granted_flits();

invariant "in-flight counts match granted packets"
  inflight[0] = granted_pkts(0) & inflight[1] = granted_pkts(1);

invariant "one epoch bit suffices"
  inflight[0] = 0 | inflight[1] = 0;

-- ----------------------------------------------------------------------------
-- Coverage
-- ----------------------------------------------------------------------------
cover "grant of both slot entries"
  exists k : tile_t do col_gnt[k].valid & col_gnt[k].kind = GRANT & col_gnt[k].count = 2 endexists;

cover "denial"
  exists k : tile_t do col_gnt[k].valid & col_gnt[k].kind = DENY endexists;

cover "drop grant"
  exists k : tile_t do col_gnt[k].valid & col_gnt[k].kind = DROP endexists;

cover "stale lane inside the blackout"
  exists k : tile_t do exists u : vc_t do
    col_lane[k][u].valid & blackout[k][u] > 0 & col_lane[k][u].stale
  endexists endexists;

cover "cap holds back a grant"
  exists k : tile_t do exists u : vc_t do
    visible(k, u) & port_up & !waiting_old() & cnt[u] >= col_lane[k][u].len0
    & unsent + col_lane[k][u].len0 > CAP
  endexists endexists;

cover "allocator waits for old epoch after link up"
  port_up & waiting_old()
  & exists k : tile_t do exists u : vc_t do visible(k, u) endexists endexists;

cover "old epoch packet at the output while up"
  port_up & exists k : tile_t do fabric_n[k] > 0 & fabric[k][1].epoch != epoch endexists;

cover "second drop with old packets in flight"
  !link_up & drops = DROPS & waiting_old();

cover "short packet in flight"
  exists k : tile_t do fabric_n[k] > 0 & fabric[k][1].short endexists;
