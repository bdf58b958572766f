// =============================================================================
// pdc_axi_port_slots.sv : buffer slot free list with a chosen slot
// =============================================================================

module pdc_axi_port_slots #(
    parameter  int unsigned Slots    = 32,
    localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Chosen free slot, held until taken
    output logic                pick_valid_o,
    output logic [SlotBits-1:0] pick_slot_o,
    input  logic                take_i,

    // Slot return
    input logic                release_i,
    input logic [SlotBits-1:0] release_slot_i
);

  `include "pdc_assert.svh"

  // The chosen slot is kept out of free_q, so a request can carry it in the
  // clock after the AR or AW handshake without a search on that path.
  logic [   Slots-1:0] free_q;
  logic [   Slots-1:0] free_d;
  logic [   Slots-1:0] available;
  logic                pick_valid_q;
  logic                pick_valid_d;
  logic [SlotBits-1:0] pick_slot_q;
  logic [SlotBits-1:0] pick_slot_d;
  logic                lowest_found;
  logic [SlotBits-1:0] lowest_slot;

  always_comb begin
    available = free_q;
    if (release_i) begin
      available[release_slot_i] = 1'b1;
    end
  end

  always_comb begin
    free_d       = available;
    pick_valid_d = pick_valid_q;
    pick_slot_d  = pick_slot_q;

    if (!pick_valid_q || take_i) begin
      pick_valid_d = lowest_found;
      pick_slot_d  = lowest_slot;
      if (lowest_found) begin
        free_d[lowest_slot] = 1'b0;
      end
    end
  end

  pdc_axi_port_lowest #(
      .Width(Slots)
  ) u_lowest (
      .mask_i (available),
      .found_o(lowest_found),
      .index_o(lowest_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else begin
      free_q       <= free_d;
      pick_valid_q <= pick_valid_d;
      pick_slot_q  <= pick_slot_d;
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_slot_o  = pick_slot_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PDC_ASSERT(TakeOnlyPicked, take_i |-> pick_valid_q)
  `PDC_ASSERT(ReleaseInRange, release_i |-> 32'(release_slot_i) < Slots)
  `PDC_ASSERT(ReleaseOnlyBusy, release_i |-> !free_q[release_slot_i])
  `PDC_ASSERT(ReleaseNotPicked, release_i && pick_valid_q |-> release_slot_i != pick_slot_q)
  `PDC_ASSERT(PickNotFree, pick_valid_q |-> !free_q[pick_slot_q])
  `PDC_COVER(AllSlotsBusy, !pick_valid_q)

endmodule
