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
  localparam int unsigned SegW = 16;  // span of the stage 1 negation
  localparam int unsigned Segments = (InW + SegW - 1) / SegW;

  // VALID
  logic [Stages-1:0] valid_q;  // bit k: stage k + 1 holds an item

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // STAGE 1: SEGMENT NEGATION
  // A negative input is negated by inverting every bit above its lowest set bit. The OR of the
  // lower bits is formed here only inside each segment, so that no chain spans the whole input.
  // Stage 2 inverts a whole segment where a lower segment holds a set bit.
  logic sign_q1, sign_q2, sign_q3;
  logic [InW-1:0] below;  // bit i: a bit of its segment below i is set
  logic [Segments-1:0] seg_set_d, seg_set_q1;
  logic [InW-1:0] a_q1, neg_q1;

  always_comb begin
    below = a_i << 1;
    for (int i = 0; i < InW; i += SegW) begin
      below[i] = 1'b0;
    end
    for (int unsigned span = 1; span < SegW; span = span * 2) begin
      for (int i = InW - 1; i >= 0; i--) begin
        if (i % SegW >= span) begin
          below[i] = below[i] | below[i-span];
        end
      end
    end
  end

  always_comb begin
    seg_set_d = '0;
    for (int i = 0; i < InW; i++) begin
      seg_set_d[i/SegW] = seg_set_d[i/SegW] | a_i[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sign_q1    <= a_i[InW-1];
      a_q1       <= a_i;
      neg_q1     <= a_i ^ below;
      seg_set_q1 <= seg_set_d;
    end
  end

  // STAGE 2: MAGNITUDE AND LEADING ZEROS
  logic [Segments-1:0] lower_set;  // bit j: a segment below j holds a set bit
  logic [InW-1:0] mag, mag_q2;
  logic [LzW-1:0] lead_zeros_d, lead_zeros_q2, lead_zeros_q3;

  always_comb begin
    lower_set = '0;
    for (int j = 1; j < Segments; j++) begin
      lower_set[j] = lower_set[j-1] | seg_set_q1[j-1];
    end
  end

  always_comb begin
    for (int i = 0; i < InW; i++) begin
      if (!sign_q1) begin
        mag[i] = a_q1[i];
      end else if (lower_set[i/SegW]) begin
        mag[i] = !a_q1[i];
      end else begin
        mag[i] = neg_q1[i];
      end
    end
  end

  always_comb begin
    lead_zeros_d = LzW'(InW);
    for (int i = 0; i < InW; i++) begin
      if (mag[i]) begin
        lead_zeros_d = LzW'(InW - 1 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sign_q2       <= sign_q1;
      mag_q2        <= mag;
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
