// Stage records and split accumulator arithmetic of the tile walker.
package car_coarse_pkg;

  import car_pkg::*;

  // WIDTHS
  localparam int unsigned CarCornerW = 40;  // corner offsets, two terms of alpha times 2047
  localparam int unsigned CarAccPartW = 18;  // A-hat accumulator part
  localparam int unsigned CarAccParts = CarAhatW / CarAccPartW;
  localparam int unsigned CarTileStep = 11;  // log2 of 2048 subpixels
  localparam int unsigned CarQuadStep = 9;  // log2 of 512 subpixels
  localparam int unsigned CarQuadDim = 4;  // quads along one side of a tile

  localparam int unsigned CarSatW = 38;  // walked value clamped for the sign tests
  localparam int unsigned CarTestW = CarSatW + 1;

  typedef logic signed [CarCornerW-1:0] car_corner_t;
  typedef logic signed [CarSatW-1:0] car_sat_t;
  typedef logic signed [CarTestW-1:0] car_test_t;

  // F and E in two halves
  localparam int unsigned CarEdgeLowW = CarEdgeW / 2;
  localparam int unsigned CarEdgeHighW = CarEdgeW - CarEdgeLowW;

  typedef logic [CarEdgeLowW:0] car_edge_low_t;  // with the carry out
  typedef logic [CarEdgeHighW-1:0] car_edge_high_t;

  // The walked value F with the carry out of its low half held for one step, like the A-hat
  // parts, so no add inside the walk loop is wider than 26 bits. Its value is
  // (high + carry) * 2^25 + low.
  typedef struct packed {
    car_edge_high_t         high;
    logic [CarEdgeLowW-1:0] low;
    logic                   carry;
  } car_walk_f_t;

  // A-hat in five 18-bit parts. The carry out of each part is held for one step and added into
  // the next part up on the following step, so no add inside the walk loop is wider than 19 bits.
  typedef logic [CarAccPartW-1:0] car_acc_part_t;

  typedef struct packed {
    car_acc_part_t [CarAccParts-1:0] part;
    logic [CarAccParts-1:1]          carry;  // into part i, held from part i-1
  } car_acc_t;

  // A-hat with each held carry added into its part, before the carries between parts
  typedef struct packed {
    car_acc_part_t [CarAccParts-1:0] part;
    logic [CarAccParts-1:1]          overflow;  // carry out of part i
    logic [CarAccParts-1:1]          ones;      // part i is all ones
  } car_acc_fold_t;

  // Fields copied from the triangle to each of its tiles
  typedef struct packed {
    car_item_e                    kind;
    car_slot_t                    slot;
    car_ab_t [2:0]                alpha;
    car_ab_t [2:0]                beta;
    car_wab_t [2:0]               walpha;
    car_wab_t [2:0]               wbeta;
    logic [2:0]                   top_left;
    car_pix_box_t                 clip;
    logic                         msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    logic [1:0]                   nuv;
  } car_coarse_ctx_t;

  // Offsets from the walked value F = E + reject corner - bias
  typedef struct packed {
    car_corner_t [2:0]                 to_edge;    // E at the tile origin
    car_corner_t [2:0]                 to_accept;  // accept corner, with bias
    car_corner_t [2:0][CarQuadDim-1:0] to_quad;    // reject corner of quad (0, qy), with bias
  } car_coarse_const_t;

  // Per-triangle walk state that is not stepped
  typedef struct packed {
    car_coarse_ctx_t   ctx;
    car_coarse_const_t k;
    car_tile_box_t     tiles;
    logic [2:0]        worse_left;   // alpha >= 0
    logic [2:0]        worse_right;  // alpha <= 0
  } car_coarse_walk_tri_t;

  // Prepared triangle, at tile (x0, y0)
  typedef struct packed {
    car_coarse_walk_tri_t shape;
    car_edge_t [2:0]      f;
    car_ahat_t [2:0]      ahat;
  } car_coarse_start_t;

  // One visited tile
  typedef struct packed {
    car_coarse_ctx_t   ctx;
    car_coarse_const_t k;
    car_tile_coord_t   tile_x;
    car_tile_coord_t   tile_y;
    logic              reject;
    logic              tri_last;  // last visit of the triangle
    car_walk_f_t [2:0] f;
    car_acc_t [2:0]    acc;
  } car_coarse_visit_t;

  // Visited tile after the first test stage
  typedef struct packed {
    car_coarse_ctx_t                 ctx;
    car_tile_coord_t                 tile_x;
    car_tile_coord_t                 tile_y;
    logic                            reject;
    logic                            tri_last;
    logic [2:0]                      accept_edge;
    car_edge_low_t [2:0]             e_low;        // E at the tile origin, low part and its carry
    car_edge_high_t [2:0]            f_high;       // upper parts of F and its offset, added next
    logic [2:0]                      f_carry;      // held carry of F
    car_edge_high_t [2:0]            edge_high;
    car_acc_fold_t [2:0]             ahat;         // resolved in the quad tests
    car_test_t [2:0][CarQuadDim-1:0] quad_row;     // test value of quad (0, qy)
  } car_coarse_eval_t;

  // Tile item before the last flag is known
  typedef struct packed {
    car_tile_t tile;
    logic      sent;
    logic      tri_last;
  } car_coarse_cand_t;

  // WIDE SUMS
  // Sums of sign-extended values of several widths are formed at one width, wide enough for the
  // sample sums of the fine rasterizer, and synthesis trims the bits that nothing reads. They are
  // written as carry-select adds in three segments, with the upper segments formed for both
  // carries, because the balanced synthesis goal otherwise maps a long sum to one ripple chain
  // that misses the clock. A segment for a carry in is {a, 1} + {b, 1}, an adder of its own.
  localparam int unsigned CarWideW = CarEdgeW + 2;
  localparam int unsigned CarWideLowW = 18;
  localparam int unsigned CarWideMidW = 17;
  localparam int unsigned CarWideTopW = CarWideW - CarWideLowW - CarWideMidW;

  typedef logic [CarWideW-1:0] car_wide_t;

  typedef struct packed {
    car_wide_t sum;
    car_wide_t carry;
  } car_wide_csa_t;

  function automatic car_wide_t car_wide_sum(car_wide_t a, car_wide_t b, logic carry_in);
    logic [  CarWideLowW:0] low;
    logic [  CarWideMidW:0] mid_base;
    logic [  CarWideMidW:0] mid_next;
    logic [CarWideTopW-1:0] top_base;
    logic [CarWideTopW-1:0] top_next;
    logic [  CarWideMidW:0] mid;
    low = {1'b0, a[CarWideLowW-1:0]} + {1'b0, b[CarWideLowW-1:0]} + (CarWideLowW + 1)'(carry_in);
    mid_base = {1'b0, a[CarWideLowW+:CarWideMidW]} + {1'b0, b[CarWideLowW+:CarWideMidW]};
    mid_next = (CarWideMidW + 1)'(({1'b0, a[CarWideLowW+:CarWideMidW], 1'b1} +
                                   {1'b0, b[CarWideLowW+:CarWideMidW], 1'b1}) >> 1);
    top_base = a[CarWideW-1-:CarWideTopW] + b[CarWideW-1-:CarWideTopW];
    top_next = CarWideTopW'(({a[CarWideW-1-:CarWideTopW], 1'b1} +
                             {b[CarWideW-1-:CarWideTopW], 1'b1}) >> 1);
    mid = low[CarWideLowW] ? mid_next : mid_base;
    return {mid[CarWideMidW] ? top_next : top_base, mid[CarWideMidW-1:0], low[CarWideLowW-1:0]};
  endfunction

  // The same sum in 8-bit segments with a carry lookahead across them. Synthesis under the
  // balanced goal rebuilt the carry select above into one chain through every segment in the
  // corner sums, so each segment here gives its own generate and propagate. In the sums stage
  // this form missed the clock by 197 ps, so that stage keeps the carry select.
  localparam int unsigned CarWideSegW = 8;
  localparam int unsigned CarWideSegs = (CarWideW + CarWideSegW - 1) / CarWideSegW;

  function automatic car_wide_t car_wide_add(car_wide_t a, car_wide_t b, logic carry_in);
    logic      [CarWideSegs*CarWideSegW-1:0] a_pad;
    logic      [CarWideSegs*CarWideSegW-1:0] b_pad;
    car_wide_t                               sum;
    logic      [            CarWideSegW-1:0] sum_seg;
    logic      [              CarWideSegW:0] sum_zero;
    logic      [              CarWideSegs:0] carry;
    logic                                    propagate;
    a_pad    = (CarWideSegs * CarWideSegW)'(a);
    b_pad    = (CarWideSegs * CarWideSegW)'(b);
    carry[0] = carry_in;
    for (int g = 0; g < CarWideSegs; g++) begin
      sum_zero = {1'b0, a_pad[g*CarWideSegW+:CarWideSegW]} +
          {1'b0, b_pad[g*CarWideSegW+:CarWideSegW]};
      propagate = &(a_pad[g*CarWideSegW+:CarWideSegW] ^ b_pad[g*CarWideSegW+:CarWideSegW]);
      carry[g+1] = sum_zero[CarWideSegW] | (propagate & carry[g]);
    end
    for (int g = 0; g < CarWideSegs; g++) begin
      sum_seg = a_pad[g*CarWideSegW+:CarWideSegW] + b_pad[g*CarWideSegW+:CarWideSegW] +
          CarWideSegW'(carry[g]);
      for (int k = 0; k < CarWideSegW; k++) begin
        if (g * CarWideSegW + k < CarWideW) begin
          sum[g*CarWideSegW+k] = sum_seg[k];
        end
      end
    end
    return sum;
  endfunction

  // Three terms to two
  function automatic car_wide_csa_t car_wide_csa(car_wide_t a, car_wide_t b, car_wide_t c);
    car_wide_csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // a > b for signed values narrower than the wide sums
  function automatic logic car_wide_greater(car_wide_t a, car_wide_t b);
    car_wide_t difference;
    difference = car_wide_sum(b, ~a, 1'b1);
    return difference[CarWideW-1];
  endfunction

  // EDGE VALUE ARITHMETIC
  // Every offset added to a walked value is below 2^36 in magnitude, so a walked value clamped to
  // 38 bits keeps the sign of each sum and no test outside the walk loop ripples 50 bits.
  function automatic logic car_edge_in_range(logic [CarEdgeW-CarSatW:0] top);
    return (top == '0) || (top == '1);
  endfunction

  function automatic car_sat_t car_edge_clamp(logic negative);
    return {negative, {(CarSatW - 1) {!negative}}};
  endfunction

  // WALKED VALUE
  function automatic car_walk_f_t car_walk_f_load(car_edge_t value);
    car_walk_f_t f;
    f.high  = value[CarEdgeW-1:CarEdgeLowW];
    f.low   = value[CarEdgeLowW-1:0];
    f.carry = 1'b0;
    return f;
  endfunction

  // The step is added as d + carry_in, so a subtract passes ~d with carry_in set
  function automatic car_walk_f_t car_walk_f_add(car_walk_f_t f, car_edge_t step, logic carry_in);
    car_walk_f_t                 sum;
    logic        [CarEdgeLowW:0] low;
    low       = {1'b0, f.low} + {1'b0, step[CarEdgeLowW-1:0]} + (CarEdgeLowW + 1)'(carry_in);
    sum.high  = f.high + step[CarEdgeW-1:CarEdgeLowW] + CarEdgeHighW'(f.carry);
    sum.low   = low[CarEdgeLowW-1:0];
    sum.carry = low[CarEdgeLowW];
    return sum;
  endfunction

  // The held carry flips the sign only when it ripples through every lower bit of the high half.
  function automatic logic car_walk_f_negative(car_edge_high_t high, logic carry);
    return high[CarEdgeHighW-1] ^ (carry && (&high[CarEdgeHighW-2:0]));
  endfunction

  // SPLIT ACCUMULATOR
  function automatic car_acc_t car_acc_load(car_ahat_t value);
    car_acc_t acc;
    acc.part  = value;
    acc.carry = '0;
    return acc;
  endfunction

  // The step is added as d + carry_in, so a subtract passes ~d with carry_in set
  function automatic car_acc_t car_acc_add(car_acc_t acc, car_ahat_t step, logic carry_in);
    car_acc_t                        sum;
    car_acc_part_t [CarAccParts-1:0] step_part;
    logic          [CarAccParts-1:0] part_in;
    logic          [  CarAccPartW:0] part_sum;
    step_part = step;
    part_in   = {acc.carry, carry_in};
    for (int p = 0; p < CarAccParts; p++) begin
      part_sum = {1'b0, acc.part[p]} + {1'b0, step_part[p]} + (CarAccPartW + 1)'(part_in[p]);
      sum.part[p] = part_sum[CarAccPartW-1:0];
      if (p < CarAccParts - 1) begin
        sum.carry[p+1] = part_sum[CarAccPartW];
      end
    end
    return sum;
  endfunction

  // A-hat is resolved over two stages. The first adds each held carry into its own part and
  // notes the overflow and whether the part is all ones, and the second passes the carries up
  // by lookahead and adds them in, so neither stage ripples through more than one part.
  function automatic car_acc_fold_t car_acc_fold(car_acc_t acc);
    car_acc_fold_t                 fold;
    logic          [CarAccPartW:0] part_sum;
    fold.part[0] = acc.part[0];
    for (int p = 1; p < CarAccParts; p++) begin
      part_sum = {1'b0, acc.part[p]} + (CarAccPartW + 1)'(acc.carry[p]);
      fold.part[p] = part_sum[CarAccPartW-1:0];
      fold.overflow[p] = part_sum[CarAccPartW];
      fold.ones[p] = &part_sum[CarAccPartW-1:0];
    end
    return fold;
  endfunction

  function automatic car_ahat_t car_acc_finish(car_acc_fold_t fold);
    car_acc_part_t [CarAccParts-1:0] value;
    logic          [CarAccParts-1:0] carry_in;
    value[0]    = fold.part[0];
    carry_in[0] = 1'b0;
    carry_in[1] = 1'b0;
    for (int p = 1; p < CarAccParts; p++) begin
      if (p < CarAccParts - 1) begin
        carry_in[p+1] = fold.overflow[p] || (fold.ones[p] && carry_in[p]);
      end
      value[p] = fold.part[p] + CarAccPartW'(carry_in[p]);
    end
    return value;
  endfunction

endpackage
