// Quad buffer, quad-origin arithmetic, last-quad hold and output register of the fine rasterizer.
module car_fine_pack
  import car_pkg::*;
  import car_coarse_pkg::car_wide_t;
  import car_coarse_pkg::car_wide_csa_t;
  import car_coarse_pkg::car_wide_csa;
  import car_coarse_pkg::car_wide_sum;
  import car_fine_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            group_valid_i,
    input  logic            group_keep_i,
    output logic            group_ready_o,
    input  car_fine_group_t group_i,
    output logic            quad_valid_o,
    input  logic            quad_ready_i,
    output car_quad_t       quad_o,
    output logic            busy_o
);

  `include "car_assert.svh"

  // GROUP BUFFER
  logic                  main_valid_q;
  logic            [3:0] main_pending_q;
  // The pending field of main_q is unused because main_pending_q holds it with a reset.
  /* verilator lint_off UNUSEDSIGNAL */
  car_fine_group_t       main_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  next_valid_q;
  car_fine_group_t       next_q;

  // EMIT STAGE
  logic                  emit_valid_q;
  car_fine_emit_t        emit_q;
  car_fine_emit_t        emit;

  // HOLD
  logic                  hold_valid_q;
  logic                  hold_done_q;  // known to close its primitive, or not a quad
  car_quad_t             hold_q;
  car_quad_t             hold_d;
  car_quad_t             push_item;

  // OUTPUT REGISTER AND SKID
  logic                  out_valid_q;
  car_quad_t             out_q;
  logic                  skid_valid_q;
  car_quad_t             skid_q;

  // CONTROL
  logic                  back_en;
  logic                  is_quads;
  logic            [1:0] pick;
  logic            [3:0] rest;
  logic                  last_pop;
  logic                  pop;
  logic                  main_free;
  logic                  take;
  logic            [1:0] qx;
  logic            [1:0] qy;
  logic                  x_quad;
  logic                  open;
  logic                  absorb;
  logic                  hold_out;
  logic                  push;
  logic                  out_ready;

  // Everything behind the group buffer moves together while the output skid is empty.
  assign back_en       = !skid_valid_q;

  // GROUP BUFFER CONTROL
  assign is_quads      = (main_q.kind == CarItemPrim) && (main_pending_q != '0);
  assign pick          = car_fine_first4(main_pending_q);
  assign rest          = main_pending_q & ~(4'b0001 << pick);
  assign last_pop      = !is_quads || (rest == '0);
  assign pop           = main_valid_q && back_en;
  assign main_free     = !main_valid_q || (pop && last_pop);
  assign group_ready_o = !next_valid_q;
  assign take          = group_valid_i && group_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q   <= 1'b0;
      main_pending_q <= '0;
      next_valid_q   <= 1'b0;
    end else if (main_free) begin
      main_valid_q   <= next_valid_q || (take && group_keep_i);
      main_pending_q <= next_valid_q ? next_q.pending : group_i.pending;
      next_valid_q   <= 1'b0;
    end else begin
      if (pop) begin
        main_pending_q <= rest;
      end
      if (take) begin
        next_valid_q <= group_keep_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      main_q <= next_valid_q ? next_q : group_i;
    end
    if (!main_free && take) begin
      next_q <= group_i;
    end
  end

  // QUAD ORIGIN VALUES
  // A 1x block starts on an even quad, so the quad inside it is an OR.
  assign qx = main_q.pos.x | {1'b0, pick[0]};
  assign qy = main_q.pos.y | {1'b0, pick[1]};

  always_comb begin
    logic [CarTests-1:0] coverage;

    emit           = '0;
    emit.kind      = main_q.kind;
    emit.close     = (main_q.kind == CarItemPrim) && !is_quads;
    emit.prim_last = is_quads && main_q.prim_end && (rest == '0);
    emit.slot      = main_q.ctx.slot;
    emit.nuv       = main_q.ctx.nuv;
    emit.quad_x    = {main_q.ctx.tile_x, qx};
    emit.quad_y    = {main_q.ctx.tile_y, qy};
    coverage       = main_q.coverage[pick];
    emit.coverage  = coverage;

    // Evaluation position
    for (int p = 0; p < CarPixels; p++) begin
      logic [CarSamples-1:0] samples;
      samples = coverage[4*p+:CarSamples];
      if (main_q.ctx.msaa4x && (samples != '0) && (samples != '1)) begin
        emit.eval[p] = main_q.ctx.pattern[car_fine_first4(samples)];
      end else begin
        emit.eval[p] = CarPixelCenter;
      end
    end

    for (int i = 0; i < 3; i++) begin
      car_wide_t           alpha9;
      car_wide_t           beta9;
      car_ahat_t           walpha9;
      car_ahat_t           wbeta9;
      car_ahat_t     [4:0] term;
      car_ahat_t           s1;
      car_ahat_t           c1;
      car_ahat_t           s2;
      car_ahat_t           c2;
      car_ahat_t           s3;
      car_ahat_t           c3;
      car_wide_csa_t       e_first;
      car_wide_csa_t       e_second;
      car_wide_csa_t       e_third;

      // Edge value
      alpha9 = car_wide_t'(main_q.ctx.alpha[i]) <<< 9;
      beta9 = car_wide_t'(main_q.ctx.beta[i]) <<< 9;
      e_first = car_wide_csa(car_wide_t'(main_q.ctx.e[i]), qx[0] ? alpha9 : '0,
                             qx[1] ? (alpha9 <<< 1) : '0);
      e_second = car_wide_csa(e_first.sum, e_first.carry, qy[0] ? beta9 : '0);
      e_third = car_wide_csa(e_second.sum, e_second.carry, qy[1] ? (beta9 <<< 1) : '0);
      emit.e_sum[i] = car_edge_t'(e_third.sum);
      emit.e_carry[i] = car_edge_t'(e_third.carry);

      // A-hat
      // Items other than quads get zero terms here, so that the hold stage needs no gate after its
      // add.
      walpha9 = car_ahat_t'($signed(main_q.ctx.walpha[i])) <<< 9;
      wbeta9 = car_ahat_t'($signed(main_q.ctx.wbeta[i])) <<< 9;
      term[0] = is_quads ? main_q.ctx.ahat[i] : '0;
      term[1] = (is_quads && qx[0]) ? walpha9 : '0;
      term[2] = (is_quads && qx[1]) ? (walpha9 <<< 1) : '0;
      term[3] = (is_quads && qy[0]) ? wbeta9 : '0;
      term[4] = (is_quads && qy[1]) ? (wbeta9 <<< 1) : '0;
      s1 = term[0] ^ term[1] ^ term[2];
      c1 = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) <<< 1;
      s2 = s1 ^ c1 ^ term[3];
      c2 = ((s1 & c1) | (s1 & term[3]) | (c1 & term[3])) <<< 1;
      s3 = s2 ^ c2 ^ term[4];
      c3 = ((s2 & c2) | (s2 & term[4]) | (c2 & term[4])) <<< 1;
      emit.ahat_sum[i] = s3;
      emit.ahat_carry[i] = c3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
    end else if (back_en) begin
      emit_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      emit_q <= emit;
    end
  end

  // LAST-QUAD HOLD
  // A quad waits here until the next item shows whether it closes its primitive.
  assign x_quad   = (emit_q.kind == CarItemPrim) && !emit_q.close;
  assign open     = hold_valid_q && !hold_done_q;
  assign absorb   = emit_valid_q && emit_q.close && open;
  assign hold_out = hold_valid_q && (hold_done_q || emit_valid_q);
  assign push     = back_en && hold_out;

  always_comb begin
    push_item      = hold_q;
    push_item.last = (hold_q.kind == CarItemPrim) && (hold_done_q || absorb);
  end

  always_comb begin
    hold_d      = '0;
    hold_d.kind = emit_q.close ? CarItemEnd : emit_q.kind;
    if (emit_q.kind != CarItemToken) begin
      hold_d.slot = emit_q.slot;
    end
    if (x_quad) begin
      hold_d.nuv      = emit_q.nuv;
      hold_d.quad_x   = emit_q.quad_x;
      hold_d.quad_y   = emit_q.quad_y;
      hold_d.coverage = emit_q.coverage;
      hold_d.eval     = emit_q.eval;
      for (int i = 0; i < 3; i++) begin
        hold_d.e[i] = car_edge_t
            '(car_wide_sum(car_wide_t'(emit_q.e_sum[i]), car_wide_t'(emit_q.e_carry[i]), 1'b0));
      end
    end
    for (int i = 0; i < 3; i++) begin
      car_wide_t                    low;
      logic      [CarFineHighW-1:0] high_base;
      logic      [CarFineHighW-1:0] high_next;
      low = car_wide_sum(
        car_wide_t'(emit_q.ahat_sum[i][CarFineLowW-1:0]),
        car_wide_t'(emit_q.ahat_carry[i][CarFineLowW-1:0]),
        1'b0
      );
      high_base = CarFineHighW'(car_wide_sum(
        car_wide_t'(emit_q.ahat_sum[i][CarAhatW-1:CarFineLowW]),
        car_wide_t'(emit_q.ahat_carry[i][CarAhatW-1:CarFineLowW]),
        1'b0
      ));
      high_next = CarFineHighW'(car_wide_sum(
        car_wide_t'(emit_q.ahat_sum[i][CarAhatW-1:CarFineLowW]),
        car_wide_t'(emit_q.ahat_carry[i][CarAhatW-1:CarFineLowW]),
        1'b1
      ));
      hold_d.ahat[i] = {low[CarFineLowW] ? high_next : high_base, low[CarFineLowW-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_done_q  <= 1'b0;
    end else if (back_en) begin
      if (emit_valid_q && !absorb) begin
        hold_valid_q <= 1'b1;
        hold_done_q  <= !x_quad || emit_q.prim_last;
      end else if (absorb || hold_out) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_en && emit_valid_q && !absorb) begin
      hold_q <= hold_d;
    end
  end

  // OUTPUT REGISTER
  assign out_ready = !out_valid_q || quad_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      skid_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q  <= skid_valid_q || push;
      out_q        <= skid_valid_q ? skid_q : push_item;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_ready && push) begin
      skid_q <= push_item;
    end
  end

  assign quad_valid_o = out_valid_q;
  assign quad_o = out_q;
  assign busy_o       = main_valid_q | next_valid_q | emit_valid_q | hold_valid_q | out_valid_q |
                        skid_valid_q;

  // CHECKS
`ifndef SYNTHESIS
  logic      out_open_q;
  car_slot_t out_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_slot_q <= '0;
    end else if (quad_valid_o && quad_ready_i && (quad_o.kind == CarItemPrim)) begin
      out_open_q <= !quad_o.last;
      out_slot_q <= quad_o.slot;
    end
  end

  `CAR_ASSERT(out_hold_a, quad_valid_o && !quad_ready_i |=> quad_valid_o && $stable(quad_o))
  `CAR_ASSERT(out_known_a, quad_valid_o |-> !$isunknown(quad_o))
  `CAR_ASSERT(out_coverage_a, quad_valid_o && quad_o.kind == CarItemPrim |-> quad_o.coverage != '0)
  `CAR_ASSERT(out_marker_last_a, quad_valid_o && quad_o.kind != CarItemPrim |-> !quad_o.last)
  `CAR_ASSERT(out_marker_closed_a,
              quad_valid_o && quad_ready_i && quad_o.kind != CarItemPrim |-> !out_open_q)
  `CAR_ASSERT(
      out_same_prim_a,
      quad_valid_o && quad_ready_i && quad_o.kind == CarItemPrim && out_open_q |-> quad_o.slot == out_slot_q)
  `CAR_ASSERT(skid_free_a, push |-> !skid_valid_q)
  `CAR_ASSERT(next_free_a, take |-> !next_valid_q)
  `CAR_ASSERT(one_quad_a, pop && is_quads |-> main_q.coverage[pick] != '0 && $countones
                          (main_pending_q) == $countones(rest) + 1)
  `CAR_ASSERT(close_at_end_a, pop && !is_quads && main_q.kind == CarItemPrim |-> main_q.prim_end)
  `CAR_ASSERT(open_then_same_a,
              emit_valid_q && open |-> emit_q.slot == hold_q.slot && (emit_q.close || x_quad))
  `CAR_COVER(absorb_c, back_en && absorb)
  `CAR_COVER(end_from_close_c, back_en && emit_valid_q && emit_q.close && !open)
  `CAR_COVER(skid_used_c, skid_valid_q)
`endif

endmodule
