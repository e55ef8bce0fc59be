`timescale 1ns / 1ps

module car_sys_tb;

  import car_pkg::*;
  import car_bin_pkg::*;
  import car_ref_pkg::*;
  import car_tb_common_pkg::*;
  import car_tb_pkg::*;
  import car_bin_ref_pkg::car_bin_cfg;

  localparam int Ports     = 3;
  localparam int PortBin   = 0;
  localparam int PortTiled = 1;
  localparam int PortImm   = 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1.25 clk_i = ~clk_i;

  // BINNER INPUT
  logic                     bin_s_tvalid = 1'b0;
  logic                     bin_s_tready;
  logic [CarAxisDataW-1:0]  bin_s_tdata = '0;
  logic [CarBinInUserW-1:0] bin_s_tuser = '0;
  logic                     bin_s_tlast = 1'b0;
  int                       bin_s_frame;  // frame of the offered beat

  // TILED STREAM INTO THE TILED RASTERIZER
  logic                     tl_s_tvalid;
  logic                     tl_s_tready;
  logic [CarAxisDataW-1:0]  tl_s_tdata;
  logic [CarBinOutUserW-1:0] tl_s_tuser;
  logic                     tl_s_tlast;

  // RASTERIZER OUTPUTS
  logic                     tl_m_tvalid;
  logic                     tl_m_tready = 1'b0;
  logic [CarAxisDataW-1:0]  tl_m_tdata;
  logic [CarOutUserW-1:0]   tl_m_tuser;
  logic                     tl_m_tlast;

  logic                     im_s_tvalid = 1'b0;
  logic                     im_s_tready;
  logic [CarAxisDataW-1:0]  im_s_tdata = '0;
  logic [CarInUserW-1:0]    im_s_tuser = '0;
  logic                     im_s_tlast = 1'b0;
  int                       im_s_frame;
  logic                     im_m_tvalid;
  logic                     im_m_tready = 1'b0;
  logic [CarAxisDataW-1:0]  im_m_tdata;
  logic [CarOutUserW-1:0]   im_m_tuser;
  logic                     im_m_tlast;

  // MEMORY PORT
  logic [CarBinIdW-1:0]     axi_awid;
  car_bin_addr_t            axi_awaddr;
  logic [7:0]               axi_awlen;
  logic [2:0]               axi_awsize;
  logic [1:0]               axi_awburst;
  logic                     axi_awvalid;
  logic                     axi_awready;
  logic [CarAxisDataW-1:0]  axi_wdata;
  logic [CarBinStrbW-1:0]   axi_wstrb;
  logic                     axi_wlast;
  logic                     axi_wvalid;
  logic                     axi_wready;
  logic [CarBinIdW-1:0]     axi_bid;
  logic [1:0]               axi_bresp;
  logic                     axi_bvalid;
  logic                     axi_bready;
  logic [CarBinIdW-1:0]     axi_arid;
  car_bin_addr_t            axi_araddr;
  logic [7:0]               axi_arlen;
  logic [2:0]               axi_arsize;
  logic [1:0]               axi_arburst;
  logic                     axi_arvalid;
  logic                     axi_arready;
  logic [CarBinIdW-1:0]     axi_rid;
  logic [CarAxisDataW-1:0]  axi_rdata;
  logic [1:0]               axi_rresp;
  logic                     axi_rlast;
  logic                     axi_rvalid;
  logic                     axi_rready;

  // APB, one port each for the binner and the two rasterizers
  logic                     psel    [Ports];
  logic                     penable [Ports];
  logic                     pwrite  [Ports];
  logic [CarApbAddrW-1:0]   paddr   [Ports];
  logic [CarApbDataW-1:0]   pwdata  [Ports];
  logic [3:0]               pstrb   [Ports];
  logic [2:0]               pprot   [Ports];
  logic [CarApbDataW-1:0]   prdata  [Ports];
  logic                     pready  [Ports];
  logic                     pslverr [Ports];
  logic                     irq     [Ports];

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
  car_bin_top binner (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (bin_s_tvalid),
    .s_axis_tready_o (bin_s_tready),
    .s_axis_tdata_i  (bin_s_tdata),
    .s_axis_tuser_i  (bin_s_tuser),
    .s_axis_tlast_i  (bin_s_tlast),
    .m_axis_tvalid_o (tl_s_tvalid),
    .m_axis_tready_i (tl_s_tready),
    .m_axis_tdata_o  (tl_s_tdata),
    .m_axis_tuser_o  (tl_s_tuser),
    .m_axis_tlast_o  (tl_s_tlast),
    .m_axi_awid_o    (axi_awid),
    .m_axi_awaddr_o  (axi_awaddr),
    .m_axi_awlen_o   (axi_awlen),
    .m_axi_awsize_o  (axi_awsize),
    .m_axi_awburst_o (axi_awburst),
    .m_axi_awvalid_o (axi_awvalid),
    .m_axi_awready_i (axi_awready),
    .m_axi_wdata_o   (axi_wdata),
    .m_axi_wstrb_o   (axi_wstrb),
    .m_axi_wlast_o   (axi_wlast),
    .m_axi_wvalid_o  (axi_wvalid),
    .m_axi_wready_i  (axi_wready),
    .m_axi_bid_i     (axi_bid),
    .m_axi_bresp_i   (axi_bresp),
    .m_axi_bvalid_i  (axi_bvalid),
    .m_axi_bready_o  (axi_bready),
    .m_axi_arid_o    (axi_arid),
    .m_axi_araddr_o  (axi_araddr),
    .m_axi_arlen_o   (axi_arlen),
    .m_axi_arsize_o  (axi_arsize),
    .m_axi_arburst_o (axi_arburst),
    .m_axi_arvalid_o (axi_arvalid),
    .m_axi_arready_i (axi_arready),
    .m_axi_rid_i     (axi_rid),
    .m_axi_rdata_i   (axi_rdata),
    .m_axi_rresp_i   (axi_rresp),
    .m_axi_rlast_i   (axi_rlast),
    .m_axi_rvalid_i  (axi_rvalid),
    .m_axi_rready_o  (axi_rready),
    .psel_i          (psel[PortBin]),
    .penable_i       (penable[PortBin]),
    .pwrite_i        (pwrite[PortBin]),
    .paddr_i         (paddr[PortBin]),
    .pwdata_i        (pwdata[PortBin]),
    .pstrb_i         (pstrb[PortBin]),
    .pprot_i         (pprot[PortBin]),
    .prdata_o        (prdata[PortBin]),
    .pready_o        (pready[PortBin]),
    .pslverr_o       (pslverr[PortBin]),
    .irq_o           (irq[PortBin])
  );

  car_bin_mem_model memory (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .m_axi_awid_i    (axi_awid),
    .m_axi_awaddr_i  (axi_awaddr),
    .m_axi_awlen_i   (axi_awlen),
    .m_axi_awsize_i  (axi_awsize),
    .m_axi_awburst_i (axi_awburst),
    .m_axi_awvalid_i (axi_awvalid),
    .m_axi_awready_o (axi_awready),
    .m_axi_wdata_i   (axi_wdata),
    .m_axi_wstrb_i   (axi_wstrb),
    .m_axi_wlast_i   (axi_wlast),
    .m_axi_wvalid_i  (axi_wvalid),
    .m_axi_wready_o  (axi_wready),
    .m_axi_bid_o     (axi_bid),
    .m_axi_bresp_o   (axi_bresp),
    .m_axi_bvalid_o  (axi_bvalid),
    .m_axi_bready_i  (axi_bready),
    .m_axi_arid_i    (axi_arid),
    .m_axi_araddr_i  (axi_araddr),
    .m_axi_arlen_i   (axi_arlen),
    .m_axi_arsize_i  (axi_arsize),
    .m_axi_arburst_i (axi_arburst),
    .m_axi_arvalid_i (axi_arvalid),
    .m_axi_arready_o (axi_arready),
    .m_axi_rid_o     (axi_rid),
    .m_axi_rdata_o   (axi_rdata),
    .m_axi_rresp_o   (axi_rresp),
    .m_axi_rlast_o   (axi_rlast),
    .m_axi_rvalid_o  (axi_rvalid),
    .m_axi_rready_i  (axi_rready)
  );

  car_top tiled (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (tl_s_tvalid),
    .s_axis_tready_o (tl_s_tready),
    .s_axis_tdata_i  (tl_s_tdata),
    .s_axis_tuser_i  (tl_s_tuser),
    .s_axis_tlast_i  (tl_s_tlast),
    .m_axis_tvalid_o (tl_m_tvalid),
    .m_axis_tready_i (tl_m_tready),
    .m_axis_tdata_o  (tl_m_tdata),
    .m_axis_tuser_o  (tl_m_tuser),
    .m_axis_tlast_o  (tl_m_tlast),
    .psel_i          (psel[PortTiled]),
    .penable_i       (penable[PortTiled]),
    .pwrite_i        (pwrite[PortTiled]),
    .paddr_i         (paddr[PortTiled]),
    .pwdata_i        (pwdata[PortTiled]),
    .pstrb_i         (pstrb[PortTiled]),
    .pprot_i         (pprot[PortTiled]),
    .prdata_o        (prdata[PortTiled]),
    .pready_o        (pready[PortTiled]),
    .pslverr_o       (pslverr[PortTiled]),
    .irq_o           (irq[PortTiled])
  );

  car_top immediate (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (im_s_tvalid),
    .s_axis_tready_o (im_s_tready),
    .s_axis_tdata_i  (im_s_tdata),
    .s_axis_tuser_i  (im_s_tuser),
    .s_axis_tlast_i  (im_s_tlast),
    .m_axis_tvalid_o (im_m_tvalid),
    .m_axis_tready_i (im_m_tready),
    .m_axis_tdata_o  (im_m_tdata),
    .m_axis_tuser_o  (im_m_tuser),
    .m_axis_tlast_o  (im_m_tlast),
    .psel_i          (psel[PortImm]),
    .penable_i       (penable[PortImm]),
    .pwrite_i        (pwrite[PortImm]),
    .paddr_i         (paddr[PortImm]),
    .pwdata_i        (pwdata[PortImm]),
    .pstrb_i         (pstrb[PortImm]),
    .pprot_i         (pprot[PortImm]),
    .prdata_o        (prdata[PortImm]),
    .pready_o        (pready[PortImm]),
    .pslverr_o       (pslverr[PortImm]),
    .irq_o           (irq[PortImm])
  );

  // REFERENCE MODELS
  // Each rasterizer is checked against the model on its own input, the tiled one on the stream
  // that the binner sent it.
  car_ref_model  model_tl;
  car_scoreboard sb_tl;
  car_ref_model  model_im;
  car_scoreboard sb_im;
  car_front      gen;
  string         test_name;
  int unsigned   scale_pct = 100;
  longint        cycle;

  initial begin
    model_tl = new();
    sb_tl    = new(model_tl);
    model_im = new();
    sb_im    = new(model_im);
    gen      = new();
  end

  // INPUT QUEUES
  // Both queues get the same beats. The binner's also gets the frame-end beats. A hold entry
  // stops its driver until the test releases it.
  typedef struct {
    logic [255:0] data;
    bit           token;
    bit           frame_end;
    bit           last;
    bit           hold;
    int           frame;
  } car_sys_beat_t;

  car_sys_beat_t bin_q[$];
  car_sys_beat_t imm_q[$];
  int            bin_gap_pct = 0;
  int            imm_gap_pct = 0;
  int            frame_now = 0;      // frame of the beats being generated
  int unsigned   id_next = 0;        // next primitive ID of the generated stream
  int unsigned   frames_sent = 0;

  car_tb_axis_driver #(.UserW(CarBinInUserW)) bin_drv (
    .rst_ni   (rst_ni),
    .tready_i (bin_s_tready),
    .tvalid   (bin_s_tvalid),
    .tdata    (bin_s_tdata),
    .tuser    (bin_s_tuser),
    .tlast    (bin_s_tlast)
  );

  car_tb_axis_driver #(.UserW(CarInUserW)) im_drv (
    .rst_ni   (rst_ni),
    .tready_i (im_s_tready),
    .tvalid   (im_s_tvalid),
    .tdata    (im_s_tdata),
    .tuser    (im_s_tuser),
    .tlast    (im_s_tlast)
  );

  // A gap is drawn only while a beat waits
  always @(posedge clk_i) begin
    car_sys_beat_t beat;
    if (bin_drv.free()) begin
      if (bin_q.size() > 0 && !bin_q[0].hold && bin_drv.pace(1, bin_gap_pct)) begin
        beat = bin_q.pop_front();
        bin_drv.send(beat.data, {beat.frame_end, beat.token}, beat.last);
        bin_s_frame <= beat.frame;
      end else begin
        bin_drv.idle();
      end
    end
  end

  always @(posedge clk_i) begin
    car_sys_beat_t beat;
    if (im_drv.free()) begin
      if (imm_q.size() > 0 && !imm_q[0].hold && im_drv.pace(1, imm_gap_pct)) begin
        beat = imm_q.pop_front();
        im_drv.send(beat.data, beat.token, beat.last);
        im_s_frame <= beat.frame;
      end else begin
        im_drv.idle();
      end
    end
  end

  function automatic bit bin_at_hold();
    return bin_q.size() > 0 && bin_q[0].hold && !bin_s_tvalid;
  endfunction

  function automatic bit imm_at_hold();
    return imm_q.size() > 0 && imm_q[0].hold && !im_s_tvalid;
  endfunction

  // SINKS
  int tl_ready_pct = 100;
  int im_ready_pct = 100;

  always @(posedge clk_i) begin
    tl_m_tready <= rng.chance(tl_ready_pct);
    im_m_tready <= rng.chance(im_ready_pct);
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

  // Every access must complete without pslverr
  task automatic apb_access(int port, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    logic error;
    case (port)
      PortBin:   hosts[PortBin].apb.access(write, addr, wdata, 4'hf, rdata, error);
      PortTiled: hosts[PortTiled].apb.access(write, addr, wdata, 4'hf, rdata, error);
      default:   hosts[PortImm].apb.access(write, addr, wdata, 4'hf, rdata, error);
    endcase
    if (error !== 1'b0) tb_fail($sformatf("APB port %0d %s 0x%03h: pslverr", port, write ? "write" : "read", addr));
  endtask

  task automatic apb_write(int port, logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    apb_access(port, 1'b1, addr, data, rdata);
  endtask

  task automatic apb_read(int port, logic [11:0] addr, output logic [31:0] data);
    apb_access(port, 1'b0, addr, '0, data);
  endtask

  // RASTERIZER STAGING TRACKERS
  // Our own writes are whole words, so each staged register is the word written, with the
  // viewport size saturated.
  logic [31:0] raster_stage[Ports][int];
  int unsigned raster_commits[Ports];

  function automatic void raster_stage_reset(int port);
    raster_stage[port].delete();
    raster_stage[port][CarRegVpOrigin] = 32'h0;
    raster_stage[port][CarRegVpSize]   = 32'h4000_4000;
    raster_stage[port][CarRegScCtrl]   = 32'h0;
    raster_stage[port][CarRegScMin]    = 32'h0;
    raster_stage[port][CarRegScMax]    = 32'h0;
    raster_stage[port][CarRegSample01] = 32'h60e0_2060;
    raster_stage[port][CarRegSample23] = 32'he0a0_a020;
    raster_stage[port][CarTbRegBinCtrl] = 32'h0;
  endfunction

  function automatic car_state_regs_t raster_set(int port);
    car_state_regs_t regs;
    logic [31:0]     size = raster_stage[port][CarRegVpSize] & 32'h7fff_7fff;
    if (size[14:0] > 15'd16384) size[14:0] = 15'd16384;
    if (size[30:16] > 15'd16384) size[30:16] = 15'd16384;
    regs.vp_x0 = raster_stage[port][CarRegVpOrigin][13:0];
    regs.vp_y0 = raster_stage[port][CarRegVpOrigin][29:16];
    regs.vp_w  = size[14:0];
    regs.vp_h  = size[30:16];
    regs.sc_en = raster_stage[port][CarRegScCtrl][0];
    regs.sc_x0 = raster_stage[port][CarRegScMin][14:0];
    regs.sc_y0 = raster_stage[port][CarRegScMin][30:16];
    regs.sc_x1 = raster_stage[port][CarRegScMax][14:0];
    regs.sc_y1 = raster_stage[port][CarRegScMax][30:16];
    regs.pattern[0] = '{y: raster_stage[port][CarRegSample01][15:8], x: raster_stage[port][CarRegSample01][7:0]};
    regs.pattern[1] = '{y: raster_stage[port][CarRegSample01][31:24], x: raster_stage[port][CarRegSample01][23:16]};
    regs.pattern[2] = '{y: raster_stage[port][CarRegSample23][15:8], x: raster_stage[port][CarRegSample23][7:0]};
    regs.pattern[3] = '{y: raster_stage[port][CarRegSample23][31:24], x: raster_stage[port][CarRegSample23][23:16]};
    return regs;
  endfunction

  // BINNER CONFIGURATION
  // A configuration is never changed once made, so the handles below can share one.
  car_bin_cfg   bin_staged = new();
  car_bin_cfg   bin_committed = new();
  car_bin_cfg   frame_cfg[int];      // the configuration each frame took at its first beat
  int unsigned  bin_commits;
  longint       bin_commit_cycle;
  longint       frame_end_cycle[int];   // edge that accepted each frame's frame-end beat

  function automatic longint align(longint address);
    return (address + 511) & ~longint'(511);
  endfunction

  // Regions of both banks packed from base, each with a random gap
  function automatic car_bin_cfg cfg_make(int x0, int y0, int w, int h, int bw_code, int bh_code,
                                          int rec_cap, int tok_cap, int pool_extra, longint base);
    car_bin_cfg cfg = new();
    longint     next = base;
    int         count;
    cfg.set_grid(x0, y0, w, h, bw_code, bh_code);
    count = cfg.bin_count();
    for (int k = 0; k < 2; k++) begin
      cfg.rec_cap[k]   = rec_cap;
      cfg.tok_cap[k]   = tok_cap;
      cfg.pool_cap[k]  = 2 * count + pool_extra;
      cfg.rec_base[k]  = next;
      next = align(next + 128 * longint'(rec_cap)) + 512 * rng.range(0, 8);
      cfg.tok_base[k]  = next;
      next = align(next + 32 * longint'(tok_cap)) + 512 * rng.range(0, 8);
      cfg.pool_base[k] = next;
      next = align(next + 512 * longint'(cfg.pool_cap[k])) + 512 * rng.range(0, 8);
    end
    return cfg;
  endfunction

  task automatic bin_configure(car_bin_cfg cfg);
    bin_stage(cfg);
    apb_write(PortBin, CarBinRegCommit, 32'h1);
  endtask

  task automatic bin_stage(car_bin_cfg cfg);
    apb_write(PortBin, CarBinRegGridOrigin, {2'b00, 14'(cfg.y0), 2'b00, 14'(cfg.x0)});
    apb_write(PortBin, CarBinRegGridSize, {1'b0, 15'(cfg.h), 1'b0, 15'(cfg.w)});
    apb_write(PortBin, CarBinRegBinSize, {21'd0, 3'(cfg.bh_code), 5'd0, 3'(cfg.bw_code)});
    for (int k = 0; k < 2; k++) begin
      logic [11:0] offset = 12'(k * CarBinBankStride);
      apb_write(PortBin, CarBinRegRecBaseLoA + offset, cfg.rec_base[k][31:0]);
      apb_write(PortBin, CarBinRegRecBaseHiA + offset, {24'd0, cfg.rec_base[k][39:32]});
      apb_write(PortBin, CarBinRegRecCapA + offset, 32'(cfg.rec_cap[k]));
      apb_write(PortBin, CarBinRegTokBaseLoA + offset, cfg.tok_base[k][31:0]);
      apb_write(PortBin, CarBinRegTokBaseHiA + offset, {24'd0, cfg.tok_base[k][39:32]});
      apb_write(PortBin, CarBinRegTokCapA + offset, 32'(cfg.tok_cap[k]));
      apb_write(PortBin, CarBinRegPoolBaseLoA + offset, cfg.pool_base[k][31:0]);
      apb_write(PortBin, CarBinRegPoolBaseHiA + offset, {24'd0, cfg.pool_base[k][39:32]});
      apb_write(PortBin, CarBinRegPoolCapA + offset, 32'(cfg.pool_cap[k]));
    end
    bin_staged = cfg;
  endtask

  // Viewport equal to the grid, scissor and pattern, staged in both rasterizers
  typedef struct {
    bit sc_en;
    int sc_x0;
    int sc_y0;
    int sc_x1;
    int sc_y1;
    int sx[4];
    int sy[4];
  } car_sys_raster_t;

  function automatic car_sys_raster_t raster_default();
    car_sys_raster_t r;
    r.sc_en = 1'b0;
    r.sc_x0 = 0;
    r.sc_y0 = 0;
    r.sc_x1 = 0;
    r.sc_y1 = 0;
    r.sx = '{96, 224, 32, 160};
    r.sy = '{32, 96, 160, 224};
    return r;
  endfunction

  task automatic raster_stage_regs(int port, car_bin_cfg cfg, car_sys_raster_t r);
    apb_write(port, CarRegVpOrigin, {2'b00, 14'(cfg.y0), 2'b00, 14'(cfg.x0)});
    apb_write(port, CarRegVpSize, {1'b0, 15'(cfg.h), 1'b0, 15'(cfg.w)});
    apb_write(port, CarRegScCtrl, {31'd0, r.sc_en});
    apb_write(port, CarRegScMin, {1'b0, 15'(r.sc_y0), 1'b0, 15'(r.sc_x0)});
    apb_write(port, CarRegScMax, {1'b0, 15'(r.sc_y1), 1'b0, 15'(r.sc_x1)});
    apb_write(port, CarRegSample01, {8'(r.sy[1]), 8'(r.sx[1]), 8'(r.sy[0]), 8'(r.sx[0])});
    apb_write(port, CarRegSample23, {8'(r.sy[3]), 8'(r.sx[3]), 8'(r.sy[2]), 8'(r.sx[2])});
    apb_write(port, CarTbRegBinCtrl, {31'd0, port == PortTiled});
  endtask

  // MONITORS
  int unsigned prim_frame[int unsigned];   // frame of each primitive ID of the stimulus
  int unsigned prim_seq[int unsigned];     // submission order
  int unsigned seq_next;
  int unsigned im_tri_seen;

  // Immediate coverage per primitive and sample, and values per primitive and pixel
  typedef struct {
    logic [3:0]  samples;
    logic [31:0] b1;
    logic [31:0] b2;
    logic [31:0] depth;
  } car_sys_pixel_t;

  bit             imm_cov[bit [63:0]];
  car_sys_pixel_t imm_pix[bit [63:0]];
  int unsigned    tl_cov[bit [63:0]];

  typedef struct {
    int unsigned    prim;
    int             px;
    int             py;
    car_sys_pixel_t value;
  } car_sys_tiled_pixel_t;

  car_sys_tiled_pixel_t tl_pix[$];

  // Bin state at the tiled output
  bit          tl_bin_on;
  int          tl_bin_x0;
  int          tl_bin_y0;
  int          tl_bin_x1;
  int          tl_bin_y1;
  int          tl_bin_frame;
  longint      tl_bin_seq;
  int unsigned tl_bins_out;
  int unsigned tl_frame_ends_out;
  int unsigned tl_quads;
  int unsigned im_quads;
  int unsigned order_errors;
  int unsigned rect_errors;

  // Binner output seen at the tiled rasterizer's input
  int unsigned tl_bins_in;
  int unsigned tl_frame_ends_in;
  int unsigned bin_token_errors;
  int unsigned passes_seen;
  int unsigned bin_first_beats;

  function automatic bit [63:0] sample_key(int unsigned prim, int px, int py, int s);
    return {prim, py[14:0], px[14:0], s[1:0]};
  endfunction

  function automatic bit [63:0] pixel_key(int unsigned prim, int px, int py);
    return {2'b00, prim, py[14:0], px[14:0]};
  endfunction

  function automatic void bin_token_error(string message);
    bin_token_errors++;
    if (bin_token_errors <= 10) tb_fail(message);
  endfunction

  function automatic void bin_input_beat();
    if (bin_s_tuser[1]) frame_end_cycle[bin_s_frame] = cycle;
    if (!frame_cfg.exists(bin_s_frame)) begin
      frame_cfg[bin_s_frame] = bin_committed;
      bin_first_beats++;
    end
  endfunction

  // A token from the binner: a stored token has bit 7 clear, a bin token carries the rectangle
  // of its bin in the grid of its frame
  function automatic void tiled_input_token(logic [255:0] data);
    int frame = int'(data[111:96]);
    int index = int'(data[27:16]);
    int x0;
    int y0;
    int x1;
    int y1;
    if (!data[7]) return;
    if (data[6:0] != 0 || data[15:12] != 0 || data[31:28] != 0 || data[47] || data[63] || data[79] || data[95]
        || data[255:120] != 0) begin
      bin_token_error($sformatf("bin token with a nonzero reserved bit: %h", data));
    end
    if (data[11]) begin
      if (data[27:16] != 0 || data[94:32] != 0) bin_token_error($sformatf("frame-end token with a bin: %h", data));
      if (!data[9] || data[8] || data[10]) bin_token_error($sformatf("frame-end token flags %b", data[11:8]));
      if (frame != int'(tl_frame_ends_in % 65536)) begin
        bin_token_error($sformatf("frame-end token of frame %0d, expected %0d", frame, tl_frame_ends_in));
      end
      tl_frame_ends_in++;
      return;
    end
    tl_bins_in++;
    if (index == 0) passes_seen++;
    if (!frame_cfg.exists(frame)) begin
      bin_token_error($sformatf("bin token of frame %0d, which has not started", frame));
      return;
    end
    if (index >= frame_cfg[frame].bin_count()) begin
      bin_token_error($sformatf("bin token of frame %0d for bin %0d outside its grid", frame, index));
      return;
    end
    frame_cfg[frame].rect(index, x0, y0, x1, y1);
    if (int'(data[46:32]) != x0 || int'(data[62:48]) != y0 || int'(data[78:64]) != x1 || int'(data[94:80]) != y1) begin
      bin_token_error($sformatf("frame %0d bin %0d: rectangle [%0d, %0d) by [%0d, %0d), its grid gives [%0d, %0d) by [%0d, %0d)",
                                frame, index, data[46:32], data[78:64], data[62:48], data[94:80], x0, x1, y0, y1));
    end
  endfunction

  function automatic void imm_input_beat();
    int unsigned id;
    if (model_im.cnt_tri_in == im_tri_seen) return;
    im_tri_seen = model_im.cnt_tri_in;
    id = model_im.last_prim.prim_id;
    if (!prim_frame.exists(id) || prim_frame[id] != im_s_frame) begin
      tb_fail($sformatf("immediate mode numbered a triangle %0d, which the stimulus did not", id));
    end
  endfunction

  function automatic void imm_output_beat();
    car_sys_pixel_t value;
    int unsigned    id = im_m_tuser[77:46];
    logic [15:0]    mask = im_m_tuser[45:30];
    if (im_m_tuser[1:0] != CarBeatQuad) return;
    im_quads++;
    for (int p = 0; p < 4; p++) begin
      int px = 2 * int'(im_m_tuser[15:2]) + p % 2;
      int py = 2 * int'(im_m_tuser[29:16]) + p / 2;
      if (mask[4*p +: 4] == 0) continue;
      value.samples = mask[4*p +: 4];
      value.b1      = im_m_tdata[64*p +: 32];
      value.b2      = im_m_tdata[64*p+32 +: 32];
      value.depth   = im_m_tuser[79+32*p +: 32];
      imm_pix[pixel_key(id, px, py)] = value;
      for (int s = 0; s < 4; s++) if (value.samples[s]) imm_cov[sample_key(id, px, py, s)] = 1'b1;
    end
  endfunction

  function automatic void tiled_output_beat();
    car_sys_tiled_pixel_t entry;
    int unsigned          id = tl_m_tuser[77:46];
    logic [15:0]          mask = tl_m_tuser[45:30];
    case (tl_m_tuser[1:0])
      CarBeatToken: begin
        if (!tl_m_tdata[7]) return;
        if (tl_m_tdata[11]) begin
          tl_bin_on = 1'b0;
          tl_frame_ends_out++;
          return;
        end
        tl_bin_on    = 1'b1;
        tl_bin_x0    = int'(tl_m_tdata[46:32]);
        tl_bin_y0    = int'(tl_m_tdata[62:48]);
        tl_bin_x1    = int'(tl_m_tdata[78:64]);
        tl_bin_y1    = int'(tl_m_tdata[94:80]);
        tl_bin_frame = int'(tl_m_tdata[111:96]);
        tl_bin_seq   = -1;
        tl_bins_out++;
      end
      CarBeatQuad: begin
        tl_quads++;
        if (!prim_frame.exists(id)) begin
          tb_fail($sformatf("tiled quad of primitive %0d, which the stimulus never numbered", id));
          return;
        end
        if (!tl_bin_on) begin
          tb_fail($sformatf("tiled quad of primitive %0d outside any bin", id));
          return;
        end
        if (int'(prim_frame[id]) % 65536 != tl_bin_frame) begin
          tb_fail($sformatf("tiled quad of primitive %0d of frame %0d in a bin of frame %0d", id, prim_frame[id],
                            tl_bin_frame));
        end
        if (longint'(prim_seq[id]) < tl_bin_seq) begin
          order_errors++;
          if (order_errors <= 5) begin
            tb_fail($sformatf("bin [%0d, %0d) by [%0d, %0d): primitive %0d after a later primitive", tl_bin_x0,
                              tl_bin_x1, tl_bin_y0, tl_bin_y1, id));
          end
        end
        tl_bin_seq = prim_seq[id];
        for (int p = 0; p < 4; p++) begin
          int px = 2 * int'(tl_m_tuser[15:2]) + p % 2;
          int py = 2 * int'(tl_m_tuser[29:16]) + p / 2;
          if (mask[4*p +: 4] == 0) continue;
          if (px < tl_bin_x0 || px >= tl_bin_x1 || py < tl_bin_y0 || py >= tl_bin_y1) begin
            rect_errors++;
            if (rect_errors <= 5) begin
              tb_fail($sformatf("tiled pixel (%0d,%0d) of primitive %0d outside its bin [%0d, %0d) by [%0d, %0d)", px,
                                py, id, tl_bin_x0, tl_bin_x1, tl_bin_y0, tl_bin_y1));
            end
          end
          entry.prim          = id;
          entry.px            = px;
          entry.py            = py;
          entry.value.samples = mask[4*p +: 4];
          entry.value.b1      = tl_m_tdata[64*p +: 32];
          entry.value.b2      = tl_m_tdata[64*p+32 +: 32];
          entry.value.depth   = tl_m_tuser[79+32*p +: 32];
          tl_pix.push_back(entry);
          for (int s = 0; s < 4; s++) begin
            if (entry.value.samples[s]) begin
              bit [63:0] key = sample_key(id, px, py, s);
              if (tl_cov.exists(key)) tl_cov[key]++;
              else tl_cov[key] = 1;
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void apb_complete(int port);
    logic [11:0] addr = {paddr[port][11:2], 2'b00};
    if (!pwrite[port]) return;
    if (port == PortBin) begin
      if (addr == CarBinRegCommit && pstrb[port][0] && pwdata[port][0]) begin
        bin_committed = bin_staged;
        bin_commits++;
        bin_commit_cycle = cycle;
      end
      return;
    end
    if (addr == CarRegCommit) begin
      if (pstrb[port][0] && pwdata[port][0]) begin
        raster_commits[port]++;
        if (port == PortTiled) model_tl.commit(raster_set(port), raster_stage[port][CarTbRegBinCtrl][0]);
        else model_im.commit(raster_set(port), raster_stage[port][CarTbRegBinCtrl][0]);
      end
    end else if (raster_stage[port].exists(addr)) begin
      raster_stage[port][addr] = pwdata[port];
    end
  endfunction

  // Order at each edge: input beats to the models, then commits, then output beats
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cycle++;
      if (bin_s_tvalid && bin_s_tready === 1'b1) bin_input_beat();
      if (tl_s_tvalid === 1'b1 && tl_s_tready === 1'b1) begin
        model_tl.push_beat(tl_s_tdata, tl_s_tuser[0], tl_s_tlast);
        if (tl_s_tuser[0]) tiled_input_token(tl_s_tdata);
      end
      if (im_s_tvalid && im_s_tready === 1'b1) begin
        model_im.push_beat(im_s_tdata, im_s_tuser[0], im_s_tlast);
        imm_input_beat();
      end
      for (int p = 0; p < Ports; p++) if (psel[p] && penable[p] && pready[p] === 1'b1) apb_complete(p);
      if (tl_m_tvalid === 1'b1 && tl_m_tready) begin
        sb_tl.out_beat(tl_m_tdata, tl_m_tuser, tl_m_tlast);
        tiled_output_beat();
      end
      if (im_m_tvalid === 1'b1 && im_m_tready) begin
        sb_im.out_beat(im_m_tdata, im_m_tuser, im_m_tlast);
        imm_output_beat();
      end
      if ($isunknown({bin_s_tready, tl_s_tvalid, tl_m_tvalid, im_s_tready, im_m_tvalid})) tb_fail("stream handshake unknown");
      if (tl_s_tvalid === 1'b1 && $isunknown({tl_s_tdata, tl_s_tuser, tl_s_tlast})) tb_fail("binner output beat with unknown bits");
    end
  end

  // WATCHDOG
  longint watchdog_limit = 2_000_000;
  int     stall_limit = 50_000;
  int     stall_cycles;
  bit     finishing;

  function automatic bit any_handshake();
    return (bin_s_tvalid && bin_s_tready === 1'b1) || (tl_s_tvalid === 1'b1 && tl_s_tready === 1'b1)
        || (tl_m_tvalid === 1'b1 && tl_m_tready) || (im_s_tvalid && im_s_tready === 1'b1)
        || (im_m_tvalid === 1'b1 && im_m_tready) || (axi_awvalid === 1'b1 && axi_awready === 1'b1)
        || (axi_wvalid === 1'b1 && axi_wready === 1'b1) || (axi_arvalid === 1'b1 && axi_arready === 1'b1)
        || (axi_rvalid === 1'b1 && axi_rready === 1'b1) || (axi_bvalid === 1'b1 && axi_bready === 1'b1);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && !any_handshake()) stall_cycles++;
    else stall_cycles = 0;
    if (stall_cycles > stall_limit && (bin_q.size() > 0 || imm_q.size() > 0 || sb_tl.outstanding() > 0
                                       || sb_im.outstanding() > 0)) begin
      tb_fail($sformatf("watchdog: no handshake for %0d cycles, %0d and %0d beats queued, %0d and %0d packets outstanding",
                        stall_limit, bin_q.size(), imm_q.size(), sb_tl.outstanding(), sb_im.outstanding()));
      $fatal(1, "TEST FAILED %s (watchdog)", test_name);
    end
    if (cycle > watchdog_limit) begin
      tb_fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
      $fatal(1, "TEST FAILED %s (cycle limit)", test_name);
    end
  end

  // STIMULUS
  // Generators write into gen; flush_gen hands its beats to both queues under the current frame
  // and numbers the triangles as the specification does. The stimulus has no damaged packet.
  int unsigned stim_counter;
  int unsigned stim_beats;

  task automatic flush_gen();
    car_sys_beat_t beat;
    foreach (gen.beats[n]) begin
      if (gen.beats[n].token) begin
        stim_counter = gen.beats[n].data[63:32];
        stim_beats   = 0;
      end else begin
        stim_beats++;
      end
      if (!gen.beats[n].token && stim_beats == 3) begin
        if (prim_frame.exists(stim_counter)) tb_fail($sformatf("stimulus uses primitive ID %0d twice", stim_counter));
        prim_frame[stim_counter] = frame_now;
        prim_seq[stim_counter]   = seq_next;
        seq_next++;
        stim_counter++;
        stim_beats = 0;
      end
      beat.data      = gen.beats[n].data;
      beat.token     = gen.beats[n].token;
      beat.last      = gen.beats[n].last;
      beat.frame_end = 1'b0;
      beat.hold      = 1'b0;
      beat.frame     = frame_now;
      bin_q.push_back(beat);
      imm_q.push_back(beat);
    end
    gen.beats.delete();
    id_next += gen.triangles;
    gen.triangles = 0;
  endtask

  // A token whose ID base leaves gap unused IDs. Bit 7 is random: the binner clears it, and
  // immediate mode ignores it.
  task automatic sys_token(car_tb_draw_t draw, int gap = 0);
    flush_gen();
    draw.prim_base = id_next + 32'(gap);
    id_next = draw.prim_base;
    gen.token(draw);
    flush_gen();
  endtask

  task automatic end_frame(bit hold = 1'b0);
    car_sys_beat_t beat;
    flush_gen();
    beat.data      = rng.bits256();
    beat.token     = rng.chance(50);
    beat.last      = rng.chance(50);
    beat.frame_end = 1'b1;
    beat.hold      = 1'b0;
    beat.frame     = frame_now;
    bin_q.push_back(beat);
    if (hold) begin
      beat.hold = 1'b1;
      bin_q.push_back(beat);
      imm_q.push_back(beat);
    end
    frame_now++;
    frames_sent++;
  endtask

  task automatic wait_bin_idle(output longint idle_cycle);
    logic [31:0] status;
    do apb_read(PortBin, CarBinRegStatus, status); while (status[0] !== 1'b0);
    idle_cycle = cycle;
  endtask

  car_bin_cfg    cfg_now;
  car_sys_raster_t raster_now;
  bit              scissor_used;   // the binner's culling then differs from immediate mode's

  // Rasterizer registers changed between two frames. Both rasterizers stage at once; the
  // immediate one commits when its input reaches the hold, the tiled one as soon as a read of
  // the binner's STATUS shows busy low.
  longint busy_fall_cycle;
  longint tiled_commit_cycle;

  task automatic raster_change(car_bin_cfg cfg, car_sys_raster_t r);
    cfg_now    = cfg;
    raster_now = r;
    if (r.sc_en) scissor_used = 1'b1;
    fork
      raster_stage_regs(PortTiled, cfg, r);
      raster_stage_regs(PortImm, cfg, r);
    join
    while (!(bin_at_hold() && imm_at_hold())) @(posedge clk_i);
    apb_write(PortImm, CarRegCommit, 32'h1);
    wait_bin_idle(busy_fall_cycle);
    apb_write(PortTiled, CarRegCommit, 32'h1);
    tiled_commit_cycle = cycle;
    $display("SYS: rasterizer commit %0d cycles after the STATUS read that showed the binner idle",
             tiled_commit_cycle - busy_fall_cycle);
    void'(bin_q.pop_front());
    void'(imm_q.pop_front());
  endtask

  // Default setup: the binner's grid and both viewports equal, the tiled rasterizer's bin
  // tokens enabled

  task automatic setup(car_bin_cfg cfg, car_sys_raster_t r);
    cfg_now    = cfg;
    raster_now = r;
    if (r.sc_en) scissor_used = 1'b1;
    fork
      bin_configure(cfg);
      begin
        raster_stage_regs(PortTiled, cfg, r);
        apb_write(PortTiled, CarRegCommit, 32'h1);
      end
      begin
        raster_stage_regs(PortImm, cfg, r);
        apb_write(PortImm, CarRegCommit, 32'h1);
      end
    join
  endtask

  // END OF TEST
  task automatic drain_all();
    longint idle;
    while (bin_q.size() > 0 || imm_q.size() > 0 || bin_s_tvalid || im_s_tvalid) @(posedge clk_i);
    wait_bin_idle(idle);
    while (sb_tl.outstanding() > 0 || sb_im.outstanding() > 0) @(posedge clk_i);
    repeat (200) @(posedge clk_i);
  endtask

  task automatic check_raster_regs(int port, car_ref_model model, string name);
    logic [31:0] value;
    apb_read(port, CarRegCntTokens, value);
    if (value != model.cnt_tokens) tb_fail($sformatf("%s CNT_TOKENS %0d, model %0d", name, value, model.cnt_tokens));
    apb_read(port, CarRegCntQuads, value);
    if (value != model.cnt_quads) tb_fail($sformatf("%s CNT_QUADS %0d, model %0d", name, value, model.cnt_quads));
    apb_read(port, CarRegCntCulled, value);
    if (value != model.cnt_culled) tb_fail($sformatf("%s CNT_CULLED %0d, model %0d", name, value, model.cnt_culled));
    apb_read(port, CarRegErr, value);
    if (value[2:0] != model.err) tb_fail($sformatf("%s ERR %03b, model %03b", name, value[2:0], model.err));
    apb_read(port, CarRegStatus, value);
    if (value != 0) tb_fail($sformatf("%s STATUS 0x%0h when idle", name, value));
  endtask

  // Tiled against immediate: coverage per primitive and sample, and values per pixel
  task automatic compare_modes();
    int unsigned missing = 0;
    int unsigned repeated = 0;
    int unsigned extra = 0;
    int unsigned value_errors = 0;
    int unsigned pixels = 0;
    foreach (imm_cov[key]) begin
      if (!tl_cov.exists(key)) begin
        missing++;
        if (missing <= 5) begin
          tb_fail($sformatf("primitive %0d sample %0d of pixel (%0d,%0d) covered in immediate mode, not in tiled mode",
                            key[63:32], key[1:0], key[16:2], key[31:17]));
        end
      end else if (tl_cov[key] != 1) begin
        repeated++;
        if (repeated <= 5) begin
          tb_fail($sformatf("primitive %0d sample %0d of pixel (%0d,%0d) covered %0d times in tiled mode", key[63:32],
                            key[1:0], key[16:2], key[31:17], tl_cov[key]));
        end
      end
    end
    foreach (tl_cov[key]) begin
      if (!imm_cov.exists(key)) begin
        extra++;
        if (extra <= 5) begin
          tb_fail($sformatf("primitive %0d sample %0d of pixel (%0d,%0d) covered in tiled mode only", key[63:32],
                            key[1:0], key[16:2], key[31:17]));
        end
      end
    end
    foreach (tl_pix[n]) begin
      bit [63:0]      key = pixel_key(tl_pix[n].prim, tl_pix[n].px, tl_pix[n].py);
      car_sys_pixel_t want;
      car_sys_pixel_t got = tl_pix[n].value;
      pixels++;
      if (!imm_pix.exists(key)) continue;
      want = imm_pix[key];
      if (got.b1 !== want.b1 || got.b2 !== want.b2 || got.depth !== want.depth || got.samples !== want.samples) begin
        value_errors++;
        if (value_errors <= 5) begin
          tb_fail($sformatf("primitive %0d pixel (%0d,%0d): tiled mask %b b1 %h b2 %h depth %h, immediate %b %h %h %h",
                            tl_pix[n].prim, tl_pix[n].px, tl_pix[n].py, got.samples, got.b1, got.b2, got.depth,
                            want.samples, want.b1, want.b2, want.depth));
        end
      end
    end
    $display("SYS-STAT samples immediate=%0d tiled=%0d missing=%0d repeated=%0d extra=%0d", imm_cov.size(), tl_cov.size(),
             missing, repeated, extra);
    $display("SYS-STAT pixels tiled=%0d value_errors=%0d order_errors=%0d rect_errors=%0d", pixels, value_errors,
             order_errors, rect_errors);
    $display("SYS-STAT bins in=%0d out=%0d passes=%0d frame_ends in=%0d out=%0d frames=%0d quads tiled=%0d immediate=%0d",
             tl_bins_in, tl_bins_out, passes_seen, tl_frame_ends_in, tl_frame_ends_out, frames_sent, tl_quads, im_quads);
    if (imm_cov.size() == 0) tb_fail("no sample covered in immediate mode");
  endtask

  task automatic finish_test();
    logic [31:0] value;
    int unsigned failures;
    drain_all();
    finishing = 1'b1;
    check_raster_regs(PortTiled, model_tl, "tiled");
    check_raster_regs(PortImm, model_im, "immediate");
    apb_read(PortBin, CarBinRegErr, value);
    if (value != {29'd0, model_im.err}) tb_fail($sformatf("binner ERR 0x%02h, immediate model 0x%02h", value, model_im.err));
    if (!scissor_used) begin
      apb_read(PortBin, CarBinRegCntTriIn, value);
      if (value != model_im.cnt_tri_in) tb_fail($sformatf("binner CNT_TRI_IN %0d, immediate model %0d", value, model_im.cnt_tri_in));
      apb_read(PortBin, CarBinRegCntCulled, value);
      if (value != model_im.cnt_culled) tb_fail($sformatf("binner CNT_CULLED %0d, immediate model %0d", value, model_im.cnt_culled));
      apb_read(PortBin, CarBinRegCntReject, value);
      if (value != model_im.cnt_rejected) tb_fail($sformatf("binner CNT_REJECTED %0d, immediate model %0d", value, model_im.cnt_rejected));
    end
    apb_read(PortBin, CarBinRegCntFrames, value);
    if (value != frames_sent) tb_fail($sformatf("binner CNT_FRAMES %0d, %0d frames sent", value, frames_sent));
    apb_read(PortBin, CarBinRegStatus, value);
    if (value[0] !== 1'b0 || value[1] !== 1'b0) tb_fail($sformatf("binner STATUS 0x%0h at the end", value));
    if (tl_frame_ends_out != frames_sent) tb_fail($sformatf("%0d frame-end tokens for %0d frames", tl_frame_ends_out, frames_sent));
    if (bin_first_beats != frames_sent) tb_fail($sformatf("%0d frames started for %0d sent", bin_first_beats, frames_sent));
    compare_modes();
    $display("SYS: tiled rasterizer");
    failures = sb_tl.final_check();
    $display("SYS: immediate rasterizer");
    failures += sb_im.final_check();
    if (failures != 0) tb_fail($sformatf("scoreboards: %0d tiled and %0d immediate errors", sb_tl.errors, sb_im.errors));
    $display("TB-STAT test=%s cycles=%0d frames=%0d", test_name, cycle, frames_sent);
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

  `include "car_sys_tests.svh"

  // TEST SELECTION
  int mem_mode;   // memory timing: 0 fixed, 1 random, 2 bursty, 3 100-cycle reads

  initial begin
    int unsigned seed;
    read_test_args("sys_smoke", test_name, seed, scale_pct);
    if (!$value$plusargs("MEM=%d", mem_mode)) mem_mode = 1;
    memory.set_mode(mem_mode, 64'(seed) + 64'd77);

    // The memory model's pass and region checks need the binner's reference model, which the
    // binner's own testbench runs; here the memory only stores and answers.
    memory.check_enable = 1'b0;
    watchdog_limit = 200_000 + 20_000 * longint'(scale_pct);
    $display("TB: test %s seed %0d scale %0d%% memory mode %0d", test_name, seed, scale_pct, mem_mode);
    for (int p = 1; p < Ports; p++) raster_stage_reset(p);
    #0.4;
    rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    case (test_name)
      "sys_smoke":         test_sys_smoke();
      "sys_mesh":          test_sys_mesh();
      "sys_slivers":       test_sys_slivers();
      "sys_large":         test_sys_large();
      "sys_modes":         test_sys_modes();
      "sys_id_gaps":       test_sys_id_gaps();
      "sys_frames":        test_sys_frames();
      "sys_overflow":      test_sys_overflow();
      "sys_reg_change":    test_sys_reg_change();
      "sys_config_commit": test_sys_config_commit();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
