// COVER POINTS
int unsigned cov_passes2;       // probes with two passes at a repeat edge
int unsigned cov_passes4;
int unsigned cov_two_levels;    // pixels on two levels
int unsigned cov_border;        // probes with a border texel
int unsigned cov_aniso[17];     // pixels by N
int unsigned cov_format[8];     // active pixels by format
int unsigned cov_srgb;
int unsigned cov_mode[4];       // requests by mode
int unsigned cov_wrap[4];       // probes by wrap mode of u
int unsigned cov_mag;
int unsigned cov_min;
int unsigned cov_malformed;
int unsigned cov_invalid;
int unsigned cov_err_certain;   // pixels with a certain memory error
int unsigned cov_clamp_min;     // pixels whose LOD is the minimum LOD
int unsigned cov_clamp_max;
int unsigned cov_nearest;

function automatic void cover_response(car_tex_expect e);
  car_tex_ref_rsp rsp = e.rsp;
  cov_mode[e.req.mode()]++;
  if (rsp.malformed()) cov_malformed++;
  if (rsp.invalid()) cov_invalid++;
  if (rsp.desc == null) return;
  for (int p = 0; p < 4; p++) begin
    car_tex_ref_pixel px = rsp.pixel[p];
    if (!px.active) continue;
    cov_format[rsp.desc.format]++;
    if (rsp.desc.srgb) cov_srgb++;
    if (px.level_count == 2) cov_two_levels++;
    cov_aniso[px.probes_n]++;
    if (px.lod <= 0) cov_mag++;
    else cov_min++;
    if (!px.linear) cov_nearest++;
    if (px.err_certain) cov_err_certain++;
    if (px.lod == rsp.desc.min_lod && rsp.desc.min_lod > -32768) cov_clamp_min++;
    if (px.lod == rsp.desc.max_lod && rsp.desc.max_lod < 32767) cov_clamp_max++;
    foreach (px.probe[i]) begin
      cov_wrap[rsp.desc.wrap[0]]++;
      if (px.probe[i].passes == 2) cov_passes2++;
      if (px.probe[i].passes == 4) cov_passes4++;
      if (px.probe[i].border_x[0] || px.probe[i].border_x[1] || px.probe[i].border_y[0] || px.probe[i].border_y[1]) begin
        cov_border++;
      end
    end
  end
endfunction

function automatic void goal(bit reached, string what);
  if (!reached) tex_fail($sformatf("test %s did not reach its case: %s", test_name, what));
endfunction

