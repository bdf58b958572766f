// =============================================================================
// pdc_dram_cfg_pkg.sv : DRAM-side settings shared by the PHY and device models
// =============================================================================

package pdc_dram_cfg_pkg;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  // Timings are in memory clocks and must match what the controller was
  // programmed with. Defaults are the register reset values.
  class pdc_dram_cfg;

    // DRAM timing
    int unsigned cl                  = 15;
    int unsigned cwl                 = 11;
    int unsigned rcd                 = 15;
    int unsigned rp                  = 15;
    int unsigned ras                 = 36;
    int unsigned rc                  = 51;
    int unsigned rtp                 = 8;
    int unsigned wr                  = 16;
    int unsigned ccd_s               = 4;
    int unsigned ccd_l               = 6;
    int unsigned rrd_s               = 6;
    int unsigned rrd_l               = 7;
    int unsigned faw                 = 32;
    int unsigned wtr_s               = 3;
    int unsigned wtr_l               = 8;
    int unsigned rfc                 = 374;
    int unsigned refi                = 8320;
    int unsigned xpr                 = 385;
    int unsigned xs                  = 385;
    int unsigned mrd                 = 8;
    int unsigned mod                 = 24;
    int unsigned zqinit              = 1024;
    int unsigned zqcs                = 128;
    int unsigned dllk                = 768;
    int unsigned xsdll               = 768;
    int unsigned rtrs                = 2;
    int unsigned ckesr               = 7;
    int unsigned init_reset          = 213334;
    int unsigned init_cke            = 533334;

    // PHY latencies and ODT map
    int unsigned tphy_wrlat          = 9;
    int unsigned tphy_wrdata         = 2;
    int unsigned trddata_en          = 13;
    int unsigned odt_map             = 'h09;

    // PHY model behavior
    int unsigned read_delay          = 0;  // controller clocks past the earliest return
    int unsigned read_gap_percent    = 0;  // chance of an idle clock before a read beat
    int unsigned init_complete_delay = 16;  // controller clocks from init start
    int unsigned command_log_depth   = 4096;

    // Build
    int unsigned dq_width            = 64;
    int unsigned device_width        = 16;
    int unsigned ranks               = 1;

    function int unsigned bank_groups();
      return (device_width == 8) ? 4 : 2;
    endfunction

    function int unsigned byte_lanes();
      return dq_width / 8;
    endfunction

  endclass

  // Filled by the environment before rst_ni is released
  pdc_dram_cfg cfg;

  // ---------------------------------------------------------------------------
  // Unwritten memory
  // ---------------------------------------------------------------------------

  // A byte never written since the last reset reads as the top byte of a
  // 64-bit multiplicative hash of its DRAM coordinates. Column is the full
  // column of the transfer (burst column plus transfer 0 to 7) and lane is the
  // byte lane within DQ.
  localparam longint unsigned PatternMultiplier = 64'h9E37_79B9_7F4A_7C15;

  function automatic byte unsigned unwritten_byte(int unsigned rank, int unsigned bg,
                                                  int unsigned bank, int unsigned row,
                                                  int unsigned column, int unsigned lane);
    longint unsigned key;
    longint unsigned hash;

    key  = {30'd0, rank[0], bg[1:0], bank[1:0], row[15:0], column[9:0], lane[2:0]};
    hash = (key + 64'd1) * PatternMultiplier;
    return hash[63:56];
  endfunction

endpackage
