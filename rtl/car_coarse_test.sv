// Accept and quad tests of each visited tile, and its exact edge values.
module car_coarse_test
  import car_pkg::*;
  import car_coarse_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              advance_i,
    input  logic              visit_valid_i,
    input  car_coarse_visit_t visit_i,
    output logic              cand_valid_o,
    output car_coarse_cand_t  cand_o,
    output logic              busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Quads = CarQuadDim * CarQuadDim;

  localparam int unsigned TopW = CarEdgeW - CarSatW + 1;  // bits of F that the range check reads

  function automatic car_test_t test_sum(car_test_t a, car_test_t b, car_test_t c);
    car_wide_csa_t terms;
    terms = car_wide_csa(car_wide_t'(a), car_wide_t'(b), car_wide_t'(c));
    return car_test_t'(car_wide_sum(terms.sum, terms.carry, 1'b0));
  endfunction

  logic             eval_valid_q;
  car_coarse_eval_t eval_d;
  car_coarse_eval_t eval_q;
  logic             cand_valid_q;
  car_coarse_cand_t cand_d;
  car_coarse_cand_t cand_q;

  // EDGE VALUES AND ROW TESTS
  // The range check of F runs beside the adds and picks the clamp afterwards. An out-of-range F
  // gives the clamp itself rather than clamp plus offset, which has the same sign at every later
  // test because each offset is below 2^36. The held carry of F enters each sum as a third term,
  // and the range check allows for it rippling into the bits that it reads.
  always_comb begin
    car_walk_f_t            f;
    logic                   negative;
    logic        [TopW-1:0] top;
    logic                   ripple;
    logic                   in_range;
    car_test_t              f_low;
    car_test_t              f_carry;
    car_test_t              f_clamp;
    car_test_t              accept_value;
    car_test_t              quad_value;
    car_edge_t              to_edge;

    eval_d.ctx      = visit_i.ctx;
    eval_d.tile_x   = visit_i.tile_x;
    eval_d.tile_y   = visit_i.tile_y;
    eval_d.reject   = visit_i.reject;
    eval_d.tri_last = visit_i.tri_last;
    for (int i = 0; i < 3; i++) begin
      f = visit_i.f[i];
      negative = car_walk_f_negative(f.high, f.carry);
      top = f.high[CarEdgeHighW-1-:TopW];
      ripple = f.carry && (&f.high[CarEdgeHighW-TopW-1:0]);
      in_range = ripple ? (top == '1) || (top == TopW'('1 - 1)) : car_edge_in_range(top);
      f_low = {f.high[CarTestW-CarEdgeLowW-1:0], f.low};
      f_carry = car_test_t'(f.carry) << CarEdgeLowW;
      f_clamp = car_test_t'(car_edge_clamp(negative));
      accept_value = test_sum(f_low, f_carry, car_test_t'(visit_i.k.to_accept[i]));
      eval_d.accept_edge[i] = in_range ? !accept_value[CarTestW-1] : !negative;
      to_edge = car_edge_t'(visit_i.k.to_edge[i]);
      eval_d.e_low[i] = {1'b0, f.low} + {1'b0, to_edge[CarEdgeLowW-1:0]};
      eval_d.f_high[i] = f.high;
      eval_d.f_carry[i] = f.carry;
      eval_d.edge_high[i] = to_edge[CarEdgeW-1:CarEdgeLowW];
      eval_d.ahat[i] = car_acc_fold(visit_i.acc[i]);
      for (int qy = 0; qy < CarQuadDim; qy++) begin
        quad_value = test_sum(f_low, f_carry, car_test_t'(visit_i.k.to_quad[i][qy]));
        eval_d.quad_row[i][qy] = in_range ? quad_value : f_clamp;
      end
    end
  end

  // QUAD TESTS
  logic [Quads-1:0] quad_pass;
  logic             accept;

  always_comb begin
    car_wide_t     alpha_w;
    car_wide_csa_t quad_terms;
    car_wide_t     quad_value;

    quad_pass = '1;
    for (int i = 0; i < 3; i++) begin
      alpha_w = car_wide_t'(eval_q.ctx.alpha[i]);
      for (int qy = 0; qy < CarQuadDim; qy++) begin
        for (int qx = 0; qx < CarQuadDim; qx++) begin
          quad_terms = car_wide_csa(
            car_wide_t'(eval_q.quad_row[i][qy]),
            (qx % 2 == 1) ? (alpha_w <<< CarQuadStep) : '0,
            (qx >= 2) ? (alpha_w <<< (CarQuadStep + 1)) : '0
          );
          quad_value = car_wide_sum(quad_terms.sum, quad_terms.carry, 1'b0);
          if (quad_value[CarWideW-1]) begin
            quad_pass[CarQuadDim*qy+qx] = 1'b0;
          end
        end
      end
    end
    accept = !eval_q.reject && (&eval_q.accept_edge);
  end

  // TILE ITEM
  // Token items leave with zero payload so that no stale triangle fields reach fine.
  always_comb begin
    cand_d.tile      = '0;
    cand_d.tile.kind = eval_q.ctx.kind;
    cand_d.tile.slot = eval_q.ctx.slot;
    cand_d.sent      = 1'b0;
    cand_d.tri_last  = eval_q.tri_last;
    if (eval_q.ctx.kind == CarItemPrim) begin
      cand_d.sent           = !eval_q.reject && (quad_pass != '0);
      cand_d.tile.accept    = accept;
      cand_d.tile.quad_mask = accept ? '1 : quad_pass;
      cand_d.tile.tile_x    = eval_q.tile_x;
      cand_d.tile.tile_y    = eval_q.tile_y;
      for (int i = 0; i < 3; i++) begin
        cand_d.tile.e[i] = {
          eval_q.f_high[i] + eval_q.edge_high[i] + CarEdgeHighW'(eval_q.f_carry[i]) +
              CarEdgeHighW'(eval_q.e_low[i][CarEdgeLowW]),
          eval_q.e_low[i][CarEdgeLowW-1:0]
        };
      end
      for (int i = 0; i < 3; i++) begin
        cand_d.tile.ahat[i] = car_acc_finish(eval_q.ahat[i]);
      end
      cand_d.tile.alpha    = eval_q.ctx.alpha;
      cand_d.tile.beta     = eval_q.ctx.beta;
      cand_d.tile.walpha   = eval_q.ctx.walpha;
      cand_d.tile.wbeta    = eval_q.ctx.wbeta;
      cand_d.tile.top_left = eval_q.ctx.top_left;
      cand_d.tile.clip     = eval_q.ctx.clip;
      cand_d.tile.msaa4x   = eval_q.ctx.msaa4x;
      cand_d.tile.pattern  = eval_q.ctx.pattern;
      cand_d.tile.nuv      = eval_q.ctx.nuv;
    end
  end

  // VALIDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= 1'b0;
      cand_valid_q <= 1'b0;
    end else if (advance_i) begin
      eval_valid_q <= visit_valid_i;
      cand_valid_q <= eval_valid_q;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (advance_i && visit_valid_i) begin
      eval_q <= eval_d;
    end
    if (advance_i && eval_valid_q) begin
      cand_q <= cand_d;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_o       = cand_q;
  assign busy_o       = eval_valid_q || cand_valid_q;

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(cand_valid_known_a, cand_valid_q)
  `CAR_ASSERT(accept_not_rejected_a, cand_valid_q && cand_q.tile.accept |-> cand_q.sent)
  `CAR_COVER(
      mask_empty_c,
      eval_valid_q && advance_i && eval_q.ctx.kind == CarItemPrim && !eval_q.reject && quad_pass == '0)

endmodule
