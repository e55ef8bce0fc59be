// Vertex beat unpack: denormal flush, field checks and snap to signed 16.8.
module car_setup_vertex
  import car_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input logic [CarAxisDataW-1:0] data_i,
    input logic check_i,  // a vertex beat is held
    output logic [CarAxisDataW-1:0] data_o,  // beat as received
    output car_vertex_beat_t vertex_o,  // flushed, x and y snapped and sign-extended
    output logic guard_o,  // x or y outside the guard band
    output logic core_bad_o,  // x, y, z or w not finite, or w <= 0
    output logic [CarUvSets-1:0] set_bad_o  // u or v of a set not finite
);

  `include "car_assert.svh"

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned WideW = CarFixW + CarFixW + 1;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [ExpW-1:0] ExpUnit = 8'd142;  // x*256 = mantissa when the exponent is 142

  typedef struct packed {
    logic               sign;
    logic               big;   // magnitude at least 2^24
    logic               inc;   // round up
    logic [CarFixW-1:0] mag;   // truncated magnitude
  } snap_t;

  // SNAP, FIRST HALF
  function automatic snap_t snap_shift(car_fp_t fp);
    snap_t              snap;
    logic  [  ExpW-1:0] exponent;
    logic  [  ExpW-1:0] shift;
    logic  [ShiftW-1:0] shift_clamped;
    logic  [ WideW-1:0] wide;
    logic               round_bit;
    logic               sticky;
    exponent      = fp[CarFpW-2-:ExpW];
    shift         = ExpUnit - exponent;
    shift_clamped = (shift > ExpW'((1 << ShiftW) - 1)) ? '1 : shift[ShiftW-1:0];
    wide          = {1'b1, fp[FracW-1:0], {(CarFixW + 1) {1'b0}}} >> shift_clamped;
    round_bit     = wide[CarFixW];
    sticky        = |wide[CarFixW-1:0];
    snap.sign     = fp[CarFpW-1];
    snap.big      = exponent > ExpUnit;
    snap.mag      = wide[WideW-1-:CarFixW];
    snap.inc      = round_bit & (sticky | snap.mag[0]);
    // Zero and denormals flush to signed zero
    if (exponent == '0) begin
      snap.mag = '0;
      snap.inc = 1'b0;
    end
    return snap;
  endfunction

  function automatic car_fp_t flush(car_fp_t fp);
    return (fp[CarFpW-2-:ExpW] == '0) ? {fp[CarFpW-1], {(CarFpW - 1) {1'b0}}} : fp;
  endfunction

  function automatic logic not_finite(car_fp_t fp);
    return fp[CarFpW-2-:ExpW] == ExpMax;
  endfunction

  // STAGE REGISTERS
  car_vertex_beat_t                    beat_in;
  snap_t                               snap_x_q;
  snap_t                               snap_y_q;
  logic             [CarAxisDataW-1:0] data_q;

  assign beat_in = car_vertex_beat_t'(data_i);

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      data_q   <= data_i;
      snap_x_q <= snap_shift(beat_in.x);
      snap_y_q <= snap_shift(beat_in.y);
    end
  end

  // SNAP, SECOND HALF
  // One adder applies the sign and the rounding increment, as -(mag + inc) = ~mag + !inc.
  logic signed [CarFixW:0] round_x;
  logic signed [CarFixW:0] round_y;

  always_comb begin
    round_x = ({1'b0, snap_x_q.mag} ^ {(CarFixW + 1) {snap_x_q.sign}})
            + (CarFixW + 1)'(snap_x_q.inc ^ snap_x_q.sign);
    round_y = ({1'b0, snap_y_q.mag} ^ {(CarFixW + 1) {snap_y_q.sign}})
            + (CarFixW + 1)'(snap_y_q.inc ^ snap_y_q.sign);
  end

  assign guard_o = snap_x_q.big
                 | snap_y_q.big
                 | (round_x[CarFixW] != round_x[CarFixW-1])
                 | (round_y[CarFixW] != round_y[CarFixW-1]);

  // FIELD CHECKS
  car_vertex_beat_t beat_q;
  car_fp_t          w_flushed;

  assign beat_q = car_vertex_beat_t'(data_q);
  assign w_flushed = flush(beat_q.w);

  logic position_bad;
  logic depth_bad;
  logic w_not_positive;

  assign position_bad   = not_finite(beat_q.x) | not_finite(beat_q.y);
  assign depth_bad      = not_finite(beat_q.z) | not_finite(beat_q.w);
  assign w_not_positive = w_flushed[CarFpW-1] | (w_flushed[CarFpW-2:0] == '0);
  assign core_bad_o     = position_bad | depth_bad | w_not_positive;

  assign set_bad_o[0]   = not_finite(beat_q.u0) | not_finite(beat_q.v0);
  assign set_bad_o[1]   = not_finite(beat_q.u1) | not_finite(beat_q.v1);

  // OUTPUTS
  always_comb begin
    vertex_o    = '0;
    vertex_o.x  = CarFpW'(signed'(round_x[CarFixW-1:0]));
    vertex_o.y  = CarFpW'(signed'(round_y[CarFixW-1:0]));
    vertex_o.z  = flush(beat_q.z);
    vertex_o.w  = w_flushed;
    vertex_o.u0 = flush(beat_q.u0);
    vertex_o.v0 = flush(beat_q.v0);
    vertex_o.u1 = flush(beat_q.u1);
    vertex_o.v1 = flush(beat_q.v1);
  end

  assign data_o = data_q;

  // ASSERTIONS
  `CAR_ASSERT(vertex_known_a, check_i |-> !$isunknown({vertex_o, guard_o, core_bad_o, set_bad_o}))

endmodule
