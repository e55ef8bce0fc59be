// Registered carry-select adder built from narrow segments.
module car_setup_weight_cpa #(
    parameter int unsigned Width = 64,
    parameter int unsigned SegW  = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic             valid_o,
    output logic [Width-1:0] s_o
);

  `include "car_assert.svh"

  localparam int unsigned Segs = (Width + SegW - 1) / SegW;

  logic [ Segs-1:0] carry;
  logic [Width-1:0] sum;
  logic [Width-1:0] s_q;
  logic             valid_q;

  assign carry[0] = 1'b0;

  // SEGMENTS
  // Each segment adds both ways, and the carry from below picks one.
  for (genvar g = 0; g < Segs; g++) begin : g_seg
    localparam int unsigned Lo = g * SegW;
    localparam int unsigned W = (Width - Lo < SegW) ? Width - Lo : SegW;

    if (g + 1 < Segs) begin : g_mid
      logic [W:0] sum_zero;
      logic [W:0] sum_one;

      assign sum_zero   = {1'b0, a_i[Lo+:W]} + {1'b0, b_i[Lo+:W]};
      assign sum_one    = {1'b0, a_i[Lo+:W]} + {1'b0, b_i[Lo+:W]} + (W + 1)'(1);
      assign sum[Lo+:W] = carry[g] ? sum_one[W-1:0] : sum_zero[W-1:0];
      assign carry[g+1] = carry[g] ? sum_one[W] : sum_zero[W];
    end else begin : g_top
      logic [W-1:0] sum_zero;
      logic [W-1:0] sum_one;

      assign sum_zero   = a_i[Lo+:W] + b_i[Lo+:W];
      assign sum_one    = a_i[Lo+:W] + b_i[Lo+:W] + W'(1);
      assign sum[Lo+:W] = carry[g] ? sum_one : sum_zero;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s_q <= sum;
    end
  end

  assign valid_o = valid_q;
  assign s_o     = s_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(segment_width_a, SegW >= 1)
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)
  `CAR_ASSERT(sum_known_a, valid_o |-> !$isunknown(s_o))

endmodule
