-- =============================================================================
-- pdc_pick.m : two-stage pick pipeline, one clock per step
-- =============================================================================

-- =============================================================================
-- Sizes and switches
-- =============================================================================

const
  BANKS:      2;      -- one bank in each of two bank groups
  ROWS:       2;
  RDEPTH:     2;      -- read-queue entries
  WDEPTH:     2;      -- write-queue entries
  REQUESTS:   3;      -- requests written into the queues in a run
  BURST_LIMIT: 1;     -- WRITEs before an expired read ends write mode

  -- Design switches. The shipped design sets all of them; model.mk clears
  -- one at a time to replay the counterexamples listed in doc/models.rst.
  KILL_STALE:       true;   -- stage 2 drops candidates made stale last clock
  HIT_FROM_COMMAND: true;   -- a new entry takes its row-hit bit from this clock's ACT or PRE
  DEP_MASK_ISSUING: true;   -- a settling read ignores the write whose WRITE issues now
  TURN_NEEDS_BANK:  true;   -- only entries free to use their bank steer the direction

type
  bank_t:  0..BANKS-1;
  row_t:   0..ROWS-1;
  rslot_t: 0..RDEPTH-1;
  wslot_t: 0..WDEPTH-1;
  id_t:    0..REQUESTS;     -- request number, 0 for none
  wref_t:  0..WDEPTH;       -- write slot + 1, 0 for none

  kind_t:  enum { K_NONE, K_READ, K_RT_READ, K_WRITE };
  cmd_t:   enum { C_ACT, C_PRE };

  entry_t: record
    valid:   boolean;
    id:      id_t;
    bank:    bank_t;
    row:     row_t;
    rt:      boolean;
    expired: boolean;
    hit:     boolean;
    fresh:   boolean;       -- written into the queue last clock
    settled: boolean;       -- read dependency compare done
    dep:     wref_t;        -- write the read waits for
    ghost_dep: id_t;        -- same, by request number, set at the queue write
  end;

  cas_cand_t: record
    valid: boolean;
    write: boolean;
    slot:  0..1;
    id:    id_t;
    bank:  bank_t;
    row:   row_t;
  end;

  row_cand_t: record
    valid: boolean;
    write: boolean;
    slot:  0..1;
    id:    id_t;
    bank:  bank_t;
    row:   row_t;
    cmd:   cmd_t;
  end;

var
  rq:          array [rslot_t] of entry_t;
  wq:          array [wslot_t] of entry_t;
  open:        array [bank_t] of boolean;
  open_row:    array [bank_t] of row_t;

  -- Stage-1 registers, one set per bank group
  cas_rd:      array [bank_t] of cas_cand_t;
  cas_wr:      array [bank_t] of cas_cand_t;
  row_cand:    array [bank_t] of row_cand_t;

  -- What stage 2 issued last clock
  prev_bank:   array [bank_t] of boolean;
  prev_id:     array [0..1] of id_t;
  last_cas_bank: bank_t;

  -- Bank reservations as seen last clock
  prev_holder: array [bank_t] of id_t;

  write_mode:  boolean;
  read_turn:   boolean;     -- an expired read has its turn after a write burst
  burst_count: 0..BURST_LIMIT;
  next_id:     id_t;
  done:        array [id_t] of boolean;
  tick:        boolean;     -- toggles once drained, so only a stuck pipeline stutters

-- =============================================================================
-- Entry views
-- =============================================================================

function entry(write: boolean; slot: 0..1): entry_t;
begin
  if write then return wq[slot]; else return rq[slot]; endif;
end;

function older(a: entry_t; b: entry_t): boolean;
begin
  return a.id < b.id;
end;

-- Reservation holder of a bank: the oldest real-time read of it, else the
-- oldest expired entry of it. 0 when the bank is free.
function holder(b: bank_t): id_t;
var best: id_t;
begin
  best := 0;
  for s: rslot_t do
    if rq[s].valid & rq[s].bank = b & rq[s].rt & (best = 0 | rq[s].id < best) then
      best := rq[s].id;
    endif;
  end;
  if best != 0 then return best; endif;
  for s: rslot_t do
    if rq[s].valid & rq[s].bank = b & rq[s].expired & (best = 0 | rq[s].id < best) then
      best := rq[s].id;
    endif;
  end;
  for s: wslot_t do
    if wq[s].valid & wq[s].bank = b & wq[s].expired & (best = 0 | wq[s].id < best) then
      best := wq[s].id;
    endif;
  end;
  return best;
