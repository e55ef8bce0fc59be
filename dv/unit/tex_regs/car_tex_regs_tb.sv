// Unit testbench of the texture unit's registers, commit sequence and descriptor check.
module car_tex_regs_tb;

  import car_pkg::*;
  import car_tex_pkg::*;
  import car_tb_common_pkg::*;

  localparam longint MaxCycles   = 2_000_000;
  localparam int     SequenceMax = 160;   // cycles of a sequence after the drain

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  // DUT
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic                 [CarApbAddrW-1:0]                 paddr;
  logic                 [CarApbDataW-1:0]                 pwdata;
  logic                 [3:0]                             pstrb;
  logic                 [2:0]                             pprot;
  logic                 [CarApbDataW-1:0]                 prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  logic                                                   irq;
  car_tex_desc_t        [CarTexSlots-1:0]                 desc;
  car_tex_level_entry_t [CarTexSlots-1:0][CarTexLevels-1:0] levels;
  logic                                                   hold;
  logic                                                   invalidate;
  logic                                                   empty;
  car_tex_events_t                                        events;
  car_tex_events_t                                        random_events;
  car_tex_events_t                                        manual_events;

  assign events = random_events | manual_events;

  car_tex_regs u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .desc_o      (desc),
      .levels_o    (levels),
      .hold_o      (hold),
      .invalidate_o(invalidate),
      .empty_i     (empty),
      .events_i    (events)
  );

  // MODEL
  typedef logic [CarApbDataW-1:0] word_t;

  // Bits of each descriptor word that a register keeps
  function automatic word_t word_mask(int k);
    unique case (k)
      0:       return 32'hffff_ffff;
      1:       return 32'h0000_00ff;
      2:       return 32'h7fff_7fff;
      3:       return 32'h003f_ffff;
      4:       return 32'h0000_ffff;
      5:       return 32'hffff_ffff;
      6:       return 32'hffff_ffff;
      default: return 32'h0000_0000;
    endcase
  endfunction

  word_t staged[CarTexSlots][CarTexDescWords];
  word_t committed[CarTexSlots][CarTexDescWords];
  int    errors = 0;
  longint cycle = 0;
  int    invalidates = 0;
  longint count_model[CarTexCounters];
  bit    err_model[CarTexErrBits];

  typedef struct {
    longint offset[CarTexLevels + 1];
    longint bpr[CarTexLevels];
    bit     fail;
    bit     enable;
  } slot_model_t;

  function automatic slot_model_t check_model(word_t w[CarTexDescWords]);
    slot_model_t m;
    longint base = {w[1][7:0], w[0]};
    int     width = int'(w[2][14:0]);
    int     height = int'(w[2][30:16]);
    int     format = int'(w[3][3:1]);
    bit     srgb = w[3][4];
    int     mip = int'(w[3][12:11]);
    int     count = int'(w[3][16:13]);
    int     aniso = int'(w[3][21:17]);
    int     larger = width > height ? width : height;
    int     floor_log2 = 0;
    int     block_bytes = format == 0 ? 64 : format == 5 ? 16 : 32;
    m.enable = w[3][0];
    m.offset[0] = 0;
    for (int level = 0; level < CarTexLevels; level++) begin
      longint level_w = (width >> level) > 0 ? (width >> level) : 1;
      longint level_h = (height >> level) > 0 ? (height >> level) : 1;
      longint bx = (level_w + 3) / 4;
      longint by = (level_h + 3) / 4;
      m.bpr[level] = bx;
      m.offset[level+1] = m.offset[level] + (bx * by * block_bytes + 63) / 64;
    end
    while ((2 << floor_log2) <= larger) floor_log2++;
    m.fail = width == 0 || width > 16384 || height == 0 || height > 16384 || format >= 6 ||
             (srgb && format != 0) || mip == 3 || count == 0 || count > 1 + floor_log2 ||
             aniso == 0 || aniso > 16 || base[5:0] != 0 ||
             base + 64 * m.offset[count] > (longint'(1) << 40);
    return m;
  endfunction

  // APB DRIVER
  // Signals change at the falling edge; an access completes at the rising edge of its access phase.
  task automatic apb_setup(bit write, logic [11:0] addr, word_t data, logic [3:0] strb);
    @(negedge clk_i);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr | 12'(rng.range(0, 3));
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'(rng.range(0, 7));
  endtask

  task automatic apb_finish(output word_t rdata, output bit error);
    @(negedge clk_i);
    penable = 1'b1;
    while (pready !== 1'b1) @(negedge clk_i);
    @(posedge clk_i);
    rdata = prdata;
    error = pslverr;
    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb(bit write, logic [11:0] addr, word_t data, logic [3:0] strb,
                     output word_t rdata, output bit error);
    apb_setup(write, addr, data, strb);
    apb_finish(rdata, error);
  endtask

  task automatic reg_write(logic [11:0] addr, word_t data, logic [3:0] strb = 4'hf,
                           bit expect_error = 0);
    word_t rdata;
    bit    error;
    apb(1'b1, addr, data, strb, rdata, error);
    if (error !== expect_error) begin
      $display("ERROR cycle %0d: write of 0x%03h pslverr %0b, expected %0b", cycle, addr, error,
               expect_error);
      errors++;
    end
  endtask

  task automatic reg_expect(logic [11:0] addr, word_t expected, bit expect_error = 0);
    word_t rdata;
    bit    error;
    apb(1'b0, addr, rng.u32(), 4'h0, rdata, error);
    if (rdata !== expected || error !== expect_error) begin
      $display("ERROR cycle %0d: read of 0x%03h gave 0x%08h pslverr %0b, expected 0x%08h %0b",
               cycle, addr, rdata, error, expected, expect_error);
      errors++;
    end
  endtask

  function automatic logic [11:0] desc_addr(int slot, int k);
    return 12'(CarTexRegDescBase + 32 * slot + 4 * k);
  endfunction

  task automatic desc_write(int slot, int k, word_t data, logic [3:0] strb = 4'hf);
    word_t strobe;
    for (int lane = 0; lane < 4; lane++) strobe[8*lane+:8] = {8{strb[lane]}};
    reg_write(desc_addr(slot, k), data, strb);
    staged[slot][k] = ((staged[slot][k] & ~strobe) | (data & strobe)) & word_mask(k);
  endtask

  // MONITORS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (invalidate) invalidates++;
      if (cycle > MaxCycles) begin
        $display("ERROR: watchdog at cycle %0d", cycle);
        $display("TEST FAILED");
        $fatal(1, "test failed");
      end
    end
  end

  // Random counter events, counted by the model
  bit events_on = 1'b0;

  always @(negedge clk_i) begin
    random_events = '0;
    if (events_on) begin
      random_events = car_tex_events_t'(rng.u32());
      for (int index = 0; index < CarTexCounters; index++) begin
        bit pulse;
        unique case (index)
          0: pulse = random_events.request;
          1: pulse = random_events.probe;
          2: pulse = random_events.lookup;
          3: pulse = random_events.miss;
          4: pulse = random_events.fill_beat;
          5: pulse = random_events.stall_set;
          6: pulse = random_events.malformed;
          7: pulse = random_events.invalid;
          default: pulse = random_events.mem_error;
        endcase
        count_model[index] += longint'(pulse);
      end
      if (random_events.malformed) err_model[CarTexErrMalformed] = 1;
      if (random_events.invalid) err_model[CarTexErrInvalid] = 1;
      if (random_events.mem_error) err_model[CarTexErrMemory] = 1;
    end
  end

  // CHECKS OF A COMMITTED SET
  task automatic check_committed(string name);
    word_t slot_ok = '0;
    word_t desc_err = '0;
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      slot_model_t m = check_model(committed[slot]);
      bit valid = m.enable && !m.fail;
      car_tex_desc_t d = desc[slot];
      slot_ok[slot] = valid;
      desc_err[slot] = m.enable && m.fail;
      if (d.valid !== valid) begin
        $display("ERROR %s: slot %0d valid %0b, expected %0b", name, slot, d.valid, valid);
        errors++;
      end
      if (valid) begin
        word_t w[CarTexDescWords] = committed[slot];
        if (d.base !== {w[1][7:0], w[0]} || d.width_m1 !== 14'(w[2][14:0] - 1) ||
            d.height_m1 !== 14'(w[2][30:16] - 1) || d.levels_m1 !== 4'(w[3][16:13] - 1) ||
            d.format !== car_tex_format_e'(w[3][3:1]) || d.srgb !== w[3][4] ||
            d.wrap_u !== car_tex_wrap_e'(w[3][6:5]) || d.wrap_v !== car_tex_wrap_e'(w[3][8:7]) ||
            d.mag_filter !== car_tex_filter_e'(w[3][9]) ||
            d.min_filter !== car_tex_filter_e'(w[3][10]) || d.mip !== car_tex_mip_e'(w[3][12:11]) ||
            d.max_aniso !== w[3][21:17] || d.lod_bias !== w[4][15:0] ||
            d.min_lod !== w[5][15:0] || d.max_lod !== w[5][31:16] || d.border !== w[6]) begin
          $display("ERROR %s: slot %0d descriptor fields differ", name, slot);
          errors++;
        end
        for (int level = 0; level < int'(w[3][16:13]); level++) begin
          if (levels[slot][level].offset !== CarTexOffsetW'(m.offset[level]) ||
              levels[slot][level].bpr !== CarTexBprW'(m.bpr[level])) begin
            $display("ERROR %s: slot %0d level %0d offset %0d bpr %0d, expected %0d %0d", name,
                     slot, level, levels[slot][level].offset, levels[slot][level].bpr,
                     m.offset[level], m.bpr[level]);
            errors++;
          end
        end
      end
    end
    reg_expect(CarTexRegSlotOk, slot_ok);
    reg_expect(CarTexRegDescErr, desc_err);
  endtask

  // One sequence with the unit drained after drain_cycles; returns the cycles after the drain
  task automatic run_sequence(word_t ctrl, int drain_cycles, output int after_drain);
    longint drained;
    int     pulses = invalidates;
    empty = 1'b0;
    reg_write(CarTexRegCtrl, ctrl);
    if (hold !== 1'b1) begin
      $display("ERROR cycle %0d: no hold after the control write", cycle);
      errors++;
    end
    repeat (drain_cycles) begin
      @(negedge clk_i);
      if (invalidate) begin
        $display("ERROR cycle %0d: invalidate before the drain", cycle);
        errors++;
      end
    end
    if (ctrl[0]) begin
      for (int slot = 0; slot < CarTexSlots; slot++) committed[slot] = staged[slot];
    end
    @(negedge clk_i);
    empty   = 1'b1;
    drained = cycle;
    while (hold === 1'b1) @(negedge clk_i);
    after_drain = int'(cycle - drained);
    if (invalidates != pulses + 1) begin
      $display("ERROR cycle %0d: %0d invalidate pulses, expected one", cycle, invalidates - pulses);
      errors++;
    end
    if (after_drain > SequenceMax) begin
      $display("ERROR cycle %0d: sequence took %0d cycles after the drain", cycle, after_drain);
      errors++;
    end
  endtask

  // A valid descriptor of random shape
  function automatic void random_valid(output word_t w[CarTexDescWords]);
    int width = rng.chance(20) ? rng.range(1, 16384) : 1 << rng.range(0, 14);
    int height = rng.chance(20) ? rng.range(1, 16384) : rng.range(1, 300);
    int larger = width > height ? width : height;
    int floor_log2 = 0;
    int format = rng.range(0, 5);
    while ((2 << floor_log2) <= larger) floor_log2++;
    w[0] = {rng.u32()[31:6], 6'b0};
    w[1] = 32'(rng.range(0, 200));
    w[2] = {1'b0, 15'(height), 1'b0, 15'(width)};
    w[3] = {10'b0, 5'(rng.range(1, 16)), 4'(rng.range(1, 1 + floor_log2)), 2'(rng.range(0, 2)),
            1'(rng.range(0, 1)), 1'(rng.range(0, 1)), 2'(rng.range(0, 3)), 2'(rng.range(0, 3)),
            format == 0 ? 1'(rng.range(0, 1)) : 1'b0, 3'(format), 1'b1};
    w[4] = rng.u32() & 32'hffff;
    w[5] = rng.u32();
    w[6] = rng.u32();
    w[7] = '0;
  endfunction

  task automatic write_slot(int slot, word_t w[CarTexDescWords]);
    for (int k = 0; k < CarTexDescWords; k++) desc_write(slot, k, w[k]);
  endtask

  // One failing field on a valid descriptor, or a boundary that passes
  function automatic void break_descriptor(int kind, inout word_t w[CarTexDescWords]);
    unique case (kind)
      0: w[2][14:0] = 15'd0;
      1: w[2][30:16] = 15'd16385;
      2: w[3][3:1] = 3'(rng.range(6, 7));
      3: begin
        w[3][3:1] = 3'(rng.range(1, 5));
        w[3][4] = 1'b1;
      end
      4: w[3][12:11] = 2'd3;
      5: w[3][16:13] = 4'd0;
      6: begin
        w[2] = {1'b0, 15'd4, 1'b0, 15'd300};
        w[3][16:13] = 4'd10;
      end
      7: w[3][21:17] = 5'd0;
      8: w[3][21:17] = 5'(rng.range(17, 31));
      9: w[0][5:0] = 6'(rng.range(1, 63));
      10: begin
        // End of the texture one 64-byte unit past 2^40
        slot_model_t m;
        w[1] = '0;
        w[0] = '0;
        m = check_model(w);
        {w[1][7:0], w[0]} = 40'((longint'(1) << 40) - 64 * m.offset[w[3][16:13]] + 64);
      end
      11: begin
        // Boundaries that pass: 16384 wide, all levels, anisotropy 16, ending at 2^40
        slot_model_t m;
        w[2] = {1'b0, 15'd3, 1'b0, 15'd16384};
        w[3][16:13] = 4'd15;
        w[3][21:17] = 5'd16;
        w[1] = '0;
        w[0] = '0;
        m = check_model(w);
        {w[1][7:0], w[0]} = 40'((longint'(1) << 40) - 64 * m.offset[15]);
      end
      default: w[3][0] = 1'b0;
    endcase
  endfunction

  // SEQUENCE
  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned scale_pct;
    int          after;
    word_t       rdata;
    bit          error;

    scale_pct = 100;
    read_test_args("tex_regs", test_name, seed, scale_pct);
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    empty = 1;
    manual_events = '0;
    foreach (count_model[index]) count_model[index] = 0;
    foreach (err_model[index]) err_model[index] = 0;
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      for (int k = 0; k < CarTexDescWords; k++) begin
        staged[slot][k] = '0;
        committed[slot][k] = '0;
      end
    end
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    // Reset values and the map
    reg_expect(CarTexRegId, CarTexId);
    reg_expect(CarTexRegStatus, 32'h0);
    reg_expect(CarTexRegCtrl, 32'h0);
    reg_expect(CarTexRegSlotOk, 32'h0);
    reg_expect(CarTexRegDescErr, 32'h0);
    reg_expect(CarTexRegErr, 32'h0);
    reg_expect(CarTexRegIrqEn, 32'h0);
    for (int index = 0; index < CarTexCounters; index++) reg_expect(12'(CarTexRegCntReq + 4 * index), 0);
    reg_expect(12'h01c, 0, 1);
    reg_expect(12'h03c, 0, 1);
    reg_expect(12'h064, 0, 1);
    reg_expect(12'h0fc, 0, 1);
    reg_expect(12'h200, 0, 1);
    reg_expect(12'hffc, 0, 1);
    reg_write(12'h064, rng.u32(), 4'hf, 1);
    reg_write(CarTexRegId, rng.u32(), 4'hf, 1);
    reg_write(CarTexRegStatus, rng.u32(), 4'hf, 1);
    reg_write(CarTexRegSlotOk, rng.u32(), 4'hf, 1);
    reg_write(CarTexRegDescErr, rng.u32(), 4'hf, 1);
    reg_write(CarTexRegCntProbe, rng.u32(), 4'hf, 1);
    reg_expect(CarTexRegId, CarTexId);
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      for (int k = 0; k < CarTexDescWords; k++) reg_expect(desc_addr(slot, k), 0);
    end

    // Staged words keep their defined bits, under byte strobes
    for (int index = 0; index < 200; index++) begin
      automatic int slot = rng.range(0, 7);
      automatic int k = rng.range(0, 7);
      desc_write(slot, k, rng.u32(), 4'(rng.range(0, 15)));
      reg_expect(desc_addr(slot, k), staged[slot][k]);
    end
    if (desc[0].valid !== 1'b0 || hold !== 1'b0) begin
      $display("ERROR: staging changed the committed set or held the input");
      errors++;
    end

    // Commits of valid descriptors and of each failing case
    for (int round = 0; round < 14; round++) begin
      for (int slot = 0; slot < CarTexSlots; slot++) begin
        word_t w[CarTexDescWords];
        random_valid(w);
        if (rng.chance(50)) break_descriptor(round < 13 ? round : rng.range(0, 12), w);
        write_slot(slot, w);
      end
      run_sequence(32'h1, rng.range(0, 40), after);
      check_committed($sformatf("commit %0d", round));
      if (round == 0) $display("sequence: %0d cycles after the drain", after);
      for (int slot = 0; slot < CarTexSlots; slot++) begin
        automatic slot_model_t m = check_model(committed[slot]);
        if (m.enable && m.fail) err_model[CarTexErrDesc] = 1;
      end
    end

    // Every failing case on every slot in one commit, each alone
    for (int kind = 0; kind < 13; kind++) begin
      for (int slot = 0; slot < CarTexSlots; slot++) begin
        word_t w[CarTexDescWords];
        random_valid(w);
        break_descriptor(kind, w);
        write_slot(slot, w);
      end
      run_sequence(32'h1, 2, after);
      check_committed($sformatf("check case %0d", kind));
      for (int slot = 0; slot < CarTexSlots; slot++) begin
        automatic slot_model_t m = check_model(committed[slot]);
        if (m.enable && m.fail) err_model[CarTexErrDesc] = 1;
      end
    end

    // Invalidate alone keeps the committed set
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      word_t w[CarTexDescWords];
      random_valid(w);
      write_slot(slot, w);
    end
    run_sequence(32'h3, 5, after);
    check_committed("commit and invalidate");
    desc_write(3, 0, 32'h40);
    run_sequence(32'h2, 5, after);
    check_committed("invalidate only");

    // A second write before the copy cycle merges: one pulse, and a commit if either asked
    desc_write(1, 3, 32'h0);
    empty = 1'b0;
    reg_write(CarTexRegCtrl, 32'h2);
    repeat (10) @(negedge clk_i);
    reg_write(CarTexRegCtrl, 32'h1);
    reg_write(CarTexRegCtrl, 32'h0);
    for (int slot = 0; slot < CarTexSlots; slot++) committed[slot] = staged[slot];
    begin
      int pulses;
      pulses = invalidates;
      @(negedge clk_i);
      empty = 1'b1;
      while (hold === 1'b1) @(negedge clk_i);
      if (invalidates != pulses + 1) begin
        $display("ERROR: merged sequence gave %0d invalidate pulses", invalidates - pulses);
        errors++;
      end
    end
    check_committed("merged");

    // A write after the copy cycle queues a second sequence; the input stays held between them
    begin
      int     pulses;
      longint low_hold;
      pulses   = invalidates;
      low_hold = 0;
      desc_write(2, 3, 32'h0);
      empty = 1'b1;
      reg_write(CarTexRegCtrl, 32'h1);
      repeat (20) @(negedge clk_i);
      desc_write(5, 3, 32'h0);
      reg_write(CarTexRegCtrl, 32'h1);
      while (invalidates < pulses + 2) begin
        @(negedge clk_i);
        if (invalidates < pulses + 2 && hold !== 1'b1) low_hold++;
      end
      @(negedge clk_i);
      if (low_hold != 0 || invalidates != pulses + 2) begin
        $display("ERROR: queued sequence: %0d pulses, hold low %0d cycles", invalidates - pulses,
                 low_hold);
        errors++;
      end
      while (hold === 1'b1) @(negedge clk_i);
      for (int slot = 0; slot < CarTexSlots; slot++) committed[slot] = staged[slot];
      check_committed("queued");
    end

    // A staging write that completes in the copy cycle is not part of the copy
    begin
      word_t original[CarTexDescWords];
      random_valid(original);
      write_slot(4, original);
      empty = 1'b0;
      reg_write(CarTexRegCtrl, 32'h1);
      for (int slot = 0; slot < CarTexSlots; slot++) committed[slot] = staged[slot];
      while (u_dut.settle_q != '0) @(negedge clk_i);
      // Setup phase now; the drain is seen at this edge, so the access phase is the copy cycle
      apb_setup(1'b1, desc_addr(4, 4), 32'h1234, 4'hf);
      empty = 1'b1;
      apb_finish(rdata, error);
      staged[4][4] = 32'h1234;
      while (hold === 1'b1) @(negedge clk_i);
      check_committed("write in the copy cycle");
      reg_expect(desc_addr(4, 4), 32'h1234);
    end

    // A control write that completes in the copy cycle queues a second sequence
    begin
      int pulses;
      desc_write(6, 3, 32'h0);
      empty = 1'b0;
      reg_write(CarTexRegCtrl, 32'h1);
      for (int slot = 0; slot < CarTexSlots; slot++) committed[slot] = staged[slot];
      pulses = invalidates;
      while (u_dut.settle_q != '0) @(negedge clk_i);
      apb_setup(1'b1, CarTexRegCtrl, 32'h2, 4'h1);
      empty = 1'b1;
      apb_finish(rdata, error);
      while (hold === 1'b1) @(negedge clk_i);
      if (invalidates != pulses + 2) begin
        $display("ERROR: control write in the copy cycle gave %0d invalidate pulses",
                 invalidates - pulses);
        errors++;
      end
      check_committed("control write in the copy cycle");
    end

    // STATUS while a sequence waits for the drain
    empty = 1'b0;
    repeat (3) @(negedge clk_i);
    reg_expect(CarTexRegStatus, 32'h1);
    reg_write(CarTexRegCtrl, 32'h2);
    reg_expect(CarTexRegStatus, 32'h7);
    empty = 1'b1;
    while (hold === 1'b1) @(negedge clk_i);
    reg_expect(CarTexRegStatus, 32'h0);

    // Counters and error flags under random events
    events_on = 1'b1;
    repeat (scale_count(5000, scale_pct)) @(negedge clk_i);
    events_on = 1'b0;
    repeat (2) @(negedge clk_i);
    for (int index = 0; index < CarTexCounters; index++) begin
      reg_expect(12'(CarTexRegCntReq + 4 * index), 32'(count_model[index]));
    end
    reg_expect(CarTexRegErr, {28'b0, err_model[3], err_model[2], err_model[1], err_model[0]});
    reg_write(CarTexRegIrqEn, 32'h8);
    repeat (2) @(negedge clk_i);
    if (irq !== err_model[3]) begin
      $display("ERROR: irq %0b with the memory error enabled", irq);
      errors++;
    end
    reg_write(CarTexRegErr, 32'hf);
    repeat (2) @(negedge clk_i);
    reg_expect(CarTexRegErr, 32'h0);
    if (irq !== 1'b0) begin
      $display("ERROR: irq high with every flag clear");
      errors++;
    end
    reg_expect(CarTexRegIrqEn, 32'h8);

    // An event in the same cycle as the clear keeps its flag
    apb_setup(1'b1, CarTexRegErr, 32'hf, 4'hf);
    @(negedge clk_i);
    penable = 1'b1;
    manual_events.malformed = 1'b1;
    @(negedge clk_i);
    manual_events = '0;
    psel = 1'b0;
    penable = 1'b0;
    reg_expect(CarTexRegErr, 32'h1);
    reg_write(CarTexRegErr, 32'h1);
    reg_expect(CarTexRegErr, 32'h0);

    $display("invalidate pulses %0d", invalidates);
    unit_finish(errors);
  end

endmodule
