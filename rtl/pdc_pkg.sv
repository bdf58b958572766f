// =============================================================================
// pdc_pkg.sv : shared types and limits of the controller
// =============================================================================

package pdc_pkg;

  // ===========================================================================
  // Build limits
  // ===========================================================================

  // Structs are sized for the largest build. The module parameters of
  // pdc_top select how much of each field a build uses.
  localparam int unsigned DqWidthMax = 64;
  localparam int unsigned RanksMax = 2;
  localparam int unsigned BankGroupsMax = 4;
  localparam int unsigned BanksPerGroup = 4;
  localparam int unsigned PortsMax = 4;
  localparam int unsigned QueueDepthMax = 32;
  localparam int unsigned BufferLinesMax = 32;
  localparam int unsigned MergeSlotsMax = 4;
  localparam int unsigned BurstsPerLineMax = 4;
  localparam int unsigned Phases = 2;

  // DRAM geometry, identical for x16 and x8 8 Gb devices
  localparam int unsigned RowWidth = 16;
  localparam int unsigned ColWidth = 10;
  localparam int unsigned BurstColWidth = ColWidth - 3;
  localparam int unsigned DfiAddrWidth = 18;
  localparam int unsigned MrWidth = 14;
  localparam int unsigned MrCount = 7;

  // AXI side
  localparam int unsigned AddrWidth = 34;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;

  // Field widths
  localparam int unsigned RankWidth = 1;
  localparam int unsigned BgWidth = 2;
  localparam int unsigned BankWidth = 2;
  localparam int unsigned BankIdWidth = RankWidth + BgWidth + BankWidth;
  localparam int unsigned BankIds = 1 << BankIdWidth;
  localparam int unsigned PortWidth = 2;
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned BurstIdxWidth = 2;
  localparam int unsigned BeatIdxWidth = 3;
  localparam int unsigned MergeIdxWidth = 2;
  localparam int unsigned QueueIdxWidth = 5;
  localparam int unsigned QueueCountWidth = QueueIdxWidth + 1;

  // ===========================================================================
  // Pipeline constants
  // ===========================================================================

  // A write-data fetch strobe in clock k puts that beat on dfi_wrdata_o in
  // clock k + WrFetchLead.
  localparam int unsigned WrFetchLead = 3;

  // Smallest tphy_wrlat + tphy_wrdata, in memory clocks, that leaves the
  // fetch its full lead. The register block refuses smaller sums.
  localparam int unsigned MinWriteDelay = 2 * WrFetchLead;

  // In-flight read tags held by pdc_dfi
  localparam int unsigned RdFifoDepth = 16;

  // Statistics widths
  localparam int unsigned StatCountWidth = 32;
  localparam int unsigned StatSumWidth = 32;
  localparam int unsigned StatMaxWidth = 16;

  // ===========================================================================
  // Build-dependent helpers
  // ===========================================================================

  function automatic int unsigned bg_bits(input int unsigned device_width);
    return (device_width == 8) ? 2 : 1;
  endfunction

  function automatic int unsigned bursts_per_line(input int unsigned dq_width);
    return (LineBytes * 8) / (8 * dq_width);
  endfunction

  function automatic int unsigned beats_per_line(input int unsigned dq_width);
    return 2 * bursts_per_line(dq_width);
  endfunction

  function automatic int unsigned burst_idx_bits(input int unsigned dq_width);
    return (dq_width == 64) ? 0 : (dq_width == 32) ? 1 : 2;
  endfunction

  function automatic int unsigned rank_bits(input int unsigned ranks);
    return (ranks == 2) ? 1 : 0;
  endfunction

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  typedef enum logic [3:0] {
    CMD_NOP  = 4'd0,
    CMD_ACT  = 4'd1,
    CMD_PRE  = 4'd2,
    CMD_PREA = 4'd3,
    CMD_RD   = 4'd4,
    CMD_WR   = 4'd5,
    CMD_REF  = 4'd6,
    CMD_MRS  = 4'd7,
    CMD_ZQCS = 4'd8,
    CMD_ZQCL = 4'd9,
    CMD_SRE  = 4'd10,
    CMD_SRX  = 4'd11
  } cmd_op_e;

  typedef enum logic [1:0] {
    MAP_ROW_BANK_COL = 2'd0,
    MAP_ROW_COL_BANK = 2'd1,
    MAP_XOR          = 2'd2
  } map_mode_e;

  // ===========================================================================
  // DRAM coordinates
  // ===========================================================================

  // Address of one BL8 burst. col holds column bits 9:3.
  typedef struct packed {
    logic [RankWidth-1:0]     rank;
    logic [BgWidth-1:0]       bg;
    logic [BankWidth-1:0]     bank;
    logic [RowWidth-1:0]      row;
    logic [BurstColWidth-1:0] col;
  } dram_addr_t;

  // ===========================================================================
  // Request path
  // ===========================================================================

  // Port to map_arb, one 64-byte line
  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [SlotWidth-1:0]     slot;
  } rd_line_req_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0]    line;
    logic [SlotWidth-1:0]        slot;
    logic [BurstsPerLineMax-1:0] partial;
  } wr_line_req_t;

  // Owner of a burst. Reads: merge selects a merge slot as the target
  // instead of the port buffer. Writes: merge selects the merge slot whose
  // old data fills the unwritten bytes.
  typedef struct packed {
    logic                     merge;
    logic [MergeIdxWidth-1:0] merge_slot;
    logic [PortWidth-1:0]     port;
    logic [SlotWidth-1:0]     slot;
    logic [BurstIdxWidth-1:0] burst;
  } tag_t;

  // map_arb to sched, one burst
  typedef struct packed {
    logic       write;
    logic       rt;
    logic       partial;
    dram_addr_t addr;
    tag_t       tag;
  } queue_req_t;

  // ===========================================================================
  // Command path
  // ===========================================================================

  // addr carries the row for ACT, column bits 9:0 for RD and WR, and the
  // opcode for MRS. For MRS, {bg[0], bank} holds the register number.
  typedef struct packed {
    logic                    valid;
    cmd_op_e                 op;
    logic                    phase;
    logic [RankWidth-1:0]    rank;
    logic [BgWidth-1:0]      bg;
    logic [BankWidth-1:0]    bank;
    logic [DfiAddrWidth-1:0] addr;
    tag_t                    tag;
  } dram_cmd_t;

  // Legal-or-not per bank, command and phase. Bank index is {rank, bg, bank}.
  typedef struct packed {
    logic [BankIds-1:0][Phases-1:0]  act;
    logic [BankIds-1:0][Phases-1:0]  pre;
    logic [BankIds-1:0][Phases-1:0]  rd;
    logic [BankIds-1:0][Phases-1:0]  wr;
    logic [RanksMax-1:0][Phases-1:0] prea;
    logic [RanksMax-1:0][Phases-1:0] ref_cmd;
    logic [RanksMax-1:0][Phases-1:0] mrs;
    logic [RanksMax-1:0][Phases-1:0] zq;
    logic [RanksMax-1:0][Phases-1:0] sre;
    logic [RanksMax-1:0][Phases-1:0] srx;
  } legal_t;

  // Maintenance levels driven to the PHY
  typedef struct packed {
    logic                dram_reset_n;
    logic [RanksMax-1:0] cke;
    logic                init_start;
  } dfi_ctrl_t;

  // ===========================================================================
  // Configuration and status
  // ===========================================================================

  // Timing values are in memory clocks, the rest as named.
  typedef struct packed {
    // DRAM timing
    logic [5:0]  cl;
    logic [5:0]  cwl;
    logic [5:0]  rcd;
    logic [5:0]  rp;
    logic [6:0]  ras;
    logic [7:0]  rc;
    logic [4:0]  rtp;
    logic [5:0]  wr;
    logic [3:0]  ccd_s;
    logic [3:0]  ccd_l;
    logic [4:0]  rrd_s;
    logic [4:0]  rrd_l;
    logic [6:0]  faw;
    logic [4:0]  wtr_s;
    logic [4:0]  wtr_l;
    logic [9:0]  rfc;
    logic [15:0] refi;
    logic [9:0]  xpr;
    logic [9:0]  xs;
    logic [4:0]  mrd;
    logic [5:0]  mod;
    logic [10:0] zqinit;
    logic [7:0]  zqcs;
    logic [10:0] dllk;
    logic [10:0] xsdll;
    logic [2:0]  rtrs;
    logic [4:0]  ckesr;
    logic [19:0] init_reset;
    logic [19:0] init_cke;

    // Refresh
    logic [3:0] ref_postpone;
    logic [3:0] ref_pullin;
    logic [7:0] zqcs_interval;
    logic       refresh_en;
    logic       zqcs_en;

    // PHY latencies and ODT
    logic [5:0] tphy_wrlat;
    logic [3:0] tphy_wrdata;
    logic [5:0] trddata_en;
    logic [1:0] odt_wr_rank0;
    logic [1:0] odt_wr_rank1;
    logic [1:0] odt_rd_rank0;
    logic [1:0] odt_rd_rank1;

    // Address map and data modes
    map_mode_e map_mode;
    logic      dm_en;
    logic      wr_dbi_en;
    logic      rd_dbi_en;

    // Scheduler
    logic [QueueCountWidth-1:0] wq_high;
    logic [QueueCountWidth-1:0] wq_low;
    logic [11:0]                rd_age_limit;
    logic [11:0]                wr_age_limit;
    logic                       rt_en;
    logic [PortWidth-1:0]       rt_port;
    logic [QueueCountWidth-1:0] rt_reserve;
    logic [SlotWidth:0]         rt_max_lines;

    // Mode-register image, A13:A0
    logic [MrCount-1:0][MrWidth-1:0] mr;
  } cfg_t;

  // Register block to maintenance
  typedef struct packed {
    logic       start;
    logic       sr_req;
    logic       mrs_req;
    logic [2:0] mrs_index;
  } ctrl_cmd_t;

  // Maintenance to register block
  typedef struct packed {
    logic       init_done;
    logic       sr_active;
    logic       mrs_busy;
    logic       mrs_done;
    logic [2:0] mrs_done_index;
    logic [MrWidth-1:0] mrs_done_value;
  } maint_status_t;

  // Scheduler to register block
  typedef struct packed {
    logic                       write_mode;
    logic [QueueCountWidth-1:0] rq_count;
    logic [QueueCountWidth-1:0] wq_count;
  } sched_status_t;

  // Per-port read statistics, AR handshake to RVALID of the last beat
  typedef struct packed {
    logic [StatCountWidth-1:0] rd_count;
    logic [StatSumWidth-1:0]   lat_sum;
    logic [StatMaxWidth-1:0]   lat_max;
  } port_stats_t;

endpackage
