// Edge values at the first bin's corner, from those at the first tile and the corner's offset.
module car_bin_front_corner
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_front_pkg::*;
(
    input  logic                clk_i,
    input  logic                adv_i,    // every stage moves on
    input  logic          [2:0] stage_i,  // a triangle sits in front stage 7, 8 or 9
    input  car_ab_t       [2:0] alpha_i,  // with stage 7
    input  car_ab_t       [2:0] beta_i,
    input  car_edge_t     [2:0] e_i,      // at the first tile's origin
    input  car_bin_geom_t       geom_i,
    input  car_bin_off_t        dx_i,     // bin corner less tile origin, in pixels
    input  car_bin_off_t        dy_i,
    output car_bin_tri_t        tri_o,    // after stage 9
    output car_bin_num_t        bins_o
);

  // E at the tile origin plus alpha 256 dx + beta 256 dy gives E at the top-left subpixel of
  // the first bin. Stage 8 of the front end reduces E and one row per offset bit to two rows,
  // and stage 9 adds them in segments.
  localparam int unsigned OffW = CarBinOffW;
  localparam int unsigned OffBits = OffW - 1;  // magnitude bits of an offset
  localparam int unsigned CornerRows = 2 * OffW + 2;

  typedef logic [CarBinEdgeW-1:0] wide_t;

  car_ab_t       [2:0]                                  s8_alpha_q;
  car_ab_t       [2:0]                                  s8_beta_q;
  car_edge_t     [2:0]                                  s8_e_q;
  car_bin_geom_t                                        s8_geom_q;
  car_bin_off_t                                         s8_dx_q;
  car_bin_off_t                                         s8_dy_q;
  car_ab_t       [2:0]                                  s9_alpha_q;
  car_ab_t       [2:0]                                  s9_beta_q;
  wide_t         [2:0]                                  s9_sum_q;
  wide_t         [2:0]                                  s9_carry_q;
  car_bin_geom_t                                        s9_geom_q;
  car_bin_tri_t                                         out_tri_q;
  car_bin_num_t                                         out_bins_q;

  // A negative offset bit adds ~alpha shifted, plus one at the shift
  logic          [2:0][CornerRows-1:0][CarBinEdgeW-1:0] corner_rows;
  wide_t         [2:0]                                  corner_sum;
  wide_t         [2:0]                                  corner_carry;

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
      corner_rows[i][OffBits] = s8_dx_q[OffBits] ? (~alpha_wide) << (CarSubpixBits + OffBits) : '0;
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
    if (adv_i && stage_i[0]) begin
      s8_alpha_q <= alpha_i;
      s8_beta_q  <= beta_i;
      s8_e_q     <= e_i;
      s8_geom_q  <= geom_i;
      s8_dx_q    <= dx_i;
      s8_dy_q    <= dy_i;
    end
    if (adv_i && stage_i[1]) begin
      s9_alpha_q <= s8_alpha_q;
      s9_beta_q  <= s8_beta_q;
      s9_sum_q   <= corner_sum;
      s9_carry_q <= corner_carry;
      s9_geom_q  <= s8_geom_q;
    end
    if (adv_i && stage_i[2]) begin
      out_tri_q         <= '0;
      out_tri_q.prim_id <= s9_geom_q.prim_id;
      out_tri_q.alpha   <= s9_alpha_q;
      out_tri_q.beta    <= s9_beta_q;
      out_tri_q.bx0     <= s9_geom_q.bx0;
      out_tri_q.by0     <= s9_geom_q.by0;
      out_tri_q.bx1     <= s9_geom_q.bx1;
      out_tri_q.by1     <= s9_geom_q.by1;
      for (int i = 0; i < 3; i++) begin
        out_tri_q.e[i] <=
            car_bin_edge_t'(car_segment_add(CarSegAddW'(s9_sum_q[i]), CarSegAddW'(s9_carry_q[i])));
      end
      out_bins_q <= s9_geom_q.box_bins;
    end
  end

  assign tri_o  = out_tri_q;
  assign bins_o = out_bins_q;

endmodule
