// OUTPUT SCOREBOARD
typedef struct {
  logic [255:0] data;
  logic [207:0] user;
  bit           last;
} car_ref_beat_t;

class car_ref_scoreboard;
  // verilog_format: off
  int unsigned   errors;
  int unsigned   quads_seen;
  int unsigned   tokens_seen;

  // Knobs
  int unsigned   search_depth;     // expected items searched for an out-of-order packet
  int unsigned   print_limit;      // mismatch lines printed, 0 for all
  int unsigned   lod_print_limit;  // LOD miss lines printed, 0 for all
  bit            silent;           // count mismatches without printing them

  // Statistics
  int unsigned   beats_seen;
  int unsigned   bary_checked;
  int unsigned   bary_miss;
  real           bary_worst;
  int unsigned   depth_checked;
  int unsigned   depth_miss;
  int unsigned   uv_checked;
  int unsigned   uv_miss;
  int unsigned   lod_checked;
  int unsigned   lod_within;
  int unsigned   finite_checked;
  int unsigned   finite_miss;
  int unsigned   uv_unbounded;     // pixel and set pairs outside the uv range, finite only
  int unsigned   lod_unbounded;    // pixel and set pairs whose LOD has no bound there
  int unsigned   uv_checked_set[2];  // the uv and LOD counts of each set
  int unsigned   uv_miss_set[2];
  int unsigned   uv_unbounded_set[2];
  int unsigned   lod_checked_set[2];
  int unsigned   lod_within_set[2];
  int unsigned   lod_unbounded_set[2];

  protected real           lod_min_pct;
  protected car_ref_model  model;
  protected car_ref_beat_t packet_q[$];
  protected int unsigned   printed;
  protected int unsigned   lod_printed;
  // verilog_format: on

  function new(car_ref_model model);
    this.model      = model;
    search_depth    = 256;
    print_limit     = 0;
    lod_print_limit = 0;
    lod_min_pct     = 99.0;
    silent          = 1'b0;
    errors          = 0;
    quads_seen      = 0;
    tokens_seen     = 0;
    beats_seen      = 0;
    bary_checked    = 0;
    bary_miss       = 0;
    bary_worst      = 0.0;
    depth_checked   = 0;
    depth_miss      = 0;
    uv_checked      = 0;
    uv_miss         = 0;
    lod_checked     = 0;
    lod_within      = 0;
    finite_checked  = 0;
    finite_miss     = 0;
    uv_unbounded    = 0;
    lod_unbounded   = 0;
    uv_checked_set    = '{0, 0};
    uv_miss_set       = '{0, 0};
    uv_unbounded_set  = '{0, 0};
    lod_checked_set   = '{0, 0};
    lod_within_set    = '{0, 0};
    lod_unbounded_set = '{0, 0};
    printed         = 0;
    lod_printed     = 0;
  endfunction

  // The specification's 99% is the floor, so a lower value is refused
  function void set_lod_min_pct(real pct);
    if (pct < 99.0) begin
      $display("SB-WARNING LOD percentage %0.2f below 99.00 refused", pct);
      return;
    end
    lod_min_pct = pct;
  endfunction

  function void mismatch(string msg);
    errors++;
    if (silent) return;
    if (print_limit == 0 || printed < print_limit) begin
      $display("SB-ERROR %s", msg);
      printed++;
      if (printed == print_limit) $display("SB-ERROR further mismatch lines suppressed");
    end
  endfunction

  function void flush_reset();
    packet_q.delete();
    model.expected.delete();
    model.pending = 0;
  endfunction

  function int unsigned outstanding();
    return model.pending;
  endfunction

  // BEAT ASSEMBLY
  function void out_beat(logic [255:0] data, logic [207:0] user, bit last);
    car_ref_beat_t beat;
    logic [1:0]    kind;
    beats_seen++;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    if ($isunknown(data) || $isunknown(user)) begin
      mismatch($sformatf("beat %0d has unknown bits", beats_seen));
    end
    kind = user[1:0];
    case (kind)
      CarBeatQuad, CarBeatToken: begin
        if (packet_q.size() > 0) begin
          mismatch($sformatf(
                   "beat %0d starts a packet before the previous one had tlast", beats_seen));
          close_packet();
        end
      end
      CarBeatUv: begin
        if (packet_q.size() == 0) begin
          mismatch($sformatf("beat %0d is a uv beat outside a quad packet", beats_seen));
          return;
        end
      end
      default: begin
        mismatch($sformatf("beat %0d has beat kind %0d", beats_seen, kind));
        return;
      end
    endcase
    packet_q.push_back(beat);
    if (kind == CarBeatToken) begin
      if (!last) mismatch($sformatf("token beat %0d without tlast", beats_seen));
      close_packet();
    end else if (last) begin
      close_packet();
    end else if (packet_q.size() == 3) begin
      mismatch($sformatf("beat %0d is the third of a packet without tlast", beats_seen));
      close_packet();
    end
  endfunction

  protected function void close_packet();
    if (packet_q.size() == 0) return;
    if (packet_q[0].user[1:0] == CarBeatToken) check_token(packet_q[0]);
    else check_quad();
    packet_q.delete();
  endfunction

  // TOKENS
  protected function void check_token(car_ref_beat_t beat);
    int found;
    tokens_seen++;
    if (beat.user[207:2] != '0) begin
      mismatch($sformatf("token %0d has nonzero tuser bits %h", tokens_seen, beat.user));
    end
    found = -1;
    for (int i = 0; i < model.expected.size() && i < search_depth; i++) begin
      if (model.expected[i].kind == CarRefItemToken) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      mismatch($sformatf("token %0d not expected, payload %h", tokens_seen, beat.data));
      return;
    end
    if (found > 0) begin
      mismatch($sformatf(
               "token %0d arrived before %0d earlier expected items completed", tokens_seen, found
               ));
    end
    if (beat.data !== model.expected[found].payload) begin
      mismatch(
          $sformatf(
          "token %0d payload %h, expected %h", tokens_seen, beat.data, model.expected[found].payload
          ));
    end
    model.expected.delete(found);
    model.pending--;
  endfunction

  // QUADS
  protected function int find_prim(int key, int unsigned prim_id);
    car_ref_item head;
    if (model.expected.size() == 0) return -1;
    head = model.expected[0];
    if (head.kind == CarRefItemPrim && head.prim.quads.exists(key)) return 0;
    for (int i = 0; i < model.expected.size() && i < search_depth; i++) begin
      if (model.expected[i].kind == CarRefItemPrim && model.expected[i].prim.prim_id == prim_id
            && model.expected[i].prim.quads.exists(
              key
          ))
        return i;
    end
    return -1;
  endfunction

  protected function void check_quad();
    car_ref_prim               prim;
    car_ref_quad_values        vals;
    bit                 [15:0] mask;
    bit                        prim_last;
    int                        key;
    int                        index;
    int unsigned               qx;
    int unsigned               qy;
    string                     where;
    logic               [15:0] got_mask;
    logic               [31:0] got_id;
    logic                      got_front;
    logic                      got_last;

    quads_seen++;
    qx        = int'(packet_q[0].user[15:2]);
    qy        = int'(packet_q[0].user[29:16]);
    got_mask  = packet_q[0].user[45:30];
    got_id    = packet_q[0].user[77:46];
    got_front = packet_q[0].user[78];
    got_last  = packet_q[0].user[207];
    key       = car_ref_quad_key(qx, qy);
    where     = $sformatf("prim %0d quad (%0d,%0d)", got_id, qx, qy);

    index     = find_prim(key, got_id);
    if (index < 0) begin
      if (model.expected.size() > 0 && model.expected[0].kind == CarRefItemPrim
            && model.expected[0].prim.seen.exists(
              key
          )) begin
        mismatch($sformatf("%s duplicated", where));
      end else begin
        mismatch($sformatf("%s not expected", where));
      end
      return;
    end
    if (index > 0) begin
      mismatch($sformatf("%s arrived before %0d earlier expected items completed", where, index));
    end
    prim = model.expected[index].prim;
    mask = prim.quads[key];
    prim.quads.delete(key);
    prim.seen[key] = 1'b1;
    model.pending--;
    prim_last = prim.quads.size() == 0;
    if (prim_last) model.expected.delete(index);

    // Fields
    if (got_mask !== mask) begin
      mismatch($sformatf("%s coverage %h, expected %h", where, got_mask, mask));
    end
    if (got_id !== prim.prim_id) begin
      mismatch($sformatf("%s primitive ID, expected %0d", where, prim.prim_id));
    end
    if (got_front !== prim.front) begin
      mismatch($sformatf("%s front %b, expected %b", where, got_front, prim.front));
    end
    if (got_last !== prim_last) begin
      mismatch($sformatf("%s prim_last %b, expected %b", where, got_last, prim_last));
    end
    if (packet_q.size() != 1 + prim.nuv) begin
      mismatch($sformatf("%s has %0d beats, expected %0d", where, packet_q.size(), 1 + prim.nuv));
    end
    if (!packet_q[packet_q.size()-1].last) begin
      mismatch($sformatf("%s ends without tlast", where));
    end
    for (int beat = 1; beat < packet_q.size(); beat++) begin
      if (packet_q[beat].user[2] !== 1'(beat - 1)) begin
        mismatch($sformatf("%s uv beat %0d carries set %0d", where, beat, packet_q[beat].user[2]));
      end
      if (packet_q[beat].user[207:67] !== '0) begin
        mismatch($sformatf("%s uv beat %0d has nonzero reserved bits", where, beat));
      end
    end

    // Values
    vals = prim.evaluate(qx, qy, mask);
    for (int p = 0; p < 4; p++) check_pixel(prim, vals, p, where);
  endfunction

  protected function void check_value(bit checked, logic [31:0] bits, real expected, real bound,
                                      ref bit miss, ref real worst, input string what,
                                      input string where);
    real got;
    real diff;
    if (!checked) begin
      finite_checked++;
      if (!car_ref_fp_finite(bits)) begin
        finite_miss++;
        mismatch($sformatf("%s %s is not finite (%h)", where, what, bits));
      end
      return;
    end
    got  = $isunknown(bits) ? $bitstoreal(64'h7ff8_0000_0000_0000) : car_ref_fp_to_real(bits);
    diff = car_ref_abs(got - expected);
    if (!(diff <= bound)) begin
      miss = 1'b1;
      mismatch($sformatf(
               "%s %s got %0.12g expected %0.12g bound %0.3g", where, what, got, expected, bound));
    end
    if (!(diff <= worst)) worst = diff;
  endfunction

  protected function void check_pixel(car_ref_prim prim, car_ref_quad_values vals, int p,
                                      string where_quad);
    logic     [31:0] b1_bits;
    logic     [31:0] b2_bits;
    logic     [31:0] depth_bits;
    logic     [31:0] u_bits;
    logic     [31:0] v_bits;
    car_lod_t        lod_bits;
    real             b0_got;
    real             diff;
    real             worst;
    real             lod_got;
    real             scratch;
    bit              miss;
    bit              checked;
    string           where;

    checked    = vals.checked[p];
    where      = $sformatf("%s pixel %0d", where_quad, p);
    b1_bits    = packet_q[0].data[64*p+:32];
    b2_bits    = packet_q[0].data[64*p+32+:32];
    depth_bits = packet_q[0].user[79+32*p+:32];

    // Barycentrics
    miss       = 1'b0;
    worst      = 0.0;
    check_value(checked, b1_bits, vals.b[p][1], CarRefBaryTol, miss, worst, "b1", where);
    check_value(checked, b2_bits, vals.b[p][2], CarRefBaryTol, miss, worst, "b2", where);
    if (checked) begin
      bary_checked++;
      b0_got = 1.0 - car_ref_fp_to_real(b1_bits) - car_ref_fp_to_real(b2_bits);
      diff   = car_ref_abs(b0_got - vals.b[p][0]);
      if (!(diff <= CarRefBaryTol)) begin
        miss = 1'b1;
        mismatch($sformatf("%s b0 got %0.12g expected %0.12g", where, b0_got, vals.b[p][0]));
      end
      if (!(diff <= worst)) worst = diff;
      if (miss) bary_miss++;
      if (!(worst <= bary_worst)) bary_worst = worst;
    end

    // Depth
    miss    = 1'b0;
    scratch = 0.0;
    check_value(checked, depth_bits, vals.depth[p], CarRefDepthTol * prim.max_abs_z(), miss,
                scratch, "depth", where);
    if (checked) begin
      depth_checked++;
      if (miss) depth_miss++;
    end

    // Texture coordinates and level
    for (int set = 0; set < prim.nuv && set + 1 < packet_q.size(); set++) begin
      u_bits   = packet_q[set+1].data[64*p+:32];
      v_bits   = packet_q[set+1].data[64*p+32+:32];
      lod_bits = packet_q[set+1].user[3+16*p+:16];
      miss     = 1'b0;
      check_value(vals.uv_bounded[p][set], u_bits, vals.u[p][set], CarRefUvTol * prim.max_abs_u(set),
                  miss, scratch, $sformatf("set %0d u", set), where);
      check_value(vals.uv_bounded[p][set], v_bits, vals.v[p][set], CarRefUvTol * prim.max_abs_v(set),
                  miss, scratch, $sformatf("set %0d v", set), where);
      if (vals.uv_bounded[p][set]) begin
        uv_checked++;
        uv_checked_set[set]++;
        if (miss) begin
          uv_miss++;
          uv_miss_set[set]++;
        end
      end else if (checked) begin
        uv_unbounded++;
        uv_unbounded_set[set]++;
      end

      // Every 16-bit code lies inside the LOD clamp and unknown bits fail the beat check, so an
      // unbounded LOD has nothing further to check.
      if (!vals.lod_bounded[p][set]) begin
        if (checked) begin
          lod_unbounded++;
          lod_unbounded_set[set]++;
        end
        continue;
      end
      lod_checked++;
      lod_checked_set[set]++;
      lod_got = $isunknown(lod_bits) ? 1.0e9 : real'(lod_bits) / 256.0;
      if (car_ref_abs(lod_got - vals.lod[p][set]) <= CarRefLodTol) begin
        lod_within++;
        lod_within_set[set]++;
      end else if (!silent && (lod_print_limit == 0 || lod_printed < lod_print_limit)) begin
        lod_printed++;
        $display("SB-LOD-MISS %s set %0d got %0.5f expected %0.5f", where, set, lod_got,
                 vals.lod[p][set]);
      end
    end
  endfunction

  // REPORT
  function real lod_pct();
    if (lod_checked == 0) return 100.0;
    return 100.0 * real'(lod_within) / real'(lod_checked);
  endfunction

  // Prints the statistics and returns the number of final failures
  function int unsigned final_check();
    int unsigned failures;
    int unsigned listed;
    string       worst_text;

    failures = 0;
    if (packet_q.size() > 0) begin
      mismatch($sformatf("a packet of %0d beats is still open without tlast", packet_q.size()));
      failures++;
    end
    if (model.pending > 0) begin
      failures++;
      errors++;
      if (!silent) $display("SB-ERROR %0d expected packets never arrived", model.pending);
      listed = 0;
      foreach (model.expected[i]) begin
        if (listed == 8 || silent) break;
        listed++;
        if (model.expected[i].kind == CarRefItemToken) begin
          $display("SB-ERROR   missing token %h", model.expected[i].payload);
        end else begin
          $display("SB-ERROR   missing %0d quads of prim %0d", model.expected[i].prim.quads.size(),
                   model.expected[i].prim.prim_id);
        end
      end
    end
    if (lod_checked > 0 && lod_pct() < lod_min_pct) begin
      failures++;
      errors++;
      if (!silent) begin
        $display("SB-ERROR LOD within 1/32 at %0.2f%% of pixels, below %0.2f%%", lod_pct(),
                 lod_min_pct);
      end
    end
    if (bary_miss + depth_miss + uv_miss + finite_miss > 0) failures++;

    if (errors > 0 && failures == 0) failures++;
    if (silent) return failures;
    worst_text = (bary_worst > 0.0) ? $sformatf("%0.2f", car_ref_log2(bary_worst)) : "-inf";
    $display("SB-STAT bary checked=%0d miss=%0d worst_log2=%s", bary_checked, bary_miss,
             worst_text);
    $display("SB-STAT depth checked=%0d miss=%0d", depth_checked, depth_miss);
    $display("SB-STAT uv checked=%0d miss=%0d", uv_checked, uv_miss);
    $display("SB-STAT lod checked=%0d within=%0d pct=%0.2f", lod_checked, lod_within, lod_pct());
    $display("SB-STAT unbounded uv=%0d lod=%0d", uv_unbounded, lod_unbounded);
    $display("Scoreboard: %0d beats, %0d quad packets, %0d token packets, %0d pixels checked",
             beats_seen, quads_seen, tokens_seen, bary_checked);
    $display("Scoreboard: %0d finite-only values, %0d not finite, %0d outstanding, %0d errors",
             finite_checked, finite_miss, model.pending, errors);
    return failures;
  endfunction

  function void final_report();
    if (final_check() > 0) $error("scoreboard failed with %0d errors", errors);
  endfunction
endclass
