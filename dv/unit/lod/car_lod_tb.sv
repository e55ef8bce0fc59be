module car_lod_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Slots       = 4;
  localparam int unsigned RandomTrisDefault = 400;
  localparam int unsigned Watchdog    = 400000;
  localparam real         LodTol      = 1.0 / 32.0;
  localparam real         LodPassRate = 0.99;
  localparam real         LodFracUnit = 256.0;
  localparam int unsigned HugeTris    = 24;
  localparam int          DerivTopLog2 = 120;  // largest analytic operand after the offset
  localparam int          DerivLowLog2 = -90;  // smallest nonzero constant after a random extra

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic           bary_valid;
  car_bary_out_t  bary;
  logic           slot_we;
  car_slot_t      slot_idx;
  car_lod_slot_t  slot_data;
  logic           uvq_we;
  car_uvq_entry_t uvq_wdata;
  logic           slot_free;
  logic           busy;

  car_lod #(
    .Slots (Slots)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .bary_valid_i (bary_valid),
    .bary_i       (bary),
    .slot_we_i    (slot_we),
    .slot_idx_i   (slot_idx),
    .slot_i       (slot_data),
    .uvq_we_o     (uvq_we),
    .uvq_wdata_o  (uvq_wdata),
    .slot_free_o  (slot_free),
    .busy_o       (busy)
  );

  // FP32 HELPERS
  // Round to nearest even, flush results below the normal range, saturate to infinity.
  function automatic logic [31:0] to_f32(real x);
    logic [63:0] bits;
    logic        sign;
    int          exponent;
    logic [51:0] mant;
    logic [23:0] kept;
    logic        guard;
    logic        sticky;
    bits     = $realtobits(x);
    sign     = bits[63];
    exponent = int'(bits[62:52]);
    mant     = bits[51:0];
    if (exponent == 0) return {sign, 31'd0};
    if (exponent == 2047) return (mant != 0) ? 32'h7fc0_0000 : {sign, 8'hff, 23'd0};
    exponent = exponent - 1023 + 127;
    kept   = {1'b0, mant[51:29]};
    guard  = mant[28];
    sticky = |mant[27:0];
    if (guard && (sticky || kept[0])) kept = kept + 24'd1;
    if (kept[23]) begin
      kept = '0;
      exponent++;
    end
    if (exponent >= 255) return {sign, 8'hff, 23'd0};
    if (exponent <= 0) return {sign, 31'd0};
    return {sign, exponent[7:0], kept[22:0]};
  endfunction

  function automatic real from_f32(logic [31:0] f);
    int exponent;
    exponent = int'(f[30:23]);
    if (exponent == 0) return 0.0;
    if (exponent == 255) return f[31] ? -1.0e300 : 1.0e300;
    return $bitstoreal({f[31], 11'(exponent - 127 + 1023), f[22:0], 29'd0});
  endfunction

  function automatic real round32(real x);
    return from_f32(to_f32(x));
  endfunction

  function automatic real abs_r(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real pow2(int e);
    real r;
    r = 1.0;
    if (e >= 0) repeat (e) r = r * 2.0;
    else repeat (-e) r = r / 2.0;
    return r;
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // TRIANGLE MODEL
  typedef struct {
    longint     x[3];          // snapped, subpixels
    longint     y[3];
    real        w[3];
    real        u[2][3];
    real        v[2][3];
    int         tex_w[2];
    int         tex_h[2];
    int         nuv;
    bit         quad_mode;
    bit         msaa4x;
    int         tag;           // 0 random, 1 floor 2^8, 2 floor 2^16, 3 tiny set beside a huge one
    int         range;
    int         tiny_set;      // tag 3: the set with differences near 2^-106
    int         deriv_exp[2];  // per set
    // derived
    longint     alpha[3];
    longint     beta[3];
    longint     gamma[3];
    longint     area2;
    bit         top_left[3];
    real        wprod[3];      // setup's truncated 40-bit products
    int         near;
  } tri_t;

  typedef struct {
    int   set;
    int   tag;
    bit   huge;
    bit   tiny;                // the tiny set of a tag 3 triangle
    bit   quad_mode;
    int   tri_id;
    int   item_cycle;
    bit   checked[4];
    bit   expect_min[4];       // fallback pixel in analytic mode
    real  u_ref[4];
    real  v_ref[4];
    real  u_tol;
    real  v_tol;
    real  lod_ref[4];
  } expect_t;

  tri_t    tris[$];
  expect_t expected[$];

  int cycle_count = 0;
  int errors = 0;
  int pending_frees = 0;
  int slot_owner[Slots];         // triangle waiting to be freed, -1 when free
  int free_order[$];             // slots of last and end items, in order
  int latency = -1;

  // Statistics, index 0 analytic and 1 quad, plus floor cases
  int lod_checked[2];
  int lod_within[2];
  int floor_checked[3];
  int floor_within[3];
  int uv_checked;
  int min_checked;
  int beats_seen;
  int frees_seen;
  int tokens_sent;
  int ends_sent;
  int fallbacks_sent;
  int nuv_seen[3];
  int lod_max_seen;
  int huge_checked;
  int huge_within;
  int deriv_exp_max;
  int deriv_exp_nonzero;
  int deriv_exp_split;           // two sets with different offsets
  int pair_checked[2];           // tag 3, index 0 the tiny set and 1 the huge set
  int pair_within[2];

  function automatic void derive(ref tri_t t);
    real prods[3];
    real largest;
    int  shift;
    t.area2 = edge_setup(t.x, t.y, t.alpha, t.beta, t.gamma);
    if (t.area2 < 0) begin
      edge_flip(t.alpha, t.beta, t.gamma);
      t.area2 = -t.area2;
    end
    for (int i = 0; i < 3; i++) begin
      t.top_left[i] = (t.alpha[i] > 0) || (t.alpha[i] == 0 && t.beta[i] > 0);
    end
    // Setup's products, aligned so the largest has its top bit at bit 39, then truncated
    largest = 0.0;
    for (int i = 0; i < 3; i++) begin
      prods[i] = t.w[(i + 1) % 3] * t.w[(i + 2) % 3];
      if (prods[i] > largest) largest = prods[i];
    end
    shift = 39;
    while (largest >= 2.0) begin
      largest = largest / 2.0;
      shift--;
    end
    while (largest < 1.0) begin
      largest = largest * 2.0;
      shift++;
    end
    for (int i = 0; i < 3; i++) begin
      real scaled;
      scaled = prods[i] * pow2(shift);
      t.wprod[i] = real'(longint'(scaled));
      if (t.wprod[i] > scaled) t.wprod[i] = t.wprod[i] - 1.0;
    end
    t.near = 0;
    for (int i = 1; i < 3; i++) begin
      if (t.w[i] < t.w[t.near]) t.near = i;
    end
  endfunction

  // Slot constants as setup computes them, in double and rounded once to FP32
  // G is stored times 2^-deriv_exp of its set, and Q is not scaled.
  function automatic car_lod_slot_t make_slot(tri_t t);
    car_lod_slot_t slot;
    int  n;
    int  j;
    int  k;
    real qx;
    real qy;
    n = t.near;
    j = (n + 1) % 3;
    k = (n + 2) % 3;
    slot = '0;
    qx = 0.0;
    qy = 0.0;
    for (int i = 0; i < 3; i++) begin
      qx += t.wprod[i] * real'(t.alpha[i]);
      qy += t.wprod[i] * real'(t.beta[i]);
    end
    slot.qx = to_f32(qx);
    slot.qy = to_f32(qy);
    slot.near = 2'(n);
    slot.deriv_quad = t.quad_mode;
    slot.nuv = 2'(t.nuv);
    for (int s = 0; s < 2; s++) begin
      real gxu;
      real gyu;
      real gxv;
      real gyv;
      real scale;
      scale = pow2(-t.deriv_exp[s]);
      gxu = 0.0;
      gyu = 0.0;
      gxv = 0.0;
      gyv = 0.0;
      for (int i = 0; i < 3; i++) begin
        gxu += t.wprod[i] * real'(t.alpha[i]) * (t.u[s][i] - t.u[s][n]);
        gyu += t.wprod[i] * real'(t.beta[i]) * (t.u[s][i] - t.u[s][n]);
        gxv += t.wprod[i] * real'(t.alpha[i]) * (t.v[s][i] - t.v[s][n]);
        gyv += t.wprod[i] * real'(t.beta[i]) * (t.v[s][i] - t.v[s][n]);
      end
      slot.set[s].un   = to_f32(t.u[s][n]);
      slot.set[s].vn   = to_f32(t.v[s][n]);
      slot.set[s].du_j = to_f32(t.u[s][j] - t.u[s][n]);
      slot.set[s].du_k = to_f32(t.u[s][k] - t.u[s][n]);
      slot.set[s].dv_j = to_f32(t.v[s][j] - t.v[s][n]);
      slot.set[s].dv_k = to_f32(t.v[s][k] - t.v[s][n]);
      slot.set[s].gx_u = to_f32(gxu * scale);
      slot.set[s].gy_u = to_f32(gyu * scale);
      slot.set[s].gx_v = to_f32(gxv * scale);
      slot.set[s].gy_v = to_f32(gyv * scale);
      slot.set[s].tex.w = 4'(t.tex_w[s]);
      slot.set[s].tex.h = 4'(t.tex_h[s]);
      slot.set[s].deriv_exp = CarDerivExpW'(t.deriv_exp[s]);
    end
    return slot;
  endfunction

  function automatic longint edge_at(tri_t t, int i, longint px, longint py);
    return t.alpha[i] * px + t.beta[i] * py + t.gamma[i];
  endfunction

  function automatic bit covered_at(tri_t t, longint px, longint py);
    for (int i = 0; i < 3; i++) begin
      longint e;
      e = edge_at(t, i, px, py);
      if (e < 0 || (e == 0 && !t.top_left[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Evaluation position of pixel (px, py) in subpixels
  function automatic void eval_position(tri_t t, int px, int py, output longint ex,
                                        output longint ey, output bit covered);
    int hits;
    int first;
    ex = 256 * longint'(px) + 128;
    ey = 256 * longint'(py) + 128;
    if (!t.msaa4x) begin
      covered = covered_at(t, ex, ey);
      return;
    end
    hits = 0;
    first = -1;
    for (int s = 0; s < CarSamples; s++) begin
      if (covered_at(t, 256 * longint'(px) + CarPatternDefault[s].x,
                     256 * longint'(py) + CarPatternDefault[s].y)) begin
        hits++;
        if (first < 0) first = s;
      end
    end
    if (hits != 0 && hits != CarSamples) begin
      ex = 256 * longint'(px) + CarPatternDefault[first].x;
      ey = 256 * longint'(py) + CarPatternDefault[first].y;
    end
    covered = covered_at(t, ex, ey);
  endfunction

  // Reference u or v of one set at a point, in double from the exact w
  function automatic real ref_coord(tri_t t, real c[3], longint ex, longint ey, bit fallback);
    real e[3];
    real b[3];
    real s;
    for (int i = 0; i < 3; i++) e[i] = real'(edge_at(t, i, ex, ey));
    s = 0.0;
    for (int i = 0; i < 3; i++) begin
      b[i] = t.w[(i + 1) % 3] * t.w[(i + 2) % 3] * e[i];
      s += b[i];
    end
    if (fallback || s <= 0.0) begin
      for (int i = 0; i < 3; i++) b[i] = e[i] / real'(t.area2);
    end else begin
      for (int i = 0; i < 3; i++) b[i] = b[i] / s;
    end
    return b[0] * c[0] + b[1] * c[1] + b[2] * c[2];
  endfunction

  // Analytic derivative per pixel from the quotient rule, with values taken relative to c[0]
  function automatic void ref_slope(tri_t t, real c[3], longint ex, longint ey, output real dx,
                                    output real dy);
    real num;
    real den;
    real num_x;
    real den_x;
    real num_y;
    real den_y;
    num = 0.0;
    den = 0.0;
    num_x = 0.0;
    den_x = 0.0;
    num_y = 0.0;
    den_y = 0.0;
    for (int i = 0; i < 3; i++) begin
      real weight;
      real rel;
      weight = t.w[(i + 1) % 3] * t.w[(i + 2) % 3];
      rel = c[i] - c[0];
      num   += weight * real'(edge_at(t, i, ex, ey)) * rel;
      den   += weight * real'(edge_at(t, i, ex, ey));
      num_x += weight * real'(t.alpha[i]) * rel;
      den_x += weight * real'(t.alpha[i]);
      num_y += weight * real'(t.beta[i]) * rel;
      den_y += weight * real'(t.beta[i]);
    end
    dx = (num_x * den - num * den_x) / (den * den) * 256.0;
    dy = (num_y * den - num * den_y) / (den * den) * 256.0;
  endfunction

  function automatic real ref_lod(real dudx, real dudy, real dvdx, real dvdy);
    real len_x;
    real len_y;
    real len;
    real lod;
    len_x = dudx * dudx + dvdx * dvdx;
    len_y = dudy * dudy + dvdy * dvdy;
    len = (len_x > len_y) ? len_x : len_y;
    if (len == 0.0) return -128.0;
    lod = 0.5 * $ln(len) / $ln(2.0);
    if (lod < -128.0) lod = -128.0;
    if (lod > 127.0 + 255.0 / 256.0) lod = 127.0 + 255.0 / 256.0;
    return lod;
  endfunction

  // DRIVER
  task automatic idle_inputs();
    bary_valid = 1'b0;
    bary = '0;
    slot_we = 1'b0;
    slot_idx = '0;
    slot_data = '0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle_count++;
    monitor();
    idle_inputs();
  endtask

  task automatic send_token();
    bary_valid = 1'b1;
    bary.kind = CarItemToken;
    bary.slot = car_slot_t'($urandom % Slots);
    bary.nuv = 2'($urandom % 3);
    bary.last = 1'($urandom);
    tokens_sent++;
    next_cycle();
  endtask

  task automatic maybe_gap();
    while (($urandom % 8) == 0) next_cycle();
    if (($urandom % 16) == 0) send_token();
  endtask

  // Per-pixel barycentrics and 1/S as bary forms them from the truncated products
  task automatic bary_pixel(tri_t t, longint ex, longint ey, bit fallback,
                            output car_fp_t b[3], output car_fp_t inv_s);
    real e[3];
    real ahat[3];
    real s;
    real inv;
    s = 0.0;
    for (int i = 0; i < 3; i++) begin
      e[i] = real'(edge_at(t, i, ex, ey));
      ahat[i] = t.wprod[i] * e[i];
      s += ahat[i];
    end
    if (fallback || s <= 0.0) begin
      inv = round32(1.0 / real'(t.area2));
      for (int i = 0; i < 3; i++) b[i] = to_f32(round32(e[i]) * inv);
      inv_s = CarFpZero;
    end else begin
      inv = round32(1.0 / round32(s));
      for (int i = 0; i < 3; i++) b[i] = to_f32(round32(ahat[i]) * inv);
      inv_s = to_f32(inv);
    end
  endtask

  task automatic send_quad(int tri_index, int slot, int qx, int qy, bit last, int fallback_rate);
    tri_t    t;
    longint  ex[4];
    longint  ey[4];
    bit      cov[4];
    bit      fallback[4];
    car_fp_t b[3];
    car_fp_t inv_s;
    t = tris[tri_index];
    for (int p = 0; p < CarPixels; p++) begin
      eval_position(t, 2 * qx + (p & 1), 2 * qy + (p >> 1), ex[p], ey[p], cov[p]);
      fallback[p] = (fallback_rate != 0) && (($urandom % 100) < fallback_rate);
    end

    bary_valid = 1'b1;
    bary.kind = CarItemPrim;
    bary.slot = car_slot_t'(slot);
    bary.last = last;
    bary.nuv = 2'(t.nuv);
    for (int p = 0; p < CarPixels; p++) begin
      bary_pixel(t, ex[p], ey[p], fallback[p], b, inv_s);
      for (int i = 0; i < 3; i++) bary.b[p][i] = b[i];
      bary.inv_s[p] = inv_s;
      if (fallback[p]) fallbacks_sent++;
    end

    for (int s = 0; s < t.nuv; s++) begin
      expect_t x;
      real     uref[4];
      real     vref[4];
      real     dudx[4];
      real     dudy[4];
      real     dvdx[4];
      real     dvdy[4];
      real     umax;
      real     vmax;
      real     uc[3];
      real     vc[3];
      uc = t.u[s];
      vc = t.v[s];
      umax = 0.0;
      vmax = 0.0;
      for (int i = 0; i < 3; i++) begin
        if (abs_r(uc[i]) > umax) umax = abs_r(uc[i]);
        if (abs_r(vc[i]) > vmax) vmax = abs_r(vc[i]);
      end
      for (int p = 0; p < CarPixels; p++) begin
        uref[p] = ref_coord(t, uc, ex[p], ey[p], fallback[p]);
        vref[p] = ref_coord(t, vc, ex[p], ey[p], fallback[p]);
      end
      for (int p = 0; p < CarPixels; p++) begin
        if (t.quad_mode) begin
          dudx[p] = uref[p | 1] - uref[p & 2];
          dvdx[p] = vref[p | 1] - vref[p & 2];
          dudy[p] = uref[p | 2] - uref[p & 1];
          dvdy[p] = vref[p | 2] - vref[p & 1];
        end else if (fallback[p]) begin
          dudx[p] = 0.0;
          dvdx[p] = 0.0;
          dudy[p] = 0.0;
          dvdy[p] = 0.0;
        end else begin
          ref_slope(t, uc, ex[p], ey[p], dudx[p], dudy[p]);
          ref_slope(t, vc, ex[p], ey[p], dvdx[p], dvdy[p]);
        end
        dudx[p] *= pow2(t.tex_w[s]);
        dudy[p] *= pow2(t.tex_w[s]);
        dvdx[p] *= pow2(t.tex_h[s]);
        dvdy[p] *= pow2(t.tex_h[s]);
        x.lod_ref[p] = ref_lod(dudx[p], dudy[p], dvdx[p], dvdy[p]);
        x.u_ref[p] = uref[p];
        x.v_ref[p] = vref[p];
        x.checked[p] = cov[p];
        x.expect_min[p] = fallback[p] && !t.quad_mode;
      end
      x.set = s;
      x.tag = t.tag;
      x.huge = t.range == 3 && !t.quad_mode;
      x.tiny = t.tag == 3 && s == t.tiny_set;
      x.quad_mode = t.quad_mode;
      x.tri_id = tri_index;
      x.item_cycle = cycle_count;
      x.u_tol = umax * pow2(-16);
      x.v_tol = vmax * pow2(-16);
      expected.push_back(x);
    end
    nuv_seen[t.nuv]++;
    if (last) begin
      pending_frees++;
      free_order.push_back(slot);
    end
    next_cycle();
    if (t.nuv == 2) next_cycle();
  endtask

  task automatic send_end(int slot);
    bary_valid = 1'b1;
    bary.kind = CarItemEnd;
    bary.slot = car_slot_t'(slot);
    bary.last = 1'($urandom);
    bary.nuv = 2'($urandom % 3);
    pending_frees++;
    free_order.push_back(slot);
    ends_sent++;
    next_cycle();
  endtask

  // One triangle: wait for its slot, write the constants, then send its quads or an end item
  task automatic send_triangle(int tri_index, int slot, bit force_end, int fallback_rate);
    tri_t t;
    int   quads_x[$];
    int   quads_y[$];
    int   x0;
    int   x1;
    int   y0;
    int   y1;
    longint ex;
    longint ey;
    bit     cov;
    int     wait_cycles;
    t = tris[tri_index];

    wait_cycles = 0;
    while (slot_owner[slot] >= 0) begin
      next_cycle();
      wait_cycles++;
      if (wait_cycles > 2000) $fatal(1, "slot %0d never freed", slot);
    end
    slot_we = 1'b1;
    slot_idx = car_slot_t'(slot);
    slot_data = make_slot(t);
    slot_owner[slot] = tri_index;
    next_cycle();

    x0 = int'(t.x[0]);
    x1 = x0;
    y0 = int'(t.y[0]);
    y1 = y0;
    for (int i = 1; i < 3; i++) begin
      if (int'(t.x[i]) < x0) x0 = int'(t.x[i]);
      if (int'(t.x[i]) > x1) x1 = int'(t.x[i]);
      if (int'(t.y[i]) < y0) y0 = int'(t.y[i]);
      if (int'(t.y[i]) > y1) y1 = int'(t.y[i]);
    end
    x0 = (x0 >>> 9) - 1;
    x1 = (x1 >>> 9) + 1;
    y0 = (y0 >>> 9) - 1;
    y1 = (y1 >>> 9) + 1;
    if (!force_end) begin
      for (int qy = y0; qy <= y1; qy++) begin
        for (int qx = x0; qx <= x1; qx++) begin
          bit any;
          any = 1'b0;
          for (int p = 0; p < CarPixels; p++) begin
            eval_position(t, 2 * qx + (p & 1), 2 * qy + (p >> 1), ex, ey, cov);
            any |= cov;
          end
          if (any) begin
            quads_x.push_back(qx);
            quads_y.push_back(qy);
          end
        end
      end
    end

    if (quads_x.size() == 0) begin
      maybe_gap();
      send_end(slot);
    end else begin
      for (int i = 0; i < quads_x.size(); i++) begin
        maybe_gap();
        send_quad(tri_index, slot, quads_x[i], quads_y[i], i == quads_x.size() - 1,
                  fallback_rate);
      end
    end
  endtask

  // MONITOR
  task automatic monitor();
    if (!rst_n) return;
    if (slot_free) begin
      frees_seen++;
      if (pending_frees == 0 || free_order.size() == 0) begin
        $error("free pulse with no last or end item outstanding");
        errors++;
      end else begin
        int slot;
        slot = free_order.pop_front();
        pending_frees--;
        slot_owner[slot] = -1;
      end
    end
    if (uvq_we) check_beat();
  endtask

  task automatic check_beat();
    expect_t      x;
    car_uv_data_t data;
    car_uv_user_t user;
    int           beat_latency;
    beats_seen++;
    data = car_uv_data_t'(uvq_wdata.data);
    user = car_uv_user_t'(uvq_wdata.user);
    if (expected.size() == 0) begin
      $error("uv beat with nothing expected");
      errors++;
      return;
    end
    x = expected.pop_front();
    beat_latency = cycle_count - x.item_cycle - x.set;
    if (latency < 0) latency = beat_latency;
    if (beat_latency != latency) begin
      $error("uv beat latency %0d, earlier beats took %0d", beat_latency, latency);
      errors++;
    end
    if (user.kind != CarBeatUv || user.set != 1'(x.set) || user.reserved != '0) begin
      $error("uv beat header: kind %0d set %0d, expected set %0d", user.kind, user.set, x.set);
      errors++;
    end
    for (int p = 0; p < CarPixels; p++) begin
      real u;
      real v;
      real lod;
      real diff;
      bit  inside_tol;
      u = from_f32(data[p].u);
      v = from_f32(data[p].v);
      lod = real'(user.lod[p]) / LodFracUnit;
      if (x.expect_min[p] && user.lod[p] != CarLodMin) begin
        $error("tri %0d set %0d pixel %0d: fallback pixel has LOD %0.5f, expected -128",
               x.tri_id, x.set, p, lod);
        errors++;
      end
      if (x.expect_min[p]) min_checked++;
      if (!x.checked[p]) continue;
      uv_checked++;
      if (abs_r(u - x.u_ref[p]) > x.u_tol || abs_r(v - x.v_ref[p]) > x.v_tol) begin
        $error("tri %0d set %0d pixel %0d: uv (%g, %g), reference (%g, %g)", x.tri_id, x.set, p,
               u, v, x.u_ref[p], x.v_ref[p]);
        errors++;
      end
      if (x.expect_min[p]) continue;
      if (user.lod[p] == CarLodMax) lod_max_seen++;
      diff = abs_r(lod - x.lod_ref[p]);
      inside_tol = diff <= LodTol;
      if (x.huge) begin
        huge_checked++;
        if (inside_tol) huge_within++;
      end
      lod_checked[x.quad_mode]++;
      if (inside_tol) lod_within[x.quad_mode]++;
      if (x.tag == 1 || x.tag == 2) begin
        floor_checked[x.tag]++;
        if (inside_tol) floor_within[x.tag]++;
      end
      if (x.tag == 3) begin
        pair_checked[!x.tiny]++;
        if (inside_tol) pair_within[!x.tiny]++;
      end
      if (!inside_tol) begin
        $display("LOD miss: tri %0d tag %0d %s set %0d pixel %0d: %0.5f, reference %0.5f",
                 x.tri_id, x.tag, x.quad_mode ? "quad" : "analytic", x.set, p, lod, x.lod_ref[p]);
      end
    end
  endtask

  // DERIVATIVE OFFSET
  function automatic int log2_ceil(real x);
    int e;
    e = 0;
    while (pow2(e) < x) e++;
    while (pow2(e - 1) >= x) e--;
    return e;
  endfunction

  function automatic int log2_floor(real x);
    return (pow2(log2_ceil(x)) > x) ? log2_ceil(x) - 1 : log2_ceil(x);
  endfunction

  // The smallest offset of set s that keeps its G, Q and delta Q at covered pixels below
  // 2^DerivTopLog2, plus a random extra half the time that leaves every nonzero constant of the set
  // above 2^DerivLowLog2. The extra goes only to a set whose largest difference is at least one,
  // because setup never gives a smaller set an offset and lod lifts such a set only at offset zero.
  function automatic int choose_deriv_exp(tri_t t, int s);
    real q_abs;
    real top;
    real low;
    real set_spread;
    int  base;
    int  room;
    q_abs = 0.0;
    set_spread = 0.0;
    top   = 0.0;
    low   = -1.0;
    for (int axis = 0; axis < 2; axis++) begin
      real q_sum;
      real q_signed;
      q_sum    = 0.0;
      q_signed = 0.0;
      for (int i = 0; i < 3; i++) begin
        real edge_coef;
        edge_coef = real'((axis == 0) ? t.alpha[i] : t.beta[i]);
        q_sum    += abs_r(t.wprod[i] * edge_coef);
        q_signed += t.wprod[i] * edge_coef;
      end
      if (q_sum > q_abs) q_abs = q_sum;
      if (q_signed != 0.0 && (low < 0.0 || abs_r(q_signed) < low)) low = abs_r(q_signed);
    end
    top = q_abs;
    begin
      for (int coord = 0; coord < 2; coord++) begin
        real c[3];
        real spread;
        c = (coord == 0) ? t.u[s] : t.v[s];
        spread = 0.0;
        for (int i = 0; i < 3; i++) begin
          if (abs_r(c[i] - c[t.near]) > spread) spread = abs_r(c[i] - c[t.near]);
        end
        if (spread > set_spread) set_spread = spread;
        if (2.0 * spread * q_abs > top) top = 2.0 * spread * q_abs;
        for (int axis = 0; axis < 2; axis++) begin
          real g_sum;
          real g_signed;
          g_sum    = 0.0;
          g_signed = 0.0;
          for (int i = 0; i < 3; i++) begin
            real term;
            term = t.wprod[i] * real'((axis == 0) ? t.alpha[i] : t.beta[i]) * (c[i] - c[t.near]);
            g_sum    += abs_r(term);
            g_signed += term;
          end
          if (g_sum > top) top = g_sum;
          if (g_signed != 0.0 && (low < 0.0 || abs_r(g_signed) < low)) low = abs_r(g_signed);
        end
      end
    end
    base = log2_ceil(top) - DerivTopLog2;
    if (base < 0) base = 0;
    room = (low > 0.0) ? log2_floor(low) - DerivLowLog2 - base : 0;
    if (room > 60) room = 60;
    if (set_spread < 1.0) room = 0;
    if (room > 0 && ($urandom % 2) == 0) base += urange(1, room);
    return base;
  endfunction

  function automatic void choose_offsets(ref tri_t t);
    for (int s = 0; s < 2; s++) t.deriv_exp[s] = choose_deriv_exp(t, s);
  endfunction

  // TRIANGLE GENERATION
  function automatic real random_w(real base, real log2_ratio, real position);
    return round32(base * $exp(position * log2_ratio * $ln(2.0)));
  endfunction

  task automatic make_random_triangle(int force_range, int force_quad);
    tri_t t;
    int   radius;
    int   center_x;
    int   center_y;
    int   ratio_log2;
    real  base;
    int   order[3];
    int   pick;
    bit   huge;
    t.w = '{1.0, 1.0, 1.0};
    do begin
      radius = (($urandom % 4) == 0) ? 16 * 256 : urange(2, 8) * 256;
      center_x = urange(40, 200) * 256;
      center_y = urange(40, 200) * 256;
      for (int i = 0; i < 3; i++) begin
        t.x[i] = center_x + urange(-radius, radius);
        t.y[i] = center_y + urange(-radius, radius);
      end
      derive(t);
    end while (t.area2 == 0);

    pick = int'($urandom % 4);
    ratio_log2 = (pick == 0) ? 0 : (pick == 1) ? 4 : (pick == 2) ? 8 : 16;
    base = 0.1 + 100.0 * urand();
    // One vertex at the smallest w, one at the largest, one between
    order[0] = int'($urandom % 3);
    order[1] = (order[0] + 1 + int'($urandom % 2)) % 3;
    order[2] = 3 - order[0] - order[1];
    t.w[order[0]] = random_w(base, real'(ratio_log2), 0.0);
    t.w[order[1]] = random_w(base, real'(ratio_log2), 1.0);
    t.w[order[2]] = random_w(base, real'(ratio_log2), urand());

    // Coordinate range: 0 ordinary, 1 large, 2 tiny, 3 huge (magnitudes from 2^64 to 2^120,
    // where G and Q need a nonzero deriv_exp)
    pick = int'($urandom % 32);
    t.range = (pick == 0) ? 1 : (pick == 1) ? 2 : (pick == 2) ? 3 : 0;
    if (force_range >= 0) t.range = force_range;
    huge = t.range != 0;
    for (int s = 0; s < 2; s++) begin
      real offset_u;
      real offset_v;
      real scale;
      offset_u = (($urandom % 4) == 0) ? real'(urange(-64, 64)) : 0.0;
      offset_v = (($urandom % 4) == 0) ? real'(urange(-64, 64)) : 0.0;
      scale = (t.range == 1) ? pow2(urange(30, 56)) :
              (t.range == 2) ? pow2(urange(-100, -60)) :
              (t.range == 3) ? pow2(urange(64, 113)) : 1.0;
      for (int i = 0; i < 3; i++) begin
        t.u[s][i] = round32(scale * (offset_u + 8.0 * (urand() - 0.5)));
        t.v[s][i] = round32(scale * (offset_v + 8.0 * (urand() - 0.5)));
      end
      t.tex_w[s] = huge ? urange(0, 15) : urange(0, 12);
      t.tex_h[s] = huge ? urange(0, 15) : urange(0, 12);
    end
    t.nuv = urange(0, 2);
    t.quad_mode = (force_quad >= 0) ? 1'(force_quad) : 1'($urandom);
    t.msaa4x = 1'($urandom);
    t.tag = 0;
    derive(t);
    choose_offsets(t);
    tris.push_back(t);
  endtask

  // One set with differences near 2^-106 beside one with u = (0, 2^127, -2^126), on a 30 to 60
  // pixel triangle with w = (1, 2^16, 2^16)
  task automatic make_tiny_beside_huge(bit quad_mode, int tiny_set);
    tri_t   t;
    longint x_base;
    longint y_base;
    x_base = longint'(urange(40, 200)) * 256;
    y_base = longint'(urange(40, 200)) * 256;
    t.x = '{x_base, x_base + urange(30 * 256, 60 * 256), x_base + urange(-8 * 256, 8 * 256)};
    t.y = '{y_base, y_base + urange(-8 * 256, 8 * 256), y_base + urange(30 * 256, 60 * 256)};
    t.w = '{1.0, 65536.0, 65536.0};
    for (int s = 0; s < 2; s++) begin
      if (s == tiny_set) begin
        t.u[s] = '{0.0, 1.375 * pow2(-106), -1.375 * pow2(-106)};
        t.v[s] = '{0.0, -1.375 * pow2(-107), 1.375 * pow2(-106)};
        t.tex_w[s] = 15;
        t.tex_h[s] = 15;
      end else begin
        t.u[s] = '{0.0, pow2(127), -pow2(126)};
        t.v[s] = '{0.0, 1.0, 2.0};
        t.tex_w[s] = urange(0, 15);
        t.tex_h[s] = urange(0, 15);
      end
    end
    t.nuv = 2;
    t.quad_mode = quad_mode;
    t.msaa4x = 1'($urandom);
    t.tag = 3;
    t.range = 0;
    t.tiny_set = tiny_set;
    derive(t);
    choose_offsets(t);
    tris.push_back(t);
  endtask

  // Floor seen in perspective, far vertex 0 at the top with w ratio 2^ratio_log2
  task automatic make_floor(int ratio_log2, bit quad_mode);
    tri_t t;
    t.x[0] = 64 * 256 + 37;
    t.y[0] = 4 * 256 + 11;
    t.x[1] = 0 * 256 + 5;
    t.y[1] = 60 * 256 + 3;
    t.x[2] = 128 * 256 + 201;
    t.y[2] = 61 * 256 + 77;
    t.w[0] = pow2(ratio_log2);
    t.w[1] = 1.0;
    t.w[2] = 1.0;
    for (int s = 0; s < 2; s++) begin
      t.u[s][0] = 0.5;
      t.v[s][0] = (s == 0) ? 64.0 : 8.0;
      t.u[s][1] = 0.0;
      t.v[s][1] = 0.0;
      t.u[s][2] = 1.0;
      t.v[s][2] = 0.0;
      t.tex_w[s] = (s == 0) ? 10 : 4;
      t.tex_h[s] = (s == 0) ? 10 : 6;
    end
    t.nuv = 2;
    t.quad_mode = quad_mode;
    t.msaa4x = 1'b0;
    t.tag = (ratio_log2 == 8) ? 1 : 2;
    t.range = 0;
    derive(t);
    choose_offsets(t);
    tris.push_back(t);
  endtask

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", Watchdog);
  end

  // SEQUENCE
  initial begin
    int seed;
    int random_tris;
    int floors;
    int drain;
    int tri_index;
    int next_slot;
    real rate;
    bit  failed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRIS=%d", random_tris)) random_tris = RandomTrisDefault;
    if (!$value$plusargs("FLOORS=%d", floors)) floors = 1;
    void'($urandom(seed));
    for (int s = 0; s < Slots; s++) slot_owner[s] = -1;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    next_cycle();

    next_slot = 0;
    tri_index = 0;

    // Review case: perspective floors, both modes, then random triangles
    if (floors != 0) begin
      make_floor(8, 1'b0);
      make_floor(16, 1'b0);
      make_floor(8, 1'b1);
      make_floor(16, 1'b1);
    end
    // Huge coordinates in analytic mode, and a huge quad-mode triangle with the largest texture,
    // so that the saturated level is always seen
    for (int i = 0; i < HugeTris; i++) make_random_triangle(3, 0);
    make_random_triangle(3, 1);
    tris[$].x = '{100 * 256 + 3, 80 * 256 + 7, 120 * 256 + 11};
    tris[$].y = '{100 * 256 + 5, 130 * 256 + 1, 128 * 256 + 9};
    for (int s = 0; s < 2; s++) begin
      tris[$].tex_w[s] = 15;
      tris[$].tex_h[s] = 15;
      tris[$].u[s] = '{pow2(119), -pow2(119), 0.0};
      tris[$].v[s] = '{0.0, pow2(119), -pow2(119)};
    end
    tris[$].nuv = 2;
    derive(tris[$]);
    choose_offsets(tris[$]);
    // Review case: one set near 2^-106 beside one spanning 2^127, both modes, either set tiny
    for (int i = 0; i < 4; i++) make_tiny_beside_huge(1'(i / 2), i % 2);
    for (int i = 0; i < random_tris; i++) make_random_triangle(-1, -1);
    foreach (tris[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (tris[i].deriv_exp[s] > deriv_exp_max) deriv_exp_max = tris[i].deriv_exp[s];
      end
      if (tris[i].deriv_exp[0] != 0 || tris[i].deriv_exp[1] != 0) deriv_exp_nonzero++;
      if (tris[i].nuv == 2 && tris[i].deriv_exp[0] != tris[i].deriv_exp[1]) deriv_exp_split++;
    end

    for (int i = 0; i < tris.size(); i++) begin
      bit force_end;
      force_end = (tris[i].tag == 0) && (tris[i].range != 3) && (($urandom % 16) == 0);
      send_triangle(i, next_slot, force_end, (tris[i].tag == 0) ? 4 : 0);
      next_slot = (next_slot + 1) % Slots;
      if (($urandom % 4) == 0) send_token();
    end

    drain = 0;
    while (busy || expected.size() != 0 || pending_frees != 0) begin
      next_cycle();
      drain++;
      if (drain > 1000) begin
        $error("no drain: busy %0b, %0d beats and %0d frees outstanding", busy,
               expected.size(), pending_frees);
        errors++;
        break;
      end
    end
    repeat (4) next_cycle();

    // SUMMARY
    $display("triangles %0d, uv beats %0d, frees %0d, tokens %0d, end items %0d",
             tris.size(), beats_seen, frees_seen, tokens_sent, ends_sent);
    $display("quads by set count: none %0d, one %0d, two %0d; fallback pixels %0d",
             nuv_seen[0], nuv_seen[1], nuv_seen[2], fallbacks_sent);
    $display("uv checked at %0d covered pixels; fallback LOD checked at %0d pixels",
             uv_checked, min_checked);
    $display("covered pixels at the largest LOD: %0d; item to uv beat latency %0d cycles",
             lod_max_seen, latency);
    failed = 1'b0;
    for (int m = 0; m < 2; m++) begin
      rate = (lod_checked[m] == 0) ? 0.0 : real'(lod_within[m]) / real'(lod_checked[m]);
      $display("%s LOD within 1/32: %0d of %0d (%0.4f)", (m == 0) ? "analytic" : "quad",
               lod_within[m], lod_checked[m], rate);
      if (lod_checked[m] == 0 || rate < LodPassRate) failed = 1'b1;
    end
    for (int f = 1; f < 3; f++) begin
      rate = (floor_checked[f] == 0) ? 0.0 : real'(floor_within[f]) / real'(floor_checked[f]);
      $display("floor w ratio 2^%0d LOD within 1/32: %0d of %0d (%0.4f)", (f == 1) ? 8 : 16,
               floor_within[f], floor_checked[f], rate);
      if (floor_checked[f] == 0 || rate < LodPassRate) failed = 1'b1;
    end
    rate = (huge_checked == 0) ? 0.0 : real'(huge_within) / real'(huge_checked);
    $display("analytic LOD with |u| or |v| from 2^64 to 2^120 within 1/32: %0d of %0d (%0.4f)",
             huge_within, huge_checked, rate);
    if (huge_checked == 0 || rate < LodPassRate) failed = 1'b1;
    for (int m = 0; m < 2; m++) begin
      rate = (pair_checked[m] == 0) ? 0.0 : real'(pair_within[m]) / real'(pair_checked[m]);
      $display("%s set beside a %s one, LOD within 1/32: %0d of %0d (%0.4f)",
               (m == 0) ? "tiny" : "huge", (m == 0) ? "huge" : "tiny", pair_within[m],
               pair_checked[m], rate);
      if (pair_checked[m] == 0 || rate < LodPassRate) failed = 1'b1;
    end
    $display("deriv_exp nonzero in %0d of %0d triangles, different between sets in %0d, largest %0d",
             deriv_exp_nonzero, tris.size(), deriv_exp_split, deriv_exp_max);
    if (nuv_seen[0] == 0 || nuv_seen[1] == 0 || nuv_seen[2] == 0 || ends_sent == 0 ||
        tokens_sent == 0 || min_checked == 0 || lod_max_seen == 0 || deriv_exp_nonzero == 0 ||
        deriv_exp_split == 0) begin
      $error("a stimulus class was never sent");
      errors++;
    end
    if (failed) begin
      $error("LOD accuracy below 99%%");
      errors++;
    end
    unit_finish(errors);
  end

endmodule
