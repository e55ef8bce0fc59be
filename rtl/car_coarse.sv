// Coarse rasterizer: exact 8x8 tile walk with trivial accept, reject and quad masks.
module car_coarse
  import car_pkg::*;
  import car_coarse_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      tri_valid_i,
    output logic      tri_ready_o,
    input  car_tri_t  tri_i,
    output logic      tile_valid_o,
    input  logic      tile_ready_i,
    output car_tile_t tile_o,
    output logic      busy_o
);

  `include "car_assert.svh"

  // INPUT SKID BUFFER
  logic     in_valid_q;
  car_tri_t in_q;
  logic     skid_valid_q;
  car_tri_t skid_q;
  logic     in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!in_valid_q || in_ready) begin
      in_valid_q   <= skid_valid_q || tri_valid_i;
      skid_valid_q <= 1'b0;
    end else if (tri_valid_i && !skid_valid_q) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!in_valid_q || in_ready) begin
      if (skid_valid_q) begin
        in_q <= skid_q;
      end else if (tri_valid_i) begin
        in_q <= tri_i;
      end
    end else if (tri_valid_i && !skid_valid_q) begin
      skid_q <= tri_i;
    end
  end

  assign tri_ready_o = !skid_valid_q;

  // CORNER OFFSETS
  logic              start_valid;
  logic              start_ready;
  car_coarse_start_t start;
  logic              prep_busy;

  car_coarse_prep u_prep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tri_valid_i  (in_valid_q),
      .tri_ready_o  (in_ready),
      .tri_i        (in_q),
      .start_valid_o(start_valid),
      .start_ready_i(start_ready),
      .start_o      (start),
      .busy_o       (prep_busy)
  );

  // WALK
  logic              advance;
  logic              visit_valid;
  car_coarse_visit_t visit;
  logic              walk_busy;

  car_coarse_walk u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_i      (start),
      .advance_i    (advance),
      .visit_valid_o(visit_valid),
      .visit_o      (visit),
      .busy_o       (walk_busy)
  );

  // TILE TESTS
  logic             cand_valid;
  car_coarse_cand_t cand;
  logic             test_busy;

  car_coarse_test u_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .visit_valid_i(visit_valid),
      .visit_i      (visit),
      .cand_valid_o (cand_valid),
      .cand_o       (cand),
      .busy_o       (test_busy)
  );

  // HOLD ONE ITEM BACK
  // A sent tile waits here until the next sent tile or the end of its triangle shows whether it
  // is the last. Tokens and end items pass through the same register to keep the order.
  logic      hold_valid_q;
  logic      hold_final_q;  // last flag known, free to leave
  car_tile_t hold_q;
  logic      any_sent_q;  // the open triangle has a tile in hold or beyond

  logic      new_item;
  logic      mark_last;
  car_tile_t new_tile;
  logic      new_final;
  logic      emit;
  logic      out_free;

  always_comb begin
    new_item  = 1'b0;
    mark_last = 1'b0;
    new_tile  = cand.tile;
    new_final = 1'b1;
    if (cand_valid) begin
      if (cand.tile.kind != CarItemPrim) begin
        new_item = 1'b1;
      end else if (cand.sent) begin
        new_item      = 1'b1;
        new_final     = cand.tri_last;
        new_tile.last = cand.tri_last;
      end else if (cand.tri_last && !any_sent_q) begin
        new_item      = 1'b1;
        new_tile      = '0;
        new_tile.kind = CarItemEnd;
        new_tile.slot = cand.tile.slot;
      end else if (cand.tri_last) begin
        mark_last = 1'b1;
      end
    end
  end

  assign out_free = !tile_valid_o || tile_ready_i;
  assign emit     = hold_valid_q && (hold_final_q || new_item);
  assign advance  = out_free || !emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_final_q <= 1'b0;
      any_sent_q   <= 1'b0;
    end else if (advance) begin
      if (new_item) begin
        hold_valid_q <= 1'b1;
        hold_final_q <= new_final;
      end else if (mark_last) begin
        hold_final_q <= 1'b1;
      end else if (emit) begin
        hold_valid_q <= 1'b0;
      end
      if (cand_valid) begin
        if (cand.tile.kind != CarItemPrim || cand.tri_last) begin
          any_sent_q <= 1'b0;
        end else if (cand.sent) begin
          any_sent_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (new_item) begin
        hold_q <= new_tile;
      end else if (mark_last) begin
        hold_q.last <= 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  logic      out_valid_q;
  car_tile_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && emit) begin
      out_q <= hold_q;
    end
  end

  assign tile_valid_o = out_valid_q;
  assign tile_o = out_q;
  assign busy_o       = in_valid_q || skid_valid_q || prep_busy || walk_busy || test_busy ||
      hold_valid_q || out_valid_q;

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(tri_ready_known_a, tri_ready_o)
  `CAR_ASSERT_KNOWN(tile_valid_known_a, tile_valid_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)
  `CAR_ASSERT(tile_known_a, tile_valid_o |-> !$isunknown(tile_o))
  `CAR_ASSERT(tri_held_a, tri_valid_i && !tri_ready_o |=> tri_valid_i && $stable(tri_i))
  `CAR_ASSERT(tri_kind_a, tri_valid_i |-> tri_i.kind inside {CarItemPrim, CarItemToken})
  `CAR_ASSERT(tile_held_a, tile_valid_o && !tile_ready_i |=> tile_valid_o && $stable(tile_o))
  `CAR_ASSERT(mark_needs_hold_a, cand_valid && mark_last |-> hold_valid_q && !hold_final_q)
  `CAR_ASSERT(no_skid_overrun_a, skid_valid_q |-> !(tri_valid_i && tri_ready_o))
  `CAR_COVER(backpressure_c, tile_valid_o && !tile_ready_i)
  `CAR_COVER(end_item_c, tile_valid_o && tile_ready_i && tile_o.kind == CarItemEnd)

`ifndef SYNTHESIS
  // Triangles in, last tiles and end items out
  int unsigned open_tris_q;
  logic        out_open_q;  // a tile of the current triangle has left without last
  logic        tri_opened;
  logic        tri_closed;

  assign tri_opened = tri_valid_i && tri_ready_o && tri_i.kind == CarItemPrim;
  assign tri_closed = tile_valid_o && tile_ready_i &&
      (tile_o.kind == CarItemEnd || (tile_o.kind == CarItemPrim && tile_o.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_tris_q <= 0;
      out_open_q  <= 1'b0;
    end else begin
      open_tris_q <= open_tris_q + (tri_opened ? 1 : 0) - (tri_closed ? 1 : 0);
      if (tile_valid_o && tile_ready_i && tile_o.kind == CarItemPrim) begin
        out_open_q <= !tile_o.last;
      end
    end
  end

  `CAR_ASSERT(last_has_triangle_a, tri_closed |-> open_tris_q != 0)
  `CAR_ASSERT(no_open_at_boundary_a, tile_valid_o && tile_o.kind != CarItemPrim |-> !out_open_q)
  `CAR_ASSERT(idle_closed_a, !busy_o |-> open_tris_q == 0 && !out_open_q)
`endif

endmodule
