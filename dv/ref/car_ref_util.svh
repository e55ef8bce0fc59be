// CONSTANTS
localparam longint CarRefBandMin = -(64'sd1 <<< 23);
localparam longint CarRefBandMax = (64'sd1 <<< 23) - 1;
localparam real CarRefWRatio = 65536.0;  // 2^16, largest w ratio with bounds
localparam real CarRefBaryTol = 1.0 / 262144.0;  // 2^-18
localparam real CarRefDepthTol = 1.0 / 262144.0;  // 2^-18 of max |z|
localparam real CarRefUvTol = 1.0 / 65536.0;  // 2^-16 of max |u| or |v|
localparam real CarRefLodTol = 1.0 / 32.0;
localparam real CarRefUvMin = 2.0 ** -100;  // smallest nonzero largest coordinate and difference
localparam real CarRefUvQuadMax = 2.0 ** 128;  // quad mode, |u|, |v| and |b_i d| at the four pixels
localparam real CarRefLodMin = -128.0;
localparam real CarRefLodMax = 127.0 + 255.0 / 256.0;
localparam int CarRefQuadKeyShift = 14;

// FP32 FIELDS
function automatic bit car_ref_fp_special(logic [31:0] bits);
  return bits[30:23] == 8'hff;
endfunction

function automatic bit car_ref_fp_finite(logic [31:0] bits);
  return !$isunknown(bits) && bits[30:23] != 8'hff;
endfunction

function automatic logic [31:0] car_ref_fp_flush(logic [31:0] bits);
  if (bits[30:23] == 8'h00) return {bits[31], 31'd0};
  return bits;
endfunction

// Exact value of FP32 bits, denormals kept
function automatic real car_ref_fp_to_real(logic [31:0] bits);
  logic [10:0] exp11;
  real         mag;
  if (bits[30:23] == 8'hff) begin
    if (bits[22:0] == 23'd0) return $bitstoreal({bits[31], 11'h7ff, 52'd0});
    return $bitstoreal({1'b0, 11'h7ff, 1'b1, 51'd0});
  end
  if (bits[30:23] == 8'h00) begin
    mag = real'(int'(bits[22:0])) * (2.0 ** -149);
    return bits[31] ? -mag : mag;
  end
  exp11 = 11'(bits[30:23]) + 11'd896;
  return $bitstoreal({bits[31], exp11, bits[22:0], 29'd0});
endfunction

// Double to FP32, round to nearest even, with FP32 denormals and overflow to infinity
function automatic logic [31:0] car_ref_real_to_fp(real value);
  logic   [63:0] bits;
  int            exp_unbiased;
  int            shift;
  int            exp8;
  longint        mant;
  longint        q;
  longint        rem;
  longint        half;
  longint        mag;
  bits = $realtobits(value);
  if (bits[62:52] == 11'h7ff) begin
    if (bits[51:0] != 52'd0) return 32'h7fc0_0000;
    return {bits[63], 31'h7f80_0000};
  end
  if (bits[62:52] == 11'h000) return {bits[63], 31'd0};
  exp_unbiased = int'(bits[62:52]) - 1023;
  if (exp_unbiased > 127) return {bits[63], 31'h7f80_0000};
  mant = {11'd0, 1'b1, bits[51:0]};
  if (exp_unbiased >= -126) begin
    shift = 29;
    exp8  = exp_unbiased + 127;
  end else begin
    shift = 29 - 126 - exp_unbiased;
    exp8  = 0;
  end
  if (shift > 54) return {bits[63], 31'd0};
  q    = mant >> shift;
  rem  = mant & ((64'sd1 <<< shift) - 1);
  half = 64'sd1 <<< (shift - 1);
  if (rem > half || (rem == half && q[0])) q++;
  if (exp8 == 0) mag = q;
  else mag = (longint'(exp8) <<< 23) + q - (64'sd1 <<< 23);
  if (mag >= 64'h7f80_0000) return {bits[63], 31'h7f80_0000};
  return {bits[63], mag[30:0]};
endfunction

// SNAPPING
// Screen position times 256, ties to even. Values far outside the band saturate at 2^40,
// which keeps later products inside 64 bits.
function automatic longint car_ref_snap(logic [31:0] bits);
  int     shift;
  longint mant;
  longint q;
  longint rem;
  longint half;
  if (bits[30:23] == 8'h00) return 0;
  mant  = {40'd0, 1'b1, bits[22:0]};
  shift = int'(bits[30:23]) - 142;
  if (shift >= 0) begin
    q = (shift > 16) ? (64'sd1 <<< 40) : (mant <<< shift);
  end else if (shift < -25) begin
    q = 0;
  end else begin
    q    = mant >>> (-shift);
    rem  = mant & ((64'sd1 <<< (-shift)) - 1);
    half = 64'sd1 <<< (-shift - 1);
    if (rem > half || (rem == half && q[0])) q++;
  end
  return bits[31] ? -q : q;
endfunction

function automatic bit car_ref_in_band(longint snapped);
  return snapped >= CarRefBandMin && snapped <= CarRefBandMax;
endfunction

// INTEGER HELPERS
function automatic longint car_ref_floor_div(longint num, longint den);
  longint q;
  q = num / den;
  if ((num % den) != 0 && ((num < 0) != (den < 0))) q--;
  return q;
endfunction

function automatic longint car_ref_ceil_div(longint num, longint den);
  return -car_ref_floor_div(-num, den);
endfunction

function automatic longint car_ref_min(longint a, longint b);
  return (a < b) ? a : b;
endfunction

function automatic longint car_ref_max(longint a, longint b);
  return (a > b) ? a : b;
endfunction

function automatic real car_ref_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic real car_ref_log2(real value);
  return $ln(value) / $ln(2.0);
endfunction

// LOD
// Reference level from texel-scaled derivatives, clamped; a zero maximum gives the minimum.
function automatic real car_ref_lod(real dudx, real dvdx, real dudy, real dvdy);
  real len_x;
  real len_y;
  real len;
  real lod;
  len_x = dudx * dudx + dvdx * dvdx;
  len_y = dudy * dudy + dvdy * dvdy;
  len   = (len_x > len_y) ? len_x : len_y;
  if (len == 0.0) return CarRefLodMin;
  lod = 0.5 * car_ref_log2(len);
  if (lod < CarRefLodMin) lod = CarRefLodMin;
  if (lod > CarRefLodMax) lod = CarRefLodMax;
  return lod;
endfunction

function automatic int car_ref_quad_key(int qx, int qy);
  return (qy <<< CarRefQuadKeyShift) | qx;
endfunction
