// =============================================================================
// pdc_sched_queue.sv : scheduler queue with age matrix and stage 1
// =============================================================================

module pdc_sched_queue
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter  bit          WRITE        = 1'b0,
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned DEVICE_WIDTH = 16,
    parameter  int unsigned RANKS        = 1,
    parameter  int unsigned QUEUE_DEPTH  = 32,
    localparam int unsigned Groups       = RANKS << bg_bits(DEVICE_WIDTH)
) (
    input logic clk_i,
    input logic rst_ni,
    // Shared structs, of which the queue reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic write_mode_i,
    input logic wr_phase_i,

    // Entry write
    input  logic                           alloc_i,
    input  queue_req_t                     alloc_req_i,
    input  logic                           alloc_open_i,
    input  logic                           alloc_hit_i,
    input  logic                           alloc_dep_i,
    input  logic       [QueueIdxWidth-1:0] alloc_dep_index_i,
    input  logic                           alloc_urgent_i,
    output logic                           full_o,

    // Dependency of a new read on an entry of this queue
    input logic                     dep_mark_i,
    input logic [QueueIdxWidth-1:0] dep_mark_index_i,
    input logic                     dep_mark_rt_i,

    // Address compares
    input  dram_addr_t                   key_i,
    output logic       [QUEUE_DEPTH-1:0] key_match_o,
    input  logic                         lookup_valid_i,
    input  dram_addr_t                   lookup_i,
    output logic       [QUEUE_DEPTH-1:0] lookup_match_o,

    // Commands issued in this clock
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bank reservations and per-bank summaries
    input holder_t [BankIds-1:0] holder_i,
    input logic    [BankIds-1:0] need_rd_i,
    input logic    [BankIds-1:0] need_wr_i,
    input logic    [BankIds-1:0] hit_rd_i,
    input logic    [BankIds-1:0] hit_wr_i,
    input logic    [BankIds-1:0] hit_merge_i,
    input logic    [BankIds-1:0] run_done_i,

    // Merge slots
    input slot_state_e [MergeSlotsMax-1:0] slot_state_i,
    input logic                            slot_free_i,
    input logic                            slot_displace_i,

    // Legality for the next clock and rank stops
    /* verilator lint_off UNUSEDSIGNAL */
    input legal_t                legal_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [RanksMax-1:0] rank_stop_i,
    input logic   [ BankIds-1:0] touched_i,

    // Entry view
    output logic [QUEUE_DEPTH-1:0]                  valid_o,
    output logic [QUEUE_DEPTH-1:0][BankIdWidth-1:0] bank_o,
    output logic [QUEUE_DEPTH-1:0][  RankWidth-1:0] rank_o,
    output logic [QUEUE_DEPTH-1:0]                  hit_ready_o,
    output logic [QUEUE_DEPTH-1:0]                  hit_merge_o,
    output logic [QUEUE_DEPTH-1:0]                  merge_need_o,
    output logic [QUEUE_DEPTH-1:0]                  privileged_o,
    output logic [QUEUE_DEPTH-1:0]                  rt_o,

    // Direction control
    output logic rt_eligible_o,
    output logic expired_eligible_o,
    output logic hold_o,
    output logic free_o,

    // Reservation requests
    output hold_req_t rt_req_o,
    output hold_req_t exp_req_o,

    // Stage-1 candidates per rank and bank group
    output cand_t [Groups-1:0] cas_cand_o,
    output cand_t [Groups-1:0] row_cand_o
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int unsigned BgBits = bg_bits(DEVICE_WIDTH);
  localparam int unsigned BankGroups = 1 << BgBits;
  localparam int unsigned BurstBits = burst_idx_bits(DQ_WIDTH);
  localparam int unsigned AgeWidth = 12;

  typedef logic [QUEUE_DEPTH-1:0] vec_t;
  typedef logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] matrix_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned group_of(input dram_addr_t addr);
    int unsigned rank;
    int unsigned bg;
    rank = (RANKS > 1) ? 32'(addr.rank) : 0;
    bg   = 32'(addr.bg) & (BankGroups - 1);
    return rank * BankGroups + bg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // First member of a set under a total order, as an AND-OR over the matrix
  function automatic vec_t pick_first(input vec_t set, input matrix_t order);
    vec_t win;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      win[i] = set[i] && (&(~set | order[i] | (vec_t'(1) << i)));
    end
    return win;
  endfunction

  // Index of a one-hot vector, each bit an OR over the entries that set it
  function automatic logic [QueueIdxWidth-1:0] encode(input vec_t onehot);
    logic [QueueIdxWidth-1:0] index;
    for (int unsigned k = 0; k < QueueIdxWidth; k++) begin
      vec_t sets;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) sets[i] = ((i >> k) & 1) != 0;
      index[k] = |(onehot & sets);
    end
    return index;
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================

  vec_t                                            valid_q;
  queue_req_t [QUEUE_DEPTH-1:0]                    req_q;
  vec_t                                            open_q;
  vec_t                                            hit_q;
  logic       [QUEUE_DEPTH-1:0][     AgeWidth-1:0] age_q;
  vec_t                                            expired_q;
  matrix_t                                         older_q;

  // Reads: the write this entry waits for
  vec_t                                            dep_q;
  logic       [QUEUE_DEPTH-1:0][QueueIdxWidth-1:0] dep_index_q;

  // Writes: urgency and merge slot. The read queue leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  vec_t                                            urgent_q;
  vec_t                                            lookup_q;
  /* verilator lint_on UNUSEDSIGNAL */
  vec_t                                            rt_dep_q;
  vec_t                                            slot_valid_q;
  logic       [QUEUE_DEPTH-1:0][MergeIdxWidth-1:0] slot_q;

  // Reservation and bank summaries, one clock behind the bank table
  vec_t                                            age_held_q;
  vec_t                                            rt_held_q;
  vec_t                                            reserved_q;
  vec_t                                            privileged_q;
  vec_t                                            need_rd_q;
  vec_t                                            need_wr_q;
  vec_t                                            hit_rd_q;
  vec_t                                            hit_wr_q;
  vec_t                                            hit_merge_q;
  vec_t                                            run_done_q;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  vec_t                                            alloc_onehot;
  vec_t                                            leaving;

  // The lowest free entry is found from the next valid bits and registered,
  // so the entry written in a clock is known from its start. The search runs
  // in blocks of eight, because a synthesis tool shares the prefixes of one
  // flat search into a chain as long as the queue.
  localparam int unsigned Block = 8;
  localparam int unsigned Blocks = (QUEUE_DEPTH + Block - 1) / Block;

  vec_t              valid_next;
  vec_t              free_pick_d;
  vec_t              free_pick_q;
  logic [Blocks-1:0] block_full;

  always_comb begin
    valid_next = (valid_q & ~leaving) | (alloc_onehot & {QUEUE_DEPTH{alloc_i}});
    for (int unsigned b = 0; b < Blocks; b++) begin
      vec_t in_block;
      for (int unsigned j = 0; j < QUEUE_DEPTH; j++) in_block[j] = (j / Block == b);
      block_full[b] = &(valid_next | ~in_block);
    end
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      vec_t              below;
      logic [Blocks-1:0] blocks_below;
      for (int unsigned j = 0; j < QUEUE_DEPTH; j++) below[j] = (j < i) && (j / Block == i / Block);
      for (int unsigned b = 0; b < Blocks; b++) blocks_below[b] = (b < i / Block);
      free_pick_d[i] = !valid_next[i] && (&(valid_next | ~below)) &&
          (&(block_full | ~blocks_below));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_pick_q <= vec_t'(1);
    end else begin
      free_pick_q <= free_pick_d;
    end
  end

  assign alloc_onehot = free_pick_q;

  assign full_o       = &valid_q;

  // ===========================================================================
  // Per-entry decode
  // ===========================================================================

  logic    [QUEUE_DEPTH-1:0][BankIdWidth-1:0] bank_id;
  logic                                       rd_phase;
  vec_t                                       rt_class;
  vec_t                                       need_merge;
  vec_t                                       write_ok;
  vec_t                                       merge_read_need;
  vec_t                                       cas_ready;
  vec_t                                       row_ready;
  vec_t                                       top;
  matrix_t                                    beats;

  assign rd_phase = cfg_i.trddata_en[0];

  // Class
  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      rt_class[e] = WRITE ? rt_dep_q[e] : req_q[e].rt;
      top[e]      = rt_class[e] || privileged_q[e];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      logic unblocked;
      logic slot_filled;
      logic slot_ok;
      logic mode_row_ok;
      logic pre_ok;
      logic act_legal;
      logic pre_legal;
      logic rd_legal;
      logic wr_legal;

      bank_id[e]         = bank_index(req_q[e].addr);
      unblocked          = !rank_stop_i[req_q[e].addr.rank] && !touched_i[bank_id[e]];

      // Legality in the next clock
      rd_legal           = legal_next_i.rd[bank_id[e]][rd_phase];
      wr_legal           = legal_next_i.wr[bank_id[e]][wr_phase_i];
      act_legal          = |legal_next_i.act[bank_id[e]];
      pre_legal          = |legal_next_i.pre[bank_id[e]];

      // Merge state of writes
      slot_filled        = slot_valid_q[e] && (slot_state_i[slot_q[e]] == SLOT_FILLED);
      need_merge[e]      = WRITE && req_q[e].partial && !cfg_i.dm_en;
      write_ok[e]        = !need_merge[e] || slot_filled;
      merge_read_need[e] = need_merge[e] && !slot_valid_q[e];

      slot_ok            = slot_free_i || (privileged_q[e] && slot_displace_i);

      // CAS readiness
      if (WRITE) begin
        cas_ready[e] = valid_q[e] && hit_q[e] && !(reserved_q[e] && run_done_q[e]) && unblocked &&
            ((write_mode_i && write_ok[e] && wr_legal) ||
             (merge_read_need[e] && slot_ok && rd_legal));
      end else begin
        cas_ready[e] = valid_q[e] && hit_q[e] && !dep_q[e] && !(reserved_q[e] && run_done_q[e]) &&
            unblocked && !write_mode_i && rd_legal;
      end

      // Row commands prepare banks for the other mode only where the current
      // mode has no entry
      if (WRITE) begin
        mode_row_ok = write_mode_i || merge_read_need[e] || privileged_q[e] || !need_rd_q[e];
      end else begin
        mode_row_ok = !write_mode_i || privileged_q[e] || !need_wr_q[e];
      end
      pre_ok = (privileged_q[e] && run_done_q[e]) ||
          !(hit_merge_q[e] || (write_mode_i ? hit_wr_q[e] : hit_rd_q[e]));
      row_ready[e] = valid_q[e] && !hit_q[e] && !reserved_q[e] && unblocked && mode_row_ok &&
          (open_q[e] ? (pre_ok && pre_legal) : act_legal);
    end
  end

  // Priority order: top class, then expired, then age
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      vec_t same_top;
      vec_t same_expired;
      same_top = ~(top ^{QUEUE_DEPTH{top[i]}});
      same_expired = ~(expired_q ^{QUEUE_DEPTH{expired_q[i]}});
      beats[i] = ({QUEUE_DEPTH{top[i]}} & ~top) |
          (same_top & (({QUEUE_DEPTH{expired_q[i]}} & ~expired_q) | (same_expired & older_q[i])));
    end
  end

  // ===========================================================================
  // Entry view
  // ===========================================================================

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      bank_o[e] = bank_id[e];
      rank_o[e] = req_q[e].addr.rank;
      if (WRITE) begin
        hit_ready_o[e]  = valid_q[e] && hit_q[e] && write_ok[e];
        hit_merge_o[e]  = valid_q[e] && hit_q[e] && merge_read_need[e] && slot_free_i;
        merge_need_o[e] = valid_q[e] && merge_read_need[e];
      end else begin
        hit_ready_o[e]  = valid_q[e] && hit_q[e] && !dep_q[e];
        hit_merge_o[e]  = 1'b0;
        merge_need_o[e] = 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign privileged_o = valid_q & privileged_q;
  assign rt_o         = WRITE ? '0 : valid_q & rt_class;

  // ===========================================================================
  // Direction flags
  // ===========================================================================

  if (WRITE) begin : g_write_flags
    assign rt_eligible_o = 1'b0;
    assign expired_eligible_o = |(valid_q & expired_q & ~reserved_q);
    assign hold_o = |(valid_q & ~reserved_q & (urgent_q | lookup_q | rt_dep_q | expired_q));
    assign free_o = |(valid_q & ~reserved_q);
  end else begin : g_read_flags
    assign rt_eligible_o      = |(valid_q & ~dep_q & ~reserved_q & rt_class);
    assign expired_eligible_o = |(valid_q & ~dep_q & expired_q & ~reserved_q);
    assign hold_o             = 1'b0;
    assign free_o             = |(valid_q & ~dep_q & ~reserved_q);
  end

  // ===========================================================================
  // Reservation requests
  // ===========================================================================

  // Requests are registered, so they leave out the entries and dependencies
  // that the registered command removes in this clock. The bank table checks
  // the next command when it grants.
  vec_t      rt_win;
  vec_t      exp_win;
  vec_t      settled;
  hold_req_t rt_req_d;
  hold_req_t exp_req_d;

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      settled[e] = issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read &&
          (issue_i.cas_index == dep_index_q[e]);
    end
  end

  // Only the oldest expired entry is offered, and not while an age holder
  // has its bank. Offering a younger one instead lets the reservation turns
  // lock in phase with two banks, so that the oldest entries lose every
  // contest. An expired entry stays offered while a real-time read holds its
  // bank, so that it takes the bank over in the clock of the real-time CAS. A
  // real-time read waits unoffered while an age holder has its bank, so that
  // the real-time reads of other banks are not held up behind it.
  assign exp_win = pick_first(valid_q & ~leaving & expired_q, older_q) & ~age_held_q;
  assign rt_win = WRITE ? '0 : pick_first(
      valid_q & ~leaving & rt_class & ~rt_held_q & ~age_held_q, older_q
  );

  always_comb begin
    rt_req_d        = '0;
    exp_req_d       = '0;
    rt_req_d.valid  = |rt_win;
    exp_req_d.valid = |exp_win;
    rt_req_d.index  = encode(rt_win);
    exp_req_d.index = encode(exp_win);
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      rt_req_d.bank |= bank_id[e] & {BankIdWidth{rt_win[e]}};
      rt_req_d.dep_valid |= dep_q[e] & !settled[e] & rt_win[e];
      rt_req_d.dep_index |= dep_index_q[e] & {QueueIdxWidth{rt_win[e]}};
      exp_req_d.bank |= bank_id[e] & {BankIdWidth{exp_win[e]}};
      exp_req_d.dep_valid |= dep_q[e] & !settled[e] & exp_win[e];
      exp_req_d.dep_index |= dep_index_q[e] & {QueueIdxWidth{exp_win[e]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_req_o  <= '0;
      exp_req_o <= '0;
    end else begin
      rt_req_o  <= rt_req_d;
      exp_req_o <= exp_req_d;
    end
  end

  // ===========================================================================
  // Stage 1
  // ===========================================================================

  cand_t [QUEUE_DEPTH-1:0] cas_field;
  cand_t [QUEUE_DEPTH-1:0] row_field;
  cand_t [     Groups-1:0] cas_cand_d;
  cand_t [     Groups-1:0] row_cand_d;

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      cas_field[e]            = '0;
      cas_field[e].valid      = 1'b1;
      cas_field[e].write      = WRITE;
      cas_field[e].index      = QueueIdxWidth'(e);
      cas_field[e].merge_read = WRITE && merge_read_need[e];
      cas_field[e].op         = (WRITE && !merge_read_need[e]) ? CMD_WR : CMD_RD;
      cas_field[e].top        = top[e];
      cas_field[e].privileged = privileged_q[e];
      cas_field[e].expired    = expired_q[e];
      cas_field[e].addr       = req_q[e].addr;
      cas_field[e].tag        = req_q[e].tag;
      if (WRITE && need_merge[e] && slot_valid_q[e]) begin
        cas_field[e].tag.merge      = 1'b1;
        cas_field[e].tag.merge_slot = slot_q[e];
      end
      row_field[e]            = cas_field[e];
      row_field[e].merge_read = 1'b0;
      row_field[e].op         = open_q[e] ? CMD_PRE : CMD_ACT;
    end
  end

  logic [Groups-1:0][QUEUE_DEPTH-1:0] in_group;

  always_comb begin
    in_group = '0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      in_group[group_of(req_q[e].addr)][e] = 1'b1;
    end
  end

  // One-hot AND-OR of the winner's fields, which also carries its valid bit
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      vec_t cas_win;
      vec_t row_win;

      cas_win       = pick_first(cas_ready & in_group[g], beats);
      row_win       = pick_first(row_ready & in_group[g], beats);
      cas_cand_d[g] = '0;
      row_cand_d[g] = '0;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        cas_cand_d[g] |= cas_field[e] & cand_t'({$bits(cand_t) {cas_win[e]}});
        row_cand_d[g] |= row_field[e] & cand_t'({$bits(cand_t) {row_win[e]}});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_cand_o <= '0;
      row_cand_o <= '0;
    end else begin
      cas_cand_o <= cas_cand_d;
      row_cand_o <= row_cand_d;
    end
  end

  // ===========================================================================
  // Address compares
  // ===========================================================================

  // An entry whose CAS is in the issue register has already left
  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      leaving[e] = issue_i.cas_valid && (issue_i.cas_write_queue == WRITE) &&
          !issue_i.cas_merge_read && (issue_i.cas_index == QueueIdxWidth'(e));
      key_match_o[e] = valid_q[e] && (req_q[e].addr == key_i);
      lookup_match_o[e] = lookup_valid_i && valid_q[e] && !leaving[e] &&
          same_line(req_q[e].addr, lookup_i, BurstBits);
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  logic cas_here;
  logic write_issued;
  logic row_act;
  logic row_pre;
  logic row_close_rank;

  assign cas_here       = issue_i.cas_valid && (issue_i.cas_write_queue == WRITE);
  assign write_issued   = issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read;
  assign row_act        = issue_i.row_valid && (issue_i.row_op == CMD_ACT);
  assign row_pre        = issue_i.row_valid && (issue_i.row_op == CMD_PRE);
  assign row_close_rank = issue_i.row_valid && closes_rank(issue_i.row_op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      req_q        <= '0;
      open_q       <= '0;
      hit_q        <= '0;
      age_q        <= '0;
      expired_q    <= '1;
      dep_q        <= '0;
      dep_index_q  <= '0;
      urgent_q     <= '0;
      rt_dep_q     <= '0;
      lookup_q     <= '0;
      slot_valid_q <= '0;
      slot_q       <= '0;
    end else begin
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin

        // Age
        if (age_q[e] != '0) begin
          age_q[e]     <= age_q[e] - 1'b1;
          expired_q[e] <= (age_q[e] == AgeWidth'(1'b1));
        end

        // Bank state
        if (row_act && (bank_id[e] == issue_i.row_bank)) begin
          open_q[e] <= 1'b1;
          hit_q[e]  <= (req_q[e].addr.row == issue_i.row_addr);
        end else if ((row_pre && (bank_id[e] == issue_i.row_bank)) ||
                     (row_close_rank && (req_q[e].addr.rank == issue_i.row_rank))) begin
          open_q[e] <= 1'b0;
          hit_q[e]  <= 1'b0;
        end

        // Dependencies
        if (!WRITE && write_issued && (dep_index_q[e] == issue_i.cas_index)) dep_q[e] <= 1'b0;
        if (WRITE && dep_mark_i && (dep_mark_index_i == QueueIdxWidth'(e))) begin
          urgent_q[e] <= 1'b1;
          if (dep_mark_rt_i) rt_dep_q[e] <= 1'b1;
        end
        lookup_q[e] <= WRITE && lookup_match_o[e];

        // Merge slot
        if (WRITE && cas_here && issue_i.cas_merge_read) begin
          if (issue_i.cas_index == QueueIdxWidth'(e)) begin
            slot_valid_q[e] <= 1'b1;
            slot_q[e]       <= issue_i.cas_slot;
          end else if (issue_i.cas_displace && (slot_q[e] == issue_i.cas_slot)) begin
            slot_valid_q[e] <= 1'b0;
          end
        end

        // Issue
        if (cas_here && !issue_i.cas_merge_read && (issue_i.cas_index == QueueIdxWidth'(e))) begin
          valid_q[e] <= 1'b0;
        end

        // Allocation
        if (alloc_i && alloc_onehot[e]) begin
          valid_q[e]      <= 1'b1;
          req_q[e]        <= alloc_req_i;
          open_q[e]       <= alloc_open_i;
          hit_q[e]        <= alloc_hit_i;
          age_q[e]        <= WRITE ? cfg_i.wr_age_limit : cfg_i.rd_age_limit;
          expired_q[e]    <= WRITE ? (cfg_i.wr_age_limit == '0) : (cfg_i.rd_age_limit == '0);
          dep_q[e]        <= !WRITE && alloc_dep_i;
          dep_index_q[e]  <= alloc_dep_index_i;
          urgent_q[e]     <= WRITE && alloc_urgent_i;
          rt_dep_q[e]     <= 1'b0;
          slot_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Age matrix: a new entry is younger than every valid entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc_i) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (alloc_onehot[i]) begin
          older_q[i] <= '0;
        end else begin
          older_q[i] <= older_q[i] | alloc_onehot;
        end
      end
    end
  end

  // ===========================================================================
  // Reservation and bank summaries per entry
  // ===========================================================================

  // The bank of the entry being written is looked up once, and the entry
  // takes that answer instead of its own. A new entry is never the holder or
  // the write a holder waits for, because both are valid entries.
  vec_t                      age_held_d;
  vec_t                      rt_held_d;
  vec_t                      reserved_d;
  vec_t                      privileged_d;
  vec_t                      alloc_here;
  logic    [BankIdWidth-1:0] alloc_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  holder_t                   alloc_holder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_here   = alloc_onehot & {QUEUE_DEPTH{alloc_i}};
  assign alloc_bank   = bank_index(alloc_req_i.addr);
  assign alloc_holder = holder_i[alloc_bank];

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      holder_t holder;
      logic    is_holder;
      logic    is_dep;

      holder = holder_i[bank_id[e]];
      is_holder = holder.valid && (holder.write == WRITE) && (holder.index == QueueIdxWidth'(e));
      is_dep = WRITE && holder.valid && !holder.write && holder.dep_valid &&
          (holder.dep_index == QueueIdxWidth'(e));

      age_held_d[e] = holder.valid && !holder.rt;
      rt_held_d[e] = holder.valid && holder.rt;
      reserved_d[e] = holder.valid && !is_holder && !is_dep;
      privileged_d[e] = is_holder || is_dep;
      if (alloc_here[e]) begin
        age_held_d[e]   = alloc_holder.valid && !alloc_holder.rt;
        rt_held_d[e]    = alloc_holder.valid && alloc_holder.rt;
        reserved_d[e]   = alloc_holder.valid;
        privileged_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_held_q   <= '0;
      rt_held_q    <= '0;
      reserved_q   <= '0;
      privileged_q <= '0;
      need_rd_q    <= '0;
      need_wr_q    <= '0;
      hit_rd_q     <= '0;
      hit_wr_q     <= '0;
      hit_merge_q  <= '0;
      run_done_q   <= '0;
    end else begin
      age_held_q   <= age_held_d;
      rt_held_q    <= rt_held_d;
      reserved_q   <= reserved_d;
      privileged_q <= privileged_d;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        if (alloc_here[e]) begin
          need_rd_q[e]   <= need_rd_i[alloc_bank];
          need_wr_q[e]   <= need_wr_i[alloc_bank];
          hit_rd_q[e]    <= hit_rd_i[alloc_bank];
          hit_wr_q[e]    <= hit_wr_i[alloc_bank];
          hit_merge_q[e] <= hit_merge_i[alloc_bank];
          run_done_q[e]  <= run_done_i[alloc_bank];
        end else begin
          need_rd_q[e]   <= need_rd_i[bank_id[e]];
          need_wr_q[e]   <= need_wr_i[bank_id[e]];
          hit_rd_q[e]    <= hit_rd_i[bank_id[e]];
          hit_wr_q[e]    <= hit_wr_i[bank_id[e]];
          hit_merge_q[e] <= hit_merge_i[bank_id[e]];
          run_done_q[e]  <= run_done_i[bank_id[e]];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(AllocHasRoom, alloc_i |-> !full_o)
  `PDC_ASSERT(AllocLowestFree, !full_o |-> (alloc_onehot == (~valid_q & (valid_q + 1'b1))))
  `PDC_ASSERT(IssueValidEntry, (cas_here && !issue_i.cas_merge_read) |-> valid_q[issue_i.cas_index])
  `PDC_ASSERT(ReadNeverMergeRead, !WRITE |-> !(cas_here && issue_i.cas_merge_read))
  `PDC_ASSERT(AgeOrderTotal, $onehot0(pick_first(valid_q, older_q)))
  `PDC_ASSERT(ExpiredPickOneHot, $onehot0(exp_win))
  `PDC_ASSERT(CasOnHitOnly, (cas_here && !issue_i.cas_merge_read) |-> hit_q[issue_i.cas_index])
  `PDC_ASSERT(ReadDepSettled, (cas_here && !WRITE) |-> !dep_q[issue_i.cas_index])
  `PDC_ASSERT(OneKeyMatch, WRITE |-> $onehot0(key_match_o))
  `PDC_ASSERT(PriorityOrderTotal, $onehot0(pick_first(valid_q, beats)))

endmodule
