// FP32 adder: compare, swap and align, add, normalize, then round.
module car_fp_add
  import car_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  car_fp_t a_i,
    input  car_fp_t b_i,
    output logic    valid_o,
    output car_fp_t s_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned MagW = CarFpW - 1;
  localparam int unsigned ExtW = ManW + 3;  // mantissa, guard, round, sticky
  localparam int unsigned WideW = ManW + ExtW;  // alignment shifter
  localparam int unsigned SumW = ExtW + 1;
  localparam int unsigned LowW = SumW / 2;  // carry-select split of the add
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned LzW = $clog2(ExtW + 1);
  localparam int unsigned ExpSumW = ExpW + 2;  // signed exponent while normalizing
  localparam int unsigned Stages = 5;
  localparam logic signed [ExpSumW-1:0] ExpInf = 10'sd255;

  typedef enum logic [1:0] {
    ClassNormal = 2'd0,
    ClassInf    = 2'd1,
    ClassNan    = 2'd2
  } class_e;

  // Leading zeros of a 27-bit word, as a tree of 3-bit groups
  function automatic logic [LzW-1:0] lead_zeros(logic [ExtW-1:0] value);
    logic [LzW-1:0] count;
    logic           found;
    count = LzW'(ExtW);
    found = 1'b0;
    for (int group = 0; group < ExtW / 3; group++) begin
      logic [2:0] bits;
      bits = value[ExtW-1-3*group-:3];
      if (!found && (bits != '0)) begin
        found = 1'b1;
        count = LzW'(3 * group) + (bits[2] ? LzW'(0) : (bits[1] ? LzW'(1) : LzW'(2)));
      end
    end
    return count;
  endfunction

  // VALID
  logic [Stages-1:0] valid_q;  // bit k: stage k + 1 holds an item

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // STAGE 1: COMPARE MAGNITUDES
  logic a_sign, b_sign;
  logic [ExpW-1:0] a_exp, b_exp;
  logic [FracW-1:0] a_frac, b_frac;
  logic a_inf, b_inf, a_nan, b_nan;
  logic [MagW-1:0] a_mag, b_mag;
  logic [MagW-1:0] a_mag_q, b_mag_q;
  logic [ExpW-1:0] diff_ab_q, diff_ba_q;
  logic swap_q;
  class_e class_d, class_q1, class_q2, class_q3, class_q4;
  logic inf_sign_d;
  logic sign_q1, sign_q2, sign_q3, sign_q4;
  logic sub_q1, sub_q2;
  logic both_neg_q1, both_neg_q2, both_neg_q3, both_neg_q4;

  assign {a_sign, a_exp, a_frac} = a_i;
  assign {b_sign, b_exp, b_frac} = b_i;

  assign a_inf                   = (a_exp == '1) && (a_frac == '0);
  assign b_inf                   = (b_exp == '1) && (b_frac == '0);
  assign a_nan                   = (a_exp == '1) && (a_frac != '0);
  assign b_nan                   = (b_exp == '1) && (b_frac != '0);

  // Denormal inputs become zero here.
  assign a_mag                   = (a_exp == '0) ? '0 : a_i[MagW-1:0];
  assign b_mag                   = (b_exp == '0) ? '0 : b_i[MagW-1:0];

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

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      class_q1    <= class_d;
      sign_q1     <= (class_d == ClassInf) ? inf_sign_d : ((b_mag > a_mag) ? b_sign : a_sign);
      sub_q1      <= a_sign ^ b_sign;
      both_neg_q1 <= a_sign && b_sign;
      swap_q      <= b_mag > a_mag;
      a_mag_q     <= a_mag;
      b_mag_q     <= b_mag;
      diff_ab_q   <= a_mag[MagW-1-:ExpW] - b_mag[MagW-1-:ExpW];
      diff_ba_q   <= b_mag[MagW-1-:ExpW] - a_mag[MagW-1-:ExpW];
    end
  end

  // STAGE 2: SWAP AND ALIGN
  logic [ MagW-1:0] big_mag;
  logic [ MagW-1:0] small_mag;
  logic [ ExpW-1:0] diff;
  logic [ ManW-1:0] small_man;
  logic [WideW-1:0] wide;
  logic [ExtW-1:0] aligned_d, aligned_q;
  logic [ExtW-1:0] big_ext_q;
  logic [ExpW-1:0] exp_q2, exp_q3;

  assign big_mag   = swap_q ? b_mag_q : a_mag_q;
  assign small_mag = swap_q ? a_mag_q : b_mag_q;
  assign diff      = swap_q ? diff_ba_q : diff_ab_q;
  assign small_man = {small_mag != '0, small_mag[FracW-1:0]};
  assign wide      = {small_man, {ExtW{1'b0}}} >> diff;

  always_comb begin
    if (diff >= ExpW'(ExtW)) begin
      aligned_d = {{(ExtW - 1) {1'b0}}, small_man != '0};
    end else begin
      aligned_d = {wide[WideW-1-:ExtW-1], |wide[WideW-ExtW:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      class_q2    <= class_q1;
      sign_q2     <= sign_q1;
      sub_q2      <= sub_q1;
      both_neg_q2 <= both_neg_q1;
      exp_q2      <= big_mag[MagW-1-:ExpW];
      big_ext_q   <= {big_mag != '0, big_mag[FracW-1:0], 3'b000};
      aligned_q   <= aligned_d;
    end
  end

  // STAGE 3: ADD
  // The upper half is formed for both carries of the lower half and selected.
  logic [SumW-1:0] addend;
  logic [  LowW:0] low_sum;
  logic [HighW-1:0] high_sum, high_sum_inc;
  logic [SumW-1:0] sum_d, sum_q;

  assign addend = sub_q2 ? ~{1'b0, aligned_q} : {1'b0, aligned_q};
  assign low_sum = {1'b0, big_ext_q[LowW-1:0]} + {1'b0, addend[LowW-1:0]} + (LowW + 1)'(sub_q2);
  assign high_sum = {1'b0, big_ext_q[ExtW-1:LowW]} + addend[SumW-1:LowW];
  assign high_sum_inc = {1'b0, big_ext_q[ExtW-1:LowW]} + addend[SumW-1:LowW] + 1'b1;
  assign sum_d = {low_sum[LowW] ? high_sum_inc : high_sum, low_sum[LowW-1:0]};

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      class_q3    <= class_q2;
      sign_q3     <= sign_q2;
      both_neg_q3 <= both_neg_q2;
      exp_q3      <= exp_q2;
      sum_q       <= sum_d;
    end
  end

  // STAGE 4: NORMALIZE
  // A left shift by more than one only follows a near cancellation, where the aligned operand
  // had no sticky bits, so the shift is exact. The exponent is prepared with and without the
  // rounding carry.
  logic [ LzW-1:0] shift;
  logic [ExtW-1:0] norm;
  logic [ManW-1:0] man_d, man_q;
  logic guard_d, guard_q;
  logic sticky_d, sticky_q;
  logic zero_d, zero_q;
  logic signed [ExpSumW-1:0] exp_base;
  logic signed [ExpSumW-1:0] shift_wide;
  logic signed [ExpSumW-1:0] exp_top[2];  // exponent after a carry out of the add
  logic signed [ExpSumW-1:0] exp_left[2];  // exponent after the left shift
  logic [1:0] overflow_d, overflow_q;
  logic [1:0] underflow_d, underflow_q;
  logic [ExpW-1:0] field_d[2];
  logic [ExpW-1:0] field_q[2];

  assign shift = lead_zeros(sum_q[ExtW-1:0]);
  assign norm  = sum_q[ExtW-1:0] << shift;

  always_comb begin
    if (sum_q[SumW-1]) begin
      man_d    = sum_q[SumW-1-:ManW];
      guard_d  = sum_q[SumW-1-ManW];
      sticky_d = |sum_q[SumW-2-ManW:0];
    end else begin
      man_d    = norm[ExtW-1-:ManW];
      guard_d  = norm[ExtW-1-ManW];
      sticky_d = |norm[ExtW-2-ManW:0];
    end
  end

  assign zero_d = (sum_q == '0);

  // EXPONENT RANGE
  // The range checks compare the shift with thresholds taken from the exponent alone, so that
  // no subtraction lies between the leading-zero count and the flags.
  assign exp_base = ExpSumW'(signed'({2'b00, exp_q3}));
  assign shift_wide = ExpSumW'(shift);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      exp_top[k]  = exp_base + ExpSumW'(k + 1);
      exp_left[k] = exp_base + ExpSumW'(k) - shift_wide;
      if (sum_q[SumW-1]) begin
        overflow_d[k]  = exp_top[k] >= ExpInf;
        underflow_d[k] = exp_top[k] <= 0;
        field_d[k]     = exp_top[k][ExpW-1:0];
      end else begin
        overflow_d[k]  = shift_wide <= exp_base + ExpSumW'(k) - ExpInf;
        underflow_d[k] = shift_wide >= exp_base + ExpSumW'(k);
        field_d[k]     = exp_left[k][ExpW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      class_q4    <= class_q3;
      sign_q4     <= sign_q3;
      both_neg_q4 <= both_neg_q3;
      man_q       <= man_d;
      guard_q     <= guard_d;
      sticky_q    <= sticky_d;
      zero_q      <= zero_d;
      overflow_q  <= overflow_d;
      underflow_q <= underflow_d;
      for (int k = 0; k < 2; k++) begin
        field_q[k] <= field_d[k];
      end
    end
  end

  // STAGE 5: ROUND AND PACK
  logic [ManW:0] man_round;
  logic          carry;
  car_fp_t s_d, s_q;

  assign man_round = {1'b0, man_q} + (ManW + 1)'(guard_q && (sticky_q || man_q[0]));
  assign carry     = man_round[ManW];

  always_comb begin
    unique case (class_q4)
      ClassNan: s_d = CarFpQnan;
      ClassInf: s_d = {sign_q4, CarFpPosInf[CarFpW-2:0]};
      default: begin
        if (zero_q) begin
          // Exact cancellation is +0, and -0 + -0 is -0.
          s_d = {both_neg_q4, {(CarFpW - 1) {1'b0}}};
        end else if (overflow_q[carry]) begin
          s_d = {sign_q4, CarFpPosInf[CarFpW-2:0]};
        end else if (underflow_q[carry]) begin
          s_d = {sign_q4, {(CarFpW - 1) {1'b0}}};
        end else begin
          s_d = {sign_q4, field_q[carry], man_round[FracW-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s_q <= s_d;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign s_o     = s_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_package_a, CarFaddLat == Stages)
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)

`ifndef SYNTHESIS
  // Results are checked only for items whose operands were known. A caller that ties valid_i
  // high sends undefined operands while its own pipeline fills after reset.
  logic [Stages-1:0] known_q;

  always_ff @(posedge clk_i) begin
    known_q <= {known_q[Stages-2:0], !$isunknown({a_i, b_i})};
  end

  `CAR_ASSERT(sum_known_a, valid_o && known_q[Stages-1] |-> !$isunknown(s_o))
`endif

endmodule
