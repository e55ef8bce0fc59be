// FP32 multiplier with a split 24x24 mantissa product.
module car_fp_mul
  import car_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    en_i,
    input  car_fp_t a_i,
    input  car_fp_t b_i,
    output car_fp_t p_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned HalfW = 16;  // low part of a split mantissa
  localparam int unsigned HighW = ManW - HalfW;  // high part of a split mantissa
  localparam int unsigned SumW = 32;  // product bits 47:16
  localparam int unsigned ExpSumW = ExpW + 2;  // signed, holds the unbiased sum
  localparam logic signed [ExpSumW-1:0] Bias = 10'sd127;

  typedef enum logic [1:0] {
    ClassNormal = 2'd0,
    ClassZero   = 2'd1,
    ClassInf    = 2'd2,
    ClassNan    = 2'd3
  } class_e;

  // UNPACK
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [FracW-1:0] a_frac, b_frac;
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [ManW-1:0] a_man, b_man;

  assign {a_sign, a_exp, a_frac} = a_i;
  assign {b_sign, b_exp, b_frac} = b_i;

  assign a_zero = (a_exp == '0);
  assign b_zero = (b_exp == '0);
  assign a_inf = (a_exp == '1) && (a_frac == '0);
  assign b_inf = (b_exp == '1) && (b_frac == '0);
  assign a_nan = (a_exp == '1) && (a_frac != '0);
  assign b_nan = (b_exp == '1) && (b_frac != '0);
  assign a_man = {1'b1, a_frac};
  assign b_man = {1'b1, b_frac};

  // STAGE 1: PARTIAL PRODUCTS
  class_e class_d, class_q1, class_q2;
  logic sign_q1, sign_q2;
  logic signed [ExpSumW-1:0] exp_d, exp_q1, exp_q2;
  logic [2*HalfW-1:0] low_low_d, low_low_q;
  logic [HalfW+HighW-1:0] low_high_d, low_high_q;
  logic [HalfW+HighW-1:0] high_low_d, high_low_q;
  logic [2*HighW-1:0] high_high_d, high_high_q;

  always_comb begin
    if (a_nan || b_nan || (a_zero && b_inf) || (a_inf && b_zero)) begin
      class_d = ClassNan;
    end else if (a_inf || b_inf) begin
      class_d = ClassInf;
    end else if (a_zero || b_zero) begin
      class_d = ClassZero;
    end else begin
      class_d = ClassNormal;
    end
  end

  assign exp_d       = ExpSumW'(signed'({2'b00, a_exp})) + ExpSumW'(signed'({2'b00, b_exp})) - Bias;
  assign low_low_d   = a_man[HalfW-1:0] * b_man[HalfW-1:0];
  assign low_high_d  = a_man[HalfW-1:0] * b_man[ManW-1:HalfW];
  assign high_low_d  = a_man[ManW-1:HalfW] * b_man[HalfW-1:0];
  assign high_high_d = a_man[ManW-1:HalfW] * b_man[ManW-1:HalfW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q1    <= ClassZero;
      sign_q1     <= 1'b0;
      exp_q1      <= '0;
      low_low_q   <= '0;
      low_high_q  <= '0;
      high_low_q  <= '0;
      high_high_q <= '0;
    end else if (en_i) begin
      class_q1    <= class_d;
      sign_q1     <= a_sign ^ b_sign;
      exp_q1      <= exp_d;
      low_low_q   <= low_low_d;
      low_high_q  <= low_high_d;
      high_low_q  <= high_low_d;
      high_high_q <= high_high_d;
    end
  end

  // STAGE 2: PRODUCT BITS 47:16
  // The high-high product and the top of the low-low product do not overlap, so they are
  // concatenated and only the two cross products are added to them.
  logic [SumW-1:0] upper_d, upper_q;
  logic sticky_d, sticky_q;

  assign upper_d  = {high_high_q, low_low_q[2*HalfW-1:HalfW]}
                  + SumW'(low_high_q) + SumW'(high_low_q);
  assign sticky_d = |low_low_q[HalfW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q2 <= ClassZero;
      sign_q2  <= 1'b0;
      exp_q2   <= '0;
      upper_q  <= '0;
      sticky_q <= 1'b0;
    end else if (en_i) begin
      class_q2 <= class_q1;
      sign_q2  <= sign_q1;
      exp_q2   <= exp_q1;
      upper_q  <= upper_d;
      sticky_q <= sticky_d;
    end
  end

  // STAGE 3: NORMALIZE AND ROUND
  logic                      top;
  logic        [   ManW-1:0] man;
  logic                      guard;
  logic                      sticky;
  logic        [     ManW:0] man_round;
  logic signed [ExpSumW-1:0] exp_round;
  car_fp_t p_d, p_q;

  assign top    = upper_q[SumW-1];
  assign man    = top ? upper_q[SumW-1-:ManW] : upper_q[SumW-2-:ManW];
  assign guard  = top ? upper_q[SumW-1-ManW] : upper_q[SumW-2-ManW];
  assign sticky = sticky_q | (top ? (|upper_q[SumW-2-ManW:0]) : (|upper_q[SumW-3-ManW:0]));

  assign man_round = {1'b0, man} + (ManW + 1)'(guard && (sticky || man[0]));
  assign exp_round = exp_q2 + ExpSumW'(top) + ExpSumW'(man_round[ManW]);

  always_comb begin
    unique case (class_q2)
      ClassNan:  p_d = CarFpQnan;
      ClassInf:  p_d = {sign_q2, CarFpPosInf[CarFpW-2:0]};
      ClassZero: p_d = {sign_q2, {(CarFpW - 1) {1'b0}}};
      default: begin
        if (exp_round >= ExpSumW'(signed'(2 ** ExpW - 1))) begin
          p_d = {sign_q2, CarFpPosInf[CarFpW-2:0]};
        end else if (exp_round <= 0) begin
          p_d = {sign_q2, {(CarFpW - 1) {1'b0}}};
        end else begin
          // A carry out of the rounding leaves a zero fraction.
          p_d = {sign_q2, exp_round[ExpW-1:0], man_round[FracW-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_q <= '0;
    end else if (en_i) begin
      p_q <= p_d;
    end
  end

  assign p_o = p_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(LatencyMatchesPackage, CarFmulLat == 3)
  `CAR_ASSERT_KNOWN(ProductKnown, p_o)

endmodule
