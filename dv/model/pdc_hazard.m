-- =============================================================================
-- pdc_hazard.m : same-line hazard protocol, two ports and one line
-- =============================================================================

-- =============================================================================
-- Sizes and switches
-- =============================================================================

const
  PORTS:       2;
  WRITES:      3;     -- write transactions in a run, over all ports
  READS:       2;     -- read transactions in a run, per port
  LANES:       2;     -- byte groups of the line; a partial write sets lane 0
  BUFFER:      2;     -- write-buffer lines per port
  QUEUE:       2;     -- write-queue entries, one more than the rule allows
  FLIGHT:      3;     -- in-flight read tags

  -- With STREAM set the writes go on for ever, each number taken again once
  -- its write is done, and no data is kept. After its first lookup a write
  -- may then be passed by the write ahead of it in the write path and by
  -- one write of every other port parked before it.
  STREAM:         false;
  OVERTAKE_LIMIT: PORTS - 1;

  -- Protocol switches. The shipped design sets all of them; model.mk clears
  -- one at a time to replay the counterexamples of "Plasencia-DDRC
  -- Protocol Models", section 4.2.
  WRITE_HOLD:       true;   -- a write that meets a queued write is held
  IN_SPLIT_COMPARE: true;   -- the lookup also compares the line being written
  READ_DEPENDS:     true;   -- a read that meets a queued write waits for it
  RETRY_LOOKS_UP:   true;   -- a released parked write repeats its lookup
  PARK_ORDER:       true;   -- writes of the line go on in park order
  PARK_ON_YIELD:    true;   -- a held write that gives way parks, not retries

type
  port_t:  0..PORTS-1;
  wid_t:   0..WRITES;       -- 0 is the data present at reset
  lane_t:  0..LANES-1;
  qidx_t:  0..QUEUE-1;
  fidx_t:  0..FLIGHT-1;
  count_t: 0..FLIGHT;
  seq_t:   0..WRITES;
  data_t:  array [lane_t] of wid_t;
  wmask_t: array [wid_t] of boolean;

  write_state_t: enum { W_NONE, W_PRESENTED, W_QUEUED, W_DONE };
  read_state_t:  enum { R_IDLE, R_PRESENTED, R_WAITING };
  merge_state_t: enum { M_FREE, M_READING, M_FILLED };
  park_state_t:  enum { P_NONE, P_PARKED, P_RELEASED };

  write_t: record
    state:   write_state_t;
    port:    port_t;
    partial: boolean;
    seq:     seq_t;         -- order of its WRITE at the DRAM
    before:  wmask_t;       -- writes answered before its AW
    looked:  boolean;       -- has entered the lookup stage
    behind:  wmask_t;       -- parked writes at its first lookup
    passed:  0..OVERTAKE_LIMIT;
  end;

  port_rec_t: record
    rd:         read_state_t;
    rd_left:    0..READS;
    rd_before:  wmask_t;    -- writes answered before the AR
    wr_present: wid_t;      -- write on the request channel, 0 for none
    buffered:   0..BUFFER;  -- write-buffer lines in use
    park:       park_state_t;
    ranked:     boolean;
    older:      array [port_t] of boolean;
  end;

  wq_entry_t: record
    valid: boolean;
    wid:   wid_t;
    merged: boolean;
  end;

  rq_entry_t: record
    valid: boolean;
    dep:   wid_t;           -- queued write it waits for, 0 for none
  end;

  flight_t: record
    to_merge: boolean;
    port:     port_t;
    data:     data_t;
  end;

var
  -- Ports and transactions
  ports:      array [port_t] of port_rec_t;
  writes:     array [wid_t] of write_t;
  next_wid:   wid_t;

  -- map_arb: lookup stage and write stage
  lk_valid:   boolean;
  lk_wid:     wid_t;
  wb_valid:   boolean;
  wb_wid:     wid_t;

  -- Scheduler queues and merge slot
  wq:         array [qidx_t] of wq_entry_t;
  rq:         array [port_t] of rq_entry_t;
  merge:      merge_state_t;
  merge_wid:  wid_t;
  merge_data: data_t;

  -- DRAM and the in-flight read FIFO
  mem:        data_t;
  mem_seq:    seq_t;
  flight:     array [fidx_t] of flight_t;
  flight_n:   count_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function answered(): wmask_t;
