// =============================================================================
// pdc_tb_tests_sys.sv : system targets, corner cases and maintenance tests
// =============================================================================

package pdc_tb_sys_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;
  import pdc_tb_tests_pkg::*;

  // ===========================================================================
  // Probe results, written by pdc_tb_sys_probe
  // ===========================================================================

  typedef struct {
    int unsigned     port;
    longint unsigned rvalid_cycle;
    longint unsigned rddata_cycle;
  } last_beat_t;

  last_beat_t last_beats[$];
  longint unsigned last_rddata_valid_cycle;
  longint unsigned phy_busy_clocks;
  longint unsigned phy_memory_clocks;
  int unsigned r_handshakes[MaxPorts];
  int unsigned b_handshakes[MaxPorts];
  int unsigned a_handshakes[MaxPorts];
  longint unsigned first_ready_cycle;

  // Write DBI encoding seen on the DFI while check_write_dbi is set
  bit check_write_dbi;
  int unsigned write_data_delay;
  int unsigned dbi_bytes;
  int unsigned dbi_errors;

  // Refresh count of one rank at the DFI. The count starts at INIT_DONE or
  // SRX with the balance carried from the last SRE, and stops at SRE.
  typedef struct {
    longint      start;
    longint      carry_least;
    longint      carry_most;
    longint      refreshes;
    bit          frozen;
    bit          over;
    longint      most_owed;
    longint      most_ahead;
    int unsigned entries;
  } refresh_count_t;

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  class pdc_tb_sys_test extends pdc_tb_test;
    localparam int unsigned PollLimit = 20000;

    // Real-time read bound of the README, in clocks, from the reset timings
    localparam int unsigned RtBound = 1098;

    // Largest refresh debt of a rank, and the uncertainty of a count start in
    // memory clocks either side
    localparam longint MaxOwed = 8;
    localparam longint CountSlack = 4;

    pdc_tb_traffic   traffic;
    bit              traffic_on;
    int unsigned     write_pct           = 50;
    longint unsigned init_early;
    longint unsigned init_late;
    int unsigned     refresh_period;

    longint unsigned ready_clock;
    int unsigned     count_epoch;
    bit              count_limit_on;
    refresh_count_t  refresh_counts [2];

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // -------------------------------------------------------------------------
    // Bring-up
    // -------------------------------------------------------------------------

    // INIT_DONE is set somewhere in init_early..init_late
    task start_up(bit refresh = 1, bit zqcs = 1);
      bit              [31:0] status;
      longint unsigned        started;

      env.reset();
      ready_clock = 0;
      fork
        watch_ready();
      join_none
      env.program_registers(1);
      refresh_period = env.programmed["T_REFI"];
      env.start_init(refresh, zqcs);
      started    = cycle;
      init_early = cycle;
      forever begin
        env.reg_read("STATUS", status);
        if (status & pdc_sw_status_init_done()) break;
        init_early = cycle;
        if (cycle - started > env.init_limit) begin
          env.fail($sformatf("STATUS.INIT_DONE not set %0d clocks after CTRL.START", env.init_limit
                   ));
          return;
        end
      end
      init_late     = cycle;
      env.init_done = 1;
      dfi_log.delete();
      dfi_log_enable = 1;
      wait (ready_clock != 0);
      start_refresh_count();
    endtask

    // AXI ready rises in the clock after the one that sets STATUS.INIT_DONE
    task watch_ready();
      forever begin
        @(negedge env.sys.clk);
        #2ps;
        if (env.sys.rst_n === 1'b1 && env.axi[0].vif.arready === 1'b1) break;
      end
      ready_clock = cycle;
    endtask

    task wait_clocks(longint unsigned clocks);
      repeat (clocks) @(negedge env.sys.clk);
    endtask

    // The real-time bound assumes the PHY's first beat 10 memory clocks after
    // the read enable. read_delay 3 puts it there, as DRAM data at RL = 15
    // plus 2 + 6 memory clocks of the model, against trddata_en = 13.
    function void phy_read_at_bound();
      pdc_dram_cfg_pkg::cfg.read_delay       = 3;
      pdc_dram_cfg_pkg::cfg.read_gap_percent = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Addresses
    // -------------------------------------------------------------------------

    function int unsigned bank_groups();
      return (build.device_width == 8) ? 4 : 2;
    endfunction

    // Column counts lines within the row, above the burst index
    function longint unsigned compose(int unsigned rank, int unsigned bank_group, int unsigned bank,
                                      int unsigned row, int unsigned column);
      int unsigned     burst_bits = $clog2(LineBytes / build.dq_width);
      int unsigned     column_bits = 7 - burst_bits;
      int unsigned     group_bits = (build.device_width == 8) ? 2 : 1;
      int unsigned     position = 6;
      longint unsigned addr = 0;
      longint unsigned column_field = column & ((1 << column_bits) - 1);

      if (map_mode == MapRowBankColumn) begin
        addr |= column_field << position;
        position += column_bits;
        addr |= longint'(bank & 3) << position;
        position += 2;
        addr |= longint'(bank_group & ((1 << group_bits) - 1)) << position;
        position += group_bits;
      end else begin
        addr |= longint'(bank_group & ((1 << group_bits) - 1)) << position;
        position += group_bits;
        addr |= longint'(bank & 3) << position;
        position += 2;
        addr |= column_field << position;
        position += column_bits;
      end
      addr |= longint'(row & 16'hFFFF) << position;
      position += 16;
      if (build.ranks > 1) addr |= longint'(rank & 1) << position;
      return addr;
    endfunction

    function int unsigned port_of(int unsigned index);
      return index % build.ports;
    endfunction

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------

    virtual function pdc_tb_txn next_txn(int unsigned port);
      return traffic.make($urandom_range(99) < write_pct);
    endfunction

    task start_traffic(int unsigned port_mask, int unsigned window);
      traffic_on = 1;
      for (int p = 0; p < build.ports; p++) begin
        if (port_mask[p]) begin
          automatic int unsigned port = p;
          fork
            feed(port, window);
          join_none
        end
      end
    endtask

    task feed(int unsigned port, int unsigned window);
      while (traffic_on) begin
        if (!env.reset_active && env.axi[port].pending() < window)
          env.axi[port].send(next_txn(port));
        @(negedge env.sys.clk);
      end
    endtask

    task stop_traffic();
      traffic_on = 0;
      @(negedge env.sys.clk);
      env.drain();
    endtask

    function pdc_tb_txn partial_line(int unsigned port, longint unsigned addr, int unsigned id = 0);
      pdc_tb_txn txn = line_txn(1, port, addr, id);
      fill_data(txn, 1);
      return txn;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    function int unsigned reset_value(string name);
      return pdc_sw_reg_reset(pdc_sw_reg_find(name), build.queue_depth);
    endfunction

    // Reads a register until the bits of mask read value, any of them set for
    // 1 and all clear for 0. A read after clock deadline that still differs
    // reports failure and returns with reached clear.
    task poll_register(string name, bit [31:0] mask, bit value, longint unsigned deadline,
                       string failure, output bit [31:0] data, output bit reached);
      forever begin
        env.reg_read(name, data);
        reached = ((data & mask) != 0) == value;
        if (reached) return;
        if (cycle > deadline) begin
          tb_error(failure);
          return;
        end
      end
    endtask

    task wait_status(bit [31:0] mask, bit value, string name, longint unsigned limit);
      bit [31:0] status;
      bit        reached;
      poll_register("STATUS", mask, value, cycle + limit, $sformatf(
                    "STATUS.%s not %0d after %0d clocks", name, value, limit), status, reached);
    endtask

    // Writes CTRL with its access phase in clock target, or in the next clock
    // the APB master can reach, and returns that clock
    task write_ctrl_in(bit [31:0] value, longint unsigned target, output longint unsigned access);
      bit [31:0] unused;
      bit        slverr;

      do @(negedge env.sys.clk); while (cycle + 1 < target);
      access = cycle + 1;
      env.apb.transfer(1, pdc_sw_offset("CTRL"), value, 4'hF, unused, slverr, 1);
      if (slverr) tb_error($sformatf("PSLVERR writing CTRL = 0x%08h", value));
    endtask

    // Worst real-time read latency against the bound, from the scoreboard and
    // from the statistics registers of port 0, which must agree
    task check_rt_latency(string label, string detail = "");
      bit [31:0] lat_max;
      bit [31:0] count;

      env.reg_read("PORT0_RD_LAT_MAX", lat_max);
      env.reg_read("PORT0_RD_COUNT", count);
      $display("%s: rt_read_latency max %0d clocks (limit %0d), PORT_RD_LAT_MAX %0d, %0d reads%s",
               label, env.scoreboard.stats[0].latency_max, RtBound, lat_max,
               env.scoreboard.stats[0].count, detail);
      if (env.scoreboard.stats[0].latency_max > RtBound || lat_max > RtBound)
        tb_error($sformatf("real-time read latency above the bound of %0d clocks", RtBound));
      if (lat_max != env.scoreboard.stats[0].latency_max || count != env.scoreboard.stats[0].count)
        tb_error($sformatf(
                 "port 0 statistics max %0d count %0d, measured %0d %0d",
                 lat_max,
                 count,
                 env.scoreboard.stats[0].latency_max,
                 env.scoreboard.stats[0].count
                 ));
    endtask

    task mode_register_write(int unsigned index, int unsigned value);
      bit              [31:0] data;
      bit                     reached;
      longint unsigned        deadline = cycle + PollLimit;

      env.reg_write($sformatf("MR%0d", index), value);
      env.reg_write("MRS_CMD", pdc_sw_mrs_go() | index);
      poll_register("MRS_CMD", pdc_sw_mrs_go(), 0, deadline, $sformatf(
                    "MRS_CMD.GO of MR%0d still set after %0d clocks", index, PollLimit), data,
                    reached);
    endtask

    task expect_mode(bit [31:0] expected);
      bit [31:0] data;
      env.reg_read("MODE", data);
      if (data !== expected)
        tb_error($sformatf("MODE reads 0x%08h, expected 0x%08h", data, expected));
    endtask

    // -------------------------------------------------------------------------
    // DFI log
    // -------------------------------------------------------------------------

    function longint unsigned mclk(dfi_record_t record);
      return 2 * record.cycle + record.phase;
    endfunction

    function int unsigned count_commands(dfi_cmd_e cmd);
      int unsigned count = 0;
      foreach (dfi_log[i]) if (dfi_log[i].cmd == cmd) count++;
      return count;
    endfunction

    // Refreshes owed at clock now, from an INIT_DONE clock of start
    function longint refreshes_owed(longint unsigned now, longint unsigned start);
      if (now < start) return 0;
      return longint'((2 * (now - start)) / refresh_period);
    endfunction

    // -------------------------------------------------------------------------
    // Refresh count model
    // -------------------------------------------------------------------------

    // Refreshes a rank owes at memory clock now, least from the latest start
    // and most from the earliest
    function longint periods(longint since, longint now);
      return (now < since) ? 0 : (now - since) / longint'(refresh_period);
    endfunction

    function longint owed_least(int unsigned rank, longint now);
      return refresh_counts[rank].carry_least - refresh_counts[rank].refreshes +
          periods(refresh_counts[rank].start + CountSlack, now);
    endfunction

    function longint owed_most(int unsigned rank, longint now);
      return refresh_counts[rank].carry_most - refresh_counts[rank].refreshes +
          periods(refresh_counts[rank].start - CountSlack, now);
    endfunction

    // Memory clock in which the next refresh of a rank falls due after now
    function longint next_due(int unsigned rank, longint now);
      longint start = refresh_counts[rank].start;
      return start + (periods(start, now) + 1) * longint'(refresh_period);
    endfunction

    // Runs from INIT_DONE to the next start_up or reset. On two ranks the
    // debt limit holds only while tREFI is at least 8 x (tRP + tRFC + tZQCS).
    function void start_refresh_count();
      longint unsigned window = env.programmed["T_RP"] + env.programmed["T_RFC"] +
          env.programmed["T_ZQCS"];

      count_epoch++;
      foreach (refresh_counts[r]) begin
        refresh_counts[r]       = '{default: 0};
        refresh_counts[r].start = 2 * longint'(ready_clock - 1);
      end
      count_limit_on = build.ranks == 1 || refresh_period >= 8 * window;
      fork
        watch_refresh_count(count_epoch);
      join_none
    endfunction

    task watch_refresh_count(int unsigned epoch);
      longint unsigned done = ready_clock - 2;

      forever begin
        int first;

        @(negedge env.sys.clk);
        if (epoch != count_epoch || env.reset_active || env.sys.rst_n !== 1'b1) return;
        first = dfi_log.size();
        while (first > 0 && dfi_log[first-1].cycle > done) first--;
        for (int i = first; i < dfi_log.size(); i++) count_command(dfi_log[i]);
        done = cycle - 1;
        check_owed(2 * longint'(done) + 1);
      end
    endtask

    function void count_command(dfi_record_t record);
      int unsigned rank = record.rank;
      longint      now = longint'(mclk(record));
      longint      owed;

      if (rank >= build.ranks) return;
      case (record.cmd)
        DfiRef: begin
          if (refresh_counts[rank].frozen) return;
          refresh_counts[rank].refreshes++;
          if (-owed_most(rank, now) > refresh_counts[rank].most_ahead)
            refresh_counts[rank].most_ahead = -owed_most(rank, now);
        end
        DfiSre: begin
          if (refresh_counts[rank].frozen) return;
          owed = owed_least(rank, now);
          if (owed > 0)
            tb_error($sformatf(
                     "refresh count: rank %0d SRE at memory clock %0d with %0d refreshes owed, expected none",
                     rank,
                     now,
                     owed
                     ));
          refresh_counts[rank].carry_least = (owed < 0) ? owed : 0;
          refresh_counts[rank].carry_most  = (owed_most(rank, now) < 0) ? owed_most(rank, now) : 0;
          refresh_counts[rank].frozen      = 1;
          refresh_counts[rank].entries++;
        end
        DfiSrx: begin
          if (!refresh_counts[rank].frozen) return;
          refresh_counts[rank].start     = now;
          refresh_counts[rank].refreshes = 0;
          refresh_counts[rank].frozen    = 0;
        end
        default: ;
      endcase
    endfunction

    function void check_owed(longint now);
      for (int r = 0; r < build.ranks; r++) begin
        longint owed = owed_least(r, now);
        if (refresh_counts[r].frozen) continue;
        if (owed > refresh_counts[r].most_owed) refresh_counts[r].most_owed = owed;
        if (count_limit_on && owed > MaxOwed && !refresh_counts[r].over)
          tb_error($sformatf(
                   "refresh count: rank %0d owes %0d refreshes at memory clock %0d, expected at most %0d",
                   r,
                   owed,
                   now,
                   MaxOwed
                   ));
        refresh_counts[r].over = owed > MaxOwed;
      end
    endfunction

    function string command_text(dfi_cmd_e cmd);
      string name = cmd.name();
      return name.substr(3, name.len() - 1).toupper();
    endfunction

    function string refresh_count_text(int unsigned rank);
      return $sformatf(
          "rank %0d: %0d SRE checked, most owed %0d, most ahead %0d",
          rank,
          refresh_counts[rank].entries,
          refresh_counts[rank].most_owed,
          refresh_counts[rank].most_ahead
      );
    endfunction

    // Largest debt and largest lead of one rank up to clock last. Each bound
    // takes the INIT_DONE estimate that favors the design.
    function void refresh_extremes(int unsigned rank, longint unsigned last, output longint debt,
                                   output longint ahead, output int unsigned refreshes);
      longint unsigned times[$];

      foreach (dfi_log[i]) begin
        if (dfi_log[i].cmd == DfiRef && dfi_log[i].rank == rank && dfi_log[i].cycle <= last)
          times.push_back(dfi_log[i].cycle);
      end
      refreshes = times.size();
      debt      = refreshes_owed(last, init_late) - longint'(times.size());
      ahead     = -debt;
      foreach (times[i]) begin
        longint owed_then = refreshes_owed(times[i], init_late) - i;
        longint lead_then = (i + 1) - refreshes_owed(times[i], init_early);
        if (owed_then > debt) debt = owed_then;
        if (lead_then > ahead) ahead = lead_then;
      end
    endfunction
  endclass

  // ===========================================================================
  // Target 1: AR to ACTIVATE on an idle bank, last beat to RVALID
  // ===========================================================================

  class test_target1 extends pdc_tb_sys_test;
    longint unsigned act_max;
    longint unsigned act_min;
    int unsigned     act_count;
    longint unsigned beat_max;
    longint unsigned beat_min;
    int unsigned     beat_count;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // One read alone on the channel, so the next ACT and the last DFI beat
    // before RLAST belong to it
    task idle_read(int unsigned port, int unsigned rank, int unsigned bank_group, int unsigned bank,
                   int unsigned row, int unsigned column);
      pdc_tb_txn       txn = line_txn(0, port, compose(rank, bank_group, bank, row, column));
      int unsigned     first = dfi_log.size();
      bit              found = 0;
      longint unsigned latency;

      last_beats.delete();
      env.issue_wait(txn);
      wait_clocks(2);

      for (int i = first; i < dfi_log.size(); i++) begin
        dfi_record_t record = dfi_log[i];
        if (record.cmd != DfiAct) continue;
        if (record.rank != rank || record.bank_group != bank_group || record.bank != bank ||
            record.address != row)
          tb_error($sformatf(
                   "ACT to rank %0d bg %0d bank %0d row 0x%04h, expected %0d %0d %0d 0x%04h",
                   record.rank,
                   record.bank_group,
                   record.bank,
                   record.address,
                   rank,
                   bank_group,
                   bank,
                   row
                   ));
        latency = record.cycle - txn.addr_cycle;
        found   = 1;
        break;
      end
      if (!found) begin
        tb_error($sformatf("no ACT for the read of an idle bank (%s)", txn.describe()));
      end else begin
        if (latency > 3)
          tb_error($sformatf(
                   "AR at %0d reached ACT after %0d clocks, limit 3 (%s)",
                   txn.addr_cycle,
                   latency,
                   txn.describe()
                   ));
        if (latency > act_max) act_max = latency;
        if (latency < act_min) act_min = latency;
        act_count++;
      end

      if (last_beats.size() != 1) begin
        tb_error($sformatf("%0d RLAST beats seen for one read", last_beats.size()));
      end else begin
        latency = last_beats[0].rvalid_cycle - last_beats[0].rddata_cycle;
        if (latency > beat_max) beat_max = latency;
        if (latency < beat_min) beat_min = latency;
        beat_count++;
      end
    endtask

    // Every bank of every rank once, then a mode-register write closes them
    task bank_round(int unsigned round);
      int unsigned index = 0;
      for (int r = 0; r < build.ranks; r++) begin
        for (int g = 0; g < bank_groups(); g++) begin
          for (int b = 0; b < 4; b++) begin
            idle_read(port_of(index), r, g, b, 16 * round + 4 * g + b + 1, 3 * round + index);
            index++;
          end
        end
      end
      mode_register_write(6, pdc_sw_reg_reset(pdc_sw_reg_find("MR6"), 0));
    endtask

    task write_lines(int unsigned rounds);
      for (int round = 0; round < rounds; round++) begin
        int unsigned index = 0;
        for (int r = 0; r < build.ranks; r++) begin
          for (int g = 0; g < bank_groups(); g++) begin
            for (int b = 0; b < 4; b++) begin
              longint unsigned addr = compose(
                  r, g, b, 16 * round + 4 * g + b + 1, 3 * round + index
              );
              env.axi[port_of(index)].send(line_txn(1, port_of(index), addr));
              index++;
            end
          end
        end
      end
      env.drain();
    endtask

    virtual task run();
      int unsigned rounds = 3;

      // Refresh stays off so that no maintenance window meets a measured read
      start_up(0, 0);
      act_min = '1;
      foreach (env.axi[p]) env.axi[p].r_stall = 0;

      write_lines(2 * rounds);
      mode_register_write(6, pdc_sw_reg_reset(pdc_sw_reg_find("MR6"), 0));

      // Read DBI off
      beat_min = '1;
      for (int round = 0; round < rounds; round++) bank_round(round);
      $display(
          "target1: last_beat_to_rvalid max %0d clocks (limit 1), min %0d, %0d reads, read DBI off",
          beat_max, beat_min, beat_count);
      if (beat_max > 1)
        tb_error($sformatf("last read beat to RVALID %0d clocks, limit 1", beat_max));

      // Read DBI on
      mode_register_write(5, pdc_sw_mr5_dm() | pdc_sw_mr5_rd_dbi());
      expect_mode(32'h5);
      beat_max   = 0;
      beat_min   = '1;
      beat_count = 0;
      for (int round = rounds; round < 2 * rounds; round++) bank_round(round);
      $display(
          "target1: last_beat_to_rvalid max %0d clocks (limit 2), min %0d, %0d reads, read DBI on",
          beat_max, beat_min, beat_count);
      if (beat_max > 2)
        tb_error($sformatf("last read beat to RVALID %0d clocks with read DBI, limit 2", beat_max));

      $display("target1: ar_to_act max %0d clocks (limit 3), min %0d, %0d reads", act_max, act_min,
               act_count);
      env.drain();
    endtask
  endclass

  // ===========================================================================
  // Target 3: sequential read stream, data bus busy
  // ===========================================================================

  class test_target3 extends pdc_tb_sys_test;
    longint unsigned next_line;
    longint unsigned base;
    int unsigned     stream_port;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn = line_txn(0, port, base + next_line * LineBytes, int'(next_line % 4));
      next_line++;
      return txn;
    endfunction

    // Measures from the first refresh under the stream, so the window holds
    // refreshes at their steady rate and not the lead pulled in at init
    task stream(int unsigned mode, output real busy, output int unsigned refreshes);
      longint unsigned limit;
      longint unsigned window;
      longint unsigned busy_start;
      longint unsigned clocks_start;
      longint unsigned start;
      int unsigned     refresh_start;

      env.overrides["MAP_MODE"] = mode;
      start_up(1, 1);
      stream_port                    = (build.ports > 1) ? 1 : 0;
      env.axi[stream_port].max_reads = build.buffer_lines;
      env.axi[stream_port].r_stall   = 0;
      env.axi[stream_port].ar_gap    = 0;
      next_line                      = 0;
      base                           = 64'h100_0000;
      start_traffic(1 << stream_port, build.buffer_lines + 4);

      wait_clocks(200);
      refresh_start = dfi_counts[DfiRef];
      limit         = cycle + 20 * refresh_period / 2;
      while (dfi_counts[DfiRef] == refresh_start && cycle < limit) @(negedge env.sys.clk);
      if (dfi_counts[DfiRef] == refresh_start)
        tb_error($sformatf("no refresh in %0d clocks of streaming", 20 * refresh_period / 2));

      window        = 3 * refresh_period / 2 + 64;
      busy_start    = phy_busy_clocks;
      clocks_start  = phy_memory_clocks;
      refresh_start = dfi_counts[DfiRef];
      start         = cycle;
      wait_clocks(window);
      busy = 100.0 * real'(phy_busy_clocks - busy_start) / real'(phy_memory_clocks - clocks_start);
      refreshes = dfi_counts[DfiRef] - refresh_start;
      tb_info($sformatf(
              "map %0d: window %0d clocks from %0d, %0d refreshes, %0d lines issued",
              mode,
              window,
              start,
              refreshes,
              next_line
              ));
      stop_traffic();
    endtask

    virtual task run();
      real         busy_map1;
      real         busy_map0;
      real         busy_map2;
      int unsigned refreshes_map1;
      int unsigned refreshes_map0;
      int unsigned refreshes_map2;

      stream(MapRowColumnBank, busy_map1, refreshes_map1);
      stream(MapRowBankColumn, busy_map0, refreshes_map0);
      stream(MapXor, busy_map2, refreshes_map2);
      $display("target3: map1 %0.1f%% (limit 90%%), map0 %0.1f%%, map2 %0.1f%%", busy_map1,
               busy_map0, busy_map2);
      $display("target3: refreshes in window map1 %0d, map0 %0d, map2 %0d", refreshes_map1,
               refreshes_map0, refreshes_map2);
      if (busy_map1 < 90.0)
        tb_error($sformatf("data bus busy %0.1f%% under map mode 1, limit 90%%", busy_map1));
      if (refreshes_map1 < 2 || refreshes_map0 < 2 || refreshes_map2 < 2)
        tb_error("fewer than two refreshes in a measurement window");
    endtask
  endclass

  // ===========================================================================
  // Target 2: real-time read bound under saturating traffic
  // ===========================================================================

  class test_target2 extends pdc_tb_sys_test;
    bit merge;

    function new(pdc_tb_env env, bit merge = 0);
      super.new(env);
      this.merge = merge;
    endfunction

    // Port 0 reads single lines: on the other ports' hot lines, in their
    // window, or in a hot line's bank on another row
    virtual function pdc_tb_txn next_txn(int unsigned port);
      longint unsigned hot = traffic.hot_lines[$urandom_range(0, traffic.hot_lines.size()-1)];
      longint unsigned addr;
      dram_location_t  location;
      int unsigned     draw = $urandom_range(99);

      if (port != 0) return traffic.make($urandom_range(99) < write_pct);
      if (draw < 40) begin
        addr = hot;
      end else if (draw < 70) begin
        addr = ({$urandom, $urandom} % traffic.window) & ~longint'(LineBytes - 1);
      end else begin
        location = map_address(hot);
        addr = compose(
            location.rank,
            location.bank_group,
            location.bank,
            $urandom_range(
                4, 255
            ),
            $urandom_range(
                0, 127)
        );
      end
      return line_txn(0, 0, addr, $urandom_range(0, 3));
    endfunction

    // Target 2 traffic on every port until four refreshes and three tREFI
    // have passed, or for 24 tREFI at most
    task saturate(output longint unsigned started, output int unsigned refreshes);
      longint unsigned limit;
      int unsigned     refresh_start;

      traffic          = new_traffic();
      traffic.hot_pct  = 50;
      traffic.wrap_pct = 0;
      write_pct        = 50;
      if (merge) traffic.partial_pct = 40;
      set_backpressure(0, 0);
      env.axi[0].max_reads  = 4;
      env.axi[0].max_writes = 0;
      env.reg_write("STATS_CLEAR", 1);
      env.scoreboard.clear_stats(0);

      refresh_start = dfi_counts[DfiRef];
      started       = cycle;
      start_traffic((1 << build.ports) - 1, 16);
      limit = cycle + 24 * refresh_period / 2;
      while (cycle < limit && !(dfi_counts[DfiRef] - refresh_start >= 4 &&
                                cycle - started >= 3 * refresh_period / 2))
        @(negedge env.sys.clk);
      refreshes = dfi_counts[DfiRef] - refresh_start;
      stop_traffic();
    endtask

    virtual task run();
      string           label;
      longint unsigned started;
      int unsigned     refreshes;

      phy_read_at_bound();
      start_up(1, 1);
      if (merge) begin
        mode_register_write(5, pdc_sw_mr5_wr_dbi());
        expect_mode(32'h2);
      end
      saturate(started, refreshes);

      label = merge ? string'("target2_rmw") : string'("target2");
      check_rt_latency(label, $sformatf(", %0d refreshes, %0d clocks", refreshes, cycle - started));
      if (refreshes < 4) tb_error($sformatf("only %0d refreshes under traffic", refreshes));
    endtask
  endclass

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  // Partial writes with DM off (read-modify-write) racing reads of the line
  class test_partial_race extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      longint unsigned lines        [$];
      int unsigned     partials = 0;
      int unsigned     reads = 0;
      int unsigned     reads_before;

      start_up(1, 1);
      mode_register_write(5, pdc_sw_mr5_wr_dbi());
      expect_mode(32'h2);
      write_data_delay = env.programmed["DFI_WRDATA"];
      dbi_bytes        = 0;
      dbi_errors       = 0;
      check_write_dbi  = 1;
      for (int i = 0; i < 6; i++) lines.push_back(compose(0, i % 2, 1, 5, i));
      reads_before = dfi_counts[DfiRd];

      for (int i = 0; i < 300; i++) begin
        longint unsigned addr = lines[$urandom_range(0, lines.size()-1)];
        int unsigned     writer = port_of(1);
        int unsigned     reader = port_of(2);
        int unsigned     other = port_of(3);

        while (env.pending() > 24) @(negedge env.sys.clk);
        env.axi[writer].send(partial_line(writer, addr, $urandom_range(0, 3)));
        partials++;
        if ($urandom_range(3) == 0) wait_clocks($urandom_range(1, 12));
        env.axi[reader].send(line_txn(0, reader, addr, $urandom_range(0, 3)));
        reads++;
        if ($urandom_range(4) == 0) env.axi[other].send(line_txn(1, other, addr, 1));
        if ($urandom_range(4) == 0) wait_clocks($urandom_range(1, 40));
      end
      env.drain();
      foreach (lines[i]) env.issue_wait(line_txn(0, 0, lines[i]));
      reads += lines.size();

      check_write_dbi = 0;
      $display(
          "partial_race: %0d partial lines, %0d line reads, %0d DFI READs, write DBI %0d of %0d bytes wrong",
          partials, reads, dfi_counts[DfiRd] - reads_before, dbi_errors, dbi_bytes);
      if (dbi_bytes == 0) tb_error("no write data seen with write DBI on");
      if (dfi_counts[DfiRd] - reads_before < (partials + reads) * (LineBytes / build.dq_width))
        tb_error("fewer DFI READs than line reads plus merge reads of partial bursts");
      env.drain();
    endtask
  endclass

  // Refresh falls due while writes drain and the real-time row is open
  class test_refresh_drain extends pdc_tb_sys_test;
    longint unsigned rt_addr;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn;
      if (port == 0) return line_txn(0, 0, rt_addr + LineBytes * $urandom_range(0, 7), 0);
      txn = line_txn(
          1,
          port,
          compose(
              0,
              $urandom_range(
                  0, bank_groups() - 1
              ),
              $urandom_range(
                  1, 3
              ),
              $urandom_range(
                  0, 3
              ),
              $urandom_range(
                  0, 127))
      );
      if ($urandom_range(3) == 0) fill_data(txn, 1);
      return txn;
    endfunction

    virtual task run();
      bit          open_bank         [int unsigned];
      dfi_cmd_e    last_cas = DfiRef;
      int unsigned rt_bank;
      int unsigned hits = 0;
      int unsigned refreshes = 0;

      env.overrides["T_REFI"]       = 1200;
      env.overrides["REF_POSTPONE"] = 1;
      env.overrides["REF_PULLIN"]   = 0;
      start_up(1, 1);
      env.reg_write("WQ_HIGH", build.queue_depth / 2);
      env.reg_write("WQ_LOW", 2);

      // The real-time port reads one row of bank 0 in bank group 0
      rt_addr = compose(0, 0, 0, 9, 0);
      rt_bank = 0;
      set_backpressure(0, 0);
      env.axi[0].max_reads = 4;
      start_traffic((1 << build.ports) - 1, 12);
      wait_clocks(20 * refresh_period / 2);
      stop_traffic();

      // Refreshes whose PREA found the real-time bank open after a WRITE
      foreach (dfi_log[i]) begin
        dfi_record_t record = dfi_log[i];
        int unsigned bank = record.rank * 16 + record.bank_group * 4 + record.bank;
        case (record.cmd)
          DfiAct:       open_bank[bank] = 1;
          DfiPre:       open_bank[bank] = 0;
          DfiWr, DfiRd: last_cas = record.cmd;
          DfiPrea: begin
            if (i + 1 < dfi_log.size() && dfi_log[i+1].cmd == DfiRef && last_cas == DfiWr &&
                open_bank.exists(
                    rt_bank
                ) && open_bank[rt_bank])
              hits++;
            open_bank.delete();
          end
          DfiRef:       refreshes++;
          default:      ;
        endcase
      end
      $display(
          "refresh_drain: %0d of %0d refreshes met an open real-time row during writes, rt max latency %0d clocks",
          hits, refreshes, env.scoreboard.stats[0].latency_max);
      if (hits == 0)
        tb_error("no refresh fell due during a write drain with the real-time row open");
    endtask
  endclass

  // All traffic in bank group 0
  class test_one_bank_group extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      longint unsigned addr = compose(
          0, 0, $urandom_range(0, 3), $urandom_range(0, 7), $urandom_range(0, 127)
      );
      bit write = $urandom_range(99) < write_pct;
      pdc_tb_txn txn = line_txn(write, port, addr, $urandom_range(0, 3));

      // Narrow beats inside the line now and then
      if ($urandom_range(3) == 0) begin
        txn.size = $urandom_range(0, $clog2(build.bus_bytes) - 1);
        txn.len  = $urandom_range(0, LineBytes / (1 << txn.size) - 1);
        if (write) fill_data(txn, $urandom_range(1));
      end else if (write && $urandom_range(3) == 0) begin
        fill_data(txn, 1);
      end
      return txn;
    endfunction

    virtual task run();
      int unsigned other = 0;

      start_up(1, 1);
      set_backpressure(5, 5);
      start_traffic((1 << build.ports) - 1, 10);
      wait_clocks(12000);
      stop_traffic();

      foreach (dfi_log[i]) begin
        if (dfi_log[i].cmd inside {DfiAct, DfiRd, DfiWr, DfiPre} && dfi_log[i].bank_group != 0)
          other++;
      end
      $display("one_bank_group: %0d ACT, %0d READ, %0d WRITE, %0d outside bank group 0",
               count_commands(DfiAct), count_commands(DfiRd), count_commands(DfiWr), other);
      if (other != 0) tb_error($sformatf("%0d bank commands outside bank group 0", other));
    endtask
  endclass

  // Read DBI switched on and off between bursts while traffic runs
  class test_rd_dbi_switch extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      bit [31:0] image_on = pdc_sw_mr5_dm() | pdc_sw_mr5_rd_dbi();
      bit [31:0] image_off = pdc_sw_mr5_dm();

      start_up(1, 1);
      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      traffic.long_pct = 5;
      traffic.hot_pct  = 40;
      write_pct        = 40;
      set_backpressure(5, 5);
      start_traffic((1 << build.ports) - 1, 10);

      for (int i = 0; i < 4; i++) begin
        wait_clocks($urandom_range(500, 1500));
        mode_register_write(5, (i % 2 == 0) ? image_on : image_off);
        expect_mode((i % 2 == 0) ? 32'h5 : 32'h1);
        tb_info($sformatf("read DBI %s", (i % 2 == 0) ? "on" : "off"));
      end
      wait_clocks(800);
      stop_traffic();
      $display("rd_dbi_switch: 4 switches, %0d READs, %0d bursts checked", count_commands(DfiRd),
               env.scoreboard.checked_bursts);
    endtask
  endclass

  // Reset with read data in flight, then APB and AXI in the first clock after
  class test_reset_inflight extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task watch_ready(int unsigned port);
      first_ready_cycle = '1;
      fork
        begin
          while (first_ready_cycle == '1) begin
            @(negedge env.sys.clk);
            #2ps;
            if (env.axi[port].vif.arready || env.axi[port].vif.awready || env.axi[port].vif.wready)
              first_ready_cycle = cycle;
          end
        end
      join_none
    endtask

    virtual task run();
      start_up(1, 1);
      for (int round = 0; round < 3; round++) begin
        int unsigned            port = port_of(round);
        int unsigned            reads_logged;
        pdc_tb_txn              held_read;
        pdc_tb_txn              held_write;
        bit              [31:0] id;
        bit              [31:0] err;
        bit                     slverr;
        longint unsigned        not_done;
        longint unsigned        started;
        bit              [31:0] status;

        for (int i = 0; i < 8; i++) env.axi[port_of(i)].send(line_txn(1, port_of(i), 64'h40 * i));
        env.drain();

        // Reads, then reset between a READ command and its data
        reads_logged = dfi_counts[DfiRd];
        for (int i = 0; i < 8; i++) env.axi[port_of(i)].send(line_txn(0, port_of(i), 64'h40 * i));
        while (dfi_counts[DfiRd] == reads_logged) @(negedge env.sys.clk);
        wait_clocks($urandom_range(0, 12));
        tb_info($sformatf(
                "reset with %0d transactions pending, last read data at %0d",
                env.pending(),
                last_rddata_valid_cycle
                ));
        if (env.pending() == 0) tb_error("no read in flight at the reset");
        env.reset($urandom_range(1, 4));

        // First clock after reset: AXI requests presented and held, APB read
        held_read  = line_txn(0, port, 64'h1_0040, 2);
        held_write = line_txn(1, port_of(round + 1), 64'h1_0080, 3);
        env.axi[port].send(held_read);
        env.axi[port_of(round+1)].send(held_write);
        watch_ready(port);
        fork
          begin
            @(negedge env.sys.clk);
            #2ps;
            if (!env.axi[port].vif.arvalid)
              tb_error("AR not presented in the first clock after reset");
          end
        join_none
        env.apb.read(pdc_sw_offset("ID"), id, slverr);
        if (slverr || id !== 32'h5044_4331)
          tb_error($sformatf(
                   "ID in the first clock after reset reads 0x%08h, PSLVERR %0d", id, slverr));

        // Init, recording the last clock known to have INIT_DONE clear. Read
        // data may be taken in the setup clock, so that is the one counted.
        env.program_registers(1);
        env.start_init();
        started  = cycle;
        not_done = cycle;
        forever begin
          env.reg_read("STATUS", status);
          if (status & pdc_sw_status_init_done()) break;
          not_done = cycle - 1;
          if (cycle - started > env.init_limit) begin
            env.fail("STATUS.INIT_DONE not set after reset");
            return;
          end
        end
        env.init_done = 1;
        if (first_ready_cycle <= not_done)
          tb_error($sformatf(
                   "AXI ready at %0d while STATUS.INIT_DONE still read 0 at %0d",
                   first_ready_cycle,
                   not_done
                   ));
        env.drain();
        if (!held_read.response_done || !held_write.response_done)
          tb_error("request held from the first clock after reset not completed");
        env.reg_read("ERR_STATUS", err);
        if (err & pdc_sw_err_unexpected_read())
          tb_error("ERR_STATUS.UNEXPECTED_READ set after a reset with read data in flight");
      end
      $display("reset_inflight: 3 resets with reads in flight, requests held from the first clock");
    endtask
  endclass

  // ===========================================================================
  // Maintenance
  // ===========================================================================

  // Refresh cadence: idle pull-in, traffic, or saturation at the postpone limit
  class test_refresh_cadence extends pdc_tb_sys_test;
    string       mode;
    int unsigned pullin;
    int unsigned postpone;

    function new(pdc_tb_env env, string mode);
      super.new(env);
      this.mode = mode;
    endfunction

    // Saturation must reach every rank, so half the requests move to rank 1
    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn = traffic.make($urandom_range(99) < write_pct);
      if (build.ranks > 1 && $urandom_range(1)) txn.addr ^= 64'd1 << (build.capacity_bits - 1);
      return txn;
    endfunction

    virtual task run();
      longint      debt;
      longint      ahead;
      int unsigned refreshes;
      int unsigned periods = 16;

      pullin                        = (mode == "idle") ? 3 : (mode == "postpone") ? 0 : 8;
      postpone                      = 8;
      env.overrides["T_REFI"]       = 1000;
      env.overrides["REF_PULLIN"]   = pullin;
      env.overrides["REF_POSTPONE"] = postpone;
      start_up(1, 0);

      if (mode == "traffic") begin
        traffic          = new_traffic();
        traffic.wrap_pct = 0;
        set_backpressure(60, 0);
        start_traffic((1 << build.ports) - 1, 4);
      end else if (mode == "postpone") begin
        traffic          = new_traffic();
        traffic.wrap_pct = 0;
        traffic.long_pct = 10;
        set_backpressure(0, 0);
        foreach (env.axi[p]) env.axi[p].max_reads = 16;
        start_traffic((1 << build.ports) - 1, 24);
      end
      wait_clocks(periods * refresh_period / 2);
      if (traffic_on) stop_traffic();

      for (int r = 0; r < build.ranks; r++) begin
        refresh_extremes(r, cycle, debt, ahead, refreshes);
        $display(
            "ref_%s: rank %0d %0d REF in %0d tREFI, most owed %0d (limit %0d), most ahead %0d (limit %0d)",
            mode, r, refreshes, refreshes_owed(cycle, init_early), debt, postpone, ahead, pullin);
        if (debt > longint'(postpone)) tb_error($sformatf("rank %0d owed %0d refreshes", r, debt));
        if (ahead > longint'(pullin))
          tb_error($sformatf("rank %0d ran %0d refreshes ahead", r, ahead));
        if (mode == "idle" && -(refreshes_owed(
                cycle, init_late
            ) - longint'(refreshes)) < longint'(pullin) - 1)
          tb_error($sformatf("rank %0d idle but not pulled in to %0d ahead", r, pullin));
        if (mode == "postpone" && debt < longint'(postpone) - 1)
          tb_error($sformatf("rank %0d under saturation postponed only to %0d owed", r, debt));
      end
    endtask
  endclass

  // Rank 1 idle and pulling in refreshes while rank 0 carries traffic
  class test_ref_idle_rank extends pdc_tb_sys_test;
    localparam int unsigned Rounds = 3;
    localparam int unsigned Periods = 12;
    localparam int unsigned HitMargin = 32;
    localparam int unsigned SlipClocks = 4;

    // Waits of rank 0 for a row command, index 1 for those holding its own
    // PREA or REF, index 2 for those without, ended only by row commands
    // clear of the maintenance commands of rank 1
    bit              watching;
    longint unsigned worst_wait[3];
    longint unsigned worst_from[3];
    int unsigned     activates;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function int unsigned setting(string name);
      return env.programmed.exists(name) ? env.programmed[name] : reset_value(name);
    endfunction

    // Longest wait of rank 0 for a row command with its own refresh in it, in
    // controller clocks. The refresh closes the bank after tRAS from its last
    // ACT or write recovery from its last WRITE, then takes tRP and tRFC, with
    // one handshake each for PREA and REF. ZQCS is off, so none follows. An
    // early refresh of rank 1 may sit just ahead of it, holding row commands
    // from its PREA to its REF. HitMargin covers the CAS commands that may
    // still issue after the last row command, before the refresh starts, such
    // as a WRITE tRCD after the last ACT. The reset timings give
    // ceil((36 + 15 + 374) / 2) + 2 + ceil(15 / 2) + 2 + 32 = 257 clocks.
    function longint unsigned own_limit();
      int unsigned close = setting("T_RAS");
      int unsigned window;

      if (setting("T_CWL") + 4 + setting("T_WR") > close)
        close = setting("T_CWL") + 4 + setting("T_WR");
      window = close + setting("T_RP") + setting("T_RFC");
      return (window + 1) / 2 + 2 + (setting("T_RP") + 1) / 2 + 2 + HitMargin;
    endfunction

    // A refresh stops only the activates and column commands of its own rank,
    // so a wait with no PREA or REF of rank 0 in it must be shorter than
    // tRFC, at most 186 clocks at reset. A refresh of rank 1 that holds every
    // row command until its PREA is legal holds them for tRFC after its last
    // REF. One such hold exceeds the limit by a clock, and the early
    // refreshes of rank 1 after init follow each other, so index 2 adds up
    // their holds.
    function longint unsigned other_limit();
      return (setting("T_RFC") + 1) / 2 - 1;
    endfunction

    // Rank 0 only, four lines in each of eight rows of every bank, so most
    // lines need a row change and most reads find written data
    virtual function pdc_tb_txn next_txn(int unsigned port);
      int unsigned     bank_group = $urandom_range(0, bank_groups() - 1);
      int unsigned     bank = $urandom_range(0, 3);
      int unsigned     row = $urandom_range(0, 7);
      int unsigned     column = $urandom_range(0, 3);
      longint unsigned addr = compose(0, bank_group, bank, row, column);
      dram_location_t  location = map_address(addr);

      if (location.rank != 0)
        tb_error($sformatf("address 0x%09h maps to rank %0d", addr, location.rank));
      return line_txn($urandom_range(99) < write_pct, port, addr, $urandom_range(0, 3));
    endfunction

    function void note_wait(int unsigned index, longint unsigned since, longint unsigned now);
      if (now > since && now - since > worst_wait[index]) begin
        worst_wait[index] = now - since;
        worst_from[index] = since;
      end
    endfunction

    // A wait runs from an ACT or PRE of rank 0, or from the last clock with
    // nothing outstanding, to the next ACT or PRE of rank 0. A row command
    // that rank 0 slips into the handshake gap just after a PREA or REF of
    // rank 1 does not end a wait of index 2 unless its own refresh is in it,
    // so holds of rank 1 that follow each other add up there.
    task watch_rows();
      int unsigned     seen = 0;
      longint unsigned since = cycle;
      longint unsigned clear_since = cycle;
      longint unsigned other_maintenance = 0;
      bit              other_seen = 0;
      bit              own = 0;
      bit              clear_own = 0;

      while (watching) begin
        @(negedge env.sys.clk);
        for (; seen < dfi_log.size(); seen++) begin
          dfi_record_t record = dfi_log[seen];
          if (record.rank != 0) begin
            if (record.cmd inside {DfiPrea, DfiRef}) begin
              other_maintenance = record.cycle;
              other_seen        = 1;
            end
            continue;
          end
          if (record.cmd inside {DfiPrea, DfiRef}) begin
            own       = 1;
            clear_own = 1;
          end
          if (record.cmd inside {DfiAct, DfiPre}) begin
            note_wait(own, since, record.cycle);
            since = record.cycle;
            own   = 0;
            if (clear_own || !other_seen || record.cycle > other_maintenance + SlipClocks) begin
              if (!clear_own) note_wait(2, clear_since, record.cycle);
              clear_since = record.cycle;
              clear_own   = 0;
            end
            if (record.cmd == DfiAct) activates++;
          end
        end
        if (env.pending() == 0) begin
          since       = cycle;
          clear_since = cycle;
        end
      end
    endtask

    virtual task run();
      longint unsigned limit     [3];
      string           kind      [3];
      longint          debt;
      longint          ahead;
      int unsigned     refreshes;
      int unsigned     issued;
      int unsigned     early;
      int unsigned     pullin;
      int unsigned     postpone;
      int unsigned     stray;

      kind[0] = "with no refresh of rank 0";
      kind[1] = "with a refresh of rank 0";
      kind[2] = "with no refresh of rank 0, slips after rank 1 maintenance not counted";

      // Every round starts from init, so rank 1 pulls in up to its limit again
      env.overrides["T_REFI"] = 1000;
      for (int round = 0; round < Rounds; round++) begin
        start_up(1, 0);
        limit[0] = other_limit();
        limit[1] = own_limit();
        limit[2] = other_limit();
        pullin   = setting("REF_PULLIN");
        postpone = setting("REF_POSTPONE");

        // Steady rank 0 traffic
        set_backpressure(0, 0);
        write_pct  = 50;
        worst_wait = '{default: 0};
        worst_from = '{default: 0};
        activates  = 0;
        watching   = 1;
        fork
          watch_rows();
        join_none
        start_traffic((1 << build.ports) - 1, 12);
        wait_clocks(Periods * refresh_period / 2);
        watching = 0;
        stop_traffic();

        // Rank 1 pull-in
        refresh_extremes(1, cycle, debt, ahead, refreshes);
        issued = 0;
        early  = 0;
        stray  = 0;
        foreach (dfi_log[i]) begin
          dfi_record_t record = dfi_log[i];
          if (record.rank != 1) continue;
          if (record.cmd == DfiRef) begin
            issued++;
            if (longint'(issued) > refreshes_owed(record.cycle, init_early)) early++;
          end else if (record.cmd inside {DfiAct, DfiPre, DfiRd, DfiWr}) begin
            stray++;
          end
        end
        $display("ref_idle_rank: round %0d rank 1 %0d REF, %0d early, most ahead %0d (limit %0d)",
                 round, refreshes, early, ahead, pullin);
        if (stray != 0) tb_error($sformatf("%0d row or column commands to the idle rank 1", stray));
        if (ahead < longint'(pullin) - 1 || early < pullin)
          tb_error($sformatf(
                   "rank 1 idle but pulled in only %0d ahead with %0d early REF", ahead, early));
        if (ahead > longint'(pullin)) tb_error($sformatf("rank 1 ran %0d refreshes ahead", ahead));

        // Rank 0 row service
        refresh_extremes(0, cycle, debt, ahead, refreshes);
        $display("ref_idle_rank: round %0d rank 0 %0d ACT, %0d REF, most owed %0d", round,
                 activates, refreshes, debt);
        if (activates < Periods * 4) tb_error($sformatf("only %0d ACT to rank 0", activates));
        if (debt > longint'(postpone)) tb_error($sformatf("rank 0 owed %0d refreshes", debt));
        for (int index = 0; index < 3; index++) begin
          $display(
              "ref_idle_rank: round %0d longest wait of rank 0 for a row command %s %0d clocks from %0d (limit %0d)",
              round, kind[index], worst_wait[index], worst_from[index], limit[index]);
          if (worst_wait[index] > limit[index])
            tb_error($sformatf(
                     "rank 0 waited %0d clocks from %0d for a row command %s (limit %0d)",
                     worst_wait[index],
                     worst_from[index],
                     kind[index],
                     limit[index]
                     ));
        end
      end
    endtask
  endclass

  // F1: a forced refresh falls due in the clock of an ACT to its rank
  class test_ref_after_act extends pdc_tb_sys_test;
    localparam int unsigned RefreshPeriod = 2000;
    localparam int unsigned Sweep = 3;
    localparam int unsigned Repeats = 8;
    localparam int unsigned QuietClocks = 8;
    localparam int unsigned ArToAct = 3;
    localparam int unsigned TriggerRow = 256;

    longint unsigned done_clock;
    longint unsigned period;
    bit              feeding;
    bit              quiet;

    typedef struct {
      pdc_tb_txn       txn;
      longint unsigned addr;
      int unsigned     rank;
      int unsigned     bank;
      longint unsigned due;
      int              offset;
    } trigger_t;

    trigger_t triggers[$];

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // Controller clock in which refresh k of every rank falls due
    function longint unsigned due_clock(int unsigned k);
      return done_clock + k * period;
    endfunction

    function string histogram(int unsigned counts[int], int unsigned span);
      string       text = "";
      int unsigned other = 0;

      foreach (counts[offset]) begin
        if (offset < -int'(span) || offset > int'(span)) other += counts[offset];
      end
      for (int offset = -int'(span); offset <= int'(span); offset++) begin
        text = {text, $sformatf(" %0d:%0d", offset, counts.exists(offset) ? counts[offset] : 0)};
      end
      return {text, $sformatf(", %0d further out", other)};
    endfunction

    // STATUS.INIT_DONE is set in the clock before the first AXI ready
    task watch_init_done();
      done_clock = 0;
      fork
        begin
          wait (env.sys.rst_n === 1'b0);
          @(posedge env.sys.rst_n);
          forever begin
            @(negedge env.sys.clk);
            #2ps;
            if (env.axi[0].vif.arready) break;
          end
          done_clock = cycle - 1;
        end
      join_none
    endtask

    // Two banks of the last bank group take the trigger reads in turn, so a
    // trigger bank has always been closed by a refresh since its last use
    function bit trigger_bank(int unsigned bank_group, int unsigned bank);
      return bank_group == bank_groups() - 1 && bank >= 2;
    endfunction

    function pdc_tb_txn background_read();
      int unsigned rank;
      int unsigned bank_group;
      int unsigned bank;
      int unsigned row;
      int unsigned column;

      bank_group = $urandom_range(0, bank_groups() - 1);
      bank       = $urandom_range(0, 3);
      if (trigger_bank(bank_group, bank)) bank -= 2;
      rank   = $urandom_range(0, build.ranks - 1);
      row    = $urandom_range(0, 7);
      column = $urandom_range(0, 127);
      return line_txn(0, 0, compose(rank, bank_group, bank, row, column), $urandom_range(0, 3));
    endfunction

    // Real-time reads, at most two open, paused only just before a trigger
    task feed_background();
      while (feeding) begin
        if (!quiet && env.axi[0].pending() < 2) env.axi[0].send(background_read());
        @(negedge env.sys.clk);
      end
    endtask

    // Sends txn so that its AR is presented in clock ar_clock
    task present_at(pdc_tb_txn txn, longint unsigned ar_clock);
      while (cycle + QuietClocks < ar_clock) @(negedge env.sys.clk);
      quiet = 1;
      while (cycle + 1 < ar_clock) @(negedge env.sys.clk);
      #2ps;
      env.axi[0].send(txn);
      while (!txn.addr_accepted) @(negedge env.sys.clk);
      quiet = 0;
    endtask

    virtual task run();
      int unsigned     first_tick;
      int unsigned     trials;
      int unsigned     ras;
      int unsigned     hits               [int unsigned];
      int unsigned     refreshes          [int unsigned];
      longint unsigned hit_gap_min = '1;
      longint unsigned hit_gap_max = 0;
      longint unsigned prea_gap_min = '1;
      longint unsigned prea_late_min = '1;
      int unsigned     last_act_offsets   [int];
      int unsigned     trigger_offsets    [int];

      env.overrides["T_REFI"]        = RefreshPeriod;
      env.overrides["REF_POSTPONE"]  = 1;
      env.overrides["REF_PULLIN"]    = 0;
      env.overrides["ZQCS_INTERVAL"] = 3;
      phy_read_at_bound();
      watch_init_done();
      start_up(1, 1);
      if (done_clock == 0) begin
        tb_error("no AXI ready after init");
        return;
      end
      period = refresh_period / 2;
      ras    = env.programmed["T_RAS"];
      tb_info($sformatf(
              "INIT_DONE set in clock %0d (STATUS polled set between %0d and %0d)",
              done_clock,
              init_early,
              init_late
              ));

      set_backpressure(0, 0);
      env.axi[0].max_reads = 4;
      env.reg_write("STATS_CLEAR", 1);
      env.scoreboard.clear_stats(0);
      feeding = 1;
      quiet   = 0;
      fork
        feed_background();
      join_none

      // One trigger read per refresh, its AR swept around the due clock less
      // the AR-to-ACT time of an idle bank
      first_tick = (cycle - done_clock) / period + 2;
      trials     = build.ranks * (2 * Sweep + 1) * Repeats;
      for (int trial = 0; trial < trials; trial++) begin
        trigger_t        trigger;
        int unsigned     step = trial / build.ranks;
        int unsigned     group = bank_groups() - 1;
        longint unsigned ar_clock;

        trigger.rank   = trial % build.ranks;
        trigger.bank   = 2 + step % 2;
        trigger.offset = int'(step % (2 * Sweep + 1)) - int'(Sweep);
        trigger.due    = due_clock(first_tick + trial);
        trigger.addr   = compose(trigger.rank, group, trigger.bank, TriggerRow + trial, trial % 64);
        trigger.txn    = line_txn(0, 0, trigger.addr, 0);
        ar_clock       = longint'(trigger.due) - longint'(ArToAct) + longint'(trigger.offset);
        triggers.push_back(trigger);
        present_at(trigger.txn, ar_clock);
      end
      wait_clocks(period);
      feeding = 0;
      env.drain();

      // Trigger ACT against the due clock
      foreach (triggers[t]) begin
        dram_location_t location = map_address(triggers[t].addr);
        foreach (dfi_log[i]) begin
          dfi_record_t record = dfi_log[i];
          if (record.cmd != DfiAct || record.cycle < triggers[t].txn.addr_cycle) continue;
          if (record.rank == location.rank && record.bank_group == location.bank_group &&
              record.bank == location.bank && record.address == location.row) begin
            int offset = int'(longint'(record.cycle) - longint'(triggers[t].due));
            if (!trigger_offsets.exists(offset)) trigger_offsets[offset] = 0;
            trigger_offsets[offset]++;
            break;
          end
        end
      end

      // Per rank: ACT in the due clock, PREA against every open row
      for (int r = 0; r < build.ranks; r++) begin
        longint unsigned act_mclk     [16];
        bit              open         [16];
        longint unsigned last_act = 0;
        longint unsigned hit_mclk = 0;
        int unsigned     done = 0;

        hits[r] = 0;
        open    = '{default: 0};
        foreach (dfi_log[i]) begin
          dfi_record_t     record = dfi_log[i];
          int unsigned     bank = record.bank_group * 4 + record.bank;
          longint unsigned due = due_clock(done + 1);

          if (record.rank != r) continue;
          case (record.cmd)
            DfiAct: begin
              open[bank]     = 1;
              act_mclk[bank] = mclk(record);
              last_act       = record.cycle;
              if (record.cycle == due) hit_mclk = mclk(record);
            end
            DfiPre:  open[bank] = 0;
            DfiPrea: begin
              int offset = int'(longint'(last_act) - longint'(due));
              if (record.cycle < due)
                tb_error($sformatf(
                         "PREA of rank %0d at %0d before refresh %0d falls due at %0d",
                         r,
                         record.cycle,
                         done + 1,
                         due
                         ));
              else if (record.cycle - due < prea_late_min) prea_late_min = record.cycle - due;
              if (!last_act_offsets.exists(offset)) last_act_offsets[offset] = 0;
              last_act_offsets[offset]++;
              for (int b = 0; b < 16; b++) begin
                longint unsigned gap = mclk(record) - act_mclk[b];
                if (!open[b]) continue;
                if (gap < prea_gap_min) prea_gap_min = gap;
                if (gap < ras)
                  tb_error($sformatf(
                           "PREA of rank %0d at %0d is %0d memory clocks after the ACT of bank %0d, tRAS %0d",
                           r,
                           record.cycle,
                           gap,
                           b,
                           ras
                           ));
              end
              if (hit_mclk != 0) begin
                hits[r]++;
                if (mclk(record) - hit_mclk < hit_gap_min) hit_gap_min = mclk(record) - hit_mclk;
                if (mclk(record) - hit_mclk > hit_gap_max) hit_gap_max = mclk(record) - hit_mclk;
              end
              open     = '{default: 0};
              hit_mclk = 0;
            end
            DfiRef:  done++;
            default: ;
          endcase
        end
        refreshes[r] = done;
      end

      // Results
      $display("ref_after_act: trigger ACT clock less due clock, count per offset%s", histogram(
               trigger_offsets, Sweep));
      $display("ref_after_act: last ACT before PREA less due clock, count per offset%s", histogram(
               last_act_offsets, 2 * Sweep));
      for (int r = 0; r < build.ranks; r++) begin
        $display(
            "ref_after_act: rank %0d %0d refreshes, %0d with an ACT in the clock the refresh fell due",
            r, refreshes[r], hits[r]);
        if (hits[r] == 0)
          tb_error($sformatf("no ACT of rank %0d in the clock a forced refresh fell due", r));
        if (refreshes[r] < trials)
          tb_error($sformatf("rank %0d %0d refreshes in %0d trials", r, refreshes[r], trials));
      end
      $display(
          "ref_after_act: PREA %0d to %0d memory clocks after the ACT in the due clock, %0d after any open row (tRAS %0d), %0d tRAS flags of the device model",
          hit_gap_min, hit_gap_max, prea_gap_min, ras, pdc_ddr4_pkg::model_log().count("tRAS"));
      $display("ref_after_act: PREA at least %0d clocks after the due clock", prea_late_min);

      check_rt_latency("ref_after_act");
    endtask
  endclass

  // ZQCS after every ZQCS_INTERVAL refreshes of a rank
  class test_zqcs extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      int unsigned interval = 3;
      int unsigned refreshes    [int unsigned];
      int unsigned zqcs = 0;
      dfi_cmd_e    previous     [int unsigned];

      env.overrides["T_REFI"]        = 1000;
      env.overrides["ZQCS_INTERVAL"] = interval;
      start_up(1, 1);
      wait_clocks(12 * refresh_period / 2);

      foreach (dfi_log[i]) begin
        dfi_record_t record = dfi_log[i];
        int unsigned r = record.rank;
        if (!refreshes.exists(r)) refreshes[r] = 0;
        if (record.cmd == DfiRef) refreshes[r]++;
        if (record.cmd == DfiZqcs) begin
          zqcs++;
          if (!previous.exists(r) || previous[r] != DfiRef || refreshes[r] % interval != 0)
            tb_error($sformatf(
                     "ZQCS at %0d on rank %0d after %0d refreshes, not right after REF %0d",
                     record.cycle,
                     r,
                     refreshes[r],
                     interval * (refreshes[r] / interval)
                     ));
        end
        previous[r] = record.cmd;
      end
      for (int r = 0; r < build.ranks; r++) begin
        int unsigned expected = (refreshes.exists(r) ? refreshes[r] : 0) / interval;
        int unsigned seen = 0;
        foreach (dfi_log[i]) if (dfi_log[i].cmd == DfiZqcs && dfi_log[i].rank == r) seen++;
        $display("zqcs: rank %0d %0d ZQCS after %0d refreshes (interval %0d)", r, seen,
                 refreshes.exists(r) ? refreshes[r] : 0, interval);
        if (seen + 1 < expected || seen > expected)
          tb_error($sformatf("rank %0d %0d ZQCS, expected %0d", r, seen, expected));
      end
    endtask
  endclass

  // Self-refresh entry and exit with requests waiting in the port buffers
  class test_self_refresh extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function void count_handshakes(output int unsigned answers, output int unsigned accepted);
      answers  = 0;
      accepted = 0;
      for (int p = 0; p < build.ports; p++) begin
        answers += r_handshakes[p] + b_handshakes[p];
        accepted += a_handshakes[p];
      end
    endfunction

    virtual task run();
      bit          [31:0] ctrl = pdc_sw_ctrl_start(1, 1);
      int unsigned        answers_before;
      int unsigned        answers_after;
      int unsigned        accepted_before;
      int unsigned        accepted_after;
      longint             debt;
      longint             ahead;
      int unsigned        refreshes;

      start_up(1, 1);
      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      traffic.long_pct = 0;
      set_backpressure(10, 0);
      start_traffic((1 << build.ports) - 1, 6);
      wait_clocks(1500);

      for (int round = 0; round < 2; round++) begin
        int unsigned     first = dfi_log.size();
        longint unsigned sre_cycle = 0;
        longint unsigned srx_cycle = 0;
        longint unsigned exit_seen;
        dfi_record_t     kept                   [$];

        env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
        wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
        wait_clocks(10);

        // No answers in self-refresh, while new requests are still accepted
        count_handshakes(answers_before, accepted_before);
        for (int p = 0; p < build.ports; p++) begin
          env.axi[p].send(line_txn(0, p, 64'h8_0000 + 64'h1000 * round + 64'h40 * p, 1));
          env.axi[p].send(line_txn(1, p, 64'h8_0800 + 64'h1000 * round + 64'h40 * p, 2));
        end
        wait_clocks(3000);
        count_handshakes(answers_after, accepted_after);
        if (answers_after != answers_before)
          tb_error($sformatf("%0d R or B handshakes in self-refresh", answers_after - answers_before
                   ));
        if (accepted_after == accepted_before)
          tb_error("no AR or AW accepted into the port buffers in self-refresh");

        // Static registers are open in self-refresh
        env.reg_write("REF_PULLIN", 2);
        env.reg_write("REF_PULLIN", env.programmed["REF_PULLIN"]);

        env.reg_write("CTRL", ctrl);
        wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
        exit_seen = cycle;

        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cmd == DfiSre) sre_cycle = dfi_log[i].cycle;
          if (dfi_log[i].cmd == DfiSrx && srx_cycle == 0) srx_cycle = dfi_log[i].cycle;
        end
        if (sre_cycle == 0 || srx_cycle <= sre_cycle) tb_error("SRE and SRX not both on the DFI");
        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cycle > sre_cycle && dfi_log[i].cycle < srx_cycle)
            tb_error($sformatf(
                     "DFI %s at %0d in self-refresh", dfi_log[i].cmd.name(), dfi_log[i].cycle));
        end
        for (int r = 0; r < build.ranks; r++) begin
          refresh_extremes(r, sre_cycle, debt, ahead, refreshes);
          if (refreshes_owed(sre_cycle, init_late) > longint'(refreshes))
            tb_error($sformatf(
                     "SRE at %0d with %0d refreshes owed on rank %0d",
                     sre_cycle,
                     refreshes_owed(
                         sre_cycle, init_late
                     ) - refreshes,
                     r
                     ));
        end
        $display("self_refresh: SRE at %0d, SRX at %0d, %0d requests accepted in self-refresh",
                 sre_cycle, srx_cycle, accepted_after - accepted_before);

        // The refresh count restarts at exit, so later checks count from there
        foreach (dfi_log[i]) if (dfi_log[i].cycle >= srx_cycle) kept.push_back(dfi_log[i]);
        dfi_log    = kept;
        init_early = srx_cycle;
        init_late  = exit_seen;
        wait_clocks(1500);
      end

      // Request cleared again before or around SRE
      for (int round = 0; round < 3; round++) begin
        int unsigned first = dfi_log.size();
        int unsigned entries = 0;
        int unsigned exits = 0;

        env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
        wait_clocks($urandom_range(0, 40));
        env.reg_write("CTRL", ctrl);
        wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
        wait_clocks(800);
        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cmd == DfiSre) entries++;
          if (dfi_log[i].cmd == DfiSrx) exits++;
        end
        if (entries != exits)
          tb_error($sformatf("abandoned self-refresh left %0d SRE and %0d SRX", entries, exits));
        tb_info($sformatf("self-refresh request cleared early: %0d SRE", entries));
      end

      // A pending mode-register write goes ahead of self-refresh
      begin
        int unsigned     first = dfi_log.size();
        longint unsigned mrs_cycle = 0;
        longint unsigned sre_cycle = 0;

        env.reg_write("MRS_CMD", pdc_sw_mrs_go() | 6);
        env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
        wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
        env.reg_write("CTRL", ctrl);
        wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cmd == DfiMrs && mrs_cycle == 0) mrs_cycle = dfi_log[i].cycle;
          if (dfi_log[i].cmd == DfiSre && sre_cycle == 0) sre_cycle = dfi_log[i].cycle;
        end
        if (mrs_cycle == 0 || sre_cycle == 0 || mrs_cycle > sre_cycle)
          tb_error($sformatf("MRS at %0d and SRE at %0d, MRS must come first", mrs_cycle, sre_cycle
                   ));
      end
      stop_traffic();
    endtask
  endclass

  // ===========================================================================
  // Self-refresh entry against the refresh count
  // ===========================================================================

  // Entries timed so that a refresh of rank 0 falls due while the entry's
  // refreshes run. REFRESH_EN is clear, so only entries and forced refreshes
  // send REF, and on two ranks every REF is followed by ZQCS.
  class test_sr_refresh_count extends pdc_tb_sys_test;
    localparam int unsigned Entries = 7;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      bit                     zqcs = build.ranks > 1;
      bit              [31:0] ctrl = pdc_sw_ctrl_start(0, zqcs);
      longint unsigned        span;
      int unsigned            hits = 0;

      env.overrides["T_RFC"]         = zqcs ? 200 : 300;
      env.overrides["T_REFI"]        = zqcs ? 1030 : 3000;
      env.overrides["T_XS"]          = zqcs ? 220 : 320;
      env.overrides["REF_PULLIN"]    = 0;
      env.overrides["REF_POSTPONE"]  = 8;
      env.overrides["ZQCS_INTERVAL"] = 1;
      start_up(0, zqcs);

      // Clocks of the REF and ZQCS of rank 0 in an entry. SR_REQ leads the
      // due by 28 clocks or more, so that the due comes after the first REF.
      span = (env.programmed["T_RFC"] + (zqcs ? env.programmed["T_ZQCS"] : 0)) / 2;

      for (int entry = 0; entry < Entries; entry++) begin
        longint unsigned lead = 28 + (entry * (span - 32)) / Entries + $urandom_range(0, 7);
        longint unsigned access;
        longint          due;
        longint          first_ref = -1;
        longint          sre = -1;
        int unsigned     first;

        // SR_REQ lead clocks before a refresh falls due, with one already owed
        while (owed_least(0, 2 * longint'(cycle)) < 1) @(negedge env.sys.clk);
        due   = next_due(0, 2 * longint'(cycle + lead + 4));
        first = dfi_log.size();
        write_ctrl_in(ctrl | pdc_sw_ctrl_sr_req(), due / 2 - lead, access);
        wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
        wait_clocks(20);
        env.reg_write("CTRL", ctrl);
        wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);

        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cmd == DfiRef && first_ref < 0) first_ref = mclk(dfi_log[i]);
          if (dfi_log[i].cmd == DfiSre && sre < 0) sre = mclk(dfi_log[i]);
        end
        $display(
            "sr_refresh_count: entry %0d, SR_REQ in clock %0d, refresh due at memory clock %0d, first REF %0d, SRE %0d",
            entry, access, due, first_ref, sre);
        if (first_ref >= 0 && first_ref < due && sre > due) hits++;
        wait_clocks(50);
      end

      for (int r = 0; r < build.ranks; r++) begin
        $display("sr_refresh_count: %s", refresh_count_text(r));
        if (refresh_counts[r].entries != Entries)
          tb_error($sformatf(
                   "rank %0d: %0d SRE checked, expected %0d", r, refresh_counts[r].entries, Entries
                   ));
      end
      if (hits != Entries)
        tb_error($sformatf(
                 "a refresh fell due between REF and SRE in %0d of %0d entries", hits, Entries));
    endtask
  endclass

  // A refresh pulled in before SRE is a credit only until the next refresh
  // falls due. The first entry measures the clocks from SR_REQ to PREA and
  // from PREA to SRE, and the next ones put that due at every point of the
  // entry. Traffic then drives the rank to the postpone limit, and one more
  // entry is made under traffic.
  class test_sr_pullin_credit extends pdc_tb_sys_test;
    localparam int unsigned TrafficPeriods = 12;

    int unsigned not_ahead;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // An idle rank with REFRESH_EN set is pulled in REF_PULLIN (1) ahead. The
    // wait allows two tREFI and twice the time of the refreshes it needs.
    task wait_ahead(string when);
      longint          owed = owed_most(0, 2 * longint'(cycle));
      longint unsigned limit;

      if (owed < 0) owed = 0;
      limit = refresh_period + (owed + 1) * (env.programmed["T_RP"] + env.programmed["T_RFC"]);
      for (longint unsigned waited = 0; waited < limit; waited++) begin
        if (owed_most(0, 2 * longint'(cycle)) < 0) return;
        @(negedge env.sys.clk);
      end
      if (not_ahead == 0)
        tb_error($sformatf(
                 "rank 0 idle for %0d clocks %s and not pulled in, expected 1 ahead", limit, when));
      not_ahead++;
    endtask

    // One entry with the next refresh due offset memory clocks after its
    // PREA, given the measured SR_REQ to PREA latency
    task entry_around_due(int unsigned entry, longint offset, longint latency,
                          output longint unsigned access, output longint prea, output longint sre);
      bit          [31:0] ctrl = pdc_sw_ctrl_start(1, 0);
      longint             due;
      int unsigned        first;

      wait_ahead(entry == 0 ? "after INIT_DONE" : "after SRX");
      due   = next_due(0, 2 * longint'(cycle) + latency + 64);
      first = dfi_log.size();
      prea  = -1;
      sre   = -1;
      write_ctrl_in(ctrl | pdc_sw_ctrl_sr_req(), (due - offset - latency) / 2, access);
      wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
      env.reg_write("CTRL", ctrl);
      wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);

      for (int i = first; i < dfi_log.size(); i++) begin
        if (dfi_log[i].cmd == DfiPrea && prea < 0) prea = mclk(dfi_log[i]);
        if (dfi_log[i].cmd == DfiSre && sre < 0) sre = mclk(dfi_log[i]);
      end
      $display(
          "sr_pullin_credit: entry %0d, SR_REQ in clock %0d, due at %0d, PREA at %0d, SRE at %0d, %s",
          entry, access, due, prea, sre, refresh_count_text(0));
      if (prea < 0 || sre < prea) tb_error($sformatf("entry %0d: no PREA and SRE", entry));
    endtask

    virtual task run();
      bit              [31:0] ctrl = pdc_sw_ctrl_start(1, 0);
      longint unsigned        access;
      longint                 most_owed;
      longint                 prea;
      longint                 sre;
      longint                 latency;
      longint                 length;
      int unsigned            entries = 1;

      env.overrides["T_REFI"]       = 833;
      env.overrides["REF_PULLIN"]   = 1;
      env.overrides["REF_POSTPONE"] = 8;
      start_up(1, 0);

      // SR_REQ as the due falls, then the due from just before PREA to just
      // before SRE
      entry_around_due(0, 0, 0, access, prea, sre);
      latency = prea - 2 * longint'(access);
      length  = sre - prea;
      for (longint offset = -2; offset < length; offset += 2) begin
        entry_around_due(entries, offset, latency, access, prea, sre);
        entries++;
      end
      wait_ahead("after the last SRX");

      // Saturating traffic, then an entry while it still runs
      refresh_counts[0].most_owed  = 0;
      env.scoreboard.last_progress = cycle;
      traffic                      = new_traffic();
      traffic.wrap_pct             = 0;
      traffic.long_pct             = 10;
      set_backpressure(0, 0);
      foreach (env.axi[p]) env.axi[p].max_reads = 16;
      start_traffic((1 << build.ports) - 1, 24);
      wait_clocks(TrafficPeriods * refresh_period / 2);
      most_owed = refresh_counts[0].most_owed;
      env.reg_write("CTRL", ctrl | pdc_sw_ctrl_sr_req());
      wait_status(pdc_sw_status_sr_active(), 1, "SR_ACTIVE", PollLimit);
      traffic_on = 0;
      env.reg_write("CTRL", ctrl);
      wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);
      env.drain();
      wait_ahead("after the exit under traffic");

      $display("sr_pullin_credit: %s, most owed under traffic %0d, %0d times not pulled in",
               refresh_count_text(0), most_owed, not_ahead);
      if (refresh_counts[0].entries != entries + 1)
        tb_error($sformatf("%0d SRE checked, expected %0d", refresh_counts[0].entries, entries + 1
                 ));
      if (most_owed < MaxOwed - 1)
        tb_error($sformatf(
                 "traffic postponed refreshes only to %0d owed, expected %0d or more",
                 most_owed,
                 MaxOwed - 1
                 ));
    endtask
  endclass

  // SR_REQ cleared 0 to 150 idle clocks after the write that set it, in a
  // shuffled order. A clear whose access clock is at least three clocks
  // before the first SRE abandons the entry, and no entry command may then
  // reach the DFI later than AbandonClocks after that access clock. After a
  // later clear every rank enters and exits. A write and a read of every rank
  // then complete.
  class test_sr_abandon extends pdc_tb_sys_test;
    localparam int unsigned Step = 3;
    localparam int unsigned Latest = 150;
    localparam int unsigned WriteClocks = 3;
    localparam int unsigned AbandonClocks = 2;

    bit [31:0] ctrl = pdc_sw_ctrl_start(0, 1);

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function longint most_owed_now();
      longint most = owed_most(0, 2 * longint'(cycle));
      for (int r = 1; r < build.ranks; r++) begin
        if (owed_most(r, 2 * longint'(cycle)) > most) most = owed_most(r, 2 * longint'(cycle));
      end
      return most;
    endfunction

    // Refreshes left by abandoned entries are caught up with REFRESH_EN set,
    // and then every rank owes one, so the entry has REF and ZQCS to send
    task prepare_entry();
      longint unsigned deadline = cycle + PollLimit;

      if (most_owed_now() > 1) begin
        env.reg_write("CTRL", pdc_sw_ctrl_start(1, 1));
        while (most_owed_now() > 0 && cycle < deadline) @(negedge env.sys.clk);
        if (cycle >= deadline)
          tb_error($sformatf("refreshes owed %0d clocks after REFRESH_EN was set", PollLimit));
        env.reg_write("CTRL", ctrl);
      end
      for (int r = 0; r < build.ranks; r++) begin
        while (owed_least(r, 2 * longint'(cycle)) < 1) @(negedge env.sys.clk);
      end
    endtask

    virtual task run();
      string              needed      [$] = '{"before PREA", "REF", "ZQCS", "SRE"};
      bit          [31:0] status;
      int unsigned        offsets     [$];
      int unsigned        phases      [string];
      int unsigned        skipped = 0;
      string              text = "";

      // Two ranks get shorter refreshes, so that some entries end inside the
      // sweep
      env.overrides["T_RFC"]         = (build.ranks > 1) ? 60 : 120;
      env.overrides["T_ZQCS"]        = (build.ranks > 1) ? 64 : 100;
      env.overrides["T_REFI"]        = 1600;
      env.overrides["T_XS"]          = 140;
      env.overrides["REF_PULLIN"]    = 0;
      env.overrides["ZQCS_INTERVAL"] = 1;
      start_up(0, 1);

      // Shuffled from the test seed
      for (int unsigned idle = 0; idle <= Latest; idle += Step) offsets.push_back(idle);
      for (int i = offsets.size() - 1; i > 0; i--) begin
        int          j = $urandom_range(0, i);
        int unsigned kept = offsets[i];
        offsets[i] = offsets[j];
        offsets[j] = kept;
      end

      foreach (offsets[n]) begin
        longint unsigned set_access;
        longint unsigned clear_access;
        longint unsigned last;
        int unsigned     first;
        bit              forced_near;
        bit              entered = 0;
        bit              violated = 0;
        string           phase = "before PREA";
        string           history = "";
        int unsigned     entries               [int unsigned];
        int unsigned     exits                 [int unsigned];

        prepare_entry();
        forced_near = most_owed_now() >= MaxOwed - 1;
        first       = dfi_log.size();
        write_ctrl_in(ctrl | pdc_sw_ctrl_sr_req(), cycle + 2, set_access);
        write_ctrl_in(ctrl, set_access + WriteClocks + offsets[n], clear_access);
        last = clear_access + AbandonClocks;
        wait_status(pdc_sw_status_sr_active(), 0, "SR_ACTIVE", PollLimit);

        // Admission restarts
        for (int r = 0; r < build.ranks; r++) begin
          longint unsigned addr = compose(r, n % bank_groups(), 1, 64 + n, n % 64);
          env.issue_wait(line_txn(1, port_of(n), addr));
          env.issue_wait(line_txn(0, port_of(n + 1), addr));
        end
        wait_clocks(100);
        env.reg_read("STATUS", status);
        if (status & pdc_sw_status_sr_active())
          tb_error($sformatf(
                   "STATUS.SR_ACTIVE set after SR_REQ was cleared in clock %0d", clear_access));

        for (int r = 0; r < build.ranks; r++) begin
          entries[r] = 0;
          exits[r]   = 0;
        end
        for (int i = first; i < dfi_log.size(); i++) begin
          dfi_record_t record = dfi_log[i];
          int unsigned r = record.rank;
          string       name = command_text(record.cmd);

          if (!(record.cmd inside {DfiPrea, DfiRef, DfiZqcs, DfiSre, DfiSrx})) continue;
          history = {history, $sformatf(" %s %0d in %0d", name, r, record.cycle)};
          if (record.cmd == DfiSrx) begin
            exits[r]++;
            continue;
          end
          if (record.cmd == DfiSre) entries[r]++;

          if (record.cycle <= last) begin
            entered |= record.cmd == DfiSre;
            phase = name;
          end else if (!entered && !forced_near) begin
            violated = 1;
            tb_error($sformatf(
                     "SR_REQ set in clock %0d and cleared in clock %0d: %s to rank %0d in clock %0d, expected none after clock %0d",
                     set_access,
                     clear_access,
                     name,
                     r,
                     record.cycle,
                     last
                     ));
          end
        end
        for (int r = 0; r < build.ranks; r++) begin
          if (entries[r] != exits[r] || entries[r] != int'(entered))
            tb_error($sformatf(
                     "SR_REQ cleared in clock %0d: rank %0d took %0d SRE and %0d SRX, expected %0d",
                     clear_access,
                     r,
                     entries[r],
                     exits[r],
                     entered
                     ));
        end

        if (violated) tb_info($sformatf("commands by rank and clock:%s", history));
        if (forced_near) skipped++;
        phases[phase] = phases.exists(phase) ? phases[phase] + 1 : 1;
      end

      foreach (phases[name]) text = {text, $sformatf(" %s %0d", name, phases[name])};
      $display(
          "sr_abandon: %0d clears, last entry command at the clear:%s, %0d near a forced refresh",
          offsets.size(), text, skipped);
      foreach (needed[i]) begin
        if (!phases.exists(needed[i]))
          tb_error($sformatf("no clear with the entry's last command %s", needed[i]));
      end
    endtask
  endclass

  // Mode-register writes while traffic runs
  class test_mrs_traffic extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      int unsigned writes   [$] = '{6, 3, 6, 1};
      int unsigned images   [int unsigned];
      int unsigned seen = 0;

      start_up(1, 1);
      for (int i = 0; i <= 6; i++)
        images[i] = pdc_sw_reg_reset(pdc_sw_reg_find($sformatf("MR%0d", i)), 0);
      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      set_backpressure(5, 5);
      start_traffic((1 << build.ports) - 1, 10);

      foreach (writes[i]) begin
        wait_clocks($urandom_range(300, 900));
        mode_register_write(writes[i], images[writes[i]]);
      end
      wait_clocks(500);
      stop_traffic();

      foreach (dfi_log[i]) begin
        dfi_record_t record = dfi_log[i];
        int unsigned index;
        if (record.cmd != DfiMrs) continue;
        index = {record.bank_group[0], record.bank[1:0]};
        if (record.rank != seen % build.ranks)
          tb_error($sformatf("MRS MR%0d to rank %0d out of rank order", index, record.rank));
        seen++;
        if (record.address[13:0] != images[index][13:0])
          tb_error(
              $sformatf(
              "MRS MR%0d opcode 0x%04h, image 0x%04h", index, record.address[13:0], images[index]));
      end
      $display("mrs_traffic: %0d MRS on the DFI for %0d mode-register writes", seen, writes.size());
      if (seen != writes.size() * build.ranks)
        tb_error($sformatf("%0d MRS commands, expected %0d", seen, writes.size() * build.ranks));
    endtask
  endclass

  // R10: a static refresh limit written while running is refused
  class test_r10 extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      string              names [$];
      int unsigned        values[$];
      bit          [31:0] value;
      bit          [31:0] err;

      start_up(1, 1);
      traffic          = new_traffic();
      traffic.wrap_pct = 0;
      start_traffic((1 << build.ports) - 1, 6);
      wait_clocks(600);

      names.push_back("REF_POSTPONE");
      values.push_back(2);
      names.push_back("REF_PULLIN");
      values.push_back(1);
      names.push_back("T_REFI");
      values.push_back(2000);
      foreach (names[i]) begin
        bit [31:0] previous;
        env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
        env.reg_read(names[i], previous);
        env.reg_write(names[i], values[i], 1);
        env.reg_read(names[i], value);
        env.reg_read("ERR_STATUS", err);
        if (value !== previous)
          tb_error($sformatf("%s changed from %0d to %0d while running", names[i], previous, value
                   ));
        if (!(err & pdc_sw_err_refused_write()))
          tb_error($sformatf("refused write of %s did not set REFUSED_WRITE", names[i]));
      end
      wait_clocks(600);
      stop_traffic();
      $display("r10: static refresh registers refused while running");
    endtask
  endclass

  // R11: MR0 with DLL reset while reads are queued holds READ for tDLLK
  class test_r11 extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      return line_txn(
          0,
          port,
          compose(
              0,
              $urandom_range(
                  0, bank_groups() - 1
              ),
              $urandom_range(
                  0, 3
              ),
              $urandom_range(
                  0, 15
              ),
              $urandom_range(
                  0, 127)
          ),
          $urandom_range(
              0, 3)
      );
    endfunction

    virtual task run();
      int unsigned            mr0 = pdc_sw_reg_reset(pdc_sw_reg_find("MR0"), 0);
      longint unsigned        gap_min = '1;
      bit              [31:0] status;

      if (!(mr0 & 32'h100)) tb_error("MR0 reset image without the DLL reset bit");
      start_up(1, 1);
      set_backpressure(0, 0);
      start_traffic((1 << build.ports) - 1, 12);

      for (int round = 0; round < 2; round++) begin
        longint unsigned mrs_mclk = 0;
        longint unsigned read_mclk = 0;
        int unsigned     first = dfi_log.size();

        wait_clocks(400);
        env.reg_read("STATUS", status);
        if (((status & 32'hFF00) >> 8) == 0) tb_info("read queue empty at the MR0 write");
        mode_register_write(0, mr0);
        wait_clocks(700);

        for (int i = first; i < dfi_log.size(); i++) begin
          if (dfi_log[i].cmd == DfiMrs && mrs_mclk == 0) mrs_mclk = mclk(dfi_log[i]);
          if (dfi_log[i].cmd == DfiRd && mrs_mclk != 0 && read_mclk == 0)
            read_mclk = mclk(dfi_log[i]);
        end
        if (mrs_mclk == 0 || read_mclk == 0) begin
          tb_error("no MR0 write or no READ after it on the DFI");
        end else begin
          if (read_mclk - mrs_mclk < gap_min) gap_min = read_mclk - mrs_mclk;
          if (read_mclk - mrs_mclk < env.programmed["T_DLLK"])
            tb_error($sformatf(
                     "READ %0d memory clocks after MR0 with DLL reset, tDLLK %0d",
                     read_mclk - mrs_mclk,
                     env.programmed["T_DLLK"]
                     ));
        end
      end
      stop_traffic();
      $display("r11: first READ %0d memory clocks after MR0 DLL reset (limit %0d)", gap_min,
               env.programmed["T_DLLK"]);
    endtask
  endclass

  // R2: WRITE in one bank group, READ in another, write-to-read from write data end
  class test_r2 extends pdc_tb_sys_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      longint unsigned write_end                       [int unsigned];
      longint          slack_short = longint'(1) << 40;
      longint          slack_long = longint'(1) << 40;
      int unsigned     pairs = 0;
      int unsigned     cwl;

      start_up(1, 1);
      cwl = env.programmed["T_CWL"];
      set_backpressure(0, 0);
      for (int i = 0; i < 400; i++) begin
        int unsigned writer = port_of(1);
        int unsigned reader = port_of(2);
        int unsigned row = $urandom_range(0, 3);
        int unsigned column = $urandom_range(0, 127);
        while (env.pending() > 8) @(negedge env.sys.clk);
        env.axi[writer].send(line_txn(1, writer, compose(0, 0, $urandom_range(0, 3), row, column)));
        env.axi[reader].send(line_txn(0, reader, compose(0, 1, $urandom_range(0, 3), row, column)));
        wait_clocks($urandom_range(0, 30));
      end
      env.drain();

      // Independent check of write-to-read on the command log
      foreach (dfi_log[i]) begin
        dfi_record_t record = dfi_log[i];
        int unsigned key = record.rank * 4 + record.bank_group;
        if (record.cmd == DfiWr) write_end[key] = mclk(record) + cwl + 4;
        if (record.cmd != DfiRd) continue;
        foreach (write_end[other]) begin
          int unsigned limit = env.programmed[(other==key)?"T_WTR_L" : "T_WTR_S"];
          longint      slack = longint'(mclk(record)) - longint'(write_end[other]) - limit;
          if (other / 4 != record.rank) continue;
          if (slack < 0)
            tb_error($sformatf(
                     "READ at memory clock %0d (bg %0d) %0d after write data of bg %0d ended, limit %0d",
                     mclk(
                         record
                     ),
                     record.bank_group,
                     longint'(mclk(
                         record
                     )) - longint'(write_end[other]),
                     other % 4,
                     limit
                     ));
          if (other == key && slack < slack_long) slack_long = slack;
          if (other != key && slack < slack_short) slack_short = slack;
          if (other != key && slack < 40) pairs++;
        end
      end
      $display(
          "r2: %0d READs within 40 memory clocks of their limit after a WRITE to another bank group, least slack %0d (tWTR_S), %s (tWTR_L)",
          pairs, slack_short, (slack_long == longint'(1) << 40) ? "none" : $sformatf("%0d",
                                                                                     slack_long));
      if (pairs == 0) tb_error("no READ followed a WRITE to another bank group closely");
    endtask
  endclass

  // R1: both CAS on phase 1, alternating bank groups at one READ every two clocks
  class test_r1 extends pdc_tb_sys_test;
    longint unsigned next_line;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn = line_txn(0, port, 64'h20_0000 + next_line * LineBytes, 0);
      next_line++;
      return txn;
    endfunction

    virtual task run();
      int unsigned     port = (build.ports > 1) ? 1 : 0;
      int unsigned     gaps                             [int unsigned];
      int unsigned     pairs = 0;
      int unsigned     fast = 0;
      longint unsigned first;
      string           text = "";
      dfi_record_t     reads                            [$];

      start_up(1, 1);
      if (dfi_read_phase != 1 || dfi_write_phase != 1)
        tb_error($sformatf(
                 "CAS phases %0d and %0d at reset latencies, expected 1 and 1",
                 dfi_read_phase,
                 dfi_write_phase
                 ));
      env.axi[port].max_reads = build.buffer_lines;
      set_backpressure(0, 0);
      start_traffic(1 << port, build.buffer_lines + 4);
      wait_clocks(300);
      first = cycle;
      wait_clocks(4000);
      stop_traffic();

      foreach (dfi_log[i])
        if (dfi_log[i].cmd == DfiRd && dfi_log[i].cycle >= first) reads.push_back(dfi_log[i]);
      for (int i = 1; i < reads.size(); i++) begin
        int unsigned gap;
        if (reads[i].bank_group == reads[i-1].bank_group || reads[i].rank != reads[i-1].rank)
          continue;
        gap = reads[i].cycle - reads[i-1].cycle;
        pairs++;
        if (gap == 2) fast++;
        if (gap < 2)
          tb_error($sformatf("READs to two bank groups %0d clocks apart at %0d", gap, reads[i].cycle
                   ));
        gaps[gap>8?9 : gap] = gaps.exists(gap > 8 ? 9 : gap) ? gaps[gap>8?9 : gap] + 1 : 1;
      end
      foreach (gaps[gap]) text = {text, $sformatf(" %0d:%0d", gap, gaps[gap])};
      $display(
          "r1: %0d of %0d alternating bank-group READ pairs 2 clocks apart (at least 90%%), gaps%s",
          fast, pairs, text);
      if (pairs == 0 || fast * 10 < pairs * 9)
        tb_error($sformatf("only %0d of %0d alternating READ pairs at 2 clocks", fast, pairs));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================

  function automatic pdc_tb_test create_sys_test(string name, pdc_tb_env env);
    case (name)
      "target1": begin
        test_target1 t = new(env);
        return t;
      end
      "target2": begin
        test_target2 t = new(env);
        return t;
      end
      "target2_rmw": begin
        test_target2 t = new(env, 1);
        return t;
      end
      "target3": begin
        test_target3 t = new(env);
        return t;
      end
      "partial_race": begin
        test_partial_race t = new(env);
        return t;
      end
      "refresh_drain": begin
        test_refresh_drain t = new(env);
        return t;
      end
      "one_bank_group": begin
        test_one_bank_group t = new(env);
        return t;
      end
      "rd_dbi_switch": begin
        test_rd_dbi_switch t = new(env);
        return t;
      end
      "reset_inflight": begin
        test_reset_inflight t = new(env);
        return t;
      end
      "ref_idle": begin
        test_refresh_cadence t = new(env, "idle");
        return t;
      end
      "ref_traffic": begin
        test_refresh_cadence t = new(env, "traffic");
        return t;
      end
      "ref_postpone": begin
        test_refresh_cadence t = new(env, "postpone");
        return t;
      end
      "ref_idle_rank": begin
        test_ref_idle_rank t = new(env);
        return t;
      end
      "ref_after_act": begin
        test_ref_after_act t = new(env);
        return t;
      end
      "zqcs": begin
        test_zqcs t = new(env);
        return t;
      end
      "self_refresh": begin
        test_self_refresh t = new(env);
        return t;
      end
      "sr_refresh_count": begin
        test_sr_refresh_count t = new(env);
        return t;
      end
      "sr_pullin_credit": begin
        test_sr_pullin_credit t = new(env);
        return t;
      end
      "sr_abandon": begin
        test_sr_abandon t = new(env);
        return t;
      end
      "mrs_traffic": begin
        test_mrs_traffic t = new(env);
        return t;
      end
      "r10": begin
        test_r10 t = new(env);
        return t;
      end
      "r11": begin
        test_r11 t = new(env);
        return t;
      end
      "r2": begin
        test_r2 t = new(env);
        return t;
      end
      "r1": begin
        test_r1 t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