end;

-- Request number of the write a holder waits for, 0 for none
function holder_dep(h: id_t): id_t;
var d: id_t;
begin
  d := 0;
  for s: rslot_t do
    if rq[s].valid & rq[s].id = h & rq[s].settled & rq[s].dep != 0 then
      d := wq[rq[s].dep - 1].id;
    endif;
  end;
  return d;
end;

function may_use_bank(e: entry_t): boolean;
var h: id_t;
begin
  h := holder(e.bank);
  return h = 0 | h = e.id | holder_dep(h) = e.id;
end;

function urgent(s: wslot_t): boolean;
begin
  return exists r: rslot_t do rq[r].valid & rq[r].settled & rq[r].dep = s + 1 end;
end;

function high_class(e: entry_t; write: boolean; s: 0..1): boolean;
begin
  return e.rt | e.expired | (write & urgent(s));
end;

-- True when candidate a ranks above candidate b
function ranks_above(ea: entry_t; ca: boolean; eb: entry_t; cb: boolean): boolean;
begin
  if ca != cb then return ca; endif;
  return older(ea, eb);
end;

function mode_has_bank(b: bank_t): boolean;
begin
  if write_mode then
    return exists s: wslot_t do wq[s].valid & wq[s].bank = b end;
  else
    return exists s: rslot_t do rq[s].valid & rq[s].bank = b end;
  endif;
end;

function mode_hits_bank(b: bank_t): boolean;
begin
  if write_mode then
    return exists s: wslot_t do wq[s].valid & wq[s].bank = b & wq[s].hit end;
  else
    return exists s: rslot_t do rq[s].valid & rq[s].bank = b & rq[s].hit end;
  endif;
end;

function cas_ready(e: entry_t; write: boolean): boolean;
begin
  if !e.valid | !e.hit | !may_use_bank(e) then return false; endif;
  if write then return true; endif;
  return e.settled & e.dep = 0;
end;

-- Row command an entry needs, if it may have one now
function row_ready(e: entry_t; write: boolean): boolean;
var h: id_t;
begin
  if !e.valid | e.hit | !may_use_bank(e) then return false; endif;
  h := holder(e.bank);
  if h != 0 then return true; endif;
  if write != write_mode & mode_has_bank(e.bank) then return false; endif;
  if open[e.bank] & mode_hits_bank(e.bank) then return false; endif;
  return true;
end;

-- =============================================================================
-- Stage 1
-- =============================================================================

procedure stage1(var next_rd: array [bank_t] of cas_cand_t;
                 var next_wr: array [bank_t] of cas_cand_t;
                 var next_row: array [bank_t] of row_cand_t);
var best_e: entry_t;
var best_c: boolean;
var e: entry_t;
var c: boolean;
begin
  for b: bank_t do
    next_rd[b].valid := false;
    next_wr[b].valid := false;
    next_row[b].valid := false;
    undefine best_e;
    best_c := false;

    -- Read CAS
    for s: rslot_t do
      e := rq[s];
      if e.valid & e.bank = b & cas_ready(e, false) then
        c := high_class(e, false, s);
        if !next_rd[b].valid | ranks_above(e, c, best_e, best_c) then
          next_rd[b].valid := true;
          next_rd[b].write := false;
          next_rd[b].slot := s;
          next_rd[b].id := e.id;
          next_rd[b].bank := b;
          next_rd[b].row := e.row;
          best_e := e;
          best_c := c;
        endif;
      endif;
    end;

    -- Write CAS
    for s: wslot_t do
      e := wq[s];
      if e.valid & e.bank = b & cas_ready(e, true) then
        c := high_class(e, true, s);
        if !next_wr[b].valid | ranks_above(e, c, best_e, best_c) then
          next_wr[b].valid := true;
          next_wr[b].write := true;
          next_wr[b].slot := s;
          next_wr[b].id := e.id;
          next_wr[b].bank := b;
          next_wr[b].row := e.row;
          best_e := e;
          best_c := c;
        endif;
      endif;
    end;

    -- Row command over both queues
    for w: boolean do
      for s: 0..1 do
        e := entry(w, s);
        if e.valid & e.bank = b & row_ready(e, w) then
          c := high_class(e, w, s);
          if !next_row[b].valid | ranks_above(e, c, best_e, best_c) then
            next_row[b].valid := true;
            next_row[b].write := w;
            next_row[b].slot := s;
            next_row[b].id := e.id;
            next_row[b].bank := b;
            next_row[b].row := e.row;
            if open[b] then next_row[b].cmd := C_PRE; else next_row[b].cmd := C_ACT; endif;
            best_e := e;
            best_c := c;
          endif;
        endif;
      end;
    end;
  end;
