// =============================================================================
// pdc_tb_tests_cov.sv : coverage closure and quiesce cases
// =============================================================================

package pdc_tb_cov_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;
  import pdc_tb_tests_pkg::*;
  import pdc_tb_sys_tests_pkg::*;

  // ===========================================================================
  // Device contents at a quiesce, sampled by tb_top
  // ===========================================================================

  // tb_top compares these bytes with the device model in the clock in which
  // the first quiesce_command after arming reaches the DFI
  bit quiesce_armed;
  dfi_cmd_e quiesce_command;
  int unsigned quiesce_mark;
  byte unsigned quiesce_expected[longint unsigned];
  bit quiesce_sampled;
  longint unsigned quiesce_cycle;
  int unsigned quiesce_mismatches;
  string quiesce_first_miss;

  // ===========================================================================
  // Quiesce with queued requests and a forced refresh in the drain
  // ===========================================================================

  // Full queues of row misses take longer to drain than one tREFI, so a
  // refresh falls due and is forced while self-refresh entry or a
  // mode-register write waits for the drain
  class test_quiesce extends pdc_tb_sys_test;
    localparam int unsigned RefreshInterval = 1000;
    localparam int unsigned Rounds = 2;
    localparam int unsigned WriteRows = 240;
    localparam int unsigned RequestLead = 60;

    string              mode;
    int unsigned        write_count;
    pdc_tb_txn          writes      [$];
    bit          [31:0] ctrl;

    function new(pdc_tb_env env, string mode);
      super.new(env);
      this.mode = mode;
    endfunction

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------

    // Writes go to bank group 0 bank 1, each to a line of its own and to
    // another row than the last. Reads miss rows in the last bank group.
    virtual function pdc_tb_txn next_txn(int unsigned port);
      longint unsigned addr;
      int unsigned     row;
      int unsigned     column;
      pdc_tb_txn       txn;

      if (port == port_of(1) && build.ports > 1) begin
        row    = $urandom_range(16, 255);
        column = $urandom_range(0, 127);
        addr   = compose(0, bank_groups() - 1, 2, row, column);
        return line_txn(0, port, addr, $urandom_range(0, 3));
      end
      row    = 16 + write_count % WriteRows;
      column = (write_count / WriteRows) % 128;
      addr   = compose(0, 0, 1, row, column);
      txn    = line_txn(1, port, addr, $urandom_range(0, 3));
      write_count++;
      writes.push_back(txn);
      return txn;
    endfunction

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------

    // Every write answered so far must be in the DRAM at the quiesce command
    function void arm_device_check(dfi_cmd_e command);
      quiesce_expected.delete();
      foreach (writes[i]) begin
        pdc_tb_txn txn = writes[i];
        if (!txn.response_done) continue;
        for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
          longint unsigned beat_addr = txn.beat_addr(beat);
          for (int unsigned lane = 0; lane < build.bus_bytes; lane++)
          quiesce_expected[lane_address(beat_addr, lane)] = txn.data[beat][lane*8+:8];
        end
      end
      quiesce_command    = command;
      quiesce_mark       = dfi_counts[command];
      quiesce_sampled    = 0;
      quiesce_mismatches = 0;
      quiesce_first_miss = "";
      quiesce_armed      = 1;
    endfunction

    function int unsigned answered_writes();
      int unsigned count = 0;
      foreach (writes[i]) count += writes[i].response_done;
      return count;
    endfunction

    task read_status(output int unsigned reads, output int unsigned writes_queued,
                     output bit [31:0] status);
      env.reg_read("STATUS", status);
      reads         = status[15:8];
      writes_queued = status[23:16];
    endtask

    // Fills the queues and returns RequestLead clocks before the next refresh
    // falls due, so that it falls due inside the drain even when the queues
    // of a small build drain within one tREFI. A forced REF follows its due
    // clock within a few row commands.
    task fill_queues();
      int unsigned            reads;
      int unsigned            queued;
      int unsigned            refreshes;
      bit              [31:0] status;
      longint unsigned        started = cycle;

      start_traffic((1 << build.ports) - 1, 12);
      forever begin
        read_status(reads, queued, status);
        if (queued >= build.queue_depth / 2 && (reads > 0 || build.ports == 1)) break;
        if (cycle - started > PollLimit) begin
          tb_error(
              $sformatf(
              "queues not filled in %0d clocks: %0d reads, %0d writes", PollLimit, reads, queued));
          break;
        end
      end

      refreshes = dfi_counts[DfiRef];
      started   = cycle;
      while (dfi_counts[DfiRef] == refreshes && cycle - started < RefreshInterval)
        @(negedge env.sys.clk);
      if (dfi_counts[DfiRef] == refreshes)
        tb_error($sformatf("no REF in %0d clocks of traffic", RefreshInterval));
      wait_clocks(RefreshInterval / 2 - RequestLead);
      traffic_on = 0;
    endtask

    // Pin checks of one drain, from log index first to the quiesce command
    function void check_drain(int unsigned round, int unsigned first, int unsigned reads_queued,
                              int unsigned writes_queued, dfi_cmd_e command);
      int unsigned     reads = 0;
      int unsigned     writes_seen = 0;
      int unsigned     refreshes = 0;
      int unsigned     in_drain = 0;
      int              last_refresh = -1;
      longint unsigned quiesce_at = 0;

      for (int i = first; i < dfi_log.size(); i++) begin
        dfi_record_t record = dfi_log[i];
        if (record.cmd == command) begin
          quiesce_at = record.cycle;
          break;
        end
        case (record.cmd)
          DfiRd, DfiWr: begin
            if (record.cmd == DfiRd) reads++;
            else writes_seen++;
            if (last_refresh >= 0) begin
              in_drain++;
              last_refresh = -1;
            end
          end
          DfiRef: begin
            refreshes++;
            last_refresh = i;
          end
          default: ;
        endcase
      end

      $display(
          "quiesce_%s: round %0d, %0d READ and %0d WRITE queued, %0d READ, %0d WRITE and %0d REF before %s at %0d, %0d REF inside the drain, %0d written bytes compared",
          mode, round, reads_queued, writes_queued, reads, writes_seen, refreshes, command.name(),
          quiesce_at, in_drain, quiesce_expected.size());
      if (quiesce_at == 0) begin
        tb_error($sformatf("no %s on the DFI after the request", command.name()));
        return;
      end
      if (reads < reads_queued || writes_seen < writes_queued)
        tb_error($sformatf(
                 "%s at %0d after %0d READ and %0d WRITE, but %0d and %0d were queued",
                 command.name(),
                 quiesce_at,
                 reads,
                 writes_seen,
                 reads_queued,
                 writes_queued
                 ));
      if (in_drain == 0)
        tb_error($sformatf("no REF between column commands of the drain before %s", command.name()
                 ));
      if (!quiesce_sampled) tb_error("device contents not sampled at the quiesce command");
      else if (quiesce_mismatches != 0)
        tb_error($sformatf(
                 "%0d answered write bytes not in the DRAM at %s, first %s",
                 quiesce_mismatches,
                 command.name(),
                 quiesce_first_miss
                 ));
    endfunction

    // No rank owed more than REF_POSTPONE refreshes up to clock last
    function void check_debt(longint unsigned last, bit nothing_owed);
      longint      debt;
      longint      ahead;
      int unsigned refreshes;

      for (int r = 0; r < build.ranks; r++) begin
        refresh_extremes(r, last, debt, ahead, refreshes);
        if (debt > 1) tb_error($sformatf("rank %0d owed %0d refreshes, limit 1", r, debt));
        if (nothing_owed && refreshes_owed(last, init_late) > longint'(refreshes))
          tb_error($sformatf(
                   "rank %0d entered self-refresh at %0d with %0d refreshes owed",
                   r,
                   last,
                   refreshes_owed(
                       last, init_late
                   ) - longint'(refreshes)
                   ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // One self-refresh entry and exit
    // -------------------------------------------------------------------------

    task self_refresh_round(int unsigned round);
      int unsigned            reads;
      int unsigned            queued;
      bit              [31:0] status;
      int unsigned            first = dfi_log.size();
      bit                     reached;
      longint unsigned        sre_cycle = 0;
      longint unsigned        srx_cycle = 0;
      longint unsigned        exit_seen;
      dfi_record_t            kept                   [$];

      arm_device_check(DfiSre);
      env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
      read_status(reads, queued, status);

      // The queues are empty once SR_ACTIVE is set
      poll_register("STATUS", pdc_sw_status_sr_active(), 1, cycle + PollLimit, $sformatf(
                    "STATUS.SR_ACTIVE not set %0d clocks after SR_REQ", PollLimit), status,
                    reached);
      if (!reached) begin
        quiesce_armed = 0;
        return;
      end
      if (status[15:8] != 0 || status[23:16] != 0)
        tb_error($sformatf(
                 "SR_ACTIVE with %0d reads and %0d writes queued", status[15:8], status[23:16]));

      check_drain(round, first, reads, queued, DfiSre);
      foreach (dfi_log[i]) if (i >= first && dfi_log[i].cmd == DfiSre) sre_cycle = dfi_log[i].cycle;
      check_debt(sre_cycle, 1);

      wait_clocks(200);
      env.reg_write("CTRL", ctrl);
      poll_register("STATUS", pdc_sw_status_sr_active(), 0, cycle + PollLimit, $sformatf(
                    "STATUS.SR_ACTIVE still set %0d clocks after SR_REQ was cleared", PollLimit),
                    status, reached);
      if (!reached) return;
      exit_seen = cycle;

      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd == DfiSrx && srx_cycle == 0) srx_cycle = dfi_log[i].cycle;
      end
      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cycle > sre_cycle && (srx_cycle == 0 || dfi_log[i].cycle < srx_cycle))
          tb_error($sformatf(
                   "DFI %s at %0d in self-refresh", dfi_log[i].cmd.name(), dfi_log[i].cycle));
      end
      if (srx_cycle <= sre_cycle) tb_error("no SRX on the DFI after SR_REQ was cleared");

      // The refresh count restarts at exit
      foreach (dfi_log[i]) if (dfi_log[i].cycle >= srx_cycle) kept.push_back(dfi_log[i]);
      dfi_log    = kept;
      init_early = srx_cycle;
      init_late  = exit_seen;
    endtask

    // -------------------------------------------------------------------------
    // One mode-register write
    // -------------------------------------------------------------------------

    task mode_register_round(int unsigned round);
      int unsigned            index = 6;
      int unsigned            image;
      int unsigned            reads;
      int unsigned            queued;
      int unsigned            written = 0;
      bit              [31:0] status;
      bit              [31:0] command;
      int unsigned            first = dfi_log.size();
      bit                     reached;
      longint unsigned        mrs_cycle = 0;

      image = pdc_sw_reg_reset(pdc_sw_reg_find("MR6"), 0);
      env.reg_write("MR6", image);
      arm_device_check(DfiMrs);
      env.reg_write("MRS_CMD", pdc_sw_mrs_go() | index);
      read_status(reads, queued, status);

      poll_register("MRS_CMD", pdc_sw_mrs_go(), 0, cycle + PollLimit, $sformatf(
                    "MRS_CMD.GO still set %0d clocks after the write", PollLimit), command,
                    reached);
      if (!reached) begin
        quiesce_armed = 0;
        return;
      end

      check_drain(round, first, reads, queued, DfiMrs);
      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd != DfiMrs) continue;
        if (mrs_cycle == 0) mrs_cycle = dfi_log[i].cycle;
        written++;
        if (dfi_log[i].address[13:0] != image[13:0] ||
            {dfi_log[i].bank_group[0], dfi_log[i].bank[1:0]} != index)
          tb_error($sformatf(
                   "MRS at %0d writes 0x%04h to MR%0d, expected 0x%04h to MR%0d",
                   dfi_log[i].cycle,
                   dfi_log[i].address[13:0],
                   {
                     dfi_log[i].bank_group[0], dfi_log[i].bank[1:0]
                   },
                   image,
                   index
                   ));
      end
      if (written != build.ranks)
        tb_error($sformatf("%0d MRS on the DFI, expected %0d", written, build.ranks));
      check_debt(mrs_cycle, 0);
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------

    virtual task run();
      int unsigned reads_back = 0;

      env.overrides["T_REFI"]       = RefreshInterval;
      env.overrides["REF_POSTPONE"] = 1;
      env.overrides["REF_PULLIN"]   = 0;
      start_up(1, 0);
      ctrl = pdc_sw_ctrl_start(1, 0);

      // Writes wait in a full queue behind the reads
      env.reg_write("WQ_HIGH", build.queue_depth);
      env.reg_write("WQ_LOW", build.queue_depth - 1);
      env.reg_write("WR_AGE_LIMIT", 4095);
      set_backpressure(0, 0);

      for (int round = 0; round < Rounds; round++) begin
        int unsigned answered;

        fill_queues();
        answered = answered_writes();
        if (mode == "sr") self_refresh_round(round);
        else mode_register_round(round);
        env.drain();
        if (answered == 0) tb_error("no write answered before the request");
      end

      // The answered lines read back through AXI
      foreach (writes[i]) begin
        env.axi[port_of(i)].send(line_txn(0, port_of(i), writes[i].addr, 1));
        reads_back++;
        if (env.pending() > 16) env.drain();
      end
      env.drain();
      $display("quiesce_%s: %0d writes, %0d lines read back", mode, writes.size(), reads_back);
    endtask
  endclass

  // ===========================================================================
  // Write mode entered by the watermark, by expiry and by urgency
  // ===========================================================================

  // Reads that miss rows keep the read queue occupied, so write mode can start
  // only for the cause that each step sets up
  class test_write_mode extends pdc_tb_sys_test;
    localparam int unsigned HighLines = 6;
    localparam int unsigned ExpiryLimit = 200;
    localparam int unsigned EntryClocks = 150;
    localparam int unsigned QuietClocks = 200;
    localparam bit [31:0] StatusWriteMode = 32'h8;
    localparam bit [31:0] StatusWritesQueued = 32'h00FF_0000;
    localparam int unsigned DrainLimit = 10000;
    localparam int unsigned ReadModeLimit = 4000;
    localparam int unsigned FillLimit = 2000;

    int unsigned read_port;
    int unsigned write_port;
    int unsigned line_count;
    int unsigned high_lines;
    int unsigned high_mark;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      longint unsigned addr;
      addr = compose(0, bank_groups() - 1, 2, $urandom_range(16, 255), $urandom_range(0, 127));
      return line_txn(0, port, addr, $urandom_range(0, 3));
    endfunction

    // Each write to a line and row of its own in bank group 0 bank 1
    function pdc_tb_txn new_write();
      longint unsigned addr = compose(0, 0, 1, 16 + line_count, line_count % 128);
      line_count++;
      return line_txn(1, write_port, addr, 1);
    endfunction

    // Polls STATUS until WRITE_MODE is set or the clocks have passed. A poll
    // that finds the read queue empty is reported, because write mode may
    // then start with no read waiting.
    task watch_mode(string step, longint unsigned clocks, output longint unsigned entered);
      bit              [31:0] status;
      longint unsigned        started = cycle;

      entered = 0;
      while (cycle - started < clocks) begin
        env.reg_read("STATUS", status);
        if (status[15:8] == 0) tb_error($sformatf("%s: read queue empty at %0d", step, cycle));
        if (status & StatusWriteMode) begin
          entered = cycle;
          return;
        end
      end
    endtask

    task wait_writes_drained();
      bit [31:0] status;
      bit        reached;
      poll_register("STATUS", StatusWritesQueued | StatusWriteMode, 0, cycle + DrainLimit,
                    $sformatf(
                    "write queue not drained %0d clocks after the age limit was lowered", DrainLimit
                    ), status, reached);
    endtask

    task wait_read_mode(string step);
      bit [31:0] status;
      bit        reached;
      poll_register("STATUS", StatusWriteMode, 0, cycle + ReadModeLimit, $sformatf(
                    "%s: WRITE_MODE still set after %0d clocks", step, ReadModeLimit), status,
                    reached);
    endtask

    function int unsigned writes_since(int unsigned first);
      int unsigned count = 0;
      for (int i = first; i < dfi_log.size(); i++) count += (dfi_log[i].cmd == DfiWr);
      return count;
    endfunction

    // No write mode and no WRITE while the step is below its cause
    task expect_read_mode(string step, int unsigned first);
      longint unsigned entered;
      watch_mode(step, QuietClocks, entered);
      if (entered != 0) tb_error($sformatf("%s: WRITE_MODE set at %0d", step, entered));
      if (writes_since(first) != 0)
        tb_error($sformatf("%s: %0d WRITEs in read mode", step, writes_since(first)));
    endtask

    task expect_write_mode(string step, longint unsigned limit, longint unsigned from);
      longint unsigned entered;
      watch_mode(step, limit, entered);
      if (entered == 0)
        tb_error($sformatf("%s: WRITE_MODE not set within %0d clocks", step, limit));
      else
        $display("write_mode: %s, WRITE_MODE set %0d clocks after the cause", step, entered - from);
    endtask

    // Writes below the watermark wait, the one that reaches it starts a drain
    task watermark_step();
      pdc_tb_txn   txn;
      int unsigned first = dfi_log.size();
      int unsigned writes_in_row = 0;

      env.reg_write("WQ_LOW", 1);
      env.reg_write("WQ_HIGH", high_mark);
      for (int i = 0; i < high_lines - 1; i++) env.issue_wait(new_write());
      expect_read_mode("below WQ_HIGH", first);

      txn = new_write();
      env.issue_wait(txn);
      expect_write_mode("WQ_HIGH reached", EntryClocks, txn.response_cycle);

      // The drain runs to WQ_LOW without a READ between
      wait_read_mode("drain to WQ_LOW");
      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd == DfiWr) writes_in_row++;
        else if (dfi_log[i].cmd == DfiRd && writes_in_row > 0) break;
      end
      $display("write_mode: %0d WRITEs in a row from WQ_HIGH %0d to WQ_LOW 1", writes_in_row,
               high_mark);
      if (writes_in_row < high_mark - 1) begin
        tb_error($sformatf(
                 "%0d WRITEs before a READ, the drain to WQ_LOW 1 needs %0d",
                 writes_in_row,
                 high_mark - 1
                 ));
        for (int i = first; i < dfi_log.size() && i < first + 40; i++)
        tb_info($sformatf(
                "  DFI %0d %s bank group %0d bank %0d",
                dfi_log[i].cycle,
                dfi_log[i].cmd.name(),
                dfi_log[i].bank_group,
                dfi_log[i].bank
                ));
      end
    endtask

    // A lone write waits for its age limit, counted from its B at the latest
    task expiry_step();
      pdc_tb_txn       txn;
      int unsigned     first;
      longint unsigned entered;

      env.reg_write("WQ_HIGH", build.queue_depth);
      env.reg_write("WR_AGE_LIMIT", ExpiryLimit);
      wait_writes_drained();

      first = dfi_log.size();
      txn   = new_write();
      env.issue_wait(txn);
      watch_mode("before the age limit", ExpiryLimit - 4 - (cycle - txn.response_cycle), entered);
      if (entered != 0)
        tb_error($sformatf(
                 "WRITE_MODE set %0d clocks after the B, age limit %0d",
                 entered - txn.response_cycle,
                 ExpiryLimit
                 ));
      expect_write_mode("age limit passed", EntryClocks, txn.response_cycle + ExpiryLimit);
      if (writes_since(first) == 0) wait_clocks(EntryClocks);
      if (writes_since(first) == 0) tb_error("no WRITE of the expired write");
    endtask

    // A read of the line of a queued write makes that write urgent
    task urgency_step();
      pdc_tb_txn   txn;
      pdc_tb_txn   read;
      int unsigned first;

      env.reg_write("WR_AGE_LIMIT", 4095);
      wait_writes_drained();

      first = dfi_log.size();
      txn   = new_write();
      env.issue_wait(txn);
      expect_read_mode("lone write", first);

      read = line_txn(0, port_of(2), txn.addr, 2);
      env.axi[read.port].send(read);
      while (!read.addr_accepted) @(negedge env.sys.clk);
      expect_write_mode("read of a queued line", EntryClocks, read.addr_cycle);
      while (!read.response_done) @(negedge env.sys.clk);
      if (writes_since(first) == 0) tb_error("no WRITE of the urgent write");
    endtask

    virtual task run();
      longint unsigned        started;
      bit              [31:0] status;

      start_up(1, 0);
      read_port  = port_of(1);
      write_port = port_of(0);
      high_lines = build.queue_depth / (LineBytes / build.dq_width);
      if (high_lines > HighLines) high_lines = HighLines;
      high_mark = high_lines * (LineBytes / build.dq_width);
      env.reg_write("RD_AGE_LIMIT", 4095);
      env.reg_write("WR_AGE_LIMIT", 4095);
      set_backpressure(0, 0);
      env.axi[read_port].max_reads = 16;
      start_traffic(1 << read_port, 16);

      started = cycle;
      forever begin
        env.reg_read("STATUS", status);
        if (status[15:8] >= 4) break;
        if (cycle - started > FillLimit) begin
          tb_error($sformatf("no read queued %0d clocks after the stream started", FillLimit));
          break;
        end
      end

      watermark_step();
      expiry_step();
      urgency_step();
      stop_traffic();
    endtask
  endclass

  // ===========================================================================
  // Factory
  // ===========================================================================

  function automatic pdc_tb_test create_cov_test(string name, pdc_tb_env env);
    case (name)
      "quiesce_sr": begin
        test_quiesce test = new(env, "sr");
        return test;
      end
      "quiesce_mrs": begin
        test_quiesce test = new(env, "mrs");
        return test;
      end
      "write_mode": begin
        test_write_mode test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
