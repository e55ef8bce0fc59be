module car_setup_weight_tb;

  import car_pkg::*;

  localparam int unsigned Seed          = 32'd20250611;
  localparam longint      WatchdogLimit = 400000;
  localparam int unsigned RandomItems   = 3000;
  localparam int unsigned StreamPrims   = 300;
  localparam int unsigned StreamTokens  = 200;
  localparam int unsigned WideW         = 128;
  localparam longint      StreamLatency = 31;  // accept to output with the sink ready
  localparam real         LodLimit      = 3.4028234663852886e38;  // largest FP32

  typedef logic signed [WideW-1:0] wide_t;

  // DUT SIGNALS
  logic           clk;
  logic           rst_n;
  logic           edge_valid;
  logic           edge_ready;
  car_edge_rec_t  edge_item;
  logic           tri_valid;
  logic           tri_ready;
  car_tri_t       tri_item;
  logic           slot_we;
  car_slot_t      slot_idx;
  car_bary_slot_t bary_slot;
  car_lod_slot_t  lod_slot;
  logic           busy;

  car_setup_weight dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .edge_valid_i (edge_valid),
    .edge_ready_o (edge_ready),
    .edge_i       (edge_item),
    .tri_valid_o  (tri_valid),
    .tri_ready_i  (tri_ready),
    .tri_o        (tri_item),
    .slot_we_o    (slot_we),
    .slot_idx_o   (slot_idx),
    .bary_slot_o  (bary_slot),
    .lod_slot_o   (lod_slot),
    .busy_o       (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCOREBOARD STATE
  car_edge_rec_t stim_q[$];
  car_edge_rec_t expect_q[$];
  longint        accept_cycle_q[$];
  car_slot_t      slot_idx_q[$];
  car_bary_slot_t slot_bary_q[$];
  car_lod_slot_t  slot_lod_q[$];

  longint cycle;
  int     checks;
  int     errors;
  int     valid_pct;     // chance of presenting an item in a cycle
  int     ready_pct;     // chance of tri_ready in a cycle
  bit     stream_check;  // exact spacing checks on
  longint last_accept_cycle;
  bit     last_accept_prim;
  longint last_out_cycle;
  car_item_e last_out_kind;
  int     slot_writes;
  int     slot_writes_at_first;
  int     prims_out;
  bit     out_pending;   // tri_valid seen for an item not yet taken
  int     items_out;
  int     far_zero_seen;
  int     recip_over_one_ulp;  // known issue, reported without failing
  int     deriv_scaled;        // triangles with a nonzero deriv_exp
  int     deriv_split;         // two sets with different offsets
  int     tiny_beside_huge;    // directed triangles with one set near 2^-106 and one near 2^127
  int     huge_uv_pct;         // chance of a uv coordinate up to 2^120

  // FP32 AND WIDE INTEGER HELPERS
  function automatic real pow2(int e);
    return $pow(2.0, real'(e));
  endfunction

  function automatic real fp_to_real(logic [31:0] f);
    int unsigned e;
    real         m;
    e = f[30:23];
    if (e == 0) begin
      return 0.0;
    end
    m = 1.0 + real'(f[22:0]) / 8388608.0;
    m = m * pow2(int'(e) - 127);
    return f[31] ? -m : m;
  endfunction

  function automatic real wide_to_real(wide_t x);
    logic [WideW-1:0] mag;
    real              r;
    mag = (x < 0) ? -x : x;
    r   = 0.0;
    for (int i = WideW / 32 - 1; i >= 0; i--) begin
      r = r * 4294967296.0 + real'(longint'({32'd0, mag[32*i+:32]}));
    end
    return (x < 0) ? -r : r;
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Unit in the last place of FP32 at the magnitude of x
  function automatic real ulp32(real x);
    logic [63:0] bits;
    int          e;
    if (x == 0.0) begin
      return pow2(-149);
    end
    bits = $realtobits(x);
    e    = int'(bits[62:52]) - 1023;
    return pow2(e - 23);
  endfunction

  function automatic bit fp_is_finite(logic [31:0] f);
    return f[30:23] != 8'hff;
  endfunction

  // FP32 of a positive integer, round to nearest even
  function automatic logic [31:0] int_to_fp(car_edge_t value);
    logic [CarEdgeW-1:0] mag;
    int                  top;
    logic [63:0]         kept;
    logic [63:0]         rest;
    logic [63:0]         half;
    mag = value;
    top = 0;
    for (int b = 0; b < CarEdgeW; b++) begin
      if (mag[b]) top = b;
    end
    if (top <= 23) begin
      kept = 64'(mag) << (23 - top);
    end else begin
      kept = 64'(mag) >> (top - 23);
      rest = 64'(mag) & ((64'd1 << (top - 23)) - 1);
      half = 64'd1 << (top - 24);
      if (rest > half || (rest == half && kept[0])) begin
        kept = kept + 1;
      end
      if (kept[24]) begin
        kept = kept >> 1;
        top  = top + 1;
      end
    end
    return {1'b0, 8'(top + 127), kept[22:0]};
  endfunction

  // Exponent field of FP32(x) for an integer x, round to nearest even
  function automatic int fp32_exp_of_int(logic [319:0] mag);
    int          top;
    logic [319:0] kept;
    logic [319:0] rest;
    logic [319:0] half;
    if (mag == 0) begin
      return 0;
    end
    top = 0;
    for (int b = 0; b < 320; b++) begin
      if (mag[b]) top = b;
    end
    if (top > 23) begin
      kept = mag >> (top - 23);
      rest = mag & ((320'd1 << (top - 23)) - 1);
      half = 320'd1 << (top - 24);
      if (rest > half || (rest == half && kept[0])) begin
        kept = kept + 1;
      end
      if (kept[24]) begin
        top = top + 1;
      end
    end
    return top;
  endfunction

  function automatic int fp32_exp_of_wide(wide_t x);
    logic [319:0] mag;
    mag = 320'((x < 0) ? -x : x);
    return (x == 0) ? 0 : fp32_exp_of_int(mag) + 127;
  endfunction

  // Exponent field of FP32(a - b), exact before one rounding, denormals flushed
  function automatic int fp32_sub_exp(logic [31:0] a, logic [31:0] b);
    logic signed [319:0] va;
    logic signed [319:0] vb;
    logic signed [319:0] diff;
    int                  ea;
    int                  eb;
    int                  emin;
    int                  field;
    ea   = a[30:23];
    eb   = b[30:23];
    emin = 255;
    if (ea != 0 && ea < emin) emin = ea;
    if (eb != 0 && eb < emin) emin = eb;
    va = (ea == 0) ? 0 : 320'({1'b1, a[22:0]}) << (ea - emin);
    vb = (eb == 0) ? 0 : 320'({1'b1, b[22:0]}) << (eb - emin);
    if (a[31]) va = -va;
    if (b[31]) vb = -vb;
    diff = va - vb;
    if (diff == 0) begin
      return 0;
    end
    field = fp32_exp_of_int((diff < 0) ? -diff : diff) + emin - 23;
    if (field <= 0) return 0;
    if (field >= 255) return 255;
    return field;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $display("[%0d] MISMATCH %s", cycle, what);
      end
    end
  endtask

  task automatic check_close(logic [31:0] got, real want, real tol, string what);
    real g;
    g = fp_to_real(got);
    checks++;
    if (!fp_is_finite(got) || abs_real(g - want) > tol) begin
      errors++;
      if (errors < 30) begin
        $display("[%0d] MISMATCH %s: got %h (%.9g) want %.9g, off by %.3f ulp, tol %.3f ulp", cycle,
                 what, got, g, want, (g - want) / ulp32(want), tol / ulp32(want));
      end
    end
  endtask

  // REFERENCE MODEL
  // W products: each w_j*w_k is an exact integer times a power of two. The largest is placed
  // with its top bit at bit 39 and every product is floored at that same scale.
  function automatic void model_wprod(car_edge_rec_t r, output logic [39:0] wp [3]);
    logic [47:0] prod [3];
    int          expo [3];
    int          top [3];
    int          top_max;
    int          scale;
    int          sh;
    for (int i = 0; i < 3; i++) begin
      int j;
      int k;
      j       = (i + 1) % 3;
      k       = (i + 2) % 3;
      prod[i] = {24'd0, 1'b1, r.w[j][22:0]} * {24'd0, 1'b1, r.w[k][22:0]};
      expo[i] = int'(r.w[j][30:23]) + int'(r.w[k][30:23]);
      top[i]  = 0;
      for (int b = 0; b < 48; b++) begin
        if (prod[i][b]) top[i] = b;
      end
      top[i] = top[i] + expo[i];
    end
    top_max = top[0];
    for (int i = 1; i < 3; i++) begin
      if (top[i] > top_max) top_max = top[i];
    end
    scale = top_max - 39;
    for (int i = 0; i < 3; i++) begin
      sh = scale - expo[i];
      if (sh < 0) begin
        wp[i] = 40'(prod[i] << -sh);
      end else if (sh >= 48) begin
        wp[i] = '0;
      end else begin
        wp[i] = 40'(prod[i] >> sh);
      end
    end
  endfunction

  function automatic int model_near(car_edge_rec_t r);
    int n;
    n = 0;
    for (int i = 1; i < 3; i++) begin
      if (r.w[i] < r.w[n]) n = i;
    end
    return n;
  endfunction

  function automatic logic [31:0] uv_of(car_edge_rec_t r, int set, bit is_v, int vtx);
    if (set == 0) begin
      return is_v ? r.v0[vtx] : r.u0[vtx];
    end
    return is_v ? r.v1[vtx] : r.u1[vtx];
  endfunction

  task automatic check_prim(car_edge_rec_t r, car_tri_t t, car_bary_slot_t b, car_lod_slot_t l);
    logic [39:0] wp [3];
    wide_t       walpha [3];
    wide_t       wbeta [3];
    wide_t       ahat [3];
    wide_t       x0;
    wide_t       y0;
    wide_t       qx_int;
    wide_t       qy_int;
    int          n;
    int          j;
    int          k;
    real         want;
    real         tol;
    string       tag;
    int          term_exp;
    int          diff_exp [CarUvSets];
    int          deriv_exp [CarUvSets];
    int          j_k [2];
    real         scale;

    model_wprod(r, wp);
    x0 = wide_t'(r.tiles.x0) * 2048;
    y0 = wide_t'(r.tiles.y0) * 2048;
    qx_int = 0;
    qy_int = 0;
    for (int i = 0; i < 3; i++) begin
      wide_t e_check;
      walpha[i] = $signed({88'd0, wp[i]}) * wide_t'(r.alpha[i]);
      wbeta[i]  = $signed({88'd0, wp[i]}) * wide_t'(r.beta[i]);
      ahat[i]   = $signed({88'd0, wp[i]}) * wide_t'(r.e[i]);
      e_check   = wide_t'(r.alpha[i]) * x0 + wide_t'(r.beta[i]) * y0 + wide_t'(r.gamma[i]);
      check(e_check == wide_t'(r.e[i]), "testbench stimulus E");
      qx_int += walpha[i];
      qy_int += wbeta[i];
      tag = $sformatf("edge %0d", i);
      check(wide_t'(t.walpha[i]) == walpha[i], {"tri walpha ", tag});
      check(wide_t'(t.wbeta[i]) == wbeta[i], {"tri wbeta ", tag});
      check(wide_t'(t.ahat[i]) == ahat[i], {"tri ahat ", tag});
      check(wide_t'(b.walpha[i]) == walpha[i], {"slot walpha ", tag});
      check(wide_t'(b.wbeta[i]) == wbeta[i], {"slot wbeta ", tag});
    end
    if (wp[0] == 0 || wp[1] == 0 || wp[2] == 0) far_zero_seen++;

    // Pass-through fields of the triangle record
    check(t.kind == CarItemPrim, "tri kind");
    check(t.slot == r.slot, "tri slot");
    check(t.e == r.e, "tri e");
    check(t.alpha == r.alpha && t.beta == r.beta, "tri alpha beta");
    check(t.top_left == r.top_left, "tri top_left");
    check(t.tiles == r.tiles && t.clip == r.clip, "tri tiles clip");
    check(t.msaa4x == r.msaa4x && t.pattern == r.pattern && t.sbox == r.sbox, "tri sample");
    check(t.nuv == r.draw.nuv, "tri nuv");

    // Bary slot
    check(b.alpha == r.alpha && b.beta == r.beta, "slot alpha beta");
    check(b.prim_id == r.prim_id && b.front == r.front, "slot id front");
    check(b.z[0] == r.z[0], "slot z0");
    // The reciprocal sees 2A after its own rounding to FP32, so the bound against the exact
    // 1/(2A) is that rounding plus the reciprocal's 1 ulp.
    want = 1.0 / fp_to_real(int_to_fp(r.area2));
    check_close(b.inv_area2, want, ulp32(want), "inv_area2 against 1/FP32(2A)");
    want = 1.0 / wide_to_real(wide_t'(r.area2));
    check_close(b.inv_area2, want, 1.5 * ulp32(want), "inv_area2 against 1/(2A)");
    if (abs_real(fp_to_real(b.inv_area2) - want) > ulp32(want)) begin
      recip_over_one_ulp++;
    end
    check(b.z[1] == r.z[1], "slot z1");
    check(b.z[2] == r.z[2], "slot z2");

    // Lod slot
    n = model_near(r);
    j = (n + 1) % 3;
    k = (n + 2) % 3;
    j_k = '{j, k};
    check(int'(l.near) == n, "near");
    check(l.deriv_quad == r.draw.deriv_quad && l.nuv == r.draw.nuv, "lod draw");

    // Derivative exponent offset of each set, from the largest term exponent and the largest
    // difference exponent of that set alone
    term_exp = 0;
    for (int i = 0; i < 3; i++) begin
      if (fp32_exp_of_wide(walpha[i]) > term_exp) term_exp = fp32_exp_of_wide(walpha[i]);
      if (fp32_exp_of_wide(wbeta[i]) > term_exp) term_exp = fp32_exp_of_wide(wbeta[i]);
    end
    for (int s = 0; s < CarUvSets; s++) begin
      diff_exp[s] = 0;
      if (s < int'(r.draw.nuv)) begin
        foreach (j_k[m]) begin
          for (int uv = 0; uv < 2; uv++) begin
            int e;
            e = fp32_sub_exp(uv_of(r, s, uv[0], (m == 0) ? j : k), uv_of(r, s, uv[0], n));
            if (e > diff_exp[s]) diff_exp[s] = e;
          end
        end
      end
      deriv_exp[s] = term_exp + diff_exp[s] - 376;
      if (deriv_exp[s] < 0) deriv_exp[s] = 0;
    end
    if (deriv_exp[0] != 0 || deriv_exp[1] != 0) deriv_scaled++;
    if (r.draw.nuv == 2'd2 && deriv_exp[0] != deriv_exp[1]) deriv_split++;

    // Q is sent unscaled, each set's use of it is scaled in lod
    want = wide_to_real(qx_int);
    check_close(l.qx, want, pow2(-23) * abs_real(want), "qx");
    want = wide_to_real(qy_int);
    check_close(l.qy, want, pow2(-23) * abs_real(want), "qy");
    for (int s = 0; s < CarUvSets; s++) begin
      car_lod_set_t set;
      set = l.set[s];
      check(int'(set.deriv_exp) == deriv_exp[s], $sformatf("set %0d deriv_exp %0d, want %0d", s,
                                                            set.deriv_exp, deriv_exp[s]));
      scale = pow2(int'(set.deriv_exp));
      if (s >= int'(r.draw.nuv)) begin
        check(set == '0, $sformatf("set %0d disabled is zero", s));
      end else begin
        real d [2][3];   // [u or v][vertex] difference from the anchor
        real wa [3];
        real wb [3];
        logic [31:0] got [4];
        for (int v = 0; v < 3; v++) begin
          d[0][v] = fp_to_real(uv_of(r, s, 1'b0, v)) - fp_to_real(uv_of(r, s, 1'b0, n));
          d[1][v] = fp_to_real(uv_of(r, s, 1'b1, v)) - fp_to_real(uv_of(r, s, 1'b1, n));
          wa[v]   = wide_to_real(walpha[v]);
          wb[v]   = wide_to_real(wbeta[v]);
        end
        tag = $sformatf("set %0d ", s);
        check(set.un == uv_of(r, s, 1'b0, n) && set.vn == uv_of(r, s, 1'b1, n), {tag, "anchor"});
        check(set.tex == r.draw.tex[s], {tag, "tex"});
        check_close(set.du_j, d[0][j], pow2(-23) * abs_real(d[0][j]) + pow2(-126), {tag, "du_j"});
        check_close(set.du_k, d[0][k], pow2(-23) * abs_real(d[0][k]) + pow2(-126), {tag, "du_k"});
        check_close(set.dv_j, d[1][j], pow2(-23) * abs_real(d[1][j]) + pow2(-126), {tag, "dv_j"});
        check_close(set.dv_k, d[1][k], pow2(-23) * abs_real(d[1][k]) + pow2(-126), {tag, "dv_k"});
        got = '{set.gx_u, set.gy_u, set.gx_v, set.gy_v};
        for (int g = 0; g < 4; g++) begin
          real aj;
          real ak;
          real spread;
          real q;
          int  uv;
          uv   = g / 2;
          aj   = ((g % 2 == 1) ? wb[j] : wa[j]) / scale;
          ak   = ((g % 2 == 1) ? wb[k] : wa[k]) / scale;
          want = aj * d[uv][j] + ak * d[uv][k];
          tol  = pow2(-20) * (abs_real(aj * d[uv][j]) + abs_real(ak * d[uv][k])) + pow2(-120);
          check_close(got[g], want, tol, $sformatf("%sgrad %0d", tag, g));

          // Room for the level unit: du * Q and G - du * Q with du up to the largest
          // difference between two vertices
          spread = 0.0;
          for (int a = 0; a < 3; a++) begin
            for (int b = 0; b < 3; b++) begin
              if (abs_real(d[uv][a] - d[uv][b]) > spread) spread = abs_real(d[uv][a] - d[uv][b]);
            end
          end
          q = abs_real(fp_to_real((g % 2 == 1) ? l.qy : l.qx)) / scale;
          check(spread * q < LodLimit && abs_real(fp_to_real(got[g])) + spread * q < LodLimit,
                $sformatf("%sgrad %0d leaves room for du * Q", tag, g));
        end
      end
    end
  endtask

  // STIMULUS
  function automatic logic [31:0] make_fp(bit sign, int expo, logic [22:0] frac);
    return {sign, 8'(expo), frac};
  endfunction

  function automatic logic [31:0] rand_uv();
    if ($urandom_range(99) < huge_uv_pct) begin
      return make_fp($urandom_range(1), 127 + $urandom_range(120), 23'($urandom));
    end
    case ($urandom_range(9))
      0: return 32'h0000_0000;
      1: return make_fp($urandom_range(1), 127 + $urandom_range(20) - 10, 23'($urandom));
      default: return make_fp($urandom_range(1), 127 + $urandom_range(12) - 6, 23'($urandom));
    endcase
  endfunction

  function automatic logic [31:0] rand_junk();
    case ($urandom_range(3))
      0: return 32'h7fc0_0000;
      1: return 32'hff80_0000;
      default: return $urandom;
    endcase
  endfunction

  // w of three vertices with a chosen spread of exponents
  function automatic void rand_w(int mode, output car_fp_t w [3]);
    int base;
    int spread;
    base = 1 + $urandom_range(200);
    case (mode)
      0: spread = 0;
      1: spread = 16;
      default: spread = 0;
    endcase
    for (int i = 0; i < 3; i++) begin
      w[i] = make_fp(1'b0, base + $urandom_range(spread), 23'($urandom));
    end
    case (mode)
      0: begin
        // ties and near ties
        w[1] = w[0];
        if ($urandom_range(1)) w[2] = w[0];
      end
      2: begin
        // one vertex far beyond the others, 2^40 and more
        int far;
        int lo;
        far = $urandom_range(2);
        lo  = 1 + $urandom_range(150);
        for (int i = 0; i < 3; i++) begin
          w[i] = make_fp(1'b0, lo + $urandom_range(2), 23'($urandom));
        end
        w[far] = make_fp(1'b0, lo + 38 + $urandom_range(62), 23'($urandom));
      end
      3: begin
        // exponent extremes
        for (int i = 0; i < 3; i++) begin
          w[i] = make_fp(1'b0, $urandom_range(1) ? 1 : 254, 23'($urandom));
        end
      end
      default: ;
    endcase
  endfunction

  // Twice the signed area, the gammas at full width
  function automatic longint area_wide(longint x[3], longint y[3], output wide_t gamma[3]);
    longint area = 0;
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3;
      int k = (i + 2) % 3;
      gamma[i] = wide_t'(x[j]) * wide_t'(y[k]) - wide_t'(x[k]) * wide_t'(y[j]);
      area     = area + longint'(gamma[i]);
    end
    return area;
  endfunction

  // Edge coefficients, 2A and E at the tile origin of a triangle with nonzero area
  function automatic car_edge_rec_t place(car_edge_rec_t r, longint x[3], longint y[3]);
    longint area;
    wide_t  gamma [3];
    wide_t  x0;
    wide_t  y0;
    bit     neg;

    area = area_wide(x, y, gamma);

    neg = area < 0;
    for (int i = 0; i < 3; i++) begin
      int j;
      int k;
      j          = (i + 1) % 3;
      k          = (i + 2) % 3;
      r.alpha[i] = car_ab_t'(neg ? y[k] - y[j] : y[j] - y[k]);
      r.beta[i]  = car_ab_t'(neg ? x[j] - x[k] : x[k] - x[j]);
      r.gamma[i] = car_gamma_t'(neg ? -gamma[i] : gamma[i]);
    end
    r.area2 = car_edge_t'(neg ? -area : area);

    r.tiles.x0 = car_tile_coord_t'($urandom);
    r.tiles.y0 = car_tile_coord_t'($urandom);
    r.tiles.x1 = car_tile_coord_t'($urandom);
    r.tiles.y1 = car_tile_coord_t'($urandom);
    x0         = wide_t'(r.tiles.x0) * 2048;
    y0         = wide_t'(r.tiles.y0) * 2048;
    for (int i = 0; i < 3; i++) begin
      r.e[i] = car_edge_t'(wide_t'(r.alpha[i]) * x0 + wide_t'(r.beta[i]) * y0 +
                           wide_t'(r.gamma[i]));
    end
    return r;
  endfunction

  function automatic car_edge_rec_t make_prim(int w_mode);
    car_edge_rec_t r;
    longint        x [3];
    longint        y [3];
    longint        area;
    wide_t         gamma [3];
    int            span;
    car_fp_t       w [3];

    r = '0;
    do begin
      span = ($urandom_range(3) == 0) ? 23 : 4 + $urandom_range(14);
      for (int i = 0; i < 3; i++) begin
        longint cx;
        longint cy;
        cx   = ($urandom_range(3) == 0) ? longint'($signed($urandom)) >>> 9 :
                                          longint'($urandom_range(4000)) * 256;
        cy   = ($urandom_range(3) == 0) ? longint'($signed($urandom)) >>> 9 :
                                          longint'($urandom_range(4000)) * 256;
        x[i] = cx + (longint'($signed($urandom)) >>> (32 - span));
        y[i] = cy + (longint'($signed($urandom)) >>> (32 - span));
        if (span == 23) begin
          x[i] = longint'($signed($urandom)) >>> 8;
          y[i] = longint'($signed($urandom)) >>> 8;
        end
        if (x[i] > 8388607) x[i] = 8388607;
        if (x[i] < -8388608) x[i] = -8388608;
        if (y[i] > 8388607) y[i] = 8388607;
        if (y[i] < -8388608) y[i] = -8388608;
      end
      area = area_wide(x, y, gamma);
    end while (area == 0);
    r = place(r, x, y);

    r.kind     = CarItemPrim;
    r.slot     = car_slot_t'($urandom);
    r.prim_id  = $urandom;
    r.front    = 1'($urandom);
    r.top_left = 3'($urandom);
    r.clip     = {$urandom, $urandom};
    r.msaa4x   = 1'($urandom);
    r.pattern  = {$urandom, $urandom};
    r.sbox     = $urandom;
    r.draw.tex = 16'($urandom);
    r.draw.nuv = 2'($urandom_range(2));
    r.draw.deriv_quad = 1'($urandom);
    r.draw.front_ccw  = 1'($urandom);
    r.draw.cull       = car_cull_e'($urandom_range(3));
    r.draw.msaa4x     = r.msaa4x;

    rand_w(w_mode, w);
    for (int i = 0; i < 3; i++) begin
      r.w[i]  = w[i];
      r.z[i]  = ($urandom_range(7) == 0) ? 32'h0 : make_fp($urandom_range(1),
                                                            120 + $urandom_range(14),
                                                            23'($urandom));
      r.u0[i] = (r.draw.nuv >= 1) ? rand_uv() : rand_junk();
      r.v0[i] = (r.draw.nuv >= 1) ? rand_uv() : rand_junk();
      r.u1[i] = (r.draw.nuv >= 2) ? rand_uv() : rand_junk();
      r.v1[i] = (r.draw.nuv >= 2) ? rand_uv() : rand_junk();
    end
    if ($urandom_range(4) == 0) begin
      r.u0[1] = r.u0[0];
      r.z[2]  = r.z[1];
    end
    return r;
  endfunction

  function automatic car_edge_rec_t make_token();
    car_edge_rec_t r;
    r      = {$urandom, $urandom, $urandom, $urandom};
    r.kind = CarItemToken;
    return r;
  endfunction

  function automatic int rand_w_mode();
    int pick;
    pick = $urandom_range(19);
    if (pick < 2) return 0;
    if (pick < 5) return 2;
    if (pick < 6) return 3;
    return 1;
  endfunction

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogLimit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_valid <= 1'b0;
      tri_ready  <= 1'b0;
    end else begin
      bit present;

      // Input handshake
      present = edge_valid;
      if (edge_valid && edge_ready) begin
        if (last_accept_prim) begin
          check(cycle - last_accept_cycle >= 3, "input interval after a triangle");
        end
        if (stream_check && last_accept_cycle >= 0) begin
          if (edge_item.kind == CarItemPrim) begin
            check(cycle - last_accept_cycle == 3, "triangle input every third cycle");
          end else begin
            check(cycle - last_accept_cycle == 1, "token input every cycle");
          end
        end
        last_accept_cycle = cycle;
        last_accept_prim  = edge_item.kind == CarItemPrim;
        expect_q.push_back(edge_item);
        accept_cycle_q.push_back(cycle);
        present = 1'b0;
      end
      if (!present && stim_q.size() != 0 && $urandom_range(99) < valid_pct) begin
        edge_item <= stim_q.pop_front();
        present   = 1'b1;
      end
      edge_valid <= present;

      // Slot writes
      if (slot_we) begin
        slot_idx_q.push_back(slot_idx);
        slot_bary_q.push_back(bary_slot);
        slot_lod_q.push_back(lod_slot);
        slot_writes++;
      end

      // Output handshake
      if (tri_valid && !out_pending) begin
        out_pending          = 1'b1;
        slot_writes_at_first = slot_writes;
      end
      if (tri_valid && tri_ready) begin
        car_edge_rec_t r;
        out_pending = 1'b0;
        if (expect_q.size() == 0) begin
          check(1'b0, "output without input");
        end else begin
          r = expect_q.pop_front();
          check(tri_item.kind == r.kind, "order of kinds");
          if (stream_check) begin
            check(cycle - accept_cycle_q[0] == StreamLatency,
                  $sformatf("latency %0d with the sink ready", cycle - accept_cycle_q[0]));
          end
          void'(accept_cycle_q.pop_front());
          if (stream_check && last_out_cycle >= 0) begin
            if (tri_item.kind == CarItemPrim && last_out_kind == CarItemPrim) begin
              check(cycle - last_out_cycle == 3, "triangle output every third cycle");
            end
            if (tri_item.kind == CarItemToken && last_out_kind == CarItemToken) begin
              check(cycle - last_out_cycle == 1, "token output every cycle");
            end
          end
          last_out_cycle = cycle;
          last_out_kind  = tri_item.kind;
          if (r.kind == CarItemPrim && tri_item.kind == CarItemPrim) begin
            check(slot_writes_at_first > prims_out, "slot write before the triangle");
            if (slot_idx_q.size() == 0) begin
              check(1'b0, "slot write missing");
            end else begin
              check(slot_idx_q.pop_front() == r.slot, "slot index");
              check_prim(r, tri_item, slot_bary_q.pop_front(), slot_lod_q.pop_front());
            end
            prims_out++;
          end else if (tri_item.kind == CarItemToken) begin
            check(!$isunknown(tri_item), "token fields known");
          end
        end
        items_out++;
      end
      tri_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // PHASES
  task automatic wait_drain();
    int idle;
    idle = 0;
    while (idle < 50) begin
      @(posedge clk);
      if (stim_q.size() == 0 && expect_q.size() == 0 && !edge_valid && !busy) idle++;
      else idle = 0;
    end
  endtask

  task automatic directed_w();
    car_edge_rec_t r;
    logic [31:0]   ws [8][3];
    ws = '{
      '{32'h3f80_0000, 32'h3f80_0000, 32'h3f80_0000},   // all equal
      '{32'h3f80_0000, 32'h4780_0000, 32'h3f80_0000},   // ratio 2^16
      '{32'h3f80_0000, 32'h5380_0000, 32'h3f80_0000},   // ratio 2^40, smallest W floors to 1
      '{32'h3f80_0000, 32'h5400_0000, 32'h3f80_0000},   // ratio 2^41, flushed
      '{32'h3fff_ffff, 32'h5380_0000, 32'h3fff_ffff},   // just below and above a top bit
      '{32'h0080_0000, 32'h7f7f_ffff, 32'h0080_0000},   // smallest and largest normal
      '{32'h4000_0000, 32'h3f80_0000, 32'h3f80_0000},   // tie for the anchor at 1 and 2
      '{32'h3f80_0000, 32'h4000_0000, 32'h3f80_0000}    // tie for the anchor at 0 and 2
    };
    foreach (ws[c]) begin
      r = make_prim(1);
      for (int i = 0; i < 3; i++) r.w[i] = ws[c][i];
      stim_q.push_back(r);
    end
  endtask

  // One set with differences near 2^-106 beside one spanning 2^127, on a 30 to 60 pixel triangle
  // with w = (1, 2^16, 2^16). A shared offset would be about 58 and flush the small set's lanes.
  task automatic directed_tiny_beside_huge();
    car_edge_rec_t r;
    longint        x [3];
    longint        y [3];
    logic [31:0]   tiny [3][2];  // [vertex][u or v]
    logic [31:0]   huge [3][2];
    tiny = '{'{32'h0, 32'h0}, '{32'h0ab0_0000, 32'h8a30_0000}, '{32'h8ab0_0000, 32'h0ab0_0000}};
    huge = '{'{32'h0, 32'h0}, '{32'h7f00_0000, 32'h3f80_0000}, '{32'hfe80_0000, 32'h4000_0000}};
    for (int c = 0; c < 8; c++) begin
      longint x_base;
      longint y_base;
      r      = make_prim(1);
      x_base = longint'($urandom_range(40, 900)) * 256;
      y_base = longint'($urandom_range(40, 600)) * 256;
      x      = '{x_base, x_base + longint'($urandom_range(30 * 256, 60 * 256)),
                 x_base + longint'($urandom_range(16 * 256)) - 8 * 256};
      y      = '{y_base, y_base + longint'($urandom_range(16 * 256)) - 8 * 256,
                 y_base + longint'($urandom_range(30 * 256, 60 * 256))};
      r      = place(r, x, y);
      r.w[0] = 32'h3f80_0000;
      r.w[1] = 32'h4780_0000;
      r.w[2] = 32'h4780_0000;
      r.draw.nuv        = 2'd2;
      r.draw.deriv_quad = 1'(c / 4);
      for (int i = 0; i < 3; i++) begin
        bit swap;
        swap    = c[0];
        r.u0[i] = swap ? huge[i][0] : tiny[i][0];
        r.v0[i] = swap ? huge[i][1] : tiny[i][1];
        r.u1[i] = swap ? tiny[i][0] : huge[i][0];
        r.v1[i] = swap ? tiny[i][1] : huge[i][1];
      end
      stim_q.push_back(r);
      tiny_beside_huge++;
    end
  endtask

  // Right triangles with a corner at the tile origin, so that an alpha, a beta and an E are zero
  task automatic directed_zero_terms();
    car_edge_rec_t r;
    longint        x [3];
    longint        y [3];
    for (int c = 0; c < 8; c++) begin
      longint width;
      longint height;
      r      = make_prim(rand_w_mode());
      width  = longint'($urandom_range(1, 4000)) * 256;
      height = longint'($urandom_range(1, 4000)) * 256;
      x      = '{0, width, 0};
      y      = '{0, 0, height};
      if (c[0]) begin
        x = '{0, 0, width};
        y = '{0, height, 0};
      end
      r          = place(r, x, y);
      r.tiles.x0 = '0;
      r.tiles.y0 = '0;
      for (int i = 0; i < 3; i++) r.e[i] = car_edge_t'(r.gamma[i]);
      check(r.alpha[c[0] ? 1 : 2] == '0 && r.beta[c[0] ? 2 : 1] == '0 && r.e[1] == '0,
            "a directed triangle has a zero alpha, beta and E");
      stim_q.push_back(r);
    end
  endtask

  initial begin
    int unsigned seed;
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle             = 0;
    checks            = 0;
    errors            = 0;
    last_accept_cycle = -1;
    last_accept_prim  = 1'b0;
    last_out_cycle    = -1;
    last_out_kind     = CarItemToken;
    slot_writes       = 0;
    prims_out         = 0;
    out_pending       = 1'b0;
    items_out         = 0;
    far_zero_seen     = 0;
    recip_over_one_ulp = 0;
    deriv_scaled      = 0;
    deriv_split       = 0;
    tiny_beside_huge  = 0;
    huge_uv_pct       = 0;
    stream_check      = 1'b0;
    valid_pct         = 100;
    ready_pct         = 100;
    edge_valid        = 1'b0;
    edge_item         = '0;
    tri_ready         = 1'b0;
    rst_n             = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Directed w cases
    directed_w();
    wait_drain();

    // Directed offsets: a tiny set beside a huge one
    directed_tiny_beside_huge();
    wait_drain();

    // Directed zero alpha, beta and E
    directed_zero_terms();
    wait_drain();

    // Back-to-back triangles, then back-to-back tokens, sink always ready
    last_accept_cycle = -1;
    last_out_cycle    = -1;
    stream_check      = 1'b1;
    for (int i = 0; i < StreamPrims; i++) stim_q.push_back(make_prim(rand_w_mode()));
    wait_drain();
    last_accept_cycle = -1;
    last_out_cycle    = -1;
    for (int i = 0; i < StreamTokens; i++) stim_q.push_back(make_token());
    wait_drain();
    stream_check      = 1'b0;

    // Random mix with backpressure
    for (int part = 0; part < 4; part++) begin
      valid_pct = (part == 0) ? 100 : 40 + 20 * part;
      ready_pct = (part == 0) ? 30 : 50 + 15 * part;
      for (int i = 0; i < RandomItems / 4; i++) begin
        stim_q.push_back(($urandom_range(3) == 0) ? make_token() : make_prim(rand_w_mode()));
      end
      wait_drain();
    end

    // uv up to 2^120, so that the derivative constants need scaling
    huge_uv_pct = 50;
    valid_pct   = 80;
    ready_pct   = 70;
    for (int i = 0; i < RandomItems / 4; i++) begin
      stim_q.push_back(($urandom_range(5) == 0) ? make_token() : make_prim(rand_w_mode()));
    end
    wait_drain();
    huge_uv_pct = 0;

    check(slot_idx_q.size() == 0, "no extra slot writes");
    check(deriv_scaled > 0, "a triangle needed a derivative exponent offset");
    check(deriv_split > 0, "two sets of a triangle took different offsets");
    check(far_zero_seen > 0, "a product was flushed to zero");
    $display("%0d items out, %0d triangles, %0d flushed, %0d scaled, %0d with offsets per set differing, %0d checks, %0d errors",
             items_out, prims_out, far_zero_seen, deriv_scaled, deriv_split, checks, errors);
    $display("known issue: inv_area2 more than 1 ulp from the exact 1/(2A) in %0d of %0d triangles",
             recip_over_one_ulp, prims_out);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
