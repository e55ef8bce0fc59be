// Issue point and output queues between fixed-latency stand-ins for bary and lod, with reference counts.
module car_order_env
  import car_pkg::*;
#(
  parameter int unsigned QqDepth   = CarQuadQDepth,
  parameter int unsigned UvqDepth  = CarUvQDepth,
  parameter int unsigned TagW      = CarQuadW,
  parameter int unsigned MarkW     = 1,
  parameter int unsigned BaryLat   = 24,
  parameter int unsigned LodLat    = 18,
  localparam int unsigned QqCountW  = $clog2(QqDepth + 1),
  localparam int unsigned UvqCountW = $clog2(UvqDepth + 1),
  localparam int unsigned OwedW     = $clog2(QqDepth + UvqDepth + 2)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    quad_valid_i,
  input  car_item_e               quad_kind_i,
  input  logic [1:0]              quad_nuv_i,
  input  logic [TagW-1:0]         quad_tag_i,
  input  logic [MarkW-1:0]        quad_mark_i,     // given as the item issues, kept to its quad entry
  output logic                    quad_ready_o,
  input  logic                    m_ready_i,
  output logic                    m_valid_o,
  output logic [CarAxisDataW-1:0] m_data_o,
  output logic [CarOutUserW-1:0]  m_user_o,
  output logic                    m_last_o,
  output car_out_events_t         events_o,
  output logic                    issue_busy_o,
  output logic                    order_busy_o,
  output logic [QqCountW-1:0]     qq_free_o,
  output logic [UvqCountW-1:0]    uvq_free_o,

  // Stand-in taps
  output logic                    reserve_qq_o,
  output logic [1:0]              reserve_uvq_o,
  output logic                    issue_valid_o,
  output car_quad_t               issue_o,
  output logic                    qq_we_o,
  output logic                    uvq_we_o,
  output logic                    lod_second_o,    // second uv write of a two-set quad
  output logic                    lod_collide_o,
  output logic [MarkW-1:0]        mark_stored_o,

  // Reference counts
  output logic                    held_o,          // an admitted item waits to issue
  output logic                    fire_o,          // the item at the head issues
  output car_item_e               fire_kind_o,
  output logic [1:0]              fire_nuv_o,
  output logic [TagW-1:0]         fire_tag_o,
  output logic                    handshake_o,
  output logic [1:0]              fire_beats_o,
  output logic [1:0]              fire_uv_o,
  output logic [OwedW-1:0]        owed_o,
  output logic [QqCountW-1:0]     qq_inflight_o,
  output logic [UvqCountW-1:0]    uvq_inflight_o,
  output logic [QqCountW-1:0]     qq_stored_o,
  output logic [UvqCountW-1:0]    uvq_stored_o,
  output logic                    qq_left_o,
  output logic                    uvq_left_o
);

  // DUT
  car_quad_t       quad_item;
  logic            quad_ready;
  logic            issue_valid;
  car_quad_t       issue_item;
  logic            qq_we;
  car_qq_entry_t   qq_wdata;
  logic            uvq_we;
  car_uvq_entry_t  uvq_wdata;
  logic            m_valid;
  logic [CarOutUserW-1:0] m_user;

  always_comb begin
    quad_item                  = '0;
    quad_item.kind             = quad_kind_i;
    quad_item.nuv              = quad_nuv_i;
    quad_item.quad_x[TagW-1:0] = quad_tag_i;
  end

  car_issue #(
    .QqCountW  (QqCountW),
    .UvqCountW (UvqCountW)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quad_valid_i  (quad_valid_i),
    .quad_ready_o  (quad_ready),
    .quad_i        (quad_item),
    .qq_free_i     (qq_free_o),
    .uvq_free_i    (uvq_free_o),
    .reserve_qq_o  (reserve_qq_o),
    .reserve_uvq_o (reserve_uvq_o),
    .issue_valid_o (issue_valid),
    .issue_o       (issue_item),
    .busy_o        (issue_busy_o)
  );

  car_order #(
    .QqDepth  (QqDepth),
    .UvqDepth (UvqDepth)
  ) u_order (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .qq_we_i         (qq_we),
    .qq_wdata_i      (qq_wdata),
    .uvq_we_i        (uvq_we),
    .uvq_wdata_i     (uvq_wdata),
    .reserve_qq_i    (reserve_qq_o),
    .reserve_uvq_i   (reserve_uvq_o),
    .qq_free_o       (qq_free_o),
    .uvq_free_o      (uvq_free_o),
    .m_axis_tvalid_o (m_valid),
    .m_axis_tready_i (m_ready_i),
    .m_axis_tdata_o  (m_data_o),
    .m_axis_tuser_o  (m_user),
    .m_axis_tlast_o  (m_last_o),
    .events_o        (events_o),
    .busy_o          (order_busy_o)
  );

  assign quad_ready_o  = quad_ready;
  assign issue_valid_o = issue_valid;
  assign issue_o       = issue_item;
  assign m_valid_o     = m_valid;
  assign m_user_o      = m_user;
  assign qq_we_o       = qq_we;
  assign uvq_we_o      = uvq_we;

  // BARY AND LOD STAND-INS
  // Bary writes the quad entry BaryLat cycles after the issue register, lod writes uv set 0
  // LodLat cycles later and set 1 in the cycle after. The tag goes in the low tdata bits.
  typedef struct packed {
    logic             valid;
    logic [MarkW-1:0] mark;
    car_item_e        kind;
    logic [1:0]       nuv;
    logic [TagW-1:0]  tag;
  } stage_t;

  stage_t           bary_q[BaryLat];
  stage_t           lod_q[LodLat];
  stage_t           bary_out;
  stage_t           lod_out;
  stage_t           second_q;
  logic [MarkW-1:0] mark_issue_q;

  assign bary_out = bary_q[BaryLat-1];
  assign lod_out  = lod_q[LodLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < BaryLat; stage++) bary_q[stage] <= '0;
      for (int stage = 0; stage < LodLat; stage++) lod_q[stage] <= '0;
      second_q     <= '0;
      mark_issue_q <= '0;
    end else begin
      mark_issue_q    <= fire_o ? quad_mark_i : '0;
      bary_q[0].valid <= issue_valid;
      bary_q[0].mark  <= issue_valid ? mark_issue_q : '0;
      bary_q[0].kind  <= issue_item.kind;
      bary_q[0].nuv   <= issue_item.nuv;
      bary_q[0].tag   <= issue_item.quad_x[TagW-1:0];
      for (int stage = 1; stage < BaryLat; stage++) bary_q[stage] <= bary_q[stage-1];
      lod_q[0] <= bary_out;
      for (int stage = 1; stage < LodLat; stage++) lod_q[stage] <= lod_q[stage-1];
      second_q       <= lod_out;
      second_q.valid <= lod_out.valid && lod_out.kind == CarItemPrim && lod_out.nuv == 2'd2;
    end
  end

  always_comb begin
    car_quad_user_t quad_user;
    car_uv_user_t   uv_user;

    quad_user      = '0;
    quad_user.kind = (bary_out.kind == CarItemToken) ? CarBeatToken : CarBeatQuad;
    qq_we          = bary_out.valid && bary_out.kind != CarItemEnd;
    qq_wdata       = '0;
    qq_wdata.user  = quad_user;
    qq_wdata.nuv   = (bary_out.kind == CarItemPrim) ? bary_out.nuv : 2'd0;
    qq_wdata.data[TagW-1:0] = bary_out.tag;

    uv_user      = '0;
    uv_user.kind = CarBeatUv;
    uvq_wdata    = '0;
    if (second_q.valid) begin
      uvq_we      = 1'b1;
      uv_user.set = 1'b1;
      uvq_wdata.data[TagW-1:0] = second_q.tag;
    end else begin
      uvq_we      = lod_out.valid && lod_out.kind == CarItemPrim && lod_out.nuv != 2'd0;
      uv_user.set = 1'b0;
      uvq_wdata.data[TagW-1:0] = lod_out.tag;
    end
    uvq_wdata.user = uv_user;
  end

  assign lod_second_o  = second_q.valid;
  assign lod_collide_o = second_q.valid && lod_out.valid;
  assign mark_stored_o = qq_we ? bary_out.mark : '0;

  // ISSUE RULE
  // The admitted item at the head issues once the queues have space for every beat it will
  // write, except in the cycle after a two-set quad. Until then it waits, and nothing else is
  // admitted.
  logic            accept;
  logic            head_valid;
  car_item_e       head_kind;
  logic [1:0]      head_nuv;
  logic [TagW-1:0] head_tag;
  logic            head_qq;
  logic [1:0]      head_uv;
  logic            wait_q;
  car_item_e       wait_kind_q;
  logic [1:0]      wait_nuv_q;
  logic [TagW-1:0] wait_tag_q;
  logic            gap_q;

  assign accept     = quad_valid_i && quad_ready;
  assign head_valid = wait_q || accept;
  assign head_kind  = wait_q ? wait_kind_q : quad_kind_i;
  assign head_nuv   = wait_q ? wait_nuv_q : quad_nuv_i;
  assign head_tag   = wait_q ? wait_tag_q : quad_tag_i;
  assign head_qq    = head_kind == CarItemPrim || head_kind == CarItemToken;
  assign head_uv    = (head_kind == CarItemPrim) ? head_nuv : 2'd0;
  assign fire_o     = head_valid && !gap_q && 32'(qq_free_o) >= 32'(head_qq) &&
                      32'(uvq_free_o) >= 32'(head_uv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      gap_q  <= 1'b0;
    end else begin
      wait_q <= head_valid && !fire_o;
      gap_q  <= fire_o && head_kind == CarItemPrim && head_nuv == 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wait_q) begin
      wait_kind_q <= quad_kind_i;
      wait_nuv_q  <= quad_nuv_i;
      wait_tag_q  <= quad_tag_i;
    end
  end

  assign held_o      = wait_q;
  assign fire_kind_o = head_kind;
  assign fire_nuv_o  = head_nuv;
  assign fire_tag_o  = head_tag;

  // REFERENCE COUNTS
  // Owed beats belong to admitted items and have not yet been taken by the sink. A queue returns
  // its credit at the edge that loads the output register, one cycle before the beat shows on the
  // port, so the stored counts drop when a beat is new on the port.
  logic                 fresh_q;         // the beat on the port is new this cycle
  logic                 new_beat;
  car_beat_e            m_kind;
  logic [OwedW-1:0]     owed_q;
  logic [QqCountW-1:0]  qq_inflight_q;
  logic [QqCountW-1:0]  qq_stored_q;
  logic [UvqCountW-1:0] uvq_inflight_q;
  logic [UvqCountW-1:0] uvq_stored_q;

  assign handshake_o = m_valid && m_ready_i;
  assign new_beat    = m_valid && fresh_q;
  assign m_kind      = car_beat_e'(m_user[1:0]);
  assign qq_left_o   = new_beat && m_kind != CarBeatUv;
  assign uvq_left_o  = new_beat && m_kind == CarBeatUv;

  always_comb begin
    fire_beats_o = 2'd0;
    fire_uv_o    = 2'd0;
    if (fire_o) begin
      unique case (head_kind)
        CarItemPrim: begin
          fire_beats_o = 2'd1;
          fire_uv_o    = head_nuv;
        end
        CarItemToken: fire_beats_o = 2'd1;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q        <= 1'b1;
      owed_q         <= '0;
      qq_inflight_q  <= '0;
      qq_stored_q    <= '0;
      uvq_inflight_q <= '0;
      uvq_stored_q   <= '0;
    end else begin
      fresh_q        <= !m_valid || m_ready_i;
      owed_q         <= owed_q + OwedW'(fire_beats_o) + OwedW'(fire_uv_o) - OwedW'(handshake_o);
      qq_inflight_q  <= qq_inflight_q + QqCountW'(fire_beats_o) - QqCountW'(qq_we);
      qq_stored_q    <= qq_stored_q + QqCountW'(qq_we) - QqCountW'(qq_left_o);
      uvq_inflight_q <= uvq_inflight_q + UvqCountW'(fire_uv_o) - UvqCountW'(uvq_we);
      uvq_stored_q   <= uvq_stored_q + UvqCountW'(uvq_we) - UvqCountW'(uvq_left_o);
    end
  end

  assign owed_o         = owed_q;
  assign qq_inflight_o  = qq_inflight_q;
  assign uvq_inflight_o = uvq_inflight_q;
  assign qq_stored_o    = qq_stored_q;
  assign uvq_stored_o   = uvq_stored_q;

endmodule
