// FP32 reciprocal from a 256-entry seed and two Newton-Raphson steps.
module car_recip
  import car_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  car_fp_t x_i,
    output logic    valid_o,
    output car_fp_t r_o
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;  // m = M / 2^23
  localparam int unsigned HalfW = 16;
  localparam int unsigned IndexW = 8;
  localparam int unsigned SeedW = 12;  // y0 = Y0 / 2^12
  localparam int unsigned ErrW = 32;  // error terms, modulo 2^32
  localparam int unsigned ErrTopW = 16;  // error bits kept for a correction
  localparam int unsigned Y1W = 28;  // y1 = Y1 / 2^28
  localparam int unsigned Y1tW = 25;  // y1 truncated to 2^-24
  localparam int unsigned Y1hW = 16;  // y1 truncated to 2^-15
  localparam int unsigned Y2W = 31;  // y2 = Y2 / 2^30
  localparam int unsigned FieldW = ExpW + 2;
  localparam int unsigned PieceW = 12;  // operand split of the M Y products
  localparam int unsigned PartW = 2 * PieceW;
  localparam int unsigned SplitW = PieceW / 2;  // split of y1 in the low-low product
  localparam int unsigned ByteW = 8;  // operand split of the Y E products
  localparam int unsigned E0W = 16;  // bits 27:12 of M Y0
  localparam int unsigned Step1W = Y1hW + ErrTopW + 1 - ByteW;  // Y1 E1 at 2^-8
  localparam int unsigned Stages = 11;

  typedef enum logic [1:0] {
    ClassNormal = 2'd0,
    ClassZero   = 2'd1,
    ClassInf    = 2'd2,
    ClassNan    = 2'd3
  } class_e;

  typedef struct packed {
    class_e                   kind;
    logic                     sign;
    logic signed [FieldW-1:0] field;  // result exponent before the rounding carry
  } side_t;

  // VALID
  logic [Stages-1:0] valid_q;  // bit k: stage k + 1 holds an item

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // SIDE PIPELINE
  side_t side_d;
  side_t side_q [Stages-1];

  always_comb begin
    side_d.sign  = x_i[CarFpW-1];
    side_d.field = FieldW'(signed'(10'sd253)) - FieldW'(signed'({2'b00, x_i[CarFpW-2-:ExpW]}));
    if (x_i[CarFpW-2-:ExpW] == '0) begin
      side_d.kind = ClassZero;
    end else if (x_i[CarFpW-2-:ExpW] == '1) begin
      side_d.kind = (x_i[FracW-1:0] == '0) ? ClassInf : ClassNan;
    end else begin
      side_d.kind = ClassNormal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      side_q[0] <= side_d;
    end
    for (int i = 1; i < Stages - 1; i++) begin
      if (valid_q[i-1]) begin
        side_q[i] <= side_q[i-1];
      end
    end
  end

  // STAGE 1: SEED
  logic [SeedW-1:0] seed;
  logic [ ManW-1:0] man_q1;
  logic [SeedW-1:0] seed_q1;

  car_recip_table u_table (
      .index_i(x_i[FracW-1-:IndexW]),
      .seed_o (seed)
  );

  // STAGE 2: M TIMES Y0
  // Only the low 28 bits of M Y0 are formed, because M Y0 is within 2^-8 of one and stage 3
  // keeps bits 27:12 of its negation.
  logic [PartW-1:0] seed_low_q2;  // M[11:0] Y0
  logic [E0W-1:0] seed_high_q2;  // M[23:12] Y0, low bits
  logic [ManW-1:0] man_q2;
  logic [SeedW-1:0] seed_q2;

  // STAGE 3: E0 = 1 - M Y0
  logic [E0W+PieceW-1:0] seed_product;
  logic [E0W+PieceW-1:0] error0;
  logic signed [ErrTopW-1:0] error0_q3;
  logic [ManW-1:0] man_q3;
  logic [SeedW-1:0] seed_q3;

  assign seed_product = (E0W + PieceW)'(seed_low_q2) + {seed_high_q2, {PieceW{1'b0}}};
  assign error0 = -seed_product;

  // STAGE 4: Y0 TIMES E0, BY BYTES OF E0
  logic [SeedW+ByteW-1:0] step0_low_q4;
  logic signed [SeedW+ByteW:0] step0_high_q4;
  logic [ManW-1:0] man_q4;
  logic [SeedW-1:0] seed_q4;

  // STAGE 5: Y1 = Y0 + Y0 E0
  // The product is Y0 E0 = step0_high 2^8 + step0_low, and y1 takes it shifted down by 7.
  logic [Y1W-1:0] y1;
  logic [Y1tW-1:0] y1_q5;
  logic [ManW-1:0] man_q5;

  assign y1 = (Y1W'(seed_q4) << HalfW) + (Y1W'(step0_high_q4) << 1) + Y1W'(step0_low_q4 >> 7);

  // STAGE 6: M TIMES Y1, LOW 32 BITS
  // The low-low product is kept as two halves, split on y1 and added in stage 7, which shortens
  // the longest product of this stage.
  logic [PieceW+SplitW-1:0] low_low_q6[2];  // M[11:0] Y1[5:0], M[11:0] Y1[11:6]
  logic [ErrW-PieceW-1:0] low_high_q6;
  logic [ErrW-PieceW-1:0] high_low_q6;
  logic [ErrW-2*PieceW-1:0] high_high_q6;
  logic [Y1tW-1:0] y1_q6;

  // STAGE 7: E1 = 1 - M Y1
  // Bits 11:0 of M Y1 come from the low-low product alone.
  logic [PartW-1:0] low_low;
  logic [ErrW-PieceW-1:0] error1_upper;
  logic signed [ErrTopW-1:0] error1_q7;
  logic [Y1tW-1:0] y1_q7;

  assign low_low = PartW'(low_low_q6[0]) + (PartW'(low_low_q6[1]) << SplitW);
  assign error1_upper = (ErrW - PieceW)'(0) - (ErrW - PieceW)'(low_low[PartW-1:PieceW])
                      - low_high_q6 - high_low_q6 - {high_high_q6, {PieceW{1'b0}}}
                      - (ErrW - PieceW)'(low_low[PieceW-1:0] != '0);

  // STAGE 8: Y1 TIMES E1, BY BYTES OF E1
  logic [Y1hW+ByteW-1:0] step1_low_q8;
  logic signed [Y1hW+ByteW:0] step1_high_q8;
  logic [Y1tW-1:0] y1_q8;

  // STAGE 9: Y1 E1 SHIFTED DOWN BY 8
  // Y1 E1 = step1_high 2^8 + step1_low. Flooring away the low byte of step1_low here and the
  // next byte in stage 10 gives the same result as one shift by 16.
  logic signed [Step1W-1:0] step1_q9;
  logic [Y1tW-1:0] y1_q9;

  // STAGE 10: Y2 = Y1 + Y1 E1
  logic [Y2W-1:0] y2_q10;

  // STAGE REGISTERS
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      man_q1  <= {1'b1, x_i[FracW-1:0]};
      seed_q1 <= seed;
    end

    if (valid_q[0]) begin
      seed_low_q2  <= man_q1[PieceW-1:0] * seed_q1;
      seed_high_q2 <= E0W'(man_q1[ManW-1:PieceW] * seed_q1);
      man_q2       <= man_q1;
      seed_q2      <= seed_q1;
    end

    if (valid_q[1]) begin
      error0_q3 <= ErrTopW'(error0 >> PieceW);
      man_q3    <= man_q2;
      seed_q3   <= seed_q2;
    end

    if (valid_q[2]) begin
      step0_low_q4  <= seed_q3 * error0_q3[ByteW-1:0];
      step0_high_q4 <= $signed({1'b0, seed_q3}) * $signed(error0_q3[ErrTopW-1:ByteW]);
      man_q4        <= man_q3;
      seed_q4       <= seed_q3;
    end

    if (valid_q[3]) begin
      y1_q5  <= Y1tW'(y1 >> 4);
      man_q5 <= man_q4;
    end

    if (valid_q[4]) begin
      low_low_q6[0] <= man_q5[PieceW-1:0] * y1_q5[SplitW-1:0];
      low_low_q6[1] <= man_q5[PieceW-1:0] * y1_q5[PieceW-1:SplitW];
      low_high_q6   <= (ErrW - PieceW)'(man_q5[PieceW-1:0] * y1_q5[2*PieceW-1:PieceW]);
      high_low_q6   <= (ErrW - PieceW)'(man_q5[ManW-1:PieceW] * y1_q5[PieceW-1:0]);
      high_high_q6  <= (ErrW - 2 * PieceW)'(man_q5[ManW-1:PieceW] * y1_q5[2*PieceW-1:PieceW]);
      y1_q6         <= y1_q5;
    end

    if (valid_q[5]) begin
      error1_q7 <= ErrTopW'(error1_upper >> (ErrW - PieceW - ErrTopW));
      y1_q7     <= y1_q6;
    end

    if (valid_q[6]) begin
      step1_low_q8  <= y1_q7[Y1tW-1-:Y1hW] * error1_q7[ByteW-1:0];
      step1_high_q8 <= $signed({1'b0, y1_q7[Y1tW-1-:Y1hW]}) * $signed(error1_q7[ErrTopW-1:ByteW]);
      y1_q8         <= y1_q7;
    end

    if (valid_q[7]) begin
      step1_q9 <= Step1W'(step1_high_q8) + Step1W'(step1_low_q8 >> ByteW);
      y1_q9    <= y1_q8;
    end

    if (valid_q[8]) begin
      y2_q10 <= Y2W'((Y2W'(y1_q9) << 6) + Y2W'(step1_q9 >>> ByteW));
    end
  end

  // STAGE 11: ROUND AND PACK
  // y2 lies in (1/2, 1), so bit 29 leads; a carry out of the rounding gives exactly one.
  logic        [  ManW-1:0] man;
  logic                     guard;
  logic                     sticky;
  logic        [    ManW:0] man_round;
  logic signed [FieldW-1:0] field;
  side_t                    side;
  car_fp_t r_d, r_q;

  assign side      = side_q[Stages-2];
  assign man       = y2_q10[Y2W-2-:ManW];
  assign guard     = y2_q10[Y2W-2-ManW];
  assign sticky    = |y2_q10[Y2W-3-ManW:0];
  assign man_round = {1'b0, man} + (ManW + 1)'(guard && (sticky || man[0]));
  assign field     = side.field + FieldW'(man_round[ManW]);

  always_comb begin
    unique case (side.kind)
      ClassNan:  r_d = CarFpQnan;
      ClassZero: r_d = {side.sign, CarFpPosInf[CarFpW-2:0]};
      ClassInf:  r_d = {side.sign, {(CarFpW - 1) {1'b0}}};
      default: begin
        if (field <= 0) begin
          r_d = {side.sign, {(CarFpW - 1) {1'b0}}};
        end else begin
          r_d = {side.sign, field[ExpW-1:0], man_round[FracW-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Stages-2]) begin
      r_q <= r_d;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign r_o     = r_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_package_a, CarRecipLat == Stages)
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)

`ifndef SYNTHESIS
  // Results are checked only for items whose operands were known. A caller that ties valid_i
  // high sends undefined operands while its own pipeline fills after reset.
  logic [Stages-1:0] known_q;

  always_ff @(posedge clk_i) begin
    known_q <= {known_q[Stages-2:0], !$isunknown(x_i)};
  end

  logic estimate_check;

  assign estimate_check = valid_q[Stages-2] && known_q[Stages-2] && (side.kind == ClassNormal);

  `CAR_ASSERT(estimate_in_range_a, estimate_check |-> y2_q10[Y2W-1-:2] == 2'b01)
  `CAR_ASSERT(result_known_a, valid_o && known_q[Stages-1] |-> !$isunknown(r_o))
`endif

endmodule
