-- =============================================================================
-- pdc_pick.m : two-stage pick pipeline, one clock per step
-- =============================================================================

-- =============================================================================
-- Sizes and switches
-- =============================================================================

const
  BANKS:       2;     -- one bank in each of two bank groups, one rank
  ROWS:        2;
  DEPTH:       2;     -- entries of each queue
  REQUESTS:    3;     -- requests written into the queues in a run
  BURST_LIMIT: 1;     -- CAS of the current mode before a claimed turn ends
  ONE_BANK:    false; -- every request to bank 0
  WQ_HIGH:     2;     -- write watermarks
  WQ_LOW:      1;
  RT_MAX_LINES: 2;    -- real-time reservation ends of a bank per handover
  MIN_RUN:     1;     -- CAS since the ACT before a row-hit run is over

  -- Cuts. Bank 1 takes at most SIDE_REQUESTS requests, of rows below
  -- SIDE_ROWS, only as request number SIDE_AT if that is not 0, only writes
  -- with SIDE_WRITES set and only real-time reads with SIDE_RT set. Bank 0
  -- takes no write with MAIN_READS set. With MIXED set, bank 0 takes row 0
  -- and then row 1 and bank 1 one request, so only runs in which two rows of
  -- one bank meet a request to the other bank are left.
  SIDE_REQUESTS: REQUESTS;
  SIDE_ROWS:   ROWS;
  SIDE_AT:     0;
  SIDE_WRITES: false;
  SIDE_RT:     false;
  MAIN_READS:  false;
  MIXED:       false;

  -- Covers kept in a run. A run without the reservation end of a bank,
  -- both banks and five requests drops the last.
  COVER_SPACING:    RT_MAX_LINES > 1 & !MIXED;
  COVER_HANDOVER:   !MIXED;
  COVER_PAST_LIMIT: false;

  -- The age bound needs 2 x RT_MAX_LINES + 1 real-time reads and the expired
  -- entry to fail, so smaller runs keep no count
  COUNT_PASSED: REQUESTS >= 2 * RT_MAX_LINES + 2;

  -- Row hits of other entries that may go ahead of an age holder, one more
  -- than the run because the CAS registered as the run ends still issues
  HIT_LIMIT:   MIN_RUN + 1;

  -- The window of a real-time read opens at its own queue write. Set, it
  -- opens at that of the oldest line of its bank ahead of it instead, which
  -- gives the counterexample of case 17 in six-request runs.
  WINDOW_FROM_AHEAD: false;

  -- Design switches. The shipped design sets all of them; model.mk clears
  -- one at a time to replay the counterexamples of "Plasencia-DDRC
  -- Protocol Models", section 4.2.
  KILL_STALE:       true;   -- stage 2 drops candidates of banks commanded last clock
  SKIP_TOUCHED:     true;   -- stage 1 and the ACT-only offer leave out banks commanded last clock
  HIT_FROM_COMMAND: true;   -- a new entry takes its row-hit bit from the registered ACT or PRE
  DEP_MASK_ISSUING: true;   -- a new read ignores the write whose WRITE is registered
  TURN_NEEDS_BANK:  true;   -- only entries free to use their bank steer the direction
  ONE_AGE_PER_RANK: true;   -- a rank holds at most one age reservation
  RESERVED_WAITS:   true;   -- a reserved entry issues no row command
  RT_WAITS_FOR_AGE: true;   -- a real-time read takes no bank from an age holder
  FREE_TAKE_NO_RT:  true;   -- an expired entry takes a free bank only with no real-time read queued
  SPACED_HANDOVER:  true;   -- a bank is handed over only at every RT_MAX_LINES-th real-time end
  PAST_RANK_LIMIT:  true;   -- the handover ignores the age reservation of another bank
  COUNT_PER_BANK:   true;   -- real-time ends are counted per bank
  FREE_TAKE_CLEARS: true;   -- a free take clears the count as a handover does
  RUN_COUNTS_CAS:   true;   -- MIN_RUN CAS end a row-hit run, not only RunClocks

type
  bank_t:  0..BANKS-1;
  row_t:   0..ROWS-1;
  slot_t:  0..DEPTH-1;
  id_t:    0..REQUESTS;     -- request number, 0 for none
  wref_t:  0..DEPTH;        -- write slot + 1, 0 for none
  count_t: 0..DEPTH;
  pass_t:  0..2 * RT_MAX_LINES;
  ends_t:  0..RT_MAX_LINES - 1;
  seen_t:  0..1;

  kind_t:  enum { K_NONE, K_READ, K_RT_READ, K_WRITE };
  run_t:   0..MIN_RUN - 1;
  ahead_t: 0..HIT_LIMIT;
  event_t: enum { E_NONE, E_READ_AGE, E_WRITE_AGE, E_BOUND, E_RUN_0, E_RUN_1 };

  entry_t: record
    valid:     boolean;
    id:        id_t;
    bank:      bank_t;
    row:       row_t;
    rt:        boolean;
    expired:   boolean;
    hit:       boolean;
    dep:       wref_t;      -- write the read waits for
    ghost_dep: id_t;        -- same, by request number
    passed:    pass_t;      -- real-time reads of its bank issued while it is the oldest expired
    holders:   seen_t;      -- real-time read: age holders of its bank met in its window
    own:       seen_t;      -- same, since its own queue write
  end;

  -- Stage-1 candidate of one queue and one bank group
  cand_t: record
    valid:   boolean;
    slot:    slot_t;
    id:      id_t;
    top:     boolean;
    expired: boolean;
    pre:     boolean;       -- row candidates: PRE, else ACT
  end;

  -- Registered stage-2 choice
  issue_t: record
    cas_valid: boolean;
    cas_write: boolean;
    cas_slot:  slot_t;
    cas_bank:  bank_t;
    row_valid: boolean;
    row_pre:   boolean;
    row_bank:  bank_t;
    row_row:   row_t;
  end;

  holder_t: record
    valid:  boolean;
    rt:     boolean;
    write:  boolean;
    slot:   slot_t;
    dep:    wref_t;
    handed: boolean;        -- taken over from a real-time holder
  end;

  offer_t: record
    valid: boolean;
    slot:  slot_t;
  end;

  -- Request in the first clock of its admission
  new_t: record
    valid:   boolean;
    kind:    kind_t;
    bank:    bank_t;
    row:     row_t;
    id:      id_t;
    closed:  boolean;
    held:    boolean;
    need_rd: boolean;
    need_wr: boolean;
  end;

  view_t: record
    top:     boolean;
    priv:    boolean;
    resv:    boolean;
    held:    boolean;
    rt_held: boolean;
    cas:     boolean;
    row:     boolean;
  end;

  summary_t: record
    need_rd: boolean;
    need_wr: boolean;
    hit_rd:  boolean;
    hit_wr:  boolean;
  end;

  queue_t:   array [slot_t] of entry_t;
  cands_t:   array [bank_t] of cand_t;
  holders_t: array [bank_t] of holder_t;
  sums_t:    array [bank_t] of summary_t;
  views_t:   array [slot_t] of view_t;

