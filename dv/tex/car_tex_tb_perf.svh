// PERFORMANCE
// Every figure is taken over the responses of one run: probes of the requests answered after the
// first response of the run, over the cycles from that first response to the last. The sink is
// always ready and the requests are offered back to back.

// Sends the quads, waits for every answer and returns the run's answered requests in order
task automatic perf_run(car_tex_quad quads[$], ref car_tex_expect run[$]);
  settle();
  done_q.delete();
  keep_done = 1'b1;
  foreach (quads[i]) shader.push(quads[i]);
  settle();
  keep_done = 1'b0;
  run = done_q;
  done_q.delete();
  if (run.size() != quads.size()) tex_fail($sformatf("%0d of %0d requests of the run answered", run.size(), quads.size()));
endtask

// Probes a cycle over a run, printed in the fixed format; a target of 0 is none
function automatic real perf_probe_rate(string name, car_tex_expect run[$], real target);
  longint probes = 0;
  longint cycles;
  real    rate;
  if (run.size() < 2) begin
    tex_fail($sformatf("%s: run of %0d requests", name, run.size()));
    return 0.0;
  end
  for (int i = 1; i < run.size(); i++) probes += run[i].rsp.probes;
  cycles = run[run.size()-1].rsp_cycle - run[0].rsp_cycle;
  rate   = real'(probes) / real'(cycles);
  if (target > 0.0) $display("perf %s: %.3f probes/cycle (target %.2f)", name, rate, target);
  else $display("perf %s: %.3f probes/cycle (target none)", name, rate);
  $display("TB: %s: %0d requests, %0d probes over %0d cycles", name, run.size() - 1, probes, cycles);
  if (target > 0.0 && rate < target) tex_fail($sformatf("%s: %.3f probes a cycle, target %.2f", name, rate, target));
  return rate;
endfunction

