// =============================================================================
// pdc_tb_tests_cfg.sv : random configurations and performance figures
// =============================================================================

package pdc_tb_cfg_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;
  import pdc_tb_tests_pkg::*;
  import pdc_tb_sys_tests_pkg::*;

  // ===========================================================================
  // Bursts by DRAM coordinates
  // ===========================================================================

  // A CAS on the DFI and a byte address of a transaction give the same key
  // for one burst. Rows follow the ACTs, so a CAS names its burst.
  class pdc_tb_burst_map;
    int unsigned open_row[int unsigned];

    function longint unsigned make_key(int unsigned rank, int unsigned bank_group,
                                       int unsigned bank, int unsigned row, int unsigned column);
      return {rank[0], bank_group[1:0], bank[1:0], row[15:0], column[9:3]};
    endfunction

    function longint unsigned address_key(longint unsigned addr);
      dram_location_t location = map_address(addr);
      return make_key(
          location.rank, location.bank_group, location.bank, location.row, location.column
      );
    endfunction

    function int unsigned bank_slot(dfi_record_t record);
      return record.rank * 16 + record.bank_group * 4 + record.bank;
    endfunction

    function void follow_row(dfi_record_t record);
      if (record.cmd == DfiAct) open_row[bank_slot(record)] = record.address & 32'hFFFF;
    endfunction

    function longint unsigned command_key(dfi_record_t record);
      int unsigned row = open_row.exists(bank_slot(record)) ? open_row[bank_slot(record)] : 0;
      return make_key(record.rank, record.bank_group, record.bank, row, record.address & 32'h3FF);
    endfunction

    // Every burst of every distinct line that a transaction touches
    function void transaction_keys(pdc_tb_txn txn, ref longint unsigned keys[$]);
      bit lines[longint unsigned];

      keys.delete();
      for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
        longint unsigned line = (txn.beat_addr(beat) & capacity_mask()) / LineBytes;
        if (lines.exists(line)) continue;
        lines[line] = 1;
        for (int unsigned burst = 0; burst < bursts_per_line(); burst++)
        keys.push_back(address_key(line * LineBytes + burst * build.burst_bytes));
      end
    endfunction
  endclass

  // ===========================================================================
  // Random legal configuration with mixed traffic
  // ===========================================================================

  class test_rand_config extends pdc_tb_sys_test;
    int unsigned drawn[string];
    string       drawn_order   [$];
    bit          dm_on;
    bit          read_dbi;
    int unsigned rt_port;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function void draw(string name, int unsigned value);
      drawn[name] = value;
      drawn_order.push_back(name);
    endfunction

    // Reset value up to spread above it, never below floor
    function int unsigned above(string name, int unsigned spread, int unsigned floor = 0);
      int unsigned low = reset_value(name);
      if (floor > low) low = floor;
      return low + $urandom_range(0, spread);
    endfunction

    // Either end of the range a quarter of the time each
    function int unsigned span(int unsigned low, int unsigned high);
      int unsigned choice = $urandom_range(0, 3);
      case (choice)
        0:       return low;
        1:       return high;
        default: return $urandom_range(low, high);
      endcase
    endfunction

    function int unsigned age_limit(string name);
      int unsigned choice = $urandom_range(0, 4);
      case (choice)
        0:       return 0;
        1:       return $urandom_range(1, 32);
        2:       return reset_value(name);
        3:       return $urandom_range(33, 1023);
        default: return $urandom_range(1024, 4095);
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Draw
    // -------------------------------------------------------------------------

    // MR0 CL, MR0 WR and MR2 CWL codes of the DDR4 standard, by code
    function void draw_configuration();
      int unsigned cl_codes[16] = '{9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 23, 17, 19, 21};
      int unsigned wr_codes[8] = '{10, 12, 14, 16, 18, 20, 24, 22};
      int unsigned cwl_codes[8] = '{9, 10, 11, 12, 14, 16, 18, 20};
      int unsigned cl = $urandom_range(15, 24);
      int unsigned cwl;
      int unsigned wr = 16 + 2 * $urandom_range(0, 4);
      int unsigned ccd_l = $urandom_range(6, 8);
      int unsigned ras;
      int unsigned rp;
      int unsigned rrd_s;
      int unsigned wtr_s;
      int unsigned rfc;
      int unsigned dllk;
      int unsigned wrdata = $urandom_range(1, 3);
      int unsigned cwl_choices[$];
      int unsigned mr0 = reset_value("MR0");
      int unsigned mr2 = reset_value("MR2");
      int unsigned mr5 = reset_value("MR5");
      int unsigned mr6 = reset_value("MR6");
      int unsigned high;

      // Map and data modes
      draw("MAP_MODE", $urandom_range(0, 2));
      dm_on    = $urandom_range(0, 1);
      read_dbi = $urandom_range(0, 1);

      // Latencies, each with its mode-register field
      foreach (cwl_codes[i]) begin
        if (cwl_codes[i] >= 11 && cwl_codes[i] < cl && cwl_codes[i] <= 16)
          cwl_choices.push_back(cwl_codes[i]);
      end
      cwl = cwl_choices[$urandom_range(0, cwl_choices.size()-1)];
      draw("T_CL", cl);
      draw("T_CWL", cwl);
      draw("T_WR", wr);
      draw("T_RTP", wr / 2);
      draw("T_CCD_L", ccd_l);
      draw("T_CCD_S", above("T_CCD_S", 1));
      foreach (cl_codes[i]) begin
        if (cl_codes[i] == cl) mr0 = (mr0 & ~32'h74) | ((i >> 1) << 4) | ((i & 1) << 2);
      end
      foreach (wr_codes[i]) begin
        if (wr_codes[i] == wr) mr0 = (mr0 & ~32'hE00) | (i << 9);
      end
      foreach (cwl_codes[i]) begin
        if (cwl_codes[i] == cwl) mr2 = (mr2 & ~32'h38) | (i << 3);
      end
      mr5 = (mr5 & ~32'h1C00) | (dm_on ? pdc_sw_mr5_dm() : pdc_sw_mr5_wr_dbi()) |
          (read_dbi ? pdc_sw_mr5_rd_dbi() : 0);
      mr6 = (mr6 & ~32'h1C00) | ((ccd_l - 4) << 10);
      draw("MR0", mr0);
      draw("MR2", mr2);
      draw("MR5", mr5);
      draw("MR6", mr6);

      // Bank and bank group timing
      ras   = above("T_RAS", 8);
      rp    = above("T_RP", 4);
      rrd_s = above("T_RRD_S", 2);
      wtr_s = above("T_WTR_S", 2);
      draw("T_RCD", above("T_RCD", 5));
      draw("T_RP", rp);
      draw("T_RAS", ras);
      draw("T_RC", above("T_RC", 4, ras + rp));
      draw("T_RRD_S", rrd_s);
      draw("T_RRD_L", above("T_RRD_L", 2, rrd_s));
      draw("T_FAW", above("T_FAW", 8, 4 * rrd_s));
      draw("T_WTR_S", wtr_s);
      draw("T_WTR_L", above("T_WTR_L", 2, wtr_s));
      draw("T_RTRS", above("T_RTRS", 2));

      // Refresh, calibration and power-up waits. tREFI resets to its largest
      // legal value, so it is drawn below the reset value to refresh more.
      rfc  = above("T_RFC", 40);
      dllk = above("T_DLLK", 32);
      draw("T_RFC", rfc);
      draw("T_REFI", $urandom_range(reset_value("T_REFI") / 2, reset_value("T_REFI")));
      draw("T_XPR", above("T_XPR", 16, rfc + 11));
      draw("T_XS", above("T_XS", 16, rfc + 11));
      draw("T_MRD", above("T_MRD", 2));
      draw("T_MOD", above("T_MOD", 4));
      draw("T_ZQINIT", above("T_ZQINIT", 64));
      draw("T_ZQCS", above("T_ZQCS", 32));
      draw("T_DLLK", dllk);
      draw("T_XSDLL", above("T_XSDLL", 16, dllk));
      draw("T_CKESR", above("T_CKESR", 2));
      draw("REF_POSTPONE", span(1, 8));
      draw("REF_PULLIN", span(0, 8));
      draw("ZQCS_INTERVAL", $urandom_range(0, 1) ? $urandom_range(0, 4) : $urandom_range(5, 255));

      // PHY latencies follow CL and CWL as the reset set does
      draw("DFI_RDDATA_EN", cl - 2);
      draw("DFI_WRDATA", wrdata);
      draw("DFI_WRLAT", cwl - wrdata);

      // Scheduler. RT_RESERVE stays below the last value that leaves one
      // best-effort line room, which rt_reserve_edge runs on its own.
      high    = span(2, build.queue_depth);
      rt_port = $urandom_range(0, build.ports - 1);
      draw("WQ_HIGH", high);
      draw("WQ_LOW", span(1, high - 1));
      draw("RD_AGE_LIMIT", age_limit("RD_AGE_LIMIT"));
      draw("WR_AGE_LIMIT", age_limit("WR_AGE_LIMIT"));
      draw("RT_PORT", ($urandom_range(0, 1) ? pdc_sw_rt_port_en() : 0) | rt_port);
      draw("RT_RESERVE", span(0, build.queue_depth - bursts_per_line() - 1));
      draw("RT_MAX_LINES", span(2, build.buffer_lines));
    endfunction

    function void print_configuration();
      string text = "";
      int    column = 0;

      tb_info($sformatf(
              "rand_config: map mode %0d, %s, read DBI %s",
              drawn["MAP_MODE"],
              dm_on ? string'("DM on") : string'("DM off with write DBI"),
              read_dbi ? string'("on") : string'("off")
              ));
      foreach (drawn_order[i]) begin
        text = {text, $sformatf("  %-14s %6d", drawn_order[i], drawn[drawn_order[i]])};
        column++;
        if (column == 4 || i == drawn_order.size() - 1) begin
          tb_info($sformatf("rand_config:%s", text));
          text   = "";
          column = 0;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------

    virtual task run();
      pdc_tb_traffic traffic;
      int unsigned   count = 300 * build.ports + 400;

      draw_configuration();
      print_configuration();

      // Static registers and images go in before START. The watermarks are
      // written after init, low first, so that no write meets the other's rule.
      foreach (drawn[name]) begin
        if (name != "WQ_HIGH" && name != "WQ_LOW") env.overrides[name] = drawn[name];
      end
      start_up(1, 1);
      env.reg_write("WQ_LOW", 1);
      env.reg_write("WQ_HIGH", drawn["WQ_HIGH"]);
      env.reg_write("WQ_LOW", drawn["WQ_LOW"]);
      expect_mode((dm_on ? 32'h1 : 32'h2) | (read_dbi ? 32'h4 : 32'h0));

      traffic = new_traffic();
      set_backpressure($urandom_range(0, 30), $urandom_range(0, 50));
      foreach (env.axi[p]) env.axi[p].w_after_aw = $urandom_range(0, 1);
      random_traffic(traffic, count, (1 << build.ports) - 1);

      $display(
          "rand_config: %0d transactions, %0d READ, %0d WRITE, %0d REF, %0d ZQCS, %0d bursts checked",
          count, count_commands(DfiRd), count_commands(DfiWr), count_commands(DfiRef),
          count_commands(DfiZqcs), env.scoreboard.checked_bursts);
    endtask
  endclass

  // ===========================================================================
  // Best-effort waits against the age limits
  // ===========================================================================

  // Target 2 traffic, with every best-effort burst timed at the pins from its
  // AR or B to its CAS on the DFI. The printout splits each wait at the pins:
  // the AR or AW held by ready, the time before the queue (AW to B for a
  // write, and for a read the bursts accepted but not yet read, against the
  // admission level), the time in the queue and the read return.
  class test_be_wait extends test_target2;
    localparam int unsigned RtPort = 0;
    localparam int unsigned OrderSlack = 64;

    pdc_tb_burst_map burst_map;
    bit              watching;
    int unsigned     dfi_next;
    pdc_tb_txn       read_owner[longint unsigned]               [$];
    bit              read_first[longint unsigned]               [$];
    longint unsigned read_command[longint unsigned]             [$];
    longint unsigned write_since[longint unsigned]              [$];
    pdc_tb_txn       write_owner[longint unsigned]              [$];
    int unsigned     written_early[longint unsigned];
    longint unsigned write_worst;
    string           write_case;
    int unsigned     writes_timed;

    // Split of the waits, by part
    pdc_tb_txn       shown_read                      [MaxPorts];
    pdc_tb_txn       shown_write                     [MaxPorts];
    longint unsigned shown_since                     [MaxPorts] [2];
    longint unsigned held_read[longint unsigned];
    longint unsigned held_write[longint unsigned];
    longint unsigned part_sum[string];
    longint unsigned part_max[string];
    longint unsigned part_count[string];
    longint          reads_open;
    longint          reads_open_sum;
    longint          writes_queued_sum;
    longint unsigned clocks_watched;

    // Row hits of young writes served while an expired write of the bank waits
    bit              order_check;
    int unsigned     order_limit;
    bit              bank_used[int unsigned];
    int unsigned     writers[longint unsigned];
    int unsigned     overtaken;
    string           overtaken_case;

    function new(pdc_tb_env env, bit order_check = 0);
      super.new(env, 0);
      burst_map        = new();
      this.order_check = order_check;
    endfunction

    // -------------------------------------------------------------------------
    // Pin records
    // -------------------------------------------------------------------------

    function void add_part(string part, longint unsigned clocks);
      if (!part_sum.exists(part)) begin
        part_sum[part]   = 0;
        part_max[part]   = 0;
        part_count[part] = 0;
      end
      part_sum[part] += clocks;
      part_count[part]++;
      if (clocks > part_max[part]) part_max[part] = clocks;
    endfunction

    function string part_text(string part);
      if (!part_count.exists(part)) return $sformatf("%s none", part);
      return $sformatf(
          "%s mean %0d max %0d", part, part_sum[part] / part_count[part], part_max[part]
      );
    endfunction

    function longint unsigned handshake_key(pdc_tb_txn txn);
      return (longint'(txn.port) << 40) | txn.addr_cycle;
    endfunction

    function longint unsigned held(pdc_tb_txn txn);
      longint unsigned key = handshake_key(txn);
      if (txn.write) return held_write.exists(key) ? held_write[key] : 0;
      return held_read.exists(key) ? held_read[key] : 0;
    endfunction

    // The clock in which each port first presented its current AR and AW
    function void follow_valid();
      foreach (env.axi[p]) begin
        pdc_tb_txn read = env.axi[p].ar_current;
        pdc_tb_txn write = env.axi[p].aw_current;
        if (read != null && read != shown_read[p]) begin
          shown_read[p]     = read;
          shown_since[p][0] = cycle;
        end
        if (write != null && write != shown_write[p]) begin
          shown_write[p]    = write;
          shown_since[p][1] = cycle;
        end
        if (write != null && write.addr_accepted && !held_write.exists(handshake_key(write))) begin
          longint unsigned bursts[$];
          held_write[handshake_key(write)] = write.addr_cycle - shown_since[p][1];
          burst_map.transaction_keys(write, bursts);
          foreach (bursts[i]) begin
            if (!writers.exists(bursts[i])) writers[bursts[i]] = 0;
            writers[bursts[i]]++;
          end
        end
      end
    endfunction

    // Later lines of a long read also wait for read-buffer room in the port,
    // so only the bursts of the first line are timed
    function void take_read(pdc_tb_txn txn);
      longint unsigned bursts[$];
      longint unsigned clocks = (txn == shown_read[txn.port]) ?
          txn.addr_cycle - shown_since[txn.port][0] : 0;

      held_read[handshake_key(txn)] = clocks;
      if (txn.port != RtPort) add_part("AR held", clocks);
      burst_map.transaction_keys(txn, bursts);
      reads_open += bursts.size();
      foreach (bursts[i]) begin
        read_owner[bursts[i]].push_back(txn);
        read_first[bursts[i]].push_back(i < bursts_per_line());
      end
    endfunction

    // A WRITE may reach the DFI before its B is seen, which counts as no wait
    function void take_write(pdc_tb_txn txn);
      longint unsigned bursts                   [$];
      longint unsigned key = handshake_key(txn);

      if (held_write.exists(key)) add_part("AW held", held_write[key]);
      add_part("AW to B", txn.response_cycle - txn.addr_cycle);
      burst_map.transaction_keys(txn, bursts);
      foreach (bursts[i]) begin
        if (written_early.exists(bursts[i]) && written_early[bursts[i]] > 0) begin
          written_early[bursts[i]]--;
          writes_timed++;
        end else begin
          write_since[bursts[i]].push_back(txn.response_cycle);
          write_owner[bursts[i]].push_back(txn);
        end
      end
    endfunction

    // A write is surely expired once WR_AGE_LIMIT has passed since its B, and
    // surely not while less than that has passed since its AW. OrderSlack
    // allows for the pick pipeline and the current run of the open row. Only
    // bursts written by one AW so far are compared, because the WRITEs of a
    // burst with several writers pair with their B only by order.
    function void check_order(dfi_record_t record, longint unsigned key, pdc_tb_txn owner,
                              bit row_hit);
      if (!row_hit || writers[key] != 1 || record.cycle - owner.addr_cycle >= order_limit) return;
      foreach (write_since[other]) begin
        if (other == key || write_since[other].size() == 0 || (other >> 23) != (key >> 23) ||
            writers[other] != 1)
          continue;
        if (write_since[other][0] + order_limit + OrderSlack >= record.cycle) continue;
        if (overtaken == 0)
          overtaken_case = $sformatf(
              "WRITE at %0d, a row hit of %s (AW at %0d), while a write answered at %0d waited in the bank",
              record.cycle,
              owner.describe(),
              owner.addr_cycle,
              write_since[other][0]
          );
        overtaken++;
        return;
      end
    endfunction

    // One write per line is queued at a time, so WRITEs pair with B in order
    function void take_command(dfi_record_t record);
      longint unsigned key;
      longint unsigned since;
      int unsigned     bank;
      bit              row_hit;

      burst_map.follow_row(record);
      bank = burst_map.bank_slot(record);
      if (record.cmd == DfiAct) bank_used[bank] = 0;
      if (!(record.cmd inside {DfiRd, DfiWr})) return;
      row_hit         = bank_used.exists(bank) && bank_used[bank];
      bank_used[bank] = 1;
      key             = burst_map.command_key(record);
      if (record.cmd == DfiRd) begin
        reads_open--;
        read_command[key].push_back(record.cycle);
      end else if (write_since.exists(key) && write_since[key].size() > 0) begin
        pdc_tb_txn owner = write_owner[key].pop_front();
        since = write_since[key].pop_front();
        check_order(record, key, owner, row_hit);
        if (record.cycle > since && record.cycle - since > write_worst) begin
          longint unsigned owner_held = held(owner);
          write_worst = record.cycle - since;
          write_case = $sformatf(
              "%s, AW at %0d after %0d clocks held, B at %0d, WRITE at %0d",
              owner.describe(),
              owner.addr_cycle,
              owner_held,
              since,
              record.cycle
          );
        end
        if (record.cycle > since) add_part("B to WRITE", record.cycle - since);
        else add_part("B to WRITE", 0);
        writes_timed++;
      end else begin
        written_early[key] = written_early.exists(key) ? written_early[key] + 1 : 1;
      end
    endfunction

    function void collect();
      follow_valid();
      foreach (env.axi[p]) begin
        while (env.axi[p].accepted_reads.size() > 0) begin
          take_read(env.axi[p].accepted_reads.pop_front());
        end
        while (env.axi[p].answered_writes.size() > 0) begin
          take_write(env.axi[p].answered_writes.pop_front());
        end
      end
      while (dfi_next < dfi_log.size()) begin
        take_command(dfi_log[dfi_next]);
        dfi_next++;
      end
      if (traffic_on) begin
        reads_open_sum += reads_open;
        writes_queued_sum += waiting(write_since);
        clocks_watched++;
      end
    endfunction

    task watch();
      while (watching) begin
        @(negedge env.sys.clk);
        #2ps;
        collect();
      end
    endtask

    function int unsigned waiting(longint unsigned since[longint unsigned][$]);
      int unsigned total = 0;
      foreach (since[key]) total += since[key].size();
      return total;
    endfunction

    // Reads of one burst from several ports are told apart only by time. Each
    // READ goes to a read accepted before it and answered after it, the one
    // answered first, which pairs every READ whenever a pairing exists.
    function longint unsigned pair_reads(output int unsigned timed, output int unsigned unmatched,
                                         output string worst_case);
      longint unsigned worst = 0;

      timed      = 0;
      unmatched  = 0;
      worst_case = "none";
      foreach (read_command[key]) begin
        pdc_tb_txn owners[$] = read_owner.exists(key) ? read_owner[key] : '{};
        bit        used  [$];

        foreach (owners[i]) used.push_back(0);
        foreach (read_command[key][c]) begin
          longint unsigned at = read_command[key][c];
          int              best = -1;
          foreach (owners[i]) begin
            if (used[i] || owners[i].addr_cycle >= at || owners[i].response_cycle <= at) continue;
            if (best < 0 || owners[i].response_cycle < owners[best].response_cycle) best = i;
          end
          if (best < 0) begin
            unmatched++;
            continue;
          end
          used[best] = 1;
          if (owners[best].port == RtPort || !read_first[key][best]) continue;
          timed++;
          add_part("AR to READ", at - owners[best].addr_cycle);
          add_part("READ to last beat", owners[best].response_cycle - at);
          if (at - owners[best].addr_cycle > worst) begin
            longint unsigned owner_held = held(owners[best]);
            worst = at - owners[best].addr_cycle;
            worst_case = $sformatf(
                "%s, AR at %0d after %0d clocks held, READ at %0d, last beat at %0d",
                owners[best].describe(),
                owners[best].addr_cycle,
                owner_held,
                at,
                owners[best].response_cycle
            );
          end
        end
        foreach (used[i]) if (!used[i]) unmatched++;
      end
      foreach (read_owner[key]) if (!read_command.exists(key)) unmatched += read_owner[key].size();
      return worst;
    endfunction

    // -------------------------------------------------------------------------
    // One run
    // -------------------------------------------------------------------------

    task measure(string label, int unsigned read_limit, int unsigned write_limit,
                 output longint unsigned read_result, output longint unsigned write_result);
      longint unsigned started;
      longint unsigned limit;
      int unsigned     refreshes;
      longint unsigned rt_max;
      longint unsigned read_worst;
      int unsigned     reads_timed;
      int unsigned     unmatched;
      int unsigned     unwritten;
      string           worst_case;
      string           reads_split;
      string           writes_split;
      int unsigned     admission;

      // Every run starts its traffic from the test seed
      void'($urandom(env.seed));
      phy_read_at_bound();
      env.overrides["RD_AGE_LIMIT"] = read_limit;
      env.overrides["WR_AGE_LIMIT"] = write_limit;
      start_up(1, 1);

      read_owner.delete();
      read_first.delete();
      read_command.delete();
      write_since.delete();
      write_owner.delete();
      written_early.delete();
      burst_map.open_row.delete();
      held_read.delete();
      held_write.delete();
      part_sum.delete();
      part_max.delete();
      part_count.delete();
      foreach (shown_read[p]) begin
        shown_read[p]  = null;
        shown_write[p] = null;
      end
      bank_used.delete();
      writers.delete();
      overtaken         = 0;
      overtaken_case    = "none";
      order_limit       = write_limit;
      reads_open        = 0;
      reads_open_sum    = 0;
      writes_queued_sum = 0;
      clocks_watched    = 0;
      dfi_next          = 0;
      write_worst       = 0;
      write_case        = "none";
      writes_timed      = 0;
      foreach (env.axi[p]) env.axi[p].keep_history = 1;
      watching = 1;
      fork
        watch();
      join_none

      saturate(started, refreshes);

      // Queued writes go out once no read waits
      limit = cycle + 4000;
      while (cycle < limit && waiting(write_since) > 0) @(negedge env.sys.clk);
      watching = 0;
      wait_clocks(2);
      foreach (env.axi[p]) env.axi[p].keep_history = 0;

      read_worst = pair_reads(reads_timed, unmatched, worst_case);
      rt_max     = env.scoreboard.stats[RtPort].latency_max;
      $display(
          "be_wait: %s limits (read %0d, write %0d): worst read wait %0d clocks, worst write wait %0d clocks, %0d reads and %0d writes timed, real-time max %0d (limit %0d), %0d refreshes",
          label, read_limit, write_limit, read_worst, write_worst, reads_timed, writes_timed,
          rt_max, RtBound, refreshes);
      reads_split = {
        part_text("AR held"), ", ", part_text("AR to READ"), ", ", part_text("READ to last beat")
      };
      writes_split = {
        part_text("AW held"), ", ", part_text("AW to B"), ", ", part_text("B to WRITE")
      };
      admission = build.queue_depth - reset_value("RT_RESERVE") - bursts_per_line();
      $display("be_wait: %s limits split of best-effort reads: %s", label, reads_split);
      $display("be_wait: %s limits split of best-effort writes: %s", label, writes_split);
      $display(
          "be_wait: %s limits under traffic: %0.1f read bursts accepted and not yet read, admission of a best-effort line up to %0d; %0.1f written bursts answered and not yet written, queue depth %0d",
          label, real'(reads_open_sum) / real'(clocks_watched), admission,
          real'(writes_queued_sum) / real'(clocks_watched), build.queue_depth);
      $display(
          "be_wait: %s limits: %0d WRITEs of young row hits while an expired write of their bank waited",
          label, overtaken);
      tb_info($sformatf("%s limits: longest read wait %s", label, worst_case));
      tb_info($sformatf("%s limits: longest write wait %s", label, write_case));
      if (overtaken != 0) tb_info($sformatf("%s limits: first %s", label, overtaken_case));
      if (order_check && overtaken != 0)
        tb_error($sformatf(
                 "%s limits: %0d young row hits went ahead of an expired write of their bank",
                 label,
                 overtaken
                 ));
      if (rt_max > RtBound)
        tb_error($sformatf(
                 "%s limits: real-time read latency %0d above the bound of %0d clocks",
                 label,
                 rt_max,
                 RtBound
                 ));
      if (refreshes < 4) tb_error($sformatf("%s limits: only %0d refreshes", label, refreshes));
      if (unmatched != 0)
        tb_error($sformatf("%s limits: %0d READs and read bursts left unpaired", label, unmatched));
      unwritten = waiting(write_since);
      if (unwritten != 0)
        tb_error($sformatf(
                 "%s limits: %0d written bursts without a WRITE 4000 clocks after the traffic",
                 label,
                 unwritten
                 ));
      read_result  = read_worst;
      write_result = write_worst;
    endtask

    virtual task run();
      longint unsigned read_reset;
      longint unsigned write_reset;
      longint unsigned read_short;
      longint unsigned write_short;
      longint unsigned read_long;
      longint unsigned write_long;

      measure("reset", reset_value("RD_AGE_LIMIT"), reset_value("WR_AGE_LIMIT"), read_reset,
              write_reset);
      measure("shortest", 0, 0, read_short, write_short);
      measure("maximum", 4095, 4095, read_long, write_long);
      $display(
          "be_wait: worst read wait %0d / %0d / %0d clocks, worst write wait %0d / %0d / %0d clocks (reset / shortest / maximum limits)",
          read_reset, read_short, read_long, write_reset, write_short, write_long);
      if (read_short > read_long)
        tb_error($sformatf(
                 "worst read wait %0d clocks at the shortest age limits, %0d at the maximum",
                 read_short,
                 read_long
                 ));
      if (write_short > write_long)
        tb_error($sformatf(
                 "worst write wait %0d clocks at the shortest age limits, %0d at the maximum",
                 write_short,
                 write_long
                 ));
    endtask
  endclass

  // ===========================================================================
  // Write throughput beside a same-line rewriter
  // ===========================================================================

  class test_write_hold_stream extends pdc_tb_sys_test;
    longint unsigned next_line;
    longint unsigned stream_base;
    longint unsigned hold_line;
    int unsigned     stream_port;
    int unsigned     hold_port;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    // The rewriter sends narrow or partial writes inside its one line
    virtual function pdc_tb_txn next_txn(int unsigned port);
      pdc_tb_txn txn;

      if (port != hold_port) begin
        txn = line_txn(1, port, stream_base + next_line * LineBytes, int'(next_line % 4));
        next_line++;
        return txn;
      end
      txn = line_txn(1, port, hold_line, $urandom_range(0, 3));
      if ($urandom_range(0, 1)) begin
        txn.size = $urandom_range(0, $clog2(build.bus_bytes) - 1);
        txn.len  = 0;
        txn.addr = hold_line + (($urandom_range(0, LineBytes - 1) >> txn.size) << txn.size);
        fill_data(txn, 0);
      end else begin
        fill_data(txn, 1);
      end
      return txn;
    endfunction

    // Lines answered on a port over a window, per 1000 clocks
    task rate(int unsigned port_a, int unsigned port_b, longint unsigned window, output real rate_a,
              output real rate_b);
      int unsigned b_start_a = b_handshakes[port_a];
      int unsigned b_start_b = b_handshakes[port_b];
      wait_clocks(window);
      rate_a = 1000.0 * real'(b_handshakes[port_a] - b_start_a) / real'(window);
      rate_b = 1000.0 * real'(b_handshakes[port_b] - b_start_b) / real'(window);
    endtask

    virtual task run();
      longint unsigned window;
      real             alone;
      real             beside;
      real             hold_rate;
      real             unused;
      real             loss;

      if (build.ports < 2) begin
        tb_error("write_hold_stream needs two ports");
        return;
      end
      start_up(1, 1);
      hold_port   = 0;
      stream_port = 1;
      stream_base = 64'h100_0000;
      hold_line   = 64'h8_0040;
      next_line   = 0;
      window      = 3 * refresh_period / 2;
      set_backpressure(0, 0);
      env.axi[stream_port].max_writes = 16;
      env.axi[hold_port].max_writes   = 4;

      start_traffic(1 << stream_port, 16);
      wait_clocks(500);
      rate(stream_port, hold_port, window, alone, unused);

      start_traffic(1 << hold_port, 4);
      wait_clocks(500);
      rate(stream_port, hold_port, window, beside, hold_rate);
      stop_traffic();

      // Window edges and refresh phase move the figures by a little, so 2
      // percent of the lone rate is allowed on top
      loss = alone - beside;
      $display(
          "write_hold_stream: streaming port %0.1f lines per 1000 clocks alone, %0.1f beside the rewriter, rewriter %0.1f, loss %0.1f",
          alone, beside, hold_rate, loss);
      if (loss > hold_rate + 0.02 * alone)
        tb_error($sformatf(
                 "streaming writes fell by %0.1f lines per 1000 clocks, the rewriter took %0.1f",
                 loss,
                 hold_rate
                 ));
    endtask
  endclass

  // ===========================================================================
  // WRITEs against the write watermark
  // ===========================================================================

  // Reads saturate one region while one port writes distinct lines of
  // another, so no write is urgent, and the age limits are at their maximum.
  class test_wr_watermark extends pdc_tb_sys_test;
    localparam int unsigned BLagClocks = 3;
    localparam int unsigned ReadsWaiting = 4;

    int unsigned     writer;
    int unsigned     high;
    int unsigned     low;
    longint unsigned next_write;
    longint unsigned write_base;
    bit              writing;

    // Pin counts per clock, in bursts
    longint          b_bursts[longint unsigned];
    longint          ar_bursts[longint unsigned];
    longint          ar_total;
    int unsigned     b_start;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual function pdc_tb_txn next_txn(int unsigned port);
      longint unsigned line = $urandom_range(0, 16383);
      return line_txn(0, port, line * LineBytes, $urandom_range(0, 3));
    endfunction

    // Distinct lines spread over banks and rows
    task write_feed();
      while (writing) begin
        longint unsigned line = (next_write * 64'h9E3) & 64'hF_FFFF;
        env.axi[writer].send(line_txn(1, writer, write_base + line * LineBytes, 0));
        next_write++;
        wait_clocks($urandom_range(6, 24));
      end
    endtask

    task count_reads();
      while (writing) begin
        @(negedge env.sys.clk);
        #2ps;
        foreach (env.axi[p]) begin
          while (env.axi[p].accepted_reads.size() > 0) begin
            void'(env.axi[p].accepted_reads.pop_front());
            ar_total += bursts_per_line();
          end
          env.axi[p].answered_writes.delete();
        end
      end
    endtask

    virtual task run();
      longint unsigned bound;
      longint unsigned sample;
      longint unsigned last;
      longint          writes = 0;
      longint          reads = 0;
      longint unsigned reached = 0;
      longint unsigned worst_start = 0;
      int unsigned     drains = 0;
      int unsigned     skipped = 0;
      longint          queued_min = 1 << 20;
      longint          queued_max = 0;
      int unsigned     checked = 0;
      bit              write_mode = 0;
      int unsigned     next_record = 0;
      longint unsigned drain_cycles         [$];
      longint          drain_writes         [$];
      longint          drain_reads          [$];

      if (build.ports < 2) begin
        tb_error("wr_watermark needs two ports");
        return;
      end

      // Refresh stays off, so no maintenance window falls between the
      // watermark and the first WRITE
      env.overrides["RD_AGE_LIMIT"] = 4095;
      env.overrides["WR_AGE_LIMIT"] = 4095;
      env.overrides["RT_PORT"]      = 0;
      env.overrides["RT_RESERVE"]   = 0;
      start_up(0, 0);
      high = $urandom_range(4, build.queue_depth - 2);
      if (high == reset_value("WQ_HIGH")) high--;
      low = $urandom_range(1, high - 1);
      env.reg_write("WQ_LOW", 1);
      env.reg_write("WQ_HIGH", high);
      env.reg_write("WQ_LOW", low);

      // tRAS, tRP, tFAW and tRCD to prepare a bank, RL + 6 - CWL for the turn
      // to writes, and four clocks of pick and DFI registers
      bound = (env.programmed["T_RAS"] + env.programmed["T_RP"] + env.programmed["T_FAW"] +
               env.programmed["T_RCD"] + env.programmed["T_CL"] + 6 - env.programmed["T_CWL"] + 1) /
          2 + 4;
      tb_info(
          $sformatf(
          "wr_watermark: WQ_HIGH %0d, WQ_LOW %0d, first WRITE within %0d clocks", high, low, bound
          ));

      writer     = build.ports - 1;
      write_base = 64'd1 << (build.capacity_bits - 1);
      set_backpressure(0, 0);
      foreach (env.axi[p]) begin
        env.axi[p].max_reads    = 16;
        env.axi[p].keep_history = 1;
      end
      env.axi[writer].max_reads = 0;
      ar_total                  = 0;
      b_start                   = b_handshakes[writer];
      writing                   = 1;
      fork
        write_feed();
        count_reads();
      join_none
      start_traffic(((1 << build.ports) - 1) & ~(1 << writer), 20);

      // One sample per clock: commands of the clock just ended, then the B
      // and AR counts of that clock
      last = cycle + 14000;
      while (cycle < last) begin
        @(negedge env.sys.clk);
        #3ps;
        sample            = cycle - 1;
        b_bursts[sample]  = longint'(b_handshakes[writer] - b_start) * bursts_per_line();
        ar_bursts[sample] = ar_total;

        for (; next_record < dfi_log.size(); next_record++) begin
          dfi_record_t record = dfi_log[next_record];
          if (record.cmd == DfiRd) begin
            reads++;
            write_mode = 0;
          end else if (record.cmd == DfiWr) begin
            if (!write_mode) begin
              drain_cycles.push_back(record.cycle);
              drain_writes.push_back(writes);
              drain_reads.push_back(reads);
              if (reached != 0 && record.cycle - reached > worst_start)
                worst_start = record.cycle - reached;
              reached = 0;
            end
            writes++;
            write_mode = 1;
          end
        end

        // Drain starts whose B counts are complete
        while (drain_cycles.size() > 0 && drain_cycles[0] + BLagClocks <= sample) begin
          longint unsigned at = drain_cycles.pop_front();
          longint          writes_before = drain_writes.pop_front();
          longint          reads_before = drain_reads.pop_front();
          longint          queued;
          bit              reads_waiting;

          if (!b_bursts.exists(at + BLagClocks) || !ar_bursts.exists(at)) continue;
          queued        = b_bursts[at+BLagClocks] - writes_before;
          reads_waiting = ar_bursts[at] > reads_before + ReadsWaiting;

          drains++;
          if (!reads_waiting) begin
            skipped++;
            continue;
          end
          checked++;
          if (queued < queued_min) queued_min = queued;
          if (queued > queued_max) queued_max = queued;
          if (queued < high)
            tb_error($sformatf(
                     "first WRITE of a drain at %0d with %0d writes queued, WQ_HIGH %0d",
                     at,
                     queued,
                     high
                     ));
        end

        // Writes at the watermark with reads waiting must start a drain
        if (!write_mode && b_bursts[sample] - writes >= high &&
            ar_bursts[sample] > reads + ReadsWaiting) begin
          if (reached == 0) reached = sample;
          if (sample - reached == bound + 1) begin
            tb_error($sformatf(
                     "%0d writes queued since %0d and no WRITE within %0d clocks",
                     b_bursts[sample] - writes,
                     reached,
                     bound
                     ));
          end
        end else if (!write_mode) begin
          reached = 0;
        end
      end
      writing = 0;
      stop_traffic();
      foreach (env.axi[p]) env.axi[p].keep_history = 0;

      $display(
          "wr_watermark: WQ_HIGH %0d WQ_LOW %0d, %0d drains (%0d checked, %0d without waiting reads), writes queued at the first WRITE %0d to %0d, first WRITE at most %0d clocks after the watermark (bound %0d)",
          high, low, drains, checked, skipped, queued_min, queued_max, worst_start, bound);
      if (checked < 3) tb_error($sformatf("only %0d drains started with reads waiting", checked));
    endtask
  endclass

  // ===========================================================================
  // Real-time reserve at its edge
  // ===========================================================================

  // With RT_RESERVE at queue depth less one line, the best-effort ports keep
  // room for exactly one line, with the real-time class on and off.
  class test_rt_reserve_edge extends pdc_tb_sys_test;
    localparam int unsigned ReadTimeout = 2000;

    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task timed_read(int unsigned port, longint unsigned addr, string label, output bit done);
      pdc_tb_txn       txn = line_txn(0, port, addr, 0);
      longint unsigned started = cycle;

      env.axi[port].send(txn);
      while (!txn.response_done && cycle - started < ReadTimeout) @(negedge env.sys.clk);
      done = txn.response_done;
      if (!done)
        tb_error($sformatf(
                 "%s: read of port %0d not answered in %0d clocks with RT_RESERVE %0d",
                 label,
                 port,
                 ReadTimeout,
                 build.queue_depth - bursts_per_line()
                 ));
    endtask

    virtual task run();
      int unsigned reserve = build.queue_depth - bursts_per_line();
      int unsigned answered = 0;
      int unsigned sent = 0;

      for (int enable = 1; enable >= 0; enable--) begin
        int unsigned best_effort = (enable == 1) ? port_of(1) : 0;
        string       label = (enable == 1) ? "class on" : "class off";
        bit          done = 1;

        // A single-port build has no best-effort port while the class is on
        if (enable == 1 && build.ports < 2) continue;
        env.overrides["RT_PORT"]    = (enable == 1) ? pdc_sw_rt_port_en() : 0;
        env.overrides["RT_RESERVE"] = reserve;
        start_up(1, 1);
        set_backpressure(0, 0);
        for (int i = 0; i < 8 && done; i++) begin
          timed_read(best_effort, 64'h1_0000 + i * 64'h1040, label, done);
          sent++;
          answered += done;
        end
        if (enable == 1 && done) begin
          timed_read(0, 64'h2_0000, label, done);
          sent++;
          answered += done;
        end
      end
      $display("rt_reserve_edge: RT_RESERVE %0d of %0d entries, %0d of %0d line reads answered",
               reserve, build.queue_depth, answered, sent);
    endtask
  endclass

  // ===========================================================================
  // Real-time stream holding one bank
  // ===========================================================================

  // The real-time port keeps its lines in flight to one bank while another
  // port sends single reads and writes to other rows of that bank, one at a
  // time. A last phase streams to a neighbouring bank instead. Refresh is off
  // and the run ends before eight refreshes are owed, so no maintenance falls
  // inside a wait.
  class test_rt_bank_stream extends pdc_tb_sys_test;
    localparam int unsigned RtPort = 0;
    localparam int unsigned AgeLimit = 32;
    localparam int unsigned RtBankGroup = 0;
    localparam int unsigned RtBank = 1;
    localparam int unsigned RtRow = 16'h0200;
    localparam int unsigned BeRow = 16'h0300;
    localparam int unsigned BeRequests = 6;
    localparam int unsigned PhyReadLatency = 10;

    pdc_tb_burst_map burst_map;
    int unsigned     best_effort;
    int unsigned     rt_lines;
    int unsigned     rt_bank;
    int unsigned     rt_rows;
    int unsigned     rt_next;
    bit              streaming;
    bit              paused;
    bit              watching;
    int unsigned     dfi_next;
    longint unsigned write_cycles[longint unsigned]    [$];
    int unsigned     rt_reads;
    longint unsigned wait_bound                    [2];
    longint unsigned worst_read;
    longint unsigned worst_write;
    int unsigned     late;

    function new(pdc_tb_env env);
      super.new(env);
      burst_map = new();
    endfunction

    // Best-effort wait bound in controller clocks, from the AR or AW
    // handshake to the last beat of a read or the last WRITE of a write. In
    // memory clocks it adds 8 for admission, pick and DFI register, the W
    // beats of a line and the age limit. The request is then the only expired
    // best-effort request of its direction, except that a read can sit behind
    // the RT_MAX_LINES older real-time lines in flight. Once it is the oldest
    // expired request, 2 x RT_MAX_LINES real-time lines of its bank can still
    // go first, and a write gets its write turn within them. Every real-time
    // line prepares the bank (tRAS + tRP + tFAW + tRCD) and issues its CASes
    // at tCCD_L. The request's own service adds 4 for offer and grant, one
    // preparation, the read-to-write turn of a write, its CASes and the read
    // return (trddata_en + tphy_rdlat + 4 + 2).
    function longint unsigned derive_bound(bit write);
      longint unsigned prepare = env.programmed["T_RAS"] + env.programmed["T_RP"] +
          env.programmed["T_FAW"] + env.programmed["T_RCD"];
      longint unsigned cas = bursts_per_line() * env.programmed["T_CCD_L"];
      longint unsigned read_to_write = env.programmed["T_CL"] + 6 - env.programmed["T_CWL"];
      longint unsigned read_return = env.programmed["DFI_RDDATA_EN"] + PhyReadLatency + 4 + 2;
      longint unsigned rt_ahead = write ? 2 * rt_lines : 3 * rt_lines;
      longint unsigned service = 4 + prepare + cas + (write ? read_to_write : read_return);
      longint unsigned memory_clocks = 8 + 2 * (LineBytes / build.bus_bytes) + 2 * AgeLimit +
          rt_ahead * (prepare + cas) + service;
      return (memory_clocks + 1) / 2;
    endfunction

    // -------------------------------------------------------------------------
    // Streams and pin records
    // -------------------------------------------------------------------------

    function longint unsigned rt_address();
      int unsigned row = RtRow + rt_next % rt_rows;
      int unsigned column = (rt_next / rt_rows) % 128;
      rt_next++;
      return compose(0, RtBankGroup, rt_bank, row, column);
    endfunction

    // An AR stays presented, so the port refills as soon as a line completes
    task rt_feed();
      while (streaming) begin
        if (!paused && env.axi[RtPort].pending() < 2 * rt_lines)
          env.axi[RtPort].send(line_txn(0, RtPort, rt_address(), rt_next % 4));
        @(negedge env.sys.clk);
      end
    endtask

    function void take_command(dfi_record_t record);
      burst_map.follow_row(record);
      if (record.cmd == DfiWr) write_cycles[burst_map.command_key(record)].push_back(record.cycle);
      if (record.cmd == DfiRd && record.rank == 0 && record.bank_group == RtBankGroup &&
          record.bank == rt_bank)
        rt_reads++;
    endfunction

    task watch();
      while (watching) begin
        @(negedge env.sys.clk);
        #2ps;
        while (dfi_next < dfi_log.size()) begin
          take_command(dfi_log[dfi_next]);
          dfi_next++;
        end
      end
    endtask

    // Cycle of the last WRITE of every burst of a write after its AW, or 0
    function longint unsigned written(pdc_tb_txn txn);
      longint unsigned keys     [$];
      longint unsigned last = 0;

      if (!txn.addr_accepted) return 0;
      burst_map.transaction_keys(txn, keys);
      foreach (keys[i]) begin
        longint unsigned seen = 0;
        if (write_cycles.exists(keys[i])) begin
          foreach (write_cycles[keys[i]][c]) begin
            if (write_cycles[keys[i]][c] >= txn.addr_cycle) seen = write_cycles[keys[i]][c];
          end
        end
        if (seen == 0) return 0;
        if (seen > last) last = seen;
      end
      return last;
    endfunction

    // -------------------------------------------------------------------------
    // One best-effort request
    // -------------------------------------------------------------------------

    // A request still open at twice the bound is an error, which catches one
    // held until the stream pauses. The stream then pauses until the request
    // completes, so the run goes on.
    task request(pdc_tb_txn txn, string label);
      longint unsigned sent = cycle;
      longint unsigned done = 0;
      longint unsigned waited;
      int unsigned     rt_before = rt_reads;

      env.axi[best_effort].send(txn);
      while (done == 0) begin
        @(negedge env.sys.clk);
        #3ps;
        if (txn.write) done = written(txn);
        else if (txn.response_done) done = txn.response_cycle;
        if (done == 0 && !paused && cycle - sent > 2 * wait_bound[txn.write]) begin
          tb_error($sformatf(
                   "%s: %s still open %0d clocks after it was sent, %0d READs of the stream meanwhile",
                   label,
                   txn.describe(),
                   cycle - sent,
                   rt_reads - rt_before
                   ));
          paused = 1;
        end
      end

      waited = done - txn.addr_cycle;
      if (txn.write && waited > worst_write) worst_write = waited;
      if (!txn.write && waited > worst_read) worst_read = waited;
      if (waited > wait_bound[txn.write]) late++;
      tb_info($sformatf(
              "%s: %s waited %0d clocks, %0d READs of the stream meanwhile",
              label,
              txn.describe(),
              waited,
              rt_reads - rt_before
              ));
      if (waited > wait_bound[txn.write] && !paused)
        tb_error($sformatf(
                 "%s: %s waited %0d clocks, bound %0d",
                 label,
                 txn.describe(),
                 waited,
                 wait_bound[txn.write]
                 ));
      paused = 0;
    endtask

    // Writes and reads alternate, and every other read returns a line just
    // written
    task phase(string label, int unsigned bank, int unsigned rows);
      longint unsigned written_lines[$];

      rt_bank   = bank;
      rt_rows   = rows;
      rt_next   = 0;
      streaming = 1;
      fork
        rt_feed();
      join_none
      wait_clocks(200);

      for (int i = 0; i < BeRequests; i++) begin
        int unsigned     row = BeRow + $urandom_range(0, 3);
        longint unsigned addr = compose(0, RtBankGroup, RtBank, row, $urandom_range(0, 127));
        if (i % 2 == 0) begin
          request(line_txn(1, best_effort, addr, i % 4), label);
          written_lines.push_back(addr);
        end else if (i % 4 == 1) begin
          request(line_txn(0, best_effort, written_lines[$], i % 4), label);
        end else begin
          request(line_txn(0, best_effort, addr, i % 4), label);
        end
        wait_clocks($urandom_range(20, 120));
      end

      streaming = 0;
      env.drain();
    endtask

    virtual task run();
      int unsigned refreshes;
      int unsigned rt_max;
      int unsigned rt_bound = RtBound;

      if (build.ports < 2) begin
        tb_error("rt_bank_stream needs two ports");
        return;
      end

      phy_read_at_bound();
      env.overrides["RD_AGE_LIMIT"] = AgeLimit;
      env.overrides["WR_AGE_LIMIT"] = AgeLimit;
      start_up(0, 0);
      best_effort = port_of(1);
      rt_lines    = reset_value("RT_MAX_LINES");
      set_backpressure(0, 0);
      env.axi[RtPort].max_reads = 2 * rt_lines;
      wait_bound[0]             = derive_bound(0);
      wait_bound[1]             = derive_bound(1);
      tb_info($sformatf(
              "rt_bank_stream: age limits %0d, best-effort bound %0d clocks for a read, %0d for a write",
              AgeLimit,
              wait_bound[0],
              wait_bound[1]
              ));

      env.reg_write("STATS_CLEAR", 1 << RtPort);
      env.scoreboard.clear_stats(RtPort);
      refreshes = dfi_counts[DfiRef];
      dfi_next  = 0;
      watching  = 1;
      fork
        watch();
      join_none

      phase("one row", RtBank, 1);
      phase("three rows", RtBank, 3);
      phase("other bank", (RtBank + 1) % 4, 1);
      watching = 0;

      rt_max   = env.scoreboard.stats[RtPort].latency_max;
      $display(
          "rt_bank_stream: worst best-effort read %0d clocks (bound %0d), write %0d clocks (bound %0d), %0d late, real-time max %0d (limit %0d)",
          worst_read, wait_bound[0], worst_write, wait_bound[1], late, rt_max, rt_bound);
      if (rt_max > rt_bound)
        tb_error($sformatf(
                 "real-time read latency %0d above the bound of %0d clocks", rt_max, rt_bound));
      if (dfi_counts[DfiRef] != refreshes)
        tb_error($sformatf("%0d refreshes inside the run", dfi_counts[DfiRef] - refreshes));
    endtask
  endclass

  // ===========================================================================
  // Factory
  // ===========================================================================

  function automatic pdc_tb_test create_cfg_test(string name, pdc_tb_env env);
    case (name)
      "rand_config": begin
        test_rand_config t = new(env);
        return t;
      end
      "be_wait": begin
        test_be_wait t = new(env);
        return t;
      end
      "be_wait_order": begin
        test_be_wait t = new(env, 1);
        return t;
      end
      "write_hold_stream": begin
        test_write_hold_stream t = new(env);
        return t;
      end
      "wr_watermark": begin
        test_wr_watermark t = new(env);
        return t;
      end
      "rt_reserve_edge": begin
        test_rt_reserve_edge t = new(env);
        return t;
      end
      "rt_bank_stream": begin
        test_rt_bank_stream t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
