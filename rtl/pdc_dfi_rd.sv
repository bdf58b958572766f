// =============================================================================
// pdc_dfi_rd.sv : DFI read capture and in-flight read tags
// =============================================================================

module pdc_dfi_rd
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH  = 64,
    localparam int unsigned DataWidth = 4 * DQ_WIDTH,
    localparam int unsigned MaskWidth = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Issued READs
    input  logic rd_issue_i,
    input  tag_t rd_issue_tag_i,
    output logic rd_fifo_ready_o,
    output logic rd_inflight_empty_o,

    // Captured read data
    output logic                 rd_valid_o,
    output tag_t                 rd_tag_o,
    output logic                 rd_beat_o,
    output logic [DataWidth-1:0] rd_data_o,
    output logic [MaskWidth-1:0] rd_dbi_o,
    output logic                 unexpected_rd_o,

    // DFI read data
    input logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_rddata_i,
    input logic [Phases-1:0]                 dfi_rddata_valid_i,
    input logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_rddata_dbi_i
);

  `include "pdc_assert.svh"

  localparam int unsigned TagWidth = $bits(tag_t);
  localparam int unsigned TagCountWidth = $clog2(RdFifoDepth + 1);
  localparam int unsigned BehindCountWidth = $clog2(RdFifoDepth);

  // A READ may reach rd_issue_i up to one clock after it was chosen, so up
  // to three READs can be chosen against one ready value. Ready leaves room
  // for all of them.
  localparam int unsigned ReadyLimit = RdFifoDepth - 3;

  logic                        rd_push_q;
  tag_t                        rd_push_tag_q;
  logic                        beat_valid;
  logic                        beat_valid_q;
  logic                        unexpected_q;
  logic                        beat_q;
  logic                        paired;
  logic                        tag_pop;
  logic                        head_valid_q;
  tag_t                        head_tag_q;
  logic                        head_load;
  logic                        head_from_push;
  logic                        tags_empty;
  logic                        behind_push;
  logic                        behind_pop;
  tag_t                        behind_tag;
  logic                        behind_empty;
  logic [BehindCountWidth-1:0] behind_count;
  logic [   TagCountWidth-1:0] tag_count;
  logic [   TagCountWidth-1:0] tag_count_next;
  logic                        fifo_ready_q;

  assign beat_valid = |dfi_rddata_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_push_q     <= 1'b0;
      rd_push_tag_q <= '0;
      beat_valid_q  <= 1'b0;
      unexpected_q  <= 1'b0;
      beat_q        <= 1'b0;
      fifo_ready_q  <= 1'b0;
    end else begin
      rd_push_q     <= rd_issue_i;
      rd_push_tag_q <= rd_issue_tag_i;
      beat_valid_q  <= beat_valid;
      unexpected_q  <= beat_valid && tags_empty;
      if (paired) begin
        beat_q <= !beat_q;
      end
      fifo_ready_q <= (tag_count_next <= TagCountWidth'(ReadyLimit));
    end
  end

  // ===========================================================================
  // In-flight tags
  // ===========================================================================

  // The head tag is held in a register of its own in front of the FIFO, so
  // the tag that steers an arriving beat leaves a flop. The FIFO behind it
  // holds one entry fewer, which keeps the total at RdFifoDepth.
  assign head_from_push = tags_empty || (tag_pop && behind_empty);
  assign head_load      = head_from_push ? rd_push_q : tag_pop;
  assign behind_push    = rd_push_q && !head_from_push;
  assign behind_pop     = tag_pop && !behind_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load || tag_pop) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_tag_q <= head_from_push ? rd_push_tag_q : behind_tag;
    end
  end

  // Ready is derived from the count, so the full flag stays open
  // verilator lint_off PINCONNECTEMPTY
  pdc_fifo #(
      .Width(TagWidth),
      .Depth(RdFifoDepth - 1)
  ) u_rd_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (behind_push),
      .data_i (rd_push_tag_q),
      .pop_i  (behind_pop),
      .data_o (behind_tag),
      .empty_o(behind_empty),
      .full_o (),
      .count_o(behind_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The beat is passed on in its DFI clock, steered by the head tag, so a
  // port can load its R register from it without a capture register ahead.
  assign tags_empty          = !head_valid_q;
  assign paired              = beat_valid && !tags_empty;
  assign tag_pop             = paired && beat_q;
  assign tag_count           = TagCountWidth'(behind_count) + TagCountWidth'(head_valid_q);
  assign tag_count_next      = tag_count + TagCountWidth'(rd_push_q) - TagCountWidth'(tag_pop);

  assign rd_fifo_ready_o     = fifo_ready_q;
  assign rd_inflight_empty_o = tags_empty && !beat_valid_q && !rd_push_q;
  assign rd_valid_o          = paired;
  assign rd_tag_o            = head_tag_q;
  assign rd_beat_o           = beat_q;
  assign unexpected_rd_o     = unexpected_q;

  always_comb begin
    for (int unsigned p = 0; p < Phases; p++) begin
      rd_data_o[p*2*DQ_WIDTH+:2*DQ_WIDTH] = dfi_rddata_i[p];
      rd_dbi_o[p*DQ_WIDTH/4+:DQ_WIDTH/4]  = dfi_rddata_dbi_i[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(ReadValidBothPhases, dfi_rddata_valid_i == '0 || dfi_rddata_valid_i == '1)
  `PDC_ASSERT(HeadFilledFirst, !head_valid_q |-> behind_empty)
  `PDC_ASSERT(TagsWithinDepth, 32'(tag_count) <= RdFifoDepth)
  `PDC_ASSERT_KNOWN(ReturnKnown, {rd_valid_o, unexpected_rd_o, rd_fifo_ready_o})

  `PDC_COVER(ReadTagsBackpressured, !rd_fifo_ready_o)
  `PDC_COVER(UnexpectedReadData, unexpected_rd_o)

endmodule
