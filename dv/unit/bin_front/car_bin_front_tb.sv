// Unit testbench of the binner front end.
module car_bin_front_tb;

  import car_pkg::*;
  import car_bin_pkg::*;
  import car_tb_common_pkg::*;

  localparam longint MaxCycles  = 4_000_000;
  localparam int     StallLimit = 20_000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  // DUT
  logic                     in_valid;
  logic                     in_ready;
  logic [CarAxisDataW-1:0]  in_data;
  logic [CarBinInUserW-1:0] in_user;
  logic                     in_last;
  car_bin_cfg_t             cfg;
  car_bin_grid_t            grid;
  logic                     cfg_ok;
  logic [1:0]               bank_free;
  logic                     pass_open;
  logic                     pass_close;
  logic                     pass_bank;
  car_bin_pass_t            pass_info;
  logic                     tri_valid;
  logic                     tri_ready;
  car_bin_tri_t             tri_item;
  logic                     unlisted_valid;
  car_bin_num_t             unlisted;
  logic                     resolved;
  logic                     resolved_alloc;
  logic                     wr_valid;
  logic                     wr_ready;
  car_bin_wr_beat_t         wr_beat;
  car_bin_front_events_t    events;
  logic                     busy;

  car_bin_front u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (in_valid),
      .s_axis_tready_o (in_ready),
      .s_axis_tdata_i  (in_data),
      .s_axis_tuser_i  (in_user),
      .s_axis_tlast_i  (in_last),
      .cfg_i           (cfg),
      .grid_i          (grid),
      .cfg_ok_i        (cfg_ok),
      .bank_free_i     (bank_free),
      .pass_open_o     (pass_open),
      .pass_close_o    (pass_close),
      .pass_bank_o     (pass_bank),
      .pass_o          (pass_info),
      .tri_valid_o     (tri_valid),
      .tri_ready_i     (tri_ready),
      .tri_o           (tri_item),
      .unlisted_valid_i(unlisted_valid),
      .unlisted_i      (unlisted),
      .resolved_i      (resolved),
      .resolved_alloc_i(resolved_alloc),
      .wr_valid_o      (wr_valid),
      .wr_ready_i      (wr_ready),
      .wr_o            (wr_beat),
      .events_o        (events),
      .busy_o          (busy)
  );

  // STIMULUS BEATS
  typedef struct packed {
    logic [CarAxisDataW-1:0] data;
    logic [1:0]              user;
    logic                    last;
  } beat_t;

  // Expected items at the ports
  typedef struct packed {
    logic          bank;
    car_bin_addr_t addr;
    logic [1:0]    len;
    logic [255:0]  data;
    logic          last;
  } exp_wr_t;

  typedef struct packed {
    logic          close;
    logic          bank;
    logic [15:0]   frame;
    logic [7:0]    pass;
    logic          first;
    logic          last;
    car_bin_rec_t  rec_count;
    logic [24:0]   tok_count;
  } exp_pass_t;

  // Walk and list stand-in: listed bins and continuation chunks of each kept triangle
  typedef struct {
    int pass_id;
    int unlisted;
    int listed;
    int allocs;
  } credit_t;

  // MODEL STATE
  beat_t            stim_q[$];
  car_bin_grid_t    open_grid_q[$];  // grid and configuration of each pass opened
  car_bin_cfg_t     open_cfg_q[$];
  exp_wr_t          exp_wr_q[$];
  car_bin_tri_t     exp_tri_q[$];
  credit_t          exp_credit_q[$];  // per tri item, in order
  exp_pass_t        exp_pass_q[$];
  car_bin_cfg_t     frame_cfg;
  car_bin_grid_t    frame_grid;
  bit               frame_started;
  int               errors = 0;
  longint           cycle = 0;
  longint           last_progress = 0;

  // Parser
  int               m_beats;
  bit               m_damaged;
  logic [255:0]     m_vertex[3];
  logic [31:0]      m_prim;
  logic [255:0]     m_token;  // current token
  // Passes
  bit               m_open;
  bit               m_bank;
  int               m_frame;
  int               m_pass;
  bit               m_first_next;
  bit               m_first;
  int               m_rec;
  int               m_tok;
  int               m_chunks;
  int               m_pass_id;
  // Event totals
  int               m_tri_in, m_tokens, m_culled, m_rejected, m_malformed;
  int               m_invalid, m_guard, m_passes, m_overflows, m_frames;
  int               m_over_recs = 0, m_over_chunks = 0, m_over_toks = 0;
  int               d_tri_in, d_tokens, d_culled, d_rejected, d_malformed;
  int               d_invalid, d_guard, d_passes, d_overflows, d_frames;

  function automatic logic [255:0] clear_bit7(logic [255:0] data);
    data[7] = 1'b0;
    return data;
  endfunction

  // FP32 of m 2^scale, exact for |m| below 2^24
  function automatic logic [31:0] fp_of_scaled(longint m, int scale);
    logic [31:0] bits;
    longint      mag;
    int          top;
    if (m == 0) return 32'h0;
    bits = '0;
    bits[31] = (m < 0);
    mag = (m < 0) ? -m : m;
    top = 0;
    while ((mag >> (top + 1)) != 0) top++;
    bits[30:23] = 8'(top + scale + 127);
    bits[22:0] = 23'((mag << (23 - top)) & 64'h7f_ffff);
    return bits;
  endfunction

  function automatic logic [31:0] fp_of_sub(longint sub);
    return fp_of_scaled(sub, -8);
  endfunction

  // Subpixels of an FP32 value that is a multiple of 1/256
  function automatic longint sub_of_fp(logic [31:0] bits);
    longint mag;
    int     shift;
    if (bits[30:23] == 8'h00) return 0;
    mag = {40'h0, 1'b1, bits[22:0]};
    shift = int'(bits[30:23]) - 127 + 8 - 23;
    mag = (shift >= 0) ? (mag << shift) : (mag >> -shift);
    return bits[31] ? -mag : mag;
  endfunction

  function automatic bit fp_not_finite(logic [31:0] bits);
    return bits[30:23] == 8'hff;
  endfunction

  function automatic bit fp_not_positive(logic [31:0] bits);
    return bits[31] || (bits[30:23] == 8'h00);
  endfunction

  // PASS MODEL
  task automatic m_open_pass();
    car_bin_region_t region;
    exp_pass_t p;
    region = frame_cfg.bank[m_bank];
    p = '{close: 1'b0, bank: m_bank, frame: 16'(m_frame), pass: 8'(m_pass), first: m_first_next,
          last: 1'b0, rec_count: '0, tok_count: '0};
    exp_pass_q.push_back(p);
    m_first      = m_first_next;
    m_first_next = 0;
    m_open       = 1;
    m_rec        = 0;
    m_tok        = 1;
    m_chunks     = 0;
    m_pass_id++;
    exp_wr_q.push_back('{bank: m_bank, addr: region.tok_base, len: 2'd0,
                         data: clear_bit7(m_token), last: 1'b1});
  endtask

  task automatic m_end_pass(bit last, bit overflow);
    exp_pass_t    p;
    car_bin_tri_t item;
    item           = '0;
    item.kind      = CarBinItemPassEnd;
    item.bank      = m_bank;
    item.last_pass = last;
    exp_tri_q.push_back(item);
    p = '{close: 1'b1, bank: m_bank, frame: 16'(m_frame), pass: 8'(m_pass), first: m_first,
          last: last, rec_count: car_bin_rec_t'(m_rec), tok_count: 25'(m_tok)};
    exp_pass_q.push_back(p);
    m_passes++;
    if (overflow) m_overflows++;
    m_open = 0;
    m_bank = !m_bank;
    if (last) begin
      m_frame++;
      m_pass = 0;
      m_first_next = 1;
    end else begin
      m_pass++;
    end
  endtask

  task automatic m_take_token(logic [255:0] data);
    car_bin_region_t region;
    if (!m_open) m_open_pass();
    region = frame_cfg.bank[m_bank];
    if (m_tok + 1 > int'(region.tok_cap)) begin
      m_over_toks++;
      m_end_pass(0, 1);
      m_open_pass();
      region = frame_cfg.bank[m_bank];
    end
    exp_wr_q.push_back('{bank: m_bank, addr: region.tok_base + 40'(m_tok) * 32, len: 2'd0,
                         data: clear_bit7(data), last: 1'b1});
    m_tok++;
    m_token = data;
  endtask

  task automatic m_triangle(logic [31:0] prim_id);
    longint x[3], y[3];
    longint alpha[3], beta[3], gamma[3];
    longint area2;
    bit     invalid, guard, front_facing;
    car_token_t tok;
    int     nuv;
    longint px0, px1, py0, py1;
    longint gx0, gy0, gx1, gy1, ix0, ix1, iy0, iy1;
    int     bx0, bx1, by0, by1, box_bins;
    car_bin_region_t region;
    car_bin_tri_t item;
    credit_t credit;
    m_tri_in++;
    tok = car_token_t'(m_token);
    nuv = (tok.uv_sets == 2'd3) ? 2 : int'(tok.uv_sets);
    invalid = 0;
    guard = 0;
    for (int v = 0; v < 3; v++) begin
      car_vertex_beat_t beat;
      beat = car_vertex_beat_t'(m_vertex[v]);
      if (fp_not_finite(beat.x) || fp_not_finite(beat.y) || fp_not_finite(beat.z) ||
          fp_not_finite(beat.w) || fp_not_positive(beat.w)) invalid = 1;
      if (nuv >= 1 && (fp_not_finite(beat.u0) || fp_not_finite(beat.v0))) invalid = 1;
      if (nuv >= 2 && (fp_not_finite(beat.u1) || fp_not_finite(beat.v1))) invalid = 1;
      if (!fp_not_finite(beat.x) && !fp_not_finite(beat.y)) begin
        x[v] = sub_of_fp(beat.x);
        y[v] = sub_of_fp(beat.y);
        if (x[v] < -(64'sd1 << 23) || x[v] > (64'sd1 << 23) - 1 ||
            y[v] < -(64'sd1 << 23) || y[v] > (64'sd1 << 23) - 1) guard = 1;
      end
    end
    if (invalid || guard) begin
      m_rejected++;
      if (invalid) m_invalid++;
      else m_guard++;
      return;
    end
    area2 = edge_setup(x, y, alpha, beta, gamma);
    front_facing = tok.front_ccw ? (area2 < 0) : (area2 > 0);
    px0 = x[0] >>> 8; px1 = px0; py0 = y[0] >>> 8; py1 = py0;
    for (int v = 1; v < 3; v++) begin
      if ((x[v] >>> 8) < px0) px0 = x[v] >>> 8;
      if ((x[v] >>> 8) > px1) px1 = x[v] >>> 8;
      if ((y[v] >>> 8) < py0) py0 = y[v] >>> 8;
      if ((y[v] >>> 8) > py1) py1 = y[v] >>> 8;
    end
    gx0 = longint'(frame_cfg.grid_x0);
    gy0 = longint'(frame_cfg.grid_y0);
    gx1 = gx0 + longint'(frame_cfg.grid_w) - 1;
    gy1 = gy0 + longint'(frame_cfg.grid_h) - 1;
    ix0 = (px0 > gx0) ? px0 : gx0;
    ix1 = (px1 < gx1) ? px1 : gx1;
    iy0 = (py0 > gy0) ? py0 : gy0;
    iy1 = (py1 < gy1) ? py1 : gy1;
    if (area2 == 0 || ix0 > ix1 || iy0 > iy1 ||
        (tok.cull == CarCullFront && front_facing) || (tok.cull == CarCullBack && !front_facing)) begin
      m_culled++;
      return;
    end
    if (area2 < 0) edge_flip(alpha, beta, gamma);
    bx0 = int'((ix0 - gx0) >> (frame_cfg.bin_w_code + 4));
    bx1 = int'((ix1 - gx0) >> (frame_cfg.bin_w_code + 4));
    by0 = int'((iy0 - gy0) >> (frame_cfg.bin_h_code + 4));
    by1 = int'((iy1 - gy0) >> (frame_cfg.bin_h_code + 4));
    box_bins = (bx1 - bx0 + 1) * (by1 - by0 + 1);

    // Reservation and overflow
    if (!m_open) m_open_pass();
    region = frame_cfg.bank[m_bank];
    if (m_rec + 1 > int'(region.rec_cap) ||
        m_chunks + box_bins > int'(region.pool_cap) - int'(frame_grid.count)) begin
      if (m_rec + 1 > int'(region.rec_cap)) m_over_recs++;
      else m_over_chunks++;
      m_end_pass(0, 1);
      m_open_pass();
      region = frame_cfg.bank[m_bank];
    end
    for (int v = 0; v < 3; v++) begin
      exp_wr_q.push_back('{bank: m_bank, addr: region.rec_base + 40'(m_rec) * 128, len: 2'd2,
                           data: m_vertex[v], last: (v == 2)});
    end
    item           = '0;
    item.kind      = CarBinItemTri;
    item.bank      = m_bank;
    item.record    = car_bin_rec_t'(m_rec);
    item.prim_id   = prim_id;
    item.token     = car_bin_tok_t'(m_tok - 1);
    for (int i = 0; i < 3; i++) begin
      item.alpha[i] = car_ab_t'(alpha[i]);
      item.beta[i]  = car_ab_t'(beta[i]);
      item.e[i] = car_bin_edge_t'(
          alpha[i] * 256 * (gx0 + (longint'(bx0) << (frame_cfg.bin_w_code + 4))) +
          beta[i] * 256 * (gy0 + (longint'(by0) << (frame_cfg.bin_h_code + 4))) +
          gamma[i]);
    end
    item.bx0     = car_bin_coord_t'(bx0);
    item.bx1     = car_bin_coord_t'(bx1);
    item.by0     = car_bin_coord_t'(by0);
    item.by1     = car_bin_coord_t'(by1);
    item.log2_bw = CarBinLog2W'(frame_cfg.bin_w_code + 4);
    item.log2_bh = CarBinLog2W'(frame_cfg.bin_h_code + 4);
    item.bins_x1 = frame_grid.bins_x1;
    exp_tri_q.push_back(item);

    // The stand-in lists some bins and allocates some chunks for them
    credit.pass_id  = m_pass_id;
    credit.listed   = int'($urandom_range(box_bins));
    credit.unlisted = box_bins - credit.listed;
    credit.allocs   = (credit.listed == 0) ? 0 : int'($urandom_range(credit.listed));
    if ($urandom_range(2) == 0) credit.allocs = 0;
    else if ($urandom_range(1) == 0) credit.allocs = credit.listed;
    exp_credit_q.push_back(credit);
    m_rec++;
    m_chunks += credit.allocs;
  endtask

  // The rasterizer's parser, with the frame end acting as a token on packets
  task automatic m_beat(beat_t b);
    bit frame_end = b.user[CarBinUserFrameEnd];
    bit token = b.user[CarBinUserToken] && !frame_end;
    if (frame_end || token) begin
      if (m_beats > 0) begin
        m_prim += 32'((m_beats + 2) / 3);
        m_malformed++;
        m_beats = 0;
        m_damaged = 1;
      end
      if (token) begin
        m_tokens++;
        m_prim = b.data[63:32];
        m_take_token(b.data);
      end else begin
        m_frames++;
        if (!m_open) m_open_pass();
        m_end_pass(1, 0);
        frame_started = 0;
      end
      return;
    end
    m_beats++;
    if (!m_damaged && m_beats <= 3) m_vertex[m_beats-1] = b.data;
    if (b.last) begin
      if (!m_damaged && m_beats == 3) begin
        m_triangle(m_prim);
        m_prim++;
      end else begin
        m_prim += 32'((m_beats + 2) / 3);
        m_malformed++;
      end
      m_beats = 0;
      m_damaged = 0;
    end else if (m_beats == 3) begin
      m_damaged = 1;
    end
  endtask

  // STIMULUS
  car_bin_grid_t     cur_grid;
  car_bin_cfg_t      cur_cfg;

  function automatic car_bin_grid_t derive_grid(car_bin_cfg_t c);
    car_bin_grid_t g;
    int nx, ny;
    nx = (int'(c.grid_w) + (1 << (c.bin_w_code + 4)) - 1) >> (c.bin_w_code + 4);
    ny = (int'(c.grid_h) + (1 << (c.bin_h_code + 4)) - 1) >> (c.bin_h_code + 4);
    g.count   = car_bin_num_t'(nx * ny);
    g.bins_x1 = car_bin_coord_t'(nx - 1);
    g.bins_y1 = car_bin_coord_t'(ny - 1);
    g.log2_bw = CarBinLog2W'(c.bin_w_code + 4);
    g.log2_bh = CarBinLog2W'(c.bin_h_code + 4);
    g.w       = c.grid_w;
    g.h       = c.grid_h;
    g.x0      = c.grid_x0;
    g.y0      = c.grid_y0;
    return g;
  endfunction

  function automatic car_bin_cfg_t random_cfg();
    car_bin_cfg_t c;
    int n;
    c            = '0;
    c.bin_w_code = 3'($urandom_range(1));
    c.bin_h_code = 3'($urandom_range(1));
    c.grid_w     = 15'(1 + $urandom_range(200));
    c.grid_h     = 15'(1 + $urandom_range(200));
    c.grid_x0    = 14'($urandom_range(300));
    c.grid_y0    = 14'($urandom_range(300));
    n = int'(derive_grid(c).count);
    for (int k = 0; k < 2; k++) begin
      c.bank[k].rec_base  = 40'(k + 1) << 30;
      c.bank[k].tok_base  = (40'(k + 1) << 30) + (40'd1 << 28);
      c.bank[k].pool_base = (40'(k + 1) << 30) + (40'd1 << 29);
      c.bank[k].rec_cap   = car_bin_rec_t'(1 + $urandom_range(12));
      c.bank[k].tok_cap   = car_bin_tok_t'(2 + $urandom_range(6));
      c.bank[k].pool_cap  = car_bin_chunk_t'(2 * n + $urandom_range(3 * n));
      if ($urandom_range(2) == 0) begin
        // chunks are the limit
        c.bank[k].rec_cap  = car_bin_rec_t'(1000);
        c.bank[k].tok_cap  = car_bin_tok_t'(1000);
        c.bank[k].pool_cap = car_bin_chunk_t'(2 * n + $urandom_range(n / 2));
      end else if ($urandom_range(3) == 0) begin
        c.bank[k].rec_cap  = car_bin_rec_t'(1000);
        c.bank[k].tok_cap  = car_bin_tok_t'(1000);
        c.bank[k].pool_cap = car_bin_chunk_t'(100000);
      end
    end
    return c;
  endfunction

  function automatic void push_beat(logic [255:0] data, bit token, bit frame_end, bit last);
    beat_t b;
    b.data = data;
    b.user = {frame_end, token};
    b.last = last;
    stim_q.push_back(b);
  endfunction

  function automatic logic [255:0] vertex_beat(longint x, longint y, int flavour);
    car_vertex_beat_t v;
    v.x  = fp_of_sub(x);
    v.y  = fp_of_sub(y);
    v.z  = fp_of_scaled(1, -1);
    v.w  = fp_of_scaled(1 + longint'($urandom_range(100)), 0);
    v.u0 = $urandom;
    v.v0 = $urandom;
    v.u1 = $urandom;
    v.v1 = $urandom;
    if (v.u0[30:23] == 8'hff) v.u0[30] = 1'b0;
    if (v.v0[30:23] == 8'hff) v.v0[30] = 1'b0;
    if (v.u1[30:23] == 8'hff) v.u1[30] = 1'b0;
    if (v.v1[30:23] == 8'hff) v.v1[30] = 1'b0;
    case (flavour)
      1: v.w = 32'h7fc0_0000;  // NaN
      2: v.w = 32'h0000_0000;
      3: v.u1 = 32'h7f80_0000;  // only invalid when two uv sets are on
      4: v.x = fp_of_scaled(40000, 0);
      default: ;
    endcase
    return v;
  endfunction

  function automatic void push_triangle(int flavour);
    longint cx, cy, span;
    cx = 256 * (longint'(cur_cfg.grid_x0) - 20 + longint'($urandom_range(int'(cur_cfg.grid_w) + 40)));
    cy = 256 * (longint'(cur_cfg.grid_y0) - 20 + longint'($urandom_range(int'(cur_cfg.grid_h) + 40)));
    span = 256 * longint'(1 + $urandom_range(($urandom_range(3) == 0) ? 200 : 20));
    for (int v = 0; v < 3; v++) begin
      longint x = cx + longint'($urandom_range(32'(2 * span))) - span;
      longint y = cy + longint'($urandom_range(32'(2 * span))) - span;
      if ($urandom_range(9) == 0) y = cy;  // flat edges and zero area
      push_beat(vertex_beat(x, y, (v == 1) ? flavour : 0), 1'b0, 1'b0, v == 2);
    end
  endfunction

  function automatic void push_token();
    car_token_t t;
    logic [255:0] data;
    data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    t = car_token_t'(data);
    t.prim_base = 32'($urandom_range(1000)) << 8;
    push_beat(256'(t), 1'b1, 1'b0, 1'($urandom));
  endfunction

  function automatic void push_frame_end();
    push_beat({$urandom, $urandom, 192'h0}, 1'($urandom), 1'b1, 1'($urandom));
  endfunction

  // A damaged packet of one of the kinds the rules name
  function automatic void push_damaged();
    case ($urandom_range(4))
      0: push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b1);
      1: begin
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b0);
        push_beat(vertex_beat(256, 0, 0), 1'b0, 1'b0, 1'b1);
      end
      2: begin
        for (int i = 0; i < 5; i++) push_beat(vertex_beat(256 * i, 0, 0), 1'b0, 1'b0, i == 4);
      end
      3: begin
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b0);
        push_token();
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b1);
      end
      default: begin
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b0);
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b0);
        push_frame_end();
        push_beat(vertex_beat(0, 0, 0), 1'b0, 1'b0, 1'b1);
      end
    endcase
  endfunction

  // One frame of stimulus; the model runs as the beats are queued
  function automatic void push_frame(int items, bit mesh);
    for (int i = 0; i < items; i++) begin
      int pick = int'($urandom_range(99));
      if (mesh) begin
        push_triangle(0);
      end else if (pick < 60) begin
        push_triangle(0);
      end else if (pick < 70) begin
        push_triangle(1 + int'($urandom_range(3)));
      end else if (pick < 88) begin
        push_token();
      end else if (pick < 95) begin
        push_damaged();
      end else begin
        push_frame_end();
      end
    end
    push_frame_end();
  endfunction

  // Runs the model over the queued beats
  int model_pos = 0;

  task automatic run_model();
    while (model_pos < stim_q.size()) begin
      if (!frame_started) begin
        frame_cfg = cur_cfg;
        frame_grid = cur_grid;
        frame_started = 1;
      end
      m_beat(stim_q[model_pos]);
      model_pos++;
    end
  endtask

  // The same, and every pass the frame opens records the frame's grid and configuration
  task automatic run_model_frame();
    int pass_mark;
    pass_mark = exp_pass_q.size();
    run_model();
    for (int i = pass_mark; i < exp_pass_q.size(); i++) begin
      if (!exp_pass_q[i].close) begin
        open_grid_q.push_back(cur_grid);
        open_cfg_q.push_back(cur_cfg);
      end
    end
  endtask

  // DRIVER
  int  in_gap_pct = 0;
  int  drive_pos = 0;
  bit  driving = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
      in_data  <= '0;
      in_user  <= '0;
      in_last  <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        last_progress = cycle;
      end
      if (!in_valid || in_ready) begin
        if (driving && drive_pos < stim_q.size() && $urandom_range(99) >= in_gap_pct) begin
          in_valid <= 1'b1;
          in_data  <= stim_q[drive_pos].data;
          in_user  <= stim_q[drive_pos].user;
          in_last  <= stim_q[drive_pos].last;
          drive_pos++;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // BANKS
  int  bank_state[2];  // 0 free, 1 binning, 2 closed and replaying
  int  bank_delay[2];
  int  replay_max = 20;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_free <= 2'b11;
      bank_state = '{0, 0};
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (bank_state[k] == 2) begin
          if (bank_delay[k] > 0) bank_delay[k]--;
          else bank_state[k] = 0;
        end
      end
      if (pass_open) begin
        if (bank_state[pass_bank] != 0) begin
          $display("ERROR cycle %0d: pass opened in bank %0d, which is not free", cycle, pass_bank);
          errors++;
        end
        bank_state[pass_bank] = 1;
      end
      if (pass_close) begin
        bank_state[pass_bank] = 2;
        bank_delay[pass_bank] = int'($urandom_range(replay_max));
      end
      bank_free <= {bank_state[1] == 0, bank_state[0] == 0};
    end
  end

  // WALK AND LIST STAND-IN
  int       tri_ready_pct = 100;
  int       wr_ready_pct = 100;
  credit_t  unl_q[$];
  credit_t  res_q[$];
  int       unl_done_pass = 0;  // every unlisted count of passes up to this one was sent
  int       res_left = -1;
  int       res_allocs_left = 0;
  int       res_pass = 0;
  int       tris_out = 0;
  int       ends_out = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_ready      <= 1'b0;
      wr_ready       <= 1'b0;
      unlisted_valid <= 1'b0;
      unlisted       <= '0;
      resolved       <= 1'b0;
      resolved_alloc <= 1'b0;
    end else begin
      tri_ready <= ($urandom_range(99) < tri_ready_pct);
      wr_ready  <= ($urandom_range(99) < wr_ready_pct);

      // Unlisted counts, in order
      unlisted_valid <= 1'b0;
      if (unl_q.size() > 0 && $urandom_range(2) == 0) begin
        credit_t c;
        c = unl_q.pop_front();
        unlisted_valid <= 1'b1;
        unlisted       <= car_bin_num_t'(c.unlisted);
      end

      // Resolved refs, in order, a pass's refs only after every unlisted count of earlier passes
      resolved       <= 1'b0;
      resolved_alloc <= 1'b0;
      if (res_left <= 0 && res_q.size() > 0) begin
        bit earlier_open;
        earlier_open = 0;
        foreach (unl_q[i]) if (unl_q[i].pass_id < res_q[0].pass_id) earlier_open = 1;
        if (!earlier_open) begin
          credit_t c;
          c = res_q.pop_front();
          res_left = c.listed;
          res_allocs_left = c.allocs;
        end
      end
      if (res_left > 0 && $urandom_range(1) == 0) begin
        resolved       <= 1'b1;
        resolved_alloc <= (res_allocs_left > 0);
        if (res_allocs_left > 0) res_allocs_left--;
        res_left--;
      end
    end
  end

  // MONITORS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (tri_valid && tri_ready) begin
        last_progress = cycle;
        if (exp_tri_q.size() == 0) begin
          $display("ERROR cycle %0d: unexpected walk item kind %0d", cycle, tri_item.kind);
          errors++;
        end else begin
          car_bin_tri_t want;
          want = exp_tri_q.pop_front();
          if (tri_item !== want) begin
            $display("ERROR cycle %0d: walk item differs", cycle);
            $display("  got  kind %0d bank %0d last %0d rec %0d prim %0d tok %0d box %0d,%0d-%0d,%0d",
                     tri_item.kind, tri_item.bank, tri_item.last_pass, tri_item.record,
                     tri_item.prim_id, tri_item.token, tri_item.bx0, tri_item.by0, tri_item.bx1,
                     tri_item.by1);
            $display("  want kind %0d bank %0d last %0d rec %0d prim %0d tok %0d box %0d,%0d-%0d,%0d",
                     want.kind, want.bank, want.last_pass, want.record, want.prim_id, want.token,
                     want.bx0, want.by0, want.bx1, want.by1);
            for (int i = 0; i < 3; i++) begin
              $display("  edge %0d got a %0d b %0d e %0d want a %0d b %0d e %0d", i,
                       longint'($signed(tri_item.alpha[i])), longint'($signed(tri_item.beta[i])),
                       longint'($signed(tri_item.e[i])), longint'($signed(want.alpha[i])),
                       longint'($signed(want.beta[i])), longint'($signed(want.e[i])));
            end
            errors++;
          end
          if (tri_item.kind == CarBinItemTri) begin
            credit_t c;
            c = exp_credit_q.pop_front();
            unl_q.push_back(c);
            res_q.push_back(c);
            tris_out++;
          end else begin
            ends_out++;
          end
        end
      end
      if (wr_valid && wr_ready) begin
        last_progress = cycle;
        if (exp_wr_q.size() == 0) begin
          $display("ERROR cycle %0d: unexpected write to %h", cycle, wr_beat.addr);
          errors++;
        end else begin
          exp_wr_t want;
          want = exp_wr_q.pop_front();
          if (wr_beat.bank !== want.bank || wr_beat.addr !== want.addr || wr_beat.len !== want.len ||
              wr_beat.data !== want.data || wr_beat.last !== want.last || wr_beat.strb !== '1) begin
            $display("ERROR cycle %0d: write beat differs: got bank %0d addr %h len %0d last %0d data %h",
                     cycle, wr_beat.bank, wr_beat.addr, wr_beat.len, wr_beat.last, wr_beat.data[63:0]);
            $display("  want bank %0d addr %h len %0d last %0d data %h", want.bank, want.addr,
                     want.len, want.last, want.data[63:0]);
            errors++;
          end
        end
      end
      if (pass_open || pass_close) begin
        last_progress = cycle;
        if (exp_pass_q.size() == 0) begin
          $display("ERROR cycle %0d: unexpected pass %s", cycle, pass_open ? "open" : "close");
          errors++;
        end else begin
          exp_pass_t want;
          car_bin_region_t region;
          want = exp_pass_q.pop_front();
          region = frame_cfg.bank[want.bank];
          if (pass_close !== want.close || pass_bank !== want.bank ||
              pass_info.frame !== want.frame || pass_info.pass !== want.pass ||
              pass_info.first !== want.first ||
              (want.close && (pass_info.last !== want.last ||
                              pass_info.rec_count !== want.rec_count ||
                              pass_info.tok_count !== want.tok_count)) ||
              (!want.close && (pass_info.grid !== frame_grid_at_open(want) ||
                               pass_info.region !== region_at_open(want)))) begin
            $display("ERROR cycle %0d: pass %s differs: got bank %0d frame %0d pass %0d first %0d last %0d rec %0d tok %0d",
                     cycle, pass_open ? "open" : "close", pass_bank, pass_info.frame,
                     pass_info.pass, pass_info.first, pass_info.last, pass_info.rec_count,
                     pass_info.tok_count);
            $display("  want close %0d bank %0d frame %0d pass %0d first %0d last %0d rec %0d tok %0d",
                     want.close, want.bank, want.frame, want.pass, want.first, want.last,
                     want.rec_count, want.tok_count);
            errors++;
          end
          if (!want.close) begin
            void'(open_grid_q.pop_front());
            void'(open_cfg_q.pop_front());
          end
        end
      end
      if (events.tri_in) d_tri_in++;
      if (events.token_in) d_tokens++;
      if (events.culled) d_culled++;
      if (events.rejected) d_rejected++;
      if (events.malformed) d_malformed++;
      if (events.err_invalid) d_invalid++;
      if (events.err_guard) d_guard++;
      if (events.pass_end) d_passes++;
      if (events.overflow) d_overflows++;
      if (events.frame_end) d_frames++;
      unit_watchdog(cycle, last_progress, StallLimit, MaxCycles);
    end
  end

  // Grid and region of a pass, from the configuration of its frame; the stimulus holds one
  // configuration while a frame's beats are in flight

  function automatic car_bin_grid_t frame_grid_at_open(exp_pass_t p);
    return open_grid_q[0];
  endfunction

  function automatic car_bin_region_t region_at_open(exp_pass_t p);
    return open_cfg_q[0].bank[p.bank];
  endfunction


  // A frame of stimulus under a new configuration, after the previous frames have gone in
  task automatic run_frame(int items, bit mesh);
    while (drive_pos < stim_q.size() || in_valid) @(posedge clk_i);
    cur_cfg  = random_cfg();
    cur_grid = derive_grid(cur_cfg);
    cfg      = cur_cfg;
    grid     = cur_grid;
    push_frame(items, mesh);
    run_model_frame();
    driving = 1;
  endtask

  task automatic drain();
    last_progress = cycle;
    while (drive_pos < stim_q.size() || in_valid || busy || unl_q.size() > 0 ||
           res_q.size() > 0 || res_left > 0) @(posedge clk_i);
    repeat (10) @(posedge clk_i);
  endtask

  task automatic check_counts(string phase);
    if (exp_wr_q.size() != 0 || exp_tri_q.size() != 0 || exp_pass_q.size() != 0) begin
      $display("ERROR %s: left over: %0d writes, %0d walk items, %0d pass events", phase,
               exp_wr_q.size(), exp_tri_q.size(), exp_pass_q.size());
      errors++;
    end
    if (d_tri_in != m_tri_in || d_tokens != m_tokens || d_culled != m_culled ||
        d_rejected != m_rejected || d_malformed != m_malformed || d_invalid != m_invalid ||
        d_guard != m_guard || d_passes != m_passes || d_overflows != m_overflows ||
        d_frames != m_frames) begin
      $display("ERROR %s: events differ", phase);
      errors++;
    end
    $display("%s: triangles %0d (culled %0d, rejected %0d: invalid %0d, guard %0d), tokens %0d, malformed %0d, passes %0d (overflow %0d), frames %0d",
             phase, d_tri_in, d_culled, d_rejected, d_invalid, d_guard, d_tokens, d_malformed,
             d_passes, d_overflows, d_frames);
    if (d_tri_in != m_tri_in || d_culled != m_culled || d_passes != m_passes) begin
      $display("  model: triangles %0d culled %0d rejected %0d invalid %0d guard %0d tokens %0d malformed %0d passes %0d overflow %0d frames %0d",
               m_tri_in, m_culled, m_rejected, m_invalid, m_guard, m_tokens, m_malformed,
               m_passes, m_overflows, m_frames);
    end
  endtask

  // Cycles a single-bin mesh triangle takes at the input, nothing stalling
  task automatic measure_mesh(output real per_tri);
    longint start_cycle;
    int     count;
    int     tri_before;
    tri_ready_pct = 100;
    wr_ready_pct  = 100;
    in_gap_pct    = 0;
    replay_max    = 0;
    while (drive_pos < stim_q.size() || in_valid) @(posedge clk_i);
    drain();
    cur_cfg = random_cfg();
    cur_cfg.bin_w_code = 3'd4;
    cur_cfg.bin_h_code = 3'd4;
    cur_cfg.grid_x0 = 14'd0;
    cur_cfg.grid_y0 = 14'd0;
    cur_cfg.grid_w = 15'd4096;
    cur_cfg.grid_h = 15'd4096;
    for (int k = 0; k < 2; k++) begin
      cur_cfg.bank[k].rec_cap  = car_bin_rec_t'(100000);
      cur_cfg.bank[k].tok_cap  = car_bin_tok_t'(100000);
      cur_cfg.bank[k].pool_cap = car_bin_chunk_t'(500000);
    end
    cur_grid = derive_grid(cur_cfg);
    cfg  = cur_cfg;
    grid = cur_grid;
    count = 2000;
    // A token with culling off, so every mesh triangle is kept
    push_beat(256'(0), 1'b1, 1'b0, 1'b1);
    for (int i = 0; i < count; i++) begin
      longint x0 = 256 * (10 + 200 * longint'(i % 18));
      longint y0 = 256 * (10 + 200 * longint'((i / 18) % 18));
      push_beat(vertex_beat(x0, y0, 0), 1'b0, 1'b0, 1'b0);
      push_beat(vertex_beat(x0 + 256 * 20, y0, 0), 1'b0, 1'b0, 1'b0);
      push_beat(vertex_beat(x0, y0 + 256 * 20, 0), 1'b0, 1'b0, 1'b1);
    end
    push_frame_end();
    run_model_frame();
    tri_before = tris_out;
    start_cycle = cycle;
    driving = 1;
    while (tris_out < tri_before + count) @(posedge clk_i);
    per_tri = real'(cycle - start_cycle) / real'(count);
    drain();
  endtask

  // Cycles in which pass control waits for credits before an exact decision; read from the
  // design only to show that the case occurred
  int wait_cycles = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_pass.state_q == 2'd0 && u_dut.u_pass.item_tri_i && u_dut.u_pass.open_q &&
        u_dut.u_pass.rec_fits && !u_dut.u_pass.chunks_fit && u_dut.u_pass.pend_q != '0) begin
      wait_cycles++;
    end
  end

  // TEST SEQUENCE
  initial begin
    real per_tri;
    rst_ni = 1'b0;
    cfg = '0;
    grid = '0;
    cfg_ok = 1'b0;
    m_beats = 0; m_damaged = 0; m_prim = '0; m_token = '0;
    m_open = 0; m_bank = 0; m_frame = 0; m_pass = 0; m_first_next = 1; m_first = 0;
    m_rec = 0; m_tok = 0; m_chunks = 0; m_pass_id = 0;
    m_tri_in = 0; m_tokens = 0; m_culled = 0; m_rejected = 0; m_malformed = 0;
    m_invalid = 0; m_guard = 0; m_passes = 0; m_overflows = 0; m_frames = 0;
    d_tri_in = 0; d_tokens = 0; d_culled = 0; d_rejected = 0; d_malformed = 0;
    d_invalid = 0; d_guard = 0; d_passes = 0; d_overflows = 0; d_frames = 0;
    frame_started = 0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    // The input waits for a consistent configuration
    run_frame(20, 0);
    repeat (50) @(posedge clk_i);
    if (drive_pos > 1) begin
      $display("ERROR: %0d beats taken pass_mark the configuration was consistent", drive_pos);
      errors++;
    end
    cfg_ok = 1'b1;
    drain();
    check_counts("first frame");

    // Random frames under every kind of stall
    for (int f = 0; f < 150; f++) begin
      tri_ready_pct = 40 + int'($urandom_range(60));
      wr_ready_pct  = 40 + int'($urandom_range(60));
      in_gap_pct    = int'($urandom_range(30));
      replay_max    = int'($urandom_range(60));
      run_frame(10 + int'($urandom_range(60)), 1'($urandom_range(4) == 0));
      if ($urandom_range(9) == 0) drain();
    end
    drain();
    check_counts("random frames");

    measure_mesh(per_tri);
    check_counts("mesh");
    $display("mesh: %0.2f cycles a single-bin triangle at the input", per_tri);
    if (per_tri > 3.05) begin
      $display("ERROR: %0.2f cycles a triangle is above 3", per_tri);
      errors++;
    end

    $display("overflows by records %0d, chunks %0d, tokens %0d; %0d cycles waiting for credits",
             m_over_recs, m_over_chunks, m_over_toks, wait_cycles);
    if (m_over_recs == 0 || m_over_chunks == 0 || m_over_toks == 0 || m_malformed == 0 ||
        m_culled == 0 || m_rejected == 0) begin
      $display("ERROR: the stimulus missed a case");
      errors++;
    end
    unit_finish(errors);
  end

endmodule
