// =============================================================================
// pdc_timing.sv : DRAM timing tracker
// =============================================================================

module pdc_timing
  import pdc_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // Shared structs, of which this unit reads only the timing fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t      cfg_i,
    input  dram_cmd_t row_cmd_i,
    input  dram_cmd_t cas_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output legal_t    legal_now_o,
    output legal_t    legal_next_o
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Geometry and widths
  // ===========================================================================

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);
  localparam int unsigned FawDepth = 4;

  // Answer for this clock and for the next
  localparam int unsigned Views = 2;

  localparam int unsigned ClMax = (1 << $bits(cfg_i.cl)) - 1;
  localparam int unsigned CwlMax = (1 << $bits(cfg_i.cwl)) - 1;
  localparam int unsigned RtrsMax = (1 << $bits(cfg_i.rtrs)) - 1;
  localparam int unsigned RlMax = ClMax + 2;

  localparam int unsigned RcdWidth = $bits(cfg_i.rcd);
  localparam int unsigned RpWidth = $bits(cfg_i.rp);
  localparam int unsigned RasWidth = $bits(cfg_i.ras);
  localparam int unsigned RcWidth = $bits(cfg_i.rc);
  localparam int unsigned RtpWidth = $bits(cfg_i.rtp);
  localparam int unsigned WrecWidth = $clog2(CwlMax + 4 + (1 << $bits(cfg_i.wr)));
  localparam int unsigned CcdWidth = $bits(cfg_i.ccd_l);
  localparam int unsigned RrdWidth = $bits(cfg_i.rrd_l);
  localparam int unsigned WtrWidth = $clog2(CwlMax + 4 + (1 << $bits(cfg_i.wtr_l)));
  localparam int unsigned FawWidth = $bits(cfg_i.faw);
  localparam int unsigned RfcWidth = $bits(cfg_i.rfc);
  localparam int unsigned XsWidth = $bits(cfg_i.xs);
  localparam int unsigned BlockWidth = $bits(cfg_i.zqinit);
  localparam int unsigned DllkWidth = $bits(cfg_i.dllk);
  localparam int unsigned XsdllWidth = $bits(cfg_i.xsdll);
  localparam int unsigned CkesrWidth = $bits(cfg_i.ckesr);
  localparam int unsigned RtwWidth = $clog2(RlMax + 6 + 1);
  localparam int unsigned SwitchWidth = $clog2(RlMax + 4 + RtrsMax + 1);
  localparam int unsigned CountWidth = BlockWidth;

  `PDC_ASSERT_STATIC(BlockHoldsAll, BlockWidth >= RfcWidth && BlockWidth >= XsWidth)
  `PDC_ASSERT_STATIC(CountHoldsAll, CountWidth == DllkWidth && CountWidth == XsdllWidth)

  // ===========================================================================
  // Types
  // ===========================================================================

  // Counter loads for a command on one phase, T + q - 2 floored at zero
  typedef struct packed {
    logic [RcdWidth-1:0]   rcd;
    logic [RpWidth-1:0]    rp;
    logic [RasWidth-1:0]   ras;
    logic [RcWidth-1:0]    rc;
    logic [RrdWidth-1:0]   rrd_s;
    logic [RrdWidth-1:0]   rrd_l;
    logic [FawWidth-1:0]   faw;
    logic [DllkWidth-1:0]  dllk;
    logic [XsdllWidth-1:0] xsdll;
    logic [CkesrWidth-1:0] ckesr;
  } row_load_t;

  typedef struct packed {
    logic [RtpWidth-1:0]    rtp;
    logic [WrecWidth-1:0]   wrec;
    logic [CcdWidth-1:0]    ccd_s;
    logic [CcdWidth-1:0]    ccd_l;
    logic [WtrWidth-1:0]    wtr_s;
    logic [WtrWidth-1:0]    wtr_l;
    logic [RtwWidth-1:0]    rtw;
    logic [SwitchWidth-1:0] switch_same;
    logic [SwitchWidth-1:0] switch_rtw;
    logic [SwitchWidth-1:0] switch_wtr;
  } cas_load_t;

  // Commands that hold off the rest of the rank, and the index of their load
  typedef enum logic [2:0] {
    BlockRef  = 3'd0,
    BlockZqcs = 3'd1,
    BlockZqcl = 3'd2,
    BlockMrs  = 3'd3,
    BlockSrx  = 3'd4
  } block_kind_e;

  localparam int unsigned BlockKinds = 5;

  typedef logic [BlockKinds-1:0][BlockWidth-1:0] block_load_t;
  typedef logic [BlockKinds-1:0][BlockWidth:0] block_bar_t;

  typedef struct packed {
    logic [RcdWidth-1:0]  rcd;
    logic [RasWidth-1:0]  ras;
    logic [RcWidth-1:0]   rc;
    logic [RpWidth-1:0]   rp;
    logic [RtpWidth-1:0]  rtp;
    logic [WrecWidth-1:0] wrec;
  } bank_count_t;

  typedef struct packed {
    logic [CcdWidth-1:0] ccd_l;
    logic [RrdWidth-1:0] rrd_l;
    logic [WtrWidth-1:0] wtr_l;
  } group_count_t;

  // ras, rtp and wrec hold the largest remaining count over the banks of the
  // rank, which is what PREA waits for.
  typedef struct packed {
    logic [CcdWidth-1:0]               ccd_s;
    logic [RrdWidth-1:0]               rrd_s;
    logic [WtrWidth-1:0]               wtr_s;
    logic [FawDepth-1:0][FawWidth-1:0] faw;
    logic [RpWidth-1:0]                rp;
    logic [RasWidth-1:0]               ras;
    logic [RtpWidth-1:0]               rtp;
    logic [WrecWidth-1:0]              wrec;
    logic [BlockWidth-1:0]             block;
    logic [BlockWidth-1:0]             mrs;
    logic [DllkWidth-1:0]              dllk;
    logic [XsdllWidth-1:0]             xsdll;
    logic [CkesrWidth-1:0]             ckesr;
    logic [SwitchWidth-1:0]            rd_after_rd;
    logic [SwitchWidth-1:0]            wr_after_wr;
    logic [SwitchWidth-1:0]            rd_after_wr;
    logic [SwitchWidth-1:0]            wr_after_rd;
    logic                              self_refresh;
  } rank_count_t;

  // ===========================================================================
  // Counter helpers
  // ===========================================================================

  function automatic int unsigned load_value(input int distance, input int phase);
    return (distance + phase > 2) ? unsigned'(distance + phase - 2) : 0;
  endfunction

  // One controller clock is two memory clocks
  function automatic logic [CountWidth-1:0] elapse(input logic [CountWidth-1:0] count);
    return (count > CountWidth'(1'b1)) ? count - CountWidth'(2'd2) : '0;
  endfunction

  function automatic logic at_most(input logic [CountWidth-1:0] count, input logic [1:0] limit);
    return count <= CountWidth'(limit);
  endfunction

  // ===========================================================================
  // Derived loads
  // ===========================================================================

  // The loads are a plain pipeline stage of cfg_i and carry no reset. cfg_i
  // holds its reset values during reset and the static timing registers
  // change only while the controller is idle, so a load is never stale when
  // a command uses it.
  row_load_t   [Phases-1:0] row_load_d;
  row_load_t   [Phases-1:0] row_load_q;
  cas_load_t   [Phases-1:0] cas_load_d;
  cas_load_t   [Phases-1:0] cas_load_q;

  // Loads of the block counter, which gates all but MRS, and of the MRS counter
  block_load_t [Phases-1:0] block_load_d;
  block_load_t [Phases-1:0] block_load_q;
  block_load_t [Phases-1:0] mrs_load_d;
  block_load_t [Phases-1:0] mrs_load_q;

  // Each load plus one clock, the count above which the running count wins
  block_bar_t  [Phases-1:0] block_bar_d;
  block_bar_t  [Phases-1:0] block_bar_q;
  block_bar_t  [Phases-1:0] mrs_bar_d;
  block_bar_t  [Phases-1:0] mrs_bar_q;

  always_comb begin
    int rl;
    int cwl;
    int rtrs;

    rl   = int'(cfg_i.cl) + (cfg_i.rd_dbi_en ? 2 : 0);
    cwl  = int'(cfg_i.cwl);
    rtrs = int'(cfg_i.rtrs);

    for (int q = 0; q < int'(Phases); q++) begin
      row_load_d[q].rcd          = RcdWidth'(load_value(int'(cfg_i.rcd), q));
      row_load_d[q].rp           = RpWidth'(load_value(int'(cfg_i.rp), q));
      row_load_d[q].ras          = RasWidth'(load_value(int'(cfg_i.ras), q));
      row_load_d[q].rc           = RcWidth'(load_value(int'(cfg_i.rc), q));
      row_load_d[q].rrd_s        = RrdWidth'(load_value(int'(cfg_i.rrd_s), q));
      row_load_d[q].rrd_l        = RrdWidth'(load_value(int'(cfg_i.rrd_l), q));
      row_load_d[q].faw          = FawWidth'(load_value(int'(cfg_i.faw), q));
      row_load_d[q].dllk         = DllkWidth'(load_value(int'(cfg_i.dllk), q));
      row_load_d[q].xsdll        = XsdllWidth'(load_value(int'(cfg_i.xsdll), q));
      row_load_d[q].ckesr        = CkesrWidth'(load_value(int'(cfg_i.ckesr), q));

      block_load_d[q][BlockRef]  = BlockWidth'(load_value(int'(cfg_i.rfc), q));
      block_load_d[q][BlockZqcs] = BlockWidth'(load_value(int'(cfg_i.zqcs), q));
      block_load_d[q][BlockZqcl] = BlockWidth'(load_value(int'(cfg_i.zqinit), q));
      block_load_d[q][BlockMrs]  = BlockWidth'(load_value(int'(cfg_i.mod), q));
      block_load_d[q][BlockSrx]  = BlockWidth'(load_value(int'(cfg_i.xs), q));
      mrs_load_d[q]              = block_load_d[q];
      mrs_load_d[q][BlockMrs]    = BlockWidth'(load_value(int'(cfg_i.mrd), q));
      for (int k = 0; k < int'(BlockKinds); k++) begin
        block_bar_d[q][k] = {1'b0, block_load_d[q][k]} + (BlockWidth + 1)'(2'd2);
        mrs_bar_d[q][k]   = {1'b0, mrs_load_d[q][k]} + (BlockWidth + 1)'(2'd2);
      end

      cas_load_d[q].rtp = RtpWidth'(load_value(int'(cfg_i.rtp), q));
      cas_load_d[q].wrec = WrecWidth'(load_value(cwl + 4 + int'(cfg_i.wr), q));
      cas_load_d[q].ccd_s = CcdWidth'(load_value(int'(cfg_i.ccd_s), q));
      cas_load_d[q].ccd_l = CcdWidth'(load_value(int'(cfg_i.ccd_l), q));
      cas_load_d[q].wtr_s = WtrWidth'(load_value(cwl + 4 + int'(cfg_i.wtr_s), q));
      cas_load_d[q].wtr_l = WtrWidth'(load_value(cwl + 4 + int'(cfg_i.wtr_l), q));

      // Data bus, from the data windows of the two commands
      cas_load_d[q].rtw = RtwWidth'((rl + 6 > cwl) ? load_value(rl + 6 - cwl, q) : 0);
      cas_load_d[q].switch_same = SwitchWidth'(load_value(4 + rtrs, q));
      cas_load_d[q].switch_rtw =
          SwitchWidth'((rl + 4 + rtrs > cwl) ? load_value(rl + 4 + rtrs - cwl, q) : 0);
      cas_load_d[q].switch_wtr =
          SwitchWidth'((cwl + 4 + rtrs > rl) ? load_value(cwl + 4 + rtrs - rl, q) : 0);
    end
  end

  always_ff @(posedge clk_i) begin
    row_load_q   <= row_load_d;
    cas_load_q   <= cas_load_d;
    block_load_q <= block_load_d;
    mrs_load_q   <= mrs_load_d;
    block_bar_q  <= block_bar_d;
    mrs_bar_q    <= mrs_bar_d;
  end

  // ===========================================================================
  // Command decode
  // ===========================================================================

  logic        [BankIdWidth-1:0] row_bank;
  logic        [BankIdWidth-1:0] cas_bank;
  logic                          row_act;
  logic                          row_pre;
  logic                          row_prea;
  logic                          row_ref;
  logic                          row_mrs;
  logic                          row_zqcs;
  logic                          row_zqcl;
  logic                          row_sre;
  logic                          row_srx;
  logic                          row_dll_reset;
  logic                          cas_rd;
  logic                          cas_wr;
  row_load_t                     row_load;
  cas_load_t                     cas_load;
  logic                          row_block;
  block_kind_e                   row_block_kind;

  assign row_bank = {row_cmd_i.rank, row_cmd_i.bg, row_cmd_i.bank};
  assign cas_bank = {cas_cmd_i.rank, cas_cmd_i.bg, cas_cmd_i.bank};

  assign row_act = row_cmd_i.valid && (row_cmd_i.op == CMD_ACT);
  assign row_pre = row_cmd_i.valid && (row_cmd_i.op == CMD_PRE);
  assign row_prea = row_cmd_i.valid && (row_cmd_i.op == CMD_PREA);
  assign row_ref = row_cmd_i.valid && (row_cmd_i.op == CMD_REF);
  assign row_mrs = row_cmd_i.valid && (row_cmd_i.op == CMD_MRS);
  assign row_zqcs = row_cmd_i.valid && (row_cmd_i.op == CMD_ZQCS);
  assign row_zqcl = row_cmd_i.valid && (row_cmd_i.op == CMD_ZQCL);
  assign row_sre = row_cmd_i.valid && (row_cmd_i.op == CMD_SRE);
  assign row_srx = row_cmd_i.valid && (row_cmd_i.op == CMD_SRX);
  assign cas_rd = cas_cmd_i.valid && (cas_cmd_i.op == CMD_RD);
  assign cas_wr = cas_cmd_i.valid && (cas_cmd_i.op == CMD_WR);

  // MR0 is register number {bg[0], bank} = 0, and A8 is its DLL reset bit
  assign row_dll_reset = row_mrs && !row_cmd_i.bg[0] && (row_cmd_i.bank == '0) && row_cmd_i.addr[8];

  assign row_load = row_load_q[row_cmd_i.phase];
  assign cas_load = cas_load_q[cas_cmd_i.phase];

  // Commands that stop the whole rank
  assign row_block = row_ref || row_zqcs || row_zqcl || row_mrs || row_srx;

  always_comb begin
    case (row_cmd_i.op)
      CMD_ZQCS: row_block_kind = BlockZqcs;
      CMD_ZQCL: row_block_kind = BlockZqcl;
      CMD_MRS:  row_block_kind = BlockMrs;
      CMD_SRX:  row_block_kind = BlockSrx;
      default:  row_block_kind = BlockRef;
    endcase
  end

  // ===========================================================================
  // Data bus
  // ===========================================================================

  // Read-to-write turnaround holds on every rank
  logic [RtwWidth-1:0]             rtw_q;
  logic [   Views-1:0][Phases-1:0] rtw_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtw_q <= '0;
    end else if (cas_rd) begin
      rtw_q <= cas_load.rtw;
    end else begin
      rtw_q <= RtwWidth'(elapse(CountWidth'(rtw_q)));
    end
  end

  `PDC_ASSERT(RtwWithinLoad, rtw_q <= cas_load_q[1].rtw)

  always_comb begin
    for (int unsigned v = 0; v < Views; v++) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        rtw_ok[v][p] = at_most(CountWidth'(rtw_q), 2'(2 * v + p));
      end
    end
  end

  // ===========================================================================
  // Counters and answers
  // ===========================================================================

  // Answers per bank and per rank, [view][phase]
  logic [Views-1:0][Phases-1:0] act_legal [ BankIds];
  logic [Views-1:0][Phases-1:0] pre_legal [ BankIds];
  logic [Views-1:0][Phases-1:0] rd_legal  [ BankIds];
  logic [Views-1:0][Phases-1:0] wr_legal  [ BankIds];
  logic [Views-1:0][Phases-1:0] prea_legal[RanksMax];
  logic [Views-1:0][Phases-1:0] ref_legal [RanksMax];
  logic [Views-1:0][Phases-1:0] mrs_legal [RanksMax];
  logic [Views-1:0][Phases-1:0] zq_legal  [RanksMax];
  logic [Views-1:0][Phases-1:0] sre_legal [RanksMax];
  logic [Views-1:0][Phases-1:0] srx_legal [RanksMax];

  // Every counter below except block and mrs is loaded by one kind of
  // command with one distance. A later load is then never below what is
  // left of an earlier one, so these counters load without a compare.

  for (genvar r = 0; r < RanksMax; r++) begin : g_rank
    if (r < RANKS) begin : g_present
      rank_count_t                          count_d;
      rank_count_t                          count_q;
      block_load_t [Phases-1:0]             block_next;
      block_load_t [Phases-1:0]             mrs_next;
      logic                                 row_here;
      logic                                 cas_here;
      logic                                 cas_other;
      logic        [ Views-1:0][Phases-1:0] any_ok;
      logic        [ Views-1:0][Phases-1:0] act_ok;
      logic        [ Views-1:0][Phases-1:0] cas_ok;
      logic        [ Views-1:0][Phases-1:0] rd_ok;
      logic        [ Views-1:0][Phases-1:0] wr_ok;
      logic        [ Views-1:0][Phases-1:0] idle_ok;

      assign row_here  = row_cmd_i.valid && (row_cmd_i.rank == RankWidth'(unsigned'(r)));
      assign cas_here  = cas_cmd_i.valid && (cas_cmd_i.rank == RankWidth'(unsigned'(r)));
      assign cas_other = cas_cmd_i.valid && (cas_cmd_i.rank != RankWidth'(unsigned'(r)));

      // The block and MRS counters take the larger of the running count and the
      // load. Every candidate is compared ahead of the command, against the
      // load plus one clock so that no subtract sits before the compare, and
      // the late row command only selects a result.
      always_comb begin
        for (int unsigned q = 0; q < Phases; q++) begin
          for (int unsigned k = 0; k < BlockKinds; k++) begin
            block_next[q][k] = ({1'b0, count_q.block} > block_bar_q[q][k]) ? elapse(count_q.block) :
                block_load_q[q][k];
            mrs_next[q][k] = ({1'b0, count_q.mrs} > mrs_bar_q[q][k]) ? elapse(count_q.mrs) :
                mrs_load_q[q][k];
          end
        end
      end

      // Rank counters
      always_comb begin
        count_d.ccd_s = CcdWidth'(elapse(CountWidth'(count_q.ccd_s)));
        count_d.rrd_s = RrdWidth'(elapse(CountWidth'(count_q.rrd_s)));
        count_d.wtr_s = WtrWidth'(elapse(CountWidth'(count_q.wtr_s)));
        for (int unsigned i = 0; i < FawDepth; i++) begin
          count_d.faw[i] = FawWidth'(elapse(CountWidth'(count_q.faw[i])));
        end
        count_d.rp           = RpWidth'(elapse(CountWidth'(count_q.rp)));
        count_d.ras          = RasWidth'(elapse(CountWidth'(count_q.ras)));
        count_d.rtp          = RtpWidth'(elapse(CountWidth'(count_q.rtp)));
        count_d.wrec         = WrecWidth'(elapse(CountWidth'(count_q.wrec)));
        count_d.block        = elapse(count_q.block);
        count_d.mrs          = elapse(count_q.mrs);
        count_d.dllk         = elapse(count_q.dllk);
        count_d.xsdll        = elapse(count_q.xsdll);
        count_d.ckesr        = CkesrWidth'(elapse(CountWidth'(count_q.ckesr)));
        count_d.rd_after_rd  = SwitchWidth'(elapse(CountWidth'(count_q.rd_after_rd)));
        count_d.wr_after_wr  = SwitchWidth'(elapse(CountWidth'(count_q.wr_after_wr)));
        count_d.rd_after_wr  = SwitchWidth'(elapse(CountWidth'(count_q.rd_after_wr)));
        count_d.wr_after_rd  = SwitchWidth'(elapse(CountWidth'(count_q.wr_after_rd)));
        count_d.self_refresh = count_q.self_refresh;

        // Row command, with the ACT history of the four-activate window
        if (row_here && row_act) begin
          count_d.rrd_s = row_load.rrd_s;
          count_d.ras   = row_load.ras;
          for (int unsigned i = FawDepth - 1; i > 0; i--) begin
            count_d.faw[i] = count_d.faw[i-1];
          end
          count_d.faw[0] = row_load.faw;
        end
        if (row_here && (row_pre || row_prea)) begin
          count_d.rp = row_load.rp;
        end
        if (row_here && row_block) begin
          count_d.block = block_next[row_cmd_i.phase][row_block_kind];
          count_d.mrs   = mrs_next[row_cmd_i.phase][row_block_kind];
        end
        if (row_here && row_dll_reset) begin
          count_d.dllk = row_load.dllk;
        end
        if (row_here && row_sre) begin
          count_d.ckesr        = row_load.ckesr;
          count_d.self_refresh = 1'b1;
        end
        if (row_here && row_srx) begin
          count_d.xsdll        = row_load.xsdll;
          count_d.self_refresh = 1'b0;
        end

        // CAS on this rank
        if (cas_here) begin
          count_d.ccd_s = cas_load.ccd_s;
        end
        if (cas_here && cas_rd) begin
          count_d.rtp = cas_load.rtp;
        end
        if (cas_here && cas_wr) begin
          count_d.wtr_s = cas_load.wtr_s;
          count_d.wrec  = cas_load.wrec;
        end

        // CAS on another rank
        if (cas_other && cas_rd) begin
          count_d.rd_after_rd = cas_load.switch_same;
          count_d.wr_after_rd = cas_load.switch_rtw;
        end
        if (cas_other && cas_wr) begin
          count_d.wr_after_wr = cas_load.switch_same;
          count_d.rd_after_wr = cas_load.switch_wtr;
        end

        // A one-rank build has no rank switch
        if (RANKS == 1) begin
          count_d.rd_after_rd = '0;
          count_d.wr_after_rd = '0;
          count_d.wr_after_wr = '0;
          count_d.rd_after_wr = '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else begin
          count_q <= count_d;
        end
      end

      // No counter exceeds its largest load, which is the phase-1 load
      `PDC_ASSERT(RankWithinLoads,
                  count_q.ccd_s <= cas_load_q[1].ccd_s && count_q.rrd_s <= row_load_q[1].rrd_s
                  && count_q.wtr_s <= cas_load_q[1].wtr_s && count_q.faw[0] <= row_load_q[1].faw
                  && count_q.faw[1] <= row_load_q[1].faw && count_q.faw[2] <= row_load_q[1].faw
                  && count_q.faw[3] <= row_load_q[1].faw && count_q.rp <= row_load_q[1].rp
                  && count_q.ras <= row_load_q[1].ras && count_q.rtp <= cas_load_q[1].rtp
                  && count_q.wrec <= cas_load_q[1].wrec && count_q.dllk <= row_load_q[1].dllk
                  && count_q.xsdll <= row_load_q[1].xsdll && count_q.ckesr <= row_load_q[1].ckesr
                  && count_q.rd_after_rd <= cas_load_q[1].switch_same
                  && count_q.wr_after_wr <= cas_load_q[1].switch_same
                  && count_q.rd_after_wr <= cas_load_q[1].switch_wtr
                  && count_q.wr_after_rd <= cas_load_q[1].switch_rtw)
      `PDC_ASSERT(BlockWithinLoads,
                  (count_q.block <= block_load_q[1][BlockRef]
                   || count_q.block <= block_load_q[1][BlockZqcs]
                   || count_q.block <= block_load_q[1][BlockZqcl]
                   || count_q.block <= block_load_q[1][BlockMrs]
                   || count_q.block <= block_load_q[1][BlockSrx])
                  && (count_q.mrs <= mrs_load_q[1][BlockRef]
                   || count_q.mrs <= mrs_load_q[1][BlockZqcs]
                   || count_q.mrs <= mrs_load_q[1][BlockZqcl]
                   || count_q.mrs <= mrs_load_q[1][BlockMrs]
                   || count_q.mrs <= mrs_load_q[1][BlockSrx]))

      // Rank answers
      always_comb begin
        for (int unsigned v = 0; v < Views; v++) begin
          for (int unsigned p = 0; p < Phases; p++) begin
            logic [1:0] limit;
            limit = 2'(2 * v + p);

            any_ok[v][p] = !count_q.self_refresh && at_most(count_q.block, limit);
            act_ok[v][p] = at_most(CountWidth'(count_q.rrd_s), limit) &&
                at_most(CountWidth'(count_q.faw[FawDepth-1]), limit);
            cas_ok[v][p] = at_most(CountWidth'(count_q.ccd_s), limit);
            rd_ok[v][p] = at_most(CountWidth'(count_q.wtr_s), limit) && at_most(count_q.dllk, limit)
                && at_most(count_q.xsdll, limit) && at_most(CountWidth'(count_q.rd_after_rd), limit)
                && at_most(CountWidth'(count_q.rd_after_wr), limit);
            wr_ok[v][p] = rtw_ok[v][p] && at_most(CountWidth'(count_q.wr_after_wr), limit) &&
                at_most(CountWidth'(count_q.wr_after_rd), limit);
            idle_ok[v][p] = at_most(CountWidth'(count_q.rp), limit);

            prea_legal[r][v][p] = any_ok[v][p] && at_most(CountWidth'(count_q.ras), limit) &&
                at_most(CountWidth'(count_q.rtp), limit) &&
                at_most(CountWidth'(count_q.wrec), limit);
            ref_legal[r][v][p] = any_ok[v][p] && idle_ok[v][p];
            zq_legal[r][v][p] = any_ok[v][p] && idle_ok[v][p];
            sre_legal[r][v][p] = any_ok[v][p] && idle_ok[v][p];
            mrs_legal[r][v][p] = !count_q.self_refresh && idle_ok[v][p] &&
                at_most(count_q.mrs, limit);
            srx_legal[r][v][p] = count_q.self_refresh && at_most(CountWidth'(count_q.ckesr), limit);
          end
        end
      end

      // -----------------------------------------------------------------------
      // Bank groups
      // -----------------------------------------------------------------------

      for (genvar g = 0; g < BankGroupsMax; g++) begin : g_group
        if (g < BankGroups) begin : g_group_present
          group_count_t                         group_d;
          group_count_t                         group_q;
          logic                                 row_in_group;
          logic                                 cas_in_group;
          logic         [Views-1:0][Phases-1:0] group_act_ok;
          logic         [Views-1:0][Phases-1:0] group_cas_ok;
          logic         [Views-1:0][Phases-1:0] group_rd_ok;

          assign row_in_group = row_here && (row_cmd_i.bg == BgWidth'(unsigned'(g)));
          assign cas_in_group = cas_here && (cas_cmd_i.bg == BgWidth'(unsigned'(g)));

          always_comb begin
            group_d.ccd_l = CcdWidth'(elapse(CountWidth'(group_q.ccd_l)));
            group_d.rrd_l = RrdWidth'(elapse(CountWidth'(group_q.rrd_l)));
            group_d.wtr_l = WtrWidth'(elapse(CountWidth'(group_q.wtr_l)));
            if (row_in_group && row_act) begin
              group_d.rrd_l = row_load.rrd_l;
            end
            if (cas_in_group) begin
              group_d.ccd_l = cas_load.ccd_l;
            end
            if (cas_in_group && cas_wr) begin
              group_d.wtr_l = cas_load.wtr_l;
            end
          end

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              group_q <= '0;
            end else begin
              group_q <= group_d;
            end
          end

          `PDC_ASSERT(GroupWithinLoads,
                      group_q.ccd_l <= cas_load_q[1].ccd_l && group_q.rrd_l <= row_load_q[1].rrd_l
                      && group_q.wtr_l <= cas_load_q[1].wtr_l)

          always_comb begin
            for (int unsigned v = 0; v < Views; v++) begin
              for (int unsigned p = 0; p < Phases; p++) begin
                group_act_ok[v][p] = at_most(CountWidth'(group_q.rrd_l), 2'(2 * v + p));
                group_cas_ok[v][p] = at_most(CountWidth'(group_q.ccd_l), 2'(2 * v + p));
                group_rd_ok[v][p]  = at_most(CountWidth'(group_q.wtr_l), 2'(2 * v + p));
              end
            end
          end

          // ---------------------------------------------------------------------
          // Banks
          // ---------------------------------------------------------------------

          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            bank_count_t                         bank_d;
            bank_count_t                         bank_q;
            logic                                act_hit;
            logic                                pre_hit;
            logic                                rd_hit;
            logic                                wr_hit;
            logic        [Views-1:0][Phases-1:0] bank_act_ok;
            logic        [Views-1:0][Phases-1:0] bank_pre_ok;
            logic        [Views-1:0][Phases-1:0] bank_cas_ok;

            assign act_hit = row_act && (row_bank == BankIdWidth'(Id));
            assign pre_hit = (row_pre && (row_bank == BankIdWidth'(Id))) || (row_here && row_prea);
            assign rd_hit  = cas_rd && (cas_bank == BankIdWidth'(Id));
            assign wr_hit  = cas_wr && (cas_bank == BankIdWidth'(Id));

            always_comb begin
              bank_d.rcd  = RcdWidth'(elapse(CountWidth'(bank_q.rcd)));
              bank_d.ras  = RasWidth'(elapse(CountWidth'(bank_q.ras)));
              bank_d.rc   = RcWidth'(elapse(CountWidth'(bank_q.rc)));
              bank_d.rp   = RpWidth'(elapse(CountWidth'(bank_q.rp)));
              bank_d.rtp  = RtpWidth'(elapse(CountWidth'(bank_q.rtp)));
              bank_d.wrec = WrecWidth'(elapse(CountWidth'(bank_q.wrec)));
              if (act_hit) begin
                bank_d.rcd = row_load.rcd;
                bank_d.ras = row_load.ras;
                bank_d.rc  = row_load.rc;
              end
              if (pre_hit) begin
                bank_d.rp = row_load.rp;
              end
              if (rd_hit) begin
                bank_d.rtp = cas_load.rtp;
              end
              if (wr_hit) begin
                bank_d.wrec = cas_load.wrec;
              end
            end

            always_ff @(posedge clk_i or negedge rst_ni) begin
              if (!rst_ni) begin
                bank_q <= '0;
              end else begin
                bank_q <= bank_d;
              end
            end

            `PDC_ASSERT(BankWithinLoads,
                        bank_q.rcd <= row_load_q[1].rcd && bank_q.ras <= row_load_q[1].ras
                        && bank_q.rc <= row_load_q[1].rc && bank_q.rp <= row_load_q[1].rp
                        && bank_q.rtp <= cas_load_q[1].rtp && bank_q.wrec <= cas_load_q[1].wrec)

            always_comb begin
              for (int unsigned v = 0; v < Views; v++) begin
                for (int unsigned p = 0; p < Phases; p++) begin
                  logic [1:0] limit;
                  limit = 2'(2 * v + p);

                  bank_act_ok[v][p] = at_most(CountWidth'(bank_q.rc), limit) &&
                      at_most(CountWidth'(bank_q.rp), limit);
                  bank_pre_ok[v][p] = at_most(CountWidth'(bank_q.ras), limit) && at_most(
                      CountWidth'(bank_q.rtp), limit) && at_most(CountWidth'(bank_q.wrec), limit);
                  bank_cas_ok[v][p] = at_most(CountWidth'(bank_q.rcd), limit);
                end
              end
            end

            assign act_legal[Id] = any_ok & act_ok & group_act_ok & bank_act_ok;
            assign pre_legal[Id] = any_ok & bank_pre_ok;
            assign rd_legal[Id]  = any_ok & cas_ok & rd_ok & group_cas_ok & group_rd_ok
                                 & bank_cas_ok;
            assign wr_legal[Id] = any_ok & cas_ok & wr_ok & group_cas_ok & bank_cas_ok;
          end
        end else begin : g_group_absent
          for (genvar b = 0; b < BanksPerGroup; b++) begin : g_bank
            localparam int unsigned Id = (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;

            assign act_legal[Id] = '0;
            assign pre_legal[Id] = '0;
            assign rd_legal[Id]  = '0;
            assign wr_legal[Id]  = '0;
          end
        end
      end
    end else begin : g_absent
      for (genvar i = 0; i < BankGroupsMax * BanksPerGroup; i++) begin : g_bank
        localparam int unsigned Id = (r << (BgWidth + BankWidth)) | i;

        assign act_legal[Id] = '0;
        assign pre_legal[Id] = '0;
        assign rd_legal[Id]  = '0;
        assign wr_legal[Id]  = '0;
      end

      assign prea_legal[r] = '0;
      assign ref_legal[r]  = '0;
      assign mrs_legal[r]  = '0;
      assign zq_legal[r]   = '0;
      assign sre_legal[r]  = '0;
      assign srx_legal[r]  = '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned i = 0; i < BankIds; i++) begin
      legal_now_o.act[i]  = act_legal[i][0];
      legal_now_o.pre[i]  = pre_legal[i][0];
      legal_now_o.rd[i]   = rd_legal[i][0];
      legal_now_o.wr[i]   = wr_legal[i][0];
      legal_next_o.act[i] = act_legal[i][1];
      legal_next_o.pre[i] = pre_legal[i][1];
      legal_next_o.rd[i]  = rd_legal[i][1];
      legal_next_o.wr[i]  = wr_legal[i][1];
    end
    for (int unsigned r = 0; r < RanksMax; r++) begin
      legal_now_o.prea[r]     = prea_legal[r][0];
      legal_now_o.ref_cmd[r]  = ref_legal[r][0];
      legal_now_o.mrs[r]      = mrs_legal[r][0];
      legal_now_o.zq[r]       = zq_legal[r][0];
      legal_now_o.sre[r]      = sre_legal[r][0];
      legal_now_o.srx[r]      = srx_legal[r][0];
      legal_next_o.prea[r]    = prea_legal[r][1];
      legal_next_o.ref_cmd[r] = ref_legal[r][1];
      legal_next_o.mrs[r]     = mrs_legal[r][1];
      legal_next_o.zq[r]      = zq_legal[r][1];
      legal_next_o.sre[r]     = sre_legal[r][1];
      legal_next_o.srx[r]     = srx_legal[r][1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef PDC_ASSERT_ON
  logic row_legal;
  logic cas_legal;
  logic row_rank_wide;
  logic row_exists;
  logic cas_exists;
  logic same_target;

  always_comb begin
    case (row_cmd_i.op)
      CMD_ACT:            row_legal = legal_now_o.act[row_bank][row_cmd_i.phase];
      CMD_PRE:            row_legal = legal_now_o.pre[row_bank][row_cmd_i.phase];
      CMD_PREA:           row_legal = legal_now_o.prea[row_cmd_i.rank][row_cmd_i.phase];
      CMD_REF:            row_legal = legal_now_o.ref_cmd[row_cmd_i.rank][row_cmd_i.phase];
      CMD_MRS:            row_legal = legal_now_o.mrs[row_cmd_i.rank][row_cmd_i.phase];
      CMD_ZQCS, CMD_ZQCL: row_legal = legal_now_o.zq[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRE:            row_legal = legal_now_o.sre[row_cmd_i.rank][row_cmd_i.phase];
      CMD_SRX:            row_legal = legal_now_o.srx[row_cmd_i.rank][row_cmd_i.phase];
      default:            row_legal = 1'b0;
    endcase
  end

  assign cas_legal = (cas_cmd_i.op == CMD_RD) ? legal_now_o.rd[cas_bank][cas_cmd_i.phase]
                                               : legal_now_o.wr[cas_bank][cas_cmd_i.phase];
  assign row_rank_wide = !(row_act || row_pre);
  assign row_exists = (int'(row_cmd_i.rank) < RANKS)
                   && (row_rank_wide || (int'(row_cmd_i.bg) < BankGroups));
  assign cas_exists = (int'(cas_cmd_i.rank) < RANKS) && (int'(cas_cmd_i.bg) < BankGroups);
  assign same_target = row_rank_wide ? (row_cmd_i.rank == cas_cmd_i.rank) : (row_bank == cas_bank);

  // Issued commands
  `PDC_ASSERT(RowCmdKind, !row_cmd_i.valid || !(row_cmd_i.op inside {CMD_NOP, CMD_RD, CMD_WR}))
  `PDC_ASSERT(CasCmdKind, !cas_cmd_i.valid || cas_rd || cas_wr)
  `PDC_ASSERT(RowTargetExists, !row_cmd_i.valid || row_exists)
  `PDC_ASSERT(CasTargetExists, !cas_cmd_i.valid || cas_exists)
  `PDC_ASSERT(RowCmdLegal, !row_cmd_i.valid || row_legal)
  `PDC_ASSERT(CasCmdLegal, !cas_cmd_i.valid || cas_legal)

  // Both commands of one clock are placed on different phases, and neither
  // sees the other, so they must not share a bank or a rank-wide command.
  `PDC_ASSERT(SameClockPhases,
              !(row_cmd_i.valid && cas_cmd_i.valid) || (row_cmd_i.phase != cas_cmd_i.phase))
  `PDC_ASSERT(SameClockBanks, !(row_cmd_i.valid && cas_cmd_i.valid) || !same_target)

  // Known values, left out of the proof because Yosys lacks $isunknown
`ifndef FORMAL
  `PDC_ASSERT_KNOWN(RowValidKnown, row_cmd_i.valid)
  `PDC_ASSERT_KNOWN(CasValidKnown, cas_cmd_i.valid)
  `PDC_ASSERT_KNOWN(LegalNowKnown, legal_now_o)
  `PDC_ASSERT_KNOWN(LegalNextKnown, legal_next_o)
`endif

  // Interesting cases
  `PDC_COVER(ReadOnPhaseOne, cas_rd && cas_cmd_i.phase)
  `PDC_COVER(SelfRefreshExit, row_srx)
  `PDC_COVER(DllResetIssued, row_dll_reset)
  `PDC_COVER(RankSwitchRead, cas_rd && (cas_cmd_i.rank != RankWidth'(0)))
`endif

endmodule
