-- ============================================================================
-- mr_link_credit.m : link credit protocol, one link direction
-- ============================================================================

-- The sender is the output stage of switch A and the receiver is the intake
-- and input buffer of switch B. Every VC has its own reserve pool and all
-- VCs share one pool.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_VCS    : 2;
  RESERVE    : 2;
  SHARED     : 2;
  ALLOC_MAX  : 2;
  MAX_LEN    : 2;
  WIRE_FLITS : 2;
  WIRE_MSGS  : 1;
  COUNT_MAX  : 15;

type
  vc_t     : scalarset(NUM_VCS);
  len_t    : 1..MAX_LEN;
  sent_t   : 0..MAX_LEN;
  credit_t : 0..ALLOC_MAX;
  count_t  : 0..COUNT_MAX;
  cong_t   : 0..1;
  mode_t   : enum { STORE, DROP };

  -- Packet shapes by head length, flits sent and credits charged
  --   ONE, TWO  well formed, 1 and 2 flits
  --   SHORT     head says 2, one flit with err on its tail
  --   LONG      head says 1, two flits
  --   BAD_HEAD  head fails the intake checks, two flits
  kind_t   : enum { ONE, TWO, SHORT, LONG, BAD_HEAD };

  flit_t : record
    vc     : vc_t;
    shared : boolean;
    head   : boolean;
    tail   : boolean;
    len    : len_t;
    bad    : boolean;
  end;

  -- A count-0 message carries only the congestion field
  msg_t : record
    vc     : vc_t;
    shared : boolean;
    count  : count_t;
    cong   : cong_t;
  end;

  tx_pkt_t : record
    active : boolean;
    kind   : kind_t;
    shared : boolean;
    sent   : sent_t;
  end;

  rx_pkt_t : record
    open : boolean;
    mode : mode_t;
    len  : len_t;
    got  : sent_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- link layer
  link_up    : boolean;
  quiet      : boolean;

  -- sender
  tx_up      : boolean;
  tx_rst     : boolean;
  tx_res     : array [vc_t] of credit_t;
  tx_shr     : credit_t;
  tx_pkt     : array [vc_t] of tx_pkt_t;
  tx_cong    : cong_t;

  -- wires
  wire       : array [1..WIRE_FLITS] of flit_t;
  wire_n     : 0..WIRE_FLITS;
  cwire      : array [1..WIRE_MSGS] of msg_t;
  cwire_n    : 0..WIRE_MSGS;

  -- receiver, buffer held per VC and pool
  rx_up      : boolean;
  rx_rst     : boolean;
  rx_held    : array [vc_t] of array [boolean] of credit_t;
  rx_pend    : array [vc_t] of credit_t;
  rx_pend_sh : credit_t;
  rx_pkt     : array [vc_t] of rx_pkt_t;
  rx_cong    : cong_t;
  rx_cong_tx : cong_t;

-- ----------------------------------------------------------------------------
-- Packet shapes
-- ----------------------------------------------------------------------------
function head_len(k : kind_t) : len_t;
begin
  if k = ONE | k = LONG then
    return 1;
  else
    return 2;
  endif;
end;

function flits_of(k : kind_t) : len_t;
begin
  if k = ONE | k = SHORT then
    return 1;
  else
    return 2;
  endif;
end;

-- A short packet is charged for its head length and refunds the rest
function charge_of(k : kind_t) : len_t;
begin
  if k = ONE then
    return 1;
  else
    return 2;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Accounting
-- ----------------------------------------------------------------------------
function occ_shared() : 0..NUM_VCS * ALLOC_MAX;
var
  sum : 0..NUM_VCS * ALLOC_MAX;
begin
  sum := 0;
  for v : vc_t do
    sum := sum + rx_held[v][true];
  endfor;
  return sum;
end;

-- Credits one pool has in every place, sender to receiver and back
function pool_total(shared : boolean; w : vc_t) : 0..31;
var
  sum : 0..31;
