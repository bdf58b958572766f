// =============================================================================
// pdc_axi_port_rd_seq.sv : read beat sequencer, one visit at a time
// =============================================================================

module pdc_axi_port_rd_seq
  import pdc_pkg::*;
  import pdc_axi_port_pkg::*;
#(
    parameter  int unsigned BUFFER_LINES = 32,
    parameter  int unsigned BeatsPerLine = 2,
    parameter  int unsigned LaneBits     = 5,
    localparam int unsigned SlotBits     = (BUFFER_LINES > 1) ? $clog2(BUFFER_LINES) : 1,
    localparam int unsigned BeatBits     = $clog2(BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Arriving beat
    input logic                arrive_i,
    input logic [SlotBits-1:0] arrive_slot_i,
    input logic [BeatBits-1:0] arrive_beat_i,

    // Record table
    input  logic                     arrive_eligible_i,
    input  rd_visit_t                arrive_visit_i,
    input  logic                     arrive_has_next_i,
    input  logic      [SlotBits-1:0] arrive_link_i,
    input  logic                     cand_valid_i,
    input  logic      [SlotBits-1:0] cand_slot_i,
    input  rd_visit_t                cand_visit_i,
    input  logic                     cand_has_next_i,
    input  logic      [SlotBits-1:0] cand_link_i,
    input  logic      [SlotBits-1:0] cand_source_i,
    output logic      [SlotBits-1:0] succ_slot_o,
    input  rd_visit_t                succ_visit_i,
    input  logic                     succ_started_i,
    input  logic                     succ_has_next_i,
    input  logic      [SlotBits-1:0] succ_link_i,
    input  logic      [SlotBits-1:0] succ_source_i,
    output logic      [SlotBits-1:0] probe_slot_o,
    output logic      [BeatBits-1:0] probe_beat_o,
    input  logic                     probe_arrived_i,
    input  logic                     link_pending_i,
    input  logic                     tail_is_last_i,
    input  logic      [SlotBits-1:0] link_tail_i,
    input  logic      [SlotBits-1:0] alloc_slot_i,

    // Current visit and events to the record table
    output logic                start_o,
    output logic                cand_take_o,
    output logic                succ_take_o,
    output logic                arrive_take_o,
    output logic                finish_o,
    output logic                cur_valid_o,
    output logic                active_o,
    output logic                has_succ_o,
    output logic [SlotBits-1:0] held_slot_o,
    output logic                cur_alias_o,

    // Beats to the R output stage
    input  logic out_empty_i,
    input  logic out_room_i,
    output logic emit_o,
    output logic bypass_o,
    output logic ram_read_o,
    output logic beat_fixed_o,
    output logic beat_last_o,
    output logic beat_end_o
);

  `include "pdc_assert.svh"

  typedef logic [LineOffsetWidth-LaneBits-1:0] beat_t;

  // ===========================================================================
  // Current visit
  // ===========================================================================

  // The sequencer walks the AXI beats of one visit at a time. When it is idle,
  // the first beat of an eligible visit starts that visit as it arrives, so
  // the beat reaches the R register in its arrival clock. A waiting
  // candidate yields to it only when the R queue is empty, because otherwise
  // R is busy anyway.
  logic                     active_q;
  logic      [SlotBits-1:0] slot_q;
  rd_visit_t                visit_q;
  logic                     need_q;
  logic                     has_succ_q;
  logic      [SlotBits-1:0] succ_q;
  logic      [SlotBits-1:0] data_slot_q;

  logic      [SlotBits-1:0] cur_slot;
  rd_visit_t                cur;
  logic                     cur_need;
  beat_t                    cur_beat;
  beat_t                    held_beat;
  logic      [SlotBits-1:0] cur_data_slot;

  always_comb begin
    if (active_q) begin
      cur_slot = slot_q;
      cur      = visit_q;
      cur_need = need_q;
    end else begin
      cur_slot        = arrive_slot_i;
      cur             = arrive_visit_i;
      cur.fixed       = 1'b0;
      cur.alias_visit = 1'b0;
      cur_need        = 1'b1;
    end
  end

  // The slot that holds the beats of the visit is registered with the visit
  // (the first visit's slot for an alias visit). A visit that starts on its
  // arrival needs neither the buffer nor an alias source, so the buffer probe
  // and the match against the arriving beat come from registers only.
  assign cur_beat      = cur.offset[LineOffsetWidth-1:LaneBits];
  assign held_beat     = visit_q.offset[LineOffsetWidth-1:LaneBits];
  assign cur_data_slot = active_q ? data_slot_q : arrive_slot_i;

  // ===========================================================================
  // Terms that do not depend on the arrival
  // ===========================================================================

  logic                            arrive_match;
  logic                            same_bank;
  logic                            succ_match;
  logic                            beat_end;
  logic      [LineOffsetWidth-1:0] next_offset;
  logic                            next_need;
  rd_visit_t                       advanced;
  logic                            tail_is_cand;
  logic                            tail_is_succ;
  logic                            tail_is_arrival;
  logic                            tail_is_cur;

  assign arrive_match = !active_q ||
      ((arrive_slot_i == data_slot_q) && (beat_t'(arrive_beat_i) == held_beat));
  assign same_bank = arrive_beat_i[0] == held_beat[0];
  assign succ_match   = (arrive_slot_i == succ_q) &&
      (succ_visit_i.offset[LineOffsetWidth-1:LaneBits] == beat_t'(arrive_beat_i));
  assign beat_end = cur.count == '0;

  assign next_offset = (cur.offset & ~cur.wrap) |
      ((cur.offset + LineOffsetWidth'(7'd1 << cur.size)) & cur.wrap);
  assign next_need = next_offset[LineOffsetWidth-1:LaneBits] != cur_beat;

  always_comb begin
    advanced        = cur;
    advanced.offset = next_offset;
    advanced.count  = cur.count - 8'd1;
  end

  // The tail compare is made against every slot the sequencer may hold next
  // clock, so the late take signals only select its result.
  assign tail_is_cand    = link_tail_i == cand_slot_i;
  assign tail_is_succ    = link_tail_i == succ_q;
  assign tail_is_arrival = link_tail_i == arrive_slot_i;
  assign tail_is_cur     = link_tail_i == cur_slot;

  // ===========================================================================
  // Step for each value of the arrival bit
  // ===========================================================================

  // The arrival bit comes from the DFI read-valid input late in the clock.
  // Every event and next state is computed for both of its values, and the
  // bit selects between them at the end.
  logic                     start_by_arrival      [2];
  logic                     cur_valid_by_arrival  [2];
  logic                     bypass_by_arrival     [2];
  logic                     ram_read_by_arrival   [2];
  logic                     emit_by_arrival       [2];
  logic                     finish_by_arrival     [2];
  logic                     cand_take_by_arrival  [2];
  logic                     succ_take_by_arrival  [2];
  logic                     arrive_take_by_arrival[2];
  logic                     active_by_arrival     [2];
  logic      [SlotBits-1:0] slot_by_arrival       [2];
  rd_visit_t                visit_by_arrival      [2];
  logic      [SlotBits-1:0] data_slot_by_arrival  [2];
  logic                     need_by_arrival       [2];
  logic                     has_succ_by_arrival   [2];
  logic      [SlotBits-1:0] succ_by_arrival       [2];

  for (genvar arrival = 0; arrival < 2; arrival++) begin : g_step
    localparam logic Arrive = (arrival == 1);

    logic step_start;
    logic step_cur_valid;
    logic step_bypass_now;
    logic step_ram_read;
    logic step_emit;
    logic step_finish;
    logic step_succ_ready;
    logic step_cand_take;
    logic step_succ_take;
    logic step_arrive_take;
    logic step_link_new;
    logic step_tail_is_next;

    // Beat step
    assign step_start = Arrive && !active_q && arrive_eligible_i && (!cand_valid_i || out_empty_i);
    assign step_cur_valid = active_q || step_start;
    assign step_bypass_now = Arrive && step_cur_valid && cur_need && !cur.fixed && out_empty_i &&
        arrive_match;
    assign step_ram_read = active_q && need_q && !visit_q.fixed && probe_arrived_i &&
        !(Arrive && same_bank) && out_room_i;
    assign step_emit = step_ram_read || step_bypass_now ||
        (step_cur_valid && out_room_i && (cur.fixed || !cur_need));
    assign step_finish = step_emit && beat_end;

    // Next visit: a ready visit of any ID first, else the successor in order,
    // else a visit whose first beat arrives in the finishing clock. A
    // successor whose first beat arrives in the finishing clock is taken in
    // that clock, because waiting for its started flag would cost two clocks
    // of idle R.
    assign step_succ_ready = has_succ_q && (succ_started_i || (Arrive && succ_match));
    assign step_cand_take = cand_valid_i && (step_finish || (!active_q && !step_start));
    assign step_succ_take = step_finish && active_q && !cand_valid_i && step_succ_ready;
    assign step_arrive_take = Arrive && step_finish && active_q && !cand_valid_i &&
        !step_succ_ready && arrive_eligible_i;
    assign step_link_new = link_pending_i && !(step_finish && tail_is_last_i);
    assign step_tail_is_next = step_cand_take ? tail_is_cand : step_succ_take ? tail_is_succ :
        step_arrive_take ? tail_is_arrival : tail_is_cur;

    always_comb begin
      active_by_arrival[arrival]    = active_q;
      slot_by_arrival[arrival]      = slot_q;
      visit_by_arrival[arrival]     = visit_q;
      need_by_arrival[arrival]      = need_q;
      data_slot_by_arrival[arrival] = data_slot_q;
      if (step_cand_take) begin
        active_by_arrival[arrival]    = 1'b1;
        slot_by_arrival[arrival]      = cand_slot_i;
        visit_by_arrival[arrival]     = cand_visit_i;
        need_by_arrival[arrival]      = 1'b1;
        data_slot_by_arrival[arrival] = cand_visit_i.alias_visit ? cand_source_i : cand_slot_i;
      end else if (step_succ_take) begin
        active_by_arrival[arrival]    = 1'b1;
        slot_by_arrival[arrival]      = succ_q;
        visit_by_arrival[arrival]     = succ_visit_i;
        need_by_arrival[arrival]      = 1'b1;
        data_slot_by_arrival[arrival] = succ_visit_i.alias_visit ? succ_source_i : succ_q;
      end else if (step_arrive_take) begin
        active_by_arrival[arrival]    = 1'b1;
        slot_by_arrival[arrival]      = arrive_slot_i;
        visit_by_arrival[arrival]     = arrive_visit_i;
        need_by_arrival[arrival]      = 1'b1;
        data_slot_by_arrival[arrival] = arrive_slot_i;
      end else if (step_finish) begin
        active_by_arrival[arrival] = 1'b0;
      end else if (step_emit) begin
        active_by_arrival[arrival]    = 1'b1;
        slot_by_arrival[arrival]      = cur_slot;
        visit_by_arrival[arrival]     = advanced;
        need_by_arrival[arrival]      = next_need;
        data_slot_by_arrival[arrival] = cur_data_slot;
      end else if (step_start) begin
        active_by_arrival[arrival]    = 1'b1;
        slot_by_arrival[arrival]      = cur_slot;
        visit_by_arrival[arrival]     = cur;
        need_by_arrival[arrival]      = 1'b1;
        data_slot_by_arrival[arrival] = cur_data_slot;
      end
    end

    // Successor of the visit the sequencer holds next clock
    always_comb begin
      has_succ_by_arrival[arrival] = has_succ_q;
      succ_by_arrival[arrival]     = succ_q;
      if (step_cand_take) begin
        has_succ_by_arrival[arrival] = cand_has_next_i;
        succ_by_arrival[arrival]     = cand_link_i;
      end else if (step_succ_take) begin
        has_succ_by_arrival[arrival] = succ_has_next_i;
        succ_by_arrival[arrival]     = succ_link_i;
      end else if (step_arrive_take || !active_q) begin
        has_succ_by_arrival[arrival] = arrive_has_next_i;
        succ_by_arrival[arrival]     = arrive_link_i;
      end
      if (step_link_new && step_tail_is_next) begin
        has_succ_by_arrival[arrival] = 1'b1;
        succ_by_arrival[arrival]     = alloc_slot_i;
      end
    end

    assign start_by_arrival[arrival]       = step_start;
    assign cur_valid_by_arrival[arrival]   = step_cur_valid;
    assign bypass_by_arrival[arrival]      = step_bypass_now;
    assign ram_read_by_arrival[arrival]    = step_ram_read;
    assign emit_by_arrival[arrival]        = step_emit;
    assign finish_by_arrival[arrival]      = step_finish;
    assign cand_take_by_arrival[arrival]   = step_cand_take;
    assign succ_take_by_arrival[arrival]   = step_succ_take;
    assign arrive_take_by_arrival[arrival] = step_arrive_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      slot_q      <= '0;
      visit_q     <= '0;
      need_q      <= 1'b0;
      has_succ_q  <= 1'b0;
      succ_q      <= '0;
      data_slot_q <= '0;
    end else begin
      active_q    <= active_by_arrival[arrive_i];
      slot_q      <= slot_by_arrival[arrive_i];
      visit_q     <= visit_by_arrival[arrive_i];
      need_q      <= need_by_arrival[arrive_i];
      has_succ_q  <= has_succ_by_arrival[arrive_i];
      succ_q      <= succ_by_arrival[arrive_i];
      data_slot_q <= data_slot_by_arrival[arrive_i];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic start;
  logic cur_valid;
  logic bypass_now;
  logic ram_read;
  logic emit;
  logic finish;
  logic cand_take;
  logic succ_take;
  logic arrive_take;

  assign start         = start_by_arrival[arrive_i];
  assign cur_valid     = cur_valid_by_arrival[arrive_i];
  assign bypass_now    = bypass_by_arrival[arrive_i];
  assign ram_read      = ram_read_by_arrival[arrive_i];
  assign emit          = emit_by_arrival[arrive_i];
  assign finish        = finish_by_arrival[arrive_i];
  assign cand_take     = cand_take_by_arrival[arrive_i];
  assign succ_take     = succ_take_by_arrival[arrive_i];
  assign arrive_take   = arrive_take_by_arrival[arrive_i];

  assign succ_slot_o   = succ_q;
  assign probe_slot_o  = data_slot_q;
  assign probe_beat_o  = BeatBits'(held_beat);

  assign start_o       = start;
  assign cand_take_o   = cand_take;
  assign succ_take_o   = succ_take;
  assign arrive_take_o = arrive_take;
  assign finish_o      = finish;
  assign cur_valid_o   = cur_valid;
  assign active_o      = active_q;
  assign has_succ_o    = has_succ_q;
  assign held_slot_o   = slot_q;
  assign cur_alias_o   = cur.alias_visit;

  assign emit_o        = emit;
  assign bypass_o      = bypass_now;
  assign ram_read_o    = ram_read;
  assign beat_fixed_o  = cur.fixed;
  assign beat_last_o   = cur.last && beat_end;
  assign beat_end_o    = beat_end && !cur.fixed && !cur.hold;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  logic idle_arrival;
  logic taken;

  assign idle_arrival = arrive_i && arrive_eligible_i && !cand_valid_i && (!active_q || finish);
  assign taken        = start || cand_take || succ_take || arrive_take;
`endif

  `PDC_ASSERT(NotIdleWithArrival, idle_arrival |-> taken)
  `PDC_COVER(StartAndBypass, start && bypass_now)
  `PDC_COVER(AliasVisit, finish && cur.alias_visit)
  `PDC_COVER(BypassMidVisit, active_q && bypass_now)
  `PDC_COVER(ReuseBeat, emit && !cur_need && !cur.fixed)
  `PDC_COVER(BankConflict, cur_valid && cur_need && probe_arrived_i && arrive_i && same_bank)
  `PDC_COVER(SuccessorTaken, succ_take)
  `PDC_COVER(SuccessorTakenOnArrival, succ_take && arrive_i && succ_match && !succ_started_i)
  `PDC_COVER(ArrivalTakenAtFinish, arrive_take)
  `PDC_COVER(StartBehindQueue, start && !bypass_now)
  `PDC_COVER(StartAheadOfCandidate, start && cand_valid_i)

endmodule
