// =============================================================================
// pdc_axi_port_rd.sv : AXI read side, line requests and read buffer
// =============================================================================

module pdc_axi_port_rd
  import pdc_pkg::*;
  import pdc_axi_port_pkg::*;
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

    // Read return, in the clock the beat is on the DFI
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
  localparam int unsigned LaneBits = $clog2(DataWidth / 8);
  localparam int unsigned BeatsPerLine = beats_per_line(DQ_WIDTH);
  localparam int unsigned BeatBits = $clog2(BeatsPerLine);
  localparam int unsigned UserWidth = ID_WIDTH + StampWidth;

  // ===========================================================================
  // Burst split and slot choice
  // ===========================================================================

  logic                    visit_valid;
  logic                    visit_ready;
  visit_t                  visit;
  logic                    visit_hold;
  logic                    visit_revisit;
  logic   [ UserWidth-1:0] visit_user;
  logic   [StampWidth-1:0] now;

  pdc_axi_port_split #(
      .UserWidth(UserWidth),
      .WrapSplit(1'b0)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (enable_i && !stall_i),
      .burst_valid_i  (arvalid_i),
      .burst_ready_o  (arready_o),
      .burst_fixed_o  (fixed_o),
      .burst_addr_i   (araddr_i),
      .burst_len_i    (arlen_i),
      .burst_size_i   (arsize_i),
      .burst_type_i   (arburst_i),
      .burst_user_i   ({arid_i, now}),
      .visit_valid_o  (visit_valid),
      .visit_ready_i  (visit_ready),
      .visit_o        (visit),
      .visit_hold_o   (visit_hold),
      .visit_revisit_o(visit_revisit),
      .visit_user_o   (visit_user)
  );

  logic                pick_valid;
  logic [SlotBits-1:0] pick_slot;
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
  logic               line_done;

  // A request already shown stays valid even if the real-time limit is
  // lowered meanwhile, to keep the handshake stable.
  assign rt_ok          = !rt_i || (rt_lines_q < rt_max_lines_i) || req_hold_q;
  assign rd_req_valid_o = visit_valid && pick_valid && !visit.fixed && !visit_revisit && rt_ok;
  assign rd_req_o.line  = visit.line;
  always_comb begin
    rd_req_o.slot               = '0;
    rd_req_o.slot[SlotBits-1:0] = pick_slot;
  end
  assign req_fire    = rd_req_valid_o && rd_req_ready_i;
  assign visit_ready = visit_valid && pick_valid && (visit.fixed || visit_revisit || req_fire);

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
      rt_lines_q <= rt_lines_q + (SlotWidth + 1)'(req_fire) - (SlotWidth + 1)'(line_done);
    end
  end

  rd_record_t visit_record;

  always_comb begin
    visit_record                      = '0;
    visit_record.visit.offset         = visit.offset;
    visit_record.visit.count          = visit.count;
    visit_record.visit.size           = visit.size;
    visit_record.visit.wrap           = visit.wrap;
    visit_record.visit.last           = visit.last;
    visit_record.visit.fixed          = visit.fixed;
    visit_record.visit.hold           = visit_hold;
    visit_record.visit.alias_visit    = visit_revisit;
    visit_record.source[SlotBits-1:0] = hold_slot_q;
    visit_record.id                   = IdWidthMax'(visit_user[StampWidth+:ID_WIDTH]);
    visit_record.stamp                = visit_user[StampWidth-1:0];
  end

  // ===========================================================================
  // Record table and beat sequencer
  // ===========================================================================

  logic                       arrive;
  logic      [  SlotBits-1:0] arrive_slot;
  logic      [  BeatBits-1:0] arrive_beat;
  logic                       arrive_eligible;
  rd_visit_t                  arrive_visit;
  logic                       arrive_has_next;
  logic      [  SlotBits-1:0] arrive_link;
  logic                       cand_valid;
  logic      [  SlotBits-1:0] cand_slot;
  rd_visit_t                  cand_visit;
  logic                       cand_has_next;
  logic      [  SlotBits-1:0] cand_link;
  logic      [  SlotBits-1:0] cand_source;
  logic      [  SlotBits-1:0] succ_slot;
  rd_visit_t                  succ_visit;
  logic                       succ_started;
  logic                       succ_has_next;
  logic      [  SlotBits-1:0] succ_link;
  logic      [  SlotBits-1:0] succ_source;
  logic      [  SlotBits-1:0] probe_slot;
  logic      [  BeatBits-1:0] probe_beat;
  logic                       probe_arrived;
  logic                       link_pending;
  logic                       tail_is_last;
  logic      [  SlotBits-1:0] link_tail;
  logic                       start;
  logic                       cand_take;
  logic                       succ_take;
  logic                       arrive_take;
  logic                       finish;
  logic                       cur_valid;
  logic                       active;
  logic                       has_succ;
  logic      [  SlotBits-1:0] held_slot;
  logic                       cur_alias;
  logic      [  ID_WIDTH-1:0] cur_id;
  logic      [StampWidth-1:0] cur_stamp;

  assign arrive      = rbuf_wr_en_i;
  assign arrive_slot = rbuf_wr_slot_i[SlotBits-1:0];
  assign arrive_beat = rbuf_wr_beat_i[BeatBits-1:0];

  pdc_axi_port_rd_table #(
      .ID_WIDTH    (ID_WIDTH),
      .BUFFER_LINES(BUFFER_LINES),
      .BeatsPerLine(BeatsPerLine),
      .LaneBits    (LaneBits)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (visit_ready),
      .alloc_slot_i     (pick_slot),
      .alloc_record_i   (visit_record),
      .link_pending_o   (link_pending),
      .tail_is_last_o   (tail_is_last),
      .link_tail_o      (link_tail),
      .arrive_i         (arrive),
      .arrive_slot_i    (arrive_slot),
      .arrive_beat_i    (arrive_beat),
      .arrive_eligible_o(arrive_eligible),
      .arrive_visit_o   (arrive_visit),
      .arrive_has_next_o(arrive_has_next),
      .arrive_link_o    (arrive_link),
      .cand_valid_o     (cand_valid),
      .cand_slot_o      (cand_slot),
      .cand_visit_o     (cand_visit),
      .cand_has_next_o  (cand_has_next),
      .cand_link_o      (cand_link),
      .cand_source_o    (cand_source),
      .succ_slot_i      (succ_slot),
      .succ_visit_o     (succ_visit),
      .succ_started_o   (succ_started),
      .succ_has_next_o  (succ_has_next),
      .succ_link_o      (succ_link),
      .succ_source_o    (succ_source),
      .probe_slot_i     (probe_slot),
      .probe_beat_i     (probe_beat),
      .probe_arrived_o  (probe_arrived),
      .start_i          (start),
      .cand_take_i      (cand_take),
      .succ_take_i      (succ_take),
      .arrive_take_i    (arrive_take),
      .finish_i         (finish),
      .held_slot_i      (held_slot),
      .cur_valid_i      (cur_valid),
      .active_i         (active),
      .has_succ_i       (has_succ),
      .cur_alias_i      (cur_alias),
      .cur_id_o         (cur_id),
      .cur_stamp_o      (cur_stamp),
      .release_o        (slot_release),
      .release_slot_o   (release_slot)
  );

  logic emit;
  logic bypass;
  logic ram_read;
  logic beat_fixed;
  logic beat_last;
  logic beat_end;
  logic out_empty;
  logic out_room;

  pdc_axi_port_rd_seq #(
      .BUFFER_LINES(BUFFER_LINES),
      .BeatsPerLine(BeatsPerLine),
      .LaneBits    (LaneBits)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .arrive_i         (arrive),
      .arrive_slot_i    (arrive_slot),
      .arrive_beat_i    (arrive_beat),
      .arrive_eligible_i(arrive_eligible),
      .arrive_visit_i   (arrive_visit),
      .arrive_has_next_i(arrive_has_next),
      .arrive_link_i    (arrive_link),
      .cand_valid_i     (cand_valid),
      .cand_slot_i      (cand_slot),
      .cand_visit_i     (cand_visit),
      .cand_has_next_i  (cand_has_next),
      .cand_link_i      (cand_link),
      .cand_source_i    (cand_source),
      .succ_slot_o      (succ_slot),
      .succ_visit_i     (succ_visit),
      .succ_started_i   (succ_started),
      .succ_has_next_i  (succ_has_next),
      .succ_link_i      (succ_link),
      .succ_source_i    (succ_source),
      .probe_slot_o     (probe_slot),
      .probe_beat_o     (probe_beat),
      .probe_arrived_i  (probe_arrived),
      .link_pending_i   (link_pending),
      .tail_is_last_i   (tail_is_last),
      .link_tail_i      (link_tail),
      .alloc_slot_i     (pick_slot),
      .start_o          (start),
      .cand_take_o      (cand_take),
      .succ_take_o      (succ_take),
      .arrive_take_o    (arrive_take),
      .finish_o         (finish),
      .cur_valid_o      (cur_valid),
      .active_o         (active),
      .has_succ_o       (has_succ),
      .held_slot_o      (held_slot),
      .cur_alias_o      (cur_alias),
      .out_empty_i      (out_empty),
      .out_room_i       (out_room),
      .emit_o           (emit),
      .bypass_o         (bypass),
      .ram_read_o       (ram_read),
      .beat_fixed_o     (beat_fixed),
      .beat_last_o      (beat_last),
      .beat_end_o       (beat_end)
  );

  // ===========================================================================
  // Read buffer and R output
  // ===========================================================================

  logic [ DataWidth-1:0] ram_data;
  logic [StampWidth-1:0] r_stamp;

  pdc_axi_port_buffer #(
      .Slots       (BUFFER_LINES),
      .BeatsPerLine(BeatsPerLine),
      .Width       (DataWidth)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (arrive),
      .wr_slot_i(arrive_slot),
      .wr_beat_i(arrive_beat),
      .wr_data_i(rbuf_wr_data_i),
      .rd_en_i  (ram_read),
      .rd_slot_i(probe_slot),
      .rd_beat_i(probe_beat),
      .rd_data_o(ram_data)
  );

  pdc_axi_port_rd_out #(
      .ID_WIDTH (ID_WIDTH),
      .DataWidth(DataWidth)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .emit_i       (emit),
      .bypass_i     (bypass),
      .ram_read_i   (ram_read),
      .fixed_i      (beat_fixed),
      .last_i       (beat_last),
      .end_i        (beat_end),
      .id_i         (cur_id),
      .stamp_i      (cur_stamp),
      .empty_o      (out_empty),
      .room_o       (out_room),
      .arrive_data_i(rbuf_wr_data_i),
      .ram_data_i   (ram_data),
      .rvalid_o     (rvalid_o),
      .rready_i     (rready_i),
      .rid_o        (rid_o),
      .rdata_o      (rdata_o),
      .rresp_o      (rresp_o),
      .rlast_o      (rlast_o),
      .line_done_o  (line_done),
      .stamp_o      (r_stamp)
  );

  pdc_axi_port_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rvalid_i     (rvalid_o),
      .rready_i     (rready_i),
      .rlast_i      (rlast_o),
      .stamp_i      (r_stamp),
      .stats_clear_i(stats_clear_i),
      .now_o        (now),
      .stats_o      (stats_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_return;
  assign unused_return = ^{rbuf_wr_beat_i, rbuf_wr_slot_i};

  // A line counts until its end leaves R, after its slot may have been freed
  `PDC_ASSERT(ArriveInRange, rbuf_wr_en_i |-> 32'(rbuf_wr_slot_i) < BUFFER_LINES)
  `PDC_ASSERT(ArriveInLine, rbuf_wr_en_i |-> 32'(rbuf_wr_beat_i) < BeatsPerLine)
  `PDC_ASSERT(RtLinesInRange, 32'(rt_lines_q) <= BUFFER_LINES + 3)
  `PDC_ASSERT(RtLimitHeld, req_fire && rt_i && !req_hold_q |-> rt_lines_q < rt_max_lines_i)
  `PDC_ASSERT_KNOWN(RdReqValidKnown, rd_req_valid_o)

endmodule
