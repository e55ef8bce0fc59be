// APB4 registers of the binner: staged grid and bank regions, consistency check, errors, counters.
module car_bin_regs
  import car_pkg::*;
  import car_bin_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   psel_i,
  input  logic                   penable_i,
  input  logic                   pwrite_i,
  input  logic [CarApbAddrW-1:0] paddr_i,
  input  logic [CarApbDataW-1:0] pwdata_i,
  input  logic [3:0]             pstrb_i,
  input  logic [2:0]             pprot_i,
  output logic [CarApbDataW-1:0] prdata_o,
  output logic                   pready_o,
  output logic                   pslverr_o,
  output logic                   irq_o,
  output car_bin_cfg_t           cfg_o,
  output car_bin_grid_t          grid_o,
  output logic                   cfg_ok_o,
  input  car_bin_front_events_t  front_events_i,
  input  car_bin_list_events_t   list_events_i,
  input  car_bin_mem_events_t    mem_events_i,
  input  car_bin_bank_e [1:0]    bank_state_i,
  input  logic                   busy_i
);

  `include "car_assert.svh"

  localparam int unsigned CounterCount = 14;
  localparam int unsigned CountW       = 32;
  localparam int unsigned CountStepW   = 2;
  localparam int unsigned CheckCycles  = 3;
  localparam int unsigned Regions      = 6;
  localparam int unsigned EndW         = CarBinAddrW + 1;

  typedef enum int unsigned {
    CntTriIn    = 0,
    CntListed   = 1,
    CntCulled   = 2,
    CntRejected = 3,
    CntMalform  = 4,
    CntEntries  = 5,
    CntChunks   = 6,
    CntPasses   = 7,
    CntOverflow = 8,
    CntFrames   = 9,
    CntWrErr    = 10,
    CntRdErr    = 11,
    CntListErr  = 12,
    CntTokens   = 13
  } counter_e;

  // Offsets inside a bank's block of registers
  typedef enum logic [5:0] {
    BankRecBaseLo  = 6'h00,
    BankRecBaseHi  = 6'h04,
    BankRecCap     = 6'h08,
    BankTokBaseLo  = 6'h0c,
    BankTokBaseHi  = 6'h10,
    BankTokCap     = 6'h14,
    BankPoolBaseLo = 6'h18,
    BankPoolBaseHi = 6'h1c,
    BankPoolCap    = 6'h20
  } bank_reg_e;

  // ACCESS DECODE
  logic                   wr;
  logic [CarApbAddrW-1:0] addr;
  logic [31:0]            strobe_mask;
  logic                   bank_block;
  logic                   bank_sel;
  logic [5:0]             bank_offset;
  logic                   bank_mapped;
  logic                   mapped;
  logic                   read_only;
  logic [31:0]            read_value;

  car_apb_access u_access (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pstrb_i       (pstrb_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .write_o       (wr),
    .addr_o        (addr),
    .strobe_mask_o (strobe_mask),
    .mapped_i      (mapped),
    .read_only_i   (read_only),
    .read_value_i  (read_value)
  );

  // Bank A's block starts at 0x040 and bank B's at 0x080.
  assign bank_block  = (addr[CarApbAddrW-1:6] == 6'd1) || (addr[CarApbAddrW-1:6] == 6'd2);
  assign bank_sel    = addr[7];
  assign bank_offset = addr[5:0];
  assign bank_mapped = bank_block && (bank_offset <= BankPoolCap);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    if (bank_block) begin
      mapped = bank_mapped;
    end else begin
      unique case (addr)
        CarBinRegId, CarBinRegStatus, CarBinRegCntTriIn, CarBinRegCntListed, CarBinRegCntCulled,
        CarBinRegCntReject, CarBinRegCntMalform, CarBinRegCntEntries, CarBinRegCntChunks,
        CarBinRegCntPasses, CarBinRegCntOverflow, CarBinRegCntFrames, CarBinRegCntWrErr,
        CarBinRegCntRdErr, CarBinRegCntListErr, CarBinRegCntTokens: begin
          read_only = 1'b1;
        end
        CarBinRegCommit, CarBinRegGridOrigin, CarBinRegGridSize, CarBinRegBinSize, CarBinRegErr,
        CarBinRegIrqEn: begin
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // STAGING SET
  car_bin_cfg_t staging_q;
  car_bin_cfg_t committed_q;
  logic [31:0]  grid_origin_word;
  logic [31:0]  grid_size_word;
  logic [31:0]  bin_size_word;
  logic [31:0]  bank_word;
  logic [31:0]  write_value;
  logic         commit;

  assign grid_origin_word = {2'b0, staging_q.grid_y0, 2'b0, staging_q.grid_x0};
  assign grid_size_word   = {1'b0, staging_q.grid_h, 1'b0, staging_q.grid_w};
  assign bin_size_word    = {21'b0, staging_q.bin_h_code, 5'b0, staging_q.bin_w_code};

  always_comb begin
    car_bin_region_t region;

    region = staging_q.bank[bank_sel];
    unique case (bank_offset)
      BankRecBaseLo:  bank_word = region.rec_base[31:0];
      BankRecBaseHi:  bank_word = {24'b0, region.rec_base[CarBinAddrW-1:32]};
      BankRecCap:     bank_word = {8'b0, region.rec_cap};
      BankTokBaseLo:  bank_word = region.tok_base[31:0];
      BankTokBaseHi:  bank_word = {24'b0, region.tok_base[CarBinAddrW-1:32]};
      BankTokCap:     bank_word = {8'b0, region.tok_cap};
      BankPoolBaseLo: bank_word = region.pool_base[31:0];
      BankPoolBaseHi: bank_word = {24'b0, region.pool_base[CarBinAddrW-1:32]};
      BankPoolCap:    bank_word = {12'b0, region.pool_cap};
      default:        bank_word = '0;
    endcase
  end

  // The old value of whichever register is written, merged with the strobed lanes.
  always_comb begin
    logic [31:0] old_value;

    if (bank_block) begin
      old_value = bank_word;
    end else begin
      unique case (addr)
        CarBinRegGridOrigin: old_value = grid_origin_word;
        CarBinRegGridSize:   old_value = grid_size_word;
        CarBinRegBinSize:    old_value = bin_size_word;
        default:             old_value = '0;
      endcase
    end
    write_value = car_apb_merge(old_value, pwdata_i, strobe_mask);
  end

  assign commit = wr && (addr == CarBinRegCommit) && pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if (wr) begin
      if (bank_mapped) begin
        unique case (bank_offset)
          BankRecBaseLo:  staging_q.bank[bank_sel].rec_base[31:0] <= write_value;
          BankRecBaseHi:  staging_q.bank[bank_sel].rec_base[CarBinAddrW-1:32] <= write_value[7:0];
          BankRecCap:     staging_q.bank[bank_sel].rec_cap <= write_value[CarBinRecIdxW-1:0];
          BankTokBaseLo:  staging_q.bank[bank_sel].tok_base[31:0] <= write_value;
          BankTokBaseHi:  staging_q.bank[bank_sel].tok_base[CarBinAddrW-1:32] <= write_value[7:0];
          BankTokCap:     staging_q.bank[bank_sel].tok_cap <= write_value[CarBinTokIdxW-1:0];
          BankPoolBaseLo: staging_q.bank[bank_sel].pool_base[31:0] <= write_value;
          BankPoolBaseHi: staging_q.bank[bank_sel].pool_base[CarBinAddrW-1:32] <= write_value[7:0];
          BankPoolCap:    staging_q.bank[bank_sel].pool_cap <= write_value[CarBinChunkIdxW-1:0];
          default: begin
          end
        endcase
      end else begin
        unique case (addr)
          CarBinRegGridOrigin: begin
            staging_q.grid_x0 <= write_value[CarBinOrgW-1:0];
            staging_q.grid_y0 <= write_value[16+:CarBinOrgW];
          end
          CarBinRegGridSize: begin
            staging_q.grid_w <= write_value[CarBinSizeW-1:0];
            staging_q.grid_h <= write_value[16+:CarBinSizeW];
          end
          CarBinRegBinSize: begin
            staging_q.bin_w_code <= write_value[CarBinCodeW-1:0];
            staging_q.bin_h_code <= write_value[8+:CarBinCodeW];
          end
          default: begin
          end
        endcase
      end
    end
  end

  // COMMITTED SET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (commit) begin
      committed_q <= staging_q;
    end
  end

  assign cfg_o = committed_q;

  // CONSISTENCY CHECK
  // Two register stages evaluate the committed set, which holds still while the check counts
  // down; a commit during the count starts it again.
  logic [1:0]              check_count_q;
  logic                    check_done;
  logic                    cfg_ok_q;
  logic                    cfg_bad_event;

  // stage 1
  logic [CarBinLog2W-1:0]  log2_bw;
  logic [CarBinLog2W-1:0]  log2_bh;
  logic [CarBinSizeW:0]    span_x;
  logic [CarBinSizeW:0]    span_y;
  logic [CarBinSizeW-1:0]  bins_x_d;
  logic [CarBinSizeW-1:0]  bins_y_d;
  logic [CarBinSizeW-1:0]  bins_x_q;
  logic [CarBinSizeW-1:0]  bins_y_q;
  logic                    sizes_ok_q;
  logic [Regions-1:0][EndW-1:0] start_q;
  logic [Regions-1:0][EndW-1:0] end_q;
  logic                    aligned_q;
  logic                    caps_ok_q;

  // stage 2
  logic [2*CarBinSizeW-1:0] bin_product;
  logic                    count_ok_q;
  logic                    pools_ok_q;
  logic                    ends_ok_q;
  logic                    disjoint_q;
  logic                    stage2_sizes_ok_q;
  logic                    stage2_aligned_q;
  logic                    stage2_caps_ok_q;
  car_bin_grid_t           grid_q;

  assign log2_bw  = CarBinLog2W'(committed_q.bin_w_code) + CarBinLog2W'(CarBinLog2Min);
  assign log2_bh  = CarBinLog2W'(committed_q.bin_h_code) + CarBinLog2W'(CarBinLog2Min);
  assign span_x   = {1'b0, committed_q.grid_w} + ((CarBinSizeW + 1)'(1) << log2_bw) - 1'b1;
  assign span_y   = {1'b0, committed_q.grid_h} + ((CarBinSizeW + 1)'(1) << log2_bh) - 1'b1;
  assign bins_x_d = CarBinSizeW'(span_x >> log2_bw);
  assign bins_y_d = CarBinSizeW'(span_y >> log2_bh);

  always_ff @(posedge clk_i) begin
    logic [Regions-1:0][EndW-1:0] starts;
    logic [Regions-1:0][EndW-1:0] sizes;

    for (int bank = 0; bank < 2; bank++) begin
      starts[3*bank]     = EndW'(committed_q.bank[bank].rec_base);
      starts[3*bank + 1] = EndW'(committed_q.bank[bank].tok_base);
      starts[3*bank + 2] = EndW'(committed_q.bank[bank].pool_base);
      sizes[3*bank]      = EndW'(committed_q.bank[bank].rec_cap) << CarBinRecShift;
      sizes[3*bank + 1]  = EndW'(committed_q.bank[bank].tok_cap) << CarBinTokShift;
      sizes[3*bank + 2]  = EndW'(committed_q.bank[bank].pool_cap) << CarBinChunkShift;
    end

    bins_x_q   <= bins_x_d;
    bins_y_q   <= bins_y_d;
    sizes_ok_q <= (committed_q.grid_w != '0) && (32'(committed_q.grid_w) <= CarBinSizeMax) &&
                  (committed_q.grid_h != '0) && (32'(committed_q.grid_h) <= CarBinSizeMax) &&
                  (32'(committed_q.bin_w_code) <= CarBinCodeMax) &&
                  (32'(committed_q.bin_h_code) <= CarBinCodeMax);
    aligned_q  <= 1'b1;
    caps_ok_q  <= 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      if (committed_q.bank[bank].rec_base[CarBinRecShift-1:0] != '0 ||
          committed_q.bank[bank].tok_base[CarBinTokShift-1:0] != '0 ||
          committed_q.bank[bank].pool_base[CarBinChunkShift-1:0] != '0) begin
        aligned_q <= 1'b0;
      end
      if (committed_q.bank[bank].rec_cap == '0 || committed_q.bank[bank].tok_cap < 2) begin
        caps_ok_q <= 1'b0;
      end
    end
    for (int region = 0; region < Regions; region++) begin
      start_q[region] <= starts[region];
      end_q[region]   <= starts[region] + sizes[region];
    end
  end

  assign bin_product = bins_x_q * bins_y_q;

  always_ff @(posedge clk_i) begin
    count_ok_q <= (32'(bin_product) <= CarBinMaxBins);
    pools_ok_q <= 1'b1;
    for (int bank = 0; bank < 2; bank++) begin
      if (32'(committed_q.bank[bank].pool_cap) < 2 * 32'(bin_product)) begin
        pools_ok_q <= 1'b0;
      end
    end
    ends_ok_q <= 1'b1;
    for (int region = 0; region < Regions; region++) begin
      if (end_q[region][CarBinAddrW]) begin
        if (end_q[region][CarBinAddrW-1:0] != '0) begin
          ends_ok_q <= 1'b0;
        end
      end
    end
    disjoint_q <= 1'b1;
    for (int first = 0; first < Regions; first++) begin
      for (int second = first + 1; second < Regions; second++) begin
        if (start_q[first] < end_q[second] && start_q[second] < end_q[first]) begin
          disjoint_q <= 1'b0;
        end
      end
    end
    stage2_sizes_ok_q   <= sizes_ok_q;
    stage2_aligned_q    <= aligned_q;
    stage2_caps_ok_q    <= caps_ok_q;
    grid_q.count   <= CarBinNumW'(bin_product);
    grid_q.bins_x1 <= CarBinCoordW'(bins_x_q - 1'b1);
    grid_q.bins_y1 <= CarBinCoordW'(bins_y_q - 1'b1);
    grid_q.log2_bw <= CarBinLog2W'(committed_q.bin_w_code) + CarBinLog2W'(CarBinLog2Min);
    grid_q.log2_bh <= CarBinLog2W'(committed_q.bin_h_code) + CarBinLog2W'(CarBinLog2Min);
    grid_q.w       <= committed_q.grid_w;
    grid_q.h       <= committed_q.grid_h;
    grid_q.x0      <= committed_q.grid_x0;
    grid_q.y0      <= committed_q.grid_y0;
  end

  assign check_done = (check_count_q == 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
      cfg_ok_q      <= 1'b0;
    end else if (commit) begin
      check_count_q <= 2'(CheckCycles);
      cfg_ok_q      <= 1'b0;
    end else if (check_count_q != '0) begin
      check_count_q <= check_count_q - 1'b1;
      if (check_done) begin
        cfg_ok_q <= stage2_sizes_ok_q && stage2_aligned_q && stage2_caps_ok_q && count_ok_q &&
                    pools_ok_q && ends_ok_q && disjoint_q;
      end
    end
  end

  assign cfg_bad_event = check_done && !commit && !(stage2_sizes_ok_q && stage2_aligned_q &&
                         stage2_caps_ok_q && count_ok_q && pools_ok_q && ends_ok_q && disjoint_q);
  assign cfg_ok_o      = cfg_ok_q;
  assign grid_o        = grid_q;

  // ERRORS, INTERRUPT AND COUNTERS
  logic [CarBinErrBits-1:0]                   err_set;
  logic [CarBinErrBits-1:0]                   err;
  logic [CarBinErrBits-1:0]                   irq_en;
  logic                                       err_write;
  logic                                       irq_en_write;
  logic [CounterCount-1:0][CountStepW-1:0]    count_step;
  logic [CounterCount-1:0][CountW-1:0]        count;

  assign err_set[CarBinErrMalformed] = front_events_i.malformed;
  assign err_set[CarBinErrInvalid]   = front_events_i.err_invalid;
  assign err_set[CarBinErrGuard]     = front_events_i.err_guard;
  assign err_set[CarBinErrWrite]     = mem_events_i.wr_err;
  assign err_set[CarBinErrRead]      = mem_events_i.rd_err;
  assign err_set[CarBinErrList]      = mem_events_i.list_err;
  assign err_set[CarBinErrConfig]    = cfg_bad_event;
  assign err_write    = wr && (addr == CarBinRegErr);
  assign irq_en_write = wr && (addr == CarBinRegIrqEn);

  assign count_step[CntTriIn]    = {1'b0, front_events_i.tri_in};
  assign count_step[CntListed]   = {1'b0, list_events_i.listed};
  assign count_step[CntCulled]   = {1'b0, front_events_i.culled};
  assign count_step[CntRejected] = {1'b0, front_events_i.rejected};
  assign count_step[CntMalform]  = {1'b0, front_events_i.malformed};
  assign count_step[CntEntries]  = list_events_i.entries;
  assign count_step[CntChunks]   = {1'b0, list_events_i.chunk};
  assign count_step[CntPasses]   = {1'b0, front_events_i.pass_end};
  assign count_step[CntOverflow] = {1'b0, front_events_i.overflow};
  assign count_step[CntFrames]   = {1'b0, front_events_i.frame_end};
  assign count_step[CntWrErr]    = {1'b0, mem_events_i.wr_err};
  assign count_step[CntRdErr]    = {1'b0, mem_events_i.rd_err};
  assign count_step[CntListErr]  = {1'b0, mem_events_i.list_err};
  assign count_step[CntTokens]   = {1'b0, front_events_i.token_in};

  car_event_regs #(
    .ErrBits  (CarBinErrBits),
    .Counters (CounterCount),
    .CountW   (CountW),
    .StepW    (CountStepW)
  ) u_events (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .err_set_i      (err_set),
    .err_write_i    (err_write),
    .irq_en_write_i (irq_en_write),
    .write_data_i   (pwdata_i[CarBinErrBits-1:0]),
    .write_mask_i   (strobe_mask[CarBinErrBits-1:0]),
    .count_step_i   (count_step),
    .err_o          (err),
    .irq_en_o       (irq_en),
    .irq_o          (irq_o),
    .count_o        (count)
  );

  // STATUS
  logic [31:0] status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= 32'h2;
    end else begin
      status_q <= {21'b0, bank_state_i[1], 1'b0, bank_state_i[0], 2'b0, !cfg_ok_q, busy_i};
    end
  end

  // READ MUX
  always_comb begin
    if (bank_block) begin
      read_value = bank_mapped ? bank_word : '0;
    end else begin
      unique case (addr)
        CarBinRegId:          read_value = CarBinIdValue;
        CarBinRegStatus:      read_value = status_q;
        CarBinRegGridOrigin:  read_value = grid_origin_word;
        CarBinRegGridSize:    read_value = grid_size_word;
        CarBinRegBinSize:     read_value = bin_size_word;
        CarBinRegErr:         read_value = {25'b0, err};
        CarBinRegIrqEn:       read_value = {25'b0, irq_en};
        CarBinRegCntTriIn:    read_value = count[CntTriIn];
        CarBinRegCntListed:   read_value = count[CntListed];
        CarBinRegCntCulled:   read_value = count[CntCulled];
        CarBinRegCntReject:   read_value = count[CntRejected];
        CarBinRegCntMalform:  read_value = count[CntMalform];
        CarBinRegCntEntries:  read_value = count[CntEntries];
        CarBinRegCntChunks:   read_value = count[CntChunks];
        CarBinRegCntPasses:   read_value = count[CntPasses];
        CarBinRegCntOverflow: read_value = count[CntOverflow];
        CarBinRegCntFrames:   read_value = count[CntFrames];
        CarBinRegCntWrErr:    read_value = count[CntWrErr];
        CarBinRegCntRdErr:    read_value = count[CntRdErr];
        CarBinRegCntListErr:  read_value = count[CntListErr];
        CarBinRegCntTokens:   read_value = count[CntTokens];
        default:              read_value = '0;
      endcase
    end
  end

  // CHECKS
  `CAR_ASSERT(commit_copies_staging_a, commit |=> committed_q == $past(staging_q))
  `CAR_ASSERT(no_frame_config_while_checking_a, check_count_q != '0 |-> !cfg_ok_q)
  `CAR_ASSERT(grid_within_limit_a, cfg_ok_q |-> 32'(grid_q.count) <= CarBinMaxBins &&
                                               grid_q.count != '0)
  `CAR_ASSERT_KNOWN(cfg_ok_known_a, cfg_ok_o)
  `CAR_COVER(config_rejected_c, cfg_bad_event)
  `CAR_COVER(commit_while_checking_c, commit && check_count_q != '0)

  // Fields that no register keeps
  logic unused_bits;

  assign unused_bits = ^{pprot_i, write_value};

endmodule
