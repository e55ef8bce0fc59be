`timescale 1ns / 1ps

module car_tb;

  import car_pkg::*;
  import car_ref_pkg::*;
  import car_tb_common_pkg::*;
  import car_tb_pkg::*;

  // DUT SIGNALS
  logic                    clk_i = 1'b0;
  logic                    rst_ni = 1'b1;
  logic                    s_axis_tvalid_i = 1'b0;
  logic                    s_axis_tready_o;
  logic [CarAxisDataW-1:0] s_axis_tdata_i = '0;
  logic [CarInUserW-1:0]   s_axis_tuser_i = '0;
  logic                    s_axis_tlast_i = 1'b0;
  logic                    m_axis_tvalid_o;
  logic                    m_axis_tready_i = 1'b0;
  logic [CarAxisDataW-1:0] m_axis_tdata_o;
  logic [CarOutUserW-1:0]  m_axis_tuser_o;
  logic                    m_axis_tlast_o;
  logic                    psel_i = 1'b0;
  logic                    penable_i = 1'b0;
  logic                    pwrite_i = 1'b0;
  logic [CarApbAddrW-1:0]  paddr_i = '0;
  logic [CarApbDataW-1:0]  pwdata_i = '0;
  logic [3:0]              pstrb_i = '0;
  logic [2:0]              pprot_i = '0;
  logic [CarApbDataW-1:0]  prdata_o;
  logic                    pready_o;
  logic                    pslverr_o;
  logic                    irq_o;

  always #1.25 clk_i = ~clk_i;

  car_top dut (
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

  // COMPONENTS
  car_ref_model  model;
  car_scoreboard sb;
  car_front      front;
  car_mesh_check mesh_check;
  string         test_name;
  int unsigned   scale_pct = 100;   // +SCALE, percent of the default item counts
  longint        cycle;

  initial begin
    model      = new();
    sb         = new(model);
    front      = new();
    mesh_check = new();
  end

  // STAGING REGISTER TRACKER
  // Read-back values of the staged registers, rebuilt from our own completed writes
  logic [31:0] stage_vp_origin;
  logic [31:0] stage_vp_size;
  logic [31:0] stage_sc_ctrl;
  logic [31:0] stage_sc_min;
  logic [31:0] stage_sc_max;
  logic [31:0] stage_sample01;
  logic [31:0] stage_sample23;
  logic [31:0] stage_bin_ctrl;
  logic [31:0] irq_en_q;
  car_state_regs_t committed_q;
  bit          committed_bin_en;

  function automatic void stage_reset();
    stage_vp_origin = 32'h0000_0000;
    stage_vp_size   = 32'h4000_4000;
    stage_sc_ctrl   = 32'h0000_0000;
    stage_sc_min    = 32'h0000_0000;
    stage_sc_max    = 32'h0000_0000;
    stage_sample01  = 32'h60e0_2060;
    stage_sample23  = 32'he0a0_a020;
    stage_bin_ctrl  = 32'h0000_0000;
    irq_en_q        = 32'h0;
    committed_q     = stage_set();
    committed_bin_en = 1'b0;
  endfunction

  function automatic car_state_regs_t stage_set();
    car_state_regs_t regs;
    regs.vp_x0 = stage_vp_origin[13:0];
    regs.vp_y0 = stage_vp_origin[29:16];
    regs.vp_w  = stage_vp_size[14:0];
    regs.vp_h  = stage_vp_size[30:16];
    regs.sc_en = stage_sc_ctrl[0];
    regs.sc_x0 = stage_sc_min[14:0];
    regs.sc_y0 = stage_sc_min[30:16];
    regs.sc_x1 = stage_sc_max[14:0];
    regs.sc_y1 = stage_sc_max[30:16];
    regs.pattern[0] = '{y: stage_sample01[15:8], x: stage_sample01[7:0]};
    regs.pattern[1] = '{y: stage_sample01[31:24], x: stage_sample01[23:16]};
    regs.pattern[2] = '{y: stage_sample23[15:8], x: stage_sample23[7:0]};
    regs.pattern[3] = '{y: stage_sample23[31:24], x: stage_sample23[23:16]};
    return regs;
  endfunction

  // The saturation applies to the field after the byte lanes are merged
  function automatic logic [31:0] saturate_size(logic [31:0] value);
    logic [31:0] result = value & 32'h7fff_7fff;
    if (result[14:0] > 15'd16384) result[14:0] = 15'd16384;
    if (result[30:16] > 15'd16384) result[30:16] = 15'd16384;
    return result;
  endfunction

  function automatic bit reg_mapped(logic [11:0] addr);
    case ({addr[11:2], 2'b00})
      CarRegId, CarRegStatus, CarRegCommit, CarRegVpOrigin, CarRegVpSize, CarRegScCtrl,
      CarRegScMin, CarRegScMax, CarRegSample01, CarRegSample23, CarTbRegBinCtrl, CarRegErr,
      CarRegIrqEn, CarRegCntTriIn, CarRegCntCulled, CarRegCntReject, CarRegCntMalform, CarRegCntQuads,
      CarRegCntTokens: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit reg_read_only(logic [11:0] addr);
    case ({addr[11:2], 2'b00})
      CarRegId, CarRegStatus, CarRegCntTriIn, CarRegCntCulled, CarRegCntReject,
      CarRegCntMalform, CarRegCntQuads, CarRegCntTokens: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Expected read data where it is known exactly; returns 0 where it is not
  function automatic bit reg_expected(logic [11:0] addr, output logic [31:0] value);
    value = '0;
    if (!reg_mapped(addr)) return 1'b1;
    case ({addr[11:2], 2'b00})
      CarRegId:       value = CarIdValue;
      CarRegCommit:   value = '0;
      CarRegVpOrigin: value = stage_vp_origin;
      CarRegVpSize:   value = stage_vp_size;
      CarRegScCtrl:   value = stage_sc_ctrl;
      CarRegScMin:    value = stage_sc_min;
      CarRegScMax:    value = stage_sc_max;
      CarRegSample01: value = stage_sample01;
      CarRegSample23: value = stage_sample23;
      CarTbRegBinCtrl: value = stage_bin_ctrl;
      CarRegIrqEn:    value = irq_en_q;
      default:        return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // APB completion: staging, commit, error clear, and the response checks
  int unsigned apb_accesses;
  longint      last_commit_cycle = -10;
  longint      last_token_cycle = -20;
  int unsigned commit_token_collisions;

  function automatic void apb_complete();
    logic [11:0] addr = {paddr_i[11:2], 2'b00};
    bit          error_expected = !reg_mapped(addr) || (pwrite_i && reg_read_only(addr));
    logic [31:0] expected;

    apb_accesses++;
    if (pslverr_o !== error_expected) begin
      tb_fail($sformatf("APB %s 0x%03h: pslverr %b, expected %b", pwrite_i ? "write" : "read",
                        paddr_i, pslverr_o, error_expected));
    end
    if (!pwrite_i) begin
      if (reg_expected(addr, expected) && prdata_o !== expected) begin
        tb_fail($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h", paddr_i, prdata_o, expected));
      end
      return;
    end
    case (addr)
      CarRegVpOrigin: stage_vp_origin = merge(stage_vp_origin, pwdata_i, pstrb_i) & 32'h3fff_3fff;
      CarRegVpSize:   stage_vp_size = saturate_size(merge(stage_vp_size, pwdata_i, pstrb_i));
      CarRegScCtrl:   stage_sc_ctrl = merge(stage_sc_ctrl, pwdata_i, pstrb_i) & 32'h0000_0001;
      CarRegScMin:    stage_sc_min = merge(stage_sc_min, pwdata_i, pstrb_i) & 32'h7fff_7fff;
      CarRegScMax:    stage_sc_max = merge(stage_sc_max, pwdata_i, pstrb_i) & 32'h7fff_7fff;
      CarRegSample01: stage_sample01 = merge(stage_sample01, pwdata_i, pstrb_i);
      CarRegSample23: stage_sample23 = merge(stage_sample23, pwdata_i, pstrb_i);
      CarTbRegBinCtrl: stage_bin_ctrl = merge(stage_bin_ctrl, pwdata_i, pstrb_i) & 32'h0000_0001;
      CarRegIrqEn:    irq_en_q = merge(irq_en_q, pwdata_i, pstrb_i) & 32'h0000_0007;
      CarRegErr:      if (pstrb_i[0]) model.clear_err(pwdata_i[2:0]);
      CarRegCommit: begin
        if (pstrb_i[0] && pwdata_i[0]) begin
          committed_q      = stage_set();
          committed_bin_en = stage_bin_ctrl[0];
          model.commit(committed_q, committed_bin_en);
          last_commit_cycle = cycle;
        end
      end
      default: ;
    endcase
  endfunction

  // GEOMETRY FRONT END DRIVER
  bit drv_enable = 1'b1;
  int drv_mode;             // 0 back to back, 1 random gaps, 2 bursts
  int drv_gap_pct = 30;

  car_tb_axis_driver #(.UserW(CarInUserW)) in_drv (
    .rst_ni   (rst_ni),
    .tready_i (s_axis_tready_o),
    .tvalid   (s_axis_tvalid_i),
    .tdata    (s_axis_tdata_i),
    .tuser    (s_axis_tuser_i),
    .tlast    (s_axis_tlast_i)
  );

  always @(posedge clk_i) begin
    car_tb_beat_t beat;
    bit           send_now;
    send_now = 1'b0;
    if (drv_enable) in_drv.poll(drv_mode, drv_gap_pct, front.beats.size() > 0, send_now);
    if (send_now) begin
      beat = front.beats.pop_front();
      in_drv.send(beat.data, beat.token, beat.last);
    end
  end

  function automatic bit front_idle();
    return front.beats.size() == 0 && !s_axis_tvalid_i;
  endfunction

  // SHADER ARRAY SINK
  int          sink_mode;        // 0 always ready, 1 random, 2 bursty, 3 stalled, 4 driven by the test
  int          sink_ready_pct = 60;
  car_tb_pacer sink_pacer = new();

  always @(posedge clk_i) begin
    case (sink_mode)
      0: m_axis_tready_i <= 1'b1;
      1: m_axis_tready_i <= rng.chance(sink_ready_pct);
      2: m_axis_tready_i <= sink_pacer.burst(20, 400, 20, 400);
      4: ;
      default: m_axis_tready_i <= 1'b0;
    endcase
  end

  localparam bit ApbRandomLowAddr = 1'b0;
  `include "car_tb_apb.svh"

  task automatic apb_commit();
    apb_write(CarRegCommit, 32'h1);
  endtask

  // MONITORS
  // Order at each edge: input beat to the model, then a commit, then an output beat.
  int unsigned in_beats;
  int unsigned out_beats;
  int unsigned out_quads;
  int unsigned out_tokens;
  longint      first_in_cycle;
  longint      last_in_cycle;
  longint      first_quad_cycle;
  longint      last_quad_cycle;
  longint      last_out_cycle;
  longint      reset_rise_cycle = -100;
  longint      in_first_after_reset;      // cycle of the first input beat after the last reset
  longint      apb_first_after_reset;     // cycle of the first APB completion after it
  bit          reset_cycle_check;         // check the first two cycles after every reset
  int unsigned reset_cycle_checked;
  int unsigned prim_quads[longint];     // quad packets seen per primitive ID
  bit          prim_front[longint];
  int unsigned prim_uv_beats[longint];
  longint      last_prim = -1;
  bit          clip_check;
  int          clip_x0;
  int          clip_y0;
  int          clip_x1;
  int          clip_y1;
  int unsigned clip_outside;
  car_tb_stream_hold #(CarAxisDataW, CarOutUserW) out_hold = new();
  int unsigned uv_pending;

  // Bin clip seen from the output: one entry per accepted token, taken when its packet leaves
  typedef struct {
    bit bin_token;
    bit bin_en;
    int x0;
    int y0;
    int x1;  // exclusive
    int y1;
  } car_tb_token_clip_t;

  car_tb_token_clip_t token_clip_q[$];
  car_tb_token_clip_t out_clip;
  bit          out_clip_on;
  int unsigned bin_tokens_in;
  int unsigned bin_tokens_out;
  int unsigned bin_quads;
  int unsigned bin_outside;

  function automatic void token_accepted(logic [255:0] data);
    car_tb_token_clip_t entry;
    entry.bin_en    = committed_bin_en;
    entry.bin_token = committed_bin_en && data[7];
    entry.x0        = int'(data[46:32]);
    entry.y0        = int'(data[62:48]);
    entry.x1        = int'(data[78:64]);
    entry.y1        = int'(data[94:80]);
    if (entry.bin_token) bin_tokens_in++;
    token_clip_q.push_back(entry);
  endfunction

  function automatic void token_left();
    car_tb_token_clip_t entry;
    if (token_clip_q.size() == 0) return;
    entry = token_clip_q.pop_front();
    if (entry.bin_token) begin
      out_clip    = entry;
      out_clip_on = 1'b1;
      bin_tokens_out++;
    end else if (!entry.bin_en) begin
      out_clip_on = 1'b0;
    end
  endfunction

  function automatic void bin_clip_quad(int qx, int qy, logic [15:0] mask);
    if (!out_clip_on) return;
    bin_quads++;
    for (int p = 0; p < 4; p++) begin
      int px = 2 * qx + p % 2;
      int py = 2 * qy + p / 2;
      if (mask[4*p +: 4] != 0 && (px < out_clip.x0 || px >= out_clip.x1 || py < out_clip.y0 || py >= out_clip.y1)) begin
        bin_outside++;
        if (bin_outside <= 5) begin
          tb_fail($sformatf("covered pixel (%0d,%0d) outside the bin clip [%0d, %0d) by [%0d, %0d)", px, py,
                            out_clip.x0, out_clip.x1, out_clip.y0, out_clip.y1));
        end
      end
    end
  endfunction

  task automatic perf_clear();
    in_beats         = 0;
    out_quads        = 0;
    out_tokens       = 0;
    first_in_cycle   = -1;
    last_in_cycle    = -1;
    first_quad_cycle = -1;
    last_quad_cycle  = -1;
  endtask

  function automatic void output_beat();
    logic [1:0]  kind = m_axis_tuser_o[1:0];
    logic [15:0] mask = m_axis_tuser_o[45:30];
    longint      prim = longint'(m_axis_tuser_o[77:46]);

    out_beats++;
    last_out_cycle = cycle;
    case (kind)
      2'd0: begin
        if (uv_pending != 0) tb_fail("quad beat while uv beats of the previous quad are due");
        out_quads++;
        if (first_quad_cycle < 0) first_quad_cycle = cycle;
        last_quad_cycle = cycle;
        if (mask == 0) tb_fail($sformatf("quad of primitive %0d with an empty mask", prim));
        if (prim_quads.exists(prim)) prim_quads[prim]++;
        else prim_quads[prim] = 1;
        prim_front[prim] = m_axis_tuser_o[78];
        last_prim = prim;
        uv_pending = m_axis_tlast_o ? 0 : 1;
        if (clip_check) begin
          for (int p = 0; p < 4; p++) begin
            int px = 2 * int'(m_axis_tuser_o[15:2]) + p % 2;
            int py = 2 * int'(m_axis_tuser_o[29:16]) + p / 2;
            if (mask[4*p +: 4] != 0 && (px < clip_x0 || px > clip_x1 || py < clip_y0 || py > clip_y1)) begin
              clip_outside++;
              if (clip_outside <= 5) tb_fail($sformatf("covered pixel (%0d,%0d) outside the clip rectangle", px, py));
            end
          end
        end
        mesh_check.quad(m_axis_tuser_o);
        bin_clip_quad(int'(m_axis_tuser_o[15:2]), int'(m_axis_tuser_o[29:16]), mask);
      end
      2'd1: begin
        if (uv_pending == 0) tb_fail("uv beat without a quad beat");
        if (prim_uv_beats.exists(last_prim)) prim_uv_beats[last_prim]++;
        else prim_uv_beats[last_prim] = 1;
        uv_pending = m_axis_tlast_o ? 0 : 1;
      end
      2'd2: begin
        if (uv_pending != 0) tb_fail("token beat inside a quad packet");
        if (m_axis_tlast_o !== 1'b1) tb_fail("token beat without tlast");
        out_tokens++;
        token_left();
      end
      default: tb_fail($sformatf("output beat of kind %0d", kind));
    endcase
  endfunction

  always @(posedge clk_i) begin
    string hold_message;
    if (rst_ni === 1'b1) begin
      cycle++;

      if (s_axis_tvalid_i && s_axis_tready_o === 1'b1) begin
        model.push_beat(s_axis_tdata_i, s_axis_tuser_i[0], s_axis_tlast_i);
        in_beats++;
        if (first_in_cycle < 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
        if (s_axis_tuser_i[0]) begin
          last_token_cycle = cycle;
          token_accepted(s_axis_tdata_i);
        end
        if (in_first_after_reset < 0) in_first_after_reset = cycle - reset_rise_cycle;
      end

      if (psel_i && penable_i && pready_o === 1'b1) begin
        apb_complete();
        if (apb_first_after_reset < 0) apb_first_after_reset = cycle - reset_rise_cycle;
        if (last_commit_cycle == cycle && last_token_cycle == cycle) commit_token_collisions++;
      end

      // First cycles after reset
      if (psel_i && penable_i && pready_o !== 1'b1 && cycle >= reset_rise_cycle + 2) begin
        tb_fail($sformatf("APB wait state in cycle %0d after reset", cycle - reset_rise_cycle));
      end
      if (reset_cycle_check && cycle == reset_rise_cycle + 1) begin
        if (s_axis_tready_o !== 1'b0) tb_fail("cycle 1 after reset: s_axis_tready_o high, expected low");
        if (pready_o !== 1'b0) tb_fail("cycle 1 after reset: pready_o high, expected low");
      end
      if (reset_cycle_check && cycle == reset_rise_cycle + 2) begin
        if (s_axis_tready_o !== 1'b1) tb_fail("cycle 2 after reset: s_axis_tready_o low, expected high");
        if (pready_o !== 1'b1) tb_fail("cycle 2 after reset: pready_o low, expected high");
        reset_cycle_checked++;
      end

      if ($isunknown(m_axis_tvalid_o)) tb_fail("m_axis_tvalid_o unknown");
      if ($isunknown(s_axis_tready_o)) tb_fail("s_axis_tready_o unknown");
      if ($isunknown(irq_o)) tb_fail("irq_o unknown");
      if ($isunknown({m_axis_tlast_o, pready_o, pslverr_o})) begin
        tb_fail($sformatf("control output unknown: tlast %b, pready %b, pslverr %b", m_axis_tlast_o,
                          pready_o, pslverr_o));
      end
      if (psel_i && penable_i && $isunknown({pready_o, pslverr_o, prdata_o})) tb_fail("APB response unknown");
      if (m_axis_tvalid_o === 1'b1 && $isunknown({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})) begin
        tb_fail("output beat with unknown bits");
      end
      hold_message = out_hold.step(m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o);
      if (hold_message != "") tb_fail(hold_message);

      if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i) begin
        sb.out_beat(m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o);
        output_beat();
      end
    end else if (rst_ni === 1'b0) begin
      out_hold.clear();
      if (s_axis_tready_o !== 1'b0) tb_fail("s_axis_tready_o high in reset");
      if (m_axis_tvalid_o !== 1'b0) tb_fail("m_axis_tvalid_o high in reset");
      if (pready_o !== 1'b0) tb_fail("pready_o high in reset");
      if (irq_o !== 1'b0) tb_fail("irq_o high in reset");
    end
  end

  // Reset asserts asynchronously: clear the model, scoreboard and tracker at once
  always @(negedge rst_ni) begin
    model.reset();
    sb.flush_reset();
    stage_reset();
    uv_pending = 0;
    out_hold.clear();
    token_clip_q.delete();
    out_clip_on = 1'b0;
    #0.2;
    if (rst_ni === 1'b0) begin
      if (s_axis_tready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || pready_o !== 1'b0 || irq_o !== 1'b0) begin
        tb_fail("outputs not cleared right after reset assertion");
      end
    end
  end

  always @(posedge rst_ni) begin
    reset_rise_cycle      = cycle;
    in_first_after_reset  = -1;
    apb_first_after_reset = -1;
  end

  // WATCHDOG
  longint watchdog_limit = 1_000_000;
  int     stall_limit = 20_000;
  int     stall_cycles;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && sb.outstanding() > 0 && m_axis_tvalid_o !== 1'b1) stall_cycles++;
    else stall_cycles = 0;
    if (stall_cycles > stall_limit) begin
      tb_fail($sformatf("watchdog: no output for %0d cycles with %0d packets outstanding",
                        stall_limit, sb.outstanding()));
      sb.final_report();
      $fatal(1, "TEST FAILED %s (watchdog)", test_name);
    end
    if (cycle > watchdog_limit) begin
      tb_fail($sformatf("watchdog: cycle limit %0d reached", watchdog_limit));
      sb.final_report();
      $fatal(1, "TEST FAILED %s (cycle limit)", test_name);
    end
  end

  // COMMON TEST STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset(int cycles = 8);
    #0.4;
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic send_token(car_tb_draw_t draw, bit last = 1'b1);
    front.token(draw, last);
  endtask

  // Wait for the input to empty and every expected packet to arrive
  task automatic drain(int limit = 200_000);
    int waited = 0;
    while (!front_idle() && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    while (sb.outstanding() > 0 && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= limit) begin
      tb_fail($sformatf("drain: %0d beats unsent, %0d packets outstanding after %0d cycles",
                        front.beats.size(), sb.outstanding(), limit));
    end
    repeat (80) @(posedge clk_i);
  endtask

  task automatic set_viewport(int x0, int y0, int w, int h);
    apb_write(CarRegVpOrigin, {2'b00, 14'(y0), 2'b00, 14'(x0)});
    apb_write(CarRegVpSize, {1'b0, 15'(h), 1'b0, 15'(w)});
  endtask

  task automatic set_scissor(bit enable, int x0, int y0, int x1, int y1);
    apb_write(CarRegScCtrl, {31'd0, enable});
    apb_write(CarRegScMin, {1'b0, 15'(y0), 1'b0, 15'(x0)});
    apb_write(CarRegScMax, {1'b0, 15'(y1), 1'b0, 15'(x1)});
  endtask

  task automatic set_pattern(int sx[4], int sy[4]);
    apb_write(CarRegSample01, {8'(sy[1]), 8'(sx[1]), 8'(sy[0]), 8'(sx[0])});
    apb_write(CarRegSample23, {8'(sy[3]), 8'(sx[3]), 8'(sy[2]), 8'(sx[2])});
  endtask

  // Clip rectangle of the committed set, in pixels, for the output pixel check
  task automatic clip_from_committed();
    clip_x0 = int'(committed_q.vp_x0);
    clip_y0 = int'(committed_q.vp_y0);
    clip_x1 = int'(committed_q.vp_x0) + int'(committed_q.vp_w) - 1;
    clip_y1 = int'(committed_q.vp_y0) + int'(committed_q.vp_h) - 1;
    if (committed_q.sc_en) begin
      if (int'(committed_q.sc_x0) > clip_x0) clip_x0 = int'(committed_q.sc_x0);
      if (int'(committed_q.sc_y0) > clip_y0) clip_y0 = int'(committed_q.sc_y0);
      if (int'(committed_q.sc_x1) - 1 < clip_x1) clip_x1 = int'(committed_q.sc_x1) - 1;
      if (int'(committed_q.sc_y1) - 1 < clip_y1) clip_y1 = int'(committed_q.sc_y1) - 1;
    end
    clip_check = 1'b1;
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expected) tb_fail($sformatf("%s reads 0x%08h (%0d), expected 0x%08h (%0d)",
                                              name, value, value, expected, expected));
  endtask

  // Counters, ERR, STATUS and irq_o against the model once the block is idle
  task automatic check_registers();
    check_reg(CarRegCntTriIn, model.cnt_tri_in, "CNT_TRI_IN");
    check_reg(CarRegCntCulled, model.cnt_culled, "CNT_CULLED");
    check_reg(CarRegCntReject, model.cnt_rejected, "CNT_REJECTED");
    check_reg(CarRegCntMalform, model.cnt_malformed, "CNT_MALFORMED");
    check_reg(CarRegCntQuads, model.cnt_quads, "CNT_QUADS");
    check_reg(CarRegCntTokens, model.cnt_tokens, "CNT_TOKENS");
    check_reg(CarRegErr, {29'd0, model.err}, "ERR");
    check_reg(CarRegStatus, 32'd0, "STATUS");
    @(posedge clk_i);
    if (irq_o !== |(model.err & irq_en_q[2:0])) begin
      tb_fail($sformatf("irq_o %b with ERR %03b and IRQ_EN %03b", irq_o, model.err, irq_en_q[2:0]));
    end
  endtask

  task automatic finish_test();
    drain();
    check_registers();
    if (sb.outstanding() != 0) tb_fail($sformatf("%0d expected packets never arrived", sb.outstanding()));
    if (m_axis_tvalid_o === 1'b1) tb_fail("output beat pending after the drain");
    sb.final_report();
    $display("TB-STAT test=%s cycles=%0d in_beats=%0d out_beats=%0d quads=%0d tokens=%0d sb_quads=%0d sb_tokens=%0d",
             test_name, cycle, in_beats, out_beats, out_quads, out_tokens, sb.quads_seen, sb.tokens_seen);
    if (sb.errors != 0) tb_fail($sformatf("scoreboard reported %0d errors", sb.errors));
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s: %0d testbench errors, %0d scoreboard errors", test_name, tb_errors, sb.errors);
    end
  endtask

  function automatic int scaled(int count);
    return scale_count(count, scale_pct);
  endfunction

  `include "car_tb_tests.svh"

  // TEST SELECTION
  initial begin
    int unsigned seed;
    read_test_args("smoke", test_name, seed, scale_pct);
    case (test_name)
      "random", "perf_single", "perf_large": watchdog_limit = 100_000 + 10_000 * longint'(scale_pct);
      default:                               watchdog_limit = 100_000 + 2_000 * longint'(scale_pct);
    endcase
    $display("TB: test %s seed %0d scale %0d%%", test_name, seed, scale_pct);
    stage_reset();
    perf_clear();
    reset_cycle_check = test_name == "reset_mid" || test_name == "reset_idle";
    do_reset();
    case (test_name)
      "smoke":             test_smoke();
      "mesh_1x":           test_mesh_1x();
      "mesh_4x":           test_mesh_4x();
      "fan_vertex":        test_fan_vertex();
      "edges_exact":       test_edges_exact();
      "slivers":           test_slivers();
      "zero_area":         test_zero_area();
      "guard_band":        test_guard_band();
      "invalid_vertex":    test_invalid_vertex();
      "cull_modes":        test_cull_modes();
      "clip":              test_clip();
      "malformed":         test_malformed();
      "floor_perspective": test_floor_perspective();
      "horizon_4x":        test_horizon_4x();
      "mode_change":       test_mode_change();
      "regs_race":         test_regs_race();
      "regs":              test_regs();
      "reset_mid":         test_reset_mid();
      "reset_idle":        test_reset_idle();
      "err_clear_race":    test_err_clear_race();
      "cnt_read_race":     test_cnt_read_race();
      "lod_range":         test_lod_range();
      "uv_anchor_span":    test_uv_anchor_span();
      "uv_helper_span":    test_uv_helper_span();
      "uv_tiny":           test_uv_tiny();
      "uv_mixed_sets":     test_uv_mixed_sets();
      "random":            test_random();
      "perf_single":       test_perf_single();
      "perf_large":        test_perf_large();
      "perf_tokens":       test_perf_tokens();
      "bin_mesh":          test_bin_mesh();
      "bin_clip":          test_bin_clip();
      "bin_ids":           test_bin_ids();
      "bin_off":           test_bin_off();
      "bin_ordinary":      test_bin_ordinary();
      "bin_enable":        test_bin_enable();
      "bin_random":        test_bin_random();
      "perf_bin_tokens":   test_perf_bin_tokens();
      "fill_rect":         test_fill_rect();
      "w_scale":           test_w_scale();
      "depth_range":       test_depth_range();
      "pre_token":         test_pre_token();
      "prim_wrap":         test_prim_wrap();
      "sink_pulses":       test_sink_pulses();
      "cull_zero":         test_cull_zero();
      "lod_clamp":         test_lod_clamp();
      "commit_stall":      test_commit_stall();
      "framing_fuzz":      test_framing_fuzz();
      "far_interp":        test_far_interp();
      "snap_ties":         test_snap_ties();
      "reset_packet":      test_reset_packet();
      "reset_short":       test_reset_short();
      "status_lag":        test_status_lag();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