end;

-- =============================================================================
-- Checks at issue
-- =============================================================================

procedure check_reservation(b: bank_t; id: id_t);
var h: id_t;
begin
  h := holder(b);
  if h != 0 & h = prev_holder[b] & h != id & holder_dep(h) != id then
    error "command to a reserved bank for another entry";
  endif;
end;

procedure check_cas(c: cas_cand_t);
var e: entry_t;
begin
  e := entry(c.write, c.slot);
  if !e.valid | e.id != c.id then error "CAS for an entry that is gone or replaced"; endif;
  if done[c.id] then error "CAS issued twice"; endif;
  if !open[c.bank] then error "CAS to a closed bank"; endif;
  if open_row[c.bank] != e.row then error "CAS to the wrong row"; endif;
  if !c.write & e.ghost_dep != 0 & !done[e.ghost_dep] then
    error "READ before the WRITE it depends on";
  endif;
  if c.write != write_mode then error "CAS from the queue of the other mode"; endif;
  check_reservation(c.bank, c.id);
end;

procedure check_row(c: row_cand_t);
begin
  if c.cmd = C_ACT & open[c.bank] then error "ACT to an open bank"; endif;
  if c.cmd = C_PRE & !open[c.bank] then error "PRE to a closed bank"; endif;
  check_reservation(c.bank, c.id);
end;

-- =============================================================================
-- One clock
-- =============================================================================

-- new_kind, new_bank, new_row: request written into a queue this clock.
-- cas_ok, row_ok: legality from the timing tracker. expire: age event.
ruleset new_kind: kind_t; new_bank: bank_t; new_row: row_t;
        cas_ok: boolean; row_ok: boolean; expire: 0..2 do
rule "clock"
  (new_kind = K_NONE | next_id < REQUESTS) &
  (new_kind != K_NONE | (new_bank = 0 & new_row = 0)) &
  (new_kind != K_READ & new_kind != K_RT_READ | exists s: rslot_t do !rq[s].valid end) &
  (new_kind != K_RT_READ | !exists s: rslot_t do rq[s].valid & rq[s].rt end) &
  (new_kind != K_WRITE | exists s: wslot_t do !wq[s].valid end) &
  -- map_arb holds a write whose line is already queued
  (new_kind != K_WRITE |
   !exists s: wslot_t do wq[s].valid & wq[s].bank = new_bank & wq[s].row = new_row end)
