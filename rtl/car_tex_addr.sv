// Texel addressing: wrapped fixed-point coordinates to the footprint's blocks, texels and weights.
module car_tex_addr
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  car_tex_probe_t                   in_i,
    input  car_tex_desc_t  [CarTexSlots-1:0] desc_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output car_tex_fetch_t                   out_o,
    output logic                             busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Axes = 2;  // u with the width, v with the height
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ManW = FracW + 1;
  localparam int unsigned WindowW = ManW + CarTexCoordW;  // integer part and 25 bits below it
  localparam int unsigned WrapW = CarTexCoordFrac + 3;  // wrapped coordinate, -2^24 to 2^25
  localparam int unsigned Rows = CarTexSizeW;  // one partial product row per size bit
  localparam int unsigned Levels = 6;  // 3:2 compressor levels from 15 rows to 2
  localparam int unsigned ProdW = WrapW + CarTexSizeW + 2;  // T plus the rounding constant
  localparam int unsigned IndexW = 17;  // texel index before its wrap, -2^14 - 1 to 2^15 + 1
  localparam int unsigned Shift = CarTexCoordFrac - CarTexPosFrac;  // T to P
  // An item holds its credit through four stages and the FIFO head, and for two cycles more once
  // a held output has filled the FIFO's output register, so that pushes go through its RAM. This
  // is the least depth that accepts one probe a cycle on that way, so a cycle in which
  // car_tex_tag holds its ready (a split probe's later passes) costs no more than itself.
  localparam int unsigned OutDepth = 8;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);

  // Exponents of 2^-25 and 2^15 times the mantissa's unit: the window of the conversion
  localparam logic [ExpW-1:0] ExpWindowLow = 8'd101;
  localparam logic [ExpW-1:0] ExpSaturate = 8'd142;
  localparam car_tex_coord_t CoordMax = {1'b0, {(CarTexCoordW - 1) {1'b1}}};
  localparam car_tex_coord_t CoordMin = {1'b1, {(CarTexCoordW - 1) {1'b0}}};
  localparam car_tex_coord_t ClampLow = -(car_tex_coord_t'(1) <<< CarTexCoordFrac);
  localparam car_tex_coord_t ClampHigh = car_tex_coord_t'(1) <<< (CarTexCoordFrac + 1);
  localparam logic [CarTexCoordW-2:0] MagClampLow = (CarTexCoordW - 1)'(1) << CarTexCoordFrac;
  localparam logic [CarTexCoordW-2:0] MagClampHigh = (CarTexCoordW - 1)'(1) << (CarTexCoordFrac + 1);

  typedef logic signed [IndexW-1:0] index_t;
  typedef logic signed [WrapW-1:0] wrap_t;
  typedef logic [ProdW-1:0] row_t;
  typedef logic [CarTexSizeW-1:0] size_t;

  // Item fields that pass every stage
  typedef struct packed {
    car_tex_req_info_t         req;
    logic                      marker;
    logic                      req_last;
    logic                      pixel_first;
    logic                      pixel_last;
    logic [1:0]                pixel;
    car_tex_slot_t             slot;
    car_tex_level_t            level;
    logic                      linear;
    car_tex_aniso_t            probes;
    logic [CarTexLevelWtW-1:0] level_weight;
    car_tex_wrap_e             wrap_v;
    car_tex_wrap_e             wrap_u;
  } tail_t;

  // Rows left after a number of compressor levels
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count;
    count = Rows;
    for (int unsigned l = 0; l < level; l++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  // |x| 2^24 split at the binary point, with the class of x
  typedef struct packed {
    logic                    sign;
    logic                    zero;
    logic                    saturate;
    logic [CarTexCoordW-2:0] whole;
    logic                    below;     // bits under the point, for the floor of a negative x
  } aligned_t;

  function automatic aligned_t align(car_fp_t value);
    logic     [   ExpW-1:0] exponent;
    logic     [WindowW-1:0] window;
    aligned_t               result;
    exponent        = value[CarFpW-2-:ExpW];
    window          = WindowW'({1'b1, value[FracW-1:0]}) << (exponent - ExpWindowLow);
    result.sign     = value[CarFpW-1];
    result.zero     = exponent == '0;
    result.saturate = exponent >= ExpSaturate;
    if (exponent < ExpWindowLow) begin
      result.whole = '0;
      result.below = 1'b1;
    end else begin
      result.whole = window[WindowW-1:ManW+1];
      result.below = window[ManW:0] != '0;
    end
    return result;
  endfunction

  // floor(x 2^24), saturated to the signed 40-bit range
  function automatic car_tex_coord_t to_fixed(aligned_t part);
    if (part.zero) begin
      return '0;
    end else if (part.saturate) begin
      return part.sign ? CoordMin : CoordMax;
    end else if (part.sign) begin
      return ~{1'b0, part.whole} + car_tex_coord_t'(!part.below);
    end
    return {1'b0, part.whole};
  endfunction

  // STAGE 1: ALIGNMENT AND LEVEL SIZES
  logic                      accept;
  logic     [   CreditW-1:0] credit_q;
  logic     [CarTexDimW-1:0] in_width_m1;
  logic     [CarTexDimW-1:0] in_height_m1;
  tail_t                     in_tail;
  logic                      align_valid_q;
  tail_t                     align_tail_q;
  aligned_t [      Axes-1:0] align_q;
  size_t    [      Axes-1:0] align_size_q;

  assign in_ready_o   = credit_q < CreditW'(OutDepth);
  assign accept       = in_valid_i && in_ready_o;
  assign in_width_m1  = desc_i[in_i.slot].width_m1;
  assign in_height_m1 = desc_i[in_i.slot].height_m1;

  always_comb begin
    in_tail.req          = in_i.req;
    in_tail.marker       = in_i.marker;
    in_tail.req_last     = in_i.req_last;
    in_tail.pixel_first  = in_i.pixel_first;
    in_tail.pixel_last   = in_i.pixel_last;
    in_tail.pixel        = in_i.pixel;
    in_tail.slot         = in_i.slot;
    in_tail.level        = in_i.level;
    in_tail.linear       = in_i.filter == CarTexFilterLinear && !in_i.marker;
    in_tail.probes       = in_i.probes;
    in_tail.level_weight = in_i.level_weight;
    in_tail.wrap_v       = desc_i[in_i.slot].wrap_v;
    in_tail.wrap_u       = desc_i[in_i.slot].wrap_u;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      align_tail_q    <= in_tail;
      align_q[0]      <= align(in_i.u);
      align_q[1]      <= align(in_i.v);
      align_size_q[0] <= car_tex_level_size(in_width_m1, in_i.level);
      align_size_q[1] <= car_tex_level_size(in_height_m1, in_i.level);
    end
  end

  // STAGE 2: FIXED POINT AND COORDINATE WRAP
  car_tex_wrap_e [Axes-1:0] wrap_align;
  wrap_t         [Axes-1:0] wrapped;
  logic                     wrap_valid_q;
  tail_t                    wrap_tail_q;
  wrap_t         [Axes-1:0] wrap_q;
  size_t         [Axes-1:0] wrap_size_q;
  logic          [Axes-1:0] wrap_split_q;  // a repeat edge here conflicts

  assign wrap_align = {align_tail_q.wrap_v, align_tail_q.wrap_u};

  for (genvar a = 0; a < Axes; a++) begin : gen_wrap
    car_tex_coord_t                       fixed;
    logic           [CarTexCoordFrac-1:0] fraction;
    logic           [    CarTexSizeW-1:0] blocks;
    logic                                 below_low;
    logic                                 above_high;

    assign fixed    = to_fixed(align_q[a]);
    assign fraction = fixed[CarTexCoordFrac-1:0];
    assign blocks   = (align_size_q[a] + CarTexSizeW'(3)) >> 2;

    // The clamp compares read the magnitude, so they run beside the negation of a negative x
    // rather than behind it. A negative x is below -1 when |x| 2^24 with its floor bit is above 2^24.
    assign below_low = !align_q[a].zero && align_q[a].sign &&
                       (align_q[a].saturate ||
                        {align_q[a].whole, align_q[a].below} > {MagClampLow, 1'b0});
    assign above_high = !align_q[a].zero && !align_q[a].sign &&
                        (align_q[a].saturate || align_q[a].whole > MagClampHigh);

    always_comb begin
      unique case (wrap_align[a])
        CarTexWrapRepeat: wrapped[a] = WrapW'({1'b0, fraction});
        CarTexWrapMirror: begin
          wrapped[a] = fixed[CarTexCoordFrac] ? WrapW'({1'b0, ~fraction}) :
                                                WrapW'({1'b0, fraction});
        end
        default: begin
          if (below_low) begin
            wrapped[a] = WrapW'(ClampLow);
          end else if (above_high) begin
            wrapped[a] = WrapW'(ClampHigh);
          end else begin
            wrapped[a] = WrapW'(fixed);
          end
        end
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (align_valid_q) begin
        wrap_q[a] <= wrapped[a];
        wrap_size_q[a] <= align_size_q[a];
        wrap_split_q[a] <= (align_size_q[a][0] && align_size_q[a] >= CarTexSizeW'(5)) ||
                           (blocks[0] && blocks >= CarTexSizeW'(3));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_valid_q <= 1'b0;
    end else begin
      wrap_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      wrap_tail_q <= align_tail_q;
    end
  end

  // STAGE 3: PRODUCT IN CARRY-SAVE FORM
  // One row per size bit takes the wrapped coordinate as unsigned, and the next stage takes
  // S 2^27 off a negative one. The rows are reduced by 3:2 compressors to a sum and a carry, so
  // no carry chain sits in this stage.
  logic                  part_valid_q;
  tail_t                 part_tail_q;
  row_t  [Axes-1:0][1:0] part_q;
  size_t [Axes-1:0]      part_size_q;
  logic  [Axes-1:0]      part_split_q;
  logic  [Axes-1:0]      part_negative_q;

  for (genvar a = 0; a < Axes; a++) begin : gen_product
    for (genvar l = 0; l <= Levels; l++) begin : gen_level
      localparam int unsigned Count = rows_at(l);
      row_t [Count-1:0] rows;

      if (l == 0) begin : gen_rows
        for (genvar r = 0; r < Rows; r++) begin : gen_row
          assign rows[r] = wrap_size_q[a][r] ? ProdW'(unsigned'(wrap_q[a])) << r : '0;
        end
      end else begin : gen_compress
        localparam int unsigned Prev = rows_at(l - 1);
        localparam int unsigned Groups = Prev / 3;
        for (genvar g = 0; g < Groups; g++) begin : gen_group
          row_t x, y, z;
          assign x           = gen_level[l-1].rows[3*g];
          assign y           = gen_level[l-1].rows[3*g+1];
          assign z           = gen_level[l-1].rows[3*g+2];
          assign rows[2*g]   = x ^ y ^ z;
          assign rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
        end
        for (genvar k = 3 * Groups; k < Prev; k++) begin : gen_pass
          assign rows[2*Groups+k-3*Groups] = gen_level[l-1].rows[k];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wrap_valid_q) begin
        part_q[a]          <= {gen_level[Levels].rows[1], gen_level[Levels].rows[0]};
        part_negative_q[a] <= wrap_q[a][WrapW-1];
        part_size_q[a]     <= wrap_size_q[a];
        part_split_q[a]    <= wrap_split_q[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= wrap_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wrap_valid_q) begin
      part_tail_q <= wrap_tail_q;
    end
  end

  // STAGE 4: TEXEL POSITION
  // The second index comes from its own sum with 2^24 added, so no increment follows the add.
  logic                     pos_valid_q;
  tail_t                    pos_tail_q;
  index_t        [Axes-1:0] pos_first_q;
  index_t        [Axes-1:0] pos_second_q;
  car_tex_frac_t [Axes-1:0] pos_frac_q;
  size_t         [Axes-1:0] pos_size_q;
  logic          [Axes-1:0] pos_split_q;

  for (genvar a = 0; a < Axes; a++) begin : gen_position
    logic signed [ProdW-1:0] product;
    logic signed [ProdW-1:0] first_sum;
    logic signed [ProdW-1:0] second_sum;
    logic signed [ProdW-1:0] round;

    assign product = part_q[a][0] + part_q[a][1] -
                     (part_negative_q[a] ? ProdW'(part_size_q[a]) << WrapW : '0);
    assign round      = part_tail_q.linear ?
                        ProdW'((1 << (Shift - 1)) - (1 << (CarTexCoordFrac - 1))) :
                        ProdW'(1 << (Shift - 1));
    assign first_sum = product + round;
    assign second_sum = product + round + (part_tail_q.linear ? ProdW'(1 << CarTexCoordFrac) : '0);

    always_ff @(posedge clk_i) begin
      if (part_valid_q) begin
        pos_first_q[a]  <= IndexW'(first_sum >>> CarTexCoordFrac);
        pos_second_q[a] <= IndexW'(second_sum >>> CarTexCoordFrac);
        pos_frac_q[a]   <= part_tail_q.linear ? first_sum[Shift+:CarTexFracW] : '0;
        pos_size_q[a]   <= part_size_q[a];
        pos_split_q[a]  <= part_split_q[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_q <= 1'b0;
    end else begin
      pos_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      pos_tail_q <= part_tail_q;
    end
  end

  // STAGE 5: INDEX WRAP, BLOCKS AND CONFLICTS
  car_tex_wrap_e  [Axes-1:0]      wrap_pos;
  car_tex_axis_t  [Axes-1:0][1:0] texel;
  logic           [Axes-1:0]      conflict;
  car_tex_fetch_t                 fetch;

  assign wrap_pos = {pos_tail_q.wrap_v, pos_tail_q.wrap_u};

  for (genvar a = 0; a < Axes; a++) begin : gen_index
    index_t [1:0] index;
    index_t [1:0] wrapped_index;
    logic   [1:0] outside;
    index_t       size;

    assign index = {pos_second_q[a], pos_first_q[a]};
    assign size  = IndexW'(pos_size_q[a]);

    for (genvar t = 0; t < 2; t++) begin : gen_texel
      always_comb begin
        outside[t] = 1'b0;
        unique case (wrap_pos[a])
          CarTexWrapRepeat: begin
            if (index[t] < 0) begin
              wrapped_index[t] = index[t] + size;
            end else if (index[t] >= size) begin
              wrapped_index[t] = index[t] - size;
            end else begin
              wrapped_index[t] = index[t];
            end
          end
          CarTexWrapMirror: begin
            if (index[t] < 0) begin
              wrapped_index[t] = ~index[t];
            end else if (index[t] >= size) begin
              wrapped_index[t] = (size <<< 1) - 1 - index[t];
            end else begin
              wrapped_index[t] = index[t];
            end
          end
          CarTexWrapEdge: begin
            if (index[t] < 0) begin
              wrapped_index[t] = '0;
            end else if (index[t] >= size) begin
              wrapped_index[t] = size - 1;
            end else begin
              wrapped_index[t] = index[t];
            end
          end
          default: begin
            outside[t]       = index[t] < 0 || index[t] >= size;
            wrapped_index[t] = outside[t] ? '0 : index[t];
          end
        endcase
        texel[a][t].block  = CarTexBlockW'(wrapped_index[t] >>> 2);
        texel[a][t].texel  = wrapped_index[t][1:0];
        texel[a][t].border = outside[t];
      end
    end

    assign conflict[a] = pos_tail_q.linear && wrap_pos[a] == CarTexWrapRepeat &&
                         pos_split_q[a] && wrapped_index[0] == size - 1 && wrapped_index[1] == '0;
  end

  always_comb begin
    fetch.req          = pos_tail_q.req;
    fetch.marker       = pos_tail_q.marker;
    fetch.req_last     = pos_tail_q.req_last;
    fetch.pixel_first  = pos_tail_q.pixel_first;
    fetch.pixel_last   = pos_tail_q.pixel_last;
    fetch.pixel        = pos_tail_q.pixel;
    fetch.slot         = pos_tail_q.slot;
    fetch.level        = pos_tail_q.level;
    fetch.x            = texel[0];
    fetch.y            = texel[1];
    fetch.frac_x       = pos_frac_q[0];
    fetch.frac_y       = pos_frac_q[1];
    fetch.conflict_x   = conflict[0];
    fetch.conflict_y   = conflict[1];
    fetch.probes       = pos_tail_q.probes;
    fetch.level_weight = pos_tail_q.level_weight;
    if (pos_tail_q.marker) begin
      fetch.x          = '0;
      fetch.y          = '0;
      fetch.conflict_x = 1'b0;
      fetch.conflict_y = 1'b0;
    end
  end

  // OUTPUT FIFO
  logic fifo_full;
  logic fifo_empty;
  logic pop;

  car_fifo #(
      .Width($bits(car_tex_fetch_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pos_valid_q),
      .data_i (fetch),
      .full_o (fifo_full),
      .pop_i  (pop),
      .head_o (out_o),
      .empty_o(fifo_empty)
  );

  assign out_valid_o = !fifo_empty;
  assign pop         = out_valid_o && out_ready_i;

  // CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(accept) - CreditW'(pop);
    end
  end

  assign busy_o = credit_q != '0;

  // CHECKS
  `CAR_ASSERT_INIT(addr_levels_a, rows_at(Levels) == 2)
  `CAR_ASSERT(addr_credit_pop_a, pop |-> credit_q != '0)
  `CAR_ASSERT(addr_fifo_room_a, pos_valid_q |-> !fifo_full)
  `CAR_ASSERT(
      addr_nearest_one_a,
      (pos_valid_q && !pos_tail_q.linear) |-> (pos_first_q == pos_second_q && pos_frac_q == '0))
  `CAR_ASSERT(
      addr_index_range_a,
      pos_valid_q |-> (texel[0][0].block <= CarTexBlockW'((pos_size_q[0] - 1'b1) >> 2) && texel[1][0].block <= CarTexBlockW'((pos_size_q[1] - 1'b1) >> 2)))
  `CAR_ASSERT(addr_in_stable_a, (in_valid_i && !in_ready_o) |=> in_valid_i)
  `CAR_ASSERT(addr_out_stable_a, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `CAR_ASSERT_KNOWN(addr_in_ready_known_a, in_ready_o)
  `CAR_ASSERT_KNOWN(addr_out_valid_known_a, out_valid_o)
  `CAR_ASSERT(addr_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `CAR_COVER(addr_conflict_both_c, pos_valid_q && conflict == 2'b11)
  `CAR_COVER(addr_border_c, pos_valid_q && texel[0][1].border)

endmodule
