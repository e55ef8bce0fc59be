// Unit testbench of the coarse rasterizer.
module car_coarse_tb;

  import car_pkg::*;
  import car_coarse_model_pkg::*;

  localparam longint MaxCycles   = 4_000_000;
  localparam int     StallLimit  = 20_000;   // cycles without an output while items are due
  localparam int     SampleTiles = 64;
  localparam int     RateCount   = 300;
  localparam int     RowLimit    = 3;        // cycles of an empty row after the first

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  // DUT
  logic      tri_valid;
  logic      tri_ready;
  car_tri_t  tri_data;
  logic      tile_valid;
  logic      tile_ready;
  car_tile_t tile;
  logic      busy;

  car_coarse u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tri_valid_i  (tri_valid),
    .tri_ready_o  (tri_ready),
    .tri_i        (tri_data),
    .tile_valid_o (tile_valid),
    .tile_ready_i (tile_ready),
    .tile_o       (tile),
    .busy_o       (busy)
  );

  // TESTBENCH STATE
  coarse_tri stim_q[$];
  coarse_tri exp_q[$];
  int        errors = 0;
  int        next_id = 0;
  int        gap_max = 0;
  int        gap_left = 0;
  int        ready_pct = 100;
  longint    cycle = 0;
  longint    last_progress = 0;
  longint    phase_first_in = -1;
  longint    phase_last_out = -1;
  int        phase_in = 0;
  int        tiles_out = 0;
  int        ends_out = 0;
  int        tokens_out = 0;
  int        tris_done = 0;
  bit        probe_en = 0;
  int        row_visits[int];

  // DRIVER
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid <= 1'b0;
      tri_data  <= '0;
    end else begin
      if (tri_valid && tri_ready) begin
        if (phase_first_in < 0) phase_first_in = cycle;
        phase_in++;
      end
      if (!tri_valid || tri_ready) begin
        if (gap_left > 0) begin
          gap_left--;
          tri_valid <= 1'b0;
        end else if (stim_q.size() > 0) begin
          coarse_tri item;
          item = stim_q.pop_front();
          tri_valid <= 1'b1;
          tri_data  <= item.rec;
          gap_left = (gap_max > 0) ? int'($urandom_range(gap_max)) : 0;
        end else begin
          tri_valid <= 1'b0;
        end
      end
    end
  end

  // MONITOR AND SINK
  logic      prev_stalled = 1'b0;
  car_tile_t prev_tile;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: %0d cycles exceeded", MaxCycles);
    end
    if (rst_ni) begin
      if (prev_stalled && (!tile_valid || tile !== prev_tile)) begin
        $error("output changed while stalled");
        errors++;
      end
      prev_stalled = tile_valid && !tile_ready;
      prev_tile = tile;
      if (tile_valid && tile_ready) begin
        take_item(tile);
        last_progress = cycle;
        phase_last_out = cycle;
      end
      if (exp_q.size() == 0 || !busy) begin
        last_progress = cycle;
      end
      if (cycle - last_progress > StallLimit) begin
        $fatal(1, "watchdog: no output for %0d cycles with %0d items due", StallLimit,
               exp_q.size());
      end
      if (probe_en && u_dut.u_walk.valid_q && u_dut.advance) begin
        row_visits[int'(u_dut.u_walk.y_q)] = row_visits.exists(int'(u_dut.u_walk.y_q)) ?
            row_visits[int'(u_dut.u_walk.y_q)] + 1 : 1;
      end
    end
    tile_ready <= ($urandom_range(99) < ready_pct);
  end

  // SCOREBOARD
  task automatic take_item(car_tile_t t);
    coarse_tri head;
    int        picked[$];
    if (exp_q.size() == 0) begin
      $error("unexpected output item of kind %0d", t.kind);
      errors++;
      return;
    end
    head = exp_q[0];
    if (head.is_token) begin
      if (t.kind !== CarItemToken) begin
        $error("item %0d: expected a token, got kind %0d", head.id, t.kind);
        errors++;
      end
      void'(exp_q.pop_front());
      tokens_out++;
      return;
    end
    if (t.kind === CarItemEnd) begin
      if (head.exp_count != 0 || head.got_count != 0) begin
        $error("triangle %0d: end item after %0d tiles, model has %0d", head.id, head.got_count,
               head.exp_count);
        errors++;
      end
      if (t.slot !== head.rec.slot) begin
        $error("triangle %0d: end item slot %0d, expected %0d", head.id, t.slot, head.rec.slot);
        errors++;
      end
      ends_out++;
    end else if (t.kind === CarItemPrim) begin
      errors += head.check_tile(t);
      tiles_out++;
      if (!t.last) return;
      if (head.got_count != head.exp_count) begin
        $error("triangle %0d: last after %0d tiles, model has %0d", head.id, head.got_count,
               head.exp_count);
        errors++;
      end
    end else begin
      $error("triangle %0d: unexpected item kind %0d", head.id, t.kind);
      errors++;
    end
    head.pick_sample_tiles(SampleTiles, picked);
    foreach (picked[n]) begin
      errors += head.sample_check(picked[n] % KeyRow, picked[n] / KeyRow);
    end
    errors += head.model_errors;
    tris_done++;
    void'(exp_q.pop_front());
  endtask

  // STIMULUS
  function automatic void random_pattern(coarse_tri t);
    t.msaa4x = $urandom_range(1);
    for (int s = 0; s < 4; s++) begin
      t.pat_x[s] = int'($urandom_range(255));
      t.pat_y[s] = int'($urandom_range(255));
    end
    if ($urandom_range(3) == 0) begin
      t.pat_x = '{96, 224, 32, 160};
      t.pat_y = '{32, 96, 160, 224};
    end
  endfunction

  function automatic void random_w(coarse_tri t);
    for (int i = 0; i < 3; i++) begin
      unique case ($urandom_range(3))
        0: t.w[i] = 40'h80_0000_0000 | {8'($urandom), 32'($urandom)};
        1: t.w[i] = 40'(1 + $urandom_range(1000));
        2: t.w[i] = 40'hff_ffff_ffff;
        default: t.w[i] = {8'($urandom), 32'($urandom)};
      endcase
    end
  endfunction

  function automatic void full_clip(coarse_tri t);
    t.clip_x0 = 0;
    t.clip_y0 = 0;
    t.clip_x1 = 16383;
    t.clip_y1 = 16383;
  endfunction

  function automatic void random_clip(coarse_tri t, int max_size);
    int w;
    int h;
    w = 1 + int'($urandom_range(max_size - 1));
    h = 1 + int'($urandom_range(max_size - 1));
    t.clip_x0 = int'($urandom_range(32767 - w));
    t.clip_y0 = int'($urandom_range(32767 - h));
    if ($urandom_range(1)) t.clip_x0 = int'($urandom_range(16383 - w));
    t.clip_x1 = t.clip_x0 + w - 1;
    t.clip_y1 = t.clip_y0 + h - 1;
  endfunction

  function automatic longint clamp_band(longint v);
    if (v < -(longint'(1) <<< 23)) return -(longint'(1) <<< 23);
    if (v > (longint'(1) <<< 23) - 1) return (longint'(1) <<< 23) - 1;
    return v;
  endfunction

  function automatic longint near(longint center, int spread);
    return clamp_band(center + longint'($urandom_range(2 * spread)) - spread);
  endfunction

  // Kinds: 0 small, 1 sliver, 2 larger than the clip, 3 one tile, 4 medium, 5 on the sample grid,
  // 6 spanning the guard band
  function automatic coarse_tri make_tri(int kind);
    coarse_tri t;
    forever begin
      longint cx;
      longint cy;
      t = new(next_id);
      t.slot = int'($urandom_range(31));
      t.nuv = int'($urandom_range(2));
      random_pattern(t);
      random_w(t);
      unique case (kind)
        0, 4: begin
          int spread = (kind == 0) ? 24 * 256 : 200 * 256;
          random_clip(t, ($urandom_range(1)) ? 16384 : 400);
          cx = longint'(t.clip_x0 + $urandom_range(t.clip_x1 - t.clip_x0)) * 256;
          cy = longint'(t.clip_y0 + $urandom_range(t.clip_y1 - t.clip_y0)) * 256;
          for (int i = 0; i < 3; i++) begin
            t.vx[i] = near(cx, spread);
            t.vy[i] = near(cy, spread);
          end
        end
        1: begin
          longint dx;
          longint dy;
          longint f;
          random_clip(t, ($urandom_range(1)) ? 16384 : 2000);
          cx = longint'(t.clip_x0 + $urandom_range(t.clip_x1 - t.clip_x0)) * 256;
          cy = longint'(t.clip_y0 + $urandom_range(t.clip_y1 - t.clip_y0)) * 256;
          dx = longint'($urandom_range(2 * 3000 * 256)) - 3000 * 256;
          dy = longint'($urandom_range(2 * 3000 * 256)) - 3000 * 256;
          if ($urandom_range(3) == 0) dy = longint'($urandom_range(6)) - 3;
          if ($urandom_range(3) == 0) dx = longint'($urandom_range(6)) - 3;
          f = longint'($urandom_range(1024));
          t.vx[0] = clamp_band(cx - dx / 2);
          t.vy[0] = clamp_band(cy - dy / 2);
          t.vx[1] = clamp_band(cx + dx / 2);
          t.vy[1] = clamp_band(cy + dy / 2);
          t.vx[2] = near(t.vx[0] + dx * f / 1024, 160);
          t.vy[2] = near(t.vy[0] + dy * f / 1024, 160);
        end
        2: begin
          random_clip(t, 520);
          cx = longint'(t.clip_x0 + t.clip_x1) * 128;
          cy = longint'(t.clip_y0 + t.clip_y1) * 128;
          for (int i = 0; i < 3; i++) begin
            t.vx[i] = near(cx, 4000 * 256);
            t.vy[i] = near(cy, 4000 * 256);
          end
        end
        6: begin
          random_clip(t, 520);
          for (int i = 0; i < 3; i++) begin
            t.vx[i] = clamp_band(longint'($urandom_range(65535 * 256)) - 32768 * 256);
            t.vy[i] = clamp_band(longint'($urandom_range(65535 * 256)) - 32768 * 256);
          end
        end
        5: begin
          random_clip(t, ($urandom_range(1)) ? 16384 : 64);
          cx = longint'(t.clip_x0 + $urandom_range(t.clip_x1 - t.clip_x0));
          cy = longint'(t.clip_y0 + $urandom_range(t.clip_y1 - t.clip_y0));
          for (int i = 0; i < 3; i++) begin
            int s = int'($urandom_range(3));
            t.vx[i] = (cx + longint'($urandom_range(24)) - 12) * 256 +
                (t.msaa4x ? t.pat_x[s] : 128);
            t.vy[i] = (cy + longint'($urandom_range(24)) - 12) * 256 +
                (t.msaa4x ? t.pat_y[s] : 128);
          end
          if ($urandom_range(1)) t.vx[1] = t.vx[0];
          if ($urandom_range(1)) t.vy[2] = t.vy[1];
        end
        default: begin
          int tx;
          int ty;
          full_clip(t);
          tx = int'($urandom_range(2047));
          ty = int'($urandom_range(2047));
          for (int i = 0; i < 3; i++) begin
            t.vx[i] = longint'(tx) * 2048 + $urandom_range(2047);
            t.vy[i] = longint'(ty) * 2048 + $urandom_range(2047);
          end
        end
      endcase
      if (t.setup()) break;
    end
    next_id++;
    t.compute_expected();
    return t;
  endfunction

  function automatic coarse_tri make_token();
    coarse_tri t;
    t = new(next_id);
    next_id++;
    t.make_token(int'($urandom_range(31)));
    return t;
  endfunction

  function automatic coarse_tri make_fixed(longint x[3], longint y[3], int clip_max);
    coarse_tri t;
    t = new(next_id);
    next_id++;
    t.slot = 3;
    t.nuv = 0;
    t.msaa4x = 0;
    t.pat_x = '{96, 224, 32, 160};
    t.pat_y = '{32, 96, 160, 224};
    random_w(t);
    t.clip_x0 = 0;
    t.clip_y0 = 0;
    t.clip_x1 = clip_max;
    t.clip_y1 = clip_max;
    for (int i = 0; i < 3; i++) begin
      t.vx[i] = x[i] * 256;
      t.vy[i] = y[i] * 256;
    end
    if (!t.setup()) begin
      $fatal(1, "fixed triangle culled by the model");
    end
    t.compute_expected();
    return t;
  endfunction

  task automatic push(coarse_tri t);
    stim_q.push_back(t);
    exp_q.push_back(t);
  endtask

  task automatic drain();
    do begin
      @(posedge clk_i);
    end while (stim_q.size() != 0 || exp_q.size() != 0 || busy || tri_valid);
    repeat (4) @(posedge clk_i);
  endtask

  task automatic start_phase(int gap, int ready);
    gap_max = gap;
    ready_pct = ready;
    phase_first_in = -1;
    phase_last_out = -1;
    phase_in = 0;
  endtask

  // Cycles from the first input taken to the last output taken
  function automatic longint phase_cycles();
    return phase_last_out - phase_first_in + 1;
  endfunction

  task automatic bound_case(string name, longint x[3], longint y[3], int clip_max);
    coarse_tri t;
    int        worst;
    int        first_row;
    int        empty_rows;
    t = make_fixed(x, y, clip_max);
    row_visits.delete();
    start_phase(0, 100);
    probe_en = 1;
    push(t);
    drain();
    probe_en = 0;
    worst = 0;
    empty_rows = 0;
    first_row = row_visits.exists(t.ty0) ? row_visits[t.ty0] : 0;
    for (int ty = t.ty0 + 1; ty <= t.ty1; ty++) begin
      int visits = row_visits.exists(ty) ? row_visits[ty] : 0;
      if (!t.row_empty[ty]) continue;
      empty_rows++;
      if (visits > worst) worst = visits;
      if (visits > RowLimit) begin
        $error("%s: empty row %0d took %0d cycles, limit %0d", name, ty, visits, RowLimit);
        errors++;
      end
      if (visits == 0) begin
        $error("%s: row %0d was never visited", name, ty);
        errors++;
      end
    end
    $display("cycles: %s: %0d cycles for %0d tile rows (%0d sent tiles), first row %0d, %0d empty rows after it, worst %0d cycles each",
             name, phase_cycles(), t.ty1 - t.ty0 + 1, t.exp_count, first_row, empty_rows, worst);
  endtask

  // TEST SEQUENCE
  initial begin
    int     seed;
    longint x[3];
    longint y[3];
    int     count;
    longint rate_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tile_ready = 1'b1;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    // Random mix with random gaps and backpressure
    start_phase(3, 70);
    count = 0;
    for (int n = 0; n < 400; n++) begin
      automatic int pick = int'($urandom_range(99));
      if (pick < 10) push(make_token());
      else if (pick < 35) push(make_tri(0));
      else if (pick < 55) push(make_tri(1));
      else if (pick < 65) push(make_tri(2));
      else if (pick < 75) push(make_tri(3));
      else if (pick < 88) push(make_tri(5));
      else if (pick < 94) push(make_tri(6));
      else push(make_tri(4));
    end
    drain();
    $display("cycles: random mix: %0d items in %0d cycles, %0d tiles, %0d end items, %0d tokens",
             phase_in, phase_cycles(), tiles_out, ends_out, tokens_out);

    // Heavy backpressure, back-to-back input
    start_phase(0, 25);
    for (int n = 0; n < 150; n++) begin
      automatic int pick = int'($urandom_range(99));
      if (pick < 15) push(make_token());
      else if (pick < 60) push(make_tri(3));
      else if (pick < 80) push(make_tri(5));
      else push(make_tri(0));
    end
    drain();
    $display("cycles: backpressure: %0d items in %0d cycles", phase_in, phase_cycles());

    // One-tile triangles at full rate
    start_phase(0, 100);
    for (int n = 0; n < RateCount; n++) push(make_tri(3));
    drain();
    rate_cycles = phase_cycles();
    $display("cycles: one-tile triangles: %0d in %0d cycles, %0.2f cycles each", RateCount,
             rate_cycles, real'(rate_cycles) / RateCount);
    if (rate_cycles > 3 * RateCount + 20) begin
      $error("one-tile triangles took %0d cycles, limit %0d", rate_cycles, 3 * RateCount + 20);
      errors++;
    end

    // Tokens at full rate
    start_phase(0, 100);
    for (int n = 0; n < RateCount; n++) push(make_token());
    drain();
    rate_cycles = phase_cycles();
    $display("cycles: tokens: %0d in %0d cycles", RateCount, rate_cycles);
    if (rate_cycles > RateCount + 20) begin
      $error("tokens took %0d cycles, limit %0d", rate_cycles, RateCount + 20);
      errors++;
    end

    // Far-corner triangles
    x = '{2100, -100, 2100};
    y = '{-100, 2100, 2100};
    bound_case("corner, clip 1023", x, y, 1023);
    x = '{-1077, 1123, -1077};
    y = '{-100, 2100, 2100};
    bound_case("mirrored corner, clip 1023", x, y, 1023);
    x = '{32767, 3, 32767};
    y = '{3, 32767, 32767};
    bound_case("corner, clip 16383", x, y, 16383);

    $display("summary: %0d triangles checked, %0d tiles, %0d end items, %0d tokens, %0d errors",
             tris_done, tiles_out, ends_out, tokens_out, errors);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
