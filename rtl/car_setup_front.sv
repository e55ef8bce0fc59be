// Setup front end: beat checks, packet parsing, tokens, edge setup, culling and slot allocation.
module car_setup_front
  import car_pkg::*;
#(
    parameter int unsigned Slots = CarSlotsDefault
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 s_axis_tvalid_i,
    output logic                                 s_axis_tready_o,
    input  logic              [CarAxisDataW-1:0] s_axis_tdata_i,
    input  logic              [  CarInUserW-1:0] s_axis_tuser_i,
    input  logic                                 s_axis_tlast_i,
    input  car_state_regs_t                      regs_i,
    output logic                                 edge_valid_o,
    input  logic                                 edge_ready_i,
    output car_edge_rec_t                        edge_o,
    output logic                                 tok_push_o,
    output logic              [CarAxisDataW-1:0] tok_data_o,
    input  logic                                 tok_full_i,
    input  logic                                 slot_free_i,
    output car_setup_events_t                    events_o,
    output logic                                 busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Stages = 8;  // triangle stages after the parser
  localparam int unsigned ClipW = 17;  // signed pixel bounds, -1 marks an empty range
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned StageCull = 6;
  localparam int unsigned StageLast = Stages - 1;
  localparam int unsigned BeatIndexW = 2;

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic [BeatIndexW-1:0] beat_index_t;

  // Inclusive pixel bounds, empty when x0 > x1 or y0 > y1. Only the upper bounds can go
  // below zero.
  typedef struct packed {
    clip_t    y1;
    clip_t    x1;
    car_pix_t y0;
    car_pix_t x0;
  } clip_box_t;

  // Bin clip that is off, wider than any viewport, so the intersection leaves the clip as it is
  localparam clip_t PixMax = clip_t'((1 << CarPixW) - 1);
  localparam clip_box_t BinOff = '{y1: PixMax, x1: PixMax, y0: '0, x0: '0};

  localparam logic [1:0] UvSetsMax = 2'd2;

  // Draw state as held between tokens
  typedef struct packed {
    car_draw_t                    draw;
    clip_t                        y1;
    clip_t                        x1;
    car_pix_t                     y0;
    car_pix_t                     x0;
    car_offset_t [CarSamples-1:0] pattern;
    car_sbox_t                    sbox;  // box of the 4x pattern, used only in 4x
  } draw_info_t;

  typedef struct packed {
    logic [CarAxisDataW-1:0] data;
    logic                    token;
    logic                    last;
    car_state_regs_t         regs;
  } beat_t;

  typedef struct packed {
    logic                 guard;
    logic                 core_bad;
    logic [CarUvSets-1:0] set_bad;
  } checks_t;

  // A held vertex keeps the snapped x and y at their fixed-point width
  typedef struct packed {
    car_fp_t  v1;
    car_fp_t  u1;
    car_fp_t  v0;
    car_fp_t  u0;
    car_fp_t  w;
    car_fp_t  z;
    car_fix_t y;
    car_fix_t x;
    checks_t  checks;
  } held_vertex_t;

  // Everything a triangle carries past the edge arithmetic
  typedef struct packed {
    car_prim_id_t prim_id;
    draw_info_t info;
    car_fp_t [2:0] z;
    car_fp_t [2:0] w;
    car_fp_t [2:0] u0;
    car_fp_t [2:0] v0;
    car_fp_t [2:0] u1;
    car_fp_t [2:0] v1;
  } carry_t;

  // The same past the edge unit, which alone reads the clip below zero
  typedef struct packed {
    car_prim_id_t prim_id;
    car_draw_t draw;
    car_pix_box_t clip;
    car_offset_t [CarSamples-1:0] pattern;
    car_sbox_t sbox;
    car_fp_t [2:0] z;
    car_fp_t [2:0] w;
    car_fp_t [2:0] u0;
    car_fp_t [2:0] v0;
    car_fp_t [2:0] u1;
    car_fp_t [2:0] v1;
  } late_carry_t;

  function automatic draw_info_t make_draw(car_token_t token, car_state_regs_t regs);
    draw_info_t info;
    clip_t      x0;
    clip_t      y0;
    clip_t      scissor_x1;
    clip_t      scissor_y1;
    info.draw.tex        = token.tex;
    info.draw.nuv        = (token.uv_sets > UvSetsMax) ? UvSetsMax : token.uv_sets;
    info.draw.deriv_quad = token.deriv_quad;
    info.draw.front_ccw  = token.front_ccw;
    info.draw.cull       = (token.cull == CarCullRsvd) ? CarCullNone : token.cull;
    info.draw.msaa4x     = token.msaa4x;

    // Viewport, then scissor
    x0                   = clip_t'(regs.vp_x0);
    y0                   = clip_t'(regs.vp_y0);
    info.x1              = clip_t'(regs.vp_x0) + clip_t'(regs.vp_w) - clip_t'(1);
    info.y1              = clip_t'(regs.vp_y0) + clip_t'(regs.vp_h) - clip_t'(1);
    scissor_x1           = clip_t'(regs.sc_x1) - clip_t'(1);
    scissor_y1           = clip_t'(regs.sc_y1) - clip_t'(1);
    if (regs.sc_en) begin
      if (clip_t'(regs.sc_x0) > x0) x0 = clip_t'(regs.sc_x0);
      if (clip_t'(regs.sc_y0) > y0) y0 = clip_t'(regs.sc_y0);
      if (scissor_x1 < info.x1) info.x1 = scissor_x1;
      if (scissor_y1 < info.y1) info.y1 = scissor_y1;
    end
    info.x0 = car_pix_t'(x0);
    info.y0 = car_pix_t'(y0);

    // Sample box of the pattern. A bin token keeps the 4x mode of the token before it, so the
    // box is formed whatever the mode and the record picks the pixel center in 1x.
    info.pattern = regs.pattern;
    info.sbox.x0 = regs.pattern[0].x;
    info.sbox.x1 = regs.pattern[0].x;
    info.sbox.y0 = regs.pattern[0].y;
    info.sbox.y1 = regs.pattern[0].y;
    for (int s = 1; s < CarSamples; s++) begin
      if (regs.pattern[s].x < info.sbox.x0) info.sbox.x0 = regs.pattern[s].x;
      if (regs.pattern[s].x > info.sbox.x1) info.sbox.x1 = regs.pattern[s].x;
      if (regs.pattern[s].y < info.sbox.y0) info.sbox.y0 = regs.pattern[s].y;
      if (regs.pattern[s].y > info.sbox.y1) info.sbox.y1 = regs.pattern[s].y;
    end
    return info;
  endfunction

  function automatic clip_box_t make_bin(car_bin_token_t token);
    clip_box_t bin;
    bin.x0 = token.x0;
    bin.y0 = token.y0;
    bin.x1 = clip_t'(token.x1) - clip_t'(1);
    bin.y1 = clip_t'(token.y1) - clip_t'(1);
    return bin;
  endfunction

  function automatic clip_t max_clip(clip_t a, clip_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic clip_t min_clip(clip_t a, clip_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic car_pix_t max_pix(car_pix_t a, car_pix_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic late_carry_t narrow(carry_t carry);
    late_carry_t late;
    late.prim_id = carry.prim_id;
    late.draw = carry.info.draw;
    late.clip = '{
        y1: carry.info.y1[CarPixW-1:0],
        x1: carry.info.x1[CarPixW-1:0],
        y0: carry.info.y0,
        x0: carry.info.x0
    };
    late.pattern = carry.info.pattern;
    late.sbox = carry.info.sbox;
    late.z = carry.z;
    late.w = carry.w;
    late.u0 = carry.u0;
    late.v0 = carry.v0;
    late.u1 = carry.u1;
    late.v1 = carry.v1;
    return late;
  endfunction

  localparam draw_info_t DrawReset = make_draw(car_token_t'('0), CarStateRegsReset);

  logic  adv;  // the whole pipeline moves on

  // INPUT SKID
  beat_t in_beat;
  beat_t skid_beat;
  beat_t b0_q;
  logic  skid_valid;
  logic  skid_held;
  logic  b0_valid_q;

  // Register snapshot taken at the handshake
  assign in_beat = '{
          data: s_axis_tdata_i,
          token: s_axis_tuser_i[0],
          last: s_axis_tlast_i,
          regs: regs_i
      };

  car_skid #(
      .Width($bits(beat_t))
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s_axis_tvalid_i),
      .open_i (1'b1),
      .ready_o(s_axis_tready_o),
      .data_i (in_beat),
      .take_i (adv),
      .valid_o(skid_valid),
      .data_o (skid_beat),
      .held_o (skid_held)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q <= 1'b0;
    end else if (adv) begin
      b0_valid_q <= skid_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && skid_valid) begin
      b0_q <= skid_beat;
    end
  end

  // STAGE B1: UNPACK AND SNAP
  logic                                b1_valid_q;
  logic                                b1_token_q;
  logic                                b1_last_q;
  car_state_regs_t                     b1_regs_q;
  logic             [CarAxisDataW-1:0] b1_data;
  car_vertex_beat_t                    b1_vertex;
  checks_t                             b1_checks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b1_token_q <= 1'b0;
      b1_last_q  <= 1'b0;
    end else if (adv) begin
      b1_valid_q <= b0_valid_q;
      if (b0_valid_q) begin
        b1_token_q <= b0_q.token;
        b1_last_q  <= b0_q.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && b0_valid_q) begin
      b1_regs_q <= b0_q.regs;
    end
  end

  car_setup_vertex u_vertex (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (adv && b0_valid_q),
      .data_i    (b0_q.data),
      .check_i   (b1_valid_q && !b1_token_q),
      .data_o    (b1_data),
      .vertex_o  (b1_vertex),
      .guard_o   (b1_checks.guard),
      .core_bad_o(b1_checks.core_bad),
      .set_bad_o (b1_checks.set_bad)
  );

  // STAGE B2: PARSE
  logic                          b2_valid_q;
  logic                          b2_token_q;
  logic                          b2_last_q;
  logic       [CarAxisDataW-1:0] b2_data_q;  // token payload, or the vertex with x and y snapped
  checks_t                       b2_checks_q;
  draw_info_t                    b2_info_q;
  logic                          b2_bin_en_q;
  logic                          b2_bin_q;  // bin token
  clip_box_t                     b2_bin_clip_q;
  car_bin_token_t                b1_bin_token;

  assign b1_bin_token = car_bin_token_t'(b1_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
      b2_token_q <= 1'b0;
      b2_last_q  <= 1'b0;
    end else if (adv) begin
      b2_valid_q <= b1_valid_q;
      if (b1_valid_q) begin
        b2_token_q <= b1_token_q;
        b2_last_q  <= b1_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && b1_valid_q) begin
      b2_data_q     <= b1_token_q ? b1_data : b1_vertex;
      b2_checks_q   <= b1_checks;
      b2_info_q     <= make_draw(car_token_t'(b1_data), b1_regs_q);
      b2_bin_en_q   <= b1_regs_q.bin_en;
      b2_bin_q      <= b1_regs_q.bin_en && b1_bin_token.is_bin;
      b2_bin_clip_q <= make_bin(b1_bin_token);
    end
  end

  car_token_t       b2_token;
  car_vertex_beat_t b2_vertex;
  logic             is_token;
  logic             is_vertex;
  logic             tri_good;
  logic             tri_invalid;
  logic             tri_guard;
  logic             tri_keep;
  logic             malformed;

  logic             pkt_open;  // at least one vertex beat in the packet
  logic             hold;
  car_prim_id_t     first_id;
  draw_info_t       draw_q;
  draw_info_t       draw_next;
  clip_box_t        bin_q;  // bin clip, BinOff while off
  clip_box_t        bin_next;
  held_vertex_t     held_q                                                      [2];

  // The front end holds two vertices and keeps no beat ring, so it reads only the low bit of the
  // beat count and not the damaged flag.
  // verilator lint_off UNUSEDSIGNAL
  beat_index_t      pkt_index;
  logic             pkt_damaged;
  // verilator lint_on UNUSEDSIGNAL

  assign b2_token   = car_token_t'(b2_data_q);
  assign b2_vertex  = car_vertex_beat_t'(b2_data_q);
  assign is_token   = b2_valid_q & b2_token_q;
  assign is_vertex  = b2_valid_q & ~b2_token_q;

  // A bin token keeps the primitive ID counter.
  car_packet_parse u_packet (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adv_i      (adv),
      .vertex_i   (is_vertex),
      .break_i    (is_token),
      .last_i     (b2_last_q),
      .load_id_i  (!b2_bin_q),
      .prim_base_i(b2_token.prim_base),
      .index_o    (pkt_index),
      .open_o     (pkt_open),
      .damaged_o  (pkt_damaged),
      .hold_o     (hold),
      .first_id_o (first_id),
      .tri_good_o (tri_good),
      .malformed_o(malformed)
  );

  // Rejection under the uv sets of the draw in force
  always_comb begin
    checks_t all_checks;
    all_checks = held_q[0].checks | held_q[1].checks | b2_checks_q;
    tri_invalid = all_checks.core_bad
                | ((draw_q.draw.nuv != '0) & all_checks.set_bad[0])
                | ((draw_q.draw.nuv == UvSetsMax) & all_checks.set_bad[1]);
    tri_guard = all_checks.guard;
  end

  assign tri_keep = tri_good & ~tri_invalid & ~tri_guard;

  // Draw state of a token. The bin clip is applied here rather than in B1, because the token
  // just ahead can change it.
  always_comb begin
    if (!b2_bin_en_q) begin
      bin_next = BinOff;
    end else if (b2_bin_q) begin
      bin_next = b2_bin_clip_q;
    end else begin
      bin_next = bin_q;
    end

    draw_next    = b2_info_q;
    draw_next.x0 = max_pix(b2_info_q.x0, bin_next.x0);
    draw_next.y0 = max_pix(b2_info_q.y0, bin_next.y0);
    draw_next.x1 = min_clip(b2_info_q.x1, bin_next.x1);
    draw_next.y1 = min_clip(b2_info_q.y1, bin_next.y1);
    if (b2_bin_q) begin
      draw_next.draw = draw_q.draw;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_q <= DrawReset;
      bin_q  <= BinOff;
    end else if (adv && is_token) begin
      draw_q <= draw_next;
      bin_q  <= bin_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold) begin
      held_q[pkt_index[0]] <= '{
          v1: b2_vertex.v1,
          u1: b2_vertex.u1,
          v0: b2_vertex.v0,
          u0: b2_vertex.u0,
          w: b2_vertex.w,
          z: b2_vertex.z,
          y: car_fix_t'(b2_vertex.y),
          x: car_fix_t'(b2_vertex.x),
          checks: b2_checks_q
      };
    end
  end

  // TOKEN FIFO PUSH
  assign tok_push_o = adv & is_token;
  assign tok_data_o = b2_data_q;

  // TRIANGLE STAGES
  logic [Stages-1:0] stage_valid_q;
  logic [Stages-1:0] stage_token_q;
  logic [Stages-1:0] stage_tri;
  logic              cull;

  assign stage_tri = stage_valid_q & ~stage_token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_token_q <= '0;
    end else if (adv) begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], is_token | tri_keep};
      stage_token_q <= {stage_token_q[Stages-2:0], is_token};
      if (stage_tri[StageCull] && cull) begin
        stage_valid_q[StageCull+1] <= 1'b0;
      end
    end
  end

  // Group registers, each held for three stages, the closest spacing of two triangles
  car_fix_t    [2:0] entry_x;
  car_fix_t    [2:0] entry_y;
  carry_t            entry_q;
  late_carry_t       mid_q;
  late_carry_t       late_q;

  assign entry_x = {car_fix_t'(b2_vertex.x), held_q[1].x, held_q[0].x};
  assign entry_y = {car_fix_t'(b2_vertex.y), held_q[1].y, held_q[0].y};

  always_ff @(posedge clk_i) begin
    if (adv && tri_keep) begin
      entry_q.prim_id <= first_id;
      entry_q.info <= draw_q;
      entry_q.z <= {b2_vertex.z, held_q[1].z, held_q[0].z};
      entry_q.w <= {b2_vertex.w, held_q[1].w, held_q[0].w};
      entry_q.u0 <= {b2_vertex.u0, held_q[1].u0, held_q[0].u0};
      entry_q.v0 <= {b2_vertex.v0, held_q[1].v0, held_q[0].v0};
      entry_q.u1 <= {b2_vertex.u1, held_q[1].u1, held_q[0].u1};
      entry_q.v1 <= {b2_vertex.v1, held_q[1].v1, held_q[0].v1};
    end
    if (adv && stage_tri[2]) begin
      mid_q <= narrow(entry_q);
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
  car_gamma_t    [2:0] gamma;
  car_edge_t     [2:0] edge_value;
  car_edge_t           area2;
  logic          [2:0] top_left;
  car_tile_box_t       tiles;

  car_setup_edge #(
      .Stages(Stages),
      .ClipW (ClipW)
  ) u_edge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adv_i      (adv),
      .entry_i    (tri_keep),
      .stage_i    (stage_tri),
      .x_i        (entry_x),
      .y_i        (entry_y),
      .clip_x0_i  (clip_t'(entry_q.info.x0)),
      .clip_x1_i  (entry_q.info.x1),
      .clip_y0_i  (clip_t'(entry_q.info.y0)),
      .clip_y1_i  (entry_q.info.y1),
      .area_zero_o(area_zero),
      .area_neg_o (area_neg),
      .empty_o    (box_empty),
      .alpha_o    (alpha),
      .beta_o     (beta),
      .gamma_o    (gamma),
      .e_o        (edge_value),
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

  // SLOT RING
  logic                   slots_full;
  logic                   slot_take;
  logic      [CountW-1:0] slot_count_q;
  car_slot_t              slot_next_q;

  assign slots_full = slot_count_q == CountW'(Slots);
  assign slot_take  = adv & stage_tri[StageLast];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      slot_next_q  <= '0;
    end else begin
      slot_count_q <= slot_count_q + CountW'(slot_take) - CountW'(slot_free_i);
      if (slot_take) begin
        slot_next_q <= (slot_next_q == car_slot_t'(Slots - 1)) ? '0 : slot_next_q + 1'b1;
      end
    end
  end

  // STALL
  assign adv = ~(edge_valid_o & ~edge_ready_i)
             & ~(is_token & tok_full_i)
             & ~(stage_tri[StageLast] & slots_full);

  // OUTPUT REGISTER
  // The top bit of the item kind is zero for a triangle and a token, so it is not stored. The
  // kind is the first field of the record.
  localparam int unsigned RecordW = $bits(car_edge_rec_t);

  // verilator lint_off UNUSEDSIGNAL
  car_edge_rec_t               record;
  // verilator lint_on UNUSEDSIGNAL
  logic          [RecordW-2:0] edge_q;
  logic                        edge_valid_q;

  always_comb begin
    record = '0;
    if (stage_token_q[StageLast]) begin
      record.kind = CarItemToken;
    end else begin
      record.kind = CarItemPrim;
      record.slot = slot_next_q;
      record.prim_id = late_q.prim_id;
      record.front = front_facing;
      record.alpha = alpha;
      record.beta = beta;
      record.gamma = gamma;
      record.area2 = area2;
      record.e = edge_value;
      record.top_left = top_left;
      record.tiles = tiles;
      record.clip = late_q.clip;
      record.msaa4x = late_q.draw.msaa4x;
      record.pattern = late_q.pattern;
      record.sbox = late_q.draw.msaa4x ? late_q.sbox : '{
          y1: CarPixelCenter.y,
          y0: CarPixelCenter.y,
          x1: CarPixelCenter.x,
          x0: CarPixelCenter.x
      };
      record.draw = late_q.draw;
      record.z = late_q.z;
      record.w = late_q.w;
      record.u0 = late_q.u0;
      record.v0 = late_q.v0;
      record.u1 = late_q.u1;
      record.v1 = late_q.v1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
    end else if (adv) begin
      edge_valid_q <= stage_valid_q[StageLast];
    end else if (edge_ready_i) begin
      // Taken while a token or the slot ring holds the stages behind
      edge_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && stage_valid_q[StageLast]) begin
      edge_q <= record[RecordW-2:0];
    end
  end

  assign edge_valid_o = edge_valid_q;
  assign edge_o       = car_edge_rec_t'({1'b0, edge_q});

  // EVENTS
  car_setup_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.tri_in      <= adv & tri_good;
      events_q.rejected    <= adv & tri_good & (tri_invalid | tri_guard);
      events_q.err_invalid <= adv & tri_good & tri_invalid;
      events_q.err_guard   <= adv & tri_good & ~tri_invalid & tri_guard;
      events_q.malformed   <= adv & malformed;
      events_q.culled      <= adv & stage_tri[StageCull] & cull;
    end
  end

  assign events_o = events_q;

  assign busy_o = skid_held
                | b0_valid_q
                | b1_valid_q
                | b2_valid_q
                | pkt_open
                | (|stage_valid_q)
                | edge_valid_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(slots_in_range_a, (Slots >= 1) && (Slots <= (1 << CarSlotW)))
  `CAR_ASSERT(edge_hold_a, edge_valid_o && !edge_ready_i |=> edge_valid_o && $stable(edge_o))
  `CAR_ASSERT(slot_count_bound_a, slot_count_q <= CountW'(Slots))
  `CAR_ASSERT(slot_free_owed_a, slot_free_i |-> slot_count_q != '0)
  `CAR_ASSERT(slot_take_free_a, slot_take |-> !slots_full)
  `CAR_ASSERT(push_not_full_a, !(tok_push_o && tok_full_i))
  `CAR_ASSERT_KNOWN(edge_valid_known_a, edge_valid_o)
  `CAR_ASSERT_KNOWN(push_known_a, tok_push_o)
  `CAR_ASSERT_KNOWN(events_known_a, events_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)
  `CAR_ASSERT(edge_known_a, edge_valid_o |-> !$isunknown(edge_o))
  `CAR_ASSERT(push_data_known_a, tok_push_o |-> !$isunknown(tok_data_o))
  `CAR_ASSERT(parse_known_a, b2_valid_q |-> !$isunknown({b2_token_q, b2_last_q}))
  `CAR_ASSERT(bin_token_known_a, is_token |-> !$isunknown({b2_bin_en_q, b2_bin_q}))
  `CAR_ASSERT(bin_token_keeps_draw_a,
              adv && is_token && b2_bin_q |=> $stable(draw_q.draw))
  `CAR_ASSERT(clip_inside_bin_a, draw_q.x0 >= bin_q.x0 && draw_q.x1 <= bin_q.x1 &&
                                 draw_q.y0 >= bin_q.y0 && draw_q.y1 <= bin_q.y1)
  `CAR_ASSERT(bin_off_with_enable_a, adv && is_token && !b2_bin_en_q |=> bin_q == BinOff)
  `CAR_COVER(slot_stall_c, stage_tri[StageLast] && slots_full)
  `CAR_COVER(token_full_stall_c, is_token && tok_full_i)
  `CAR_COVER(malformed_seen_c, adv && malformed)
  `CAR_COVER(input_refused_c, s_axis_tvalid_i && !s_axis_tready_o)

endmodule
