// =============================================================================
// tb_pdc_axi_port.sv : directed unit testbench for pdc_axi_port
// =============================================================================

module tb_pdc_axi_port;
  import pdc_pkg::*;

  parameter int unsigned DQ_WIDTH = 64;
  parameter int unsigned ID_WIDTH = 4;
  parameter int unsigned BUFFER_LINES = 32;

  localparam int unsigned DataWidth = 4 * DQ_WIDTH;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned BytesPerBeat = StrbWidth;
  localparam int unsigned MaxSize = $clog2(StrbWidth);
  localparam int unsigned BeatsPerLine = beats_per_line(DQ_WIDTH);
  localparam int unsigned BurstsPerLine = bursts_per_line(DQ_WIDTH);
  localparam longint Base = 64'h1_2340_0000;
  localparam int unsigned Window = 32768;
  localparam int unsigned Timeout = 200000;
  localparam int BufferedLines = (BUFFER_LINES < 16) ? BUFFER_LINES : 16;

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  cfg_t cfg;
  logic enable;
  logic rt;

  logic awvalid, awready, awlock;
  logic [ ID_WIDTH-1:0] awid;
  logic [AddrWidth-1:0] awaddr;
  logic [          7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst;
  logic [3:0] awcache, awqos;
  logic wvalid, wready, wlast;
  data_t wdata;
  strb_t wstrb;
  logic bvalid, bready;
  logic [ID_WIDTH-1:0] bid;
  logic [         1:0] bresp;
  logic arvalid, arready, arlock;
  logic [ ID_WIDTH-1:0] arid;
  logic [AddrWidth-1:0] araddr;
  logic [          7:0] arlen;
  logic [2:0] arsize, arprot;
  logic [1:0] arburst;
  logic [3:0] arcache, arqos;
  logic rvalid, rready, rlast;
  logic  [ID_WIDTH-1:0] rid;
  data_t                rdata;
  logic  [         1:0] rresp;

  logic rd_req_valid, rd_req_ready, wr_req_valid, wr_req_ready;
  rd_line_req_t rd_req;
  wr_line_req_t wr_req;
  logic wbuf_rd_en, wbuf_done, rbuf_wr_en;
  logic [SlotWidth-1:0] wbuf_rd_slot, wbuf_done_slot, rbuf_wr_slot;
  logic [BeatIdxWidth-1:0] wbuf_rd_beat, rbuf_wr_beat;
  data_t wbuf_rd_data, rbuf_wr_data;
  strb_t       wbuf_rd_strb;
  logic        stats_clear;
  port_stats_t stats;
  logic        fixed_err;

  pdc_axi_port #(
      .DQ_WIDTH    (DQ_WIDTH),
      .ID_WIDTH    (ID_WIDTH),
      .BUFFER_LINES(BUFFER_LINES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .enable_i        (enable),
      .rt_i            (rt),
      .awvalid_i       (awvalid),
      .awready_o       (awready),
      .awid_i          (awid),
      .awaddr_i        (awaddr),
      .awlen_i         (awlen),
      .awsize_i        (awsize),
      .awburst_i       (awburst),
      .awlock_i        (awlock),
      .awcache_i       (awcache),
      .awprot_i        (awprot),
      .awqos_i         (awqos),
      .wvalid_i        (wvalid),
      .wready_o        (wready),
      .wdata_i         (wdata),
      .wstrb_i         (wstrb),
      .wlast_i         (wlast),
      .bvalid_o        (bvalid),
      .bready_i        (bready),
      .bid_o           (bid),
      .bresp_o         (bresp),
      .arvalid_i       (arvalid),
      .arready_o       (arready),
      .arid_i          (arid),
      .araddr_i        (araddr),
      .arlen_i         (arlen),
      .arsize_i        (arsize),
      .arburst_i       (arburst),
      .arlock_i        (arlock),
      .arcache_i       (arcache),
      .arprot_i        (arprot),
      .arqos_i         (arqos),
      .rvalid_o        (rvalid),
      .rready_i        (rready),
      .rid_o           (rid),
      .rdata_o         (rdata),
      .rresp_o         (rresp),
      .rlast_o         (rlast),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready),
      .wr_req_o        (wr_req),
      .wbuf_rd_en_i    (wbuf_rd_en),
      .wbuf_rd_slot_i  (wbuf_rd_slot),
      .wbuf_rd_beat_i  (wbuf_rd_beat),
      .wbuf_rd_data_o  (wbuf_rd_data),
      .wbuf_rd_strb_o  (wbuf_rd_strb),
      .wbuf_done_i     (wbuf_done),
      .wbuf_done_slot_i(wbuf_done_slot),
      .rbuf_wr_en_i    (rbuf_wr_en),
      .rbuf_wr_slot_i  (rbuf_wr_slot),
      .rbuf_wr_beat_i  (rbuf_wr_beat),
      .rbuf_wr_data_i  (rbuf_wr_data),
      .stats_clear_i   (stats_clear),
      .stats_o         (stats),
      .fixed_err_o     (fixed_err)
  );

  // ===========================================================================
  // Error count and knobs
  // ===========================================================================

  int errors = 0;
  int passed = 0;
  int failed = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // Ready and gap rates in percent
  int aw_rate = 100, w_rate = 100, ar_rate = 100, b_rate = 100, r_rate = 100;
  int rd_req_rate = 100, wr_req_rate = 100, return_rate = 100, fetch_rate = 100;
  bit           bypass_check = 0;
  bit           in_order = 0;
  bit           script_mode = 0;

  // ===========================================================================
  // Reference and DRAM memories
  // ===========================================================================

  // Bytes never written hold a pattern of their address in both memories.
  byte unsigned ref_mem          [longint];
  byte unsigned dram             [longint];

  function automatic byte unsigned pattern(input longint addr);
    return byte'((addr * 37) ^ (addr >> 7) ^ 8'h5a);
  endfunction

  function automatic byte unsigned ref_byte(input longint addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : pattern(addr);
  endfunction

  function automatic byte unsigned dram_byte(input longint addr);
    return dram.exists(addr) ? dram[addr] : pattern(addr);
  endfunction

  // ===========================================================================
  // Bursts
  // ===========================================================================

  class burst_c;
    bit     write;
    int     id;
    longint addr;
    int     len;
    int     size;
    int     kind;
    longint beat_addr       [$];
    data_t  data            [$];
    strb_t  strb            [$];
    int     handshake_cycle;
    int     next_beat;

    function void plan();
      longint bytes = longint'(1) << size;
      longint aligned = addr & ~(bytes - 1);
      longint wrap_bytes = bytes * (len + 1);
      longint lower = addr & ~(wrap_bytes - 1);
      beat_addr.delete();
      for (int beat = 0; beat <= len; beat++) begin
        if (kind == 0) beat_addr.push_back(addr);
        else if (kind == 1) beat_addr.push_back(beat == 0 ? addr : aligned + beat * bytes);
        else beat_addr.push_back(lower + ((addr - lower + beat * bytes) % wrap_bytes));
      end
    endfunction

    // Valid byte lanes of one beat
    function strb_t lanes(input int beat);
      longint bytes = longint'(1) << size;
      longint first = beat_addr[beat];
      longint stop = (first & ~(bytes - 1)) + bytes;
      strb_t  mask = '0;
      for (longint a = first; a < stop; a++) mask[a%BytesPerBeat] = 1'b1;
      return mask;
    endfunction

    // A line visit ends where the next beat lies in another line
    function bit visit_end(input int beat);
      return (beat == len) || ((beat_addr[beat+1] >> 6) != (beat_addr[beat] >> 6));
    endfunction

    // A WRAP returns to its first line, so that line is requested once
    function bit line_returns(input int beat);
      return (beat != len) && ((beat_addr[beat] >> 6) == (beat_addr[len] >> 6));
    endfunction

    function int distinct_lines();
      bit seen[longint];
      if (kind == 0) return 0;
      foreach (beat_addr[beat]) seen[beat_addr[beat]>>6] = 1;
      return seen.num();
    endfunction
  endclass

  burst_c aw_list [$];
  burst_c ar_list [$];
  burst_c b_expect[$];
  burst_c r_expect[int][$];
  int aw_ptr = 0, w_burst = 0, w_beat = 0, ar_ptr = 0, b_done = 0, r_done = 0;
  int fixed_expect = 0, fixed_seen = 0;

  function automatic burst_c make_burst(input bit write, input int id, input int kind,
                                        input int size, input int len, input longint addr);
    burst_c burst = new();
    burst.write = write;
    burst.id    = id % (1 << ID_WIDTH);
    burst.kind  = kind;
    burst.size  = size;
    burst.len   = len;
    burst.addr  = addr;
    burst.plan();
    return burst;
  endfunction

  // Random legal burst inside the test window
  function automatic burst_c random_burst(input bit write, input int id, input bit allow_fixed);
    int kind, size, len;
    longint bytes, addr, page_room;
    int pick = $urandom_range(99);
    kind = (allow_fixed && pick < 5) ? 0 : (pick < 35) ? 2 : 1;
    size = $urandom_range(MaxSize);
    if ($urandom_range(3) == 0) size = MaxSize;
    bytes = longint'(1) << size;
    if (kind == 2) begin
      int lens[4] = '{1, 3, 7, 15};
      len  = lens[$urandom_range(3)];
      addr = Base + ($urandom_range(Window - 1) & ~(bytes - 1));
    end else begin
      len       = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(20);
      addr      = Base + $urandom_range(Window - 1);
      page_room = 4096 - ((addr & 4095) & ~(bytes - 1));
      if (kind == 1 && (len + 1) * bytes > page_room) len = int'(page_room / bytes) - 1;
    end
    return make_burst(write, id, kind, size, len, addr);
  endfunction

  // Write data and the reference update
  function automatic void fill_write(input burst_c burst, input bit partial);
    for (int beat = 0; beat <= burst.len; beat++) begin
      data_t data;
      strb_t mask = burst.lanes(beat);
      strb_t strb = mask;
      for (int lane = 0; lane < StrbWidth; lane++) data[lane*8+:8] = 8'($urandom);
      if (partial) strb = mask & strb_t'({StrbWidth / 8 + 1{$urandom}});
      burst.data.push_back(data);
      burst.strb.push_back(strb);
      if (burst.kind != 0) begin
        longint block = burst.beat_addr[beat] & ~longint'(BytesPerBeat - 1);
        for (int lane = 0; lane < StrbWidth; lane++)
        if (strb[lane]) ref_mem[block+lane] = data[lane*8+:8];
      end
    end
  endfunction

  // Expected read data, the whole memory beat around each transfer
  function automatic void fill_read(input burst_c burst);
    for (int beat = 0; beat <= burst.len; beat++) begin
      data_t  data = '0;
      longint block = burst.beat_addr[beat] & ~longint'(BytesPerBeat - 1);
      if (burst.kind != 0)
        for (int lane = 0; lane < StrbWidth; lane++) data[lane*8+:8] = ref_byte(block + lane);
      burst.data.push_back(data);
    end
  endfunction

  function automatic void queue_write(input burst_c burst, input bit partial);
    fill_write(burst, partial);
    aw_list.push_back(burst);
    b_expect.push_back(burst);
    if (burst.kind == 0) fixed_expect++;
  endfunction

  function automatic void queue_read(input burst_c burst);
    fill_read(burst);
    ar_list.push_back(burst);
    if (burst.kind == 0) fixed_expect++;
  endfunction

  // ===========================================================================
  // AXI master
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else if (!(awvalid && !awready)) begin
      if (awvalid && awready) aw_ptr++;
      if (aw_ptr < aw_list.size() && $urandom_range(99) < aw_rate) begin
        awvalid <= 1'b1;
        awid    <= ID_WIDTH'(aw_list[aw_ptr].id);
        awaddr  <= AddrWidth'(aw_list[aw_ptr].addr);
        awlen   <= 8'(aw_list[aw_ptr].len);
        awsize  <= 3'(aw_list[aw_ptr].size);
        awburst <= 2'(aw_list[aw_ptr].kind);
        awlock  <= 1'($urandom);
        awcache <= 4'($urandom);
        awprot  <= 3'($urandom);
        awqos   <= 4'($urandom);
      end else begin
        awvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else if (!(wvalid && !wready)) begin
      if (wvalid && wready) begin
        w_beat++;
        if (w_beat > aw_list[w_burst].len) begin
          w_burst++;
          w_beat = 0;
        end
      end
      if (w_burst < aw_ptr + ((awvalid && awready) ? 1 : 0) && $urandom_range(99) < w_rate) begin
        wvalid <= 1'b1;
        wdata  <= aw_list[w_burst].data[w_beat];
        wstrb  <= aw_list[w_burst].strb[w_beat];
        wlast  <= (w_beat == aw_list[w_burst].len);
      end else begin
        wvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (!(arvalid && !arready)) begin
      if (arvalid && arready) begin
        automatic burst_c burst = ar_list[ar_ptr];
        burst.handshake_cycle = cycle - 1;
        r_expect[burst.id].push_back(burst);
        ar_ptr++;
      end
      if (ar_ptr < ar_list.size() && $urandom_range(99) < ar_rate) begin
        arvalid <= 1'b1;
        arid    <= ID_WIDTH'(ar_list[ar_ptr].id);
        araddr  <= AddrWidth'(ar_list[ar_ptr].addr);
        arlen   <= 8'(ar_list[ar_ptr].len);
        arsize  <= 3'(ar_list[ar_ptr].size);
        arburst <= 2'(ar_list[ar_ptr].kind);
        arlock  <= 1'($urandom);
        arcache <= 4'($urandom);
        arprot  <= 3'($urandom);
        arqos   <= 4'($urandom);
      end else begin
        arvalid <= 1'b0;
      end
    end
  end

  // B in AW order
  always @(posedge clk) begin
    if (rst_n) begin
      bready <= ($urandom_range(99) < b_rate);
      if (bvalid && bready) begin
        if (b_done >= b_expect.size()) fail("B with no write outstanding");
        else begin
          automatic burst_c burst = b_expect[b_done];
          if (int'(bid) != burst.id) fail($sformatf("BID %0d, expected %0d", bid, burst.id));
          if (bresp != ((burst.kind == 0) ? 2'b10 : 2'b00))
            fail($sformatf("BRESP %0d for burst kind %0d", bresp, burst.kind));
          b_done++;
        end
      end
    end else begin
      bready <= 1'b0;
    end
  end

  // ===========================================================================
  // R checks: data, order per ID, interleaving, statistics, RT limit
  // ===========================================================================

  int     last_rid = -1;
  bit     last_open = 0;
  bit     last_visit_end = 1;
  bit     r_wait = 0;
  int     stat_count = 0;
  longint stat_sum = 0;
  int     stat_max = 0;
  int     lines_out = 0;
  int     lines_out_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      r_wait = 0;
    end else begin
      rready <= ($urandom_range(99) < r_rate);

      // Latency to the first RVALID of the last beat
      if (rvalid && rlast && !r_wait && r_expect.exists(
              int'(rid)
          ) && r_expect[int'(rid)].size() != 0) begin
        automatic int latency = int'(cycle - 1) - r_expect[int'(rid)][0].handshake_cycle;
        stat_count++;
        stat_sum += latency;
        if (latency > stat_max) stat_max = latency;
      end
      r_wait = rvalid && !rready;

      if (rvalid && rready) begin
        automatic int id = int'(rid);
        if (!r_expect.exists(id) || r_expect[id].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read outstanding", id));
        end else begin
          automatic burst_c burst = r_expect[id][0];
          automatic int     beat = burst.next_beat;
          if (rdata !== burst.data[beat])
            fail($sformatf(
                 "RDATA ID %0d addr %h beat %0d: %h, expected %h",
                 id,
                 burst.addr,
                 beat,
                 rdata,
                 burst.data[beat]
                 ));
          if (rresp != ((burst.kind == 0) ? 2'b10 : 2'b00))
            fail($sformatf("RRESP %0d for burst kind %0d", rresp, burst.kind));
          if (rlast != (beat == burst.len))
            fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, beat, burst.len));
          if (last_open && last_rid != id && !last_visit_end)
            fail($sformatf("ID %0d interleaved inside a line of ID %0d", id, last_rid));
          last_rid       = id;
          last_visit_end = burst.visit_end(beat);
          last_open      = (beat != burst.len);
          if (burst.kind != 0 && burst.visit_end(beat) && !burst.line_returns(beat)) lines_out--;
          burst.next_beat++;
          if (beat == burst.len) begin
            void'(r_expect[id].pop_front());
            r_done++;
          end
        end
      end
      if (rd_req_valid && rd_req_ready) lines_out++;
      if (lines_out > lines_out_max) lines_out_max = lines_out;
      if (rt && lines_out > int'(cfg.rt_max_lines))
        fail($sformatf("%0d real-time lines outstanding, limit %0d", lines_out, cfg.rt_max_lines));
    end
  end

  always @(posedge clk) if (rst_n && fixed_err) fixed_seen++;

  // Beat counts for the streaming case
  int r_beats = 0, w_beats = 0, r_first = 0, r_last = 0, w_first = 0, w_last = 0;
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      if (r_beats == 0) r_first = cycle;
      r_last = cycle;
      r_beats++;
    end
    if (rst_n && wvalid && wready) begin
      if (w_beats == 0) w_first = cycle;
      w_last = cycle;
      w_beats++;
    end
  end

  // No ready before enable
  always @(posedge clk) begin
    if (rst_n && !enable && (awready || wready || arready)) fail("ready while not enabled");
  end

  // Bypass: every arriving beat is on R in the next clock, and the first
  // line request follows the AR handshake by one clock.
  bit    ar_seen = 0;
  bit    arrival_seen = 0;
  data_t arrival_data;
  always @(posedge clk) begin
    if (rst_n && bypass_check) begin
      if (arrival_seen && !(rvalid && rdata === arrival_data))
        fail("arriving read beat not on R in the next clock");
      if (ar_seen && !rd_req_valid) fail("no line request in the clock after AR");
      ar_seen = arvalid && arready;
    end
    arrival_seen = rbuf_wr_en;
    arrival_data = rbuf_wr_data;
  end

  // ===========================================================================
  // map_arb and datapath model
  // ===========================================================================

  typedef struct {
    int     slot;
    longint line;
    int     burst;
    int     write_seq;
  } rd_burst_t;

  typedef struct {
    int                       slot;
    longint                   line;
    logic [BurstsPerLine-1:0] partial;
  } wr_line_t;

  rd_burst_t rd_pool             [           $];
  int        script_slots        [           $];
  wr_line_t  wr_queue            [           $];
  int        writes_accepted = 0;
  int        writes_applied = 0;
  int        rd_lines = 0;
  int        wr_lines = 0;

  // Read return state
  bit        ret_active = 0;
  bit        ret_second = 0;
  rd_burst_t ret;

  // Write fetch state, two clocks from enable to sampled data
  bit        fetch_active = 0;
  int        fetch_beat = 0;
  wr_line_t  fetch_line;
  bit        pipe_valid          [           2] = '{0, 0};
  int        pipe_beat           [           2];
  wr_line_t  pipe_line           [           2];
  strb_t     line_strb           [BeatsPerLine];

  function automatic data_t dram_beat(input longint line, input int beat);
    data_t data;
    for (int lane = 0; lane < StrbWidth; lane++)
    data[lane*8+:8] = dram_byte(line * 64 + beat * BytesPerBeat + lane);
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rbuf_wr_en   <= 1'b0;
      wbuf_rd_en   <= 1'b0;
      wbuf_done    <= 1'b0;
      rd_pool.delete();
      wr_queue.delete();
      ret_active   = 0;
      fetch_active = 0;
      pipe_valid   = '{0, 0};
    end else begin
      // Requests
      if (rd_req_valid && rd_req_ready) begin
        rd_lines++;
        if (script_mode) script_slots.push_back(int'(rd_req.slot));
        else
          for (int burst = 0; burst < BurstsPerLine; burst++)
          rd_pool.push_back('{int'(rd_req.slot), longint'(rd_req.line), burst, writes_accepted});
      end
      if (wr_req_valid && wr_req_ready) begin
        wr_lines++;
        writes_accepted++;
        wr_queue.push_back('{int'(wr_req.slot), longint'(wr_req.line),
                           wr_req.partial[BurstsPerLine-1:0]});
      end
      rd_req_ready <= ($urandom_range(99) < rd_req_rate);
      wr_req_ready <= ($urandom_range(99) < wr_req_rate);

      // Fetched write data lands in the DRAM
      if (pipe_valid[1]) begin
        automatic longint block = pipe_line[1].line * 64 + pipe_beat[1] * BytesPerBeat;
        for (int lane = 0; lane < StrbWidth; lane++)
        if (wbuf_rd_strb[lane]) dram[block+lane] = wbuf_rd_data[lane*8+:8];
        line_strb[pipe_beat[1]] = wbuf_rd_strb;
        if (pipe_beat[1] == BeatsPerLine - 1) begin
          for (int burst = 0; burst < BurstsPerLine; burst++) begin
            automatic bit partial = !(&{line_strb[2*burst+1], line_strb[2*burst]});
            if (partial != pipe_line[1].partial[burst])
              fail($sformatf(
                   "partial flag %0d of burst %0d, strobes say %0d",
                   pipe_line[1].partial[burst],
                   burst,
                   partial
                   ));
          end
          writes_applied++;
        end
      end
      pipe_valid[1] = pipe_valid[0];
      pipe_beat[1]  = pipe_beat[0];
      pipe_line[1]  = pipe_line[0];
      pipe_valid[0] = 0;

      // Write fetch, one beat per clock at most
      wbuf_rd_en <= 1'b0;
      wbuf_done  <= 1'b0;
      if (!fetch_active && wr_queue.size() != 0) begin
        fetch_line   = wr_queue.pop_front();
        fetch_active = 1;
        fetch_beat   = 0;
      end
      if (fetch_active && $urandom_range(99) < fetch_rate) begin
        wbuf_rd_en   <= 1'b1;
        wbuf_rd_slot <= SlotWidth'(fetch_line.slot);
        wbuf_rd_beat <= BeatIdxWidth'(fetch_beat);
        pipe_valid[0] = 1;
        pipe_beat[0]  = fetch_beat;
        pipe_line[0]  = fetch_line;
        if (fetch_beat % 2 == 1) begin
          wbuf_done      <= 1'b1;
          wbuf_done_slot <= SlotWidth'(fetch_line.slot);
        end
        fetch_beat++;
        if (fetch_beat == BeatsPerLine) fetch_active = 0;
      end

      // Read return, bursts in any order, beat 0 then beat 1
      if (!script_mode) rbuf_wr_en <= 1'b0;
      if (!script_mode && !ret_active) begin
        automatic int ready_index[$];
        foreach (rd_pool[index])
        if (rd_pool[index].write_seq <= writes_applied) ready_index.push_back(index);
        if (ready_index.size() != 0) begin
          automatic int pick = ready_index[in_order?0 : $urandom_range(ready_index.size()-1)];
          ret = rd_pool[pick];
          rd_pool.delete(pick);
          ret_active = 1;
          ret_second = 0;
        end
      end
      if (!script_mode && ret_active && $urandom_range(99) < return_rate) begin
        automatic int beat = ret.burst * 2 + (ret_second ? 1 : 0);
        rbuf_wr_en   <= 1'b1;
        rbuf_wr_slot <= SlotWidth'(ret.slot);
        rbuf_wr_beat <= BeatIdxWidth'(beat);
        rbuf_wr_data <= dram_beat(ret.line, beat);
        if (ret_second) ret_active = 0;
        ret_second = !ret_second;
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic wait_idle(input string name);
    int start = cycle;
    while ((b_done < b_expect.size() || ar_ptr < ar_list.size() || r_done < ar_ptr ||
            w_burst < aw_list.size()) && cycle - start < Timeout)
      @(posedge clk);
    if (cycle - start >= Timeout) fail($sformatf("%s: timeout", name));
    repeat (20) @(posedge clk);
  endtask

  task automatic finish_case(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic set_rates(input int master, input int slave);
    aw_rate     = master;
    w_rate      = master;
    ar_rate     = master;
    b_rate      = master;
    r_rate      = master;
    rd_req_rate = slave;
    wr_req_rate = slave;
    return_rate = slave;
    fetch_rate  = slave;
  endtask

  // Full-width INCR read of every line that a list of bursts touched
  task automatic read_back(input burst_c bursts[$], input int id);
    longint lines[longint];
    foreach (bursts[index])
      foreach (bursts[index].beat_addr[beat]) lines[bursts[index].beat_addr[beat]>>6] = 1;
    foreach (lines[line]) queue_read(make_burst(0, id, 1, MaxSize, BeatsPerLine - 1, line * 64));
  endtask

  // Reset in the middle of traffic. Both memories restart from the pattern,
  // because writes in flight may or may not have reached the DRAM.
  task automatic reset_bench();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    aw_list.delete();
    ar_list.delete();
    b_expect.delete();
    r_expect.delete();
    aw_ptr       = 0;
    w_burst      = 0;
    w_beat       = 0;
    ar_ptr       = 0;
    b_done       = 0;
    r_done       = 0;
    fixed_expect = 0;
    fixed_seen   = 0;
    ref_mem.delete();
    dram.delete();
    stat_count      = 0;
    stat_sum        = 0;
    stat_max        = 0;
    lines_out       = 0;
    last_open       = 0;
    last_visit_end  = 1;
    writes_accepted = 0;
    writes_applied  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Scripted read returns against an R schedule model
  // ===========================================================================

  // The lines of one ID return in the given order, each arrival 1 + gap
  // clocks after the one before, with R always ready. The model counts in
  // clocks of the R register's input, which R shows one clock later. A beat
  // goes to R in its arrival clock once the beat ahead of it in R order has
  // left. Otherwise it is read from the buffer no earlier than the clock
  // after its arrival, the clock after the beat ahead was handled and the
  // clock that beat went to R, skipping clocks in which an arrival uses the
  // same RAM bank, and it goes to R one clock after the read.
  int idle_last_beats = 0;
  int finish_arrivals = 0;

  task automatic arrival_trial(input int id, input int order[$], input int gaps[$]);
    int     lines = order.size();
    int     total = lines * BeatsPerLine;
    int     arrival                      [] = new[total];
    bit     qualify                      [] = new[total];
    longint line_addr                    [] = new[lines];
    int     at_clock                     [int];
    int     prev_r = -100;
    int     prev_e = -100;
    int     clock = -1;
    int     start = cycle;

    // Reads, one line each
    foreach (line_addr[line]) begin
      line_addr[line] = (Base + 98304) / 64 + line;
      queue_read(make_burst(0, id, 1, MaxSize, BeatsPerLine - 1, line_addr[line] * 64));
    end
    while (script_slots.size() < lines && cycle - start < Timeout) @(posedge clk);
    if (script_slots.size() < lines) fail("scripted reads not requested");

    // Arrival clocks
    foreach (order[position]) begin
      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        automatic int index = order[position] * BeatsPerLine + beat;
        clock += 1 + gaps[position*BeatsPerLine+beat];
        arrival[index]  = clock;
        at_clock[clock] = index;
      end
    end

    // Model schedule in R order
    for (int index = 0; index < total; index++) begin
      automatic int beat = index % BeatsPerLine;
      automatic int r_clock;
      automatic int e_clock;
      if (arrival[index] > prev_r) begin
        r_clock = arrival[index];
        e_clock = arrival[index];
      end else begin
        e_clock = arrival[index] + 1;
        if (prev_e + 1 > e_clock) e_clock = prev_e + 1;
        if (prev_r > e_clock) e_clock = prev_r;
        while (at_clock.exists(e_clock) && (at_clock[e_clock] % 2 == beat % 2)) e_clock++;
        r_clock = e_clock + 1;
      end
      if (beat == 0 && index != 0 && arrival[index] == prev_e && prev_r > prev_e) finish_arrivals++;
      qualify[index] = (r_clock == arrival[index]);
      prev_r         = r_clock;
      prev_e         = e_clock;
    end

    // Play the script and check every beat that meets an idle R
    for (int step = 0; step <= clock + 2; step++) begin
      @(posedge clk);
      if (step > 1 && at_clock.exists(step - 2) && qualify[at_clock[step-2]]) begin
        automatic int index = at_clock[step-2];
        automatic int line = index / BeatsPerLine;
        automatic int beat = index % BeatsPerLine;
        if (beat == BeatsPerLine - 1) idle_last_beats++;
        if (!(rvalid && int'(rid) == id && rdata === dram_beat(line_addr[line], beat)))
          fail($sformatf(
               "line %0d beat %0d met an idle R in clock %0d but was not on R", line, beat, step - 2
               ));
      end
      if (at_clock.exists(step)) begin
        automatic int index = at_clock[step];
        automatic int line = index / BeatsPerLine;
        automatic int beat = index % BeatsPerLine;
        rbuf_wr_en   <= 1'b1;
        rbuf_wr_slot <= SlotWidth'(script_slots[line]);
        rbuf_wr_beat <= BeatIdxWidth'(beat);
        rbuf_wr_data <= dram_beat(line_addr[line], beat);
      end else begin
        rbuf_wr_en <= 1'b0;
      end
    end
    @(posedge clk);
    rbuf_wr_en <= 1'b0;
    script_slots.delete();
    wait_idle("scripted return");
  endtask

  initial begin
    int     start_errors;
    burst_c bursts       [$];

    cfg              = '0;
    cfg.rt_max_lines = 2;
    rt               = 1'b0;
    enable           = 1'b0;
    stats_clear      = 1'b0;
    rst_n            = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // No ready before enable, with requests already waiting
    start_errors = errors;
    queue_write(make_burst(1, 1, 1, MaxSize, BeatsPerLine - 1, Base), 0);
    queue_read(make_burst(0, 2, 1, MaxSize, 0, Base + 4096));
    repeat (30) @(posedge clk);
    if (aw_ptr != 0 || ar_ptr != 0) fail("address accepted start_errors enable");
    enable <= 1'b1;
    wait_idle("enable");
    finish_case("ready held low until enable", start_errors);

    // Bypass timing on single-line reads with every ready high
    start_errors = errors;
    set_rates(100, 100);
    bypass_check = 1;
    in_order     = 1;
    for (int index = 0; index < 8; index++) begin
      queue_read(make_burst(0, index % 4, 1, MaxSize, BeatsPerLine - 1, Base + index * 192));
      wait_idle("bypass");
    end
    bypass_check = 0;
    in_order     = 0;
    finish_case("R bypass and AR to request latency", start_errors);

    // Last beats that meet an idle R, including a line whose first beat
    // arrives in the clock its predecessor finishes from the buffer
    start_errors = errors;
    set_rates(100, 100);
    script_mode = 1;
    for (int lag = 0; lag < BeatsPerLine + 3; lag++) begin
      for (int gap = 0; gap < 5; gap++) begin
        for (int early = 0; early < 2; early++) begin
          automatic int order[$] = early ? '{1, 0, 2} : '{0, 1, 2};
          automatic int gaps [$];
          for (int index = 0; index < 3 * BeatsPerLine; index++)
          gaps.push_back((index == 2 * BeatsPerLine) ? lag : (index > 2 * BeatsPerLine) ? gap : 0);
          arrival_trial((lag + 11 * early) % 16, order, gaps);
        end
      end
    end
    for (int trial = 0; trial < 60; trial++) begin
      automatic int lines = $urandom_range(2, 4);
      automatic int order                        [$];
      automatic int gaps                         [$];
      int           choices                      [7] = '{0, 0, 0, 1, 2, 3, 5};
      for (int line = 0; line < lines; line++) order.push_back(line);
      order.shuffle();
      for (int index = 0; index < lines * BeatsPerLine; index++)
      gaps.push_back(choices[$urandom_range(6)]);
      arrival_trial(trial % 16, order, gaps);
    end
    script_mode = 0;
    $display("idle R: %0d last beats checked, %0d first beats in a finishing clock",
             idle_last_beats, finish_arrivals);
    if (idle_last_beats == 0 || finish_arrivals == 0) fail("idle-R sequences not reached");
    finish_case("last beat on R in the clock after its arrival", start_errors);

    // Full-line writes and read-back
    start_errors = errors;
    bursts.delete();
    for (int index = 0; index < 16; index++) begin
      automatic
      burst_c
      burst = make_burst(
          1, index % 3, 1, MaxSize, 2 * BeatsPerLine - 1, Base + index * 128
      );
      queue_write(burst, 0);
      bursts.push_back(burst);
    end
    wait_idle("full lines");
    read_back(bursts, 5);
    wait_idle("full lines read-back");
    finish_case("full-line INCR write and read", start_errors);

    // Narrow, unaligned, WRAP and FIXED mixes under backpressure
    for (int round = 0; round < 12; round++) begin
      automatic int master = (round % 3 == 0) ? 100 : 40 + $urandom_range(50);
      automatic int slave = (round % 4 == 0) ? 100 : 30 + $urandom_range(60);
      start_errors = errors;
      set_rates(master, slave);
      bursts.delete();
      for (int index = 0; index < 24; index++) begin
        automatic burst_c burst = random_burst(1, $urandom_range(3), 1);
        queue_write(burst, $urandom_range(2) == 0);
        bursts.push_back(burst);
      end
      wait_idle("random writes");
      for (int index = 0; index < 24; index++) queue_read(random_burst(0, $urandom_range(7), 1));
      read_back(bursts, 9);
      wait_idle("random reads");
      finish_case($sformatf("random round %0d (master %0d%%, slave %0d%%)", round, master, slave),
                  start_errors);
    end

    // WRAP of every length and size, reads at every start offset
    start_errors = errors;
    set_rates(70, 60);
    bursts.delete();
    for (int size = 0; size <= MaxSize; size++) begin
      int lens[4] = '{1, 3, 7, 15};
      foreach (lens[index]) begin
        automatic longint span = longint'(lens[index] + 1) << size;
        automatic longint start = Base + 8192 + ((size * 4 + index) * 1024);
        automatic
        burst_c
        burst = make_burst(
            1, size % 4, 2, size, lens[index], start + ((span / 2 + (longint'(1) << size)) % span)
        );
        queue_write(burst, 0);
        bursts.push_back(burst);
      end
    end
    wait_idle("wrap");
    for (int size = 0; size <= MaxSize; size++) begin
      int lens[4] = '{1, 3, 7, 15};
      foreach (lens[index]) begin
        automatic longint span = longint'(lens[index] + 1) << size;
        automatic longint start = Base + 8192 + ((size * 4 + index) * 1024);
        queue_read(make_burst(0, 6, 2, size, lens[index], start + (span - (longint'(1) << size))));
      end
    end
    read_back(bursts, 7);
    wait_idle("wrap read-back");
    finish_case("WRAP lengths and sizes", start_errors);

    // WRAP bursts that return to their first line, from every start inside
    // a memory beat, write and read each distinct line exactly once
    start_errors = errors;
    set_rates(80, 70);
    bursts.delete();
    begin
      automatic int expected_wr = wr_lines;
      automatic int expected_rd = rd_lines;
      for (int size = 0; size <= MaxSize; size++) begin
        int lens[4] = '{1, 3, 7, 15};
        foreach (lens[index]) begin
          automatic longint bytes = longint'(1) << size;
          automatic longint span = longint'(lens[index] + 1) << size;
          automatic longint start = Base + 40960 + ((size * 4 + index) * 1024);
          for (int step = 1; step < 4; step++) begin
            automatic longint offset = (span * step / 4) & ~(bytes - 1);
            automatic burst_c burst;
            if (offset == 0) offset = bytes;
            if (offset >= span) continue;
            burst = make_burst(1, step, 2, size, lens[index], start + 256 * step + offset);
            queue_write(burst, step == 2);
            expected_wr += burst.distinct_lines();
            bursts.push_back(burst);
          end
        end
      end
      wait_idle("returning wrap writes");
      if (wr_lines != expected_wr)
        fail($sformatf("%0d write line requests, expected %0d", wr_lines, expected_wr));
      foreach (bursts[index]) begin
        automatic
        burst_c
        burst = make_burst(
            0, index % 5, 2, bursts[index].size, bursts[index].len, bursts[index].addr
        );
        queue_read(burst);
        expected_rd += burst.distinct_lines();
      end
      wait_idle("returning wrap reads");
      if (rd_lines != expected_rd)
        fail($sformatf("%0d read line requests, expected %0d", rd_lines, expected_rd));
      read_back(bursts, 4);
      wait_idle("returning wrap read-back");
    end
    finish_case("WRAP returning to its first line", start_errors);

    // FIXED bursts: SLVERR, no memory change
    start_errors = errors;
    bursts.delete();
    for (int index = 0; index < 4; index++) begin
      automatic
      burst_c
      burst = make_burst(
          1, index, 0, MaxSize, index * 3, Base + 20480 + index * 64
      );
      queue_write(burst, 0);
      bursts.push_back(burst);
      queue_read(make_burst(0, index, 0, $urandom_range(MaxSize), index * 5, Base + 20480));
    end
    wait_idle("fixed");
    read_back(bursts, 3);
    wait_idle("fixed read-back");
    if (fixed_seen != fixed_expect)
      fail($sformatf("%0d FIXED pulses, expected %0d", fixed_seen, fixed_expect));
    finish_case("FIXED bursts", start_errors);

    // Many IDs with in-order returns per ID and interleaving at line ends
    start_errors = errors;
    set_rates(60, 50);
    for (int index = 0; index < 64; index++) begin
      automatic int lines = $urandom_range(1, 4);
      queue_read(make_burst(
                 0,
                 $urandom_range(
                     3
                 ),
                 1,
                 MaxSize,
                 lines * BeatsPerLine - 1,
                 Base + $urandom_range(
                     3
                 ) * 4096 + $urandom_range(
                     64 - lines) * 64
                 ));
    end
    wait_idle("ID order");
    finish_case("per-ID order across four IDs", start_errors);

    // Streams in and out at one beat per clock
    start_errors = errors;
    set_rates(100, 100);
    for (int index = 0; index < 16; index++)
    queue_write(make_burst(1, 3, 1, MaxSize, 15, Base + 24576 + index * 16 * BytesPerBeat), 0);
    w_beats = 0;
    wait_idle("write stream");
    for (int index = 0; index < 16; index++)
    queue_read(make_burst(0, 3, 1, MaxSize, 15, Base + 24576 + index * 16 * BytesPerBeat));
    r_beats  = 0;
    in_order = 1;
    wait_idle("read stream");
    in_order = 0;
    $display("stream: W %0d beats in %0d clocks, R %0d beats in %0d clocks", w_beats,
             w_last - w_first + 1, r_beats, r_last - r_first + 1);
    if (w_beats * 100 < 95 * (w_last - w_first + 1)) fail("W stream below 95% of clocks");
    if (r_beats * 100 < 95 * (r_last - r_first + 1)) fail("R stream below 95% of clocks");
    finish_case("full-rate W and R streams", start_errors);

    // Buffered lines drain at one beat per clock once R opens
    start_errors = errors;
    r_rate       = 0;
    for (int index = 0; index < BufferedLines; index++)
    queue_read(make_burst(0, 3, 1, MaxSize, BeatsPerLine - 1, Base + 24576 + index * 64));
    repeat (300) @(posedge clk);
    r_beats = 0;
    r_rate  = 100;
    wait_idle("buffered stream");
    $display("buffered: R %0d beats in %0d clocks", r_beats, r_last - r_first + 1);
    if (r_beats != BufferedLines * BeatsPerLine || r_last - r_first + 1 > r_beats)
      fail("buffered R stream not at full rate");
    finish_case("buffered R stream", start_errors);

    // Real-time line limit
    start_errors = errors;
    set_rates(100, 70);
    rt            = 1'b1;
    lines_out_max = 0;
    for (int index = 0; index < 32; index++)
    queue_read(make_burst(0, index % 2, 1, MaxSize, 4 * BeatsPerLine - 1, Base + index * 256));
    wait_idle("rt limit");
    if (lines_out_max > 2) fail($sformatf("%0d real-time lines outstanding", lines_out_max));
    if (lines_out_max < 2) fail("real-time limit never reached");
    rt = 1'b0;
    finish_case("real-time outstanding line limit", start_errors);

    // Reset under traffic, then a read and writes right after it
    start_errors = errors;
    set_rates(80, 60);
    for (int index = 0; index < 24; index++) begin
      queue_write(random_burst(1, $urandom_range(3), 1), 1);
      queue_read(make_burst(
                 0, $urandom_range(7), 1, MaxSize, 2 * BeatsPerLine - 1, Base + 65536 + index * 128
                 ));
    end
    repeat (150) @(posedge clk);
    if (b_done == b_expect.size() && r_done == ar_ptr) fail("nothing in flight at reset");
    reset_bench();
    queue_read(make_burst(0, 1, 1, MaxSize, BeatsPerLine - 1, Base + 64));
    bursts.delete();
    for (int index = 0; index < 8; index++) begin
      automatic burst_c burst = random_burst(1, $urandom_range(3), 0);
      queue_write(burst, 1);
      bursts.push_back(burst);
    end
    wait_idle("after reset");
    read_back(bursts, 2);
    wait_idle("after reset read-back");
    finish_case("reset in traffic and access after reset", start_errors);

    // Statistics against the bench's own count
    start_errors = errors;
    if (int'(stats.rd_count) != stat_count)
      fail($sformatf("read count %0d, expected %0d", stats.rd_count, stat_count));
    if (longint'(stats.lat_sum) != stat_sum)
      fail($sformatf("latency sum %0d, expected %0d", stats.lat_sum, stat_sum));
    if (int'(stats.lat_max) != stat_max)
      fail($sformatf("latency maximum %0d, expected %0d", stats.lat_max, stat_max));
    stats_clear <= 1'b1;
    @(posedge clk);
    stats_clear <= 1'b0;
    @(posedge clk);
    if (stats.rd_count != '0 || stats.lat_sum != '0 || stats.lat_max != '0)
      fail("statistics not cleared");
    finish_case("read statistics", start_errors);

    if (rd_pool.size() != 0 || wr_queue.size() != 0 || fetch_active || ret_active)
      fail("memory side not drained");
    if (errors != 0 && failed == 0) failed++;
    $display("DQ %0d: %0d read lines, %0d write lines, %0d cycles", DQ_WIDTH, rd_lines, wr_lines,
             cycle);
    $display("axi_port: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi_port unit test failed");
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $display("axi_port: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "axi_port unit test hung");
  end

endmodule
