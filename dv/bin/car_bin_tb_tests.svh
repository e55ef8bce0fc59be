// SHARED HELPERS

car_bin_cfg cfg_now;   // configuration of the frames being sent

// Commit a configuration with random interrupt enables and wait for the check
task automatic configure(car_bin_cfg cfg, bit consistent = 1'b1);
  cfg_now = cfg;
  if (cfg.consistent() != consistent) begin
    bin_fail($sformatf("the test's own configuration is %0s", consistent ? "inconsistent" : "consistent"));
    for (int k = 0; k < 2; k++) $display("  bank %0d: records 0x%010h, tokens 0x%010h, pool 0x%010h", k, cfg.rec_base[k],
                                         cfg.tok_base[k], cfg.pool_base[k]);
  end
  $display("TB: grid %0d,%0d %0dx%0d bins %0dx%0d (%0d), records %0d, tokens %0d, chunks %0d",
           cfg.x0, cfg.y0, cfg.w, cfg.h, cfg.bw(), cfg.bh(), cfg.bin_count(), cfg.rec_cap[0], cfg.tok_cap[0],
           cfg.pool_cap[0]);
  write_cfg(cfg);
  apb_write(RegIrqEn, {25'd0, 7'(rng.range(0, 127))});
  wait_cycles(10);
endtask

function automatic car_tb_draw_t draw_plain(int unsigned base);
  car_tb_draw_t draw = draw_default();
  draw.prim_base = base;
  return draw;
endfunction

// Grid rectangle in subpixels
function automatic int gx0();
  return 256 * cfg_now.x0;
endfunction

function automatic int gy0();
  return 256 * cfg_now.y0;
endfunction

function automatic int gx1();
  return 256 * (cfg_now.x0 + cfg_now.w);
endfunction

function automatic int gy1();
  return 256 * (cfg_now.y0 + cfg_now.h);
endfunction

// Random triangle of about size pixels across, its first vertex anywhere in [x0, x1) by [y0, y1)
task automatic random_tri_in(int x0, int y0, int x1, int y1, int size);
  int ax = rng.range(x0, x1 - 1);
  int ay = rng.range(y0, y1 - 1);
  int span = 256 * size;
  front.tri_sub(ax, ay, ax + rng.range(-span, span), ay + rng.range(-span, span),
                ax + rng.range(-span, span), ay + rng.range(-span, span));
endtask

task automatic random_tris(int count, int size);
  for (int k = 0; k < count; k++) random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, size));
endtask

// Random bin sizes and a grid of at most max_bins bins at a random origin
function automatic car_bin_cfg random_grid(int max_bins, longint rec_cap = 4096, longint tok_cap = 512);
  int bw_code = rng.range(0, 4);
  int bh_code = rng.range(0, 4);
  int nx = rng.range(1, 64);
  int ny = rng.range(1, 64);
  while (nx * ny > max_bins) begin
    if (nx > ny) nx--;
    else ny--;
  end
  return grid(rng.range(0, 2000), rng.range(0, 2000), (nx - 1) * (16 << bw_code) + rng.range(1, 16 << bw_code),
              (ny - 1) * (16 << bh_code) + rng.range(1, 16 << bh_code), bw_code, bh_code, rec_cap, tok_cap, -1,
              rng.chance(30));
endfunction

task automatic mem_mode_from_args();
  int mode;
  if ($value$plusargs("MEM=%d", mode)) mem.set_mode(mode, 64'(mode) * 64'd1001 + rng.next());
endtask

