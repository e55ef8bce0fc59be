// Texture coordinates, derivatives and level of detail, one uv set of a quad a cycle.
module car_lod
  import car_pkg::*;
#(
  parameter int unsigned Slots = CarSlotsDefault
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           bary_valid_i,
  input  car_bary_out_t  bary_i,
  input  logic           slot_we_i,
  input  car_slot_t      slot_idx_i,
  input  car_lod_slot_t  slot_i,
  output logic           uvq_we_o,
  output car_uvq_entry_t uvq_wdata_o,
  output logic           slot_free_o,
  output logic           busy_o
);

  `include "car_assert.svh"

  localparam int unsigned SlotAddrW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned ShiftW = 5;  // texture size plus the subpixel scale, up to 23
  localparam int unsigned Coords = 2;  // u and v
  localparam int unsigned ExpW = 8;
  localparam int unsigned SubpixShift = CarSubpixBits;

  // Stage times, counted from the operand registers
  localparam int unsigned TimeDu = CarFmulLat + CarFaddLat;
  localparam int unsigned TimeUv = TimeDu + CarFaddLat + 1;
  localparam int unsigned TimeDiff = TimeDu + CarFmulLat;
  localparam int unsigned TimeSum = TimeDiff + 1 + CarFaddLat;
  localparam int unsigned TimeLevel = TimeSum + CarFmulLat;
  localparam int unsigned LevelLat = CarFmulLat + CarFaddLat + 5;  // car_lod_level, input to lod_o
  localparam int unsigned TimeLod = TimeLevel + LevelLat;

  localparam int unsigned ManW = 23;
  localparam logic [CarFpW-1:0] FpMaxFinite = 32'h7f7f_ffff;
  localparam logic [CarFpW-1:0] FpSign = 32'h8000_0000;

  `CAR_ASSERT_INIT(slots_range_a, Slots >= 2 && Slots <= (1 << CarSlotW))

  function automatic logic ends_primitive(car_bary_out_t item);
    return (item.kind == CarItemEnd) || (item.kind == CarItemPrim && item.last);
  endfunction

  function automatic logic is_finite(car_fp_t value);
    return value[CarFpW-2-:ExpW] != '1;
  endfunction

  // Infinity becomes the largest finite value of its sign and NaN becomes zero.
  function automatic car_fp_t make_finite(car_fp_t value);
    if (is_finite(value)) begin
      return value;
    end else if (value[ManW-1:0] != '0) begin
      return CarFpZero;
    end
    return {value[CarFpW-1], FpMaxFinite[CarFpW-2:0]};
  endfunction

  function automatic logic beat_finite(car_uv_data_t data);
    logic finite;
    finite = 1'b1;
    for (int unsigned p = 0; p < CarPixels; p++) begin
      finite &= is_finite(data[p].u) && is_finite(data[p].v);
    end
    return finite;
  endfunction

  // INPUT REGISTER AND SLOT READ
  logic          item_valid_q;
  car_bary_out_t item_q;
  logic          slot_re;
  car_lod_slot_t slot_rdata;

  assign slot_re = bary_valid_i && bary_i.kind == CarItemPrim && bary_i.nuv != 2'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else begin
      item_valid_q <= bary_valid_i;
    end
  end

  // Loaded only on a valid item, so the second set of a quad still finds it in the gap cycle.
  always_ff @(posedge clk_i) begin
    if (bary_valid_i) begin
      item_q <= bary_i;
    end
  end

  car_ram_1r1w #(
    .Width($bits(car_lod_slot_t)),
    .Depth(Slots)
  ) u_slot_ram (
    .clk_i  (clk_i),
    .we_i   (slot_we_i),
    .waddr_i(slot_idx_i[SlotAddrW-1:0]),
    .wdata_i(slot_i),
    .re_i   (slot_re),
    .raddr_i(bary_i.slot[SlotAddrW-1:0]),
    .rdata_o(slot_rdata)
  );

  // SET SEQUENCING
  // The read data holds through the gap cycle because nothing is read then.
  logic               first_set;
  logic               second_set_q;
  logic               issue_valid;
  logic               issue_set;
  logic               free_q;
  car_lod_set_t       set_sel;
  logic         [1:0] near_j;
  logic         [1:0] near_k;

  assign first_set   = item_valid_q && item_q.kind == CarItemPrim && item_q.nuv != 2'd0;
  assign issue_valid = first_set || second_set_q;
  assign issue_set   = second_set_q;
  assign set_sel     = slot_rdata.set[issue_set];

  always_comb begin
    unique case (slot_rdata.near)
      2'd1: begin
        near_j = 2'd2;
        near_k = 2'd0;
      end
      2'd2: begin
        near_j = 2'd0;
        near_k = 2'd1;
      end
      default: begin
        near_j = 2'd1;
        near_k = 2'd2;
      end
    endcase
  end

  // Free one cycle after the item. The second set still uses the read data then, which a write
  // to the freed slot cannot disturb.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_set_q <= 1'b0;
      free_q       <= 1'b0;
    end else begin
      second_set_q <= first_set && item_q.nuv[1];
      free_q       <= item_valid_q && ends_primitive(item_q);
    end
  end

  assign slot_free_o = free_q;

  // OPERAND REGISTERS
  logic                                op_valid_q;
  car_fp_t [CarPixels-1:0]             op_bary_j_q;
  car_fp_t [CarPixels-1:0]             op_bary_k_q;
  car_fp_t [   Coords-1:0]             op_delta_j_q;
  car_fp_t [   Coords-1:0]             op_delta_k_q;
  car_fp_t [   Coords-1:0]             op_anchor_q;
  car_fp_t                             op_qx_q;
  car_fp_t                             op_qy_q;
  car_fp_t [   Coords-1:0]             op_gx_q;
  car_fp_t [   Coords-1:0]             op_gy_q;
  logic                                op_quad_q;
  logic    [CarPixels-1:0]             op_fallback_q;
  car_fp_t [CarPixels-1:0]             op_scale_q;
  logic    [   Coords-1:0][ShiftW-1:0] op_shift_q;
  logic                                op_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue_valid;
    end
  end

  // The FP32 blocks check that their inputs are known from reset on, so the operands are reset
  // and hold between sets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_bary_j_q   <= '0;
      op_bary_k_q   <= '0;
      op_fallback_q <= '0;
      op_scale_q    <= '0;
      op_delta_j_q  <= '0;
      op_delta_k_q  <= '0;
      op_anchor_q   <= '0;
      op_qx_q       <= '0;
      op_qy_q       <= '0;
      op_gx_q       <= '0;
      op_gy_q       <= '0;
      op_quad_q     <= 1'b0;
      op_set_q      <= 1'b0;
      op_shift_q    <= '0;
    end else if (issue_valid) begin
      for (int unsigned p = 0; p < CarPixels; p++) begin
        op_bary_j_q[p]   <= item_q.b[p][near_j];
        op_bary_k_q[p]   <= item_q.b[p][near_k];
        op_fallback_q[p] <= item_q.inv_s[p][CarFpW-2 -: ExpW] == '0;
        op_scale_q[p]    <= slot_rdata.deriv_quad ? CarFpOne : item_q.inv_s[p];
      end
      op_delta_j_q <= {set_sel.dv_j, set_sel.du_j};
      op_delta_k_q <= {set_sel.dv_k, set_sel.du_k};
      op_anchor_q <= {set_sel.vn, set_sel.un};
      op_qx_q <= slot_rdata.qx;
      op_qy_q <= slot_rdata.qy;
      op_gx_q <= {set_sel.gx_v, set_sel.gx_u};
      op_gy_q <= {set_sel.gy_v, set_sel.gy_u};
      op_quad_q <= slot_rdata.deriv_quad;
      op_set_q <= issue_set;
      op_shift_q[0] <= ShiftW'(set_sel.tex.w) + (slot_rdata.deriv_quad ? '0 : ShiftW'(SubpixShift));
      op_shift_q[1] <= ShiftW'(set_sel.tex.h) + (slot_rdata.deriv_quad ? '0 : ShiftW'(SubpixShift));
    end
  end

  // SIDE DATA DELAYS
  car_fp_t [   Coords-1:0]             anchor_du;
  car_fp_t                             qx_du;
  car_fp_t                             qy_du;
  car_fp_t [   Coords-1:0]             gx_diff;
  car_fp_t [   Coords-1:0]             gy_diff;
  logic                                quad_diff;
  logic    [CarPixels-1:0]             fallback_diff;
  car_fp_t [CarPixels-1:0]             scale_sum;
  logic    [   Coords-1:0][ShiftW-1:0] shift_level;

  car_lod_delay #(
    .Width(Coords * CarFpW + 2 * CarFpW),
    .Depth(TimeDu)
  ) u_delay_anchor (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({op_anchor_q, op_qx_q, op_qy_q}),
    .q_o   ({anchor_du, qx_du, qy_du})
  );

  car_lod_delay #(
    .Width(2 * Coords * CarFpW + 1 + CarPixels),
    .Depth(TimeDiff)
  ) u_delay_grad (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({op_gx_q, op_gy_q, op_quad_q, op_fallback_q}),
    .q_o   ({gx_diff, gy_diff, quad_diff, fallback_diff})
  );

  car_lod_delay #(
    .Width(CarPixels * CarFpW),
    .Depth(TimeSum)
  ) u_delay_scale (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (op_scale_q),
    .q_o   (scale_sum)
  );

  car_lod_delay #(
    .Width(Coords * ShiftW),
    .Depth(TimeLevel)
  ) u_delay_shift (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (op_shift_q),
    .q_o   (shift_level)
  );

  // INTERPOLATION AND DERIVATIVES
  car_fp_t [Coords-1:0][CarPixels-1:0] term_j;
  car_fp_t [Coords-1:0][CarPixels-1:0] term_k;
  car_fp_t [Coords-1:0][CarPixels-1:0] delta;
  car_fp_t [Coords-1:0][CarPixels-1:0] delta_late;
  car_fp_t [Coords-1:0][CarPixels-1:0] coord;
  car_fp_t [Coords-1:0][CarPixels-1:0] coord_q;
  car_fp_t [Coords-1:0][CarPixels-1:0] slope_x;
  car_fp_t [Coords-1:0][CarPixels-1:0] slope_y;
  car_fp_t [Coords-1:0][CarPixels-1:0] diff_x_a_q;
  car_fp_t [Coords-1:0][CarPixels-1:0] diff_x_b_q;
  car_fp_t [Coords-1:0][CarPixels-1:0] diff_y_a_q;
  car_fp_t [Coords-1:0][CarPixels-1:0] diff_y_b_q;
  car_fp_t [Coords-1:0][CarPixels-1:0] sum_x;
  car_fp_t [Coords-1:0][CarPixels-1:0] sum_y;
  car_fp_t [Coords-1:0][CarPixels-1:0] deriv_x;
  car_fp_t [Coords-1:0][CarPixels-1:0] deriv_y;

  for (genvar c = 0; c < Coords; c++) begin : gen_coord
    for (genvar p = 0; p < CarPixels; p++) begin : gen_pixel
      // Neighbours across the quad
      localparam int unsigned RowLeft = p & 2;
      localparam int unsigned RowRight = p | 1;
      localparam int unsigned ColTop = p & 1;
      localparam int unsigned ColBot = p | 2;

      // B_J DU_J + B_K DU_K
      car_fp_mul u_term_j (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (op_bary_j_q[p]),
        .b_i    (op_delta_j_q[c]),
        .valid_o(),
        .p_o    (term_j[c][p])
      );

      car_fp_mul u_term_k (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (op_bary_k_q[p]),
        .b_i    (op_delta_k_q[c]),
        .valid_o(),
        .p_o    (term_k[c][p])
      );

      car_fp_add u_delta (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (term_j[c][p]),
        .b_i    (term_k[c][p]),
        .valid_o(),
        .s_o    (delta[c][p])
      );

      // COORDINATE
      car_fp_add u_coord (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (anchor_du[c]),
        .b_i    (delta[c][p]),
        .valid_o(),
        .s_o    (coord[c][p])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          coord_q[c][p] <= CarFpZero;
        end else begin
          coord_q[c][p] <= make_finite(coord[c][p]);
        end
      end

      // DELTA TIMES Q
      car_fp_mul u_slope_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (delta[c][p]),
        .b_i    (qx_du),
        .valid_o(),
        .p_o    (slope_x[c][p])
      );

      car_fp_mul u_slope_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (delta[c][p]),
        .b_i    (qy_du),
        .valid_o(),
        .p_o    (slope_y[c][p])
      );

      car_lod_delay #(
        .Width(CarFpW),
        .Depth(CarFmulLat)
      ) u_delay_delta (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (delta[c][p]),
        .q_o   (delta_late[c][p])
      );

      // DIFFERENCE OPERANDS
      // Analytic mode takes G - delta Q, quad mode the neighbour differences of delta. A
      // fallback pixel adds two zeros, so an overflowed product cannot turn into NaN.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          diff_x_a_q[c][p] <= CarFpZero;
          diff_x_b_q[c][p] <= CarFpZero;
          diff_y_a_q[c][p] <= CarFpZero;
          diff_y_b_q[c][p] <= CarFpZero;
        end else if (quad_diff) begin
          diff_x_a_q[c][p] <= delta_late[c][RowRight];
          diff_x_b_q[c][p] <= delta_late[c][RowLeft] ^ FpSign;
          diff_y_a_q[c][p] <= delta_late[c][ColBot];
          diff_y_b_q[c][p] <= delta_late[c][ColTop] ^ FpSign;
        end else if (fallback_diff[p]) begin
          diff_x_a_q[c][p] <= CarFpZero;
          diff_x_b_q[c][p] <= CarFpZero;
          diff_y_a_q[c][p] <= CarFpZero;
          diff_y_b_q[c][p] <= CarFpZero;
        end else begin
          diff_x_a_q[c][p] <= gx_diff[c];
          diff_x_b_q[c][p] <= slope_x[c][p] ^ FpSign;
          diff_y_a_q[c][p] <= gy_diff[c];
          diff_y_b_q[c][p] <= slope_y[c][p] ^ FpSign;
        end
      end

      car_fp_add u_sum_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (diff_x_a_q[c][p]),
        .b_i    (diff_x_b_q[c][p]),
        .valid_o(),
        .s_o    (sum_x[c][p])
      );

      car_fp_add u_sum_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (diff_y_a_q[c][p]),
        .b_i    (diff_y_b_q[c][p]),
        .valid_o(),
        .s_o    (sum_y[c][p])
      );

      // TIMES 1/S, OR ONE IN QUAD MODE
      car_fp_mul u_deriv_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (sum_x[c][p]),
        .b_i    (scale_sum[p]),
        .valid_o(),
        .p_o    (deriv_x[c][p])
      );

      car_fp_mul u_deriv_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (sum_y[c][p]),
        .b_i    (scale_sum[p]),
        .valid_o(),
        .p_o    (deriv_y[c][p])
      );
    end
  end

  // LEVEL OF DETAIL
  car_lod_t [CarPixels-1:0] lod;

  for (genvar p = 0; p < CarPixels; p++) begin : gen_level
    car_lod_level #(
      .ShiftW(ShiftW)
    ) u_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dudx_i   (deriv_x[0][p]),
      .dudy_i   (deriv_y[0][p]),
      .dvdx_i   (deriv_x[1][p]),
      .dvdy_i   (deriv_y[1][p]),
      .shift_u_i(shift_level[0]),
      .shift_v_i(shift_level[1]),
      .lod_o    (lod[p])
    );
  end

  // UV ALIGNMENT
  car_fp_t [Coords-1:0][CarPixels-1:0] coord_out;

  car_lod_delay #(
    .Width(Coords * CarPixels * CarFpW),
    .Depth(TimeLod - TimeUv)
  ) u_delay_coord (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (coord_q),
    .q_o   (coord_out)
  );

  // VALID AND SET INDEX
  logic [TimeLod-1:0] out_valid_q;
  logic               out_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[TimeLod-2:0], op_valid_q};
    end
  end

  car_lod_delay #(
    .Width(1),
    .Depth(TimeLod)
  ) u_delay_set (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (op_set_q),
    .q_o   (out_set)
  );

  // UV BEAT
  car_uv_data_t uv_data;
  car_uv_user_t uv_user;

  always_comb begin
    for (int unsigned p = 0; p < CarPixels; p++) begin
      uv_data[p].u = coord_out[0][p];
      uv_data[p].v = coord_out[1][p];
    end
    uv_user      = '0;
    uv_user.lod  = lod;
    uv_user.set  = out_set;
    uv_user.kind = CarBeatUv;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uvq_we_o <= 1'b0;
    end else begin
      uvq_we_o <= out_valid_q[TimeLod-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uvq_wdata_o <= '0;
    end else begin
      uvq_wdata_o.user <= uv_user;
      uvq_wdata_o.data <= uv_data;
    end
  end

  assign busy_o = item_valid_q || second_set_q || free_q || op_valid_q || (|out_valid_q) ||
                  uvq_we_o;

  // CHECKS
  `CAR_ASSERT_INIT(stage_order_a, TimeLod > TimeUv)

  `CAR_ASSERT_KNOWN(bary_valid_known_a, bary_valid_i)
  `CAR_ASSERT_KNOWN(slot_we_known_a, slot_we_i)
  `CAR_ASSERT_KNOWN(uvq_we_known_a, uvq_we_o)
  `CAR_ASSERT_KNOWN(slot_free_known_a, slot_free_o)
  `CAR_ASSERT_KNOWN(busy_known_a, busy_o)

  `CAR_ASSERT(gap_after_two_sets_a,
              bary_valid_i && bary_i.kind == CarItemPrim && bary_i.nuv[1] |=> !bary_valid_i)
  `CAR_ASSERT(item_kind_a, bary_valid_i |-> bary_i.kind != CarItemRsvd)
  `CAR_ASSERT(slot_in_use_not_written_a, slot_re && slot_we_i |-> slot_idx_i != bary_i.slot)
  `CAR_ASSERT(near_range_a, first_set |-> slot_rdata.near != 2'd3)
  `CAR_ASSERT(uv_finite_a, uvq_we_o |-> beat_finite(car_uv_data_t'(uvq_wdata_o.data)))
  `CAR_ASSERT(free_per_end_a, bary_valid_i && ends_primitive(bary_i) |-> ##2 slot_free_o)
  `CAR_ASSERT(free_has_end_a, slot_free_o |-> $past(bary_valid_i && ends_primitive(bary_i), 2))

  `CAR_COVER(two_sets_c, second_set_q)
  `CAR_COVER(quad_mode_c, op_valid_q && op_quad_q)
  `CAR_COVER(fallback_c, op_valid_q && !op_quad_q && op_fallback_q != '0)
  `CAR_COVER(end_item_c, bary_valid_i && bary_i.kind == CarItemEnd)
  `CAR_COVER(token_item_c, bary_valid_i && bary_i.kind == CarItemToken)

endmodule