var mask: wmask_t;
begin
  for w: wid_t do
    mask[w] := (w != 0) & (writes[w].state = W_QUEUED | writes[w].state = W_DONE);
  end;
  return mask;
end;

function writes_lane(w: wid_t; l: lane_t): boolean;
begin
  if w = 0 then return false; endif;
  return l = 0 | !writes[w].partial;
end;

-- Lowest write number free for a new AW in a stream run
function free_wid(): wid_t;
var found: wid_t;
begin
  found := 0;
  for w: wid_t do
    if found = 0 & w != 0 & (writes[w].state = W_NONE | writes[w].state = W_DONE) then
      found := w;
    endif;
  end;
  return found;
end;

function wq_holds_line(): boolean;
begin
  return exists i: qidx_t do wq[i].valid end;
end;

function wq_wid(): wid_t;
var found: wid_t;
begin
  found := 0;
  for i: qidx_t do
    if wq[i].valid then found := wq[i].wid; endif;
  end;
  return found;
end;

-- A port waits for the lookup stage with a write that is neither parked nor
-- in a stage
function waiting(p: port_t): boolean;
var w: wid_t;
begin
  w := ports[p].wr_present;
  return w != 0 & ports[p].park = P_NONE & !(lk_valid & lk_wid = w) & !(wb_valid & wb_wid = w);
end;

function any_waiting(): boolean;
begin
  return exists p: port_t do waiting(p) end;
end;

function any_released(): boolean;
begin
  return exists p: port_t do ports[p].park = P_RELEASED end;
end;

-- No other port in the same park state parked before p
function oldest(p: port_t): boolean;
begin
  return forall q: port_t do
    q = p | ports[q].park != ports[p].park | !ports[q].older[p]
  end;
end;

-- A port parked or released on the line parked before the lookup's port
function ahead(): boolean;
var g: port_t;
begin
  g := writes[lk_wid].port;
  return exists q: port_t do
    q != g & ports[q].park != P_NONE & (!ports[g].ranked | ports[q].older[g])
  end;
end;

procedure join_rank(p: port_t);
begin
  if !ports[p].ranked then
    ports[p].ranked := true;
    for q: port_t do
      ports[p].older[q] := false;
      if q != p then ports[q].older[p] := ports[q].ranked; endif;
    end;
  endif;
end;

procedure leave_rank(p: port_t);
begin
  ports[p].ranked := false;
  for q: port_t do
    ports[p].older[q] := false;
    ports[q].older[p] := false;
  end;
end;

procedure flight_push(to_merge: boolean; p: port_t);
begin
  assert flight_n < FLIGHT "in-flight read FIFO overflow";
  flight[flight_n].to_merge := to_merge;
  flight[flight_n].port := p;
  flight[flight_n].data := mem;
  flight_n := flight_n + 1;
end;

procedure flight_pop();
begin
  for i: fidx_t do
    if i + 1 < flight_n then
      flight[i] := flight[i + 1];
    endif;
  end;
  flight_n := flight_n - 1;
  undefine flight[flight_n];
end;

-- Every lane returns the newest write answered before the AR, or a later one
procedure check_read(p: port_t; data: data_t);
var v: wid_t;
begin
  for l: lane_t do
    v := data[l];
    assert v = 0 | writes_lane(v, l) "read returned bytes no write put there";
    for w: wid_t do
      if ports[p].rd_before[w] & writes_lane(w, l) then
        assert writes[w].state = W_DONE "read passed a write answered before its AR";
        assert v != 0 "read returned reset data over an answered write";
        assert writes[v].seq >= writes[w].seq "read returned data older than an answered write";
      endif;
    end;
  end;
