-- ============================================================================
-- sched.m : two-stage scheduler pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and abstract spacings
-- ----------------------------------------------------------------------------
const
  NUM_BANKS : 2;
  NUM_ROWS  : 2;
  NUM_ENTRY : 2;
  MAX_STALE : 2;
  AGE_LIMIT : 16;
  MAINT_GAP : 4;

  -- Maintenance PRE targets bank 0 only, to keep the run under five minutes
  MAINT_BANKS : 1;

  T_RCD : 2;
  T_RAS : 3;
  T_RP  : 2;
  T_RTP : 2;
  T_CCD : 2;
  T_MAX : 3;

  -- Design choices under test. Clearing one of them reproduces its failure.
  INVAL_ON_MAINT : true;
  SLOT_BYPASS    : true;
  PAIR_CORRECT   : true;

type
  bank_t  : 0..NUM_BANKS-1;
  row_t   : 0..NUM_ROWS-1;
  entry_t : 0..NUM_ENTRY-1;
  age_t   : 0..AGE_LIMIT;
  cnt_t   : 0..T_MAX;
  stale_t : 0..MAX_STALE;
  arrive_t : 0..NUM_BANKS*NUM_ROWS;
  maint_t : 0..MAINT_BANKS;
  gap_t   : 0..MAINT_GAP;
  op_t    : enum { OP_ACT, OP_PRE, OP_COL, OP_MPRE };

  entry_rec : record
    valid : boolean;
    bank  : bank_t;
    row   : row_t;
    rank  : entry_t;
  end;

  head_rec : record
    valid : boolean;
    entry : entry_t;
    op    : op_t;
    row   : row_t;
  end;

  cmd_rec : record
    valid : boolean;
    op    : op_t;
    bank  : bank_t;
    row   : row_t;
    entry : entry_t;
  end;

  bank_rec : record
    open : boolean;
    row  : row_t;
  end;

  vmask_t : array [entry_t] of boolean;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  queue    : array [entry_t] of entry_rec;
  qhist    : array [stale_t] of vmask_t;
  bstate   : array [bank_t] of bank_rec;
  head     : array [bank_t] of head_rec;
  slot     : cmd_rec;
  mreq_on  : boolean;
  mreq_bank : bank_t;
  mreq_gap  : gap_t;
  oldest_wait : age_t;
  cnt_act  : array [bank_t] of cnt_t;
  cnt_col  : array [bank_t] of cnt_t;
  cnt_pre  : array [bank_t] of cnt_t;
  cnt_ccd  : cnt_t;
  since_act : array [bank_t] of cnt_t;
  since_pre : array [bank_t] of cnt_t;
  since_col : array [bank_t] of cnt_t;
  since_any_col : cnt_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function max_cnt(a : cnt_t; b : cnt_t) : cnt_t;
begin
  if a > b then return a; else return b; endif;
end;

function dec(a : cnt_t) : cnt_t;
begin
  if a > 0 then return a - 1; else return 0; endif;
end;

function inc(a : cnt_t) : cnt_t;
begin
  if a < T_MAX then return a + 1; else return T_MAX; endif;
end;

function is_pre(op : op_t) : boolean;
begin
  return op = OP_PRE | op = OP_MPRE;
end;

-- Spacing from the slot command to a command in the next cycle
function pair_spacing(prev : op_t; same : boolean; next : op_t) : cnt_t;
begin
  if same & prev = OP_ACT & next = OP_COL then return T_RCD; endif;
  if same & prev = OP_ACT & is_pre(next) then return T_RAS; endif;
  if same & is_pre(prev) & next = OP_ACT then return T_RP; endif;
  if same & prev = OP_COL & is_pre(next) then return T_RTP; endif;
  if prev = OP_COL & next = OP_COL then return T_CCD; endif;
  return 1;
end;

-- Legal in the slot register next cycle, from counters and the slot command
function legal(op : op_t; b : bank_t) : boolean;
var ok : boolean;
begin
  switch op
    case OP_ACT: ok := cnt_act[b] <= 1;
    case OP_COL: ok := cnt_col[b] <= 1 & cnt_ccd <= 1;
    else ok := cnt_pre[b] <= 1;
  endswitch;
  if PAIR_CORRECT & slot.valid then
    ok := ok & pair_spacing(slot.op, slot.bank = b, op) <= 1;
  endif;
  return ok;
end;

function is_older(e : entry_t; f : entry_t) : boolean;
begin
  return queue[e].rank < queue[f].rank;
