// Split edge values, bin probes and the triangle record of the binner's bin walk.
package car_bin_walk_pkg;

  import car_pkg::*;
  import car_bin_pkg::*;

  localparam int unsigned CarBinSplitLowW = CarBinEdgeW / 2;
  localparam int unsigned CarBinSplitHighW = CarBinEdgeW - CarBinSplitLowW;
  localparam int unsigned CarBinLeapShift = 3;  // a leap crosses eight bins
  localparam int unsigned CarBinLeapBins = 1 << CarBinLeapShift;

  // Edge value at a bin's best corner, with the carry out of its low half held for one step, so
  // no add in the loop is wider than 26 bits. Its value is (high + carry) 2^26 + low.
  typedef struct packed {
    logic [CarBinSplitHighW-1:0] high;
    logic [CarBinSplitLowW-1:0]  low;
    logic                        carry;
  } car_bin_split_t;

  // Values of one bin on the three edges, with their signs
  typedef struct packed {
    car_bin_split_t [2:0] value;
    logic    [2:0] negative;
  } car_bin_probe_t;

  // A bin and the four bins whose values are held with it
  typedef struct packed {
    car_bin_probe_t here;
    car_bin_probe_t left;
    car_bin_probe_t right;
    car_bin_probe_t below;
    car_bin_probe_t leap;   // eight bins right
  } car_bin_probe_set_t;

  // Fields a triangle keeps for its whole walk
  typedef struct packed {
    car_bin_item_e                kind;
    logic                         bank;
    logic                         last_pass;
    car_bin_rec_t                 record;
    car_prim_id_t                 prim_id;
    car_bin_tok_t                 token;
    car_bin_coord_t               bx0;
    car_bin_coord_t               by0;
    car_bin_coord_t               bx1;
    car_bin_coord_t               by1;
    car_bin_num_t                 box_bins;
    car_bin_idx_t                 columns;
    car_bin_edge_t [2:0]          step_x;       // alpha 256 BW
    car_bin_edge_t [2:0]          step_y;       // beta 256 BH
    car_bin_edge_t [2:0]          step_leap;    // alpha 256 BW times eight
    logic signed [CarBinCoordW:0] leap_max;     // last column a leap may land on
    logic [2:0]                   worse_left;   // alpha >= 0
    logic [2:0]                   worse_right;  // alpha <= 0
  } car_bin_walk_tri_t;

  function automatic car_bin_split_t car_bin_split_load(car_bin_edge_t value);
    car_bin_split_t f;
    f.high  = value[CarBinEdgeW-1:CarBinSplitLowW];
    f.low   = value[CarBinSplitLowW-1:0];
    f.carry = 1'b0;
    return f;
  endfunction

  // A subtract passes the inverted step with carry_in set
  function automatic car_bin_split_t car_bin_split_add(car_bin_split_t f, car_bin_edge_t step,
                                                       logic carry_in);
    car_bin_split_t                     sum;
    logic           [CarBinSplitLowW:0] low;
    low = {1'b0, f.low} + {1'b0, step[CarBinSplitLowW-1:0]} + (CarBinSplitLowW + 1)'(carry_in);
    sum.high = f.high + step[CarBinEdgeW-1:CarBinSplitLowW] + CarBinSplitHighW'(f.carry);
    sum.low = low[CarBinSplitLowW-1:0];
    sum.carry = low[CarBinSplitLowW];
    return sum;
  endfunction

  // The held carry changes the sign only when it ripples through the whole high half.
  function automatic logic car_bin_split_negative(logic [CarBinSplitHighW-1:0] high, logic carry);
    return high[CarBinSplitHighW-1] ^ (carry && (&high[CarBinSplitHighW-2:0]));
  endfunction

  function automatic logic [2:0] car_bin_split_signs(car_bin_split_t [2:0] f);
    logic [2:0] signs;
    for (int i = 0; i < 3; i++) begin
      signs[i] = car_bin_split_negative(f[i].high, f[i].carry);
    end
    return signs;
  endfunction

  function automatic car_bin_probe_t car_bin_probe(car_bin_split_t [2:0] value);
    car_bin_probe_t bin;
    bin.value    = value;
    bin.negative = car_bin_split_signs(value);
    return bin;
  endfunction

  function automatic car_bin_probe_set_t car_bin_probe_set(
      car_bin_split_t [2:0] here, car_bin_split_t [2:0] left, car_bin_split_t [2:0] right,
      car_bin_split_t [2:0] below, car_bin_split_t [2:0] leap);
    car_bin_probe_set_t set;
    set.here  = car_bin_probe(here);
    set.left  = car_bin_probe(left);
    set.right = car_bin_probe(right);
    set.below = car_bin_probe(below);
    set.leap  = car_bin_probe(leap);
    return set;
  endfunction

endpackage
