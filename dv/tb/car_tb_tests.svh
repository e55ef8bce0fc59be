// SHARED HELPERS

int unsigned mesh_errors;

task automatic mesh_run(string name, int x0, int y0, int x1, int y1, int nx, int ny, int jitter,
                        bit four, int w_log2_max = 4);
  drain();
  mesh_check.start(x0, y0, x1, y1, four, committed_q);
  mesh(front, x0, y0, x1, y1, nx, ny, jitter, w_log2_max);
  drain();
  mesh_errors += mesh_check.check(name);
endtask

task automatic fan_run(string name, int x0, int y0, int x1, int y1, int cx, int cy, int per_side,
                       bit four);
  drain();
  mesh_check.start(x0, y0, x1, y1, four, committed_q);
  fan(front, x0, y0, x1, y1, cx, cy, per_side);
  drain();
  mesh_errors += mesh_check.check(name);
endtask

function automatic car_tb_vtx_t vtx_px(real x, real y);
  return vtx_sub($rtoi(x * 256.0), $rtoi(y * 256.0));
endfunction

// Triangle of about 60 pixels at (x, y) pixels, clockwise on the screen
task automatic plain_tri(int x, int y);
  front.triangle(vtx_sub(x * 256, y * 256), vtx_sub((x + 12) * 256 + 37, y * 256 + 90),
            vtx_sub(x * 256 + 20, (y + 10) * 256 + 200));
endtask

function automatic bit prim_rendered(longint prim);
  return prim_quads.exists(prim);
endfunction

task automatic expect_rendered(longint prim, bit expected, string name);
  if (prim_rendered(prim) != expected) begin
    tb_fail($sformatf("%s: primitive %0d %s, expected %s", name, prim,
                      prim_rendered(prim) ? "rendered" : "not rendered",
                      expected ? "rendered" : "not rendered"));
  end
endtask

