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

  logic       need_qq;
  logic [1:0] need_uvq;
  logic       space_ok;
  logic       fire;
  logic       gap_q;
  logic       issue_valid_q;
  car_quad_t  issue_q;

  // QUEUE NEEDS
  always_comb begin
    need_qq  = 1'b0;
    need_uvq = 2'd0;
    unique case (quad_i.kind)
      CarItemPrim: begin
        need_qq  = 1'b1;
        need_uvq = quad_i.nuv;
      end
      CarItemToken: begin
        need_qq = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign space_ok = (qq_free_i >= QqCountW'(need_qq)) && (uvq_free_i >= UvqCountW'(need_uvq));

  // A two-set quad keeps lod busy for two cycles, so the following cycle issues nothing. Ready
  // does not look at rst_ni, because quad_valid_i comes from a flop that is low in reset.
  assign quad_ready_o  = !gap_q && space_ok;
  assign fire          = quad_valid_i && quad_ready_o;
  assign reserve_qq_o  = fire && need_qq;
  assign reserve_uvq_o = fire ? need_uvq : 2'd0;

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      gap_q         <= 1'b0;
    end else begin
      issue_valid_q <= fire;
      gap_q         <= fire && (quad_i.kind == CarItemPrim) && (quad_i.nuv == 2'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      issue_q <= quad_i;
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;
  assign busy_o        = issue_valid_q;

  // CHECKS
  `CAR_ASSERT(issue_nuv_range_a, quad_valid_i && quad_i.kind == CarItemPrim |-> quad_i.nuv <= 2'd2)
  `CAR_ASSERT(issue_kind_a, quad_valid_i |-> quad_i.kind != CarItemRsvd)
  `CAR_ASSERT(issue_gap_a, issue_valid_q && issue_q.kind == CarItemPrim && issue_q.nuv == 2'd2 |=>
                           !issue_valid_q)
  `CAR_ASSERT(issue_hold_a, quad_valid_i && !quad_ready_o |=> quad_valid_i && $stable(quad_i))
  `CAR_ASSERT_KNOWN(issue_valid_known_a, issue_valid_o)

endmodule
