// Signed integer to FP32 conversion that holds while en_i is low, for the stalling setup pipeline.
module car_int2fp_hold
  import car_pkg::*;
#(
    parameter int unsigned InW = CarAsumW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    input  logic signed [InW-1:0] a_i,
    output car_fp_t               f_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned PadW = InW + ManW + 1;  // room for a short input to reach the guard bit
  localparam int unsigned LzW = $clog2(InW + 1);
  localparam int unsigned Bias = 127;
  localparam int unsigned SegW = 24;  // carry-select segment of the negation
  localparam int unsigned Segments = (InW + SegW - 1) / SegW;
  localparam int unsigned SegPadW = Segments * SegW;
  localparam int unsigned Stages = 4;

  // STAGE 1: MAGNITUDE
  // The negation adds one to the inverted input. Each segment is incremented on its own and
  // takes the increment only while every segment below it is all ones.
  logic sign_q1, sign_q2, sign_q3;
  logic [InW-1:0] inverted;
  logic [SegPadW-1:0] inverted_pad;
  logic [SegPadW-1:0] incremented;
  logic [InW-1:0] mag_d, mag_q1, mag_q2;

  assign inverted     = a_i[InW-1] ? ~a_i : a_i;
  assign inverted_pad = SegPadW'(inverted);

  always_comb begin
    logic carry;
    carry = a_i[InW-1];
    for (int j = 0; j < Segments; j++) begin
      incremented[j*SegW+:SegW] = carry ? inverted_pad[j*SegW+:SegW] + 1'b1
                                         : inverted_pad[j*SegW+:SegW];
      carry = carry && (&inverted_pad[j*SegW+:SegW]);
    end
  end

  assign mag_d = incremented[InW-1:0];

  if (SegPadW > InW) begin : gen_pad
    logic unused_pad;

    assign unused_pad = ^incremented[SegPadW-1:InW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_q1 <= 1'b0;
      mag_q1  <= '0;
    end else if (en_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_q2       <= 1'b0;
      mag_q2        <= '0;
      lead_zeros_q2 <= '0;
    end else if (en_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_q3       <= 1'b0;
      lead_zeros_q3 <= '0;
      man_q         <= '0;
      guard_q       <= 1'b0;
      sticky_q      <= 1'b0;
      zero_q        <= 1'b1;
    end else if (en_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_q <= '0;
    end else if (en_i) begin
      f_q <= f_d;
    end
  end

  assign f_o = f_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_package_a, CarI2fLat == Stages)
  `CAR_ASSERT_INIT(width_fits_exponent_a, (InW >= 2) && (InW <= 128))

endmodule