var
  rq:          queue_t;
  wq:          queue_t;
  open:        array [bank_t] of boolean;
  open_row:    array [bank_t] of row_t;
  newq:        new_t;

  -- Stage-1 registers
  cas_rd:      cands_t;
  cas_wr:      cands_t;
  row_rd:      cands_t;
  row_wr:      cands_t;

  -- Stage-2 register
  issue_q:     issue_t;

  -- Reservations, their offers and the copies that stage 1 reads
  holder:      holders_t;
  prev_holder: holders_t;
  rt_req:      offer_t;
  rd_exp:      offer_t;
  wr_exp:      offer_t;
  turn_write:  boolean;
  rt_ends:     array [bank_t] of ends_t;
  rt_want:     array [bank_t] of boolean;

  -- Row-hit runs
  run_done:    array [bank_t] of boolean;
  run_cas:     array [bank_t] of run_t;

  -- Bank summaries
  sum_bank:    sums_t;

  -- Direction
  write_mode:  boolean;
  rt_elig_q:   boolean;
  read_claim_q: boolean;
  wr_hold_q:   boolean;
  turn_cas:    0..BURST_LIMIT;
  turn_long:   boolean;     -- TurnClocks reached

  -- Checks
  next_id:     id_t;
  done:        array [id_t] of boolean;
  held_for:    array [bank_t] of 0..2;
  ahead:       array [bank_t] of ahead_t;
  side_sent:   0..REQUESTS;
  first_sent:  0..REQUESTS;
  tick:        boolean;     -- toggles once drained, so only a stuck pipeline stutters

  -- Facts for the rule guard, functions of the state above
  g_cas_ties:  0..2;
  g_row_ties:  0..5;
  g_rd_room:   boolean;
  g_wr_room:   boolean;
  g_rt_room:   boolean;
  g_rd_young:  boolean;
  g_wr_young:  boolean;
  g_line_busy: array [bank_t] of array [row_t] of boolean;
  g_row_free:  array [bank_t] of boolean;

  -- Stage-1 results of the current state, found once for every rule
  d_rv:        views_t;
  d_wv:        views_t;
  d_cas_rd:    cands_t;
  d_cas_wr:    cands_t;
  d_row_rd:    cands_t;
  d_row_wr:    cands_t;

-- =============================================================================
-- Entry views
-- =============================================================================

function ent(write: boolean; s: slot_t): entry_t;
begin
  if write then return wq[s]; else return rq[s]; endif;
end;

function e_bank(write: boolean; s: slot_t): bank_t;
begin
  if write then return wq[s].bank; else return rq[s].bank; endif;
end;

function e_id(write: boolean; s: slot_t): id_t;
begin
  if write then return wq[s].id; else return rq[s].id; endif;
end;

function e_row(write: boolean; s: slot_t): row_t;
begin
  if write then return wq[s].row; else return rq[s].row; endif;
end;

function e_valid(write: boolean; s: slot_t): boolean;
begin
  if write then return wq[s].valid; else return rq[s].valid; endif;
end;

function is_holder(h: holder_t; write: boolean; s: slot_t): boolean;
begin
  return h.valid & h.write = write & h.slot = s;
end;

function is_dep(h: holder_t; write: boolean; s: slot_t): boolean;
begin
  return write & h.valid & !h.write & h.dep = s + 1;
end;

-- A write that a read waits for is urgent, and of the top class for a
-- real-time read
function urgent(s: slot_t): boolean;
begin
  return exists r: slot_t do rq[r].valid & rq[r].dep = s + 1 end;
end;

function rt_dep(s: slot_t): boolean;
begin
  return exists r: slot_t do rq[r].valid & rq[r].rt & rq[r].dep = s + 1 end;
end;

function touched(b: bank_t): boolean;
begin
  return (issue_q.cas_valid & issue_q.cas_bank = b) | (issue_q.row_valid & issue_q.row_bank = b);
end;

function leaving(write: boolean; s: slot_t): boolean;
begin
  return issue_q.cas_valid & issue_q.cas_write = write & issue_q.cas_slot = s;
end;

-- =============================================================================
-- Stage 1
-- =============================================================================

-- The run of an open row is over for stage 1, which sees a real-time holder
-- one clock late
function run_over(b: bank_t): boolean;
begin
  return run_done[b] | (prev_holder[b].valid & prev_holder[b].rt);
end;

-- Flags of every entry of one queue, from the state at the start of a clock.
-- The reservation flags follow the holder register one clock later.
procedure view(write: boolean; var q: queue_t; var v: views_t);
var h: holder_t;
var b: bank_t;
var mode_ok: boolean;
var pre_ok: boolean;
var hits: boolean;
begin
  for s: slot_t do
    if q[s].valid then
      b := q[s].bank;
      h := prev_holder[b];
      v[s].priv := is_holder(h, write, s) | is_dep(h, write, s);
      v[s].resv := h.valid & !v[s].priv;
      v[s].held := h.valid;
      v[s].rt_held := h.valid & h.rt;
      if write then
        v[s].top := rt_dep(s) | v[s].priv;
        v[s].cas := q[s].hit & write_mode;
        mode_ok := write_mode | v[s].priv | !sum_bank[b].need_rd;
      else
        v[s].top := q[s].rt | v[s].priv;
        v[s].cas := q[s].hit & !write_mode & q[s].dep = 0;
        mode_ok := !write_mode | v[s].priv | !sum_bank[b].need_wr;
      endif;
      if write_mode then hits := sum_bank[b].hit_wr; else hits := sum_bank[b].hit_rd; endif;
      pre_ok := (v[s].priv & run_over(b)) | !hits;
      v[s].row := !q[s].hit & !(RESERVED_WAITS & v[s].resv) & mode_ok & (!open[b] | pre_ok);
      if v[s].resv & run_over(b) then v[s].cas := false; endif;
      if SKIP_TOUCHED & touched(b) then
        v[s].cas := false;
        v[s].row := false;
      endif;
    else
      undefine v[s];
      v[s].cas := false;
      v[s].row := false;
    endif;
  end;
end;

procedure clear_cand(var c: cand_t);
begin
  undefine c;
  c.valid := false;
end;

-- Best entry of one queue and bank group for a CAS or a row command: top
-- class, then expired, then oldest
procedure stage1(var q: queue_t; var v: views_t; b: bank_t; is_row: boolean; var c: cand_t);
var ready: boolean;
var better: boolean;
begin
  clear_cand(c);
  for s: slot_t do
    if is_row then ready := v[s].row; else ready := v[s].cas; endif;
    if ready & q[s].bank = b then
      if !c.valid then
        better := true;
      elsif v[s].top != c.top then
        better := v[s].top;
      elsif q[s].expired != c.expired then
        better := q[s].expired;
      else
        better := q[s].id < c.id;
      endif;
      if better then
        c.valid := true;
        c.slot := s;
        c.id := q[s].id;
        c.top := v[s].top;
        c.expired := q[s].expired;
        c.pre := is_row & open[b];
      endif;
    endif;
  end;
