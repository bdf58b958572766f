// =============================================================================
// pdc_ddr4_pkg.sv : DDR4 command types and behavioral device model
// =============================================================================

package pdc_ddr4_pkg;

  import pdc_dram_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    CmdDes,
    CmdAct,
    CmdRd,
    CmdWr,
    CmdPre,
    CmdPrea,
    CmdRef,
    CmdMrs,
    CmdZqcl,
    CmdZqcs,
    CmdSre,
    CmdSrx,
    CmdNop,
    CmdReserved
  } command_e;

  localparam int unsigned CommandCount = 14;

  // One decoded command. Row is the open row for RD and WR, the opcode for MRS.
  typedef struct packed {
    longint unsigned cycle;
    longint unsigned mclk;
    int unsigned     phase;
    command_e        command;
    int unsigned     rank;
    int unsigned     bg;
    int unsigned     bank;
    int unsigned     row;
    int unsigned     column;
    int unsigned     address;
  } command_record_t;

  localparam longint Never = -(longint'(1) <<< 40);
  localparam int MaxRefreshDebt = 8;
  localparam int Banks = 16;
  localparam int BankGroups = 4;

  function automatic string command_name(command_e command);
    case (command)
      CmdDes:  return "DES";
      CmdAct:  return "ACT";
      CmdRd:   return "RD";
      CmdWr:   return "WR";
      CmdPre:  return "PRE";
      CmdPrea: return "PREA";
      CmdRef:  return "REF";
      CmdMrs:  return "MRS";
      CmdZqcl: return "ZQCL";
      CmdZqcs: return "ZQCS";
      CmdSre:  return "SRE";
      CmdSrx:  return "SRX";
      CmdNop:  return "NOP";
      default: return "RFU";
    endcase
  endfunction

  // Decode of a selected phase with CKE high, from ACT_n and A16:A14
  function automatic command_e decode(logic act_n, logic [17:0] address);
    if (act_n !== 1'b1) return CmdAct;
    case (address[16:14])
      3'b000:  return CmdMrs;
      3'b001:  return CmdRef;
      3'b010:  return address[10] ? CmdPrea : CmdPre;
      3'b100:  return CmdWr;
      3'b101:  return CmdRd;
      3'b110:  return address[10] ? CmdZqcl : CmdZqcs;
      3'b111:  return CmdNop;
      default: return CmdReserved;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  class pdc_ddr4_log;
    int unsigned errors;
    int unsigned rule_errors[string];

    function void report(string source, longint mclk, int unsigned rank, string command,
                         string rule, string expected, string seen);
      errors++;
      if (rule_errors.exists(rule)) rule_errors[rule]++;
      else rule_errors[rule] = 1;
      $error("%s: mclk %0d rank %0d %s: %s expected %s, seen %s", source, mclk, rank, command,
             rule, expected, seen);
    endfunction

    function int unsigned count(string rule);
      return rule_errors.exists(rule) ? rule_errors[rule] : 0;
    endfunction
  endclass

  // Shared by every model of the testbench
  pdc_ddr4_log log_handle;

  function automatic pdc_ddr4_log model_log();
    if (log_handle == null) log_handle = new;
    return log_handle;
  endfunction

  // ---------------------------------------------------------------------------
  // Burst
  // ---------------------------------------------------------------------------

  // Eight transfers of DQ, byte lane l of transfer i at index i * lanes + l.
  // pin_n is DM_n or DBI_n as seen on the DRAM pin.
  class pdc_ddr4_burst;
    int unsigned  rank;
    longint       command_mclk;
    longint       data_mclk;
    longint       enable_mclk;
    longint       ready_cycle  [ 2];
    int unsigned  beats_sent;
    bit           filled;
    byte unsigned data         [];
    bit           pin_n        [];

    function new(int unsigned lanes);
      data  = new[8 * lanes];
      pin_n = new[8 * lanes];
    endfunction
  endclass

  typedef struct packed {
    int unsigned bg;
    int unsigned bank;
    int unsigned row;
    int unsigned column;
    longint      mclk;
  } access_t;

  // ---------------------------------------------------------------------------
  // Device model, one per rank
  // ---------------------------------------------------------------------------

  class pdc_ddr4_device;

    int unsigned            rank;
    int unsigned            lanes;
    int unsigned            bank_groups;
    pdc_dram_cfg            cfg;
    pdc_ddr4_log            log;

    // Storage and mode registers
    byte unsigned           memory[longint unsigned];
    logic            [13:0] mode                     [         8];
    bit                     mode_set                 [         8];

    // Pins and power state
    bit                     reset_n_q;
    bit                     cke_q;
    bit                     cke_started;
    bit                     self_refresh;
    bit                     power_down;
    bit                     zqcl_seen;
    bit                     cke_in_reset_flagged;
    longint                 reset_low_at;
    longint                 init_start_at;
    longint                 reset_high_at;
    longint                 cke_rise_at;
    longint                 sre_at;
    longint                 srx_at;
    longint                 init_end_at;

    // Bank state
    bit                     open                     [     Banks];
    int unsigned            open_row                 [     Banks];
    longint                 act_at                   [     Banks];
    longint                 pre_at                   [     Banks];
    longint                 rd_at                    [     Banks];
    longint                 wr_end_at                [     Banks];

    // Bank group and rank timing
    longint                 act_bg_at                [BankGroups];
    longint                 cas_bg_at                [BankGroups];
    longint                 wr_end_bg_at             [BankGroups];
    longint                 act_window               [         $];
    longint                 pre_any_at;
    longint                 ref_at;
    longint                 mrs_at;
    longint                 zqcl_at;
    longint                 zqcs_at;
    longint                 dll_reset_at;

    // Refresh debt
    int                     refresh_debt;
    longint                 refi_count;
    bit                     debt_flagged;
    longint unsigned        refreshes;

    // Column accesses waiting for their data
    access_t                read_queue               [         $];
    access_t                write_queue              [         $];

    function new(int unsigned rank, int unsigned lanes, int unsigned bank_groups, pdc_dram_cfg cfg);
      this.rank        = rank;
      this.lanes       = lanes;
      this.bank_groups = bank_groups;
      this.cfg         = cfg;
      this.log         = model_log();
      power_on();
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    function void power_on();
      memory.delete();
      foreach (mode[i]) begin
        mode[i]     = '0;
        mode_set[i] = 1'b0;
      end
      reset_n_q            = 1'b0;
      cke_q                = 1'b0;
      cke_started          = 1'b0;
      self_refresh         = 1'b0;
      power_down           = 1'b0;
      zqcl_seen            = 1'b0;
      cke_in_reset_flagged = 1'b0;
      reset_low_at         = 0;
      init_start_at        = Never;
      reset_high_at        = Never;
      cke_rise_at          = Never;
      sre_at               = Never;
      srx_at               = Never;
      init_end_at          = Never;
      foreach (open[b]) begin
        open[b]      = 1'b0;
        open_row[b]  = 0;
        act_at[b]    = Never;
        pre_at[b]    = Never;
        rd_at[b]     = Never;
        wr_end_at[b] = Never;
      end
      foreach (act_bg_at[g]) begin
        act_bg_at[g]    = Never;
        cas_bg_at[g]    = Never;
        wr_end_bg_at[g] = Never;
      end
      act_window.delete();
      pre_any_at   = Never;
      ref_at       = Never;
      mrs_at       = Never;
      zqcl_at      = Never;
      zqcs_at      = Never;
      dll_reset_at = Never;
      refresh_debt = 0;
      refi_count   = 0;
      debt_flagged = 1'b0;
      read_queue.delete();
      write_queue.delete();
    endfunction

    function void init_started(longint mclk);
      if (init_start_at == Never) init_start_at = mclk;
    endfunction

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------

    function void flag(longint mclk, command_e command, string rule, string expected, string seen);
      log.report("ddr4", mclk, rank, command_name(command), rule, expected, seen);
    endfunction

    function void check_distance(longint mclk, command_e command, string rule, longint since,
                                 longint unsigned minimum);
      if (since != Never && mclk - since < longint'(minimum))
        flag(mclk, command, rule, $sformatf(">= %0d", minimum), $sformatf("%0d", mclk - since));
    endfunction

    function longint latest_other(longint times[BankGroups], int unsigned group);
      longint latest = Never;
      for (int g = 0; g < BankGroups; g++) begin
        if (g != int'(group) && times[g] > latest) latest = times[g];
      end
      return latest;
    endfunction

    function int unsigned open_banks();
      int unsigned count = 0;
      foreach (open[b]) count += open[b];
      return count;
    endfunction

    function bit init_ready();
      for (int i = 0; i < 7; i++) begin
        if (!mode_set[i]) return 1'b0;
      end
      return zqcl_seen;
    endfunction

    function bit read_dbi();
      return mode[5][12];
    endfunction

    function int unsigned read_latency();
      return cfg.cl + (read_dbi() ? 2 : 0);
    endfunction

    function void check_idle(longint mclk, command_e command);
      if (open_banks() != 0)
        flag(mclk, command, "bank state", "all banks closed", $sformatf(
             "%0d banks open", open_banks()));
      check_distance(mclk, command, "tRP", pre_any_at, cfg.rp);
    endfunction

    function void check_initialized(longint mclk, command_e command);
      if (!init_ready()) flag(mclk, command, "init sequence", "MR0-MR6 and ZQCL done", "not done");
    endfunction

    // Rank-wide waits that every command honors
    function void check_common(longint mclk, command_e command);
      check_distance(mclk, command, "tXPR", cke_rise_at, cfg.xpr);
      check_distance(mclk, command, "tRFC", ref_at, cfg.rfc);
      if (command == CmdMrs) check_distance(mclk, command, "tMRD", mrs_at, cfg.mrd);
      else check_distance(mclk, command, "tMOD", mrs_at, cfg.mod);
      check_distance(mclk, command, "tZQinit", zqcl_at, cfg.zqinit);
      check_distance(mclk, command, "tZQCS", zqcs_at, cfg.zqcs);
      if (command == CmdRd) begin
        if (cfg.xsdll >= cfg.xs) check_distance(mclk, command, "tXSDLL", srx_at, cfg.xsdll);
        else check_distance(mclk, command, "tXS", srx_at, cfg.xs);
        check_distance(mclk, command, "tDLLK", dll_reset_at, cfg.dllk);
      end else begin
        check_distance(mclk, command, "tXS", srx_at, cfg.xs);
      end
    endfunction

    // -------------------------------------------------------------------------
    // One memory clock of pins
    // -------------------------------------------------------------------------

    function command_record_t clock(longint mclk, logic reset_n, logic cke, logic cs_n, logic act_n,
                                    logic [17:0] address, logic [1:0] bg, logic [1:0] bank);
      command_record_t record;
      bit              reset_high = (reset_n === 1'b1);
      bit              cke_high = (cke === 1'b1);
      bit              selected = (cs_n === 1'b0);
      command_e        command = CmdDes;

      record         = '0;
      record.mclk    = mclk;
      record.rank    = rank;
      record.bg      = int'(bg);
      record.bank    = int'(bank);
      record.address = int'(address);

      // Reset
      if (!reset_high) begin
        if (reset_n_q) begin
          power_on();
          reset_low_at = mclk;
        end
        if (cke_high && !cke_in_reset_flagged) begin
          flag(mclk, CmdDes, "CKE in reset", "CKE low while RESET_n low", "CKE high");
          cke_in_reset_flagged = 1'b1;
        end
        record.command = CmdDes;
        return record;
      end

      if (!reset_n_q) begin
        longint since = (init_start_at > reset_low_at) ? init_start_at : reset_low_at;
        // RESET_n is shared, so only rank 0 reports its wait
        if (rank == 0) check_distance(mclk, CmdDes, "T_INIT_RESET", since, cfg.init_reset);
        reset_n_q     = 1'b1;
        reset_high_at = mclk;
      end

      // CKE edges
      if (cke_high && !cke_q) begin
        if (self_refresh) begin
          check_distance(mclk, CmdSrx, "tCKESR", sre_at, cfg.ckesr);
          self_refresh = 1'b0;
          srx_at       = mclk;
          command      = CmdSrx;
        end else if (power_down) begin
          power_down = 1'b0;
        end else if (!cke_started) begin
          check_distance(mclk, CmdDes, "T_INIT_CKE", reset_high_at, cfg.init_cke);
          cke_started = 1'b1;
          cke_rise_at = mclk;
        end
      end else if (!cke_high && cke_q) begin
        if (selected && decode(act_n, address) == CmdRef) begin
          check_common(mclk, CmdSre);
          check_idle(mclk, CmdSre);
          check_initialized(mclk, CmdSre);
          self_refresh = 1'b1;
          sre_at       = mclk;
          command      = CmdSre;
        end else begin
          // Commands with CKE low are the DFI checker's to report
          if (!selected) flag(mclk, CmdDes, "power-down", "CKE falls only with SRE", "deselect");
          power_down = 1'b1;
        end
      end
      cke_q = cke_high;

      if (cke_high && selected) command = execute(mclk, decode(act_n, address), address, bg, bank);

      tick_refresh(mclk);

      record.command = command;
      if (command == CmdAct) record.row = int'(address[15:0]);
      if (command inside {CmdRd, CmdWr}) begin
        record.row    = open_row[bank_index(bg, bank)];
        record.column = int'(address[9:0]);
      end
      if (command == CmdMrs) begin
        record.row  = int'(address[13:0]);
        record.bank = int'({bg[0], bank});
      end
      return record;
    endfunction

    function int unsigned bank_index(logic [1:0] bg, logic [1:0] bank);
      return int'({bg, bank});
    endfunction

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------

    function command_e execute(longint mclk, command_e command, logic [17:0] address,
                               logic [1:0] bg, logic [1:0] bank);
      int unsigned b = bank_index(bg, bank);
      int unsigned g = int'(bg);

      if (command inside {CmdNop, CmdReserved}) begin
        flag(mclk, command, "command encoding", "a DDR4 command", command_name(command));
        return command;
      end

      check_common(mclk, command);

      case (command)
        CmdAct: begin
          check_initialized(mclk, command);
          if (open[b]) begin
            flag(mclk, command, "bank state", "bank closed", $sformatf(
                 "bg %0d bank %0d open", g, bank));
          end
          check_distance(mclk, command, "tRC", act_at[b], cfg.rc);
          check_distance(mclk, command, "tRP", pre_at[b], cfg.rp);
          check_distance(mclk, command, "tRRD_L", act_bg_at[g], cfg.rrd_l);
          check_distance(mclk, command, "tRRD_S", latest_other(act_bg_at, g), cfg.rrd_s);
          if (act_window.size() == 4) check_distance(mclk, command, "tFAW", act_window[0], cfg.faw);
          act_window.push_back(mclk);
          if (act_window.size() > 4) void'(act_window.pop_front());
          open[b]      = 1'b1;
          open_row[b]  = int'(address[15:0]);
          act_at[b]    = mclk;
          act_bg_at[g] = mclk;
        end

        CmdRd, CmdWr: begin
          access_t access;
          if (!open[b]) begin
            flag(mclk, command, "bank state", "bank open", $sformatf(
                 "bg %0d bank %0d closed", g, bank));
          end
          check_distance(mclk, command, "tRCD", act_at[b], cfg.rcd);
          check_distance(mclk, command, "tCCD_L", cas_bg_at[g], cfg.ccd_l);
          check_distance(mclk, command, "tCCD_S", latest_other(cas_bg_at, g), cfg.ccd_s);
          access.bg     = g;
          access.bank   = int'(bank);
          access.row    = open[b] ? open_row[b] : 0;
          access.column = int'({address[9:3], 3'b000});
          access.mclk   = mclk;
          if (command == CmdRd) begin
            check_distance(mclk, command, "tWTR_L", wr_end_bg_at[g], cfg.wtr_l);
            check_distance(mclk, command, "tWTR_S", latest_other(wr_end_bg_at, g), cfg.wtr_s);
            read_queue.push_back(access);
            rd_at[b] = mclk;
          end else begin
            write_queue.push_back(access);
            wr_end_at[b]    = mclk + cfg.cwl + 4;
            wr_end_bg_at[g] = mclk + cfg.cwl + 4;
          end
          cas_bg_at[g] = mclk;
        end

        CmdPre: begin
          if (open[b]) precharge(mclk, command, b);
        end

        CmdPrea: begin
          foreach (open[i]) begin
            if (open[i]) precharge(mclk, command, i);
          end
        end

        CmdRef: begin
          check_idle(mclk, command);
          check_initialized(mclk, command);
          ref_at = mclk;
          refreshes++;
          refresh_debt--;
          if (refresh_debt < -MaxRefreshDebt) begin
            flag(mclk, command, "refresh pull-in", $sformatf("<= %0d ahead", MaxRefreshDebt),
                 $sformatf("%0d ahead", -refresh_debt));
          end
        end

        CmdMrs: begin
          check_idle(mclk, command);
          mode_register_set(mclk, int'({bg[0], bank}), address[13:0]);
          if (bg[1] !== 1'b0 || {bg[0], bank} == 3'd7) begin
            flag(mclk, command, "mode register", "MR0 to MR6", $sformatf("%0d", {bg, bank}));
          end
          mrs_at = mclk;
        end

        CmdZqcl, CmdZqcs: begin
          check_idle(mclk, command);
          if (command == CmdZqcl) begin
            zqcl_at = mclk;
            if (!zqcl_seen) begin
              init_end_at = mclk + cfg.zqinit;
              if (dll_reset_at != Never && dll_reset_at + cfg.dllk > init_end_at)
                init_end_at = dll_reset_at + cfg.dllk;
            end
            zqcl_seen = 1'b1;
          end else begin
            zqcs_at = mclk;
          end
        end

        default: ;
      endcase
      return command;
    endfunction

    function void precharge(longint mclk, command_e command, int unsigned b);
      check_distance(mclk, command, "tRAS", act_at[b], cfg.ras);
      check_distance(mclk, command, "tRTP", rd_at[b], cfg.rtp);
      check_distance(mclk, command, "tWR", wr_end_at[b], cfg.wr);
      open[b]    = 1'b0;
      pre_at[b]  = mclk;
      pre_any_at = mclk;
    endfunction

    // -------------------------------------------------------------------------
    // Mode registers
    // -------------------------------------------------------------------------

    function void cross_check(longint mclk, string rule, int unsigned programmed,
                              int unsigned decoded);
      if (programmed != decoded)
        flag(mclk, CmdMrs, rule, $sformatf("%0d", programmed), $sformatf("%0d", decoded));
    endfunction

    function void mode_register_set(longint mclk, int unsigned index, logic [13:0] opcode);
      int unsigned cl_table [16] = '{9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 23, 17, 19, 21};
      int unsigned wr_table [ 8] = '{10, 12, 14, 16, 18, 20, 24, 22};
      int unsigned cwl_table[ 8] = '{9, 10, 11, 12, 14, 16, 18, 20};

      if (index > 6) return;
      mode[index]     = opcode;
      mode_set[index] = 1'b1;

      case (index)
        0: begin
          cross_check(mclk, "MR0 CL", cfg.cl, cl_table[{opcode[6:4], opcode[2]}]);
          if (!opcode[13]) begin
            cross_check(mclk, "MR0 WR", cfg.wr, wr_table[opcode[11:9]]);
            cross_check(mclk, "MR0 RTP", cfg.rtp, wr_table[opcode[11:9]] / 2);
          end else begin
            flag(mclk, CmdMrs, "MR0 WR", "WR 10 to 24", $sformatf("A13 set, %h", opcode));
          end
          if (opcode[1:0] > 2'd1) flag(mclk, CmdMrs, "MR0 BL", "BL8", "BC4");
          if (opcode[8]) dll_reset_at = mclk;
        end
        1: begin
          if (opcode[7]) flag(mclk, CmdMrs, "mode unsupported", "no write leveling", "MR1 A7");
        end
        2:       cross_check(mclk, "MR2 CWL", cfg.cwl, cwl_table[opcode[5:3]]);
        3: begin
          if (opcode[2]) flag(mclk, CmdMrs, "mode unsupported", "no MPR", "MR3 A2");
          if (opcode[8:6] != 3'd0) flag(mclk, CmdMrs, "mode unsupported", "1x refresh", "MR3 FGR");
        end
        4: begin
          if (opcode[12:11] != 2'd0)
            flag(mclk, CmdMrs, "mode unsupported", "1 clock preambles", "MR4 A12:A11");
        end
        5: begin
          if (opcode[10] && opcode[11])
            flag(mclk, CmdMrs, "MR5 DM and DBI", "one of DM and write DBI", "both");
        end
        6:       cross_check(mclk, "MR6 tCCD_L", cfg.ccd_l, int'(opcode[12:10]) + 4);
        default: ;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Refresh debt
    // -------------------------------------------------------------------------

    // The debt is frozen in self-refresh, as the DDR4 standard keeps the count
    // of postponed and pulled-in refreshes across it.
    function void tick_refresh(longint mclk);
      if (init_end_at == Never || mclk < init_end_at || self_refresh) return;
      refi_count++;
      if (refi_count >= longint'(cfg.refi)) begin
        refi_count = 0;
        refresh_debt++;
      end
      if (refresh_debt > MaxRefreshDebt) begin
        if (!debt_flagged) begin
          flag(mclk, CmdRef, "refresh debt", $sformatf("<= %0d owed", MaxRefreshDebt), $sformatf(
               "%0d owed", refresh_debt));
        end
        debt_flagged = 1'b1;
      end else begin
        debt_flagged = 1'b0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Data
    // -------------------------------------------------------------------------

    function longint unsigned address_key(int unsigned bg, int unsigned bank, int unsigned row,
                                          int unsigned column, int unsigned lane);
      return {31'd0, bg[1:0], bank[1:0], row[15:0], column[9:0], lane[2:0]};
    endfunction

    function byte unsigned load(int unsigned bg, int unsigned bank, int unsigned row,
                                int unsigned column, int unsigned lane);
      longint unsigned key = address_key(bg, bank, row, column, lane);
      if (memory.exists(key)) return memory[key];
      return unwritten_byte(rank, bg, bank, row, column, lane);
    endfunction

    function void store(int unsigned bg, int unsigned bank, int unsigned row, int unsigned column,
                        int unsigned lane, byte unsigned value);
      memory[address_key(bg, bank, row, column, lane)] = value;
    endfunction

    // Data of the oldest WRITE, as driven on DQ and DM_n/DBI_n
    function void write_burst(pdc_ddr4_burst burst);
      access_t access;
      bit      dm = mode[5][10];
      bit      dbi = mode[5][11] && !mode[5][10];
      if (write_queue.size() == 0) return;
      access = write_queue.pop_front();
      for (int i = 0; i < 8; i++) begin
        for (int l = 0; l < int'(lanes); l++) begin
          int unsigned  n = i * lanes + l;
          byte unsigned value = burst.data[n];
          if (dm && !burst.pin_n[n]) continue;
          if (dbi && !burst.pin_n[n]) value = ~value;
          store(access.bg, access.bank, access.row, access.column + i, l, value);
        end
      end
    endfunction

    // Data of the oldest READ, with read DBI applied on the way out
    function void read_burst(pdc_ddr4_burst burst);
      access_t access;
      burst.filled = 1'b1;
      if (read_queue.size() == 0) return;
      access = read_queue.pop_front();
      for (int i = 0; i < 8; i++) begin
        for (int l = 0; l < int'(lanes); l++) begin
          int unsigned  n = i * lanes + l;
          byte unsigned value = load(access.bg, access.bank, access.row, access.column + i, l);
          bit           invert = read_dbi() && ($countones(value) < 4);
          burst.data[n]  = invert ? ~value : value;
          burst.pin_n[n] = !invert;
        end
      end
    endfunction

  endclass

endpackage