task automatic expect_err(logic [2:0] expected, string name);
  logic [31:0] value;
  apb_read(CarRegErr, value);
  if (value[2:0] !== expected) tb_fail($sformatf("%s: ERR %03b, expected %03b", name, value[2:0], expected));
  if (model.err !== expected) tb_fail($sformatf("%s: model ERR %03b, expected %03b", name, model.err, expected));
  apb_write(CarRegErr, 32'h7);
endtask

// SMOKE

task automatic test_smoke();
  car_tb_draw_t draw = draw_default();
  draw.prim_base = 32'd10;
  send_token(draw);
  plain_tri(20, 20);
  front.triangle(vtx_px(40.0, 10.0), vtx_px(60.5, 30.25), vtx_px(35.75, 33.0));
  draw.msaa4x    = 1'b1;
  draw.uv_sets   = 2'd2;
  draw.prim_base = 32'd50;
  send_token(draw);
  plain_tri(100, 40);
  plain_tri(3, 70);
  draw.uv_sets = 2'd1;
  send_token(draw);
  drain();
  if (out_tokens != 3) tb_fail($sformatf("smoke: %0d token packets, expected 3", out_tokens));
  expect_rendered(10, 1'b1, "smoke");
  expect_rendered(11, 1'b1, "smoke");
  expect_rendered(50, 1'b1, "smoke");
  expect_rendered(51, 1'b1, "smoke");
endtask

// CLOSED MESHES

task automatic test_mesh_1x();
  car_tb_draw_t draw = draw_default();
  draw.uv_sets = 2'(rng.range(0, 2));
  send_token(draw);
  mesh_run("mesh_1x_coarse", 40 * 256 + 37, 20 * 256 + 200, 136 * 256 + 5, 84 * 256 + 99, 12, 8, 300, 1'b0);
  sink_mode = 1;
  drv_mode  = 1;
  mesh_run("mesh_1x_fine", 300 * 256 + 11, 9 * 256, 332 * 256 + 250, 25 * 256 + 3, 24, 12, 60, 1'b0);
  draw.uv_sets = 2'd2;
  send_token(draw);
  sink_mode = 2;
  mesh_run("mesh_1x_perspective", 1000 * 256, 500 * 256, 1064 * 256, 548 * 256, 8, 6, 400, 1'b0, 16);
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
endtask

task automatic test_mesh_4x();
  car_tb_draw_t draw = draw_default();
  int           sx[4];
  int           sy[4];
  draw.msaa4x  = 1'b1;
  draw.uv_sets = 2'(rng.range(0, 2));
  send_token(draw);
  mesh_run("mesh_4x_default", 64 * 256 + 3, 32 * 256 + 77, 128 * 256 + 210, 80 * 256 + 1, 10, 8, 300, 1'b1);
  sink_mode = 1;
  mesh_run("mesh_4x_fine", 500 * 256 + 100, 300 * 256 + 20, 524 * 256 + 100, 316 * 256 + 20, 20, 16, 50, 1'b1);

  // Samples on the pixel corner and far edge, and two samples sharing a column
  sx = '{0, 255, 17, 17};
  sy = '{255, 0, 128, 200};
  set_pattern(sx, sy);
  apb_commit();
  send_token(draw);
  mesh_run("mesh_4x_pattern_edges", 200 * 256, 100 * 256, 264 * 256, 140 * 256, 8, 5, 300, 1'b1);
  for (int s = 0; s < 4; s++) begin
    sx[s] = rng.range(0, 255);
    sy[s] = rng.range(0, 255);
  end
  set_pattern(sx, sy);
  apb_commit();
  send_token(draw);
  sink_mode = 2;
  mesh_run("mesh_4x_pattern_random", 700 * 256 + 9, 50 * 256 + 31, 760 * 256 + 3, 90 * 256 + 70, 9, 7, 300, 1'b1);
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
endtask

task automatic test_fan_vertex();
  car_tb_draw_t draw = draw_default();
  send_token(draw);
  fan_run("fan_1x_center", 30 * 256, 30 * 256, 50 * 256, 46 * 256, 40 * 256 + 128, 37 * 256 + 128, 3, 1'b0);
  fan_run("fan_1x_offgrid", 80 * 256 + 13, 30 * 256 + 99, 95 * 256 + 1, 52 * 256 + 7, 88 * 256 + 201, 41 * 256 + 3, 5, 1'b0);
  fan_run("fan_1x_small", 120 * 256 + 128, 30 * 256 + 128, 124 * 256 + 128, 33 * 256 + 128, 122 * 256 + 128, 31 * 256 + 128, 2, 1'b0);
  draw.msaa4x = 1'b1;
  send_token(draw);
  for (int s = 0; s < 4; s++) begin
    int cx = (200 + 30 * s) * 256 + int'(committed_q.pattern[s].x);
    int cy = 40 * 256 + int'(committed_q.pattern[s].y);
    fan_run($sformatf("fan_4x_sample%0d", s), (190 + 30 * s) * 256, 30 * 256 + 50, (210 + 30 * s) * 256 + 7,
            50 * 256, cx, cy, 2 + s, 1'b1);
  end
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
endtask

// Vertices sit on sample positions, so edges and vertices pass exactly through samples
task automatic test_edges_exact();
  car_tb_draw_t draw = draw_default();
  send_token(draw);
  mesh_run("exact_1x_2x2", 10 * 256 + 128, 10 * 256 + 128, 42 * 256 + 128, 34 * 256 + 128, 16, 12, 0, 1'b0);
  mesh_run("exact_1x_3x3", 60 * 256 + 128, 10 * 256 + 128, 90 * 256 + 128, 37 * 256 + 128, 10, 9, 0, 1'b0);
  mesh_run("exact_1x_4x2", 100 * 256 + 128, 10 * 256 + 128, 132 * 256 + 128, 26 * 256 + 128, 8, 8, 0, 1'b0);
  mesh_run("exact_1x_1x1", 150 * 256 + 128, 10 * 256 + 128, 166 * 256 + 128, 26 * 256 + 128, 16, 16, 0, 1'b0);
  draw.msaa4x = 1'b1;
  send_token(draw);
  for (int s = 0; s < 4; s++) begin
    int ox = int'(committed_q.pattern[s].x);
    int oy = int'(committed_q.pattern[s].y);
    mesh_run($sformatf("exact_4x_sample%0d", s), (200 + 40 * s) * 256 + ox, 10 * 256 + oy,
             (224 + 40 * s) * 256 + ox, 28 * 256 + oy, 8, 6, 0, 1'b1);
  end
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
endtask

// THIN AND DEGENERATE TRIANGLES

task automatic test_slivers();
  car_tb_draw_t draw = draw_default();
  send_token(draw);

  // Closed meshes a few subpixels wide around a row or column of pixel centers
  mesh_run("sliver_row", 20 * 256, 40 * 256 + 127, 220 * 256, 40 * 256 + 130, 4, 1, 0, 1'b0);
  mesh_run("sliver_column", 300 * 256 + 127, 10 * 256, 300 * 256 + 129, 160 * 256, 1, 5, 0, 1'b0);
  mesh_run("sliver_wide", 20 * 256 + 3, 60 * 256 + 40, 420 * 256 + 9, 61 * 256 + 250, 8, 1, 0, 1'b0);

  // Random long slivers and one-subpixel-wide triangles
  sink_mode = 1;
  for (int n = 0; n < scaled(60); n++) begin
    real angle = rng.uniform(0.0, 6.283185);
    real length = rng.uniform(30.0, 300.0);
    real width = rng.uniform(0.004, 1.0);
    real x0 = rng.uniform(400.0, 700.0);
    real y0 = rng.uniform(300.0, 600.0);
    real x1 = x0 + length * $cos(angle);
    real y1 = y0 + length * $sin(angle);
    front.tri_shuffled(vtx_px(x0, y0), vtx_px(x1, y1),
                       vtx_px(x1 - width * $sin(angle), y1 + width * $cos(angle)));
  end
  for (int n = 0; n < scaled(20); n++) begin
    int x = (rng.range(10, 500)) * 256 + (rng.chance(50) ? 128 : rng.range(0, 255));
    int y = (rng.range(200, 300)) * 256 + rng.range(0, 255);
    int height = rng.range(256, 40 * 256);
    front.tri_shuffled(vtx_sub(x, y), vtx_sub(x + 1, y + height), vtx_sub(x, y + height));
    front.tri_shuffled(vtx_sub(x, y), vtx_sub(x + height, y + 1), vtx_sub(x + height, y));
  end
  drain();
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
endtask

task automatic test_zero_area();
  car_tb_draw_t draw = draw_default();
  int           zero_prims[$];
  int           good_prims[$];
  int           prim = 1000;
  logic [31:0]  culled_before;
  logic [31:0]  culled_after;
  draw.prim_base = 32'd1000;
  draw.msaa4x = 1'b1;
  send_token(draw);
  apb_read(CarRegCntCulled, culled_before);
  for (int n = 0; n < scaled(40); n++) begin
    int x = rng.range(20, 600) * 256 + rng.range(0, 255);
    int y = rng.range(20, 400) * 256 + rng.range(0, 255);
    int dx = rng.range(-3000, 3000);
    int dy = rng.range(-3000, 3000);
    case (n % 5)
      0: front.triangle(vtx_sub(x, y), vtx_sub(x + dx, y + dy), vtx_sub(x + 2 * dx, y + 2 * dy));
      1: front.triangle(vtx_sub(x, y), vtx_sub(x + 3 * dx, y + 3 * dy), vtx_sub(x + dx, y + dy));
      2: front.triangle(vtx_sub(x, y), vtx_sub(x, y), vtx_sub(x + dx, y + dy));
      3: front.triangle(vtx_sub(x, y), vtx_sub(x, y), vtx_sub(x, y));
      default: front.triangle(vtx_sub(x, y), vtx_sub(x + dx, y), vtx_sub(x - dx, y));
    endcase
    zero_prims.push_back(prim++);
    plain_tri(rng.range(0, 600), rng.range(0, 400));
    good_prims.push_back(prim++);
  end
  drain();
  apb_read(CarRegCntCulled, culled_after);
  if (culled_after - culled_before != zero_prims.size()) begin
    tb_fail($sformatf("zero_area: CNT_CULLED rose by %0d, expected %0d", culled_after - culled_before,
                      zero_prims.size()));
  end
  foreach (zero_prims[n]) expect_rendered(zero_prims[n], 1'b0, "zero_area");
  foreach (good_prims[n]) expect_rendered(good_prims[n], 1'b1, "zero_area");
endtask

// GUARD BAND AND INVALID VERTICES

int case_prim;

task automatic guard_case(logic [31:0] value, bit on_y, bit far_side, bit rejected, string name);
  car_tb_vtx_t  a;
  car_tb_vtx_t  b;
  car_tb_vtx_t  c;
  logic [255:0] data;
  logic [31:0]  rejected_before;
  logic [31:0]  rejected_after;
  int           inner = far_side ? 16350 : 20;
  apb_read(CarRegCntReject, rejected_before);
  a = vtx_px(100.0, 100.0);
  b = vtx_px(real'(inner), 96.0);
  c = vtx_px(real'(inner), 108.0);
  if (on_y) begin
    b = vtx_px(96.0, real'(inner));
    c = vtx_px(108.0, real'(inner));
  end
  data = vertex_data(a);
  if (on_y) data[63:32] = value;
  else data[31:0] = value;
  front.tri_data(data, vertex_data(b), vertex_data(c));
  drain();
  expect_rendered(case_prim, !rejected, name);
  expect_err(rejected ? 3'b100 : 3'b000, name);
  apb_read(CarRegCntReject, rejected_after);
  if (rejected_after - rejected_before != 32'(rejected)) begin
    tb_fail($sformatf("%s: CNT_REJECTED rose by %0d", name, rejected_after - rejected_before));
  end
  case_prim++;
endtask

task automatic test_guard_band();
  car_tb_draw_t draw = draw_default();
  logic [255:0] data;
  case_prim = 500;
  draw.prim_base = 32'd500;
  send_token(draw);
  guard_case(32'h46ff_ffff, 1'b0, 1'b1, 1'b1, "x=32767.998046875");
  guard_case(32'h46ff_fffe, 1'b0, 1'b1, 1'b0, "x=32767.99609375");
  guard_case(32'hc700_0000, 1'b0, 1'b0, 1'b0, "x=-32768.0");
  guard_case(32'hc700_0001, 1'b0, 1'b0, 1'b1, "x=-32768.00390625");
  guard_case(32'h46ff_ffff, 1'b1, 1'b1, 1'b1, "y=32767.998046875");
  guard_case(32'h46ff_fffe, 1'b1, 1'b1, 1'b0, "y=32767.99609375");
  guard_case(32'hc700_0000, 1'b1, 1'b0, 1'b0, "y=-32768.0");
  guard_case(32'hc700_0001, 1'b1, 1'b0, 1'b1, "y=-32768.00390625");

  // An invalid field wins over the guard band
  data = vertex_data(vtx_px(10.0, 10.0));
  data[31:0] = 32'h46ff_ffff;
  data[95:64] = CarFpQnan;
  front.tri_data(data, vertex_data(vtx_px(20.0, 10.0)), vertex_data(vtx_px(20.0, 30.0)));
  drain();
  expect_rendered(case_prim, 1'b0, "guard and NaN");
  expect_err(3'b010, "guard and NaN");
endtask

task automatic invalid_case(int field, logic [31:0] value, int uv_sets, bit rejected, string name);
  car_tb_draw_t draw = draw_default();
  logic [255:0] data;
  draw.uv_sets   = 2'(uv_sets);
  draw.prim_base = 32'(case_prim);
  send_token(draw);
  data = vertex_data(vtx_px(30.0, 30.0));
  data[32*field +: 32] = value;
  case (rng.range(0, 2))
    0: front.tri_data(data, vertex_data(vtx_px(50.0, 31.0)), vertex_data(vtx_px(35.0, 52.0)));
    1: front.tri_data(vertex_data(vtx_px(35.0, 52.0)), data, vertex_data(vtx_px(50.0, 31.0)));
    default: front.tri_data(vertex_data(vtx_px(50.0, 31.0)), vertex_data(vtx_px(35.0, 52.0)), data);
  endcase
  drain();
  expect_rendered(case_prim, !rejected, name);
  expect_err(rejected ? 3'b010 : 3'b000, name);
  case_prim++;
endtask

task automatic test_invalid_vertex();
  case_prim = 7000;
  // Fields: 0 x, 1 y, 2 z, 3 w, 4 u0, 5 v0, 6 u1, 7 v1
  invalid_case(0, CarFpQnan, 0, 1'b1, "x NaN");
  invalid_case(1, CarFpPosInf, 0, 1'b1, "y +inf");
  invalid_case(2, 32'hff80_0000, 0, 1'b1, "z -inf");
  invalid_case(2, 32'h7f80_0001, 0, 1'b1, "z signalling NaN");
  invalid_case(3, CarFpQnan, 0, 1'b1, "w NaN");
  invalid_case(3, 32'h0000_0000, 0, 1'b1, "w +0");
  invalid_case(3, 32'h8000_0000, 0, 1'b1, "w -0");
  invalid_case(3, 32'h0000_0001, 0, 1'b1, "w denormal");
  invalid_case(3, 32'h807f_ffff, 0, 1'b1, "w negative denormal");
  invalid_case(3, 32'hbf80_0000, 0, 1'b1, "w -1");
  invalid_case(3, CarFpPosInf, 0, 1'b1, "w +inf");
  invalid_case(3, 32'h0080_0000, 0, 1'b0, "w smallest normal");
  invalid_case(2, 32'h0000_0010, 0, 1'b0, "z denormal");
  invalid_case(4, CarFpQnan, 0, 1'b0, "u0 NaN, no uv set");
  invalid_case(7, CarFpPosInf, 0, 1'b0, "v1 inf, no uv set");
  invalid_case(6, CarFpQnan, 1, 1'b0, "u1 NaN, one uv set");
  invalid_case(7, 32'hff80_0000, 1, 1'b0, "v1 -inf, one uv set");
  invalid_case(5, CarFpPosInf, 1, 1'b1, "v0 inf, one uv set");
  invalid_case(4, CarFpQnan, 2, 1'b1, "u0 NaN, two uv sets");
  invalid_case(7, CarFpQnan, 2, 1'b1, "v1 NaN, two uv sets");
  invalid_case(6, CarFpQnan, 3, 1'b1, "u1 NaN, uv_sets 3");
  invalid_case(4, 32'h0000_0001, 2, 1'b0, "u0 denormal, two uv sets");
endtask

// CULLING AND CLIPPING

task automatic test_cull_modes();
  int prim = 100;
  for (int cull = 0; cull < 4; cull++) begin
    for (int ccw = 0; ccw < 2; ccw++) begin
      car_tb_draw_t draw = draw_default();
      int           first = prim;
      draw.cull      = 2'(cull);
      draw.front_ccw = ccw[0];
      draw.msaa4x    = rng.chance(50);
      draw.uv_sets   = 2'(rng.range(0, 2));
      draw.prim_base = 32'(prim);
      send_token(draw);
      for (int n = 0; n < 4; n++) begin
        int x = 20 + 40 * n;
        int y = 20 + 40 * cull + 20 * ccw;
        if (n % 2 == 0) front.tri_shuffled(vtx_px(x, y), vtx_px(x + 15.5, y + 2.25), vtx_px(x + 3.0, y + 14.0), 1'b0);
        else front.tri_shuffled(vtx_px(x, y), vtx_px(x + 3.0, y + 14.0), vtx_px(x + 15.5, y + 2.25), 1'b0);
        prim++;
      end
      drain();
      for (int n = 0; n < 4; n++) begin
        bit clockwise = (n % 2 == 0);
        bit front_facing = ccw ? !clockwise : clockwise;
        bit culled = (cull == 1 && front_facing) || (cull == 2 && !front_facing);
        string name = $sformatf("cull %0d front_ccw %0d %s", cull, ccw, clockwise ? "cw" : "ccw");
        expect_rendered(first + n, !culled, name);
        if (!culled && prim_rendered(first + n) && prim_front[first + n] != front_facing) begin
          tb_fail($sformatf("%s: front bit %b, expected %b", name, prim_front[first + n], front_facing));
        end
      end
    end
  end
endtask

task automatic test_clip();
  car_tb_draw_t draw = draw_default();
  logic [31:0]  value;
  int           prim = 2000;

  // Viewport at x 8192 with the largest width, so quad x needs 14 bits
  set_viewport(8192, 100, 20000, 200);
  apb_read(CarRegVpSize, value);
  apb_commit();
  draw.prim_base = 32'd2000;
  draw.uv_sets = 2'd1;
  send_token(draw);
  clip_from_committed();
  if (clip_x1 != 8192 + 16383) tb_fail($sformatf("clip: viewport right edge %0d", clip_x1));
  front.triangle(vtx_px(24560.0, 120.0), vtx_px(24600.0, 124.0), vtx_px(24570.0, 150.0));
  front.triangle(vtx_px(8180.0, 95.0), vtx_px(8210.0, 98.0), vtx_px(8185.0, 130.0));
  front.triangle(vtx_px(9000.0, 290.0), vtx_px(9030.0, 292.0), vtx_px(9005.0, 320.0));
  front.triangle(vtx_px(100.0, 150.0), vtx_px(130.0, 152.0), vtx_px(105.0, 180.0));
  front.triangle(vtx_px(24576.0, 150.0), vtx_px(24600.0, 152.0), vtx_px(24580.0, 180.0));
  drain();
  expect_rendered(2000, 1'b1, "clip right");
  expect_rendered(2001, 1'b1, "clip left top");
  expect_rendered(2002, 1'b1, "clip bottom");
  expect_rendered(2003, 1'b0, "clip outside left");
  expect_rendered(2004, 1'b0, "clip outside right");

  // Scissor staged only, then committed without a token, then taken by a token
  set_scissor(1'b1, 9000, 150, 9016, 160);
  draw.prim_base = 32'd2100;
  send_token(draw);
  front.triangle(vtx_px(8990.0, 140.0), vtx_px(9040.0, 141.0), vtx_px(8995.0, 190.0));
  drain();
  apb_commit();
  front.triangle(vtx_px(8990.0, 140.0), vtx_px(9040.0, 141.0), vtx_px(8995.0, 190.0));
  drain();
  draw.prim_base = 32'd2200;
  send_token(draw);
  clip_from_committed();
  front.triangle(vtx_px(8990.0, 140.0), vtx_px(9040.0, 141.0), vtx_px(8995.0, 190.0));
  front.triangle(vtx_px(9100.0, 140.0), vtx_px(9140.0, 141.0), vtx_px(9105.0, 190.0));
  drain();
  if (prim_quads[2100] <= prim_quads[2200]) tb_fail("clip: staged scissor changed the draw before its token");
  if (prim_quads[2101] != prim_quads[2100]) tb_fail("clip: commit without a token changed the draw");
  expect_rendered(2200, 1'b1, "scissor inside");
  expect_rendered(2201, 1'b0, "scissor outside");

  // Empty viewport and scissor with x1 <= x0
  drain();
  clip_check = 1'b0;
  set_viewport(0, 0, 0, 100);
  set_scissor(1'b0, 0, 0, 0, 0);
  apb_commit();
  draw.prim_base = 32'd2300;
  send_token(draw);
  plain_tri(10, 10);
  set_viewport(0, 0, 16384, 16384);
  set_scissor(1'b1, 50, 50, 40, 60);
  apb_commit();
  draw.prim_base = 32'd2310;
  send_token(draw);
  plain_tri(40, 50);
  set_scissor(1'b1, 0, 0, 16384, 16384);
  apb_commit();
  draw.prim_base = 32'd2320;
  send_token(draw);
  plain_tri(16370, 16370);
  drain();
  expect_rendered(2300, 1'b0, "zero width viewport");
  expect_rendered(2310, 1'b0, "inverted scissor");
  expect_rendered(2320, 1'b1, "scissor at the screen corner");
  clip_check = 1'b0;
endtask

// MALFORMED PACKETS

task automatic malformed_good(longint expected_prim, string name);
  
  plain_tri(rng.range(10, 300), rng.range(10, 300));
  drain();
  if (last_prim != expected_prim) tb_fail($sformatf("%s: next good triangle has ID %0d, expected %0d",
                                                    name, last_prim, expected_prim));
endtask

task automatic vbeat(bit last);
  front.raw(vertex_data(vtx_px(rng.uniform(10.0, 300.0), rng.uniform(10.0, 300.0))), 1'b0, last);
endtask

task automatic test_malformed();
  car_tb_draw_t draw = draw_default();
  logic [31:0]  malformed_before;
  logic [31:0]  malformed_after;
  apb_read(CarRegCntMalform, malformed_before);

  // Six beats with tlast only on the sixth
  draw.prim_base = 32'd100;
  send_token(draw);
  repeat (5) vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(102, "missing tlast");
  expect_err(3'b001, "missing tlast");

  // Token inside a packet splits it in two damaged packets
  draw.prim_base = 32'd200;
  send_token(draw);
  vbeat(1'b0);
  vbeat(1'b0);
  draw.prim_base = 32'd300;
  send_token(draw, 1'b0);
  vbeat(1'b1);
  malformed_good(301, "token inside");

  // Early tlast on the first and second beat
  draw.prim_base = 32'd400;
  send_token(draw);
  vbeat(1'b1);
  malformed_good(401, "tlast on beat 1");
  vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(403, "tlast on beat 2");

  // Seven beats consume three IDs, four beats two
  repeat (6) vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(407, "seven beats");
  repeat (3) vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(410, "four beats");

  // Token after the first beat, the rest ends with tlast on the second beat after it
  draw.prim_base = 32'd500;
  send_token(draw);
  vbeat(1'b0);
  draw.prim_base = 32'd600;
  send_token(draw, 1'b1);
  vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(601, "token after one beat");
  expect_err(3'b001, "malformed");

  apb_read(CarRegCntMalform, malformed_after);
  if (malformed_after - malformed_before != 9) begin
    tb_fail($sformatf("CNT_MALFORMED rose by %0d, expected 9", malformed_after - malformed_before));
  end

  // A token with tlast low is a whole packet
  draw.prim_base = 32'd700;
  send_token(draw, 1'b0);
  malformed_good(700, "token without tlast");
  expect_err(3'b000, "token without tlast");
endtask

// PERSPECTIVE

task automatic test_floor_perspective();
  sink_mode = 0;
  for (int deriv = 0; deriv < 2; deriv++) begin
    for (int uv = 0; uv < 3; uv++) begin
      car_tb_draw_t draw = draw_default();
      draw.deriv_quad = deriv[0];
      draw.uv_sets    = 2'(uv);
      draw.msaa4x     = (uv == 1);
      draw.log2_w0    = 4'(rng.range(4, 12));
      draw.log2_h0    = 4'(rng.range(4, 12));
      send_token(draw);
      floor_plane(front, 100, 100, 32.0, 65536.0, 1'b1);
      floor_plane(front, 200, 60, 24.0, 4096.0, 1'b0);
      floor_plane(front, 300, 30, 40.0, 65536.0, 1'b0);
      floor_plane(front, 420, 150, 20.0, 256.0, 1'b1);
      for (int n = 0; n < scaled(20); n++) begin
        random_tri(front, rng.range(0, 600), rng.range(200, 500), 40, rng.uniform(20.0, 400.0), 16);
      end
      drain();
    end
  end
endtask

// HORIZON OF A FLOOR IN 4X
// The far edge runs between pixel centers and samples of one row, so those pixels have covered
// samples but an uncovered center, next to a w ratio of 2^16.
task automatic test_horizon_4x();
  sink_mode = 0;
  for (int deriv = 0; deriv < 2; deriv++) begin
    car_tb_draw_t draw = draw_default();
    car_tb_vtx_t  far_left;
    car_tb_vtx_t  far_right;
    car_tb_vtx_t  near;
    draw.msaa4x     = 1'b1;
    draw.uv_sets    = 2'd1;
    draw.deriv_quad = deriv[0];
    draw.log2_w0    = 4'd10;
    draw.log2_h0    = 4'd10;
    send_token(draw);

    far_left     = vtx_px(50.0, 100.6);
    far_left.w   = 65536.0;
    far_left.u0  = 0.0;
    far_left.v0  = 1.0;
    far_right    = vtx_px(150.0, 100.6);
    far_right.w  = 65536.0;
    far_right.u0 = 1.0;
    far_right.v0 = 1.0;
    near         = vtx_px(100.0, 1100.6);
    near.w       = 1.0;
    near.u0      = 0.5;
    near.v0      = 0.0;
    front.triangle(far_left, far_right, near);
    front.triangle(near, far_left, far_right);
    drain();
  end
endtask

// DRAW STATE CHANGES AND REGISTER RACES

task automatic random_triangles(int count, int max_area);
  for (int n = 0; n < count; n++) begin
    random_tri(front, rng.range(0, 900), rng.range(0, 700), 40, rng.uniform(0.5, real'(max_area)), rng.range(0, 16));
  end
endtask

task automatic test_mode_change();
  sink_mode = 2;
  drv_mode  = 1;
  for (int d = 0; d < scaled(30); d++) begin
    send_token(draw_random());
    random_triangles(rng.range(3, 8), 200);
  end
  drain();
endtask

task automatic random_staging_write();
  case (rng.range(0, 6))
    0: apb_write(CarRegVpOrigin, {2'b00, 14'(rng.range(0, 40)), 2'b00, 14'(rng.range(0, 40))});
    1: apb_write(CarRegVpSize, rng.chance(20) ? rng.u32() : {1'b0, 15'(rng.range(300, 17000)), 1'b0, 15'(rng.range(300, 17000))},
                 rng.chance(80) ? 4'hf : 4'(rng.range(0, 15)));
    2: apb_write(CarRegScCtrl, 32'(rng.range(0, 1)));
    3: apb_write(CarRegScMin, {1'b0, 15'(rng.range(0, 60)), 1'b0, 15'(rng.range(0, 60))});
    4: apb_write(CarRegScMax, {1'b0, 15'(rng.range(500, 2000)), 1'b0, 15'(rng.range(500, 2000))});
    5: apb_write(CarRegSample01, rng.u32(), 4'(rng.range(0, 15)));
    default: apb_write(CarRegSample23, rng.u32(), 4'(rng.range(0, 15)));
  endcase
endtask

// Commit write and token handshake aimed at the same edge
task automatic commit_with_token(car_tb_draw_t draw);
  bit taken;
  drain();
  drv_enable = 1'b0;
  @(posedge clk_i);
  psel_i    <= 1'b1;
  penable_i <= 1'b0;
  pwrite_i  <= 1'b1;
  paddr_i   <= CarRegCommit;
  pwdata_i  <= 32'h1;
  pstrb_i   <= 4'hf;
  @(posedge clk_i);
  penable_i       <= 1'b1;
  s_axis_tvalid_i <= 1'b1;
  s_axis_tdata_i  <= token_data(draw);
  s_axis_tuser_i  <= 1'b1;
  s_axis_tlast_i  <= 1'b1;
  @(negedge clk_i);
  taken = s_axis_tready_o;
  @(posedge clk_i);
  psel_i    <= 1'b0;
  penable_i <= 1'b0;
  while (!taken) begin
    @(negedge clk_i);
    taken = s_axis_tready_o;
    @(posedge clk_i);
  end
  s_axis_tvalid_i <= 1'b0;
  drv_enable = 1'b1;
  #0.1;
endtask

task automatic test_regs_race();
  car_tb_draw_t draw = draw_default();
  sink_mode = 1;
  drv_mode  = 1;
  fork
    begin
      for (int d = 0; d < scaled(30); d++) begin
        send_token(draw_random());
        random_triangles(rng.range(2, 6), 150);
        while (front.beats.size() > 40) @(posedge clk_i);
      end
    end
    begin
      for (int n = 0; n < scaled(120); n++) begin
        random_staging_write();
        if (rng.chance(30)) apb_commit();
        wait_cycles(rng.range(0, 20));
      end
    end
  join
  drain();

  // Same-edge commit: the token keeps the set committed before the write
  set_viewport(0, 0, 16384, 16384);
  set_scissor(1'b0, 0, 0, 0, 0);
  apb_commit();
  sink_mode = 0;
  for (int n = 0; n < 4; n++) begin
    int unsigned collisions = commit_token_collisions;
    draw = draw_default();
    draw.prim_base = 32'(9000 + 10 * n);
    set_viewport(0, 0, 8, 8);
    commit_with_token(draw);
    collisions = commit_token_collisions - collisions;
    plain_tri(100, 100);
    draw.prim_base = 32'(9005 + 10 * n);
    send_token(draw);
    plain_tri(100, 100);
    drain();
    expect_rendered(9000 + 10 * n, collisions != 0, collisions != 0 ? "token with same-edge commit" : "token after commit");
    expect_rendered(9005 + 10 * n, 1'b0, "token after commit");
    set_viewport(0, 0, 16384, 16384);
    apb_commit();
  end
  if (commit_token_collisions == 0) tb_fail("no commit completed in the same cycle as a token");
  $display("TB: %0d commit and token collisions", commit_token_collisions);
endtask

// REGISTERS

task automatic test_regs();
  logic [31:0] value;
  bit          error;
  logic [11:0] unmapped[6] = '{12'h00c, 12'h05c, 12'h038, 12'h03c, 12'h058, 12'hffc};

  // Reset values
  check_reg(CarRegId, 32'h4341_5201, "ID");
  check_reg(CarRegStatus, 32'h0, "STATUS");
  check_reg(CarRegCommit, 32'h0, "COMMIT");
  check_reg(CarRegVpOrigin, 32'h0, "VP_ORIGIN");
  check_reg(CarRegVpSize, 32'h4000_4000, "VP_SIZE");
  check_reg(CarRegScCtrl, 32'h0, "SC_CTRL");
  check_reg(CarRegScMin, 32'h0, "SC_MIN");
  check_reg(CarRegScMax, 32'h0, "SC_MAX");
  check_reg(CarRegSample01, 32'h60e0_2060, "SAMPLE01");
  check_reg(CarRegSample23, 32'he0a0_a020, "SAMPLE23");
  check_reg(CarTbRegBinCtrl, 32'h0, "BIN_CTRL");
  check_reg(CarRegErr, 32'h0, "ERR");
  check_reg(CarRegIrqEn, 32'h0, "IRQ_EN");
  for (int a = 12'h040; a <= 12'h054; a += 4) check_reg(12'(a), 32'h0, "counter");

  // Unused bits, saturation and byte strobes
  apb_write(CarRegVpOrigin, 32'hffff_ffff);
  check_reg(CarRegVpOrigin, 32'h3fff_3fff, "VP_ORIGIN all ones");
  apb_write(CarRegVpSize, 32'hffff_ffff);
  check_reg(CarRegVpSize, 32'h4000_4000, "VP_SIZE all ones");
  apb_write(CarRegVpSize, 32'h4001_3fff);
  check_reg(CarRegVpSize, 32'h4000_3fff, "VP_SIZE 16385 and 16383");
  apb_write(CarRegVpSize, 32'h0100_0100);
  apb_write(CarRegVpSize, 32'h0000_0023, 4'b0001);
  check_reg(CarRegVpSize, 32'h0100_0123, "VP_SIZE low byte");
  apb_write(CarRegScCtrl, 32'hffff_fffe);
  check_reg(CarRegScCtrl, 32'h0, "SC_CTRL even");
  apb_write(CarRegScMin, 32'hffff_ffff);
  check_reg(CarRegScMin, 32'h7fff_7fff, "SC_MIN all ones");
  apb_write(CarRegScMax, 32'h1234_5678, 4'b0101);
  check_reg(CarRegScMax, 32'h0034_0078, "SC_MAX lanes 0 and 2");
  apb_write(CarRegIrqEn, 32'hffff_fff8);
  check_reg(CarRegIrqEn, 32'h0, "IRQ_EN upper bits");
  apb_write(CarTbRegBinCtrl, 32'hffff_ffff);
  check_reg(CarTbRegBinCtrl, 32'h1, "BIN_CTRL all ones");
  apb_write(CarTbRegBinCtrl, 32'h0, 4'b1110);
  check_reg(CarTbRegBinCtrl, 32'h1, "BIN_CTRL without strobe 0");
  apb_write(CarTbRegBinCtrl, 32'hffff_fffe);
  check_reg(CarTbRegBinCtrl, 32'h0, "BIN_CTRL even");
  for (int n = 0; n < 40; n++) begin
    logic [11:0] addr = 12'(rng.range(4, 10) * 4);
    apb_write(addr, rng.u32(), 4'(rng.range(0, 15)));
    apb_read(addr, value);
    apb_read(addr + 12'(rng.range(1, 3)), value);
  end

  // Error responses
  foreach (unmapped[n]) begin
    apb_access(1'b0, unmapped[n], '0, 4'h0, value, error);
    if (!error || value !== 0) tb_fail($sformatf("unmapped read 0x%03h: pslverr %b data 0x%08h", unmapped[n], error, value));
    apb_access(1'b1, unmapped[n], 32'hffff_ffff, 4'hf, value, error);
    if (!error) tb_fail($sformatf("unmapped write 0x%03h without pslverr", unmapped[n]));
  end
  apb_access(1'b1, CarRegId, 32'h0, 4'hf, value, error);
  if (!error) tb_fail("ID write without pslverr");
  check_reg(CarRegId, CarIdValue, "ID after write");
  apb_access(1'b1, CarRegCntQuads, 32'h1234, 4'hf, value, error);
  if (!error) tb_fail("counter write without pslverr");
  apb_access(1'b1, CarRegStatus, 32'h1, 4'hf, value, error);
  if (!error) tb_fail("STATUS write without pslverr");
  apb_access(1'b1, CarRegCommit, 32'h0, 4'hf, value, error);
  if (error) tb_fail("COMMIT write with pslverr");

  // Restore a usable set
  set_viewport(0, 0, 16384, 16384);
  set_scissor(1'b0, 0, 0, 0, 0);
  apb_commit();

  // COMMIT needs strobe 0 and data bit 0
  set_scissor(1'b1, 22, 22, 26, 25);
  apb_write(CarRegCommit, 32'h1, 4'b1110);
  apb_write(CarRegCommit, 32'hffff_fffe, 4'b1111);
  begin
    car_tb_draw_t draw = draw_default();
    draw.prim_base = 32'd300;
    send_token(draw);
    plain_tri(20, 20);
    drain();
    apb_commit();
    draw.prim_base = 32'd400;
    send_token(draw);
    plain_tri(20, 20);
    drain();
    if (!prim_rendered(300) || !prim_rendered(400) || prim_quads[300] <= prim_quads[400]) begin
      tb_fail($sformatf("COMMIT strobe and data bit: %0d quads before the full commit, %0d after",
                        prim_rendered(300) ? prim_quads[300] : 0, prim_rendered(400) ? prim_quads[400] : 0));
    end
  end
  set_scissor(1'b0, 0, 0, 0, 0);
  apb_commit();

  // ERR is write-one-to-clear and drives irq_o through IRQ_EN
  apb_write(CarRegIrqEn, 32'h7);
  vbeat(1'b1);
  drain();
  if (irq_o !== 1'b1) tb_fail("irq_o low with ERR.malformed and its enable set");
  apb_write(CarRegErr, 32'h6);
  check_reg(CarRegErr, 32'h1, "ERR after writing zeros to bit 0");
  apb_write(CarRegErr, 32'h1, 4'b0000);
  check_reg(CarRegErr, 32'h1, "ERR after a write without strobes");
  apb_write(CarRegErr, 32'h1);
  @(negedge clk_i);
  if (irq_o !== 1'b1) tb_fail("irq_o fell in the cycle the ERR clear completed");
  @(negedge clk_i);
  if (irq_o !== 1'b0) tb_fail("irq_o still high one cycle after the ERR clear");
  check_reg(CarRegErr, 32'h0, "ERR after clear");
  begin
    logic [255:0] data = vertex_data(vtx_px(10.0, 10.0));
    data[127:96] = 32'h0;
    front.tri_data(data, vertex_data(vtx_px(20.0, 10.0)), vertex_data(vtx_px(20.0, 30.0)));
  end
  apb_write(CarRegIrqEn, 32'h1);
  drain();
  check_reg(CarRegErr, 32'h2, "ERR after an invalid vertex");
  if (irq_o !== 1'b0) tb_fail("irq_o high with the invalid-vertex flag disabled");
  apb_write(CarRegIrqEn, 32'h2);
  @(negedge clk_i);
  if (irq_o !== 1'b0) tb_fail("irq_o rose in the cycle the IRQ_EN write completed");
  @(negedge clk_i);
  if (irq_o !== 1'b1) tb_fail("irq_o low one cycle after enabling the set flag");

  // STATUS.busy with the output stalled
  sink_mode = 3;
  send_token(draw_default());
  plain_tri(50, 50);
  wait_cycles(100);
  if (sb.outstanding() == 0) tb_fail("STATUS: the stalled triangle has already left");
  check_reg(CarRegStatus, 32'h1, "STATUS while stalled");
  sink_mode = 0;
  drain();
  check_reg(CarRegStatus, 32'h0, "STATUS when idle");
endtask

// RESET IN TRAFFIC

task automatic test_reset_mid();
  for (int it = 0; it < 3; it++) begin
    car_tb_draw_t draw = draw_random();
    logic [31:0]  rdata;
    bit           error;
    draw.cull = 2'd0;
    perf_clear();
    sink_mode = (it == 2) ? 0 : 1;
    drv_mode  = (it == 1) ? 1 : 0;
    send_token(draw);
    // Not scaled: the stall and the partial packet below need this much traffic in flight
    random_triangles(60, 300);

    // Stall the output or wait for a partial packet at the input
    wait (out_quads > 20);
    if (it == 0) begin
      sink_mode = 3;
      wait_cycles(200);
    end else if (it == 1) begin
      wait (s_axis_tvalid_i && !s_axis_tuser_i[0] && !s_axis_tlast_i);
    end
    fork
      apb_access(1'b1, CarRegScMin, 32'h0005_0007, 4'hf, rdata, error);
      begin
        wait (psel_i && penable_i);
        #0.7;
        drv_enable = 1'b0;
        rst_ni = 1'b0;
        front.beats.delete();
        s_axis_tvalid_i = 1'b1;
        s_axis_tdata_i  = token_data(draw_default());
        s_axis_tuser_i  = 1'b1;
        s_axis_tlast_i  = 1'b1;
        repeat (5) @(posedge clk_i);
        rst_ni <= 1'b1;
        hold_beat_until_taken(4);
      end
    join
    check_first_cycles($sformatf("reset_mid %0d", it), 1'b1, 1'b1);
    if (error) tb_fail("APB write after reset with pslverr");
    check_reg(CarRegScMin, 32'h0005_0007, "SC_MIN written across reset");
    check_reg(CarRegCntTokens, 32'h0, "CNT_TOKENS right after reset");

    sink_mode = 1;
    send_token(draw);
    random_triangles(scaled(30), 200);
    drain();
    check_registers();
  end
  if (reset_cycle_checked != 4) tb_fail($sformatf("cover: first cycles checked after %0d of 4 resets", reset_cycle_checked));
endtask

// RESET FROM IDLE

// Keep the offered beat valid until it is taken, for at most limit cycles
task automatic hold_beat_until_taken(int limit);
  bit taken = 1'b0;
  for (int n = 0; n < limit && !taken; n++) begin
    @(negedge clk_i);
    taken = s_axis_tready_o === 1'b1 && rst_ni === 1'b1;
    @(posedge clk_i);
  end
  s_axis_tvalid_i <= 1'b0;
  drv_enable = 1'b1;
  #0.1;
endtask

task automatic check_first_cycles(string name, bit beat_offered, bit apb_offered);
  if (beat_offered && in_first_after_reset != 2) begin
    tb_fail($sformatf("%s: input beat offered in cycle 1 accepted in cycle %0d after reset, expected 2",
                      name, in_first_after_reset));
  end
  if (apb_offered && apb_first_after_reset != 2) begin
    tb_fail($sformatf("%s: APB access offered in cycle 1 completed in cycle %0d after reset, expected 2",
                      name, apb_first_after_reset));
  end
endtask

task automatic test_reset_idle();
  int resets = 0;
  for (int it = 0; it < 12; it++) begin
    car_tb_draw_t draw = draw_random();
    int           hold = rng.range(2, 6);
    int           apb_mode = it % 3;        // 0 access phase in cycle 1, 1 setup phase in cycle 1, 2 none
    bit           beat_in_reset = (it / 3) % 2 == 1;
    bit           write = (it / 6) % 2 == 1;
    logic [31:0]  value = {1'b0, 15'(rng.range(0, 16383)), 1'b0, 15'(rng.range(0, 16383))};
    logic [31:0]  rdata;
    bit           error;
    string        name = $sformatf("reset_idle %0d (%0d reset cycles, APB %s %s, beat from %s)", it,
                                   hold, write ? "write" : "read",
                                   apb_mode == 0 ? "access in cycle 1" : apb_mode == 1 ? "setup in cycle 1" : "none",
                                   beat_in_reset ? "reset" : "cycle 1");
    draw.cull = 2'd0;
    drain();

    // Reset with a token beat and an APB access offered around its release
    drv_enable = 1'b0;
    @(posedge clk_i);
    #0.4;
    rst_ni = 1'b0;
    resets++;
    if (beat_in_reset) begin
      s_axis_tvalid_i = 1'b1;
      s_axis_tdata_i  = token_data(draw);
      s_axis_tuser_i  = 1'b1;
      s_axis_tlast_i  = 1'b1;
    end
    fork
      if (apb_mode < 2) begin
        repeat (hold - 2 + apb_mode) @(posedge clk_i);
        apb_access(write, write ? CarRegScMax : CarRegId, value, 4'hf, rdata, error);
        if (error) tb_fail($sformatf("%s: pslverr", name));
      end
      begin
        repeat (hold) @(posedge clk_i);
        rst_ni <= 1'b1;
        if (!beat_in_reset) begin
          s_axis_tvalid_i <= 1'b1;
          s_axis_tdata_i  <= token_data(draw);
          s_axis_tuser_i  <= 1'b1;
          s_axis_tlast_i  <= 1'b1;
        end
        hold_beat_until_taken(4);
      end
    join
    check_first_cycles(name, 1'b1, apb_mode < 2);
    if (write && apb_mode < 2) check_reg(CarRegScMax, value, {name, ": SC_MAX"});

    // Traffic under the new draw
    random_triangles(10, 200);
    drain();
    check_registers();
  end
  if (reset_cycle_checked != resets + 1) begin
    tb_fail($sformatf("cover: first cycles checked after %0d of %0d resets", reset_cycle_checked, resets + 1));
  end
endtask

// TIMED TRIALS
// One trial drives the input, APB and sink ports itself, cycle by cycle from its start: the beats
// of trial_beats back to back from cycle first_beat, one APB access whose access phase is in cycle
// apb_cycle and, when sink_cycle is above zero, m_axis_tready_i high in that cycle only. It records
// in cycles from its start what completed when.

car_tb_beat_t trial_beats[$];
int           trial_accept[$];
int           trial_apb_done;
logic [31:0]  trial_rdata;
int           trial_out_cycle;
int           trial_irq_rise;
int           trial_irq_fall;

task automatic timed_trial(int first_beat, bit write, logic [11:0] addr, logic [31:0] wdata,
                           int apb_cycle, int sink_cycle, int length);
  int next = 0;
  bit offering = 1'b0;
  int apb_state = 0;       // 0 idle, 1 setup, 2 access, 3 done
  trial_accept.delete();
  trial_apb_done  = -1;
  trial_rdata     = 'x;
  trial_out_cycle = -1;
  trial_irq_rise  = -1;
  trial_irq_fall  = -1;
  while (apb_busy) @(posedge clk_i);
  apb_busy   = 1'b1;
  drv_enable = 1'b0;
  if (sink_cycle > 0) sink_mode = 4;
  @(posedge clk_i);

  for (int t = 1; t <= length; t++) begin
    // Inputs of cycle t
    if (!offering && next < trial_beats.size() && t >= first_beat) offering = 1'b1;
    s_axis_tvalid_i <= offering;
    if (offering) begin
      s_axis_tdata_i <= trial_beats[next].data;
      s_axis_tuser_i <= trial_beats[next].token;
      s_axis_tlast_i <= trial_beats[next].last;
    end
    if (apb_state == 0 && t == apb_cycle - 1) begin
      psel_i    <= 1'b1;
      penable_i <= 1'b0;
      pwrite_i  <= write;
      paddr_i   <= addr;
      pwdata_i  <= write ? wdata : rng.u32();
      pstrb_i   <= write ? 4'hf : 4'h0;
      apb_state = 1;
    end else if (apb_state == 1) begin
      penable_i <= 1'b1;
      apb_state = 2;
    end else if (apb_state == 3) begin
      psel_i    <= 1'b0;
      penable_i <= 1'b0;
      pwrite_i  <= 1'b0;
      apb_state = 4;
    end
    if (sink_cycle > 0) m_axis_tready_i <= (t == sink_cycle);

    // Handshakes at the end of cycle t
    @(negedge clk_i);
    if (offering && s_axis_tready_o === 1'b1) begin
      trial_accept.push_back(t);
      next++;
      offering = 1'b0;
    end
    if (apb_state == 2 && pready_o === 1'b1) begin
      trial_apb_done = t;
      trial_rdata    = prdata_o;
      apb_state      = 3;
    end
    if (trial_out_cycle < 0 && m_axis_tvalid_o === 1'b1 && m_axis_tready_i === 1'b1) trial_out_cycle = t;
    if (trial_irq_rise < 0 && irq_o === 1'b1) trial_irq_rise = t;
    else if (trial_irq_rise >= 0 && trial_irq_fall < 0 && irq_o === 1'b0) trial_irq_fall = t;
    @(posedge clk_i);
  end

  s_axis_tvalid_i <= 1'b0;
  psel_i          <= 1'b0;
  penable_i       <= 1'b0;
  pwrite_i        <= 1'b0;
  if (apb_state == 1 || apb_state == 2) tb_fail("timed trial: APB access still open at the end");
  if (next < trial_beats.size()) tb_fail($sformatf("timed trial: %0d beats never accepted", trial_beats.size() - next));
  sink_mode  = 0;
  drv_enable = 1'b1;
  #0.1;
  apb_busy = 1'b0;
endtask

function automatic car_tb_beat_t beat_of(logic [255:0] data, bit token, bit last);
  car_tb_beat_t beat;
  beat.data  = data;
  beat.token = token;
  beat.last  = last;
  return beat;
endfunction

// Triangle covering exactly one quad, as in perf_single
task automatic trial_triangle(logic [31:0] field_value = '0, int field = -1);
  int           x = rng.range(0, 400) * 512;
  int           y = rng.range(0, 300) * 512;
  logic [255:0] data[3];
  data[0] = vertex_data(vtx_sub(x + 2, y + 3));
  data[1] = vertex_data(vtx_sub(x + 501, y + 1));
  data[2] = vertex_data(vtx_sub(x + 4, y + 499));
  if (field >= 0) data[2][32*field +: 32] = field_value;
  for (int n = 0; n < 3; n++) trial_beats.push_back(beat_of(data[n], 1'b0, n == 2));
endtask

// ERR WRITE-ONE-TO-CLEAR AGAINST A NEW EVENT
// The cycle in which a flag is set is seen on irq_o, which follows ERR one cycle later with the
// flag's IRQ_EN bit set: irq_o is first high two cycles after the event cycle.

task automatic err_packet(int flag);
  trial_beats.delete();
  case (flag)
    0: trial_beats.push_back(beat_of(vertex_data(vtx_px(40.0, 40.0)), 1'b0, 1'b1));
    1: trial_triangle(CarFpQnan, 2);
    default: trial_triangle(32'h4700_0000, 0);
  endcase
endtask

task automatic test_err_clear_race();
  string names[3] = '{"malformed", "invalid vertex", "guard band"};
  sink_mode = 0;
  for (int flag = 0; flag < 3; flag++) begin
    bit [2:0]    clear = 3'(1 << flag);
    int unsigned hits = 0;
    int          latency_min = 1000;
    int          latency_max = -1;
    apb_write(CarRegIrqEn, 32'(clear));

    for (int offset = -1; offset <= 66; offset++) begin
      car_ref_model probe = new();
      bit [2:0]     events;
      bit [2:0]     expected;
      logic [31:0]  value;
      int           raise;
      int           event_cycle;
      string        name;
      drain();
      apb_write(CarRegErr, 32'h7);
      wait_cycles(2);
      if (irq_o !== 1'b0 || model.err != 0) tb_fail("err_clear_race: ERR not clear before the trial");

      err_packet(flag);
      foreach (trial_beats[n]) probe.push_beat(trial_beats[n].data, trial_beats[n].token, trial_beats[n].last);
      events = probe.err;
      if (events != clear) tb_fail($sformatf("err_clear_race: model raises ERR %03b for the %s packet", events, names[flag]));
      raise = 4 + trial_beats.size() - 1;
      timed_trial(4, 1'b1, CarRegErr, 32'(clear), raise + offset, 0, raise + 72);
      raise = trial_accept[trial_accept.size() - 1];
      name  = $sformatf("%s flag, clear %0d cycles after the beat", names[flag], trial_apb_done - raise);

      // Event cycle from irq_o, outcome from the model's rule
      if (trial_irq_rise < 0) begin
        apb_read(CarRegErr, value);
        tb_fail($sformatf("%s: irq_o never rose and ERR reads %03b; an event in the clear's cycle must keep the bit set (model %03b)",
                          name, value[2:0], clear));
        model.err = value[2:0];
        continue;
      end
      event_cycle = trial_irq_rise - 2;
      if (event_cycle - raise < latency_min) latency_min = event_cycle - raise;
      if (event_cycle - raise > latency_max) latency_max = event_cycle - raise;
      if (event_cycle < raise || event_cycle - raise > 64) begin
        tb_fail($sformatf("%s: flag set %0d cycles after its beat", name, event_cycle - raise));
      end
      if (event_cycle == trial_apb_done) hits++;
      expected = model.err_after(3'b000, events, event_cycle, clear, trial_apb_done);
      if (event_cycle < trial_apb_done && trial_irq_fall != trial_apb_done + 2) begin
        tb_fail($sformatf("%s: irq_o fell in trial cycle %0d, expected %0d", name, trial_irq_fall, trial_apb_done + 2));
      end
      if (event_cycle >= trial_apb_done && trial_irq_fall >= 0) begin
        tb_fail($sformatf("%s: irq_o fell in trial cycle %0d with the flag set in cycle %0d and cleared in %0d",
                          name, trial_irq_fall, event_cycle, trial_apb_done));
      end
      model.err = expected;
      apb_read(CarRegErr, value);
      if (value[2:0] !== expected) begin
        tb_fail($sformatf("%s (flag set in cycle %0d, clear in %0d): ERR %03b, expected %03b", name,
                          event_cycle, trial_apb_done, value[2:0], expected));
      end
    end
    $display("TB: %s flag set %0d to %0d cycles after its beat, %0d clears in the same cycle",
             names[flag], latency_min, latency_max, hits);
    if (hits == 0) tb_fail($sformatf("cover: no ERR clear of the %s flag in the cycle of its event", names[flag]));

    // The same collision with the flag already set; its cycle is taken from the sweep
    if (latency_min == latency_max) begin
      for (int n = 0; n < 3; n++) begin
        logic [31:0] value;
        drain();
        err_packet(flag);
        timed_trial(4, 1'b0, CarRegId, '0, 6, 0, 80);
        drain();
        if (irq_o !== 1'b1) tb_fail("err_clear_race: flag not set before the second event");
        err_packet(flag);
        timed_trial(4, 1'b1, CarRegErr, 32'(clear), 4 + trial_beats.size() - 1 + latency_min, 0, 80);
        if (trial_irq_fall >= 0 || irq_o !== 1'b1) begin
          tb_fail($sformatf("%s flag already set: irq_o fell in trial cycle %0d with a clear in the event's cycle %0d",
                            names[flag], trial_irq_fall, trial_apb_done));
        end
        model.err = model.err_after(clear, clear, trial_accept[trial_accept.size() - 1] + latency_min, clear,
                                    trial_apb_done);
        apb_read(CarRegErr, value);
        if (value[2:0] !== model.err) begin
          tb_fail($sformatf("%s flag already set, clear in the event's cycle: ERR %03b, expected %03b",
                            names[flag], value[2:0], model.err));
        end
      end
    end
    apb_write(CarRegErr, 32'h7);
    wait_cycles(2);
  end
  apb_write(CarRegIrqEn, 32'h0);
endtask

// COUNTER READ AGAINST ITS EVENT
// Events seen at the ports: the accepted tlast beat for CNT_TRI_IN and CNT_MALFORMED, the output
// handshake for CNT_QUADS and CNT_TOKENS. The culled and rejected decisions are internal, so
// those reads are swept over every admissible cycle after the tlast beat.

function automatic int unsigned model_counter(int kind);
  case (kind)
    0: return model.cnt_tri_in;
    1: return model.cnt_malformed;
    2: return model.cnt_tokens;
    3: return model.cnt_quads;
    4: return model.cnt_culled;
    default: return model.cnt_rejected;
  endcase
endfunction

task automatic test_cnt_read_race();
  string       names[6] = '{"CNT_TRI_IN", "CNT_MALFORMED", "CNT_TOKENS", "CNT_QUADS", "CNT_CULLED", "CNT_REJECTED"};
  logic [11:0] addrs[6] = '{CarRegCntTriIn, CarRegCntMalform, CarRegCntTokens, CarRegCntQuads, CarRegCntCulled,
                            CarRegCntReject};
  sink_mode = 0;
  send_token(draw_default());
  drain();
  for (int kind = 0; kind < 6; kind++) begin
    bit          at_output = kind == 2 || kind == 3;
    bit          internal = kind >= 4;
    int unsigned hits = 0;
    int          first_new = 1000;
    int          last_old = -1000;
    bit          offsets_read[int];

    for (int offset = -1; offset <= 66; offset++) begin
      int unsigned old_count;
      int unsigned new_count;
      int          event_cycle;
      int          sink_cycle;
      int          raise;
      int          read_offset;
      drain();
      old_count = model_counter(kind);
      trial_beats.delete();
      case (kind)
        0, 3: trial_triangle();
        1: trial_beats.push_back(beat_of(vertex_data(vtx_px(40.0, 40.0)), 1'b0, 1'b1));
        2: trial_beats.push_back(beat_of(token_data(draw_default()), 1'b1, 1'b1));
        4: begin
          car_tb_vtx_t corner = vtx_px(60.0, 60.0);
          for (int n = 0; n < 3; n++) trial_beats.push_back(beat_of(vertex_data(corner), 1'b0, n == 2));
        end
        default: trial_triangle(CarFpQnan, 1);
      endcase
      raise      = 4 + trial_beats.size() - 1;
      sink_cycle = at_output ? raise + 150 : 0;
      event_cycle = at_output ? sink_cycle : raise;
      timed_trial(4, 1'b0, addrs[kind], '0, event_cycle + offset, sink_cycle, event_cycle + 72);
      new_count = model_counter(kind);
      if (new_count != old_count + 1) tb_fail($sformatf("cnt_read_race: model %s rose by %0d", names[kind], new_count - old_count));

      event_cycle = at_output ? trial_out_cycle : trial_accept[trial_accept.size() - 1];
      if (at_output && trial_out_cycle != sink_cycle) begin
        tb_fail($sformatf("%s: output beat taken in trial cycle %0d, expected it waiting in cycle %0d",
                          names[kind], trial_out_cycle, sink_cycle));
        continue;
      end
      read_offset = trial_apb_done - event_cycle;
      offsets_read[read_offset] = 1'b1;
      if (read_offset == 0 && !internal) hits++;
      if (trial_rdata === old_count && read_offset > last_old) last_old = read_offset;
      if (trial_rdata === new_count && read_offset < first_new) first_new = read_offset;

      if (read_offset <= 0 && trial_rdata !== old_count) begin
        tb_fail($sformatf("%s read %0d cycles after its %s: %0d, expected the value before the event %0d",
                          names[kind], read_offset, at_output ? "output beat" : "input beat", trial_rdata,
                          old_count));
      end else if (read_offset > 64 && !internal && trial_rdata !== new_count) begin
        tb_fail($sformatf("%s read %0d cycles after its event: %0d, expected %0d", names[kind], read_offset,
                          trial_rdata, new_count));
      end else if (trial_rdata !== old_count && trial_rdata !== new_count) begin
        tb_fail($sformatf("%s read %0d cycles after its event: %0d, expected %0d or %0d", names[kind],
                          read_offset, trial_rdata, old_count, new_count));
      end
    end
    drain();
    check_reg(addrs[kind], model_counter(kind), names[kind]);
    $display("TB: %s read returns the old count up to %0d and the new count from %0d cycles after its event, %0d same-cycle reads",
             names[kind], last_old, first_new, hits);
    if (!internal && hits == 0) tb_fail($sformatf("cover: no %s read in the cycle of its event", names[kind]));
    if (internal) begin
      for (int n = 0; n <= 64; n++) begin
        if (!offsets_read.exists(n)) tb_fail($sformatf("cover: no %s read %0d cycles after the triangle", names[kind], n));
      end
    end
  end
endtask

// LOD OF LARGE AND SMALL UV
// For a positive exponent e the coordinates are random in [-2^e, 2^e]. For a negative one they
// are 2^e (1 + 2i + r) for vertex i and r in [0, 1), so every difference stays at least 2^e and
// a set of 2^-100 is still inside the uv range.

function automatic real lod_range_coord(int exponent, int vertex);
  if (exponent >= 0) return (2.0 ** exponent) * rng.uniform(-1.0, 1.0);
  return (2.0 ** exponent) * (1.0 + 2.0 * real'(vertex) + rng.uniform(0.0, 1.0));
endfunction

task automatic test_lod_range();
  int exponents[11] = '{-100, -90, -60, 60, 62, 64, 70, 80, 90, 100, 126};
  sink_mode = 0;
  foreach (exponents[e]) begin
    for (int deriv = 0; deriv < 2; deriv++) begin
      car_tb_draw_t draw = draw_default();
      int unsigned  checked = sb.lod_checked;
      int unsigned  close = sb.lod_within;
      int unsigned  errors = sb.errors;
      int unsigned  unbounded = sb.lod_unbounded;
      draw.deriv_quad = deriv[0];
      draw.uv_sets    = 2'd2;
      draw.log2_w0    = exponents[e] >= 100 ? 4'd0 : 4'(rng.range(0, 10));
      draw.log2_h0    = exponents[e] >= 100 ? 4'd0 : 4'(rng.range(0, 10));
      draw.log2_w1    = exponents[e] >= 100 ? 4'd1 : 4'(rng.range(0, 10));
      draw.log2_h1    = exponents[e] >= 100 ? 4'd2 : 4'(rng.range(0, 10));
      send_token(draw);
      for (int n = 0; n < 4; n++) begin
        car_tb_vtx_t vertex[3];
        real         x = rng.uniform(40.0, 900.0);
        real         y = rng.uniform(40.0, 600.0);
        vertex[0] = vtx_px(x, y);
        vertex[1] = vtx_px(x + rng.uniform(30.0, 60.0), y + rng.uniform(-8.0, 8.0));
        vertex[2] = vtx_px(x + rng.uniform(-8.0, 8.0), y + rng.uniform(30.0, 60.0));
        foreach (vertex[i]) begin
          vertex[i].w  = rng.uniform(1.0, 4.0);
          vertex[i].u0 = lod_range_coord(exponents[e], i);
          vertex[i].v0 = lod_range_coord(exponents[e], i);
          vertex[i].u1 = lod_range_coord(exponents[e], i);
          vertex[i].v1 = lod_range_coord(exponents[e], i);
        end
        front.tri_shuffled(vertex[0], vertex[1], vertex[2]);
      end
      drain();
      checked = sb.lod_checked - checked;
      close  = sb.lod_within - close;
      unbounded = sb.lod_unbounded - unbounded;
      $display("TB-LOD uv 2^%0d %s: %0d of %0d pixel and set pairs within 1/32, %0d outside the uv range, %0d scoreboard errors",
               exponents[e], deriv ? "quad" : "analytic", close, checked, unbounded, sb.errors - errors);
      if (checked == 0) tb_fail($sformatf("lod_range 2^%0d: no LOD checked", exponents[e]));
      else if (100 * close < 99 * checked) begin
        tb_fail($sformatf("lod_range uv 2^%0d %s derivatives: LOD within 1/32 at %0d of %0d pixels, below 99%%",
                          exponents[e], deriv ? "quad" : "analytic", close, checked));
      end
      if (unbounded != 0) begin
        tb_fail($sformatf("lod_range uv 2^%0d %s: %0d pixel and set pairs outside the uv range", exponents[e],
                          deriv ? "quad" : "analytic", unbounded));
      end
    end
  end
endtask

// UV RANGE OF THE ACCURACY BOUNDS
// Each case is judged by the model. A case meant for one side of the limit fails the test when the
// model puts it on the other, and every test needs both sides.

typedef struct {
  int unsigned uv_checked;
  int unsigned uv_miss;
  int unsigned uv_unbounded;
  int unsigned lod_checked;
  int unsigned lod_within;
  int unsigned lod_unbounded;
  int unsigned finite_miss;
} range_count_t;

// With a set index every count but finite_miss is that set's own.
function automatic range_count_t range_count(int set = -1);
  range_count_t count;
  count.uv_checked    = set < 0 ? sb.uv_checked : sb.uv_checked_set[set];
  count.uv_miss       = set < 0 ? sb.uv_miss : sb.uv_miss_set[set];
  count.uv_unbounded  = set < 0 ? sb.uv_unbounded : sb.uv_unbounded_set[set];
  count.lod_checked   = set < 0 ? sb.lod_checked : sb.lod_checked_set[set];
  count.lod_within    = set < 0 ? sb.lod_within : sb.lod_within_set[set];
  count.lod_unbounded = set < 0 ? sb.lod_unbounded : sb.lod_unbounded_set[set];
  count.finite_miss   = sb.finite_miss;
  return count;
endfunction

function automatic range_count_t range_delta(range_count_t start, int set = -1);
  range_count_t count = range_count(set);
  count.uv_checked    -= start.uv_checked;
  count.uv_miss       -= start.uv_miss;
  count.uv_unbounded  -= start.uv_unbounded;
  count.lod_checked   -= start.lod_checked;
  count.lod_within    -= start.lod_within;
  count.lod_unbounded -= start.lod_unbounded;
  count.finite_miss   -= start.finite_miss;
  return count;
endfunction

typedef enum int {
  RangeInside,
  RangeOutside
} range_side_e;

// Prints one line for a case and checks the side the model gave it. With lod_only the side is
// that of the LOD bound, otherwise that of the uv bound.
function automatic void range_report(string tag, string name, range_count_t count, range_side_e meant,
                                     bit lod_only, ref int unsigned in_range, ref int unsigned out_range);
  int unsigned bounded = lod_only ? count.lod_checked : count.uv_checked;
  int unsigned unbounded = lod_only ? count.lod_unbounded : count.uv_unbounded;
  $display("%s %s: uv bounded %0d (missed %0d), unbounded %0d (not finite %0d); LOD bounded %0d (within 1/32 %0d), unbounded %0d",
           tag, name, count.uv_checked, count.uv_miss, count.uv_unbounded, count.finite_miss, count.lod_checked,
           count.lod_within, count.lod_unbounded);
  if (bounded + unbounded == 0) tb_fail($sformatf("%s %s: no covered pixel", tag, name));
  if (meant == RangeInside && unbounded != 0) tb_fail($sformatf("%s %s: the model puts it outside the range", tag, name));
  if (meant == RangeOutside && unbounded == 0) tb_fail($sformatf("%s %s: the model puts it inside the range", tag, name));
  if (bounded != 0 && unbounded == 0) in_range++;
  if (unbounded != 0) out_range++;
endfunction

function automatic void range_cover(string test, int unsigned in_range, int unsigned out_range);
  if (in_range == 0 || out_range == 0) begin
    tb_fail($sformatf("cover: %s reached %0d cases inside the uv range and %0d outside, needs both", test,
                      in_range, out_range));
  end
endfunction

// UV SPAN BETWEEN THE TWO NON-ZERO VERTICES
// u = (0, s, -s), so u1 - u0 and u2 - u0 are finite while u2 - u1 = -2s decides the side. With
// the smallest w at vertex 1 the block forms its differences from vertex 1, so u2 - u1 is one of
// them.

task automatic test_uv_anchor_span();
  real         spans[3] = '{1.5 * (2.0 ** 127), 2.0 ** 127, (2.0 ** 127) - (2.0 ** 103)};
  string       names[3] = '{"s = 1.5 * 2^127", "s = 2^127", "s = 2^127 - 2^103"};
  int unsigned in_range = 0;
  int unsigned out_range = 0;
  sink_mode = 0;
  foreach (spans[k]) begin
    for (int anchor = 0; anchor < 2; anchor++) begin
      for (int deriv = 0; deriv < 2; deriv++) begin
        car_tb_draw_t draw = draw_default();
        car_tb_vtx_t  vertex[3];
        range_count_t start = range_count();
        draw.deriv_quad = deriv[0];
        draw.uv_sets    = 2'd1;
        draw.log2_w0    = 4'd0;
        draw.log2_h0    = 4'd0;
        send_token(draw);
        vertex[0] = vtx_px(100.0, 100.0);
        vertex[1] = vtx_px(140.0, 104.0);
        vertex[2] = vtx_px(102.0, 140.0);
        vertex[0].w  = anchor == 1 ? 2.0 : 1.0;
        vertex[1].w  = anchor == 1 ? 1.0 : 2.0;
        vertex[2].w  = 2.0;
        vertex[0].u0 = 0.0;
        vertex[1].u0 = spans[k];
        vertex[2].u0 = -spans[k];
        foreach (vertex[i]) vertex[i].v0 = real'(i);
        front.triangle(vertex[0], vertex[1], vertex[2]);
        drain();
        range_report("TB-SPAN", $sformatf("%s, smallest w at vertex %0d, %s", names[k], anchor,
                     deriv ? "quad" : "analytic"), range_delta(start), k == 2 ? RangeInside : RangeOutside,
                     1'b0, in_range, out_range);
      end
    end
  end
  range_cover("uv_anchor_span", in_range, out_range);
endtask

// UV SPAN SEEN FROM A HELPER PIXEL
// Cases 0 to 3 use the review's narrow triangle, apex A at (100.5, 99) and base along y = 101
// from R at 100.5 + 51/256 to L at 100.5 - 51/256 (where x = 100.7 and 100.3 snap), with
// u = (0, d, d). At the helper pixel (101, 101) b_R = 319.75/102, the largest barycentric of the
// quad, so b_R d reaches 2^128 at d = 2^128 * 102/319.75 while u there is only 1.25 d. Cases 4
// and 5 use a base 20 pixels wide, where no |b_i| of a quad exceeds 1.3 and every helper pixel
// of row 101 carries u = c + 1.25 d, so u alone decides the side. Case 6 is the narrow triangle
// again with u = (2^127, 2^127 + d, 2^127 + d) and d = 0.3 * 2^128. Every product and every u
// stays below 2^128, but u_A + b_R d does not, so a sum taken in that order overflows.

task automatic test_uv_helper_span();
  real         limit = (2.0 ** 128) * 102.0 / 319.75;
  real         d[4] = '{1.875, 1.875 * (2.0 ** 126), limit * (1.0 - 2.0 ** -12), limit * (1.0 + 2.0 ** -12)};
  real         c_edge = 0.6875 * (2.0 ** 128);
  string       names[7] = '{"d = 1.875", "d = 1.875 * 2^126 (review D2)", "b_R d = 2^128 (1 - 2^-12)",
                            "b_R d = 2^128 (1 + 2^-12)", "helper u = 2^128 (1 - 2^-12)",
                            "helper u = 2^128 (1 + 2^-12)", "u_A = 2^127, b_R d = 0.94 * 2^128"};
  int unsigned in_range = 0;
  int unsigned out_range = 0;
  sink_mode = 0;
  for (int k = 0; k < 7; k++) begin
    for (int deriv = 0; deriv < 2; deriv++) begin
      car_tb_draw_t draw = draw_default();
      car_tb_vtx_t  vertex[3];
      range_count_t start = range_count();
      real          h = 51.0 / 256.0;
      bit           outside;
      draw.deriv_quad = deriv[0];
      draw.uv_sets    = 2'd1;
      draw.log2_w0    = 4'd0;
      draw.log2_h0    = 4'd0;
      send_token(draw);
      vertex[0] = vtx_px(100.5, 99.0);
      if (k < 4) begin
        vertex[1] = vtx_px(100.5 + h, 101.0);
        vertex[2] = vtx_px(100.5 - h, 101.0);
        vertex[0].u0 = 0.0;
        vertex[1].u0 = d[k];
        vertex[2].u0 = d[k];
      end else if (k == 6) begin
        vertex[1] = vtx_px(100.5 + h, 101.0);
        vertex[2] = vtx_px(100.5 - h, 101.0);
        vertex[0].u0 = 2.0 ** 127;
        vertex[1].u0 = vertex[0].u0 + 0.3 * (2.0 ** 128);
        vertex[2].u0 = vertex[1].u0;
      end else begin
        vertex[1] = vtx_px(110.5, 101.0);
        vertex[2] = vtx_px(90.5, 101.0);
        vertex[0].u0 = c_edge + (k == 4 ? -1.0 : 1.0) * (2.0 ** 116);
        vertex[1].u0 = vertex[0].u0 + 2.0 ** 126;
        vertex[2].u0 = vertex[1].u0;
      end
      foreach (vertex[i]) begin
        vertex[i].w  = 1.0;
        vertex[i].v0 = 0.0;
      end
      front.triangle(vertex[0], vertex[1], vertex[2]);
      drain();
      outside = deriv == 1 && (k == 1 || k == 3 || k == 5);
      range_report("TB-HELPER", $sformatf("%s, %s", names[k], deriv ? "quad" : "analytic"), range_delta(start),
                   outside ? RangeOutside : RangeInside, 1'b1, in_range, out_range);
    end
  end
  range_cover("uv_helper_span", in_range, out_range);
endtask

// SMALL UV COORDINATES AND DIFFERENCES
// Case 0 is the smallest nonzero set inside the range, u = (0, 2^-100, 0) and v = (0, 0, 2^-100).
// Case 1 is the review's set of row D3 with a difference of 2^-127. Cases 2 and 3 are outside by
// one condition only, a difference of 2^-110 beside coordinates up to 2^-99, and a largest
// coordinate of 2^-101 with differences of exactly 2^-100.

task automatic test_uv_tiny();
  real         least = 2.0 ** -100;
  real         tiny = 2.0 ** -125;
  string       names[4] = '{"coordinates and differences of 2^-100", "difference of 2^-127 (review D3)",
                            "difference of 2^-110", "largest coordinate 2^-101"};
  int unsigned in_range = 0;
  int unsigned out_range = 0;
  sink_mode = 0;
  for (int kind = 0; kind < 4; kind++) begin
    car_tb_draw_t draw = draw_default();
    range_count_t start = range_count();
    real          u[3];
    real          v[3];
    draw.uv_sets = 2'd1;
    draw.log2_w0 = 4'd15;
    draw.log2_h0 = 4'd15;
    send_token(draw);
    case (kind)
      0: begin
        u = '{0.0, least, 0.0};
        v = '{0.0, 0.0, least};
      end
      1: begin
        u = '{tiny, 1.25 * tiny, 1.5 * tiny};
        v = '{tiny, 1.5 * tiny, 1.25 * tiny};
      end
      2: begin
        u = '{0.0, 2.0 ** -110, 2.0 * least};
        v = '{0.0, 0.0, least};
      end
      default: begin
        u = '{0.5 * least, -0.5 * least, 0.5 * least};
        v = '{0.0, 0.0, least};
      end
    endcase
    for (int n = 0; n < 4; n++) begin
      car_tb_vtx_t vertex[3];
      real         x = rng.uniform(40.0, 900.0);
      real         y = rng.uniform(40.0, 600.0);
      vertex[0] = vtx_px(x, y);
      vertex[1] = vtx_px(x + rng.uniform(30.0, 60.0), y + rng.uniform(-8.0, 8.0));
      vertex[2] = vtx_px(x + rng.uniform(-8.0, 8.0), y + rng.uniform(30.0, 60.0));
      foreach (vertex[i]) begin
        vertex[i].w  = 1.0;
        vertex[i].u0 = u[i];
        vertex[i].v0 = v[i];
      end
      front.triangle(vertex[0], vertex[1], vertex[2]);
    end
    drain();
    range_report("TB-TINY", names[kind], range_delta(start), kind == 0 ? RangeInside : RangeOutside, 1'b0,
                 in_range, out_range);
  end
  range_cover("uv_tiny", in_range, out_range);
endtask

// SMALL SET BESIDE ANOTHER
// Set 0 has u = (0, s, -s), v = (0, -s/2, s) and w = (1, 2^16, 2^16). With s = 2^-99 its smallest
// difference is exactly 2^-100. Beside it set 1 is ordinary in case 0 and spans 2^127 in case 1.
// Case 2 puts set 0 back at the review's s = 2^-106 of row D4, outside the range, beside the span
// of 2^127, which must keep its own bounds. Each set is reported on its own.

task automatic test_uv_mixed_sets();
  real         big = 2.0 ** 127;
  real         sizes[3] = '{2.0 ** -99, 2.0 ** -99, 2.0 ** -106};
  string       names[3] = '{"set 0 of 2^-99 beside an ordinary set 1", "set 0 of 2^-99 beside a span of 2^127",
                            "set 0 of 2^-106 beside a span of 2^127"};
  int unsigned in_range = 0;
  int unsigned out_range = 0;
  int unsigned set1_in = 0;
  int unsigned set1_out = 0;
  sink_mode = 0;
  for (int kind = 0; kind < 3; kind++) begin
    car_tb_draw_t draw = draw_default();
    range_count_t start[2];
    real          slight = sizes[kind];
    foreach (start[set]) start[set] = range_count(set);
    draw.uv_sets = 2'd2;
    draw.log2_w0 = 4'd15;
    draw.log2_h0 = 4'd15;
    send_token(draw);
    for (int n = 0; n < 4; n++) begin
      car_tb_vtx_t vertex[3];
      real         x = rng.uniform(40.0, 900.0);
      real         y = rng.uniform(40.0, 600.0);
      vertex[0] = vtx_px(x, y);
      vertex[1] = vtx_px(x + rng.uniform(30.0, 60.0), y + rng.uniform(-8.0, 8.0));
      vertex[2] = vtx_px(x + rng.uniform(-8.0, 8.0), y + rng.uniform(30.0, 60.0));
      foreach (vertex[i]) begin
        vertex[i].w  = i == 0 ? 1.0 : 65536.0;
        vertex[i].u1 = kind >= 1 ? (i == 1 ? big : i == 2 ? -0.5 * big : 0.0) : real'(i);
        vertex[i].v1 = real'(i);
      end
      vertex[0].u0 = 0.0;
      vertex[1].u0 = slight;
      vertex[2].u0 = -slight;
      vertex[0].v0 = 0.0;
      vertex[1].v0 = -0.5 * slight;
      vertex[2].v0 = slight;
      front.triangle(vertex[0], vertex[1], vertex[2]);
    end
    drain();
    range_report("TB-MIXED", $sformatf("%s, set 0", names[kind]), range_delta(start[0], 0),
                 kind == 2 ? RangeOutside : RangeInside, 1'b0, in_range, out_range);
    range_report("TB-MIXED", $sformatf("%s, set 1", names[kind]), range_delta(start[1], 1), RangeInside, 1'b0,
                 set1_in, set1_out);
  end
  range_cover("uv_mixed_sets", in_range, out_range);
endtask

// RANDOM MIX

task automatic random_item();
  int choice = rng.range(0, 99);
  if (choice < 8) begin
    car_tb_draw_t draw = draw_random();
    if (rng.chance(60)) draw.cull = 2'd0;
    send_token(draw);
  end else if (choice < 70) begin
    random_triangles(1, 60);
  end else if (choice < 80) begin
    random_triangles(1, 600);
  end else if (choice < 85) begin
    real x = rng.uniform(0.0, 900.0);
    real y = rng.uniform(0.0, 700.0);
    front.tri_shuffled(vtx_px(x, y), vtx_px(x + rng.uniform(-200.0, 200.0), y + rng.uniform(-200.0, 200.0)),
                       vtx_px(x + rng.uniform(-1.0, 1.0), y + rng.uniform(-1.0, 1.0)));
  end else if (choice < 88) begin
    int x = rng.range(0, 200000);
    int y = rng.range(0, 200000);
    front.triangle(vtx_sub(x, y), vtx_sub(x + 100, y + 300), vtx_sub(x + 200, y + 600));
  end else if (choice < 91) begin
    logic [255:0] data = vertex_data(vtx_px(rng.uniform(0.0, 900.0), rng.uniform(0.0, 700.0)));
    data[32*rng.range(0, 7) +: 32] = rng.chance(50) ? CarFpQnan : 32'h0;
    front.tri_data(vertex_data(vtx_px(10.0, 10.0)), data, vertex_data(vtx_px(30.0, 12.0)));
  end else if (choice < 93) begin
    logic [255:0] data = vertex_data(vtx_px(10.0, 10.0));
    data[32*rng.range(0, 1) +: 32] = rng.chance(50) ? 32'h4700_0000 : 32'hc780_0000;
    front.tri_data(data, vertex_data(vtx_px(20.0, 12.0)), vertex_data(vtx_px(12.0, 30.0)));
  end else if (choice < 97) begin
    int beats = rng.range(1, 7);
    for (int b = 0; b < beats; b++) vbeat(b == beats - 1 ? rng.chance(80) : 1'b0);
    if (rng.chance(30)) send_token(draw_random());
  end else begin
    int x0 = rng.range(0, 800) * 256 + rng.range(0, 255);
    int y0 = rng.range(0, 600) * 256 + rng.range(0, 255);
    mesh(front, x0, y0, x0 + rng.range(4, 30) * 256, y0 + rng.range(4, 30) * 256, rng.range(1, 4),
         rng.range(1, 4), 100);
  end
endtask

task automatic test_random();
  int items = scaled(1500);
  fork
    begin
      for (int n = 0; n < items; n++) begin
        random_item();
        if (n % 50 == 0) begin
          sink_mode = rng.range(0, 2);
          drv_mode  = rng.range(0, 2);
        end

        // Flags may appear up to 64 cycles after their beat, so ERR is cleared only when idle
        if (n % 300 == 299) begin
          logic [31:0] value;
          drain();
          apb_read(CarRegErr, value);
          if (value[2:0] !== model.err) tb_fail($sformatf("random: ERR %03b, model %03b", value[2:0], model.err));
          apb_write(CarRegErr, rng.u32());
        end
        while (front.beats.size() > 60) @(posedge clk_i);
      end
    end
    begin
      for (int n = 0; n < scaled(150); n++) begin
        logic [31:0] value;
        case (rng.range(0, 5))
          0, 1: random_staging_write();
          2: apb_commit();
          3: apb_write(CarRegErr, 32'h0);
          4: apb_write(CarRegIrqEn, rng.u32());
          default: apb_read(12'(rng.range(0, 22) * 4), value);
        endcase
        wait_cycles(rng.range(0, 60));
      end
    end
  join
  sink_mode = 1;
  drain();
endtask

// PERFORMANCE

function automatic string mode_name(bit four, int uv);
  return $sformatf("%s_uv%0d", four ? "4x" : "1x", uv);
endfunction

task automatic test_perf_single();
  int count = scaled(10000);
  sink_mode = 0;
  drv_mode  = 0;
  for (int four = 0; four < 2; four++) begin
    for (int uv = 0; uv < 3; uv++) begin
      car_tb_draw_t draw = draw_default();
      real          cycles;
      draw.msaa4x  = four[0];
      draw.uv_sets = 2'(uv);
      send_token(draw);
      drain();
      perf_clear();
      for (int n = 0; n < count; n++) begin
        int x = rng.range(0, 400) * 512;
        int y = rng.range(0, 300) * 512;
        front.tri_shuffled(vtx_sub(x + rng.range(0, 8), y + rng.range(0, 8)),
                           vtx_sub(x + 500 + rng.range(0, 8), y + rng.range(0, 8)),
                           vtx_sub(x + rng.range(0, 8), y + 500 + rng.range(0, 8)));
      end
      drain();
      cycles = real'(last_in_cycle - first_in_cycle + 1);
      $display("PERF single mode=%s tri_per_cycle=%0.4f cycles_per_tri=%0.4f quads=%0d",
               mode_name(four[0], uv), real'(count) / cycles, cycles / real'(count), out_quads);
      if (out_quads != count) tb_fail($sformatf("perf_single: %0d quads for %0d triangles", out_quads, count));
      if (cycles / real'(count) > 3.0) begin
        tb_fail($sformatf("perf_single %s: %0.4f cycles a triangle, the requirement is 3",
                          mode_name(four[0], uv), cycles / real'(count)));
      end
    end
  end

endtask

task automatic test_perf_tokens();
  sink_mode = 0;
  drv_mode  = 0;
  perf_clear();
  for (int n = 0; n < scaled(1000); n++) send_token(draw_random());
  drain();
  begin
    real cycles = real'(last_in_cycle - first_in_cycle + 1);
    $display("PERF tokens tokens_per_cycle=%0.4f", real'(in_beats) / cycles);
    if (real'(in_beats) / cycles < 1.0) tb_fail("perf_tokens: below one token a cycle at the input");
  end
endtask

task automatic test_perf_large();
  sink_mode = 0;
  drv_mode  = 0;
  for (int size = 0; size < 2; size++) begin
    for (int four = 0; four < 2; four++) begin
      for (int uv = 0; uv < 3; uv++) begin
        car_tb_draw_t draw = draw_default();
        real          cycles;
        real          rate;
        string        name = $sformatf("%s_ge64", mode_name(four[0], uv));
        if (size == 0) name = $sformatf("%s_64to80", mode_name(four[0], uv));
        draw.msaa4x  = four[0];
        draw.uv_sets = 2'(uv);
        send_token(draw);
        drain();
        perf_clear();
        for (int n = 0; n < scaled(100); n++) begin
          real area = size == 0 ? rng.uniform(64.0, 80.0) : rng.uniform(64.0, 1024.0);
          random_tri(front, rng.range(0, 1500), rng.range(0, 1000), 60, area, 4);
        end
        drain();
        cycles = real'(last_quad_cycle - first_quad_cycle + 1);
        rate = real'(out_quads) / cycles;
        $display("PERF large mode=%s quads_per_cycle=%0.4f quads=%0d cycles=%0d", name, rate, out_quads,
                 last_quad_cycle - first_quad_cycle + 1);
        if (uv == 0 && rate < 0.9) begin
          tb_fail($sformatf("perf_large %s: %0.4f quads a cycle, the requirement is 0.9", name, rate));
        end
      end
    end
  end
endtask

// BIN TOKENS

task automatic set_bin_en(bit enable);
  apb_write(CarTbRegBinCtrl, {31'd0, enable});
  apb_commit();
endtask

// Ordinary token with bit 7 clear, so that it is never a bin token
task automatic plain_token(car_tb_draw_t draw);
  logic [255:0] data = token_data(draw);
  data[7] = 1'b0;
  front.raw(data, 1'b1, 1'b1);
  front.tokens++;
endtask

// Pixel box of a triangle from its vertex beats
function automatic void beats_box(car_tb_beat_t beats[$], int first, output int x0, output int y0,
                                  output int x1, output int y1);
  x0 = 1 << 30;
  y0 = 1 << 30;
  x1 = -(1 << 30);
  y1 = -(1 << 30);
  for (int i = first; i < first + 3; i++) begin
    int px = int'(car_ref_snap(car_ref_fp_flush(beats[i].data[31:0])) >>> 8);
    int py = int'(car_ref_snap(car_ref_fp_flush(beats[i].data[63:32])) >>> 8);
    if (px < x0) x0 = px;
    if (px > x1) x1 = px;
    if (py < y0) y0 = py;
    if (py > y1) y1 = py;
  end
endfunction

// A closed mesh replayed bin by bin over a grid of bin_w by bin_h pixels at (org_x, org_y).
// Mode 0 sends every triangle to every bin behind the bin token alone, so the IDs run on across
// bins. Mode 1 sends the triangles whose box touches the bin, each behind an ordinary token that
// restores its immediate-mode ID where the bin's IDs are not consecutive, as the binner does.
// Mode 2 adds tokens between the triangles of mode 1: the bin token again, or an ordinary token
// with the next ID.
task automatic bin_mesh_run(string name, int x0, int y0, int x1, int y1, int nx, int ny, int jitter,
                            bit four, car_tb_draw_t draw, int org_x, int org_y, int bin_w, int bin_h,
                            int mode, bit fan_shape = 1'b0);
  car_front    scratch = new();
  int          count;
  int          box_x0[$];
  int          box_y0[$];
  int          box_x1[$];
  int          box_y1[$];
  int          bin_count = 0;
  int unsigned base = draw.prim_base;
  if (org_x > x0 / 256 - 1 || org_y > y0 / 256 - 1) tb_fail($sformatf("%s: bin grid starts inside the mesh", name));
  drain();
  mesh_check.start(x0, y0, x1, y1, four, committed_q);
  if (fan_shape) fan(scratch, x0, y0, x1, y1, (x0 + x1) / 2 + 37, (y0 + y1) / 2 - 11, nx);
  else mesh(scratch, x0, y0, x1, y1, nx, ny, jitter);
  count = scratch.beats.size() / 3;
  for (int k = 0; k < count; k++) begin
    int bx0, by0, bx1, by1;
    beats_box(scratch.beats, 3 * k, bx0, by0, bx1, by1);
    box_x0.push_back(bx0);
    box_y0.push_back(by0);
    box_x1.push_back(bx1);
    box_y1.push_back(by1);
  end

  plain_token(draw);
  for (int ry = org_y; ry <= y1 / 256 + 1; ry += bin_h) begin
    for (int rx = org_x; rx <= x1 / 256 + 1; rx += bin_w) begin
      logic [255:0] bin_data = bin_token_data(rx, ry, rx + bin_w, ry + bin_h, rng.chance(50));
      int           prev = -2;
      front.raw(bin_data, 1'b1, 1'b1);
      bin_count++;
      for (int k = 0; k < count; k++) begin
        bit touches = box_x0[k] < rx + bin_w && box_x1[k] >= rx && box_y0[k] < ry + bin_h && box_y1[k] >= ry;
        if (mode != 0 && !touches) continue;
        if (mode == 2 && prev >= 0 && rng.chance(25)) begin
          if (rng.chance(50)) front.raw(bin_data, 1'b1, 1'b1);
          else prev = -2;
        end
        if (mode != 0 && k != prev + 1) begin
          draw.prim_base = base + k;
          plain_token(draw);
        end
        for (int i = 0; i < 3; i++) front.beats.push_back(scratch.beats[3 * k + i]);
        prev = k;
      end
    end
  end
  drain();
  $display("TB: %s replayed in %0d bins of %0d by %0d pixels, mode %0d", name, bin_count, bin_w, bin_h, mode);
  mesh_errors += mesh_check.check(name);
endtask

task automatic test_bin_mesh();
  car_tb_draw_t draw = draw_default();
  int           sx[4];
  int           sy[4];
  set_bin_en(1'b1);
  draw.uv_sets   = 2'(rng.range(0, 2));
  draw.prim_base = 32'd1000;
  bin_mesh_run("bin_mesh_1x_all", 40 * 256 + 37, 20 * 256 + 200, 104 * 256 + 5, 60 * 256 + 99, 8, 6, 300, 1'b0,
               draw, 32, 16, 16, 16, 0);
  sink_mode = 1;
  drv_mode  = 1;
  bin_mesh_run("bin_mesh_1x_odd", 200 * 256 + 11, 30 * 256, 262 * 256 + 250, 71 * 256 + 3, 12, 8, 200, 1'b0,
               draw, 195, 27, 16, 8, 1);
  bin_mesh_run("bin_mesh_1x_tokens", 300 * 256 + 100, 100 * 256 + 7, 345 * 256 + 3, 140 * 256 + 90, 10, 9, 150,
               1'b0, draw, 293, 99, 11, 5, 2);
  bin_mesh_run("bin_fan_1x", 400 * 256 + 13, 30 * 256 + 99, 431 * 256 + 1, 62 * 256 + 7, 5, 0, 0, 1'b0, draw,
               397, 29, 16, 16, 1, 1'b1);

  // 4x with the default pattern, then with a random one
  draw.msaa4x  = 1'b1;
  draw.uv_sets = 2'(rng.range(0, 2));
  sink_mode = 2;
  bin_mesh_run("bin_mesh_4x_default", 64 * 256 + 3, 32 * 256 + 77, 128 * 256 + 210, 80 * 256 + 1, 10, 8, 300, 1'b1,
               draw, 61, 31, 32, 16, 1);
  for (int s = 0; s < 4; s++) begin
    sx[s] = rng.range(0, 255);
    sy[s] = rng.range(0, 255);
  end
  set_pattern(sx, sy);
  apb_commit();
  bin_mesh_run("bin_mesh_4x_pattern", 500 * 256 + 100, 300 * 256 + 20, 540 * 256 + 100, 330 * 256 + 20, 12, 9, 60,
               1'b1, draw, 497, 299, 16, 32, 2);
  bin_mesh_run("bin_fan_4x", 600 * 256 + 128, 40 * 256 + 50, 622 * 256 + 7, 61 * 256, 4, 0, 0, 1'b1, draw, 597,
               37, 7, 9, 0, 1'b1);
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
  if (bin_quads == 0 || bin_tokens_out == 0) tb_fail("cover: no quad under a bin clip");
endtask

// Bins of random position and size, empty ones among them, under a full and a small viewport
task automatic test_bin_clip();
  car_tb_draw_t draw = draw_default();
  int unsigned  empty = 0;
  set_bin_en(1'b1);
  draw.prim_base = 32'd5000;
  draw.uv_sets   = 2'd1;
  plain_token(draw);

  // One-pixel bin, empty bins and a bin over the whole screen, with their IDs
  front.bin_token(0, 0, 512, 512);
  front.triangle(vtx_px(0.0, 0.0), vtx_px(100.0, 0.0), vtx_px(0.0, 100.0));
  front.bin_token(30, 30, 31, 31);
  front.triangle(vtx_px(0.0, 0.0), vtx_px(100.0, 0.0), vtx_px(0.0, 100.0));
  front.bin_token(100, 0, 100, 512, 1'b1);
  front.triangle(vtx_px(0.0, 0.0), vtx_px(100.0, 0.0), vtx_px(0.0, 100.0));
  front.bin_token(0, 300, 512, 299, 1'b1);
  front.triangle(vtx_px(0.0, 0.0), vtx_px(100.0, 0.0), vtx_px(0.0, 100.0));
  front.bin_token(0, 0, 32767, 32767, 1'b1);
  front.triangle(vtx_px(0.0, 0.0), vtx_px(100.0, 0.0), vtx_px(0.0, 100.0));
  drain();
  expect_rendered(5000, 1'b1, "bin over the triangle");
  expect_rendered(5001, 1'b1, "one-pixel bin");
  if (prim_rendered(5001) && prim_quads[5001] != 1) tb_fail($sformatf("one-pixel bin: %0d quads", prim_quads[5001]));
  expect_rendered(5002, 1'b0, "bin with x1 = x0");
  expect_rendered(5003, 1'b0, "bin with y1 < y0");
  expect_rendered(5004, 1'b1, "bin over the screen");
  if (prim_rendered(5000) && prim_rendered(5004) && prim_quads[5000] != prim_quads[5004]) begin
    tb_fail("bin over the screen: quads differ from the bin over the triangle");
  end

  // Random bins, the bin edges near the triangles
  sink_mode = 1;
  drv_mode  = 1;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      drain();
      set_viewport(60, 40, 300, 200);
      set_scissor(1'b1, 80, 30, 340, 220);
      apb_commit();
    end
    for (int n = 0; n < scaled(40); n++) begin
      int x0 = rng.range(0, 400);
      int y0 = rng.range(0, 300);
      int x1 = x0 + rng.range(1, 80);
      int y1 = y0 + rng.range(1, 80);
      int triangles = rng.range(2, 5);
      case (rng.range(0, 9))
        0: x1 = x0 - rng.range(0, 5);
        1: y1 = y0 - rng.range(0, 5);
        default: ;
      endcase
      if (x1 <= x0 || y1 <= y0) empty++;
      if (x1 < 0) x1 = 0;
      if (y1 < 0) y1 = 0;
      front.bin_token(x0, y0, x1, y1, rng.chance(50));
      for (int t = 0; t < triangles; t++) begin
        random_tri(front, x0 - 20 + rng.range(0, 40), y0 - 20 + rng.range(0, 40), 60, rng.uniform(2.0, 900.0), 8);
      end
      if (rng.chance(20)) begin
        draw = draw_default();
        draw.msaa4x    = rng.chance(50);
        draw.uv_sets   = 2'(rng.range(0, 2));
        draw.prim_base = rng.u32();
        plain_token(draw);
      end
    end
  end
  drain();
  set_viewport(0, 0, 16384, 16384);
  set_scissor(1'b0, 0, 0, 0, 0);
  apb_commit();
  $display("TB: %0d bin tokens, %0d empty, %0d quads under a bin clip", bin_tokens_out, empty, bin_quads);
  if (model.bin_tokens != bin_tokens_in) tb_fail($sformatf("model took %0d bin tokens, testbench %0d", model.bin_tokens, bin_tokens_in));
  if (empty == 0 || bin_quads == 0) tb_fail("cover: no empty bin or no quad under a bin clip");
endtask

// Primitive IDs and draw modes across bin tokens, and a bin token inside a packet
task automatic test_bin_ids();
  car_tb_draw_t draw = draw_default();
  set_bin_en(1'b1);
  draw.prim_base = 32'd7000;
  draw.msaa4x    = 1'b1;
  draw.uv_sets   = 2'd2;
  plain_token(draw);
  plain_tri(20, 20);
  plain_tri(40, 20);
  plain_tri(60, 20);
  front.bin_token(0, 0, 256, 256, 1'b1);
  plain_tri(20, 40);
  plain_tri(40, 40);
  front.bin_token(0, 0, 128, 128, 1'b1);
  front.bin_token(0, 0, 256, 256, 1'b1);
  plain_tri(60, 40);

  // An ordinary token keeps the clip of x below 50 and loads the ID counter
  front.bin_token(0, 0, 50, 256, 1'b1);
  plain_tri(20, 60);
  draw.prim_base = 32'd7100;
  plain_token(draw);
  plain_tri(20, 80);
  plain_tri(70, 80);

  // V0 V1, a bin token, then V2 with tlast: the tail consumes n + 1
  vbeat(1'b0);
  vbeat(1'b0);
  front.bin_token(0, 0, 256, 256, 1'b1);
  vbeat(1'b1);
  plain_tri(30, 100);
  drain();
  for (int id = 7000; id <= 7006; id++) expect_rendered(id, 1'b1, "IDs across bin tokens");
  expect_rendered(7007, 1'b0, "IDs across bin tokens");
  expect_rendered(7100, 1'b1, "ordinary token under a bin clip");
  expect_rendered(7101, 1'b0, "clip kept across an ordinary token");
  expect_rendered(7104, 1'b1, "bin token inside a packet");
  for (int id = 7000; id <= 7006; id++) begin
    if (prim_rendered(id) && prim_uv_beats[id] != 2 * prim_quads[id]) begin
      tb_fail($sformatf("primitive %0d: %0d uv beats for %0d quads, the bin tokens changed the draw modes", id,
                        prim_uv_beats[id], prim_quads[id]));
    end
  end
  expect_err(3'b001, "bin token inside a packet");
endtask

// Enable off: bit 7 is random on every token and changes nothing
task automatic test_bin_off();
  int unsigned set_tokens = 0;
  int          prim;
  if (rng.chance(50)) set_bin_en(1'b0);
  sink_mode = 1;
  drv_mode  = 1;
  for (int d = 0; d < scaled(30); d++) begin
    car_tb_draw_t draw = draw_random();
    logic [255:0] data;
    draw.cull      = 2'd0;
    draw.prim_base = 32'(20000 + 100 * d);
    data = token_data(draw);
    data[7]     = rng.chance(50);
    data[94:64] = {1'b0, 15'(rng.range(0, 3)), 1'b0, 15'(rng.range(0, 3))};
    set_tokens += data[7];
    front.raw(data, 1'b1, 1'b1);
    for (int n = 0; n < 4; n++) plain_tri(rng.range(0, 800), rng.range(0, 600));
  end
  drain();
  for (int d = 0; d < scaled(30); d++) begin
    for (int n = 0; n < 4; n++) expect_rendered(20000 + 100 * d + n, 1'b1, "enable off");
  end
  begin
    car_tb_draw_t draw = draw_default();
    logic [255:0] data = token_data(draw);
    data[7] = 1'b1;
    front.raw(data, 1'b1, 1'b1);
    mesh_run("bin_off_mesh", 40 * 256 + 37, 20 * 256 + 200, 136 * 256 + 5, 84 * 256 + 99, 12, 8, 300, 1'b0);
  end
  if (mesh_errors != 0) tb_fail($sformatf("%0d mesh coverage errors", mesh_errors));
  if (set_tokens == 0) tb_fail("cover: no token with bit 7 set");
  if (model.bin_tokens != 0 || bin_tokens_in != 0) tb_fail("a token was taken as a bin token with the enable off");
endtask

// Enable on: every token has random bits, so bit 7 decides between a bin token and an
// ordinary one. Half of the bin tokens get a rectangle near the triangles.
task automatic test_bin_ordinary();
  int unsigned ordinary = 0;
  set_bin_en(1'b1);
  sink_mode = 2;
  drv_mode  = 1;
  for (int d = 0; d < scaled(60); d++) begin
    car_tb_draw_t draw = draw_random();
    logic [255:0] data;
    if (rng.chance(60)) draw.cull = 2'd0;
    data = token_data(draw);
    if (data[7] && rng.chance(50)) begin
      int x0 = rng.range(0, 700);
      int y0 = rng.range(0, 500);
      data[46:32] = 15'(x0);
      data[62:48] = 15'(y0);
      data[78:64] = 15'(x0 + rng.range(0, 300));
      data[94:80] = 15'(y0 + rng.range(0, 300));
    end
    if (!data[7]) ordinary++;
    front.raw(data, 1'b1, 1'b1);
    random_triangles(rng.range(2, 8), 400);
  end
  drain();
  $display("TB: %0d ordinary tokens and %0d bin tokens with the enable on, %0d quads under a bin clip", ordinary,
           bin_tokens_in, bin_quads);
  if (ordinary == 0 || bin_tokens_in == 0 || bin_quads == 0) tb_fail("cover: ordinary and bin tokens both needed");
endtask

// Commit and token handshake at the same edge, with any token payload
task automatic commit_with_data(logic [255:0] data);
  bit taken;
  drain();
  drv_enable = 1'b0;
  @(posedge clk_i);
  psel_i    <= 1'b1;
  penable_i <= 1'b0;
  pwrite_i  <= 1'b1;
  paddr_i   <= CarRegCommit;
  pwdata_i  <= 32'h1;
  pstrb_i   <= 4'hf;
  @(posedge clk_i);
  penable_i       <= 1'b1;
  s_axis_tvalid_i <= 1'b1;
  s_axis_tdata_i  <= data;
  s_axis_tuser_i  <= 1'b1;
  s_axis_tlast_i  <= 1'b1;
  @(negedge clk_i);
  taken = s_axis_tready_o;
  @(posedge clk_i);
  psel_i    <= 1'b0;
  penable_i <= 1'b0;
  while (!taken) begin
    @(negedge clk_i);
    taken = s_axis_tready_o;
    @(posedge clk_i);
  end
  s_axis_tvalid_i <= 1'b0;
  drv_enable = 1'b1;
  #0.1;
endtask

// Commits of BIN_CTRL: the clip changes only at a token, by the enable of its own snapshot
task automatic test_bin_enable();
  car_tb_draw_t draw = draw_default();
  logic [255:0] data;
  sink_mode = 0;

  // Staged only, then committed without a token
  apb_write(CarTbRegBinCtrl, 32'h1);
  front.bin_token(0, 0, 8, 8);
  plain_tri(20, 20);
  drain();
  apb_commit();
  plain_tri(20, 20);
  front.bin_token(0, 0, 24, 24);
  plain_tri(20, 20);
  drain();
  expect_rendered(0, 1'b1, "staged enable");
  expect_rendered(1, 1'b1, "committed enable before a token");
  expect_rendered(2, 1'b1, "bin token after the commit");
  if (prim_quads[0] != prim_quads[1] || prim_quads[2] >= prim_quads[1]) begin
    tb_fail($sformatf("enable commit: %0d, %0d and %0d quads", prim_quads[0], prim_quads[1], prim_quads[2]));
  end

  // Disabled by a commit: the clip holds until the next token, which turns it off
  set_bin_en(1'b0);
  plain_tri(20, 20);
  draw.prim_base = 32'd10;
  front.raw(token_data(draw) | 256'h80, 1'b1, 1'b1);
  plain_tri(20, 20);
  drain();
  expect_rendered(3, 1'b1, "clip after the disabling commit");
  expect_rendered(10, 1'b1, "token after the disabling commit");
  if (prim_quads[3] != prim_quads[2] || prim_quads[10] != prim_quads[0]) begin
    tb_fail($sformatf("disable commit: %0d and %0d quads, expected %0d and %0d", prim_quads[3], prim_quads[10],
                      prim_quads[2], prim_quads[0]));
  end

  // Same-edge commits: the token takes the enable committed before the write. Its x0 and y0
  // double as the ID base where it is an ordinary token.
  for (int n = 0; n < 8; n++) begin
    int unsigned collisions = commit_token_collisions;
    bit          enable_before = n % 2 == 1;
    int          x0 = 40 + n;
    bit          was_bin;
    set_bin_en(enable_before);
    draw.prim_base = 32'(100 * n + 100);
    plain_token(draw);
    drain();
    apb_write(CarTbRegBinCtrl, {31'd0, !enable_before});
    data = bin_token_data(x0, 1, x0 + 4, 6);
    commit_with_data(data);
    collisions = commit_token_collisions - collisions;
    was_bin = collisions != 0 ? enable_before : !enable_before;
    plain_tri(x0 - 4, 0);
    drain();
    if (was_bin) expect_rendered(100 * n + 100, 1'b1, "same-edge commit, bin token");
    else expect_rendered(x0 + 65536, 1'b1, "same-edge commit, ordinary token");
  end
  if (commit_token_collisions == 0) tb_fail("cover: no BIN_CTRL commit in the same cycle as a token");
  $display("TB: %0d commit and token collisions", commit_token_collisions);
  set_bin_en(1'b0);
endtask

// The random mix with bin tokens, enable commits and token bit 7 random
task automatic test_bin_random();
  int items = scaled(1200);
  bit items_done = 1'b0;
  fork
    begin
      for (int n = 0; n < items; n++) begin
        if (rng.chance(8)) begin
          int x0 = rng.range(0, 800);
          int y0 = rng.range(0, 600);
          front.bin_token(x0, y0, x0 + rng.range(-4, 400), y0 + rng.range(-4, 300), rng.chance(50));
        end else begin
          random_item();
        end
        if (n % 50 == 0) begin
          sink_mode = rng.range(0, 2);
          drv_mode  = rng.range(0, 2);
        end
        while (front.beats.size() > 60) @(posedge clk_i);
      end
      items_done = 1'b1;
    end
    begin
      while (!items_done) begin
        case (rng.range(0, 3))
          0: apb_write(CarTbRegBinCtrl, {rng.u32() >> 1, rng.chance(70)}, 4'(rng.range(0, 15)));
          1: random_staging_write();
          default: apb_commit();
        endcase
        wait_cycles(rng.range(0, 80));
      end
    end
  join
  sink_mode = 1;
  drain();
  $display("TB: %0d bin tokens, %0d quads under a bin clip", bin_tokens_in, bin_quads);
  if (bin_tokens_in == 0) tb_fail("cover: no bin token");
endtask

task automatic test_perf_bin_tokens();
  sink_mode = 0;
  drv_mode  = 0;
  set_bin_en(1'b1);
  drain();
  perf_clear();
  for (int n = 0; n < scaled(1000); n++) front.bin_token(rng.range(0, 1000), rng.range(0, 1000), rng.range(0, 1000), rng.range(0, 1000), 1'b1);
  drain();
  begin
    real cycles = real'(last_in_cycle - first_in_cycle + 1);
    $display("PERF bin_tokens tokens_per_cycle=%0.4f", real'(in_beats) / cycles);
    if (real'(in_beats) / cycles < 1.0) tb_fail("perf_bin_tokens: below one bin token a cycle at the input");
  end
endtask

// RELEASE PROBES
// Coverage here is checked against our own count of the samples inside a half-open rectangle,
// not only against the model.

int unsigned probe_checks;

task automatic probe_check(bit condition, string message);
  probe_checks++;
  if (!condition) tb_fail(message);
endtask

task automatic probe_state(car_tb_draw_t draw, int vp_x0, int vp_y0, int vp_w, int vp_h, bit sc_en,
                           int sc_x0, int sc_y0, int sc_x1, int sc_y1);
  drain();
  set_viewport(vp_x0, vp_y0, vp_w, vp_h);
  set_scissor(sc_en, sc_x0, sc_y0, sc_x1, sc_y1);
  apb_commit();
  send_token(draw);
endtask

// Inclusive pixel clip of a register set
function automatic void probe_clip(car_state_regs_t regs, output int x0, output int y0, output int x1,
                                   output int y1);
  x0 = int'(regs.vp_x0);
  y0 = int'(regs.vp_y0);
  x1 = int'(regs.vp_x0) + int'(regs.vp_w) - 1;
  y1 = int'(regs.vp_y0) + int'(regs.vp_h) - 1;
  if (regs.sc_en) begin
    if (int'(regs.sc_x0) > x0) x0 = int'(regs.sc_x0);
    if (int'(regs.sc_y0) > y0) y0 = int'(regs.sc_y0);
    if (int'(regs.sc_x1) - 1 < x1) x1 = int'(regs.sc_x1) - 1;
    if (int'(regs.sc_y1) - 1 < y1) y1 = int'(regs.sc_y1) - 1;
  end
endfunction

// Rectangle [rx0, rx1) by [ry0, ry1) in subpixels as two triangles with a random diagonal, first
// vertex and winding. Under the top-left rule a sample is covered exactly once when it lies in the
// half-open rectangle and its pixel in the clip, and never otherwise.
task automatic rect_case(string name, int rx0, int ry0, int rx1, int ry1, bit four, car_state_regs_t regs,
                         bit bin = 1'b0, int bx0 = 0, int by0 = 0, int bx1 = 0, int by1 = 0,
                         bit use_fp = 1'b0, real fx0 = 0.0, real fy0 = 0.0, real fx1 = 0.0, real fy1 = 0.0);
  car_tb_vtx_t corner[4];
  int          cx0, cy0, cx1, cy1;
  int          px0, py0, px1, py1;
  int          expected_samples;
  int          errors;
  longint      k;

  drain();
  probe_clip(regs, cx0, cy0, cx1, cy1);
  if (bin) begin
    if (bx0 > cx0) cx0 = bx0;
    if (by0 > cy0) cy0 = by0;
    if (bx1 - 1 < cx1) cx1 = bx1 - 1;
    if (by1 - 1 < cy1) cy1 = by1 - 1;
  end
  mesh_check.start(rx0, ry0, rx1, ry1, four, regs);
  corner[0] = vtx_sub(rx0, ry0);
  corner[1] = vtx_sub(rx1, ry0);
  corner[2] = vtx_sub(rx1, ry1);
  corner[3] = vtx_sub(rx0, ry1);

  // Corners in pixels as given, for snapping cases; the rectangle above is their snapped image
  if (use_fp) begin
    corner[0].x = fx0;
    corner[0].y = fy0;
    corner[1].x = fx1;
    corner[1].y = fy0;
    corner[2].x = fx1;
    corner[2].y = fy1;
    corner[3].x = fx0;
    corner[3].y = fy1;
  end
  if (rng.chance(50)) begin
    front.tri_shuffled(corner[0], corner[1], corner[2]);
    front.tri_shuffled(corner[0], corner[2], corner[3]);
  end else begin
    front.tri_shuffled(corner[0], corner[1], corner[3]);
    front.tri_shuffled(corner[1], corner[2], corner[3]);
  end
  drain();

  // Expected samples, pixel by pixel over the rectangle within the clip
  px0 = (rx0 >>> 8) > cx0 ? (rx0 >>> 8) : cx0;
  py0 = (ry0 >>> 8) > cy0 ? (ry0 >>> 8) : cy0;
  px1 = (rx1 >>> 8) < cx1 ? (rx1 >>> 8) : cx1;
  py1 = (ry1 >>> 8) < cy1 ? (ry1 >>> 8) : cy1;
  for (int py = py0; py <= py1; py++) begin
    for (int px = px0; px <= px1; px++) begin
      for (int s = 0; s < (four ? 4 : 1); s++) begin
        int sample_x = 256 * px + mesh_check.sx[s];
        int sample_y = 256 * py + mesh_check.sy[s];
        bit in_rect = sample_x >= rx0 && sample_x < rx1 && sample_y >= ry0 && sample_y < ry1;
        longint key = car_mesh_check::key(px, py, s);
        int seen = mesh_check.count.exists(key) ? mesh_check.count[key] : 0;
        expected_samples += in_rect;
        probe_checks++;
        if (seen != int'(in_rect)) begin
          if (errors < 6) begin
            tb_fail($sformatf("%s: sample %0d of pixel (%0d,%0d) at (%0d,%0d) covered %0d times, expected %0d",
                              name, s, px, py, sample_x, sample_y, seen, in_rect));
          end
          errors++;
        end
      end
    end
  end

  // Nothing outside the rectangle's pixels within the clip
  if (mesh_check.count.first(k)) begin
    do begin
      int px = int'((k / 4) % 65536);
      int py = int'((k / 4) / 65536);
      probe_checks++;
      if (px < px0 || px > px1 || py < py0 || py > py1) begin
        if (errors < 6) tb_fail($sformatf("%s: pixel (%0d,%0d) covered outside the rectangle and clip", name, px, py));
        errors++;
      end
    end while (mesh_check.count.next(k));
  end
  mesh_check.active = 1'b0;
  $display("TB-RECT %s: [%0d, %0d) by [%0d, %0d) clip [%0d, %0d] by [%0d, %0d] %s, %0d samples, %0d quads, %0d errors",
           name, rx0, rx1, ry0, ry1, cx0, cx1, cy0, cy1, four ? "4x" : "1x", expected_samples, mesh_check.quads, errors);
endtask

// Subpixel coordinate on a sample line of pixel p, moved by at most one subpixel
function automatic int sample_line(int p, int offset, bit jitter);
  return 256 * p + offset + (jitter ? rng.range(-1, 1) : 0);
endfunction

// Rectangle corners on sample lines around pixel (bx, by), width and height in pixels
task automatic rect_on_samples(string name, int bx, int by, int w, int h, bit four, bit jitter);
  int rx0 = sample_line(bx, mesh_check.sx[rng.range(0, four ? 3 : 0)], jitter);
  int ry0 = sample_line(by, mesh_check.sy[rng.range(0, four ? 3 : 0)], jitter);
  int rx1 = sample_line(bx + w, mesh_check.sx[rng.range(0, four ? 3 : 0)], jitter);
  int ry1 = sample_line(by + h, mesh_check.sy[rng.range(0, four ? 3 : 0)], jitter);
  if (rx1 <= rx0) rx1 = rx0 + 1;
  if (ry1 <= ry0) ry1 = ry0 + 1;
  if (rx1 > (1 << 23) - 1) rx1 = (1 << 23) - 1;
  if (ry1 > (1 << 23) - 1) ry1 = (1 << 23) - 1;
  rect_case(name, rx0, ry0, rx1, ry1, four, committed_q);
endtask

task automatic rect_on_samples_bin(string name, int bx, int by, int w, int h, bit four, int bx0, int by0, int bx1,
                                   int by1);
  int rx0 = sample_line(bx, mesh_check.sx[rng.range(0, four ? 3 : 0)], 1'b1);
  int ry0 = sample_line(by, mesh_check.sy[rng.range(0, four ? 3 : 0)], 1'b1);
  int rx1 = sample_line(bx + w, mesh_check.sx[rng.range(0, four ? 3 : 0)], 1'b1);
  int ry1 = sample_line(by + h, mesh_check.sy[rng.range(0, four ? 3 : 0)], 1'b1);
  if (rx1 > (1 << 23) - 1) rx1 = (1 << 23) - 1;
  if (ry1 > (1 << 23) - 1) ry1 = (1 << 23) - 1;
  rect_case(name, rx0, ry0, rx1, ry1, four, committed_q, 1'b1, bx0, by0, bx1, by1);
endtask

task automatic test_fill_rect();
  int           band_max = (1 << 23) - 1;
  int           band_min = -(1 << 23);
  car_tb_draw_t draw = draw_default();
  sink_mode = 1;
  drv_mode  = 1;
  for (int mode = 0; mode < 3; mode++) begin
    bit four = mode != 0;
    draw.msaa4x = four;
    if (mode == 2) begin
      int sx[4] = '{0, 255, 128, 1};
      int sy[4] = '{255, 0, 128, 254};
      set_pattern(sx, sy);
    end

    // Full surface, rectangles at tile and quad borders
    probe_state(draw, 0, 0, 16384, 16384, 1'b0, 0, 0, 0, 0);
    mesh_check.start(0, 0, 1, 1, four, committed_q);
    for (int n = 0; n < scaled(24); n++) begin
      int bx = 8 * rng.range(0, 2040) + rng.range(-1, 1);
      int by = 8 * rng.range(0, 2040) + rng.range(-1, 1);
      if (bx < 0) bx = 0;
      if (by < 0) by = 0;
      rect_on_samples($sformatf("m%0d tile %0d", mode, n), bx, by, rng.range(0, 17), rng.range(0, 17), four,
                      n % 2 == 1);
    end

    // Rectangles one subpixel wide or high on a sample line
    for (int n = 0; n < scaled(8); n++) begin
      int bx = 8 * rng.range(1, 500);
      int by = 8 * rng.range(1, 500);
      int rx = sample_line(bx, mesh_check.sx[rng.range(0, four ? 3 : 0)], 1'b0);
      int ry = sample_line(by, mesh_check.sy[rng.range(0, four ? 3 : 0)], 1'b0);
      if (n % 2 == 0) rect_case($sformatf("m%0d column %0d", mode, n), rx, ry - 700, rx + 1, ry + 2000, four, committed_q);
      else rect_case($sformatf("m%0d row %0d", mode, n), rx - 700, ry, rx + 2000, ry + 1, four, committed_q);
    end

    // Viewports one pixel wide or high, the last at the far edge
    for (int n = 0; n < 6; n++) begin
      int vx = n < 5 ? rng.range(0, 16000) : 16383;
      int vy = n < 5 ? rng.range(0, 16000) : 16383;
      int vw = n % 3 == 1 ? 5 : 1;
      int vh = n % 3 == 2 ? 5 : 1;
      probe_state(draw, vx, vy, vw, vh, 1'b0, 0, 0, 0, 0);
      mesh_check.start(0, 0, 1, 1, four, committed_q);
      rect_on_samples($sformatf("m%0d viewport %0dx%0d at (%0d,%0d)", mode, vw, vh, vx, vy), vx - 2, vy - 2, 5, 5,
                      four, 1'b1);
      rect_on_samples($sformatf("m%0d viewport inner %0d", mode, n), vx, vy, 0, 0, four, 1'b0);
    end

    // Largest viewport at the far corner, scissors of one pixel at its far edge
    probe_state(draw, 16383, 16383, 16384, 16384, 1'b1, 32766, 32766, 32767, 32767);
    rect_case($sformatf("m%0d far corner, band-wide", mode), band_min, band_min, band_max, band_max, four, committed_q);
    rect_on_samples($sformatf("m%0d far corner, on samples", mode), 32765, 32765, 2, 2, four, 1'b1);
    probe_state(draw, 16383, 16383, 16384, 16384, 1'b1, 32700, 32766, 32767, 32767);
    rect_on_samples($sformatf("m%0d far row", mode), 32690, 32765, 30, 1, four, 1'b1);
    rect_case($sformatf("m%0d far row, band-wide", mode), band_min, band_min, band_max, band_max, four, committed_q);
    probe_state(draw, 16383, 16383, 16384, 16384, 1'b1, 32766, 32700, 32767, 32767);
    rect_on_samples($sformatf("m%0d far column", mode), 32765, 32690, 1, 30, four, 1'b1);

    // Bin clips at the far edge and one pixel wide, band-sized and on-sample rectangles
    probe_state(draw, 16383, 16383, 16384, 16384, 1'b0, 0, 0, 0, 0);
    set_bin_en(1'b1);
    for (int n = 0; n < 4; n++) begin
      int bx0 = n < 2 ? 32760 + n : rng.range(16383, 32700);
      int by0 = n < 2 ? 32761 - n : rng.range(16383, 32700);
      int bx1 = n == 0 ? 32767 : bx0 + 1 + n;
      int by1 = n == 1 ? 32767 : by0 + 1 + n % 2;
      front.bin_token(bx0, by0, bx1, by1, n % 2 == 1);
      rect_case($sformatf("m%0d bin %0d, band-wide", mode, n), band_min, band_min, band_max, band_max, four, committed_q,
                1'b1, bx0, by0, bx1, by1);
      rect_on_samples_bin($sformatf("m%0d bin %0d, on samples", mode, n), bx0 - 1, by0 - 1, bx1 - bx0 + 1,
                          by1 - by0 + 1, four, bx0, by0, bx1, by1);
    end
    set_bin_en(1'b0);

    // Band-sized triangles whose near edges cross a small scissor on sample lines
    for (int n = 0; n < scaled(10); n++) begin
      int sx0 = rng.range(0, 32700);
      int sy0 = rng.range(0, 32700);
      int sw = rng.range(1, 12);
      int sh = rng.range(1, 12);
      int vx = sx0 > 16383 ? 16383 : sx0;
      int vy = sy0 > 16383 ? 16383 : sy0;
      int rx = sample_line(sx0 + rng.range(0, sw - 1), mesh_check.sx[rng.range(0, four ? 3 : 0)], n % 2 == 1);
      int ry = sample_line(sy0 + rng.range(0, sh - 1), mesh_check.sy[rng.range(0, four ? 3 : 0)], n % 2 == 1);
      probe_state(draw, vx, vy, 16384, 16384, 1'b1, sx0, sy0, sx0 + sw, sy0 + sh);
      case (n % 4)
        0: rect_case($sformatf("m%0d band %0d left top", mode, n), band_min, band_min, rx, ry, four, committed_q);
        1: rect_case($sformatf("m%0d band %0d right bottom", mode, n), rx, ry, band_max, band_max, four, committed_q);
        2: rect_case($sformatf("m%0d band %0d right top", mode, n), rx, band_min, band_max, ry, four, committed_q);
        default: rect_case($sformatf("m%0d band %0d left bottom", mode, n), band_min, ry, rx, band_max, four, committed_q);
      endcase
    end
  end
  sink_mode = 0;
  drv_mode  = 0;
  $display("TB-CHECKS fill_rect %0d", probe_checks);
endtask

// W AND DEPTH AT THE ENDS OF THE FP32 RANGE
// The bounds hold for any common scale of w, so the three w share one exponent k and differ by at
// most 2^16. Products of two w leave the FP32 range at both ends of the k list.

task automatic w_scale_triangle(int k, real spread, real z_scale);
  car_tb_vtx_t vertex[3];
  real         x = rng.uniform(20.0, 2000.0);
  real         y = rng.uniform(20.0, 2000.0);
  int          far = rng.range(0, 2);
  vertex[0] = vtx_px(x, y);
  vertex[1] = vtx_px(x + rng.uniform(8.0, 40.0), y + rng.uniform(-6.0, 6.0));
  vertex[2] = vtx_px(x + rng.uniform(-6.0, 6.0), y + rng.uniform(8.0, 40.0));
  foreach (vertex[i]) begin
    vertex[i].w = (2.0 ** k) * (spread < 0.0 ? (i == far ? 65536.0 : 1.0) : 2.0 ** rng.uniform(0.0, spread));
    vertex[i].z = z_scale * rng.uniform(-1.0, 1.0);
  end
  front.tri_shuffled(vertex[0], vertex[1], vertex[2]);
endtask

task automatic test_w_scale();
  int exponents[12] = '{-126, -125, -120, -100, -64, -40, 40, 64, 100, 110, 111, 0};
  real z_scales[4] = '{1.0, 1.0e30, 1.0e-30, 1.0e20};
  sink_mode = 2;
  drv_mode  = 1;
  foreach (exponents[e]) begin
    for (int variant = 0; variant < 4; variant++) begin
      car_tb_draw_t draw = draw_default();
      int unsigned  errors = sb.errors;
      int unsigned  bary_checked = sb.bary_checked;
      draw.msaa4x     = variant[0];
      draw.deriv_quad = variant[1];
      draw.uv_sets    = 2'd2;
      draw.log2_w0    = 4'(rng.range(0, 12));
      draw.log2_h0    = 4'(rng.range(0, 12));
      draw.log2_w1    = 4'(rng.range(0, 12));
      draw.log2_h1    = 4'(rng.range(0, 12));
      send_token(draw);
      w_scale_triangle(exponents[e], 0.0, z_scales[variant]);
      w_scale_triangle(exponents[e], 8.0, z_scales[variant]);
      if (exponents[e] <= 111) w_scale_triangle(exponents[e], 16.0, z_scales[variant]);
      if (exponents[e] <= 111) w_scale_triangle(exponents[e], -1.0, z_scales[variant]);
      drain();
      probe_check(sb.bary_checked > bary_checked, $sformatf("w_scale 2^%0d: no barycentric checked", exponents[e]));
      $display("TB-WSCALE w 2^%0d %s %s z %g: %0d pixels checked, %0d scoreboard errors", exponents[e],
               variant[0] ? "4x" : "1x", variant[1] ? "quad" : "analytic", z_scales[variant],
               sb.bary_checked - bary_checked, sb.errors - errors);
    end
  end
  sink_mode = 0;
  drv_mode  = 0;
  $display("TB-CHECKS w_scale %0d", probe_checks);
endtask

// DEPTH NEAR THE TOP OF THE FP32 RANGE
// Depth is bounded relative to the largest |z| with no limit on z itself, so z near 2^128 must give
// finite values even where z_1 - z_0 is beyond the FP32 range.

task automatic depth_case(string name, real z0, real z1, real z2, bit four);
  car_tb_draw_t draw = draw_default();
  int unsigned  errors = sb.errors;
  int unsigned  checked = sb.depth_checked;
  int unsigned  missed = sb.depth_miss;
  car_tb_vtx_t  vertex[3];
  real          x = rng.uniform(20.0, 2000.0);
  real          y = rng.uniform(20.0, 2000.0);
  draw.msaa4x = four;
  send_token(draw);
  vertex[0] = vtx_px(x, y);
  vertex[1] = vtx_px(x + rng.uniform(10.0, 30.0), y + rng.uniform(-4.0, 4.0));
  vertex[2] = vtx_px(x + rng.uniform(-4.0, 4.0), y + rng.uniform(10.0, 30.0));
  vertex[0].z = z0;
  vertex[1].z = z1;
  vertex[2].z = z2;
  front.tri_shuffled(vertex[0], vertex[1], vertex[2]);
  drain();
  probe_check(sb.depth_checked > checked, $sformatf("depth_range %s: no depth checked", name));
  $display("TB-DEPTH %s %s, (%0.3f, %0.3f, z %g) (%0.3f, %0.3f, z %g) (%0.3f, %0.3f, z %g): %0d depths checked, %0d outside the bound, %0d scoreboard errors",
           name, four ? "4x" : "1x", vertex[0].x, vertex[0].y, z0, vertex[1].x, vertex[1].y, z1, vertex[2].x, vertex[2].y,
           z2, sb.depth_checked - checked, sb.depth_miss - missed, sb.errors - errors);
endtask

task automatic test_depth_range();
  real big = 3.0e38;
  real top = 3.4e38;
  sink_mode = 1;
  for (int four = 0; four < 2; four++) begin
    depth_case("control 1", 1.0, -1.0, 0.5, four[0]);
    depth_case("large, differences finite", top, big, 0.5 * (top + big), four[0]);
    depth_case("large, differences finite, negative", -top, -big, -big, four[0]);
    depth_case("z_1 - z_0 beyond FP32", big, -big, 0.0, four[0]);
    depth_case("z_2 - z_0 beyond FP32", -top, -top, top, four[0]);
    depth_case("both differences beyond FP32", top, -top, -top, four[0]);
    for (int n = 0; n < 4; n++) begin
      depth_case($sformatf("random %0d", n), rng.uniform(-big, big), rng.uniform(-big, big), rng.uniform(-big, big),
                 four[0]);
    end
  end
  sink_mode = 0;
  $display("TB-CHECKS depth_range %0d", probe_checks);
endtask

// DRAW STATE BEFORE THE FIRST TOKEN
// A commit before the first token after a reset must not reach the draw, which runs with the
// reset registers and every token field zero.

task automatic pre_token_round(string name);
  int sx[4] = '{16, 16, 16, 16};
  int sy[4] = '{16, 16, 16, 16};
  car_tb_draw_t draw = draw_default();
  logic [31:0]  culled;
  set_viewport(300, 300, 4, 4);
  set_scissor(1'b1, 301, 301, 303, 303);
  set_pattern(sx, sy);
  apb_write(CarTbRegBinCtrl, 32'h1);
  apb_commit();
  wait_cycles(4);

  // Reset registers, 1x, IDs from zero
  rect_case({name, " before the token"}, 256 * 280 + 128, 256 * 280 + 100, 256 * 310 + 129, 256 * 312 + 128,
            1'b0, CarStateRegsReset);
  probe_check(last_prim == 1, $sformatf("%s: last ID %0d, expected 1", name, last_prim));
  apb_read(CarRegCntCulled, culled);
  front.triangle(vtx_px(10.0, 10.0), vtx_px(40.0, 12.0), vtx_px(12.0, 40.0));
  drain();
  probe_check(prim_rendered(2), $sformatf("%s: triangle outside the committed viewport not rendered", name));
  check_reg(CarRegCntCulled, culled, "CNT_CULLED");

  // The next token takes the committed set
  draw.msaa4x    = 1'b1;
  draw.prim_base = 32'd900;
  plain_token(draw);
  rect_case({name, " after the token"}, 256 * 280 + 128, 256 * 280 + 100, 256 * 310 + 129, 256 * 312 + 128,
            1'b1, committed_q);
  front.triangle(vtx_px(10.0, 10.0), vtx_px(40.0, 12.0), vtx_px(12.0, 40.0));
  drain();
  probe_check(!prim_rendered(902), $sformatf("%s: triangle outside the committed viewport rendered", name));
endtask

task automatic test_pre_token();
  sink_mode = 1;
  pre_token_round("first");
  check_registers();
  prim_quads.delete();
  do_reset(3);
  pre_token_round("after reset");
  prim_quads.delete();

  // Reset with the last committed set still staged: the commit after reset copies reset values
  set_viewport(500, 500, 2, 2);
  do_reset(5);
  apb_commit();
  rect_case("reset then commit", 256 * 495, 256 * 495, 256 * 510, 256 * 510, 1'b0, CarStateRegsReset);
  sink_mode = 0;
  $display("TB-CHECKS pre_token %0d", probe_checks);
endtask

// PRIMITIVE ID WRAP

task automatic test_prim_wrap();
  car_tb_draw_t draw = draw_default();
  draw.prim_base = 32'hffff_fffe;
  send_token(draw);
  plain_tri(20, 20);
  plain_tri(60, 20);
  plain_tri(100, 20);
  drain();
  probe_check(prim_rendered(64'hffff_fffe) && prim_rendered(64'hffff_ffff) && prim_rendered(0),
              "prim_wrap: IDs 0xfffffffe, 0xffffffff and 0 not all rendered");
  probe_check(last_prim == 0, $sformatf("prim_wrap: last ID %0d, expected 0", last_prim));

  // A damaged packet of six beats consumes two IDs across the wrap
  draw.prim_base = 32'hffff_ffff;
  send_token(draw);
  repeat (5) vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(1, "damaged packet across the wrap");

  // Token inside a packet at the wrap, then a bin token inside a packet
  draw.prim_base = 32'hffff_ffff;
  send_token(draw);
  vbeat(1'b0);
  vbeat(1'b0);
  draw.prim_base = 32'hffff_fffe;
  send_token(draw);
  vbeat(1'b1);
  malformed_good(32'hffff_ffff, "token inside a packet at the wrap");
  set_bin_en(1'b1);
  draw.prim_base = 32'hffff_ffff;
  plain_token(draw);
  vbeat(1'b0);
  front.bin_token(0, 0, 16384, 16384);
  vbeat(1'b0);
  vbeat(1'b1);
  malformed_good(1, "bin token inside a packet at the wrap");
  set_bin_en(1'b0);
  send_token(draw_default());
  drain();
  probe_checks += 3;
  $display("TB-CHECKS prim_wrap %0d", probe_checks);
endtask

// OUTPUT BACK-PRESSURE PATTERNS
// The sink is driven here: single-cycle ready pulses, long stalls, alternating ready and bursts,
// with tokens, damaged packets and register traffic in between.

task automatic test_sink_pulses();
  bit          items_done;
  int unsigned busy_reads;
  sink_mode = 4;
  m_axis_tready_i <= 1'b0;
  drv_mode = 2;
  fork
    begin
      for (int n = 0; n < scaled(150); n++) begin
        int choice = rng.range(0, 99);
        if (choice < 20) begin
          car_tb_draw_t draw = draw_random();
          draw.cull = 2'd0;
          send_token(draw);
          if (rng.chance(30)) send_token(draw_random());
        end else if (choice < 80) begin
          random_triangles(1, 60);
        end else if (choice < 90) begin
          random_triangles(1, 400);
        end else begin
          // Never three beats, which could end as a large good triangle
          int beats = rng.chance(50) ? rng.range(1, 2) : rng.range(4, 5);
          if (rng.chance(50)) send_token(draw_random());
          for (int b = 0; b < beats; b++) vbeat(b == beats - 1 ? rng.chance(70) : 1'b0);
          send_token(draw_random());
        end
        while (front.beats.size() > 40) @(posedge clk_i);
      end
      items_done = 1'b1;
    end
    begin
      while (!items_done || !front_idle() || sb.outstanding() > 0) begin
        case (rng.range(0, 3))
          0: begin
            repeat (rng.range(5, 40)) begin
              m_axis_tready_i <= 1'b1;
              @(posedge clk_i);
              m_axis_tready_i <= 1'b0;
              repeat (rng.range(1, 8)) @(posedge clk_i);
            end
          end
          1: begin
            m_axis_tready_i <= 1'b0;
            repeat (20) @(posedge clk_i);
            if (m_axis_tvalid_o === 1'b1) begin
              logic [31:0] status;
              apb_read(CarRegStatus, status);
              busy_reads++;
              probe_check(status[0] === 1'b1, "sink_pulses: STATUS.busy low while an output beat is held");
            end
            repeat (rng.range(200, 1500)) @(posedge clk_i);
          end
          2: begin
            repeat (rng.range(20, 200)) begin
              m_axis_tready_i <= !m_axis_tready_i;
              @(posedge clk_i);
            end
          end
          default: begin
            m_axis_tready_i <= 1'b1;
            repeat (rng.range(1, 60)) @(posedge clk_i);
          end
        endcase
      end
    end
    begin
      while (!items_done) begin
        case (rng.range(0, 5))
          0, 1: random_staging_write();
          2: apb_commit();
          3: apb_write(CarRegIrqEn, 32'(rng.range(0, 7)));
          default: apb_write(CarRegErr, 32'(rng.range(0, 7)), 4'(rng.range(0, 15)));
        endcase
        wait_cycles(rng.range(0, 150));
      end
    end
  join
  sink_mode = 0;
  drain();
  $display("TB: %0d busy reads under a held beat", busy_reads);
  probe_check(busy_reads > 0, "sink_pulses: cover, no STATUS read under a held beat");
  $display("TB-CHECKS sink_pulses %0d", probe_checks);
endtask

// FACING AND ZERO AREA UNDER EVERY CULL SETTING
// Culling is predicted from our own 2A of the subpixel positions.

typedef struct {
  int x[3];
  int y[3];
} probe_tri_t;

function automatic longint probe_area2(probe_tri_t t);
  return longint'(t.x[1] - t.x[0]) * longint'(t.y[2] - t.y[0]) -
         longint'(t.x[2] - t.x[0]) * longint'(t.y[1] - t.y[0]);
endfunction

task automatic test_cull_zero();
  int prim = 3000;
  for (int cull = 0; cull < 4; cull++) begin
    for (int ccw = 0; ccw < 2; ccw++) begin
      car_tb_draw_t draw = draw_default();
      probe_tri_t   tris[$];
      logic [31:0]  culled_before;
      logic [31:0]  culled_after;
      int           culled_expected = 0;
      int           x = 256 * rng.range(20, 3000) + rng.range(0, 255);
      int           y = 256 * rng.range(20, 3000) + rng.range(0, 255);
      int           px = 256 * rng.range(20, 3000) + 3;
      int           py = 256 * rng.range(20, 3000) + 5;
      drain();
      apb_read(CarRegCntCulled, culled_before);
      draw.cull      = 2'(cull);
      draw.front_ccw = ccw[0];
      draw.msaa4x    = rng.chance(50);
      draw.uv_sets   = 2'(rng.range(0, 2));
      draw.prim_base = 32'(prim);
      send_token(draw);
      tris.push_back('{x: '{x, x + 3000, x + 400}, y: '{y, y + 500, y + 3500}});
      tris.push_back('{x: '{x, x + 400, x + 3000}, y: '{y, y + 3500, y + 500}});
      tris.push_back('{x: '{x, x + 1000, x + 2000}, y: '{y, y + 1000, y + 2000}});
      tris.push_back('{x: '{x + 2000, x, x + 1000}, y: '{y + 2000, y, y + 1000}});
      tris.push_back('{x: '{x, x, x + 900}, y: '{y, y, y + 300}});
      tris.push_back('{x: '{x, x, x}, y: '{y, y, y}});
      tris.push_back('{x: '{x, x + 1500, x}, y: '{y, y, y}});
      tris.push_back('{x: '{px, px + 1, px + 1}, y: '{py, py, py + 1}});
      tris.push_back('{x: '{px, px + 1, px + 1}, y: '{py, py + 1, py}});
      tris.push_back('{x: '{x, x + 5000, x + 5001}, y: '{y, y + 1, y + 2}});
      tris.push_back('{x: '{x, x + 5001, x + 5000}, y: '{y, y + 2, y + 1}});
      foreach (tris[n]) begin
        car_tb_vtx_t vertex[3];
        foreach (vertex[i]) vertex[i] = vtx_sub(tris[n].x[i], tris[n].y[i]);
        front.triangle(vertex[0], vertex[1], vertex[2]);
      end

      // Two vertices apart in FP32 that snap to the same subpixel
      begin
        car_tb_vtx_t vertex[3];
        vertex[0] = vtx_px(50.0, 60.0);
        vertex[1] = vtx_px(50.0, 60.0);
        vertex[1].x = 50.0 + 1.0 / 1024.0;
        vertex[2] = vtx_px(70.0, 90.0);
        front.triangle(vertex[0], vertex[1], vertex[2]);
        tris.push_back('{x: '{50 * 256, 50 * 256, 70 * 256}, y: '{60 * 256, 60 * 256, 90 * 256}});
      end
      drain();

      foreach (tris[n]) begin
        longint area2 = probe_area2(tris[n]);
        bit     front_facing = ccw ? area2 < 0 : area2 > 0;
        bit     culled = area2 == 0 || (cull == 1 && front_facing) || (cull == 2 && !front_facing);
        string  name = $sformatf("cull %0d front_ccw %0d triangle %0d (2A %0d)", cull, ccw, n, area2);
        culled_expected += culled;
        if (n < 2) begin
          probe_check(prim_rendered(prim + n) == !culled, $sformatf("%s: %s", name, culled ? "rendered" : "not rendered"));
          if (!culled && prim_rendered(prim + n)) begin
            probe_check(prim_front[prim + n] == front_facing, $sformatf("%s: front bit %b", name, prim_front[prim + n]));
          end
        end else if (culled) begin
          probe_check(!prim_rendered(prim + n), $sformatf("%s: rendered, expected culled", name));
        end
      end
      apb_read(CarRegCntCulled, culled_after);
      probe_check(culled_after - culled_before == culled_expected,
                  $sformatf("cull %0d front_ccw %0d: CNT_CULLED rose by %0d, expected %0d", cull, ccw,
                            culled_after - culled_before, culled_expected));
      prim += tris.size();
    end
  end
  $display("TB-CHECKS cull_zero %0d", probe_checks);
endtask

// LOD CLAMPS
// Set 0 spans 2^127 over a few pixels of a 2^15 texture, far above the top of the LOD range, and
// inside the uv range in analytic mode. Set 1 is constant, so its exact derivatives are zero.

int unsigned lod_top_seen;
int unsigned lod_top_near;
int unsigned lod_zero_seen;
int unsigned lod_zero_exact;
bit          lod_watch;
logic [15:0] lod_watch_mask;

always @(posedge clk_i) begin
  if (rst_ni === 1'b1 && lod_watch && m_axis_tvalid_o === 1'b1 && m_axis_tready_i) begin
    if (m_axis_tuser_o[1:0] == 2'd0) lod_watch_mask = m_axis_tuser_o[45:30];
    if (m_axis_tuser_o[1:0] == 2'd1) begin
      for (int p = 0; p < 4; p++) begin
        automatic logic signed [15:0] lod = m_axis_tuser_o[3+16*p +: 16];
        if (lod_watch_mask[4*p +: 4] == 0) continue;
        if (m_axis_tuser_o[2] == 1'b0) begin
          lod_top_seen++;
          if (lod >= 16'sh7ff8) lod_top_near++;
          else if (lod_top_seen - lod_top_near <= 4) $display("TB-LOD set 0 pixel %0d: LOD 0x%04h", p, lod);
        end else begin
          lod_zero_seen++;
          if (lod == 16'sh8000) lod_zero_exact++;
          else if (lod_zero_seen - lod_zero_exact <= 4) $display("TB-LOD constant set pixel %0d: LOD 0x%04h", p, lod);
        end
      end
    end
  end
end

task automatic test_lod_clamp();
  for (int variant = 0; variant < 4; variant++) begin
    car_tb_draw_t draw = draw_default();
    draw.msaa4x     = variant[0];
    draw.deriv_quad = variant[1];
    draw.uv_sets    = 2'd2;
    draw.log2_w0    = 4'd15;
    draw.log2_h0    = 4'd15;
    draw.log2_w1    = 4'd15;
    draw.log2_h1    = 4'd15;
    drain();
    lod_watch = !variant[1];
    send_token(draw);
    for (int n = 0; n < 6; n++) begin
      car_tb_vtx_t vertex[3];
      real         x = rng.uniform(40.0, 900.0);
      real         y = rng.uniform(40.0, 600.0);
      real         c = rng.uniform(-3.0, 3.0);
      vertex[0] = vtx_px(x, y);
      vertex[1] = vtx_px(x + rng.uniform(6.0, 12.0), y + rng.uniform(-2.0, 2.0));
      vertex[2] = vtx_px(x + rng.uniform(-2.0, 2.0), y + rng.uniform(6.0, 12.0));
      foreach (vertex[i]) begin
        vertex[i].w  = n < 3 ? 1.0 : rng.uniform(1.0, 4.0);
        vertex[i].u0 = i == 1 ? 2.0 ** 127 : 0.0;
        vertex[i].v0 = i == 2 ? -(2.0 ** 127) : 0.0;
        vertex[i].u1 = c;
        vertex[i].v1 = -c;
      end
      front.tri_shuffled(vertex[0], vertex[1], vertex[2]);
    end
    drain();
    lod_watch = 1'b0;
  end

  // The reference of the top clamp is 127 + 255/256 at every pixel, so 99% must be within 1/32
  $display("TB-LOD analytic: %0d covered pixels of the spanning set, %0d within 1/32 of the top clamp; %0d of the constant set, %0d at 0x8000",
           lod_top_seen, lod_top_near, lod_zero_seen, lod_zero_exact);
  probe_checks += lod_top_seen;
  if (lod_top_seen == 0) tb_fail("lod_clamp: no covered pixel watched");
  if (100 * lod_top_near < 99 * lod_top_seen) begin
    tb_fail($sformatf("lod_clamp: %0d of %0d pixels within 1/32 of the top clamp, below 99%%", lod_top_near, lod_top_seen));
  end
  $display("TB-CHECKS lod_clamp %0d", probe_checks);
endtask

// OWN COVERAGE COUNT
// Quads with a covered sample for one triangle of subpixel positions, from the edge functions and
// the top-left rule, inside an inclusive pixel clip. Culled triangles give zero.
function automatic int own_quads(probe_tri_t t, bit four, car_state_regs_t regs, int cx0, int cy0, int cx1, int cy1);
  longint alpha[3], beta[3], gamma[3];
  longint area2;
  bit     top_left[3];
  int     sx[4], sy[4];
  int     x0, y0, x1, y1;
  int     quads = 0;
  for (int i = 0; i < 3; i++) begin
    int j = (i + 1) % 3;
    int k = (i + 2) % 3;
    alpha[i] = longint'(t.y[j]) - longint'(t.y[k]);
    beta[i]  = longint'(t.x[k]) - longint'(t.x[j]);
    gamma[i] = longint'(t.x[j]) * longint'(t.y[k]) - longint'(t.x[k]) * longint'(t.y[j]);
  end
  area2 = gamma[0] + gamma[1] + gamma[2];
  if (area2 == 0) return 0;
  for (int i = 0; i < 3; i++) begin
    if (area2 < 0) begin
      alpha[i] = -alpha[i];
      beta[i]  = -beta[i];
      gamma[i] = -gamma[i];
    end
    top_left[i] = alpha[i] > 0 || (alpha[i] == 0 && beta[i] > 0);
  end
  for (int s = 0; s < 4; s++) begin
    sx[s] = four ? int'(regs.pattern[s].x) : 128;
    sy[s] = four ? int'(regs.pattern[s].y) : 128;
  end
  x0 = (t.x[0] < t.x[1] ? (t.x[0] < t.x[2] ? t.x[0] : t.x[2]) : (t.x[1] < t.x[2] ? t.x[1] : t.x[2])) >>> 8;
  x1 = (t.x[0] > t.x[1] ? (t.x[0] > t.x[2] ? t.x[0] : t.x[2]) : (t.x[1] > t.x[2] ? t.x[1] : t.x[2])) >>> 8;
  y0 = (t.y[0] < t.y[1] ? (t.y[0] < t.y[2] ? t.y[0] : t.y[2]) : (t.y[1] < t.y[2] ? t.y[1] : t.y[2])) >>> 8;
  y1 = (t.y[0] > t.y[1] ? (t.y[0] > t.y[2] ? t.y[0] : t.y[2]) : (t.y[1] > t.y[2] ? t.y[1] : t.y[2])) >>> 8;
  if (cx0 > x0) x0 = cx0;
  if (cy0 > y0) y0 = cy0;
  if (cx1 < x1) x1 = cx1;
  if (cy1 < y1) y1 = cy1;
  for (int qy = y0 >>> 1; qy <= y1 >>> 1; qy++) begin
    for (int qx = x0 >>> 1; qx <= x1 >>> 1; qx++) begin
      bit hit = 1'b0;
      for (int p = 0; p < 4 && !hit; p++) begin
        int px = 2 * qx + p % 2;
        int py = 2 * qy + p / 2;
        if (px < x0 || px > x1 || py < y0 || py > y1) continue;
        for (int s = 0; s < (four ? 4 : 1); s++) begin
          longint sample_x = 256 * longint'(px) + sx[s];
          longint sample_y = 256 * longint'(py) + sy[s];
          bit covered = 1'b1;
          for (int i = 0; i < 3; i++) begin
            longint e = alpha[i] * sample_x + beta[i] * sample_y + gamma[i];
            if (!(e > 0 || (e == 0 && top_left[i]))) covered = 1'b0;
          end
          if (covered) hit = 1'b1;
        end
      end
      quads += hit;
    end
  end
  return quads;
endfunction

// REGISTER COMMITS WHILE THE OUTPUT IS HELD
// With the sink stalled, each round sends a draw, commits a new set, sends the same triangle with
// and without a new token, and stages a further set without committing it. Quad counts per
// triangle come from our own coverage count under the set that its token took.

task automatic test_commit_stall();
  int prim = 5000;
  for (int round = 0; round < scaled(12); round++) begin
    car_tb_draw_t    draw = draw_default();
    car_state_regs_t before_regs;
    car_state_regs_t after_regs;
    probe_tri_t      t;
    int              x = 256 * rng.range(40, 3000) + rng.range(0, 255);
    int              y = 256 * rng.range(40, 3000) + rng.range(0, 255);
    int              cx0, cy0, cx1, cy1;
    int              expected[4];
    int              sx[4];
    int              sy[4];
    bit              four = rng.chance(50);

    t = '{x: '{x, x + rng.range(2000, 8000), x + rng.range(-1000, 1000)},
          y: '{y, y + rng.range(-1000, 1000), y + rng.range(2000, 8000)}};
    drain();
    sink_mode = 3;
    draw.msaa4x    = four;
    draw.uv_sets   = 2'(rng.range(0, 2));
    draw.prim_base = 32'(prim);
    before_regs    = committed_q;
    send_token(draw);
    front.triangle(vtx_sub(t.x[0], t.y[0]), vtx_sub(t.x[1], t.y[1]), vtx_sub(t.x[2], t.y[2]));
    wait_cycles(rng.range(1, 40));

    // New set committed while the first draw waits at the output
    set_viewport((x >>> 8) + rng.range(0, 6), (y >>> 8) + rng.range(0, 6), rng.range(1, 12), rng.range(1, 12));
    set_scissor(rng.chance(50), (x >>> 8) + rng.range(0, 10), (y >>> 8) + rng.range(0, 10), (x >>> 8) + rng.range(4, 30),
                (y >>> 8) + rng.range(4, 30));
    for (int s = 0; s < 4; s++) begin
      sx[s] = rng.range(0, 255);
      sy[s] = rng.range(0, 255);
    end
    set_pattern(sx, sy);
    apb_commit();
    after_regs = committed_q;
    front.triangle(vtx_sub(t.x[0], t.y[0]), vtx_sub(t.x[1], t.y[1]), vtx_sub(t.x[2], t.y[2]));
    draw.prim_base = 32'(prim + 10);
    send_token(draw);
    front.triangle(vtx_sub(t.x[0], t.y[0]), vtx_sub(t.x[1], t.y[1]), vtx_sub(t.x[2], t.y[2]));

    // Staged only: no effect on the next token
    set_viewport(0, 0, 1, 1);
    draw.prim_base = 32'(prim + 20);
    send_token(draw);
    front.triangle(vtx_sub(t.x[0], t.y[0]), vtx_sub(t.x[1], t.y[1]), vtx_sub(t.x[2], t.y[2]));
    wait_cycles(rng.range(1, 300));
    sink_mode = rng.chance(50) ? 0 : 1;
    drain();

    probe_clip(before_regs, cx0, cy0, cx1, cy1);
    expected[0] = own_quads(t, four, before_regs, cx0, cy0, cx1, cy1);
    expected[1] = expected[0];
    probe_clip(after_regs, cx0, cy0, cx1, cy1);
    expected[2] = own_quads(t, four, after_regs, cx0, cy0, cx1, cy1);
    expected[3] = expected[2];
    begin
      longint ids[4] = '{prim, prim + 1, prim + 10, prim + 20};
      for (int n = 0; n < 4; n++) begin
        int seen = prim_quads.exists(ids[n]) ? int'(prim_quads[ids[n]]) : 0;
        probe_check(seen == expected[n], $sformatf("commit_stall round %0d: primitive %0d sent %0d quads, expected %0d",
                                                   round, ids[n], seen, expected[n]));
      end
    end
    $display("TB-STALL round %0d %s: quads %0d before the commit, %0d after", round, four ? "4x" : "1x", expected[0],
             expected[2]);
    prim += 100;

    // Back to the full surface for the next round
    set_viewport(0, 0, 16384, 16384);
    set_scissor(1'b0, 0, 0, 0, 0);
    apb_commit();
  end
  sink_mode = 0;
  $display("TB-CHECKS commit_stall %0d", probe_checks);
endtask

// PACKET FRAMING AROUND TOKENS
// Dense random framing: vertex beats with random tlast, ordinary and bin tokens (tlast random) at
// any position, good triangles in between, under random input gaps and output stalls. The model
// follows the damaged-packet rules, and the scoreboard checks every ID and count.

task automatic test_framing_fuzz();
  int unsigned good = 0;
  int unsigned tokens = 0;
  int          items = scaled(600);
  int          quarter = items / 4 < 1 ? 1 : items / 4;
  sink_mode = 1;
  drv_mode  = 1;
  for (int n = 0; n < items; n++) begin
    int choice = rng.range(0, 99);
    if (n % quarter == 0) set_bin_en((n / quarter) % 2 == 1);
    if (choice < 30) begin
      plain_tri(rng.range(4, 600), rng.range(4, 400));
      good++;
    end else if (choice < 45) begin
      car_tb_draw_t draw = draw_random();
      draw.cull = 2'd0;
      draw.uv_sets = 2'(rng.range(0, 1));
      if (rng.chance(50)) plain_token(draw);
      else send_token(draw, rng.chance(50));
      tokens++;
    end else if (choice < 55) begin
      front.bin_token(rng.range(0, 300), rng.range(0, 300), rng.range(200, 700), rng.range(200, 500), rng.chance(50));
      tokens++;
    end else begin
      int beats = rng.range(1, 4);
      for (int b = 0; b < beats; b++) vbeat(rng.chance(35));
    end
    if (rng.chance(5)) sink_mode = rng.range(0, 2);
    while (front.beats.size() > 40) @(posedge clk_i);
  end
  plain_token(draw_default());
  set_bin_en(1'b0);
  send_token(draw_default());
  plain_tri(30, 30);
  sink_mode = 0;
  drv_mode  = 0;
  drain();
  probe_check(model.cnt_malformed > 0, "framing_fuzz: cover, no damaged packet");
  probe_check(model.bin_tokens > 0, "framing_fuzz: cover, no bin token");
  $display("TB: %0d good triangles, %0d tokens, %0d damaged packets, %0d bin tokens queued", good, tokens,
           model.cnt_malformed, model.bin_tokens);
  $display("TB-CHECKS framing_fuzz %0d", probe_checks);
endtask

// INTERPOLATION FAR FROM THE ORIGIN
// Triangles near the far corner of the largest viewport and band-sized triangles seen through
// small scissors, so the edge values are near their largest, with perspective and two uv sets.

function automatic car_tb_vtx_t far_vertex(int x, int y);
  car_tb_vtx_t vertex = vtx_sub(x, y, 16);
  vertex.u0 = rng.uniform(-64.0, 64.0);
  vertex.v0 = rng.uniform(-64.0, 64.0);
  return vertex;
endfunction

task automatic test_far_interp();
  int band_max = (1 << 23) - 1;
  int band_min = -(1 << 23);
  int unsigned bary_checked = sb.bary_checked;
  int unsigned lod_checked = sb.lod_checked;
  sink_mode = 1;
  for (int n = 0; n < scaled(24); n++) begin
    car_tb_draw_t draw = draw_default();
    draw.msaa4x     = rng.chance(50);
    draw.deriv_quad = rng.chance(50);
    draw.uv_sets    = 2'd2;
    draw.log2_w0    = 4'(rng.range(0, 12));
    draw.log2_h0    = 4'(rng.range(0, 12));
    if (n % 2 == 0) begin
      int x = 256 * rng.range(16383, 32700);
      int y = 256 * rng.range(16383, 32700);
      probe_state(draw, 16383, 16383, 16384, 16384, 1'b0, 0, 0, 0, 0);
      for (int k = 0; k < 4; k++) begin
        front.tri_shuffled(far_vertex(x + rng.range(0, 255), y + rng.range(0, 255)),
                           far_vertex(x + rng.range(4000, 16000), y + rng.range(-2000, 2000)),
                           far_vertex(x + rng.range(-2000, 2000), y + rng.range(4000, 16000)));
      end
    end else begin
      int sx0 = rng.range(0, 32700);
      int sy0 = rng.range(0, 32700);
      probe_state(draw, sx0 > 16383 ? 16383 : sx0, sy0 > 16383 ? 16383 : sy0, 16384, 16384, 1'b1, sx0, sy0,
                  sx0 + rng.range(4, 24), sy0 + rng.range(4, 24));
      for (int k = 0; k < 4; k++) begin
        // A triangle with one edge through the scissor and its far vertices near the band's ends
        int ex = 256 * sx0 + rng.range(0, 4000);
        int ey = 256 * sy0 + rng.range(0, 4000);
        case (k)
          0: front.tri_shuffled(far_vertex(band_min, band_min), far_vertex(band_max, ey), far_vertex(ex, band_max));
          1: front.tri_shuffled(far_vertex(band_max, band_max), far_vertex(band_min, ey), far_vertex(ex, band_min));
          2: front.tri_shuffled(far_vertex(band_min, band_max), far_vertex(ex, ey), far_vertex(band_max, band_min));
          default: front.tri_shuffled(far_vertex(band_min, band_min), far_vertex(band_max, band_min),
                                      far_vertex(ex, ey + 256 * 30));
        endcase
      end
    end
  end
  sink_mode = 0;
  drain();
  probe_check(sb.bary_checked > bary_checked, "far_interp: no barycentric checked");
  probe_check(sb.lod_checked > lod_checked, "far_interp: no LOD checked");
  $display("TB-FAR %0d pixels and %0d LOD values checked", sb.bary_checked - bary_checked, sb.lod_checked - lod_checked);
  $display("TB-CHECKS far_interp %0d", probe_checks);
endtask

// SNAPPING TIES
// Rectangle edges a quarter, a half or three quarters of a subpixel from a sample line. Our own
// round-to-nearest-even decides on which side of the sample each edge lands, and the coverage
// check above then tells a tie rounded up or away from zero from one rounded to even.

function automatic int snap_even(real subpixels);
  real base = $floor(subpixels);
  real frac = subpixels - base;
  int  result = int'(base);
  if (frac > 0.5 || (frac == 0.5 && result % 2 != 0)) result++;
  return result;
endfunction

task automatic test_snap_ties();
  real fracs[6] = '{0.5, -0.5, 0.25, -0.25, 0.75, -0.75};
  car_tb_draw_t draw = draw_default();
  sink_mode = 1;
  for (int mode = 0; mode < 2; mode++) begin
    bit four = mode[0];
    draw.msaa4x = four;
    for (int far = 0; far < 2; far++) begin
      if (far) probe_state(draw, 16383, 16383, 16384, 16384, 1'b0, 0, 0, 0, 0);
      else probe_state(draw, 0, 0, 16384, 16384, 1'b0, 0, 0, 0, 0);
      mesh_check.start(0, 0, 1, 1, four, committed_q);
      for (int n = 0; n < scaled(16); n++) begin
        int  bx = far ? rng.range(16384, 32700) : rng.range(0, 16300);
        int  by = far ? rng.range(16384, 32700) : rng.range(0, 16300);
        int  lines[4];
        real edges[4];
        int  snapped[4];
        lines[0] = sample_line(bx, mesh_check.sx[rng.range(0, four ? 3 : 0)], 1'b0);
        lines[1] = sample_line(by, mesh_check.sy[rng.range(0, four ? 3 : 0)], 1'b0);
        lines[2] = sample_line(bx + rng.range(1, 6), mesh_check.sx[rng.range(0, four ? 3 : 0)], 1'b0);
        lines[3] = sample_line(by + rng.range(1, 6), mesh_check.sy[rng.range(0, four ? 3 : 0)], 1'b0);
        foreach (edges[e]) begin
          // Beyond 16384 pixels FP32 holds half subpixels only
          real frac = fracs[rng.range(0, far ? 1 : 5)];
          edges[e] = real'(lines[e]) + frac;
          snapped[e] = snap_even(edges[e]);
        end
        rect_case($sformatf("%s %s tie %0d", four ? "4x" : "1x", far ? "far" : "near", n), snapped[0], snapped[1],
                  snapped[2], snapped[3], four, committed_q, 1'b0, 0, 0, 0, 0, 1'b1, edges[0] / 256.0,
                  edges[1] / 256.0, edges[2] / 256.0, edges[3] / 256.0);
      end
    end
  end
  sink_mode = 0;
  $display("TB-CHECKS snap_ties %0d", probe_checks);
endtask

// RESET INSIDE AN INPUT PACKET
// One or two vertex beats are accepted, then reset. The beats after it start afresh: the rest of
// the old packet is a damaged packet of its own, and a whole triangle is good with ID 0.

task automatic test_reset_packet();
  for (int round = 0; round < 4; round++) begin
    int          open = 1 + round % 2;
    bit          finish_old = round < 2;
    logic [31:0] malformed;
    car_tb_draw_t draw = draw_default();
    draw.prim_base = 32'd700;
    sink_mode = round % 2 == 0 ? 0 : 3;
    send_token(draw);
    plain_tri(30, 30);
    repeat (open) vbeat(1'b0);
    while (!front_idle() || model.open_beats() != open) @(posedge clk_i);
    wait_cycles(rng.range(0, 20));
    do_reset(rng.range(2, 6));
    sink_mode = 1;

    if (finish_old) begin
      // Rest of the old packet: damaged, one ID
      for (int b = open; b < 3; b++) vbeat(b == 2);
      plain_tri(60, 30);
      drain();
      probe_check(last_prim == 1, $sformatf("reset_packet round %0d: next good triangle has ID %0d, expected 1", round,
                                            last_prim));
      apb_read(CarRegCntMalform, malformed);
      probe_check(malformed == 1, $sformatf("reset_packet round %0d: CNT_MALFORMED %0d, expected 1", round, malformed));
    end else begin
      plain_tri(60, 30);
      drain();
      probe_check(last_prim == 0, $sformatf("reset_packet round %0d: first triangle has ID %0d, expected 0", round,
                                            last_prim));
      apb_read(CarRegCntMalform, malformed);
      probe_check(malformed == 0, $sformatf("reset_packet round %0d: CNT_MALFORMED %0d, expected 0", round, malformed));
    end
    check_registers();
  end
  $display("TB-CHECKS reset_packet %0d", probe_checks);
endtask

// ONE-CYCLE RESETS
// Reset held low over exactly one rising edge, from idle, inside a packet and with the output
// held, each followed by traffic and the common register checks.

task automatic test_reset_short();
  reset_cycle_check = 1'b1;
  for (int round = 0; round < 6; round++) begin
    car_tb_draw_t draw = draw_random();
    draw.cull = 2'd0;
    sink_mode = round % 3 == 2 ? 3 : 1;
    if (round % 3 != 0) begin
      send_token(draw);
      random_triangles(20, 200);
      if (round % 3 == 1) vbeat(1'b0);
      while (!front_idle()) @(posedge clk_i);
      wait_cycles(rng.range(0, 30));
    end
    do_reset(1);
    sink_mode = 1;
    send_token(draw);
    random_triangles(scaled(20), 200);
    drain();
    check_registers();
  end
  probe_check(reset_cycle_checked == 6, $sformatf("reset_short: first cycles checked after %0d of 6 resets",
                                                  reset_cycle_checked));
  $display("TB-CHECKS reset_short %0d", probe_checks);
endtask

// STATUS.BUSY AFTER THE LAST OUTPUT BEAT
// The bit may lag by up to 8 cycles, so a read completing 9 or more cycles after the last
// output beat of an idle block must return 0, and one completing while a beat is held must
// return 1.

task automatic test_status_lag();
  int unsigned late_reads = 0;
  for (int trial = 0; trial < scaled(40); trial++) begin
    logic [31:0] status;
    longint      leave;
    int          delay = rng.range(6, 14);
    sink_mode = 0;
    drv_mode  = 0;
    case (trial % 3)
      0: begin
        car_tb_draw_t draw = draw_random();
        draw.cull = 2'd0;
        send_token(draw);
      end
      1: plain_tri(rng.range(4, 600), rng.range(4, 400));
      default: begin
        car_tb_draw_t draw = draw_default();
        draw.uv_sets = 2'd2;
        send_token(draw);
        front.triangle(vtx_px(20.0, 20.0), vtx_px(21.5, 20.0), vtx_px(20.0, 21.5));
      end
    endcase
    while (!front_idle() || sb.outstanding() > 0) @(posedge clk_i);
    leave = last_out_cycle;
    while (cycle < leave + delay) @(posedge clk_i);
    apb_read(CarRegStatus, status);

    // Only where the item left as output after its last input beat, since a discard is not seen
    if (leave > last_in_cycle && cycle - leave >= 9) begin
      late_reads++;
      probe_check(status[0] === 1'b0, $sformatf("status_lag trial %0d: STATUS.busy 1 in a read %0d cycles after the last output beat",
                                                trial, cycle - leave));
    end

    // A token held at the output keeps the bit set
    sink_mode = 3;
    begin
      car_tb_draw_t draw = draw_random();
      draw.cull = 2'd0;
      send_token(draw);
    end
    while (!front_idle()) @(posedge clk_i);
    wait_cycles(rng.range(9, 20));
    apb_read(CarRegStatus, status);
    probe_check(status[0] === 1'b1, $sformatf("status_lag trial %0d: STATUS.busy 0 with a token held at the output", trial));
    sink_mode = 0;
    drain();
  end
  probe_check(late_reads > 0, "status_lag: cover, no read 9 cycles or more after the last beat");
  $display("TB: %0d reads 9 or more cycles after the last output beat", late_reads);
  $display("TB-CHECKS status_lag %0d", probe_checks);
endtask