// REGISTERS DURING TRAFFIC
// STATUS holds bank codes 0 to 5 and no other bits; every counter only grows, and one that input
// packets cause never passes the model, which counts at the input.
task automatic poll_registers();
  logic [31:0] last[int];
  logic [31:0] value;
  logic [31:0] limit;
  int          offset;
  while (poll_enable) begin
    wait_cycles(rng.range(20, 300));
    apb_read(RegStatus, value);
    if ((value & ~32'h0000_0773) != 0 || value[6:4] > 5 || value[10:8] > 5) begin
      bin_fail($sformatf("STATUS 0x%08h has a bit or bank code outside the register", value));
    end
    offset = 4 * rng.range(0, 13);
    apb_read(RegCntTriIn + 12'(offset), value);
    if (last.exists(offset) && value < last[offset]) begin
      bin_fail($sformatf("counter 0x%03h went back from %0d to %0d", RegCntTriIn + offset, last[offset], value));
    end
    last[offset] = value;
    case (offset)
      'h00: limit = model.cnt_tri_in;
      'h08: limit = model.cnt_culled;
      'h0c: limit = model.cnt_rejected;
      'h10: limit = model.cnt_malformed;
      'h1c: limit = model.cnt_passes;
      'h20: limit = model.cnt_overflow;
      'h24: limit = model.cnt_frames;
      'h34: limit = model.cnt_tokens;
      default: limit = '1;
    endcase
    if (value > limit) bin_fail($sformatf("counter 0x%03h reads %0d, above the %0d the input has caused",
                                          RegCntTriIn + offset, value, limit));
  end
endtask

task automatic start_polling();
  poll_enable = 1'b1;
  fork
    poll_registers();
  join_none
endtask

// PLANTED CORRUPTION
// Chosen bins of a pass get one corrupt or changed entry each, between its writes and its reads.
int unsigned plants_done;

function automatic void plant_entry(car_bin_pass pass, int chunk, int slot, logic [63:0] entry);
  longint addr = pass.entry_addr(chunk, slot);
  for (int b = 0; b < 8; b++) mem.store.plant(pass.index, addr + b, entry[8*b +: 8]);
  plants_done++;
endfunction

function automatic void plant(car_bin_pass pass);
  int listed_bins[$];
  int count = rng.range(1, 3);
  foreach (pass.lists[b]) listed_bins.push_back(b);
  for (int k = 0; k < count && listed_bins.size() > 0; k++) begin
    int          pick = rng.range(0, listed_bins.size() - 1);
    int          bin = listed_bins[pick];
    car_bin_list list = pass.lists[bin];
    int          last_chunk = list.chain.size() - 1;
    int          ci = rng.range(0, last_chunk);
    int          chunk = list.chain[ci];
    int          slot = rng.range(0, ci == last_chunk ? list.fill - 1 : 62);
    int          top = pass.chunk_top();
    logic [63:0] old = mem.store.read_entry(pass.entry_addr(chunk, slot));
    listed_bins.delete(pick);
    case (rng.range(0, 7))
      0: plant_entry(pass, chunk, slot, {4'(rng.chance(50) ? 0 : rng.range(5, 15)), 60'(rng.next())});
      1: plant_entry(pass, chunk, slot, {CarBinKindTri, 4'd0, 24'(pass.records + rng.range(0, 3)), 32'(rng.u32())});
      2: plant_entry(pass, chunk, slot, {CarBinKindState, 36'd0, 24'(pass.tokens_used() + rng.range(0, 3))});
      3: plant_entry(pass, list.chain[last_chunk], list.fill - 1, {CarBinKindState, 36'd0, 24'(rng.range(0, pass.tokens_used() - 1))});
      4: begin
        int target;
        if (last_chunk == 0) begin
          plant_entry(pass, chunk, slot, {CarBinKindLink, 40'd0, 20'(pass.cfg.bin_count() + rng.range(0, 3))});
        end else begin
          case (rng.range(0, 3))
            0: target = pass.cfg.bin_count() - 1;
            1: target = top;
            2: target = list.chain[0];
            default: target = list.chain[last_chunk] + 1;
          endcase
          plant_entry(pass, list.chain[0], CarBinLinkSlot, {CarBinKindLink, 40'd0, 20'(target)});
        end
      end
      5: begin
        // A valid triangle entry with another record and ID, at the head sent with the zero token
        if (old[63:60] == CarBinKindTri || (ci == 0 && slot == 0)) begin
          plant_entry(pass, chunk, slot, {CarBinKindTri, 4'd0, 24'(rng.range(0, pass.records - 1)), 32'(rng.u32())});
        end
      end
      7: begin
        // A triangle entry in place of a link
        if (last_chunk > 0) plant_entry(pass, list.chain[0], CarBinLinkSlot, {CarBinKindTri, 4'd0, 24'd0, 32'(rng.u32())});
      end
      default: begin
        if (old[63:60] == CarBinKindState) begin
          plant_entry(pass, chunk, slot, {CarBinKindState, 36'd0, 24'(rng.range(0, pass.tokens_used() - 1))});
        end
      end
    endcase
  end
endfunction

// READ FAULTS
// One beat of a record, a token or a chunk of the pass answers with an error.
int unsigned faults_added;

function automatic void read_fault(car_bin_pass pass);
  int   count = rng.range(1, 3);
  logic [1:0] resp;
  longint addr;
  int   listed_bins[$];
  foreach (pass.lists[b]) listed_bins.push_back(b);
  for (int k = 0; k < count; k++) begin
    resp = rng.chance(50) ? 2'b10 : 2'b11;
    case (rng.range(0, 2))
      0: addr = pass.rec_addr(rng.range(0, pass.records > 0 ? pass.records - 1 : 0)) + 32 * rng.range(0, 2);
      1: addr = pass.tok_addr(rng.range(0, pass.tokens_used() - 1));
      default: begin
        if (listed_bins.size() == 0) continue;
        begin
          car_bin_list list = pass.lists[listed_bins[rng.range(0, listed_bins.size() - 1)]];
          addr = pass.entry_addr(list.chain[rng.range(0, list.chain.size() - 1)], 4 * rng.range(0, 15));
        end
      end
    endcase
    mem.store.add_fault(addr, addr + 32, 1'b0, resp);
    faults_added++;
  end
endfunction

// SMOKE
task automatic test_smoke();
  logic [31:0] status;
  drv_mode  = 0;
  sink_mode = 0;
  check_reg(RegStatus, 32'h2, "STATUS after reset");

  // The first beat waits for the commit and is taken at most 8 cycles after it
  front.token(draw_plain(10));
  configure(grid(0, 0, 128, 96, 1, 1));
  if (first_accept_cycle <= last_commit_cycle || first_accept_cycle > last_commit_cycle + 8) begin
    bin_fail($sformatf("first input beat taken in cycle %0d, the commit completed in cycle %0d", first_accept_cycle,
                       last_commit_cycle));
  end
  apb_read(RegStatus, status);
  if (status[1] !== 1'b0) bin_fail($sformatf("STATUS 0x%08h: input still held by the configuration", status));
  front.tri_px(2.0, 2.0, 20.0, 3.0, 4.0, 25.0);
  front.tri_px(40.5, 10.25, 90.0, 12.0, 60.0, 70.75);
  front.token(draw_plain(50));
  front.tri_px(100.0, 80.0, 127.0, 95.0, 101.0, 94.0);
  front.frame_end();
endtask

// SHAPES
task automatic test_mesh();
  configure(random_grid(600));
  front.token(draw_plain(rng.u32()));
  mesh(shapes, gx0() - 2000, gy0() - 2000, gx1() + 2000, gy1() + 2000, rng.range(4, 14), rng.range(4, 14), 400);
  front.take(shapes);
  front.frame_end();
endtask

task automatic test_fan();
  int cx;
  int cy;
  configure(random_grid(400));
  cx = (gx0() + gx1()) / 2 + rng.range(-500, 500);
  cy = (gy0() + gy1()) / 2 + rng.range(-500, 500);
  front.token(draw_plain(rng.u32()));
  fan(shapes, gx0() + 128, gy0() + 128, gx1() - 128, gy1() - 128, cx, cy, rng.range(3, 12));
  front.take(shapes);
  front.frame_end();
endtask

// Long thin triangles in every direction, some one subpixel wide
task automatic test_slivers();
  configure(random_grid(800));
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(120); k++) begin
    int ax = rng.range(gx0() - 4096, gx1() + 4096);
    int ay = rng.range(gy0() - 4096, gy1() + 4096);
    int bx = rng.range(gx0() - 4096, gx1() + 4096);
    int by = rng.range(gy0() - 4096, gy1() + 4096);
    int width = rng.chance(30) ? 1 : rng.range(1, 300);
    if (rng.chance(50)) front.tri_sub(ax, ay, bx, by, bx + width, by);
    else front.tri_sub(ax, ay, bx, by, bx, by + width);
  end
  front.frame_end();
endtask

// Large triangles, the full screen as two triangles, and one far into the guard band
task automatic test_large();
  configure(random_grid(1200));
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(20); k++) begin
    random_tri_in(gx0(), gy0(), gx1(), gy1(), 256 * 16);
  end
  front.tri_sub(gx0(), gy0(), gx1(), gy0(), gx1(), gy1());
  front.tri_sub(gx0(), gy0(), gx1(), gy1(), gx0(), gy1());
  front.tri_sub(-(1 << 23), -(1 << 23), (1 << 23) - 1, -(1 << 23), -(1 << 23), (1 << 23) - 1);
  front.frame_end();
endtask

// Vertices exactly on bin boundaries and one subpixel either side of them
task automatic test_bin_edges();
  int bw;
  int bh;
  configure(random_grid(300));
  bw = 256 * cfg_now.bw();
  bh = 256 * cfg_now.bh();
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(150); k++) begin
    int xs[3];
    int ys[3];
    for (int v = 0; v < 3; v++) begin
      xs[v] = gx0() + rng.range(0, cfg_now.nx()) * bw + rng.range(-1, 1);
      ys[v] = gy0() + rng.range(0, cfg_now.ny()) * bh + rng.range(-1, 1);
    end
    if (rng.chance(30)) xs[1] = xs[0];
    if (rng.chance(30)) ys[2] = ys[0];
    front.tri_sub(xs[0], ys[0], xs[1], ys[1], xs[2], ys[2]);
  end
  front.frame_end();
endtask

// Around the grid edge: crossing it, just outside, in the guard band outside the grid, outside the
// band, and over a grid corner with no bin listed
task automatic test_grid_edge();
  configure(random_grid(200));
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(150); k++) begin
    int x = rng.chance(50) ? gx0() + rng.range(-600, 600) : gx1() + rng.range(-600, 600);
    int y = rng.chance(50) ? gy0() + rng.range(-600, 600) : gy1() + rng.range(-600, 600);
    case (rng.range(0, 4))
      0: front.tri_sub(x, y, x + rng.range(-3000, 3000), y + rng.range(-3000, 3000), x + rng.range(-3000, 3000), y);
      1: front.tri_sub(x - 200000, y, x - 300000, y + 5000, x - 250000, y - 7000);
      2: front.tri_sub(x, y, x + (1 << 23), y + 100, x + 50, y + 300);
      3: begin
        // Pixel box over the top-left corner, triangle outside it
        int d = rng.range(2, 40) * 256;
        front.tri_sub(gx0() - d, gy0() - d, gx0() + d / 2, gy0() - d, gx0() - d, gy0() + d / 2);
      end
      default: front.tri_sub(gx1() + d_out(), gy0() + rng.range(0, 2000), gx1() + d_out() + 900, gy0(),
                             gx1() + d_out(), gy1());
    endcase
  end
  front.frame_end();
endtask

function automatic int d_out();
  return rng.range(0, 3) * 128;
endfunction

// One frame for each of the 25 bin sizes, committed between frames
task automatic test_bin_sizes();
  for (int bw_code = 0; bw_code < 5; bw_code++) begin
    for (int bh_code = 0; bh_code < 5; bh_code++) begin
      int w = rng.range(1, 700);
      int h = rng.range(1, 500);
      drain();
      configure(grid(rng.range(0, 16383 - w), rng.range(0, 16383 - h), w, h, bw_code, bh_code));
      front.token(draw_plain(rng.u32()));
      random_tris(scaled(12), 120);
      front.frame_end();
    end
  end
endtask

// TOKENS AND PRIMITIVE IDS
// Tokens between draws, culling that leaves gaps in the IDs, and pass-through payloads
task automatic test_tokens();
  configure(random_grid(150));
  start_polling();
  for (int draw = 0; draw < scaled(40); draw++) begin
    car_tb_draw_t state = draw_random();
    state.uv_sets = 2'(rng.range(0, 3));
    if (rng.chance(30)) state.prim_base = 32'hffff_fff0 + 32'(rng.range(0, 15));
    front.token(state);
    if (rng.chance(20)) front.token(draw_random());
    for (int k = 0; k < rng.range(0, 8); k++) random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 80));
  end
  front.frame_end();
endtask

// DAMAGED PACKETS
task automatic test_malformed();
  configure(random_grid(100));
  start_polling();
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(80); k++) begin
    case (rng.range(0, 5))
      0: random_tri_in(gx0(), gy0(), gx1(), gy1(), 60);
      1: for (int b = 0; b < rng.range(1, 7); b++) front.raw(vertex_data(vtx_sub(gx0() + 300, gy0() + 300)), 2'b00, rng.chance(25));
      2: begin
        front.raw(vertex_data(vtx_sub(gx0(), gy0())), 2'b00, 1'b0);
        front.token(draw_random());
        front.raw(vertex_data(vtx_sub(gx0() + 5000, gy0())), 2'b00, 1'b1);
      end
      3: begin
        front.raw(vertex_data(vtx_sub(gx0(), gy0())), 2'b00, 1'b0);
        front.frame_end();
        front.raw(vertex_data(vtx_sub(gx0() + 5000, gy0())), 2'b00, 1'b1);
      end
      4: front.raw(vertex_data(vtx_sub(gx0(), gy0())), 2'b00, 1'b1);
      default: front.tri_sub(gx0(), gy0(), gx0() + 100, gy0(), gx0(), gy0() + 100);
    endcase
  end
  front.frame_end();
endtask

// OVERFLOW
// Small buffers: the pass ends when the next record, token or bin box does not fit
task automatic test_overflow_records();
  configure(random_grid(64, rng.range(1, 12)));
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(80), 40);
  front.frame_end();
endtask

task automatic test_overflow_tokens();
  configure(random_grid(64, 4096, rng.range(2, 6)));
  start_polling();
  for (int k = 0; k < scaled(80); k++) begin
    if (rng.chance(50)) front.token(draw_plain(rng.u32()));
    else random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 40));
  end
  front.frame_end();
endtask

// Triangles over the whole grid: after 63 of them every list has its first link
task automatic big_tri();
  front.tri_sub(gx0() - 512, gy0() - 512, gx1() + 4 * (gx1() - gx0()) + 512, gy0() - 512, gx0() - 512,
                gy1() + 4 * (gy1() - gy0()) + 512);
endtask

task automatic test_overflow_pool();
  car_bin_cfg cfg = random_grid(64);
  layout(cfg, cfg.rec_cap[0], cfg.tok_cap[0], 2 * cfg.bin_count() + rng.range(0, 8));
  configure(cfg);
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(240); k++) begin
    if (rng.chance(60)) big_tri();
    else random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 40));
  end
  front.frame_end();
