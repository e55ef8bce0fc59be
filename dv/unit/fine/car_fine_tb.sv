module car_fine_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned StallLimit = 20000;
  localparam int unsigned MaxErrors  = 20;
  localparam longint     SampleGrid = 256;

  typedef enum int {
    EvPrim,
    EvToken,
    EvEnd
  } event_e;

  // TRIANGLE MODEL
  class Prim;
    longint      alpha[3];
    longint      beta[3];
    longint      gamma[3];
    bit          top_left[3];
    logic [39:0] w[3];
    longint      vx[3];
    longint      vy[3];
    int          clip_x0;
    int          clip_x1;
    int          clip_y0;
    int          clip_y1;
    bit          msaa4x;
    int          sx[4];
    int          sy[4];
    int          slot;
    int          nuv;

    // Returns zero for a triangle of zero area.
    function bit setup(longint x0, longint y0, longint x1, longint y1, longint x2, longint y2);
      longint area2;
      vx[0] = x0;
      vy[0] = y0;
      vx[1] = x1;
      vy[1] = y1;
      vx[2] = x2;
      vy[2] = y2;
      area2 = edge_setup(vx, vy, alpha, beta, gamma);
      if (area2 == 0) return 0;
      if (area2 < 0) edge_flip(alpha, beta, gamma);
      for (int i = 0; i < 3; i++) top_left[i] = (alpha[i] > 0) || (alpha[i] == 0 && beta[i] > 0);
      return 1;
    endfunction

    function longint edge_at(int i, longint x, longint y);
      return alpha[i] * x + beta[i] * y + gamma[i];
    endfunction

    function bit covers(longint x, longint y);
      for (int i = 0; i < 3; i++) begin
        longint e = edge_at(i, x, y);
        if (e < 0 || (e == 0 && !top_left[i])) return 0;
      end
      return 1;
    endfunction

    function bit in_clip(int px, int py);
      return px >= clip_x0 && px <= clip_x1 && py >= clip_y0 && py <= clip_y1;
    endfunction

    function int off_x(int s);
      return msaa4x ? sx[s] : 128;
    endfunction

    function int off_y(int s);
      return msaa4x ? sy[s] : 128;
    endfunction

    // Coverage of absolute quad (qx, qy), bit 4p+s
    function logic [15:0] quad_cov(int qx, int qy);
      logic [15:0] cov = '0;
      for (int p = 0; p < 4; p++) begin
        int px = 2 * qx + p % 2;
        int py = 2 * qy + p / 2;
        if (!in_clip(px, py)) continue;
        for (int s = 0; s < (msaa4x ? 4 : 1); s++) begin
          if (covers(SampleGrid * px + off_x(s), SampleGrid * py + off_y(s))) cov[4*p+s] = 1'b1;
        end
      end
      return cov;
    endfunction

    // Every sample of the tile passes every edge, clip ignored
    function bit tile_inside(int tx, int ty);
      for (int py = 8 * ty; py < 8 * ty + 8; py++) begin
        for (int px = 8 * tx; px < 8 * tx + 8; px++) begin
          for (int s = 0; s < (msaa4x ? 4 : 1); s++) begin
            if (!covers(SampleGrid * px + off_x(s), SampleGrid * py + off_y(s))) return 0;
          end
        end
      end
      return 1;
    endfunction
  endclass

  // DUT
  logic      clk;
  logic      rst_n;
  logic      tile_valid;
  logic      tile_ready;
  car_tile_t tile;
  logic      quad_valid;
  logic      quad_ready;
  car_quad_t quad;
  logic      busy;

  car_fine u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .tile_valid_i (tile_valid),
    .tile_ready_o (tile_ready),
    .tile_i       (tile),
    .quad_valid_o (quad_valid),
    .quad_ready_i (quad_ready),
    .quad_o       (quad),
    .busy_o       (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS AND EXPECTED ITEMS
  car_tile_t   stim_q[$];
  int          stim_pos;
  event_e      ev_kind[$];
  int          ev_slot[$];
  int          ev_prim[$];
  int          ev_pos;
  car_quad_t   exp_quad[longint];
  int          exp_left[int];
  int          prim_group[int];
  int          group_count[longint];
  longint      must_once[$];
  int          prims;
  int          next_slot;
  int          errors;
  longint      cycle;
  longint      last_progress;
  int          gap_pct;
  int          stall_pct;
  bit          passed;

  // Statistics
  int          n_quads;
  int          n_tokens;
  int          n_ends;
  int          n_tiles;
  int          n_accept;
  int          n_partial_eval;
  int          n_stalls;

  // Rate measurement
  bit          measure;
  longint      first_fire;
  longint      last_fire;
  int          measured;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic logic signed [127:0] wide_mul(logic [39:0] w, longint v);
    logic signed [127:0] a;
    logic signed [127:0] b;
    a = {88'b0, w};
    b = v;
    return a * b;
  endfunction

  function automatic longint key_of(int prim, int qx, int qy);
    return (longint'(prim) << 32) | (longint'(qy) << 16) | longint'(qx);
  endfunction

  function automatic longint sample_key(int group, longint x, longint y, int s);
    longint px = x >>> 8;
    longint py = y >>> 8;
    return (longint'(group) << 34) | (py << 17) | (px << 2) | longint'(s);
  endfunction

  function automatic car_quad_t model_quad(Prim p, int qx, int qy, logic [15:0] cov);
    car_quad_t q = '0;
    q.kind     = CarItemPrim;
    q.slot     = car_slot_t'(p.slot);
    q.nuv      = 2'(p.nuv);
    q.quad_x   = car_quad_coord_t'(qx);
    q.quad_y   = car_quad_coord_t'(qy);
    q.coverage = cov;
    for (int px = 0; px < 4; px++) begin
      logic [3:0] nib = cov[4*px+:4];
      q.eval[px] = CarPixelCenter;
      if (p.msaa4x && nib != 4'h0 && nib != 4'hf) begin
        for (int s = 3; s >= 0; s--) begin
          if (nib[s]) begin
            q.eval[px].x = 8'(p.sx[s]);
            q.eval[px].y = 8'(p.sy[s]);
          end
        end
      end
    end
    for (int i = 0; i < 3; i++) begin
      longint e = p.edge_at(i, 512 * longint'(qx), 512 * longint'(qy));
      logic signed [127:0] a = wide_mul(p.w[i], e);
      q.e[i]    = e[CarEdgeW-1:0];
      q.ahat[i] = a[CarAhatW-1:0];
    end
    return q;
  endfunction

  function automatic void random_weights(Prim p);
    int big = $urandom_range(2);
    for (int i = 0; i < 3; i++) begin
      p.w[i] = {$urandom(), $urandom()} >> ($urandom_range(3) == 0 ? $urandom_range(30) : 0);
      if (i == big) p.w[i][39] = 1'b1;
    end
  endfunction

  function automatic void random_pattern(Prim p, bit msaa4x);
    p.msaa4x = msaa4x;
    for (int s = 0; s < 4; s++) begin
      p.sx[s] = CarPatternDefault[s].x;
      p.sy[s] = CarPatternDefault[s].y;
    end
    if (msaa4x && $urandom_range(1) == 1) begin
      for (int s = 0; s < 4; s++) begin
        p.sx[s] = $urandom_range(255);
        p.sy[s] = $urandom_range(255);
      end
    end
  endfunction

  function automatic void push_event(event_e kind, int slot, int prim);
    ev_kind.push_back(kind);
    ev_slot.push_back(slot);
    ev_prim.push_back(prim);
  endfunction

  function automatic car_quad_t token_item();
    car_quad_t q = '0;
    q.kind = CarItemToken;
    return q;
  endfunction

  function automatic void add_token();
    car_tile_t t = '0;
    t.kind = CarItemToken;
    stim_q.push_back(t);
    push_event(EvToken, 0, -1);
  endfunction

  function automatic void add_end();
    car_tile_t t = '0;
    t.kind = CarItemEnd;
    t.slot = car_slot_t'(next_slot);
    stim_q.push_back(t);
    push_event(EvEnd, next_slot, -1);
    next_slot = (next_slot + 1) % 32;
  endfunction

  function automatic car_tile_t make_tile(Prim p, int tx, int ty, bit last, logic [15:0] mask,
                                          bit accept);
    car_tile_t t = '0;
    t.kind      = CarItemPrim;
    t.slot      = car_slot_t'(p.slot);
    t.last      = last;
    t.accept    = accept;
    t.quad_mask = mask;
    t.tile_x    = car_tile_coord_t'(tx);
    t.tile_y    = car_tile_coord_t'(ty);
    for (int i = 0; i < 3; i++) begin
      longint e = p.edge_at(i, 2048 * longint'(tx), 2048 * longint'(ty));
      logic signed [127:0] a  = wide_mul(p.w[i], e);
      logic signed [127:0] wa = wide_mul(p.w[i], p.alpha[i]);
      logic signed [127:0] wb = wide_mul(p.w[i], p.beta[i]);
      t.e[i]        = e[CarEdgeW-1:0];
      t.ahat[i]     = a[CarAhatW-1:0];
      t.alpha[i]    = p.alpha[i][CarAbW-1:0];
      t.beta[i]     = p.beta[i][CarAbW-1:0];
      t.walpha[i]   = wa[CarWabW-1:0];
      t.wbeta[i]    = wb[CarWabW-1:0];
      t.top_left[i] = p.top_left[i];
    end
    t.clip.x0 = car_pix_t'(p.clip_x0);
    t.clip.x1 = car_pix_t'(p.clip_x1);
    t.clip.y0 = car_pix_t'(p.clip_y0);
    t.clip.y1 = car_pix_t'(p.clip_y1);
    t.msaa4x  = p.msaa4x;
    for (int s = 0; s < 4; s++) begin
      t.pattern[s].x = 8'(p.sx[s]);
      t.pattern[s].y = 8'(p.sy[s]);
    end
    t.nuv = 2'(p.nuv);
    return t;
  endfunction

  // Sends every tile of the clipped box, or an end item when the box is empty. The mask is all
  // ones or the exact set plus random extra quads. Accept is set only on a tile whose samples
  // all pass, and not always there.
  function automatic void add_prim(Prim p, int group, bit full_mask = 0);
    longint minx = p.vx[0];
    longint maxx = p.vx[0];
    longint miny = p.vy[0];
    longint maxy = p.vy[0];
    int     bx0;
    int     bx1;
    int     by0;
    int     by1;
    int     prim = prims++;
    int     count = 0;

    p.slot    = next_slot;
    next_slot = (next_slot + 1) % 32;
    for (int i = 1; i < 3; i++) begin
      if (p.vx[i] < minx) minx = p.vx[i];
      if (p.vx[i] > maxx) maxx = p.vx[i];
      if (p.vy[i] < miny) miny = p.vy[i];
      if (p.vy[i] > maxy) maxy = p.vy[i];
    end
    bx0 = (minx >>> 8) > p.clip_x0 ? int'(minx >>> 8) : p.clip_x0;
    bx1 = (maxx >>> 8) < p.clip_x1 ? int'(maxx >>> 8) : p.clip_x1;
    by0 = (miny >>> 8) > p.clip_y0 ? int'(miny >>> 8) : p.clip_y0;
    by1 = (maxy >>> 8) < p.clip_y1 ? int'(maxy >>> 8) : p.clip_y1;
    if (group >= 0) prim_group[prim] = group;
    push_event(EvPrim, p.slot, prim);

    if (bx0 > bx1 || by0 > by1) begin
      car_tile_t t = '0;
      t.kind = CarItemEnd;
      t.slot = car_slot_t'(p.slot);
      stim_q.push_back(t);
      exp_left[prim] = 0;
      return;
    end

    for (int ty = by0 / 8; ty <= by1 / 8; ty++) begin
      for (int tx = bx0 / 8; tx <= bx1 / 8; tx++) begin
        logic [15:0] mask = '0;
        logic [15:0] cov[16];
        bit          accept;
        for (int q = 0; q < 16; q++) begin
          cov[q] = p.quad_cov(4 * tx + q % 4, 4 * ty + q / 4);
          if (cov[q] != '0 || $urandom_range(7) == 0) mask[q] = 1'b1;
        end
        if (full_mask || $urandom_range(9) < 3) mask = '1;
        accept = p.tile_inside(tx, ty) && $urandom_range(3) != 0;
        n_tiles++;
        if (accept) n_accept++;
        stim_q.push_back(make_tile(p, tx, ty, ty == by1 / 8 && tx == bx1 / 8, mask, accept));
        for (int q = 0; q < 16; q++) begin
          if (mask[q] && cov[q] != '0) begin
            exp_quad[key_of(prim, 4 * tx + q % 4, 4 * ty + q / 4)] =
                model_quad(p, 4 * tx + q % 4, 4 * ty + q / 4, cov[q]);
            count++;
          end
        end
      end
    end
    exp_left[prim] = count;
  endfunction

  function automatic void full_clip(Prim p);
    p.clip_x0 = 0;
    p.clip_x1 = 32767;
    p.clip_y0 = 0;
    p.clip_y1 = 32767;
  endfunction

  // A triangle of a group with the modes of base, random weights, no clip and up to two uv sets
  function automatic void add_group_prim(Prim p, Prim base, int group);
    p.msaa4x = base.msaa4x;
    p.sx     = base.sx;
    p.sy     = base.sy;
    random_weights(p);
    full_clip(p);
    p.nuv = $urandom_range(2);
    add_prim(p, group);
  endfunction

  // RATE TRIANGLES
  // A large triangle clipped to four tiles that it covers fully, modes alternating.
  function automatic void add_rate_prims(int count);
    for (int n = 0; n < count; n++) begin
      Prim    p = new();
      int     tx = $urandom_range(4000);
      int     ty = $urandom_range(4000);
      longint x0 = 2048 * longint'(tx);
      longint y0 = 2048 * longint'(ty);
      void'(p.setup(x0 - 1024, y0 - 1024, x0 + 12288, y0 - 1024, x0 - 1024, y0 + 12288));
      random_weights(p);
      random_pattern(p, n % 2 == 1);
      p.clip_x0 = 8 * tx;
      p.clip_x1 = 8 * tx + 15;
      p.clip_y0 = 8 * ty;
      p.clip_y1 = 8 * ty + 15;
      p.nuv = $urandom_range(2);
      add_prim(p, -1, 1);
    end
  endfunction

  // A random pattern in base and a point on one of its sample positions
  function automatic void random_sample_point(Prim base, bit msaa4x, output int s, output longint x,
                                              output longint y);
    random_pattern(base, msaa4x);
    s = msaa4x ? $urandom_range(3) : 0;
    x = SampleGrid * (64 + $urandom_range(30000)) + base.off_x(s);
    y = SampleGrid * (64 + $urandom_range(30000)) + base.off_y(s);
  endfunction

  // SHARED VERTEX FAN
  // A closed fan around a sample position. Each spoke passes through further sample positions.
  function automatic void add_fan(int group);
    int     dirs[4][8][2] = '{
      '{'{1, 0}, '{1, 1}, '{0, 1}, '{-1, 1}, '{-1, 0}, '{-1, -1}, '{0, -1}, '{1, -1}},
      '{'{1, 0}, '{0, 1}, '{-1, 0}, '{0, -1}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{1, 1}, '{-1, 1}, '{-1, -1}, '{1, -1}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{2, 1}, '{-1, 2}, '{-2, -1}, '{1, -2}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}}};
    int     shape = $urandom_range(3);
    int     spokes = shape == 0 ? 8 : 4;
    bit     msaa4x = $urandom_range(1);
    Prim    base = new();
    int     s;
    int     len[8];
    longint vx;
    longint vy;

    random_sample_point(base, msaa4x, s, vx, vy);
    for (int i = 0; i < spokes; i++) len[i] = 1 + $urandom_range(5);

    for (int i = 0; i < spokes; i++) begin
      int  j = (i + 1) % spokes;
      Prim p = new();
      void'(p.setup(vx, vy, vx + SampleGrid * len[i] * dirs[shape][i][0],
                    vy + SampleGrid * len[i] * dirs[shape][i][1],
                    vx + SampleGrid * len[j] * dirs[shape][j][0],
                    vy + SampleGrid * len[j] * dirs[shape][j][1]));
      add_group_prim(p, base, group);
    end

    must_once.push_back(sample_key(group, vx, vy, s));
    for (int i = 0; i < spokes; i++) begin
      for (int t = 1; t < len[i]; t++) begin
        must_once.push_back(sample_key(group, vx + SampleGrid * t * dirs[shape][i][0],
                                       vy + SampleGrid * t * dirs[shape][i][1], s));
      end
    end
  endfunction

  // SLIVER PAIR
  // Two triangles one subpixel wide at their base, on either side of a shared edge that runs
  // through sample positions.
  function automatic void add_sliver_pair(int group);
    int     dirs[4][2] = '{'{0, 1}, '{1, 0}, '{1, 1}, '{2, 1}};
    int     side[4][2] = '{'{1, 0}, '{0, 1}, '{1, 0}, '{0, 1}};
    int     d = $urandom_range(3);
    int     len = 2 + $urandom_range(24);
    bit     msaa4x = $urandom_range(1);
    bit     at_end = $urandom_range(1);
    Prim    base = new();
    int     s;
    longint ax;
    longint ay;
    longint bx;
    longint by;
    longint cx;
    longint cy;

    random_sample_point(base, msaa4x, s, ax, ay);
    bx = ax + SampleGrid * len * dirs[d][0];
    by = ay + SampleGrid * len * dirs[d][1];
    cx = at_end ? bx : ax;
    cy = at_end ? by : ay;

    for (int n = 0; n < 2; n++) begin
      Prim p = new();
      int  sign = n == 0 ? 1 : -1;
      void'(p.setup(ax, ay, bx, by, cx + sign * side[d][0], cy + sign * side[d][1]));
      add_group_prim(p, base, group);
    end

    for (int t = 1; t < len; t++) begin
      must_once.push_back(sample_key(group, ax + SampleGrid * t * dirs[d][0],
                                     ay + SampleGrid * t * dirs[d][1], s));
    end
  endfunction

  // RANDOM TRIANGLE
  function automatic void add_random_prim();
    Prim    p = new();
    int     size_class = $urandom_range(9);
    int     span = size_class < 4 ? 1024 : (size_class < 8 ? 6144 : 24576);
    bit     lattice = $urandom_range(3) == 0;
    bit     far = $urandom_range(7) == 0;
    longint cx;
    longint cy;
    longint x[3];
    longint y[3];
    int     clip_w;
    int     clip_h;

    cx = far ? SampleGrid * (32767 - $urandom_range(40)) : SampleGrid * (40 + $urandom_range(32600));
    cy = far ? SampleGrid * (32767 - $urandom_range(40)) : SampleGrid * (40 + $urandom_range(32600));
    random_pattern(p, $urandom_range(1));
    do begin
      for (int i = 0; i < 3; i++) begin
        x[i] = cx + $urandom_range(span) - span / 2;
        y[i] = cy + $urandom_range(span) - span / 2;
        if (lattice) begin
          int s = p.msaa4x ? $urandom_range(3) : 0;
          x[i] = SampleGrid * (x[i] >>> 8) + p.off_x(s);
          y[i] = SampleGrid * (y[i] >>> 8) + p.off_y(s);
        end
      end
    end while (!p.setup(x[0], y[0], x[1], y[1], x[2], y[2]));
    random_weights(p);
    p.nuv = $urandom_range(2);

    // Clip: whole screen, or a random rectangle near the triangle
    full_clip(p);
    if ($urandom_range(1) == 1) begin
      clip_w    = $urandom_range(span / 256 + 8);
      clip_h    = $urandom_range(span / 256 + 8);
      p.clip_x0 = int'(cx >>> 8) - span / 512 - 4 + $urandom_range(span / 256 + 8);
      p.clip_y0 = int'(cy >>> 8) - span / 512 - 4 + $urandom_range(span / 256 + 8);
      if (p.clip_x0 < 0) p.clip_x0 = 0;
      if (p.clip_y0 < 0) p.clip_y0 = 0;
      p.clip_x1 = p.clip_x0 + clip_w > 32767 ? 32767 : p.clip_x0 + clip_w;
      p.clip_y1 = p.clip_y0 + clip_h > 32767 ? 32767 : p.clip_y0 + clip_h;
    end
    add_prim(p, -1);
  endfunction

  // DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tile_valid <= 1'b0;
      tile       <= '0;
    end else begin
      if (tile_valid && tile_ready) begin
        stim_pos++;
        last_progress = cycle;
      end
      if (!tile_valid || tile_ready) begin
        if (stim_pos < stim_q.size() && $urandom_range(99) >= gap_pct) begin
          tile_valid <= 1'b1;
          tile       <= stim_q[stim_pos];
        end else begin
          tile_valid <= 1'b0;
          tile       <= '0;
        end
      end
    end
  end

  // MONITOR
  car_quad_t held;
  bit        stalled;

  task automatic check_item(car_quad_t got);
    event_e    kind;
    int        prim;
    car_quad_t want;
    car_quad_t cmp;
    longint    key;

    if (ev_pos >= ev_kind.size()) begin
      fail($sformatf("unexpected item of kind %0d", got.kind));
      return;
    end
    kind = ev_kind[ev_pos];
    prim = ev_prim[ev_pos];

    case (got.kind)
      CarItemToken: begin
        n_tokens++;
        if (kind != EvToken) fail("token out of order");
        else if (got != token_item()) fail("token with non-zero fields");
        ev_pos++;
      end
      CarItemEnd: begin
        n_ends++;
        if (kind == EvToken) fail("end item where a token was expected");
        else if (kind == EvPrim && exp_left[prim] != 0)
          fail($sformatf("end item for primitive %0d, which has %0d quads", prim, exp_left[prim]));
        else if (got.slot != car_slot_t'(ev_slot[ev_pos])) fail("end item with the wrong slot");
        else if (got.last || got.coverage != '0 || got.e != '0 || got.ahat != '0)
          fail("end item with non-zero fields");
        ev_pos++;
      end
      CarItemPrim: begin
        n_quads++;
        if (kind != EvPrim) begin
          fail("quad where a token or end item was expected");
          return;
        end
        key = key_of(prim, int'(got.quad_x), int'(got.quad_y));
        if (!exp_quad.exists(key)) begin
          fail($sformatf("unexpected or repeated quad (%0d, %0d) of primitive %0d",
                         got.quad_x, got.quad_y, prim));
          return;
        end
        want = exp_quad[key];
        cmp = got;
        cmp.last = 1'b0;
        if (cmp != want) begin
          fail($sformatf("quad (%0d, %0d) of primitive %0d differs", got.quad_x, got.quad_y,
                         prim));
          $display("  got  cov %h eval %h slot %0d nuv %0d", got.coverage, got.eval, got.slot,
                   got.nuv);
          $display("  want cov %h eval %h slot %0d nuv %0d", want.coverage, want.eval,
                   want.slot, want.nuv);
          for (int i = 0; i < 3; i++) begin
            $display("  edge %0d got e %h ahat %h, want e %h ahat %h", i, got.e[i], got.ahat[i],
                     want.e[i], want.ahat[i]);
          end
        end
        for (int p = 0; p < 4; p++) begin
          if (got.eval[p] != CarPixelCenter) n_partial_eval++;
        end
        exp_quad.delete(key);
        exp_left[prim]--;
        if (prim_group.exists(prim)) begin
          for (int b = 0; b < 16; b++) begin
            if (got.coverage[b]) begin
              longint px = 2 * longint'(got.quad_x) + (b / 4) % 2;
              longint py = 2 * longint'(got.quad_y) + b / 8;
              longint k = sample_key(prim_group[prim], SampleGrid * px, SampleGrid * py, b % 4);
              if (group_count.exists(k)) group_count[k]++;
              else group_count[k] = 1;
            end
          end
        end
        if (got.last && exp_left[prim] != 0)
          fail($sformatf("last set with %0d quads of primitive %0d to come", exp_left[prim],
                         prim));
        if (!got.last && exp_left[prim] == 0)
          fail($sformatf("last quad of primitive %0d sent without last", prim));
        if (got.last) ev_pos++;
      end
      default: fail("item of reserved kind");
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_ready <= 1'b0;
      stalled    = 1'b0;
    end else begin
      if (stalled && !(quad_valid && quad == held)) fail("output changed under backpressure");
      if (quad_valid && quad_ready) begin
        last_progress = cycle;
        check_item(quad);
        if (measure) begin
          if (measured == 0) first_fire = cycle;
          last_fire = cycle;
          measured++;
        end
      end
      if (quad_valid && !quad_ready) n_stalls++;
      stalled = quad_valid && !quad_ready;
      held    = quad;
      quad_ready <= ($urandom_range(99) >= stall_pct);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > StallLimit) begin
      $fatal(1, "watchdog: no progress for %0d cycles (input %0d of %0d, item %0d of %0d)",
             StallLimit, stim_pos, stim_q.size(), ev_pos, ev_kind.size());
    end
  end

  task automatic drain();
    while (stim_pos < stim_q.size() || ev_pos < ev_kind.size() || busy) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    automatic int unsigned seed;
    automatic int          count = 300;
    automatic int          group = 0;
    automatic int          rate_prims = 8;

    // The simulator's seed applies unless +seed= overrides it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("car_fine_tb: seed %0d", seed);
    end
    void'($value$plusargs("prims=%d", count));
    $display("car_fine_tb: %0d random primitives", count);

    cycle         = 0;
    last_progress = 0;
    stim_pos      = 0;
    ev_pos        = 0;
    prims         = 0;
    next_slot     = 0;
    errors        = 0;
    measure       = 0;
    measured      = 0;
    gap_pct       = 0;
    stall_pct     = 0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!tile_ready || quad_valid || busy) fail("not idle after reset");

    // Rate: always-ready sink, no gaps at the input
    add_rate_prims(rate_prims);
    measure = 1;
    drain();
    measure = 0;
    if (measured != rate_prims * 4 * 16) begin
      fail($sformatf("rate phase sent %0d quads, expected %0d", measured, rate_prims * 64));
    end else if (last_fire - first_fire + 1 != longint'(measured)) begin
      fail($sformatf("rate phase took %0d cycles for %0d quads", last_fire - first_fire + 1,
                     measured));
    end
    $display("rate: %0d quads of %0d full tiles in %0d cycles", measured, rate_prims * 4,
             last_fire - first_fire + 1);

    // Shared edges and vertices, slivers, tokens and end items, with backpressure
    gap_pct   = 20;
    stall_pct = 30;
    for (int n = 0; n < 24; n++) begin
      if (n % 2 == 0) add_fan(group++);
      else add_sliver_pair(group++);
      if ($urandom_range(3) == 0) add_token();
    end
    drain();

    // Random triangles, backpressure changing between bursts
    for (int n = 0; n < count; n++) begin
      automatic int pick = $urandom_range(19);
      if (pick == 0) add_token();
      else if (pick == 1) add_end();
      add_random_prim();
    end
    fork
      begin
        while (stim_pos < stim_q.size()) begin
          gap_pct   = $urandom_range(2) == 0 ? 0 : $urandom_range(50);
          stall_pct = $urandom_range(2) == 0 ? 0 : $urandom_range(70);
          repeat (200) @(posedge clk);
        end
      end
    join_none
    drain();

    // Exactly-once coverage on shared edges and vertices
    foreach (group_count[k]) begin
      if (group_count[k] > 1) fail($sformatf("sample %h covered %0d times", k, group_count[k]));
    end
    foreach (must_once[i]) begin
      if (!group_count.exists(must_once[i]))
        fail($sformatf("shared sample %h not covered", must_once[i]));
    end
    if (exp_quad.size() != 0) fail($sformatf("%0d expected quads never sent", exp_quad.size()));

    $display("items: %0d tiles (%0d accepted), %0d quads, %0d tokens, %0d end items",
             n_tiles, n_accept, n_quads, n_tokens, n_ends);
    $display("checks: %0d shared samples, %0d pixels at a sample position, %0d stall cycles",
             must_once.size(), n_partial_eval, n_stalls);
    if (n_quads == 0 || n_tokens == 0 || n_ends == 0 || n_partial_eval == 0 || n_stalls == 0)
      fail("a stimulus class did not occur");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    passed = 1'b1;
    $finish;
  end

  // Printed from here so that it follows the simulator's own $finish message.
  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
