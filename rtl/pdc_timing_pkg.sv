// =============================================================================
// pdc_timing_pkg.sv : types of the timing tracker
// =============================================================================

package pdc_timing_pkg;

  import pdc_pkg::*;

  // ===========================================================================
  // Views
  // ===========================================================================

  // Answers are kept for count limits 0 to 3, which are phases 0 and 1 of
  // this clock and of the next. Limit k is view k / 2, phase k % 2.
  localparam int unsigned Views = 2;
  localparam int unsigned Limits = Views * Phases;

  // ===========================================================================
  // Counter widths
  // ===========================================================================

  // Widths follow the timing fields of cfg_t, at their largest values
  localparam cfg_t CfgShape = '0;

  localparam int unsigned ClMax = (1 << $bits(CfgShape.cl)) - 1;
  localparam int unsigned CwlMax = (1 << $bits(CfgShape.cwl)) - 1;
  localparam int unsigned RtrsMax = (1 << $bits(CfgShape.rtrs)) - 1;
  localparam int unsigned RlMax = ClMax + 2;

  localparam int unsigned RcdWidth = $bits(CfgShape.rcd);
  localparam int unsigned RpWidth = $bits(CfgShape.rp);
  localparam int unsigned RasWidth = $bits(CfgShape.ras);
  localparam int unsigned RcWidth = $bits(CfgShape.rc);
  localparam int unsigned RtpWidth = $bits(CfgShape.rtp);
  localparam int unsigned WrecWidth = $clog2(CwlMax + 4 + (1 << $bits(CfgShape.wr)));
  localparam int unsigned CcdWidth = $bits(CfgShape.ccd_l);
  localparam int unsigned RrdWidth = $bits(CfgShape.rrd_l);
  localparam int unsigned WtrWidth = $clog2(CwlMax + 4 + (1 << $bits(CfgShape.wtr_l)));
  localparam int unsigned FawWidth = $bits(CfgShape.faw);
  localparam int unsigned RfcWidth = $bits(CfgShape.rfc);
  localparam int unsigned XsWidth = $bits(CfgShape.xs);
  localparam int unsigned ZqcsWidth = $bits(CfgShape.zqcs);
  localparam int unsigned ZqinitWidth = $bits(CfgShape.zqinit);
  localparam int unsigned ModWidth = $bits(CfgShape.mod);
  localparam int unsigned MrdWidth = $bits(CfgShape.mrd);
  localparam int unsigned DllkWidth = $bits(CfgShape.dllk);
  localparam int unsigned XsdllWidth = $bits(CfgShape.xsdll);
  localparam int unsigned CkesrWidth = $bits(CfgShape.ckesr);
  localparam int unsigned RtwWidth = $clog2(RlMax + 6 + 1);
  localparam int unsigned SwitchWidth = $clog2(RlMax + 4 + RtrsMax + 1);

  // ===========================================================================
  // Counter loads and answers
  // ===========================================================================

  // Counter loads for a command on one phase
  typedef struct packed {
    logic [RcdWidth-1:0]    rcd;
    logic [RpWidth-1:0]     rp;
    logic [RasWidth-1:0]    ras;
    logic [RcWidth-1:0]     rc;
    logic [RrdWidth-1:0]    rrd_s;
    logic [RrdWidth-1:0]    rrd_l;
    logic [FawWidth-1:0]    faw;
    logic [DllkWidth-1:0]   dllk;
    logic [XsdllWidth-1:0]  xsdll;
    logic [CkesrWidth-1:0]  ckesr;
    logic [RfcWidth-1:0]    rfc;
    logic [ZqcsWidth-1:0]   zqcs;
    logic [ZqinitWidth-1:0] zqinit;
    logic [ModWidth-1:0]    mod;
    logic [MrdWidth-1:0]    mrd;
    logic [XsWidth-1:0]     xs;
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

  // Register commands that load the counters of one rank
  typedef struct packed {
    logic act;
    logic pre;
    logic ref_cmd;
    logic zqcs;
    logic zqcl;
    logic mrs;
    logic dll_reset;
    logic sre;
    logic srx;
    logic cas;
    logic rd;
    logic wr;
    logic other_rd;
    logic other_wr;
  } rank_cmd_t;

  // Rank answers, before the self-refresh state and the register command
  typedef struct packed {
    logic [Limits-1:0] block;
    logic [Limits-1:0] mrs;
    logic [Limits-1:0] act;
    logic [Limits-1:0] rd;
    logic [Limits-1:0] wr;
    logic [Limits-1:0] prea;
    logic [Limits-1:0] idle;
    logic [Limits-1:0] srx;
  } rank_ok_t;

  // ===========================================================================
  // Register command
  // ===========================================================================

  // Distances that a command in the DFI command register can still break
  typedef enum logic [4:0] {
    DistRcd        = 5'd0,
    DistRp         = 5'd1,
    DistRas        = 5'd2,
    DistRc         = 5'd3,
    DistRtp        = 5'd4,
    DistWrec       = 5'd5,
    DistCcdS       = 5'd6,
    DistCcdL       = 5'd7,
    DistRrdS       = 5'd8,
    DistRrdL       = 5'd9,
    DistWtrS       = 5'd10,
    DistWtrL       = 5'd11,
    DistRtw        = 5'd12,
    DistSwitchSame = 5'd13,
    DistSwitchRtw  = 5'd14,
    DistSwitchWtr  = 5'd15,
    DistDllk       = 5'd16,
    DistXsdll      = 5'd17,
    DistCkesr      = 5'd18,
    DistRfc        = 5'd19,
    DistZqcs       = 5'd20,
    DistZqinit     = 5'd21,
    DistMod        = 5'd22,
    DistXs         = 5'd23,
    DistMrd        = 5'd24
  } dist_e;

  localparam int unsigned Dists = 25;

  // Bit [d][q][k] is set when a command on phase q of the register is too
  // close for a command at limit k
  typedef logic [Dists-1:0][Phases-1:0][Limits-1:0] close_t;

  // What one register command holds off in every scope it can share with an
  // answer, before its target is known
  typedef struct packed {
    logic [Limits-1:0] any;
    logic [Limits-1:0] act;
    logic [Limits-1:0] prea;
    logic [Limits-1:0] rd;
    logic [Limits-1:0] rd_dll;
    logic [Limits-1:0] idle;
    logic [Limits-1:0] mrs;
    logic [Limits-1:0] srx_after_sre;
    logic [Limits-1:0] group_act;
    logic [Limits-1:0] bank_act;
    logic [Limits-1:0] bank_pre;
    logic [Limits-1:0] bank_cas;
  } row_hold_t;

  typedef struct packed {
    logic [Limits-1:0] here_rd;
    logic [Limits-1:0] here_wr;
    logic [Limits-1:0] here_prea;
    logic [Limits-1:0] other_rd;
    logic [Limits-1:0] other_wr;
    logic [Limits-1:0] any_wr;
    logic [Limits-1:0] group_rd;
    logic [Limits-1:0] group_wr;
    logic [Limits-1:0] bank_pre;
  } cas_hold_t;

  // What the register commands hold off, decoded ahead of the register. Rank
  // fields already carry the command's rank, while group and bank holds are
  // kept once and applied through the one-hot targets.
  typedef struct packed {
    logic [RanksMax-1:0][Limits-1:0]   any;
    logic [RanksMax-1:0][Limits-1:0]   act;
    logic [RanksMax-1:0][Limits-1:0]   prea;
    logic [RanksMax-1:0][Limits-1:0]   rd;
    logic [RanksMax-1:0][Limits-1:0]   wr;
    logic [RanksMax-1:0][Limits-1:0]   idle;
    logic [RanksMax-1:0][Limits-1:0]   mrs;
    logic [RanksMax-1:0][Limits-1:0]   srx_after_sre;
    logic [RanksMax-1:0]               srx;
    logic [RanksMax*BankGroupsMax-1:0] row_group;
    logic [RanksMax*BankGroupsMax-1:0] cas_group;
    logic [BankIds-1:0]                row_bank;
    logic [BankIds-1:0]                cas_bank;
    logic [Limits-1:0]                 group_act;
    logic [Limits-1:0]                 group_rd;
    logic [Limits-1:0]                 group_wr;
    logic [Limits-1:0]                 bank_act;
    logic [Limits-1:0]                 bank_pre;
    logic [Limits-1:0]                 bank_cas;
    logic [Limits-1:0]                 bank_cas_pre;
  } hold_t;

endpackage
