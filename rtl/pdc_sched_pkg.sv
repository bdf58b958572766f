// =============================================================================
// pdc_sched_pkg.sv : scheduler candidate, reservation and issue types
// =============================================================================

package pdc_sched_pkg;

  import pdc_pkg::*;

  // ===========================================================================
  // Merge slots
  // ===========================================================================

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_READING = 2'd1,
    SLOT_FILLED  = 2'd2,
    SLOT_WRITING = 2'd3
  } slot_state_e;

  // ===========================================================================
  // Stage-1 candidate
  // ===========================================================================

  // One command for one queue entry. write marks an entry of the write queue,
  // which may also ask for a merge READ.
  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [QueueIdxWidth-1:0] index;
    cmd_op_e                  op;
    logic                     merge_read;
    logic                     top;
    logic                     privileged;
    logic                     expired;
    dram_addr_t               addr;
    tag_t                     tag;
  } cand_t;

  // ===========================================================================
  // Bank reservation
  // ===========================================================================

  typedef struct packed {
    logic                     valid;
    logic                     rt;
    logic                     write;
    logic [QueueIdxWidth-1:0] index;
    logic                     dep_valid;
    logic [QueueIdxWidth-1:0] dep_index;
  } holder_t;

  typedef struct packed {
    logic                     valid;
    logic [QueueIdxWidth-1:0] index;
    logic [BankIdWidth-1:0]   bank;
    logic                     dep_valid;
    logic [QueueIdxWidth-1:0] dep_index;
  } hold_req_t;

  // ===========================================================================
  // Commands of one clock, as the queues and tables see them
  // ===========================================================================

  typedef struct packed {
    logic                     cas_valid;
    logic                     cas_write_queue;
    logic                     cas_merge_read;
    logic                     cas_merge_write;
    logic                     cas_displace;
    logic [QueueIdxWidth-1:0] cas_index;
    logic [BankIdWidth-1:0]   cas_bank;
    logic [MergeIdxWidth-1:0] cas_slot;
    logic                     row_valid;
    cmd_op_e                  row_op;
    logic [RankWidth-1:0]     row_rank;
    logic [BankIdWidth-1:0]   row_bank;
    logic [RowWidth-1:0]      row_addr;
  } issue_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankIdWidth-1:0] bank_index(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PREA, REF and SRE leave every bank of the rank closed
  function automatic logic closes_rank(input cmd_op_e op);
    return (op == CMD_PREA) || (op == CMD_REF) || (op == CMD_SRE);
  endfunction

  // Line compare, ignoring the burst index in the low column bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_line(input dram_addr_t a, input dram_addr_t b,
                                     input int unsigned burst_bits);
    logic [BurstColWidth-1:0] mask;
    mask = '1 << burst_bits;
    return (a.rank == b.rank) && (a.bg == b.bg) && (a.bank == b.bank) && (a.row == b.row) &&
        ((a.col & mask) == (b.col & mask));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