end;

-- =============================================================================
-- Stage 2
-- =============================================================================

-- Rank of a candidate: top class, then expired. The bank group preference
-- of the CAS choice is left to the free choice among equals.
function key(c: cand_t): 0..3;
var k: 0..3;
begin
  k := 0;
  if c.top then k := k + 2; endif;
  if c.expired then k := k + 1; endif;
  return k;
end;

function alive(c: cand_t; b: bank_t): boolean;
begin
  return c.valid & !(KILL_STALE & touched(b));
end;

-- =============================================================================
-- Checks at issue
-- =============================================================================

function holder_id(b: bank_t): id_t;
begin
  return e_id(holder[b].write, holder[b].slot);
end;

function holder_dep_id(b: bank_t): id_t;
begin
  if holder[b].dep = 0 then return 0; endif;
  return wq[holder[b].dep - 1].id;
end;

-- A reservation that stage 1 has seen stops the ACT and PRE of every other
-- entry of its bank, and a real-time one also stops their CAS
procedure check_reservation(b: bank_t; id: id_t; is_cas: boolean);
begin
  if holder[b].valid & held_for[b] = 2 & holder_id(b) != id & holder_dep_id(b) != id then
    if !is_cas then error "row command to a reserved bank for another entry"; endif;
    if holder[b].rt then error "CAS to a bank reserved by a real-time read for another entry"; endif;
  endif;
end;

-- Row hits of other entries ahead of an age holder, counted from its grant
procedure check_ahead(b: bank_t; id: id_t);
begin
  if holder[b].valid & !holder[b].rt & holder_id(b) != id & holder_dep_id(b) != id then
    if ahead[b] = HIT_LIMIT then error "more than HIT_LIMIT row hits ahead of an age holder"; endif;
    ahead[b] := ahead[b] + 1;
  endif;
end;

-- Bank state at the DRAM, which the bank table reaches one clock later
function dram_open(b: bank_t): boolean;
begin
  if issue_q.row_valid & issue_q.row_bank = b then return !issue_q.row_pre; endif;
  return open[b];
end;

function dram_row(b: bank_t): row_t;
begin
  if issue_q.row_valid & issue_q.row_bank = b then return issue_q.row_row; endif;
  return open_row[b];
end;

procedure check_cas(write: boolean; c: cand_t; b: bank_t);
var e: entry_t;
begin
  e := ent(write, c.slot);
  if !e.valid | e.id != c.id then error "CAS for an entry that is gone or replaced"; endif;
  if done[c.id] then error "CAS issued twice"; endif;
  if !dram_open(b) then error "CAS to a closed bank"; endif;
  if dram_row(b) != e.row then error "CAS to the wrong row"; endif;
  if !write & e.ghost_dep != 0 & !done[e.ghost_dep] then
    error "READ before the WRITE it depends on";
  endif;
  if write != write_mode then error "CAS from the queue of the other mode"; endif;
  check_reservation(b, c.id, true);
  check_ahead(b, c.id);
end;

procedure check_row(pre: boolean; b: bank_t; id: id_t);
begin
  if !pre & dram_open(b) then error "ACT to an open bank"; endif;
  if pre & !dram_open(b) then error "PRE to a closed bank"; endif;
  check_reservation(b, id, false);
end;

function e_expired(write: boolean; s: slot_t): boolean;
begin
  if write then return wq[s].expired; else return rq[s].expired; endif;
end;

function oldest_expired(write: boolean; s: slot_t): boolean;
begin
  return e_valid(write, s) & e_expired(write, s) & !done[e_id(write, s)] &
         !exists t: slot_t do
           e_valid(write, t) & e_expired(write, t) & !done[e_id(write, t)] &
           e_id(write, t) < e_id(write, s)
         end;
end;

-- A real-time READ goes before the oldest expired entry of each queue in
-- its bank
procedure count_passed(b: bank_t; id: id_t);
begin
  for s: slot_t do
    -- Hits that go ahead of the entry while it holds the bank are counted
    -- by the run check instead
    if oldest_expired(false, s) & rq[s].bank = b & rq[s].id != id &
       !is_holder(holder[b], false, s) then
      if rq[s].passed = 2 * RT_MAX_LINES then
        error "more than 2 x RT_MAX_LINES real-time reads before an expired read";
      endif;
      rq[s].passed := rq[s].passed + 1;
    endif;
    if oldest_expired(true, s) & wq[s].bank = b & !is_holder(holder[b], true, s) then
      if wq[s].passed = 2 * RT_MAX_LINES then
        error "more than 2 x RT_MAX_LINES real-time reads before an expired write";
      endif;
      wq[s].passed := wq[s].passed + 1;
    endif;
  end;
end;

-- =============================================================================
-- One clock
-- =============================================================================

function queue_count(write: boolean): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if e_valid(write, s) then n := n + 1; endif;
  end;
  return n;
end;

-- Real-time lines of the port, which holds at most RT_MAX_LINES
function rt_lines(): count_t;
var n: count_t;
begin
  n := 0;
  for s: slot_t do
    if rq[s].valid & rq[s].rt then n := n + 1; endif;
  end;
  if newq.valid & newq.kind = K_RT_READ & n < DEPTH then n := n + 1; endif;
  return n;
end;

-- ACT-only candidate of the request admitted last clock
function new_alive(): boolean;
var ok: boolean;
begin
  if !newq.valid | !newq.closed | newq.held | (KILL_STALE & touched(newq.bank)) then
    return false;
  endif;
  if newq.kind = K_WRITE then
    ok := write_mode | !newq.need_rd;
  else
    ok := !write_mode | !newq.need_wr;
  endif;
  return ok;
end;

-- Stage-2 candidates of the highest rank, for the rule guard
function cas_ties(): 0..2;
var c: cand_t;
var n: 0..2;
var top_key: 0..3;
begin
  n := 0;
  top_key := 0;
  for b: bank_t do
    if write_mode then c := cas_wr[b]; else c := cas_rd[b]; endif;
    if alive(c, b) then
      if n = 0 | key(c) > top_key then
        top_key := key(c);
        n := 1;
      elsif key(c) = top_key then
        n := n + 1;
      endif;
    endif;
  end;
  return n;
end;

function row_ties(): 0..5;
var c: cand_t;
var n: 0..5;
var top_key: 0..3;
begin
  n := 0;
  top_key := 0;
  for r: 0..3 do
    if r % 2 = 1 then c := row_wr[r / 2]; else c := row_rd[r / 2]; endif;
    if alive(c, r / 2) then
      if n = 0 | key(c) > top_key then
        top_key := key(c);
        n := 1;
      elsif key(c) = top_key then
        n := n + 1;
      endif;
    endif;
  end;
  if new_alive() then
    if n = 0 | (newq.kind = K_RT_READ ? 2 : 0) > top_key then
      n := 1;
    elsif (newq.kind = K_RT_READ ? 2 : 0) = top_key then
      n := n + 1;
    endif;
  endif;
  return n;
