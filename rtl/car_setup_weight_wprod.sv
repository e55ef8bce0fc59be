// Block-normalized w products W0 = w1 w2, W1 = w2 w0 and W2 = w0 w1.
module car_setup_weight_wprod
  import car_pkg::*;
  import car_setup_weight_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,  // a triangle enters stage 0
    input  car_fp_t    [2:0] w_i,      // w of the entering triangle
    output car_fp_t    [2:0] w_o,      // w of the triangle in stage 0
    output logic             valid_o,
    output car_wprod_t [2:0] wprod_o   // stage CswMulLat
);

  `include "car_assert.svh"

  localparam int unsigned ShiftW = CswLeadW + 1;
  localparam int unsigned TopShift = CswProdW - CarWprodW;  // a largest product at bit 47
  localparam int unsigned FracW = CswManW - 1;
  localparam int unsigned ProdShiftW = $clog2(CswProdW);
  localparam int unsigned ManChunkW = 8;

  typedef logic [CswExpSumW-1:0] exp_sum_t;
  typedef logic [ShiftW-1:0] shift_t;

  // STAGE 0 W
  // Each multiplier reads its own pair of fraction registers, so every w fraction is held twice.
  // Synthesis merges the two copies, but with one register for the multipliers and the anchor
  // compare the partial products of make synth SYNTH_TOP=car_setup missed the clock by 29.8 ps,
  // through a decode that the estimate had taken as buffered.
  logic [        2:0]              sign_q;
  logic [        2:0][CswExpW-1:0] exp_q;
  logic [        2:0][  FracW-1:0] frac_a_q;
  logic [        2:0][  FracW-1:0] frac_b_q;
  logic [        2:0][CswManW-1:0] man_a;
  logic [        2:0][CswManW-1:0] man_b;

  // VALID
  // Bit s marks a triangle in the registers loaded s cycles after entry.
  logic [CswMulLat:0]              valid_q;
  logic [        2:0]              mul_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CswMulLat-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned i = 0; i < 3; i++) begin
        sign_q[i]   <= w_i[i][CarFpW-1];
        exp_q[i]    <= w_i[i][CarFpW-2-:CswExpW];
        frac_a_q[i] <= w_i[(i+1)%3][FracW-1:0];
        frac_b_q[i] <= w_i[(i+2)%3][FracW-1:0];
      end
    end
  end

  for (genvar i = 0; i < 3; i++) begin : g_w
    assign man_a[i] = {1'b1, frac_a_q[i]};
    assign man_b[i] = {1'b1, frac_b_q[i]};
    assign w_o[i]   = {sign_q[i], exp_q[i], frac_a_q[(i+2)%3]};
  end

  // EXPONENT SUMS
  // The biases stay in, since only differences of the sums are used.
  exp_sum_t [2:0] exp_sum_d;
  exp_sum_t [2:0] exp_sum_q [CswMulLat-1];

  for (genvar i = 0; i < 3; i++) begin : g_exp
    assign exp_sum_d[i] = CswExpSumW'(exp_q[(i+1)%3]) + CswExpSumW'(exp_q[(i+2)%3]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      exp_sum_q[0] <= exp_sum_d;
    end
    for (int unsigned s = 1; s + 1 < CswMulLat; s++) begin
      if (valid_q[s]) begin
        exp_sum_q[s] <= exp_sum_q[s-1];
      end
    end
  end

  // MANTISSA PRODUCTS
  localparam int unsigned ManChunks = (CswManW + ManChunkW - 1) / ManChunkW;

  logic [2:0][CswProdW-1:0] product;

  for (genvar i = 0; i < 3; i++) begin : g_mul
    car_setup_weight_mul #(
        .AW     (CswManW),
        .BW     (CswManW),
        .BSigned(1'b0),
        .ChunkW (ManChunkW)
    ) u_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q[0]),
        .a_i     (man_a[i]),
        .a_part_i({ManChunks{man_a[i]}}),
        .b_i     (man_b[i]),
        .valid_o (mul_valid[i]),
        .p_o     (product[i])
    );
  end

  // BLOCK NORMALIZATION
  // A product's lead is its exponent sum plus its top bit. The largest lead lands at bit 39,
  // and every product is shifted by the same amount against its own exponent sum, so the
  // smaller ones are floored at that scale and vanish once more than 40 bits below.
  //
  // The largest lead is the largest exponent sum, plus one when a product with that sum has its
  // top bit set. The shift without that one is prepared a stage ahead, which leaves a single
  // extra shift by one for the normalization stage.
  exp_sum_t [2:0]                 exp_early;
  exp_sum_t                       exp_max;
  shift_t   [2:0]                 base;
  logic     [2:0]                 at_max_q;
  logic     [2:0][ProdShiftW-1:0] base_q;
  logic     [2:0]                 base_far_q;  // shift of the full product width or more
  logic     [2:0]                 base_last_q;  // one below the full product width
  logic                           lead_up;

  assign exp_early = exp_sum_q[CswMulLat-2];

  always_comb begin
    exp_max = exp_early[0];
    if (exp_early[1] > exp_max) begin
      exp_max = exp_early[1];
    end
    if (exp_early[2] > exp_max) begin
      exp_max = exp_early[2];
    end
    for (int unsigned i = 0; i < 3; i++) begin
      base[i] = ShiftW'(exp_max) + ShiftW'(TopShift - 1) - ShiftW'(exp_early[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[CswMulLat-1]) begin
      for (int unsigned i = 0; i < 3; i++) begin
        at_max_q[i]    <= exp_early[i] == exp_max;
        base_q[i]      <= base[i][ProdShiftW-1:0];
        base_far_q[i]  <= base[i] >= ShiftW'(CswProdW);
        base_last_q[i] <= base[i] == ShiftW'(CswProdW - 1);
      end
    end
  end

  always_comb begin
    lead_up = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      lead_up = lead_up | (at_max_q[i] & product[i][CswProdW-1]);
    end
    for (int unsigned i = 0; i < 3; i++) begin
      if (base_far_q[i] || (base_last_q[i] && lead_up)) begin
        wprod_o[i] = '0;
      end else begin
        wprod_o[i] = CarWprodW'((product[i] >> base_q[i]) >> lead_up);
      end
    end
  end

  assign valid_o = valid_q[CswMulLat];

  // CHECKS
  logic top_set;

  assign top_set = wprod_o[0][CarWprodW-1] || wprod_o[1][CarWprodW-1] || wprod_o[2][CarWprodW-1];

  `CAR_ASSERT(top_bit_a, valid_o |-> top_set)
  `CAR_ASSERT(mul_valid_a, mul_valid == {3{valid_o}})
  `CAR_ASSERT(wprod_known_a, valid_o |-> !$isunknown(wprod_o))

endmodule