endtask

// Token, pool and record overflows in one frame
task automatic test_overflow_mix();
  car_bin_cfg cfg = random_grid(64, 100, 4);
  layout(cfg, 100, 4, 2 * cfg.bin_count());
  configure(cfg);
  for (int k = 0; k < 6; k++) front.token(draw_plain(rng.u32()));
  for (int k = 0; k < 63; k++) front.tri_sub(gx0() + 10, gy0() + 10, gx0() + 900, gy0() + 30, gx0() + 40, gy0() + 900);
  big_tri();
  for (int k = 0; k < 110; k++) random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 40));
  for (int k = 0; k < 5; k++) front.token(draw_plain(rng.u32()));
  random_tris(10, 30);
  front.frame_end();
endtask

// One bin's list over many chunks: every triangle in the same bin
task automatic test_long_list();
  configure(random_grid(40, 4096, 64));
  for (int k = 0; k < scaled(400); k++) begin
    if (rng.chance(5)) front.token(draw_plain(rng.u32()));
    front.tri_sub(gx0() + 10, gy0() + 10, gx0() + 2000, gy0() + 30, gx0() + 40, gy0() + 2000);
  end
  front.frame_end();
endtask

// FRAMES
// Back-to-back frames without waiting, empty and token-only frames among them
task automatic test_frames();
  configure(random_grid(120));
  start_polling();
  for (int f = 0; f < scaled(12); f++) begin
    case (rng.range(0, 3))
      0: ;
      1: for (int k = 0; k < rng.range(1, 4); k++) front.token(draw_random());
      default: begin
        front.token(draw_plain(rng.u32()));
        random_tris(rng.range(1, 20), 100);
      end
    endcase
    front.frame_end();
  end