end;

-- ----------------------------------------------------------------------------
-- One clock edge
-- ----------------------------------------------------------------------------
ruleset arrive : arrive_t; maint : maint_t; stale : stale_t do
  rule "cycle"
    true
  ==>
  var pick : cmd_rec;
  var picked : boolean;
  var best : bank_t;
  var view_open : array [bank_t] of bank_rec;
  var choice : entry_t;
  var chosen : boolean;
  var b2 : bank_t;
  var free : entry_t;
  var has_free : boolean;
  begin
    -- S2 pick: maintenance first, then column commands, then ACT and PRE
    picked := false;
    undefine pick;
    pick.valid := false;
    if mreq_on & legal(OP_MPRE, mreq_bank) then
      picked := true;
      pick.valid := true;
      pick.op := OP_MPRE;
      pick.bank := mreq_bank;
    endif;
    for b : bank_t do
      if !picked & head[b].valid & head[b].op = OP_COL & legal(OP_COL, b) then
        if !pick.valid | is_older(head[b].entry, pick.entry) then
          pick.valid := true;
          pick.op := OP_COL;
          pick.bank := b;
          pick.row := head[b].row;
          pick.entry := head[b].entry;
        endif;
      endif;
    endfor;
    if pick.valid then picked := true; endif;
    for b : bank_t do
      if !picked & head[b].valid & head[b].op != OP_COL & legal(head[b].op, b) then
        if !pick.valid | is_older(head[b].entry, pick.entry) then
          pick.valid := true;
          pick.op := head[b].op;
          pick.bank := b;
          pick.row := head[b].row;
          pick.entry := head[b].entry;
        endif;
      endif;
    endfor;

    -- Slot register checks against the true bank state and spacing history
    if slot.valid then
      switch slot.op
        case OP_COL:
          if !queue[slot.entry].valid | queue[slot.entry].bank != slot.bank |
             queue[slot.entry].row != slot.row then
            error "column command for an entry already served";
          endif;
          if !bstate[slot.bank].open | bstate[slot.bank].row != slot.row then
            error "column command to a closed bank or another row";
          endif;
          if since_act[slot.bank] < T_RCD then error "ACT to column spacing broken"; endif;
          if since_any_col < T_CCD then error "column to column spacing broken"; endif;
        case OP_ACT:
          if bstate[slot.bank].open then error "ACT to an open bank"; endif;
          if since_pre[slot.bank] < T_RP then error "PRE to ACT spacing broken"; endif;
        else
          if bstate[slot.bank].open & since_act[slot.bank] < T_RAS then
            error "ACT to PRE spacing broken";
          endif;
          if since_col[slot.bank] < T_RTP then error "column to PRE spacing broken"; endif;
      endswitch;
    endif;

    -- Fresh bank view for S1: the table with the slot command applied
    for b : bank_t do
      view_open[b] := bstate[b];
      if SLOT_BYPASS & slot.valid & slot.bank = b then
        if slot.op = OP_ACT then
          view_open[b].open := true;
          view_open[b].row := slot.row;
        elsif is_pre(slot.op) then
          view_open[b].open := false;
          undefine view_open[b].row;
        endif;
      endif;
    endfor;

    -- S1 refill of heads that were empty at the start of the cycle
    for b : bank_t do
      if !head[b].valid then
        chosen := false;
        for e : entry_t do
          if qhist[stale][e] & queue[e].valid & queue[e].bank = b &
             !(SLOT_BYPASS & slot.valid & slot.op = OP_COL & slot.entry = e) then
            if !chosen | is_older(e, choice) then
              choice := e;
              chosen := true;
            endif;
          endif;
        endfor;
        if chosen then
          head[b].valid := true;
          head[b].entry := choice;
          head[b].row := queue[choice].row;
          if !view_open[b].open then
            head[b].op := OP_ACT;
          elsif view_open[b].row = queue[choice].row then
            head[b].op := OP_COL;
          else
            head[b].op := OP_PRE;
          endif;
        endif;
      endif;
    endfor;

    -- Invalidate the head of the bank just picked
    if pick.valid then
      if pick.op != OP_MPRE | INVAL_ON_MAINT then
        head[pick.bank].valid := false;
        undefine head[pick.bank].entry;
        undefine head[pick.bank].op;
        undefine head[pick.bank].row;
      endif;
      if pick.op = OP_MPRE then
        mreq_on := false;
        undefine mreq_bank;
        mreq_gap := MAINT_GAP;
      endif;
    endif;

    -- Updates from the slot register
    for b : bank_t do
      cnt_act[b] := dec(cnt_act[b]);
      cnt_col[b] := dec(cnt_col[b]);
      cnt_pre[b] := dec(cnt_pre[b]);
      since_act[b] := inc(since_act[b]);
      since_pre[b] := inc(since_pre[b]);
      since_col[b] := inc(since_col[b]);
    endfor;
    cnt_ccd := dec(cnt_ccd);
    since_any_col := inc(since_any_col);
    if slot.valid then
      b2 := slot.bank;
      switch slot.op
        case OP_ACT:
          bstate[b2].open := true;
          bstate[b2].row := slot.row;
          cnt_col[b2] := max_cnt(cnt_col[b2], T_RCD - 1);
          cnt_pre[b2] := max_cnt(cnt_pre[b2], T_RAS - 1);
          since_act[b2] := 1;
        case OP_COL:
          if queue[slot.entry].rank = 0 then
            oldest_wait := 0;
          endif;
          for e : entry_t do
            if queue[e].valid & queue[e].rank > queue[slot.entry].rank then
              queue[e].rank := queue[e].rank - 1;
            endif;
          endfor;
          queue[slot.entry].valid := false;
          undefine queue[slot.entry].bank;
          undefine queue[slot.entry].row;
          undefine queue[slot.entry].rank;
          cnt_pre[b2] := max_cnt(cnt_pre[b2], T_RTP - 1);
          cnt_ccd := max_cnt(cnt_ccd, T_CCD - 1);
          since_col[b2] := 1;
          since_any_col := 1;
        else
          bstate[b2].open := false;
          undefine bstate[b2].row;
          cnt_act[b2] := max_cnt(cnt_act[b2], T_RP - 1);
          since_pre[b2] := 1;
      endswitch;
    endif;
    slot := pick;

    -- Wait of the oldest entry and the starvation bound
    if exists e : entry_t do queue[e].valid endexists then
      if oldest_wait = AGE_LIMIT then error "oldest entry not served within the age limit"; endif;
      oldest_wait := oldest_wait + 1;
    endif;

    -- Arrivals and maintenance requests
    if arrive > 0 then
      has_free := false;
      for e : entry_t do
        if !queue[e].valid & !has_free then
          free := e;
          has_free := true;
        endif;
      endfor;
      if has_free then
        queue[free].rank := 0;
        for e : entry_t do
          if queue[e].valid then
            queue[free].rank := queue[free].rank + 1;
          endif;
        endfor;
        queue[free].valid := true;
        queue[free].bank := (arrive - 1) / NUM_ROWS;
        queue[free].row := (arrive - 1) % NUM_ROWS;
      endif;
    endif;
    if maint > 0 & !mreq_on & mreq_gap = 0 & !picked then
      mreq_on := true;
      mreq_bank := maint - 1;
    elsif mreq_gap > 0 & !(pick.valid & pick.op = OP_MPRE) then
      mreq_gap := mreq_gap - 1;
    endif;

    -- Valid-bit history for stale S1 views
    for d : stale_t do
      if d < MAX_STALE then
        qhist[MAX_STALE - d] := qhist[MAX_STALE - d - 1];
      endif;
    endfor;
    for e : entry_t do
      qhist[0][e] := queue[e].valid;
    endfor;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "one head per entry"
  forall b : bank_t do forall c : bank_t do
    (b != c & head[b].valid & head[c].valid) -> head[b].entry != head[c].entry
  endforall endforall;

liveness "queue drains"
  forall e : entry_t do !queue[e].valid endforall;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for e : entry_t do
    queue[e].valid := false;
    undefine queue[e].bank;
    undefine queue[e].row;
    undefine queue[e].rank;
    for d : stale_t do
      qhist[d][e] := false;
    endfor;
  endfor;
  for b : bank_t do
    bstate[b].open := false;
    undefine bstate[b].row;
    head[b].valid := false;
    undefine head[b].entry;
    undefine head[b].op;
    undefine head[b].row;
    cnt_act[b] := 0;
    cnt_col[b] := 0;
    cnt_pre[b] := 0;
    since_act[b] := T_MAX;
    since_pre[b] := T_MAX;
    since_col[b] := T_MAX;
  endfor;
  cnt_ccd := 0;
  since_any_col := T_MAX;
  undefine slot;
  slot.valid := false;
  mreq_on := false;
  undefine mreq_bank;
  mreq_gap := 0;
  oldest_wait := 0;
end;
