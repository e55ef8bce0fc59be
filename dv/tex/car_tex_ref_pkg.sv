package car_tex_ref_pkg;

  // FP32 CONSTANTS
  localparam bit [31:0] Fp32MaxF = 32'h7f7f_ffff;
  localparam bit [31:0] Fp32Inf  = 32'h7f80_0000;
  localparam bit [31:0] Fp32Nan  = 32'h7fc0_0000;

  // REQUEST MODES, FORMATS, WRAPS AND MIP MODES
  localparam int ModeImplicit = 0;
  localparam int ModeGrad     = 1;
  localparam int ModeLod      = 2;
  localparam int ModeRsvd     = 3;

  localparam int FmtRgba8    = 0;
  localparam int FmtRgb565   = 1;
  localparam int FmtRgba4444 = 2;
  localparam int FmtRgba5551 = 3;
  localparam int FmtRg8      = 4;
  localparam int FmtR8       = 5;

  localparam int WrapRepeat = 0;
  localparam int WrapMirror = 1;
  localparam int WrapEdge   = 2;
  localparam int WrapBorder = 3;

  localparam int MipNone    = 0;
  localparam int MipNearest = 1;
  localparam int MipLinear  = 2;

  localparam longint Coord24  = 64'sd16777216;      // 2^24
  localparam longint CoordMax = 64'sd549755813887;  // 2^39 - 1
  localparam longint CoordMin = -64'sd549755813888;

  // Writable bits of the eight words of a descriptor
  function automatic bit [31:0] desc_word_mask(int k);
    case (k)
      0: return 32'hffff_ffff;
      1: return 32'h0000_00ff;
      2: return 32'h7fff_7fff;
      3: return 32'h003f_ffff;
      4: return 32'h0000_ffff;
      5: return 32'hffff_ffff;
      6: return 32'hffff_ffff;
      default: return 32'h0;
    endcase
  endfunction

  // FP32 ARITHMETIC
  // Integer implementations of the block's add and multiply: RNE, denormal inputs read as zero,
  // results outside the normal range after rounding with an unbounded exponent flushed.
  function automatic int msb_index(bit [127:0] value);
    for (int i = 127; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  // sig 2^exp2, plus a nonzero amount below the last bit of sig when sticky is set
  function automatic bit [31:0] fp32_round(bit sign, bit [127:0] sig, int exp2, bit sticky);
    int         top = msb_index(sig);
    int         shift = top - 23;
    int         expo;
    bit [127:0] keep;
    bit [127:0] rest;
    bit [127:0] half;
    if (top < 0) return {sign, 31'd0};
    if (shift > 0) begin
      keep = sig >> shift;
      rest = sig & ((128'd1 << shift) - 128'd1);
      half = 128'd1 << (shift - 1);
      if (rest > half || (rest == half && (sticky || keep[0]))) keep = keep + 128'd1;
    end else begin
      if (sticky) $fatal(1, "fp32_round: sticky bit without guard bits");
      keep = sig << (-shift);
    end
    if (keep[24]) begin
      keep  = keep >> 1;
      shift = shift + 1;
    end
    expo = exp2 + shift + 23;
    if (expo < -126) return {sign, 31'd0};
    if (expo > 127) return {sign, 8'hff, 23'd0};
    return {sign, 8'(expo + 127), keep[22:0]};
  endfunction

  function automatic bit fp32_is_nan(bit [31:0] x);
    return x[30:23] == 8'hff && x[22:0] != 0;
  endfunction

  function automatic bit fp32_is_inf(bit [31:0] x);
    return x[30:23] == 8'hff && x[22:0] == 0;
  endfunction

  // Zero, or a denormal read as zero
  function automatic bit fp32_is_zero(bit [31:0] x);
    return x[30:23] == 8'h00;
  endfunction

  function automatic bit [31:0] fp32_add(bit [31:0] a, bit [31:0] b);
    bit         sign_a = a[31];
    bit         sign_b = b[31];
    int         exp_a;
    int         exp_b;
    int         diff;
    bit [127:0] big;
    bit [127:0] little;
    bit [31:0]  swap;
    if (fp32_is_nan(a) || fp32_is_nan(b)) return Fp32Nan;
    if (fp32_is_inf(a) && fp32_is_inf(b)) return (sign_a == sign_b) ? a : Fp32Nan;
    if (fp32_is_inf(a)) return a;
    if (fp32_is_inf(b)) return b;
    if (fp32_is_zero(a) && fp32_is_zero(b)) return {sign_a & sign_b, 31'd0};
    if (fp32_is_zero(a)) return b;
    if (fp32_is_zero(b)) return a;
    if (a[30:23] < b[30:23]) begin
      swap = a;
      a    = b;
      b    = swap;
    end
    sign_a = a[31];
    sign_b = b[31];
    exp_a  = int'(a[30:23]) - 150;
    exp_b  = int'(b[30:23]) - 150;
    diff   = exp_a - exp_b;

    // The smaller operand is far below half an ulp of the larger
    if (diff > 100) return a;

    big   = 128'({1'b1, a[22:0]}) << diff;
    little = 128'({1'b1, b[22:0]});
    if (sign_a == sign_b) return fp32_round(sign_a, big + little, exp_b, 1'b0);
    if (big > little) return fp32_round(sign_a, big - little, exp_b, 1'b0);
    if (little > big) return fp32_round(sign_b, little - big, exp_b, 1'b0);
    return 32'h0;
  endfunction

  function automatic bit [31:0] fp32_sub(bit [31:0] a, bit [31:0] b);
    return fp32_add(a, {~b[31], b[30:0]});
  endfunction

  function automatic bit [31:0] fp32_mul(bit [31:0] a, bit [31:0] b);
    bit sign = a[31] ^ b[31];
    if (fp32_is_nan(a) || fp32_is_nan(b)) return Fp32Nan;
    if ((fp32_is_inf(a) && fp32_is_zero(b)) || (fp32_is_zero(a) && fp32_is_inf(b))) return Fp32Nan;
    if (fp32_is_inf(a) || fp32_is_inf(b)) return {sign, 8'hff, 23'd0};
    if (fp32_is_zero(a) || fp32_is_zero(b)) return {sign, 31'd0};
    return fp32_round(sign, 128'({1'b1, a[22:0]}) * 128'({1'b1, b[22:0]}),
                      int'(a[30:23]) - 150 + int'(b[30:23]) - 150, 1'b0);
  endfunction

  function automatic bit [31:0] fp32_sanitize(bit [31:0] x);
    if (fp32_is_nan(x)) return 32'h0;
    if (fp32_is_inf(x)) return {x[31], Fp32MaxF[30:0]};
    if (fp32_is_zero(x)) return {x[31], 31'd0};
    return x;
  endfunction

  function automatic bit [31:0] fp32_from_int(longint value);
    bit sign = value < 0;
    if (value == 0) return 32'h0;
    return fp32_round(sign, 128'(sign ? -value : value), 0, 1'b0);
  endfunction

  // The FP32 value nearest to num / den, ties to even
  function automatic bit [31:0] fp32_ratio(longint num, longint den);
    bit         sign = (num < 0) != (den < 0);
    bit [127:0] scaled;
    bit [127:0] quotient;
    bit [127:0] magnitude;
    if (num == 0) return 32'h0;
    magnitude = 128'(num < 0 ? -num : num);
    scaled    = magnitude << 80;
    quotient  = scaled / 128'(den < 0 ? -den : den);
    return fp32_round(sign, quotient, -80, quotient * 128'(den < 0 ? -den : den) != scaled);
  endfunction

  // Exact value of a finite FP32 as a real, for messages and the double-precision checks
  function automatic real fp32_real(bit [31:0] x);
    real value;
    real scale;
    int  expo = int'(x[30:23]) - 127;
    if (fp32_is_zero(x)) return 0.0;
    scale = 2.0 ** real'(expo);
    value = (1.0 + real'(x[22:0]) / 8388608.0) * scale;
    return x[31] ? -value : value;
  endfunction

  // floor(x 2^24) saturated to the signed 40-bit range
  function automatic longint fp32_fix24(bit [31:0] x);
    int     shift;
    longint mant;
    longint value;
    if (fp32_is_inf(x) || fp32_is_nan(x)) return x[31] ? CoordMin : CoordMax;
    if (fp32_is_zero(x)) return 0;
    mant  = longint'({1'b1, x[22:0]});
    shift = int'(x[30:23]) - 126;
    if (shift >= 0) begin
      if (shift > 16) return x[31] ? CoordMin : CoordMax;
      value = mant << shift;
      if (!x[31]) return value > CoordMax ? CoordMax : value;
      return -value < CoordMin ? CoordMin : -value;
    end
    shift = -shift;
    if (!x[31]) return shift >= 24 ? 0 : mant >> shift;
    if (shift >= 24) return -1;
    return -((mant + (64'sd1 << shift) - 1) >> shift);
  endfunction

  // TABLES
  // Every table is computed from its defining formula, with exact integer checks wherever the
  // real arithmetic could be near a rounding boundary.
  int  lg_step[256];        // smallest 24-bit mantissa M with M >= 2^(23 + j/256)
  int  aniso_step[16];      // T_n = floor(512 log2 n)
  int  aniso_shift[17];     // C_N = round(256 log2 N)
  int  recip_n[17];         // RN_N = round(65536 / N)
  int  srgb_table[256];
  bit [31:0] probe_c[17][16];
  bit  tables_ready;
  int  table_warnings;

  function automatic bit is_pow2(int n);
    return n > 0 && (n & (n - 1)) == 0;
  endfunction

  function automatic int log2_int(int n);
    int value = 0;
    while ((1 << (value + 1)) <= n) value++;
    return value;
  endfunction

  // M^256 >= 2^(5888 + j), by eight squarings of a 6144-bit integer
  function automatic bit mant_pow_ge(longint mant, int j);
    bit [6143:0] power = 6144'(mant);
    bit [6143:0] bound;
    for (int i = 0; i < 8; i++) power = power * power;
    bound = 6144'd1 << (5888 + j);
    return power >= bound;
  endfunction

  // Threshold j of the log table; exact when the real result lies near an integer
  function automatic int lg_step_value(int j, bit exact);
    real    t = 2.0 ** (23.0 + real'(j) / 256.0);
    longint candidate = longint'($ceil(t));
    if (exact || candidate - t < 1.0e-6 || t - real'(candidate - 1) < 1.0e-6) begin
      while (!mant_pow_ge(candidate, j)) candidate++;
      while (mant_pow_ge(candidate - 1, j)) candidate--;
    end
    return int'(candidate);
  endfunction

  function automatic void tables_init();
    real value;
    real scaled;
    if (tables_ready) return;
    lg_step[0] = 8388608;
    for (int j = 1; j < 256; j++) lg_step[j] = lg_step_value(j, 1'b0);
    for (int n = 1; n <= 15; n++) begin
      if (is_pow2(n)) aniso_step[n] = 512 * log2_int(n);
      else aniso_step[n] = int'($floor(512.0 * $ln(real'(n)) / $ln(2.0)));
    end
    for (int n = 1; n <= 16; n++) begin
      if (is_pow2(n)) aniso_shift[n] = 256 * log2_int(n);
      else aniso_shift[n] = int'($floor(256.0 * $ln(real'(n)) / $ln(2.0) + 0.5));
      recip_n[n] = (2 * 65536 + n) / (2 * n);
      for (int k = 0; k < n; k++) probe_c[n][k] = fp32_ratio(2 * k + 1 - n, 2 * n);
    end
    for (int c = 0; c < 256; c++) begin
      value = real'(c) / 255.0;
      if (value <= 0.04045) value = value / 12.92;
      else value = ((value + 0.055) / 1.055) ** 2.4;
      scaled        = 65535.0 * value;
      srgb_table[c] = int'($floor(scaled + 0.5));

      // A value this near a half could round either way in real arithmetic
      if (scaled - $floor(scaled) > 0.5 - 1.0e-6 && scaled - $floor(scaled) < 0.5 + 1.0e-6) table_warnings++;
    end
    tables_ready = 1'b1;
  endfunction

  // lg(x) of a non-negative FP32 value: floor(256 log2 x), -32768 for zero, 32767 for infinity
  function automatic int fp32_lg(bit [31:0] x);
    int mant;
    int low;
    int high;
    int mid;
    tables_init();
    if (fp32_is_zero(x)) return -32768;
    if (x[30:23] == 8'hff) return 32767;
    mant = int'({1'b1, x[22:0]});

    // Largest j with mant >= lg_step[j]
    low  = 0;
    high = 255;
    while (low < high) begin
      mid = (low + high + 1) / 2;
      if (mant >= lg_step[mid]) low = mid;
      else high = mid - 1;
    end
    return 256 * (int'(x[30:23]) - 127) + low;
  endfunction

  // FP16 of Tn 2^-36, ties to even, subnormals below 2^-14
  function automatic bit [15:0] fp16_from_fixed36(longint tn);
    int     top;
    int     shift;
    longint q;
    longint rest;
    longint half;
    if (tn <= 0) return 16'h0;
    top = msb_index(128'(tn));
    if (top - 36 < -14) shift = 12;
    else shift = top - 10;
    q    = tn >> shift;
    rest = tn & ((64'sd1 << shift) - 1);
    half = 64'sd1 << (shift - 1);
    if (rest > half || (rest == half && q[0])) q++;
    if (top - 36 < -14) return 16'(q);
    if (q == 2048) begin
      q   = 1024;
      top = top + 1;
    end
    return {1'b0, 5'(top - 36 + 15), 10'(q - 1024)};
  endfunction

  // MEMORY
  // Bytes never written read as a hash of their address, so a texture needs no fill to be read.
  // Faults are kept by beat address (32-byte aligned): persistent ones on every read of the beat,
  // one-shot ones on its next read only.
  class car_tex_mem_store;
    logic [255:0] data[longint];
    bit   [31:0]  valid[longint];
    bit   [63:0]  fill_seed = 64'h2f8a_c51d_9e07_b463;
    logic [1:0]   fault_resp[longint];
    bit           fault_certain[longint];  // no line of the beat was resident when it was planted
    logic [1:0]   once_resp[longint];
    bit           once_planted[longint];   // error bits of its blocks depend on timing from then on
    int unsigned  once_fired;

    function logic [7:0] background(longint addr);
      bit [63:0] hash = (64'(addr) ^ fill_seed) * 64'h9e37_79b9_7f4a_7c15;
      hash ^= hash >> 31;
      hash = hash * 64'hbf58_476d_1ce4_e5b9;
      return hash[47:40];
    endfunction

    function logic [7:0] read_byte(longint addr);
      longint key = addr >>> 5;
      int     lane = int'(addr & 31);
      if (valid.exists(key) && valid[key][lane]) return data[key][8*lane +: 8];
      return background(addr);
    endfunction

    function void write_byte(longint addr, logic [7:0] value);
      longint key = addr >>> 5;
      int     lane = int'(addr & 31);
      if (!valid.exists(key)) begin
        valid[key] = '0;
        data[key]  = '0;
      end
      data[key][8*lane +: 8] = value;
      valid[key][lane]       = 1'b1;
    endfunction

    function logic [255:0] read_beat(longint addr);
      logic [255:0] value;
      for (int lane = 0; lane < 32; lane++) value[8*lane +: 8] = read_byte((addr & ~64'sd31) + lane);
      return value;
    endfunction

    // Every fault removed and every written byte forgotten
    function void clear_faults();
      fault_resp.delete();
      fault_certain.delete();
      once_resp.delete();
      once_planted.delete();
    endfunction

    function void add_fault(longint beat_addr, logic [1:0] resp);
      fault_resp[beat_addr & ~64'sd31]    = resp;
      fault_certain[beat_addr & ~64'sd31] = 1'b0;
    endfunction

    function void add_once(longint beat_addr, logic [1:0] resp);
      once_resp[beat_addr & ~64'sd31]    = resp;
      once_planted[beat_addr & ~64'sd31] = 1'b1;
    endfunction

    // A commit or invalidate was written: no line holds data of a beat planted before it
    function void lines_invalidated();
      foreach (fault_certain[addr]) fault_certain[addr] = 1'b1;
    endfunction

    // Response of a read beat as it is delivered
    function logic [1:0] take_resp(longint beat_addr);
      logic [1:0] resp;
      longint     key = beat_addr & ~64'sd31;
      if (fault_resp.exists(key)) return fault_resp[key];
      if (once_resp.exists(key)) begin
        resp = once_resp[key];
        once_resp.delete(key);
        once_fired++;
        return resp;
      end
      return 2'b00;
    endfunction

    // Error state of a line read: 0 clean, 1 every read fails, 2 depends on timing
    function int read_state(longint read_addr, int beats);
      int state = 0;
      for (int k = 0; k < beats; k++) begin
        longint key = (read_addr & ~64'sd31) + 32 * k;
        if (fault_resp.exists(key)) begin
          if (fault_certain[key]) return 1;
          state = 2;
        end else if (once_planted.exists(key)) begin
          state = 2;
        end
      end
      return state;
    endfunction
  endclass

  // DESCRIPTORS
  class car_tex_ref_desc;
    bit [31:0] words[8];
    longint    base;
    int        width;
    int        height;
    bit        enable;
    int        format;
    bit        srgb;
    int        wrap[2];       // u, v
    bit        mag_linear;
    bit        min_linear;
    int        mip;
    int        levels;
    int        aniso;
    int        lod_bias;
    int        min_lod;
    int        max_lod;
    bit [31:0] border;
    int        texel_bytes;
    int        block_bytes;
    int        level_w[15];
    int        level_h[15];
    int        blocks_x[15];
    int        blocks_y[15];
    longint    offset[16];    // 64-byte units from the base

    function new();
      bit [31:0] zero[8];
      foreach (zero[k]) zero[k] = 32'h0;
      set_words(zero);
    endfunction

    function void set_words(bit [31:0] init[8]);
      for (int k = 0; k < 8; k++) words[k] = init[k] & desc_word_mask(k);
      decode();
    endfunction

    // Words from the fields, to build a descriptor field by field
    function void encode();
      bit [31:0] w[8];
      w[0] = base[31:0];
      w[1] = {24'd0, base[39:32]};
      w[2] = {1'b0, 15'(height), 1'b0, 15'(width)};
      w[3] = {10'd0, 5'(aniso), 4'(levels), 2'(mip), min_linear, mag_linear, 2'(wrap[1]), 2'(wrap[0]), srgb,
              3'(format), enable};
      w[4] = {16'd0, 16'(lod_bias)};
      w[5] = {16'(max_lod), 16'(min_lod)};
      w[6] = border;
      w[7] = 32'h0;
      set_words(w);
    endfunction

    function car_tex_ref_desc copy();
      car_tex_ref_desc other = new();
      other.set_words(words);
      return other;
    endfunction

    function void decode();
      base       = longint'({words[1][7:0], words[0]});
      width      = int'(words[2][14:0]);
      height     = int'(words[2][30:16]);
      enable     = words[3][0];
      format     = int'(words[3][3:1]);
      srgb       = words[3][4];
      wrap[0]    = int'(words[3][6:5]);
      wrap[1]    = int'(words[3][8:7]);
      mag_linear = words[3][9];
      min_linear = words[3][10];
      mip        = int'(words[3][12:11]);
      levels     = int'(words[3][16:13]);
      aniso      = int'(words[3][21:17]);
      lod_bias   = int'($signed(words[4][15:0]));
      min_lod    = int'($signed(words[5][15:0]));
      max_lod    = int'($signed(words[5][31:16]));
      border     = words[6];
      case (format)
        FmtRgba8: texel_bytes = 4;
        FmtR8:    texel_bytes = 1;
        default:  texel_bytes = 2;
      endcase
      block_bytes = 16 * texel_bytes;
      offset[0]   = 0;
      for (int l = 0; l < 15; l++) begin
        level_w[l]    = (width >> l) < 1 ? 1 : width >> l;
        level_h[l]    = (height >> l) < 1 ? 1 : height >> l;
        blocks_x[l]   = (level_w[l] + 3) / 4;
        blocks_y[l]   = (level_h[l] + 3) / 4;
        offset[l + 1] = offset[l] + (longint'(blocks_x[l]) * blocks_y[l] * block_bytes + 63) / 64;
      end
    endfunction

    function int max_levels();
      int size = width > height ? width : height;
      return 1 + log2_int(size);
    endfunction

    // Last byte address plus one
    function longint end_addr();
      return base + 64 * offset[levels];
    endfunction

    // Reason the commit check fails, or an empty string
    function string check_fail();
      if (width == 0 || width > 16384 || height == 0 || height > 16384) return "size";
      if (format >= 6) return "format";
      if (srgb && format != FmtRgba8) return "srgb";
      if (mip == 3) return "mip mode";
      if (levels == 0 || levels > max_levels()) return "levels";
      if (aniso == 0 || aniso > 16) return "anisotropy";
      if (base[5:0] != 0) return "base alignment";
      if (end_addr() > (64'sd1 << 40)) return "end above 2^40";
      return "";
    endfunction

    // Start of block (bx, by) of a level
    function longint block_addr(int level, int bx, int by);
      return base + 64 * offset[level] + (longint'(by) * blocks_x[level] + bx) * block_bytes;
    endfunction

    // Burst that reads a block: its address and beats
    function longint read_addr(longint block);
      return format == FmtRgba8 ? block : block & ~64'sd31;
    endfunction

    function int read_beats();
      return format == FmtRgba8 ? 2 : 1;
    endfunction

    // Texel (x, y) of a level decoded to RGBA8: R [7:0], G [15:8], B [23:16], A [31:24]
    function bit [31:0] texel(car_tex_mem_store mem, int level, int x, int y);
      longint   addr = block_addr(level, x >> 2, y >> 2) + ((y & 3) * 4 + (x & 3)) * texel_bytes;
      bit [7:0] b0 = mem.read_byte(addr);
      bit [7:0] b1;
      bit [7:0] b2;
      bit [7:0] b3;
      bit [15:0] t;
      if (texel_bytes >= 2) b1 = mem.read_byte(addr + 1);
      case (format)
        FmtRgba8: begin
          b2 = mem.read_byte(addr + 2);
          b3 = mem.read_byte(addr + 3);
          return {b3, b2, b1, b0};
        end
        FmtRgb565: begin
          t = {b1, b0};
          return {8'd255, expand5(t[4:0]), expand6(t[10:5]), expand5(t[15:11])};
        end
        FmtRgba4444: begin
          t = {b1, b0};
          return {8'(17 * t[3:0]), 8'(17 * t[7:4]), 8'(17 * t[11:8]), 8'(17 * t[15:12])};
        end
        FmtRgba5551: begin
          t = {b1, b0};
          return {t[0] ? 8'd255 : 8'd0, expand5(t[5:1]), expand5(t[10:6]), expand5(t[15:11])};
        end
        FmtRg8: return {8'd255, 8'd0, b1, b0};
        default: return {8'd255, 8'd0, 8'd0, b0};
      endcase
    endfunction

    static function bit [7:0] expand5(bit [4:0] c);
      return {c, c[4:2]};
    endfunction

    static function bit [7:0] expand6(bit [5:0] c);
      return {c, c[5:4]};
    endfunction

    // Filter value of channel ch (0 R to 3 A) of an RGBA8 texel
    function int channel(bit [31:0] rgba, int ch);
      int c = int'(rgba[8*ch +: 8]);
      tables_init();
      if (ch < 3 && srgb && format == FmtRgba8) return srgb_table[c];
      return 257 * c;
    endfunction

    function string describe();
      return $sformatf("base 0x%010h %0dx%0d fmt %0d srgb %0d wrap %0d/%0d mag %0d min %0d mip %0d L %0d A %0d bias %0d lod [%0d, %0d] border 0x%08h",
                       base, width, height, format, srgb, wrap[0], wrap[1], mag_linear, min_linear, mip, levels,
                       aniso, lod_bias, min_lod, max_lod, border);
    endfunction
  endclass

  // One committed set of eight descriptors
  class car_tex_ref_set;
    car_tex_ref_desc desc[8];
    bit [7:0]        valid;
    bit [7:0]        desc_err;
    int              serial;   // commits since reset

    function new();
      for (int s = 0; s < 8; s++) desc[s] = new();
    endfunction
  endclass

  // REQUESTS AND RESPONSES
  class car_tex_ref_req;
    logic [104:0] user;
    logic [255:0] beats[$];

    function int mode();
      return int'(user[72:71]);
    endfunction

    function int slot();
      return int'(user[66:64]);
    endfunction

    function bit [3:0] mask();
      return user[70:67];
    endfunction

    function bit [15:0] tag();
      return user[104:89];
    endfunction

    function int bias();
      return int'($signed(user[88:73]));
    endfunction

    function int lod(int p);
      return int'($signed(user[16*p +: 16]));
    endfunction

    function bit malformed();
      if (mode() == ModeRsvd) return 1'b1;
      return beats.size() != (mode() == ModeGrad ? 3 : 1);
    endfunction

    function bit [31:0] coord(int beat, int p, int axis);
      return beats[beat][64*p + 32*axis +: 32];
    endfunction
  endclass

  // Footprint of one probe on one level
  typedef struct {
    int     level;
    int     weight;       // level weight
    bit     [31:0] u;
    bit     [31:0] v;
    longint fu;           // wrapped coordinate F
    longint fv;
    longint pos_x;        // P, 8 fractional bits
    longint pos_y;
    int     x[2];
    int     y[2];
    bit     border_x[2];
    bit     border_y[2];
    int     frac_x;
    int     frac_y;
    int     passes;
  } car_tex_ref_probe_t;

  // Every step of one pixel, for the scoreboard's messages and for other models
  class car_tex_ref_pixel;
    bit        active;
    bit [31:0] u;
    bit [31:0] v;
    bit [31:0] dudx;
    bit [31:0] dvdx;
    bit [31:0] dudy;
    bit [31:0] dvdy;
    bit [31:0] lx;
    bit [31:0] ly;
    int        qx;
    int        qy;
    bit        x_major;
    bit [31:0] du;
    bit [31:0] dv;
    bit        aniso;
    int        probes_n;      // N after the magnification rule
    int        raw_lod;       // R
    int        lod;           // after biases and clamps
    bit        linear;        // filter
    int        level_count;
    int        levels[2];
    int        weights[2];
    int        frac;
    car_tex_ref_probe_t probe[$];
    longint    sum[4];
    longint    tn[4];
    bit [15:0] color[4];      // without memory errors
    bit        err_certain;
    bit        err_maybe;
    int        passes;
  endclass

  class car_tex_ref_rsp;
    logic [255:0]     data;
    logic [25:0]      user;
    bit [3:0]         maybe_err;   // pixels whose memory error bit depends on timing
    bit [255:0]       clean_data;  // colors with no memory error, for those pixels
    int               beats;
    int               probes;
    int               lookups;
    int               cost;        // cycles with the texture resident
    bit               reads[longint];  // bursts that the request's probes may cause
    car_tex_ref_pixel pixel[4];
    car_tex_ref_desc  desc;

    function bit malformed();
      return user[24];
    endfunction

    function bit invalid();
      return user[25];
    endfunction
  endclass

  // THE MODEL
  class car_tex_ref_model;
    car_tex_mem_store mem;
    bit [31:0]        staged[8][8];
    car_tex_ref_set   committed;
    int               commits;

    // Counts of what follows from the requests alone
    longint cnt_requests;
    longint cnt_probes;
    longint cnt_lookups;
    longint cnt_malformed;
    longint cnt_invalid;
    bit     err_malformed;
    bit     err_invalid;
    bit     err_desc;

    function new(car_tex_mem_store store = null);
      tables_init();
      if (store == null) mem = new();
      else mem = store;
      reset();
    endfunction

    function void reset();
      foreach (staged[s, k]) staged[s][k] = 32'h0;
      committed     = new();
      commits       = 0;
      cnt_requests  = 0;
      cnt_probes    = 0;
      cnt_lookups   = 0;
      cnt_malformed = 0;
      cnt_invalid   = 0;
      err_malformed = 1'b0;
      err_invalid   = 1'b0;
      err_desc      = 1'b0;
    endfunction

    function void stage_write(int slot, int k, bit [31:0] data, bit [3:0] strb = 4'hf);
      for (int b = 0; b < 4; b++) if (strb[b]) staged[slot][k][8*b +: 8] = data[8*b +: 8];
      staged[slot][k] &= desc_word_mask(k);
    endfunction

    function void stage_desc(int slot, car_tex_ref_desc desc);
      for (int k = 0; k < 8; k++) stage_write(slot, k, desc.words[k]);
    endfunction

    // The staged descriptors copied and checked into a new committed set
    function car_tex_ref_set commit();
      car_tex_ref_set set = new();
      bit [31:0]      words[8];
      for (int s = 0; s < 8; s++) begin
        for (int k = 0; k < 8; k++) words[k] = staged[s][k];
        set.desc[s] = new();
        set.desc[s].set_words(words);
        if (set.desc[s].enable) begin
          if (set.desc[s].check_fail() == "") set.valid[s] = 1'b1;
          else set.desc_err[s] = 1'b1;
        end
      end
      if (set.desc_err != 0) err_desc = 1'b1;
      commits++;
      set.serial = commits;
      committed  = set;
      mem.lines_invalidated();
      return set;
    endfunction

    function void invalidate();
      mem.lines_invalidated();
    endfunction

    // A one written to ERR bits 0 to 2
    function void clear_err(bit [2:0] bits);
      if (bits[0]) err_malformed = 1'b0;
      if (bits[1]) err_invalid = 1'b0;
      if (bits[2]) err_desc = 1'b0;
    endfunction

    // Expected response of a request, counted; set defaults to the committed one
    function car_tex_ref_rsp respond(car_tex_ref_req req, car_tex_ref_set set = null);
      car_tex_ref_rsp rsp = predict(req, set);
      cnt_requests++;
      cnt_probes  += rsp.probes;
      cnt_lookups += rsp.lookups;
      if (rsp.malformed()) begin
        cnt_malformed++;
        err_malformed = 1'b1;
      end else if (rsp.invalid()) begin
        cnt_invalid++;
        err_invalid = 1'b1;
      end
      return rsp;
    endfunction

    // Expected response, without counting
    function car_tex_ref_rsp predict(car_tex_ref_req req, car_tex_ref_set set = null);
      car_tex_ref_rsp  rsp = new();
      car_tex_ref_desc desc;
      bit [3:0]        mask = req.mask();
      bit [31:0]       u[4];
      bit [31:0]       v[4];
      bit [31:0]       grad[4][4];   // dudx, dvdx, dudy, dvdy
      int              slot;
      if (set == null) set = committed;
      rsp.beats      = req.beats.size();
      rsp.data       = '0;
      rsp.clean_data = '0;
      rsp.user       = {2'b00, 4'b0000, req.mask(), req.tag()};
      rsp.cost       = rsp.beats > 1 ? rsp.beats : 1;
      for (int p = 0; p < 4; p++) rsp.pixel[p] = new();
      if (req.malformed()) begin
        rsp.user[24] = 1'b1;
        return rsp;
      end
      slot = req.slot();
      if (!set.valid[slot]) begin
        rsp.user[25] = 1'b1;
        return rsp;
      end
      desc     = set.desc[slot];
      rsp.desc = desc;

      // Sanitized inputs and derivatives
      for (int p = 0; p < 4; p++) begin
        u[p] = fp32_sanitize(req.coord(0, p, 0));
        v[p] = fp32_sanitize(req.coord(0, p, 1));
      end
      if (req.mode() == ModeGrad) begin
        for (int p = 0; p < 4; p++) begin
          grad[p][0] = fp32_sanitize(req.coord(1, p, 0));
          grad[p][1] = fp32_sanitize(req.coord(1, p, 1));
          grad[p][2] = fp32_sanitize(req.coord(2, p, 0));
          grad[p][3] = fp32_sanitize(req.coord(2, p, 1));
        end
      end else begin
        quad_diff(u, v, grad);
      end

      for (int p = 0; p < 4; p++) begin
        car_tex_ref_pixel px = rsp.pixel[p];
        if (!mask[p]) continue;
        px.active = 1'b1;
        px.u      = u[p];
        px.v      = v[p];
        px.dudx   = grad[p][0];
        px.dvdx   = grad[p][1];
        px.dudy   = grad[p][2];
        px.dvdy   = grad[p][3];
        pixel(desc, req.mode(), req.lod(p), req.bias(), px, rsp);
        for (int ch = 0; ch < 4; ch++) rsp.clean_data[64*p + 16*ch +: 16] = px.color[ch];
        if (px.err_certain) begin
          rsp.user[20 + p] = 1'b1;
        end else begin
          for (int ch = 0; ch < 4; ch++) rsp.data[64*p + 16*ch +: 16] = px.color[ch];
          if (px.err_maybe) rsp.maybe_err[p] = 1'b1;
        end
        rsp.lookups += px.passes;
        rsp.probes  += px.probe.size();
      end
      if (rsp.lookups > rsp.cost) rsp.cost = rsp.lookups;
      return rsp;
    endfunction

    // Quad differences of the sanitized coordinates, sanitized
    static function void quad_diff(bit [31:0] u[4], bit [31:0] v[4], output bit [31:0] grad[4][4]);
      bit [31:0] c[2][4];
      for (int p = 0; p < 4; p++) begin
        c[0][p] = u[p];
        c[1][p] = v[p];
      end
      for (int axis = 0; axis < 2; axis++) begin
        bit [31:0] dx_top = fp32_sanitize(fp32_sub(c[axis][1], c[axis][0]));
        bit [31:0] dx_bot = fp32_sanitize(fp32_sub(c[axis][3], c[axis][2]));
        bit [31:0] dy_left = fp32_sanitize(fp32_sub(c[axis][2], c[axis][0]));
        bit [31:0] dy_right = fp32_sanitize(fp32_sub(c[axis][3], c[axis][1]));
        grad[0][axis] = dx_top;
        grad[1][axis] = dx_top;
        grad[2][axis] = dx_bot;
        grad[3][axis] = dx_bot;
        grad[0][2 + axis] = dy_left;
        grad[2][2 + axis] = dy_left;
        grad[1][2 + axis] = dy_right;
        grad[3][2 + axis] = dy_right;
      end
    endfunction

    // Footprint, LOD, levels, probes and filtering of one active pixel
    function void pixel(car_tex_ref_desc desc, int mode, int lod_in, int req_bias, car_tex_ref_pixel px,
                        car_tex_ref_rsp rsp);
      bit [31:0] width_fp = fp32_from_int(desc.width);
      bit [31:0] height_fp = fp32_from_int(desc.height);
      int        qmax;
      int        qmin;
      int        n;
      int        bias_sum;

      // Footprint
      if (mode != ModeLod) begin
        bit [31:0] gxu = fp32_mul(px.dudx, width_fp);
        bit [31:0] gxv = fp32_mul(px.dvdx, height_fp);
        bit [31:0] gyu = fp32_mul(px.dudy, width_fp);
        bit [31:0] gyv = fp32_mul(px.dvdy, height_fp);
        px.lx      = fp32_add(fp32_mul(gxu, gxu), fp32_mul(gxv, gxv));
        px.ly      = fp32_add(fp32_mul(gyu, gyu), fp32_mul(gyv, gyv));
        px.qx      = fp32_lg(px.lx);
        px.qy      = fp32_lg(px.ly);
        px.x_major = px.qx >= px.qy;
        qmax       = px.x_major ? px.qx : px.qy;
        qmin       = px.x_major ? px.qy : px.qx;
        px.du      = px.x_major ? px.dudx : px.dudy;
        px.dv      = px.x_major ? px.dvdx : px.dvdy;
      end

      // Probe count and raw LOD
      px.aniso = mode != ModeLod && desc.min_linear && desc.aniso > 1;
      if (!px.aniso) begin
        n          = 1;
        px.raw_lod = mode == ModeLod ? lod_in : qmax >>> 1;
      end else begin
        int d = qmax - qmin;
        n = 1;
        for (int k = 1; k <= 15; k++) if (d > aniso_step[k]) n++;
        if (n > desc.aniso) n = desc.aniso;
        px.raw_lod = (qmax >>> 1) - aniso_shift[n];
      end

      // Biases, clamps and levels
      bias_sum = px.raw_lod + desc.lod_bias + req_bias;
      px.lod   = bias_sum < desc.min_lod ? desc.min_lod : bias_sum;
      if (px.lod > desc.max_lod) px.lod = desc.max_lod;
      px.frac = 0;
      if (px.lod <= 0) begin
        px.linear      = desc.mag_linear;
        n              = 1;
        px.level_count = 1;
        px.levels[0]   = 0;
        px.weights[0]  = 256;
      end else begin
        px.linear      = desc.min_linear;
        px.level_count = 1;
        px.weights[0]  = 256;
        case (desc.mip)
          MipNearest: begin
            px.levels[0] = (px.lod + 128) >>> 8;
            if (px.levels[0] > desc.levels - 1) px.levels[0] = desc.levels - 1;
          end
          MipLinear: begin
            int clamped = px.lod < 256 * (desc.levels - 1) ? px.lod : 256 * (desc.levels - 1);
            px.levels[0] = clamped >>> 8;
            px.frac      = clamped & 255;
            if (px.frac != 0) begin
              px.level_count = 2;
              px.levels[1]   = px.levels[0] + 1;
              px.weights[0]  = 256 - px.frac;
              px.weights[1]  = px.frac;
            end
          end
          default: px.levels[0] = 0;
        endcase
      end
      px.probes_n = n;

      // Probes, each on every level of the pixel
      for (int ch = 0; ch < 4; ch++) px.sum[ch] = 0;
      for (int k = 0; k < n; k++) begin
        bit [31:0] uk = px.u;
        bit [31:0] vk = px.v;
        if (n > 1) begin
          uk = fp32_add(px.u, fp32_mul(probe_c[n][k], px.du));
          vk = fp32_add(px.v, fp32_mul(probe_c[n][k], px.dv));
        end
        for (int i = 0; i < px.level_count; i++) begin
          car_tex_ref_probe_t probe;
          longint             sp[4];
          longint             f;
          longint             pos;
          int                 idx[2];
          bit                 border[2];
          int                 frac;
          int                 passes_x;
          int                 passes_y;
          probe.level  = px.levels[i];
          probe.weight = px.weights[i];
          probe.u      = uk;
          probe.v      = vk;
          axis(px.linear, uk, desc.level_w[probe.level], desc.blocks_x[probe.level], desc.wrap[0], f, pos, idx,
               border, frac, passes_x);
          probe.fu       = f;
          probe.pos_x    = pos;
          probe.x        = idx;
          probe.border_x = border;
          probe.frac_x   = frac;
          axis(px.linear, vk, desc.level_h[probe.level], desc.blocks_y[probe.level], desc.wrap[1], f, pos, idx,
               border, frac, passes_y);
          probe.fv       = f;
          probe.pos_y    = pos;
          probe.y        = idx;
          probe.border_y = border;
          probe.frac_y   = frac;
          probe.passes   = passes_x * passes_y;
          filter_probe(desc, px.linear, probe, px, rsp, sp);
          for (int ch = 0; ch < 4; ch++) px.sum[ch] += longint'(probe.weight) * sp[ch];
          px.passes += probe.passes;
          px.probe.push_back(probe);
        end
      end

      // Average and FP16
      for (int ch = 0; ch < 4; ch++) begin
        px.tn[ch]    = (px.sum[ch] >>> 20) * recip_n[n];
        px.color[ch] = fp16_from_fixed36(px.tn[ch]);
        if (px.color[ch] > 16'h3c00) $fatal(1, "car_tex_ref: channel above 1.0");
      end
    endfunction

    // Texel positions of one axis: wrapped coordinate, P, the two indices with their border flags,
    // the fraction, and the passes this axis needs (1, or 2 at a conflicting repeat edge)
    static function void axis(bit linear, bit [31:0] coord, int size, int blocks,
                              int wrap, output longint f, output longint pos, output int idx[2],
                              output bit border[2], output int frac, output int passes);
      longint fixed = fp32_fix24(coord);
      longint t;
      longint i0;
      longint index[2];
      case (wrap)
        WrapRepeat: f = fixed & (Coord24 - 1);
        WrapMirror: f = ((fixed >>> 24) & 1) != 0 ? Coord24 - 1 - (fixed & (Coord24 - 1)) : fixed & (Coord24 - 1);
        default: begin
          f = fixed < -Coord24 ? -Coord24 : fixed;
          if (f > 2 * Coord24) f = 2 * Coord24;
        end
      endcase
      t = f * size;
      if (linear) t = t - (64'sd1 << 23);
      pos      = (t + (64'sd1 << 15)) >>> 16;
      i0       = pos >>> 8;
      index[0] = i0;
      index[1] = linear ? i0 + 1 : i0;
      frac     = linear ? int'(pos & 255) : 0;
      for (int j = 0; j < 2; j++) begin
        longint i = index[j];
        border[j] = 1'b0;
        case (wrap)
          WrapRepeat: begin
            if (i < 0) i = i + size;
            else if (i >= size) i = i - size;
          end
          WrapMirror: begin
            if (i < 0) i = -1 - i;
            else if (i >= size) i = 2 * size - 1 - i;
          end
          WrapEdge: begin
            if (i < 0) i = 0;
            else if (i > size - 1) i = size - 1;
          end
          default: border[j] = i < 0 || i > size - 1;
        endcase
        idx[j] = int'(i);
      end
      passes = 1;
      if (linear && wrap == WrapRepeat && idx[0] == size - 1 && idx[1] == 0 &&
          ((size % 2 == 1 && size >= 5) || (blocks % 2 == 1 && blocks >= 3))) begin
        passes = 2;
      end
    endfunction

    // Bilinear or nearest sum of one probe on one level, per channel, and the reads it makes
    function void filter_probe(car_tex_ref_desc desc, bit linear, car_tex_ref_probe_t probe, car_tex_ref_pixel px,
                               car_tex_ref_rsp rsp, output longint sp[4]);
      int a = probe.frac_x;
      int b = probe.frac_y;
      int weight[4];
      weight[0] = (256 - a) * (256 - b);
      weight[1] = a * (256 - b);
      weight[2] = (256 - a) * b;
      weight[3] = a * b;
      for (int ch = 0; ch < 4; ch++) sp[ch] = 0;
      for (int t = 0; t < (linear ? 4 : 1); t++) begin
        int        x = probe.x[t % 2];
        int        y = probe.y[t / 2];
        bit [31:0] rgba;
        if (probe.border_x[t % 2] || probe.border_y[t / 2]) begin
          rgba = desc.border;
        end else begin
          longint block = desc.block_addr(probe.level, x >> 2, y >> 2);
          longint read = desc.read_addr(block);
          int     state = mem.read_state(read, desc.read_beats());
          rsp.reads[read] = 1'b1;
          if (state == 1) px.err_certain = 1'b1;
          if (state == 2) px.err_maybe = 1'b1;
          rgba = desc.texel(mem, probe.level, x, y);
        end
        for (int ch = 0; ch < 4; ch++) sp[ch] += longint'(weight[t]) * desc.channel(rgba, ch);
      end
    endfunction
  endclass

endpackage
