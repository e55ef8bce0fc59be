// Probe expansion: each pixel's probes along its major axis on one or two levels, one a cycle.
module car_tex_probe
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  car_tex_foot_t  in_i,
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output car_tex_probe_t out_o,
    output logic           busy_o
);

  `include "car_assert.svh"

  localparam int unsigned IndexW = 4;  // probe index k, 0 to 15
  // An item holds its credit through the operand register, the multiplier, the adder and the
  // FIFO head, and for two cycles more once a held output has filled the FIFO's output register,
  // so that pushes go through its RAM. This is the least depth that issues one probe a cycle on
  // that way, so a cycle in which car_tex_addr holds its ready costs no more than itself.
  localparam int unsigned OutDepth = CarFmulLat + CarFaddLat + 5;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  // The FIFO's RAM takes the next power of two of entries, of which the credits use OutDepth, so
  // that no read address passes its end. Past the end the reference of the layout's equivalence
  // check reads x, and the check then has to prove the pointers in range, which took it up to
  // its whole budget.
  localparam int unsigned RamDepth = 1 << $clog2(OutDepth);

  localparam car_fp_t FpNegZero = 32'h8000_0000;
  localparam logic [CarTexLevelWtW-1:0] WeightFull = 9'd256;

  // Probe fields beside the FP32 chain
  typedef struct packed {
    car_tex_req_info_t         req;
    logic                      marker;
    logic                      req_last;
    logic                      pixel_first;
    logic                      pixel_last;
    logic [1:0]                pixel;
    car_tex_slot_t             slot;
    car_tex_aniso_t            probes;
    car_tex_filter_e           filter;
    car_tex_level_t            level;
    logic [CarTexLevelWtW-1:0] level_weight;
  } tail_t;

  typedef struct packed {
    tail_t   tail;
    logic    single;  // N = 1, coordinates pass unchanged
    car_fp_t u;
    car_fp_t v;
  } side_t;

  // EXPANSION
  logic    [CreditW-1:0] credit_q;
  logic    [ IndexW-1:0] index_q;
  logic                  upper_q;  // second level of the pixel
  logic                  credit_ok;
  logic                  issue;
  logic    [ IndexW-1:0] probes_m1;
  logic                  pixel_last;
  car_fp_t               coef;
  side_t                 side;

  assign credit_ok  = credit_q < CreditW'(OutDepth);
  assign issue      = in_valid_i && credit_ok;
  assign probes_m1  = IndexW'(in_i.probes - 1'b1);
  assign pixel_last = (index_q == probes_m1) && (upper_q || !in_i.two_levels);
  assign in_ready_o = issue && pixel_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      upper_q <= 1'b0;
    end else if (issue) begin
      if (pixel_last) begin
        index_q <= '0;
        upper_q <= 1'b0;
      end else if (in_i.two_levels && !upper_q) begin
        upper_q <= 1'b1;
      end else begin
        index_q <= index_q + 1'b1;
        upper_q <= 1'b0;
      end
    end
  end

  car_tex_probe_coef_table u_coef (
      .probes_m1_i(probes_m1),
      .index_i    (index_q),
      .coef_o     (coef)
  );

  always_comb begin
    side.tail.req         = in_i.req;
    side.tail.marker      = in_i.marker;
    side.tail.req_last    = in_i.req_last && pixel_last;
    side.tail.pixel_first = (index_q == '0) && !upper_q;
    side.tail.pixel_last  = pixel_last;
    side.tail.pixel       = in_i.pixel;
    side.tail.slot        = in_i.slot;
    side.tail.probes      = in_i.probes;
    side.tail.filter      = in_i.filter;
    side.tail.level       = in_i.level + CarTexLevelW'(upper_q);
    if (!in_i.two_levels) begin
      side.tail.level_weight = WeightFull;
    end else if (upper_q) begin
      side.tail.level_weight = CarTexLevelWtW'(in_i.level_frac);
    end else begin
      side.tail.level_weight = WeightFull - CarTexLevelWtW'(in_i.level_frac);
    end
    side.single = probes_m1 == '0;
    side.u      = in_i.u;
    side.v      = in_i.v;
  end

  // OPERAND REGISTER
  logic    op_valid_q;
  side_t   op_side_q;
  car_fp_t op_coef_q;
  car_fp_t op_du_q;
  car_fp_t op_dv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_side_q <= side;
      op_coef_q <= coef;
      op_du_q   <= in_i.du;
      op_dv_q   <= in_i.dv;
    end
  end

  // OFFSETS ALONG THE MAJOR AXIS
  logic          offset_valid;
  car_fp_t [1:0] offset;
  logic    [1:0] offset_fp_valid;
  side_t         mid_side;
  car_fp_t [1:0] addend;
  car_fp_t [1:0] anchor;

  car_fp_mul u_offset_u (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q),
      .a_i    (op_coef_q),
      .b_i    (op_du_q),
      .valid_o(offset_fp_valid[0]),
      .p_o    (offset[0])
  );

  car_fp_mul u_offset_v (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q),
      .a_i    (op_coef_q),
      .b_i    (op_dv_q),
      .valid_o(offset_fp_valid[1]),
      .p_o    (offset[1])
  );

  car_delay #(
      .Width ($bits(side_t)),
      .Cycles(CarFmulLat)
  ) u_mid_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q),
      .d_i    (op_side_q),
      .valid_o(offset_valid),
      .q_o    (mid_side)
  );

  // A single probe adds -0, which leaves every coordinate as it is, zeros included.
  assign anchor = {mid_side.v, mid_side.u};
  assign addend = mid_side.single ? {FpNegZero, FpNegZero} : offset;

  // PROBE COORDINATES
  logic          coord_valid;
  logic    [1:0] coord_fp_valid;
  car_fp_t [1:0] coord;
  tail_t         tail;

  for (genvar c = 0; c < 2; c++) begin : gen_coord
    car_fp_add u_coord (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(offset_valid),
        .a_i    (anchor[c]),
        .b_i    (addend[c]),
        .valid_o(coord_fp_valid[c]),
        .s_o    (coord[c])
    );
  end

  car_delay #(
      .Width ($bits(tail_t)),
      .Cycles(CarFaddLat)
  ) u_tail_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(offset_valid),
      .d_i    (mid_side.tail),
      .valid_o(coord_valid),
      .q_o    (tail)
  );

  // OUTPUT FIFO
  car_tex_probe_t probe;
  logic           fifo_full;
  logic           fifo_empty;
  logic           pop;

  always_comb begin
    probe.req          = tail.req;
    probe.marker       = tail.marker;
    probe.req_last     = tail.req_last;
    probe.pixel_first  = tail.pixel_first;
    probe.pixel_last   = tail.pixel_last;
    probe.pixel        = tail.pixel;
    probe.slot         = tail.slot;
    probe.u            = coord[0];
    probe.v            = coord[1];
    probe.probes       = tail.probes;
    probe.filter       = tail.filter;
    probe.level        = tail.level;
    probe.level_weight = tail.level_weight;
  end

  car_fifo #(
      .Width($bits(car_tex_probe_t)),
      .Depth(RamDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (coord_valid),
      .data_i (probe),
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
      credit_q <= credit_q + CreditW'(issue) - CreditW'(pop);
    end
  end

  assign busy_o = (credit_q != '0) || (index_q != '0) || upper_q;

  // CHECKS
  `CAR_ASSERT(probe_credit_bound_a, 32'(credit_q) <= OutDepth)
  `CAR_ASSERT(probe_fifo_room_a, coord_valid |-> !fifo_full)
  `CAR_ASSERT(probe_fp_valid_a,
              (offset_fp_valid == {2{offset_valid}}) && (coord_fp_valid == {2{coord_valid}}))
  `CAR_ASSERT(
      probe_count_a,
      in_valid_i |-> (in_i.probes >= CarTexAnisoW'(1) && in_i.probes <= CarTexAnisoW'(CarTexAnisoMax)))
  `CAR_ASSERT(probe_index_a, in_valid_i |-> index_q <= probes_m1)
  `CAR_ASSERT(probe_marker_single_a, (in_valid_i && in_i.marker) |-> (pixel_last && in_i.req_last))
  `CAR_ASSERT(probe_in_stable_a, (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_i)))
  `CAR_ASSERT(probe_out_stable_a, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `CAR_ASSERT_KNOWN(probe_in_ready_known_a, in_ready_o)
  `CAR_ASSERT_KNOWN(probe_out_valid_known_a, out_valid_o)
  `CAR_ASSERT(probe_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `CAR_COVER(probe_sixteen_c, issue && probes_m1 == 4'd15 && pixel_last)
  `CAR_COVER(probe_two_levels_c, issue && in_i.two_levels && upper_q)

endmodule