begin
  sum := 0;
  if shared then
    sum := tx_shr + occ_shared() + rx_pend_sh;
  else
    sum := tx_res[w] + rx_held[w][false] + rx_pend[w];
  endif;
  for v : vc_t do
    if tx_pkt[v].active then
      if tx_pkt[v].shared = shared & (shared | v = w) then
        sum := sum + charge_of(tx_pkt[v].kind) - tx_pkt[v].sent;
      endif;
    endif;
  endfor;
  for i : 1..WIRE_FLITS do
    if i <= wire_n then
      if wire[i].shared = shared & (shared | wire[i].vc = w) then
        sum := sum + 1;
      endif;
    endif;
  endfor;
  for i : 1..WIRE_MSGS do
    if i <= cwire_n then
      if cwire[i].count > 0 then
        if cwire[i].shared = shared & (shared | cwire[i].vc = w) then
          sum := sum + cwire[i].count;
        endif;
      endif;
    endif;
  endfor;
  return sum;
end;

function tx_idle() : boolean;
begin
  return forall v : vc_t do !tx_pkt[v].active endforall;
end;

function rx_idle() : boolean;
begin
  return forall v : vc_t do
    !rx_pkt[v].open & rx_held[v][false] = 0 & rx_held[v][true] = 0
  endforall;
end;

function credits_home() : boolean;
begin
  return tx_shr = SHARED & forall v : vc_t do tx_res[v] = RESERVE endforall;
end;

function nothing_pending() : boolean;
begin
  return rx_pend_sh = 0 & forall v : vc_t do rx_pend[v] = 0 endforall;
end;

-- ----------------------------------------------------------------------------
-- State changes
-- ----------------------------------------------------------------------------
procedure clear_tx_pkt(v : vc_t);
begin
  undefine tx_pkt[v];
  tx_pkt[v].active := false;
end;

procedure clear_rx_pkt(v : vc_t);
begin
  undefine rx_pkt[v];
  rx_pkt[v].open := false;
end;

procedure clear_tx();
begin
  tx_shr := 0;
  for v : vc_t do
    tx_res[v] := 0;
    clear_tx_pkt(v);
  endfor;
  tx_cong := 0;
end;

procedure flush_wires();
begin
  undefine wire;
  wire_n := 0;
  undefine cwire;
  cwire_n := 0;
end;

-- Open packets end with an error tail that takes no buffer slot
procedure rx_down();
begin
  rx_pend_sh := 0;
  for v : vc_t do
    rx_pend[v] := 0;
    clear_rx_pkt(v);
  endfor;
end;

procedure rx_clear_buffer();
begin
  for v : vc_t do
    rx_held[v][false] := 0;
    rx_held[v][true] := 0;
  endfor;
end;

procedure rx_store(v : vc_t; shared : boolean);
begin
  if shared then
    assert occ_shared() < SHARED "shared pool overflow at intake";
  else
    assert rx_held[v][false] < RESERVE "reserve overflow at intake";
  endif;
  rx_held[v][shared] := rx_held[v][shared] + 1;
end;

procedure rx_return(v : vc_t; shared : boolean);
begin
  if shared then
    assert rx_pend_sh < SHARED "pending shared credits beyond allocation";
    rx_pend_sh := rx_pend_sh + 1;
  else
    assert rx_pend[v] < RESERVE "pending reserve credits beyond allocation";
    rx_pend[v] := rx_pend[v] + 1;
  endif;
end;

procedure tx_add(v : vc_t; shared : boolean; c : count_t);
begin
  if shared then
    assert tx_shr + c <= SHARED "sender shared credits beyond allocation";
    tx_shr := tx_shr + c;
  else
    assert tx_res[v] + c <= RESERVE "sender reserve credits beyond allocation";
    tx_res[v] := tx_res[v] + c;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state, link down and both ends out of reset
-- ----------------------------------------------------------------------------
startstate "link down"
begin
  link_up := false;
  quiet := false;
  tx_up := false;
  tx_rst := false;
  clear_tx();
  flush_wires();
  rx_up := false;
  rx_rst := false;
  rx_clear_buffer();
  rx_down();
  rx_cong := 0;
  rx_cong_tx := 0;
end;

-- ----------------------------------------------------------------------------
-- Sender
-- ----------------------------------------------------------------------------

-- Packet start, whole packet charged to the reserve or else the shared pool
ruleset v : vc_t; k : kind_t do
  rule "tx start"
    tx_up & !quiet & !tx_pkt[v].active
    & (tx_res[v] >= charge_of(k) | tx_shr >= charge_of(k))
  ==>
  begin
    tx_pkt[v].active := true;
    tx_pkt[v].kind := k;
    tx_pkt[v].sent := 0;
    tx_pkt[v].shared := (tx_res[v] < charge_of(k));
    if tx_pkt[v].shared then
      tx_shr := tx_shr - charge_of(k);
    else
      tx_res[v] := tx_res[v] - charge_of(k);
    endif;
  end;
