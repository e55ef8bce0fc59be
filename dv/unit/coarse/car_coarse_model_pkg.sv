// Reference model of the coarse rasterizer for its unit testbench.
package car_coarse_model_pkg;

  import car_pkg::*;
  import car_tb_common_pkg::edge_setup, car_tb_common_pkg::edge_flip;

  localparam int TileSub  = 2048;  // subpixels per tile side
  localparam int QuadSub  = 512;
  localparam int PixelSub = 256;
  localparam int KeyRow   = 4096;
  localparam int BruteMax = 4096;  // boxes up to this many tiles are also tested tile by tile

  typedef logic signed [95:0] wide_t;

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) begin
      q = q - 1;
    end
    return q;
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return -floor_div(-a, b);
  endfunction

  function automatic wide_t mul_w(logic [39:0] w, longint v);
    wide_t a;
    wide_t b;
    a = wide_t'({56'd0, w});
    b = v;
    return a * b;
  endfunction

  class coarse_tri;
    int          id;
    bit          is_token;
    int          slot;
    longint      vx[3];
    longint      vy[3];
    int          clip_x0;
    int          clip_y0;
    int          clip_x1;
    int          clip_y1;
    bit          msaa4x;
    int          pat_x[4];
    int          pat_y[4];
    int          nuv;
    logic [39:0] w[3];

    // Oriented edge functions
    longint      alpha[3];
    longint      beta[3];
    longint      gamma[3];
    bit          tl[3];
    int          sx0;
    int          sx1;
    int          sy0;
    int          sy1;
    int          tx0;
    int          ty0;
    int          tx1;
    int          ty1;
    car_tri_t    rec;

    // Expected tiles, keyed by ty * 4096 + tx
    bit          exp_accept[int];
    logic [15:0] exp_mask[int];
    bit          row_empty[int];
    int          exp_count;
    int          model_errors;

    // Received tiles
    bit          got_accept[int];
    logic [15:0] got_mask[int];
    int          got_count;

    function new(int id);
      this.id = id;
      is_token = 0;
      got_count = 0;
      exp_count = 0;
      model_errors = 0;
    endfunction

    function bit pass(int i, longint value);
      return (value > 0) || (value == 0 && tl[i]);
    endfunction

    function longint edge_at(int i, longint x, longint y);
      return alpha[i] * x + beta[i] * y + gamma[i];
    endfunction

    function int tiles_in_box();
      return (tx1 - tx0 + 1) * (ty1 - ty0 + 1);
    endfunction

    // TOKEN
    function void make_token(int slot_value);
      is_token = 1;
      slot = slot_value;
      rec = '0;
      rec.kind = CarItemToken;
      rec.slot = car_slot_t'(slot_value);
    endfunction

    // TRIANGLE SETUP
    // Returns zero when setup would cull the triangle (zero area or box outside the clip).
    function bit setup();
      longint area2;
      longint min_x;
      longint max_x;
      longint min_y;
      longint max_y;
      longint px0;
      longint px1;
      longint py0;
      longint py1;

      area2 = edge_setup(vx, vy, alpha, beta, gamma);
      if (area2 == 0) return 0;
      if (area2 < 0) edge_flip(alpha, beta, gamma);
      for (int i = 0; i < 3; i++) begin
        tl[i] = (alpha[i] > 0) || (alpha[i] == 0 && beta[i] > 0);
      end

      min_x = vx[0];
      max_x = vx[0];
      min_y = vy[0];
      max_y = vy[0];
      for (int i = 1; i < 3; i++) begin
        if (vx[i] < min_x) min_x = vx[i];
        if (vx[i] > max_x) max_x = vx[i];
        if (vy[i] < min_y) min_y = vy[i];
        if (vy[i] > max_y) max_y = vy[i];
      end
      px0 = floor_div(min_x, PixelSub);
      px1 = floor_div(max_x, PixelSub);
      py0 = floor_div(min_y, PixelSub);
      py1 = floor_div(max_y, PixelSub);
      if (px0 < clip_x0) px0 = clip_x0;
      if (py0 < clip_y0) py0 = clip_y0;
      if (px1 > clip_x1) px1 = clip_x1;
      if (py1 > clip_y1) py1 = clip_y1;
      if (px0 > px1 || py0 > py1) return 0;
      tx0 = int'(px0 / 8);
      tx1 = int'(px1 / 8);
      ty0 = int'(py0 / 8);
      ty1 = int'(py1 / 8);

      if (msaa4x) begin
        sx0 = 255;
        sx1 = 0;
        sy0 = 255;
        sy1 = 0;
        for (int s = 0; s < 4; s++) begin
          if (pat_x[s] < sx0) sx0 = pat_x[s];
          if (pat_x[s] > sx1) sx1 = pat_x[s];
          if (pat_y[s] < sy0) sy0 = pat_y[s];
          if (pat_y[s] > sy1) sy1 = pat_y[s];
        end
      end else begin
        sx0 = 128;
        sx1 = 128;
        sy0 = 128;
        sy1 = 128;
      end

      rec = '0;
      rec.kind = CarItemPrim;
      rec.slot = car_slot_t'(slot);
      for (int i = 0; i < 3; i++) begin
        longint e0;
        wide_t  product;
        e0 = edge_at(i, longint'(tx0) * TileSub, longint'(ty0) * TileSub);
        rec.e[i] = car_edge_t'(e0);
        product = mul_w(w[i], e0);
        rec.ahat[i] = car_ahat_t'(product);
        rec.alpha[i] = car_ab_t'(alpha[i]);
        rec.beta[i] = car_ab_t'(beta[i]);
        product = mul_w(w[i], alpha[i]);
        rec.walpha[i] = car_wab_t'(product);
        product = mul_w(w[i], beta[i]);
        rec.wbeta[i] = car_wab_t'(product);
        rec.top_left[i] = tl[i];
      end
      rec.tiles.x0 = car_tile_coord_t'(tx0);
      rec.tiles.x1 = car_tile_coord_t'(tx1);
      rec.tiles.y0 = car_tile_coord_t'(ty0);
      rec.tiles.y1 = car_tile_coord_t'(ty1);
      rec.clip.x0 = car_pix_t'(clip_x0);
      rec.clip.x1 = car_pix_t'(clip_x1);
      rec.clip.y0 = car_pix_t'(clip_y0);
      rec.clip.y1 = car_pix_t'(clip_y1);
      rec.msaa4x = msaa4x;
      for (int s = 0; s < 4; s++) begin
        rec.pattern[s].x = 8'(pat_x[s]);
        rec.pattern[s].y = 8'(pat_y[s]);
      end
      rec.sbox.x0 = 8'(sx0);
      rec.sbox.x1 = 8'(sx1);
      rec.sbox.y0 = 8'(sy0);
      rec.sbox.y1 = 8'(sy1);
      rec.nuv = 2'(nuv);
      return 1;
    endfunction

    // BOX TESTS
    // Largest and smallest edge value over the four corners of a box, found by evaluating all four.
    function void box_range(int i, longint x0, longint x1, longint y0, longint y1,
                            output longint hi, output longint lo);
      longint v[4];
      v[0] = edge_at(i, x0, y0);
      v[1] = edge_at(i, x1, y0);
      v[2] = edge_at(i, x0, y1);
      v[3] = edge_at(i, x1, y1);
      hi = v[0];
      lo = v[0];
      for (int c = 1; c < 4; c++) begin
        if (v[c] > hi) hi = v[c];
        if (v[c] < lo) lo = v[c];
      end
    endfunction

    // Whether some sample of the quad at (qx, qy) passes edge i, trying all of them
    function bit quad_edge_reached(int i, longint qx, longint qy);
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < 4; s++) begin
          longint x;
          longint y;
          x = qx + PixelSub * (p % 2) + (msaa4x ? pat_x[s] : 128);
          y = qy + PixelSub * (p / 2) + (msaa4x ? pat_y[s] : 128);
          if (pass(i, edge_at(i, x, y))) return 1;
        end
      end
      return 0;
    endfunction

    function void tile_eval(int tx, int ty, output bit reject, output bit accept,
                            output logic [15:0] mask);
      longint bx;
      longint by;
      longint hi;
      longint lo;
      bx = longint'(tx) * TileSub;
      by = longint'(ty) * TileSub;
      reject = 0;
      accept = 1;
      for (int i = 0; i < 3; i++) begin
        box_range(i, bx + sx0, bx + 7 * PixelSub + sx1, by + sy0, by + 7 * PixelSub + sy1, hi, lo);
        if (!pass(i, hi)) reject = 1;
        if (!pass(i, lo)) accept = 0;
      end
      mask = '0;
      if (reject) return;
      for (int q = 0; q < 16; q++) begin
        longint qx;
        longint qy;
        bit     ok;
        qx = bx + QuadSub * (q % 4);
        qy = by + QuadSub * (q / 4);
        ok = 1;
        for (int i = 0; i < 3; i++) begin
          if (!quad_edge_reached(i, qx, qy)) ok = 0;
        end
        mask[q] = ok;
      end
      if (accept) mask = '1;
    endfunction

    // Tiles of a row that pass the reject test, as the intersection of the three half-lines.
    function void row_interval(int ty, output int lo, output int hi);
      longint first;
      longint last;
      first = tx0;
      last = tx1;
      for (int i = 0; i < 3; i++) begin
        longint step;
        longint ox;
        longint oy;
        longint c;
        step = longint'(TileSub) * alpha[i];
        ox = (alpha[i] > 0) ? (7 * PixelSub + sx1) : sx0;
        oy = (beta[i] > 0) ? (7 * PixelSub + sy1) : sy0;
        c = edge_at(i, ox, longint'(ty) * TileSub + oy) - (tl[i] ? 0 : 1);
        if (step > 0) begin
          longint bound = ceil_div(-c, step);
          if (bound > first) first = bound;
        end else if (step < 0) begin
          longint bound = floor_div(c, -step);
          if (bound < last) last = bound;
        end else if (c < 0) begin
          first = last + 1;
        end
      end
      if (first > last) begin
        lo = 1;
        hi = 0;
      end else begin
        lo = int'(first);
        hi = int'(last);
      end
    endfunction

    function void compute_expected();
      bit          reject;
      bit          accept;
      logic [15:0] mask;
      int          lo;
      int          hi;
      exp_count = 0;
      for (int ty = ty0; ty <= ty1; ty++) begin
        row_interval(ty, lo, hi);
        row_empty[ty] = lo > hi;
        for (int tx = lo; tx <= hi; tx++) begin
          tile_eval(tx, ty, reject, accept, mask);
          if (reject) begin
            $error("model: tile (%0d,%0d) of triangle %0d inside the row interval is rejected",
                   tx, ty, id);
            model_errors++;
          end
          if (!reject && mask != '0) begin
            exp_accept[ty * KeyRow + tx] = accept;
            exp_mask[ty * KeyRow + tx] = mask;
            exp_count++;
          end
        end
      end
      if (tiles_in_box() <= BruteMax) begin
        for (int ty = ty0; ty <= ty1; ty++) begin
          row_interval(ty, lo, hi);
          for (int tx = tx0; tx <= tx1; tx++) begin
            tile_eval(tx, ty, reject, accept, mask);
            if (reject != !(tx >= lo && tx <= hi)) begin
              $error("model: row interval and corner test differ at (%0d,%0d) of triangle %0d",
                     tx, ty, id);
              model_errors++;
            end
          end
        end
      end
    endfunction

    // SAMPLE COVERAGE
    function bit covered(longint x, longint y);
      for (int i = 0; i < 3; i++) begin
        if (!pass(i, edge_at(i, x, y))) return 0;
      end
      return 1;
    endfunction

    // Checks one tile's received mask and accept flag against every sample in it.
    function int sample_check(int tx, int ty);
      int          key;
      int          errors;
      int          samples;
      logic [15:0] need;
      bit          all_covered;
      key = ty * KeyRow + tx;
      errors = 0;
      need = '0;
      all_covered = 1;
      samples = msaa4x ? 4 : 1;
      for (int py = 0; py < 8; py++) begin
        for (int px = 0; px < 8; px++) begin
          for (int s = 0; s < samples; s++) begin
            longint x;
            longint y;
            x = longint'(tx) * TileSub + px * PixelSub + (msaa4x ? pat_x[s] : 128);
            y = longint'(ty) * TileSub + py * PixelSub + (msaa4x ? pat_y[s] : 128);
            if (covered(x, y)) begin
              need[(py / 2) * 4 + px / 2] = 1'b1;
            end else begin
              all_covered = 0;
            end
          end
        end
      end
      if (need != '0 && !got_mask.exists(key)) begin
        $error("triangle %0d: tile (%0d,%0d) has covered samples but was not sent", id, tx, ty);
        errors++;
      end
      if (got_mask.exists(key)) begin
        if ((need & ~got_mask[key]) != '0) begin
          $error("triangle %0d: tile (%0d,%0d) mask %04h misses covered quads %04h", id, tx, ty,
                 got_mask[key], need);
          errors++;
        end
        if (got_accept[key] && !all_covered) begin
          $error("triangle %0d: tile (%0d,%0d) accepted with an uncovered sample", id, tx, ty);
          errors++;
        end
      end
      return errors;
    endfunction

    // RECEIVED TILE
    function int check_tile(car_tile_t t);
      int tx;
      int ty;
      int key;
      int errors;
      tx = int'(t.tile_x);
      ty = int'(t.tile_y);
      key = ty * KeyRow + tx;
      errors = 0;
      if (tx < tx0 || tx > tx1 || ty < ty0 || ty > ty1) begin
        $error("triangle %0d: tile (%0d,%0d) outside the box", id, tx, ty);
        return 1;
      end
      if (got_mask.exists(key)) begin
        $error("triangle %0d: tile (%0d,%0d) sent twice", id, tx, ty);
        errors++;
      end
      got_mask[key] = t.quad_mask;
      got_accept[key] = t.accept;
      got_count++;
      if (!exp_mask.exists(key)) begin
        $error("triangle %0d: tile (%0d,%0d) sent but the model rejects it or has no quad", id,
               tx, ty);
        errors++;
      end else begin
        if (t.quad_mask !== exp_mask[key]) begin
          $error("triangle %0d: tile (%0d,%0d) quad mask %04h, model %04h", id, tx, ty,
                 t.quad_mask, exp_mask[key]);
          errors++;
        end
        if (t.accept !== exp_accept[key]) begin
          $error("triangle %0d: tile (%0d,%0d) accept %0b, model %0b", id, tx, ty, t.accept,
                 exp_accept[key]);
          errors++;
        end
      end
      for (int i = 0; i < 3; i++) begin
        longint    e;
        car_ahat_t ahat;
        e = edge_at(i, longint'(tx) * TileSub, longint'(ty) * TileSub);
        ahat = car_ahat_t'(mul_w(w[i], e));
        if (t.e[i] !== car_edge_t'(e)) begin
          $error("triangle %0d: tile (%0d,%0d) E%0d %0d, model %0d", id, tx, ty, i, t.e[i], e);
          errors++;
        end
        if (t.ahat[i] !== ahat) begin
          $error("triangle %0d: tile (%0d,%0d) A-hat%0d %h, model %h", id, tx, ty, i, t.ahat[i],
                 ahat);
          errors++;
        end
      end
      if (t.slot !== rec.slot || t.alpha !== rec.alpha || t.beta !== rec.beta ||
          t.walpha !== rec.walpha || t.wbeta !== rec.wbeta || t.top_left !== rec.top_left ||
          t.clip !== rec.clip || t.msaa4x !== rec.msaa4x || t.pattern !== rec.pattern ||
          t.nuv !== rec.nuv) begin
        $error("triangle %0d: tile (%0d,%0d) per-triangle fields differ from the record", id, tx,
               ty);
        errors++;
      end
      return errors;
    endfunction

    // Tiles whose samples are tested at the end: the whole box when small, else a random set
    // and the first sent tiles.
    function void pick_sample_tiles(int limit, ref int picked[$]);
      picked.delete();
      if (tiles_in_box() <= limit) begin
        for (int ty = ty0; ty <= ty1; ty++) begin
          for (int tx = tx0; tx <= tx1; tx++) begin
            picked.push_back(ty * KeyRow + tx);
          end
        end
        return;
      end
      for (int n = 0; n < limit / 2; n++) begin
        int tx = tx0 + int'($urandom_range(tx1 - tx0));
        int ty = ty0 + int'($urandom_range(ty1 - ty0));
        picked.push_back(ty * KeyRow + tx);
      end
      foreach (exp_mask[key]) begin
        if (picked.size() >= limit) break;
        picked.push_back(key);
      end
    endfunction

  endclass

endpackage
