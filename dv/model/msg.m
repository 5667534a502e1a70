-- ============================================================================
-- msg.m : chunk ordering from port to device, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_PORTS  : 2;
  NUM_ADDRS  : 2;
  NUM_WRITES : 2;
  WR_SLOTS   : 1;
  TXQ_DEPTH  : 2;

  -- A search that meets the clear broadcast of the same cycle must not record
  -- the entry being cleared. Set to false to reproduce the lost wakeup.
  MASK_CLEAR : true;

type
  port_t  : 0..NUM_PORTS-1;
  addr_t  : 0..NUM_ADDRS-1;
  wslot_t : 0..WR_SLOTS-1;
  pool_t  : 0..NUM_PORTS*WR_SLOTS-1;
  wid_t   : 0..NUM_PORTS*NUM_WRITES-1;
  val_t   : 0..NUM_PORTS*NUM_WRITES;
  txq_t   : 0..TXQ_DEPTH-1;
  wcnt_t  : 0..NUM_WRITES;
  wset_t  : array [wid_t] of boolean;

  wslot_state_t : enum { WS_FREE, WS_OFFER, WS_POOL, WS_TXQ };
  rd_state_t    : enum { RS_IDLE, RS_OFFER, RS_WAIT, RS_TXQ, RS_DATA, RS_DONE };

  wslot_rec : record
    state : wslot_state_t;
    addr  : addr_t;
    wid   : wid_t;
  end;

  rd_rec : record
    state    : rd_state_t;
    addr     : addr_t;
    must_see : wset_t;
    value    : val_t;
    has_dep  : boolean;
    dep      : pool_t;
  end;

  pool_rec : record
    pending  : boolean;
    youngest : boolean;
    has_dep  : boolean;
    dep      : pool_t;
    must_see : wset_t;
  end;

  txq_rec : record
    valid    : boolean;
    is_write : boolean;
    port     : port_t;
    slot     : wslot_t;
    addr     : addr_t;
    after    : array [txq_t] of boolean;
  end;

  clr_rec : record
    valid : boolean;
    index : pool_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  wr_left  : array [port_t] of wcnt_t;
  wslot    : array [port_t] of array [wslot_t] of wslot_rec;
  rd       : array [port_t] of rd_rec;
  pool     : array [pool_t] of pool_rec;
  clr      : clr_rec;
  txq      : array [txq_t] of txq_rec;
  mem      : array [addr_t] of val_t;
  resp     : wset_t;
  waddr    : array [wid_t] of addr_t;
  done     : wset_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function pool_index(p : port_t; s : wslot_t) : pool_t;
begin
  return p * WR_SLOTS + s;
end;

function pool_addr(i : pool_t) : addr_t;
begin
  return wslot[i / WR_SLOTS][i % WR_SLOTS].addr;
end;

function wid_of(p : port_t; n : wcnt_t) : wid_t;
begin
  return p * NUM_WRITES + (NUM_WRITES - n);
end;

-- Writes to one address that have been answered
procedure answered_to(a : addr_t; var need : wset_t);
begin
  for w : wid_t do
    need[w] := resp[w] & !isundefined(waddr[w]) & waddr[w] = a;
  endfor;
end;

function covered(need : wset_t) : boolean;
begin
  return forall w : wid_t do need[w] -> done[w] endforall;
end;

procedure clear_rec_idle(p : port_t; s : wslot_t);
begin
  wslot[p][s].state := WS_FREE;
  undefine wslot[p][s].addr;
  undefine wslot[p][s].wid;
end;

-- Youngest pending write to an address, with the entry under clear masked
function find_youngest(a : addr_t; masked : boolean) : pool_t;
begin
  for i : pool_t do
    if pool[i].pending & pool[i].youngest & pool_addr(i) = a &
       !(masked & i = clr.index) then
      return i;
    endif;
  endfor;
  error "no youngest entry";
end;

function has_youngest(a : addr_t; masked : boolean) : boolean;
begin
  return exists i : pool_t do
    pool[i].pending & pool[i].youngest & pool_addr(i) = a &
    !(masked & i = clr.index)
  endexists;
end;

-- Apply the registered clear broadcast to every recorded dependency
procedure apply_clear();
begin
  if !pool[clr.index].pending then
    error "clear of an entry that is not pending";
  endif;
  pool[clr.index].pending := false;
  pool[clr.index].youngest := false;
  for i : pool_t do
    if pool[i].has_dep & pool[i].dep = clr.index then
      pool[i].has_dep := false;
      undefine pool[i].dep;
    endif;
  endfor;
  for p : port_t do
    if rd[p].state = RS_WAIT & rd[p].has_dep & rd[p].dep = clr.index then
      rd[p].has_dep := false;
      undefine rd[p].dep;
    endif;
  endfor;
  clr.valid := false;
  undefine clr.index;
