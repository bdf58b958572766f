// =============================================================================
// tb_map_arb_env.sv : one pdc_map_arb build with port and queue models
// =============================================================================

module tb_map_arb_env
  import pdc_pkg::*;
  import tb_map_arb_pkg::*;
#(
    parameter int unsigned DQ_WIDTH     = 64,
    parameter int unsigned DEVICE_WIDTH = 16,
    parameter int unsigned RANKS        = 1,
    parameter int unsigned QUEUE_DEPTH  = 32,
    parameter int unsigned PORTS        = 4,
    parameter int unsigned SEED         = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned BurstsPerLine = bursts_per_line(DQ_WIDTH);
  localparam int unsigned CapacityBits = capacity_bits(DQ_WIDTH, DEVICE_WIDTH, RANKS);
  localparam int unsigned LineBits = CapacityBits - LineOffsetWidth;
  localparam int unsigned PoolSize = 6;

  string                              build_name;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  cfg_t                               cfg;
  logic                               admit_en;
  logic         [          PORTS-1:0] rd_req_valid;
  logic         [          PORTS-1:0] rd_req_ready;
  rd_line_req_t [          PORTS-1:0] rd_req;
  logic         [          PORTS-1:0] wr_req_valid;
  logic         [          PORTS-1:0] wr_req_ready;
  wr_line_req_t [          PORTS-1:0] wr_req;
  logic                               qreq_valid;
  queue_req_t                         qreq;
  logic         [QueueCountWidth-1:0] rq_count;
  logic         [QueueCountWidth-1:0] wq_count;
  logic                               wr_lookup_valid;
  dram_addr_t                         wr_lookup;
  logic                               wr_lookup_hit;
  dram_cmd_t                          cas_cmd;

  pdc_map_arb #(
      .DQ_WIDTH    (DQ_WIDTH),
      .DEVICE_WIDTH(DEVICE_WIDTH),
      .RANKS       (RANKS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .PORTS       (PORTS)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .admit_en_i       (admit_en),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_ready_o   (rd_req_ready),
      .rd_req_i         (rd_req),
      .wr_req_valid_i   (wr_req_valid),
      .wr_req_ready_o   (wr_req_ready),
      .wr_req_i         (wr_req),
      .qreq_valid_o     (qreq_valid),
      .qreq_o           (qreq),
      .rq_count_i       (rq_count),
      .wq_count_i       (wq_count),
      .wr_lookup_valid_o(wr_lookup_valid),
      .wr_lookup_o      (wr_lookup),
      .wr_lookup_hit_i  (wr_lookup_hit),
      .cas_cmd_i        (cas_cmd)
  );

  // ===========================================================================
  // Knobs, set by the test sequence on the falling edge
  // ===========================================================================

  int unsigned                     rd_rate            [   PORTS];
  int unsigned                     wr_rate            [   PORTS];
  bit                              use_pool;
  logic        [LineAddrWidth-1:0] pool               [PoolSize];
  int unsigned                     retire_rate;
  int                              force_rq;
  int                              force_wq;
  bit                              force_hit;
  logic        [LineAddrWidth-1:0] force_hit_line;
  bit                              inject_rd          [   PORTS];
  bit                              inject_wr          [   PORTS];
  logic        [LineAddrWidth-1:0] inject_line        [   PORTS];
  bit                              keep_valid;
  logic        [LineAddrWidth-1:0] keep_line;
  int unsigned                     issue_left;
  logic        [LineAddrWidth-1:0] issue_line;
  bit                              stream_wr          [   PORTS];
  logic        [LineAddrWidth-1:0] stream_line;

  // ===========================================================================
  // Observations, written by the monitor
  // ===========================================================================

  int unsigned                     rd_done            [   PORTS];
  int unsigned                     wr_done            [   PORTS];
  int unsigned                     rd_starts          [   PORTS];
  int unsigned                     wr_starts          [   PORTS];
  int unsigned                     wr_starts_on_force;
  int unsigned                     cycle;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LineAddrWidth-1:0] random_line();
    logic [LineAddrWidth-1:0] line;
    line = LineAddrWidth'({$urandom, $urandom});
    if (use_pool) begin
      // Pool lines collide often, and the bits above capacity alias
      line[LineBits-1:0] = pool[$urandom_range(PoolSize-1)][LineBits-1:0];
    end
    return line;
  endfunction

  function automatic dram_addr_t expected_addr(input logic [LineAddrWidth-1:0] line,
                                               input int unsigned burst);
    logic [AddrWidth-1:0] byte_addr;
    byte_addr = {line, 6'b0} + AddrWidth'(burst * DQ_WIDTH);
    return ref_map(byte_addr, int'(cfg.map_mode), DQ_WIDTH, DEVICE_WIDTH, RANKS);
  endfunction

  function automatic dram_addr_t line_key(input dram_addr_t addr);
    dram_addr_t key;
    key     = addr;
    key.col = addr.col & ~BurstColWidth'(BurstsPerLine - 1);
    return key;
  endfunction

  function automatic bit is_rt(input int unsigned port);
    return cfg.rt_en && (int'(cfg.rt_port) == port);
  endfunction

  // ===========================================================================
  // Scheduler model: occupancy and the write-queue lookup
  // ===========================================================================

  int unsigned rq_model;
  bit          wq_used  [QUEUE_DEPTH];
  dram_addr_t  wq_key   [QUEUE_DEPTH];
  dram_addr_t  wq_addr  [QUEUE_DEPTH];
  int          issuing;

  assign rq_count = (force_rq >= 0) ? QueueCountWidth'(force_rq) : QueueCountWidth'(rq_model);

  always_comb begin
    int unsigned used;
    used = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) used += wq_used[i] ? 1 : 0;
    wq_count = (force_wq >= 0) ? QueueCountWidth'(force_wq) : QueueCountWidth'(used);
  end

  // Entries written in a clock are seen by the lookup from the next clock on
  always_comb begin
    wr_lookup_hit = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (wq_used[i] && wq_key[i] == line_key(wr_lookup)) wr_lookup_hit = 1'b1;
    end
    if (force_hit && line_key(wr_lookup) == expected_addr(force_hit_line, 0)) begin
      wr_lookup_hit = 1'b1;
    end
  end

  // ===========================================================================
  // Ports and monitor
  // ===========================================================================

  bit          open_valid;
  bit          open_write;
  int unsigned open_port;
  int unsigned open_next;
  int unsigned rd_seen     [PORTS];
  int unsigned wr_seen     [PORTS];
  int unsigned others_since[PORTS];
  bit          prev_admit;
  bit          prev_lookup;

  task automatic check_burst();
    int unsigned                     port;
    int unsigned                     burst;
    bit                              write;
    logic        [LineAddrWidth-1:0] line;
    dram_addr_t                      exp;

    port  = int'(qreq.tag.port);
    burst = int'(qreq.tag.burst);
    write = qreq.write;

    check(port < PORTS, $sformatf("%s burst from port %0d", build_name, port));
    if (port >= PORTS) return;

    // Split order: no other burst inside a line
    if (open_valid) begin
      check(write == open_write && port == open_port && burst == open_next, $sformatf(
            "%s burst %0d of %s port %0d breaks the split of port %0d",
            build_name,
            burst,
            write ? "write" : "read",
            port,
            open_port
            ));
    end else begin
      check(burst == 0, $sformatf("%s line starts at burst %0d", build_name, burst));
      check(admit_en, $sformatf("%s line started while admission is stopped", build_name));
    end

    if (write) begin
      check(wr_req_valid[port] && wr_seen[port] == burst, $sformatf(
            "%s write burst %0d of port %0d unexpected", build_name, burst, port));
      line = wr_req[port].line;
      exp  = expected_addr(line, burst);
      check(qreq.addr == exp, $sformatf(
            "%s mode %0d write line %h burst %0d addr %h exp %h",
            build_name,
            cfg.map_mode,
            line,
            burst,
            qreq.addr,
            exp
            ));
      check(
          qreq.tag.slot == wr_req[port].slot && !qreq.rt && !qreq.tag.merge &&
                qreq.partial == wr_req[port].partial[burst],
          $sformatf("%s write tag or flags port %0d", build_name, port));
      wr_seen[port]++;
    end else begin
      check(rd_req_valid[port] && rd_seen[port] == burst, $sformatf(
            "%s read burst %0d of port %0d unexpected", build_name, burst, port));
      line = rd_req[port].line;
      exp  = expected_addr(line, burst);
      check(qreq.addr == exp, $sformatf(
            "%s mode %0d read line %h burst %0d addr %h exp %h",
            build_name,
            cfg.map_mode,
            line,
            burst,
            qreq.addr,
            exp
            ));
      check(qreq.tag.slot == rd_req[port].slot && qreq.rt == is_rt(port
            ) && !qreq.partial && !qreq.tag.merge, $sformatf(
            "%s read tag or flags port %0d", build_name, port));
      rd_seen[port]++;
    end

    open_valid = (burst + 1 < BurstsPerLine);
    open_write = write;
    open_port  = port;
    open_next  = burst + 1;
  endtask

  // Rules for the first burst of a line
  task automatic check_line_start();
    int unsigned port;
    int unsigned be_ports;

    port = int'(qreq.tag.port);

    // Admission room and the real-time reserve
    if (qreq.write) begin
      check(int'(wq_count) + BurstsPerLine <= QUEUE_DEPTH, $sformatf(
            "%s write admitted without room", build_name));
    end else if (is_rt(port)) begin
      check(int'(rq_count) + BurstsPerLine <= QUEUE_DEPTH, $sformatf(
            "%s real-time read admitted without room", build_name));
    end else begin
      check(int'(rq_count) + int'(cfg.rt_reserve) + BurstsPerLine <= QUEUE_DEPTH, $sformatf(
            "%s best-effort read admitted into the reserve", build_name));
    end

    // A waiting real-time read with room goes first
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (is_rt(p) && rd_req_valid[p] && int'(rq_count) + BurstsPerLine <= QUEUE_DEPTH) begin
        check(!qreq.write && port == p, $sformatf(
              "%s real-time read of port %0d passed over", build_name, p));
      end
    end

    // Round-robin among best-effort reads
    if (!qreq.write && !is_rt(port)) begin
      be_ports = 0;
      for (int unsigned p = 0; p < PORTS; p++) be_ports += is_rt(p) ? 0 : 1;
      check(others_since[port] < be_ports, $sformatf(
            "%s port %0d waited %0d grants", build_name, port, others_since[port]));
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (p == port) others_since[p] = 0;
        else if (rd_req_valid[p] && !is_rt(p)) others_since[p]++;
      end
      rd_starts[port]++;
    end else if (!qreq.write) begin
      rd_starts[port]++;
    end else begin
      wr_starts[port]++;
      if (force_hit && line_key(qreq.addr) == expected_addr(force_hit_line, 0)) begin
        wr_starts_on_force++;
      end
    end
  endtask

  task automatic check_lookup();
    bit found;
    found = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (wr_req_valid[p] && wr_lookup == expected_addr(wr_req[p].line, 0)) found = 1'b1;
    end
    check(found, $sformatf("%s lookup %h matches no presented write", build_name, wr_lookup));
  endtask

  // At most one queued write per line
  task automatic check_write_entry();
    if (qreq.tag.burst != 0) return;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      check(!(wq_used[i] && wq_key[i] == line_key(qreq.addr)), $sformatf(
            "%s second queued write for line %h", build_name, line_key(qreq.addr)));
    end
  endtask

  task automatic check_ready();
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (rd_req_ready[p]) begin
        check(
            rd_req_valid[p] && rd_seen[p] == BurstsPerLine && qreq_valid && !qreq.write &&
                  qreq.tag.port == PortWidth'(p),
            $sformatf("%s read ready on port %0d after %0d bursts", build_name, p, rd_seen[p]));
      end else if (rd_req_valid[p]) begin
        check(rd_seen[p] < BurstsPerLine, $sformatf(
              "%s read of port %0d not answered", build_name, p));
      end
      if (wr_req_ready[p]) begin
        check(
            wr_req_valid[p] && wr_seen[p] == BurstsPerLine && qreq_valid && qreq.write &&
                  qreq.tag.port == PortWidth'(p),
            $sformatf("%s write ready on port %0d after %0d bursts", build_name, p, wr_seen[p]));
      end else if (wr_req_valid[p]) begin
        check(wr_seen[p] < BurstsPerLine, $sformatf(
              "%s write of port %0d not answered", build_name, p));
      end
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid <= '0;
      wr_req_valid <= '0;
      rd_req       <= '0;
      wr_req       <= '0;
      rq_model     <= 0;
      cas_cmd      <= '0;
      issuing = -1;
      for (int i = 0; i < QUEUE_DEPTH; i++) wq_used[i] <= 1'b0;
      open_valid  = 1'b0;
      prev_admit  = 1'b0;
      prev_lookup = 1'b0;
      cycle       = 0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        rd_seen[p]      = 0;
        wr_seen[p]      = 0;
        others_since[p] = 0;
      end
    end else begin
      int unsigned rd_added;
      int          wq_free;
      int          retire;

      cycle++;

      // Monitor
      if (qreq_valid) begin
        if (!open_valid) check_line_start();
        if (qreq.write) check_write_entry();
        check_burst();
      end else if (open_valid) begin
        check(1'b0, $sformatf(
              "%s split of port %0d stopped at burst %0d", build_name, open_port, open_next));
        open_valid = 1'b0;
      end
      if (wr_lookup_valid) check_lookup();
      if (wr_lookup_valid && !prev_lookup) begin
        check(prev_admit, $sformatf("%s write taken in while admission is stopped", build_name));
      end
      prev_admit  = admit_en;
      prev_lookup = wr_lookup_valid;
      check_ready();

      // Queue model
      rd_added = (qreq_valid && !qreq.write) ? 1 : 0;
      retire   = ($urandom_range(99) < retire_rate) ? 1 : 0;
      rq_model <= rq_model + rd_added - ((retire != 0 && rq_model > 0) ? 1 : 0);

      wq_free = -1;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (!wq_used[i] && wq_free < 0) wq_free = i;
      end
      if (qreq_valid && qreq.write) begin
        wq_used[wq_free] <= 1'b1;
        wq_key[wq_free]  <= line_key(qreq.addr);
        wq_addr[wq_free] <= qreq.addr;
      end

      // A write entry leaves the queue at the end of the clock that shows its
      // WRITE on the CAS bus, as in the scheduler
      if (issuing >= 0) wq_used[issuing] <= 1'b0;
      if (issue_left > 0 || $urandom_range(99) < retire_rate) begin
        int used[$];
        used.delete();
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (!wq_used[i] || i == issuing) continue;
          if (issue_left > 0) begin
            if (wq_key[i] == expected_addr(issue_line, 0)) used.push_back(i);
          end else if (!(keep_valid && wq_key[i] == expected_addr(keep_line, 0))) begin
            used.push_back(i);
          end
        end
        issuing = -1;
        if (used.size() > 0) begin
          issuing = used[$urandom_range(used.size()-1)];
          if (issue_left > 0) issue_left--;
        end
      end else begin
        issuing = -1;
      end
      cas_cmd <= '0;
      if (issuing >= 0) begin
        cas_cmd.valid <= 1'b1;
        cas_cmd.op    <= CMD_WR;
        cas_cmd.rank  <= wq_addr[issuing].rank;
        cas_cmd.bg    <= wq_addr[issuing].bg;
        cas_cmd.bank  <= wq_addr[issuing].bank;
        cas_cmd.addr  <= DfiAddrWidth'({wq_addr[issuing].col, 3'b000});
        cas_cmd.tag   <= tag_t'($urandom);
      end else if ($urandom_range(3) == 0) begin
        // A READ to a queued write's column releases nothing
        cas_cmd.valid <= 1'b1;
        cas_cmd.op    <= CMD_RD;
        cas_cmd.bank  <= BankWidth'($urandom);
        cas_cmd.addr  <= DfiAddrWidth'($urandom);
      end

      // Port models
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (!rd_req_valid[p]) others_since[p] = 0;
        if (rd_req_ready[p]) begin
          rd_done[p]++;
          rd_seen[p] = 0;
        end
        if (!rd_req_valid[p] || rd_req_ready[p]) begin
          rd_req_valid[p] <= 1'b0;
          if (inject_rd[p] || $urandom_range(99) < rd_rate[p]) begin
            rd_req_valid[p] <= 1'b1;
            rd_req[p].line  <= inject_rd[p] ? inject_line[p] : random_line();
            rd_req[p].slot  <= SlotWidth'($urandom);
            inject_rd[p] = 1'b0;
          end
        end

        if (wr_req_ready[p]) begin
          wr_done[p]++;
          wr_seen[p] = 0;
        end
        if (!wr_req_valid[p] || wr_req_ready[p]) begin
          wr_req_valid[p] <= 1'b0;
          if (inject_wr[p] || stream_wr[p] || $urandom_range(99) < wr_rate[p]) begin
            wr_req_valid[p] <= 1'b1;
            wr_req[p].line    <= inject_wr[p] ? inject_line[p] :
                stream_wr[p] ? stream_line : random_line();
            wr_req[p].slot <= SlotWidth'($urandom);
            wr_req[p].partial <= BurstsPerLineMax'($urandom);
            inject_wr[p] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic idle_traffic();
    for (int unsigned p = 0; p < PORTS; p++) begin
      rd_rate[p]   = 0;
      wr_rate[p]   = 0;
      stream_wr[p] = 1'b0;
    end
  endtask

  task automatic set_traffic(input int unsigned rd, input int unsigned wr);
    for (int unsigned p = 0; p < PORTS; p++) begin
      rd_rate[p] = rd;
      wr_rate[p] = wr;
    end
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  function automatic bit all_idle();
    return (rd_req_valid == '0) && (wr_req_valid == '0) && !wr_lookup_valid;
  endfunction

  // Stop new requests, let every presented line finish, fail on a hang
  task automatic drain(input string what);
    int unsigned waited;
    idle_traffic();
    force_rq       = -1;
    force_wq       = -1;
    force_hit      = 1'b0;
    keep_valid     = 1'b0;
    admit_en       = 1'b1;
    retire_rate    = 100;
    cfg.rt_reserve = '0;
    waited         = 0;
    while (!all_idle() && waited < 4000) begin
      cycles(1);
      waited++;
    end
    check(all_idle(), $sformatf("%s %s: requests still waiting after drain", build_name, what));
    cycles(2 * QUEUE_DEPTH);
  endtask

  task automatic test_map();
    for (int mode = 0; mode < 3; mode++) begin
      cfg.map_mode = map_mode_e'(mode);
      cfg.rt_en    = 1'b1;
      cfg.rt_port  = PortWidth'($urandom_range(PORTS - 1));
      use_pool     = 1'b0;
      retire_rate  = 70;
      set_traffic(60, 40);
      cycles(400);
      drain($sformatf("map mode %0d", mode));
    end
  endtask

  task automatic test_rt_priority();
    int unsigned rt;
    for (int round = 0; round < 2; round++) begin
      rt             = (round == 0) ? 0 : PORTS - 1;
      cfg.rt_en      = 1'b1;
      cfg.rt_port    = PortWidth'(rt);
      cfg.rt_reserve = QueueCountWidth'(2);
      retire_rate    = 60;
      for (int unsigned p = 0; p < PORTS; p++) rd_starts[p] = 0;
      set_traffic(100, 0);
      rd_rate[rt] = 30;
      cycles(300);
      check(rd_starts[rt] > 0, $sformatf("%s real-time port %0d never served", build_name, rt));
      drain("rt priority");
    end
  endtask

  task automatic test_round_robin();
    int unsigned low;
    int unsigned high;
    cfg.rt_en   = 1'b0;
    retire_rate = 100;
    for (int unsigned p = 0; p < PORTS; p++) rd_starts[p] = 0;
    set_traffic(100, 0);
    cycles(64 * BurstsPerLine * PORTS);
    low  = rd_starts[0];
    high = rd_starts[0];
    for (int unsigned p = 1; p < PORTS; p++) begin
      low  = (rd_starts[p] < low) ? rd_starts[p] : low;
      high = (rd_starts[p] > high) ? rd_starts[p] : high;
    end
    check(high - low <= 1 && low > 0, $sformatf(
          "%s round-robin shares %0d to %0d", build_name, low, high));
    drain("round robin");
  endtask

  // Present one line on port with the queue count forced and see if it starts
  task automatic probe(input bit write, input int unsigned port, input int count,
                       input bit expect_start, input string what);
    int unsigned starts_before;
    starts_before = write ? wr_starts[port] : rd_starts[port];
    if (write) force_wq = count;
    else force_rq = count;
    inject_line[port] = LineAddrWidth'({$urandom, $urandom});
    if (write) inject_wr[port] = 1'b1;
    else inject_rd[port] = 1'b1;
    cycles(8);
    check(((write ? wr_starts[port] : rd_starts[port]) != starts_before) == expect_start, $sformatf(
          "%s %s count %0d: start %0d expected %0d",
          build_name,
          what,
          count,
          (write ? wr_starts[port] : rd_starts[port]) != starts_before,
          expect_start
          ));
    drain(what);
  endtask

  task automatic test_reserve();
    int unsigned be;
    int unsigned reserves[4] = '{0, 1, 4, 7};
    idle_traffic();
    retire_rate = 0;
    be          = (PORTS > 1) ? 1 : 0;
    cfg.rt_en   = (PORTS > 1);
    cfg.rt_port = '0;

    foreach (reserves[r]) begin
      for (int count = 0; count <= QUEUE_DEPTH; count++) begin
        cfg.rt_reserve = QueueCountWidth'(reserves[r]);
        probe(1'b0, be, count, count + reserves[r] + BurstsPerLine <= QUEUE_DEPTH, $sformatf(
              "best-effort read, reserve %0d", reserves[r]));
        if (PORTS > 1) begin
          cfg.rt_reserve = QueueCountWidth'(reserves[r]);
          probe(1'b0, 0, count, count + BurstsPerLine <= QUEUE_DEPTH, $sformatf(
                "real-time read, reserve %0d", reserves[r]));
        end
        retire_rate = 0;
      end
    end
    for (int count = 0; count <= QUEUE_DEPTH; count++) begin
      probe(1'b1, be, count, count + BurstsPerLine <= QUEUE_DEPTH, "write");
      retire_rate = 0;
    end
  endtask

  // A lookup hit holds the write while the same port's reads go on
  task automatic test_hold();
    int unsigned port;
    int unsigned reads_before;
    int unsigned writes_before;
    port        = PORTS - 1;
    cfg.rt_en   = 1'b0;
    retire_rate = 100;
    idle_traffic();
    force_hit          = 1'b1;
    force_hit_line     = LineAddrWidth'({$urandom, $urandom});
    inject_line[port]  = force_hit_line;
    inject_wr[port]    = 1'b1;
    wr_starts_on_force = 0;
    cycles(4);
    reads_before  = rd_done[port];
    writes_before = wr_done[port];
    rd_rate[port] = 100;
    for (int i = 0; i < 60; i++) begin
      cycles(1);
      check(wr_lookup_valid && wr_lookup == expected_addr(force_hit_line, 0), $sformatf(
            "%s held write not presented on the lookup", build_name));
    end
    check(wr_starts_on_force == 0 && wr_done[port] == writes_before, $sformatf(
          "%s write queued through a lookup hit", build_name));
    check(rd_done[port] > reads_before + 5, $sformatf(
          "%s held write blocked reads of port %0d (%0d done)",
          build_name,
          port,
          rd_done[port] - reads_before
          ));
    rd_rate[port] = 0;
    force_hit     = 1'b0;
    cycles(10);
    check(wr_done[port] == writes_before + 1, $sformatf(
          "%s write not released after the hit cleared", build_name));
    drain("hold");
  endtask

  // Two ports write one line, the second lookup lands while the first splits
  task automatic test_in_split();
    logic        [LineAddrWidth-1:0] line;
    int unsigned                     first;
    int unsigned                     second;
    for (int offset = 0; offset < 8; offset++) begin
      first       = offset % PORTS;
      second      = (offset + 1) % PORTS;
      cfg.rt_en   = 1'b0;
      retire_rate = 0;
      idle_traffic();
      line               = LineAddrWidth'({$urandom, $urandom});
      inject_line[first] = line;
      inject_wr[first]   = 1'b1;
      cycles(offset % (BurstsPerLine + 3));
      // The second copy differs only above the build's capacity
      inject_line[second] = line ^ (LineAddrWidth'(offset + 1) << LineBits);
      inject_wr[second]   = 1'b1;
      cycles(40);
      check(wr_req_valid[first] != wr_req_valid[second], $sformatf(
            "%s same-line writes: %0d of 2 still held",
            build_name,
            wr_req_valid[first] + wr_req_valid[second]
            ));
      drain("in-split");
    end
  endtask

  function automatic bit lookup_shows(input logic [LineAddrWidth-1:0] line);
    return wr_lookup_valid && wr_lookup == expected_addr(line, 0);
  endfunction

  // Queue one write of line on port and wait for its answer
  task automatic queue_one(input int unsigned port, input logic [LineAddrWidth-1:0] line);
    int unsigned done_before;
    int unsigned waited;
    done_before       = wr_done[port];
    inject_line[port] = line;
    inject_wr[port]   = 1'b1;
    waited            = 0;
    while (wr_done[port] == done_before && waited < 200) begin
      cycles(1);
      waited++;
    end
    check(wr_done[port] != done_before, $sformatf(
          "%s first write of port %0d not queued", build_name, port));
  endtask

  // A random line queued from port alone, with the pool and retirement off
  task automatic queue_random_line(input int unsigned port, output logic [LineAddrWidth-1:0] line);
    cfg.rt_en   = 1'b0;
    use_pool    = 1'b0;
    retire_rate = 0;
    idle_traffic();
    line = LineAddrWidth'({$urandom, $urandom});
    queue_one(port, line);
  endtask

  // A write held behind a queued write of its line is parked: the other
  // ports keep writing and reading, and the WRITE of the queued line
  // releases it within a bound
  task automatic test_park();
    logic        [LineAddrWidth-1:0] line;
    int unsigned                     port;
    int unsigned                     reader;
    int unsigned                     held_done;
    int unsigned                     others_before;
    int unsigned                     others_after;
    int unsigned                     reads_before;
    int unsigned                     waited;
    int unsigned                     bound;

    bound = 8 + 2 * PORTS * (BurstsPerLine + 2);
    for (int offset = 0; offset < 8; offset++) begin
      port   = offset % PORTS;
      reader = (port + 1) % PORTS;
      queue_random_line(port, line);

      // Second write of the line, then the other ports stream
      keep_valid        = 1'b1;
      keep_line         = line;
      retire_rate       = 100;
      held_done         = wr_done[port];
      inject_line[port] = line ^ (LineAddrWidth'(offset) << LineBits);
      inject_wr[port]   = 1'b1;
      cycles(3);
      others_before = 0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (p != port) begin
          wr_rate[p] = 100;
          others_before += wr_done[p];
        end
      end
      reads_before        = rd_done[reader];
      inject_line[reader] = line;
      inject_rd[reader]   = 1'b1;
      cycles(60);
      others_after = 0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (p != port) others_after += wr_done[p];
      end
      check(wr_done[port] == held_done, $sformatf(
            "%s write of port %0d answered while its line is queued", build_name, port));
      check(rd_done[reader] > reads_before, $sformatf(
            "%s read of a parked line on port %0d not served", build_name, reader));
      if (PORTS > 1) begin
        check(others_after - others_before >= 60 / (BurstsPerLine + 2) / 2, $sformatf(
              "%s parked write of port %0d held the other ports (%0d lines in 60 clocks)",
              build_name,
              port,
              others_after - others_before
              ));
      end

      // The WRITE of the queued line releases it, at several clock offsets
      // from the latest lookup of the parked line
      waited = 0;
      while (waited < 8 && !lookup_shows(
          line
      )) begin
        cycles(1);
        waited++;
      end
      cycles(offset % 4);
      keep_valid = 1'b0;
      issue_line = line;
      issue_left = BurstsPerLine;
      waited     = 0;
      while (wr_done[port] == held_done && waited < bound) begin
        cycles(1);
        waited++;
      end
      check(wr_done[port] != held_done, $sformatf(
            "%s parked write of port %0d not released %0d clocks after its WRITE",
            build_name,
            port,
            waited
            ));
      drain("park");
    end
  endtask

  // Two ports parked on one line are released by one WRITE, and only one of
  // them is queued until the next WRITE of the line. The other ports stream
  // writes throughout, and only the test issues the WRITEs of the line.
  task automatic test_park_shared();
    logic        [LineAddrWidth-1:0] line;
    int unsigned                     first;
    int unsigned                     second;
    int unsigned                     done_before;
    for (int round = 0; round < 4; round++) begin
      first  = round % PORTS;
      second = (round + 1) % PORTS;
      queue_random_line(first, line);
      done_before         = wr_done[first] + wr_done[second];
      inject_line[first]  = line;
      inject_wr[first]    = 1'b1;
      inject_line[second] = line;
      inject_wr[second]   = 1'b1;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (p != first && p != second) wr_rate[p] = 100;
      end
      retire_rate = 100;
      keep_valid  = 1'b1;
      keep_line   = line;
      cycles(30);
      check(wr_done[first] + wr_done[second] == done_before, $sformatf(
            "%s write of a queued line answered", build_name));
      issue_line = line;
      issue_left = BurstsPerLine;
      cycles(40);
      check(wr_done[first] + wr_done[second] == done_before + 1, $sformatf(
            "%s one WRITE answered %0d parked writes",
            build_name,
            wr_done[first] + wr_done[second] - done_before
            ));
      issue_line = line;
      issue_left = BurstsPerLine;
      cycles(40);
      check(wr_done[first] + wr_done[second] == done_before + 2, $sformatf(
            "%s second parked write not answered", build_name));
      drain("park shared");
    end
  endtask

  // One port rewrites a line without pause while another port writes it
  // once. The writes of the line are served in the order of their first
  // lookup, so the single write is answered within a few rewrites.
  task automatic test_park_order();
    logic        [LineAddrWidth-1:0] line;
    int unsigned                     streamer;
    int unsigned                     single;
    int unsigned                     single_done;
    int unsigned                     stream_before;
    int unsigned                     waited;
    for (int round = 0; round < 4; round++) begin
      streamer = round % PORTS;
      single   = (round + 1) % PORTS;
      queue_random_line(streamer, line);

      stream_line         = line;
      stream_wr[streamer] = 1'b1;
      single_done         = wr_done[single];
      inject_line[single] = line ^ (LineAddrWidth'(round + 1) << LineBits);
      inject_wr[single]   = 1'b1;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (p != streamer && p != single) wr_rate[p] = 50;
      end
      stream_before = wr_done[streamer];
      retire_rate   = 20 + 20 * round;
      waited        = 0;
      while (wr_done[single] == single_done && waited < 3000) begin
        cycles(1);
        waited++;
      end
      check(wr_done[single] != single_done && wr_done[streamer] - stream_before <= 3, $sformatf(
            "%s write of port %0d answered %0d after %0d rewrites of port %0d, %0d clocks",
            build_name,
            single,
            wr_done[single] - single_done,
            wr_done[streamer] - stream_before,
            streamer,
            waited
            ));
      drain("park order");
    end
  endtask

  // A stop of admission sends the held line back to its port, nothing is
  // queued until the restart, and the line is answered after it
  task automatic test_stop_held();
    logic        [LineAddrWidth-1:0] line;
    int unsigned                     first;
    int unsigned                     second;
    int unsigned                     done_before;
    int unsigned                     waited;
    for (int round = 0; round < 4; round++) begin
      first  = round % PORTS;
      second = (round + 1) % PORTS;
      queue_random_line(first, line);
      keep_valid          = 1'b1;
      keep_line           = line;
      done_before         = wr_done[second];
      inject_line[second] = line;
      inject_wr[second]   = 1'b1;
      cycles(4 + round);
      check(lookup_shows(line), $sformatf("%s second write of a line not held", build_name));

      admit_en = 1'b0;
      cycles(1);
      check(!wr_lookup_valid, $sformatf(
            "%s held line still in the lookup stage after the stop", build_name));
      keep_valid = 1'b0;
      issue_line = line;
      issue_left = BurstsPerLine;
      cycles(30);
      check(wr_done[second] == done_before && !wr_lookup_valid, $sformatf(
            "%s held line admitted while admission is stopped", build_name));

      // A line waiting in the write stage for room goes back as well
      force_wq           = QUEUE_DEPTH;
      admit_en           = 1'b1;
      inject_line[first] = LineAddrWidth'({$urandom, $urandom});
      inject_wr[first]   = 1'b1;
      cycles(6);
      admit_en = 1'b0;
      cycles(2);
      force_wq = -1;
      cycles(20);
      check(wr_done[second] == done_before && !qreq_valid, $sformatf(
            "%s line queued while admission is stopped", build_name));

      admit_en = 1'b1;
      waited   = 0;
      while (wr_done[second] == done_before && waited < 100) begin
        cycles(1);
        waited++;
      end
      check(wr_done[second] != done_before, $sformatf(
            "%s held line not answered after the restart", build_name));
      drain("stop held");
    end
  endtask

  task automatic test_random();
    for (int round = 0; round < 6; round++) begin
      cfg.map_mode   = map_mode_e'($urandom_range(2));
      cfg.rt_en      = $urandom_range(1);
      cfg.rt_port    = PortWidth'($urandom_range(PORTS - 1));
      cfg.rt_reserve = QueueCountWidth'($urandom_range(6));
      use_pool       = 1'b1;
      foreach (pool[i]) pool[i] = LineAddrWidth'({$urandom, $urandom});
      retire_rate = $urandom_range(20, 90);
      for (int unsigned p = 0; p < PORTS; p++) begin
        rd_rate[p] = $urandom_range(100);
        wr_rate[p] = $urandom_range(100);
      end
      for (int i = 0; i < 100; i++) begin
        admit_en = ($urandom_range(9) != 0);
        cycles($urandom_range(1, 8));
      end
      drain($sformatf("random round %0d", round));
    end
    use_pool = 1'b0;
  endtask

  initial begin
    build_name =
        $sformatf("dq%0d_x%0d_r%0d_p%0d_d%0d", DQ_WIDTH, DEVICE_WIDTH, RANKS, PORTS, QUEUE_DEPTH);
    void'($urandom(SEED));
    done_o         = 1'b0;
    cfg            = '0;
    cfg.map_mode   = MAP_ROW_COL_BANK;
    cfg.rt_en      = 1'b1;
    cfg.rt_reserve = QueueCountWidth'(4);
    admit_en       = 1'b1;
    use_pool       = 1'b0;
    retire_rate    = 50;
    force_rq       = -1;
    force_wq       = -1;
    force_hit      = 1'b0;
    force_hit_line = '0;
    keep_valid     = 1'b0;
    keep_line      = '0;
    issue_left     = 0;
    issue_line     = '0;
    stream_line    = '0;
    foreach (pool[i]) pool[i] = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      inject_rd[p]   = 1'b0;
      inject_wr[p]   = 1'b0;
      inject_line[p] = '0;
      stream_wr[p]   = 1'b0;
      rd_done[p]     = 0;
      wr_done[p]     = 0;
      rd_starts[p]   = 0;
      wr_starts[p]   = 0;
    end
    wr_starts_on_force = 0;
    idle_traffic();

    @(posedge rst_ni);
    cycles(2);

    test_map();
    test_reserve();
    test_hold();
    if (PORTS > 1) begin
      test_rt_priority();
      test_round_robin();
      test_in_split();
      test_park();
      test_park_shared();
      test_park_order();
      test_stop_held();
    end
    test_random();

    $display("%s done at cycle %0d", build_name, cycle);
    done_o = 1'b1;
  end

endmodule