end;

procedure queue_write(w: wid_t);
var placed: boolean;
begin
  placed := false;
  for i: qidx_t do
    if !placed & !wq[i].valid then
      wq[i].valid := true;
      wq[i].wid := w;
      wq[i].merged := false;
      placed := true;
    endif;
  end;
  assert placed "write queue overflow";
  if writes[w].state != W_PRESENTED then
    error "queue write of a write that is not presented";
  endif;
  for v: wid_t do
    if STREAM & v != 0 & v != w & writes[v].state = W_PRESENTED & writes[v].looked &
       writes[v].port != writes[w].port then
      if writes[v].passed = OVERTAKE_LIMIT then
        error "write passed more than OVERTAKE_LIMIT times after its first lookup";
      endif;
      writes[v].passed := writes[v].passed + 1;
    endif;
  end;
  for v: wid_t do
    if writes[w].behind[v] & writes[v].state = W_PRESENTED then
      error "write passed an older parked write of its line";
    endif;
  end;
  writes[w].state := W_QUEUED;
  ports[writes[w].port].wr_present := 0;
end;

-- =============================================================================
-- Ports
-- =============================================================================

ruleset p: port_t do

  rule "AR"
    ports[p].rd = R_IDLE & ports[p].rd_left > 0
  ==>
  begin
    ports[p].rd := R_PRESENTED;
    ports[p].rd_left := ports[p].rd_left - 1;
    ports[p].rd_before := answered();
  end;

  ruleset partial: boolean do
    rule "AW and W"
      ports[p].wr_present = 0 & ports[p].buffered < BUFFER &
      (STREAM ? free_wid() != 0 : next_wid < WRITES)
    ==>
    var w: wid_t;
    begin
      if STREAM then
        -- A number taken again leaves every mask that named its old write
        w := free_wid();
        for v: wid_t do
          writes[v].before[w] := false;
          writes[v].behind[w] := false;
        end;
      else
        next_wid := next_wid + 1;
        w := next_wid;
      endif;
      writes[w].state := W_PRESENTED;
      writes[w].port := p;
      writes[w].partial := partial;
      writes[w].seq := 0;
      writes[w].before := answered();
      writes[w].looked := false;
      writes[w].passed := 0;
      for v: wid_t do writes[w].behind[v] := false; end;
      ports[p].wr_present := w;
      ports[p].buffered := ports[p].buffered + 1;
    end;
  end;

  -- map_arb: read admission, with its dependency on a queued write
  rule "read admitted"
    ports[p].rd = R_PRESENTED
  ==>
  begin
    if rq[p].valid then error "read queue entry of port already in use"; endif;
    rq[p].valid := true;
    rq[p].dep := 0;
    if READ_DEPENDS then rq[p].dep := wq_wid(); endif;
    ports[p].rd := R_WAITING;
  end;

  -- map_arb: a presented write enters the lookup stage. With the park
  -- order, released writes go first, oldest first, and a parked write is
  -- taken, oldest first, only when no other port waits.
  rule "write to lookup"
    !lk_valid &
    (PARK_ORDER ->
       ((ports[p].park = P_RELEASED & oldest(p)) |
        (waiting(p) & !any_released()) |
        (ports[p].park = P_PARKED & oldest(p) & !any_released() & !any_waiting()))) &
    (!PARK_ORDER ->
       (waiting(p) | (ports[p].park = P_PARKED & !any_waiting())))
  ==>
  var w: wid_t;
  begin
    w := ports[p].wr_present;
    if !writes[w].looked then
      writes[w].looked := true;
      for v: wid_t do
        writes[w].behind[v] := v != 0 & writes[v].state = W_PRESENTED &
          writes[v].port != p & ports[writes[v].port].park != P_NONE;
      end;
    endif;
    lk_valid := true;
    lk_wid := w;
    ports[p].park := P_NONE;
  end;

  -- Without the repeated lookup, a released write goes straight to the write
  -- stage
  rule "released write to write stage"
    !RETRY_LOOKS_UP & ports[p].park = P_RELEASED & !wb_valid
  ==>
  begin
    wb_valid := true;
    wb_wid := ports[p].wr_present;
    ports[p].park := P_NONE;
  end;

  -- Scheduler: READ of a read with no open dependency
  rule "READ"
    rq[p].valid & rq[p].dep = 0 & flight_n < FLIGHT
  ==>
  begin
    flight_push(false, p);
    rq[p].valid := false;
    undefine rq[p].dep;
  end;