// STAGING HELPERS
// Word 7 is written with random data, which it must ignore
task automatic load_desc(int slot, car_tex_ref_desc d);
  for (int k = 0; k < 8; k++) apb_write(RegDesc + 12'(32 * slot + 4 * k), k == 7 ? rng.u32() : d.words[k]);
endtask

task automatic commit();
  apb_write(RegCtrl, rng.chance(50) ? 32'h1 : 32'h3 | (rng.u32() & 32'hffff_fffc));
endtask

task automatic invalidate();
  apb_write(RegCtrl, 32'h2 | (rng.u32() & 32'hffff_fffc));
endtask

task automatic wait_maintenance(longint limit = 400_000);
  logic [31:0] status;
  longint      start = cycle;
  do begin
    wait_cycles(20);
    apb_read(RegStatus, status);
  end while (status[1] && cycle - start < limit);
  if (status[1]) tex_fail("maintenance sequence never ended");
endtask

// Requests answered and the input idle. The state is sampled at the falling edge, after the
// driver's update, because a beat that it has just popped is on the wire but not yet accepted.
function automatic bit requests_open();
  return shader.beats.size() > 0 || s_axis_tvalid_i === 1'b1 || pkt != null || expect_q.size() > 0;
endfunction

task automatic wait_answered(longint limit = 400_000);
  longint start = cycle;
  @(negedge clk_i);
  while (requests_open() && cycle - start < limit) @(negedge clk_i);
  if (requests_open()) begin
    tex_fail($sformatf("requests still unanswered: %0d beats unsent, %0d responses due", shader.beats.size(),
                       expect_q.size()));
  end
  @(posedge clk_i);
endtask

// Faults planted while requests are in flight
// A fill that an accepted request waits for can take the new fault, so each request in flight is
// predicted again and its pixels that now read a faulted block may carry the error bit.
function automatic void faults_planted();
  foreach (expect_q[i]) begin
    car_tex_ref_rsp again = model.predict(expect_q[i].req, expect_q[i].set);
    bit [3:0]       late = (again.maybe_err | again.user[23:20]) & ~expect_q[i].rsp.maybe_err &
                           ~expect_q[i].rsp.user[23:20];
    expect_q[i].rsp.maybe_err |= late;
    expect_q[i].maybe_late    |= late;
  end
endfunction

function automatic void plant_once(longint beat_addr, logic [1:0] resp);
  model.mem.add_once(beat_addr, resp);
  faults_planted();
endfunction

function automatic void plant_fault(longint beat_addr, logic [1:0] resp);
  model.mem.add_fault(beat_addr, resp);
  faults_planted();
endfunction

// SLOT_OK while a commit runs: the old set's bits, zero from the copy to the end of the check,
// then the new set's bits, each for any number of reads and in that order
int unsigned slot_ok_commits;
int unsigned slot_ok_zero_seen;

task automatic watch_commit(logic [7:0] old_valid, longint limit = 400_000);
  logic [7:0]  phase_value[3];
  logic [31:0] value;
  logic [31:0] status;
  int          phase = 0;
  int          next;
  bit          zero_seen = 1'b0;
  longint      start = cycle;
  phase_value = '{old_valid, 8'h00, model.committed.valid};
  slot_ok_commits++;
  do begin
    apb_read(RegSlotOk, value);
    next = phase;
    while (next < 3 && value !== {24'd0, phase_value[next]}) next++;
    if (next == 3) begin
      tex_fail($sformatf("SLOT_OK 0x%02h during a commit from 0x%02h to 0x%02h, after phase %0d", value,
                         old_valid, phase_value[2], phase));
    end else begin
      if (next == 1 && old_valid != 0 && phase_value[2] != 0) zero_seen = 1'b1;
      phase = next;
    end
    apb_read(RegStatus, status);
  end while (status[1] && cycle - start < limit);
  if (status[1]) tex_fail("maintenance sequence never ended");
  if (zero_seen) slot_ok_zero_seen++;
endtask

car_tex_ref_desc slot_desc[8];

task automatic load_slots(int count, int max_size = 1024);
  for (int s = 0; s < count; s++) begin
    slot_desc[s] = random_desc(alloc, max_size);
    load_desc(s, slot_desc[s]);
  end
endtask

// Every level filled with random bytes, so that rewriting it changes its colors
function automatic void fill_texture(car_tex_ref_desc d);
  for (longint a = d.base; a < d.end_addr(); a++) model.mem.write_byte(a, 8'(rng.u32()));
endfunction

// QUAD GENERATORS
// An affine quad on a texture: a footprint of `size` texels a pixel along its major axis and
// size / ratio along the other, at a random angle, anywhere in [-0.5, 1.5]
function automatic car_tex_quad quad_on(int slot, car_tex_ref_desc d, int mode, real size, real ratio = 1.0);
  car_tex_quad q = new(slot, mode);
  real         angle = rng.uniform(0.0, 6.2831853);
  real         minor = size / ratio;
  real         ux = size * $cos(angle) / real'(d.width);
  real         vx = size * $sin(angle) / real'(d.height);
  real         uy = -minor * $sin(angle) / real'(d.width);
  real         vy = minor * $cos(angle) / real'(d.height);
  real         t;
  if (rng.chance(50)) begin
    t  = ux;
    ux = uy;
    uy = t;
    t  = vx;
    vx = vy;
    vy = t;
  end
  q.affine(rng.uniform(-0.5, 1.5), rng.uniform(-0.5, 1.5), ux, vx, uy, vy);
  if (rng.chance(25)) q.mask = 4'(rng.range(0, 15));
  if (rng.chance(20)) q.bias = rng.range(-512, 512);
  for (int p = 0; p < 4; p++) q.lod[p] = int'(256.0 * $ln(size) / $ln(2.0)) + rng.range(-300, 300);
  return q;
endfunction

function automatic int random_mode();
  case (rng.range(0, 9))
    0, 1, 2: return ModeGrad;
    3, 4: return ModeLod;
    default: return ModeImplicit;
  endcase
endfunction

function automatic real log_uniform(real low_log2, real high_log2);
  return 2.0 ** rng.uniform(low_log2, high_log2);
endfunction

// BASIC TESTS
// smoke: one mipmapped RGBA8 texture, trilinear, implicit requests of about one texel a pixel
task automatic test_smoke();
  car_tex_ref_desc d = make_desc(alloc, 64, 64, FmtRgba8, 7);
  d.wrap       = '{WrapRepeat, WrapRepeat};
  d.mag_linear = 1'b1;
  d.min_linear = 1'b1;
  d.mip        = MipLinear;
  d.aniso      = 1;
  d.lod_bias   = 0;
  d.min_lod    = -32768;
  d.max_lod    = 32767;
  d.srgb       = 1'b0;
  d.encode();
  load_desc(0, d);
  commit();
  for (int i = 0; i < scaled(200); i++) shader.push(quad_on(0, d, ModeImplicit, log_uniform(-2.0, 3.0)));
endtask

// magnify and minify: random textures on all slots, footprints below and above one texel
task automatic test_scale(real low_log2, real high_log2);
  load_slots(8, 512);
  commit();
  for (int i = 0; i < scaled(400); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(low_log2, high_log2), log_uniform(0.0, 2.0)));
  end
endtask

// floor: a perspective floor seen at grazing angles, implicit requests, anisotropy 16
task automatic test_floor();
  car_tex_ref_desc d = make_desc(alloc, 256, 256, FmtRgba8, 9);
  real yaw = rng.uniform(0.0, 6.2831853);
  d.wrap       = '{WrapRepeat, WrapRepeat};
  d.min_linear = 1'b1;
  d.mag_linear = 1'b1;
  d.mip        = MipLinear;
  d.aniso      = 16;
  d.lod_bias   = 0;
  d.min_lod    = -32768;
  d.max_lod    = 32767;
  d.encode();
  load_desc(2, d);
  commit();
  for (int i = 0; i < scaled(300); i++) begin
    car_tex_quad q = new(2, ModeImplicit);
    int  qx = rng.range(-32, 31);
    real horizon = rng.uniform(0.02, 40.0);   // pixels from the horizon to the quad's top row
    for (int p = 0; p < 4; p++) begin
      real x = 2.0 * qx + (p & 1);
      real y = horizon + (p >> 1);
      real depth = 64.0 / y;
      real side = x * depth / 64.0;
      q.u[p] = fp((side * $cos(yaw) - depth * $sin(yaw)) / 4.0);
      q.v[p] = fp((side * $sin(yaw) + depth * $cos(yaw)) / 4.0);
    end
    if (rng.chance(20)) q.mask = 4'(rng.range(1, 15));
    shader.push(q);
  end
endtask

// rotated: quads at every angle, and thin slivers that cover one or two pixels of a quad
task automatic test_rotated();
  load_slots(4, 256);
  commit();
  for (int i = 0; i < scaled(400); i++) begin
    int          s = rng.range(0, 3);
    car_tex_quad q = quad_on(s, slot_desc[s], rng.chance(70) ? ModeImplicit : ModeGrad, log_uniform(-3.0, 5.0),
                             log_uniform(0.0, 4.0));
    if (rng.chance(50)) begin
      real nx = rng.uniform(-1.0, 1.0);
      real ny = rng.uniform(-1.0, 1.0);
      real c = rng.uniform(-1.0, 1.0);
      q.mask = '0;
      for (int p = 0; p < 4; p++) begin
        real side = nx * (p & 1) + ny * (p >> 1) + c;
        if (side > -0.3 && side < 0.3) q.mask[p] = 1'b1;
      end
    end
    shader.push(q);
  end
endtask

// formats: every format, RGBA8 with and without sRGB, each filter
task automatic test_formats();
  for (int f = 0; f < 7; f++) begin
    int format = f < 6 ? f : FmtRgba8;
    slot_desc[f] = make_desc(alloc, rng.range(1, 96), rng.range(1, 96), format);
    slot_desc[f].srgb = f == 0 ? 1'b0 : f == 6;
    slot_desc[f].encode();
    load_desc(f, slot_desc[f]);
  end
  commit();
  for (int i = 0; i < scaled(500); i++) begin
    int s = rng.range(0, 6);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 4.0), log_uniform(0.0, 2.0)));
  end
endtask

// sizes: every width and height from 1 to 5, every wrap mode, every level
task automatic test_sizes();
  for (int round = 0; round < 4; round++) begin
    for (int s = 0; s < 8; s++) begin
      int k = (round * 8 + s) % 25;
      slot_desc[s] = make_desc(alloc, 1 + k % 5, 1 + k / 5, rng.range(0, 5), 0);
      if (s < 4) begin
        slot_desc[s].wrap       = '{WrapRepeat, WrapRepeat};
        slot_desc[s].mag_linear = 1'b1;
        slot_desc[s].encode();
      end
      load_desc(s, slot_desc[s]);
    end
    commit();
    for (int s = 0; s < 8; s++) begin
      for (int corner = 0; corner < 4; corner++) begin
        car_tex_quad q = new(s, ModeLod);
        q.affine(real'(corner & 1), real'(corner >> 1), 0.0, 0.0, 0.0, 0.0);
        for (int p = 0; p < 4; p++) q.lod[p] = -256;
        shader.push(q);
      end
    end
    for (int i = 0; i < scaled(120); i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 3.0), log_uniform(0.0, 1.0)));
    end
    wait_answered();
  end
