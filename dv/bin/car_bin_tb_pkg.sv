package car_bin_tb_pkg;
  import car_tb_common_pkg::*;
  import car_tb_pkg::*;
  import car_bin_ref_pkg::*;

  // ERROR COUNT
  int unsigned bin_errors;

  // Errors are printed and counted, so that one run shows every failing check
  function automatic void bin_fail(string message);
    bin_errors++;
    if (bin_errors <= 200) $display("ERROR TB: %s", message);
  endfunction

  // INPUT ITEMS
  typedef struct {
    logic [255:0] data;
    logic [1:0]   user;
    bit           last;
  } car_bin_in_beat_t;

  // GEOMETRY FRONT END
  class car_bin_front;
    car_bin_in_beat_t beats[$];
    int unsigned      triangles;
    int unsigned      tokens;
    int unsigned      frames;

    function void raw(logic [255:0] data, logic [1:0] user, bit last);
      car_bin_in_beat_t beat;
      beat.data = data;
      beat.user = user;
      beat.last = last;
      beats.push_back(beat);
    endfunction

    function void token(car_tb_draw_t draw);
      raw(token_data(draw), 2'b01, rng.chance(50));
      tokens++;
    endfunction

    // Frame end with random payload, tlast and tuser[0]
    function void frame_end();
      raw(rng.bits256(), {1'b1, 1'(rng.range(0, 1))}, rng.chance(50));
      frames++;
    endfunction

    function void triangle(car_tb_vtx_t a, car_tb_vtx_t b, car_tb_vtx_t c);
      raw(vertex_data(a), 2'b00, 1'b0);
      raw(vertex_data(b), 2'b00, 1'b0);
      raw(vertex_data(c), 2'b00, 1'b1);
      triangles++;
    endfunction

    // Vertices in subpixels
    function void tri_sub(int x0, int y0, int x1, int y1, int x2, int y2);
      triangle(vtx_sub(x0, y0), vtx_sub(x1, y1), vtx_sub(x2, y2));
    endfunction

    // Vertices in pixels
    function void tri_px(real x0, real y0, real x1, real y1, real x2, real y2);
      tri_sub($rtoi(x0 * 256.0), $rtoi(y0 * 256.0), $rtoi(x1 * 256.0), $rtoi(y1 * 256.0),
              $rtoi(x2 * 256.0), $rtoi(y2 * 256.0));
    endfunction

    // Beats made by the rasterizer's generators
    function void take(car_front other);
      foreach (other.beats[i]) raw(other.beats[i].data, {1'b0, other.beats[i].token}, other.beats[i].last);
      triangles += other.triangles;
      tokens += other.tokens;
      other.beats.delete();
    endfunction
  endclass

  // MEMORY LAYOUT
  // The six regions in a random order, each at a random 4 KB page after the last, some near the
  // top of the 40-bit space. Every layout of a test takes fresh addresses, so that the memory can
  // tell the banks of different configurations apart.
  longint low_cursor = -1;
  longint high_cursor = 64'sd1 <<< 40;

  function automatic void layout(car_bin_cfg cfg, longint rec_cap, longint tok_cap, longint pool_cap,
                                 bit high = 1'b0);
    int     order[6];
    longint next;
    longint size;
    for (int i = 0; i < 6; i++) order[i] = i;
    for (int i = 5; i > 0; i--) begin
      int k = rng.range(0, i);
      int t = order[i];
      order[i] = order[k];
      order[k] = t;
    end
    for (int k = 0; k < 2; k++) begin
      cfg.rec_cap[k]  = rec_cap;
      cfg.tok_cap[k]  = tok_cap;
      cfg.pool_cap[k] = pool_cap;
    end
    size = 0;
    for (int k = 0; k < 2; k++) size += 128 * rec_cap + 32 * tok_cap + 512 * pool_cap + 3 * 131072;
    if (low_cursor < 0) low_cursor = longint'(rng.range(1, 4096)) * 4096;
    next = high ? (high_cursor - size) / 4096 * 4096 : low_cursor;
    if (high) high_cursor = next;
    for (int i = 0; i < 6; i++) begin
      int     bank = order[i] / 3;
      longint base = next + longint'(rng.range(0, 15)) * 512;
      case (order[i] % 3)
        0: begin
          cfg.rec_base[bank] = base;
          next = base + 128 * rec_cap;
        end
        1: begin
          cfg.tok_base[bank] = base;
          next = base + 32 * tok_cap;
        end
        default: begin
          cfg.pool_base[bank] = base;
          next = base + 512 * pool_cap;
        end
      endcase
      next = (next + 4095) / 4096 * 4096 + longint'(rng.range(0, 15)) * 4096;
    end
    if (!high) low_cursor = next;
  endfunction

  // Grid and capacities; the pool holds 2N plus extra chunks
  function automatic car_bin_cfg grid(int x0, int y0, int w, int h, int bw_code, int bh_code,
                                      longint rec_cap = 4096, longint tok_cap = 512,
                                      longint pool_extra = -1, bit high = 1'b0);
    car_bin_cfg cfg = new();
    cfg.set_grid(x0, y0, w, h, bw_code, bh_code);
    if (pool_extra < 0) pool_extra = 2 * cfg.bin_count() + 256;
    layout(cfg, rec_cap, tok_cap, 2 * cfg.bin_count() + pool_extra, high);
    return cfg;
  endfunction

endpackage