end;

-- Search and install one offered chunk. With same_cycle set, the clear
-- broadcast of the same cycle is applied to the entries already present.
procedure search_write(p : port_t; s : wslot_t; same_cycle : boolean);
var i : pool_t;
var a : addr_t;
var found : boolean;
var dep : pool_t;
var masked : boolean;
begin
  i := pool_index(p, s);
  a := wslot[p][s].addr;
  if wslot[p][s].state != WS_OFFER then error "write search of a slot not offered"; endif;
  if pool[i].pending then error "pool entry reused while pending"; endif;
  masked := same_cycle & MASK_CLEAR;
  found := has_youngest(a, masked);
  if found then
    dep := find_youngest(a, masked);
  endif;
  if same_cycle then
    apply_clear();
  endif;
  if found then
    pool[dep].youngest := false;
    pool[i].has_dep := true;
    pool[i].dep := dep;
  else
    pool[i].has_dep := false;
    undefine pool[i].dep;
  endif;
  pool[i].pending := true;
  pool[i].youngest := true;
  answered_to(a, pool[i].must_see);
  wslot[p][s].state := WS_POOL;
  resp[wslot[p][s].wid] := true;
end;

procedure search_read(p : port_t; same_cycle : boolean);
var a : addr_t;
var found : boolean;
var dep : pool_t;
var masked : boolean;
begin
  a := rd[p].addr;
  if rd[p].state != RS_OFFER then error "read search not offered"; endif;
  masked := same_cycle & MASK_CLEAR;
  found := has_youngest(a, masked);
  if found then
    dep := find_youngest(a, masked);
  endif;
  if same_cycle then
    apply_clear();
  endif;
  rd[p].state := RS_WAIT;
  answered_to(a, rd[p].must_see);
  rd[p].has_dep := found;
  if found then
    rd[p].dep := dep;
  endif;
end;

function txq_free_index() : txq_t;
begin
  for t : txq_t do
    if !txq[t].valid then return t; endif;
  endfor;
  error "queue full";
end;

procedure txq_insert(is_write : boolean; p : port_t; s : wslot_t; a : addr_t);
var t : txq_t;
begin
  t := txq_free_index();
  txq[t].valid := true;
  txq[t].is_write := is_write;
  txq[t].port := p;
  txq[t].slot := s;
  txq[t].addr := a;
  for u : txq_t do
    txq[t].after[u] := txq[u].valid & u != t & txq[u].addr = a &
                       (is_write | txq[u].is_write);
  endfor;
end;

procedure txq_retire(t : txq_t);
begin
  txq[t].valid := false;
  undefine txq[t].is_write;
  undefine txq[t].port;
  undefine txq[t].slot;
  undefine txq[t].addr;
  for u : txq_t do
    txq[u].after[t] := false;
    txq[t].after[u] := false;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Masters and front ends
-- ----------------------------------------------------------------------------
ruleset p : port_t; s : wslot_t; a : addr_t do
  rule "master write"
    wr_left[p] > 0 & wslot[p][s].state = WS_FREE
  ==>
  begin
    wslot[p][s].state := WS_OFFER;
    wslot[p][s].addr := a;
    wslot[p][s].wid := wid_of(p, wr_left[p]);
    waddr[wid_of(p, wr_left[p])] := a;
    wr_left[p] := wr_left[p] - 1;
  end;
end;

ruleset p : port_t; a : addr_t do
  rule "master read"
    rd[p].state = RS_IDLE
  ==>
  begin
    rd[p].state := RS_OFFER;
    rd[p].addr := a;
  end;
end;

-- ----------------------------------------------------------------------------
-- Hazard tracker
-- ----------------------------------------------------------------------------
ruleset p : port_t; s : wslot_t do
  rule "write search"
    wslot[p][s].state = WS_OFFER
  ==>
  begin
    search_write(p, s, false);
  end;

  rule "write search with clear"
    wslot[p][s].state = WS_OFFER & clr.valid
  ==>
  begin
    search_write(p, s, true);
  end;
end;

ruleset p : port_t do
  rule "read search"
    rd[p].state = RS_OFFER
  ==>
  begin
    search_read(p, false);
  end;

  rule "read search with clear"
    rd[p].state = RS_OFFER & clr.valid
  ==>
  begin
    search_read(p, true);
  end;
end;

rule "clear broadcast"
  clr.valid
==>
begin
  apply_clear();
end;

