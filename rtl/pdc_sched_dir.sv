// =============================================================================
// pdc_sched_dir.sv : read and write mode control
// =============================================================================

module pdc_sched_dir
  import pdc_pkg::*;
  import pdc_sched_pkg::*;
#(
    parameter int unsigned WRITE_BURST_LIMIT = 16,
    parameter int unsigned TURN_CLOCKS       = 64,
    parameter int unsigned LINE_BURSTS       = 1
) (
    input logic   clk_i,
    input logic   rst_ni,
    // Shared structs, of which direction control reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t   cfg_i,
    input issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [QueueCountWidth-1:0] rq_count_i,
    input logic [QueueCountWidth-1:0] wq_count_i,
    input logic                       rt_eligible_i,
    input logic                       rt_cas_i,
    input logic                       rd_expired_i,
    input logic                       rd_free_i,
    input logic                       wr_hold_i,
    input logic                       wr_free_i,
    input logic                       wr_expired_i,

    output logic write_mode_o
);

  `include "pdc_assert.svh"

  localparam int unsigned CountWidth = $clog2(TURN_CLOCKS + 1);
  localparam int unsigned LineShift = $clog2(LINE_BURSTS);
  localparam int unsigned RtCountWidth = SlotWidth + 1 + LineShift;

  // ===========================================================================
  // Registered inputs
  // ===========================================================================

  // While one direction has an expired entry, every free entry of the other
  // claims turns as an expired entry does, because the expired side would
  // otherwise keep its mode for as long as the other side's limit.
  logic rt_eligible_q;
  logic read_claim_q;
  logic wr_hold_q;
  logic wr_expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_eligible_q <= 1'b0;
      read_claim_q  <= 1'b0;
      wr_hold_q     <= 1'b0;
      wr_expired_q  <= 1'b0;
    end else begin
      rt_eligible_q <= rt_eligible_i;
      read_claim_q  <= rd_expired_i || (wr_expired_i && rd_free_i);
      wr_hold_q     <= wr_hold_i || (rd_expired_i && wr_free_i);
      wr_expired_q  <= wr_expired_i;
    end
  end

  // ===========================================================================
  // Turn counters
  // ===========================================================================

  logic                  write_mode_q;
  logic                  write_mode_d;
  logic [CountWidth-1:0] turn_cas_q;
  logic [CountWidth-1:0] turn_clocks_q;
  logic                  mode_cas;
  logic                  turn_done;

  assign mode_cas = issue_i.cas_valid && !issue_i.cas_merge_read &&
      (issue_i.cas_write_queue == write_mode_q);
  assign turn_done = (turn_cas_q >= CountWidth'(WRITE_BURST_LIMIT)) ||
      (turn_clocks_q >= CountWidth'(TURN_CLOCKS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_cas_q    <= '0;
      turn_clocks_q <= '0;
    end else if (write_mode_d != write_mode_q) begin
      turn_cas_q    <= '0;
      turn_clocks_q <= '0;
    end else begin
      if (mode_cas && !turn_done) turn_cas_q <= turn_cas_q + 1'b1;
      if (turn_clocks_q < CountWidth'(TURN_CLOCKS)) turn_clocks_q <= turn_clocks_q + 1'b1;
    end
  end

  // ===========================================================================
  // Write turns against a real-time stream
  // ===========================================================================

  // An eligible real-time read ends write mode, so a port that keeps its
  // lines in flight without a gap would hold every write back. Once
  // cfg.rt_max_lines real-time lines have had their CAS since the last such
  // turn, expired writes or a queue at the high watermark take one write turn
  // that the real-time read does not end. The count is in bursts, because a
  // line is several bursts on a narrow channel.
  logic [RtCountWidth-1:0] rt_cas_count_q;
  logic [RtCountWidth-1:0] rt_cas_limit;
  logic                    rt_turn_q;
  logic                    rt_turn_due;

  always_comb begin
    rt_cas_limit                           = '0;
    rt_cas_limit[RtCountWidth-1:LineShift] = cfg_i.rt_max_lines;
  end

  assign rt_turn_due = (rt_cas_count_q >= rt_cas_limit) &&
      (wr_expired_q || (wq_count_i >= cfg_i.wq_high));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_cas_count_q <= '0;
      rt_turn_q      <= 1'b0;
    end else begin
      if (!write_mode_q && write_mode_d && rt_turn_due) begin
        rt_cas_count_q <= '0;
      end else if (rt_cas_i && (rt_cas_count_q < rt_cas_limit)) begin
        rt_cas_count_q <= rt_cas_count_q + 1'b1;
      end
      rt_turn_q <= write_mode_d && (rt_turn_q || (!write_mode_q && rt_turn_due));
    end
  end

  // ===========================================================================
  // Mode
  // ===========================================================================

  logic read_waiting;
  logic write_waiting;
  logic leave_write;
  logic enter_write;

  assign read_waiting = (rq_count_i != '0);
  assign write_waiting = (wq_count_i != '0);

  // An expired read keeps read mode for its own turn, so a write that holds
  // write mode cannot starve it, and the two directions take turns.
  assign leave_write = (rt_eligible_q && (!rt_turn_q || turn_done)) || !write_waiting ||
      (read_claim_q && turn_done) || (!wr_hold_q && read_waiting && (wq_count_i <= cfg_i.wq_low));

  assign enter_write = (!rt_eligible_q || rt_turn_due) && write_waiting &&
      !(read_claim_q && !turn_done) &&
      (wr_hold_q || (wq_count_i >= cfg_i.wq_high) || !read_waiting);

  assign write_mode_d = write_mode_q ? !leave_write : enter_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q <= 1'b0;
    end else begin
      write_mode_q <= write_mode_d;
    end
  end

  assign write_mode_o = write_mode_q;

  `PDC_ASSERT(TurnBounded, turn_cas_q <= CountWidth'(WRITE_BURST_LIMIT))

  // Spacing of turns against real-time reads
`ifdef PDC_ASSERT_ON
  logic [RtCountWidth-1:0] rt_since_turn_q;
  logic                    rt_turn_start;

  assign rt_turn_start = !write_mode_q && write_mode_d && rt_eligible_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_since_turn_q <= '0;
    end else if (rt_turn_start) begin
      rt_since_turn_q <= '0;
    end else if (rt_cas_i && (rt_since_turn_q != '1)) begin
      rt_since_turn_q <= rt_since_turn_q + 1'b1;
    end
  end
`endif

  `PDC_ASSERT(RtTurnSpacing, rt_turn_start |-> (rt_since_turn_q >= rt_cas_limit))
  `PDC_ASSERT(RtTurnDue, rt_turn_start |-> (wr_expired_q || (wq_count_i >= cfg_i.wq_high)))
  `PDC_COVER(WriteTurnAgainstRt, rt_turn_start)

  // Reasons for entering write mode
  `PDC_COVER(
      WriteModeByWatermark,
      !write_mode_q && write_mode_d && !wr_hold_q && read_waiting && (wq_count_i >= cfg_i.wq_high))
  `PDC_COVER(WriteModeByUrgency, !write_mode_q && write_mode_d && wr_hold_q && !wr_expired_q)
  `PDC_COVER(WriteModeByExpiry, !write_mode_q && write_mode_d && wr_expired_q)

endmodule
