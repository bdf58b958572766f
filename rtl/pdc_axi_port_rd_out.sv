// =============================================================================
// pdc_axi_port_rd_out.sv : R output queue and R register
// =============================================================================

module pdc_axi_port_rd_out
  import pdc_axi_port_pkg::*;
#(
    parameter int unsigned ID_WIDTH  = 4,
    parameter int unsigned DataWidth = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats from the sequencer
    input  logic                  emit_i,
    input  logic                  bypass_i,
    input  logic                  ram_read_i,
    input  logic                  fixed_i,
    input  logic                  last_i,
    input  logic                  end_i,
    input  logic [  ID_WIDTH-1:0] id_i,
    input  logic [StampWidth-1:0] stamp_i,
    output logic                  empty_o,
    output logic                  room_o,

    // Beat data, arriving now or read from the buffer in the last clock
    input logic [DataWidth-1:0] arrive_data_i,
    input logic [DataWidth-1:0] ram_data_i,

    // AXI read data
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output logic [ ID_WIDTH-1:0] rid_o,
    output logic [DataWidth-1:0] rdata_o,
    output logic [          1:0] rresp_o,
    output logic                 rlast_o,

    // Line end leaving R, and the AR time stamp of the beat on R
    output logic                  line_done_o,
    output logic [StampWidth-1:0] stamp_o
);

  `include "pdc_assert.svh"

  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountWidth = $clog2(OutDepth) + 1;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // An entry read from the RAM, or reusing the previous memory beat for a
  // narrow transfer, gets its data one clock after the push (late write).
  logic [  ID_WIDTH-1:0] out_id_q     [OutDepth];
  logic [StampWidth-1:0] out_stamp_q  [OutDepth];
  logic [ DataWidth-1:0] out_data_q   [OutDepth];
  logic [  OutDepth-1:0] out_last_q;
  logic [  OutDepth-1:0] out_err_q;
  logic [  OutDepth-1:0] out_end_q;
  logic [CountWidth-1:0] out_count_q;
  logic                  out_head_q;
  logic                  out_tail_q;
  logic                  late_valid_q;
  logic                  late_index_q;
  logic                  late_ram_q;
  logic [ DataWidth-1:0] last_data_q;
  logic [ DataWidth-1:0] late_data;
  logic                  take;
  logic                  push;
  logic                  push_late;
  logic                  pop;

  // The R register takes a beat whenever it is empty or being emptied
  assign take      = !rvalid_o || rready_i;
  assign push      = emit_i && !(bypass_i && take);
  assign push_late = push && !fixed_i && !bypass_i;
  assign pop       = (out_count_q != '0) && take;
  assign late_data = late_ram_q ? ram_data_i : last_data_q;
  assign empty_o   = out_count_q == '0;
  assign room_o    = 32'(out_count_q) < OutDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q  <= '0;
      out_head_q   <= 1'b0;
      out_tail_q   <= 1'b0;
      out_last_q   <= '0;
      out_err_q    <= '0;
      out_end_q    <= '0;
      late_valid_q <= 1'b0;
      late_index_q <= 1'b0;
      late_ram_q   <= 1'b0;
    end else begin
      out_count_q  <= out_count_q + CountWidth'(push) - CountWidth'(pop);
      late_valid_q <= push_late;
      if (push) begin
        out_tail_q             <= !out_tail_q;
        out_last_q[out_tail_q] <= last_i;
        out_err_q[out_tail_q]  <= fixed_i;
        out_end_q[out_tail_q]  <= end_i;
        late_index_q           <= out_tail_q;
        late_ram_q             <= ram_read_i;
      end
      if (pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      out_id_q[out_tail_q]    <= id_i;
      out_stamp_q[out_tail_q] <= stamp_i;
      if (fixed_i) begin
        out_data_q[out_tail_q] <= '0;
      end else if (bypass_i) begin
        out_data_q[out_tail_q] <= arrive_data_i;
      end
    end
    if (late_valid_q) begin
      out_data_q[late_index_q] <= late_data;
      last_data_q              <= late_data;
    end else if (bypass_i) begin
      last_data_q <= arrive_data_i;
    end
  end

  // ===========================================================================
  // R register
  // ===========================================================================

  // The queue head, or the arriving beat when the queue is empty
  logic                  next_valid;
  logic [  ID_WIDTH-1:0] next_id;
  logic [ DataWidth-1:0] next_data;
  logic                  next_err;
  logic                  next_last;
  logic                  next_end;
  logic [StampWidth-1:0] next_stamp;

  always_comb begin
    if (out_count_q == '0) begin
      next_valid = bypass_i;
      next_id    = id_i;
      next_data  = arrive_data_i;
      next_err   = 1'b0;
      next_last  = last_i;
      next_end   = end_i;
      next_stamp = stamp_i;
    end else begin
      next_valid = 1'b1;
      next_id = out_id_q[out_head_q];
      next_data  = (late_valid_q && (late_index_q == out_head_q)) ? late_data :
          out_data_q[out_head_q];
      next_err = out_err_q[out_head_q];
      next_last = out_last_q[out_head_q];
      next_end = out_end_q[out_head_q];
      next_stamp = out_stamp_q[out_head_q];
    end
  end

  logic                  r_valid_q;
  logic [  ID_WIDTH-1:0] r_id_q;
  logic [ DataWidth-1:0] r_data_q;
  logic                  r_err_q;
  logic                  r_last_q;
  logic                  r_end_q;
  logic [StampWidth-1:0] r_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
      r_end_q   <= 1'b0;
      r_stamp_q <= '0;
    end else if (take) begin
      r_valid_q <= next_valid;
      r_id_q    <= next_id;
      r_err_q   <= next_err;
      r_last_q  <= next_last;
      r_end_q   <= next_end;
      r_stamp_q <= next_stamp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      r_data_q <= next_data;
    end
  end

  assign rvalid_o    = r_valid_q;
  assign rid_o       = r_id_q;
  assign rdata_o     = r_data_q;
  assign rresp_o     = r_err_q ? RespSlvErr : RespOkay;
  assign rlast_o     = r_last_q;
  assign line_done_o = r_valid_q && rready_i && r_end_q;
  assign stamp_o     = r_stamp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(OutCountInRange, 32'(out_count_q) <= OutDepth)
  `PDC_ASSERT(EmitWithRoom, emit_i && !bypass_i |-> room_o)
  `PDC_ASSERT(BypassOnlyEmpty, bypass_i |-> empty_o)
  `PDC_ASSERT(LateEntryQueued, late_valid_q |-> out_count_q != '0)
  `PDC_ASSERT_KNOWN(RvalidKnown, rvalid_o)
  `PDC_COVER(BypassToRegister, bypass_i && take)
  `PDC_COVER(QueueFull, out_count_q == CountWidth'(OutDepth))

endmodule
