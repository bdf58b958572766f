// =============================================================================
// tb_sched_tests.svh : directed and random tests of the scheduler bench
// =============================================================================

// =============================================================================
// Background traffic
// =============================================================================

bit stream_on = 1'b0;
bit refresh_on = 1'b0;

// Best-effort row hits to one bank, one every four clocks
task automatic hit_stream(dram_addr_t addr);
  int col;
  col = 64;
  while (stream_on) begin
    dram_addr_t a;
    a     = addr;
    a.col = BurstColWidth'(col);
    col   = (col + 1) % 128;
    if (pending.size() < 2) void'(push_request(1'b0, 1'b0, 1'b0, a));
    clocks(4);
  end
endtask

// Writes that keep the write queue at its high watermark
task automatic write_stream();
  while (stream_on) begin
    if (int'(wq_count) + pending.size() < QUEUE_DEPTH - 2 && free_ids.size() > 8) begin
      dram_addr_t a;
      a = random_addr(2, BankGroups, 2);
      if (!write_outstanding(a)) void'(push_request(1'b1, 1'b0, 1'b0, a));
    end
    retire_issued();
    clocks(1);
  end
endtask

// Reads held in one bank so that a read is always waiting
function automatic void park_reads(dram_addr_t addr, int count);
  force_off_rd[bank_of(addr)] = 1'b1;
  for (int i = 0; i < count; i++) begin
    dram_addr_t a;
    a     = addr;
    a.col = BurstColWidth'(100 + i);
    void'(push_request(1'b0, 1'b0, 1'b0, a));
  end
endfunction

// =============================================================================
// Mode history
// =============================================================================


function automatic bit mode_held(longint from, longint upto);
  longint first;
  first = -1;
  for (longint t = from; t <= upto; t++) begin
    if (mode_hist.exists(t) && mode_hist[t]) begin
      first = t;
      break;
    end
  end
  if (first < 0) return 1'b0;
  for (longint t = first; t <= upto; t++) begin
    if (!mode_hist[t]) return 1'b0;
  end
  return 1'b1;
endfunction

// =============================================================================
// R9: ACT of a new read in the clock after its queue write
// =============================================================================

