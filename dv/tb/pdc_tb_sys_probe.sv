// =============================================================================
// pdc_tb_sys_probe.sv : DFI data, AXI handshake and bus counters
// =============================================================================

module pdc_tb_sys_probe #(
    parameter int unsigned PORTS    = 4,
    parameter int unsigned DQ_WIDTH = 64
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic            [pdc_pkg::Phases-1:0]                 wrdata_en,
    input logic            [pdc_pkg::Phases-1:0][2*DQ_WIDTH-1:0] wrdata,
    input logic            [pdc_pkg::Phases-1:0][DQ_WIDTH/4-1:0] wrdata_mask,
    input logic            [pdc_pkg::Phases-1:0]                 rddata_valid,
    input logic            [          PORTS-1:0]                 rvalid,
    input logic            [          PORTS-1:0]                 rready,
    input logic            [          PORTS-1:0]                 rlast,
    input logic            [          PORTS-1:0]                 bvalid,
    input logic            [          PORTS-1:0]                 bready,
    input logic            [          PORTS-1:0]                 arvalid,
    input logic            [          PORTS-1:0]                 arready,
    input logic            [          PORTS-1:0]                 awvalid,
    input logic            [          PORTS-1:0]                 awready,
    input longint unsigned                                       busy_clocks,
    input longint unsigned                                       memory_clocks
);
  import pdc_tb_sys_tests_pkg::*;

  localparam int unsigned Lanes = DQ_WIDTH / 8;

  bit [PORTS-1:0] last_waiting;
  bit             enable_ring  [64];

  // A byte sent inverted must show at least five ones, any other at least four
  function automatic void check_dbi(int unsigned phase);
    for (int t = 0; t < 2; t++) begin
      for (int l = 0; l < int'(Lanes); l++) begin
        logic [7:0] data = wrdata[phase][t*DQ_WIDTH+l*8+:8];
        logic       inverted = wrdata_mask[phase][t*Lanes+l];
        dbi_bytes++;
        if ($countones(data) < (inverted ? 5 : 4)) begin
          if (dbi_errors == 0)
            pdc_tb_pkg::tb_error($sformatf(
                                 "write DBI: phase %0d transfer %0d lane %0d byte 0x%02h with mask %0d",
                                 phase,
                                 t,
                                 l,
                                 data,
                                 inverted
                                 ));
          dbi_errors++;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    longint unsigned mclk;

    for (int p = 0; p < pdc_pkg::Phases; p++) begin
      mclk                 = 2 * pdc_tb_pkg::cycle + p;
      enable_ring[mclk%64] = rst_n && wrdata_en[p];
      if (rst_n && check_write_dbi && enable_ring[(mclk-write_data_delay)%64]) check_dbi(p);
    end

    phy_busy_clocks   = busy_clocks;
    phy_memory_clocks = memory_clocks;
    if (rst_n && rddata_valid != '0) last_rddata_valid_cycle = pdc_tb_pkg::cycle;
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && rvalid[p] && rlast[p] && !last_waiting[p])
        last_beats.push_back('{p, pdc_tb_pkg::cycle, last_rddata_valid_cycle});
      last_waiting[p] = rst_n && rvalid[p] && rlast[p] && !rready[p];
      if (rst_n && rvalid[p] && rready[p]) r_handshakes[p]++;
      if (rst_n && bvalid[p] && bready[p]) b_handshakes[p]++;
      if (rst_n && arvalid[p] && arready[p]) a_handshakes[p]++;
      if (rst_n && awvalid[p] && awready[p]) a_handshakes[p]++;
    end
  end

endmodule

bind tb_top pdc_tb_sys_probe #(
    .PORTS   (PORTS),
    .DQ_WIDTH(DQ_WIDTH)
) u_sys_probe (
    .clk          (clk),
    .rst_n        (sys_if.rst_n),
    .wrdata_en    (dfi_wrdata_en),
    .wrdata       (dfi_wrdata),
    .wrdata_mask  (dfi_wrdata_mask),
    .rddata_valid (dfi_rddata_valid),
    .rvalid       (rvalid),
    .rready       (rready),
    .rlast        (rlast),
    .bvalid       (bvalid),
    .bready       (bready),
    .arvalid      (arvalid),
    .arready      (arready),
    .awvalid      (awvalid),
    .awready      (awready),
    .busy_clocks  (u_phy.data_busy_clocks),
    .memory_clocks(u_phy.clocks)
);
