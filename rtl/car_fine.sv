// Fine rasterizer with exact coverage tests on one tile and one quad out a cycle.
module car_fine
  import car_pkg::*;
  import car_fine_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      tile_valid_i,
    output logic      tile_ready_o,
    input  car_tile_t tile_i,
    output logic      quad_valid_o,
    input  logic      quad_ready_i,
    output car_quad_t quad_o,
    output logic      busy_o
);

  `include "car_assert.svh"

  // INPUT SKID BUFFER
  logic in_valid_q;
  car_tile_t in_q;
  logic spare_valid_q;
  car_tile_t spare_q;
  car_fine_offset_sel_t [2:0] in_col_sel_q;  // offset digits, one copy per edge
  car_fine_offset_sel_t [2:0] in_row_sel_q;
  car_ab_t [2:0] in_alpha_q;  // alpha and beta of the last primitive tile, for the products
  car_ab_t [2:0] in_beta_q;
  car_tile_t in_next;
  logic in_ready;
  logic in_fire;

  // WALK TO TEST
  logic step_valid;
  logic step_ready;
  car_fine_step_t step;

  // TEST TO PACK
  logic group_valid;
  logic group_keep;
  logic group_ready;
  car_fine_group_t group;

  // BUSY FLAGS
  logic walk_busy;
  logic test_busy;
  logic pack_busy;

  assign tile_ready_o = !spare_valid_q;
  assign in_fire      = tile_valid_i && tile_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q    <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (in_ready) begin
      in_valid_q    <= spare_valid_q || in_fire;
      spare_valid_q <= 1'b0;
    end else if (in_fire) begin
      spare_valid_q <= 1'b1;
    end
  end

  assign in_next = spare_valid_q ? spare_q : tile_i;

  // The sample offsets are recoded here for the products of the walk. Each edge gets its own copy
  // of the digit selects to keep their fan-out near the width of one coefficient. The products
  // also take alpha and beta from copies that load on primitive tiles only, which keeps the
  // fan-out of in_q low and stops synthesis from merging the copies into it.
  always_ff @(posedge clk_i) begin
    if (in_ready) begin
      in_q <= in_next;
      for (int i = 0; i < 3; i++) begin
        in_col_sel_q[i] <= car_fine_offset_sel(in_next.msaa4x, in_next.pattern, 1'b0);
        in_row_sel_q[i] <= car_fine_offset_sel(in_next.msaa4x, in_next.pattern, 1'b1);
      end
    end
    if (in_ready && (spare_valid_q || in_fire) && in_next.kind == CarItemPrim) begin
      in_alpha_q <= in_next.alpha;
      in_beta_q  <= in_next.beta;
    end
    if (!in_ready && in_fire) begin
      spare_q <= tile_i;
    end
  end

  car_fine_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_valid_i  (in_valid_q),
      .tile_ready_o  (in_ready),
      .tile_i        (in_q),
      .tile_col_sel_i(in_col_sel_q),
      .tile_row_sel_i(in_row_sel_q),
      .tile_alpha_i  (in_alpha_q),
      .tile_beta_i   (in_beta_q),
      .step_valid_o  (step_valid),
      .step_ready_i  (step_ready),
      .step_o        (step),
      .busy_o        (walk_busy)
  );

  car_fine_test u_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_valid_i (step_valid),
      .step_ready_o (step_ready),
      .step_i       (step),
      .group_valid_o(group_valid),
      .group_keep_o (group_keep),
      .group_ready_i(group_ready),
      .group_o      (group),
      .busy_o       (test_busy)
  );

  car_fine_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid),
      .group_keep_i (group_keep),
      .group_ready_o(group_ready),
      .group_i      (group),
      .quad_valid_o (quad_valid_o),
      .quad_ready_i (quad_ready_i),
      .quad_o       (quad_o),
      .busy_o       (pack_busy)
  );

  assign busy_o = in_valid_q | spare_valid_q | walk_busy | test_busy | pack_busy;

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned OpenW = 5;

  logic             prim_in;
  logic             prim_out;
  logic [OpenW-1:0] prims_q;  // primitives accepted and not yet closed at the output

  assign prim_in  = in_fire && ((tile_i.kind == CarItemPrim && tile_i.last) ||
                                tile_i.kind == CarItemEnd);
  assign prim_out = quad_valid_o && quad_ready_i &&
                    ((quad_o.kind == CarItemPrim && quad_o.last) || quad_o.kind == CarItemEnd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prims_q <= '0;
    end else begin
      prims_q <= prims_q + OpenW'(prim_in) - OpenW'(prim_out);
    end
  end

  `CAR_ASSERT_KNOWN(tile_ready_known_a, tile_ready_o)
  `CAR_ASSERT_KNOWN(quad_valid_known_a, quad_valid_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)
  `CAR_ASSERT(tile_hold_a, tile_valid_i && !tile_ready_o |=> tile_valid_i && $stable(tile_i))
  `CAR_ASSERT(tile_known_a, tile_valid_i |-> !$isunknown(tile_i.kind))
  `CAR_ASSERT(one_close_a, prim_out |-> prims_q != '0)
  `CAR_ASSERT(prims_bound_a, prims_q != '1)
  `CAR_ASSERT(idle_closed_a, !busy_o |-> prims_q == '0)
  `CAR_COVER(skid_full_c, spare_valid_q)
`endif

endmodule
