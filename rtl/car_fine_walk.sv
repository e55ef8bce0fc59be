// Tile register, per-tile offset tables and step sequence of the fine rasterizer.
module car_fine_walk
  import car_pkg::*;
  import car_fine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tile_valid_i,
    output logic tile_ready_o,
    input car_tile_t tile_i,
    input car_fine_offset_sel_t [2:0] tile_col_sel_i,  // one copy per edge
    input car_fine_offset_sel_t [2:0] tile_row_sel_i,
    input car_ab_t [2:0] tile_alpha_i,  // for the products, valid on primitive tiles
    input car_ab_t [2:0] tile_beta_i,
    output logic step_valid_o,
    input logic step_ready_i,
    output car_fine_step_t step_o,
    output logic busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Quads = 16;
  localparam int unsigned TripleW = CarAbW + 2;  // three times alpha or beta
  localparam int unsigned QuadShift = 9;  // 512 subpixels a quad

  localparam car_fine_sum_t ESatLow = -(car_fine_sum_t'(1) <<< (CarFineClampW - 1));  // clamp of E
  localparam car_fine_sum_t ESatHigh = -ESatLow - car_fine_sum_t'(1);

  typedef logic signed [TripleW-1:0] triple_t;
  typedef logic signed [CarFineRowW-1:0] digit_row_t;

  // Coefficient times an offset from its radix-4 digits. The five digit rows are reduced to two
  // by full adders, and the two are added in two parts on either side of bit 17 whose carry is
  // left to the tile register, so no carry chain of a product is longer than 18 bits.
  function automatic car_fine_part_t offset_product(
      input car_ab_t coef, input car_fine_digit_t [CarFineDigits-1:0] digits);
    digit_row_t wide;
    car_fine_prod_t [CarFineDigits-1:0] rows;
    car_fine_prod_t sum;
    car_fine_prod_t carry;
    car_fine_part_t part;

    // Digit rows
    wide = digit_row_t'(coef);
    for (int j = 0; j < CarFineDigits; j++) begin
      digit_row_t row;
      for (int k = 0; k < CarFineRowW; k++) begin
        logic bit_twice;
        bit_twice = (k > 0) ? wide[k-1] : 1'b0;
        row[k] = ((digits[j].once && wide[k]) || (digits[j].twice && bit_twice)) ^ digits[j].negate;
      end
      rows[j] = car_fine_prod_t'(row) << (2 * j);
    end

    // A negative row is the complement of its multiple, and its one goes into the next row,
    // below that row's first bit. The last digit is never negative.
    for (int j = 0; j + 1 < CarFineDigits; j++) begin
      rows[j+1][2*j] = digits[j].negate;
    end

    // Carry-save reduction
    sum   = rows[0];
    carry = rows[1];
    for (int j = 2; j < CarFineDigits; j++) begin
      car_fine_prod_t carry_out;
      carry_out = ((sum & carry) | (sum & rows[j]) | (carry & rows[j])) << 1;
      sum       = sum ^ carry ^ rows[j];
      carry     = carry_out;
    end

    // Split add
    part.lo = car_fine_part_lo_t'(sum[CarFineSplitW-1:0]) +
              car_fine_part_lo_t'(carry[CarFineSplitW-1:0]);
    part.hi = car_fine_part_hi_t'(sum[CarFineProdW-1:CarFineSplitW]) +
              car_fine_part_hi_t'(carry[CarFineProdW-1:CarFineSplitW]);
    return part;
  endfunction

  // PRODUCT REGISTER
  logic prep_valid_q;
  // The fill-rule bits were used up by the products stage
  // verilator lint_off UNUSEDSIGNAL
  car_tile_t prep_q;
  // verilator lint_on UNUSEDSIGNAL
  car_fine_part_t [2:0][CarSamples-1:0] col_part_q;  // alpha times the column offset of slot b
  car_fine_part_t [2:0][CarSamples-1:0] row_part_q;
  car_fine_part_t [2:0][CarSamples-1:0] col_part;
  car_fine_part_t [2:0][CarSamples-1:0] row_part;
  logic [Quads-1:0] steps_q;
  car_fine_qpos_t first_q;  // first step of the tile
  car_fine_sum_t [2:0] e_bias_q;  // E less the fill-rule bias
  triple_t [2:0] alpha3_q;
  triple_t [2:0] beta3_q;
  triple_t [2:0] alpha_first_q;  // alpha times the quad column of the first step
  triple_t [2:0] beta_first_q;
  logic [Quads-1:0] steps;
  car_fine_qpos_t first;
  car_fine_sum_t [2:0] e_bias;
  triple_t [2:0] alpha3;
  triple_t [2:0] beta3;
  triple_t [2:0] alpha_first;
  triple_t [2:0] beta_first;
  logic prep_ready;
  logic load_ready;

  // TILE REGISTER
  logic valid_q;
  car_item_e kind_q;
  logic last_q;
  logic accept_q;
  logic [Quads-1:0] quad_mask_q;
  logic [Quads-1:0] remain_q;  // steps not yet sent, current one included
  logic [3:0] pick_q;  // current step, bit 4*qy+qx of its origin
  logic [CarTileDim-1:0] col_ok_q;  // pixel columns inside the clip
  logic [CarTileDim-1:0] row_ok_q;
  car_fine_ctx_t ctx_q;
  car_fine_sum_t [2:0][3:0] row_base_q;  // biased E at each quad row
  triple_t [2:0] tile_alpha3_q;
  car_fine_sum_t [2:0] row_sel_q;  // row base of the current step
  car_fine_col_t [2:0] col_sel_q;  // alpha term of its quad column
  car_fine_col_t [2:0][CarFineSlots-1:0] row_off_q;
  car_fine_col_t [2:0][CarFineSlots-1:0] col_off_q;

  // LOAD VALUES
  logic [CarTileDim-1:0] col_ok;
  logic [CarTileDim-1:0] row_ok;
  car_fine_ctx_t ctx;
  car_fine_sum_t [2:0][3:0] row_base;
  car_fine_sum_t [2:0] row_sel;
  car_fine_col_t [2:0] col_sel;
  car_fine_col_t [2:0][CarFineSlots-1:0] row_off;
  car_fine_col_t [2:0][CarFineSlots-1:0] col_off;

  // STEP CONTROL
  logic has_step;
  logic [Quads-1:0] rest;
  logic tile_done;
  logic advance;
  logic load;
  car_fine_qpos_t pos;
  car_fine_qpos_t next_pos;

  // PRODUCTS
  // The offset of slot 4a+b is m_b plus the pixel-pair term of a. The digits of m_b come
  // registered from the input stage, one copy for each edge.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int b = 0; b < CarSamples; b++) begin
        col_part[i][b] = offset_product(tile_alpha_i[i], tile_col_sel_i[i][b]);
        row_part[i][b] = offset_product(tile_beta_i[i], tile_row_sel_i[i][b]);
      end
    end
  end

  // STEP MASK AND FIRST STEP
  // A 1x step is a 4x4-pixel block, named by its top-left quad. The first step and its row and
  // column terms are formed here, so that loading the tile register takes only one add.
  always_comb begin
    steps = '0;
    if (tile_i.kind == CarItemPrim) begin
      if (tile_i.msaa4x) begin
        steps = tile_i.quad_mask;
      end else begin
        for (int by = 0; by < 2; by++) begin
          for (int bx = 0; bx < 2; bx++) begin
            steps[8*by+2*bx] = tile_i.quad_mask[8*by+2*bx] | tile_i.quad_mask[8*by+2*bx+1] |
                               tile_i.quad_mask[8*by+2*bx+4] | tile_i.quad_mask[8*by+2*bx+5];
          end
        end
      end
    end
    first = car_fine_qpos_t'(car_fine_first16(steps));

    // The bias is taken from the clamped and the saturated E side by side, and the range check
    // only selects, so that it does not lie in front of the carry chain.
    for (int i = 0; i < 3; i++) begin
      logic in_range;
      logic negative;
      car_fine_sum_t bias;
      car_fine_sum_t e_low;
      car_fine_sum_t e_sat;
      in_range = (tile_i.e[i][CarEdgeW-1:CarFineClampW-1] == '0) ||
                 (tile_i.e[i][CarEdgeW-1:CarFineClampW-1] == '1);
      negative = tile_i.e[i][CarEdgeW-1];
      bias = car_fine_sum_t'(!tile_i.top_left[i]);
      e_low = car_fine_sum_t'($signed(tile_i.e[i][CarFineClampW-1:0])) - bias;
      e_sat = (negative ? ESatLow : ESatHigh) - bias;
      e_bias[i] = in_range ? e_low : e_sat;
    end

    for (int i = 0; i < 3; i++) begin
      alpha3[i] = (triple_t'(tile_i.alpha[i]) <<< 1) + triple_t'(tile_i.alpha[i]);
      beta3[i]  = (triple_t'(tile_i.beta[i]) <<< 1) + triple_t'(tile_i.beta[i]);
    end

    // The first step only selects among 0, 1, 2 and 3 times alpha and beta. The triples are
    // added in parallel with the search for the first step, which then drives no carry chain.
    for (int i = 0; i < 3; i++) begin
      unique case (first.x)
        2'd0: alpha_first[i] = '0;
        2'd1: alpha_first[i] = triple_t'(tile_i.alpha[i]);
        2'd2: alpha_first[i] = triple_t'(tile_i.alpha[i]) <<< 1;
        default: alpha_first[i] = alpha3[i];
      endcase
      unique case (first.y)
        2'd0: beta_first[i] = '0;
        2'd1: beta_first[i] = triple_t'(tile_i.beta[i]);
        2'd2: beta_first[i] = triple_t'(tile_i.beta[i]) <<< 1;
        default: beta_first[i] = beta3[i];
      endcase
    end
  end

  assign prep_ready   = !prep_valid_q || load_ready;
  assign tile_ready_o = prep_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else if (prep_ready) begin
      prep_valid_q <= tile_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_ready && tile_valid_i) begin
      prep_q        <= tile_i;
      col_part_q    <= col_part;
      row_part_q    <= row_part;
      steps_q       <= steps;
      first_q       <= first;
      e_bias_q      <= e_bias;
      alpha3_q      <= alpha3;
      beta3_q       <= beta3;
      alpha_first_q <= alpha_first;
      beta_first_q  <= beta_first;
    end
  end

  // CLIP MASKS
  always_comb begin
    for (int c = 0; c < CarTileDim; c++) begin
      col_ok[c] = ({prep_q.tile_x, 3'(c)} >= prep_q.clip.x0) &&
                  ({prep_q.tile_x, 3'(c)} <= prep_q.clip.x1);
      row_ok[c] = ({prep_q.tile_y, 3'(c)} >= prep_q.clip.y0) &&
                  ({prep_q.tile_y, 3'(c)} <= prep_q.clip.y1);
    end
  end

  // OFFSET TABLES
  // Slot 4a+b holds pixel column a of a quad at sample b in 4x, and pixel column 2a+b[0] of a
  // block in 1x, so that the test wiring is the same in both modes.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < CarFineSlots; k++) begin
        car_fine_col_t col_pair;
        car_fine_col_t row_pair;
        col_pair = '0;
        row_pair = '0;
        if (k >= CarSamples) begin
          col_pair = car_fine_col_t'($signed(prep_q.alpha[i])) <<< (prep_q.msaa4x ? 8 : 9);
          row_pair = car_fine_col_t'($signed(prep_q.beta[i])) <<< (prep_q.msaa4x ? 8 : 9);
        end
        col_off[i][k] = car_fine_col_t'(col_part_q[i][k%4].lo) +
            (car_fine_col_t'(col_part_q[i][k%4].hi) <<< CarFineSplitW) + col_pair;
        row_off[i][k] = car_fine_col_t'(row_part_q[i][k%4].lo) +
            (car_fine_col_t'(row_part_q[i][k%4].hi) <<< CarFineSplitW) + row_pair;
      end

      // The non-top-left edges are biased by -1 so that every test is a sign check.
      row_base[i][0] = e_bias_q[i];
      row_base[i][1] = e_bias_q[i] + (car_fine_sum_t'($signed(prep_q.beta[i])) <<< QuadShift);
      row_base[i][2] = e_bias_q[i] + (car_fine_sum_t'($signed(prep_q.beta[i])) <<< (QuadShift + 1));
      row_base[i][3] = e_bias_q[i] + (car_fine_sum_t'(beta3_q[i]) <<< QuadShift);
      row_sel[i] = e_bias_q[i] + (car_fine_sum_t'(beta_first_q[i]) <<< QuadShift);
      col_sel[i] = car_fine_col_t'(alpha_first_q[i]) <<< QuadShift;
    end
  end

  always_comb begin
    ctx         = '0;
    ctx.slot    = prep_q.slot;
    ctx.nuv     = prep_q.nuv;
    ctx.msaa4x  = prep_q.msaa4x;
    ctx.pattern = prep_q.pattern;
    ctx.tile_x  = prep_q.tile_x;
    ctx.tile_y  = prep_q.tile_y;
    ctx.e       = prep_q.e;
    ctx.ahat    = prep_q.ahat;
    ctx.alpha   = prep_q.alpha;
    ctx.beta    = prep_q.beta;
    ctx.walpha  = prep_q.walpha;
    ctx.wbeta   = prep_q.wbeta;
  end

  // STEP SEQUENCE
  // A primitive tile with an empty mask still takes one step, to carry its end of primitive.
  assign has_step   = |remain_q;
  assign rest       = remain_q & ~(Quads'(1) << pick_q);
  assign tile_done  = (kind_q != CarItemPrim) || (rest == '0);
  assign advance    = valid_q && step_ready_i;
  assign load       = prep_valid_q && load_ready;
  assign pos        = car_fine_qpos_t'(pick_q);
  assign next_pos   = car_fine_qpos_t'(car_fine_first16(rest));

  assign load_ready = !valid_q || (step_ready_i && tile_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      remain_q <= '0;
      pick_q   <= '0;
    end else if (load) begin
      valid_q  <= 1'b1;
      remain_q <= steps_q;
      pick_q   <= first_q;
    end else if (advance) begin
      valid_q  <= !tile_done;
      remain_q <= rest;
      pick_q   <= next_pos;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      kind_q        <= prep_q.kind;
      last_q        <= prep_q.last;
      accept_q      <= prep_q.accept;
      quad_mask_q   <= prep_q.quad_mask;
      col_ok_q      <= col_ok;
      row_ok_q      <= row_ok;
      ctx_q         <= ctx;
      row_base_q    <= row_base;
      tile_alpha3_q <= alpha3_q;
      row_sel_q     <= row_sel;
      col_sel_q     <= col_sel;
      row_off_q     <= row_off;
      col_off_q     <= col_off;
    end else if (advance) begin
      for (int i = 0; i < 3; i++) begin
        row_sel_q[i] <= row_base_q[i][next_pos.y];
        unique case (next_pos.x)
          2'd0: col_sel_q[i] <= '0;
          2'd1: col_sel_q[i] <= car_fine_col_t'($signed(ctx_q.alpha[i])) <<< QuadShift;
          2'd2: col_sel_q[i] <= car_fine_col_t'($signed(ctx_q.alpha[i])) <<< (QuadShift + 1);
          default: col_sel_q[i] <= car_fine_col_t'(tile_alpha3_q[i]) <<< QuadShift;
        endcase
      end
    end
  end

  // STEP OUTPUT
  always_comb begin
    step_o          = '0;
    step_o.kind     = kind_q;
    step_o.prim_end = (kind_q == CarItemPrim) && last_q && tile_done;
    step_o.accept   = accept_q;
    step_o.pos      = pos;
    step_o.ctx      = ctx_q;

    // The upper parts are added in the test stage, so no long carry crosses this register.
    for (int i = 0; i < 3; i++) begin
      car_fine_sum_t col_base;
      col_base = car_fine_sum_t'(col_sel_q[i]);
      step_o.row_base_high[i] = row_sel_q[i][CarFineSumW-1:CarFineSumLowW];
      step_o.col_base_high[i] = col_base[CarFineSumW-1:CarFineSumLowW];
      for (int k = 0; k < CarFineSlots; k++) begin
        car_fine_sum_t row_offset;
        car_fine_sum_t col_offset;
        row_offset = car_fine_sum_t'(row_off_q[i][k]);
        col_offset = car_fine_sum_t'(col_off_q[i][k]);
        step_o.row_low[i][k] = {1'b0, row_sel_q[i][CarFineSumLowW-1:0]} +
            {1'b0, row_offset[CarFineSumLowW-1:0]};
        step_o.col_low[i][k] = {1'b0, col_base[CarFineSumLowW-1:0]} +
            {1'b0, col_offset[CarFineSumLowW-1:0]};
        step_o.row_high[i][k] = row_offset[CarFineSumW-1:CarFineSumLowW];
        step_o.col_high[i][k] = col_offset[CarFineSumW-1:CarFineSumLowW];
      end
    end

    // Test t is sample t%4 of pixel t/4 in 4x, and pixel t%4 of quad t/4 of the block in 1x.
    for (int t = 0; t < CarTests; t++) begin
      logic [1:0] qx;
      logic [1:0] qy;
      logic       px;
      logic       py;
      if (ctx_q.msaa4x) begin
        qx = pos.x;
        qy = pos.y;
        px = 1'((t >> 2) % 2);
        py = 1'(t >> 3);
      end else begin
        qx = pos.x | {1'b0, 1'((t >> 2) % 2)};
        qy = pos.y | {1'b0, 1'(t >> 3)};
        px = 1'(t % 2);
        py = 1'((t >> 1) % 2);
      end
      step_o.enable[t] = (kind_q == CarItemPrim) && has_step && quad_mask_q[{qy, qx}] &&
                         col_ok_q[{qx, px}] && row_ok_q[{qy, py}];
    end
  end

  assign step_valid_o = valid_q;
  assign busy_o       = prep_valid_q || valid_q;

  // CHECKS
  `CAR_ASSERT_KNOWN(walk_valid_known_a, valid_q)
  `CAR_ASSERT(walk_kind_a, valid_q |-> kind_q != CarItemRsvd)
  `CAR_ASSERT(walk_pick_a, valid_q && has_step |-> remain_q[pick_q])
  `CAR_ASSERT(walk_block_a, valid_q && !ctx_q.msaa4x |-> !pick_q[0] && !pick_q[2])
  `CAR_COVER(walk_empty_tile_c, valid_q && kind_q == CarItemPrim && !has_step)

`ifndef SYNTHESIS
  // Selected row base against the table
  logic row_sel_match;

  always_comb begin
    row_sel_match = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if (row_sel_q[i] != row_base_q[i][pos.y]) begin
        row_sel_match = 1'b0;
      end
    end
  end

  `CAR_ASSERT(walk_row_sel_a, valid_q && kind_q == CarItemPrim |-> row_sel_match)

  // Offset products against a multiply
  logic products_match;

  always_comb begin
    products_match = 1'b1;
    for (int b = 0; b < CarSamples; b++) begin
      car_fine_col_t mx;
      car_fine_col_t my;
      if (tile_i.msaa4x) begin
        mx = car_fine_col_t'(tile_i.pattern[b].x);
        my = car_fine_col_t'(tile_i.pattern[b].y);
      end else begin
        mx = car_fine_col_t'({1'(b % 2), CarPixelCenter.x});
        my = car_fine_col_t'({1'((b >> 1) % 2), CarPixelCenter.y});
      end
      for (int i = 0; i < 3; i++) begin
        car_fine_col_t col_got;
        car_fine_col_t row_got;
        col_got = car_fine_col_t'(col_part[i][b].lo) +
            (car_fine_col_t'(col_part[i][b].hi) <<< CarFineSplitW);
        row_got = car_fine_col_t'(row_part[i][b].lo) +
            (car_fine_col_t'(row_part[i][b].hi) <<< CarFineSplitW);
        if (col_got != car_fine_col_t'(tile_i.alpha[i]) * mx ||
            row_got != car_fine_col_t'(tile_i.beta[i]) * my) begin
          products_match = 1'b0;
        end
      end
    end
  end

  `CAR_ASSERT(walk_products_a,
              tile_valid_i && prep_ready && tile_i.kind == CarItemPrim |-> products_match)
`endif

endmodule
