// =============================================================================
// pdc_top.sv : Plasencia-DDRC top level
// =============================================================================

module pdc_top
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned DEVICE_WIDTH = 16,
    parameter  int unsigned RANKS        = 1,
    parameter  int unsigned QUEUE_DEPTH  = 32,
    parameter  int unsigned PORTS        = 4,
    parameter  int unsigned ID_WIDTH     = 4,
    parameter  int unsigned BUFFER_LINES = 32,
    parameter  int unsigned MERGE_SLOTS  = 4,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH,
    localparam int unsigned StrbWidth    = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 slave ports: write address
    input  logic [PORTS-1:0]                axi_awvalid_i,
    output logic [PORTS-1:0]                axi_awready_o,
    input  logic [PORTS-1:0][ ID_WIDTH-1:0] axi_awid_i,
    input  logic [PORTS-1:0][AddrWidth-1:0] axi_awaddr_i,
    input  logic [PORTS-1:0][          7:0] axi_awlen_i,
    input  logic [PORTS-1:0][          2:0] axi_awsize_i,
    input  logic [PORTS-1:0][          1:0] axi_awburst_i,
    input  logic [PORTS-1:0]                axi_awlock_i,
    input  logic [PORTS-1:0][          3:0] axi_awcache_i,
    input  logic [PORTS-1:0][          2:0] axi_awprot_i,
    input  logic [PORTS-1:0][          3:0] axi_awqos_i,

    // Write data
    input  logic [PORTS-1:0]                axi_wvalid_i,
    output logic [PORTS-1:0]                axi_wready_o,
    input  logic [PORTS-1:0][DataWidth-1:0] axi_wdata_i,
    input  logic [PORTS-1:0][StrbWidth-1:0] axi_wstrb_i,
    input  logic [PORTS-1:0]                axi_wlast_i,

    // Write response
    output logic [PORTS-1:0]               axi_bvalid_o,
    input  logic [PORTS-1:0]               axi_bready_i,
    output logic [PORTS-1:0][ID_WIDTH-1:0] axi_bid_o,
    output logic [PORTS-1:0][         1:0] axi_bresp_o,

    // Read address
    input  logic [PORTS-1:0]                axi_arvalid_i,
    output logic [PORTS-1:0]                axi_arready_o,
    input  logic [PORTS-1:0][ ID_WIDTH-1:0] axi_arid_i,
    input  logic [PORTS-1:0][AddrWidth-1:0] axi_araddr_i,
    input  logic [PORTS-1:0][          7:0] axi_arlen_i,
    input  logic [PORTS-1:0][          2:0] axi_arsize_i,
    input  logic [PORTS-1:0][          1:0] axi_arburst_i,
    input  logic [PORTS-1:0]                axi_arlock_i,
    input  logic [PORTS-1:0][          3:0] axi_arcache_i,
    input  logic [PORTS-1:0][          2:0] axi_arprot_i,
    input  logic [PORTS-1:0][          3:0] axi_arqos_i,

    // Read data
    output logic [PORTS-1:0]                axi_rvalid_o,
    input  logic [PORTS-1:0]                axi_rready_i,
    output logic [PORTS-1:0][ ID_WIDTH-1:0] axi_rid_o,
    output logic [PORTS-1:0][DataWidth-1:0] axi_rdata_o,
    output logic [PORTS-1:0][          1:0] axi_rresp_o,
    output logic [PORTS-1:0]                axi_rlast_o,

    // APB4 register port
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,

    // DFI command, one entry per phase
    output logic [Phases-1:0]                   dfi_act_n_o,
    output logic [Phases-1:0][DfiAddrWidth-1:0] dfi_address_o,
    output logic [Phases-1:0][   BankWidth-1:0] dfi_bank_o,
    output logic [Phases-1:0][     BgWidth-1:0] dfi_bg_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_cs_n_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_cke_o,
    output logic [Phases-1:0][       RANKS-1:0] dfi_odt_o,
    output logic                                dfi_reset_n_o,

    // DFI write data
    output logic [Phases-1:0]                 dfi_wrdata_en_o,
    output logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_wrdata_o,
    output logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_wrdata_mask_o,

    // DFI read data
    output logic [Phases-1:0]                 dfi_rddata_en_o,
    input  logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_rddata_i,
    input  logic [Phases-1:0]                 dfi_rddata_valid_i,
    input  logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_rddata_dbi_i,

    // DFI init handshake
    output logic dfi_init_start_o,
    input  logic dfi_init_complete_i,

    output logic irq_o
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Build checks
  // ===========================================================================

  `PDC_ASSERT_STATIC(DqWidthLegal, (DQ_WIDTH == 64 || DQ_WIDTH == 32 || DQ_WIDTH == 16) && DQ_WIDTH <= DqWidthMax)
  `PDC_ASSERT_STATIC(DeviceWidthLegal, DEVICE_WIDTH == 16 || DEVICE_WIDTH == 8)
  `PDC_ASSERT_STATIC(RanksLegal, RANKS == 1 || RANKS == 2)
  `PDC_ASSERT_STATIC(QueueDepthLegal, QUEUE_DEPTH >= 8 && QUEUE_DEPTH <= QueueDepthMax)
  `PDC_ASSERT_STATIC(PortsLegal, PORTS >= 1 && PORTS <= PortsMax)
  `PDC_ASSERT_STATIC(IdWidthLegal, ID_WIDTH >= 1 && ID_WIDTH <= pdc_axi_port_pkg::IdWidthMax)
  `PDC_ASSERT_STATIC(BufferLinesLegal, BUFFER_LINES >= 4 && BUFFER_LINES <= BufferLinesMax)
  `PDC_ASSERT_STATIC(MergeSlotsLegal, MERGE_SLOTS >= 1 && MERGE_SLOTS <= MergeSlotsMax)

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  cfg_t                                               cfg;
  ctrl_cmd_t                                          ctrl_cmd;
  maint_status_t                                      maint_status;
  sched_status_t                                      sched_status;
  legal_t                                             legal_now;
  legal_t                                             legal_next;
  dfi_ctrl_t                                          dfi_ctrl;

  // Port to map_arb
  logic          [          PORTS-1:0]                rd_req_valid;
  logic          [          PORTS-1:0]                rd_req_ready;
  rd_line_req_t  [          PORTS-1:0]                rd_req;
  logic          [          PORTS-1:0]                wr_req_valid;
  logic          [          PORTS-1:0]                wr_req_ready;
  wr_line_req_t  [          PORTS-1:0]                wr_req;

  // map_arb to sched
  logic                                               qreq_valid;
  queue_req_t                                         qreq;
  logic          [QueueCountWidth-1:0]                rq_count;
  logic          [QueueCountWidth-1:0]                wq_count;
  logic                                               wr_lookup_valid;
  dram_addr_t                                         wr_lookup;
  logic                                               wr_lookup_hit;

  // Maintenance
  logic                                               admit_en;
  logic                                               port_enable;
  logic          [       RanksMax-1:0]                rank_block;
  logic                                               maint_cmd_valid;
  dram_cmd_t                                          maint_cmd;
  logic                                               maint_cmd_ready;
  logic          [       RanksMax-1:0]                rank_idle;
  logic                                               queues_empty;

  // Issued commands, and the same commands on the DFI one clock later
  dram_cmd_t                                          row_cmd;
  dram_cmd_t                                          cas_cmd;
  dram_cmd_t                                          row_sent;
  dram_cmd_t                                          cas_sent;
  logic                                               rd_fifo_ready;
  logic                                               rd_inflight_empty;

  // Timing holds of the DFI command register
  hold_t                                              timing_hold;
  close_t                                             timing_close;
  logic          [       RanksMax-1:0][   Limits-1:0] faw_third_next;

  // Write data and read return
  logic                                               wr_fetch;
  tag_t                                               wr_fetch_tag;
  logic                                               wr_fetch_beat;
  logic          [      DataWidth-1:0]                wr_data;
  logic          [      StrbWidth-1:0]                wr_mask;
  logic                                               rd_valid;
  tag_t                                               rd_tag;
  logic                                               rd_beat;
  logic          [      DataWidth-1:0]                rd_data;
  logic          [      StrbWidth-1:0]                rd_dbi;
  logic                                               unexpected_rd;

  // Merge slots
  logic                                               merge_filled;
  logic          [  MergeIdxWidth-1:0]                merge_filled_slot;
  logic                                               merge_free;
  logic          [  MergeIdxWidth-1:0]                merge_free_slot;

  // Port buffers
  logic          [          PORTS-1:0]                wbuf_rd_en;
  logic          [      SlotWidth-1:0]                wbuf_rd_slot;
  logic          [   BeatIdxWidth-1:0]                wbuf_rd_beat;
  logic          [          PORTS-1:0][DataWidth-1:0] wbuf_rd_data;
  logic          [          PORTS-1:0][StrbWidth-1:0] wbuf_rd_strb;
  logic          [          PORTS-1:0]                wbuf_done;
  logic          [      SlotWidth-1:0]                wbuf_done_slot;
  logic          [          PORTS-1:0]                rbuf_wr_en;
  logic          [      SlotWidth-1:0]                rbuf_wr_slot;
  logic          [   BeatIdxWidth-1:0]                rbuf_wr_beat;
  logic          [      DataWidth-1:0]                rbuf_wr_data;

  // Statistics
  port_stats_t   [          PORTS-1:0]                port_stats;
  logic          [          PORTS-1:0]                stats_clear;
  logic          [          PORTS-1:0]                fixed_err;

  // ===========================================================================
  // AXI ports
  // ===========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic port_rt;

    assign port_rt = cfg.rt_en && (int'(cfg.rt_port) == p);

    pdc_axi_port #(
        .DQ_WIDTH    (DQ_WIDTH),
        .ID_WIDTH    (ID_WIDTH),
        .BUFFER_LINES(BUFFER_LINES)
    ) u_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_i           (cfg),
        .enable_i        (port_enable),
        .rt_i            (port_rt),
        .awvalid_i       (axi_awvalid_i[p]),
        .awready_o       (axi_awready_o[p]),
        .awid_i          (axi_awid_i[p]),
        .awaddr_i        (axi_awaddr_i[p]),
        .awlen_i         (axi_awlen_i[p]),
        .awsize_i        (axi_awsize_i[p]),
        .awburst_i       (axi_awburst_i[p]),
        .awlock_i        (axi_awlock_i[p]),
        .awcache_i       (axi_awcache_i[p]),
        .awprot_i        (axi_awprot_i[p]),
        .awqos_i         (axi_awqos_i[p]),
        .wvalid_i        (axi_wvalid_i[p]),
        .wready_o        (axi_wready_o[p]),
        .wdata_i         (axi_wdata_i[p]),
        .wstrb_i         (axi_wstrb_i[p]),
        .wlast_i         (axi_wlast_i[p]),
        .bvalid_o        (axi_bvalid_o[p]),
        .bready_i        (axi_bready_i[p]),
        .bid_o           (axi_bid_o[p]),
        .bresp_o         (axi_bresp_o[p]),
        .arvalid_i       (axi_arvalid_i[p]),
        .arready_o       (axi_arready_o[p]),
        .arid_i          (axi_arid_i[p]),
        .araddr_i        (axi_araddr_i[p]),
        .arlen_i         (axi_arlen_i[p]),
        .arsize_i        (axi_arsize_i[p]),
        .arburst_i       (axi_arburst_i[p]),
        .arlock_i        (axi_arlock_i[p]),
        .arcache_i       (axi_arcache_i[p]),
        .arprot_i        (axi_arprot_i[p]),
        .arqos_i         (axi_arqos_i[p]),
        .rvalid_o        (axi_rvalid_o[p]),
        .rready_i        (axi_rready_i[p]),
        .rid_o           (axi_rid_o[p]),
        .rdata_o         (axi_rdata_o[p]),
        .rresp_o         (axi_rresp_o[p]),
        .rlast_o         (axi_rlast_o[p]),
        .rd_req_valid_o  (rd_req_valid[p]),
        .rd_req_ready_i  (rd_req_ready[p]),
        .rd_req_o        (rd_req[p]),
        .wr_req_valid_o  (wr_req_valid[p]),
        .wr_req_ready_i  (wr_req_ready[p]),
        .wr_req_o        (wr_req[p]),
        .wbuf_rd_en_i    (wbuf_rd_en[p]),
        .wbuf_rd_slot_i  (wbuf_rd_slot),
        .wbuf_rd_beat_i  (wbuf_rd_beat),
        .wbuf_rd_data_o  (wbuf_rd_data[p]),
        .wbuf_rd_strb_o  (wbuf_rd_strb[p]),
        .wbuf_done_i     (wbuf_done[p]),
        .wbuf_done_slot_i(wbuf_done_slot),
        .rbuf_wr_en_i    (rbuf_wr_en[p]),
        .rbuf_wr_slot_i  (rbuf_wr_slot),
        .rbuf_wr_beat_i  (rbuf_wr_beat),
        .rbuf_wr_data_i  (rbuf_wr_data),
        .stats_clear_i   (stats_clear[p]),
        .stats_o         (port_stats[p]),
        .fixed_err_o     (fixed_err[p])
    );
  end

  // ===========================================================================
  // Arbitration and map
  // ===========================================================================

  pdc_map_arb #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .PORTS       (PORTS)
  ) u_map_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .admit_en_i       (admit_en),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req),
      .wr_req_valid_i   (wr_req_valid),
      .wr_req_ready_o   (wr_req_ready),
      .wr_req_i         (wr_req),
      .qreq_valid_o     (qreq_valid),
      .qreq_o           (qreq),
      .rq_count_i       (rq_count),
      .wq_count_i       (wq_count),
      .wr_lookup_valid_o(wr_lookup_valid),
      .wr_lookup_o      (wr_lookup),
      .wr_lookup_hit_i  (wr_lookup_hit),
      .cas_cmd_i        (cas_cmd)
  );

  // ===========================================================================
  // Scheduler and timing
  // ===========================================================================

  pdc_sched #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .MERGE_SLOTS (MERGE_SLOTS)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .qreq_valid_i       (qreq_valid),
      .qreq_i             (qreq),
      .rq_count_o         (rq_count),
      .wq_count_o         (wq_count),
      .wr_lookup_valid_i  (wr_lookup_valid),
      .wr_lookup_i        (wr_lookup),
      .wr_lookup_hit_o    (wr_lookup_hit),
      .legal_now_i        (legal_now),
      .legal_next_i       (legal_next),
      .rank_block_i       (rank_block),
      .maint_cmd_valid_i  (maint_cmd_valid),
      .maint_cmd_i        (maint_cmd),
      .maint_cmd_ready_o  (maint_cmd_ready),
      .rank_idle_o        (rank_idle),
      .queues_empty_o     (queues_empty),
      .rd_fifo_ready_i    (rd_fifo_ready),
      .merge_filled_i     (merge_filled),
      .merge_filled_slot_i(merge_filled_slot),
      .merge_free_i       (merge_free),
      .merge_free_slot_i  (merge_free_slot),
      .row_cmd_o          (row_cmd),
      .cas_cmd_o          (cas_cmd),
      .status_o           (sched_status)
  );

  pdc_timing #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .row_cmd_i       (row_sent),
      .cas_cmd_i       (cas_sent),
      .hold_i          (timing_hold),
      .close_o         (timing_close),
      .faw_third_next_o(faw_third_next),
      .legal_now_o     (legal_now),
      .legal_next_o    (legal_next)
  );

  // ===========================================================================
  // Maintenance
  // ===========================================================================

  pdc_maint #(
      .RANKS(RANKS)
  ) u_maint (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .ctrl_i             (ctrl_cmd),
      .status_o           (maint_status),
      .dfi_ctrl_o         (dfi_ctrl),
      .dfi_init_complete_i(dfi_init_complete_i),
      .admit_en_o         (admit_en),
      .port_enable_o      (port_enable),
      .rank_block_o       (rank_block),
      .maint_cmd_valid_o  (maint_cmd_valid),
      .maint_cmd_o        (maint_cmd),
      .maint_cmd_ready_i  (maint_cmd_ready),
      .rank_idle_i        (rank_idle),
      .queues_empty_i     (queues_empty),
      .rd_inflight_empty_i(rd_inflight_empty),
      .legal_now_i        (legal_now)
  );

  // ===========================================================================
  // Datapath and DFI
  // ===========================================================================

  pdc_datapath #(
      .DQ_WIDTH   (DQ_WIDTH),
      .PORTS      (PORTS),
      .MERGE_SLOTS(MERGE_SLOTS)
  ) u_datapath (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .wr_fetch_i         (wr_fetch),
      .wr_fetch_tag_i     (wr_fetch_tag),
      .wr_fetch_beat_i    (wr_fetch_beat),
      .wr_data_o          (wr_data),
      .wr_mask_o          (wr_mask),
      .rd_valid_i         (rd_valid),
      .rd_tag_i           (rd_tag),
      .rd_beat_i          (rd_beat),
      .rd_data_i          (rd_data),
      .rd_dbi_i           (rd_dbi),
      .wbuf_rd_en_o       (wbuf_rd_en),
      .wbuf_rd_slot_o     (wbuf_rd_slot),
      .wbuf_rd_beat_o     (wbuf_rd_beat),
      .wbuf_rd_data_i     (wbuf_rd_data),
      .wbuf_rd_strb_i     (wbuf_rd_strb),
      .wbuf_done_o        (wbuf_done),
      .wbuf_done_slot_o   (wbuf_done_slot),
      .rbuf_wr_en_o       (rbuf_wr_en),
      .rbuf_wr_slot_o     (rbuf_wr_slot),
      .rbuf_wr_beat_o     (rbuf_wr_beat),
      .rbuf_wr_data_o     (rbuf_wr_data),
      .merge_filled_o     (merge_filled),
      .merge_filled_slot_o(merge_filled_slot),
      .merge_free_o       (merge_free),
      .merge_free_slot_o  (merge_free_slot)
  );

  pdc_dfi #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_dfi (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .row_cmd_i          (row_cmd),
      .cas_cmd_i          (cas_cmd),
      .dfi_ctrl_i         (dfi_ctrl),
      .row_sent_o         (row_sent),
      .cas_sent_o         (cas_sent),
      .close_i            (timing_close),
      .faw_third_ok_i     (faw_third_next),
      .hold_o             (timing_hold),
      .rd_fifo_ready_o    (rd_fifo_ready),
      .rd_inflight_empty_o(rd_inflight_empty),
      .wr_fetch_o         (wr_fetch),
      .wr_fetch_tag_o     (wr_fetch_tag),
      .wr_fetch_beat_o    (wr_fetch_beat),
      .wr_data_i          (wr_data),
      .wr_mask_i          (wr_mask),
      .rd_valid_o         (rd_valid),
      .rd_tag_o           (rd_tag),
      .rd_beat_o          (rd_beat),
      .rd_data_o          (rd_data),
      .rd_dbi_o           (rd_dbi),
      .unexpected_rd_o    (unexpected_rd),
      .dfi_act_n_o        (dfi_act_n_o),
      .dfi_address_o      (dfi_address_o),
      .dfi_bank_o         (dfi_bank_o),
      .dfi_bg_o           (dfi_bg_o),
      .dfi_cs_n_o         (dfi_cs_n_o),
      .dfi_cke_o          (dfi_cke_o),
      .dfi_odt_o          (dfi_odt_o),
      .dfi_reset_n_o      (dfi_reset_n_o),
      .dfi_wrdata_en_o    (dfi_wrdata_en_o),
      .dfi_wrdata_o       (dfi_wrdata_o),
      .dfi_wrdata_mask_o  (dfi_wrdata_mask_o),
      .dfi_rddata_en_o    (dfi_rddata_en_o),
      .dfi_rddata_i       (dfi_rddata_i),
      .dfi_rddata_valid_i (dfi_rddata_valid_i),
      .dfi_rddata_dbi_i   (dfi_rddata_dbi_i),
      .dfi_init_start_o   (dfi_init_start_o),
      .dfi_init_complete_i(dfi_init_complete_i)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  pdc_csr #(
      .DQ_WIDTH    (DQ_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .PORTS       (PORTS),
      .BUFFER_LINES(BUFFER_LINES)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (apb_psel_i),
      .penable_i      (apb_penable_i),
      .pwrite_i       (apb_pwrite_i),
      .paddr_i        (apb_paddr_i),
      .pwdata_i       (apb_pwdata_i),
      .pstrb_i        (apb_pstrb_i),
      .pprot_i        (apb_pprot_i),
      .pready_o       (apb_pready_o),
      .prdata_o       (apb_prdata_o),
      .pslverr_o      (apb_pslverr_o),
      .cfg_o          (cfg),
      .ctrl_o         (ctrl_cmd),
      .maint_status_i (maint_status),
      .sched_status_i (sched_status),
      .port_stats_i   (port_stats),
      .stats_clear_o  (stats_clear),
      .unexpected_rd_i(unexpected_rd),
      .fixed_err_i    (fixed_err),
      .irq_o          (irq_o)
  );

endmodule