==>
var cas:      cas_cand_t;
var row:      row_cand_t;
var act_new:  row_cand_t;
var cand:     cas_cand_t;
var e:        entry_t;
var first:    boolean;
var new_hit:  boolean;
var next_rd:  array [bank_t] of cas_cand_t;
var next_wr:  array [bank_t] of cas_cand_t;
var next_row: array [bank_t] of row_cand_t;
var slot:     0..1;
var placed:   boolean;
var reads_waiting: boolean;
var rt_eligible:   boolean;
var write_hold:    boolean;
var expired_read:  boolean;
var writes_blocked: boolean;
var wcount:        0..WDEPTH;
var holders:  array [bank_t] of id_t;
var wq_start: array [wslot_t] of entry_t;
var start_hit: boolean;
begin
  wq_start := wq;
  start_hit := open[new_bank] & open_row[new_bank] = new_row;

  -- Stage 1 reads the state at the start of the clock
  stage1(next_rd, next_wr, next_row);
  for b: bank_t do holders[b] := holder(b); end;

  -- Stage 2: CAS from the current mode, bank group change preferred
  cas.valid := false;
  undefine e;
  for b: bank_t do
    if write_mode then cand := cas_wr[b]; else cand := cas_rd[b]; endif;
    if cand.valid & cas_ok &
       !(KILL_STALE & (prev_bank[cand.bank] | prev_id[0] = cand.id | prev_id[1] = cand.id)) then
      first := !cas.valid;
      if !first then
        first := cand.bank != last_cas_bank & cas.bank = last_cas_bank;
      endif;
      if first then cas := cand; endif;
    endif;
  end;

  -- Stage 2: row command, never to the bank of this clock's CAS
  row.valid := false;
  for b: bank_t do
    if row_cand[b].valid & row_ok &
       !(KILL_STALE & (prev_bank[b] | prev_id[0] = row_cand[b].id | prev_id[1] = row_cand[b].id)) &
       !(cas.valid & cas.bank = b) then
      if !row.valid then row := row_cand[b]; endif;
    endif;
  end;

  -- ACT-only candidate of the entry written last clock
  act_new.valid := false;
  for w: boolean do
    for s: 0..1 do
      e := entry(w, s);
      if e.valid & e.fresh & !open[e.bank] & !prev_bank[e.bank] &
         may_use_bank(e) &
         !(cas.valid & cas.bank = e.bank) then
        act_new.valid := true;
        act_new.write := w;
        act_new.slot := s;
        act_new.id := e.id;
        act_new.bank := e.bank;
        act_new.row := e.row;
        act_new.cmd := C_ACT;
      endif;
    end;
  end;
  if !row.valid & act_new.valid & row_ok then row := act_new; endif;

  -- Checks on what issues
  if cas.valid then check_cas(cas); endif;
  if row.valid then check_row(row); endif;

  -- CAS retires its entry
  if cas.valid then
    done[cas.id] := true;
    last_cas_bank := cas.bank;
    if cas.write then
      undefine wq[cas.slot];
      wq[cas.slot].valid := false;
      for r: rslot_t do
        if rq[r].valid & rq[r].settled & rq[r].dep = cas.slot + 1 then rq[r].dep := 0; endif;
      end;
      if burst_count < BURST_LIMIT then burst_count := burst_count + 1; endif;
    else
      undefine rq[cas.slot];
      rq[cas.slot].valid := false;
      read_turn := false;
    endif;
  endif;

  -- Read dependencies settle in the first clock of a read, against the write
  -- queue at the start of the clock
  for r: rslot_t do
    if rq[r].valid & !rq[r].settled then
      rq[r].settled := true;
      rq[r].dep := 0;
      for s: wslot_t do
        if wq_start[s].valid & wq_start[s].bank = rq[r].bank & wq_start[s].row = rq[r].row &
           !(DEP_MASK_ISSUING & cas.valid & cas.write & cas.slot = s) then
          rq[r].dep := s + 1;
        endif;
      end;
    endif;
  end;

  -- Row command updates the bank table and every row-hit bit of the bank
  if row.valid then
    if row.cmd = C_ACT then
      open[row.bank] := true;
      open_row[row.bank] := row.row;
    else
      open[row.bank] := false;
      undefine open_row[row.bank];
    endif;
    for s: rslot_t do
      if rq[s].valid & rq[s].bank = row.bank then
        rq[s].hit := row.cmd = C_ACT & rq[s].row = row.row;
      endif;
    end;
    for s: wslot_t do
      if wq[s].valid & wq[s].bank = row.bank then
        wq[s].hit := row.cmd = C_ACT & wq[s].row = row.row;
      endif;
    end;
  endif;

  -- Entries age out
  for s: rslot_t do
    if rq[s].valid then rq[s].fresh := false; endif;
  end;
  for s: wslot_t do
    if wq[s].valid then wq[s].fresh := false; endif;
  end;
  if expire = 1 then
    for s: rslot_t do
      if rq[s].valid & !rq[s].expired then rq[s].expired := true; endif;
    end;
  elsif expire = 2 then
    for s: wslot_t do
      if wq[s].valid & !wq[s].expired then wq[s].expired := true; endif;
    end;
  endif;

  -- Queue write from map_arb
  if new_kind != K_NONE then
    next_id := next_id + 1;
    if HIT_FROM_COMMAND then
      new_hit := open[new_bank] & open_row[new_bank] = new_row;
    else
      new_hit := start_hit;
    endif;
    e.valid := true;
    e.id := next_id;
    e.bank := new_bank;
    e.row := new_row;
    e.rt := new_kind = K_RT_READ;
    e.expired := false;
    e.hit := new_hit;
    e.fresh := true;
    e.ghost_dep := 0;
    if new_kind = K_WRITE then
      e.settled := true;
      e.dep := 0;
      placed := false;
      for s: wslot_t do
        if !placed & !wq[s].valid then wq[s] := e; placed := true; endif;
      end;
    else
      e.settled := false;
      e.dep := 0;
      for s: wslot_t do
        if wq[s].valid & wq[s].bank = new_bank & wq[s].row = new_row then
          e.ghost_dep := wq[s].id;
        endif;
      end;
      placed := false;
      for s: rslot_t do
        if !placed & !rq[s].valid then rq[s] := e; placed := true; endif;
      end;
    endif;
  endif;

  -- Direction for the next clock
  reads_waiting := exists s: rslot_t do rq[s].valid end;
  rt_eligible := exists s: rslot_t do rq[s].valid & rq[s].rt & rq[s].hit & rq[s].settled &
                 rq[s].dep = 0 end;
  write_hold := exists s: wslot_t do
                  wq[s].valid & (wq[s].expired | urgent(s)) & (!TURN_NEEDS_BANK | may_use_bank(wq[s]))
                end;
  expired_read := exists s: rslot_t do
                    rq[s].valid & rq[s].expired &
                    (!TURN_NEEDS_BANK | (may_use_bank(rq[s]) & rq[s].settled & rq[s].dep = 0))
                  end;
  if TURN_NEEDS_BANK & !expired_read then read_turn := false; endif;
  writes_blocked := TURN_NEEDS_BANK &
                    forall s: wslot_t do !wq[s].valid | !may_use_bank(wq[s]) end;
  wcount := 0;
  for s: wslot_t do
    if wq[s].valid then wcount := wcount + 1; endif;
  end;
  if rt_eligible | read_turn | wcount = 0 then
    write_mode := false;
  elsif write_mode then
    if expired_read & (burst_count >= BURST_LIMIT | writes_blocked) then
      write_mode := false;
      read_turn := true;
    elsif !write_hold & reads_waiting & wcount < WDEPTH then
      write_mode := false;
    endif;
  elsif wcount = WDEPTH | write_hold | !reads_waiting then
    write_mode := true;
    burst_count := 0;
  endif;

  -- Register stage 1 and what stage 2 did
  cas_rd := next_rd;
  cas_wr := next_wr;
  row_cand := next_row;
  for b: bank_t do
    prev_bank[b] := (cas.valid & cas.bank = b) | (row.valid & row.bank = b);
    prev_holder[b] := holders[b];
  end;
  prev_id[0] := 0;
  prev_id[1] := 0;
  if cas.valid then prev_id[0] := cas.id; endif;
  if row.valid then prev_id[1] := row.id; endif;

  if next_id = REQUESTS & !reads_waiting & wcount = 0 then tick := !tick; endif;
