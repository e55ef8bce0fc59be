// Level of detail of one pixel from its four texel-space derivatives.
module car_lod_level
  import car_pkg::*;
#(
  parameter  int unsigned ShiftW    = 9,
  localparam int unsigned ExpW      = 8,
  localparam int unsigned Log2FracW = 12
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     valid_i,
  input  car_fp_t                  dudx_i,
  input  car_fp_t                  dudy_i,
  input  car_fp_t                  dvdx_i,
  input  car_fp_t                  dvdy_i,
  input  logic    [    ShiftW-1:0] shift_u_i,    // power of two applied to the u derivatives
  input  logic    [    ShiftW-1:0] shift_v_i,
  input  logic    [      ExpW-1:0] scale_exp_i,  // biased exponent of the common factor
  input  logic    [ Log2FracW-1:0] scale_log_i,  // log2 of its mantissa
  output logic                     valid_o,
  output car_lod_t                 lod_o
);

  `include "car_assert.svh"

  localparam int unsigned Derivs = 4;  // dudx, dudy, dvdx, dvdy
  localparam int unsigned ManW = 23;
  localparam int unsigned WideExpW = ExpW + 4;  // signed, biased exponent after the shift
  localparam int unsigned IndexW = 8;
  localparam int unsigned LodFracW = 8;
  localparam int unsigned Log2W = WideExpW + Log2FracW;  // signed log2 of the length
  localparam int unsigned RoundShift = Log2FracW + 1 - LodFracW;  // halve, keep 8 fractional bits
  localparam int unsigned SideLat = CarFmulLat + CarFaddLat;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam int signed ExpBias = 127;

  `CAR_ASSERT_INIT(round_shift_a, RoundShift >= 1 && RoundShift + CarLodW <= Log2W)
  `CAR_ASSERT_INIT(shift_width_a, ShiftW + 2 < WideExpW)

  typedef logic signed [WideExpW-1:0] wide_exp_t;

  localparam wide_exp_t ExpFloor = {1'b1, {(WideExpW - 1) {1'b0}}};

  // SHIFTED EXPONENTS
  // The shift and the exponent of the common factor go into a wide exponent, so that nothing
  // overflows before the log.
  car_fp_t   [Derivs-1:0]             deriv_in;
  logic      [Derivs-1:0][ShiftW-1:0] shift_in;
  wide_exp_t                          scale_offset;
  logic                               in_valid_q;
  wide_exp_t [Derivs-1:0]             exp_q;
  logic      [Derivs-1:0][  ManW-1:0] man_q;
  logic      [Derivs-1:0]             zero_q;
  logic                               special_q;  // infinity or NaN
  logic      [Log2FracW-1:0]          scale_log_q;

  assign deriv_in     = {dvdy_i, dvdx_i, dudy_i, dudx_i};
  assign shift_in     = {shift_v_i, shift_v_i, shift_u_i, shift_u_i};
  assign scale_offset = wide_exp_t'(scale_exp_i) - wide_exp_t'(ExpBias);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      special_q   <= scale_exp_i == ExpMax;
      scale_log_q <= scale_log_i;
      for (int unsigned i = 0; i < Derivs; i++) begin
        exp_q[i] <= wide_exp_t'(deriv_in[i][CarFpW-2-:ExpW]) + wide_exp_t'(shift_in[i]) +
                    scale_offset;
        man_q[i] <= deriv_in[i][ManW-1:0];
        zero_q[i] <= deriv_in[i][CarFpW-2-:ExpW] == '0;
        if (deriv_in[i][CarFpW-2-:ExpW] == ExpMax) begin
          special_q <= 1'b1;
        end
      end
    end
  end

  // LARGEST EXPONENT
  // A zero derivative takes the lowest wide exponent, because the others can lie below zero.
  wide_exp_t                          exp_pair_0;
  wide_exp_t                          exp_pair_1;
  logic                               top_valid_q;
  wide_exp_t                          exp_top_q;
  wide_exp_t [Derivs-1:0]             exp_top_in_q;
  logic      [Derivs-1:0][  ManW-1:0] man_top_q;
  logic      [Derivs-1:0]             zero_top_q;
  logic                               special_top_q;
  logic      [Log2FracW-1:0]          scale_log_top_q;

  function automatic wide_exp_t live_exp(wide_exp_t exponent, logic zero);
    return zero ? ExpFloor : exponent;
  endfunction

  assign exp_pair_0 = (live_exp(exp_q[0], zero_q[0]) > live_exp(exp_q[1], zero_q[1])) ?
      live_exp(exp_q[0], zero_q[0]) : live_exp(exp_q[1], zero_q[1]);
  assign exp_pair_1 = (live_exp(exp_q[2], zero_q[2]) > live_exp(exp_q[3], zero_q[3])) ?
      live_exp(exp_q[2], zero_q[2]) : live_exp(exp_q[3], zero_q[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_valid_q <= 1'b0;
    end else begin
      top_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      exp_top_q       <= (exp_pair_0 > exp_pair_1) ? exp_pair_0 : exp_pair_1;
      exp_top_in_q    <= exp_q;
      man_top_q       <= man_q;
      zero_top_q      <= zero_q;
      special_top_q   <= special_q;
      scale_log_top_q <= scale_log_q;
    end
  end

  // COMMON EXPONENT
  // Every derivative is scaled so that the largest lies in [1, 2). One more than 2^126 below it
  // is flushed, which changes the squared length by less than 2^-250.
  wide_exp_t [Derivs-1:0] exp_norm;
  logic                   norm_valid_q;
  car_fp_t   [Derivs-1:0] norm_q;
  wide_exp_t              exp_top_norm_q;
  logic                   all_zero_q;
  logic                   special_norm_q;
  logic [Log2FracW-1:0]   scale_log_norm_q;

  always_comb begin
    for (int unsigned i = 0; i < Derivs; i++) begin
      exp_norm[i] = exp_top_in_q[i] - exp_top_q + wide_exp_t'(ExpBias);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= top_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (top_valid_q) begin
      for (int unsigned i = 0; i < Derivs; i++) begin
        if (zero_top_q[i] || exp_norm[i] < wide_exp_t'(1)) begin
          norm_q[i] <= CarFpZero;
        end else begin
          norm_q[i] <= {1'b0, exp_norm[i][ExpW-1:0], man_top_q[i]};
        end
      end
      exp_top_norm_q   <= exp_top_q;
      all_zero_q       <= &zero_top_q;
      special_norm_q   <= special_top_q;
      scale_log_norm_q <= scale_log_top_q;
    end
  end

  // SQUARES
  car_fp_t [Derivs-1:0] square;
  logic    [Derivs-1:0] square_valid;

  for (genvar i = 0; i < Derivs; i++) begin : gen_square
    car_fp_mul u_square (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(norm_valid_q),
      .a_i    (norm_q[i]),
      .b_i    (norm_q[i]),
      .valid_o(square_valid[i]),
      .p_o    (square[i])
    );
  end

  // SQUARED LENGTHS
  car_fp_t length_x;
  car_fp_t length_y;
  logic    length_x_valid;
  logic    length_y_valid;

  car_fp_add u_length_x (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(square_valid[0]),
    .a_i    (square[0]),
    .b_i    (square[2]),
    .valid_o(length_x_valid),
    .s_o    (length_x)
  );

  car_fp_add u_length_y (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(square_valid[1]),
    .a_i    (square[1]),
    .b_i    (square[3]),
    .valid_o(length_y_valid),
    .s_o    (length_y)
  );

  logic                 side_valid;
  wide_exp_t            exp_top_late;
  logic                 all_zero_late;
  logic                 special_late;
  logic [Log2FracW-1:0] scale_log_late;

  car_delay #(
    .Width (WideExpW + 2 + Log2FracW),
    .Cycles(SideLat)
  ) u_delay_side (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(norm_valid_q),
    .d_i    ({exp_top_norm_q, all_zero_q, special_norm_q, scale_log_norm_q}),
    .valid_o(side_valid),
    .q_o    ({exp_top_late, all_zero_late, special_late, scale_log_late})
  );

  // LARGER LENGTH
  // Both are sums of squares, so the magnitudes compare as integers.
  logic                 max_valid_q;
  logic [CarFpW-2:0]    length_max_q;
  wide_exp_t            exp_top_max_q;
  logic                 all_zero_max_q;
  logic                 special_max_q;
  logic [Log2FracW-1:0] scale_log_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_valid_q <= 1'b0;
    end else begin
      max_valid_q <= side_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_valid) begin
      if (length_x[CarFpW-2:0] >= length_y[CarFpW-2:0]) begin
        length_max_q <= length_x[CarFpW-2:0];
      end else begin
        length_max_q <= length_y[CarFpW-2:0];
      end
      exp_top_max_q   <= exp_top_late;
      all_zero_max_q  <= all_zero_late;
      special_max_q   <= special_late;
      scale_log_max_q <= scale_log_late;
    end
  end

  // LOG2 OF THE LENGTH
  // The length is at least one unless every derivative is zero, so its exponent field is not zero.
  logic      [Log2FracW-1:0] mant_log2;
  logic                      log_valid_q;
  logic      [Log2FracW-1:0] mant_log2_q;
  wide_exp_t                 log2_int_q;
  logic                      all_zero_log_q;
  logic                      special_log_q;
  logic      [Log2FracW-1:0] scale_log_log_q;

  car_lod_log2_table u_log2_table (
    .index_i(length_max_q[ManW-1-:IndexW]),
    .log2_o (mant_log2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= max_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (max_valid_q) begin
      mant_log2_q     <= mant_log2;
      log2_int_q      <= wide_exp_t'(length_max_q[CarFpW-2 -: ExpW]) - wide_exp_t'(ExpBias) +
                         ((exp_top_max_q - wide_exp_t'(ExpBias)) <<< 1);
      all_zero_log_q  <= all_zero_max_q || length_max_q[CarFpW-2-:ExpW] == '0;
      special_log_q   <= special_max_q || length_max_q[CarFpW-2-:ExpW] == ExpMax;
      scale_log_log_q <= scale_log_max_q;
    end
  end

  // FACTOR MANTISSA AND ROUNDING
  // The mantissa of the common factor enters the squared length twice.
  logic signed [Log2W-1:0] length_log2_q;
  logic                    sum_valid_q;
  logic                    all_zero_sum_q;
  logic                    special_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= log_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid_q) begin
      length_log2_q  <= $signed({log2_int_q, mant_log2_q}) +
                        $signed(Log2W'({scale_log_log_q, 1'b0})) +
                        Log2W'(1 << (RoundShift - 1));
      all_zero_sum_q <= all_zero_log_q;
      special_sum_q  <= special_log_q;
    end
  end

  // HALVE AND CLAMP
  logic signed [Log2W-RoundShift-1:0] lod_wide;
  car_lod_t                           lod_d;

  assign lod_wide = length_log2_q[Log2W-1:RoundShift];

  always_comb begin
    if (special_sum_q) begin
      lod_d = CarLodMax;
    end else if (all_zero_sum_q) begin
      lod_d = CarLodMin;
    end else if (lod_wide > (Log2W - RoundShift)'(CarLodMax)) begin
      lod_d = CarLodMax;
    end else if (lod_wide < (Log2W - RoundShift)'(CarLodMin)) begin
      lod_d = CarLodMin;
    end else begin
      lod_d = lod_wide[CarLodW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      lod_o <= lod_d;
    end
  end

  // CHECKS
  `CAR_ASSERT(square_valid_a, square_valid == {Derivs{square_valid[0]}})
  `CAR_ASSERT(length_valid_a, length_x_valid == side_valid && length_y_valid == side_valid)
  `CAR_ASSERT(lod_known_a, valid_o |-> !$isunknown(lod_o))

endmodule