end;

-- =============================================================================
-- map_arb write path
-- =============================================================================

-- The lookup is evaluated on the state of this clock. When the write stage
-- writes its last burst in the same clock, the held line moves up behind it.
function lookup_hit(): boolean;
begin
  return (WRITE_HOLD & wq_holds_line()) | (IN_SPLIT_COMPARE & wb_valid);
end;

rule "lookup moves to empty write stage"
  lk_valid & !wb_valid & !lookup_hit() & !(PARK_ORDER & ahead())
==>
begin
  leave_rank(writes[lk_wid].port);
  wb_valid := true;
  wb_wid := lk_wid;
  lk_valid := false;
  undefine lk_wid;
end;

-- A held lookup gives way to a waiting port and parks. With the park order
-- it also parks behind an older write of its line.
rule "lookup parks"
  lk_valid & lookup_hit() &
  (any_waiting() | (PARK_ORDER & (any_released() | ahead())))
==>
var g: port_t;
begin
  g := writes[lk_wid].port;
  if PARK_ON_YIELD then
    ports[g].park := P_PARKED;
    if PARK_ORDER then join_rank(g); endif;
  endif;
  lk_valid := false;
  undefine lk_wid;
end;

-- A miss behind an older write of the line gives way to it
rule "lookup yields"
  PARK_ORDER & lk_valid & !lookup_hit() & ahead()
==>
var g: port_t;
begin
  g := writes[lk_wid].port;
  ports[g].park := P_RELEASED;
  join_rank(g);
  lk_valid := false;
  undefine lk_wid;
end;

rule "queue write, B response"
  wb_valid
==>
var move: boolean;
begin
  move := lk_valid & !lookup_hit() & !(PARK_ORDER & ahead());
  queue_write(wb_wid);
  if move then
    leave_rank(writes[lk_wid].port);
    wb_wid := lk_wid;
    lk_valid := false;
    undefine lk_wid;
  else
    wb_valid := false;
    undefine wb_wid;
  endif;
end;

-- =============================================================================
-- Scheduler write drain and merge
-- =============================================================================

ruleset i: qidx_t do

  rule "merge READ"
    wq[i].valid & writes[wq[i].wid].partial & !wq[i].merged & merge = M_FREE &
    flight_n < FLIGHT
  ==>
  begin
    merge := M_READING;
    merge_wid := wq[i].wid;
    flight_push(true, 0);
  end;

  rule "WRITE"
    wq[i].valid & (!writes[wq[i].wid].partial | wq[i].merged)
  ==>
  var w: wid_t;
  begin
    w := wq[i].wid;
    if writes[w].state != W_QUEUED then error "WRITE of a write that is not queued"; endif;
    for v: wid_t do
      if writes[w].before[v] & writes[v].state != W_DONE then
        error "WRITE overtook a write answered before its AW";
      endif;
    end;

    -- A partial write fills lane 1 from its merge slot. A stream run keeps
    -- no data.
    if !STREAM then mem[0] := w; endif;
    if writes[w].partial then
      if merge != M_FILLED | merge_wid != w then error "partial WRITE without its merge data"; endif;
      if !STREAM then mem[1] := merge_data[1]; endif;
      merge := M_FREE;
      undefine merge_wid;
      undefine merge_data;
    elsif !STREAM then
      mem[1] := w;
    endif;

    writes[w].state := W_DONE;
    if !STREAM then
      mem_seq := mem_seq + 1;
      writes[w].seq := mem_seq;
    endif;
    undefine writes[w].passed;
    ports[writes[w].port].buffered := ports[writes[w].port].buffered - 1;
    for p: port_t do
      if rq[p].valid & rq[p].dep = w then rq[p].dep := 0; endif;
      if ports[p].park = P_PARKED then
        ports[p].park := (RETRY_LOOKS_UP & !PARK_ORDER) ? P_NONE : P_RELEASED;
      endif;
    end;
    wq[i].valid := false;
    undefine wq[i].wid;
    undefine wq[i].merged;
  end;

