// Pipelined unsigned-by-signed integer multiplier from narrow partial products.
module car_setup_weight_mul #(
    parameter  int unsigned AW      = 40,                         // unsigned operand
    parameter  int unsigned BW      = 25,                         // signed operand when BSigned
    parameter  bit          BSigned = 1'b1,
    parameter  int unsigned ChunkW  = 12,
    localparam int unsigned PW      = AW + BW,
    localparam int unsigned BChunks = (BW + ChunkW - 1) / ChunkW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [     AW-1:0]         a_i,
    input  logic [BChunks-1:0][AW-1:0] a_part_i,  // a, or zero where that chunk of b is zero
    input  logic [     BW-1:0]         b_i,
    output logic                       valid_o,
    output logic [     PW-1:0]         p_o
);

  `include "car_assert.svh"

  localparam int unsigned AChunks = (AW + ChunkW - 1) / ChunkW;
  localparam int unsigned Parts = AChunks * BChunks;
  localparam int unsigned FixRows = BSigned ? 2 : 0;
  localparam int unsigned Rows = Parts + FixRows;
  localparam int unsigned PartW = 2 * ChunkW;

  // A signed b is read as its bit pattern minus 2^BW, so a negative b adds (~a + 1) << BW in
  // two correction rows.
  logic [       BChunks-1:0][AChunks*ChunkW-1:0] a_pad;
  logic [BChunks*ChunkW-1:0]                     b_pad;
  logic [         Parts-1:0][         PartW-1:0] part_d;
  logic [         Parts-1:0][         PartW-1:0] part_q;
  logic [          Rows-1:0][            PW-1:0] rows;
  logic [            PW-1:0]                     csa_sum;
  logic [            PW-1:0]                     csa_carry;
  logic [            PW-1:0]                     sum_q;
  logic [            PW-1:0]                     carry_q;
  logic                                          part_valid_q;
  logic                                          sum_valid_q;

  for (genvar j = 0; j < BChunks; j++) begin : g_a_pad
    assign a_pad[j] = (AChunks * ChunkW)'(a_part_i[j]);
  end
  assign b_pad = (BChunks * ChunkW)'(b_i);

  // PARTIAL PRODUCTS
  // Every chunk of b multiplies its own copy of a. The copies differ where a chunk of b is zero,
  // so synthesis keeps them apart and no register drives all the partial products.
  for (genvar i = 0; i < AChunks; i++) begin : g_a
    for (genvar j = 0; j < BChunks; j++) begin : g_b
      assign part_d[i*BChunks+j] = a_pad[j][i*ChunkW+:ChunkW] * b_pad[j*ChunkW+:ChunkW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      part_q <= part_d;
    end
  end

  // ROW PLACEMENT
  for (genvar i = 0; i < AChunks; i++) begin : g_row_a
    for (genvar j = 0; j < BChunks; j++) begin : g_row_b
      assign rows[i*BChunks+j] = PW'(part_q[i*BChunks+j]) << (ChunkW * (i + j));
    end
  end

  if (BSigned) begin : g_fix
    logic          b_neg;
    logic [AW-1:0] fix_q;
    logic          neg_q;

    assign b_neg = b_i[BW-1];

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        fix_q <= b_neg ? ~a_i : '0;
        neg_q <= b_neg;
      end
    end

    assign rows[Parts]   = {fix_q, {BW{1'b0}}};
    assign rows[Parts+1] = PW'({neg_q, {BW{1'b0}}});
  end

  // CARRY-SAVE TREE
  car_setup_weight_csa #(
      .Rows (Rows),
      .Width(PW)
  ) u_csa (
      .rows_i (rows),
      .sum_o  (csa_sum),
      .carry_o(csa_carry)
  );

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      sum_q   <= csa_sum;
      carry_q <= csa_carry;
    end
  end

  // VALID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      part_valid_q <= valid_i;
      sum_valid_q  <= part_valid_q;
    end
  end

  // FINAL ADD
  car_setup_weight_cpa #(
      .Width(PW)
  ) u_cpa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .a_i    (sum_q),
      .b_i    (carry_q),
      .valid_o(valid_o),
      .s_o    (p_o)
  );

  // ASSERTIONS
  `CAR_ASSERT_INIT(chunk_width_a, (ChunkW >= 1) && (AW >= 1) && (BW >= 2))

  for (genvar j = 0; j < BChunks; j++) begin : g_part_a
    `CAR_ASSERT(
        a_part_a,
        valid_i |-> a_part_i[j] == a_i || (a_part_i[j] == '0 && b_pad[j*ChunkW+:ChunkW] == '0))
  end

endmodule
