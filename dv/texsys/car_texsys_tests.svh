// SYSTEM TESTS
// Each test loads its textures, queues its draws and returns; the testbench drains both units and
// checks the counters at the end.

// Texture sizes for the draws: small, square, wide and tall ones; the first two are large, so that
// their draws are minified
task automatic pick_sizes(int count, int max_log2, ref int log2_w[$], ref int log2_h[$]);
  log2_w.delete();
  log2_h.delete();
  for (int i = 0; i < 2; i++) begin
    log2_w.push_back(max_log2 - i);
    log2_h.push_back(max_log2 - rng.range(0, 2));
  end
  while (log2_w.size() < count) begin
    int w = rng.range(0, max_log2);
    int h = rng.chance(40) ? w : rng.range(0, max_log2);
    bit seen = 1'b0;
    foreach (log2_w[i]) if (log2_w[i] == w && log2_h[i] == h) seen = 1'b1;
    if (!seen) begin
      log2_w.push_back(w);
      log2_h.push_back(h);
    end
  end
endtask

// Draws 0 and 1 take slots 0 and 1, later ones a random slot
function automatic car_tb_draw_t textured_draw(int n);
  car_tb_draw_t draw = draw_default();
  int           s = n < 2 ? n : rng.range(0, slots_used - 1);
  draw.msaa4x     = rng.chance(30);
  draw.deriv_quad = rng.chance(50);
  draw.uv_sets    = 2'd1;
  draw.cull       = 2'd0;
  draw.log2_w0    = 4'(slot_log2[s][0]);
  draw.log2_h0    = 4'(slot_log2[s][1]);
  return draw;
endfunction

// texsys_implicit and texsys_explicit_lod: meshes, fans and random triangles, each draw on a
// texture of its token's size, analytic and quad-difference derivatives
task automatic test_texsys(int mode);
  int log2_w[$];
  int log2_h[$];
  req_mode = mode;
  bias_max = mode == ModeLod ? 256 : 0;
  pick_sizes(8, 11, log2_w, log2_h);
  tex_sizes(log2_w, log2_h, -1, 0);
  for (int n = 0; n < scaled(12); n++) begin
    front.token(textured_draw(n));
    case (rng.range(0, 3))
      0: begin
        int x0 = rng.range(0, 700);
        int y0 = rng.range(0, 350);
        mesh(front, x0 * 256, y0 * 256, (x0 + rng.range(40, 200)) * 256, (y0 + rng.range(30, 120)) * 256,
             rng.range(2, 6), rng.range(2, 4), 200, rng.range(0, 8));
      end
      1: fan(front, 100 * 256, 50 * 256, 180 * 256, 110 * 256, 140 * 256 + 17, 80 * 256 + 90, 3);
      default: begin
        for (int t = 0; t < 12; t++) begin
          random_tri(front, rng.range(0, 900), rng.range(0, 450), 60, rng.uniform(4.0, 900.0), rng.range(0, 16));
        end
      end
    endcase
    if (n % 4 == 3) begin
      sink_mode    = rng.range(0, 2);
      tex_drv_mode = rng.range(0, 1);
    end
    while (front.beats.size() > 200) @(posedge clk_i);
  end
endtask

// texsys_floor: floors at grazing angles up to a w ratio of 2^16, trilinear at anisotropy 16,
// implicit and explicit-LOD requests mixed
task automatic test_texsys_floor();
  int log2_w[$] = '{8, 10, 6, 11};
  int log2_h[$] = '{8, 10, 11, 6};
  req_mode = -1;
  bias_max = 0;
  tex_sizes(log2_w, log2_h, MipLinear, 16);
  for (int n = 0; n < scaled(8); n++) begin
    car_tb_draw_t draw = textured_draw(n);
    draw.msaa4x = 1'b0;
    front.token(draw);
    floor_plane(front, rng.range(60, 900), rng.range(20, 200), rng.uniform(16.0, 48.0),
                rng.chance(50) ? 65536.0 : 4096.0, rng.chance(50));
    while (front.beats.size() > 200) @(posedge clk_i);
  end
endtask
