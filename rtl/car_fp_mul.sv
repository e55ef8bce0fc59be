// FP32 multiplier with the 24x24 mantissa product formed from 8x8 partial products.
module car_fp_mul
  import car_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  car_fp_t a_i,
    input  car_fp_t b_i,
    output logic    valid_o,
    output car_fp_t p_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned ByteW = 8;  // mantissas split into three bytes
  localparam int unsigned Bytes = ManW / ByteW;
  localparam int unsigned PartW = 2 * ByteW;  // one partial product
  localparam int unsigned Rows = 5;
  localparam int unsigned ProdW = 2 * ManW;
  localparam int unsigned HalfW = ProdW / 2;  // the rows are added in two halves
  localparam int unsigned ExpSumW = ExpW + 2;  // signed, holds the unbiased sum
  localparam int unsigned Stages = 5;
  localparam logic signed [ExpSumW-1:0] Bias = 10'sd127;
  localparam logic signed [ExpSumW-1:0] ExpInf = 10'sd255;

  typedef enum logic [1:0] {
    ClassNormal = 2'd0,
    ClassZero   = 2'd1,
    ClassInf    = 2'd2,
    ClassNan    = 2'd3
  } class_e;

  // VALID
  logic [Stages-1:0] valid_q;  // bit k: stage k + 1 holds an item

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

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

  // STAGE 1: UNPACK
  // The operands are registered before the products, so an input drives one flop. Each mantissa
  // is cleared where the other operand is zero, whose product is never used. Instances that share
  // an operand then hold different registers, which synthesis cannot merge into one heavily
  // loaded flop.
  class_e class_d, class_q1;
  logic sign_q1;
  logic signed [ExpSumW-1:0] exp_d, exp_q1;
  logic [ManW-1:0] a_man_q, b_man_q;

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

  assign exp_d = ExpSumW'(signed'({2'b00, a_exp})) + ExpSumW'(signed'({2'b00, b_exp})) - Bias;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_q1 <= class_d;
      sign_q1  <= a_sign ^ b_sign;
      exp_q1   <= exp_d;
      a_man_q  <= b_zero ? {1'b1, FracW'(0)} : a_man;
      b_man_q  <= a_zero ? {1'b1, FracW'(0)} : b_man;
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  class_e class_q2, class_q3, class_q4;
  logic sign_q2, sign_q3, sign_q4;
  logic signed [ExpSumW-1:0] exp_q2, exp_q3;
  logic [PartW-1:0] part_d[Bytes][Bytes];  // byte i of a times byte j of b
  logic [PartW-1:0] part_q[Bytes][Bytes];

  always_comb begin
    for (int i = 0; i < Bytes; i++) begin
      for (int j = 0; j < Bytes; j++) begin
        part_d[i][j] = a_man_q[ByteW*i+:ByteW] * b_man_q[ByteW*j+:ByteW];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      class_q2 <= class_q1;
      sign_q2  <= sign_q1;
      exp_q2   <= exp_q1;
      part_q   <= part_d;
    end
  end

  // STAGE 3: ROWS, BOTH HALVES
  // Products 16 bits apart in weight do not overlap, so the nine products form five rows. Both
  // halves of the rows are added side by side. The lower half keeps its carry of up to four for
  // the upper half, and the upper half cannot overflow 24 bits because the product is below 2^48.
  logic [ProdW-1:0] row         [Rows];
  logic [HalfW+2:0] low_sum;
  logic [HalfW-1:0] high_part;
  logic [HalfW-1:0] low_q;
  logic [      2:0] low_carry_q;
  logic [HalfW-1:0] high_part_q;

  assign row[0] = {part_q[2][2], part_q[1][1], part_q[0][0]};
  assign row[1] = ProdW'({part_q[1][2], part_q[0][1]}) << ByteW;
  assign row[2] = ProdW'({part_q[2][1], part_q[1][0]}) << ByteW;
  assign row[3] = ProdW'(part_q[0][2]) << (2 * ByteW);
  assign row[4] = ProdW'(part_q[2][0]) << (2 * ByteW);

  always_comb begin
    low_sum   = '0;
    high_part = '0;
    for (int k = 0; k < Rows; k++) begin
      low_sum   = low_sum + (HalfW + 3)'(row[k][HalfW-1:0]);
      high_part = high_part + row[k][ProdW-1:HalfW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      class_q3    <= class_q2;
      sign_q3     <= sign_q2;
      exp_q3      <= exp_q2;
      low_q       <= low_sum[HalfW-1:0];
      low_carry_q <= low_sum[HalfW+:3];
      high_part_q <= high_part;
    end
  end

  // STAGE 4: LOWER CARRY AND NORMALIZE
  // Normalizing here keeps the loaded top bit off the rounding carry chain of stage 5. The
  // exponent is prepared for every normalize and rounding carry, so stage 5 only selects.
  logic        [  HalfW-1:0] high_sum;
  logic                      top;
  logic        [   ManW-1:0] man_d;
  logic                      guard_d;
  logic                      sticky_d;
  logic                      top_q;
  logic        [   ManW-1:0] man_q;
  logic                      guard_q;
  logic                      sticky_q;
  logic signed [ExpSumW-1:0] exp_plus [3];
  logic [2:0] overflow_d, overflow_q;
  logic [2:0] underflow_d, underflow_q;
  logic [ExpW-1:0] field_d[3];
  logic [ExpW-1:0] field_q[3];

  assign high_sum = high_part_q + HalfW'(low_carry_q);
  assign top      = high_sum[HalfW-1];

  always_comb begin
    if (top) begin
      man_d    = high_sum;
      guard_d  = low_q[HalfW-1];
      sticky_d = |low_q[HalfW-2:0];
    end else begin
      man_d    = {high_sum[HalfW-2:0], low_q[HalfW-1]};
      guard_d  = low_q[HalfW-2];
      sticky_d = |low_q[HalfW-3:0];
    end
  end

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      exp_plus[k]    = exp_q3 + ExpSumW'(k);
      overflow_d[k]  = exp_plus[k] >= ExpInf;
      underflow_d[k] = exp_plus[k] <= 0;
      field_d[k]     = exp_plus[k][ExpW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      class_q4    <= class_q3;
      sign_q4     <= sign_q3;
      top_q       <= top;
      man_q       <= man_d;
      guard_q     <= guard_d;
      sticky_q    <= sticky_d;
      overflow_q  <= overflow_d;
      underflow_q <= underflow_d;
      for (int k = 0; k < 3; k++) begin
        field_q[k] <= field_d[k];
      end
    end
  end

  // STAGE 5: ROUND AND PACK
  logic [  ManW:0] man_round;
  logic [     1:0] exp_step;  // normalize plus rounding carry
  logic            step_overflow;
  logic            step_underflow;
  logic [ExpW-1:0] step_field;
  car_fp_t p_d, p_q;

  assign man_round = {1'b0, man_q} + (ManW + 1)'(guard_q && (sticky_q || man_q[0]));
  assign exp_step  = 2'(top_q) + 2'(man_round[ManW]);

  // EXPONENT SELECT
  // exp_step stops at two; three is decoded like two so that every read stays in range.
  always_comb begin
    unique case (exp_step)
      2'd0: begin
        step_overflow  = overflow_q[0];
        step_underflow = underflow_q[0];
        step_field     = field_q[0];
      end
      2'd1: begin
        step_overflow  = overflow_q[1];
        step_underflow = underflow_q[1];
        step_field     = field_q[1];
      end
      default: begin
        step_overflow  = overflow_q[2];
        step_underflow = underflow_q[2];
        step_field     = field_q[2];
      end
    endcase
  end

  always_comb begin
    unique case (class_q4)
      ClassNan:  p_d = CarFpQnan;
      ClassInf:  p_d = {sign_q4, CarFpPosInf[CarFpW-2:0]};
      ClassZero: p_d = {sign_q4, {(CarFpW - 1) {1'b0}}};
      default: begin
        if (step_overflow) begin
          p_d = {sign_q4, CarFpPosInf[CarFpW-2:0]};
        end else if (step_underflow) begin
          p_d = {sign_q4, {(CarFpW - 1) {1'b0}}};
        end else begin
          // A carry out of the rounding leaves a zero fraction.
          p_d = {sign_q4, step_field, man_round[FracW-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      p_q <= p_d;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign p_o     = p_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_package_a, CarFmulLat == Stages)
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)

`ifndef SYNTHESIS
  // Results are checked only for items whose operands were known. A caller that ties valid_i
  // high sends undefined operands while its own pipeline fills after reset.
  logic [Stages-1:0] known_q;

  always_ff @(posedge clk_i) begin
    known_q <= {known_q[Stages-2:0], !$isunknown({a_i, b_i})};
  end

  `CAR_ASSERT(exp_step_in_range_a,
              valid_q[3] && known_q[3] && (class_q4 == ClassNormal) |-> exp_step != 2'd3)
  `CAR_ASSERT(product_known_a, valid_o && known_q[Stages-1] |-> !$isunknown(p_o))
`endif

endmodule
