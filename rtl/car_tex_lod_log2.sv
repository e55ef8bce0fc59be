// Exact floor(256 log2 x) of a non-negative FP32 value, as a signed 16-bit integer.
module car_tex_lod_log2
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  car_fp_t             value_i,
    output car_tex_log2_split_t split_o,
    input  car_tex_log2_split_t split_i,
    output car_tex_log2_t       log2_o
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned IndexW = 9;
  localparam int unsigned LowW = FracW - IndexW;
  localparam logic [ExpW-1:0] ExpBias = 8'd127;

  // The table read and the compare meet at split_o and split_i, so that a user can register
  // between them. Connected directly, the module is one combinational step.

  // TABLE READ
  logic [FracW-1:0] fraction;

  assign fraction         = value_i[FracW-1:0];
  assign split_o.exponent = value_i[CarFpW-2-:ExpW];
  assign split_o.low      = fraction[LowW-1:0];

  car_tex_lod_log2_table u_table (
      .index_i    (fraction[FracW-1-:IndexW]),
      .candidate_o(split_o.candidate),
      .offset_o   (split_o.offset)
  );

  // COMPARE
  // The next threshold lies in this interval only when its offset is below 2^14. The step
  // after the candidate is formed beside the compare, which then only chooses.
  logic            reached;
  logic [     7:0] candidate_next;
  logic [     7:0] steps;
  logic [ExpW-1:0] exp_unbiased;

  assign reached        = {1'b0, split_i.low} >= split_i.offset;
  assign candidate_next = split_i.candidate + 1'b1;
  assign steps          = reached ? candidate_next : split_i.candidate;
  assign exp_unbiased   = split_i.exponent - ExpBias;

  always_comb begin
    if (split_i.exponent == '0) begin
      log2_o = CarTexLog2Zero;
    end else if (split_i.exponent == '1) begin
      log2_o = CarTexLog2Inf;
    end else begin
      log2_o = {exp_unbiased, steps};
    end
  end

endmodule