-- ----------------------------------------------------------------------------
-- Arbiter, any eligible head, only what the queue admits
-- ----------------------------------------------------------------------------
ruleset p : port_t; s : wslot_t do
  rule "grant write"
    wslot[p][s].state = WS_POOL & pool[pool_index(p, s)].pending &
    !pool[pool_index(p, s)].has_dep & !clr.valid &
    exists t : txq_t do !txq[t].valid endexists
  ==>
  begin
    txq_insert(true, p, s, wslot[p][s].addr);
    wslot[p][s].state := WS_TXQ;
    clr.valid := true;
    clr.index := pool_index(p, s);
  end;
end;

ruleset p : port_t do
  rule "grant read"
    rd[p].state = RS_WAIT & !rd[p].has_dep &
    exists t : txq_t do !txq[t].valid endexists
  ==>
  begin
    txq_insert(false, p, 0, rd[p].addr);
    rd[p].state := RS_TXQ;
  end;
end;

-- ----------------------------------------------------------------------------
-- Scheduler and device, any entry whose dependencies are clear
-- ----------------------------------------------------------------------------
ruleset t : txq_t do
  rule "issue"
    txq[t].valid & forall u : txq_t do !txq[t].after[u] endforall &
    !(txq[t].is_write & clr.valid)
  ==>
  var p : port_t;
  var s : wslot_t;
  var w : wid_t;
  begin
    p := txq[t].port;
    s := txq[t].slot;
    if txq[t].is_write then
      if wslot[p][s].state != WS_TXQ then error "write issue of a slot not queued"; endif;
      w := wslot[p][s].wid;
      if done[w] then error "write issued twice"; endif;
      if !covered(pool[pool_index(p, s)].must_see) then
        error "write passed a write that was answered before it entered";
      endif;
      mem[txq[t].addr] := w;
      done[w] := true;
      clear_rec_idle(p, s);
      undefine pool[pool_index(p, s)].must_see;
    else
      if rd[p].state != RS_TXQ then error "read issue not queued"; endif;
      if !covered(rd[p].must_see) then
        error "read missed a write answered before it was accepted";
      endif;
      rd[p].value := mem[txq[t].addr];
      rd[p].state := RS_DATA;
    endif;
    txq_retire(t);
  end;
end;

-- ----------------------------------------------------------------------------
-- Read return
-- ----------------------------------------------------------------------------
ruleset p : port_t do
  rule "read return"
    rd[p].state = RS_DATA
  ==>
  begin
    rd[p].state := RS_DONE;
    undefine rd[p].addr;
    undefine rd[p].must_see;
    undefine rd[p].value;
    undefine rd[p].has_dep;
  end;
end;

rule "all done"
  forall p : port_t do wr_left[p] = 0 & rd[p].state = RS_DONE endforall &
  forall p : port_t do forall s : wslot_t do wslot[p][s].state = WS_FREE endforall endforall
==>
begin
  clr := clr;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "one youngest pending write per address"
  forall i : pool_t do forall j : pool_t do
    (i != j & pool[i].pending & pool[j].pending & pool[i].youngest &
     pool[j].youngest) -> pool_addr(i) != pool_addr(j)
  endforall endforall;

invariant "dependency names a pending write"
  forall i : pool_t do
    (pool[i].pending & pool[i].has_dep) ->
      (pool[pool[i].dep].pending & pool[i].dep != i)
  endforall;

invariant "read dependency names a pending write"
  forall p : port_t do
    (rd[p].state = RS_WAIT & rd[p].has_dep) -> pool[rd[p].dep].pending
  endforall;

invariant "queue holds each write once"
  forall t : txq_t do forall u : txq_t do
    (t != u & txq[t].valid & txq[u].valid & txq[t].is_write & txq[u].is_write) ->
      !(txq[t].port = txq[u].port & txq[t].slot = txq[u].slot)
  endforall endforall;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for p : port_t do
    wr_left[p] := NUM_WRITES;
    for s : wslot_t do
      clear_rec_idle(p, s);
    endfor;
    rd[p].state := RS_IDLE;
    undefine rd[p].addr;
    undefine rd[p].must_see;
    undefine rd[p].value;
    undefine rd[p].has_dep;
    undefine rd[p].dep;
  endfor;
  for i : pool_t do
    pool[i].pending := false;
    pool[i].youngest := false;
    pool[i].has_dep := false;
    undefine pool[i].dep;
    undefine pool[i].must_see;
  endfor;
  clr.valid := false;
  undefine clr.index;
  for t : txq_t do
    txq[t].valid := false;
    undefine txq[t].is_write;
    undefine txq[t].port;
    undefine txq[t].slot;
    undefine txq[t].addr;
    for u : txq_t do
      txq[t].after[u] := false;
    endfor;
  endfor;
  for a : addr_t do
    mem[a] := NUM_PORTS * NUM_WRITES;
  endfor;
  for w : wid_t do
    resp[w] := false;
    done[w] := false;
    undefine waddr[w];
  endfor;
end;