task automatic perf_setup(int mem_mode);
  sink_mode = 0;
  drv_mode  = 0;
  mem.set_mode(mem_mode, 64'(rng.u32()));
  mem.ready_pct = 100;
endtask

// Reads of the run must be none when the texture is meant to be resident
task automatic perf_resident(string name, int unsigned bursts_before);
  if (mem.bursts != bursts_before) begin
    tex_fail($sformatf("%s: %0d reads during the run, the texture was meant to be resident", name,
                       mem.bursts - bursts_before));
  end
endtask

// Quads sweeping one level of a small texture, so that every block of it is read
function automatic void perf_prime(int slot, car_tex_ref_desc d, int level, ref car_tex_quad quads[$]);
  for (int y = 0; y < d.level_h[level]; y += 2) begin
    for (int x = 0; x < d.level_w[level]; x += 2) begin
      car_tex_quad q = new(slot, ModeLod);
      for (int p = 0; p < 4; p++) begin
        q.u[p]   = fp((real'(x + (p & 1)) + 0.5) / real'(d.level_w[level]));
        q.v[p]   = fp((real'(y + (p >> 1)) + 0.5) / real'(d.level_h[level]));
        q.lod[p] = 256 * level;
      end
      q.mask = 4'hf;
      q.bias = 0;
      quads.push_back(q);
    end
  end
endfunction

// tex_perf_bilinear: 10,000 implicit quads of about one texel a pixel on a resident 32 x 32 texture
task automatic test_perf_bilinear();
  car_tex_ref_desc d = plain_desc(32, 32, FmtRgba8, 1, MipNone, 1);
  car_tex_quad     quads[$];
  car_tex_expect   run[$];
  int unsigned     bursts;
  perf_setup(3);
  load_desc(0, d);
  commit();
  perf_prime(0, d, 0, quads);
  foreach (quads[i]) shader.push(quads[i]);
  quads.delete();
  for (int i = 0; i < scaled(10000); i++) begin
    car_tex_quad q = quad_on(0, d, ModeImplicit, rng.uniform(0.5, 1.0), rng.uniform(1.0, 1.2));
    q.mask = 4'hf;
    quads.push_back(q);
  end
  settle();
  bursts = mem.bursts;
  perf_run(quads, run);
  perf_resident("tex_perf_bilinear", bursts);
  void'(perf_probe_rate("tex_perf_bilinear", run, 0.95));
endtask

// tex_perf_aniso: trilinear quads with 1 to 16 probes a pixel on a resident 32 x 32 texture with
// three levels; the minor axis is 1 to 4 texels, so that most pixels take two levels. Three levels
// keep the blocks that share a tag bank few, whatever the set index.
task automatic test_perf_aniso();
  car_tex_ref_desc d = plain_desc(32, 32, FmtRgba8, 3, MipLinear, 16);
  car_tex_quad     quads[$];
  car_tex_expect   run[$];
  int unsigned     bursts;
  int unsigned     by_n[17];
  string           text = "";
  perf_setup(3);
  load_desc(0, d);
  commit();
  for (int level = 0; level < 3; level++) perf_prime(0, d, level, quads);
  foreach (quads[i]) shader.push(quads[i]);
  quads.delete();
  for (int i = 0; i < scaled(3000); i++) begin
    real         ratio = rng.uniform(1.0, 16.0);
    car_tex_quad q = quad_on(0, d, ModeImplicit, ratio * rng.uniform(1.05, 3.9), ratio);
    q.mask = 4'hf;
    q.bias = 0;
    quads.push_back(q);
  end
  settle();
  bursts = mem.bursts;
  perf_run(quads, run);
  perf_resident("tex_perf_aniso", bursts);
  foreach (run[i]) for (int p = 0; p < 4; p++) if (run[i].rsp.pixel[p].active) by_n[run[i].rsp.pixel[p].probes_n]++;
  for (int n = 1; n <= 16; n++) text = {text, $sformatf(" %0d", by_n[n])};
  $display("TB: tex_perf_aniso: pixels by N from 1 to 16:%s", text);
  void'(perf_probe_rate("tex_perf_aniso", run, 0.95));
endtask

// tex_perf_stream: rows of quads at one texel a pixel across a 1024 x 1024 RGBA8 texture, each
// texel row once, with every read answered after 100 cycles
task automatic test_perf_stream();
  car_tex_ref_desc d = plain_desc(1024, 1024, FmtRgba8, 1, MipNone, 1);
  car_tex_quad     quads[$];
  car_tex_expect   run[$];
  perf_setup(0);
  load_desc(0, d);
  commit();
  for (int row = 0; row < scaled(8); row++) begin
    for (int qx = 0; qx < 512; qx++) begin
      car_tex_quad q = new(0, ModeImplicit);
      q.affine((real'(2 * qx) + 0.75) / 1024.0, (real'(2 * row) + 0.75) / 1024.0, 1.0 / 1024.0, 0.0, 0.0,
               1.0 / 1024.0);
      q.mask = 4'hf;
      quads.push_back(q);
    end
  end
  perf_run(quads, run);
  $display("TB: tex_perf_stream: %0d reads, peak %0d outstanding", mem.bursts, mem.peak_outstanding);
  void'(perf_probe_rate("tex_perf_stream", run, 0.9));
endtask

// tex_perf_floor: a perspective floor in screen order, trilinear at anisotropy 16 on a mipmapped
// 1024 x 1024 texture, reads answered after 100 cycles
task automatic test_perf_floor();
  car_tex_ref_desc d = plain_desc(1024, 1024, FmtRgba8, 11, MipLinear, 16);
  car_tex_quad     quads[$];
  car_tex_expect   run[$];
  real             yaw = rng.uniform(0.0, 6.2831853);
  perf_setup(0);
  load_desc(0, d);
  commit();
  for (int row = 0; row < scaled(24); row++) begin
    for (int qx = -24; qx < 24; qx++) begin
      car_tex_quad q = floor_quad(0, ModeImplicit, yaw, qx, 0.5 + 2.0 * real'(row), 16.0);
      q.mask = 4'hf;
      quads.push_back(q);
    end
  end
  perf_run(quads, run);
  $display("TB: tex_perf_floor: %0d reads, peak %0d outstanding", mem.bursts, mem.peak_outstanding);
  void'(perf_probe_rate("tex_perf_floor", run, 0.0));
endtask

// tex_perf_overhead: runs of equal requests on resident textures; the responses of a run must be
// exactly (requests - 1) max(beats, passes) cycles apart from first to last
task automatic perf_overhead_run(string name, car_tex_quad quads[$], int cost);
  car_tex_expect run[$];
  longint        span;
  longint        accept_span;
  int unsigned   odd_gaps = 0;
  int unsigned   bursts;
  int            n = quads.size();

  // The first pass makes the texture resident
  foreach (quads[i]) shader.push(quads[i]);
  settle();
  bursts = mem.bursts;
  foreach (quads[i]) quads[i].tag = 16'(rng.u32());
  perf_run(quads, run);
  perf_resident(name, bursts);
  if (run.size() != n) return;
  foreach (run[i]) begin
    if (run[i].rsp.cost != cost) begin
      tex_fail($sformatf("%s: request %0d costs %0d by the model, the run is built for %0d", name, i,
                         run[i].rsp.cost, cost));
      return;
    end
    if (i > 0 && run[i].rsp_cycle - run[i-1].rsp_cycle != cost) odd_gaps++;
  end
  span        = run[n-1].rsp_cycle - run[0].rsp_cycle;
  accept_span = run[n-1].first_cycle - run[0].first_cycle;
  $display("perf tex_perf_overhead.%s: %0d cycles (target %0d)", name, span, (n - 1) * cost);
  $display("TB: %s: %0d requests of %0d cycles, first beats over %0d cycles, %0d gaps other than %0d", name, n, cost,
           accept_span, odd_gaps, cost);
  if (span != (n - 1) * cost) begin
    tex_fail($sformatf("%s: %0d responses over %0d cycles, the specification gives %0d", name, n, span,
                       (n - 1) * cost));
  end
endtask

function automatic car_tex_quad corner_quad(int slot, car_tex_ref_desc d, real u, real v);
  car_tex_quad q = new(slot, ModeImplicit);
  q.affine(u, v, 0.0, 0.0, 0.0, 0.0);
  q.mask = 4'hf;
  return q;
endfunction

task automatic test_perf_overhead();
  car_tex_ref_desc d[8];
  car_tex_quad     quads[$];
  int              sizes[6] = '{64, 4, 5, 20, 12, 25};
  perf_setup(3);
  foreach (sizes[s]) begin
    d[s] = plain_desc(sizes[s], s == 5 ? 15 : sizes[s], FmtRgba8, 1, MipNone, 1);
    load_desc(s, d[s]);
  end
  d[6] = plain_desc(16, 16, FmtRgba8, 5, MipLinear, 1);
  load_desc(6, d[6]);
  commit();

  // One pixel, explicit gradients: three beats, one pass
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = new(0, ModeGrad);
    q.affine(rng.uniform(0.3, 0.6), rng.uniform(0.3, 0.6), 0.8 / 64.0, 0.0, 0.0, 0.8 / 64.0);
    q.mask = 4'b0001 << rng.range(0, 3);
    quads.push_back(q);
  end
  perf_overhead_run("one_pixel_grad", quads, 3);

  // Review row T5: a quad at the repeat corner of 4 x 4, one pass a pixel
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(1, d[1], 0.0, 0.0));
  perf_overhead_run("t5_4x4_corner", quads, 4);

  // Split probes: four passes at the corner of 5 x 5 (texel banks) and 20 x 20 (tag banks), two at
  // the u edge of 5 x 5 and of 12 x 12 (tag banks only), and four at the corner of 25 x 15
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(2, d[2], 0.0, 0.0));
  perf_overhead_run("corner_5x5", quads, 16);
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(3, d[3], 0.0, 0.0));
  perf_overhead_run("corner_20x20", quads, 16);
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(2, d[2], 0.0, 0.5));
  perf_overhead_run("u_edge_5x5", quads, 8);
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(4, d[4], 0.0, 0.5));
  perf_overhead_run("u_edge_12x12", quads, 8);
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(5, d[5], 1.0, 1.0));
  perf_overhead_run("corner_25x15", quads, 16);

  // Two levels: explicit LOD between levels 1 and 2, eight passes
  quads.delete();
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = new(6, ModeLod);
    q.affine(0.3, 0.3, 0.01, 0.0, 0.0, 0.01);
    for (int p = 0; p < 4; p++) q.lod[p] = 256 + 128;
    q.mask = 4'hf;
    quads.push_back(q);
  end
  perf_overhead_run("two_levels", quads, 8);

  // No active pixel, and an invalid slot: one cycle each
  quads.delete();
  for (int i = 0; i < 64; i++) begin
    car_tex_quad q = corner_quad(0, d[0], 0.5, 0.5);
    q.mask = 4'b0000;
    quads.push_back(q);
  end
  perf_overhead_run("empty_mask", quads, 1);
  quads.delete();
  for (int i = 0; i < 64; i++) quads.push_back(corner_quad(7, d[0], 0.5, 0.5));
  perf_overhead_run("invalid_slot", quads, 1);
