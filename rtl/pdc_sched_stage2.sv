// =============================================================================
// pdc_sched_stage2.sv : final CAS and row command choice
// =============================================================================

module pdc_sched_stage2
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter int unsigned GROUPS      = 2,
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
    input cand_t [GROUPS-1:0] rd_cas_i,
    input cand_t [GROUPS-1:0] wr_cas_i,
    input cand_t [GROUPS-1:0] rd_row_i,
    input cand_t [GROUPS-1:0] wr_row_i,
    input cand_t              new_row_i,

    // Commands of the previous clock
    input issue_t               prev_i,
    input logic                 last_bg_valid_i,
    input logic   [BgWidth-1:0] last_bg_i,

    // Fresh legality and blocks
    input legal_t                   legal_now_i,
    input logic      [RanksMax-1:0] rank_block_i,
    input logic                     rd_fifo_ready_i,
    input logic                     maint_cmd_valid_i,
    input dram_cmd_t                maint_cmd_i,

    // Merge slots
    input slot_state_e [MergeSlotsMax-1:0]                    slot_state_i,
    input logic        [MergeSlotsMax-1:0][QueueIdxWidth-1:0] slot_owner_i,
    input logic        [MergeSlotsMax-1:0]                    slot_free_i,
    input logic        [MergeSlotsMax-1:0]                    slot_displace_i,

    output dram_cmd_t row_cmd_o,
    output dram_cmd_t cas_cmd_o,
    output logic      maint_cmd_ready_o,
    output issue_t    issue_o
);

  `include "pdc_assert.svh"

  localparam int unsigned CasCands = 2 * GROUPS;
  localparam int unsigned RowCands = 2 * GROUPS + 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Helpers look at a few fields of the structs they are given
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic killed(input cand_t cand, input issue_t prev);
    logic [BankIdWidth-1:0] bank;
    bank = bank_index(cand.addr);
    return (prev.row_valid && (closes_rank(
        prev.row_op
    ) ? (cand.addr.rank == prev.row_rank) : (bank == prev.row_bank))) ||
        (prev.cas_valid && (bank == prev.cas_bank));
  endfunction

  function automatic logic row_legal(input legal_t legal, input cmd_op_e op,
                                     input logic [BankIdWidth-1:0] bank,
                                     input logic [RankWidth-1:0] rank, input logic phase);
    case (op)
      CMD_ACT:                 return legal.act[bank][phase];
      CMD_PRE:                 return legal.pre[bank][phase];
      CMD_PREA:                return legal.prea[rank][phase];
      CMD_REF:                 return legal.ref_cmd[rank][phase];
      CMD_MRS:                 return legal.mrs[rank][phase];
      CMD_ZQCS, CMD_ZQCL:      return legal.zq[rank][phase];
      CMD_SRE:                 return legal.sre[rank][phase];
      CMD_SRX:                 return legal.srx[rank][phase];
      CMD_NOP, CMD_RD, CMD_WR: return 1'b0;
      default:                 return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Narrow a candidate set to its members with a property, if any has it
  function automatic logic [RowCands-1:0] prefer(input logic [RowCands-1:0] set,
                                                 input logic [RowCands-1:0] trait);
    return |(set & trait) ? (set & trait) : set;
  endfunction

  function automatic logic [RowCands-1:0] first(input logic [RowCands-1:0] set);
    return set & (~set + 1'b1);
  endfunction

  function automatic logic [$clog2(RowCands)-1:0] encode(input logic [RowCands-1:0] onehot);
    logic [$clog2(RowCands)-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < RowCands; i++) begin
      if (onehot[i]) index |= $clog2(RowCands)'(i);
    end
    return index;
  endfunction

  // First member at or after a round-robin pointer, wrapping around
  function automatic logic [RowCands-1:0] first_from(input logic [RowCands-1:0] set,
                                                     input logic [RowCands-1:0] start);
    logic [RowCands-1:0] upper;
    upper = set & ~(start - 1'b1);
    return |upper ? first(upper) : first(set);
  endfunction

  // ===========================================================================
  // Rank stops
  // ===========================================================================

  // A pending maintenance command stops the scheduler's own commands to its
  // rank, so nothing of ours lands beside a PREA, REF or MRS.
  logic [RanksMax-1:0] rank_stop;

  always_comb begin
    rank_stop = rank_block_i;
    if (maint_cmd_valid_i) rank_stop[maint_cmd_i.rank] = 1'b1;
  end

  // ===========================================================================
  // CAS choice
  // ===========================================================================

  cand_t [CasCands-1:0] cas_list;
  logic  [RowCands-1:0] cas_ok;
  logic  [RowCands-1:0] cas_top;
  logic  [RowCands-1:0] cas_expired;
  logic  [RowCands-1:0] cas_other_bg;
  logic  [RowCands-1:0] cas_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t                cas;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 cas_valid;
  logic                 cas_phase;
  logic                 rd_phase;
  logic                 any_free;
  logic                 any_displace;

  assign rd_phase     = cfg_i.trddata_en[0];
  assign any_free     = |slot_free_i[MERGE_SLOTS-1:0];
  assign any_displace = |slot_displace_i[MERGE_SLOTS-1:0];

  always_comb begin
    cas_ok       = '0;
    cas_top      = '0;
    cas_expired  = '0;
    cas_other_bg = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      cas_list[2*g]   = rd_cas_i[g];
      cas_list[2*g+1] = wr_cas_i[g];
    end
    for (int unsigned c = 0; c < CasCands; c++) begin
      cand_t                   cand;
      logic  [BankIdWidth-1:0] bank;
      logic                    is_read;
      logic                    mode_ok;
      logic                    slot_ok;
      logic                    legal;

      cand    = cas_list[c];
      bank    = bank_index(cand.addr);
      is_read = (cand.op == CMD_RD);
      mode_ok = cand.merge_read || (cand.write == write_mode_i);

      // A merged WRITE still owns its filled slot, and a merge READ has a slot
      if (cand.merge_read) begin
        slot_ok = any_free || (cand.top && any_displace);
      end else if (cand.write && cand.tag.merge) begin
        slot_ok = (slot_state_i[cand.tag.merge_slot] == SLOT_FILLED) &&
            (slot_owner_i[cand.tag.merge_slot] == cand.index);
      end else begin
        slot_ok = 1'b1;
      end

      legal = is_read ? legal_now_i.rd[bank][rd_phase] : legal_now_i.wr[bank][wr_phase_i];

      cas_ok[c] = cand.valid && !killed(cand, prev_i) && !rank_stop[cand.addr.rank] && mode_ok &&
          slot_ok && legal && (!is_read || rd_fifo_ready_i);
      cas_top[c] = cand.top;
      cas_expired[c] = cand.expired;
      cas_other_bg[c] = !last_bg_valid_i || (cand.addr.bg != last_bg_i);
    end
  end

  // Equal candidates take turns, so no rank or bank group waits on another
  // for longer than one round.
  logic [RowCands-1:0] cas_start_q;
  logic [RowCands-1:0] row_start_q;

  assign cas_pick = first_from(
      prefer(prefer(prefer(cas_ok, cas_top), cas_expired), cas_other_bg), cas_start_q
  );

  always_comb begin
    cas       = cas_list[encode(cas_pick)];
    cas.valid = |cas_pick;
  end

  assign cas_valid = |cas_pick;
  assign cas_phase = (cas.op == CMD_RD) ? rd_phase : wr_phase_i;

  // Merge slot for a merge READ: a free slot first, else a displaceable one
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
  // Row command choice
  // ===========================================================================

  cand_t [RowCands-1:0] row_list;
  logic  [RowCands-1:0] row_ok;
  logic  [RowCands-1:0] row_top;
  logic  [RowCands-1:0] row_expired;
  logic  [RowCands-1:0] row_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t                row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 row_phase;
  logic                 maint_ok;

  assign row_phase = cas_valid ? !cas_phase : !rd_phase;
  assign maint_ok = maint_cmd_valid_i && row_legal(
      legal_now_i,
      maint_cmd_i.op,
      {maint_cmd_i.rank, maint_cmd_i.bg, maint_cmd_i.bank},
      maint_cmd_i.rank,
      row_phase
  );

  always_comb begin
    row_ok      = '0;
    row_top     = '0;
    row_expired = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      row_list[2*g]   = rd_row_i[g];
      row_list[2*g+1] = wr_row_i[g];
    end
    row_list[RowCands-1] = new_row_i;
    for (int unsigned c = 0; c < RowCands; c++) begin
      cand_t                   cand;
      logic  [BankIdWidth-1:0] bank;

      cand = row_list[c];
      bank = bank_index(cand.addr);
      row_ok[c] = cand.valid && !maint_ok && !killed(cand, prev_i) && !rank_stop[cand.addr.rank] &&
          !(cas_valid && (bank == bank_index(cas.addr))) &&
          row_legal(legal_now_i, cand.op, bank, cand.addr.rank, row_phase);
      row_top[c] = cand.top;
      row_expired[c] = cand.expired;
    end
  end

  assign row_pick = first_from(prefer(prefer(row_ok, row_top), row_expired), row_start_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cas_start_q <= RowCands'(1);
      row_start_q <= RowCands'(1);
    end else begin
      if (|cas_pick) cas_start_q <= {cas_pick[RowCands-2:0], cas_pick[RowCands-1]};
      if (|row_pick) row_start_q <= {row_pick[RowCands-2:0], row_pick[RowCands-1]};
    end
  end

  always_comb begin
    row       = row_list[encode(row_pick)];
    row.valid = |row_pick;
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  always_comb begin
    cas_cmd_o       = '0;
    cas_cmd_o.valid = cas_valid;
    cas_cmd_o.op    = cas_valid ? cas.op : CMD_NOP;
    cas_cmd_o.phase = cas_phase;
    cas_cmd_o.rank  = cas.addr.rank;
    cas_cmd_o.bg    = cas.addr.bg;
    cas_cmd_o.bank  = cas.addr.bank;
    cas_cmd_o.addr  = DfiAddrWidth'({cas.addr.col, 3'b000});
    cas_cmd_o.tag   = cas.tag;
    if (cas.merge_read) begin
      cas_cmd_o.tag.merge      = 1'b1;
      cas_cmd_o.tag.merge_slot = merge_slot;
    end

    row_cmd_o = '0;
    if (maint_ok) begin
      row_cmd_o       = maint_cmd_i;
      row_cmd_o.valid = 1'b1;
      row_cmd_o.phase = row_phase;
    end else if (|row_pick) begin
      row_cmd_o.valid = 1'b1;
      row_cmd_o.op    = row.op;
      row_cmd_o.phase = row_phase;
      row_cmd_o.rank  = row.addr.rank;
      row_cmd_o.bg    = row.addr.bg;
      row_cmd_o.bank  = row.addr.bank;
      row_cmd_o.addr  = (row.op == CMD_ACT) ? DfiAddrWidth'(row.addr.row) : '0;
    end
  end

  assign maint_cmd_ready_o = maint_ok;

  always_comb begin
    issue_o                 = '0;
    issue_o.cas_valid       = cas_valid;
    issue_o.cas_write_queue = cas.write;
    issue_o.cas_merge_read  = cas.merge_read;
    issue_o.cas_merge_write = cas_valid && (cas.op == CMD_WR) && cas.tag.merge;
    issue_o.cas_displace    = cas.merge_read && merge_displace;
    issue_o.cas_index       = cas.index;
    issue_o.cas_bank        = bank_index(cas.addr);
    issue_o.cas_slot        = cas.merge_read ? merge_slot : cas.tag.merge_slot;
    issue_o.row_valid       = row_cmd_o.valid;
    issue_o.row_op          = row_cmd_o.op;
    issue_o.row_rank        = row_cmd_o.rank;
    issue_o.row_bank        = {row_cmd_o.rank, row_cmd_o.bg, row_cmd_o.bank};
    issue_o.row_addr        = row_cmd_o.addr[RowWidth-1:0];
  end

endmodule
