// Assertion testbench of the issue point and the output queues under random stimulus.
module car_order_sva_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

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

  // ENVIRONMENT
  logic                    quad_valid;
  car_item_e               quad_kind;
  logic [1:0]              quad_nuv;
  logic [TagW-1:0]         quad_tag;
  logic                    m_ready;
  logic [Trackers-1:0]     pick;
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
  logic                    lod_second;
  logic                    lod_collide;
  logic [Trackers-1:0]     mark_stored;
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
  logic [Trackers-1:0]     start;

  car_order_env #(
    .QqDepth  (QqDepth),
    .UvqDepth (UvqDepth),
    .TagW     (TagW),
    .MarkW    (Trackers),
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
    .lod_second_o   (lod_second),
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

  // TRACKED PACKETS
  // Several trackers each follow one packet at a time. The mark of a tracker travels with its item
  // through the stand-ins and shows when the quad entry is written.
  logic [Trackers-1:0] tracked;
  logic [Trackers-1:0] done;
  logic [Trackers-1:0] stored;
  logic [Trackers-1:0] held;

  for (genvar tracker = 0; tracker < Trackers; tracker++) begin : g_tracker
    car_item_e        kind;
    logic [TagW-1:0]  tag;
    logic [OwedW-1:0] ahead;
    logic [1:0]       beat;
    logic [1:0]       last_beat;
    logic             due;
    logic [WaitW-1:0] wait_cycles;
    logic [WaitW-1:0] bound;

    car_order_tracker #(
      .TagW       (TagW),
      .OwedW      (OwedW),
      .StoreSlack (StoreSlack)
    ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pick_i       (pick[tracker]),
      .fire_i       (fire),
      .fire_beats_i (fire_beats),
      .quad_kind_i  (fire_kind),
      .quad_nuv_i   (fire_nuv),
      .quad_tag_i   (fire_tag),
      .owed_i       (owed),
      .handshake_i  (handshake),
      .stored_i     (mark_stored[tracker]),
      .m_ready_i    (m_ready),
      .start_o      (start[tracker]),
      .tracked_o    (tracked[tracker]),
      .done_o       (done[tracker]),
      .kind_o       (kind),
      .tag_o        (tag),
      .ahead_o      (ahead),
      .beat_o       (beat),
      .last_beat_o  (last_beat),
      .due_o        (due),
      .stored_o     (stored[tracker]),
      .held_o       (held[tracker]),
      .wait_o       (wait_cycles),
      .bound_o      (bound)
    );

    // Order, contents and framing of the tracked packet
    ahead_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked[tracker] |-> 32'(ahead) + 32'(last_beat) - 32'(beat) < 32'(owed))
      else fail("ahead_a");
    tag_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid |-> m_tag == tag) else fail("tag_a");
    last_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid |-> m_last == (beat == last_beat)) else fail("last_a");
    head_kind_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid && beat == 2'd0 |->
      m_kind == ((kind == CarItemToken) ? CarBeatToken : CarBeatQuad))
      else fail("head_kind_a");
    uv_kind_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && m_valid && beat != 2'd0 |-> m_kind == CarBeatUv && {1'b0, m_set} == beat - 2'd1)
      else fail("uv_kind_a");
    quad_event_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && handshake |-> out_events.quad_out == (kind == CarItemPrim && beat == last_beat))
      else fail("quad_event_a");
    token_event_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      due && handshake |-> out_events.token_out == (kind == CarItemToken))
      else fail("token_event_a");

    // Progress of the tracked packet with the sink ready
    store_wait_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked[tracker] && stored[tracker] && held[tracker] |-> wait_cycles <= bound)
      else fail("store_wait_a");
  end

  logic idle;

  assign idle = m_ready && owed != '0 && !m_valid;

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

  // Ready from the issue point's own state, low in the first cycle after reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  ready_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_ready == (out_of_reset_q && !waiting)) else fail("ready_a");

  // Issue and reservation at the issue point
  issue_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |=> issue_valid && issue_item.kind == $past(fire_kind) &&
             issue_item.nuv == $past(fire_nuv) && issue_item.quad_x[TagW-1:0] == $past(fire_tag))
    else fail("issue_a");
  issue_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fire |=> !issue_valid) else fail("issue_idle_a");
  reserve_qq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_qq == (fire && fire_kind != CarItemEnd)) else fail("reserve_qq_a");
  reserve_uvq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_uvq == fire_uv) else fail("reserve_uvq_a");
  lod_gap_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid && issue_item.kind == CarItemPrim && issue_item.nuv == 2'd2 |=> !issue_valid)
    else fail("lod_gap_a");
  lod_slot_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lod_collide) else fail("lod_slot_a");

  // Credit conservation and no overflow
  qq_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(qq_free) + 32'(qq_inflight) + 32'(qq_stored) == QqDepth) else fail("qq_credit_a");
  uvq_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(uvq_free) + 32'(uvq_inflight) + 32'(uvq_stored) == UvqDepth) else fail("uvq_credit_a");
  qq_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    qq_we |-> 32'(qq_stored) < QqDepth && qq_inflight != '0) else fail("qq_overflow_a");
  uvq_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    uvq_we |-> 32'(uvq_stored) < UvqDepth && uvq_inflight != '0) else fail("uvq_overflow_a");

  // Nothing appears that was not admitted
  owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake |-> owed != '0) else fail("owed_a");
  qq_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    qq_left |-> qq_stored_q != '0) else fail("qq_underflow_a");
  uvq_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    uvq_left |-> uvq_stored_q != '0) else fail("uvq_underflow_a");
  busy_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed != '0 |-> issue_busy || order_busy) else fail("busy_a");
  busy_waiting_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting |-> issue_busy) else fail("busy_waiting_a");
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
  int unsigned waiting_cycles;
  int unsigned packets_checked;
  int unsigned stored_checked;
  int unsigned beats_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qq_full_cycles  <= 0;
      uvq_full_cycles <= 0;
      idle_cycles     <= 0;
      gaps            <= 0;
      waiting_cycles  <= 0;
      packets_checked <= 0;
      stored_checked  <= 0;
      beats_seen      <= 0;
    end else begin
      if (32'(qq_stored) == QqDepth) qq_full_cycles <= qq_full_cycles + 1;
      if (32'(uvq_stored) == UvqDepth) uvq_full_cycles <= uvq_full_cycles + 1;
      if (idle) idle_cycles <= idle_cycles + 1;
      if (lod_second) gaps <= gaps + 1;
      if (waiting) waiting_cycles <= waiting_cycles + 1;
      if (handshake) beats_seen <= beats_seen + 1;
      packets_checked <= packets_checked + $countones(done);
      stored_checked  <= stored_checked + $countones(done & stored & held);
    end
  end

  // END OF TEST
  initial begin
    errors = 0;
    wait (draining);
    wait (owed == '0 && !quad_valid);
    repeat (BaryLat + LodLat + 10) @(posedge clk_i);

    if (order_busy || issue_busy) fail("idle_after_drain");
    if (32'(qq_free) != QqDepth || 32'(uvq_free) != UvqDepth) fail("credits_after_drain");
    $display("order_sva: %0d cycles, %0d beats, %0d packets checked, %0d with the sink held ready",
             cycle, beats_seen, packets_checked, stored_checked);
    $display("order_sva: quad queue full %0d cycles, uv queue full %0d cycles, %0d idle cycles, %0d lod gaps",
             qq_full_cycles, uvq_full_cycles, idle_cycles, gaps);
    $display("order_sva: an item waited at the issue point in %0d cycles", waiting_cycles);
    if (qq_full_cycles == 0) fail("quad_queue_never_full");
    if (uvq_full_cycles == 0) fail("uv_queue_never_full");
    if (packets_checked < MinPackets) fail("too_few_packets");
    if (stored_checked == 0) fail("no_packet_with_ready_sink");
    if (idle_cycles == 0 || gaps == 0 || waiting_cycles == 0) fail("stimulus_too_narrow");
    unit_finish(errors);
  end

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "watchdog expired at cycle %0d with %0d beats owed", cycle, owed);
  end

endmodule
