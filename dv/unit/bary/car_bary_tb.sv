// Unit testbench for car_bary against a double-precision model.
module car_bary_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Slots      = CarSlotsDefault;
  localparam int unsigned Latency    = 30;
  localparam int unsigned Triangles  = 3000;
  localparam real         BaryBound  = 2.0 ** -18;
  localparam real         DepthBound = 2.0 ** -18;

  typedef logic signed [95:0] big_t;

  logic                    clk;
  logic                    rst_n;
  logic                    issue_valid;
  car_quad_t               issue;
  logic                    slot_we;
  car_slot_t               slot_idx;
  car_bary_slot_t          slot;
  logic [CarAxisDataW-1:0] tok_head;
  logic                    tok_empty;
  logic                    tok_pop;
  logic                    qq_we;
  car_qq_entry_t           qq_wdata;
  logic                    bary_valid;
  car_bary_out_t           bary;
  logic                    busy;

  car_bary #(
    .Slots(Slots)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .issue_valid_i(issue_valid),
    .issue_i      (issue),
    .slot_we_i    (slot_we),
    .slot_idx_i   (slot_idx),
    .slot_i       (slot),
    .tok_head_i   (tok_head),
    .tok_empty_i  (tok_empty),
    .tok_pop_o    (tok_pop),
    .qq_we_o      (qq_we),
    .qq_wdata_o   (qq_wdata),
    .bary_valid_o (bary_valid),
    .bary_o       (bary),
    .busy_o       (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic bit finite(car_fp_t f);
    return f[30:23] != 8'hff;
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // TRIANGLE MODEL
  typedef struct {
    big_t   alpha[3];
    big_t   beta[3];
    big_t   gamma[3];
    big_t   weight[3];    // truncated 40-bit products, as setup forms them
    real    weight_true[3];
    real    z[3];
    real    area2;
    car_fp_t inv_area2;
  } triangle_t;

  typedef struct {
    car_item_e       kind;
    car_slot_t       slot;
    logic            last;
    logic [1:0]      nuv;
    car_quad_coord_t quad_x;
    car_quad_coord_t quad_y;
    logic [15:0]     coverage;
    car_prim_id_t    prim_id;
    logic            front;
    logic [CarAxisDataW-1:0] payload;
    big_t            edge_at[CarPixels][3];
    triangle_t       triangle;
    longint unsigned issued;
  } expect_t;

  expect_t                 expected[$];
  logic [CarAxisDataW-1:0] token_fifo[$];
  longint unsigned         cycle;
  int unsigned             errors;
  int unsigned             quads_checked;
  int unsigned             pixels_checked;
  int unsigned             fallback_pixels;
  int unsigned             wide_z_pixels;    // covered, with z_1 - z_0 or z_2 - z_0 beyond FP32
  int unsigned             tokens_checked;
  int unsigned             ends_checked;
  real                     worst_bary;
  real                     worst_depth;

  function automatic real random_unit();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic car_fp_t random_w();
    car_fp_t w;
    w = $urandom;
    w[31] = 1'b0;
    w[30:23] = 8'd127 + 8'($urandom % 16);
    return w;
  endfunction

  function automatic triangle_t make_triangle();
    triangle_t t;
    big_t      vx[3], vy[3];
    big_t      center_x, center_y;
    int        size_bits;
    real       w[3];
    real       largest;
    int        shift;
    car_fp_t   zf;
    bit        top_z;
    // Vertices spread around a point of the quad, so that most quads are partly covered
    size_bits = 8 + ($urandom % 16);
    center_x = big_t'($urandom % 512);
    center_y = big_t'($urandom % 512);
    do begin
      real angle, radius;
      angle = 6.283185307179586 * random_unit();
      for (int i = 0; i < 3; i++) begin
        angle  = angle + 2.0943951023931953 * (0.6 + 0.8 * random_unit());
        radius = (2.0 ** size_bits) * (0.25 + 0.75 * random_unit());
        vx[i]  = center_x + big_t'(longint'(radius * $cos(angle)));
        vy[i]  = center_y + big_t'(longint'(radius * $sin(angle)));
      end
      t.area2 = real'((vx[1] - vx[0]) * (vy[2] - vy[0]) - (vx[2] - vx[0]) * (vy[1] - vy[0]));
    end while (t.area2 == 0.0);
    for (int i = 0; i < 3; i++) begin
      int j, k;
      j = (i + 1) % 3;
      k = (i + 2) % 3;
      t.alpha[i] = vy[j] - vy[k];
      t.beta[i]  = vx[k] - vx[j];
      t.gamma[i] = vx[j] * vy[k] - vx[k] * vy[j];
      if (t.area2 < 0.0) begin
        t.alpha[i] = -t.alpha[i];
        t.beta[i]  = -t.beta[i];
        t.gamma[i] = -t.gamma[i];
      end
    end
    if (t.area2 < 0.0) t.area2 = -t.area2;
    t.inv_area2 = fp_round(1.0 / t.area2);
    for (int i = 0; i < 3; i++) w[i] = fp_value(random_w());
    largest = 0.0;
    for (int i = 0; i < 3; i++) begin
      t.weight_true[i] = w[(i+1)%3] * w[(i+2)%3];
      if (t.weight_true[i] > largest) largest = t.weight_true[i];
    end
    shift = 0;
    while (largest * (2.0 ** shift) >= 2.0 ** 40) shift--;
    while (largest * (2.0 ** shift) < 2.0 ** 39) shift++;
    for (int i = 0; i < 3; i++) begin
      t.weight[i] = big_t'(longint'($floor(t.weight_true[i] * (2.0 ** shift))));
    end
    // One triangle in four takes z near the top of the FP32 range, where z_i - z_0 can overflow
    top_z = ($urandom % 4) == 0;
    for (int i = 0; i < 3; i++) begin
      zf = $urandom;
      zf[30:23] = top_z ? 8'd248 + 8'($urandom % 7) : 8'd100 + 8'($urandom % 40);
      t.z[i] = fp_value(zf);
    end
    return t;
  endfunction

  function automatic car_bary_slot_t make_slot(triangle_t t, car_prim_id_t id, logic front);
    car_bary_slot_t s;
    for (int i = 0; i < 3; i++) begin
      s.walpha[i] = car_wab_t'(t.weight[i] * t.alpha[i]);
      s.wbeta[i]  = car_wab_t'(t.weight[i] * t.beta[i]);
      s.alpha[i]  = car_ab_t'(t.alpha[i]);
      s.beta[i]   = car_ab_t'(t.beta[i]);
    end
    s.inv_area2 = t.inv_area2;
    for (int i = 0; i < 3; i++) s.z[i] = fp_round(t.z[i]);
    s.prim_id   = id;
    s.front     = front;
    return s;
  endfunction

  function automatic expect_t empty_expect();
    expect_t e;
    e.kind     = CarItemEnd;
    e.slot     = '0;
    e.last     = 1'b0;
    e.nuv      = '0;
    e.quad_x   = '0;
    e.quad_y   = '0;
    e.coverage = '0;
    e.prim_id  = '0;
    e.front    = 1'b0;
    e.payload  = '0;
    e.issued   = 0;
    return e;
  endfunction

  // CHECKS
  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("bary mismatch at cycle %0d: %s", cycle, what);
  endtask

  task automatic check_prim(expect_t e);
    car_quad_user_t user;
    car_quad_data_t data;
    user = car_quad_user_t'(qq_wdata.user);
    data = car_quad_data_t'(qq_wdata.data);
    if (!qq_we) fail("no queue write for a quad");
    if (tok_pop) fail("token pop on a quad");
    if ((user.kind != CarBeatQuad) || (user.quad_x != e.quad_x) || (user.quad_y != e.quad_y)
        || (user.coverage != e.coverage) || (user.prim_id != e.prim_id)
        || (user.front != e.front) || (user.prim_last != e.last) || (qq_wdata.nuv != e.nuv)) begin
      fail("quad user fields");
    end
    for (int p = 0; p < CarPixels; p++) begin
      real ev[3], s_true, s_int, ref_b[3], got_b[3], z_ref, z_max, err;
      bit  covered;
      big_t s_exact;
      covered = 1'b1;
      s_true  = 0.0;
      s_exact = 0;
      for (int i = 0; i < 3; i++) begin
        ev[i]   = real'(e.edge_at[p][i]);
        covered = covered && (e.edge_at[p][i] >= 0);
        s_true  = s_true + e.triangle.weight_true[i] * ev[i];
        s_exact = s_exact + e.triangle.weight[i] * e.edge_at[p][i];
      end
      for (int i = 0; i < 3; i++) got_b[i] = fp_value(bary.b[p][i]);
      if ((data[p].b1 != bary.b[p][1]) || (data[p].b2 != bary.b[p][2])) fail("quad data differs from lod item");
      for (int i = 0; i < 3; i++) begin
        if (!finite(bary.b[p][i])) fail("non-finite barycentric");
      end
      if (!finite(bary.inv_s[p]) || !finite(user.depth[p])) fail("non-finite 1/S or depth");
      if (s_exact <= 0) begin
        // Screen-space fallback
        fallback_pixels++;
        if (bary.inv_s[p] != CarFpZero) fail("1/S not zero at a fallback pixel");
        for (int i = 0; i < 3; i++) begin
          ref_b[i] = ev[i] / e.triangle.area2;
          if (abs_real(got_b[i] - ref_b[i]) > 2.0 ** -20 * (1.0 + abs_real(ref_b[i]))) begin
            fail($sformatf("fallback b%0d got %g want %g", i, got_b[i], ref_b[i]));
          end
        end
      end else begin
        s_int = real'(s_exact);
        err = abs_real(fp_value(bary.inv_s[p]) * s_int - 1.0);
        if (err > 2.0 ** -21) fail($sformatf("1/S relative error %g", err));
      end
      if (!covered) continue;
      pixels_checked++;
      for (int i = 0; i < 3; i++) ref_b[i] = e.triangle.weight_true[i] * ev[i] / s_true;
      for (int i = 0; i < 3; i++) begin
        err = abs_real(got_b[i] - ref_b[i]);
        if (err > worst_bary) worst_bary = err;
        if (err > BaryBound) fail($sformatf("b%0d got %.10f want %.10f", i, got_b[i], ref_b[i]));
      end
      err = abs_real((1.0 - got_b[1] - got_b[2]) - ref_b[0]);
      if (err > worst_bary) worst_bary = err;
      if (err > BaryBound) fail($sformatf("implied b0 error %g", err));
      z_ref = e.triangle.z[0] + ev[1] / e.triangle.area2 * (e.triangle.z[1] - e.triangle.z[0])
            + ev[2] / e.triangle.area2 * (e.triangle.z[2] - e.triangle.z[0]);
      z_max = 0.0;
      for (int i = 0; i < 3; i++) if (abs_real(e.triangle.z[i]) > z_max) z_max = abs_real(e.triangle.z[i]);
      if ((abs_real(e.triangle.z[1] - e.triangle.z[0]) >= 2.0 ** 128)
          || (abs_real(e.triangle.z[2] - e.triangle.z[0]) >= 2.0 ** 128)) begin
        wide_z_pixels++;
      end
      err = abs_real(fp_value(user.depth[p]) - z_ref) / z_max;
      if (err > worst_depth) worst_depth = err;
      if (err > DepthBound) fail($sformatf("depth relative error %g", err));
    end
    quads_checked++;
  endtask

  always @(negedge clk) begin
    expect_t e;
    if (rst_n && bary_valid) begin
      if (expected.size() == 0) begin
        fail("output with nothing outstanding");
      end else begin
        e = expected.pop_front();
        if (cycle - e.issued != Latency) fail($sformatf("latency %0d", cycle - e.issued));
        if ((bary.kind != e.kind) || (bary.slot != e.slot) || (bary.last != e.last)
            || (bary.nuv != e.nuv)) begin
          fail("lod item fields");
        end
        unique case (e.kind)
          CarItemPrim: check_prim(e);
          CarItemToken: begin
            car_quad_user_t user;
            user = car_quad_user_t'(qq_wdata.user);
            if (!qq_we || !tok_pop) fail("token not written or not popped");
            if (qq_wdata.data != e.payload) fail("token payload");
            if ((user.kind != CarBeatToken) || ((qq_wdata.user >> 2) != '0) || (qq_wdata.nuv != 0)) begin
              fail("token user fields");
            end
            if ((bary.b != '0) || (bary.inv_s != '0)) fail("token numeric fields not zero");
            tokens_checked++;
          end
          default: begin
            if (qq_we || tok_pop) fail("queue write for an end item");
            if ((bary.b != '0) || (bary.inv_s != '0)) fail("end numeric fields not zero");
            ends_checked++;
          end
        endcase
      end
    end else if (rst_n && (qq_we || tok_pop)) begin
      fail("queue write without a valid item");
    end
  end

  // Token FIFO with first-word fall-through
  always @* begin
    tok_empty = (token_fifo.size() == 0);
    tok_head  = tok_empty ? '0 : token_fifo[0];
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n && tok_pop && !tok_empty) void'(token_fifo.pop_front());
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > 40 * Triangles + 10000) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // STIMULUS
  task automatic idle();
    @(negedge clk);
    issue_valid <= 1'b0;
    slot_we     <= 1'b0;
  endtask

  task automatic issue_item(expect_t e, car_quad_t q);
    @(negedge clk);
    slot_we     <= 1'b0;
    issue_valid <= 1'b1;
    issue       <= q;
    e.issued = cycle;
    expected.push_back(e);
  endtask

  task automatic send_token();
    expect_t   e;
    car_quad_t q;
    logic [CarAxisDataW-1:0] payload;
    for (int i = 0; i < CarAxisDataW / 32; i++) payload[32*i+:32] = $urandom;
    token_fifo.push_back(payload);
    q         = '0;
    q.kind    = CarItemToken;
    q.slot    = car_slot_t'($urandom);
    e         = empty_expect();
    e.kind    = CarItemToken;
    e.slot    = q.slot;
    e.payload = payload;
    issue_item(e, q);
  endtask

  task automatic send_end(car_slot_t s);
    expect_t   e;
    car_quad_t q;
    q      = '0;
    q.kind = CarItemEnd;
    q.slot = s;
    q.last = 1'b1;
    e      = empty_expect();
    e.kind = CarItemEnd;
    e.slot = s;
    e.last = 1'b1;
    issue_item(e, q);
  endtask

  initial begin
    int unsigned seed;
    int unsigned triangle_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("triangles=%d", triangle_count)) triangle_count = Triangles;
    void'($urandom(seed));
    rst_n       = 1'b0;
    issue_valid = 1'b0;
    issue       = '0;
    slot_we     = 1'b0;
    slot_idx    = '0;
    slot        = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < triangle_count; n++) begin
      triangle_t      t;
      car_bary_slot_t s;
      car_slot_t      index;
      int unsigned    quads;
      t     = make_triangle();
      index = car_slot_t'(n % Slots);
      s     = make_slot(t, $urandom, $urandom % 2);
      @(negedge clk);
      issue_valid <= 1'b0;
      slot_we     <= 1'b1;
      slot_idx    <= index;
      slot        <= s;
      if ($urandom % 8 == 0) send_token();
      if ($urandom % 16 == 0) begin
        send_end(index);
        continue;
      end
      quads = 1 + $urandom % 4;
      for (int unsigned k = 0; k < quads; k++) begin
        expect_t   e;
        car_quad_t q;
        big_t      qx, qy;
        qx = big_t'($urandom % 3) - 1;
        qy = big_t'($urandom % 3) - 1;
        q          = '0;
        q.kind     = CarItemPrim;
        q.slot     = index;
        q.last     = (k == quads - 1);
        q.nuv      = 2'($urandom % 3);
        q.quad_x   = car_quad_coord_t'($urandom);
        q.quad_y   = car_quad_coord_t'($urandom);
        e          = empty_expect();
        e.kind     = CarItemPrim;
        e.slot     = index;
        e.last     = q.last;
        e.nuv      = q.nuv;
        e.quad_x   = q.quad_x;
        e.quad_y   = q.quad_y;
        e.prim_id  = s.prim_id;
        e.front    = s.front;
        e.triangle = t;
        for (int i = 0; i < 3; i++) begin
          big_t edge_origin;
          edge_origin = t.alpha[i] * qx * 512 + t.beta[i] * qy * 512 + t.gamma[i];
          q.e[i]    = car_edge_t'(edge_origin);
          q.ahat[i] = car_ahat_t'(t.weight[i] * edge_origin);
        end
        for (int p = 0; p < CarPixels; p++) begin
          car_offset_t position;
          bit          covered;
          position = ($urandom % 2) ? CarPixelCenter : CarPatternDefault[$urandom % CarSamples];
          q.eval[p] = position;
          covered = 1'b1;
          for (int i = 0; i < 3; i++) begin
            e.edge_at[p][i] = big_t'(q.e[i]) + t.alpha[i] * big_t'(256 * (p % 2) + position.x)
                            + t.beta[i] * big_t'(256 * (p / 2) + position.y);
            covered = covered && (e.edge_at[p][i] >= 0);
          end
          q.coverage[4*p] = covered;
        end
        e.coverage = q.coverage;
        issue_item(e, q);
        if ($urandom % 4 == 0) idle();
      end
    end
    idle();
    repeat (Latency + 4) idle();

    $display("bary: %0d quads, %0d covered pixels, %0d fallback pixels, %0d tokens, %0d ends",
             quads_checked, pixels_checked, fallback_pixels, tokens_checked, ends_checked);
    $display("bary: %0d covered pixels with a depth difference beyond FP32", wide_z_pixels);
    $display("bary: worst barycentric error %g, worst depth error %g of max |z|, %0d errors",
             worst_bary, worst_depth, errors);
    if (expected.size() != 0) fail("items still outstanding");
    if (busy) fail("busy after the drain");
    if ((errors != 0) || (pixels_checked == 0) || (fallback_pixels == 0) || (tokens_checked == 0)
        || (ends_checked == 0) || (wide_z_pixels == 0)) begin
      $fatal(1, "bary: FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
