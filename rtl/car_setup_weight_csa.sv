// Carry-save reduction of a set of rows to a sum and a carry vector.
module car_setup_weight_csa #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 32
) (
    input  logic [ Rows-1:0][Width-1:0] rows_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            carry_o
);

  `include "car_assert.svh"

  // Rows left after one level of 3:2 compressors
  function automatic int unsigned rows_after(int unsigned count);
    return (count / 3) * 2 + count % 3;
  endfunction

  function automatic int unsigned rows_at(int unsigned count, int unsigned level);
    int unsigned left = count;
    for (int unsigned l = 0; l < level; l++) begin
      left = rows_after(left);
    end
    return left;
  endfunction

  function automatic int unsigned level_count(int unsigned count);
    int unsigned left = count;
    int unsigned levels = 0;
    while (left > 2) begin
      left = rows_after(left);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count(Rows);

  logic [Width-1:0] tree[Levels+1][Rows]  /* verilator split_var */;

  // LEVEL ZERO
  for (genvar r = 0; r < Rows; r++) begin : g_input
    assign tree[0][r] = rows_i[r];
  end

  // COMPRESSOR LEVELS
  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Count = rows_at(Rows, l);
    localparam int unsigned Groups = Count / 3;
    localparam int unsigned Next = rows_after(Count);

    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [Width-1:0] a;
      logic [Width-1:0] b;
      logic [Width-1:0] c;
      logic [Width-2:0] majority;
      assign a = tree[l][3*g];
      assign b = tree[l][3*g+1];
      assign c = tree[l][3*g+2];
      assign majority = (a[Width-2:0] & b[Width-2:0]) | (a[Width-2:0] & c[Width-2:0]) |
                        (b[Width-2:0] & c[Width-2:0]);
      assign tree[l+1][2*g] = a ^ b ^ c;
      assign tree[l+1][2*g+1] = {majority, 1'b0};
    end

    for (genvar r = 3 * Groups; r < Count; r++) begin : g_pass
      assign tree[l+1][2*Groups+r-3*Groups] = tree[l][r];
    end

    for (genvar r = Next; r < Rows; r++) begin : g_unused
      assign tree[l+1][r] = '0;
    end
  end

  // RESULT
  assign sum_o = tree[Levels][0];
  if (Rows > 1) begin : g_two
    assign carry_o = tree[Levels][1];
  end else begin : g_one
    assign carry_o = '0;
  end

  // ASSERTIONS
  `CAR_ASSERT_INIT(rows_present_a, (Rows >= 1) && (Width >= 2))

endmodule