end;

-- Guard facts and stage-1 results of the current state
procedure guard_facts();
begin
  view(false, rq, d_rv);
  view(true, wq, d_wv);
  for b: bank_t do
    stage1(rq, d_rv, b, false, d_cas_rd[b]);
    stage1(wq, d_wv, b, false, d_cas_wr[b]);
    stage1(rq, d_rv, b, true, d_row_rd[b]);
    stage1(wq, d_wv, b, true, d_row_wr[b]);
  end;
  g_cas_ties := cas_ties();
  g_row_ties := row_ties();
  g_rd_room := queue_count(false) + (newq.valid & newq.kind != K_WRITE ? 1 : 0) < DEPTH;
  g_wr_room := queue_count(true) + (newq.valid & newq.kind = K_WRITE ? 1 : 0) < DEPTH;
  g_rt_room := rt_lines() < RT_MAX_LINES;
  g_rd_young := exists s: slot_t do rq[s].valid & !rq[s].expired end;
  g_wr_young := exists s: slot_t do wq[s].valid & !wq[s].expired end;
  for b: bank_t do
    g_row_free[b] := !open[b] & !(issue_q.row_valid & issue_q.row_bank = b) &
                     !(newq.valid & newq.bank = b) &
                     !exists s: slot_t do
                        (rq[s].valid & rq[s].bank = b) | (wq[s].valid & wq[s].bank = b)
                      end;
    for r: row_t do
      g_line_busy[b][r] :=
        (exists s: slot_t do wq[s].valid & !leaving(true, s) & wq[s].bank = b & wq[s].row = r end) |
        (newq.valid & newq.kind = K_WRITE & newq.bank = b & newq.row = r);
    end;
  end;
end;

-- new_kind, new_bank, new_row: request presented by map_arb this clock.
-- cas_ok, row_ok: legality from the timing tracker. event: at most one of
-- the oldest unexpired read (E_READ_AGE) or write (E_WRITE_AGE) passing its
-- age limit and TurnClocks being reached during a claimed turn (E_BOUND).
-- pick: which of equal stage-2 candidates wins.
ruleset new_kind: kind_t; new_bank: bank_t; new_row: row_t;
        cas_ok: boolean; row_ok: boolean; event: event_t; pick: 0..2 do
rule "clock"
  (new_kind = K_NONE | next_id < REQUESTS) &
  (new_kind != K_NONE | (new_bank = 0 & new_row = 0)) &
  -- Rows are only compared and banks are symmetric, so the first request
  -- may as well use bank 0 and row 0. A closed bank that no entry names
  -- holds no row either, so a request to it may as well use row 0.
  (next_id != 0 | SIDE_REQUESTS < REQUESTS | (new_bank = 0 & new_row = 0)) &
  (new_kind = K_NONE | new_row = 0 | !g_row_free[new_bank] | MIXED) &
  (!ONE_BANK | new_bank = 0) &
  (new_kind = K_NONE |
   (new_bank = 1 & side_sent < SIDE_REQUESTS & new_row < SIDE_ROWS &
    (SIDE_AT = 0 | next_id + 1 = SIDE_AT) & (!SIDE_WRITES | new_kind = K_WRITE) &
    (!SIDE_RT | new_kind = K_RT_READ)) |
   (new_bank = 0 & (SIDE_AT = 0 | next_id + 1 != SIDE_AT) & (!MAIN_READS | new_kind != K_WRITE))) &
  -- The cut of MIXED: row 0 and then row 1 of bank 0, and one request to
  -- bank 1 by the end of the run
  (!MIXED | new_kind = K_NONE | new_bank = 1 |
   (new_row = first_sent & (side_sent = 1 | next_id < REQUESTS - 1))) &
  -- Queue room, counting the request in its first clock
  (new_kind = K_NONE | new_kind = K_WRITE | g_rd_room) &
  (new_kind != K_RT_READ | g_rt_room) &
  (new_kind != K_WRITE | g_wr_room) &
  -- map_arb holds a write whose line has a queued write
  (new_kind != K_WRITE | !g_line_busy[new_bank][new_row]) &
  -- Inputs that change nothing are left out
  (cas_ok | g_cas_ties > 0) &
  (row_ok | g_row_ties > 0) &
  (event != E_READ_AGE | g_rd_young) &
  (event != E_WRITE_AGE | g_wr_young) &
  (event != E_BOUND | (!turn_long & read_claim_q)) &
  (event != E_RUN_0 | (MIN_RUN > 1 & open[0] & !run_done[0])) &
  (event != E_RUN_1 | (MIN_RUN > 1 & open[1] & !run_done[1])) &
  (pick = 0 | (cas_ok & pick < g_cas_ties) | (row_ok & pick < g_row_ties))
