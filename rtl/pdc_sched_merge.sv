// =============================================================================
// pdc_sched_merge.sv : read-modify-write merge slot allocation
// =============================================================================

module pdc_sched_merge
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned MERGE_SLOTS = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Datapath
    input logic                     merge_filled_i,
    input logic [MergeIdxWidth-1:0] merge_filled_slot_i,
    input logic                     merge_free_i,
    input logic [MergeIdxWidth-1:0] merge_free_slot_i,

    // Reservation holders and the writes they wait for
    input logic [QUEUE_DEPTH-1:0] wr_privileged_i,

    // Slot view
    output slot_state_e [MergeSlotsMax-1:0] state_o,
    output logic        [MergeSlotsMax-1:0] base_free_o,
    output logic        [MergeSlotsMax-1:0] base_displace_o,
    output logic        [MergeSlotsMax-1:0] free_o,
    output logic        [MergeSlotsMax-1:0] displace_o,
    output logic                            all_free_o
);

  `include "pdc_assert.svh"

slot_state_e [MergeSlotsMax-1:0] state_q;
  // Queue indices are QueueIdxWidth wide for every depth
  localparam int unsigned EntryBits = $clog2(QUEUE_DEPTH);

  logic [MergeSlotsMax-1:0][QueueIdxWidth-1:0] owner_q;
  logic [MergeSlotsMax-1:0]                    owner_privileged_q;

  for (genvar s = 0; s < MergeSlotsMax; s++) begin : g_slot
    if (s < MERGE_SLOTS) begin : g_used
      localparam logic [MergeIdxWidth-1:0] Slot = MergeIdxWidth'(unsigned'(s));
      logic read_here;
      logic write_here;
      logic filled_here;
      logic free_here;

      assign read_here = issue_i.cas_valid && issue_i.cas_merge_read && (issue_i.cas_slot == Slot);
      assign write_here = issue_i.cas_valid && issue_i.cas_merge_write &&
          (issue_i.cas_slot == Slot);
      assign filled_here = merge_filled_i && (merge_filled_slot_i == Slot);
      assign free_here = merge_free_i && (merge_free_slot_i == Slot);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[s] <= SLOT_FREE;
          owner_q[s] <= '0;
        end else if (read_here) begin
          state_q[s] <= SLOT_READING;
          owner_q[s] <= issue_i.cas_index;
        end else if (write_here) begin
          state_q[s] <= SLOT_WRITING;
        end else if (filled_here && (state_q[s] == SLOT_READING)) begin
          state_q[s] <= SLOT_FILLED;
        end else if (free_here && (state_q[s] == SLOT_WRITING)) begin
          state_q[s] <= SLOT_FREE;
        end
      end

      assign state_o[s] = state_q[s];

      // Only a reservation holder or the write a holder waits for may take a
      // filled slot, and never from another one. Protecting every write of
      // the top class instead deadlocks once all slots belong to writes whose
      // banks another holder keeps closed. The flag is registered, so an
      // owner that became privileged one clock before can still lose its
      // slot once and then repeats its merge READ.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          owner_privileged_q[s] <= 1'b0;
        end else begin
          owner_privileged_q[s] <= wr_privileged_i[owner_q[s][EntryBits-1:0]];
        end
      end

      // Stage 1 reads the registered state, and stage 2 also sees the
      // command registered in this clock
      assign base_free_o[s]     = (state_q[s] == SLOT_FREE);
      assign base_displace_o[s] = (state_q[s] == SLOT_FILLED) && !owner_privileged_q[s];
      assign free_o[s]          = base_free_o[s] && !read_here;
      assign displace_o[s]      = base_displace_o[s] && !read_here && !write_here;

      `PDC_ASSERT(ReadIntoFreeOrFilled,
                  read_here |-> ((state_q[s] == SLOT_FREE) || (state_q[s] == SLOT_FILLED)))
      `PDC_ASSERT(WriteFromFilled, write_here |-> (state_q[s] == SLOT_FILLED))
      `PDC_ASSERT(FilledWhileReading, filled_here |-> (state_q[s] == SLOT_READING))
      `PDC_ASSERT(FreedWhileWriting, free_here |-> (state_q[s] == SLOT_WRITING))
    end else begin : g_unused
      assign state_q[s]         = SLOT_FREE;
      assign owner_q[s]         = '0;
      assign owner_privileged_q[s] = 1'b0;
      assign state_o[s]         = SLOT_FREE;
      assign base_free_o[s]     = 1'b0;
      assign base_displace_o[s] = 1'b0;
      assign free_o[s]          = 1'b0;
      assign displace_o[s]      = 1'b0;
    end
  end

  always_comb begin
    all_free_o = 1'b1;
    for (int unsigned s = 0; s < MERGE_SLOTS; s++) begin
      if (state_q[s] != SLOT_FREE) all_free_o = 1'b0;
    end
  end

endmodule