endtask

// A commit while a frame is open takes effect at the next frame
task automatic test_commit_mid_frame();
  car_bin_cfg first = random_grid(200);
  car_bin_cfg second = random_grid(200);
  configure(first);
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(30), 100);
  while (!front_idle()) @(posedge clk_i);
  write_cfg(second);
  random_tris(scaled(20), 100);
  front.frame_end();
  random_tris(scaled(30), 100);
  front.frame_end();
endtask

// A reset in the middle of traffic, then a clean frame; the input beats not yet sent are dropped
task automatic test_reset_mid();
  int reset_cycles;
  configure(random_grid(300));
  for (int f = 0; f < 3; f++) begin
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(60), 100);
    front.frame_end();
  end
  reset_cycles = rng.range(1, 20);
  void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
  wait_cycles(rng.range(200, 3000));
  front.beats.delete();
  do_reset(reset_cycles);
  configure(random_grid(300));
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(30), 100);
  front.frame_end();
endtask

// A new grid, bin size and set of regions for every frame, each committed as soon as the
// previous frame's last beat is in, while that frame still bins, flushes and replays
task automatic test_config_frames();
  for (int f = 0; f < 10; f++) begin
    car_bin_cfg cfg = random_grid(rng.range(1, 600), rng.chance(30) ? rng.range(1, 20) : 4096,
                                  rng.chance(30) ? rng.range(2, 6) : 512);
    while (!front_idle()) @(posedge clk_i);
    configure(cfg);
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(rng.range(5, 60)), 150);
    front.frame_end();
  end
