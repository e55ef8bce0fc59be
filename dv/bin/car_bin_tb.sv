`timescale 1ns / 1ps

module car_bin_tb;

  import car_tb_common_pkg::*;
  import car_tb_pkg::*;
  import car_bin_mem_pkg::*;
  import car_bin_ref_pkg::*;
  import car_bin_tb_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] RegId         = 12'h000;
  localparam logic [11:0] RegStatus     = 12'h004;
  localparam logic [11:0] RegCommit     = 12'h008;
  localparam logic [11:0] RegGridOrigin = 12'h010;
  localparam logic [11:0] RegGridSize   = 12'h014;
  localparam logic [11:0] RegBinSize    = 12'h018;
  localparam logic [11:0] RegErr        = 12'h030;
  localparam logic [11:0] RegIrqEn      = 12'h034;
  localparam logic [11:0] RegBank       = 12'h040;  // plus 0x40 per bank
  localparam logic [11:0] RegCntTriIn   = 12'h100;
  localparam logic [11:0] RegCntLast    = 12'h134;
  localparam logic [31:0] IdValue       = 32'h4341_4201;

  // DUT SIGNALS
  logic         clk_i = 1'b0;
  logic         rst_ni = 1'b1;
  logic         s_axis_tvalid_i = 1'b0;
  logic         s_axis_tready_o;
  logic [255:0] s_axis_tdata_i = '0;
  logic [1:0]   s_axis_tuser_i = '0;
  logic         s_axis_tlast_i = 1'b0;
  logic         m_axis_tvalid_o;
  logic         m_axis_tready_i = 1'b0;
  logic [255:0] m_axis_tdata_o;
  logic [0:0]   m_axis_tuser_o;
  logic         m_axis_tlast_o;
  logic [0:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [31:0]  wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [0:0]   bid;
  logic [1:0]   bresp;
  logic         bvalid;
  logic         bready;
  logic [0:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arvalid;
  logic         arready;
  logic [0:0]   rid;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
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

  car_bin_top dut (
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
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready),
    .m_axi_bid_i     (bid),
    .m_axi_bresp_i   (bresp),
    .m_axi_bvalid_i  (bvalid),
    .m_axi_bready_o  (bready),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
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

  car_bin_mem_model mem (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .m_axi_awid_i    (awid),
    .m_axi_awaddr_i  (awaddr),
    .m_axi_awlen_i   (awlen),
    .m_axi_awsize_i  (awsize),
    .m_axi_awburst_i (awburst),
    .m_axi_awvalid_i (awvalid),
    .m_axi_awready_o (awready),
    .m_axi_wdata_i   (wdata),
    .m_axi_wstrb_i   (wstrb),
    .m_axi_wlast_i   (wlast),
    .m_axi_wvalid_i  (wvalid),
    .m_axi_wready_o  (wready),
    .m_axi_bid_o     (bid),
    .m_axi_bresp_o   (bresp),
    .m_axi_bvalid_o  (bvalid),
    .m_axi_bready_i  (bready),
    .m_axi_arid_i    (arid),
    .m_axi_araddr_i  (araddr),
    .m_axi_arlen_i   (arlen),
    .m_axi_arsize_i  (arsize),
    .m_axi_arburst_i (arburst),
    .m_axi_arvalid_i (arvalid),
    .m_axi_arready_o (arready),
    .m_axi_rid_o     (rid),
    .m_axi_rdata_o   (rdata),
    .m_axi_rresp_o   (rresp),
    .m_axi_rlast_o   (rlast),
    .m_axi_rvalid_o  (rvalid),
    .m_axi_rready_i  (rready)
  );

  // COMPONENTS
  car_bin_ref_model model;
  car_bin_front     front;
  car_front         shapes;   // the rasterizer's mesh and fan generators write here
  string            test_name;
  int unsigned      scale_pct = 100;
  longint           cycle;

  initial begin
    model  = new();
    front  = new();
    shapes = new();
  end

  // STAGING REGISTER TRACKER
  logic [31:0] stage[logic [11:0]];
  logic [31:0] irq_en_q;
  longint      last_commit_cycle = -100;

  function automatic bit bank_reg(logic [11:0] addr, output int bank, output int offset);
    bank   = (int'(addr) - int'(RegBank)) / 64;
    offset = (int'(addr) - int'(RegBank)) % 64;
    return addr >= RegBank && addr < RegBank + 12'h080 && offset <= 'h20;
  endfunction

  // Writable bits of each staged register
  function automatic logic [31:0] stage_mask(logic [11:0] addr);
    int bank;
    int offset;
    case (addr)
      RegGridOrigin: return 32'h3fff_3fff;
      RegGridSize:   return 32'h7fff_7fff;
      RegBinSize:    return 32'h0000_0707;
      default: ;
    endcase
    if (bank_reg(addr, bank, offset)) begin
      case (offset)
        'h00, 'h0c, 'h18: return 32'hffff_ffff;
        'h04, 'h10, 'h1c: return 32'h0000_00ff;
        'h08, 'h14:       return 32'h00ff_ffff;
        'h20:             return 32'h000f_ffff;
        default: ;
      endcase
    end
    return '0;
  endfunction

  function automatic bit reg_mapped(logic [11:0] addr);
    if (stage_mask(addr) != 0) return 1'b1;
    if (addr >= RegCntTriIn && addr <= RegCntLast) return 1'b1;
    return addr inside {RegId, RegStatus, RegCommit, RegErr, RegIrqEn};
  endfunction

  function automatic bit reg_read_only(logic [11:0] addr);
    return addr inside {RegId, RegStatus} || (addr >= RegCntTriIn && addr <= RegCntLast);
  endfunction

  function automatic void stage_reset();
    stage.delete();
    irq_en_q = '0;
  endfunction

  function automatic logic [31:0] stage_value(logic [11:0] addr);
    return stage.exists(addr) ? stage[addr] : 32'h0;
  endfunction

  function automatic car_bin_cfg stage_cfg();
    car_bin_cfg cfg = new();
    cfg.x0      = int'(stage_value(RegGridOrigin) & 32'h3fff);
    cfg.y0      = int'(stage_value(RegGridOrigin) >> 16);
    cfg.w       = int'(stage_value(RegGridSize) & 32'h7fff);
    cfg.h       = int'(stage_value(RegGridSize) >> 16);
    cfg.bw_code = int'(stage_value(RegBinSize) & 32'h7);
    cfg.bh_code = int'((stage_value(RegBinSize) >> 8) & 32'h7);
    for (int k = 0; k < 2; k++) begin
      logic [11:0] base = RegBank + 12'(64 * k);
      cfg.rec_base[k]  = longint'({stage_value(base + 12'h04)[7:0], stage_value(base)});
      cfg.rec_cap[k]   = longint'(stage_value(base + 12'h08));
      cfg.tok_base[k]  = longint'({stage_value(base + 12'h10)[7:0], stage_value(base + 12'h0c)});
      cfg.tok_cap[k]   = longint'(stage_value(base + 12'h14));
      cfg.pool_base[k] = longint'({stage_value(base + 12'h1c)[7:0], stage_value(base + 12'h18)});
      cfg.pool_cap[k]  = longint'(stage_value(base + 12'h20));
    end
    return cfg;
  endfunction

  // APB completion: staging, commit, error clear and the response checks
  int unsigned apb_accesses;

  function automatic void apb_complete();
    logic [11:0] addr = {paddr_i[11:2], 2'b00};
    bit          error_expected = !reg_mapped(addr) || (pwrite_i && reg_read_only(addr));
    logic [31:0] expected;
    bit          known = 1'b1;

    apb_accesses++;
    if (pslverr_o !== error_expected) begin
      bin_fail($sformatf("APB %s 0x%03h: pslverr %b, expected %b", pwrite_i ? "write" : "read", paddr_i,
                         pslverr_o, error_expected));
    end
    if (!pwrite_i) begin
      expected = '0;
      if (reg_mapped(addr)) begin
        if (stage_mask(addr) != 0) expected = stage_value(addr);
        else if (addr == RegId) expected = IdValue;
        else if (addr == RegIrqEn) expected = irq_en_q;
        else if (addr == RegCommit) expected = '0;
        else known = 1'b0;
      end
      if (known && prdata_o !== expected) begin
        bin_fail($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h", paddr_i, prdata_o, expected));
      end
      return;
    end
    if (stage_mask(addr) != 0) begin
      stage[addr] = merge(stage_value(addr), pwdata_i, pstrb_i) & stage_mask(addr);
    end else if (addr == RegIrqEn) begin
      irq_en_q = merge(irq_en_q, pwdata_i, pstrb_i) & 32'h7f;
    end else if (addr == RegErr) begin
      model.clear_err(7'(merge(32'h0, pwdata_i, pstrb_i)));
    end else if (addr == RegCommit && pstrb_i[0] && pwdata_i[0]) begin
      model.commit(stage_cfg());
      last_commit_cycle = cycle;
    end
  endfunction

  // GEOMETRY DRIVER
  int drv_mode;        // 0 back to back, 1 random gaps, 2 bursts
  int drv_gap_pct = 30;

  car_tb_axis_driver #(.UserW(2)) in_drv (
    .rst_ni   (rst_ni),
    .tready_i (s_axis_tready_o),
    .tvalid   (s_axis_tvalid_i),
    .tdata    (s_axis_tdata_i),
    .tuser    (s_axis_tuser_i),
    .tlast    (s_axis_tlast_i)
  );

  // A reset drops the beat on offer
  always @(posedge clk_i) begin
    car_bin_in_beat_t beat;
    bit               send_now;
    send_now = 1'b0;
    if (rst_ni !== 1'b1) s_axis_tvalid_i <= 1'b0;
    else in_drv.poll(drv_mode, drv_gap_pct, front.beats.size() > 0, send_now);
    if (send_now) begin
      beat = front.beats.pop_front();
      in_drv.send(beat.data, beat.user, beat.last);
    end
  end

  function automatic bit front_idle();
    return front.beats.size() == 0 && !s_axis_tvalid_i;
  endfunction

  // OUTPUT SINK
  int          sink_mode;       // 0 always ready, 1 random, 2 bursty, 3 long stalls
  int          sink_ready_pct = 60;
  car_tb_pacer sink_pacer = new();

  always @(posedge clk_i) begin
    case (sink_mode)
      1: m_axis_tready_i <= rng.chance(sink_ready_pct);
      2: m_axis_tready_i <= sink_pacer.burst(20, 300, 20, 300);
      3: m_axis_tready_i <= sink_pacer.burst(1000, 8000, 10, 400);
      default: m_axis_tready_i <= 1'b1;
    endcase
  end

  localparam bit ApbRandomLowAddr = 1'b1;   // any byte offset in paddr[1:0]
  `include "car_tb_apb.svh"

  // Every staged register of a configuration, then the commit
  task automatic write_cfg(car_bin_cfg cfg, bit commit = 1'b1);
    apb_write(RegGridOrigin, {2'b00, 14'(cfg.y0), 2'b00, 14'(cfg.x0)});
    apb_write(RegGridSize, {1'b0, 15'(cfg.h), 1'b0, 15'(cfg.w)});
    apb_write(RegBinSize, {21'd0, 3'(cfg.bh_code), 5'd0, 3'(cfg.bw_code)});
    for (int k = 0; k < 2; k++) begin
      logic [11:0] base = RegBank + 12'(64 * k);
      apb_write(base + 12'h00, cfg.rec_base[k][31:0]);
      apb_write(base + 12'h04, {24'd0, cfg.rec_base[k][39:32]});
      apb_write(base + 12'h08, cfg.rec_cap[k][31:0]);
      apb_write(base + 12'h0c, cfg.tok_base[k][31:0]);
      apb_write(base + 12'h10, {24'd0, cfg.tok_base[k][39:32]});
      apb_write(base + 12'h14, cfg.tok_cap[k][31:0]);
      apb_write(base + 12'h18, cfg.pool_base[k][31:0]);
      apb_write(base + 12'h1c, {24'd0, cfg.pool_base[k][39:32]});
      apb_write(base + 12'h20, cfg.pool_cap[k][31:0]);
    end
    if (commit) apb_write(RegCommit, 32'h1);
  endtask

  // PASS BOOKKEEPING
  // Passes that the model opens and ends go to the memory model at once; passes whose writes the
  // memory saw complete are checked and their output computed at the next falling edge.
  car_bin_pass   pass_by_index[int];
  car_bin_beat_t expected[int][$];
  bit            expected_ready[int];
  int            sb_pass;          // pass whose output comes next
  int unsigned   out_beats;
  int unsigned   out_mismatches;
  int unsigned   passes_checked;
  int unsigned   image_errors;

  function automatic void pass_events();
    while (model.opened.size() > 0) begin
      car_bin_pass pass = model.opened.pop_front();
      int          b = pass.bank;
      pass_by_index[pass.index] = pass;
      mem.store.open_pass(pass.index, b, pass.cfg.rec_base[b], pass.cfg.rec_cap[b], pass.cfg.tok_base[b],
                          pass.cfg.tok_cap[b], pass.cfg.pool_base[b], pass.cfg.pool_cap[b]);
    end
    while (model.ended.size() > 0) begin
      car_bin_pass pass = model.ended.pop_front();
      mem.store.close_pass(pass.index, pass.bytes(), pass.records, pass.tokens_used(), pass.chunk_top());
    end
  endfunction

  // Test hook: corrupt entries or add read faults between a pass's writes and its reads
  int plant_pct;
  int read_fault_pct;

  always @(negedge clk_i) begin
    while (mem.store.completed.size() > 0) begin
      int            index;
      car_bin_pass   pass;
      string         errors[$];
      car_bin_beat_t beats[$];
      bit            planted;
      index = mem.store.completed.pop_front();
      if (!pass_by_index.exists(index)) begin
        bin_fail($sformatf("memory completed pass %0d, which the model does not know", index));
        continue;
      end
      pass = pass_by_index[index];
      if (pass.check_image(mem.store, errors) != 0) begin
        image_errors++;
        foreach (errors[i]) if (i < 10) bin_fail(errors[i]);
      end
      planted = plant_pct > 0 && rng.chance(plant_pct);
      if (planted) plant(pass);
      if (read_fault_pct > 0 && rng.chance(read_fault_pct)) read_fault(pass);
      if (!planted) expect_chunk_reads(pass);
      pass_hook(pass);
      beats.delete();
      model.replay_pass(pass, mem.store, beats);
      expected[index] = beats;
      expected_ready[index] = 1'b1;
      passes_checked++;
    end
  end

  // Length of every chunk read of an intact pass: 16 beats, or the beats of the tail's entries.
  // Without read faults also the order of every read, which is then list order in full.
  function automatic void expect_chunk_reads(car_bin_pass pass);
    car_bin_mem_pass mem_pass = mem.store.passes[pass.index];
    bit              faults = 1'b0;
    foreach (mem.store.faults[i]) if (!mem.store.faults[i].write) faults = 1'b1;
    foreach (pass.lists[b]) begin
      foreach (pass.lists[b].chain[i]) begin
        mem_pass.chunk_beats[pass.lists[b].chain[i]] =
            (i == pass.lists[b].chain.size() - 1) ? (pass.lists[b].fill + 3) / 4 : 16;
        if (!faults) begin
          mem_pass.chunk_seq.push_back(pass.lists[b].chain[i]);
          if (i > 0) mem_pass.link_from[pass.lists[b].chain[i]] = pass.lists[b].chain[i-1];
        end
      end
      if (!faults) begin
        foreach (pass.lists[b].entries[k]) begin
          logic [63:0] entry = pass.lists[b].entries[k];
          if (entry[63:60] == CarBinKindTri) mem_pass.data_seq.push_back(pass.rec_addr(int'(entry[55:32])));
          else mem_pass.data_seq.push_back(pass.tok_addr(int'(entry[23:0])));
        end
      end
    end
    if (!faults) ordered_passes.push_back(pass.index);
  endfunction

  // Every read of an ordered pass was issued
  int ordered_passes[$];

  function automatic void check_read_counts();
    foreach (ordered_passes[i]) begin
      car_bin_mem_pass mem_pass;
      if (!mem.store.passes.exists(ordered_passes[i])) continue;
      mem_pass = mem.store.passes[ordered_passes[i]];
      if (mem_pass.chunk_next != mem_pass.chunk_seq.size() || mem_pass.data_next != mem_pass.data_seq.size()) begin
        bin_fail($sformatf("pass %0d: %0d of %0d chunk reads and %0d of %0d record and token reads issued",
                           ordered_passes[i], mem_pass.chunk_next, mem_pass.chunk_seq.size(), mem_pass.data_next,
                           mem_pass.data_seq.size()));
      end
    end
  endfunction

  // MONITORS
  longint reset_rise_cycle = -100;
  car_tb_stream_hold #(256, 1) out_hold = new();
  longint last_activity;
  longint first_accept_cycle = -1;   // first input beat after the last reset

  function automatic void output_beat();
    car_bin_beat_t beat;
    out_beats++;
    if (!expected_ready.exists(sb_pass)) begin
      out_mismatches++;
      bin_fail($sformatf("output beat %0d (tuser %b, data 0x%064h) while pass %0d has not completed its writes",
                         out_beats, m_axis_tuser_o, m_axis_tdata_o, sb_pass));
      return;
    end
    beat = expected[sb_pass].pop_front();
    if (m_axis_tdata_o !== beat.data || m_axis_tuser_o !== beat.token ||
        m_axis_tlast_o !== beat.last) begin
      out_mismatches++;
      if (out_mismatches <= 20) begin
        bin_fail($sformatf({"pass %0d bin %0d: output beat %0d is tuser %b tlast %b data 0x%064h,\n",
                            "  expected tuser %b tlast %b data 0x%064h"}, sb_pass, beat.bin, out_beats,
                           m_axis_tuser_o, m_axis_tlast_o, m_axis_tdata_o, beat.token, beat.last, beat.data));
      end
    end
    if (expected[sb_pass].size() == 0) sb_pass++;
  endfunction

  always @(posedge clk_i) begin
    string hold_message;
    if (rst_ni === 1'b1) begin
      cycle++;

      if (s_axis_tvalid_i && s_axis_tready_o === 1'b1) begin
        model.push_beat(s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i);
        last_activity = cycle;
        if (first_accept_cycle < 0) first_accept_cycle = cycle;
      end
      if (psel_i && penable_i && pready_o === 1'b1) apb_complete();
      if (bvalid && bready === 1'b1 && bresp != 2'b00) model.err[CarBinErrWrite] = 1'b1;
      pass_events();

      // First cycles after reset
      if (cycle == reset_rise_cycle + 1 && pready_o !== 1'b0) bin_fail("cycle 1 after reset: pready_o high");
      if (cycle >= reset_rise_cycle + 2) begin
        if (psel_i && penable_i && pready_o !== 1'b1) bin_fail("APB wait state after cycle 1");
        if (bready !== 1'b1 || rready !== 1'b1) bin_fail($sformatf("bready %b, rready %b after cycle 1", bready, rready));
      end

      if ($isunknown({m_axis_tvalid_o, s_axis_tready_o, irq_o, awvalid, wvalid, arvalid, bready, rready})) begin
        bin_fail("handshake output unknown");
      end
      if (psel_i && penable_i && $isunknown({pready_o, pslverr_o, prdata_o})) bin_fail("APB response unknown");
      if (m_axis_tvalid_o === 1'b1 && $isunknown({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})) begin
        bin_fail("output beat with unknown bits");
      end
      hold_message = out_hold.step(m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o);
      if (hold_message != "") bin_fail(hold_message);

      if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i) begin
        output_beat();
        last_activity = cycle;
      end
      if ((awvalid && awready) || (wvalid && wready) || (arvalid && arready) || (rvalid && rready)) begin
        last_activity = cycle;
      end
    end else if (rst_ni === 1'b0) begin
      out_hold.clear();
      if (s_axis_tready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || pready_o !== 1'b0 || irq_o !== 1'b0 ||
          awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0 || bready !== 1'b0 || rready !== 1'b0) begin
        bin_fail("an output that must be low in reset is not");
      end
    end
  end

  // A reset discards every pass in flight, here and in the memory model
  always @(negedge rst_ni) begin
    model.reset();
    stage_reset();
    out_hold.clear();
    pass_by_index.delete();
    ordered_passes.delete();
    expected.delete();
    expected_ready.delete();
    sb_pass = 0;
  end

  always @(posedge rst_ni) begin
    reset_rise_cycle   = cycle;
    first_accept_cycle = -1;
  end

  // WATCHDOG
  longint watchdog_limit = 2_000_000;
  int     stall_limit = 50_000;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && !all_done() && cycle - last_activity > stall_limit) begin
      bin_fail($sformatf("watchdog: no handshake for %0d cycles, %0d input beats left, output of pass %0d due",
                         stall_limit, front.beats.size(), sb_pass));
      report();
      $fatal(1, "TEST FAILED %s (watchdog)", test_name);
    end
    if (cycle > watchdog_limit) begin
      bin_fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
      report();
      $fatal(1, "TEST FAILED %s (cycle limit)", test_name);
    end
  end

  // Every input sent and every ended pass replayed in full
  function automatic bit all_done();
    if (!front_idle() || model.open != null) return 1'b0;
    return sb_pass == model.pass_count;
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

  // Wait until every pass is replayed and the block reports idle
  task automatic drain(longint limit = 2_000_000);
    longint      start = cycle;
    logic [31:0] status;
    while (!all_done() && cycle - start < limit) @(posedge clk_i);
    if (!all_done()) begin
      bin_fail($sformatf("drain: %0d beats unsent, pass %0d of %0d replaying after %0d cycles", front.beats.size(),
                         sb_pass, model.pass_count, limit));
      return;
    end
    do begin
      wait_cycles(20);
      apb_read(RegStatus, status);
    end while (status[0] && cycle - start < limit);
    if (status[0]) bin_fail("STATUS.busy never fell");
    wait_cycles(10);
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expected) bin_fail($sformatf("%s reads 0x%08h (%0d), expected 0x%08h (%0d)", name, value, value,
                                               expected, expected));
  endtask

  // Counters, ERR, STATUS and irq_o against the model once the block is idle
  task automatic check_registers();
    logic [31:0] status;
    model.cnt_wr_err = mem.write_faults;
    check_reg(RegCntTriIn + 12'h00, model.cnt_tri_in, "CNT_TRI_IN");
    check_reg(RegCntTriIn + 12'h04, model.cnt_listed, "CNT_LISTED");
    check_reg(RegCntTriIn + 12'h08, model.cnt_culled, "CNT_CULLED");
    check_reg(RegCntTriIn + 12'h0c, model.cnt_rejected, "CNT_REJECTED");
    check_reg(RegCntTriIn + 12'h10, model.cnt_malformed, "CNT_MALFORMED");
    check_reg(RegCntTriIn + 12'h14, model.cnt_entries, "CNT_ENTRIES");
    check_reg(RegCntTriIn + 12'h18, model.cnt_chunks, "CNT_CHUNKS");
    check_reg(RegCntTriIn + 12'h1c, model.cnt_passes, "CNT_PASSES");
    check_reg(RegCntTriIn + 12'h20, model.cnt_overflow, "CNT_OVERFLOW");
    check_reg(RegCntTriIn + 12'h24, model.cnt_frames, "CNT_FRAMES");
    check_reg(RegCntTriIn + 12'h28, model.cnt_wr_err, "CNT_WR_ERR");
    check_reg(RegCntTriIn + 12'h2c, model.cnt_rd_err, "CNT_RD_ERR");
    check_reg(RegCntTriIn + 12'h30, model.cnt_list_err, "CNT_LIST_ERR");
    check_reg(RegCntTriIn + 12'h34, model.cnt_tokens, "CNT_TOKENS");
    check_reg(RegErr, {25'd0, model.err}, "ERR");
    status    = '0;
    status[1] = !model.committed.consistent();
    check_reg(RegStatus, status, "STATUS");
    check_reg(RegId, IdValue, "ID");
    @(posedge clk_i);
    if (irq_o !== |(model.err & irq_en_q[6:0])) begin
      bin_fail($sformatf("irq_o %b with ERR %07b and IRQ_EN %07b", irq_o, model.err, irq_en_q[6:0]));
    end
  endtask

  function automatic void report();
    $display("TB-STAT test=%s cycles=%0d passes=%0d checked=%0d ordered=%0d out_beats=%0d mismatches=%0d image_errors=%0d mem_errors=%0d writes=%0d reads=%0d wr_faults=%0d rd_faults=%0d",
             test_name, cycle, model.pass_count, passes_checked, ordered_passes.size(), out_beats, out_mismatches, image_errors,
             mem.store.errors, mem.writes, mem.reads, mem.write_faults, mem.read_faults);
  endfunction

  bit poll_enable;   // a test's register poller runs while set

  task automatic finish_test();
    poll_enable = 1'b0;
    drain();
    check_registers();
    if (m_axis_tvalid_o === 1'b1) bin_fail("output beat pending after the drain");
    if (!mem.idle()) bin_fail("memory transactions outstanding after the drain");
    foreach (expected[index]) begin
      if (expected[index].size() != 0) bin_fail($sformatf("pass %0d: %0d expected beats never arrived", index,
                                                          expected[index].size()));
    end
    for (int index = 0; index < model.pass_count; index++) begin
      if (!expected_ready.exists(index)) bin_fail($sformatf("pass %0d never completed its writes", index));
    end
    if (model.pass_count == 0) bin_fail("the test made no pass");
    if (model.unfit != 0) bin_fail($sformatf("%0d triangles accepted under an inconsistent configuration", model.unfit));
    check_read_counts();
    check_goal(test_name);
    finish_extra(test_name);
    report();
    if (bin_errors == 0 && mem.store.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d testbench errors, %0d memory errors", test_name, bin_errors, mem.store.errors);
    end
  endtask

  function automatic int scaled(int count);
    return scale_count(count, scale_pct);
  endfunction

  `include "car_bin_tb_tests.svh"
  `include "car_bin_tests_err.svh"
  `include "car_bin_tests_bank.svh"

  // TEST SELECTION
  initial begin
    int unsigned seed;
    bit          extra_test;
    read_test_args("smoke", test_name, seed, scale_pct);
    mem.set_mode(1, 64'(seed) + 64'd77);
    if ($test$plusargs("AW_WAITS_W")) mem.aw_waits_w = 1'b1;
    if ($test$plusargs("W_WAITS_AW")) mem.w_waits_aw = 1'b1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400_000 + 20_000 * longint'(scale_pct);
    drv_mode  = rng.range(0, 2);
    sink_mode = rng.range(0, 2);
    void'($value$plusargs("SINK=%d", sink_mode));
    void'($value$plusargs("DRIVER=%d", drv_mode));
    $display("TB: test %s seed %0d scale %0d%% driver %0d sink %0d", test_name, seed, scale_pct, drv_mode, sink_mode);
    stage_reset();
    do_reset();
    run_test_extra(test_name, extra_test);
    if (!extra_test) run_test(test_name);
    finish_test();
  end

endmodule
