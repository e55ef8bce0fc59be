// EXPECTED VALUES OF ONE QUAD
class car_ref_quad_values;
  // verilog_format: off
  bit     checked[4];     // P covered and w ratio within bounds
  bit     uv_bounded[4][2];   // checked and the set inside the uv range
  bit     lod_bounded[4][2];  // uv_bounded, and in quad mode the quad condition of the set
  bit     fallback[4];    // S <= 0, screen-space barycentrics
  longint eval_x[4];      // P in subpixels
  longint eval_y[4];
  real    b[4][3];
  real    depth[4];
  real    u[4][2];
  real    v[4][2];
  real    dudx[4][2];     // texel scaled
  real    dvdx[4][2];
  real    dudy[4][2];
  real    dvdy[4][2];
  real    lod[4][2];
  // verilog_format: on
endclass

// ONE KEPT TRIANGLE
class car_ref_prim;
  int unsigned prim_id;
  bit front;
  bit msaa4x;
  bit deriv_quad;
  int unsigned nuv;
  int log2_w[2];
  int log2_h[2];
  int sample_x[4];
  int sample_y[4];

  longint x[3];  // snapped, subpixels
  longint y[3];
  longint alpha[3];  // oriented so that inside is E >= 0
  longint beta[3];
  longint gamma[3];
  longint area2;
  bit top_left[3];

  real w[3];
  real z[3];
  real u[2][3];
  real v[2][3];
  bit ratio_ok;  // max w / min w <= 2^16
  bit set_in_range[2];  // coordinates and vertex differences inside the uv range
  real diff_max[2];  // largest vertex difference magnitude of u and v

  longint box_x0;  // pixel box clipped to the clip rectangle
  longint box_x1;
  longint box_y0;
  longint box_y1;

  bit [15:0] quads[int];  // quads not yet received, keyed by car_ref_quad_key
  bit seen[int];
  int unsigned total;

  function longint edge_value(int i, longint px, longint py);
    return alpha[i] * px + beta[i] * py + gamma[i];
  endfunction

  function bit covered_at(longint px, longint py);
    longint e;
    for (int i = 0; i < 3; i++) begin
      e = edge_value(i, px, py);
      if (e < 0 || (e == 0 && !top_left[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function int samples();
    return msaa4x ? 4 : 1;
  endfunction

  function longint sample_off_x(int s);
    return msaa4x ? longint'(sample_x[s]) : 64'sd128;
  endfunction

  function longint sample_off_y(int s);
    return msaa4x ? longint'(sample_y[s]) : 64'sd128;
  endfunction

  // Coverage of every quad, one span per pixel row and sample
  function void rasterize();
    longint lo;
    longint hi;
    longint off_x;
    longint off_y;
    longint sy;
    longint c;
    longint t;
    longint bound;
    int     key;
    int     bit_index;
    for (longint py = box_y0; py <= box_y1; py++) begin
      for (int s = 0; s < samples(); s++) begin
        off_x = sample_off_x(s);
        off_y = sample_off_y(s);
        sy    = 256 * py + off_y;
        lo    = box_x0;
        hi    = box_x1;
        for (int i = 0; i < 3; i++) begin
          c = beta[i] * sy + gamma[i];
          t = top_left[i] ? 0 : 1;
          if (alpha[i] > 0) begin
            bound = car_ref_ceil_div(t - c, alpha[i]);
            lo    = car_ref_max(lo, car_ref_ceil_div(bound - off_x, 256));
          end else if (alpha[i] < 0) begin
            bound = car_ref_floor_div(c - t, -alpha[i]);
            hi    = car_ref_min(hi, car_ref_floor_div(bound - off_x, 256));
          end else if (c < t) begin
            hi = lo - 1;
          end
        end
        for (longint px = lo; px <= hi; px++) begin
          key       = car_ref_quad_key(int'(px >>> 1), int'(py >>> 1));
          bit_index = 4 * ((int'(py & 1) << 1) | int'(px & 1)) + s;
          if (!quads.exists(key)) quads[key] = '0;
          quads[key][bit_index] = 1'b1;
        end
      end
    end
    total = quads.size();
  endfunction

  // Evaluation position of pixel p of a quad with this coverage
  function void eval_position(int qx, int qy, int p, bit [15:0] mask, output longint px,
                              output longint py);
    longint pix_x;
    longint pix_y;
    int col;
    int row;
    logic [3:0] bits;
    col   = p % 2;
    row   = p / 2;
    pix_x = 2 * longint'(qx) + longint'(col);
    pix_y = 2 * longint'(qy) + longint'(row);
    bits  = mask[4*p +: 4];
    px    = 256 * pix_x + 128;
    py    = 256 * pix_y + 128;
    if (msaa4x && bits != 4'h0 && bits != 4'hf) begin
      for (int s = 3; s >= 0; s--) begin
        if (bits[s]) begin
          px = 256 * pix_x + longint'(sample_x[s]);
          py = 256 * pix_y + longint'(sample_y[s]);
        end
      end
    end
  endfunction

  // UV RANGE OF THE BOUNDS
  // Differences of FP32 values near 2^-100 or near the FP32 overflow are exact in double, so the
  // magnitude test sees the exact difference and the rounding test sees the exact value rounded.
  static function bit diff_in_range(real a, real b);
    real diff = b - a;
    if (diff == 0.0) return 1'b1;
    if (car_ref_abs(diff) < CarRefUvMin) return 1'b0;
    return !car_ref_fp_special(car_ref_real_to_fp(diff));
  endfunction

  static function bit coords_in_range(real c[3]);
    real largest = 0.0;
    for (int i = 0; i < 3; i++) begin
      if (car_ref_fp_special(car_ref_real_to_fp(c[i]))) return 1'b0;
      if (car_ref_abs(c[i]) > largest) largest = car_ref_abs(c[i]);
    end
    if (largest != 0.0 && largest < CarRefUvMin) return 1'b0;
    return diff_in_range(c[0], c[1]) && diff_in_range(c[0], c[2]) && diff_in_range(c[1], c[2]);
  endfunction

  static function real largest_diff(real c[3]);
    real m = car_ref_abs(c[1] - c[0]);
    if (car_ref_abs(c[2] - c[0]) > m) m = car_ref_abs(c[2] - c[0]);
    if (car_ref_abs(c[2] - c[1]) > m) m = car_ref_abs(c[2] - c[1]);
    return m;
  endfunction

  function void judge_sets();
    for (int set = 0; set < 2; set++) begin
      set_in_range[set] = set < nuv && coords_in_range(u[set]) && coords_in_range(v[set]);
      diff_max[set]     = largest_diff(u[set]);
      if (largest_diff(v[set]) > diff_max[set]) diff_max[set] = largest_diff(v[set]);
    end
  endfunction

  function car_ref_quad_values evaluate(int qx, int qy, bit [15:0] mask);
    car_ref_quad_values vals;
    longint px;
    longint py;
    real    e[3];
    real    a[3];
    real    wjk[3];
    real    s_sum;
    real    gx;
    real    gy;
    real    du_x;
    real    du_y;
    real    dv_x;
    real    dv_y;
    real    scale_u;
    real    scale_v;
    vals   = new();
    wjk[0] = w[1] * w[2];
    wjk[1] = w[2] * w[0];
    wjk[2] = w[0] * w[1];

    // Values at P
    for (int p = 0; p < 4; p++) begin
      eval_position(qx, qy, p, mask, px, py);
      vals.eval_x[p]  = px;
      vals.eval_y[p]  = py;
      vals.checked[p] = ratio_ok && covered_at(px, py);
      for (int i = 0; i < 3; i++) begin
        e[i] = real'(edge_value(i, px, py));
        a[i] = wjk[i] * e[i];
      end
      s_sum = a[0] + a[1] + a[2];
      vals.fallback[p] = !(s_sum > 0.0);
      for (int i = 0; i < 3; i++) begin
        vals.b[p][i] = vals.fallback[p] ? e[i] / real'(area2) : a[i] / s_sum;
      end
      vals.depth[p] = z[0] + (e[1] / real'(area2)) * (z[1] - z[0])
                      + (e[2] / real'(area2)) * (z[2] - z[0]);
      for (int set = 0; set < nuv; set++) begin
        vals.u[p][set] = vals.b[p][0] * u[set][0] + vals.b[p][1] * u[set][1]
                         + vals.b[p][2] * u[set][2];
        vals.v[p][set] = vals.b[p][0] * v[set][0] + vals.b[p][1] * v[set][1]
                         + vals.b[p][2] * v[set][2];

        // A coordinate equal at all three vertices is that value exactly, because the b_i sum to
        // one (interface specification, "Barycentrics" and "Texture coordinates"). Rounding of the
        // sum above would give it derivatives of rounding size instead of zero, and so a LOD far
        // above the -128 of "Level of detail".
        if (u[set][0] == u[set][1] && u[set][1] == u[set][2]) vals.u[p][set] = u[set][0];
        if (v[set][0] == v[set][1] && v[set][1] == v[set][2]) vals.v[p][set] = v[set][0];
      end

      // Analytic derivatives, in pixels
      for (int set = 0; set < nuv; set++) begin
        du_x = 0.0;
        du_y = 0.0;
        dv_x = 0.0;
        dv_y = 0.0;
        if (!vals.fallback[p]) begin
          for (int i = 0; i < 3; i++) begin
            gx = 256.0 * wjk[i] * real'(alpha[i]) / s_sum;
            gy = 256.0 * wjk[i] * real'(beta[i]) / s_sum;
            du_x += (u[set][i] - vals.u[p][set]) * gx;
            du_y += (u[set][i] - vals.u[p][set]) * gy;
            dv_x += (v[set][i] - vals.v[p][set]) * gx;
            dv_y += (v[set][i] - vals.v[p][set]) * gy;
          end
        end
        vals.dudx[p][set] = du_x;
        vals.dudy[p][set] = du_y;
        vals.dvdx[p][set] = dv_x;
        vals.dvdy[p][set] = dv_y;
      end
    end

    // Quad differences replace the analytic values
    if (deriv_quad) begin
      for (int set = 0; set < nuv; set++) begin
        for (int p = 0; p < 4; p++) begin
          int row = p & 2;
          int col = p & 1;
          vals.dudx[p][set] = vals.u[row+1][set] - vals.u[row][set];
          vals.dvdx[p][set] = vals.v[row+1][set] - vals.v[row][set];
          vals.dudy[p][set] = vals.u[col+2][set] - vals.u[col][set];
          vals.dvdy[p][set] = vals.v[col+2][set] - vals.v[col][set];
        end
      end
    end

    // Which bounds apply
    // Every product b_i d is below 2^128 exactly when the largest |b_i| of a pixel times the
    // largest difference of the set is.
    for (int set = 0; set < nuv; set++) begin
      bit quad_ok = 1'b1;
      if (deriv_quad) begin
        for (int p = 0; p < 4; p++) begin
          if (!(car_ref_abs(vals.u[p][set]) < CarRefUvQuadMax)) quad_ok = 1'b0;
          if (!(car_ref_abs(vals.v[p][set]) < CarRefUvQuadMax)) quad_ok = 1'b0;
          for (int i = 0; i < 3; i++) begin
            if (!(car_ref_abs(vals.b[p][i]) * diff_max[set] < CarRefUvQuadMax)) quad_ok = 1'b0;
          end
        end
      end
      for (int p = 0; p < 4; p++) begin
        vals.uv_bounded[p][set]  = vals.checked[p] && set_in_range[set];
        vals.lod_bounded[p][set] = vals.uv_bounded[p][set] && quad_ok;
      end
    end

    // Texel scale and level
    for (int set = 0; set < nuv; set++) begin
      scale_u = 2.0 ** log2_w[set];
      scale_v = 2.0 ** log2_h[set];
      for (int p = 0; p < 4; p++) begin
        vals.dudx[p][set] *= scale_u;
        vals.dudy[p][set] *= scale_u;
        vals.dvdx[p][set] *= scale_v;
        vals.dvdy[p][set] *= scale_v;
        vals.lod[p][set] =
            car_ref_lod(vals.dudx[p][set], vals.dvdx[p][set], vals.dudy[p][set], vals.dvdy[p][set]);
      end
    end
    return vals;
  endfunction

  function real max_abs_z();
    real m = 0.0;
    for (int i = 0; i < 3; i++) if (car_ref_abs(z[i]) > m) m = car_ref_abs(z[i]);
    return m;
  endfunction

  function real max_abs_u(int set);
    real m = 0.0;
    for (int i = 0; i < 3; i++) if (car_ref_abs(u[set][i]) > m) m = car_ref_abs(u[set][i]);
    return m;
  endfunction

  function real max_abs_v(int set);
    real m = 0.0;
    for (int i = 0; i < 3; i++) if (car_ref_abs(v[set][i]) > m) m = car_ref_abs(v[set][i]);
    return m;
  endfunction
endclass

// ONE EXPECTED OUTPUT ITEM
typedef enum int {
  CarRefItemToken,
  CarRefItemPrim
} car_ref_item_e;

class car_ref_item;
  car_ref_item_e kind;
  logic [255:0] payload;
  car_ref_prim prim;
endclass
