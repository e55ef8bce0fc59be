package car_tb_pkg;

  import car_pkg::*;
  import car_tb_common_pkg::*;

  // BIN_CTRL, [0] bin_en, staged
  localparam logic [CarApbAddrW-1:0] CarTbRegBinCtrl = 12'h02c;

  // FP32 CONVERSION
  // Round to nearest even, flush results below the normal range to zero.
  function automatic logic [31:0] fp32(real value);
    logic [63:0] bits = $realtobits(value);
    logic        sign = bits[63];
    logic [10:0] exp64 = bits[62:52];
    logic [51:0] mant = bits[51:0];
    int          exp32;
    logic [30:0] mag;

    if (exp64 == 11'h7ff) return (mant == 0) ? {sign, 8'hff, 23'd0} : CarFpQnan;
    if (exp64 == 0) return {sign, 31'd0};
    exp32 = int'(exp64) - 1023 + 127;
    if (exp32 >= 255) return {sign, 8'hff, 23'd0};
    if (exp32 <= 0) return {sign, 31'd0};
    mag = {exp32[7:0], mant[51:29]};
    if (mant[28] && ((|mant[27:0]) || mant[29])) mag = mag + 31'd1;
    return {sign, mag};
  endfunction

  // INPUT ITEMS
  typedef struct {
    logic [255:0] data;
    bit           token;
    bit           last;
  } car_tb_beat_t;

  typedef struct {
    real x;
    real y;
    real z;
    real w;
    real u0;
    real v0;
    real u1;
    real v1;
  } car_tb_vtx_t;

  typedef struct {
    bit       msaa4x;
    bit [1:0] cull;
    bit       front_ccw;
    bit       deriv_quad;
    bit [1:0] uv_sets;
    bit [3:0] log2_w0;
    bit [3:0] log2_h0;
    bit [3:0] log2_w1;
    bit [3:0] log2_h1;
    bit [31:0] prim_base;
  } car_tb_draw_t;

  function automatic car_tb_draw_t draw_default();
    car_tb_draw_t draw;
    draw.msaa4x     = 1'b0;
    draw.cull       = 2'd0;
    draw.front_ccw  = 1'b0;
    draw.deriv_quad = 1'b0;
    draw.uv_sets    = 2'd0;
    draw.log2_w0    = 4'd8;
    draw.log2_h0    = 4'd8;
    draw.log2_w1    = 4'd6;
    draw.log2_h1    = 4'd7;
    draw.prim_base  = 32'd0;
    return draw;
  endfunction

  function automatic car_tb_draw_t draw_random();
    car_tb_draw_t draw;
    draw.msaa4x     = rng.chance(50);
    draw.cull       = 2'(rng.range(0, 3));
    draw.front_ccw  = rng.chance(50);
    draw.deriv_quad = rng.chance(50);
    draw.uv_sets    = 2'(rng.range(0, 3));
    draw.log2_w0    = 4'(rng.range(0, 15));
    draw.log2_h0    = 4'(rng.range(0, 15));
    draw.log2_w1    = 4'(rng.range(0, 15));
    draw.log2_h1    = 4'(rng.range(0, 15));
    draw.prim_base  = rng.u32();
    return draw;
  endfunction

  // Reserved and pass-through bits get random values
  function automatic logic [255:0] token_data(car_tb_draw_t draw);
    logic [255:0] data = rng.bits256();
    data[0]     = draw.msaa4x;
    data[2:1]   = draw.cull;
    data[3]     = draw.front_ccw;
    data[4]     = draw.deriv_quad;
    data[6:5]   = draw.uv_sets;
    data[11:8]  = draw.log2_w0;
    data[15:12] = draw.log2_h0;
    data[19:16] = draw.log2_w1;
    data[23:20] = draw.log2_h1;
    data[63:32] = draw.prim_base;
    return data;
  endfunction

  // Bin token in the binner's layout; with noise, every field that the block ignores is random
  function automatic logic [255:0] bin_token_data(int x0, int y0, int x1, int y1, bit noise = 1'b0);
    logic [255:0] data = noise ? rng.bits256() : '0;
    if (!noise) begin
      data[11:8]   = 4'(rng.range(0, 15));
      data[27:16]  = 12'(rng.range(0, 4095));
      data[119:96] = 24'(rng.u32());
    end
    return bin_token_rect(data, x0, y0, x1, y1);
  endfunction

  function automatic logic [255:0] vertex_data(car_tb_vtx_t vertex);
    return {fp32(vertex.v1), fp32(vertex.u1), fp32(vertex.v0), fp32(vertex.u0),
            fp32(vertex.w), fp32(vertex.z), fp32(vertex.y), fp32(vertex.x)};
  endfunction

  // Vertex at a subpixel position with random attributes
  function automatic car_tb_vtx_t vtx_sub(int x, int y, int w_log2_max = 4);
    car_tb_vtx_t vertex;
    vertex.x  = real'(x) / 256.0;
    vertex.y  = real'(y) / 256.0;
    vertex.z  = rng.uniform(-1.0, 1.0);
    vertex.w  = $pow(2.0, rng.uniform(0.0, real'(w_log2_max)));
    vertex.u0 = rng.uniform(-4.0, 4.0);
    vertex.v0 = rng.uniform(-4.0, 4.0);
    vertex.u1 = rng.uniform(0.0, 1.0);
    vertex.v1 = rng.uniform(0.0, 1.0);
    return vertex;
  endfunction

  // GEOMETRY FRONT END
  class car_front;
    car_tb_beat_t beats[$];
    int unsigned  triangles;
    int unsigned  tokens;

    function void raw(logic [255:0] data, bit token, bit last);
      car_tb_beat_t beat;
      beat.data  = data;
      beat.token = token;
      beat.last  = last;
      beats.push_back(beat);
    endfunction

    function void token(car_tb_draw_t draw, bit last = 1'b1);
      raw(token_data(draw), 1'b1, last);
      tokens++;
    endfunction

    function void bin_token(int x0, int y0, int x1, int y1, bit noise = 1'b0);
      raw(bin_token_data(x0, y0, x1, y1, noise), 1'b1, 1'b1);
      tokens++;
    endfunction

    function void tri_data(logic [255:0] data0, logic [255:0] data1, logic [255:0] data2);
      raw(data0, 1'b0, 1'b0);
      raw(data1, 1'b0, 1'b0);
      raw(data2, 1'b0, 1'b1);
      triangles++;
    endfunction

    function void triangle(car_tb_vtx_t vertex0, car_tb_vtx_t vertex1, car_tb_vtx_t vertex2);
      tri_data(vertex_data(vertex0), vertex_data(vertex1), vertex_data(vertex2));
    endfunction

    // Random first vertex and, when allowed, random winding
    function void tri_shuffled(car_tb_vtx_t a, car_tb_vtx_t b, car_tb_vtx_t c, bit flip_ok = 1'b1);
      car_tb_vtx_t vertices[3];
      int          first = rng.range(0, 2);
      bit          flip  = flip_ok && rng.chance(50);
      vertices[0] = a;
      vertices[1] = flip ? c : b;
      vertices[2] = flip ? b : c;
      triangle(vertices[first], vertices[(first + 1) % 3], vertices[(first + 2) % 3]);
    endfunction
  endclass

  // MESH GENERATORS
  typedef struct {
    car_tb_vtx_t a;
    car_tb_vtx_t b;
    car_tb_vtx_t c;
  } car_tb_tri_t;

  // Grid over [x0, x1] by [y0, y1] subpixels. Interior vertices move by up to jitter subpixels,
  // boundary vertices only along their edge. Triangle order is shuffled.
  function automatic void mesh(car_front front, int x0, int y0, int x1, int y1, int nx, int ny,
                               int jitter, int w_log2_max = 4);
    car_tb_vtx_t grid[][];
    car_tb_tri_t list[$];
    car_tb_tri_t item;
    int          cell_w = (x1 - x0) / nx;
    int          cell_h = (y1 - y0) / ny;
    grid = new[nx + 1];
    for (int i = 0; i <= nx; i++) begin
      grid[i] = new[ny + 1];
      for (int j = 0; j <= ny; j++) begin
        int x = (i == nx) ? x1 : x0 + i * cell_w;
        int y = (j == ny) ? y1 : y0 + j * cell_h;
        if (i > 0 && i < nx) x += rng.range(-jitter, jitter);
        if (j > 0 && j < ny) y += rng.range(-jitter, jitter);
        grid[i][j] = vtx_sub(x, y, w_log2_max);
      end
    end
    for (int i = 0; i < nx; i++) begin
      for (int j = 0; j < ny; j++) begin
        if (rng.chance(50)) begin
          item = '{grid[i][j], grid[i+1][j], grid[i+1][j+1]};
          list.push_back(item);
          item = '{grid[i][j], grid[i+1][j+1], grid[i][j+1]};
          list.push_back(item);
        end else begin
          item = '{grid[i][j], grid[i+1][j], grid[i][j+1]};
          list.push_back(item);
          item = '{grid[i+1][j], grid[i+1][j+1], grid[i][j+1]};
          list.push_back(item);
        end
      end
    end
    for (int n = list.size() - 1; n > 0; n--) begin
      int k = rng.range(0, n);
      item = list[n];
      list[n] = list[k];
      list[k] = item;
    end
    foreach (list[n]) front.tri_shuffled(list[n].a, list[n].b, list[n].c);
  endfunction

  // Closed fan over a rectangle: ring points on the boundary, one shared vertex inside
  function automatic void fan(car_front front, int x0, int y0, int x1, int y1, int cx, int cy,
                              int per_side);
    int          ring_x[$];
    int          ring_y[$];
    car_tb_vtx_t ring[$];
    car_tb_vtx_t center = vtx_sub(cx, cy);
    for (int k = 0; k < per_side; k++) begin
      ring_x.push_back(x0 + (x1 - x0) * k / per_side);
      ring_y.push_back(y0);
    end
    for (int k = 0; k < per_side; k++) begin
      ring_x.push_back(x1);
      ring_y.push_back(y0 + (y1 - y0) * k / per_side);
    end
    for (int k = 0; k < per_side; k++) begin
      ring_x.push_back(x1 - (x1 - x0) * k / per_side);
      ring_y.push_back(y1);
    end
    for (int k = 0; k < per_side; k++) begin
      ring_x.push_back(x0);
      ring_y.push_back(y1 - (y1 - y0) * k / per_side);
    end
    foreach (ring_x[k]) ring.push_back(vtx_sub(ring_x[k], ring_y[k]));
    foreach (ring[k]) front.tri_shuffled(center, ring[k], ring[(k + 1) % ring.size()]);
  endfunction

  // Triangle of area_pixels pixels with random shape, centered in a box
  function automatic void random_tri(car_front front, int box_x, int box_y, int box_size,
                                     real area_pixels, int w_log2_max = 16);
    real         px[3];
    real         py[3];
    real         area;
    real         scale;
    real         mx;
    real         my;
    car_tb_vtx_t vertices[3];
    do begin
      for (int k = 0; k < 3; k++) begin
        px[k] = rng.uniform(0.0, 1.0);
        py[k] = rng.uniform(0.0, 1.0);
      end
      area = 0.5 * ((px[1] - px[0]) * (py[2] - py[0]) - (px[2] - px[0]) * (py[1] - py[0]));
      if (area < 0) area = -area;
    end while (area < 0.02);
    scale = $sqrt(area_pixels / area);
    mx = (px[0] + px[1] + px[2]) / 3.0;
    my = (py[0] + py[1] + py[2]) / 3.0;
    for (int k = 0; k < 3; k++) begin
      int sx = $rtoi(((px[k] - mx) * scale + real'(box_size) / 2.0) * 256.0) + box_x * 256;
      int sy = $rtoi(((py[k] - my) * scale + real'(box_size) / 2.0) * 256.0) + box_y * 256;
      vertices[k] = vtx_sub(sx, sy, w_log2_max);
    end
    front.triangle(vertices[0], vertices[1], vertices[2]);
  endfunction

  // Floor plane seen at a grazing angle, w from 1 to far_w. Eye-space floor y = -1, focal length
  // focal pixels, so a point (X, Z) lands at (cx + focal X / Z, cy + focal / Z).
  function automatic void floor_plane(car_front front, int cx, int cy, real focal, real far_w,
                                      bit far_first);
    car_tb_vtx_t corner[4];
    real         ex[4] = '{-1.0, 1.0, 1.0, -1.0};
    real         ez[4];
    ez[0] = far_w;
    ez[1] = far_w;
    ez[2] = 1.0;
    ez[3] = 1.0;
    for (int k = 0; k < 4; k++) begin
      real x_eye = ex[k] * (k < 2 ? far_w : 1.0);
      corner[k].x  = $floor((real'(cx) + focal * x_eye / ez[k]) * 256.0) / 256.0;
      corner[k].y  = $floor((real'(cy) + focal / ez[k]) * 256.0) / 256.0;
      corner[k].z  = 1.0 - 1.0 / ez[k];
      corner[k].w  = ez[k];
      corner[k].u0 = x_eye;
      corner[k].v0 = ez[k];
      corner[k].u1 = x_eye / 16.0;
      corner[k].v1 = ez[k] / 64.0;
    end
    if (far_first) begin
      front.triangle(corner[0], corner[1], corner[2]);
      front.triangle(corner[1], corner[2], corner[3]);
    end else begin
      front.triangle(corner[2], corner[3], corner[0]);
      front.triangle(corner[3], corner[0], corner[1]);
    end
  endfunction

  // CLOSED MESH CHECKER
  // Counts the coverage of every sample of the region's pixels from the output quad beats.
  class car_mesh_check;
    bit          active;
    int          x0;
    int          y0;
    int          x1;
    int          y1;
    bit          msaa4x;
    int          sx[4];
    int          sy[4];
    int          count[longint];
    int unsigned quads;

    function void start(int rx0, int ry0, int rx1, int ry1, bit four, car_state_regs_t regs);
      active = 1'b1;
      x0 = rx0;
      y0 = ry0;
      x1 = rx1;
      y1 = ry1;
      msaa4x = four;
      for (int s = 0; s < 4; s++) begin
        sx[s] = four ? int'(regs.pattern[s].x) : 128;
        sy[s] = four ? int'(regs.pattern[s].y) : 128;
      end
      count.delete();
      quads = 0;
    endfunction

    static function longint key(int px, int py, int s);
      return (longint'(py) * 65536 + longint'(px)) * 4 + s;
    endfunction

    function void quad(logic [207:0] user);
      int qx = int'(user[15:2]);
      int qy = int'(user[29:16]);
      logic [15:0] mask = user[45:30];
      if (!active) return;
      quads++;
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < 4; s++) begin
          if (mask[4*p+s]) begin
            if (!msaa4x && s != 0) begin
              tb_fail($sformatf("mesh: 1x quad (%0d,%0d) has mask bit %0d", qx, qy, 4*p+s));
            end else begin
              count[key(2*qx + p % 2, 2*qy + p / 2, s)]++;
            end
          end
        end
      end
    endfunction

    // Inside strictly: exactly once. On the boundary: at most once. Outside: never.
    function int unsigned check(string name);
      int unsigned errors;
      int unsigned interior;
      longint      k;
      for (int py = y0 / 256 - 1; py <= y1 / 256 + 1; py++) begin
        for (int px = x0 / 256 - 1; px <= x1 / 256 + 1; px++) begin
          for (int s = 0; s < (msaa4x ? 4 : 1); s++) begin
            int sample_x = 256 * px + sx[s];
            int sample_y = 256 * py + sy[s];
            int seen = count.exists(key(px, py, s)) ? count[key(px, py, s)] : 0;
            bit strict = sample_x > x0 && sample_x < x1 && sample_y > y0 && sample_y < y1;
            bit closed = sample_x >= x0 && sample_x <= x1 && sample_y >= y0 && sample_y <= y1;
            if (strict) interior++;
            if ((strict && seen != 1) || (!closed && seen != 0) || seen > 1) begin
              if (errors < 10) begin
                tb_fail($sformatf("%s: sample %0d of pixel (%0d,%0d) at (%0d,%0d) covered %0d times",
                                  name, s, px, py, sample_x, sample_y, seen));
              end
              errors++;
            end
          end
        end
      end
      if (count.first(k)) begin
        do begin
          int px = int'((k / 4) % 65536);
          int py = int'((k / 4) / 65536);
          if (px < x0 / 256 - 1 || px > x1 / 256 + 1 || py < y0 / 256 - 1 || py > y1 / 256 + 1) begin
            if (errors < 10) tb_fail($sformatf("%s: pixel (%0d,%0d) covered outside the mesh", name, px, py));
            errors++;
          end
        end while (count.next(k));
      end
      if (interior == 0) tb_fail($sformatf("%s: no sample strictly inside the region", name));
      $display("MESH %s: %0d samples inside, %0d quads, %0d errors", name, interior, quads, errors);
      active = 1'b0;
      return errors;
    endfunction
  endclass

endpackage
