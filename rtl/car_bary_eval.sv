// Exact c + a X + b Y for a sample position (X, Y) inside a quad.
module car_bary_eval #(
    parameter int unsigned ConstW = 90,
    parameter int unsigned SlopeW = 65,
    parameter int unsigned PosW   = 9,
    parameter int unsigned OutW   = 90
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [ConstW-1:0] c_i,
    input  logic signed [SlopeW-1:0] a_i,
    input  logic signed [SlopeW-1:0] b_i,
    input  logic        [  PosW-1:0] x_i,
    input  logic        [  PosW-1:0] y_i,
    output logic                     valid_o,
    output logic signed [  OutW-1:0] v_o
);

  `include "car_assert.svh"

  localparam int unsigned ChunkW = 12;
  localparam int unsigned Chunks = (SlopeW + ChunkW - 1) / ChunkW;
  localparam int unsigned ProdW = ChunkW + PosW + 2;  // signed chunk product and sum of two

  // VALID
  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  // STAGE 1: CHUNK PRODUCTS
  // Only the top chunk carries the sign; the lower chunks are unsigned.
  logic signed [ ChunkW:0] chunk_a [Chunks];
  logic signed [ ChunkW:0] chunk_b [Chunks];
  logic signed [ProdW-1:0] prod_a_q[Chunks];
  logic signed [ProdW-1:0] prod_b_q[Chunks];
  logic signed [ConstW-1:0] c_q1, c_q2;

  always_comb begin
    for (int k = 0; k < Chunks; k++) begin
      if (k == Chunks - 1) begin
        chunk_a[k] = (ChunkW + 1)'(a_i >>> (ChunkW * k));
        chunk_b[k] = (ChunkW + 1)'(b_i >>> (ChunkW * k));
      end else begin
        chunk_a[k] = {1'b0, a_i[ChunkW*k+:ChunkW]};
        chunk_b[k] = {1'b0, b_i[ChunkW*k+:ChunkW]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int k = 0; k < Chunks; k++) begin
        prod_a_q[k] <= ProdW'(chunk_a[k] * $signed({1'b0, x_i}));
        prod_b_q[k] <= ProdW'(chunk_b[k] * $signed({1'b0, y_i}));
      end
      c_q1 <= c_i;
    end
  end

  // STAGE 2: CHUNK SUMS
  logic signed [ProdW-1:0] chunk_sum_q[Chunks];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int k = 0; k < Chunks; k++) begin
        chunk_sum_q[k] <= prod_a_q[k] + prod_b_q[k];
      end
      c_q2 <= c_q1;
    end
  end

  // STAGES 3 AND 4: ONE ADD OF THREE ROWS
  // Chunks two apart do not overlap, so the even and the odd chunks each form one row by OR.
  logic [OutW-1:0] even_row;
  logic [OutW-1:0] odd_row;
  logic [OutW-1:0] sum;

  always_comb begin
    even_row = '0;
    odd_row  = '0;
    for (int k = 0; k < Chunks; k++) begin
      if (k % 2 == 0) begin
        even_row = even_row | (OutW'(chunk_sum_q[k]) << (ChunkW * k));
      end else begin
        odd_row = odd_row | (OutW'(chunk_sum_q[k]) << (ChunkW * k));
      end
    end
  end

  car_bary_add3 #(
      .Width(OutW)
  ) u_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[1]),
      .a_i    (OutW'(c_q2)),
      .b_i    (even_row),
      .c_i    (odd_row),
      .valid_o(valid_o),
      .s_o    (sum)
  );

  assign v_o = $signed(sum);

  // ASSERTIONS
  `CAR_ASSERT_INIT(ConstFitsOutput, ConstW <= OutW)
  `CAR_ASSERT_INIT(TopChunkFits, SlopeW - ChunkW * (Chunks - 1) <= ChunkW)

  for (genvar k = 0; k < Chunks - 1; k++) begin : gen_chunk_check
    `CAR_ASSERT(LowChunkSumPositive, valid_q[1] |-> chunk_sum_q[k] >= 0)
  end

endmodule