endtask

// EDGES, WRAPS AND BORDERS
// A coordinate on or near an edge of a level of `size` texels
function automatic real edge_coord(int size);
  real texel = 1.0 / real'(size);
  case (rng.range(0, 9))
    0: return 0.0;
    1: return 1.0;
    2: return 0.5 * texel;
    3: return 1.0 - 0.5 * texel;
    4: return -rng.uniform(0.0, 2.0 * texel);
    5: return 1.0 + rng.uniform(0.0, 2.0 * texel);
    6: return rng.uniform(-2.0 * texel, 2.0 * texel);
    7: return 1.0 + rng.uniform(-2.0 * texel, 2.0 * texel);
    8: return real'(rng.range(-3, 3));
    default: return rng.uniform(-1.5, 2.5);
  endcase
endfunction

// wrap_edges: odd and even sizes with each wrap mode at every edge and corner, on level 0 and
// on smaller levels, including the repeat levels 5x5, 20x20 and 25x15 at all four corners
task automatic test_wrap_edges();
  int sizes[12][2] = '{'{5, 5}, '{20, 20}, '{25, 15}, '{3, 3}, '{4, 4}, '{1, 1}, '{2, 2}, '{7, 9}, '{8, 8},
                       '{12, 17}, '{13, 6}, '{40, 80}};
  for (int group = 0; group < 12; group += 4) begin
    for (int s = 0; s < 8; s++) begin
      int              z = group + s % 4;
      car_tex_ref_desc d = make_desc(alloc, sizes[z][0], sizes[z][1], rng.range(0, 5), 0);
      d.levels     = d.max_levels();
      d.wrap[0]    = s < 4 ? WrapRepeat : rng.range(0, 3);
      d.wrap[1]    = s < 4 ? WrapRepeat : rng.range(0, 3);
      d.mag_linear = 1'b1;
      d.min_linear = 1'b1;
      d.mip        = MipNearest;
      d.lod_bias   = 0;
      d.min_lod    = -32768;
      d.max_lod    = 32767;
      d.aniso      = 1;
      d.encode();
      slot_desc[s] = d;
      load_desc(s, d);
    end
    commit();

    // The four corners of level 0 and each level, exactly, then near every edge
    for (int s = 0; s < 8; s++) begin
      for (int level = 0; level < slot_desc[s].levels; level++) begin
        for (int corner = 0; corner < 4; corner++) begin
          car_tex_quad q = new(s, ModeLod);
          for (int p = 0; p < 4; p++) begin
            q.u[p]   = fp(real'(corner & 1));
            q.v[p]   = fp(real'(corner >> 1));
            q.lod[p] = level == 0 ? -256 : 256 * level;
          end
          shader.push(q);
        end
      end
    end
    for (int i = 0; i < scaled(300); i++) begin
      int              s = rng.range(0, 7);
      car_tex_ref_desc d = slot_desc[s];
      int              level = rng.range(0, d.levels - 1);
      car_tex_quad     q = new(s, ModeLod);
      for (int p = 0; p < 4; p++) begin
        q.u[p]   = fp(edge_coord(d.level_w[level]));
        q.v[p]   = fp(edge_coord(d.level_h[level]));
        q.lod[p] = level == 0 ? rng.range(-1024, 0) : 256 * level + rng.range(-127, 127);
      end
      q.mask = rng.chance(80) ? 4'hf : 4'(rng.range(0, 15));
      shader.push(q);
    end
    wait_answered();
  end
endtask

// border: clamp to border on both axes with random border colors, sRGB ones included
task automatic test_border();
  for (int s = 0; s < 8; s++) begin
    slot_desc[s] = make_desc(alloc, rng.range(1, 64), rng.range(1, 64), s < 2 ? FmtRgba8 : rng.range(0, 5));
    slot_desc[s].wrap[0] = s == 7 ? WrapEdge : WrapBorder;
    slot_desc[s].wrap[1] = s == 6 ? WrapMirror : WrapBorder;
    slot_desc[s].srgb    = s == 0;
    slot_desc[s].encode();
    load_desc(s, slot_desc[s]);
  end
  commit();
  for (int i = 0; i < scaled(400); i++) begin
    int          s = rng.range(0, 7);
    car_tex_quad q = quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 3.0), log_uniform(0.0, 2.0));
    if (rng.chance(50)) begin
      for (int p = 0; p < 4; p++) begin
        q.u[p] = fp(edge_coord(slot_desc[s].width));
        q.v[p] = fp(edge_coord(slot_desc[s].height));
      end
    end
    shader.push(q);
  end
endtask

// LOD
// lod_bias: descriptor and request biases, minimum and maximum LOD, a minimum above the maximum
task automatic test_lod_bias();
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < 8; s++) begin
      car_tex_ref_desc d = make_desc(alloc, 1 << rng.range(2, 9), 1 << rng.range(2, 9), rng.range(0, 5), 0);
      d.mip      = rng.range(1, 2);
      d.lod_bias = rng.range(-2048, 2048);
      d.min_lod  = rng.range(-1024, 2048);
      d.max_lod  = s == 7 ? d.min_lod - rng.range(1, 512) : d.min_lod + rng.range(0, 2048);
      if (s == 0) begin
        d.min_lod = -32768;
        d.max_lod = 32767;
      end
      d.encode();
      slot_desc[s] = d;
      load_desc(s, d);
    end
    commit();
    for (int i = 0; i < scaled(150); i++) begin
      int          s = rng.range(0, 7);
      car_tex_quad q = quad_on(s, slot_desc[s], random_mode(), log_uniform(-4.0, 8.0), log_uniform(0.0, 3.0));
      q.bias = rng.chance(20) ? rng.range(-32768, 32767) : rng.range(-1024, 1024);
      shader.push(q);
    end
    wait_answered();
  end
endtask

// grad_modes: the same quads sent in all three modes
task automatic test_grad_modes();
  load_slots(8, 512);
  commit();
  for (int i = 0; i < scaled(200); i++) begin
    int          s = rng.range(0, 7);
    car_tex_quad q = quad_on(s, slot_desc[s], ModeImplicit, log_uniform(-3.0, 6.0), log_uniform(0.0, 3.0));
    for (int m = 0; m < 3; m++) begin
      q.mode = m;
      q.tag  = 16'(rng.u32());
      shader.push(q);
    end
  end
endtask

