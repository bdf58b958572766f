// =============================================================================
// pdc_sched_stage2.sv : final CAS and row command choice
// =============================================================================

module pdc_sched_stage2
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter int unsigned GROUPS      = 2,
    parameter int unsigned BANK_GROUPS = 2,
    parameter int unsigned MERGE_SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wr_phase_i,
    input logic write_mode_i,

    // Registered candidates and the ACT-only candidate of a new entry
    input cand_t [ GROUPS-1:0] rd_cas_i,
    input cand_t [ GROUPS-1:0] wr_cas_i,
    input cand_t [ GROUPS-1:0] rd_row_i,
    input cand_t [ GROUPS-1:0] wr_row_i,
    input cand_t               new_row_i,
    input logic  [BankIds-1:0] new_bank_hot_i,

    // Registered choice of the previous clock and the last CAS bank group
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t               prev_i,
    input issue_t               prev2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 last_bg_valid_i,
    input logic   [BgWidth-1:0] last_bg_i,

    // Fresh legality and blocks
    input legal_t                   legal_now_i,
    input logic      [RanksMax-1:0] rank_block_i,
    input logic                     rd_fifo_ready_i,
    input logic                     maint_cmd_valid_i,
    input dram_cmd_t                maint_cmd_i,

    // Merge slots, including the choice of the previous clock
    input logic [MergeSlotsMax-1:0] slot_free_i,
    input logic [MergeSlotsMax-1:0] slot_displace_i,

    output dram_cmd_t row_cmd_o,
    output dram_cmd_t cas_cmd_o,
    output logic      maint_cmd_ready_o,
    output issue_t    issue_o,

    // Banks sent a command in the previous clock
    output logic [BankIds-1:0] touched_o
);

  `include "pdc_assert.svh"

  localparam int unsigned CasCands = 2 * GROUPS;
  localparam int unsigned RowCands = 2 * GROUPS + 1;
  localparam int unsigned NewCand = RowCands - 1;
  localparam int unsigned BgBits = $clog2(BANK_GROUPS);

  typedef logic [CasCands-1:0] cas_vec_t;
  typedef logic [RowCands-1:0] row_vec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Rank and bank group of a stage-1 group are fixed, so a candidate's
  // legality is a choice among the four banks of its group.
  function automatic logic [RankWidth-1:0] group_rank(input int unsigned group);
    return RankWidth'(group >> BgBits);
  endfunction

  function automatic logic [BgWidth-1:0] group_bg(input int unsigned group);
    return BgWidth'(group & (BANK_GROUPS - 1));
  endfunction

  // Maintenance commands are rank-wide, so the helper reads a few fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic maint_legal(input legal_t legal, input dram_cmd_t cmd,
                                       input logic phase);
    return ((cmd.op == CMD_PREA) && legal.prea[cmd.rank][phase]) ||
        ((cmd.op == CMD_REF) && legal.ref_cmd[cmd.rank][phase]) ||
        ((cmd.op == CMD_MRS) && legal.mrs[cmd.rank][phase]) ||
        (((cmd.op == CMD_ZQCS) || (cmd.op == CMD_ZQCL)) && legal.zq[cmd.rank][phase]) ||
        ((cmd.op == CMD_SRE) && legal.sre[cmd.rank][phase]) ||
        ((cmd.op == CMD_SRX) && legal.srx[cmd.rank][phase]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Round-robin order: members at or after the pointer come first
  function automatic logic turn_before(input int unsigned a, input int unsigned b,
                                       input logic after_a, input logic after_b);
    return (after_a && !after_b) || ((after_a == after_b) && (a < b));
  endfunction

  // ===========================================================================
  // Rank stops and phases
  // ===========================================================================

  // Candidates were found before the commands of the last two clocks reached
  // the tables. Stage 1 drops the banks of the older one, and this stage
  // drops the banks that the previous clock's commands went to.
  logic [ BankIds-1:0] touched_q;

  // A pending maintenance command stops the scheduler's own commands to its
  // rank, so nothing of ours lands beside a PREA, REF or MRS.
  logic [RanksMax-1:0] rank_stop;
  logic                rd_phase;
  logic                split_phases;

  always_comb begin
    rank_stop = rank_block_i;
    if (maint_cmd_valid_i) rank_stop[maint_cmd_i.rank] = 1'b1;
  end

  assign rd_phase     = cfg_i.trddata_en[0];
  assign split_phases = (wr_phase_i != rd_phase);

  // ===========================================================================
  // Maintenance slot
  // ===========================================================================

  // The maintenance command always takes the phase opposite the read CAS, so
  // its ready does not wait for the CAS choice. A WRITE on that phase gives
  // way to it while it is pending.
  logic maint_ok;

  assign maint_ok          = maint_cmd_valid_i && maint_legal(legal_now_i, maint_cmd_i, !rd_phase);
  assign maint_cmd_ready_o = maint_ok;

  // ===========================================================================
  // CAS candidates
  // ===========================================================================

  cand_t    [CasCands-1:0]                  cas_list;
  logic     [CasCands-1:0][BankIdWidth-1:0] cas_bank;
  logic     [CasCands-1:0][  RankWidth-1:0] cas_rank;
  logic     [CasCands-1:0][    BgWidth-1:0] cas_bg;
  cas_vec_t                                 cas_alive;
  cas_vec_t                                 cas_ok;
  cas_vec_t                                 cas_is_write;
  logic     [CasCands-1:0][            2:0] cas_key;
  logic                                     any_free;
  logic                                     any_displace;

  assign any_free     = |slot_free_i[MERGE_SLOTS-1:0];
  assign any_displace = |slot_displace_i[MERGE_SLOTS-1:0];

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      cas_list[2*g]   = rd_cas_i[g];
      cas_list[2*g+1] = wr_cas_i[g];
    end
    for (int unsigned c = 0; c < CasCands; c++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  is_read;
      logic  mode_ok;
      logic  slot_ok;
      logic  legal;

      cand        = cas_list[c];
      cas_rank[c] = group_rank(c / 2);
      cas_bg[c]   = group_bg(c / 2);
      cas_bank[c] = {cas_rank[c], cas_bg[c], cand.addr.bank};
      is_read     = (cand.op == CMD_RD);
      mode_ok     = cand.merge_read || (cand.write == write_mode_i);

      // A merge READ needs a slot. Stage 1 found a merged WRITE's slot filled
      // from the registered slot state, and only the merge READs of the last
      // two clocks can have taken it since.
      if (cand.merge_read) begin
        slot_ok = any_free || (cand.privileged && any_displace);
      end else if (cand.write && cand.tag.merge) begin
        slot_ok = !(prev_i.cas_valid && prev_i.cas_merge_read &&
                    (prev_i.cas_slot == cand.tag.merge_slot)) &&
            !(prev2_i.cas_valid && prev2_i.cas_merge_read &&
              (prev2_i.cas_slot == cand.tag.merge_slot));
      end else begin
        slot_ok = 1'b1;
      end

      legal = is_read ? legal_now_i.rd[cas_bank[c]][rd_phase] :
                        legal_now_i.wr[cas_bank[c]][wr_phase_i];

      cas_is_write[c] = !is_read;
      cas_alive[c] = cand.valid && !touched_q[cas_bank[c]] && !rank_stop[cas_rank[c]] &&
          mode_ok && slot_ok;
      cas_ok[c] = cas_alive[c] && legal &&
          (is_read ? rd_fifo_ready_i : !(split_phases && maint_cmd_valid_i));
      cas_key[c] = {cand.top, cand.expired, !last_bg_valid_i || (cas_bg[c] != last_bg_i)};
    end
  end

  // ===========================================================================
  // CAS choice
  // ===========================================================================

  // The order among candidates comes from registers only, so the choice
  // itself is one AND-OR level over the legal candidates. Candidates rank by
  // class, age expiry and other bank group, and equals take turns.
  cas_vec_t                cas_after_q;
  cas_vec_t                cas_pick;
  cas_vec_t [CasCands-1:0] cas_beats;

  always_comb begin
    for (int unsigned i = 0; i < CasCands; i++) begin
      for (int unsigned j = 0; j < CasCands; j++) begin
        cas_beats[i][j] = (i == j) || (cas_key[i] > cas_key[j]) ||
            ((cas_key[i] == cas_key[j]) && turn_before(i, j, cas_after_q[i], cas_after_q[j]));
      end
      cas_pick[i] = cas_ok[i] && (&(~cas_ok | cas_beats[i]));
    end
  end

  // ===========================================================================
  // Merge slot for a merge READ: a free slot first, else a displaceable one
  // ===========================================================================

  logic [MergeIdxWidth-1:0] merge_slot;
  logic                     merge_displace;

  always_comb begin
    logic found;
    merge_slot     = '0;
    merge_displace = 1'b0;
    found          = 1'b0;
    for (int unsigned s = 0; s < MERGE_SLOTS; s++) begin
      if (slot_free_i[s] && !found) begin
        merge_slot = MergeIdxWidth'(s);
        found      = 1'b1;
      end
    end
    for (int unsigned s = 0; s < MERGE_SLOTS; s++) begin
      if (slot_displace_i[s] && !found) begin
        merge_slot     = MergeIdxWidth'(s);
        merge_displace = 1'b1;
        found          = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Row candidates
  // ===========================================================================

  // A row command never goes to the bank of a CAS candidate, so the row
  // choice does not wait for the CAS choice. A winner that meets one is
  // dropped for the clock. It takes the phase opposite the
  // CAS of the current mode. When WRITEs and READs sit on different phases, a
  // merge READ in write mode would share the row phase, so a merge READ
  // candidate holds the row commands for that clock.
  cand_t    [RowCands-1:0]                  row_list;
  logic     [RowCands-1:0][BankIdWidth-1:0] row_bank;
  logic     [RowCands-1:0][  RankWidth-1:0] row_rank;
  logic     [RowCands-1:0][    BgWidth-1:0] row_bg;
  row_vec_t                                 row_ok;
  row_vec_t                                 row_conflict;
  logic     [RowCands-1:0][            1:0] row_key;
  logic                                     row_phase;
  logic                                     merge_read_ok;

  assign row_phase = (split_phases && write_mode_i) ? rd_phase : !rd_phase;
  always_comb begin
    merge_read_ok = 1'b0;
    for (int unsigned c = 0; c < CasCands; c++) begin
      merge_read_ok |= cas_list[c].valid && cas_list[c].merge_read;
    end
    merge_read_ok = merge_read_ok && split_phases && write_mode_i;
  end

  // Banks as one-hot vectors, so each test is an AND-OR
  logic [RowCands-1:0][BankIds-1:0] row_hot;
  logic [ BankIds-1:0]              cas_banks;
  logic [  Phases-1:0][BankIds-1:0] act_now;
  logic [  Phases-1:0][BankIds-1:0] pre_now;

  always_comb begin
    cas_banks = '0;
    for (int unsigned c = 0; c < CasCands; c++) begin
      for (int unsigned b = 0; b < BankIds; b++) begin
        cas_banks[b] |= cas_list[c].valid && (cas_bank[c] == BankIdWidth'(b));
      end
    end
    for (int unsigned b = 0; b < BankIds; b++) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        act_now[p][b] = legal_now_i.act[b][p];
        pre_now[p][b] = legal_now_i.pre[b][p];
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      row_list[2*g]   = rd_row_i[g];
      row_list[2*g+1] = wr_row_i[g];
    end
    row_list[NewCand] = new_row_i;
    for (int unsigned r = 0; r < RowCands; r++) begin
      // Each list uses a few fields of its candidates
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t              cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic               base_ok;
      logic               is_act;
      logic  [Phases-1:0] legal_phase;

      cand = row_list[r];
      if (r == NewCand) begin
        row_rank[r] = cand.addr.rank;
        row_bg[r]   = cand.addr.bg;
        row_hot[r]  = new_bank_hot_i;
      end else begin
        row_rank[r] = group_rank(r / 2);
        row_bg[r]   = group_bg(r / 2);
        for (int unsigned b = 0; b < BankIds; b++) begin
          row_hot[r][b] = ({row_rank[r], row_bg[r], cand.addr.bank} == BankIdWidth'(b));
        end
      end
      row_bank[r]     = {row_rank[r], row_bg[r], cand.addr.bank};
      is_act          = (cand.op == CMD_ACT);

      base_ok         = cand.valid && !(|(row_hot[r] & touched_q)) && !rank_stop[row_rank[r]];
      row_conflict[r] = |(row_hot[r] & cas_banks);
      for (int unsigned p = 0; p < Phases; p++) begin
        legal_phase[p] = is_act ? |(row_hot[r] & act_now[p]) : |(row_hot[r] & pre_now[p]);
      end
      row_ok[r]  = base_ok && !merge_read_ok && legal_phase[row_phase];
      row_key[r] = {cand.top, cand.expired};
    end
  end

  // ===========================================================================
  // Row command choice
  // ===========================================================================

  row_vec_t                row_after_q;
  row_vec_t [RowCands-1:0] row_beats;
  row_vec_t                row_win;
  row_vec_t                row_pick;

  always_comb begin
    for (int unsigned i = 0; i < RowCands; i++) begin
      for (int unsigned j = 0; j < RowCands; j++) begin
        row_beats[i][j] = (i == j) || (row_key[i] > row_key[j]) ||
            ((row_key[i] == row_key[j]) && turn_before(i, j, row_after_q[i], row_after_q[j]));
      end
      row_win[i] = row_ok[i] && (&(~row_ok | row_beats[i]));
    end
  end

  // A pending maintenance command holds every row command of ours, so the
  // choice does not wait for its legality
  assign row_pick = row_win & ~row_conflict & {RowCands{!maint_cmd_valid_i}};

  // ===========================================================================
  // Round-robin pointers
  // ===========================================================================

  // The pointer marks the candidates after the last winner
  cas_vec_t cas_after_d;
  row_vec_t row_after_d;

  always_comb begin
    for (int unsigned i = 0; i < CasCands; i++) begin
      cas_vec_t below;
      for (int unsigned j = 0; j < CasCands; j++) below[j] = (j < i);
      cas_after_d[i] = |(cas_pick & below);
    end
    for (int unsigned i = 0; i < RowCands; i++) begin
      row_vec_t below;
      for (int unsigned j = 0; j < RowCands; j++) below[j] = (j < i);
      row_after_d[i] = |(row_pick & below);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_after_q <= '1;
      row_after_q <= '1;
    end else begin
      if (|cas_pick) cas_after_q <= cas_after_d;
      if (|row_pick) row_after_q <= row_after_d;
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  // Every candidate's command is built from registers, and the choice only
  // selects one of them with an AND-OR.
  dram_cmd_t [CasCands-1:0] cas_field;
  issue_t    [CasCands-1:0] cas_issue;
  dram_cmd_t [RowCands-1:0] row_field;
  dram_cmd_t                maint_field;

  always_comb begin
    for (int unsigned c = 0; c < CasCands; c++) begin
      // Each list uses a few fields of its candidates
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      cand                         = cas_list[c];
      cas_field[c]                 = '0;
      cas_field[c].valid           = 1'b1;
      cas_field[c].op              = cand.op;
      cas_field[c].phase           = cas_is_write[c] ? wr_phase_i : rd_phase;
      cas_field[c].rank            = cas_rank[c];
      cas_field[c].bg              = cas_bg[c];
      cas_field[c].bank            = cand.addr.bank;
      cas_field[c].addr            = DfiAddrWidth'({cand.addr.col, 3'b000});
      cas_field[c].tag             = cand.tag;

      cas_issue[c]                 = '0;
      cas_issue[c].cas_valid       = 1'b1;
      cas_issue[c].cas_write_queue = cand.write;
      cas_issue[c].cas_merge_read  = cand.merge_read;
      cas_issue[c].cas_merge_write = (cand.op == CMD_WR) && cand.tag.merge;
      cas_issue[c].cas_displace    = cand.merge_read && merge_displace;
      cas_issue[c].cas_index       = cand.index;
      cas_issue[c].cas_bank        = cas_bank[c];
      cas_issue[c].cas_slot        = cand.tag.merge_slot;
      if (cand.merge_read) begin
        cas_field[c].tag.merge      = 1'b1;
        cas_field[c].tag.merge_slot = merge_slot;
        cas_issue[c].cas_slot       = merge_slot;
      end
    end

    for (int unsigned r = 0; r < RowCands; r++) begin
      // Each list uses a few fields of its candidates
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      cand               = row_list[r];
      row_field[r]       = '0;
      row_field[r].valid = 1'b1;
      row_field[r].phase = row_phase;
      row_field[r].op    = cand.op;
      row_field[r].rank  = row_rank[r];
      row_field[r].bg    = row_bg[r];
      row_field[r].bank  = cand.addr.bank;
      row_field[r].addr  = (cand.op == CMD_ACT) ? DfiAddrWidth'(cand.addr.row) : '0;
    end

    maint_field       = maint_cmd_i;
    maint_field.valid = 1'b1;
    maint_field.phase = !rd_phase;
  end

  dram_cmd_t cas_cmd;
  issue_t    cas_sel;
  dram_cmd_t row_main;
  logic      row_valid;

  always_comb begin
    cas_cmd = '0;
    cas_sel = '0;
    for (int unsigned c = 0; c < CasCands; c++) begin
      cas_cmd |= cas_field[c] & dram_cmd_t'({$bits(dram_cmd_t) {cas_pick[c]}});
      cas_sel |= cas_issue[c] & issue_t'({$bits(issue_t) {cas_pick[c]}});
    end
    row_main = '0;
    for (int unsigned r = 0; r < RowCands; r++) begin
      row_main |= row_field[r] & dram_cmd_t'({$bits(dram_cmd_t) {row_pick[r]}});
    end
    row_main |= maint_field & dram_cmd_t'({$bits(dram_cmd_t) {maint_ok}});
  end

  assign cas_cmd_o = cas_cmd;
  assign row_cmd_o = row_main;
  assign row_valid = row_cmd_o.valid;

  always_comb begin
    issue_o           = cas_sel;
    issue_o.row_valid = row_valid;
    issue_o.row_op    = row_cmd_o.op;
    issue_o.row_rank  = row_cmd_o.rank;
    issue_o.row_bank  = {row_cmd_o.rank, row_cmd_o.bg, row_cmd_o.bank};
    issue_o.row_addr  = row_cmd_o.addr[RowWidth-1:0];
  end

  // ===========================================================================
  // Banks touched by this clock's commands
  // ===========================================================================

  // A rank-wide command touches every bank of its rank
  logic [BankIds-1:0] touched_d;

  always_comb begin
    for (int unsigned b = 0; b < BankIds; b++) begin
      logic [BankIdWidth-1:0] bank;
      logic                   hit;
      bank = BankIdWidth'(b);
      hit  = 1'b0;
      for (int unsigned c = 0; c < CasCands; c++) begin
        hit |= cas_pick[c] && (cas_bank[c] == bank);
      end
      for (int unsigned r = 0; r < RowCands; r++) begin
        hit |= row_pick[r] && (row_bank[r] == bank);
      end
      if (maint_ok && (closes_rank(
              maint_cmd_i.op
          ) ? (maint_cmd_i.rank == bank[BankIdWidth-1-:RankWidth]) :
              ({maint_cmd_i.rank, maint_cmd_i.bg, maint_cmd_i.bank} == bank))) begin
        hit = 1'b1;
      end
      touched_d[b] = hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= '0;
    end else begin
      touched_q <= touched_d;
    end
  end

  assign touched_o = touched_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(OneCas, $onehot0(cas_pick))
  `PDC_ASSERT(OneRow, $onehot0(row_pick))
  for (genvar c = 0; c < CasCands; c++) begin : g_cas_check
    `PDC_ASSERT(CandidateInItsGroup,
                cas_list[c].valid |->
                ({cas_list[c].addr.rank, cas_list[c].addr.bg} == {cas_rank[c], cas_bg[c]}))
  end

  `PDC_ASSERT(RowOffCasPhase,
              (cas_cmd_o.valid && row_cmd_o.valid) |-> (cas_cmd_o.phase != row_cmd_o.phase))

endmodule
