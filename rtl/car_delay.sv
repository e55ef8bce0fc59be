// Delay line that keeps side data in step with a valid-qualified pipeline.
module car_delay #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Cycles = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] d_i,
    output logic             valid_o,
    output logic [Width-1:0] q_o
);

  `include "car_assert.svh"

  if (Cycles == 0) begin : gen_wire
    logic unused_clock;

    assign unused_clock = clk_i ^ rst_ni;
    assign valid_o      = valid_i;
    assign q_o          = d_i;
  end else begin : gen_stages
    logic [Cycles-1:0]            valid_q;
    logic [Cycles-1:0][Width-1:0] stage_q;

    // VALID
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int unsigned i = 1; i < Cycles; i++) begin
          valid_q[i] <= valid_q[i-1];
        end
      end
    end

    // DATA
    // No reset; a stage loads only when the item entering it is valid.
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        stage_q[0] <= d_i;
      end
      for (int unsigned i = 1; i < Cycles; i++) begin
        if (valid_q[i-1]) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign valid_o = valid_q[Cycles-1];
    assign q_o     = stage_q[Cycles-1];

    // CHECKS
    `CAR_ASSERT_KNOWN(delay_valid_known_a, valid_o)
    `CAR_ASSERT(delay_data_known_a, valid_o |-> !$isunknown(q_o))
  end

endmodule
