// TRANSACTION MODEL
class car_ref_model;
  // verilog_format: off
  // Register-visible state
  int unsigned     cnt_tri_in;
  int unsigned     cnt_culled;
  int unsigned     cnt_rejected;
  int unsigned     cnt_malformed;
  int unsigned     cnt_quads;
  int unsigned     cnt_tokens;
  bit [2:0]        err;

  // Expected output, oldest first; pending counts its packets
  car_ref_item     expected[$];
  int unsigned     pending;

  // Knobs
  int              verbosity;

  // Draw state and the committed register set
  protected logic [63:0]     token_q;
  protected car_state_regs_t snapshot_q;
  protected car_state_regs_t committed_q;
  protected int unsigned     prim_counter_q;

  // Bin tokens: the committed enable, the snapshot's enable and the bin clip
  protected bit              committed_bin_en_q;
  protected bit              snapshot_bin_en_q;
  protected bit              bin_clip_on_q;
  protected longint          bin_x0_q;
  protected longint          bin_y0_q;
  protected longint          bin_x1_q;  // inclusive
  protected longint          bin_y1_q;
  int unsigned               bin_tokens;

  // Parser
  protected int unsigned     beats_q;
  protected bit              damaged_q;
  protected logic [255:0]    vertex_q[3];

  // Last triangle, for the self-test and debug prints
  car_ref_prim     last_prim;
  string           last_fate;
  // verilog_format: on

  function new();
    verbosity = 0;
    reset();
  endfunction

  function void reset();
    cnt_tri_in    = 0;
    cnt_culled    = 0;
    cnt_rejected  = 0;
    cnt_malformed = 0;
    cnt_quads     = 0;
    cnt_tokens    = 0;
    err           = '0;
    expected.delete();
    pending        = 0;
    token_q        = '0;
    snapshot_q     = CarStateRegsReset;
    committed_q    = CarStateRegsReset;
    prim_counter_q = 0;
    committed_bin_en_q = 1'b0;
    snapshot_bin_en_q  = 1'b0;
    bin_clip_on_q      = 1'b0;
    bin_x0_q           = 0;
    bin_y0_q           = 0;
    bin_x1_q           = -1;
    bin_y1_q           = -1;
    bin_tokens         = 0;
    beats_q        = 0;
    damaged_q      = 1'b0;
    last_prim      = null;
    last_fate      = "";
  endfunction

  function void commit(car_state_regs_t committed, bit bin_en = 1'b0);
    committed_q        = committed;
    committed_bin_en_q = bin_en;
    if (int'(committed_q.vp_w) > CarVpSizeMax) committed_q.vp_w = CarVpSizeW'(CarVpSizeMax);
    if (int'(committed_q.vp_h) > CarVpSizeMax) committed_q.vp_h = CarVpSizeW'(CarVpSizeMax);
  endfunction

  function void clear_err(bit [2:0] mask);
    err &= ~mask;
  endfunction

  // ERR after one set of flag events and one write-one-to-clear, each at its own cycle. An event
  // in the same cycle as the clear keeps its bit set.
  function bit [2:0] err_after(bit [2:0] start, bit [2:0] events, longint event_cycle,
                               bit [2:0] clear, longint clear_cycle);
    if (event_cycle < clear_cycle) return (start | events) & ~clear;
    return (start & ~clear) | events;
  endfunction

  function int unsigned prim_counter();
    return prim_counter_q;
  endfunction

  function bit bin_clip_on();
    return bin_clip_on_q;
  endfunction

  // Bin clip in pixels, inclusive; empty when x1 < x0 or y1 < y0
  function void bin_clip(output longint x0, output longint y0, output longint x1,
                         output longint y1);
    x0 = bin_x0_q;
    y0 = bin_y0_q;
    x1 = bin_x1_q;
    y1 = bin_y1_q;
  endfunction

  // Draw modes and ID counter of the last ordinary token
  function logic [63:0] draw_token();
    return token_q;
  endfunction

  function int unsigned count_pending();
    int unsigned sum = 0;
    foreach (expected[i]) begin
      sum += (expected[i].kind == CarRefItemToken) ? 1 : expected[i].prim.quads.size();
    end
    return sum;
  endfunction

  function int unsigned open_beats();
    return beats_q;
  endfunction

  // INPUT PARSER
  function void push_beat(logic [255:0] data, bit token, bit last);
    if (token) begin
      if (beats_q > 0) begin
        end_damaged(beats_q);
        beats_q   = 0;
        damaged_q = 1'b1;
      end
      take_token(data);
      return;
    end

    beats_q++;
    if (!damaged_q && beats_q <= 3) vertex_q[beats_q-1] = data;
    if (last) begin
      if (!damaged_q && beats_q == 3) triangle();
      else end_damaged(beats_q);
      beats_q   = 0;
      damaged_q = 1'b0;
    end else if (beats_q == 3) begin
      damaged_q = 1'b1;
    end
  endfunction

  protected function void end_damaged(int unsigned beats);
    prim_counter_q += (beats + 2) / 3;
    cnt_malformed++;
    err[CarErrMalformed] = 1'b1;
    if (verbosity > 0) $display("REF damaged packet of %0d beats", beats);
  endfunction

  // A bin token takes the snapshot and the clip only; the draw modes and the ID counter stay.
  protected function void take_token(logic [255:0] data);
    car_ref_item item;
    snapshot_q        = committed_q;
    snapshot_bin_en_q = committed_bin_en_q;
    if (snapshot_bin_en_q && data[7]) begin
      bin_clip_on_q = 1'b1;
      bin_x0_q      = longint'(data[46:32]);
      bin_y0_q      = longint'(data[62:48]);
      bin_x1_q      = longint'(data[78:64]) - 1;
      bin_y1_q      = longint'(data[94:80]) - 1;
      bin_tokens++;
      if (verbosity > 0) begin
        $display("REF bin token [%0d, %0d] by [%0d, %0d]", bin_x0_q, bin_x1_q, bin_y0_q, bin_y1_q);
      end
    end else begin
      token_q        = data[63:0];
      prim_counter_q = data[63:32];
      if (!snapshot_bin_en_q) bin_clip_on_q = 1'b0;
    end
    item           = new();
    item.kind      = CarRefItemToken;
    item.payload   = data;
    expected.push_back(item);
    pending++;
    cnt_tokens++;
  endfunction

  // TRIANGLE SETUP
  protected function void triangle();
    logic        [31:0] fld     [3][8];  // x, y, z, w, u0, v0, u1, v1
    car_ref_prim        prim;
    car_ref_item        item;
    int unsigned        nuv;
    bit                 invalid;
    bit                 outside;
    bit                 cw;
    longint             clip_x0;
    longint             clip_x1;
    longint             clip_y0;
    longint             clip_y1;
    longint             min_x;
    longint             max_x;
    longint             min_y;
    longint             max_y;
    real                w_min;
    real                w_max;

    prim         = new();
    prim.prim_id = prim_counter_q;
    prim_counter_q++;
    cnt_tri_in++;
    last_prim    = prim;

    nuv = (token_q[6:5] == 2'd3) ? 2 : int'(token_q[6:5]);
    for (int i = 0; i < 3; i++) begin
      for (int f = 0; f < 8; f++) fld[i][f] = car_ref_fp_flush(vertex_q[i][32*f+:32]);
    end

    // Rejection
    invalid = 1'b0;
    for (int i = 0; i < 3; i++) begin
      for (int f = 0; f < 4 + 2 * nuv; f++) begin
        if (car_ref_fp_special(fld[i][f])) invalid = 1'b1;
      end
      if (fld[i][3][31] || fld[i][3][30:23] == 8'h00) invalid = 1'b1;
    end
    if (invalid) begin
      err[CarErrInvalid] = 1'b1;
      cnt_rejected++;
      last_fate = "rejected invalid";
      return;
    end
    outside = 1'b0;
    for (int i = 0; i < 3; i++) begin
      prim.x[i] = car_ref_snap(fld[i][0]);
      prim.y[i] = car_ref_snap(fld[i][1]);
      if (!car_ref_in_band(prim.x[i]) || !car_ref_in_band(prim.y[i])) outside = 1'b1;
    end
    if (outside) begin
      err[CarErrGuard] = 1'b1;
      cnt_rejected++;
      last_fate = "rejected guard band";
      return;
    end

    // Edge functions and orientation
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3;
      int k = (i + 2) % 3;
      prim.alpha[i] = prim.y[j] - prim.y[k];
      prim.beta[i]  = prim.x[k] - prim.x[j];
      prim.gamma[i] = prim.x[j] * prim.y[k] - prim.x[k] * prim.y[j];
    end
    prim.area2 = prim.gamma[0] + prim.gamma[1] + prim.gamma[2];
    if (prim.area2 == 0) begin
      cnt_culled++;
      last_fate = "culled zero area";
      return;
    end
    cw         = prim.area2 > 0;
    prim.front = token_q[3] ? !cw : cw;
    if ((token_q[2:1] == 2'd1 && prim.front) || (token_q[2:1] == 2'd2 && !prim.front)) begin
      cnt_culled++;
      last_fate = "culled facing";
      return;
    end
    if (!cw) begin
      for (int i = 0; i < 3; i++) begin
        prim.alpha[i] = -prim.alpha[i];
        prim.beta[i]  = -prim.beta[i];
        prim.gamma[i] = -prim.gamma[i];
      end
      prim.area2 = -prim.area2;
    end
    for (int i = 0; i < 3; i++) begin
      prim.top_left[i] = prim.alpha[i] > 0 || (prim.alpha[i] == 0 && prim.beta[i] > 0);
    end

    // Pixel box against the clip rectangle
    clip_x0 = longint'(snapshot_q.vp_x0);
    clip_y0 = longint'(snapshot_q.vp_y0);
    clip_x1 = longint'(snapshot_q.vp_x0) + longint'(snapshot_q.vp_w) - 1;
    clip_y1 = longint'(snapshot_q.vp_y0) + longint'(snapshot_q.vp_h) - 1;
    if (snapshot_q.sc_en) begin
      clip_x0 = car_ref_max(clip_x0, longint'(snapshot_q.sc_x0));
      clip_y0 = car_ref_max(clip_y0, longint'(snapshot_q.sc_y0));
      clip_x1 = car_ref_min(clip_x1, longint'(snapshot_q.sc_x1) - 1);
      clip_y1 = car_ref_min(clip_y1, longint'(snapshot_q.sc_y1) - 1);
    end
    if (bin_clip_on_q) begin
      clip_x0 = car_ref_max(clip_x0, bin_x0_q);
      clip_y0 = car_ref_max(clip_y0, bin_y0_q);
      clip_x1 = car_ref_min(clip_x1, bin_x1_q);
      clip_y1 = car_ref_min(clip_y1, bin_y1_q);
    end
    min_x = car_ref_min(prim.x[0], car_ref_min(prim.x[1], prim.x[2]));
    max_x = car_ref_max(prim.x[0], car_ref_max(prim.x[1], prim.x[2]));
    min_y = car_ref_min(prim.y[0], car_ref_min(prim.y[1], prim.y[2]));
    max_y = car_ref_max(prim.y[0], car_ref_max(prim.y[1], prim.y[2]));
    prim.box_x0 = car_ref_max(min_x >>> 8, clip_x0);
    prim.box_x1 = car_ref_min(max_x >>> 8, clip_x1);
    prim.box_y0 = car_ref_max(min_y >>> 8, clip_y0);
    prim.box_y1 = car_ref_min(max_y >>> 8, clip_y1);
    if (prim.box_x0 > prim.box_x1 || prim.box_y0 > prim.box_y1) begin
      cnt_culled++;
      last_fate = "culled empty box";
      return;
    end

    // Draw state and attributes
    prim.msaa4x     = token_q[0];
    prim.deriv_quad = token_q[4];
    prim.nuv        = nuv;
    for (int set = 0; set < 2; set++) begin
      prim.log2_w[set] = int'(token_q[8+8*set+:4]);
      prim.log2_h[set] = int'(token_q[12+8*set+:4]);
    end
    for (int s = 0; s < CarSamples; s++) begin
      prim.sample_x[s] = int'(snapshot_q.pattern[s].x);
      prim.sample_y[s] = int'(snapshot_q.pattern[s].y);
    end
    for (int i = 0; i < 3; i++) begin
      prim.z[i]    = car_ref_fp_to_real(fld[i][2]);
      prim.w[i]    = car_ref_fp_to_real(fld[i][3]);
      prim.u[0][i] = car_ref_fp_to_real(fld[i][4]);
      prim.v[0][i] = car_ref_fp_to_real(fld[i][5]);
      prim.u[1][i] = car_ref_fp_to_real(fld[i][6]);
      prim.v[1][i] = car_ref_fp_to_real(fld[i][7]);
    end
    w_min = prim.w[0];
    w_max = prim.w[0];
    for (int i = 1; i < 3; i++) begin
      if (prim.w[i] < w_min) w_min = prim.w[i];
      if (prim.w[i] > w_max) w_max = prim.w[i];
    end
    prim.ratio_ok = w_max <= w_min * CarRefWRatio;
    prim.judge_sets();

    // Coverage
    prim.rasterize();
    if (prim.total == 0) begin
      last_fate = "kept without coverage";
      return;
    end
    last_fate = "kept";
    item      = new();
    item.kind = CarRefItemPrim;
    item.prim = prim;
    expected.push_back(item);
    pending += prim.total;
    cnt_quads += prim.total;
    if (verbosity > 0) begin
      $display("REF prim %0d front=%0b quads=%0d", prim.prim_id, prim.front, prim.total);
    end
  endfunction
endclass