==>
var cas_valid:  boolean;
var cas_write:  boolean;
var cas_bank:   bank_t;
var cas_c:      cand_t;
var cas_key:    0..3;
var c:          cand_t;
var k:          0..3;
var row_valid:  boolean;
var row_c:      cand_t;
var row_write:  boolean;
var row_new:    boolean;
var row_bank:   bank_t;
var row_key:    0..3;
var row_id:     id_t;
var row_row:    row_t;
var new_cand:   cand_t;
var take:       boolean;
var next_cas_rd: cands_t;
var next_cas_wr: cands_t;
var next_row_rd: cands_t;
var next_row_wr: cands_t;
var next_rt:    offer_t;
var next_rd:    offer_t;
var next_wr:    offer_t;
var next_sum:   sums_t;
var next_holder: holders_t;
var granted:    array [bank_t] of boolean;
var age_grant:  array [bank_t] of boolean;
var rt_end:     array [bank_t] of boolean;
var next_ends:  array [bank_t] of ends_t;
var next_rt_want: array [bank_t] of boolean;
var released:   boolean;
var rt_release: boolean;
var count_bank: bank_t;
var any_age:    boolean;
var any_end:    boolean;
var handover_now: boolean;
var rd_follow_ok: boolean;
var wr_follow_ok: boolean;
var rd_follow:  boolean;
var wr_follow:  boolean;
var rt_take:    boolean;
var rd_take:    boolean;
var wr_take:    boolean;
var age_busy:   boolean;
var rd_ready:   boolean;
var wr_ready:   boolean;
var rd_rank_ok: boolean;
var wr_rank_ok: boolean;
var b2:         bank_t;
var found:      boolean;
var best:       slot_t;
var rt_elig_i:  boolean;
var rd_expired_i: boolean;
var rd_free_i:  boolean;
var wr_hold_i:  boolean;
var wr_free_i:  boolean;
var wr_expired_i: boolean;
var free_ok:    boolean;
var rcount:     count_t;
var wcount:     count_t;
var read_waiting: boolean;
var turn_done:  boolean;
var next_mode:  boolean;
var alloc_hit:  boolean;
var alloc_dep:  wref_t;
var alloc_ghost: id_t;
var e:          entry_t;
var placed:     boolean;
var next_new:   new_t;
var mode_cas:   boolean;
var alloc_slot: slot_t;
var n:          0..5;
var i:          0..5;
var rv:         views_t;
var wv:         views_t;
var bound:      boolean;
begin
  bound := event = E_BOUND;

  -- Write that a new read must follow, before this clock's CAS
  alloc_ghost := 0;
  if newq.valid & newq.kind != K_WRITE then
    for s: slot_t do
      if wq[s].valid & wq[s].bank = newq.bank & wq[s].row = newq.row & !done[wq[s].id] then
        alloc_ghost := wq[s].id;
      endif;
    end;
  endif;

  ---------------------------------------------------------------------------
  -- Stage 2: CAS of the current mode. Equal candidates take turns in the
  -- RTL, and any of them may win here.
  ---------------------------------------------------------------------------
  cas_valid := false;
  cas_key := 0;
  n := 0;
  for b: bank_t do
    if write_mode then c := cas_wr[b]; else c := cas_rd[b]; endif;
    if cas_ok & alive(c, b) then
      k := key(c);
      if n = 0 | k > cas_key then
        cas_key := k;
        n := 1;
      elsif k = cas_key then
        n := n + 1;
      endif;
    endif;
  end;
  i := 0;
  for b: bank_t do
    if write_mode then c := cas_wr[b]; else c := cas_rd[b]; endif;
    if cas_ok & alive(c, b) then
      if key(c) = cas_key then
        if i = pick % n then
          cas_valid := true;
          cas_c := c;
          cas_bank := b;
        endif;
        i := i + 1;
      endif;
    endif;
  end;
  cas_write := write_mode;

  ---------------------------------------------------------------------------
  -- Stage 2: row command, chosen without waiting for the CAS
  ---------------------------------------------------------------------------
  -- ACT-only candidate of the request admitted last clock
  undefine new_cand;
  new_cand.valid := new_alive();
  if new_cand.valid then
    new_cand.top := newq.kind = K_RT_READ;
    new_cand.expired := false;
    new_cand.pre := false;
  endif;

  row_valid := false;
  row_key := 0;
  row_new := false;
  n := 0;
  for r: 0..4 do
    if r = 4 then
      c := new_cand;
      b2 := 0;
      if c.valid then b2 := newq.bank; endif;
    else
      b2 := r / 2;
      if r % 2 = 1 then c := row_wr[b2]; else c := row_rd[b2]; endif;
    endif;
    if row_ok & (r = 4 & c.valid | r != 4 & alive(c, b2)) then
      k := key(c);
      if n = 0 | k > row_key then
        row_key := k;
        n := 1;
      elsif k = row_key then
        n := n + 1;
      endif;
    endif;
  end;
  i := 0;
  for r: 0..4 do
    if r = 4 then
      c := new_cand;
      b2 := 0;
      if c.valid then b2 := newq.bank; endif;
    else
      b2 := r / 2;
      if r % 2 = 1 then c := row_wr[b2]; else c := row_rd[b2]; endif;
    endif;
    if row_ok & (r = 4 & c.valid | r != 4 & alive(c, b2)) then
      if key(c) = row_key then
        if i = pick % n then
          row_valid := true;
          row_c := c;
          row_new := r = 4;
          row_write := r % 2 = 1;
          row_bank := b2;
        endif;
        i := i + 1;
      endif;
    endif;
  end;

  -- A winner whose bank has a CAS candidate is dropped for the clock
  if row_valid & (cas_rd[row_bank].valid | cas_wr[row_bank].valid) then
    row_valid := false;
  endif;

  if row_valid then
    if row_new then
      row_id := newq.id;
      row_row := newq.row;
    else
      row_id := row_c.id;
      row_row := e_row(row_write, row_c.slot);
    endif;
  endif;

  ---------------------------------------------------------------------------
  -- Checks on what stage 2 chose
  ---------------------------------------------------------------------------
  if cas_valid then check_cas(cas_write, cas_c, cas_bank); endif;
  if row_valid then
    if row_new then
      check_row(false, row_bank, row_id);
    else
      check_row(row_c.pre, row_bank, row_id);
    endif;
  endif;
  if cas_valid then
    if COUNT_PASSED & !cas_write & rq[cas_c.slot].rt then
      count_passed(cas_bank, cas_c.id);
    endif;
    done[cas_c.id] := true;
  endif;

  ---------------------------------------------------------------------------
  -- Stage 1, reservation offers, direction flags and bank summaries, all
  -- from the state at the start of the clock
  ---------------------------------------------------------------------------
  rv := d_rv;
  wv := d_wv;
  next_cas_rd := d_cas_rd;
  next_cas_wr := d_cas_wr;
  next_row_rd := d_row_rd;
  next_row_wr := d_row_wr;

  -- Real-time offer: the oldest real-time read whose bank has no holder, or
  -- with RT_WAITS_FOR_AGE cleared, no real-time holder
  undefine next_rt;
  next_rt.valid := false;
  for s: slot_t do
    if rq[s].valid & rq[s].rt & !leaving(false, s) &
       (RT_WAITS_FOR_AGE ? !rv[s].held : !rv[s].rt_held) &
       (!next_rt.valid | rq[s].id < rq[next_rt.slot].id) then
      next_rt.valid := true;
      next_rt.slot := s;
    endif;
  end;

  -- Age offers: the oldest expired entry of each queue, while its bank has
  -- no age holder. The offer stays up under a real-time holder for the
  -- handover.
  undefine next_rd;
  next_rd.valid := false;
  undefine next_wr;
  next_wr.valid := false;
  for s: slot_t do
    if rq[s].valid & rq[s].expired & !leaving(false, s) &
       (!next_rd.valid | rq[s].id < rq[next_rd.slot].id) then
      next_rd.valid := true;
      next_rd.slot := s;
    endif;
    if wq[s].valid & wq[s].expired & !leaving(true, s) &
       (!next_wr.valid | wq[s].id < wq[next_wr.slot].id) then
      next_wr.valid := true;
      next_wr.slot := s;
    endif;
  end;
  if next_rd.valid then
    if rv[next_rd.slot].held & !rv[next_rd.slot].rt_held then
      undefine next_rd;
      next_rd.valid := false;
    endif;
  endif;
  if next_wr.valid then
    if wv[next_wr.slot].held & !wv[next_wr.slot].rt_held then
      undefine next_wr;
      next_wr.valid := false;
    endif;
  endif;

  -- Direction flags. With TURN_NEEDS_BANK cleared, reserved entries count too.
  rt_elig_i := false;
  rd_expired_i := false;
  rd_free_i := false;
  wr_hold_i := false;
  wr_free_i := false;
  wr_expired_i := false;
  for s: slot_t do
    if rq[s].valid & rq[s].dep = 0 then
      free_ok := !TURN_NEEDS_BANK | !rv[s].resv;
      if free_ok then rd_free_i := true; endif;
      if free_ok & rq[s].rt then rt_elig_i := true; endif;
      if free_ok & rq[s].expired then rd_expired_i := true; endif;
    endif;
    if wq[s].valid then
      free_ok := !TURN_NEEDS_BANK | !wv[s].resv;
      if free_ok then wr_free_i := true; endif;
      if free_ok & wq[s].expired then wr_expired_i := true; endif;
      if free_ok & (wq[s].expired | urgent(s) | rt_dep(s)) then wr_hold_i := true; endif;
    endif;
  end;

  for b: bank_t do
    next_sum[b].need_rd := exists s: slot_t do rq[s].valid & rq[s].bank = b end;
    next_sum[b].need_wr := exists s: slot_t do wq[s].valid & wq[s].bank = b end;
    next_sum[b].hit_rd := exists s: slot_t do
                            rq[s].valid & rq[s].bank = b & rq[s].hit & rq[s].dep = 0 end;
    next_sum[b].hit_wr := exists s: slot_t do wq[s].valid & wq[s].bank = b & wq[s].hit end;
  end;

  ---------------------------------------------------------------------------
  -- Reservation grants from last clock's offers
  ---------------------------------------------------------------------------
  age_busy := false;
  for b: bank_t do
    if holder[b].valid & !holder[b].rt then age_busy := true; endif;
    next_rt_want[b] := exists s: slot_t do rq[s].valid & rq[s].rt & rq[s].bank = b end;
  end;
  if !ONE_AGE_PER_RANK then age_busy := false; endif;
  rd_ready := rd_exp.valid & !holder[rq[rd_exp.slot].bank].valid & !leaving(false, rd_exp.slot) &
              !(FREE_TAKE_NO_RT & rt_want[rq[rd_exp.slot].bank]);
  wr_ready := wr_exp.valid & !holder[wq[wr_exp.slot].bank].valid & !leaving(true, wr_exp.slot) &
              !(FREE_TAKE_NO_RT & rt_want[wq[wr_exp.slot].bank]);
  rd_rank_ok := !age_busy & !(ONE_AGE_PER_RANK & wr_ready & turn_write);
  wr_rank_ok := !age_busy & !(ONE_AGE_PER_RANK & rd_ready & !turn_write);

  -- Handover at the CAS of a real-time holder, past the rank limit
  rt_release := issue_q.cas_valid & !issue_q.cas_write & holder[issue_q.cas_bank].valid &
                holder[issue_q.cas_bank].rt & holder[issue_q.cas_bank].slot = issue_q.cas_slot;
  count_bank := 0;
  if COUNT_PER_BANK & rt_release then count_bank := issue_q.cas_bank; endif;
  handover_now := rt_release &
                  (!SPACED_HANDOVER | rt_ends[count_bank] + 1 >= RT_MAX_LINES) &
                  (PAST_RANK_LIMIT | !age_busy);
  rd_follow_ok := handover_now & rd_exp.valid & rq[rd_exp.slot].bank = issue_q.cas_bank &
                  rd_exp.slot != issue_q.cas_slot;
  wr_follow_ok := handover_now & wr_exp.valid & wq[wr_exp.slot].bank = issue_q.cas_bank;
  rd_follow := rd_follow_ok & !(wr_follow_ok & turn_write);
  wr_follow := wr_follow_ok & !(rd_follow_ok & !turn_write);

  for b: bank_t do
    next_holder[b] := holder[b];
    granted[b] := false;
    age_grant[b] := false;
    rt_end[b] := rt_release & issue_q.cas_bank = b;
    released := false;

    -- Release on the holder's own CAS
    if holder[b].valid & issue_q.cas_valid & issue_q.cas_bank = b &
       issue_q.cas_write = holder[b].write & issue_q.cas_slot = holder[b].slot then
      next_holder[b].valid := false;
      released := true;
    endif;
    -- The write the holder waits for has issued
    if holder[b].valid & !holder[b].write & holder[b].dep != 0 & issue_q.cas_valid &
       issue_q.cas_write & issue_q.cas_slot = holder[b].dep - 1 then
      next_holder[b].dep := 0;
    endif;

    rt_take := rt_req.valid & rq[rt_req.slot].bank = b & !leaving(false, rt_req.slot) &
               (RT_WAITS_FOR_AGE ? !holder[b].valid : !(holder[b].valid & holder[b].rt));
    rd_take := (rd_ready & rq[rd_exp.slot].bank = b & rd_rank_ok) |
               (rd_follow & issue_q.cas_bank = b);
    wr_take := (wr_ready & wq[wr_exp.slot].bank = b & wr_rank_ok) |
               (wr_follow & issue_q.cas_bank = b);
    if rt_take then
      granted[b] := true;
      next_holder[b].valid := true;
      next_holder[b].rt := true;
      next_holder[b].write := false;
      next_holder[b].slot := rt_req.slot;
      next_holder[b].dep := rq[rt_req.slot].dep;
      next_holder[b].handed := false;
    elsif rd_take then
      granted[b] := true;
      age_grant[b] := true;
      next_holder[b].valid := true;
      next_holder[b].rt := false;
      next_holder[b].write := false;
      next_holder[b].slot := rd_exp.slot;
      next_holder[b].dep := rq[rd_exp.slot].dep;
      next_holder[b].handed := rt_end[b];
    elsif wr_take then
      granted[b] := true;
      age_grant[b] := true;
      next_holder[b].valid := true;
      next_holder[b].rt := false;
      next_holder[b].write := true;
      next_holder[b].slot := wr_exp.slot;
      next_holder[b].dep := 0;
      next_holder[b].handed := rt_end[b];
    endif;
    if granted[b] & holder[b].valid & !released then
      error "reservation taken from its holder";
    endif;
    -- A dependency that the registered WRITE settles is not taken over
    if granted[b] & !next_holder[b].write & next_holder[b].dep != 0 & issue_q.cas_valid &
       issue_q.cas_write & issue_q.cas_slot = next_holder[b].dep - 1 then
      next_holder[b].dep := 0;
    endif;
    if !next_holder[b].valid then
      undefine next_holder[b];
      next_holder[b].valid := false;
    endif;

    -- Real-time reservation ends since the last age grant of the bank
    next_ends[b] := rt_ends[b];
    if age_grant[b] & (FREE_TAKE_CLEARS | rt_end[b]) then
      next_ends[b] := 0;
    elsif rt_end[b] & rt_ends[b] + 1 < RT_MAX_LINES then
      next_ends[b] := rt_ends[b] + 1;
    endif;

    -- Age holders met in the window of every queued real-time read other
    -- than the holder
    if age_grant[b] then
      for s: slot_t do
        if rq[s].valid & rq[s].rt & rq[s].bank = b & !done[rq[s].id] &
           (next_holder[b].write | next_holder[b].slot != s) then
          if rq[s].holders = 1 then error "real-time read window meets two age holders"; endif;
          rq[s].holders := 1;
          rq[s].own := 1;
        endif;
      end;
    endif;
  end;
  if (rd_ready & wr_ready & !age_busy) | (rd_follow_ok & wr_follow_ok) then
    turn_write := !turn_write;
  endif;

  -- With COUNT_PER_BANK cleared, the count of bank 0 serves both banks
  if !COUNT_PER_BANK then
    any_age := false;
    any_end := false;
    for b: bank_t do
      if age_grant[b] & (FREE_TAKE_CLEARS | rt_end[b]) then any_age := true; endif;
      if rt_end[b] then any_end := true; endif;
    end;
    if any_age then
      next_ends[0] := 0;
    elsif any_end & rt_ends[0] + 1 < RT_MAX_LINES then
      next_ends[0] := rt_ends[0] + 1;
    endif;
    next_ends[1] := 0;
  endif;

  ---------------------------------------------------------------------------
  -- Direction for the next clock, from last clock's flags
  ---------------------------------------------------------------------------
  rcount := queue_count(false);
  wcount := queue_count(true);
  if newq.valid then
    if newq.kind = K_WRITE then wcount := wcount + 1; else rcount := rcount + 1; endif;
  endif;
  read_waiting := rcount != 0;
  turn_done := turn_cas >= BURST_LIMIT | turn_long;
  if write_mode then
    next_mode := !(rt_elig_q | wcount = 0 | (read_claim_q & turn_done) |
                   (!wr_hold_q & read_waiting & wcount <= WQ_LOW));
  else
    next_mode := !rt_elig_q & wcount != 0 & !(read_claim_q & !turn_done) &
                 (wr_hold_q | wcount >= WQ_HIGH | !read_waiting);
  endif;
  mode_cas := issue_q.cas_valid & issue_q.cas_write = write_mode;

  ---------------------------------------------------------------------------
  -- New entry: slot, row-hit bit and dependency in its second clock
  ---------------------------------------------------------------------------
  if newq.valid then
    placed := false;
    alloc_slot := 0;
    for s: slot_t do
      if !placed & !e_valid(newq.kind = K_WRITE, s) then alloc_slot := s; placed := true; endif;
    end;
    alloc_hit := open[newq.bank] & open_row[newq.bank] = newq.row;
    if HIT_FROM_COMMAND & issue_q.row_valid & issue_q.row_bank = newq.bank then
      alloc_hit := !issue_q.row_pre & issue_q.row_row = newq.row;
    endif;
    alloc_dep := 0;
    if newq.kind != K_WRITE then
      for s: slot_t do
        if wq[s].valid & wq[s].bank = newq.bank & wq[s].row = newq.row then
          if !(DEP_MASK_ISSUING & leaving(true, s)) then alloc_dep := s + 1; endif;
        endif;
      end;
    endif;
  endif;

  ---------------------------------------------------------------------------
  -- Tables follow the registered choice
  ---------------------------------------------------------------------------
  if issue_q.cas_valid & !run_done[issue_q.cas_bank] then
    if RUN_COUNTS_CAS & run_cas[issue_q.cas_bank] + 1 >= MIN_RUN then
      run_done[issue_q.cas_bank] := true;
      run_cas[issue_q.cas_bank] := 0;
    elsif run_cas[issue_q.cas_bank] + 1 < MIN_RUN then
      run_cas[issue_q.cas_bank] := run_cas[issue_q.cas_bank] + 1;
    endif;
  endif;
  if event = E_RUN_0 | event = E_RUN_1 then
    -- RunClocks since the ACT
    b2 := (event = E_RUN_1) ? 1 : 0;
    run_done[b2] := true;
    run_cas[b2] := 0;
  endif;
  if issue_q.cas_valid then
    if issue_q.cas_write then
      undefine wq[issue_q.cas_slot];
      wq[issue_q.cas_slot].valid := false;
      for r: slot_t do
        if rq[r].valid & rq[r].dep = issue_q.cas_slot + 1 then rq[r].dep := 0; endif;
      end;
    else
      undefine rq[issue_q.cas_slot];
      rq[issue_q.cas_slot].valid := false;
    endif;
  endif;

  if issue_q.row_valid then
    if issue_q.row_pre then
      -- The run of a closed bank is never read, so it is cleared to keep
      -- the states down
      open[issue_q.row_bank] := false;
      undefine open_row[issue_q.row_bank];
      run_done[issue_q.row_bank] := false;
    else
      open[issue_q.row_bank] := true;
      open_row[issue_q.row_bank] := issue_q.row_row;
      run_done[issue_q.row_bank] := false;
    endif;
    run_cas[issue_q.row_bank] := 0;
    for s: slot_t do
      if rq[s].valid & rq[s].bank = issue_q.row_bank then
        rq[s].hit := !issue_q.row_pre & rq[s].row = issue_q.row_row;
      endif;
      if wq[s].valid & wq[s].bank = issue_q.row_bank then
        wq[s].hit := !issue_q.row_pre & wq[s].row = issue_q.row_row;
      endif;
    end;
  endif;

  -- Age limits pass in age order
  if event = E_READ_AGE | event = E_WRITE_AGE then
    found := false;
    best := 0;
    for s: slot_t do
      e := ent(event = E_WRITE_AGE, s);
      if e.valid & !e.expired & (!found | e.id < e_id(event = E_WRITE_AGE, best)) then
        found := true;
        best := s;
      endif;
    end;
    if found then
      if event = E_WRITE_AGE then wq[best].expired := true; else rq[best].expired := true; endif;
    endif;
  endif;

  -- Queue write, into the lowest free slot
  if newq.valid then
    undefine e;
    e.valid := true;
    e.id := newq.id;
    e.bank := newq.bank;
    e.row := newq.row;
    e.rt := newq.kind = K_RT_READ;
    e.expired := false;
    e.hit := alloc_hit;
    e.passed := 0;
    e.holders := 0;
    e.own := 0;
    if e.rt then
      -- An age holder of the bank in the clock of the queue write counts
      if next_holder[e.bank].valid & !next_holder[e.bank].rt then e.own := 1; endif;
      e.holders := e.own;
      if WINDOW_FROM_AHEAD then
        for s: slot_t do
          if rq[s].valid & rq[s].rt & rq[s].bank = e.bank & !done[rq[s].id] then
            e.holders := rq[s].own;
          endif;
        end;
      endif;
    endif;
    if newq.kind = K_WRITE then
      e.dep := 0;
      e.ghost_dep := 0;
      wq[alloc_slot] := e;
    else
      e.dep := alloc_dep;
      e.ghost_dep := alloc_ghost;
      rq[alloc_slot] := e;
    endif;
  endif;

  ---------------------------------------------------------------------------
  -- Registers
  ---------------------------------------------------------------------------
  for b: bank_t do

    if granted[b] | !next_holder[b].valid then
      held_for[b] := 0;
    elsif held_for[b] < 2 then
      held_for[b] := held_for[b] + 1;
    endif;
    if granted[b] | !next_holder[b].valid | next_holder[b].rt then
      ahead[b] := 0;
    endif;
  end;
  rt_ends := next_ends;
  rt_want := next_rt_want;
  prev_holder := holder;
  holder := next_holder;
  rt_req := next_rt;
  rd_exp := next_rd;
  wr_exp := next_wr;

  if next_mode != write_mode then
    turn_cas := 0;
    turn_long := false;
  else
    if mode_cas & !turn_done & turn_cas < BURST_LIMIT then turn_cas := turn_cas + 1; endif;
    if bound then turn_long := true; endif;
  endif;
  write_mode := next_mode;
  rt_elig_q := rt_elig_i;
  read_claim_q := rd_expired_i | (wr_expired_i & rd_free_i);
  wr_hold_q := wr_hold_i | (rd_expired_i & wr_free_i);

  sum_bank := next_sum;
  cas_rd := next_cas_rd;
  cas_wr := next_cas_wr;
  row_rd := next_row_rd;
  row_wr := next_row_wr;

  undefine issue_q;
  issue_q.cas_valid := cas_valid;
  if cas_valid then
    issue_q.cas_write := cas_write;
    issue_q.cas_slot := cas_c.slot;
    issue_q.cas_bank := cas_bank;
  endif;
  issue_q.row_valid := row_valid;
  if row_valid then
    issue_q.row_pre := !row_new & row_c.pre;
    issue_q.row_bank := row_bank;
    issue_q.row_row := row_row;
  endif;

  -- Request admitted by map_arb
  undefine next_new;
  next_new.valid := new_kind != K_NONE;
  if new_kind != K_NONE then
    next_id := next_id + 1;
    if MIXED & new_bank = 0 then first_sent := first_sent + 1; endif;
    if SIDE_REQUESTS < REQUESTS & new_bank = 1 then side_sent := side_sent + 1; endif;
    next_new.kind := new_kind;
    next_new.bank := new_bank;
    next_new.row := new_row;
    next_new.id := next_id;
    next_new.closed := !open[new_bank] & !(SKIP_TOUCHED & touched(new_bank));
    next_new.held := holder[new_bank].valid;
    next_new.need_rd := sum_bank[new_bank].need_rd;
    next_new.need_wr := sum_bank[new_bank].need_wr;
  endif;
  newq := next_new;

  if next_id = REQUESTS & queue_count(false) = 0 & queue_count(true) = 0 & !newq.valid then
    tick := !tick;
  endif;
  guard_facts();
