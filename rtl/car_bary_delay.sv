// Fixed delay line of registers.
module car_bary_delay #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Cycles = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  // A delay of zero cycles is a wire.
  if (Cycles == 0) begin : gen_wire
    logic unused_clock;

    assign unused_clock = clk_i ^ rst_ni;
    assign q_o          = d_i;
  end else begin : gen_stages
    logic [Width-1:0] stage_q[Cycles];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < Cycles; i++) begin
          stage_q[i] <= '0;
        end
      end else begin
        stage_q[0] <= d_i;
        for (int i = 1; i < Cycles; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign q_o = stage_q[Cycles-1];
  end

endmodule
