package car_tex_dp_pkg;
  import car_tex_ref_pkg::*;

  // BOUNDS
  localparam real DpLodBound   = 1.0 / 64.0;
  localparam real DpPosBound   = 1.0 / 256.0;
  localparam real DpColorBound = 1.0 / 256.0;
  localparam real DpRange      = 8192.0;      // probe positions within 2^13 texels of zero
  localparam real DpChoiceRate = 0.99;

  // Choices compared with double precision's own
  localparam int DpChoiceN      = 0;
  localparam int DpChoiceAxis   = 1;
  localparam int DpChoiceFilter = 2;
  localparam int DpChoiceLevel  = 3;
  localparam int DpChoiceFrac   = 4;
  localparam int DpChoiceTexel  = 5;
  localparam int DpChoices      = 6;

  function automatic real dp_log2(real x);
    return $ln(x) / $ln(2.0);
  endfunction

  function automatic real fp16_value(bit [15:0] h);
    int  expo = int'(h[14:10]);
    real value;
    if (expo == 0) value = real'(h[9:0]) * (2.0 ** -24);
    else value = (1.0 + real'(h[9:0]) / 1024.0) * (2.0 ** real'(expo - 15));
    return h[15] ? -value : value;
  endfunction

  function automatic bit fp32_normal(bit [31:0] x);
    return x[30:23] != 8'h00 && x[30:23] != 8'hff;
  endfunction

  function automatic bit fp32_finite(bit [31:0] x);
    return x[30:23] != 8'hff;
  endfunction

  // Wrapped coordinate of one axis, normalized
  function automatic real dp_wrap(real coord, int wrap);
    real whole = $floor(coord);
    real rest = coord - whole;
    case (wrap)
      WrapRepeat: return rest;
      WrapMirror: return ($rtoi(whole) % 2 == 0) ? rest : 1.0 - rest;
      default: begin
        if (coord < -1.0) return -1.0;
        if (coord > 2.0) return 2.0;
        return coord;
      end
    endcase
  endfunction

  // A texel index wrapped as the specification's step 6 wraps it; border is flagged
  function automatic int dp_wrap_index(longint index, int size, int wrap, output bit border);
    border = 1'b0;
    case (wrap)
      WrapRepeat: begin
        if (index < 0) return int'(index + size);
        if (index >= size) return int'(index - size);
      end
      WrapMirror: begin
        if (index < 0) return int'(-1 - index);
        if (index >= size) return int'(2 * size - 1 - index);
      end
      WrapEdge: begin
        if (index < 0) return 0;
        if (index > size - 1) return size - 1;
      end
      default: border = index < 0 || index > size - 1;
    endcase
    return int'(index);
  endfunction

  // Filter value of an 8-bit channel in [0, 1]
  function automatic real dp_channel(car_tex_ref_desc desc, bit [31:0] rgba, int ch);
    real value = real'(rgba[8*ch +: 8]) / 255.0;
    if (desc.srgb && desc.format == FmtRgba8 && ch < 3) begin
      if (value <= 0.04045) value = value / 12.92;
      else value = ((value + 0.055) / 1.055) ** 2.4;
    end
    return value;
  endfunction

  // One axis of one probe in double precision
  typedef struct {
    real pos;        // wrapped coordinate times S, less 1/2 for the linear filter
    real error;      // distance to the bit-exact P, repeat period removed
    real frac;       // fraction against the bit-exact i0
    int  index[2];
    bit  border[2];
    int  grid_index[2];   // indices of the position rounded to the 1/256 grid first
    bit  grid_border[2];
  } car_tex_dp_axis_t;

  // DOUBLE-PRECISION CHECK
  class car_tex_dp_check;
    string            name;
    car_tex_mem_store mem;

    int unsigned pixels;           // active pixels of valid requests
    int unsigned in_range;         // of those, inside the range of the bounds
    int unsigned choices_equal;
    int unsigned grid_equal;       // the same, with the specification's 1/256 grids applied first
    int unsigned miss[DpChoices];
    int unsigned lod_checked;
    int unsigned violations;
    int unsigned misses_shown;
    int unsigned misses_limit = 20;
    real         worst_lod;
    real         worst_pos;
    real         worst_color;
    bit [DpChoices-1:0] last_miss;   // choices missed by the last pixel checked

    function new(string name, car_tex_mem_store mem);
      this.name = name;
      this.mem  = mem;
      tables_init();
    endfunction

    function void violation(string message);
      violations++;
      if (violations <= 20) $display("ERROR DP %s: %s", name, message);
    endfunction

    // Every active pixel of a valid request
    function void check(car_tex_ref_req req, car_tex_ref_rsp rsp, int index = -1);
      if (rsp.malformed() || rsp.invalid() || rsp.desc == null) return;
      for (int p = 0; p < 4; p++) begin
        if (rsp.pixel[p].active) pixel(req, rsp.desc, rsp.pixel[p], index, p);
      end
    endfunction

    function void pixel(car_tex_ref_req req, car_tex_ref_desc desc, car_tex_ref_pixel px, int index, int p);
      int       mode = req.mode();
      int       n_lod;
      int       n_dp;
      int       n = px.probes_n;
      int       bias_sum = desc.lod_bias + req.bias();
      int       b_fixed = px.raw_lod + bias_sum;
      real      u = fp32_real(px.u);
      real      v = fp32_real(px.v);
      real      du = fp32_real(px.du);
      real      dv = fp32_real(px.dv);
      real      lx;
      real      ly;
      real      lod;
      real      lod_error;
      real      b_dp;
      real      lod_dp;
      real      color[4];
      bit       ok_range = 1'b1;
      bit       mag_dp;
      int       level_dp;
      int       frac_dp;
      bit [DpChoices-1:0] missed = '0;
      bit       grid_missed = 1'b0;
      string    text;
      car_tex_dp_axis_t ax[$];
      car_tex_dp_axis_t ay[$];

      pixels++;
      last_miss = '0;

      // Range of the bounds
      if (!fp32_finite(req.coord(0, p, 0)) || !fp32_finite(req.coord(0, p, 1))) ok_range = 1'b0;
      if (mode != ModeLod && (!fp32_normal(px.lx) || !fp32_normal(px.ly))) ok_range = 1'b0;

      // N behind the raw LOD, before the magnification rule
      n_lod = 1;
      if (px.aniso) begin
        int shift = ((px.qx > px.qy ? px.qx : px.qy) >>> 1) - px.raw_lod;
        for (int k = 1; k <= 16; k++) if (aniso_shift[k] == shift) n_lod = k;
      end

      // LOD
      lx = 0.0;
      ly = 0.0;
      if (mode != ModeLod) begin
        real gxu = fp32_real(px.dudx) * real'(desc.width);
        real gxv = fp32_real(px.dvdx) * real'(desc.height);
        real gyu = fp32_real(px.dudy) * real'(desc.width);
        real gyv = fp32_real(px.dvdy) * real'(desc.height);
        lx  = gxu * gxu + gxv * gxv;
        ly  = gyu * gyu + gyv * gyv;
        lod = 0.5 * dp_log2(lx > ly ? lx : ly) - dp_log2(real'(n_lod)) + real'(bias_sum) / 256.0;
      end else begin
        lod = real'(req.lod(p) + bias_sum) / 256.0;
      end

      // Probe positions, double precision's own texel indices, and colors
      for (int ch = 0; ch < 4; ch++) color[ch] = 0.0;
      foreach (px.probe[j]) begin
        car_tex_ref_probe_t probe = px.probe[j];
        int                 k = j / px.level_count;
        real                uk = u;
        real                vk = v;
        real                sum[4];
        car_tex_dp_axis_t   x_axis;
        car_tex_dp_axis_t   y_axis;
        if (n > 1) begin
          real c = real'(2 * k + 1 - n) / real'(2 * n);
          uk = u + c * du;
          vk = v + c * dv;
        end
        if (uk * real'(desc.level_w[probe.level]) >= DpRange || uk * real'(desc.level_w[probe.level]) <= -DpRange ||
            vk * real'(desc.level_h[probe.level]) >= DpRange || vk * real'(desc.level_h[probe.level]) <= -DpRange) begin
          ok_range = 1'b0;
        end
        x_axis = axis(px.linear, uk, desc.level_w[probe.level], desc.wrap[0], probe.pos_x);
        y_axis = axis(px.linear, vk, desc.level_h[probe.level], desc.wrap[1], probe.pos_y);
        ax.push_back(x_axis);
        ay.push_back(y_axis);
        for (int i = 0; i < 2; i++) begin
          if (x_axis.index[i] != probe.x[i] || x_axis.border[i] != probe.border_x[i] ||
              y_axis.index[i] != probe.y[i] || y_axis.border[i] != probe.border_y[i]) begin
            missed[DpChoiceTexel] = 1'b1;
          end
          if (x_axis.grid_index[i] != probe.x[i] || x_axis.grid_border[i] != probe.border_x[i] ||
              y_axis.grid_index[i] != probe.y[i] || y_axis.grid_border[i] != probe.border_y[i]) begin
            grid_missed = 1'b1;
          end
        end

        // Bilinear or nearest value of this probe, on the bit-exact texels
        for (int ch = 0; ch < 4; ch++) sum[ch] = 0.0;
        for (int t = 0; t < (px.linear ? 4 : 1); t++) begin
          real       wx = (t % 2 == 0) ? 1.0 - x_axis.frac : x_axis.frac;
          real       wy = (t / 2 == 0) ? 1.0 - y_axis.frac : y_axis.frac;
          real       weight = px.linear ? wx * wy : 1.0;
          bit [31:0] rgba;
          if (probe.border_x[t % 2] || probe.border_y[t / 2]) rgba = desc.border;
          else rgba = desc.texel(mem, probe.level, probe.x[t % 2], probe.y[t / 2]);
          for (int ch = 0; ch < 4; ch++) sum[ch] += weight * dp_channel(desc, rgba, ch);
        end
        for (int ch = 0; ch < 4; ch++) color[ch] += real'(probe.weight) / 256.0 * sum[ch] / real'(n);
      end

      // Choices of double precision
      n_dp = 1;
      if (px.aniso) begin
        real d = 256.0 * (dp_log2(lx > ly ? lx : ly) - dp_log2(lx > ly ? ly : lx));
        for (int k = 1; k <= 15; k++) if (d > 512.0 * dp_log2(real'(k))) n_dp++;
        if (n_dp > desc.aniso) n_dp = desc.aniso;
      end
      if (n_dp != n_lod) missed[DpChoiceN] = 1'b1;
      if (n_lod > 1 && px.x_major != (lx >= ly)) missed[DpChoiceAxis] = 1'b1;
      b_dp   = 256.0 * lod;
      lod_dp = b_dp < real'(desc.min_lod) ? real'(desc.min_lod) : b_dp;
      if (lod_dp > real'(desc.max_lod)) lod_dp = real'(desc.max_lod);
      mag_dp   = lod_dp <= 0.0;
      level_dp = 0;
      frac_dp  = 0;
      if (!mag_dp) begin
        case (desc.mip)
          MipNearest: begin
            level_dp = $rtoi($floor((lod_dp + 128.0) / 256.0));
            if (level_dp > desc.levels - 1) level_dp = desc.levels - 1;
          end
          MipLinear: begin
            real clamped = lod_dp < 256.0 * real'(desc.levels - 1) ? lod_dp : 256.0 * real'(desc.levels - 1);
            level_dp = $rtoi($floor(clamped / 256.0));
            frac_dp  = $rtoi($floor(clamped)) - 256 * level_dp;
          end
          default: ;
        endcase
      end
      if (mag_dp != (px.lod <= 0)) missed[DpChoiceFilter] = 1'b1;
      if (level_dp != px.levels[0]) missed[DpChoiceLevel] = 1'b1;
      if (frac_dp != px.frac) missed[DpChoiceFrac] = 1'b1;
      if (!grid_choices(desc, mode, req.lod(p) + bias_sum, bias_sum, px, lx, ly, n_lod)) grid_missed = 1'b1;

      if (!ok_range) return;
      in_range++;
      last_miss = missed;

      // Bounds
      lod_error = real'(b_fixed) / 256.0 - lod;
      if (lod_error < 0.0) lod_error = -lod_error;
      lod_checked++;
      if (lod_error > worst_lod) worst_lod = lod_error;
      if (lod_error > DpLodBound) begin
        violation($sformatf("request %0d pixel %0d: LOD %0d/256 before the clamps, double precision %.6f, off by %.6f",
                            index, p, b_fixed, lod, lod_error));
      end
      foreach (ax[j]) begin
        real error = ax[j].error > ay[j].error ? ax[j].error : ay[j].error;
        if (error > worst_pos) worst_pos = error;
        if (error > DpPosBound) begin
          violation($sformatf("request %0d pixel %0d probe %0d: P (%0d, %0d)/256, double precision (%.6f, %.6f)",
                              index, p, j, px.probe[j].pos_x, px.probe[j].pos_y, ax[j].pos, ay[j].pos));
        end
      end
      for (int ch = 0; ch < 4; ch++) begin
        real seen = fp16_value(px.color[ch]);
        real error = seen > color[ch] ? seen - color[ch] : color[ch] - seen;
        if (error > worst_color) worst_color = error;
        if (error > DpColorBound) begin
          violation($sformatf("request %0d pixel %0d channel %0d: 0x%04h (%.6f), double precision %.6f", index, p, ch,
                              px.color[ch], seen, color[ch]));
        end
      end

      // Choices
      if (!grid_missed && missed[DpChoiceAxis] == 1'b0) grid_equal++;
      if (missed == 0) begin
        choices_equal++;
        return;
      end
      for (int c = 0; c < DpChoices; c++) if (missed[c]) miss[c]++;
      if (misses_shown < misses_limit) begin
        misses_shown++;
        text = $sformatf("DP %s miss: request %0d pixel %0d: N %0d/%0d", name, index, p, n_lod, n_dp);
        text = {text, $sformatf(" major %s/%s", px.x_major ? "x" : "y", lx >= ly ? "x" : "y")};
        text = {text, $sformatf(" %s/%s", px.lod <= 0 ? "mag" : "min", mag_dp ? "mag" : "min")};
        text = {text, $sformatf(" level %0d/%0d f %0d/%0d LOD %0d/%.3f", px.levels[0], level_dp, px.frac, frac_dp,
                                px.lod, lod_dp)};
        foreach (ax[j]) begin
          if (ax[j].index[0] != px.probe[j].x[0] || ay[j].index[0] != px.probe[j].y[0] ||
              ax[j].index[1] != px.probe[j].x[1] || ay[j].index[1] != px.probe[j].y[1]) begin
            text = {text, $sformatf(" | probe %0d x %0d,%0d/%0d,%0d y %0d,%0d/%0d,%0d P %0d,%0d/%.3f,%.3f", j,
                                    px.probe[j].x[0], px.probe[j].x[1], ax[j].index[0], ax[j].index[1],
                                    px.probe[j].y[0], px.probe[j].y[1], ay[j].index[0], ay[j].index[1],
                                    px.probe[j].pos_x, px.probe[j].pos_y, 256.0 * ax[j].pos, 256.0 * ay[j].pos)};
            break;
          end
        end
        $display("%s", text);
      end
    endfunction

    // Position, own indices and fraction of one axis; pos_fixed is the bit-exact P
    static function car_tex_dp_axis_t axis(bit linear, real coord, int size, int wrap, longint pos_fixed);
      car_tex_dp_axis_t result;
      real              wrapped = dp_wrap(coord, wrap);
      real              fixed = real'(pos_fixed) / 256.0;
      real              aligned;
      longint           i0;
      result.pos = wrapped * real'(size) - (linear ? 0.5 : 0.0);
      aligned    = result.pos;

      // Repeat jumps by S at the wrap, and either side of it is the same texel position
      if (wrap == WrapRepeat) begin
        if (aligned - fixed > 0.5 * real'(size)) aligned -= real'(size);
        else if (fixed - aligned > 0.5 * real'(size)) aligned += real'(size);
      end
      result.error = aligned > fixed ? aligned - fixed : fixed - aligned;
      result.frac  = aligned - real'(pos_fixed >>> 8);
      if (result.frac < 0.0) result.frac = 0.0;
      if (result.frac > 1.0) result.frac = 1.0;
      i0 = longint'($floor(result.pos));
      result.index[0] = dp_wrap_index(i0, size, wrap, result.border[0]);
      result.index[1] = dp_wrap_index(linear ? i0 + 1 : i0, size, wrap, result.border[1]);
      i0 = longint'($floor($floor(256.0 * result.pos + 0.5) / 256.0));
      result.grid_index[0] = dp_wrap_index(i0, size, wrap, result.grid_border[0]);
      result.grid_index[1] = dp_wrap_index(linear ? i0 + 1 : i0, size, wrap, result.grid_border[1]);
      return result;
    endfunction

    // N, levels and f by the specification's integer steps on exact logarithms, for the summary
    static function bit grid_choices(car_tex_ref_desc desc, int mode, int lod_explicit, int bias_sum,
                                     car_tex_ref_pixel px, real lx, real ly, int n_lod);
      int n = 1;
      int lod;
      int level = 0;
      int frac = 0;
      if (mode != ModeLod) begin
        int qx = $rtoi($floor(256.0 * dp_log2(lx)));
        int qy = $rtoi($floor(256.0 * dp_log2(ly)));
        int qmax = qx > qy ? qx : qy;
        lod = (qmax >>> 1) + bias_sum;
        if (px.aniso) begin
          int d = qmax - (qx > qy ? qy : qx);
          for (int k = 1; k <= 15; k++) if (d > aniso_step[k]) n++;
          if (n > desc.aniso) n = desc.aniso;
          lod -= aniso_shift[n];
        end
      end else begin
        lod = lod_explicit;
      end
      if (lod < desc.min_lod) lod = desc.min_lod;
      if (lod > desc.max_lod) lod = desc.max_lod;
      if (lod > 0) begin
        case (desc.mip)
          MipNearest: begin
            level = (lod + 128) >>> 8;
            if (level > desc.levels - 1) level = desc.levels - 1;
          end
          MipLinear: begin
            int clamped = lod < 256 * (desc.levels - 1) ? lod : 256 * (desc.levels - 1);
            level = clamped >>> 8;
            frac  = clamped & 255;
          end
          default: ;
        endcase
      end
      return n == n_lod && (lod <= 0) == (px.lod <= 0) && level == px.levels[0] && frac == px.frac;
    endfunction

    function real choice_rate();
      return in_range == 0 ? 0.0 : real'(choices_equal) / real'(in_range);
    endfunction

    // Summary line; returns the number of failures (bounds broken, choice rate short, nothing checked)
    function int finish();
      int failures = violations;
      $display("DP %s: %0d pixels, %0d in range, choices equal for %0d (%.2f%%), misses N %0d axis %0d filter %0d level %0d fraction %0d texel %0d",
               name, pixels, in_range, choices_equal, 100.0 * choice_rate(), miss[DpChoiceN], miss[DpChoiceAxis],
               miss[DpChoiceFilter], miss[DpChoiceLevel], miss[DpChoiceFrac], miss[DpChoiceTexel]);
      $display("DP %s: choices equal on the specification's grids for %0d (%.2f%%), for information", name, grid_equal,
               in_range == 0 ? 0.0 : 100.0 * real'(grid_equal) / real'(in_range));
      $display("DP %s: worst LOD %.6f (bound %.6f), position %.6f texel (bound %.6f), color %.6f (bound %.6f)", name,
               worst_lod, DpLodBound, worst_pos, DpPosBound, worst_color, DpColorBound);
      if (in_range == 0) begin
        $display("ERROR DP %s: no pixel inside the range of the bounds", name);
        failures++;
      end else if (choice_rate() < DpChoiceRate) begin
        $display("ERROR DP %s: discrete choices equal for %.2f%% of pixels, the specification's figure is 99%%", name,
                 100.0 * choice_rate());
        failures++;
      end
      return failures;
    endfunction
  endclass

endpackage
