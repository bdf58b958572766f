// =============================================================================
// pdc_axi_port_stats.sv : per-port read latency statistics
// =============================================================================

module pdc_axi_port_stats
  import pdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // R channel and the AR time stamp of the beat shown
    input logic                    rvalid_i,
    input logic                    rready_i,
    input logic                    rlast_i,
    input logic [StatMaxWidth-1:0] stamp_i,

    input  logic                           stats_clear_i,
    output logic        [StatMaxWidth-1:0] now_o,
    output port_stats_t                    stats_o
);

  `include "pdc_assert.svh"

  // The time stamp wraps, so a read outstanding for more than 2^16 clocks
  // is measured modulo 2^16. The counters saturate.
  logic [  StatMaxWidth-1:0] now_q;
  logic                      wait_q;
  logic                      event_q;
  logic [  StatMaxWidth-1:0] latency_q;
  logic [StatCountWidth-1:0] count_q;
  logic [  StatSumWidth-1:0] sum_q;
  logic [  StatMaxWidth-1:0] max_q;
  logic [    StatSumWidth:0] sum_next;

  assign sum_next = {1'b0, sum_q} + (StatSumWidth + 1)'(latency_q);

  // First clock of RVALID on each last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q     <= '0;
      wait_q    <= 1'b0;
      event_q   <= 1'b0;
      latency_q <= '0;
    end else begin
      now_q     <= now_q + 1'b1;
      wait_q    <= rvalid_i && !rready_i;
      event_q   <= rvalid_i && rlast_i && !wait_q;
      latency_q <= now_q - stamp_i;
    end
  end

  // Count, sum and maximum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      sum_q   <= '0;
      max_q   <= '0;
    end else if (stats_clear_i) begin
      count_q <= '0;
      sum_q   <= '0;
      max_q   <= '0;
    end else if (event_q) begin
      if (count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
      sum_q <= sum_next[StatSumWidth] ? '1 : sum_next[StatSumWidth-1:0];
      if (latency_q > max_q) begin
        max_q <= latency_q;
      end
    end
  end

  assign now_o            = now_q;
  assign stats_o.rd_count = count_q;
  assign stats_o.lat_sum  = sum_q;
  assign stats_o.lat_max  = max_q;

  `PDC_ASSERT(SumNeverDrops, !stats_clear_i && $past(!stats_clear_i) |-> sum_q >= $past(sum_q))
  `PDC_COVER(LastBeatWaits, rvalid_i && rlast_i && !rready_i)

endmodule
