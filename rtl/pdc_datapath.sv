// =============================================================================
// pdc_datapath.sv : write fetch and merge, DBI, read return
// =============================================================================

module pdc_datapath
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH    = 64,
    parameter  int unsigned PORTS       = 4,
    parameter  int unsigned MERGE_SLOTS = 4,
    localparam int unsigned DataWidth   = 4 * DQ_WIDTH,
    localparam int unsigned MaskWidth   = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Write data from pdc_dfi's delay line
    input  logic                 wr_fetch_i,
    input  tag_t                 wr_fetch_tag_i,
    input  logic                 wr_fetch_beat_i,
    output logic [DataWidth-1:0] wr_data_o,
    output logic [MaskWidth-1:0] wr_mask_o,

    // Captured read data from pdc_dfi
    input logic                 rd_valid_i,
    input tag_t                 rd_tag_i,
    input logic                 rd_beat_i,
    input logic [DataWidth-1:0] rd_data_i,
    input logic [MaskWidth-1:0] rd_dbi_i,

    // Port write buffers
    output logic [       PORTS-1:0]                wbuf_rd_en_o,
    output logic [   SlotWidth-1:0]                wbuf_rd_slot_o,
    output logic [BeatIdxWidth-1:0]                wbuf_rd_beat_o,
    input  logic [       PORTS-1:0][DataWidth-1:0] wbuf_rd_data_i,
    input  logic [       PORTS-1:0][MaskWidth-1:0] wbuf_rd_strb_i,
    output logic [       PORTS-1:0]                wbuf_done_o,
    output logic [   SlotWidth-1:0]                wbuf_done_slot_o,

    // Port read buffers
    output logic [       PORTS-1:0] rbuf_wr_en_o,
    output logic [   SlotWidth-1:0] rbuf_wr_slot_o,
    output logic [BeatIdxWidth-1:0] rbuf_wr_beat_o,
    output logic [   DataWidth-1:0] rbuf_wr_data_o,

    // Merge slot state to the scheduler
    output logic                     merge_filled_o,
    output logic [MergeIdxWidth-1:0] merge_filled_slot_o,
    output logic                     merge_free_o,
    output logic [MergeIdxWidth-1:0] merge_free_slot_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BeatsPerBurst = 2;

  `PDC_ASSERT_STATIC(DqWidthLegal, DQ_WIDTH == 64 || DQ_WIDTH == 32 || DQ_WIDTH == 16)
  `PDC_ASSERT_STATIC(PortsLegal, PORTS >= 1 && PORTS <= PortsMax)
  `PDC_ASSERT_STATIC(MergeSlotsLegal, MERGE_SLOTS >= 1 && MERGE_SLOTS <= MergeSlotsMax)

  typedef logic [DataWidth-1:0] beat_t;
  typedef logic [MaskWidth-1:0] mask_t;

  // Lanes with more than four zero bits
  function automatic mask_t dbi_flags(beat_t data);
    mask_t flags;
    for (int unsigned lane = 0; lane < MaskWidth; lane++) begin
      flags[lane] = $countones(data[lane*8+:8]) < 4;
    end
    return flags;
  endfunction

  function automatic beat_t invert_lanes(beat_t data, mask_t flags);
    beat_t result;
    for (int unsigned lane = 0; lane < MaskWidth; lane++) begin
      result[lane*8+:8] = data[lane*8+:8] ^ {8{flags[lane]}};
    end
    return result;
  endfunction

  // ===========================================================================
  // Merge slots
  // ===========================================================================

  beat_t [MERGE_SLOTS-1:0][BeatsPerBurst-1:0] merge_data_q;

  // ===========================================================================
  // Write fetch
  // ===========================================================================

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      wbuf_rd_en_o[port] = wr_fetch_i && wr_fetch_tag_i.port == PortWidth'(port);
    end
  end

  assign wbuf_rd_slot_o = wr_fetch_tag_i.slot;
  assign wbuf_rd_beat_o = {wr_fetch_tag_i.burst, wr_fetch_beat_i};

  logic fetch_last;

  assign fetch_last = wr_fetch_i && wr_fetch_beat_i;

  logic              fetch_valid_q;
  logic  [PORTS-1:0] fetch_port_q;
  logic              fetch_merge_q;
  beat_t             merge_old;
  beat_t             merge_old_q;

  // The old bytes are read from the merge slot in the fetch clock, which
  // keeps the slot select off the merge and DBI path of the next clock. The
  // select is AND-OR so that a build with fewer slots than the tag can name
  // never indexes past the array.
  always_comb begin
    merge_old = '0;
    for (int unsigned slot = 0; slot < MERGE_SLOTS; slot++) begin
      if (wr_fetch_tag_i.merge_slot == MergeIdxWidth'(slot)) begin
        merge_old |= merge_data_q[slot][wr_fetch_beat_i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_port_q  <= '0;
      fetch_merge_q <= 1'b0;
    end else begin
      fetch_valid_q <= wr_fetch_i;
      if (wr_fetch_i) begin
        fetch_port_q  <= wbuf_rd_en_o;
        fetch_merge_q <= wr_fetch_tag_i.merge;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fetch_i && wr_fetch_tag_i.merge) begin
      merge_old_q <= merge_old;
    end
  end

  // Slot releases follow the fetch of beat 1 by one clock, after the port
  // RAM has already been read.
  logic [        PORTS-1:0] done_q;
  logic [    SlotWidth-1:0] done_slot_q;
  logic                     merge_free_q;
  logic [MergeIdxWidth-1:0] merge_free_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q            <= '0;
      done_slot_q       <= '0;
      merge_free_q      <= 1'b0;
      merge_free_slot_q <= '0;
    end else begin
      done_q       <= fetch_last ? wbuf_rd_en_o : '0;
      merge_free_q <= fetch_last && wr_fetch_tag_i.merge;
      if (fetch_last) begin
        done_slot_q       <= wr_fetch_tag_i.slot;
        merge_free_slot_q <= wr_fetch_tag_i.merge_slot;
      end
    end
  end

  assign wbuf_done_o       = done_q;
  assign wbuf_done_slot_o  = done_slot_q;
  assign merge_free_o      = merge_free_q;
  assign merge_free_slot_o = merge_free_slot_q;

  // ===========================================================================
  // Write merge, mask and DBI
  // ===========================================================================

  beat_t port_data;
  mask_t port_strb;
  beat_t merged_data;
  beat_t wr_data_d;
  mask_t wr_mask_d;
  mask_t wr_invert;

  // The port select is one-hot, from the fetch enables
  always_comb begin
    port_data = '0;
    port_strb = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (fetch_port_q[port]) begin
        port_data |= wbuf_rd_data_i[port];
        port_strb |= wbuf_rd_strb_i[port];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < MaskWidth; lane++) begin
      merged_data[lane*8+:8] = (port_strb[lane] || !fetch_merge_q) ?
          port_data[lane*8+:8] : merge_old_q[lane*8+:8];
    end
  end

  assign wr_invert = cfg_i.wr_dbi_en ? dbi_flags(merged_data) : '0;

  always_comb begin
    wr_data_d = invert_lanes(merged_data, wr_invert);
    wr_mask_d = wr_invert;
    if (cfg_i.dm_en && !fetch_merge_q) begin
      wr_mask_d = ~port_strb;
    end
  end

  logic [DataWidth-1:0] wr_data_q;
  logic [MaskWidth-1:0] wr_mask_q;

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      wr_data_q <= wr_data_d;
      wr_mask_q <= wr_mask_d;
    end
  end

  assign wr_data_o = wr_data_q;
  assign wr_mask_o = wr_mask_q;

  // ===========================================================================
  // Read DBI decode
  // ===========================================================================

  // With read DBI on, the decoded beat is registered and routed one clock
  // later. Without it the capture register of pdc_dfi is routed directly.
  logic                 dbi_valid_q;
  tag_t                 dbi_tag_q;
  logic                 dbi_beat_q;
  logic [DataWidth-1:0] dbi_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbi_valid_q <= 1'b0;
      dbi_tag_q   <= '0;
      dbi_beat_q  <= 1'b0;
    end else begin
      dbi_valid_q <= rd_valid_i && cfg_i.rd_dbi_en;
      if (rd_valid_i && cfg_i.rd_dbi_en) begin
        dbi_tag_q  <= rd_tag_i;
        dbi_beat_q <= rd_beat_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i && cfg_i.rd_dbi_en) begin
      dbi_data_q <= invert_lanes(rd_data_i, rd_dbi_i);
    end
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  logic  ret_valid;
  tag_t  ret_tag;
  logic  ret_beat;
  beat_t ret_data;

  always_comb begin
    if (cfg_i.rd_dbi_en) begin
      ret_valid = dbi_valid_q;
      ret_beat  = dbi_beat_q;
      ret_data  = dbi_data_q;
    end else begin
      ret_valid = rd_valid_i;
      ret_beat  = rd_beat_i;
      ret_data  = rd_data_i;
    end
  end

  // The tag is chosen by the registered valid rather than the mode bit, to
  // keep the mode bit's fanout off the slot lookups in the ports. The valid
  // is never set with read DBI off, and with it on the tag is used only
  // while the valid is set.
  assign ret_tag = dbi_valid_q ? dbi_tag_q : rd_tag_i;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      rbuf_wr_en_o[port] = ret_valid && !ret_tag.merge && ret_tag.port == PortWidth'(port);
    end
  end

  assign rbuf_wr_slot_o = ret_tag.slot;
  assign rbuf_wr_beat_o = {ret_tag.burst, ret_beat};
  assign rbuf_wr_data_o = ret_data;

  // Merge READ data lands in the slot
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < MERGE_SLOTS; slot++) begin
      if (ret_valid && ret_tag.merge && ret_tag.merge_slot == MergeIdxWidth'(slot)) begin
        merge_data_q[slot][ret_beat] <= ret_data;
      end
    end
  end

  logic                     merge_filled_q;
  logic [MergeIdxWidth-1:0] merge_filled_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_filled_q      <= 1'b0;
      merge_filled_slot_q <= '0;
    end else begin
      merge_filled_q <= ret_valid && ret_tag.merge && ret_beat;
      if (ret_valid && ret_tag.merge && ret_beat) begin
        merge_filled_slot_q <= ret_tag.merge_slot;
      end
    end
  end

  assign merge_filled_o      = merge_filled_q;
  assign merge_filled_slot_o = merge_filled_slot_q;

  // The unit reads only the data-mode bits of the configuration
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  logic fetch_first;
  logic rd_expect_beat1_q;

  assign fetch_first = wr_fetch_i && !wr_fetch_beat_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_expect_beat1_q <= 1'b0;
    end else if (rd_valid_i) begin
      rd_expect_beat1_q <= !rd_beat_i;
    end
  end
`endif

  `PDC_ASSERT_KNOWN(FetchKnown, wr_fetch_i)
  `PDC_ASSERT_KNOWN(ReadValidKnown, rd_valid_i)
  `PDC_ASSERT(FetchPortPresent, wr_fetch_i |-> 32'(wr_fetch_tag_i.port) < PORTS)
  `PDC_ASSERT(FetchMergeSlotPresent,
              wr_fetch_i && wr_fetch_tag_i.merge |-> 32'(wr_fetch_tag_i.merge_slot) < MERGE_SLOTS)
  `PDC_ASSERT(FetchBeatPair, fetch_first |=> fetch_last && $stable(wr_fetch_tag_i))
  `PDC_ASSERT(FetchBeat1AfterBeat0, fetch_last |-> $past(fetch_first))
  `PDC_ASSERT(ReadPortPresent, rd_valid_i && !rd_tag_i.merge |-> 32'(rd_tag_i.port) < PORTS)
  `PDC_ASSERT(ReadMergeSlotPresent,
              rd_valid_i && rd_tag_i.merge |-> 32'(rd_tag_i.merge_slot) < MERGE_SLOTS)
  `PDC_ASSERT(ReadBeatOrder, rd_valid_i |-> rd_beat_i == rd_expect_beat1_q)
  `PDC_ASSERT(ModesExclusive, !(cfg_i.dm_en && cfg_i.wr_dbi_en))
  `PDC_ASSERT(PartialNeedsMaskOrMerge,
              fetch_valid_q && !cfg_i.dm_en && !fetch_merge_q |-> &port_strb)
  `PDC_ASSERT(ReadDbiChangeIdle, $changed(cfg_i.rd_dbi_en)
                                 |-> !rd_valid_i && !dbi_valid_q && !rd_expect_beat1_q)

  `PDC_COVER(CoverMergedWrite, fetch_valid_q && fetch_merge_q && !(&port_strb))
  `PDC_COVER(CoverWriteDbi, fetch_valid_q && |wr_invert)
  `PDC_COVER(CoverReadDbi, rd_valid_i && cfg_i.rd_dbi_en && |rd_dbi_i)
  `PDC_COVER(CoverMergeFill, merge_filled_o)
  `PDC_COVER(CoverBackToBackWrite, wr_fetch_i && !wr_fetch_beat_i && $past(wr_fetch_i))

endmodule
