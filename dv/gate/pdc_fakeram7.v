// =============================================================================
// pdc_fakeram7.v : ASAP7 fakeram simulation models for the gate test
// =============================================================================

// The platform ships these macros as black boxes. The models follow the
// pdc_ram_1p contract: a read returns its word in the next clock, and a write
// or an idle clock leaves rd_out unchanged. An unknown control input makes
// rd_out unknown, so that it shows up as a data mismatch.

module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[64];

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (^{ce_in, we_in, addr_in} === 1'bx) begin
        rd_out <= {256{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_128x64 (
    output reg  [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [63:0] mem[128];

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (^{ce_in, we_in, addr_in} === 1'bx) begin
        rd_out <= {64{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
