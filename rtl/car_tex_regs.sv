// APB4 registers of the texture unit: staged descriptors, commit and invalidate, level table, errors, counters.
module car_tex_regs
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     psel_i,
    input  logic                                                     penable_i,
    input  logic                                                     pwrite_i,
    input  logic                 [CarApbAddrW-1:0]                   paddr_i,
    input  logic                 [CarApbDataW-1:0]                   pwdata_i,
    input  logic                 [            3:0]                   pstrb_i,
    input  logic                 [            2:0]                   pprot_i,
    output logic                 [CarApbDataW-1:0]                   prdata_o,
    output logic                                                     pready_o,
    output logic                                                     pslverr_o,
    output logic                                                     irq_o,
    output car_tex_desc_t        [CarTexSlots-1:0]                   desc_o,
    output car_tex_level_entry_t [CarTexSlots-1:0][CarTexLevels-1:0] levels_o,
    output logic                                                     hold_o,
    output logic                                                     invalidate_o,
    input  logic                                                     empty_i,
    input  car_tex_events_t                                          events_i
);

  `include "car_assert.svh"

  localparam int unsigned CountW = 32;
  localparam int unsigned HoldSettle = 4;  // cycles from hold to the first look at empty_i
  localparam int unsigned SettleW = $clog2(HoldSettle + 1);
  localparam int unsigned Steps = CarTexSlots * CarTexLevels;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned FlushCycles = 4;  // level pipeline and check stage after the last step
  localparam int unsigned BlocksW = CarTexBprW + 1;  // blocks per row of an unchecked size
  localparam int unsigned BlocksMax = 1 << (CarTexSizeW - 2);  // ceil(32,767 / 4)
  // BX_l and BY_l are at most 2^13, so the product takes one bit less than two operands. The
  // unused top bit ended the multiplier's carry chain and missed the clock by a few picoseconds.
  localparam int unsigned ProductW = 2 * BlocksW - 1;
  localparam int unsigned RunW = 2 * BlocksW;  // sum of every level, below 2^28 for any size field
  localparam int unsigned EndW = CarTexAddrW + 1;

  // Descriptor word 3
  typedef struct packed {
    car_tex_aniso_t          aniso;
    logic [CarTexLevelW-1:0] levels;
    car_tex_mip_e            mip;
    car_tex_filter_e         min_filter;
    car_tex_filter_e         mag_filter;
    car_tex_wrap_e           wrap_v;
    car_tex_wrap_e           wrap_u;
    logic                    srgb;
    car_tex_format_e         format;
    logic                    enable;
  } raw_control_t;

  // Descriptor as software wrote it, unused bits dropped
  typedef struct packed {
    logic [CarTexAddrW-1:0] base;
    logic [CarTexSizeW-1:0] height;
    logic [CarTexSizeW-1:0] width;
    raw_control_t           control;
    logic [CarLodW-1:0]     lod_bias;
    logic [CarLodW-1:0]     max_lod;
    logic [CarLodW-1:0]     min_lod;
    logic [31:0]            border;
  } raw_desc_t;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqDrain,
    SeqCopy,
    SeqLevels,
    SeqCheck,
    SeqInvalidate
  } seq_e;

  function automatic logic [31:0] desc_word(raw_desc_t raw, logic [2:0] word);
    unique case (word)
      3'd0:    return raw.base[31:0];
      3'd1:    return {24'b0, raw.base[CarTexAddrW-1:32]};
      3'd2:    return {1'b0, raw.height, 1'b0, raw.width};
      3'd3:    return {10'b0, raw.control};
      3'd4:    return {16'b0, raw.lod_bias};
      3'd5:    return {raw.max_lod, raw.min_lod};
      3'd6:    return raw.border;
      default: return '0;
    endcase
  endfunction

  // ACCESS DECODE
  logic                   wr;
  logic [CarApbAddrW-1:0] addr;
  logic [           31:0] strobe_mask;
  logic                   desc_block;
  logic [CarTexSlotW-1:0] desc_slot;
  logic [            2:0] desc_word_index;
  logic                   counter_block;
  logic [            3:0] counter_index;
  logic                   mapped;
  logic                   read_only;
  logic [           31:0] read_value;

  car_apb_access u_access (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pstrb_i      (pstrb_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .write_o      (wr),
      .addr_o       (addr),
      .strobe_mask_o(strobe_mask),
      .mapped_i     (mapped),
      .read_only_i  (read_only),
      .read_value_i (read_value)
  );

  assign desc_block      = (addr[CarApbAddrW-1:8] == CarTexRegDescBase[CarApbAddrW-1:8]);
  assign desc_slot       = addr[7:5];
  assign desc_word_index = addr[4:2];
  assign counter_block   = (addr >= CarTexRegCntReq) && (addr <= CarTexRegCntMemEr);
  assign counter_index   = 4'((addr - CarTexRegCntReq) >> 2);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    if (desc_block) begin
      mapped = 1'b1;
    end else if (counter_block) begin
      read_only = 1'b1;
    end else begin
      unique case (addr)
        CarTexRegId, CarTexRegStatus, CarTexRegSlotOk, CarTexRegDescErr: begin
          read_only = 1'b1;
        end
        CarTexRegCtrl, CarTexRegErr, CarTexRegIrqEn: begin
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // STAGED DESCRIPTORS
  raw_desc_t [CarTexSlots-1:0] staged_q;
  logic      [           31:0] staged_word;
  logic      [           31:0] write_value;

  assign staged_word = desc_word(staged_q[desc_slot], desc_word_index);
  assign write_value = car_apb_merge(staged_word, pwdata_i, strobe_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (wr && desc_block) begin
      unique case (desc_word_index)
        3'd0: staged_q[desc_slot].base[31:0] <= write_value;
        3'd1: staged_q[desc_slot].base[CarTexAddrW-1:32] <= write_value[7:0];
        3'd2: begin
          staged_q[desc_slot].width  <= write_value[CarTexSizeW-1:0];
          staged_q[desc_slot].height <= write_value[16+:CarTexSizeW];
        end
        3'd3: staged_q[desc_slot].control <= raw_control_t'(write_value[21:0]);
        3'd4: staged_q[desc_slot].lod_bias <= write_value[15:0];
        3'd5: begin
          staged_q[desc_slot].min_lod <= write_value[15:0];
          staged_q[desc_slot].max_lod <= write_value[31:16];
        end
        3'd6: staged_q[desc_slot].border <= write_value;
        default: begin
        end
      endcase
    end
  end

  // MAINTENANCE SEQUENCE
  // A write before the copy cycle merges into the pending sequence; one from the copy cycle on
  // queues a second sequence, which starts without opening the input.
  seq_e               seq_q;
  logic               ctrl_go;
  logic               ctrl_commit;
  logic               commit_q;
  logic               queued_q;
  logic               queued_commit_q;
  logic [SettleW-1:0] settle_q;
  logic [  StepW-1:0] step_q;
  logic               issuing_q;
  logic [        2:0] flush_q;
  logic               step_last;
  logic               copy;

  assign ctrl_go     = wr && (addr == CarTexRegCtrl) && pstrb_i[0] && (pwdata_i[0] || pwdata_i[1]);
  assign ctrl_commit = ctrl_go && pwdata_i[0];
  assign step_last   = (32'(step_q) == Steps - 1);
  assign copy        = (seq_q == SeqCopy) && commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= SeqIdle;
      commit_q        <= 1'b0;
      queued_q        <= 1'b0;
      queued_commit_q <= 1'b0;
      settle_q        <= '0;
      step_q          <= '0;
      issuing_q       <= 1'b0;
      flush_q         <= '0;
    end else begin
      unique case (seq_q)
        SeqIdle: begin
          if (ctrl_go) begin
            seq_q    <= SeqDrain;
            commit_q <= ctrl_commit;
            settle_q <= SettleW'(HoldSettle);
          end
        end
        SeqDrain: begin
          commit_q <= commit_q || ctrl_commit;
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (empty_i) begin
            seq_q <= SeqCopy;
          end
        end
        SeqCopy: begin
          step_q    <= '0;
          issuing_q <= commit_q;
          flush_q   <= 3'(FlushCycles);
          seq_q     <= commit_q ? SeqLevels : SeqInvalidate;
        end
        SeqLevels: begin
          if (issuing_q) begin
            step_q    <= step_q + 1'b1;
            issuing_q <= !step_last;
          end else if (flush_q != '0) begin
            flush_q <= flush_q - 1'b1;
          end else begin
            seq_q <= SeqCheck;
          end
        end
        SeqCheck: begin
          seq_q <= SeqInvalidate;
        end
        SeqInvalidate: begin
          if (queued_q || ctrl_go) begin
            seq_q    <= SeqDrain;
            commit_q <= queued_commit_q || ctrl_commit;
            settle_q <= SettleW'(HoldSettle);
          end else begin
            seq_q    <= SeqIdle;
            commit_q <= 1'b0;
          end
        end
        default: begin
          seq_q <= SeqIdle;
        end
      endcase

      if (seq_q == SeqInvalidate) begin
        queued_q        <= 1'b0;
        queued_commit_q <= 1'b0;
      end else if (ctrl_go && (seq_q inside {SeqCopy, SeqLevels, SeqCheck})) begin
        queued_q        <= 1'b1;
        queued_commit_q <= queued_commit_q || ctrl_commit;
      end
    end
  end

  // The hold leaves with the CTRL write itself, so the input takes no new packet in the cycle
  // after the access, which a registered hold alone would let through.
  assign hold_o       = (seq_q != SeqIdle) || ctrl_go;
  assign invalidate_o = (seq_q == SeqInvalidate);

  // COMMITTED SET
  raw_desc_t [CarTexSlots-1:0] committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (copy) begin
      committed_q <= staged_q;
    end
  end

  // LEVEL TABLE
  // Step s works on slot s mod 8 and level s / 8. A slot's running offset is read one stage after
  // its step is issued and written three stages later, so eight steps apart it is always current.
  logic                 [  CarTexSlotW-1:0]                   step_slot;
  logic                 [ CarTexLevelW-1:0]                   step_level;
  logic                                                       step_valid;
  logic                 [  CarTexSizeW-1:0]                   level_width;
  logic                 [  CarTexSizeW-1:0]                   level_height;

  logic                                                       p1_valid_q;
  logic                 [  CarTexSlotW-1:0]                   p1_slot_q;
  logic                 [ CarTexLevelW-1:0]                   p1_level_q;
  logic                 [      BlocksW-1:0]                   p1_bx_q;
  logic                 [      BlocksW-1:0]                   p1_by_q;
  logic                 [              2:0]                   p1_shift_q;

  logic                                                       p2_valid_q;
  logic                 [  CarTexSlotW-1:0]                   p2_slot_q;
  logic                 [ CarTexLevelW-1:0]                   p2_level_q;
  logic                 [   CarTexBprW-1:0]                   p2_bpr_q;
  logic                 [     ProductW-1:0]                   p2_units_q;
  logic                                                       p2_round_q;
  logic                 [         RunW-1:0]                   p2_run_q;
  logic                                                       p2_last_q;

  logic                                                       p3_valid_q;
  logic                 [  CarTexSlotW-1:0]                   p3_slot_q;
  logic                 [ CarTexLevelW-1:0]                   p3_level_q;
  logic                 [   CarTexBprW-1:0]                   p3_bpr_q;
  logic                 [CarTexOffsetW-1:0]                   p3_offset_q;
  logic                 [         RunW-1:0]                   p3_next_q;
  logic                                                       p3_last_q;

  logic                 [     ProductW-1:0]                   product;
  logic                 [     ProductW-1:0]                   level_units;
  logic                                                       units_round;
  logic                 [  CarTexSlots-1:0][        RunW-1:0] run_q;
  logic                 [  CarTexSlots-1:0][        RunW-1:0] end_q;
  car_tex_level_entry_t [  CarTexSlots-1:0][CarTexLevels-1:0] levels_q;

  assign step_slot  = step_q[CarTexSlotW-1:0];
  assign step_level = step_q[StepW-1:CarTexSlotW];
  assign step_valid = (seq_q == SeqLevels) && issuing_q;

  always_comb begin
    logic [CarTexSizeW-1:0] width;
    logic [CarTexSizeW-1:0] height;

    width        = committed_q[step_slot].width >> step_level;
    height       = committed_q[step_slot].height >> step_level;
    level_width  = (width == '0) ? CarTexSizeW'(1) : width;
    level_height = (height == '0) ? CarTexSizeW'(1) : height;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= step_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid) begin
      p1_slot_q  <= step_slot;
      p1_level_q <= step_level;
      p1_bx_q    <= BlocksW'(((CarTexSizeW + 1)'(level_width) + (CarTexSizeW + 1)'(3)) >> 2);
      p1_by_q    <= BlocksW'(((CarTexSizeW + 1)'(level_height) + (CarTexSizeW + 1)'(3)) >> 2);
      p1_shift_q <= car_tex_block_shift(committed_q[step_slot].control.format);
    end
    if (p1_valid_q) begin
      p2_slot_q    <= p1_slot_q;
      p2_level_q   <= p1_level_q;
      p2_bpr_q     <= CarTexBprW'(p1_bx_q);
      p2_units_q   <= level_units;
      p2_round_q   <= units_round;
      p2_run_q     <= run_q[p1_slot_q];
      p2_last_q    <= (p1_level_q + 1'b1 == committed_q[p1_slot_q].control.levels);
    end
    if (p2_valid_q) begin
      p3_slot_q <= p2_slot_q;
      p3_level_q <= p2_level_q;
      p3_bpr_q <= p2_bpr_q;
      p3_offset_q <= CarTexOffsetW'(p2_run_q);
      p3_next_q <= p2_run_q + RunW'(p2_units_q) + RunW'(p2_round_q);
      p3_last_q <= p2_last_q;
    end
  end

  // Blocks of K bytes in 64-byte units, rounded up: the dropped bits become the carry into the
  // running sum, so the sum stage has one carry chain. The shift follows the multiply in its
  // stage, so that the sum starts from flops.
  assign product = p1_bx_q * p1_by_q;

  always_comb begin
    unique case (p1_shift_q)
      3'd6: begin
        level_units = product;
        units_round = 1'b0;
      end
      3'd5: begin
        level_units = product >> 1;
        units_round = product[0];
      end
      default: begin
        level_units = product >> 2;
        units_round = |product[1:0];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= '0;
      end_q    <= '0;
      levels_q <= '0;
    end else if (copy) begin
      run_q <= '0;
      end_q <= '0;
    end else if (p3_valid_q) begin
      run_q[p3_slot_q] <= p3_next_q;
      levels_q[p3_slot_q][p3_level_q].offset <= p3_offset_q;
      levels_q[p3_slot_q][p3_level_q].bpr    <= p3_bpr_q;
      if (p3_last_q) begin
        end_q[p3_slot_q] <= p3_next_q;
      end
    end
  end

  assign levels_o = levels_q;

  // DESCRIPTOR CHECK
  logic [CarTexSlots-1:0] bad_q;
  logic [CarTexSlots-1:0] slot_ok_q;
  logic [CarTexSlots-1:0] desc_err_q;
  logic [CarTexSlots-1:0] enabled;
  logic                   check;
  logic                   desc_error_event;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      logic            [ CarTexSizeW-1:0] width;
      logic            [ CarTexSizeW-1:0] height;
      logic            [ CarTexSizeW-1:0] larger;
      car_tex_format_e                    format;
      logic            [CarTexLevelW-1:0] levels;
      car_tex_aniso_t                     aniso;
      int unsigned                        log2_larger;
      logic            [        EndW-1:0] texture_end;
      logic                               size_bad;
      logic                               format_bad;
      logic                               mip_bad;
      logic                               levels_bad;
      logic                               aniso_bad;
      logic                               align_bad;
      logic                               end_bad;

      width = committed_q[slot].width;
      height = committed_q[slot].height;
      larger = (width > height) ? width : height;
      log2_larger = 0;
      for (int bit_index = 0; bit_index < CarTexSizeW; bit_index++) begin
        if (larger[bit_index]) begin
          log2_larger = bit_index;
        end
      end
      texture_end = EndW'(committed_q[slot].base) + (EndW'(end_q[slot]) << 6);

      size_bad   = (width == '0) || (32'(width) > CarTexSizeMax) ||
                   (height == '0) || (32'(height) > CarTexSizeMax);
      format = committed_q[slot].control.format;
      levels = committed_q[slot].control.levels;
      aniso = committed_q[slot].control.aniso;
      format_bad = (format inside {CarTexFmtRsvd6, CarTexFmtRsvd7}) ||
                   (committed_q[slot].control.srgb && (format != CarTexFmtRgba8));
      mip_bad = (committed_q[slot].control.mip == CarTexMipRsvd);
      levels_bad = (levels == '0) || (32'(levels) > 1 + log2_larger);
      aniso_bad = (aniso == '0) || (32'(aniso) > CarTexAnisoMax);
      align_bad = (committed_q[slot].base[5:0] != '0);
      end_bad = texture_end[CarTexAddrW] && (texture_end[CarTexAddrW-1:0] != '0);
      bad_q[slot] <= size_bad || format_bad || mip_bad || levels_bad || aniso_bad || align_bad ||
                     end_bad;
    end
  end

  always_comb begin
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      enabled[slot] = committed_q[slot].control.enable;
    end
  end

  assign check            = (seq_q == SeqCheck);
  assign desc_error_event = check && |(enabled & bad_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ok_q  <= '0;
      desc_err_q <= '0;
    end else if (copy) begin
      slot_ok_q <= '0;
    end else if (check) begin
      slot_ok_q  <= enabled & ~bad_q;
      desc_err_q <= enabled & bad_q;
    end
  end

  // COMMITTED DESCRIPTORS
  always_comb begin
    for (int slot = 0; slot < CarTexSlots; slot++) begin
      raw_desc_t raw;

      raw = committed_q[slot];
      desc_o[slot] = '{
          valid: slot_ok_q[slot],
          base: raw.base,
          width_m1: CarTexDimW'(raw.width - 1'b1),
          height_m1: CarTexDimW'(raw.height - 1'b1),
          levels_m1: raw.control.levels - 1'b1,
          format: raw.control.format,
          srgb: raw.control.srgb,
          wrap_u: raw.control.wrap_u,
          wrap_v: raw.control.wrap_v,
          mag_filter: raw.control.mag_filter,
          min_filter: raw.control.min_filter,
          mip: raw.control.mip,
          max_aniso: raw.control.aniso,
          lod_bias: raw.lod_bias,
          min_lod: raw.min_lod,
          max_lod: raw.max_lod,
          border: raw.border
      };
    end
  end

  // ERRORS, INTERRUPT AND COUNTERS
  logic            [ CarTexErrBits-1:0]             err_set;
  logic            [ CarTexErrBits-1:0]             err;
  logic            [ CarTexErrBits-1:0]             irq_en;
  logic                                             err_write;
  logic                                             irq_en_write;
  logic            [CarTexCounters-1:0][       0:0] count_step;
  logic            [CarTexCounters-1:0][CountW-1:0] count;

  // The pulses come from deep inside the other units, so they are registered before they count.
  car_tex_events_t                                  events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  assign err_set[CarTexErrMalformed] = events_q.malformed;
  assign err_set[CarTexErrInvalid]   = events_q.invalid;
  assign err_set[CarTexErrDesc]      = desc_error_event;
  assign err_set[CarTexErrMemory]    = events_q.mem_error;
  assign err_write                   = wr && (addr == CarTexRegErr);
  assign irq_en_write                = wr && (addr == CarTexRegIrqEn);

  // In the order of the counter registers
  assign count_step[0]               = events_q.request;
  assign count_step[1]               = events_q.probe;
  assign count_step[2]               = events_q.lookup;
  assign count_step[3]               = events_q.miss;
  assign count_step[4]               = events_q.fill_beat;
  assign count_step[5]               = events_q.stall_set;
  assign count_step[6]               = events_q.malformed;
  assign count_step[7]               = events_q.invalid;
  assign count_step[8]               = events_q.mem_error;

  car_event_regs #(
      .ErrBits (CarTexErrBits),
      .Counters(CarTexCounters),
      .CountW  (CountW),
      .StepW   (1)
  ) u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .err_set_i     (err_set),
      .err_write_i   (err_write),
      .irq_en_write_i(irq_en_write),
      .write_data_i  (pwdata_i[CarTexErrBits-1:0]),
      .write_mask_i  (strobe_mask[CarTexErrBits-1:0]),
      .count_step_i  (count_step),
      .err_o         (err),
      .irq_en_o      (irq_en),
      .irq_o         (irq_o),
      .count_o       (count)
  );

  // STATUS
  logic [2:0] status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= {hold_o, seq_q != SeqIdle, !empty_i};
    end
  end

  // READ MUX
  always_comb begin
    if (desc_block) begin
      read_value = staged_word;
    end else if (counter_block) begin
      read_value = (32'(counter_index) < CarTexCounters) ? count[counter_index] : '0;
    end else begin
      unique case (addr)
        CarTexRegId:      read_value = CarTexId;
        CarTexRegStatus:  read_value = {29'b0, status_q};
        CarTexRegSlotOk:  read_value = {24'b0, slot_ok_q};
        CarTexRegDescErr: read_value = {24'b0, desc_err_q};
        CarTexRegErr:     read_value = {28'b0, err};
        CarTexRegIrqEn:   read_value = {28'b0, irq_en};
        default:          read_value = '0;
      endcase
    end
  end

  // CHECKS
  `CAR_ASSERT(copy_takes_staged_a, copy |=> committed_q == $past(staged_q))
  `CAR_ASSERT(copy_when_drained_a, (seq_q == SeqCopy) |-> empty_i && hold_o)
  `CAR_ASSERT(invalidate_pulse_a, invalidate_o |=> !invalidate_o || $past(queued_q || ctrl_go))
  `CAR_ASSERT(hold_through_sequence_a, (seq_q != SeqIdle) |-> hold_o)
  `CAR_ASSERT(committed_stable_a, (seq_q != SeqCopy) |=> $stable(committed_q))
  `CAR_ASSERT(no_valid_slot_while_checking_a,
              (seq_q inside {SeqLevels, SeqCheck}) && commit_q |-> slot_ok_q == '0)
  `CAR_ASSERT(slot_ok_enabled_a, (slot_ok_q & desc_err_q) == '0)
  `CAR_ASSERT(blocks_range_a,
              p1_valid_q |-> (32'(p1_bx_q) <= BlocksMax && 32'(p1_by_q) <= BlocksMax))
  `CAR_ASSERT_KNOWN(hold_known_a, hold_o)
  `CAR_ASSERT_KNOWN(invalidate_known_a, invalidate_o)
  `CAR_COVER(merge_c, ctrl_go && seq_q == SeqDrain)
  `CAR_COVER(queue_c, ctrl_go && seq_q inside {SeqCopy, SeqLevels, SeqCheck})
  `CAR_COVER(write_in_copy_c, wr && desc_block && seq_q == SeqCopy && commit_q)
  `CAR_COVER(desc_error_c, desc_error_event)
  `CAR_COVER(back_to_back_c, seq_q == SeqInvalidate && queued_q)

  // Fields that no register keeps
  logic unused_bits;

  assign unused_bits = ^{pprot_i, write_value[31:16], strobe_mask[31:CarTexErrBits]};

endmodule
