// Assertion testbench of the issue point and the output queues under random stimulus.
module car_order_sva_tb;
  import car_pkg::*;

  localparam int unsigned QqDepth    = CarQuadQDepth;
  localparam int unsigned UvqDepth   = CarUvQDepth;
  localparam int unsigned QqCountW   = $clog2(QqDepth + 1);
  localparam int unsigned UvqCountW  = $clog2(UvqDepth + 1);
  localparam int unsigned OwedW      = $clog2(QqDepth + UvqDepth + 2);
  localparam int unsigned WaitW      = OwedW + 1;
  localparam int unsigned TagW       = CarQuadW;
  localparam int unsigned BaryLat    = 24;
  localparam int unsigned LodLat     = 18;
  localparam int unsigned IdleMax    = BaryLat + 2;
  localparam int unsigned StoreSlack = LodLat + 3;
  localparam int unsigned Cycles     = 6000;
  localparam int unsigned PhaseLen   = 500;
  localparam int unsigned Watchdog   = Cycles + 4000;
  localparam int unsigned MinPackets = 200;
  localparam int unsigned Trackers   = 8;

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT
  logic                    quad_valid;
  car_item_e               quad_kind;
  logic [1:0]              quad_nuv;
  logic [TagW-1:0]         quad_tag;
  logic                    m_ready;
  logic [Trackers-1:0]     pick;
  car_quad_t               quad_item;
  logic                    quad_ready;
  logic [QqCountW-1:0]     qq_free;
  logic [UvqCountW-1:0]    uvq_free;
  logic                    reserve_qq;
  logic [1:0]              reserve_uvq;
  logic                    issue_valid;
  car_quad_t               issue_item;
  logic                    issue_busy;
  logic                    qq_we;
  car_qq_entry_t           qq_wdata;
  logic                    uvq_we;
  car_uvq_entry_t          uvq_wdata;
  logic                    m_valid;
  logic [CarAxisDataW-1:0] m_data;
  logic [CarOutUserW-1:0]  m_user;
  logic                    m_last;
  car_out_events_t         out_events;
  logic                    order_busy;

  always_comb begin
    quad_item        = '0;
    quad_item.kind   = quad_kind;
    quad_item.nuv    = quad_nuv;
    quad_item.quad_x = quad_tag;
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
  // The mark bit follows the tracked item so that the checks see its quad entry being written.
  typedef struct packed {
    logic            valid;
    logic [Trackers-1:0] mark;
    car_item_e       kind;
    logic [1:0]      nuv;
    logic [TagW-1:0] tag;
  } stage_t;

  stage_t bary_q[BaryLat];
  stage_t lod_q[LodLat];
  stage_t bary_out;
  stage_t lod_out;
  stage_t second_q;
  logic [Trackers-1:0] mark_issue_q;

  assign bary_out = bary_q[BaryLat-1];
  assign lod_out  = lod_q[LodLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < BaryLat; stage++) bary_q[stage] <= '0;
      for (int stage = 0; stage < LodLat; stage++) lod_q[stage] <= '0;
      second_q <= '0;
    end else begin
      bary_q[0].valid <= issue_valid;
      bary_q[0].mark  <= issue_valid ? mark_issue_q : '0;
      bary_q[0].kind  <= issue_item.kind;
      bary_q[0].nuv   <= issue_item.nuv;
      bary_q[0].tag   <= issue_item.quad_x;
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
  // Beats owed are those of admitted items that the sink has not yet taken.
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

  // TRACKED PACKETS
  // Several trackers each follow one admitted packet at a time, picked at random, with the count of
  // beats ahead of it. The mark bit in the stand-ins shows when its quad entry is written.
  logic [Trackers-1:0] tracked_q;
  logic [Trackers-1:0] tracked_d;
  logic [Trackers-1:0] stored_q;
  logic [Trackers-1:0] held_q;          // sink ready in every cycle since the quad entry was written

  for (genvar tracker = 0; tracker < Trackers; tracker++) begin : g_tracker
    car_item_e        tracked_kind_q;
    logic [1:0]       tracked_nuv_q;
    logic [TagW-1:0]  tracked_tag_q;
    logic [OwedW-1:0] ahead_q;
    logic [1:0]       beat_q;          // beat of the packet that is due next
    logic [1:0]       last_beat;
    logic             start;
    logic [WaitW-1:0] wait_q;
    logic [WaitW-1:0] bound_q;
    logic [OwedW-1:0] ahead_d;
    logic [1:0]       beat_d;
    logic             due;

    assign last_beat = (tracked_kind_q == CarItemPrim) ? tracked_nuv_q : 2'd0;
    assign start     = !tracked_q[tracker] && fire && pick[tracker] && fire_beats != 2'd0;
    assign due       = tracked_q[tracker] && ahead_q == '0;

    always_comb begin
      tracked_d[tracker] = tracked_q[tracker];
      ahead_d            = ahead_q;
      beat_d             = beat_q;
      if (tracked_q[tracker] && handshake) begin
        if (ahead_q != '0) begin
          ahead_d = ahead_q - 1'b1;
        end else if (beat_q == last_beat) begin
          tracked_d[tracker] = 1'b0;
        end else begin
          beat_d = beat_q + 2'd1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracked_q[tracker]    <= 1'b0;
        tracked_kind_q        <= CarItemPrim;
        tracked_nuv_q         <= '0;
        tracked_tag_q         <= '0;
        ahead_q               <= '0;
        beat_q                <= '0;
        mark_issue_q[tracker] <= 1'b0;
        stored_q[tracker]     <= 1'b0;
        held_q[tracker]       <= 1'b0;
        wait_q                <= '0;
        bound_q               <= '0;
      end else begin
        tracked_q[tracker]    <= tracked_d[tracker];
        ahead_q               <= ahead_d;
        beat_q                <= beat_d;
        mark_issue_q[tracker] <= start;
        if (start) begin
          tracked_q[tracker] <= 1'b1;
          tracked_kind_q     <= quad_kind;
          tracked_nuv_q      <= quad_nuv;
          tracked_tag_q      <= quad_tag;
          ahead_q            <= owed_q - OwedW'(handshake);
          beat_q             <= 2'd0;
          stored_q[tracker]  <= 1'b0;
        end

        // Wait of the tracked packet once its quad entry is written
        if (qq_we && bary_out.mark[tracker]) begin
          stored_q[tracker] <= 1'b1;
          held_q[tracker]   <= m_ready;
          wait_q            <= WaitW'(1);
          bound_q           <= WaitW'(ahead_d) + WaitW'(last_beat) + WaitW'(1) + WaitW'(StoreSlack);
        end else begin
          held_q[tracker] <= held_q[tracker] && m_ready;
          if (wait_q != '1) wait_q <= wait_q + 1'b1;
        end
      end
    end

    // Order, contents and framing of the tracked packet
    ahead_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_q[tracker] |-> 32'(ahead_q) + 32'(last_beat) - 32'(beat_q) < 32'(owed_q))
      else fail("ahead_a");
    tag_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid |-> m_tag == tracked_tag_q) else fail("tag_a");
    last_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid |-> m_last == (beat_q == last_beat)) else fail("last_a");
    head_kind_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid && beat_q == 2'd0 |->
      m_kind == ((tracked_kind_q == CarItemToken) ? CarBeatToken : CarBeatQuad))
      else fail("head_kind_a");
    uv_kind_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid && beat_q != 2'd0 |-> m_kind == CarBeatUv && {1'b0, m_set} == beat_q - 2'd1)
      else fail("uv_kind_a");
    quad_event_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && handshake |->
      out_events.quad_out == (tracked_kind_q == CarItemPrim && beat_q == last_beat))
      else fail("quad_event_a");
    token_event_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && handshake |-> out_events.token_out == (tracked_kind_q == CarItemToken))
      else fail("token_event_a");

    // Progress of the tracked packet with the sink ready
    store_wait_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_q[tracker] && stored_q[tracker] && held_q[tracker] |-> wait_q <= bound_q)
      else fail("store_wait_a");
  end

  logic idle;

  assign idle = m_ready && owed_q != '0 && !m_valid;

  // CHECKS
  int unsigned errors;

  function automatic void fail(string name);
    errors++;
    $error("%s failed", name);
  endfunction

  // Input rules
  hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid && !quad_ready |=> quad_valid && $stable(quad_kind) && $stable(quad_nuv) &&
                                  $stable(quad_tag)) else fail("hold_a");

  // Reservation at the issue point
  reserve_qq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_qq == (fire && quad_kind != CarItemEnd)) else fail("reserve_qq_a");
  reserve_uvq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_uvq == fire_uv) else fail("reserve_uvq_a");
  lod_gap_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid && issue_item.kind == CarItemPrim && issue_item.nuv == 2'd2 |=> !issue_valid)
    else fail("lod_gap_a");
  lod_slot_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(second_q.valid && lod_out.valid)) else fail("lod_slot_a");

  // Credit conservation and no overflow
  qq_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(qq_free) + 32'(qq_inflight_q) + 32'(qq_stored) == QqDepth) else fail("qq_credit_a");
  uvq_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(uvq_free) + 32'(uvq_inflight_q) + 32'(uvq_stored) == UvqDepth) else fail("uvq_credit_a");
  qq_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    qq_we |-> 32'(qq_stored) < QqDepth && qq_inflight_q != '0) else fail("qq_overflow_a");
  uvq_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    uvq_we |-> 32'(uvq_stored) < UvqDepth && uvq_inflight_q != '0) else fail("uvq_overflow_a");

  // Nothing appears that was not admitted
  owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake |-> owed_q != '0) else fail("owed_a");
  qq_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    qq_left |-> qq_stored_q != '0) else fail("qq_underflow_a");
  uvq_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    uvq_left |-> uvq_stored_q != '0) else fail("uvq_underflow_a");
  busy_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_q != '0 |-> issue_busy || order_busy) else fail("busy_a");
  port_hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_valid && !m_ready |=> m_valid && $stable(m_data) && $stable(m_user) && $stable(m_last))
    else fail("port_hold_a");

  // Progress with the sink ready
  idle_run_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    not (idle [* IdleMax + 1])) else fail("idle_run_a");

  // STIMULUS
  // Phases of the sink and of the item mix, so that each queue runs full and the port idles.
  int unsigned cycle;
  int unsigned phase;
  logic        hold_q;
  logic        draining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= quad_valid && !quad_ready;
    end
  end

  initial begin
    int unsigned roll;
    int unsigned ready_pct;
    int unsigned valid_pct;

    cycle      = 0;
    draining   = 1'b0;
    quad_valid = 1'b0;
    quad_kind  = CarItemPrim;
    quad_nuv   = 2'd0;
    quad_tag   = '0;
    m_ready    = 1'b0;
    pick       = '0;
    rst_ni     = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    forever begin
      @(negedge clk_i);
      cycle++;
      phase = (cycle / PhaseLen) % 6;
      if (cycle >= Cycles) draining = 1'b1;

      unique case (phase)
        0: begin ready_pct = 100; valid_pct = 90; end
        1: begin ready_pct = 100; valid_pct = 20; end
        2: begin ready_pct = 0;   valid_pct = 90; end
        3: begin ready_pct = 100; valid_pct = 20; end
        4: begin ready_pct = 0;   valid_pct = 90; end
        default: begin ready_pct = 50; valid_pct = 90; end
      endcase
      if (draining) begin
        ready_pct = 100;
        valid_pct = 0;
      end
      m_ready = ($urandom_range(99) < ready_pct);
      pick    = Trackers'($urandom());

      if (!hold_q) begin
        quad_valid = ($urandom_range(99) < valid_pct);
        quad_tag   = TagW'($urandom());
        roll       = $urandom_range(99);
        if (phase == 2) begin
          // Two-set quads fill the uv queue first. A one-set quad takes the last free entry,
          // which a held two-set quad would leave unused.
          quad_kind = (roll < 90) ? CarItemPrim : CarItemToken;
          quad_nuv  = (uvq_free == UvqCountW'(1)) ? 2'd1 : 2'd2;
        end else if (phase == 4) begin
          // Tokens and quads without uv fill the quad queue first
          quad_kind = (roll < 50) ? CarItemToken : CarItemPrim;
          quad_nuv  = 2'd0;
        end else begin
          quad_kind = (roll < 65) ? CarItemPrim : (roll < 85) ? CarItemToken : CarItemEnd;
          quad_nuv  = 2'($urandom_range(2));
        end
      end
    end
  end

  // COVERAGE OF THE STIMULUS
  int unsigned qq_full_cycles;
  int unsigned uvq_full_cycles;
  int unsigned idle_cycles;
  int unsigned gaps;
  int unsigned packets_checked;
  int unsigned stored_checked;
  int unsigned beats_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qq_full_cycles  <= 0;
      uvq_full_cycles <= 0;
      idle_cycles     <= 0;
      gaps            <= 0;
      packets_checked <= 0;
      stored_checked  <= 0;
      beats_seen      <= 0;
    end else begin
      if (32'(qq_stored) == QqDepth) qq_full_cycles <= qq_full_cycles + 1;
      if (32'(uvq_stored) == UvqDepth) uvq_full_cycles <= uvq_full_cycles + 1;
      if (idle) idle_cycles <= idle_cycles + 1;
      if (second_q.valid) gaps <= gaps + 1;
      if (handshake) beats_seen <= beats_seen + 1;
      packets_checked <= packets_checked + $countones(tracked_q & ~tracked_d);
      stored_checked  <= stored_checked + $countones(tracked_q & ~tracked_d & stored_q & held_q);
    end
  end

  // END OF TEST
  initial begin
    errors = 0;
    wait (draining);
    wait (owed_q == '0 && !quad_valid);
    repeat (BaryLat + LodLat + 10) @(posedge clk_i);

    if (order_busy || issue_busy) fail("idle_after_drain");
    if (32'(qq_free) != QqDepth || 32'(uvq_free) != UvqDepth) fail("credits_after_drain");
    $display("order_sva: %0d cycles, %0d beats, %0d packets checked, %0d with the sink held ready",
             cycle, beats_seen, packets_checked, stored_checked);
    $display("order_sva: quad queue full %0d cycles, uv queue full %0d cycles, %0d idle cycles, %0d lod gaps",
             qq_full_cycles, uvq_full_cycles, idle_cycles, gaps);
    if (qq_full_cycles == 0) fail("quad_queue_never_full");
    if (uvq_full_cycles == 0) fail("uv_queue_never_full");
    if (packets_checked < MinPackets) fail("too_few_packets");
    if (stored_checked == 0) fail("no_packet_with_ready_sink");
    if (idle_cycles == 0 || gaps == 0) fail("stimulus_too_narrow");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "watchdog expired at cycle %0d with %0d beats owed", cycle, owed_q);
  end

endmodule
