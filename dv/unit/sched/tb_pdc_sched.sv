// =============================================================================
// tb_pdc_sched.sv : unit testbench for pdc_sched
// =============================================================================

module tb_pdc_sched;
  import pdc_pkg::*;

  parameter int unsigned DQ_WIDTH = 64;
  parameter int unsigned DEVICE_WIDTH = 16;
  parameter int unsigned RANKS = 1;
  parameter int unsigned QUEUE_DEPTH = 32;
  parameter int unsigned MERGE_SLOTS = 4;

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);
  localparam int unsigned BurstBits = burst_idx_bits(DQ_WIDTH);

  // ===========================================================================
  // Bounds checked by the tests, in controller clocks
  // ===========================================================================

  // Queue write to CAS for every entry, random traffic with refresh
  localparam int unsigned ProgressBound = 2000;

  // Real-time read to an open bank with a competing row-hit stream
  localparam int unsigned RtPrepBound = 80;

  // Reservation takes effect this long after the holder's queue write
  localparam int unsigned ReserveSettle = 6;

  // Directed deadlock cases, from release of the blocking condition
  localparam int unsigned DirectedBound = 400;

  // Scheduler constants under test
  localparam int unsigned WriteBurstLimit = 16;
  localparam int unsigned TurnClocks = 64;
  localparam int unsigned RtMaxLines = 4;

  // ===========================================================================
  // Legality model timings, controller clocks
  // ===========================================================================

  localparam longint TRcd = 8;
  localparam longint TRp = 8;
  localparam longint TRas = 18;
  localparam longint TRc = 26;
  localparam longint TRtp = 4;
  localparam longint TWrRec = 14;
  localparam longint TCcdS = 2;
  localparam longint TCcdL = 3;
  localparam longint TRrd = 3;
  localparam longint TWtr = 9;
  localparam longint TRtw = 5;
  localparam longint TRfc = 40;
  localparam longint Never = -100000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  cfg_t                                cfg;
  cfg_t                                cfg_req;
  logic                                qreq_valid;
  queue_req_t                          qreq;
  logic          [QueueCountWidth-1:0] rq_count;
  logic          [QueueCountWidth-1:0] wq_count;
  logic                                wr_lookup_valid;
  dram_addr_t                          wr_lookup;
  logic                                wr_lookup_hit;
  legal_t                              legal_now;
  legal_t                              legal_next;
  logic          [       RanksMax-1:0] rank_block;
  logic                                maint_valid;
  dram_cmd_t                           maint_cmd;
  logic                                maint_ready;
  logic          [       RanksMax-1:0] rank_idle;
  logic                                queues_empty;
  logic                                rd_fifo_ready;
  logic                                merge_filled;
  logic          [  MergeIdxWidth-1:0] merge_filled_slot;
  logic                                merge_free;
  logic          [  MergeIdxWidth-1:0] merge_free_slot;
  dram_cmd_t                           row_cmd;
  dram_cmd_t                           cas_cmd;
  sched_status_t                       status;

  pdc_sched #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .MERGE_SLOTS (MERGE_SLOTS)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .qreq_valid_i       (qreq_valid),
      .qreq_i             (qreq),
      .rq_count_o         (rq_count),
      .wq_count_o         (wq_count),
      .wr_lookup_valid_i  (wr_lookup_valid),
      .wr_lookup_i        (wr_lookup),
      .wr_lookup_hit_o    (wr_lookup_hit),
      .legal_now_i        (legal_now),
      .legal_next_i       (legal_next),
      .rank_block_i       (rank_block),
      .maint_cmd_valid_i  (maint_valid),
      .maint_cmd_i        (maint_cmd),
      .maint_cmd_ready_o  (maint_ready),
      .rank_idle_o        (rank_idle),
      .queues_empty_o     (queues_empty),
      .rd_fifo_ready_i    (rd_fifo_ready),
      .merge_filled_i     (merge_filled),
      .merge_filled_slot_i(merge_filled_slot),
      .merge_free_i       (merge_free),
      .merge_free_slot_i  (merge_free_slot),
      .row_cmd_o          (row_cmd),
      .cas_cmd_o          (cas_cmd),
      .status_o           (status)
  );

  // ===========================================================================
  // Bench state
  // ===========================================================================

  typedef struct {
    bit         write;
    bit         rt;
    bit         partial;
    dram_addr_t addr;
    longint     t_enq;
    longint     t_issue;
    bit         issued;
    int         dep;
    bit         merged;
    int         slot;
  } entry_t;

  typedef struct {
    bit         write;
    bit         rt;
    bit         partial;
    dram_addr_t addr;
    int         id;
  } request_t;

  typedef struct {
    longint due;
    int     slot;
  } slot_event_t;

  typedef struct {
    longint t;
    int     slot;
    int     taker;
    int     owner;
  } slot_taken_t;

  typedef enum int {
    SLOT_FREE,
    SLOT_READING,
    SLOT_FILLED,
    SLOT_WRITING
  } slot_model_e;

  longint             cyc = 0;
  int                 failures = 0;
  int                 passed = 0;
  int                 failed = 0;
  bit                 quiet_fail = 1'b0;

  entry_t             ents                   [int];
  int                 free_ids               [            $];
  request_t           pending                [            $];
  slot_event_t        fill_events            [            $];
  slot_event_t        free_events            [            $];

  // Bank and timing model
  bit                 m_open                 [      BankIds];
  logic        [15:0] m_row                  [      BankIds];
  longint             last_act               [      BankIds];
  longint             last_pre               [      BankIds];
  longint             last_rd                [      BankIds];
  longint             last_wr                [      BankIds];
  longint             last_cas_grp           [    BankIds/4];
  longint             last_cas_rank          [     RanksMax];
  longint             last_rd_rank           [     RanksMax];
  longint             last_wr_rank           [     RanksMax];
  longint             last_act_rank          [     RanksMax];
  longint             last_ref               [     RanksMax];

  // Merge slot model
  slot_model_e        slot_state             [MergeSlotsMax];
  int                 slot_owner             [MergeSlotsMax];
  int                 displacements = 0;
  slot_taken_t        displace_log           [            $];

  // Entries whose merge data the responder holds back, so their slots stay
  // READING and can be neither used nor taken
  bit                 fill_held              [int];

  // Merge slot occupancy as queues_empty_o sees it: from the merge READ that
  // found the slot free to the merge_free pulse
  longint             slot_taken_at          [MergeSlotsMax];
  longint             slot_freed_at          [MergeSlotsMax];

  // Knobs
  int                 drop_pct = 0;
  int                 fifo_busy_pct = 0;
  bit                 force_off_now_act      [      BankIds];
  bit                 force_off_now_pre      [      BankIds];
  bit                 force_off_now_rd       [      BankIds];
  bit                 force_off_now_wr       [      BankIds];
  bit                 force_off_rd           [      BankIds];
  bit                 force_off_wr           [      BankIds];
  longint             pre_release_cycle = -1;
  int                 pre_release_bank = 0;

  // Command logs
  typedef struct {
    longint      t;
    cmd_op_e     op;
    int          bank;
    logic [15:0] row;
    int          id;
    bit          merge;
    bit          write_mode;
  } log_t;

  log_t   row_log                 [$];
  log_t   cas_log                 [$];
  longint max_latency = 0;
  longint be_max_latency = 0;
  bit     mode_hist               [longint];
  bit     progress_checked = 1'b0;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string what);
    failures++;
    if (failures < 40) $display("[%0d] FAIL %s", cyc, what);
  endfunction

  function automatic int bank_of(dram_addr_t addr);
    return int'({addr.rank, addr.bg, addr.bank});
  endfunction

  function automatic int bank_of_cmd(dram_cmd_t cmd);
    return int'({cmd.rank, cmd.bg, cmd.bank});
  endfunction

  function automatic int id_of_tag(tag_t tag);
    return int'({tag.port, tag.slot, tag.burst});
  endfunction

  function automatic tag_t tag_of_id(int id);
    tag_t tag;
    tag                             = '0;
    {tag.port, tag.slot, tag.burst} = 9'(id);
    return tag;
  endfunction

  function automatic bit same_line(dram_addr_t a, dram_addr_t b);
    logic [BurstColWidth-1:0] mask;
    mask = '1 << BurstBits;
    return a.rank == b.rank && a.bg == b.bg && a.bank == b.bank && a.row == b.row &&
        (a.col & mask) == (b.col & mask);
  endfunction

  function automatic dram_addr_t make_addr(int rank, int bg, int bank, int row, int col);
    dram_addr_t addr;
    addr.rank = RankWidth'(rank);
    addr.bg   = BgWidth'(bg);
    addr.bank = BankWidth'(bank);
    addr.row  = RowWidth'(row);
    addr.col  = BurstColWidth'(col);
    return addr;
  endfunction

  function automatic dram_addr_t random_addr(int rows, int bgs, int banks);
    return make_addr(
        $urandom_range(
            RANKS - 1
        ),
        $urandom_range(
            bgs - 1
        ),
        $urandom_range(
            banks - 1
        ),
        $urandom_range(
            rows - 1
        ),
        $urandom_range(
            127)
    );
  endfunction

  function automatic bit rd_phase();
    return cfg.trddata_en[0];
  endfunction

  function automatic bit wr_phase();
    return cfg.tphy_wrlat[0] ^ cfg.tphy_wrdata[0];
  endfunction

  // ===========================================================================
  // Legality model
  // ===========================================================================

  function automatic bit timing_ok(cmd_op_e op, int bank, int rank, longint t);
    int group;
    group = bank >> 2;
    case (op)
      CMD_ACT:
      return t >= last_pre[bank] + TRp && t >= last_act[bank] + TRc &&
          t >= last_act_rank[rank] + TRrd && t >= last_ref[rank] + TRfc;
      CMD_PRE:
      return t >= last_act[bank] + TRas && t >= last_rd[bank] + TRtp && t >= last_wr[bank] + TWrRec;
      CMD_RD:
      return t >= last_act[bank] + TRcd && t >= last_cas_grp[group] + TCcdL &&
          t >= last_cas_rank[rank] + TCcdS && t >= last_wr_rank[rank] + TWtr;
      CMD_WR:
      return t >= last_act[bank] + TRcd && t >= last_cas_grp[group] + TCcdL &&
          t >= last_cas_rank[rank] + TCcdS && t >= last_rd_rank[rank] + TRtw;
      CMD_PREA: begin
        for (int b = rank * 16; b < rank * 16 + 16; b++) begin
          if (!timing_ok(CMD_PRE, b, rank, t)) return 1'b0;
        end
        return 1'b1;
      end
      CMD_REF: begin
        for (int b = rank * 16; b < rank * 16 + 16; b++) begin
          if (t < last_pre[b] + TRp) return 1'b0;
        end
        return t >= last_ref[rank] + TRfc;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit dropped();
    return (drop_pct != 0) && ($urandom_range(99) < drop_pct);
  endfunction

  task automatic drive_legality();
    legal_t now;
    legal_t next;
    now  = '0;
    next = '0;
    for (int b = 0; b < BankIds; b++) begin
      int rank;
      rank = b >> 4;
      for (int p = 0; p < Phases; p++) begin
        now.act[b][p] = timing_ok(CMD_ACT, b, rank, cyc) && !force_off_now_act[b] && !dropped();
        now.pre[b][p] = timing_ok(CMD_PRE, b, rank, cyc) && !force_off_now_pre[b] && !dropped();
        now.rd[b][p] = timing_ok(CMD_RD, b, rank, cyc) && !force_off_now_rd[b] &&
            !force_off_rd[b] && !dropped();
        now.wr[b][p] = timing_ok(CMD_WR, b, rank, cyc) && !force_off_now_wr[b] &&
            !force_off_wr[b] && !dropped();
        next.act[b][p] = timing_ok(CMD_ACT, b, rank, cyc + 1) && !dropped();
        next.pre[b][p] = timing_ok(CMD_PRE, b, rank, cyc + 1) && !dropped();
        next.rd[b][p] = timing_ok(CMD_RD, b, rank, cyc + 1) && !force_off_rd[b] && !dropped();
        next.wr[b][p] = timing_ok(CMD_WR, b, rank, cyc + 1) && !force_off_wr[b] && !dropped();
      end
    end
    for (int r = 0; r < RanksMax; r++) begin
      for (int p = 0; p < Phases; p++) begin
        now.prea[r][p]    = timing_ok(CMD_PREA, 0, r, cyc);
        now.ref_cmd[r][p] = timing_ok(CMD_REF, 0, r, cyc);
        now.mrs[r][p]     = 1'b1;
        now.zq[r][p]      = 1'b1;
        now.sre[r][p]     = 1'b1;
        now.srx[r][p]     = 1'b1;
      end
    end
    next.prea    = now.prea;
    next.ref_cmd = now.ref_cmd;
    legal_now    = now;
    legal_next   = next;
  endtask

  function automatic bit legal_bit(legal_t legal, dram_cmd_t cmd);
    int b;
    b = bank_of_cmd(cmd);
    case (cmd.op)
      CMD_ACT:  return legal.act[b][cmd.phase];
      CMD_PRE:  return legal.pre[b][cmd.phase];
      CMD_RD:   return legal.rd[b][cmd.phase];
      CMD_WR:   return legal.wr[b][cmd.phase];
      CMD_PREA: return legal.prea[cmd.rank][cmd.phase];
      CMD_REF:  return legal.ref_cmd[cmd.rank][cmd.phase];
      default:  return 1'b1;
    endcase
  endfunction

  // ===========================================================================
  // Request driver
  // ===========================================================================

  function automatic bit write_outstanding(dram_addr_t addr);
    foreach (ents[id]) begin
      if (ents[id].write && !ents[id].issued && same_line(ents[id].addr, addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int push_request(bit write, bit rt, bit partial, dram_addr_t addr);
    request_t request;
    if (free_ids.size() == 0) return -1;
    request.write   = write;
    request.rt      = rt;
    request.partial = partial;
    request.addr    = addr;
    request.id      = free_ids.pop_front();
    pending.push_back(request);
    return request.id;
  endfunction

  task automatic drive_requests();
    qreq_valid      = 1'b0;
    qreq            = '0;
    wr_lookup_valid = 1'b0;
    wr_lookup       = '0;
    if (pending.size() == 0) return;

    begin
      request_t head;
      bit       room;
      bit       blocked;

      head    = pending[0];
      room    = head.write ? (wq_count < QUEUE_DEPTH) : (rq_count < QUEUE_DEPTH);
      blocked = 1'b0;
      if (head.write) begin
        wr_lookup_valid = 1'b1;
        wr_lookup       = head.addr;
        blocked         = write_outstanding(head.addr);
      end
      if (room && !blocked) begin
        entry_t entry;
        qreq_valid    = 1'b1;
        qreq.write    = head.write;
        qreq.rt       = head.rt;
        qreq.partial  = head.partial;
        qreq.addr     = head.addr;
        qreq.tag      = tag_of_id(head.id);
        entry.write   = head.write;
        entry.rt      = head.rt;
        entry.partial = head.partial;
        entry.addr    = head.addr;
        entry.t_enq   = cyc;
        entry.t_issue = -1;
        entry.issued  = 1'b0;
        entry.merged  = 1'b0;
        entry.slot    = -1;
        entry.dep     = -1;
        if (!head.write) begin
          foreach (ents[id]) begin
            if (ents[id].write && !ents[id].issued && ents[id].addr == head.addr) entry.dep = id;
          end
        end
        ents[head.id] = entry;
        void'(pending.pop_front());
      end
    end
  endtask

  // Expected lookup answer, sampled before this clock's queue write
  bit lookup_expected;

  // ===========================================================================
  // Merge slot responder
  // ===========================================================================

  int fill_pick;

  task automatic drive_merge();
    merge_filled      = 1'b0;
    merge_filled_slot = '0;
    merge_free        = 1'b0;
    merge_free_slot   = '0;
    fill_pick         = -1;

    // Fills in merge READ order, passing over held entries
    foreach (fill_events[i]) begin
      if (fill_pick < 0 && !fill_held.exists(slot_owner[fill_events[i].slot])) fill_pick = i;
    end
    if (fill_pick >= 0 && fill_events[fill_pick].due > cyc) fill_pick = -1;
    if (fill_pick >= 0) begin
      merge_filled      = 1'b1;
      merge_filled_slot = MergeIdxWidth'(fill_events[fill_pick].slot);
    end
    if (free_events.size() != 0 && free_events[0].due <= cyc) begin
      merge_free      = 1'b1;
      merge_free_slot = MergeIdxWidth'(free_events[0].slot);
    end
  endtask

  task automatic update_merge();
    if (merge_filled) begin
      fill_events.delete(fill_pick);
      if (slot_state[merge_filled_slot] == SLOT_READING) begin
        slot_state[merge_filled_slot] = SLOT_FILLED;
        if (ents.exists(slot_owner[merge_filled_slot])) begin
          ents[slot_owner[merge_filled_slot]].merged = 1'b1;
        end
      end
    end
    if (merge_free) begin
      void'(free_events.pop_front());
      slot_state[merge_free_slot]    = SLOT_FREE;
      slot_freed_at[merge_free_slot] = cyc;
    end
  endtask

  // ===========================================================================
  // Maintenance driver
  // ===========================================================================

  bit                       maint_busy = 1'b0;
  bit                       maint_done = 1'b0;

  // The task sets request variables; the clock driver copies them to the DUT
  // inputs at the falling edge.
  logic      [RanksMax-1:0] rank_block_req;
  logic                     maint_valid_req;
  dram_cmd_t                maint_cmd_req;

  task automatic refresh(int rank);
    maint_busy           = 1'b1;
    rank_block_req[rank] = 1'b1;
    repeat (2) @(posedge clk);
    maint_cmd_req       = '0;
    maint_cmd_req.op    = CMD_PREA;
    maint_cmd_req.rank  = RankWidth'(rank);
    maint_cmd_req.valid = 1'b1;
    maint_valid_req     = 1'b1;
    do @(posedge clk); while (!maint_done);
    maint_cmd_req.op = CMD_REF;
    do @(posedge clk); while (!maint_done);
    maint_valid_req = 1'b0;
    maint_cmd_req   = '0;
    repeat (TRfc) @(posedge clk);
    rank_block_req[rank] = 1'b0;
    maint_busy           = 1'b0;
  endtask

  // ===========================================================================
  // Per-clock driving and checking
  // ===========================================================================

  // A hung scheduler ends the run as a failure
  localparam longint WatchdogClocks = 250000;

  always @(negedge clk) begin
    if (cyc > WatchdogClocks) begin
      $display("[%0d] FAIL watchdog: the bench made no progress", cyc);
      $display("sched: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "sched: watchdog");
    end
    if (rst_n) begin
      if (pre_release_cycle >= 0 && cyc >= pre_release_cycle) begin
        force_off_now_pre[pre_release_bank] = 1'b0;
        pre_release_cycle                   = -1;
      end
      cfg         = cfg_req;
      rank_block  = rank_block_req;
      maint_valid = maint_valid_req;
      maint_cmd   = maint_cmd_req;
      drive_legality();
      lookup_expected = (pending.size() != 0) && pending[0].write &&
          write_outstanding(pending[0].addr);
      drive_requests();
      drive_merge();
      rd_fifo_ready = (fifo_busy_pct == 0) || ($urandom_range(99) >= fifo_busy_pct);
      #1;
      check_clock();
      update_merge();
      cyc++;
    end
  end

  task automatic check_clock();
    int rank_of_maint;
    bit row_own;

    maint_done = maint_ready;
    if (cyc >= trace_from && cyc <= trace_to) trace_clock();
    mode_hist[cyc] = status.write_mode;

    // Empty flag: a burst holds it low from the clock after its queue write
    // to the second clock after its CAS, and a merge slot from the second
    // clock after its merge READ to its merge_free pulse, one clock later
    begin
      longint y;
      bit     busy;
      y    = cyc - 1;
      busy = 1'b0;
      foreach (ents[id]) begin
        if (ents[id].t_enq + 1 <= y && (!ents[id].issued || ents[id].t_issue + 2 >= y)) begin
          busy = 1'b1;
        end
      end
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        if (slot_taken_at[s] + 2 <= y &&
            (slot_freed_at[s] < slot_taken_at[s] || slot_freed_at[s] >= y)) begin
          busy = 1'b1;
        end
      end
      if (queues_empty !== !busy) begin
        fail($sformatf("queues_empty_o %0b, expected %0b", queues_empty, !busy));
      end
    end

    // Lookup and counts
    if (wr_lookup_valid && (wr_lookup_hit !== lookup_expected)) begin
      fail($sformatf("lookup hit %0b, expected %0b", wr_lookup_hit, lookup_expected));
    end
    begin
      int rd_model;
      int wr_model;
      rd_model = 0;
      wr_model = 0;
      foreach (ents[id]) begin
        if (ents[id].t_enq < cyc && (!ents[id].issued || cyc < ents[id].t_issue + 2)) begin
          if (ents[id].write) wr_model++;
          else rd_model++;
        end
      end
      if (rq_count != QueueCountWidth'(rd_model) || wq_count != QueueCountWidth'(wr_model)) begin
        fail($sformatf("counts %0d/%0d, model %0d/%0d", rq_count, wq_count, rd_model, wr_model));
      end
    end

    // Handshake and slot rules
    if (maint_ready && !maint_valid) fail("maintenance ready without valid");
    row_own = row_cmd.valid && !maint_ready;
    if (maint_ready && !row_cmd.valid) fail("maintenance ready without a row command");
    if (maint_ready && (row_cmd.op != maint_cmd.op || row_cmd.rank != maint_cmd.rank)) begin
      fail("maintenance command altered");
    end

    // Phases
    if (cas_cmd.valid) begin
      bit expect_phase;
      expect_phase = (cas_cmd.op == CMD_RD) ? rd_phase() : wr_phase();
      if (cas_cmd.phase != expect_phase) fail("CAS phase");
    end
    if (row_cmd.valid) begin
      bit expect_phase;
      expect_phase = cas_cmd.valid ? !cas_cmd.phase :
          (status.write_mode && wr_phase() != rd_phase()) ? rd_phase() : !rd_phase();
      if (row_cmd.phase != expect_phase) fail("row command phase");
    end

    // Legality and blocks
    if (cas_cmd.valid && !legal_bit(legal_now, cas_cmd)) fail("CAS not legal");
    if (row_cmd.valid && !legal_bit(legal_now, row_cmd)) fail("row command not legal");
    if (cas_cmd.valid && rank_block[cas_cmd.rank]) fail("CAS into a blocked rank");
    if (row_own && rank_block[row_cmd.rank]) fail("row command into a blocked rank");
    if (cas_cmd.valid && cas_cmd.op == CMD_RD && !rd_fifo_ready) fail("READ without FIFO room");
    if (cas_cmd.valid && row_cmd.valid && bank_of_cmd(cas_cmd) == bank_of_cmd(row_cmd)) begin
      fail("CAS and row command to one bank");
    end
    if (cas_cmd.valid && maint_valid && cas_cmd.rank == maint_cmd.rank) begin
      fail("CAS beside a pending maintenance command");
    end

    // Row command against the bank model
    if (row_cmd.valid) begin
      int   b;
      int   r;
      log_t entry;
      b = bank_of_cmd(row_cmd);
      r = int'(row_cmd.rank);
      case (row_cmd.op)
        CMD_ACT: begin
          if (m_open[b]) fail($sformatf("ACT to open bank %0d", b));
          m_open[b]        = 1'b1;
          m_row[b]         = row_cmd.addr[15:0];
          last_act[b]      = cyc;
          last_act_rank[r] = cyc;
        end
        CMD_PRE: begin
          if (!m_open[b]) fail($sformatf("PRE to closed bank %0d", b));
          if (row_cmd.addr != '0) fail("PRE address not zero");
          m_open[b]   = 1'b0;
          last_pre[b] = cyc;
        end
        CMD_PREA: begin
          for (int x = r * 16; x < r * 16 + 16; x++) begin
            if (m_open[x]) last_pre[x] = cyc;
            m_open[x] = 1'b0;
          end
        end
        CMD_REF: begin
          for (int x = r * 16; x < r * 16 + 16; x++) begin
            if (m_open[x]) fail("REF with an open bank");
          end
          last_ref[r] = cyc;
        end
        default: ;
      endcase
      entry.t          = cyc;
      entry.op         = row_cmd.op;
      entry.bank       = b;
      entry.row        = row_cmd.addr[15:0];
      entry.id         = -1;
      entry.merge      = 1'b0;
      entry.write_mode = status.write_mode;
      row_log.push_back(entry);
    end

    // CAS against the entry list and the bank model
    if (cas_cmd.valid) begin
      int   b;
      int   r;
      int   id;
      bit   merge_read;
      log_t entry;
      b          = bank_of_cmd(cas_cmd);
      r          = int'(cas_cmd.rank);
      id         = id_of_tag(cas_cmd.tag);
      merge_read = (cas_cmd.op == CMD_RD) && cas_cmd.tag.merge;
      if (!ents.exists(id)) begin
        fail($sformatf("CAS for unknown entry %0d", id));
      end else if (ents[id].issued) begin
        fail($sformatf("CAS for entry %0d issued twice", id));
      end else begin
        entry_t e;
        e = ents[id];
        if (bank_of(e.addr) != b) fail("CAS to the wrong bank");
        if (cas_cmd.addr != DfiAddrWidth'({e.addr.col, 3'b000})) fail("CAS column");
        if (!m_open[b]) fail($sformatf("CAS to closed bank %0d", b));
        else if (m_row[b] != e.addr.row) fail($sformatf("CAS to the wrong row in bank %0d", b));
        if (e.write != (cas_cmd.op == CMD_WR) && !merge_read) fail("CAS type");
        if (merge_read) begin
          int s;
          s = int'(cas_cmd.tag.merge_slot);
          if (!e.write || !e.partial || cfg.dm_en) fail("merge READ for a write without merge");
          if (s >= MERGE_SLOTS) fail("merge slot out of range");
          else if (slot_state[s] == SLOT_FILLED) begin
            displacements++;
            displace_log.push_back('{cyc, s, id, slot_owner[s]});
            if (ents.exists(slot_owner[s])) begin
              ents[slot_owner[s]].merged = 1'b0;
              ents[slot_owner[s]].slot   = -1;
            end
          end else if (slot_state[s] != SLOT_FREE) begin
            fail("merge READ into a busy slot");
          end
          if (s < MERGE_SLOTS) begin
            if (slot_state[s] == SLOT_FREE) slot_taken_at[s] = cyc;
            slot_state[s] = SLOT_READING;
            slot_owner[s] = id;
            fill_events.push_back('{cyc + 12 + $urandom_range(8), s});
          end
          ents[id].slot   = s;
          ents[id].merged = 1'b0;
        end else begin
          if (e.dep >= 0 && ents.exists(e.dep) && !ents[e.dep].issued) begin
            fail($sformatf("READ %0d before the WRITE %0d it depends on", id, e.dep));
          end
          if (e.write && e.partial && !cfg.dm_en) begin
            int s;
            s = int'(cas_cmd.tag.merge_slot);
            if (!cas_cmd.tag.merge) fail("partial WRITE without its merge");
            else if (!e.merged || e.slot != s || slot_state[s] != SLOT_FILLED ||
                     slot_owner[s] != id) begin
              fail($sformatf("WRITE %0d from slot %0d without its merged data", id, s));
            end else begin
              slot_state[s] = SLOT_WRITING;
              free_events.push_back('{cyc + 4 + $urandom_range(4), s});
            end
          end else if (cas_cmd.tag.merge) begin
            fail("merge flag on a plain CAS");
          end
          ents[id].issued  = 1'b1;
          ents[id].t_issue = cyc;
          if (cyc - e.t_enq > max_latency) max_latency = cyc - e.t_enq;
          if (!e.rt && cyc - e.t_enq > be_max_latency) be_max_latency = cyc - e.t_enq;
        end
      end
      if (cas_cmd.op == CMD_RD) begin
        last_rd[b]      = cyc;
        last_rd_rank[r] = cyc;
      end else begin
        last_wr[b]      = cyc;
        last_wr_rank[r] = cyc;
      end
      last_cas_grp[b>>2] = cyc;
      last_cas_rank[r]   = cyc;
      entry.t            = cyc;
      entry.op           = cas_cmd.op;
      entry.bank         = b;
      entry.row          = m_row[b];
      entry.id           = id;
      entry.merge        = merge_read;
      entry.write_mode   = status.write_mode;
      cas_log.push_back(entry);
    end

    // Progress
    if (progress_checked) begin
      foreach (ents[id]) begin
        if (!ents[id].issued && cyc - ents[id].t_enq > ProgressBound) begin
          fail($sformatf("entry %0d waiting %0d clocks", id, cyc - ents[id].t_enq));
          $display("  write %0b partial %0b rt %0b bank %0d row %0d merged %0b slot %0d mode %0b",
                   ents[id].write, ents[id].partial, ents[id].rt, bank_of(ents[id].addr),
                   ents[id].addr.row, ents[id].merged, ents[id].slot, status.write_mode);
          if (failures == 1) dump_state(bank_of(ents[id].addr));
          ents[id].t_enq = cyc;
        end
      end
    end
  endtask

  // Per-clock trace between +trace_from and +trace_to
  longint trace_from = -1;
  longint trace_to = -1;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  task automatic trace_clock();
    string line;
    line = $sformatf("[%0d] mode %0b", cyc, status.write_mode);
    for (int g = 0; g < dut.Groups; g++) begin
      line = {
        line,
        $sformatf(
            " | g%0d rd %0b/%0d/%0d wr %0b/%0d/%0d row rd %0b%0d/%0d wr %0b%0d/%0d",
            g,
            dut.rd_cas[g].valid,
            bank_of(
                dut.rd_cas[g].addr
            ),
            dut.rd_cas[g].index,
            dut.wr_cas[g].valid,
            bank_of(
                dut.wr_cas[g].addr
            ),
            dut.wr_cas[g].index,
            dut.rd_row[g].valid,
            dut.rd_row[g].op,
            bank_of(
                dut.rd_row[g].addr
            ),
            dut.wr_row[g].valid,
            dut.wr_row[g].op,
            bank_of(
                dut.wr_row[g].addr
            )
        )
      };
    end
    if (row_cmd.valid) line = {line, $sformatf(" ROW %0d b%0d", row_cmd.op, bank_of_cmd(row_cmd))};
    if (cas_cmd.valid) line = {line, $sformatf(" CAS %0d b%0d", cas_cmd.op, bank_of_cmd(cas_cmd))};
    $display("%s", line);
  endtask

  // Scheduler state of one bank, printed once on a progress failure
  task automatic dump_state(int bank);
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      $display("  slot %0d model %0d owner %0d, dut %0d", s, slot_state[s], slot_owner[s],
               dut.u_merge.state_q[s]);
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (dut.u_rdq.valid_q[i] && bank_of(dut.u_rdq.req_q[i].addr) == bank) begin
        $display("  rdq %0d id %0d row %0d hit %0b open %0b dep %0b res %0b priv %0b exp %0b", i,
                 id_of_tag(dut.u_rdq.req_q[i].tag), dut.u_rdq.req_q[i].addr.row,
                 dut.u_rdq.hit_q[i], dut.u_rdq.open_q[i], dut.u_rdq.dep_q[i],
                 dut.u_rdq.reserved_q[i], dut.u_rdq.privileged_q[i], dut.u_rdq.expired_q[i]);
      end
      if (dut.u_wrq.valid_q[i] && bank_of(dut.u_wrq.req_q[i].addr) == bank) begin
        $display("  wrq %0d id %0d row %0d hit %0b open %0b res %0b priv %0b exp %0b slot %0b", i,
                 id_of_tag(dut.u_wrq.req_q[i].tag), dut.u_wrq.req_q[i].addr.row,
                 dut.u_wrq.hit_q[i], dut.u_wrq.open_q[i], dut.u_wrq.reserved_q[i],
                 dut.u_wrq.privileged_q[i], dut.u_wrq.expired_q[i], dut.u_wrq.slot_valid_q[i]);
      end
    end
    $display("  bank %0d open %0b row %0d holder %0b write %0b index %0d, model open %0b row %0d",
             bank, dut.u_banks.open_q[bank], dut.u_banks.row_q[bank],
             dut.u_banks.holder_q[bank].valid, dut.u_banks.holder_q[bank].write,
             dut.u_banks.holder_q[bank].index, m_open[bank], m_row[bank]);
    $display("  mode %0b turn %0d/%0d rt %0b read claim %0b write hold %0b counts %0d/%0d",
             dut.u_dir.write_mode_q, dut.u_dir.turn_cas_q, dut.u_dir.turn_clocks_q,
             dut.u_dir.rt_eligible_q, dut.u_dir.read_claim_q, dut.u_dir.wr_hold_q, rq_count,
             wq_count);
    $display("  rank block %b maint %0b", rank_block, maint_valid);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (dut.u_rdq.valid_q[i] && dut.u_rdq.req_q[i].rt) begin
        $display(
            "  real-time rdq %0d bank %0d row %0d hit %0b dep %0b res %0b priv %0b rt held %0b", i,
            bank_of(dut.u_rdq.req_q[i].addr), dut.u_rdq.req_q[i].addr.row, dut.u_rdq.hit_q[i],
            dut.u_rdq.dep_q[i], dut.u_rdq.reserved_q[i], dut.u_rdq.privileged_q[i],
            dut.u_rdq.rt_held_q[i]);
      end
    end
  endtask

  // ===========================================================================
  // Age bound as concurrent assertions on the queue entries
  // ===========================================================================

  int unsigned rd_age              [QUEUE_DEPTH];
  int unsigned wr_age              [QUEUE_DEPTH];
  bit          age_bound_on = 1'b0;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_age
    always @(posedge clk) begin
      rd_age[i] <= dut.u_rdq.valid_q[i] ? rd_age[i] + 1 : 0;
      wr_age[i] <= dut.u_wrq.valid_q[i] ? wr_age[i] + 1 : 0;
    end
    ReadAgeBound :
    assert property (@(posedge clk) disable iff (!rst_n || !age_bound_on)
        rd_age[i] <= ProgressBound)
    else fail("read queue entry past the age bound");
    WriteAgeBound :
    assert property (@(posedge clk) disable iff (!rst_n || !age_bound_on)
        wr_age[i] <= ProgressBound)
    else fail("write queue entry past the age bound");
  end

  // ===========================================================================
  // Test support
  // ===========================================================================

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n                = 1'b0;
    cfg_req              = '0;
    cfg_req.trddata_en   = 6'd13;
    cfg_req.tphy_wrlat   = 6'd9;
    cfg_req.tphy_wrdata  = 4'd2;
    cfg_req.dm_en        = 1'b1;
    cfg_req.wq_high      = QueueCountWidth'(QUEUE_DEPTH - QUEUE_DEPTH / 4);
    cfg_req.wq_low       = QueueCountWidth'(QUEUE_DEPTH / 4);
    cfg_req.rd_age_limit = 12'd256;
    cfg_req.wr_age_limit = 12'd512;
    cfg_req.rt_max_lines = (SlotWidth + 1)'(RtMaxLines);
    cfg                  = cfg_req;
    rank_block_req       = '0;
    maint_valid_req      = 1'b0;
    maint_cmd_req        = '0;
    mode_hist.delete();
    qreq_valid        = 1'b0;
    qreq              = '0;
    wr_lookup_valid   = 1'b0;
    wr_lookup         = '0;
    legal_now         = '0;
    legal_next        = '0;
    rank_block        = '0;
    maint_valid       = 1'b0;
    maint_cmd         = '0;
    rd_fifo_ready     = 1'b1;
    merge_filled      = 1'b0;
    merge_filled_slot = '0;
    merge_free        = 1'b0;
    merge_free_slot   = '0;
    drop_pct          = 0;
    fifo_busy_pct     = 0;
    progress_checked  = 1'b0;
    age_bound_on      = 1'b0;
    pre_release_cycle = -1;
    ents.delete();
    pending.delete();
    fill_events.delete();
    fill_held.delete();
    displace_log.delete();
    free_events.delete();
    row_log.delete();
    cas_log.delete();
    free_ids.delete();
    for (int i = 0; i < 512; i++) free_ids.push_back(i);
    for (int b = 0; b < BankIds; b++) begin
      m_open[b]            = 1'b0;
      m_row[b]             = '0;
      last_act[b]          = Never;
      last_pre[b]          = Never;
      last_rd[b]           = Never;
      last_wr[b]           = Never;
      force_off_now_act[b] = 1'b0;
      force_off_now_pre[b] = 1'b0;
      force_off_now_rd[b]  = 1'b0;
      force_off_now_wr[b]  = 1'b0;
      force_off_rd[b]      = 1'b0;
      force_off_wr[b]      = 1'b0;
    end
    for (int g = 0; g < BankIds / 4; g++) last_cas_grp[g] = Never;
    for (int r = 0; r < RanksMax; r++) begin
      last_cas_rank[r] = Never;
      last_rd_rank[r]  = Never;
      last_wr_rank[r]  = Never;
      last_act_rank[r] = Never;
      last_ref[r]      = Never;
    end
    for (int s = 0; s < MergeSlotsMax; s++) begin
      slot_state[s]    = SLOT_FREE;
      slot_owner[s]    = -1;
      slot_taken_at[s] = Never;
      slot_freed_at[s] = Never;
    end
    displacements  = 0;
    max_latency    = 0;
    be_max_latency = 0;
    clocks(3);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  function automatic int outstanding();
    int n;
    n = pending.size();
    foreach (ents[id]) if (!ents[id].issued) n++;
    return n;
  endfunction

  // Wait until every request has issued, then check the idle flags
  task automatic drain(int limit, string name);
    int waited;
    waited = 0;
    while (outstanding() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding() != 0) begin
      fail($sformatf("%s: %0d entries not issued after %0d clocks", name, outstanding(), limit));
      foreach (ents[id]) begin
        if (!ents[id].issued) begin
          $display("  waiting id %0d write %0b bank %0d row %0d enq %0d", id, ents[id].write,
                   bank_of(ents[id].addr), ents[id].addr.row, ents[id].t_enq);
        end
      end
    end
    while ((fill_events.size() != 0 || free_events.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    clocks(4);
    if (!queues_empty) fail($sformatf("%s: queues_empty_o low after drain", name));
    if (rank_idle[RANKS-1:0] != '1) fail($sformatf("%s: rank_idle_o low after drain", name));
  endtask

  // Issued entries leave the model unless a waiting read still names them
  function automatic void retire_issued();
    int ids  [$];
    bit named[int];
    foreach (ents[id]) if (!ents[id].issued && ents[id].dep >= 0) named[ents[id].dep] = 1'b1;
    foreach (ents[id]) begin
      if (ents[id].issued && cyc >= ents[id].t_issue + 4 && !named.exists(id)) ids.push_back(id);
    end
    foreach (ids[i]) begin
      ents.delete(ids[i]);
      free_ids.push_back(ids[i]);
    end
  endfunction

  task automatic begin_test(string name);
    $display("---- %s", name);
    failures = 0;
  endtask

  task automatic end_test(string name);
    if (failures == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, failures);
    end
  endtask

  function automatic longint issue_time(int id);
    return ents.exists(id) && ents[id].issued ? ents[id].t_issue : -1;
  endfunction

  // Wait for an entry to issue, at most limit clocks
  task automatic wait_issue(int id, int limit, string what);
    int waited;
    waited = 0;
    while (!(ents.exists(
        id
    ) && ents[id].issued) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!(ents.exists(id) && ents[id].issued)) fail($sformatf("%s not issued in %0d", what, limit));
  endtask

  // Open a bank on a row with a read and wait for it
  task automatic open_row(dram_addr_t addr);
    int id;
    id = push_request(1'b0, 1'b0, 1'b0, addr);
    wait_issue(id, 100, "row opener");
  endtask

  `include "tb_sched_tests.svh"

endmodule
