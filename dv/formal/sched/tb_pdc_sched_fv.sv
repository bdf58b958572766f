// =============================================================================
// tb_pdc_sched_fv.sv : random and directed runs of the age-bound harness
// =============================================================================

module tb_pdc_sched_fv #(
    parameter int unsigned FAIR_WINDOW       = pdc_sched_fv_pkg::FairWindow,
    parameter int unsigned WRITE_BURST_LIMIT = pdc_sched_fv_pkg::WriteBurstLimit,
    parameter int unsigned TURN_CLOCKS       = pdc_sched_fv_pkg::TurnClocks,
    parameter int unsigned RUN_CLOCKS        = pdc_sched_fv_pkg::RunClocks,
    parameter int unsigned AGE_BOUND         = pdc_sched_fv_pkg::AgeBound,
    parameter int unsigned DIRECTED          = 0
);

  localparam int unsigned QueueDepth = pdc_sched_fv_pkg::QueueDepth;
  localparam int unsigned EntryBits = $clog2(QueueDepth);

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        qreq_valid;
  logic                        qreq_write;
  logic                        qreq_bg;
  logic        [          1:0] qreq_bank;
  logic                        qreq_row;
  logic        [          1:0] qreq_col;
  logic        [          7:0] legal_act;
  logic        [          7:0] legal_pre;
  logic        [          7:0] legal_rd;
  logic        [          7:0] legal_wr;
  logic                        track_write;
  logic        [EntryBits-1:0] track_index;

  int unsigned                 clocks;
  int unsigned                 entry;
  int unsigned                 cycle;
  int unsigned                 requests;
  int unsigned                 longest;
  int unsigned                 longest_service;
  int unsigned                 longest_gap;
  int unsigned                 most_other;
  int unsigned                 longest_phase[3];
  int unsigned                 load_pct;
  int unsigned                 write_pct;
  int unsigned                 legal_pct;
  int unsigned                 legal_scale;
  logic        [          2:0] bank_mask;
  logic        [          1:0] col_mask;
  int unsigned                 slot;

  // Directed patterns to bank 0 of two bank groups. In the first, every
  // legality bit is low in the last clock, which sets the phase in which the
  // oldest expired read and write lose every reservation contest. The second
  // starves a write with every command legal in every clock.
  typedef struct packed {
    logic       valid;
    logic       write;
    logic       bg;
    logic       row;
    logic [1:0] col;
    logic       legal;
  } directed_slot_t;

  localparam int unsigned ShortSlots = 9;
  localparam int unsigned LegalSlots = 18;
  localparam int unsigned DirectedSlots = (DIRECTED == 2) ? LegalSlots : ShortSlots;

  localparam directed_slot_t ShortPattern[ShortSlots] = '{
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b1, 1'b0, 1'b0, 2'd2, 1'b1},
      '{1'b1, 1'b0, 1'b1, 1'b1, 2'd1, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b0, 1'b1, 2'd1, 1'b1},
      '{1'b1, 1'b1, 1'b1, 1'b0, 2'd0, 1'b0}
  };

  localparam directed_slot_t LegalPattern[LegalSlots] = '{
      '{1'b1, 1'b1, 1'b0, 1'b1, 2'd2, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b1, 1'b1, 2'd0, 1'b1},
      '{1'b1, 1'b1, 1'b1, 1'b1, 2'd3, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b1, 1'b1, 2'd1, 1'b1},
      '{1'b1, 1'b1, 1'b1, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b1, 1'b1, 2'd1, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b0, 1'b0, 2'd3, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b0, 1'b0, 1'b0, 2'd1, 1'b1},
      '{1'b0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b1},
      '{1'b1, 1'b1, 1'b0, 1'b1, 2'd1, 1'b1},
      '{1'b1, 1'b0, 1'b0, 1'b1, 2'd3, 1'b1}
  };

  directed_slot_t directed_now;

  always #5 clk = !clk;

  // ===========================================================================
  // Harness
  // ===========================================================================

  pdc_sched_fv #(
      .QUEUE_DEPTH      (QueueDepth),
      .FAIR_WINDOW      (FAIR_WINDOW),
      .WRITE_BURST_LIMIT(WRITE_BURST_LIMIT),
      .TURN_CLOCKS      (TURN_CLOCKS),
      .RUN_CLOCKS       (RUN_CLOCKS),
      .AGE_BOUND        (AGE_BOUND)
  ) u_fv (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .qreq_valid_i (DIRECTED != 0 ? rst_n && directed_now.valid : qreq_valid),
      .qreq_write_i (DIRECTED != 0 ? directed_now.write : qreq_write),
      .qreq_bg_i    (DIRECTED != 0 ? directed_now.bg : qreq_bg & bank_mask[2]),
      .qreq_bank_i  (DIRECTED != 0 ? 2'd0 : qreq_bank & bank_mask[1:0]),
      .qreq_row_i   (DIRECTED != 0 ? directed_now.row : qreq_row),
      .qreq_col_i   (DIRECTED != 0 ? directed_now.col : qreq_col & col_mask),
      .legal_act_i  (DIRECTED != 0 ? {8{directed_now.legal}} : legal_act),
      .legal_pre_i  (DIRECTED != 0 ? {8{directed_now.legal}} : legal_pre),
      .legal_rd_i   (DIRECTED != 0 ? {8{directed_now.legal}} : legal_rd),
      .legal_wr_i   (DIRECTED != 0 ? {8{directed_now.legal}} : legal_wr),
      .track_write_i(track_write),
      .track_index_i(track_index)
  );

  always @(posedge clk) begin
    if (32'(u_fv.track_age_q) > longest) longest <= 32'(u_fv.track_age_q);
    if (32'(u_fv.service_q) > longest_service) longest_service <= 32'(u_fv.service_q);
    for (int q = 0; q < 2; q++) begin
      if (32'(u_fv.gap_q[q]) > longest_gap) longest_gap <= 32'(u_fv.gap_q[q]);
      if (32'(u_fv.other_q[q]) > most_other) most_other <= 32'(u_fv.other_q[q]);
    end
    for (int p = 0; p < 3; p++) begin
      if (32'(u_fv.phase_q[p]) > longest_phase[p]) longest_phase[p] <= 32'(u_fv.phase_q[p]);
    end
    if (u_fv.qreq_valid) requests <= requests + 1;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [7:0] legal_bits(input int unsigned pct);
    logic [7:0] bits;
    for (int b = 0; b < 8; b++) bits[b] = ($urandom_range(99) < pct);
    return bits;
  endfunction

  // The traffic mix changes every 256 clocks, so the queues fill, drain and
  // turn in both directions
  always @(negedge clk) begin
    if (cycle % 256 == 0) begin
      load_pct  <= $urandom_range(100);
      write_pct <= $urandom_range(100);
      legal_pct <= $urandom_range(20, 90);
    end
    cycle      <= cycle + 1;
    qreq_valid <= ($urandom_range(99) < load_pct);
    qreq_write <= ($urandom_range(99) < write_pct);
    qreq_bg    <= 1'($urandom);
    qreq_bank  <= 2'($urandom);
    qreq_row   <= 1'($urandom);
    qreq_col   <= 2'($urandom);
    legal_act  <= legal_bits(legal_pct * legal_scale / 100);
    legal_pre  <= legal_bits(legal_pct * legal_scale / 100);
    legal_rd   <= legal_bits(legal_pct * legal_scale / 100);
    legal_wr   <= legal_bits(legal_pct * legal_scale / 100);
  end

  // Directed traffic, one slot per clock
  always @(negedge clk) begin
    if (!rst_n) slot <= 0;
    else slot <= (slot == DirectedSlots - 1) ? 0 : slot + 1;
    directed_now <= (DIRECTED == 2) ? LegalPattern[slot] : ShortPattern[slot];
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 200000;
    if (!$value$plusargs("entry=%d", entry)) entry = 0;
    if (!$value$plusargs("legal_scale=%d", legal_scale)) legal_scale = 100;
    if (!$value$plusargs("bank_mask=%d", bank_mask)) bank_mask = 3'b111;
    if (!$value$plusargs("col_mask=%d", col_mask)) col_mask = 2'b11;
    track_write = (entry >= QueueDepth);
    track_index = EntryBits'(entry % QueueDepth);
    rst_n       = 1'b0;
    qreq_valid  = 1'b0;
    qreq_write  = 1'b0;
    qreq_bg     = 1'b0;
    qreq_bank   = '0;
    qreq_row    = 1'b0;
    qreq_col    = '0;
    legal_act   = '0;
    legal_pre   = '0;
    legal_rd    = '0;
    legal_wr    = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (clocks) @(posedge clk);
    $display(
        "sched_fv: entry %0d of the %0s queue, %0d clocks, %0d requests, longest wait %0d, bound %0d",
        track_index, track_write ? "write" : "read", clocks, requests, longest, AGE_BOUND);
    $display(
        "sched_fv: longest holder %0d of %0d, longest gap %0d of %0d, most other grants %0d of %0d",
        longest_service, pdc_sched_fv_pkg::HolderService, longest_gap, pdc_sched_fv_pkg::GrantGap,
        most_other, pdc_sched_fv_pkg::OtherGrants);
    $display("sched_fv: longest phases, miss %0d of %0d, closed %0d of %0d, hit %0d of %0d",
             longest_phase[0], pdc_sched_fv_pkg::MissPhase, longest_phase[1],
             pdc_sched_fv_pkg::ClosedPhase, longest_phase[2], pdc_sched_fv_pkg::HitPhase);
    $finish;
  end

endmodule
