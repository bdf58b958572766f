// =============================================================================
// pdc_ram_1p.sv : one-port RAM wrapper, no write mask
// =============================================================================

// One access per clock. A read returns its word in the next clock. A write
// leaves rdata_o unchanged. Synthesis maps this body to the platform macro.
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

endmodule
