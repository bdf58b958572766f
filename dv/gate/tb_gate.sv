// =============================================================================
// tb_gate.sv : gate-level netlist test, Icarus Verilog
// =============================================================================

`timescale 1ns / 1ps

module tb_gate #(
    parameter int DQ_WIDTH = 16,
    parameter int RANKS    = 1,
    parameter int PORTS    = 2
);

  // ===========================================================================
  // Build constants
  // ===========================================================================

  localparam int DataWidth = 4 * DQ_WIDTH;
  localparam int StrbWidth = DataWidth / 8;
  localparam int AxiSize = $clog2(StrbWidth);
  localparam int BeatsPerLine = 64 / StrbWidth;
  localparam int AddrWidth = 34;
  localparam int IdWidth = 4;
  localparam int Phases = 2;
  localparam int DfiAddrWidth = 18;
  localparam int ControlWidth = 5 * PORTS + 3 * Phases + 3 * Phases * RANKS + 4;
  localparam int LinesPerPort = 8;
  localparam int Lines = PORTS * LinesPerPort;

  // PHY responder
  localparam int ReadDelay = 4;
  localparam int InitDelay = 8;
  localparam int StoreSize = 256;
  localparam int PendingWrites = 16;
  localparam int ReadFifoDepth = 16;

  // Registers
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegId = 12'h01C;
  localparam logic [11:0] RegWrLat = 12'h0D0;
  localparam logic [11:0] RegWrData = 12'h0D4;
  localparam logic [11:0] RegInitReset = 12'h0B0;
  localparam logic [11:0] RegInitCke = 12'h0B4;
  localparam logic [31:0] IdValue = 32'h5044_4331;
  localparam logic [31:0] CtrlStart = 32'h0000_000D;

  localparam int CycleLimit = 200000;
  localparam int WaitLimit = 5000;

  // ===========================================================================
  // Clock, reset and result
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  bit   in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors = errors + 1;
    $display("ERROR %0d: %s", cycle, message);
    if (errors >= 20) finish_test();
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("RESULT PASS after %0d clocks", cycle);
    end else begin
      $display("RESULT FAIL with %0d errors", errors);
    end
    $finish;
  endtask

  // ===========================================================================
  // Netlist
  // ===========================================================================

  logic [              PORTS-1:0] awvalid;
  logic [              PORTS-1:0] awready;
  logic [      PORTS*IdWidth-1:0] awid;
  logic [    PORTS*AddrWidth-1:0] awaddr;
  logic [            PORTS*8-1:0] awlen;
  logic [            PORTS*3-1:0] awsize;
  logic [            PORTS*2-1:0] awburst;
  logic [              PORTS-1:0] wvalid;
  logic [              PORTS-1:0] wready;
  logic [    PORTS*DataWidth-1:0] wdata;
  logic [    PORTS*StrbWidth-1:0] wstrb;
  logic [              PORTS-1:0] wlast;
  logic [              PORTS-1:0] bvalid;
  logic [      PORTS*IdWidth-1:0] bid;
  logic [            PORTS*2-1:0] bresp;
  logic [              PORTS-1:0] arvalid;
  logic [              PORTS-1:0] arready;
  logic [      PORTS*IdWidth-1:0] arid;
  logic [    PORTS*AddrWidth-1:0] araddr;
  logic [            PORTS*8-1:0] arlen;
  logic [            PORTS*3-1:0] arsize;
  logic [            PORTS*2-1:0] arburst;
  logic [              PORTS-1:0] rvalid;
  logic [      PORTS*IdWidth-1:0] rid;
  logic [    PORTS*DataWidth-1:0] rdata;
  logic [            PORTS*2-1:0] rresp;
  logic [              PORTS-1:0] rlast;

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic [                   11:0] paddr;
  logic [                   31:0] pwdata;
  logic                           pready;
  logic [                   31:0] prdata;
  logic                           pslverr;

  logic [             Phases-1:0] dfi_act_n;
  logic [Phases*DfiAddrWidth-1:0] dfi_address;
  logic [           Phases*2-1:0] dfi_bank;
  logic [           Phases*2-1:0] dfi_bg;
  logic [       Phases*RANKS-1:0] dfi_cs_n;
  logic [       Phases*RANKS-1:0] dfi_cke;
  logic [       Phases*RANKS-1:0] dfi_odt;
  logic                           dfi_reset_n;
  logic [             Phases-1:0] dfi_wrdata_en;
  logic [  Phases*2*DQ_WIDTH-1:0] dfi_wrdata;
  logic [  Phases*DQ_WIDTH/4-1:0] dfi_wrdata_mask;
  logic [             Phases-1:0] dfi_rddata_en;
  logic [  Phases*2*DQ_WIDTH-1:0] dfi_rddata;
  logic [             Phases-1:0] dfi_rddata_valid;
  logic                           dfi_init_start;
  logic                           dfi_init_complete;
  logic                           irq;

  pdc_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .axi_awvalid_i      (awvalid),
      .axi_awready_o      (awready),
      .axi_awid_i         (awid),
      .axi_awaddr_i       (awaddr),
      .axi_awlen_i        (awlen),
      .axi_awsize_i       (awsize),
      .axi_awburst_i      (awburst),
      .axi_awlock_i       ({PORTS{1'b0}}),
      .axi_awcache_i      ({PORTS{4'b0}}),
      .axi_awprot_i       ({PORTS{3'b0}}),
      .axi_awqos_i        ({PORTS{4'b0}}),
      .axi_wvalid_i       (wvalid),
      .axi_wready_o       (wready),
      .axi_wdata_i        (wdata),
      .axi_wstrb_i        (wstrb),
      .axi_wlast_i        (wlast),
      .axi_bvalid_o       (bvalid),
      .axi_bready_i       ({PORTS{1'b1}}),
      .axi_bid_o          (bid),
      .axi_bresp_o        (bresp),
      .axi_arvalid_i      (arvalid),
      .axi_arready_o      (arready),
      .axi_arid_i         (arid),
      .axi_araddr_i       (araddr),
      .axi_arlen_i        (arlen),
      .axi_arsize_i       (arsize),
      .axi_arburst_i      (arburst),
      .axi_arlock_i       ({PORTS{1'b0}}),
      .axi_arcache_i      ({PORTS{4'b0}}),
      .axi_arprot_i       ({PORTS{3'b0}}),
      .axi_arqos_i        ({PORTS{4'b0}}),
      .axi_rvalid_o       (rvalid),
      .axi_rready_i       ({PORTS{1'b1}}),
      .axi_rid_o          (rid),
      .axi_rdata_o        (rdata),
      .axi_rresp_o        (rresp),
      .axi_rlast_o        (rlast),
      .apb_psel_i         (psel),
      .apb_penable_i      (penable),
      .apb_pwrite_i       (pwrite),
      .apb_paddr_i        (paddr),
      .apb_pwdata_i       (pwdata),
      .apb_pstrb_i        (4'hF),
      .apb_pprot_i        (3'b0),
      .apb_pready_o       (pready),
      .apb_prdata_o       (prdata),
      .apb_pslverr_o      (pslverr),
      .dfi_act_n_o        (dfi_act_n),
      .dfi_address_o      (dfi_address),
      .dfi_bank_o         (dfi_bank),
      .dfi_bg_o           (dfi_bg),
      .dfi_cs_n_o         (dfi_cs_n),
      .dfi_cke_o          (dfi_cke),
      .dfi_odt_o          (dfi_odt),
      .dfi_reset_n_o      (dfi_reset_n),
      .dfi_wrdata_en_o    (dfi_wrdata_en),
      .dfi_wrdata_o       (dfi_wrdata),
      .dfi_wrdata_mask_o  (dfi_wrdata_mask),
      .dfi_rddata_en_o    (dfi_rddata_en),
      .dfi_rddata_i       (dfi_rddata),
      .dfi_rddata_valid_i (dfi_rddata_valid),
      .dfi_rddata_dbi_i   ({(Phases * DQ_WIDTH / 4) {1'b0}}),
      .dfi_init_start_o   (dfi_init_start),
      .dfi_init_complete_i(dfi_init_complete),
      .irq_o              (irq)
  );

  // ===========================================================================
  // Control outputs known
  // ===========================================================================

  // Checked from the second clock of reset, because the flops start at X and
  // the asynchronous reset must have cleared them by then.
  logic [ControlWidth-1:0] control;

  assign control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    dfi_act_n,
    dfi_cs_n,
    dfi_cke,
    dfi_odt,
    dfi_reset_n,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_init_start,
    pready,
    irq
  };

  int reset_clocks;

  always @(negedge clk) begin
    reset_clocks <= in_reset ? reset_clocks + 1 : reset_clocks;
    if (reset_clocks >= 2 && ^control === 1'bx) begin
      fail($sformatf("control output unknown: %b", control));
    end
  end

  // ===========================================================================
  // PHY responder: init handshake
  // ===========================================================================

  int init_count;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_init_complete <= 1'b0;
      init_count        <= 0;
    end else if (dfi_init_start === 1'b1 && !dfi_init_complete) begin
      init_count <= init_count + 1;
      if (init_count == InitDelay) begin
        dfi_init_complete <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // PHY responder: commands and data
  // ===========================================================================

  // Bursts are stored by rank, bank group, bank, row and column as the
  // commands name them, so the address map is not modeled here.
  logic [           31:0] store_key        [    StoreSize];
  logic [2*DataWidth-1:0] store_data       [    StoreSize];
  int                     store_count;

  logic [           17:0] open_row         [    4*4*RANKS];

  logic [           31:0] pending_key      [PendingWrites];
  int                     pending_clock    [PendingWrites];
  bit                     pending_valid    [PendingWrites];

  logic [           31:0] read_key         [ReadFifoDepth];
  int                     read_head;
  int                     read_tail;
  bit                     read_beat;
  logic [  ReadDelay-1:0] read_enable_pipe;

  int                     wr_latency;
  int                     wr_data_delay;

  function automatic int store_find(input logic [31:0] key);
    for (int i = 0; i < store_count; i++) begin
      if (store_key[i] === key) return i;
    end
    return -1;
  endfunction

  task automatic store_write(input logic [31:0] key, input bit beat,
                             input logic [DataWidth-1:0] data, input logic [StrbWidth-1:0] mask);
    int                   index;
    logic [DataWidth-1:0] merged;

    index = store_find(key);
    if (index < 0) begin
      if (store_count == StoreSize) begin
        fail("PHY store full");
        finish_test();
      end
      index             = store_count;
      store_count       = store_count + 1;
      store_key[index]  = key;
      store_data[index] = '0;
    end

    // DM is on after reset: a mask bit of 1 keeps the stored byte
    merged = store_data[index][beat*DataWidth+:DataWidth];
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (mask[lane] !== 1'b1) merged[lane*8+:8] = data[lane*8+:8];
    end
    store_data[index][beat*DataWidth+:DataWidth] = merged;
  endtask

  task automatic decode_phase(input int phase);
    logic [RANKS-1:0] cs_n;
    logic [     17:0] address;
    logic [      1:0] bank;
    logic [      1:0] group;
    int               rank;
    int               bank_index;
    logic [     31:0] key;
    int               slot;

    cs_n    = dfi_cs_n[phase*RANKS+:RANKS];
    address = dfi_address[phase*DfiAddrWidth+:DfiAddrWidth];
    bank    = dfi_bank[phase*2+:2];
    group   = dfi_bg[phase*2+:2];
    if (!(&cs_n)) begin
      if (!dfi_init_complete) fail($sformatf("command on phase %0d before init complete", phase));
      rank = 0;
      for (int r = RANKS - 1; r >= 0; r--) begin
        if (!cs_n[r]) rank = r;
      end
      bank_index = rank * 16 + group * 4 + bank;

      if (!dfi_act_n[phase]) begin
        open_row[bank_index] = address;
      end else begin
        key = {rank[1:0], group, bank, open_row[bank_index][15:0], address[9:0]};
        case (address[16:14])
          3'b100: begin
            slot = -1;
            for (int i = PendingWrites - 1; i >= 0; i--) begin
              if (!pending_valid[i]) slot = i;
            end
            if (slot < 0) begin
              fail("too many writes pending in the PHY");
            end else begin
              pending_valid[slot] = 1'b1;
              pending_key[slot]   = key;
              pending_clock[slot] = (2 * cycle + phase + wr_latency + wr_data_delay) / 2;
            end
          end
          3'b101: begin
            if (read_tail - read_head == ReadFifoDepth) begin
              fail("too many reads pending in the PHY");
            end else begin
              read_key[read_tail%ReadFifoDepth] = key;
              read_tail                         = read_tail + 1;
            end
          end
          default: ;
        endcase
      end
    end
  endtask

  always @(negedge clk) begin
    int index;

    if (!rst_n) begin
      for (int i = 0; i < PendingWrites; i++) pending_valid[i] = 1'b0;
      read_head        = 0;
      read_tail        = 0;
      read_beat        = 1'b0;
      read_enable_pipe = '0;
      dfi_rddata_valid <= '0;
      dfi_rddata       <= '0;
    end else begin

      // Write data of earlier WRITEs, two clocks per burst
      for (int i = 0; i < PendingWrites; i++) begin
        if (pending_valid[i] && pending_clock[i] == cycle) begin
          store_write(pending_key[i], 1'b0, dfi_wrdata, dfi_wrdata_mask);
        end else if (pending_valid[i] && pending_clock[i] + 1 == cycle) begin
          store_write(pending_key[i], 1'b1, dfi_wrdata, dfi_wrdata_mask);
          pending_valid[i] = 1'b0;
        end
      end

      // Commands of this clock
      for (int phase = 0; phase < Phases; phase++) decode_phase(phase);

      // Read data a fixed delay after each clock of read enable
      dfi_rddata_valid <= '0;
      dfi_rddata       <= '0;
      if (read_enable_pipe[ReadDelay-1]) begin
        if (read_head == read_tail) begin
          fail("read enable with no READ outstanding");
        end else begin
          index = store_find(read_key[read_head%ReadFifoDepth]);
          dfi_rddata_valid <= '1;
          dfi_rddata       <= index < 0 ? '0 : store_data[index][read_beat*DataWidth+:DataWidth];
          if (read_beat) read_head = read_head + 1;
          read_beat = !read_beat;
        end
      end
      read_enable_pipe = {read_enable_pipe[ReadDelay-2:0], dfi_rddata_en[0] === 1'b1};
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] value,
                            output logic [31:0] read_value);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = value;
    @(negedge clk);
    penable = 1'b1;
    for (int wait_clocks = 0; pready !== 1'b1; wait_clocks++) begin
      if (wait_clocks == WaitLimit) begin
        fail("APB transfer never ready");
        finish_test();
      end
      @(negedge clk);
    end
    read_value = prdata;
    if (pslverr !== 1'b0) fail($sformatf("PSLVERR at 0x%03h", address));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] unused;
    apb_access(1'b1, address, value, unused);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] value);
    apb_access(1'b0, address, '0, value);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Lines are spread over rows, banks and bank groups below 1 GB, which every
  // build addresses without aliasing.
  function automatic logic [AddrWidth-1:0] line_address(input int line);
    return AddrWidth'(line) * 64 * 5 + AddrWidth'(line % 4) * 34'h0100_0000;
  endfunction

  function automatic logic [DataWidth-1:0] line_data(input int line, input int beat);
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = {8'(8'hC0 + word), 8'(beat), 8'(line), 8'(line * 37 + beat * 11 + word)};
    end
    return data;
  endfunction

  bit             start_writes;
  bit             start_reads;
  bit [PORTS-1:0] writes_done;
  bit [PORTS-1:0] reads_done;

  for (genvar p = 0; p < PORTS; p++) begin : g_master
    int b_count;

    task automatic write_line(input int line);
      int expected_b;

      expected_b = b_count + 1;
      @(negedge clk);
      awvalid[p]                     = 1'b1;
      awid[p*IdWidth+:IdWidth]       = IdWidth'(line);
      awaddr[p*AddrWidth+:AddrWidth] = line_address(line);
      awlen[p*8+:8]                  = 8'(BeatsPerLine - 1);
      awsize[p*3+:3]                 = 3'(AxiSize);
      awburst[p*2+:2]                = 2'b01;
      #1;
      for (int wait_clocks = 0; awready[p] !== 1'b1; wait_clocks++) begin
        if (wait_clocks == WaitLimit) begin
          fail($sformatf("port %0d AW of line %0d never ready", p, line));
          finish_test();
        end
        @(negedge clk);
        #1;
      end

      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        @(negedge clk);
        awvalid[p]                    = 1'b0;
        wvalid[p]                     = 1'b1;
        wdata[p*DataWidth+:DataWidth] = line_data(line, beat);
        wstrb[p*StrbWidth+:StrbWidth] = '1;
        wlast[p]                      = beat == BeatsPerLine - 1;
        #1;
        for (int wait_clocks = 0; wready[p] !== 1'b1; wait_clocks++) begin
          if (wait_clocks == WaitLimit) begin
            fail($sformatf("port %0d W of line %0d never ready", p, line));
            finish_test();
          end
          @(negedge clk);
          #1;
        end
      end
      @(negedge clk);
      wvalid[p] = 1'b0;
      wlast[p]  = 1'b0;

      for (int wait_clocks = 0; b_count < expected_b; wait_clocks++) begin
        if (wait_clocks == WaitLimit) begin
          fail($sformatf("port %0d B of line %0d never came", p, line));
          finish_test();
        end
        @(negedge clk);
      end
    endtask

    // Responses are taken at the falling edge, before the rising edge that
    // completes the handshake with BREADY and RREADY held high.
    int r_beat;
    int r_line;
    bit r_busy;

    always @(negedge clk) begin
      if (rst_n && bvalid[p] === 1'b1) begin
        b_count <= b_count + 1;
        if (bresp[p*2+:2] !== 2'b00) fail($sformatf("port %0d BRESP %b", p, bresp[p*2+:2]));
      end
      if (rst_n && rvalid[p] === 1'b1) begin
        if (!r_busy) begin
          fail($sformatf("port %0d R beat with no read outstanding", p));
        end else begin
          if (rdata[p*DataWidth+:DataWidth] !== line_data(r_line, r_beat)) begin
            fail($sformatf(
                 "port %0d line %0d beat %0d read %h, expected %h",
                 p,
                 r_line,
                 r_beat,
                 rdata[p*DataWidth+:DataWidth],
                 line_data(
                     r_line, r_beat
                 )
                 ));
          end
          if (rid[p*IdWidth+:IdWidth] !== IdWidth'(r_line)) begin
            fail($sformatf("port %0d RID %h for line %0d", p, rid[p*IdWidth+:IdWidth], r_line));
          end
          if (rresp[p*2+:2] !== 2'b00) fail($sformatf("port %0d RRESP %b", p, rresp[p*2+:2]));
          if (rlast[p] !== (r_beat == BeatsPerLine - 1)) begin
            fail($sformatf("port %0d RLAST %b on beat %0d", p, rlast[p], r_beat));
          end
          if (r_beat == BeatsPerLine - 1) r_busy <= 1'b0;
          r_beat <= r_beat + 1;
        end
      end
    end

    task automatic read_line(input int line);
      @(negedge clk);
      r_line                         = line;
      r_beat                         = 0;
      r_busy                         = 1'b1;
      arvalid[p]                     = 1'b1;
      arid[p*IdWidth+:IdWidth]       = IdWidth'(line);
      araddr[p*AddrWidth+:AddrWidth] = line_address(line);
      arlen[p*8+:8]                  = 8'(BeatsPerLine - 1);
      arsize[p*3+:3]                 = 3'(AxiSize);
      arburst[p*2+:2]                = 2'b01;
      #1;
      for (int wait_clocks = 0; arready[p] !== 1'b1; wait_clocks++) begin
        if (wait_clocks == WaitLimit) begin
          fail($sformatf("port %0d AR of line %0d never ready", p, line));
          finish_test();
        end
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      arvalid[p] = 1'b0;

      for (int wait_clocks = 0; r_busy; wait_clocks++) begin
        if (wait_clocks == WaitLimit) begin
          fail($sformatf("port %0d R of line %0d incomplete", p, line));
          finish_test();
        end
        @(negedge clk);
      end
    endtask

    // Each port writes its own lines, then reads every line of every port,
    // so that the data of one port is read back through the other.
    initial begin
      b_count = 0;
      r_busy  = 1'b0;
      wait (start_writes);
      for (int i = 0; i < LinesPerPort; i++) write_line(p * LinesPerPort + i);
      writes_done[p] = 1'b1;

      wait (start_reads);
      for (int i = 0; i < Lines; i++) read_line((p * LinesPerPort + i) % Lines);
      reads_done[p] = 1'b1;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [31:0] value;

    errors           = 0;
    cycle            = 0;
    reset_clocks     = 0;
    start_writes     = 1'b0;
    start_reads      = 1'b0;
    writes_done      = '0;
    reads_done       = '0;
    store_count      = 0;
    awvalid          = '0;
    awid             = '0;
    awaddr           = '0;
    awlen            = '0;
    awsize           = '0;
    awburst          = '0;
    wvalid           = '0;
    wdata            = '0;
    wstrb            = '0;
    wlast            = '0;
    arvalid          = '0;
    arid             = '0;
    araddr           = '0;
    arlen            = '0;
    arsize           = '0;
    arburst          = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    dfi_rddata_valid = '0;
    dfi_rddata       = '0;

    // Reset from X
    rst_n            = 1'b0;
    in_reset         = 1'b1;
    repeat (10) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    $display("reset released at clock %0d", cycle);

    // Registers and init
    apb_read(RegId, value);
    if (value !== IdValue) fail($sformatf("ID read %h", value));
    apb_read(RegWrLat, value);
    wr_latency = value;
    apb_read(RegWrData, value);
    wr_data_delay = value;
    apb_write(RegInitReset, 32'd40);
    apb_write(RegInitCke, 32'd60);
    apb_write(RegCtrl, CtrlStart);
    value = '0;
    for (int polls = 0; value[0] !== 1'b1; polls++) begin
      if (polls == WaitLimit) begin
        fail("STATUS.INIT_DONE never set");
        finish_test();
      end
      apb_read(RegStatus, value);
    end
    $display("init done at clock %0d", cycle);

    // Writes, then reads through every port
    start_writes = 1'b1;
    wait (&writes_done);
    $display("writes done at clock %0d, %0d bursts stored", cycle, store_count);
    start_reads = 1'b1;
    wait (&reads_done);
    $display("reads done at clock %0d", cycle);

    repeat (20) @(negedge clk);
    if (irq !== 1'b0) fail("irq raised");
    finish_test();
  end

  initial begin
    wait (cycle == CycleLimit);
    fail("clock limit reached");
    finish_test();
  end

endmodule
