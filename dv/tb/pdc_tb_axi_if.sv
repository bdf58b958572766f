// =============================================================================
// pdc_tb_axi_if.sv : AXI4 port bundle with protocol checks
// =============================================================================

interface pdc_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import pdc_tb_pkg::*;

  // ===========================================================================
  // Signals, sized for the widest build
  // ===========================================================================

  logic                    awvalid;
  logic                    awready;
  logic [  MaxIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awlock;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic [             3:0] awqos;

  logic                    wvalid;
  logic                    wready;
  logic [MaxDataWidth-1:0] wdata;
  logic [MaxStrbWidth-1:0] wstrb;
  logic                    wlast;

  logic                    bvalid;
  logic                    bready;
  logic [  MaxIdWidth-1:0] bid;
  logic [             1:0] bresp;

  logic                    arvalid;
  logic                    arready;
  logic [  MaxIdWidth-1:0] arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    arlock;
  logic [             3:0] arcache;
  logic [             2:0] arprot;
  logic [             3:0] arqos;

  logic                    rvalid;
  logic                    rready;
  logic [  MaxIdWidth-1:0] rid;
  logic [MaxDataWidth-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;

  // Set by the testbench once CTRL.START has been written
  logic                    start_written;

  // ===========================================================================
  // Handshake rules
  // ===========================================================================

  property held_until_ready(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property stable_until_ready(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  AwHeld :
  assert property (held_until_ready(awvalid, awready))
  else tb_error($sformatf("AXI AWVALID dropped before AWREADY (%m)"));
  WHeld :
  assert property (held_until_ready(wvalid, wready))
  else tb_error($sformatf("AXI WVALID dropped before WREADY (%m)"));
  ArHeld :
  assert property (held_until_ready(arvalid, arready))
  else tb_error($sformatf("AXI ARVALID dropped before ARREADY (%m)"));
  BHeld :
  assert property (held_until_ready(bvalid, bready))
  else tb_error($sformatf("AXI BVALID dropped before BREADY (%m)"));
  RHeld :
  assert property (held_until_ready(rvalid, rready))
  else tb_error($sformatf("AXI RVALID dropped before RREADY (%m)"));

  AwStable :
  assert property (stable_until_ready(
      awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos})
  ))
  else tb_error($sformatf("AXI AW payload changed while stalled (%m)"));
  WStable :
  assert property (stable_until_ready(wvalid, wready, 512'({wdata, wstrb, wlast})))
  else tb_error($sformatf("AXI W payload changed while stalled (%m)"));
  ArStable :
  assert property (stable_until_ready(
      arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos})
  ))
  else tb_error($sformatf("AXI AR payload changed while stalled (%m)"));
  BStable :
  assert property (stable_until_ready(bvalid, bready, 512'({bid, bresp})))
  else tb_error($sformatf("AXI B payload changed while stalled (%m)"));
  RStable :
  assert property (stable_until_ready(rvalid, rready, 512'({rdata, rid, rresp, rlast})))
  else tb_error($sformatf("AXI R payload changed while stalled (%m)"));

  // ===========================================================================
  // Known values and readiness
  // ===========================================================================

  SlaveValidKnown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ))
  else tb_error($sformatf("AXI slave handshake signal unknown (%m)"));
  BKnown :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else tb_error($sformatf("AXI B payload unknown (%m)"));
  RKnown :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rid, rresp, rlast}))
  else tb_error($sformatf("AXI R control unknown (%m)"));

  // No ready in reset or before init can have started
  NoReadyInReset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else tb_error($sformatf("AXI ready or valid asserted in reset (%m)"));
  NoReadyBeforeStart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_written |-> !awready && !wready && !arready)
  else tb_error($sformatf("AXI ready asserted before CTRL.START (%m)"));

  // Master side, guarding the testbench itself
  MasterIdleInReset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid)
  else tb_error($sformatf("testbench drove an AXI valid in reset (%m)"));

endinterface
