// =============================================================================
// pdc_sched_fv.sv : formal harness for the scheduler age bound
// =============================================================================

module pdc_sched_fv
  import pdc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned AGE_LIMIT   = 4,
    parameter int unsigned FAIR_WINDOW = 3,
    parameter int unsigned AGE_BOUND   = 44
) (
    input logic             clk_i,
    input logic             qreq_valid_i,
    input queue_req_t       qreq_i,
    input logic       [7:0] legal_act_i,
    input logic       [7:0] legal_pre_i,
    input logic       [7:0] legal_rd_i,
    input logic       [7:0] legal_wr_i
);

  localparam int unsigned Banks = 8;
  localparam int unsigned RunWidth = $clog2(FAIR_WINDOW + 1);
  localparam int unsigned AgeWidth = $clog2(AGE_BOUND + 2);

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================

  // Reset is asserted in the first step only. The solver starts from the
  // initial value, so this harness alone relies on one.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  cfg_t cfg;

  always_comb begin
    cfg              = '0;
    cfg.trddata_en   = 6'd13;
    cfg.tphy_wrlat   = 6'd9;
    cfg.tphy_wrdata  = 4'd2;
    cfg.dm_en        = 1'b1;
    cfg.wq_high      = QueueCountWidth'(QUEUE_DEPTH - 1);
    cfg.wq_low       = QueueCountWidth'(1);
    cfg.rd_age_limit = 12'(AGE_LIMIT);
    cfg.wr_age_limit = 12'(AGE_LIMIT);
  end

  // ===========================================================================
  // Legality with a fairness window
  // ===========================================================================

  // Each bit of legal_next is a free input that is never low for more than
  // FAIR_WINDOW clocks in a row. legal_now is legal_next of the previous clock,
  // so a candidate found with legal_next is still legal in stage 2.
  legal_t                                legal_now;
  legal_t                                legal_next;
  logic   [3:0][Banks-1:0]               legal_in;
  logic   [3:0][Banks-1:0][RunWidth-1:0] low_run_q;

  assign legal_in = {legal_wr_i, legal_rd_i, legal_pre_i, legal_act_i};

  always_comb begin
    legal_next = '0;
    for (int b = 0; b < Banks; b++) begin
      legal_next.act[b] = {2{legal_act_i[b]}};
      legal_next.pre[b] = {2{legal_pre_i[b]}};
      legal_next.rd[b]  = {2{legal_rd_i[b]}};
      legal_next.wr[b]  = {2{legal_wr_i[b]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      legal_now <= '0;
      low_run_q <= '0;
    end else begin
      legal_now <= legal_next;
      for (int c = 0; c < 4; c++) begin
        for (int b = 0; b < Banks; b++) begin
          low_run_q[c][b] <= legal_in[c][b] ? '0 : low_run_q[c][b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < Banks; b++) begin
        if (rst_ni) assume (legal_in[c][b] || (low_run_q[c][b] < RunWidth'(FAIR_WINDOW)));
      end
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic [QueueCountWidth-1:0] rq_count;
  logic [QueueCountWidth-1:0] wq_count;
  logic                       wr_lookup_hit;

  // Rank 0, two bank groups, rows 0 and 1, columns 0 to 3, no real-time
  // class, and at most one queued write per line as map_arb guarantees.
  always_comb begin
    if (qreq_valid_i) begin
      assume (qreq_i.addr.rank == '0);
      assume (qreq_i.addr.bg[1] == 1'b0);
      assume (qreq_i.addr.row[RowWidth-1:1] == '0);
      assume (qreq_i.addr.col[BurstColWidth-1:2] == '0);
      assume (!qreq_i.rt);
      assume (qreq_i.write ? (wq_count < QUEUE_DEPTH) : (rq_count < QUEUE_DEPTH));
      assume (!(qreq_i.write && wr_lookup_hit));
    end
    if (!rst_ni) assume (!qreq_valid_i);
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  dram_cmd_t                    row_cmd;
  dram_cmd_t                    cas_cmd;
  sched_status_t                status;
  logic                         maint_ready;
  logic          [RanksMax-1:0] rank_idle;
  logic                         queues_empty;

  pdc_sched #(
      .DQ_WIDTH    (64),
      .DEVICE_WIDTH(16),
      .RANKS       (1),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .MERGE_SLOTS (1),
      // Turn limits shrunk so the bound stays within a depth the solver can reach
      .WRITE_BURST_LIMIT(4),
      .TURN_CLOCKS      (8)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .qreq_valid_i       (qreq_valid_i),
      .qreq_i             (qreq_i),
      .rq_count_o         (rq_count),
      .wq_count_o         (wq_count),
      .wr_lookup_valid_i  (qreq_valid_i && qreq_i.write),
      .wr_lookup_i        (qreq_i.addr),
      .wr_lookup_hit_o    (wr_lookup_hit),
      .legal_now_i        (legal_now),
      .legal_next_i       (legal_next),
      .rank_block_i       ('0),
      .maint_cmd_valid_i  (1'b0),
      .maint_cmd_i        ('0),
      .maint_cmd_ready_o  (maint_ready),
      .rank_idle_o        (rank_idle),
      .queues_empty_o     (queues_empty),
      .rd_fifo_ready_i    (1'b1),
      .merge_filled_i     (1'b0),
      .merge_filled_slot_i('0),
      .merge_free_i       (1'b0),
      .merge_free_slot_i  ('0),
      .row_cmd_o          (row_cmd),
      .cas_cmd_o          (cas_cmd),
      .status_o           (status)
  );

  // ===========================================================================
  // Age bound
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0][AgeWidth-1:0] rd_age_q;
  logic [QUEUE_DEPTH-1:0][AgeWidth-1:0] wr_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_age_q <= '0;
      wr_age_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        rd_age_q[i] <= u_dut.u_rdq.valid_q[i] ? rd_age_q[i] + 1'b1 : '0;
        wr_age_q[i] <= u_dut.u_wrq.valid_q[i] ? wr_age_q[i] + 1'b1 : '0;
      end
    end
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_bound
    ReadAgeBound :
    assert property (@(posedge clk_i) !rst_ni || (rd_age_q[i] <= AgeWidth'(AGE_BOUND)));
    WriteAgeBound :
    assert property (@(posedge clk_i) !rst_ni || (wr_age_q[i] <= AgeWidth'(AGE_BOUND)));
  end

endmodule
