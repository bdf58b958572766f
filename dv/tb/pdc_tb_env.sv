// =============================================================================
// pdc_tb_env.sv : AXI and APB masters, traffic and environment
// =============================================================================

package pdc_tb_env_pkg;
  import pdc_tb_pkg::*;

  // ===========================================================================
  // AXI4 master, one per port
  // ===========================================================================

  class pdc_tb_axi_master;
    virtual pdc_tb_axi_if vif;
    int unsigned          port;
    pdc_tb_scoreboard     scoreboard;

    // Knobs, in percent per clock
    int unsigned          aw_gap                               = 0;
    int unsigned          w_gap                                = 0;
    int unsigned          ar_gap                               = 0;
    int unsigned          b_stall                              = 0;
    int unsigned          r_stall                              = 0;
    int unsigned          max_writes                           = 8;
    int unsigned          max_reads                            = 8;
    bit                   w_after_aw                           = 1;

    pdc_tb_txn            aw_queue                    [$];
    pdc_tb_txn            w_queue                     [$];
    pdc_tb_txn            ar_queue                    [$];
    pdc_tb_txn            aw_current;
    pdc_tb_txn            w_current;
    pdc_tb_txn            ar_current;
    int unsigned          w_beat;
    pdc_tb_txn            writes_accepted             [$];
    pdc_tb_txn            reads_accepted[int unsigned]    [$];
    int unsigned          reads_in_flight;
    int unsigned          writes_queued;
    int unsigned          reads_queued;
    bit                   aw_fire;
    bit                   w_fire;
    bit                   ar_fire;
    longint unsigned      r_valid_since;
    bit                   r_waiting;

    // Answered writes and accepted reads, kept while a test watches them
    bit                   keep_history;
    pdc_tb_txn            answered_writes             [$];
    pdc_tb_txn            accepted_reads              [$];

    function new(virtual pdc_tb_axi_if vif, int unsigned port, pdc_tb_scoreboard scoreboard);
      this.vif        = vif;
      this.port       = port;
      this.scoreboard = scoreboard;
    endfunction

    // Directed tests draw IDs 0 to 3, so an ID is folded onto the build's
    // width to keep the scoreboard on the ID that the port sees
    function void send(pdc_tb_txn txn);
      txn.port = port;
      txn.id   = txn.id % (1 << build.id_width);
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
        writes_queued++;
      end else begin
        ar_queue.push_back(txn);
        reads_queued++;
      end
    endfunction

    function bit idle();
      return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
          aw_current == null && w_current == null && ar_current == null &&
          writes_accepted.size() == 0 && reads_in_flight == 0;
    endfunction

    function int unsigned pending();
      return aw_queue.size() + w_queue.size() + ar_queue.size() + writes_accepted.size() +
          reads_in_flight + (aw_current != null) + (ar_current != null) + (w_current != null);
    endfunction

    // Drops everything, as a reset does on the bus
    function void flush();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      aw_current = null;
      w_current  = null;
      ar_current = null;
      w_beat     = 0;
      writes_accepted.delete();
      reads_accepted.delete();
      answered_writes.delete();
      accepted_reads.delete();
      reads_in_flight = 0;
      aw_fire         = 0;
      w_fire          = 0;
      ar_fire         = 0;
      r_waiting       = 0;
      vif.awvalid     = 0;
      vif.wvalid      = 0;
      vif.arvalid     = 0;
    endfunction

    function void drive_idle();
      vif.awvalid = 0;
      vif.awid    = '0;
      vif.awaddr  = '0;
      vif.awlen   = '0;
      vif.awsize  = '0;
      vif.awburst = '0;
      vif.awlock  = 0;
      vif.awcache = '0;
      vif.awprot  = '0;
      vif.awqos   = '0;
      vif.wvalid  = 0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
      vif.wlast   = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.arid    = '0;
      vif.araddr  = '0;
      vif.arlen   = '0;
      vif.arsize  = '0;
      vif.arburst = '0;
      vif.arlock  = 0;
      vif.arcache = '0;
      vif.arprot  = '0;
      vif.arqos   = '0;
      vif.rready  = 0;
    endfunction

    task run();
      drive_idle();
      fork
        run_aw();
        run_w();
        run_ar();
        run_ready();
        run_monitor();
      join_none
    endtask

    // -------------------------------------------------------------------------
    // Drivers. Outputs change at the falling edge and handshakes are sampled
    // just after it, so every decision sees settled slave outputs.
    // -------------------------------------------------------------------------

    task run_aw();
      forever begin
        @(negedge vif.clk);
        if (aw_fire) begin
          aw_current = null;
          aw_fire    = 0;
        end
        if (aw_current == null) vif.awvalid = 0;
        if (vif.rst_n && aw_current == null && aw_queue.size() > 0 &&
            writes_accepted.size() < max_writes && $urandom_range(
                99
            ) >= aw_gap) begin
          aw_current  = aw_queue.pop_front();
          vif.awvalid = 1;
          vif.awid    = MaxIdWidth'(aw_current.id);
          vif.awaddr  = AxiAddrWidth'(aw_current.addr);
          vif.awlen   = 8'(aw_current.len);
          vif.awsize  = 3'(aw_current.size);
          vif.awburst = 2'(aw_current.burst);
          vif.awlock  = aw_current.lock;
          vif.awcache = 4'($urandom);
          vif.awprot  = 3'($urandom);
          vif.awqos   = 4'($urandom);
        end
        #1ps;
        aw_fire = vif.awvalid && vif.awready;
      end
    endtask

    task run_w();
      forever begin
        @(negedge vif.clk);
        if (w_fire) begin
          w_beat++;
          w_fire = 0;
          if (w_beat == w_current.beats()) begin
            w_current = null;
            w_beat    = 0;
          end
        end
        // A beat already presented stays until it is taken
        if (!vif.wvalid || w_current == null) begin
          vif.wvalid = 0;
          if (w_current == null && w_queue.size() > 0 &&
              (!w_after_aw || w_queue[0].addr_accepted || w_queue[0] == aw_current)) begin
            w_current = w_queue.pop_front();
            w_beat    = 0;
          end
        end
        if (vif.rst_n && w_current != null && (!w_after_aw || w_current.addr_accepted) &&
            (vif.wvalid || $urandom_range(
                99
            ) >= w_gap)) begin
          vif.wvalid = 1;
          vif.wdata  = w_current.data[w_beat];
          vif.wstrb  = w_current.strb[w_beat];
          vif.wlast  = (w_beat == w_current.len);
        end
        #1ps;
        w_fire = vif.wvalid && vif.wready;
      end
    endtask

    task run_ar();
      forever begin
        @(negedge vif.clk);
        if (ar_fire) begin
          ar_current = null;
          ar_fire    = 0;
        end
        if (ar_current == null) vif.arvalid = 0;
        if (vif.rst_n && ar_current == null && ar_queue.size() > 0 &&
            reads_in_flight < max_reads && $urandom_range(
                99
            ) >= ar_gap) begin
          ar_current  = ar_queue.pop_front();
          vif.arvalid = 1;
          vif.arid    = MaxIdWidth'(ar_current.id);
          vif.araddr  = AxiAddrWidth'(ar_current.addr);
          vif.arlen   = 8'(ar_current.len);
          vif.arsize  = 3'(ar_current.size);
          vif.arburst = 2'(ar_current.burst);
          vif.arlock  = ar_current.lock;
          vif.arcache = 4'($urandom);
          vif.arprot  = 3'($urandom);
          vif.arqos   = 4'($urandom);
        end
        #1ps;
        ar_fire = vif.arvalid && vif.arready;
      end
    endtask

    task run_ready();
      forever begin
        @(negedge vif.clk);
        vif.bready = ($urandom_range(99) >= b_stall);
        vif.rready = ($urandom_range(99) >= r_stall);
      end
    endtask

    // -------------------------------------------------------------------------
    // Monitor, the scoreboard's only view of the port
    // -------------------------------------------------------------------------

    task run_monitor();
      forever begin
        @(negedge vif.clk);
        #1ps;
        if (!vif.rst_n) begin
          r_waiting = 0;
          continue;
        end

        if (vif.awvalid && vif.awready) begin
          scoreboard.on_aw(port, int'(vif.awid), longint'(vif.awaddr), int'(vif.awlen),
                           int'(vif.awsize), int'(vif.awburst), vif.awlock);
          aw_current.addr_accepted = 1;
          aw_current.addr_cycle    = cycle;
          writes_accepted.push_back(aw_current);
        end
        if (vif.wvalid && vif.wready) scoreboard.on_w(port, vif.wdata, vif.wstrb, vif.wlast);

        // B comes in AW order for the port, which the scoreboard checks
        if (vif.bvalid && vif.bready && writes_accepted.size() > 0) begin
          pdc_tb_txn done = writes_accepted.pop_front();
          done.response_done  = 1;
          done.response_cycle = cycle;
          if (keep_history) answered_writes.push_back(done);
        end
        if (vif.bvalid && vif.bready) scoreboard.on_b(port, int'(vif.bid), vif.bresp);

        if (vif.arvalid && vif.arready) begin
          scoreboard.on_ar(port, int'(vif.arid), longint'(vif.araddr), int'(vif.arlen),
                           int'(vif.arsize), int'(vif.arburst), vif.arlock);
          ar_current.addr_accepted = 1;
          ar_current.addr_cycle    = cycle;
          reads_accepted[ar_current.id].push_back(ar_current);
          reads_in_flight++;
          if (keep_history) accepted_reads.push_back(ar_current);
        end

        if (vif.rvalid && !r_waiting) begin
          r_valid_since = cycle;
          r_waiting     = 1;
        end
        if (vif.rvalid && vif.rready) begin
          scoreboard.on_r(port, int'(vif.rid), vif.rdata, vif.rresp, vif.rlast, r_valid_since);
          r_waiting = 0;
          if (vif.rlast && reads_accepted.exists(
                  int'(vif.rid)
              ) && reads_accepted[int'(vif.rid)].size() > 0) begin
            pdc_tb_txn done = reads_accepted[int'(vif.rid)].pop_front();
            done.response_done  = 1;
            done.response_cycle = cycle;
            reads_in_flight--;
          end
        end
      end
    endtask
  endclass

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  class pdc_tb_apb_master;
    virtual pdc_tb_apb_if vif;
    bit                   busy;
    longint unsigned      busy_since;
    int unsigned          transfers;

    function new(virtual pdc_tb_apb_if vif);
      this.vif = vif;
    endfunction

    function void drive_idle();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    // Starts at the next falling edge, or at once when already on one
    task transfer(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata, output bit slverr, input bit on_edge = 0);
      if (!on_edge) @(negedge vif.clk);
      busy        = 1;
      busy_since  = cycle;
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = 12'(addr);
      vif.pwdata  = write ? wdata : 32'($urandom);
      vif.pstrb   = write ? strb : 4'h0;
      vif.pprot   = 3'($urandom);

      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        #1ps;
        if (vif.pready) break;
        @(negedge vif.clk);
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      transfers++;

      @(negedge vif.clk);
      drive_idle();
      busy = 0;
    endtask

    task write(int unsigned addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      transfer(1, addr, data, strb, unused, slverr);
    endtask

    task read(int unsigned addr, output bit [31:0] data, output bit slverr);
      transfer(0, addr, 0, 0, data, slverr);
    endtask
  endclass

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  class pdc_tb_traffic;
    rand int unsigned write_pct;
    rand int unsigned hot_pct;
    rand int unsigned narrow_pct;
    rand int unsigned wrap_pct;
    rand int unsigned partial_pct;
    rand int unsigned unaligned_pct;
    rand int unsigned long_pct;
    rand int unsigned hot_count;

    int unsigned      ids                = 4;
    int unsigned      fixed_pct          = 0;
    int unsigned      lock_pct           = 0;
    int unsigned      max_len            = 255;
    int unsigned      alias_pct          = 2;
    longint unsigned  window             = 64'h1_0000;
    longint unsigned  hot_lines     [$];

    constraint knobs_c {
      write_pct inside {[20 : 80]};
      hot_pct inside {[20 : 70]};
      narrow_pct inside {[5 : 40]};
      wrap_pct inside {[5 : 30]};
      partial_pct inside {[0 : 40]};
      unaligned_pct inside {[0 : 40]};
      long_pct inside {[0 : 15]};
      hot_count inside {[2 : 12]};
    }

    // Hot lines share banks and rows so that requests collide
    function void post_randomize();
      longint unsigned row_stride = 64'd1 << (build.capacity_bits - 16 - $clog2(build.ranks));
      hot_lines.delete();
      for (int i = 0; i < hot_count; i++) begin
        longint unsigned line = $urandom_range(0, 63);
        longint unsigned row = $urandom_range(0, 3);
        hot_lines.push_back((row * row_stride + line * LineBytes) & capacity_mask());
      end
    endfunction

    function longint unsigned pick_address();
      longint unsigned addr;
      int unsigned     draw = $urandom_range(99);

      if (hot_lines.size() > 0 && draw < hot_pct) begin
        addr = hot_lines[$urandom_range(0, hot_lines.size()-1)] + $urandom_range(0, LineBytes - 1);
      end else if (draw < hot_pct + (100 - hot_pct) / 2) begin
        addr = {$urandom, $urandom} % window;
      end else begin
        addr = {$urandom, $urandom} & capacity_mask();
      end
      if ($urandom_range(99) < alias_pct) addr |= (64'd1 << build.capacity_bits);
      return addr & ((64'd1 << AxiAddrWidth) - 1);
    endfunction

    function pdc_tb_txn make(bit write);
      pdc_tb_txn       txn = new();
      int unsigned     max_size = $clog2(build.bus_bytes);
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned room;

      txn.write = write;
      txn.id    = $urandom_range(0, ids - 1);
      txn.lock  = ($urandom_range(99) < lock_pct);
      txn.size  = ($urandom_range(99) < narrow_pct) ? $urandom_range(0, max_size - 1) : max_size;
      bytes     = 64'd1 << txn.size;

      if ($urandom_range(99) < fixed_pct) txn.burst = BurstFixed;
      else if ($urandom_range(99) < wrap_pct) txn.burst = BurstWrap;
      else txn.burst = BurstIncr;

      txn.addr = pick_address();
      case (txn.burst)
        BurstWrap: begin
          txn.len  = (2 << $urandom_range(0, 3)) - 1;
          txn.addr = (txn.addr >> txn.size) << txn.size;
        end
        BurstFixed: begin
          txn.len = $urandom_range(0, 15);
        end
        default: begin
          if ($urandom_range(99) < long_pct) txn.len = $urandom_range(16, max_len);
          else if ($urandom_range(1)) txn.len = $urandom_range(0, 3);
          else txn.len = $urandom_range(4, 15);
          if ($urandom_range(99) >= unaligned_pct) txn.addr = (txn.addr >> txn.size) << txn.size;

          // Stay inside the 4 KB page
          aligned = (txn.addr >> txn.size) << txn.size;
          room    = (PageBytes - (aligned % PageBytes)) / bytes;
          if (txn.len + 1 > room) txn.len = int'(room) - 1;
        end
      endcase

      if (write) fill_data(txn, $urandom_range(99) < partial_pct);
      return txn;
    endfunction
  endclass

  // Random data and strobes inside the active lanes of every beat
  function automatic void fill_data(pdc_tb_txn txn, bit partial);
    txn.data.delete();
    txn.strb.delete();
    for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
      beat_data_t  data;
      beat_strb_t  strb = '0;
      int unsigned low;
      int unsigned high;

      for (int i = 0; i < MaxDataWidth / 32; i++) data[i*32+:32] = $urandom;
      beat_lanes(txn.beat_addr(beat), txn.size, low, high);
      for (int unsigned lane = low; lane <= high; lane++)
      strb[lane] = partial ? $urandom_range(1) : 1;
      txn.data.push_back(data);
      txn.strb.push_back(strb);
    end
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  class pdc_tb_env;
    virtual pdc_tb_sys_if sys;
    pdc_tb_axi_master     axi                [$];
    pdc_tb_apb_master     apb;
    pdc_tb_scoreboard     scoreboard;

    string                test_name;
    int unsigned          seed;
    longint unsigned      progress_limit          = 20000;
    longint unsigned      cycle_limit             = 2_000_000;
    longint unsigned      init_limit              = 20000;
    bit                   finished;
    bit                   init_done;
    bit                   reset_active;

    // Values programmed into the controller, by register name, and the
    // test's changes to the reset image
    int unsigned          programmed[string];
    int unsigned          overrides[string];

    function new(virtual pdc_tb_sys_if sys, virtual pdc_tb_apb_if apb_vif);
      this.sys   = sys;
      scoreboard = new();
      apb        = new(apb_vif);
    endfunction

    function void add_port(virtual pdc_tb_axi_if vif);
      pdc_tb_axi_master master = new(vif, axi.size(), scoreboard);
      axi.push_back(master);
    endfunction

    task start();
      apb.drive_idle();
      foreach (axi[p]) begin
        axi[p].vif.start_written = 0;
        axi[p].run();
      end
      fork
        watchdog();
      join_none
    endtask

    // -------------------------------------------------------------------------
    // Reset, programming and init
    // -------------------------------------------------------------------------

    // Reset changes just after a rising edge, as from a reset synchronizer
    task reset(int unsigned clocks = 8);
      @(posedge sys.clk);
      #1ps;
      reset_active = 1;
      foreach (axi[p]) begin
        axi[p].flush();
        axi[p].vif.start_written = 0;
      end
      apb.drive_idle();
      sys.rst_n = 0;
      scoreboard.clear();
      init_done = 0;
      repeat (clocks) @(posedge sys.clk);
      #1ps;
      sys.rst_n    = 1;
      reset_active = 0;
      scoreboard.clear();
    endtask

    // Builds the program in C, applies overrides and writes it
    task program_registers(bit short_waits = 1);
      int unsigned length;
      int          index;

      pdc_sw_program_init(short_waits);
      foreach (overrides[name]) begin
        if (pdc_sw_program_set(name, overrides[name]) == 0)
          fail($sformatf("no register %s in the header", name));
      end

      programmed.delete();
      length = pdc_sw_program_length_get();
      for (int step = 0; step < length; step++) begin
        int unsigned offset = pdc_sw_program_offset_get(step);
        int unsigned value = pdc_sw_program_value_get(step);
        bit          slverr;
        string       name = "";

        for (int i = 0; i < pdc_sw_reg_count(); i++) begin
          if (pdc_sw_reg_offset(i) == offset) name = pdc_sw_reg_name(i);
        end
        apb.write(offset, value, slverr);
        if (slverr) tb_error($sformatf("PSLVERR programming %s = %0d", name, value));
        programmed[name] = value;
      end
      load_dram_cfg();
      map_mode        = programmed["MAP_MODE"];
      dfi_read_phase  = programmed["DFI_RDDATA_EN"] % 2;
      dfi_write_phase = (programmed["DFI_WRLAT"] + programmed["DFI_WRDATA"]) % 2;
    endtask

    // The PHY and device model check against the programmed values
    function void load_dram_cfg();
      pdc_dram_cfg_pkg::pdc_dram_cfg cfg;

      if (pdc_dram_cfg_pkg::cfg == null) pdc_dram_cfg_pkg::cfg = new();
      cfg = pdc_dram_cfg_pkg::cfg;
      foreach (programmed[name]) begin
        int unsigned v = programmed[name];
        case (name)
          "T_CL":          cfg.cl = v;
          "T_CWL":         cfg.cwl = v;
          "T_RCD":         cfg.rcd = v;
          "T_RP":          cfg.rp = v;
          "T_RAS":         cfg.ras = v;
          "T_RC":          cfg.rc = v;
          "T_RTP":         cfg.rtp = v;
          "T_WR":          cfg.wr = v;
          "T_CCD_S":       cfg.ccd_s = v;
          "T_CCD_L":       cfg.ccd_l = v;
          "T_RRD_S":       cfg.rrd_s = v;
          "T_RRD_L":       cfg.rrd_l = v;
          "T_FAW":         cfg.faw = v;
          "T_WTR_S":       cfg.wtr_s = v;
          "T_WTR_L":       cfg.wtr_l = v;
          "T_RFC":         cfg.rfc = v;
          "T_REFI":        cfg.refi = v;
          "T_XPR":         cfg.xpr = v;
          "T_XS":          cfg.xs = v;
          "T_MRD":         cfg.mrd = v;
          "T_MOD":         cfg.mod = v;
          "T_ZQINIT":      cfg.zqinit = v;
          "T_ZQCS":        cfg.zqcs = v;
          "T_DLLK":        cfg.dllk = v;
          "T_XSDLL":       cfg.xsdll = v;
          "T_RTRS":        cfg.rtrs = v;
          "T_CKESR":       cfg.ckesr = v;
          "T_INIT_RESET":  cfg.init_reset = v;
          "T_INIT_CKE":    cfg.init_cke = v;
          "DFI_WRLAT":     cfg.tphy_wrlat = v;
          "DFI_WRDATA":    cfg.tphy_wrdata = v;
          "DFI_RDDATA_EN": cfg.trddata_en = v;
          "ODT_MAP":       cfg.odt_map = v;
          default:         ;
        endcase
      end
      cfg.dq_width     = build.dq_width;
      cfg.device_width = build.device_width;
      cfg.ranks        = build.ranks;
    endfunction

    task start_init(bit refresh = 1, bit zqcs = 1);
      bit slverr;

      apb.write(pdc_sw_offset("CTRL"), pdc_sw_ctrl_start(refresh, zqcs), slverr);
      if (slverr) tb_error("PSLVERR writing CTRL.START");
      foreach (axi[p]) axi[p].vif.start_written = 1;
    endtask

    task wait_init();
      bit              [31:0] status;
      bit                     slverr;
      longint unsigned        started = cycle;

      forever begin
        apb.read(pdc_sw_offset("STATUS"), status, slverr);
        if (slverr) tb_error("PSLVERR reading STATUS");
        if (status & pdc_sw_status_init_done()) break;
        if (cycle - started > init_limit)
          fail($sformatf("STATUS.INIT_DONE not set %0d clocks after CTRL.START", init_limit));
        repeat (16) @(negedge sys.clk);
      end
      init_done = 1;
      tb_info($sformatf("init done after %0d clocks", cycle - started));
    endtask

    task bring_up(bit short_waits = 1);
      reset();
      program_registers(short_waits);
      start_init();
      wait_init();
    endtask

    // -------------------------------------------------------------------------
    // Traffic helpers
    // -------------------------------------------------------------------------

    // Transactions issued by the masters and not yet answered
    function int unsigned pending();
      int unsigned total = 0;
      foreach (axi[p]) total += axi[p].pending();
      return total;
    endfunction

    task drain();
      while (pending() > 0) @(negedge sys.clk);
      repeat (4) @(negedge sys.clk);
    endtask

    // Issues one transaction on its port and waits for its response
    task issue_wait(pdc_tb_txn txn);
      axi[txn.port].send(txn);
      while (!txn.response_done) @(negedge sys.clk);
    endtask

    task reg_read(string name, output bit [31:0] data, input bit expect_error = 0);
      bit slverr;
      apb.read(pdc_sw_offset(name), data, slverr);
      if (slverr != expect_error)
        tb_error($sformatf("read of %s: PSLVERR %0d, expected %0d", name, slverr, expect_error));
    endtask

    task reg_write(string name, bit [31:0] data, input bit expect_error = 0);
      bit slverr;
      apb.write(pdc_sw_offset(name), data, slverr);
      if (slverr != expect_error)
        tb_error($sformatf(
                 "write of %s = 0x%08h: PSLVERR %0d, expected %0d", name, data, slverr, expect_error
                 ));
    endtask

    // -------------------------------------------------------------------------
    // Watchdog and result
    // -------------------------------------------------------------------------

    task watchdog();
      forever begin
        @(negedge sys.clk);
        if (finished) continue;
        if (apb.busy && cycle - apb.busy_since > 1000)
          fail($sformatf("APB transfer not completed after 1000 clocks (PREADY low)"));
        if (pending() > 0 && cycle - scoreboard.last_progress > progress_limit && !reset_active) begin
          report_ports();
          fail($sformatf(
               "no AXI handshake for %0d clocks (last at %0d) with %0d transactions pending",
               progress_limit,
               scoreboard.last_progress,
               pending()
               ));
        end
        if (cycle > cycle_limit) fail($sformatf("test ran past %0d clocks", cycle_limit));
      end
    endtask

    function void report_ports();
      foreach (axi[p]) begin
        pdc_tb_axi_master master = axi[p];
        tb_info($sformatf(
                "port %0d: AW %0d/%0d W %0d/%0d AR %0d/%0d B %0d/%0d R %0d/%0d queued AW %0d W %0d AR %0d, writes open %0d, reads open %0d",
                p,
                master.vif.awvalid,
                master.vif.awready,
                master.vif.wvalid,
                master.vif.wready,
                master.vif.arvalid,
                master.vif.arready,
                master.vif.bvalid,
                master.vif.bready,
                master.vif.rvalid,
                master.vif.rready,
                master.aw_queue.size(),
                master.w_queue.size(),
                master.ar_queue.size(),
                master.writes_accepted.size(),
                master.reads_in_flight
                ));
        if (master.aw_current != null)
          tb_info($sformatf("  AW presented: %s", master.aw_current.describe()));
        if (master.w_current != null)
          tb_info($sformatf("  W of %s at beat %0d", master.w_current.describe(), master.w_beat));
        if (master.ar_current != null)
          tb_info($sformatf("  AR presented: %s", master.ar_current.describe()));
        foreach (master.writes_accepted[i])
        tb_info($sformatf(
                "  awaiting B: %s (AW at %0d)",
                master.writes_accepted[i].describe(),
                master.writes_accepted[i].addr_cycle
                ));
        foreach (master.reads_accepted[id]) begin
          foreach (master.reads_accepted[id][i])
          tb_info($sformatf(
                  "  awaiting R: %s (AR at %0d)",
                  master.reads_accepted[id][i].describe(),
                  master.reads_accepted[id][i].addr_cycle
                  ));
        end
      end
    endfunction

    function void fail(string message);
      tb_error(message);
      finish();
    endfunction

    function void finish();
      if (finished) return;
      finished = 1;

      if (sys.phy_errors != 0) tb_error($sformatf("PHY model reported %0d errors", sys.phy_errors));
      if (pending() != 0)
        tb_error($sformatf("%0d transactions not completed at the end", pending()));
      else if (scoreboard.outstanding() != 0)
        tb_error(
            $sformatf(
            "scoreboard holds %0d open transactions or W beats at the end", scoreboard.outstanding()
            ));

      tb_info($sformatf(
              "bursts checked %0d, written bytes %0d, unwritten bytes %0d, reordered %0d",
              scoreboard.checked_bursts,
              scoreboard.checked_bytes,
              scoreboard.unchecked_bytes,
              scoreboard.reorder_count
              ));
      $display("RESULT %s test=%s build=%s seed=%0d cycles=%0d errors=%0d",
               error_count == 0 ? "PASS" : "FAIL", test_name, build.name, seed, cycle, error_count);
      $finish;
    endfunction
  endclass

endpackage