// aniso: every maximum anisotropy from 1 to 16 against footprints of ratio 1 to 64
task automatic test_aniso();
  for (int round = 0; round < 2; round++) begin
    for (int s = 0; s < 8; s++) begin
      car_tex_ref_desc d = make_desc(alloc, 1 << rng.range(4, 10), 1 << rng.range(4, 10), rng.range(0, 5), 0);
      d.aniso      = 8 * round + s + 1;
      d.min_linear = 1'b1;
      d.mip        = rng.chance(70) ? MipLinear : rng.range(0, 1);
      d.lod_bias   = 0;
      d.min_lod    = -32768;
      d.max_lod    = 32767;
      d.encode();
      slot_desc[s] = d;
      load_desc(s, d);
    end
    commit();

    // Ratios just above each probe count's threshold, minified so that N stays
    for (int i = 0; i < scaled(10); i++) begin
      for (int s = 0; s < 8; s++) begin
        for (int n = 1; n <= 17; n++) begin
          real ratio = real'(n) * rng.uniform(1.001, 1.1);
          shader.push(quad_on(s, slot_desc[s], rng.chance(50) ? ModeGrad : ModeImplicit,
                              ratio * log_uniform(1.0, 4.0), ratio));
        end
      end
    end
    for (int i = 0; i < scaled(100); i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], rng.chance(50) ? ModeGrad : ModeImplicit, log_uniform(0.0, 7.0),
                          log_uniform(0.0, 6.0)));
    end
    wait_answered();
  end
endtask

// thrash: eight large textures on one set, scattered small footprints, many more blocks than lines
task automatic test_thrash();
  for (int s = 0; s < 8; s++) begin
    slot_desc[s] = make_desc(alloc, 1 << rng.range(9, 12), 1 << rng.range(9, 12), rng.range(0, 5), 0);
    load_desc(s, slot_desc[s]);
  end
  commit();
  for (int i = 0; i < scaled(600); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-1.0, 2.0), log_uniform(0.0, 2.0)));
  end
endtask

// ERROR RESPONSES
// malformed: every wrong length of every mode, mode 3, and addressed to invalid slots too
task automatic test_malformed();
  load_slots(6, 128);
  commit();
  for (int round = 0; round < scaled(8); round++) begin
    for (int mode = 0; mode < 4; mode++) begin
      for (int beats = 1; beats <= 6; beats++) begin
        int          s = rng.range(0, 7);
        car_tex_quad q = quad_on(s, slot_desc[s % 6], mode == 3 ? ModeImplicit : mode, log_uniform(-2.0, 4.0));
        q.mode  = mode;
        q.beats = beats;
        shader.push(q);
        if (rng.chance(50)) shader.push(quad_on(s % 6, slot_desc[s % 6], random_mode(), log_uniform(-2.0, 4.0)));
      end
    end
  end
endtask

// invalid_slot: requests before any commit, to disabled, failing and never written slots
task automatic test_invalid_slot();
  for (int i = 0; i < scaled(40); i++) shader.push(quad_on(rng.range(0, 7), random_desc(alloc, 64), random_mode(), 1.0));
  wait_answered();
  load_slots(4, 128);
  slot_desc[4] = random_desc(alloc, 64);
  slot_desc[4].enable = 1'b0;
  slot_desc[4].encode();
  load_desc(4, slot_desc[4]);
  slot_desc[5] = random_desc(alloc, 64);
  slot_desc[5].aniso = 0;
  slot_desc[5].encode();
  load_desc(5, slot_desc[5]);
  commit();
  for (int i = 0; i < scaled(300); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, s < 6 ? slot_desc[s] : slot_desc[0], random_mode(), log_uniform(-2.0, 4.0)));
  end
  wait_answered();

  // Slot 0 disabled by a second commit
  slot_desc[0].enable = 1'b0;
  slot_desc[0].encode();
  apb_write(RegDesc + 12'd12, slot_desc[0].words[3]);
  commit();
  for (int i = 0; i < scaled(100); i++) begin
    int s = rng.range(0, 3);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-2.0, 4.0)));
  end
endtask

