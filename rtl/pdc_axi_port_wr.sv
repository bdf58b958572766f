// =============================================================================
// pdc_axi_port_wr.sv : AXI write side and write buffer
// =============================================================================

module pdc_axi_port_wr
  import pdc_pkg::*;
  import pdc_axi_port_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH,
    localparam int unsigned StrbWidth    = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic stall_i,

    // AXI write address
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [ ID_WIDTH-1:0] awid_i,
    input  logic [AddrWidth-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,

    // AXI write data
    input  logic                 wvalid_i,
    output logic                 wready_o,
    input  logic [DataWidth-1:0] wdata_i,
    input  logic [StrbWidth-1:0] wstrb_i,
    input  logic                 wlast_i,

    // AXI write response
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [ID_WIDTH-1:0] bid_o,
    output logic [         1:0] bresp_o,

    // Line requests to map_arb
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output wr_line_req_t wr_req_o,

    // Write buffer read by the datapath
    input  logic                    wbuf_rd_en_i,
    input  logic [   SlotWidth-1:0] wbuf_rd_slot_i,
    input  logic [BeatIdxWidth-1:0] wbuf_rd_beat_i,
    output logic [   DataWidth-1:0] wbuf_rd_data_o,
    output logic [   StrbWidth-1:0] wbuf_rd_strb_o,
    input  logic                    wbuf_done_i,
    input  logic [   SlotWidth-1:0] wbuf_done_slot_i,

    output logic fixed_o
);

  `include "pdc_assert.svh"

  localparam int unsigned SlotBits = (BUFFER_LINES > 1) ? $clog2(BUFFER_LINES) : 1;
  localparam int unsigned LaneBits = $clog2(StrbWidth);
  localparam int unsigned BeatsPerLine = beats_per_line(DQ_WIDTH);
  localparam int unsigned BeatBits = $clog2(BeatsPerLine);
  localparam int unsigned BurstsPerLine = bursts_per_line(DQ_WIDTH);
  localparam int unsigned Responses = BUFFER_LINES;
  localparam int unsigned RespWidth = $clog2(Responses);
  localparam int unsigned DoneWidth = (BurstsPerLine > 1) ? $clog2(BurstsPerLine) : 1;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [BeatBits-1:0] beat_t;

  function automatic logic [RespWidth-1:0] resp_next(input logic [RespWidth-1:0] index);
    return (32'(index) == Responses - 1) ? '0 : index + 1'b1;
  endfunction

  // ===========================================================================
  // Response table, one entry per AW in AW order
  // ===========================================================================

  logic [ ID_WIDTH-1:0] resp_id_q        [Responses];
  logic [Responses-1:0] resp_err_q;
  logic [Responses-1:0] resp_done_q;
  logic [RespWidth-1:0] resp_head_q;
  logic [RespWidth-1:0] resp_tail_q;
  logic [  RespWidth:0] resp_count_q;
  logic                 aw_push;
  logic                 b_fire;
  logic                 fixed_done;
  logic [RespWidth-1:0] fixed_done_index;
  logic                 line_done;
  logic [RespWidth-1:0] line_done_index;

  assign aw_push  = awvalid_i && awready_o;

  assign bvalid_o = (resp_count_q != '0) && resp_done_q[resp_head_q];
  assign bid_o    = resp_id_q[resp_head_q];
  assign bresp_o  = resp_err_q[resp_head_q] ? RespSlvErr : RespOkay;
  assign b_fire   = bvalid_o && bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_err_q   <= '0;
      resp_done_q  <= '0;
      resp_head_q  <= '0;
      resp_tail_q  <= '0;
      resp_count_q <= '0;
    end else begin
      resp_count_q <= resp_count_q + (RespWidth + 1)'(aw_push) - (RespWidth + 1)'(b_fire);
      if (aw_push) begin
        resp_err_q[resp_tail_q]  <= (awburst_i == 2'b00);
        resp_done_q[resp_tail_q] <= 1'b0;
        resp_tail_q              <= resp_next(resp_tail_q);
      end
      if (fixed_done) begin
        resp_done_q[fixed_done_index] <= 1'b1;
      end
      if (line_done) begin
        resp_done_q[line_done_index] <= 1'b1;
      end
      if (b_fire) begin
        resp_head_q <= resp_next(resp_head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_push) begin
      resp_id_q[resp_tail_q] <= awid_i;
    end
  end

  // ===========================================================================
  // Burst split and slot choice
  // ===========================================================================

  logic                   visit_valid;
  logic                   visit_ready;
  visit_t                 visit;
  logic                   visit_hold;
  logic                   visit_revisit;
  logic   [RespWidth-1:0] visit_resp;

  pdc_axi_port_split #(
      .UserWidth(RespWidth),
      .WrapSplit(1'b1)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (enable_i && !stall_i && (32'(resp_count_q) < Responses)),
      .burst_valid_i  (awvalid_i),
      .burst_ready_o  (awready_o),
      .burst_fixed_o  (fixed_o),
      .burst_addr_i   (awaddr_i),
      .burst_len_i    (awlen_i),
      .burst_size_i   (awsize_i),
      .burst_type_i   (awburst_i),
      .burst_user_i   (resp_tail_q),
      .visit_valid_o  (visit_valid),
      .visit_ready_i  (visit_ready),
      .visit_o        (visit),
      .visit_hold_o   (visit_hold),
      .visit_revisit_o(visit_revisit),
      .visit_user_o   (visit_resp)
  );

  logic                pick_valid;
  logic [SlotBits-1:0] pick_slot;
  logic                slot_take;
  logic                slot_release;

  logic [SlotBits-1:0] done_slot;

  assign slot_take = visit_ready && !visit.fixed && !visit_revisit;
  assign done_slot = wbuf_done_slot_i[SlotBits-1:0];

  pdc_axi_port_slots #(
      .Slots(BUFFER_LINES)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pick_valid_o  (pick_valid),
      .pick_slot_o   (pick_slot),
      .take_i        (slot_take),
      .release_i     (slot_release),
      .release_slot_i(done_slot)
  );

  // ===========================================================================
  // W sequencer
  // ===========================================================================

  logic                        v_active_q;
  logic  [       SlotBits-1:0] v_slot_q;
  logic  [  LineAddrWidth-1:0] v_line_q;
  logic  [LineOffsetWidth-1:0] v_offset_q;
  logic  [                7:0] v_count_q;
  logic  [                2:0] v_size_q;
  logic                        v_fixed_q;
  logic                        v_last_q;
  logic                        v_hold_q;
  logic  [       SlotBits-1:0] hold_slot_q;
  logic                        v_revisit_q;
  logic                        v_first_q;
  logic  [      RespWidth-1:0] v_resp_q;

  logic                        wq_full;
  logic                        wq_room;
  logic                        w_fire;
  logic                        v_finish;
  logic  [  LineOffsetWidth:0] step_offset;
  logic                        beat_close;
  beat_t                       v_beat;
  logic  [      StrbWidth-1:0] window;
  logic  [      StrbWidth-1:0] lane_strb;
  logic  [      DataWidth-1:0] asm_q;
  logic  [      DataWidth-1:0] asm_d;

  assign wready_o = enable_i && v_active_q && (v_fixed_q || wq_room);
  assign w_fire = wvalid_i && wready_o;
  assign v_finish = w_fire && (v_count_q == '0);
  assign visit_ready = visit_valid && (visit.fixed || visit_revisit || pick_valid) &&
      (!v_active_q || v_finish);

  assign v_beat = v_offset_q[LineOffsetWidth-1:LaneBits];
  assign step_offset = {1'b0, v_offset_q} + (7'd1 << v_size_q);
  assign beat_close  = (v_count_q == '0) ||
      (step_offset[LineOffsetWidth:LaneBits] != (LineOffsetWidth + 1 - LaneBits)'(v_beat));

  // Byte lanes of this transfer, then the narrow beat is merged into the
  // memory beat being assembled
  always_comb begin
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      window[lane] = (lane >= 32'(v_offset_q[LaneBits-1:0])) &&
          (lane < 32'(v_offset_q[LaneBits-1:0]) + (32'd1 << v_size_q));
    end
    lane_strb = wstrb_i & window;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      asm_d[lane*8+:8] = window[lane] ? wdata_i[lane*8+:8] : asm_q[lane*8+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      asm_q <= asm_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_active_q  <= 1'b0;
      v_slot_q    <= '0;
      v_line_q    <= '0;
      v_offset_q  <= '0;
      v_count_q   <= '0;
      v_size_q    <= '0;
      v_fixed_q   <= 1'b0;
      v_last_q    <= 1'b0;
      v_hold_q    <= 1'b0;
      v_revisit_q <= 1'b0;
      v_first_q   <= 1'b0;
      v_resp_q    <= '0;
    end else if (visit_ready) begin
      v_active_q  <= 1'b1;
      v_slot_q    <= visit_revisit ? hold_slot_q : pick_slot;
      v_line_q    <= visit.line;
      v_offset_q  <= visit.offset;
      v_count_q   <= visit.count;
      v_size_q    <= visit.size;
      v_fixed_q   <= visit.fixed;
      v_last_q    <= visit.last;
      v_hold_q    <= visit_hold;
      v_revisit_q <= visit_revisit;
      v_first_q   <= 1'b1;
      v_resp_q    <= visit_resp;
    end else if (v_finish) begin
      v_active_q <= 1'b0;
    end else if (w_fire) begin
      v_offset_q <= step_offset[LineOffsetWidth-1:0];
      v_count_q  <= v_count_q - 8'd1;
      if (beat_close) begin
        v_first_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Held first line of a WRAP that returns to it
  // ===========================================================================

  // The first line keeps its slot and sends no request until the last visit
  // completes it. When the burst started inside a memory beat, that beat is
  // written by both visits, so the last one merges the bytes of the first
  // (held in hold_data_q) because the buffer RAM has no byte enables.
  logic [ LaneBits-1:0] hold_lane_q;
  logic [DataWidth-1:0] hold_data_q;
  logic                 shared_beat;
  logic [DataWidth-1:0] beat_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_slot_q <= '0;
      hold_lane_q <= '0;
    end else if (visit_ready && visit_hold) begin
      hold_slot_q <= pick_slot;
      hold_lane_q <= visit.offset[LaneBits-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire && beat_close && v_hold_q && v_first_q) begin
      hold_data_q <= asm_d;
    end
  end

  assign shared_beat = v_revisit_q && (v_count_q == '0) && (hold_lane_q != '0);

  always_comb begin
    beat_data = asm_d;
    if (shared_beat) begin
      for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
        if (lane >= 32'(hold_lane_q)) begin
          beat_data[lane*8+:8] = hold_data_q[lane*8+:8];
        end
      end
    end
  end

  assign fixed_done       = v_finish && v_fixed_q;
  assign fixed_done_index = v_resp_q;

  // ===========================================================================
  // Strobes, one flop per byte of every slot
  // ===========================================================================

  // Each entry ORs in its own strobes, so no read of the addressed entry
  // sits in front of the write.
  logic [StrbWidth-1:0] strb_q     [BUFFER_LINES][BeatsPerLine];
  logic                 strb_write;

  assign strb_write = w_fire && !v_fixed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
          strb_q[slot][beat] <= '0;
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
          if (slot_take && (pick_slot == SlotBits'(slot))) begin
            strb_q[slot][beat] <= '0;
          end
          if (strb_write && (v_slot_q == SlotBits'(slot)) && (v_beat == beat_t'(beat))) begin
            strb_q[slot][beat] <= strb_q[slot][beat] | lane_strb;
          end
        end
      end
    end
  end

  // A line request reads one full flag per beat rather than every strobe of
  // its slot. The flag is written when the beat closes, from the strobes of
  // the beat in this visit and, for a beat shared by the two visits of a WRAP
  // that returns to its first line, those of the first visit.
  logic                    beat_open_q;
  logic [   StrbWidth-1:0] beat_strb_q;
  logic [   StrbWidth-1:0] hold_strb_q;
  logic [   StrbWidth-1:0] beat_strb;
  logic                    beat_full;
  logic [BeatsPerLine-1:0] full_q      [BUFFER_LINES];

  assign beat_strb = (beat_open_q ? beat_strb_q : '0) | lane_strb;
  assign beat_full = &(beat_strb | (shared_beat ? hold_strb_q : '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q <= 1'b0;
      beat_strb_q <= '0;
      hold_strb_q <= '0;
    end else if (w_fire) begin
      beat_open_q <= !beat_close;
      beat_strb_q <= beat_strb;
      if (beat_close && v_hold_q && v_first_q) begin
        hold_strb_q <= beat_strb;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        full_q[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
          if (slot_take && (pick_slot == SlotBits'(slot))) begin
            full_q[slot][beat] <= 1'b0;
          end
          if (strb_write && beat_close && (v_slot_q == SlotBits'(slot)) &&
              (v_beat == beat_t'(beat))) begin
            full_q[slot][beat] <= beat_full;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Buffer write queue
  // ===========================================================================

  localparam int unsigned WqWidth = DataWidth + SlotBits + BeatBits + 1 + LineAddrWidth +
      RespWidth + 2;

  logic                      wq_push;
  logic                      wq_pop;
  logic                      wq_empty;
  logic  [              1:0] wq_count;
  logic  [      WqWidth-1:0] wq_head;
  logic  [    DataWidth-1:0] head_data;
  logic  [     SlotBits-1:0] head_slot;
  beat_t                     head_beat;
  logic                      head_end;
  logic  [LineAddrWidth-1:0] head_line;
  logic  [    RespWidth-1:0] head_resp;
  logic                      head_last;
  logic                      head_hold;
  logic                      head_conflict;

  assign wq_room = wq_count < 2'd2;
  assign wq_push = w_fire && !v_fixed_q && beat_close;

  pdc_fifo #(
      .Width(WqWidth),
      .Depth(2)
  ) u_wq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wq_push),
      .data_i({
        beat_data, v_slot_q, v_beat, v_count_q == '0, v_line_q, v_resp_q, v_last_q, v_hold_q
      }),
      .pop_i(wq_pop),
      .data_o(wq_head),
      .empty_o(wq_empty),
      .full_o(wq_full),
      .count_o(wq_count)
  );

  assign {head_data, head_slot, head_beat, head_end, head_line, head_resp, head_last, head_hold} =
      wq_head;

  // The datapath read wins the bank, so the queued write waits a clock.
  assign head_conflict = wbuf_rd_en_i && (wbuf_rd_beat_i[0] == head_beat[0]);
  assign wq_pop = !wq_empty && !head_conflict;

  // ===========================================================================
  // Filled lines waiting for map_arb
  // ===========================================================================

  localparam int unsigned ReqWidth = LineAddrWidth + SlotBits + RespWidth + 1;

  logic                              req_empty;
  logic                              req_full;
  logic [$clog2(BUFFER_LINES+1)-1:0] req_count;
  logic                              req_fire;
  logic [              ReqWidth-1:0] req_head;
  logic [         LineAddrWidth-1:0] req_line;
  logic [              SlotBits-1:0] req_slot;
  logic [             RespWidth-1:0] req_resp;
  logic                              req_last;

  pdc_fifo #(
      .Width(ReqWidth),
      .Depth(BUFFER_LINES)
  ) u_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wq_pop && head_end && !head_hold),
      .data_i ({head_line, head_slot, head_resp, head_last}),
      .pop_i  (req_fire),
      .data_o (req_head),
      .empty_o(req_empty),
      .full_o (req_full),
      .count_o(req_count)
  );

  assign {req_line, req_slot, req_resp, req_last} = req_head;

  always_comb begin
    wr_req_o.line               = req_line;
    wr_req_o.slot               = '0;
    wr_req_o.slot[SlotBits-1:0] = req_slot;
    wr_req_o.partial            = '0;
    for (int unsigned burst = 0; burst < BurstsPerLine; burst++) begin
      wr_req_o.partial[burst] = !(full_q[req_slot][2*burst+1] && full_q[req_slot][2*burst]);
    end
  end

  assign wr_req_valid_o  = !req_empty;
  assign req_fire        = wr_req_valid_o && wr_req_ready_i;
  assign line_done       = req_fire && req_last;
  assign line_done_index = req_resp;

  // ===========================================================================
  // Write buffer, two banks by beat parity
  // ===========================================================================

  logic  [StrbWidth-1:0] rd_strb_q;
  beat_t                 rd_beat;
  logic  [ SlotBits-1:0] fetch_slot;

  assign fetch_slot = wbuf_rd_slot_i[SlotBits-1:0];
  assign rd_beat    = beat_t'(wbuf_rd_beat_i);

  pdc_axi_port_buffer #(
      .Slots       (BUFFER_LINES),
      .BeatsPerLine(BeatsPerLine),
      .Width       (DataWidth)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wq_pop),
      .wr_slot_i(head_slot),
      .wr_beat_i(head_beat),
      .wr_data_i(head_data),
      .rd_en_i  (wbuf_rd_en_i),
      .rd_slot_i(fetch_slot),
      .rd_beat_i(rd_beat),
      .rd_data_o(wbuf_rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_strb_q <= '0;
    end else if (wbuf_rd_en_i) begin
      rd_strb_q <= strb_q[fetch_slot][rd_beat];
    end
  end

  assign wbuf_rd_strb_o = rd_strb_q;

  // ===========================================================================
  // Slot release after every burst of the line is fetched
  // ===========================================================================

  logic [   DoneWidth-1:0] done_count_q[BUFFER_LINES];
  logic [BUFFER_LINES-1:0] queued_q;

  assign slot_release = wbuf_done_i && (32'(done_count_q[done_slot]) == BurstsPerLine - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      for (int unsigned slot = 0; slot < BUFFER_LINES; slot++) begin
        done_count_q[slot] <= '0;
      end
    end else begin
      if (req_fire) begin
        queued_q[req_slot] <= 1'b1;
      end
      if (wbuf_done_i) begin
        if (slot_release) begin
          done_count_q[done_slot] <= '0;
          queued_q[done_slot]     <= 1'b0;
        end else begin
          done_count_q[done_slot] <= done_count_q[done_slot] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  logic [BeatsPerLine-1:0] req_strobes_full;

  always_comb begin
    for (int unsigned beat = 0; beat < BeatsPerLine; beat++) begin
      req_strobes_full[beat] = &strb_q[req_slot][beat];
    end
  end
`endif

  logic [8:0] visit_end_byte;
  logic       unused_visit;

  assign visit_end_byte = 9'(visit.offset) + (9'(visit.count) << visit.size);
  assign unused_visit = ^{visit.wrap, wq_full, req_full, req_count, wlast_i, queued_q,
                          wbuf_rd_beat_i, wbuf_rd_slot_i, wbuf_done_slot_i, visit_end_byte};

  `PDC_ASSERT(WlastMatchesBurst, w_fire |-> wlast_i == (v_count_q == '0 && v_last_q))
  `PDC_ASSERT(WqNoOverflow, wq_push |-> wq_room)
  `PDC_ASSERT(FetchSlotInRange, wbuf_rd_en_i |-> 32'(wbuf_rd_slot_i) < BUFFER_LINES)
  `PDC_ASSERT(DoneSlotInRange, wbuf_done_i |-> 32'(wbuf_done_slot_i) < BUFFER_LINES)
  `PDC_ASSERT(FetchOnlyQueued, wbuf_rd_en_i |-> queued_q[fetch_slot])
  `PDC_ASSERT(FetchInLine, wbuf_rd_en_i |-> 32'(wbuf_rd_beat_i) < BeatsPerLine)
  `PDC_ASSERT(DoneOnlyQueued, wbuf_done_i |-> queued_q[done_slot])
  `PDC_ASSERT(ReqSlotNotQueued, wr_req_valid_o |-> !queued_q[req_slot])
  `PDC_ASSERT(RespCountInRange, 32'(resp_count_q) <= Responses)
  `PDC_ASSERT(DoneOnlyOutstanding, line_done |-> !resp_done_q[line_done_index])
  `PDC_ASSERT(TwoDoneDistinct, line_done && fixed_done |-> line_done_index != fixed_done_index)
  `PDC_ASSERT(VisitNoWrap, visit_valid && !visit.fixed |-> visit_end_byte < 9'(LineBytes))
  `PDC_COVER(PartialLine, req_fire && (wr_req_o.partial != '0))
  `PDC_ASSERT(FullMatchesStrobes, wr_req_valid_o |-> full_q[req_slot] == req_strobes_full)
  `PDC_COVER(NarrowAssembly, w_fire && !beat_close)
  `PDC_COVER(WriteWaitsForFetch, !wq_empty && head_conflict)
  `PDC_ASSERT(HoldNotLast, visit_valid && visit_hold |-> !visit.last)
  `PDC_ASSERT(RevisitLast, visit_valid && visit_revisit |-> visit.last)
  `PDC_ASSERT(RevisitSameLine, w_fire && v_revisit_q |-> !queued_q[v_slot_q])
  `PDC_COVER(FixedWrite, fixed_done)
  `PDC_COVER(RevisitWrite, v_finish && v_revisit_q)
  `PDC_COVER(SharedBeatMerge, wq_push && shared_beat)

endmodule
