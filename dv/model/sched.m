-- ============================================================================
-- sched.m : two-stage scheduler pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and abstract spacings
-- ----------------------------------------------------------------------------
const
  NUM_BANKS  : 2;
  NUM_ROWS   : 2;
  BANK1_ROWS : 1;
  NUM_ENTRY  : 2;
  MAX_STALE  : 2;
  AGE_LIMIT  : 24;
  MAINT_GAP  : 4;
  MAINT_WAIT : 6;

  -- Refresh PRE targets bank 0 only, and bank 1 has one row, to keep the
  -- run within a few minutes
  MAINT_BANKS : 1;

  T_RCD   : 2;
  T_RAS   : 3;
  T_RP    : 2;
  T_RTP   : 2;
  T_CCD_S : 2;
  T_CCD_L : 3;
  T_MAX   : 3;

  -- Design choices under test. Clearing one of them reproduces its failure.
  INVAL_ON_MAINT : true;
  SLOT_BYPASS    : true;
  PAIR_CORRECT   : true;

type
  bank_t   : 0..NUM_BANKS-1;
  row_t    : 0..NUM_ROWS-1;
  entry_t  : 0..NUM_ENTRY-1;
  age_t    : 0..AGE_LIMIT;
  cnt_t    : 0..T_MAX;
  stale_t  : 0..MAX_STALE;
  arrive_t : 0..NUM_ROWS+BANK1_ROWS;
  gap_t    : 0..MAINT_GAP;
  wait_t   : 0..MAINT_WAIT;
  class_t  : 0..7;
  op_t     : enum { OP_ACT, OP_PRE, OP_COL, OP_MPRE, OP_MPREA };

  -- Requests: none, then refresh PRE per bank, power PREA and power PREA
  -- dropped in its slot cycle, each plain or at its deadline
  mreq_in_t : 0..2*(MAINT_BANKS+2);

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
    drop  : boolean;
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
  bank16    : boolean;
  queue     : array [entry_t] of entry_rec;
  qhist     : array [stale_t] of vmask_t;
  bstate    : array [bank_t] of bank_rec;
  dev       : array [bank_t] of bank_rec;
  head      : array [bank_t] of head_rec;
  slot      : cmd_rec;
  last_col  : bank_t;
  mreq_on   : boolean;
  mreq_op   : op_t;
  mreq_bank : bank_t;
  mreq_force : boolean;
  mreq_drop : boolean;
  mreq_gap  : gap_t;
  mreq_wait : wait_t;
  oldest_wait : age_t;
  cnt_act   : array [bank_t] of cnt_t;
  cnt_col   : array [bank_t] of cnt_t;
  cnt_pre   : array [bank_t] of cnt_t;
  cnt_ccd   : cnt_t;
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
  return op = OP_PRE | op = OP_MPRE | op = OP_MPREA;
end;

function is_maint(op : op_t) : boolean;
begin
  return op = OP_MPRE | op = OP_MPREA;
end;

-- Each bank is its own bank group, so tCCD_L applies within one bank
function ccd(same : boolean) : cnt_t;
begin
  if same & !bank16 then return T_CCD_L; else return T_CCD_S; endif;
end;

-- A command reaches bank b (PREA reaches every bank)
function targets(c : cmd_rec; b : bank_t) : boolean;
begin
  return c.valid & (c.op = OP_MPREA | c.bank = b);
end;

-- Spacing from the slot command to a command in the next cycle
function pair_spacing(prev : op_t; same : boolean; next : op_t) : cnt_t;
begin
  if same & prev = OP_ACT & next = OP_COL then return T_RCD; endif;
  if same & prev = OP_ACT & is_pre(next) then return T_RAS; endif;
  if same & is_pre(prev) & next = OP_ACT then return T_RP; endif;
  if same & prev = OP_COL & is_pre(next) then return T_RTP; endif;
  if prev = OP_COL & next = OP_COL then return ccd(same); endif;
  return 1;
end;

-- Legal in the slot register next cycle for bank b
function legal_bank(op : op_t; b : bank_t) : boolean;
var ok : boolean;
begin
  switch op
    case OP_ACT: ok := cnt_act[b] <= 1;
    case OP_COL: ok := cnt_col[b] <= 1 & cnt_ccd <= 1;
    else ok := cnt_pre[b] <= 1;
  endswitch;
  if PAIR_CORRECT & slot.valid then
    ok := ok & pair_spacing(slot.op, targets(slot, b), op) <= 1;
  endif;
  return ok;
end;

