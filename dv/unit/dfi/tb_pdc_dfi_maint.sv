// =============================================================================
// tb_pdc_dfi_maint.sv : directed testbench for pdc_dfi and pdc_maint
// =============================================================================

module tb_pdc_dfi_maint;
  import pdc_pkg::*;

  localparam int unsigned DqWidth = 64;
  localparam int unsigned Ranks = 2;
  localparam int unsigned DataWidth = 4 * DqWidth;
  localparam int unsigned MaskWidth = DataWidth / 8;
  localparam int unsigned PhaseData = 2 * DqWidth;
  localparam int unsigned PhaseMask = DqWidth / 4;
  localparam int unsigned ErrorPrintLimit = 40;

  // DDR4 command pins: RAS_n, CAS_n and WE_n sit on A16, A15 and A14
  localparam int unsigned PinRas = 16;
  localparam int unsigned PinCas = 15;
  localparam int unsigned PinWe = 14;
  localparam int unsigned PinBl = 12;
  localparam int unsigned PinAp = 10;

  typedef enum int {
    EvAct,
    EvPre,
    EvPrea,
    EvRef,
    EvSre,
    EvSrx,
    EvMrs,
    EvWr,
    EvRd,
    EvZqcl,
    EvZqcs,
    EvCkeUp,
    EvBad
  } event_e;

  typedef struct {
    longint mc;
    event_e kind;
    int     rank;
    int     mr;
    int     opcode;
    bit     blocked;
  } dram_event_t;

  typedef struct {
    tag_t tag;
    bit   beat;
  } fetch_exp_t;

  // ===========================================================================
  // Clock, reset and DUT signals
  // ===========================================================================

  logic                                            clk = 1'b0;
  logic                                            rst_n;
  longint                                          cyc = 0;
  int                                              passed = 0;
  int                                              failed = 0;
  int                                              print_from = 0;
  int                                              known_failed = 0;
  string                                           known_case = "";
  string                                           known_list           [string];

  cfg_t                                            cfg;
  ctrl_cmd_t                                       ctrl;
  maint_status_t                                   status;
  dram_cmd_t                                       bench_row;
  dram_cmd_t                                       bench_cas;
  dram_cmd_t                                       sched_row;
  dram_cmd_t                                       row_cmd;
  dram_cmd_t                                       row_sent;
  dram_cmd_t                                       cas_sent;
  dfi_ctrl_t                                       bench_dfi_ctrl;
  dfi_ctrl_t                                       maint_dfi_ctrl;
  dfi_ctrl_t                                       dfi_ctrl;
  bit                                              use_maint = 1'b0;

  logic                                            rd_fifo_ready;
  logic                                            rd_inflight_empty;
  logic                                            wr_fetch;
  tag_t                                            wr_fetch_tag;
  logic                                            wr_fetch_beat;
  logic          [DataWidth-1:0]                   wr_data;
  logic          [MaskWidth-1:0]                   wr_mask;
  logic                                            rd_valid;
  tag_t                                            rd_tag;
  logic                                            rd_beat;
  logic          [DataWidth-1:0]                   rd_data;
  logic          [MaskWidth-1:0]                   rd_dbi;
  logic                                            unexpected_rd;

  logic          [   Phases-1:0]                   dfi_act_n;
  logic          [   Phases-1:0][DfiAddrWidth-1:0] dfi_address;
  logic          [   Phases-1:0][   BankWidth-1:0] dfi_bank;
  logic          [   Phases-1:0][     BgWidth-1:0] dfi_bg;
  logic          [   Phases-1:0][       Ranks-1:0] dfi_cs_n;
  logic          [   Phases-1:0][       Ranks-1:0] dfi_cke;
  logic          [   Phases-1:0][       Ranks-1:0] dfi_odt;
  logic                                            dfi_reset_n;
  logic          [   Phases-1:0]                   dfi_wrdata_en;
  logic          [   Phases-1:0][   PhaseData-1:0] dfi_wrdata;
  logic          [   Phases-1:0][   PhaseMask-1:0] dfi_wrdata_mask;
  logic          [   Phases-1:0]                   dfi_rddata_en;
  logic          [   Phases-1:0][   PhaseData-1:0] dfi_rddata;
  logic          [   Phases-1:0]                   dfi_rddata_valid;
  logic          [   Phases-1:0][   PhaseMask-1:0] dfi_rddata_dbi;
  logic                                            dfi_init_start;
  logic                                            dfi_init_complete;

  logic                                            admit_en;
  logic                                            port_enable;
  logic          [ RanksMax-1:0]                   rank_block;
  logic                                            maint_cmd_valid;
  dram_cmd_t                                       maint_cmd;
  bit                                              one_rank = 1'b0;
  logic                                            two_rank_rst_n;
  logic                                            one_rank_rst_n;
  maint_status_t                                   two_rank_status;
  maint_status_t                                   one_rank_status;
  dfi_ctrl_t                                       two_rank_dfi_ctrl;
  dfi_ctrl_t                                       one_rank_dfi_ctrl;
  logic                                            two_rank_admit_en;
  logic                                            one_rank_admit_en;
  logic                                            two_rank_port_enable;
  logic                                            one_rank_port_enable;
  logic          [ RanksMax-1:0]                   two_rank_block;
  logic          [ RanksMax-1:0]                   one_rank_block;
  logic                                            two_rank_cmd_valid;
  logic                                            one_rank_cmd_valid;
  dram_cmd_t                                       two_rank_cmd;
  dram_cmd_t                                       one_rank_cmd;
  logic                                            maint_cmd_ready;
  logic          [ RanksMax-1:0]                   rank_idle;
  logic                                            queues_empty;
  legal_t                                          legal_now;

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  assign row_cmd  = use_maint ? sched_row : bench_row;
  assign dfi_ctrl = use_maint ? maint_dfi_ctrl : bench_dfi_ctrl;

  pdc_dfi #(
      .DQ_WIDTH(DqWidth),
      .RANKS   (Ranks)
  ) u_dfi (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .row_cmd_i          (row_cmd),
      .cas_cmd_i          (bench_cas),
      .dfi_ctrl_i         (dfi_ctrl),
      .row_sent_o         (row_sent),
      .cas_sent_o         (cas_sent),
      .close_i            ('0),
      .faw_third_ok_i     ('1),
      .hold_o             (),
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
      .dfi_act_n_o        (dfi_act_n),
      .dfi_address_o      (dfi_address),
      .dfi_bank_o         (dfi_bank),
      .dfi_bg_o           (dfi_bg),
      .dfi_cs_n_o         (dfi_cs_n),
      .dfi_cke_o          (dfi_cke),
      .dfi_odt_o          (dfi_odt),
      .dfi_reset_n_o      (dfi_reset_n),
      .dfi_wrdata_en_o    (dfi_wrdata_en),
      .dfi_wrdata_o       (dfi_wrdata),
      .dfi_wrdata_mask_o  (dfi_wrdata_mask),
      .dfi_rddata_en_o    (dfi_rddata_en),
      .dfi_rddata_i       (dfi_rddata),
      .dfi_rddata_valid_i (dfi_rddata_valid),
      .dfi_rddata_dbi_i   (dfi_rddata_dbi),
      .dfi_init_start_o   (dfi_init_start),
      .dfi_init_complete_i(dfi_init_complete)
  );

  // The one-rank sequencer takes the place of the two-rank one while
  // one_rank is set, and the other is held in reset. The DFI stays two ranks
  // wide, with rank 1 never selected and its CKE low.
  assign two_rank_rst_n  = rst_n && !one_rank;
  assign one_rank_rst_n  = rst_n && one_rank;
  assign status          = one_rank ? one_rank_status : two_rank_status;
  assign maint_dfi_ctrl  = one_rank ? one_rank_dfi_ctrl : two_rank_dfi_ctrl;
  assign admit_en        = one_rank ? one_rank_admit_en : two_rank_admit_en;
  assign port_enable     = one_rank ? one_rank_port_enable : two_rank_port_enable;
  assign rank_block      = one_rank ? one_rank_block : two_rank_block;
  assign maint_cmd_valid = one_rank ? one_rank_cmd_valid : two_rank_cmd_valid;
  assign maint_cmd       = one_rank ? one_rank_cmd : two_rank_cmd;

  pdc_maint #(
      .RANKS(Ranks)
  ) u_maint (
      .clk_i              (clk),
      .rst_ni             (two_rank_rst_n),
      .cfg_i              (cfg),
      .ctrl_i             (ctrl),
      .status_o           (two_rank_status),
      .dfi_ctrl_o         (two_rank_dfi_ctrl),
      .dfi_init_complete_i(dfi_init_complete),
      .admit_en_o         (two_rank_admit_en),
      .port_enable_o      (two_rank_port_enable),
      .rank_block_o       (two_rank_block),
      .maint_cmd_valid_o  (two_rank_cmd_valid),
      .maint_cmd_o        (two_rank_cmd),
      .maint_cmd_ready_i  (maint_cmd_ready),
      .rank_idle_i        (rank_idle),
      .queues_empty_i     (queues_empty),
      .rd_inflight_empty_i(rd_inflight_empty),
      .legal_now_i        (legal_now)
  );

  pdc_maint #(
      .RANKS(1)
  ) u_maint_one (
      .clk_i              (clk),
      .rst_ni             (one_rank_rst_n),
      .cfg_i              (cfg),
      .ctrl_i             (ctrl),
      .status_o           (one_rank_status),
      .dfi_ctrl_o         (one_rank_dfi_ctrl),
      .dfi_init_complete_i(dfi_init_complete),
      .admit_en_o         (one_rank_admit_en),
      .port_enable_o      (one_rank_port_enable),
      .rank_block_o       (one_rank_block),
      .maint_cmd_valid_o  (one_rank_cmd_valid),
      .maint_cmd_o        (one_rank_cmd),
      .maint_cmd_ready_i  (maint_cmd_ready),
      .rank_idle_i        (rank_idle),
      .queues_empty_i     (queues_empty),
      .rd_inflight_empty_i(rd_inflight_empty),
      .legal_now_i        (legal_now)
  );

  // ===========================================================================
  // Checking helpers
  // ===========================================================================

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else if (known_case != "") begin
      known_failed++;
      if (known_failed <= ErrorPrintLimit) begin
        $display("KNOWN clock %0d: %s", cyc, what);
      end
    end else begin
      failed++;
      // The first few failures of a test are printed past the overall limit
      if (failed <= ErrorPrintLimit || failed - print_from <= 5) begin
        $display("FAIL clock %0d: %s", cyc, what);
      end
    end
  endfunction

  // Known failures, listed by name as for the top-level runs. The make
  // targets run the bench from the top of the tree.
  task automatic read_known_list();
    int    fd;
    string line;
    fd = $fopen("dv/tests/known_failing.txt", "r");
    if (fd == 0) return;
    forever begin
      string name;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", name) == 1 && name[0] != "#") known_list[name] = line;
    end
    $fclose(fd);
  endtask

  // Failures inside a listed case count as known, and a listed case that
  // passes is reported
  function automatic void known_case_begin(input string name);
    known_case = known_list.exists(name) ? name : "";
  endfunction

  function automatic void known_case_end(input int known_at_start);
    if (known_case != "" && known_failed == known_at_start) begin
      $display("  passed, but listed as known failing: %s", known_case);
    end
    known_case = "";
  endfunction

  // Register reset values of the register header
  task automatic default_cfg();
    cfg               = '0;
    cfg.cl            = 15;
    cfg.cwl           = 11;
    cfg.rcd           = 15;
    cfg.rp            = 15;
    cfg.ras           = 36;
    cfg.rc            = 51;
    cfg.rtp           = 8;
    cfg.wr            = 16;
    cfg.ccd_s         = 4;
    cfg.ccd_l         = 6;
    cfg.rrd_s         = 6;
    cfg.rrd_l         = 7;
    cfg.faw           = 32;
    cfg.wtr_s         = 3;
    cfg.wtr_l         = 8;
    cfg.rfc           = 374;
    cfg.refi          = 8320;
    cfg.xpr           = 385;
    cfg.xs            = 385;
    cfg.mrd           = 8;
    cfg.mod           = 24;
    cfg.zqinit        = 1024;
    cfg.zqcs          = 128;
    cfg.dllk          = 768;
    cfg.xsdll         = 768;
    cfg.rtrs          = 2;
    cfg.ckesr         = 7;
    cfg.init_reset    = 213334;
    cfg.init_cke      = 533334;
    cfg.ref_postpone  = 8;
    cfg.ref_pullin    = 8;
    cfg.zqcs_interval = 128;
    cfg.refresh_en    = 1'b1;
    cfg.zqcs_en       = 1'b1;
    cfg.tphy_wrlat    = 9;
    cfg.tphy_wrdata   = 2;
    cfg.trddata_en    = 13;
    cfg.odt_wr_rank0  = 2'b01;
    cfg.odt_wr_rank1  = 2'b10;
    cfg.map_mode      = MAP_ROW_COL_BANK;
    cfg.dm_en         = 1'b1;
    cfg.mr[0]         = 14'h0730;
    cfg.mr[1]         = 14'h0301;
    cfg.mr[2]         = 14'h0010;
    cfg.mr[3]         = 14'h0000;
    cfg.mr[4]         = 14'h0000;
    cfg.mr[5]         = 14'h0400;
    cfg.mr[6]         = 14'h0814;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Drive just after the falling edge, so monitors sampling on that edge see
  // the previous values.
  task automatic next_drive();
    @(negedge clk);
    #1;
  endtask

  function automatic dram_cmd_t make_cmd(input cmd_op_e op, input bit phase, input int rank,
                                         input int bg, input int bank, input int addr,
                                         input tag_t tag);
    dram_cmd_t cmd;
    cmd       = '0;
    cmd.valid = 1'b1;
    cmd.op    = op;
    cmd.phase = phase;
    cmd.rank  = RankWidth'(rank);
    cmd.bg    = BgWidth'(bg);
    cmd.bank  = BankWidth'(bank);
    cmd.addr  = DfiAddrWidth'(addr);
    cmd.tag   = tag;
    return cmd;
  endfunction

  function automatic tag_t make_tag(input int id);
    tag_t tag;
    tag.merge      = 1'b0;
    tag.merge_slot = MergeIdxWidth'($urandom);
    tag.port       = PortWidth'($urandom);
    tag.slot       = SlotWidth'(id);
    tag.burst      = BurstIdxWidth'(id >> SlotWidth);
    return tag;
  endfunction

  function automatic logic [DataWidth-1:0] random_beat();
    logic [DataWidth-1:0] value;
    for (int i = 0; i < DataWidth / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  // ===========================================================================
  // Expected DDR4 pins, written from the command truth table
  // ===========================================================================

  typedef struct packed {
    logic                    act_n;
    logic [DfiAddrWidth-1:0] address;
    logic [BankWidth-1:0]    bank;
    logic [BgWidth-1:0]      bg;
    logic [Ranks-1:0]        cs_n;
  } pins_t;

  function automatic pins_t deselect_pins();
    return '{act_n: 1'b1, address: '0, bank: '0, bg: '0, cs_n: '1};
  endfunction

  function automatic pins_t expected_pins(input dram_cmd_t cmd);
    pins_t pins;
    bit    ras_n;
    bit    cas_n;
    bit    we_n;
    pins = deselect_pins();
    if (cmd.op == CMD_SRX) begin
      return pins;
    end
    pins.cs_n[cmd.rank] = 1'b0;
    case (cmd.op)
      CMD_ACT: begin
        pins.act_n   = 1'b0;
        pins.address = {2'b00, cmd.addr[15:0]};
        pins.bg      = cmd.bg;
        pins.bank    = cmd.bank;
        return pins;
      end
      CMD_MRS:            {ras_n, cas_n, we_n} = 3'b000;
      CMD_REF, CMD_SRE:   {ras_n, cas_n, we_n} = 3'b001;
      CMD_PRE, CMD_PREA:  {ras_n, cas_n, we_n} = 3'b010;
      CMD_WR:             {ras_n, cas_n, we_n} = 3'b100;
      CMD_RD:             {ras_n, cas_n, we_n} = 3'b101;
      CMD_ZQCL, CMD_ZQCS: {ras_n, cas_n, we_n} = 3'b110;
      default:            {ras_n, cas_n, we_n} = 3'b111;
    endcase
    pins.address[PinRas] = ras_n;
    pins.address[PinCas] = cas_n;
    pins.address[PinWe]  = we_n;
    case (cmd.op)
      CMD_MRS: begin
        pins.address[13:0] = cmd.addr[13:0];
        pins.bg            = {1'b0, cmd.bg[0]};
        pins.bank          = cmd.bank;
      end
      CMD_PRE: begin
        pins.bg   = cmd.bg;
        pins.bank = cmd.bank;
      end
      CMD_PREA, CMD_ZQCL: pins.address[PinAp] = 1'b1;
      CMD_WR, CMD_RD: begin
        pins.address[PinBl] = 1'b1;
        pins.address[9:0]   = cmd.addr[9:0];
        pins.bg             = cmd.bg;
        pins.bank           = cmd.bank;
      end
      default:            ;
    endcase
    return pins;
  endfunction

  function automatic pins_t seen_pins(input int p);
    return
    '{
        act_n: dfi_act_n[p],
        address: dfi_address[p],
        bank: dfi_bank[p],
        bg: dfi_bg[p],
        cs_n: dfi_cs_n[p]
    }
    ;
  endfunction

  // ===========================================================================
  // DFI pin decoder and command log
  // ===========================================================================

  dram_event_t             events            [$];
  logic        [Ranks-1:0] last_cke;
  bit          [Ranks-1:0] cke_seen_high;
  logic        [Ranks-1:0] block_before;
  bit                      log_events = 1'b0;

  function automatic void log_event(input longint mc, input event_e kind, input int rank,
                                    input int mr, input int opcode);
    dram_event_t ev;
    ev.mc      = mc;
    ev.kind    = kind;
    ev.rank    = rank;
    ev.mr      = mr;
    ev.opcode  = opcode;
    ev.blocked = block_before[rank];
    events.push_back(ev);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      last_cke      = '0;
      cke_seen_high = '0;
      block_before  = '1;
    end else if (log_events) begin
      logic [Ranks-1:0] cke;
      cke = last_cke;
      for (int p = 0; p < Phases; p++) begin
        longint                    mc;
        int                        selected;
        int                        rank;
        logic   [DfiAddrWidth-1:0] a;
        mc       = 2 * cyc + p;
        a        = dfi_address[p];
        selected = 0;
        rank     = 0;
        for (int r = 0; r < Ranks; r++) begin
          if (!dfi_cs_n[p][r]) begin
            selected++;
            rank = r;
          end
        end

        // CKE edges: the first rise is the init raise, later rises are SRX
        for (int r = 0; r < Ranks; r++) begin
          if (dfi_cke[p][r] && !cke[r]) begin
            if (selected != 0) begin
              log_event(mc, EvBad, r, 0, 0);
            end
            log_event(mc, cke_seen_high[r] ? EvSrx : EvCkeUp, r, 0, 0);
            cke_seen_high[r] = 1'b1;
          end
        end

        if (selected > 1) begin
          log_event(mc, EvBad, rank, 0, 0);
        end else if (selected == 1) begin
          if (!dfi_act_n[p]) begin
            log_event(mc, EvAct, rank, 0, int'(a));
          end else begin
            case ({
              a[PinRas], a[PinCas], a[PinWe]
            })
              3'b000:  log_event(mc, EvMrs, rank, {dfi_bg[p][0], dfi_bank[p]}, int'(a[13:0]));
              3'b001: begin
                if (!dfi_cke[p][rank] && cke[rank]) begin
                  log_event(mc, EvSre, rank, 0, 0);
                end else begin
                  log_event(mc, EvRef, rank, 0, 0);
                end
              end
              3'b010:  log_event(mc, a[PinAp] ? EvPrea : EvPre, rank, 0, 0);
              3'b100:  log_event(mc, EvWr, rank, 0, int'(a[9:0]));
              3'b101:  log_event(mc, EvRd, rank, 0, int'(a[9:0]));
              3'b110:  log_event(mc, a[PinAp] ? EvZqcl : EvZqcs, rank, 0, 0);
              default: log_event(mc, EvBad, rank, 0, 0);
            endcase
          end
        end

        // Any other CKE fall is an error
        for (int r = 0; r < Ranks; r++) begin
          if (!dfi_cke[p][r] && cke[r] &&
              !(selected == 1 && rank == r && dfi_act_n[p] &&
                {a[PinRas], a[PinCas], a[PinWe]} == 3'b001)) begin
            log_event(mc, EvBad, r, 0, 0);
          end
        end
        cke = dfi_cke[p];
      end
      last_cke     = cke;
      block_before = rank_block[Ranks-1:0];
    end
  end

  // ===========================================================================
  // Command register seen by the timing tracker
  // ===========================================================================

  // The exported commands are the ones driven one clock earlier
  dram_cmd_t row_before;
  dram_cmd_t cas_before;

  always @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      check(row_sent == row_before && cas_sent == cas_before, "command register export");
    end
    row_before <= row_cmd;
    cas_before <= bench_cas;
  end

  // ===========================================================================
  // Rank legality and scheduler model for maintenance commands
  // ===========================================================================

  // Each maintenance command keeps the next one of its rank off for a
  // distance in memory clocks: the DDR4 timing when timed_legality is set,
  // a random 0 to 8 otherwise. A command taken in clock k is on the DFI in
  // clock k + 1, so distances are counted between issue clocks. As the
  // scheduler does, a command is taken in the first clock in which it is
  // legal on the phase opposite the READ. A WRITE also keeps PREA of its
  // rank off until CWL + 4 + tWR after it, in both modes.
  bit     timed_legality = 1'b0;
  longint rank_free_mc          [Ranks];
  longint recovery_mc           [Ranks];
  bit     rank_in_sr            [Ranks];
  bit     accept_now = 1'b0;
  bit     accept_phase = 1'b0;

  assign maint_cmd_ready = use_maint && maint_cmd_valid && accept_now;

  always_comb begin
    sched_row = '0;
    if (maint_cmd_ready) begin
      sched_row       = maint_cmd;
      sched_row.phase = accept_phase;
    end
  end

  function automatic int maint_distance(input cmd_op_e op);
    if (!timed_legality) return $urandom_range(0, 8);
    case (op)
      CMD_PREA: return int'(cfg.rp);
      CMD_REF:  return int'(cfg.rfc);
      CMD_ZQCS: return int'(cfg.zqcs);
      CMD_ZQCL: return int'(cfg.zqinit);
      CMD_MRS:  return int'(cfg.mod);
      CMD_SRE:  return int'(cfg.ckesr);
      CMD_SRX:  return int'(cfg.xs);
      default:  return 0;
    endcase
  endfunction

  function automatic bit maint_legal_on(input dram_cmd_t cmd, input bit phase);
    case (cmd.op)
      CMD_PREA:           return legal_now.prea[cmd.rank][phase];
      CMD_REF:            return legal_now.ref_cmd[cmd.rank][phase];
      CMD_MRS:            return legal_now.mrs[cmd.rank][phase];
      CMD_ZQCS, CMD_ZQCL: return legal_now.zq[cmd.rank][phase];
      CMD_SRE:            return legal_now.sre[cmd.rank][phase];
      CMD_SRX:            return legal_now.srx[cmd.rank][phase];
      default:            return 1'b0;
    endcase
  endfunction

  always @(negedge clk) begin
    #1;
    if (!rst_n) begin
      rank_free_mc = '{default: 0};
      recovery_mc  = '{default: 0};
      rank_in_sr   = '{default: 1'b0};
    end

    // Write recovery from the WRITE in the DFI command register
    if (cas_sent.valid && cas_sent.op == CMD_WR) begin
      recovery_mc[cas_sent.rank] = 2 * cyc + cas_sent.phase + cfg.cwl + 4 + cfg.wr;
    end

    // Answers for this clock from the commands of earlier clocks
    for (int r = 0; r < Ranks; r++) begin
      for (int p = 0; p < Phases; p++) begin
        bit ok;
        ok                      = (2 * cyc + p >= rank_free_mc[r]);
        legal_now.prea[r][p]    = ok && !rank_in_sr[r] && (2 * cyc + p >= recovery_mc[r]);
        legal_now.ref_cmd[r][p] = ok && !rank_in_sr[r];
        legal_now.mrs[r][p]     = ok && !rank_in_sr[r];
        legal_now.zq[r][p]      = ok && !rank_in_sr[r];
        legal_now.sre[r][p]     = ok && !rank_in_sr[r];
        legal_now.srx[r][p]     = ok && rank_in_sr[r];
      end
    end

    accept_phase = !cfg.trddata_en[0];
    accept_now   = use_maint && maint_cmd_valid && maint_legal_on(maint_cmd, accept_phase);
    if (accept_now) begin
      rank_free_mc[maint_cmd.rank] = 2 * cyc + accept_phase + maint_distance(maint_cmd.op);
      if (maint_cmd.op == CMD_SRE) rank_in_sr[maint_cmd.rank] = 1'b1;
      if (maint_cmd.op == CMD_SRX) rank_in_sr[maint_cmd.rank] = 1'b0;
    end
  end

  // PHY init handshake
  int init_start_clocks = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      init_start_clocks = 0;
      dfi_init_complete = 1'b0;
    end else if (dfi_init_start) begin
      init_start_clocks++;
      if (init_start_clocks >= 5) begin
        dfi_init_complete = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Data timing monitor
  // ===========================================================================

  bit                         check_timing = 1'b0;
  bit                         exp_wen             [longint];
  bit                         exp_ren             [longint];
  logic       [    Ranks-1:0] exp_odt             [longint];
  logic       [PhaseData-1:0] exp_wdata           [longint];
  logic       [PhaseMask-1:0] exp_wmask           [longint];
  fetch_exp_t                 exp_fetch           [longint];
  logic       [DataWidth-1:0] beat_data           [int];
  logic       [MaskWidth-1:0] beat_mask           [int];
  logic       [DataWidth-1:0] drive_data          [longint];
  logic       [MaskWidth-1:0] drive_mask          [longint];
  int                         fetches_seen = 0;

  always @(negedge clk) begin
    if (check_timing) begin
      for (int p = 0; p < Phases; p++) begin
        longint             mc;
        logic   [Ranks-1:0] odt;
        mc  = 2 * cyc + p;
        odt = exp_odt.exists(mc) ? exp_odt[mc] : '0;
        check(dfi_wrdata_en[p] == exp_wen.exists(mc), $sformatf(
              "wrdata_en mc %0d phase %0d is %0b", mc, p, dfi_wrdata_en[p]));
        check(dfi_rddata_en[p] == exp_ren.exists(mc), $sformatf(
              "rddata_en mc %0d phase %0d is %0b", mc, p, dfi_rddata_en[p]));
        check(dfi_odt[p] == odt, $sformatf(
              "odt mc %0d phase %0d is %b, expected %b", mc, p, dfi_odt[p], odt));
        if (exp_wdata.exists(mc)) begin
          check(dfi_wrdata[p] == exp_wdata[mc], $sformatf("wrdata mc %0d phase %0d", mc, p));
          check(dfi_wrdata_mask[p] == exp_wmask[mc], $sformatf("wrdata_mask mc %0d phase %0d", mc, p
                ));
        end
      end
      check(wr_fetch == exp_fetch.exists(cyc), $sformatf("wr_fetch is %0b", wr_fetch));
      if (wr_fetch && exp_fetch.exists(cyc)) begin
        check(wr_fetch_tag == exp_fetch[cyc].tag && wr_fetch_beat == exp_fetch[cyc].beat, $sformatf(
              "fetch tag %h beat %0d", wr_fetch_tag, wr_fetch_beat));
      end
    end

    // Datapath model: data for a fetch arrives WrFetchLead - 1 clocks later
    if (wr_fetch) begin
      int key;
      fetches_seen++;
      key = 2 * int'(wr_fetch_tag.slot) + int'(wr_fetch_beat);
      if (beat_data.exists(key)) begin
        drive_data[cyc+WrFetchLead-1] = beat_data[key];
        drive_mask[cyc+WrFetchLead-1] = beat_mask[key];
      end
    end
    #1;
    wr_data = drive_data.exists(cyc) ? drive_data[cyc] : random_beat();
    wr_mask = drive_mask.exists(cyc) ? drive_mask[cyc] : MaskWidth'($urandom);
  end

  // A WRITE chosen in clock k is on the DFI in clock k + 1 on its phase
  task automatic expect_write(input longint k, input int id, input int rank, input tag_t tag);
    longint             t;
    longint             data_mc;
    int                 write_delay;
    logic   [Ranks-1:0] odt_ranks;
    write_delay = int'(cfg.tphy_wrlat) + int'(cfg.tphy_wrdata);
    t           = 2 * (k + 1) + (write_delay % 2);
    data_mc     = t + write_delay;
    for (int m = 0; m < 4; m++) begin
      exp_wen[t+cfg.tphy_wrlat+m] = 1'b1;
    end
    for (int b = 0; b < 2; b++) begin
      beat_data[2*id+b] = random_beat();
      beat_mask[2*id+b] = MaskWidth'({$urandom, $urandom});
      for (int p = 0; p < Phases; p++) begin
        exp_wdata[data_mc+2*b+p] = beat_data[2*id+b][p*PhaseData+:PhaseData];
        exp_wmask[data_mc+2*b+p] = beat_mask[2*id+b][p*PhaseMask+:PhaseMask];
      end
    end
    exp_fetch[data_mc/2-WrFetchLead]   = '{tag: tag, beat: 1'b0};
    exp_fetch[data_mc/2-WrFetchLead+1] = '{tag: tag, beat: 1'b1};
    odt_ranks                          = (rank == 0) ? cfg.odt_wr_rank0 : cfg.odt_wr_rank1;
    for (longint mc = t + cfg.cwl - 2; mc <= t + cfg.cwl + 3; mc++) begin
      exp_odt[mc] = (exp_odt.exists(mc) ? exp_odt[mc] : '0) | odt_ranks;
    end
  endtask

  task automatic expect_read(input longint k, input int rank);
    longint             t;
    int                 rl;
    int                 en_delay;
    logic   [Ranks-1:0] odt_ranks;
    t        = 2 * (k + 1) + (cfg.trddata_en % 2);
    rl       = int'(cfg.cl) + (cfg.rd_dbi_en ? 2 : 0);
    en_delay = int'(cfg.trddata_en) + (cfg.rd_dbi_en ? 2 : 0);
    for (int m = 0; m < 4; m++) begin
      exp_ren[t+en_delay+m] = 1'b1;
    end
    odt_ranks = (rank == 0) ? cfg.odt_rd_rank0 : cfg.odt_rd_rank1;
    for (longint mc = t + rl - 2; mc <= t + rl + 3; mc++) begin
      exp_odt[mc] = (exp_odt.exists(mc) ? exp_odt[mc] : '0) | odt_ranks;
    end
  endtask

  function automatic void clear_expectations();
    exp_wen.delete();
    exp_ren.delete();
    exp_odt.delete();
    exp_wdata.delete();
    exp_wmask.delete();
    exp_fetch.delete();
    beat_data.delete();
    beat_mask.delete();
    drive_data.delete();
    drive_mask.delete();
  endfunction

  // ===========================================================================
  // Test 1: command encoding on both phases
  // ===========================================================================

  task automatic test_encoding();
    cmd_op_e row_ops           [$];
    cmd_op_e cas_ops           [$];
    int      failures_at_start;

    row_ops = '{CMD_ACT, CMD_PRE, CMD_PREA, CMD_REF, CMD_MRS, CMD_ZQCL, CMD_ZQCS};
    cas_ops = '{CMD_RD, CMD_WR};

    $display("test: command encoding");
    failures_at_start = failed;
    default_cfg();
    use_maint      = 1'b0;
    bench_dfi_ctrl = '{dram_reset_n: 1'b1, cke: '1, init_start: 1'b0};
    apply_reset();

    for (int phase = 0; phase < Phases; phase++) begin
      // Put each CAS on this phase through the latency parities
      cfg.trddata_en  = 6'(12 + phase);
      cfg.tphy_wrlat  = 6'(4 + phase);
      cfg.tphy_wrdata = 2;

      for (int i = 0; i < row_ops.size() + cas_ops.size(); i++) begin
        dram_cmd_t cmd;
        bit        is_cas;
        int        addr;
        is_cas = (i >= row_ops.size());
        addr = (i == 0) ? int'($urandom_range(0, 65535)) :
            is_cas ? int'($urandom_range(0, 127)) * 8 : int'($urandom_range(0, 16383));
        cmd = make_cmd(
            is_cas ? cas_ops[i-row_ops.size()] : row_ops[i],
            phase[0],
            $urandom_range(
                0, Ranks - 1
            ),
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 3
            ),
            addr,
            make_tag(
                i)
        );
        next_drive();
        if (is_cas) begin
          bench_cas = cmd;
        end else begin
          bench_row = cmd;
        end
        next_drive();
        bench_row = '0;
        bench_cas = '0;
        #3;
        check(seen_pins(phase) == expected_pins(cmd), $sformatf(
              "%s phase %0d pins %h expected %h",
              cmd.op.name(),
              phase,
              seen_pins(
                  phase
              ),
              expected_pins(
                  cmd
              )
              ));
        check(seen_pins(1 - phase) == deselect_pins(), $sformatf(
              "%s idle phase %0d not a deselect", cmd.op.name(), 1 - phase));
      end

      // A row command and a CAS in one clock on opposite phases
      begin
        dram_cmd_t act;
        dram_cmd_t rd;
        act = make_cmd(CMD_ACT, 1'(1 - phase), 1, 2, 3, 16'hbeef, '0);
        rd  = make_cmd(CMD_RD, phase[0], 0, 1, 2, 10'h3f8, make_tag(3));
        next_drive();
        bench_row = act;
        bench_cas = rd;
        next_drive();
        bench_row = '0;
        bench_cas = '0;
        #3;
        check(seen_pins(1 - phase) == expected_pins(act), "ACT beside READ");
        check(seen_pins(phase) == expected_pins(rd), "READ beside ACT");
      end

      // SRE drops CKE on its own phase, SRX raises it on its own phase
      for (int r = 0; r < Ranks; r++) begin
        next_drive();
        bench_row = make_cmd(CMD_SRE, phase[0], r, 0, 0, 0, '0);
        next_drive();
        bench_row             = '0;
        bench_dfi_ctrl.cke[r] = 1'b0;
        #3;
        check(seen_pins(phase) == expected_pins(make_cmd(CMD_SRE, phase[0], r, 0, 0, 0, '0)),
              "SRE pins");
        for (int p = 0; p < Phases; p++) begin
          check(dfi_cke[p][r] == (p < phase), $sformatf("SRE rank %0d CKE phase %0d", r, p));
          check(dfi_cke[p][1-r] == 1'b1, "SRE leaves the other rank's CKE high");
        end
        next_drive();
        check(dfi_cke[0][r] == 1'b0 && dfi_cke[1][r] == 1'b0, "CKE low after SRE");
        bench_row = make_cmd(CMD_SRX, phase[0], r, 0, 0, 0, '0);
        next_drive();
        bench_row             = '0;
        bench_dfi_ctrl.cke[r] = 1'b1;
        #3;
        check(seen_pins(0) == deselect_pins() && seen_pins(1) == deselect_pins(),
              "SRX is a deselect");
        for (int p = 0; p < Phases; p++) begin
          check(dfi_cke[p][r] == (p >= phase), $sformatf("SRX rank %0d CKE phase %0d", r, p));
        end
        next_drive();
        check(dfi_cke[0][r] == 1'b1 && dfi_cke[1][r] == 1'b1, "CKE high after SRX");
      end
    end

    // Reset and init-start levels pass through one register
    next_drive();
    bench_dfi_ctrl.dram_reset_n = 1'b0;
    bench_dfi_ctrl.init_start   = 1'b1;
    #3;
    check(dfi_reset_n == 1'b1 && dfi_init_start == 1'b0, "levels not early");
    next_drive();
    check(dfi_reset_n == 1'b0 && dfi_init_start == 1'b1, "levels registered once");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 2: write enable, data, mask, fetch and ODT timing
  // ===========================================================================

  task automatic test_write_timing(input int wrlat, input int wrdata, input int cwl);
    int gaps              [$] = '{2, 2, 3, 5, 2, 7, 2, 4};
    int failures_at_start;
    int fetch_base;

    $display("test: write timing, tphy_wrlat %0d tphy_wrdata %0d CWL %0d", wrlat, wrdata, cwl);
    failures_at_start = failed;
    default_cfg();
    cfg.tphy_wrlat   = 6'(wrlat);
    cfg.tphy_wrdata  = 4'(wrdata);
    cfg.cwl          = 6'(cwl);
    cfg.odt_wr_rank0 = 2'($urandom_range(1, 3));
    cfg.odt_wr_rank1 = 2'($urandom_range(1, 3));
    use_maint        = 1'b0;
    bench_dfi_ctrl   = '{dram_reset_n: 1'b1, cke: '1, init_start: 1'b0};
    clear_expectations();
    apply_reset();
    fetch_base   = fetches_seen;
    check_timing = 1'b1;

    for (int i = 0; i < gaps.size(); i++) begin
      int rank;
      rank = i % Ranks;
      repeat (gaps[i] - 1) next_drive();
      next_drive();
      bench_cas =
          make_cmd(CMD_WR, 1'((wrlat + wrdata) % 2), rank, i % 2, i % 4, i * 8, make_tag(i));
      expect_write(cyc, i, rank, bench_cas.tag);
      next_drive();
      bench_cas = '0;
    end
    repeat (60) next_drive();
    check_timing = 1'b0;
    check(fetches_seen - fetch_base == 2 * gaps.size(), "one fetch per beat");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 3: read enable and ODT timing
  // ===========================================================================

  task automatic test_read_timing(input int trddata_en, input bit dbi);
    int gaps              [$] = '{2, 3, 2, 6, 2};
    int failures_at_start;

    $display("test: read timing, trddata_en %0d read DBI %0d", trddata_en, dbi);
    failures_at_start = failed;
    default_cfg();
    cfg.trddata_en   = 6'(trddata_en);
    cfg.rd_dbi_en    = dbi;
    cfg.odt_wr_rank0 = '0;
    cfg.odt_wr_rank1 = '0;
    cfg.odt_rd_rank0 = 2'($urandom_range(1, 3));
    cfg.odt_rd_rank1 = 2'($urandom_range(1, 3));
    use_maint        = 1'b0;
    bench_dfi_ctrl   = '{dram_reset_n: 1'b1, cke: '1, init_start: 1'b0};
    clear_expectations();
    apply_reset();
    check_timing = 1'b1;

    for (int i = 0; i < gaps.size(); i++) begin
      int rank;
      rank = (i / 2) % Ranks;
      repeat (gaps[i] - 1) next_drive();
      next_drive();
      bench_cas = make_cmd(CMD_RD, 1'(trddata_en % 2), rank, 0, 1, 64, make_tag(i));
      expect_read(cyc, rank);
      next_drive();
      bench_cas = '0;
    end
    repeat (50) next_drive();
    check_timing = 1'b0;
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 4: read capture, tag pairing, room and unexpected data
  // ===========================================================================

  tag_t                 bench_tags              [$];
  int                   beats_returned = 0;
  int                   unexpected_expected = 0;
  int                   unexpected_seen = 0;
  bit                   check_capture = 1'b0;
  bit                   beat_in_dfi = 1'b0;
  bit                   beat_index = 1'b0;
  logic [DataWidth-1:0] beat_in_dfi_data;
  logic [MaskWidth-1:0] beat_in_dfi_dbi;
  bit                   beat_expected_paired;
  logic                 seen_valid;
  tag_t                 seen_tag;
  logic                 seen_beat;
  logic [DataWidth-1:0] seen_data;
  logic [MaskWidth-1:0] seen_dbi;

  // A beat on the DFI in clock c is presented to the datapath in clock c,
  // sampled by send_beat, and an unexpected beat is flagged in clock c + 1
  always @(negedge clk) begin
`ifdef DFI_TRACE
    if (check_capture)
      $display(
          "%0d dfivalid=%b inflag=%b rdv=%b unexp=%b beat=%b cnt=%0d tags=%0d ready=%b",
          cyc,
          dfi_rddata_valid,
          beat_in_dfi,
          rd_valid,
          unexpected_rd,
          rd_beat,
          u_dfi.tag_count,
          bench_tags.size(),
          rd_fifo_ready
      );
`endif
    if (check_capture) begin
      if (beat_in_dfi) begin
        if (beat_expected_paired) begin
          check(seen_valid && !unexpected_rd, "captured beat is presented");
          check(seen_tag == bench_tags[0], $sformatf("tag %h expected %h", seen_tag, bench_tags[0]
                ));
          check(seen_beat == beat_index, $sformatf("beat index %0d", seen_beat));
          check(seen_data == beat_in_dfi_data && seen_dbi == beat_in_dfi_dbi, "captured data");
          if (beat_index) begin
            void'(bench_tags.pop_front());
          end
          beat_index = !beat_index;
          beats_returned++;
        end else begin
          check(!seen_valid && unexpected_rd, "beat with no read outstanding is discarded");
          unexpected_expected++;
        end
      end else begin
        check(!rd_valid && !unexpected_rd, "no beat presented without DFI data");
      end
      if (unexpected_rd) begin
        unexpected_seen++;
      end
    end
    #1;
    beat_in_dfi      = 1'b0;
    dfi_rddata_valid = '0;
  end

  task automatic send_beat(input bit paired);
    logic [DataWidth-1:0] data;
    logic [MaskWidth-1:0] dbi;
    data = random_beat();
    dbi  = MaskWidth'({$urandom, $urandom});
    @(negedge clk);
    #2;
    for (int p = 0; p < Phases; p++) begin
      dfi_rddata[p]     = data[p*PhaseData+:PhaseData];
      dfi_rddata_dbi[p] = dbi[p*PhaseMask+:PhaseMask];
    end
    dfi_rddata_valid     = '1;
    beat_in_dfi          = 1'b1;
    beat_in_dfi_data     = data;
    beat_in_dfi_dbi      = dbi;
    beat_expected_paired = paired;
    #1;
    seen_valid = rd_valid;
    seen_tag   = rd_tag;
    seen_beat  = rd_beat;
    seen_data  = rd_data;
    seen_dbi   = rd_dbi;
  endtask

  task automatic issue_read(input int id);
    next_drive();
    bench_cas = make_cmd(CMD_RD, 1'(cfg.trddata_en % 2), 0, 0, 0, 0, make_tag(id));
    bench_tags.push_back(bench_cas.tag);
    next_drive();
    bench_cas = '0;
  endtask

  task automatic test_capture();
    int failures_at_start;
    int issued;
    int held_at_stop;

    $display("test: read capture and tag pairing");
    failures_at_start = failed;
    default_cfg();
    use_maint      = 1'b0;
    bench_dfi_ctrl = '{dram_reset_n: 1'b1, cke: '1, init_start: 1'b0};
    bench_tags.delete();
    apply_reset();
    check_capture = 1'b1;
    beat_index    = 1'b0;

    // Unexpected data before any READ
    send_beat(1'b0);
    send_beat(1'b0);
    repeat (2) next_drive();
    check(rd_inflight_empty, "in-flight empty with nothing outstanding");

    // Fill the tag FIFO as far as ready allows
    issued       = 0;
    held_at_stop = -1;
    for (int i = 0; i < RdFifoDepth + 4; i++) begin
      next_drive();
      if (!rd_fifo_ready) begin
        held_at_stop = bench_tags.size();
        break;
      end
      bench_cas = make_cmd(CMD_RD, 1'(cfg.trddata_en % 2), 0, 0, 0, 0, make_tag(i));
      bench_tags.push_back(bench_cas.tag);
      issued++;
      next_drive();
      bench_cas = '0;
      check(!rd_inflight_empty, "in-flight not empty after a READ");
    end
    check(held_at_stop >= int'(RdFifoDepth) - 2 && held_at_stop <= int'(RdFifoDepth), $sformatf(
          "ready fell with %0d reads held", held_at_stop));

    // Return every burst with random idle clocks between beats
    for (int b = 2 * bench_tags.size(); b > 0; b--) begin
      if ($urandom_range(0, 2) == 0) begin
        next_drive();
      end
      send_beat(1'b1);
      check(!rd_inflight_empty, "in-flight while tags remain");
    end
    repeat (2) next_drive();
    check(rd_inflight_empty, "in-flight empty after the last beat");
    check(rd_fifo_ready, "ready again once drained");

    // Reads interleaved with returns, then a stray beat
    for (int i = 0; i < 6; i++) begin
      issue_read(100 + i);
      if (i % 2 == 1) begin
        send_beat(1'b1);
        send_beat(1'b1);
      end
    end
    repeat (6) send_beat(1'b1);
    send_beat(1'b0);

    // Reset with reads in flight: their data is unexpected afterwards
    issue_read(200);
    issue_read(201);
    check_capture = 1'b0;
    apply_reset();
    bench_tags.delete();
    beat_index    = 1'b0;
    check_capture = 1'b1;
    repeat (4) send_beat(1'b0);
    repeat (2) next_drive();
    check_capture = 1'b0;
    check(unexpected_seen == unexpected_expected, $sformatf(
          "unexpected pulses %0d expected %0d", unexpected_seen, unexpected_expected));
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Maintenance model: refresh debt from INIT_DONE
  // ===========================================================================

  bit     model_run = 1'b0;
  longint next_tick_mc;
  int     debt                    [Ranks];
  int     refs_done               [Ranks];
  int     zqcs_done               [Ranks];
  bit     zqcs_wanted             [Ranks];
  bit     catching_up             [Ranks];
  bit     counting                [Ranks];
  bit     model_in_sr             [Ranks];
  longint tick_log                [    $];
  longint entry_until_mc = -1;
  bit     sr_active_before = 1'b0;
  int     event_cursor = 0;
  bit     check_refresh = 1'b0;
  bit     owed_limit_holds = 1'b1;

  function automatic int ranks_in_use();
    return one_rank ? 1 : int'(Ranks);
  endfunction

  function automatic int force_limit();
    if (!cfg.refresh_en || cfg.ref_postpone > 8) return 8;
    if (cfg.ref_postpone == 0) return 1;
    return int'(cfg.ref_postpone);
  endfunction

  function automatic int pullin_limit();
    return (cfg.ref_pullin > 8) ? 8 : int'(cfg.ref_pullin);
  endfunction

  // Walk new events in order, applying the DDR4 refresh rules
  always @(negedge clk) begin
    #2;
    if (check_refresh) begin
      // The count restarts when SR_ACTIVE clears, one tREFI before the next
      // refresh falls due
      if (sr_active_before && !status.sr_active) begin
        model_run    = 1'b1;
        next_tick_mc = 2 * cyc + cfg.refi;
        for (int r = 0; r < Ranks; r++) counting[r] = (r < ranks_in_use());
      end
      sr_active_before = status.sr_active;

      // A command chosen before SR_REQ cleared reaches the DFI up to two
      // clocks later, and after the first SRE the entry runs to its end
      if (ctrl.sr_req || model_in_sr.or()) begin
        entry_until_mc = 2 * cyc + 5;
      end

      if (model_run) begin
        while (2 * cyc >= next_tick_mc) begin
          tick_log.push_back(next_tick_mc);

          // A lowered limit is reached through forced refreshes, never past eight
          for (int r = 0; r < Ranks; r++) begin
            if (!counting[r]) continue;
            debt[r]++;
            catching_up[r] = catching_up[r] && (debt[r] > force_limit());
            if (owed_limit_holds) begin
              check(debt[r] <= (catching_up[r] ? 8 : force_limit()), $sformatf(
                    "rank %0d owes %0d refreshes, limit %0d, tick at mc %0d",
                    r,
                    debt[r],
                    force_limit(),
                    next_tick_mc
                    ));
            end
          end
          next_tick_mc += cfg.refi;
        end
      end
      while (event_cursor < events.size()) begin
        dram_event_t ev;
        ev = events[event_cursor];
        event_cursor++;
`ifdef DFI_TRACE
        $display("%0d event %s rank %0d debt %0d %0d limit %0d", cyc, ev.kind.name(), ev.rank,
                 debt[0], debt[1], force_limit());
`endif
        case (ev.kind)
          EvRef: begin
            int r;
            r = ev.rank;
            check(!zqcs_wanted[r], "ZQCS skipped after a refresh");
            if ((!cfg.refresh_en || !rank_idle[r]) && ev.mc > entry_until_mc) begin
              check(debt[r] >= force_limit(), $sformatf(
                    "rank %0d refreshed at debt %0d before the limit", r, debt[r]));
            end
            debt[r]--;
            catching_up[r] = catching_up[r] && (debt[r] > force_limit());
            check(debt[r] >= -pullin_limit(), $sformatf("rank %0d pulled in to debt %0d", r, debt[r]
                  ));
            check(ev.blocked, "refresh of an unblocked rank");
            refs_done[r]++;
            zqcs_wanted[r] = cfg.zqcs_en && (refs_done[r] % int'(cfg.zqcs_interval) == 0);
          end
          EvZqcs: begin
            check(zqcs_wanted[ev.rank], "ZQCS without its refresh interval");
            zqcs_wanted[ev.rank] = 1'b0;
            zqcs_done[ev.rank]++;
          end
          EvPrea: begin
            check(!zqcs_wanted[ev.rank], "PREA before the due ZQCS");
          end
          // Nothing owed at SRE, and a pulled-in credit is kept
          EvSre: begin
            check(debt[ev.rank] <= 0, $sformatf(
                  "rank %0d SRE at mc %0d with %0d refreshes owed", ev.rank, ev.mc, debt[ev.rank]));
            check(!zqcs_wanted[ev.rank], "SRE before the due ZQCS");
            counting[ev.rank]    = 1'b0;
            model_in_sr[ev.rank] = 1'b1;
            model_run            = counting.or();
          end
          EvSrx: begin
            model_in_sr[ev.rank] = 1'b0;
          end
          EvBad:   check(1'b0, $sformatf("illegal DFI command at mc %0d", ev.mc));
`ifdef DFI_TRACE
          EvCkeUp: ;
`endif
          default: ;
        endcase
      end
    end
  end

  function automatic int count_events(input event_e kind, input int rank, input int from);
    int n;
    n = 0;
    for (int i = from; i < events.size(); i++) begin
      if (events[i].kind == kind && (rank < 0 || events[i].rank == rank)) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // Test 5: init sequence
  // ===========================================================================

  int mr_order  [7] = '{3, 6, 5, 4, 2, 1, 0};
  int done_order[$];

  always @(negedge clk) begin
    if (use_maint && status.mrs_done) begin
      done_order.push_back(int'(status.mrs_done_index));
    end
  end

  task automatic test_init();
    longint complete_mc;
    longint reset_mc;
    longint cke_mc;
    longint done_mc;
    longint last_mrs_mc       [7];
    longint done_pulse_mc     [$];
    int     failures_at_start;
    int     pos;

    $display("test: init sequence");
    failures_at_start = failed;
    default_cfg();
    cfg.init_reset = 20;
    cfg.init_cke   = 30;
    cfg.xpr        = 16;
    cfg.mod        = 10;
    cfg.zqinit     = 40;
    cfg.dllk       = 60;
    cfg.refi       = 16'hffff;
    for (int i = 0; i < MrCount; i++) begin
      cfg.mr[i] = MrWidth'($urandom);
    end
    use_maint    = 1'b1;
    ctrl         = '0;
    rank_idle    = '0;
    queues_empty = 1'b1;
    events.delete();
    done_order.delete();
    event_cursor = 0;
    apply_reset();
    log_events = 1'b1;

    repeat (5) next_drive();
    check(!dfi_reset_n && dfi_cke == '0 && !dfi_init_start && !admit_en && !port_enable,
          "held in reset before start");
    check(events.size() == 0, "no command before start");
    ctrl.start  = 1'b1;

    complete_mc = -1;
    reset_mc    = -1;
    cke_mc      = -1;
    done_mc     = -1;
    for (int c = 0; c < 3000 && done_mc < 0; c++) begin
      next_drive();
      if (complete_mc < 0 && dfi_init_complete) complete_mc = 2 * cyc;
      if (reset_mc < 0 && dfi_reset_n) reset_mc = 2 * cyc;
      if (cke_mc < 0 && dfi_cke[0] != '0) cke_mc = 2 * cyc;
      if (status.mrs_done) done_pulse_mc.push_back(2 * cyc);
      if (status.init_done) done_mc = 2 * cyc;
      check(admit_en == status.init_done && port_enable == status.init_done,
            "admission and ports follow INIT_DONE");
      check(!dfi_init_start || complete_mc < 0 || 2 * cyc <= complete_mc + 2,
            "init start dropped after complete");
    end
    check(done_mc >= 0, "init completes");
    check(complete_mc >= 0 && reset_mc - complete_mc >= cfg.init_reset, $sformatf(
          "RESET_n low %0d memory clocks after init complete", reset_mc - complete_mc));
    check(cke_mc - reset_mc >= cfg.init_cke, $sformatf(
          "CKE %0d memory clocks after RESET_n", cke_mc - reset_mc));
    check(dfi_cke[0] == '1 && dfi_cke[1] == '1, "CKE high on every rank");

    // Exactly MR3, MR6, MR5, MR4, MR2, MR1, MR0 to each rank, then ZQCL
    // CKE rises are not commands
    for (int i = 0; i < events.size(); i++) begin
      if (events[i].kind == EvCkeUp) begin
        events.delete(i);
        i--;
      end
    end

    pos = 0;
    for (int i = 0; i < 7; i++) begin
      for (int r = 0; r < Ranks; r++) begin
        if (pos < events.size()) begin
          check(
              events[pos].kind == EvMrs && events[pos].rank == r &&
                events[pos].mr == mr_order[i] &&
                events[pos].opcode == int'(cfg.mr[mr_order[i]]),
              $sformatf(
              "init command %0d is %s rank %0d MR%0d %h",
              pos,
              events[pos].kind.name(),
              events[pos].rank,
              events[pos].mr,
              events[pos].opcode
              ));
          if (i == 0 && r == 0) begin
            check(events[pos].mc - cke_mc >= cfg.xpr, "first MRS after tXPR");
          end
          last_mrs_mc[i] = events[pos].mc;
        end
        pos++;
      end
    end
    for (int r = 0; r < Ranks; r++) begin
      check(pos < events.size() && events[pos].kind == EvZqcl && events[pos].rank == r, $sformatf(
            "ZQCL to rank %0d", r));
      pos++;
    end
    check(events.size() == pos, $sformatf("%0d commands during init", events.size()));

    check(done_order.size() == 7, $sformatf("%0d MRS done pulses", done_order.size()));
    for (int i = 0; i < 7 && i < done_order.size(); i++) begin
      check(done_order[i] == mr_order[i], $sformatf("done pulse %0d for MR%0d", i, done_order[i]));
      check(done_pulse_mc[i] >= last_mrs_mc[i] + cfg.mod, "done pulse after tMOD");
    end
    check(done_mc >= events[pos-1].mc + cfg.zqinit && done_mc >= events[pos-1].mc + cfg.dllk,
          "INIT_DONE after tZQinit and tDLLK");
    check(rank_block[Ranks-1:0] == '0, "ranks unblocked after init");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 6: refresh, pull-in, postpone, ZQCS
  // ===========================================================================

  task automatic start_refresh_model();
    model_run    = 1'b1;
    next_tick_mc = 2 * cyc + cfg.refi;
    for (int r = 0; r < Ranks; r++) begin
      debt[r]        = 0;
      refs_done[r]   = 0;
      zqcs_done[r]   = 0;
      zqcs_wanted[r] = 1'b0;
      catching_up[r] = 1'b0;
      counting[r]    = (r < ranks_in_use());
      model_in_sr[r] = 1'b0;
    end
    tick_log.delete();
    entry_until_mc   = -1;
    sr_active_before = 1'b0;
    event_cursor     = events.size();
    check_refresh    = 1'b1;
  endtask

  // Reset, start and init, logging commands, with the refresh model started
  // at INIT_DONE
  task automatic init_with_refresh_model();
    events.delete();
    event_cursor  = 0;
    check_refresh = 1'b0;
    apply_reset();
    log_events = 1'b1;
    ctrl.start = 1'b1;
    while (!status.init_done) next_drive();
    start_refresh_model();
  endtask

  task automatic test_refresh();
    int failures_at_start;
    int from;

    $display("test: refresh");
    failures_at_start = failed;

    // Fresh init with a short tREFI; rank 0 is busy and rank 1 idle
    default_cfg();
    cfg.init_reset    = 4;
    cfg.init_cke      = 4;
    cfg.xpr           = 4;
    cfg.mod           = 4;
    cfg.zqinit        = 8;
    cfg.dllk          = 8;
    cfg.refi          = 300;
    cfg.ref_postpone  = 3;
    cfg.ref_pullin    = 2;
    cfg.zqcs_interval = 3;
    use_maint         = 1'b1;
    ctrl              = '0;
    rank_idle         = 2'b10;
    queues_empty      = 1'b0;
    init_with_refresh_model();
    from = events.size();

    repeat (150 * 10 + 40) next_drive();
    check(count_events(EvRef, 1, from) >= 2 + 9, "idle rank pulled in and kept up");
    check(debt[1] <= -pullin_limit() + 1, $sformatf("idle rank debt %0d", debt[1]));
    check(count_events(EvRef, 0, from) >= 10 - 3, "busy rank forced at the limit");
    check(count_events(EvZqcs, -1, from) >= 4, "ZQCS after every third refresh");

    // Refresh disabled: only the DDR4 limit of eight forces a refresh
    cfg.refresh_en = 1'b0;
    from           = events.size();
    repeat (150 * 12) next_drive();
    check(count_events(EvRef, 1, from) >= 1, "disabled refresh still forced at eight");
    cfg.refresh_en = 1'b1;
    catching_up    = '{default: 1'b1};
    repeat (150 * 2) next_drive();
    check(debt[1] <= -pullin_limit() + 1, "idle rank catches up when enabled");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 7: self-refresh entry and exit
  // ===========================================================================

  task automatic test_self_refresh();
    int     failures_at_start;
    int     from;
    int     pos;
    longint sre_mc            [Ranks];

    $display("test: self-refresh");
    failures_at_start = failed;
    from              = events.size();
    queues_empty      = 1'b0;
    rank_idle         = '0;
    next_drive();
    ctrl.sr_req = 1'b1;
    repeat (3) next_drive();
    check(!admit_en, "admission stops for self-refresh");
    repeat (20) next_drive();
    check(count_events(EvPrea, -1, from) == count_events(EvRef, -1, from),
          "no quiesce PREA before the queues drain");
    // A read still in flight holds the quiesce after the queues are empty
    from = events.size();
    next_drive();
    bench_cas = make_cmd(CMD_RD, 1'(cfg.trddata_en % 2), 0, 0, 0, 0, make_tag(7));
    next_drive();
    bench_cas    = '0;
    queues_empty = 1'b1;
    for (int c = 0; c < 30; c++) begin
      next_drive();
      check(rank_block[Ranks-1:0] != '1, "no quiesce while a read is in flight");
    end
    repeat (2) send_beat(1'b1);
    for (int c = 0; c < 2000 && !status.sr_active; c++) next_drive();
    check(status.sr_active, "self-refresh entered");
    next_drive();
    for (int r = 0; r < Ranks; r++) begin
      check(dfi_cke[0][r] == 1'b0 && dfi_cke[1][r] == 1'b0, "CKE low in self-refresh");
    end

    // The quiesce opens with PREA to every rank and ends with SRE to every rank
    pos = from;
    while (pos < events.size() && events[pos].kind != EvSre) pos++;
    pos--;
    while (pos > from && events[pos].kind inside {EvRef, EvZqcs}) pos--;
    for (int r = 0; r < Ranks; r++) begin
      check(pos - r >= from && events[pos-r].kind == EvPrea && events[pos-r].rank == Ranks - 1 - r,
            "PREA to each rank before SRE");
    end
    check(count_events(EvSre, 0, from) == 1 && count_events(EvSre, 1, from) == 1,
          "one SRE per rank");
    check(events[events.size()-1].kind == EvSre, "SRE is the last command");
    for (int i = from; i < events.size(); i++) begin
      if (events[i].kind == EvSre) sre_mc[events[i].rank] = events[i].mc;
    end

    from = events.size();
    repeat (40) next_drive();
    check(events.size() == from, "no command in self-refresh");
    ctrl.sr_req = 1'b0;
    for (int c = 0; c < 100 && status.sr_active; c++) next_drive();
    check(!status.sr_active, "self-refresh left");
    next_drive();
    check(count_events(EvSrx, 0, from) == 1 && count_events(EvSrx, 1, from) == 1,
          "one SRX per rank");
    check(events.size() - from == Ranks, "nothing but SRX on exit");
    for (int r = 0; r < Ranks; r++) begin
      check(dfi_cke[0][r] && dfi_cke[1][r], "CKE high after SRX");
    end
    check(admit_en && rank_block[Ranks-1:0] == '0, "admission and ranks restored");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Test 8: run-time mode-register write
  // ===========================================================================

  task automatic test_mode_write();
    int     failures_at_start;
    int     from;
    longint mrs_mc;
    int     index;

    $display("test: mode-register write");
    failures_at_start = failed;
    cfg.refresh_en    = 1'b0;
    rank_idle         = '0;
    repeat (20) next_drive();
    from          = events.size();
    index         = 5;
    cfg.mr[index] = 14'h1400;
    done_order.delete();
    queues_empty = 1'b1;
    next_drive();
    ctrl.mrs_req   = 1'b1;
    ctrl.mrs_index = 3'(index);
    next_drive();
    ctrl.mrs_req = 1'b0;
    #3;
    check(status.mrs_busy, "MRS busy after the request");
    for (int c = 0; c < 500 && status.mrs_busy; c++) next_drive();
    check(!status.mrs_busy, "mode-register write finishes");
    check(done_order.size() == 1 && done_order[0] == index, "one done pulse for MR5");
    check(events.size() - from == 2 * Ranks, $sformatf("%0d commands", events.size() - from));
    for (int r = 0; r < Ranks && from + Ranks + r < events.size(); r++) begin
      check(events[from+r].kind == EvPrea && events[from+r].rank == r, "PREA per rank");
      check(
          events[from+Ranks+r].kind == EvMrs && events[from+Ranks+r].rank == r &&
            events[from+Ranks+r].mr == index && events[from+Ranks+r].opcode == 'h1400,
          "MRS per rank from the image");
    end
    if (events.size() >= from + 2 * Ranks) begin
      mrs_mc = events[from+2*Ranks-1].mc;
      check(2 * cyc >= mrs_mc + cfg.mod, "done after tMOD");
    end
    next_drive();
    check(admit_en && rank_block[Ranks-1:0] == '0, "admission restarts");
    cfg.refresh_en = 1'b1;
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Tests 9 to 11: self-refresh entry against the refresh count
  // ===========================================================================

  // DDR4 distances in the legality model, one refresh per 200 clocks, busy
  // ranks and no pull-in unless a test sets it
  task automatic entry_cfg();
    default_cfg();
    cfg.init_reset    = 4;
    cfg.init_cke      = 4;
    cfg.xpr           = 4;
    cfg.mod           = 4;
    cfg.zqinit        = 8;
    cfg.dllk          = 8;
    cfg.rfc           = 120;
    cfg.zqcs          = 64;
    cfg.xs            = 140;
    cfg.refi          = 400;
    cfg.ref_postpone  = 8;
    cfg.ref_pullin    = 0;
    cfg.zqcs_interval = 1;
    cfg.zqcs_en       = 1'b0;
  endtask

  task automatic init_for_entry();
    use_maint      = 1'b1;
    timed_legality = 1'b1;
    ctrl           = '0;
    rank_idle      = '0;
    queues_empty   = 1'b1;
    init_with_refresh_model();
  endtask

  function automatic bit maint_quiet();
    return !maint_cmd_valid && rank_block[Ranks-1:0] == '0;
  endfunction

  task automatic wait_ticks(input int count);
    int target;
    target = tick_log.size() + count;
    for (int c = 0; c < count * int'(cfg.refi) && tick_log.size() < target; c++) next_drive();
  endtask

  // SR_REQ set until SR_ACTIVE, held a few clocks and cleared until the exit
  task automatic enter_and_leave(output int from);
    from = events.size();
    next_drive();
    ctrl.sr_req = 1'b1;
    for (int c = 0; c < 3000 && !status.sr_active; c++) next_drive();
    check(status.sr_active, "self-refresh entered");
    repeat (4) next_drive();
    ctrl.sr_req = 1'b0;
    for (int c = 0; c < 3000 && status.sr_active; c++) next_drive();
    check(!status.sr_active, "self-refresh left");
  endtask

  // A refresh fell due after the first command of kind of a rank in the
  // entry and no later than the rank's SRE
  function automatic bit due_in_entry(input int from, input event_e kind);
    for (int r = 0; r < Ranks; r++) begin
      longint start;
      longint sre;
      start = -1;
      sre   = -1;
      for (int i = from; i < events.size(); i++) begin
        if (events[i].rank == r && events[i].kind == kind && start < 0) start = events[i].mc;
        if (events[i].rank == r && events[i].kind == EvSre) sre = events[i].mc;
      end
      if (start < 0 || sre < 0) continue;
      foreach (tick_log[i]) begin
        if (tick_log[i] > start && tick_log[i] <= sre) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One refresh is owed at each entry, and SR_REQ is set at a sweep of
  // offsets so that the next one falls due during the entry
  task automatic test_sre_refresh_due();
    int failures_at_start;
    int from;
    int hits              [2];

    $display("test: refresh falling due during the self-refresh entry");
    failures_at_start = failed;
    for (int pass = 0; pass < 2; pass++) begin
      int failures_at_pass;
      failures_at_pass = failed;
      print_from       = failed;
      entry_cfg();
      cfg.zqcs_en = pass[0];
      init_for_entry();
      hits[pass] = 0;
      for (int offset = 230; offset <= 400; offset += 2) begin
        repeat (offset) next_drive();
        enter_and_leave(from);
        hits[pass] += int'(due_in_entry(from, EvRef));
      end
      check_refresh = 1'b0;
      $display("  ZQCS_EN %0d: %0d failures", pass, failed - failures_at_pass);
    end
    $display("  refresh due between a rank's entry REF and its SRE in %0d and %0d entries",
             hits[0], hits[1]);
    check(hits[0] >= 10 && hits[1] >= 10, "a refresh fell due after an entry REF in 10 entries");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // A pulled-in credit used up during the entry is not kept. The postpone
  // limit of one makes a kept credit show as a second refresh owed.
  task automatic test_sre_credit();
    int failures_at_start;
    int from;
    int hits;

    $display("test: pulled-in credit used during the self-refresh entry");
    failures_at_start = failed;
    print_from        = failed;
    entry_cfg();
    cfg.ref_pullin   = 1;
    cfg.ref_postpone = 1;
    init_for_entry();
    hits = 0;
    for (int offset = 0; offset <= 40; offset++) begin
      bit pulled_in;

      // Pull one refresh in on both ranks, well before the next falls due
      rank_idle = '1;
      pulled_in = 1'b0;
      for (int c = 0; c < 2000 && !pulled_in; c++) begin
        next_drive();
        pulled_in = (debt[0] == -1) && (debt[1] == -1) && maint_quiet() &&
            (next_tick_mc - 2 * cyc > 2 * (offset + 10));
      end
      check(pulled_in, "one refresh pulled in on each rank");
      rank_idle = '0;

      while (next_tick_mc - 2 * cyc > 2 * offset) next_drive();
      enter_and_leave(from);
      hits += int'(due_in_entry(from, EvPrea));

      // Two refreshes fall due on the busy ranks after the exit
      repeat (cfg.refi + 20) next_drive();
    end
    check_refresh = 1'b0;
    $display("  refresh due between the entry PREA and the SRE in %0d entries", hits);
    check(hits >= 5, "a refresh fell due after the entry PREA in 5 entries");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // SR_REQ is cleared at a sweep of clocks into the entry. Before the first
  // SRE the entry stops, and a later clear lets it finish and exit.
  task automatic test_sr_abandon();
    int     failures_at_start;
    int     from;
    longint clear_cyc;
    longint last_mc;
    longint first_sre;
    longint admit_cyc;
    int     abandoned;
    int     completed;
    int     ref_waits;
    int     zqcs_waits;

    $display("test: SR_REQ cleared during the self-refresh entry");
    failures_at_start = failed;
    print_from        = failed;
    entry_cfg();
    cfg.refi    = 800;
    cfg.zqcs_en = 1'b1;
    init_for_entry();
    abandoned  = 0;
    completed  = 0;
    ref_waits  = 0;
    zqcs_waits = 0;
    for (int clocks = 1; clocks <= 240; clocks += 4) begin
      bit settled;

      // Pay what is owed, then let two refreshes fall due on busy ranks
      rank_idle = '1;
      settled   = 1'b0;
      for (int c = 0; c < 4000 && !settled; c++) begin
        next_drive();
        settled = (debt[0] <= 0) && (debt[1] <= 0) && maint_quiet() &&
            (next_tick_mc - 2 * cyc > 100);
      end
      check(settled, "idle ranks caught up");
      rank_idle = '0;
      wait_ticks(2);

      from = events.size();
      next_drive();
      ctrl.sr_req = 1'b1;
      repeat (clocks) next_drive();
      ctrl.sr_req = 1'b0;
      clear_cyc   = cyc;
      last_mc     = 2 * clear_cyc + 3;
      admit_cyc   = -1;
      for (int c = 0; c < 1000 && admit_cyc < 0; c++) begin
        next_drive();
        if (admit_en && rank_block[Ranks-1:0] == '0) admit_cyc = cyc;
      end
      repeat (100) next_drive();

      first_sre = -1;
      for (int i = from; i < events.size(); i++) begin
        if (events[i].kind == EvSre && first_sre < 0) first_sre = events[i].mc;
      end
      if (first_sre >= 0 && first_sre <= last_mc) begin
        completed++;
        for (int r = 0; r < Ranks; r++) begin
          check(count_events(EvSre, r, from) == 1 && count_events(EvSrx, r, from) == 1, $sformatf(
                "entry past its first SRE, rank %0d has one SRE and one SRX", r));
        end
      end else begin
        abandoned++;
        check(admit_cyc >= 0 && admit_cyc <= clear_cyc + 10, $sformatf(
              "admission %0d clocks after the clear", admit_cyc - clear_cyc));
        for (int i = from; i < events.size(); i++) begin
          dram_event_t ev;
          ev = events[i];
          if (ev.kind inside {EvPrea, EvRef, EvZqcs, EvSre}) begin
            check(ev.mc <= last_mc, $sformatf(
                  "%s to rank %0d at mc %0d after SR_REQ cleared in clock %0d",
                  ev.kind.name(),
                  ev.rank,
                  ev.mc,
                  clear_cyc
                  ));
          end
          if (ev.kind == EvRef && ev.mc <= last_mc && 2 * clear_cyc < ev.mc + cfg.rfc) ref_waits++;
          if (ev.kind == EvZqcs && ev.mc <= last_mc && 2 * clear_cyc < ev.mc + cfg.zqcs)
            zqcs_waits++;
        end

        // The ZQCS of a REF before the clear is not started after it
        zqcs_wanted = '{default: 1'b0};
      end
    end
    check_refresh = 1'b0;
    $display("  %0d entries abandoned, %0d clears during a REF and %0d during a ZQCS, %0d finished",
             abandoned, ref_waits, zqcs_waits, completed);
    check(ref_waits >= 5 && zqcs_waits >= 3 && completed >= 2, "clears during REF, ZQCS and SRE");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Tests 12 to 14: clears against write recovery and the first SRE, and the
  // tREFI that the entry needs
  // ===========================================================================

  // Fresh init on one or two ranks. The sequencers are swapped only in reset.
  task automatic restart_for_entry(input bit single);
    check_refresh = 1'b0;
    log_events    = 1'b0;
    @(negedge clk);
    rst_n    = 1'b0;
    one_rank = single;
    init_for_entry();
  endtask

  function automatic int events_before(input event_e kind, input int rank, input int from,
                                       input longint mc);
    int n;
    n = 0;
    for (int i = from; i < events.size(); i++) begin
      if (events[i].kind == kind && events[i].rank == rank && events[i].mc < mc) n++;
    end
    return n;
  endfunction

  function automatic longint first_event_mc(input event_e kind, input int from);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].kind == kind) return events[i].mc;
    end
    return -1;
  endfunction

  // Runs on after a clear until admission is back, which after a finished
  // entry means after the exit
  task automatic run_after_clear(output longint admit_cyc, output bit active_seen);
    admit_cyc   = -1;
    active_seen = status.sr_active;
    for (int c = 0; c < 3000 && admit_cyc < 0; c++) begin
      next_drive();
      active_seen |= status.sr_active;
      if (admit_en && rank_block[Ranks-1:0] == '0) admit_cyc = cyc;
    end
    repeat (40) next_drive();
  endtask

  // The access clock of the clearing write is the clock before the one in
  // which ctrl shows SR_REQ low. The entry is abandoned when that clock is
  // at least three clocks before the first SRE on the DFI, and otherwise
  // every rank enters and leaves self-refresh. sre_ref_cyc is the clock of
  // the first SRE without the clear, or -1 where it is not known.
  task automatic check_clear(input int from, input longint clear_cyc, input longint admit_cyc,
                             input bit active_seen, input longint sre_ref_cyc, output bit finished);
    longint access_cyc;
    longint first_sre;
    access_cyc = clear_cyc - 1;
    first_sre  = first_event_mc(EvSre, from);
    finished   = (first_sre >= 0);

    // Finished entry
    if (finished) begin
      check(access_cyc >= first_sre / 2 - 2, $sformatf(
            "entry finished after a clear in clock %0d, %0d clocks before the first SRE",
            access_cyc,
            first_sre / 2 - access_cyc
            ));
      for (int r = 0; r < ranks_in_use(); r++) begin
        longint sre_mc;
        longint srx_mc;
        sre_mc = -1;
        srx_mc = -1;
        for (int i = from; i < events.size(); i++) begin
          if (events[i].rank == r && events[i].kind == EvSre) sre_mc = events[i].mc;
          if (events[i].rank == r && events[i].kind == EvSrx) srx_mc = events[i].mc;
        end
        check(count_events(EvSre, r, from) == 1 && count_events(EvSrx, r, from) == 1, $sformatf(
              "rank %0d has one SRE and one SRX after a late clear", r));
        check(srx_mc >= sre_mc + cfg.ckesr, $sformatf(
              "rank %0d SRX %0d memory clocks after its SRE", r, srx_mc - sre_mc));
      end
      check(active_seen, "SR_ACTIVE set after a late clear");
      check(admit_cyc >= 0 && !status.sr_active, "self-refresh left after a late clear");
      return;
    end

    // Abandoned entry
    if (sre_ref_cyc >= 0) begin
      check(access_cyc <= sre_ref_cyc - 3, $sformatf(
            "entry abandoned after a clear in clock %0d, %0d clocks before the SRE",
            access_cyc,
            sre_ref_cyc - access_cyc
            ));
    end
    check(!active_seen, "SR_ACTIVE set in an abandoned entry");
    check(admit_cyc >= 0 && admit_cyc <= clear_cyc + 10, $sformatf(
          "admission %0d clocks after the clear", admit_cyc - clear_cyc));
    for (int i = from; i < events.size(); i++) begin
      dram_event_t ev;
      ev = events[i];
      if (ev.kind inside {EvPrea, EvRef, EvZqcs, EvSre}) begin
        check(ev.mc <= 2 * (access_cyc + 2) + 1, $sformatf(
              "%s to rank %0d at mc %0d after a clear in clock %0d",
              ev.kind.name(),
              ev.rank,
              ev.mc,
              access_cyc
              ));
      end
    end
  endtask

  // The last queued WRITE goes out during the drain, and SR_REQ is cleared
  // offset clocks after it is on the DFI
  task automatic clear_in_recovery(input int rank, input int lead, input int offset,
                                   output bit held);
    int     from;
    bit     write_phase;
    bit     active_seen;
    bit     finished;
    longint write_mc;
    longint recovery_end;
    longint clear_cyc;
    longint admit_cyc;

    entry_cfg();
    cfg.refi = 8320;
    restart_for_entry(1'b0);
    queues_empty = 1'b0;
    from         = events.size();
    repeat (4) next_drive();
    ctrl.sr_req = 1'b1;
    repeat (lead) next_drive();

    write_phase = 1'((cfg.tphy_wrlat + cfg.tphy_wrdata) % 2);
    bench_cas   = make_cmd(CMD_WR, write_phase, rank, 1, 2, 8, make_tag(1));
    write_mc    = 2 * (cyc + 1) + write_phase;
    next_drive();
    bench_cas    = '0;
    queues_empty = 1'b1;
    recovery_end = write_mc + cfg.cwl + 4 + cfg.wr;
    repeat (offset) next_drive();

    ctrl.sr_req = 1'b0;
    clear_cyc = cyc;

    // Quiesce under way, lower ranks precharged, and this rank's PREA not
    // legal in the clear's own clock or the one after
    held = (rank_block[Ranks-1:0] == '1) && (2 * clear_cyc + 1 < recovery_end) &&
        (events_before(EvPrea, rank, from, 2 * clear_cyc + 2) == 0);
    for (int r = 0; r < rank; r++) begin
      held = held && (events_before(EvPrea, r, from, 2 * clear_cyc) == 1);
    end

    run_after_clear(admit_cyc, active_seen);
    check_clear(from, clear_cyc, admit_cyc, active_seen, -1, finished);
  endtask

  task automatic test_clear_in_recovery();
    int failures_at_start;
    int clears;
    int held_count;

    $display("test: SR_REQ cleared while write recovery holds the quiesce PREA");
    failures_at_start = failed;
    print_from        = failed;
    clears            = 0;
    held_count        = 0;
    // The WRITE goes out inside and after the drain guard
    for (int rank = 0; rank < Ranks; rank++) begin
      for (int lead = 2; lead <= 10; lead += 8) begin
        for (int offset = 0; offset <= 24; offset++) begin
          bit held;
          clear_in_recovery(rank, lead, offset, held);
          clears++;
          held_count += int'(held);
        end
      end
    end
    check_refresh = 1'b0;
    $display("  %0d clears, %0d while write recovery held the PREA", clears, held_count);
    check(held_count > 0, "a clear while write recovery held the quiesce PREA");
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // SR_REQ set lead clocks after INIT_DONE and held until SR_ACTIVE. Every
  // run with the same lead is the same up to a clear, so this run gives the
  // SRE clocks that the sweep is checked against.
  task automatic sre_reference(input bit single, input int lead, output longint first_sre_rel,
                               output longint last_sre_rel);
    int     from;
    bit     active_seen;
    longint request_cyc;
    longint admit_cyc;

    restart_for_entry(single);
    from = events.size();
    repeat (lead) next_drive();
    ctrl.sr_req = 1'b1;
    request_cyc = cyc;
    for (int c = 0; c < 3000 && !status.sr_active; c++) next_drive();
    check(status.sr_active, "self-refresh entered without a clear");
    first_sre_rel = first_event_mc(EvSre, from) / 2 - request_cyc;
    last_sre_rel  = events[events.size()-1].mc / 2 - request_cyc;
    ctrl.sr_req   = 1'b0;
    run_after_clear(admit_cyc, active_seen);
  endtask

  // As sre_reference, with SR_REQ cleared offset clocks after it was set
  task automatic clear_near_sre(input bit single, input int lead, input int offset,
                                input longint first_sre_rel, output bit finished);
    int     from;
    bit     active_seen;
    longint request_cyc;
    longint clear_cyc;
    longint admit_cyc;

    restart_for_entry(single);
    from = events.size();
    repeat (lead) next_drive();
    ctrl.sr_req = 1'b1;
    request_cyc = cyc;
    repeat (offset) next_drive();
    ctrl.sr_req = 1'b0;
    clear_cyc   = cyc;
    run_after_clear(admit_cyc, active_seen);
    check_clear(from, clear_cyc, admit_cyc, active_seen, request_cyc + first_sre_rel, finished);
  endtask

  // The clear is swept across the clocks around the first SRE. The entry
  // reaches SRE at once, meets a tick just before its SRE, or owes a
  // refresh from its start.
  task automatic test_clear_at_sre();
    int     failures_at_start;
    int     leads             [3] = '{10, 180, 194};
    int     last_abandoning;
    int     first_finishing;
    int     between_ranks;
    int     abandoned;
    int     finished_count;
    longint first_sre_rel;
    longint last_sre_rel;

    $display("test: SR_REQ cleared around the first SRE");
    failures_at_start = failed;
    print_from        = failed;
    for (int single = 1; single >= 0; single--) begin
      last_abandoning = 0;
      first_finishing = 0;
      between_ranks   = 0;
      abandoned       = 0;
      finished_count  = 0;
      foreach (leads[k]) begin
        entry_cfg();
        cfg.zqcs_en = 1'b1;
        sre_reference(single[0], leads[k], first_sre_rel, last_sre_rel);
        $display("  %0d ranks, request %0d clocks after INIT_DONE: SRE %0d to %0d clocks later",
                 single ? 1 : 2, leads[k], first_sre_rel, last_sre_rel);
        for (longint offset = first_sre_rel - 8; offset <= last_sre_rel + 2; offset++) begin
          bit finished;
          entry_cfg();
          cfg.zqcs_en = 1'b1;
          clear_near_sre(single[0], leads[k], int'(offset), first_sre_rel, finished);
          abandoned += int'(!finished);
          finished_count += int'(finished);
          last_abandoning += int'(!finished && offset == first_sre_rel - 2);
          first_finishing += int'(finished && offset == first_sre_rel - 1);
          between_ranks += int'(finished && offset > first_sre_rel && offset <= last_sre_rel);
        end
      end
      $display(
          "  %0d ranks: %0d abandoned, %0d finished, at the boundary %0d and %0d, %0d between SREs",
          single ? 1 : 2, abandoned, finished_count, last_abandoning, first_finishing,
          between_ranks);
      check(last_abandoning > 0 && first_finishing > 0, "clears on both sides of the boundary");
      check(single || between_ranks > 0, "a clear between the SREs of the two ranks");
    end
    check_refresh = 1'b0;
    one_rank      = 1'b0;
    $display("  %0d failures", failed - failures_at_start);
  endtask

  function automatic longint event_mc_of(input event_e kind, input int rank, input int from);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].kind == kind && events[i].rank == rank) return events[i].mc;
    end
    return -1;
  endfunction

  // Age at mc of the oldest refresh that the rank owes, 0 when it owes none.
  // Nothing is pulled in, so the k-th REF of a rank pays the k-th tick.
  function automatic longint owed_lag(input int rank, input longint mc);
    int refs;
    int ticks;
    refs  = 0;
    ticks = 0;
    foreach (events[i]) begin
      if (events[i].kind == EvRef && events[i].rank == rank && events[i].mc <= mc) refs++;
    end
    foreach (tick_log[i]) begin
      if (tick_log[i] <= mc) ticks++;
    end
    return (ticks > refs) ? mc - tick_log[refs] : 0;
  endfunction

  // The interface specification gives the entry no time at this tREFI, only
  // that it ends whatever the rank owes. Each tREFI adds a refresh owed and
  // the entry pays one REF and ZQCS at a time, so a late rank can finish
  // only if the pair takes less than tREFI, on whole memory clocks at least
  // one less. The age of its oldest owed refresh then shrinks by a memory
  // clock or more per tREFI, and a rank whose oldest owed refresh is L
  // memory clocks old when its entry starts must take SRE within (L + 2)
  // tREFI. The two cover the last REF and ZQCS and an SRE that waits for a
  // tick. Rank 0 starts at the last quiesce PREA, rank 1 at the SRE of rank
  // 0, and a run without an end stops after cap_refi tREFI.
  task automatic entry_at_margin(input bit single, input int rfc, input int zqcs, input int margin,
                                 input int lead, input int cap_refi, input bit checked,
                                 output bit ended, output longint clocks, output bit paid_in_entry);
    int     from;
    int     rank;
    bit     active_seen;
    bit     stopped;
    longint request_cyc;
    longint admit_cyc;
    longint start_mc;
    longint bound_mc;
    longint cap_mc;

    entry_cfg();
    cfg.rfc           = 10'(rfc);
    cfg.zqcs          = 8'(zqcs);
    cfg.xs            = 10'(rfc + 16);
    cfg.refi          = 16'(rfc + zqcs + margin);
    cfg.zqcs_en       = 1'b1;
    cfg.zqcs_interval = 1;
    restart_for_entry(single);
    repeat (lead) next_drive();
    from        = events.size();
    ctrl.sr_req = 1'b1;
    request_cyc = cyc;
    cap_mc      = 2 * cyc + longint'(cap_refi) * cfg.refi;
    rank        = 0;
    start_mc    = -1;
    bound_mc    = -1;
    stopped     = 1'b0;
    while (!status.sr_active && !stopped) begin
      longint sre_mc;
      next_drive();

      // Start of each rank's entry
      sre_mc = event_mc_of(EvSre, rank, from);
      if (start_mc < 0) begin
        start_mc = event_mc_of(EvPrea, ranks_in_use() - 1, from);
      end else if (sre_mc >= 0 && rank < ranks_in_use() - 1) begin
        rank++;
        start_mc = sre_mc;
        bound_mc = -1;
      end
      if (start_mc >= 0 && bound_mc < 0) begin
        bound_mc = start_mc + (owed_lag(rank, start_mc) + 2) * cfg.refi;
      end
      stopped = (bound_mc >= 0 && 2 * cyc > bound_mc) || (2 * cyc > cap_mc);
    end

    ended         = status.sr_active;
    clocks        = ended ? cyc - request_cyc : -1;
    paid_in_entry = (count_events(EvRef, -1, from) > 0);
    if (checked) begin
      string where;
      if (2 * cyc > cap_mc) where = $sformatf("no SR_ACTIVE in %0d tREFI, run stopped", cap_refi);
      else where = $sformatf("rank %0d no SRE by mc %0d, its bound", rank, bound_mc);
      check(ended, $sformatf(
            "tRFC %0d tZQCS %0d, request %0d clocks after INIT_DONE: %s", rfc, zqcs, lead, where));
      for (int r = 0; r < ranks_in_use() && ended; r++) begin
        check(count_events(EvSre, r, from) == 1, $sformatf("rank %0d has one SRE", r));
      end
    end
    ctrl.sr_req = 1'b0;
    run_after_clear(admit_cyc, active_seen);
  endtask

  // With a ZQCS after every REF and tREFI at tRFC + tZQCS + 24, every entry
  // must end within the bound above. SR_REQ is set at a sweep of clocks over
  // the first two tREFI, so refreshes fall due before and during the entry.
  task automatic test_entry_refi();
    int failures_at_start;
    int rfc               [4] = '{120, 374, 200, 60};
    int zqcs              [4] = '{64, 128, 40, 160};

    $display("test: tREFI needed by the self-refresh entry");
    failures_at_start = failed;
    print_from        = failed;
    for (int single = 1; single >= 0; single--) begin
      int     known_at_start;
      int     entries;
      int     paid;
      longint longest;

      // On two ranks a count above eight is allowed while tREFI is below
      // eight times tRP + tRFC + tZQCS ("Plasencia-DDRC Interface
      // Specification", section 10.2). The RTL's bounds on the count are
      // turned off so that the run reaches the SRE, where section 10.3
      // still requires nothing owed.
      known_at_start = known_failed;
      if (!single) begin
        known_case_begin("unit-dfi/entry_refi_two_ranks");
        owed_limit_holds = 1'b0;
        $assertoff(0, u_maint.u_refresh.g_rank[1].g_used.AtMostEightOwed,
                   u_maint.u_refresh.g_rank[1].g_used.AtMostEightAhead);
      end
      entries = 0;
      paid    = 0;
      longest = 0;
      foreach (rfc[p]) begin
        int refi;
        refi = rfc[p] + zqcs[p] + 24;
        for (int k = single ? 0 : 1; k < 8; k += single ? 1 : 2) begin
          bit     ended;
          bit     paid_in_entry;
          longint clocks;
          entry_at_margin(single[0], rfc[p], zqcs[p], 24, 4 + k * (refi / 8 + 1), 400, 1'b1, ended,
                          clocks, paid_in_entry);
          entries++;
          paid += int'(paid_in_entry);
          if (2 * clocks / refi > longest) longest = 2 * clocks / refi;
        end
      end
      $display("  %0d ranks: %0d entries, %0d paying refreshes, longest %0d tREFI", single ? 1 : 2,
               entries, paid, longest);
      check(paid > 0, "refreshes paid during an entry");
      if (!single) begin
        check_refresh = 1'b0;
        log_events    = 1'b0;
        apply_reset();
        $asserton(0, u_maint.u_refresh.g_rank[1].g_used.AtMostEightOwed,
                  u_maint.u_refresh.g_rank[1].g_used.AtMostEightAhead);
        owed_limit_holds = 1'b1;
        $display("  %0d known failures", known_failed - known_at_start);
        known_case_end(known_at_start);
      end
    end

    // Smallest margin over tRFC + tZQCS at which four entries of the sweep
    // end within 30 tREFI on one rank, found by halving and only reported
    foreach (rfc[p]) begin
      int low;
      int high;
      low  = 0;
      high = 24;
      while (high - low > 1) begin
        int margin;
        bit all_ended;
        margin    = (low + high) / 2;
        all_ended = 1'b1;
        for (int k = 1; k < 8 && all_ended; k += 2) begin
          bit     paid_in_entry;
          longint clocks;
          entry_at_margin(1'b1, rfc[p], zqcs[p], margin,
                          4 + k * ((rfc[p] + zqcs[p] + margin) / 8 + 1), 30, 1'b0, all_ended,
                          clocks, paid_in_entry);
        end
        if (all_ended) high = margin;
        else low = margin;
      end
      $display("  tRFC %0d tZQCS %0d, one rank: entries end within 30 tREFI from tREFI %0d (+ %0d)",
               rfc[p], zqcs[p], rfc[p] + zqcs[p] + high, high);
    end
    check_refresh = 1'b0;
    one_rank      = 1'b0;
    $display("  %0d failures", failed - failures_at_start);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n             = 1'b0;
    ctrl              = '0;
    bench_row         = '0;
    bench_cas         = '0;
    bench_dfi_ctrl    = '0;
    dfi_rddata        = '0;
    dfi_rddata_valid  = '0;
    dfi_rddata_dbi    = '0;
    dfi_init_complete = 1'b0;
    rank_idle         = '0;
    queues_empty      = 1'b1;
    legal_now         = '1;
    wr_data           = '0;
    wr_mask           = '0;
    default_cfg();
    read_known_list();

    test_encoding();
    test_write_timing(9, 2, 11);
    test_write_timing(4, 2, 9);
    test_write_timing(7, 3, 11);
    test_write_timing(6, 3, 10);
    test_write_timing(0, 6, 3);
    test_read_timing(13, 1'b0);
    test_read_timing(13, 1'b1);
    test_read_timing(12, 1'b0);
    test_read_timing(12, 1'b1);
    test_read_timing(0, 1'b0);
    test_read_timing(1, 1'b0);
    test_capture();
    test_init();
    test_refresh();
    test_self_refresh();
    test_mode_write();
    test_sre_refresh_due();
    test_sre_credit();
    test_sr_abandon();
    test_clear_in_recovery();
    test_clear_at_sre();
    test_entry_refi();

    $display("dfi: %0d passed, %0d failed, %0d known failing", passed, failed, known_failed);
    if (failed != 0) begin
      $fatal(1, "dfi: unit bench failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #40000000;
    $display("dfi: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "dfi: watchdog expired");
  end

endmodule
