// Binner front end: packet parsing, snapping, culling, bin box and first-bin edge values.
module car_bin_front
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_front_pkg::*;
#(
    parameter int unsigned RingDepth = 32,
    parameter int unsigned JobDepth  = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic [  CarAxisDataW-1:0] s_axis_tdata_i,
    input  logic [ CarBinInUserW-1:0] s_axis_tuser_i,
    input  logic                      s_axis_tlast_i,
    // Of the configuration only the regions are read, the grid comes derived on grid_i.
    // verilator lint_off UNUSEDSIGNAL
    input  car_bin_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  car_bin_grid_t             grid_i,
    input  logic                      cfg_ok_i,
    input  logic [               1:0] bank_free_i,
    output logic                      pass_open_o,
    output logic                      pass_close_o,
    output logic                      pass_bank_o,
    output car_bin_pass_t             pass_o,
    output logic                      tri_valid_o,
    input  logic                      tri_ready_i,
    output car_bin_tri_t              tri_o,
    input  logic                      unlisted_valid_i,
    input  car_bin_num_t              unlisted_i,
    input  logic                      resolved_i,
    input  logic                      resolved_alloc_i,
    output logic                      wr_valid_o,
    input  logic                      wr_ready_i,
    output car_bin_wr_beat_t          wr_o,
    output car_bin_front_events_t     events_o,
    output logic                      busy_o
);

  `include "car_assert.svh"

  localparam int unsigned EdgeStages = 8;  // stages of the shared edge setup
  localparam int unsigned Stages = EdgeStages + 3;  // then the bin-corner correction
  localparam int unsigned StageCull = 6;
  localparam int unsigned StageEdge = EdgeStages - 1;
  localparam int unsigned StageSum = EdgeStages + 1;
  localparam int unsigned StageOut = Stages - 1;
  localparam int unsigned ClipW = 17;
  localparam int unsigned RingW = $clog2(RingDepth);
  // A full job queue of records, and a word a stage but for a record's other two at the last
  localparam int unsigned RingWords = CarBinRecBeats * JobDepth + Stages + CarBinRecBeats - 1;
  localparam int unsigned BeatIndexW = 2;

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic [BeatIndexW-1:0] beat_index_t;

  localparam logic [1:0] UvSetsMax = 2'd2;

  typedef enum logic [1:0] {
    KindTri      = 2'd0,
    KindToken    = 2'd1,
    KindFrameEnd = 2'd2,
    KindSkip     = 2'd3   // culled triangle
  } kind_e;

  typedef struct packed {
    logic [CarAxisDataW-1:0] data;
    logic                    token;
    logic                    frame_end;
    logic                    last;
  } beat_t;

  typedef struct packed {
    logic                 guard;
    logic                 core_bad;
    logic [CarUvSets-1:0] set_bad;
  } checks_t;

  typedef struct packed {
    car_fix_t x;
    car_fix_t y;
    checks_t  checks;
  } held_vertex_t;

  function automatic car_bin_draw_t make_draw(logic [1:0] uv_sets, logic front_ccw, car_cull_e cull);
    car_bin_draw_t draw;
    draw.nuv       = (uv_sets > UvSetsMax) ? UvSetsMax : uv_sets;
    draw.front_ccw = front_ccw;
    draw.cull      = (cull == CarCullRsvd) ? CarCullNone : cull;
    return draw;
  endfunction

  logic adv;  // the whole pipeline moves on

  // FRAME COPY
  // The first beat of a frame takes the configuration. After a frame end the input waits until
  // that beat has reached pass control, so every item in the pipeline uses one copy.
  car_bin_region_t [1:0] regions_q;
  car_bin_grid_t grid_q;
  clip_t         grid_x1_q;  // last pixel of the grid, loaded with grid_q
  clip_t         grid_y1_q;
  logic          frame_start_q;
  logic          frame_end_wait_q;
  logic          frame_end_taken;

  // INPUT SKID
  beat_t in_beat;
  beat_t skid_beat;
  beat_t b0_q;
  logic  skid_valid;
  logic  skid_held;
  logic  b0_valid_q;
  logic  accept;

  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  assign in_beat = '{
          data: s_axis_tdata_i,
          token: s_axis_tuser_i[CarBinUserToken],
          frame_end: s_axis_tuser_i[CarBinUserFrameEnd],
          last: s_axis_tlast_i
      };

  car_skid #(
      .Width($bits(beat_t))
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s_axis_tvalid_i),
      .open_i (!frame_end_wait_q && (cfg_ok_i || !frame_start_q)),
      .ready_o(s_axis_tready_o),
      .data_i (in_beat),
      .take_i (adv),
      .valid_o(skid_valid),
      .data_o (skid_beat),
      .held_o (skid_held)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q       <= 1'b0;
      frame_start_q    <= 1'b1;
      frame_end_wait_q <= 1'b0;
    end else begin
      if (adv) begin
        b0_valid_q <= skid_valid;
      end
      if (accept) begin
        frame_start_q <= 1'b0;
      end
      if (accept && in_beat.frame_end) begin
        frame_end_wait_q <= 1'b1;
      end
      if (frame_end_taken) begin
        frame_start_q    <= 1'b1;
        frame_end_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && frame_start_q) begin
      regions_q <= cfg_i.bank;
      grid_q    <= grid_i;
      grid_x1_q <= clip_t'(grid_i.x0) + clip_t'(grid_i.w) - clip_t'(1);
      grid_y1_q <= clip_t'(grid_i.y0) + clip_t'(grid_i.h) - clip_t'(1);
    end
    if (adv && skid_valid) begin
      b0_q <= skid_beat;
    end
  end

  // STAGE B1: UNPACK AND SNAP
  logic                          b1_valid_q;
  logic                          b1_token_q;
  logic                          b1_frame_end_q;
  logic                          b1_last_q;
  logic       [CarAxisDataW-1:0] b1_data;
  // Depth, w and uv are checked in the vertex unit and stored as received, not snapped.
  // verilator lint_off UNUSEDSIGNAL
  car_vertex_beat_t              b1_vertex;
  // verilator lint_on UNUSEDSIGNAL
  checks_t                       b1_checks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q     <= 1'b0;
      b1_token_q     <= 1'b0;
      b1_frame_end_q <= 1'b0;
      b1_last_q      <= 1'b0;
    end else if (adv) begin
      b1_valid_q <= b0_valid_q;
      if (b0_valid_q) begin
        b1_token_q     <= b0_q.token;
        b1_frame_end_q <= b0_q.frame_end;
        b1_last_q      <= b0_q.last;
      end
    end
  end

  car_setup_vertex u_vertex (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (adv && b0_valid_q),
      .data_i    (b0_q.data),
      .check_i   (b1_valid_q && !b1_token_q && !b1_frame_end_q),
      .data_o    (b1_data),
      .vertex_o  (b1_vertex),
      .guard_o   (b1_checks.guard),
      .core_bad_o(b1_checks.core_bad),
      .set_bad_o (b1_checks.set_bad)
  );

  // STAGE B2: PARSE
  logic                    b2_valid_q;
  logic                    b2_token_q;
  logic                    b2_frame_end_q;
  logic                    b2_last_q;
  logic [CarAxisDataW-1:0] b2_data_q;  // as received
  car_fix_t                b2_x_q;
  car_fix_t                b2_y_q;
  checks_t                 b2_checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q     <= 1'b0;
      b2_token_q     <= 1'b0;
      b2_frame_end_q <= 1'b0;
      b2_last_q      <= 1'b0;
    end else if (adv) begin
      b2_valid_q <= b1_valid_q;
      if (b1_valid_q) begin
        b2_token_q     <= b1_token_q;
        b2_frame_end_q <= b1_frame_end_q;
        b2_last_q      <= b1_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && b1_valid_q) begin
      b2_data_q   <= b1_data;
      b2_x_q      <= car_fix_t'(b1_vertex.x);
      b2_y_q      <= car_fix_t'(b1_vertex.y);
      b2_checks_q <= b1_checks;
    end
  end

  // Token decoding reads the draw-mode word and the primitive base.
  // verilator lint_off UNUSEDSIGNAL
  car_token_t   b2_token;
  // verilator lint_on UNUSEDSIGNAL
  logic         is_token;
  logic         is_frame_end;
  logic         is_vertex;
  logic         is_break;  // a token or frame end, which ends an open packet
  logic         tri_good;
  logic         tri_invalid;
  logic         tri_guard;
  logic         tri_keep;
  logic         malformed;

  beat_index_t  pkt_index;  // vertex beats so far, modulo 3
  logic         pkt_open;  // at least one vertex beat in the packet
  logic         pkt_damaged;
  logic         hold;
  car_prim_id_t first_id;
  car_bin_draw_t        draw_q;
  held_vertex_t held_q       [2];

  assign b2_token     = car_token_t'(b2_data_q);
  assign is_frame_end = b2_valid_q & b2_frame_end_q;
  assign is_token     = b2_valid_q & b2_token_q & ~b2_frame_end_q;
  assign is_vertex    = b2_valid_q & ~b2_token_q & ~b2_frame_end_q;
  assign is_break     = is_token | is_frame_end;


  // A frame end keeps the primitive ID counter.
  car_packet_parse u_packet (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adv_i      (adv),
      .vertex_i   (is_vertex),
      .break_i    (is_break),
      .last_i     (b2_last_q),
      .load_id_i  (is_token),
      .prim_base_i(b2_token.prim_base),
      .index_o    (pkt_index),
      .open_o     (pkt_open),
      .damaged_o  (pkt_damaged),
      .hold_o     (hold),
      .first_id_o (first_id),
      .tri_good_o (tri_good),
      .malformed_o(malformed)
  );

  // Rejection under the uv sets of the current token
  always_comb begin
    checks_t all_checks;
    all_checks = held_q[0].checks | held_q[1].checks | b2_checks_q;
    tri_invalid = all_checks.core_bad
                | ((draw_q.nuv != '0) & all_checks.set_bad[0])
                | ((draw_q.nuv == UvSetsMax) & all_checks.set_bad[1]);
    tri_guard = all_checks.guard;
  end

  assign tri_keep = tri_good & ~tri_invalid & ~tri_guard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_q <= make_draw(2'd0, 1'b0, CarCullNone);
    end else if (adv && is_token) begin
      draw_q <= make_draw(b2_token.uv_sets, b2_token.front_ccw, b2_token.cull);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) begin
      held_q[pkt_index[0]] <= '{x: b2_x_q, y: b2_y_q, checks: b2_checks_q};
    end
  end

  // BEAT RING WRITE
  // Vertex beats go in at the free end as they arrive and join the ring only when their
  // triangle is kept. A token joins at once. The ring never fills, so it stalls nothing: it
  // holds the words of the job queue and of the stages, at most RingWords, and has room for a
  // packet beyond them (formal/car_bin_ring.sby).
  logic             ring_we;
  logic [RingW-1:0] ring_waddr;
  logic [RingW-1:0] ring_wptr_q;
  logic [1:0]       ring_commit;

  assign ring_we     = adv && (is_token || (is_vertex && !pkt_damaged));
  assign ring_waddr  = ring_wptr_q + (is_token ? RingW'(0) : RingW'(pkt_index));
  assign ring_commit = !adv ? 2'd0 : is_token ? 2'd1 : tri_keep ? 2'(CarBinRecBeats) : 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wptr_q <= '0;
    end else begin
      ring_wptr_q <= ring_wptr_q + RingW'(ring_commit);
    end
  end

  // TRIANGLE STAGES
  logic  [Stages-1:0] stage_valid_q;
  kind_e              stage_kind_q   [Stages];
  logic  [Stages-1:0] stage_tri;
  logic               cull;
  kind_e              entry_kind;

  always_comb begin
    for (int s = 0; s < Stages; s++) begin
      stage_tri[s] = stage_valid_q[s] && (stage_kind_q[s] == KindTri);
    end
    entry_kind = is_token ? KindToken : is_frame_end ? KindFrameEnd : KindTri;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      for (int s = 0; s < Stages; s++) begin
        stage_kind_q[s] <= KindTri;
      end
    end else if (adv) begin
      stage_valid_q   <= {stage_valid_q[Stages-2:0], is_break | tri_keep};
      stage_kind_q[0] <= entry_kind;
      for (int s = 1; s < Stages; s++) begin
        stage_kind_q[s] <= stage_kind_q[s-1];
      end
      if (stage_tri[StageCull] && cull) begin
        stage_kind_q[StageCull+1] <= KindSkip;
      end
    end
  end

  // BOX AGAINST THE GRID, STAGES 0 TO 2
  car_fix_t     [2:0] entry_x;
  car_fix_t     [2:0] entry_y;
  car_bin_box_t       late_box;  // stages 6 to 8

  assign entry_x = {b2_x_q, held_q[1].x, held_q[0].x};
  assign entry_y = {b2_y_q, held_q[1].y, held_q[0].y};

  car_bin_front_box #(
      .ClipW(ClipW)
  ) u_box (
      .clk_i    (clk_i),
      .adv_i    (adv),
      .entry_i  (tri_keep),
      .stage_i  (stage_tri[2:0]),
      .late_i   (stage_tri[5]),
      .x_i      (entry_x),
      .y_i      (entry_y),
      .prim_id_i(first_id),
      .draw_i   (draw_q),
      .grid_i   (grid_q),
      .grid_x1_i(grid_x1_q),
      .grid_y1_i(grid_y1_q),
      .box_o    (late_box)
  );

  // EDGE ARITHMETIC
  clip_t               grid_x0;  // the grid as a clip rectangle
  clip_t               grid_y0;
  logic                area_zero;
  logic                area_neg;
  logic                box_empty;
  car_ab_t       [2:0] alpha;
  car_ab_t       [2:0] beta;
  car_edge_t     [2:0] tile_e;

  assign grid_x0 = clip_t'(grid_q.x0);
  assign grid_y0 = clip_t'(grid_q.y0);

  // The binner needs no gamma, area, fill rule or tile box end. The first tile is read only by
  // an assertion.
  // verilator lint_off UNUSEDSIGNAL
  car_gamma_t    [2:0] gamma;
  car_edge_t           area2;
  logic          [2:0] top_left;
  car_tile_box_t       tiles;
  // verilator lint_on UNUSEDSIGNAL

  car_setup_edge #(
      .Stages(EdgeStages),
      .ClipW (ClipW)
  ) u_edge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adv_i      (adv),
      .entry_i    (tri_keep),
      .stage_i    (stage_tri[EdgeStages-1:0]),
      .x_i        (entry_x),
      .y_i        (entry_y),
      .clip_x0_i  (grid_x0),
      .clip_x1_i  (grid_x1_q),
      .clip_y0_i  (grid_y0),
      .clip_y1_i  (grid_y1_q),
      .area_zero_o(area_zero),
      .area_neg_o (area_neg),
      .empty_o    (box_empty),
      .alpha_o    (alpha),
      .beta_o     (beta),
      .gamma_o    (gamma),
      .e_o        (tile_e),
      .area2_o    (area2),
      .top_left_o (top_left),
      .tiles_o    (tiles)
  );

  // CULLING
  logic front_facing;

  assign front_facing = late_box.draw.front_ccw ? area_neg : ~area_neg;
  assign cull = area_zero
              | box_empty
              | ((late_box.draw.cull == CarCullFront) & front_facing)
              | ((late_box.draw.cull == CarCullBack) & ~front_facing);

  // BIN CORNER VALUES, STAGES 7 TO 9
  car_bin_tri_t out_tri;
  car_bin_num_t out_bins;

  car_bin_front_corner u_corner (
      .clk_i  (clk_i),
      .adv_i  (adv),
      .stage_i(stage_tri[StageSum:StageEdge]),
      .alpha_i(alpha),
      .beta_i (beta),
      .e_i    (tile_e),
      .geom_i (late_box.geom),
      .dx_i   (late_box.dx),
      .dy_i   (late_box.dy),
      .tri_o  (out_tri),
      .bins_o (out_bins)
  );

  // PASS CONTROL
  logic item_valid;
  logic take;
  logic pass_end;
  logic overflow;
  logic pass_busy;

  assign item_valid      = stage_valid_q[StageOut];
  assign adv             = !item_valid || take;
  assign frame_end_taken = take && (stage_kind_q[StageOut] == KindFrameEnd);

  car_bin_front_pass #(
      .RingDepth(RingDepth),
      .JobDepth (JobDepth)
  ) u_pass (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regions_i       (regions_q),
      .grid_i          (grid_q),
      .item_tri_i      (item_valid && stage_kind_q[StageOut] == KindTri),
      .item_token_i    (item_valid && stage_kind_q[StageOut] == KindToken),
      .item_frame_end_i(item_valid && stage_kind_q[StageOut] == KindFrameEnd),
      .item_skip_i     (item_valid && stage_kind_q[StageOut] == KindSkip),
      .item_i          (out_tri),
      .item_bins_i     (out_bins),
      .take_o          (take),
      .ring_we_i       (ring_we),
      .ring_waddr_i    (ring_waddr),
      .ring_wdata_i    (b2_data_q),
      .ring_commit_i   (ring_commit),
      .bank_free_i     (bank_free_i),
      .pass_open_o     (pass_open_o),
      .pass_close_o    (pass_close_o),
      .pass_bank_o     (pass_bank_o),
      .pass_o          (pass_o),
      .tri_valid_o     (tri_valid_o),
      .tri_ready_i     (tri_ready_i),
      .tri_o           (tri_o),
      .unlisted_valid_i(unlisted_valid_i),
      .unlisted_i      (unlisted_i),
      .resolved_i      (resolved_i),
      .resolved_alloc_i(resolved_alloc_i),
      .wr_valid_o      (wr_valid_o),
      .wr_ready_i      (wr_ready_i),
      .wr_o            (wr_o),
      .pass_end_o      (pass_end),
      .overflow_o      (overflow),
      .busy_o          (pass_busy)
  );

  // EVENTS
  car_bin_front_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.tri_in      <= adv & tri_good;
      events_q.token_in    <= adv & is_token;
      events_q.rejected    <= adv & tri_good & (tri_invalid | tri_guard);
      events_q.err_invalid <= adv & tri_good & tri_invalid;
      events_q.err_guard   <= adv & tri_good & ~tri_invalid & tri_guard;
      events_q.malformed   <= adv & malformed;
      events_q.culled      <= adv & stage_tri[StageCull] & cull;
      events_q.pass_end    <= pass_end;
      events_q.overflow    <= overflow;
      events_q.frame_end   <= adv & is_frame_end;
    end
  end

  assign events_o = events_q;

  assign busy_o = skid_held
                | b0_valid_q
                | b1_valid_q
                | b2_valid_q
                | pkt_open
                | (|stage_valid_q)
                | frame_end_wait_q
                | pass_busy
                | (|events_q);

  // ASSERTIONS
  `CAR_ASSERT_INIT(ring_depth_a, RingDepth >= RingWords + CarBinRecBeats)
  `CAR_ASSERT_INIT(corner_fits_adder_a, CarBinEdgeW <= CarSegAddW)
  `CAR_ASSERT(frame_copy_drained_a, accept && frame_start_q |->
              !(|stage_valid_q) && !b0_valid_q && !b1_valid_q && !b2_valid_q && !skid_held)
  `CAR_ASSERT(config_ok_at_copy_a, accept && frame_start_q |-> cfg_ok_i)
  `CAR_ASSERT(edge_pairs_apart_a, !(stage_tri[0] && stage_tri[1]) && !(stage_tri[2] && stage_tri[3]) &&
                                 !(stage_tri[4] && stage_tri[5]))
  `CAR_ASSERT(tile_x_matches_box_a, stage_tri[StageEdge] |->
              int'(tiles.x0) * 8 == int'(grid_q.x0) + (int'(late_box.geom.bx0) << grid_q.log2_bw)
                                    - int'(late_box.dx))
  `CAR_ASSERT(tile_y_matches_box_a, stage_tri[StageEdge] |->
              int'(tiles.y0) * 8 == int'(grid_q.y0) + (int'(late_box.geom.by0) << grid_q.log2_bh)
                                    - int'(late_box.dy))
  `CAR_ASSERT(bin_box_in_grid_a, stage_tri[StageCull] && !box_empty |->
              late_box.geom.bx1 <= grid_q.bins_x1 && late_box.geom.by1 <= grid_q.bins_y1 &&
              late_box.geom.bx0 <= late_box.geom.bx1 && late_box.geom.by0 <= late_box.geom.by1)
  `CAR_ASSERT_KNOWN(ready_known_a, s_axis_tready_o)
  `CAR_ASSERT_KNOWN(events_known_a, events_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)
  `CAR_ASSERT(parse_known_a, b2_valid_q |-> !$isunknown({b2_token_q, b2_frame_end_q, b2_last_q}))
  `CAR_ASSERT(item_known_a, item_valid |-> !$isunknown(stage_kind_q[StageOut]))
  `CAR_COVER(malformed_seen_c, adv && malformed)
  `CAR_COVER(frame_end_in_packet_c, adv && is_frame_end && pkt_open)
  `CAR_COVER(input_refused_c, s_axis_tvalid_i && !s_axis_tready_o)
  `CAR_COVER(config_wait_c, s_axis_tvalid_i && !skid_held && frame_start_q && !cfg_ok_i)
  `CAR_COVER(off_grid_cull_c, stage_tri[StageCull] && box_empty && !area_zero)

endmodule
