// =============================================================================
// pdc_axi_port.sv : AXI4 slave port with read and write buffers
// =============================================================================

module pdc_axi_port
  import pdc_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH,
    localparam int unsigned StrbWidth    = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic enable_i,
    input logic rt_i,

    // AXI write address
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [ ID_WIDTH-1:0] awid_i,
    input  logic [AddrWidth-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,
    input  logic                 awlock_i,
    input  logic [          3:0] awcache_i,
    input  logic [          2:0] awprot_i,
    input  logic [          3:0] awqos_i,

    // AXI write data
    input  logic                 wvalid_i,
    output logic                 wready_o,
    input  logic [DataWidth-1:0] wdata_i,
    input  logic [StrbWidth-1:0] wstrb_i,
    input  logic                 wlast_i,

    // AXI write response
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [ID_WIDTH-1:0] bid_o,
    output logic [         1:0] bresp_o,

    // AXI read address
    input  logic                 arvalid_i,
    output logic                 arready_o,
    input  logic [ ID_WIDTH-1:0] arid_i,
    input  logic [AddrWidth-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    input  logic [          2:0] arsize_i,
    input  logic [          1:0] arburst_i,
    input  logic                 arlock_i,
    input  logic [          3:0] arcache_i,
    input  logic [          2:0] arprot_i,
    input  logic [          3:0] arqos_i,

    // AXI read data
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output logic [ ID_WIDTH-1:0] rid_o,
    output logic [DataWidth-1:0] rdata_o,
    output logic [          1:0] rresp_o,
    output logic                 rlast_o,

    // Line requests to map_arb
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output rd_line_req_t rd_req_o,
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output wr_line_req_t wr_req_o,

    // Write buffer read by the datapath, data one clock after the enable
    input  logic                    wbuf_rd_en_i,
    input  logic [   SlotWidth-1:0] wbuf_rd_slot_i,
    input  logic [BeatIdxWidth-1:0] wbuf_rd_beat_i,
    output logic [   DataWidth-1:0] wbuf_rd_data_o,
    output logic [   StrbWidth-1:0] wbuf_rd_strb_o,
    input  logic                    wbuf_done_i,
    input  logic [   SlotWidth-1:0] wbuf_done_slot_i,

    // Read return, in the clock the beat is on the DFI
    input logic                    rbuf_wr_en_i,
    input logic [   SlotWidth-1:0] rbuf_wr_slot_i,
    input logic [BeatIdxWidth-1:0] rbuf_wr_beat_i,
    input logic [   DataWidth-1:0] rbuf_wr_data_i,

    // Statistics and errors
    input  logic        stats_clear_i,
    output port_stats_t stats_o,
    output logic        fixed_err_o
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Enable and FIXED error pulse
  // ===========================================================================

  logic enable_q;
  logic ar_fixed;
  logic aw_fixed;
  logic fixed_err_q;
  logic fixed_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      fixed_err_q  <= 1'b0;
      fixed_pend_q <= 1'b0;
    end else begin
      enable_q     <= enable_i;
      fixed_err_q  <= ar_fixed || aw_fixed || fixed_pend_q;
      fixed_pend_q <= ar_fixed && aw_fixed;
    end
  end

  // A FIXED AR and a FIXED AW in one clock give two pulses. Both address
  // channels pause for the clock of the second pulse.
  assign fixed_err_o = fixed_err_q;

  // ===========================================================================
  // Read side
  // ===========================================================================

  pdc_axi_port_rd #(
      .DQ_WIDTH    (DQ_WIDTH),
      .ID_WIDTH    (ID_WIDTH),
      .BUFFER_LINES(BUFFER_LINES)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_q),
      .stall_i       (fixed_pend_q),
      .rt_i          (rt_i),
      .rt_max_lines_i(cfg_i.rt_max_lines),
      .arvalid_i     (arvalid_i),
      .arready_o     (arready_o),
      .arid_i        (arid_i),
      .araddr_i      (araddr_i),
      .arlen_i       (arlen_i),
      .arsize_i      (arsize_i),
      .arburst_i     (arburst_i),
      .rvalid_o      (rvalid_o),
      .rready_i      (rready_i),
      .rid_o         (rid_o),
      .rdata_o       (rdata_o),
      .rresp_o       (rresp_o),
      .rlast_o       (rlast_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rbuf_wr_en_i  (rbuf_wr_en_i),
      .rbuf_wr_slot_i(rbuf_wr_slot_i),
      .rbuf_wr_beat_i(rbuf_wr_beat_i),
      .rbuf_wr_data_i(rbuf_wr_data_i),
      .stats_clear_i (stats_clear_i),
      .stats_o       (stats_o),
      .fixed_o       (ar_fixed)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  pdc_axi_port_wr #(
      .DQ_WIDTH    (DQ_WIDTH),
      .ID_WIDTH    (ID_WIDTH),
      .BUFFER_LINES(BUFFER_LINES)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_q),
      .stall_i         (fixed_pend_q),
      .awvalid_i       (awvalid_i),
      .awready_o       (awready_o),
      .awid_i          (awid_i),
      .awaddr_i        (awaddr_i),
      .awlen_i         (awlen_i),
      .awsize_i        (awsize_i),
      .awburst_i       (awburst_i),
      .wvalid_i        (wvalid_i),
      .wready_o        (wready_o),
      .wdata_i         (wdata_i),
      .wstrb_i         (wstrb_i),
      .wlast_i         (wlast_i),
      .bvalid_o        (bvalid_o),
      .bready_i        (bready_i),
      .bid_o           (bid_o),
      .bresp_o         (bresp_o),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wbuf_rd_en_i    (wbuf_rd_en_i),
      .wbuf_rd_slot_i  (wbuf_rd_slot_i),
      .wbuf_rd_beat_i  (wbuf_rd_beat_i),
      .wbuf_rd_data_o  (wbuf_rd_data_o),
      .wbuf_rd_strb_o  (wbuf_rd_strb_o),
      .wbuf_done_i     (wbuf_done_i),
      .wbuf_done_slot_i(wbuf_done_slot_i),
      .fixed_o         (aw_fixed)
  );

  // AxLOCK, AxCACHE, AxPROT and AxQOS do not change the service
  logic unused_attributes;
  assign unused_attributes = ^{awlock_i, awcache_i, awprot_i, awqos_i, arlock_i, arcache_i,
                               arprot_i, arqos_i, cfg_i};

  // ===========================================================================
  // AXI and request channel assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  function automatic logic crosses_4k(input logic [11:0] page_offset, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    logic [12:0] start;
    logic [20:0] stop;
    start = {1'b0, page_offset} & ~((13'd1 << size) - 13'd1);
    stop  = 21'(start) + (21'(len) + 21'd1) * (21'd1 << size);
    return (burst == 2'b01) && (stop > 21'd4096);
  endfunction

  function automatic logic wrap_legal(input logic [LineOffsetWidth-1:0] line_offset,
                                      input logic [7:0] len, input logic [2:0] size);
    logic len_ok;
    logic aligned;
    len_ok  = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    aligned = (line_offset & 6'((7'd1 << size) - 7'd1)) == '0;
    return len_ok && aligned;
  endfunction