endtask

// tex_perf_pairs and tex_perf_split: runs of resident requests of mixed costs. The count leaves
// out the first `lead` requests, whose responses come while the unit is still filling. From the
// response of the last of them to the run's last response, the run may take no more cycles than
// the model's costs of the requests in between.
task automatic perf_mix_run(string test, string name, car_tex_quad quads[$], int built[$], int lead);
  car_tex_expect run[$];
  longint        span;
  longint        cost = 0;
  int unsigned   bursts;
  int            n = quads.size();
  string         kinds = "";
  string         gaps = "";

  // The first pass makes the lines resident
  foreach (quads[i]) shader.push(quads[i]);
  settle();
  bursts = mem.bursts;
  foreach (quads[i]) quads[i].tag = 16'(rng.u32());
  perf_run(quads, run);
  perf_resident(name, bursts);
  if (run.size() != n) return;

  // Costs by the model against the run as built
  foreach (run[i]) begin
    if (run[i].rsp.cost != built[i]) begin
      tex_fail($sformatf("%s: request %0d costs %0d by the model, the run is built for %0d", name, i,
                         run[i].rsp.cost, built[i]));
      return;
    end
  end
  for (int i = lead; i < lead + 2 && i < n; i++) begin
    kinds = {kinds, $sformatf(" %0d/%0d/%0d/%0d", run[i].rsp.beats, run[i].rsp.probes, run[i].rsp.lookups,
                              run[i].rsp.cost)};
  end

  for (int i = lead; i < n; i++) cost += run[i].rsp.cost;
  span = run[n-1].rsp_cycle - run[lead-1].rsp_cycle;
  for (int i = n - 8; i < n; i++) gaps = {gaps, $sformatf(" %0d", run[i].rsp_cycle - run[i-1].rsp_cycle)};
  $display("perf %s.%s: %0d cycles (target %0d)", test, name, span, cost);
  $display("TB: %s: requests %0d to %0d over %0d cycles, model costs %0d; beats/probes/passes/cost%s; last gaps%s",
           name, lead, n - 1, span, cost, kinds, gaps);
  if (span > cost) begin
    tex_fail($sformatf("%s: requests %0d to %0d took %0d cycles, the specification gives at most %0d", name, lead,
                       n - 1, span, cost));
  end
