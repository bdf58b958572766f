// =============================================================================
// tb_pdc_map_arb.sv : map_arb unit bench over every build
// =============================================================================

module tb_pdc_map_arb;

  import tb_map_arb_pkg::*;

  localparam int unsigned Builds = 12;
  localparam int unsigned TimeoutCycles = 400000;

  // Builds: DQ width, device width, ranks, queue depth, ports
  localparam int unsigned DqList[Builds] = '{64, 64, 64, 64, 32, 32, 32, 32, 16, 16, 16, 16};
  localparam int unsigned DeviceList[Builds] = '{16, 16, 8, 8, 16, 16, 8, 8, 16, 16, 8, 8};
  localparam int unsigned RankList[Builds] = '{1, 2, 1, 2, 1, 2, 1, 2, 1, 2, 1, 2};
  localparam int unsigned DepthList[Builds] = '{32, 16, 24, 8, 32, 24, 8, 16, 32, 8, 24, 32};
  localparam int unsigned PortList[Builds] = '{4, 3, 2, 4, 4, 3, 2, 2, 4, 1, 3, 4};

  logic              clk;
  logic              rst_n;
  logic [Builds-1:0] done;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar b = 0; b < Builds; b++) begin : g_build
    tb_map_arb_env #(
        .DQ_WIDTH    (DqList[b]),
        .DEVICE_WIDTH(DeviceList[b]),
        .RANKS       (RankList[b]),
        .QUEUE_DEPTH (DepthList[b]),
        .PORTS       (PortList[b]),
        .SEED        (b + 1)
    ) u_env (
        .clk_i (clk),
        .rst_ni(rst_n),
        .done_o(done[b])
    );
  end

  // Summary
  initial begin
    int unsigned waited;
    waited = 0;
    @(posedge rst_n);
    while (done != '1 && waited < TimeoutCycles) begin
      @(posedge clk);
      waited++;
    end
    check(done == '1, $sformatf("builds %b still running after %0d cycles", ~done, waited));
    $display("map_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "map_arb unit bench failed");
    end
    $finish;
  end

endmodule
