// Sixteen three-edge coverage tests of one step, packed into quad coverage masks.
module car_fine_test
  import car_pkg::*;
  import car_fine_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            step_valid_i,
    output logic            step_ready_o,
    input  car_fine_step_t  step_i,
    output logic            group_valid_o,
    output logic            group_keep_o,
    input  logic            group_ready_i,
    output car_fine_group_t group_o,
    output logic            busy_o
);

  `include "car_assert.svh"

  // STEP REGISTER
  logic                                        valid_q;
  car_fine_step_t                              step_q;

  // TEST RESULTS
  logic           [         2:0][CarTests-1:0] pass;
  logic           [CarTests-1:0]               hit;

  assign step_ready_o = !valid_q || group_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (step_ready_o) begin
      valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_ready_o && step_valid_i) begin
      step_q <= step_i;
    end
  end

  // SAMPLE TESTS
  // Row slot (t/8)*4 + t%4 and column slot ((t/4)%2)*4 + t%4, as the walk fills them.
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int t = 0; t < CarTests; t++) begin
        car_fine_sum_low_t  row_low;
        car_fine_sum_low_t  col_low;
        car_fine_sum_low_t  low;
        car_fine_sum_high_t high;
        row_low = step_q.row_low[i][(t/8)*4+t%4];
        col_low = step_q.col_low[i][((t/4)%2)*4+t%4];
        low = {1'b0, row_low[CarFineSumLowW-1:0]} + {1'b0, col_low[CarFineSumLowW-1:0]};
        high = step_q.row_base_high[i] + step_q.row_high[i][(t/8)*4+t%4] +
            step_q.col_base_high[i] + step_q.col_high[i][((t/4)%2)*4+t%4] +
            CarFineSumHighW'(row_low[CarFineSumLowW]) + CarFineSumHighW'(col_low[CarFineSumLowW]) +
            CarFineSumHighW'(low[CarFineSumLowW]);
        pass[i][t] = !high[CarFineSumHighW-1];
      end
    end
    hit = step_q.enable & (step_q.accept ? '1 : (pass[0] & pass[1] & pass[2]));
  end

  // QUAD MASKS
  always_comb begin
    group_o          = '0;
    group_o.kind     = step_q.kind;
    group_o.prim_end = step_q.prim_end;
    group_o.pos      = step_q.pos;
    group_o.ctx      = step_q.ctx;

    if (step_q.ctx.msaa4x) begin
      group_o.coverage[0] = hit;
    end else begin
      for (int q = 0; q < 4; q++) begin
        for (int p = 0; p < CarPixels; p++) begin
          group_o.coverage[q][4*p] = hit[4*q+p];
        end
      end
    end

    for (int q = 0; q < 4; q++) begin
      group_o.pending[q] = |group_o.coverage[q];
    end
  end

  // A primitive step without a covered quad is kept only when it ends the primitive.
  assign group_valid_o = valid_q;
  assign group_keep_o  = (step_q.kind != CarItemPrim) || step_q.prim_end || (|group_o.pending);
  assign busy_o        = valid_q;

  // CHECKS
  `CAR_ASSERT_KNOWN(test_valid_known_a, valid_q)
  `CAR_ASSERT(test_marker_empty_a, valid_q && step_q.kind != CarItemPrim |-> step_q.enable == '0)
  `CAR_COVER(test_full_step_c, valid_q && !step_q.accept && hit == '1)
  `CAR_COVER(test_empty_step_c, valid_q && step_q.kind == CarItemPrim && !group_keep_o)

endmodule
