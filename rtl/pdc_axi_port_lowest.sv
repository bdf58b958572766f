// =============================================================================
// pdc_axi_port_lowest.sv : lowest set bit, log-depth tree
// =============================================================================

module pdc_axi_port_lowest #(
    parameter  int unsigned Width      = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] mask_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Leaves = 1 << IndexWidth;

  // Pairs are merged level by level, the lower half winning, so the depth
  // grows with log2 of the width rather than with the width.
  logic [Leaves-1:0]                 valid[IndexWidth+1];
  logic [Leaves-1:0][IndexWidth-1:0] index[IndexWidth+1];

  always_comb begin
    for (int unsigned level = 0; level <= IndexWidth; level++) begin
      valid[level] = '0;
      index[level] = '0;
    end

    for (int unsigned leaf = 0; leaf < Width; leaf++) begin
      valid[0][leaf] = mask_i[leaf];
      index[0][leaf] = IndexWidth'(leaf);
    end

    for (int unsigned level = 0; level < IndexWidth; level++) begin
      for (int unsigned node = 0; node < (Leaves >> (level + 1)); node++) begin
        valid[level+1][node] = valid[level][2*node] || valid[level][2*node+1];
        index[level+1][node] = valid[level][2*node] ? index[level][2*node] : index[level][2*node+1];
      end
    end
  end

  assign found_o = valid[IndexWidth][0];
  assign index_o = index[IndexWidth][0];

endmodule
