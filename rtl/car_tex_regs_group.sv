// Texture register file and its drain flag, laid out as one block.
module car_tex_regs_group
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     psel_i,
    input  logic                                                     penable_i,
    input  logic                                                     pwrite_i,
    input  logic                 [CarApbAddrW-1:0]                   paddr_i,
    input  logic                 [CarApbDataW-1:0]                   pwdata_i,
    input  logic                 [            3:0]                   pstrb_i,
    input  logic                 [            2:0]                   pprot_i,
    output logic                 [CarApbDataW-1:0]                   prdata_o,
    output logic                                                     pready_o,
    output logic                                                     pslverr_o,
    output logic                                                     irq_o,
    output car_tex_desc_t        [CarTexSlots-1:0]                   desc_o,
    output car_tex_level_entry_t [CarTexSlots-1:0][CarTexLevels-1:0] levels_o,
    output logic                                                     hold_o,
    output logic                                                     invalidate_o,
    input  logic                                                     idle_i,  // every unit idle
    input  car_tex_events_t                                          events_i
);

  `include "car_assert.svh"

  // DRAIN
  // Empty is registered once; the registers wait long enough after raising the hold for a beat
  // accepted in that cycle to show here.
  logic empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= idle_i;
    end
  end

  // REGISTERS
  car_tex_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .desc_o      (desc_o),
      .levels_o    (levels_o),
      .hold_o      (hold_o),
      .invalidate_o(invalidate_o),
      .empty_i     (empty_q),
      .events_i    (events_i)
  );

  // CHECKS
  `CAR_ASSERT(drained_when_invalidated_a, invalidate_o |-> empty_q)

endmodule
