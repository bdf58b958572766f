// =============================================================================
// tb_timing_pkg.sv : timestamp reference model of DDR4 timing
// =============================================================================

package tb_timing_pkg;

  import pdc_pkg::*;

  // ===========================================================================
  // Timing set
  // ===========================================================================

  // Distances in memory clocks, in the units of the timing registers
  typedef struct {
    int cl;
    int cwl;
    int rcd;
    int rp;
    int ras;
    int rc;
    int rtp;
    int wr;
    int ccd_s;
    int ccd_l;
    int rrd_s;
    int rrd_l;
    int faw;
    int wtr_s;
    int wtr_l;
    int rfc;
    int xs;
    int mrd;
    int mod;
    int zqinit;
    int zqcs;
    int dllk;
    int xsdll;
    int rtrs;
    int ckesr;
    bit rd_dbi;
  } timing_set_t;

  // DDR4-2133 set of the register map at reset
  function automatic timing_set_t reset_set();
    timing_set_t set;
    set.cl     = 15;
    set.cwl    = 11;
    set.rcd    = 15;
    set.rp     = 15;
    set.ras    = 36;
    set.rc     = 51;
    set.rtp    = 8;
    set.wr     = 16;
    set.ccd_s  = 4;
    set.ccd_l  = 6;
    set.rrd_s  = 6;
    set.rrd_l  = 7;
    set.faw    = 32;
    set.wtr_s  = 3;
    set.wtr_l  = 8;
    set.rfc    = 374;
    set.xs     = 385;
    set.mrd    = 8;
    set.mod    = 24;
    set.zqinit = 1024;
    set.zqcs   = 128;
    set.dllk   = 768;
    set.xsdll  = 768;
    set.rtrs   = 2;
    set.ckesr  = 7;
    set.rd_dbi = 1'b0;
    return set;
  endfunction

  // Largest value of every field, to exercise counter widths
  function automatic timing_set_t full_set();
    timing_set_t set;
    set.cl     = 63;
    set.cwl    = 63;
    set.rcd    = 63;
    set.rp     = 63;
    set.ras    = 127;
    set.rc     = 255;
    set.rtp    = 31;
    set.wr     = 63;
    set.ccd_s  = 15;
    set.ccd_l  = 15;
    set.rrd_s  = 31;
    set.rrd_l  = 31;
    set.faw    = 127;
    set.wtr_s  = 31;
    set.wtr_l  = 31;
    set.rfc    = 1023;
    set.xs     = 1023;
    set.mrd    = 31;
    set.mod    = 63;
    set.zqinit = 2047;
    set.zqcs   = 255;
    set.dllk   = 2047;
    set.xsdll  = 2047;
    set.rtrs   = 7;
    set.ckesr  = 31;
    set.rd_dbi = 1'b1;
    return set;
  endfunction

  // Small random values, so that every constraint is met and broken often
  function automatic timing_set_t random_set();
    timing_set_t set;
    set.cl     = 1 + $urandom_range(0, 24);
    set.cwl    = 1 + $urandom_range(0, 20);
    set.rcd    = $urandom_range(0, 14);
    set.rp     = $urandom_range(0, 14);
    set.ras    = $urandom_range(0, 30);
    set.rc     = $urandom_range(0, 40);
    set.rtp    = $urandom_range(0, 10);
    set.wr     = $urandom_range(0, 16);
    set.ccd_s  = $urandom_range(0, 6);
    set.ccd_l  = $urandom_range(0, 9);
    set.rrd_s  = $urandom_range(0, 8);
    set.rrd_l  = $urandom_range(0, 10);
    set.faw    = $urandom_range(0, 40);
    set.wtr_s  = $urandom_range(0, 6);
    set.wtr_l  = $urandom_range(0, 10);
    set.rfc    = $urandom_range(0, 60);
    set.xs     = $urandom_range(0, 70);
    set.mrd    = $urandom_range(0, 10);
    set.mod    = $urandom_range(0, 30);
    set.zqinit = $urandom_range(0, 90);
    set.zqcs   = $urandom_range(0, 40);
    set.dllk   = $urandom_range(0, 80);
    set.xsdll  = $urandom_range(0, 80);
    set.rtrs   = $urandom_range(0, 7);
    set.ckesr  = $urandom_range(0, 12);
    set.rd_dbi = 1'($urandom_range(0, 1));
    return set;
  endfunction

  function automatic cfg_t to_cfg(input timing_set_t set);
    cfg_t cfg;
    cfg              = '0;
    cfg.cl           = 6'(set.cl);
    cfg.cwl          = 6'(set.cwl);
    cfg.rcd          = 6'(set.rcd);
    cfg.rp           = 6'(set.rp);
    cfg.ras          = 7'(set.ras);
    cfg.rc           = 8'(set.rc);
    cfg.rtp          = 5'(set.rtp);
    cfg.wr           = 6'(set.wr);
    cfg.ccd_s        = 4'(set.ccd_s);
    cfg.ccd_l        = 4'(set.ccd_l);
    cfg.rrd_s        = 5'(set.rrd_s);
    cfg.rrd_l        = 5'(set.rrd_l);
    cfg.faw          = 7'(set.faw);
    cfg.wtr_s        = 5'(set.wtr_s);
    cfg.wtr_l        = 5'(set.wtr_l);
    cfg.rfc          = 10'(set.rfc);
    cfg.xs           = 10'(set.xs);
    cfg.mrd          = 5'(set.mrd);
    cfg.mod          = 6'(set.mod);
    cfg.zqinit       = 11'(set.zqinit);
    cfg.zqcs         = 8'(set.zqcs);
    cfg.dllk         = 11'(set.dllk);
    cfg.xsdll        = 11'(set.xsdll);
    cfg.rtrs         = 3'(set.rtrs);
    cfg.ckesr        = 5'(set.ckesr);
    cfg.rd_dbi_en    = set.rd_dbi;

    // Fields this unit must ignore get noise
    cfg.refi         = 16'($urandom);
    cfg.xpr          = 10'($urandom);
    cfg.tphy_wrlat   = 6'($urandom);
    cfg.tphy_wrdata  = 4'($urandom);
    cfg.trddata_en   = 6'($urandom);
    cfg.dm_en        = 1'($urandom);
    cfg.wr_dbi_en    = 1'($urandom);
    cfg.rd_age_limit = 12'($urandom);
    return cfg;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  localparam int Never = -1_000_000_000;

  // Keeps the memory-clock time of the last command of every kind at every
  // bank, bank group and rank, and the data window of the last READ and
  // WRITE of every rank. A command is legal at time t when every DDR4
  // distance to those times is met.
  class timing_model;

    timing_set_t set;
    int          ranks;
    int          groups;

    // Bank
    int          bank_act      [RanksMax] [BankGroupsMax] [BanksPerGroup];
    int          bank_pre      [RanksMax] [BankGroupsMax] [BanksPerGroup];
    int          bank_rd       [RanksMax] [BankGroupsMax] [BanksPerGroup];
    int          bank_wr       [RanksMax] [BankGroupsMax] [BanksPerGroup];

    // Bank group
    int          group_act     [RanksMax] [BankGroupsMax];
    int          group_cas     [RanksMax] [BankGroupsMax];
    int          group_wr      [RanksMax] [BankGroupsMax];

    // Rank
    int          rank_act      [RanksMax] [            4];
    int          rank_cas      [RanksMax];
    int          rank_wr       [RanksMax];
    int          rank_pre      [RanksMax];
    int          rank_ref      [RanksMax];
    int          rank_mrs      [RanksMax];
    int          rank_dll_reset[RanksMax];
    int          rank_zqcs     [RanksMax];
    int          rank_zqcl     [RanksMax];
    int          rank_sre      [RanksMax];
    int          rank_srx      [RanksMax];
    bit          self_refresh  [RanksMax];

    // Data bus
    int          last_rd;
    int          rd_window_end [RanksMax];
    int          wr_window_end [RanksMax];

    function new(int ranks, int groups);
      this.ranks  = ranks;
      this.groups = groups;
      this.set    = reset_set();
      clear();
    endfunction

    function void clear();
      for (int r = 0; r < RanksMax; r++) begin
        for (int g = 0; g < BankGroupsMax; g++) begin
          for (int b = 0; b < BanksPerGroup; b++) begin
            bank_act[r][g][b] = Never;
            bank_pre[r][g][b] = Never;
            bank_rd[r][g][b]  = Never;
            bank_wr[r][g][b]  = Never;
          end
          group_act[r][g] = Never;
          group_cas[r][g] = Never;
          group_wr[r][g]  = Never;
        end
        for (int i = 0; i < 4; i++) begin
          rank_act[r][i] = Never;
        end
        rank_cas[r]       = Never;
        rank_wr[r]        = Never;
        rank_pre[r]       = Never;
        rank_ref[r]       = Never;
        rank_mrs[r]       = Never;
        rank_dll_reset[r] = Never;
        rank_zqcs[r]      = Never;
        rank_zqcl[r]      = Never;
        rank_sre[r]       = Never;
        rank_srx[r]       = Never;
        self_refresh[r]   = 1'b0;
        rd_window_end[r]  = Never;
        wr_window_end[r]  = Never;
      end
      last_rd = Never;
    endfunction

    function int read_latency();
      return set.cl + (set.rd_dbi ? 2 : 0);
    endfunction

    // -------------------------------------------------------------------------
    // Rules
    // -------------------------------------------------------------------------

    // REF, ZQ, MRS and SRX hold off every later command but MRS
    function bit rank_free(int r, int t);
      return (t - rank_ref[r] >= set.rfc) && (t - rank_zqcs[r] >= set.zqcs)
          && (t - rank_zqcl[r] >= set.zqinit) && (t - rank_mrs[r] >= set.mod)
          && (t - rank_srx[r] >= set.xs);
    endfunction

    // Banks idle, tRP after the last precharge of the rank
    function bit rank_idle(int r, int t);
      return t - rank_pre[r] >= set.rp;
    endfunction

    function bit pre_ok(int r, int g, int b, int t);
      return (t - bank_act[r][g][b] >= set.ras) && (t - bank_rd[r][g][b] >= set.rtp)
          && (t - bank_wr[r][g][b] >= set.cwl + 4 + set.wr);
    endfunction

    // Data of a new command must start tRTRS after the data of every other rank
    function bit switch_ok(int r, int start);
      for (int other = 0; other < ranks; other++) begin
        if (other != r) begin
          if (start < rd_window_end[other] + set.rtrs) return 1'b0;
          if (start < wr_window_end[other] + set.rtrs) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit legal(cmd_op_e op, int r, int g, int b, int t);
      if (r >= ranks) return 1'b0;
      if (op inside {CMD_ACT, CMD_PRE, CMD_RD, CMD_WR} && g >= groups) return 1'b0;

      if (self_refresh[r]) begin
        return (op == CMD_SRX) && (t - rank_sre[r] >= set.ckesr);
      end

      case (op)
        CMD_ACT: begin
          return rank_free(r, t) && (t - bank_act[r][g][b] >= set.rc) &&
              (t - bank_pre[r][g][b] >= set.rp) && (t - group_act[r][g] >= set.rrd_l) &&
              (t - rank_act[r][0] >= set.rrd_s) && (t - rank_act[r][3] >= set.faw);
        end
        CMD_PRE:                              return rank_free(r, t) && pre_ok(r, g, b, t);
        CMD_PREA: begin
          if (!rank_free(r, t)) return 1'b0;
          for (int gg = 0; gg < groups; gg++) begin
            for (int bb = 0; bb < BanksPerGroup; bb++) begin
              if (!pre_ok(r, gg, bb, t)) return 1'b0;
            end
          end
          return 1'b1;
        end
        CMD_RD: begin
          return rank_free(r, t) && (t - bank_act[r][g][b] >= set.rcd) &&
              (t - group_cas[r][g] >= set.ccd_l) && (t - rank_cas[r] >= set.ccd_s) &&
              (t - group_wr[r][g] >= set.cwl + 4 + set.wtr_l) &&
              (t - rank_wr[r] >= set.cwl + 4 + set.wtr_s) && (t - rank_dll_reset[r] >= set.dllk) &&
              (t - rank_srx[r] >= set.xsdll) && switch_ok(r, t + read_latency());
        end
        CMD_WR: begin
          return rank_free(r, t) && (t - bank_act[r][g][b] >= set.rcd) &&
              (t - group_cas[r][g] >= set.ccd_l) && (t - rank_cas[r] >= set.ccd_s) &&
              (t - last_rd >= read_latency() + 4 + 2 - set.cwl) && switch_ok(r, t + set.cwl);
        end
        CMD_REF, CMD_ZQCS, CMD_ZQCL, CMD_SRE: return rank_free(r, t) && rank_idle(r, t);
        CMD_MRS: begin
          return rank_idle(r, t) && (t - rank_mrs[r] >= set.mrd) && (t - rank_ref[r] >= set.rfc) &&
              (t - rank_zqcs[r] >= set.zqcs) && (t - rank_zqcl[r] >= set.zqinit) &&
              (t - rank_srx[r] >= set.xs);
        end
        default:                              return 1'b0;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // History
    // -------------------------------------------------------------------------

    function void issue(cmd_op_e op, int r, int g, int b, bit dll_reset, int t);
      case (op)
        CMD_ACT: begin
          bank_act[r][g][b] = t;
          group_act[r][g]   = t;
          for (int i = 3; i > 0; i--) begin
            rank_act[r][i] = rank_act[r][i-1];
          end
          rank_act[r][0] = t;
        end
        CMD_PRE: begin
          bank_pre[r][g][b] = t;
          rank_pre[r]       = t;
        end
        CMD_PREA: begin
          for (int gg = 0; gg < BankGroupsMax; gg++) begin
            for (int bb = 0; bb < BanksPerGroup; bb++) begin
              bank_pre[r][gg][bb] = t;
            end
          end
          rank_pre[r] = t;
        end
        CMD_RD: begin
          bank_rd[r][g][b] = t;
          group_cas[r][g]  = t;
          rank_cas[r]      = t;
          last_rd          = t;
          rd_window_end[r] = t + read_latency() + 4;
        end
        CMD_WR: begin
          bank_wr[r][g][b] = t;
          group_cas[r][g]  = t;
          group_wr[r][g]   = t;
          rank_cas[r]      = t;
          rank_wr[r]       = t;
          wr_window_end[r] = t + set.cwl + 4;
        end
        CMD_REF:  rank_ref[r] = t;
        CMD_ZQCS: rank_zqcs[r] = t;
        CMD_ZQCL: rank_zqcl[r] = t;
        CMD_MRS: begin
          rank_mrs[r] = t;
          if (dll_reset) rank_dll_reset[r] = t;
        end
        CMD_SRE: begin
          rank_sre[r]     = t;
          self_refresh[r] = 1'b1;
        end
        CMD_SRX: begin
          rank_srx[r]     = t;
          self_refresh[r] = 1'b0;
        end
        default:  ;
      endcase
    endfunction

  endclass

endpackage