`endif

  // Write address
  `PDC_ASSERT(AwValidHeld, awvalid_i && !awready_o |=> awvalid_i)
  `PDC_ASSERT(AwStable, awvalid_i && !awready_o |=> $stable({awid_i, awaddr_i, awlen_i, awsize_i,
                                                             awburst_i}))
  `PDC_ASSERT(AwSizeLegal, awvalid_i |-> 32'(awsize_i) <= $clog2(StrbWidth))
  `PDC_ASSERT(AwBurstLegal, awvalid_i |-> awburst_i != 2'b11)
  `PDC_ASSERT(AwWrapLegal, awvalid_i && awburst_i == 2'b10 |-> wrap_legal(
                           awaddr_i[LineOffsetWidth-1:0], awlen_i, awsize_i))
  `PDC_ASSERT(AwNo4kCross, awvalid_i |-> !crosses_4k(awaddr_i[11:0], awlen_i, awsize_i, awburst_i))
  `PDC_ASSERT(AwReadyOnlyEnabled, awready_o |-> enable_i)

  // Write data
  `PDC_ASSERT(WValidHeld, wvalid_i && !wready_o |=> wvalid_i)
  `PDC_ASSERT(WStable, wvalid_i && !wready_o |=> $stable({wdata_i, wstrb_i, wlast_i}))
  `PDC_ASSERT(WReadyOnlyEnabled, wready_o |-> enable_i)

  // Write response
  `PDC_ASSERT(BValidHeld, bvalid_o && !bready_i |=> bvalid_o)
  `PDC_ASSERT(BStable, bvalid_o && !bready_i |=> $stable({bid_o, bresp_o}))

  // Read address
  `PDC_ASSERT(ArValidHeld, arvalid_i && !arready_o |=> arvalid_i)
  `PDC_ASSERT(ArStable, arvalid_i && !arready_o |=> $stable({arid_i, araddr_i, arlen_i, arsize_i,
                                                             arburst_i}))
  `PDC_ASSERT(ArSizeLegal, arvalid_i |-> 32'(arsize_i) <= $clog2(StrbWidth))
  `PDC_ASSERT(ArBurstLegal, arvalid_i |-> arburst_i != 2'b11)
  `PDC_ASSERT(ArWrapLegal, arvalid_i && arburst_i == 2'b10 |-> wrap_legal(
                           araddr_i[LineOffsetWidth-1:0], arlen_i, arsize_i))
  `PDC_ASSERT(ArNo4kCross, arvalid_i |-> !crosses_4k(araddr_i[11:0], arlen_i, arsize_i, arburst_i))
  `PDC_ASSERT(ArReadyOnlyEnabled, arready_o |-> enable_i)

  // Read data
  `PDC_ASSERT(RValidHeld, rvalid_o && !rready_i |=> rvalid_o)
  `PDC_ASSERT(RStable, rvalid_o && !rready_i |=> $stable({rid_o, rdata_o, rresp_o, rlast_o}))

  // Line requests
  `PDC_ASSERT(RdReqHeld, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o)
  `PDC_ASSERT(RdReqStable, rd_req_valid_o && !rd_req_ready_i |=> $stable(rd_req_o))
  `PDC_ASSERT(WrReqHeld, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o)
  `PDC_ASSERT(WrReqStable, wr_req_valid_o && !wr_req_ready_i |=> $stable(wr_req_o))

  // Enable never falls outside reset
  `PDC_ASSERT(EnableSticky, enable_q |-> enable_i)

  `PDC_ASSERT_KNOWN(ArreadyKnown, arready_o)
  `PDC_ASSERT_KNOWN(AwreadyKnown, awready_o)
  `PDC_ASSERT_KNOWN(WreadyKnown, wready_o)
  `PDC_ASSERT_KNOWN(BvalidKnown, bvalid_o)
  `PDC_ASSERT_KNOWN(WrReqValidKnown, wr_req_valid_o)

endmodule
