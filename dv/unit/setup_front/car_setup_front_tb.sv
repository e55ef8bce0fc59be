module car_setup_front_tb;
  import car_pkg::*;
  import car_setup_front_model::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Slots = CarSlotsDefault;
  localparam int unsigned Watchdog = 400000;

  // MODES OF THE SINK SIDE
  typedef enum int {
    SinkOpen,    // always ready, slots freed at once, FIFO never full
    SinkRandom,  // random ready, full and frees
    SinkSlow,    // long stalls and rare frees, so the slot ring fills
    SinkStall    // never ready, so the pipeline backs up to the input
  } sink_e;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 s_valid;
  logic                                 s_ready;
  logic              [CarAxisDataW-1:0] s_data;
  logic              [  CarInUserW-1:0] s_user;
  logic                                 s_last;
  car_state_regs_t                      regs;
  logic                                 edge_valid;
  logic                                 edge_ready;
  car_edge_rec_t                        edge_item;
  logic                                 tok_push;
  logic              [CarAxisDataW-1:0] tok_data;
  logic                                 tok_full;
  logic                                 slot_free;
  car_setup_events_t                    events;
  logic                                 busy;

  car_setup_front #(
      .Slots(Slots)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tuser_i (s_user),
      .s_axis_tlast_i (s_last),
      .regs_i         (regs),
      .edge_valid_o   (edge_valid),
      .edge_ready_i   (edge_ready),
      .edge_o         (edge_item),
      .tok_push_o     (tok_push),
      .tok_data_o     (tok_data),
      .tok_full_i     (tok_full),
      .slot_free_i    (slot_free),
      .events_o       (events),
      .busy_o         (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  front_model  model;
  beat_s       beats            [$];
  sink_e       sink;
  int unsigned errors;
  int unsigned checked_records;
  int unsigned checked_tokens;
  int unsigned outstanding;
  longint      cycle;
  int unsigned ring_full_cycles;
  counts_s     seen;
  longint      accept_cycles    [$];
  bit          in_reset;

  // CHECKING
  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic string rec_text(car_edge_rec_t r);
    return $sformatf(
        {
          "kind %0d slot %0d id %0d front %0d area %0d alpha %0d %0d %0d beta %0d %0d %0d ",
          "gamma %0d %0d %0d e %0d %0d %0d tl %b tiles %0d..%0d x %0d..%0d clip %0d..%0d x ",
          "%0d..%0d sbox %0d %0d %0d %0d draw %h"
        },
        r.kind,
        r.slot,
        r.prim_id,
        r.front,
        r.area2,
        r.alpha[0],
        r.alpha[1],
        r.alpha[2],
        r.beta[0],
        r.beta[1],
        r.beta[2],
        r.gamma[0],
        r.gamma[1],
        r.gamma[2],
        r.e[0],
        r.e[1],
        r.e[2],
        r.top_left,
        r.tiles.x0,
        r.tiles.x1,
        r.tiles.y0,
        r.tiles.y1,
        r.clip.x0,
        r.clip.x1,
        r.clip.y0,
        r.clip.y1,
        r.sbox.x0,
        r.sbox.x1,
        r.sbox.y0,
        r.sbox.y1,
        r.draw
    );
  endfunction

  car_edge_rec_t last_item;
  logic          last_stalled;

  always @(posedge clk) begin
    int unsigned remaining;
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", Watchdog);
    if (!rst_n) begin
      last_stalled = 0;
      outstanding  = 0;
    end else begin
      // Hold rule on the edge record
      if (last_stalled && (!edge_valid || edge_item !== last_item)) begin
        fail("edge record changed while stalled");
      end
      last_stalled = edge_valid && !edge_ready;
      last_item    = edge_item;

      if (s_valid && s_ready) accept_cycles.push_back(cycle);

      remaining = outstanding;
      if (slot_free) remaining--;
      if (edge_valid && edge_ready) begin
        car_edge_rec_t exp_rec;
        if (model.expected.size() == 0) begin
          fail($sformatf("unexpected record: %s", rec_text(edge_item)));
        end else begin
          exp_rec = model.expected.pop_front();
          if (edge_item !== exp_rec) begin
            fail($sformatf(
                 "record %0d mismatch\n  got %s\n  exp %s",
                 checked_records,
                 rec_text(
                     edge_item
                 ),
                 rec_text(
                     exp_rec
                 )
                 ));
          end
          checked_records++;
        end
        if (edge_item.kind == CarItemPrim) remaining++;
      end
      if (remaining > Slots) fail($sformatf("%0d slots in use", remaining));
      if (remaining == Slots) ring_full_cycles++;
      outstanding = remaining;

      if (tok_push) begin
        if (tok_full) fail("token pushed into a full FIFO");
        if (model.payloads.size() == 0) fail("unexpected token push");
        else if (tok_data !== model.payloads.pop_front()) fail("token payload mismatch");
        checked_tokens++;
      end

      seen.tri_in += events.tri_in;
      seen.culled += events.culled;
      seen.rejected += events.rejected;
      seen.malformed += events.malformed;
      seen.err_invalid += events.err_invalid;
      seen.err_guard += events.err_guard;
    end

    // Sink side for the next cycle
    unique case (sink)
      SinkOpen: begin
        edge_ready <= 1'b1;
        tok_full   <= 1'b0;
        slot_free  <= outstanding > 0;
      end
      SinkRandom: begin
        edge_ready <= ($urandom_range(99) < 60);
        tok_full   <= ($urandom_range(99) < 25);
        slot_free  <= (outstanding > 0) && ($urandom_range(99) < 40);
      end
      SinkStall: begin
        edge_ready <= 1'b0;
        tok_full   <= 1'b0;
        slot_free  <= outstanding > 0;
      end
      default: begin
        edge_ready <= ($urandom_range(99) < 15) ? ~edge_ready : edge_ready;
        tok_full   <= ($urandom_range(99) < 10);
        slot_free  <= (outstanding > 0) && ($urandom_range(199) < 1);
      end
    endcase
  end

  // DRIVER
  task automatic drive_all();
    while (beats.size() != 0) begin
      beat_s beat;
      beat = beats.pop_front();
      model.push(beat);
      repeat (beat.gap) begin
        s_valid <= 1'b0;
        @(posedge clk);
      end
      s_valid <= 1'b1;
      s_data  <= beat.data;
      s_user  <= beat.token;
      s_last  <= beat.last;
      do begin
        @(posedge clk);
      end while (!s_ready);
      if (beat.commit) regs <= beat.commit_regs;
    end
    s_valid <= 1'b0;
    s_data  <= 'x;
    s_user  <= 'x;
    s_last  <= 'x;
  endtask

  // Send everything queued, wait for the pipeline to empty and compare the event counts
  task automatic run_phase(string name);
    int unsigned idle;
    drive_all();
    idle = 0;
    while (idle < 40) begin
      @(posedge clk);
      if (busy || model.expected.size() != 0) idle = 0;
      else idle++;
      if (cycle > Watchdog) $fatal(1, "watchdog in %s", name);
    end
    if (model.expected.size() != 0)
      fail($sformatf("%s: %0d records missing", name, model.expected.size()));
    if (model.payloads.size() != 0)
      fail($sformatf("%s: %0d token pushes missing", name, model.payloads.size()));
    if (seen != model.counts) begin
      fail($sformatf(
           "%s: events tri_in %0d/%0d culled %0d/%0d rejected %0d/%0d malformed %0d/%0d invalid %0d/%0d guard %0d/%0d (seen/model)",
           name,
           seen.tri_in,
           model.counts.tri_in,
           seen.culled,
           model.counts.culled,
           seen.rejected,
           model.counts.rejected,
           seen.malformed,
           model.counts.malformed,
           seen.err_invalid,
           model.counts.err_invalid,
           seen.err_guard,
           model.counts.err_guard
           ));
    end
    $display("phase %s records %0d tokens %0d tri_in %0d culled %0d rejected %0d malformed %0d",
             name, checked_records, checked_tokens, seen.tri_in, seen.culled, seen.rejected,
             seen.malformed);
  endtask

  // STIMULUS HELPERS
  function automatic bit [31:0] fp(real value);
    return real_to_fp32(value);
  endfunction

  function automatic bit [255:0] vertex(bit [31:0] x, bit [31:0] y, bit [31:0] w = fp(1.0),
                                        bit [31:0] u0 = fp(0.25), bit [31:0] v0 = fp(0.5),
                                        bit [31:0] u1 = fp(0.75), bit [31:0] v1 = fp(1.5),
                                        bit [31:0] z = fp(0.5));
    car_vertex_beat_t v;
    v = '{x: x, y: y, z: z, w: w, u0: u0, v0: v0, u1: u1, v1: v1};
    return v;
  endfunction

  // Bit 7 is random unless bin_bit is 0 or 1
  function automatic bit [255:0] token(int cull = 0, bit front_ccw = 0, bit msaa = 0, int uv = 0,
                                       bit [31:0] base = 0, int bin_bit = -1);
    car_token_t t;
    t             = '0;
    t.passthru    = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    t.prim_base   = base;
    t.reserved_hi = 8'($urandom);
    t.tex         = 16'($urandom);
    t.reserved_lo = (bin_bit < 0) ? 1'($urandom) : 1'(bin_bit);
    t.uv_sets     = 2'(uv);
    t.deriv_quad  = 1'($urandom);
    t.front_ccw   = front_ccw;
    t.cull        = car_cull_e'(cull);
    t.msaa4x      = msaa;
    return t;
  endfunction

  // Bin token with x1 and y1 exclusive; sometimes with junk in the fields the block ignores
  function automatic bit [255:0] bin_token(int x0, int y0, int x1, int y1);
    car_bin_token_t t;
    t            = '0;
    if ($urandom_range(3) == 0) begin
      t = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    t.is_bin     = 1'b1;
    t.first_pass = 1'($urandom);
    t.last_pass  = 1'($urandom);
    t.empty      = 1'($urandom);
    t.frame_end  = 1'($urandom);
    t.bin        = 12'($urandom);
    t.x0         = car_pix_t'(x0);
    t.y0         = car_pix_t'(y0);
    t.x1         = car_pix_t'(x1);
    t.y1         = car_pix_t'(y1);
    t.frame      = 16'($urandom);
    t.pass       = 8'($urandom);
    return t;
  endfunction

  function automatic bit [255:0] random_bin_token();
    int x0;
    int y0;
    x0 = $urandom_range(2200);
    y0 = $urandom_range(2200);
    case ($urandom_range(7))
      0: return bin_token(x0, y0, x0 - $urandom_range(3), y0 + $urandom_range(1, 300));
      1: return bin_token(x0, y0, x0 + $urandom_range(1, 300), y0 - $urandom_range(3));
      2: return bin_token(0, 0, 32767, 32767);
      3: return bin_token($urandom_range(32767), $urandom_range(32767), $urandom_range(32767),
                          $urandom_range(32767));
      default: return bin_token(x0, y0, x0 + $urandom_range(1, 600), y0 + $urandom_range(1, 600));
    endcase
  endfunction

  function automatic void add(bit [255:0] data, bit is_token, bit last, int unsigned gap = 0);
    beat_s b;
    b.data   = data;
    b.token  = is_token;
    b.last   = last;
    b.commit = 0;
    b.commit_regs = CarStateRegsReset;
    b.gap    = gap;
    beats.push_back(b);
  endfunction

  function automatic void add_token(bit [255:0] data, int unsigned gap = 0);
    add(data, 1, 0, gap);
  endfunction

  function automatic void add_tri(bit [255:0] a, bit [255:0] b, bit [255:0] c);
    add(a, 0, 0);
    add(b, 0, 0);
    add(c, 0, 1);
  endfunction

  function automatic void add_tri_xy(real x0, real y0, real x1, real y1, real x2, real y2);
    add_tri(vertex(fp(x0), fp(y0)), vertex(fp(x1), fp(y1)), vertex(fp(x2), fp(y2)));
  endfunction

  // Commit a register set at the handshake of the last queued beat
  function automatic void commit_at_last(car_state_regs_t set);
    beats[beats.size()-1].commit      = 1;
    beats[beats.size()-1].commit_regs = set;
  endfunction

  function automatic car_state_regs_t random_regs();
    car_state_regs_t r;
    r       = CarStateRegsReset;
    r.vp_x0 = ($urandom_range(3) == 0) ? 14'($urandom) : 14'($urandom_range(300));
    r.vp_y0 = ($urandom_range(3) == 0) ? 14'($urandom) : 14'($urandom_range(300));
    case ($urandom_range(
        7
    ))
      0: r.vp_w = 0;
      1: r.vp_w = 15'(CarVpSizeMax);
      default: r.vp_w = 15'($urandom_range(1, 4000));
    endcase
    case ($urandom_range(
        7
    ))
      0: r.vp_h = 0;
      1: r.vp_h = 15'(CarVpSizeMax);
      default: r.vp_h = 15'($urandom_range(1, 4000));
    endcase
    r.sc_en = ($urandom_range(3) == 0);
    r.bin_en = ($urandom_range(1) == 0);
    r.sc_x0 = 15'($urandom_range(2000));
    r.sc_y0 = 15'($urandom_range(2000));
    r.sc_x1 = ($urandom_range(7) == 0) ? 15'($urandom_range(2000)) :
        r.sc_x0 + 15'($urandom_range(4000));
    r.sc_y1 = ($urandom_range(7) == 0) ? 15'($urandom_range(2000)) :
        r.sc_y0 + 15'($urandom_range(4000));
    for (int s = 0; s < CarSamples; s++) begin
      r.pattern[s].x = 8'($urandom);
      r.pattern[s].y = 8'($urandom);
    end
    return r;
  endfunction

  // A coordinate in pixels with a random subpixel part, sometimes on a rounding tie
  function automatic real coord(real center, real spread);
    real value;
    value = center + (real'($urandom_range(2000000)) / 1000000.0 - 1.0) * spread;
    case ($urandom_range(
        3
    ))
      0: value = $floor(value * 512.0) / 512.0;  // ties and exact subpixels
      1: value = $floor(value * 256.0) / 256.0;
      default: ;
    endcase
    return value;
  endfunction

  function automatic bit [31:0] odd_field(bit [31:0] normal);
    case ($urandom_range(
        150
    ))
      0:       return 32'h7fc0_0000;  // NaN
      1:       return 32'hff80_0000;  // -infinity
      2:       return {1'($urandom), 8'h00, 23'($urandom)};  // denormal
      3:       return 32'h8000_0000;  // -0.0
      default: return normal;
    endcase
  endfunction

  function automatic bit [255:0] random_vertex(real cx, real cy, real spread);
    bit [31:0] x;
    bit [31:0] y;
    bit [31:0] w;
    x = fp(coord(cx, spread));
    y = fp(coord(cy, spread));
    if ($urandom_range(20) == 0) x = odd_field(x);
    if ($urandom_range(20) == 0) y = odd_field(y);
    w = fp(real'($urandom_range(1, 100000)) / 1000.0);
    if ($urandom_range(30) == 0) w = odd_field(w);
    return vertex(
        x,
        y,
        w,
        odd_field(
            fp(real'($urandom) / 65536.0)
        ),
        odd_field(
            fp(-2.5)
        ),
        odd_field(
            fp(real'($urandom_range(100)))
        ),
        odd_field(
            fp(3.0)
        ),
        odd_field(
            fp(real'($urandom_range(1000)) / 1000.0))
    );
  endfunction

  function automatic void add_random_tri();
    real cx;
    real cy;
    real spread;
    cx = real'($urandom_range(2500)) - 300.0;
    cy = real'($urandom_range(2500)) - 300.0;
    case ($urandom_range(
        9
    ))
      0, 1: spread = 1.0;
      2, 3: spread = 10.0;
      4, 5: spread = 100.0;
      6: spread = 2000.0;
      7: spread = 20000.0;
      8: spread = 33000.0;
      default: spread = 50.0;
    endcase
    if ($urandom_range(15) == 0) begin
      // Collinear: the third vertex on the line through the first two
      real ax;
      real ay;
      real dx;
      real dy;
      ax = real'($urandom_range(4000));
      ay = real'($urandom_range(4000));
      dx = real'($urandom_range(64)) / 4.0;
      dy = real'($urandom_range(64)) / 4.0;
      add_tri_xy(ax, ay, ax + dx, ay + dy, ax + 3.0 * dx, ay + 3.0 * dy);
    end else begin
      add_tri(random_vertex(cx, cy, spread), random_vertex(cx, cy, spread), random_vertex(
              cx, cy, spread));
    end
  endfunction

  function automatic void add_random_token();
    if ($urandom_range(2) == 0) begin
      add_token(random_bin_token());
      if ($urandom_range(2) == 0) commit_at_last(random_regs());
      return;
    end
    add_token(token(
              $urandom_range(
                  3
              ),
              $urandom_range(
                  1
              ),
              $urandom_range(
                  1
              ),
              $urandom_range(
                  3
              ),
              ($urandom_range(
                  3) == 0) ? 32'hffff_fffe : $urandom
              ));
    if ($urandom_range(2) == 0) commit_at_last(random_regs());
  endfunction

  // Random stream with tokens, damaged packets and input gaps
  function automatic void add_random_stream(int unsigned items, int unsigned max_gap);
    for (int n = 0; n < items; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 10) add_random_token();
      else if (pick < 14) begin
        // Damaged packet of one to five beats
        int unsigned len;
        len = $urandom_range(1, 5);
        for (int b = 0; b < len; b++) begin
          add(random_vertex(100.0, 100.0, 50.0), 0, (b == len - 1) && ($urandom_range(3) != 0));
          if ($urandom_range(7) == 0) add_random_token();
        end
      end else add_random_tri();
      if ($urandom_range(9) == 0 && beats.size() != 0) commit_at_last(random_regs());
    end
    // Close any open packet
    add(random_vertex(10.0, 10.0, 5.0), 0, 1);
    foreach (beats[i]) beats[i].gap = (max_gap == 0) ? 0 : $urandom_range(max_gap) / 2;
  endfunction

  // DIRECTED PHASES
  task automatic phase_guard();
    // Guard band at the positive and negative limits, in x and in y
    bit [31:0] values[4];
    values[0] = 32'h46ff_ffff;  // 32767.998046875 rounds to 2^23: rejected
    values[1] = fp(32767.99609375);  // 2^23 - 1: kept
    values[2] = fp(-32768.0);  // -2^23: kept
    values[3] = 32'hc700_0001;  // -32768.00390625 rounds to -2^23 - 1: rejected
    add_token(token(0, 0, 0, 0, 32'd100));
    foreach (values[i]) begin
      add_tri(vertex(values[i], fp(10.0)), vertex(fp(20.0), fp(10.0)), vertex(fp(20.0), fp(30.0)));
      add_tri(vertex(fp(10.0), values[i]), vertex(fp(10.0), fp(20.0)), vertex(fp(30.0), fp(20.0)));
    end
    // A guard failure together with an invalid field counts as invalid only
    add_tri(vertex(values[0], fp(1.0), fp(0.0)), vertex(fp(2.0), fp(1.0)), vertex(fp(2.0), fp(3.0)
            ));
    run_phase("guard");
    if (model.counts.err_guard != 4) fail("guard phase: model expects four guard rejects");
  endtask

  task automatic phase_invalid();
    bit [31:0] nan;
    nan = 32'h7fc0_0001;
    for (int uv = 0; uv < 4; uv++) begin
      add_token(token(0, 0, 0, uv, 32'd1000 * uv));
      // NaN in set 0 and set 1 lanes, each alone
      add_tri(vertex(fp(1.0), fp(1.0), fp(1.0), nan, nan, fp(1.0), fp(1.0)), vertex(fp(9.0), fp(1.0)
              ), vertex(fp(1.0), fp(9.0)));
      add_tri(vertex(fp(1.0), fp(1.0), fp(1.0), fp(1.0), fp(1.0), nan, 32'h7f80_0000), vertex(
              fp(9.0), fp(1.0)), vertex(fp(1.0), fp(9.0)));
    end
    add_token(token(0, 0, 0, 0, 32'd77));
    // z, w and positions
    add_tri(vertex(fp(1.0), fp(1.0), fp(1.0), fp(0.0), fp(0.0), fp(0.0), fp(0.0), 32'h7f80_0000),
            vertex(fp(9.0), fp(1.0)), vertex(fp(1.0), fp(9.0)));
    add_tri(vertex(fp(1.0), fp(1.0), 32'h0000_0000), vertex(fp(9.0), fp(1.0)), vertex(
            fp(1.0), fp(9.0)));
    add_tri(vertex(fp(1.0), fp(1.0), 32'h8000_0000), vertex(fp(9.0), fp(1.0)), vertex(
            fp(1.0), fp(9.0)));
    add_tri(vertex(fp(1.0), fp(1.0), 32'h0000_0001), vertex(fp(9.0), fp(1.0)), vertex(
            fp(1.0), fp(9.0)));
    add_tri(vertex(fp(1.0), fp(1.0), fp(-2.0)), vertex(fp(9.0), fp(1.0)), vertex(fp(1.0), fp(9.0)));
    add_tri(vertex(32'hffc0_0000, fp(1.0)), vertex(fp(9.0), fp(1.0)), vertex(fp(1.0), fp(9.0)));
    add_tri(vertex(fp(1.0), fp(1.0)), vertex(fp(9.0), 32'h7f80_0000), vertex(fp(1.0), fp(9.0)));
    // Denormal positions and attributes flush and are kept
    add_tri(vertex(32'h8000_0123, 32'h0000_4567, fp(2.0), 32'h8040_0000, 32'h0000_0001), vertex(
            fp(9.0), fp(1.0)), vertex(fp(1.0), fp(9.0)));
    run_phase("invalid");
  endtask

  task automatic phase_cull();
    car_state_regs_t set;
    for (int cull = 0; cull < 4; cull++) begin
      for (int ccw = 0; ccw < 2; ccw++) begin
        add_token(token(cull, ccw, cull % 2, 1, 32'd10 * cull + ccw));
        add_tri_xy(10.0, 10.0, 50.0, 10.0, 10.0, 40.0);  // 2A > 0
        add_tri_xy(10.0, 10.0, 10.0, 40.0, 50.0, 10.0);  // 2A < 0
        add_tri_xy(10.0, 10.0, 20.0, 20.0, 30.0, 30.0);  // zero area
      end
    end
    // Box outside the clip rectangle, on each side
    add_token(token(0, 0, 0, 0, 32'd500));
    add_tri_xy(-30.0, -30.0, -10.0, -30.0, -10.0, -0.5);
    add_tri_xy(-30.0, 5.0, -0.01, 5.0, -5.0, 9.0);
    add_tri_xy(16384.0, 5.0, 16390.0, 5.0, 16390.0, 9.0);
    add_tri_xy(5.0, 16384.0, 9.0, 16384.0, 9.0, 16390.0);
    add_tri_xy(-0.5, -0.5, 0.5, -0.5, -0.5, 0.5);  // reaches pixel 0
    // Empty viewport, empty scissor, scissor that cuts the box away
    set      = CarStateRegsReset;
    set.vp_w = 0;
    commit_at_last(set);
    add_token(token(0, 0, 0, 0, 32'd600));
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    set       = CarStateRegsReset;
    set.sc_en = 1;
    set.sc_x0 = 5;
    set.sc_x1 = 5;
    set.sc_y1 = 100;
    commit_at_last(set);
    add_token(token(0, 0, 1, 0, 32'd700));
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    set.sc_x0 = 100;
    set.sc_x1 = 200;
    set.sc_y0 = 50;
    set.sc_y1 = 60;
    commit_at_last(set);
    add_token(token(0, 0, 1, 0, 32'd800));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    add_tri_xy(150.0, 55.0, 90.0, 1.0, 1.0, 90.0);
    commit_at_last(CarStateRegsReset);
    add_token(token(0, 0, 0, 0, 32'd900));
    run_phase("cull");
  endtask

  task automatic phase_malformed();
    bit [255:0] v;
    v = vertex(fp(1.0), fp(1.0));
    // n = 1000: V0 V1 V2 (no tlast) A0 A1 A2, then a good triangle gets 1002
    add_token(token(0, 0, 0, 0, 32'd1000));
    add(v, 0, 0);
    add(v, 0, 0);
    add(v, 0, 0);
    add(v, 0, 0);
    add(v, 0, 0);
    add(v, 0, 1);
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    // n = 2000: V0 V1, token with m = 5000, V2 with tlast, then a good triangle gets 5001
    add_token(token(0, 0, 0, 0, 32'd2000));
    add(v, 0, 0);
    add(v, 0, 0);
    add_token(token(0, 0, 0, 0, 32'd5000));
    add(v, 0, 1);
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    // tlast on the first and second beats
    add(v, 0, 1);
    add(v, 0, 0);
    add(v, 0, 1);
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    // Token after an interruption, before any further vertex beat
    add(v, 0, 0);
    add_token(token(0, 0, 0, 0, 32'd6000));
    add_token(token(0, 0, 0, 0, 32'd7000));
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);  // damaged continuation, consumes 7000
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);  // 7001
    // Seven beats without tlast, then tlast: one packet of eight
    for (int b = 0; b < 7; b++) add(v, 0, 0);
    add(v, 0, 1);
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);
    run_phase("malformed");
  endtask

  task automatic phase_snapshot();
    car_state_regs_t a;
    car_state_regs_t b;
    a            = CarStateRegsReset;
    a.vp_x0      = 3;
    a.vp_w       = 40;
    a.pattern[2] = '{x: 8'd7, y: 8'd250};
    b            = CarStateRegsReset;
    b.vp_y0      = 2;
    b.vp_h       = 30;
    b.sc_en      = 1;
    b.sc_x0      = 1;
    b.sc_x1      = 33;
    b.sc_y0      = 0;
    b.sc_y1      = 20;
    b.pattern[0] = '{x: 8'd1, y: 8'd2};
    // Commit in the same cycle as the token handshake: the token keeps the old set
    add_token(token(0, 0, 1, 0, 32'd50));
    commit_at_last(a);
    add_tri_xy(2.0, 2.0, 60.0, 2.0, 2.0, 60.0);
    for (int n = 0; n < 12; n++) begin
      add_token(token(0, n % 2, 1, 0, 32'd100 * n));
      commit_at_last((n % 2) ? a : b);
      add_tri_xy(2.0, 2.0, 60.0, 2.0, 2.0, 60.0);
      if (n % 3 == 0) commit_at_last((n % 2) ? b : a);
    end
    // Back-to-back tokens, each committing
    for (int n = 0; n < 8; n++) begin
      add_token(token(0, 0, 1, 0, 32'd9000 + n));
      commit_at_last(random_regs());
      add_tri_xy(2.0, 2.0, 60.0, 2.0, 2.0, 60.0);
    end
    commit_at_last(CarStateRegsReset);
    add_token(token(0, 0, 0, 0, 32'd0));
    run_phase("snapshot");
  endtask

  task automatic phase_bin();
    car_state_regs_t off;
    car_state_regs_t on;
    car_state_regs_t on_pattern;
    car_state_regs_t on_scissor;
    bit [255:0] v;
    off                   = CarStateRegsReset;
    on                    = CarStateRegsReset;
    on.bin_en             = 1;
    on_pattern            = on;
    on_pattern.pattern[0] = '{x: 8'd3, y: 8'd250};
    on_pattern.pattern[3] = '{x: 8'd255, y: 8'd0};
    on_scissor            = on;
    on_scissor.sc_en      = 1;
    on_scissor.sc_x0      = 20;
    on_scissor.sc_y0      = 0;
    on_scissor.sc_x1      = 1000;
    on_scissor.sc_y1      = 12;
    v                     = vertex(fp(1.0), fp(1.0));

    // Bit 7 with bin tokens off is ignored; the enable committed with this token is not yet seen
    add_token(token(0, 0, 0, 0, 32'd100, 1));
    commit_at_last(on);
    add_tri_xy(100.0, 100.0, 140.0, 100.0, 100.0, 140.0);

    // Ordinary token with the enable on: modes and base load, the bin clip stays off
    add_token(token(CarCullBack, 0, 1, 1, 32'd200, 0));
    add_tri_xy(100.0, 100.0, 140.0, 100.0, 100.0, 140.0);
    commit_at_last(on_pattern);

    // Bin token: the modes, 4x and back culling, stay; the pattern comes from its own snapshot
    add_token(bin_token(16, 8, 48, 32));
    add_tri_xy(20.0, 10.0, 40.0, 10.0, 20.0, 30.0);  // inside
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);  // across every edge
    add_tri_xy(20.0, 10.0, 20.0, 30.0, 40.0, 10.0);  // back-facing, culled
    add_tri_xy(60.0, 60.0, 90.0, 60.0, 60.0, 90.0);  // outside
    add_tri_xy(47.5, 31.5, 60.0, 31.5, 47.5, 40.0);  // last pixel column and row
    add_tri_xy(48.0, 10.0, 60.0, 10.0, 48.0, 30.0);  // first column past the bin
    add_tri_xy(20.0, 32.0, 40.0, 32.0, 20.0, 50.0);  // first row past the bin
    add_tri_xy(10.0, 2.0, 15.99, 2.0, 10.0, 7.99);  // above and left

    // Ordinary token with bit 7 low keeps the bin clip
    add_token(token(0, 0, 0, 2, 32'd300, 0));
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);
    add_tri_xy(60.0, 60.0, 90.0, 60.0, 60.0, 90.0);

    // Empty bins
    add_token(bin_token(50, 8, 50, 32));
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);
    add_token(bin_token(0, 40, 32767, 39));
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);
    add_token(bin_token(0, 0, 0, 1));
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);
    add_token(token(0, 0, 1, 0, 32'd350, 0));
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);

    // Widest bin, up to the viewport corner
    add_token(bin_token(0, 0, 32767, 32767));
    add_tri_xy(16380.0, 16380.0, 16390.0, 16380.0, 16380.0, 16390.0);
    add_tri_xy(0.0, 0.0, 100.0, 0.0, 0.0, 100.0);

    // Tokens back to back, each one changing the clip of the next
    add_token(bin_token(100, 100, 200, 200));
    add_token(token(0, 0, 0, 0, 32'd400, 0));
    add_tri_xy(90.0, 90.0, 300.0, 90.0, 90.0, 300.0);
    add_token(bin_token(120, 130, 140, 150));
    add_token(bin_token(0, 0, 16, 16));
    add_tri_xy(0.0, 0.0, 300.0, 0.0, 0.0, 300.0);
    add_token(bin_token(120, 130, 140, 150));
    add_token(token(0, 1, 1, 1, 32'd450, 0));
    add_token(token(0, 0, 0, 0, 32'd460, 0));
    add_tri_xy(0.0, 0.0, 300.0, 0.0, 0.0, 300.0);

    // Scissor and bin together
    commit_at_last(on_scissor);
    add_token(bin_token(10, 4, 64, 64));
    add_tri_xy(0.0, 0.0, 300.0, 0.0, 0.0, 300.0);
    add_tri_xy(0.0, 0.0, 15.0, 0.0, 0.0, 15.0);

    // A bin token inside a packet damages it and leaves the counter: n + 1 for the rest, then n + 2
    add_token(token(0, 0, 0, 0, 32'd1000, 0));
    add(v, 0, 0);
    add(v, 0, 0);
    add_token(bin_token(0, 0, 64, 64));
    add(v, 0, 1);
    add_tri_xy(1.0, 1.0, 9.0, 1.0, 1.0, 9.0);

    // Enable off at a bin token's handshake: that token is still a bin token, the next is not
    add_token(bin_token(0, 0, 8, 8));
    commit_at_last(off);
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    add_token(token(0, 0, 0, 0, 32'd500, 1));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    add_token(bin_token(0, 0, 8, 8));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);

    // Enable back on: an ordinary token after it turns nothing on
    add_token(token(0, 0, 0, 0, 32'd600, 0));
    commit_at_last(on);
    add_token(token(0, 0, 0, 0, 32'd700, 0));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    add_token(bin_token(4, 4, 8, 8));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    commit_at_last(off);
    add_token(token(0, 0, 0, 0, 32'd800, 0));
    add_tri_xy(1.0, 1.0, 90.0, 1.0, 1.0, 90.0);
    run_phase("bin");
  endtask

  // Input rate with bin tokens: each alone, back to back and between triangles
  task automatic phase_bin_rate();
    longint first;
    longint last_accept;
    int unsigned beats_sent;
    car_state_regs_t on;
    on        = CarStateRegsReset;
    on.bin_en = 1;
    sink      = SinkOpen;
    add_token(token(0, 0, 0, 0, 32'd0, 0));
    commit_at_last(on);
    run_phase("bin_rate_setup");
    repeat (4) @(posedge clk);
    for (int n = 0; n < 100; n++) begin
      add_token(bin_token(8 * (n % 4), 8 * (n / 4), 8 * (n % 4) + 8, 8 * (n / 4) + 8));
      add_tri_xy(3.0, 3.0, 40.5, 3.0, 3.0, 40.5);
      add_token(token(0, 0, 0, 0, n, 0));
      add_tri_xy(3.0, 3.0, 4.5, 3.0, 3.0, 4.5);
    end
    for (int n = 0; n < 100; n++) add_token(bin_token(n, n, n + 10, n + 10));
    beats_sent = beats.size();
    accept_cycles.delete();
    run_phase("bin_rate");
    first       = accept_cycles[0];
    last_accept = accept_cycles[accept_cycles.size()-1];
    $display("bin rate: %0d beats accepted in %0d cycles", accept_cycles.size(),
             last_accept - first + 1);
    if (accept_cycles.size() != beats_sent || last_accept - first + 1 != beats_sent) begin
      fail("input did not sustain one beat a cycle with bin tokens");
    end
    add_token(token(0, 0, 0, 0, 32'd0, 0));
    commit_at_last(CarStateRegsReset);
    add_token(token(0, 0, 0, 0, 32'd0, 0));
    run_phase("bin_rate_end");
  endtask

  // Input rate with an open sink: triangles, tokens and a mix
  task automatic phase_rate();
    longint first;
    longint last_accept;
    int unsigned beats_sent;
    sink = SinkOpen;
    repeat (4) @(posedge clk);
    add_token(token(0, 0, 0, 2, 32'd0));
    for (int n = 0; n < 300; n++) begin
      real x;
      real y;
      x = real'(n % 200) * 8.0;
      y = real'(n / 200) * 8.0;
      add_tri_xy(x + 0.5, y + 0.5, x + 1.5, y + 0.5, x + 0.5, y + 1.5);
    end
    for (int n = 0; n < 200; n++) add_token(token(0, 0, 0, 0, n));
    for (int n = 0; n < 100; n++) begin
      add_tri_xy(3.0, 3.0, 4.5, 3.0, 3.0, 4.5);
      add_token(token(0, 0, 0, 0, n));
    end
    beats_sent = beats.size();
    accept_cycles.delete();
    run_phase("rate");
    first       = accept_cycles[0];
    last_accept = accept_cycles[accept_cycles.size()-1];
    $display("rate: %0d beats accepted in %0d cycles (300 triangles, 200 tokens, 100 pairs)",
             accept_cycles.size(), last_accept - first + 1);
    if (accept_cycles.size() != beats_sent || last_accept - first + 1 != beats_sent) begin
      fail("input did not sustain one beat a cycle with the sink open");
    end
  endtask

  task automatic phase_random(string name, sink_e mode, int unsigned items, int unsigned max_gap);
    sink = mode;
    add_random_token();
    add_random_stream(items, max_gap);
    run_phase(name);
  endtask

  // Reset while the pipeline is full and the sink stalls, then a beat in the first cycle after
  task automatic phase_reset_in_traffic();
    longint release_cycle;
    int unsigned waited;
    sink = SinkRandom;
    for (int n = 0; n < 300; n++) begin
      if (n % 4 == 0) add_token(token(0, 0, 0, n % 3, 32'd4000 + n));
      else add_tri_xy(2.0, 2.0, 30.0, 2.0, 2.0, 30.0);
      if (n == 0) commit_at_last(CarStateRegsReset);
    end
    fork
      drive_all();
    join_none
    repeat (200) @(negedge clk);
    sink = SinkStall;
    repeat (20) @(negedge clk);
    waited = 0;
    while (!(edge_valid && !edge_ready && !s_ready && s_valid)) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "reset_in_traffic: the pipeline never backed up");
    end
    if (model.expected.size() < 3) fail("reset_in_traffic: fewer than three items in flight");
    $display("reset_in_traffic: reset with %0d records and %0d token pushes in flight",
             model.expected.size(), model.payloads.size());
    rst_n = 1'b0;
    disable fork;
    beats.delete();
    s_valid = 1'b0;
    sink    = SinkOpen;
    @(negedge clk);
    if (s_ready !== 1'b0 || edge_valid !== 1'b0) fail("ready or valid high during reset");
    @(negedge clk);

    // A triangle first, so that its ID and draw state show the parser's reset values
    model.reset();
    seen = '{default: 0};
    regs = CarStateRegsReset;
    add_random_tri();
    add_random_stream(300, 2);
    beats[0].gap = 0;
    accept_cycles.delete();
    release_cycle = cycle;
    rst_n = 1'b1;
    sink  = SinkRandom;
    run_phase("reset_in_traffic");
    // Offered from cycle 1, refused in cycle 1 and accepted in cycle 2
    if (accept_cycles.size() == 0 || accept_cycles[0] != release_cycle + 2) begin
      fail("first beat after reset not accepted in the second cycle");
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model      = new(Slots);
    sink       = SinkOpen;
    cycle      = 0;
    errors     = 0;
    seen       = '{default: 0};
    s_valid    = 1'b0;
    s_data     = '0;
    s_user     = '0;
    s_last     = 1'b0;
    regs       = CarStateRegsReset;
    edge_ready = 1'b1;
    tok_full   = 1'b0;
    slot_free  = 1'b0;

    // Reset: not ready while held and in cycle 1, ready from cycle 2
    rst_n      = 1'b0;
    repeat (3) @(negedge clk);
    if (s_ready !== 1'b0) fail("tready high during reset");
    rst_n = 1'b1;
    #1;
    if (s_ready !== 1'b0) fail("tready high in the first cycle after reset");
    @(negedge clk);
    if (s_ready !== 1'b1) fail("tready low in the second cycle after reset");

    phase_guard();
    phase_invalid();
    phase_cull();
    phase_malformed();
    phase_snapshot();
    phase_bin();
    phase_rate();
    phase_bin_rate();
    phase_random("random_open", SinkOpen, 1500, 0);
    phase_random("random_gaps", SinkOpen, 800, 6);
    phase_random("random_bp", SinkRandom, 1500, 3);
    ring_full_cycles = 0;
    phase_random("random_slow", SinkSlow, 800, 0);
    $display("slot ring full for %0d cycles", ring_full_cycles);
    if (ring_full_cycles == 0) fail("slow sink never filled the slot ring");

    // Reset in the middle: the model starts over with the block
    sink = SinkOpen;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (s_ready !== 1'b0) fail("tready high during the second reset");
    rst_n = 1'b1;
    model.reset();
    seen = '{default: 0};
    regs = CarStateRegsReset;
    #1;
    if (s_ready !== 1'b0) fail("tready high in the first cycle after the second reset");
    @(negedge clk);
    if (s_ready !== 1'b1) fail("tready low in the second cycle after the second reset");
    phase_random("after_reset", SinkRandom, 400, 2);
    phase_reset_in_traffic();

    $display("records checked %0d, token payloads checked %0d, errors %0d", checked_records,
             checked_tokens, errors);
    unit_finish(errors);
  end

endmodule
