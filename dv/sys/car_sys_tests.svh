// SHARED HELPERS

function automatic car_tb_vtx_t vtx_px(real x, real y);
  return vtx_sub($rtoi(x * 256.0), $rtoi(y * 256.0));
endfunction

function automatic car_bin_cfg default_cfg();
  return cfg_make(13, 7, 320, 200, 1, 0, 4096, 256, 4096, 40'h00_0010_0000);
endfunction

// Random triangle around the grid, some across its edges
task automatic grid_tri(real area_min, real area_max, int w_log2_max = 8);
  int size = 40;
  random_tri(gen, rng.range(cfg_now.x0 - size / 2, cfg_now.x0 + cfg_now.w - size / 2),
             rng.range(cfg_now.y0 - size / 2, cfg_now.y0 + cfg_now.h - size / 2), size,
             rng.uniform(area_min, area_max), w_log2_max);
endtask

// Region in subpixels at pixel (px, py) of the grid, w by h pixels, with a random offset
function automatic int grid_sub_x(int px);
  return (cfg_now.x0 + px) * 256 + rng.range(0, 255);
endfunction

function automatic int grid_sub_y(int py);
  return (cfg_now.y0 + py) * 256 + rng.range(0, 255);
endfunction

task automatic traffic(int gap_pct, int ready_pct);
  bin_gap_pct  = gap_pct;
  imm_gap_pct  = gap_pct;
  tl_ready_pct = ready_pct;
  im_ready_pct = ready_pct;
endtask

// SMOKE

task automatic test_sys_smoke();
  car_tb_draw_t draw = draw_default();
  setup(default_cfg(), raster_default());
  draw.uv_sets = 2'd1;
  sys_token(draw);
  for (int n = 0; n < scaled(20); n++) grid_tri(20.0, 400.0);
  end_frame();
endtask

// MESHES AND FANS
// The grid origin is odd and the bins are 16 pixels, so quads on bin edges are split.

task automatic test_sys_mesh();
  car_tb_draw_t draw = draw_default();
  setup(cfg_make(37, 21, 300, 200, 0, 0, 4096, 256, 4096, 40'h00_0020_0000), raster_default());
  traffic(20, 70);
  draw.uv_sets = 2'(rng.range(0, 2));
  sys_token(draw);
  mesh(gen, grid_sub_x(10), grid_sub_y(8), grid_sub_x(110), grid_sub_y(70), 12, 8, 300);
  fan(gen, grid_sub_x(150), grid_sub_y(20), grid_sub_x(190), grid_sub_y(61), grid_sub_x(170), grid_sub_y(40), 4);
  mesh(gen, grid_sub_x(-20), grid_sub_y(150), grid_sub_x(40), grid_sub_y(220), 6, 7, 300);
  draw.msaa4x  = 1'b1;
  draw.uv_sets = 2'(rng.range(0, 2));
  sys_token(draw, rng.range(0, 5));
  mesh(gen, grid_sub_x(120), grid_sub_y(90), grid_sub_x(200), grid_sub_y(150), 10, 8, 300, 16);
  fan(gen, grid_sub_x(220), grid_sub_y(100), grid_sub_x(262), grid_sub_y(131), grid_sub_x(241), grid_sub_y(117), 5);
  mesh(gen, grid_sub_x(270), grid_sub_y(-10), grid_sub_x(330), grid_sub_y(40), 5, 5, 200);
  end_frame();
  draw.msaa4x = 1'b0;
  sys_token(draw);
  mesh(gen, grid_sub_x(30), grid_sub_y(30), grid_sub_x(200), grid_sub_y(160), 20, 14, 250);
  end_frame();
endtask

// SLIVERS

task automatic test_sys_slivers();
  car_tb_draw_t draw = draw_default();
  setup(cfg_make(5, 9, 400, 300, 2, 1, 4096, 256, 4096, 40'h00_0030_0000), raster_default());
  traffic(10, 80);
  sys_token(draw);
  mesh(gen, grid_sub_x(20), (cfg_now.y0 + 40) * 256 + 127, grid_sub_x(380), (cfg_now.y0 + 40) * 256 + 130, 6, 1, 0);
  mesh(gen, (cfg_now.x0 + 63) * 256 + 127, grid_sub_y(10), (cfg_now.x0 + 63) * 256 + 129, grid_sub_y(290), 1, 7, 0);
  for (int n = 0; n < scaled(60); n++) begin
    real angle = rng.uniform(0.0, 6.283185);
    real length = rng.uniform(30.0, 300.0);
    real width = rng.uniform(0.004, 1.0);
    real x0 = real'(cfg_now.x0) + rng.uniform(50.0, 350.0);
    real y0 = real'(cfg_now.y0) + rng.uniform(50.0, 250.0);
    real x1 = x0 + length * $cos(angle);
    real y1 = y0 + length * $sin(angle);
    gen.tri_shuffled(vtx_sub($rtoi(x0 * 256.0), $rtoi(y0 * 256.0)), vtx_sub($rtoi(x1 * 256.0), $rtoi(y1 * 256.0)),
                     vtx_sub($rtoi((x1 - width * $sin(angle)) * 256.0), $rtoi((y1 + width * $cos(angle)) * 256.0)));
  end
  draw.msaa4x = 1'b1;
  sys_token(draw, 1);
  for (int n = 0; n < scaled(20); n++) begin
    int x = grid_sub_x(rng.range(0, 390));
    int y = grid_sub_y(rng.range(0, 250));
    int height = rng.range(256, 40 * 256);
    gen.tri_shuffled(vtx_sub(x, y), vtx_sub(x + 1, y + height), vtx_sub(x, y + height));
    gen.tri_shuffled(vtx_sub(x, y), vtx_sub(x + height, y + 1), vtx_sub(x + height, y));
  end
  end_frame();
endtask

// LARGE TRIANGLES
// Triangles of thousands of pixels over many bins, some with vertices far outside the grid

task automatic test_sys_large();
  car_tb_draw_t draw = draw_default();
  setup(cfg_make(0, 0, 512, 384, 2, 2, 4096, 256, 4096, 40'h00_0040_0000), raster_default());
  traffic(0, 90);
  draw.uv_sets = 2'd1;
  sys_token(draw);
  for (int n = 0; n < scaled(8); n++) begin
    random_tri(gen, rng.range(-100, 400), rng.range(-100, 300), 250, rng.uniform(2000.0, 20000.0), 4);
  end
  draw.msaa4x = 1'b1;
  sys_token(draw, 2);
  gen.triangle(vtx_px(-3000.0, -2000.0), vtx_px(4000.0, 100.0), vtx_px(100.0, 3000.0));
  for (int n = 0; n < scaled(4); n++) begin
    random_tri(gen, rng.range(0, 300), rng.range(0, 200), 200, rng.uniform(1000.0, 8000.0), 4);
  end
  end_frame();
endtask

// DRAWS WITH DIFFERENT MODES

task automatic test_sys_modes();
  setup(default_cfg(), raster_default());
  traffic(15, 60);
  for (int d = 0; d < scaled(24); d++) begin
    car_tb_draw_t draw = draw_random();
    int           count = rng.range(3, 8);
    sys_token(draw, rng.range(0, 3));
    for (int n = 0; n < count; n++) grid_tri(4.0, 600.0, 12);
  end
  end_frame();
endtask

// PRIMITIVE ID GAPS
// Zero-area, back-facing, outside the grid, invalid and out-of-band triangles consume IDs
// among kept ones, and tokens start their draws a few IDs on.

task automatic test_sys_id_gaps();
  car_tb_draw_t draw = draw_default();
  setup(default_cfg(), raster_default());
  traffic(10, 80);
  for (int d = 0; d < scaled(12); d++) begin
    draw.cull      = 2'(rng.range(0, 2));
    draw.front_ccw = rng.chance(50);
    draw.msaa4x    = rng.chance(50);
    sys_token(draw, rng.range(0, 9));
    for (int n = 0; n < 10; n++) begin
      int x = grid_sub_x(rng.range(10, 300));
      int y = grid_sub_y(rng.range(10, 180));
      case (rng.range(0, 6))
        0: gen.triangle(vtx_sub(x, y), vtx_sub(x + 700, y + 300), vtx_sub(x + 1400, y + 600));
        1: gen.tri_shuffled(vtx_sub(x, y), vtx_sub(x + 3000, y + 200), vtx_sub(x + 500, y + 2600));
        2: gen.triangle(vtx_px(real'(cfg_now.x0 + cfg_now.w) + 5.0, 20.0), vtx_px(real'(cfg_now.x0 + cfg_now.w) + 30.0, 22.0),
                        vtx_px(real'(cfg_now.x0 + cfg_now.w) + 8.0, 40.0));
        3: begin
          logic [255:0] data = vertex_data(vtx_sub(x, y));
          data[95:64] = CarFpQnan;
          gen.tri_data(data, vertex_data(vtx_sub(x + 2000, y)), vertex_data(vtx_sub(x, y + 2000)));
        end
        4: begin
          logic [255:0] data = vertex_data(vtx_sub(x, y));
          data[31:0] = 32'h4700_0000;
          gen.tri_data(data, vertex_data(vtx_sub(x + 2000, y)), vertex_data(vtx_sub(x, y + 2000)));
        end
        default: grid_tri(10.0, 300.0);
      endcase
    end
  end
  end_frame();
endtask

// FRAMES BACK TO BACK

task automatic test_sys_frames();
  setup(cfg_make(40, 16, 256, 256, 1, 1, 4096, 256, 4096, 40'h00_0050_0000), raster_default());
  traffic(5, 50);
  for (int f = 0; f < 5; f++) begin
    car_tb_draw_t draw = draw_random();
    draw.cull = 2'd0;
    sys_token(draw);
    for (int n = 0; n < scaled(15); n++) grid_tri(10.0, 500.0);
    mesh(gen, grid_sub_x(rng.range(0, 100)), grid_sub_y(rng.range(0, 100)), grid_sub_x(rng.range(140, 250)),
         grid_sub_y(rng.range(140, 250)), rng.range(2, 6), rng.range(2, 6), 200);
    if (f == 2) begin
      draw = draw_random();
      sys_token(draw, 1);
      grid_tri(10.0, 500.0);
    end
    end_frame();
  end
endtask

// OVERFLOWING FRAMES
// 24 records, three tokens and eight continuation chunks a pass, so records, tokens and
// chunks all run out within a frame

task automatic overflow_frame(int draws);
  for (int d = 0; d < draws; d++) begin
    car_tb_draw_t draw = draw_random();
    draw.cull = 2'(rng.range(0, 2));
    sys_token(draw, rng.range(0, 2));
    for (int n = 0; n < 10; n++) begin
      if (rng.chance(20)) grid_tri(2000.0, 12000.0, 4);
      else grid_tri(4.0, 400.0);
    end
  end
endtask

task automatic check_overflow(int unsigned minimum);
  logic [31:0] value;
  apb_read(PortBin, CarBinRegCntOverflow, value);
  $display("SYS: %0d passes ended by an overflow", value);
  if (value < minimum) tb_fail($sformatf("cover: %0d overflow passes, at least %0d needed", value, minimum));
endtask

task automatic test_sys_overflow();
  setup(cfg_make(13, 7, 320, 200, 1, 1, 24, 3, 8, 40'h00_0060_0000), raster_default());
  traffic(10, 60);
  overflow_frame(scaled(8));
  end_frame();
  overflow_frame(scaled(6));
  end_frame();
  drain_all();
  check_overflow(2);
endtask

// RASTERIZER REGISTERS CHANGED WHEN THE BINNER FALLS IDLE
// The scissor and the sample pattern change between frames, committed to the tiled rasterizer
// right after a STATUS read shows the binner idle.

task automatic test_sys_reg_change();
  car_tb_draw_t    draw = draw_default();
  car_sys_raster_t r = raster_default();
  car_bin_cfg      cfg = default_cfg();
  setup(cfg, r);

  // A slow sink keeps beats of the last bins waiting in front of the tiled rasterizer, where a
  // busy bit that falls too early would let the commit overtake them
  traffic(5, 35);
  for (int f = 0; f < 4; f++) begin
    draw = draw_random();
    draw.cull   = 2'd0;
    draw.msaa4x = f > 0;
    sys_token(draw);
    for (int n = 0; n < scaled(25); n++) grid_tri(10.0, 600.0);
    mesh(gen, grid_sub_x(20), grid_sub_y(20), grid_sub_x(300), grid_sub_y(180), 8, 6, 300);
    if (f == 3) begin
      end_frame();
      break;
    end
    end_frame(1'b1);
    r.sc_en = f % 2 == 0;
    r.sc_x0 = cfg.x0 + rng.range(0, 60);
    r.sc_y0 = cfg.y0 + rng.range(0, 40);
    r.sc_x1 = cfg.x0 + rng.range(200, 330);
    r.sc_y1 = cfg.y0 + rng.range(120, 210);
    for (int s = 0; s < 4; s++) begin
      r.sx[s] = rng.range(0, 255);
      r.sy[s] = rng.range(0, 255);
    end
    raster_change(cfg, r);
    if (tiled_commit_cycle - busy_fall_cycle > 4) begin
      tb_fail($sformatf("rasterizer commit %0d cycles after the binner fell idle", tiled_commit_cycle - busy_fall_cycle));
    end
  end
endtask

// BINNER CONFIGURATION COMMITTED DURING A FRAME
// Frame A overflows under C1. C2 (another grid, bin size and regions over C1's) is committed
// while A is still binning, and C3 while A's last pass replays. A must keep C1 and frame B must
// take C3, whose grid the rasterizers' viewports follow from B on.

task automatic test_sys_config_commit();
  car_bin_cfg      c1 = cfg_make(13, 7, 320, 200, 1, 0, 24, 3, 8, 40'h00_0070_0000);
  car_bin_cfg      c2 = cfg_make(29, 3, 256, 160, 0, 2, 32, 4, 16, 40'h00_0070_2000);
  car_bin_cfg      c3 = cfg_make(5, 11, 288, 176, 2, 1, 40, 4, 12, 40'h00_0070_1000);
  car_sys_raster_t r = raster_default();
  int              frame_a;
  int              frame_b;
  bit              mid_frame;
  bit              in_replay;
  logic [31:0]     status;
  logic [31:0]     count;
  setup(c1, r);
  traffic(30, 50);
  frame_a = frame_now;
  overflow_frame(scaled(16));
  end_frame(1'b1);

  // C2 once a pass of frame A has ended and before its frame-end beat
  bin_stage(c2);
  do apb_read(PortBin, CarBinRegCntPasses, count); while (count == 0 && !bin_at_hold());
  apb_write(PortBin, CarBinRegCommit, 32'h1);
  mid_frame = !frame_end_cycle.exists(frame_a) || frame_end_cycle[frame_a] > bin_commit_cycle;
  if (!mid_frame || count == 0) tb_fail("cover: C2 was not committed while frame A was binning after an overflow");

  // C3 while a bank replays after frame A has ended
  bin_stage(c3);
  while (!bin_at_hold()) @(posedge clk_i);
  do begin
    apb_read(PortBin, CarBinRegStatus, status);
    in_replay = status[6:4] == CarBankReplaying || status[10:8] == CarBankReplaying;
  end while (!in_replay && status[0]);
  apb_write(PortBin, CarBinRegCommit, 32'h1);
  apb_read(PortBin, CarBinRegStatus, status);
  if (!in_replay || !status[0]) tb_fail($sformatf("cover: C3 was not committed during a replay (STATUS 0x%0h)", status));
  traffic(10, 50);

  raster_change(c3, r);
  frame_b = frame_now;
  overflow_frame(scaled(4));
  end_frame();
  drain_all();
  check_overflow(1);
  if (frame_cfg[frame_a].x0 != c1.x0 || frame_cfg[frame_a].bw_code != c1.bw_code) tb_fail("frame A did not start under C1");
  if (frame_cfg[frame_b].x0 != c3.x0 || frame_cfg[frame_b].bw_code != c3.bw_code) tb_fail("frame B did not start under C3");
endtask
