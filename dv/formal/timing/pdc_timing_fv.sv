// =============================================================================
// pdc_timing_fv.sv : formal harness of the timing tracker
// =============================================================================

module pdc_timing_fv
  import pdc_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 2,
    parameter int unsigned TIMING_SET   = 1
) (
    input logic      clk_i,
    input dram_cmd_t row_cmd_i,
    input dram_cmd_t cas_cmd_i
);

  `include "pdc_assert.svh"

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================

  // Reset is asserted in the first step only. This harness alone relies on
  // an initial value, because the solver starts from it.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Two small sets with odd and even distances, so that both phases matter.
  // Set 1 has read DBI on (RL 7), tRAS equal to tRC - tRP and tXSDLL below
  // tXS. Set 2 has read DBI off (RL 12), tRAS past tRC - tRP, equal tRRD and
  // tWTR pairs, tXSDLL above tXS and a rank-switch write-to-read distance of
  // -1, and flips most parities.
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    if (TIMING_SET == 2) begin
      cfg.cl     = 6'd12;
      cfg.cwl    = 6'd5;
      cfg.rcd    = 6'd4;
      cfg.rp     = 6'd4;
      cfg.ras    = 7'd8;
      cfg.rc     = 8'd11;
      cfg.rtp    = 5'd3;
      cfg.wr     = 6'd3;
      cfg.ccd_s  = 4'd4;
      cfg.ccd_l  = 4'd6;
      cfg.rrd_s  = 5'd3;
      cfg.rrd_l  = 5'd3;
      cfg.faw    = 7'd13;
      cfg.wtr_s  = 5'd3;
      cfg.wtr_l  = 5'd3;
      cfg.rfc    = 10'd10;
      cfg.xs     = 10'd11;
      cfg.mrd    = 5'd4;
      cfg.mod    = 6'd4;
      cfg.zqinit = 11'd12;
      cfg.zqcs   = 8'd7;
      cfg.dllk   = 11'd9;
      cfg.xsdll  = 11'd12;
      cfg.rtrs   = 3'd2;
      cfg.ckesr  = 5'd4;
    end else begin
      cfg.cl        = 6'd5;
      cfg.rd_dbi_en = 1'b1;
      cfg.cwl       = 6'd4;
      cfg.rcd       = 6'd3;
      cfg.rp        = 6'd3;
      cfg.ras       = 7'd7;
      cfg.rc        = 8'd10;
      cfg.rtp       = 5'd2;
      cfg.wr        = 6'd3;
      cfg.ccd_s     = 4'd4;
      cfg.ccd_l     = 4'd5;
      cfg.rrd_s     = 5'd2;
      cfg.rrd_l     = 5'd3;
      cfg.faw       = 7'd9;
      cfg.wtr_s     = 5'd1;
      cfg.wtr_l     = 5'd3;
      cfg.rfc       = 10'd9;
      cfg.xs        = 10'd10;
      cfg.mrd       = 5'd3;
      cfg.mod       = 6'd5;
      cfg.zqinit    = 11'd11;
      cfg.zqcs      = 8'd6;
      cfg.dllk      = 11'd8;
      cfg.xsdll     = 11'd7;
      cfg.rtrs      = 3'd1;
      cfg.ckesr     = 5'd3;
    end
  end

  // ===========================================================================
  // Tracker and shadow model
  // ===========================================================================

  legal_t                               legal_now;
  legal_t                               legal_next;
  dram_cmd_t                            row_sent;
  dram_cmd_t                            cas_sent;
  hold_t                                hold;
  close_t                               close;
  logic      [RanksMax-1:0][Limits-1:0] faw_third_next;

  // The tracker sees each command one clock after its issue, from the DFI
  // command register, while the shadow model sees it in its issue clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sent <= '0;
      cas_sent <= '0;
    end else begin
      row_sent <= row_cmd_i;
      cas_sent <= cas_cmd_i;
    end
  end

  pdc_timing_hold #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .close_i       (close),
      .faw_third_ok_i(faw_third_next),
      .row_cmd_i     (row_cmd_i),
      .cas_cmd_i     (cas_cmd_i),
      .hold_o        (hold)
  );

  pdc_timing #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .row_cmd_i       (row_sent),
      .cas_cmd_i       (cas_sent),
      .hold_i          (hold),
      .close_o         (close),
      .faw_third_next_o(faw_third_next),
      .legal_now_o     (legal_now),
      .legal_next_o    (legal_next)
  );

  pdc_timing_props #(
      .RANKS     (RANKS),
      .BankGroups(BankGroups),
      .AgeWidth  (5)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .row_cmd_i   (row_cmd_i),
      .cas_cmd_i   (cas_cmd_i),
      .legal_now_i (legal_now),
      .legal_next_i(legal_next)
  );

  // ===========================================================================
  // Scheduler contract
  // ===========================================================================

  logic [BankIdWidth-1:0] row_bank;
  logic [BankIdWidth-1:0] cas_bank;
  logic                   row_legal;
  logic                   cas_legal;
  logic                   row_bank_cmd;
  logic                   row_kind_ok;
  logic                   same_target;

  assign row_bank     = {row_cmd_i.rank, row_cmd_i.bg, row_cmd_i.bank};
  assign cas_bank     = {cas_cmd_i.rank, cas_cmd_i.bg, cas_cmd_i.bank};
  assign row_bank_cmd = (row_cmd_i.op == CMD_ACT) || (row_cmd_i.op == CMD_PRE);

  always_comb begin
    case (row_cmd_i.op)
      CMD_ACT:            row_legal = legal_now.act[row_bank][row_cmd_i.phase];
      CMD_PRE:            row_legal = legal_now.pre[row_bank][row_cmd_i.phase];
      CMD_PREA:           row_legal = legal_now.prea[row_cmd_i.rank][row_cmd_i.phase];
      CMD_REF:            row_legal = legal_now.ref_cmd[row_cmd_i.rank][row_cmd_i.phase];
      CMD_MRS:            row_legal = legal_now.mrs[row_cmd_i.rank][row_cmd_i.phase];
      CMD_ZQCS, CMD_ZQCL: row_legal = legal_now.zq[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRE:            row_legal = legal_now.sre[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRX:            row_legal = legal_now.srx[row_cmd_i.rank][row_cmd_i.phase];
      default:            row_legal = 1'b0;
    endcase
  end

  assign row_kind_ok = row_cmd_i.op inside {[CMD_ACT : CMD_PREA], [CMD_REF : CMD_SRX]};
  assign same_target = row_bank_cmd ? (row_bank == cas_bank) : (row_cmd_i.rank == cas_cmd_i.rank);

  assign cas_legal = (cas_cmd_i.op == CMD_RD) ? legal_now.rd[cas_bank][cas_cmd_i.phase]
                                               : legal_now.wr[cas_bank][cas_cmd_i.phase];

  // Only commands the tracker calls legal, on distinct phases and targets
  `PDC_ASSUME(RowIsRowCommand, !row_cmd_i.valid || row_kind_ok)
  `PDC_ASSUME(CasIsCas, !cas_cmd_i.valid || cas_cmd_i.op == CMD_RD || cas_cmd_i.op == CMD_WR)
  `PDC_ASSUME(RowTargetExists,
              !row_cmd_i.valid || (int'(row_cmd_i.rank) < RANKS && int'(row_cmd_i.bg) < BankGroups))
  `PDC_ASSUME(CasTargetExists,
              !cas_cmd_i.valid || (int'(cas_cmd_i.rank) < RANKS && int'(cas_cmd_i.bg) < BankGroups))
  `PDC_ASSUME(RowIssuedLegal, !row_cmd_i.valid || row_legal)
  `PDC_ASSUME(CasIssuedLegal, !cas_cmd_i.valid || cas_legal)
  `PDC_ASSUME(DistinctPhases,
              !(row_cmd_i.valid && cas_cmd_i.valid) || row_cmd_i.phase != cas_cmd_i.phase)
  `PDC_ASSUME(DistinctTargets, !(row_cmd_i.valid && cas_cmd_i.valid) || !same_target)

  // The next-clock answer of an idle clock is the answer one clock later
  legal_t legal_next_q;
  logic   idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_next_q <= '0;
      idle_q       <= 1'b0;
    end else begin
      legal_next_q <= legal_next;
      idle_q       <= !row_cmd_i.valid && !cas_cmd_i.valid;
    end
  end

  `PDC_ASSERT(NextMatchesNow, !idle_q || legal_now == legal_next_q)

endmodule