endtask

// tex_perf_pairs: explicit-gradient quads of three beats and four passes, each followed by a
// request without a pass (no active pixel, or an invalid slot), 8 requests of lead and 30 pairs
task automatic test_perf_pairs();
  car_tex_ref_desc d = plain_desc(8, 8, FmtRgba8, 4, MipLinear, 4);
  car_tex_quad     quads[$];
  int              built[$];
  string           grads[2] = '{"grad", "aniso"};
  string           fills[2] = '{"empty", "invalid"};
  perf_setup(3);
  load_desc(0, d);
  commit();

  foreach (grads[g]) begin
    foreach (fills[m]) begin
      quads.delete();
      built.delete();
      for (int i = 0; i < 68; i++) begin
        car_tex_quad q;
        if (i % 2 == 0) begin
          q = new(0, ModeGrad);
          q.affine(0.30, 0.40, 0.02, 0.0, 0.0, 0.02);

          // Major axis of 4 texels against 0.16: anisotropic, but at LOD 0 still magnified
          if (g == 1) for (int p = 0; p < 4; p++) q.dudx[p] = fp(0.5);
          q.mask = 4'hf;
          built.push_back(4);
        end else begin
          q = new(m == 0 ? 0 : 7, ModeImplicit);
          q.affine(0.5, 0.5, 0.0, 0.0, 0.0, 0.0);
          q.mask = m == 0 ? 4'h0 : 4'hf;
          built.push_back(1);
        end
        q.bias = 0;
        quads.push_back(q);
      end
      perf_mix_run("tex_perf_pairs", {grads[g], "_", fills[m]}, quads, built, 8);
    end
  end
endtask

// tex_perf_split: implicit quads whose anisotropic probes split at a repeat edge, each run of 40
// equal requests with 9 of lead
task automatic test_perf_split();
  bit [31:0]   words[2][8] = '{
    '{32'h7900_0000, 32'h0, 32'h0009_0007, 32'h000c_370b, 32'h0, 32'h7fff_8000, 32'h73e5_6d79, 32'h0},
    '{32'h7900_0000, 32'h0, 32'h0007_0009, 32'h000c_3605, 32'h0, 32'h7fff_8000, 32'h7066_6254, 32'h0}};
  bit [31:0]   coords[2][8] = '{
    '{32'h3e63_60f6, 32'h3fcb_a1f3, 32'h3f31_0754, 32'h3fb4_fcb4, 32'h3fa5_39b1, 32'h3fe0_b5f1, 32'h3fe1_513c,
      32'h3fca_10b1},
    '{32'hbeb8_abf5, 32'hbfa6_3962, 32'hbeb3_51e0, 32'hbf97_9c1d, 32'hbf8e_eb47, 32'hbf8e_bc6b, 32'hbf8d_94c2,
      32'hbf80_1f26}};
  bit [3:0]    masks[2] = '{4'h7, 4'ha};
  int          costs[2] = '{11, 19};
  string       names[2] = '{"r8_7x9", "rgba4444_9x7"};
  car_tex_quad quads[$];
  int          built[$];
  perf_setup(3);

  foreach (names[c]) begin
    car_tex_ref_desc d = new();
    d.set_words(words[c]);
    load_desc(0, d);
    commit();
    quads.delete();
    built.delete();
    for (int i = 0; i < 40; i++) begin
      car_tex_quad q = new(0, ModeImplicit);
      for (int p = 0; p < 4; p++) begin
        q.u[p] = coords[c][2*p];
        q.v[p] = coords[c][2*p+1];
      end
      q.mask = masks[c];
      q.bias = 0;
      quads.push_back(q);
      built.push_back(costs[c]);
    end
    perf_mix_run("tex_perf_split", names[c], quads, built, 9);
  end
endtask