end;
end;

-- =============================================================================
-- Start state and properties
-- =============================================================================

startstate
begin
  for s: slot_t do
    undefine rq[s];
    rq[s].valid := false;
    undefine wq[s];
    wq[s].valid := false;
  end;
  for b: bank_t do
    open[b] := false;
    undefine open_row[b];
    clear_cand(cas_rd[b]);
    clear_cand(cas_wr[b]);
    clear_cand(row_rd[b]);
    clear_cand(row_wr[b]);
    undefine holder[b];
    holder[b].valid := false;
    undefine prev_holder[b];
    prev_holder[b].valid := false;
    rt_ends[b] := 0;
    rt_want[b] := false;
    run_done[b] := false;
    run_cas[b] := 0;
    ahead[b] := 0;
    sum_bank[b].need_rd := false;
    sum_bank[b].need_wr := false;
    sum_bank[b].hit_rd := false;
    sum_bank[b].hit_wr := false;
    held_for[b] := 0;
  end;
  undefine newq;
  newq.valid := false;
  undefine issue_q;
  issue_q.cas_valid := false;
  issue_q.row_valid := false;
  undefine rt_req;
  rt_req.valid := false;
  undefine rd_exp;
  rd_exp.valid := false;
  undefine wr_exp;
  wr_exp.valid := false;
  turn_write := false;
  write_mode := false;
  rt_elig_q := false;
  read_claim_q := false;
  wr_hold_q := false;
  turn_cas := 0;
  turn_long := false;
  next_id := 0;
  side_sent := 0;
  first_sent := 0;
  for i: id_t do done[i] := false; end;
  tick := false;
  guard_facts();
