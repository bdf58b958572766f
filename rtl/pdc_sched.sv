// =============================================================================
// pdc_sched.sv : read and write queues with the two-stage pick
// =============================================================================

module pdc_sched
  import pdc_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1,
    parameter int unsigned QUEUE_DEPTH  = 32,
    parameter int unsigned MERGE_SLOTS  = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Queue write from map_arb
    input  logic                             qreq_valid_i,
    input  queue_req_t                       qreq_i,
    output logic       [QueueCountWidth-1:0] rq_count_o,
    output logic       [QueueCountWidth-1:0] wq_count_o,
    input  logic                             wr_lookup_valid_i,
    input  dram_addr_t                       wr_lookup_i,
    output logic                             wr_lookup_hit_o,

    // Timing tracker
    input legal_t legal_now_i,
    input legal_t legal_next_i,

    // Maintenance
    input  logic      [RanksMax-1:0] rank_block_i,
    input  logic                     maint_cmd_valid_i,
    input  dram_cmd_t                maint_cmd_i,
    output logic                     maint_cmd_ready_o,
    output logic      [RanksMax-1:0] rank_idle_o,
    output logic                     queues_empty_o,

    // Read tag room in pdc_dfi
    input logic rd_fifo_ready_i,

    // Merge slots
    input logic                     merge_filled_i,
    input logic [MergeIdxWidth-1:0] merge_filled_slot_i,
    input logic                     merge_free_i,
    input logic [MergeIdxWidth-1:0] merge_free_slot_i,

    // Issued commands
    output dram_cmd_t     row_cmd_o,
    output dram_cmd_t     cas_cmd_o,
    output sched_status_t status_o
);

  `include "pdc_assert.svh"

  assign rq_count_o        = '0;
  assign wq_count_o        = '0;
  assign wr_lookup_hit_o   = 1'b0;
  assign maint_cmd_ready_o = 1'b0;
  assign rank_idle_o       = '1;
  assign queues_empty_o    = 1'b1;
  assign row_cmd_o         = '0;
  assign cas_cmd_o         = '0;
  assign status_o          = '0;

endmodule
