package car_tex_tb_pkg;
  import car_tb_common_pkg::*;
  import car_tex_ref_pkg::*;

  // ERROR COUNT
  int unsigned tex_errors;

  function automatic void tex_fail(string message);
    tex_errors++;
    if (tex_errors <= 200) $display("ERROR TB: %s", message);
  endfunction

  // STIMULUS VALUES
  // Stimulus only: the nearest FP32 of a real, denormals flushed
  function automatic bit [31:0] fp(real value);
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

  // Special FP32 encodings for the NaN and infinity tests
  function automatic bit [31:0] fp_special();
    case (rng.range(0, 9))
      0: return 32'h7fc0_0000;
      1: return 32'hffc0_0001;
      2: return 32'h7f80_0001;
      3: return 32'h7f80_0000;
      4: return 32'hff80_0000;
      5: return {rng.u32() & 32'h807f_ffff};
      6: return 32'h7f7f_ffff;
      7: return 32'hff7f_ffff;
      8: return {1'(rng.range(0, 1)), 8'(rng.range(150, 254)), 23'(rng.u32())};
      default: return {1'(rng.range(0, 1)), 8'(rng.range(1, 60)), 23'(rng.u32())};
    endcase
  endfunction

  // ONE REQUEST BEFORE ENCODING
  class car_tex_quad;
    int        mode;
    bit [3:0]  mask = 4'hf;
    int        slot;
    int        bias;
    bit [15:0] tag;
    int        lod[4];
    bit [31:0] u[4];
    bit [31:0] v[4];
    bit [31:0] dudx[4];
    bit [31:0] dvdx[4];
    bit [31:0] dudy[4];
    bit [31:0] dvdy[4];
    int        beats = -1;   // beats to send; -1 for the mode's own count

    function new(int slot = 0, int mode = ModeImplicit);
      this.slot = slot;
      this.mode = mode;
      tag = 16'(rng.u32());
      for (int p = 0; p < 4; p++) lod[p] = rng.range(-32768, 32767);
    endfunction

    // Pixel p at (x0 + (p & 1), y0 + (p >> 1)) of an affine mapping, in texture units
    function void affine(real u0, real v0, real ux, real vx, real uy, real vy);
      for (int p = 0; p < 4; p++) begin
        real x = real'(p & 1);
        real y = real'(p >> 1);
        u[p]    = fp(u0 + ux * x + uy * y);
        v[p]    = fp(v0 + vx * x + vy * y);
        dudx[p] = fp(ux);
        dvdx[p] = fp(vx);
        dudy[p] = fp(uy);
        dvdy[p] = fp(vy);
      end
    endfunction
  endclass

  // A request accepted and its expected response
  class car_tex_expect;
    car_tex_ref_req req;
    car_tex_ref_set set;
    car_tex_ref_rsp rsp;
    int unsigned    index;
    longint         first_cycle;   // first beat accepted
    longint         last_cycle;    // last beat accepted
    longint         rsp_cycle;     // response taken
    bit [3:0]       maybe_late;    // pixels whose error bit a fault planted in flight allows
  endclass

  // INPUT BEATS
  typedef struct {
    logic [255:0] data;
    logic [104:0] user;
    bit           last;
  } car_tex_beat_t;

  // The shader array's side of the request stream
  class car_tex_shader;
    car_tex_beat_t beats[$];
    int unsigned   requests;

    function logic [104:0] header(car_tex_quad q);
      logic [104:0] user;
      user[104:89] = q.tag;
      user[88:73]  = 16'(q.bias);
      user[72:71]  = 2'(q.mode);
      user[70:67]  = q.mask;
      user[66:64]  = 3'(q.slot);
      for (int p = 0; p < 4; p++) user[16*p +: 16] = 16'(q.lod[p]);
      return user;
    endfunction

    // Later beats carry random tuser, which the unit ignores
    function void push(car_tex_quad q);
      int            count = q.beats >= 0 ? q.beats : (q.mode == ModeGrad ? 3 : 1);
      car_tex_beat_t beat;
      logic [255:0]  noise;
      for (int b = 0; b < count; b++) begin
        noise     = rng.bits256();
        beat.user = b == 0 ? header(q) : noise[104:0];
        beat.last = b == count - 1;
        case (b)
          0: for (int p = 0; p < 4; p++) beat.data[64*p +: 64] = {q.v[p], q.u[p]};
          1: for (int p = 0; p < 4; p++) beat.data[64*p +: 64] = {q.dvdx[p], q.dudx[p]};
          2: for (int p = 0; p < 4; p++) beat.data[64*p +: 64] = {q.dvdy[p], q.dudy[p]};
          default: beat.data = rng.bits256();
        endcase
        beats.push_back(beat);
      end
      requests++;
    endfunction
  endclass

  // TEXTURES
  // Bases are handed out upward from a random start, 64-byte aligned, with random gaps
  class car_tex_alloc;
    longint next;

    function new();
      next = 64 * longint'(rng.range(1, 1 << 20)) + (64'sd1 << 33);
    endfunction

    function longint take(longint bytes);
      longint base = next;
      next = next + ((bytes + 63) / 64) * 64 + 64 * longint'(rng.range(0, 64));
      return base;
    endfunction
  endclass

  // A descriptor that passes the commit check
  function automatic car_tex_ref_desc make_desc(car_tex_alloc alloc, int width, int height, int format,
                                               int levels = 0);
    car_tex_ref_desc d = new();
    d.width      = width;
    d.height     = height;
    d.format     = format;
    d.enable     = 1'b1;
    d.levels     = 1;
    d.encode();
    d.levels     = levels > 0 ? levels : rng.range(1, d.max_levels());
    d.srgb       = format == FmtRgba8 && rng.chance(30);
    d.wrap[0]    = rng.range(0, 3);
    d.wrap[1]    = rng.range(0, 3);
    d.mag_linear = rng.chance(70);
    d.min_linear = rng.chance(70);
    d.mip        = rng.range(0, 2);
    d.aniso      = rng.chance(50) ? 1 : rng.range(2, 16);
    d.lod_bias   = rng.chance(70) ? 0 : rng.range(-512, 512);
    d.min_lod    = rng.chance(70) ? -32768 : rng.range(-512, 512);
    d.max_lod    = rng.chance(70) ? 32767 : rng.range(-256, 4096);
    d.border     = rng.u32();
    d.encode();
    d.base = alloc.take(64 * d.offset[d.levels]);
    d.encode();
    return d;
  endfunction

  // Random size with a random level count, log-uniform up to max_size
  function automatic car_tex_ref_desc random_desc(car_tex_alloc alloc, int max_size = 1024);
    int w = 1 << rng.range(0, $clog2(max_size));
    int h = 1 << rng.range(0, $clog2(max_size));
    if (rng.chance(50)) w = rng.range(1, w * 2 > max_size ? max_size : w * 2);
    if (rng.chance(50)) h = rng.range(1, h * 2 > max_size ? max_size : h * 2);
    return make_desc(alloc, w, h, rng.range(0, 5));
  endfunction

endpackage
