// Barycentric and depth stage: one quad, token or end item a cycle at a fixed latency.
module car_bary
  import car_pkg::*;
#(
    parameter int unsigned Slots = CarSlotsDefault
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              issue_valid_i,
    input  car_quad_t                         issue_i,
    input  logic                              slot_we_i,
    input  car_slot_t                         slot_idx_i,
    input  car_bary_slot_t                    slot_i,
    input  logic           [CarAxisDataW-1:0] tok_head_i,
    input  logic                              tok_empty_i,
    output logic                              tok_pop_o,
    output logic                              qq_we_o,
    output car_qq_entry_t                     qq_wdata_o,
    output logic                              bary_valid_o,
    output car_bary_out_t                     bary_o,
    output logic                              busy_o
);

  `include "car_assert.svh"

  localparam int unsigned SlotAddrW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned PosW = CarOffW + 1;
  localparam int unsigned PixelLat = 29;  // car_bary_pixel, inputs to outputs
  localparam int unsigned Latency = PixelLat + 1;  // slot read ahead of the pixels
  localparam int unsigned CountW = $clog2(Latency + 2);

  typedef struct packed {
    car_item_e       kind;
    car_slot_t       slot;
    logic            last;
    logic [1:0]      nuv;
    car_quad_coord_t quad_x;
    car_quad_coord_t quad_y;
    logic [15:0]     coverage;
  } control_t;

  typedef struct packed {
    car_prim_id_t prim_id;
    logic         front;
  } prim_info_t;

  // SLOT RAM
  logic           slot_re;
  car_bary_slot_t slot_rdata;

  assign slot_re = issue_valid_i && (issue_i.kind == CarItemPrim);

  car_ram_1r1w #(
      .Width($bits(car_bary_slot_t)),
      .Depth(Slots)
  ) u_slot_ram (
      .clk_i  (clk_i),
      .we_i   (slot_we_i),
      .waddr_i(SlotAddrW'(slot_idx_i)),
      .wdata_i(slot_i),
      .re_i   (slot_re),
      .raddr_i(SlotAddrW'(issue_i.slot)),
      .rdata_o(slot_rdata)
  );

  // ITEM REGISTER
  // Only primitives enter the pixel datapaths. Tokens and end items pass in the control pipeline.
  control_t                            control_d;
  logic                                prim_q;
  car_ahat_t [          2:0]           ahat_q;
  car_edge_t [          2:0]           edge_q;
  logic      [CarPixels-1:0][PosW-1:0] x_q;
  logic      [CarPixels-1:0][PosW-1:0] y_q;

  always_comb begin
    control_d.kind     = issue_i.kind;
    control_d.slot     = issue_i.slot;
    control_d.last     = issue_i.last;
    control_d.nuv      = issue_i.nuv;
    control_d.quad_x   = issue_i.quad_x;
    control_d.quad_y   = issue_i.quad_y;
    control_d.coverage = issue_i.coverage;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prim_q <= 1'b0;
    end else begin
      prim_q <= slot_re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_re) begin
      ahat_q <= issue_i.ahat;
      edge_q <= issue_i.e;
      for (int p = 0; p < CarPixels; p++) begin
        x_q[p] <= {p[0], issue_i.eval[p].x};
        y_q[p] <= {p[1], issue_i.eval[p].y};
      end
    end
  end

  // PIXEL DATAPATHS
  logic    [CarPixels-1:0]      pixel_valid;
  car_fp_t [CarPixels-1:0][2:0] b;
  car_fp_t [CarPixels-1:0]      inv_s;
  car_fp_t [CarPixels-1:0]      depth;

  for (genvar p = 0; p < CarPixels; p++) begin : gen_pixel
    car_bary_pixel u_pixel (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (prim_q),
        .ahat_i     (ahat_q),
        .e_i        (edge_q),
        .walpha_i   (slot_rdata.walpha),
        .wbeta_i    (slot_rdata.wbeta),
        .alpha_i    (slot_rdata.alpha),
        .beta_i     (slot_rdata.beta),
        .x_i        (x_q[p]),
        .y_i        (y_q[p]),
        .inv_area2_i(slot_rdata.inv_area2),
        .z_i        (slot_rdata.z),
        .valid_o    (pixel_valid[p]),
        .b_o        (b[p]),
        .inv_s_o    (inv_s[p]),
        .depth_o    (depth[p])
    );
  end

  // CONTROL PIPELINE
  logic       control_valid;
  control_t   control;
  logic       prim_info_valid;
  prim_info_t prim_info;

  car_delay #(
      .Width ($bits(control_t)),
      .Cycles(Latency)
  ) u_control_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_valid_i),
      .d_i    (control_d),
      .valid_o(control_valid),
      .q_o    (control)
  );

  car_delay #(
      .Width ($bits(prim_info_t)),
      .Cycles(PixelLat)
  ) u_prim_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prim_q),
      .d_i    ({slot_rdata.prim_id, slot_rdata.front}),
      .valid_o(prim_info_valid),
      .q_o    (prim_info)
  );

  // OUTPUTS
  logic           out_prim;
  logic           out_token;
  car_quad_user_t quad_user;
  car_quad_user_t token_user;
  car_quad_data_t quad_data;

  assign out_prim  = control_valid && (control.kind == CarItemPrim);
  assign out_token = control_valid && (control.kind == CarItemToken);

  always_comb begin
    quad_user           = '0;
    quad_user.prim_last = control.last;
    quad_user.front     = prim_info.front;
    quad_user.prim_id   = prim_info.prim_id;
    quad_user.coverage  = control.coverage;
    quad_user.quad_y    = control.quad_y;
    quad_user.quad_x    = control.quad_x;
    quad_user.kind      = CarBeatQuad;
    for (int p = 0; p < CarPixels; p++) begin
      quad_user.depth[p] = depth[p];
      quad_data[p].b1    = b[p][1];
      quad_data[p].b2    = b[p][2];
    end
    token_user      = '0;
    token_user.kind = CarBeatToken;
  end

  assign tok_pop_o = out_token;
  assign qq_we_o   = out_prim || out_token;

  always_comb begin
    if (out_token) begin
      qq_wdata_o.nuv  = '0;
      qq_wdata_o.user = CarOutUserW'(token_user);
      qq_wdata_o.data = tok_head_i;
    end else begin
      qq_wdata_o.nuv  = control.nuv;
      qq_wdata_o.user = CarOutUserW'(quad_user);
      qq_wdata_o.data = CarAxisDataW'(quad_data);
    end
  end

  assign bary_valid_o = control_valid;

  always_comb begin
    bary_o.kind  = control.kind;
    bary_o.slot  = control.slot;
    bary_o.last  = control.last;
    bary_o.nuv   = control.nuv;
    bary_o.b     = out_prim ? b : '0;
    bary_o.inv_s = out_prim ? inv_s : '0;
  end

  // OCCUPANCY
  logic [CountW-1:0] count_d, count_q;

  assign count_d = count_q + CountW'(issue_valid_i) - CountW'(control_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign busy_o = (count_q != '0);

  // ASSERTIONS
  function automatic logic finite(car_fp_t value);
    return value[CarFpW-2-:8] != 8'hff;
  endfunction

  logic [CarPixels-1:0] pixel_finite;

  always_comb begin
    for (int p = 0; p < CarPixels; p++) begin
      pixel_finite[p] = finite(b[p][0]) && finite(b[p][1]) && finite(b[p][2]) && finite(inv_s[p]) &&
          finite(depth[p]);
    end
  end

  `CAR_ASSERT_INIT(SlotsFitIndex, Slots <= 2 ** CarSlotW)
  `CAR_ASSERT_KNOWN(IssueValidKnown, issue_valid_i)
  `CAR_ASSERT_KNOWN(SlotWriteKnown, slot_we_i)
  `CAR_ASSERT(IssueKindValid, issue_valid_i |-> issue_i.kind != CarItemRsvd)
  `CAR_ASSERT(SlotReadWriteApart, !(slot_we_i && slot_re && (slot_idx_i == issue_i.slot)))
  `CAR_ASSERT(SlotIndexInRange, slot_we_i |-> 32'(slot_idx_i) < Slots)
  `CAR_ASSERT(TokenPresentAtPop, tok_pop_o |-> !tok_empty_i)
  `CAR_ASSERT(ResultsFinite, out_prim |-> &pixel_finite)
  `CAR_ASSERT(PixelsWithPrimitive,
              (pixel_valid == {CarPixels{out_prim}}) && (prim_info_valid == out_prim))
  `CAR_ASSERT_KNOWN(QueueWriteKnown, qq_we_o)
  `CAR_ASSERT(QueueDataKnown, qq_we_o |-> !$isunknown(qq_wdata_o))
  `CAR_ASSERT(LodItemKnown, bary_valid_o |-> !$isunknown(bary_o))
  `CAR_ASSERT(CountBounded, count_q <= CountW'(Latency))
  `CAR_COVER(fallback_pixel_c, out_prim && (inv_s != '0) && (inv_s[0] == CarFpZero))
  `CAR_COVER(token_written_c, out_token)
  `CAR_COVER(end_passed_c, control_valid && (control.kind == CarItemEnd))

endmodule
