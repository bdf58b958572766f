// =============================================================================
// pdc_dfi.sv : DFI 1:2 command, write-data and read-capture timing
// =============================================================================

module pdc_dfi
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH  = 64,
    parameter  int unsigned RANKS     = 1,
    localparam int unsigned DataWidth = 4 * DQ_WIDTH,
    localparam int unsigned MaskWidth = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Issued commands and maintenance levels
    input  dram_cmd_t row_cmd_i,
    input  dram_cmd_t cas_cmd_i,
    input  dfi_ctrl_t dfi_ctrl_i,
    output logic      rd_fifo_ready_o,
    output logic      rd_inflight_empty_o,

    // Write data from the datapath
    output logic                 wr_fetch_o,
    output tag_t                 wr_fetch_tag_o,
    output logic                 wr_fetch_beat_o,
    input  logic [DataWidth-1:0] wr_data_i,
    input  logic [MaskWidth-1:0] wr_mask_i,

    // Captured read data to the datapath
    output logic                 rd_valid_o,
    output tag_t                 rd_tag_o,
    output logic                 rd_beat_o,
    output logic [DataWidth-1:0] rd_data_o,
    output logic [MaskWidth-1:0] rd_dbi_o,
    output logic                 unexpected_rd_o,

    // DFI command, one entry per phase
    output logic [Phases-1:0]                   dfi_act_n_o,
    output logic [Phases-1:0][DfiAddrWidth-1:0] dfi_address_o,
    output logic [Phases-1:0][   BankWidth-1:0] dfi_bank_o,
    output logic [Phases-1:0][     BgWidth-1:0] dfi_bg_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_cs_n_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_cke_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_odt_o,
    output logic                                dfi_reset_n_o,

    // DFI write data
    output logic [Phases-1:0]                 dfi_wrdata_en_o,
    output logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_wrdata_o,
    output logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_wrdata_mask_o,

    // DFI read data
    output logic [Phases-1:0]                 dfi_rddata_en_o,
    input  logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_rddata_i,
    input  logic [Phases-1:0]                 dfi_rddata_valid_i,
    input  logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_rddata_dbi_i,

    // DFI init handshake
    output logic dfi_init_start_o,
    input  logic dfi_init_complete_i
);

  `include "pdc_assert.svh"

  assign rd_fifo_ready_o     = 1'b0;
  assign rd_inflight_empty_o = 1'b1;
  assign wr_fetch_o          = 1'b0;
  assign wr_fetch_tag_o      = '0;
  assign wr_fetch_beat_o     = 1'b0;
  assign rd_valid_o          = 1'b0;
  assign rd_tag_o            = '0;
  assign rd_beat_o           = 1'b0;
  assign rd_data_o           = '0;
  assign rd_dbi_o            = '0;
  assign unexpected_rd_o     = 1'b0;
  assign dfi_act_n_o         = '1;
  assign dfi_address_o       = '0;
  assign dfi_bank_o          = '0;
  assign dfi_bg_o            = '0;
  assign dfi_cs_n_o          = '1;
  assign dfi_cke_o           = '0;
  assign dfi_odt_o           = '0;
  assign dfi_reset_n_o       = 1'b0;
  assign dfi_wrdata_en_o     = '0;
  assign dfi_wrdata_o        = '0;
  assign dfi_wrdata_mask_o   = '0;
  assign dfi_rddata_en_o     = '0;
  assign dfi_init_start_o    = 1'b0;

endmodule