endtask

// One bin and one record a pass: a frame of 300 passes, so the pass number wraps
task automatic test_passes_wrap();
  configure(grid(rng.range(0, 16000), rng.range(0, 16000), rng.range(1, 16), rng.range(1, 16), 0, 0, 1, 2, 0));
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < 300; k++) front.tri_sub(gx0() - 256, gy0() - 256, gx1() + 256, gy0(), gx0(), gy1() + 256);
  front.frame_end();
endtask

// 65,540 empty frames on one bin, so the frame number wraps. The frame count does not follow the
// scale, so the fixed cycle limit gives way to one on progress: the run stops when no frame-end
// token has left for frame_budget cycles (+FRAME_BUDGET). A total limit of 200 cycles a frame
// stays as a backstop.
localparam int FrameWrapFrames = 65540;
int          frame_budget = 20_000;
bit          frame_progress_watch;
longint      last_frame_out;
int unsigned frames_out;

always @(posedge clk_i) begin
  if (rst_ni === 1'b1 && frame_progress_watch) begin
    if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i && m_axis_tuser_o[0] && m_axis_tdata_o[7] &&
        m_axis_tdata_o[11]) begin
      last_frame_out = cycle;
      frames_out++;
    end
    if (cycle - last_frame_out > frame_budget) begin
      bin_fail($sformatf("watchdog: no frame-end token for %0d cycles, %0d of %0d frames out", frame_budget,
                         frames_out, FrameWrapFrames));
      report();
      $fatal(1, "TEST FAILED %s (no progress)", test_name);
    end
  end