// desc_check: a descriptor failing each commit check, one ending exactly at 2^40 that passes and
// one 64 bytes above it that fails, then a commit that clears DESC_ERR
task automatic test_desc_check();
  car_tex_ref_desc d;
  logic [7:0]      old_valid;
  for (int kind = 0; kind < 17; kind++) begin
    for (int s = 0; s < 8; s++) begin
      d = random_desc(alloc, 128);
      if (s == kind % 8) begin
        case (kind)
          0: d.width = 0;
          1: d.height = 0;
          2: d.width = 16385 + rng.range(0, 16382);
          3: d.height = 16385 + rng.range(0, 16382);
          4: d.format = rng.range(6, 7);
          5: begin
            d.format = rng.range(1, 5);
            d.srgb   = 1'b1;
          end
          6: d.mip = 3;
          7: d.levels = 0;
          8: d.levels = d.max_levels() + rng.range(1, 15 - d.max_levels() < 1 ? 1 : 15 - d.max_levels());
          9: d.aniso = 0;
          10: d.aniso = rng.range(17, 31);
          11: d.base = d.base + 64'(rng.range(1, 63));
          12: begin
            d.width  = 4096;
            d.height = 4096;
            d.format = FmtRgba8;
            d.srgb   = 1'b0;
            d.levels = 1;
            d.encode();
            d.base   = (64'sd1 << 40) - 64 * d.offset[1] + 64 * rng.range(1, 64);
          end
          13: begin
            d.width  = 1;
            d.height = 1;
            d.levels = 1;
            d.format = FmtR8;
            d.srgb   = 1'b0;
            d.base   = (64'sd1 << 40) - 64;
          end
          14: begin
            d.width  = 4;
            d.height = 8;
            d.levels = 1;
            d.format = FmtRgba8;
            d.srgb   = 1'b0;
            d.base   = (64'sd1 << 40) - 64;
          end
          15: d.levels = 15;
          default: d.enable = 1'b0;
        endcase
        d.encode();
      end
      slot_desc[s] = d;
      load_desc(s, d);
    end
    old_valid = model.committed.valid;
    commit();
    watch_commit(old_valid);
    check_reg(RegDescErr, {24'd0, model.committed.desc_err}, $sformatf("DESC_ERR after check %0d", kind));
    check_reg(RegSlotOk, {24'd0, model.committed.valid}, $sformatf("SLOT_OK after check %0d", kind));
    check_reg(RegErr, {28'd0, err_expected()}, $sformatf("ERR after check %0d", kind));
    if (kind == 13) goal(model.committed.valid[kind % 8], "a texture ending exactly at 2^40 passes");
    else if (kind < 15) goal(model.committed.desc_err[kind % 8], $sformatf("check %0d fails", kind));
    for (int i = 0; i < scaled(20); i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-2.0, 4.0)));
    end
    wait_answered();
    wait_cycles(70);
    if (rng.chance(50)) apb_write(RegErr, 32'hf);
  end

  // A set with every descriptor valid clears DESC_ERR and SLOT_OK shows all eight
  load_slots(8, 64);
  old_valid = model.committed.valid;
  commit();
  watch_commit(old_valid);
  check_reg(RegDescErr, 32'h0, "DESC_ERR after a clean commit");
  check_reg(RegSlotOk, 32'hff, "SLOT_OK after a clean commit");
endtask

// Blocks that a quad reads on level 0 of a texture, as burst addresses
function automatic void quad_reads(car_tex_quad q, car_tex_ref_set set, ref longint reads[$]);
  car_tex_ref_req req = new();
  car_tex_ref_rsp rsp;
  req.user = shader.header(q);
  req.beats.push_back('0);
  for (int p = 0; p < 4; p++) req.beats[0][64*p +: 64] = {q.v[p], q.u[p]};
  if (q.mode == ModeGrad) begin
    req.beats.push_back('0);
    req.beats.push_back('0);
    for (int p = 0; p < 4; p++) begin
      req.beats[1][64*p +: 64] = {q.dvdx[p], q.dudx[p]};
      req.beats[2][64*p +: 64] = {q.dvdy[p], q.dudy[p]};
    end
  end
  rsp = model.predict(req, set);
  foreach (rsp.reads[addr]) reads.push_back(addr);
endfunction

// read_errors: persistent error responses on the first or second beat of a line, and lines that
// several waiting probes share; every pixel reading such a block must carry the error bit
task automatic test_read_errors();
  longint reads[$];
  load_slots(8, 128);
  for (int s = 0; s < 3; s++) begin
    slot_desc[s] = make_desc(alloc, 32, 32, s == 0 ? FmtRgba8 : s == 1 ? FmtRgb565 : FmtR8, 1);
    slot_desc[s].wrap = '{WrapRepeat, WrapRepeat};
    slot_desc[s].encode();
    load_desc(s, slot_desc[s]);
  end
  for (int s = 0; s < 3; s++) begin
    car_tex_ref_desc d = slot_desc[s];
    for (int i = 0; i < 6; i++) begin
      longint read = d.read_addr(d.block_addr(0, rng.range(0, d.blocks_x[0] - 1), rng.range(0, d.blocks_y[0] - 1)));
      int     beat = d.read_beats() == 2 && rng.chance(50) ? 1 : 0;
      plant_fault(read + 32 * beat, rng.chance(50) ? 2'b10 : 2'b11);
    end
  end
  commit();

  // Many quads on one faulted block at once, so that their probes wait for one fill
  for (int round = 0; round < scaled(12); round++) begin
    int          s = rng.range(0, 2);
    car_tex_quad base = quad_on(s, slot_desc[s], ModeImplicit, 0.5);
    for (int k = 0; k < 8; k++) begin
      car_tex_quad q = quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 0.0));
      for (int p = 0; p < 4; p++) begin
        q.u[p] = base.u[p];
        q.v[p] = base.v[p];
      end
      shader.push(q);
    end
  end
  for (int i = 0; i < scaled(400); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 2.0), log_uniform(0.0, 2.0)));
  end
endtask

// read_error_once: an error response on the next read of a block only; the pixels that share the
// failed fill depend on timing, and each gets either its color or the error bit and zero
task automatic test_read_error_once();
  load_slots(8, 64);
  commit();
  for (int round = 0; round < scaled(10); round++) begin
    wait_answered();
    for (int i = 0; i < 6; i++) begin
      int              s = rng.range(0, 7);
      car_tex_ref_desc d = slot_desc[s];
      int              level = rng.range(0, d.levels - 1);
      longint          read = d.read_addr(d.block_addr(level, rng.range(0, d.blocks_x[level] - 1),
                                                       rng.range(0, d.blocks_y[level] - 1)));
      plant_once(read + (d.read_beats() == 2 && rng.chance(50) ? 32 : 0), 2'b10);
    end
    invalidate();
    for (int i = 0; i < scaled(60); i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-2.0, 3.0), log_uniform(0.0, 2.0)));
    end
  end
endtask

// nan_inf: NaN, infinite, denormal and huge coordinates and gradients in every mode
task automatic test_nan_inf();
  load_slots(8, 512);
  commit();
  for (int i = 0; i < scaled(600); i++) begin
    int          s = rng.range(0, 7);
    car_tex_quad q = quad_on(s, slot_desc[s], random_mode(), log_uniform(-3.0, 6.0), log_uniform(0.0, 3.0));
    for (int p = 0; p < 4; p++) begin
      if (rng.chance(30)) q.u[p] = fp_special();
      if (rng.chance(30)) q.v[p] = fp_special();
      if (rng.chance(20)) q.dudx[p] = fp_special();
      if (rng.chance(20)) q.dvdx[p] = fp_special();
      if (rng.chance(20)) q.dudy[p] = fp_special();
      if (rng.chance(20)) q.dvdy[p] = fp_special();
      if (rng.chance(10)) q.dudx[p] = 32'h0;
    end
    shader.push(q);
  end
endtask

// MAINTENANCE
// Requests that keep misses outstanding on a large texture
task automatic push_misses(int slot, int count);
  for (int i = 0; i < count; i++) shader.push(quad_on(slot, slot_desc[slot], ModeGrad, log_uniform(0.0, 3.0)));
endtask

// commit_inflight: a texture rewritten in memory and then committed or invalidated, with other
// requests in flight and misses outstanding, is never read from a line fetched before
task automatic test_commit_inflight();
  logic [31:0] status;
  slot_desc[0] = make_desc(alloc, 16, 16, rng.range(0, 5), 0);
  slot_desc[1] = make_desc(alloc, 2048, 2048, FmtRgba8, 1);
  load_desc(0, slot_desc[0]);
  load_desc(1, slot_desc[1]);
  fill_texture(slot_desc[0]);
  commit();
  for (int round = 0; round < scaled(8); round++) begin
    // Lines of the small texture resident, then misses outstanding on the large one
    for (int i = 0; i < 30; i++) shader.push(quad_on(0, slot_desc[0], random_mode(), log_uniform(-2.0, 1.0)));
    wait_answered();
    push_misses(1, 40);
    wait_cycles(rng.range(5, 60));
    fill_texture(slot_desc[0]);
    sink_hold = rng.chance(50);
    if (round % 2 == 0) begin
      commit();
    end else begin
      invalidate();
    end
    apb_read(RegStatus, status);
    if (sink_hold && status[2:1] != 2'b11) tex_fail($sformatf("STATUS 0x%08h during a held sequence", status));
    for (int i = 0; i < 30; i++) shader.push(quad_on(0, slot_desc[0], random_mode(), log_uniform(-2.0, 1.0)));
    wait_cycles(rng.range(0, 200));
    sink_hold = 1'b0;
    wait_answered();
  end
endtask

// commit_pending: a commit written while another is pending, a staging change between them, and
// an invalidate merged with a commit
task automatic test_commit_pending();
  logic [31:0] status;
  load_slots(8, 256);
  commit();
  for (int round = 0; round < scaled(10); round++) begin
    int s = rng.range(0, 7);
    for (int i = 0; i < 20; i++) begin
      int k = rng.range(0, 7);
      shader.push(quad_on(k, slot_desc[k], random_mode(), log_uniform(-2.0, 4.0)));
    end
    wait_cycles(rng.range(0, 40));
    sink_hold = 1'b1;
    wait_cycles(rng.range(0, 20));
    if (rng.chance(50)) invalidate();
    else commit();
    slot_desc[s] = random_desc(alloc, 256);
    load_desc(s, slot_desc[s]);
    commit();
    if (rng.chance(30)) invalidate();
    apb_read(RegStatus, status);
    if (status[2:1] != 2'b11) tex_fail($sformatf("STATUS 0x%08h with two sequences pending", status));
    for (int i = 0; i < 20; i++) begin
      int k = rng.range(0, 7);
      shader.push(quad_on(k, slot_desc[k], random_mode(), log_uniform(-2.0, 4.0)));
    end
    wait_cycles(rng.range(10, 300));
    sink_hold = 1'b0;
    wait_answered();
  end
endtask

// invalidate_full: an invalidate written while the memory holds every response, so that the
// miss queue fills; the sequence must wait for those reads and then finish
task automatic test_invalidate_full();
  logic [31:0] status;
  int unsigned peak = 0;
  for (int s = 0; s < 8; s++) begin
    slot_desc[s] = make_desc(alloc, 2048, 2048, rng.range(0, 5), 1);
    load_desc(s, slot_desc[s]);
  end
  commit();
  for (int round = 0; round < scaled(4); round++) begin
    longint start;
    mem.hold = 1'b1;
    for (int i = 0; i < 60; i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], ModeImplicit, log_uniform(0.0, 1.0)));
    end
    start = cycle;
    while (mem.outstanding < 32 && cycle - start < 5000) @(posedge clk_i);
    wait_cycles(50);
    if (mem.outstanding > peak) peak = mem.outstanding;
    if (rng.chance(50)) invalidate();
    else commit();
    apb_read(RegStatus, status);
    if (status[1] != 1'b1) tex_fail($sformatf("STATUS 0x%08h with the invalidate waiting for held reads", status));
    for (int i = 0; i < 20; i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(0.0, 2.0)));
    end
    wait_cycles(rng.range(100, 1000));
    apb_read(RegStatus, status);
    if (status[1] != 1'b1) tex_fail($sformatf("STATUS 0x%08h: the sequence ended with reads held", status));
    mem.hold = 1'b0;
    wait_answered();
  end
  goal(peak == 32, $sformatf("32 reads outstanding (peak %0d)", peak));
endtask

// RESET
// reset_mid: resets in mid-traffic; an APB access and a request beat are offered in cycle 1 and
// must complete in cycle 2
task automatic reset_with_access(int cycles);
  car_tex_quad q;
  logic [11:0] addr = rng.chance(50) ? RegId : RegDesc + 12'(4 * rng.range(0, 63));
  bit          write = addr != RegId && rng.chance(50);
  logic [31:0] data = rng.u32();
  longint      start;
  wait (!apb_busy);
  apb_busy = 1'b1;
  drv_direct = 1'b1;
  #0.4;
  $display("TB: reset at %0t for %0d cycles, after cycle %0d", $time, cycles, cycle);
  rst_ni = 1'b0;
  shader.beats.delete();
  repeat (cycles) @(posedge clk_i);

  // Setup phase in the last reset cycle, access phase and the beat in cycle 1
  psel_i    <= 1'b1;
  penable_i <= 1'b0;
  pwrite_i  <= write;
  paddr_i   <= addr;
  pwdata_i  <= data;
  pstrb_i   <= write ? 4'hf : 4'h0;
  s_axis_tvalid_i <= 1'b0;
  @(posedge clk_i);
  rst_ni    <= 1'b1;
  penable_i <= 1'b1;
  q = new(rng.range(0, 7), ModeImplicit);
  q.affine(0.5, 0.5, 0.01, 0.0, 0.0, 0.01);
  s_axis_tvalid_i <= 1'b1;
  s_axis_tdata_i  <= {q.v[3], q.u[3], q.v[2], q.u[2], q.v[1], q.u[1], q.v[0], q.u[0]};
  s_axis_tuser_i  <= shader.header(q);
  s_axis_tlast_i  <= 1'b1;
  start = cycle;
  @(posedge clk_i);   // cycle 1
  @(negedge clk_i);
  if (cycle != start + 1) tex_fail("cycle count after reset");
  @(posedge clk_i);   // cycle 2
  #0.1;
  if (last_accept_cycle != start + 2) tex_fail($sformatf("request beat offered in cycle 1 accepted in cycle %0d",
                                                         last_accept_cycle - start));
  if (last_apb_cycle != start + 2) tex_fail($sformatf("APB access in cycle 1 completed in cycle %0d",
                                                      last_apb_cycle - start));
  psel_i          <= 1'b0;
  penable_i       <= 1'b0;
  s_axis_tvalid_i <= 1'b0;
  drv_direct = 1'b0;
  apb_busy   = 1'b0;
endtask

task automatic test_reset_mid();
  for (int round = 0; round < scaled(4); round++) begin
    load_slots(8, 512);
    commit();
    for (int i = 0; i < 200; i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-2.0, 5.0), log_uniform(0.0, 2.0)));
    end
    wait_cycles(rng.range(50, 3000));
    reset_with_access(rng.range(1, 10));
    for (int i = 0; i < 40; i++) begin
      int s = rng.range(0, 7);
      shader.push(quad_on(s, slot_desc[s], random_mode(), 1.0));
    end
    wait_answered();
  end
  load_slots(8, 512);
  commit();
  for (int i = 0; i < scaled(200); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-2.0, 5.0), log_uniform(0.0, 2.0)));
  end
endtask

// TIMING
// overhead: with the texture resident and the sink always ready, a run of requests takes the sum
// of max(beats, passes) cycles
task automatic timed_run(string name, car_tex_quad quads[$]);
  longint cost = 0;
  longint span;
  longint accept_span;
  int     n = quads.size();
  foreach (quads[i]) shader.push(quads[i]);
  wait_answered();
  wait_cycles(20);
  done_q.delete();
  keep_done = 1'b1;
  foreach (quads[i]) begin
    quads[i].tag = 16'(rng.u32());
    shader.push(quads[i]);
  end
  wait_answered();
  keep_done = 1'b0;
  if (done_q.size() != n) begin
    tex_fail($sformatf("%s: %0d of %0d timed requests seen", name, done_q.size(), n));
    return;
  end
  for (int i = 1; i < n; i++) cost += done_q[i].rsp.cost;
  span        = done_q[n-1].rsp_cycle - done_q[0].rsp_cycle;
  accept_span = done_q[n-1].first_cycle - done_q[0].first_cycle;
  $display("TB: %s: %0d requests, responses over %0d cycles, first beats over %0d cycles, expected %0d", name, n,
           span, accept_span, cost);
  if (span > cost + 4 || accept_span > cost + 4) begin
    tex_fail($sformatf("%s: %0d requests took %0d cycles (first beats %0d), the specification gives %0d", name, n,
                       span, accept_span, cost));
  end
endtask

task automatic test_overhead();
  car_tex_quad     quads[$];
  car_tex_ref_desc d;
  int              sizes[3] = '{4, 5, 20};
  sink_mode = 0;
  drv_mode  = 0;
  mem.set_mode(3, 64'(rng.u32()));
  d = make_desc(alloc, 64, 64, FmtRgba8, 1);
  d.wrap       = '{WrapEdge, WrapEdge};
  d.mag_linear = 1'b1;
  d.min_linear = 1'b1;
  d.aniso      = 1;
  d.mip        = MipNone;
  d.lod_bias   = 0;
  d.min_lod    = -32768;
  d.max_lod    = 0;
  d.encode();
  slot_desc[0] = d;
  load_desc(0, d);
  for (int s = 1; s < 4; s++) begin
    d = make_desc(alloc, sizes[s-1], sizes[s-1], FmtRgba8, 1);
    d.wrap       = '{WrapRepeat, WrapRepeat};
    d.mag_linear = 1'b1;
    d.min_linear = 1'b1;
    d.aniso      = 1;
    d.mip        = MipNone;
    d.lod_bias   = 0;
    d.min_lod    = -32768;
    d.max_lod    = 32767;
    d.encode();
    slot_desc[s] = d;
    load_desc(s, d);
  end
  d = make_desc(alloc, 16, 16, FmtRgba8, 5);
  d.mag_linear = 1'b1;
  d.min_linear = 1'b1;
  d.aniso      = 1;
  d.mip        = MipLinear;
  d.lod_bias   = 0;
  d.min_lod    = -32768;
  d.max_lod    = 32767;
  d.encode();
  slot_desc[4] = d;
  load_desc(4, d);
  commit();

  // One pixel, explicit gradients: three beats, one pass
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = new(0, ModeGrad);
    q.affine(rng.uniform(0.1, 0.15), rng.uniform(0.1, 0.15), 0.002, 0.0, 0.0, 0.002);
    q.mask = 4'b0001 << rng.range(0, 3);
    quads.push_back(q);
  end
  timed_run("one-pixel explicit gradients", quads);

  // Four pixels at the repeat corner of 4x4 (one pass each), 5x5 and 20x20 (four passes each)
  for (int s = 1; s < 4; s++) begin
    quads.delete();
    for (int i = 0; i < 64; i++) begin
      car_tex_quad q = new(s, ModeImplicit);
      q.affine(0.0, 0.0, 0.0, 0.0, 0.0, 0.0);
      quads.push_back(q);
    end
    timed_run($sformatf("repeat corner of %0dx%0d", sizes[s-1], sizes[s-1]), quads);
  end

  // Explicit LOD between two levels: eight passes
  quads.delete();
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = new(4, ModeLod);
    q.affine(rng.uniform(0.2, 0.3), rng.uniform(0.2, 0.3), 0.01, 0.0, 0.0, 0.01);
    for (int p = 0; p < 4; p++) q.lod[p] = 256 + rng.range(1, 255);
    quads.push_back(q);
  end
  timed_run("two levels", quads);

  // Empty and invalid requests: one cycle each
  quads.delete();
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = new(rng.chance(50) ? 0 : 6, ModeImplicit);
    q.affine(0.5, 0.5, 0.0, 0.0, 0.0, 0.0);
    if (q.slot == 0) q.mask = 4'b0000;
    quads.push_back(q);
  end
  timed_run("empty and invalid", quads);
endtask

// REGISTERS
task automatic check_irq(string what);
  @(posedge clk_i);
  #0.1;
  if (irq_o !== |(err_expected() & irq_en_q)) begin
    tex_fail($sformatf("%s: irq_o %b with ERR %04b and IRQ_EN %04b", what, irq_o, err_expected(), irq_en_q));
  end
endtask

// regs: the register map, strobes, unmapped addresses, read-only writes, ERR, IRQ_EN and irq_o
task automatic test_regs();
  logic [11:0] unmapped[8] = '{12'h01c, 12'h020, 12'h03c, 12'h064, 12'h0fc, 12'h200, 12'h7fc, 12'hffc};
  logic [11:0] readonly[5] = '{RegId, RegStatus, RegSlotOk, RegDescErr, RegCntProbes};
  logic [31:0] value;
  bit          error;
  foreach (unmapped[i]) begin
    apb_access(1'b1, unmapped[i], rng.u32(), 4'hf, value, error);
    apb_access(1'b0, unmapped[i], 32'h0, 4'h0, value, error);
  end
  foreach (readonly[i]) apb_access(1'b1, readonly[i], rng.u32(), 4'(rng.range(0, 15)), value, error);
  check_reg(RegId, IdValue, "ID after a write");
  check_reg(RegSlotOk, 32'h0, "SLOT_OK after a write");
  check_reg(RegCntProbes, 32'h0, "CNT_PROBES after a write");
  check_reg(RegCtrl, 32'h0, "CTRL");

  // Every descriptor word with random data and strobes, read back by the access checks
  for (int i = 0; i < 400; i++) begin
    logic [11:0] addr = RegDesc + 12'(4 * rng.range(0, 63));
    apb_access(1'b1, addr, rng.u32(), 4'(rng.range(0, 15)), value, error);
    apb_access(1'b0, addr, 32'h0, 4'h0, value, error);
  end

  // A CTRL write without strobe 0, or without bits 0 and 1, starts nothing
  apb_write(RegCtrl, 32'h3, 4'b1110);
  apb_write(RegCtrl, 32'hffff_fffc);
  check_reg(RegStatus, 32'h0, "STATUS after CTRL writes that start nothing");
  check_reg(RegSlotOk, 32'h0, "SLOT_OK after CTRL writes that start nothing");

  // Interrupt enables and flags, with the malformed and invalid flags raised by requests
  for (int i = 0; i < 20; i++) begin
    apb_write(RegIrqEn, rng.u32(), 4'(rng.range(0, 15)));
    check_irq("irq_o one cycle after an IRQ_EN write");
    if (i % 4 == 0) begin
      car_tex_quad q = new(rng.range(0, 7), rng.range(0, 3));
      q.beats = rng.chance(50) ? 2 : -1;
      shader.push(q);
      wait_answered();
      wait_cycles(70);
    end
    check_reg(RegErr, {28'd0, err_expected()}, "ERR");
    check_irq("irq_o against ERR and IRQ_EN");
    if (rng.chance(40)) begin
      apb_write(RegErr, rng.u32(), 4'(rng.range(0, 15)));
      check_irq("irq_o one cycle after an ERR write");
    end
  end
  load_slots(8, 64);
  commit();
  for (int i = 0; i < scaled(50); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), 1.0));
  end
endtask

// RANDOM
// random: random sets, commits and invalidates among the traffic, every mode and mask, malformed
// and invalid requests, special values and a few one-shot faults
task automatic test_random();
  load_slots(8, 2048);
  commit();
  for (int round = 0; round < scaled(12); round++) begin
    for (int i = 0; i < 80; i++) begin
      int          s = rng.range(0, 7);
      car_tex_quad q = quad_on(s, slot_desc[s], random_mode(), log_uniform(-4.0, 8.0), log_uniform(0.0, 5.0));
      if (rng.chance(3)) q.mode = ModeRsvd;
      if (rng.chance(3)) q.beats = rng.range(0, 4);
      if (rng.chance(5)) for (int p = 0; p < 4; p++) q.u[p] = fp_special();
      if (q.beats == 0) q.beats = -1;
      shader.push(q);
    end
    if (rng.chance(30)) begin
      int s = rng.range(0, 7);
      slot_desc[s] = rng.chance(90) ? random_desc(alloc, 2048) : random_desc(alloc, 16384);
      if (rng.chance(10)) slot_desc[s].enable = 1'b0;
      slot_desc[s].encode();
      load_desc(s, slot_desc[s]);
      commit();
    end else if (rng.chance(20)) begin
      invalidate();
    end
    if (rng.chance(20)) begin
      int              s = rng.range(0, 7);
      car_tex_ref_desc d = slot_desc[s];
      plant_once(d.read_addr(d.block_addr(0, rng.range(0, d.blocks_x[0] - 1), rng.range(0, d.blocks_y[0] - 1))), 2'b11);
    end
    wait_cycles(rng.range(0, 2000));
  end
endtask

// SELECTION AND GOALS
task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "magnify": test_scale(-6.0, 0.0);
    "minify": test_scale(0.0, 12.0);
    "floor": test_floor();
    "rotated": test_rotated();
    "formats": test_formats();
    "sizes": test_sizes();
    "wrap_edges": test_wrap_edges();
    "border": test_border();
    "lod_bias": test_lod_bias();
    "grad_modes": test_grad_modes();
    "aniso": test_aniso();
    "thrash": test_thrash();
    "malformed": test_malformed();
    "invalid_slot": test_invalid_slot();
    "desc_check": test_desc_check();
    "read_errors": test_read_errors();
    "read_error_once": test_read_error_once();
    "nan_inf": test_nan_inf();
    "commit_inflight": test_commit_inflight();
    "commit_pending": test_commit_pending();
    "invalidate_full": test_invalidate_full();
    "reset_mid": test_reset_mid();
    "overhead": test_overhead();
    "regs": test_regs();
    "random": test_random();
    "accuracy_floor": test_accuracy_floor();
    "accuracy_random": test_accuracy_random();
    "accuracy_cases": test_accuracy_cases();
    "perf_bilinear": test_perf_bilinear();
    "perf_aniso": test_perf_aniso();
    "perf_stream": test_perf_stream();
    "perf_floor": test_perf_floor();
    "perf_overhead": test_perf_overhead();
    "perf_pairs": test_perf_pairs();
    "perf_split": test_perf_split();
    default: begin
      tex_fail($sformatf("unknown test %s", name));
      report();
      $fatal(1, "TEST FAILED %s", name);
    end
  endcase
endtask

function automatic void check_goal();
  int aniso_levels = 0;
  for (int n = 2; n <= 16; n++) if (cov_aniso[n] > 0) aniso_levels++;
  $display("TB-COVER passes2=%0d passes4=%0d two_levels=%0d border=%0d aniso_n=%0d mag=%0d min=%0d nearest=%0d srgb=%0d clamp_min=%0d clamp_max=%0d err=%0d malformed=%0d invalid=%0d modes=%0d/%0d/%0d/%0d wraps=%0d/%0d/%0d/%0d",
           cov_passes2, cov_passes4, cov_two_levels, cov_border, aniso_levels, cov_mag, cov_min, cov_nearest, cov_srgb,
           cov_clamp_min, cov_clamp_max, cov_err_certain, cov_malformed, cov_invalid, cov_mode[0], cov_mode[1],
           cov_mode[2], cov_mode[3], cov_wrap[0], cov_wrap[1], cov_wrap[2], cov_wrap[3]);
  case (test_name)
    "magnify": goal(cov_mag > cov_min, "mostly magnification");
    "minify": goal(cov_min > cov_mag && cov_two_levels > 0, "mostly minification, two levels");
    "floor": goal(cov_aniso[16] > 0 && aniso_levels >= 8, "anisotropy up to 16 probes");
    "formats": begin
      for (int f = 0; f < 6; f++) goal(cov_format[f] > 0, $sformatf("format %0d", f));
      goal(cov_srgb > 0, "sRGB");
    end
    "sizes", "wrap_edges": goal(cov_passes2 > 0 && cov_passes4 > 0 && cov_border > 0, "repeat edges and borders");
    "border": goal(cov_border > 0, "border texels");
    "lod_bias": goal(cov_clamp_min > 0 && cov_clamp_max > 0, "both LOD clamps");
    "aniso": goal(aniso_levels == 15, "every N from 2 to 16");
    "malformed": goal(cov_malformed >= 4 * 5, "malformed packets");
    "invalid_slot": goal(cov_invalid > 0, "invalid slots");
    "desc_check": begin
      goal(cov_invalid > 0, "invalid slots");
      goal(slot_ok_zero_seen > 0, "SLOT_OK read as zero inside a commit");
      $display("TB: SLOT_OK read zero inside %0d of %0d commits", slot_ok_zero_seen, slot_ok_commits);
    end
    "read_errors": goal(cov_err_certain > 0 && err_pixels >= cov_err_certain, "pixels with memory errors");
    "read_error_once": goal(model.mem.once_fired > 0 && maybe_seen > 0, "one-shot faults fired");
    "grad_modes": goal(cov_mode[0] > 0 && cov_mode[1] > 0 && cov_mode[2] > 0, "every mode");
    default: ;
  endcase
  if (model.mem.once_fired > 0 && err_pixels == 0) tex_fail("one-shot faults fired but no pixel got the error bit");
endfunction