end;
end;

-- =============================================================================
-- Start state and properties
-- =============================================================================

startstate
begin
  for s: rslot_t do
    undefine rq[s];
    rq[s].valid := false;
  end;
  for s: wslot_t do
    undefine wq[s];
    wq[s].valid := false;
  end;
  for b: bank_t do
    open[b] := false;
    undefine open_row[b];
    undefine cas_rd[b];
    cas_rd[b].valid := false;
    undefine cas_wr[b];
    cas_wr[b].valid := false;
    undefine row_cand[b];
    row_cand[b].valid := false;
    prev_bank[b] := false;
    prev_holder[b] := 0;
  end;
  prev_id[0] := 0;
  prev_id[1] := 0;
  last_cas_bank := 0;
  write_mode := false;
  read_turn := false;
  burst_count := 0;
  next_id := 0;
  for i: id_t do done[i] := false; end;
  tick := false;
end;

invariant "row-hit bit matches the bank table"
  (forall s: rslot_t do
     !rq[s].valid | rq[s].hit = (open[rq[s].bank] & open_row[rq[s].bank] = rq[s].row) end) &
  (forall s: wslot_t do
     !wq[s].valid | wq[s].hit = (open[wq[s].bank] & open_row[wq[s].bank] = wq[s].row) end);

invariant "read dependency names the queued write of its line"
  forall r: rslot_t do
    !rq[r].valid | !rq[r].settled |
    (rq[r].dep = 0 & (rq[r].ghost_dep = 0 | done[rq[r].ghost_dep])) |
    (rq[r].dep != 0 & wq[rq[r].dep - 1].valid & wq[rq[r].dep - 1].id = rq[r].ghost_dep)
  end;
