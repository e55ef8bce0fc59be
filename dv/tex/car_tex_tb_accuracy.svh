// ACCURACY AGAINST DOUBLE PRECISION
// The scoreboard checks the unit against the bit-exact model; these tests hold the model's
// answers to the double-precision bounds of the specification's Accuracy section.
car_tex_dp_pkg::car_tex_dp_check dp;

task automatic settle(longint limit = 1_000_000);
  wait_answered(limit);
endtask

task automatic dp_start(string name);
  dp        = new(name, model.mem);
  keep_done = 1'b1;
  done_q.delete();
endtask

// Every answered request through the double-precision check
task automatic dp_collect();
  settle();
  foreach (done_q[i]) dp.check(done_q[i].req, done_q[i].rsp, int'(done_q[i].index));
  done_q.delete();
endtask

task automatic dp_finish();
  int failures;
  dp_collect();
  keep_done = 1'b0;
  failures  = dp.finish();
  if (failures != 0) tex_fail($sformatf("double-precision check %s: %0d failures", dp.name, failures));
endtask

// Descriptor with the filter, mip and anisotropy settings given and no bias or clamp
function automatic car_tex_ref_desc plain_desc(int width, int height, int format, int levels, int mip, int aniso,
                                              bit linear = 1'b1);
  car_tex_ref_desc d = make_desc(alloc, width, height, format, levels);
  d.srgb       = 1'b0;
  d.wrap       = '{WrapRepeat, WrapRepeat};
  d.mag_linear = linear;
  d.min_linear = linear;
  d.mip        = mip;
  d.aniso      = aniso;
  d.lod_bias   = 0;
  d.min_lod    = -32768;
  d.max_lod    = 32767;
  d.encode();
  return d;
endfunction

// PERSPECTIVE FLOOR
// Eye 1 unit above a floor, focal length 64 pixels, the quad's top row `horizon` pixels below the
// horizon; u and v in texture units of `tile` floor units. Gradients are the analytic ones.
function automatic car_tex_quad floor_quad(int slot, int mode, real yaw, int qx, real horizon, real tile = 4.0);
  car_tex_quad q = new(slot, mode);
  real         c = $cos(yaw);
  real         s = $sin(yaw);
  for (int p = 0; p < 4; p++) begin
    real x = 2.0 * real'(qx) + real'(p & 1);
    real y = horizon + real'(p >> 1);
    q.u[p]    = fp((x * c - 64.0 * s) / (tile * y));
    q.v[p]    = fp((x * s + 64.0 * c) / (tile * y));
    q.dudx[p] = fp(c / (tile * y));
    q.dvdx[p] = fp(s / (tile * y));
    q.dudy[p] = fp(-(x * c - 64.0 * s) / (tile * y * y));
    q.dvdy[p] = fp(-(x * s + 64.0 * c) / (tile * y * y));
  end
  return q;
endfunction

// tex_accuracy_floor: trilinear floor at anisotropy 16, implicit and explicit gradients
task automatic test_accuracy_floor();
  car_tex_ref_desc d = plain_desc(256, 256, FmtRgba8, 9, MipLinear, 16);
  real             yaw = rng.uniform(0.0, 6.2831853);
  load_desc(3, d);
  commit();
  dp_start("floor");
  for (int i = 0; i < scaled(400); i++) begin
    car_tex_quad q = floor_quad(3, rng.chance(50) ? ModeImplicit : ModeGrad, yaw, rng.range(-32, 31),
                                log_uniform(-1.0, 5.3));
    if (rng.chance(20)) q.mask = 4'(rng.range(1, 15));
    shader.push(q);
    if (i % 100 == 99) dp_collect();
  end
  dp_finish();
endtask

// tex_accuracy_random: random textures and footprints in every mode
task automatic test_accuracy_random();
  load_slots(8, 2048);
  commit();
  dp_start("random");
  for (int i = 0; i < scaled(600); i++) begin
    int s = rng.range(0, 7);
    shader.push(quad_on(s, slot_desc[s], random_mode(), log_uniform(-4.0, 8.0), log_uniform(0.0, 4.5)));
    if (i % 100 == 99) dp_collect();
  end
  dp_finish();
endtask

// tex_accuracy_cases: review rows T3 and T4, then a sweep of bilinear fractions
function automatic void set_texel_r8(car_tex_ref_desc d, int x, int y, bit [7:0] value);
  model.mem.write_byte(d.block_addr(0, x >> 2, y >> 2) + (y & 3) * 4 + (x & 3), value);
endfunction

task automatic test_accuracy_cases();
  car_tex_ref_desc d_t3 = plain_desc(256, 256, FmtRgba8, 9, MipLinear, 16);
  car_tex_ref_desc d_t4 = plain_desc(8, 8, FmtR8, 1, MipNone, 1);
  car_tex_ref_desc sweep[4];
  car_tex_quad     q;
  int              sweeps = scaled(500) < 250 ? 250 : scaled(500);
  int              subnormals = 0;
  car_tex_dp_pkg::car_tex_dp_check t3;

  sweep[0] = plain_desc(64, 64, FmtR8, 1, MipNone, 1);
  sweep[1] = plain_desc(64, 32, FmtRgba8, 1, MipNone, 1);
  sweep[2] = plain_desc(16, 64, FmtRgba8, 1, MipNone, 1);
  sweep[2].srgb = 1'b1;
  sweep[2].encode();
  sweep[3] = plain_desc(32, 32, FmtRgb565, 1, MipNone, 1);
  foreach (sweep[s]) begin
    sweep[s].wrap = '{rng.range(0, 3), rng.range(0, 3)};
    sweep[s].encode();
    fill_texture(sweep[s]);
    load_desc(s, sweep[s]);
  end
  load_desc(4, d_t3);
  load_desc(5, d_t4);
  for (int x = 0; x < 8; x++) for (int y = 0; y < 8; y++) set_texel_r8(d_t4, x, y, 8'd0);
  for (int y = 1; y <= 2; y++) set_texel_r8(d_t4, 3, y, 8'd254);
  commit();
  dp_start("cases");
  t3 = new("T3", model.mem);

  // T3: footprint 16 + 2^-18 by 8 texels on a 256-texel texture. The bit-exact D is 512, not above
  // T_2, so N is 2 and the LOD 768; double precision's D is just above 512 and picks N = 3. It
  // has a checker of its own, so that its designed misses stay out of the sweep's rate.
  q = new(4, ModeGrad);
  for (int p = 0; p < 4; p++) begin
    q.u[p]    = fp(rng.uniform(0.0, 1.0));
    q.v[p]    = fp(rng.uniform(0.0, 1.0));
    q.dudx[p] = fp((16.0 + 2.0 ** -18) / 256.0);
    q.dvdx[p] = 32'h0;
    q.dudy[p] = 32'h0;
    q.dvdy[p] = fp(8.0 / 256.0);
  end
  shader.push(q);
  settle();
  if (done_q.size() != 1) begin
    tex_fail($sformatf("T3: %0d answered requests, expected 1", done_q.size()));
  end else begin
    car_tex_ref_pixel px = done_q[0].rsp.pixel[0];
    if (px.probes_n != 2 || px.raw_lod != 768) begin
      tex_fail($sformatf("T3: model gives N %0d and LOD %0d, the specification's worked case 2 and 768", px.probes_n,
                         px.raw_lod));
    end
    t3.check(done_q[0].req, done_q[0].rsp, int'(done_q[0].index));
    if (t3.miss[car_tex_dp_pkg::DpChoiceN] != 4) begin
      tex_fail($sformatf("T3: double precision's N differed on %0d pixels, expected 4",
                         t3.miss[car_tex_dp_pkg::DpChoiceN]));
    end
    if (t3.violations != 0) tex_fail($sformatf("T3: %0d bounds broken", t3.violations));
  end
  done_q.delete();

  // T4: R8 texels 0 and 254, bilinear magnification at 144/256 + 255/65536 of a texel, so P rounds
  // up to a fraction of 145
  q = new(5, ModeLod);
  for (int p = 0; p < 4; p++) begin
    q.u[p]   = fp((2.5 + 144.0 / 256.0 + 255.0 / 65536.0) / 8.0);
    q.v[p]   = fp(1.5 / 8.0);
    q.lod[p] = -256;
  end
  shader.push(q);
  settle();
  if (done_q.size() == 1) begin
    car_tex_ref_pixel px = done_q[0].rsp.pixel[0];
    real              exact = 254.0 / 255.0 * (144.0 / 256.0 + 255.0 / 65536.0);
    $display("TB: T4: fraction %0d, R 0x%04h (%.6f), double precision %.6f", px.probe[0].frac_x, px.color[0],
             car_tex_dp_pkg::fp16_value(px.color[0]), exact);
    if (px.probe[0].frac_x != 145 || px.probe[0].x[0] != 2) begin
      tex_fail($sformatf("T4: model gives texel %0d fraction %0d, expected texel 2 fraction 145",
                         px.probe[0].x[0], px.probe[0].frac_x));
    end
  end else begin
    tex_fail($sformatf("T4: %0d answered requests, expected 1", done_q.size()));
  end
  dp_collect();

  // FP16 subnormals: texel 254 at (3, 1) with a bilinear weight of a b / 65536 beside zeros
  for (int a = 1; a <= 4; a++) begin
    q = new(5, ModeLod);
    for (int p = 0; p < 4; p++) begin
      q.u[p]   = fp((2.5 + real'(a) / 256.0) / 8.0);
      q.v[p]   = fp((0.5 + real'(1 + p % 2) / 256.0) / 8.0);
      q.lod[p] = -256;
    end
    shader.push(q);
  end
  settle();
  foreach (done_q[i]) begin
    for (int p = 0; p < 4; p++) begin
      bit [15:0] red = done_q[i].rsp.pixel[p].color[0];
      if (red != 0 && red[14:10] == 0) subnormals++;
    end
  end
  goal(subnormals > 0, "FP16 subnormal colors");
  dp_collect();

  // Sweep: four independent pixels a request at random positions and fractions, magnified
  for (int i = 0; i < sweeps; i++) begin
    int s = rng.range(0, 3);
    q = new(s, ModeLod);
    for (int p = 0; p < 4; p++) begin
      real x = real'(rng.range(-2, sweep[s].width + 1)) + rng.uniform(0.0, 1.0);
      real y = real'(rng.range(-2, sweep[s].height + 1)) + rng.uniform(0.0, 1.0);
      q.u[p]   = fp((x + 0.5) / real'(sweep[s].width));
      q.v[p]   = fp((y + 0.5) / real'(sweep[s].height));
      q.lod[p] = rng.range(-2048, 0);
    end
    if (rng.chance(10)) q.mask = 4'(rng.range(1, 15));
    shader.push(q);
    if (i % 100 == 99) dp_collect();
  end
  dp_finish();
endtask
