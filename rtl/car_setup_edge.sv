// Edge functions, area, orientation, pixel box and first-tile edge values of one triangle.
module car_setup_edge
  import car_pkg::*;
#(
    parameter int unsigned Stages = 8,
    parameter int unsigned ClipW  = 17
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       adv_i,        // every stage moves on
    input  logic          [Stages-1:0] stage_i,      // a triangle sits in stage s
    // Vertices and clip rectangle, held for stages 0 to 2
    input  car_fix_t      [       2:0] x_i,
    input  car_fix_t      [       2:0] y_i,
    input  logic signed   [ ClipW-1:0] clip_x0_i,
    input  logic signed   [ ClipW-1:0] clip_x1_i,
    input  logic signed   [ ClipW-1:0] clip_y0_i,
    input  logic signed   [ ClipW-1:0] clip_y1_i,
    // Culling inputs, valid in stages 6 and 7
    output logic                       area_zero_o,
    output logic                       area_neg_o,
    output logic                       empty_o,
    // Oriented results, valid in stage 7
    output car_ab_t       [       2:0] alpha_o,
    output car_ab_t       [       2:0] beta_o,
    output car_gamma_t    [       2:0] gamma_o,
    output car_edge_t     [       2:0] e_o,
    output car_edge_t                  area2_o,
    output logic          [       2:0] top_left_o,
    output car_tile_box_t              tiles_o
);

  `include "car_assert.svh"

  localparam int unsigned HalfW = CarFixW / 2;  // multiplier split
  localparam int unsigned PpHiW = CarFixW + HalfW;
  localparam int unsigned PpLoW = CarFixW + HalfW + 1;
  localparam int unsigned BoxW = CarFixW - CarSubpixBits;
  localparam int unsigned EmulW = CarAbW + CarTileW + 1;
  localparam int unsigned TileExp = CarTileShift + CarSubpixBits;  // tile origin is 2048 tx

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic signed [EmulW-1:0] emul_t;

  typedef struct packed {
    logic signed [PpHiW-1:0] hi;
    logic signed [PpLoW-1:0] lo;
  } pp_t;

  // Values handed from group to group; each group register serves three stages
  typedef struct packed {
    car_ab_t [2:0]    alpha;
    car_ab_t [2:0]    beta;
    car_tile_box_t    tiles;
    logic             empty;
    car_gamma_t [2:0] gamma;
    car_edge_t [2:0]  e;
    car_edge_t        area;
  } geom_t;

  // Signed 24 by 24 product as two 24 by 12 partial products
  function automatic pp_t partial(car_fix_t a, car_fix_t b);
    pp_t pp;
    pp.hi = a * signed'(b[CarFixW-1:HalfW]);
    pp.lo = a * signed'({1'b0, b[HalfW-1:0]});
    return pp;
  endfunction

  function automatic car_gamma_t combine(pp_t pp);
    car_gamma_t hi;
    car_gamma_t lo;
    hi = car_gamma_t'(pp.hi);
    lo = car_gamma_t'(pp.lo);
    return (hi <<< HalfW) + lo;
  endfunction

  function automatic clip_t max_clip(clip_t a, clip_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic clip_t min_clip(clip_t a, clip_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic car_edge_t edge_at_tile(emul_t sum, car_gamma_t gamma);
    car_edge_t shifted;
    car_edge_t offset;
    shifted = car_edge_t'(sum);
    offset  = car_edge_t'(gamma);
    return (shifted <<< TileExp) + offset;
  endfunction

  // STAGE 0: COEFFICIENTS AND BOX
  car_ab_t     [     2:0] alpha_0;
  car_ab_t     [     2:0] beta_0;
  logic signed [BoxW-1:0] box_x0;
  logic signed [BoxW-1:0] box_x1;
  logic signed [BoxW-1:0] box_y0;
  logic signed [BoxW-1:0] box_y1;
  car_fix_t               min_x;
  car_fix_t               max_x;
  car_fix_t               min_y;
  car_fix_t               max_y;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      alpha_0[i] = car_ab_t'(y_i[(i+1)%3]) - car_ab_t'(y_i[(i+2)%3]);
      beta_0[i]  = car_ab_t'(x_i[(i+2)%3]) - car_ab_t'(x_i[(i+1)%3]);
    end
    min_x = x_i[0];
    max_x = x_i[0];
    min_y = y_i[0];
    max_y = y_i[0];
    for (int i = 1; i < 3; i++) begin
      if (x_i[i] < min_x) min_x = x_i[i];
      if (x_i[i] > max_x) max_x = x_i[i];
      if (y_i[i] < min_y) min_y = y_i[i];
      if (y_i[i] > max_y) max_y = y_i[i];
    end
  end

  logic signed [BoxW-1:0] box_q   [4];
  car_ab_t     [     2:0] alpha_q;
  car_ab_t     [     2:0] beta_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[0]) begin
      alpha_q  <= alpha_0;
      beta_q   <= beta_0;
      box_q[0] <= BoxW'(min_x >>> CarSubpixBits);
      box_q[1] <= BoxW'(max_x >>> CarSubpixBits);
      box_q[2] <= BoxW'(min_y >>> CarSubpixBits);
      box_q[3] <= BoxW'(max_y >>> CarSubpixBits);
    end
  end

  assign box_x0 = box_q[0];
  assign box_x1 = box_q[1];
  assign box_y0 = box_q[2];
  assign box_y1 = box_q[3];

  // GAMMA PRODUCTS, STAGES 0 TO 2
  // Stage i forms the two products of gamma_i, so two multipliers serve the whole triangle.
  car_fix_t   mul_a [2];
  car_fix_t   mul_b [2];
  pp_t        pp_q  [2];
  car_gamma_t prod_q[2];

  always_comb begin
    unique case (1'b1)
      stage_i[1]: begin
        mul_a[0] = x_i[2];
        mul_b[0] = y_i[0];
        mul_a[1] = x_i[0];
        mul_b[1] = y_i[2];
      end
      stage_i[2]: begin
        mul_a[0] = x_i[0];
        mul_b[0] = y_i[1];
        mul_a[1] = x_i[1];
        mul_b[1] = y_i[0];
      end
      default: begin
        mul_a[0] = x_i[1];
        mul_b[0] = y_i[2];
        mul_a[1] = x_i[2];
        mul_b[1] = y_i[1];
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && |stage_i[2:0]) begin
      pp_q[0] <= partial(mul_a[0], mul_b[0]);
      pp_q[1] <= partial(mul_a[1], mul_b[1]);
    end
    if (adv_i && |stage_i[3:1]) begin
      prod_q[0] <= combine(pp_q[0]);
      prod_q[1] <= combine(pp_q[1]);
    end
  end

  car_gamma_t gamma_new;
  assign gamma_new = prod_q[0] - prod_q[1];

  // STAGE 1: BOX AGAINST CLIP
  clip_t         inter_x0;
  clip_t         inter_x1;
  clip_t         inter_y0;
  clip_t         inter_y1;
  car_tile_box_t tiles_q;
  logic          empty_q;

  always_comb begin
    inter_x0 = max_clip(clip_t'(box_x0), clip_x0_i);
    inter_x1 = min_clip(clip_t'(box_x1), clip_x1_i);
    inter_y0 = max_clip(clip_t'(box_y0), clip_y0_i);
    inter_y1 = min_clip(clip_t'(box_y1), clip_y1_i);
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[1]) begin
      empty_q    <= (inter_x0 > inter_x1) || (inter_y0 > inter_y1);
      tiles_q.x0 <= inter_x0[CarTileShift+:CarTileW];
      tiles_q.x1 <= inter_x1[CarTileShift+:CarTileW];
      tiles_q.y0 <= inter_y0[CarTileShift+:CarTileW];
      tiles_q.y1 <= inter_y1[CarTileShift+:CarTileW];
    end
  end

  // FIRST-TILE PRODUCTS, STAGES 2 TO 4
  geom_t           mid_q;  // stages 3 to 5
  geom_t           late_q;  // stages 6 and 7
  car_ab_t         e_alpha;
  car_ab_t         e_beta;
  car_tile_coord_t e_tx;
  car_tile_coord_t e_ty;
  emul_t           emul_q                    [2];
  emul_t           esum_q;

  always_comb begin
    unique case (1'b1)
      stage_i[3]: begin
        e_alpha = mid_q.alpha[1];
        e_beta  = mid_q.beta[1];
        e_tx    = mid_q.tiles.x0;
        e_ty    = mid_q.tiles.y0;
      end
      stage_i[4]: begin
        e_alpha = mid_q.alpha[2];
        e_beta  = mid_q.beta[2];
        e_tx    = mid_q.tiles.x0;
        e_ty    = mid_q.tiles.y0;
      end
      default: begin
        e_alpha = alpha_q[0];
        e_beta  = beta_q[0];
        e_tx    = tiles_q.x0;
        e_ty    = tiles_q.y0;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && |stage_i[4:2]) begin
      emul_q[0] <= e_alpha * signed'({1'b0, e_tx});
      emul_q[1] <= e_beta * signed'({1'b0, e_ty});
    end
    if (adv_i && |stage_i[5:3]) begin
      esum_q <= emul_q[0] + emul_q[1];
    end
  end

  // GROUP REGISTERS
  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[2]) begin
      mid_q          <= '0;
      mid_q.alpha    <= alpha_q;
      mid_q.beta     <= beta_q;
      mid_q.tiles    <= tiles_q;
      mid_q.empty    <= empty_q;
      mid_q.gamma[0] <= gamma_new;
    end
    if (adv_i && stage_i[3]) begin
      mid_q.gamma[1] <= gamma_new;
    end
    if (adv_i && stage_i[4]) begin
      mid_q.gamma[2] <= gamma_new;
      mid_q.e[0]     <= edge_at_tile(esum_q, mid_q.gamma[0]);
      mid_q.area     <= car_edge_t'(mid_q.gamma[0]) + car_edge_t'(mid_q.gamma[1]);
    end
    if (adv_i && stage_i[5]) begin
      late_q      <= mid_q;
      late_q.e[1] <= edge_at_tile(esum_q, mid_q.gamma[1]);
      late_q.area <= mid_q.area + car_edge_t'(mid_q.gamma[2]);
    end
    if (adv_i && stage_i[6]) begin
      late_q.e[2] <= edge_at_tile(esum_q, late_q.gamma[2]);
    end
  end

  // STAGES 6 AND 7: ORIENTATION
  logic flip;

  assign area_zero_o = late_q.area == '0;
  assign area_neg_o  = late_q.area[CarEdgeW-1];
  assign empty_o     = late_q.empty;
  assign flip        = area_neg_o;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      alpha_o[i] = flip ? -late_q.alpha[i] : late_q.alpha[i];
      beta_o[i]  = flip ? -late_q.beta[i] : late_q.beta[i];
      gamma_o[i] = flip ? -late_q.gamma[i] : late_q.gamma[i];
      e_o[i]     = flip ? -late_q.e[i] : late_q.e[i];
      // Top-left on the oriented values, read from the sign of the unoriented ones
      if (flip) begin
        top_left_o[i] = (late_q.alpha[i] < 0) || ((late_q.alpha[i] == 0) && (late_q.beta[i] < 0));
      end else begin
        top_left_o[i] = (late_q.alpha[i] > 0) || ((late_q.alpha[i] == 0) && (late_q.beta[i] > 0));
      end
    end
    area2_o = flip ? -late_q.area : late_q.area;
    tiles_o = late_q.tiles;
  end

  // ASSERTIONS
  for (genvar s = 0; s + 2 < Stages; s++) begin : g_spacing
    `CAR_ASSERT(TriangleSpacing, $onehot0(stage_i[s+:3]))
  end

  `CAR_ASSERT(CullInputsKnown, stage_i[6] |-> !$isunknown({area_zero_o, area_neg_o, empty_o}))
  `CAR_ASSERT(ResultKnown, stage_i[7] |-> !$isunknown({alpha_o, beta_o, gamma_o, e_o, area2_o}))

endmodule
