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
    input  logic                       entry_i,      // a triangle enters stage 0
    input  logic          [Stages-1:0] stage_i,      // a triangle sits in stage s
    input  car_fix_t      [       2:0] x_i,          // with entry_i
    input  car_fix_t      [       2:0] y_i,
    input  logic signed   [ ClipW-1:0] clip_x0_i,    // stages 0 to 2
    input  logic signed   [ ClipW-1:0] clip_x1_i,
    input  logic signed   [ ClipW-1:0] clip_y0_i,
    input  logic signed   [ ClipW-1:0] clip_y1_i,
    output logic                       area_zero_o,  // stages 6 and 7
    output logic                       area_neg_o,
    output logic                       empty_o,
    output car_ab_t       [       2:0] alpha_o,      // stage 7, oriented
    output car_ab_t       [       2:0] beta_o,
    output car_gamma_t    [       2:0] gamma_o,
    output car_edge_t     [       2:0] e_o,
    output car_edge_t                  area2_o,
    output logic          [       2:0] top_left_o,
    output car_tile_box_t              tiles_o
);

  `include "car_assert.svh"

  localparam int unsigned Digits = 3;  // multiplier split
  localparam int unsigned DigitW = CarFixW / Digits;
  localparam int unsigned BoxW = CarFixW - CarSubpixBits;
  localparam int unsigned TileExp = CarTileShift + CarSubpixBits;  // tile origin is 2048 tx
  localparam int unsigned Window = 3;  // closest spacing of two triangles, in stages
  localparam int unsigned ProductRows = 5;
  localparam int unsigned GammaRows = 2 * ProductRows + 1;
  localparam int unsigned EmulRows = 2 * CarTileW;  // one per tile coordinate bit
  localparam int unsigned GammaCarryLow = 2;
  localparam int unsigned ECarryLow = TileExp + 4;

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic signed [BoxW-1:0] box_coord_t;

  // Nine partial products of a 24 by 24 product, named by the digits of the two operands.
  // The top digit of each operand is signed and the others are not. A piece of two low digits
  // is never negative, and the top piece lands at bit 32, where gamma keeps 16 bits of it, so
  // these five are held without a sign bit.
  typedef logic signed [DigitW:0] digit_t;
  typedef logic signed [2*DigitW:0] piece_t;
  typedef logic [2*DigitW-1:0] low_piece_t;

  typedef struct packed {
    low_piece_t p22;
    piece_t     p21;
    piece_t     p20;
    piece_t     p12;
    low_piece_t p11;
    low_piece_t p10;
    piece_t     p02;
    low_piece_t p01;
    low_piece_t p00;
  } pp_t;

  typedef struct packed {
    logic [CarEdgeW-1:0] sum;
    logic [CarEdgeW-1:0] carry;
  } csa_t;

  // Gamma in carry-save form. Its two low carry bits are zero, because the reduction tree shifts
  // every carry at least two places, so they are not held.
  typedef struct packed {
    logic [CarGammaW-1:0]             sum_row;
    logic [CarGammaW-1:GammaCarryLow] carry_row;
  } gamma_csa_t;

  // First-tile sum before gamma. The rows start at bit TileExp, and the tree shifts every carry
  // four more places, so the low bits are zero and are not held.
  typedef struct packed {
    logic [CarEdgeW-1:TileExp]   sum_row;
    logic [CarEdgeW-1:ECarryLow] carry_row;
  } e_part_t;

  // E with gamma added, whose carries start one place above the rows
  typedef struct packed {
    logic [CarEdgeW-1:0]         sum_row;
    logic [CarEdgeW-1:TileExp+1] carry_row;
  } e_csa_t;

  typedef struct packed {
    car_fix_t a;
    car_fix_t b;
  } operands_t;

  // Values handed from group to group, each group register serving three stages. The middle
  // group holds only the first E, and the late group takes the other two from the adder.
  typedef struct packed {
    car_ab_t [2:0]    alpha;
    car_ab_t [2:0]    beta;
    car_tile_box_t    tiles;
    logic             empty;
    car_gamma_t [2:0] gamma;
    car_edge_t        e0;
    car_edge_t        area;
  } mid_t;

  typedef struct packed {
    car_ab_t [2:0]    alpha;
    car_ab_t [2:0]    beta;
    car_tile_box_t    tiles;
    logic             empty;
    car_gamma_t [2:0] gamma;
    car_edge_t [2:0]  e;
    car_edge_t        area;
  } late_t;

  function automatic digit_t digit(car_fix_t value, int unsigned k);
    if (k == Digits - 1) begin
      return digit_t'($signed(value[CarFixW-1-:DigitW]));
    end
    return {1'b0, value[k*DigitW+:DigitW]};
  endfunction

  // Pieces of 8 by 8 bits, because a 12 by 12 piece was mapped to an array multiplier that left
  // no margin at the clock
  function automatic piece_t digit_product(car_fix_t a, car_fix_t b, int unsigned i,
                                           int unsigned j);
    return piece_t'(digit(a, i) * digit(b, j));
  endfunction

  function automatic pp_t partial(car_fix_t a, car_fix_t b);
    pp_t pp;
    pp.p22 = low_piece_t'(digit_product(a, b, 2, 2));
    pp.p21 = digit_product(a, b, 2, 1);
    pp.p20 = digit_product(a, b, 2, 0);
    pp.p12 = digit_product(a, b, 1, 2);
    pp.p11 = low_piece_t'(digit_product(a, b, 1, 1));
    pp.p10 = low_piece_t'(digit_product(a, b, 1, 0));
    pp.p02 = digit_product(a, b, 0, 2);
    pp.p01 = low_piece_t'(digit_product(a, b, 0, 1));
    pp.p00 = low_piece_t'(digit_product(a, b, 0, 0));
    return pp;
  endfunction

  function automatic logic [CarGammaW-1:0] place(piece_t piece, int unsigned shift);
    return CarGammaW'(piece) << shift;
  endfunction

  function automatic logic [CarGammaW-1:0] place_low(low_piece_t piece, int unsigned shift);
    return CarGammaW'(piece) << shift;
  endfunction

  // Five rows of one product. Pieces of two low digits are never negative and are shorter than
  // the gap above them, so they share a row with a higher piece.
  function automatic logic [ProductRows-1:0][CarGammaW-1:0] product_rows(pp_t pp);
    logic [ProductRows-1:0][CarGammaW-1:0] rows;
    rows[0] = place_low(pp.p22, 4 * DigitW) | place_low(pp.p11, 2 * DigitW) | place_low(pp.p00, 0);
    rows[1] = place(pp.p21, 3 * DigitW) | place_low(pp.p10, DigitW);
    rows[2] = place(pp.p12, 3 * DigitW) | place_low(pp.p01, DigitW);
    rows[3] = place(pp.p20, 2 * DigitW);
    rows[4] = place(pp.p02, 2 * DigitW);
    return rows;
  endfunction

  // 3:2 compressor
  function automatic csa_t compress(logic [CarEdgeW-1:0] a, logic [CarEdgeW-1:0] b,
                                    logic [CarEdgeW-1:0] c);
    csa_t out;
    out.sum   = a ^ b ^ c;
    out.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  function automatic logic [CarEdgeW-1:0] segment_add(logic [CarEdgeW-1:0] a,
                                                      logic [CarEdgeW-1:0] b);
    return CarEdgeW'(car_segment_add(CarSegAddW'(a), CarSegAddW'(b)));
  endfunction

  // Negate when flip is set, as an XOR and an add of flip in segments. A plain negate of 50 bits
  // behind the flip select left too little margin in the whole design.
  function automatic logic [CarEdgeW-1:0] orient(logic [CarEdgeW-1:0] value, logic flip);
    return segment_add(value ^ {CarEdgeW{flip}}, CarEdgeW'(flip));
  endfunction

  function automatic box_coord_t min3(box_coord_t [2:0] v);
    logic first_below_second;
    logic first_below_third;
    logic second_below_third;
    first_below_second = v[0] < v[1];
    first_below_third  = v[0] < v[2];
    second_below_third = v[1] < v[2];
    if (first_below_second && first_below_third) begin
      return v[0];
    end else if (!first_below_second && second_below_third) begin
      return v[1];
    end
    return v[2];
  endfunction

  function automatic box_coord_t max3(box_coord_t [2:0] v);
    logic first_above_second;
    logic first_above_third;
    logic second_above_third;
    first_above_second = v[0] > v[1];
    first_above_third  = v[0] > v[2];
    second_above_third = v[1] > v[2];
    if (first_above_second && first_above_third) begin
      return v[0];
    end else if (!first_above_second && second_above_third) begin
      return v[1];
    end
    return v[2];
  endfunction

  function automatic clip_t max_clip(clip_t a, clip_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic clip_t min_clip(clip_t a, clip_t b);
    return (a < b) ? a : b;
  endfunction

  // MULTIPLIER SELECTS
  // Stages 0 and 1, 2 and 3, 4 and 5 share their operand selects and never hold two triangles
  // at once. The later stage of each pair is masked by the earlier, which changes nothing after
  // reset but keeps the unique selects one-hot on the random state a simulation starts from.
  logic [5:0] select;

  always_comb begin
    select = stage_i[5:0];
    for (int pair = 0; pair < 3; pair++) begin
      select[2*pair+1] = stage_i[2*pair+1] && !stage_i[2*pair];
    end
  end

  // VERTICES, STAGES 0 TO 2
  car_fix_t [2:0] x_q;
  car_fix_t [2:0] y_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && entry_i) begin
      x_q <= x_i;
      y_q <= y_i;
    end
  end

  // STAGE 0: COEFFICIENTS AND BOX
  // The box is taken over pixel coordinates, with the three comparisons side by side.
  car_ab_t [2:0] alpha_0;
  car_ab_t [2:0] beta_0;
  box_coord_t [2:0] pixel_x;
  box_coord_t [2:0] pixel_y;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      alpha_0[i] = car_ab_t'(y_q[(i+1)%3]) - car_ab_t'(y_q[(i+2)%3]);
      beta_0[i]  = car_ab_t'(x_q[(i+2)%3]) - car_ab_t'(x_q[(i+1)%3]);
      pixel_x[i] = box_coord_t'(x_q[i] >>> CarSubpixBits);
      pixel_y[i] = box_coord_t'(y_q[i] >>> CarSubpixBits);
    end
  end

  box_coord_t       box_x0_q;
  box_coord_t       box_x1_q;
  box_coord_t       box_y0_q;
  box_coord_t       box_y1_q;
  car_ab_t    [2:0] alpha_q;
  car_ab_t    [2:0] beta_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[0]) begin
      alpha_q  <= alpha_0;
      beta_q   <= beta_0;
      box_x0_q <= min3(pixel_x);
      box_x1_q <= max3(pixel_x);
      box_y0_q <= min3(pixel_y);
      box_y1_q <= max3(pixel_y);
    end
  end

  // GAMMA, STAGES 0 TO 4
  // Stage i multiplies the operands of gamma_i, registered one stage ahead (the first pair on
  // entry). Stage i + 1 compresses both products and the subtraction to two rows, and stage
  // i + 2 adds them.
  operands_t                                 op_d        [2];
  operands_t                                 op_q        [2];
  pp_t                                       pp_q        [2];
  logic       [GammaRows-1:0][CarGammaW-1:0] gamma_rows;
  logic       [CarGammaW-1:0]                gamma_sum;
  logic       [CarGammaW-1:0]                gamma_carry;
  gamma_csa_t                                gamma_q;
  car_gamma_t                                gamma_new;

  always_comb begin
    unique case (1'b1)
      select[0]: begin
        op_d[0] = '{a: x_q[2], b: y_q[0]};
        op_d[1] = '{a: x_q[0], b: y_q[2]};
      end
      select[1]: begin
        op_d[0] = '{a: x_q[0], b: y_q[1]};
        op_d[1] = '{a: x_q[1], b: y_q[0]};
      end
      default: begin
        op_d[0] = '{a: x_i[1], b: y_i[2]};
        op_d[1] = '{a: x_i[2], b: y_i[1]};
      end
    endcase
  end

  // The second product is subtracted as its inverted rows plus one for each row.
  always_comb begin
    logic [ProductRows-1:0][CarGammaW-1:0] first_rows;
    logic [ProductRows-1:0][CarGammaW-1:0] second_rows;
    first_rows  = product_rows(pp_q[0]);
    second_rows = product_rows(pp_q[1]);
    for (int r = 0; r < ProductRows; r++) begin
      gamma_rows[r]             = first_rows[r];
      gamma_rows[ProductRows+r] = ~second_rows[r];
    end
    gamma_rows[2*ProductRows] = CarGammaW'(ProductRows);
  end

  car_setup_weight_csa #(
      .Rows (GammaRows),
      .Width(CarGammaW)
  ) u_gamma_csa (
      .rows_i (gamma_rows),
      .sum_o  (gamma_sum),
      .carry_o(gamma_carry)
  );

  always_ff @(posedge clk_i) begin
    if (adv_i && (entry_i || (|stage_i[1:0]))) begin
      op_q <= op_d;
    end
    if (adv_i && (|stage_i[2:0])) begin
      pp_q[0] <= partial(op_q[0].a, op_q[0].b);
      pp_q[1] <= partial(op_q[1].a, op_q[1].b);
    end
    if (adv_i && (|stage_i[3:1])) begin
      gamma_q <= '{sum_row: gamma_sum, carry_row: gamma_carry[CarGammaW-1:GammaCarryLow]};
    end
  end

  assign gamma_new = car_gamma_t'(segment_add(
      CarEdgeW'(gamma_q.sum_row), CarEdgeW'({gamma_q.carry_row, GammaCarryLow'(0)})
  ));

  // STAGE 1: BOX AGAINST CLIP
  clip_t         inter_x0;
  clip_t         inter_x1;
  clip_t         inter_y0;
  clip_t         inter_y1;
  car_tile_box_t tiles_q;  // stages 2 to 4
  logic          empty_q;

  always_comb begin
    inter_x0 = max_clip(clip_t'(box_x0_q), clip_x0_i);
    inter_x1 = min_clip(clip_t'(box_x1_q), clip_x1_i);
    inter_y0 = max_clip(clip_t'(box_y0_q), clip_y0_i);
    inter_y1 = min_clip(clip_t'(box_y1_q), clip_y1_i);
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

  // FIRST-TILE VALUES, STAGES 2 TO 6
  // E_i = 2048 (alpha_i x0 + beta_i y0) + gamma_i. Stage 2 + i reduces one row per tile
  // coordinate bit, with alpha_i and beta_i registered a stage ahead. Stage 3 + i adds gamma_i
  // in carry-save form, and stage 4 + i resolves the sum.
  mid_t                                    mid_q;  // stages 3 to 5
  late_t                                   late_q;  // stages 6 and 7
  car_ab_t                                 e_alpha_d;
  car_ab_t                                 e_beta_d;
  car_ab_t                                 e_alpha_q;
  car_ab_t                                 e_beta_q;
  logic       [EmulRows-1:0][CarEdgeW-1:0] e_rows;
  logic       [CarEdgeW-1:0]               e_part_sum;
  logic       [CarEdgeW-1:0]               e_part_carry;
  e_part_t                                 e_part_q;
  car_gamma_t                              e_gamma;
  e_csa_t                                  e_q;
  csa_t                                    e_full;
  logic       [CarEdgeW-1:0]               e_full_carry;
  car_edge_t                               e_new;

  always_comb begin
    unique case (1'b1)
      select[2]: begin
        e_alpha_d = alpha_q[1];
        e_beta_d  = beta_q[1];
      end
      select[3]: begin
        e_alpha_d = alpha_q[2];
        e_beta_d  = beta_q[2];
      end
      default: begin
        e_alpha_d = alpha_q[0];
        e_beta_d  = beta_q[0];
      end
    endcase
  end

  always_comb begin
    for (int k = 0; k < CarTileW; k++) begin
      e_rows[k] = tiles_q.x0[k] ? CarEdgeW'(e_alpha_q) << (TileExp + k) : '0;
      e_rows[CarTileW+k] = tiles_q.y0[k] ? CarEdgeW'(e_beta_q) << (TileExp + k) : '0;
    end
  end

  car_setup_weight_csa #(
      .Rows (EmulRows),
      .Width(CarEdgeW)
  ) u_e_csa (
      .rows_i (e_rows),
      .sum_o  (e_part_sum),
      .carry_o(e_part_carry)
  );

  always_comb begin
    unique case (1'b1)
      select[4]: e_gamma = mid_q.gamma[1];
      select[5]: e_gamma = mid_q.gamma[2];
      default:   e_gamma = mid_q.gamma[0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && (|stage_i[3:1])) begin
      e_alpha_q <= e_alpha_d;
      e_beta_q  <= e_beta_d;
    end
    if (adv_i && (|stage_i[4:2])) begin
      e_part_q <= '{
          sum_row: e_part_sum[CarEdgeW-1:TileExp],
          carry_row: e_part_carry[CarEdgeW-1:ECarryLow]
      };
    end
    if (adv_i && (|stage_i[5:3])) begin
      e_q <= '{sum_row: e_full.sum, carry_row: e_full_carry[CarEdgeW-1:TileExp+1]};
    end
  end

  assign e_full = compress(
      {e_part_q.sum_row, TileExp'(0)}, {e_part_q.carry_row, ECarryLow'(0)}, CarEdgeW'(e_gamma)
  );
  assign e_full_carry = e_full.carry;
  assign e_new = car_edge_t'(segment_add(e_q.sum_row, {e_q.carry_row, (TileExp + 1)'(0)}));

  // AREA
  car_edge_t area_first;
  car_edge_t area_all;

  assign area_first = segment_add(CarEdgeW'(mid_q.gamma[0]), CarEdgeW'(mid_q.gamma[1]));

  assign area_all   = segment_add(mid_q.area, CarEdgeW'(mid_q.gamma[2]));

  // GROUP REGISTERS
  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[2]) begin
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
      mid_q.e0       <= e_new;
      mid_q.area     <= area_first;
    end
    if (adv_i && stage_i[5]) begin
      late_q.alpha <= mid_q.alpha;
      late_q.beta  <= mid_q.beta;
      late_q.tiles <= mid_q.tiles;
      late_q.empty <= mid_q.empty;
      late_q.gamma <= mid_q.gamma;
      late_q.e[0]  <= mid_q.e0;
      late_q.e[1]  <= e_new;
      late_q.area  <= area_all;
    end
    if (adv_i && stage_i[6]) begin
      late_q.e[2] <= e_new;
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
      gamma_o[i] = car_gamma_t'(orient(CarEdgeW'(late_q.gamma[i]), flip));
      e_o[i]     = car_edge_t'(orient(late_q.e[i], flip));
      // Top-left of the oriented edge, read from the signs before orientation
      if (flip) begin
        top_left_o[i] = (late_q.alpha[i] < 0) || ((late_q.alpha[i] == 0) && (late_q.beta[i] < 0));
      end else begin
        top_left_o[i] = (late_q.alpha[i] > 0) || ((late_q.alpha[i] == 0) && (late_q.beta[i] > 0));
      end
    end
    area2_o = car_edge_t'(orient(late_q.area, flip));
    tiles_o = late_q.tiles;
  end

  // ASSERTIONS
  // The shared multipliers and the single-stage registers need the spacing.
  for (genvar s = 0; s + Window - 1 < Stages; s++) begin : g_spacing
    `CAR_ASSERT(triangle_spacing_a, $onehot0(stage_i[s+:Window]))
  end

  `CAR_ASSERT_INIT(edge_fits_adder_a, CarEdgeW <= CarSegAddW)
  `CAR_ASSERT(entry_spacing_a, entry_i |-> !(|stage_i[Window-2:0]))
  // The low bits that the carry-save registers drop
  `CAR_ASSERT(gamma_carry_low_a, |stage_i[3:1] |-> gamma_carry[GammaCarryLow-1:0] == '0)
  `CAR_ASSERT(e_part_low_a,
              |stage_i[4:2] |-> e_part_sum[TileExp-1:0] == '0 && e_part_carry[ECarryLow-1:0] == '0)
  `CAR_ASSERT(e_carry_low_a, |stage_i[5:3] |-> e_full_carry[TileExp:0] == '0)
  `CAR_ASSERT(cull_inputs_known_a, stage_i[6] |-> !$isunknown({area_zero_o, area_neg_o, empty_o}))
  `CAR_ASSERT(result_known_a, stage_i[7] |-> !$isunknown({alpha_o, beta_o, gamma_o, e_o, area2_o}))

endmodule
