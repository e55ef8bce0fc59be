// Binner front end: packet parsing, snapping, culling, bin box and first-bin edge values.
module car_bin_front
  import car_pkg::*;
  import car_bin_pkg::*;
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
  localparam int unsigned StageProduct = EdgeStages;
  localparam int unsigned StageSum = EdgeStages + 1;
  localparam int unsigned StageOut = Stages - 1;
  localparam int unsigned ClipW = 17;
  localparam int unsigned BoxW = CarFixW - CarSubpixBits;
  localparam int unsigned RelW = CarBinSizeW;  // pixel offset into the grid
  localparam int unsigned OffW = CarSubpixBits + 1;  // bin corner less tile origin, -255 to 7
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned BeatIndexW = 2;

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic signed [BoxW-1:0] box_coord_t;
  typedef logic signed [OffW-1:0] off_t;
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

  // Token fields that rejection and culling read
  typedef struct packed {
    logic [1:0] nuv;
    logic       front_ccw;
    car_cull_e  cull;
  } draw_t;

  // Bin box of one triangle
  typedef struct packed {
    car_prim_id_t   prim_id;
    car_bin_coord_t bx0;
    car_bin_coord_t by0;
    car_bin_coord_t bx1;
    car_bin_coord_t by1;
    car_bin_num_t   box_bins;
  } bin_geom_t;

  // With the draw state and the offsets of the bin corner from the first tile
  typedef struct packed {
    bin_geom_t geom;
    draw_t     draw;
    off_t      dx;
    off_t      dy;
  } bin_box_t;

  function automatic draw_t make_draw(logic [1:0] uv_sets, logic front_ccw, car_cull_e cull);
    draw_t draw;
    draw.nuv       = (uv_sets > UvSetsMax) ? UvSetsMax : uv_sets;
    draw.front_ccw = front_ccw;
    draw.cull      = (cull == CarCullRsvd) ? CarCullNone : cull;
    return draw;
  endfunction

  function automatic box_coord_t min3(box_coord_t a, box_coord_t b, box_coord_t c);
    box_coord_t low;
    low = (a < b) ? a : b;
    return (c < low) ? c : low;
  endfunction

  function automatic box_coord_t max3(box_coord_t a, box_coord_t b, box_coord_t c);
    box_coord_t high;
    high = (a > b) ? a : b;
    return (c > high) ? c : high;
  endfunction

  logic adv;  // the whole pipeline moves on
  logic ring_stall;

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
  beat_t skid_q;
  beat_t b0_q;
  logic  skid_valid_q;
  logic  skid_valid_d;
  logic  ready_q;  // low in reset and in the first cycle after it
  logic  b0_valid_q;
  logic  accept;
  logic  in_ready;

  assign in_ready        = ready_q && !frame_end_wait_q && (cfg_ok_i || !frame_start_q);
  assign s_axis_tready_o = in_ready;
  assign accept          = s_axis_tvalid_i && in_ready;

  assign in_beat = '{
          data: s_axis_tdata_i,
          token: s_axis_tuser_i[CarBinUserToken],
          frame_end: s_axis_tuser_i[CarBinUserFrameEnd],
          last: s_axis_tlast_i
      };

  assign skid_valid_d = adv ? 1'b0 : (skid_valid_q | accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q     <= 1'b0;
      ready_q          <= 1'b0;
      b0_valid_q       <= 1'b0;
      frame_start_q    <= 1'b1;
      frame_end_wait_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= ~skid_valid_d;
      if (adv) begin
        b0_valid_q <= skid_valid_q | accept;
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
    if (!adv && accept) begin
      skid_q <= in_beat;
    end
    if (adv && (skid_valid_q || accept)) begin
      b0_q <= skid_valid_q ? skid_q : in_beat;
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
  draw_t        draw_q;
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
  // triangle is kept. A token joins at once.
  logic             ring_we;
  logic [RingW-1:0] ring_waddr;
  logic [RingW-1:0] ring_wptr_q;
  logic [1:0]       ring_commit;
  logic             ring_space;

  assign ring_we     = adv && (is_token || (is_vertex && !pkt_damaged));
  assign ring_waddr  = ring_wptr_q + (is_token ? RingW'(0) : RingW'(pkt_index));
  assign ring_commit = !adv ? 2'd0 : is_token ? 2'd1 : tri_keep ? 2'(CarBinRecBeats) : 2'd0;
  assign ring_stall  = (is_token || is_vertex) && !ring_space;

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
  // The same pixel box and clip as the edge setup, kept here at full pixel resolution, since
  // the bin box and the offset of the bin corner from the first tile need the low bits.
  car_fix_t [2:0] entry_x;
  car_fix_t [2:0] entry_y;
  box_coord_t     box_x0_q;
  box_coord_t     box_x1_q;
  box_coord_t     box_y0_q;
  box_coord_t     box_y1_q;
  car_prim_id_t   entry_prim_q;
  draw_t          entry_draw_q;

  assign entry_x = {b2_x_q, held_q[1].x, held_q[0].x};
  assign entry_y = {b2_y_q, held_q[1].y, held_q[0].y};

  always_ff @(posedge clk_i) begin
    if (adv && tri_keep) begin
      box_x0_q     <= min3(box_coord_t'(entry_x[0] >>> CarSubpixBits),
                           box_coord_t'(entry_x[1] >>> CarSubpixBits),
                           box_coord_t'(entry_x[2] >>> CarSubpixBits));
      box_x1_q     <= max3(box_coord_t'(entry_x[0] >>> CarSubpixBits),
                           box_coord_t'(entry_x[1] >>> CarSubpixBits),
                           box_coord_t'(entry_x[2] >>> CarSubpixBits));
      box_y0_q     <= min3(box_coord_t'(entry_y[0] >>> CarSubpixBits),
                           box_coord_t'(entry_y[1] >>> CarSubpixBits),
                           box_coord_t'(entry_y[2] >>> CarSubpixBits));
      box_y1_q     <= max3(box_coord_t'(entry_y[0] >>> CarSubpixBits),
                           box_coord_t'(entry_y[1] >>> CarSubpixBits),
                           box_coord_t'(entry_y[2] >>> CarSubpixBits));
      entry_prim_q <= first_id;
      entry_draw_q <= draw_q;
    end
  end

  // Grid as a clip rectangle
  clip_t grid_x0;
  clip_t grid_y0;
  clip_t grid_x1;
  clip_t grid_y1;

  assign grid_x0 = clip_t'(grid_q.x0);
  assign grid_y0 = clip_t'(grid_q.y0);
  assign grid_x1 = grid_x1_q;
  assign grid_y1 = grid_y1_q;

  // Stage 0: offsets of the clipped box into the grid
  logic [RelW-1:0] rel_x0_q;
  logic [RelW-1:0] rel_x1_q;
  logic [RelW-1:0] rel_y0_q;
  logic [RelW-1:0] rel_y1_q;
  logic [2:0]      tile_off_x_q;  // clipped left pixel within its 8-pixel tile
  logic [2:0]      tile_off_y_q;

  always_ff @(posedge clk_i) begin
    if (adv && stage_tri[0]) begin
      clip_t inter_x0;
      clip_t inter_x1;
      clip_t inter_y0;
      clip_t inter_y1;
      inter_x0     = (clip_t'(box_x0_q) > grid_x0) ? clip_t'(box_x0_q) : grid_x0;
      inter_x1     = (clip_t'(box_x1_q) < grid_x1) ? clip_t'(box_x1_q) : grid_x1;
      inter_y0     = (clip_t'(box_y0_q) > grid_y0) ? clip_t'(box_y0_q) : grid_y0;
      inter_y1     = (clip_t'(box_y1_q) < grid_y1) ? clip_t'(box_y1_q) : grid_y1;
      rel_x0_q     <= RelW'(inter_x0 - grid_x0);
      rel_x1_q     <= RelW'(inter_x1 - grid_x0);
      rel_y0_q     <= RelW'(inter_y0 - grid_y0);
      rel_y1_q     <= RelW'(inter_y1 - grid_y0);
      tile_off_x_q <= inter_x0[2:0];
      tile_off_y_q <= inter_y0[2:0];
    end
  end

  // Stage 1: bin box and the bin corner less the tile origin, in pixels
  car_bin_coord_t bx0_q;
  car_bin_coord_t bx1_q;
  car_bin_coord_t by0_q;
  car_bin_coord_t by1_q;
  off_t           dx_q;
  off_t           dy_q;

  always_ff @(posedge clk_i) begin
    if (adv && stage_tri[1]) begin
      logic [RelW-1:0] mask_x;
      logic [RelW-1:0] mask_y;
      mask_x = ~({RelW{1'b1}} << grid_q.log2_bw);
      mask_y = ~({RelW{1'b1}} << grid_q.log2_bh);
      bx0_q  <= car_bin_coord_t'(rel_x0_q >> grid_q.log2_bw);
      bx1_q  <= car_bin_coord_t'(rel_x1_q >> grid_q.log2_bw);
      by0_q  <= car_bin_coord_t'(rel_y0_q >> grid_q.log2_bh);
      by1_q  <= car_bin_coord_t'(rel_y1_q >> grid_q.log2_bh);
      dx_q   <= off_t'({1'b0, tile_off_x_q}) - off_t'(rel_x0_q & mask_x);
      dy_q   <= off_t'({1'b0, tile_off_y_q}) - off_t'(rel_y0_q & mask_y);
    end
  end

  // Stage 2: bin count. Group registers then hold the box for three stages each.
  bin_box_t mid_q;  // stages 3 to 5
  bin_box_t late_q;  // stages 6 to 8

  always_ff @(posedge clk_i) begin
    if (adv && stage_tri[2]) begin
      car_bin_num_t width;
      car_bin_num_t height;
      width  = car_bin_num_t'(bx1_q) - car_bin_num_t'(bx0_q) + 1'b1;
      height = car_bin_num_t'(by1_q) - car_bin_num_t'(by0_q) + 1'b1;
      mid_q.geom.prim_id  <= entry_prim_q;
      mid_q.geom.bx0      <= bx0_q;
      mid_q.geom.bx1      <= bx1_q;
      mid_q.geom.by0      <= by0_q;
      mid_q.geom.by1      <= by1_q;
      mid_q.geom.box_bins <= width * height;
      mid_q.draw          <= entry_draw_q;
      mid_q.dx            <= dx_q;
      mid_q.dy            <= dy_q;
    end
    if (adv && stage_tri[5]) begin
      late_q <= mid_q;
    end
  end

  // EDGE ARITHMETIC
  logic                area_zero;
  logic                area_neg;
  logic                box_empty;
  car_ab_t       [2:0] alpha;
  car_ab_t       [2:0] beta;
  car_edge_t     [2:0] tile_e;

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
      .clip_x1_i  (grid_x1),
      .clip_y0_i  (grid_y0),
      .clip_y1_i  (grid_y1),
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

  assign front_facing = late_q.draw.front_ccw ? area_neg : ~area_neg;
  assign cull = area_zero
              | box_empty
              | ((late_q.draw.cull == CarCullFront) & front_facing)
              | ((late_q.draw.cull == CarCullBack) & ~front_facing);

  // BIN CORNER VALUES
  // E at the tile origin plus alpha 256 dx + beta 256 dy gives E at the top-left subpixel of
  // the first bin. Stage 8 reduces E and one row per offset bit to two rows, and stage 9 adds
  // them in segments.
  localparam int unsigned OffBits = OffW - 1;  // magnitude bits of an offset
  localparam int unsigned CornerRows = 2 * OffW + 2;

  typedef logic [CarBinEdgeW-1:0] wide_t;

  car_ab_t      [2:0] s8_alpha_q;
  car_ab_t      [2:0] s8_beta_q;
  car_edge_t    [2:0] s8_e_q;
  bin_geom_t          s8_geom_q;
  off_t               s8_dx_q;
  off_t               s8_dy_q;
  car_ab_t      [2:0] s9_alpha_q;
  car_ab_t      [2:0] s9_beta_q;
  wide_t        [2:0] s9_sum_q;
  wide_t        [2:0] s9_carry_q;
  bin_geom_t          s9_geom_q;
  car_bin_tri_t       out_tri_q;
  car_bin_num_t       out_bins_q;

  // A negative offset bit adds ~alpha shifted, plus one at the shift
  logic [2:0][CornerRows-1:0][CarBinEdgeW-1:0] corner_rows;
  wide_t [2:0] corner_sum;
  wide_t [2:0] corner_carry;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      wide_t alpha_wide;
      wide_t beta_wide;
      alpha_wide = wide_t'(signed'(s8_alpha_q[i]));
      beta_wide  = wide_t'(signed'(s8_beta_q[i]));
      for (int k = 0; k < OffBits; k++) begin
        corner_rows[i][k]      = s8_dx_q[k] ? alpha_wide << (CarSubpixBits + k) : '0;
        corner_rows[i][OffW+k] = s8_dy_q[k] ? beta_wide << (CarSubpixBits + k) : '0;
      end
      corner_rows[i][OffBits] = s8_dx_q[OffBits] ?
                                (~alpha_wide) << (CarSubpixBits + OffBits) : '0;
      corner_rows[i][OffW+OffBits] = s8_dy_q[OffBits] ?
                                     (~beta_wide) << (CarSubpixBits + OffBits) : '0;
      corner_rows[i][2*OffW] = (wide_t'(s8_dx_q[OffBits]) + wide_t'(s8_dy_q[OffBits]))
                             << (CarSubpixBits + OffBits);
      corner_rows[i][2*OffW+1] = wide_t'(signed'(s8_e_q[i]));
    end
  end

  for (genvar i = 0; i < 3; i++) begin : g_corner
    car_setup_weight_csa #(
        .Rows (CornerRows),
        .Width(CarBinEdgeW)
    ) u_corner_csa (
        .rows_i (corner_rows[i]),
        .sum_o  (corner_sum[i]),
        .carry_o(corner_carry[i])
    );
  end

  always_ff @(posedge clk_i) begin
    if (adv && stage_tri[StageEdge]) begin
      s8_alpha_q <= alpha;
      s8_beta_q  <= beta;
      s8_e_q     <= tile_e;
      s8_geom_q  <= late_q.geom;
      s8_dx_q    <= late_q.dx;
      s8_dy_q    <= late_q.dy;
    end
    if (adv && stage_tri[StageProduct]) begin
      s9_alpha_q <= s8_alpha_q;
      s9_beta_q  <= s8_beta_q;
      s9_sum_q   <= corner_sum;
      s9_carry_q <= corner_carry;
      s9_geom_q  <= s8_geom_q;
    end
    if (adv && stage_tri[StageSum]) begin
      out_tri_q         <= '0;
      out_tri_q.prim_id <= s9_geom_q.prim_id;
      out_tri_q.alpha   <= s9_alpha_q;
      out_tri_q.beta    <= s9_beta_q;
      out_tri_q.bx0     <= s9_geom_q.bx0;
      out_tri_q.by0     <= s9_geom_q.by0;
      out_tri_q.bx1     <= s9_geom_q.bx1;
      out_tri_q.by1     <= s9_geom_q.by1;
      for (int i = 0; i < 3; i++) begin
        out_tri_q.e[i] <= car_bin_edge_t'(car_segment_add(CarSegAddW'(s9_sum_q[i]),
                                                          CarSegAddW'(s9_carry_q[i])));
      end
      out_bins_q <= s9_geom_q.box_bins;
    end
  end

  // PASS CONTROL
  logic item_valid;
  logic take;
  logic pass_end;
  logic overflow;
  logic pass_busy;

  assign item_valid      = stage_valid_q[StageOut];
  assign adv             = (!item_valid && !ring_stall) || take;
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
      .item_i          (out_tri_q),
      .item_bins_i     (out_bins_q),
      .stall_i         (ring_stall),
      .take_o          (take),
      .ring_we_i       (ring_we),
      .ring_waddr_i    (ring_waddr),
      .ring_wdata_i    (b2_data_q),
      .ring_commit_i   (ring_commit),
      .ring_space_o    (ring_space),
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

  assign busy_o = skid_valid_q
                | b0_valid_q
                | b1_valid_q
                | b2_valid_q
                | pkt_open
                | (|stage_valid_q)
                | frame_end_wait_q
                | pass_busy
                | (|events_q);

  // ASSERTIONS
  `CAR_ASSERT_INIT(ring_depth_a, RingDepth >= 16)
  `CAR_ASSERT_INIT(corner_fits_adder_a, CarBinEdgeW <= CarSegAddW)
  `CAR_ASSERT(skid_only_when_stalled_a, skid_valid_q |-> !$past(adv))
  // The sampled reset is checked too, because disable iff misses a reset that is released at
  // this edge after it fell between two edges.
  `CAR_ASSERT(ready_is_skid_free_a, rst_ni && $past(rst_ni) |-> (ready_q == !skid_valid_q))
  `CAR_ASSERT(frame_copy_drained_a, accept && frame_start_q |->
              !(|stage_valid_q) && !b0_valid_q && !b1_valid_q && !b2_valid_q && !skid_valid_q)
  `CAR_ASSERT(config_ok_at_copy_a, accept && frame_start_q |-> cfg_ok_i)
  `CAR_ASSERT(ring_write_only_when_moving_a, ring_we |-> !ring_stall)
  `CAR_ASSERT(edge_pairs_apart_a, !(stage_tri[0] && stage_tri[1]) && !(stage_tri[2] && stage_tri[3]) &&
                                 !(stage_tri[4] && stage_tri[5]))
  `CAR_ASSERT(tile_x_matches_box_a, stage_tri[StageEdge] |->
              int'(tiles.x0) * 8 == int'(grid_q.x0) + (int'(late_q.geom.bx0) << grid_q.log2_bw)
                                    - int'(late_q.dx))
  `CAR_ASSERT(tile_y_matches_box_a, stage_tri[StageEdge] |->
              int'(tiles.y0) * 8 == int'(grid_q.y0) + (int'(late_q.geom.by0) << grid_q.log2_bh)
                                    - int'(late_q.dy))
  `CAR_ASSERT(bin_box_in_grid_a, stage_tri[StageCull] && !box_empty |->
              late_q.geom.bx1 <= grid_q.bins_x1 && late_q.geom.by1 <= grid_q.bins_y1 &&
              late_q.geom.bx0 <= late_q.geom.bx1 && late_q.geom.by0 <= late_q.geom.by1)
  `CAR_ASSERT_KNOWN(ready_known_a, s_axis_tready_o)
  `CAR_ASSERT_KNOWN(events_known_a, events_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)
  `CAR_ASSERT(parse_known_a, b2_valid_q |-> !$isunknown({b2_token_q, b2_frame_end_q, b2_last_q}))
  `CAR_ASSERT(item_known_a, item_valid |-> !$isunknown(stage_kind_q[StageOut]))
  `CAR_COVER(malformed_seen_c, adv && malformed)
  `CAR_COVER(frame_end_in_packet_c, adv && is_frame_end && pkt_open)
  `CAR_COVER(input_refused_c, s_axis_tvalid_i && !s_axis_tready_o)
  `CAR_COVER(config_wait_c, s_axis_tvalid_i && ready_q && frame_start_q && !cfg_ok_i)
  `CAR_COVER(ring_full_c, ring_stall)
  `CAR_COVER(off_grid_cull_c, stage_tri[StageCull] && box_empty && !area_zero)

endmodule
