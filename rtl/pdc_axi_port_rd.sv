// =============================================================================
// pdc_axi_port_rd.sv : AXI read side, read buffer and statistics
// =============================================================================

module pdc_axi_port_rd
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic               stall_i,
    input logic               rt_i,
    input logic [SlotWidth:0] rt_max_lines_i,

    // AXI read address
    input  logic                 arvalid_i,
    output logic                 arready_o,
    input  logic [ ID_WIDTH-1:0] arid_i,
    input  logic [AddrWidth-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    input  logic [          2:0] arsize_i,
    input  logic [          1:0] arburst_i,

    // AXI read data
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output logic [ ID_WIDTH-1:0] rid_o,
    output logic [DataWidth-1:0] rdata_o,
    output logic [          1:0] rresp_o,
    output logic                 rlast_o,

    // Line requests to map_arb
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output rd_line_req_t rd_req_o,

    // Read return from the datapath
    input logic                    rbuf_wr_en_i,
    input logic [   SlotWidth-1:0] rbuf_wr_slot_i,
    input logic [BeatIdxWidth-1:0] rbuf_wr_beat_i,
    input logic [   DataWidth-1:0] rbuf_wr_data_i,

    // Statistics and errors
    input  logic        stats_clear_i,
    output port_stats_t stats_o,
    output logic        fixed_o
);

  `include "pdc_assert.svh"

  localparam int unsigned SlotBits = (BUFFER_LINES > 1) ? $clog2(BUFFER_LINES) : 1;
  localparam int unsigned BytesPerBeat = DataWidth / 8;
  localparam int unsigned LaneBits = $clog2(BytesPerBeat);
  localparam int unsigned BeatsPerLine = beats_per_line(DQ_WIDTH);
  localparam int unsigned BeatBits = $clog2(BeatsPerLine);
  localparam int unsigned BankDepth = BUFFER_LINES * BeatsPerLine / 2;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned Ids = 1 << ID_WIDTH;
  localparam int unsigned StampWidth = StatMaxWidth;
  localparam int unsigned UserWidth = ID_WIDTH + StampWidth;
  localparam int unsigned OutDepth = 2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [BeatBits-1:0] beat_t;

  function automatic logic [BankAddrWidth-1:0] bank_addr(input logic [SlotBits-1:0] slot,
                                                         input beat_t beat);
    return BankAddrWidth'((32'(slot) << (BeatBits - 1)) | (32'(beat) >> 1));
  endfunction

  // ===========================================================================
  // Burst split and slot choice
  // ===========================================================================

  logic                       split_ready;
  logic                       ar_push;
  logic                       visit_valid;
  logic                       visit_ready;
  logic [  LineAddrWidth-1:0] visit_line;
  logic [LineOffsetWidth-1:0] visit_offset;
  logic [                2:0] visit_size;
  logic [                7:0] visit_count;
  logic [LineOffsetWidth-1:0] visit_wrap;
  logic                       visit_fixed;
  logic                       visit_last;
  logic                       visit_hold;
  logic                       visit_revisit;
  logic [      UserWidth-1:0] visit_user;
  logic [       ID_WIDTH-1:0] visit_id;
  logic [     StampWidth-1:0] visit_stamp;
  logic [     StampWidth-1:0] now_q;

  assign arready_o = enable_i && !stall_i && split_ready;
  assign ar_push   = arvalid_i && arready_o;
  assign fixed_o   = ar_push && (arburst_i == 2'b00);

  pdc_axi_port_split #(
      .UserWidth(UserWidth),
      .WrapSplit(1'b0)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_ready_o  (split_ready),
      .burst_push_i   (ar_push),
      .burst_addr_i   (araddr_i),
      .burst_len_i    (arlen_i),
      .burst_size_i   (arsize_i),
      .burst_type_i   (arburst_i),
      .burst_user_i   ({arid_i, now_q}),
      .visit_valid_o  (visit_valid),
      .visit_ready_i  (visit_ready),
      .visit_line_o   (visit_line),
      .visit_offset_o (visit_offset),
      .visit_size_o   (visit_size),
      .visit_count_o  (visit_count),
      .visit_wrap_o   (visit_wrap),
      .visit_fixed_o  (visit_fixed),
      .visit_last_o   (visit_last),
      .visit_hold_o   (visit_hold),
      .visit_revisit_o(visit_revisit),
      .visit_user_o   (visit_user)
  );

  assign visit_id    = visit_user[StampWidth+:ID_WIDTH];
  assign visit_stamp = visit_user[StampWidth-1:0];

  logic                pick_valid;
  logic [SlotBits-1:0] pick_slot;
  logic                finish;
  logic [SlotBits-1:0] cur_slot;
  logic                slot_release;
  logic [SlotBits-1:0] release_slot;

  pdc_axi_port_slots #(
      .Slots(BUFFER_LINES)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pick_valid_o  (pick_valid),
      .pick_slot_o   (pick_slot),
      .take_i        (visit_ready),
      .release_i     (slot_release),
      .release_slot_i(release_slot)
  );

  // ===========================================================================
  // Line requests
  // ===========================================================================

  logic               rt_ok;
  logic               req_hold_q;
  logic               req_fire;
  logic [SlotWidth:0] rt_lines_q;
  logic               r_fire;
  logic               r_end;

  // A request already shown stays valid even if the real-time limit is
  // lowered meanwhile, to keep the handshake stable.
  assign rt_ok          = !rt_i || (rt_lines_q < rt_max_lines_i) || req_hold_q;
  assign rd_req_valid_o = visit_valid && pick_valid && !visit_fixed && !visit_revisit && rt_ok;
  assign rd_req_o.line  = visit_line;
  always_comb begin
    rd_req_o.slot               = '0;
    rd_req_o.slot[SlotBits-1:0] = pick_slot;
  end
  assign req_fire    = rd_req_valid_o && rd_req_ready_i;
  assign visit_ready = visit_valid && pick_valid && (visit_fixed || visit_revisit || req_fire);

  // A WRAP that returns to its first line reads that line once. The return
  // visit takes a slot for its record and its place in the ID order only,
  // and reads its beats from the slot of the first visit, which stays pinned
  // until the return visit has left on R.
  logic [SlotBits-1:0] hold_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_slot_q <= '0;
    end else if (visit_ready && visit_hold) begin
      hold_slot_q <= pick_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      rt_lines_q <= '0;
    end else begin
      req_hold_q <= rd_req_valid_o && !rd_req_ready_i;
      rt_lines_q <= rt_lines_q + (SlotWidth + 1)'(req_fire) - (SlotWidth + 1)'(r_fire && r_end);
    end
  end

  // ===========================================================================
  // Slot records and per-ID order
  // ===========================================================================

  // Every visit of one ID is linked to the next in AR order. Only the oldest
  // unfinished visit of an ID is eligible for the R channel.
  logic  [LineOffsetWidth-1:0] rec_offset_q    [BUFFER_LINES];
  logic  [                2:0] rec_size_q      [BUFFER_LINES];
  logic  [                7:0] rec_count_q     [BUFFER_LINES];
  logic  [LineOffsetWidth-1:0] rec_wrap_q      [BUFFER_LINES];
  logic  [       ID_WIDTH-1:0] rec_id_q        [BUFFER_LINES];
  logic  [     StampWidth-1:0] rec_stamp_q     [BUFFER_LINES];
  logic  [       SlotBits-1:0] link_q          [BUFFER_LINES];
  logic  [   BeatsPerLine-1:0] arrived_q       [BUFFER_LINES];
  logic  [   BeatsPerLine-1:0] arrived_d       [BUFFER_LINES];
  logic  [       SlotBits-1:0] link_d          [BUFFER_LINES];
  logic  [       SlotBits-1:0] rec_source_q    [BUFFER_LINES];
  logic  [   BUFFER_LINES-1:0] rec_last_q;
  logic  [   BUFFER_LINES-1:0] rec_fixed_q;
  logic  [   BUFFER_LINES-1:0] rec_hold_q;
  logic  [   BUFFER_LINES-1:0] rec_alias_q;
  logic  [   BUFFER_LINES-1:0] pinned_q;
  logic  [   BUFFER_LINES-1:0] pinned_d;
  logic  [   BUFFER_LINES-1:0] busy_q;
  logic  [   BUFFER_LINES-1:0] busy_d;
  logic  [   BUFFER_LINES-1:0] drained_q;
  logic  [   BUFFER_LINES-1:0] drained_d;
  logic  [   BUFFER_LINES-1:0] complete;
  logic  [   BUFFER_LINES-1:0] has_next_q;
  logic  [   BUFFER_LINES-1:0] has_next_d;
  logic  [   BUFFER_LINES-1:0] eligible_q;
  logic  [   BUFFER_LINES-1:0] eligible_d;
  logic  [   BUFFER_LINES-1:0] first_arrived_q;
  logic  [   BUFFER_LINES-1:0] first_arrived_d;
  logic  [            Ids-1:0] id_busy_q;
  logic  [            Ids-1:0] id_busy_d;
  logic  [       SlotBits-1:0] id_tail_q       [         Ids];
  logic  [       SlotBits-1:0] id_tail_d       [         Ids];

  // ===========================================================================
  // R sequencer
  // ===========================================================================

  // The sequencer walks the AXI beats of one visit at a time. When it is idle,
  // the first beat of an eligible visit starts that visit as it arrives, so
  // the beat can leave on R in the same clock. A waiting candidate yields to
  // it only when the R queue is empty, because otherwise R is busy anyway.
  logic                        f_active_q;
  logic  [       SlotBits-1:0] f_slot_q;
  logic  [LineOffsetWidth-1:0] f_offset_q;
  logic  [                7:0] f_count_q;
  logic  [                2:0] f_size_q;
  logic  [LineOffsetWidth-1:0] f_wrap_q;
  logic                        f_last_q;
  logic                        f_fixed_q;
  logic                        f_hold_q;
  logic                        f_alias_q;
  logic  [       SlotBits-1:0] f_source_q;
  logic  [       ID_WIDTH-1:0] f_id_q;
  logic  [     StampWidth-1:0] f_stamp_q;
  logic                        f_need_q;

  logic                        cand_valid_q;
  logic  [       SlotBits-1:0] cand_slot_q;
  logic  [       SlotBits-1:0] rr_ptr_q;

  logic  [ $clog2(OutDepth):0] out_count_q;

  // Current beat, from the sequencer or from the record of an arriving slot
  logic                        arrive_first;
  logic                        bypass_start;
  logic                        cur_valid;
  logic  [LineOffsetWidth-1:0] cur_offset;
  logic  [                7:0] cur_count;
  logic  [                2:0] cur_size;
  logic  [LineOffsetWidth-1:0] cur_wrap;
  logic                        cur_last;
  logic                        cur_fixed;
  logic                        cur_hold;
  logic                        cur_alias;
  logic  [       SlotBits-1:0] cur_source;
  logic  [       SlotBits-1:0] data_slot;
  logic  [       ID_WIDTH-1:0] cur_id;
  logic  [     StampWidth-1:0] cur_stamp;
  logic                        cur_need;
  beat_t                       cur_beat;
  beat_t                       wr_beat;
  logic  [       SlotBits-1:0] wr_slot;

  assign wr_beat = beat_t'(rbuf_wr_beat_i);
  assign wr_slot = rbuf_wr_slot_i[SlotBits-1:0];

  assign arrive_first = rbuf_wr_en_i && eligible_q[wr_slot] && !rec_fixed_q[wr_slot] &&
      (rec_offset_q[wr_slot][LineOffsetWidth-1:LaneBits] == wr_beat);
  assign bypass_start = !f_active_q && arrive_first && (!cand_valid_q || (out_count_q == '0));

  always_comb begin
    if (f_active_q) begin
      cur_valid  = 1'b1;
      cur_slot   = f_slot_q;
      cur_offset = f_offset_q;
      cur_count  = f_count_q;
      cur_size   = f_size_q;
      cur_wrap   = f_wrap_q;
      cur_last   = f_last_q;
      cur_fixed  = f_fixed_q;
      cur_hold   = f_hold_q;
      cur_alias  = f_alias_q;
      cur_source = f_source_q;
      cur_id     = f_id_q;
      cur_stamp  = f_stamp_q;
      cur_need   = f_need_q;
    end else begin
      cur_valid  = bypass_start;
      cur_slot   = wr_slot;
      cur_offset = rec_offset_q[wr_slot];
      cur_count  = rec_count_q[wr_slot];
      cur_size   = rec_size_q[wr_slot];
      cur_wrap   = rec_wrap_q[wr_slot];
      cur_last   = rec_last_q[wr_slot];
      cur_fixed  = 1'b0;
      cur_hold   = rec_hold_q[wr_slot];
      cur_alias  = 1'b0;
      cur_source = wr_slot;
      cur_id     = rec_id_q[wr_slot];
      cur_stamp  = rec_stamp_q[wr_slot];
      cur_need   = 1'b1;
    end
  end

  assign cur_beat  = cur_offset[LineOffsetWidth-1:LaneBits];
  assign data_slot = cur_alias ? cur_source : cur_slot;

  // Beat step
  logic                       fifo_room;
  logic                       bank_conflict;
  logic                       bypass_now;
  logic                       ram_read;
  logic                       emit;
  logic                       push;
  logic                       push_late;
  logic [LineOffsetWidth-1:0] next_offset;
  logic                       next_need;
  logic                       beat_end;

  assign fifo_room = 32'(out_count_q) < OutDepth;
  assign bank_conflict = rbuf_wr_en_i && (wr_beat[0] == cur_beat[0]);
  assign bypass_now    = cur_valid && cur_need && !cur_fixed && (out_count_q == '0) &&
      rbuf_wr_en_i && (wr_slot == data_slot) && (wr_beat == cur_beat);
  assign ram_read      = cur_valid && cur_need && !cur_fixed && arrived_q[data_slot][cur_beat] &&
      !bank_conflict && fifo_room;
  assign emit = ram_read || bypass_now || (cur_valid && fifo_room && (cur_fixed || !cur_need));
  assign push = emit && !(bypass_now && rready_i);
  assign push_late = push && !cur_fixed && !bypass_now;
  assign beat_end = cur_count == '0;
  assign finish = emit && beat_end;

  assign next_offset = (cur_offset & ~cur_wrap) |
      ((cur_offset + LineOffsetWidth'(7'd1 << cur_size)) & cur_wrap);
  assign next_need = next_offset[LineOffsetWidth-1:LaneBits] != cur_beat;

  // Next visit: a ready visit of any ID first, else the successor in order,
  // else a visit whose first beat arrives in the finishing clock. The first
  // two records are read through registered indices and the third through
  // the arrival slot, so the late finish only selects between them.
  typedef struct packed {
    logic [LineOffsetWidth-1:0] offset;
    logic [7:0]                 count;
    logic [2:0]                 size;
    logic [LineOffsetWidth-1:0] wrap;
    logic                       last;
    logic                       fixed;
    logic                       hold;
    logic                       alias_visit;
    logic [SlotBits-1:0]        source;
    logic [ID_WIDTH-1:0]        id;
    logic [StampWidth-1:0]      stamp;
  } record_t;

  function automatic record_t record_of(input logic [SlotBits-1:0] slot);
    record_t record;
    record.offset      = rec_offset_q[slot];
    record.count       = rec_count_q[slot];
    record.size        = rec_size_q[slot];
    record.wrap        = rec_wrap_q[slot];
    record.last        = rec_last_q[slot];
    record.fixed       = rec_fixed_q[slot];
    record.hold        = rec_hold_q[slot];
    record.alias_visit = rec_alias_q[slot];
    record.source      = rec_source_q[slot];
    record.id          = rec_id_q[slot];
    record.stamp       = rec_stamp_q[slot];
    return record;
  endfunction

  logic                   succ_arrive;
  logic                   succ_ready;
  logic                   succ_take;
  logic                   cand_take;
  logic                   arrive_take;
  logic                   f_load;
  logic    [SlotBits-1:0] load_slot;
  logic    [SlotBits-1:0] next_slot;
  logic    [SlotBits-1:0] succ_slot;
  logic                   link_new;
  logic                   f_has_succ_q;
  logic                   f_has_succ_d;
  logic    [SlotBits-1:0] f_succ_q;
  logic    [SlotBits-1:0] f_succ_d;
  record_t                cand_record;
  record_t                succ_record;
  record_t                arrive_record;
  record_t                load_record;

  // A successor whose first beat arrives in the finishing clock is taken in
  // that clock. Waiting for first_arrived_q would send it through the
  // candidate register and cost two clocks of idle R.
  assign succ_slot = link_q[cur_slot];
  assign succ_arrive = rbuf_wr_en_i && (wr_slot == f_succ_q) &&
      (rec_offset_q[f_succ_q][LineOffsetWidth-1:LaneBits] == wr_beat);
  assign succ_ready  = f_has_succ_q &&
      (first_arrived_q[f_succ_q] || rec_fixed_q[f_succ_q] || rec_alias_q[f_succ_q] || succ_arrive);
  assign cand_take = cand_valid_q && (finish || (!f_active_q && !bypass_start));
  assign succ_take = finish && f_active_q && !cand_valid_q && succ_ready;
  assign arrive_take = finish && f_active_q && !cand_valid_q && !succ_ready && arrive_first;
  assign f_load = cand_take || succ_take || arrive_take;
  assign load_slot = cand_take ? cand_slot_q : succ_take ? f_succ_q : wr_slot;
  assign next_slot = f_load ? load_slot : cur_slot;
  assign cand_record = record_of(cand_slot_q);
  assign succ_record = record_of(f_succ_q);
  assign arrive_record = record_of(wr_slot);
  assign load_record = cand_take ? cand_record : succ_take ? succ_record : arrive_record;

  // Successor of the visit the sequencer holds next clock
  always_comb begin
    f_has_succ_d = f_has_succ_q;
    f_succ_d     = f_succ_q;
    if (cand_take) begin
      f_has_succ_d = has_next_q[cand_slot_q];
      f_succ_d     = link_q[cand_slot_q];
    end else if (succ_take) begin
      f_has_succ_d = has_next_q[f_succ_q];
      f_succ_d     = link_q[f_succ_q];
    end else if (arrive_take || !f_active_q) begin
      f_has_succ_d = has_next_q[wr_slot];
      f_succ_d     = link_q[wr_slot];
    end
    if (link_new && (id_tail_q[visit_id] == next_slot)) begin
      f_has_succ_d = 1'b1;
      f_succ_d     = pick_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_has_succ_q <= 1'b0;
      f_succ_q     <= '0;
    end else begin
      f_has_succ_q <= f_has_succ_d;
      f_succ_q     <= f_succ_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_active_q <= 1'b0;
      f_slot_q   <= '0;
      f_offset_q <= '0;
      f_count_q  <= '0;
      f_size_q   <= '0;
      f_wrap_q   <= '0;
      f_last_q   <= 1'b0;
      f_fixed_q  <= 1'b0;
      f_hold_q   <= 1'b0;
      f_alias_q  <= 1'b0;
      f_source_q <= '0;
      f_id_q     <= '0;
      f_stamp_q  <= '0;
      f_need_q   <= 1'b0;
    end else if (f_load) begin
      f_active_q <= 1'b1;
      f_slot_q   <= load_slot;
      f_offset_q <= load_record.offset;
      f_count_q  <= load_record.count;
      f_size_q   <= load_record.size;
      f_wrap_q   <= load_record.wrap;
      f_last_q   <= load_record.last;
      f_fixed_q  <= load_record.fixed;
      f_hold_q   <= load_record.hold;
      f_alias_q  <= load_record.alias_visit;
      f_source_q <= load_record.source;
      f_id_q     <= load_record.id;
      f_stamp_q  <= load_record.stamp;
      f_need_q   <= 1'b1;
    end else if (finish) begin
      f_active_q <= 1'b0;
    end else if (emit) begin
      f_active_q <= 1'b1;
      f_slot_q   <= cur_slot;
      f_offset_q <= next_offset;
      f_count_q  <= cur_count - 8'd1;
      f_size_q   <= cur_size;
      f_wrap_q   <= cur_wrap;
      f_last_q   <= cur_last;
      f_fixed_q  <= cur_fixed;
      f_hold_q   <= cur_hold;
      f_alias_q  <= cur_alias;
      f_source_q <= cur_source;
      f_id_q     <= cur_id;
      f_stamp_q  <= cur_stamp;
      f_need_q   <= next_need;
    end else if (bypass_start) begin
      f_active_q <= 1'b1;
      f_slot_q   <= cur_slot;
      f_offset_q <= cur_offset;
      f_count_q  <= cur_count;
      f_size_q   <= cur_size;
      f_wrap_q   <= cur_wrap;
      f_last_q   <= cur_last;
      f_fixed_q  <= cur_fixed;
      f_hold_q   <= cur_hold;
      f_alias_q  <= cur_alias;
      f_source_q <= cur_source;
      f_id_q     <= cur_id;
      f_stamp_q  <= cur_stamp;
      f_need_q   <= 1'b1;
    end
  end

  // Round-robin choice among eligible visits whose first beat is in. The
  // candidate is held until the sequencer takes it, so the late take signal
  // only steers the final register mux.
  logic [BUFFER_LINES-1:0] ready_mask;
  logic [BUFFER_LINES-1:0] upper_mask;
  logic                    upper_found;
  logic [    SlotBits-1:0] upper_slot;
  logic                    any_found;
  logic [    SlotBits-1:0] any_slot;
  logic                    cand_valid_d;
  logic [    SlotBits-1:0] cand_slot_d;

  always_comb begin
    ready_mask = eligible_q & (first_arrived_q | rec_fixed_q | rec_alias_q);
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

  always_comb begin
    if (cand_valid_q && !cand_take) begin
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
      if (cand_take) begin
        rr_ptr_q <= cand_slot_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record and order update
  // ===========================================================================

  logic tail_finish;

  assign tail_finish = finish && !has_next_q[cur_slot] && (cur_id == visit_id);
  assign link_new    = visit_ready && id_busy_q[visit_id] && !tail_finish;

  // A short or narrow read may leave the R channel before the rest of its
  // line has arrived. The slot is freed only once both have happened, one
  // slot per clock.
  always_comb begin
    for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
      complete[slot] = busy_q[slot] && drained_q[slot] && !pinned_q[slot] &&
          ((&arrived_q[slot]) || rec_fixed_q[slot] || rec_alias_q[slot]);
    end
  end

  pdc_axi_port_lowest #(
      .Width(BUFFER_LINES)
  ) u_release (
      .mask_i (complete),
      .found_o(slot_release),
      .index_o(release_slot)
  );

  always_comb begin
    busy_d          = busy_q;
    drained_d       = drained_q;
    has_next_d      = has_next_q;
    eligible_d      = eligible_q;
    first_arrived_d = first_arrived_q;
    id_busy_d       = id_busy_q;
    id_tail_d       = id_tail_q;
    link_d          = link_q;
    arrived_d       = arrived_q;
    pinned_d        = pinned_q;

    // Arrival
    if (rbuf_wr_en_i) begin
      arrived_d[wr_slot][wr_beat] = 1'b1;
      if (rec_offset_q[wr_slot][LineOffsetWidth-1:LaneBits] == wr_beat) begin
        first_arrived_d[wr_slot] = 1'b1;
      end
    end

    // Sequencer takes a visit
    if (bypass_start) begin
      eligible_d[wr_slot] = 1'b0;
    end
    if (f_load) begin
      eligible_d[load_slot] = 1'b0;
    end

    // Visit done, pass the turn to the next visit of the ID
    if (slot_release) begin
      busy_d[release_slot]    = 1'b0;
      drained_d[release_slot] = 1'b0;
    end
    if (finish) begin
      drained_d[cur_slot] = 1'b1;
      if (cur_alias) begin
        pinned_d[cur_source] = 1'b0;
      end
      if (has_next_q[cur_slot]) begin
        if (!succ_take) begin
          eligible_d[succ_slot] = 1'b1;
        end
      end else begin
        id_busy_d[cur_id] = 1'b0;
      end
    end

    // New visit
    if (visit_ready) begin
      busy_d[pick_slot]          = 1'b1;
      has_next_d[pick_slot]      = 1'b0;
      first_arrived_d[pick_slot] = 1'b0;
      arrived_d[pick_slot]       = '0;
      pinned_d[pick_slot]        = visit_hold;
      if (link_new) begin
        link_d[id_tail_q[visit_id]]     = pick_slot;
        has_next_d[id_tail_q[visit_id]] = 1'b1;
      end else begin
        eligible_d[pick_slot] = 1'b1;
      end
      id_busy_d[visit_id] = 1'b1;
      id_tail_d[visit_id] = pick_slot;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_last_q  <= '0;
      rec_fixed_q <= '0;
      rec_hold_q  <= '0;
      rec_alias_q <= '0;
    end else if (visit_ready) begin
      rec_last_q[pick_slot]  <= visit_last;
      rec_fixed_q[pick_slot] <= visit_fixed;
      rec_hold_q[pick_slot]  <= visit_hold;
      rec_alias_q[pick_slot] <= visit_revisit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (visit_ready) begin
      rec_offset_q[pick_slot] <= visit_offset;
      rec_size_q[pick_slot]   <= visit_size;
      rec_count_q[pick_slot]  <= visit_count;
      rec_wrap_q[pick_slot]   <= visit_wrap;
      rec_id_q[pick_slot]     <= visit_id;
      rec_stamp_q[pick_slot]  <= visit_stamp;
      rec_source_q[pick_slot] <= hold_slot_q;
    end
  end

  // ===========================================================================
  // Read buffer, two banks by beat parity
  // ===========================================================================

  logic [DataWidth-1:0] bank_rdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = rbuf_wr_en_i && (wr_beat[0] == (bank == 1));
    assign read  = ram_read && (cur_beat[0] == (bank == 1));

    pdc_ram_1p #(
        .Depth(BankDepth),
        .Width(DataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (write ? bank_addr(wr_slot, wr_beat) : bank_addr(data_slot, cur_beat)),
        .wdata_i(rbuf_wr_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // R output queue
  // ===========================================================================

  // An entry read from the RAM, or reusing the previous memory beat for a
  // narrow transfer, gets its data one clock after the push (late write).
  logic [  ID_WIDTH-1:0] out_id_q     [OutDepth];
  logic [StampWidth-1:0] out_stamp_q  [OutDepth];
  logic [ DataWidth-1:0] out_data_q   [OutDepth];
  logic [  OutDepth-1:0] out_last_q;
  logic [  OutDepth-1:0] out_err_q;
  logic [  OutDepth-1:0] out_end_q;
  logic                  out_head_q;
  logic                  out_tail_q;
  logic                  late_valid_q;
  logic                  late_index_q;
  logic                  late_ram_q;
  logic                  late_bank_q;
  logic [ DataWidth-1:0] last_data_q;
  logic [ DataWidth-1:0] late_data;
  logic                  pop;
  logic                  entry_last;
  logic                  entry_end;

  assign late_data  = late_ram_q ? bank_rdata[late_bank_q] : last_data_q;
  assign pop        = (out_count_q != '0) && rready_i;
  assign entry_last = cur_last && beat_end;
  assign entry_end  = beat_end && !cur_fixed && !cur_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q  <= '0;
      out_head_q   <= 1'b0;
      out_tail_q   <= 1'b0;
      out_last_q   <= '0;
      out_err_q    <= '0;
      out_end_q    <= '0;
      late_valid_q <= 1'b0;
      late_index_q <= 1'b0;
      late_ram_q   <= 1'b0;
      late_bank_q  <= 1'b0;
    end else begin
      out_count_q  <= out_count_q + ($clog2(OutDepth) + 1)'(push) - ($clog2(OutDepth) + 1)'(pop);
      late_valid_q <= push_late;
      if (push) begin
        out_tail_q             <= !out_tail_q;
        out_last_q[out_tail_q] <= entry_last;
        out_err_q[out_tail_q]  <= cur_fixed;
        out_end_q[out_tail_q]  <= entry_end;
        late_index_q           <= out_tail_q;
        late_ram_q             <= ram_read;
        late_bank_q            <= cur_beat[0];
      end
      if (pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      out_id_q[out_tail_q]    <= cur_id;
      out_stamp_q[out_tail_q] <= cur_stamp;
      if (cur_fixed) begin
        out_data_q[out_tail_q] <= '0;
      end else if (bypass_now) begin
        out_data_q[out_tail_q] <= rbuf_wr_data_i;
      end
    end
    if (late_valid_q) begin
      out_data_q[late_index_q] <= late_data;
      last_data_q              <= late_data;
    end else if (bypass_now) begin
      last_data_q <= rbuf_wr_data_i;
    end
  end

  // R channel, bypassed from the arriving beat when the queue is empty
  logic [StampWidth-1:0] r_stamp;

  always_comb begin
    if (out_count_q == '0) begin
      rvalid_o = bypass_now;
      rid_o    = cur_id;
      rdata_o  = rbuf_wr_data_i;
      rresp_o  = RespOkay;
      rlast_o  = entry_last;
      r_end    = entry_end;
      r_stamp  = cur_stamp;
    end else begin
      rvalid_o = 1'b1;
      rid_o = out_id_q[out_head_q];
      rdata_o = (late_valid_q && (late_index_q == out_head_q)) ? late_data : out_data_q[out_head_q];
      rresp_o = out_err_q[out_head_q] ? RespSlvErr : RespOkay;
      rlast_o = out_last_q[out_head_q];
      r_end = out_end_q[out_head_q];
      r_stamp = out_stamp_q[out_head_q];
    end
  end

  assign r_fire = rvalid_o && rready_i;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  pdc_axi_port_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rvalid_i     (rvalid_o),
      .rready_i     (rready_i),
      .rlast_i      (rlast_o),
      .stamp_i      (r_stamp),
      .stats_clear_i(stats_clear_i),
      .now_o        (now_q),
      .stats_o      (stats_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_beat;
  assign unused_beat = ^{rbuf_wr_beat_i, rbuf_wr_slot_i};

  `PDC_ASSERT(ArriveInRange, rbuf_wr_en_i |-> 32'(rbuf_wr_slot_i) < BUFFER_LINES)
  `PDC_ASSERT(ArriveOnlyBusySlot, rbuf_wr_en_i |-> busy_q[wr_slot])
  `PDC_ASSERT(ArriveNotFixed, rbuf_wr_en_i |-> !rec_fixed_q[wr_slot])
  `PDC_ASSERT(ArriveInLine, rbuf_wr_en_i |-> 32'(rbuf_wr_beat_i) < BeatsPerLine)
  `PDC_ASSERT(ArriveOnce, rbuf_wr_en_i |-> !arrived_q[wr_slot][wr_beat])
  `PDC_ASSERT(SequencerSlotBusy, f_active_q |-> busy_q[f_slot_q] && !drained_q[f_slot_q])
  `PDC_ASSERT(DrainedNotEligible, (drained_q & eligible_q) == '0)
  `PDC_ASSERT(CandidateEligible, cand_valid_q |-> eligible_q[cand_slot_q] && busy_q[cand_slot_q])
  `PDC_ASSERT(EligibleBusy, (eligible_q & ~busy_q) == '0)
  `PDC_ASSERT(SuccessorKnown, f_active_q |-> f_has_succ_q == has_next_q[f_slot_q])
  `PDC_ASSERT(SuccessorTracked, f_active_q && f_has_succ_q |-> f_succ_q == link_q[f_slot_q])
  `PDC_ASSERT(SequencerNotEligible, f_active_q |-> !eligible_q[f_slot_q])
  `PDC_ASSERT(OutCountInRange, 32'(out_count_q) <= OutDepth)
  `PDC_ASSERT(RtLinesInRange, 32'(rt_lines_q) <= BUFFER_LINES + OutDepth)
  `PDC_ASSERT(RtLimitHeld, req_fire && rt_i && !req_hold_q |-> rt_lines_q < rt_max_lines_i)
  `PDC_ASSERT(LateEntryQueued, late_valid_q |-> out_count_q != '0)
  `PDC_ASSERT_KNOWN(RvalidKnown, rvalid_o)
  `PDC_ASSERT_KNOWN(RdReqValidKnown, rd_req_valid_o)
  `PDC_ASSERT(ArriveNotAlias, rbuf_wr_en_i |-> !rec_alias_q[wr_slot])
  `PDC_ASSERT(PinnedBusy, (pinned_q & ~busy_q) == '0)
  `PDC_ASSERT(AliasSourcePinned, cur_valid && cur_alias |-> pinned_q[cur_source])

  // The first beat of an eligible visit is never left in the buffer while
  // the sequencer has no other visit to serve.
  `PDC_ASSERT(ArrivalStartsVisit,
              arrive_first && !cand_valid_q && (!f_active_q || finish) |-> bypass_start || f_load)
  `PDC_COVER(BypassStart, bypass_start && rready_i)
  `PDC_COVER(AliasVisit, finish && cur_alias)
  `PDC_COVER(BypassMidVisit, f_active_q && bypass_now)
  `PDC_COVER(ReuseBeat, emit && !cur_need && !cur_fixed)
  `PDC_COVER(BankConflict, cur_valid && cur_need && arrived_q[cur_slot][cur_beat] && bank_conflict)
  `PDC_COVER(SuccessorTaken, succ_take)
  `PDC_COVER(SuccessorTakenOnArrival, succ_take && succ_arrive && !first_arrived_q[f_succ_q])
  `PDC_COVER(ArrivalTakenAtFinish, arrive_take)
  `PDC_COVER(StartBehindQueue, bypass_start && !bypass_now)
  `PDC_COVER(StartAheadOfCandidate, bypass_start && cand_valid_q)

endmodule
