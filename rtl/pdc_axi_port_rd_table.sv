// =============================================================================
// pdc_axi_port_rd_table.sv : read visit records and per-ID order
// =============================================================================

module pdc_axi_port_rd_table
  import pdc_pkg::*;
  import pdc_axi_port_pkg::*;
#(
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    parameter  int unsigned BeatsPerLine = 2,
    parameter  int unsigned LaneBits     = 5,
    localparam int unsigned SlotBits     = (BUFFER_LINES > 1) ? $clog2(BUFFER_LINES) : 1,
    localparam int unsigned BeatBits     = $clog2(BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // New visit
    input  logic                      alloc_i,
    input  logic       [SlotBits-1:0] alloc_slot_i,
    input  rd_record_t                alloc_record_i,
    output logic                      link_pending_o,
    output logic                      tail_is_last_o,
    output logic       [SlotBits-1:0] link_tail_o,

    // Arriving beat, its slot and beat known early
    input  logic                     arrive_i,
    input  logic      [SlotBits-1:0] arrive_slot_i,
    input  logic      [BeatBits-1:0] arrive_beat_i,
    output logic                     arrive_eligible_o,
    output rd_visit_t                arrive_visit_o,
    output logic                     arrive_has_next_o,
    output logic      [SlotBits-1:0] arrive_link_o,

    // Waiting visit whose first beat is in
    output logic                     cand_valid_o,
    output logic      [SlotBits-1:0] cand_slot_o,
    output rd_visit_t                cand_visit_o,
    output logic                     cand_has_next_o,
    output logic      [SlotBits-1:0] cand_link_o,
    output logic      [SlotBits-1:0] cand_source_o,

    // Successor of the visit held by the sequencer
    input  logic      [SlotBits-1:0] succ_slot_i,
    output rd_visit_t                succ_visit_o,
    output logic                     succ_started_o,
    output logic                     succ_has_next_o,
    output logic      [SlotBits-1:0] succ_link_o,
    output logic      [SlotBits-1:0] succ_source_o,

    // Beat probe of the current visit
    input  logic [SlotBits-1:0] probe_slot_i,
    input  logic [BeatBits-1:0] probe_beat_i,
    output logic                probe_arrived_o,

    // Sequencer events
    input logic                start_i,
    input logic                cand_take_i,
    input logic                succ_take_i,
    input logic                arrive_take_i,
    input logic                finish_i,
    input logic [SlotBits-1:0] held_slot_i,
    input logic                cur_valid_i,
    input logic                active_i,
    input logic                has_succ_i,
    input logic                cur_alias_i,

    // Owner of the current visit
    output logic [  ID_WIDTH-1:0] cur_id_o,
    output logic [StampWidth-1:0] cur_stamp_o,

    // Slot release
    output logic                release_o,
    output logic [SlotBits-1:0] release_slot_o
);

  `include "pdc_assert.svh"

  localparam int unsigned Ids = 1 << ID_WIDTH;

  typedef logic [LineOffsetWidth-LaneBits-1:0] first_beat_t;

  // ===========================================================================
  // Records and order state
  // ===========================================================================

  // Every visit of one ID is linked to the next in AR order. Only the oldest
  // unfinished visit of an ID is eligible for the R channel.
  rd_record_t                    records_q       [BUFFER_LINES];
  logic       [    SlotBits-1:0] link_q          [BUFFER_LINES];
  logic       [    SlotBits-1:0] link_d          [BUFFER_LINES];
  logic       [BeatsPerLine-1:0] arrived_q       [BUFFER_LINES];
  logic       [BeatsPerLine-1:0] arrived_d       [BUFFER_LINES];
  logic       [BUFFER_LINES-1:0] started;
  logic       [BUFFER_LINES-1:0] complete;
  logic       [BUFFER_LINES-1:0] pinned_q;
  logic       [BUFFER_LINES-1:0] pinned_d;
  logic       [BUFFER_LINES-1:0] busy_q;
  logic       [BUFFER_LINES-1:0] busy_d;
  logic       [BUFFER_LINES-1:0] drained_q;
  logic       [BUFFER_LINES-1:0] drained_d;
  logic       [BUFFER_LINES-1:0] has_next_q;
  logic       [BUFFER_LINES-1:0] has_next_d;
  logic       [BUFFER_LINES-1:0] eligible_q;
  logic       [BUFFER_LINES-1:0] eligible_d;
  logic       [BUFFER_LINES-1:0] first_arrived_q;
  logic       [BUFFER_LINES-1:0] first_arrived_d;
  logic       [         Ids-1:0] id_busy_q;
  logic       [         Ids-1:0] id_busy_d;
  logic       [    SlotBits-1:0] id_tail_q       [         Ids];
  logic       [    SlotBits-1:0] id_tail_d       [         Ids];
  logic       [    ID_WIDTH-1:0] visit_id;
  logic       [    SlotBits-1:0] cur_slot;
  logic       [    ID_WIDTH-1:0] cur_id;
  logic       [    SlotBits-1:0] cur_source;
  logic                          cur_has_next;
  logic       [    SlotBits-1:0] cur_link;
  logic                          visit_ready;
  logic                          finish;
  logic                          tail_finish;
  logic                          link_new;

  assign visit_ready = alloc_i;
  assign visit_id    = alloc_record_i.id[ID_WIDTH-1:0];
  assign finish      = finish_i;

  // A fixed or alias visit carries no data of its own, so it is started at
  // once. Any other visit is started once its first beat is in.
  logic [BUFFER_LINES-1:0] dataless;

  always_comb begin
    for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
      dataless[slot] = records_q[slot].visit.fixed || records_q[slot].visit.alias_visit;
    end
  end

  assign started = first_arrived_q | dataless;

  // ===========================================================================
  // Lookups
  // ===========================================================================

  assign arrive_visit_o = records_q[arrive_slot_i].visit;
  assign arrive_eligible_o = eligible_q[arrive_slot_i] && !arrive_visit_o.fixed &&
      (arrive_visit_o.offset[LineOffsetWidth-1:LaneBits] == first_beat_t'(arrive_beat_i));
  assign arrive_has_next_o = has_next_q[arrive_slot_i];
  assign arrive_link_o = link_q[arrive_slot_i];

  assign succ_visit_o = records_q[succ_slot_i].visit;
  assign succ_started_o = started[succ_slot_i];
  assign succ_has_next_o = has_next_q[succ_slot_i];
  assign succ_link_o = link_q[succ_slot_i];
  assign succ_source_o = records_q[succ_slot_i].source[SlotBits-1:0];

  assign probe_arrived_o = arrived_q[probe_slot_i][probe_beat_i];

  // The current visit is the held one, or the arriving one that starts in
  // this clock. Both records are read from early slots and the sequencer's
  // active bit only picks between them, so no lookup waits for the arrival
  // lookups to come back through the sequencer.
  assign cur_slot = active_i ? held_slot_i : arrive_slot_i;
  assign cur_id = active_i ? records_q[held_slot_i].id[ID_WIDTH-1:0] :
      records_q[arrive_slot_i].id[ID_WIDTH-1:0];
  assign cur_has_next = active_i ? has_next_q[held_slot_i] : arrive_has_next_o;
  assign cur_link = active_i ? link_q[held_slot_i] : arrive_link_o;

  // An alias visit is never started on an arrival, so its source is read
  // from the held slot only.
  assign cur_source = records_q[held_slot_i].source[SlotBits-1:0];
  assign cur_id_o = cur_id;
  assign cur_stamp_o = active_i ? records_q[held_slot_i].stamp : records_q[arrive_slot_i].stamp;

  assign link_tail_o = id_tail_q[visit_id];
  assign link_pending_o = visit_ready && id_busy_q[visit_id];
  assign tail_is_last_o = !cur_has_next && (cur_id == visit_id);

  // ===========================================================================
  // Candidate, round robin among started eligible visits
  // ===========================================================================

  // The candidate is held until the sequencer takes it, so the late take
  // only steers the final register mux.
  logic                    cand_valid_q;
  logic [    SlotBits-1:0] cand_slot_q;
  logic [    SlotBits-1:0] rr_ptr_q;
  logic [BUFFER_LINES-1:0] ready_mask;
  logic [BUFFER_LINES-1:0] upper_mask;
  logic                    upper_found;
  logic [    SlotBits-1:0] upper_slot;
  logic                    any_found;
  logic [    SlotBits-1:0] any_slot;
  logic                    cand_valid_d;
  logic [    SlotBits-1:0] cand_slot_d;

  always_comb begin
    ready_mask = eligible_q & started;
    if (cand_valid_q) begin
      ready_mask[cand_slot_q] = 1'b0;
    end
    for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
      upper_mask[slot] = ready_mask[slot] && (SlotBits'(slot) >= rr_ptr_q);
    end
  end

  pdc_axi_port_lowest #(
      .Width(BUFFER_LINES)
  ) u_upper (
      .mask_i (upper_mask),
      .found_o(upper_found),
      .index_o(upper_slot)
  );

  pdc_axi_port_lowest #(
      .Width(BUFFER_LINES)
  ) u_any (
      .mask_i (ready_mask),
      .found_o(any_found),
      .index_o(any_slot)
  );

  assign cand_valid_o    = cand_valid_q;
  assign cand_slot_o     = cand_slot_q;
  assign cand_visit_o    = records_q[cand_slot_q].visit;
  assign cand_has_next_o = has_next_q[cand_slot_q];
  assign cand_link_o     = link_q[cand_slot_q];
  assign cand_source_o   = records_q[cand_slot_q].source[SlotBits-1:0];

  always_comb begin
    if (cand_valid_q && !cand_take_i) begin
      cand_valid_d = 1'b1;
      cand_slot_d  = cand_slot_q;
    end else begin
      cand_valid_d = any_found;
      cand_slot_d  = upper_found ? upper_slot : any_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_slot_q  <= '0;
      rr_ptr_q     <= '0;
    end else begin
      cand_valid_q <= cand_valid_d;
      cand_slot_q  <= cand_slot_d;
      if (cand_take_i) begin
        rr_ptr_q <= cand_slot_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record and order update
  // ===========================================================================

  assign tail_finish = finish && !cur_has_next && (cur_id == visit_id);
  assign link_new    = visit_ready && id_busy_q[visit_id] && !tail_finish;

  // A short or narrow read may leave the R channel before the rest of its
  // line has arrived. The slot is freed only once both have happened, one
  // slot per clock.
  always_comb begin
    for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
      complete[slot] = busy_q[slot] && drained_q[slot] && !pinned_q[slot] &&
          ((&arrived_q[slot]) || dataless[slot]);
    end
  end

  pdc_axi_port_lowest #(
      .Width(BUFFER_LINES)
  ) u_release (
      .mask_i (complete),
      .found_o(release_o),
      .index_o(release_slot_o)
  );

  // A taken visit leaves the eligible set. The successor of a finishing
  // visit, or a new visit with no older one of its ID, joins it. The late
  // sequencer events only gate the decoded slots.
  logic [BUFFER_LINES-1:0] take_mask;
  logic [BUFFER_LINES-1:0] join_mask;

  function automatic logic [BUFFER_LINES-1:0] slot_bit(input logic [SlotBits-1:0] slot);
    logic [BUFFER_LINES-1:0] bits;
    bits       = '0;
    bits[slot] = 1'b1;
    return bits;
  endfunction

  logic [BUFFER_LINES-1:0] arrive_bit;
  logic [BUFFER_LINES-1:0] cand_bit;
  logic [BUFFER_LINES-1:0] succ_bit;
  logic [BUFFER_LINES-1:0] next_bit;
  logic [BUFFER_LINES-1:0] alloc_bit;

  assign arrive_bit = slot_bit(arrive_slot_i);
  assign cand_bit = slot_bit(cand_slot_q);
  assign succ_bit = slot_bit(succ_slot_i);
  assign next_bit = slot_bit(cur_link);
  assign alloc_bit = slot_bit(alloc_slot_i);

  assign take_mask = ({BUFFER_LINES{start_i || arrive_take_i}} & arrive_bit) |
      ({BUFFER_LINES{cand_take_i}} & cand_bit) | ({BUFFER_LINES{succ_take_i}} & succ_bit);
  assign join_mask = ({BUFFER_LINES{finish && cur_has_next && !succ_take_i}} & next_bit) |
      ({BUFFER_LINES{visit_ready && !link_new}} & alloc_bit);

  assign eligible_d = (eligible_q & ~take_mask) | join_mask;

  always_comb begin
    busy_d          = busy_q;
    drained_d       = drained_q;
    has_next_d      = has_next_q;
    first_arrived_d = first_arrived_q;
    id_busy_d       = id_busy_q;
    id_tail_d       = id_tail_q;
    link_d          = link_q;
    arrived_d       = arrived_q;
    pinned_d        = pinned_q;

    // Arrival
    if (arrive_i) begin
      arrived_d[arrive_slot_i][arrive_beat_i] = 1'b1;
      if (arrive_visit_o.offset[LineOffsetWidth-1:LaneBits] == first_beat_t'(arrive_beat_i)) begin
        first_arrived_d[arrive_slot_i] = 1'b1;
      end
    end

    // Visit done, pass the turn to the next visit of the ID
    if (release_o) begin
      busy_d[release_slot_o]    = 1'b0;
      drained_d[release_slot_o] = 1'b0;
    end
    if (finish) begin
      drained_d[cur_slot] = 1'b1;
      if (cur_alias_i) begin
        pinned_d[cur_source] = 1'b0;
      end
      if (!cur_has_next) begin
        id_busy_d[cur_id] = 1'b0;
      end
    end

    // New visit
    if (visit_ready) begin
      busy_d[alloc_slot_i]          = 1'b1;
      has_next_d[alloc_slot_i]      = 1'b0;
      first_arrived_d[alloc_slot_i] = 1'b0;
      arrived_d[alloc_slot_i]       = '0;
      pinned_d[alloc_slot_i]        = alloc_record_i.visit.hold;
      if (link_new) begin
        link_d[id_tail_q[visit_id]]     = alloc_slot_i;
        has_next_d[id_tail_q[visit_id]] = 1'b1;
      end
      id_busy_d[visit_id] = 1'b1;
      id_tail_d[visit_id] = alloc_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= '0;
      drained_q       <= '0;
      has_next_q      <= '0;
      eligible_q      <= '0;
      first_arrived_q <= '0;
      pinned_q        <= '0;
      id_busy_q       <= '0;
      for (int unsigned id = 0; id < Ids; id++) begin
        id_tail_q[id] <= '0;
      end
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        link_q[slot]    <= '0;
        arrived_q[slot] <= '0;
      end
    end else begin
      busy_q          <= busy_d;
      drained_q       <= drained_d;
      has_next_q      <= has_next_d;
      eligible_q      <= eligible_d;
      first_arrived_q <= first_arrived_d;
      pinned_q        <= pinned_d;
      id_busy_q       <= id_busy_d;
      id_tail_q       <= id_tail_d;
      link_q          <= link_d;
      arrived_q       <= arrived_d;
    end
  end

  // Records are read only for busy slots, so they need no reset
  always_ff @(posedge clk_i) begin
    if (visit_ready) begin
      records_q[alloc_slot_i] <= alloc_record_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_check;
  assign unused_check = ^{cur_valid_i, active_i, has_succ_i};

  `PDC_ASSERT(ArriveOnlyBusySlot, arrive_i |-> busy_q[arrive_slot_i])
  `PDC_ASSERT(ArriveNotFixed, arrive_i |-> !arrive_visit_o.fixed)
  `PDC_ASSERT(ArriveNotAlias, arrive_i |-> !arrive_visit_o.alias_visit)
  `PDC_ASSERT(ArriveOnce, arrive_i |-> !arrived_q[arrive_slot_i][arrive_beat_i])
  `PDC_ASSERT(DrainedNotEligible, (drained_q & eligible_q) == '0)
  `PDC_ASSERT(CandidateEligible, cand_valid_q |-> eligible_q[cand_slot_q] && busy_q[cand_slot_q])
  `PDC_ASSERT(EligibleBusy, (eligible_q & ~busy_q) == '0)
  `PDC_ASSERT(PinnedBusy, (pinned_q & ~busy_q) == '0)
  `PDC_ASSERT(CurrentBusy, cur_valid_i |-> busy_q[cur_slot] && !drained_q[cur_slot])
  `PDC_ASSERT(AliasSourcePinned, cur_valid_i && cur_alias_i |-> pinned_q[cur_source])
  `PDC_ASSERT(ProbeOwnSlot, active_i && !cur_alias_i |-> probe_slot_i == held_slot_i)
  `PDC_ASSERT(ProbeAliasSource, active_i && cur_alias_i |-> probe_slot_i == cur_source)
  `PDC_ASSERT(SuccessorKnown, active_i |-> has_succ_i == cur_has_next)
  `PDC_ASSERT(SuccessorTracked, active_i && has_succ_i |-> succ_slot_i == cur_link)
  `PDC_ASSERT(SequencerNotEligible, active_i |-> !eligible_q[cur_slot])
  `PDC_ASSERT(OneTake, $onehot0({cand_take_i, succ_take_i, arrive_take_i}))
  `PDC_COVER(CandidateTaken, cand_take_i && finish)

endmodule
