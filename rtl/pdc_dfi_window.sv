// =============================================================================
// pdc_dfi_window.sv : delay line for a per-phase DFI window
// =============================================================================

module pdc_dfi_window
  import pdc_pkg::*;
#(
    parameter  int unsigned Length       = 34,
    parameter  int unsigned WindowClocks = 4,
    parameter  int unsigned Width        = 1,
    localparam int unsigned TapWidth     = $clog2(Length),
    localparam int unsigned Span         = WindowClocks / 2 + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Command chosen this clock, for a window that starts on its own DFI clock
    input  logic                           start_i,
    input  logic [   Width-1:0]            start_data_i,
    // Command in the DFI command register, for every later window
    input  logic                           load_i,
    input  logic [   Width-1:0]            data_i,
    input  logic [TapWidth-1:0]            tap_i,
    input  logic                           odd_i,
    output logic [  Phases-1:0][Width-1:0] next_o
);

  `include "pdc_assert.svh"

  `PDC_ASSERT_STATIC(SpanCoversHistory, Span >= 3)

  logic [Length-1:0][Width-1:0] line_q;
  logic [Length-1:0][Width-1:0] line_shift;
  logic [Length-1:0][Width-1:0] line_d;
  logic [  Span-3:0][Width-1:0] older_q;
  logic [  Span-1:0][Width-1:0] start;
  logic [ Width-1:0]            start_now;

  // ===========================================================================
  // Delay line
  // ===========================================================================

  // Entry i holds the windows that start i clocks from now. A window tap
  // clocks after its command's DFI clock enters at tap - 1 from the command
  // register, or at 0 from the chosen command when tap is 0.
  assign start_now = (start_i && (tap_i == '0)) ? start_data_i : '0;

  always_comb begin
    for (int unsigned i = 0; i < Length; i++) begin
      line_shift[i] = (i + 1 < Length) ? line_q[i+1] : '0;
      if (load_i && (32'(tap_i) == i + 1)) begin
        line_shift[i] = line_shift[i] | data_i;
      end
    end
    line_d    = line_shift;
    line_d[0] = line_shift[0] | start_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      older_q <= '0;
    end else begin
      line_q     <= line_d;
      older_q[0] <= line_q[0];
      for (int unsigned j = 1; j < Span - 2; j++) begin
        older_q[j] <= older_q[j-1];
      end
    end
  end

  // ===========================================================================
  // Window for the next clock
  // ===========================================================================

  // start[j] holds the windows that began j clocks before the next clock.
  // A window that starts on memory clock 2S + odd covers phase p of the next
  // clock when odd <= 2j + p <= odd + WindowClocks - 1. The chosen command
  // joins last, so it passes one gate on its way to the output register.
  always_comb begin
    start[0] = line_shift[0];
    start[1] = line_q[0];
    for (int unsigned j = 2; j < Span; j++) begin
      start[j] = older_q[j-2];
    end

    for (int unsigned p = 0; p < Phases; p++) begin
      next_o[p] = '0;
      for (int unsigned j = 0; j < Span; j++) begin
        if (odd_i ? (2 * j + p >= 1 && 2 * j + p <= WindowClocks) : (2 * j + p < WindowClocks)) begin
          next_o[p] = next_o[p] | start[j];
        end
      end
      if (!odd_i || p != 0) begin
        next_o[p] = next_o[p] | start_now;
      end
    end
  end

  `PDC_ASSERT(TapInRange, 32'(tap_i) < Length)

endmodule
