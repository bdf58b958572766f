// =============================================================================
// tb_pdc_timing.sv : unit testbench of the timing tracker
// =============================================================================

module tb_pdc_timing
  import pdc_pkg::*;
  import tb_timing_pkg::*;
  import pdc_timing_pkg::*;
#(
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
);

  localparam int unsigned BankGroups = 1 << bg_bits(DEVICE_WIDTH);
  localparam int unsigned MaxReports = 10;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  cfg_t                                 cfg;
  dram_cmd_t                            row_cmd;
  dram_cmd_t                            cas_cmd;
  dram_cmd_t                            row_sent;
  dram_cmd_t                            cas_sent;
  hold_t                                hold;
  close_t                               close;
  logic      [RanksMax-1:0][Limits-1:0] faw_third_next;
  legal_t                               legal_now;
  legal_t                               legal_next;

  // The tracker sees each command one clock after its issue, from the DFI
  // command register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_sent <= '0;
      cas_sent <= '0;
    end else begin
      row_sent <= row_cmd;
      cas_sent <= cas_cmd;
    end
  end

  // Holds of the command register, as pdc_dfi decodes them
  pdc_timing_hold #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_hold (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .close_i       (close),
      .faw_third_ok_i(faw_third_next),
      .row_cmd_i     (row_cmd),
      .cas_cmd_i     (cas_cmd),
      .hold_o        (hold)
  );

  pdc_timing #(
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .row_cmd_i       (row_sent),
      .cas_cmd_i       (cas_sent),
      .hold_i          (hold),
      .close_o         (close),
      .faw_third_next_o(faw_third_next),
      .legal_now_o     (legal_now),
      .legal_next_o    (legal_next)
  );

  // Shadow-model properties shared with the formal proof
  pdc_timing_props #(
      .RANKS     (RANKS),
      .BankGroups(BankGroups),
      .AgeWidth  (13)
  ) u_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .row_cmd_i   (row_cmd),
      .cas_cmd_i   (cas_cmd),
      .legal_now_i (legal_now),
      .legal_next_i(legal_next)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // State
  // ===========================================================================

  timing_model model;
  int          clock_index;
  int unsigned passed;
  int unsigned failed;
  int unsigned reports;
  int unsigned issued           [cmd_op_e];

  // Bank state of the stimulus, so the stream looks like real traffic
  bit          open_row         [RanksMax] [BankGroupsMax][BanksPerGroup];
  cmd_op_e     maint_op         [RanksMax];
  bit          maint_pending    [RanksMax];
  int          self_refresh_hold[RanksMax];
  bit          write_mode;
  int          read_phase;
  int          write_phase;
  bit          free_phases;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int bank_index(int r, int g, int b);
    return (r << (BgWidth + BankWidth)) | (g << BankWidth) | b;
  endfunction

  function automatic bit dut_answer(legal_t legal, cmd_op_e op, int r, int g, int b, int p);
    case (op)
      CMD_ACT:  return legal.act[bank_index(r, g, b)][p];
      CMD_PRE:  return legal.pre[bank_index(r, g, b)][p];
      CMD_RD:   return legal.rd[bank_index(r, g, b)][p];
      CMD_WR:   return legal.wr[bank_index(r, g, b)][p];
      CMD_PREA: return legal.prea[r][p];
      CMD_REF:  return legal.ref_cmd[r][p];
      CMD_MRS:  return legal.mrs[r][p];
      CMD_ZQCS: return legal.zq[r][p];
      CMD_ZQCL: return legal.zq[r][p];
      CMD_SRE:  return legal.sre[r][p];
      CMD_SRX:  return legal.srx[r][p];
      default:  return 1'b0;
    endcase
  endfunction

  function automatic bit rank_closed(int r);
    for (int g = 0; g < BankGroups; g++) begin
      for (int b = 0; b < BanksPerGroup; b++) begin
        if (open_row[r][g][b]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic dram_cmd_t make_cmd(cmd_op_e op, int r, int g, int b, int p);
    dram_cmd_t cmd;
    cmd       = '0;
    cmd.tag   = tag_t'($urandom);
    cmd.addr  = DfiAddrWidth'($urandom);
    cmd.valid = 1'b1;
    cmd.op    = op;
    cmd.phase = 1'(p);
    cmd.rank  = RankWidth'(r);
    cmd.bg    = BgWidth'(g);
    cmd.bank  = BankWidth'(b);
    return cmd;
  endfunction

  function automatic bit is_dll_reset(dram_cmd_t cmd);
    return cmd.op == CMD_MRS && !cmd.bg[0] && cmd.bank == '0 && cmd.addr[8];
  endfunction

  function automatic void report(string what, cmd_op_e op, int r, int g, int b, int p, bit dut,
                                 bit ref_);
    if (reports < MaxReports) begin
      $display(
          "timing: mismatch clock %0d %s %s rank %0d bg %0d bank %0d phase %0d dut %0b model %0b",
          clock_index, what, op.name(), r, g, b, p, dut, ref_);
    end
    reports++;
  endfunction

  // ===========================================================================
  // Exactness check
  // ===========================================================================

  // Compares every answer for this clock and the next with the model. The
  // next-clock answer is checked against the model before this clock's
  // commands are added, which is what it promises.
  function automatic bit compare_all();
    cmd_op_e bank_ops[4] = '{CMD_ACT, CMD_PRE, CMD_RD, CMD_WR};
    cmd_op_e rank_ops[7] = '{CMD_PREA, CMD_REF, CMD_MRS, CMD_ZQCS, CMD_SRE, CMD_SRX, CMD_ZQCL};
    bit      ok;
    ok = 1'b1;
    for (int p = 0; p < Phases; p++) begin
      int now_t;
      int next_t;
      now_t  = 2 * clock_index + p;
      next_t = now_t + 2;
      for (int r = 0; r < RanksMax; r++) begin
        for (int g = 0; g < BankGroupsMax; g++) begin
          for (int b = 0; b < BanksPerGroup; b++) begin
            foreach (bank_ops[i]) begin
              bit model_now;
              bit model_next;
              bit dut_now;
              bit dut_next;
              model_now  = model.legal(bank_ops[i], r, g, b, now_t);
              model_next = model.legal(bank_ops[i], r, g, b, next_t);
              dut_now    = dut_answer(legal_now, bank_ops[i], r, g, b, p);
              dut_next   = dut_answer(legal_next, bank_ops[i], r, g, b, p);
              if (dut_now !== model_now) begin
                report("now", bank_ops[i], r, g, b, p, dut_now, model_now);
                ok = 1'b0;
              end
              if (dut_next !== model_next) begin
                report("next", bank_ops[i], r, g, b, p, dut_next, model_next);
                ok = 1'b0;
              end
            end
          end
        end
        foreach (rank_ops[i]) begin
          bit model_now;
          bit model_next;
          bit dut_now;
          bit dut_next;
          model_now  = model.legal(rank_ops[i], r, 0, 0, now_t);
          model_next = model.legal(rank_ops[i], r, 0, 0, next_t);
          dut_now    = dut_answer(legal_now, rank_ops[i], r, 0, 0, p);
          dut_next   = dut_answer(legal_next, rank_ops[i], r, 0, 0, p);
          if (dut_now !== model_now) begin
            report("now", rank_ops[i], r, 0, 0, p, dut_now, model_now);
            ok = 1'b0;
          end
          if (dut_next !== model_next) begin
            report("next", rank_ops[i], r, 0, 0, p, dut_next, model_next);
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Picks a legal CAS to an open row, from the model's answers
  function automatic dram_cmd_t pick_cas();
    cmd_op_e   op;
    int        p;
    int        start;
    int        banks;
    dram_cmd_t none;
    none  = '0;
    op    = write_mode ? CMD_WR : CMD_RD;
    p     = free_phases ? int'($urandom_range(0, 1)) : (write_mode ? write_phase : read_phase);
    banks = RANKS * BankGroups * BanksPerGroup;
    start = $urandom_range(0, banks - 1);
    for (int i = 0; i < banks; i++) begin
      int id;
      int r;
      int g;
      int b;
      id = (start + i) % banks;
      r  = id / (BankGroups * BanksPerGroup);
      g  = (id / BanksPerGroup) % BankGroups;
      b  = id % BanksPerGroup;
      if (open_row[r][g][b] && !maint_pending[r] && model.legal(
              op, r, g, b, 2 * clock_index + p
          )) begin
        return make_cmd(op, r, g, b, p);
      end
    end
    return none;
  endfunction

  // Picks a legal row or maintenance command on phase p
  function automatic dram_cmd_t pick_row(int p, dram_cmd_t cas);
    int        t;
    int        r;
    dram_cmd_t none;
    none = '0;
    t    = 2 * clock_index + p;
    r    = $urandom_range(0, RANKS - 1);

    // Maintenance of this rank first
    if (maint_pending[r] && !(cas.valid && cas.rank == RankWidth'(r))) begin
      if (maint_op[r] == CMD_SRX) begin
        if (self_refresh_hold[r] > 0) return none;
        if (model.legal(CMD_SRX, r, 0, 0, t)) return make_cmd(CMD_SRX, r, 0, 0, p);
        return none;
      end
      if (!rank_closed(r)) begin
        if (model.legal(CMD_PREA, r, 0, 0, t)) return make_cmd(CMD_PREA, r, 0, 0, p);
        return none;
      end
      if (model.legal(maint_op[r], r, 0, 0, t)) begin
        dram_cmd_t cmd;
        cmd = make_cmd(maint_op[r], r, 0, 0, p);
        if (maint_op[r] == CMD_MRS) begin
          // MR0 half of the time, so DLL resets are common
          if ($urandom_range(0, 1) == 0) begin
            cmd.bg   = '0;
            cmd.bank = '0;
          end else begin
            cmd.bg   = BgWidth'($urandom_range(0, 1));
            cmd.bank = BankWidth'($urandom_range(0, 3));
          end
        end
        return cmd;
      end
      return none;
    end
    if (maint_pending[r]) return none;

    // ACT to a closed bank or PRE to an open one
    for (int i = 0; i < 4; i++) begin
      int g;
      int b;
      g = $urandom_range(0, BankGroups - 1);
      b = $urandom_range(0, BanksPerGroup - 1);
      if (cas.valid && cas.rank == RankWidth'(r) && cas.bg == BgWidth'(g)
          && cas.bank == BankWidth'(b)) begin
        continue;
      end
      if (!open_row[r][g][b] && model.legal(CMD_ACT, r, g, b, t)) begin
        return make_cmd(CMD_ACT, r, g, b, p);
      end
      if (open_row[r][g][b] && ($urandom_range(
              0, 3
          ) == 0) && model.legal(
              CMD_PRE, r, g, b, t
          )) begin
        return make_cmd(CMD_PRE, r, g, b, p);
      end
    end
    return none;
  endfunction

  task automatic update_state(dram_cmd_t cmd);
    int r;
    r = int'(cmd.rank);
    case (cmd.op)
      CMD_ACT:                                       open_row[r][cmd.bg][cmd.bank] = 1'b1;
      CMD_PRE:                                       open_row[r][cmd.bg][cmd.bank] = 1'b0;
      CMD_PREA:                                      open_row[r] = '{default: 1'b0};
      CMD_SRE: begin
        maint_op[r]          = CMD_SRX;
        self_refresh_hold[r] = $urandom_range(0, 20);
      end
      CMD_REF, CMD_MRS, CMD_ZQCS, CMD_ZQCL, CMD_SRX: maint_pending[r] = 1'b0;
      default:                                       ;
    endcase
  endtask

  task automatic apply(dram_cmd_t cmd);
    if (cmd.valid) begin
      model.issue(cmd.op, int'(cmd.rank), int'(cmd.bg), int'(cmd.bank), is_dll_reset(cmd),
                  2 * clock_index + cmd.phase);
      update_state(cmd);
      issued[cmd.op]++;
    end
  endtask

  // Idle slots keep stale fields, which valid alone must mask
  task automatic idle_commands();
    row_cmd      = '0;
    cas_cmd      = '0;
    row_cmd.op   = CMD_REF;
    row_cmd.addr = DfiAddrWidth'($urandom);
    cas_cmd.op   = CMD_WR;
  endtask

  // One clock: check the answers, then drive this clock's commands
  task automatic step(int cas_percent, int row_percent, int maint_permille);
    dram_cmd_t cas;
    dram_cmd_t row;
    int        row_phase;

    @(negedge clk);
    if (compare_all()) passed++;
    else failed++;

    for (int r = 0; r < RANKS; r++) begin
      if (self_refresh_hold[r] > 0) self_refresh_hold[r]--;
      if (!maint_pending[r] && ($urandom_range(0, 999) < maint_permille)) begin
        cmd_op_e choices[6] = '{CMD_REF, CMD_REF, CMD_MRS, CMD_ZQCS, CMD_ZQCL, CMD_SRE};
        maint_pending[r] = 1'b1;
        maint_op[r]      = choices[$urandom_range(0, 5)];
      end
    end
    if ($urandom_range(0, 99) < 3) write_mode = !write_mode;

    cas = '0;
    if ($urandom_range(0, 99) < cas_percent) cas = pick_cas();
    row_phase = cas.valid ? 1 - int'(cas.phase) : int'($urandom_range(0, 1));
    row       = '0;
    if ($urandom_range(0, 99) < row_percent) row = pick_row(row_phase, cas);

    idle_commands();
    if (cas.valid) cas_cmd = cas;
    if (row.valid) row_cmd = row;
    apply(cas);
    apply(row);

    @(posedge clk);
    clock_index++;
  endtask

  task automatic start_epoch(timing_set_t set, string name);
    $display("timing: epoch %s cl %0d cwl %0d rcd %0d rp %0d ras %0d rc %0d rd_dbi %0b", name,
             set.cl, set.cwl, set.rcd, set.rp, set.ras, set.rc, set.rd_dbi);
    @(negedge clk);
    rst_n = 1'b0;
    idle_commands();
    cfg       = to_cfg(set);
    model.set = set;
    model.clear();
    for (int r = 0; r < RanksMax; r++) begin
      maint_pending[r]     = 1'b0;
      self_refresh_hold[r] = 0;
      open_row[r]          = '{default: 1'b0};
    end
    write_mode  = 1'b0;
    read_phase  = $urandom_range(0, 1);
    write_phase = $urandom_range(0, 1);
    free_phases = ($urandom_range(0, 2) == 0);
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    clock_index = 0;
  endtask

  // ===========================================================================
  // Directed streams
  // ===========================================================================

  // CAS commands to open rows, issued at the first clock the tracker allows.
  // Alternating bank groups must run one CAS every two clocks at tCCD_S = 4
  // on either phase, and one bank group one CAS every three clocks at
  // tCCD_L = 6.
  task automatic stream(bit alternate, cmd_op_e op, int phase, int expected_gap);
    int last;
    int count;
    bit ok;
    int g;

    start_epoch(reset_set(), $sformatf(
                "stream %s phase %0d %s", op.name(), phase, alternate ? "alternate" : "same-group"
                ));
    ok    = 1'b1;
    count = 0;
    last  = -1;

    // Open bank 0 of groups 0 and 1
    for (int open = 0; open < 2;) begin
      @(negedge clk);
      if (!compare_all()) ok = 1'b0;
      idle_commands();
      if (legal_now.act[bank_index(0, open, 0)][0]) begin
        row_cmd = make_cmd(CMD_ACT, 0, open, 0, 0);
        apply(row_cmd);
        open++;
      end
      @(posedge clk);
      clock_index++;
    end

    // Wait for tRCD of both rows
    while (!model.legal(
        op, 0, 0, 0, 2 * clock_index
    ) || !model.legal(
        op, 0, 1, 0, 2 * clock_index
    )) begin
      @(negedge clk);
      if (!compare_all()) ok = 1'b0;
      idle_commands();
      @(posedge clk);
      clock_index++;
    end

    g = 0;
    while (count < 32) begin
      @(negedge clk);
      if (!compare_all()) ok = 1'b0;
      idle_commands();
      if (dut_answer(legal_now, op, 0, g, 0, phase)) begin
        cas_cmd = make_cmd(op, 0, g, 0, phase);
        apply(cas_cmd);
        if (last >= 0 && clock_index - last != expected_gap) begin
          $display("timing: stream gap %0d clocks, expected %0d", clock_index - last, expected_gap);
          ok = 1'b0;
        end
        last = clock_index;
        count++;
        if (alternate) g = 1 - g;
      end
      @(posedge clk);
      clock_index++;
    end

    if (ok) passed++;
    else failed++;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int          clocks;
    int          epochs;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 4000;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 18;
    void'($urandom(seed));

    model   = new(RANKS, BankGroups);
    passed  = 0;
    failed  = 0;
    reports = 0;
    rst_n   = 1'b0;
    cfg     = to_cfg(reset_set());
    idle_commands();

    stream(1'b1, CMD_RD, 1, 2);
    stream(1'b1, CMD_WR, 0, 2);
    stream(1'b0, CMD_RD, 1, 3);
    stream(1'b0, CMD_WR, 0, 3);

    for (int e = 0; e < epochs; e++) begin
      timing_set_t set;
      int          cas_percent;
      int          row_percent;
      int          maint_permille;

      if (e == 0) set = reset_set();
      else if (e == 1) set = full_set();
      else set = random_set();
      start_epoch(set, $sformatf("%0d", e));

      cas_percent    = $urandom_range(40, 100);
      row_percent    = $urandom_range(40, 100);
      maint_permille = (e < 2) ? 2 : $urandom_range(2, 20);
      for (int c = 0; c < clocks; c++) begin
        step(cas_percent, row_percent, maint_permille);

        // Switch read DBI between bursts, after a gap that lets every
        // read-latency counter run out
        if (e >= 2 && c == clocks / 2) begin
          repeat (60) step(0, 0, 0);
          set.rd_dbi = !set.rd_dbi;
          cfg        = to_cfg(set);
          model.set  = set;
          repeat (2) step(0, 0, 0);
        end
      end
    end

    foreach (issued[op]) begin
      $display("timing: issued %-5s %0d", op.name(), issued[op]);
    end
    if (reports > MaxReports) begin
      $display("timing: %0d further mismatches not shown", reports - MaxReports);
    end
    $display("timing: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "timing: unit test failed");
    $finish;
  end

endmodule
