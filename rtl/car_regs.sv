// APB4 register file with staged draw registers, sticky errors and counters.
module car_regs
  import car_pkg::*;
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
  output car_state_regs_t        committed_o,
  input  car_setup_events_t      setup_ev_i,
  input  car_out_events_t        out_ev_i,
  input  logic                   busy_i,
  output logic                   irq_o
);

  `include "car_assert.svh"

  localparam int unsigned CounterCount = 6;
  localparam int unsigned CountW       = 32;

  typedef enum int unsigned {
    CntTriIn    = 0,
    CntCulled   = 1,
    CntRejected = 2,
    CntMalform  = 3,
    CntQuads    = 4,
    CntTokens   = 5
  } counter_e;

  // ACCESS DECODE
  logic                   wr;
  logic [CarApbAddrW-1:0] addr;
  logic [31:0]            strobe_mask;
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

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (addr)
      CarRegId, CarRegStatus, CarRegCntTriIn, CarRegCntCulled, CarRegCntReject,
      CarRegCntMalform, CarRegCntQuads, CarRegCntTokens: begin
        read_only = 1'b1;
      end
      CarRegCommit, CarRegVpOrigin, CarRegVpSize, CarRegScCtrl, CarRegScMin, CarRegScMax,
      CarRegSample01, CarRegSample23, CarRegBinCtrl, CarRegErr, CarRegIrqEn: begin
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // STAGING SET
  car_state_regs_t staging_q;
  car_state_regs_t committed_q;
  logic [31:0]     vp_origin_word;
  logic [31:0]     vp_size_word;
  logic [31:0]     sc_ctrl_word;
  logic [31:0]     sc_min_word;
  logic [31:0]     sc_max_word;
  logic [31:0]     sample01_word;
  logic [31:0]     sample23_word;
  logic [31:0]     bin_ctrl_word;

  assign vp_origin_word = {2'b0, staging_q.vp_y0, 2'b0, staging_q.vp_x0};
  assign vp_size_word   = {1'b0, staging_q.vp_h, 1'b0, staging_q.vp_w};
  assign sc_ctrl_word   = {31'b0, staging_q.sc_en};
  assign sc_min_word    = {1'b0, staging_q.sc_y0, 1'b0, staging_q.sc_x0};
  assign sc_max_word    = {1'b0, staging_q.sc_y1, 1'b0, staging_q.sc_x1};
  assign sample01_word  = {staging_q.pattern[1].y, staging_q.pattern[1].x,
                           staging_q.pattern[0].y, staging_q.pattern[0].x};
  assign sample23_word  = {staging_q.pattern[3].y, staging_q.pattern[3].x,
                           staging_q.pattern[2].y, staging_q.pattern[2].x};
  assign bin_ctrl_word  = {31'b0, staging_q.bin_en};

  function automatic logic [CarVpSizeW-1:0] clamp_size(input logic [14:0] value);
    return (32'(value) > CarVpSizeMax) ? CarVpSizeW'(CarVpSizeMax) : value;
  endfunction

  logic [31:0] vp_origin_new;
  logic [31:0] vp_size_new;
  logic [31:0] sc_ctrl_new;
  logic [31:0] sc_min_new;
  logic [31:0] sc_max_new;
  logic [31:0] sample01_new;
  logic [31:0] sample23_new;
  logic [31:0] bin_ctrl_new;

  assign vp_origin_new = car_apb_merge(vp_origin_word, pwdata_i, strobe_mask);
  assign vp_size_new   = car_apb_merge(vp_size_word, pwdata_i, strobe_mask);
  assign sc_ctrl_new   = car_apb_merge(sc_ctrl_word, pwdata_i, strobe_mask);
  assign sc_min_new    = car_apb_merge(sc_min_word, pwdata_i, strobe_mask);
  assign sc_max_new    = car_apb_merge(sc_max_word, pwdata_i, strobe_mask);
  assign sample01_new  = car_apb_merge(sample01_word, pwdata_i, strobe_mask);
  assign sample23_new  = car_apb_merge(sample23_word, pwdata_i, strobe_mask);
  assign bin_ctrl_new  = car_apb_merge(bin_ctrl_word, pwdata_i, strobe_mask);

  logic commit;

  assign commit = wr && (addr == CarRegCommit) && pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= CarStateRegsReset;
    end else if (wr) begin
      unique case (addr)
        CarRegVpOrigin: begin
          staging_q.vp_x0 <= vp_origin_new[13:0];
          staging_q.vp_y0 <= vp_origin_new[29:16];
        end
        CarRegVpSize: begin
          staging_q.vp_w <= clamp_size(vp_size_new[14:0]);
          staging_q.vp_h <= clamp_size(vp_size_new[30:16]);
        end
        CarRegScCtrl: begin
          staging_q.sc_en <= sc_ctrl_new[0];
        end
        CarRegScMin: begin
          staging_q.sc_x0 <= sc_min_new[14:0];
          staging_q.sc_y0 <= sc_min_new[30:16];
        end
        CarRegScMax: begin
          staging_q.sc_x1 <= sc_max_new[14:0];
          staging_q.sc_y1 <= sc_max_new[30:16];
        end
        CarRegSample01: begin
          staging_q.pattern[0] <= sample01_new[15:0];
          staging_q.pattern[1] <= sample01_new[31:16];
        end
        CarRegSample23: begin
          staging_q.pattern[2] <= sample23_new[15:0];
          staging_q.pattern[3] <= sample23_new[31:16];
        end
        CarRegBinCtrl: begin
          staging_q.bin_en <= bin_ctrl_new[0];
        end
        default: begin
        end
      endcase
    end
  end

  // COMMITTED SET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= CarStateRegsReset;
    end else if (commit) begin
      committed_q <= staging_q;
    end
  end

  assign committed_o = committed_q;

  // ERRORS, INTERRUPT AND COUNTERS
  logic [CarErrBits-1:0]                err_set;
  logic [CarErrBits-1:0]                err;
  logic [CarErrBits-1:0]                irq_en;
  logic [CounterCount-1:0]              count_event;
  logic [CounterCount-1:0][CountW-1:0]  count;
  logic                                 err_write;
  logic                                 irq_en_write;

  assign err_set[CarErrMalformed] = setup_ev_i.malformed;
  assign err_set[CarErrInvalid]   = setup_ev_i.err_invalid;
  assign err_set[CarErrGuard]     = setup_ev_i.err_guard;
  assign err_write    = wr && (addr == CarRegErr);
  assign irq_en_write = wr && (addr == CarRegIrqEn);

  assign count_event[CntTriIn]    = setup_ev_i.tri_in;
  assign count_event[CntCulled]   = setup_ev_i.culled;
  assign count_event[CntRejected] = setup_ev_i.rejected;
  assign count_event[CntMalform]  = setup_ev_i.malformed;
  assign count_event[CntQuads]    = out_ev_i.quad_out;
  assign count_event[CntTokens]   = out_ev_i.token_out;

  car_event_regs #(
    .ErrBits  (CarErrBits),
    .Counters (CounterCount),
    .CountW   (CountW),
    .StepW    (1)
  ) u_events (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .err_set_i      (err_set),
    .err_write_i    (err_write),
    .irq_en_write_i (irq_en_write),
    .write_data_i   (pwdata_i[CarErrBits-1:0]),
    .write_mask_i   (strobe_mask[CarErrBits-1:0]),
    .count_step_i   (count_event),
    .err_o          (err),
    .irq_en_o       (irq_en),
    .irq_o          (irq_o),
    .count_o        (count)
  );

  // READ MUX
  always_comb begin
    unique case (addr)
      CarRegId:         read_value = CarIdValue;
      CarRegStatus:     read_value = {31'b0, busy_i};
      CarRegVpOrigin:   read_value = vp_origin_word;
      CarRegVpSize:     read_value = vp_size_word;
      CarRegScCtrl:     read_value = sc_ctrl_word;
      CarRegScMin:      read_value = sc_min_word;
      CarRegScMax:      read_value = sc_max_word;
      CarRegSample01:   read_value = sample01_word;
      CarRegSample23:   read_value = sample23_word;
      CarRegBinCtrl:    read_value = bin_ctrl_word;
      CarRegErr:        read_value = {29'b0, err};
      CarRegIrqEn:      read_value = {29'b0, irq_en};
      CarRegCntTriIn:   read_value = count[CntTriIn];
      CarRegCntCulled:  read_value = count[CntCulled];
      CarRegCntReject:  read_value = count[CntRejected];
      CarRegCntMalform: read_value = count[CntMalform];
      CarRegCntQuads:   read_value = count[CntQuads];
      CarRegCntTokens:  read_value = count[CntTokens];
      default:          read_value = '0;
    endcase
  end

  // CHECKS
  `CAR_ASSERT(commit_copies_staging_a, commit |=> committed_q == $past(staging_q))
  `CAR_ASSERT(vp_size_bound_a, 32'(staging_q.vp_w) <= CarVpSizeMax &&
                               32'(staging_q.vp_h) <= CarVpSizeMax)

  // Fields that no register keeps
  logic unused_bits;

  assign unused_bits = ^{pprot_i, vp_origin_new[31:30], vp_origin_new[15:14],
                         vp_size_new[31], vp_size_new[15], sc_ctrl_new[31:1], sc_min_new[31],
                         sc_min_new[15], sc_max_new[31], sc_max_new[15], bin_ctrl_new[31:1]};

endmodule
