// Three-operand adder: carry-save compression, then a carry-select add in 24-bit segments.
module car_bary_add3 #(
    parameter int unsigned Width = 92
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    output logic             valid_o,
    output logic [Width-1:0] s_o
);

  `include "car_assert.svh"

  localparam int unsigned SegW = 24;
  localparam int unsigned Segments = (Width + SegW - 1) / SegW;
  localparam int unsigned PadW = Segments * SegW;

  // VALID
  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  // STAGE 1: COMPRESS AND ADD SEGMENTS
  logic [PadW-1:0] sum;
  logic [PadW-1:0] carry;
  logic [  SegW:0] seg_plain_d[Segments];  // carry-in zero
  logic [  SegW:0] seg_plus_d [Segments];  // carry-in one
  logic [  SegW:0] seg_plain_q[Segments];
  logic [  SegW:0] seg_plus_q [Segments];

  logic [PadW-1:0] a_pad, b_pad, c_pad;

  assign a_pad = PadW'(a_i);
  assign b_pad = PadW'(b_i);
  assign c_pad = PadW'(c_i);
  assign sum   = a_pad ^ b_pad ^ c_pad;
  assign carry = ((a_pad & b_pad) | (a_pad & c_pad) | (b_pad & c_pad)) << 1;

  always_comb begin
    for (int j = 0; j < Segments; j++) begin
      seg_plain_d[j] = {1'b0, sum[j*SegW+:SegW]} + {1'b0, carry[j*SegW+:SegW]};
      seg_plus_d[j]  = {1'b0, sum[j*SegW+:SegW]} + {1'b0, carry[j*SegW+:SegW]} + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      seg_plain_q <= seg_plain_d;
      seg_plus_q  <= seg_plus_d;
    end
  end

  // STAGE 2: SELECT ON THE SEGMENT CARRIES
  logic [ PadW-1:0] total;
  logic [Width-1:0] s_q;

  always_comb begin
    logic carry_in;
    carry_in = 1'b0;
    total    = '0;
    for (int j = 0; j < Segments; j++) begin
      total[j*SegW+:SegW] = carry_in ? seg_plus_q[j][SegW-1:0] : seg_plain_q[j][SegW-1:0];
      carry_in            = carry_in ? seg_plus_q[j][SegW] : seg_plain_q[j][SegW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s_q <= total[Width-1:0];
    end
  end

  assign valid_o = valid_q[1];
  assign s_o     = s_q;

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)

endmodule
