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
  localparam int unsigned MaxRows = 64;

  // Width of chunk k of an operand of width w, the top chunk being narrower
  function automatic int unsigned chunk_width(int unsigned w, int unsigned k);
    return (w - k * ChunkW < ChunkW) ? w - k * ChunkW : ChunkW;
  endfunction

  // Width of the product of two chunks, one bit less where either is a single bit
  function automatic int unsigned part_width(int unsigned i, int unsigned j);
    int unsigned a_width = chunk_width(AW, i);
    int unsigned b_width = chunk_width(BW, j);
    return (a_width == 1 || b_width == 1) ? a_width + b_width - 1 : a_width + b_width;
  endfunction

  function automatic int unsigned least(int unsigned a, int unsigned b, int unsigned c);
    return (a < b) ? ((a < c) ? a : c) : ((b < c) ? b : c);
  endfunction

  function automatic int unsigned greatest(int unsigned a, int unsigned b, int unsigned c);
    return (a > b) ? ((a > c) ? a : c) : ((b > c) ? b : c);
  endfunction

  // Lowest (top = 0) or highest (top = 1) bit that the carry vector of the tree can set. It
  // follows the grouping of car_setup_weight_csa. The sum of three rows spans the outermost of
  // their bounds, and their carry, which needs two set bits, starts one above the middle one.
  function automatic int unsigned carry_bound(bit top);
    int unsigned edge_bit[MaxRows];
    int unsigned next    [MaxRows];
    int unsigned count;
    int unsigned groups;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    for (int unsigned i = 0; i < AChunks; i++) begin
      for (int unsigned j = 0; j < BChunks; j++) begin
        edge_bit[i*BChunks+j] = ChunkW * (i + j) + (top ? part_width(i, j) - 1 : 0);
      end
    end
    for (int unsigned r = Parts; r < Rows; r++) begin
      edge_bit[r] = (top && r == Parts) ? PW - 1 : BW;
    end
    count = Rows;
    while (count > 2) begin
      groups = count / 3;
      for (int unsigned g = 0; g < groups; g++) begin
        a = edge_bit[3*g];
        b = edge_bit[3*g+1];
        c = edge_bit[3*g+2];
        next[2*g] = top ? greatest(a, b, c) : least(a, b, c);
        next[2*g+1] = a + b + c - least(a, b, c) - greatest(a, b, c) + 1;
      end
      for (int unsigned r = 3 * groups; r < count; r++) begin
        next[2*groups+r-3*groups] = edge_bit[r];
      end
      count = 2 * groups + count % 3;
      for (int unsigned r = 0; r < count; r++) begin
        edge_bit[r] = next[r];
      end
    end
    if (count < 2) begin
      return top ? 0 : PW;
    end
    if (top) begin
      return (edge_bit[1] >= PW) ? PW - 1 : edge_bit[1];
    end
    return (edge_bit[1] > PW) ? PW : edge_bit[1];
  endfunction

  localparam int unsigned CarryLow = carry_bound(1'b0);
  localparam int unsigned CarryHigh = carry_bound(1'b1);
  localparam int unsigned CarryW = CarryHigh + 1 - CarryLow;

  // A signed b is read as its bit pattern minus 2^BW, so a negative b adds (~a + 1) << BW in
  // two correction rows.
  logic [  Rows-1:0][PW-1:0] rows;
  logic [    PW-1:0]         csa_sum;
  // verilator lint_off UNUSEDSIGNAL
  logic [    PW-1:0]         csa_carry;  // zero outside CarryHigh to CarryLow
  // verilator lint_on UNUSEDSIGNAL
  logic [    PW-1:0]         sum_q;
  logic [CarryW-1:0]         carry_q;
  logic                      part_valid_q;
  logic                      sum_valid_q;

  // PARTIAL PRODUCTS
  // Every chunk of b multiplies its own copy of a. The copies differ where a chunk of b is zero,
  // so synthesis keeps them apart and no register drives all the partial products. Each register
  // is as wide as its product, so the narrow top chunks leave no constant bits.
  for (genvar i = 0; i < AChunks; i++) begin : g_a
    for (genvar j = 0; j < BChunks; j++) begin : g_b
      localparam int unsigned AChunkW = chunk_width(AW, i);
      localparam int unsigned BChunkW = chunk_width(BW, j);
      localparam int unsigned PartW = part_width(i, j);

      logic [PartW-1:0] part_q;

      always_ff @(posedge clk_i) begin
        if (valid_i) begin
          part_q <= PartW'(a_part_i[j][i*ChunkW+:AChunkW] * b_i[j*ChunkW+:BChunkW]);
        end
      end

      assign rows[i*BChunks+j] = PW'(part_q) << (ChunkW * (i + j));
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
      carry_q <= csa_carry[CarryHigh:CarryLow];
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
      .b_i    (PW'(carry_q) << CarryLow),
      .valid_o(valid_o),
      .s_o    (p_o)
  );

  // ASSERTIONS
  `CAR_ASSERT_INIT(
      chunk_width_a,
      (ChunkW >= 1) && (AW >= 1) && (BW >= 2) && (Rows <= MaxRows) && (Rows >= 2) && (CarryHigh >= CarryLow))
  `CAR_ASSERT(carry_bits_a,
              part_valid_q |-> csa_carry == (PW'(csa_carry[CarryHigh:CarryLow]) << CarryLow))

  for (genvar j = 0; j < BChunks; j++) begin : g_part_a
    `CAR_ASSERT(a_part_a,
                valid_i |-> a_part_i[j] == a_i || (a_part_i[j] == '0 && b_i[j*ChunkW+:chunk_width(
                    BW, j
                )] == '0))
  end

endmodule
