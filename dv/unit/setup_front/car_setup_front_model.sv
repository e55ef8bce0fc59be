package car_setup_front_model;
  import car_pkg::*;
  import car_tb_common_pkg::edge_setup, car_tb_common_pkg::edge_flip;

  localparam longint Band = 64'sd8388608;  // 2^23 subpixels

  typedef struct {
    bit [255:0]      data;
    bit              token;
    bit              last;
    bit              commit;       // commit new registers at this beat's handshake
    car_state_regs_t commit_regs;
    int unsigned     gap;          // idle cycles before the beat
  } beat_s;

  typedef struct {
    int unsigned tri_in;
    int unsigned culled;
    int unsigned rejected;
    int unsigned malformed;
    int unsigned err_invalid;
    int unsigned err_guard;
  } counts_s;

  function automatic bit not_finite(bit [31:0] f);
    return f[30:23] == 8'hff;
  endfunction

  function automatic bit [31:0] flushed(bit [31:0] f);
    if (f[30:23] == 8'h00) return {f[31], 31'b0};
    return f;
  endfunction

  // FP32 to real from the encoding, so no shortreal support is needed
  function automatic real fp32_to_real(bit [31:0] f);
    real magnitude;
    int  exponent;
    exponent = int'(f[30:23]);
    if (exponent == 0) magnitude = 0.0;
    else magnitude = (1.0 + real'(f[22:0]) / 8388608.0) * (2.0 ** (exponent - 127));
    return f[31] ? -magnitude : magnitude;
  endfunction

  // Real to FP32, rounded to nearest even; normal range only
  function automatic bit [31:0] real_to_fp32(real value);
    bit [63:0] d;
    bit [24:0] mantissa;
    int        exponent;
    d = $realtobits(value);
    if (d[62:52] == 0) return {d[63], 31'b0};
    exponent = int'(d[62:52]) - 1023 + 127;
    mantissa = {2'b01, d[51:29]};
    if (d[28] && ((|d[27:0]) || mantissa[0])) mantissa = mantissa + 1;
    if (mantissa[24]) begin
      mantissa = mantissa >> 1;
      exponent++;
    end
    return {d[63], 8'(exponent), mantissa[22:0]};
  endfunction

  // x*256 rounded to nearest, ties to even, with an out-of-range marker
  function automatic longint snap(bit [31:0] f, output bit outside);
    real    scaled;
    real    low;
    real    frac;
    longint n;
    outside = 0;
    if (not_finite(f)) begin
      outside = 1;
      return 0;
    end
    scaled = fp32_to_real(flushed(f)) * 256.0;
    if (scaled >= 1.0e12 || scaled <= -1.0e12) begin
      outside = 1;
      return 0;
    end
    low  = $floor(scaled);
    frac = scaled - low;
    n    = longint'(low);
    if (frac > 0.5) n = n + 1;
    else if (frac == 0.5 && (n % 2 != 0)) n = n + 1;
    return n;
  endfunction

  function automatic longint floor_div(longint a, longint b);
    return longint'($floor(real'(a) / real'(b)));
  endfunction

  class front_model;
    int unsigned             slots;
    car_token_t              token;  // last ordinary token, its draw modes
    car_state_regs_t         snapshot;
    bit                      bin_on;
    longint                  bin_x0;
    longint                  bin_x1;  // inclusive
    longint                  bin_y0;
    longint                  bin_y1;
    car_state_regs_t         regs;  // committed set as the driver will present it
    bit              [ 31:0] counter;
    int unsigned             slot_next;
    beat_s                   packet                                               [$];
    bit                      continuation_damaged;
    counts_s                 counts;
    car_edge_rec_t           expected                                             [$];
    bit              [255:0] payloads                                             [$];

    function new(int unsigned slots);
      this.slots = slots;
      reset();
    endfunction

    function void reset();
      token     = '0;
      snapshot  = CarStateRegsReset;
      regs      = CarStateRegsReset;
      bin_on    = 0;
      counter   = 0;
      slot_next = 0;
      packet.delete();
      continuation_damaged = 0;
      counts               = '{default: 0};
      expected.delete();
      payloads.delete();
    endfunction

    function int unsigned uv_sets();
      return (token.uv_sets == 3) ? 2 : token.uv_sets;
    endfunction

    // Feed one beat in stream order
    function void push(beat_s beat);
      if (beat.token) begin
        if (packet.size() != 0) begin
          end_damaged();
          continuation_damaged = 1;
        end
        // A bin token loads the bin clip and the snapshot only
        snapshot = regs;
        if (snapshot.bin_en && beat.data[7]) begin
          car_bin_token_t bin;
          bin    = car_bin_token_t'(beat.data);
          bin_on = 1;
          bin_x0 = longint'(bin.x0);
          bin_y0 = longint'(bin.y0);
          bin_x1 = longint'(bin.x1) - 1;
          bin_y1 = longint'(bin.y1) - 1;
        end else begin
          token   = car_token_t'(beat.data);
          counter = token.prim_base;
          if (!snapshot.bin_en) bin_on = 0;
        end
        payloads.push_back(beat.data);
        begin
          car_edge_rec_t rec;
          rec      = '0;
          rec.kind = CarItemToken;
          expected.push_back(rec);
        end
      end else begin
        packet.push_back(beat);
        if (beat.last) begin
          if (packet.size() == 3 && !continuation_damaged) begin
            triangle(packet[0].data, packet[1].data, packet[2].data, counter);
            counter = counter + 1;
            packet.delete();
          end else begin
            end_damaged();
          end
          continuation_damaged = 0;
        end
      end
      if (beat.commit) regs = beat.commit_regs;
    endfunction

    function void end_damaged();
      counter = counter + (packet.size() + 2) / 3;
      counts.malformed++;
      packet.delete();
    endfunction

    function void triangle(bit [255:0] d0, bit [255:0] d1, bit [255:0] d2, bit [31:0] id);
      car_vertex_beat_t v[3];
      longint x[3];
      longint y[3];
      longint alpha[3];
      longint beta[3];
      longint gamma[3];
      longint e[3];
      longint area;
      longint bx0;
      longint bx1;
      longint by0;
      longint by1;
      longint cx0;
      longint cx1;
      longint cy0;
      longint cy1;
      longint ix0;
      longint ix1;
      longint iy0;
      longint iy1;
      bit bad;
      bit out;
      bit outside;
      bit front;
      bit cull;
      bit flip;
      int unsigned   nuv;
      car_edge_rec_t rec;

      v[0] = car_vertex_beat_t'(d0);
      v[1] = car_vertex_beat_t'(d1);
      v[2] = car_vertex_beat_t'(d2);
      nuv  = uv_sets();
      counts.tri_in++;

      bad = 0;
      out = 0;
      for (int i = 0; i < 3; i++) begin
        real w;
        bad |= not_finite(v[i].x) | not_finite(v[i].y) | not_finite(v[i].z) | not_finite(v[i].w);
        w = fp32_to_real(flushed(v[i].w));
        if (!not_finite(v[i].w) && !(w > 0.0)) bad = 1;
        if (v[i].w[31]) bad = 1;
        if (nuv >= 1) bad |= not_finite(v[i].u0) | not_finite(v[i].v0);
        if (nuv >= 2) bad |= not_finite(v[i].u1) | not_finite(v[i].v1);
        x[i] = snap(v[i].x, outside);
        out |= outside;
        y[i] = snap(v[i].y, outside);
        out |= outside;
        if (x[i] < -Band || x[i] > Band - 1 || y[i] < -Band || y[i] > Band - 1) out = 1;
      end
      if (bad || out) begin
        counts.rejected++;
        if (bad) counts.err_invalid++;
        else counts.err_guard++;
        return;
      end

      area = edge_setup(x, y, alpha, beta, gamma);
      front = token.front_ccw ? (area < 0) : (area > 0);
      cull  = (area == 0)
            || (token.cull == CarCullFront && front)
            || (token.cull == CarCullBack && !front);

      // Pixel box against the clip rectangle
      bx0 = floor_div(x[0] < x[1] ? (x[0] < x[2] ? x[0] : x[2]) : (x[1] < x[2] ? x[1] : x[2]), 256);
      bx1 = floor_div(x[0] > x[1] ? (x[0] > x[2] ? x[0] : x[2]) : (x[1] > x[2] ? x[1] : x[2]), 256);
      by0 = floor_div(y[0] < y[1] ? (y[0] < y[2] ? y[0] : y[2]) : (y[1] < y[2] ? y[1] : y[2]), 256);
      by1 = floor_div(y[0] > y[1] ? (y[0] > y[2] ? y[0] : y[2]) : (y[1] > y[2] ? y[1] : y[2]), 256);
      cx0 = snapshot.vp_x0;
      cy0 = snapshot.vp_y0;
      cx1 = longint'(snapshot.vp_x0) + longint'(snapshot.vp_w) - 1;
      cy1 = longint'(snapshot.vp_y0) + longint'(snapshot.vp_h) - 1;
      if (snapshot.sc_en) begin
        if (snapshot.sc_x0 > cx0) cx0 = snapshot.sc_x0;
        if (snapshot.sc_y0 > cy0) cy0 = snapshot.sc_y0;
        if (longint'(snapshot.sc_x1) - 1 < cx1) cx1 = longint'(snapshot.sc_x1) - 1;
        if (longint'(snapshot.sc_y1) - 1 < cy1) cy1 = longint'(snapshot.sc_y1) - 1;
      end
      if (bin_on) begin
        if (bin_x0 > cx0) cx0 = bin_x0;
        if (bin_y0 > cy0) cy0 = bin_y0;
        if (bin_x1 < cx1) cx1 = bin_x1;
        if (bin_y1 < cy1) cy1 = bin_y1;
      end
      ix0 = bx0 > cx0 ? bx0 : cx0;
      ix1 = bx1 < cx1 ? bx1 : cx1;
      iy0 = by0 > cy0 ? by0 : cy0;
      iy1 = by1 < cy1 ? by1 : cy1;
      if (ix0 > ix1 || iy0 > iy1) cull = 1;
      if (cull) begin
        counts.culled++;
        return;
      end

      flip = area < 0;
      if (flip) begin
        area = -area;
        edge_flip(alpha, beta, gamma);
      end

      rec          = '0;
      rec.kind     = CarItemPrim;
      rec.slot     = car_slot_t'(slot_next);
      slot_next    = (slot_next + 1) % slots;
      rec.prim_id  = id;
      rec.front    = front;
      rec.area2    = car_edge_t'(area);
      rec.tiles.x0 = car_tile_coord_t'(ix0 / 8);
      rec.tiles.x1 = car_tile_coord_t'(ix1 / 8);
      rec.tiles.y0 = car_tile_coord_t'(iy0 / 8);
      rec.tiles.y1 = car_tile_coord_t'(iy1 / 8);
      for (int i = 0; i < 3; i++) begin
        rec.alpha[i] = car_ab_t'(alpha[i]);
        rec.beta[i] = car_ab_t'(beta[i]);
        rec.gamma[i] = car_gamma_t'(gamma[i]);
        e[i] = alpha[i] * 2048 * longint'(ix0 / 8) + beta[i] * 2048 * longint'(iy0 / 8) + gamma[i];
        rec.e[i] = car_edge_t'(e[i]);
        rec.top_left[i] = (alpha[i] > 0) || (alpha[i] == 0 && beta[i] > 0);
        rec.z[i] = flushed(v[i].z);
        rec.w[i] = flushed(v[i].w);
        rec.u0[i] = flushed(v[i].u0);
        rec.v0[i] = flushed(v[i].v0);
        rec.u1[i] = flushed(v[i].u1);
        rec.v1[i] = flushed(v[i].v1);
      end
      rec.clip.x0 = car_pix_t'(cx0);
      rec.clip.x1 = car_pix_t'(cx1);
      rec.clip.y0 = car_pix_t'(cy0);
      rec.clip.y1 = car_pix_t'(cy1);
      rec.msaa4x  = token.msaa4x;
      rec.pattern = snapshot.pattern;
      if (token.msaa4x) begin
        rec.sbox = '{x0: 8'hff, x1: 8'h00, y0: 8'hff, y1: 8'h00};
        for (int s = 0; s < CarSamples; s++) begin
          if (snapshot.pattern[s].x < rec.sbox.x0) rec.sbox.x0 = snapshot.pattern[s].x;
          if (snapshot.pattern[s].x > rec.sbox.x1) rec.sbox.x1 = snapshot.pattern[s].x;
          if (snapshot.pattern[s].y < rec.sbox.y0) rec.sbox.y0 = snapshot.pattern[s].y;
          if (snapshot.pattern[s].y > rec.sbox.y1) rec.sbox.y1 = snapshot.pattern[s].y;
        end
      end else begin
        rec.sbox = '{x0: 8'd128, x1: 8'd128, y0: 8'd128, y1: 8'd128};
      end
      rec.draw.tex        = token.tex;
      rec.draw.nuv        = 2'(nuv);
      rec.draw.deriv_quad = token.deriv_quad;
      rec.draw.front_ccw  = token.front_ccw;
      rec.draw.cull       = (token.cull == CarCullRsvd) ? CarCullNone : token.cull;
      rec.draw.msaa4x     = token.msaa4x;
      expected.push_back(rec);
    endfunction
  endclass

endpackage
