module car_tex_front_tb;
  import car_pkg::*;
  import car_tex_pkg::*;

  localparam int unsigned RandomRequests = 3000;
  localparam int unsigned RateRequests = 1500;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned EventLimit = 64;  // cycles from tlast to the error pulse
  localparam int unsigned RateSlack = 64;  // pipeline fill of the four units
  localparam int unsigned MaxErrors = 20;
  localparam real Guard = 1.0e-6;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT CHAIN
  logic                                s_tvalid;
  logic                                s_tready;
  logic           [  CarAxisDataW-1:0] s_tdata;
  logic           [CarTexReqUserW-1:0] s_tuser;
  logic                                s_tlast;
  car_tex_desc_t  [   CarTexSlots-1:0] desc;
  logic                                hold;
  logic                                pixel_valid;
  logic                                pixel_ready;
  car_tex_pixel_t                      pixel;
  logic                                foot_valid;
  logic                                foot_ready;
  car_tex_foot_t                       foot;
  logic                                probe_valid;
  logic                                probe_ready;
  car_tex_probe_t                      probe;
  logic                                fetch_valid;
  logic                                fetch_ready;
  car_tex_fetch_t                      fetch;
  logic                                malformed;
  logic                                invalid;
  logic           [               3:0] busy;

  car_tex_in u_in (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tlast_i (s_tlast),
      .desc_i         (desc),
      .hold_i         (hold),
      .out_valid_o    (pixel_valid),
      .out_ready_i    (pixel_ready),
      .out_o          (pixel),
      .malformed_o    (malformed),
      .invalid_o      (invalid),
      .busy_o         (busy[0])
  );

  car_tex_lod u_lod (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (pixel_valid),
      .in_ready_o (pixel_ready),
      .in_i       (pixel),
      .desc_i     (desc),
      .out_valid_o(foot_valid),
      .out_ready_i(foot_ready),
      .out_o      (foot),
      .busy_o     (busy[1])
  );

  car_tex_probe u_probe (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (foot_valid),
      .in_ready_o (foot_ready),
      .in_i       (foot),
      .out_valid_o(probe_valid),
      .out_ready_i(probe_ready),
      .out_o      (probe),
      .busy_o     (busy[2])
  );

  car_tex_addr u_addr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (probe_valid),
      .in_ready_o (probe_ready),
      .in_i       (probe),
      .desc_i     (desc),
      .out_valid_o(fetch_valid),
      .out_ready_i(fetch_ready),
      .out_o      (fetch),
      .busy_o     (busy[3])
  );

  // FP32 REFERENCE
  // Products and sums are formed in double precision and rounded once to FP32. Double rounding
  // through 53 bits is harmless for a 24-bit result of one add or multiply.
  localparam logic [31:0] MaxFinite = 32'h7f7f_ffff;
  localparam logic [31:0] PosInf = 32'h7f80_0000;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  function automatic bit is_zero(logic [31:0] f);
    return f[30:23] == 8'd0;
  endfunction

  function automatic bit is_inf(logic [31:0] f);
    return f[30:23] == 8'hff && f[22:0] == '0;
  endfunction

  function automatic bit is_nan(logic [31:0] f);
    return f[30:23] == 8'hff && f[22:0] != '0;
  endfunction

  // Finite, non-zero operands only
  function automatic real to_real(logic [31:0] f);
    logic [10:0] exponent;
    exponent = 11'(f[30:23]) - 11'd127 + 11'd1023;
    return $bitstoreal({f[31], exponent, f[22:0], 29'd0});
  endfunction

  // Round to nearest even with an unbounded exponent, then flush or saturate
  function automatic logic [31:0] to_f32(real x);
    logic [63:0] bits;
    int          exponent;
    logic [24:0] kept;
    bit          guard;
    bit          sticky;
    bits = $realtobits(x);
    if (bits[62:52] == '0) return {bits[63], 31'd0};
    exponent = int'(bits[62:52]) - 1023 + 127;
    kept     = {2'b01, bits[51:29]};
    guard    = bits[28];
    sticky   = bits[27:0] != '0;
    if (guard && (sticky || kept[0])) kept = kept + 25'd1;
    if (kept[24]) begin
      kept = kept >> 1;
      exponent++;
    end
    if (exponent >= 255) return {bits[63], PosInf[30:0]};
    if (exponent <= 0) return {bits[63], 31'd0};
    return {bits[63], 8'(exponent), kept[22:0]};
  endfunction

  function automatic logic [31:0] fmul(logic [31:0] a, logic [31:0] b);
    logic sign;
    sign = a[31] ^ b[31];
    if (is_nan(a) || is_nan(b)) return QuietNan;
    if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return QuietNan;
    if (is_inf(a) || is_inf(b)) return {sign, PosInf[30:0]};
    if (is_zero(a) || is_zero(b)) return {sign, 31'd0};
    return to_f32(to_real(a) * to_real(b));
  endfunction

  function automatic logic [31:0] fadd(logic [31:0] a, logic [31:0] b);
    real sum;
    if (is_nan(a) || is_nan(b)) return QuietNan;
    if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : QuietNan;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    if (is_zero(a) && is_zero(b)) return {a[31] & b[31], 31'd0};
    if (is_zero(a)) return b;
    if (is_zero(b)) return a;
    sum = to_real(a) + to_real(b);
    if (sum == 0.0) return 32'd0;
    return to_f32(sum);
  endfunction

  function automatic logic [31:0] fsub(logic [31:0] a, logic [31:0] b);
    return fadd(a, b ^ 32'h8000_0000);
  endfunction

  function automatic logic [31:0] sanitize(logic [31:0] f);
    if (is_nan(f)) return 32'd0;
    if (is_inf(f)) return {f[31], MaxFinite[30:0]};
    if (is_zero(f)) return {f[31], 31'd0};
    return f;
  endfunction

  // REFERENCE TABLES
  real threshold[257];  // 2^(k/256), k = 0 to 256, in units of 2^-23
  int aniso_threshold[16];  // floor(512 log2 n)
  int probe_log[17];  // round(256 log2 N)
  int undecided = 0;

  localparam int SpecThreshold[15] = '{
      0,
      512,
      811,
      1024,
      1188,
      1323,
      1437,
      1536,
      1623,
      1700,
      1771,
      1835,
      1894,
      1949,
      2000
  };
  localparam int SpecProbeLog[16] = '{
      0,
      256,
      406,
      512,
      594,
      662,
      719,
      768,
      812,
      850,
      886,
      918,
      947,
      975,
      1000,
      1024
  };

  function automatic real log2_real(real x);
    return $ln(x) / $ln(2.0);
  endfunction

  task automatic build_tables();
    for (int k = 0; k <= 256; k++) threshold[k] = (2.0 ** (real'(k) / 256.0)) * (2.0 ** 23);
    for (int n = 1; n <= 15; n++) begin
      aniso_threshold[n] = int'($floor(512.0 * log2_real(real'(n)) + 1.0e-9));
      if (aniso_threshold[n] != SpecThreshold[n-1]) begin
        $error("threshold T_%0d = %0d, the listed value is %0d", n, aniso_threshold[n],
               SpecThreshold[n-1]);
      end
    end
    for (int n = 1; n <= 16; n++) begin
      probe_log[n] = int'($floor(256.0 * log2_real(real'(n)) + 0.5));
      if (probe_log[n] != SpecProbeLog[n-1]) begin
        $error("C_%0d = %0d, the listed value is %0d", n, probe_log[n], SpecProbeLog[n-1]);
      end
    end
  endtask

  // floor(256 log2 x) by bisection over the thresholds
  function automatic int lg(logic [31:0] x);
    real mantissa;
    int  low;
    int  high;
    if (x[30:23] == 8'd0) return -32768;
    if (x[30:23] == 8'hff) return 32767;
    mantissa = real'({1'b1, x[22:0]});
    low      = 0;
    high     = 256;
    while (high - low > 1) begin
      int mid;
      mid = (low + high) / 2;
      if (mantissa >= threshold[mid]) low = mid;
      else high = mid;
    end
    if (mantissa - threshold[low] < Guard && low > 0 || threshold[low+1] - mantissa < Guard) begin
      undecided++;
    end
    return 256 * (int'(x[30:23]) - 127) + low;
  endfunction

  function automatic logic [31:0] coef(int probes, int k);
    real value;
    value = real'(2 * k + 1 - probes) / real'(2 * probes);
    if (value == 0.0) return 32'd0;
    return to_f32(value);
  endfunction

  function automatic int level_size(int size, int level);
    return ((size >> level) == 0) ? 1 : (size >> level);
  endfunction

  // floor(x 2^24) of a sanitized or summed coordinate, saturated to 40 bits
  function automatic longint to_fixed(logic [31:0] f);
    real scaled;
    if (is_zero(f)) return 0;
    if (is_inf(f) || is_nan(f)) return f[31] ? -(longint'(1) <<< 39) : (longint'(1) <<< 39) - 1;
    scaled = to_real(f) * (2.0 ** 24);
    if (scaled >= 2.0 ** 39) return (longint'(1) <<< 39) - 1;
    if (scaled < -(2.0 ** 39)) return -(longint'(1) <<< 39);
    return longint'($floor(scaled));
  endfunction

  // MODEL OF THE STEPS
  car_tex_pixel_t exp_pixel[$];
  car_tex_foot_t exp_foot[$];
  car_tex_probe_t exp_probe[$];
  car_tex_fetch_t exp_fetch[$];
  int packet_event = 0;
  int request_cost = 0;  // max(beats, items) summed over the rate phase
  bit t3_seen = 0;
  int t1_conflicts = 0;
  int t1_clean = 0;
  // What the stimulus reached, from the expected items
  int seen_marker = 0;
  int seen_aniso = 0;
  int seen_two_levels = 0;
  int seen_conflict = 0;
  int seen_border = 0;
  int seen_magnify = 0;
  int compared[4] = '{default: 0};

  typedef struct {
    logic [CarAxisDataW-1:0]   data;
    logic [CarTexReqUserW-1:0] user;
    logic                      last;
    bit                        first;
    int                        event_kind;  // on the last beat: 0 none, 1 malformed, 2 invalid
  } beat_t;

  beat_t packets[$];

  function automatic car_tex_axis_t axis_texel(longint index, int size, car_tex_wrap_e wrap,
                                               output longint wrapped);
    car_tex_axis_t result;
    result.border = 1'b0;
    unique case (wrap)
      CarTexWrapRepeat:
      wrapped = (index < 0) ? index + size : (index >= size) ? index - size : index;
      CarTexWrapMirror:
      wrapped = (index < 0) ? -1 - index : (index >= size) ? 2 * size - 1 - index : index;
      CarTexWrapEdge: wrapped = (index < 0) ? 0 : (index >= size) ? size - 1 : index;
      default: begin
        result.border = index < 0 || index >= size;
        wrapped       = result.border ? 0 : index;
      end
    endcase
    result.block = CarTexBlockW'(wrapped / 4);
    result.texel = 2'(wrapped % 4);
    return result;
  endfunction

  // One axis: returns the fraction and sets the two texels and the conflict mark
  function automatic int axis_model(logic [31:0] coord, int size, car_tex_wrap_e wrap, bit linear,
                                    output car_tex_axis_t first, output car_tex_axis_t second,
                                    output bit conflict);
    longint fixed;
    longint wrapped;
    longint product;
    longint position;
    longint index0;
    longint index1;
    longint texel0;
    longint texel1;
    int     blocks;
    fixed = to_fixed(coord);
    unique case (wrap)
      CarTexWrapRepeat: wrapped = fixed & ((longint'(1) <<< 24) - 1);
      CarTexWrapMirror: begin
        wrapped = fixed & ((longint'(1) <<< 24) - 1);
        if (((fixed >>> 24) & 1) != 0) wrapped = (longint'(1) <<< 24) - 1 - wrapped;
      end
      default: begin
        wrapped = fixed;
        if (wrapped < -(longint'(1) <<< 24)) wrapped = -(longint'(1) <<< 24);
        if (wrapped > (longint'(1) <<< 25)) wrapped = longint'(1) <<< 25;
      end
    endcase
    product = wrapped * size;
    if (linear) product = product - (longint'(1) <<< 23);
    position = (product + (longint'(1) <<< 15)) >>> 16;
    index0 = position >>> 8;
    index1 = linear ? index0 + 1 : index0;
    first = axis_texel(index0, size, wrap, texel0);
    second = axis_texel(index1, size, wrap, texel1);
    blocks = (size + 3) / 4;
    conflict = linear && wrap == CarTexWrapRepeat && texel0 == size - 1 && texel1 == 0 &&
               ((size % 2 == 1 && size >= 5) || (blocks % 2 == 1 && blocks >= 3));
    return linear ? int'(position & 255) : 0;
  endfunction

  function automatic void model_marker(car_tex_req_info_t info, logic [2:0] slot,
                                       car_tex_grad_e grad, car_lod_t bias);
    car_tex_pixel_t p;
    car_tex_foot_t  f;
    car_tex_probe_t b;
    car_tex_fetch_t t;
    p          = '0;
    p.req      = info;
    p.marker   = 1'b1;
    p.req_last = 1'b1;
    p.slot     = slot;
    p.grad     = grad;
    p.req_bias = bias;
    exp_pixel.push_back(p);
    f          = '0;
    f.req      = info;
    f.marker   = 1'b1;
    f.req_last = 1'b1;
    f.slot     = slot;
    f.probes   = 5'd1;
    exp_foot.push_back(f);
    b              = '0;
    b.req          = info;
    b.marker       = 1'b1;
    b.req_last     = 1'b1;
    b.pixel_first  = 1'b1;
    b.pixel_last   = 1'b1;
    b.slot         = slot;
    b.probes       = 5'd1;
    b.level_weight = 9'd256;
    exp_probe.push_back(b);
    t              = '0;
    t.req          = info;
    t.marker       = 1'b1;
    t.req_last     = 1'b1;
    t.pixel_first  = 1'b1;
    t.pixel_last   = 1'b1;
    t.slot         = slot;
    t.probes       = 5'd1;
    t.level_weight = 9'd256;
    exp_fetch.push_back(t);
  endfunction

  // Expected items of one packet; returns the number of fetch items
  function automatic int model_packet(beat_t beats[$]);
    car_tex_req_user_t        header;
    int                       need;
    bit                       bad;
    car_tex_req_info_t        info;
    car_tex_desc_t            d;
    logic              [31:0] u          [4];
    logic              [31:0] v          [4];
    int                       items;
    int                       last_pixel;
    header = car_tex_req_user_t'(beats[0].user);
    need = (header.grad == CarTexGradExplicit) ? 3 : 1;
    bad = header.grad == CarTexGradRsvd || beats.size() != need;
    d = desc[header.slot];
    info = '{
        tag: header.tag,
        mask: header.mask,
        err_malformed: bad,
        err_invalid: !bad && !d.valid
    };
    packet_event = bad ? 1 : !d.valid ? 2 : 0;
    if (bad || !d.valid || header.mask == '0) begin
      seen_marker++;
      model_marker(info, header.slot, header.grad, header.lod_bias);
      return 1;
    end
    for (int p = 0; p < 4; p++) begin
      u[p] = sanitize(beats[0].data[64*p+:32]);
      v[p] = sanitize(beats[0].data[64*p+32+:32]);
    end
    last_pixel = 0;
    for (int p = 0; p < 4; p++) if (header.mask[p]) last_pixel = p;
    items = 0;
    for (int p = 0; p < 4; p++) begin
      car_tex_pixel_t pix;
      car_tex_foot_t  ft;
      logic [31:0] gxu, gxv, gyu, gyv, lx, ly, wf, hf;
      int qx, qy, qmax, qmin, n0, n, raw, biased, lod, width, height;
      bit aniso, x_major;
      if (!header.mask[p]) continue;
      pix          = '0;
      pix.req      = info;
      pix.req_last = p == last_pixel;
      pix.pixel    = 2'(p);
      pix.slot     = header.slot;
      pix.grad     = header.grad;
      pix.req_bias = header.lod_bias;
      pix.lod_in   = header.lod[p];
      pix.u        = u[p];
      pix.v        = v[p];
      unique case (header.grad)
        CarTexGradImplicit: begin
          pix.dudx = sanitize(fsub(u[p|1], u[p&2]));
          pix.dvdx = sanitize(fsub(v[p|1], v[p&2]));
          pix.dudy = sanitize(fsub(u[p|2], u[p&1]));
          pix.dvdy = sanitize(fsub(v[p|2], v[p&1]));
        end
        CarTexGradExplicit: begin
          pix.dudx = sanitize(beats[1].data[64*p+:32]);
          pix.dvdx = sanitize(beats[1].data[64*p+32+:32]);
          pix.dudy = sanitize(beats[2].data[64*p+:32]);
          pix.dvdy = sanitize(beats[2].data[64*p+32+:32]);
        end
        default: ;
      endcase
      exp_pixel.push_back(pix);

      // Footprint
      width = int'(d.width_m1) + 1;
      height = int'(d.height_m1) + 1;
      wf = to_f32(real'(width));
      hf = to_f32(real'(height));
      gxu = fmul(pix.dudx, wf);
      gxv = fmul(pix.dvdx, hf);
      gyu = fmul(pix.dudy, wf);
      gyv = fmul(pix.dvdy, hf);
      lx = fadd(fmul(gxu, gxu), fmul(gxv, gxv));
      ly = fadd(fmul(gyu, gyu), fmul(gyv, gyv));
      qx = lg(lx);
      qy = lg(ly);
      x_major = qx >= qy;
      qmax = x_major ? qx : qy;
      qmin = x_major ? qy : qx;
      aniso = header.grad != CarTexGradLod && d.min_filter == CarTexFilterLinear && d.max_aniso > 1;
      n = 1;
      if (aniso) begin
        n0 = 1;
        for (int k = 1; k <= 15; k++) if (qmax - qmin > aniso_threshold[k]) n0++;
        n = (n0 < int'(d.max_aniso)) ? n0 : int'(d.max_aniso);
      end
      raw = (header.grad == CarTexGradLod) ? int'(header.lod[p]) : (qmax >>> 1) - probe_log[n];
      biased = raw + int'(d.lod_bias) + int'(header.lod_bias);
      lod = biased;
      if (lod < int'(d.min_lod)) lod = int'(d.min_lod);
      if (lod > int'(d.max_lod)) lod = int'(d.max_lod);

      ft          = '0;
      ft.req      = info;
      ft.req_last = pix.req_last;
      ft.pixel    = pix.pixel;
      ft.slot     = header.slot;
      ft.u        = u[p];
      ft.v        = v[p];
      ft.du       = x_major ? pix.dudx : pix.dudy;
      ft.dv       = x_major ? pix.dvdx : pix.dvdy;
      ft.probes   = 5'(n);
      if (lod <= 0) begin
        ft.filter = d.mag_filter;
        ft.probes = 5'd1;
      end else begin
        ft.filter = d.min_filter;
        if (d.mip == CarTexMipNearest) begin
          int nearest;
          nearest  = (lod + 128) >>> 8;
          ft.level = 4'((nearest > int'(d.levels_m1)) ? int'(d.levels_m1) : nearest);
        end else if (d.mip == CarTexMipLinear) begin
          int capped;
          capped        = (lod > 256 * int'(d.levels_m1)) ? 256 * int'(d.levels_m1) : lod;
          ft.level      = 4'(capped >>> 8);
          ft.level_frac = 8'(capped & 255);
          ft.two_levels = (capped & 255) != 0;
        end
      end
      exp_foot.push_back(ft);
      if (ft.probes > 5'd1) seen_aniso++;
      if (ft.two_levels) seen_two_levels++;
      if (lod <= 0) seen_magnify++;

      // T3: explicit gradients, W = 256, A = 16, Px = 16 + 2^-18, Py = 8
      if (header.tag == 16'hf003) begin
        t3_seen = 1;
        if (ft.probes != 5'd2 || lod != 768) begin
          $error("T3 reference: N = %0d and LOD = %0d, expected 2 and 768", ft.probes, lod);
        end
      end

      // Probes
      for (int k = 0; k < int'(ft.probes); k++) begin
        for (int level = 0; level < (ft.two_levels ? 2 : 1); level++) begin
          car_tex_probe_t pb;
          car_tex_fetch_t ff;
          logic [31:0] c;
          bit conflict_x, conflict_y;
          pb             = '0;
          pb.req         = info;
          pb.pixel_first = k == 0 && level == 0;
          pb.pixel_last  = k == int'(ft.probes) - 1 && level == (ft.two_levels ? 1 : 0);
          pb.req_last    = ft.req_last && pb.pixel_last;
          pb.pixel       = ft.pixel;
          pb.slot        = header.slot;
          if (ft.probes == 5'd1) begin
            pb.u = u[p];
            pb.v = v[p];
          end else begin
            c    = coef(int'(ft.probes), k);
            pb.u = fadd(u[p], fmul(c, ft.du));
            pb.v = fadd(v[p], fmul(c, ft.dv));
          end
          pb.probes = ft.probes;
          pb.filter = ft.filter;
          pb.level = ft.level + 4'(level);
          pb.level_weight = !ft.two_levels ? 9'd256 :
                            (level == 1) ? 9'(ft.level_frac) : 9'd256 - 9'(ft.level_frac);
          exp_probe.push_back(pb);

          ff = '0;
          ff.req = info;
          ff.req_last = pb.req_last;
          ff.pixel_first = pb.pixel_first;
          ff.pixel_last = pb.pixel_last;
          ff.pixel = pb.pixel;
          ff.slot = pb.slot;
          ff.level = pb.level;
          ff.frac_x = 8'(axis_model(
              pb.u,
              level_size(
                  width, int'(pb.level)
              ),
              d.wrap_u,
              pb.filter == CarTexFilterLinear,
              ff.x[0],
              ff.x[1],
              conflict_x
          ));
          ff.frac_y = 8'(axis_model(
              pb.v,
              level_size(
                  height, int'(pb.level)
              ),
              d.wrap_v,
              pb.filter == CarTexFilterLinear,
              ff.y[0],
              ff.y[1],
              conflict_y
          ));
          ff.conflict_x = conflict_x;
          ff.conflict_y = conflict_y;
          ff.probes = pb.probes;
          ff.level_weight = pb.level_weight;
          exp_fetch.push_back(ff);
          items++;
          if (conflict_x || conflict_y) seen_conflict++;
          if (ff.x[1].border || ff.y[0].border) seen_border++;

          // T1: repeat-edge sizes at the corners
          if (header.tag[15:8] == 8'he1) begin
            int w;
            int h;
            w = level_size(width, int'(pb.level));
            h = level_size(height, int'(pb.level));
            if ((w <= 4) == conflict_x || (h <= 4) == conflict_y) begin
              $error("T1 reference: %0dx%0d gives conflict marks %0d%0d", w, h, conflict_x,
                     conflict_y);
            end
            if (conflict_x && conflict_y) t1_conflicts++;
            if (!conflict_x && !conflict_y) t1_clean++;
          end
        end
      end
    end
    return items;
  endfunction

  // STIMULUS
  function automatic logic [31:0] random_special();
    unique case ($urandom_range(
        7
    ))
      0: return 32'h7fc0_0000 | ($urandom & 32'h003f_ffff) | ($urandom_range(1) << 31);
      1: return PosInf;
      2: return PosInf | 32'h8000_0000;
      3: return {1'($urandom), 8'd0, 23'($urandom | 1)};
      4: return 32'h8000_0000;
      5: return 32'h0000_0000;
      6: return {1'($urandom), MaxFinite[30:0]};
      default: return {1'($urandom), 8'($urandom_range(160, 140)), 23'($urandom)};
    endcase
  endfunction

  function automatic real random_real(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic logic [31:0] random_coord();
    int pick;
    pick = $urandom_range(99);
    if (pick < 6) return random_special();
    if (pick < 16) return to_f32(real'($urandom_range(4)) / 2.0 + random_real(-1.0e-3, 1.0e-3));
    if (pick < 22) return to_f32(random_real(-3.0e4, 3.0e4));
    return to_f32(random_real(-1.5, 2.5));
  endfunction

  function automatic logic [31:0] random_step();
    if ($urandom_range(99) < 4) return random_special();
    return to_f32((($urandom_range(1) != 0) ? -1.0 : 1.0) * (2.0 ** random_real(-16.0, 3.0)));
  endfunction

  function automatic car_lod_t random_lod(int spread);
    if ($urandom_range(19) == 0) return car_lod_t'($urandom);
    return car_lod_t'(int'($urandom_range(2 * spread)) - spread);
  endfunction

  task automatic randomize_descriptors();
    for (int s = 0; s < CarTexSlots; s++) begin
      car_tex_desc_t         d;
      int                    top;
      int                    dims[2];
      logic          [191:0] raw;
      raw = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      d = raw[$bits(car_tex_desc_t)-1:0];
      d.valid = $urandom_range(5) != 0;
      for (int a = 0; a < 2; a++) begin
        unique case ($urandom_range(
            9
        ))
          0, 1: dims[a] = $urandom_range(8, 1);
          2, 3, 4: dims[a] = $urandom_range(64, 9);
          5, 6: dims[a] = 1 << $urandom_range(14);
          default: dims[a] = $urandom_range(16384, 1);
        endcase
      end
      d.width_m1 = 14'(dims[0] - 1);
      d.height_m1 = 14'(dims[1] - 1);
      top = 0;
      while ((2 << top) <= ((dims[0] > dims[1]) ? dims[0] : dims[1])) top++;
      d.levels_m1 = 4'($urandom_range(top));
      d.mip       = car_tex_mip_e'($urandom_range(2));
      d.max_aniso = 5'($urandom_range(16, 1));
      d.lod_bias  = random_lod(512);
      d.min_lod   = ($urandom_range(9) == 0) ? '0 : random_lod(1024);
      d.max_lod   = car_lod_t'(int'($urandom_range(4096)) - 256);
      if ($urandom_range(9) == 0) d.max_lod = 16'sh7fff;
      desc[s] = d;
    end
  endtask

  // A request of the given mode; malformed packets take a random length
  task automatic make_request(car_tex_grad_e grad, int beats_count, logic [3:0] mask,
                              logic [2:0] slot, logic [15:0] tag);
    car_tex_req_user_t header;
    beat_t             beats  [$];
    logic [31:0] base_u, base_v, step[4];
    header.tag      = tag;
    header.lod_bias = random_lod(256);
    header.grad     = grad;
    header.mask     = mask;
    header.slot     = slot;
    for (int p = 0; p < 4; p++) header.lod[p] = random_lod(1536);
    base_u = random_coord();
    base_v = random_coord();
    for (int g = 0; g < 4; g++) step[g] = random_step();
    for (int b = 0; b < beats_count; b++) begin
      beat_t beat;
      beat.user  = (b == 0) ? CarTexReqUserW'(header) : CarTexReqUserW'({$urandom, $urandom,
                                                                       $urandom, $urandom});
      beat.last = b == beats_count - 1;
      beat.first = b == 0;
      for (int p = 0; p < 4; p++) begin
        if (b == 0) begin
          if ($urandom_range(9) == 0) begin
            beat.data[64*p+:32]    = random_coord();
            beat.data[64*p+32+:32] = random_coord();
          end else begin
            beat.data[64*p+:32] =
                fadd(fadd(base_u, (p & 1) ? step[0] : 32'd0), (p & 2) ? step[2] : 32'd0);
            beat.data[64*p+32+:32] =
                fadd(fadd(base_v, (p & 1) ? step[1] : 32'd0), (p & 2) ? step[3] : 32'd0);
          end
        end else begin
          beat.data[64*p+:32]    = random_step();
          beat.data[64*p+32+:32] = random_step();
        end
      end
      beats.push_back(beat);
    end
    begin
      int items;
      items = model_packet(beats);
      request_cost += (items > beats_count) ? items : beats_count;
      beats[beats_count-1].event_kind = packet_event;
    end
    foreach (beats[b]) packets.push_back(beats[b]);
  endtask

  task automatic random_request(logic [15:0] tag);
    car_tex_grad_e grad;
    int            beats_count;
    grad        = car_tex_grad_e'(($urandom_range(19) == 0) ? 3 : $urandom_range(2));
    beats_count = (grad == CarTexGradExplicit) ? 3 : 1;
    if ($urandom_range(11) == 0) beats_count = $urandom_range(6, 1);
    make_request(grad, beats_count, ($urandom_range(7) == 0) ? 4'd0 : 4'($urandom), 3'($urandom),
                 tag);
  endtask

  // DIRECTED REQUESTS
  task automatic directed_t3();
    car_tex_desc_t     d;
    car_tex_req_user_t header;
    beat_t             beats  [$];
    beat_t             beat;
    d            = '0;
    d.valid      = 1'b1;
    d.width_m1   = 14'd255;
    d.height_m1  = 14'd255;
    d.levels_m1  = 4'd8;
    d.mip        = CarTexMipLinear;
    d.min_filter = CarTexFilterLinear;
    d.mag_filter = CarTexFilterLinear;
    d.max_aniso  = 5'd16;
    d.min_lod    = 16'sh8000;
    d.max_lod    = 16'sh7fff;
    desc[0]      = d;
    header       = '0;
    header.tag   = 16'hf003;
    header.grad  = CarTexGradExplicit;
    header.mask  = 4'b0001;
    beat.user    = CarTexReqUserW'(header);
    beat.first   = 1;
    beat.last    = 0;
    beat.data    = {8{to_f32(0.3)}};
    beats.push_back(beat);
    beat.first = 0;
    beat.data = '0;
    beat.data[31:0] = to_f32((16.0 + 2.0 ** -18) / 256.0);
    beats.push_back(beat);
    beat.data = '0;
    beat.last = 1;
    beat.data[63:32] = to_f32(8.0 / 256.0);
    beats.push_back(beat);
    void'(model_packet(beats));
    beats[2].event_kind = packet_event;
    foreach (beats[b]) packets.push_back(beats[b]);
  endtask

  task automatic directed_t1(int slot, int width, int height, int level, logic [15:0] tag);
    car_tex_desc_t            d;
    car_tex_req_user_t        header;
    beat_t                    beat;
    beat_t                    beats  [$];
    logic              [31:0] high;
    d            = '0;
    d.valid      = 1'b1;
    d.width_m1   = 14'(width - 1);
    d.height_m1  = 14'(height - 1);
    d.levels_m1  = 4'(level);
    d.mip        = CarTexMipNearest;
    d.min_filter = CarTexFilterLinear;
    d.mag_filter = CarTexFilterLinear;
    d.max_aniso  = 5'd1;
    d.min_lod    = 16'sh8000;
    d.max_lod    = 16'sh7fff;
    desc[slot]   = d;
    high         = to_f32(1.0 - 2.0 ** -12);
    header       = '0;
    header.tag   = tag;
    header.grad  = CarTexGradLod;
    header.mask  = 4'b1111;
    header.slot  = 3'(slot);
    for (int p = 0; p < 4; p++) header.lod[p] = car_lod_t'(256 * level);
    beat.user  = CarTexReqUserW'(header);
    beat.first = 1;
    beat.last  = 1;
    for (int p = 0; p < 4; p++) begin
      beat.data[64*p+:32]    = (p & 1) ? high : 32'd0;
      beat.data[64*p+32+:32] = (p & 2) ? high : 32'd0;
    end
    beats.push_back(beat);
    void'(model_packet(beats));
    beats[0].event_kind = packet_event;
    packets.push_back(beats[0]);
  endtask

  // One explicit-gradient pixel on slot 7 whose axis logs differ by exactly the given amount. The
  // y axis is 16 texels long, so the LOD stays in minification and N shows.
  task automatic directed_difference(int difference, logic [15:0] tag);
    car_tex_req_user_t        header;
    beat_t                    beats  [$];
    beat_t                    beat;
    logic              [31:0] length;
    int                       tries;
    length = to_f32(2.0 ** (real'(difference + 2048) / 512.0));
    tries  = 0;
    while (lg(
        fmul(length, length)
    ) != difference + 2048 && tries < 16) begin
      length = (lg(fmul(length, length)) < difference + 2048) ? length + 1 : length - 1;
      tries++;
    end
    if (lg(fmul(length, length)) != difference + 2048) begin
      errors++;
      $error("no x length found for a log difference of %0d", difference);
    end
    header      = '0;
    header.tag  = tag;
    header.grad = CarTexGradExplicit;
    header.mask = 4'b0001;
    header.slot = 3'd7;
    beat.user   = CarTexReqUserW'(header);
    beat.first  = 1;
    beat.last   = 0;
    beat.data   = {8{to_f32(0.5)}};
    beats.push_back(beat);
    beat.first      = 0;
    beat.data       = '0;
    beat.data[31:0] = to_f32(to_real(length) / 256.0);
    beats.push_back(beat);
    beat.data       = '0;
    beat.last       = 1;
    beat.data[31:0] = to_f32(16.0 / 256.0);
    beats.push_back(beat);
    void'(model_packet(beats));
    beats[2].event_kind = packet_event;
    foreach (beats[b]) packets.push_back(beats[b]);
  endtask

  // Explicit LOD on slot 7, whose filters differ, at and around the magnification switch
  task automatic directed_lod(car_lod_t lod, logic [15:0] tag);
    car_tex_req_user_t header;
    beat_t             beats  [$];
    beat_t             beat;
    header      = '0;
    header.tag  = tag;
    header.grad = CarTexGradLod;
    header.mask = 4'b1111;
    header.slot = 3'd7;
    for (int p = 0; p < 4; p++) header.lod[p] = lod + car_lod_t'(p);
    beat.user  = CarTexReqUserW'(header);
    beat.first = 1;
    beat.last  = 1;
    beat.data  = {8{to_f32(0.25)}};
    beats.push_back(beat);
    void'(model_packet(beats));
    beats[0].event_kind = packet_event;
    packets.push_back(beats[0]);
  endtask

  task automatic directed_thresholds();
    car_tex_desc_t d;
    d            = '0;
    d.valid      = 1'b1;
    d.width_m1   = 14'd255;
    d.height_m1  = 14'd255;
    d.levels_m1  = 4'd8;
    d.mip        = CarTexMipLinear;
    d.min_filter = CarTexFilterLinear;
    d.mag_filter = CarTexFilterNearest;
    d.max_aniso  = 5'd16;
    d.min_lod    = 16'sh8000;
    d.max_lod    = 16'sh7fff;
    desc[7]      = d;
    for (int n = 1; n <= 15; n++) begin
      directed_difference(aniso_threshold[n], 16'(16'hd000 + 2 * n));
      directed_difference(aniso_threshold[n] + 1, 16'(16'hd001 + 2 * n));
    end
    directed_lod(-16'sd2, 16'hd100);
    directed_lod(16'sd254, 16'hd101);
  endtask

  // DRIVER
  int gap_percent = 0;
  int ready_percent = 100;
  bit hold_random = 0;
  int beats_accepted = 0;
  int first_accept_cycle = -1;
  int last_fetch_cycle = 0;
  int requests_open = 0;
  int errors = 0;
  bit hold_past = 0;
  int event_due[$];  // cycle by which an error pulse must come
  int event_kind[$];

  bit cur_first = 0;
  int cur_event = 0;

  // Beats are driven with nonblocking writes, so the monitors see the beat of this edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
      s_tdata  <= '0;
      s_tuser  <= '0;
      s_tlast  <= 1'b0;
    end else if (!s_tvalid || s_tready) begin
      if (packets.size() != 0 && int'($urandom_range(99)) >= gap_percent) begin
        beat_t beat;
        beat = packets.pop_front();
        s_tvalid  <= 1'b1;
        s_tdata   <= beat.data;
        s_tuser   <= beat.user;
        s_tlast   <= beat.last;
        cur_first <= beat.first;
        cur_event <= beat.event_kind;
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_random && $urandom_range(49) == 0) hold <= !hold;
    else if (!hold_random) hold <= 1'b0;
    fetch_ready <= int'($urandom_range(99)) < ready_percent;
  end

  // MONITORS
  task automatic mismatch(string link, logic [511:0] seen, logic [511:0] expected);
    errors++;
    if (errors <= MaxErrors) begin
      $error("%s item differs at cycle %0d\n  seen     %h\n  expected %h", link, cycle, seen,
             expected);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Requests accepted at earlier edges keep some unit busy in this cycle.
      if (requests_open > 0 && busy == '0) begin
        errors++;
        $error("no unit busy at cycle %0d with %0d requests open", cycle, requests_open);
      end
      if (s_tvalid && s_tready) begin
        beats_accepted++;
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
        if (cur_first) begin
          requests_open++;
          if (hold_past) begin
            errors++;
            $error("first beat accepted at cycle %0d after hold was high", cycle);
          end
        end
        if (s_tlast && cur_event != 0) begin
          event_due.push_back(cycle + EventLimit);
          event_kind.push_back(cur_event);
        end
      end
      if (pixel_valid && pixel_ready) begin
        compared[0]++;
        if (exp_pixel.size() == 0) mismatch("pixel", 512'(pixel), '1);
        else if (pixel !== exp_pixel[0]) mismatch("pixel", 512'(pixel), 512'(exp_pixel[0]));
        if (exp_pixel.size() != 0) void'(exp_pixel.pop_front());
      end
      if (foot_valid && foot_ready) begin
        compared[1]++;
        if (exp_foot.size() == 0) mismatch("foot", 512'(foot), '1);
        else if (foot !== exp_foot[0]) mismatch("foot", 512'(foot), 512'(exp_foot[0]));
        if (exp_foot.size() != 0) void'(exp_foot.pop_front());
      end
      if (probe_valid && probe_ready) begin
        compared[2]++;
        if (exp_probe.size() == 0) mismatch("probe", 512'(probe), '1);
        else if (probe !== exp_probe[0]) mismatch("probe", 512'(probe), 512'(exp_probe[0]));
        if (exp_probe.size() != 0) void'(exp_probe.pop_front());
      end
      if (fetch_valid && fetch_ready) begin
        compared[3]++;
        if (exp_fetch.size() == 0) mismatch("fetch", 512'(fetch), '1);
        else if (fetch !== exp_fetch[0]) mismatch("fetch", 512'(fetch), 512'(exp_fetch[0]));
        if (exp_fetch.size() != 0) void'(exp_fetch.pop_front());
        if (fetch.req_last) requests_open--;
        last_fetch_cycle = cycle;
      end
      if (malformed || invalid) begin
        if (event_kind.size() == 0 || (malformed && invalid) ||
            event_kind[0] != (malformed ? 1 : 2)) begin
          errors++;
          $error("unexpected error pulse at cycle %0d: malformed %0d invalid %0d", cycle,
                 malformed, invalid);
        end
        if (event_kind.size() != 0) begin
          void'(event_due.pop_front());
          void'(event_kind.pop_front());
        end
      end else if (event_due.size() != 0 && int'(cycle) > event_due[0]) begin
        errors++;
        $error("error pulse missing at cycle %0d", cycle);
        void'(event_due.pop_front());
        void'(event_kind.pop_front());
      end
      hold_past = hold;
    end
  end

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((packets.size() != 0 || s_tvalid || exp_fetch.size() != 0 || busy != '0) &&
           cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (EventLimit + 2) @(posedge clk);
    if (packets.size() != 0 || exp_fetch.size() != 0 || busy != '0) begin
      errors++;
      $error("no drain within %0d cycles: %0d beats, %0d fetch items left, busy %b", limit,
             packets.size(), exp_fetch.size(), busy);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $error("watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // TEST
  initial begin
    int measured;
    int bound;
    rst_n       = 1'b0;
    hold        = 1'b0;
    fetch_ready = 1'b1;
    desc        = '0;
    build_tables();

    // Reset and cycle 1
    repeat (4) begin
      @(negedge clk);
      if (s_tready !== 1'b0) begin
        errors++;
        $error("tready high in reset");
      end
    end
    rst_n = 1'b1;
    #1;
    if (s_tready !== 1'b0) begin
      errors++;
      $error("tready high in cycle 1");
    end
    @(negedge clk);
    if (s_tready !== 1'b1) begin
      errors++;
      $error("tready low in cycle 2");
    end

    // Directed cases, every slot committed first
    randomize_descriptors();
    directed_t3();
    directed_t1(1, 5, 5, 0, 16'he101);
    directed_t1(2, 20, 20, 0, 16'he102);
    directed_t1(3, 20, 20, 2, 16'he103);
    directed_t1(4, 25, 15, 0, 16'he104);
    directed_t1(5, 3, 3, 0, 16'he105);
    directed_t1(6, 4, 4, 0, 16'he106);
    directed_thresholds();
    drain(10000);
    if (!t3_seen || t1_conflicts != 16 || t1_clean != 8) begin
      errors++;
      $error("directed cases: T3 seen %0d, %0d corners with both marks, %0d without", t3_seen,
             t1_conflicts, t1_clean);
    end

    // Random requests under backpressure, gaps and holds
    for (int phase = 0; phase < 3; phase++) begin
      randomize_descriptors();
      gap_percent   = (phase == 0) ? 30 : 5;
      ready_percent = (phase == 1) ? 20 : 70;
      hold_random   = phase == 2;
      for (int r = 0; r < RandomRequests / 3; r++) random_request(16'(r));
      drain(Watchdog / 2);
    end
    hold_random = 0;

    // Rate: no gaps, no backpressure
    randomize_descriptors();
    gap_percent   = 0;
    ready_percent = 100;
    repeat (4) @(posedge clk);
    request_cost       = 0;
    first_accept_cycle = -1;
    for (int r = 0; r < RateRequests; r++) random_request(16'(r));
    drain(Watchdog / 2);
    measured = last_fetch_cycle - first_accept_cycle + 1;
    bound    = request_cost + RateSlack;
    $display("rate: %0d requests in %0d cycles, max(beats, items) sums to %0d", RateRequests,
             measured, request_cost);
    if (measured > bound) begin
      errors++;
      $error("rate: %0d cycles, above %0d", measured, bound);
    end

    if (event_due.size() != 0) begin
      errors++;
      $error("%0d error pulses missing at the end", event_due.size());
    end
    if (undecided != 0) begin
      errors++;
      $error("%0d reference logs were within the guard of a threshold", undecided);
    end
    $display("compared %0d pixel, %0d foot, %0d probe and %0d fetch items", compared[0],
             compared[1], compared[2], compared[3]);
    $display(
        "markers %0d, anisotropic %0d, two levels %0d, magnified %0d, conflicts %0d, border %0d",
        seen_marker, seen_aniso, seen_two_levels, seen_magnify, seen_conflict, seen_border);
    if (seen_marker == 0 || seen_aniso == 0 || seen_two_levels == 0 || seen_magnify == 0 ||
        seen_conflict == 0 || seen_border == 0) begin
      errors++;
      $error("the stimulus missed a case");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d beats", beats_accepted);
    $display("TEST PASSED");
    $finish;
  end

endmodule
