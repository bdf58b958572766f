// =============================================================================
// pdc_map_arb.sv : port arbitration, address map and queue admission
// =============================================================================

module pdc_map_arb
  import pdc_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1,
    parameter int unsigned QUEUE_DEPTH  = 32,
    parameter int unsigned PORTS        = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic admit_en_i,

    // Line requests from the ports
    input  logic         [PORTS-1:0] rd_req_valid_i,
    output logic         [PORTS-1:0] rd_req_ready_o,
    input  rd_line_req_t [PORTS-1:0] rd_req_i,
    input  logic         [PORTS-1:0] wr_req_valid_i,
    output logic         [PORTS-1:0] wr_req_ready_o,
    input  wr_line_req_t [PORTS-1:0] wr_req_i,

    // Queue write and occupancy
    output logic                             qreq_valid_o,
    output queue_req_t                       qreq_o,
    input  logic       [QueueCountWidth-1:0] rq_count_i,
    input  logic       [QueueCountWidth-1:0] wq_count_i,

    // Same-line write lookup
    output logic       wr_lookup_valid_o,
    output dram_addr_t wr_lookup_o,
    input  logic       wr_lookup_hit_i,

    // Issued column command, for the release of parked writes
    input dram_cmd_t cas_cmd_i
);

  `include "pdc_assert.svh"

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int unsigned BurstsPerLine = bursts_per_line(DQ_WIDTH);
  localparam int unsigned BurstBits = burst_idx_bits(DQ_WIDTH);
  localparam int unsigned BgBits = bg_bits(DEVICE_WIDTH);
  localparam int unsigned LineColBits = BurstColWidth - BurstBits;

  // Line address fields, counted from address bit 6
  localparam int unsigned RowLsb = LineColBits + BankWidth + BgBits;
  localparam int unsigned RankLsb = RowLsb + RowWidth;
  localparam int unsigned LineBits = RankLsb + rank_bits(RANKS);

  localparam int unsigned RbcColLsb = 0;
  localparam int unsigned RbcBankLsb = LineColBits;
  localparam int unsigned RbcBgLsb = LineColBits + BankWidth;
  localparam int unsigned RcbBgLsb = 0;
  localparam int unsigned RcbBankLsb = BgBits;
  localparam int unsigned RcbColLsb = BgBits + BankWidth;

  localparam logic [BurstIdxWidth-1:0] LastBurst = BurstIdxWidth'(BurstsPerLine - 1);
  localparam int unsigned CountSumWidth = QueueCountWidth + 1;
  localparam logic [CountSumWidth-1:0] RoomLimit = CountSumWidth'(QUEUE_DEPTH - BurstsPerLine);

  `PDC_ASSERT_STATIC(LineFitsAddress, LineBits <= LineAddrWidth)
  `PDC_ASSERT_STATIC(DepthHoldsLine, QUEUE_DEPTH >= BurstsPerLine)

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Burst 0 of a line. Line bits at and above LineBits are never read, so a
  // smaller build aliases.
  function automatic dram_addr_t map_line(input logic [LineAddrWidth-1:0] line,
                                          input map_mode_e mode);
    dram_addr_t                   addr;
    logic       [LineColBits-1:0] col;
    logic       [     BgBits-1:0] bg;
    logic       [  BankWidth-1:0] bank;
    logic       [   RowWidth-1:0] row;

    row = line[RowLsb+:RowWidth];
    if (mode == MAP_ROW_BANK_COL) begin
      col  = line[RbcColLsb+:LineColBits];
      bank = line[RbcBankLsb+:BankWidth];
      bg   = line[RbcBgLsb+:BgBits];
    end else begin
      col  = line[RcbColLsb+:LineColBits];
      bank = line[RcbBankLsb+:BankWidth];
      bg   = line[RcbBgLsb+:BgBits];
    end

    if (mode == MAP_XOR) begin
      bank = bank ^ row[BgBits+:BankWidth];
      bg   = bg ^ row[BgBits-1:0];
    end

    addr                                   = '0;
    addr.rank                              = (RANKS == 2) ? line[RankLsb] : 1'b0;
    addr.bg[BgBits-1:0]                    = bg;
    addr.bank                              = bank;
    addr.row                               = row;
    addr.col[BurstColWidth-1-:LineColBits] = col;
    return addr;
  endfunction

  function automatic logic [PORTS-1:0] lowest_one(input logic [PORTS-1:0] req);
    return req & (~req + 1'b1);
  endfunction

  // Round-robin pick: the lowest request above the last grant, else the lowest
  function automatic logic [PORTS-1:0] rr_pick(input logic [PORTS-1:0] req,
                                               input logic [PORTS-1:0] above);
    logic [PORTS-1:0] masked;
    masked = req & above;
    return (|masked) ? lowest_one(masked) : lowest_one(req);
  endfunction

  function automatic logic [PORTS-1:0] above_mask(input logic [PORTS-1:0] grant);
    return ~(grant | (grant - 1'b1));
  endfunction

  function automatic logic [PortWidth-1:0] port_index(input logic [PORTS-1:0] onehot);
    logic [PortWidth-1:0] index;
    index = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      index |= onehot[p] ? PortWidth'(p) : '0;
    end
    return index;
  endfunction

  function automatic dram_addr_t with_burst(input dram_addr_t addr,
                                            input logic [BurstIdxWidth-1:0] burst);
    dram_addr_t result;
    result     = addr;
    result.col = addr.col | BurstColWidth'(burst);
    return result;
  endfunction

  // Only the map, real-time and reserve fields of the configuration, and the
  // WRITE fields of the CAS, are read here
  logic unused_cfg;
  logic unused_cas;
  assign unused_cfg = ^cfg_i;
  assign unused_cas = ^cas_cmd_i;

  // ===========================================================================
  // State
  // ===========================================================================

  // Read line being split
  logic         [BurstIdxWidth-1:0] rd_burst_q;
  logic         [BurstIdxWidth-1:0] rd_burst_d;
  logic         [        PORTS-1:0] rd_split_grant_q;
  logic         [        PORTS-1:0] rd_split_grant_d;
  queue_req_t                       rd_split_q;
  queue_req_t                       rd_split_d;

  // Write lookup stage
  logic                             lk_valid_q;
  logic                             lk_valid_d;
  logic         [        PORTS-1:0] lk_grant_q;
  logic         [        PORTS-1:0] lk_grant_d;
  wr_line_req_t                     lk_req_q;
  wr_line_req_t                     lk_req_d;
  dram_addr_t                       lk_addr_q;

  // Write line waiting for or in its queue write
  logic                             wb_valid_q;
  logic                             wb_valid_d;
  logic         [        PORTS-1:0] wb_grant_q;
  logic         [        PORTS-1:0] wb_grant_d;
  wr_line_req_t                     wb_req_q;
  wr_line_req_t                     wb_req_d;
  dram_addr_t                       wb_addr_q;
  logic         [BurstIdxWidth-1:0] wb_burst_q;
  logic         [BurstIdxWidth-1:0] wb_burst_d;

  // Parked and released write lines, their park order, and the last WRITE
  logic         [        PORTS-1:0] park_q;
  logic         [        PORTS-1:0] park_d;
  logic         [        PORTS-1:0] released_q;
  logic         [        PORTS-1:0] released_d;
  logic         [        PORTS-1:0] ranked_q;
  logic         [        PORTS-1:0] ranked_d;
  logic         [        PORTS-1:0] older_q          [PORTS];
  logic         [        PORTS-1:0] older_d          [PORTS];
  logic                             issue_valid_q;
  logic         [    RankWidth-1:0] issue_rank_q;
  logic         [      BgWidth-1:0] issue_bg_q;
  logic         [    BankWidth-1:0] issue_bank_q;
  logic         [  LineColBits-1:0] issue_col_q;

  // Arbitration
  logic         [        PORTS-1:0] rd_above_q;
  logic         [        PORTS-1:0] rd_above_d;
  logic         [        PORTS-1:0] wr_above_q;
  logic         [        PORTS-1:0] wr_above_d;
  logic                             wr_turn_q;
  logic                             wr_turn_d;

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic         [        PORTS-1:0] rt_mask;
  logic         [        PORTS-1:0] be_req;
  logic         [        PORTS-1:0] be_pick;
  logic                             rt_req;
  logic                             rd_room_rt;
  logic                             rd_room_be;
  logic                             wr_room;
  logic                             rd_splitting;
  logic                             wr_splitting;
  logic                             line_start_ok;
  logic                             wr_start_ready;
  logic                             rt_go;
  logic                             be_go;
  logic                             wr_go;

  always_comb begin
    rt_mask = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      rt_mask[p] = cfg_i.rt_en && (cfg_i.rt_port == PortWidth'(p));
    end
  end

  assign rt_req = |(rd_req_valid_i & rt_mask);
  assign be_req = rd_req_valid_i & ~rt_mask;
  assign be_pick = rr_pick(be_req, rd_above_q);

  // Room for the whole line, and the real-time reserve for best-effort reads
  assign rd_room_rt = CountSumWidth'(rq_count_i) <= RoomLimit;
  assign rd_room_be = (CountSumWidth'(rq_count_i) + CountSumWidth'(cfg_i.rt_reserve)) <= RoomLimit;
  assign wr_room = CountSumWidth'(wq_count_i) <= RoomLimit;

  assign rd_splitting = rd_burst_q != '0;
  assign wr_splitting = wb_burst_q != '0;
  assign line_start_ok = admit_en_i && !rd_splitting && !wr_splitting;
  assign wr_start_ready = wb_valid_q && wr_room;

  // Real-time read first, then reads and writes take turns
  assign rt_go = line_start_ok && rt_req && rd_room_rt;
  assign be_go = line_start_ok && !rt_go && (|be_req) && rd_room_be &&
      !(wr_start_ready && wr_turn_q);
  assign wr_go = line_start_ok && !rt_go && !be_go && wr_start_ready;

  // ===========================================================================
  // Read path
  // ===========================================================================

  logic         [PORTS-1:0] rd_grant;
  rd_line_req_t             rd_line;
  queue_req_t               rd_new;
  logic                     rd_last;

  assign rd_grant = (rt_go ? rt_mask : '0) | (be_go ? be_pick : '0);

  always_comb begin
    rd_line = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      rd_line |= rd_grant[p] ? rd_req_i[p] : rd_line_req_t'(0);
    end
  end

  always_comb begin
    rd_new          = '0;
    rd_new.rt       = rt_go;
    rd_new.addr     = map_line(rd_line.line, cfg_i.map_mode);
    rd_new.tag.port = port_index(rd_grant);
    rd_new.tag.slot = rd_line.slot;
  end

  assign rd_last = rd_splitting && (rd_burst_q == LastBurst);

  always_comb begin
    rd_burst_d       = rd_burst_q;
    rd_split_grant_d = rd_split_grant_q;
    rd_split_d       = rd_split_q;

    if (BurstsPerLine > 1 && (rt_go || be_go)) begin
      rd_burst_d       = BurstIdxWidth'(1);
      rd_split_grant_d = rd_grant;
      rd_split_d       = rd_new;
    end else if (rd_splitting) begin
      rd_burst_d = rd_last ? '0 : rd_burst_q + 1'b1;
    end
  end

  if (BurstsPerLine == 1) begin : g_rd_ready_single
    assign rd_req_ready_o = rd_grant;
  end else begin : g_rd_ready_split
    assign rd_req_ready_o = rd_last ? rd_split_grant_q : '0;
  end

  // ===========================================================================
  // Write path
  // ===========================================================================

  logic [PORTS-1:0] wr_fresh;
  logic [PORTS-1:0] wr_released;
  logic [PORTS-1:0] wr_parked;
  logic [PORTS-1:0] wr_waiting;
  logic [PORTS-1:0] wr_cand;
  logic [PORTS-1:0] wr_pick;
  logic [PORTS-1:0] wake;
  logic [PORTS-1:0] ahead;
  logic             wr_last;
  logic             wb_free;
  logic             wb_return;
  logic             lk_same_line;
  logic             lk_hit;
  logic             lk_move;
  logic             lk_park;
  logic             lk_release;
  logic             lk_capture;

  assign wr_fresh = wr_req_valid_i & ~park_q & ~released_q & ~(lk_valid_q ? lk_grant_q : '0) &
      ~(wb_valid_q ? wb_grant_q : '0);
  assign wr_released = wr_req_valid_i & released_q;
  assign wr_parked = wr_req_valid_i & park_q;
  assign wr_waiting = wr_fresh | wr_released;

  // Released lines first, oldest park first, then new lines, then parked
  // lines when nothing else waits
  function automatic logic [PORTS-1:0] oldest(input logic [PORTS-1:0] set);
    logic [PORTS-1:0] result;
    for (int unsigned p = 0; p < PORTS; p++) begin
      result[p] = set[p];
      for (int unsigned q = 0; q < PORTS; q++) begin
        if (q != p && set[q] && older_q[q][p]) begin
          result[p] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    if (|wr_released) begin
      wr_cand = wr_released;
      wr_pick = oldest(wr_released);
    end else if (|wr_fresh) begin
      wr_cand = wr_fresh;
      wr_pick = rr_pick(wr_fresh, wr_above_q);
    end else begin
      wr_cand = wr_parked;
      wr_pick = oldest(wr_parked);
    end
  end

  // Ports parked or released on the looked-up line that parked before it.
  // A line that was never parked ranks behind every ranked port.
  always_comb begin
    for (int unsigned q = 0; q < PORTS; q++) begin
      ahead[q] = (park_q[q] || released_q[q]) &&
          (wr_req_i[q].line[LineBits-1:0] == lk_req_q.line[LineBits-1:0]) &&
          (((ranked_q & lk_grant_q) == '0) || ((older_q[q] & lk_grant_q) != '0));
    end
  end

  assign wr_last = (BurstsPerLine == 1) ? wr_go : (wr_splitting && (wb_burst_q == LastBurst));
  assign wb_free = !wb_valid_q || wr_last;

  // The line in the write stage is not yet visible to the scheduler's
  // lookup, so it is compared here until its last burst is written.
  assign lk_same_line = lk_req_q.line[LineBits-1:0] == wb_req_q.line[LineBits-1:0];
  assign lk_hit = wr_lookup_hit_i || (wb_valid_q && lk_same_line);

  // A line with an older write of its line waiting gives way to it, hit or
  // miss. A stop of admission empties both stages, except a split that has
  // begun.
  assign lk_move = lk_valid_q && !lk_hit && wb_free && admit_en_i && !(|ahead);
  assign lk_park = lk_valid_q && lk_hit && (!admit_en_i || (|wr_waiting) || (|ahead));
  assign lk_release = lk_valid_q && !lk_hit && (!admit_en_i || (|ahead));
  assign wb_return = wb_valid_q && !wr_splitting && !admit_en_i;
  assign lk_capture = admit_en_i && (!lk_valid_q || lk_move || lk_park || lk_release) && (|wr_cand);

  // A parked line is released by a WRITE to its column. The CAS carries no
  // row, so a WRITE to another row of that column releases it too.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic issued_column(input dram_addr_t addr);
    return issue_valid_q && (addr.rank == issue_rank_q) && (addr.bg == issue_bg_q) &&
        (addr.bank == issue_bank_q) && (addr.col[BurstColWidth-1-:LineColBits] == issue_col_q);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      wake[p] = park_q[p] && issued_column(map_line(wr_req_i[p].line, cfg_i.map_mode));
    end
  end

  // Park states
  always_comb begin
    park_d     = park_q & ~wake;
    released_d = released_q | wake;
    if (lk_capture) begin
      park_d     = park_d & ~wr_pick;
      released_d = released_d & ~wr_pick;
    end
    if (lk_park) begin
      park_d = park_d | lk_grant_q;
    end
    if (lk_release) begin
      released_d = released_d | lk_grant_q;
    end
    if (wb_return) begin
      released_d = released_d | wb_grant_q;
    end
  end

  // Park order. A port joining the ranking goes behind every other port, and
  // a line sent back from the write stage goes in front, because every port
  // parked on its line found it there.
  always_comb begin
    ranked_d = ranked_q;
    older_d  = older_q;
    if (lk_move) begin
      ranked_d = ranked_d & ~lk_grant_q;
    end
    if ((lk_park || lk_release) && ((ranked_q & lk_grant_q) == '0)) begin
      ranked_d = ranked_d | lk_grant_q;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (lk_grant_q[p]) begin
          older_d[p] = '0;
        end else begin
          older_d[p] = older_d[p] | lk_grant_q;
        end
      end
    end
    if (wb_return) begin
      ranked_d = ranked_d | wb_grant_q;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (wb_grant_q[p]) begin
          older_d[p] = ~wb_grant_q;
        end else begin
          older_d[p] = older_d[p] & ~wb_grant_q;
        end
      end
    end
  end

  always_comb begin
    lk_valid_d = lk_valid_q && !lk_move && !lk_park && !lk_release;
    lk_grant_d = lk_grant_q;
    lk_req_d   = lk_req_q;
    if (lk_capture) begin
      lk_valid_d = 1'b1;
      lk_grant_d = wr_pick;
      lk_req_d   = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        lk_req_d |= wr_pick[p] ? wr_req_i[p] : wr_line_req_t'(0);
      end
    end
  end

  always_comb begin
    wb_valid_d = wb_valid_q && !wr_last && !wb_return;
    wb_grant_d = wb_grant_q;
    wb_req_d   = wb_req_q;
    if (lk_move) begin
      wb_valid_d = 1'b1;
      wb_grant_d = lk_grant_q;
      wb_req_d   = lk_req_q;
    end
  end

  always_comb begin
    wb_burst_d = wb_burst_q;
    if (BurstsPerLine > 1 && wr_go) begin
      wb_burst_d = BurstIdxWidth'(1);
    end else if (wr_splitting) begin
      wb_burst_d = wr_last ? '0 : wb_burst_q + 1'b1;
    end
  end

  assign wr_req_ready_o    = wr_last ? wb_grant_q : '0;
  assign wr_lookup_valid_o = lk_valid_q;
  assign wr_lookup_o       = lk_addr_q;

  // ===========================================================================
  // Queue write
  // ===========================================================================

  queue_req_t wr_burst;

  always_comb begin
    wr_burst           = '0;
    wr_burst.write     = 1'b1;
    wr_burst.partial   = wb_req_q.partial[wb_burst_q];
    wr_burst.addr      = with_burst(wb_addr_q, wb_burst_q);
    wr_burst.tag.port  = port_index(wb_grant_q);
    wr_burst.tag.slot  = wb_req_q.slot;
    wr_burst.tag.burst = wb_burst_q;
  end

  always_comb begin
    qreq_o = wr_burst;
    if (rt_go || be_go) begin
      qreq_o = rd_new;
    end else if (rd_splitting) begin
      qreq_o           = rd_split_q;
      qreq_o.addr      = with_burst(rd_split_q.addr, rd_burst_q);
      qreq_o.tag.burst = rd_burst_q;
    end
  end

  assign qreq_valid_o = rt_go || be_go || wr_go || rd_splitting || wr_splitting;

  // ===========================================================================
  // Arbitration pointers
  // ===========================================================================

  always_comb begin
    rd_above_d = be_go ? above_mask(be_pick) : rd_above_q;
    wr_above_d = lk_capture ? above_mask(wr_pick) : wr_above_q;
    wr_turn_d  = wr_turn_q;
    if (rt_go || be_go) begin
      wr_turn_d = 1'b1;
    end else if (wr_go) begin
      wr_turn_d = 1'b0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_burst_q       <= '0;
      rd_split_grant_q <= '0;
      lk_valid_q       <= 1'b0;
      lk_grant_q       <= '0;
      wb_valid_q       <= 1'b0;
      wb_grant_q       <= '0;
      wb_burst_q       <= '0;
      rd_above_q       <= '0;
      wr_above_q       <= '0;
      wr_turn_q        <= 1'b0;
      park_q           <= '0;
      released_q       <= '0;
      ranked_q         <= '0;
      older_q          <= '{default: '0};
      issue_valid_q    <= 1'b0;
    end else begin
      rd_burst_q       <= rd_burst_d;
      rd_split_grant_q <= rd_split_grant_d;
      lk_valid_q       <= lk_valid_d;
      lk_grant_q       <= lk_grant_d;
      wb_valid_q       <= wb_valid_d;
      wb_grant_q       <= wb_grant_d;
      wb_burst_q       <= wb_burst_d;
      rd_above_q       <= rd_above_d;
      wr_above_q       <= wr_above_d;
      wr_turn_q        <= wr_turn_d;
      park_q           <= park_d;
      released_q       <= released_d;
      ranked_q         <= ranked_d;
      older_q          <= older_d;
      issue_valid_q    <= cas_cmd_i.valid && (cas_cmd_i.op == CMD_WR);
    end
  end

  // Payload registers, qualified by the valid and count registers above.
  // The mapped addresses are recomputed every clock so that a map change
  // made in self-refresh also reaches lines already held here.
  always_ff @(posedge clk_i) begin
    rd_split_q <= rd_split_d;
    lk_req_q   <= lk_req_d;
    lk_addr_q  <= map_line(lk_req_d.line, cfg_i.map_mode);
    wb_req_q   <= wb_req_d;
    wb_addr_q  <= map_line(wb_req_d.line, cfg_i.map_mode);
  end

  always_ff @(posedge clk_i) begin
    issue_rank_q <= cas_cmd_i.rank;
    issue_bg_q   <= cas_cmd_i.bg;
    issue_bank_q <= cas_cmd_i.bank;
    issue_col_q  <= cas_cmd_i.addr[3+BurstColWidth-1-:LineColBits];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
    `PDC_ASSERT(
        RdReqHeld,
        rd_req_valid_i[p] && !rd_req_ready_o[p] |=> rd_req_valid_i[p] && $stable(rd_req_i[p]))
    `PDC_ASSERT(
        WrReqHeld,
        wr_req_valid_i[p] && !wr_req_ready_o[p] |=> wr_req_valid_i[p] && $stable(wr_req_i[p]))
  end

  `PDC_ASSERT_KNOWN(QreqValidKnown, qreq_valid_o)
  `PDC_ASSERT_KNOWN(LookupValidKnown, wr_lookup_valid_o)
  `PDC_ASSERT_KNOWN(ReadyKnown, {rd_req_ready_o, wr_req_ready_o})
  `PDC_ASSERT(QreqKnown, qreq_valid_o |-> !$isunknown(qreq_o))
  `PDC_ASSERT(LookupKnown, wr_lookup_valid_o |-> !$isunknown(wr_lookup_o))

  // One line completes per clock, and only a presented line completes
  `PDC_ASSERT(OneReady, $onehot0({rd_req_ready_o, wr_req_ready_o}))
  `PDC_ASSERT(RdReadyValid, (rd_req_ready_o & ~rd_req_valid_i) == '0)
  `PDC_ASSERT(WrReadyValid, (wr_req_ready_o & ~wr_req_valid_i) == '0)
  `PDC_ASSERT(ReadyWithBurst, (|{rd_req_ready_o, wr_req_ready_o}) |-> qreq_valid_o)

  // Bursts of a line go in consecutive clocks with rising burst index
  `PDC_ASSERT(
      SplitContinues,
      qreq_valid_o && qreq_o.tag.burst != LastBurst |=> qreq_valid_o && qreq_o.tag.burst == $past
      (qreq_o.tag.burst) + 1'b1 && qreq_o.write == $past(qreq_o.write) && qreq_o.tag.port == $past
      (qreq_o.tag.port))
  `PDC_ASSERT(NoSplitOverlap, !(rd_splitting && wr_splitting))

  // Admission
  `PDC_ASSERT(StartNeedsAdmit, (rt_go || be_go || wr_go) |-> admit_en_i)
  `PDC_ASSERT(
      ReadRoom,
      qreq_valid_o && !qreq_o.write && qreq_o.tag.burst == '0 |-> CountSumWidth'(rq_count_i) <= RoomLimit)
  `PDC_ASSERT(
      WriteRoom,
      qreq_valid_o && qreq_o.write && qreq_o.tag.burst == '0 |-> CountSumWidth'(wq_count_i) <= RoomLimit)
  `PDC_ASSERT(
      ReserveKept,
      be_go |-> (CountSumWidth'(rq_count_i) + CountSumWidth'(cfg_i.rt_reserve)) <= RoomLimit)

  // A held lookup stays presented unchanged unless it is parked
  `PDC_ASSERT(LookupHeld, lk_valid_q && lk_hit && !lk_park |=> lk_valid_q && $stable(lk_req_q)
                          && $stable(lk_grant_q))
  `PDC_ASSERT(MoveNeedsNoHit, lk_move |-> !wr_lookup_hit_i)
  `PDC_ASSERT(WriteStageOnePort, !(lk_valid_q && wb_valid_q) || ((lk_grant_q & wb_grant_q) == '0))
  `PDC_ASSERT(GrantsOneHot, $onehot0(rd_grant) && $onehot0(wr_pick) && (!lk_valid_q || $onehot
              (lk_grant_q)) && (!wb_valid_q || $onehot(wb_grant_q)))

  `PDC_COVER(CoverRtOverBe, rt_go && (|be_req))
  `PDC_COVER(CoverReserveBlocks, (|be_req) && !rt_req && line_start_ok && rd_room_rt && !rd_room_be)
  `PDC_COVER(CoverLookupHold, lk_valid_q && wr_lookup_hit_i)
  `PDC_COVER(CoverInSplitHit, lk_valid_q && wb_valid_q && lk_same_line)
  `PDC_COVER(CoverReadPastHeldWrite, lk_valid_q && lk_hit && (rd_grant & lk_grant_q) != '0)

  // Parking
  `PDC_ASSERT(ParkedPresented, (park_q & ~wr_req_valid_i) == '0)
  `PDC_ASSERT(ParkedOutsideStages, !lk_valid_q || (park_q & lk_grant_q) == '0)
  `PDC_ASSERT(ParkedOutsideWrite, !wb_valid_q || (park_q & wb_grant_q) == '0)
  `PDC_ASSERT(HeldLineYields,
              (lk_park || lk_release) && admit_en_i |=> lk_valid_q && (lk_grant_q & $past
              (lk_grant_q)) == '0)
  `PDC_ASSERT(ParkedWaitsIdle, lk_capture && (wr_pick & park_q) != '0 |-> wr_waiting == '0)
  `PDC_ASSERT(ReleasedFirst, lk_capture && wr_released != '0 |-> (wr_pick & released_q) != '0)
  `PDC_ASSERT(ReleasedPresented, (released_q & ~wr_req_valid_i) == '0)
  `PDC_ASSERT(ParkedOrReleased, (park_q & released_q) == '0)
  `PDC_ASSERT(WaitersRanked, ((park_q | released_q) & ~ranked_q) == '0)
  `PDC_ASSERT(
      ReleasedOutsideStages,
      (!lk_valid_q || (released_q & lk_grant_q) == '0) && (!wb_valid_q || (released_q & wb_grant_q) == '0))
  `PDC_ASSERT(WriteStageUnranked, !wb_valid_q || (ranked_q & wb_grant_q) == '0)
  `PDC_ASSERT(HeldIsOldest, lk_valid_q && !lk_park && !lk_release |-> ahead == '0)
  `PDC_ASSERT(StopEmptiesStages, !admit_en_i |=> !lk_valid_q && (!wb_valid_q || wr_splitting))

  // Ranked ports form one order
  for (genvar p = 0; p < PORTS; p++) begin : g_order_checks
    for (genvar q = 0; q < PORTS; q++) begin : g_pair
      if (p != q) begin : g_other
        `PDC_ASSERT(OrderTotal, !(ranked_q[p] && ranked_q[q]) || (older_q[p][q] != older_q[q][p]))
      end
    end
  end

  `PDC_COVER(CoverPark, lk_park)
  `PDC_COVER(CoverWake, wake != '0)
  `PDC_COVER(CoverParkedRetry, lk_capture && (wr_pick & park_q) != '0)
  `PDC_COVER(CoverTwoParked, !$onehot0(park_q))
  `PDC_COVER(CoverParkBehind, lk_valid_q && lk_hit && (|ahead) && (wr_waiting == '0))
  `PDC_COVER(CoverStopRelease, lk_release || wb_return)

endmodule
