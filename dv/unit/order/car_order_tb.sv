// Unit testbench of the issue point and the output queues with fixed-latency stand-ins for bary and lod.
module car_order_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned QqCountW  = $clog2(CarQuadQDepth + 1);
  localparam int unsigned UvqCountW = $clog2(CarUvQDepth + 1);
  localparam int unsigned BaryLat   = 24;
  localparam int unsigned LodLat    = 18;
  localparam int unsigned Items     = 6000;

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // ENVIRONMENT
  logic                    quad_valid;
  logic                    quad_ready;
  car_quad_t               quad_item;
  logic [QqCountW-1:0]     qq_free;
  logic [UvqCountW-1:0]    uvq_free;
  logic                    issue_busy;
  logic                    lod_collide;
  logic                    m_valid;
  logic                    m_ready;
  logic [CarAxisDataW-1:0] m_data;
  logic [CarOutUserW-1:0]  m_user;
  logic                    m_last;
  car_out_events_t         out_events;
  logic                    order_busy;

  // The quad x field of every item carries its sequence number.
  car_order_env #(
    .TagW    (CarQuadW),
    .BaryLat (BaryLat),
    .LodLat  (LodLat)
  ) u_env (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quad_valid_i   (quad_valid),
    .quad_kind_i    (quad_item.kind),
    .quad_nuv_i     (quad_item.nuv),
    .quad_tag_i     (quad_item.quad_x),
    .quad_mark_i    (1'b0),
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
    .reserve_qq_o   (),
    .reserve_uvq_o  (),
    .issue_valid_o  (),
    .issue_o        (),
    .qq_we_o        (),
    .uvq_we_o       (),
    .lod_second_o   (),
    .lod_collide_o  (lod_collide),
    .mark_stored_o  (),
    .held_o         (),
    .fire_o         (),
    .fire_kind_o    (),
    .fire_nuv_o     (),
    .fire_tag_o     (),
    .handshake_o    (),
    .fire_beats_o   (),
    .fire_uv_o      (),
    .owed_o         (),
    .qq_inflight_o  (),
    .uvq_inflight_o (),
    .qq_stored_o    (),
    .uvq_stored_o   (),
    .qq_left_o      (),
    .uvq_left_o     ()
  );

  always @(posedge clk_i) begin
    if (rst_ni && lod_collide) $error("item arrived in the idle cycle after a two-set quad");
  end

  // EXPECTED STREAM
  typedef struct {
    car_beat_e   kind;
    logic [13:0] tag;
    logic        set;
    logic        last;
  } beat_t;

  beat_t       expected[$];
  int unsigned errors;
  int unsigned beats_seen;
  int unsigned quads_counted;
  int unsigned tokens_counted;
  int unsigned quads_expected;
  int unsigned tokens_expected;
  int unsigned ready_pct;

  // SOURCE
  initial begin
    car_quad_t item;
    errors          = 0;
    quads_expected  = 0;
    tokens_expected = 0;
    quad_valid      = 1'b0;
    quad_item       = '0;
    rst_ni          = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    for (int unsigned index = 0; index < Items; index++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      item = '0;
      item.quad_x = 14'(index);
      if (pick < 70) begin
        item.kind = CarItemPrim;
        item.nuv  = 2'($urandom_range(2));
        expected.push_back('{CarBeatQuad, item.quad_x, 1'b0, item.nuv == 2'd0});
        for (int set = 0; set < int'(item.nuv); set++) begin
          expected.push_back('{CarBeatUv, item.quad_x, 1'(set), set == int'(item.nuv) - 1});
        end
        quads_expected++;
      end else if (pick < 85) begin
        item.kind = CarItemToken;
        expected.push_back('{CarBeatToken, item.quad_x, 1'b0, 1'b1});
        tokens_expected++;
      end else begin
        item.kind = CarItemEnd;
      end

      quad_valid = ($urandom_range(99) < 90);
      while (!quad_valid) begin
        @(posedge clk_i);
        #1 quad_valid = ($urandom_range(99) < 90);
      end
      quad_item = item;
      do @(posedge clk_i); while (!quad_ready);
      #1 quad_valid = 1'b0;
    end
  end

  // SINK
  initial begin
    m_ready = 1'b0;
    forever begin
      @(negedge clk_i);
      // Alternate always-ready, random and long stalls
      unique case ((beats_seen / 700) % 3)
        0: ready_pct = 100;
        1: ready_pct = 50;
        default: ready_pct = ($urandom_range(99) < 5) ? 100 : 10;
      endcase
      m_ready = ($urandom_range(99) < ready_pct);
    end
  end

  // MONITOR
  initial begin
    beat_t want;
    beats_seen     = 0;
    quads_counted  = 0;
    tokens_counted = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni) begin
        quads_counted  += out_events.quad_out;
        tokens_counted += out_events.token_out;
      end
      if (rst_ni && m_valid && m_ready) begin
        beats_seen++;
        if (expected.size() == 0) begin
          $error("unexpected beat %h", m_user[15:0]);
          errors++;
        end else begin
          want = expected.pop_front();
          if (m_user[1:0] != want.kind || m_data[13:0] != want.tag || m_last != want.last ||
              (want.kind == CarBeatUv && m_user[2] != want.set)) begin
            $error("beat %0d: kind %0d tag %0d set %0b last %0b, expected kind %0d tag %0d set %0b last %0b",
                   beats_seen, m_user[1:0], m_data[13:0], m_user[2], m_last, want.kind, want.tag,
                   want.set, want.last);
            errors++;
          end
        end
      end
    end
  end

  // END OF TEST
  initial begin
    wait (rst_ni);
    wait (expected.size() == 0 && beats_seen > 0);
    repeat (20) @(posedge clk_i);
    $display("order: %0d beats, %0d quads, %0d tokens", beats_seen, quads_counted, tokens_counted);
    if (quads_counted != quads_expected || tokens_counted != tokens_expected) begin
      $error("events counted %0d quads %0d tokens, expected %0d and %0d", quads_counted,
             tokens_counted, quads_expected, tokens_expected);
      errors++;
    end
    if (order_busy || issue_busy) begin
      $error("busy after drain");
      errors++;
    end
    if (qq_free != QqCountW'(CarQuadQDepth) || uvq_free != UvqCountW'(CarUvQDepth)) begin
      $error("credits not returned: %0d %0d", qq_free, uvq_free);
      errors++;
    end
    unit_finish(errors);
  end

  // WATCHDOG
  initial begin
    #(Items * 10 * 40);
    $fatal(1, "watchdog expired with %0d beats outstanding", expected.size());
  end

endmodule
