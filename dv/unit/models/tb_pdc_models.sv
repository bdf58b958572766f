// =============================================================================
// tb_pdc_models.sv : self-test of the PHY, device and DFI checker models
// =============================================================================

module tb_pdc_models
  import pdc_pkg::Phases;
  import pdc_pkg::DfiAddrWidth;
  import pdc_pkg::BankWidth;
  import pdc_pkg::BgWidth;
  import pdc_dram_cfg_pkg::*;
  import pdc_ddr4_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 2
);

  localparam int unsigned DqWidth = DQ_WIDTH;
  localparam int unsigned DeviceWidth = DEVICE_WIDTH;
  localparam int unsigned Ranks = RANKS;
  localparam int unsigned Lanes = DqWidth / 8;
  localparam int unsigned LastRank = Ranks - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DFI
  // ---------------------------------------------------------------------------

  logic                                clk;
  logic                                rst_n;

  logic [Phases-1:0]                   dfi_act_n;
  logic [Phases-1:0][DfiAddrWidth-1:0] dfi_address;
  logic [Phases-1:0][   BankWidth-1:0] dfi_bank;
  logic [Phases-1:0][     BgWidth-1:0] dfi_bg;
  logic [Phases-1:0][       Ranks-1:0] dfi_cs_n;
  logic [Phases-1:0][       Ranks-1:0] dfi_cke;
  logic [Phases-1:0][       Ranks-1:0] dfi_odt;
  logic                                dfi_reset_n;
  logic [Phases-1:0]                   dfi_wrdata_en;
  logic [Phases-1:0][   2*DqWidth-1:0] dfi_wrdata;
  logic [Phases-1:0][   DqWidth/4-1:0] dfi_wrdata_mask;
  logic [Phases-1:0]                   dfi_rddata_en;
  logic [Phases-1:0][   2*DqWidth-1:0] dfi_rddata;
  logic [Phases-1:0]                   dfi_rddata_valid;
  logic [Phases-1:0][   DqWidth/4-1:0] dfi_rddata_dbi;
  logic                                dfi_init_start;
  logic                                dfi_init_complete;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pdc_phy_model #(
      .DQ_WIDTH    (DqWidth),
      .DEVICE_WIDTH(DeviceWidth),
      .RANKS       (Ranks)
  ) u_phy (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .dfi_act_n_i        (dfi_act_n),
      .dfi_address_i      (dfi_address),
      .dfi_bank_i         (dfi_bank),
      .dfi_bg_i           (dfi_bg),
      .dfi_cs_n_i         (dfi_cs_n),
      .dfi_cke_i          (dfi_cke),
      .dfi_odt_i          (dfi_odt),
      .dfi_reset_n_i      (dfi_reset_n),
      .dfi_wrdata_en_i    (dfi_wrdata_en),
      .dfi_wrdata_i       (dfi_wrdata),
      .dfi_wrdata_mask_i  (dfi_wrdata_mask),
      .dfi_rddata_en_i    (dfi_rddata_en),
      .dfi_rddata_o       (dfi_rddata),
      .dfi_rddata_valid_o (dfi_rddata_valid),
      .dfi_rddata_dbi_o   (dfi_rddata_dbi),
      .dfi_init_start_i   (dfi_init_start),
      .dfi_init_complete_o(dfi_init_complete)
  );

  // ---------------------------------------------------------------------------
  // Scripted stream, keyed by memory clock
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [Ranks-1:0] cs_n;
    logic             act_n;
    logic [17:0]      address;
    logic [1:0]       bg;
    logic [1:0]       bank;
  } slot_t;

  typedef struct packed {
    logic [2*DqWidth-1:0] data;
    logic [DqWidth/4-1:0] mask;
  } data_slot_t;

  slot_t                                          command_at       [longint];
  logic            [ Ranks-1:0]                   cke_at           [longint];
  longint                                         reset_high_mclk;
  bit                                             wrdata_en_at     [longint];
  bit                                             rddata_en_at     [longint];
  logic            [ Ranks-1:0]                   odt_at           [longint];
  data_slot_t                                     wrdata_at        [longint];
  logic            [ Ranks-1:0]                   cke_level;
  longint unsigned                                cycle;

  logic            [Phases-1:0]                   next_act_n;
  logic            [Phases-1:0][DfiAddrWidth-1:0] next_address;
  logic            [Phases-1:0][   BankWidth-1:0] next_bank;
  logic            [Phases-1:0][     BgWidth-1:0] next_bg;
  logic            [Phases-1:0][       Ranks-1:0] next_cs_n;
  logic            [Phases-1:0][       Ranks-1:0] next_cke;
  logic            [Phases-1:0][       Ranks-1:0] next_odt;
  logic            [Phases-1:0]                   next_wrdata_en;
  logic            [Phases-1:0][   2*DqWidth-1:0] next_wrdata;
  logic            [Phases-1:0][   DqWidth/4-1:0] next_wrdata_mask;
  logic            [Phases-1:0]                   next_rddata_en;

  function automatic void drive_phase(int p, longint mclk);
    slot_t slot;
    if (cke_at.exists(mclk)) cke_level = cke_at[mclk];
    next_cke[p] = cke_level;
    if (command_at.exists(mclk)) begin
      slot            = command_at[mclk];
      next_cs_n[p]    = slot.cs_n;
      next_act_n[p]   = slot.act_n;
      next_address[p] = slot.address;
      next_bg[p]      = slot.bg;
      next_bank[p]    = slot.bank;
    end else begin
      next_cs_n[p]    = '1;
      next_act_n[p]   = 1'b1;
      next_address[p] = '0;
      next_bg[p]      = '0;
      next_bank[p]    = '0;
    end
    next_wrdata_en[p] = wrdata_en_at.exists(mclk);
    next_rddata_en[p] = rddata_en_at.exists(mclk);
    next_odt[p]       = odt_at.exists(mclk) ? odt_at[mclk] : '0;
    if (wrdata_at.exists(mclk)) begin
      next_wrdata[p]      = wrdata_at[mclk].data;
      next_wrdata_mask[p] = wrdata_at[mclk].mask;
    end else begin
      next_wrdata[p]      = '0;
      next_wrdata_mask[p] = '0;
    end
  endfunction

  // Values for sample n are driven after edge n - 1, as a registered
  // controller would, so mclk numbering matches the PHY model.
  task automatic drive_cycle(longint unsigned sample);
    for (int p = 0; p < Phases; p++) drive_phase(p, 2 * longint'(sample) + p);
    dfi_cs_n        <= next_cs_n;
    dfi_act_n       <= next_act_n;
    dfi_address     <= next_address;
    dfi_bg          <= next_bg;
    dfi_bank        <= next_bank;
    dfi_cke         <= next_cke;
    dfi_odt         <= next_odt;
    dfi_wrdata_en   <= next_wrdata_en;
    dfi_wrdata      <= next_wrdata;
    dfi_wrdata_mask <= next_wrdata_mask;
    dfi_rddata_en   <= next_rddata_en;
    dfi_reset_n     <= (2 * longint'(sample) >= reset_high_mclk);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      cke_level = '0;
      drive_cycle(0);
    end else begin
      drive_cycle(cycle + 1);
      cycle <= cycle + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference memory and read monitor
  // ---------------------------------------------------------------------------

  typedef struct packed {
    longint      mclk;
    int unsigned rank;
    int unsigned latency;
  } read_t;

  byte unsigned reference    [longint unsigned];
  byte unsigned expect_data  [    $];
  read_t        reads        [    $];
  bit           dm_mode      [Ranks];
  bit           wdbi_mode    [Ranks];
  bit           rdbi_mode    [Ranks];
  int unsigned  open_row     [Ranks]            [16];
  int unsigned  data_errors;
  int unsigned  beats_seen;
  int unsigned  beat_index;
  bit           check_timing;

  function automatic longint unsigned reference_key(int unsigned rank, int unsigned bg,
                                                    int unsigned bank, int unsigned row,
                                                    int unsigned column, int unsigned lane);
    return {30'd0, rank[0], bg[1:0], bank[1:0], row[15:0], column[9:0], lane[2:0]};
  endfunction

  function automatic byte unsigned reference_byte(int unsigned rank, int unsigned bg,
                                                  int unsigned bank, int unsigned row,
                                                  int unsigned column, int unsigned lane);
    longint unsigned key = reference_key(rank, bg, bank, row, column, lane);
    if (reference.exists(key)) return reference[key];
    return unwritten_byte(rank, bg, bank, row, column, lane);
  endfunction

  function automatic int zeros(byte unsigned value);
    return 8 - $countones(value);
  endfunction

  // Beats are checked in READ order against the reference, after undoing
  // read DBI, and the DBI flags against the DDR4 rule.
  always @(posedge clk) begin
    if (rst_n && dfi_rddata_valid != '0) begin
      read_t read;
      if (dfi_rddata_valid != '1) begin
        $display("models: rddata_valid %b at cycle %0d", dfi_rddata_valid, cycle);
        data_errors++;
      end
      if (reads.size() == 0) begin
        $display("models: read beat with no read at cycle %0d", cycle);
        data_errors++;
      end else begin
        read = reads[0];
        if (check_timing) begin
          automatic longint earliest;
          earliest = (read.mclk + read.latency + 2 + 2 * beat_index + 1) / 2 + cfg.read_delay;
          if (longint'(cycle) != earliest) begin
            $display("models: beat %0d of read at mclk %0d in cycle %0d, expected %0d", beat_index,
                     read.mclk, cycle, earliest);
            data_errors++;
          end
        end
        for (int p = 0; p < Phases; p++) begin
          for (int t = 0; t < 2; t++) begin
            for (int l = 0; l < int'(Lanes); l++) begin
              automatic byte unsigned value = dfi_rddata[p][t*DqWidth+l*8+:8];
              automatic bit           dbi = dfi_rddata_dbi[p][t*Lanes+l];
              automatic byte unsigned want = expect_data.pop_front();
              if (dbi) value = ~value;
              if (value != want || dbi != (rdbi_mode[read.rank] && zeros(want) > 4)) begin
                if (data_errors < 10)
                  $display(
                      "models: read data mismatch cycle %0d lane %0d: %h dbi %0d, want %h",
                      cycle,
                      l,
                      value,
                      dbi,
                      want
                  );
                data_errors++;
              end
            end
          end
        end
        beats_seen++;
        beat_index++;
        if (beat_index == 2) begin
          beat_index = 0;
          void'(reads.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Script helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned write_phase();
    return (cfg.tphy_wrlat + cfg.tphy_wrdata) % 2;
  endfunction

  function automatic int unsigned read_phase();
    return cfg.trddata_en % 2;
  endfunction

  function automatic longint align(longint mclk, int unsigned phase);
    return (mclk % 2 == phase) ? mclk : mclk + 1;
  endfunction

  function automatic logic [17:0] encode(command_e command, int unsigned row, int unsigned column,
                                         logic [13:0] opcode);
    logic [17:0] address = '0;
    case (command)
      CmdAct:         address = 18'(row);
      CmdMrs:         address = {4'b0000, opcode};
      CmdRef, CmdSre: address[16:14] = 3'b001;
      CmdPre:         address[16:14] = 3'b010;
      CmdPrea:        address = {4'b0010, 14'h0400};
      CmdWr:          address = {4'b0100, 4'b0100, 10'(column)};
      CmdRd:          address = {4'b0101, 4'b0100, 10'(column)};
      CmdZqcl:        address = {4'b0110, 14'h0400};
      CmdZqcs:        address[16:14] = 3'b110;
      default:        address = '1;
    endcase
    return address;
  endfunction

  function automatic void put(longint mclk, int unsigned rank, command_e command,
                              int unsigned bg = 0, int unsigned bank = 0, int unsigned row = 0,
                              int unsigned column = 0, logic [13:0] opcode = '0);
    slot_t slot;
    if (command_at.exists(mclk)) begin
      slot = command_at[mclk];
    end else begin
      slot      = '0;
      slot.cs_n = '1;
    end
    slot.cs_n[rank] = 1'b0;
    slot.act_n      = (command != CmdAct);
    slot.address    = encode(command, row, column, opcode);
    slot.bg         = 2'(bg);
    slot.bank       = 2'(bank);
    if (command == CmdMrs) {slot.bg[0], slot.bank} = 3'(bank);
    command_at[mclk] = slot;
  endfunction

  function automatic void set_cke(longint mclk, int unsigned rank, bit value);
    logic   [Ranks-1:0] level = '0;
    longint             latest = -1;
    foreach (cke_at[m]) begin
      if (m <= mclk && m > latest) begin
        latest = m;
        level  = cke_at[m];
      end
    end
    level[rank]  = value;
    cke_at[mclk] = level;
    foreach (cke_at[m]) if (m > mclk) cke_at[m][rank] = value;
  endfunction

  function automatic void add_odt(int unsigned rank, bit read, longint mclk, int unsigned latency);
    for (int k = 0; k < int'(Ranks); k++) begin
      if (cfg.odt_map[(read?4 : 0)+2*rank+k]) begin
        for (int i = 0; i < 6; i++) begin
          longint m = mclk + latency - 2 + i;
          if (!odt_at.exists(m)) odt_at[m] = '0;
          odt_at[m][k] = 1'b1;
        end
      end
    end
  endfunction

  function automatic void activate(longint mclk, int unsigned rank, int unsigned bg,
                                   int unsigned bank, int unsigned row);
    put(mclk, rank, CmdAct, bg, bank, row);
    open_row[rank][bg*4+bank] = row;
  endfunction

  // Bytes with mask bit set are kept (DM) or sent inverted (write DBI)
  function automatic void write(longint mclk, int unsigned rank, int unsigned bg, int unsigned bank,
                                int unsigned column, bit [63:0] keep = '1);
    longint      data_mclk = mclk + cfg.tphy_wrlat + cfg.tphy_wrdata;
    int unsigned row = open_row[rank][bg*4+bank];
    put(mclk, rank, CmdWr, bg, bank, 0, column);
    for (int i = 0; i < 4; i++) wrdata_en_at[mclk+cfg.tphy_wrlat+i] = 1'b1;
    add_odt(rank, 1'b0, mclk, cfg.cwl);
    for (int i = 0; i < 4; i++) begin
      data_slot_t slot = '0;
      for (int t = 0; t < 2; t++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          int unsigned  transfer = 2 * i + t;
          byte unsigned value = byte'($urandom);
          bit           mask = 1'b0;
          if (dm_mode[rank] && !keep[transfer*Lanes+l]) begin
            mask = 1'b1;
          end else begin
            reference[reference_key(rank, bg, bank, row, column+transfer, l)] = value;
            if (wdbi_mode[rank] && zeros(value) > 4) begin
              mask  = 1'b1;
              value = ~value;
            end
          end
          slot.data[t*DqWidth+l*8+:8] = value;
          slot.mask[t*Lanes+l]        = mask;
        end
      end
      wrdata_at[data_mclk+i] = slot;
    end
  endfunction

  function automatic void read(longint mclk, int unsigned rank, int unsigned bg, int unsigned bank,
                               int unsigned column);
    int unsigned row = open_row[rank][bg*4+bank];
    int unsigned latency = cfg.cl + (rdbi_mode[rank] ? 2 : 0);
    int unsigned shift = rdbi_mode[rank] ? 2 : 0;
    read_t       entry;
    put(mclk, rank, CmdRd, bg, bank, 0, column);
    for (int i = 0; i < 4; i++) rddata_en_at[mclk+cfg.trddata_en+shift+i] = 1'b1;
    add_odt(rank, 1'b1, mclk, latency);
    for (int transfer = 0; transfer < 8; transfer++) begin
      for (int l = 0; l < int'(Lanes); l++)
      expect_data.push_back(reference_byte(rank, bg, bank, row, column + transfer, l));
    end
    entry.mclk    = mclk;
    entry.rank    = rank;
    entry.latency = latency;
    reads.push_back(entry);
  endfunction

  function automatic void mode_register(longint mclk, int unsigned rank, int unsigned index,
                                        logic [13:0] opcode);
    put(mclk, rank, CmdMrs, 0, index, 0, 0, opcode);
    if (index == 5) begin
      dm_mode[rank]   = opcode[10];
      wdbi_mode[rank] = opcode[11];
      rdbi_mode[rank] = opcode[12];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario control
  // ---------------------------------------------------------------------------

  int unsigned passed;
  int unsigned failed;
  logic [13:0] mr_image[7] = '{
      14'h0730,
      14'h0301,
      14'h0010,
      14'h0000,
      14'h0000,
      14'h0400,
      14'h0814
  };

  function automatic void new_cfg();
    cfg              = new;
    cfg.dq_width     = DqWidth;
    cfg.device_width = DeviceWidth;
    cfg.ranks        = Ranks;
    cfg.init_reset   = 200;
    cfg.init_cke     = 400;
  endfunction

  function automatic void clear_script();
    command_at.delete();
    cke_at.delete();
    wrdata_en_at.delete();
    rddata_en_at.delete();
    odt_at.delete();
    wrdata_at.delete();
    reference.delete();
    expect_data.delete();
    reads.delete();
    foreach (dm_mode[r]) begin
      dm_mode[r]   = 1'b1;
      wdbi_mode[r] = 1'b0;
      rdbi_mode[r] = 1'b0;
    end
    reset_high_mclk = 64'h7fff_ffff_ffff;
    foreach (open_row[r, b]) open_row[r][b] = 0;
    beat_index   = 0;
    check_timing = 1'b1;
  endfunction

  task automatic reset_models();
    rst_n          = 1'b0;
    dfi_init_start = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 dfi_init_start = 1'b1;
  endtask

  // Legal power-up, returns the first mclk of normal operation
  function automatic longint script_init(logic [13:0] mr5 = 14'h0400, bit skip_zqcl = 1'b0);
    longint      mclk;
    int unsigned order[7] = '{3, 6, 5, 4, 2, 1, 0};
    reset_high_mclk = 2 + cfg.init_reset + 2 * cfg.init_complete_delay + 8;
    mclk            = reset_high_mclk + cfg.init_cke + 2;
    for (int r = 0; r < int'(Ranks); r++) set_cke(mclk, r, 1'b1);
    mclk += cfg.xpr;
    foreach (order[i]) begin
      for (int r = 0; r < int'(Ranks); r++) begin
        mode_register(align(mclk + 2 * r, 0), r, order[i],
                      order[i] == 5 ? mr5 : mr_image[order[i]]);
      end
      mclk = align(mclk + cfg.mrd, 0);
    end
    mclk = align(mclk - cfg.mrd + cfg.mod + 2, 0);
    if (!skip_zqcl) begin
      for (int r = 0; r < int'(Ranks); r++) put(mclk + 2 * r, r, CmdZqcl);
    end
    return align(mclk + cfg.zqinit + 4, 0);
  endfunction

  // Fresh configuration and script, up to the end of init
  function automatic longint start_case(logic [13:0] mr5 = 14'h0400, bit skip_zqcl = 1'b0);
    new_cfg();
    clear_script();
    return script_init(mr5, skip_zqcl);
  endfunction

  function automatic longint script_end();
    longint last = 0;
    foreach (command_at[m]) if (m > last) last = m;
    foreach (wrdata_at[m]) if (m > last) last = m;
    foreach (rddata_en_at[m]) if (m > last) last = m;
    foreach (cke_at[m]) if (m > last) last = m;
    return last;
  endfunction

  // Runs the script and compares the errors raised with the rule expected
  task automatic run(string name, string rule = "", int unsigned count = 1,
                     int unsigned extra = 80);
    int unsigned     errors_before = model_log().errors;
    int unsigned     rule_before = (rule == "") ? 0 : model_log().count(rule);
    int unsigned     data_before = data_errors;
    longint unsigned last = script_end();
    int unsigned     raised;
    int unsigned     matched;
    bit              ok;

    while (2 * longint'(cycle) < last + 2 * extra) @(posedge clk);
    raised  = model_log().errors - errors_before;
    matched = (rule == "") ? 0 : model_log().count(rule) - rule_before;
    ok      = (rule == "") ? (raised == 0) : (raised == count && matched == count);
    if (reads.size() != 0 || expect_data.size() != 0) begin
      $display("models: %s: %0d reads not returned", name, reads.size());
      ok = 1'b0;
    end
    if (data_errors != data_before) ok = 1'b0;
    if (ok) passed++;
    else failed++;
    $display("models: %-28s %s (errors %0d, %s %0d)", name, ok ? "pass" : "FAIL", raised,
             rule == "" ? "none expected" : rule, matched);
  endtask

  task automatic scenario(string name, string rule = "", int unsigned count = 1);
    clear_script();
    reset_models();
    run(name, rule, count);
  endtask

  task automatic finish(string name, string rule, int unsigned count = 1);
    reset_models();
    run(name, rule, count);
  endtask

  // Two ACTs (bank 0 then the given bank group and bank) followed, for
  // tRCD, by a READ two clocks early
  task automatic violation_act_pair(int unsigned first_bg, int unsigned bg, int unsigned bank,
                                    int unsigned distance, string rule);
    longint t;
    t = start_case();
    activate(t, 0, first_bg, 0, 1);
    if (rule == "tRCD") read(t + cfg.rcd - 2, 0, first_bg, 0, 0);
    else activate(t + distance, 0, bg, bank, 1);
    finish(rule, rule);
  endtask

  function automatic void self_refresh(longint mclk, int unsigned rank, int unsigned length);
    put(mclk, rank, CmdSre);
    set_cke(mclk, rank, 1'b0);
    set_cke(mclk + length, rank, 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  initial begin
    longint t;
    longint w;
    passed      = 0;
    failed      = 0;
    data_errors = 0;
    rst_n       = 1'b0;
    new_cfg();

    // Legal round trip with DM, one partial write
    clear_script();
    t = script_init();
    activate(t, 0, 0, 1, 'h1234);
    activate(t + cfg.rrd_s, 0, 1, 2, 'h0042);
    w = align(t + cfg.rcd + cfg.rrd_s, write_phase());
    write(w, 0, 0, 1, 'h008);
    write(w + cfg.ccd_s, 0, 1, 2, 'h010, 64'h00FF_F0F0_0F0F_FF00);
    t = align(w + cfg.ccd_s + cfg.cwl + 4 + cfg.wtr_l, read_phase());
    read(t, 0, 0, 1, 'h008);
    read(t + cfg.ccd_s, 0, 1, 2, 'h010);
    read(t + cfg.ccd_s + cfg.ccd_l, 0, 1, 2, 'h3F8);
    reset_models();
    run("dm round trip");

    // Write DBI
    t = start_case(14'h0800);
    activate(t, LastRank, 1, 3, 'h0777);
    w = align(t + cfg.rcd, write_phase());
    write(w, LastRank, 1, 3, 'h100);
    read(align(w + cfg.cwl + 4 + cfg.wtr_l, read_phase()), LastRank, 1, 3, 'h100);
    reset_models();
    run("write dbi round trip");

    // Read DBI with DM
    clear_script();
    t = script_init(14'h1400);
    activate(t, 0, 0, 0, 'h0001);
    w = align(t + cfg.rcd, write_phase());
    write(w, 0, 0, 0, 'h000, 64'hFFFF_0000_FFFF_00FF);
    t = align(w + cfg.cwl + 4 + cfg.wtr_l, read_phase());
    read(t, 0, 0, 0, 'h000);
    read(t + cfg.ccd_l, 0, 0, 0, 'h040);
    reset_models();
    run("read dbi round trip");

    // Delayed and gapped read return
    new_cfg();
    cfg.read_delay       = 3;
    cfg.read_gap_percent = 50;
    clear_script();
    t = script_init();
    activate(t, 0, 0, 2, 'h0010);
    activate(t + cfg.rrd_s, 0, 1, 2, 'h0010);
    t = align(t + cfg.rrd_s + cfg.rcd, read_phase());
    for (int i = 0; i < 8; i++) read(t + i * cfg.ccd_s, 0, i % 2, 2, 8 * i);
    reset_models();
    check_timing = 1'b0;
    run("read return delay and gaps");

    // Legal stream at the minimum distances
    t = start_case();
    activate(t, 0, 0, 0, 10);
    activate(t + 6, 0, 1, 0, 20);
    activate(t + 13, 0, 0, 1, 30);
    activate(t + 19, 0, 1, 1, 40);
    activate(t + 32, 0, 0, 2, 50);
    read(t + 15, 0, 0, 0, 'h000);
    read(t + 21, 0, 1, 0, 'h008);
    read(t + 29, 0, 0, 1, 'h010);
    write(t + 39, 0, 1, 1, 'h018);
    write(t + 45, 0, 1, 0, 'h008);
    read(t + 63, 0, 0, 0, 'h020);
    read(t + 69, 0, 1, 0, 'h008);
    put(t + 72, 0, CmdPre, 0, 0);
    put(t + 78, 0, CmdPre, 1, 0);
    put(t + 100, 0, CmdPrea);
    put(t + 115, 0, CmdRef);
    put(t + 489, 0, CmdRef);
    put(t + 863, 0, CmdZqcs);
    activate(t + 991, 0, 0, 0, 11);
    put(t + 1027, 0, CmdPre, 0, 0);
    put(t + 1042, 0, CmdSre);
    set_cke(t + 1042, 0, 1'b0);
    set_cke(t + 1049, 0, 1'b1);
    activate(t + 1434, 0, 0, 0, 12);
    read(t + 1817, 0, 0, 0, 'h000);
    put(t + 1850, 0, CmdPre, 0, 0);
    mode_register(t + 1865, 0, 1, mr_image[1]);
    mode_register(t + 1873, 0, 6, mr_image[6]);
    activate(t + 1897, 0, 0, 0, 13);
    if (Ranks > 1) begin
      activate(t + 1900, 1, 0, 0, 14);
      read(t + 1915, 0, 0, 0, 'h040);
      read(t + 1921, 1, 0, 0, 'h040);
      write(t + 1931, 1, 0, 0, 'h040);
      write(t + 1937, 0, 0, 0, 'h040);
      read(t + 1955, 1, 0, 0, 'h040);
      read(t + 1961, 0, 0, 0, 'h040);
    end
    reset_models();
    run("legal stream at minimums");

    // Bank and rank timing, one violation each
    violation_act_pair(0, 0, 0, 0, "tRCD");
    violation_act_pair(0, 1, 0, 4, "tRRD_S");
    violation_act_pair(0, 0, 1, 6, "tRRD_L");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    put(t + 34, 0, CmdPre, 0, 0);
    finish("tRAS", "tRAS");

    new_cfg();
    cfg.rc = 60;
    clear_script();
    t = script_init();
    activate(t, 0, 0, 0, 1);
    put(t + 36, 0, CmdPre, 0, 0);
    activate(t + 56, 0, 0, 0, 2);
    finish("tRC", "tRC");

    new_cfg();
    cfg.rc = 40;
    clear_script();
    t = script_init();
    activate(t, 0, 0, 0, 1);
    put(t + 36, 0, CmdPre, 0, 0);
    activate(t + 50, 0, 0, 0, 2);
    finish("tRP", "tRP");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    read(t + 31, 0, 0, 0, 0);
    put(t + 36, 0, CmdPre, 0, 0);
    finish("tRTP", "tRTP");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    write(t + 15, 0, 0, 0, 0);
    put(t + 45, 0, CmdPre, 0, 0);
    finish("write recovery", "tWR");

    // PREA against every open bank, early by one memory clock and on time
    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 0, 0, 1);
      activate(t + 20, 0, 1, 3, 1);
      put(t + 55 + late, 0, CmdPrea);
      finish(late ? "PREA at tRAS" : "PREA before tRAS", late ? "" : "tRAS");
    end

    t = start_case();
    activate(t, 0, 0, 0, 1);
    activate(t + 6, 0, 1, 0, 1);
    put(t + 30, 0, CmdPrea);
    finish("PREA early for two banks", "tRAS", 2);

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 0, 0, 1);
      activate(t + 6, 0, 1, 2, 1);
      read(t + 41, 0, 1, 2, 0);
      put(t + 48 + late, 0, CmdPrea);
      finish(late ? "PREA at tRTP" : "PREA before tRTP", late ? "" : "tRTP");
    end

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 0, 0, 1);
      activate(t + 6, 0, 1, 2, 1);
      write(t + 21, 0, 1, 2, 0);
      put(t + 51 + late, 0, CmdPrea);
      finish(late ? "PREA at write recovery" : "PREA before write recovery", late ? "" : "tWR");
    end

    if (Ranks > 1) begin
      t = start_case();
      activate(t, 1, 0, 0, 1);
      activate(t + 20, 0, 1, 1, 1);
      put(t + 40, 1, CmdPrea);
      finish("PREA beside other rank ACT", "");
    end

    // Commands that need every bank closed, tRP after PREA
    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 1, 1, 1);
      put(t + 36, 0, CmdPrea);
      put(t + 50 + late, 0, CmdRef);
      finish(late ? "REF at tRP after PREA" : "REF before tRP after PREA", late ? "" : "tRP");
    end

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 1, 1, 1);
      put(t + 36, 0, CmdPrea);
      self_refresh(t + 50 + late, 0, 20);
      finish(late ? "SRE at tRP after PREA" : "SRE before tRP after PREA", late ? "" : "tRP");
    end

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      put(t, 0, CmdRef);
      self_refresh(t + 373 + late, 0, 20);
      finish(late ? "SRE at tRFC" : "SRE before tRFC", late ? "" : "tRFC");
    end

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 0, 2, 1);
      put(t + 36, 0, CmdPrea);
      put(t + 50 + late, 0, CmdZqcs);
      finish(late ? "ZQCS at tRP after PREA" : "ZQCS before tRP after PREA", late ? "" : "tRP");
    end

    for (int late = 0; late < 2; late++) begin
      t = start_case();
      activate(t, 0, 0, 2, 1);
      put(t + 36, 0, CmdPre, 0, 2);
      mode_register(t + 50 + late, 0, 1, mr_image[1]);
      finish(late ? "MRS at tRP after PRE" : "MRS before tRP after PRE", late ? "" : "tRP");
    end

    t = start_case();
    activate(t, 0, 0, 0, 1);
    activate(t + 6, 0, 1, 0, 1);
    read(t + 21, 0, 0, 0, 0);
    read(t + 23, 0, 1, 0, 0);
    check_timing = 1'b0;
    finish("tCCD_S", "tCCD_S");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    read(t + 21, 0, 0, 0, 0);
    read(t + 25, 0, 0, 0, 8);
    finish("tCCD_L", "tCCD_L");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    activate(t + 7, 0, 1, 0, 1);
    activate(t + 14, 0, 0, 1, 1);
    activate(t + 21, 0, 1, 1, 1);
    activate(t + 28, 0, 0, 2, 1);
    finish("tFAW", "tFAW");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    activate(t + 6, 0, 1, 0, 1);
    write(t + 21, 0, 0, 0, 0);
    read(t + 37, 0, 1, 0, 0);
    finish("tWTR_S", "tWTR_S");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    write(t + 21, 0, 0, 0, 0);
    read(t + 41, 0, 0, 0, 0);
    finish("tWTR_L", "tWTR_L");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    read(t + 21, 0, 0, 0, 0);
    write(t + 29, 0, 0, 0, 8);
    finish("read-to-write turnaround", "read-to-write");

    if (Ranks > 1) begin
      t = start_case();
      activate(t, 0, 0, 0, 1);
      activate(t + 2, 1, 0, 0, 1);
      read(t + 21, 0, 0, 0, 0);
      read(t + 25, 1, 0, 0, 0);
      finish("rank switch", "tRTRS");
    end

    // Maintenance timing
    t = start_case();
    put(t, 0, CmdRef);
    put(t + 300, 0, CmdRef);
    finish("tRFC", "tRFC");

    t = start_case();
    mode_register(t, 0, 1, mr_image[1]);
    mode_register(t + 6, 0, 1, mr_image[1]);
    finish("tMRD", "tMRD");

    t = start_case();
    mode_register(t, 0, 1, mr_image[1]);
    activate(t + 20, 0, 0, 0, 1);
    finish("tMOD", "tMOD");

    t = start_case();
    activate(t - 40, 0, 0, 0, 1);
    finish("tZQinit", "tZQinit");

    t = start_case();
    put(t, 0, CmdZqcs);
    activate(t + 100, 0, 0, 0, 1);
    finish("tZQCS", "tZQCS");

    new_cfg();
    cfg.xpr = 384;
    clear_script();
    t       = script_init();
    cfg.xpr = 385;
    finish("tXPR", "tXPR");

    t = start_case();
    self_refresh(t, 0, 20);
    activate(t + 320, 0, 0, 0, 1);
    finish("tXS", "tXS");

    t = start_case();
    self_refresh(t, 0, 20);
    activate(t + 420, 0, 0, 0, 1);
    read(t + 621, 0, 0, 0, 0);
    finish("tXSDLL", "tXSDLL");

    t = start_case();
    self_refresh(t, 0, 4);
    finish("tCKESR", "tCKESR");

    t = start_case();
    mode_register(t, 0, 0, mr_image[0]);
    activate(t + 30, 0, 0, 0, 1);
    read(t + 45, 0, 0, 0, 0);
    finish("tDLLK", "tDLLK");

    t               = start_case();
    reset_high_mclk = 100;
    finish("RESET_n wait", "T_INIT_RESET");

    t = start_case();
    reset_high_mclk += 100;
    finish("CKE wait", "T_INIT_CKE", Ranks);

    // Bank state
    t = start_case();
    activate(t, 0, 0, 0, 1);
    activate(t + 60, 0, 0, 0, 2);
    finish("ACT to open bank", "bank state");

    t = start_case();
    read(t + 21, 0, 0, 0, 0);
    finish("RD to closed bank", "bank state");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    put(t + 60, 0, CmdRef);
    finish("REF with bank open", "bank state");

    t = start_case();
    activate(t, 0, 1, 2, 1);
    mode_register(t + 60, 0, 1, mr_image[1]);
    finish("MRS with bank open", "bank state");

    t = start_case();
    self_refresh(t, 0, 40);
    activate(t + 10, 0, 0, 0, 1);
    finish("command in self-refresh", "command with CKE low");

    // Refresh debt
    new_cfg();
    cfg.refi = 200;
    clear_script();
    t = script_init();
    put(t + 2100, 0, CmdPre, 0, 0);
    finish("refresh postponed past 8", "refresh debt", Ranks);

    t = start_case();
    for (int i = 0; i < 9; i++) put(t + i * cfg.rfc, 0, CmdRef);
    finish("refresh pulled in past 8", "refresh pull-in");

    // DFI protocol
    t = start_case();
    activate(t, 0, 0, 0, 1);
    write(t + 15, 0, 0, 0, 0);
    for (int i = 0; i < 4; i++) wrdata_en_at.delete(t + 15 + cfg.tphy_wrlat + i);
    finish("missing wrdata_en", "wrdata_en window");

    t                  = start_case();
    rddata_en_at[t+10] = 1'b1;
    rddata_en_at[t+11] = 1'b1;
    finish("rddata_en without READ", "rddata_en window");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    write(t + 15, 0, 0, 0, 0);
    for (int i = 0; i < 6; i++) odt_at.delete(t + 15 + cfg.cwl - 2 + i);
    finish("missing ODT", "ODT window");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    read(t + 15, 0, 0, 0, 0);
    command_at[t+15].address[11] = 1'b1;
    finish("unnamed address bit", "address field");

    t = start_case();
    activate(t, 0, 0, 0, 1);
    write(t + 16, 0, 0, 0, 0);
    finish("WRITE on wrong phase", "CAS phase");

    if (Ranks > 1) begin
      t = start_case();
      put(t, 0, CmdRef);
      put(t, 1, CmdRef);
      finish("two ranks on one phase", "one command per phase");
    end

    // Bank groups of the build
    if (DeviceWidth == 8) begin
      t = start_case();
      for (int g = 0; g < 4; g++) activate(t + g * cfg.rrd_s, 0, g, 1, 100 + g);
      for (int g = 0; g < 4; g++) read(t + 33 + g * cfg.ccd_s, 0, g, 1, 'h080);
      for (int g = 0; g < 4; g++) write(t + 63 + g * cfg.ccd_s, 0, g, 1, 'h080);
      for (int g = 0; g < 4; g++) read(t + 113 + g * cfg.ccd_s, 0, g, 1, 'h080);
      reset_models();
      run("four bank groups");

      t = start_case();
      activate(t, 0, 3, 0, 1);
      activate(t + 6, 0, 3, 3, 1);
      finish("tRRD_L in bank group 3", "tRRD_L");
    end else begin
      t = start_case();
      activate(t, 0, 2, 0, 1);
      finish("BG1 set on x16", "address field");
    end

    t = start_case();
    set_cke(t, 0, 1'b0);
    set_cke(t + 20, 0, 1'b1);
    finish("power-down entry", "power-down");

    t = start_case(14'h0400, 1'b1);
    activate(t, 0, 0, 0, 1);
    finish("ACT before ZQCL", "init sequence");

    t = start_case();
    put(t, 0, CmdRef);
    command_at[t].address[16:14] = 3'b111;
    finish("NOP encoding", "command encoding");

    new_cfg();
    clear_script();
    mr_image[0] = 14'h0734;
    t           = script_init();
    mr_image[0] = 14'h0730;
    finish("MR0 CL differs from T_CL", "MR0 CL", Ranks);

    t = start_case(14'h0800);
    activate(t, 0, 0, 0, 1);
    write(t + 15, 0, 0, 0, 0);
    w                      = t + 15 + cfg.tphy_wrlat + cfg.tphy_wrdata;
    wrdata_at[w].data[7:0] = 8'h00;
    wrdata_at[w].mask[0]   = 1'b0;
    finish("write DBI byte not inverted", "write DBI encoding");

    t = start_case(14'h0000);
    activate(t, 0, 0, 0, 1);
    write(t + 15, 0, 0, 0, 0);
    wrdata_at[t+15+cfg.tphy_wrlat+cfg.tphy_wrdata+1].mask[0] = 1'b1;
    finish("mask with DM and DBI off", "mask with DM off");

    // The checker sees complete at sample delay + 2, so RESET_n and the rank 0
    // MRS at mclk 1030 come early, and the rank 1 MRS at 1032 does not.
    t                       = start_case();
    cfg.init_complete_delay = 513;
    finish("command before init complete", "init handshake", 2);

    t                       = start_case();
    cfg.init_complete_delay = 150;
    finish("RESET_n before init complete", "init handshake");

    $display("models: DQ %0d x%0d ranks %0d: %0d passed, %0d failed", DqWidth, DeviceWidth, Ranks,
             passed, failed);
    $display("models: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "models: self-test failed");
    $finish;
  end

endmodule
