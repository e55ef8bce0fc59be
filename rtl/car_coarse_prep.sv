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

  localparam int unsigned ProductW = CarAbW + CarOffW + 1;

  typedef logic signed [ProductW-1:0] product_t;

  // Sample box products alpha * x0 and so on
  typedef struct packed {
    car_tri_t                       rec;
    product_t [2:0]                 ax0;
    product_t [2:0]                 ax1;
    product_t [2:0]                 by0;
    product_t [2:0]                 by1;
    product_t [2:0][CarSamples-1:0] ax_sample;  // alpha times the x offset of sample s
    product_t [2:0][CarSamples-1:0] by_sample;
  } prod_stage_t;

  // Edge terms at the reject and accept corners, and quad corners less the reject corner
  typedef struct packed {
    car_tri_t                          rec;
    car_corner_t [2:0]                 x_reject;
    car_corner_t [2:0]                 x_accept;
    car_corner_t [2:0]                 x_quad;
    car_corner_t [2:0]                 y_reject;
    car_corner_t [2:0]                 y_accept;
    car_corner_t [2:0][CarQuadDim-1:0] y_quad;     // quad row qy
    car_corner_t [2:0]                 to_sample;  // best sample less the pixel box reject corner
  } corner_stage_t;

  // Constants of the walk, with the reject corner offset still to be added to E
  typedef struct packed {
    car_coarse_walk_tri_t shape;
    car_edge_t [2:0]      e;
    car_ahat_t [2:0]      ahat;
    car_corner_t [2:0]    to_reject;  // reject corner minus bias
  } sum_stage_t;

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
    prod_d.rec = tri_i;
    for (int i = 0; i < 3; i++) begin
      prod_d.ax0[i] = tri_i.alpha[i] * $signed({1'b0, tri_i.sbox.x0});
      prod_d.ax1[i] = tri_i.alpha[i] * $signed({1'b0, tri_i.sbox.x1});
      prod_d.by0[i] = tri_i.beta[i] * $signed({1'b0, tri_i.sbox.y0});
      prod_d.by1[i] = tri_i.beta[i] * $signed({1'b0, tri_i.sbox.y1});
      for (int s = 0; s < CarSamples; s++) begin
        prod_d.ax_sample[i][s] = tri_i.alpha[i] * $signed({1'b0, tri_i.pattern[s].x});
        prod_d.by_sample[i][s] = tri_i.beta[i] * $signed({1'b0, tri_i.pattern[s].y});
      end
    end
  end

  // CORNER SELECTION
  // The far sample box edge sits 1792 subpixels (seven pixels) from the near one for a tile and
  // 256 subpixels for a quad. A quad corner therefore lies 1536 subpixels before the tile's
  // reject corner on an edge whose coefficient is positive, and on it otherwise, which takes the
  // quad offsets out of the sums of the next stage. The quad test then moves from the box corner
  // to the best sample of a pixel by to_sample. In 1x the only sample is the pixel center, which
  // is the box, so to_sample is zero there.
  always_comb begin
    car_corner_t                  alpha_w;
    car_corner_t                  beta_w;
    car_corner_t                  x_far;
    car_corner_t                  y_far;
    logic                         alpha_pos;
    logic                         beta_pos;
    car_corner_t [CarSamples-1:0] value;
    car_corner_t                  best_low;
    car_corner_t                  best_high;
    car_corner_t                  x_box;
    car_corner_t                  y_box;

    corner_d.rec = prod_q.rec;
    for (int i = 0; i < 3; i++) begin
      alpha_w              = car_corner_t'(prod_q.rec.alpha[i]);
      beta_w               = car_corner_t'(prod_q.rec.beta[i]);
      alpha_pos            = !prod_q.rec.alpha[i][CarAbW-1] && (prod_q.rec.alpha[i] != '0);
      beta_pos             = !prod_q.rec.beta[i][CarAbW-1] && (prod_q.rec.beta[i] != '0);
      x_far                = car_corner_t'(prod_q.ax1[i]) + (alpha_w <<< 11) - (alpha_w <<< 8);
      y_far                = car_corner_t'(prod_q.by1[i]) + (beta_w <<< 11) - (beta_w <<< 8);

      corner_d.x_reject[i] = alpha_pos ? x_far : car_corner_t'(prod_q.ax0[i]);
      corner_d.x_accept[i] = alpha_pos ? car_corner_t'(prod_q.ax0[i]) : x_far;
      corner_d.x_quad[i]   = alpha_pos ? (alpha_w * car_corner_t'(-3)) <<< CarQuadStep : '0;
      corner_d.y_reject[i] = beta_pos ? y_far : car_corner_t'(prod_q.by0[i]);
      corner_d.y_accept[i] = beta_pos ? car_corner_t'(prod_q.by0[i]) : y_far;
      for (int qy = 0; qy < CarQuadDim; qy++) begin
        corner_d.y_quad[i][qy] = beta_pos ? (beta_w * (car_corner_t'(qy) - car_corner_t'(3))) <<< CarQuadStep :
            (beta_w * car_corner_t'(qy)) <<< CarQuadStep;
      end

      // Best sample of a pixel, which depends on the edge and not on the pixel
      for (int s = 0; s < CarSamples; s++) begin
        value[s] = car_corner_t'(prod_q.ax_sample[i][s]) + car_corner_t'(prod_q.by_sample[i][s]);
      end
      best_low = (value[0] > value[1]) ? value[0] : value[1];
      best_high = (value[2] > value[3]) ? value[2] : value[3];
      x_box = alpha_pos ? car_corner_t'(prod_q.ax1[i]) : car_corner_t'(prod_q.ax0[i]);
      y_box = beta_pos ? car_corner_t'(prod_q.by1[i]) : car_corner_t'(prod_q.by0[i]);
      corner_d.to_sample[i] = '0;
      if (prod_q.rec.msaa4x) begin
        corner_d.to_sample[i] = ((best_low > best_high) ? best_low : best_high) - x_box - y_box;
      end
    end
  end

  // WALK CONSTANTS
  always_comb begin
    car_corner_t bias;
    car_corner_t reject_sum;
    // The sample box was used up by the products
    // verilator lint_off UNUSEDSIGNAL
    car_tri_t    rec;
    // verilator lint_on UNUSEDSIGNAL

    rec                      = corner_q.rec;
    sum_d.shape.ctx.kind     = rec.kind;
    sum_d.shape.ctx.slot     = rec.slot;
    sum_d.shape.ctx.alpha    = rec.alpha;
    sum_d.shape.ctx.beta     = rec.beta;
    sum_d.shape.ctx.walpha   = rec.walpha;
    sum_d.shape.ctx.wbeta    = rec.wbeta;
    sum_d.shape.ctx.top_left = rec.top_left;
    sum_d.shape.ctx.clip     = rec.clip;
    sum_d.shape.ctx.msaa4x   = rec.msaa4x;
    sum_d.shape.ctx.pattern  = rec.pattern;
    sum_d.shape.ctx.nuv      = rec.nuv;
    sum_d.shape.tiles        = rec.tiles;
    sum_d.ahat               = rec.ahat;
    sum_d.e                  = rec.e;

    for (int i = 0; i < 3; i++) begin
      bias = rec.top_left[i] ? car_corner_t'(0) : car_corner_t'(1);
      reject_sum = corner_q.x_reject[i] + corner_q.y_reject[i];

      sum_d.to_reject[i] = reject_sum - bias;
      sum_d.shape.k.to_edge[i] = bias - reject_sum;
      sum_d.shape.k.to_accept[i] = corner_q.x_accept[i] + corner_q.y_accept[i] - reject_sum;
      for (int qy = 0; qy < CarQuadDim; qy++) begin
        sum_d.shape.k.to_quad[i][qy] = corner_q.x_quad[i] + corner_q.y_quad[i][qy] +
            corner_q.to_sample[i];
      end
      sum_d.shape.worse_left[i]  = !rec.alpha[i][CarAbW-1];
      sum_d.shape.worse_right[i] = rec.alpha[i][CarAbW-1] || (rec.alpha[i] == '0);
    end
  end

  // WALK START VALUES
  always_comb begin
    start_d.shape = sum_q.shape;
    start_d.ahat  = sum_q.ahat;
    for (int i = 0; i < 3; i++) begin
      start_d.f[i] = car_edge_add(sum_q.e[i], sum_q.to_reject[i]);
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
    `CAR_ASSERT(sample_in_box_a, corner_valid_q |-> corner_q.to_sample[i] <= 0)
  end
  `CAR_COVER(sample_inside_box_c, corner_valid_q && corner_q.to_sample[0] < 0)

endmodule
