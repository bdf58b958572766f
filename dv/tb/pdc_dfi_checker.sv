// =============================================================================
// pdc_dfi_checker.sv : DFI protocol checks for any controller
// =============================================================================

module pdc_dfi_checker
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

    input logic [Phases-1:0]                   dfi_act_n_i,
    input logic [Phases-1:0][DfiAddrWidth-1:0] dfi_address_i,
    input logic [Phases-1:0][   BankWidth-1:0] dfi_bank_i,
    input logic [Phases-1:0][     BgWidth-1:0] dfi_bg_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_cs_n_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_cke_i,
    input logic [Phases-1:0][       RANKS-1:0] dfi_odt_i,
    input logic                                dfi_reset_n_i,

    input logic [Phases-1:0]                 dfi_wrdata_en_i,
    input logic [Phases-1:0][2*DQ_WIDTH-1:0] dfi_wrdata_i,
    input logic [Phases-1:0][DQ_WIDTH/4-1:0] dfi_wrdata_mask_i,
    input logic [Phases-1:0]                 dfi_rddata_en_i,

    input logic dfi_init_start_i,
    input logic dfi_init_complete_i
);

  import pdc_dram_cfg_pkg::pdc_dram_cfg;

  localparam int unsigned Lanes = DQ_WIDTH / 8;
  localparam int unsigned Ring = 256;

  // Address bits that must be zero, per command
  localparam logic [17:0] ZeroCas = 18'h2_2800;
  localparam logic [17:0] ZeroPre = 18'h2_3BFF;
  localparam logic [17:0] ZeroRef = 18'h2_3FFF;
  localparam logic [17:0] ZeroMrs = 18'h2_0000;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  pdc_dram_cfg     cfg;
  pdc_ddr4_log     log;
  longint unsigned cycle;
  bit              complete_seen;
  bit              start_seen;
  bit              reset_early;
  bit              wrdata_en_ring [ Ring];
  bit              rddata_en_ring [ Ring];
  bit              wrdata_ring    [ Ring];
  bit              wrdata_dm_ring [ Ring];
  bit              wrdata_dbi_ring[ Ring];
  bit              odt_ring       [RANKS] [Ring];
  bit              wrdata_en_bad;
  bit              rddata_en_bad;
  bit              odt_bad        [RANKS];
  bit              control_x_bad;
  bit              cke_q          [RANKS];
  bit              dm_on          [RANKS];
  bit              write_dbi_on   [RANKS];
  bit              read_dbi_on    [RANKS];

  initial log = model_log();

  function automatic void flag(longint mclk, int unsigned rank, string command, string rule,
                               string expected, string seen);
    log.report("dfi", mclk, rank, command, rule, expected, seen);
  endfunction

  // Flags the first clock of a run in which an enable leaves its window, and
  // returns whether this clock is wrong
  function automatic bit check_window(bit was_wrong, longint mclk, int unsigned rank,
                                      string command, string rule, bit expected, logic seen);
    if (seen === expected) return 1'b0;
    if (!was_wrong)
      flag(mclk, rank, command, rule, $sformatf("%0d", expected), $sformatf("%0d", seen));
    return 1'b1;
  endfunction

  function automatic void clear_state();
    foreach (wrdata_en_ring[i]) begin
      wrdata_en_ring[i]  = 1'b0;
      rddata_en_ring[i]  = 1'b0;
      wrdata_ring[i]     = 1'b0;
      wrdata_dm_ring[i]  = 1'b0;
      wrdata_dbi_ring[i] = 1'b0;
    end
    for (int r = 0; r < RANKS; r++) begin
      foreach (odt_ring[r][i]) odt_ring[r][i] = 1'b0;
      odt_bad[r]      = 1'b0;
      cke_q[r]        = 1'b0;
      dm_on[r]        = 1'b1;
      write_dbi_on[r] = 1'b0;
      read_dbi_on[r]  = 1'b0;
    end
    complete_seen = 1'b0;
    start_seen    = 1'b0;
    reset_early   = 1'b0;
    wrdata_en_bad = 1'b0;
    rddata_en_bad = 1'b0;
    control_x_bad = 1'b0;
  endfunction

  function automatic void set_window(ref bit ring[Ring], input longint from, input int length);
    for (int i = 0; i < length; i++) ring[(from+i)%Ring] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  function automatic string field_error(command_e command, logic [17:0] address, logic [1:0] bg);
    logic [17:0] zero = '0;
    if ($isunknown(address) || $isunknown(bg)) return "unknown bits";
    if (DEVICE_WIDTH == 16 && bg[1] && command inside {CmdAct, CmdRd, CmdWr, CmdPre})
      return "BG1 set on x16";
    case (command)
      CmdAct:                            zero = 18'h3_0000;
      CmdRd, CmdWr: begin
        if (!address[12]) return "A12 (BL8) clear";
        if (address[10]) return "A10 (auto-precharge) set";
        if (address[2:0] != 3'd0) return "column bits 2:0 set";
        zero = ZeroCas;
      end
      CmdPre, CmdPrea, CmdZqcl, CmdZqcs: zero = ZeroPre;
      CmdRef:                            zero = ZeroRef;
      CmdMrs:                            zero = ZeroMrs;
      default:                           ;
    endcase
    if ((address & zero) != 18'd0) return $sformatf("unnamed bits set, A = %h", address);
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Write mask without DM
  // ---------------------------------------------------------------------------

  // With write DBI a byte goes out inverted exactly when it has more than
  // four zero bits, and with neither mode the mask stays 0.
  function automatic void check_mask(longint mclk, logic [2*DQ_WIDTH-1:0] data,
                                     logic [2*Lanes-1:0] mask, bit dbi);
    for (int l = 0; l < 2 * int'(Lanes); l++) begin
      logic [7:0] original = mask[l] ? ~data[l*8+:8] : data[l*8+:8];
      bit         invert = dbi && ($countones(original) < 4);
      if (mask[l] != invert) begin
        flag(mclk, 0, "WR", dbi ? "write DBI encoding" : "mask with DM off", $sformatf(
             "mask %0d", invert), $sformatf("mask %0d on byte %h", mask[l], original));
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One memory clock
  // ---------------------------------------------------------------------------

  function automatic void check_phase(int unsigned phase, longint mclk);
    int unsigned selected = 0;
    int unsigned slot = int'(mclk % Ring);

    // Unknown control
    if ($isunknown(
            {
              dfi_act_n_i[phase],
              dfi_cs_n_i[phase],
              dfi_cke_i[phase],
              dfi_odt_i[phase],
              dfi_wrdata_en_i[phase],
              dfi_rddata_en_i[phase],
              dfi_reset_n_i,
              dfi_init_start_i
            }
        )) begin
      if (!control_x_bad) flag(mclk, 0, "-", "unknown control", "known", "X or Z");
      control_x_bad = 1'b1;
    end else begin
      control_x_bad = 1'b0;
    end

    // Commands, one rank at a time
    for (int r = 0; r < RANKS; r++) begin
      if (dfi_cs_n_i[phase][r] === 1'b0) begin
        command_e command = decode(dfi_act_n_i[phase], dfi_address_i[phase]);
        string    name = command_name(command);
        string    problem;
        selected++;

        if (dfi_cke_i[phase][r] !== 1'b1) begin
          if (!(cke_q[r] && command == CmdRef))
            flag(mclk, r, name, "command with CKE low", "deselect", name);
          cke_q[r] = dfi_cke_i[phase][r] === 1'b1;
          continue;
        end
        cke_q[r] = 1'b1;

        if (!complete_seen)
          flag(mclk, r, name, "init handshake", "dfi_init_complete seen first", "not seen");

        problem = field_error(command, dfi_address_i[phase], dfi_bg_i[phase]);
        if (problem != "") flag(mclk, r, name, "address field", "spec encoding", problem);

        if (command == CmdRd && (phase != cfg.trddata_en % 2))
          flag(mclk, r, name, "CAS phase", $sformatf("%0d", cfg.trddata_en % 2), $sformatf(
               "%0d", phase));
        if (command == CmdWr && (phase != (cfg.tphy_wrlat + cfg.tphy_wrdata) % 2))
          flag(mclk, r, name, "CAS phase", $sformatf("%0d", (cfg.tphy_wrlat + cfg.tphy_wrdata) % 2),
               $sformatf("%0d", phase));

        if (command == CmdWr) begin
          longint data = mclk + cfg.tphy_wrlat + cfg.tphy_wrdata;
          set_window(wrdata_en_ring, mclk + cfg.tphy_wrlat, 4);
          set_window(wrdata_ring, data, 4);
          for (int i = 0; i < 4; i++) begin
            wrdata_dm_ring[(data+i)%Ring]  = dm_on[r];
            wrdata_dbi_ring[(data+i)%Ring] = write_dbi_on[r] && !dm_on[r];
          end
          for (int k = 0; k < RANKS; k++) begin
            if (cfg.odt_map[2*r+k]) set_window(odt_ring[k], mclk + cfg.cwl - 2, 6);
          end
        end

        if (command == CmdRd) begin
          int unsigned shift = read_dbi_on[r] ? 2 : 0;
          set_window(rddata_en_ring, mclk + cfg.trddata_en + shift, 4);
          for (int k = 0; k < RANKS; k++) begin
            if (cfg.odt_map[4+2*r+k]) set_window(odt_ring[k], mclk + cfg.cl + shift - 2, 6);
          end
        end

        if (command == CmdMrs && {dfi_bg_i[phase][0], dfi_bank_i[phase]} == 3'd5) begin
          dm_on[r]        = dfi_address_i[phase][10];
          write_dbi_on[r] = dfi_address_i[phase][11];
          read_dbi_on[r]  = dfi_address_i[phase][12];
        end
      end else begin
        cke_q[r] = dfi_cke_i[phase][r] === 1'b1;
      end
    end
    if (selected > 1)
      flag(mclk, 0, "-", "one command per phase", "one rank selected", $sformatf(
           "%0d ranks", selected));

    // Enable windows, reported once per run of wrong clocks
    wrdata_en_bad = check_window(
        wrdata_en_bad,
        mclk,
        0,
        "WR",
        "wrdata_en window",
        wrdata_en_ring[slot],
        dfi_wrdata_en_i[phase]
    );
    rddata_en_bad = check_window(
        rddata_en_bad,
        mclk,
        0,
        "RD",
        "rddata_en window",
        rddata_en_ring[slot],
        dfi_rddata_en_i[phase]
    );
    for (int k = 0; k < RANKS; k++) begin
      odt_bad[k] = check_window(odt_bad[k], mclk, k, "-", "ODT window", odt_ring[k][slot],
                                dfi_odt_i[phase][k]);
      odt_ring[k][slot] = 1'b0;
    end

    // Write data known where the latencies put it
    if (wrdata_ring[slot]) begin
      logic [2*DQ_WIDTH-1:0] data = dfi_wrdata_i[phase];
      logic [   2*Lanes-1:0] mask = dfi_wrdata_mask_i[phase];
      bit                    unknown = $isunknown(mask);
      for (int l = 0; l < 2 * int'(Lanes); l++) begin
        if (!(wrdata_dm_ring[slot] && mask[l] === 1'b1) && $isunknown(data[l*8+:8])) unknown = 1'b1;
      end
      if (unknown) flag(mclk, 0, "WR", "unknown write data", "known", "X or Z");
      if (!unknown && !wrdata_dm_ring[slot]) check_mask(mclk, data, mask, wrdata_dbi_ring[slot]);
    end

    wrdata_en_ring[slot] = 1'b0;
    rddata_en_ring[slot] = 1'b0;
    wrdata_ring[slot]    = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle = 0;
      cfg   = null;
      clear_state();
    end else begin
      if (cfg == null) cfg = pdc_dram_cfg_pkg::cfg;
      if (cfg == null) $fatal(1, "pdc_dfi_checker: pdc_dram_cfg_pkg::cfg is null at reset release");

      for (int p = 0; p < Phases; p++) check_phase(p, 2 * longint'(cycle) + p);

      // Init start held until complete
      if (dfi_init_start_i === 1'b1) start_seen = 1'b1;
      else if (start_seen && !complete_seen)
        flag(2 * longint'(cycle), 0, "-", "init handshake", "init_start held to complete",
             "dropped");
      if (dfi_reset_n_i === 1'b1 && !complete_seen && !reset_early) begin
        flag(2 * longint'(cycle), 0, "-", "init handshake", "RESET_n low until init complete",
             "RESET_n high");
        reset_early = 1'b1;
      end
      if (dfi_init_complete_i === 1'b1) complete_seen = 1'b1;

      cycle++;
    end
  end

endmodule
