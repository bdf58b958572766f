// =============================================================================
// pdc_tb_tests.sv : top-level tests
// =============================================================================

package pdc_tb_tests_pkg;
  import pdc_tb_pkg::*;
  import pdc_tb_env_pkg::*;

  // ===========================================================================
  // Base test and shared steps
  // ===========================================================================

  class pdc_tb_test;
    pdc_tb_env env;

    function new(pdc_tb_env env);
      this.env = env;
    endfunction

    virtual task run();
    endtask

    // Random traffic on the ports in port_mask, count transactions in all
    task random_traffic(pdc_tb_traffic traffic, int unsigned count, int unsigned port_mask,
                        int unsigned window = 12);
      int unsigned ports[$];

      for (int p = 0; p < build.ports; p++) if (port_mask[p]) ports.push_back(p);
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned port = ports[$urandom_range(0, ports.size()-1)];
        bit          write = ($urandom_range(99) < traffic.write_pct);

        while (env.axi[port].pending() >= window) @(negedge env.sys.clk);
        env.axi[port].send(traffic.make(write));
      end
      env.drain();
    endtask

    function pdc_tb_txn line_txn(bit write, int unsigned port, longint unsigned addr,
                                 int unsigned id = 0);
      pdc_tb_txn txn = new();
      txn.write = write;
      txn.port  = port;
      txn.id    = id;
      txn.addr  = addr;
      txn.size  = $clog2(build.bus_bytes);
      txn.len   = LineBytes / build.bus_bytes - 1;
      txn.burst = BurstIncr;
      if (write) fill_data(txn, 0);
      return txn;
    endfunction

    function void set_backpressure(int unsigned gap, int unsigned stall);
      foreach (env.axi[p]) begin
        env.axi[p].aw_gap  = gap;
        env.axi[p].w_gap   = gap;
        env.axi[p].ar_gap  = gap;
        env.axi[p].b_stall = stall;
        env.axi[p].r_stall = stall;
      end
    endfunction

    function pdc_tb_traffic new_traffic();
      pdc_tb_traffic traffic = new();
      if (!traffic.randomize()) tb_error("traffic knobs did not randomize");
      traffic.ids = 1 << ((build.id_width < 3) ? build.id_width : 2);
      tb_info($sformatf(
              "traffic: write %0d%% hot %0d%% narrow %0d%% wrap %0d%% partial %0d%% long %0d%%",
              traffic.write_pct,
              traffic.hot_pct,
              traffic.narrow_pct,
              traffic.wrap_pct,
              traffic.partial_pct,
              traffic.long_pct
              ));
      return traffic;
    endfunction
  endclass

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Reset values, field masks and byte strobes through the C header
  class test_reg_access extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    function bit has_rule(string name);
      return name inside {"DFI_WRLAT", "DFI_WRDATA", "MAP_MODE", "RT_RESERVE", "WQ_HIGH",
                          "WQ_LOW", "REF_POSTPONE", "REF_PULLIN", "RT_MAX_LINES", "MR5"};
    endfunction

    virtual task run();
      bit [31:0] data;
      bit        slverr;

      env.reset();

      // Reset values
      for (int i = 0; i < pdc_sw_reg_count(); i++) begin
        string       name = pdc_sw_reg_name(i);
        int unsigned expected = pdc_sw_reg_reset(i, build.queue_depth);
        if (pdc_sw_reg_access(i) == AccessWo) expected = 0;
        env.apb.read(pdc_sw_reg_offset(i), data, slverr);
        if (slverr) tb_error($sformatf("PSLVERR reading %s", name));
        else if (data !== expected)
          tb_error($sformatf("%s reset value 0x%08h, expected 0x%08h", name, data, expected));
      end

      // Field masks on registers without a value rule
      for (int i = 0; i < pdc_sw_reg_count(); i++) begin
        string       name = pdc_sw_reg_name(i);
        int unsigned offset = pdc_sw_reg_offset(i);
        int unsigned mask = pdc_sw_reg_mask(i);
        int unsigned reset = pdc_sw_reg_reset(i, build.queue_depth);
        int unsigned value = $urandom;

        if (!(pdc_sw_reg_access(i) inside {AccessRw, AccessStatic}) || has_rule(name)) continue;
        env.apb.write(offset, 32'hFFFF_FFFF, slverr);
        if (slverr) tb_error($sformatf("PSLVERR writing ones to %s", name));
        env.apb.read(offset, data, slverr);
        if (data !== mask)
          tb_error($sformatf("%s written with ones reads 0x%08h, expected 0x%08h", name, data, mask
                   ));
        env.apb.write(offset, value, slverr);
        env.apb.read(offset, data, slverr);
        if (data !== (value & mask))
          tb_error(
              $sformatf(
              "%s written 0x%08h reads 0x%08h, expected 0x%08h", name, value, data, value & mask));
        env.apb.write(offset, reset, slverr);
      end

      // Byte strobes: lane 1 only
      begin
        int unsigned offset = pdc_sw_offset("RD_AGE_LIMIT");
        env.apb.write(offset, 32'h0000_0ABC, slverr, 4'b0010);
        env.apb.read(offset, data, slverr);
        if (data !== 32'h0000_0A00 + (pdc_sw_reg_reset(
                pdc_sw_reg_find("RD_AGE_LIMIT"), 0
            ) & 32'hFF))
          tb_error($sformatf("RD_AGE_LIMIT after a lane-1 write reads 0x%08h", data));
      end

      // Every port's statistics are readable, absent ports read zero
      for (int p = 0; p < MaxPorts; p++) begin
        env.apb.read(32'h200 + 32'h10 * p, data, slverr);
        if (slverr || data !== 0)
          tb_error($sformatf("PORT%0d_RD_COUNT 0x%08h err %0d", p, data, slverr));
      end
    endtask
  endclass

  // Every refused access of the register map
  class test_reg_errors extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    task expect_refused_write(string name, bit [31:0] value);
      bit [31:0] previous;
      bit [31:0] after;
      bit [31:0] err;

      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.reg_read(name, previous);
      env.reg_write(name, value, 1);
      env.reg_read(name, after);
      if (after !== previous)
        tb_error($sformatf("refused write changed %s from 0x%08h to 0x%08h", name, previous, after
                 ));
      env.reg_read("ERR_STATUS", err);
      if (!(err & pdc_sw_err_refused_write()))
        tb_error($sformatf("refused write of %s did not set ERR_STATUS.REFUSED_WRITE", name));
    endtask

    task expect_accepted_write(string name, bit [31:0] value);
      bit [31:0] after;
      env.reg_write(name, value, 0);
      env.reg_read(name, after);
      if (after !== value)
        tb_error($sformatf("%s written 0x%08h reads 0x%08h", name, value, after));
    endtask

    virtual task run();
      int unsigned unmapped[$] = '{
          12'h024,
          12'h03C,
          12'h0AC,
          12'h0B8,
          12'h0CC,
          12'h0E4,
          12'h0FC,
          12'h11C,
          12'h13C,
          12'h15C,
          12'h1FC,
          12'h20C,
          12'h240,
          12'h800,
          12'hFFC
      };
      string read_only[$] = '{
          "STATUS",
          "UNEXPECTED_COUNT",
          "MODE",
          "ID",
          "PORT0_RD_COUNT",
          "PORT0_RD_LAT_SUM",
          "PORT0_RD_LAT_MAX"
      };
      int unsigned depth = build.queue_depth;
      int unsigned line_bursts = LineBytes / build.burst_bytes;
      bit [31:0] data;
      bit [31:0] err;
      bit slverr;

      env.reset();

      // Unmapped offsets
      foreach (unmapped[i]) begin
        env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
        env.apb.read(unmapped[i], data, slverr);
        if (!slverr) tb_error($sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[i]));
        env.reg_read("ERR_STATUS", err);
        if (err & pdc_sw_err_refused_write())
          tb_error($sformatf("refused read of 0x%03h set REFUSED_WRITE", unmapped[i]));
        env.apb.write(unmapped[i], 32'hFFFF_FFFF, slverr);
        if (!slverr) tb_error($sformatf("write of unmapped 0x%03h without PSLVERR", unmapped[i]));
        env.reg_read("ERR_STATUS", err);
        if (!(err & pdc_sw_err_refused_write()))
          tb_error($sformatf("refused write of 0x%03h did not set REFUSED_WRITE", unmapped[i]));
      end

      // Read-only registers
      foreach (read_only[i]) expect_refused_write(read_only[i], 32'h5A5A_5A5A);

      // PHY write latency sum below 6
      expect_refused_write("DFI_WRLAT", 3);
      expect_accepted_write("DFI_WRLAT", 4);
      expect_refused_write("DFI_WRDATA", 1);
      expect_accepted_write("DFI_WRDATA", 2);
      expect_accepted_write("DFI_WRLAT", 9);

      // Value rules
      expect_refused_write("MR5", pdc_sw_mr5_dm() | pdc_sw_mr5_wr_dbi());
      expect_refused_write("MRS_CMD", pdc_sw_mrs_go() | 3);
      expect_refused_write("MAP_MODE", 3);
      expect_refused_write("RT_RESERVE", depth);
      expect_refused_write("RT_RESERVE", 63);
      expect_refused_write("RT_RESERVE", 32'h0000_0100 | (depth - line_bursts));
      expect_refused_write("RT_RESERVE", depth - line_bursts + 1);
      expect_accepted_write("RT_RESERVE", depth - line_bursts);
      expect_accepted_write("RT_RESERVE", 4);
      expect_refused_write("WQ_HIGH", 0);
      expect_refused_write("WQ_HIGH", depth + 1);
      expect_refused_write("WQ_LOW", 0);
      expect_refused_write("WQ_LOW", depth - depth / 4);
      expect_refused_write("WQ_HIGH", depth / 4);
      expect_refused_write("WQ_HIGH", 32'h0000_0100 | depth);
      expect_accepted_write("WQ_HIGH", depth);
      expect_accepted_write("WQ_HIGH", depth - depth / 4);
      expect_refused_write("REF_POSTPONE", 0);
      expect_refused_write("REF_POSTPONE", 9);
      expect_accepted_write("REF_POSTPONE", 1);
      expect_accepted_write("REF_POSTPONE", 8);
      expect_refused_write("REF_PULLIN", 9);
      expect_accepted_write("REF_PULLIN", 0);
      expect_accepted_write("REF_PULLIN", 8);
      expect_refused_write("RT_MAX_LINES", 0);
      expect_refused_write("RT_MAX_LINES", 1);
      expect_refused_write("RT_MAX_LINES", build.buffer_lines + 1);
      expect_accepted_write("RT_MAX_LINES", build.buffer_lines);
      expect_accepted_write("RT_MAX_LINES", 4);

      // Interrupt follows ERR_STATUS and IRQ_ENABLE
      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.reg_write("IRQ_ENABLE", pdc_sw_err_refused_write());
      repeat (2) @(negedge env.sys.clk);
      if (env.sys.irq !== 0) tb_error("irq_o high with ERR_STATUS clear");
      env.reg_write("MAP_MODE", 3, 1);
      repeat (2) @(negedge env.sys.clk);
      if (env.sys.irq !== 1) tb_error("irq_o low with REFUSED_WRITE set and enabled");
      env.reg_write("ERR_STATUS", pdc_sw_err_refused_write());
      repeat (2) @(negedge env.sys.clk);
      if (env.sys.irq !== 0) tb_error("irq_o high after ERR_STATUS was cleared");
      env.reg_write("IRQ_ENABLE", 0);

      // Static registers after START, dynamic ones still open
      env.program_registers(1);
      env.start_init();
      env.wait_init();
      expect_refused_write("T_CL", 16);
      expect_refused_write("MAP_MODE", 0);
      expect_refused_write("DFI_RDDATA_EN", 14);
      expect_accepted_write("RD_AGE_LIMIT", 300);
      expect_accepted_write("MR3", 0);

      // Mode register 7 does not exist
      expect_refused_write("MRS_CMD", pdc_sw_mrs_go() | 7);

      // A second mode-register write while one is in progress
      env.reg_write("MRS_CMD", pdc_sw_mrs_go() | 3);
      env.reg_read("STATUS", data);
      if (data & pdc_sw_status_mrs_busy()) env.reg_write("MRS_CMD", pdc_sw_mrs_go() | 3, 1);
      else tb_error("STATUS.MRS_BUSY not set right after MRS_CMD.GO");
    endtask
  endclass

  // ===========================================================================
  // Init
  // ===========================================================================

  class test_init extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      int unsigned        order           [$] = '{3, 6, 5, 4, 2, 1, 0};
      int unsigned        mrs_seen        [int unsigned]               [$];
      bit          [31:0] data;
      int                 zqcl_index = -1;
      int                 last_mrs = -1;

      env.reset();
      env.program_registers(1);
      dfi_log.delete();
      dfi_log_enable = 1;
      repeat (20) @(negedge env.sys.clk);
      if (env.sys.dfi_init_start !== 0 || env.sys.dfi_reset_n !== 0)
        tb_error("init started or RESET_n released before CTRL.START");
      if (dfi_log.size() != 0) tb_error("DFI command before CTRL.START");

      env.start_init();
      env.wait_init();
      dfi_log_enable = 0;

      // Mode registers in order from the image, on every rank, then ZQCL
      foreach (dfi_log[i]) begin
        if (zqcl_index >= 0) break;
        if (dfi_log[i].cmd == DfiSrx) begin
          continue;
        end else if (dfi_log[i].cmd == DfiMrs) begin
          int unsigned index = {dfi_log[i].bank_group[0], dfi_log[i].bank[1:0]};
          mrs_seen[dfi_log[i].rank].push_back(index);
          if (dfi_log[i].address[13:0] !== 14'(env.programmed.exists(
                  $sformatf("MR%0d", index)
              ) ? env.programmed[$sformatf(
                  "MR%0d", index
              )] : pdc_sw_reg_reset(
                  pdc_sw_reg_find($sformatf("MR%0d", index)), 0
              )))
            tb_error(
                $sformatf(
                "MRS MR%0d opcode 0x%04h differs from the image", index, dfi_log[i].address[13:0]));
          last_mrs = i;
        end else if (dfi_log[i].cmd == DfiZqcl) begin
          zqcl_index = i;
        end else begin
          tb_error($sformatf("unexpected %s during init", dfi_log[i].cmd.name()));
        end
      end
      for (int r = 0; r < build.ranks; r++) begin
        if (mrs_seen[r] != order)
          tb_error($sformatf(
                   "rank %0d mode registers written in order %p, expected %p", r, mrs_seen[r], order
                   ));
      end
      if (zqcl_index < last_mrs) tb_error("ZQCL missing or before the last MRS");

      env.reg_read("MODE", data);
      if (data !== 1) tb_error($sformatf("MODE 0x%08h after init, expected DM only", data));
      env.reg_read("CTRL", data);
      if (!(data & 1)) tb_error("CTRL.START reads 0 after init");
    endtask
  endclass

  // ===========================================================================
  // Directed accesses
  // ===========================================================================

  class test_single_rw extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      longint unsigned addrs[$] = '{64'h0, 64'h40, 64'h1_0000, 64'h80, 64'h12_3440};

      env.bring_up();
      foreach (addrs[i]) begin
        env.issue_wait(line_txn(1, 0, addrs[i]));
        env.issue_wait(line_txn(0, 0, addrs[i]));
      end

      // Write after read of the same line, then read again
      env.issue_wait(line_txn(0, 0, addrs[0]));
      env.issue_wait(line_txn(1, 0, addrs[0]));
      env.issue_wait(line_txn(0, 0, addrs[0]));
      env.drain();
    endtask
  endclass

  // Every burst type, size and length class, written then read back
  class test_burst_types extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      int unsigned     lengths           [$] = '{0, 1, 2, 3, 7, 15, 16, 31, 63, 127, 255};
      int unsigned     wrap_lengths      [$] = '{1, 3, 7, 15};
      longint unsigned base = 64'h4_0000;

      env.bring_up();
      for (int unsigned size = 0; size <= $clog2(build.bus_bytes); size++) begin
        foreach (lengths[i]) begin
          pdc_tb_txn       w = new();
          pdc_tb_txn       r;
          longint unsigned bytes = (64'd1 << size) * (lengths[i] + 1);

          if (bytes > PageBytes) continue;
          w.write = 1;
          w.port  = 0;
          w.id    = i % 4;
          w.size  = size;
          w.len   = lengths[i];
          w.burst = BurstIncr;
          w.addr  = base + (PageBytes - bytes) / 2 / (1 << size) * (1 << size);
          fill_data(w, i % 3 == 2);
          env.issue_wait(w);
          r = copy_read(w);
          env.issue_wait(r);
          base += PageBytes;
        end
        foreach (wrap_lengths[i]) begin
          // Start on the container, one beat in, halfway and on the last beat
          for (int unsigned offset = 0; offset < 4; offset++) begin
            pdc_tb_txn w = new();
            longint unsigned container = (64'd1 << size) * (wrap_lengths[i] + 1);
            int unsigned start_beats[4] = '{0, 1, (wrap_lengths[i] + 1) / 2, wrap_lengths[i]};

            w.write = 1;
            w.port  = 0;
            w.id    = offset;
            w.size  = size;
            w.len   = wrap_lengths[i];
            w.burst = BurstWrap;
            w.addr  = base + container + start_beats[offset] * (1 << size);
            fill_data(w, offset == 3);
            env.issue_wait(w);
            env.issue_wait(copy_read(w));
          end
          base += PageBytes;
        end
      end
      env.drain();
    endtask

    function pdc_tb_txn copy_read(pdc_tb_txn w);
      pdc_tb_txn r = new();
      r.write = 0;
      r.port  = w.port;
      r.id    = w.id;
      r.addr  = w.addr;
      r.len   = w.len;
      r.size  = w.size;
      r.burst = w.burst;
      return r;
    endfunction
  endclass

  // FIXED bursts get SLVERR with no memory access, exclusive ones act as plain
  class test_fixed_excl extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      longint unsigned        addr = 64'h2_0000;
      bit              [31:0] err;

      env.bring_up();
      env.reg_write("ERR_STATUS", 32'hFFFF_FFFF);
      env.issue_wait(line_txn(1, 0, addr));

      for (int i = 0; i < 4; i++) begin
        pdc_tb_txn w = line_txn(1, 0, addr, i);
        pdc_tb_txn r = line_txn(0, 0, addr, i);
        w.burst = BurstFixed;
        w.len   = i * 5;
        w.size  = i % ($clog2(build.bus_bytes) + 1);
        w.addr  = addr + i;
        fill_data(w, 0);
        env.issue_wait(w);
        r.burst = BurstFixed;
        r.len   = i * 5;
        env.issue_wait(r);
        env.issue_wait(line_txn(0, 0, addr, i));
      end
      env.reg_read("ERR_STATUS", err);
      if (!(err & pdc_sw_err_fixed_burst())) tb_error("ERR_STATUS.FIXED_BURST not set");

      // Exclusive pairs answer OKAY and act as plain accesses
      for (int i = 0; i < 4; i++) begin
        pdc_tb_txn r = line_txn(0, i % build.ports, addr + 64 * i, i);
        pdc_tb_txn w = line_txn(1, i % build.ports, addr + 64 * i, i);
        r.lock = 1;
        w.lock = 1;
        env.issue_wait(r);
        env.issue_wait(w);
        env.issue_wait(line_txn(0, (i + 1) % build.ports, addr + 64 * i, i));
      end
      env.drain();
    endtask
  endclass

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  class test_rand_one_port extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic traffic;
      env.bring_up();
      traffic = new_traffic();
      random_traffic(traffic, 600, 1);
    endtask
  endclass

  class test_rand_all_ports extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic traffic;
      env.bring_up();
      traffic         = new_traffic();
      traffic.hot_pct = 60;
      set_backpressure(10, 10);
      random_traffic(traffic, 1500, (1 << build.ports) - 1);
    endtask
  endclass

  class test_narrow_wrap extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic traffic;
      env.bring_up();
      traffic               = new_traffic();
      traffic.narrow_pct    = 70;
      traffic.wrap_pct      = 40;
      traffic.unaligned_pct = 60;
      traffic.partial_pct   = 30;
      random_traffic(traffic, 800, (1 << build.ports) - 1);
    endtask
  endclass

  // Many IDs on one port to banks spread out, so R returns out of AR order
  class test_many_ids extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic traffic;
      env.bring_up();
      traffic              = new_traffic();
      traffic.ids          = 1 << build.id_width;
      traffic.write_pct    = 30;
      traffic.hot_pct      = 20;
      traffic.long_pct     = 5;
      env.axi[0].max_reads = 16;
      random_traffic(traffic, 800, 1, 24);
      tb_info($sformatf("reads returned ahead of an older read: %0d", env.scoreboard.reorder_count
              ));
    endtask
  endclass

  class test_backpressure extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic traffic;
      env.bring_up();
      traffic = new_traffic();
      set_backpressure(40, 70);
      foreach (env.axi[p]) env.axi[p].w_after_aw = p % 2;
      random_traffic(traffic, 600, (1 << build.ports) - 1);
    endtask
  endclass

  // Per-port read statistics against latencies measured at the ports
  class test_read_stats extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic        traffic;
      bit            [31:0] count;
      bit            [31:0] sum;
      bit            [31:0] max;
      bit                   slverr;

      env.bring_up();
      traffic           = new_traffic();
      traffic.write_pct = 40;
      random_traffic(traffic, 400, (1 << build.ports) - 1);

      for (int p = 0; p < build.ports; p++) begin
        env.apb.read(32'h200 + 32'h10 * p, count, slverr);
        env.apb.read(32'h204 + 32'h10 * p, sum, slverr);
        env.apb.read(32'h208 + 32'h10 * p, max, slverr);
        if (count != env.scoreboard.stats[p].count || sum != 32'(env.scoreboard.stats[p].latency_sum) ||
            max != env.scoreboard.stats[p].latency_max)
          tb_error($sformatf(
                   "port %0d statistics count %0d sum %0d max %0d, measured %0d %0d %0d",
                   p,
                   count,
                   sum,
                   max,
                   env.scoreboard.stats[p].count,
                   env.scoreboard.stats[p].latency_sum,
                   env.scoreboard.stats[p].latency_max
                   ));
      end

      // Clearing one port leaves the others
      env.reg_write("STATS_CLEAR", 1);
      for (int p = 0; p < build.ports; p++) begin
        env.apb.read(32'h200 + 32'h10 * p, count, slverr);
        if ((p == 0) ? count != 0 : count != env.scoreboard.stats[p].count)
          tb_error($sformatf("port %0d read count %0d after clearing port 0", p, count));
      end
    endtask
  endclass

  // ===========================================================================
  // Reset under traffic
  // ===========================================================================

  class test_reset_traffic extends pdc_tb_test;
    function new(pdc_tb_env env);
      super.new(env);
    endfunction

    virtual task run();
      pdc_tb_traffic        traffic;
      pdc_tb_txn            first_write;
      pdc_tb_txn            first_read;
      bit            [31:0] id;
      bit                   slverr;

      env.bring_up();
      traffic = new_traffic();

      // Traffic, cut by a reset at a random clock
      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < 60; i++) begin
          int unsigned port = $urandom_range(0, build.ports - 1);
          env.axi[port].send(traffic.make($urandom_range(99) < traffic.write_pct));
        end
        repeat ($urandom_range(100, 1500)) @(negedge env.sys.clk);
        tb_info($sformatf("reset with %0d transactions pending", env.pending()));
        env.reset($urandom_range(1, 10));

        // Requests presented in the first clock after reset
        first_write = line_txn(1, 0, 64'h40);
        first_read  = line_txn(0, build.ports - 1, 64'h40);
        env.axi[0].send(first_write);
        env.axi[build.ports-1].send(first_read);
        env.apb.read(pdc_sw_offset("ID"), id, slverr);
        if (slverr || id !== 32'h5044_4331)
          tb_error($sformatf("ID read in the first clock after reset: 0x%08h err %0d", id, slverr));

        env.program_registers(1);
        env.start_init();
        env.wait_init();
        env.drain();
        env.issue_wait(line_txn(0, 0, 64'h40));
      end
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================

  function automatic pdc_tb_test make_test(string name, pdc_tb_env env);
    case (name)
      "reg_access": begin
        test_reg_access t = new(env);
        return t;
      end
      "reg_errors": begin
        test_reg_errors t = new(env);
        return t;
      end
      "init": begin
        test_init t = new(env);
        return t;
      end
      "single_rw": begin
        test_single_rw t = new(env);
        return t;
      end
      "burst_types": begin
        test_burst_types t = new(env);
        return t;
      end
      "fixed_excl": begin
        test_fixed_excl t = new(env);
        return t;
      end
      "rand_one_port": begin
        test_rand_one_port t = new(env);
        return t;
      end
      "rand_all_ports": begin
        test_rand_all_ports t = new(env);
        return t;
      end
      "narrow_wrap": begin
        test_narrow_wrap t = new(env);
        return t;
      end
      "many_ids": begin
        test_many_ids t = new(env);
        return t;
      end
      "backpressure": begin
        test_backpressure t = new(env);
        return t;
      end
      "reset_traffic": begin
        test_reset_traffic t = new(env);
        return t;
      end
      "read_stats": begin
        test_read_stats t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
