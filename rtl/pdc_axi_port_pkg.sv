// =============================================================================
// pdc_axi_port_pkg.sv : types shared by the AXI port units
// =============================================================================

package pdc_axi_port_pkg;

  import pdc_pkg::*;

  // Records are sized for the widest AXI ID of any build
  localparam int unsigned IdWidthMax = 8;
  localparam int unsigned StampWidth = StatMaxWidth;

  // One visit of a burst to a line. count is the number of transfers minus
  // one, and wrap masks the offset bits that wrap inside the line.
  typedef struct packed {
    logic [LineAddrWidth-1:0]   line;
    logic [LineOffsetWidth-1:0] offset;
    logic [2:0]                 size;
    logic [7:0]                 count;
    logic [LineOffsetWidth-1:0] wrap;
    logic                       fixed;
    logic                       last;
  } visit_t;

  // Read visit as walked by the beat sequencer
  typedef struct packed {
    logic [LineOffsetWidth-1:0] offset;
    logic [7:0]                 count;
    logic [2:0]                 size;
    logic [LineOffsetWidth-1:0] wrap;
    logic                       last;
    logic                       fixed;
    logic                       hold;
    logic                       alias_visit;
  } rd_visit_t;

  // Record held per read-buffer slot. An alias visit reads its beats from
  // the slot named by source.
  typedef struct packed {
    rd_visit_t             visit;
    logic [SlotWidth-1:0]  source;
    logic [IdWidthMax-1:0] id;
    logic [StampWidth-1:0] stamp;
  } rd_record_t;

endpackage
