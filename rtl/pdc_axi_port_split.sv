// =============================================================================
// pdc_axi_port_split.sv : AXI burst to 64-byte line visits
// =============================================================================

module pdc_axi_port_split
  import pdc_pkg::*;
  import pdc_axi_port_pkg::*;
#(
    parameter int unsigned UserWidth = 1,
    parameter bit          WrapSplit = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst in, taken while accept_i is set
    input  logic                 accept_i,
    input  logic                 burst_valid_i,
    output logic                 burst_ready_o,
    output logic                 burst_fixed_o,
    input  logic [AddrWidth-1:0] burst_addr_i,
    input  logic [          7:0] burst_len_i,
    input  logic [          2:0] burst_size_i,
    input  logic [          1:0] burst_type_i,
    input  logic [UserWidth-1:0] burst_user_i,

    // Line visits out
    output logic                   visit_valid_o,
    input  logic                   visit_ready_i,
    output visit_t                 visit_o,
    output logic                   visit_hold_o,
    output logic                   visit_revisit_o,
    output logic   [UserWidth-1:0] visit_user_o
);

  `include "pdc_assert.svh"

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // ===========================================================================
  // Visit state
  // ===========================================================================

  // count and remaining hold beats minus one. wrap masks the offset bits that
  // wrap inside the line, line_wrap the line-address bits that wrap inside a
  // WRAP region or, for INCR, inside the 4 KB page. wraps_back marks a burst
  // whose last visit returns to the line of its first.
  typedef struct packed {
    logic [LineAddrWidth-1:0]   line;
    logic [LineOffsetWidth-1:0] offset;
    logic [2:0]                 size;
    logic [7:0]                 remaining;
    logic [7:0]                 count;
    logic [LineOffsetWidth-1:0] wrap;
    logic [LineOffsetWidth-1:0] line_wrap;
    logic                       fixed;
    logic                       last;
    logic                       first;
    logic                       wraps_back;
    logic [UserWidth-1:0]       user;
  } split_state_t;

  split_state_t cur_q;
  split_state_t cur_d;
  split_state_t next_q;
  split_state_t next_d;
  logic         cur_valid_q;
  logic         cur_valid_d;
  logic         next_valid_q;
  logic         next_valid_d;

  // Beats from offset to the end of the wrap span, minus one
  function automatic logic [7:0] span_beats(input logic [LineOffsetWidth-1:0] offset,
                                            input logic [LineOffsetWidth-1:0] wrap,
                                            input logic [2:0] size);
    logic [LineOffsetWidth-1:0] span;
    span = (~offset & wrap) >> size;
    return 8'(span);
  endfunction

  function automatic split_state_t start_state(
      input logic [AddrWidth-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst, input logic [UserWidth-1:0] user);
    split_state_t                       state;
    logic         [                3:0] wrap_log;
    logic                               in_line;
    logic                               whole;
    logic         [                7:0] span;
    logic         [LineOffsetWidth-1:0] size_mask;

    size_mask       = LineOffsetWidth'((7'd1 << size) - 7'd1);
    wrap_log        = 4'(size) + 4'(len[0]) + 4'(len[1]) + 4'(len[2]) + 4'(len[3]);
    in_line         = (burst == BurstWrap) && (wrap_log <= 4'd6);

    state.line      = addr[AddrWidth-1:LineOffsetWidth];
    state.offset    = addr[LineOffsetWidth-1:0] & ~size_mask;
    state.size      = size;
    state.remaining = len;
    state.fixed     = (burst == BurstFixed);
    state.first     = 1'b1;
    state.user      = user;

    if (in_line) begin
      state.wrap      = LineOffsetWidth'((7'd1 << wrap_log) - 7'd1);
      state.line_wrap = '0;
    end else if (burst == BurstWrap) begin
      state.wrap      = '1;
      state.line_wrap = LineOffsetWidth'((7'd1 << (wrap_log - 4'd6)) - 7'd1);
    end else if (burst == BurstIncr) begin
      state.wrap      = '1;
      state.line_wrap = '1;
    end else begin
      state.wrap      = '1;
      state.line_wrap = '0;
    end

    // A read WRAP inside one line is one visit that wraps on the R side. A
    // write one is cut at the wrap point, and its two visits share a slot.
    whole = state.fixed || (!WrapSplit && in_line);
    span  = span_beats(state.offset, state.wrap, size);
    if (whole || (len <= span)) begin
      state.count = len;
      state.last  = 1'b1;
    end else begin
      state.count = span;
      state.last  = 1'b0;
    end

    // Revisit of the first line
    if (in_line) begin
      state.wraps_back = !state.last;
    end else begin
      state.wraps_back = (burst == BurstWrap) && (state.offset != '0);
    end
    return state;
  endfunction

  function automatic split_state_t advance_state(input split_state_t state);
    split_state_t       next;
    logic         [7:0] span;

    next = state;
    next.first = 1'b0;
    next.remaining = state.remaining - state.count - 8'd1;
    next.offset = state.offset & ~state.wrap;
    next.line[LineOffsetWidth-1:0] = (state.line[LineOffsetWidth-1:0] & ~state.line_wrap) |
        ((state.line[LineOffsetWidth-1:0] + 1'b1) & state.line_wrap);

    span = span_beats(next.offset, state.wrap, state.size);
    if (next.remaining <= span) begin
      next.count = next.remaining;
      next.last  = 1'b1;
    end else begin
      next.count = span;
      next.last  = 1'b0;
    end
    return next;
  endfunction

  // ===========================================================================
  // Current and waiting burst
  // ===========================================================================

  logic         burst_push;
  logic         pop;
  logic         cur_done;
  split_state_t incoming;
  split_state_t advanced;

  assign burst_ready_o = accept_i && !next_valid_q;
  assign burst_push = burst_valid_i && burst_ready_o;
  assign burst_fixed_o = burst_push && (burst_type_i == BurstFixed);

  assign pop = cur_valid_q && visit_ready_i;
  assign cur_done = pop && cur_q.last;
  assign incoming = start_state(
      burst_addr_i, burst_len_i, burst_size_i, burst_type_i, burst_user_i
  );
  assign advanced = advance_state(cur_q);

  always_comb begin
    cur_d        = cur_q;
    cur_valid_d  = cur_valid_q;
    next_d       = next_q;
    next_valid_d = next_valid_q;

    if (pop && !cur_q.last) begin
      cur_d = advanced;
    end else if (!cur_valid_q || cur_done) begin
      if (next_valid_q) begin
        cur_d        = next_q;
        cur_valid_d  = 1'b1;
        next_valid_d = 1'b0;
      end else begin
        cur_d       = incoming;
        cur_valid_d = burst_push;
      end
    end

    if (burst_push && cur_valid_q && !cur_done) begin
      next_d       = incoming;
      next_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      cur_valid_q  <= cur_valid_d;
      next_valid_q <= next_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q  <= cur_d;
    next_q <= next_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign visit_valid_o   = cur_valid_q;
  assign visit_o.line    = cur_q.line;
  assign visit_o.offset  = cur_q.offset;
  assign visit_o.size    = cur_q.size;
  assign visit_o.count   = cur_q.count;
  assign visit_o.wrap    = cur_q.wrap;
  assign visit_o.fixed   = cur_q.fixed;
  assign visit_o.last    = cur_q.last;
  assign visit_hold_o    = cur_q.first && cur_q.wraps_back;
  assign visit_revisit_o = cur_q.last && cur_q.wraps_back;
  assign visit_user_o    = cur_q.user;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [8:0] visit_end_byte;
  logic       visit_unwrapped;
  logic       unused_check;

  // Every visit but a read WRAP inside one line ends inside its line
  assign visit_end_byte  = 9'(cur_q.offset) + (9'(cur_q.count) << cur_q.size);
  assign visit_unwrapped = !cur_q.fixed && (WrapSplit || (cur_q.line_wrap != '0));
  assign unused_check    = ^{visit_end_byte, visit_unwrapped};

  `PDC_ASSERT(CountWithinRemaining, cur_valid_q |-> cur_q.count <= cur_q.remaining)
  `PDC_ASSERT(LastMatchesCount, cur_valid_q |-> cur_q.last == (cur_q.count == cur_q.remaining))
  `PDC_ASSERT(VisitStaysInLine, cur_valid_q && visit_unwrapped |-> visit_end_byte < 9'(LineBytes))
  `PDC_ASSERT(RevisitNotFirst, cur_valid_q && cur_q.wraps_back |-> !(cur_q.first && cur_q.last))
  `PDC_COVER(WaitingBurstUsed, next_valid_q && cur_done)
  `PDC_COVER(RevisitingBurst, pop && cur_q.last && cur_q.wraps_back)

endmodule
