// Unit testbench of the bin walk.
module car_bin_walk_tb;

  import car_pkg::*;
  import car_bin_pkg::*;
  import car_tb_common_pkg::*;

  localparam longint MaxCycles  = 20_000_000;
  localparam int     StallLimit = 20_000;  // cycles without progress while items are due
  localparam real    RateTarget = 0.9;     // listed bins a cycle, triangles of 1,000 bins or more
  localparam int     RateBins   = 1000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  // DUT
  logic         tri_valid;
  logic         tri_ready;
  car_bin_tri_t tri_data;
  logic         ref_valid;
  logic         ref_ready;
  car_bin_ref_t ref_data;
  logic         unlisted_valid;
  car_bin_num_t unlisted;
  logic         busy;

  car_bin_walk u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tri_valid_i     (tri_valid),
      .tri_ready_o     (tri_ready),
      .tri_i           (tri_data),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_data),
      .unlisted_valid_o(unlisted_valid),
      .unlisted_o      (unlisted),
      .busy_o          (busy)
  );

  // GRID OF A TEST
  typedef struct {
    int x0;
    int y0;
    int w;
    int h;
    int log2_bw;
    int log2_bh;
    int nx;
    int ny;
  } grid_t;

  // Expected walk of one item
  typedef struct {
    bit     pass_end;
    int     record;
    int     box;          // bins of the bin box
    int     listed;       // bins the model lists
    bit     seen[int];    // bin index, true once sent
    bit     wanted[int];  // the model's listed bins
    int     sent;
  } exp_t;

  // TESTBENCH STATE
  car_bin_tri_t stim_q[$];
  exp_t         exp_items[int];   // by item number
  int           exp_unlisted_q[$];
  int           exp_unlisted_item_q[$];
  int           items_in = 0;     // item numbers given out
  int           head_item = 0;    // oldest item that may still send refs
  int           errors = 0;
  int           ready_pct = 100;
  longint       cycle = 0;
  longint       last_progress = 0;
  int           refs_out = 0;
  int           ends_out = 0;
  int           tris_checked = 0;
  int           empty_tris = 0;
  grid_t        grid;

  // Perf window of one triangle
  longint       perf_in_cycle = -1;
  longint       perf_out_cycle = -1;

  function automatic exp_t new_exp(bit pass_end);
    exp_t e;
    e.pass_end = pass_end;
    e.record   = 0;
    e.box      = 0;
    e.listed   = 0;
    e.sent     = 0;
    e.seen.delete();
    e.wanted.delete();
    return e;
  endfunction

  function automatic longint floor_div256(longint v);
    return v >>> 8;
  endfunction

  // MODEL
  // Edge functions, orientation, pixel box, bin box and listed bins as the interface
  // specification gives them, on 64-bit integers.
  function automatic bit model_tri(input longint vx[3], input longint vy[3], input grid_t g,
                                   input int record, output car_bin_tri_t item, output exp_t e);
    longint alpha[3];
    longint beta[3];
    longint gamma[3];
    longint area2;
    longint px0, px1, py0, py1;
    longint ix0, ix1, iy0, iy1;
    int bx0, bx1, by0, by1;
    longint bw, bh;
    item = '0;
    e = new_exp(0);
    area2 = edge_setup(vx, vy, alpha, beta, gamma);
    if (area2 == 0) return 0;
    if (area2 < 0) edge_flip(alpha, beta, gamma);
    px0 = floor_div256(vx[0]);
    px1 = px0;
    py0 = floor_div256(vy[0]);
    py1 = py0;
    for (int i = 1; i < 3; i++) begin
      if (floor_div256(vx[i]) < px0) px0 = floor_div256(vx[i]);
      if (floor_div256(vx[i]) > px1) px1 = floor_div256(vx[i]);
      if (floor_div256(vy[i]) < py0) py0 = floor_div256(vy[i]);
      if (floor_div256(vy[i]) > py1) py1 = floor_div256(vy[i]);
    end
    ix0 = (px0 > g.x0) ? px0 : g.x0;
    ix1 = (px1 < g.x0 + g.w - 1) ? px1 : g.x0 + g.w - 1;
    iy0 = (py0 > g.y0) ? py0 : g.y0;
    iy1 = (py1 < g.y0 + g.h - 1) ? py1 : g.y0 + g.h - 1;
    if (ix0 > ix1 || iy0 > iy1) return 0;
    bw  = 64'd1 << g.log2_bw;
    bh  = 64'd1 << g.log2_bh;
    bx0 = int'((ix0 - g.x0) / bw);
    bx1 = int'((ix1 - g.x0) / bw);
    by0 = int'((iy0 - g.y0) / bh);
    by1 = int'((iy1 - g.y0) / bh);

    item.kind      = CarBinItemTri;
    item.bank      = 1'($urandom);
    item.last_pass = 1'b0;
    item.record    = car_bin_rec_t'(record);
    item.prim_id   = $urandom;
    item.token     = car_bin_tok_t'($urandom);
    for (int i = 0; i < 3; i++) begin
      item.alpha[i] = car_ab_t'(alpha[i]);
      item.beta[i]  = car_ab_t'(beta[i]);
      item.e[i] = car_bin_edge_t'(alpha[i] * 256 * (g.x0 + bx0 * bw) +
                                  beta[i] * 256 * (g.y0 + by0 * bh) + gamma[i]);
    end
    item.bx0     = car_bin_coord_t'(bx0);
    item.bx1     = car_bin_coord_t'(bx1);
    item.by0     = car_bin_coord_t'(by0);
    item.by1     = car_bin_coord_t'(by1);
    item.log2_bw = CarBinLog2W'(g.log2_bw);
    item.log2_bh = CarBinLog2W'(g.log2_bh);
    item.bins_x1 = car_bin_coord_t'(g.nx - 1);

    e.box = (bx1 - bx0 + 1) * (by1 - by0 + 1);
    for (int by = by0; by <= by1; by++) begin
      for (int bx = bx0; bx <= bx1; bx++) begin
        longint cx[2];
        longint cy[2];
        bit     out;
        cx[0] = 256 * (g.x0 + bx * bw);
        cx[1] = 256 * (g.x0 + (bx + 1) * bw) - 1;
        cy[0] = 256 * (g.y0 + by * bh);
        cy[1] = 256 * (g.y0 + (by + 1) * bh) - 1;
        out = 0;
        for (int i = 0; i < 3; i++) begin
          bit all_neg = 1;
          for (int c = 0; c < 4; c++) begin
            if (alpha[i] * cx[c%2] + beta[i] * cy[c/2] + gamma[i] >= 0) all_neg = 0;
          end
          if (all_neg) out = 1;
        end
        if (!out) begin
          e.wanted[by * g.nx + bx] = 1;
          e.listed++;
        end
      end
    end
    return 1;
  endfunction

  function automatic void add_item(car_bin_tri_t item, exp_t e);
    exp_items[items_in] = e;
    item.record = car_bin_rec_t'(items_in);
    exp_items[items_in].record = items_in;
    if (!e.pass_end) begin
      exp_unlisted_q.push_back(e.box - e.listed);
      exp_unlisted_item_q.push_back(items_in);
      if (e.listed == 0) empty_tris++;
    end
    stim_q.push_back(item);
    items_in++;
  endfunction

  function automatic bit add_tri(longint vx[3], longint vy[3]);
    car_bin_tri_t item;
    exp_t         e;
    if (!model_tri(vx, vy, grid, items_in, item, e)) return 0;
    add_item(item, e);
    return 1;
  endfunction

  function automatic void add_pass_end();
    car_bin_tri_t item;
    exp_t         e;
    item           = '0;
    item.kind      = CarBinItemPassEnd;
    item.bank      = 1'($urandom);
    item.last_pass = 1'($urandom);
    e = new_exp(1);
    add_item(item, e);
  endfunction

  // GRIDS
  function automatic grid_t make_grid(int log2_bw, int log2_bh, int nx, int ny);
    grid_t g;
    g.log2_bw = log2_bw;
    g.log2_bh = log2_bh;
    g.nx      = nx;
    g.ny      = ny;
    g.w       = (nx - 1) * (1 << log2_bw) + 1 + int'($urandom_range((1 << log2_bw) - 1));
    g.h       = (ny - 1) * (1 << log2_bh) + 1 + int'($urandom_range((1 << log2_bh) - 1));
    if (g.w > CarBinSizeMax) g.w = CarBinSizeMax;
    if (g.h > CarBinSizeMax) g.h = CarBinSizeMax;
    g.x0 = int'($urandom_range(16383));
    g.y0 = int'($urandom_range(16383));
    if (g.x0 + g.w > 32767) g.x0 = 32767 - g.w;
    if (g.y0 + g.h > 32767) g.y0 = 32767 - g.h;
    return g;
  endfunction

  function automatic grid_t random_grid();
    int log2_bw = 4 + int'($urandom_range(4));
    int log2_bh = 4 + int'($urandom_range(4));
    int nx_max = CarBinSizeMax >> log2_bw;
    int ny_max = CarBinSizeMax >> log2_bh;
    int nx = 1 + int'($urandom_range((nx_max < 64 ? nx_max : 64) - 1));
    int ny = 1 + int'($urandom_range((ny_max < 64 ? ny_max : 64) - 1));
    if (nx * ny > 4096) ny = 4096 / nx;
    if ($urandom_range(7) == 0) begin
      nx = (nx_max < 1024) ? nx_max : 1024;
      ny = 4096 / nx;
      if (ny > ny_max) ny = ny_max;
    end
    return make_grid(log2_bw, log2_bh, nx, ny);
  endfunction

  function automatic longint clamp_sub(longint v);
    if (v < -(64'sd1 << 23)) return -(64'sd1 << 23);
    if (v > (64'sd1 << 23) - 1) return (64'sd1 << 23) - 1;
    return v;
  endfunction

  // A point near the grid, spread over about span subpixels around a random centre
  function automatic void random_tri(longint span, output longint vx[3], output longint vy[3]);
    longint gx0 = 256 * longint'(grid.x0);
    longint gy0 = 256 * longint'(grid.y0);
    longint gw = 256 * longint'(grid.w);
    longint gh = 256 * longint'(grid.h);
    longint cx = gx0 - gw / 4 + longint'($urandom_range(32'(gw + gw / 2)));
    longint cy = gy0 - gh / 4 + longint'($urandom_range(32'(gh + gh / 2)));
    for (int i = 0; i < 3; i++) begin
      vx[i] = clamp_sub(cx + longint'($urandom_range(32'(2 * span))) - span);
      vy[i] = clamp_sub(cy + longint'($urandom_range(32'(2 * span))) - span);
    end
  endfunction

  // Vertices on bin corners, so edges run along bin boundaries
  function automatic void aligned_tri(output longint vx[3], output longint vy[3]);
    for (int i = 0; i < 3; i++) begin
      vx[i] = 256 * (longint'(grid.x0) + longint'($urandom_range(grid.nx)) * (1 << grid.log2_bw));
      vy[i] = 256 * (longint'(grid.y0) + longint'($urandom_range(grid.ny)) * (1 << grid.log2_bh));
      if ($urandom_range(3) == 0) vx[i] -= 1;
      if ($urandom_range(3) == 0) vy[i] -= 1;
    end
  endfunction

  // Long thin triangle: two vertices a few subpixels apart
  function automatic void sliver_tri(output longint vx[3], output longint vy[3]);
    longint span = 256 * longint'(grid.w > grid.h ? grid.w : grid.h);
    random_tri(span, vx, vy);
    vx[1] = clamp_sub(vx[0] + longint'($urandom_range(6)) - 3);
    vy[1] = clamp_sub(vy[0] + longint'($urandom_range(6)) - 3);
    if ($urandom_range(1)) begin
      vy[2] = clamp_sub(vy[0] + longint'($urandom_range(4)) - 2);
    end
  endfunction

  function automatic void add_random_tris(int count);
    int added = 0;
    while (added < count) begin
      longint vx[3];
      longint vy[3];
      int kind = int'($urandom_range(9));
      longint bin_span = 256 * longint'(1 << (grid.log2_bw > grid.log2_bh ? grid.log2_bw : grid.log2_bh));
      if (kind < 3) begin
        random_tri(bin_span * (1 + longint'($urandom_range(3))), vx, vy);
      end else if (kind < 5) begin
        random_tri(256 * longint'(grid.w > grid.h ? grid.w : grid.h), vx, vy);
      end else if (kind < 6) begin
        random_tri(64'sd1 << 23, vx, vy);
      end else if (kind < 8) begin
        aligned_tri(vx, vy);
      end else begin
        sliver_tri(vx, vy);
      end
      if (add_tri(vx, vy)) added++;
      if ($urandom_range(15) == 0) add_pass_end();
    end
  endfunction

  // DRIVER
  int gap_max = 0;
  int gap_left = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid <= 1'b0;
      tri_data  <= '0;
    end else begin
      if (tri_valid && tri_ready) begin
        if (perf_in_cycle < 0) perf_in_cycle = cycle;
      end
      if (!tri_valid || tri_ready) begin
        if (gap_left > 0) begin
          gap_left--;
          tri_valid <= 1'b0;
        end else if (stim_q.size() > 0) begin
          tri_valid <= 1'b1;
          tri_data  <= stim_q.pop_front();
          gap_left = (gap_max > 0) ? int'($urandom_range(gap_max)) : 0;
        end else begin
          tri_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_ready <= 1'b0;
    end else begin
      ref_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // MONITOR
  function automatic void check_ref(car_bin_ref_t r);
    int item;
    if (r.kind == CarBinItemPassEnd) begin
      // Every item before it is complete, and it is the oldest open item
      while (head_item < items_in && !exp_items[head_item].pass_end &&
             exp_items[head_item].sent == exp_items[head_item].listed) begin
        head_item++;
      end
      if (head_item >= items_in || !exp_items[head_item].pass_end) begin
        $display("ERROR cycle %0d: pass end out of order (oldest open item %0d)", cycle,
                 head_item);
        errors++;
        return;
      end
      if (r.bin != '0 || r.record != '0 || r.prim_id != '0 || r.token != '0) begin
        $display("ERROR cycle %0d: pass end with nonzero fields", cycle);
        errors++;
      end
      head_item++;
      ends_out++;
      return;
    end
    item = int'(r.record);
    if (r.kind != CarBinItemTri || !exp_items.exists(item) || exp_items[item].pass_end) begin
      $display("ERROR cycle %0d: ref of unknown item %0d kind %0d", cycle, item, r.kind);
      errors++;
      return;
    end
    // No item before it may still owe a ref
    while (head_item < item) begin
      if (exp_items[head_item].pass_end || exp_items[head_item].sent != exp_items[head_item].listed) begin
        $display("ERROR cycle %0d: ref of item %0d before item %0d is complete", cycle, item,
                 head_item);
        errors++;
        return;
      end
      head_item++;
    end
    if (!exp_items[item].wanted.exists(int'(r.bin))) begin
      $display("ERROR cycle %0d: item %0d lists bin %0d, which the model does not", cycle, item,
               r.bin);
      errors++;
    end else if (exp_items[item].seen.exists(int'(r.bin))) begin
      $display("ERROR cycle %0d: item %0d lists bin %0d twice", cycle, item, r.bin);
      errors++;
    end else begin
      exp_items[item].seen[int'(r.bin)] = 1;
      exp_items[item].sent++;
    end
    refs_out++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (ref_valid && ref_ready) begin
        check_ref(ref_data);
        last_progress = cycle;
        perf_out_cycle = cycle;
      end
      if (unlisted_valid) begin
        last_progress = cycle;
        if (exp_unlisted_q.size() == 0) begin
          $display("ERROR cycle %0d: unlisted count without a triangle", cycle);
          errors++;
        end else begin
          int want;
          int item;
          want = exp_unlisted_q.pop_front();
          item = exp_unlisted_item_q.pop_front();
          if (int'(unlisted) != want) begin
            $display("ERROR cycle %0d: item %0d unlisted %0d, model %0d", cycle, item,
                     unlisted, want);
            errors++;
          end
          tris_checked++;
        end
      end
      unit_watchdog(cycle, last_progress, StallLimit, MaxCycles);
    end
  end

  task automatic drain();
    last_progress = cycle;
    while (stim_q.size() > 0 || tri_valid || busy) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
  endtask

  // Every item given out has sent all it should
  task automatic check_complete(string phase);
    for (int i = 0; i < items_in; i++) begin
      if (!exp_items.exists(i)) continue;
      if (!exp_items[i].pass_end && exp_items[i].sent != exp_items[i].listed) begin
        $display("ERROR %s: item %0d sent %0d of %0d listed bins", phase, i, exp_items[i].sent,
                 exp_items[i].listed);
        errors++;
      end
    end
    if (exp_unlisted_q.size() != 0) begin
      $display("ERROR %s: %0d unlisted counts missing", phase, exp_unlisted_q.size());
      errors++;
    end
    exp_items.delete();
    head_item = items_in;
  endtask

  // One big triangle alone, memory never stalling; returns listed bins a cycle
  task automatic perf_tri(longint vx[3], longint vy[3], output real rate, output int listed);
    car_bin_tri_t item;
    exp_t         e;
    ready_pct = 100;
    gap_max = 0;
    perf_in_cycle = -1;
    perf_out_cycle = -1;
    listed = 0;
    rate = 0.0;
    if (!model_tri(vx, vy, grid, items_in, item, e)) return;
    if (e.listed < RateBins) return;
    listed = e.listed;
    add_item(item, e);
    drain();
    if (perf_out_cycle >= perf_in_cycle && perf_in_cycle >= 0) begin
      rate = real'(listed) / real'(perf_out_cycle - perf_in_cycle + 1);
    end
  endtask

  // Rate on triangles of RateBins listed bins or more over one grid
  task automatic measure_rate(grid_t g, string name);
    int  rate_tris;
    real rate_min;
    real rate_sum;
    rate_tris = 0;
    rate_min  = 1.0e9;
    rate_sum  = 0.0;
    grid = g;
    grid.x0 = 100;
    grid.y0 = 200;
    for (int t = 0; t < 4000 && rate_tris < 20; t++) begin
      longint vx[3];
      longint vy[3];
      real    rate;
      int     listed;
      longint gx0;
      longint gy0;
      longint gw;
      longint gh;
      gx0 = 256 * longint'(grid.x0);
      gy0 = 256 * longint'(grid.y0);
      gw = 256 * longint'(grid.w);
      gh = 256 * longint'(grid.h);
      for (int i = 0; i < 3; i++) begin
        vx[i] = gx0 - gw / 8 + longint'($urandom_range(32'(gw + gw / 4)));
        vy[i] = gy0 - gh / 8 + longint'($urandom_range(32'(gh + gh / 4)));
      end
      perf_tri(vx, vy, rate, listed);
      if (listed >= RateBins) begin
        rate_tris++;
        rate_sum += rate;
        if (rate < rate_min) rate_min = rate;
        if (rate < RateTarget) begin
          $display("ERROR: grid %s, %0d listed bins at %0.3f listed bins a cycle, below %0.2f",
                   name, listed, rate, RateTarget);
          errors++;
        end
      end
    end
    check_complete({"big triangles ", name});
    if (rate_tris < 5) begin
      $display("ERROR: grid %s, only %0d triangles of %0d bins or more were measured", name,
               rate_tris, RateBins);
      errors++;
    end else begin
      $display("rate on %s bins: %0d triangles of %0d bins or more, minimum %0.3f, mean %0.3f listed bins a cycle",
               name, rate_tris, RateBins, rate_min, rate_sum / rate_tris);
    end
  endtask

  // TEST SEQUENCE
  initial begin
    int     seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    // Every bin size, random triangles, random stalls on both sides
    for (int bw = 4; bw <= 8; bw++) begin
      for (int bh = 4; bh <= 8; bh++) begin
        int nx;
        int ny;
        nx = (CarBinSizeMax >> bw) < 64 ? (CarBinSizeMax >> bw) : 64;
        ny = (CarBinSizeMax >> bh) < 64 ? (CarBinSizeMax >> bh) : 64;
        grid = make_grid(bw, bh, nx, ny);
        ready_pct = 50 + int'($urandom_range(50));
        gap_max = int'($urandom_range(3));
        add_random_tris(60);
        drain();
        check_complete($sformatf("bins %0dx%0d", 1 << bw, 1 << bh));
      end
    end

    // Random grids
    for (int g = 0; g < 40; g++) begin
      grid = random_grid();
      ready_pct = 30 + int'($urandom_range(70));
      gap_max = int'($urandom_range(4));
      add_random_tris(50);
      drain();
      check_complete($sformatf("grid %0d", g));
    end

    // Single-row and single-column grids
    grid = make_grid(4, 8, 1024, 1);
    add_random_tris(100);
    grid = make_grid(8, 4, 1, 1024);
    add_random_tris(100);
    drain();
    check_complete("thin grids");

    // Big triangles, one at a time with no stall, on square, wide, tall and mid-sized grids
    measure_rate(make_grid(4, 4, 64, 64), "64x64");
    measure_rate(make_grid(4, 4, 1024, 4), "1024x4");
    measure_rate(make_grid(4, 4, 16, 256), "16x256");
    measure_rate(make_grid(5, 4, 128, 32), "128x32");

    $display("refs %0d, pass ends %0d, triangles %0d (%0d with no listed bin)", refs_out,
             ends_out, tris_checked, empty_tris);
    if (tris_checked < 2000) begin
      $display("ERROR: only %0d triangles checked", tris_checked);
      errors++;
    end
    unit_finish(errors);
  end

endmodule
