module car_ref_selftest_tb;
  import car_pkg::*;
  import car_ref_pkg::*;
  import car_tb_common_pkg::*;

  // HELPERS
  function automatic bit near(real got, real expected, real bound);
    real diff = got - expected;
    if (diff < 0.0) diff = -diff;
    return diff <= bound;
  endfunction

  function automatic logic [31:0] fp(real value);
    return car_ref_real_to_fp(value);
  endfunction

  // Vertex in pixels
  function automatic logic [255:0] vtx(real x, real y, real z = 0.5, real w = 1.0, real u0 = 0.0,
                                       real v0 = 0.0, real u1 = 0.0, real v1 = 0.0);
    return {fp(v1), fp(u1), fp(v0), fp(u0), fp(w), fp(z), fp(y), fp(x)};
  endfunction

  function automatic logic [255:0] token(bit msaa4x = 0, int cull = 0, bit front_ccw = 0,
                                         bit deriv_quad = 0, int uv_sets = 0, int log2_w0 = 0,
                                         int log2_h0 = 0, int log2_w1 = 0, int log2_h1 = 0,
                                         int unsigned base = 0, logic [191:0] pass = '0);
    logic [255:0] data = '0;
    data[0]      = msaa4x;
    data[2:1]    = 2'(cull);
    data[3]      = front_ccw;
    data[4]      = deriv_quad;
    data[6:5]    = 2'(uv_sets);
    data[11:8]   = 4'(log2_w0);
    data[15:12]  = 4'(log2_h0);
    data[19:16]  = 4'(log2_w1);
    data[23:20]  = 4'(log2_h1);
    data[63:32]  = base;
    data[255:64] = pass;
    return data;
  endfunction

  function automatic void tri3(car_ref_model model, logic [255:0] a, logic [255:0] b,
                               logic [255:0] c);
    model.push_beat(a, 1'b0, 1'b0);
    model.push_beat(b, 1'b0, 1'b0);
    model.push_beat(c, 1'b0, 1'b1);
  endfunction

  function automatic void drop_expected(car_ref_model model);
    model.expected.delete();
    model.pending = 0;
  endfunction

  // Quads of the newest expected primitive, or none
  function automatic void newest_quads(car_ref_model model, ref bit [15:0] quads[int]);
    quads.delete();
    if (model.expected.size() == 0) return;
    if (model.expected[$].kind != CarRefItemPrim) return;
    foreach (model.expected[$].prim.quads[k]) quads[k] = model.expected[$].prim.quads[k];
  endfunction

  function automatic bit pixel_covered(bit [15:0] quads[int], int px, int py, int s);
    int key = car_ref_quad_key(px / 2, py / 2);
    int p = 2 * (py % 2) + (px % 2);
    if (!quads.exists(key)) return 1'b0;
    return quads[key][4*p+s];
  endfunction

  // OUTPUT ENCODER
  // Builds the beats that a correct block sends for the expected items, from car_pkg's
  // structs, so that the scoreboard's own bit slices are checked against them.
  function automatic logic [15:0] lod_code(real lod);
    longint code = longint'(lod * 256.0);
    if (code > 32767) code = 32767;
    if (code < -32768) code = -32768;
    return code[15:0];
  endfunction

  function automatic void encode_quad(car_ref_prim prim, int key, bit last,
                                      ref car_ref_beat_t beats[$]);
    car_quad_user_t     quad_user;
    car_uv_user_t       uv_user;
    car_ref_beat_t      beat;
    car_ref_quad_values vals;
    int                 qx = key & 16'h3fff;
    int                 qy = key >>> CarRefQuadKeyShift;
    vals                = prim.evaluate(qx, qy, prim.quads[key]);
    quad_user           = '0;
    quad_user.kind      = CarBeatQuad;
    quad_user.quad_x    = CarQuadW'(qx);
    quad_user.quad_y    = CarQuadW'(qy);
    quad_user.coverage  = prim.quads[key];
    quad_user.prim_id   = prim.prim_id;
    quad_user.front     = prim.front;
    quad_user.prim_last = last;
    beat.data           = '0;
    for (int p = 0; p < 4; p++) begin
      beat.data[64*p+:32]    = fp(vals.b[p][1]);
      beat.data[64*p+32+:32] = fp(vals.b[p][2]);
      quad_user.depth[p]     = fp(vals.depth[p]);
    end
    beat.user = quad_user;
    beat.last = prim.nuv == 0;
    beats.push_back(beat);
    for (int set = 0; set < prim.nuv; set++) begin
      uv_user      = '0;
      uv_user.kind = CarBeatUv;
      uv_user.set  = 1'(set);
      for (int p = 0; p < 4; p++) begin
        beat.data[64*p+:32]    = fp(vals.u[p][set]);
        beat.data[64*p+32+:32] = fp(vals.v[p][set]);
        uv_user.lod[p]         = lod_code(vals.lod[p][set]);
      end
      beat.user = uv_user;
      beat.last = set == prim.nuv - 1;
      beats.push_back(beat);
    end
  endfunction

  function automatic void encode_items(car_ref_model model, bit reverse,
                                       ref car_ref_beat_t beats[$]);
    car_ref_beat_t beat;
    int            keys [$];
    beats.delete();
    foreach (model.expected[i]) begin
      if (model.expected[i].kind == CarRefItemToken) begin
        beat.data      = model.expected[i].payload;
        beat.user      = '0;
        beat.user[1:0] = CarBeatToken;
        beat.last      = 1'b1;
        beats.push_back(beat);
      end else begin
        keys.delete();
        foreach (model.expected[i].prim.quads[k]) keys.push_back(k);
        if (reverse) keys.reverse();
        foreach (keys[n]) begin
          encode_quad(model.expected[i].prim, keys[n], n == keys.size() - 1, beats);
        end
      end
    end
  endfunction

  // SCOREBOARD SCENARIO
  // Two tokens and three triangles that exercise 0, 1 and 2 uv sets, both derivative
  // modes and 4x coverage.
  function automatic void scenario(car_ref_model model);
    model.push_beat(token(.uv_sets(1), .log2_w0(4), .log2_h0(4), .base(10)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0, 0, 0), vtx(8, 0, 1.0, 2.0, 1, 0), vtx(0, 8, 0.25, 4.0, 0, 1));
    tri3(model, vtx(20.3, 3.1, -1.0, 3.0, 2, 5), vtx(11.7, 9.6, 2.0, 1.5, -3, 1), vtx(
         25.2, 14.9, 0.0, 0.5, 7, -2));
    model.push_beat(token(
                    .msaa4x(1),
                    .deriv_quad(1),
                    .uv_sets(3),
                    .log2_w0(6),
                    .log2_h0(5),
                    .log2_w1(2),
                    .log2_h1(9),
                    .base(77),
                    .pass(192'hdead_beef)
                    ), 1'b1, 1'b1);
    tri3(model, vtx(3.3, 30.2, 0.1, 1.0, 0.5, 0.25, 10, 20), vtx(
         17.9, 28.4, 0.9, 8.0, 1.5, 0.75, 30, -20), vtx(9.1, 41.7, 0.4, 2.0, 2.5, 0.5, 5, 5));
    model.push_beat(token(.base(5)), 1'b1, 1'b0);
  endfunction

  function automatic void feed(car_ref_scoreboard sb, car_ref_beat_t beats[$]);
    foreach (beats[i]) sb.out_beat(beats[i].data, beats[i].user, beats[i].last);
  endfunction

  // Runs the scenario with one deliberate output fault and expects the scoreboard to fail
  function automatic void expect_fail(int fault, string name);
    car_ref_model      model = new();
    car_ref_scoreboard sb = new(model);
    car_ref_beat_t     beats             [$];
    car_ref_beat_t     beat;
    int                first_quad;
    int                last_quad_of_prim;
    int unsigned       failed;
    sb.silent = 1'b1;
    scenario(model);
    encode_items(model, 1'b0, beats);
    first_quad        = 1;  // beat 0 is a token
    last_quad_of_prim = -1;
    foreach (beats[i]) begin
      if (beats[i].user[1:0] == CarBeatQuad && beats[i].user[207]) begin
        last_quad_of_prim = i;
        break;
      end
    end
    case (fault)
      0: beats[first_quad].user[30] ^= 1'b1;  // coverage
      1: beats[first_quad].user[207] = 1'b1;  // prim_last early
      2: beats[last_quad_of_prim].user[207] = 1'b0;  // prim_last missing
      3: begin  // lost quad packet
        beats.delete(first_quad + 1);
        beats.delete(first_quad);
      end
      4: begin  // duplicated quad
        beats.insert(first_quad + 2, beats[first_quad+1]);
        beats.insert(first_quad + 2, beats[first_quad]);
      end
      5: begin  // later prim first
        beat = beats[last_quad_of_prim+2];
        beats.delete(last_quad_of_prim + 2);
        beats.insert(first_quad, beat);
        beat = beats[last_quad_of_prim+3];
        beats.delete(last_quad_of_prim + 3);
        beats.insert(first_quad + 1, beat);
      end
      6:
      beats[first_quad].data[31:0] =
          fp(car_ref_fp_to_real(beats[first_quad].data[31:0]) + 1.0 / 65536.0);  // b1
      7:
      beats[first_quad].user[79+:32] =
          fp(car_ref_fp_to_real(beats[first_quad].user[79+:32]) + 0.01);  // depth
      8: beats[first_quad+1].data[63:32] ^= 32'h0000_4000;  // v
      9: beats[0].data[100] ^= 1'b1;  // token payload
      10: beats[first_quad+1].user[150] = 1'b1;  // uv reserved
      11: beats[first_quad].last = 1'b1;  // tlast early
      12: beats[first_quad+1].user[2] = 1'b1;  // uv set index
      13: beats[first_quad].user[50] ^= 1'b1;  // primitive ID
      14: beats[first_quad].user[78] ^= 1'b1;  // front
      15:
      foreach (beats[i]) begin  // every LOD off by 1/16
        if (beats[i].user[1:0] == CarBeatUv) begin
          for (int p = 0; p < 4; p++) beats[i].user[3+16*p+:16] += 16'd16;
        end
      end
      16: begin  // token before quads
        beat = beats[beats.size()-1];
        beats.delete(beats.size() - 1);
        beats.insert(first_quad, beat);
      end
      17: begin  // NaN at a helper pixel
        foreach (beats[i]) begin
          if (beats[i].user[1:0] == CarBeatQuad && beats[i].user[45:30] == 16'h0001) begin
            beats[i].data[64*3+:32] = 32'h7fc0_0000;
            break;
          end
        end
      end
      18: beats[first_quad+1].user[1:0] = CarBeatRsvd;  // beat kind
      19: beats.delete(beats.size() - 1);  // lost token
      default: ;
    endcase
    feed(sb, beats);
    failed = sb.final_check();
    self_check(failed > 0 && sb.errors > 0, $sformatf("scoreboard catches fault %0d (%s)", fault, name));
  endfunction

  // TESTS
  // Reset register values of the shared package against the register map
  task automatic test_reset_values();
    car_state_regs_t regs = CarStateRegsReset;
    int              sx                       [4] = '{96, 224, 32, 160};
    int              sy                       [4] = '{32, 96, 160, 224};
    bit              ok = 1'b1;
    for (int s = 0; s < 4; s++) begin
      if (int'(regs.pattern[s].x) != sx[s] || int'(regs.pattern[s].y) != sy[s]) ok = 1'b0;
    end
    self_check(ok, "reset sample pattern is the rotated grid");
    self_check(regs.pattern[1:0] == 32'h60e0_2060 && regs.pattern[3:2] == 32'he0a0_a020,
          "reset SAMPLE01 and SAMPLE23");
    self_check(
        int'(regs.vp_w) == 16384 && int'(regs.vp_h) == 16384 && regs.vp_x0 == '0
          && regs.vp_y0 == '0 && !regs.sc_en,
        "reset viewport and scissor");
  endtask

  task automatic test_snap();
    self_check(car_ref_snap(32'h46ff_ffff) == 64'sd8388608, "32767.998046875 snaps to 2^23");
    self_check(!car_ref_in_band(car_ref_snap(32'h46ff_ffff)), "32767.998046875 is outside");
    self_check(car_ref_snap(32'h46ff_fffe) == 64'sd8388607, "32767.99609375 snaps to 2^23 - 1");
    self_check(car_ref_in_band(car_ref_snap(32'h46ff_fffe)), "32767.99609375 is inside");
    self_check(car_ref_snap(32'hc700_0000) == -64'sd8388608, "-32768.0 snaps to -2^23");
    self_check(car_ref_in_band(car_ref_snap(32'hc700_0000)), "-32768.0 is inside");
    // -32768.001953125 has no FP32 encoding; it rounds to -32768.0. The next FP32 value
    // below -32768 is -32768.00390625, the first one outside the band.
    self_check(fp(-32768.001953125) == 32'hc700_0000, "-32768.001953125 encodes as -32768.0");
    self_check(car_ref_snap(32'hc700_0001) == -64'sd8388609, "-32768.00390625 snaps to -2^23 - 1");
    self_check(!car_ref_in_band(car_ref_snap(32'hc700_0001)), "-32768.00390625 is outside");

    self_check(car_ref_snap(fp(0.5 / 256.0)) == 0, "tie 0.5 subpixel to 0");
    self_check(car_ref_snap(fp(1.5 / 256.0)) == 2, "tie 1.5 subpixel to 2");
    self_check(car_ref_snap(fp(2.5 / 256.0)) == 2, "tie 2.5 subpixel to 2");
    self_check(car_ref_snap(fp(3.5 / 256.0)) == 4, "tie 3.5 subpixel to 4");
    self_check(car_ref_snap(fp(-2.5 / 256.0)) == -2, "tie -2.5 subpixel to -2");
    self_check(car_ref_snap(fp(-3.5 / 256.0)) == -4, "tie -3.5 subpixel to -4");
    self_check(car_ref_snap(fp(2.75 / 256.0)) == 3, "2.75 subpixel to 3");
    self_check(car_ref_snap(fp(100.25)) == 25664, "100.25 pixels");
    self_check(car_ref_snap(32'h0000_0001) == 0, "denormal flushes");
    self_check(car_ref_snap(32'h8040_0000) == 0, "negative denormal flushes");
    self_check(car_ref_snap(32'h7f7f_ffff) > 64'sd8388607, "largest float is outside");

    self_check(fp(1.0) == 32'h3f80_0000, "encode 1.0");
    self_check(fp(0.1) == 32'h3dcc_cccd, "encode 0.1");
    self_check(fp(-2.5) == 32'hc020_0000, "encode -2.5");
    self_check(fp(1.0e-45) == 32'h0000_0001, "encode smallest denormal");
    self_check(fp(3.5e38) == 32'h7f80_0000, "encode overflow");
    self_check(car_ref_fp_to_real(32'h3dcc_cccd) == 0.100000001490116119384765625, "decode 0.1");
    self_check(car_ref_fp_to_real(32'h0000_0001) == 2.0 ** -149, "decode smallest denormal");
  endtask

  task automatic test_reject();
    car_ref_model model = new();
    logic [255:0] a;

    // Guard band
    a = vtx(10, 10);
    a[31:0] = 32'h46ff_ffff;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 1 && model.err == 3'b100, "vertex at 32767.998046875 rejected");
    a[31:0] = 32'h46ff_fffe;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 1 && model.last_fate == "kept", "vertex at 32767.99609375 kept");
    a[31:0] = 32'hc700_0000;
    tri3(model, a, vtx(10, 0), vtx(10, 10));
    self_check(model.cnt_rejected == 1 && model.last_fate == "kept", "vertex at -32768.0 kept");
    a[31:0] = 32'hc700_0001;
    tri3(model, a, vtx(10, 0), vtx(10, 10));
    self_check(model.cnt_rejected == 2, "vertex at -32768.00390625 rejected");
    self_check(model.cnt_tri_in == 4 && model.err == 3'b100, "guard band flags only");
    drop_expected(model);

    // Invalid vertices
    model.reset();
    a = vtx(1, 1);
    a[31:0] = 32'h7fc0_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.err == 3'b010 && model.cnt_rejected == 1, "NaN x rejected");
    a = vtx(1, 1, 0.5, 0.0);
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 2, "w = +0 rejected");
    a[127:96] = 32'h8000_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 3, "w = -0 rejected");
    a[127:96] = 32'h0000_0001;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 4, "denormal w rejected");
    a[127:96] = fp(-1.0);
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 5, "negative w rejected");
    a[127:96] = 32'h7f80_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 6, "infinite w rejected");

    // Only enabled uv sets are looked at
    model.push_beat(token(.uv_sets(1)), 1'b1, 1'b0);
    a = vtx(10, 10);
    a[223:192] = 32'h7fc0_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 6 && model.last_fate == "kept", "NaN in disabled set 1 ignored");
    a[159:128] = 32'hff80_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.cnt_rejected == 7, "infinite u in enabled set 0 rejected");

    // Invalid wins over the guard band
    model.clear_err(3'b111);
    a = vtx(10, 10);
    a[31:0] = 32'h4f00_0000;
    a[95:64] = 32'h7fc0_0000;
    tri3(model, vtx(0, 0), a, vtx(0, 10));
    self_check(model.err == 3'b010 && model.cnt_rejected == 8, "invalid before guard band");
    self_check(model.cnt_tri_in == 9 && model.cnt_culled == 0, "rejection counters");
    model.clear_err(3'b010);
    self_check(model.err == 3'b000, "clear_err clears");
  endtask

  task automatic test_cull();
    car_ref_model    model = new();
    car_state_regs_t regs;

    tri3(model, vtx(0, 0), vtx(4, 4), vtx(8, 8));
    self_check(model.cnt_culled == 1 && model.last_fate == "culled zero area", "zero area");

    // (0,0) (8,0) (0,8) runs clockwise on the screen, 2A > 0
    model.push_beat(token(.cull(1)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.cnt_culled == 2 && model.last_fate == "culled facing", "cull front, CW front");
    tri3(model, vtx(0, 0), vtx(0, 8), vtx(8, 0));
    self_check(model.last_fate == "kept" && !model.last_prim.front, "cull front keeps CCW back");
    model.push_beat(token(.cull(2)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.last_fate == "kept" && model.last_prim.front, "cull back keeps CW front");
    model.push_beat(token(.cull(2), .front_ccw(1)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.last_fate == "culled facing", "front_ccw makes CW back");
    tri3(model, vtx(0, 0), vtx(0, 8), vtx(8, 0));
    self_check(model.last_fate == "kept" && model.last_prim.front, "front_ccw makes CCW front");
    model.push_beat(token(.cull(3)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.last_fate == "kept", "cull 3 is none");

    // Empty box against the viewport and the scissor
    regs       = CarStateRegsReset;
    regs.vp_x0 = 100;
    regs.vp_y0 = 50;
    regs.vp_w  = 20;
    regs.vp_h  = 20;
    model.commit(regs);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.last_fate == "kept", "commit is not seen before the next token");
    model.push_beat(token(), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    self_check(model.last_fate == "culled empty box", "box outside the viewport");
    tri3(model, vtx(119.9, 60), vtx(130, 60), vtx(125, 65));
    self_check(model.last_fate == "kept without coverage", "box touches the viewport's last column");
    tri3(model, vtx(120.0, 60), vtx(130, 60), vtx(125, 65));
    self_check(model.last_fate == "culled empty box", "box just right of the viewport");
    regs.sc_en = 1'b1;
    regs.sc_x0 = 0;
    regs.sc_y0 = 0;
    regs.sc_x1 = 110;
    regs.sc_y1 = 1000;
    model.commit(regs);
    model.push_beat(token(), 1'b1, 1'b0);
    tri3(model, vtx(110.0, 60), vtx(118, 60), vtx(115, 65));
    self_check(model.last_fate == "culled empty box", "box right of the scissor");
    tri3(model, vtx(100.0, 60), vtx(118, 60), vtx(115, 68));
    self_check(model.last_fate == "kept" && model.last_prim.box_x1 == 109, "scissor limits the box");

    // Kept without a covered sample
    tri3(model, vtx(104.6, 60.6), vtx(104.9, 60.6), vtx(104.6, 60.9));
    self_check(model.last_fate == "kept without coverage", "no sample covered");
    self_check(model.cnt_culled == 6 && model.cnt_tri_in == 14, "culled counter");
  endtask

  task automatic test_fill_edge();
    car_ref_model        model = new();
    bit           [15:0] lower         [int];
    bit           [15:0] upper         [int];
    int                  count;
    bit                  ok;

    // Diagonal through pixel centers; second triangle in the other winding
    tri3(model, vtx(0, 0), vtx(8, 0), vtx(0, 8));
    newest_quads(model, upper);
    tri3(model, vtx(8, 0), vtx(0, 8), vtx(8, 8));
    newest_quads(model, lower);
    ok = 1'b1;
    for (int py = 0; py < 8; py++) begin
      for (int px = 0; px < 8; px++) begin
        count = pixel_covered(upper, px, py, 0) + pixel_covered(lower, px, py, 0);
        if (count != 1) ok = 1'b0;
        if ((px + py <= 6) != pixel_covered(upper, px, py, 0)) ok = 1'b0;
      end
    end
    self_check(ok, "diagonal edge: every center once, edge samples to the left edge's owner");
    self_check(upper.size() == 10 && upper[car_ref_quad_key(0, 0)] == 16'h1111 && upper[car_ref_quad_key(
          1, 2)] == 16'h0001 && upper[car_ref_quad_key(3, 0)] == 16'h0001,
          "diagonal triangle quads and masks");

    // Horizontal edge through the centers of row 3: the lower triangle owns it
    tri3(model, vtx(0, 3.5), vtx(8, 3.5), vtx(4, 0));
    newest_quads(model, upper);
    tri3(model, vtx(0, 3.5), vtx(8, 3.5), vtx(4, 8));
    newest_quads(model, lower);
    ok = 1'b1;
    for (int px = 0; px < 8; px++) begin
      if (pixel_covered(upper, px, 3, 0) || !pixel_covered(lower, px, 3, 0)) ok = 1'b0;
    end
    for (int py = 0; py < 8; py++) begin
      for (int px = 0; px < 8; px++) begin
        if (pixel_covered(upper, px, py, 0) && pixel_covered(lower, px, py, 0)) ok = 1'b0;
      end
    end
    self_check(ok, "horizontal edge: top edge owns the samples");
  endtask

  // Closed fan of eight triangles around a pixel center, alternating winding
  task automatic test_fan(bit msaa4x);
    car_ref_model           model = new();
    car_state_regs_t        regs;
    bit              [15:0] quads         [int];
    int                     count         [int];
    int                     dir_x         [8] = '{1, 1, 0, -1, -1, -1, 0, 1};
    int                     dir_y         [8] = '{0, 1, 1, 1, 0, -1, -1, -1};
    real                    cx = 8.5;
    real                    cy = 8.5;
    int                     key;
    int                     n;
    longint                 sx;
    longint                 sy;
    bit                     ok_once;
    bit                     ok_inside;
    bit                     ok_vertex;

    regs = CarStateRegsReset;
    regs.pattern[0] = '{x: 8'd128, y: 8'd128};
    regs.pattern[1] = '{x: 8'd0, y: 8'd0};
    regs.pattern[2] = '{x: 8'd64, y: 8'd192};
    regs.pattern[3] = '{x: 8'd200, y: 8'd100};
    model.commit(regs);
    model.push_beat(token(.msaa4x(msaa4x)), 1'b1, 1'b0);
    for (int k = 0; k < 8; k++) begin
      int m = (k + 1) % 8;
      if (k % 2 == 0) begin
        tri3(model, vtx(cx, cy), vtx(cx + 4 * dir_x[k], cy + 4 * dir_y[k]), vtx(
             cx + 4 * dir_x[m], cy + 4 * dir_y[m]));
      end else begin
        tri3(model, vtx(cx + 4 * dir_x[m], cy + 4 * dir_y[m]), vtx(cx, cy), vtx(
             cx + 4 * dir_x[k], cy + 4 * dir_y[k]));
      end
      newest_quads(model, quads);
      foreach (quads[q]) begin
        for (int b = 0; b < 16; b++) begin
          if (quads[q][b]) begin
            key = q * 16 + b;
            count[key] = count.exists(key) ? count[key] + 1 : 1;
          end
        end
      end
    end
    ok_once = 1'b1;
    foreach (count[c]) if (count[c] != 1) ok_once = 1'b0;

    // Every sample strictly inside the square [4.5, 12.5] is covered once
    ok_inside = 1'b1;
    n         = 0;
    for (int py = 2; py < 16; py++) begin
      for (int px = 2; px < 16; px++) begin
        for (int s = 0; s < (msaa4x ? 4 : 1); s++) begin
          sx = 256 * px + (msaa4x ? regs.pattern[s].x : 128);
          sy = 256 * py + (msaa4x ? regs.pattern[s].y : 128);
          if (sx > 1152 && sx < 3200 && sy > 1152 && sy < 3200) begin
            key = (car_ref_quad_key(px / 2, py / 2)) * 16 + 4 * (2 * (py % 2) + px % 2) + s;
            n++;
            if (!count.exists(key)) ok_inside = 1'b0;
          end
        end
      end
    end
    key       = car_ref_quad_key(4, 4) * 16;
    ok_vertex = count.exists(key) && count[key] == 1;
    self_check(ok_once, $sformatf("fan %0dx: no sample covered twice", msaa4x ? 4 : 1));
    self_check(ok_inside && n > 0, $sformatf("fan %0dx: inner samples covered", msaa4x ? 4 : 1));
    self_check(ok_vertex, $sformatf("fan %0dx: shared vertex covered once", msaa4x ? 4 : 1));
    self_check(model.cnt_culled == 0 && model.expected.size() == 9, "fan: all eight kept");
  endtask

  task automatic test_malformed();
    car_ref_model model = new();
    int unsigned n;
    logic [255:0] good[3];
    good[0] = vtx(0, 0);
    good[1] = vtx(8, 0);
    good[2] = vtx(0, 8);

    model.push_beat(token(.base(100)), 1'b1, 1'b0);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == 100, "token loads the ID counter");

    // V0 V1 V2 without tlast, then A0 A1 A2: one damaged packet of six beats
    n = model.prim_counter();
    for (int i = 0; i < 5; i++) model.push_beat(good[i%3], 1'b0, 1'b0);
    model.push_beat(good[2], 1'b0, 1'b1);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == n + 2, "six damaged beats consume two IDs");
    self_check(model.cnt_malformed == 1 && model.err == 3'b001, "one damaged packet");

    // V0 V1, a token with base m, then V2 with tlast
    model.push_beat(good[0], 1'b0, 1'b0);
    model.push_beat(good[1], 1'b0, 1'b0);
    model.push_beat(token(.base(500)), 1'b1, 1'b0);
    model.push_beat(good[2], 1'b0, 1'b1);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == 501, "token inside a packet: next good gets m + 1");
    self_check(model.cnt_malformed == 3 && model.cnt_tokens == 2, "two damaged packets around it");

    // tlast on the first and on the second beat
    n = model.prim_counter();
    model.push_beat(good[0], 1'b0, 1'b1);
    model.push_beat(good[0], 1'b0, 1'b0);
    model.push_beat(good[1], 1'b0, 1'b1);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == n + 2, "short packets consume one ID each");
    self_check(model.cnt_malformed == 5, "short packets counted");

    // Resynchronization after a token holds across a second token
    model.push_beat(good[0], 1'b0, 1'b0);
    model.push_beat(token(.base(700)), 1'b1, 1'b0);
    model.push_beat(token(.base(800)), 1'b1, 1'b0);
    tri3(model, good[0], good[1], good[2]);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == 801, "damaged tail after two tokens");
    self_check(model.cnt_malformed == 7 && model.cnt_tri_in == 5, "tail counted as damaged");

    // Token tlast is ignored
    model.push_beat(token(.base(900)), 1'b1, 1'b1);
    tri3(model, good[0], good[1], good[2]);
    self_check(model.last_prim.prim_id == 900 && model.cnt_malformed == 7, "token tlast ignored");

    // Reset
    model.push_beat(good[0], 1'b0, 1'b0);
    model.reset();
    tri3(model, good[0], good[1], good[2]);
    self_check(
        model.last_prim.prim_id == 0 && model.cnt_tri_in == 1 && model.cnt_malformed == 0
          && model.expected.size() == 1 && model.cnt_tokens == 0,
        "reset clears the parser");
  endtask

  task automatic test_bary();
    car_ref_model              model = new();
    car_ref_prim               prim;
    car_ref_quad_values        vals;
    real                       lod_hand;
    real                       e1;
    real                       e2;
    real                       uq            [4];
    real                       vq            [4];
    real                       dudx;
    real                       dvdx;
    real                       dudy;
    real                       dvdy;
    bit                 [15:0] quads         [int];

    // b = (40, 6, 3) / 49 at pixel (1, 1) for w = (1, 2, 4); u = b1, v = b2
    model.push_beat(token(.uv_sets(1)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0, 0, 0), vtx(8, 0, 1.0, 2.0, 1, 0), vtx(0, 8, 0.25, 4.0, 0, 1));
    prim = model.last_prim;
    vals = prim.evaluate(0, 0, 16'h1111);
    self_check(vals.checked[3] && !vals.fallback[3], "pixel (1,1) is checked");
    self_check(vals.eval_x[3] == 384 && vals.eval_y[3] == 384, "1x evaluates at the center");
    self_check(near(vals.b[3][0], 40.0 / 49.0, 1e-15), "b0 = 40/49");
    self_check(near(vals.b[3][1], 6.0 / 49.0, 1e-15), "b1 = 6/49");
    self_check(near(vals.b[3][2], 3.0 / 49.0, 1e-15), "b2 = 3/49");
    self_check(near(vals.depth[3], 0.546875, 1e-15), "depth is linear in screen space");
    self_check(near(vals.u[3][0], 6.0 / 49.0, 1e-15) && near(vals.v[3][0], 3.0 / 49.0, 1e-15),
          "u and v");
    self_check(near(vals.dudx[3][0], 27.5 / 300.125, 1e-13), "du/dx analytic");
    self_check(near(vals.dvdx[3][0], 1.5 / 300.125, 1e-13), "dv/dx analytic");
    self_check(near(vals.dudy[3][0], 4.5 / 300.125, 1e-13), "du/dy analytic");
    self_check(near(vals.dvdy[3][0], 14.5 / 300.125, 1e-13), "dv/dy analytic");
    lod_hand = 0.5 * $ln(758.5) / $ln(2.0) - $ln(300.125) / $ln(2.0);
    self_check(near(vals.lod[3][0], lod_hand, 1e-12), "analytic LOD");

    // Same triangle, 8x8 texels and quad differences
    model.push_beat(token(.uv_sets(1), .deriv_quad(1), .log2_w0(3), .log2_h0(3)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0, 0, 0), vtx(8, 0, 1.0, 2.0, 1, 0), vtx(0, 8, 0.25, 4.0, 0, 1));
    vals = model.last_prim.evaluate(0, 0, 16'h1111);
    for (int p = 0; p < 4; p++) begin
      e1    = ((p & 1) + 0.5) / 8.0;
      e2    = ((p >> 1) + 0.5) / 8.0;
      uq[p] = 4.0 * e1 / (8.0 * (1.0 - e1 - e2) + 4.0 * e1 + 2.0 * e2);
      vq[p] = 2.0 * e2 / (8.0 * (1.0 - e1 - e2) + 4.0 * e1 + 2.0 * e2);
    end
    dudx = 8.0 * (uq[1] - uq[0]);
    dvdx = 8.0 * (vq[1] - vq[0]);
    dudy = 8.0 * (uq[2] - uq[0]);
    dvdy = 8.0 * (vq[2] - vq[0]);
    lod_hand = 0.5 * $ln(((dudx * dudx + dvdx * dvdx) > (dudy * dudy + dvdy * dvdy))
                         ? (dudx * dudx + dvdx * dvdx) : (dudy * dudy + dvdy * dvdy)) / $ln(2.0);
    self_check(near(vals.u[0][0], uq[0], 1e-15) && near(vals.u[3][0], uq[3], 1e-15),
          "u at the quad's centers");
    self_check(near(vals.lod[0][0], lod_hand, 1e-12) && near(vals.lod[1][0], lod_hand, 1e-12),
          "quad-difference LOD of pixels 0 and 1");

    // 4x: partly covered pixel (3, 4) evaluates at its lowest covered sample
    model.push_beat(token(.msaa4x(1)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0), vtx(8, 0, 1.0, 2.0), vtx(0, 8, 0.25, 4.0));
    newest_quads(model, quads);
    self_check(quads.exists(car_ref_quad_key(1, 2)) && quads[car_ref_quad_key(1, 2)][7:4] == 4'h5,
          "4x mask of pixel (3,4)");
    vals = model.last_prim.evaluate(1, 2, quads[car_ref_quad_key(1, 2)]);
    self_check(vals.eval_x[1] == 3 * 256 + 96 && vals.eval_y[1] == 4 * 256 + 32,
          "4x partial pixel evaluates at sample 0");
    self_check(vals.eval_x[0] == 2 * 256 + 128 && vals.checked[0], "4x full pixel at its center");

    // Fallback where S <= 0 at a helper far outside a steep w gradient
    model.push_beat(token(.uv_sets(1)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0e-6), vtx(8, 0, 1.0, 1.0), vtx(0, 8, 0.25, 1.0));
    vals = model.last_prim.evaluate(4, 4, 16'h0000);
    self_check(!model.last_prim.ratio_ok, "w ratio above 2^16 is not bounded");
    self_check(vals.fallback[3] && vals.lod[3][0] == CarRefLodMin, "fallback has zero derivatives");
    self_check(near(vals.b[3][1], (9.5 * 256.0 * 2048.0) / (2048.0 * 2048.0), 1e-15),
          "fallback uses E / 2A");
  endtask

  // Derivatives and LOD of large uv: scaling u and v by 2^k scales every derivative by 2^k and
  // adds k to the LOD, and a common offset of 2^k leaves the derivatives of the rest unchanged.
  task automatic test_large_uv();
    car_ref_model       model = new();
    car_ref_quad_values base      [2];
    car_ref_quad_values vals;
    int                 exponents [7] = '{0, 60, 62, 64, 70, 100, 126};
    real                scale;
    real                offset;
    real                rel;

    for (int mode = 0; mode < 2; mode++) begin
      model.push_beat(token(.uv_sets(1), .deriv_quad(mode[0])), 1'b1, 1'b0);
      tri3(model, vtx(0, 0, 0.5, 1.0, 0.25, -0.5), vtx(8, 0, 1.0, 2.0, 1.0, 0.75),
           vtx(0, 8, 0.25, 4.0, -1.0, 1.0));
      base[mode] = model.last_prim.evaluate(0, 0, 16'h1111);
    end
    foreach (exponents[n]) begin
      scale = 2.0 ** exponents[n];
      for (int mode = 0; mode < 2; mode++) begin
        model.push_beat(token(.uv_sets(1), .deriv_quad(mode[0])), 1'b1, 1'b0);
        tri3(model, vtx(0, 0, 0.5, 1.0, 0.25 * scale, -0.5 * scale),
             vtx(8, 0, 1.0, 2.0, 1.0 * scale, 0.75 * scale), vtx(0, 8, 0.25, 4.0, -1.0 * scale, scale));
        vals = model.last_prim.evaluate(0, 0, 16'h1111);
        for (int p = 0; p < 4; p++) begin
          rel = 1e-12 * scale;
          self_check(near(vals.dudx[p][0], scale * base[mode].dudx[p][0], rel)
                && near(vals.dudy[p][0], scale * base[mode].dudy[p][0], rel)
                && near(vals.dvdx[p][0], scale * base[mode].dvdx[p][0], rel)
                && near(vals.dvdy[p][0], scale * base[mode].dvdy[p][0], rel),
                $sformatf("derivatives scale with uv at 2^%0d, mode %0d, pixel %0d", exponents[n],
                          mode, p));
          self_check(near(vals.lod[p][0], base[mode].lod[p][0] + real'(exponents[n]), 1e-9),
                $sformatf("LOD rises by %0d at 2^%0d, mode %0d, pixel %0d", exponents[n],
                          exponents[n], mode, p));
          self_check(near(vals.u[p][0], scale * base[mode].u[p][0], 1e-15 * scale),
                $sformatf("u scales at 2^%0d", exponents[n]));
        end

        // Offset of 2^k on every vertex, differences of 2^(k-10)
        if (exponents[n] < 10) continue;
        offset = scale;
        scale  = 2.0 ** (exponents[n] - 10);
        model.push_beat(token(.uv_sets(1), .deriv_quad(mode[0])), 1'b1, 1'b0);
        tri3(model, vtx(0, 0, 0.5, 1.0, offset + 0.25 * scale, offset - 0.5 * scale),
             vtx(8, 0, 1.0, 2.0, offset + 1.0 * scale, offset + 0.75 * scale),
             vtx(0, 8, 0.25, 4.0, offset - 1.0 * scale, offset + scale));
        vals = model.last_prim.evaluate(0, 0, 16'h1111);
        for (int p = 0; p < 4; p++) begin
          self_check(near(vals.lod[p][0], base[mode].lod[p][0] + real'(exponents[n] - 10),
                     1e-6),
                $sformatf("LOD with an offset of 2^%0d, mode %0d, pixel %0d", exponents[n], mode, p));
        end
        scale = offset;
      end
    end
  endtask

  // UV RANGE OF THE BOUNDS
  function automatic bit set_judged(real u0, real u1, real u2, real v0 = 0.0, real v1 = 1.0,
                                    real v2 = 2.0);
    car_ref_model model = new();
    model.push_beat(token(.uv_sets(2)), 1'b1, 1'b0);
    tri3(model, vtx(0, 0, 0.5, 1.0, 0.0, 0.0, u0, v0), vtx(8, 0, 0.5, 1.0, 0.0, 0.0, u1, v1),
         vtx(0, 8, 0.5, 1.0, 0.0, 0.0, u2, v2));
    if (!model.last_prim.set_in_range[0]) return 1'b0;  // set 0 is always inside
    return model.last_prim.set_in_range[1];
  endfunction

  // Narrow triangle with its apex A at (100.5, 99) and its base along y = 101 from R at
  // x = 100.5 + 52/256 to L at 100.5 - 52/256, vertices in the order A, R, L. The barycentric of
  // R is 321/104 at the helper pixel (101, 101), the largest of the quad. With rotate the order
  // is R, L, A, so that this largest value is b0.
  function automatic car_ref_quad_values helper_quad(bit deriv_quad, real u_a, real u_r, real u_l,
                                                     real v_a = 0.0, real v_r = 0.0,
                                                     real v_l = 0.0, bit rotate = 1'b0);
    car_ref_model model = new();
    real          h = 52.0 / 256.0;
    logic [255:0] apex;
    logic [255:0] right;
    logic [255:0] left;
    apex  = vtx(100.5, 99.0, 0.5, 1.0, u_a, v_a);
    right = vtx(100.5 + h, 101.0, 0.5, 1.0, u_r, v_r);
    left  = vtx(100.5 - h, 101.0, 0.5, 1.0, u_l, v_l);
    model.push_beat(token(.uv_sets(1), .deriv_quad(deriv_quad)), 1'b1, 1'b0);
    if (rotate) tri3(model, right, left, apex);
    else tri3(model, apex, right, left);
    return model.last_prim.evaluate(50, 50, 16'h0001);
  endfunction

  // The same apex with a base 20 pixels wide, and u = (c, c + d, c + d). Every helper pixel of
  // row 101 has b_apex = -0.25, so u = c + 1.25 d there, while no |b_i| of the quad exceeds 1.3.
  function automatic car_ref_quad_values wide_quad(bit deriv_quad, real c, real d);
    car_ref_model model = new();
    model.push_beat(token(.uv_sets(1), .deriv_quad(deriv_quad)), 1'b1, 1'b0);
    tri3(model, vtx(100.5, 99.0, 0.5, 1.0, c, 0.0), vtx(110.5, 101.0, 0.5, 1.0, c + d, 0.0),
         vtx(90.5, 101.0, 0.5, 1.0, c + d, 0.0));
    return model.last_prim.evaluate(50, 50, 16'h0011);
  endfunction

  function automatic real quad_u_max(car_ref_quad_values vals);
    real m = 0.0;
    for (int p = 0; p < 4; p++) if (car_ref_abs(vals.u[p][0]) > m) m = car_ref_abs(vals.u[p][0]);
    return m;
  endfunction

  function automatic real quad_b_max(car_ref_quad_values vals);
    real m = 0.0;
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < 3; i++) if (car_ref_abs(vals.b[p][i]) > m) m = car_ref_abs(vals.b[p][i]);
    end
    return m;
  endfunction

  task automatic test_uv_range();
    real                big = 2.0 ** 127;
    real                top = 2.0 ** 128 - 2.0 ** 104;  // largest finite FP32
    real                least = 2.0 ** -100;
    real                below = (2.0 ** -100) * (1.0 - 2.0 ** -24);  // next FP32 down
    real                tiny = 2.0 ** -125;
    real                limit = (2.0 ** 128) * 104.0 / 321.0;  // b_R of the helper times d
    real                d_in = car_ref_fp_to_real(fp(limit * (1.0 - 2.0 ** -16)));
    real                d_out = car_ref_fp_to_real(fp(limit * (1.0 + 2.0 ** -16)));
    real                c_edge = 0.6875 * (2.0 ** 128);
    car_ref_quad_values vals;

    // Large vertex differences, rounded to FP32
    self_check(set_judged(0.0, 1.5 * big, -1.5 * big) == 1'b0, "u2 - u1 of -3 * 2^127 is outside");
    self_check(set_judged(0.0, big - 2.0 ** 103, -(big - 2.0 ** 103)) == 1'b1,
          "u2 - u1 of -(2^128 - 2^104) is inside");
    self_check(set_judged(0.0, big, -big) == 1'b0, "u2 - u1 of -2^128 is outside");
    self_check(set_judged(0.0, top, -(2.0 ** 103 - 2.0 ** 79)) == 1'b1,
          "u2 - u1 of -(2^128 - 2^103 - 2^79) rounds to a finite value and is inside");
    self_check(set_judged(0.0, top, -(2.0 ** 103)) == 1'b0,
          "u2 - u1 of -(2^128 - 2^103) rounds to infinity and is outside");
    self_check(set_judged(0.0, 0.0, 0.0, 0.0, 1.5 * big, -1.5 * big) == 1'b0, "a v difference counts");

    // Small vertex differences
    self_check(set_judged(0.0, least, 1.0) == 1'b1, "a difference of exactly 2^-100 is inside");
    self_check(set_judged(0.0, below, 1.0) == 1'b0, "a difference just below 2^-100 is outside");
    self_check(set_judged(tiny, 1.25 * tiny, 1.0) == 1'b0, "a difference of 2^-127 is outside");
    self_check(set_judged(2.0 ** -126, least, 1.0) == 1'b0,
          "a difference of 2^-100 - 2^-126 is outside, although FP32 rounds it to 2^-100");
    self_check(set_judged(0.0, 2.0 ** -110, least) == 1'b0, "a difference of 2^-110 is outside");
    self_check(set_judged(1.0, 1.0, 2.0) == 1'b1, "a zero difference is inside");
    self_check(set_judged(0.0, 0.0, 0.0, 0.0, 0.0, 2.0 ** -110) == 1'b0,
          "a small v difference counts");

    // Largest coordinate
    self_check(set_judged(0.0, least, 0.0) == 1'b1,
          "largest coordinate and differences of exactly 2^-100 are inside");
    self_check(set_judged(below, -below, below) == 1'b0,
          "largest coordinate just below 2^-100 is outside with differences near 2^-99");
    self_check(set_judged(2.0 ** -101, -(2.0 ** -101), 2.0 ** -101) == 1'b0,
          "largest coordinate of 2^-101 is outside with differences of exactly 2^-100");
    self_check(set_judged(0.0, 0.0, 0.0) == 1'b1, "an all-zero u is inside");
    self_check(set_judged(2.0 ** -130, 0.0, 0.0) == 1'b1, "a denormal coordinate is flushed to zero");
    self_check(set_judged(0.0, 1.0, 2.0, 2.0 ** -101, -(2.0 ** -101), 2.0 ** -101) == 1'b0,
          "the largest v coordinate counts");

    // Quad condition, products of a barycentric with a difference
    vals = helper_quad(1'b1, 0.0, 1.875 * (2.0 ** 126), 1.875 * (2.0 ** 126));
    self_check(vals.checked[0] && !vals.checked[1] && !vals.checked[2] && !vals.checked[3],
          "helper quad has one covered pixel");
    self_check(near(quad_b_max(vals), 321.0 / 104.0, 1e-12), "largest barycentric of the helper quad");
    self_check(vals.uv_bounded[0][0] && !vals.lod_bounded[0][0],
          "review case of D2 is outside for the LOD by the product condition");
    vals = helper_quad(1'b1, 0.0, d_in, d_in);
    self_check(quad_u_max(vals) < 0.5 * (2.0 ** 128), "u stays far below 2^128 in the product cases");
    self_check(vals.lod_bounded[0][0], "b_R (u_R - u_A) just below 2^128 keeps the LOD bound");
    vals = helper_quad(1'b1, 0.0, d_out, d_out);
    self_check(quad_u_max(vals) < 0.5 * (2.0 ** 128) && vals.uv_bounded[0][0]
          && !vals.lod_bounded[0][0], "b_R (u_R - u_A) just above 2^128 drops the LOD bound only");
    self_check(helper_quad(1'b1, 0.0, 0.0, d_in).lod_bounded[0][0],
          "b_R (u_L - u_R) just below 2^128 is inside");
    self_check(!helper_quad(1'b1, 0.0, 0.0, d_out).lod_bounded[0][0],
          "b_R (u_L - u_R) just above 2^128 is outside, although u uses b_L only");
    self_check(helper_quad(1'b1, 0.0, 0.0, 0.0, 0.0, d_in, d_in).lod_bounded[0][0],
          "b_R (v_R - v_A) just below 2^128 is inside");
    self_check(!helper_quad(1'b1, 0.0, 0.0, 0.0, 0.0, d_out, d_out).lod_bounded[0][0],
          "b_R (v_R - v_A) just above 2^128 is outside");
    vals = helper_quad(1'b1, 0.0, d_out, d_out, 0.0, 0.0, 0.0, 1'b1);
    self_check(near(car_ref_abs(vals.b[3][0]), 321.0 / 104.0, 1e-12) && !vals.lod_bounded[0][0],
          "b0 as the largest barycentric counts");
    self_check(helper_quad(1'b1, 0.0, d_in, d_in, 0.0, 0.0, 0.0, 1'b1).lod_bounded[0][0],
          "b0 just below the limit is inside");
    self_check(helper_quad(1'b0, 0.0, d_out, d_out).lod_bounded[0][0],
          "analytic mode has no product condition");

    // Quad condition, u at the helper pixels
    vals = wide_quad(1'b1, c_edge - 2.0 ** 117, 2.0 ** 126);
    self_check(vals.checked[0] && vals.checked[1] && !vals.checked[2] && !vals.checked[3],
          "wide quad has its upper row covered");
    self_check(quad_b_max(vals) < 1.3 && quad_u_max(vals) < 2.0 ** 128
          && quad_u_max(vals) > (1.0 - 2.0 ** -10) * (2.0 ** 128), "helper u just below 2^128");
    self_check(vals.lod_bounded[0][0] && vals.lod_bounded[1][0],
          "helper u just below 2^128 keeps the LOD bound");
    vals = wide_quad(1'b1, c_edge + 2.0 ** 117, 2.0 ** 126);
    self_check(quad_u_max(vals) >= 2.0 ** 128 && quad_u_max(vals) < (1.0 + 2.0 ** -10) * (2.0 ** 128),
          "helper u just above 2^128");
    self_check(vals.uv_bounded[0][0] && !vals.lod_bounded[0][0],
          "helper u above 2^128 drops the LOD bound only");
    vals = wide_quad(1'b0, c_edge + 2.0 ** 117, 2.0 ** 126);
    self_check(vals.lod_bounded[0][0], "analytic mode ignores u at the helper pixels");
  endtask

  // An out-of-range set 1 beside an ordinary set 0. Faults in set 1 that keep u and v finite must
  // pass, an infinite or NaN value must fail, and set 0 keeps its bounds.
  function automatic int unsigned range_run(int fault);
    car_ref_model      model = new();
    car_ref_scoreboard sb = new(model);
    car_ref_beat_t     beats[$];
    real               big = 1.5 * (2.0 ** 127);
    bit                done = 1'b0;
    sb.silent = 1'b1;
    model.push_beat(token(.uv_sets(2), .deriv_quad(fault[0]), .log2_w0(3), .log2_h0(3)), 1'b1,
                    1'b0);
    tri3(model, vtx(0, 0, 0.5, 2.0, 0.25, 0.5, 0.0, 0.0), vtx(12, 1, 0.5, 1.0, 1.0, 0.75, big, 1.0),
         vtx(1, 11, 0.5, 2.0, -1.0, 1.0, -big, 2.0));
    encode_items(model, 1'b0, beats);

    // Helper pixels of set 1 can lie beyond the FP32 range, where a block sends the largest value
    foreach (beats[i]) begin
      if (beats[i].user[1:0] != CarBeatUv) continue;
      for (int f = 0; f < 8; f++) begin
        if (car_ref_fp_special(beats[i].data[32*f+:32])) begin
          beats[i].data[32*f+:32] = {beats[i].data[32*f+31], 31'h7f7f_ffff};
        end
      end
    end

    foreach (beats[i]) begin
      if (done || beats[i].user[1:0] != CarBeatQuad || !beats[i].user[30]) continue;
      done = 1'b1;
      case (fault >> 1)
        1: beats[i+2].data[31:0] = 32'h7f80_0000;  // set 1 u infinite
        2: beats[i+2].data[63:32] = 32'h7fc0_0000;  // set 1 v NaN
        3: beats[i+2].data[31:0] = fp(-0.5 * big);  // set 1 u finite, far off
        4: beats[i+2].user[3+:16] += 16'd2560;  // set 1 LOD off by 10
        5: beats[i+1].data[31:0] ^= 32'h0000_4000;  // set 0 u off
        default: ;
      endcase
    end
    feed(sb, beats);
    self_check(done && sb.uv_unbounded > 0 && sb.lod_unbounded > 0 && sb.uv_checked > 0,
          $sformatf("range run %0d has bounded and unbounded pixels", fault));
    self_check(sb.uv_checked_set[0] == sb.uv_checked && sb.lod_checked_set[0] == sb.lod_checked
          && sb.uv_unbounded_set[1] == sb.uv_unbounded && sb.lod_unbounded_set[1] == sb.lod_unbounded
          && sb.uv_checked_set[1] == 0 && sb.uv_unbounded_set[0] == 0
          && sb.lod_within_set[0] == sb.lod_within && sb.uv_miss_set[0] == sb.uv_miss,
          $sformatf("range run %0d counts each set on its own", fault));
    return sb.final_check();
  endfunction

  task automatic test_range_scoreboard();
    string names[6] = '{"clean", "set 1 u infinite", "set 1 v NaN", "set 1 u finite and far off",
                        "set 1 LOD off by 10", "set 0 u off"};
    bit    fails[6] = '{0, 1, 1, 0, 0, 1};
    for (int kind = 0; kind < 6; kind++) begin
      for (int mode = 0; mode < 2; mode++) begin
        self_check((range_run(2 * kind + mode) > 0) == fails[kind],
              $sformatf("out-of-range set, %s, mode %0d: scoreboard %s", names[kind], mode,
                        fails[kind] ? "fails" : "passes"));
      end
    end
  endtask

  // Span rasterizer against a per-sample test on random triangles
  task automatic test_random_coverage();
    car_ref_model           model = new();
    car_state_regs_t        regs;
    car_ref_prim            prim;
    bit              [15:0] quads          [int];
    bit              [15:0] brute          [int];
    longint                 vx             [3];
    longint                 vy             [3];
    int                     key;
    int                     mismatches = 0;
    int                     kept = 0;
    bit                     msaa4x;
    void'($urandom(7));
    for (int t = 0; t < 300; t++) begin
      if (t % 25 == 0) begin
        regs       = CarStateRegsReset;
        regs.vp_x0 = $urandom_range(0, 6);
        regs.vp_y0 = $urandom_range(0, 6);
        regs.vp_w  = $urandom_range(4, 20);
        regs.vp_h  = $urandom_range(4, 20);
        regs.sc_en = $urandom_range(0, 1);
        regs.sc_x0 = $urandom_range(0, 8);
        regs.sc_y0 = $urandom_range(0, 8);
        regs.sc_x1 = $urandom_range(4, 24);
        regs.sc_y1 = $urandom_range(4, 24);
        for (int s = 0; s < 4; s++) begin
          regs.pattern[s].x = ($urandom_range(0, 3) == 0) ? 8'd128 : 8'($urandom_range(0, 255));
          regs.pattern[s].y = ($urandom_range(0, 3) == 0) ? 8'd0 : 8'($urandom_range(0, 255));
        end
        msaa4x = $urandom_range(0, 1);
        model.commit(regs);
        model.push_beat(token(.msaa4x(msaa4x)), 1'b1, 1'b0);
      end
      for (int i = 0; i < 3; i++) begin
        // Half the vertices on the 1/2-pixel grid so that edges cross sample points
        if ($urandom_range(0, 1)) begin
          vx[i] = 128 * $signed($urandom_range(0, 48)) - 512;
          vy[i] = 128 * $signed($urandom_range(0, 48)) - 512;
        end else begin
          vx[i] = $signed($urandom_range(0, 7000)) - 700;
          vy[i] = $signed($urandom_range(0, 7000)) - 700;
        end
      end
      tri3(model, vtx(vx[0] / 256.0, vy[0] / 256.0), vtx(vx[1] / 256.0, vy[1] / 256.0), vtx(
           vx[2] / 256.0, vy[2] / 256.0));
      if (model.last_fate != "kept" && model.last_fate != "kept without coverage") continue;
      kept++;
      prim = model.last_prim;
      quads.delete();
      foreach (prim.quads[k]) quads[k] = prim.quads[k];
      brute.delete();
      for (longint py = prim.box_y0 - 2; py <= prim.box_y1 + 2; py++) begin
        for (longint px = prim.box_x0 - 2; px <= prim.box_x1 + 2; px++) begin
          if (px < prim.box_x0 || px > prim.box_x1 || py < prim.box_y0 || py > prim.box_y1)
            continue;
          for (int s = 0; s < prim.samples(); s++) begin
            if (prim.covered_at(
                    256 * px + prim.sample_off_x(s), 256 * py + prim.sample_off_y(s)
                )) begin
              key = car_ref_quad_key(int'(px / 2), int'(py / 2));
              if (!brute.exists(key)) brute[key] = '0;
              brute[key][4*(2*(py%2)+px%2)+s] = 1'b1;
            end
          end
        end
      end
      if (brute.size() != quads.size()) mismatches++;
      else foreach (brute[k]) if (!quads.exists(k) || quads[k] != brute[k]) mismatches++;
      drop_expected(model);
    end
    self_check(mismatches == 0 && kept > 100, $sformatf(
          "span coverage equals per-sample coverage (%0d kept, %0d differ)", kept, mismatches));
  endtask

  task automatic test_scoreboard();
    car_ref_model      model = new();
    car_ref_scoreboard sb = new(model);
    car_ref_beat_t     beats           [$];

    // Clean run, quads of each primitive in reverse order
    scenario(model);
    self_check(model.expected.size() == 6, "scenario has six output items");
    encode_items(model, 1'b1, beats);
    self_check(model.count_pending() == model.pending && model.pending == model.cnt_quads + 3,
          "pending count matches the items");
    feed(sb, beats);
    self_check(sb.outstanding() == 0 && sb.errors == 0, "clean run has no errors");
    self_check(sb.quads_seen == model.cnt_quads && sb.tokens_seen == 3, "packets counted");
    self_check(
        sb.bary_checked > 20 && sb.uv_checked > 20 && sb.lod_checked > 20 && sb.finite_checked > 0,
        "values checked");
    self_check(sb.bary_worst < 2.0 ** -22, "FP32 rounding far inside the bary bound");
    self_check(sb.lod_within == sb.lod_checked, "every encoded LOD within 1/32");
    self_check(sb.final_check() == 0, "final check passes");

    // Reset in the middle of a packet
    model.reset();
    scenario(model);
    encode_items(model, 1'b0, beats);
    sb.out_beat(beats[1].data, beats[1].user, beats[1].last);
    model.reset();
    sb.flush_reset();
    self_check(sb.outstanding() == 0, "flush_reset drops expectations");
    scenario(model);
    feed(sb, beats);
    self_check(sb.errors == 0 && sb.outstanding() == 0, "run after reset has no errors");

    // Each deliberate fault fails the scoreboard
    expect_fail(0, "coverage bit");
    expect_fail(1, "prim_last early");
    expect_fail(2, "prim_last missing");
    expect_fail(3, "lost quad");
    expect_fail(4, "duplicated quad");
    expect_fail(5, "later primitive first");
    expect_fail(6, "b1 off by 2^-16");
    expect_fail(7, "depth off");
    expect_fail(8, "v off");
    expect_fail(9, "token payload");
    expect_fail(10, "uv reserved bit");
    expect_fail(11, "tlast early");
    expect_fail(12, "uv set index");
    expect_fail(13, "primitive ID");
    expect_fail(14, "front bit");
    expect_fail(15, "LOD off by 1/16");
    expect_fail(16, "token before quads");
    expect_fail(17, "NaN at a helper pixel");
    expect_fail(18, "reserved beat kind");
    expect_fail(19, "lost token");
  endtask

  // BIN TOKENS
  function automatic logic [255:0] bin_token(int x0, int y0, int x1, int y1, int bin = 0,
                                             logic [3:0] flags = '0);
    logic [255:0] data = '0;
    data[11:8]  = flags;
    data[27:16] = 12'(bin);
    return bin_token_rect(data, x0, y0, x1, y1);
  endfunction

  task automatic test_bin_tokens();
    car_ref_model    model = new();
    car_state_regs_t regs = CarStateRegsReset;
    bit [15:0]       quads[int];
    logic [255:0]    data;
    int unsigned     n;

    // Enable off: bit 7 is ignored and the token loads modes and IDs
    model.push_beat(bin_token(0, 0, 4, 4) | token(.base(40), .msaa4x(1)), 1'b1, 1'b0);
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "kept" && model.last_prim.prim_id == 40 && model.last_prim.msaa4x,
          "bit 7 ignored while bin_en is 0");
    self_check(!model.bin_clip_on() && model.bin_tokens == 0, "no bin clip while bin_en is 0");

    // Enable committed: a bin token clips, keeps the modes and the ID counter
    model.commit(regs, 1'b1);
    model.push_beat(token(.base(100), .uv_sets(1)), 1'b1, 1'b0);
    model.push_beat(bin_token(16, 8, 32, 24, 3, 4'b0011), 1'b1, 1'b0);
    self_check(model.bin_clip_on() && model.bin_tokens == 1, "bin token turns the clip on");
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "kept" && model.last_prim.prim_id == 100 && model.last_prim.nuv == 1,
          "bin token keeps the draw modes and the ID counter");
    self_check(model.last_prim.box_x0 == 16 && model.last_prim.box_x1 == 30
            && model.last_prim.box_y0 == 10 && model.last_prim.box_y1 == 23,
          "box clipped to the bin");
    tri3(model, vtx(10, 10), vtx(40, 10), vtx(10, 40));
    newest_quads(model, quads);
    self_check(pixel_covered(quads, 16, 11, 0) && !pixel_covered(quads, 15, 11, 0)
            && !pixel_covered(quads, 12, 11, 0), "coverage stops at the bin's left edge");
    self_check(pixel_covered(quads, 17, 23, 0) && !pixel_covered(quads, 17, 24, 0)
            && pixel_covered(quads, 31, 12, 0) && !pixel_covered(quads, 32, 12, 0),
          "coverage stops at the bin's exclusive edges");

    // Box outside the bin is culled and counted; the ID is still consumed
    n = model.cnt_culled;
    tri3(model, vtx(40, 10), vtx(60, 10), vtx(40, 30));
    self_check(model.last_fate == "culled empty box" && model.cnt_culled == n + 1
            && model.last_prim.prim_id == 102, "triangle outside the bin");
    tri3(model, vtx(31.9, 30), vtx(40, 30), vtx(35, 40));
    self_check(model.last_fate == "culled empty box", "box right of the bin, touching x1");
    tri3(model, vtx(31.5, 23.5), vtx(40, 23.5), vtx(35, 40));
    self_check(model.last_fate != "culled empty box" && model.last_prim.box_x1 == 31
            && model.last_prim.box_y1 == 23, "box touching the bin's last pixel");

    // Empty clips
    model.push_beat(bin_token(20, 8, 20, 24), 1'b1, 1'b0);
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "culled empty box" && model.last_prim.prim_id == 105, "x1 = x0 is empty");
    model.push_beat(bin_token(20, 30, 40, 12), 1'b1, 1'b0);
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "culled empty box", "y1 < y0 is empty");

    // An ordinary token with bin_en on keeps the clip, bit 7 clear or not a bin token
    model.push_beat(bin_token(0, 0, 8, 8), 1'b1, 1'b0);
    model.push_beat(token(.base(200)), 1'b1, 1'b0);
    self_check(model.bin_clip_on(), "ordinary token keeps the clip while bin_en is 1");
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "culled empty box" && model.last_prim.prim_id == 200,
          "clip kept across an ordinary token, which loads the ID counter");

    // The bin rectangle intersects the viewport and the scissor
    regs.vp_x0 = 4;
    regs.vp_w  = 10;
    regs.sc_en = 1'b1;
    regs.sc_x0 = 0;
    regs.sc_y0 = 6;
    regs.sc_x1 = 100;
    regs.sc_y1 = 100;
    model.commit(regs, 1'b1);
    model.push_beat(bin_token(0, 0, 32, 32), 1'b1, 1'b0);
    tri3(model, vtx(0, 0), vtx(30, 0), vtx(0, 30));
    self_check(model.last_prim.box_x0 == 4 && model.last_prim.box_x1 == 13 && model.last_prim.box_y0 == 6
            && model.last_prim.box_y1 == 30, "bin, viewport and scissor intersected");
    regs = CarStateRegsReset;

    // A token whose snapshot has bin_en 0 turns the clip off; the commit alone does not
    model.commit(regs, 1'b0);
    self_check(model.bin_clip_on(), "commit alone leaves the clip");
    data = token(.base(300));
    data[7] = 1'b1;
    model.push_beat(data, 1'b1, 1'b0);
    self_check(!model.bin_clip_on(), "token with bin_en 0 turns the clip off");
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_fate == "kept" && model.last_prim.prim_id == 300
            && model.last_prim.box_x1 == 30, "immediate mode after the clip is off");

    // Damaged packet split by a bin token: the tail consumes n + 1
    model.commit(regs, 1'b1);
    model.push_beat(token(.base(400)), 1'b1, 1'b0);
    model.push_beat(vtx(0, 0), 1'b0, 1'b0);
    model.push_beat(vtx(8, 0), 1'b0, 1'b0);
    model.push_beat(bin_token(0, 0, 64, 64), 1'b1, 1'b0);
    model.push_beat(vtx(0, 8), 1'b0, 1'b1);
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(model.last_prim.prim_id == 402, "bin token inside a packet: next good gets n + 2");

    // Every token leaves with its payload, bin tokens included
    n = 0;
    foreach (model.expected[i]) if (model.expected[i].kind == CarRefItemToken) n++;
    self_check(n == model.cnt_tokens && n == 11, "every token expected at the output");

    // Reset turns the clip and the enable off
    model.reset();
    model.push_beat(bin_token(0, 0, 4, 4) | token(.base(7)), 1'b1, 1'b0);
    tri3(model, vtx(10, 10), vtx(30, 10), vtx(10, 30));
    self_check(!model.bin_clip_on() && model.last_prim.prim_id == 7, "reset clears bin_en and the clip");
  endtask

  initial begin
    test_reset_values();
    test_snap();
    test_reject();
    test_cull();
    test_fill_edge();
    test_fan(1'b0);
    test_fan(1'b1);
    test_malformed();
    test_bin_tokens();
    test_bary();
    test_large_uv();
    test_uv_range();
    test_range_scoreboard();
    test_random_coverage();
    test_scoreboard();
    self_finish();
  end

endmodule
