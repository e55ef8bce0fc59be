// Exact floor(256 log2 x) of a non-negative FP32 value, as a signed 16-bit integer.
module car_tex_lod_log2
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  car_fp_t       value_i,
    output car_tex_log2_t log2_o
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned IndexW = 9;
  localparam int unsigned LowW = FracW - IndexW;
  localparam logic [ExpW-1:0] ExpBias = 8'd127;

  logic [ExpW-1:0] exponent;
  logic [FracW-1:0] fraction;
  logic [7:0] candidate;
  logic [LowW:0] offset;
  logic [7:0] steps;
  logic [ExpW-1:0] exp_unbiased;

  assign exponent = value_i[CarFpW-2-:ExpW];
  assign fraction = value_i[FracW-1:0];

  car_tex_lod_log2_table u_table (
      .index_i    (fraction[FracW-1-:IndexW]),
      .candidate_o(candidate),
      .offset_o   (offset)
  );

  // The next threshold lies in this interval only when its offset is below 2^14.
  assign steps = candidate + 8'({1'b0, fraction[LowW-1:0]} >= offset);
  assign exp_unbiased = exponent - ExpBias;

  always_comb begin
    if (exponent == '0) begin
      log2_o = CarTexLog2Zero;
    end else if (exponent == '1) begin
      log2_o = CarTexLog2Inf;
    end else begin
      log2_o = {exp_unbiased, steps};
    end
  end

endmodule
