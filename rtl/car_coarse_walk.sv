// Row-interval tile walk, one visited tile a cycle.
module car_coarse_walk
  import car_pkg::*;
  import car_coarse_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_valid_i,
    output logic              start_ready_o,
    input  car_coarse_start_t start_i,
    input  logic              advance_i,
    output logic              visit_valid_o,
    output car_coarse_visit_t visit_o,
    output logic              busy_o
);

  `include "car_assert.svh"

  typedef enum logic [2:0] {
    MoveDone     = 3'd0,
    MoveLeft     = 3'd1,
    MoveRight    = 3'd2,  // also the jump from a start tile that ends the left search
    MoveJump     = 3'd3,  // back to the saved tile right of the start
    MoveRowNear  = 3'd4,  // below the current tile
    MoveRowSaved = 3'd5   // below the saved tile
  } move_e;

  // CONTROL STATE
  logic                       valid_q;
  logic                       leftward_q;  // left search, start tile included
  logic                       first_q;  // start tile of a row
  logic                       hit_q;  // this row has a tile that is not rejected
  car_tile_coord_t            x_q;
  car_tile_coord_t            y_q;
  car_tile_coord_t            start_x_q;
  car_tile_coord_t            below_x_q;
  car_tile_coord_t            left_len_q;

  // DATAPATH STATE
  car_coarse_walk_tri_t       tri_q;
  car_walk_f_t          [2:0] f_q;
  car_acc_t             [2:0] acc_q;
  car_walk_f_t          [2:0] right_f_q;
  car_acc_t             [2:0] right_acc_q;
  car_walk_f_t          [2:0] below_f_q;
  car_acc_t             [2:0] below_acc_q;

  // CANDIDATES
  car_walk_f_t          [2:0] f_left;
  car_walk_f_t          [2:0] f_right;
  car_walk_f_t          [2:0] f_down;
  car_acc_t             [2:0] acc_left;
  car_acc_t             [2:0] acc_right;
  car_acc_t             [2:0] acc_down;

  always_comb begin
    car_edge_t step_x;
    car_edge_t step_y;
    car_ahat_t wstep_x;
    car_ahat_t wstep_y;
    for (int i = 0; i < 3; i++) begin
      step_x       = car_edge_t'(tri_q.ctx.alpha[i]) <<< CarTileStep;
      step_y       = car_edge_t'(tri_q.ctx.beta[i]) <<< CarTileStep;
      wstep_x      = car_ahat_t'(tri_q.ctx.walpha[i]) <<< CarTileStep;
      wstep_y      = car_ahat_t'(tri_q.ctx.wbeta[i]) <<< CarTileStep;
      f_right[i]   = car_walk_f_add(f_q[i], step_x, 1'b0);
      f_left[i]    = car_walk_f_add(f_q[i], ~step_x, 1'b1);
      f_down[i]    = car_walk_f_add(f_q[i], step_y, 1'b0);
      acc_right[i] = car_acc_add(acc_q[i], wstep_x, 1'b0);
      acc_left[i]  = car_acc_add(acc_q[i], ~wstep_x, 1'b1);
      acc_down[i]  = car_acc_add(acc_q[i], wstep_y, 1'b0);
    end
  end

  // TILE TESTS
  logic            [2:0] fail;
  logic                  reject;
  logic                  stop_left;
  logic                  stop_right;
  logic                  at_x0;
  logic                  at_x1;
  logic                  at_y1;
  logic                  start_at_x1;
  logic                  left_end;
  logic                  right_end;
  logic                  right_longer;
  logic                  is_prim;
  logic                  tri_done;
  car_tile_coord_t       right_len;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      fail[i] = car_walk_f_negative(f_q[i].high, f_q[i].carry);
    end
    reject       = |fail;
    stop_left    = |(fail & tri_q.worse_left);
    stop_right   = |(fail & tri_q.worse_right);
    at_x0        = x_q == tri_q.tiles.x0;
    at_x1        = x_q == tri_q.tiles.x1;
    at_y1        = y_q == tri_q.tiles.y1;
    start_at_x1  = start_x_q == tri_q.tiles.x1;
    left_end     = leftward_q && (stop_left || at_x0);
    right_end    = !leftward_q && (stop_right || at_x1);
    right_len    = x_q - start_x_q - 1'b1;
    right_longer = right_len > left_len_q;
    is_prim      = tri_q.ctx.kind == CarItemPrim;
  end

  // NEXT MOVE
  // A row with no surviving tile hands on the end of its longer search, which keeps an empty
  // row of a far-corner triangle at one or two visits. The left search counts the start tile,
  // so right_len and left_len_q both leave it out and a tie keeps the left end.
  move_e move;

  always_comb begin
    if (leftward_q && !left_end) begin
      move = MoveLeft;
    end else if (left_end && !start_at_x1) begin
      move = first_q ? MoveRight : MoveJump;
    end else if (!leftward_q && !right_end) begin
      move = MoveRight;
    end else if (at_y1) begin
      move = MoveDone;
    end else if (!hit_q && (!reject || leftward_q || right_longer)) begin
      move = MoveRowNear;
    end else begin
      move = MoveRowSaved;
    end
  end

  assign tri_done      = !is_prim || (move == MoveDone);
  assign start_ready_o = advance_i && (!valid_q || tri_done);

  // CONTROL UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      leftward_q <= 1'b0;
      first_q    <= 1'b0;
      hit_q      <= 1'b0;
      x_q        <= '0;
      y_q        <= '0;
      start_x_q  <= '0;
      below_x_q  <= '0;
      left_len_q <= '0;
    end else if (start_ready_o) begin
      valid_q    <= start_valid_i;
      leftward_q <= 1'b1;
      first_q    <= 1'b1;
      hit_q      <= 1'b0;
      if (start_valid_i) begin
        x_q       <= start_i.shape.tiles.x0;
        y_q       <= start_i.shape.tiles.y0;
        start_x_q <= start_i.shape.tiles.x0;
      end
    end else if (advance_i && valid_q) begin
      if (!hit_q && (!reject || left_end)) begin
        below_x_q <= x_q;
      end
      if (left_end) begin
        left_len_q <= start_x_q - x_q;
      end
      first_q <= 1'b0;
      hit_q   <= hit_q || !reject;

      unique case (move)
        MoveLeft: begin
          x_q <= x_q - 1'b1;
        end
        MoveRight: begin
          x_q        <= x_q + 1'b1;
          leftward_q <= 1'b0;
        end
        MoveJump: begin
          x_q        <= start_x_q + 1'b1;
          leftward_q <= 1'b0;
        end
        MoveRowNear, MoveRowSaved: begin
          x_q        <= (move == MoveRowNear) ? x_q : below_x_q;
          start_x_q  <= (move == MoveRowNear) ? x_q : below_x_q;
          y_q        <= y_q + 1'b1;
          leftward_q <= 1'b1;
          first_q    <= 1'b1;
          hit_q      <= 1'b0;
        end
        default: begin
        end
      endcase
    end
  end

  // DATAPATH UPDATE
  always_ff @(posedge clk_i) begin
    if (start_ready_o) begin
      if (start_valid_i) begin
        tri_q <= start_i.shape;
        for (int i = 0; i < 3; i++) begin
          f_q[i]   <= car_walk_f_load(start_i.f[i]);
          acc_q[i] <= car_acc_load(start_i.ahat[i]);
        end
      end
    end else if (advance_i && valid_q) begin
      if (first_q) begin
        right_f_q   <= f_right;
        right_acc_q <= acc_right;
      end
      if (!hit_q && (!reject || left_end)) begin
        below_f_q   <= f_down;
        below_acc_q <= acc_down;
      end

      unique case (move)
        MoveLeft: begin
          f_q   <= f_left;
          acc_q <= acc_left;
        end
        MoveRight: begin
          f_q   <= f_right;
          acc_q <= acc_right;
        end
        MoveJump: begin
          f_q   <= right_f_q;
          acc_q <= right_acc_q;
        end
        MoveRowNear: begin
          f_q   <= f_down;
          acc_q <= acc_down;
        end
        MoveRowSaved: begin
          f_q   <= below_f_q;
          acc_q <= below_acc_q;
        end
        default: begin
        end
      endcase
    end
  end

  // VISIT
  always_comb begin
    visit_o.ctx      = tri_q.ctx;
    visit_o.k        = tri_q.k;
    visit_o.tile_x   = x_q;
    visit_o.tile_y   = y_q;
    visit_o.reject   = reject;
    visit_o.tri_last = tri_done;
    visit_o.f        = f_q;
    visit_o.acc      = acc_q;
  end

  assign visit_valid_o = valid_q;
  assign busy_o        = valid_q;

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(walk_valid_known_a, valid_q)
  `CAR_ASSERT(
      start_box_ordered_a,
      start_valid_i && start_ready_o && start_i.shape.ctx.kind == CarItemPrim |-> start_i.shape.tiles.x0 <= start_i.shape.tiles.x1 && start_i.shape.tiles.y0 <= start_i.shape.tiles.y1)
  `CAR_ASSERT(
      walk_inside_box_a,
      valid_q && is_prim |-> x_q >= tri_q.tiles.x0 && x_q <= tri_q.tiles.x1 && y_q >= tri_q.tiles.y0 && y_q <= tri_q.tiles.y1)
  `CAR_ASSERT(start_inside_box_a,
              valid_q && is_prim |-> start_x_q >= tri_q.tiles.x0 && start_x_q <= tri_q.tiles.x1)
  `CAR_ASSERT(walk_fields_known_a, valid_q && is_prim |-> !$isunknown({x_q, y_q, f_q, move}))
  `CAR_COVER(jump_c, valid_q && advance_i && move == MoveJump)
  `CAR_COVER(row_saved_c, valid_q && advance_i && move == MoveRowSaved)
  `CAR_COVER(stop_left_c, valid_q && advance_i && leftward_q && stop_left && !at_x0)

endmodule
