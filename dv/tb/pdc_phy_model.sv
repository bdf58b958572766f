// =============================================================================
// pdc_phy_model.sv : DFI 1:2 PHY model with one DDR4 device per rank
// =============================================================================

module pdc_phy_model
  import pdc_pkg::Phases;
  import pdc_pkg::DfiAddrWidth;
  import pdc_pkg::BankWidth;
  import pdc_pkg::BgWidth;
  import pdc_ddr4_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // DFI command
    input logic [Phases-1:0]                   dfi_act_n_i,
    input logic [Phases-1:0][DfiAddrWidth-1:0] dfi_address_i,
    input logic [Phases-1:0][   BankWidth-1:0] dfi_bank_i,
    input logic [Phases-1:0][     BgWidth-1:0] dfi_bg_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_cs_n_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_cke_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_odt_i,
    input logic                                dfi_reset_n_i,

    // DFI write data
    input logic [Phases-1:0]                 dfi_wrdata_en_i,
    input logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_wrdata_i,
    input logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_wrdata_mask_i,

    // DFI read data
    input  logic [Phases-1:0]                 dfi_rddata_en_i,
    output logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_rddata_o,
    output logic [Phases-1:0]                 dfi_rddata_valid_o,
    output logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_rddata_dbi_o,

    // DFI init handshake
    input  logic dfi_init_start_i,
    output logic dfi_init_complete_o
);

  import pdc_dram_cfg_pkg::pdc_dram_cfg;

  localparam int unsigned Lanes = DQ_WIDTH / 8;
  localparam int unsigned BankGroupCount = (DEVICE_WIDTH == 8) ? 4 : 2;
  localparam int unsigned BusHistory = 64;

  // ---------------------------------------------------------------------------
  // Results read by the tests
  // ---------------------------------------------------------------------------

  // Counters and the log run from time zero across resets, so tests take
  // differences. errors is refreshed on the falling clock edge.
  int unsigned     errors;
  longint unsigned cycle;
  longint unsigned clocks;
  longint unsigned data_busy_clocks;
  longint unsigned command_count    [CommandCount];
  longint unsigned refresh_count    [       RANKS];
  longint unsigned last_act_cycle   [       RANKS];
  command_record_t last_command;
  command_record_t command_log      [           $];
  event            command_seen;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    longint      command_mclk;
    longint      start;
    longint      finish;
    int unsigned rank;
    bit          read;
  } bus_burst_t;

  pdc_dram_cfg    cfg;
  pdc_ddr4_log    log;
  pdc_ddr4_device device           [RANKS];
  pdc_ddr4_burst  write_bursts     [    $];
  pdc_ddr4_burst  read_bursts      [    $];
  bus_burst_t     bus_bursts       [    $];
  bit             init_started;
  bit             init_complete;
  longint         init_start_cycle;

  initial begin
    log              = model_log();
    errors           = 0;
    clocks           = 0;
    data_busy_clocks = 0;
    foreach (command_count[i]) command_count[i] = 0;
    foreach (refresh_count[r]) refresh_count[r] = 0;
    foreach (last_act_cycle[r]) last_act_cycle[r] = 0;
  end

  // ---------------------------------------------------------------------------
  // Protocol checker
  // ---------------------------------------------------------------------------

  pdc_dfi_checker #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS)
  ) u_checker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dfi_act_n_i        (dfi_act_n_i),
      .dfi_address_i      (dfi_address_i),
      .dfi_bank_i         (dfi_bank_i),
      .dfi_bg_i           (dfi_bg_i),
      .dfi_cs_n_i         (dfi_cs_n_i),
      .dfi_cke_i          (dfi_cke_i),
      .dfi_odt_i          (dfi_odt_i),
      .dfi_reset_n_i      (dfi_reset_n_i),
      .dfi_wrdata_en_i    (dfi_wrdata_en_i),
      .dfi_wrdata_i       (dfi_wrdata_i),
      .dfi_wrdata_mask_i  (dfi_wrdata_mask_i),
      .dfi_rddata_en_i    (dfi_rddata_en_i),
      .dfi_init_start_i   (dfi_init_start_i),
      .dfi_init_complete_i(dfi_init_complete_o)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void flag(longint mclk, int unsigned rank, string command, string rule,
                               string expected, string seen);
    log.report("phy", mclk, rank, command, rule, expected, seen);
  endfunction

  function automatic longint ceil_half(longint value);
    return (value + 1) >>> 1;
  endfunction

  function automatic void start_model();
    cfg = pdc_dram_cfg_pkg::cfg;
    if (cfg == null) $fatal(1, "pdc_phy_model: pdc_dram_cfg_pkg::cfg is null at reset release");
    if (cfg.dq_width != DQ_WIDTH || cfg.device_width != DEVICE_WIDTH || cfg.ranks != RANKS)
      flag(0, 0, "-", "build", $sformatf("DQ %0d x%0d ranks %0d", DQ_WIDTH, DEVICE_WIDTH, RANKS),
           $sformatf("cfg DQ %0d x%0d ranks %0d", cfg.dq_width, cfg.device_width, cfg.ranks));
    foreach (device[r]) device[r] = new(r, Lanes, BankGroupCount, cfg);
    write_bursts.delete();
    read_bursts.delete();
    bus_bursts.delete();
    init_started     = 1'b0;
    init_complete    = 1'b0;
    init_start_cycle = 0;
  endfunction

  function automatic void record_command(command_record_t record);
    record.cycle = cycle;
    last_command = record;
    command_count[record.command]++;
    if (record.command == CmdRef) refresh_count[record.rank]++;
    if (record.command == CmdAct) last_act_cycle[record.rank] = cycle;
    command_log.push_back(record);
    while (command_log.size() > int'(cfg.command_log_depth)) void'(command_log.pop_front());
    ->command_seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Shared data bus
  // ---------------------------------------------------------------------------

  // Same-rank pairs other than read-to-write belong to the device timing
  // checks, so a violation is reported once.
  function automatic void check_bus(bus_burst_t burst, string command);
    foreach (bus_bursts[i]) begin
      bus_burst_t  other = bus_bursts[i];
      bit          turnaround = other.read && !burst.read;
      bit          switch_rank = other.rank != burst.rank;
      longint      gap;
      int unsigned need;
      string       rule;
      if (!turnaround && !switch_rank) continue;
      if (turnaround) begin
        gap  = burst.start - other.finish;
        need = 2;
        rule = "read-to-write";
        if (switch_rank && cfg.rtrs > need) begin
          need = cfg.rtrs;
          rule = "tRTRS";
        end
      end else begin
        gap  = (burst.start >= other.start) ? burst.start - other.finish : other.start - burst.finish;
        need = cfg.rtrs;
        rule = "tRTRS";
      end
      if (gap < longint'(need)) begin
        flag(burst.command_mclk, burst.rank, command, rule, $sformatf("data gap >= %0d", need),
             $sformatf("%0d after %s on rank %0d", gap, other.read ? "RD" : "WR", other.rank));
        break;
      end
    end
    bus_bursts.push_back(burst);
  endfunction

  function automatic bit bus_busy(longint mclk);
    foreach (bus_bursts[i]) begin
      if (mclk >= bus_bursts[i].start && mclk < bus_bursts[i].finish) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void prune_bus(longint mclk);
    while (bus_bursts.size() > 0 && bus_bursts[0].finish + BusHistory < mclk) begin
      void'(bus_bursts.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Column commands
  // ---------------------------------------------------------------------------

  function automatic void start_column(command_record_t record, longint mclk);
    pdc_ddr4_burst burst = new(Lanes);
    bus_burst_t    window;
    int unsigned   latency;

    burst.rank         = record.rank;
    burst.command_mclk = mclk;
    if (record.command == CmdWr) begin
      latency         = cfg.cwl;
      burst.data_mclk = mclk + cfg.tphy_wrlat + cfg.tphy_wrdata;
      write_bursts.push_back(burst);
    end else begin
      latency           = device[record.rank].read_latency();
      burst.data_mclk   = mclk + latency;
      burst.enable_mclk = mclk + cfg.trddata_en + (device[record.rank].read_dbi() ? 2 : 0);
      read_bursts.push_back(burst);
    end

    window.command_mclk = mclk;
    window.start        = mclk + latency;
    window.finish       = mclk + latency + 4;
    window.rank         = record.rank;
    window.read         = record.command == CmdRd;
    check_bus(window, command_name(record.command));
  endfunction

  // Write data is taken where the latencies put it, whatever dfi_wrdata_en
  // shows, and the checker reports the enable separately.
  function automatic void capture_write(longint mclk, int unsigned phase);
    for (int k = 0; k < write_bursts.size(); k++) begin
      pdc_ddr4_burst burst = write_bursts[k];
      longint        offset = mclk - burst.data_mclk;
      if (offset < 0 || offset > 3) continue;
      for (int t = 0; t < 2; t++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          int unsigned n = (2 * int'(offset) + t) * Lanes + l;
          burst.data[n]  = dfi_wrdata_i[phase][t*DQ_WIDTH+l*8+:8];
          burst.pin_n[n] = !dfi_wrdata_mask_i[phase][t*Lanes+l];
        end
      end
    end
    while (write_bursts.size() > 0 && write_bursts[0].data_mclk + 3 <= mclk) begin
      pdc_ddr4_burst burst = write_bursts.pop_front();
      device[burst.rank].write_burst(burst);
    end
  endfunction

  function automatic void fetch_read(longint mclk);
    foreach (read_bursts[k]) begin
      pdc_ddr4_burst burst = read_bursts[k];
      if (!burst.filled && burst.data_mclk == mclk) begin
        longint start = (burst.enable_mclk > mclk) ? burst.enable_mclk : mclk;
        device[burst.rank].read_burst(burst);
        burst.ready_cycle[0] = ceil_half(start + 2) + cfg.read_delay;
        burst.ready_cycle[1] = ceil_half(start + 4) + cfg.read_delay;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle               <= 0;
      dfi_rddata_o        <= '0;
      dfi_rddata_valid_o  <= '0;
      dfi_rddata_dbi_o    <= '0;
      dfi_init_complete_o <= 1'b0;
      init_started  = 1'b0;
      init_complete = 1'b0;
      cfg           = null;
    end else begin
      if (cfg == null) start_model();

      // Init handshake
      if (dfi_init_start_i === 1'b1 && !init_started) begin
        init_started     = 1'b1;
        init_start_cycle = cycle;
        foreach (device[r]) device[r].init_started(2 * cycle);
      end
      if (init_started && !init_complete && cycle >= init_start_cycle + cfg.init_complete_delay) begin
        init_complete = 1'b1;
      end
      dfi_init_complete_o <= init_complete;

      // Two memory clocks per controller clock
      for (int p = 0; p < Phases; p++) begin
        automatic longint mclk = 2 * longint'(cycle) + p;
        for (int r = 0; r < RANKS; r++) begin
          automatic command_record_t record;
          record = device[r].clock(
            mclk,
            dfi_reset_n_i,
            dfi_cke_i[p][r],
            dfi_cs_n_i[p][r],
            dfi_act_n_i[p],
            dfi_address_i[p],
            dfi_bg_i[p],
            dfi_bank_i[p]
          );
          record.phase = p;
          if (record.command != CmdDes) begin
            record_command(record);
            if (record.command inside {CmdRd, CmdWr}) start_column(record, mclk);
          end
        end
        capture_write(mclk, p);
        fetch_read(mclk);
        if (dfi_init_complete_o) begin
          clocks++;
          if (bus_busy(mclk)) data_busy_clocks++;
        end
        prune_bus(mclk);
      end

      // Read beat for the next clock
      dfi_rddata_valid_o <= '0;
      if (read_bursts.size() > 0 && read_bursts[0].filled) begin
        automatic pdc_ddr4_burst burst = read_bursts[0];
        automatic int unsigned   beat = burst.beats_sent;
        automatic bit            gap;
        gap = cfg.read_gap_percent != 0 && $urandom_range(99) < cfg.read_gap_percent;
        if (burst.ready_cycle[beat] <= longint'(cycle) + 1 && !gap) begin
          for (int p = 0; p < Phases; p++) begin
            for (int t = 0; t < 2; t++) begin
              for (int l = 0; l < int'(Lanes); l++) begin
                automatic int unsigned n = (4 * beat + 2 * p + t) * Lanes + l;
                dfi_rddata_o[p][t*DQ_WIDTH+l*8+:8] <= burst.data[n];
                dfi_rddata_dbi_o[p][t*Lanes+l]     <= !burst.pin_n[n];
              end
            end
          end
          dfi_rddata_valid_o <= '1;
          burst.beats_sent++;
          if (burst.beats_sent == 2) void'(read_bursts.pop_front());
        end
      end

      cycle <= cycle + 1;
    end
  end

  always @(negedge clk_i) errors = log.errors;

  final begin
    $display("pdc_phy_model: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REF %0d MRS %0d",
             command_count[CmdAct], command_count[CmdRd], command_count[CmdWr],
             command_count[CmdPre], command_count[CmdPrea], command_count[CmdRef],
             command_count[CmdMrs]);
    $display("pdc_phy_model: %0d reads in flight, %0d errors", read_bursts.size(), log.errors);
  end

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------

  function automatic void backdoor_write(int unsigned rank, int unsigned bg, int unsigned bank,
                                         int unsigned row, int unsigned column, int unsigned lane,
                                         byte unsigned value);
    device[rank].store(bg, bank, row, column, lane, value);
  endfunction

  function automatic byte unsigned backdoor_read(int unsigned rank, int unsigned bg,
                                                 int unsigned bank, int unsigned row,
                                                 int unsigned column, int unsigned lane);
    return device[rank].load(bg, bank, row, column, lane);
  endfunction

endmodule
