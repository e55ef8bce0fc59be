// Corner offsets of each triangle before it enters the walk, four pipeline stages.
module car_coarse_prep
  import car_pkg::*;
  import car_coarse_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              tri_valid_i,
    output logic              tri_ready_o,
    input  car_tri_t          tri_i,
    output logic              start_valid_o,
    input  logic              start_ready_i,
    output car_coarse_start_t start_o,
    output logic              busy_o
);

  `include "car_assert.svh"

  // Coefficient times a sample box coordinate or sample offset, split at bit 13 of the coefficient
  // so that neither product has a long carry chain
  localparam int unsigned SplitW = 13;
  localparam int unsigned LowW = SplitW + CarOffW;
  localparam int unsigned HighW = CarAbW - SplitW + CarOffW + 1;
  localparam int unsigned FarShift = 11;  // 1792 = 2^11 - 2^8
  localparam int unsigned NearShift = 8;

  // Corners are below 2^36 in magnitude, and sample values and their differences from the box
  // corner below 2^33, so their sums are formed at these widths only.
  localparam int unsigned CornerSumW = 37;
  localparam int unsigned SampleSumW = 34;

  typedef logic signed [CornerSumW-1:0] corner_sum_t;
  typedef logic signed [SampleSumW-1:0] sample_sum_t;
  typedef logic [LowW-1:0] part_low_t;
  typedef logic signed [HighW-1:0] part_high_t;

  typedef struct packed {
    part_high_t high;
    part_low_t  low;
  } part_t;

  // Signs of the coefficients, which pick the corners
  typedef struct packed {
    logic [2:0] alpha_pos;
    logic [2:0] beta_pos;
  } signs_t;

  // Products of the sample box edges and of the sample offsets. The far edge is the one of the
  // reject corner, x1 where alpha is positive.
  typedef struct packed {
    car_tri_t                    rec;
    signs_t                      signs;
    car_ab_t [2:0]               alpha_far;   // alpha where positive, else zero
    car_ab_t [2:0]               alpha_near;  // alpha where not positive, else zero
    car_ab_t [2:0]               beta_far;
    car_ab_t [2:0]               beta_near;
    part_t [2:0]                 x_far;
    part_t [2:0]                 x_near;
    part_t [2:0]                 y_far;
    part_t [2:0]                 y_near;
    part_t [2:0][CarSamples-1:0] x_sample;    // alpha times the x offset of sample s
    part_t [2:0][CarSamples-1:0] y_sample;
  } prod_stage_t;

  // Edge terms at the reject and accept corners, at each sample, and at the pixel box reject corner
  typedef struct packed {
    car_tri_t                                  rec;
    signs_t                                    signs;
    car_corner_t [2:0]                         reject;
    car_corner_t [2:0]                         accept;
    sample_sum_t [2:0][CarSamples-1:0] sample;
    sample_sum_t [2:0]                         box;
  } corner_stage_t;

  // The accept corner less the reject corner is added over two stages, the low half here with its
  // carry and the high half in the start stage. As one 40-bit add its carry chain missed the clock
  // in the synthesis with the register-file macros.
  localparam int unsigned AcceptLowW = CarCornerW / 2;
  localparam int unsigned AcceptHighW = CarCornerW - AcceptLowW;

  typedef struct packed {
    logic [AcceptHighW-1:0] accept_high;
    logic [AcceptHighW-1:0] reject_high;  // inverted
    logic                   carry;
    logic [AcceptLowW-1:0]  low;
  } accept_part_t;

  // Offsets from the walked value, and the walked value at the first tile
  typedef struct packed {
    car_tri_t           rec;
    car_ab_t [2:0]      alpha_far;
    car_ab_t [2:0]      beta_far;
    car_corner_t [2:0]  to_edge;
    accept_part_t [2:0] to_accept;
    car_corner_t [2:0] to_sample;  // best sample less the pixel box reject corner
    car_edge_t [2:0]   f;
  } sum_stage_t;

  // Products are written as one row per offset bit, reduced in carry-save form and added in
  // three carry-select segments. A plain multiply is mapped under the balanced goal to an array
  // whose carry runs through every row and column, which missed the clock in the whole design.
  localparam int unsigned ProductW = (LowW > HighW) ? LowW : HighW;
  localparam int unsigned ProductSegW = (ProductW + 2) / 3;

  typedef logic [3*ProductSegW-1:0] product_t;

  function automatic product_t product_sum(product_t a, product_t b);
    logic [  ProductSegW:0] low;
    logic [  ProductSegW:0] mid_base;
    logic [  ProductSegW:0] mid_next;
    logic [ProductSegW-1:0] top_base;
    logic [ProductSegW-1:0] top_next;
    logic [  ProductSegW:0] mid;
    low = {1'b0, a[ProductSegW-1:0]} + {1'b0, b[ProductSegW-1:0]};
    mid_base = {1'b0, a[ProductSegW+:ProductSegW]} + {1'b0, b[ProductSegW+:ProductSegW]};
    mid_next = (ProductSegW + 1)'(({1'b0, a[ProductSegW+:ProductSegW], 1'b1} +
                                   {1'b0, b[ProductSegW+:ProductSegW], 1'b1}) >> 1);
    top_base = a[2*ProductSegW+:ProductSegW] + b[2*ProductSegW+:ProductSegW];
    top_next = ProductSegW'(({a[2*ProductSegW+:ProductSegW], 1'b1} +
                             {b[2*ProductSegW+:ProductSegW], 1'b1}) >> 1);
    mid = low[ProductSegW] ? mid_next : mid_base;
    return {mid[ProductSegW] ? top_next : top_base, mid[ProductSegW-1:0], low[ProductSegW-1:0]};
  endfunction

  // The coefficient part comes sign- or zero-extended, so the sum of the rows is exact
  function automatic product_t offset_product(car_wide_t coef, logic [CarOffW-1:0] offset);
    car_wide_t     [CarOffW-1:0] row;
    car_wide_csa_t               first_a;
    car_wide_csa_t               first_b;
    car_wide_csa_t               second_a;
    car_wide_csa_t               second_b;
    car_wide_csa_t               third;
    car_wide_csa_t               fourth;
    for (int k = 0; k < CarOffW; k++) begin
      row[k] = offset[k] ? coef << k : '0;
    end
    first_a  = car_wide_csa(row[0], row[1], row[2]);
    first_b  = car_wide_csa(row[3], row[4], row[5]);
    second_a = car_wide_csa(first_a.sum, first_a.carry, first_b.sum);
    second_b = car_wide_csa(first_b.carry, row[6], row[7]);
    third    = car_wide_csa(second_a.sum, second_a.carry, second_b.sum);
    fourth   = car_wide_csa(third.sum, third.carry, second_b.carry);
    return product_sum(product_t'(fourth.sum), product_t'(fourth.carry));
  endfunction

  function automatic part_t split_mul(car_ab_t coef, logic [CarOffW-1:0] offset);
    part_t part;
    part.low  = part_low_t'(offset_product(car_wide_t'(coef[SplitW-1:0]), offset));
    part.high = part_high_t'(offset_product(car_wide_t'($signed(coef[CarAbW-1:SplitW])), offset));
    return part;
  endfunction

  function automatic car_wide_t low_term(part_low_t low);
    return car_wide_t'(low);
  endfunction

  function automatic car_wide_t high_term(part_high_t high);
    return car_wide_t'(high) <<< SplitW;
  endfunction

  // Two products of the sample width, each in two parts
  function automatic sample_sum_t sum_of_four(part_t x, part_t y);
    car_wide_csa_t first;
    car_wide_csa_t second;
    first  = car_wide_csa(low_term(x.low), high_term(x.high), low_term(y.low));
    second = car_wide_csa(first.sum, first.carry, high_term(y.high));
    return sample_sum_t'(car_wide_add(second.sum, second.carry, 1'b0));
  endfunction

  // Nine terms reduced by four rows of full adders, then one sum
  function automatic car_wide_t sum_of_nine(car_wide_t [8:0] term);
    car_wide_csa_t first_a;
    car_wide_csa_t first_b;
    car_wide_csa_t first_c;
    car_wide_csa_t second_a;
    car_wide_csa_t second_b;
    car_wide_csa_t third;
    car_wide_csa_t fourth;
    first_a  = car_wide_csa(term[0], term[1], term[2]);
    first_b  = car_wide_csa(term[3], term[4], term[5]);
    first_c  = car_wide_csa(term[6], term[7], term[8]);
    second_a = car_wide_csa(first_a.sum, first_a.carry, first_b.sum);
    second_b = car_wide_csa(first_b.carry, first_c.sum, first_c.carry);
    third    = car_wide_csa(second_a.sum, second_a.carry, second_b.sum);
    fourth   = car_wide_csa(third.sum, third.carry, second_b.carry);
    return car_wide_add(fourth.sum, fourth.carry, 1'b0);
  endfunction

  logic              prod_valid_q;
  logic              prod_ready;
  prod_stage_t       prod_d;
  prod_stage_t       prod_q;

  logic              corner_valid_q;
  logic              corner_ready;
  corner_stage_t     corner_d;
  corner_stage_t     corner_q;

  logic              sum_valid_q;
  logic              sum_ready;
  sum_stage_t        sum_d;
  sum_stage_t        sum_q;

  car_coarse_start_t start_d;
  car_coarse_start_t start_q;
  logic              start_valid_q;
  logic              start_ready;

  // STAGE READY
  assign start_ready  = !start_valid_q || start_ready_i;
  assign sum_ready    = !sum_valid_q || start_ready;
  assign corner_ready = !corner_valid_q || sum_ready;
  assign prod_ready   = !prod_valid_q || corner_ready;
  assign tri_ready_o  = prod_ready;

  // PRODUCTS
  always_comb begin
    part_t x0;
    part_t x1;
    part_t y0;
    part_t y1;

    prod_d.rec = tri_i;
    for (int i = 0; i < 3; i++) begin
      prod_d.signs.alpha_pos[i] = !tri_i.alpha[i][CarAbW-1] && (tri_i.alpha[i] != '0);
      prod_d.signs.beta_pos[i]  = !tri_i.beta[i][CarAbW-1] && (tri_i.beta[i] != '0);
      x0                        = split_mul(tri_i.alpha[i], tri_i.sbox.x0);
      x1                        = split_mul(tri_i.alpha[i], tri_i.sbox.x1);
      y0                        = split_mul(tri_i.beta[i], tri_i.sbox.y0);
      y1                        = split_mul(tri_i.beta[i], tri_i.sbox.y1);
      prod_d.alpha_far[i]       = prod_d.signs.alpha_pos[i] ? tri_i.alpha[i] : '0;
      prod_d.alpha_near[i]      = prod_d.signs.alpha_pos[i] ? '0 : tri_i.alpha[i];
      prod_d.beta_far[i]        = prod_d.signs.beta_pos[i] ? tri_i.beta[i] : '0;
      prod_d.beta_near[i]       = prod_d.signs.beta_pos[i] ? '0 : tri_i.beta[i];
      prod_d.x_far[i]           = prod_d.signs.alpha_pos[i] ? x1 : x0;
      prod_d.x_near[i]          = prod_d.signs.alpha_pos[i] ? x0 : x1;
      prod_d.y_far[i]           = prod_d.signs.beta_pos[i] ? y1 : y0;
      prod_d.y_near[i]          = prod_d.signs.beta_pos[i] ? y0 : y1;
      for (int s = 0; s < CarSamples; s++) begin
        prod_d.x_sample[i][s] = split_mul(tri_i.alpha[i], tri_i.pattern[s].x);
        prod_d.y_sample[i][s] = split_mul(tri_i.beta[i], tri_i.pattern[s].y);
      end
    end
  end

  // CORNERS
  // The far sample box edge sits 1792 subpixels (seven pixels) from the near one for a tile. The
  // reject corner takes the far edge where the coefficient is positive, the accept corner the near
  // one, and each sum is formed from the product parts in one carry-save tree. A sample value less
  // the pixel box reject corner is the offset from the box to that sample in the quad test.
  always_comb begin
    car_wide_t [8:0] term;

    corner_d.rec   = prod_q.rec;
    corner_d.signs = prod_q.signs;
    for (int i = 0; i < 3; i++) begin
      // Reject corner: the box corner plus 1792 times each positive coefficient. A coefficient
      // that is not positive is zero here, and -x is ~x + 1 also for x = 0.
      term[0]            = low_term(prod_q.x_far[i].low);
      term[1]            = high_term(prod_q.x_far[i].high);
      term[2]            = car_wide_t'(prod_q.alpha_far[i]) <<< FarShift;
      term[3]            = ~(car_wide_t'(prod_q.alpha_far[i]) <<< NearShift);
      term[4]            = low_term(prod_q.y_far[i].low);
      term[5]            = high_term(prod_q.y_far[i].high);
      term[6]            = car_wide_t'(prod_q.beta_far[i]) <<< FarShift;
      term[7]            = ~(car_wide_t'(prod_q.beta_far[i]) <<< NearShift);
      term[8]            = car_wide_t'(2);
      corner_d.reject[i] = car_corner_t'(corner_sum_t'(sum_of_nine(term)));

      // Accept corner: the other box corner plus 1792 times each coefficient that is not positive
      term[0]            = low_term(prod_q.x_near[i].low);
      term[1]            = high_term(prod_q.x_near[i].high);
      term[2]            = car_wide_t'(prod_q.alpha_near[i]) <<< FarShift;
      term[3]            = ~(car_wide_t'(prod_q.alpha_near[i]) <<< NearShift);
      term[4]            = low_term(prod_q.y_near[i].low);
      term[5]            = high_term(prod_q.y_near[i].high);
      term[6]            = car_wide_t'(prod_q.beta_near[i]) <<< FarShift;
      term[7]            = ~(car_wide_t'(prod_q.beta_near[i]) <<< NearShift);
      term[8]            = car_wide_t'(2);
      corner_d.accept[i] = car_corner_t'(corner_sum_t'(sum_of_nine(term)));

      for (int s = 0; s < CarSamples; s++) begin
        corner_d.sample[i][s] = sum_of_four(prod_q.x_sample[i][s], prod_q.y_sample[i][s]);
      end
      corner_d.box[i] = sum_of_four(prod_q.x_far[i], prod_q.y_far[i]);
    end
  end

  // WALKED VALUE AND OFFSETS
  // In 1x the only sample is the pixel center, which is the box, so to_sample is zero there. The
  // six compares of the best sample run side by side with the four differences from the box.
  always_comb begin
    car_wide_t                                      bias;
    car_wide_t                                      reject;
    car_wide_t     [CarSamples-1:0]                 value;
    sample_sum_t   [CarSamples-1:0]                 offset;
    sample_sum_t                                    best;
    logic          [CarSamples-1:0][CarSamples-1:0] greater;
    logic          [           1:0]                 first_pair;
    logic          [           1:0]                 second_pair;
    car_wide_csa_t                                  start_terms;
    logic          [    AcceptLowW:0]               accept_low;

    sum_d.rec = corner_q.rec;
    for (int i = 0; i < 3; i++) begin
      sum_d.alpha_far[i] = corner_q.signs.alpha_pos[i] ? corner_q.rec.alpha[i] : '0;
      sum_d.beta_far[i]  = corner_q.signs.beta_pos[i] ? corner_q.rec.beta[i] : '0;
      bias               = car_wide_t'(!corner_q.rec.top_left[i]);
      reject             = car_wide_t'(corner_q.reject[i]);
      sum_d.to_edge[i]   = car_corner_t'(car_wide_sum(~reject, bias, 1'b1));
      accept_low = {1'b0, corner_q.accept[i][AcceptLowW-1:0]} +
          {1'b0, ~corner_q.reject[i][AcceptLowW-1:0]} + (AcceptLowW + 1)'(1);
      sum_d.to_accept[i].low         = accept_low[AcceptLowW-1:0];
      sum_d.to_accept[i].carry       = accept_low[AcceptLowW];
      sum_d.to_accept[i].accept_high = corner_q.accept[i][CarCornerW-1:AcceptLowW];
      sum_d.to_accept[i].reject_high = ~corner_q.reject[i][CarCornerW-1:AcceptLowW];
      start_terms        = car_wide_csa(car_wide_t'(corner_q.rec.e[i]), reject, -bias);
      sum_d.f[i]         = car_edge_t'(car_wide_sum(start_terms.sum, start_terms.carry, 1'b0));

      greater            = '0;
      for (int s = 0; s < CarSamples; s++) begin
        value[s]  = car_wide_t'(corner_q.sample[i][s]);
        offset[s] = sample_sum_t'(car_wide_sum(value[s], ~car_wide_t'(corner_q.box[i]), 1'b1));
      end
      for (int s = 0; s < CarSamples; s++) begin
        for (int t = s + 1; t < CarSamples; t++) begin
          greater[s][t] = car_wide_greater(value[s], value[t]);
        end
      end
      first_pair = greater[0][1] ? 2'd0 : 2'd1;
      second_pair = greater[2][3] ? 2'd2 : 2'd3;
      best = greater[first_pair][second_pair] ? offset[first_pair] : offset[second_pair];
      sum_d.to_sample[i] = corner_q.rec.msaa4x ? car_corner_t'(best) : '0;
    end
  end

  // WALK START
  // The quad (0, qy) offset is quad corner less tile reject corner plus to_sample. On an edge with
  // a positive coefficient the quad corner lies 1536 subpixels before the tile's reject corner,
  // and on it otherwise. With the coefficients zero where they are not positive, the offset is
  // to_sample - 1536 alpha_far + 512 qy beta - 1536 beta_far, and no term is picked at run time.
  always_comb begin
    // The sample box was used up by the products
    // verilator lint_off UNUSEDSIGNAL
    car_tri_t        rec;
    // verilator lint_on UNUSEDSIGNAL
    car_wide_t       alpha_far;
    car_wide_t       beta_far;
    car_wide_t       beta_w;
    car_wide_t [8:0] term;

    rec                        = sum_q.rec;
    start_d.shape.ctx.kind     = rec.kind;
    start_d.shape.ctx.slot     = rec.slot;
    start_d.shape.ctx.alpha    = rec.alpha;
    start_d.shape.ctx.beta     = rec.beta;
    start_d.shape.ctx.walpha   = rec.walpha;
    start_d.shape.ctx.wbeta    = rec.wbeta;
    start_d.shape.ctx.top_left = rec.top_left;
    start_d.shape.ctx.clip     = rec.clip;
    start_d.shape.ctx.msaa4x   = rec.msaa4x;
    start_d.shape.ctx.pattern  = rec.pattern;
    start_d.shape.ctx.nuv      = rec.nuv;
    start_d.shape.tiles        = rec.tiles;
    start_d.ahat               = rec.ahat;
    start_d.f                  = sum_q.f;

    for (int i = 0; i < 3; i++) begin
      alpha_far = car_wide_t'(sum_q.alpha_far[i]);
      beta_far  = car_wide_t'(sum_q.beta_far[i]);
      beta_w    = car_wide_t'(rec.beta[i]);

      start_d.shape.k.to_edge[i]   = sum_q.to_edge[i];
      start_d.shape.k.to_accept[i] = {
        sum_q.to_accept[i].accept_high + sum_q.to_accept[i].reject_high +
            AcceptHighW'(sum_q.to_accept[i].carry),
        sum_q.to_accept[i].low
      };
      start_d.shape.worse_left[i]  = !rec.alpha[i][CarAbW-1];
      start_d.shape.worse_right[i] = rec.alpha[i][CarAbW-1] || (rec.alpha[i] == '0);

      for (int qy = 0; qy < CarQuadDim; qy++) begin
        term[0] = car_wide_t'(sum_q.to_sample[i]);
        term[1] = ~(alpha_far <<< (CarQuadStep + 1));
        term[2] = ~(alpha_far <<< CarQuadStep);
        term[3] = ~(beta_far <<< (CarQuadStep + 1));
        term[4] = ~(beta_far <<< CarQuadStep);
        term[5] = (qy >= 2) ? (beta_w <<< (CarQuadStep + 1)) : '0;
        term[6] = (qy % 2 == 1) ? (beta_w <<< CarQuadStep) : '0;
        term[7] = car_wide_t'(4);
        term[8] = '0;
        start_d.shape.k.to_quad[i][qy] = car_corner_t'(corner_sum_t'(sum_of_nine(term)));
      end
    end
  end

  // VALIDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q   <= 1'b0;
      corner_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      start_valid_q  <= 1'b0;
    end else begin
      if (prod_ready) begin
        prod_valid_q <= tri_valid_i;
      end
      if (corner_ready) begin
        corner_valid_q <= prod_valid_q;
      end
      if (sum_ready) begin
        sum_valid_q <= corner_valid_q;
      end
      if (start_ready) begin
        start_valid_q <= sum_valid_q;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (prod_ready && tri_valid_i) begin
      prod_q <= prod_d;
    end
    if (corner_ready && prod_valid_q) begin
      corner_q <= corner_d;
    end
    if (sum_ready && corner_valid_q) begin
      sum_q <= sum_d;
    end
    if (start_ready && sum_valid_q) begin
      start_q <= start_d;
    end
  end

  assign start_valid_o = start_valid_q;
  assign start_o       = start_q;
  assign busy_o        = prod_valid_q || corner_valid_q || sum_valid_q || start_valid_q;

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(start_valid_known_a, start_valid_o)
  `CAR_ASSERT(start_held_a, start_valid_o && !start_ready_i |=> start_valid_o && $stable(start_o))

  // Setup makes the sample box from the pattern, so no sample lies outside it.
  for (genvar i = 0; i < 3; i++) begin : g_sample_box
    `CAR_ASSERT(sample_in_box_a, sum_valid_q |-> sum_q.to_sample[i] <= 0)
  end
  `CAR_COVER(sample_inside_box_c, sum_valid_q && sum_q.to_sample[0] < 0)

endmodule
