// Triangle setup: front end and weighting stage joined by the edge record.
module car_setup
  import car_pkg::*;
#(
    parameter int unsigned Slots = CarSlotsDefault
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 s_axis_tvalid_i,
    output logic                                 s_axis_tready_o,
    input  logic              [CarAxisDataW-1:0] s_axis_tdata_i,
    input  logic              [  CarInUserW-1:0] s_axis_tuser_i,
    input  logic                                 s_axis_tlast_i,
    input  car_state_regs_t                      regs_i,
    output logic                                 tri_valid_o,
    input  logic                                 tri_ready_i,
    output car_tri_t                             tri_o,
    output logic                                 tok_push_o,
    output logic              [CarAxisDataW-1:0] tok_data_o,
    input  logic                                 tok_full_i,
    output logic                                 slot_we_o,
    output car_slot_t                            slot_idx_o,
    output car_bary_slot_t                       bary_slot_o,
    output car_lod_slot_t                        lod_slot_o,
    input  logic                                 slot_free_i,
    output car_setup_events_t                    events_o,
    output logic                                 busy_o
);

  `include "car_assert.svh"

  logic          edge_valid;
  logic          edge_ready;
  car_edge_rec_t edge_item;
  logic          front_busy;
  logic          weight_busy;

  car_setup_front #(
      .Slots(Slots)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .regs_i         (regs_i),
      .edge_valid_o   (edge_valid),
      .edge_ready_i   (edge_ready),
      .edge_o         (edge_item),
      .tok_push_o     (tok_push_o),
      .tok_data_o     (tok_data_o),
      .tok_full_i     (tok_full_i),
      .slot_free_i    (slot_free_i),
      .events_o       (events_o),
      .busy_o         (front_busy)
  );

  car_setup_weight u_weight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .edge_valid_i(edge_valid),
      .edge_ready_o(edge_ready),
      .edge_i      (edge_item),
      .tri_valid_o (tri_valid_o),
      .tri_ready_i (tri_ready_i),
      .tri_o       (tri_o),
      .slot_we_o   (slot_we_o),
      .slot_idx_o  (slot_idx_o),
      .bary_slot_o (bary_slot_o),
      .lod_slot_o  (lod_slot_o),
      .busy_o      (weight_busy)
  );

  assign busy_o = front_busy | weight_busy;

  // ASSERTIONS
  `CAR_ASSERT(edge_handoff_hold_a, edge_valid && !edge_ready |=> edge_valid && $stable(edge_item))
  `CAR_ASSERT(tri_hold_a, tri_valid_o && !tri_ready_i |=> tri_valid_o && $stable(tri_o))
  `CAR_ASSERT(slot_write_valid_a, slot_we_o |-> tri_valid_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)

endmodule