end;

-- One flit onto the link. A short tail refunds the unused charge.
ruleset v : vc_t do
  rule "tx flit"
    tx_up & tx_pkt[v].active & wire_n < WIRE_FLITS
  ==>
  var
    f : flit_t;
    k : kind_t;
  begin
    k := tx_pkt[v].kind;
    f.vc := v;
    f.shared := tx_pkt[v].shared;
    f.head := (tx_pkt[v].sent = 0);
    f.tail := (tx_pkt[v].sent + 1 = flits_of(k));
    if f.head then
      f.len := head_len(k);
      f.bad := (k = BAD_HEAD);
    endif;
    wire_n := wire_n + 1;
    wire[wire_n] := f;
    tx_pkt[v].sent := tx_pkt[v].sent + 1;
    if f.tail then
      if charge_of(k) > tx_pkt[v].sent then
        tx_add(v, f.shared, charge_of(k) - tx_pkt[v].sent);
      endif;
      clear_tx_pkt(v);
    endif;
  end;
end;

-- Credit message intake
rule "tx credit"
  cwire_n > 0
==>
var
  m : msg_t;
begin
  m := cwire[1];
  for i : 1..WIRE_MSGS do
    if i < cwire_n then
      cwire[i] := cwire[i+1];
    endif;
  endfor;
  undefine cwire[cwire_n];
  cwire_n := cwire_n - 1;
  if tx_up then
    if m.count > 0 then
      if m.shared then
        assert tx_shr + m.count <= SHARED "sender shared credits beyond allocation";
        tx_shr := tx_shr + m.count;
      else
        tx_add(m.vc, false, m.count);
      endif;
    endif;
    tx_cong := m.cong;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Receiver
-- ----------------------------------------------------------------------------

-- Flit intake and checks
rule "rx flit"
  wire_n > 0
==>
var
  f : flit_t;
  v : vc_t;
begin
  f := wire[1];
  for i : 1..WIRE_FLITS do
    if i < wire_n then
      wire[i] := wire[i+1];
    endif;
  endfor;
  undefine wire[wire_n];
  wire_n := wire_n - 1;
  v := f.vc;

  if rx_up then
    if f.head then
      assert !rx_pkt[v].open "head inside an open packet";
      rx_pkt[v].open := true;
      rx_pkt[v].len := f.len;
      rx_pkt[v].got := 0;
      if f.bad then
        rx_pkt[v].mode := DROP;
      else
        rx_pkt[v].mode := STORE;
      endif;
    else
      assert rx_pkt[v].open "body flit outside a packet";
    endif;

    -- Bad head and flits past the head length are dropped with credit
    if rx_pkt[v].mode = DROP then
      rx_return(v, f.shared);
    else
      rx_store(v, f.shared);
      rx_pkt[v].got := rx_pkt[v].got + 1;
      if !f.tail & rx_pkt[v].got = rx_pkt[v].len then
        rx_pkt[v].mode := DROP;
      endif;
    endif;

    if f.tail then
      clear_rx_pkt(v);
    endif;
  endif;
end;

-- Flit leaves the input buffer, either pool first
ruleset v : vc_t; shared : boolean do
  rule "rx drain"
    rx_held[v][shared] > 0
  ==>
  begin
    rx_held[v][shared] := rx_held[v][shared] - 1;
    if rx_up then
      rx_return(v, shared);
    endif;
  end;
end;

-- Credit message, count = min(pending, COUNT_MAX)
ruleset v : vc_t do
  rule "rx credit reserve"
    rx_up & rx_pend[v] > 0 & cwire_n < WIRE_MSGS
  ==>
  begin
    cwire_n := cwire_n + 1;
    cwire[cwire_n].vc := v;
    cwire[cwire_n].shared := false;
    cwire[cwire_n].count := (rx_pend[v] < COUNT_MAX ? rx_pend[v] : COUNT_MAX);
    cwire[cwire_n].cong := rx_cong;
    rx_pend[v] := rx_pend[v] - cwire[cwire_n].count;
    rx_cong_tx := rx_cong;
  end;
end;

rule "rx credit shared"
  rx_up & rx_pend_sh > 0 & cwire_n < WIRE_MSGS