function legal(op : op_t; b : bank_t) : boolean;
begin
  if op = OP_MPREA then
    return forall c : bank_t do legal_bank(op, c) endforall;
  endif;
  return legal_bank(op, b);
end;

function is_older(e : entry_t; f : entry_t) : boolean;
begin
  return queue[e].rank < queue[f].rank;
end;

-- Bank table with the slot command applied
function view(b : bank_t) : bank_rec;
var v : bank_rec;
begin
  v := bstate[b];
  if SLOT_BYPASS & targets(slot, b) then
    if slot.op = OP_ACT then
      v.open := true;
      v.row := slot.row;
    elsif is_pre(slot.op) then
      v.open := false;
      undefine v.row;
    endif;
  endif;
  return v;
end;

-- Entries the first stage can see, without the one whose column command is
-- in the slot register
function visible(e : entry_t; stale : stale_t) : boolean;
begin
  return qhist[stale][e] & queue[e].valid &
         !(SLOT_BYPASS & slot.valid & slot.op = OP_COL & slot.entry = e);
end;

function row_hit_queued(b : bank_t; stale : stale_t) : boolean;
var v : bank_rec;
begin
  v := view(b);
  return v.open & exists e : entry_t do
    visible(e, stale) & queue[e].bank = b & queue[e].row = v.row
  endexists;
end;

-- ----------------------------------------------------------------------------
-- Ready candidates and their order
-- ----------------------------------------------------------------------------
-- Candidates are the two heads and the maintenance request. Classes follow the scheduler policy with one direction, no urgent reads and
-- no starved entries: 1 maintenance at its deadline, 4 column commands,
-- 5 maintenance before its deadline, 6 ACT and PRE. Each bank is its own
-- bank group, so the group part of class 6 is always the first.

function head_ready(b : bank_t) : boolean;
var ok : boolean;
begin
  if !head[b].valid then return false; endif;
  ok := legal(head[b].op, b);
  if mreq_on & mreq_force & (mreq_op = OP_MPREA | mreq_bank = b) &
     (head[b].op = OP_COL | head[b].op = OP_ACT) then
    ok := false;
  endif;
  return ok;
end;

function maint_ready(stale : stale_t) : boolean;
var ok : boolean;
var v : bank_rec;
begin
  if !mreq_on then return false; endif;
  ok := legal(mreq_op, mreq_bank);
  if mreq_op = OP_MPRE then
    v := view(mreq_bank);
    ok := ok & v.open;
  endif;
  if !mreq_force then
    if mreq_op = OP_MPRE then
      ok := ok & !row_hit_queued(mreq_bank, stale);
    else
      ok := ok & forall b : bank_t do !row_hit_queued(b, stale) endforall;
    endif;
  endif;
  return ok;
end;

function head_class(b : bank_t) : class_t;
begin
  if head[b].op = OP_COL then return 4; else return 6; endif;
end;

-- Bank-group part inside the class: 0 goes first
function head_part(b : bank_t) : class_t;
var last : bank_t;
var have_last : boolean;
begin
  if bank16 | head[b].op != OP_COL then return 0; endif;
  if slot.valid & slot.op = OP_COL then
    last := slot.bank;
    have_last := true;
  else
    have_last := !isundefined(last_col);
    if have_last then last := last_col; endif;
  endif;
  if have_last & last = b then return 1; endif;
  return 0;
end;

-- Head b goes before head c
function head_before(b : bank_t; c : bank_t) : boolean;
begin
  if head_class(b) != head_class(c) then return head_class(b) < head_class(c); endif;
  if head_part(b) != head_part(c) then return head_part(b) < head_part(c); endif;
  return is_older(head[b].entry, head[c].entry);
end;

-- The pending maintenance request as a command
function mreq_cmd() : cmd_rec;
var c : cmd_rec;
begin
  undefine c;
  c.valid := mreq_on;
  if mreq_on then
    c.op := mreq_op;
    c.bank := mreq_bank;
  endif;
  return c;
end;

function maint_class() : class_t;
begin
  if mreq_force then return 1; else return 5; endif;
end;

-- Order of a ready head for the pick check, written apart from the pick
function check_key(b : bank_t) : 0..15;
var key : 0..15;
begin
  if head[b].op = OP_COL then key := 8; else key := 12; endif;
  if !bank16 & head[b].op = OP_COL then
    if slot.valid & slot.op = OP_COL then
      if slot.bank = b then key := key + 1; endif;
    elsif !isundefined(last_col) then
      if last_col = b then key := key + 1; endif;
    endif;
  endif;
  return key;
end;

