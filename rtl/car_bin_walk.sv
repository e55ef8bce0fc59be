// Bin walk: lists the bins of each triangle's bin box, one candidate bin a cycle.
module car_bin_walk
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_walk_pkg::*;
#(
    parameter int unsigned OutDepth = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         tri_valid_i,
    output logic         tri_ready_o,
    input  car_bin_tri_t tri_i,
    output logic         ref_valid_o,
    input  logic         ref_ready_i,
    output car_bin_ref_t ref_o,
    output logic         unlisted_valid_o,
    output car_bin_num_t unlisted_o,
    output logic         busy_o
);

  `include "car_assert.svh"

  typedef enum logic [2:0] {
    MoveDone     = 3'd0,
    MoveLeft     = 3'd1,
    MoveRight    = 3'd2,
    MoveJump     = 3'd3,  // back to the bin right of the row's start
    MoveRowNear  = 3'd4,  // below the current bin
    MoveRowSaved = 3'd5,  // below the saved bin
    MoveLeap     = 3'd6   // eight bins right, over bins that all fail one edge
  } move_e;

  // PREPARATION
  logic               start;  // the next item enters the walk
  logic               first_valid;
  car_bin_walk_tri_t  first_tri;
  car_bin_idx_t       first_row_base;
  car_bin_probe_set_t first_set;
  logic               prep_busy;

  car_bin_walk_prep u_prep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tri_valid_i     (tri_valid_i),
      .tri_ready_o     (tri_ready_o),
      .tri_i           (tri_i),
      .first_valid_o   (first_valid),
      .first_take_i    (start),
      .first_tri_o     (first_tri),
      .first_row_base_o(first_row_base),
      .first_set_o     (first_set),
      .busy_o          (prep_busy)
  );

  // WALK STATE
  logic                 adv;  // the walk moves on
  logic                 valid_q;
  logic                 leftward_q;  // left search, start bin included
  logic                 first_q;  // at the row's start bin
  logic                 hit_q;  // the row has a listed bin
  logic                 found_q;  // a bin of the row has a listed bin below it
  logic                 right_empty_q;  // nothing to visit right of the start
  car_bin_coord_t       x_q;
  car_bin_coord_t       y_q;
  car_bin_coord_t       start_x_q;
  car_bin_coord_t       saved_x_q;  // start of the next row
  logic [CarBinCoordW:0] right_limit_q;  // a right search past it is the longer one
  car_bin_idx_t         row_base_q;
  car_bin_num_t         listed_q;
  car_bin_walk_tri_t            tri_q;
  car_bin_split_t        [2:0] c_q;  // current bin
  car_bin_split_t        [2:0] l_q;  // left of it
  car_bin_split_t        [2:0] r_q;  // right of it
  car_bin_split_t        [2:0] d_q;  // below it
  car_bin_split_t        [2:0] jump_q;  // right of the row's start
  car_bin_split_t        [2:0] jump_l_q;
  car_bin_split_t        [2:0] jump_r_q;
  car_bin_split_t        [2:0] jump_d_q;
  car_bin_split_t        [2:0] saved_q;  // start of the next row
  car_bin_split_t        [2:0] saved_l_q;
  car_bin_split_t        [2:0] saved_r_q;
  car_bin_split_t        [2:0] saved_d_q;
  car_bin_split_t        [2:0] far_q;  // eight bins right of the current bin
  car_bin_split_t        [2:0] jump_far_q;
  car_bin_split_t        [2:0] saved_far_q;

  // Signs of the held values and the position tests of x_q and y_q, registered with them so
  // the move decision starts from flops. Each add's result is read by its sign as well as by
  // the select, which also keeps synthesis from sharing one adder behind the select.
  logic           [2:0] neg_c_q;
  logic           [2:0] neg_l_q;
  logic           [2:0] neg_r_q;
  logic           [2:0] neg_d_q;
  logic           [2:0] neg_far_q;
  logic                 at_x0_q;
  logic                 at_x1_q;
  logic                 at_y1_q;
  logic                 leap_room_q;  // x_q at or left of the last leap column
  logic                 right_longer_q;  // x_q past the right limit

  // BIN TESTS
  logic       [2:0] neg_c;
  logic       [2:0] neg_l;
  logic       [2:0] neg_r;
  logic       [2:0] neg_d;
  logic             is_tri;
  logic             listed;
  logic             stop_left;  // the bin to the left fails an edge that worsens leftwards
  logic             stop_right;
  logic             below_listed;
  logic             at_x0;
  logic             at_x1;
  logic             at_y1;
  logic             left_end;
  logic             right_blocked;
  logic             right_none;
  logic             right_longer;
  logic       [2:0] neg_far;
  logic             leap;

  always_comb begin
    neg_c         = neg_c_q;
    neg_l         = neg_l_q;
    neg_r         = neg_r_q;
    neg_d         = neg_d_q;
    neg_far       = neg_far_q;
    is_tri        = tri_q.kind == CarBinItemTri;
    at_x0         = at_x0_q;
    at_x1         = at_x1_q;
    at_y1         = at_y1_q;
    listed        = is_tri && !(|neg_c);
    stop_left     = |(neg_l & tri_q.worse_left);
    stop_right    = |(neg_r & tri_q.worse_right);
    below_listed  = !at_y1 && !(|neg_d);
    left_end      = leftward_q && (at_x0 || stop_left);
    right_blocked = at_x1 || stop_right;
    right_none    = first_q ? right_blocked : right_empty_q;
    right_longer  = right_longer_q;
    // Every bin up to the far one fails an edge that improves rightwards, so none is listed.
    leap = leap_room_q && |(neg_far & tri_q.worse_left);
  end

  // NEXT MOVE
  // A row ends a direction at the box edge or where the next bin fails an edge that only gets
  // worse that way, so the bin that ends it is never visited. The next row starts below the
  // first bin whose lower neighbour is listed, which puts it inside the next row's interval
  // whenever the two rows overlap. Without one it starts below the first listed bin, and below
  // the end of the longer search when the row has no listed bin.
  move_e move;

  always_comb begin
    if (!is_tri) begin
      move = MoveDone;
    end else if (leftward_q && !left_end) begin
      move = MoveLeft;
    end else if (leftward_q && !right_none) begin
      move = first_q ? MoveRight : MoveJump;
    end else if (!leftward_q && !right_blocked) begin
      move = leap ? MoveLeap : MoveRight;
    end else if (at_y1) begin
      move = MoveDone;
    end else if (found_q) begin
      move = MoveRowSaved;
    end else if (below_listed) begin
      move = MoveRowNear;
    end else if (hit_q) begin
      move = MoveRowSaved;
    end else if (listed || leftward_q || right_longer) begin
      move = MoveRowNear;
    end else begin
      move = MoveRowSaved;
    end
  end

  logic done;
  logic row_move;
  logic save_next;

  assign done      = valid_q && (move == MoveDone);
  assign row_move  = (move == MoveRowNear) || (move == MoveRowSaved);
  assign start     = !valid_q || (adv && done);
  assign save_next = !found_q && (below_listed || (!hit_q && (listed || left_end)));

  // NEXT POSITION
  car_bin_coord_t        x_d;
  car_bin_coord_t        y_d;
  logic [CarBinCoordW:0] right_limit_d;
  car_bin_coord_t        next_bx0;  // box of the item that x_d and y_d belong to
  car_bin_coord_t        next_bx1;
  car_bin_coord_t        next_by1;
  logic signed [CarBinCoordW:0] next_leap_max;

  always_comb begin
    x_d           = x_q;
    y_d           = y_q;
    right_limit_d = right_limit_q;
    next_bx0      = start ? first_tri.bx0 : tri_q.bx0;
    next_bx1      = start ? first_tri.bx1 : tri_q.bx1;
    next_by1      = start ? first_tri.by1 : tri_q.by1;
    next_leap_max = start ? first_tri.leap_max : tri_q.leap_max;
    if (start) begin
      if (first_valid) begin
        x_d = first_tri.bx0;
        y_d = first_tri.by0;
      end
    end else if (adv && valid_q) begin
      if (left_end) begin
        right_limit_d = {start_x_q, 1'b0} - {1'b0, x_q};
      end
      unique case (move)
        MoveLeft:     x_d = x_q - 1'b1;
        MoveRight:    x_d = x_q + 1'b1;
        MoveJump:     x_d = start_x_q + 1'b1;
        MoveLeap:     x_d = x_q + car_bin_coord_t'(CarBinLeapBins);
        MoveRowNear:  y_d = y_q + 1'b1;
        MoveRowSaved: begin
          x_d = saved_x_q;
          y_d = y_q + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // CONTROL UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q            <= '0;
      y_q            <= '0;
      right_limit_q  <= '0;
      at_x0_q        <= 1'b0;
      at_x1_q        <= 1'b0;
      at_y1_q        <= 1'b0;
      leap_room_q    <= 1'b0;
      right_longer_q <= 1'b0;
    end else begin
      x_q            <= x_d;
      y_q            <= y_d;
      right_limit_q  <= right_limit_d;
      at_x0_q        <= x_d == next_bx0;
      at_x1_q        <= x_d == next_bx1;
      at_y1_q        <= y_d == next_by1;
      leap_room_q    <= $signed({1'b0, x_d}) <= next_leap_max;
      right_longer_q <= {1'b0, x_d} > right_limit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      leftward_q    <= 1'b0;
      first_q       <= 1'b0;
      hit_q         <= 1'b0;
      found_q       <= 1'b0;
      right_empty_q <= 1'b0;
      start_x_q     <= '0;
      saved_x_q     <= '0;
      row_base_q    <= '0;
      listed_q      <= '0;
    end else if (start) begin
      valid_q    <= first_valid;
      leftward_q <= 1'b1;
      first_q    <= 1'b1;
      hit_q      <= 1'b0;
      found_q    <= 1'b0;
      listed_q   <= '0;
      if (first_valid) begin
        start_x_q  <= first_tri.bx0;
        row_base_q <= first_row_base;
      end
    end else if (adv && valid_q) begin
      listed_q <= listed_q + car_bin_num_t'(listed);
      first_q  <= 1'b0;
      hit_q    <= hit_q || listed;
      if (first_q) begin
        right_empty_q <= right_blocked;
      end
      if (save_next) begin
        saved_x_q <= x_q;
        found_q   <= below_listed;
      end

      unique case (move)
        MoveRight, MoveJump: begin
          leftward_q <= 1'b0;
        end
        MoveRowNear, MoveRowSaved: begin
          start_x_q  <= (move == MoveRowNear) ? x_q : saved_x_q;
          row_base_q <= row_base_q + tri_q.columns;
          leftward_q <= 1'b1;
          first_q    <= 1'b1;
          hit_q      <= 1'b0;
          found_q    <= 1'b0;
        end
        default: begin
        end
      endcase
    end
  end

  // DATAPATH UPDATE
  // Every move lands on a bin whose value and neighbours are already held or formed this cycle
  // from held values, so the move decision only selects. The two saved bins keep their
  // neighbours too.
  car_bin_split_t [2:0] l_left;  // two left of the current bin
  car_bin_split_t [2:0] l_down;
  car_bin_split_t [2:0] r_right;
  car_bin_split_t [2:0] r_down;
  car_bin_split_t [2:0] d_left;
  car_bin_split_t [2:0] d_right;
  car_bin_split_t [2:0] d_down;
  car_bin_split_t [2:0] far_left;
  car_bin_split_t [2:0] far_right;
  car_bin_split_t [2:0] far_down;
  car_bin_split_t [2:0] far_leap;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      l_left[i]  = car_bin_split_add(l_q[i], ~tri_q.step_x[i], 1'b1);
      l_down[i]  = car_bin_split_add(l_q[i], tri_q.step_y[i], 1'b0);
      r_right[i] = car_bin_split_add(r_q[i], tri_q.step_x[i], 1'b0);
      r_down[i]  = car_bin_split_add(r_q[i], tri_q.step_y[i], 1'b0);
      d_left[i]  = car_bin_split_add(d_q[i], ~tri_q.step_x[i], 1'b1);
      d_right[i] = car_bin_split_add(d_q[i], tri_q.step_x[i], 1'b0);
      d_down[i]  = car_bin_split_add(d_q[i], tri_q.step_y[i], 1'b0);
      far_left[i]  = car_bin_split_add(far_q[i], ~tri_q.step_x[i], 1'b1);
      far_right[i] = car_bin_split_add(far_q[i], tri_q.step_x[i], 1'b0);
      far_down[i]  = car_bin_split_add(far_q[i], tri_q.step_y[i], 1'b0);
      far_leap[i]  = car_bin_split_add(far_q[i], tri_q.step_leap[i], 1'b0);
    end
  end

  // A held bin keeps its registered signs, and a new add brings the signs of its own result
  car_bin_probe_set_t held;
  car_bin_probe_set_t next;
  logic      load;

  always_comb begin
    held.here  = '{value: c_q, negative: neg_c_q};
    held.left  = '{value: l_q, negative: neg_l_q};
    held.right = '{value: r_q, negative: neg_r_q};
    held.below = '{value: d_q, negative: neg_d_q};
    held.leap  = '{value: far_q, negative: neg_far_q};
  end

  // The set is indexed by the move rather than chosen in a case statement. With the case,
  // synthesis put the move decision in front of the step adds and the unit kept 80 ps of slack.
  car_bin_probe_set_t [7:0] move_set;  // by move_e

  always_comb begin
    move_set               = '{default: held};
    move_set[MoveLeft]     = '{here: held.left, left: car_bin_probe(l_left), right: held.here,
                               below: car_bin_probe(l_down), leap: car_bin_probe(far_left)};
    move_set[MoveRight]    = '{here: held.right, left: held.here, right: car_bin_probe(r_right),
                               below: car_bin_probe(r_down), leap: car_bin_probe(far_right)};
    move_set[MoveJump]     = car_bin_probe_set(jump_q, jump_l_q, jump_r_q, jump_d_q, jump_far_q);
    move_set[MoveLeap]     = '{here: held.leap, left: car_bin_probe(far_left), right: car_bin_probe(far_right),
                               below: car_bin_probe(far_down), leap: car_bin_probe(far_leap)};
    move_set[MoveRowNear]  = '{here: held.below, left: car_bin_probe(d_left), right: car_bin_probe(d_right),
                               below: car_bin_probe(d_down), leap: car_bin_probe(far_down)};
    move_set[MoveRowSaved] = car_bin_probe_set(saved_q, saved_l_q, saved_r_q, saved_d_q, saved_far_q);
  end

  assign next = start ? first_set : move_set[move];

  assign load = start ? first_valid : adv && valid_q;

  always_ff @(posedge clk_i) begin
    if (start && first_valid) begin
      tri_q <= first_tri;
    end

    if (!start && adv && valid_q) begin
      if (first_q) begin
        jump_q     <= r_q;
        jump_l_q   <= c_q;
        jump_r_q   <= r_right;
        jump_d_q   <= r_down;
        jump_far_q <= far_right;
      end
      if (save_next) begin
        saved_q     <= d_q;
        saved_l_q   <= d_left;
        saved_r_q   <= d_right;
        saved_d_q   <= d_down;
        saved_far_q <= far_down;
      end
    end

    if (load) begin
      c_q       <= next.here.value;
      l_q       <= next.left.value;
      r_q       <= next.right.value;
      d_q       <= next.below.value;
      far_q     <= next.leap.value;
      neg_c_q   <= next.here.negative;
      neg_l_q   <= next.left.negative;
      neg_r_q   <= next.right.negative;
      neg_d_q   <= next.below.negative;
      neg_far_q <= next.leap.negative;
    end
  end

  // UNLISTED COUNT
  logic         unlisted_valid_q;
  car_bin_num_t unlisted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlisted_valid_q <= 1'b0;
    end else begin
      unlisted_valid_q <= adv && done && is_tri;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && done && is_tri) begin
      unlisted_q <= tri_q.box_bins - listed_q - car_bin_num_t'(listed);
    end
  end

  assign unlisted_valid_o = unlisted_valid_q;
  assign unlisted_o       = unlisted_q;

  // OUTPUT QUEUE
  logic         out_push;
  logic         out_full;
  logic         out_empty;
  car_bin_ref_t out_ref;

  assign adv      = !out_full;
  assign out_push = adv && valid_q && (listed || !is_tri);

  always_comb begin
    out_ref           = '0;
    out_ref.kind      = tri_q.kind;
    out_ref.bank      = tri_q.bank;
    out_ref.last_pass = tri_q.last_pass;
    if (is_tri) begin
      out_ref.bin     = row_base_q + car_bin_idx_t'(x_q);
      out_ref.record  = tri_q.record;
      out_ref.prim_id = tri_q.prim_id;
      out_ref.token   = tri_q.token;
    end
  end

  car_fifo #(
      .Width($bits(car_bin_ref_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_push),
      .data_i (out_ref),
      .full_o (out_full),
      .pop_i  (ref_ready_i && !out_empty),
      .head_o (ref_o),
      .empty_o(out_empty)
  );

  assign ref_valid_o = !out_empty;

  // The queue's empty flag shows only its head, so a count of what it holds feeds busy_o.
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [OutCountW-1:0] out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(out_push) - OutCountW'(ref_valid_o && ref_ready_i);
    end
  end

  assign busy_o = prep_busy | valid_q | (out_count_q != '0) | unlisted_valid_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(out_depth_a, OutDepth >= 2)
  `CAR_ASSERT(ref_hold_a, ref_valid_o && !ref_ready_i |=> ref_valid_o && $stable(ref_o))
  `CAR_ASSERT(push_not_full_a, out_push |-> !out_full)
  `CAR_ASSERT(out_count_bound_a, 32'(out_count_q) <= OutDepth)
  `CAR_ASSERT(out_count_head_a, !out_empty |-> out_count_q != '0)
  `CAR_ASSERT(
      walk_inside_box_a,
      valid_q && is_tri |-> x_q >= tri_q.bx0 && x_q <= tri_q.bx1 && y_q >= tri_q.by0 && y_q <= tri_q.by1)
  `CAR_ASSERT(start_inside_box_a,
              valid_q && is_tri |-> start_x_q >= tri_q.bx0 && start_x_q <= tri_q.bx1)
  `CAR_ASSERT(listed_bound_a, valid_q && is_tri |-> listed_q + car_bin_num_t'(listed) <= tri_q.box_bins)
  `CAR_ASSERT(row_base_a,
              valid_q && is_tri |-> 32'(row_base_q) == 32'(y_q) * 32'(tri_q.columns))
  `CAR_ASSERT_KNOWN(walk_valid_known_a, valid_q)
  `CAR_ASSERT_KNOWN(unlisted_valid_known_a, unlisted_valid_o)
  `CAR_ASSERT(walk_fields_known_a, valid_q && is_tri |-> !$isunknown({x_q, y_q, c_q, l_q, r_q, d_q, move}))
  `CAR_ASSERT(signs_held_a,
              valid_q && is_tri |-> neg_c_q == car_bin_split_signs(c_q) && neg_l_q == car_bin_split_signs(l_q) &&
              neg_r_q == car_bin_split_signs(r_q) && neg_d_q == car_bin_split_signs(d_q) && neg_far_q == car_bin_split_signs(far_q))
  `CAR_ASSERT(position_held_a,
              valid_q && is_tri |-> at_x0_q == (x_q == tri_q.bx0) && at_x1_q == (x_q == tri_q.bx1) &&
              at_y1_q == (y_q == tri_q.by1) &&
              leap_room_q == ($signed({1'b0, x_q}) <= tri_q.leap_max) &&
              right_longer_q == ({1'b0, x_q} > right_limit_q))
  `CAR_ASSERT(ref_known_a, ref_valid_o |-> !$isunknown(ref_o))
  `CAR_COVER(jump_c, valid_q && adv && move == MoveJump)
  `CAR_COVER(leap_c, valid_q && adv && move == MoveLeap)
  `CAR_COVER(row_near_c, valid_q && adv && move == MoveRowNear)
  `CAR_COVER(row_saved_c, valid_q && adv && move == MoveRowSaved)
  `CAR_COVER(stop_left_c, valid_q && adv && leftward_q && stop_left && !at_x0)
  `CAR_COVER(stop_right_c, valid_q && adv && !leftward_q && stop_right && !at_x1)
  `CAR_COVER(empty_row_c, valid_q && adv && row_move && !hit_q && !listed)
  `CAR_COVER(unlisted_bin_c, valid_q && adv && is_tri && !listed)
  `CAR_COVER(pass_end_c, out_push && !is_tri)
  `CAR_COVER(backpressure_c, ref_valid_o && !ref_ready_i)
  `CAR_COVER(walk_stall_c, valid_q && out_full)

endmodule
