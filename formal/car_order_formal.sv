// Formal harness of the issue point and the output queues with fixed-latency stand-ins for bary and lod.
module car_order_formal
  import car_pkg::*;
#(
  parameter int unsigned QqDepth    = 4,
  parameter int unsigned UvqDepth   = 4,
  parameter int unsigned TagW       = 2,
  parameter int unsigned BaryLat    = 3,
  parameter int unsigned LodLat     = 2,
  parameter bit          CheckOrder = 1'b1,  // order, framing and progress on top of the credits
  parameter bit          Invariants = 1'b1   // internal invariants for the induction step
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

  // ENVIRONMENT
  logic                    quad_ready;
  logic [QqCountW-1:0]     qq_free;
  logic [UvqCountW-1:0]    uvq_free;
  logic                    reserve_qq;
  logic [1:0]              reserve_uvq;
  logic                    issue_valid;
  car_quad_t               issue_item;
  logic                    issue_busy;
  logic                    qq_we;
  logic                    uvq_we;
  logic                    lod_collide;
  logic                    mark_stored;
  logic                    m_valid;
  logic [CarAxisDataW-1:0] m_data;
  logic [CarOutUserW-1:0]  m_user;
  logic                    m_last;
  car_out_events_t         out_events;
  logic                    order_busy;
  logic                    waiting;
  logic                    fire;
  car_item_e               fire_kind;
  logic [1:0]              fire_nuv;
  logic [TagW-1:0]         fire_tag;
  logic                    handshake;
  logic [1:0]              fire_beats;
  logic [1:0]              fire_uv;
  logic [OwedW-1:0]        owed;
  logic [QqCountW-1:0]     qq_inflight;
  logic [UvqCountW-1:0]    uvq_inflight;
  logic [QqCountW-1:0]     qq_stored_q;
  logic [UvqCountW-1:0]    uvq_stored_q;
  logic                    qq_left;
  logic                    uvq_left;
  logic                    start;

  car_order_env #(
    .QqDepth  (QqDepth),
    .UvqDepth (UvqDepth),
    .TagW     (TagW),
    .MarkW    (1),
    .BaryLat  (BaryLat),
    .LodLat   (LodLat)
  ) u_env (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quad_valid_i   (quad_valid),
    .quad_kind_i    (quad_kind),
    .quad_nuv_i     (quad_nuv),
    .quad_tag_i     (quad_tag),
    .quad_mark_i    (start),
    .quad_ready_o   (quad_ready),
    .m_ready_i      (m_ready),
    .m_valid_o      (m_valid),
    .m_data_o       (m_data),
    .m_user_o       (m_user),
    .m_last_o       (m_last),
    .events_o       (out_events),
    .issue_busy_o   (issue_busy),
    .order_busy_o   (order_busy),
    .qq_free_o      (qq_free),
    .uvq_free_o     (uvq_free),
    .reserve_qq_o   (reserve_qq),
    .reserve_uvq_o  (reserve_uvq),
    .issue_valid_o  (issue_valid),
    .issue_o        (issue_item),
    .qq_we_o        (qq_we),
    .uvq_we_o       (uvq_we),
    .lod_second_o   (),
    .lod_collide_o  (lod_collide),
    .mark_stored_o  (mark_stored),
    .held_o         (waiting),
    .fire_o         (fire),
    .fire_kind_o    (fire_kind),
    .fire_nuv_o     (fire_nuv),
    .fire_tag_o     (fire_tag),
    .handshake_o    (handshake),
    .fire_beats_o   (fire_beats),
    .fire_uv_o      (fire_uv),
    .owed_o         (owed),
    .qq_inflight_o  (qq_inflight),
    .uvq_inflight_o (uvq_inflight),
    .qq_stored_o    (qq_stored_q),
    .uvq_stored_o   (uvq_stored_q),
    .qq_left_o      (qq_left),
    .uvq_left_o     (uvq_left)
  );

  // PORT VIEW
  car_beat_e            m_kind;
  logic                 m_set;
  logic [TagW-1:0]      m_tag;
  logic [QqCountW-1:0]  qq_stored;      // less the entry that reached the port this cycle
  logic [UvqCountW-1:0] uvq_stored;

  assign m_kind     = car_beat_e'(m_user[1:0]);
  assign m_set      = m_user[2];
  assign m_tag      = m_data[TagW-1:0];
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
      qq_held_q  <= qq_held_q + QqCountW'(qq_we) - QqCountW'(u_env.u_order.qq_pop);
      uvq_held_q <= uvq_held_q + UvqCountW'(uvq_we) - UvqCountW'(u_env.u_order.uvq_pop);
    end
  end

  // TRACKED PACKET
  car_item_e        tracked_kind;
  logic [TagW-1:0]  tracked_tag;
  logic             tracked;
  logic [OwedW-1:0] ahead;
  logic [1:0]       beat;
  logic [1:0]       last_beat;
  logic             due;
  logic             stored;
  logic             held;
  logic [WaitW-1:0] wait_cycles;
  logic [WaitW-1:0] bound;

  car_order_tracker #(
    .TagW       (TagW),
    .OwedW      (OwedW),
    .StoreSlack (StoreSlack)
  ) u_tracker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pick_i       (pick),
    .fire_i       (fire),
    .fire_beats_i (fire_beats),
    .quad_kind_i  (fire_kind),
    .quad_nuv_i   (fire_nuv),
    .quad_tag_i   (fire_tag),
    .owed_i       (owed),
    .handshake_i  (handshake),
    .stored_i     (mark_stored),
    .m_ready_i    (m_ready),
    .start_o      (start),
    .tracked_o    (tracked),
    .done_o       (),
    .kind_o       (tracked_kind),
    .tag_o        (tracked_tag),
    .ahead_o      (ahead),
    .beat_o       (beat),
    .last_beat_o  (last_beat),
    .due_o        (due),
    .stored_o     (stored),
    .held_o       (held),
    .wait_o       (wait_cycles),
    .bound_o      (bound)
  );

  // IDLE RUN
  logic [WaitW-1:0] idle_q;
  logic             idle;

  assign idle = m_ready && owed != '0 && !m_valid;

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

  // ISSUE POINT
  // Ready follows the harness's own record of a waiting item, and the issue register takes the
  // item that the issue rule picks.
  logic            out_of_reset_q;
  logic            issued_q;
  car_item_e       issued_kind_q;
  logic [1:0]      issued_nuv_q;
  logic [TagW-1:0] issued_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      issued_q       <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      issued_q       <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    issued_kind_q <= fire_kind;
    issued_nuv_q  <= fire_nuv;
    issued_tag_q  <= fire_tag;
  end

  always_comb begin
    if (!rst_ni) begin
      assert (!quad_ready);
    end else begin
      assert (quad_ready == (out_of_reset_q && !waiting));
      assert (!(waiting && !issue_busy));
      assert (issue_valid == issued_q);
      if (issued_q) begin
        assert (issue_item.kind == issued_kind_q);
        assert (issue_item.nuv == issued_nuv_q);
        assert (issue_item.quad_x[TagW-1:0] == issued_tag_q);
      end
    end
  end

  // CREDIT PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Reservation at the issue point
      assert (reserve_qq == (fire && fire_kind != CarItemEnd));
      assert (reserve_uvq == fire_uv);
      assert (!lod_collide);

      // Credit conservation and no overflow
      assert (32'(qq_free) + 32'(qq_inflight) + 32'(qq_held_q) == QqDepth);
      assert (32'(uvq_free) + 32'(uvq_inflight) + 32'(uvq_held_q) == UvqDepth);
      assert (!(qq_we && 32'(qq_held_q) >= QqDepth));
      assert (!(uvq_we && 32'(uvq_held_q) >= UvqDepth));
      assert (!(qq_we && qq_inflight == '0));
      assert (!(uvq_we && uvq_inflight == '0));
      assert (!(u_env.u_order.qq_pop && qq_held_q == '0));
      assert (!(u_env.u_order.uvq_pop && uvq_held_q == '0));
      if (!handshake) begin
        assert (!out_events.quad_out && !out_events.token_out);
      end
    end
  end

  // ORDER AND PROGRESS PROPERTIES
  if (CheckOrder) begin : g_order
    always_comb begin
      if (rst_ni) begin
        // Credits as seen from the port
        assert (32'(qq_free) + 32'(qq_inflight) + 32'(qq_stored) == QqDepth);
        assert (32'(uvq_free) + 32'(uvq_inflight) + 32'(uvq_stored) == UvqDepth);
        assert (!(qq_we && 32'(qq_stored) >= QqDepth));
        assert (!(uvq_we && 32'(uvq_stored) >= UvqDepth));
        assert (!(qq_left && qq_stored_q == '0));
        assert (!(uvq_left && uvq_stored_q == '0));

        // Nothing appears that was not admitted
        assert (!(handshake && owed == '0));
        assert (!(owed != '0 && !issue_busy && !order_busy));

        // Order, contents and framing of the tracked packet
        assert (!(tracked && 32'(ahead) + 32'(last_beat) - 32'(beat) >= 32'(owed)));
        if (due && m_valid) begin
          assert (m_tag == tracked_tag);
          assert (m_last == (beat == last_beat));
          if (beat == 2'd0) begin
            assert (m_kind == ((tracked_kind == CarItemToken) ? CarBeatToken : CarBeatQuad));
          end else begin
            assert (m_kind == CarBeatUv);
            assert ({1'b0, m_set} == beat - 2'd1);
          end
        end
        if (due && handshake) begin
          assert (out_events.quad_out == (tracked_kind == CarItemPrim && beat == last_beat));
          assert (out_events.token_out == (tracked_kind == CarItemToken));
        end

        // Progress with the sink ready
        assert (!(idle && 32'(idle_q) >= IdleMax));
        assert (!(tracked && stored && held && wait_cycles > bound));
      end
    end

    // Reach: both queues full, the longest idle run, a two-set packet that leaves with the sink
    // held ready, a waiting item that issues while the next one is offered
    always_comb begin
      if (rst_ni) begin
        cover (32'(qq_held_q) == QqDepth && 32'(uvq_held_q) == UvqDepth);
        cover (idle && 32'(idle_q) == IdleMax - 1);
        cover (due && handshake && beat == 2'd2 && stored && held);
        cover (waiting && quad_valid && fire);
      end
    end
  end

  // INTERNAL INVARIANTS
  // Asserted, never assumed. They tie the reference counts and the tracked packet to the stand-ins,
  // the credit registers, the queues and the serializer, so that the proofs close by induction.
  localparam int unsigned UvLen   = UvqDepth + 1 + 2 * LodLat;

  function automatic logic two_set(logic valid, car_item_e kind, logic [1:0] nuv);
    return valid && kind == CarItemPrim && nuv == 2'd2;
  endfunction

  function automatic logic legal(logic valid, car_item_e kind, logic [1:0] nuv);
    return !valid || (kind != CarItemRsvd && !(kind == CarItemPrim && nuv == 2'd3));
  endfunction

  // Queue entries, head first
  car_qq_entry_t  qq_entry[QqDepth];
  car_uvq_entry_t uvq_entry[UvqDepth];
  int             qq_total;
  int             uvq_total;

  always_comb begin
    int out_count;
    int pending;

    qq_total  = int'(u_env.u_order.u_quad_queue.total_q);
    out_count = int'(u_env.u_order.u_quad_queue.out_count_q);
    pending   = int'(u_env.u_order.u_quad_queue.rd_pending_q);
    for (int entry = 0; entry < QqDepth; entry++) begin
      if (entry < out_count) begin
        qq_entry[entry] = u_env.u_order.u_quad_queue.out_q[entry%2];
      end else if (entry == out_count && pending != 0) begin
        qq_entry[entry] = u_env.u_order.u_quad_queue.u_ram.rdata_q;
      end else begin
        qq_entry[entry] = u_env.u_order.u_quad_queue.u_ram.mem_q[
            (int'(u_env.u_order.u_quad_queue.rd_ptr_q) + entry - out_count - pending) % QqDepth];
      end
    end

    uvq_total = int'(u_env.u_order.u_uv_queue.total_q);
    out_count = int'(u_env.u_order.u_uv_queue.out_count_q);
    pending   = int'(u_env.u_order.u_uv_queue.rd_pending_q);
    for (int entry = 0; entry < UvqDepth; entry++) begin
      if (entry < out_count) begin
        uvq_entry[entry] = u_env.u_order.u_uv_queue.out_q[entry%2];
      end else if (entry == out_count && pending != 0) begin
        uvq_entry[entry] = u_env.u_order.u_uv_queue.u_ram.rdata_q;
      end else begin
        uvq_entry[entry] = u_env.u_order.u_uv_queue.u_ram.mem_q[
            (int'(u_env.u_order.u_uv_queue.rd_ptr_q) + entry - out_count - pending) % UvqDepth];
      end
    end
  end

  // Packets in order: quad queue entries, bary stages oldest first, the issue register. Each has
  // the beats owed before it and, for a queued packet, the uv entries of earlier queued packets.
  localparam int unsigned Packets = QqDepth + BaryLat + 1;

  logic            pkt_live[Packets];
  logic            pkt_queued[Packets];
  logic            pkt_mark[Packets];
  car_beat_e       pkt_kind[Packets];
  logic [1:0]      pkt_nuv[Packets];
  logic [TagW-1:0] pkt_tag[Packets];
  int              pkt_before[Packets];
  int              pkt_uv_before[Packets];
  int              pkt_beats;
  int              pkt_uv;

  always_comb begin
    for (int entry = 0; entry < QqDepth; entry++) begin
      pkt_live[entry]   = entry < qq_total;
      pkt_queued[entry] = 1'b1;
      pkt_mark[entry]   = 1'b0;
      pkt_kind[entry]   = car_beat_e'(qq_entry[entry].user[1:0]);
      pkt_nuv[entry]    = qq_entry[entry].nuv;
      pkt_tag[entry]    = qq_entry[entry].data[TagW-1:0];
    end
    for (int stage = 0; stage < BaryLat; stage++) begin
      int index;
      index              = QqDepth + BaryLat - 1 - stage;
      pkt_live[index]    = u_env.bary_q[stage].valid && u_env.bary_q[stage].kind != CarItemEnd;
      pkt_queued[index]  = 1'b0;
      pkt_mark[index]    = u_env.bary_q[stage].mark;
      pkt_kind[index]    = (u_env.bary_q[stage].kind == CarItemToken) ? CarBeatToken : CarBeatQuad;
      pkt_nuv[index]     = (u_env.bary_q[stage].kind == CarItemPrim) ? u_env.bary_q[stage].nuv : 2'd0;
      pkt_tag[index]     = u_env.bary_q[stage].tag;
    end
    pkt_live[Packets-1]   = issue_valid && issue_item.kind != CarItemEnd;
    pkt_queued[Packets-1] = 1'b0;
    pkt_mark[Packets-1]   = u_env.mark_issue_q;
    pkt_kind[Packets-1]   = (issue_item.kind == CarItemToken) ? CarBeatToken : CarBeatQuad;
    pkt_nuv[Packets-1]    = (issue_item.kind == CarItemPrim) ? issue_item.nuv : 2'd0;
    pkt_tag[Packets-1]    = issue_item.quad_x[TagW-1:0];

    pkt_beats = 0;
    pkt_uv    = 0;
    for (int index = 0; index < Packets; index++) begin
      pkt_before[index]    = pkt_beats;
      pkt_uv_before[index] = pkt_uv;
      if (pkt_live[index]) begin
        pkt_beats += 1 + int'(pkt_nuv[index]);
        if (pkt_queued[index]) pkt_uv += int'(pkt_nuv[index]);
      end
    end
  end

  // Uv beats in order: uv queue entries, the second write, lod stages oldest first
  logic            uv_live[UvLen];
  logic [TagW-1:0] uv_tag[UvLen];
  logic            uv_set[UvLen];
  int              uv_count;

  always_comb begin
    for (int slot = 0; slot < UvLen; slot++) begin
      uv_live[slot] = 1'b0;
      uv_tag[slot]  = '0;
      uv_set[slot]  = 1'b0;
    end
    for (int entry = 0; entry < UvqDepth; entry++) begin
      uv_live[entry] = entry < uvq_total;
      uv_tag[entry]  = uvq_entry[entry].data[TagW-1:0];
      uv_set[entry]  = uvq_entry[entry].user[2];
    end
    uv_count = uvq_total;
    if (u_env.second_q.valid) begin
      uv_live[UvqDepth] = 1'b1;
      uv_tag[UvqDepth]  = u_env.second_q.tag;
      uv_set[UvqDepth]  = 1'b1;
      uv_count++;
    end
    for (int stage = LodLat - 1; stage >= 0; stage--) begin
      for (int set = 0; set < 2; set++) begin
        int slot;
        slot = UvqDepth + 1 + 2 * (LodLat - 1 - stage) + set;
        uv_live[slot] = u_env.lod_q[stage].valid && u_env.lod_q[stage].kind == CarItemPrim &&
                        set < int'(u_env.lod_q[stage].nuv);
        uv_tag[slot]  = u_env.lod_q[stage].tag;
        uv_set[slot]  = 1'(set);
        if (uv_live[slot]) uv_count++;
      end
    end
  end

  always_comb begin
    if (rst_ni && Invariants) begin
      // Pipeline
      assert (legal(issue_valid, issue_item.kind, issue_item.nuv));
      assert (u_env.u_issue.gap_q == two_set(issue_valid, issue_item.kind, issue_item.nuv));
      assert (!(two_set(u_env.bary_q[0].valid, u_env.bary_q[0].kind, u_env.bary_q[0].nuv) &&
                issue_valid));
      for (int stage = 0; stage < BaryLat; stage++) begin
        assert (legal(u_env.bary_q[stage].valid, u_env.bary_q[stage].kind, u_env.bary_q[stage].nuv));
        if (stage > 0) begin
          assert (!(two_set(u_env.bary_q[stage].valid, u_env.bary_q[stage].kind,
                            u_env.bary_q[stage].nuv) && u_env.bary_q[stage-1].valid));
        end
      end
      assert (!(two_set(u_env.lod_q[0].valid, u_env.lod_q[0].kind, u_env.lod_q[0].nuv) &&
                u_env.bary_q[BaryLat-1].valid));
      for (int stage = 0; stage < LodLat; stage++) begin
        assert (legal(u_env.lod_q[stage].valid, u_env.lod_q[stage].kind, u_env.lod_q[stage].nuv));
        if (stage > 0) begin
          assert (!(two_set(u_env.lod_q[stage].valid, u_env.lod_q[stage].kind,
                            u_env.lod_q[stage].nuv) && u_env.lod_q[stage-1].valid));
        end
      end
      assert (!(u_env.mark_issue_q && !issue_valid));
      assert (u_env.gap_q == u_env.u_issue.gap_q);
      assert (waiting == u_env.u_issue.u_skid.skid_valid_q);
      assert (!(u_env.u_issue.u_skid.ready_q && waiting));
      if (waiting) begin
        assert (u_env.u_issue.quad.kind == u_env.wait_kind_q);
        assert (u_env.u_issue.quad.nuv == u_env.wait_nuv_q);
        assert (u_env.u_issue.quad.quad_x[TagW-1:0] == u_env.wait_tag_q);
        assert (legal(1'b1, u_env.wait_kind_q, u_env.wait_nuv_q));
      end

      // Credit registers and reference counts
      assert (qq_inflight == u_env.u_order.qq_inflight_q);
      assert (uvq_inflight == u_env.u_order.uvq_inflight_q);
      assert (qq_held_q == u_env.u_order.qq_count_q);
      assert (uvq_held_q == u_env.u_order.uvq_count_q);
      assert (u_env.fresh_q || m_valid);

      // Queue state
      assert (32'(u_env.u_order.qq_count_q) == 32'(u_env.u_order.u_quad_queue.total_q));
      assert (32'(u_env.u_order.u_quad_queue.total_q) <= QqDepth);
      assert (32'(u_env.u_order.u_quad_queue.total_q) ==
              32'(u_env.u_order.u_quad_queue.ram_count_q) +
              32'(u_env.u_order.u_quad_queue.rd_pending_q) +
              32'(u_env.u_order.u_quad_queue.out_count_q));
      assert (u_env.u_order.u_quad_queue.out_count_q <= 2'd2);
      assert (32'(u_env.u_order.u_quad_queue.wr_ptr_q) ==
              (32'(u_env.u_order.u_quad_queue.rd_ptr_q) +
               32'(u_env.u_order.u_quad_queue.ram_count_q)) % QqDepth);
      assert (32'(u_env.u_order.uvq_count_q) == 32'(u_env.u_order.u_uv_queue.total_q));
      assert (32'(u_env.u_order.u_uv_queue.total_q) <= UvqDepth);
      assert (32'(u_env.u_order.u_uv_queue.total_q) ==
              32'(u_env.u_order.u_uv_queue.ram_count_q) +
              32'(u_env.u_order.u_uv_queue.rd_pending_q) +
              32'(u_env.u_order.u_uv_queue.out_count_q));
      assert (u_env.u_order.u_uv_queue.out_count_q <= 2'd2);
      assert (32'(u_env.u_order.u_uv_queue.wr_ptr_q) ==
              (32'(u_env.u_order.u_uv_queue.rd_ptr_q) +
               32'(u_env.u_order.u_uv_queue.ram_count_q)) % UvqDepth);

      // Items and uv sets in flight
      begin
        int qq_pipe;
        int uvq_pipe;
        qq_pipe  = 0;
        uvq_pipe = 0;
        for (int index = QqDepth; index < Packets; index++) begin
          if (pkt_live[index]) begin
            qq_pipe++;
            uvq_pipe += int'(pkt_nuv[index]);
          end
        end
        for (int slot = UvqDepth; slot < UvLen; slot++) begin
          if (uv_live[slot]) uvq_pipe++;
        end
        assert (32'(qq_inflight) == qq_pipe);
        assert (32'(uvq_inflight) == uvq_pipe);
      end
    end
  end

  if (CheckOrder) begin : g_order_invariants
    // Position of every live uv beat in the uv stream, and the packet it belongs to
    int              uv_rank[UvLen];
    logic [TagW-1:0] uv_want_tag[UvLen];
    logic            uv_want_set[UvLen];
    logic            uv_owned[UvLen];

    logic [1:0]      uv_left;
    logic [1:0]      uv_done;
    logic            out_valid;
    car_beat_e       out_kind;
    logic            out_set;
    logic [TagW-1:0] out_tag;

    assign uv_left   = u_env.u_order.uv_left_q;
    assign uv_done   = u_env.u_order.uv_set_q;
    assign out_valid = u_env.u_order.out_valid_q;
    assign out_kind  = car_beat_e'(u_env.u_order.out_user_q[1:0]);
    assign out_set   = u_env.u_order.out_user_q[2];
    assign out_tag   = u_env.u_order.out_data_q[TagW-1:0];

    always_comb begin
      int rank;
      rank = 0;
      for (int slot = 0; slot < UvLen; slot++) begin
        uv_rank[slot] = rank;
        if (uv_live[slot]) rank++;
      end
      for (int slot = 0; slot < UvLen; slot++) begin
        uv_owned[slot]    = 1'b0;
        uv_want_tag[slot] = out_tag;
        uv_want_set[slot] = 1'(int'(uv_done) + uv_rank[slot]);
        if (uv_rank[slot] < int'(uv_left)) begin
          uv_owned[slot] = 1'b1;
        end
        for (int index = 0; index < QqDepth; index++) begin
          if (pkt_live[index] && uv_rank[slot] >= int'(uv_left) + pkt_uv_before[index] &&
              uv_rank[slot] < int'(uv_left) + pkt_uv_before[index] + int'(pkt_nuv[index])) begin
            uv_owned[slot]    = 1'b1;
            uv_want_tag[slot] = pkt_tag[index];
            uv_want_set[slot] = 1'(uv_rank[slot] - int'(uv_left) - pkt_uv_before[index]);
          end
        end
      end
    end

    // Where the tracked packet's quad beat is, before it leaves
    logic tracked_found;
    int   owed_base;

    assign owed_base = int'(out_valid) + int'(uv_left);

    always_comb begin
      tracked_found = 1'b0;
      for (int index = 0; index < Packets; index++) begin
        if (pkt_live[index] && owed_base + pkt_before[index] == int'(ahead)) tracked_found = 1'b1;
      end
    end

    always_comb begin
      if (rst_ni && Invariants) begin
        // Queue contents
        for (int entry = 0; entry < QqDepth; entry++) begin
          if (pkt_live[entry]) begin
            assert (pkt_kind[entry] == CarBeatQuad || pkt_kind[entry] == CarBeatToken);
            assert (pkt_nuv[entry] <= 2'd2);
            assert (!(pkt_kind[entry] == CarBeatToken && pkt_nuv[entry] != 2'd0));
          end
        end
        for (int entry = 0; entry < UvqDepth; entry++) begin
          if (entry < uvq_total) begin
            assert (car_beat_e'(uvq_entry[entry].user[1:0]) == CarBeatUv);
          end
        end

        // Serializer
        assert (32'(uv_done) + 32'(uv_left) <= 2);
        if (out_valid) begin
          assert (u_env.u_order.out_last_q == (uv_left == 2'd0));
          assert (u_env.u_order.out_quad_pkt_q == (out_kind != CarBeatToken));
          assert (out_kind != CarBeatRsvd);
        end
        if (out_valid || uv_left != 2'd0) begin
          if (out_kind == CarBeatUv) begin
            assert (uv_done != 2'd0 && {1'b0, out_set} == uv_done - 2'd1);
          end else begin
            assert (uv_done == 2'd0);
          end
        end
        if (uv_left != 2'd0) begin
          assert (out_kind == CarBeatQuad || out_kind == CarBeatUv);
          assert (u_env.u_order.out_quad_pkt_q);
        end

        // Beats owed and uv beats stored, counted from where they sit
        assert (int'(owed) == owed_base + pkt_beats);
        assert (uv_count == int'(uv_left) + pkt_uv);
        for (int slot = 0; slot < UvLen; slot++) begin
          if (uv_live[slot]) begin
            assert (uv_owned[slot]);
            assert (uv_tag[slot] == uv_want_tag[slot]);
            assert (uv_set[slot] == uv_want_set[slot]);
          end
        end

        // Marks
        for (int index = QqDepth; index < Packets; index++) begin
          if (pkt_mark[index]) begin
            assert (pkt_live[index]);
            assert (tracked && beat == 2'd0 && !stored);
            assert (owed_base + pkt_before[index] == int'(ahead));
          end
        end

        // Tracked packet
        if (tracked) begin
          assert (tracked_kind != CarItemEnd && tracked_kind != CarItemRsvd);
          assert (last_beat <= 2'd2);
          if (beat != 2'd0) begin
            assert (ahead == '0);
            assert (stored);
            assert (tracked_kind == CarItemPrim);
            assert (out_tag == tracked_tag);
            assert (u_env.u_order.out_quad_pkt_q);
            if (out_valid) begin
              assert (out_kind == CarBeatUv && {1'b0, out_set} == beat - 2'd1);
              assert (32'(uv_left) + 32'(beat) == 32'(last_beat));
            end else begin
              assert (32'(uv_left) + 32'(beat) == 32'(last_beat) + 1);
            end
          end else if (out_valid && ahead == '0) begin
            assert (stored);
            assert (out_tag == tracked_tag);
            assert (out_kind == ((tracked_kind == CarItemToken) ? CarBeatToken : CarBeatQuad));
            assert (uv_left == last_beat);
          end else begin
            assert (tracked_found);
            for (int index = 0; index < Packets; index++) begin
              if (pkt_live[index] && owed_base + pkt_before[index] == int'(ahead)) begin
                assert (pkt_tag[index] == tracked_tag);
                assert (pkt_nuv[index] == last_beat);
                assert (pkt_kind[index] ==
                        ((tracked_kind == CarItemToken) ? CarBeatToken : CarBeatQuad));
                assert (stored == pkt_queued[index]);
                assert (pkt_queued[index] || pkt_mark[index]);
              end
            end
          end
        end
      end
    end
  end

endmodule
