// =============================================================================
// pdc_sched_fv.sv : formal harness for the scheduler age bound
// =============================================================================

module pdc_sched_fv
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH       = pdc_sched_fv_pkg::QueueDepth,
    parameter  int unsigned AGE_LIMIT         = pdc_sched_fv_pkg::AgeLimit,
    parameter  int unsigned FAIR_WINDOW       = pdc_sched_fv_pkg::FairWindow,
    parameter  int unsigned WRITE_BURST_LIMIT = pdc_sched_fv_pkg::WriteBurstLimit,
    parameter  int unsigned TURN_CLOCKS       = pdc_sched_fv_pkg::TurnClocks,
    parameter  int unsigned RUN_CLOCKS        = pdc_sched_fv_pkg::RunClocks,
    parameter  int unsigned HOLDER_SERVICE    = pdc_sched_fv_pkg::HolderService,
    parameter  int unsigned GRANT_GAP         = pdc_sched_fv_pkg::GrantGap,
    parameter  int unsigned OTHER_GRANTS      = pdc_sched_fv_pkg::OtherGrants,
    parameter  int unsigned AGE_BOUND         = pdc_sched_fv_pkg::AgeBound,
    parameter  int unsigned GRANT_LAG         = pdc_sched_fv_pkg::GrantLag,
    parameter  int unsigned MISS_PHASE        = pdc_sched_fv_pkg::MissPhase,
    parameter  int unsigned CLOSED_PHASE      = pdc_sched_fv_pkg::ClosedPhase,
    parameter  int unsigned HIT_PHASE         = pdc_sched_fv_pkg::HitPhase,
    // Property groups asserted: service, gap, turns, order, helpers, miss
    // phase, closed phase, hit phase
    parameter  logic [7:0]  CHECKS            = 8'b11111111,
    // Set where the proof script frees the registered command of stage 2
    parameter  bit          FREE_ISSUE        = 1'b0,
    // Set for the bounded check from reset with every request in one bank
    parameter  bit          NARROW            = 1'b0,
    localparam int unsigned EntryBits         = $clog2(QUEUE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request fields, narrowed to the banks and rows below
    input logic       qreq_valid_i,
    input logic       qreq_write_i,
    input logic       qreq_bg_i,
    input logic [1:0] qreq_bank_i,
    input logic       qreq_row_i,
    input logic [1:0] qreq_col_i,

    // Raw legality per bank, before the fairness window
    input logic [7:0] legal_act_i,
    input logic [7:0] legal_pre_i,
    input logic [7:0] legal_rd_i,
    input logic [7:0] legal_wr_i,

    // Tracked entry, held constant after reset
    input logic                 track_write_i,
    input logic [EntryBits-1:0] track_index_i
);

  localparam int unsigned Banks = 8;
  localparam int unsigned RunWidth = $clog2(FAIR_WINDOW + 1);
  localparam int unsigned AgeWidth = $clog2(AGE_BOUND + 2);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  cfg_t cfg;

  always_comb begin
    cfg              = '0;
    cfg.trddata_en   = 6'd13;
    cfg.tphy_wrlat   = 6'd9;
    cfg.tphy_wrdata  = 4'd2;
    cfg.dm_en        = 1'b1;
    cfg.wq_high      = QueueCountWidth'(QUEUE_DEPTH - 1);
    cfg.wq_low       = QueueCountWidth'(1);
    cfg.rd_age_limit = 12'(AGE_LIMIT);
    cfg.wr_age_limit = 12'(AGE_LIMIT);
  end

  // ===========================================================================
  // Legality with a fairness window
  // ===========================================================================

  // A legality bit that has been low for FAIR_WINDOW clocks is forced high.
  // legal_now is legal_next of the previous clock, so a candidate found with
  // legal_next is still legal in stage 2.
  legal_t                                legal_now;
  legal_t                                legal_next;
  logic   [3:0][Banks-1:0]               legal_raw;
  logic   [3:0][Banks-1:0]               legal_in;
  logic   [3:0][Banks-1:0][RunWidth-1:0] low_run_q;

  assign legal_raw = {legal_wr_i, legal_rd_i, legal_pre_i, legal_act_i};

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < Banks; b++) begin
        legal_in[c][b] = legal_raw[c][b] || (low_run_q[c][b] >= RunWidth'(FAIR_WINDOW));
      end
    end
  end

  // Built apart and assigned whole, because the slang front end of Yosys
  // reads uninitialized memory (valgrind) for a struct built field by field
  // in a loop
  logic [3:0][BankIds-1:0][Phases-1:0] legal_cmd;

  always_comb begin
    legal_cmd = '0;
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < Banks; b++) begin
        legal_cmd[c][b] = {Phases{legal_in[c][b]}};
      end
    end
  end

  assign legal_next = '{act: legal_cmd[0], pre: legal_cmd[1], rd: legal_cmd[2], wr: legal_cmd[3], default: '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_now <= '0;
      low_run_q <= '0;
    end else begin
      legal_now <= legal_next;
      for (int c = 0; c < 4; c++) begin
        for (int b = 0; b < Banks; b++) begin
          low_run_q[c][b] <= legal_in[c][b] ? '0 : low_run_q[c][b] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Rank 0, two bank groups, rows 0 and 1, columns 0 to 3 and no real-time
  // class. A request is dropped when its queue is full or when it is a write
  // to a line that already has a queued write, as map_arb does.
  queue_req_t                       qreq;
  logic                             qreq_valid;
  logic       [QueueCountWidth-1:0] rq_count;
  logic       [QueueCountWidth-1:0] wq_count;
  logic                             wr_lookup_hit;
  logic                             room;

  always_comb begin
    qreq           = '0;
    qreq.write     = qreq_write_i;
    qreq.addr.bg   = {1'b0, qreq_bg_i};
    qreq.addr.bank = qreq_bank_i;
    qreq.addr.row  = RowWidth'(qreq_row_i);
    qreq.addr.col  = BurstColWidth'(qreq_col_i);
  end

  assign room       = qreq_write_i ? (wq_count < QueueCountWidth'(QUEUE_DEPTH)) :
                                   (rq_count < QueueCountWidth'(QUEUE_DEPTH));
  assign qreq_valid = qreq_valid_i && room && !(qreq_write_i && wr_lookup_hit);

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  dram_cmd_t                    row_cmd;
  dram_cmd_t                    cas_cmd;
  sched_status_t                status;
  logic                         maint_ready;
  logic          [RanksMax-1:0] rank_idle;
  logic                         queues_empty;

  pdc_sched #(
      .DQ_WIDTH         (64),
      .DEVICE_WIDTH     (16),
      .RANKS            (1),
      .QUEUE_DEPTH      (QUEUE_DEPTH),
      .MERGE_SLOTS      (1),
      // Limits shrunk so that every term of the bound is a few clocks
      .WRITE_BURST_LIMIT(WRITE_BURST_LIMIT),
      .TURN_CLOCKS      (TURN_CLOCKS),
      .RUN_CLOCKS       (RUN_CLOCKS)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .qreq_valid_i       (qreq_valid),
      .qreq_i             (qreq),
      .rq_count_o         (rq_count),
      .wq_count_o         (wq_count),
      .wr_lookup_valid_i  (qreq_valid_i && qreq_write_i),
      .wr_lookup_i        (qreq.addr),
      .wr_lookup_hit_o    (wr_lookup_hit),
      .legal_now_i        (legal_now),
      .legal_next_i       (legal_next),
      .rank_block_i       ('0),
      .maint_cmd_valid_i  (1'b0),
      .maint_cmd_i        ('0),
      .maint_cmd_ready_o  (maint_ready),
      .rank_idle_o        (rank_idle),
      .queues_empty_o     (queues_empty),
      .rd_fifo_ready_i    (1'b1),
      .merge_filled_i     (1'b0),
      .merge_filled_slot_i('0),
      .merge_free_i       (1'b0),
      .merge_free_slot_i  ('0),
      .row_cmd_o          (row_cmd),
      .cas_cmd_o          (cas_cmd),
      .status_o           (status)
  );

  // ===========================================================================
  // Queue views
  // ===========================================================================

  // Index 0 is the read queue and 1 the write queue
  typedef logic [QUEUE_DEPTH-1:0] vec_t;
  typedef logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] matrix_t;

  vec_t    [1:0] valid;
  vec_t    [1:0] expired;
  vec_t    [1:0] leaving;
  vec_t    [1:0] alloc_here;
  matrix_t [1:0] older;
  vec_t    [1:0] oldest;
  logic    [1:0] has_expired;
  logic    [1:0] head_leaves;

  assign valid[0]      = u_dut.u_rdq.valid_q;
  assign valid[1]      = u_dut.u_wrq.valid_q;
  assign expired[0]    = u_dut.u_rdq.expired_q;
  assign expired[1]    = u_dut.u_wrq.expired_q;
  assign leaving[0]    = u_dut.u_rdq.leaving;
  assign leaving[1]    = u_dut.u_wrq.leaving;
  assign alloc_here[0] = u_dut.u_rdq.alloc_here;
  assign alloc_here[1] = u_dut.u_wrq.alloc_here;
  assign older[0]      = u_dut.u_rdq.older_q;
  assign older[1]      = u_dut.u_wrq.older_q;

  // Oldest expired entry of each queue, from the age matrix
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      vec_t set;
      set = valid[q] & expired[q];
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        oldest[q][i] = set[i] && (&(~set | older[q][i] | (vec_t'(1) << i)));
      end
      has_expired[q] = |set;
      head_leaves[q] = |(oldest[q] & leaving[q]);
    end
  end

  // ===========================================================================
  // Age holders
  // ===========================================================================

  localparam int unsigned ServiceWidth = $clog2(HOLDER_SERVICE + 2);
  localparam int unsigned GapWidth = $clog2(GRANT_GAP + 2);
  localparam int unsigned OtherWidth = $clog2(OTHER_GRANTS + 2);

  holder_t [     BankIds-1:0] holder;
  logic    [       Banks-1:0] age_held;
  logic    [       Banks-1:0] age_held_q;
  logic    [       Banks-1:0] grant_bank;
  logic                       age_any;
  logic    [             1:0] grant;
  logic    [EntryBits-1:0]    grant_index;

  assign holder = u_dut.u_banks.holder_q;

  always_comb begin
    grant       = '0;
    grant_index = '0;
    for (int b = 0; b < Banks; b++) begin
      age_held[b]   = holder[b].valid && !holder[b].rt;
      grant_bank[b] = age_held[b] && !age_held_q[b];
      if (grant_bank[b]) begin
        grant[holder[b].write] = 1'b1;
        grant_index            = EntryBits'(holder[b].index);
      end
    end
    age_any = |age_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_held_q <= '0;
    end else begin
      age_held_q <= age_held;
    end
  end

  // ===========================================================================
  // Counters of the local bounds
  // ===========================================================================

  // Clocks of the current age holder, clocks without a holder while a queue
  // has an expired entry, and grants of the other queue since the last event
  // of a queue with an expired entry
  logic [ServiceWidth-1:0]      service_q;
  logic [1:0][  GapWidth-1:0]   gap_q;
  logic [1:0][OtherWidth-1:0]   other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_q <= '0;
      gap_q     <= '0;
      other_q   <= '0;
    end else begin
      if (!age_any) service_q <= '0;
      else if (service_q <= ServiceWidth'(HOLDER_SERVICE)) service_q <= service_q + 1'b1;

      for (int q = 0; q < 2; q++) begin
        if (age_any || !has_expired[q] || head_leaves[q]) gap_q[q] <= '0;
        else if (gap_q[q] <= GapWidth'(GRANT_GAP)) gap_q[q] <= gap_q[q] + 1'b1;

        if (!has_expired[q]) other_q[q] <= '0;
        else if (grant[q] || head_leaves[q]) other_q[q] <= OtherWidth'(grant[1-q]);
        else if (grant[1-q] && (other_q[q] <= OtherWidth'(OTHER_GRANTS))) begin
          other_q[q] <= other_q[q] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Phases of the holder service
  // ===========================================================================

  // Clocks of the current age holder, past its grant lag, in which its bank
  // is open with another row, closed, or open with its own row
  localparam int unsigned PhaseWidth = $clog2(HIT_PHASE + 2);

  logic                         holder_write;
  logic [      EntryBits-1:0]   holder_index;
  logic [        Banks-1:0]     holder_bank;
  logic [       RowWidth-1:0]   holder_row;
  logic                         bank_open;
  logic [       RowWidth-1:0]   bank_row;
  logic                         past_lag;
  logic                         phase_miss;
  logic                         phase_closed;
  logic                         phase_hit;
  logic [2:0][PhaseWidth-1:0]   phase_q;

  always_comb begin
    holder_write = 1'b0;
    holder_index = '0;
    holder_bank  = '0;
    for (int b = 0; b < Banks; b++) begin
      if (age_held[b]) begin
        holder_write   = holder[b].write;
        holder_index   = EntryBits'(holder[b].index);
        holder_bank[b] = 1'b1;
      end
    end
    holder_row = holder_write ? u_dut.u_wrq.req_q[holder_index].addr.row :
                                u_dut.u_rdq.req_q[holder_index].addr.row;
    bank_open  = |(holder_bank & u_dut.u_banks.open_q);
    bank_row   = '0;
    for (int b = 0; b < Banks; b++) begin
      if (holder_bank[b]) bank_row = u_dut.u_banks.row_q[b];
    end
  end

  assign past_lag     = age_any && (service_q >= ServiceWidth'(GRANT_LAG));
  assign phase_miss   = past_lag && bank_open && (bank_row != holder_row);
  assign phase_closed = past_lag && !bank_open;
  assign phase_hit    = past_lag && bank_open && (bank_row == holder_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (!age_any) begin
      phase_q <= '0;
    end else begin
      if (phase_miss && (phase_q[0] <= PhaseWidth'(MISS_PHASE))) phase_q[0] <= phase_q[0] + 1'b1;
      if (phase_closed && (phase_q[1] <= PhaseWidth'(CLOSED_PHASE))) begin
        phase_q[1] <= phase_q[1] + 1'b1;
      end
      if (phase_hit && (phase_q[2] <= PhaseWidth'(HIT_PHASE))) phase_q[2] <= phase_q[2] + 1'b1;
    end
  end

  // ===========================================================================
  // Age order
  // ===========================================================================

  // Entries ahead of each entry in the previous clock, and the entries that
  // were written then
  vec_t    [1:0] valid_q;
  vec_t    [1:0] alloc_here_q;
  matrix_t [1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      alloc_here_q <= '0;
      older_q      <= '0;
    end else begin
      valid_q      <= valid;
      alloc_here_q <= alloc_here;
      older_q      <= older;
    end
  end

  logic [1:0] ahead_joined;
  logic [1:0] order_broken;
  logic [1:0] grant_behind;

  always_comb begin
    ahead_joined = '0;
    order_broken = '0;
    grant_behind = '0;
    for (int q = 0; q < 2; q++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        logic staying;
        staying = valid[q][j] && valid_q[q][j] && !alloc_here_q[q][j];
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (i != j) begin
            if (staying && valid[q][i] && older[q][i][j] &&
                !(valid_q[q][i] && older_q[q][i][j] && !alloc_here_q[q][i])) begin
              ahead_joined[q] = 1'b1;
            end
            if (valid[q][i] && valid[q][j] && older[q][i][j] && expired[q][j] &&
                !expired[q][i]) begin
              order_broken[q] = 1'b1;
            end
          end
        end
      end
      if (grant[q]) begin
        if (!(valid[q][grant_index] && expired[q][grant_index])) grant_behind[q] = 1'b1;
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (valid[q][i] && expired[q][i] && older[q][i][grant_index]) grant_behind[q] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  // Clocks since the entry was written, restarting when it is written again
  logic                q_track;
  logic                track_valid;
  logic [AgeWidth-1:0] track_age_q;

  assign q_track     = track_write_i;
  assign track_valid = valid[q_track][track_index_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_age_q <= '0;
    end else if (alloc_here[q_track][track_index_i]) begin
      track_age_q <= AgeWidth'(1);
    end else if (!track_valid || leaving[q_track][track_index_i]) begin
      track_age_q <= '0;
    end else if (track_age_q <= AgeWidth'(AGE_BOUND)) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // History before the tracked entry
  // ===========================================================================

  // The cover below shows the depth at which the write queue has filled, a
  // write drain has ended and a read turn has issued a READ before the tracked
  // entry is written
  logic filled_q;
  logic drained_q;
  logic read_turn_q;
  logic track_alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q    <= 1'b0;
      drained_q   <= 1'b0;
      read_turn_q <= 1'b0;
    end else begin
      if (wq_count == QueueCountWidth'(QUEUE_DEPTH)) filled_q <= 1'b1;
      if (filled_q && status.write_mode && (wq_count <= cfg.wq_low)) drained_q <= 1'b1;
      if (drained_q && !status.write_mode && cas_cmd.valid && (cas_cmd.op == CMD_RD)) begin
        read_turn_q <= 1'b1;
      end
    end
  end

  assign track_alloc = track_valid && (track_age_q == AgeWidth'(1));

  // Each queue full, then not full after an entry left, then full again
  logic [1:0] full_seen_q;
  logic [1:0] emptied_q;
  logic [1:0] refilled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_seen_q <= '0;
      emptied_q   <= '0;
      refilled_q  <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        if (&valid[q]) full_seen_q[q] <= 1'b1;
        if (full_seen_q[q] && |leaving[q]) emptied_q[q] <= 1'b1;
        if (emptied_q[q] && !(&valid_q[q]) && (&valid[q])) refilled_q[q] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Helper invariants of the service proof
  logic [QueueCountWidth-1:0] rd_queued;
  logic [QueueCountWidth-1:0] wr_queued;
  logic                       holder_broken;
  logic                       dep_broken;
  logic                       table_broken;
  logic                       entry_broken;

  always_comb begin
    rd_queued = QueueCountWidth'(u_dut.new_q.valid && !u_dut.new_q.req.write);
    wr_queued = QueueCountWidth'(u_dut.new_q.valid && u_dut.new_q.req.write);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      rd_queued += QueueCountWidth'(valid[0][e]);
      wr_queued += QueueCountWidth'(valid[1][e]);
    end
    holder_broken = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      logic [EntryBits-1:0] index;
      logic [BankIdWidth-1:0] bank;
      index = EntryBits'(holder[b].index);
      bank  = holder[b].write ? u_dut.wr_bank[index] : u_dut.rd_bank[index];
      if (holder[b].rt) holder_broken = 1'b1;
      if (holder[b].valid) begin
        if (!valid[holder[b].write][index]) holder_broken = 1'b1;
        if (!holder[b].write && ((holder[b].dep_valid != u_dut.u_rdq.dep_q[index]) ||
            (holder[b].dep_valid &&
             (holder[b].dep_index != u_dut.u_rdq.dep_index_q[index])))) begin
          holder_broken = 1'b1;
        end
        if (bank != BankIdWidth'(b)) holder_broken = 1'b1;
        if (!holder[b].write && holder[b].dep_valid &&
            !(valid[1][EntryBits'(holder[b].dep_index)] &&
              u_dut.u_wrq.urgent_q[EntryBits'(holder[b].dep_index)] &&
              (u_dut.wr_bank[EntryBits'(holder[b].dep_index)] == BankIdWidth'(b)) &&
              (u_dut.u_wrq.req_q[EntryBits'(holder[b].dep_index)].addr.row ==
               u_dut.u_rdq.req_q[index].addr.row))) begin
          holder_broken = 1'b1;
        end
      end
    end
    table_broken = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic [BankIdWidth-1:0] bank;
      bank = u_dut.rd_bank[e];
      if (u_dut.u_rdq.open_q[e] != u_dut.u_banks.open_q[bank]) table_broken = 1'b1;
      if (u_dut.u_rdq.hit_q[e] != (u_dut.u_banks.open_q[bank] &&
          (u_dut.u_banks.row_q[bank] == u_dut.u_rdq.req_q[e].addr.row))) begin
        table_broken = 1'b1;
      end
      bank = u_dut.wr_bank[e];
      if (u_dut.u_wrq.open_q[e] != u_dut.u_banks.open_q[bank]) table_broken = 1'b1;
      if (u_dut.u_wrq.hit_q[e] != (u_dut.u_banks.open_q[bank] &&
          (u_dut.u_banks.row_q[bank] == u_dut.u_wrq.req_q[e].addr.row))) begin
        table_broken = 1'b1;
      end
    end
    entry_broken = 1'b0;
    for (int q = 0; q < 2; q++) begin
      vec_t pick;
      logic [QUEUE_DEPTH-1:0][11:0] age;
      pick = q ? u_dut.u_wrq.free_pick_q : u_dut.u_rdq.free_pick_q;
      age  = q ? u_dut.u_wrq.age_q : u_dut.u_rdq.age_q;
      if (!(&valid[q]) && (pick != (~valid[q] & (valid[q] + 1'b1)))) entry_broken = 1'b1;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if ((i != j) && valid[q][i] && valid[q][j] && (older[q][i][j] == older[q][j][i])) begin
            entry_broken = 1'b1;
          end
          if ((i != j) && q && valid[1][i] && valid[1][j] &&
              (u_dut.u_wrq.req_q[i].addr == u_dut.u_wrq.req_q[j].addr)) begin
            entry_broken = 1'b1;
          end
        end
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (valid[q][e] && ((age[e] > 12'(AGE_LIMIT)) || (expired[q][e] != (age[e] == '0)))) begin
          entry_broken = 1'b1;
        end
      end
    end
    if (u_dut.issue.cas_valid) begin
      logic [EntryBits-1:0] index;
      index = EntryBits'(u_dut.issue.cas_index);
      if (!valid[u_dut.issue.cas_write_queue][index]) entry_broken = 1'b1;
      if ((u_dut.issue.cas_write_queue ? u_dut.wr_bank[index] : u_dut.rd_bank[index]) !=
          u_dut.issue.cas_bank) begin
        entry_broken = 1'b1;
      end
    end
    dep_broken = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (valid[0][e] && u_dut.u_rdq.dep_q[e] &&
          !(valid[1][EntryBits'(u_dut.u_rdq.dep_index_q[e])] &&
            u_dut.u_wrq.urgent_q[EntryBits'(u_dut.u_rdq.dep_index_q[e])] &&
            (u_dut.wr_bank[EntryBits'(u_dut.u_rdq.dep_index_q[e])] == u_dut.rd_bank[e]) &&
            (u_dut.u_wrq.req_q[EntryBits'(u_dut.u_rdq.dep_index_q[e])].addr.row ==
             u_dut.u_rdq.req_q[e].addr.row))) begin
        dep_broken = 1'b1;
      end
    end
  end

  if (CHECKS[0]) begin : g_service
    HolderServed :
    assert property (@(posedge clk_i) !rst_ni || (service_q <= ServiceWidth'(HOLDER_SERVICE)));
  end

  if (CHECKS[5]) begin : g_miss
    MissPhaseBounded :
    assert property (@(posedge clk_i) !rst_ni || (phase_q[0] <= PhaseWidth'(MISS_PHASE)));
  end

  if (CHECKS[6]) begin : g_closed
    ClosedPhaseBounded :
    assert property (@(posedge clk_i) !rst_ni || (phase_q[1] <= PhaseWidth'(CLOSED_PHASE)));
  end

  if (CHECKS[7]) begin : g_hit
    HitPhaseBounded :
    assert property (@(posedge clk_i) !rst_ni || (phase_q[2] <= PhaseWidth'(HIT_PHASE)));
  end

  // Helper invariants of the hit phase
  logic [ServiceWidth-1:0] phase_sum;
  logic                    phase_sum_broken;
  logic                    issue_broken;
  logic                    dep_line_broken;

  always_comb begin
    phase_sum = ServiceWidth'(phase_q[0]) + ServiceWidth'(phase_q[1]) + ServiceWidth'(phase_q[2]);
    phase_sum_broken = (service_q <= ServiceWidth'(HOLDER_SERVICE)) &&
        (phase_sum != ((service_q > ServiceWidth'(GRANT_LAG)) ?
                       (service_q - ServiceWidth'(GRANT_LAG)) : '0));
    issue_broken = 1'b0;
    if (u_dut.issue_q.row_valid && (u_dut.issue_q.row_op == CMD_ACT) &&
        u_dut.u_banks.open_q[u_dut.issue_q.row_bank]) begin
      issue_broken = 1'b1;
    end
    if (u_dut.issue_q.row_valid && (u_dut.issue_q.row_op == CMD_PRE) &&
        !u_dut.u_banks.open_q[u_dut.issue_q.row_bank]) begin
      issue_broken = 1'b1;
    end
    if (u_dut.issue_q.cas_valid && !u_dut.u_banks.open_q[u_dut.issue_q.cas_bank]) begin
      issue_broken = 1'b1;
    end
    dep_line_broken = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (valid[0][e] && u_dut.u_rdq.dep_q[e] &&
          (u_dut.u_wrq.req_q[EntryBits'(u_dut.u_rdq.dep_index_q[e])].addr !=
           u_dut.u_rdq.req_q[e].addr)) begin
        dep_line_broken = 1'b1;
      end
    end
  end

  // Clocks since the ACT of each bank, saturating at RUN_CLOCKS
  localparam int unsigned OpenWidth = $clog2(RUN_CLOCKS + 1);

  logic [Banks-1:0][OpenWidth-1:0] open_clocks;
  logic [OpenWidth-1:0]            holder_open_clocks;
  logic                            run_broken;

  for (genvar b = 0; b < Banks; b++) begin : g_open_clocks
    assign open_clocks[b] = u_dut.u_banks.g_run[b].g_used.open_clocks_q;
  end

  // In the hit phase the holder's bank has been open for at least as many
  // clocks as the phase has counted
  always_comb begin
    holder_open_clocks = '0;
    for (int b = 0; b < Banks; b++) begin
      if (holder_bank[b]) holder_open_clocks = open_clocks[b];
    end
    run_broken = phase_hit &&
        (32'(holder_open_clocks) < ((32'(phase_q[2]) < RUN_CLOCKS) ? 32'(phase_q[2]) : RUN_CLOCKS));
  end

  if (CHECKS[7]) begin : g_hit_helpers
    PhasesMatchService : assert property (@(posedge clk_i) !rst_ni || !phase_sum_broken);
    RunMatchesPhase : assert property (@(posedge clk_i) !rst_ni || !run_broken);
    TurnWithinLimit :
    assert property (@(posedge clk_i) !rst_ni ||
                     (32'(u_dut.u_dir.turn_cas_q) <= WRITE_BURST_LIMIT));
    IssueMatchesTable : assert property (@(posedge clk_i) !rst_ni || !issue_broken);
    DependencySameAddress : assert property (@(posedge clk_i) !rst_ni || !dep_line_broken);
  end

  // Past the grant lag the bank of a holder only moves from another row to
  // closed to the holder's row
  if (|CHECKS[7:5]) begin : g_phase_order
    PhasesInOrder :
    assert property (@(posedge clk_i) !rst_ni ||
                     (((phase_q[1] == '0) || !phase_miss) &&
                      ((phase_q[2] == '0) || !(phase_miss || phase_closed))));
  end

  if (CHECKS[4]) begin : g_helpers
    HolderConsistent : assert property (@(posedge clk_i) !rst_ni || !holder_broken);
    DependencyQueued : assert property (@(posedge clk_i) !rst_ni || !dep_broken);
    TableMatches : assert property (@(posedge clk_i) !rst_ni || !table_broken);
    EntriesSane : assert property (@(posedge clk_i) !rst_ni || !entry_broken);
    CountsMatch :
    assert property (@(posedge clk_i) !rst_ni ||
                     ((rq_count == rd_queued) && (wq_count == wr_queued)));
  end

  if (CHECKS[1]) begin : g_gap
    ReadGrantFollows :
    assert property (@(posedge clk_i) !rst_ni || (gap_q[0] <= GapWidth'(GRANT_GAP)));
    WriteGrantFollows :
    assert property (@(posedge clk_i) !rst_ni || (gap_q[1] <= GapWidth'(GRANT_GAP)));
  end

  if (CHECKS[2]) begin : g_turns
    ReadTurnKept :
    assert property (@(posedge clk_i) !rst_ni || (other_q[0] <= OtherWidth'(OTHER_GRANTS)));
    WriteTurnKept :
    assert property (@(posedge clk_i) !rst_ni || (other_q[1] <= OtherWidth'(OTHER_GRANTS)));
  end

  if (CHECKS[3] || CHECKS[4]) begin : g_unique
    AgeHolderUnique :
    assert property (@(posedge clk_i) !rst_ni || ((age_held & (age_held - 1'b1)) == '0));
  end

  if (CHECKS[3]) begin : g_order
    AheadNeverJoined : assert property (@(posedge clk_i) !rst_ni || (ahead_joined == '0));
    ExpiryInOrder : assert property (@(posedge clk_i) !rst_ni || (order_broken == '0));
    GrantToOldest : assert property (@(posedge clk_i) !rst_ni || (grant_behind == '0));
    ExpiryOnTime :
    assert property (@(posedge clk_i) !rst_ni ||
                     !(track_valid && (track_age_q > AgeWidth'(AGE_LIMIT)) &&
                       !expired[q_track][track_index_i]));
  end

  // A read-queue candidate never carries a merge READ, so the freed command
  // keeps that shape, and the full design proves it
  logic issue_shape;

  assign issue_shape = !(u_dut.issue.cas_valid && u_dut.issue.cas_merge_read &&
                         !u_dut.issue.cas_write_queue);

  if (!FREE_ISSUE) begin : g_shape
    IssueShape : assert property (@(posedge clk_i) !rst_ni || issue_shape);
  end

`ifndef FORMAL
  // The bound composed from the properties above, checked in simulation only
  TrackedAgeBound :
  assert property (@(posedge clk_i) !rst_ni || (track_age_q <= AgeWidth'(AGE_BOUND)));
`endif

  TrackedAfterTurn :
  cover property (@(posedge clk_i) rst_ni && read_turn_q && track_alloc);
  BothQueuesRefilled : cover property (@(posedge clk_i) rst_ni && (&refilled_q));
  GapAtLimit : cover property (@(posedge clk_i) rst_ni && (gap_q[0] == GapWidth'(GRANT_GAP)));
  OtherAtLimit :
  cover property (@(posedge clk_i) rst_ni && (other_q[0] == OtherWidth'(OTHER_GRANTS)));

`ifdef FORMAL
  // Reset in the first clock only, and one tracked entry for the whole run.
  // These registers alone rely on initial values, which the solver starts from.
  logic                 started_q = 1'b0;
  logic                 track_write_q;
  logic [EntryBits-1:0] track_index_q;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    track_write_q <= track_write_i;
    track_index_q <= track_index_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (rst_ni);
    if (started_q) assume (track_write_i == track_write_q && track_index_i == track_index_q);
    if (FREE_ISSUE) assume (issue_shape);
    // Bank 0 of bank group 0, columns 0 and 1
    if (NARROW) assume (!qreq_bg_i && (qreq_bank_i == '0) && !qreq_col_i[1]);
  end
`endif

endmodule
