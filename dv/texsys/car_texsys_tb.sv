`timescale 1ns / 1ps

module car_texsys_tb;

  import car_pkg::*;
  import car_ref_pkg::*;
  import car_tb_common_pkg::*;
  import car_tb_pkg::*;
  import car_tex_ref_pkg::*;
  import car_tex_tb_pkg::*;

  localparam int Ports     = 2;
  localparam int PortRast  = 0;
  localparam int PortTex   = 1;

  localparam logic [11:0] TexRegStatus      = 12'h004;
  localparam logic [11:0] TexRegCtrl        = 12'h008;
  localparam logic [11:0] TexRegSlotOk      = 12'h00c;
  localparam logic [11:0] TexRegCntRequests = 12'h040;
  localparam logic [11:0] TexRegCntProbes   = 12'h044;
  localparam logic [11:0] TexRegCntLookups  = 12'h048;
  localparam logic [11:0] TexRegDesc        = 12'h100;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1.25 clk_i = ~clk_i;

  // RASTERIZER STREAMS
  logic                    rs_tvalid = 1'b0;
  logic                    rs_tready;
  logic [CarAxisDataW-1:0] rs_tdata = '0;
  logic [CarInUserW-1:0]   rs_tuser = '0;
  logic                    rs_tlast = 1'b0;
  logic                    rm_tvalid;
  logic                    rm_tready = 1'b0;
  logic [CarAxisDataW-1:0] rm_tdata;
  logic [CarOutUserW-1:0]  rm_tuser;
  logic                    rm_tlast;

  // TEXTURE UNIT STREAMS
  logic                    ts_tvalid = 1'b0;
  logic                    ts_tready;
  logic [255:0]            ts_tdata = '0;
  logic [104:0]            ts_tuser = '0;
  logic                    ts_tlast = 1'b0;
  logic                    tm_tvalid;
  logic                    tm_tready = 1'b0;
  logic [255:0]            tm_tdata;
  logic [25:0]             tm_tuser;
  logic                    tm_tlast;

  // TEXTURE READ PORT
  logic                    arvalid;
  logic                    arready;
  logic [39:0]             araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [255:0]            rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  // APB, one port each
  logic                    psel    [Ports];
  logic                    penable [Ports];
  logic                    pwrite  [Ports];
  logic [11:0]             paddr   [Ports];
  logic [31:0]             pwdata  [Ports];
  logic [3:0]              pstrb   [Ports];
  logic [2:0]              pprot   [Ports];
  logic [31:0]             prdata  [Ports];
  logic                    pready  [Ports];
  logic                    pslverr [Ports];
  logic                    irq     [Ports];

  initial begin
    for (int p = 0; p < Ports; p++) begin
      psel[p]    = 1'b0;
      penable[p] = 1'b0;
      pwrite[p]  = 1'b0;
      paddr[p]   = '0;
      pwdata[p]  = '0;
      pstrb[p]   = '0;
      pprot[p]   = '0;
    end
  end

  // DESIGNS
  car_top raster (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (rs_tvalid),
    .s_axis_tready_o (rs_tready),
    .s_axis_tdata_i  (rs_tdata),
    .s_axis_tuser_i  (rs_tuser),
    .s_axis_tlast_i  (rs_tlast),
    .m_axis_tvalid_o (rm_tvalid),
    .m_axis_tready_i (rm_tready),
    .m_axis_tdata_o  (rm_tdata),
    .m_axis_tuser_o  (rm_tuser),
    .m_axis_tlast_o  (rm_tlast),
    .psel_i          (psel[PortRast]),
    .penable_i       (penable[PortRast]),
    .pwrite_i        (pwrite[PortRast]),
    .paddr_i         (paddr[PortRast]),
    .pwdata_i        (pwdata[PortRast]),
    .pstrb_i         (pstrb[PortRast]),
    .pprot_i         (pprot[PortRast]),
    .prdata_o        (prdata[PortRast]),
    .pready_o        (pready[PortRast]),
    .pslverr_o       (pslverr[PortRast]),
    .irq_o           (irq[PortRast])
  );

  car_tex_top texture (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (ts_tvalid),
    .s_axis_tready_o (ts_tready),
    .s_axis_tdata_i  (ts_tdata),
    .s_axis_tuser_i  (ts_tuser),
    .s_axis_tlast_i  (ts_tlast),
    .m_axis_tvalid_o (tm_tvalid),
    .m_axis_tready_i (tm_tready),
    .m_axis_tdata_o  (tm_tdata),
    .m_axis_tuser_o  (tm_tuser),
    .m_axis_tlast_o  (tm_tlast),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
    .psel_i          (psel[PortTex]),
    .penable_i       (penable[PortTex]),
    .pwrite_i        (pwrite[PortTex]),
    .paddr_i         (paddr[PortTex]),
    .pwdata_i        (pwdata[PortTex]),
    .pstrb_i         (pstrb[PortTex]),
    .pprot_i         (pprot[PortTex]),
    .prdata_o        (prdata[PortTex]),
    .pready_o        (pready[PortTex]),
    .pslverr_o       (pslverr[PortTex]),
    .irq_o           (irq[PortTex])
  );

  car_tex_mem_model mem (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .m_axi_arvalid_i (arvalid),
    .m_axi_arready_o (arready),
    .m_axi_araddr_i  (araddr),
    .m_axi_arlen_i   (arlen),
    .m_axi_arsize_i  (arsize),
    .m_axi_arburst_i (arburst),
    .m_axi_rvalid_o  (rvalid),
    .m_axi_rready_i  (rready),
    .m_axi_rdata_o   (rdata),
    .m_axi_rresp_o   (rresp),
    .m_axi_rlast_o   (rlast)
  );

  // MODELS
  // The rasterizer is checked against its model on its own input, and the texture unit against
  // the texture model on the requests captured at its input.
  car_ref_model     rast_model;
  car_scoreboard    rast_sb;
  car_front         front;
  car_tex_ref_model tex_model;
  car_tex_alloc     alloc;
  string            test_name;
  int unsigned      scale_pct = 100;
  longint           cycle;

  initial begin
    rast_model = new();
    rast_sb    = new(rast_model);
    front      = new();
    tex_model  = new();
    alloc      = new();
    mem.store  = tex_model.mem;
    mem.live_sets.push_back(tex_model.committed);
  end

  // APB HOSTS
  bit apb_busy[Ports];

  for (genvar p = 0; p < Ports; p++) begin : hosts
    car_tb_apb_host apb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel      (psel[p]),
      .penable   (penable[p]),
      .pwrite    (pwrite[p]),
      .paddr     (paddr[p]),
      .pwdata    (pwdata[p]),
      .pstrb     (pstrb[p]),
      .pprot     (pprot[p]),
      .prdata_i  (prdata[p]),
      .pready_i  (pready[p]),
      .pslverr_i (pslverr[p]),
      .busy      (apb_busy[p])
    );
  end

  // Every access of these tests must complete without pslverr
  task automatic apb_access(int port, bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    logic error;
    if (port == PortRast) hosts[PortRast].apb.access(write, addr, wdata, 4'hf, rdata, error);
    else hosts[PortTex].apb.access(write, addr, wdata, 4'hf, rdata, error);
    if (error !== 1'b0) tb_fail($sformatf("APB port %0d %s 0x%03h: pslverr", port, write ? "write" : "read", addr));
  endtask

  task automatic apb_write(int port, logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    apb_access(port, 1'b1, addr, data, rdata);
  endtask

  task automatic apb_read(int port, logic [11:0] addr, output logic [31:0] data);
    apb_access(port, 1'b0, addr, '0, data);
  endtask

  // RASTERIZER SETUP
  // Viewport and the default sample pattern, committed while the rasterizer is idle
  task automatic raster_setup(int width, int height);
    car_state_regs_t regs = CarStateRegsReset;
    regs.vp_w = CarVpSizeW'(width);
    regs.vp_h = CarVpSizeW'(height);
    apb_write(PortRast, CarRegVpOrigin, 32'h0);
    apb_write(PortRast, CarRegVpSize, {1'b0, 15'(height), 1'b0, 15'(width)});
    apb_write(PortRast, CarRegCommit, 32'h1);
    rast_model.commit(regs, 1'b0);
  endtask

  // TEXTURE SETUP
  // Slot s holds a texture of 2^size_log2[s][0] x 2^size_log2[s][1] texels
  car_tex_ref_desc slot_desc[8];
  int              slot_log2[8][2];
  int              slots_used;

  task automatic tex_load(int slot, car_tex_ref_desc d);
    slot_desc[slot] = d;
    for (int k = 0; k < 8; k++) begin
      apb_write(PortTex, TexRegDesc + 12'(32 * slot + 4 * k), d.words[k]);
      tex_model.stage_write(slot, k, d.words[k]);
    end
  endtask

  // Commit with the unit idle, then wait for the sequence to end
  task automatic tex_commit();
    logic [31:0] status;
    longint      start = cycle;
    apb_write(PortTex, TexRegCtrl, 32'h1);
    void'(tex_model.commit());
    mem.live_sets.delete();
    mem.live_sets.push_back(tex_model.committed);
    do begin
      repeat (20) @(posedge clk_i);
      apb_read(PortTex, TexRegStatus, status);
    end while (status[1] && cycle - start < 20_000);
    if (status[1]) tb_fail("texture commit never ended");
    apb_read(PortTex, TexRegSlotOk, status);
    if (status[7:0] !== tex_model.committed.valid) begin
      tb_fail($sformatf("SLOT_OK 0x%02h, expected 0x%02h", status[7:0], tex_model.committed.valid));
    end
  endtask

  function automatic int slot_of(int log2_w, int log2_h);
    for (int s = 0; s < slots_used; s++) if (slot_log2[s][0] == log2_w && slot_log2[s][1] == log2_h) return s;
    return -1;
  endfunction

  // A texture for each size; the draw tokens then only use these sizes
  task automatic tex_sizes(int log2_w[$], int log2_h[$], int mip, int aniso);
    slots_used = 0;
    foreach (log2_w[i]) begin
      car_tex_ref_desc d = make_desc(alloc, 1 << log2_w[i], 1 << log2_h[i], rng.range(0, 5));

      // Every other texture is trilinear when the test leaves the mip mode free
      if (mip >= 0 || i % 2 == 0) begin
        d.mip        = mip >= 0 ? mip : MipLinear;
        d.min_linear = 1'b1;
        d.mag_linear = 1'b1;
        d.levels     = d.max_levels();
      end
      if (aniso > 0) begin
        d.aniso = aniso;
      end else if (i % 2 == 1) begin
        d.aniso      = rng.range(2, 16);
        d.min_linear = 1'b1;
      end

      // The first two textures have no bias or clamp, so that the goals below are reached
      if (i < 2) begin
        d.lod_bias = 0;
        d.min_lod  = -32768;
        d.max_lod  = 32767;
      end
      d.encode();
      d.base = alloc.take(64 * d.offset[d.levels]);
      d.encode();
      slot_log2[i][0] = log2_w[i];
      slot_log2[i][1] = log2_h[i];
      slots_used++;
      tex_load(i, d);
    end
    tex_commit();
  endtask

  // RASTERIZER INPUT
  int drv_mode;
  int drv_gap_pct = 30;

  car_tb_axis_driver #(.UserW(CarInUserW)) rast_drv (
    .rst_ni   (rst_ni),
    .tready_i (rs_tready),
    .tvalid   (rs_tvalid),
    .tdata    (rs_tdata),
    .tuser    (rs_tuser),
    .tlast    (rs_tlast)
  );

  always @(posedge clk_i) begin
    car_tb_beat_t beat;
    bit           send_now;
    send_now = 1'b0;
    if (rst_ni === 1'b1) rast_drv.poll(drv_mode, drv_gap_pct, front.beats.size() > 0, send_now);
    if (send_now) begin
      beat = front.beats.pop_front();
      rast_drv.send(beat.data, beat.token, beat.last);
    end
  end

  // FORWARDING
  // Quad beats give the mask, uv beats become requests, tokens select the texture. The queue
  // between the two units is short, so that the texture unit's backpressure reaches the rasterizer.
  localparam int ForwardDepth = 4;

  int            req_mode = ModeImplicit;   // mode of forwarded requests, or -1 for a random one
  int            bias_max = 0;              // request bias drawn from [-bias_max, bias_max]
  car_tex_beat_t fwd_q[$];
  bit [3:0]      fwd_mask;
  int            fwd_slot = -1;
  int            fwd_uv_sets;
  bit [15:0]     fwd_tag;
  int unsigned   fwd_requests;
  int unsigned   fwd_modes[3];
  int unsigned   fwd_quads_no_uv;

  function automatic void forward_beat();
    case (rm_tuser[1:0])
      CarBeatToken: begin
        fwd_uv_sets = int'(rm_tdata[6:5]);
        fwd_slot    = slot_of(int'(rm_tdata[11:8]), int'(rm_tdata[15:12]));
        if (fwd_uv_sets != 0 && fwd_slot < 0) begin
          tb_fail($sformatf("draw token with texture size 2^%0d x 2^%0d, which no slot holds", rm_tdata[11:8],
                            rm_tdata[15:12]));
        end
      end
      CarBeatQuad: begin
        for (int p = 0; p < 4; p++) fwd_mask[p] = |rm_tuser[30 + 4*p +: 4];
        if (rm_tlast) fwd_quads_no_uv++;
      end
      CarBeatUv: begin
        car_tex_beat_t beat;
        int            mode = req_mode >= 0 ? req_mode : (rng.chance(50) ? ModeImplicit : ModeLod);
        if (rm_tuser[2] != 1'b0) return;
        beat.data         = rm_tdata;
        beat.user[63:0]   = rm_tuser[66:3];
        beat.user[66:64]  = 3'(fwd_slot < 0 ? 0 : fwd_slot);
        beat.user[70:67]  = fwd_mask;
        beat.user[72:71]  = 2'(mode);
        beat.user[88:73]  = 16'(rng.range(-bias_max, bias_max));
        beat.user[104:89] = fwd_tag++;
        beat.last         = 1'b1;
        fwd_q.push_back(beat);
        fwd_requests++;
        fwd_modes[mode]++;
      end
      default: tb_fail($sformatf("rasterizer output beat of kind %0d", rm_tuser[1:0]));
    endcase
  endfunction

  car_tb_axis_driver #(.UserW(105)) tex_drv (
    .rst_ni   (rst_ni),
    .tready_i (ts_tready),
    .tvalid   (ts_tvalid),
    .tdata    (ts_tdata),
    .tuser    (ts_tuser),
    .tlast    (ts_tlast)
  );

  int tex_drv_mode;

  always @(posedge clk_i) begin
    car_tex_beat_t beat;
    bit            send_now;
    send_now = 1'b0;
    if (rst_ni === 1'b1) tex_drv.poll(tex_drv_mode, 20, fwd_q.size() > 0, send_now);
    if (send_now) begin
      beat = fwd_q.pop_front();
      tex_drv.send(beat.data, beat.user, beat.last);
    end
    rm_tready <= fwd_q.size() < ForwardDepth - 1;
  end

  // RESPONSE SINK
  int          sink_mode;         // 0 always ready, 1 random, 2 bursty
  int          sink_ready_pct = 60;
  car_tb_pacer sink_pacer = new();

  always @(posedge clk_i) begin
    case (sink_mode)
      1: tm_tready <= rng.chance(sink_ready_pct);
      2: tm_tready <= sink_pacer.burst(1, 80, 1, 80);
      default: tm_tready <= 1'b1;
    endcase
  end

  // TEXTURE SCOREBOARD
  car_tex_ref_req pkt;
  car_tex_ref_rsp expect_q[$];
  int unsigned    req_count;
  int unsigned    rsp_count;
  int unsigned    mismatches;
  int unsigned    active_pixels;
  int unsigned    probes_seen;
  int unsigned    two_level_pixels;
  int unsigned    aniso_pixels;

  function automatic void tex_accept();
    if (pkt == null) begin
      pkt      = new();
      pkt.user = ts_tuser;
    end
    pkt.beats.push_back(ts_tdata);
    if (ts_tlast) begin
      car_tex_ref_rsp rsp = tex_model.respond(pkt);
      foreach (rsp.reads[addr]) begin
        if (mem.needed.exists(addr)) mem.needed[addr]++;
        else mem.needed[addr] = 1;
      end
      for (int p = 0; p < 4; p++) begin
        if (!rsp.pixel[p].active) continue;
        active_pixels++;
        if (rsp.pixel[p].level_count == 2) two_level_pixels++;
        if (rsp.pixel[p].probes_n > 1) aniso_pixels++;
      end
      probes_seen += rsp.probes;
      expect_q.push_back(rsp);
      req_count++;
      pkt = null;
    end
  endfunction

  function automatic void tex_response();
    car_tex_ref_rsp rsp;
    rsp_count++;
    if (expect_q.size() == 0) begin
      tb_fail($sformatf("texture response %0d (tuser 0x%07h) without a request", rsp_count, tm_tuser));
      return;
    end
    rsp = expect_q.pop_front();
    if (tm_tlast !== 1'b1) tb_fail("texture response without tlast");
    if (tm_tdata !== rsp.data || tm_tuser !== rsp.user) begin
      mismatches++;
      if (mismatches <= 10) begin
        string text = $sformatf("texture response %0d: tuser 0x%07h, expected 0x%07h", rsp_count - 1, tm_tuser,
                                rsp.user);
        if (rsp.desc != null) text = {text, "\n    ", rsp.desc.describe()};
        for (int p = 0; p < 4; p++) begin
          car_tex_ref_pixel px = rsp.pixel[p];
          if (tm_tdata[64*p +: 64] === rsp.data[64*p +: 64]) continue;
          text = {text, $sformatf("\n    pixel %0d: RGBA %016h, expected %016h", p, tm_tdata[64*p +: 64],
                                  rsp.data[64*p +: 64])};
          if (px.active) begin
            text = {text, $sformatf(" (u 0x%08h v 0x%08h d 0x%08h 0x%08h 0x%08h 0x%08h N %0d LOD %0d levels %0d)",
                                    px.u, px.v, px.dudx, px.dvdx, px.dudy, px.dvdy, px.probes_n, px.lod,
                                    px.level_count)};
          end
        end
        tb_fail(text);
      end
    end
    foreach (rsp.reads[addr]) if (mem.needed.exists(addr)) mem.needed[addr]--;
  endfunction

  // MONITORS
  car_tb_stream_hold #(CarAxisDataW, CarOutUserW) rast_hold = new();
  car_tb_stream_hold #(256, 26)                   tex_hold = new();
  longint last_activity;

  always @(posedge clk_i) begin
    string message;
    if (rst_ni === 1'b1) begin
      cycle++;
      if (rs_tvalid && rs_tready === 1'b1) begin
        rast_model.push_beat(rs_tdata, rs_tuser[0], rs_tlast);
        last_activity = cycle;
      end
      message = rast_hold.step(rm_tvalid, rm_tready, rm_tdata, rm_tuser, rm_tlast);
      if (message != "") tb_fail({"rasterizer: ", message});
      if (rm_tvalid === 1'b1 && rm_tready) begin
        rast_sb.out_beat(rm_tdata, rm_tuser, rm_tlast);
        forward_beat();
        last_activity = cycle;
      end
      if (ts_tvalid && ts_tready === 1'b1) begin
        tex_accept();
        last_activity = cycle;
      end
      if ($isunknown({tm_tvalid, ts_tready, rm_tvalid, rs_tready})) tb_fail("handshake output unknown");
      if (tm_tvalid === 1'b1 && $isunknown({tm_tdata, tm_tuser, tm_tlast})) tb_fail("texture response unknown");
      message = tex_hold.step(tm_tvalid, tm_tready, tm_tdata, tm_tuser, tm_tlast);
      if (message != "") tb_fail({"texture unit: ", message});
      if (tm_tvalid === 1'b1 && tm_tready) begin
        tex_response();
        last_activity = cycle;
      end
      if ((arvalid && arready) || (rvalid && rready)) last_activity = cycle;
    end else begin
      rast_hold.clear();
      tex_hold.clear();
    end
  end

  // WATCHDOG
  longint watchdog_limit = 2_000_000;
  int     stall_limit = 20_000;

  function automatic bit work_pending();
    return front.beats.size() > 0 || rast_sb.outstanding() > 0 || fwd_q.size() > 0 || ts_tvalid ||
           expect_q.size() > 0 || pkt != null || !mem.idle();
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && work_pending() && cycle - last_activity > stall_limit) begin
      tb_fail($sformatf("watchdog: no handshake for %0d cycles, %0d beats unsent, %0d raster packets and %0d responses due",
                        stall_limit, front.beats.size(), rast_sb.outstanding(), expect_q.size()));
      report();
      $fatal(1, "TEST FAILED %s (watchdog)", test_name);
    end
    if (cycle > watchdog_limit) begin
      tb_fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
      report();
      $fatal(1, "TEST FAILED %s (cycle limit)", test_name);
    end
  end

  // COMMON STEPS
  task automatic do_reset(int cycles = 8);
    #0.4;
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    last_activity = cycle;
  endtask

  task automatic drain(longint limit = 1_000_000);
    longint start = cycle;
    while (work_pending() && cycle - start < limit) @(posedge clk_i);
    if (work_pending()) tb_fail($sformatf("drain: work left after %0d cycles", limit));
    repeat (80) @(posedge clk_i);
  endtask

  task automatic check_tex_reg(logic [11:0] addr, longint expected, string name);
    logic [31:0] value;
    apb_read(PortTex, addr, value);
    if (value !== 32'(expected)) tb_fail($sformatf("%s reads %0d, expected %0d", name, value, 32'(expected)));
  endtask

  function automatic void report();
    $display("TB-STAT test=%s cycles=%0d raster_quads=%0d requests=%0d responses=%0d mismatches=%0d pixels=%0d probes=%0d two_levels=%0d aniso=%0d modes=%0d/%0d/%0d",
             test_name, cycle, rast_sb.quads_seen, req_count, rsp_count, mismatches, active_pixels, probes_seen,
             two_level_pixels, aniso_pixels, fwd_modes[0], fwd_modes[1], fwd_modes[2]);
    mem.report();
  endfunction

  task automatic finish_test();
    int unsigned raster_errors;
    drain();
    check_tex_reg(TexRegCntRequests, tex_model.cnt_requests, "CNT_REQUESTS");
    check_tex_reg(TexRegCntProbes, tex_model.cnt_probes, "CNT_PROBES");
    check_tex_reg(TexRegCntLookups, tex_model.cnt_lookups, "CNT_LOOKUPS");
    check_tex_reg(TexRegStatus, 0, "texture STATUS");
    if (expect_q.size() != 0) tb_fail($sformatf("%0d texture requests never answered", expect_q.size()));
    if (rsp_count != req_count) tb_fail($sformatf("%0d responses to %0d requests", rsp_count, req_count));
    if (req_count != fwd_requests) tb_fail($sformatf("%0d requests forwarded, %0d accepted", fwd_requests, req_count));
    if (req_count < 100) tb_fail($sformatf("only %0d requests reached the texture unit", req_count));
    if (fwd_quads_no_uv != 0) tb_fail($sformatf("%0d quad packets without a uv beat", fwd_quads_no_uv));
    if (two_level_pixels == 0) tb_fail("no pixel took two levels");
    if (aniso_pixels == 0 && fwd_modes[ModeImplicit] > 0) tb_fail("no implicit pixel took more than one probe");
    raster_errors = rast_sb.final_check();
    if (raster_errors != 0) tb_fail($sformatf("rasterizer scoreboard: %0d errors", raster_errors));
    if (mem.errors != 0) tb_fail($sformatf("memory model: %0d errors", mem.errors));
    report();
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d testbench errors", test_name, tb_errors);
    end
  endtask

  function automatic int scaled(int count);
    return scale_count(count, scale_pct);
  endfunction

  `include "car_texsys_tests.svh"

  // TEST SELECTION
  initial begin
    int unsigned seed;
    read_test_args("texsys_implicit", test_name, seed, scale_pct);
    mem.set_mode(rng.range(1, 2), 64'(seed) + 64'd5);
    mem.ready_pct = rng.range(40, 100);
    tex_model.mem.fill_seed = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 64'd3;
    drv_mode     = rng.range(0, 2);
    tex_drv_mode = rng.range(0, 1);
    sink_mode    = rng.range(1, 2);
    $display("TB: test %s seed %0d scale %0d%% memory %0d ready %0d%% sink %0d", test_name, seed, scale_pct, mem.mode,
             mem.ready_pct, sink_mode);
    do_reset();
    raster_setup(1024, 512);
    case (test_name)
      "texsys_implicit":    test_texsys(ModeImplicit);
      "texsys_explicit_lod": test_texsys(ModeLod);
      "texsys_floor":       test_texsys_floor();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
