// Input skid register with its ready from a flop, offering one beat a cycle to the stage behind.
module car_skid #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             open_i,   // the input may take a beat, besides the skid
    output logic             ready_o,  // low in reset and in the first cycle after it
    input  logic [Width-1:0] data_i,
    input  logic             take_i,   // the stage behind moves on
    output logic             valid_o,  // a beat is offered to the stage behind
    output logic [Width-1:0] data_o,
    output logic             held_o    // a beat waits in the skid register
);

  `include "car_assert.svh"

  logic             skid_valid_q;
  logic             skid_valid_d;
  logic             ready_q;
  logic             accept;
  logic [Width-1:0] skid_q;

  assign ready_o      = ready_q & open_i;
  assign accept       = valid_i & ready_o;
  assign skid_valid_d = take_i ? 1'b0 : (skid_valid_q | accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= ~skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!take_i && accept) begin
      skid_q <= data_i;
    end
  end

  assign valid_o = skid_valid_q | accept;
  assign data_o  = skid_valid_q ? skid_q : data_i;
  assign held_o  = skid_valid_q;

  // CHECKS
  `CAR_ASSERT(skid_only_when_stalled_a, skid_valid_q |-> !$past(take_i))
  // The sampled reset is checked too, because disable iff misses a reset that is released at
  // this edge after it fell between two edges.
  `CAR_ASSERT(ready_is_skid_free_a, rst_ni && $past(rst_ni) |-> (ready_q == !skid_valid_q))
  `CAR_ASSERT_KNOWN(ready_known_a, ready_o)

endmodule
