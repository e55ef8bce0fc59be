`timescale 1ns / 1ps

module car_tex_tb;

  import car_tb_common_pkg::*;
  import car_tex_ref_pkg::*;
  import car_tex_tb_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] RegId           = 12'h000;
  localparam logic [11:0] RegStatus       = 12'h004;
  localparam logic [11:0] RegCtrl         = 12'h008;
  localparam logic [11:0] RegSlotOk       = 12'h00c;
  localparam logic [11:0] RegDescErr      = 12'h010;
  localparam logic [11:0] RegErr          = 12'h014;
  localparam logic [11:0] RegIrqEn        = 12'h018;
  localparam logic [11:0] RegCntRequests  = 12'h040;
  localparam logic [11:0] RegCntProbes    = 12'h044;
  localparam logic [11:0] RegCntLookups   = 12'h048;
  localparam logic [11:0] RegCntMisses    = 12'h04c;
  localparam logic [11:0] RegCntFillBeats = 12'h050;
  localparam logic [11:0] RegCntStallSet  = 12'h054;
  localparam logic [11:0] RegCntMalformed = 12'h058;
  localparam logic [11:0] RegCntInvalid   = 12'h05c;
  localparam logic [11:0] RegCntMemErrors = 12'h060;
  localparam logic [11:0] RegDesc         = 12'h100;
  localparam logic [31:0] IdValue         = 32'h4341_5401;

  // DUT SIGNALS
  logic         clk_i = 1'b0;
  logic         rst_ni = 1'b1;
  logic         s_axis_tvalid_i = 1'b0;
  logic         s_axis_tready_o;
  logic [255:0] s_axis_tdata_i = '0;
  logic [104:0] s_axis_tuser_i = '0;
  logic         s_axis_tlast_i = 1'b0;
  logic         m_axis_tvalid_o;
  logic         m_axis_tready_i = 1'b0;
  logic [255:0] m_axis_tdata_o;
  logic [25:0]  m_axis_tuser_o;
  logic         m_axis_tlast_o;
  logic         arvalid;
  logic         arready;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         rvalid;
  logic         rready;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         psel_i = 1'b0;
  logic         penable_i = 1'b0;
  logic         pwrite_i = 1'b0;
  logic [11:0]  paddr_i = '0;
  logic [31:0]  pwdata_i = '0;
  logic [3:0]   pstrb_i = '0;
  logic [2:0]   pprot_i = '0;
  logic [31:0]  prdata_o;
  logic         pready_o;
  logic         pslverr_o;
  logic         irq_o;

  always #1.25 clk_i = ~clk_i;

  car_tex_top dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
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
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o)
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

  // COMPONENTS
  car_tex_ref_model model;
  car_tex_shader    shader;
  car_tex_alloc     alloc;
  string            test_name;
  int unsigned      scale_pct = 100;
  longint           cycle;

  initial begin
    model  = new();
    shader = new();
    alloc  = new();
    mem.store = model.mem;
  end

  longint      last_accept_cycle;
  longint      last_apb_cycle;

  // Input hold of a maintenance sequence: from the end of the CTRL access no packet may start
  // until the sequence ends, which is never before every earlier request has been answered
  bit          hold_due;
  longint      hold_from;
  int unsigned hold_breaks;

  // APB REGISTER MODEL
  logic [3:0]  irq_en_q;
  bit   [3:0]  err_clear_seen;      // bits cleared by the test since the last reset
  int unsigned mem_fail_at_clear;   // failed bursts at the last clear of ERR bit 3
  int unsigned apb_accesses;
  int unsigned commits_written;
  int unsigned invalidates_written;

  function automatic bit reg_mapped(logic [11:0] addr);
    if (addr >= RegDesc && addr <= 12'h1fc) return 1'b1;
    if (addr >= RegCntRequests && addr <= RegCntMemErrors) return 1'b1;
    return addr <= RegIrqEn;
  endfunction

  function automatic bit reg_read_only(logic [11:0] addr);
    return addr inside {RegId, RegStatus, RegSlotOk, RegDescErr} || (addr >= RegCntRequests && addr <= RegCntMemErrors);
  endfunction

  function automatic bit [3:0] err_expected();
    return {mem.failed_bursts > mem_fail_at_clear, model.err_desc, model.err_invalid, model.err_malformed};
  endfunction

  // Staging, commit, error clear and the checks of every access that does not depend on timing
  function automatic void apb_complete();
    logic [11:0] addr = {paddr_i[11:2], 2'b00};
    bit          error_expected = !reg_mapped(addr) || (pwrite_i && reg_read_only(addr));
    int          slot = (int'(addr) - int'(RegDesc)) / 32;
    int          word = ((int'(addr) - int'(RegDesc)) % 32) / 4;
    logic [31:0] expected;
    bit          known = 1'b1;
    logic [3:0]  clear;

    apb_accesses++;
    last_apb_cycle = cycle;
    if (pslverr_o !== error_expected) begin
      tex_fail($sformatf("APB %s 0x%03h: pslverr %b, expected %b", pwrite_i ? "write" : "read", paddr_i, pslverr_o,
                         error_expected));
    end
    if (!pwrite_i) begin
      if (!reg_mapped(addr)) expected = '0;
      else if (addr >= RegDesc) expected = model.staged[slot][word];
      else if (addr == RegId) expected = IdValue;
      else if (addr == RegCtrl) expected = '0;
      else if (addr == RegIrqEn) expected = {28'd0, irq_en_q};
      else known = 1'b0;
      if (known && prdata_o !== expected) begin
        tex_fail($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h", paddr_i, prdata_o, expected));
      end
      if (!known && $isunknown(prdata_o)) tex_fail($sformatf("APB read 0x%03h: unknown bits", paddr_i));
      return;
    end
    if (error_expected) return;
    if (addr >= RegDesc) begin
      model.stage_write(slot, word, pwdata_i, pstrb_i);
    end else if (addr == RegIrqEn) begin
      irq_en_q = 4'(merge({28'd0, irq_en_q}, pwdata_i, pstrb_i));
    end else if (addr == RegErr) begin
      clear = 4'(merge(32'h0, pwdata_i, pstrb_i));
      model.clear_err(clear[2:0]);
      if (clear[3]) mem_fail_at_clear = mem.failed_bursts;
      err_clear_seen |= clear;
    end else if (addr == RegCtrl && pstrb_i[0] && (pwdata_i[0] || pwdata_i[1])) begin
      if (!hold_due) hold_from = cycle;
      hold_due = 1'b1;
      if (pwdata_i[0]) begin
        void'(model.commit());
        commits_written++;
      end else begin
        model.invalidate();
        invalidates_written++;
      end
      live_sets_update();
    end
  endfunction

  localparam bit ApbRandomLowAddr = 1'b1;   // any byte offset in paddr[1:0]
  `include "car_tb_apb.svh"

  // REQUEST DRIVER
  int drv_mode;          // 0 back to back, 1 random gaps, 2 bursts
  int drv_gap_pct = 30;

  car_tb_axis_driver #(.UserW(105)) in_drv (
    .rst_ni   (rst_ni),
    .tready_i (s_axis_tready_o),
    .tvalid   (s_axis_tvalid_i),
    .tdata    (s_axis_tdata_i),
    .tuser    (s_axis_tuser_i),
    .tlast    (s_axis_tlast_i)
  );

  bit drv_direct;        // the reset test drives the stream itself

  always @(posedge clk_i) begin
    car_tex_beat_t beat;
    bit            send_now;
    send_now = 1'b0;
    if (drv_direct) begin
    end else if (rst_ni !== 1'b1) begin
      s_axis_tvalid_i <= 1'b0;
    end else begin
      in_drv.poll(drv_mode, drv_gap_pct, shader.beats.size() > 0, send_now);
    end
    if (send_now) begin
      beat = shader.beats.pop_front();
      in_drv.send(beat.data, beat.user, beat.last);
    end
  end

  // RESPONSE SINK
  int          sink_mode;       // 0 always ready, 1 random, 2 bursty, 3 long stalls
  int          sink_ready_pct = 60;
  bit          sink_hold;
  car_tb_pacer sink_pacer = new();

  always @(posedge clk_i) begin
    if (sink_hold) m_axis_tready_i <= 1'b0;
    else begin
      case (sink_mode)
        1: m_axis_tready_i <= rng.chance(sink_ready_pct);
        2: m_axis_tready_i <= sink_pacer.burst(1, 60, 1, 80);
        3: m_axis_tready_i <= sink_pacer.burst(200, 2000, 10, 200);
        default: m_axis_tready_i <= 1'b1;
      endcase
    end
  end

  // SCOREBOARD
  car_tex_ref_req  pkt;              // packet being accepted
  car_tex_ref_set  pkt_set;
  longint          pkt_first_cycle;
  car_tex_expect   expect_q[$];
  int unsigned     req_index;
  int unsigned     rsp_count;
  int unsigned     mismatches;
  int unsigned     maybe_seen;       // pixels whose memory error bit depended on timing
  int unsigned     maybe_err_taken;  // of those, pixels that got the bit
  int unsigned     err_pixels;       // pixels with a memory error bit
  int unsigned     late_err_taken;   // of those, pixels allowed by a fault planted in flight
  car_tex_expect   done_q[$];        // answered requests, kept for the timed tests
  bit              keep_done;
  int              set_refs[int];
  car_tex_ref_set  set_by_serial[int];

  // Sets that a read may belong to: the committed one and those of unanswered requests
  function automatic void live_sets_update();
    mem.live_sets.delete();
    mem.live_sets.push_back(model.committed);
    foreach (set_refs[serial]) begin
      if (set_refs[serial] > 0 && serial != model.committed.serial) mem.live_sets.push_back(set_by_serial[serial]);
    end
  endfunction

  function automatic void accept_beat();
    last_accept_cycle = cycle;
    if (pkt == null && hold_due && cycle > hold_from && expect_q.size() > 0) begin
      hold_breaks++;
      if (hold_breaks <= 12) begin
        tex_fail($sformatf("a packet started at cycle %0d, %0d cycles after the CTRL write that holds the input, with %0d requests unanswered",
                           cycle, cycle - hold_from, expect_q.size()));
      end
    end
    if (pkt == null) begin
      pkt             = new();
      pkt.user        = s_axis_tuser_i;
      pkt_set         = model.committed;
      pkt_first_cycle = cycle;
    end
    pkt.beats.push_back(s_axis_tdata_i);
    if (s_axis_tlast_i) begin
      car_tex_expect e = new();
      e.req         = pkt;
      e.set         = pkt_set;
      e.rsp         = model.respond(pkt, pkt_set);
      e.index       = req_index++;
      e.first_cycle = pkt_first_cycle;
      e.last_cycle  = cycle;
      foreach (e.rsp.reads[addr]) begin
        if (mem.needed.exists(addr)) mem.needed[addr]++;
        else mem.needed[addr] = 1;
      end
      if (set_refs.exists(pkt_set.serial)) set_refs[pkt_set.serial]++;
      else set_refs[pkt_set.serial] = 1;
      set_by_serial[pkt_set.serial] = pkt_set;
      expect_q.push_back(e);
      live_sets_update();
      cover_response(e);
      pkt = null;
    end
  endfunction

  function automatic string pixel_text(car_tex_ref_pixel px);
    string text;
    if (!px.active) return "inactive";
    text = $sformatf("u 0x%08h v 0x%08h d 0x%08h 0x%08h 0x%08h 0x%08h Q %0d %0d N %0d R %0d LOD %0d %s levels %0d",
                     px.u, px.v, px.dudx, px.dvdx, px.dudy, px.dvdy, px.qx, px.qy, px.probes_n, px.raw_lod, px.lod,
                     px.linear ? "linear" : "nearest", px.level_count);
    foreach (px.probe[i]) begin
      if (i >= 4) break;
      text = {text, $sformatf("\n      probe %0d level %0d weight %0d P (%0d, %0d) x %0d %0d y %0d %0d a %0d b %0d passes %0d",
                              i, px.probe[i].level, px.probe[i].weight, px.probe[i].pos_x, px.probe[i].pos_y,
                              px.probe[i].x[0], px.probe[i].x[1], px.probe[i].y[0], px.probe[i].y[1],
                              px.probe[i].frac_x, px.probe[i].frac_y, px.probe[i].passes)};
    end
    return text;
  endfunction

  function automatic void response_beat();
    car_tex_expect e;
    logic [255:0]  want_data;
    logic [25:0]   want_user;
    rsp_count++;
    if (expect_q.size() == 0) begin
      tex_fail($sformatf("response %0d (tuser 0x%07h) without a request", rsp_count, m_axis_tuser_o));
      mismatches++;
      return;
    end
    e         = expect_q.pop_front();
    want_data = e.rsp.data;
    want_user = e.rsp.user;
    for (int p = 0; p < 4; p++) begin
      if (e.rsp.maybe_err[p]) begin
        maybe_seen++;
        if (m_axis_tuser_o[20 + p] === 1'b1) begin
          want_user[20 + p]       = 1'b1;
          want_data[64*p +: 64] = '0;
          maybe_err_taken++;
        end
      end
      if (m_axis_tuser_o[20 + p] === 1'b1) begin
        err_pixels++;
        if (e.maybe_late[p]) late_err_taken++;
      end
    end
    if (m_axis_tlast_o !== 1'b1) tex_fail("m_axis_tlast_o low with a response");
    if (m_axis_tdata_o !== want_data || m_axis_tuser_o !== want_user) begin
      mismatches++;
      if (mismatches <= 12) begin
        string text = $sformatf({"request %0d (mode %0d slot %0d, %0d beats, set %0d) response:\n",
                                 "    tuser 0x%07h, expected 0x%07h\n"}, e.index, e.req.mode(), e.req.slot(),
                                e.req.beats.size(), e.set.serial, m_axis_tuser_o, want_user);
        if (e.rsp.desc != null) text = {text, "    ", e.rsp.desc.describe(), "\n"};
        for (int p = 0; p < 4; p++) begin
          if (m_axis_tdata_o[64*p +: 64] !== want_data[64*p +: 64] || m_axis_tuser_o[20 + p] !== want_user[20 + p]) begin
            text = {text, $sformatf("    pixel %0d: RGBA %04h %04h %04h %04h, expected %04h %04h %04h %04h\n      %s\n", p,
                                    m_axis_tdata_o[64*p +: 16], m_axis_tdata_o[64*p+16 +: 16],
                                    m_axis_tdata_o[64*p+32 +: 16], m_axis_tdata_o[64*p+48 +: 16],
                                    want_data[64*p +: 16], want_data[64*p+16 +: 16], want_data[64*p+32 +: 16],
                                    want_data[64*p+48 +: 16], pixel_text(e.rsp.pixel[p]))};
          end
        end
        tex_fail(text);
      end
    end
    foreach (e.rsp.reads[addr]) if (mem.needed.exists(addr)) mem.needed[addr]--;
    set_refs[e.set.serial]--;
    live_sets_update();
    e.rsp_cycle = cycle;
    if (keep_done) done_q.push_back(e);
  endfunction

  // MONITORS
  longint reset_rise_cycle = -100;
  longint last_activity;
  bit     cycle1_tready;      // tready or pready seen high in cycle 1
  car_tb_stream_hold #(256, 26) out_hold = new();

  always @(posedge clk_i) begin
    string hold_message;
    if (rst_ni === 1'b1) begin
      cycle++;
      if (s_axis_tvalid_i && s_axis_tready_o === 1'b1) begin
        accept_beat();
        last_activity = cycle;
      end
      if (psel_i && penable_i && pready_o === 1'b1) begin
        apb_complete();
        last_activity = cycle;
      end

      // First cycles after reset
      if (cycle == reset_rise_cycle + 1 && (pready_o !== 1'b0 || s_axis_tready_o !== 1'b0)) begin
        tex_fail($sformatf("cycle 1 after reset: pready_o %b, s_axis_tready_o %b", pready_o, s_axis_tready_o));
      end
      if (cycle >= reset_rise_cycle + 2 && psel_i && penable_i && pready_o !== 1'b1) begin
        tex_fail("APB wait state after cycle 1");
      end

      if ($isunknown({m_axis_tvalid_o, s_axis_tready_o, irq_o, arvalid, rready, pready_o})) begin
        tex_fail("handshake output unknown");
      end
      if (psel_i && penable_i && $isunknown({pready_o, pslverr_o})) tex_fail("APB response unknown");
      if (m_axis_tvalid_o === 1'b1 && $isunknown({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})) begin
        tex_fail("response with unknown bits");
      end
      if (arvalid === 1'b1 && $isunknown({araddr, arlen, arsize, arburst})) tex_fail("read address with unknown bits");
      hold_message = out_hold.step(m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o);
      if (hold_message != "") tex_fail(hold_message);

      if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i) begin
        response_beat();
        last_activity = cycle;
      end
      if ((arvalid && arready) || (rvalid && rready)) last_activity = cycle;
      if (hold_due && cycle > hold_from && expect_q.size() == 0 && pkt == null) hold_due = 1'b0;
    end else if (rst_ni === 1'b0) begin
      out_hold.clear();
      if (s_axis_tready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || pready_o !== 1'b0 || irq_o !== 1'b0 ||
          arvalid !== 1'b0 || rready !== 1'b0) begin
        tex_fail("an output that must be low in reset is not");
      end
    end
  end

  // A reset discards every request in flight, here and in the memory model
  always @(negedge rst_ni) begin
    model.reset();
    model.mem.lines_invalidated();
    out_hold.clear();
    expect_q.delete();
    set_refs.delete();
    set_by_serial.delete();
    pkt                = null;
    hold_due           = 1'b0;
    irq_en_q           = '0;
    err_clear_seen     = '0;
    mem_fail_at_clear  = 0;
    live_sets_update();
  end

  always @(posedge rst_ni) reset_rise_cycle = cycle;

  // WATCHDOG
  longint watchdog_limit = 3_000_000;
  int     stall_limit = 30_000;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && work_pending() && cycle - last_activity > stall_limit) begin
      tex_fail($sformatf("watchdog: no handshake for %0d cycles, %0d beats unsent, %0d responses due", stall_limit,
                         shader.beats.size(), expect_q.size()));
      report();
      $fatal(1, "TEST FAILED %s (watchdog)", test_name);
    end
    if (cycle > watchdog_limit) begin
      tex_fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
      report();
      $fatal(1, "TEST FAILED %s (cycle limit)", test_name);
    end
  end

  function automatic bit work_pending();
    return shader.beats.size() > 0 || expect_q.size() > 0 || pkt != null || !mem.idle();
  endfunction

  // COMMON TEST STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset(int cycles = 8);
    #0.4;
    if (cycle > 0) $display("TB: reset at %0t for %0d cycles, after cycle %0d", $time, cycles, cycle);
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  // Every beat sent and answered, no read outstanding, and STATUS idle
  task automatic drain(longint limit = 1_000_000);
    longint      start = cycle;
    logic [31:0] status;
    while (work_pending() && cycle - start < limit) @(posedge clk_i);
    if (work_pending()) begin
      tex_fail($sformatf("drain: %0d beats unsent, %0d responses due after %0d cycles", shader.beats.size(),
                         expect_q.size(), limit));
      return;
    end
    do begin
      wait_cycles(10);
      apb_read(RegStatus, status);
    end while (status[1:0] != 0 && cycle - start < limit);
    if (status[1:0] != 0) tex_fail($sformatf("STATUS 0x%08h never went idle", status));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expected) tex_fail($sformatf("%s reads 0x%08h (%0d), expected 0x%08h (%0d)", name, value, value,
                                               expected, expected));
  endtask

  // Registers against the model once the unit is idle
  task automatic check_registers();
    logic [31:0] misses;
    logic [31:0] stalls;
    wait_cycles(70);
    check_reg(RegCntRequests, 32'(model.cnt_requests), "CNT_REQUESTS");
    check_reg(RegCntProbes, 32'(model.cnt_probes), "CNT_PROBES");
    check_reg(RegCntLookups, 32'(model.cnt_lookups), "CNT_LOOKUPS");
    check_reg(RegCntMalformed, 32'(model.cnt_malformed), "CNT_MALFORMED");
    check_reg(RegCntInvalid, 32'(model.cnt_invalid), "CNT_INVALID");
    check_reg(RegCntFillBeats, mem.beats, "CNT_FILL_BEATS");
    check_reg(RegCntMemErrors, mem.failed_bursts, "CNT_MEM_ERRORS");
    apb_read(RegCntMisses, misses);
    if (misses != mem.bursts) tex_fail($sformatf("CNT_MISSES %0d, reads seen %0d", misses, mem.bursts));
    if (misses < mem.reads_by_addr.size()) tex_fail($sformatf("CNT_MISSES %0d below the %0d blocks read", misses,
                                                              mem.reads_by_addr.size()));
    apb_read(RegCntStallSet, stalls);
    check_reg(RegSlotOk, {24'd0, model.committed.valid}, "SLOT_OK");
    check_reg(RegDescErr, {24'd0, model.committed.desc_err}, "DESC_ERR");
    check_reg(RegErr, {28'd0, err_expected()}, "ERR");
    check_reg(RegStatus, 32'h0, "STATUS");
    check_reg(RegId, IdValue, "ID");
    check_reg(RegIrqEn, {28'd0, irq_en_q}, "IRQ_EN");
    @(posedge clk_i);
    if (irq_o !== |(err_expected() & irq_en_q)) begin
      tex_fail($sformatf("irq_o %b with ERR %04b and IRQ_EN %04b", irq_o, err_expected(), irq_en_q));
    end
    $display("TB: CNT_MISSES %0d CNT_STALL_SET %0d", misses, stalls);
  endtask

  function automatic void report();
    $display("TB-STAT test=%s cycles=%0d requests=%0d responses=%0d mismatches=%0d probes=%0d lookups=%0d malformed=%0d invalid=%0d err_pixels=%0d timing_dependent=%0d/%0d planted_in_flight=%0d commits=%0d invalidates=%0d once_fired=%0d mem_errors=%0d",
             test_name, cycle, req_index, rsp_count, mismatches, model.cnt_probes, model.cnt_lookups,
             model.cnt_malformed, model.cnt_invalid, err_pixels, maybe_err_taken, maybe_seen, late_err_taken,
             commits_written,
             invalidates_written, model.mem.once_fired, mem.errors);
    mem.report();
  endfunction

  task automatic finish_test();
    drain();
    check_registers();
    if (m_axis_tvalid_o === 1'b1) tex_fail("response pending after the drain");
    if (expect_q.size() != 0) tex_fail($sformatf("%0d requests never answered", expect_q.size()));
    if (req_index == 0) tex_fail("the test sent no request");
    check_goal();
    report();
    if (tex_errors == 0 && mem.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d testbench errors, %0d memory errors", test_name, tex_errors, mem.errors);
    end
  endtask

  function automatic int scaled(int count);
    return scale_count(count, scale_pct);
  endfunction

  `include "car_tex_tb_tests.svh"
  `include "car_tex_tb_accuracy.svh"
  `include "car_tex_tb_perf.svh"

  // TEST SELECTION
  initial begin
    int unsigned seed;
    int          mem_mode;
    read_test_args("smoke", test_name, seed, scale_pct);
    mem_mode = rng.range(0, 3);
    void'($value$plusargs("MEM=%d", mem_mode));
    mem.set_mode(mem_mode, 64'(seed) + 64'd91);
    model.mem.fill_seed = 64'(seed) * 64'hff51_afd7_ed55_8ccd + 64'd7;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 1_000_000 + 20_000 * longint'(scale_pct);
    drv_mode  = rng.range(0, 2);
    sink_mode = rng.range(0, 2);
    void'($value$plusargs("SINK=%d", sink_mode));
    void'($value$plusargs("DRIVER=%d", drv_mode));
    $display("TB: test %s seed %0d scale %0d%% memory %0d driver %0d sink %0d", test_name, seed, scale_pct, mem_mode,
             drv_mode, sink_mode);
    do_reset();
    run_test(test_name);
    finish_test();
  end

endmodule
