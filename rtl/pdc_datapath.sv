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

  assign wr_data_o           = '0;
  assign wr_mask_o           = '0;
  assign wbuf_rd_en_o        = '0;
  assign wbuf_rd_slot_o      = '0;
  assign wbuf_rd_beat_o      = '0;
  assign wbuf_done_o         = '0;
  assign wbuf_done_slot_o    = '0;
  assign rbuf_wr_en_o        = '0;
  assign rbuf_wr_slot_o      = '0;
  assign rbuf_wr_beat_o      = '0;
  assign rbuf_wr_data_o      = '0;
  assign merge_filled_o      = 1'b0;
  assign merge_filled_slot_o = '0;
  assign merge_free_o        = 1'b0;
  assign merge_free_slot_o   = '0;

endmodule
