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
  localparam int unsigned ShiftW = 9;  // texture size, subpixel scale and deriv_exp, up to 278
  localparam int unsigned Coords = 2;  // u and v
  localparam int unsigned ExpW = 8;
  localparam int unsigned IndexW = 8;
  localparam int unsigned Log2FracW = 12;
  localparam int unsigned SubpixShift = CarSubpixBits;

  // Stage times, counted from the operand registers
  localparam int unsigned TimeDu = CarFmulLat + CarFaddLat;
  localparam int unsigned TimeUv = TimeDu + CarFaddLat + 1;
  localparam int unsigned TimeDiff = TimeDu + CarFmulLat;
  localparam int unsigned TimeSum = TimeDiff + 1 + CarFaddLat;
  localparam int unsigned LevelLat = CarFmulLat + CarFaddLat + 7;  // car_lod_level, input to lod_o
  localparam int unsigned TimeLevel = TimeSum + LevelLat;
  // The uv beat keeps the latency that the queue sizes and throughput figures were set for. The
  // level block finishes earlier, and its result waits in a short delay line.
  localparam int unsigned TimeLod = 4 * CarFmulLat + 3 * CarFaddLat + 6;

  localparam int unsigned ManW = 23;
  localparam logic [CarFpW-1:0] FpMaxFinite = 32'h7f7f_ffff;
  localparam logic [CarFpW-1:0] FpSign = 32'h8000_0000;
  localparam logic [ExpW-1:0] ExpOne = 8'd127;

  `CAR_ASSERT_INIT(slots_range_a, Slots >= 2 && Slots <= (1 << CarSlotW))

  function automatic logic ends_primitive(car_bary_out_t item);
    return (item.kind == CarItemEnd) || (item.kind == CarItemPrim && item.last);
  endfunction

  function automatic logic is_finite(car_fp_t value);
    return value[CarFpW-2-:ExpW] != '1;
  endfunction

  // Multiply by 2^-shift, flushing below the normal range. Infinity and NaN pass unchanged.
  function automatic car_fp_t scale_down(car_fp_t value, logic [ExpW-1:0] shift);
    car_fp_t result;
    result = value;
    if (is_finite(value)) begin
      if (value[CarFpW-2-:ExpW] <= shift) begin
        result[CarFpW-2:0] = '0;
      end else begin
        result[CarFpW-2-:ExpW] = value[CarFpW-2-:ExpW] - shift;
      end
    end
    return result;
  endfunction

  // Multiply by 2^shift. The caller keeps the result below 2^128, and zero stays zero.
  function automatic car_fp_t scale_up(car_fp_t value, logic [ExpW-1:0] shift);
    car_fp_t result;
    result = value;
    if (value[CarFpW-2-:ExpW] != '0) begin
      result[CarFpW-2-:ExpW] = value[CarFpW-2-:ExpW] + shift;
    end
    return result;
  endfunction

  function automatic logic [ExpW-1:0] exp_max(logic [ExpW-1:0] a, logic [ExpW-1:0] b);
    return (a > b) ? a : b;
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
  logic         first_set;
  logic         second_set_q;
  logic         issue_valid;
  logic         issue_set;
  logic         free_q;
  car_lod_set_t set_sel;

  assign first_set   = item_valid_q && item_q.kind == CarItemPrim && item_q.nuv != 2'd0;
  assign issue_valid = first_set || second_set_q;
  assign issue_set   = second_set_q;
  assign set_sel     = slot_rdata.set[issue_set];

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

  // ANCHOR SELECTION
  car_fp_t [CarPixels-1:0] bary_j;
  car_fp_t [CarPixels-1:0] bary_k;

  always_comb begin
    for (int unsigned p = 0; p < CarPixels; p++) begin
      unique case (slot_rdata.near)
        2'd1: begin
          bary_j[p] = item_q.b[p][2];
          bary_k[p] = item_q.b[p][0];
        end
        2'd2: begin
          bary_j[p] = item_q.b[p][0];
          bary_k[p] = item_q.b[p][1];
        end
        default: begin
          bary_j[p] = item_q.b[p][1];
          bary_k[p] = item_q.b[p][2];
        end
      endcase
    end
  end

  // COMMON FACTOR OF THE DERIVATIVES
  // 1/S goes to the level block as an exponent and the log2 of its mantissa. Quad mode uses one.
  logic [CarPixels-1:0][Log2FracW-1:0] inv_s_log;

  for (genvar p = 0; p < CarPixels; p++) begin : gen_inv_s_log
    car_lod_log2_table u_inv_s_log (
      .index_i(item_q.inv_s[p][ManW-1-:IndexW]),
      .log2_o (inv_s_log[p])
    );
  end

  // OPERAND REGISTERS
  logic                                   op_valid_q;
  car_fp_t [CarPixels-1:0]                op_bary_j_q;
  car_fp_t [CarPixels-1:0]                op_bary_k_q;
  car_fp_t [   Coords-1:0]                op_delta_j_q;
  car_fp_t [   Coords-1:0]                op_delta_k_q;
  car_fp_t [   Coords-1:0]                op_anchor_q;
  car_fp_t                                op_qx_q;
  car_fp_t                                op_qy_q;
  car_fp_t [   Coords-1:0]                op_gx_q;
  car_fp_t [   Coords-1:0]                op_gy_q;
  logic                                   op_quad_q;
  logic    [CarPixels-1:0]                op_fallback_q;
  logic    [CarPixels-1:0][     ExpW-1:0] op_scale_exp_q;
  logic    [CarPixels-1:0][Log2FracW-1:0] op_scale_log_q;
  logic    [   Coords-1:0][   ShiftW-1:0] op_shift_q;
  logic                                   op_set_q;
  logic    [     ExpW-1:0]                op_lift_q;
  logic    [   ShiftW-1:0]                shift_extra;
  logic    [     ExpW-1:0]                diff_top;
  logic    [     ExpW-1:0]                lift;
  logic    [     ExpW-1:0]                q_shift;

  // Analytic derivatives step per subpixel and carry the 2^-deriv_exp of the set's constants.
  assign shift_extra = slot_rdata.deriv_quad ? '0 :
                       ShiftW'(SubpixShift) + ShiftW'(set_sel.deriv_exp);

  // DIFFERENCE LIFT
  // A set whose differences are all below one is lifted by 2^lift, so that the terms b_j du_j
  // and b_k du_k stay clear of the denormal flush. Q, the quad-mode common factor and the delta
  // into the coordinate adder take the lift off again. Only a set with deriv_exp zero is lifted.
  assign diff_top = exp_max(
      exp_max(set_sel.du_j[CarFpW-2-:ExpW], set_sel.du_k[CarFpW-2-:ExpW]),
      exp_max(set_sel.dv_j[CarFpW-2-:ExpW], set_sel.dv_k[CarFpW-2-:ExpW]));
  assign lift     = (set_sel.deriv_exp == '0 && diff_top != '0 && diff_top < ExpOne) ?
                    ExpOne - diff_top : '0;
  assign q_shift  = (set_sel.deriv_exp != '0) ? ExpW'(set_sel.deriv_exp) : lift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      for (int unsigned p = 0; p < CarPixels; p++) begin
        op_bary_j_q[p]    <= bary_j[p];
        op_bary_k_q[p]    <= bary_k[p];
        op_fallback_q[p]  <= item_q.inv_s[p][CarFpW-2 -: ExpW] == '0;
        op_scale_exp_q[p] <= slot_rdata.deriv_quad ? ExpOne - lift :
                             item_q.inv_s[p][CarFpW-2 -: ExpW];
        op_scale_log_q[p] <= slot_rdata.deriv_quad ? '0 : inv_s_log[p];
      end
      op_delta_j_q  <= {scale_up(set_sel.dv_j, lift), scale_up(set_sel.du_j, lift)};
      op_delta_k_q  <= {scale_up(set_sel.dv_k, lift), scale_up(set_sel.du_k, lift)};
      op_anchor_q   <= {set_sel.vn, set_sel.un};
      op_qx_q       <= scale_down(slot_rdata.qx, q_shift);
      op_qy_q       <= scale_down(slot_rdata.qy, q_shift);
      op_gx_q       <= {set_sel.gx_v, set_sel.gx_u};
      op_gy_q       <= {set_sel.gy_v, set_sel.gy_u};
      op_quad_q     <= slot_rdata.deriv_quad;
      op_set_q      <= issue_set;
      op_lift_q     <= lift;
      op_shift_q[0] <= ShiftW'(set_sel.tex.w) + shift_extra;
      op_shift_q[1] <= ShiftW'(set_sel.tex.h) + shift_extra;
    end
  end

  // SIDE DATA TO THE DELTA STAGE
  // Gradients, mode, fallback flags, 1/S and shifts, which travel on to the difference stage
  localparam int unsigned SideW = 2 * Coords * CarFpW + 1 + CarPixels * (1 + ExpW + Log2FracW) +
                                  Coords * ShiftW;

  logic                                   du_valid;
  car_fp_t [   Coords-1:0]                anchor_du;
  car_fp_t                                qx_du;
  car_fp_t                                qy_du;
  car_fp_t [   Coords-1:0]                gx_du;
  car_fp_t [   Coords-1:0]                gy_du;
  logic                                   quad_du;
  logic    [CarPixels-1:0]                fallback_du;
  logic    [CarPixels-1:0][     ExpW-1:0] scale_exp_du;
  logic    [CarPixels-1:0][Log2FracW-1:0] scale_log_du;
  logic    [   Coords-1:0][   ShiftW-1:0] shift_du;
  logic    [     ExpW-1:0]                lift_du;

  car_delay #(
    .Width (SideW + Coords * CarFpW + 2 * CarFpW + ExpW),
    .Cycles(TimeDu)
  ) u_delay_du (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(op_valid_q),
    .d_i    ({
      op_gx_q,
      op_gy_q,
      op_quad_q,
      op_fallback_q,
      op_scale_exp_q,
      op_scale_log_q,
      op_shift_q,
      op_anchor_q,
      op_qx_q,
      op_qy_q,
      op_lift_q
    }),
    .valid_o(du_valid),
    .q_o    ({
      gx_du,
      gy_du,
      quad_du,
      fallback_du,
      scale_exp_du,
      scale_log_du,
      shift_du,
      anchor_du,
      qx_du,
      qy_du,
      lift_du
    })
  );

  // INTERPOLATION AND DERIVATIVES
  car_fp_t [   Coords-1:0][CarPixels-1:0] term_j;
  car_fp_t [   Coords-1:0][CarPixels-1:0] term_k;
  car_fp_t [   Coords-1:0][CarPixels-1:0] delta;
  car_fp_t [   Coords-1:0][CarPixels-1:0] delta_late;
  car_fp_t [   Coords-1:0][CarPixels-1:0] coord;
  car_fp_t [   Coords-1:0][CarPixels-1:0] coord_finite;
  car_fp_t [   Coords-1:0][CarPixels-1:0] slope_x;
  car_fp_t [   Coords-1:0][CarPixels-1:0] slope_y;
  car_fp_t [   Coords-1:0][CarPixels-1:0] diff_x_a_q;
  car_fp_t [   Coords-1:0][CarPixels-1:0] diff_x_b_q;
  car_fp_t [   Coords-1:0][CarPixels-1:0] diff_y_a_q;
  car_fp_t [   Coords-1:0][CarPixels-1:0] diff_y_b_q;
  car_fp_t [   Coords-1:0][CarPixels-1:0] sum_x;
  car_fp_t [   Coords-1:0][CarPixels-1:0] sum_y;
  logic                                   diff_valid;
  car_fp_t [   Coords-1:0]                gx_diff;
  car_fp_t [   Coords-1:0]                gy_diff;
  logic                                   quad_diff;
  logic    [CarPixels-1:0]                fallback_diff;
  logic    [CarPixels-1:0][     ExpW-1:0] scale_exp_diff;
  logic    [CarPixels-1:0][Log2FracW-1:0] scale_log_diff;
  logic    [   Coords-1:0][   ShiftW-1:0] shift_diff;
  logic                                   sum_in_valid_q;

  // Valid outputs of the FP32 blocks, checked against the delay lines
  logic    [   Coords-1:0][CarPixels-1:0] term_j_valid;
  logic    [   Coords-1:0][CarPixels-1:0] term_k_valid;
  logic    [   Coords-1:0][CarPixels-1:0] delta_valid;
  logic    [   Coords-1:0][CarPixels-1:0] coord_fp_valid;
  logic    [   Coords-1:0][CarPixels-1:0] slope_x_valid;
  logic    [   Coords-1:0][CarPixels-1:0] slope_y_valid;
  logic    [   Coords-1:0][CarPixels-1:0] sum_x_valid;
  logic    [   Coords-1:0][CarPixels-1:0] sum_y_valid;

  // The delta of every pixel waits beside the slope products, for quad differences.
  car_delay #(
    .Width (SideW + Coords * CarPixels * CarFpW),
    .Cycles(TimeDiff - TimeDu)
  ) u_delay_diff (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(du_valid),
    .d_i    ({gx_du, gy_du, quad_du, fallback_du, scale_exp_du, scale_log_du, shift_du, delta}),
    .valid_o(diff_valid),
    .q_o    ({
      gx_diff,
      gy_diff,
      quad_diff,
      fallback_diff,
      scale_exp_diff,
      scale_log_diff,
      shift_diff,
      delta_late
    })
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_in_valid_q <= 1'b0;
    end else begin
      sum_in_valid_q <= diff_valid;
    end
  end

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
        .valid_i(op_valid_q),
        .a_i    (op_bary_j_q[p]),
        .b_i    (op_delta_j_q[c]),
        .valid_o(term_j_valid[c][p]),
        .p_o    (term_j[c][p])
      );

      car_fp_mul u_term_k (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(op_valid_q),
        .a_i    (op_bary_k_q[p]),
        .b_i    (op_delta_k_q[c]),
        .valid_o(term_k_valid[c][p]),
        .p_o    (term_k[c][p])
      );

      car_fp_add u_delta (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(term_j_valid[c][p]),
        .a_i    (term_j[c][p]),
        .b_i    (term_k[c][p]),
        .valid_o(delta_valid[c][p]),
        .s_o    (delta[c][p])
      );

      // COORDINATE
      car_fp_add u_coord (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(delta_valid[c][p]),
        .a_i    (anchor_du[c]),
        .b_i    (scale_down(delta[c][p], lift_du)),
        .valid_o(coord_fp_valid[c][p]),
        .s_o    (coord[c][p])
      );

      assign coord_finite[c][p] = make_finite(coord[c][p]);

      // DELTA TIMES Q
      car_fp_mul u_slope_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(delta_valid[c][p]),
        .a_i    (delta[c][p]),
        .b_i    (qx_du),
        .valid_o(slope_x_valid[c][p]),
        .p_o    (slope_x[c][p])
      );

      car_fp_mul u_slope_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(delta_valid[c][p]),
        .a_i    (delta[c][p]),
        .b_i    (qy_du),
        .valid_o(slope_y_valid[c][p]),
        .p_o    (slope_y[c][p])
      );

      // DIFFERENCE OPERANDS
      // Analytic mode takes G - delta Q, quad mode the neighbour differences of delta. A
      // fallback pixel adds two zeros, so an overflowed product cannot turn into NaN.
      always_ff @(posedge clk_i) begin
        if (diff_valid) begin
          if (quad_diff) begin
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
      end

      car_fp_add u_sum_x (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sum_in_valid_q),
        .a_i    (diff_x_a_q[c][p]),
        .b_i    (diff_x_b_q[c][p]),
        .valid_o(sum_x_valid[c][p]),
        .s_o    (sum_x[c][p])
      );

      car_fp_add u_sum_y (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sum_in_valid_q),
        .a_i    (diff_y_a_q[c][p]),
        .b_i    (diff_y_b_q[c][p]),
        .valid_o(sum_y_valid[c][p]),
        .s_o    (sum_y[c][p])
      );
    end
  end

  // LEVEL OF DETAIL
  // The derivatives are the sums times 1/S, which the level block applies in its log.
  logic                                   level_in_valid;
  logic    [CarPixels-1:0][     ExpW-1:0] scale_exp_level;
  logic    [CarPixels-1:0][Log2FracW-1:0] scale_log_level;
  logic    [   Coords-1:0][   ShiftW-1:0] shift_level;
  logic    [CarPixels-1:0]                level_valid;
  car_lod_t [CarPixels-1:0]               lod;

  car_delay #(
    .Width (CarPixels * (ExpW + Log2FracW) + Coords * ShiftW),
    .Cycles(TimeSum - TimeDiff)
  ) u_delay_sum (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(diff_valid),
    .d_i    ({scale_exp_diff, scale_log_diff, shift_diff}),
    .valid_o(level_in_valid),
    .q_o    ({scale_exp_level, scale_log_level, shift_level})
  );

  for (genvar p = 0; p < CarPixels; p++) begin : gen_level
    car_lod_level #(
      .ShiftW(ShiftW)
    ) u_level (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (level_in_valid),
      .dudx_i     (sum_x[0][p]),
      .dudy_i     (sum_y[0][p]),
      .dvdx_i     (sum_x[1][p]),
      .dvdy_i     (sum_y[1][p]),
      .shift_u_i  (shift_level[0]),
      .shift_v_i  (shift_level[1]),
      .scale_exp_i(scale_exp_level[p]),
      .scale_log_i(scale_log_level[p]),
      .valid_o    (level_valid[p]),
      .lod_o      (lod[p])
    );
  end

  logic                     lod_valid;
  car_lod_t [CarPixels-1:0] lod_out;

  car_delay #(
    .Width (CarPixels * CarLodW),
    .Cycles(TimeLod - TimeLevel)
  ) u_delay_lod (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(level_valid[0]),
    .d_i    (lod),
    .valid_o(lod_valid),
    .q_o    (lod_out)
  );

  // UV ALIGNMENT
  // The set index joins u and v where the coordinate adders finish.
  logic                                coord_valid;
  logic                                coord_set;
  logic                                uv_valid;
  logic                                out_set;
  car_fp_t [Coords-1:0][CarPixels-1:0] coord_out;

  car_delay #(
    .Width (1),
    .Cycles(TimeUv - 1)
  ) u_delay_set (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(op_valid_q),
    .d_i    (op_set_q),
    .valid_o(coord_valid),
    .q_o    (coord_set)
  );

  car_delay #(
    .Width (1 + Coords * CarPixels * CarFpW),
    .Cycles(TimeLod - TimeUv + 1)
  ) u_delay_coord (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(coord_valid),
    .d_i    ({coord_set, coord_finite}),
    .valid_o(uv_valid),
    .q_o    ({out_set, coord_out})
  );

  // VALID
  logic [TimeLod-1:0] out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[TimeLod-2:0], op_valid_q};
    end
  end

  // UV BEAT
  car_uv_data_t uv_data;
  car_uv_user_t uv_user;

  always_comb begin
    for (int unsigned p = 0; p < CarPixels; p++) begin
      uv_data[p].u = coord_out[0][p];
      uv_data[p].v = coord_out[1][p];
    end
    uv_user      = '0;
    uv_user.lod  = lod_out;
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

  always_ff @(posedge clk_i) begin
    if (out_valid_q[TimeLod-1]) begin
      uvq_wdata_o.user <= uv_user;
      uvq_wdata_o.data <= uv_data;
    end
  end

  assign busy_o = item_valid_q || second_set_q || free_q || op_valid_q || (|out_valid_q) ||
                  uvq_we_o;

  // CHECKS
  `CAR_ASSERT_INIT(stage_order_a, TimeLod > TimeUv && TimeLod >= TimeLevel)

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
  `CAR_ASSERT(uv_known_a, uvq_we_o |-> !$isunknown(uvq_wdata_o))
  `CAR_ASSERT(uv_valid_aligned_a, uv_valid == out_valid_q[TimeLod-1])
  `CAR_ASSERT(lod_valid_aligned_a, lod_valid == out_valid_q[TimeLod-1])
  `CAR_ASSERT(level_valid_equal_a, level_valid == {CarPixels{level_valid[0]}})
  `CAR_ASSERT(term_valid_a, term_j_valid == term_k_valid)
  `CAR_ASSERT(delta_valid_a, delta_valid == {(Coords * CarPixels) {du_valid}})
  `CAR_ASSERT(coord_valid_a, coord_fp_valid == {(Coords * CarPixels) {coord_valid}})
  `CAR_ASSERT(slope_valid_a, {slope_x_valid, slope_y_valid} == {(2 * Coords * CarPixels) {diff_valid}})
  `CAR_ASSERT(sum_valid_a, {sum_x_valid, sum_y_valid} == {(2 * Coords * CarPixels) {level_in_valid}})
  `CAR_ASSERT(free_per_end_a, bary_valid_i && ends_primitive(bary_i) |-> ##2 slot_free_o)
  `CAR_ASSERT(free_has_end_a, slot_free_o |-> $past(bary_valid_i && ends_primitive(bary_i), 2))

  `CAR_COVER(two_sets_c, second_set_q)
  `CAR_COVER(quad_mode_c, op_valid_q && op_quad_q)
  `CAR_COVER(fallback_c, op_valid_q && !op_quad_q && op_fallback_q != '0)
  `CAR_COVER(end_item_c, bary_valid_i && bary_i.kind == CarItemEnd)
  `CAR_COVER(token_item_c, bary_valid_i && bary_i.kind == CarItemToken)

endmodule
