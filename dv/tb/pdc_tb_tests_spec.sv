// =============================================================================
// pdc_tb_tests_spec.sv : interface rules without another top-level test
// =============================================================================

package pdc_tb_spec_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;
  import pdc_tb_tests_pkg::*;
  import pdc_tb_sys_tests_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  class pdc_tb_spec_test extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function int unsigned beats_per_line();
      return LineBytes / build.bus_bytes;
    endfunction

    function int unsigned commands_since(int unsigned first, dfi_cmd_e cmd);
      int unsigned count = 0;
      for (int i = first; i < dfi_log.size(); i++) if (dfi_log[i].cmd == cmd) count++;
      return count;
    endfunction

    // Clocks after the current one until irq_o reads value, limit + 1 if never
    task irq_delay(bit value, int unsigned limit, output int unsigned clocks);
      for (clocks = 0; clocks <= limit; clocks++) begin
        #1ps;
        if (env.sys.irq === value) return;
        @(negedge env.sys.clk);
      end
    endtask

    // Every register of the header against its reset value
    task expect_reset_values(string when);
      for (int i = 0; i < pdc_sw_reg_count(); i++) begin
        string              name = pdc_sw_reg_name(i);
        int unsigned        expected = pdc_sw_reg_reset(i, build.queue_depth);
        bit          [31:0] data;
        bit                 slverr;

        if (pdc_sw_reg_access(i) == AccessWo) expected = 0;
        env.apb.read(pdc_sw_reg_offset(i), data, slverr);
        if (slverr || data !== expected)
          tb_error($sformatf(
                   "%s: %s reads 0x%08h (PSLVERR %0d), reset value 0x%08h",
                   when,
                   name,
                   data,
                   slverr,
                   expected
                   ));
      end
    endtask
  endclass

  // ===========================================================================
  // Register access rules
  // ===========================================================================

  // Refused reads, address bits 1:0, the interrupt of every ERR_STATUS bit,
  // MRS_CMD without its GO byte, image writes and the GO bit against tMOD
  class test_spec_registers extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task check_irq_masks();
      bit          [31:0] err;
      int unsigned        clocks;
      pdc_tb_txn          fixed;

      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.reg_write("IRQ_ENABLE", pdc_sw_err_fixed_burst());

      // Masked event
      env.reg_write("MAP_MODE", 3, 1);
      irq_delay(1, 4, clocks);
      if (clocks <= 4) tb_error("irq_o high for REFUSED_WRITE with only FIXED_BURST enabled");
      env.reg_read("ERR_STATUS", err);
      if (err !== pdc_sw_err_refused_write())
        tb_error($sformatf("ERR_STATUS 0x%08h after a masked refused write", err));

      // Enabled event, at most two clocks after the refused access
      env.reg_write("IRQ_ENABLE", pdc_sw_err_refused_write());
      irq_delay(1, 4, clocks);
      if (clocks > 4) tb_error("irq_o low with REFUSED_WRITE set and enabled");
      env.reg_write("ERR_STATUS", pdc_sw_err_refused_write());
      irq_delay(0, 2, clocks);
      if (clocks > 2) tb_error("irq_o high two clocks after REFUSED_WRITE was cleared");
      env.reg_write("MAP_MODE", 3, 1);
      irq_delay(1, 2, clocks);
      $display("spec_registers: irq_o %0d clocks after the refused access", clocks);
      if (clocks > 2) tb_error("irq_o not high two clocks after a refused write");

      // FIXED_BURST alone drives irq_o
      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.reg_write("IRQ_ENABLE", pdc_sw_err_fixed_burst());
      fixed       = line_txn(1, 0, 64'h2_0000);
      fixed.burst = BurstFixed;
      fixed.len   = 3;
      fill_data(fixed, 0);
      env.issue_wait(fixed);
      irq_delay(1, 50, clocks);
      if (clocks > 50) tb_error("irq_o low 50 clocks after the B of a FIXED write");
      env.reg_read("ERR_STATUS", err);
      if (err !== pdc_sw_err_fixed_burst())
        tb_error($sformatf("ERR_STATUS 0x%08h after a FIXED write, expected FIXED_BURST", err));

      // Set bits with other enables only
      env.reg_write("MAP_MODE", 3, 1);
      env.reg_write("IRQ_ENABLE", pdc_sw_err_unexpected_read());
      irq_delay(0, 2, clocks);
      if (clocks > 2) tb_error("irq_o high with only UNEXPECTED_READ enabled and clear");
      env.reg_write("IRQ_ENABLE", 0);
      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
    endtask

    task check_mrs_go();
      bit              [31:0] data;
      bit              [31:0] status;
      longint unsigned        clear_cycle = 0;
      longint unsigned        last_mrs = 0;
      int unsigned            first = dfi_log.size();
      int unsigned            tmod = env.programmed["T_MOD"];
      int unsigned            writes;
      bit                     reached;
      longint unsigned        deadline = cycle + PollLimit;

      env.reg_write("MRS_CMD", pdc_sw_mrs_go() | 3);
      env.reg_read("MRS_CMD", data);
      if (data !== (pdc_sw_mrs_go() | 3))
        tb_error($sformatf("MRS_CMD reads 0x%08h right after GO of MR3", data));
      poll_register("MRS_CMD", pdc_sw_mrs_go(), 0, deadline, $sformatf(
                    "MRS_CMD.GO still set %0d clocks after the write", PollLimit), data, reached);
      if (!reached) return;
      clear_cycle = cycle - 1;
      env.reg_read("STATUS", status);
      if (status & pdc_sw_status_mrs_busy()) tb_error("STATUS.MRS_BUSY set after GO cleared");

      writes = 0;
      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd != DfiMrs || dfi_log[i].cycle > clear_cycle) continue;
        writes++;
        last_mrs = mclk(dfi_log[i]);
      end
      $display(
          "spec_registers: MRS_CMD.GO read clear at memory clock %0d, last MRS at %0d, tMOD %0d",
          2 * clear_cycle, last_mrs, tmod);
      if (writes != build.ranks)
        tb_error($sformatf("%0d MRS before GO read clear, expected %0d", writes, build.ranks));
      else if (2 * clear_cycle + 1 < last_mrs + tmod)
        tb_error($sformatf(
                 "MRS_CMD.GO clear at memory clock %0d, tMOD after the last MRS is %0d",
                 2 * clear_cycle,
                 last_mrs + tmod
                 ));
    endtask

    virtual task run();
      int unsigned        age = pdc_sw_offset("RD_AGE_LIMIT");
      int unsigned        unmapped                            [3] = '{12'h024, 12'h0FC, 12'hFFC};
      int unsigned        first;
      bit          [31:0] data;
      bit          [31:0] status;
      bit                 slverr;

      start_up(1, 1);

      // Refused reads return zero
      foreach (unmapped[i]) begin
        env.apb.read(unmapped[i], data, slverr);
        if (!slverr || data !== 0)
          tb_error($sformatf(
                   "read of unmapped 0x%03h: 0x%08h, PSLVERR %0d", unmapped[i], data, slverr));
      end

      // Address bits 1:0 are ignored
      env.apb.write(age + 2, 32'h155, slverr);
      if (slverr) tb_error("PSLVERR writing RD_AGE_LIMIT at byte 2 of its word");
      env.apb.read(age + 3, data, slverr);
      if (slverr || data !== 32'h155)
        tb_error($sformatf("RD_AGE_LIMIT through byte 3 of its word reads 0x%08h", data));
      env.reg_read("RD_AGE_LIMIT", data);
      if (data !== 32'h155) tb_error($sformatf("RD_AGE_LIMIT reads 0x%08h, written 0x155", data));
      env.reg_write("RD_AGE_LIMIT", reset_value("RD_AGE_LIMIT"));

      check_irq_masks();

      // MRS_CMD without the strobe of byte 1 sets INDEX only
      first = dfi_log.size();
      env.apb.write(pdc_sw_offset("MRS_CMD"), pdc_sw_mrs_go() | 5, slverr, 4'b0001);
      if (slverr) tb_error("PSLVERR writing MRS_CMD with byte 0 only");
      env.reg_read("MRS_CMD", data);
      if (data !== 5)
        tb_error($sformatf("MRS_CMD reads 0x%08h after a byte-0 write of GO|5", data));
      env.reg_read("STATUS", status);
      if (status & pdc_sw_status_mrs_busy()) tb_error("STATUS.MRS_BUSY set by a byte-0 MRS_CMD");

      // An image write alone sends nothing to the DRAM
      env.reg_write("MR4", 32'h0010);
      wait_clocks(300);
      if (commands_since(first, DfiMrs) != 0)
        tb_error($sformatf("%0d MRS without MRS_CMD.GO", commands_since(first, DfiMrs)));
      env.reg_write("MR4", reset_value("MR4"));

      check_mrs_go();

      env.issue_wait(line_txn(1, 0, 64'h4_0000));
      env.issue_wait(line_txn(0, 0, 64'h4_0000));
      env.drain();
    endtask
  endclass

  // ===========================================================================
  // Reset in mid-traffic with an APB transfer across its end
  // ===========================================================================

  // The transfer across the end of the reset is a read (returns zero and
  // leaves every register at reset) or a write (changes nothing)
  class test_spec_reset extends pdc_tb_spec_test;
    bit                     write;
    bit                     done;
    longint unsigned        done_cycle;
    bit              [31:0] rdata;
    bit                     slverr;

    function new(pdc_tb_env env, bit write);
      super.new(env);
      this.write = write;
    endfunction

    // A transfer whose setup phase falls inside the reset
    task reset_with_transfer(int unsigned offset, bit [31:0] value);
      done = 0;
      fork
        begin
          wait (env.sys.rst_n === 1'b0);
          env.apb.transfer(write, offset, value, 4'hF, rdata, slverr);
          done       = 1;
          done_cycle = cycle;
        end
      join_none
      env.reset(8);
      while (!done) @(negedge env.sys.clk);
    endtask

    virtual task run();
      bit        [31:0] data;
      pdc_tb_txn        fixed;

      env.overrides["T_REFI"]        = 4000;
      env.overrides["REF_PULLIN"]    = 2;
      env.overrides["MAP_MODE"]      = 0;
      env.overrides["ZQCS_INTERVAL"] = 7;
      start_up(1, 1);

      // Non-reset values in every group
      env.reg_write("RD_AGE_LIMIT", 100);
      env.reg_write("WR_AGE_LIMIT", 200);
      env.reg_write("RT_MAX_LINES", 3);
      env.reg_write("RT_RESERVE", 2);
      env.reg_write("IRQ_ENABLE", 7);
      env.reg_write("MR1", 32'h0101);
      env.reg_write("MAP_MODE", 3, 1);
      fixed       = line_txn(0, 0, 64'h1_0000);
      fixed.burst = BurstFixed;
      env.issue_wait(fixed);

      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      set_backpressure(5, 5);
      start_traffic((1 << build.ports) - 1, 8);
      wait_clocks(1500);
      traffic_on = 0;
      tb_info($sformatf("reset with %0d transactions pending", env.pending()));
      if (env.pending() == 0) tb_error("no transaction in flight at the reset");

      if (write) begin
        reset_with_transfer(pdc_sw_offset("RD_AGE_LIMIT"), 32'h777);
        $display("spec_reset_write: write across the reset ended at %0d with PSLVERR %0d",
                 done_cycle, slverr);
        if (!slverr) tb_error("write with its setup phase in reset ended without PSLVERR");
        env.reg_read("RD_AGE_LIMIT", data);
        if (data !== reset_value("RD_AGE_LIMIT"))
          tb_error($sformatf("RD_AGE_LIMIT reads %0d after a write with its setup in reset", data));
        env.reg_read("ERR_STATUS", data);
        if (data !== 0)
          tb_error($sformatf(
                   "ERR_STATUS 0x%08h after a write with its setup phase in reset (ended at %0d)",
                   data,
                   done_cycle
                   ));
      end else begin
        reset_with_transfer(pdc_sw_offset("ID"), 0);
        $display("spec_reset: read across the reset ended at %0d with 0x%08h, PSLVERR %0d",
                 done_cycle, rdata, slverr);
        if (!slverr || rdata !== 0)
          tb_error($sformatf(
                   "read with its setup phase in reset: 0x%08h, PSLVERR %0d", rdata, slverr));
        expect_reset_values("after a reset in traffic");

        // A write in the first clock after reset is taken
        env.reset(4);
        env.apb.write(pdc_sw_offset("RD_AGE_LIMIT"), 300, slverr);
        if (slverr) tb_error("PSLVERR on a write in the first clock after reset");
        env.reg_read("RD_AGE_LIMIT", data);
        if (data !== 300) tb_error($sformatf("RD_AGE_LIMIT reads %0d, written 300", data));
      end

      // Traffic again on the reset values
      env.overrides.delete();
      start_up(1, 1);
      env.reg_read("MODE", data);
      if (data !== 1) tb_error($sformatf("MODE 0x%08h after init", data));
      traffic = new_traffic();
      random_traffic(traffic, 200, (1 << build.ports) - 1);
    endtask
  endclass

  // ===========================================================================
  // Read statistics clear
  // ===========================================================================

  class test_spec_stats extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task read_stats(int unsigned port, output bit [31:0] values[3]);
      bit slverr;
      for (int i = 0; i < 3; i++) begin
        env.apb.read(32'h200 + 32'h10 * port + 4 * i, values[i], slverr);
        if (slverr) tb_error($sformatf("PSLVERR reading statistics %0d of port %0d", i, port));
      end
    endtask

    virtual task run();
      bit          [31:0] kept                   [MaxPorts] [3];
      bit          [31:0] after                  [       3];
      bit          [31:0] data;
      int unsigned        last = build.ports - 1;

      start_up(1, 1);
      traffic           = new_traffic();
      traffic.write_pct = 30;
      random_traffic(traffic, 300, (1 << build.ports) - 1);
      for (int p = 0; p < MaxPorts; p++) read_stats(p, kept[p]);

      // One port cleared, the others kept
      env.reg_write("STATS_CLEAR", 1 << last);
      env.reg_read("STATS_CLEAR", data);
      if (data !== 0) tb_error($sformatf("STATS_CLEAR reads 0x%08h", data));
      for (int p = 0; p < MaxPorts; p++) begin
        read_stats(p, after);
        for (int i = 0; i < 3; i++) begin
          bit [31:0] expected = (p == last || p >= build.ports) ? 0 : kept[p][i];
          if (after[i] !== expected)
            tb_error($sformatf(
                     "port %0d statistics %0d reads %0d after clearing port %0d, expected %0d",
                     p,
                     i,
                     after[i],
                     last,
                     expected
                     ));
        end
      end
      if (kept[last][0] == 0) tb_error($sformatf("no read counted on port %0d", last));

      // Counting restarts from zero on a cleared port
      env.reg_write("STATS_CLEAR", (1 << build.ports) - 1);
      for (int p = 0; p < build.ports; p++) env.scoreboard.clear_stats(p);
      env.issue_wait(line_txn(0, last, 64'h5_0040));
      env.drain();
      read_stats(last, after);
      $display("spec_stats: port %0d after clear and one read: count %0d sum %0d max %0d", last,
               after[0], after[1], after[2]);
      if (after[0] !== 1 || after[1] !== env.scoreboard.stats[last].latency_sum ||
          after[2] !== env.scoreboard.stats[last].latency_max)
        tb_error($sformatf(
                 "port %0d after clear and one read: %0d %0d %0d, measured 1 %0d %0d",
                 last,
                 after[0],
                 after[1],
                 after[2],
                 env.scoreboard.stats[last].latency_sum,
                 env.scoreboard.stats[last].latency_max
                 ));
    endtask
  endclass

  // ===========================================================================
  // Refresh with REFRESH_EN clear, ZQCS_EN clear and ZQCS_INTERVAL 0
  // ===========================================================================

  class test_spec_refresh extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function void rank_refreshes(int unsigned rank, ref longint unsigned times[$]);
      times.delete();
      foreach (dfi_log[i])
      if (dfi_log[i].cmd == DfiRef && dfi_log[i].rank == rank) times.push_back(dfi_log[i].cycle);
    endfunction

    virtual task run();
      longint          debt;
      longint          ahead;
      int unsigned     refreshes;
      longint unsigned times     [2][$];

      // No pull-in and a refresh forced at eight owed, whatever REF_POSTPONE
      env.overrides["T_REFI"]       = 1000;
      env.overrides["REF_PULLIN"]   = 8;
      env.overrides["REF_POSTPONE"] = 4;
      start_up(0, 0);
      wait_clocks(14 * refresh_period / 2);
      for (int r = 0; r < build.ranks; r++) begin
        refresh_extremes(r, cycle, debt, ahead, refreshes);
        rank_refreshes(r, times[r]);
        $display("spec_refresh: REFRESH_EN clear, rank %0d %0d REF, most owed %0d, most ahead %0d",
                 r, refreshes, debt, ahead);
        if (ahead > 0) tb_error($sformatf("rank %0d pulled in with REFRESH_EN clear", r));
        if (debt > 8) tb_error($sformatf("rank %0d owed %0d refreshes", r, debt));
        if (debt < 7)
          tb_error($sformatf(
                   "rank %0d refreshed at %0d owed with REFRESH_EN clear, expected eight", r, debt
                   ));
        if (refreshes < 4) tb_error($sformatf("rank %0d only %0d REF in 14 tREFI", r, refreshes));
      end
      if (count_commands(DfiZqcs) != 0)
        tb_error($sformatf("%0d ZQCS with ZQCS_EN clear", count_commands(DfiZqcs)));

      // Ranks owe alike, so rank 0 goes first every time
      if (build.ranks > 1) begin
        for (int i = 0; i < times[0].size() && i < times[1].size(); i++) begin
          if (times[1][i] <= times[0][i])
            tb_error($sformatf(
                     "REF %0d of rank 1 at %0d, of rank 0 at %0d", i, times[1][i], times[0][i]));
        end
      end

      // An interval of 0 counts as 1
      env.overrides.delete();
      env.overrides["T_REFI"]        = 1000;
      env.overrides["REF_PULLIN"]    = 0;
      env.overrides["ZQCS_INTERVAL"] = 0;
      start_up(1, 1);
      wait_clocks(6 * refresh_period / 2);
      for (int r = 0; r < build.ranks; r++) begin
        dfi_cmd_e    previous = DfiIllegal;
        int unsigned zqcs = 0;
        int unsigned refs = 0;
        foreach (dfi_log[i]) begin
          if (dfi_log[i].rank != r) continue;
          if (dfi_log[i].cmd == DfiRef) refs++;
          if (dfi_log[i].cmd == DfiZqcs) begin
            zqcs++;
            if (previous != DfiRef)
              tb_error($sformatf(
                       "ZQCS at %0d on rank %0d not right after a REF", dfi_log[i].cycle, r));
          end
          previous = dfi_log[i].cmd;
        end
        $display("spec_refresh: ZQCS_INTERVAL 0, rank %0d %0d REF and %0d ZQCS", r, refs, zqcs);
        if (refs < 4 || zqcs + 1 < refs || zqcs > refs)
          tb_error($sformatf("rank %0d %0d ZQCS for %0d REF at interval 0", r, zqcs, refs));
      end
    endtask
  endclass

  // ===========================================================================
  // Real-time lines in flight
  // ===========================================================================

  // Lines of the real-time port between the first READ and the last beat on
  // R. The READ count gives a lower bound on lines queued, so the measure can
  // only read low.
  class test_spec_rt_lines extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task measure(output int unsigned most);
      int unsigned reads_base = dfi_counts[DfiRd];
      int unsigned done_base = env.scoreboard.stats[0].count;
      int unsigned sent = 0;

      most                 = 0;
      env.axi[0].max_reads = 16;
      while (sent < 64 || env.pending() > 0) begin
        int unsigned entered;
        int unsigned finished;
        if (sent < 64 && env.axi[0].pending() < 16) begin
          longint unsigned addr = ({$urandom, $urandom} & capacity_mask()) & ~64'(LineBytes - 1);
          env.axi[0].send(line_txn(0, 0, addr, $urandom_range(0, 3)));
          sent++;
        end
        @(negedge env.sys.clk);
        #2ps;
        entered  = (dfi_counts[DfiRd] - reads_base + bursts_per_line() - 1) / bursts_per_line();
        finished = env.scoreboard.stats[0].count - done_base;
        if (entered > finished && entered - finished > most) most = entered - finished;
      end
    endtask

    virtual task run();
      int unsigned     most;
      longint unsigned started;
      int unsigned     best_effort_lines;

      env.overrides["RT_MAX_LINES"] = 2;
      start_up(1, 1);
      set_backpressure(0, 0);
      for (int unsigned lines = 2; lines <= 3; lines++) begin
        env.reg_write("RT_MAX_LINES", lines);
        measure(most);
        $display("spec_rt_lines: RT_MAX_LINES %0d, at least %0d lines in flight", lines, most);
        if (most > lines)
          tb_error($sformatf("%0d real-time lines in flight, RT_MAX_LINES %0d", most, lines));
        if (most < lines && build.queue_depth / bursts_per_line() > lines)
          tb_error($sformatf("stream never reached RT_MAX_LINES %0d (%0d lines)", lines, most));
      end

      // WRAP reads back into their first line hold two lines, which the
      // smallest limit must still serve
      env.reg_write("RT_MAX_LINES", 2);
      for (int i = 0; i < 8; i++) begin
        pdc_tb_txn txn = line_txn(0, 0, 64'h7_0000 + 64'h1000 * i + LineBytes / 2, i % 4);
        txn.len   = 2 * LineBytes / build.bus_bytes - 1;
        txn.burst = BurstWrap;
        env.axi[0].send(txn);
      end
      started = cycle;
      while (env.pending() > 0 && cycle - started < 4000) @(negedge env.sys.clk);
      $display("spec_rt_lines: 8 WRAP reads of two lines at RT_MAX_LINES 2 in %0d clocks",
               cycle - started);
      if (env.pending() > 0)
        tb_error(
            $sformatf(
            "%0d WRAP reads open 4000 clocks after they were sent at RT_MAX_LINES 2", env.pending()
            ));
      env.drain();

      // A real-time port the build does not have makes no port real-time.
      // The reserve then applies to port 0, so the check needs room in the
      // queue for more than two of its lines.
      best_effort_lines = (build.queue_depth - reset_value("RT_RESERVE")) / bursts_per_line();
      if (build.ports < MaxPorts) begin
        env.reg_write("RT_PORT", pdc_sw_rt_port_en() | (MaxPorts - 1));
        measure(most);
        $display("spec_rt_lines: RT_PORT %0d of %0d ports, at least %0d lines in flight on port 0",
                 MaxPorts - 1, build.ports, most);
        if (most <= 2 && best_effort_lines > 2)
          tb_error(
              $sformatf(
              "port 0 held to %0d lines with RT_PORT naming absent port %0d", most, MaxPorts - 1));
      end

      // For comparison only, the same port without the real-time class
      env.reg_write("RT_PORT", 0);
      measure(most);
      $display("spec_rt_lines: class off, at least %0d lines in flight", most);
    endtask
  endclass

  // ===========================================================================
  // DRAM accesses per line
  // ===========================================================================

  // A WRAP burst that returns to its first line reads it once and writes it
  // once, and an INCR burst makes one request per distinct line
  class test_spec_lines extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function pdc_tb_txn burst_txn(bit write, longint unsigned addr, int unsigned size,
                                  int unsigned len, int unsigned burst);
      pdc_tb_txn txn = new();
      txn.write = write;
      txn.port  = 0;
      txn.addr  = addr;
      txn.size  = size;
      txn.len   = len;
      txn.burst = burst;
      if (write) fill_data(txn, 0);
      return txn;
    endfunction

    task count(pdc_tb_txn txn, dfi_cmd_e cmd, int unsigned low, int unsigned high, string label);
      int unsigned     base = dfi_counts[cmd];
      longint unsigned started;
      int unsigned     seen;

      env.issue_wait(txn);
      started = cycle;
      while (dfi_counts[cmd] - base < low && cycle - started < 4000) @(negedge env.sys.clk);
      wait_clocks(200);
      seen = dfi_counts[cmd] - base;
      $display("spec_lines: %s, %0d %s (expected %0d to %0d)", label, seen, cmd.name(), low, high);
      if (seen < low || seen > high)
        tb_error($sformatf("%s: %0d %s, expected %0d to %0d", label, seen, cmd.name(), low, high));
    endtask

    virtual task run();
      int unsigned     size = $clog2(build.bus_bytes);
      int unsigned     line_beats = beats_per_line();
      int unsigned     bursts = bursts_per_line();
      longint unsigned start = LineBytes / 2;

      env.overrides["WR_AGE_LIMIT"] = 16;
      start_up(1, 1);
      set_backpressure(0, 0);

      count(burst_txn(0, 64'h3_0000 + start, size, 2 * line_beats - 1, BurstWrap), DfiRd,
            2 * bursts, 2 * bursts, "WRAP read of two lines back into the first");
      count(burst_txn(1, 64'h3_1000 + start, size, 2 * line_beats - 1, BurstWrap), DfiWr,
            2 * bursts, 2 * bursts, "WRAP write of two lines back into the first");
      count(burst_txn(0, 64'h3_1000 + start, size, 2 * line_beats - 1, BurstWrap), DfiRd,
            2 * bursts, 2 * bursts, "WRAP read of the written lines");
      count(burst_txn(0, 64'h3_2000, size, 4 * line_beats - 1, BurstIncr), DfiRd, 4 * bursts,
            4 * bursts, "INCR read of four lines");
      count(burst_txn(0, 64'h3_3000 + LineBytes - 4, 2, 1, BurstIncr), DfiRd, 2, 2 * bursts,
            "narrow INCR read across a line boundary");
      count(burst_txn(0, 64'h3_4000 + 8, 0, 15, BurstIncr), DfiRd, 1, bursts,
            "byte INCR read inside one line");
      env.drain();
    endtask
  endclass

  // ===========================================================================
  // Command phases
  // ===========================================================================

  // Maintenance commands take the phase opposite the READ. With both CAS
  // phases equal, ACT and PRE must take the other phase as well.
  class test_spec_phases extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task exercise();
      bit [31:0] ctrl = pdc_sw_ctrl_start(1, 1);

      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      set_backpressure(5, 5);
      start_traffic((1 << build.ports) - 1, 8);
      wait_clocks(1500);
      mode_register_write(3, reset_value("MR3"));
      wait_clocks(1500);
      stop_traffic();
      env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
      wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
      env.reg_write("CTRL", ctrl);
      wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
      env.issue_wait(line_txn(0, 0, 64'h40));
      env.drain();
    endtask

    function void check(string label, longint unsigned init_end);
      int unsigned maintenance = 1 - dfi_read_phase;
      int unsigned counts[dfi_cmd_e];
      int unsigned wrong = 0;
      string text = "";
      dfi_cmd_e needed[$] = '{DfiMrs, DfiZqcl, DfiRef, DfiPrea, DfiSre, DfiSrx};

      foreach (dfi_log[i]) begin
        dfi_record_t record = dfi_log[i];
        bit          row = record.cmd inside {DfiAct, DfiPre};
        int          expected = -1;

        if (record.cmd == DfiSrx && record.cycle <= init_end) continue;
        if (record.cmd inside {DfiPrea, DfiRef, DfiZqcs, DfiZqcl, DfiMrs, DfiSre, DfiSrx})
          expected = maintenance;
        else if (row && dfi_read_phase == dfi_write_phase) expected = maintenance;
        if (expected < 0) continue;
        counts[record.cmd] = counts.exists(record.cmd) ? counts[record.cmd] + 1 : 1;
        if (record.phase != expected) begin
          if (wrong < 5)
            tb_error($sformatf(
                     "%s: %s at %0d on phase %0d, READ phase %0d, WRITE phase %0d",
                     label,
                     record.cmd.name(),
                     record.cycle,
                     record.phase,
                     dfi_read_phase,
                     dfi_write_phase
                     ));
          wrong++;
        end
      end
      foreach (counts[cmd]) text = {text, $sformatf(" %s %0d", cmd.name(), counts[cmd])};
      $display("spec_phases: %s, READ phase %0d, WRITE phase %0d, checked%s, %0d wrong", label,
               dfi_read_phase, dfi_write_phase, text, wrong);
      foreach (needed[i])
      if (!counts.exists(needed[i]))
        tb_error($sformatf("%s: no %s to check", label, needed[i].name()));
    endfunction

    // Init and traffic with the commands logged from CTRL.START
    task bring_up_logged(output longint unsigned init_end);
      env.reset();
      env.program_registers(1);
      refresh_period = env.programmed["T_REFI"];
      dfi_log.delete();
      dfi_log_enable = 1;
      env.start_init();
      env.wait_init();
      init_end = cycle;
    endtask

    virtual task run();
      int unsigned cl_codes[16] = '{9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 23, 17, 19, 21};
      int unsigned mr0 = reset_value("MR0");
      longint unsigned init_end;

      env.overrides["T_REFI"]        = 1000;
      env.overrides["ZQCS_INTERVAL"] = 1;
      bring_up_logged(init_end);
      exercise();
      check("reset latencies", init_end);

      // CL 16 moves the READ to phase 0 and leaves the WRITE on phase 1
      foreach (cl_codes[i]) begin
        if (cl_codes[i] == 16) mr0 = (mr0 & ~32'h74) | ((i >> 1) << 4) | ((i & 1) << 2);
      end
      env.overrides["T_CL"]          = 16;
      env.overrides["DFI_RDDATA_EN"] = 14;
      env.overrides["MR0"]           = mr0;
      bring_up_logged(init_end);
      exercise();
      check("CL 16", init_end);
    endtask
  endclass

  // ===========================================================================
  // ODT with a non-reset map
  // ===========================================================================

  // The DFI checker compares every ODT clock with the programmed map
  class test_spec_odt extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // Half the requests go to the second rank, where there is one
    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn = traffic.make($urandom_range(99) < write_pct);
      if (build.ranks > 1 && $urandom_range(1)) txn.addr ^= 64'd1 << (build.capacity_bits - 1);
      return txn;
    endfunction

    virtual task run();
      int unsigned maps[3] = '{8'hB6, 8'h5F, 8'h00};

      foreach (maps[i]) begin
        env.overrides["ODT_MAP"] = maps[i];
        start_up(1, 1);
        traffic          = new_traffic();
        traffic.wrap_pct = 0;
        set_backpressure(5, 5);
        start_traffic((1 << build.ports) - 1, 8);
        wait_clocks(2000);
        stop_traffic();
        $display("spec_odt: ODT_MAP 0x%02h, %0d READ and %0d WRITE checked", maps[i],
                 count_commands(DfiRd), count_commands(DfiWr));
        if (count_commands(DfiRd) == 0 || count_commands(DfiWr) == 0)
          tb_error($sformatf("ODT_MAP 0x%02h: no READ or no WRITE to check", maps[i]));
      end
    endtask
  endclass

  // ===========================================================================
  // Registers and mode-register writes around self-refresh
  // ===========================================================================

  class test_spec_self_refresh extends pdc_tb_spec_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      bit              [31:0] ctrl = pdc_sw_ctrl_start(1, 1);
      bit              [31:0] data;
      bit              [31:0] err;
      int unsigned            first;
      longint unsigned        sre_cycle = 0;
      longint unsigned        srx_cycle = 0;
      longint unsigned        mrs_cycle = 0;
      bit                     reached;

      start_up(1, 1);
      for (int i = 0; i < 8; i++)
        env.axi[port_of(i)].send(line_txn(1, port_of(i), 64'h6_0000 + 64 * i));
      env.drain();

      first = dfi_log.size();
      env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
      wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);

      // Static registers open, and a mode-register write held to the exit
      env.reg_write("REF_PULLIN", 3);
      env.reg_read("REF_PULLIN", data);
      if (data !== 3) tb_error($sformatf("REF_PULLIN reads %0d in self-refresh, written 3", data));
      env.reg_write("MRS_CMD", pdc_sw_mrs_go() | 6);
      wait_clocks(500);
      env.reg_read("MRS_CMD", data);
      if (!(data & pdc_sw_mrs_go())) tb_error("MRS_CMD.GO clear while the DRAM is in self-refresh");
      if (commands_since(first, DfiMrs) != 0) tb_error("MRS sent while in self-refresh");

      // Clearing SR_REQ closes the static registers at once
      env.reg_write("CTRL", ctrl);
      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.reg_write("REF_PULLIN", 5, 1);
      env.reg_read("REF_PULLIN", data);
      env.reg_read("ERR_STATUS", err);
      if (data !== 3) tb_error($sformatf("REF_PULLIN changed to %0d during the exit", data));
      if (!(err & pdc_sw_err_refused_write()))
        tb_error("static write during the exit did not set REFUSED_WRITE");
      wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
      poll_register("MRS_CMD", pdc_sw_mrs_go(), 0, cycle + PollLimit, $sformatf(
                    "MRS_CMD.GO still set %0d clocks after the exit", PollLimit), data, reached);

      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd == DfiSre && sre_cycle == 0) sre_cycle = dfi_log[i].cycle;
        if (dfi_log[i].cmd == DfiSrx && srx_cycle == 0) srx_cycle = dfi_log[i].cycle;
        if (dfi_log[i].cmd == DfiMrs && mrs_cycle == 0) mrs_cycle = dfi_log[i].cycle;
      end
      $display("spec_self_refresh: SRE at %0d, SRX at %0d, MRS at %0d", sre_cycle, srx_cycle,
               mrs_cycle);
      if (sre_cycle == 0 || srx_cycle <= sre_cycle) tb_error("no SRE and SRX pair on the DFI");
      if (mrs_cycle <= srx_cycle) tb_error("MRS requested in self-refresh not sent after SRX");
      if (commands_since(first, DfiMrs) != build.ranks)
        tb_error($sformatf("%0d MRS, expected %0d", commands_since(first, DfiMrs), build.ranks));

      for (int i = 0; i < 8; i++)
        env.axi[port_of(i)].send(line_txn(0, port_of(i), 64'h6_0000 + 64 * i));
      env.drain();
    endtask
  endclass

  // ===========================================================================
  // Read-modify-write racing the real-time port
  // ===========================================================================

  // DM off from init, so every partial line of port 1 is merged while port 0
  // reads the same six lines as the real-time port. Three lines share one
  // bank at different rows, so merges and real-time reads meet on row
  // conflicts as well as on line hazards.
  class test_rmw_rt_race extends pdc_tb_spec_test;
    localparam int unsigned TrafficClocks = 100000;
    localparam int unsigned CommandLimit = 4000;
    localparam int unsigned WaitLimit = 20000;
    localparam int unsigned SharedBankGroup = 1;
    localparam int unsigned SharedBank = 2;

    longint unsigned lines           [$];
    int unsigned     rows            [3];
    bit              drained;
    longint unsigned longest_wait;
    longint unsigned longest_silence;
    int unsigned     partial_writes;
    int unsigned     port1_reads;
    int unsigned     port0_reads;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // Six lines, the first three in one bank of rank 0
    function void pick_lines();
      rows = '{16'h7F56, 16'h8C13, 0};
      do rows[2] = $urandom_range(0, 16'hFFFF); while (rows[2] inside {rows[0], rows[1]});
      lines.delete();
      foreach (rows[i])
      lines.push_back(compose(0, SharedBankGroup, SharedBank, rows[i], $urandom_range(0, 127)));
      while (lines.size() < 6) begin
        longint unsigned addr = ({$urandom, $urandom} & capacity_mask()) & ~64'(LineBytes - 1);
        if (!(addr inside {lines})) lines.push_back(addr);
      end

      foreach (lines[i]) begin
        dram_location_t location = map_address(lines[i]);
        tb_info($sformatf(
                "line %0d at 0x%09h: rank %0d bank group %0d bank %0d row 0x%04h column %0d",
                i,
                lines[i],
                location.rank,
                location.bank_group,
                location.bank,
                location.row,
                location.column
                ));
        if (i < 3 && (location.rank != 0 || location.bank_group != SharedBankGroup ||
                      location.bank != SharedBank || location.row != rows[i]))
          tb_error($sformatf(
                   "line 0x%09h is not in the shared bank at row 0x%04h", lines[i], rows[i]));
      end
    endfunction

    function longint unsigned any_line();
      return lines[$urandom_range(0, lines.size()-1)];
    endfunction

    // INCR of one to four beats inside one line, narrow or with sparse strobes
    function pdc_tb_txn partial_write();
      pdc_tb_txn   txn = new();
      int unsigned full_size = $clog2(build.bus_bytes);
      bit          narrow = $urandom_range(1);
      int unsigned slots;

      txn.write = 1;
      txn.port  = 1;
      txn.id    = $urandom_range(0, 3);
      txn.burst = BurstIncr;
      txn.size  = narrow ? $urandom_range(0, full_size - 1) : full_size;
      slots     = LineBytes >> txn.size;
      txn.len   = $urandom_range(0, ((slots < 4) ? slots : 4) - 1);
      txn.addr  = any_line() + (longint'($urandom_range(0, slots - txn.len - 1)) << txn.size);
      fill_data(txn, !narrow || $urandom_range(1));
      return txn;
    endfunction

    function int unsigned data_commands();
      return dfi_counts[DfiAct] + dfi_counts[DfiPre] + dfi_counts[DfiRd] + dfi_counts[DfiWr];
    endfunction

    // Fails once requests are open and either no ACT, PRE, READ or WRITE has
    // been sent for CommandLimit clocks, or one request has waited WaitLimit
    // clocks. Maintenance alone does not count as progress. Port 1 read lines
    // enter the queue only with RT_RESERVE entries free after them, so at DQ
    // 16 and depth 8 they wait for an empty queue, and passing runs showed
    // waits near 8,000 clocks. WaitLimit is set well above that.
    task watch_progress();
      int unsigned     commands = data_commands();
      longint unsigned last_command = cycle;

      while (!drained) begin
        pdc_tb_txn oldest = null;

        @(negedge env.sys.clk);
        if (data_commands() != commands) begin
          commands     = data_commands();
          last_command = cycle;
        end
        for (int p = 0; p < 2; p++) begin
          pdc_tb_axi_master master = env.axi[p];
          if (master.writes_accepted.size() > 0 &&
              (oldest == null || master.writes_accepted[0].addr_cycle < oldest.addr_cycle))
            oldest = master.writes_accepted[0];
          foreach (master.reads_accepted[id]) begin
            if (master.reads_accepted[id].size() > 0 &&
                (oldest == null || master.reads_accepted[id][0].addr_cycle < oldest.addr_cycle))
              oldest = master.reads_accepted[id][0];
          end
        end
        if (oldest == null) begin
          last_command = cycle;
          continue;
        end
        if (cycle - oldest.addr_cycle > longest_wait) longest_wait = cycle - oldest.addr_cycle;
        if (cycle - last_command > longest_silence) longest_silence = cycle - last_command;
        if (cycle - last_command > CommandLimit || longest_wait > WaitLimit) begin
          report_stall(oldest, last_command);
          return;
        end
      end
    endtask

    task report_stall(pdc_tb_txn oldest, longint unsigned last_command);
      bit [31:0] status;

      env.report_ports();
      env.reg_read("STATUS", status);
      env.fail($sformatf(
               "no progress: last ACT, PRE, READ or WRITE at %0d, oldest request %s waiting since %0d, init done at %0d, STATUS 0x%08h",
               last_command,
               oldest.describe(),
               oldest.addr_cycle,
               init_late,
               status
               ));
    endtask

    function int unsigned shared_bank_rows();
      bit seen[int unsigned];
      foreach (dfi_log[i]) begin
        if (dfi_log[i].cmd == DfiAct && dfi_log[i].rank == 0 &&
            dfi_log[i].bank_group == SharedBankGroup && dfi_log[i].bank == SharedBank)
          seen[dfi_log[i].address&16'hFFFF] = 1;
      end
      return seen.size();
    endfunction

    virtual task run();
      int unsigned reads_before;
      int unsigned writes_before;

      if (build.ports < 2) begin
        tb_error("rmw_rt_race needs two ports");
        return;
      end
      env.overrides["MR5"] = 0;
      start_up(1, 1);
      expect_mode(0);
      pick_lines();
      set_backpressure(0, 0);
      env.axi[0].max_reads  = 4;
      env.axi[1].max_writes = 24;
      reads_before          = dfi_counts[DfiRd];
      writes_before         = dfi_counts[DfiWr];

      fork
        watch_progress();
      join_none

      // Port 0 starts a line in 10 % of clocks below four in flight, port 1
      // sends in half of the clocks
      repeat (TrafficClocks) begin
        if (env.axi[0].pending() < 4 && $urandom_range(99) < 10) begin
          env.axi[0].send(line_txn(0, 0, any_line(), $urandom_range(0, 3)));
          port0_reads++;
        end
        if (env.axi[1].pending() < 32 && $urandom_range(1)) begin
          if ($urandom_range(1)) begin
            env.axi[1].send(partial_write());
            partial_writes++;
          end else begin
            env.axi[1].send(line_txn(0, 1, any_line(), $urandom_range(0, 3)));
            port1_reads++;
          end
        end
        @(negedge env.sys.clk);
      end
      env.drain();
      drained = 1;

      $display(
          "rmw_rt_race: %0d partial writes and %0d line reads on port 1, %0d line reads on port 0, %0d READ and %0d WRITE, %0d rows opened in the shared bank, longest wait %0d clocks, longest silence %0d clocks",
          partial_writes, port1_reads, port0_reads, dfi_counts[DfiRd] - reads_before,
          dfi_counts[DfiWr] - writes_before, shared_bank_rows(), longest_wait, longest_silence);
      if (partial_writes < 40 || port0_reads < 500)
        tb_error("too few partial writes or real-time reads to race");
      if (shared_bank_rows() < 3) tb_error("the three rows of the shared bank were not all opened");
    endtask
  endclass

  // ===========================================================================
  // Factory
  // ===========================================================================

  function automatic pdc_tb_test create_spec_test(string name, pdc_tb_env env);
    case (name)
      "spec_registers": begin
        test_spec_registers test = new(env);
        return test;
      end
      "spec_reset": begin
        test_spec_reset test = new(env, 0);
        return test;
      end
      "spec_reset_write": begin
        test_spec_reset test = new(env, 1);
        return test;
      end
      "spec_stats": begin
        test_spec_stats test = new(env);
        return test;
      end
      "spec_refresh": begin
        test_spec_refresh test = new(env);
        return test;
      end
      "spec_rt_lines": begin
        test_spec_rt_lines test = new(env);
        return test;
      end
      "spec_lines": begin
        test_spec_lines test = new(env);
        return test;
      end
      "spec_phases": begin
        test_spec_phases test = new(env);
        return test;
      end
      "spec_odt": begin
        test_spec_odt test = new(env);
        return test;
      end
      "spec_self_refresh": begin
        test_spec_self_refresh test = new(env);
        return test;
      end
      "rmw_rt_race": begin
        test_rmw_rt_race test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
