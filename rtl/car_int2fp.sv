// Signed integer to FP32 conversion with round to nearest even.
module car_int2fp
  import car_pkg::*;
#(
    parameter int unsigned InW = CarAsumW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic signed [InW-1:0] a_i,
    output logic                  valid_o,
    output car_fp_t               f_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned PadW = InW + ManW + 1;  // room for a short input to reach the guard bit
  localparam int unsigned LzW = $clog2(InW + 1);
  localparam int unsigned Bias = 127;
  localparam int unsigned Stages = 4;

  // VALID
  logic [Stages-1:0] valid_q;  // bit k: stage k + 1 holds an item

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // STAGE 1: MAGNITUDE
  // A negative input is negated by inverting every bit above its lowest set bit. The OR of the
  // bits below each position is built as a prefix tree, so the stage is log2(InW) gates deep.
  logic sign_q1, sign_q2, sign_q3;
  logic [InW-1:0] below;  // bit i: a bit of a_i below i is set
  logic [InW-1:0] mag_d, mag_q1, mag_q2;

  always_comb begin
    below = a_i << 1;
    for (int unsigned span = 1; span < InW; span = span * 2) begin
      below = below | (below << span);
    end
  end

  assign mag_d = a_i ^ ({InW{a_i[InW-1]}} & below);

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sign_q1 <= a_i[InW-1];
      mag_q1  <= mag_d;
    end
  end

  // STAGE 2: LEADING ZEROS
  logic [LzW-1:0] lead_zeros_d, lead_zeros_q2, lead_zeros_q3;

  always_comb begin
    lead_zeros_d = LzW'(InW);
    for (int i = 0; i < InW; i++) begin
      if (mag_q1[i]) begin
        lead_zeros_d = LzW'(InW - 1 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sign_q2       <= sign_q1;
      mag_q2        <= mag_q1;
      lead_zeros_q2 <= lead_zeros_d;
    end
  end

  // STAGE 3: NORMALIZE
  logic [PadW-1:0] norm;
  logic [ManW-1:0] man_d, man_q;
  logic guard_d, guard_q;
  logic sticky_d, sticky_q;
  logic zero_d, zero_q;

  assign norm     = {mag_q2, {(ManW + 1) {1'b0}}} << lead_zeros_q2;
  assign man_d    = norm[PadW-1-:ManW];
  assign guard_d  = norm[PadW-1-ManW];
  assign sticky_d = |norm[PadW-2-ManW:0];
  assign zero_d   = (mag_q2 == '0);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      sign_q3       <= sign_q2;
      lead_zeros_q3 <= lead_zeros_q2;
      man_q         <= man_d;
      guard_q       <= guard_d;
      sticky_q      <= sticky_d;
      zero_q        <= zero_d;
    end
  end

  // STAGE 4: ROUND
  logic [  ManW:0] man_round;
  logic [ExpW-1:0] exp_round;
  car_fp_t f_d, f_q;

  assign man_round = {1'b0, man_q} + (ManW + 1)'(guard_q && (sticky_q || man_q[0]));
  assign exp_round = ExpW'(Bias + InW - 1) - ExpW'(lead_zeros_q3) + ExpW'(man_round[ManW]);
  assign f_d       = zero_q ? CarFpZero : {sign_q3, exp_round, man_round[FracW-1:0]};

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      f_q <= f_d;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign f_o     = f_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_package_a, CarI2fLat == Stages)
  `CAR_ASSERT_INIT(width_fits_exponent_a, (InW >= 2) && (InW <= 128))
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)

`ifndef SYNTHESIS
  // Results are checked only for items whose operands were known. A caller that ties valid_i
  // high sends undefined operands while its own pipeline fills after reset.
  logic [Stages-1:0] known_q;

  always_ff @(posedge clk_i) begin
    known_q <= {known_q[Stages-2:0], !$isunknown(a_i)};
  end

  `CAR_ASSERT(result_known_a, valid_o && known_q[Stages-1] |-> !$isunknown(f_o))
`endif

endmodule
