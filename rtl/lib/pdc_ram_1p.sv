// =============================================================================
// pdc_ram_1p.sv : one-port RAM wrapper, no write mask
// =============================================================================

// One access per clock. A read returns its word in the next clock. A write
// leaves rdata_o unchanged.
//
// PDC_ASAP7_MACROS selects the ASAP7 fakeram macros for shapes that fit them.
// It is a define of its own, not SYNTHESIS, because Yosys read_slang defines
// SYNTHESIS and the elaboration check reads no macro library.
module pdc_ram_1p #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef PDC_ASAP7_MACROS

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

  // Depth is padded up to the macro and width is tiled across macros. The
  // unused upper words of a padded macro are never addressed.
  if (Depth <= 64 && Width % 256 == 0) begin : g_fakeram_64x256
    for (genvar tile = 0; tile < Width / 256; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(6'(addr_i)),
          .wd_in  (wdata_i[tile*256+:256]),
          .rd_out (rdata_o[tile*256+:256])
      );
    end
  end else if (Depth <= 128 && Width % 64 == 0) begin : g_fakeram_128x64
    for (genvar tile = 0; tile < Width / 64; tile++) begin : g_tile
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(7'(addr_i)),
          .wd_in  (wdata_i[tile*64+:64]),
          .rd_out (rdata_o[tile*64+:64])
      );
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

`else

  // ===========================================================================
  // Simulation model
  // ===========================================================================

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
