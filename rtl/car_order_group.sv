// Issue point, in-order queues and token FIFO, laid out as one block.
module car_order_group
  import car_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // Fine to issue
  input  logic                    quad_valid_i,
  output logic                    quad_ready_o,
  input  car_quad_t               quad_i,

  // Issue to bary
  output logic                    issue_valid_o,
  output car_quad_t               issue_o,

  // Token payloads
  input  logic                    tok_push_i,
  input  logic [CarAxisDataW-1:0] tok_push_data_i,
  output logic                    tok_full_o,
  input  logic                    tok_pop_i,
  output logic [CarAxisDataW-1:0] tok_head_o,
  output logic                    tok_empty_o,

  // Bary and lod to order
  input  logic                    qq_we_i,
  input  car_qq_entry_t           qq_wdata_i,
  input  logic                    uvq_we_i,
  input  car_uvq_entry_t          uvq_wdata_i,

  // Quad and token stream
  output logic                    m_axis_tvalid_o,
  input  logic                    m_axis_tready_i,
  output logic [CarAxisDataW-1:0] m_axis_tdata_o,
  output logic [CarOutUserW-1:0]  m_axis_tuser_o,
  output logic                    m_axis_tlast_o,

  output car_out_events_t         events_o,
  output logic                    issue_busy_o,
  output logic                    order_busy_o
);

  localparam int unsigned QqCountW  = $clog2(CarQuadQDepth + 1);
  localparam int unsigned UvqCountW = $clog2(CarUvQDepth + 1);

  logic                 reserve_qq;
  logic [1:0]           reserve_uvq;
  logic [QqCountW-1:0]  qq_free;
  logic [UvqCountW-1:0] uvq_free;

  car_fifo #(
    .Width (CarAxisDataW),
    .Depth (CarTokenFifoDepth)
  ) u_token_fifo (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (tok_push_i),
    .data_i  (tok_push_data_i),
    .full_o  (tok_full_o),
    .pop_i   (tok_pop_i),
    .head_o  (tok_head_o),
    .empty_o (tok_empty_o)
  );

  car_issue #(
    .QqCountW  (QqCountW),
    .UvqCountW (UvqCountW)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quad_valid_i  (quad_valid_i),
    .quad_ready_o  (quad_ready_o),
    .quad_i        (quad_i),
    .qq_free_i     (qq_free),
    .uvq_free_i    (uvq_free),
    .reserve_qq_o  (reserve_qq),
    .reserve_uvq_o (reserve_uvq),
    .issue_valid_o (issue_valid_o),
    .issue_o       (issue_o),
    .busy_o        (issue_busy_o)
  );

  car_order #(
    .QqCountW  (QqCountW),
    .UvqCountW (UvqCountW)
  ) u_order (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .qq_we_i         (qq_we_i),
    .qq_wdata_i      (qq_wdata_i),
    .uvq_we_i        (uvq_we_i),
    .uvq_wdata_i     (uvq_wdata_i),
    .reserve_qq_i    (reserve_qq),
    .reserve_uvq_i   (reserve_uvq),
    .qq_free_o       (qq_free),
    .uvq_free_o      (uvq_free),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .events_o        (events_o),
    .busy_o          (order_busy_o)
  );

endmodule
