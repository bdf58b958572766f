// =============================================================================
// pdc_map_arb.sv : port arbitration, address map and queue admission
// =============================================================================

module pdc_map_arb
  import pdc_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1,
    parameter int unsigned QUEUE_DEPTH  = 32,
    parameter int unsigned PORTS        = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic admit_en_i,

    // Line requests from the ports
    input  logic         [PORTS-1:0] rd_req_valid_i,
    output logic         [PORTS-1:0] rd_req_ready_o,
    input  rd_line_req_t [PORTS-1:0] rd_req_i,
    input  logic         [PORTS-1:0] wr_req_valid_i,
    output logic         [PORTS-1:0] wr_req_ready_o,
    input  wr_line_req_t [PORTS-1:0] wr_req_i,

    // Queue write and occupancy
    output logic                             qreq_valid_o,
    output queue_req_t                       qreq_o,
    input  logic       [QueueCountWidth-1:0] rq_count_i,
    input  logic       [QueueCountWidth-1:0] wq_count_i,

    // Same-line write lookup
    output logic       wr_lookup_valid_o,
    output dram_addr_t wr_lookup_o,
    input  logic       wr_lookup_hit_i
);

  `include "pdc_assert.svh"

  assign rd_req_ready_o    = '0;
  assign wr_req_ready_o    = '0;
  assign qreq_valid_o      = 1'b0;
  assign qreq_o            = '0;
  assign wr_lookup_valid_o = 1'b0;
  assign wr_lookup_o       = '0;

endmodule
