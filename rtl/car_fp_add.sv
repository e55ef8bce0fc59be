// FP32 adder: swap, align, add, then normalize and round.
module car_fp_add
  import car_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    en_i,
    input  car_fp_t a_i,
    input  car_fp_t b_i,
    output car_fp_t s_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned ExtW = ManW + 3;  // mantissa, guard, round, sticky
  localparam int unsigned WideW = ManW + ExtW;  // alignment shifter
  localparam int unsigned SumW = ExtW + 1;
  localparam int unsigned LzW = $clog2(ExtW + 1);
  localparam int unsigned ExpSumW = ExpW + 2;  // signed exponent while normalizing

  typedef enum logic [1:0] {
    ClassNormal = 2'd0,
    ClassInf    = 2'd1,
    ClassNan    = 2'd2
  } class_e;

  // STAGE 1: ORDER BY MAGNITUDE
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [FracW-1:0] a_frac, b_frac;
  logic a_inf, b_inf, a_nan, b_nan;
  logic [CarFpW-2:0] a_mag, b_mag;
  logic swap;
  logic [CarFpW-2:0] big_mag, small_mag;
  class_e class_d, class_q1, class_q2, class_q3;
  logic inf_sign_d;

  assign {a_sign, a_exp, a_frac} = a_i;
  assign {b_sign, b_exp, b_frac} = b_i;

  assign a_inf                   = (a_exp == '1) && (a_frac == '0);
  assign b_inf                   = (b_exp == '1) && (b_frac == '0);
  assign a_nan                   = (a_exp == '1) && (a_frac != '0);
  assign b_nan                   = (b_exp == '1) && (b_frac != '0);

  // Denormal inputs become zero here.
  assign a_mag                   = (a_exp == '0) ? '0 : a_i[CarFpW-2:0];
  assign b_mag                   = (b_exp == '0) ? '0 : b_i[CarFpW-2:0];

  assign swap                    = (b_mag > a_mag);
  assign big_mag                 = swap ? b_mag : a_mag;
  assign small_mag               = swap ? a_mag : b_mag;

  always_comb begin
    if (a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign))) begin
      class_d = ClassNan;
    end else if (a_inf || b_inf) begin
      class_d = ClassInf;
    end else begin
      class_d = ClassNormal;
    end
  end

  assign inf_sign_d = a_inf ? a_sign : b_sign;

  logic sign_q1, sign_q2, sign_q3;
  logic sub_q1, sub_q2;
  logic both_neg_q1, both_neg_q2, both_neg_q3;
  logic [ExpW-1:0] exp_q1, exp_q2, exp_q3;
  logic [ExpW-1:0] diff_q;
  logic [ManW-1:0] big_man_q, small_man_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q1    <= ClassNormal;
      sign_q1     <= 1'b0;
      sub_q1      <= 1'b0;
      both_neg_q1 <= 1'b0;
      exp_q1      <= '0;
      diff_q      <= '0;
      big_man_q   <= '0;
      small_man_q <= '0;
    end else if (en_i) begin
      class_q1    <= class_d;
      sign_q1     <= (class_d == ClassInf) ? inf_sign_d : (swap ? b_sign : a_sign);
      sub_q1      <= a_sign ^ b_sign;
      both_neg_q1 <= a_sign && b_sign;
      exp_q1      <= big_mag[CarFpW-2-:ExpW];
      diff_q      <= big_mag[CarFpW-2-:ExpW] - small_mag[CarFpW-2-:ExpW];
      big_man_q   <= {big_mag != '0, big_mag[FracW-1:0]};
      small_man_q <= {small_mag != '0, small_mag[FracW-1:0]};
    end
  end

  // STAGE 2: ALIGN
  logic [WideW-1:0] wide;
  logic [ExtW-1:0] aligned_d, aligned_q;
  logic [ExtW-1:0] big_ext_q;

  assign wide = {small_man_q, {ExtW{1'b0}}} >> diff_q;

  always_comb begin
    if (diff_q >= ExpW'(ExtW)) begin
      aligned_d = {{(ExtW - 1) {1'b0}}, small_man_q != '0};
    end else begin
      aligned_d = {wide[WideW-1-:ExtW-1], |wide[WideW-ExtW:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q2    <= ClassNormal;
      sign_q2     <= 1'b0;
      sub_q2      <= 1'b0;
      both_neg_q2 <= 1'b0;
      exp_q2      <= '0;
      big_ext_q   <= '0;
      aligned_q   <= '0;
    end else if (en_i) begin
      class_q2    <= class_q1;
      sign_q2     <= sign_q1;
      sub_q2      <= sub_q1;
      both_neg_q2 <= both_neg_q1;
      exp_q2      <= exp_q1;
      big_ext_q   <= {big_man_q, 3'b000};
      aligned_q   <= aligned_d;
    end
  end

  // STAGE 3: ADD
  logic [SumW-1:0] sum_d, sum_q;

  assign sum_d = sub_q2 ? ({1'b0, big_ext_q} - {1'b0, aligned_q})
                        : ({1'b0, big_ext_q} + {1'b0, aligned_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q3    <= ClassNormal;
      sign_q3     <= 1'b0;
      both_neg_q3 <= 1'b0;
      exp_q3      <= '0;
      sum_q       <= '0;
    end else if (en_i) begin
      class_q3    <= class_q2;
      sign_q3     <= sign_q2;
      both_neg_q3 <= both_neg_q2;
      exp_q3      <= exp_q2;
      sum_q       <= sum_d;
    end
  end

  // STAGE 4: NORMALIZE AND ROUND
  // A left shift by more than one only follows a near cancellation, where the aligned operand
  // had no sticky bits, so the shift is exact.
  logic        [    LzW-1:0] lead_zeros;
  logic        [   ExtW-1:0] norm;
  logic        [   ManW-1:0] man;
  logic                      guard;
  logic                      sticky;
  logic        [     ManW:0] man_round;
  logic signed [ExpSumW-1:0] exp_norm;
  logic signed [ExpSumW-1:0] exp_round;
  car_fp_t s_d, s_q;

  always_comb begin
    lead_zeros = LzW'(ExtW);
    for (int i = 0; i < ExtW; i++) begin
      if (sum_q[i]) begin
        lead_zeros = LzW'(ExtW - 1 - i);
      end
    end
  end

  assign norm = sum_q[ExtW-1:0] << lead_zeros;

  always_comb begin
    if (sum_q[SumW-1]) begin
      man      = sum_q[SumW-1-:ManW];
      guard    = sum_q[SumW-1-ManW];
      sticky   = |sum_q[SumW-2-ManW:0];
      exp_norm = ExpSumW'(signed'({2'b00, exp_q3})) + 1;
    end else begin
      man      = norm[ExtW-1-:ManW];
      guard    = norm[ExtW-1-ManW];
      sticky   = |norm[ExtW-2-ManW:0];
      exp_norm = ExpSumW'(signed'({2'b00, exp_q3})) - ExpSumW'(lead_zeros);
    end
  end

  assign man_round = {1'b0, man} + (ManW + 1)'(guard && (sticky || man[0]));
  assign exp_round = exp_norm + ExpSumW'(man_round[ManW]);

  always_comb begin
    unique case (class_q3)
      ClassNan: s_d = CarFpQnan;
      ClassInf: s_d = {sign_q3, CarFpPosInf[CarFpW-2:0]};
      default: begin
        if (sum_q == '0) begin
          // Exact cancellation is +0, and -0 + -0 is -0.
          s_d = {both_neg_q3, {(CarFpW - 1) {1'b0}}};
        end else if (exp_round >= ExpSumW'(signed'(2 ** ExpW - 1))) begin
          s_d = {sign_q3, CarFpPosInf[CarFpW-2:0]};
        end else if (exp_round <= 0) begin
          s_d = {sign_q3, {(CarFpW - 1) {1'b0}}};
        end else begin
          s_d = {sign_q3, exp_round[ExpW-1:0], man_round[FracW-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_q <= '0;
    end else if (en_i) begin
      s_q <= s_d;
    end
  end

  assign s_o = s_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(LatencyMatchesPackage, CarFaddLat == 4)
  `CAR_ASSERT_KNOWN(SumKnown, s_o)

endmodule
