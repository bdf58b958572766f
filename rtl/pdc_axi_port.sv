// =============================================================================
// pdc_axi_port.sv : AXI4 slave port with read and write buffers
// =============================================================================

module pdc_axi_port
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH,
    localparam int unsigned StrbWidth    = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic enable_i,
    input logic rt_i,

    // AXI write address
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [ ID_WIDTH-1:0] awid_i,
    input  logic [AddrWidth-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,
    input  logic                 awlock_i,
    input  logic [          3:0] awcache_i,
    input  logic [          2:0] awprot_i,
    input  logic [          3:0] awqos_i,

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

    // AXI read address
    input  logic                 arvalid_i,
    output logic                 arready_o,
    input  logic [ ID_WIDTH-1:0] arid_i,
    input  logic [AddrWidth-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    input  logic [          2:0] arsize_i,
    input  logic [          1:0] arburst_i,
    input  logic                 arlock_i,
    input  logic [          3:0] arcache_i,
    input  logic [          2:0] arprot_i,
    input  logic [          3:0] arqos_i,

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
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output wr_line_req_t wr_req_o,

    // Write buffer read by the datapath, data one clock after the enable
    input  logic                    wbuf_rd_en_i,
    input  logic [   SlotWidth-1:0] wbuf_rd_slot_i,
    input  logic [BeatIdxWidth-1:0] wbuf_rd_beat_i,
    output logic [   DataWidth-1:0] wbuf_rd_data_o,
    output logic [   StrbWidth-1:0] wbuf_rd_strb_o,
    input  logic                    wbuf_done_i,
    input  logic [   SlotWidth-1:0] wbuf_done_slot_i,

    // Read return from the datapath
    input logic                    rbuf_wr_en_i,
    input logic [   SlotWidth-1:0] rbuf_wr_slot_i,
    input logic [BeatIdxWidth-1:0] rbuf_wr_beat_i,
    input logic [   DataWidth-1:0] rbuf_wr_data_i,

    // Statistics and errors
    input  logic        stats_clear_i,
    output port_stats_t stats_o,
    output logic        fixed_err_o
);

  `include "pdc_assert.svh"

  assign awready_o      = 1'b0;
  assign wready_o       = 1'b0;
  assign bvalid_o       = 1'b0;
  assign bid_o          = '0;
  assign bresp_o        = '0;
  assign arready_o      = 1'b0;
  assign rvalid_o       = 1'b0;
  assign rid_o          = '0;
  assign rdata_o        = '0;
  assign rresp_o        = '0;
  assign rlast_o        = 1'b0;
  assign rd_req_valid_o = 1'b0;
  assign rd_req_o       = '0;
  assign wr_req_valid_o = 1'b0;
  assign wr_req_o       = '0;
  assign wbuf_rd_data_o = '0;
  assign wbuf_rd_strb_o = '0;
  assign stats_o        = '0;
  assign fixed_err_o    = 1'b0;

endmodule
