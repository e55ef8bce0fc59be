// Request parser: one item per active pixel, or one marker per request without one.
module car_tex_in
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                s_axis_tvalid_i,
    output logic                                s_axis_tready_o,
    input  logic           [  CarAxisDataW-1:0] s_axis_tdata_i,
    input  logic           [CarTexReqUserW-1:0] s_axis_tuser_i,
    input  logic                                s_axis_tlast_i,
    input  car_tex_desc_t  [   CarTexSlots-1:0] desc_i,
    input  logic                                hold_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output car_tex_pixel_t                      out_o,
    output logic                                malformed_o,
    output logic                                invalid_o,
    output logic                                busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Beats = 3;  // beats kept of a packet
  localparam int unsigned CountW = 3;  // beats seen of the open packet, saturating at 4
  // Buffers are filled and emptied in turn. A three-beat request fills while the requests ahead
  // of it issue, at least one cycle each, and this is the least count that hides its three beats
  // behind any requests ahead.
  localparam int unsigned Buffers = 4;
  localparam int unsigned BufferW = $clog2(Buffers);
  localparam int unsigned Grads = 4;  // dudx, dvdx, dudy, dvdy
  localparam int unsigned Lanes = CarAxisDataW / CarFpW;
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  // An item holds its credit through the operand register, the adder and the FIFO head, and for
  // two cycles more once a held output has filled the FIFO's output register, so that pushes go
  // through its RAM. This is the least depth that issues one item a cycle on that way, so a cycle
  // in which car_tex_lod holds its ready costs no more than itself.
  localparam int unsigned OutDepth = CarFaddLat + 5;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  // The FIFO's RAM takes the next power of two of entries, of which the credits use OutDepth, so
  // that no read address passes its end. Past the end the reference of the layout's equivalence
  // check reads x, and the check then has to prove the pointers in range, which took it up to
  // its whole budget.
  localparam int unsigned RamDepth = 1 << $clog2(OutDepth);

  localparam logic [CountW-1:0] CountMax = 3'd4;
  localparam car_fp_t FpNegZero = 32'h8000_0000;

  typedef logic [CarAxisDataW-1:0] beat_t;
  typedef logic [BufferW-1:0] buffer_t;

  // Item fields that bypass the adders
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;
    logic              req_last;
    logic [1:0]        pixel;
    car_tex_slot_t     slot;
    car_tex_grad_e     grad;
    car_lod_t          req_bias;
    car_lod_t          lod_in;
    car_fp_t           u;
    car_fp_t           v;
  } side_t;

  // NaN to +0, infinity to the largest finite value, denormal to a zero of its sign
  function automatic car_fp_t sanitize(car_fp_t value);
    if (value[CarFpW-2-:ExpW] == '1) begin
      return (value[FracW-1:0] != '0) ? CarFpZero : {value[CarFpW-1], CarFpMaxFinite[CarFpW-2:0]};
    end else if (value[CarFpW-2-:ExpW] == '0) begin
      return {value[CarFpW-1], {(CarFpW - 1) {1'b0}}};
    end
    return value;
  endfunction

  function automatic beat_t sanitize_beat(beat_t beat);
    beat_t result;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      result[CarFpW*lane+:CarFpW] = sanitize(beat[CarFpW*lane+:CarFpW]);
    end
    return result;
  endfunction

  function automatic buffer_t buffer_after(buffer_t index);
    return (32'(index) == Buffers - 1) ? '0 : index + 1'b1;
  endfunction

  // STATE
  logic                                                   tready_q;
  logic              [      CountW-1:0]                   count_q;
  buffer_t                                                fill_q;
  buffer_t                                                emit_q;
  logic              [     Buffers-1:0]                   complete_q;
  logic              [     Buffers-1:0]                   marker_q;
  logic              [     Buffers-1:0]                   malformed_q;
  logic              [     Buffers-1:0]                   invalid_q;
  logic              [     Buffers-1:0][CarTexPixels-1:0] remain_q;
  car_tex_req_user_t [     Buffers-1:0]                   header_q;
  beat_t             [     Buffers-1:0][       Beats-1:0] beat_q;
  logic                                                   malformed_event_q;
  logic                                                   invalid_event_q;
  logic              [     CreditW-1:0]                   credit_q;

  // PACKET INTAKE
  logic                                                   accept;
  logic                                                   last_accept;
  car_tex_req_user_t                                      header_in;
  car_tex_grad_e                                          grad_now;
  logic              [CarTexPixels-1:0]                   mask_now;
  car_tex_slot_t                                          slot_now;
  logic              [      CountW-1:0]                   count_inc;
  logic              [      CountW-1:0]                   count_need;
  logic                                                   packet_malformed;
  logic                                                   packet_invalid;
  logic                                                   packet_marker;

  assign accept           = s_axis_tvalid_i && tready_q;
  assign last_accept      = accept && s_axis_tlast_i;
  assign header_in        = car_tex_req_user_t'(s_axis_tuser_i);
  assign grad_now         = (count_q == '0) ? header_in.grad : header_q[fill_q].grad;
  assign mask_now         = (count_q == '0) ? header_in.mask : header_q[fill_q].mask;
  assign slot_now         = (count_q == '0) ? header_in.slot : header_q[fill_q].slot;
  assign count_inc        = (count_q == CountMax) ? CountMax : count_q + 1'b1;
  assign count_need       = (grad_now == CarTexGradExplicit) ? CountW'(3) : CountW'(1);

  assign packet_malformed = (grad_now == CarTexGradRsvd) || (count_inc != count_need);
  assign packet_invalid   = !packet_malformed && !desc_i[slot_now].valid;
  assign packet_marker    = packet_malformed || packet_invalid || (mask_now == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= '0;
      fill_q            <= '0;
      malformed_event_q <= 1'b0;
      invalid_event_q   <= 1'b0;
    end else begin
      if (last_accept) begin
        count_q <= '0;
        fill_q  <= buffer_after(fill_q);
      end else if (accept) begin
        count_q <= count_inc;
      end
      malformed_event_q <= last_accept && packet_malformed;
      invalid_event_q   <= last_accept && packet_invalid;
    end
  end

  // Beats past the third belong to a malformed packet and are dropped.
  always_ff @(posedge clk_i) begin
    if (accept && count_q < CountW'(Beats)) begin
      beat_q[fill_q][count_q[1:0]] <= sanitize_beat(s_axis_tdata_i);
    end
    if (accept && count_q == '0) begin
      header_q[fill_q] <= header_in;
    end
  end

  // PIXEL ISSUE
  logic                    credit_ok;
  logic                    issue;
  logic                    issue_done;
  logic [CarTexPixels-1:0] remain;
  logic [CarTexPixels-1:0] pick;
  logic [             1:0] pick_index;
  logic                    issue_marker;

  assign credit_ok    = credit_q < CreditW'(OutDepth);
  assign issue        = complete_q[emit_q] && credit_ok;
  assign remain       = remain_q[emit_q];
  assign pick         = remain & (~remain + 1'b1);
  assign issue_marker = marker_q[emit_q];
  assign issue_done   = issue && (issue_marker || (remain & ~pick) == '0);

  always_comb begin
    pick_index = '0;
    for (int unsigned p = CarTexPixels; p > 0; p--) begin
      if (remain[p-1]) begin
        pick_index = 2'(p - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q      <= '0;
      complete_q  <= '0;
      marker_q    <= '0;
      malformed_q <= '0;
      invalid_q   <= '0;
      remain_q    <= '0;
    end else begin
      if (last_accept) begin
        complete_q[fill_q]  <= 1'b1;
        marker_q[fill_q]    <= packet_marker;
        malformed_q[fill_q] <= packet_malformed;
        invalid_q[fill_q]   <= packet_invalid;
        remain_q[fill_q]    <= packet_marker ? '0 : mask_now;
      end
      if (issue) begin
        remain_q[emit_q] <= remain & ~pick;
      end
      if (issue_done) begin
        complete_q[emit_q] <= 1'b0;
        emit_q             <= buffer_after(emit_q);
      end
    end
  end

  // READY FOR THE NEXT BEAT
  // The flop looks one cycle ahead, so a buffer freed by the last issue takes a beat at once.
  logic [Buffers-1:0] complete_next;
  buffer_t            fill_next;
  logic [ CountW-1:0] count_next;

  always_comb begin
    complete_next = complete_q;
    if (issue_done) begin
      complete_next[emit_q] = 1'b0;
    end
    if (last_accept) begin
      complete_next[fill_q] = 1'b1;
    end
  end

  assign fill_next  = last_accept ? buffer_after(fill_q) : fill_q;
  assign count_next = last_accept ? '0 : (accept ? count_inc : count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= !complete_next[fill_next] && !(hold_i && count_next == '0);
    end
  end

  assign s_axis_tready_o = tready_q;

  // OPERANDS OF THE QUAD DIFFERENCES
  // Explicit gradients pass the adders as g + (-0), which is g exactly, so every mode shares one
  // path. Explicit LOD and markers send +0 + (-0), which is +0.
  car_tex_req_user_t                    issue_header;
  beat_t                                issue_uv;
  car_fp_t           [CarTexPixels-1:0] coord_u;
  car_fp_t           [CarTexPixels-1:0] coord_v;
  car_fp_t           [       Grads-1:0] grad_a;
  car_fp_t           [       Grads-1:0] grad_b;
  side_t                                side;

  assign issue_header = header_q[emit_q];
  assign issue_uv     = beat_q[emit_q][0];

  for (genvar p = 0; p < CarTexPixels; p++) begin : gen_coord
    assign coord_u[p] = issue_uv[2*CarFpW*p+:CarFpW];
    assign coord_v[p] = issue_uv[2*CarFpW*p+CarFpW+:CarFpW];
  end

  always_comb begin
    logic [1:0] row_left;
    logic [1:0] row_right;
    logic [1:0] col_top;
    logic [1:0] col_bottom;
    row_left   = pick_index & 2'b10;
    row_right  = pick_index | 2'b01;
    col_top    = pick_index & 2'b01;
    col_bottom = pick_index | 2'b10;
    grad_a     = '0;
    grad_b     = {Grads{FpNegZero}};
    if (!issue_marker) begin
      unique case (issue_header.grad)
        CarTexGradImplicit: begin
          grad_a = {
            coord_v[col_bottom], coord_u[col_bottom], coord_v[row_right], coord_u[row_right]
          };
          grad_b = {
            coord_v[col_top] ^ FpNegZero,
            coord_u[col_top] ^ FpNegZero,
            coord_v[row_left] ^ FpNegZero,
            coord_u[row_left] ^ FpNegZero
          };
        end
        CarTexGradExplicit: begin
          grad_a = {
            beat_q[emit_q][2][2*CarFpW*pick_index+CarFpW+:CarFpW],
            beat_q[emit_q][2][2*CarFpW*pick_index+:CarFpW],
            beat_q[emit_q][1][2*CarFpW*pick_index+CarFpW+:CarFpW],
            beat_q[emit_q][1][2*CarFpW*pick_index+:CarFpW]
          };
        end
        default: begin
          grad_a = '0;
        end
      endcase
    end
  end

  always_comb begin
    side.req.tag           = issue_header.tag;
    side.req.mask          = issue_header.mask;
    side.req.err_malformed = malformed_q[emit_q];
    side.req.err_invalid   = invalid_q[emit_q];
    side.marker            = issue_marker;
    side.req_last          = issue_done;
    side.pixel             = issue_marker ? 2'd0 : pick_index;
    side.slot              = issue_header.slot;
    side.grad              = issue_header.grad;
    side.req_bias          = issue_header.lod_bias;
    side.lod_in            = issue_marker ? '0 : issue_header.lod[pick_index];
    side.u                 = issue_marker ? CarFpZero : coord_u[pick_index];
    side.v                 = issue_marker ? CarFpZero : coord_v[pick_index];
  end

  // OPERAND REGISTER
  logic                op_valid_q;
  side_t               op_side_q;
  car_fp_t [Grads-1:0] op_a_q;
  car_fp_t [Grads-1:0] op_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_side_q <= side;
      op_a_q    <= grad_a;
      op_b_q    <= grad_b;
    end
  end

  // QUAD DIFFERENCES
  logic                side_valid;
  side_t               side_late;
  logic    [Grads-1:0] grad_valid;
  car_fp_t [Grads-1:0] grad_sum;

  car_delay #(
      .Width ($bits(side_t)),
      .Cycles(CarFaddLat)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q),
      .d_i    (op_side_q),
      .valid_o(side_valid),
      .q_o    (side_late)
  );

  for (genvar g = 0; g < Grads; g++) begin : gen_grad
    car_fp_add u_diff (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(op_valid_q),
        .a_i    (op_a_q[g]),
        .b_i    (op_b_q[g]),
        .valid_o(grad_valid[g]),
        .s_o    (grad_sum[g])
    );
  end

  // OUTPUT FIFO
  car_tex_pixel_t pixel;
  logic           fifo_full;
  logic           fifo_empty;
  logic           pop;

  always_comb begin
    pixel.req      = side_late.req;
    pixel.marker   = side_late.marker;
    pixel.req_last = side_late.req_last;
    pixel.pixel    = side_late.pixel;
    pixel.slot     = side_late.slot;
    pixel.grad     = side_late.grad;
    pixel.req_bias = side_late.req_bias;
    pixel.lod_in   = side_late.lod_in;
    pixel.u        = side_late.u;
    pixel.v        = side_late.v;
    pixel.dudx     = sanitize(grad_sum[0]);
    pixel.dvdx     = sanitize(grad_sum[1]);
    pixel.dudy     = sanitize(grad_sum[2]);
    pixel.dvdy     = sanitize(grad_sum[3]);
  end

  car_fifo #(
      .Width($bits(car_tex_pixel_t)),
      .Depth(RamDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (side_valid),
      .data_i (pixel),
      .full_o (fifo_full),
      .pop_i  (pop),
      .head_o (out_o),
      .empty_o(fifo_empty)
  );

  assign out_valid_o = !fifo_empty;
  assign pop         = out_valid_o && out_ready_i;

  // CREDITS
  // Counts every item from its issue to its pop, so the FIFO always has room for the adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(issue) - CreditW'(pop);
    end
  end

  assign malformed_o = malformed_event_q;
  assign invalid_o   = invalid_event_q;
  assign busy_o      = (count_q != '0) || (complete_q != '0) || (credit_q != '0);

  // CHECKS
  `CAR_ASSERT_INIT(in_buffers_a, Buffers >= 2 && Buffers <= (1 << BufferW))
  `CAR_ASSERT(in_buffer_range_a, 32'(fill_q) < Buffers && 32'(emit_q) < Buffers)
  // Buffers complete in turn from the one that issues, and the fill reaches a complete one only
  // when every buffer is complete.
  `CAR_ASSERT(in_complete_order_a, !complete_q[emit_q] |-> complete_q == '0)
  `CAR_ASSERT(in_complete_all_a, complete_q[fill_q] |-> (fill_q == emit_q && complete_q == '1))
  `CAR_ASSERT(in_accept_free_a, accept |-> !complete_q[fill_q])
  `CAR_ASSERT(in_hold_boundary_a, (accept && count_q == '0) |-> !$past(hold_i))
  `CAR_ASSERT(in_credit_bound_a, credit_q <= CreditW'(OutDepth))
  `CAR_ASSERT(in_fifo_room_a, side_valid |-> !fifo_full)
  `CAR_ASSERT(in_diff_valid_a, grad_valid == {Grads{side_valid}})
  `CAR_ASSERT(in_issue_item_a, issue |-> (issue_marker || remain != '0))
  `CAR_ASSERT(in_out_stable_a, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `CAR_ASSERT_KNOWN(in_tready_known_a, s_axis_tready_o)
  `CAR_ASSERT_KNOWN(in_out_valid_known_a, out_valid_o)
  `CAR_ASSERT(in_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `CAR_ASSERT(in_events_one_a, !(malformed_o && invalid_o))
  `CAR_COVER(in_explicit_c, last_accept && !packet_malformed && grad_now == CarTexGradExplicit)
  `CAR_COVER(in_malformed_long_c, last_accept && packet_malformed && count_q == CountMax)
  `CAR_COVER(in_invalid_c, last_accept && packet_invalid)
  `CAR_COVER(in_back_to_back_c, issue_done && last_accept)

endmodule
