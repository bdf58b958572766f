// =============================================================================
// pdc_tb_pkg.sv : reference model, scoreboard and shared testbench types
// =============================================================================

package pdc_tb_pkg;

  // ===========================================================================
  // Limits and encodings
  // ===========================================================================

  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxDataWidth = 256;
  localparam int unsigned MaxStrbWidth = MaxDataWidth / 8;
  localparam int unsigned MaxIdWidth = 8;
  localparam int unsigned AxiAddrWidth = 34;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned PageBytes = 4096;

  localparam int unsigned BurstFixed = 0;
  localparam int unsigned BurstIncr = 1;
  localparam int unsigned BurstWrap = 2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // Beyond this many candidate writes a burst is checked byte by byte only
  localparam int unsigned MaxSnapshotWrites = 8;

  typedef logic [MaxDataWidth-1:0] beat_data_t;
  typedef logic [MaxStrbWidth-1:0] beat_strb_t;

  // ===========================================================================
  // Register table and init program from the C header
  // ===========================================================================

  import "DPI-C" function int pdc_sw_reg_count();
  import "DPI-C" function string pdc_sw_reg_name(input int index);
  import "DPI-C" function int unsigned pdc_sw_reg_offset(input int index);
  import "DPI-C" function int unsigned pdc_sw_reg_mask(input int index);
  import "DPI-C" function int pdc_sw_reg_access(input int index);
  import "DPI-C" function int unsigned pdc_sw_reg_reset(
    input int index,
    input int queue_depth
  );
  import "DPI-C" function int pdc_sw_reg_find(input string name);
  import "DPI-C" function int unsigned pdc_sw_offset(input string name);
  import "DPI-C" function void pdc_sw_program_init(input int short_waits);
  import "DPI-C" function int pdc_sw_program_set(
    input string       name,
    input int unsigned value
  );
  import "DPI-C" function int pdc_sw_program_length_get();
  import "DPI-C" function int unsigned pdc_sw_program_offset_get(input int step);
  import "DPI-C" function int unsigned pdc_sw_program_value_get(input int step);
  import "DPI-C" function int unsigned pdc_sw_ctrl_start(
    input int refresh,
    input int zqcs
  );
  import "DPI-C" function int unsigned pdc_sw_status_init_done();
  import "DPI-C" function int unsigned pdc_sw_status_sr_active();
  import "DPI-C" function int unsigned pdc_sw_status_mrs_busy();
  import "DPI-C" function int unsigned pdc_sw_ctrl_sr_req();
  import "DPI-C" function int unsigned pdc_sw_err_unexpected_read();
  import "DPI-C" function int unsigned pdc_sw_err_refused_write();
  import "DPI-C" function int unsigned pdc_sw_err_fixed_burst();
  import "DPI-C" function int unsigned pdc_sw_mrs_go();
  import "DPI-C" function int unsigned pdc_sw_mr5_dm();
  import "DPI-C" function int unsigned pdc_sw_mr5_wr_dbi();
  import "DPI-C" function int unsigned pdc_sw_mr5_rd_dbi();
  import "DPI-C" function int unsigned pdc_sw_rt_port_en();

  // Access classes of the C register table
  localparam int AccessRw = 0;
  localparam int AccessStatic = 1;
  localparam int AccessRo = 2;
  localparam int AccessW1c = 3;
  localparam int AccessWo = 4;
  localparam int AccessCtrl = 5;
  localparam int AccessMrsCmd = 6;
  localparam int AccessStats = 7;

  // ===========================================================================
  // Build, clock count and error reporting
  // ===========================================================================

  typedef struct {
    string       name;
    int unsigned dq_width;
    int unsigned device_width;
    int unsigned ranks;
    int unsigned queue_depth;
    int unsigned ports;
    int unsigned id_width;
    int unsigned buffer_lines;
    int unsigned bus_bytes;
    int unsigned burst_bytes;
    int unsigned capacity_bits;
  } build_t;

  build_t build;

  // Controller clocks since time 0, advanced by tb_top on every rising edge
  longint unsigned cycle;

  int unsigned error_count;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("%0d ERROR %s", cycle, message);
    else if (error_count == error_print_limit + 1)
      $display("%0d ERROR further errors not shown", cycle);
  endfunction

  function automatic void tb_info(string message);
    $display("%0d INFO  %s", cycle, message);
  endfunction

  function automatic void set_build(string name, int unsigned dq_width, int unsigned device_width,
                                    int unsigned ranks, int unsigned queue_depth,
                                    int unsigned ports, int unsigned id_width,
                                    int unsigned buffer_lines);
    int unsigned bank_group_bits;

    build.name          = name;
    build.dq_width      = dq_width;
    build.device_width  = device_width;
    build.ranks         = ranks;
    build.queue_depth   = queue_depth;
    build.ports         = ports;
    build.id_width      = id_width;
    build.buffer_lines  = buffer_lines;
    build.bus_bytes     = dq_width / 2;
    build.burst_bytes   = dq_width;

    // Column (10) plus bytes per column, banks, bank groups, rows and rank
    bank_group_bits     = (device_width == 8) ? 2 : 1;
    build.capacity_bits = 10 + $clog2(dq_width / 8) + 2 + bank_group_bits + 16 + $clog2(ranks);
  endfunction

  function automatic longint unsigned capacity_mask();
    return (64'd1 << build.capacity_bits) - 1;
  endfunction

  function automatic int unsigned bursts_per_line();
    return LineBytes / build.burst_bytes;
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam int unsigned MapRowBankColumn = 0;
  localparam int unsigned MapRowColumnBank = 1;
  localparam int unsigned MapXor = 2;

  int unsigned map_mode = MapRowColumnBank;

  typedef struct {
    int unsigned rank;
    int unsigned bank_group;
    int unsigned bank;
    int unsigned row;
    int unsigned column;
    int unsigned lane;
  } dram_location_t;

  function automatic int unsigned take_bits(ref longint unsigned bits, input int unsigned width);
    int unsigned value = int'(bits & ((64'd1 << width) - 1));
    bits >>= width;
    return value;
  endfunction

  // Byte address to DRAM coordinates, as the map modes are specified
  function automatic dram_location_t map_address(longint unsigned addr);
    dram_location_t  location;
    int unsigned     lane_bits = $clog2(build.dq_width / 8);
    int unsigned     burst_bits = $clog2(LineBytes / build.dq_width);
    int unsigned     bank_group_bits = (build.device_width == 8) ? 2 : 1;
    int unsigned     column_high_bits = 7 - burst_bits;
    int unsigned     column_low;
    int unsigned     column_high;
    longint unsigned bits = addr & capacity_mask();

    location.lane = take_bits(bits, lane_bits);
    column_low    = take_bits(bits, 3 + burst_bits);
    if (map_mode == MapRowBankColumn) begin
      column_high         = take_bits(bits, column_high_bits);
      location.bank       = take_bits(bits, 2);
      location.bank_group = take_bits(bits, bank_group_bits);
    end else begin
      location.bank_group = take_bits(bits, bank_group_bits);
      location.bank       = take_bits(bits, 2);
      column_high         = take_bits(bits, column_high_bits);
    end
    location.row    = take_bits(bits, 16);
    location.rank   = (build.ranks > 1) ? take_bits(bits, 1) : 0;
    location.column = (column_high << (3 + burst_bits)) | column_low;

    if (map_mode == MapXor) begin
      location.bank_group ^= location.row & ((1 << bank_group_bits) - 1);
      location.bank ^= (location.row >> bank_group_bits) & 3;
    end
    return location;
  endfunction

  // Value of a byte not written since reset, from the PHY model's pattern
  function automatic byte unsigned unwritten_value(longint unsigned addr);
    dram_location_t l = map_address(addr);
    return pdc_dram_cfg_pkg::unwritten_byte(l.rank, l.bank_group, l.bank, l.row, l.column, l.lane);
  endfunction

  // ===========================================================================
  // AXI burst arithmetic
  // ===========================================================================

  function automatic longint unsigned beat_address(longint unsigned addr, int unsigned size,
                                                   int unsigned len, int unsigned burst,
                                                   int unsigned beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned container;
    longint unsigned lower;
    longint unsigned address;

    bytes   = 64'd1 << size;
    aligned = (addr >> size) << size;
    if (burst == BurstFixed || beat == 0) return addr;
    address = aligned + longint'(beat) * bytes;
    if (burst == BurstWrap) begin
      container = bytes * longint'(len + 1);
      lower     = (addr / container) * container;
      if (address >= lower + container) address -= container;
    end
    return address;
  endfunction

  // Byte lanes of one beat on a bus of bus_bytes
  function automatic void beat_lanes(longint unsigned beat_addr, int unsigned size,
                                     output int unsigned low, output int unsigned high);
    longint unsigned aligned;

    aligned = (beat_addr >> size) << size;
    low     = int'(beat_addr % build.bus_bytes);
    high    = int'(aligned % build.bus_bytes) + (1 << size) - 1;
  endfunction

  function automatic longint unsigned lane_address(longint unsigned beat_addr, int unsigned lane);
    return (beat_addr / build.bus_bytes) * build.bus_bytes + lane;
  endfunction

  function automatic string burst_name(int unsigned burst);
    case (burst)
      BurstFixed: return "FIXED";
      BurstIncr:  return "INCR";
      BurstWrap:  return "WRAP";
      default:    return "RESERVED";
    endcase
  endfunction

  // ===========================================================================
  // Transaction
  // ===========================================================================

  class pdc_tb_txn;
    bit              write;
    int unsigned     port;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    bit              lock;
    beat_data_t      data                           [$];
    beat_strb_t      strb                           [$];

    // Filled in by the scoreboard
    int unsigned     serial;
    int unsigned     port_sequence;
    longint unsigned addr_cycle;
    longint unsigned last_data_cycle;
    longint unsigned response_cycle;
    bit              response_done;
    int unsigned     beats_seen;

    // Driver handshake flags
    bit              addr_accepted;

    // Read data of the open line, per byte address
    byte unsigned    seen_value[longint unsigned];
    longint unsigned burst_cutoff[longint unsigned];

    function int unsigned beats();
      return len + 1;
    endfunction

    function longint unsigned beat_addr(int unsigned beat);
      return beat_address(addr, size, len, burst, beat);
    endfunction

    function string describe();
      return $sformatf(
          "%s port %0d id %0d addr 0x%09h len %0d size %0d %s%s",
          write ? "write" : "read",
          port,
          id,
          addr,
          len,
          size,
          burst_name(
              burst
          ),
          lock ? " excl" : ""
      );
    endfunction
  endclass

  // ===========================================================================
  // Reference memory with AXI ordering
  // ===========================================================================

  // One value that a byte may hold. start is the first clock in which the
  // write could have reached the memory (AW and the data beat both accepted).
  typedef struct {
    byte unsigned    value;
    int unsigned     write;
    longint unsigned start;
  } byte_record_t;

  class pdc_tb_model;
    byte_record_t mem[longint unsigned][$];
    pdc_tb_txn    writes[int unsigned];

    function void clear();
      mem.delete();
      writes.delete();
    endfunction

    function void add_write(pdc_tb_txn txn);
      writes[txn.serial] = txn;
    endfunction

    // first is ordered before second: one port in AW order, or the second
    // AW was issued after the first B was received
    function bit ordered(int unsigned first, int unsigned second);
      pdc_tb_txn a = writes[first];
      pdc_tb_txn b = writes[second];

      if (first == second) return 0;
      if (a.port == b.port && a.port_sequence < b.port_sequence) return 1;
      return a.response_done && a.response_cycle < b.addr_cycle;
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value, int unsigned write,
                             longint unsigned start, longint unsigned horizon);
      byte_record_t    record;
      longint unsigned key = addr & capacity_mask();

      record.value = value;
      record.write = write;
      record.start = start;
      mem[key].push_back(record);
      prune(key, horizon);
    endfunction

    // Drop values that no read accepted after horizon - 1 can still return
    function void prune(longint unsigned key, longint unsigned horizon);
      byte_record_t kept[$];

      foreach (mem[key][i]) begin
        bit dominated = 0;
        foreach (mem[key][j]) begin
          pdc_tb_txn newer = writes[mem[key][j].write];
          if (newer.response_done && newer.response_cycle < horizon && ordered(
                  mem[key][i].write, mem[key][j].write
              ))
            dominated = 1;
        end
        if (!dominated) kept.push_back(mem[key][i]);
      end
      mem[key] = kept;
    endfunction

    // Values that may be read from one burst, as a per-byte list for the report
    function string acceptable(longint unsigned addr, longint unsigned cutoff,
                               longint unsigned read_cycle);
      string           text = "";
      longint unsigned key = addr & capacity_mask();

      if (!mem.exists(key)) return $sformatf("%02h (unwritten)", unwritten_value(key));
      foreach (mem[key][i]) begin
        pdc_tb_txn w = writes[mem[key][i].write];
        string     state;

        if (mem[key][i].start >= cutoff) state = " too late";
        else if (w.response_done && w.response_cycle < read_cycle) state = " ordered";
        else state = " in flight";
        text = {
          text,
          $sformatf("%02h(w%0d@%0d%s) ", mem[key][i].value, w.serial, mem[key][i].start, state)
        };
      end
      return text == "" ? $sformatf(
          "%02h (unwritten)", unwritten_value(key)
      ) : $sformatf(
          "%s or %02h if none ordered", text, unwritten_value(key)
      );
    endfunction

    // Checks that the bytes of one burst match one memory state: every write
    // ordered before the read, plus a downward-closed set of writes in flight.
    function bit check_burst(longint unsigned addrs[$], byte unsigned values[$],
                             longint unsigned cutoff, longint unsigned read_cycle,
                             output longint unsigned bad_addr, input bit explain = 0);
      bit          in_flight [int unsigned];
      int unsigned candidates[$];
      int unsigned combos;

      bad_addr = 0;

      // Writes in flight with the read
      foreach (addrs[i]) begin
        longint unsigned key = addrs[i] & capacity_mask();
        if (!mem.exists(key)) continue;
        foreach (mem[key][j]) begin
          pdc_tb_txn w = writes[mem[key][j].write];
          if (mem[key][j].start >= cutoff) continue;
          if (!(w.response_done && w.response_cycle < read_cycle)) in_flight[w.serial] = 1;
        end
      end
      foreach (in_flight[serial]) candidates.push_back(serial);

      if (candidates.size() > MaxSnapshotWrites)
        return check_bytes(addrs, values, cutoff, read_cycle, bad_addr);

      // Explaining a failure looks at the state with every write applied
      combos = 1 << candidates.size();
      for (int unsigned set = explain ? combos - 1 : 0; set < combos; set++) begin
        bit              applied       [int unsigned];
        bit              beats         [longint unsigned];
        bit              closed = 1;
        bit              fits = 1;
        longint unsigned first_bad = 0;

        foreach (candidates[i]) if (set[i]) applied[candidates[i]] = 1;

        // An applied write implies every write ordered before it
        foreach (candidates[i]) begin
          foreach (candidates[j]) begin
            if (set[j] && !set[i] && ordered(candidates[i], candidates[j])) closed = 0;
          end
        end
        if (!closed && !explain) continue;
        if (!closed) tb_info("  the set of all writes in flight is not closed under order");

        // Two unordered writes must win the same way on every byte of the burst
        foreach (addrs[i]) begin
          int          winner;
          int unsigned rivals [$];

          if (!fits) break;
          if (!byte_fits(addrs[i], values[i], cutoff, read_cycle, applied, winner, rivals)) begin
            fits      = 0;
            first_bad = addrs[i];
            if (explain) tb_info($sformatf("  0x%09h matches no newest write", addrs[i]));
          end else if (winner >= 0) begin
            foreach (rivals[r]) begin
              if (beats.exists({32'(rivals[r]), 32'(winner)})) begin
                fits      = 0;
                first_bad = addrs[i];
                if (explain)
                  tb_info($sformatf(
                          "  0x%09h: w%0d wins over w%0d, the reverse of an earlier byte",
                          addrs[i],
                          winner,
                          rivals[r]
                          ));
              end
              beats[{32'(winner), 32'(rivals[r])}] = 1;
            end
          end
        end
        if (fits) return 1;
        if (set == 0) bad_addr = first_bad;
      end
      return 0;
    endfunction

    // winner is the one newest write that explains the byte when several
    // unordered ones cover it, with the others in rivals, and -1 otherwise
    function bit byte_fits(longint unsigned addr, byte unsigned value, longint unsigned cutoff,
                           longint unsigned read_cycle, bit applied[int unsigned],
                           output int winner, output int unsigned rivals[$]);
      longint unsigned key = addr & capacity_mask();
      int unsigned     covering                     [$];
      int unsigned     newest                       [$];
      int unsigned     matching                     [$];

      winner = -1;
      rivals.delete();
      if (!mem.exists(key)) return value == unwritten_value(key);
      foreach (mem[key][i]) begin
        pdc_tb_txn w = writes[mem[key][i].write];
        if (mem[key][i].start >= cutoff) continue;
        if ((w.response_done && w.response_cycle < read_cycle) || applied.exists(w.serial))
          covering.push_back(i);
      end
      if (covering.size() == 0) return value == unwritten_value(key);

      // Any newest applied value is acceptable
      foreach (covering[i]) begin
        bit is_newest = 1;
        foreach (covering[j]) begin
          if (ordered(mem[key][covering[i]].write, mem[key][covering[j]].write)) is_newest = 0;
        end
        if (is_newest) begin
          newest.push_back(mem[key][covering[i]].write);
          if (mem[key][covering[i]].value == value) matching.push_back(mem[key][covering[i]].write);
        end
      end
      if (matching.size() == 0) return 0;
      if (matching.size() == 1 && newest.size() > 1) begin
        winner = matching[0];
        foreach (newest[i]) if (newest[i] != matching[0]) rivals.push_back(newest[i]);
      end
      return 1;
    endfunction

    // Fallback for many writes in flight: every byte on its own
    function bit check_bytes(longint unsigned addrs[$], byte unsigned values[$],
                             longint unsigned cutoff, longint unsigned read_cycle,
                             output longint unsigned bad_addr);
      bad_addr = 0;
      foreach (addrs[i]) begin
        longint unsigned key = addrs[i] & capacity_mask();
        bit              ordered_seen = 0;
        bit              found = 0;

        if (mem.exists(key)) begin
          foreach (mem[key][j]) begin
            pdc_tb_txn w = writes[mem[key][j].write];
            if (mem[key][j].start >= cutoff) continue;
            if (w.response_done && w.response_cycle < read_cycle) ordered_seen = 1;
            if (mem[key][j].value == values[i]) found = 1;
          end
        end
        if (!ordered_seen && values[i] == unwritten_value(key)) found = 1;
        if (!found) begin
          bad_addr = addrs[i];
          return 0;
        end
      end
      return 1;
    endfunction

  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    beat_data_t      data;
    beat_strb_t      strb;
    bit              last;
    longint unsigned cycle;
  } w_beat_t;

  typedef struct {
    int unsigned     count;
    longint unsigned latency_sum;
    int unsigned     latency_max;
  } read_stats_t;

  class pdc_tb_scoreboard;
    pdc_tb_model     model;

    // Per port state
    pdc_tb_txn       writes_open      [MaxPorts]              [$];
    pdc_tb_txn       w_pending        [MaxPorts]              [$];
    w_beat_t         w_early          [MaxPorts]              [$];
    pdc_tb_txn       reads_open       [MaxPorts][int unsigned]    [$];
    pdc_tb_txn       line_owner       [MaxPorts];
    int unsigned     aw_count         [MaxPorts];
    int unsigned     b_count          [MaxPorts];
    int unsigned     ar_count         [MaxPorts];
    int unsigned     read_done_count  [MaxPorts];
    int unsigned     reads_outstanding[MaxPorts];
    read_stats_t     stats            [MaxPorts];

    // Activity and coverage counts
    longint unsigned last_progress;
    int unsigned     serial_next;
    int unsigned     reorder_count;
    int unsigned     checked_bursts;
    int unsigned     checked_bytes;
    int unsigned     unchecked_bytes;
    int unsigned     fixed_count;

    function new();
      model = new();
      clear();
    endfunction

    // A reset drops every transaction and the memory contents
    function void clear();
      model.clear();
      for (int p = 0; p < MaxPorts; p++) begin
        writes_open[p].delete();
        w_pending[p].delete();
        w_early[p].delete();
        reads_open[p].delete();
        line_owner[p]        = null;
        reads_outstanding[p] = 0;
      end
      last_progress = cycle;
    endfunction

    function void clear_stats(int unsigned port);
      stats[port] = '{default: 0};
    endfunction

    function int unsigned outstanding();
      int unsigned total = 0;
      for (int p = 0; p < MaxPorts; p++) begin
        total += writes_open[p].size() + w_early[p].size() + reads_outstanding[p];
      end
      return total;
    endfunction

    // Oldest AR still open on any port
    function longint unsigned read_horizon();
      longint unsigned horizon = cycle;
      for (int p = 0; p < MaxPorts; p++) begin
        foreach (reads_open[p][id]) begin
          foreach (reads_open[p][id][i]) begin
            if (reads_open[p][id][i].addr_cycle < horizon)
              horizon = reads_open[p][id][i].addr_cycle;
          end
        end
      end
      return horizon;
    endfunction

    // -------------------------------------------------------------------------
    // Write channels
    // -------------------------------------------------------------------------

    // A transaction opened by an AW or AR handshake
    function pdc_tb_txn open_request(bit write, int unsigned port, int unsigned id,
                                     longint unsigned addr, int unsigned len, int unsigned size,
                                     int unsigned burst, bit lock);
      pdc_tb_txn txn = new();

      txn.write      = write;
      txn.port       = port;
      txn.id         = id;
      txn.addr       = addr;
      txn.len        = len;
      txn.size       = size;
      txn.burst      = burst;
      txn.lock       = lock;
      txn.serial     = serial_next++;
      txn.addr_cycle = cycle;
      last_progress  = cycle;
      if (write) txn.port_sequence = aw_count[port]++;
      else txn.port_sequence = ar_count[port]++;

      check_request(txn);
      return txn;
    endfunction

    function void on_aw(int unsigned port, int unsigned id, longint unsigned addr, int unsigned len,
                        int unsigned size, int unsigned burst, bit lock);
      pdc_tb_txn txn = open_request(1, port, id, addr, len, size, burst, lock);

      model.add_write(txn);
      writes_open[port].push_back(txn);
      w_pending[port].push_back(txn);

      while (w_early[port].size() > 0 && w_pending[port].size() > 0) begin
        w_beat_t beat = w_early[port].pop_front();
        apply_w(port, beat);
      end
    endfunction

    function void on_w(int unsigned port, beat_data_t data, beat_strb_t strb, bit last);
      w_beat_t beat;

      beat.data     = data;
      beat.strb     = strb;
      beat.last     = last;
      beat.cycle    = cycle;
      last_progress = cycle;
      if (w_pending[port].size() == 0) w_early[port].push_back(beat);
      else apply_w(port, beat);
    endfunction

    function void apply_w(int unsigned port, w_beat_t beat);
      pdc_tb_txn       txn = w_pending[port][0];
      int unsigned     index = txn.beats_seen;
      longint unsigned beat_addr = txn.beat_addr(index);
      longint unsigned start;
      int unsigned     low;
      int unsigned     high;

      if (beat.last != (index == txn.len))
        tb_error($sformatf("WLAST %0d on beat %0d of %s", beat.last, index, txn.describe()));

      txn.data.push_back(beat.data);
      txn.strb.push_back(beat.strb);
      beat_lanes(beat_addr, txn.size, low, high);
      for (int unsigned lane = 0; lane < build.bus_bytes; lane++) begin
        if (beat.strb[lane] && (lane < low || lane > high))
          tb_error($sformatf("testbench set WSTRB lane %0d outside %0d..%0d", lane, low, high));
      end

      // Data reaches memory no earlier than both AW and its beat
      if (txn.burst != BurstFixed) begin
        start = (beat.cycle > txn.addr_cycle) ? beat.cycle : txn.addr_cycle;
        for (int unsigned lane = low; lane <= high; lane++) begin
          if (beat.strb[lane])
            model.write_byte(lane_address(beat_addr, lane), beat.data[lane*8+:8], txn.serial, start,
                             read_horizon());
        end
      end

      txn.beats_seen++;
      if (beat.last || txn.beats_seen == txn.beats()) begin
        txn.last_data_cycle = beat.cycle;
        void'(w_pending[port].pop_front());
      end
    endfunction

    function void on_b(int unsigned port, int unsigned id, logic [1:0] resp);
      pdc_tb_txn       txn;
      logic      [1:0] expected;

      last_progress = cycle;
      if (writes_open[port].size() == 0) begin
        tb_error($sformatf("port %0d B id %0d with no write outstanding", port, id));
        return;
      end
      txn = writes_open[port].pop_front();
      b_count[port]++;

      if (txn.id != id)
        tb_error($sformatf(
                 "port %0d B id %0d, expected id %0d of the oldest write (%s)",
                 port,
                 id,
                 txn.id,
                 txn.describe()
                 ));
      if (txn.beats_seen != txn.beats() || txn.last_data_cycle >= cycle)
        tb_error($sformatf("B before the last W beat of %s", txn.describe()));
      expected = (txn.burst == BurstFixed) ? RespSlvErr : RespOkay;
      if (resp !== expected)
        tb_error($sformatf("BRESP %0d, expected %0d for %s", resp, expected, txn.describe()));
      if (txn.burst == BurstFixed) fixed_count++;

      txn.response_cycle = cycle;
      txn.response_done  = 1;
    endfunction

    // -------------------------------------------------------------------------
    // Read channels
    // -------------------------------------------------------------------------

    function void on_ar(int unsigned port, int unsigned id, longint unsigned addr, int unsigned len,
                        int unsigned size, int unsigned burst, bit lock);
      pdc_tb_txn txn = open_request(0, port, id, addr, len, size, burst, lock);

      reads_open[port][id].push_back(txn);
      reads_outstanding[port]++;
    endfunction

    function void on_r(int unsigned port, int unsigned id, beat_data_t data, logic [1:0] resp,
                       bit last, longint unsigned valid_cycle);
      pdc_tb_txn             txn;
      int unsigned           index;
      longint unsigned       beat_addr;
      int unsigned           low;
      int unsigned           high;
      logic            [1:0] expected;
      bit                    line_ends;

      last_progress = cycle;
      if (!reads_open[port].exists(id) || reads_open[port][id].size() == 0) begin
        tb_error($sformatf("port %0d R id %0d with no read outstanding", port, id));
        return;
      end
      txn   = reads_open[port][id][0];
      index = txn.beats_seen;

      // Order and framing
      if (index == 0) note_reorder(port, txn);
      if (line_owner[port] != null && line_owner[port] != txn)
        tb_error($sformatf(
                 "port %0d R interleaves %s inside a line of %s",
                 port,
                 txn.describe(),
                 line_owner[port].describe()
                 ));
      if (last != (index == txn.len))
        tb_error($sformatf("RLAST %0d on beat %0d of %s", last, index, txn.describe()));
      expected = (txn.burst == BurstFixed) ? RespSlvErr : RespOkay;
      if (resp !== expected)
        tb_error($sformatf(
                 "RRESP %0d on beat %0d, expected %0d for %s", resp, index, expected, txn.describe()
                 ));

      // Data
      beat_addr = txn.beat_addr(index);
      if (txn.burst == BurstFixed) begin
        for (int unsigned lane = 0; lane < build.bus_bytes; lane++) begin
          if (data[lane*8+:8] !== 8'h00)
            tb_error($sformatf(
                     "FIXED read beat %0d lane %0d is 0x%02h, expected zero data (%s)",
                     index,
                     lane,
                     data[lane*8+:8],
                     txn.describe()
                     ));
        end
        line_ends = 1;
      end else begin
        beat_lanes(beat_addr, txn.size, low, high);
        for (int unsigned lane = low; lane <= high; lane++) begin
          longint unsigned byte_addr = lane_address(beat_addr, lane);
          longint unsigned burst_key = (byte_addr & capacity_mask()) / build.burst_bytes;
          if (!txn.burst_cutoff.exists(burst_key)) txn.burst_cutoff[burst_key] = cycle;
          txn.seen_value[byte_addr] = data[lane*8+:8];
          if ($isunknown(data[lane*8+:8]))
            tb_error($sformatf("R beat %0d lane %0d unknown (%s)", index, lane, txn.describe()));
        end
        line_ends = (index == txn.len) ||
            ((txn.beat_addr(index + 1) / LineBytes) != (beat_addr / LineBytes));
      end

      if (line_ends) begin
        if (txn.burst != BurstFixed) check_line(txn);
        line_owner[port] = null;
      end else begin
        line_owner[port] = txn;
      end

      txn.beats_seen++;
      if (index == txn.len || txn.beats_seen > txn.len) begin
        void'(reads_open[port][id].pop_front());
        reads_outstanding[port]--;
        read_done_count[port]++;
        record_latency(port, valid_cycle - txn.addr_cycle);
      end
    endfunction

    // Checks every burst of one line as seen by a read
    function void check_line(pdc_tb_txn txn);
      longint unsigned groups[longint unsigned][$];

      foreach (txn.seen_value[addr]) begin
        groups[(addr&capacity_mask())/build.burst_bytes].push_back(addr);
      end
      foreach (groups[key]) begin
        longint unsigned addrs    [$];
        byte unsigned    values   [$];
        longint unsigned bad_addr;

        foreach (groups[key][i]) begin
          addrs.push_back(groups[key][i]);
          values.push_back(txn.seen_value[groups[key][i]]);
          if (model.mem.exists(groups[key][i] & capacity_mask())) checked_bytes++;
          else unchecked_bytes++;
        end
        checked_bursts++;
        if (!model.check_burst(
                addrs, values, txn.burst_cutoff[key], txn.addr_cycle, bad_addr
            )) begin
          string detail = "";
          bit    listed      [int unsigned];

          foreach (addrs[i]) begin
            detail = {
              detail,
              $sformatf(
                  "\n    0x%09h read %02h, may be %s",
                  addrs[i],
                  values[i],
                  model.acceptable(
                      addrs[i], txn.burst_cutoff[key], txn.addr_cycle
                  )
              )
            };
          end
          foreach (addrs[i]) begin
            longint unsigned byte_key = addrs[i] & capacity_mask();
            if (!model.mem.exists(byte_key)) continue;
            foreach (model.mem[byte_key][j]) begin
              pdc_tb_txn w = model.writes[model.mem[byte_key][j].write];
              if (listed.exists(w.serial)) continue;
              listed[w.serial] = 1;
              detail = {
                detail,
                $sformatf(
                    "\n    w%0d: %s, AW at %0d, B %s",
                    w.serial,
                    w.describe(),
                    w.addr_cycle,
                    w.response_done ? $sformatf(
                        "at %0d", w.response_cycle
                    ) : "not yet"
                )
              };
            end
          end
          void'(model.check_burst(
              addrs, values, txn.burst_cutoff[key], txn.addr_cycle, bad_addr, 1
          ));
          tb_error($sformatf(
                   "read data mismatch in the burst at 0x%09h (%s, AR at %0d, first beat at %0d)%s",
                   addrs[0],
                   txn.describe(),
                   txn.addr_cycle,
                   txn.burst_cutoff[key],
                   detail
                   ));
        end
      end
      txn.seen_value.delete();
      txn.burst_cutoff.delete();
    endfunction

    // Counts reads that start returning ahead of an older read of another ID
    function void note_reorder(int unsigned port, pdc_tb_txn txn);
      foreach (reads_open[port][id]) begin
        if (id != txn.id && reads_open[port][id].size() > 0 &&
            reads_open[port][id][0].addr_cycle < txn.addr_cycle &&
            reads_open[port][id][0].beats_seen == 0)
          reorder_count++;
      end
    endfunction

    function void record_latency(int unsigned port, longint unsigned latency);
      if (stats[port].count != 32'hFFFF_FFFF) stats[port].count++;
      stats[port].latency_sum += latency;
      if (latency > stats[port].latency_max)
        stats[port].latency_max = (latency > 16'hFFFF) ? 16'hFFFF : int'(latency);
    endfunction

    // -------------------------------------------------------------------------
    // Request legality, guarding the generator
    // -------------------------------------------------------------------------

    function void check_request(pdc_tb_txn txn);
      longint unsigned bytes = 64'd1 << txn.size;
      longint unsigned aligned = (txn.addr >> txn.size) << txn.size;

      if (bytes > build.bus_bytes) tb_error($sformatf("size above the bus: %s", txn.describe()));
      if (txn.burst == BurstWrap) begin
        if (!(txn.len inside {1, 3, 7, 15}) || aligned != txn.addr)
          tb_error($sformatf("illegal WRAP: %s", txn.describe()));
      end
      if (txn.burst == BurstIncr &&
          (aligned / PageBytes) != ((aligned + bytes * txn.beats() - 1) / PageBytes))
        tb_error($sformatf("INCR crosses 4 KB: %s", txn.describe()));
      if (txn.burst == BurstFixed && txn.len > 15)
        tb_error($sformatf("FIXED longer than 16: %s", txn.describe()));
    endfunction
  endclass

  // ===========================================================================
  // DFI command log, filled by tb_top
  // ===========================================================================

  typedef enum int {
    DfiAct,
    DfiMrs,
    DfiRef,
    DfiSre,
    DfiSrx,
    DfiPre,
    DfiPrea,
    DfiWr,
    DfiRd,
    DfiZqcl,
    DfiZqcs,
    DfiIllegal
  } dfi_cmd_e;

  typedef struct {
    longint unsigned cycle;
    int unsigned     phase;
    int unsigned     rank;
    dfi_cmd_e        cmd;
    int unsigned     bank_group;
    int unsigned     bank;
    int unsigned     address;
  } dfi_record_t;

  dfi_record_t dfi_log[$];
  bit dfi_log_enable;
  int unsigned dfi_counts[dfi_cmd_e];

  // Phases the CAS commands must take, known once the latencies are programmed
  int dfi_read_phase = -1;
  int dfi_write_phase = -1;

endpackage