-- ----------------------------------------------------------------------------
-- One clock edge
-- ----------------------------------------------------------------------------
ruleset arrive : arrive_t; mreq_in : mreq_in_t; stale : stale_t do
  rule "cycle"
    true
  ==>
  var pick : cmd_rec;
  var table : array [bank_t] of bank_rec;
  var choice : entry_t;
  var chosen : boolean;
  var b2 : bank_t;
  var free : entry_t;
  var has_free : boolean;
  var m_ready : boolean;
  var h_ready : array [bank_t] of boolean;
  var best : bank_t;
  var have_best : boolean;
  var v : bank_rec;
  var want : boolean;
  var m_key : 0..15;
  var dropped : boolean;
  var kind : 0..MAINT_BANKS+1;
  begin
    -- Power-state entry drop clears a power PREA in the slot register
    dropped := slot.valid & slot.op = OP_MPREA & slot.drop;
    if dropped then
      slot.valid := false;
    endif;

    -- S2 ready terms
    m_ready := maint_ready(stale);
    for b : bank_t do
      h_ready[b] := head_ready(b);
    endfor;

    -- S2 pick: best head, then maintenance by class
    have_best := false;
    for b : bank_t do
      if h_ready[b] & (!have_best | head_before(b, best)) then
        best := b;
        have_best := true;
      endif;
    endfor;

    undefine pick;
    pick.valid := false;
    pick.drop := false;
    if m_ready & (!have_best | maint_class() < head_class(best)) then
      pick.valid := true;
      pick.op := mreq_op;
      if mreq_op = OP_MPREA then pick.bank := 0; else pick.bank := mreq_bank; endif;
      pick.drop := mreq_drop;
    elsif have_best then
      pick.valid := true;
      pick.op := head[best].op;
      pick.bank := best;
      pick.row := head[best].row;
      pick.entry := head[best].entry;
      pick.drop := false;
    endif;

    -- Pick order check against every ready candidate
    if m_ready then
      if mreq_force then m_key := 2; else m_key := 10; endif;
    endif;
    if pick.valid & !is_maint(pick.op) then
      if m_ready & m_key < check_key(pick.bank) then
        error "head picked over maintenance that goes before it";
      endif;
      for b : bank_t do
        if h_ready[b] & b != pick.bank &
           (check_key(b) < check_key(pick.bank) |
            check_key(b) = check_key(pick.bank) & queue[head[b].entry].rank < queue[pick.entry].rank) then
          error "head picked over a head that goes before it";
        endif;
      endfor;
      if mreq_on & mreq_force & targets(mreq_cmd(), pick.bank) & pick.op != OP_PRE then
        error "column command or ACT to a bank masked by maintenance at its deadline";
      endif;
    elsif pick.valid then
      for b : bank_t do
        if h_ready[b] & check_key(b) < m_key then
          error "maintenance picked over a head that goes before it";
        endif;
      endfor;
      if !mreq_force &
         exists b : bank_t do targets(pick, b) & row_hit_queued(b, stale) endexists then
        error "maintenance PRE before its deadline closes a row with a queued hit";
      endif;
    elsif m_ready | exists b : bank_t do h_ready[b] endexists then
      error "idle cycle with a ready candidate";
    endif;

    -- Slot register checks against the true bank state and spacing history
    if slot.valid then
      switch slot.op
        case OP_COL:
          if !queue[slot.entry].valid | queue[slot.entry].bank != slot.bank |
             queue[slot.entry].row != slot.row then
            error "column command for an entry already served";
          endif;
          if !dev[slot.bank].open | dev[slot.bank].row != slot.row then
            error "column command to a closed bank or another row";
          endif;
          if since_act[slot.bank] < T_RCD then error "ACT to column spacing broken"; endif;
          if since_any_col < T_CCD_S then error "column to column spacing broken"; endif;
          if !bank16 & since_col[slot.bank] < T_CCD_L then
            error "column to column spacing in one bank group broken";
          endif;
        case OP_ACT:
          if dev[slot.bank].open then error "ACT to an open bank"; endif;
          if since_pre[slot.bank] < T_RP then error "PRE to ACT spacing broken"; endif;
        else
          for b : bank_t do
            if targets(slot, b) then
              if dev[b].open & since_act[b] < T_RAS then
                error "ACT to PRE spacing broken";
              endif;
              if since_col[b] < T_RTP then error "column to PRE spacing broken"; endif;
            endif;
          endfor;
          if slot.op = OP_MPRE & !dev[slot.bank].open then
            error "maintenance PRE to a closed bank";
          endif;
      endswitch;
    endif;

    -- Device bank state from the command on the PHY port
    if slot.valid then
      for b : bank_t do
        if targets(slot, b) & slot.op = OP_ACT then
          dev[b].open := true;
          dev[b].row := slot.row;
        elsif targets(slot, b) & is_pre(slot.op) then
          dev[b].open := false;
          undefine dev[b].row;
        endif;
      endfor;
    endif;

    -- S1 refill of heads that were empty at the start of the cycle
    for b : bank_t do
      if !head[b].valid then
        v := view(b);
        chosen := false;
        for e : entry_t do
          if visible(e, stale) & queue[e].bank = b then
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
          if !v.open then
            head[b].op := OP_ACT;
          elsif v.row = queue[choice].row then
            head[b].op := OP_COL;
          else
            head[b].op := OP_PRE;
          endif;
        endif;
      endif;
    endfor;

    -- Invalidate the heads that the pick serves or closes
    if pick.valid then
      for b : bank_t do
        if targets(pick, b) & (!is_maint(pick.op) | INVAL_ON_MAINT) then
          head[b].valid := false;
          undefine head[b].entry;
          undefine head[b].op;
          undefine head[b].row;
        endif;
      endfor;
      if is_maint(pick.op) then
        mreq_on := false;
        undefine mreq_op;
        undefine mreq_bank;
        mreq_force := false;
        mreq_drop := false;
        mreq_wait := 0;
        mreq_gap := MAINT_GAP;
      endif;
    endif;

    -- Updates from the slot register
    for b : bank_t do
      table[b] := bstate[b];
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
          cnt_col[b2] := max_cnt(cnt_col[b2], ccd(true) - 1);
          cnt_ccd := max_cnt(cnt_ccd, T_CCD_S - 1);
          since_col[b2] := 1;
          since_any_col := 1;
          if !bank16 then last_col := b2; endif;
        else
          for b : bank_t do
            if targets(slot, b) then
              bstate[b].open := false;
              undefine bstate[b].row;
              cnt_act[b] := max_cnt(cnt_act[b], T_RP - 1);
              since_pre[b] := 1;
            endif;
          endfor;
      endswitch;
    endif;
    slot := pick;

    -- Wait of the oldest entry and the starvation bound
    if exists e : entry_t do queue[e].valid endexists then
      if oldest_wait = AGE_LIMIT then error "oldest entry not served within the age limit"; endif;
      oldest_wait := oldest_wait + 1;
    endif;

    -- Arrivals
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
        if arrive > NUM_ROWS then
          queue[free].bank := 1;
          queue[free].row := arrive - NUM_ROWS - 1;
        else
          queue[free].bank := 0;
          queue[free].row := arrive - 1;
        endif;
      endif;
    endif;

    -- Maintenance requests, built from the table of this cycle before the
    -- slot update. A refresh PRE whose bank is closed is withdrawn.
    if mreq_on & mreq_op = OP_MPRE & !table[mreq_bank].open then
      mreq_on := false;
      undefine mreq_op;
      undefine mreq_bank;
      mreq_force := false;
      mreq_drop := false;
      mreq_wait := 0;
    endif;
    if mreq_on & mreq_force then
      if mreq_wait = MAINT_WAIT then error "maintenance at its deadline not granted in time"; endif;
      mreq_wait := mreq_wait + 1;
    endif;
    if mreq_in > 0 & mreq_on & mreq_in % 2 = 0 then
      mreq_force := true;
    elsif mreq_in > 0 & !mreq_on & mreq_gap = 0 then
      kind := (mreq_in - 1) / 2;
      b2 := kind % NUM_BANKS;
      want := kind >= MAINT_BANKS | table[b2].open;
      if want then
        mreq_on := true;
        mreq_force := mreq_in % 2 = 0;
        mreq_wait := 0;
        if kind >= MAINT_BANKS then
          mreq_op := OP_MPREA;
          mreq_bank := 0;
          mreq_drop := kind > MAINT_BANKS;
        else
          mreq_op := OP_MPRE;
          mreq_bank := b2;
          mreq_drop := false;
        endif;
      endif;
    elsif mreq_gap > 0 & !(pick.valid & is_maint(pick.op)) then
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


-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
ruleset organization : boolean do
  startstate "reset"
  begin
    bank16 := organization;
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
      dev[b].open := false;
      undefine dev[b].row;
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
    slot.drop := false;
    undefine last_col;
    mreq_on := false;
    undefine mreq_op;
    undefine mreq_bank;
    mreq_force := false;
    mreq_drop := false;
    mreq_gap := 0;
    mreq_wait := 0;
    oldest_wait := 0;
  end;
end;