end;

-- =============================================================================
-- Read return
-- =============================================================================

rule "read data"
  flight_n > 0
==>
var head: flight_t;
begin
  head := flight[0];
  flight_pop();
  if head.to_merge then
    if merge != M_READING then error "merge data with no merge READ open"; endif;
    merge := M_FILLED;
    merge_data := head.data;
    for i: qidx_t do
      if wq[i].valid & wq[i].wid = merge_wid then wq[i].merged := true; endif;
    end;
  else
    if ports[head.port].rd != R_WAITING then error "read data for a port not waiting"; endif;
    check_read(head.port, head.data);
    ports[head.port].rd := R_IDLE;
    undefine ports[head.port].rd_before;
  endif;
end;

-- =============================================================================
-- Start state and properties
-- =============================================================================

startstate
begin
  for p: port_t do
    ports[p].rd := R_IDLE;
    ports[p].rd_left := READS;
    undefine ports[p].rd_before;
    ports[p].wr_present := 0;
    ports[p].buffered := 0;
    ports[p].park := P_NONE;
    ports[p].ranked := false;
    for q: port_t do ports[p].older[q] := false; end;
    rq[p].valid := false;
    undefine rq[p].dep;
  end;
  for w: wid_t do
    writes[w].state := W_NONE;
    undefine writes[w].port;
    undefine writes[w].partial;
    writes[w].seq := 0;
    undefine writes[w].before;
    writes[w].looked := false;
    for v: wid_t do writes[w].behind[v] := false; end;
    undefine writes[w].passed;
  end;
  next_wid := 0;
  lk_valid := false;
  undefine lk_wid;
  wb_valid := false;
  undefine wb_wid;
  for i: qidx_t do
    wq[i].valid := false;
    undefine wq[i].wid;
    undefine wq[i].merged;
  end;
  merge := M_FREE;
  undefine merge_wid;
  undefine merge_data;
  for l: lane_t do mem[l] := 0; end;
  mem_seq := 0;
  undefine flight;
  flight_n := 0;
end;

invariant "at most one queued write per line"
  forall i: qidx_t do forall j: qidx_t do
    (i = j | !wq[i].valid | !wq[j].valid)
  end end;

invariant "merge slot belongs to a queued partial write"
  merge = M_FREE |
  exists i: qidx_t do wq[i].valid & wq[i].wid = merge_wid & writes[merge_wid].partial end;

invariant "read dependency names the queued write"
  forall p: port_t do
    !rq[p].valid | isundefined(rq[p].dep) | rq[p].dep = 0 |
    exists i: qidx_t do wq[i].valid & wq[i].wid = rq[p].dep end
  end;

invariant "a parked write is presented and in neither stage"
  forall p: port_t do
    ports[p].park = P_NONE |
    (ports[p].wr_present != 0 &
     !(lk_valid & lk_wid = ports[p].wr_present) &
     !(wb_valid & wb_wid = ports[p].wr_present))
  end;

liveness "every transaction completes"
  (STREAM | next_wid = WRITES) &
  (forall w: wid_t do
     w = 0 | writes[w].state = W_DONE | (STREAM & writes[w].state = W_NONE)
   end) &
  (forall p: port_t do ports[p].rd = R_IDLE & ports[p].rd_left = 0 end);
