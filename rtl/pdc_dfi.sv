// =============================================================================
// pdc_dfi.sv : DFI 1:2 command, write-data and read-capture timing
// =============================================================================

module pdc_dfi
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter  int unsigned DQ_WIDTH     = 64,
    parameter  int unsigned DEVICE_WIDTH = 16,
    parameter  int unsigned RANKS        = 1,
    localparam int unsigned DataWidth    = 4 * DQ_WIDTH,
    localparam int unsigned MaskWidth    = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Issued commands and maintenance levels
    input  dram_cmd_t row_cmd_i,
    input  dram_cmd_t cas_cmd_i,
    input  dfi_ctrl_t dfi_ctrl_i,
    output logic      rd_fifo_ready_o,
    output logic      rd_inflight_empty_o,

    // Commands on the DFI this clock, and their timing holds
    output dram_cmd_t                            row_sent_o,
    output dram_cmd_t                            cas_sent_o,
    input  close_t                               close_i,
    input  logic      [RanksMax-1:0][Limits-1:0] faw_third_ok_i,
    output hold_t                                hold_o,

    // Write data from the datapath
    output logic                 wr_fetch_o,
    output tag_t                 wr_fetch_tag_o,
    output logic                 wr_fetch_beat_o,
    input  logic [DataWidth-1:0] wr_data_i,
    input  logic [MaskWidth-1:0] wr_mask_i,

    // Captured read data to the datapath
    output logic                 rd_valid_o,
    output tag_t                 rd_tag_o,
    output logic                 rd_beat_o,
    output logic [DataWidth-1:0] rd_data_o,
    output logic [MaskWidth-1:0] rd_dbi_o,
    output logic                 unexpected_rd_o,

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
    input  logic dfi_init_complete_i
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // Delay lines are sized for the largest register values: tphy_wrlat 63,
  // tphy_wrdata 15, trddata_en 63 and CL 63 with read DBI.
  localparam int unsigned EnableLineLength = 34;
  localparam int unsigned FetchLineLength = 37;
  localparam int unsigned EnableTapWidth = $clog2(EnableLineLength);
  localparam int unsigned FetchTapWidth = $clog2(FetchLineLength);
  localparam int unsigned OffsetWidth = 8;
  localparam int unsigned DataClocks = 4;
  localparam int unsigned OdtClocks = 6;
  localparam logic [OffsetWidth-1:0] OdtLead = OffsetWidth'(2'd2);
  localparam logic [OffsetWidth-1:0] DbiClocks = OffsetWidth'(2'd2);

  // RAS_n, CAS_n and WE_n share the address pins with the row
  localparam int unsigned AddrRas = 16;
  localparam int unsigned AddrCas = 15;
  localparam int unsigned AddrWe = 14;
  localparam int unsigned AddrBurst = 12;
  localparam int unsigned AddrAutoPre = 10;

  `PDC_ASSERT_STATIC(FetchLeadHasCapture, WrFetchLead >= 2)

  typedef struct packed {
    logic                    act_n;
    logic [DfiAddrWidth-1:0] address;
    logic [BankWidth-1:0]    bank;
    logic [BgWidth-1:0]      bg;
    logic [RANKS-1:0]        cs_n;
  } dfi_cmd_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } fetch_entry_t;

  localparam dfi_cmd_t Deselect = '{act_n: 1'b1, address: '0, bank: '0, bg: '0, cs_n: '1};

  function automatic dfi_cmd_t encode(
      input logic valid, input cmd_op_e op, input logic [RankWidth-1:0] rank,
      input logic [BgWidth-1:0] bg, input logic [BankWidth-1:0] bank,
      input logic [RowWidth-1:0] addr);
    dfi_cmd_t enc;
    logic     selected;

    enc      = Deselect;
    selected = valid;
    case (op)
      CMD_ACT: begin
        enc.act_n   = 1'b0;
        enc.address = DfiAddrWidth'(addr);
        enc.bank    = bank;
        enc.bg      = bg;
      end
      CMD_MRS: begin
        enc.address[MrWidth-1:0] = addr[MrWidth-1:0];
        enc.bank                 = bank;
        enc.bg[0]                = bg[0];
      end
      CMD_REF, CMD_SRE: begin
        enc.address[AddrWe] = 1'b1;
      end
      CMD_PRE: begin
        enc.address[AddrCas] = 1'b1;
        enc.bank             = bank;
        enc.bg               = bg;
      end
      CMD_PREA: begin
        enc.address[AddrCas]     = 1'b1;
        enc.address[AddrAutoPre] = 1'b1;
      end
      CMD_WR, CMD_RD: begin
        enc.address[ColWidth-1:0] = addr[ColWidth-1:0];
        enc.address[AddrRas]      = 1'b1;
        enc.address[AddrWe]       = (op == CMD_RD);
        enc.address[AddrBurst]    = 1'b1;
        enc.bank                  = bank;
        enc.bg                    = bg;
      end
      CMD_ZQCL, CMD_ZQCS: begin
        enc.address[AddrRas]     = 1'b1;
        enc.address[AddrCas]     = 1'b1;
        enc.address[AddrAutoPre] = (op == CMD_ZQCL);
      end
      CMD_NOP, CMD_SRX: begin
        selected = 1'b0;
      end
      default: begin
        selected = 1'b0;
      end
    endcase

    for (int unsigned r = 0; r < RANKS; r++) begin
      enc.cs_n[r] = !(selected && (rank == RankWidth'(r)));
    end
    return enc;
  endfunction

  // The CAS slot holds only RD and WR, so its pins need no op decode
  function automatic dfi_cmd_t encode_cas(
      input logic [RankWidth-1:0] rank, input logic [BgWidth-1:0] bg,
      input logic [BankWidth-1:0] bank, input logic read, input logic [ColWidth-1:0] col);
    dfi_cmd_t enc;

    enc                       = Deselect;
    enc.address[ColWidth-1:0] = col;
    enc.address[AddrRas]      = 1'b1;
    enc.address[AddrWe]       = read;
    enc.address[AddrBurst]    = 1'b1;
    enc.bank                  = bank;
    enc.bg                    = bg;
    for (int unsigned r = 0; r < RANKS; r++) begin
      enc.cs_n[r] = (rank != RankWidth'(r));
    end
    return enc;
  endfunction

  function automatic logic [EnableTapWidth-1:0] enable_tap(input logic [OffsetWidth-1:0] offset);
    logic [OffsetWidth-1:0] half;

    half = offset >> 1;
    return (half > OffsetWidth'(EnableLineLength - 1)) ? EnableTapWidth'(EnableLineLength - 1) :
        EnableTapWidth'(half);
  endfunction

  // ===========================================================================
  // Static latency offsets
  // ===========================================================================

  // Offsets count memory clocks from phase 0 of the clock in which the CAS is
  // on the DFI. They are registered and take effect one clock after a change,
  // which is safe because their registers are static while commands flow.
  logic                      wr_phase;
  logic                      rd_phase;
  logic [   OffsetWidth-1:0] read_latency;
  logic [   OffsetWidth-1:0] wr_data_offset;
  logic [   OffsetWidth-1:0] wr_data_clock;
  logic [   OffsetWidth-1:0] wr_en_offset;
  logic [   OffsetWidth-1:0] rd_en_offset;
  logic [   OffsetWidth-1:0] odt_wr_offset;
  logic [   OffsetWidth-1:0] odt_rd_offset;
  logic [ FetchTapWidth-1:0] fetch_tap;
  logic [ FetchTapWidth-1:0] fetch_tap_q;
  logic [EnableTapWidth-1:0] wr_en_tap_q;
  logic [EnableTapWidth-1:0] rd_en_tap_q;
  logic [EnableTapWidth-1:0] odt_wr_tap_q;
  logic [EnableTapWidth-1:0] odt_rd_tap_q;
  logic                      wr_en_odd_q;
  logic                      rd_en_odd_q;
  logic                      odt_wr_odd_q;
  logic                      odt_rd_odd_q;

  always_comb begin
    wr_phase = cfg_i.tphy_wrlat[0] ^ cfg_i.tphy_wrdata[0];
    rd_phase = cfg_i.trddata_en[0];
    read_latency = OffsetWidth'(cfg_i.cl) + (cfg_i.rd_dbi_en ? DbiClocks : '0);
    wr_data_offset = OffsetWidth'(wr_phase) + OffsetWidth'(cfg_i.tphy_wrlat) +
        OffsetWidth'(cfg_i.tphy_wrdata);
    wr_en_offset = OffsetWidth'(wr_phase) + OffsetWidth'(cfg_i.tphy_wrlat);
    rd_en_offset   = OffsetWidth'(rd_phase) + OffsetWidth'(cfg_i.trddata_en) +
        (cfg_i.rd_dbi_en ? DbiClocks : '0);

    // ODT rises two memory clocks ahead of the data burst
    odt_wr_offset = OffsetWidth'(wr_phase) + OffsetWidth'(cfg_i.cwl);
    odt_wr_offset = (odt_wr_offset >= OdtLead) ? odt_wr_offset - OdtLead : '0;
    odt_rd_offset = OffsetWidth'(rd_phase) + read_latency;
    odt_rd_offset = (odt_rd_offset >= OdtLead) ? odt_rd_offset - OdtLead : '0;

    // Beat 0 is fetched WrFetchLead clocks ahead of its DFI clock
    wr_data_clock = wr_data_offset >> 1;
    if (wr_data_clock < OffsetWidth'(WrFetchLead)) begin
      fetch_tap = '0;
    end else if (wr_data_clock - OffsetWidth'(WrFetchLead) > OffsetWidth'(FetchLineLength - 1)) begin
      fetch_tap = FetchTapWidth'(FetchLineLength - 1);
    end else begin
      fetch_tap = FetchTapWidth'(wr_data_clock - OffsetWidth'(WrFetchLead));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_tap_q  <= '0;
      wr_en_tap_q  <= '0;
      rd_en_tap_q  <= '0;
      odt_wr_tap_q <= '0;
      odt_rd_tap_q <= '0;
      wr_en_odd_q  <= 1'b0;
      rd_en_odd_q  <= 1'b0;
      odt_wr_odd_q <= 1'b0;
      odt_rd_odd_q <= 1'b0;
    end else begin
      fetch_tap_q  <= fetch_tap;
      wr_en_tap_q  <= enable_tap(wr_en_offset);
      rd_en_tap_q  <= enable_tap(rd_en_offset);
      odt_wr_tap_q <= enable_tap(odt_wr_offset);
      odt_rd_tap_q <= enable_tap(odt_rd_offset);
      wr_en_odd_q  <= wr_en_offset[0];
      rd_en_odd_q  <= rd_en_offset[0];
      odt_wr_odd_q <= odt_wr_offset[0];
      odt_rd_odd_q <= odt_rd_offset[0];
    end
  end

  // ===========================================================================
  // Command encoding
  // ===========================================================================

  dfi_cmd_t                          row_enc;
  dfi_cmd_t                          cas_enc;
  dfi_cmd_t  [Phases-1:0]            cmd_d;
  dfi_cmd_t  [Phases-1:0]            cmd_q;
  dram_cmd_t                         row_q;
  dram_cmd_t                         cas_q;
  logic      [Phases-1:0][RANKS-1:0] cke_d;
  logic      [Phases-1:0][RANKS-1:0] cke_q;
  logic      [Phases-1:0][RANKS-1:0] odt_q;
  logic                              reset_n_q;
  logic                              init_start_q;

  always_comb begin
    row_enc = encode(
      row_cmd_i.valid,
      row_cmd_i.op,
      row_cmd_i.rank,
      row_cmd_i.bg,
      row_cmd_i.bank,
      row_cmd_i.addr[RowWidth-1:0]
    );
    cas_enc = encode_cas(cas_cmd_i.rank, cas_cmd_i.bg, cas_cmd_i.bank, !cas_cmd_i.op[0],
                         cas_cmd_i.addr[ColWidth-1:0]);
    for (int unsigned p = 0; p < Phases; p++) begin
      if (row_cmd_i.valid && (row_cmd_i.phase == p[0])) begin
        cmd_d[p] = row_enc;
      end else if (cas_cmd_i.valid && (cas_cmd_i.phase == p[0])) begin
        cmd_d[p] = cas_enc;
      end else begin
        cmd_d[p] = Deselect;
      end
    end
  end

  // The timing holds are part of the command register, decoded by the
  // tracker's own rules
  pdc_timing_hold #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .close_i       (close_i),
      .faw_third_ok_i(faw_third_ok_i),
      .row_cmd_i     (row_cmd_i),
      .cas_cmd_i     (cas_cmd_i),
      .hold_o        (hold_o)
  );

  // CKE follows the maintenance level, except that SRE drops it and SRX
  // raises it on the command's own phase. The maintenance unit moves its
  // level one clock later, while the command sits in the command register,
  // so the register command holds the level for that clock.
  always_comb begin
    for (int unsigned r = 0; r < RANKS; r++) begin
      logic level;
      logic entered;
      logic exited;

      level = dfi_ctrl_i.cke[r];
      if (row_q.valid && (row_q.rank == RankWidth'(r))) begin
        if (row_q.op == CMD_SRE) level = 1'b0;
        if (row_q.op == CMD_SRX) level = 1'b1;
      end

      entered = 1'b0;
      exited  = 1'b0;
      for (int unsigned p = 0; p < Phases; p++) begin
        if (row_cmd_i.valid && (row_cmd_i.phase == p[0]) && (row_cmd_i.rank == RankWidth'(r))) begin
          entered = entered || (row_cmd_i.op == CMD_SRE);
          exited  = exited || (row_cmd_i.op == CMD_SRX);
        end
        cke_d[p][r] = entered ? 1'b0 : exited ? 1'b1 : level;
      end
    end
  end

  // ===========================================================================
  // Write data timing
  // ===========================================================================

  logic                                               wr_now;
  logic                                               rd_now;
  logic                                               wr_sent;
  logic                                               rd_sent;
  logic         [         Phases-1:0]                 wr_en_next;
  logic         [         Phases-1:0]                 rd_en_next;
  logic         [         Phases-1:0][     RANKS-1:0] odt_wr_next;
  logic         [         Phases-1:0][     RANKS-1:0] odt_rd_next;
  logic         [          RANKS-1:0]                 odt_wr_now;
  logic         [          RANKS-1:0]                 odt_rd_now;
  logic         [          RANKS-1:0]                 odt_wr_ranks;
  logic         [          RANKS-1:0]                 odt_rd_ranks;
  fetch_entry_t [FetchLineLength-1:0]                 fetch_line_d;
  fetch_entry_t [FetchLineLength-1:0]                 fetch_line_q;
  logic                                               fetch_beat1_q;
  tag_t                                               fetch_beat1_tag_q;
  logic         [    WrFetchLead-2:0]                 capture_q;
  logic         [         Phases-1:0]                 wrdata_en_q;
  logic         [         Phases-1:0][2*DQ_WIDTH-1:0] wrdata_q;
  logic         [         Phases-1:0][DQ_WIDTH/4-1:0] wrdata_mask_q;
  logic         [         Phases-1:0]                 rddata_en_q;

  // The CAS slot holds only RD and WR, which differ in op bit 0. The chosen
  // command reaches only what must change on its own DFI clock, and every
  // later window starts from the command register.
  assign wr_now  = cas_cmd_i.valid && cas_cmd_i.op[0];
  assign rd_now  = cas_cmd_i.valid && !cas_cmd_i.op[0];
  assign wr_sent = cas_q.valid && cas_q.op[0];
  assign rd_sent = cas_q.valid && !cas_q.op[0];

  // Fetch line, entered one clock early from the chosen WRITE at tap 0
  always_comb begin
    for (int unsigned i = 0; i < FetchLineLength; i++) begin
      fetch_line_d[i] = (i + 1 < FetchLineLength) ? fetch_line_q[i+1] : '0;
      if (wr_sent && (32'(fetch_tap_q) == i + 1)) begin
        fetch_line_d[i] = '{valid: 1'b1, tag: cas_q.tag};
      end
    end
    if (wr_now && (fetch_tap_q == '0)) begin
      fetch_line_d[0] = '{valid: 1'b1, tag: cas_cmd_i.tag};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_line_q      <= '0;
      fetch_beat1_q     <= 1'b0;
      fetch_beat1_tag_q <= '0;
      capture_q         <= '0;
    end else begin
      fetch_line_q      <= fetch_line_d;
      fetch_beat1_q     <= fetch_line_q[0].valid;
      fetch_beat1_tag_q <= fetch_line_q[0].tag;
      capture_q[0]      <= wr_fetch_o;
      for (int unsigned i = 1; i < WrFetchLead - 1; i++) begin
        capture_q[i] <= capture_q[i-1];
      end
    end
  end

  assign wr_fetch_o = fetch_line_q[0].valid || fetch_beat1_q;
  assign wr_fetch_tag_o = fetch_beat1_q ? fetch_beat1_tag_q : fetch_line_q[0].tag;
  assign wr_fetch_beat_o = fetch_beat1_q;

  // Enable and ODT windows
  assign odt_wr_now = cas_cmd_i.rank[0] ? cfg_i.odt_wr_rank1[RANKS-1:0] :
      cfg_i.odt_wr_rank0[RANKS-1:0];
  assign odt_rd_now = cas_cmd_i.rank[0] ? cfg_i.odt_rd_rank1[RANKS-1:0] :
      cfg_i.odt_rd_rank0[RANKS-1:0];
  assign odt_wr_ranks = cas_q.rank[0] ? cfg_i.odt_wr_rank1[RANKS-1:0] :
      cfg_i.odt_wr_rank0[RANKS-1:0];
  assign odt_rd_ranks = cas_q.rank[0] ? cfg_i.odt_rd_rank1[RANKS-1:0] :
      cfg_i.odt_rd_rank0[RANKS-1:0];

  pdc_dfi_window #(
      .Length      (EnableLineLength),
      .WindowClocks(DataClocks),
      .Width       (1)
  ) u_wr_en_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (wr_now),
      .start_data_i(1'b1),
      .load_i      (wr_sent),
      .data_i      (1'b1),
      .tap_i       (wr_en_tap_q),
      .odd_i       (wr_en_odd_q),
      .next_o      (wr_en_next)
  );

  pdc_dfi_window #(
      .Length      (EnableLineLength),
      .WindowClocks(DataClocks),
      .Width       (1)
  ) u_rd_en_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (rd_now),
      .start_data_i(1'b1),
      .load_i      (rd_sent),
      .data_i      (1'b1),
      .tap_i       (rd_en_tap_q),
      .odd_i       (rd_en_odd_q),
      .next_o      (rd_en_next)
  );

  pdc_dfi_window #(
      .Length      (EnableLineLength),
      .WindowClocks(OdtClocks),
      .Width       (RANKS)
  ) u_odt_wr_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (wr_now),
      .start_data_i(odt_wr_now),
      .load_i      (wr_sent),
      .data_i      (odt_wr_ranks),
      .tap_i       (odt_wr_tap_q),
      .odd_i       (odt_wr_odd_q),
      .next_o      (odt_wr_next)
  );

  pdc_dfi_window #(
      .Length      (EnableLineLength),
      .WindowClocks(OdtClocks),
      .Width       (RANKS)
  ) u_odt_rd_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (rd_now),
      .start_data_i(odt_rd_now),
      .load_i      (rd_sent),
      .data_i      (odt_rd_ranks),
      .tap_i       (odt_rd_tap_q),
      .odd_i       (odt_rd_odd_q),
      .next_o      (odt_rd_next)
  );

  // ===========================================================================
  // DFI output registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        cmd_q[p] <= Deselect;
      end
      row_q        <= '0;
      cas_q        <= '0;
      cke_q        <= '0;
      odt_q        <= '0;
      reset_n_q    <= 1'b0;
      init_start_q <= 1'b0;
      wrdata_en_q  <= '0;
      rddata_en_q  <= '0;
    end else begin
      cmd_q        <= cmd_d;
      row_q        <= row_cmd_i;
      cas_q        <= cas_cmd_i;
      cke_q        <= cke_d;
      odt_q        <= odt_wr_next | odt_rd_next;
      reset_n_q    <= dfi_ctrl_i.dram_reset_n;
      init_start_q <= dfi_ctrl_i.init_start;
      wrdata_en_q  <= wr_en_next;
      rddata_en_q  <= rd_en_next;
    end
  end

  // Write data is loaded WrFetchLead - 1 clocks after its fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrdata_q      <= '0;
      wrdata_mask_q <= '0;
    end else if (capture_q[WrFetchLead-2]) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        wrdata_q[p]      <= wr_data_i[p*2*DQ_WIDTH+:2*DQ_WIDTH];
        wrdata_mask_q[p] <= wr_mask_i[p*DQ_WIDTH/4+:DQ_WIDTH/4];
      end
    end
  end

  for (genvar p = 0; p < Phases; p++) begin : g_phase
    assign dfi_act_n_o[p]   = cmd_q[p].act_n;
    assign dfi_address_o[p] = cmd_q[p].address;
    assign dfi_bank_o[p]    = cmd_q[p].bank;
    assign dfi_bg_o[p]      = cmd_q[p].bg;
    assign dfi_cs_n_o[p]    = cmd_q[p].cs_n;
  end

  assign row_sent_o        = row_q;
  assign cas_sent_o        = cas_q;
  assign dfi_cke_o         = cke_q;
  assign dfi_odt_o         = odt_q;
  assign dfi_reset_n_o     = reset_n_q;
  assign dfi_init_start_o  = init_start_q;
  assign dfi_wrdata_en_o   = wrdata_en_q;
  assign dfi_wrdata_o      = wrdata_q;
  assign dfi_wrdata_mask_o = wrdata_mask_q;
  assign dfi_rddata_en_o   = rddata_en_q;

  // ===========================================================================
  // Read capture and in-flight tags
  // ===========================================================================

  pdc_dfi_rd #(
      .DQ_WIDTH(DQ_WIDTH)
  ) u_rd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_issue_i         (rd_now),
      .rd_issue_tag_i     (cas_cmd_i.tag),
      .rd_fifo_ready_o    (rd_fifo_ready_o),
      .rd_inflight_empty_o(rd_inflight_empty_o),
      .rd_valid_o         (rd_valid_o),
      .rd_tag_o           (rd_tag_o),
      .rd_beat_o          (rd_beat_o),
      .rd_data_o          (rd_data_o),
      .rd_dbi_o           (rd_dbi_o),
      .unexpected_rd_o    (unexpected_rd_o),
      .dfi_rddata_i       (dfi_rddata_i),
      .dfi_rddata_valid_i (dfi_rddata_valid_i),
      .dfi_rddata_dbi_i   (dfi_rddata_dbi_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(OneCommandPerPhase,
              !(row_cmd_i.valid && cas_cmd_i.valid && (row_cmd_i.phase == cas_cmd_i.phase)))
  `PDC_ASSERT(CasSlotIsColumn, !cas_cmd_i.valid || rd_now || wr_now)
  `PDC_ASSERT(RowSlotIsNotColumn,
              !row_cmd_i.valid || !(row_cmd_i.op inside {CMD_NOP, CMD_RD, CMD_WR}))
  `PDC_ASSERT(WritePhaseMatchesLatency, !wr_now || (cas_cmd_i.phase == wr_phase))
  `PDC_ASSERT(ReadPhaseMatchesLatency, !rd_now || (cas_cmd_i.phase == rd_phase))
  `PDC_ASSERT(FetchBeatsApart, !(fetch_line_q[0].valid && fetch_beat1_q))
  `PDC_ASSERT_KNOWN(CommandKnown, {dfi_act_n_o, dfi_address_o, dfi_bank_o, dfi_bg_o, dfi_cs_n_o,
                                   dfi_cke_o, dfi_odt_o, dfi_reset_n_o})
  `PDC_ASSERT_KNOWN(EnableKnown, {dfi_wrdata_en_o, dfi_rddata_en_o, dfi_init_start_o})
  `PDC_ASSERT_KNOWN(FetchKnown, wr_fetch_o)

  `PDC_COVER(WritesTwoClocksApart, wr_now && $past(wr_now, 2))

endmodule
