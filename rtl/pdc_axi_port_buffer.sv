// =============================================================================
// pdc_axi_port_buffer.sv : line buffer in two RAM banks by beat parity
// =============================================================================

module pdc_axi_port_buffer #(
    parameter  int unsigned Slots        = 32,
    parameter  int unsigned BeatsPerLine = 2,
    parameter  int unsigned Width        = 256,
    localparam int unsigned SlotBits     = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned BeatBits     = $clog2(BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Write port
    input logic                wr_en_i,
    input logic [SlotBits-1:0] wr_slot_i,
    input logic [BeatBits-1:0] wr_beat_i,
    input logic [   Width-1:0] wr_data_i,

    // Read port, data in the next clock and held until the next read
    input  logic                rd_en_i,
    input  logic [SlotBits-1:0] rd_slot_i,
    input  logic [BeatBits-1:0] rd_beat_i,
    output logic [   Width-1:0] rd_data_o
);

  `include "pdc_assert.svh"

  localparam int unsigned BankDepth = Slots * BeatsPerLine / 2;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  function automatic logic [BankAddrWidth-1:0] bank_addr(input logic [SlotBits-1:0] slot,
                                                         input logic [BeatBits-1:0] beat);
    return BankAddrWidth'((32'(slot) << (BeatBits - 1)) | (32'(beat) >> 1));
  endfunction

  logic [Width-1:0] bank_rdata[2];
  logic             rd_bank_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = wr_en_i && (wr_beat_i[0] == (bank == 1));
    assign read  = rd_en_i && (rd_beat_i[0] == (bank == 1));

    pdc_ram_1p #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (write ? bank_addr(wr_slot_i, wr_beat_i) : bank_addr(rd_slot_i, rd_beat_i)),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_beat_i[0];
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  // The caller keeps a read and a write off the same bank
  `PDC_ASSERT(OneAccessPerBank, !(wr_en_i && rd_en_i && (wr_beat_i[0] == rd_beat_i[0])))

endmodule
