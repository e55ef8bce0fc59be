// In-order quad and uv queues with credit accounting and the output serializer.
module car_order
  import car_pkg::*;
#(
  parameter int unsigned QqDepth   = CarQuadQDepth,
  parameter int unsigned UvqDepth  = CarUvQDepth,
  parameter int unsigned QqCountW  = $clog2(QqDepth + 1),
  parameter int unsigned UvqCountW = $clog2(UvqDepth + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    qq_we_i,
  input  car_qq_entry_t           qq_wdata_i,
  input  logic                    uvq_we_i,
  input  car_uvq_entry_t          uvq_wdata_i,
  input  logic                    reserve_qq_i,
  input  logic [1:0]              reserve_uvq_i,
  output logic [QqCountW-1:0]     qq_free_o,
  output logic [UvqCountW-1:0]    uvq_free_o,
  output logic                    m_axis_tvalid_o,
  input  logic                    m_axis_tready_i,
  output logic [CarAxisDataW-1:0] m_axis_tdata_o,
  output logic [CarOutUserW-1:0]  m_axis_tuser_o,
  output logic                    m_axis_tlast_o,
  output car_out_events_t         events_o,
  output logic                    busy_o
);

  `include "car_assert.svh"

  // QUEUES
  logic           qq_full;
  logic           qq_empty;
  logic           qq_pop;
  car_qq_entry_t  qq_head;
  logic           uvq_full;
  logic           uvq_empty;
  logic           uvq_pop;
  car_uvq_entry_t uvq_head;

  car_fifo #(
    .Width ($bits(car_qq_entry_t)),
    .Depth (QqDepth)
  ) u_quad_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (qq_we_i),
    .data_i  (qq_wdata_i),
    .full_o  (qq_full),
    .pop_i   (qq_pop),
    .head_o  (qq_head),
    .empty_o (qq_empty)
  );

  car_fifo #(
    .Width ($bits(car_uvq_entry_t)),
    .Depth (UvqDepth)
  ) u_uv_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (uvq_we_i),
    .data_i  (uvq_wdata_i),
    .full_o  (uvq_full),
    .pop_i   (uvq_pop),
    .head_o  (uvq_head),
    .empty_o (uvq_empty)
  );

  // CREDITS
  // Free counts drop at reservation and recover when an entry leaves its queue.
  logic [QqCountW-1:0]  qq_free_q;
  logic [UvqCountW-1:0] uvq_free_q;
  logic [QqCountW-1:0]  qq_inflight_q;   // reserved, not yet written
  logic [UvqCountW-1:0] uvq_inflight_q;
  logic [QqCountW-1:0]  qq_count_q;      // written, not yet popped
  logic [UvqCountW-1:0] uvq_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qq_free_q      <= QqCountW'(QqDepth);
      uvq_free_q     <= UvqCountW'(UvqDepth);
      qq_inflight_q  <= '0;
      uvq_inflight_q <= '0;
      qq_count_q     <= '0;
      uvq_count_q    <= '0;
    end else begin
      qq_free_q      <= qq_free_q - QqCountW'(reserve_qq_i) + QqCountW'(qq_pop);
      uvq_free_q     <= uvq_free_q - UvqCountW'(reserve_uvq_i) + UvqCountW'(uvq_pop);
      qq_inflight_q  <= qq_inflight_q + QqCountW'(reserve_qq_i) - QqCountW'(qq_we_i);
      uvq_inflight_q <= uvq_inflight_q + UvqCountW'(reserve_uvq_i) - UvqCountW'(uvq_we_i);
      qq_count_q     <= qq_count_q + QqCountW'(qq_we_i) - QqCountW'(qq_pop);
      uvq_count_q    <= uvq_count_q + UvqCountW'(uvq_we_i) - UvqCountW'(uvq_pop);
    end
  end

  assign qq_free_o  = qq_free_q;
  assign uvq_free_o = uvq_free_q;

  // SERIALIZER
  logic                    out_valid_q;
  logic [CarAxisDataW-1:0] out_data_q;
  logic [CarOutUserW-1:0]  out_user_q;
  logic                    out_last_q;
  logic                    out_quad_pkt_q;   // beat belongs to a quad packet
  logic [1:0]              uv_left_q;        // uv beats still owed by the current quad
  logic [1:0]              uv_set_q;
  logic                    load;
  car_beat_e               qq_head_kind;
  car_beat_e               uvq_head_kind;
  logic                    uvq_head_set;
  car_beat_e               out_kind;

  // The beat kind sits in the low bits of every tuser layout.
  assign qq_head_kind  = car_beat_e'(qq_head.user[1:0]);
  assign uvq_head_kind = car_beat_e'(uvq_head.user[1:0]);
  assign uvq_head_set  = uvq_head.user[2];

  assign load    = !out_valid_q || m_axis_tready_i;
  assign qq_pop  = load && (uv_left_q == 2'd0) && !qq_empty;
  assign uvq_pop = load && (uv_left_q != 2'd0) && !uvq_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_last_q     <= 1'b0;
      out_quad_pkt_q <= 1'b0;
      uv_left_q      <= 2'd0;
      uv_set_q       <= 2'd0;
    end else if (load) begin
      out_valid_q <= qq_pop || uvq_pop;
      if (qq_pop) begin
        out_last_q     <= (qq_head.nuv == 2'd0);
        out_quad_pkt_q <= (qq_head_kind == CarBeatQuad);
        uv_left_q      <= qq_head.nuv;
        uv_set_q       <= 2'd0;
      end else if (uvq_pop) begin
        out_last_q <= (uv_left_q == 2'd1);
        uv_left_q  <= uv_left_q - 2'd1;
        uv_set_q   <= uv_set_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (qq_pop) begin
      out_data_q <= qq_head.data;
      out_user_q <= qq_head.user;
    end else if (uvq_pop) begin
      out_data_q <= uvq_head.data;
      out_user_q <= uvq_head.user;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tuser_o  = out_user_q;
  assign out_kind        = car_beat_e'(out_user_q[1:0]);
  assign m_axis_tlast_o  = out_last_q;

  // EVENTS
  logic handshake;

  assign handshake          = out_valid_q && m_axis_tready_i;
  assign events_o.quad_out  = handshake && out_last_q && out_quad_pkt_q;
  assign events_o.token_out = handshake && (out_kind == CarBeatToken);

  assign busy_o = out_valid_q || !qq_empty || !uvq_empty || (qq_inflight_q != '0) ||
                  (uvq_inflight_q != '0);

  // CHECKS
  `CAR_ASSERT(qq_no_overflow_a, qq_we_i |-> !qq_full)
  `CAR_ASSERT(uvq_no_overflow_a, uvq_we_i |-> !uvq_full)
  `CAR_ASSERT(qq_credit_conservation_a,
              32'(qq_free_q) + 32'(qq_inflight_q) + 32'(qq_count_q) == QqDepth)
  `CAR_ASSERT(uvq_credit_conservation_a,
              32'(uvq_free_q) + 32'(uvq_inflight_q) + 32'(uvq_count_q) == UvqDepth)
  `CAR_ASSERT(qq_write_reserved_a, qq_we_i |-> qq_inflight_q != '0)
  `CAR_ASSERT(uvq_write_reserved_a, uvq_we_i |-> uvq_inflight_q != '0)
  `CAR_ASSERT(qq_reserve_space_a, reserve_qq_i |-> qq_free_q != '0)
  `CAR_ASSERT(uvq_reserve_space_a, 32'(reserve_uvq_i) <= 32'(uvq_free_q))
  `CAR_ASSERT(qq_head_kind_a, qq_pop |-> qq_head_kind inside {CarBeatQuad, CarBeatToken})
  `CAR_ASSERT(uv_order_a, uvq_pop |-> uvq_head_kind == CarBeatUv &&
                                      {1'b0, uvq_head_set} == uv_set_q)
  `CAR_ASSERT(token_no_uv_a, qq_pop && qq_head_kind == CarBeatToken |-> qq_head.nuv == 2'd0)
  `CAR_ASSERT(out_hold_a, out_valid_q && !m_axis_tready_i |=> out_valid_q && $stable(out_data_q) &&
                          $stable(out_user_q) && $stable(out_last_q))
  `CAR_ASSERT_KNOWN(out_valid_known_a, out_valid_q)

endmodule
