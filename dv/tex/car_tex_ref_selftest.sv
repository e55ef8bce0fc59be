module car_tex_ref_selftest_tb;
  import car_tex_ref_pkg::*;

  int unsigned failures = 0;
  int unsigned checks = 0;
  bit [63:0]   rand_state = 64'h1234_5678_9abc_def1;

  // HELPERS
  function automatic void check(bit cond, string what);
    checks++;
    if (!cond) begin
      failures++;
      if (failures <= 100) $display("SELFTEST FAIL %s", what);
    end
  endfunction

  function automatic void check_int(longint got, longint expected, string what);
    check(got == expected, $sformatf("%s: %0d, expected %0d", what, got, expected));
  endfunction

  function automatic void check_hex(bit [31:0] got, bit [31:0] expected, string what);
    check(got == expected, $sformatf("%s: 0x%08h, expected 0x%08h", what, got, expected));
  endfunction

  function automatic bit [31:0] rand32();
    rand_state ^= rand_state >> 12;
    rand_state ^= rand_state << 25;
    rand_state ^= rand_state >> 27;
    return 32'((rand_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  // INDEPENDENT FP32 FROM DOUBLE
  // A product of two FP32 values is exact in double, and a sum rounded to double and then to FP32
  // is rounded correctly, because 53 >= 2 * 24 + 2. The double's bits are rounded here to 24 bits.
  function automatic bit [31:0] fp32_of_double(real value);
    bit [63:0] bits = $realtobits(value);
    int        expo;
    longint    mant;
    longint    keep;
    longint    rest;
    if (bits[62:0] == 0) return {bits[63], 31'd0};
    expo = int'(bits[62:52]) - 1023;
    mant = longint'({1'b1, bits[51:0]});
    keep = mant >> 29;
    rest = mant & ((64'sd1 << 29) - 1);
    if (rest > (64'sd1 << 28) || (rest == (64'sd1 << 28) && keep[0])) keep++;
    if (keep == (64'sd1 << 24)) begin
      keep = keep >> 1;
      expo++;
    end
    if (expo < -126) return {bits[63], 31'd0};
    if (expo > 127) return {bits[63], 8'hff, 23'd0};
    return {bits[63], 8'(expo + 127), 23'(keep)};
  endfunction

  // Random normal FP32 with an exponent field in [low, high]
  function automatic bit [31:0] rand_fp(int low, int high);
    bit [31:0] r;
    bit [31:0] m;
    int        e;
    r = rand32();
    m = rand32();
    e = low + int'(r[7:0]) % (high - low + 1);
    return {r[31], 8'(e), m[22:0]};
  endfunction

  // FP32
  task automatic test_fp32();
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] got;
    bit [31:0] want;
    real       exact;

    // Rounding, cancellation, flush and overflow
    check_hex(fp32_add(32'h3f80_0000, 32'h3f80_0000), 32'h4000_0000, "1 + 1");
    check_hex(fp32_add(32'h3f80_0000, 32'h3380_0000), 32'h3f80_0000, "1 + 2^-24 ties to even");
    check_hex(fp32_add(32'h3f80_0001, 32'h3380_0000), 32'h3f80_0002, "1+ulp + 2^-24 ties to even");
    check_hex(fp32_add(32'h3f80_0000, 32'h3380_0001), 32'h3f80_0001, "1 + just over half an ulp");
    check_hex(fp32_add(32'h4049_0fdb, 32'hc049_0fdb), 32'h0000_0000, "x - x is +0");
    check_hex(fp32_add(32'hc049_0fdb, 32'h4049_0fdb), 32'h0000_0000, "-x + x is +0");
    check_hex(fp32_add(32'h7f7f_ffff, 32'h7f7f_ffff), 32'h7f80_0000, "MAXF + MAXF");
    check_hex(fp32_add(32'h7f7f_ffff, 32'h7300_0000), 32'h7f80_0000, "MAXF + half an ulp rounds to infinity");
    check_hex(fp32_add(32'h7f7f_ffff, 32'h72ff_ffff), 32'h7f7f_ffff, "MAXF + under half an ulp");
    check_hex(fp32_add(32'h0080_0001, 32'h8080_0000), 32'h0000_0000, "difference below 2^-126 flushes");
    check_hex(fp32_add(32'h8080_0001, 32'h0080_0000), 32'h8000_0000, "negative difference flushes to -0");
    check_hex(fp32_add(32'h0000_0001, 32'h3f80_0000), 32'h3f80_0000, "denormal input read as zero");
    check_hex(fp32_add(32'h4b80_0000, 32'h3f80_0000), 32'h4b80_0000, "2^24 + 1 ties to even");
    check_hex(fp32_add(32'h4b80_0000, 32'h4040_0000), 32'h4b80_0002, "2^24 + 3 ties to even upward");
    check_hex(fp32_add(32'h7e80_0000, 32'h0080_0000), 32'h7e80_0000, "far operands");
    check_hex(fp32_sub(32'h3f80_0000, 32'h3f7f_ffff), 32'h3380_0000, "1 - (1 - 2^-24)");
    check_hex(fp32_mul(32'h3fc0_0000, 32'h4000_0000), 32'h4040_0000, "1.5 * 2");
    check_hex(fp32_mul(32'h3f7f_fffe, 32'h0080_0001), 32'h0080_0000,
              "product just below 2^-126 rounds up to it with an unbounded exponent");
    check_hex(fp32_mul(32'h3f7f_ffff, 32'h0080_0000), 32'h0000_0000, "product below 2^-126 flushes");
    check_hex(fp32_mul(32'hbf7f_ffff, 32'h0080_0000), 32'h8000_0000, "negative product flushes to -0");
    check_hex(fp32_mul(32'h0c00_0000, 32'h0c00_0000), 32'h0000_0000, "2^-103 squared");
    check_hex(fp32_mul(32'h7f7f_ffff, 32'h3f80_0001), 32'h7f80_0000, "MAXF (1 + 2^-23) overflows");
    check_hex(fp32_mul(32'h7f7f_ffff, 32'h3f80_0000), 32'h7f7f_ffff, "MAXF * 1");
    check_hex(fp32_mul(32'h007f_ffff, 32'h7f00_0000), 32'h0000_0000, "denormal factor read as zero");
    check_hex(fp32_mul(32'h7f80_0000, 32'h3f80_0000), 32'h7f80_0000, "infinity * 1");
    check_hex(fp32_mul(32'h3f80_0001, 32'h3f80_0001), 32'h3f80_0002, "(1 + u)^2 rounds down");
    check_hex(fp32_mul(32'h3f80_0003, 32'h3f80_0003), 32'h3f80_0006, "(1 + 3u)^2");
    check_hex(fp32_sanitize(32'h7fc0_1234), 32'h0000_0000, "NaN sanitized to +0");
    check_hex(fp32_sanitize(32'hffc0_0000), 32'h0000_0000, "negative NaN sanitized to +0");
    check_hex(fp32_sanitize(32'h7f80_0000), 32'h7f7f_ffff, "+inf sanitized to MAXF");
    check_hex(fp32_sanitize(32'hff80_0000), 32'hff7f_ffff, "-inf sanitized to -MAXF");
    check_hex(fp32_sanitize(32'h8000_0001), 32'h8000_0000, "negative denormal sanitized to -0");
    check_hex(fp32_sanitize(32'h0012_3456), 32'h0000_0000, "denormal sanitized to +0");
    check_hex(fp32_from_int(16384), 32'h4680_0000, "16384");
    check_hex(fp32_from_int(12345), 32'h4640_e400, "12345");

    // Random operands against the double path, results away from the flush boundary
    for (int i = 0; i < 40000; i++) begin
      case (i % 4)
        0: begin
          a = rand_fp(1, 254);
          b = rand_fp(1, 254);
        end
        1: begin
          a = rand_fp(100, 150);
          b = rand32();
          b = {b[0], 8'(int'(a[30:23]) - 2 + int'(rand32() % 5)), b[31:9]};
        end
        2: begin
          a = rand_fp(120, 135);
          b = rand32() & 32'h0000_00ff;
          b = {~a[31], a[30:23], a[22:0] ^ b[22:0]};
        end
        default: begin
          a = rand_fp(60, 190);
          b = rand_fp(60, 190);
        end
      endcase
      exact = fp32_real(a) + fp32_real(b);
      want  = fp32_of_double(exact);
      if (exact != 0.0 && (exact > 2.0 ** -125 || exact < -(2.0 ** -125))) begin
        got = fp32_add(a, b);
        check(got == want, $sformatf("add 0x%08h + 0x%08h: 0x%08h, expected 0x%08h", a, b, got, want));
      end
      exact = fp32_real(a) * fp32_real(b);
      want  = fp32_of_double(exact);
      if (exact != 0.0 && (exact > 2.0 ** -125 || exact < -(2.0 ** -125))) begin
        got = fp32_mul(a, b);
        check(got == want, $sformatf("mul 0x%08h * 0x%08h: 0x%08h, expected 0x%08h", a, b, got, want));
      end
    end
  endtask

  // LOG2
  // The specification's own method: nine index bits, one threshold per index
  longint exact_step[256];

  function automatic int lg_spec_method(bit [31:0] x);
    int     index = int'(x[22:14]);
    int     c = int'($floor(256.0 * $ln(1.0 + real'(index) / 512.0) / $ln(2.0)));
    longint t;
    longint mant = longint'({1'b1, x[22:0]});
    if (index == 0) c = 0;
    if (c + 1 < 256) begin
      t = exact_step[c + 1];
      if (mant >= t && t < 8388608 + 16384 * longint'(index + 1)) c++;
    end
    return 256 * (int'(x[30:23]) - 127) + c;
  endfunction

  task automatic test_lg();
    bit [31:0] x;
    check_int(fp32_lg(32'h0000_0000), -32768, "lg(+0)");
    check_int(fp32_lg(32'h7f80_0000), 32767, "lg(+inf)");
    for (int e = 1; e < 255; e++) check_int(fp32_lg({1'b0, 8'(e), 23'd0}), 256 * (e - 127), $sformatf("lg(2^%0d)", e - 127));
    check_int(fp32_lg(32'h7f7f_ffff), 32767, "lg(MAXF)");
    check_int(fp32_lg(32'h0080_0000), -32256, "lg(2^-126)");
    check_int(fp32_lg(32'h3f81_02de), 2, "lg(1.0079)");
    check_int(fp32_lg(32'h3f81_26e9), 3, "lg(1.0090)");
    check_int(fp32_lg(32'h3f81_6873), 4, "lg(1.0110)");
    check_int(fp32_lg(32'h4000_0000), 256, "lg(2)");
    check_int(fp32_lg(32'h3fb5_04f4), 128, "lg(sqrt 2 rounded up)");
    check_int(fp32_lg(32'h3fb5_04f3), 127, "lg(sqrt 2 rounded down)");

    // Every threshold exact, and both sides of it
    for (int j = 1; j < 256; j++) exact_step[j] = lg_step_value(j, 1'b1);
    for (int j = 1; j < 256; j++) begin
      check_int(lg_step[j], exact_step[j], $sformatf("threshold %0d against the exact power", j));
      check_int(fp32_lg({9'h07f, 23'(lg_step[j])}), j, $sformatf("lg at threshold %0d", j));
      check_int(fp32_lg({9'h07f, 23'(lg_step[j] - 1)}), j - 1, $sformatf("lg below threshold %0d", j));
      x = {9'h07f, 23'(lg_step[j])};
      check_int(lg_spec_method(x), fp32_lg(x), $sformatf("nine-bit method at threshold %0d", j));
      x = {9'h07f, 23'(lg_step[j] - 1)};
      check_int(lg_spec_method(x), fp32_lg(x), $sformatf("nine-bit method below threshold %0d", j));
    end
    for (int i = 0; i < 3000; i++) begin
      x = rand_fp(1, 254);
      x[31] = 1'b0;
      check_int(lg_spec_method(x), fp32_lg(x), $sformatf("nine-bit method at 0x%08h", x));
    end
  endtask

  // CONSTANT TABLES
  task automatic test_tables();
    int steps[15] = '{0, 512, 811, 1024, 1188, 1323, 1437, 1536, 1623, 1700, 1771, 1835, 1894, 1949, 2000};
    int shifts[16] = '{0, 256, 406, 512, 594, 662, 719, 768, 812, 850, 886, 918, 947, 975, 1000, 1024};
    int recips[16] = '{65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369,
                       4096};
    for (int n = 1; n <= 15; n++) check_int(aniso_step[n], steps[n-1], $sformatf("T_%0d", n));
    for (int n = 1; n <= 16; n++) begin
      check_int(aniso_shift[n], shifts[n-1], $sformatf("C_%0d", n));
      check_int(recip_n[n], recips[n-1], $sformatf("RN_%0d", n));
    end
    check_hex(probe_c[1][0], 32'h0000_0000, "c(1,0)");
    check_hex(probe_c[2][0], 32'hbe80_0000, "c(2,0)");
    check_hex(probe_c[2][1], 32'h3e80_0000, "c(2,1)");
    check_hex(probe_c[3][0], 32'hbeaa_aaab, "c(3,0)");
    check_hex(probe_c[3][1], 32'h0000_0000, "c(3,1)");
    check_hex(probe_c[3][2], 32'h3eaa_aaab, "c(3,2)");
    check_hex(probe_c[5][0], 32'hbecc_cccd, "c(5,0)");
    check_hex(probe_c[6][5], 32'h3ed5_5555, "c(6,5)");
    check_hex(probe_c[16][0], 32'hbef0_0000, "c(16,0)");
    check_hex(probe_c[16][15], 32'h3ef0_0000, "c(16,15)");
    for (int n = 2; n <= 16; n++) begin
      for (int k = 0; k < n; k++) begin
        real exact = real'(2 * k + 1 - n) / real'(2 * n);
        check_hex(probe_c[n][k], fp32_of_double(exact), $sformatf("c(%0d,%0d) against the double path", n, k));
      end
    end
    check_int(srgb_table[0], 0, "SRGB[0]");
    check_int(srgb_table[1], 20, "SRGB[1]");
    check_int(srgb_table[10], 199, "SRGB[10]");
    check_int(srgb_table[11], 219, "SRGB[11]");
    check_int(srgb_table[50], 2090, "SRGB[50]");
    check_int(srgb_table[128], 14146, "SRGB[128]");
    check_int(srgb_table[200], 37852, "SRGB[200]");
    check_int(srgb_table[254], 64952, "SRGB[254]");
    check_int(srgb_table[255], 65535, "SRGB[255]");
    for (int c = 1; c < 256; c++) check(srgb_table[c] > srgb_table[c-1], $sformatf("SRGB rises at %0d", c));
    check_int(table_warnings, 0, "table values near a rounding boundary");
  endtask

  // FP16
  task automatic test_fp16();
    check_hex(fp16_from_fixed36(64'sd1 << 36), 16'h3c00, "1.0");
    check_hex(fp16_from_fixed36(64'sd1 << 35), 16'h3800, "0.5");
    check_hex(fp16_from_fixed36(64'sd1 << 22), 16'h0400, "2^-14");
    check_hex(fp16_from_fixed36(64'sd1 << 12), 16'h0001, "2^-24");
    check_hex(fp16_from_fixed36(64'sd1 << 11), 16'h0000, "2^-25 ties to zero");
    check_hex(fp16_from_fixed36(64'sd3 << 11), 16'h0002, "1.5 2^-24 ties to even");
    check_hex(fp16_from_fixed36((64'sd1 << 11) + 1), 16'h0001, "just above 2^-25");
    check_hex(fp16_from_fixed36((64'sd1 << 22) - 1), 16'h0400, "just below 2^-14 rounds to it");
    check_hex(fp16_from_fixed36((64'sd1 << 36) - 1), 16'h3c00, "just below 1.0");
    check_hex(fp16_from_fixed36((64'sd1 << 35) + (64'sd1 << 24)), 16'h3800, "0.5 + half an ulp ties to even");
    check_hex(fp16_from_fixed36((64'sd1 << 35) + (64'sd3 << 24)), 16'h3802, "0.5 + 1.5 ulp ties to even");
    check_hex(fp16_from_fixed36(64'sd68720525280), 16'h3c00, "6 V RN_6 just above 1.0");
    check_hex(fp16_from_fixed36(64'sd1 << 23), 16'h0800, "2^-13");
    check_hex(fp16_from_fixed36(64'sd0), 16'h0000, "zero");
  endtask

  // FIXED POINT AND AXES
  task automatic test_axis();
    longint f;
    longint pos;
    int     idx[2];
    bit     border[2];
    int     frac;
    int     passes;
    check_int(fp32_fix24(32'h3f80_0000), 64'sd16777216, "fix24(1)");
    check_int(fp32_fix24(32'hbf80_0000), -64'sd16777216, "fix24(-1)");
    check_int(fp32_fix24(32'h3380_0000), 1, "fix24(2^-24)");
    check_int(fp32_fix24(32'h3300_0000), 0, "fix24(2^-25)");
    check_int(fp32_fix24(32'hb300_0000), -1, "fix24(-2^-25)");
    check_int(fp32_fix24(32'hb3c0_0000), -2, "fix24 rounds toward minus infinity");
    check_int(fp32_fix24(32'h4680_0000), 64'sd16384 << 24, "fix24(16384)");
    check_int(fp32_fix24(32'h5700_0000), 64'sd549755813887, "fix24(2^47) saturates");
    check_int(fp32_fix24(32'hd700_0000), -64'sd549755813888, "fix24(-2^47) saturates");
    check_int(fp32_fix24(32'h4700_0000), 64'sd549755813887, "fix24(2^15) saturates");
    check_int(fp32_fix24(32'h7f80_0000), 64'sd549755813887, "fix24(+inf)");

    // Repeat at u = 0 on an odd level of five: x0 = 4, x1 = 0, half way, two passes
    car_tex_ref_model::axis(1'b1, 32'h0, 5, 2, WrapRepeat, f, pos, idx, border, frac, passes);
    check_int(pos, -128, "P at u = 0, linear");
    check(idx[0] == 4 && idx[1] == 0 && frac == 128 && passes == 2, "repeat edge of a level of five");
    car_tex_ref_model::axis(1'b1, 32'h0, 20, 5, WrapRepeat, f, pos, idx, border, frac, passes);
    check(idx[0] == 19 && idx[1] == 0 && passes == 2, "repeat edge of a level of 20, five blocks");
    car_tex_ref_model::axis(1'b1, 32'h0, 3, 1, WrapRepeat, f, pos, idx, border, frac, passes);
    check(idx[0] == 2 && idx[1] == 0 && passes == 1, "repeat edge of a level of three");
    car_tex_ref_model::axis(1'b1, 32'h0, 4, 1, WrapRepeat, f, pos, idx, border, frac, passes);
    check(idx[0] == 3 && idx[1] == 0 && passes == 1, "repeat edge of a level of four");
    car_tex_ref_model::axis(1'b1, 32'h0, 8, 2, WrapRepeat, f, pos, idx, border, frac, passes);
    check(idx[0] == 7 && idx[1] == 0 && passes == 1, "repeat edge of a level of eight, two blocks");
    car_tex_ref_model::axis(1'b1, 32'h3f80_0000, 25, 7, WrapRepeat, f, pos, idx, border, frac, passes);
    check(idx[0] == 24 && idx[1] == 0 && passes == 2, "repeat edge at u = 1");
    car_tex_ref_model::axis(1'b1, 32'h0, 5, 2, WrapMirror, f, pos, idx, border, frac, passes);
    check(idx[0] == 0 && idx[1] == 0 && passes == 1, "mirror at u = 0");
    car_tex_ref_model::axis(1'b1, 32'h0, 5, 2, WrapBorder, f, pos, idx, border, frac, passes);
    check(border[0] && !border[1] && idx[1] == 0, "border at u = 0");
    car_tex_ref_model::axis(1'b0, 32'h4000_0000, 4, 1, WrapEdge, f, pos, idx, border, frac, passes);
    check(f == 64'sd1 << 25 && idx[0] == 3 && idx[1] == 3 && frac == 0, "clamp to edge at u = 2, nearest");
    car_tex_ref_model::axis(1'b0, 32'h4000_0000, 4, 1, WrapBorder, f, pos, idx, border, frac, passes);
    check(border[0] && border[1], "clamp to border at u = 2, nearest");

    // Mirrored repeat: u = -0.25 on 4 texels, F = 2^24 - 1 - 0.75 2^24
    car_tex_ref_model::axis(1'b0, 32'hbe80_0000, 4, 1, WrapMirror, f, pos, idx, border, frac, passes);
    check_int(f, 64'sd4194303, "mirror F at u = -0.25");
    check(idx[0] == 1, "mirror texel at u = -0.25");

    // Nearest at the top of a repeat level wraps P = 256 S to texel 0
    car_tex_ref_model::axis(1'b0, 32'h3f7f_ffff, 4, 1, WrapRepeat, f, pos, idx, border, frac, passes);
    check(pos == 1024 && idx[0] == 0, "nearest at u = 1 - 2^-24 on four texels");
  endtask

  // DESCRIPTORS AND LAYOUT
  function automatic car_tex_ref_desc make_desc(longint base, int w, int h, int format, int levels);
    car_tex_ref_desc d = new();
    d.base       = base;
    d.width      = w;
    d.height     = h;
    d.enable     = 1'b1;
    d.format     = format;
    d.levels     = levels;
    d.aniso      = 1;
    d.mip        = MipLinear;
    d.mag_linear = 1'b1;
    d.min_linear = 1'b1;
    d.min_lod    = -32768;
    d.max_lod    = 32767;
    d.encode();
    return d;
  endfunction

  task automatic test_desc();
    car_tex_ref_desc d;
    d = make_desc(40'h10_0000, 5, 3, FmtRgba8, 3);
    check(d.check_fail() == "", "RGBA8 5x3 with three levels passes");
    check(d.offset[1] == 2 && d.offset[2] == 3 && d.offset[3] == 4, "RGBA8 5x3 level offsets");
    check_int(d.block_addr(0, 1, 0), 40'h10_0040, "RGBA8 block (1, 0)");
    d = make_desc(40'h10_0000, 5, 5, FmtR8, 3);
    check(d.offset[1] == 1 && d.offset[2] == 2 && d.offset[3] == 3, "R8 5x5 level offsets");
    check_int(d.block_addr(0, 1, 1), 40'h10_0030, "R8 block (1, 1)");
    check_int(d.read_addr(d.block_addr(0, 1, 1)), 40'h10_0020, "R8 block read rounded to 32 bytes");
    d = make_desc(40'h10_0000, 64, 64, FmtRgb565, 7);
    check_int(d.offset[1], 128, "RGB565 64x64 level 1 offset");
    check_int(d.offset[7], 128 + 32 + 8 + 2 + 1 + 1 + 1, "RGB565 64x64 end");
    check_int(d.words[3], 32'h0002_f603, "word 3 encoding");
    check(make_desc(40'h10_0000, 0, 4, FmtRgba8, 1).check_fail() == "size", "width 0 fails");
    check(make_desc(40'h10_0000, 16385, 4, FmtRgba8, 1).check_fail() == "size", "width 16385 fails");
    check(make_desc(40'h10_0000, 4, 16385, FmtRgba8, 1).check_fail() == "size", "height 16385 fails");
    check(make_desc(40'h10_0000, 16384, 1, FmtR8, 15).check_fail() == "", "16384x1 with 15 levels passes");
    check(make_desc(40'h10_0000, 4, 4, 6, 1).check_fail() == "format", "format 6 fails");
    check(make_desc(40'h10_0000, 4, 4, 7, 1).check_fail() == "format", "format 7 fails");
    d = make_desc(40'h10_0000, 4, 4, FmtRg8, 1);
    d.srgb = 1'b1;
    d.encode();
    check(d.check_fail() == "srgb", "sRGB with RG8 fails");
    d = make_desc(40'h10_0000, 4, 4, FmtRgba8, 1);
    d.mip = 3;
    d.encode();
    check(d.check_fail() == "mip mode", "mip mode 3 fails");
    check(make_desc(40'h10_0000, 4, 4, FmtRgba8, 0).check_fail() == "levels", "no level fails");
    check(make_desc(40'h10_0000, 4, 5, FmtRgba8, 4).check_fail() == "levels", "four levels on 4x5 fail");
    check(make_desc(40'h10_0000, 4, 8, FmtRgba8, 4).check_fail() == "", "four levels on 4x8 pass");
    d = make_desc(40'h10_0000, 4, 4, FmtRgba8, 1);
    d.aniso = 0;
    d.encode();
    check(d.check_fail() == "anisotropy", "anisotropy 0 fails");
    d.aniso = 17;
    d.encode();
    check(d.check_fail() == "anisotropy", "anisotropy 17 fails");
    check(make_desc(40'h10_0020, 4, 4, FmtRgba8, 1).check_fail() == "base alignment", "base at 32 bytes fails");
    check(make_desc(40'hff_ffff_ffc0, 4, 4, FmtRgba8, 1).check_fail() == "", "texture ending at 2^40 passes");
    check(make_desc(40'hff_ffff_ffc0, 5, 4, FmtRgba8, 1).check_fail() == "end above 2^40", "texture past 2^40 fails");
  endtask

  // WHOLE REQUESTS
  function automatic car_tex_ref_req make_req(int mode, bit [3:0] mask, int slot, int bias = 0);
    car_tex_ref_req req = new();
    req.user         = '0;
    req.user[66:64]  = 3'(slot);
    req.user[70:67]  = mask;
    req.user[72:71]  = 2'(mode);
    req.user[88:73]  = 16'(bias);
    req.user[104:89] = 16'hbeef;
    return req;
  endfunction

  task automatic test_requests();
    car_tex_ref_model model = new();
    car_tex_ref_desc  d;
    car_tex_ref_req   req;
    car_tex_ref_rsp   rsp;
    logic [255:0]     beat;

    // Format decoding from memory bytes
    d = make_desc(40'h20_0000, 4, 4, FmtRgb565, 1);
    model.mem.write_byte(40'h20_0000, 8'h00);
    model.mem.write_byte(40'h20_0001, 8'h80);
    check_hex(d.texel(model.mem, 0, 0, 0), 32'hff00_0084, "RGB565 0x8000");
    model.mem.write_byte(40'h20_0002, 8'he0);
    model.mem.write_byte(40'h20_0003, 8'h07);
    check_hex(d.texel(model.mem, 0, 1, 0), 32'hff00_ff00, "RGB565 green");
    d = make_desc(40'h20_0000, 4, 4, FmtRgba4444, 1);
    model.mem.write_byte(40'h20_0000, 8'h34);
    model.mem.write_byte(40'h20_0001, 8'h12);
    check_hex(d.texel(model.mem, 0, 0, 0), 32'h4433_2211, "RGBA4444 0x1234");
    d = make_desc(40'h20_0000, 4, 4, FmtRgba5551, 1);
    model.mem.write_byte(40'h20_0000, 8'h43);
    model.mem.write_byte(40'h20_0001, 8'h08);
    check_hex(d.texel(model.mem, 0, 0, 0), 32'hff08_0808, "RGBA5551 0x0843");
    d = make_desc(40'h20_0000, 8, 8, FmtRg8, 1);
    model.mem.write_byte(40'h20_0000 + 32 + 2 * 5, 8'h12);
    model.mem.write_byte(40'h20_0000 + 32 + 2 * 5 + 1, 8'h34);
    check_hex(d.texel(model.mem, 0, 5, 1), 32'hff00_3412, "RG8 texel (5, 1) in block (1, 0)");

    // R8 texels 0 and 254, bilinear magnification at fraction 144/256
    d = make_desc(40'h30_0000, 2, 1, FmtR8, 1);
    d.wrap[0] = WrapEdge;
    d.wrap[1] = WrapEdge;
    d.encode();
    model.stage_desc(3, d);
    void'(model.commit());
    model.mem.write_byte(40'h30_0000, 8'd0);
    model.mem.write_byte(40'h30_0001, 8'd254);
    req = make_req(ModeLod, 4'b0001, 3);
    req.user[15:0] = 16'hff00;
    beat = '0;
    beat[31:0]  = 32'h3f08_0000;   // 0.53125
    beat[63:32] = 32'h3f00_0000;   // 0.5
    req.beats.push_back(beat);
    rsp = model.respond(req);
    check_int(rsp.pixel[0].probe[0].frac_x, 144, "R8 bilinear fraction");
    check_int(rsp.pixel[0].sum[0] >> 20, 587502, "R8 bilinear V");
    check_hex(rsp.data[15:0], 16'h387b, "R8 bilinear red");
    check_hex(rsp.data[31:16], 16'h0000, "R8 bilinear green");
    check_hex(rsp.data[63:48], 16'h3c00, "R8 bilinear alpha");
    check_hex(rsp.user, {2'b00, 4'b0000, 4'b0001, 16'hbeef}, "R8 bilinear tuser");
    check_int(rsp.probes, 1, "R8 bilinear probes");
    check_int(rsp.lookups, 1, "R8 bilinear lookups");

    // Explicit gradients, W = 256, A = 16, Px = 16 + 2^-18 texels, Py = 8
    d = make_desc(40'h40_0000, 256, 256, FmtRgba8, 9);
    d.aniso = 16;
    d.encode();
    model.stage_desc(1, d);
    void'(model.commit());
    req  = make_req(ModeGrad, 4'b1000, 1);
    beat = '0;
    beat[255:192] = {32'h3f00_0000, 32'h3e80_0000};
    req.beats.push_back(beat);
    beat = '0;
    beat[223:192] = 32'h3d80_0002;  // (16 + 2^-18) / 256
    req.beats.push_back(beat);
    beat = '0;
    beat[255:224] = 32'h3d00_0000;  // 8 / 256
    req.beats.push_back(beat);
    rsp = model.respond(req);
    check_int(rsp.pixel[3].qx, 2048, "anisotropic Qx");
    check_int(rsp.pixel[3].qy, 1536, "anisotropic Qy");
    check_int(rsp.pixel[3].probes_n, 2, "anisotropic N");
    check_int(rsp.pixel[3].lod, 768, "anisotropic LOD");
    check_int(rsp.pixel[3].level_count, 1, "anisotropic one level");
    check_int(rsp.pixel[3].levels[0], 3, "anisotropic level");
    check_int(rsp.probes, 2, "anisotropic probes");
    check_hex(rsp.pixel[3].probe[0].u, fp32_add(32'h3e80_0000, fp32_mul(32'hbe80_0000, 32'h3d80_0002)), "anisotropic probe 0 u");

    // Malformed, invalid, empty
    req = make_req(ModeGrad, 4'b1111, 1);
    req.beats.push_back('1);
    rsp = model.respond(req);
    check_hex(rsp.user, {2'b01, 4'b0000, 4'b1111, 16'hbeef}, "mode 1 with one beat is malformed");
    check(rsp.data == '0 && rsp.probes == 0, "malformed response has zero colors and no probe");
    req = make_req(ModeRsvd, 4'b0101, 5);
    req.beats.push_back('1);
    rsp = model.respond(req);
    check_hex(rsp.user, {2'b01, 4'b0000, 4'b0101, 16'hbeef}, "mode 3 is malformed, even to an invalid slot");
    req = make_req(ModeImplicit, 4'b0110, 5);
    req.beats.push_back('1);
    rsp = model.respond(req);
    check_hex(rsp.user, {2'b10, 4'b0000, 4'b0110, 16'hbeef}, "slot 5 never committed is invalid");
    req = make_req(ModeImplicit, 4'b0000, 1);
    req.beats.push_back('0);
    rsp = model.respond(req);
    check(rsp.user == {10'd0, 16'hbeef} && rsp.cost == 1 && rsp.lookups == 0, "request without active pixel");
    check_int(model.cnt_requests, 6, "requests counted");
    check_int(model.cnt_malformed, 2, "malformed counted");
    check_int(model.cnt_invalid, 1, "invalid counted");

    // Quad differences with NaN and infinity sanitized, and a gradient overflow
    req  = make_req(ModeImplicit, 4'b1111, 1);
    beat = {32'h0, 32'h7f80_0000, 32'h0, 32'h7fc0_0000, 32'h0, 32'hff80_0000, 32'h0, 32'h3f00_0000};
    req.beats.push_back(beat);
    rsp = model.respond(req);
    check_hex(rsp.pixel[0].dudx, 32'hff7f_ffff, "dudx of pixel 0 is -MAXF - 0.5");
    check_hex(rsp.pixel[2].dudx, 32'h7f7f_ffff, "dudx of pixel 2 is MAXF - 0");
    check_hex(rsp.pixel[0].dudy, 32'hbf00_0000, "dudy of pixel 0 is 0 - 0.5");
    check_hex(rsp.pixel[1].u, 32'hff7f_ffff, "-inf u sanitized");
    check_hex(rsp.pixel[2].u, 32'h0000_0000, "NaN u sanitized");
    check_hex(rsp.pixel[3].u, 32'h7f7f_ffff, "+inf u sanitized");
    check_hex(rsp.pixel[1].dudy, 32'h7f7f_ffff, "MAXF - (-MAXF) overflows and is sanitized");
    check_int(rsp.pixel[1].qy, 32767, "overflowing gradient gives lg 32767");
    check_int(rsp.pixel[1].lod, 16383, "LOD of an overflowing gradient");
    check_int(rsp.pixel[1].levels[0], 8, "largest LOD takes the last level");

    // Zero gradients: lg = -32768 and R = -16384, magnification
    req  = make_req(ModeImplicit, 4'b1111, 1);
    beat = {8{32'h3e80_0000}};
    req.beats.push_back(beat);
    rsp = model.respond(req);
    check_int(rsp.pixel[2].raw_lod, -16384, "zero gradients give R = -16384");
    check(rsp.pixel[2].linear && rsp.pixel[2].probes_n == 1, "zero gradients magnify with one probe");

    // A persistent fault on every read of a block gives the error bit and zero colors
    model.mem.add_fault(40'h30_0000, 2'b10);
    model.invalidate();
    req = make_req(ModeLod, 4'b0011, 3);
    req.user[31:0] = '0;
    beat = '0;
    beat[63:0]   = {32'h3f00_0000, 32'h3f08_0000};
    beat[127:64] = {32'h3f00_0000, 32'h3f08_0000};
    req.beats.push_back(beat);
    rsp = model.respond(req);
    check_hex(rsp.user, {2'b00, 4'b0011, 4'b0011, 16'hbeef}, "memory error bits of a failing block");
    check(rsp.data == '0, "pixels with a memory error are zero");
  endtask

  initial begin
    tables_init();
    test_fp32();
    test_lg();
    test_tables();
    test_fp16();
    test_axis();
    test_desc();
    test_requests();
    $display("selftest: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "selftest failed");
    end
    $finish;
  end

endmodule
