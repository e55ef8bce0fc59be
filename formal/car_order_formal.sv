// Formal harness of the issue point and the output queues with fixed-latency stand-ins for bary and lod.
module car_order_formal
  import car_pkg::*;
#(
  parameter int unsigned TagW    = 2,
  parameter int unsigned BaryLat = 3,
  parameter int unsigned LodLat  = 2,
  parameter bit          CheckOrder = 1'b1   // order, framing and progress on top of the credits
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            quad_valid,
  input car_item_e       quad_kind,
  input logic [1:0]      quad_nuv,
  input logic [TagW-1:0] quad_tag,
  input logic            m_ready,
  input logic            pick
);

  localparam int unsigned QqDepth   = CarQuadQDepth;
  localparam int unsigned UvqDepth  = CarUvQDepth;
  localparam int unsigned QqCountW  = $clog2(QqDepth + 1);
  localparam int unsigned UvqCountW = $clog2(UvqDepth + 1);
  localparam int unsigned OwedW     = $clog2(QqDepth + UvqDepth + 2);
  localparam int unsigned WaitW     = OwedW + 1;

  // Longest run of empty output cycles while a beat is owed and the sink is ready. The item
  // spends one cycle in the issue register, BaryLat in the stand-in, one in the quad queue and
  // one in the output register. The uv beats of a quad trail it by LodLat - 1 idle cycles at most.
  localparam int unsigned IdleMax = BaryLat + 2;

  // A packet whose quad entry is written leaves within its own beats, the beats ahead of it and
  // this slack. Its second uv entry is written LodLat + 1 cycles after the quad entry and needs
  // two more cycles to reach the sink.
  localparam int unsigned StoreSlack = LodLat + 3;

  // DUT
  car_quad_t              quad_item;
  logic                   quad_ready;
  logic [QqCountW-1:0]    qq_free;
  logic [UvqCountW-1:0]   uvq_free;
  logic                   reserve_qq;
  logic [1:0]             reserve_uvq;
  logic                   issue_valid;
  car_quad_t              issue_item;
  logic                   issue_busy;
  logic                   qq_we;
  car_qq_entry_t          qq_wdata;
  logic                   uvq_we;
  car_uvq_entry_t         uvq_wdata;
  logic                   m_valid;
  logic [CarAxisDataW-1:0] m_data;
  logic [CarOutUserW-1:0] m_user;
  logic                   m_last;
  car_out_events_t        out_events;
  logic                   order_busy;

  always_comb begin
    quad_item                 = '0;
    quad_item.kind            = quad_kind;
    quad_item.nuv             = quad_nuv;
    quad_item.quad_x[TagW-1:0] = quad_tag;
  end

  car_issue #(
    .QqCountW  (QqCountW),
    .UvqCountW (UvqCountW)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quad_valid_i  (quad_valid),
    .quad_ready_o  (quad_ready),
    .quad_i        (quad_item),
    .qq_free_i     (qq_free),
    .uvq_free_i    (uvq_free),
    .reserve_qq_o  (reserve_qq),
    .reserve_uvq_o (reserve_uvq),
    .issue_valid_o (issue_valid),
    .issue_o       (issue_item),
    .busy_o        (issue_busy)
  );

  car_order #(
    .QqCountW  (QqCountW),
    .UvqCountW (UvqCountW)
  ) u_order (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .qq_we_i         (qq_we),
    .qq_wdata_i      (qq_wdata),
    .uvq_we_i        (uvq_we),
    .uvq_wdata_i     (uvq_wdata),
    .reserve_qq_i    (reserve_qq),
    .reserve_uvq_i   (reserve_uvq),
    .qq_free_o       (qq_free),
    .uvq_free_o      (uvq_free),
    .m_axis_tvalid_o (m_valid),
    .m_axis_tready_i (m_ready),
    .m_axis_tdata_o  (m_data),
    .m_axis_tuser_o  (m_user),
    .m_axis_tlast_o  (m_last),
    .events_o        (out_events),
    .busy_o          (order_busy)
  );

  // BARY AND LOD STAND-INS
  // The mark bit follows the picked item so that the harness sees its quad entry being written.
  typedef struct packed {
    logic            valid;
    logic            mark;
    car_item_e       kind;
    logic [1:0]      nuv;
    logic [TagW-1:0] tag;
  } stage_t;

  stage_t bary_q[BaryLat];
  stage_t lod_q[LodLat];
  stage_t bary_out;
  stage_t lod_out;
  stage_t second_q;
  logic   mark_issue_q;

  assign bary_out = bary_q[BaryLat-1];
  assign lod_out  = lod_q[LodLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < BaryLat; stage++) bary_q[stage] <= '0;
      for (int stage = 0; stage < LodLat; stage++) lod_q[stage] <= '0;
      second_q <= '0;
    end else begin
      bary_q[0].valid <= issue_valid;
      bary_q[0].mark  <= issue_valid && mark_issue_q;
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

  // REFERENCE COUNTS
  // Beats owed are those of admitted items that have not yet been accepted by the sink.
  logic                 fire;
  logic                 handshake;
  logic                 fresh_q;        // the beat on the port is new this cycle
  logic                 new_beat;
  car_beat_e            m_kind;
  logic                 m_set;
  logic [TagW-1:0]      m_tag;
  logic [1:0]           fire_beats;
  logic [1:0]           fire_uv;
  logic [OwedW-1:0]     owed_q;
  logic [QqCountW-1:0]  qq_inflight_q;
  logic [QqCountW-1:0]  qq_stored_q;
  logic [UvqCountW-1:0] uvq_inflight_q;
  logic [UvqCountW-1:0] uvq_stored_q;
  logic                 qq_left;
  logic                 uvq_left;
  logic [QqCountW-1:0]  qq_stored;      // less the entry that reached the port this cycle
  logic [UvqCountW-1:0] uvq_stored;

  assign fire      = quad_valid && quad_ready;
  assign handshake = m_valid && m_ready;
  assign new_beat  = m_valid && fresh_q;
  assign m_kind    = car_beat_e'(m_user[1:0]);
  assign m_set     = m_user[2];
  assign m_tag     = m_data[TagW-1:0];
  assign qq_left   = new_beat && m_kind != CarBeatUv;
  assign uvq_left  = new_beat && m_kind == CarBeatUv;

  // A queue returns its credit at the edge that loads the output register, one cycle before the
  // beat shows on the port.
  assign qq_stored  = qq_stored_q - QqCountW'(qq_left);
  assign uvq_stored = uvq_stored_q - UvqCountW'(uvq_left);

  // Entries written and not yet taken by the serializer, from the queues' own pop strobes
  logic [QqCountW-1:0]  qq_held_q;
  logic [UvqCountW-1:0] uvq_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qq_held_q  <= '0;
      uvq_held_q <= '0;
    end else begin
      qq_held_q  <= qq_held_q + QqCountW'(qq_we) - QqCountW'(u_order.qq_pop);
      uvq_held_q <= uvq_held_q + UvqCountW'(uvq_we) - UvqCountW'(u_order.uvq_pop);
    end
  end

  always_comb begin
    fire_beats = 2'd0;
    fire_uv    = 2'd0;
    if (fire) begin
      unique case (quad_kind)
        CarItemPrim: begin
          fire_beats = 2'd1;
          fire_uv    = quad_nuv;
        end
        CarItemToken: fire_beats = 2'd1;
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
      fresh_q        <= !m_valid || m_ready;
      owed_q         <= owed_q + OwedW'(fire_beats) + OwedW'(fire_uv) - OwedW'(handshake);
      qq_inflight_q  <= qq_inflight_q + QqCountW'(fire_beats) - QqCountW'(qq_we);
      qq_stored_q    <= qq_stored_q + QqCountW'(qq_we) - QqCountW'(qq_left);
      uvq_inflight_q <= uvq_inflight_q + UvqCountW'(fire_uv) - UvqCountW'(uvq_we);
      uvq_stored_q   <= uvq_stored_q + UvqCountW'(uvq_we) - UvqCountW'(uvq_left);
    end
  end

  // TRACKED PACKET
  // One admitted packet, picked at random, is followed to the sink with the count of beats ahead.
  logic             tracked_q;
  car_item_e        tracked_kind_q;
  logic [1:0]       tracked_nuv_q;
  logic [TagW-1:0]  tracked_tag_q;
  logic [OwedW-1:0] ahead_q;
  logic [1:0]       beat_q;          // beat of the packet that is due next
  logic [1:0]       last_beat;
  logic             start;
  logic             stored_q;
  logic             held_q;          // sink ready in every cycle since the quad entry was written
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] bound_q;
  logic [OwedW-1:0] ahead_d;
  logic [1:0]       beat_d;
  logic             tracked_d;

  assign last_beat = (tracked_kind_q == CarItemPrim) ? tracked_nuv_q : 2'd0;
  assign start     = !tracked_q && fire && pick && fire_beats != 2'd0;

  always_comb begin
    tracked_d = tracked_q;
    ahead_d   = ahead_q;
    beat_d    = beat_q;
    if (tracked_q && handshake) begin
      if (ahead_q != '0) begin
        ahead_d = ahead_q - 1'b1;
      end else if (beat_q == last_beat) begin
        tracked_d = 1'b0;
      end else begin
        beat_d = beat_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= 1'b0;
      tracked_kind_q <= CarItemPrim;
      tracked_nuv_q  <= '0;
      tracked_tag_q  <= '0;
      ahead_q        <= '0;
      beat_q         <= '0;
      mark_issue_q   <= 1'b0;
      stored_q       <= 1'b0;
      held_q         <= 1'b0;
      wait_q         <= '0;
      bound_q        <= '0;
    end else begin
      tracked_q    <= tracked_d;
      ahead_q      <= ahead_d;
      beat_q       <= beat_d;
      mark_issue_q <= start;
      if (start) begin
        tracked_q      <= 1'b1;
        tracked_kind_q <= quad_kind;
        tracked_nuv_q  <= quad_nuv;
        tracked_tag_q  <= quad_tag;
        ahead_q        <= owed_q - OwedW'(handshake);
        beat_q         <= 2'd0;
        stored_q       <= 1'b0;
      end

      // Wait of the tracked packet once its quad entry is written
      if (qq_we && bary_out.mark) begin
        stored_q <= 1'b1;
        held_q   <= m_ready;
        wait_q   <= WaitW'(1);
        bound_q  <= WaitW'(ahead_d) + WaitW'(last_beat) + WaitW'(1) + WaitW'(StoreSlack);
      end else begin
        held_q <= held_q && m_ready;
        if (wait_q != '1) wait_q <= wait_q + 1'b1;
      end
    end
  end

  // IDLE RUN
  logic [WaitW-1:0] idle_q;
  logic             idle;

  assign idle = m_ready && owed_q != '0 && !m_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!idle) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // INPUT RULES
  // The harness starts in reset; later resets may come at any time.
  logic            started_q = 1'b0;
  logic            hold_q;
  car_item_e       hold_kind_q;
  logic [1:0]      hold_nuv_q;
  logic [TagW-1:0] hold_tag_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= quad_valid && !quad_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_kind_q <= quad_kind;
    hold_nuv_q  <= quad_nuv;
    hold_tag_q  <= quad_tag;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (quad_valid) assume (quad_kind != CarItemRsvd);
    if (quad_valid && quad_kind == CarItemPrim) assume (quad_nuv <= 2'd2);
    if (rst_ni && hold_q) begin
      assume (quad_valid);
      assume (quad_kind == hold_kind_q);
      assume (quad_nuv == hold_nuv_q);
      assume (quad_tag == hold_tag_q);
    end
  end

  // CREDIT PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Reservation at the issue point
      assert (reserve_qq == (fire && quad_kind != CarItemEnd));
      assert (reserve_uvq == fire_uv);
      assert (!(second_q.valid && lod_out.valid));

      // Credit conservation and no overflow
      assert (32'(qq_free) + 32'(qq_inflight_q) + 32'(qq_held_q) == QqDepth);
      assert (32'(uvq_free) + 32'(uvq_inflight_q) + 32'(uvq_held_q) == UvqDepth);
      assert (!(qq_we && 32'(qq_held_q) >= QqDepth));
      assert (!(uvq_we && 32'(uvq_held_q) >= UvqDepth));
      assert (!(qq_we && qq_inflight_q == '0));
      assert (!(uvq_we && uvq_inflight_q == '0));
      assert (!(u_order.qq_pop && qq_held_q == '0));
      assert (!(u_order.uvq_pop && uvq_held_q == '0));
      if (!handshake) begin
        assert (!out_events.quad_out && !out_events.token_out);
      end
    end
  end

  // INTERNAL INVARIANTS
  // Asserted, never assumed. They tie the reference counts to the pipeline, the credit registers
  // and the queue pointers so that the proof closes at the full queue depth.
  function automatic logic two_set(stage_t stage);
    return stage.valid && stage.kind == CarItemPrim && stage.nuv == 2'd2;
  endfunction

  function automatic logic legal(stage_t stage);
    return !stage.valid || (stage.kind != CarItemRsvd &&
                            !(stage.kind == CarItemPrim && stage.nuv == 2'd3));
  endfunction

  stage_t issue_stage;
  int     qq_pipe;
  int     uvq_pipe;

  always_comb begin
    issue_stage       = '0;
    issue_stage.valid = issue_valid;
    issue_stage.kind  = issue_item.kind;
    issue_stage.nuv   = issue_item.nuv;

    qq_pipe  = 0;
    uvq_pipe = 0;
    if (issue_valid && issue_item.kind != CarItemEnd) qq_pipe++;
    if (issue_valid && issue_item.kind == CarItemPrim) uvq_pipe += int'(issue_item.nuv);
    for (int stage = 0; stage < BaryLat; stage++) begin
      if (bary_q[stage].valid && bary_q[stage].kind != CarItemEnd) qq_pipe++;
      if (bary_q[stage].valid && bary_q[stage].kind == CarItemPrim) begin
        uvq_pipe += int'(bary_q[stage].nuv);
      end
    end
    for (int stage = 0; stage < LodLat; stage++) begin
      if (lod_q[stage].valid && lod_q[stage].kind == CarItemPrim) begin
        uvq_pipe += int'(lod_q[stage].nuv);
      end
    end
    if (second_q.valid) uvq_pipe++;
  end

  // Queue geometry
  localparam int unsigned QqAddrW  = $clog2(QqDepth);
  localparam int unsigned UvqAddrW = $clog2(UvqDepth);
  localparam int unsigned KindLsb  = CarAxisDataW;   // tuser[1:0] sits above tdata in both entries

  always_comb begin
    if (rst_ni) begin
      assert (legal(issue_stage));
      assert (u_issue.gap_q == two_set(issue_stage));
      assert (!(two_set(bary_q[0]) && issue_valid));
      for (int stage = 0; stage < BaryLat; stage++) begin
        assert (legal(bary_q[stage]));
        if (stage > 0) assert (!(two_set(bary_q[stage]) && bary_q[stage-1].valid));
      end
      assert (!(two_set(lod_q[0]) && bary_out.valid));
      for (int stage = 0; stage < LodLat; stage++) begin
        assert (legal(lod_q[stage]));
        if (stage > 0) assert (!(two_set(lod_q[stage]) && lod_q[stage-1].valid));
      end

      assert (32'(qq_inflight_q) == qq_pipe);
      assert (32'(uvq_inflight_q) == uvq_pipe);
      assert (qq_inflight_q == u_order.qq_inflight_q);
      assert (uvq_inflight_q == u_order.uvq_inflight_q);
      assert (qq_held_q == u_order.qq_count_q);
      assert (uvq_held_q == u_order.uvq_count_q);

      // Quad queue
      assert (32'(u_order.qq_count_q) == 32'(u_order.u_quad_queue.total_q));
      assert (32'(u_order.u_quad_queue.total_q) <= QqDepth);
      assert (32'(u_order.u_quad_queue.total_q) == 32'(u_order.u_quad_queue.ram_count_q) +
              32'(u_order.u_quad_queue.rd_pending_q) + 32'(u_order.u_quad_queue.out_count_q));
      assert (u_order.u_quad_queue.out_count_q <= 2'd2);
      assert (32'(u_order.u_quad_queue.wr_ptr_q) ==
              (32'(u_order.u_quad_queue.rd_ptr_q) + 32'(u_order.u_quad_queue.ram_count_q)) % QqDepth);

      // Uv queue
      assert (32'(u_order.uvq_count_q) == 32'(u_order.u_uv_queue.total_q));
      assert (32'(u_order.u_uv_queue.total_q) <= UvqDepth);
      assert (32'(u_order.u_uv_queue.total_q) == 32'(u_order.u_uv_queue.ram_count_q) +
              32'(u_order.u_uv_queue.rd_pending_q) + 32'(u_order.u_uv_queue.out_count_q));
      assert (u_order.u_uv_queue.out_count_q <= 2'd2);
      assert (32'(u_order.u_uv_queue.wr_ptr_q) ==
              (32'(u_order.u_uv_queue.rd_ptr_q) + 32'(u_order.u_uv_queue.ram_count_q)) % UvqDepth);
    end
  end

  // ORDER AND PROGRESS PROPERTIES
  if (CheckOrder) begin : g_order
    always_comb begin
      if (rst_ni) begin
        // Credits as seen from the port
        assert (32'(qq_free) + 32'(qq_inflight_q) + 32'(qq_stored) == QqDepth);
        assert (32'(uvq_free) + 32'(uvq_inflight_q) + 32'(uvq_stored) == UvqDepth);
        assert (!(qq_we && 32'(qq_stored) >= QqDepth));
        assert (!(uvq_we && 32'(uvq_stored) >= UvqDepth));
        assert (!(qq_left && qq_stored_q == '0));
        assert (!(uvq_left && uvq_stored_q == '0));
        assert (qq_stored == qq_held_q);
        assert (uvq_stored == uvq_held_q);

        // Beat kinds held in the live entries of each queue
        for (int entry = 0; entry < 2; entry++) begin
          if (entry < int'(u_order.u_quad_queue.out_count_q)) begin
            assert (!u_order.u_quad_queue.out_q[entry][KindLsb]);
          end
        end
        if (u_order.u_quad_queue.rd_pending_q) begin
          assert (!u_order.u_quad_queue.u_ram.rdata_q[KindLsb]);
        end
        for (int slot = 0; slot < QqDepth; slot++) begin
          if (QqAddrW'(32'(slot) - 32'(u_order.u_quad_queue.rd_ptr_q)) <
              u_order.u_quad_queue.ram_count_q) begin
            assert (!u_order.u_quad_queue.u_ram.mem_q[slot][KindLsb]);
          end
        end
        for (int entry = 0; entry < 2; entry++) begin
          if (entry < int'(u_order.u_uv_queue.out_count_q)) begin
            assert (u_order.u_uv_queue.out_q[entry][KindLsb]);
          end
        end
        if (u_order.u_uv_queue.rd_pending_q) begin
          assert (u_order.u_uv_queue.u_ram.rdata_q[KindLsb]);
        end
        for (int slot = 0; slot < UvqDepth; slot++) begin
          if (UvqAddrW'(32'(slot) - 32'(u_order.u_uv_queue.rd_ptr_q)) <
              u_order.u_uv_queue.ram_count_q) begin
            assert (u_order.u_uv_queue.u_ram.mem_q[slot][KindLsb]);
          end
        end

        // Nothing appears that was not admitted
        assert (!(handshake && owed_q == '0));
        assert (!(owed_q != '0 && !issue_busy && !order_busy));

        // Order, contents and framing of the tracked packet
        assert (!(tracked_q && 32'(ahead_q) + 32'(last_beat) - 32'(beat_q) >= 32'(owed_q)));
        if (tracked_q && ahead_q == '0 && m_valid) begin
          assert (m_tag == tracked_tag_q);
          assert (m_last == (beat_q == last_beat));
          if (beat_q == 2'd0) begin
            assert (m_kind == ((tracked_kind_q == CarItemToken) ? CarBeatToken : CarBeatQuad));
          end else begin
            assert (m_kind == CarBeatUv);
            assert ({1'b0, m_set} == beat_q - 2'd1);
          end
        end
        if (tracked_q && ahead_q == '0 && handshake) begin
          assert (out_events.quad_out == (tracked_kind_q == CarItemPrim && beat_q == last_beat));
          assert (out_events.token_out == (tracked_kind_q == CarItemToken));
        end

        // Progress with the sink ready
        assert (!(idle && 32'(idle_q) >= IdleMax));
        assert (!(tracked_q && stored_q && held_q && wait_q > bound_q));
      end
    end
  end

endmodule