==>
begin
  cwire_n := cwire_n + 1;
  cwire[cwire_n].shared := true;
  cwire[cwire_n].count := (rx_pend_sh < COUNT_MAX ? rx_pend_sh : COUNT_MAX);
  cwire[cwire_n].cong := rx_cong;
  rx_pend_sh := rx_pend_sh - cwire[cwire_n].count;
  rx_cong_tx := rx_cong;
end;

-- Count-0 message when the field changed and no credit is due
rule "rx congestion only"
  rx_up & rx_cong != rx_cong_tx & cwire_n < WIRE_MSGS & nothing_pending()
==>
begin
  cwire_n := cwire_n + 1;
  cwire[cwire_n].count := 0;
  cwire[cwire_n].cong := rx_cong;
  rx_cong_tx := rx_cong;
end;

rule "rx congestion change"
  !quiet
==>
begin
  rx_cong := 1 - rx_cong;
end;

-- ----------------------------------------------------------------------------
-- Link layer and resets
-- ----------------------------------------------------------------------------

-- A held link_reset brings the link down even when quiet
rule "link down"
  link_up & (!quiet | tx_rst | rx_rst)
==>
begin
  link_up := false;
  flush_wires();
  tx_up := false;
  tx_rst := false;
  clear_tx();
  rx_up := false;
  rx_rst := false;
  rx_down();
end;

-- Receiver advertises its free space, sender counters start at zero
rule "link up"
  !link_up & !tx_rst & !rx_rst
==>
begin
  link_up := true;
  tx_up := true;
  rx_up := true;
  rx_pend_sh := SHARED - occ_shared();
  for v : vc_t do
    rx_pend[v] := RESERVE - rx_held[v][false];
  endfor;
  rx_cong_tx := 0;
end;

-- Core reset of switch A, link_reset held until link_up is seen low
rule "tx core reset"
  !quiet
==>
begin
  tx_up := false;
  tx_rst := link_up;
  clear_tx();
end;

-- Core reset of switch B, buffer content lost
rule "rx core reset"
  !quiet
==>
begin
  rx_up := false;
  rx_rst := link_up;
  rx_clear_buffer();
  rx_down();
  rx_cong_tx := 0;
end;

-- No further link drops, core resets, new packets or congestion changes
rule "quiet"
  !quiet
==>
begin
  quiet := true;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "credit conservation, shared pool"
  (link_up & tx_up & rx_up) ->
  forall w : vc_t do pool_total(true, w) = SHARED endforall;

invariant "credit conservation, reserve pools"
  (link_up & tx_up & rx_up) ->
  forall w : vc_t do pool_total(false, w) = RESERVE endforall;

invariant "occupancy within allocation"
  occ_shared() <= SHARED;

invariant "sender idle while down"
  !tx_up -> (tx_idle() & tx_shr = 0 & forall v : vc_t do tx_res[v] = 0 endforall);

invariant "nothing pending while down"
  !rx_up -> nothing_pending();

invariant "reset held only while link up"
  (tx_rst | rx_rst) -> link_up;

liveness "traffic drains, credits return, congestion seen"
  link_up & tx_up & rx_up & wire_n = 0 & cwire_n = 0 & tx_idle() & rx_idle()
  & credits_home() & tx_cong = rx_cong;

-- ----------------------------------------------------------------------------
-- Coverage
-- ----------------------------------------------------------------------------
cover "both VCs open at the sender"
  forall v : vc_t do tx_pkt[v].active endforall;

cover "packet charged to the shared pool"
  exists v : vc_t do tx_pkt[v].active & tx_pkt[v].shared endexists;

cover "flits past the head length dropped"
  exists v : vc_t do rx_pkt[v].open & rx_pkt[v].mode = DROP & rx_pkt[v].len = 1 endexists;

cover "bad head dropped"
  exists v : vc_t do rx_pkt[v].open & rx_pkt[v].mode = DROP & rx_pkt[v].len = 2 endexists;

cover "short tail on the wire"
  exists i : 1..WIRE_FLITS do
    i <= wire_n & wire[i].head & wire[i].tail & wire[i].len = 2
  endexists;

cover "count-0 message on the wire"
  cwire_n > 0 & cwire[1].count = 0;

cover "link up with flits still buffered"
  link_up & rx_up & exists v : vc_t do rx_held[v][false] > 0 endexists;

cover "flit reaches a receiver held in reset"
  rx_rst & wire_n > 0;

cover "credit reaches a sender held in reset"
  tx_rst & cwire_n > 0;
