// =============================================================================
// tb_map_arb_pkg.sv : map_arb bench results and reference address map
// =============================================================================

package tb_map_arb_pkg;

  import pdc_pkg::*;

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("%0t FAIL %s", $time, what);
      end
    end
  endfunction

  // ===========================================================================
  // Reference map
  // ===========================================================================

  // Address bit that feeds each DRAM field, built from the field order of the
  // map table. -1 marks a field bit that the build does not have.
  typedef struct {
    int col[BurstColWidth];
    int bank[BankWidth];
    int bg[BgWidth];
    int row[RowWidth];
    int rank;
  } bit_positions_t;

  function automatic bit_positions_t positions(input int mode, input int dq_width,
                                               input int device_width, input int ranks);
    bit_positions_t pos;
    int             burst_bits;
    int             group_bits;
    int             next;

    burst_bits = (dq_width == 64) ? 0 : (dq_width == 32) ? 1 : 2;
    group_bits = (device_width == 8) ? 2 : 1;

    // Burst index sits just below the line offset
    for (int i = 0; i < burst_bits; i++) begin
      pos.col[i] = 6 - burst_bits + i;
    end
    for (int i = 0; i < BgWidth; i++) begin
      pos.bg[i] = -1;
    end

    next = 6;
    if (mode == 0) begin
      for (int i = burst_bits; i < BurstColWidth; i++) pos.col[i] = next++;
      for (int i = 0; i < BankWidth; i++) pos.bank[i] = next++;
      for (int i = 0; i < group_bits; i++) pos.bg[i] = next++;
    end else begin
      for (int i = 0; i < group_bits; i++) pos.bg[i] = next++;
      for (int i = 0; i < BankWidth; i++) pos.bank[i] = next++;
      for (int i = burst_bits; i < BurstColWidth; i++) pos.col[i] = next++;
    end
    for (int i = 0; i < RowWidth; i++) pos.row[i] = next++;
    pos.rank = (ranks == 2) ? next : -1;
    return pos;
  endfunction

  function automatic logic pick(input logic [AddrWidth-1:0] addr, input int position);
    return (position < 0) ? 1'b0 : addr[position];
  endfunction

  // DRAM coordinates of the burst that holds byte address addr
  function automatic dram_addr_t ref_map(input logic [AddrWidth-1:0] addr, input int mode,
                                         input int dq_width, input int device_width,
                                         input int ranks);
    bit_positions_t pos;
    dram_addr_t     result;
    int             group_bits;

    pos        = positions(mode, dq_width, device_width, ranks);
    group_bits = (device_width == 8) ? 2 : 1;
    result     = '0;
    for (int i = 0; i < BurstColWidth; i++) result.col[i] = pick(addr, pos.col[i]);
    for (int i = 0; i < BankWidth; i++) result.bank[i] = pick(addr, pos.bank[i]);
    for (int i = 0; i < BgWidth; i++) result.bg[i] = pick(addr, pos.bg[i]);
    for (int i = 0; i < RowWidth; i++) result.row[i] = pick(addr, pos.row[i]);
    result.rank = pick(addr, pos.rank);

    // XOR interleave folds the low row bits into bank group, then bank
    if (mode == 2) begin
      for (int i = 0; i < group_bits; i++) result.bg[i] ^= result.row[i];
      for (int i = 0; i < BankWidth; i++) result.bank[i] ^= result.row[group_bits+i];
    end
    return result;
  endfunction

  // Number of address bits a build decodes, counted from bit 0
  function automatic int capacity_bits(input int dq_width, input int device_width, input int ranks);
    return 6 + (BurstColWidth - ((dq_width == 64) ? 0 : (dq_width == 32) ? 1 : 2)) +
        BankWidth + ((device_width == 8) ? 2 : 1) + RowWidth + ((ranks == 2) ? 1 : 0);
  endfunction

endpackage
