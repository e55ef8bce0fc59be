// Issue point: admits a quad into the fixed-latency interpolation pipeline once its queue space is reserved.
module car_issue
  import car_pkg::*;
#(
  parameter int unsigned QqCountW  = 7,
  parameter int unsigned UvqCountW = 7
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 quad_valid_i,
  output logic                 quad_ready_o,
  input  car_quad_t            quad_i,
  input  logic [QqCountW-1:0]  qq_free_i,
  input  logic [UvqCountW-1:0] uvq_free_i,
  output logic                 reserve_qq_o,
  output logic [1:0]           reserve_uvq_o,
  output logic                 issue_valid_o,
  output car_quad_t            issue_o,
  output logic                 busy_o
);

  `include "car_assert.svh"

  logic       quad_valid;     // offered by the skid
  car_quad_t  quad;
  logic       quad_held;
  logic       need_qq;
  logic [1:0] need_uvq;
  logic       space_ok;
  logic       fire;
  logic       gap_q;
  logic       issue_valid_q;
  car_quad_t  issue_q;

  // INPUT SKID
  // Ready comes from a flop because the quad handshake crosses a layout cut.
  car_skid #(
    .Width ($bits(car_quad_t))
  ) u_skid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (quad_valid_i),
    .open_i  (1'b1),
    .ready_o (quad_ready_o),
    .data_i  (quad_i),
    .take_i  (fire),
    .valid_o (quad_valid),
    .data_o  (quad),
    .held_o  (quad_held)
  );

  // QUEUE NEEDS
  always_comb begin
    need_qq  = 1'b0;
    need_uvq = 2'd0;
    unique case (quad.kind)
      CarItemPrim: begin
        need_qq  = 1'b1;
        need_uvq = quad.nuv;
      end
      CarItemToken: begin
        need_qq = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign space_ok = (qq_free_i >= QqCountW'(need_qq)) && (uvq_free_i >= UvqCountW'(need_uvq));

  // A two-set quad keeps lod busy for two cycles, so the following cycle issues nothing
  assign fire          = quad_valid && !gap_q && space_ok;
  assign reserve_qq_o  = fire && need_qq;
  assign reserve_uvq_o = fire ? need_uvq : 2'd0;

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      gap_q         <= 1'b0;
    end else begin
      issue_valid_q <= fire;
      gap_q         <= fire && (quad.kind == CarItemPrim) && (quad.nuv == 2'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      issue_q <= quad;
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;
  assign busy_o        = issue_valid_q | quad_held;

  // CHECKS
  `CAR_ASSERT(issue_nuv_range_a, quad_valid_i && quad_i.kind == CarItemPrim |-> quad_i.nuv <= 2'd2)
  `CAR_ASSERT(issue_kind_a, quad_valid_i |-> quad_i.kind != CarItemRsvd)
  `CAR_ASSERT(issue_gap_a, issue_valid_q && issue_q.kind == CarItemPrim && issue_q.nuv == 2'd2 |=>
                           !issue_valid_q)
  `CAR_ASSERT(quad_hold_a, quad_valid_i && !quad_ready_o |=> quad_valid_i && $stable(quad_i))
  `CAR_ASSERT(issue_hold_a, quad_valid && !fire |=> quad_valid && $stable(quad))
  `CAR_ASSERT_KNOWN(issue_valid_known_a, issue_valid_o)

endmodule