end

task automatic test_frames_wrap();
  configure(grid(rng.range(0, 16000), rng.range(0, 16000), 1, 1, 0, 0, 1, 2, 0));
  void'($value$plusargs("FRAME_BUDGET=%d", frame_budget));
  if (!$test$plusargs("WATCHDOG=")) watchdog_limit = cycle + 200 * longint'(FrameWrapFrames);
  last_frame_out       = cycle;
  frame_progress_watch = 1'b1;
  for (int k = 0; k < FrameWrapFrames; k++) front.frame_end();
endtask

// The largest grid in 256-pixel bins: at the origin under one triangle that covers it, then at
// the largest origin, where the rectangles reach 32,767
task automatic test_max_grid();
  configure(grid(0, 0, 16384, 16384, 4, 4, 4096, 64, 64));
  front.token(draw_plain(rng.u32()));
  front.tri_sub(-(1 << 23), -256, (1 << 23) - 256, -256, 16384 * 256, (1 << 23) - 256);
  random_tris(scaled(20), 8000);
  front.frame_end();
  drain();
  configure(grid(16383, 16383, 16384, 16384, 4, 4, 4096, 64, 64));
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(30), 8000);
  front.tri_sub(gx0(), gy0(), (1 << 23) - 1, gy0(), gx0(), (1 << 23) - 1);
  front.frame_end();
endtask

// A triangle over all 4,096 bins
task automatic test_all_bins();
  configure(grid(rng.range(0, 100), rng.range(0, 100), 1024, 1024, 0, 0, 64, 8, 300));
  front.token(draw_plain(rng.u32()));
  front.tri_sub(gx0() - 256, gy0() - 256, gx1() + (gx1() - gx0()), gy0() - 256, gx0() - 256,
                gy1() + (gy1() - gy0()));
  random_tris(10, 40);
  front.tri_sub(gx1() + 256, gy0() - 256, gx0() - (gx1() - gx0()), gy0() - 256, gx1() + 256,
                gy1() + (gy1() - gy0()));
  front.frame_end();
endtask

