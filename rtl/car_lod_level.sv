// Level of detail of one pixel from its four texel-space derivatives.
module car_lod_level
  import car_pkg::*;
#(
  parameter int unsigned ShiftW = 5
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  car_fp_t               dudx_i,
  input  car_fp_t               dudy_i,
  input  car_fp_t               dvdx_i,
  input  car_fp_t               dvdy_i,
  input  logic     [ShiftW-1:0] shift_u_i,  // power of two applied to the u derivatives
  input  logic     [ShiftW-1:0] shift_v_i,
  output car_lod_t              lod_o
);

  `include "car_assert.svh"

  localparam int unsigned Derivs = 4;  // dudx, dudy, dvdx, dvdy
  localparam int unsigned ExpW = 8;
  localparam int unsigned ManW = 23;
  localparam int unsigned WideExpW = ExpW + 3;  // signed, biased exponent after the shift
  localparam int unsigned IndexW = 8;
  localparam int unsigned Log2FracW = 12;
  localparam int unsigned LodFracW = 8;
  localparam int unsigned Log2W = WideExpW + Log2FracW;  // signed log2 of the length
  localparam int unsigned RoundShift = Log2FracW + 1 - LodFracW;  // halve, keep 8 fractional bits
  localparam int unsigned SideLat = CarFmulLat + CarFaddLat + 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam int signed ExpBias = 127;

  `CAR_ASSERT_INIT(round_shift_a, RoundShift >= 1 && RoundShift + CarLodW <= Log2W)

  typedef logic signed [WideExpW-1:0] wide_exp_t;

  // SHIFTED EXPONENTS
  // The power of two goes into a wide exponent, so that nothing overflows before the log.
  car_fp_t   [Derivs-1:0]             deriv_in;
  logic      [Derivs-1:0][ShiftW-1:0] shift_in;
  wide_exp_t [Derivs-1:0]             exp_q;
  logic      [Derivs-1:0][  ManW-1:0] man_q;
  logic      [Derivs-1:0]             zero_q;
  logic                               special_q;  // infinity or NaN

  assign deriv_in = {dvdy_i, dvdx_i, dudy_i, dudx_i};
  assign shift_in = {shift_v_i, shift_v_i, shift_u_i, shift_u_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_q     <= '0;
      man_q     <= '0;
      zero_q    <= '1;
      special_q <= 1'b0;
    end else begin
      special_q <= 1'b0;
      for (int unsigned i = 0; i < Derivs; i++) begin
        exp_q[i]  <= wide_exp_t'(deriv_in[i][CarFpW-2-:ExpW]) + wide_exp_t'(shift_in[i]);
        man_q[i]  <= deriv_in[i][ManW-1:0];
        zero_q[i] <= deriv_in[i][CarFpW-2-:ExpW] == '0;
        if (deriv_in[i][CarFpW-2-:ExpW] == ExpMax) begin
          special_q <= 1'b1;
        end
      end
    end
  end

  // COMMON EXPONENT
  // Every derivative is scaled so that the largest lies in [1, 2). One more than 2^126 below it
  // is flushed, which changes the squared length by less than 2^-250.
  wide_exp_t              exp_pair_0;
  wide_exp_t              exp_pair_1;
  wide_exp_t              exp_top;
  wide_exp_t [Derivs-1:0] exp_norm;
  car_fp_t   [Derivs-1:0] norm_q;
  wide_exp_t              exp_top_q;
  logic                   all_zero_q;
  logic                   special_norm_q;

  function automatic wide_exp_t live_exp(wide_exp_t exponent, logic zero);
    return zero ? wide_exp_t'(0) : exponent;
  endfunction

  always_comb begin
    exp_pair_0 = (live_exp(exp_q[0], zero_q[0]) > live_exp(exp_q[1], zero_q[1])) ?
      live_exp(exp_q[0], zero_q[0]) : live_exp(exp_q[1], zero_q[1]);
    exp_pair_1 = (live_exp(exp_q[2], zero_q[2]) > live_exp(exp_q[3], zero_q[3])) ?
      live_exp(exp_q[2], zero_q[2]) : live_exp(exp_q[3], zero_q[3]);
    exp_top = (exp_pair_0 > exp_pair_1) ? exp_pair_0 : exp_pair_1;
    for (int unsigned i = 0; i < Derivs; i++) begin
      exp_norm[i] = exp_q[i] - exp_top + wide_exp_t'(ExpBias);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_q         <= '0;
      exp_top_q      <= '0;
      all_zero_q     <= 1'b1;
      special_norm_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Derivs; i++) begin
        if (zero_q[i] || exp_norm[i] < wide_exp_t'(1)) begin
          norm_q[i] <= CarFpZero;
        end else begin
          norm_q[i] <= {1'b0, exp_norm[i][ExpW-1:0], man_q[i]};
        end
      end
      exp_top_q      <= exp_top;
      all_zero_q     <= &zero_q;
      special_norm_q <= special_q;
    end
  end

  // SQUARES
  car_fp_t [Derivs-1:0] square;

  for (genvar i = 0; i < Derivs; i++) begin : gen_square
    car_fp_mul u_square (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (norm_q[i]),
      .b_i    (norm_q[i]),
      .valid_o(),
      .p_o    (square[i])
    );
  end

  // SQUARED LENGTHS
  car_fp_t length_x;
  car_fp_t length_y;

  car_fp_add u_length_x (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(1'b1),
    .a_i    (square[0]),
    .b_i    (square[2]),
    .valid_o(),
    .s_o    (length_x)
  );

  car_fp_add u_length_y (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(1'b1),
    .a_i    (square[1]),
    .b_i    (square[3]),
    .valid_o(),
    .s_o    (length_y)
  );

  wide_exp_t exp_top_late;
  logic      all_zero_late;
  logic      special_late;

  car_lod_delay #(
    .Width(WideExpW + 2),
    .Depth(SideLat)
  ) u_delay_side (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({exp_top_q, all_zero_q, special_norm_q}),
    .q_o   ({exp_top_late, all_zero_late, special_late})
  );

  // LARGER LENGTH
  // Both are sums of squares, so the magnitudes compare as integers.
  logic [CarFpW-2:0] length_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_max_q <= '0;
    end else if (length_x[CarFpW-2:0] >= length_y[CarFpW-2:0]) begin
      length_max_q <= length_x[CarFpW-2:0];
    end else begin
      length_max_q <= length_y[CarFpW-2:0];
    end
  end

  // LOG2 OF THE LENGTH
  // The length is at least one unless every derivative is zero, so its exponent field is not zero.
  logic      [Log2FracW-1:0] mant_log2;
  logic      [Log2FracW-1:0] mant_log2_q;
  wide_exp_t                 log2_int_q;
  logic                      all_zero_log_q;
  logic                      special_log_q;

  car_lod_log2_table u_log2_table (
    .index_i(length_max_q[ManW-1-:IndexW]),
    .log2_o (mant_log2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mant_log2_q    <= '0;
      log2_int_q     <= '0;
      all_zero_log_q <= 1'b1;
      special_log_q  <= 1'b0;
    end else begin
      mant_log2_q <= mant_log2;
      log2_int_q     <= wide_exp_t'(length_max_q[CarFpW-2 -: ExpW]) - wide_exp_t'(ExpBias) +
                        ((exp_top_late - wide_exp_t'(ExpBias)) <<< 1);
      all_zero_log_q <= all_zero_late || length_max_q[CarFpW-2-:ExpW] == '0;
      special_log_q <= special_late || length_max_q[CarFpW-2-:ExpW] == ExpMax;
    end
  end

  // HALVE, ROUND AND CLAMP
  logic signed [           Log2W-1:0] length_log2;
  logic signed [           Log2W-1:0] length_log2_rounded;
  logic signed [Log2W-RoundShift-1:0] lod_wide;
  car_lod_t                           lod_d;

  assign length_log2         = $signed({log2_int_q, mant_log2_q});
  assign length_log2_rounded = length_log2 + Log2W'(1 << (RoundShift - 1));
  assign lod_wide            = length_log2_rounded[Log2W-1:RoundShift];

  always_comb begin
    if (special_log_q) begin
      lod_d = CarLodMax;
    end else if (all_zero_log_q) begin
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
      lod_o <= CarLodMin;
    end else begin
      lod_o <= lod_d;
    end
  end

endmodule