task automatic test_act_clock2();
  int         id;
  bit         seen;
  dram_addr_t a;
  begin_test("R9 ACT in clock 2");
  reset_all();
  a  = make_addr(0, 0, 1, 7, 3);
  id = push_request(1'b0, 1'b0, 1'b0, a);
  wait_issue(id, 100, "read");
  seen = 1'b0;
  foreach (row_log[i]) begin
    if (row_log[i].op == CMD_ACT && row_log[i].bank == bank_of(
            a
        ) && row_log[i].row == 7 && row_log[i].t == ents[id].t_enq + 1) begin
      seen = 1'b1;
    end
  end
  if (!seen) fail("ACT not in the clock after the queue write");
  drain(200, "R9");
  end_test("R9 ACT in clock 2");
endtask

// =============================================================================
// R3: entry written in the clock of a PRE to its bank
// =============================================================================

task automatic test_stale_hit();
  dram_addr_t a;
  dram_addr_t b;
  int         id_b;
  int         id_c;
  longint     t_pre;
  bit         seen;
  begin_test("R3 stale row hit");
  reset_all();
  a = make_addr(0, 1, 2, 5, 0);
  open_row(a);
  clocks(30);
  force_off_now_pre[bank_of(a)] = 1'b1;
  b                             = a;
  b.row                         = 9;
  id_b                          = push_request(1'b0, 1'b0, 1'b0, b);
  clocks(12);

  // The old-row read is written in the clock the PRE issues
  a.col             = 7;
  id_c              = push_request(1'b0, 1'b0, 1'b0, a);
  t_pre             = cyc + 1;
  pre_release_bank  = bank_of(a);
  pre_release_cycle = t_pre;
  clocks(4);
  if (ents[id_c].t_enq != t_pre - 1) fail("old-row read not written as planned");
  seen = 1'b0;
  foreach (row_log[i]) begin
    if (row_log[i].op == CMD_PRE && row_log[i].bank == bank_of(a) && row_log[i].t == t_pre) begin
      seen = 1'b1;
    end
  end
  if (!seen) fail("PRE not in the planned clock");
  wait_issue(id_c, DirectedBound, "old-row read");
  wait_issue(id_b, DirectedBound, "new-row read");
  drain(500, "R3");
  end_test("R3 stale row hit");
endtask

// =============================================================================
// R4 and rule 4: real-time read waiting on a write
// =============================================================================

task automatic test_rt_waits_write();
  dram_addr_t park;
  dram_addr_t line;
  int         id_w;
  int         id_r;
  begin_test("R4 real-time read waits on a write");
  reset_all();
  park = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 4);
  line = make_addr(0, 0, 1, 2, 8);
  id_w = push_request(1'b1, 1'b0, 1'b0, line);
  clocks(30);
  if (ents[id_w].issued || status.write_mode) fail("write drained without a reason");
  id_r = push_request(1'b0, 1'b1, 1'b0, line);
  wait_issue(id_r, DirectedBound, "real-time read");
  if (!(issue_time(id_w) >= 0 && issue_time(id_w) < issue_time(id_r))) begin
    fail("real-time read before its write");
  end
  if (!mode_held(ents[id_r].t_enq, issue_time(id_w))) fail("write mode not held for the write");
  force_off_rd[bank_of(park)] = 1'b0;
  drain(500, "R4");
  end_test("R4 real-time read waits on a write");
endtask

task automatic test_urgent_holds_write_mode();
  dram_addr_t park;
  dram_addr_t line;
  int         id_w;
  int         id_r;
  begin_test("Rule 4 urgent write holds write mode");
  reset_all();
  cfg_req.wq_low = 6'd4;
  park           = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 4);
  line                        = make_addr(0, 0, 1, 3, 5);
  force_off_wr[bank_of(line)] = 1'b1;
  id_w                        = push_request(1'b1, 1'b0, 1'b0, line);
  clocks(20);
  id_r = push_request(1'b0, 1'b0, 1'b0, line);
  clocks(40);
  force_off_wr[bank_of(line)] = 1'b0;
  wait_issue(id_w, DirectedBound, "urgent write");
  if (!mode_held(ents[id_r].t_enq, issue_time(id_w))) fail("write mode left before the WRITE");
  begin
    longint first;
    first = -1;
    for (longint t = ents[id_r].t_enq; t < ents[id_r].t_enq + 10; t++) begin
      if (first < 0 && mode_hist.exists(t) && mode_hist[t]) first = t;
    end
    if (first < 0) fail("write mode not entered within 10 clocks of the dependency");
  end
  wait_issue(id_r, DirectedBound, "dependent read");
  force_off_rd[bank_of(park)] = 1'b0;
  drain(500, "Rule 4");
  end_test("Rule 4 urgent write holds write mode");
endtask

// =============================================================================
// R5: merge READs in both modes
// =============================================================================

task automatic test_merge_both_modes();
  int         merges_in_write;
  int         merges_in_read;
  int         id_w;
  dram_addr_t park;
  begin_test("R5 merge READs in both modes");
  reset_all();
  cfg_req.dm_en = 1'b0;
  for (int i = 0; i < 24; i++) begin
    dram_addr_t a;
    a = make_addr(0, i % BankGroups, (i / 2) % 4, i / 8, i);
    void'(push_request(1'b1, 1'b0, 1'b1, a));
  end
  drain(3000, "R5 write drain");
  merges_in_write = 0;
  foreach (cas_log[i]) if (cas_log[i].merge && cas_log[i].write_mode) merges_in_write++;
  if (merges_in_write == 0) fail("no merge READ in write mode");

  reset_all();
  cfg_req.dm_en = 1'b0;
  park          = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 4);
  id_w = push_request(1'b1, 1'b0, 1'b1, make_addr(0, 0, 2, 4, 6));
  clocks(80);
  merges_in_read = 0;
  foreach (cas_log[i]) if (cas_log[i].merge && !cas_log[i].write_mode) merges_in_read++;
  if (merges_in_read == 0) fail("no merge READ in read mode");
  force_off_rd[bank_of(park)] = 1'b0;
  wait_issue(id_w, 2000, "partial write");
  drain(500, "R5 read mode");
  end_test("R5 merge READs in both modes");
endtask

// =============================================================================
// R6: expired entries of one bank
// =============================================================================

task automatic test_age_block();
  dram_addr_t a;
  int         ids  [4];
  int         id_w;
  int         id_r;
  begin_test("R6 age block deadlock");
  reset_all();
  cfg_req.rd_age_limit     = 12'd8;
  a                        = make_addr(0, 1, 0, 3, 0);
  force_off_rd[bank_of(a)] = 1'b1;
  for (int i = 0; i < 4; i++) begin
    a.col  = BurstColWidth'(i);
    ids[i] = push_request(1'b0, 1'b0, 1'b0, a);
  end
  clocks(40);
  force_off_rd[bank_of(a)] = 1'b0;
  foreach (ids[i]) wait_issue(ids[i], DirectedBound, "expired read of one bank");

  // An expired read holds the bank while its write is still queued
  cfg_req.wr_age_limit     = 12'd4095;
  a                        = make_addr(0, 0, 2, 4, 10);
  force_off_wr[bank_of(a)] = 1'b1;
  id_w                     = push_request(1'b1, 1'b0, 1'b0, a);
  id_r                     = push_request(1'b0, 1'b0, 1'b0, a);
  clocks(40);
  force_off_wr[bank_of(a)] = 1'b0;
  wait_issue(id_r, DirectedBound, "expired dependent read");
  if (!(issue_time(id_w) >= 0 && issue_time(id_w) < issue_time(id_r))) begin
    fail("expired read before its write");
  end
  drain(500, "R6");
  end_test("R6 age block deadlock");
endtask

// =============================================================================
// R7 and rule 5: real-time preparation against a row-hit stream
// =============================================================================

function automatic void check_reservation(int bank, logic [15:0] row, longint from, longint upto,
                                          int holder, int exempt);
  foreach (row_log[i]) begin
    if (row_log[i].bank == bank && row_log[i].t > from && row_log[i].t < upto) begin
      if (row_log[i].op == CMD_ACT && row_log[i].row != row) fail("ACT of another row");
    end
  end
  foreach (cas_log[i]) begin
    if (cas_log[i].bank == bank && cas_log[i].t > from && cas_log[i].t <= upto &&
        cas_log[i].id != holder && cas_log[i].id != exempt) begin
      fail($sformatf("CAS of entry %0d inside the reservation", cas_log[i].id));
    end
  end
endfunction

task automatic test_rt_prep(bit with_write);
  dram_addr_t hot;
  dram_addr_t target;
  int         id_r;
  int         id_w;
  string      name;
  name = with_write ? "Rule 5 reservation with its write" : "R7 real-time preparation";
  begin_test(name);
  reset_all();
  hot = make_addr(0, 0, 3, 1, 0);
  open_row(hot);
  stream_on = 1'b1;
  fork
    hit_stream(hot);
  join_none
  clocks(60);
  target = make_addr(0, 0, 3, 6, 20);
  id_w   = -1;
  if (with_write) id_w = push_request(1'b1, 1'b0, 1'b0, target);
  id_r = push_request(1'b0, 1'b1, 1'b0, target);
  wait_issue(id_r, RtPrepBound + (with_write ? 40 : 0), "real-time read");
  if (ents[id_r].issued) begin
    check_reservation(bank_of(target), 6, ents[id_r].t_enq + ReserveSettle, ents[id_r].t_issue,
                      id_r, id_w);
  end
  if (with_write && !(issue_time(id_w) >= 0 && issue_time(id_w) < issue_time(id_r))) begin
    fail("real-time read before its write");
  end
  stream_on = 1'b0;
  clocks(8);
  drain(1000, name);
  end_test(name);
endtask

// =============================================================================
// Rule 1: the holder prepares its bank in either mode
// =============================================================================

task automatic test_holder_prepares();
  dram_addr_t a;
  int         id_r;
  bit         pre_seen;
  bit         act_seen;
  begin_test("Rule 1 holder prepares in write mode");
  reset_all();
  cfg_req.rd_age_limit     = 12'd12;
  cfg_req.wr_age_limit     = 12'd4095;
  a                        = make_addr(0, 1, 1, 1, 0);
  force_off_wr[bank_of(a)] = 1'b1;
  for (int i = 0; i < QUEUE_DEPTH - 2; i++) begin
    a.col = BurstColWidth'(i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b0, a));
  end

  // The read expires while the write turn is still running
  a.row = 2;
  a.col = 90;
  id_r  = push_request(1'b0, 1'b0, 1'b0, a);
  wait_issue(id_r, DirectedBound, "expired read");
  pre_seen = 1'b0;
  act_seen = 1'b0;
  foreach (row_log[i]) begin
    if (row_log[i].bank == bank_of(
            a
        ) && row_log[i].t > ents[id_r].t_enq && row_log[i].t < ents[id_r].t_issue &&
            row_log[i].write_mode) begin
      if (row_log[i].op == CMD_PRE) pre_seen = 1'b1;
      if (row_log[i].op == CMD_ACT && row_log[i].row == 2) act_seen = 1'b1;
    end
  end
  if (!pre_seen || !act_seen) fail("holder PRE and ACT not issued in write mode");
  force_off_wr[bank_of(a)] = 1'b0;
  drain(2000, "Rule 1");
  end_test("Rule 1 holder prepares in write mode");
endtask

// =============================================================================
// Rule 2: the holder's write takes a filled merge slot
// =============================================================================

task automatic test_slot_displacement();
  dram_addr_t park;
  dram_addr_t a;
  int         id_h;
  int         id_r;
  int         waited;
  bit         taken;
  begin_test("Rule 2 merge slot displacement");
  reset_all();
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'd4095;
  park                 = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 2);
  a = make_addr(0, 0, 0, 1, 0);
  for (int i = 0; i < MERGE_SLOTS; i++) begin
    a.col = BurstColWidth'(i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b1, a));
  end
  waited = 0;
  while (waited < 400) begin
    int filled;
    filled = 0;
    for (int s = 0; s < MERGE_SLOTS; s++) if (slot_state[s] == SLOT_FILLED) filled++;
    if (filled == MERGE_SLOTS) break;
    clocks(1);
    waited++;
  end
  if (waited >= 400) fail("merge slots not all filled");
  if (status.write_mode) fail("write mode before the real-time read");
  a    = make_addr(0, 0, 0, 5, 9);
  id_h = push_request(1'b1, 1'b0, 1'b1, a);
  id_r = push_request(1'b0, 1'b1, 1'b0, a);
  wait_issue(id_r, DirectedBound, "real-time read");
  if (displacements == 0) fail("no merge slot displaced");
  taken = 1'b0;
  foreach (displace_log[i]) if (displace_log[i].taker == id_h) taken = 1'b1;
  if (!taken) fail("no merge slot taken by the holder's write");
  if (!(issue_time(id_h) >= 0 && issue_time(id_h) < issue_time(id_r))) begin
    fail("real-time read before its write");
  end
  force_off_rd[bank_of(park)] = 1'b0;
  drain(3000, "Rule 2");
  end_test("Rule 2 merge slot displacement");
endtask

// =============================================================================
// Age holders against their dependency and the merge slots
// =============================================================================

// Wait until every merge slot is filled
task automatic wait_slots_filled(string what);
  int waited;
  waited = 0;
  while (waited < 400) begin
    int filled;
    filled = 0;
    for (int s = 0; s < MERGE_SLOTS; s++) if (slot_state[s] == SLOT_FILLED) filled++;
    if (filled == MERGE_SLOTS) break;
    clocks(1);
    waited++;
  end
  if (waited >= 400) fail($sformatf("merge slots not all filled (%s)", what));
endtask

// An expired read takes the rank's reservation after a full run on the open
// row, and the write it depends on still issues its WRITE
task automatic test_expired_read_dep();
  dram_addr_t a;
  int         ids  [4];
  int         id_w;
  int         id_r;
  begin_test("Expired read with its write on a served row");
  reset_all();
  cfg_req.rd_age_limit = 12'd0;
  cfg_req.wr_age_limit = 12'd4095;
  a                    = make_addr(0, 0, 2, 4, 0);
  for (int i = 0; i < 4; i++) begin
    a.col  = BurstColWidth'((20 + i) << BurstBits);
    ids[i] = push_request(1'b0, 1'b0, 1'b0, a);
  end
  foreach (ids[i]) wait_issue(ids[i], DirectedBound, "row opener");

  a.col                    = BurstColWidth'(10 << BurstBits);
  force_off_wr[bank_of(a)] = 1'b1;
  id_w                     = push_request(1'b1, 1'b0, 1'b0, a);
  clocks(4);
  id_r = push_request(1'b0, 1'b0, 1'b0, a);
  clocks(40);
  if (issue_time(id_r) >= 0) fail("expired read before its write");
  force_off_wr[bank_of(a)] = 1'b0;
  wait_issue(id_r, DirectedBound, "expired dependent read");
  if (!(issue_time(id_w) >= 0 && issue_time(id_w) < issue_time(id_r))) begin
    fail("expired read before its write");
  end
  drain(500, "expired read with its write");
  end_test("Expired read with its write on a served row");
endtask

// The holder's row has hits that cannot issue: a partial write without a
// slot and the read that depends on it. An expired write in another bank
// holds the rank's reservation until the scene is set.
task automatic test_holder_unissuable_hits();
  dram_addr_t park;
  dram_addr_t a;
  int         id_o;
  int         id_p;
  int         id_r;
  int         ids  [MergeSlotsMax];
  begin_test("Age holder closes a row whose hits cannot issue");
  reset_all();
  cfg_req.dm_en               = 1'b0;
  cfg_req.rd_age_limit        = 12'd4095;
  cfg_req.wr_age_limit        = 12'd0;
  park                        = make_addr(0, 1, 3, 1, 0);
  force_off_wr[bank_of(park)] = 1'b1;
  void'(push_request(1'b1, 1'b0, 1'b0, park));
  clocks(8);

  a                        = make_addr(0, 0, 0, 1, 0);
  force_off_wr[bank_of(a)] = 1'b1;
  for (int i = 0; i < MERGE_SLOTS; i++) begin
    a.col  = BurstColWidth'(i << BurstBits);
    ids[i] = push_request(1'b1, 1'b0, 1'b1, a);
  end
  wait_slots_filled("row X");

  // A real-time read opens row Y with one READ
  a    = make_addr(0, 0, 0, 5, 40 << BurstBits);
  id_o = push_request(1'b0, 1'b1, 1'b0, a);
  wait_issue(id_o, DirectedBound, "real-time read of row Y");
  a.col = BurstColWidth'(44 << BurstBits);
  id_p  = push_request(1'b1, 1'b0, 1'b1, a);
  clocks(2);
  id_r = push_request(1'b0, 1'b0, 1'b0, a);
  clocks(4);

  force_off_wr[bank_of(park)] = 1'b0;
  clocks(12);
  force_off_wr[bank_of(a)] = 1'b0;
  wait_issue(ids[0], DirectedBound, "age holder of row X");
  wait_issue(id_r, 2 * DirectedBound, "read of the partial write");
  if (!(issue_time(id_p) >= 0 && issue_time(id_p) < issue_time(id_r))) begin
    fail("read before its partial write");
  end
  drain(3000, "unissuable hits");
  end_test("Age holder closes a row whose hits cannot issue");
endtask

// An expired write becomes the rank's holder while every merge slot is
// filled by expired writes to the open row. An expired read in another bank
// holds the rank's reservation until the slots are filled.
task automatic test_holder_takes_expired_slot();
  dram_addr_t park;
  dram_addr_t a;
  int         id_e;
  int         taken_before;
  begin_test("Expired holder takes a slot from an expired write");
  reset_all();
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'd0;
  cfg_req.wr_age_limit = 12'd0;
  park                 = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 1);
  clocks(8);
  a = make_addr(0, 0, 0, 1, 60 << BurstBits);
  open_row(a);

  a                             = make_addr(0, 0, 0, 5, 9 << BurstBits);
  force_off_now_pre[bank_of(a)] = 1'b1;
  force_off_wr[bank_of(a)]      = 1'b1;
  id_e                          = push_request(1'b1, 1'b0, 1'b1, a);
  clocks(4);
  a = make_addr(0, 0, 0, 1, 0);
  for (int i = 0; i < MERGE_SLOTS; i++) begin
    a.col = BurstColWidth'(i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b1, a));
  end
  wait_slots_filled("row X");
  if (issue_time(id_e) >= 0) fail("older partial write issued early");

  taken_before                = displacements;
  force_off_rd[bank_of(park)] = 1'b0;
  clocks(12);
  force_off_wr[bank_of(a)]      = 1'b0;
  force_off_now_pre[bank_of(a)] = 1'b0;
  wait_issue(id_e, DirectedBound, "expired holder");
  if (displacements == taken_before) fail("no merge slot displaced");
  drain(3000, "expired slot owners");
  end_test("Expired holder takes a slot from an expired write");
endtask

// =============================================================================
// G6 and the privileged writes: merge slots under real-time dependencies
// =============================================================================

// Partial writes of row X take every slot, and their WRITEs are refused. A
// real-time read H of row Y, which depends on a partial write Wh of row Y,
// reserves the bank while the PRE of row X is refused. Real-time reads of
// the slot owners' lines then put every owner in the top class. Once the PRE
// and the WRITEs are allowed, H closes row X, so the owners cannot write, and
// Wh must take a filled slot from one of them. Wh and H must issue within
// DirectedBound of the release, and every entry must drain.
task automatic test_slots_of_reserved_bank();
  dram_addr_t a;
  dram_addr_t line;
  int         bank;
  int         readers   [MergeSlotsMax];
  int         id_w;
  int         id_h;
  longint     t_release;
  bit         taken;
  begin_test("G6 merge slots held by top-class writes");
  reset_all();
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'd4095;
  a                    = make_addr(0, 0, 1, 'h8C13, 0);
  bank                 = bank_of(a);
  force_off_wr[bank]   = 1'b1;
  for (int i = 0; i < MERGE_SLOTS; i++) begin
    a.col = BurstColWidth'(i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b1, a));
  end
  wait_slots_filled("row X");

  // Holder of row Y and its partial write
  force_off_now_pre[bank] = 1'b1;
  line                    = make_addr(0, 0, 1, 'h7F56, 40 << BurstBits);
  id_w                    = push_request(1'b1, 1'b0, 1'b1, line);
  id_h                    = push_request(1'b0, 1'b1, 1'b0, line);
  wait_queued(id_h, 40, "holder H");
  clocks(ReserveSettle);

  // Slot owners join the top class
  for (int i = 0; i < MERGE_SLOTS; i++) begin
    a.col      = BurstColWidth'(i << BurstBits);
    readers[i] = push_request(1'b0, 1'b1, 1'b0, a);
  end
  wait_queued(readers[MERGE_SLOTS-1], 40, "real-time reads of row X");
  clocks(ReserveSettle);
  if (displacements != 0) fail("merge slot taken before the release");
  if (outstanding() != 2 * MERGE_SLOTS + 2) fail("an entry issued before the release");

  t_release               = cyc;
  force_off_now_pre[bank] = 1'b0;
  force_off_wr[bank]      = 1'b0;
  wait_issue(id_w, DirectedBound, "write Wh of the holder");
  wait_issue(id_h, DirectedBound, "holder H");
  if (ents[id_h].issued && !(issue_time(id_w) >= 0 && issue_time(id_w) < issue_time(id_h))) begin
    fail("holder before its write");
  end
  if (ents[id_h].issued && issue_time(id_h) - t_release > DirectedBound) begin
    fail("holder later than DirectedBound after the release");
  end
  taken = 1'b0;
  foreach (displace_log[i]) if (displace_log[i].taker == id_w) taken = 1'b1;
  if (ents[id_w].issued && !taken) fail("Wh issued without taking a filled slot");
  if (ents[id_h].issued) begin
    $display("  Wh issued %0d clocks after the release", issue_time(id_w) - t_release);
    $display("  H issued %0d clocks after the release", issue_time(id_h) - t_release);
  end
  drain(3000, "G6");
  end_test("G6 merge slots held by top-class writes");
endtask

// Every slot but one stays READING under partial writes of a bank outside
// the case, so the two writes of the case have a single slot between them
task automatic hold_slots_but_one(dram_addr_t addr);
  int waited;
  int reading;
  for (int i = 0; i < MERGE_SLOTS - 1; i++) begin
    int id;
    addr.col      = BurstColWidth'(i << BurstBits);
    id            = push_request(1'b1, 1'b0, 1'b1, addr);
    fill_held[id] = 1'b1;
  end
  waited = 0;
  do begin
    reading = 0;
    for (int s = 0; s < MERGE_SLOTS; s++) if (slot_state[s] == SLOT_READING) reading++;
    if (reading == MERGE_SLOTS - 1) break;
    clocks(1);
    waited++;
  end while (waited < 400);
  if (reading != MERGE_SLOTS - 1) fail("merge slots not held");
endtask

function automatic bit has_merged(int id);
  return ents.exists(id) && ents[id].merged;
endfunction

// Displacements of one entry's slot
function automatic int times_displaced(int id);
  int count;
  count = 0;
  foreach (displace_log[i]) if (displace_log[i].owner == id) count++;
  return count;
endfunction

// Partial writes Pa and Pb of banks A and B, with real-time reads Ha and Hb
// that depend on them. Both reservations are held before either merge READ
// is allowed, and both WRITEs are refused for HoldClocks, so the first to
// fill the slot keeps it and the other must wait. The slot is never taken.
task automatic privileged_pair_early(dram_addr_t line_a, dram_addr_t line_b, dram_addr_t park);
  localparam int unsigned HoldClocks = 150;
  int bank_a;
  int bank_b;
  int id_pa;
  int id_pb;
  int id_ha;
  int id_hb;
  int slot_a;
  int slot_b;
  reset_all();
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'd4095;
  bank_a               = bank_of(line_a);
  bank_b               = bank_of(line_b);
  hold_slots_but_one(park);

  force_off_rd[bank_a] = 1'b1;
  force_off_rd[bank_b] = 1'b1;
  force_off_wr[bank_a] = 1'b1;
  force_off_wr[bank_b] = 1'b1;
  id_pa                = push_request(1'b1, 1'b0, 1'b1, line_a);
  id_ha                = push_request(1'b0, 1'b1, 1'b0, line_a);
  id_pb                = push_request(1'b1, 1'b0, 1'b1, line_b);
  id_hb                = push_request(1'b0, 1'b1, 1'b0, line_b);
  wait_queued(id_hb, 40, "Hb");
  clocks(ReserveSettle);
  force_off_rd[bank_a] = 1'b0;
  force_off_rd[bank_b] = 1'b0;
  clocks(HoldClocks);

  // One write owns the slot, and the other waits
  slot_a = ents[id_pa].slot;
  slot_b = ents[id_pb].slot;
  if (slot_a >= 0 && slot_b >= 0) fail("both writes own a slot");
  if (slot_a < 0 && slot_b < 0) fail("neither write owns the slot");

  force_off_wr[bank_a] = 1'b0;
  force_off_wr[bank_b] = 1'b0;
  wait_issue(id_pa, DirectedBound, "Pa");
  wait_issue(id_pb, DirectedBound, "Pb");
  wait_issue(id_ha, DirectedBound, "Ha");
  wait_issue(id_hb, DirectedBound, "Hb");
  if (slot_a < 0) slot_a = ents[id_pa].slot;
  if (slot_b < 0) slot_b = ents[id_pb].slot;
  if (slot_a != slot_b) fail($sformatf("Pa and Pb merged in slots %0d and %0d", slot_a, slot_b));
  if (displacements != 0) fail($sformatf("%0d displacements between Pa and Pb", displacements));
  fill_held.delete();
  drain(1000, "privileged pair");
endtask

// Hb holds its reservation first, and the merge READ of Pb is refused. Pa
// fills the slot with its WRITE refused, and Ha is written in clock Lead of
// the window, so Pa becomes privileged while it owns the slot. The merge
// READ of Pb is allowed from clock Lead + offset. Pb may take the slot
// before Pa is privileged or in the clock after, so Pa loses it at most
// once, never from an offset past ReserveSettle, and Pb never loses it.
task automatic privileged_pair_late(dram_addr_t line_a, dram_addr_t line_b, dram_addr_t park,
                                    int offset, output bit lost);
  localparam int unsigned HoldClocks = 150;
  localparam int Lead = 4;
  localparam int Window = Lead + 12;
  string what;
  int    bank_a;
  int    bank_b;
  int    id_pa;
  int    id_pb;
  int    id_ha;
  int    id_hb;
  int    waited;
  what = $sformatf("Pb allowed %0d clocks after Ha", offset);
  reset_all();
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'd4095;
  bank_a               = bank_of(line_a);
  bank_b               = bank_of(line_b);
  hold_slots_but_one(park);

  force_off_rd[bank_b] = 1'b1;
  force_off_wr[bank_a] = 1'b1;
  force_off_wr[bank_b] = 1'b1;
  id_pb                = push_request(1'b1, 1'b0, 1'b1, line_b);
  id_hb                = push_request(1'b0, 1'b1, 1'b0, line_b);
  wait_queued(id_hb, 40, "Hb");
  clocks(ReserveSettle);
  id_pa  = push_request(1'b1, 1'b0, 1'b1, line_a);
  waited = 0;
  while (!has_merged(
      id_pa
  ) && waited < DirectedBound) begin
    clocks(1);
    waited++;
  end
  if (!has_merged(id_pa)) fail($sformatf("%s: Pa did not fill", what));

  id_ha = -1;
  for (int c = 0; c < Window; c++) begin
    if (c == Lead) id_ha = push_request(1'b0, 1'b1, 1'b0, line_a);
    force_off_rd[bank_b] = (c < Lead + offset);
    @(posedge clk);
  end
  force_off_rd[bank_b] = 1'b0;
  clocks(HoldClocks);

  force_off_wr[bank_a] = 1'b0;
  force_off_wr[bank_b] = 1'b0;
  wait_issue(id_pa, DirectedBound, $sformatf("%s: Pa", what));
  wait_issue(id_pb, DirectedBound, $sformatf("%s: Pb", what));
  wait_issue(id_ha, DirectedBound, $sformatf("%s: Ha", what));
  wait_issue(id_hb, DirectedBound, $sformatf("%s: Hb", what));
  if (times_displaced(id_pb) != 0) fail($sformatf("%s: Pb lost its slot", what));
  if (times_displaced(id_pa) > 1) begin
    fail($sformatf("%s: Pa lost its slot %0d times", what, times_displaced(id_pa)));
  end
  if (displacements != times_displaced(id_pa)) fail($sformatf("%s: foreign displacement", what));
  lost = times_displaced(id_pa) != 0;
  if (lost && offset > int'(ReserveSettle)) begin
    fail($sformatf("%s: Pa lost the slot while privileged", what));
  end
  fill_held.delete();
  drain(1000, what);
endtask

task automatic test_privileged_pair();
  dram_addr_t line_a;
  dram_addr_t line_b;
  dram_addr_t park;
  bit         lost;
  int         lost_count;
  begin_test("Privileged writes never trade a merge slot");
  line_a = make_addr(0, 0, 2, 3, 7 << BurstBits);
  line_b = make_addr(0, 1, 2, 4, 9 << BurstBits);
  park   = make_addr(0, 1, 3, 1, 0);
  privileged_pair_early(line_a, line_b, park);
  lost_count = 0;
  for (int offset = -2; offset <= 10; offset++) begin
    privileged_pair_late(line_a, line_b, park, offset, lost);
    if (lost) lost_count++;
    if (lost) $display("  Pb allowed %0d clocks after Ha: Pa lost the slot", offset);
    else $display("  Pb allowed %0d clocks after Ha: Pa kept the slot", offset);
  end
  if (lost_count == 0) fail("Pb took the slot of Pa at no offset");
  end_test("Privileged writes never trade a merge slot");
endtask

// =============================================================================
// Rule 3: an expired read ends a write stream
// =============================================================================

task automatic test_write_burst_limit();
  begin_test("Rule 3 write burst limit");
  reset_all();
  cfg_req.rd_age_limit = 12'd32;
  cfg_req.wr_age_limit = 12'd4095;
  stream_on            = 1'b1;
  fork
    write_stream();
  join_none
  clocks(100);
  for (int n = 0; n < 4; n++) begin
    int id_r;
    int writes;
    id_r = push_request(1'b0, 1'b0, 1'b0, make_addr(0, 1, 2, 7 + n, n));
    wait_issue(id_r, DirectedBound, "expired read in a write stream");
    writes = 0;
    foreach (cas_log[i]) begin
      if (cas_log[i].op == CMD_WR && cas_log[i].t > ents[id_r].t_enq + 32 + 3 &&
          cas_log[i].t < ents[id_r].t_issue) begin
        writes++;
      end
    end
    if (writes > WriteBurstLimit) fail($sformatf("%0d WRITEs after the read expired", writes));
    clocks(50);
  end
  stream_on = 1'b0;
  clocks(4);
  drain(3000, "Rule 3");
  end_test("Rule 3 write burst limit");
endtask

// =============================================================================
// Write mode at the high watermark
// =============================================================================

// With reads waiting and nothing urgent or expired, write mode starts in the
// clock after wq_count_o reaches WQ_HIGH, and not before.
task automatic test_watermark_start();
  dram_addr_t park;
  longint     t_high;
  longint     t_mode;
  begin_test("Write mode at the high watermark");
  reset_all();
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'd4095;
  cfg_req.wq_high      = 6'(QUEUE_DEPTH / 2);
  cfg_req.wq_low       = 6'd2;
  park                 = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 4);
  clocks(20);
  t_high = -1;
  t_mode = -1;
  for (int i = 0; i < QUEUE_DEPTH / 2 + 2 && t_mode < 0; i++) begin
    dram_addr_t a;
    a = make_addr(0, 0, i % 4, 2, i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b0, a));
    repeat (3) begin
      @(negedge clk);
      #2;
      if (t_high < 0 && wq_count >= cfg.wq_high) t_high = cyc - 1;
      if (t_mode < 0 && status.write_mode) t_mode = cyc - 1;
    end
  end
  $display("  count at the watermark in clock %0d, write mode from clock %0d", t_high, t_mode);
  if (t_high < 0) fail("write queue never reached the watermark");
  else if (t_mode != t_high + 1) fail("write mode not in the clock after the watermark");
  force_off_rd[bank_of(park)] = 1'b0;
  drain(1000, "watermark");
  end_test("Write mode at the high watermark");
endtask

// =============================================================================
// Bank-group alternation at tCCD_S
// =============================================================================

task automatic test_bank_group_stream();
  int   ids          [$];
  int   alternations;
  int   gaps_two;
  int   pairs;
  log_t stream       [$];
  begin_test("Bank-group stream at tCCD_S");
  reset_all();
  open_row(make_addr(0, 0, 0, 2, 126));
  open_row(make_addr(0, 1, 0, 2, 126));
  for (int i = 0; i < 64; i++)
    ids.push_back(push_request(1'b0, 1'b0, 1'b0, make_addr(0, i % 2, 0, 2, i / 2)));
  foreach (ids[i]) wait_issue(ids[i], 1000, "stream read");
  foreach (cas_log[i]) begin
    foreach (ids[k]) if (cas_log[i].id == ids[k]) stream.push_back(cas_log[i]);
  end
  alternations = 0;
  gaps_two     = 0;
  pairs        = 0;
  for (int i = 9; i < stream.size(); i++) begin
    pairs++;
    if ((stream[i].bank >> 2) != (stream[i-1].bank >> 2)) alternations++;
    if (stream[i].t - stream[i-1].t == 2) gaps_two++;
  end
  $display("  stream: %0d of %0d CAS pairs alternate, %0d two clocks apart", alternations, pairs,
           gaps_two);
  if (alternations != pairs) fail("bank groups do not alternate");
  if (gaps_two * 10 < pairs * 9) fail("stream slower than one CAS every two clocks");
  drain(200, "stream");
  end_test("Bank-group stream at tCCD_S");
endtask

// =============================================================================
// B5: expired entries behind a real-time stream
// =============================================================================

// Real-time reads of one row. The dense stream keeps three queued, so that a
// real-time read needs the bank in every clock. The sparse stream queues one
// at a time and leaves the bank without a queued real-time read for a few
// clocks after each CAS.
localparam int unsigned RtStreamLines = 3;
localparam int unsigned RtSparseGap = 8;

task automatic rt_stream(dram_addr_t addr, int lines, int gap);
  int col;
  int hold;
  col  = 0;
  hold = 0;
  while (stream_on) begin
    int queued;
    queued = 0;
    foreach (ents[id]) if (ents[id].rt && !ents[id].issued) queued++;
    foreach (pending[i]) if (pending[i].rt) queued++;
    if (queued < lines && hold > 0) begin
      hold--;
    end else if (queued < lines && free_ids.size() > 16) begin
      dram_addr_t a;
      a     = addr;
      a.col = BurstColWidth'(col);
      col   = (col + 1) % 64;
      void'(push_request(1'b0, 1'b1, 1'b0, a));
      hold = gap;
    end
    retire_issued();
    clocks(1);
  end
endtask

// Four reads and two writes to another row of the bank expire behind the
// stream, while a write that cannot issue holds the age reservation of the
// rank, so every one of them needs a handover. Each must issue within its age
// limit and, per entry of the bank, RT_MAX_LINES real-time reservations and
// one age holder service. Two handovers of the bank must be at least
// RT_MAX_LINES real-time CAS apart, so a real-time read waits for its queued
// lines and one age holder in all.
task automatic rt_stream_expiry(int lines, int gap, string name);
  localparam int unsigned BestEffort = 6;
  localparam int unsigned ReadLimit = 32;
  localparam int unsigned WriteLimit = 64;

  // Two direction turns, two turnarounds, two CAS and the grant that follows
  localparam longint HolderBound = 2 * (TurnClocks + 2) + TWtr + TRtw + 2 * TCcdL + 1;
  longint     line_bound;
  longint     bound;
  longint     stream_clocks;
  dram_addr_t rt_addr;
  dram_addr_t be_addr;
  dram_addr_t rank_addr;
  int         be_ids        [$];
  longint     be_wait       [int];
  bit         seen          [longint];
  longint     rt_worst;
  longint     be_worst;
  longint     t_start;
  int         handovers;
  int         rt_between;
  int         rt_fewest;
  bit         be_row;
  begin_test(name);
  reset_all();
  cfg_req.rd_age_limit = 12'(ReadLimit);
  cfg_req.wr_age_limit = 12'(WriteLimit);
  line_bound           = RtPrepBound + gap;
  bound                = WriteLimit + BestEffort * (RtMaxLines * line_bound + HolderBound);
  stream_clocks        = bound + 200;
  rt_addr              = make_addr(0, 0, 1, 1, 0);
  open_row(rt_addr);
  stream_on = 1'b1;
  fork
    rt_stream(rt_addr, lines, gap);
  join_none
  clocks(40);
  rank_addr                        = make_addr(0, 1, 2, 3, 0);
  force_off_wr[bank_of(rank_addr)] = 1'b1;
  void'(push_request(1'b1, 1'b0, 1'b0, rank_addr));
  clocks(40);

  t_start = cyc;
  be_addr = make_addr(0, 0, 1, 5, 0);
  for (int i = 0; i < BestEffort; i++) begin
    be_addr.col = BurstColWidth'((16 + i) << BurstBits);
    be_ids.push_back(push_request(i >= 4, 1'b0, 1'b0, be_addr));
  end

  // Waits are taken from the entry list before issued entries retire
  rt_worst = 0;
  for (longint t = 0; t < stream_clocks; t++) begin
    foreach (ents[id]) begin
      longint key;
      key = longint'(id) * 1000000 + ents[id].t_enq;
      if (ents[id].issued && !seen.exists(key)) begin
        seen[key] = 1'b1;
        if (ents[id].rt && ents[id].t_issue - ents[id].t_enq > rt_worst) begin
          rt_worst = ents[id].t_issue - ents[id].t_enq;
        end
        foreach (be_ids[k]) begin
          if (be_ids[k] == id && !ents[id].rt) be_wait[id] = ents[id].t_issue - ents[id].t_enq;
        end
      end
    end
    clocks(1);
  end
  stream_on                        = 1'b0;
  force_off_wr[bank_of(rank_addr)] = 1'b0;

  // Handovers from the CAS order of the bank. Only an age holder opens the
  // best-effort row, so every change from the real-time row to it is one.
  handovers                        = 0;
  rt_between                       = 0;
  rt_fewest                        = -1;
  be_row                           = 1'b0;
  foreach (cas_log[i]) begin
    if (cas_log[i].bank == bank_of(rt_addr) && cas_log[i].t >= t_start) begin
      if (cas_log[i].row == rt_addr.row) begin
        rt_between++;
        be_row = 1'b0;
      end else if (!be_row) begin
        if (handovers > 0 && (rt_fewest < 0 || rt_between < rt_fewest)) rt_fewest = rt_between;
        if (handovers > 0 && rt_between < RtMaxLines) begin
          fail($sformatf("handover after %0d real-time CAS", rt_between));
        end
        handovers++;
        rt_between = 0;
        be_row     = 1'b1;
      end
    end
  end

  be_worst = 0;
  foreach (be_ids[k]) begin
    if (!be_wait.exists(be_ids[k])) begin
      fail($sformatf("best-effort entry %0d not issued while the stream ran", be_ids[k]));
    end else if (be_wait[be_ids[k]] > be_worst) begin
      be_worst = be_wait[be_ids[k]];
    end
  end
  $display("  %0d handovers, at least %0d real-time CAS apart", handovers, rt_fewest);
  $display("  worst wait behind the stream: best-effort %0d (bound %0d), real-time %0d clocks",
           be_worst, bound, rt_worst);
  if (handovers == 0) fail("no handover");
  if (be_worst > bound) fail($sformatf("best-effort wait above %0d clocks", bound));
  if (rt_worst > lines * line_bound + HolderBound) begin
    fail($sformatf("real-time wait above %0d clocks", lines * line_bound + HolderBound));
  end
  clocks(8);
  drain(1000, name);
  end_test(name);
endtask

task automatic test_rt_stream_expiry();
  rt_stream_expiry(RtStreamLines, 0, "B5 expired entries behind a real-time stream");
  rt_stream_expiry(1, RtSparseGap, "B5 expired entries behind a sparse real-time stream");
endtask

// =============================================================================
// Random traffic
// =============================================================================

task automatic test_random(bit dm_off, int count, string name);
  dram_addr_t recent [$];
  int         pushed;
  begin_test(name);
  reset_all();
  cfg_req.dm_en        = !dm_off;
  cfg_req.rd_age_limit = 12'd128;
  cfg_req.wr_age_limit = 12'd256;
  drop_pct             = 10;
  fifo_busy_pct        = 10;
  progress_checked     = 1'b1;
  age_bound_on         = 1'b1;
  pushed               = 0;
  refresh_on           = 1'b1;
  fork
    begin
      while (refresh_on) begin
        clocks(400 + $urandom_range(400));
        if (refresh_on && !maint_busy) refresh($urandom_range(RANKS - 1));
      end
    end
  join_none
  while (pushed < count) begin
    if (pending.size() < 3 && free_ids.size() > 16 && $urandom_range(99) < 25) begin
      bit         write;
      dram_addr_t a;
      write = $urandom_range(99) < 40;
      a     = random_addr(4, BankGroups, 4);
      if (!write && recent.size() != 0 && $urandom_range(99) < 15) begin
        a = recent[$urandom_range(recent.size()-1)];
      end
      if (write) begin
        recent.push_back(a);
        if (recent.size() > 8) void'(recent.pop_front());
      end
      void'(push_request(
          write, !write && $urandom_range(99) < 5, write && $urandom_range(99) < 30, a
      ));
      pushed++;
    end
    if (pushed % 64 == 0) retire_issued();
    clocks(1);
  end
  drain(ProgressBound * 2, name);
  refresh_on = 1'b0;
  wait (!maint_busy);
  $display("  longest queue write to CAS: %0d clocks, %0d merge slot displacements", max_latency,
           displacements);
  end_test(name);
endtask

// =============================================================================
// Age limits under a heavy best-effort load
// =============================================================================

// Both queues stay full with reads and writes spread over four rows of every
// bank. The worst wait from queue write to CAS is returned.
task automatic heavy_load(int rd_limit, int wr_limit, int count, output longint worst);
  int    pushed;
  string name;
  name = $sformatf("Heavy load, age limits %0d/%0d", rd_limit, wr_limit);
  begin_test(name);
  reset_all();
  cfg_req.rd_age_limit = 12'(rd_limit);
  cfg_req.wr_age_limit = 12'(wr_limit);
  age_bound_on         = 1'b1;
  pushed               = 0;
  while (pushed < count) begin
    while (pending.size() < 4 && free_ids.size() > 16 && pushed < count) begin
      bit         write;
      dram_addr_t a;
      write = $urandom_range(99) < 40;
      a     = random_addr(4, BankGroups, 4);
      if (!(write && write_outstanding(a))) begin
        void'(push_request(write, 1'b0, 1'b0, a));
        pushed++;
      end
    end
    retire_issued();
    clocks(1);
  end
  drain(20000, name);
  worst = be_max_latency;
  $display("  worst best-effort wait: %0d clocks", worst);
  end_test(name);
endtask

task automatic test_age_limits();
  longint worst_reset;
  longint worst_short;
  longint worst_one;
  longint worst_none;
  longint worst_write_short;
  longint worst_read_short;
  heavy_load(256, 512, 6000, worst_reset);
  heavy_load(0, 0, 6000, worst_short);
  heavy_load(1, 1, 6000, worst_one);
  heavy_load(4095, 0, 6000, worst_write_short);
  heavy_load(0, 4095, 6000, worst_read_short);
  heavy_load(4095, 4095, 6000, worst_none);
  $display("  age limits 256/512: %0d, 0/0: %0d, 1/1: %0d, 4095/0: %0d, 0/4095: %0d", worst_reset,
           worst_short, worst_one, worst_write_short, worst_read_short);
  $display("  age limits 4095/4095: %0d clocks", worst_none);

  // Every pair is held to the progress bound. Pairs are not compared with
  // each other, because each draws its own schedule and the worst waits of
  // two schedules differ by more than a hundred clocks with the same limits.
  begin_test("Age limits bound the worst wait");
  if (worst_reset > ProgressBound) fail("reset age limits exceed the progress bound");
  if (worst_short > ProgressBound) fail("age limits of 0 exceed the progress bound");
  if (worst_one > ProgressBound) fail("age limits of 1 exceed the progress bound");
  if (worst_write_short > ProgressBound) fail("a write limit of 0 exceeds the progress bound");
  if (worst_read_short > ProgressBound) fail("a read limit of 0 exceeds the progress bound");
  if (worst_none > ProgressBound) fail("no age limit exceeds the progress bound");
  end_test("Age limits bound the worst wait");
endtask

// =============================================================================
// Writes behind a real-time stream
// =============================================================================

// A real-time stream to one bank keeps a real-time read eligible in every
// clock while writes to another bank expire. After every cfg.rt_max_lines
// real-time CAS the writes get one turn, so each write issues within its age
// limit, the real-time lines that fill the counter and the turns it needs.
// Real-time reads alternating between two banks, RtQueued of them always
// queued, so that one bank takes its CAS while the other is prepared
localparam int unsigned RtQueued = 4;

task automatic rt_stream_two_banks(dram_addr_t first, dram_addr_t second);
  int col;
  col = 0;
  while (stream_on) begin
    int queued;
    queued = 0;
    foreach (ents[id]) if (ents[id].rt && !ents[id].issued) queued++;
    foreach (pending[i]) if (pending[i].rt) queued++;
    if (queued < RtQueued && free_ids.size() > 16) begin
      dram_addr_t a;
      a     = (col % 2 == 0) ? first : second;
      a.col = BurstColWidth'(col / 2);
      col   = (col + 1) % 128;
      void'(push_request(1'b0, 1'b1, 1'b0, a));
    end
    retire_issued();
    clocks(1);
  end
endtask

task automatic test_writes_behind_rt_stream();
  localparam int unsigned Writes = 24;
  localparam int unsigned RtMaxLines = 4;
  localparam int unsigned WriteLimit = 64;
  localparam int unsigned StreamClocks = 3000;

  // One turn against the stream and the turnarounds around it
  localparam longint TurnBound = TurnClocks + 2 + TRtw + TWtr;
  localparam longint Turns = (Writes + WriteBurstLimit - 1) / WriteBurstLimit + 1;
  localparam longint WriteBound = WriteLimit + Turns * (RtMaxLines * RtPrepBound + TurnBound);
  localparam longint RtBound = RtQueued * RtPrepBound + TurnBound;
  dram_addr_t rt_addr;
  dram_addr_t rt_other;
  int         wr_ids    [$];
  longint     wr_wait   [int];
  bit         seen      [longint];
  longint     rt_worst;
  longint     wr_worst;
  int         rt_turns;
  int         rt_clocks;
  begin_test("Writes behind a real-time stream");
  reset_all();
  cfg_req.rt_max_lines = 6'(RtMaxLines);
  cfg_req.wr_age_limit = 12'(WriteLimit);
  rt_addr              = make_addr(0, 0, 1, 1, 0);
  rt_other             = make_addr(0, 1, 1, 1, 0);
  open_row(rt_addr);
  open_row(rt_other);
  stream_on = 1'b1;
  fork
    rt_stream_two_banks(rt_addr, rt_other);
  join_none
  clocks(40);

  for (int i = 0; i < Writes; i++) begin
    wr_ids.push_back(push_request(1'b1, 1'b0, 1'b0, make_addr(0, 1, 2 + i % 2, 4, i << BurstBits)));
  end

  // Waits are taken from the entry list before issued entries retire
  rt_worst  = 0;
  rt_turns  = 0;
  rt_clocks = 0;
  for (int t = 0; t < StreamClocks; t++) begin
    if (dut.u_dir.rt_eligible_q) rt_clocks++;
    if (dut.u_dir.write_mode_d && !dut.u_dir.write_mode_q && dut.u_dir.rt_eligible_q) rt_turns++;
    foreach (ents[id]) begin
      longint key;
      key = longint'(id) * 1000000 + ents[id].t_enq;
      if (ents[id].issued && !seen.exists(key)) begin
        seen[key] = 1'b1;
        if (ents[id].rt && ents[id].t_issue - ents[id].t_enq > rt_worst) begin
          rt_worst = ents[id].t_issue - ents[id].t_enq;
        end
        foreach (wr_ids[k]) begin
          if (wr_ids[k] == id && ents[id].write) wr_wait[id] = ents[id].t_issue - ents[id].t_enq;
        end
      end
    end
    clocks(1);
  end
  stream_on = 1'b0;

  wr_worst  = 0;
  foreach (wr_ids[k]) begin
    if (!wr_wait.exists(wr_ids[k])) begin
      fail($sformatf("write %0d not issued while the stream ran", wr_ids[k]));
    end else if (wr_wait[wr_ids[k]] > wr_worst) begin
      wr_worst = wr_wait[wr_ids[k]];
    end
  end
  $display("  real-time read eligible in %0d of %0d clocks, %0d write turns against it", rt_clocks,
           StreamClocks, rt_turns);
  $display("  worst wait: write %0d of %0d, real-time %0d of %0d clocks", wr_worst, WriteBound,
           rt_worst, RtBound);
  if (wr_worst > WriteBound) fail($sformatf("write wait above %0d clocks", WriteBound));
  if (rt_worst > RtBound) fail($sformatf("real-time wait above %0d clocks", RtBound));
  clocks(8);
  drain(1000, "writes behind a stream");
  end_test("Writes behind a real-time stream");
endtask

// =============================================================================
// C4: expired entries behind queued real-time reads of their bank
// =============================================================================

// An expired read holds bank B while two real-time reads wait behind it, with
// two more expired reads of B. Every read has a row of its own. Until the
// second real-time read's CAS, a real-time read of B is queued, so the
// expired reads may take B only by a handover, and the two real-time ends that
// follow the holder's grant are too few for one. Both real-time reads must
// open their rows and issue before either expired read, and no other row is
// opened in B in between.
task automatic test_rt_before_free_take();
  localparam int unsigned Expired = 3;
  localparam int unsigned RtReads = 2;
  dram_addr_t be_addr;
  dram_addr_t rt_addr;
  int         be_ids    [Expired];
  int         rt_ids    [RtReads];
  longint     t_free;
  longint     t_rt_last;
  int         bank;
  begin_test("C4 real-time reads before a free take");
  reset_all();
  cfg_req.rd_age_limit = 12'd16;
  cfg_req.wr_age_limit = 12'd4095;
  be_addr              = make_addr(0, 1, 1, 5, 0);
  bank                 = bank_of(be_addr);
  force_off_rd[bank]   = 1'b1;
  for (int i = 0; i < Expired; i++) begin
    be_addr.row = RowWidth'(5 + i);
    be_addr.col = BurstColWidth'(i << BurstBits);
    be_ids[i]   = push_request(1'b0, 1'b0, 1'b0, be_addr);
  end

  // The oldest expired read holds B and opens its row
  clocks(60);
  rt_addr = make_addr(0, 1, 1, 1, 0);
  for (int i = 0; i < RtReads; i++) begin
    rt_addr.row = RowWidth'(1 + i);
    rt_addr.col = BurstColWidth'((8 + i) << BurstBits);
    rt_ids[i]   = push_request(1'b0, 1'b1, 1'b0, rt_addr);
  end
  clocks(12);
  force_off_rd[bank] = 1'b0;
  wait_issue(be_ids[0], DirectedBound, "first age holder");
  foreach (rt_ids[i]) wait_issue(rt_ids[i], DirectedBound, "real-time read");
  for (int i = 1; i < Expired; i++) wait_issue(be_ids[i], DirectedBound, "expired read");

  // CAS order and row changes of B after the holder's CAS
  t_free    = issue_time(be_ids[0]);
  t_rt_last = -1;
  foreach (rt_ids[i]) begin
    if (issue_time(rt_ids[i]) >= 0 && issue_time(rt_ids[i]) < t_free) begin
      fail("real-time read ahead of the age holder");
    end
    if (issue_time(rt_ids[i]) > t_rt_last) t_rt_last = issue_time(rt_ids[i]);
  end
  for (int i = 1; i < Expired; i++) begin
    if (issue_time(be_ids[i]) >= 0 && issue_time(be_ids[i]) < t_rt_last) begin
      fail($sformatf("expired read of row %0d ahead of a queued real-time read", 5 + i));
    end
  end
  foreach (row_log[i]) begin
    if (row_log[i].bank == bank && row_log[i].op == CMD_ACT && row_log[i].t > t_free &&
        row_log[i].t < t_rt_last && (row_log[i].row < 1 || row_log[i].row > RtReads)) begin
      fail($sformatf("row %0d opened while real-time reads were queued", row_log[i].row));
    end
  end
  $display("  holder CAS in clock %0d, last real-time CAS %0d, next expired CAS %0d", t_free,
           t_rt_last, issue_time(be_ids[1]));
  drain(1000, "C4");
  end_test("C4 real-time reads before a free take");
endtask

// =============================================================================
// C7: handover count per bank, cleared by every age grant
// =============================================================================

// Real-time reads with RtMaxLines - 1 of them queued to one bank and one
// queued to two other banks in turn. The reads of every bank alternate
// between two rows, so each of them needs its bank prepared and ends a
// real-time reservation. A row hit can issue before its grant and end none.
task automatic rt_stream_shared(dram_addr_t bank_addr, dram_addr_t other_a, dram_addr_t other_b);
  int col;
  int other_col;
  col       = 0;
  other_col = 0;
  while (stream_on) begin
    int in_bank;
    int in_other;
    in_bank  = 0;
    in_other = 0;
    foreach (ents[id]) begin
      if (ents[id].rt && !ents[id].issued) begin
        if (bank_of(ents[id].addr) == bank_of(bank_addr)) in_bank++;
        else in_other++;
      end
    end
    foreach (pending[i]) begin
      if (pending[i].rt) begin
        if (bank_of(pending[i].addr) == bank_of(bank_addr)) in_bank++;
        else in_other++;
      end
    end
    if (free_ids.size() > 16) begin
      dram_addr_t a;
      if (in_bank < RtMaxLines - 1) begin
        a     = bank_addr;
        a.row = a.row + RowWidth'(col % 2);
        a.col = BurstColWidth'(col);
        col   = (col + 1) % 64;
        void'(push_request(1'b0, 1'b1, 1'b0, a));
      end else if (in_other == 0) begin
        a         = (other_col % 2 == 0) ? other_a : other_b;
        a.row     = a.row + RowWidth'((other_col / 2) % 2);
        a.col     = BurstColWidth'(other_col / 2);
        other_col = (other_col + 1) % 128;
        void'(push_request(1'b0, 1'b1, 1'b0, a));
      end
    end
    retire_issued();
    clocks(1);
  end
endtask

// First part: three real-time reads of bank A end their reservations, then
// an expired read takes A freely while none is queued. The free take clears
// the count, so the three real-time lines queued behind it end too few
// reservations for a handover, and the second expired read of A issues after
// all three.
task automatic c7_free_take();
  dram_addr_t a;
  int         bank;
  int         id;
  int         be_ids    [             2];
  int         rt_ids    [RtMaxLines - 1];
  longint     t_rt_last;
  a    = make_addr(0, 0, 1, 1, 0);
  bank = bank_of(a);

  // Each read needs a row change, so each holds the bank
  for (int i = 0; i < RtMaxLines - 1; i++) begin
    a.row = RowWidth'(2 + i);
    a.col = BurstColWidth'(i << BurstBits);
    id    = push_request(1'b0, 1'b1, 1'b0, a);
    wait_issue(id, DirectedBound, "real-time read before the free take");
    clocks(4);
  end

  force_off_rd[bank] = 1'b1;
  for (int i = 0; i < 2; i++) begin
    a.row     = RowWidth'(5 + i);
    a.col     = BurstColWidth'((16 + i) << BurstBits);
    be_ids[i] = push_request(1'b0, 1'b0, 1'b0, a);
  end
  clocks(60);
  for (int i = 0; i < RtMaxLines - 1; i++) begin
    a.row     = RowWidth'(8 + i);
    a.col     = BurstColWidth'((24 + i) << BurstBits);
    rt_ids[i] = push_request(1'b0, 1'b1, 1'b0, a);
  end
  clocks(8);
  force_off_rd[bank] = 1'b0;
  wait_issue(be_ids[0], DirectedBound, "free-take holder");
  foreach (rt_ids[i]) wait_issue(rt_ids[i], DirectedBound, "real-time line after the free take");
  wait_issue(be_ids[1], DirectedBound, "second expired read");

  t_rt_last = -1;
  foreach (rt_ids[i]) begin
    if (issue_time(rt_ids[i]) < issue_time(be_ids[0])) fail("real-time read ahead of the holder");
    if (issue_time(rt_ids[i]) > t_rt_last) t_rt_last = issue_time(rt_ids[i]);
  end
  $display("  free take: holder CAS %0d, last real-time CAS %0d, second expired CAS %0d",
           issue_time(be_ids[0]), t_rt_last, issue_time(be_ids[1]));
  if (issue_time(be_ids[1]) < t_rt_last) begin
    fail("second age holder inside the window of the real-time lines");
  end
  drain(1000, "C7 free take");
endtask

// Second part: three lines of bank A stay queued behind age holders, reads and
// partial writes of rows of their own, while the fourth line slot carries
// reads of two other banks, which complete several times while a write holder
// waits for its merge and its turn. Handovers of A must stay RtMaxLines real-time CAS of A apart,
// every real-time read of A must meet at most one age holder between its
// queue write and its CAS, and every expired entry must issue while the
// stream runs.
task automatic c7_shared_slot();
  localparam int unsigned BestEffort = 8;
  localparam int unsigned ReadLimit = 32;
  localparam int unsigned WriteLimit = 64;
  localparam longint StreamClocks = 3000;
  dram_addr_t rt_addr;
  dram_addr_t be_addr;
  int         bank;
  int         be_ids       [$];
  bit         be_done      [int];
  bit         seen         [longint];
  longint     rt_enq       [$];
  longint     rt_iss       [$];
  longint     seg_first    [$];
  longint     seg_last     [$];
  longint     t_start;
  int         handovers;
  int         rt_between;
  int         rt_fewest;
  int         other_cas;
  int         most_holders;
  bit         be_row;
  cfg_req.dm_en        = 1'b0;
  cfg_req.rd_age_limit = 12'(ReadLimit);
  cfg_req.wr_age_limit = 12'(WriteLimit);
  rt_addr              = make_addr(0, 0, 1, 1, 0);
  bank                 = bank_of(rt_addr);
  open_row(rt_addr);
  open_row(make_addr(0, 1, 2, 1, 127));
  open_row(make_addr(0, 1, 3, 1, 127));
  stream_on = 1'b1;
  fork
    rt_stream_shared(rt_addr, make_addr(0, 1, 2, 1, 0), make_addr(0, 1, 3, 1, 0));
  join_none
  clocks(40);

  t_start = cyc;
  be_addr = make_addr(0, 0, 1, 5, 0);
  for (int i = 0; i < BestEffort; i++) begin
    be_addr.row = RowWidth'(5 + i);
    be_addr.col = BurstColWidth'((16 + i) << BurstBits);
    be_ids.push_back(push_request(i % 4 != 0, 1'b0, i % 4 != 0, be_addr));
  end

  // Queue write and CAS of every real-time read of A, before issued entries
  // retire
  for (longint t = 0; t < StreamClocks; t++) begin
    foreach (ents[id]) begin
      longint key;
      key = longint'(id) * 1000000 + ents[id].t_enq;
      if (ents[id].issued && !seen.exists(key)) begin
        seen[key] = 1'b1;
        if (ents[id].rt && bank_of(ents[id].addr) == bank && ents[id].t_enq >= t_start) begin
          rt_enq.push_back(ents[id].t_enq);
          rt_iss.push_back(ents[id].t_issue);
        end
        if (!ents[id].rt) begin
          foreach (be_ids[k]) if (be_ids[k] == id) be_done[id] = 1'b1;
        end
      end
    end
    clocks(1);
  end
  stream_on  = 1'b0;

  // Age holders of A from its CAS order. Only an age holder opens a
  // best-effort row, and every best-effort entry has a row of its own.
  handovers  = 0;
  rt_between = 0;
  rt_fewest  = -1;
  other_cas  = 0;
  be_row     = 1'b0;
  foreach (cas_log[i]) begin
    if (cas_log[i].t < t_start) continue;
    if (cas_log[i].bank != bank) begin
      if (cas_log[i].op == CMD_RD) other_cas++;
    end else if (cas_log[i].row == rt_addr.row || cas_log[i].row == rt_addr.row + 1) begin
      rt_between++;
      be_row = 1'b0;
    end else if (!be_row) begin
      if (handovers > 0 && (rt_fewest < 0 || rt_between < rt_fewest)) rt_fewest = rt_between;
      if (handovers > 0 && rt_between < RtMaxLines) begin
        fail($sformatf("handover after %0d real-time CAS of the bank", rt_between));
      end
      handovers++;
      rt_between = 0;
      be_row     = 1'b1;
      seg_first.push_back(cas_log[i].t);
      seg_last.push_back(cas_log[i].t);
    end else begin
      seg_last[$] = cas_log[i].t;
    end
  end

  // Age holders met by every real-time read of A between its queue write and
  // its CAS
  most_holders = 0;
  foreach (rt_iss[r]) begin
    int met;
    met = 0;
    foreach (seg_first[s]) if (seg_first[s] < rt_iss[r] && seg_last[s] > rt_enq[r]) met++;
    if (met > most_holders) most_holders = met;
    if (met > 1) begin
      fail($sformatf("real-time read queued in clock %0d met %0d age holders", rt_enq[r], met));
    end
  end

  foreach (be_ids[k]) begin
    if (!be_done.exists(be_ids[k])) begin
      fail($sformatf("expired entry %0d not issued while the stream ran", be_ids[k]));
    end
  end
  $display("  shared slot: %0d handovers at least %0d real-time CAS apart, %0d reads of A,",
           handovers, rt_fewest, rt_iss.size());
  $display("  %0d real-time reads of other banks, at most %0d age holder per window", other_cas,
           most_holders);
  if (handovers < 2) fail("fewer than two handovers");
  clocks(8);
  drain(1000, "C7 shared slot");
endtask

task automatic test_handover_count_per_bank();
  begin_test("C7 handover count per bank");
  reset_all();
  cfg_req.rd_age_limit = 12'd16;
  cfg_req.wr_age_limit = 12'd4095;
  c7_free_take();
  reset_all();
  c7_shared_slot();
  end_test("C7 handover count per bank");
endtask

// =============================================================================
// C8: the write of a real-time read waits for a read turn
// =============================================================================

// An expired read that cannot issue claims turns, and writes at the high
// watermark that cannot issue take the other turns, so the mode alternates
// every TurnClocks. In the first clock of a read turn a write W and a
// real-time read of its line are queued. Write mode may start only once the
// read turn is done, which is TurnClocks + 2 clocks at most. W then needs the
// read-to-write turnaround and its CAS slot, its row being open.
task automatic test_hazard_write_turn();
  localparam longint TurnWait = TurnClocks + 2;
  localparam longint WriteNeeds = TRtw + TCcdL;
  dram_addr_t park;
  dram_addr_t full;
  dram_addr_t line;
  int         id_w;
  int         id_r;
  longint     t_mode;
  longint     t_turn;
  longint     mode_wait;
  longint     write_wait;
  int         waited;
  int         turns;
  begin_test("C8 hazard write behind a read turn");
  reset_all();
  cfg_req.rd_age_limit = 12'd8;
  cfg_req.wr_age_limit = 12'd4095;
  cfg_req.wq_high      = 6'd4;
  cfg_req.wq_low       = 6'd1;
  line                 = make_addr(0, 0, 2, 3, 12 << BurstBits);
  open_row(line);
  park = make_addr(0, 1, 3, 1, 0);
  park_reads(park, 1);
  full                        = make_addr(0, 1, 0, 2, 0);
  force_off_wr[bank_of(full)] = 1'b1;
  for (int i = 0; i < 4; i++) begin
    full.col = BurstColWidth'(i << BurstBits);
    void'(push_request(1'b1, 1'b0, 1'b0, full));
  end

  // Wait for the second read turn
  waited = 0;
  turns  = 0;
  while (turns < 2 && waited < 1000) begin
    bit was_write;
    was_write = status.write_mode;
    @(negedge clk);
    #2;
    waited++;
    if (was_write && !status.write_mode) turns++;
  end
  if (waited >= 1000) fail("modes do not alternate");
  id_w   = push_request(1'b1, 1'b0, 1'b0, line);
  id_r   = push_request(1'b0, 1'b1, 1'b0, line);
  t_turn = cyc - 1;
  wait_issue(id_w, DirectedBound, "hazard write");
  t_mode = -1;
  for (longint t = ents[id_r].t_enq; t <= cyc && t_mode < 0; t++) begin
    if (mode_hist.exists(t) && mode_hist[t]) t_mode = t;
  end
  $display("  read turn from clock %0d, real-time read queued %0d, write mode %0d, WRITE %0d",
           t_turn, ents[id_r].t_enq, t_mode, issue_time(id_w));
  mode_wait  = t_mode - ents[id_r].t_enq;
  write_wait = issue_time(id_w) - ents[id_r].t_enq;
  if (t_mode < 0) fail("no write mode for the hazard write");
  else if (mode_wait > TurnWait) fail($sformatf("write mode after %0d clocks", mode_wait));
  else if (mode_wait < TurnClocks / 2) fail("the write met no read turn");
  if (issue_time(id_w) >= 0 && write_wait > TurnWait + WriteNeeds) begin
    fail($sformatf("hazard WRITE after %0d clocks", write_wait));
  end
  wait_issue(id_r, DirectedBound, "real-time read of the line");
  force_off_rd[bank_of(park)] = 1'b0;
  force_off_wr[bank_of(full)] = 1'b0;
  drain(1000, "C8");
  end_test("C8 hazard write behind a read turn");
endtask

// =============================================================================
// Row hits that go ahead of an age holder
// =============================================================================

// Writes stream row hits to row 1 of bank A, opened by the first of them, and
// an expired read of row 5 arrives before their first WRITE. Once the read
// holds A, other entries open and close no row there and at most five row
// hits of the open row go ahead of it.
task automatic test_holder_hit_limit();
  localparam int unsigned MostHits = 5;
  int         hits;
  int         id_e;
  int         ahead;
  int         ids   [$];
  dram_addr_t a;
  dram_addr_t e;
  int         bank;
  begin_test("Row hits ahead of an age holder");
  reset_all();
  cfg_req.rd_age_limit = 12'd0;
  cfg_req.wr_age_limit = 12'd4095;
  cfg_req.wq_low       = 6'd1;
  hits                 = QUEUE_DEPTH - 2;
  if (hits > 12) hits = 12;
  a    = make_addr(0, 0, 1, 1, 0);
  e    = make_addr(0, 0, 1, 5, 40 << BurstBits);
  bank = bank_of(a);
  id_e = -1;
  for (int i = 0; i < hits; i++) begin
    a.col = BurstColWidth'(i << BurstBits);
    ids.push_back(push_request(1'b1, 1'b0, 1'b0, a));

    // The read arrives once write mode has started for the first writes
    if (i == 2) begin
      for (int t = 0; t < 12 && !status.write_mode; t++) @(negedge clk);
      id_e = push_request(1'b0, 1'b0, 1'b0, e);
    end
  end
  wait_issue(id_e, DirectedBound, "age holder");
  foreach (ids[i]) wait_issue(ids[i], DirectedBound, "row hit");

  ahead = 0;
  foreach (cas_log[i]) begin
    if (cas_log[i].bank == bank && cas_log[i].t > ents[id_e].t_enq &&
        cas_log[i].t < ents[id_e].t_issue && cas_log[i].row == 1) begin
      ahead++;
    end
  end
  foreach (row_log[i]) begin
    if (row_log[i].bank == bank && row_log[i].op == CMD_ACT && row_log[i].t > ents[id_e].t_enq &&
        row_log[i].t < ents[id_e].t_issue && row_log[i].row != e.row) begin
      fail($sformatf("row %0d opened while the age holder waited", row_log[i].row));
    end
  end
  $display("  %0d row hits ahead of the age holder, which was queued in clock %0d", ahead,
           ents[id_e].t_enq);
  if (ahead > MostHits) fail($sformatf("%0d row hits ahead of the age holder", ahead));
  drain(1000, "holder hit limit");
  end_test("Row hits ahead of an age holder");
endtask

// =============================================================================
// Counterexamples of the pick model
// =============================================================================

// First clock from from to upto whose write mode differs from value, or -1
function automatic longint mode_break(longint from, longint upto, bit value);
  for (longint t = from; t <= upto; t++) begin
    if (mode_hist.exists(t) && mode_hist[t] != value) return t;
  end
  return -1;
endfunction

// Row commands of one bank from clock from on must alternate ACT and PRE,
// starting from the given state
function automatic void check_bank_sequence(int bank, longint from, bit open_at_start, string what);
  bit open;
  open = open_at_start;
  foreach (row_log[i]) begin
    if (row_log[i].bank != bank || row_log[i].t < from) continue;
    if (row_log[i].op == CMD_ACT) begin
      if (open) fail($sformatf("%s: ACT to open bank %0d in clock %0d", what, bank, row_log[i].t));
      open = 1'b1;
    end else if (row_log[i].op == CMD_PRE) begin
      if (!open) begin
        fail($sformatf("%s: PRE to closed bank %0d in clock %0d", what, bank, row_log[i].t));
      end
      open = 1'b0;
    end
  end
endfunction

// Clocks an expired or reserved entry may still need once its bank is free:
// PRE, ACT, its CAS and the turnaround in front of it
localparam longint PrepareBound = TRp + TRcd + TWtr + 8;

// A blocking condition is held past two direction turns
localparam longint HoldClocks = 2 * (TurnClocks + 2) + 24;

// -----------------------------------------------------------------------------
// Cases 4 and 11: two reads of a closed bank and the ACT-only candidate
// -----------------------------------------------------------------------------

// E1 is written in clock c0 and E2 in clock c0 + gap. The ACT is refused in
// clocks c0 + 1 to c0 + refused, so the ACT-only candidate of E1 (gap 1,
// refused 1) or of E2 opens the bank while stage 1 still sees it closed.
task automatic act_only_pair(int gap, int refused, bit same_row);
  dram_addr_t first;
  dram_addr_t second;
  int         bank;
  int         id_first;
  int         id_second;
  longint     c0;
  longint     t_second;
  int         acts;
  string      row_kind;
  string      what;
  row_kind = "other";
  if (same_row) row_kind = "same";
  what = $sformatf("gap %0d, ACT refused %0d, %s row", gap, refused, row_kind);
  reset_all();
  first      = make_addr(0, 1, 2, 3, 4 << BurstBits);
  second     = first;
  second.col = BurstColWidth'(5 << BurstBits);
  if (!same_row) second.row = 4;
  bank      = bank_of(first);
  id_first  = -1;
  id_second = -1;
  c0        = cyc;
  for (int c = 0; c < 8; c++) begin
    if (c == 0) id_first = push_request(1'b0, 1'b0, 1'b0, first);
    if (c == gap) id_second = push_request(1'b0, 1'b0, 1'b0, second);
    force_off_now_act[bank] = c >= 1 && c <= refused;
    @(posedge clk);
  end
  force_off_now_act[bank] = 1'b0;
  if (ents[id_first].t_enq != c0 || ents[id_second].t_enq != c0 + gap) begin
    fail($sformatf("%s: reads not written as planned", what));
  end
  wait_issue(id_first, 100, "first read of the closed bank");
  wait_issue(id_second, 100, "second read of the closed bank");
  check_bank_sequence(bank, c0, 1'b0, what);
  acts     = 0;
  t_second = issue_time(id_second);
  foreach (row_log[i]) begin
    if (row_log[i].bank == bank && row_log[i].op == CMD_ACT && row_log[i].t >= c0 &&
        row_log[i].t <= t_second) begin
      acts++;
    end
  end
  if (same_row && acts != 1) fail($sformatf("%s: %0d ACTs for one row", what, acts));
  drain(200, what);
endtask

task automatic test_act_only_pair();
  begin_test("Model cases 4 and 11 ACT-only candidate of a closed bank");
  for (int gap = 1; gap <= 3; gap++) begin
    for (int refused = 0; refused <= 3; refused++) begin
      act_only_pair(gap, refused, 1'b1);
      act_only_pair(gap, refused, 1'b0);
    end
  end
  end_test("Model cases 4 and 11 ACT-only candidate of a closed bank");
endtask

// -----------------------------------------------------------------------------
// Case 5: an expired write blocked by a reservation
// -----------------------------------------------------------------------------

// Reads E1 and E2 and write E3 of line L expire. Bank B is open on another
// row and its PRE is refused, so E1 holds B and E3 cannot use it. Once E1's
// reservation has settled, nothing but E3 could start write mode, so the mode
// stays read until the PRE is allowed, and all three issue once it is. The
// check starts after the grant, because a read turn can end in the grant
// clocks while E3 still sees B free.
task automatic test_blocked_write_mode();
  localparam int unsigned ReadLimit = 8;
  localparam int unsigned WriteLimit = 24;

  // Direction inputs and the mode are registered behind the reservation flags
  localparam longint Settle = 2;
  dram_addr_t line;
  int         bank;
  int         ids       [3];
  longint     t_release;
  longint     t_break;
  begin_test("Model case 5 expired write holds write mode");
  reset_all();
  cfg_req.rd_age_limit = 12'(ReadLimit);
  cfg_req.wr_age_limit = 12'(WriteLimit);
  line                 = make_addr(0, 1, 2, 6, 9 << BurstBits);
  bank                 = bank_of(line);
  open_row(make_addr(0, 1, 2, 1, 40 << BurstBits));
  clocks(40);

  force_off_now_pre[bank] = 1'b1;
  ids[0]                  = push_request(1'b0, 1'b0, 1'b0, line);
  ids[1]                  = push_request(1'b0, 1'b0, 1'b0, line);
  ids[2]                  = push_request(1'b1, 1'b0, 1'b0, line);
  clocks(WriteLimit + HoldClocks);
  t_release               = cyc;
  force_off_now_pre[bank] = 1'b0;
  foreach (ids[i]) begin
    if (issue_time(ids[i]) >= 0) fail($sformatf("entry %0d issued with the PRE refused", i + 1));
  end

  wait_issue(ids[0], PrepareBound, "age holder E1");
  wait_issue(ids[1], DirectedBound, "read E2");
  wait_issue(ids[2], DirectedBound, "expired write E3");
  t_break = mode_break(ents[ids[0]].t_enq + ReadLimit + ReserveSettle + Settle, t_release, 1'b0);
  $display("  E1 queued in clock %0d, PRE allowed from %0d", ents[ids[0]].t_enq, t_release);
  $display("  CAS of E1, E2 and E3 in clocks %0d, %0d and %0d", ents[ids[0]].t_issue,
           ents[ids[1]].t_issue, ents[ids[2]].t_issue);
  if (t_break >= 0) fail($sformatf("write mode in clock %0d while E3 cannot use B", t_break));
  drain(500, "case 5");
  end_test("Model case 5 expired write holds write mode");
endtask

// -----------------------------------------------------------------------------
// Case 6: an expired real-time read waiting on its write
// -----------------------------------------------------------------------------

// W0 to bank 0, W1 to line L and a real-time read T of L expire while the
// WRITE of W1 is refused. T waits on W1 and claims no read turn, so W1 holds
// write mode from T's queue write to its WRITE, across two turn lengths.
task automatic test_waiting_read_turn();
  localparam int unsigned AgeLimit = 8;
  localparam longint Settle = 4;
  dram_addr_t line;
  int         bank;
  int         id_w0;
  int         id_w1;
  int         id_t;
  longint     t_release;
  longint     t_break;
  begin_test("Model case 6 waiting real-time read claims no turn");
  reset_all();
  cfg_req.rd_age_limit = 12'(AgeLimit);
  cfg_req.wr_age_limit = 12'(AgeLimit);
  line                 = make_addr(0, 1, 1, 3, 4 << BurstBits);
  bank                 = bank_of(line);
  force_off_wr[bank]   = 1'b1;
  id_w0                = push_request(1'b1, 1'b0, 1'b0, make_addr(0, 0, 0, 2, 0));
  id_w1                = push_request(1'b1, 1'b0, 1'b0, line);
  id_t                 = push_request(1'b0, 1'b1, 1'b0, line);
  clocks(AgeLimit + HoldClocks);
  t_release          = cyc;
  force_off_wr[bank] = 1'b0;
  if (ents[id_w1].issued || ents[id_t].issued) fail("W1 or T issued with the WRITE refused");

  wait_issue(id_w1, PrepareBound, "write W1");
  wait_issue(id_t, PrepareBound, "real-time read T");
  wait_issue(id_w0, DirectedBound, "write W0");
  if (!(issue_time(id_w1) >= 0 && issue_time(id_w1) < issue_time(id_t))) begin
    fail("real-time read before its write");
  end
  $display("  T queued in clock %0d, WRITE allowed from %0d, W0 %0d, W1 %0d, T %0d",
           ents[id_t].t_enq, t_release, issue_time(id_w0), issue_time(id_w1), issue_time(id_t));
  if (issue_time(id_w1) >= 0) begin
    t_break = mode_break(ents[id_t].t_enq + Settle, issue_time(id_w1), 1'b1);
    if (t_break >= 0) fail($sformatf("read mode in clock %0d while T waits on W1", t_break));
  end
  drain(500, "case 6");
  end_test("Model case 6 waiting real-time read claims no turn");
endtask

// -----------------------------------------------------------------------------
// Case 8: a read written beside the WRITE of its line
// -----------------------------------------------------------------------------

// The WRITE of W (line L) is chosen in clock k, and a real-time read R of L
// is written in clock k + offset. Writes to another bank, whose WRITE is
// refused, then fill the write queue and take the slot that W left. R
// depends on W only when written before the WRITE is registered, and must
// never wait on a write of another line. R is real-time so that it ends the
// write mode of the full queue.
task automatic read_beside_write(int offset, ref bit offsets_seen[int]);
  localparam int unsigned Release = 4;
  localparam longint ReadBound = TurnClocks + 2 + TRtw + TWtr + 16;
  dram_addr_t line;
  dram_addr_t other;
  int         bank;
  int         other_bank;
  int         id_w;
  int         id_r;
  int         fill       [$];
  int         distance;
  string      what;
  what = $sformatf("read %0d clocks after the planned WRITE", offset);
  reset_all();
  cfg_req.wq_high = QueueCountWidth'(QUEUE_DEPTH);
  cfg_req.wq_low  = QueueCountWidth'(1);
  line            = make_addr(0, 0, 1, 3, 5 << BurstBits);
  bank            = bank_of(line);
  other           = make_addr(0, 1, 3, 2, 0);
  other_bank      = bank_of(other);
  open_row(line);
  force_off_now_wr[bank]   = 1'b1;
  force_off_wr[other_bank] = 1'b1;
  id_w                     = push_request(1'b1, 1'b0, 1'b0, line);
  clocks(20);

  id_r = -1;
  for (int c = 0; c < Release + 8; c++) begin
    force_off_now_wr[bank] = c < Release;
    if (c == Release + offset) begin
      id_r = push_request(1'b0, 1'b1, 1'b0, line);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        other.col = BurstColWidth'(i << BurstBits);
        fill.push_back(push_request(1'b1, 1'b0, 1'b0, other));
      end
    end
    @(posedge clk);
  end
  force_off_now_wr[bank] = 1'b0;
  wait_issue(id_w, DirectedBound, $sformatf("%s: write of the line", what));
  wait_issue(id_r, ReadBound, $sformatf("%s: real-time read", what));
  if (ents[id_w].issued) begin
    distance               = int'(ents[id_r].t_enq - ents[id_w].t_issue);
    offsets_seen[distance] = 1'b1;
  end
  foreach (fill[i]) begin
    if (issue_time(fill[i]) >= 0) fail($sformatf("%s: refused WRITE issued", what));
  end
  force_off_wr[other_bank] = 1'b0;
  drain(1000, what);
endtask

task automatic test_read_beside_write();
  bit offsets_seen[int];
  begin_test("Model case 8 read beside a leaving write");
  for (int offset = -2; offset <= 3; offset++) read_beside_write(offset, offsets_seen);
  foreach (offsets_seen[offset]) $display("  read written %0d clocks after the WRITE", offset);
  if (!offsets_seen.exists(1)) fail("no read written while the WRITE was registered");
  end_test("Model case 8 read beside a leaving write");
endtask

// -----------------------------------------------------------------------------
// Case 12: a real-time read of a bank held by an expired write
// -----------------------------------------------------------------------------

// Write W of line L expires and takes bank B while its WRITE is refused.
// A real-time read T of another row of B and a read E of L follow. T cannot
// use B, so it must not end the write mode that W holds, and W, E and T all
// issue once the WRITE is allowed, W first.
task automatic test_rt_without_bank();
  localparam int unsigned WriteLimit = 8;
  localparam longint Settle = 4;
  dram_addr_t line;
  dram_addr_t rt_addr;
  int         bank;
  int         id_w;
  int         id_t;
  int         id_e;
  longint     t_release;
  longint     t_break;
  begin_test("Model case 12 real-time read without its bank");
  reset_all();
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'(WriteLimit);
  line                 = make_addr(0, 0, 2, 3, 6 << BurstBits);
  bank                 = bank_of(line);
  force_off_wr[bank]   = 1'b1;
  id_w                 = push_request(1'b1, 1'b0, 1'b0, line);
  clocks(WriteLimit + 30);

  rt_addr     = line;
  rt_addr.row = 9;
  id_t        = push_request(1'b0, 1'b1, 1'b0, rt_addr);
  id_e        = push_request(1'b0, 1'b0, 1'b0, line);
  clocks(HoldClocks);
  t_release          = cyc;
  force_off_wr[bank] = 1'b0;
  if (ents[id_w].issued) fail("W issued with its WRITE refused");

  wait_issue(id_w, PrepareBound, "age holder W");
  wait_issue(id_e, DirectedBound, "read E of the line");
  wait_issue(id_t, DirectedBound, "real-time read T");
  $display("  T queued in clock %0d, WRITE allowed from %0d, W %0d, E %0d, T %0d",
           ents[id_t].t_enq, t_release, issue_time(id_w), issue_time(id_e), issue_time(id_t));
  if (issue_time(id_t) >= 0 && issue_time(id_t) < issue_time(id_w)) fail("T before the holder");
  t_break = mode_break(ents[id_e].t_enq + Settle, t_release, 1'b1);
  if (t_break >= 0) fail($sformatf("read mode in clock %0d while W holds the bank", t_break));
  drain(500, "case 12");
  end_test("Model case 12 real-time read without its bank");
endtask

// -----------------------------------------------------------------------------
// Case 13: one age reservation per rank
// -----------------------------------------------------------------------------

// An expired read of bank 0 and an expired write of bank 1 of one rank are
// offered together. Both banks are open on served rows, their PREs are
// refused, and a best-effort read hits the open row of each. The rank takes
// one age reservation, which stops the hit of its own bank only, so exactly
// one hit issues while the PREs stay refused.
task automatic one_age_per_rank(bit write_first, int write_shift, ref int held[2]);
  localparam int unsigned ReadLimit = 21;
  localparam longint Window = 2 * (TurnClocks + 2) + 24;
  dram_addr_t read_addr;
  dram_addr_t write_addr;
  int         banks      [2];
  int         id_read;
  int         id_write;
  int         hits       [2];
  int         issued;
  string      first_kind;
  string      what;
  first_kind = "read";
  if (write_first) first_kind = "write";
  what = $sformatf("%s first, write limit %0d", first_kind, ReadLimit + write_shift);
  reset_all();
  cfg_req.rd_age_limit = 12'(ReadLimit);
  cfg_req.wr_age_limit = 12'(ReadLimit + write_shift);
  read_addr            = make_addr(0, 0, 0, 5, 2 << BurstBits);
  write_addr           = make_addr(0, 1, 1, 5, 3 << BurstBits);
  banks[0]             = bank_of(read_addr);
  banks[1]             = bank_of(write_addr);
  open_row(make_addr(0, 0, 0, 1, 50 << BurstBits));
  open_row(make_addr(0, 1, 1, 1, 50 << BurstBits));
  clocks(40);

  foreach (banks[i]) force_off_now_pre[banks[i]] = 1'b1;
  if (write_first) begin
    id_write = push_request(1'b1, 1'b0, 1'b0, write_addr);
    id_read  = push_request(1'b0, 1'b0, 1'b0, read_addr);
  end else begin
    id_read  = push_request(1'b0, 1'b0, 1'b0, read_addr);
    id_write = push_request(1'b1, 1'b0, 1'b0, write_addr);
  end
  clocks(ReadLimit + 12);
  hits[0] = push_request(1'b0, 1'b0, 1'b0, make_addr(0, 0, 0, 1, 51 << BurstBits));
  hits[1] = push_request(1'b0, 1'b0, 1'b0, make_addr(0, 1, 1, 1, 51 << BurstBits));
  clocks(Window);

  issued = 0;
  foreach (hits[i]) begin
    if (issue_time(hits[i]) >= 0) issued++;
    else held[i]++;
  end
  if (issued != 1) fail($sformatf("%s: %0d of the two row hits issued", what, issued));
  if (issue_time(id_read) >= 0 || issue_time(id_write) >= 0) begin
    fail($sformatf("%s: expired entry issued with its PRE refused", what));
  end
  foreach (banks[i]) force_off_now_pre[banks[i]] = 1'b0;
  wait_issue(id_read, DirectedBound, "expired read");
  wait_issue(id_write, DirectedBound, "expired write");
  foreach (hits[i]) wait_issue(hits[i], DirectedBound, "row hit");
  drain(500, what);
endtask

task automatic test_one_age_per_rank();
  int held[2];
  held = '{0, 0};
  begin_test("Model case 13 one age reservation per rank");
  for (int first = 0; first < 2; first++) begin
    for (int shift = -1; shift <= 1; shift++) one_age_per_rank(first[0], shift, held);
  end
  $display("  hit held back in bank of the read %0d times, of the write %0d times", held[0],
           held[1]);
  end_test("Model case 13 one age reservation per rank");
endtask

// -----------------------------------------------------------------------------
// Design review C3: the real-time offer skips a bank with an age holder
// -----------------------------------------------------------------------------

// Best-effort row hits to one bank, one every four clocks, with at most
// backlog of them queued or pending. The backlog keeps a small read queue
// from filling while write mode stops the hits.
task automatic bounded_hit_stream(dram_addr_t addr, int backlog);
  int col;
  col = 64;
  while (stream_on) begin
    int waiting;
    waiting = 0;
    foreach (ents[id]) begin
      if (!ents[id].issued && !ents[id].rt && bank_of(ents[id].addr) == bank_of(addr)) waiting++;
    end
    foreach (pending[i]) if (!pending[i].rt && bank_of(pending[i].addr) == bank_of(addr)) waiting++;
    if (waiting < backlog) begin
      dram_addr_t a;
      a     = addr;
      a.col = BurstColWidth'(col);
      col   = (col + 1) % 128;
      void'(push_request(1'b0, 1'b0, 1'b0, a));
    end
    clocks(4);
  end
endtask

// Wait until a pushed request has been written into its queue
task automatic wait_queued(int id, int limit, string what);
  int waited;
  waited = 0;
  while (!ents.exists(
      id
  ) && waited < limit) begin
    clocks(1);
    waited++;
  end
  if (!ents.exists(id)) fail($sformatf("%s not queued in %0d", what, limit));
endtask

// An expired write Wx holds bank A while its WRITE is refused. A real-time
// read T1 of A and then T2 of another row of bank S follow, where a row-hit
// stream keeps S busy. The PRE of S is refused until T2 has ended the write
// mode of Wx and the stream runs again, so T2 needs a reservation to prepare
// S. T2 must take S although the older T1 waits, and Wx and T1 must follow
// while the stream runs.
task automatic test_rt_offer_skips_held_bank();
  localparam int unsigned WriteLimit = 8;
  localparam int unsigned StreamClocks = 600;
  dram_addr_t hot;
  dram_addr_t held;
  int         held_bank;
  int         id_w;
  int         id_t1;
  int         id_t2;
  int         waited;
  begin_test("C3 real-time offer skips a held bank");
  reset_all();
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'(WriteLimit);
  hot                  = make_addr(0, 0, 3, 1, 0);
  open_row(hot);
  stream_on = 1'b1;
  fork
    bounded_hit_stream(hot, 2);
  join_none
  clocks(60);

  held                    = make_addr(0, 1, 1, 4, 3 << BurstBits);
  held_bank               = bank_of(held);
  force_off_wr[held_bank] = 1'b1;
  id_w                    = push_request(1'b1, 1'b0, 1'b0, held);
  clocks(WriteLimit + 30);
  held.row = 7;
  id_t1    = push_request(1'b0, 1'b1, 1'b0, held);
  wait_queued(id_t1, 40, "real-time read of bank A");
  clocks(2);
  hot.row                         = 6;
  hot.col                         = BurstColWidth'(20);
  force_off_now_pre[bank_of(hot)] = 1'b1;
  id_t2                           = push_request(1'b0, 1'b1, 1'b0, hot);
  wait_queued(id_t2, 40, "real-time read of bank S");
  clocks(20);
  if (issue_time(id_w) >= 0) fail("age holder issued with its WRITE refused");
  force_off_now_pre[bank_of(hot)] = 1'b0;
  force_off_wr[held_bank]         = 1'b0;

  wait_issue(id_t2, RtPrepBound, "real-time read of the streamed bank");
  waited = 0;
  while (waited < StreamClocks && !(ents[id_w].issued && ents[id_t1].issued)) begin
    clocks(1);
    waited++;
  end
  stream_on = 1'b0;
  if (issue_time(id_w) < 0) fail("age holder not issued while the stream ran");
  if (issue_time(id_t1) < 0) fail("real-time read of bank A not issued while the stream ran");
  if (issue_time(id_t1) >= 0 && issue_time(id_t1) < issue_time(id_w)) fail("T1 before the holder");
  $display("  T2 queued in clock %0d, CAS of T2 %0d, Wx %0d, T1 %0d", ents[id_t2].t_enq,
           issue_time(id_t2), issue_time(id_w), issue_time(id_t1));
  clocks(8);
  drain(1000, "C3");
  end_test("C3 real-time offer skips a held bank");
endtask

// -----------------------------------------------------------------------------
// Reserved expired write and the write turn against a real-time stream
// -----------------------------------------------------------------------------

// RT_MAX_LINES real-time lines of bank Y fill the count of real-time CAS.
// A real-time read T then needs a PRE in bank X, which is refused, so T holds
// X and stays eligible. Write Wx to another row of X expires behind that
// reservation. Write Wz to bank Z is made urgent by a read of its line but is
// still inside its age limit. Wx may not use its bank, so it may not start
// the write turn against the stream, and the mode stays read until Wz
// expires.
task automatic test_reserved_write_turn();
  localparam int unsigned WriteLimit = 160;

  // Expiry, offer, grant and the registered direction inputs
  localparam longint Settle = 6;
  dram_addr_t held;
  dram_addr_t other;
  int         held_bank;
  int         ids_y     [$];
  int         id_t;
  int         id_x;
  int         id_z;
  int         id_d;
  longint     t_first;
  longint     t_last;
  longint     t_break;
  begin_test("Reserved expired write starts no real-time write turn");
  reset_all();
  cfg_req.rd_age_limit = 12'd4095;
  cfg_req.wr_age_limit = 12'(WriteLimit);
  held                 = make_addr(0, 0, 1, 2, 0);
  held_bank            = bank_of(held);
  open_row(make_addr(0, 0, 1, 1, 0));

  // Full count of real-time CAS
  for (int i = 0; i < RtMaxLines << BurstBits; i++) begin
    ids_y.push_back(push_request(1'b0, 1'b1, 1'b0, make_addr(0, 1, 0, 5, i)));
  end
  foreach (ids_y[i]) wait_issue(ids_y[i], 200, "real-time read of bank Y");

  // Reservation of X by T, then Wx behind it
  force_off_now_pre[held_bank] = 1'b1;
  id_t                         = push_request(1'b0, 1'b1, 1'b0, held);
  wait_queued(id_t, 40, "real-time read T");
  clocks(ReserveSettle);
  held.row = 3;
  id_x     = push_request(1'b1, 1'b0, 1'b0, held);
  wait_queued(id_x, 40, "write Wx");
  clocks(WriteLimit / 2);
  other = make_addr(0, 1, 2, 7, 3 << BurstBits);
  id_z  = push_request(1'b1, 1'b0, 1'b0, other);
  id_d  = push_request(1'b0, 1'b0, 1'b0, other);
  wait_queued(id_d, 40, "read of the Wz line");

  t_first = ents[id_x].t_enq + WriteLimit + Settle;
  t_last  = ents[id_z].t_enq + WriteLimit - 2;
  while (cyc < t_last) clocks(1);
  t_break                      = mode_break(t_first, t_last, 1'b0);
  force_off_now_pre[held_bank] = 1'b0;
  $display("  Wx queued in clock %0d, Wz in %0d, mode checked from %0d to %0d", ents[id_x].t_enq,
           ents[id_z].t_enq, t_first, t_last);
  if (t_break >= 0) fail($sformatf("write mode in clock %0d while Wx cannot use X", t_break));
  if (issue_time(id_z) >= 0 && issue_time(id_z) <= t_last) begin
    fail($sformatf("WRITE of Wz in clock %0d, before its age limit", issue_time(id_z)));
  end

  wait_issue(id_t, PrepareBound, "real-time read T");
  wait_issue(id_x, DirectedBound, "write Wx");
  wait_issue(id_z, DirectedBound, "write Wz");
  wait_issue(id_d, DirectedBound, "read of the Wz line");
  drain(500, "reserved write turn");
  end_test("Reserved expired write starts no real-time write turn");
endtask

// -----------------------------------------------------------------------------
// Reserved expired read and a write turn held by an age holder
// -----------------------------------------------------------------------------

// Write Wh expires with its WRITE refused and holds bank X. Read E of another
// row of X expires behind that reservation, and no other request is queued.
// E may not use its bank, so it claims no read turn, and Wh holds write mode
// across two turn lengths until its WRITE is allowed.
task automatic test_reserved_read_turn();
  localparam int unsigned WriteLimit = 8;
  localparam int unsigned ReadLimit = 8;

  // Expiry, grant and the registered direction inputs
  localparam longint Settle = 6;
  dram_addr_t line;
  int         bank;
  int         id_h;
  int         id_e;
  longint     t_first;
  longint     t_release;
  longint     t_break;
  begin_test("Reserved expired read ends no write turn");
  reset_all();
  cfg_req.rd_age_limit = 12'(ReadLimit);
  cfg_req.wr_age_limit = 12'(WriteLimit);
  line                 = make_addr(0, 1, 3, 2, 5 << BurstBits);
  bank                 = bank_of(line);
  force_off_wr[bank]   = 1'b1;
  id_h                 = push_request(1'b1, 1'b0, 1'b0, line);
  wait_queued(id_h, 40, "write Wh");
  clocks(WriteLimit + ReserveSettle + Settle);
  line.row = 4;
  id_e     = push_request(1'b0, 1'b0, 1'b0, line);
  wait_queued(id_e, 40, "read E");

  t_first = ents[id_e].t_enq + ReadLimit + Settle;
  clocks(ReadLimit + Settle + HoldClocks);
  t_release          = cyc;
  force_off_wr[bank] = 1'b0;
  if (issue_time(id_h) >= 0 || issue_time(id_e) >= 0) fail("Wh or E issued with the WRITE refused");
  t_break = mode_break(t_first, t_release, 1'b1);
  $display("  E queued in clock %0d, mode checked from %0d to %0d", ents[id_e].t_enq, t_first,
           t_release);
  if (t_break >= 0) fail($sformatf("read mode in clock %0d while E cannot use X", t_break));

  wait_issue(id_h, PrepareBound, "write Wh");
  wait_issue(id_e, DirectedBound, "read E");
  if (issue_time(id_e) >= 0 && issue_time(id_e) < issue_time(id_h)) fail("E before the holder");
  drain(500, "reserved read turn");
  end_test("Reserved expired read ends no write turn");
endtask

// =============================================================================
// Run
// =============================================================================

initial begin
  rst_n = 1'b0;
  test_act_clock2();
  test_stale_hit();
  test_rt_waits_write();
  test_urgent_holds_write_mode();
  test_merge_both_modes();
  test_age_block();
  test_rt_prep(1'b0);
  test_rt_prep(1'b1);
  test_holder_prepares();
  test_slot_displacement();
  test_expired_read_dep();
  test_holder_unissuable_hits();
  test_holder_takes_expired_slot();
  test_slots_of_reserved_bank();
  test_privileged_pair();
  test_write_burst_limit();
  test_rt_stream_expiry();
  test_bank_group_stream();
  test_watermark_start();
  test_random(1'b0, 4000, "Random traffic, DM on");
  test_random(1'b1, 4000, "Random traffic, DM off");
  test_age_limits();
  test_writes_behind_rt_stream();
  test_rt_before_free_take();
  test_handover_count_per_bank();
  test_hazard_write_turn();
  test_holder_hit_limit();
  test_act_only_pair();
  test_blocked_write_mode();
  test_waiting_read_turn();
  test_read_beside_write();
  test_rt_without_bank();
  test_one_age_per_rank();
  test_rt_offer_skips_held_bank();
  test_reserved_write_turn();
  test_reserved_read_turn();
  $display("sched: %0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "sched: failures");
  $finish;
end