// RANDOM MIX
task automatic test_random();
  car_bin_cfg cfg = random_grid(rng.range(1, 1500), rng.chance(30) ? rng.range(1, 30) : 4096,
                                rng.chance(30) ? rng.range(2, 8) : 512);
  if (rng.chance(30)) layout(cfg, cfg.rec_cap[0], cfg.tok_cap[0], 2 * cfg.bin_count() + rng.range(0, 64));
  configure(cfg);
  start_polling();
  for (int f = 0; f < rng.range(1, 4); f++) begin
    for (int k = 0; k < scaled(rng.range(10, 100)); k++) begin
      case (rng.range(0, 9))
        0: front.token(draw_random());
        1: front.raw(vertex_data(vtx_sub(gx0(), gy0())), 2'b00, rng.chance(30));
        2: random_tri_in(gx0() - 8000, gy0() - 8000, gx1() + 8000, gy1() + 8000, rng.range(1, 2000));
        default: random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 100));
      endcase
    end
    front.frame_end();
  end
endtask

// MEMORY FAULTS AND CORRUPTION
// Write errors on chosen records, tokens and entry lines; some writes are lost
task automatic test_write_faults();
  car_bin_cfg cfg = random_grid(100, 4096, 64);
  configure(cfg);
  mem.store.add_fault(cfg.rec_base[0] + 128 * 2, cfg.rec_base[0] + 128 * 4, 1'b1, 2'b10);
  mem.store.add_fault(cfg.rec_base[1] + 128 * 1, cfg.rec_base[1] + 128 * 2, 1'b1, 2'b10, 1'b1);
  mem.store.add_fault(cfg.tok_base[1] + 32 * 2, cfg.tok_base[1] + 32 * 3, 1'b1, 2'b11, 1'b1);
  mem.store.add_fault(cfg.pool_base[0], cfg.pool_base[0] + 64, 1'b1, 2'b10);
  for (int f = 0; f < 4; f++) begin
    front.token(draw_plain(rng.u32()));
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(30), 80);
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(10), 80);
    front.frame_end();
  end
endtask

task automatic test_read_faults();
  configure(random_grid(100, 4096, 64));
  read_fault_pct = 100;
  for (int f = 0; f < 4; f++) begin
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(40), 80);
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(20), 80);
    front.frame_end();
  end
endtask

task automatic test_corrupt();
  configure(random_grid(100, 4096, 64));
  plant_pct = 100;
  for (int f = 0; f < 6; f++) begin
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(40), 80);
    for (int k = 0; k < scaled(70); k++) front.tri_sub(gx0() + 10, gy0() + 10, gx0() + 900, gy0() + 30, gx0() + 40, gy0() + 900);
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(20), 80);
    front.frame_end();
  end
endtask

// REGISTERS
// Read-back of every staged register under byte strobes, errors of unmapped and read-only
// addresses, an inconsistent commit, then a frame under a consistent one
bit last_irq;

