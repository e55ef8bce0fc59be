module car_bin_ref_selftest_tb;
  import car_bin_mem_pkg::*;
  import car_bin_ref_pkg::*;
  import car_tb_common_pkg::*;

  // HELPERS
  function automatic void check_int(longint got, longint expected, string what);
    self_check(got == expected, $sformatf("%s: %0d, expected %0d", what, got, expected));
  endfunction

  function automatic bit same(int got[$], int expected[$]);
    if (got.size() != expected.size()) return 1'b0;
    foreach (got[i]) if (got[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_entries(logic [63:0] got[$], logic [63:0] expected[$]);
    if (got.size() != expected.size()) return 1'b0;
    foreach (got[i]) if (got[i] !== expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [63:0] state_entry(int index);
    return {4'd2, 36'd0, 24'(index)};
  endfunction

  function automatic logic [63:0] tri_entry(int record, int unsigned id);
    return {4'd1, 4'd0, 24'(record), id};
  endfunction

  // Vertex in pixels, w = 1
  function automatic logic [255:0] vtx(real x, real y);
    return {32'h0, 32'h0, 32'h0, 32'h0, car_ref_real_to_fp(1.0), car_ref_real_to_fp(0.5),
            car_ref_real_to_fp(y), car_ref_real_to_fp(x)};
  endfunction

  function automatic logic [255:0] token(int unsigned base, int cull = 0, bit front_ccw = 0);
    logic [255:0] data = {192'hfeed_0000_0000_0000_0000_0000_0000_0000_0000_0000_0000_beef, 64'd0};
    data[2:1]   = 2'(cull);
    data[3]     = front_ccw;
    data[7]     = 1'b1;
    data[63:32] = base;
    return data;
  endfunction

  function automatic void tri3(car_bin_ref_model model, logic [255:0] a, logic [255:0] b,
                               logic [255:0] c);
    model.push_beat(a, 2'b00, 1'b0);
    model.push_beat(b, 2'b00, 1'b0);
    model.push_beat(c, 2'b00, 1'b1);
  endfunction

  // Triangle of pixel corners (x, y), (x + 9, y), (x, y + 9)
  function automatic void small_tri(car_bin_ref_model model, real x, real y);
    tri3(model, vtx(x, y), vtx(x + 9.0, y), vtx(x, y + 9.0));
  endfunction

  function automatic void frame_end(car_bin_ref_model model);
    model.push_beat('0, 2'b10, 1'b0);
  endfunction

  // 4 by 4 bins of 16 pixels at the origin, banks 1 MB apart
  function automatic car_bin_cfg grid_cfg(int rec_cap = 64, int tok_cap = 8, int pool_cap = 32);
    car_bin_cfg cfg = new();
    cfg.set_grid(0, 0, 64, 64, 0, 0);
    for (int k = 0; k < 2; k++) begin
      cfg.rec_base[k]  = 64'h10_0000 + 64'h40_0000 * k;
      cfg.tok_base[k]  = 64'h20_0000 + 64'h40_0000 * k;
      cfg.pool_base[k] = 64'h30_0000 + 64'h40_0000 * k;
      cfg.rec_cap[k]   = rec_cap;
      cfg.tok_cap[k]   = tok_cap;
      cfg.pool_cap[k]  = pool_cap;
    end
    return cfg;
  endfunction

  function automatic car_bin_ref_model new_model(car_bin_cfg cfg);
    car_bin_ref_model model = new();
    model.commit(cfg);
    return model;
  endfunction

  // Memory image of one ended pass, written as the specification lays it out
  function automatic car_bin_mem_store image(car_bin_pass pass);
    car_bin_mem_store store = new();
    int b = pass.bank;
    store.open_pass(pass.index, b, pass.cfg.rec_base[b], pass.cfg.rec_cap[b], pass.cfg.tok_base[b],
                    pass.cfg.tok_cap[b], pass.cfg.pool_base[b], pass.cfg.pool_cap[b]);
    store.close_pass(pass.index, pass.bytes(), pass.records, pass.tokens_used(), pass.chunk_top());
    pass.write_image(store);
    return store;
  endfunction

  function automatic void check_image_clean(car_bin_pass pass, car_bin_mem_store store, string what);
    string errors[$];
    check_int(pass.check_image(store, errors), 0, {what, ": image errors"});
    foreach (errors[i]) $display("  %s", errors[i]);
    self_check(store.completed.size() == 1, {what, ": pass complete in the store"});
  endfunction

  // Beats of a replay as a short string: B bin token, T token, V vertex beat, E frame end
  function automatic string shape(car_bin_beat_t beats[$]);
    string text = "";
    foreach (beats[i]) begin
      if (!beats[i].token) text = {text, "V"};
      else if (beats[i].data[11]) text = {text, "E"};
      else if (beats[i].data[7]) text = {text, "B"};
      else text = {text, $sformatf("T%0d", beats[i].data[63:32])};
    end
    return text;
  endfunction

  // CONFIGURATION
  task automatic test_consistency();
    car_bin_cfg cfg = grid_cfg();
    car_bin_cfg bad;
    self_check(cfg.consistent(), "4x4 grid consistent");
    bad = cfg.copy(); bad.w = 0;
    self_check(!bad.consistent(), "W of zero");
    bad = cfg.copy(); bad.w = 16385;
    self_check(!bad.consistent(), "W above 16384");
    bad = cfg.copy(); bad.bw_code = 5;
    self_check(!bad.consistent(), "bin width code 5");
    bad = cfg.copy(); bad.w = 16384; bad.h = 80;
    self_check(!bad.consistent(), "5120 bins");
    bad = cfg.copy(); bad.w = 16384; bad.h = 64; bad.pool_cap[0] = 8192; bad.pool_cap[1] = 8192;
    self_check(bad.bin_count() == 4096, "1024 by 4 bins");
    self_check(!bad.consistent(), "pools of 8192 chunks overlap the next region");
    bad.pool_base[1] = 64'h100_0000;
    bad.pool_base[0] = 64'h200_0000;
    self_check(bad.consistent(), "4096 bins with pools of 2N");
    bad = cfg.copy(); bad.pool_cap[1] = 31;
    self_check(!bad.consistent(), "pool below 2N");
    bad = cfg.copy(); bad.rec_base[0] += 64;
    self_check(!bad.consistent(), "record base not a multiple of 128");
    bad = cfg.copy(); bad.pool_base[1] += 256;
    self_check(!bad.consistent(), "pool base not a multiple of 512");
    bad = cfg.copy(); bad.tok_cap[0] = 1;
    self_check(!bad.consistent(), "token capacity 1");
    bad = cfg.copy(); bad.rec_cap[1] = 0;
    self_check(!bad.consistent(), "record capacity 0");
    bad = cfg.copy(); bad.tok_base[1] = bad.rec_base[0] + 128 * 63;
    self_check(!bad.consistent(), "token buffer inside a record buffer");
    bad = cfg.copy(); bad.tok_base[1] = bad.rec_base[0] + 128 * 64;
    self_check(bad.consistent(), "token buffer right after a record buffer");
    bad = cfg.copy(); bad.pool_base[0] = (64'sd1 <<< 40) - 512 * 32;
    self_check(bad.consistent(), "pool ending at 2^40");
    bad.pool_base[0] += 512;
    self_check(!bad.consistent(), "pool past 2^40");
  endtask

  // LISTED BINS
  task automatic test_listed();
    car_bin_ref_model model = new_model(grid_cfg());

    // Hypotenuse x + y = 40 pixels: bins with bx + by <= 2 that it reaches
    tri3(model, vtx(0.0, 0.0), vtx(40.0, 0.0), vtx(0.0, 40.0));
    self_check(model.last_tri.fate == CarBinKept, "right triangle kept");
    check_int(model.last_tri.box_bins(), 9, "right triangle bin box");
    self_check(same(model.last_tri.listed, {0, 1, 2, 4, 5, 8}), $sformatf("right triangle listed %p", model.last_tri.listed));

    // Corner of bin (1,1) exactly on the edge: E = 0 is not negative, so the bin is listed
    tri3(model, vtx(0.0, 0.0), vtx(32.0, 0.0), vtx(0.0, 32.0));
    self_check(same(model.last_tri.listed, {0, 1, 2, 4, 5, 8}), $sformatf("edge on a corner listed %p", model.last_tri.listed));

    // One subpixel less: bin (1,1) drops out and the box ends at column 1
    tri3(model, vtx(0.0, 0.0), vtx(8191.0 / 256.0, 0.0), vtx(0.0, 8191.0 / 256.0));
    check_int(model.last_tri.box_bins(), 4, "one subpixel less, bin box");
    self_check(same(model.last_tri.listed, {0, 1, 4}), $sformatf("one subpixel less listed %p", model.last_tri.listed));

    // Counter-clockwise order lists the same bins
    tri3(model, vtx(0.0, 0.0), vtx(0.0, 40.0), vtx(40.0, 0.0));
    self_check(same(model.last_tri.listed, {0, 1, 2, 4, 5, 8}), "counter-clockwise listed");

    // Triangle over the whole grid and beyond lists all 16
    tri3(model, vtx(-100.0, -100.0), vtx(300.0, -100.0), vtx(-100.0, 300.0));
    check_int(model.last_tri.listed.size(), 16, "covering triangle listed");
    check_int(model.cnt_tri_in, 5, "triangles in");
    check_int(model.open.listed, 37, "triangle entries of the open pass");
    frame_end(model);
    check_int(model.cnt_listed, 6 + 6 + 3 + 6 + 16, "CNT_LISTED");
  endtask

  // Random triangles on a cut grid: the listed set against each edge's maximum over the square,
  // taken at the corner that the edge's gradient points to, and every bin holding a point of the
  // triangle listed
  task automatic test_listed_random();
    car_bin_cfg       cfg = grid_cfg(64, 8, 64);
    car_bin_ref_model model;
    int unsigned      state = 32'h1234_5678;
    int               kept = 0;
    cfg.x0      = 37;
    cfg.y0      = 11;
    cfg.w       = 150;
    cfg.h       = 70;
    cfg.bw_code = 1;
    cfg.bh_code = 0;
    model = new_model(cfg);
    for (int k = 0; k < 300; k++) begin
      real     px[3];
      real     py[3];
      bit      listed[int];
      for (int v = 0; v < 3; v++) begin
        state = state * 1103515245 + 12345;
        px[v] = 20.0 + real'(state % 200000) / 1000.0;
        state = state * 1103515245 + 12345;
        py[v] = 0.0 + real'(state % 100000) / 1000.0;
      end
      tri3(model, vtx(px[0], py[0]), vtx(px[1], py[1]), vtx(px[2], py[2]));
      if (model.last_tri.fate != CarBinKept) continue;
      kept++;
      foreach (model.last_tri.listed[i]) listed[model.last_tri.listed[i]] = 1'b1;
      for (int by = model.last_tri.by0; by <= model.last_tri.by1; by++) begin
        for (int bx = model.last_tri.bx0; bx <= model.last_tri.bx1; bx++) begin
          longint xl = 256 * (37 + 32 * bx);
          longint yt = 256 * (11 + 16 * by);
          longint xr = xl + 256 * 32 - 1;
          longint yb = yt + 256 * 16 - 1;
          bit     expect_listed = 1'b1;
          bit     holds_point = 1'b0;
          for (int i = 0; i < 3; i++) begin
            longint a = model.last_tri.alpha[i];
            longint b = model.last_tri.beta[i];
            if (a * (a > 0 ? xr : xl) + b * (b > 0 ? yb : yt) + model.last_tri.gamma[i] < 0) expect_listed = 1'b0;
          end
          for (longint sy = yt; sy <= yb; sy += 512) begin
            for (longint sx = xl; sx <= xr; sx += 512) begin
              bit all = 1'b1;
              for (int i = 0; i < 3; i++) if (model.last_tri.edge_value(i, sx, sy) < 0) all = 1'b0;
              if (all) holds_point = 1'b1;
            end
          end
          self_check(listed.exists(by * cfg.nx() + bx) == expect_listed,
                $sformatf("random triangle %0d bin (%0d,%0d): listed %b, edge maxima say %b", k, bx, by,
                          listed.exists(by * cfg.nx() + bx), expect_listed));
          if (holds_point) self_check(listed.exists(by * cfg.nx() + bx), $sformatf("random triangle %0d bin (%0d,%0d) holds a point", k, bx, by));
        end
      end
    end
    self_check(kept > 100, $sformatf("random triangles kept: %0d", kept));
    self_check(cfg.consistent(), "random triangle grid consistent");
  endtask

  // CULLING AND REJECTION
  task automatic test_cull();
    car_bin_cfg       cfg = grid_cfg();
    car_bin_ref_model model;
    cfg.x0 = 64;
    cfg.y0 = 64;
    model  = new_model(cfg);

    // Left of the grid
    small_tri(model, 10.0, 70.0);
    self_check(model.last_tri.fate == CarBinCulledGrid, "left of the grid culled");

    // Pixel box reaches the grid corner, the triangle does not: kept with no listed bin
    tri3(model, vtx(0.0, 0.0), vtx(70.0, 0.0), vtx(0.0, 70.0));
    self_check(model.last_tri.fate == CarBinKept, "corner triangle kept");
    check_int(model.last_tri.box_bins(), 1, "corner triangle bin box");
    check_int(model.last_tri.listed.size(), 0, "corner triangle listed");

    // Clockwise is front-facing with front_ccw 0; cull 1 culls it, cull 2 keeps it
    model.push_beat(token(50, 1), 2'b01, 1'b1);
    small_tri(model, 70.0, 70.0);
    self_check(model.last_tri.fate == CarBinCulledFacing, "front culled");
    model.push_beat(token(60, 2), 2'b01, 1'b0);
    small_tri(model, 70.0, 70.0);
    self_check(model.last_tri.fate == CarBinKept, "front kept under back culling");
    check_int(model.last_tri.prim_id, 60, "primitive ID after a token");
    model.push_beat(token(70, 2, 1), 2'b01, 1'b0);
    small_tri(model, 70.0, 70.0);
    self_check(model.last_tri.fate == CarBinCulledFacing, "back culled with front_ccw");

    // Zero area, guard band and an invalid w
    model.push_beat(token(80), 2'b01, 1'b0);
    tri3(model, vtx(70.0, 70.0), vtx(80.0, 80.0), vtx(90.0, 90.0));
    self_check(model.last_tri.fate == CarBinCulledArea, "collinear culled");
    tri3(model, vtx(70.0, 70.0), vtx(32768.0, 70.0), vtx(70.0, 90.0));
    self_check(model.last_tri.fate == CarBinRejectedGuard, "x = 32768 outside the band");
    tri3(model, vtx(70.0, 70.0), vtx(80.0, 70.0), {vtx(70.0, 90.0)} & ~(256'hffff_ffff << 96));
    self_check(model.last_tri.fate == CarBinRejectedInvalid, "w of zero");
    check_int(model.cnt_culled, 4, "CNT_CULLED");
    check_int(model.cnt_rejected, 2, "CNT_REJECTED");
    self_check(model.err == 7'b000_0110, $sformatf("ERR %b", model.err));
    check_int(model.prim_counter, 83, "primitive counter");
  endtask

  // PASSES, TOKENS AND OVERFLOW
  task automatic test_passes();
    car_bin_ref_model model = new_model(grid_cfg(3, 3, 32));
    car_bin_pass      pass;
    logic [255:0]     t1 = token(100);
    logic [255:0]     t2 = token(200);
    logic [255:0]     t4 = token(400);
    logic [63:0]      expected[$];

    model.push_beat(t1, 2'b01, 1'b0);
    small_tri(model, 1.0, 1.0);
    small_tri(model, 2.0, 2.0);
    model.push_beat(t2, 2'b01, 1'b0);
    small_tri(model, 1.0, 1.0);
    check_int(model.ended.size(), 0, "no pass ended before the fourth record");
    small_tri(model, 3.0, 3.0);   // record capacity 3: overflow
    model.push_beat(token(300), 2'b01, 1'b0);
    model.push_beat(t4, 2'b01, 1'b0);
    model.push_beat(token(500), 2'b01, 1'b0);   // token capacity 3: overflow
    frame_end(model);

    check_int(model.ended.size(), 3, "passes");
    check_int(model.cnt_passes, 3, "CNT_PASSES");
    check_int(model.cnt_overflow, 2, "CNT_OVERFLOW");
    check_int(model.cnt_frames, 1, "CNT_FRAMES");
    check_int(model.cnt_tokens, 5, "CNT_TOKENS");
    check_int(model.frame, 1, "frame number after the frame end");

    pass = model.ended[0];
    t1[7] = 1'b0;
    t2[7] = 1'b0;
    t4[7] = 1'b0;
    self_check(pass.bank == 0 && pass.number == 0 && pass.first && !pass.last && pass.overflow, "pass 0 flags");
    check_int(pass.records, 3, "pass 0 records");
    self_check(pass.tokens.size() == 3 && pass.tokens[0] == '0 && pass.tokens[1] == t1 && pass.tokens[2] == t2,
          "pass 0 tokens: reset token, then the two tokens with bit 7 cleared");
    self_check(pass.lists.size() == 1 && pass.lists.exists(0), "pass 0 lists only bin 0");
    expected = {};
    expected.push_back(state_entry(1));
    expected.push_back(tri_entry(0, 100));
    expected.push_back(tri_entry(1, 101));
    expected.push_back(state_entry(2));
    expected.push_back(tri_entry(2, 200));
    self_check(same_entries(pass.lists[0].entries, expected), "pass 0 entries of bin 0");
    check_int(pass.bytes(), 96 * 3 + 32 * 3 + 8 * 6, "pass 0 bytes");

    pass = model.ended[1];
    self_check(pass.bank == 1 && pass.number == 1 && !pass.first && !pass.last && pass.overflow, "pass 1 flags");
    check_int(pass.records, 1, "pass 1 records");
    self_check(pass.tokens.size() == 3 && pass.tokens[0] == t2, "pass 1 token 0 is the token current at the overflow");
    expected = {};
    expected.push_back(state_entry(0));
    expected.push_back(tri_entry(0, 201));
    self_check(same_entries(pass.lists[0].entries, expected), "pass 1 entries");

    pass = model.ended[2];
    self_check(pass.bank == 0 && pass.number == 2 && !pass.first && pass.last && !pass.overflow, "pass 2 flags");
    self_check(pass.tokens.size() == 2 && pass.tokens[0] == t4, "pass 2 opened by a token holds the previous one");
    check_int(pass.records, 0, "pass 2 records");
    check_int(model.cnt_entries, 6 + 3, "CNT_ENTRIES");
    check_int(model.cnt_listed, 4, "CNT_LISTED");
  endtask

  // One list over two chunks, then the pool overflow with 16-bin triangles
  task automatic test_pool();
    car_bin_ref_model model = new_model(grid_cfg(100, 4, 32));
    car_bin_pass      pass;
    for (int k = 0; k < 64; k++) small_tri(model, 1.0, 1.0);
    frame_end(model);
    pass = model.ended[0];
    check_int(pass.lists[0].entries.size(), 65, "entries of a 64-triangle bin");
    check_int(pass.chunks, 1, "continuation chunks");
    check_int(pass.entries_written(), 67, "entries with the link and the end");

    // Each triangle lists all 16 bins: the 64th no longer fits C + 16 <= 16
    model = new_model(grid_cfg(100, 4, 32));
    for (int k = 0; k < 70; k++) tri3(model, vtx(-10.0, -10.0), vtx(200.0, -10.0), vtx(-10.0, 200.0));
    frame_end(model);
    check_int(model.ended.size(), 2, "pool overflow passes");
    pass = model.ended[0];
    check_int(pass.records, 63, "records before the pool overflow");
    check_int(pass.chunks, 16, "continuation chunks at the overflow");
    check_int(pass.bytes(), 96 * 63 + 32 + 8 * 16 * 66, "bytes of the full pass");
    check_int(model.ended[1].records, 7, "records after the pool overflow");
    check_int(model.cnt_chunks, 16, "CNT_CHUNKS");
  endtask

  // PRIMITIVE IDS AND FRAME ENDS
  task automatic test_damaged();
    car_bin_ref_model model = new_model(grid_cfg());
    model.push_beat(vtx(1.0, 1.0), 2'b00, 1'b0);
    model.push_beat(vtx(9.0, 1.0), 2'b00, 1'b0);
    model.push_beat(vtx(1.0, 9.0), 2'b00, 1'b0);
    tri3(model, vtx(1.0, 1.0), vtx(9.0, 1.0), vtx(1.0, 9.0));
    small_tri(model, 1.0, 1.0);
    check_int(model.last_tri.prim_id, 2, "six-beat damaged packet consumes two IDs");
    check_int(model.cnt_malformed, 1, "one damaged packet");

    // Frame end inside a packet: two damaged packets around it, the second in the next frame
    model.push_beat(vtx(1.0, 1.0), 2'b00, 1'b0);
    model.push_beat(vtx(9.0, 1.0), 2'b00, 1'b0);
    model.push_beat('1, 2'b11, 1'b1);
    model.push_beat(vtx(1.0, 9.0), 2'b00, 1'b1);
    small_tri(model, 1.0, 1.0);
    check_int(model.cnt_malformed, 3, "frame end splits a packet");
    check_int(model.last_tri.prim_id, 5, "IDs after the split packet");
    check_int(model.cnt_frames, 1, "frame-end beat with tuser[0] set is a frame end");
    check_int(model.cnt_tokens, 0, "and not a token");
    self_check(model.open != null && model.open.frame == 1 && model.open.number == 0, "next frame's first pass");
    self_check(model.err[0], "malformed flag");
  endtask

  // REPLAY
  // Bin 0: state 1, triangles 5 and 6, then 9 after two culled IDs
  function automatic car_bin_ref_model replay_case();
    car_bin_ref_model model = new_model(grid_cfg());
    model.push_beat(token(5), 2'b01, 1'b0);
    small_tri(model, 1.0, 1.0);
    small_tri(model, 2.0, 1.0);
    tri3(model, vtx(1.0, 1.0), vtx(2.0, 2.0), vtx(3.0, 3.0));
    small_tri(model, 300.0, 1.0);
    small_tri(model, 3.0, 1.0);
    frame_end(model);
    return model;
  endfunction

  task automatic test_replay();
    car_bin_ref_model model = replay_case();
    car_bin_pass      pass = model.ended[0];
    car_bin_mem_store store = image(pass);
    car_bin_beat_t    beats[$];
    string            errors[$];
    int               rx0, ry0, rx1, ry1;
    logic [255:0]     stored;

    self_check(pass.lists[0].entries.size() == 4, "replay case entries");
    check_image_clean(pass, store, "replay case");
    model.replay_pass(pass, store, beats);
    self_check(shape(beats) == {"BT5VVVVVVT9VVV", {15{"B"}}, "E"}, {"replay shape ", shape(beats)});
    stored    = token(5);
    stored[7] = 1'b0;
    self_check(beats[1].data == stored, "token sent with its stored payload and bit 7 cleared");
    self_check(beats[2].data == pass.rec_beats[0] && !beats[2].last && beats[4].last, "record beats as received");
    self_check(beats[0].data[10] == 1'b0 && beats[12].data[10] == 1'b1, "empty flag");
    self_check(beats[0].data[8] && beats[0].data[9], "single pass is first and last");
    check_int(beats[12].data[27:16], 1, "bin index of the second bin token");
    self_check(beats[$].data == {136'd0, 8'd0, 16'd0, 80'd0, 16'h0a80}, $sformatf("frame-end token 0x%064h", beats[$].data));
    check_int(model.cnt_rd_err + model.cnt_list_err, 0, "no replay errors");

    // Rectangle of cut bins
    pass.cfg = grid_cfg();
    pass.cfg.x0 = 10;
    pass.cfg.y0 = 20;
    pass.cfg.w  = 40;
    pass.cfg.h  = 20;
    check_int(pass.cfg.bin_count(), 6, "3 by 2 bins");
    pass.cfg.rect(2, rx0, ry0, rx1, ry1);
    self_check(rx0 == 42 && ry0 == 20 && rx1 == 50 && ry1 == 36, $sformatf("bin 2 rectangle %0d %0d %0d %0d", rx0, ry0, rx1, ry1));
    pass.cfg.rect(5, rx0, ry0, rx1, ry1);
    self_check(rx0 == 42 && ry0 == 36 && rx1 == 50 && ry1 == 40, $sformatf("bin 5 rectangle %0d %0d %0d %0d", rx0, ry0, rx1, ry1));
  endtask

  // One corruption or fault on the replay case: expected shape of bin 0 and the error counts
  task automatic replay_fault(string name, int slot, logic [63:0] entry, longint fault_addr, string expected,
                              int rd_err, int list_err);
    car_bin_ref_model model = replay_case();
    car_bin_pass      pass = model.ended[0];
    car_bin_mem_store store = image(pass);
    car_bin_beat_t    beats[$];
    string            errors[$];
    void'(pass.check_image(store, errors));
    if (slot >= 0) store.write_entry(pass.entry_addr(0, slot), entry);
    if (fault_addr >= 0) store.add_fault(fault_addr, fault_addr + (name == "two faulted record beats" ? 64 : 32), 1'b0, 2'b10);
    model.replay_pass(pass, store, beats);
    self_check(shape(beats) == {expected, {15{"B"}}, "E"}, {name, ": shape ", shape(beats)});
    check_int(model.cnt_rd_err, rd_err, {name, ": read errors"});
    check_int(model.cnt_list_err, list_err, {name, ": list errors"});
    self_check(model.err[4] == (rd_err != 0) && model.err[5] == (list_err != 0), {name, ": flags"});
  endtask

  task automatic test_replay_faults();
    car_bin_ref_model model = replay_case();
    car_bin_pass      pass = model.ended[0];
    replay_fault("unknown kind", 2, 64'hf000_0000_0000_0000, -1, "BT5VVV", 0, 1);
    replay_fault("record index R", 3, tri_entry(3, 9), -1, "BT5VVVVVV", 0, 1);
    replay_fault("token index T", 0, state_entry(2), -1, "B", 0, 1);
    replay_fault("end replaced", 4, state_entry(0), -1, "BT5VVVVVVT9VVV", 0, 1);
    replay_fault("early end", 2, CarBinEndEntry, -1, "BT5VVV", 0, 0);
    replay_fault("link in slot 2", 2, {4'd3, 40'd0, 20'd16}, -1, "BT5VVV", 0, 1);
    replay_fault("state again", 2, state_entry(0), -1, "BT5VVVT9VVV", 0, 0);
    replay_fault("record 0 fault", -1, '0, pass.rec_addr(0) + 32, "BT6VVVT9VVV", 1, 0);
    replay_fault("record 1 fault", -1, '0, pass.rec_addr(1) + 64, "BT5VVVT9VVV", 1, 0);
    replay_fault("chunk beat fault", -1, '0, pass.entry_addr(0, 0), "B", 1, 0);
    replay_fault("second chunk beat fault", -1, '0, pass.entry_addr(0, 4), "BT5VVVVVVT9VVV", 1, 0);
    replay_fault("token fault", -1, '0, pass.tok_addr(1), "B", 1, 0);
    replay_fault("fault after an early end", 2, CarBinEndEntry, pass.entry_addr(0, 4), "BT5VVV", 0, 0);
    replay_fault("fault after a list error", 1, 64'h0, pass.entry_addr(0, 4), "B", 0, 1);
    replay_fault("two faulted record beats", -1, '0, pass.rec_addr(1), "BT5VVVT9VVV", 1, 0);
  endtask

  // Links of a two-chunk list: chunk 0 holds 63 entries and the link to chunk 16
  task automatic link_fault(string name, int target, int expected_tris, int list_err);
    car_bin_ref_model model = new_model(grid_cfg(100, 4, 32));
    car_bin_pass      pass;
    car_bin_mem_store store;
    car_bin_beat_t    beats[$];
    string            errors[$];
    int               vertex_beats = 0;
    for (int k = 0; k < 64; k++) small_tri(model, 1.0, 1.0);
    frame_end(model);
    pass  = model.ended[0];
    store = image(pass);
    check_int(pass.check_image(store, errors), 0, {name, ": image"});
    self_check(same(pass.lists[0].chain, {0, 16}) && pass.lists[0].fill == 3, {name, ": chain"});
    if (target >= 0) store.write_entry(pass.entry_addr(0, 63), {4'd3, 40'd0, 20'(target)});
    model.replay_pass(pass, store, beats);
    foreach (beats[i]) if (!beats[i].token) vertex_beats++;
    check_int(vertex_beats, 3 * expected_tris, {name, ": vertex beats"});
    check_int(model.cnt_list_err, list_err, {name, ": list errors"});
  endtask

  // Bit 7 of a token read back is cleared, and a bin starts with an all-zero current token
  task automatic test_replay_tokens();
    car_bin_ref_model model = replay_case();
    car_bin_pass      pass = model.ended[0];
    car_bin_mem_store store = image(pass);
    car_bin_beat_t    beats[$];
    string            errors[$];
    logic [255:0]     expected;
    void'(pass.check_image(store, errors));
    store.write_byte(pass.tok_addr(1), store.read_byte(pass.tok_addr(1)) | 8'h80);
    model.replay_pass(pass, store, beats);
    expected      = token(5);
    expected[7]   = 1'b0;
    self_check(beats[1].data == expected, "token with bit 7 set in memory sent with bit 7 clear");

    model = replay_case();
    pass  = model.ended[0];
    store = image(pass);
    beats.delete();
    void'(pass.check_image(store, errors));
    store.write_entry(pass.entry_addr(0, 0), tri_entry(0, 5));
    model.replay_pass(pass, store, beats);
    self_check(shape(beats) == {"BT5VVVT5VVVVVVT9VVV", {15{"B"}}, "E"}, {"triangle before any state: ", shape(beats)});
    self_check(beats[1].data == {192'd0, 32'd5, 32'd0}, "the zero token with the triangle's ID");
  endtask

  task automatic test_links();
    link_fault("intact", -1, 64, 0);
    link_fault("link below N", 15, 62, 1);
    link_fault("link to C_top", 17, 62, 1);
    link_fault("link to its own chunk", 0, 62, 1);
  endtask

  // Corrupt images found by the image check
  task automatic test_image_check();
    car_bin_ref_model model = replay_case();
    car_bin_pass      pass = model.ended[0];
    car_bin_mem_store store = image(pass);
    string            errors[$];
    store.write_byte(pass.entry_addr(0, 1) + 2, 8'h55);
    self_check(pass.check_image(store, errors) == 1, "changed entry byte found");
    store = image(pass);
    errors.delete();
    car_bin_pass::pass_byte(store, store.passes[0], pass.entry_addr(5, 0), 8'h00);
    self_check(pass.check_image(store, errors) == 1, "stray byte found");
    store = image(pass);
    errors.delete();
    store.passes[0].mask[pass.rec_addr(1) >>> 5][3] = 1'b0;
    self_check(pass.check_image(store, errors) == 1, "unwritten record byte found");
  endtask

  // Frame with no triangle: one pass of token 0, all bins empty
  task automatic test_empty_frame();
    car_bin_ref_model model = new_model(grid_cfg());
    car_bin_mem_store store;
    car_bin_beat_t    beats[$];
    frame_end(model);
    frame_end(model);
    check_int(model.ended.size(), 2, "two empty frames");
    check_int(model.ended[1].bank, 1, "second empty frame in bank B");
    check_int(model.ended[0].bytes(), 32, "token 0 only");
    store = image(model.ended[1]);
    model.replay_pass(model.ended[1], store, beats);
    self_check(shape(beats) == {{16{"B"}}, "E"}, {"empty frame shape ", shape(beats)});
    check_int(beats[0].data[111:96], 1, "frame number 1");
    self_check(beats[3].data[8] && beats[3].data[9] && beats[3].data[10], "first, last and empty");
  endtask

  initial begin
    test_consistency();
    test_listed();
    test_listed_random();
    test_cull();
    test_passes();
    test_pool();
    test_damaged();
    test_replay();
    test_replay_faults();
    test_replay_tokens();
    test_links();
    test_image_check();
    test_empty_frame();
    self_finish();
  end

endmodule
