// =============================================================================
// pdc_timing_count.sv : one timing distance counter
// =============================================================================

module pdc_timing_count #(
    parameter  int unsigned Width  = 8,
    localparam int unsigned Limits = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              load_i,
    input  logic [ Width-1:0] value_i,
    // The largest load, which the count never exceeds. It serves the
    // assertions alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ Width-1:0] limit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ Width-1:0] count_o,
    // Bit k: the count of the next clock is at most k
    output logic [Limits-1:0] ok_next_o
);

  `include "pdc_assert.svh"

  `PDC_ASSERT_STATIC(CountHoldsLimits, Width >= 2)

  logic [ Width-1:0] count_q;
  logic [ Width-1:0] count_d;
  logic [Limits-1:0] ok_d;

  // One controller clock is two memory clocks
  always_comb begin
    count_d = (count_q > Width'(1'b1)) ? count_q - Width'(2'd2) : '0;
    if (load_i) begin
      count_d = value_i;
    end
  end

  // The unloaded case compares the running count against k + 2, so no
  // subtract sits before the compare
  always_comb begin
    for (int unsigned k = 0; k < Limits; k++) begin
      ok_d[k] = load_i ? (32'(value_i) <= k) : (32'(count_q) <= k + 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o   = count_q;
  assign ok_next_o = ok_d;

  `PDC_ASSERT(CountWithinLimit, count_q <= limit_i)
  `PDC_ASSERT(NextMatchesCount,
              ok_d == {32'(count_d) <= 3, 32'(count_d) <= 2, 32'(count_d) <= 1, count_d == '0})

endmodule
