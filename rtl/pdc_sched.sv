// =============================================================================
// pdc_sched.sv : read and write queues with the two-stage pick
// =============================================================================

module pdc_sched
  import pdc_pkg::*;
#(
    parameter int unsigned DQ_WIDTH          = 64,
    parameter int unsigned DEVICE_WIDTH      = 16,
    parameter int unsigned RANKS             = 1,
    parameter int unsigned QUEUE_DEPTH       = 32,
    parameter int unsigned MERGE_SLOTS       = 4,
    // With an expired read waiting, write mode ends after WRITE_BURST_LIMIT
    // WRITEs, or after TURN_CLOCKS clocks when the writes cannot issue. The
    // read turn that follows is bounded the same way.
    parameter int unsigned WRITE_BURST_LIMIT = 16,
    parameter int unsigned TURN_CLOCKS       = 64,
    // An age holder closes the open row of its bank once the row has had
    // MinRun CAS or RUN_CLOCKS clocks since its ACT
    parameter int unsigned RUN_CLOCKS        = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Queue write from map_arb
    input  logic                             qreq_valid_i,
    input  queue_req_t                       qreq_i,
    output logic       [QueueCountWidth-1:0] rq_count_o,
    output logic       [QueueCountWidth-1:0] wq_count_o,
    input  logic                             wr_lookup_valid_i,
    input  dram_addr_t                       wr_lookup_i,
    output logic                             wr_lookup_hit_o,

    // Timing tracker
    input legal_t legal_now_i,
    input legal_t legal_next_i,

    // Maintenance
    input  logic      [RanksMax-1:0] rank_block_i,
    input  logic                     maint_cmd_valid_i,
    input  dram_cmd_t                maint_cmd_i,
    output logic                     maint_cmd_ready_o,
    output logic      [RanksMax-1:0] rank_idle_o,
    output logic                     queues_empty_o,

    // Read tag room in pdc_dfi
    input logic rd_fifo_ready_i,

    // Merge slots
    input logic                     merge_filled_i,
    input logic [MergeIdxWidth-1:0] merge_filled_slot_i,
    input logic                     merge_free_i,
    input logic [MergeIdxWidth-1:0] merge_free_slot_i,

    // Issued commands
    output dram_cmd_t     row_cmd_o,
    output dram_cmd_t     cas_cmd_o,
    output sched_status_t status_o
);

  `include "pdc_assert.svh"

  import pdc_sched_pkg::*;

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int unsigned Groups = RANKS << bg_bits(DEVICE_WIDTH);
  localparam int unsigned BurstBits = burst_idx_bits(DQ_WIDTH);

  localparam int unsigned EntryBits = $clog2(QUEUE_DEPTH);

  `PDC_ASSERT_STATIC(QueueDepthLegal, QUEUE_DEPTH >= 2 && QUEUE_DEPTH <= QueueDepthMax)
  `PDC_ASSERT_STATIC(MergeSlotsLegal, MERGE_SLOTS >= 1 && MERGE_SLOTS <= MergeSlotsMax)

  // ===========================================================================
  // Nets
  // ===========================================================================

  issue_t                                           issue;
  issue_t                                           issue_q;
  issue_t                                           issue2_q;
  logic        [      BankIds-1:0]                  touched;
  logic                                             write_mode;
  logic                                             wr_phase_q;
  logic        [     RanksMax-1:0]                  rank_stop;

  // Queues
  logic        [  QUEUE_DEPTH-1:0]                  rd_valid;
  logic        [  QUEUE_DEPTH-1:0]                  wr_valid;
  logic        [  QUEUE_DEPTH-1:0][BankIdWidth-1:0] rd_bank;
  logic        [  QUEUE_DEPTH-1:0][BankIdWidth-1:0] wr_bank;
  logic        [  QUEUE_DEPTH-1:0][  RankWidth-1:0] rd_rank;
  logic        [  QUEUE_DEPTH-1:0][  RankWidth-1:0] wr_rank;
  logic        [  QUEUE_DEPTH-1:0]                  rd_hit_ready;
  logic        [  QUEUE_DEPTH-1:0]                  rd_rt;
  logic        [  QUEUE_DEPTH-1:0]                  wr_hit_ready;
  logic        [  QUEUE_DEPTH-1:0]                  wr_hit_merge;
  logic        [  QUEUE_DEPTH-1:0]                  wr_merge_need;
  logic        [  QUEUE_DEPTH-1:0]                  wr_privileged;
  logic        [  QUEUE_DEPTH-1:0]                  wr_key_match;
  logic        [  QUEUE_DEPTH-1:0]                  wr_lookup_match;
  // Read by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             rd_full;
  logic                                             wr_full;
  logic        [      BankIds-1:0]                  bank_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             rt_eligible;
  logic                                             rd_expired;
  logic                                             rd_free;
  logic                                             wr_free;
  logic                                             wr_hold;
  logic                                             wr_expired;
  hold_req_t                                        rt_req;
  hold_req_t                                        rd_exp_req;
  hold_req_t                                        wr_exp_req;
  cand_t       [       Groups-1:0]                  rd_cas;
  cand_t       [       Groups-1:0]                  wr_cas;
  cand_t       [       Groups-1:0]                  rd_row;
  cand_t       [       Groups-1:0]                  wr_row;

  // Bank table
  holder_t     [      BankIds-1:0]                  holder;
  logic        [      BankIds-1:0]                  need_rd;
  logic        [      BankIds-1:0]                  need_wr;
  logic        [      BankIds-1:0]                  hit_rd;
  logic        [      BankIds-1:0]                  hit_wr;
  logic        [      BankIds-1:0]                  hit_merge;
  logic        [      BankIds-1:0]                  run_done;

  // Merge slots
  slot_state_e [MergeSlotsMax-1:0]                  slot_state;
  logic        [MergeSlotsMax-1:0]                  slot_free;
  logic        [MergeSlotsMax-1:0]                  slot_base_free;
  logic        [MergeSlotsMax-1:0]                  slot_base_displace;
  logic        [MergeSlotsMax-1:0]                  slot_displace;
  logic                                             slots_idle;

  // ===========================================================================
  // Phases and rank stops
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_phase_q <= 1'b0;
    end else begin
      wr_phase_q <= cfg_i.tphy_wrlat[0] ^ cfg_i.tphy_wrdata[0];
    end
  end

  always_comb begin
    rank_stop = rank_block_i;
    if (maint_cmd_valid_i) rank_stop[maint_cmd_i.rank] = 1'b1;
  end

  // ===========================================================================
  // New entry
  // ===========================================================================

  // Clock 1 registers the request with the state of its bank. Clock 2 offers
  // it to stage 2 as an ACT-only candidate and writes it into its queue with
  // its dependency and row-hit bit settled.
  typedef struct packed {
    logic               valid;
    queue_req_t         req;
    logic               closed;
    logic               held;
    logic               need_rd;
    logic               need_wr;
    logic [BankIds-1:0] bank_hot;
  } new_entry_t;

  new_entry_t                     new_d;
  new_entry_t                     new_q;
  logic                           req_closed;
  logic                           req_held;
  logic                           req_need_rd;
  logic                           req_need_wr;
  logic                           new_open;
  logic       [     RowWidth-1:0] new_row;
  logic       [  BankIdWidth-1:0] new_bank;
  logic                           alloc_open;
  logic                           alloc_hit;
  logic                           alloc_dep;
  logic       [QueueIdxWidth-1:0] alloc_dep_index;
  logic                           alloc_urgent;
  logic       [  QUEUE_DEPTH-1:0] dep_match;
  logic                           new_merge;
  logic                           new_mode_ok;
  cand_t                          new_row_cand;

  always_comb begin
    new_d         = '0;
    new_d.valid   = qreq_valid_i;
    new_d.req     = qreq_i;
    new_d.closed  = req_closed && !touched[bank_index(qreq_i.addr)];
    new_d.held    = req_held;
    new_d.need_rd = req_need_rd;
    new_d.need_wr = req_need_wr;
    // One-hot bank, limited to the banks of the build
    for (int unsigned b = 0; b < BankIds; b++) begin
      new_d.bank_hot[b] = (bank_index(qreq_i.addr) == BankIdWidth'(b)) &&
          ((b >> (BgWidth + BankWidth)) < RANKS) &&
          (((b >> BankWidth) & ((1 << BgWidth) - 1)) < (1 << bg_bits(DEVICE_WIDTH)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q <= '0;
    end else begin
      new_q <= new_d;
    end
  end

  assign new_bank = bank_index(new_q.req.addr);
  assign new_merge = new_q.req.write && new_q.req.partial && !cfg_i.dm_en;
  assign new_mode_ok = new_q.req.write ? (write_mode || new_merge || !new_q.need_rd) :
                                         (!write_mode || !new_q.need_wr);

  always_comb begin
    new_row_cand       = '0;
    new_row_cand.valid = new_q.valid && new_q.closed && !new_q.held && new_mode_ok;
    new_row_cand.write = new_q.req.write;
    new_row_cand.op    = CMD_ACT;
    new_row_cand.top   = new_q.req.rt && !new_q.req.write;
    new_row_cand.addr  = new_q.req.addr;
    new_row_cand.tag   = new_q.req.tag;
  end

  // Row-hit bit, taking the registered row command over the bank table
  always_comb begin
    alloc_open = new_open;
    alloc_hit  = new_open && (new_row == new_q.req.addr.row);
    if (issue_q.row_valid && (issue_q.row_op == CMD_ACT) && (issue_q.row_bank == new_bank)) begin
      alloc_open = 1'b1;
      alloc_hit  = (issue_q.row_addr == new_q.req.addr.row);
    end else if (issue_q.row_valid &&
                 (((issue_q.row_op == CMD_PRE) && (issue_q.row_bank == new_bank)) ||
                  (closes_rank(
            issue_q.row_op
        ) && (issue_q.row_rank == new_q.req.addr.rank)))) begin
      alloc_open = 1'b0;
      alloc_hit  = 1'b0;
    end
  end

  // Dependency on a queued write, ignoring the write that leaves now
  always_comb begin
    dep_match = wr_key_match;
    if (issue_q.cas_valid && issue_q.cas_write_queue && !issue_q.cas_merge_read) begin
      dep_match[issue_q.cas_index[EntryBits-1:0]] = 1'b0;
    end
    alloc_dep       = |dep_match;
    alloc_dep_index = '0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      alloc_dep_index |= QueueIdxWidth'(e) & {QueueIdxWidth{dep_match[e]}};
    end
  end

  assign alloc_urgent = wr_lookup_valid_i && same_line(new_q.req.addr, wr_lookup_i, BurstBits);

  // ===========================================================================
  // Write lookup from map_arb
  // ===========================================================================

  assign wr_lookup_hit_o = wr_lookup_valid_i &&
      (|wr_lookup_match || (new_q.valid && new_q.req.write && alloc_urgent));

  // ===========================================================================
  // Queues
  // ===========================================================================

  // Each queue leaves open the outputs that belong to the other direction
  // verilator lint_off PINCONNECTEMPTY
  pdc_sched_queue #(
      .WRITE       (1'b0),
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_rdq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .write_mode_i      (write_mode),
      .wr_phase_i        (wr_phase_q),
      .alloc_i           (new_q.valid && !new_q.req.write),
      .alloc_req_i       (new_q.req),
      .alloc_open_i      (alloc_open),
      .alloc_hit_i       (alloc_hit),
      .alloc_dep_i       (alloc_dep),
      .alloc_dep_index_i (alloc_dep_index),
      .alloc_urgent_i    (1'b0),
      .full_o            (rd_full),
      .dep_mark_i        (1'b0),
      .dep_mark_index_i  ('0),
      .dep_mark_rt_i     (1'b0),
      .key_i             (new_q.req.addr),
      .key_match_o       (),
      .lookup_valid_i    (1'b0),
      .lookup_i          (wr_lookup_i),
      .lookup_match_o    (),
      .issue_i           (issue_q),
      .holder_i          (holder),
      .need_rd_i         (need_rd),
      .need_wr_i         (need_wr),
      .hit_rd_i          (hit_rd),
      .hit_wr_i          (hit_wr),
      .hit_merge_i       (hit_merge),
      .run_done_i        (run_done),
      .slot_state_i      (slot_state),
      .slot_free_i       (|slot_base_free),
      .slot_displace_i   (|slot_base_displace),
      .legal_next_i      (legal_next_i),
      .rank_stop_i       (rank_stop),
      .touched_i         (touched),
      .valid_o           (rd_valid),
      .bank_o            (rd_bank),
      .rank_o            (rd_rank),
      .hit_ready_o       (rd_hit_ready),
      .hit_merge_o       (),
      .merge_need_o      (),
      .privileged_o      (),
      .rt_o              (rd_rt),
      .rt_eligible_o     (rt_eligible),
      .expired_eligible_o(rd_expired),
      .hold_o            (),
      .free_o            (rd_free),
      .rt_req_o          (rt_req),
      .exp_req_o         (rd_exp_req),
      .cas_cand_o        (rd_cas),
      .row_cand_o        (rd_row)
  );

  pdc_sched_queue #(
      .WRITE       (1'b1),
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_wrq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .write_mode_i      (write_mode),
      .wr_phase_i        (wr_phase_q),
      .alloc_i           (new_q.valid && new_q.req.write),
      .alloc_req_i       (new_q.req),
      .alloc_open_i      (alloc_open),
      .alloc_hit_i       (alloc_hit),
      .alloc_dep_i       (1'b0),
      .alloc_dep_index_i ('0),
      .alloc_urgent_i    (alloc_urgent),
      .full_o            (wr_full),
      .dep_mark_i        (new_q.valid && !new_q.req.write && alloc_dep),
      .dep_mark_index_i  (alloc_dep_index),
      .dep_mark_rt_i     (new_q.req.rt),
      .key_i             (new_q.req.addr),
      .key_match_o       (wr_key_match),
      .lookup_valid_i    (wr_lookup_valid_i),
      .lookup_i          (wr_lookup_i),
      .lookup_match_o    (wr_lookup_match),
      .issue_i           (issue_q),
      .holder_i          (holder),
      .need_rd_i         (need_rd),
      .need_wr_i         (need_wr),
      .hit_rd_i          (hit_rd),
      .hit_wr_i          (hit_wr),
      .hit_merge_i       (hit_merge),
      .run_done_i        (run_done),
      .slot_state_i      (slot_state),
      .slot_free_i       (|slot_base_free),
      .slot_displace_i   (|slot_base_displace),
      .legal_next_i      (legal_next_i),
      .rank_stop_i       (rank_stop),
      .touched_i         (touched),
      .valid_o           (wr_valid),
      .bank_o            (wr_bank),
      .rank_o            (wr_rank),
      .hit_ready_o       (wr_hit_ready),
      .hit_merge_o       (wr_hit_merge),
      .merge_need_o      (wr_merge_need),
      .privileged_o      (wr_privileged),
      .rt_o              (),
      .rt_eligible_o     (),
      .expired_eligible_o(wr_expired),
      .hold_o            (wr_hold),
      .free_o            (wr_free),
      .rt_req_o          (),
      .exp_req_o         (wr_exp_req),
      .cas_cand_o        (wr_cas),
      .row_cand_o        (wr_row)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Bank table and reservations
  // ===========================================================================

  pdc_sched_banks #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .RUN_CLOCKS  (RUN_CLOCKS)
  ) u_banks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rt_max_lines_i (cfg_i.rt_max_lines),
      .issue_i        (issue_q),
      .rt_req_i       (rt_req),
      .rd_exp_req_i   (rd_exp_req),
      .wr_exp_req_i   (wr_exp_req),
      .rd_valid_i     (rd_valid),
      .rd_bank_i      (rd_bank),
      .rd_hit_ready_i (rd_hit_ready),
      .rd_rt_i        (rd_rt),
      .wr_valid_i     (wr_valid),
      .wr_bank_i      (wr_bank),
      .wr_hit_ready_i (wr_hit_ready),
      .wr_hit_merge_i (wr_hit_merge),
      .wr_merge_need_i(wr_merge_need),
      .req_bank_i     (bank_index(qreq_i.addr)),
      .req_closed_o   (req_closed),
      .req_held_o     (req_held),
      .req_need_rd_o  (req_need_rd),
      .req_need_wr_o  (req_need_wr),
      .new_bank_i     (new_bank),
      .new_open_o     (new_open),
      .new_row_o      (new_row),
      .holder_o       (holder),
      .open_o         (bank_open),
      .need_rd_o      (need_rd),
      .need_wr_o      (need_wr),
      .hit_rd_o       (hit_rd),
      .hit_wr_o       (hit_wr),
      .hit_merge_o    (hit_merge),
      .run_done_o     (run_done)
  );

  // ===========================================================================
  // Merge slots
  // ===========================================================================

  pdc_sched_merge #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .MERGE_SLOTS(MERGE_SLOTS)
  ) u_merge (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .issue_i            (issue_q),
      .merge_filled_i     (merge_filled_i),
      .merge_filled_slot_i(merge_filled_slot_i),
      .merge_free_i       (merge_free_i),
      .merge_free_slot_i  (merge_free_slot_i),
      .wr_privileged_i    (wr_privileged),
      .state_o            (slot_state),
      .base_free_o        (slot_base_free),
      .base_displace_o    (slot_base_displace),
      .free_o             (slot_free),
      .displace_o         (slot_displace),
      .all_free_o         (slots_idle)
  );

  // ===========================================================================
  // Direction
  // ===========================================================================

  logic [QueueCountWidth-1:0] rq_count_q;
  logic [QueueCountWidth-1:0] wq_count_q;
  logic                       rt_cas;

  assign rt_cas = issue_q.cas_valid && !issue_q.cas_write_queue &&
      rd_rt[issue_q.cas_index[EntryBits-1:0]];

  pdc_sched_dir #(
      .WRITE_BURST_LIMIT(WRITE_BURST_LIMIT),
      .TURN_CLOCKS      (TURN_CLOCKS),
      .LINE_BURSTS      (1 << BurstBits)
  ) u_dir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .issue_i      (issue_q),
      .rq_count_i   (rq_count_q),
      .wq_count_i   (wq_count_q),
      .rt_eligible_i(rt_eligible),
      .rt_cas_i     (rt_cas),
      .rd_expired_i (rd_expired),
      .rd_free_i    (rd_free),
      .wr_hold_i    (wr_hold),
      .wr_free_i    (wr_free),
      .wr_expired_i (wr_expired),
      .write_mode_o (write_mode)
  );

  // ===========================================================================
  // Stage 2
  // ===========================================================================

  logic               last_bg_valid_q;
  logic [BgWidth-1:0] last_bg_q;

  pdc_sched_stage2 #(
      .GROUPS     (Groups),
      .BANK_GROUPS(1 << bg_bits(DEVICE_WIDTH)),
      .MERGE_SLOTS(MERGE_SLOTS)
  ) u_stage2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .wr_phase_i       (wr_phase_q),
      .write_mode_i     (write_mode),
      .rd_cas_i         (rd_cas),
      .wr_cas_i         (wr_cas),
      .rd_row_i         (rd_row),
      .wr_row_i         (wr_row),
      .new_row_i        (new_row_cand),
      .new_bank_hot_i   (new_q.bank_hot),
      .prev_i           (issue_q),
      .prev2_i          (issue2_q),
      .last_bg_valid_i  (last_bg_valid_q),
      .last_bg_i        (last_bg_q),
      .legal_now_i      (legal_now_i),
      .rank_block_i     (rank_block_i),
      .rd_fifo_ready_i  (rd_fifo_ready_i),
      .maint_cmd_valid_i(maint_cmd_valid_i),
      .maint_cmd_i      (maint_cmd_i),
      .slot_free_i      (slot_free),
      .slot_displace_i  (slot_displace),
      .row_cmd_o        (row_cmd_o),
      .cas_cmd_o        (cas_cmd_o),
      .maint_cmd_ready_o(maint_cmd_ready_o),
      .issue_o          (issue),
      .touched_o        (touched)
  );

  // Every table follows the registered choice, one clock after stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q         <= '0;
      issue2_q        <= '0;
      last_bg_valid_q <= 1'b0;
      last_bg_q       <= '0;
    end else begin
      issue_q  <= issue;
      issue2_q <= issue_q;
      if (issue.cas_valid) begin
        last_bg_valid_q <= 1'b1;
        last_bg_q       <= cas_cmd_o.bg;
      end
    end
  end

  // ===========================================================================
  // Counts and status
  // ===========================================================================

  logic read_issued;
  logic write_issued;

  assign read_issued  = issue_q.cas_valid && !issue_q.cas_write_queue;
  assign write_issued = issue_q.cas_valid && issue_q.cas_write_queue && !issue_q.cas_merge_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_count_q <= '0;
      wq_count_q <= '0;
    end else begin
      rq_count_q <= rq_count_q + QueueCountWidth'(qreq_valid_i && !qreq_i.write) -
          QueueCountWidth'(read_issued);
      wq_count_q <= wq_count_q + QueueCountWidth'(qreq_valid_i && qreq_i.write) -
          QueueCountWidth'(write_issued);
    end
  end

  assign rq_count_o = rq_count_q;
  assign wq_count_o = wq_count_q;

  always_comb begin
    status_o            = '0;
    status_o.write_mode = write_mode;
    status_o.rq_count   = rq_count_q;
    status_o.wq_count   = wq_count_q;
  end

  // ===========================================================================
  // Idle flags
  // ===========================================================================

  logic [RanksMax-1:0] rank_idle_d;
  logic [RanksMax-1:0] rank_queued;
  logic                queues_empty_d;
  logic                entries_valid;
  logic                entries_valid_q;

  always_comb begin
    for (int unsigned r = 0; r < RanksMax; r++) begin
      logic [QUEUE_DEPTH-1:0] rd_here;
      logic [QUEUE_DEPTH-1:0] wr_here;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        rd_here[e] = rd_valid[e] && (rd_rank[e] == RankWidth'(r));
        wr_here[e] = wr_valid[e] && (wr_rank[e] == RankWidth'(r));
      end
      rank_queued[r] = |rd_here || |wr_here ||
          (new_q.valid && (new_q.req.addr.rank == RankWidth'(r)));
      rank_idle_d[r] = !rank_queued[r] && !(qreq_valid_i && (qreq_i.addr.rank == RankWidth'(r)));
    end
  end

  // Stage-1 registers hold only entries that were valid in the previous clock
  assign entries_valid = |rd_valid || |wr_valid;

  always_comb begin
    queues_empty_d = !(|rd_valid) && !(|wr_valid) && !new_q.valid && slots_idle;
    if (entries_valid_q) queues_empty_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_valid_q <= 1'b0;
      rank_idle_o     <= '1;
      queues_empty_o  <= 1'b1;
    end else begin
      entries_valid_q <= entries_valid;
      rank_idle_o     <= rank_idle_d;
      queues_empty_o  <= queues_empty_d;
    end
  end

  // The flag is registered, so it also clears for a request arriving now,
  // which is in new_q when pdc_maint reads the flag.
  `PDC_ASSERT(IdleRankHasNothingQueued, (rank_idle_o & rank_queued) == '0)

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(
      CasAndRowDifferentBanks,
      (cas_cmd_o.valid && row_cmd_o.valid && !closes_rank(row_cmd_o.op
      )) |-> ({cas_cmd_o.rank, cas_cmd_o.bg, cas_cmd_o.bank} != {row_cmd_o.rank, row_cmd_o.bg, row_cmd_o.bank}))
  `PDC_ASSERT(CasToOpenRow, cas_cmd_o.valid |-> bank_open[{cas_cmd_o.rank, cas_cmd_o.bg,
                                                           cas_cmd_o.bank}])
  `PDC_ASSERT(NoCasIntoBlockedRank, cas_cmd_o.valid |-> !rank_block_i[cas_cmd_o.rank])
  `PDC_ASSERT(NoRowIntoBlockedRank,
              (row_cmd_o.valid && !maint_cmd_ready_o) |-> !rank_block_i[row_cmd_o.rank])
  `PDC_ASSERT(ReadNeedsFifoRoom, (cas_cmd_o.valid && cas_cmd_o.op == CMD_RD) |-> rd_fifo_ready_i)
  `PDC_ASSERT(MaintReadyNeedsValid, maint_cmd_ready_o |-> maint_cmd_valid_i)
  `PDC_ASSERT(NewEntryHasRoom, new_q.valid |-> !(new_q.req.write ? wr_full : rd_full))
  `PDC_ASSERT(CountsInRange, (rq_count_q <= QUEUE_DEPTH) && (wq_count_q <= QUEUE_DEPTH))
  `PDC_ASSERT_KNOWN(RowCmdKnown, row_cmd_o.valid)
  `PDC_ASSERT_KNOWN(CasCmdKnown, cas_cmd_o.valid)
  `PDC_COVER(CasAndRowTogether, cas_cmd_o.valid && row_cmd_o.valid)
  `PDC_COVER(NewEntryAct,
             new_q.valid && row_cmd_o.valid && (row_cmd_o.op == CMD_ACT) && (bank_index(
             new_q.req.addr) == {row_cmd_o.rank, row_cmd_o.bg, row_cmd_o.bank}))
  `PDC_COVER(WriteModeEntered, write_mode)
  `PDC_COVER(MergeSlotTaken, issue.cas_valid && issue.cas_displace)
  `PDC_COVER(RefreshInWriteDrain, |rank_block_i && write_mode && (wq_count_q != '0))
  `PDC_COVER(
      BankGroupAlternation, cas_cmd_o.valid && !$past(cas_cmd_o.valid) && $past(cas_cmd_o.valid, 2)
      && (cas_cmd_o.rank == $past(cas_cmd_o.rank, 2)) && (cas_cmd_o.bg != $past(cas_cmd_o.bg, 2)
      ) && ((5'd4 + 5'(cas_cmd_o.phase) - 5'($past(cas_cmd_o.phase, 2))) == 5'(cfg_i.ccd_s)))

endmodule
