// =============================================================================
// tb_pdc_datapath.sv : datapath unit bench
// =============================================================================

module tb_pdc_datapath;
  import pdc_pkg::*;

  parameter int unsigned DQ_WIDTH = 64;
  parameter int unsigned PORTS = 4;
  parameter int unsigned MERGE_SLOTS = 4;

  localparam int unsigned DataWidth = 4 * DQ_WIDTH;
  localparam int unsigned MaskWidth = DataWidth / 8;
  localparam int unsigned Slots = 32;
  localparam int unsigned BeatIndices = 8;

  typedef logic [DataWidth-1:0] beat_t;
  typedef logic [MaskWidth-1:0] mask_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                      clk_i = 1'b0;
  logic                      rst_ni;
  cfg_t                      cfg;
  logic                      wr_fetch;
  tag_t                      wr_fetch_tag;
  logic                      wr_fetch_beat;
  beat_t                     wr_data;
  mask_t                     wr_mask;
  logic                      rd_valid;
  tag_t                      rd_tag;
  logic                      rd_beat;
  beat_t                     rd_data;
  mask_t                     rd_dbi;
  logic  [        PORTS-1:0] wbuf_rd_en;
  logic  [    SlotWidth-1:0] wbuf_rd_slot;
  logic  [ BeatIdxWidth-1:0] wbuf_rd_beat;
  beat_t [        PORTS-1:0] wbuf_rd_data;
  mask_t [        PORTS-1:0] wbuf_rd_strb;
  logic  [        PORTS-1:0] wbuf_done;
  logic  [    SlotWidth-1:0] wbuf_done_slot;
  logic  [        PORTS-1:0] rbuf_wr_en;
  logic  [    SlotWidth-1:0] rbuf_wr_slot;
  logic  [ BeatIdxWidth-1:0] rbuf_wr_beat;
  beat_t                     rbuf_wr_data;
  logic                      merge_filled;
  logic  [MergeIdxWidth-1:0] merge_filled_slot;
  logic                      merge_free;
  logic  [MergeIdxWidth-1:0] merge_free_slot;

  always #5 clk_i = ~clk_i;

  pdc_datapath #(
      .DQ_WIDTH   (DQ_WIDTH),
      .PORTS      (PORTS),
      .MERGE_SLOTS(MERGE_SLOTS)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .wr_fetch_i         (wr_fetch),
      .wr_fetch_tag_i     (wr_fetch_tag),
      .wr_fetch_beat_i    (wr_fetch_beat),
      .wr_data_o          (wr_data),
      .wr_mask_o          (wr_mask),
      .rd_valid_i         (rd_valid),
      .rd_tag_i           (rd_tag),
      .rd_beat_i          (rd_beat),
      .rd_data_i          (rd_data),
      .rd_dbi_i           (rd_dbi),
      .wbuf_rd_en_o       (wbuf_rd_en),
      .wbuf_rd_slot_o     (wbuf_rd_slot),
      .wbuf_rd_beat_o     (wbuf_rd_beat),
      .wbuf_rd_data_i     (wbuf_rd_data),
      .wbuf_rd_strb_i     (wbuf_rd_strb),
      .wbuf_done_o        (wbuf_done),
      .wbuf_done_slot_o   (wbuf_done_slot),
      .rbuf_wr_en_o       (rbuf_wr_en),
      .rbuf_wr_slot_o     (rbuf_wr_slot),
      .rbuf_wr_beat_o     (rbuf_wr_beat),
      .rbuf_wr_data_o     (rbuf_wr_data),
      .merge_filled_o     (merge_filled),
      .merge_filled_slot_o(merge_filled_slot),
      .merge_free_o       (merge_free),
      .merge_free_slot_o  (merge_free_slot)
  );

  // ===========================================================================
  // Port write buffer model
  // ===========================================================================

  beat_t wbuf_mem [PORTS][Slots][BeatIndices];
  mask_t wbuf_strb[PORTS][Slots][BeatIndices];

  // A read returns its word in the next clock. Other clocks carry noise, so a
  // fetch sampled at the wrong time shows up as a data mismatch.
  always @(posedge clk_i) begin
    for (int port = 0; port < PORTS; port++) begin
      if (wbuf_rd_en[port]) begin
        wbuf_rd_data[port] <= wbuf_mem[port][wbuf_rd_slot][wbuf_rd_beat];
        wbuf_rd_strb[port] <= wbuf_strb[port][wbuf_rd_slot][wbuf_rd_beat];
      end else begin
        wbuf_rd_data[port] <= random_beat();
        wbuf_rd_strb[port] <= random_mask();
      end
    end
  end

  // ===========================================================================
  // Reference functions
  // ===========================================================================

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < DataWidth / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic mask_t random_mask();
    mask_t value;
    for (int lane = 0; lane < MaskWidth; lane++) value[lane] = 1'($urandom);
    return value;
  endfunction

  // Byte values biased towards few ones so that DBI fires often
  function automatic beat_t dbi_heavy_beat();
    beat_t value = random_beat();
    for (int lane = 0; lane < MaskWidth; lane++) begin
      if ($urandom_range(2) == 0) value[lane*8+:8] &= 8'($urandom);
    end
    return value;
  endfunction

  function automatic bit byte_needs_inversion(logic [7:0] value);
    int zeros = 0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index] == 1'b0) zeros++;
    end
    return zeros > 4;
  endfunction

  // Expected beat on the write interface
  function automatic void expected_write(beat_t data, mask_t strb, bit merge, beat_t old,
                                         output beat_t out_data, output mask_t out_mask);
    for (int lane = 0; lane < MaskWidth; lane++) begin
      logic [7:0] value = (strb[lane] || !merge) ? data[lane*8+:8] : old[lane*8+:8];
      out_mask[lane] = 1'b0;
      if (cfg.wr_dbi_en && byte_needs_inversion(value)) begin
        value          = ~value;
        out_mask[lane] = 1'b1;
      end else if (cfg.dm_en && !merge) begin
        out_mask[lane] = !strb[lane];
      end
      out_data[lane*8+:8] = value;
    end
  endfunction

  // ===========================================================================
  // Expectations by clock
  // ===========================================================================

  typedef struct {
    beat_t data;
    mask_t mask;
  } write_expect_t;

  typedef struct {
    logic [PORTS-1:0]        en;
    logic [SlotWidth-1:0]    slot;
    logic [BeatIdxWidth-1:0] beat;
    beat_t                   data;
  } read_expect_t;

  longint                            cycle = 0;
  write_expect_t                     write_due    [longint];
  read_expect_t                      read_due     [longint];
  logic          [        PORTS-1:0] done_due     [longint];
  logic          [    SlotWidth-1:0] done_slot_due[longint];
  logic          [MergeIdxWidth-1:0] free_due     [longint];
  logic          [MergeIdxWidth-1:0] filled_due   [longint];

  beat_t                             merge_ref    [MERGE_SLOTS][2];

  always @(posedge clk_i) cycle <= cycle + 1;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void clear_expectations();
    write_due.delete();
    read_due.delete();
    done_due.delete();
    done_slot_due.delete();
    free_due.delete();
    filled_due.delete();
  endfunction

  // Every output checked in every clock, after the inputs of the clock settle
  task automatic check_cycle();
    logic         [PORTS-1:0] fetch_en;
    read_expect_t             rexp;

    fetch_en = '0;
    if (wr_fetch) fetch_en[wr_fetch_tag.port] = 1'b1;
    check(wbuf_rd_en == fetch_en, $sformatf("wbuf_rd_en %b expected %b", wbuf_rd_en, fetch_en));
    if (wr_fetch) begin
      check(
          wbuf_rd_slot == wr_fetch_tag.slot && wbuf_rd_beat == {wr_fetch_tag.burst, wr_fetch_beat},
          "wbuf_rd address");
    end

    if (write_due.exists(cycle)) begin
      check(wr_data == write_due[cycle].data, "wr_data_o");
      check(wr_mask == write_due[cycle].mask, $sformatf(
            "wr_mask_o %h expected %h", wr_mask, write_due[cycle].mask));
      write_due.delete(cycle);
    end

    if (read_due.exists(cycle)) begin
      rexp = read_due[cycle];
      read_due.delete(cycle);
      check(rbuf_wr_en == rexp.en, $sformatf("rbuf_wr_en %b expected %b", rbuf_wr_en, rexp.en));
      check(rbuf_wr_slot == rexp.slot && rbuf_wr_beat == rexp.beat, "rbuf_wr address");
      check(rbuf_wr_data == rexp.data, "rbuf_wr_data");
    end else begin
      check(rbuf_wr_en == '0, "rbuf_wr_en idle");
    end

    if (done_due.exists(cycle)) begin
      check(wbuf_done == done_due[cycle] && wbuf_done_slot == done_slot_due[cycle], $sformatf(
            "wbuf_done %b slot %0d", wbuf_done, wbuf_done_slot));
      done_due.delete(cycle);
      done_slot_due.delete(cycle);
    end else begin
      check(wbuf_done == '0, "wbuf_done idle");
    end

    if (free_due.exists(cycle)) begin
      check(merge_free && merge_free_slot == free_due[cycle], "merge_free");
      free_due.delete(cycle);
    end else begin
      check(!merge_free, "merge_free idle");
    end

    if (filled_due.exists(cycle)) begin
      check(merge_filled && merge_filled_slot == filled_due[cycle], "merge_filled");
      filled_due.delete(cycle);
    end else begin
      check(!merge_filled, "merge_filled idle");
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    MODE_DM,
    MODE_WR_DBI,
    MODE_PLAIN
  } write_mode_e;

  bit   write_beat1_next;
  bit   read_beat1_pending;
  tag_t wr_fetch_tag_held;
  tag_t read_tag_held;

  function automatic tag_t random_tag(bit merge);
    tag_t tag;
    tag.merge      = merge;
    tag.merge_slot = MergeIdxWidth'($urandom_range(MERGE_SLOTS - 1));
    tag.port       = PortWidth'($urandom_range(PORTS - 1));
    tag.slot       = SlotWidth'($urandom);
    tag.burst      = BurstIdxWidth'($urandom);
    return tag;
  endfunction

  // Drive one write beat and record what must come out
  function automatic void drive_fetch(tag_t tag, bit beat);
    logic          [BeatIdxWidth-1:0] index = {tag.burst, beat};
    beat_t                            data;
    mask_t                            strb;
    write_expect_t                    wexp;

    data = cfg.wr_dbi_en ? dbi_heavy_beat() : random_beat();
    strb = '1;
    if (tag.merge || cfg.dm_en) begin
      case ($urandom_range(
          3
      ))
        0:       strb = '0;
        1:       strb = '1;
        default: strb = random_mask();
      endcase
    end
    wbuf_mem[tag.port][tag.slot][index]  = data;
    wbuf_strb[tag.port][tag.slot][index] = strb;

    wr_fetch                             = 1'b1;
    wr_fetch_tag                         = tag;
    wr_fetch_beat                        = beat;

    expected_write(data, strb, tag.merge, merge_ref[tag.merge_slot][beat], wexp.data, wexp.mask);
    write_due[cycle+WrFetchLead-1] = wexp;
    if (beat) begin
      done_due[cycle+1]           = '0;
      done_due[cycle+1][tag.port] = 1'b1;
      done_slot_due[cycle+1]      = tag.slot;
      if (tag.merge) free_due[cycle+1] = tag.merge_slot;
    end
  endfunction

  // Drive one read beat, encoding DBI from true data
  function automatic void drive_read(tag_t tag, bit beat);
    beat_t        truth = dbi_heavy_beat();
    mask_t        flags;
    int           latency = cfg.rd_dbi_en ? 1 : 0;
    read_expect_t rexp;

    if (cfg.rd_dbi_en) begin
      for (int lane = 0; lane < MaskWidth; lane++) begin
        flags[lane] = ($urandom_range(3) == 0) ? 1'($urandom) :
            byte_needs_inversion(truth[lane*8+:8]);
      end
    end else begin
      flags = random_mask();
    end

    rd_valid = 1'b1;
    rd_tag   = tag;
    rd_beat  = beat;
    rd_dbi   = flags;
    for (int lane = 0; lane < MaskWidth; lane++) begin
      rd_data[lane*8+:8] = (cfg.rd_dbi_en && flags[lane]) ? ~truth[lane*8+:8] : truth[lane*8+:8];
    end

    if (tag.merge) begin
      merge_ref[tag.merge_slot][beat] = truth;
      if (beat) filled_due[cycle+latency+1] = tag.merge_slot;
    end else begin
      rexp.en                 = '0;
      rexp.en[tag.port]       = 1'b1;
      rexp.slot               = tag.slot;
      rexp.beat               = {tag.burst, beat};
      rexp.data               = truth;
      read_due[cycle+latency] = rexp;
    end
  endfunction

  task automatic idle_inputs();
    wr_fetch      = 1'b0;
    wr_fetch_tag  = random_tag(1'($urandom));
    wr_fetch_beat = 1'($urandom);
    rd_valid      = 1'b0;
    rd_tag        = random_tag(1'($urandom));
    rd_beat       = 1'($urandom);
    rd_data       = random_beat();
    rd_dbi        = random_mask();
  endtask

  // One clock of mixed traffic. Merged writes read slots that no read is
  // refilling, as the scheduler guarantees.
  task automatic traffic_cycle(int write_percent, int read_percent, bit merge_writes,
                               bit merge_reads, int unsigned read_merge_slot);
    @(negedge clk_i);
    idle_inputs();

    if (write_beat1_next) begin
      drive_fetch(wr_fetch_tag_held, 1'b1);
      write_beat1_next = 1'b0;
    end else if ($urandom_range(99) < write_percent) begin
      wr_fetch_tag_held = random_tag(merge_writes && ($urandom_range(1) == 1));
      drive_fetch(wr_fetch_tag_held, 1'b0);
      write_beat1_next = 1'b1;
    end

    if ($urandom_range(99) < read_percent) begin
      if (read_beat1_pending) begin
        drive_read(read_tag_held, 1'b1);
        read_beat1_pending = 1'b0;
      end else begin
        read_tag_held = random_tag(merge_reads);
        if (merge_reads) read_tag_held.merge_slot = MergeIdxWidth'(read_merge_slot);
        drive_read(read_tag_held, 1'b0);
        read_beat1_pending = 1'b1;
      end
    end

    #1;
    check_cycle();
  endtask

  task automatic drain(int cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      idle_inputs();
      if (write_beat1_next) begin
        drive_fetch(wr_fetch_tag_held, 1'b1);
        write_beat1_next = 1'b0;
      end else if (read_beat1_pending) begin
        drive_read(read_tag_held, 1'b1);
        read_beat1_pending = 1'b0;
      end
      #1;
      check_cycle();
    end
  endtask

  task automatic fill_merge_slots();
    for (int slot = 0; slot < MERGE_SLOTS; slot++) begin
      while (1) begin
        traffic_cycle(0, 70, 1'b0, 1'b1, slot);
        if (!read_beat1_pending) break;
      end
    end
    drain(4);
  endtask

  task automatic set_modes(write_mode_e mode, bit read_dbi);
    @(negedge clk_i);
    cfg.dm_en     = mode == MODE_DM;
    cfg.wr_dbi_en = mode == MODE_WR_DBI;
    cfg.rd_dbi_en = read_dbi;
  endtask

  task automatic run_mode(write_mode_e mode, bit read_dbi);
    set_modes(mode, read_dbi);
    drain(3);
    repeat (4) begin
      fill_merge_slots();
      repeat (300) traffic_cycle(70, 60, 1'b1, 1'b0, 0);
      drain(6);
      check(
          write_due.size() == 0 && read_due.size() == 0 && done_due.size() == 0 &&
            free_due.size() == 0 && filled_due.size() == 0,
          "every expectation met");
    end
  endtask

  task automatic reset_in_traffic();
    set_modes(MODE_WR_DBI, 1'b1);
    fill_merge_slots();
    repeat (40) traffic_cycle(80, 80, 1'b1, 1'b0, 0);
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle_inputs();
    write_beat1_next   = 1'b0;
    read_beat1_pending = 1'b0;
    clear_expectations();
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;
    #1;
    check(wbuf_done == '0 && !merge_free && !merge_filled && rbuf_wr_en == '0,
          "outputs idle after reset");

    // Traffic from the first clock after reset
    fill_merge_slots();
    repeat (100) traffic_cycle(70, 60, 1'b1, 1'b0, 0);
    drain(6);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cfg                = '0;
    write_beat1_next   = 1'b0;
    read_beat1_pending = 1'b0;
    idle_inputs();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int mode = MODE_DM; mode <= MODE_PLAIN; mode++) begin
      run_mode(write_mode_e'(mode), 1'b0);
      run_mode(write_mode_e'(mode), 1'b1);
    end
    reset_in_traffic();

    $display("datapath: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "datapath: unit bench failed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "datapath: time-out");
  end

endmodule
