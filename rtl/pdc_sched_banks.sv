// =============================================================================
// pdc_sched_banks.sv : bank table, bank reservations and bank summaries
// =============================================================================

module pdc_sched_banks
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1,
    parameter int unsigned QUEUE_DEPTH  = 32,
    parameter int unsigned RUN_CLOCKS   = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic   [SlotWidth:0] rt_max_lines_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t               issue_i,

    // Reservation requests. A write holder has no dependency.
    input hold_req_t rt_req_i,
    input hold_req_t rd_exp_req_i,
    input hold_req_t wr_exp_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue entries
    input logic [QUEUE_DEPTH-1:0]                  rd_valid_i,
    input logic [QUEUE_DEPTH-1:0][BankIdWidth-1:0] rd_bank_i,
    input logic [QUEUE_DEPTH-1:0]                  rd_hit_ready_i,
    input logic [QUEUE_DEPTH-1:0]                  rd_rt_i,
    input logic [QUEUE_DEPTH-1:0]                  wr_valid_i,
    input logic [QUEUE_DEPTH-1:0][BankIdWidth-1:0] wr_bank_i,
    input logic [QUEUE_DEPTH-1:0]                  wr_hit_ready_i,
    input logic [QUEUE_DEPTH-1:0]                  wr_hit_merge_i,
    input logic [QUEUE_DEPTH-1:0]                  wr_merge_need_i,

    // Lookup for a request from map_arb
    input  logic [BankIdWidth-1:0] req_bank_i,
    output logic                   req_closed_o,
    output logic                   req_held_o,
    output logic                   req_need_rd_o,
    output logic                   req_need_wr_o,

    // Lookup for the entry being written into a queue
    input  logic [BankIdWidth-1:0] new_bank_i,
    output logic                   new_open_o,
    output logic [   RowWidth-1:0] new_row_o,

    // Reservations and summaries
    output holder_t [BankIds-1:0] holder_o,
    output logic    [BankIds-1:0] open_o,
    output logic    [BankIds-1:0] need_rd_o,
    output logic    [BankIds-1:0] need_wr_o,
    output logic    [BankIds-1:0] hit_rd_o,
    output logic    [BankIds-1:0] hit_wr_o,
    output logic    [BankIds-1:0] hit_merge_o,
    output logic    [BankIds-1:0] run_done_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);

  function automatic logic bank_used(input int unsigned bank);
    return ((bank >> (BgWidth + BankWidth)) < RANKS) &&
        (((bank >> BankWidth) & ((1 << BgWidth) - 1)) < BankGroups);
  endfunction

  // ===========================================================================
  // Bank table
  // ===========================================================================

  logic [BankIds-1:0]               open_q;
  logic [BankIds-1:0][RowWidth-1:0] row_q;

  for (genvar b = 0; b < BankIds; b++) begin : g_bank
    if (bank_used(b)) begin : g_used
      localparam logic [BankIdWidth-1:0] Bank = BankIdWidth'(unsigned'(b));
      logic hit_bank;
      logic close_rank;

      assign hit_bank = issue_i.row_valid && (issue_i.row_bank == Bank);
      assign close_rank = issue_i.row_valid && closes_rank(
          issue_i.row_op
      ) && (issue_i.row_rank == Bank[BankIdWidth-1-:RankWidth]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          open_q[b] <= 1'b0;
          row_q[b]  <= '0;
        end else if (hit_bank && (issue_i.row_op == CMD_ACT)) begin
          open_q[b] <= 1'b1;
          row_q[b]  <= issue_i.row_addr;
        end else if ((hit_bank && (issue_i.row_op == CMD_PRE)) || close_rank) begin
          open_q[b] <= 1'b0;
        end
      end

      `PDC_ASSERT(ActToClosedBank, (hit_bank && (issue_i.row_op == CMD_ACT)) |-> !open_q[b])
      `PDC_ASSERT(PreToOpenBank, (hit_bank && (issue_i.row_op == CMD_PRE)) |-> open_q[b])
    end else begin : g_unused
      assign open_q[b] = 1'b0;
      assign row_q[b]  = '0;
    end
  end

  assign open_o = open_q;

  // ===========================================================================
  // Reservations
  // ===========================================================================

  // A dependency that the registered command settles is not taken over
  function automatic logic dep_issued(input logic [QueueIdxWidth-1:0] index);
    return issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read &&
        (issue_i.cas_index == index);
  endfunction

  holder_t [BankIds-1:0] holder_q;
  logic                  turn_write_q;
  logic                  turn_write_d;

  // Banks with a queued real-time read. An age offer takes such a bank only
  // by the handover below, so that the real-time read waits for one age
  // holder at most.
  logic    [BankIds-1:0] rt_want_q;

  // At most one age reservation per rank at a time, so the other banks of
  // the rank keep their row hits. An expired read and an expired write that
  // could both take the rank in one clock take turns. The only exception is
  // the handover below.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RankWidth-1:0] rank_of(input logic [BankIdWidth-1:0] bank);
    return bank[BankIdWidth-1-:RankWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [RanksMax-1:0] age_busy;
  logic                rd_ready;
  logic                wr_ready;
  logic                same_rank;
  logic                rd_rank_ok;
  logic                wr_rank_ok;

  always_comb begin
    age_busy = '0;
    for (int unsigned b = 0; b < BankIds; b++) begin
      for (int unsigned r = 0; r < RanksMax; r++) begin
        age_busy[r] |= holder_q[b].valid && !holder_q[b].rt &&
            (rank_of(BankIdWidth'(b)) == RankWidth'(r));
      end
    end
  end

  assign rd_ready = rd_exp_req_i.valid && !holder_q[rd_exp_req_i.bank].valid &&
      !rt_want_q[rd_exp_req_i.bank] &&
      !(issue_i.cas_valid && !issue_i.cas_write_queue &&
        (issue_i.cas_index == rd_exp_req_i.index));
  assign wr_ready = wr_exp_req_i.valid && !holder_q[wr_exp_req_i.bank].valid &&
      !rt_want_q[wr_exp_req_i.bank] &&
      !(issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read &&
        (issue_i.cas_index == wr_exp_req_i.index));
  assign same_rank = (rank_of(rd_exp_req_i.bank) == rank_of(wr_exp_req_i.bank));
  assign rd_rank_ok = !age_busy[rank_of(
      rd_exp_req_i.bank
  )] && !(same_rank && wr_ready && turn_write_q);
  assign wr_rank_ok = !age_busy[rank_of(
      wr_exp_req_i.bank
  )] && !(same_rank && rd_ready && !turn_write_q);

  // Handover. When a real-time holder issues its CAS, an expired entry
  // offered for the same bank takes the bank in that clock, whatever the
  // rank limit, so a stream of real-time reads cannot keep it out. The queues
  // take turns when both offer the bank. A bank is handed over only at the
  // RT_MAX_LINES-th real-time reservation end since its last age grant, so
  // the lines of one real-time read's window wait for one age holder in all.
  logic [BankIds-1:0] handover_ok;
  logic               rt_release;
  logic               handover_now;
  logic               rd_follow_ok;
  logic               wr_follow_ok;
  logic               rd_follow;
  logic               wr_follow;

  assign rt_release = issue_i.cas_valid && !issue_i.cas_write_queue &&
      holder_q[issue_i.cas_bank].valid && holder_q[issue_i.cas_bank].rt &&
      (holder_q[issue_i.cas_bank].index == issue_i.cas_index);
  assign handover_now = rt_release && handover_ok[issue_i.cas_bank];
  assign rd_follow_ok = rd_exp_req_i.valid && (rd_exp_req_i.bank == issue_i.cas_bank) &&
      (rd_exp_req_i.index != issue_i.cas_index);
  assign wr_follow_ok = wr_exp_req_i.valid && (wr_exp_req_i.bank == issue_i.cas_bank);
  assign rd_follow = handover_now && rd_follow_ok && !(wr_follow_ok && turn_write_q);
  assign wr_follow = handover_now && wr_follow_ok && !(rd_follow_ok && !turn_write_q);

  always_comb begin
    turn_write_d = turn_write_q;
    if (rd_ready && wr_ready && same_rank && !age_busy[rank_of(rd_exp_req_i.bank)]) begin
      turn_write_d = !turn_write_q;
    end
    if (handover_now && rd_follow_ok && wr_follow_ok) turn_write_d = !turn_write_q;
  end

  for (genvar b = 0; b < BankIds; b++) begin : g_holder
    if (bank_used(b)) begin : g_used
      localparam logic [BankIdWidth-1:0] Bank = BankIdWidth'(unsigned'(b));
      holder_t                 holder_d;
      logic                    rd_issued;
      logic                    rt_grant;
      logic                    rd_grant;
      logic                    wr_grant;
      logic                    handover;
      logic                    age_grant;
      logic                    rt_end;

      logic    [SlotWidth-1:0] rt_ends_q;

      always_comb begin
        holder_d = holder_q[b];

        // Release on the holder's own CAS
        if (issue_i.cas_valid && !issue_i.cas_merge_read &&
            (issue_i.cas_bank == Bank) && holder_q[b].valid &&
            (holder_q[b].write == issue_i.cas_write_queue) &&
            (holder_q[b].index == issue_i.cas_index)) begin
          holder_d.valid = 1'b0;
        end

        // The write the holder waits for has issued
        if (issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read &&
            (issue_i.cas_bank == Bank) && !holder_q[b].write &&
            (holder_q[b].dep_index == issue_i.cas_index)) begin
          holder_d.dep_valid = 1'b0;
        end

        // Grants. A real-time read waits for an age holder, and takes a free
        // bank ahead of an age offer. No grant goes to an entry that leaves
        // in this clock.
        rd_issued = issue_i.cas_valid && !issue_i.cas_write_queue;
        rt_grant = rt_req_i.valid && (rt_req_i.bank == Bank) && !holder_q[b].valid &&
            !(rd_issued && (issue_i.cas_index == rt_req_i.index));
        rd_grant = rd_exp_req_i.valid && (rd_exp_req_i.bank == Bank) &&
            !holder_q[b].valid && !(rd_issued && (issue_i.cas_index == rd_exp_req_i.index));
        wr_grant = wr_exp_req_i.valid && (wr_exp_req_i.bank == Bank) &&
            !holder_q[b].valid &&
            !(issue_i.cas_valid && issue_i.cas_write_queue && !issue_i.cas_merge_read &&
              (issue_i.cas_index == wr_exp_req_i.index));
        handover = (issue_i.cas_bank == Bank);
        rd_grant = (rd_grant && rd_rank_ok && !rt_want_q[b]) || (handover && rd_follow);
        wr_grant = (wr_grant && wr_rank_ok && !rt_want_q[b]) || (handover && wr_follow);

        age_grant = !rt_grant && (rd_grant || wr_grant);

        if (rt_grant) begin
          holder_d           = '0;
          holder_d.valid     = 1'b1;
          holder_d.rt        = 1'b1;
          holder_d.index     = rt_req_i.index;
          holder_d.dep_valid = rt_req_i.dep_valid && !dep_issued(rt_req_i.dep_index);
          holder_d.dep_index = rt_req_i.dep_index;
        end else if (rd_grant) begin
          holder_d           = '0;
          holder_d.valid     = 1'b1;
          holder_d.index     = rd_exp_req_i.index;
          holder_d.dep_valid = rd_exp_req_i.dep_valid && !dep_issued(rd_exp_req_i.dep_index);
          holder_d.dep_index = rd_exp_req_i.dep_index;
        end else if (wr_grant) begin
          holder_d       = '0;
          holder_d.valid = 1'b1;
          holder_d.write = 1'b1;
          holder_d.index = wr_exp_req_i.index;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          holder_q[b] <= '0;
        end else begin
          holder_q[b] <= holder_d;
        end
      end

      // Real-time reservation ends since the last age grant, saturating
      assign rt_end         = rt_release && (issue_i.cas_bank == Bank);
      assign handover_ok[b] = ((SlotWidth + 1)'(rt_ends_q) + 1'b1) >= rt_max_lines_i;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rt_ends_q <= '0;
        end else if (age_grant) begin
          rt_ends_q <= '0;
        end else if (rt_end && !handover_ok[b]) begin
          rt_ends_q <= rt_ends_q + 1'b1;
        end
      end

      `PDC_ASSERT(HolderIsValidEntry,
                  holder_q[b].valid |->
                  (holder_q[b].write ? wr_valid_i[holder_q[b].index] :
                                       rd_valid_i[holder_q[b].index]))
      `PDC_ASSERT(HolderInItsBank,
                  holder_q[b].valid |->
                  ((holder_q[b].write ? wr_bank_i[holder_q[b].index] :
                                        rd_bank_i[holder_q[b].index]) == Bank))
    end else begin : g_unused
      assign holder_q[b]    = '0;
      assign handover_ok[b] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_write_q <= 1'b0;
    end else begin
      turn_write_q <= turn_write_d;
    end
  end

  assign holder_o = holder_q;

  // ===========================================================================
  // Row-hit runs
  // ===========================================================================

  // CAS commands and clocks since the bank's last ACT, each saturating. An age
  // holder closes an open row only once the run is done, so the hits that
  // were queued for the row are not cut short by every expired entry. The
  // clock bound ends a run whose hits cannot issue.
  localparam int unsigned MinRun = 4;
  localparam int unsigned RunWidth = $clog2(MinRun + 1);
  localparam int unsigned OpenWidth = $clog2(RUN_CLOCKS + 1);

  for (genvar b = 0; b < BankIds; b++) begin : g_run
    if (bank_used(b)) begin : g_used
      localparam logic [BankIdWidth-1:0] Bank = BankIdWidth'(unsigned'(b));
      logic [ RunWidth-1:0] run_q;
      logic [OpenWidth-1:0] open_clocks_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          run_q         <= '0;
          open_clocks_q <= '0;
        end else if (issue_i.row_valid && (issue_i.row_op == CMD_ACT) &&
                     (issue_i.row_bank == Bank)) begin
          run_q         <= '0;
          open_clocks_q <= '0;
        end else begin
          if (issue_i.cas_valid && (issue_i.cas_bank == Bank) && (run_q < RunWidth'(MinRun))) begin
            run_q <= run_q + 1'b1;
          end
          if (open_clocks_q < OpenWidth'(RUN_CLOCKS)) open_clocks_q <= open_clocks_q + 1'b1;
        end
      end

      assign run_done_o[b] = (run_q >= RunWidth'(MinRun)) ||
          (open_clocks_q >= OpenWidth'(RUN_CLOCKS)) || holder_q[b].rt;
    end else begin : g_unused
      assign run_done_o[b] = 1'b1;
    end
  end

`ifdef PDC_ASSERT_ON
  logic [BankIds-1:0] rt_reserved;

  always_comb begin
    for (int unsigned b = 0; b < BankIds; b++) rt_reserved[b] = holder_q[b].valid && holder_q[b].rt;
  end

  `PDC_COVER(RtBankReserved, |rt_reserved)
`endif

  // ===========================================================================
  // Bank summaries
  // ===========================================================================

  logic [BankIds-1:0]                  need_rd_d;
  logic [BankIds-1:0]                  need_wr_d;
  logic [BankIds-1:0]                  hit_rd_d;
  logic [BankIds-1:0]                  hit_wr_d;
  logic [BankIds-1:0]                  hit_merge_d;
  logic [BankIds-1:0]                  rt_want_d;

  // Each entry's bank is decoded first, and every bank then ORs its own
  // column, so the summaries are a balanced tree rather than a chain.
  logic [BankIds-1:0][QUEUE_DEPTH-1:0] rd_in_bank;
  logic [BankIds-1:0][QUEUE_DEPTH-1:0] wr_in_bank;

  always_comb begin
    for (int unsigned b = 0; b < BankIds; b++) begin
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        rd_in_bank[b][e] = (rd_bank_i[e] == BankIdWidth'(b));
        wr_in_bank[b][e] = (wr_bank_i[e] == BankIdWidth'(b));
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BankIds; b++) begin
      need_rd_d[b]   = |(rd_in_bank[b] & rd_valid_i) || |(wr_in_bank[b] & wr_merge_need_i);
      hit_rd_d[b]    = |(rd_in_bank[b] & rd_hit_ready_i);
      need_wr_d[b]   = |(wr_in_bank[b] & wr_valid_i);
      hit_wr_d[b]    = |(wr_in_bank[b] & wr_hit_ready_i);
      hit_merge_d[b] = |(wr_in_bank[b] & wr_hit_merge_i);
      rt_want_d[b]   = |(rd_in_bank[b] & rd_rt_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_rd_o   <= '0;
      need_wr_o   <= '0;
      hit_rd_o    <= '0;
      hit_wr_o    <= '0;
      hit_merge_o <= '0;
      rt_want_q   <= '0;
    end else begin
      need_rd_o   <= need_rd_d;
      need_wr_o   <= need_wr_d;
      hit_rd_o    <= hit_rd_d;
      hit_wr_o    <= hit_wr_d;
      hit_merge_o <= hit_merge_d;
      rt_want_q   <= rt_want_d;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  assign req_closed_o  = !open_q[req_bank_i];
  assign req_held_o    = holder_q[req_bank_i].valid;
  assign req_need_rd_o = need_rd_o[req_bank_i];
  assign req_need_wr_o = need_wr_o[req_bank_i];
  assign new_open_o    = open_q[new_bank_i];
  assign new_row_o     = row_q[new_bank_i];

endmodule
