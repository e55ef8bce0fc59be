// Bin walk preparation: steps, corner offsets and the values of a triangle's first bin.
module car_bin_walk_prep
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_walk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               tri_valid_i,
    output logic               tri_ready_o,
    input  car_bin_tri_t       tri_i,
    output logic               first_valid_o,     // an item waits for the walk
    input  logic               first_take_i,      // the walk takes it
    output car_bin_walk_tri_t  first_tri_o,
    output car_bin_idx_t       first_row_base_o,  // by0 times the grid's columns
    output car_bin_probe_set_t first_set_o,       // the first bin and its neighbours
    output logic               busy_o
);

  `include "car_assert.svh"

  localparam int unsigned ShiftBase = CarSubpixBits;

  // INPUT SKID
  logic         prep_adv;  // the prep stages move on
  logic         in_valid;
  logic         skid_held;
  car_bin_tri_t in_tri;

  car_skid #(
      .Width($bits(car_bin_tri_t))
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tri_valid_i),
      .open_i (1'b1),
      .ready_o(tri_ready_o),
      .data_i (tri_i),
      .take_i (prep_adv),
      .valid_o(in_valid),
      .data_o (in_tri),
      .held_o (skid_held)
  );

  // PREP 1: STEPS
  logic                    p1_valid_q;
  car_bin_walk_tri_t       p1_q;
  car_bin_walk_tri_t       p1_d;
  car_bin_edge_t     [2:0] p1_e_q;
  car_ab_t           [2:0] p1_alpha_q;
  car_ab_t           [2:0] p1_beta_q;
  logic              [2:0] p1_alpha_pos_q;
  logic              [2:0] p1_beta_pos_q;
  car_bin_num_t            p1_width_q;
  car_bin_num_t            p1_height_q;

  always_comb begin
    p1_d           = '0;
    p1_d.kind      = in_tri.kind;
    p1_d.bank      = in_tri.bank;
    p1_d.last_pass = in_tri.last_pass;
    p1_d.record    = in_tri.record;
    p1_d.prim_id   = in_tri.prim_id;
    p1_d.token     = in_tri.token;
    p1_d.bx0       = in_tri.bx0;
    p1_d.by0       = in_tri.by0;
    p1_d.bx1       = in_tri.bx1;
    p1_d.by1       = in_tri.by1;
    p1_d.columns   = car_bin_idx_t'(in_tri.bins_x1) + 1'b1;
    p1_d.leap_max  = $signed({1'b0, in_tri.bx1}) - (CarBinCoordW + 1)'(CarBinLeapBins);
    for (int i = 0; i < 3; i++) begin
      p1_d.step_x[i]      = car_bin_edge_t'(in_tri.alpha[i]) <<< (ShiftBase + 32'(in_tri.log2_bw));
      p1_d.step_y[i]      = car_bin_edge_t'(in_tri.beta[i]) <<< (ShiftBase + 32'(in_tri.log2_bh));
      p1_d.step_leap[i]   = p1_d.step_x[i] <<< CarBinLeapShift;
      p1_d.worse_left[i]  = !in_tri.alpha[i][CarAbW-1];
      p1_d.worse_right[i] = in_tri.alpha[i][CarAbW-1] || (in_tri.alpha[i] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (prep_adv) begin
      p1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_adv && in_valid) begin
      p1_q       <= p1_d;
      p1_e_q     <= in_tri.e;
      p1_alpha_q <= in_tri.alpha;
      p1_beta_q  <= in_tri.beta;
      for (int i = 0; i < 3; i++) begin
        p1_alpha_pos_q[i] <= in_tri.alpha[i] > 0;
        p1_beta_pos_q[i]  <= in_tri.beta[i] > 0;
      end
      p1_width_q  <= car_bin_num_t'(in_tri.bx1) - car_bin_num_t'(in_tri.bx0) + 1'b1;
      p1_height_q <= car_bin_num_t'(in_tri.by1) - car_bin_num_t'(in_tri.by0) + 1'b1;
    end
  end

  // PREP 2: CORNER OFFSETS AND COUNTS
  // The best corner of edge i is the one where E_i is largest, so F_i = E_i + off_x + off_y
  // with off_x = alpha (256 BW - 1) for alpha > 0 and zero otherwise, and likewise in y.
  // The offsets are 41-bit differences, formed in split form like F.
  logic                    p2_valid_q;
  car_bin_walk_tri_t       p2_q;
  car_bin_edge_t     [2:0] p2_e_q;
  car_bin_split_t    [2:0] p2_off_x_q;
  car_bin_split_t    [2:0] p2_off_y_q;
  car_bin_idx_t            p2_row_base_q;  // by0 times the grid's columns

  car_bin_split_t    [2:0] off_x;
  car_bin_split_t    [2:0] off_y;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      off_x[i] = car_bin_split_add(
        car_bin_split_load(
          p1_alpha_pos_q[i] ? p1_q.step_x[i] : '0
        ),
        p1_alpha_pos_q[i] ? ~car_bin_edge_t'(p1_alpha_q[i]) : '0,
        p1_alpha_pos_q[i]
      );
      off_y[i] = car_bin_split_add(
        car_bin_split_load(
          p1_beta_pos_q[i] ? p1_q.step_y[i] : '0
        ),
        p1_beta_pos_q[i] ? ~car_bin_edge_t'(p1_beta_q[i]) : '0,
        p1_beta_pos_q[i]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (prep_adv) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_adv && p1_valid_q) begin
      p2_q          <= p1_q;
      p2_q.box_bins <= p1_width_q * p1_height_q;
      p2_row_base_q <= car_bin_idx_t'(p1_q.by0) * p1_q.columns;
      p2_e_q        <= p1_e_q;
      p2_off_x_q    <= off_x;
      p2_off_y_q    <= off_y;
    end
  end

  // PREP 3 AND 4: VALUE AT THE FIRST BIN
  // Added in split form, one offset a stage, so no add is wider than 26 bits. Prep 3 takes the
  // split x offset as it is and folds the held carry of the y offset into its high half.
  logic                    p3_valid_q;
  car_bin_walk_tri_t       p3_q;
  car_bin_idx_t            p3_row_base_q;
  car_bin_split_t    [2:0] p3_f_q;
  car_bin_edge_t     [2:0] p3_off_y_q;
  logic                    p4_valid_q;
  car_bin_walk_tri_t       p4_q;
  car_bin_idx_t            p4_row_base_q;
  car_bin_split_t    [2:0] p4_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else if (prep_adv) begin
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_adv && p2_valid_q) begin
      p3_q          <= p2_q;
      p3_row_base_q <= p2_row_base_q;
      for (int i = 0; i < 3; i++) begin
        p3_f_q[i] <= car_bin_split_add(p2_off_x_q[i], p2_e_q[i], 1'b0);
        p3_off_y_q[i] <= {
          p2_off_y_q[i].high + CarBinSplitHighW'(p2_off_y_q[i].carry), p2_off_y_q[i].low
        };
      end
    end
    if (prep_adv && p3_valid_q) begin
      p4_q          <= p3_q;
      p4_row_base_q <= p3_row_base_q;
      for (int i = 0; i < 3; i++) begin
        p4_f_q[i] <= car_bin_split_add(p3_f_q[i], p3_off_y_q[i], 1'b0);
      end
    end
  end

  // Values of the first bin and its three neighbours
  car_bin_split_t [2:0] start_c;
  car_bin_split_t [2:0] start_l;
  car_bin_split_t [2:0] start_r;
  car_bin_split_t [2:0] start_d;
  car_bin_split_t [2:0] start_far;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      start_c[i]   = p4_f_q[i];
      start_l[i]   = car_bin_split_add(start_c[i], ~p4_q.step_x[i], 1'b1);
      start_r[i]   = car_bin_split_add(start_c[i], p4_q.step_x[i], 1'b0);
      start_d[i]   = car_bin_split_add(start_c[i], p4_q.step_y[i], 1'b0);
      start_far[i] = car_bin_split_add(start_c[i], p4_q.step_leap[i], 1'b0);
    end
  end

  assign prep_adv         = !p4_valid_q || first_take_i;
  assign first_valid_o    = p4_valid_q;
  assign first_tri_o      = p4_q;
  assign first_row_base_o = p4_row_base_q;
  assign first_set_o      = car_bin_probe_set(start_c, start_l, start_r, start_d, start_far);
  assign busy_o           = skid_held | p1_valid_q | p2_valid_q | p3_valid_q | p4_valid_q;

  // ASSERTIONS
  `CAR_ASSERT(
      start_box_ordered_a,
      first_take_i && p4_valid_q && p4_q.kind == CarBinItemTri |-> p4_q.bx0 <= p4_q.bx1 && p4_q.by0 <= p4_q.by1)
  `CAR_ASSERT(item_kind_a, p4_valid_q |-> p4_q.kind inside {CarBinItemTri, CarBinItemPassEnd})

endmodule