end;

invariant "row-hit bit matches the bank table"
  forall s: slot_t do
    (!rq[s].valid | rq[s].hit = (open[rq[s].bank] & open_row[rq[s].bank] = rq[s].row)) &
    (!wq[s].valid | wq[s].hit = (open[wq[s].bank] & open_row[wq[s].bank] = wq[s].row))
  end;

invariant "read dependency names the queued write of its line"
  forall r: slot_t do
    !rq[r].valid |
    (rq[r].dep = 0 & (rq[r].ghost_dep = 0 | done[rq[r].ghost_dep])) |
    (rq[r].dep != 0 & wq[rq[r].dep - 1].valid & wq[rq[r].dep - 1].id = rq[r].ghost_dep)
  end;

invariant "holder is a queued entry of its bank"
  forall b: bank_t do
    !holder[b].valid |
    (e_valid(holder[b].write, holder[b].slot) & e_bank(holder[b].write, holder[b].slot) = b &
     (!holder[b].rt | rq[holder[b].slot].rt))
  end;

invariant "one age reservation per rank besides a handover"
  !(holder[0].valid & !holder[0].rt & !holder[0].handed &
    holder[1].valid & !holder[1].rt & !holder[1].handed);

-- Spacing: a real-time reservation ends in this clock while an expired entry
-- is offered for its bank
function rt_end_offered(handover: boolean): boolean;
var b: bank_t;
begin
  if !(issue_q.cas_valid & !issue_q.cas_write) then return false; endif;
  b := issue_q.cas_bank;
  if !(holder[b].valid & holder[b].rt & holder[b].slot = issue_q.cas_slot) then return false; endif;
  if (rt_ends[b] + 1 >= RT_MAX_LINES) != handover then return false; endif;
  return (rd_exp.valid & rq[rd_exp.slot].bank = b & rd_exp.slot != issue_q.cas_slot) |
         (wr_exp.valid & wq[wr_exp.slot].bank = b);
end;

cover "real-time reservation ends without a handover while an expired entry is offered"
  !COVER_SPACING | rt_end_offered(false);

cover "real-time reservation ends with a handover"
  !COVER_HANDOVER | rt_end_offered(true);

cover "handover while the rank holds an age reservation of the other bank"
  !COVER_PAST_LIMIT |
  (rt_end_offered(true) &
   exists b: bank_t do
     b != issue_q.cas_bank & holder[b].valid & !holder[b].rt
   end);