task automatic test_regs();
  logic [31:0] value;
  car_bin_cfg  bad;
  check_reg(RegId, IdValue, "ID");
  check_reg(RegStatus, 32'h2, "STATUS after reset");
  for (int k = 0; k < 200; k++) begin
    logic [11:0] addr = 12'(4 * rng.range(0, 1023));
    if (rng.chance(50)) apb_write(addr, rng.u32(), 4'(rng.range(0, 15)));
    else apb_read(addr, value);
  end
  apb_write(RegCommit, 32'h1, 4'h1);
  wait_cycles(10);
  check_reg(RegErr, {25'd0, model.err}, "ERR after a random commit");
  bad = grid(0, 0, 64, 64, 0, 0);
  bad.pool_cap[1] = 2 * bad.bin_count() - 1;
  configure(bad, 1'b0);
  check_reg(RegStatus, 32'h2, "STATUS after an inconsistent commit");
  check_reg(RegErr, {25'd0, model.err}, "ERR after an inconsistent commit");
  apb_write(RegErr, 32'h40, 4'h1);
  check_reg(RegErr, {25'd0, model.err}, "ERR after clearing the configuration flag");
  configure(random_grid(200));
  front.token(draw_plain(rng.u32()));
  random_tris(20, 50);
  front.raw(vertex_data(vtx_sub(gx0(), gy0())), 2'b00, 1'b1);
  front.frame_end();

  // irq_o follows IRQ_EN and ERR clears one cycle after the write
  drain();
  for (int k = 0; k < 12; k++) begin
    bit irq_before;
    bit irq_after;
    if (k == 11) apb_write(RegErr, {25'd0, model.err});
    else apb_write(RegIrqEn, {25'd0, 7'(rng.range(0, 127))});
    irq_after  = |(model.err & irq_en_q[6:0]);
    irq_before = irq_o;
    @(posedge clk_i);
    #0.1;
    if (irq_o !== irq_after) bin_fail($sformatf("irq_o %b one cycle after the write, expected %b", irq_o, irq_after));
    if (k > 0 && k < 11 && irq_before !== last_irq) bin_fail("irq_o changed in the cycle of the IRQ_EN write");
    last_irq = irq_after;
  end
endtask

// TEST GOALS
// Each test also checks that it reached the case that it was written for.
function automatic bit overflowed(string cause, int frame = -1);
  foreach (model.all[i]) begin
    if (model.all[i].overflow && model.all[i].cause == cause && (frame < 0 || model.all[i].frame == frame)) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void goal(bit reached, string what);
  if (!reached) bin_fail($sformatf("test %s did not reach its case: %s", test_name, what));
endfunction

function automatic void check_goal(string name);
  int longest = 0;
  foreach (model.all[i]) if (model.all[i].chunks > longest) longest = model.all[i].chunks;
  case (name)
    "overflow_records": goal(overflowed("record"), "a record overflow");
    "overflow_tokens":  goal(overflowed("token"), "a token overflow");
    "overflow_pool":    goal(overflowed("pool"), "a pool overflow");
    "overflow_mix":     goal(overflowed("record", 0) && overflowed("token", 0) && overflowed("pool", 0),
                             "record, token and pool overflows in the first frame");
    "all_bins":         goal(model.max_listed == 4096, "a triangle listed in 4,096 bins");
    "long_list":        goal(longest >= 3, "a pass with three continuation chunks");
    "corrupt":          goal(plants_done > 0 && model.cnt_list_err > 0, "planted entries and list errors");
    "read_faults":      goal(model.cnt_rd_err > 0, "read errors acted on");
    "write_faults":     goal(mem.write_faults > 0, "write errors answered");
    "malformed":        goal(model.cnt_malformed > 0, "damaged packets");
    "tokens":           goal(model.cnt_culled > 0 && model.cnt_tokens > 20, "tokens and culled triangles");
    "grid_edge":        goal(model.cnt_culled > 0 && model.cnt_rejected > 0 && model.kept_unlisted > 0,
                             "culled, rejected and unlisted kept triangles");
    "bin_sizes":        goal(model.cnt_frames == 25, "25 frames");
    "passes_wrap":      goal(model.pass_count > 256, "more than 256 passes in a frame");
    "config_frames":    goal(model.cnt_frames == 10, "ten frames");
    "frames_wrap":      goal(model.frame > 0 && model.cnt_frames > 65536 && frames_out == FrameWrapFrames,
                             "the frame number wrapped, every frame-end token out");
    "max_grid":         goal(model.max_listed == 4096, "a triangle over the whole largest grid");
    "frames":           goal(model.cnt_frames > 1, "several frames");
    "commit_mid_frame": goal(model.all[0].frame == 0 && model.all[model.pass_count - 1].frame == 1 &&
                             model.all[0].cfg.rec_base[0] != model.all[model.pass_count - 1].cfg.rec_base[0],
                             "frames under two configurations");
    "bank_overlap", "bank_overlap_random": bank_goal(name);
    default: ;
  endcase
endfunction

// TEST SELECTION
task automatic run_test(string name);
  mem_mode_from_args();
  case (name)
    "smoke":            test_smoke();
    "mesh":             test_mesh();
    "fan":              test_fan();
    "slivers":          test_slivers();
    "large":            test_large();
    "bin_edges":        test_bin_edges();
    "grid_edge":        test_grid_edge();
    "bin_sizes":        test_bin_sizes();
    "tokens":           test_tokens();
    "malformed":        test_malformed();
    "overflow_records": test_overflow_records();
    "overflow_tokens":  test_overflow_tokens();
    "overflow_pool":    test_overflow_pool();
    "overflow_mix":     test_overflow_mix();
    "long_list":        test_long_list();
    "frames":           test_frames();
    "all_bins":         test_all_bins();
    "commit_mid_frame": test_commit_mid_frame();
    "passes_wrap":      test_passes_wrap();
    "config_frames":    test_config_frames();
    "frames_wrap":      test_frames_wrap();
    "max_grid":         test_max_grid();
    "reset_mid":        test_reset_mid();
    "random":           test_random();
    "write_faults":     test_write_faults();
    "read_faults":      test_read_faults();
    "corrupt":          test_corrupt();
    "regs":             test_regs();
    "bank_overlap":     test_bank_overlap();
    "bank_overlap_random": test_bank_overlap_random();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
