// Line fills of the texel cache: block address, AXI4 reads, format decoding and data bank writes.
module car_tex_fill
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         miss_valid_i,
    output logic                                                         miss_ready_o,
    input  car_tex_miss_t                                                miss_i,
    input  car_tex_desc_t        [    CarTexSlots-1:0]                   desc_i,
    input  car_tex_level_entry_t [    CarTexSlots-1:0][CarTexLevels-1:0] levels_i,
    output logic                                                         m_axi_arvalid_o,
    input  logic                                                         m_axi_arready_i,
    output logic                 [    CarTexAddrW-1:0]                   m_axi_araddr_o,
    output logic                 [                7:0]                   m_axi_arlen_o,
    output logic                 [                2:0]                   m_axi_arsize_o,
    output logic                 [                1:0]                   m_axi_arburst_o,
    input  logic                                                         m_axi_rvalid_i,
    output logic                                                         m_axi_rready_o,
    input  logic                 [   CarAxisDataW-1:0]                   m_axi_rdata_i,
    input  logic                 [                1:0]                   m_axi_rresp_i,
    input  logic                                                         m_axi_rlast_i,
    output logic                                                         write_o,
    output car_tex_line_t                                                write_line_o,
    output logic                 [CarTexDataBanks-1:0][ CarTexWordW-1:0] write_data_o,
    output logic                                                         filled_valid_o,
    output car_tex_filled_t                                              filled_o,
    output logic                                                         busy_o,
    output logic                                                         miss_o,
    output logic                                                         fill_beat_o,
    output logic                                                         mem_error_o
);

  `include "car_assert.svh"

  localparam int unsigned Texels = 16;
  localparam int unsigned IndexW = CarTexBprW + CarTexBlockW;  // block index in its level
  localparam int unsigned OutDepth = CarTexMissDepth;

  // Read in flight, in issue order
  typedef struct packed {
    car_tex_line_t   line;
    car_tex_format_e format;
    logic            upper;   // an R8 block in the upper half of its beat
  } read_t;

  // STAGE A: DESCRIPTOR AND LEVEL
  logic                                                 a_valid_q;
  car_tex_line_t                                        a_line_q;
  car_tex_block_t                                       a_bx_q;
  car_tex_block_t                                       a_by_q;
  car_tex_addr_t                                        a_base_q;
  car_tex_format_e                                      a_format_q;
  car_tex_level_entry_t                                 a_level_q;

  // STAGE B: ROW PRODUCT
  logic                                                 b_valid_q;
  car_tex_line_t                                        b_line_q;
  car_tex_format_e                                      b_format_q;
  car_tex_block_t                                       b_bx_q;
  logic                 [                   IndexW-1:0] b_row_q;
  car_tex_addr_t                                        b_level_addr_q;

  // STAGE C: BLOCK OFFSET
  logic                                                 c_valid_q;
  car_tex_line_t                                        c_line_q;
  car_tex_format_e                                      c_format_q;
  car_tex_addr_t                                        c_offset_q;
  car_tex_addr_t                                        c_level_addr_q;

  // STAGE D: READ ADDRESS
  logic                                                 ar_valid_q;
  logic                 [CarTexAddrW-1:CarTexBeatShift] ar_beat_q;
  read_t                                                ar_read_q;

  logic                                                 a_move;
  logic                                                 b_move;
  logic                                                 c_move;
  logic                                                 d_free;

  assign d_free       = !ar_valid_q || m_axi_arready_i;
  assign c_move       = c_valid_q && d_free;
  assign b_move       = b_valid_q && (!c_valid_q || c_move);
  assign a_move       = a_valid_q && (!b_valid_q || b_move);
  assign miss_ready_o = !a_valid_q || a_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (miss_ready_o) begin
        a_valid_q <= miss_valid_i;
      end
      if (!b_valid_q || b_move) begin
        b_valid_q <= a_valid_q;
      end
      if (!c_valid_q || c_move) begin
        c_valid_q <= b_valid_q;
      end
      if (d_free) begin
        ar_valid_q <= c_valid_q;
      end
    end
  end

  // Levels run from 0 to 14, so index 15 never comes; it reads the last entry.
  function automatic logic [$clog2(CarTexLevels)-1:0] level_index(car_tex_level_t level);
    return (level >= car_tex_level_t'(CarTexLevels)) ? $clog2(CarTexLevels)'(CarTexLevels - 1)
                                                     : $clog2(CarTexLevels)'(level);
  endfunction

  logic          [IndexW-1:0] b_index;
  car_tex_addr_t              block_addr;
  assign b_index    = b_row_q + IndexW'(b_bx_q);
  assign block_addr = c_level_addr_q + c_offset_q;

  // The multiply runs only on misses, since its registers load only with a valid stage.
  always_ff @(posedge clk_i) begin
    if (miss_ready_o && miss_valid_i) begin
      a_line_q   <= miss_i.line;
      a_bx_q     <= miss_i.bx;
      a_by_q     <= miss_i.by;
      a_base_q   <= desc_i[miss_i.slot].base;
      a_format_q <= desc_i[miss_i.slot].format;
      a_level_q  <= levels_i[miss_i.slot][level_index(miss_i.level)];
    end
    if (a_move) begin
      b_line_q       <= a_line_q;
      b_format_q     <= a_format_q;
      b_bx_q         <= a_bx_q;
      b_row_q        <= IndexW'(a_by_q) * IndexW'(a_level_q.bpr);
      b_level_addr_q <= a_base_q + CarTexAddrW'({a_level_q.offset, 6'b0});
    end
    if (b_move) begin
      c_line_q       <= b_line_q;
      c_format_q     <= b_format_q;
      c_offset_q     <= CarTexAddrW'(b_index) << car_tex_block_shift(b_format_q);
      c_level_addr_q <= b_level_addr_q;
    end
    if (c_move) begin
      ar_beat_q        <= block_addr[CarTexAddrW-1:CarTexBeatShift];
      ar_read_q.line   <= c_line_q;
      ar_read_q.format <= c_format_q;
      ar_read_q.upper  <= c_format_q == CarTexFmtR8 && block_addr[4];
    end
  end

  // An RGBA8 block is two beats; every other block lies in one beat at its 32-byte boundary.
  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_araddr_o  = {ar_beat_q, CarTexBeatShift'(0)};
  assign m_axi_arlen_o   = (ar_read_q.format == CarTexFmtRgba8) ? 8'd1 : 8'd0;
  assign m_axi_arsize_o  = CarTexAxiSize;
  assign m_axi_arburst_o = CarTexAxiIncr;

  // READS IN FLIGHT
  // A flop ring, so that the head is valid from the cycle after its push. A one-beat read may
  // return that early, and a queue behind the RAM wrapper can show an empty head then.
  localparam int unsigned OutPtrW = $clog2(OutDepth);

  logic                 out_full;
  logic                 out_empty;
  logic                 out_push;
  logic                 out_pop;
  read_t                out_head;
  read_t                out_ring_q [OutDepth];
  logic [OutPtrW-1:0]   out_wptr_q;
  logic [OutPtrW-1:0]   out_rptr_q;
  logic [OutPtrW:0]     out_count_q;

  assign out_push  = m_axi_arvalid_o && m_axi_arready_i;
  assign out_full  = out_count_q == (OutPtrW + 1)'(OutDepth);
  assign out_empty = out_count_q == '0;
  assign out_head  = out_ring_q[out_rptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wptr_q  <= '0;
      out_rptr_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (out_push) begin
        out_wptr_q <= out_wptr_q + 1'b1;
      end
      if (out_pop) begin
        out_rptr_q <= out_rptr_q + 1'b1;
      end
      if (out_push && !out_pop) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (out_pop && !out_push) begin
        out_count_q <= out_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_ring_q[out_wptr_q] <= ar_read_q;
    end
  end

  // READ DATA
  // R beats are taken in every cycle after the first, so the data banks' write port stays the
  // fills' alone.
  logic                    rready_q;
  logic                    beat;
  logic                    beat_index_q;
  logic [CarAxisDataW-1:0] first_beat_q;
  logic                    first_error_q;
  logic                    line_done;

  assign m_axi_rready_o = rready_q;
  assign beat           = m_axi_rvalid_i && rready_q;
  assign line_done      = beat && (out_head.format != CarTexFmtRgba8 || beat_index_q);
  assign out_pop        = line_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q     <= 1'b0;
      beat_index_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      if (beat) begin
        beat_index_q <= !line_done;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && !line_done) begin
      first_beat_q  <= m_axi_rdata_i;
      first_error_q <= m_axi_rresp_i != CarTexRespOkay;
    end
  end

  // STAGE W: DECODE AND WRITE
  logic                       w_valid_q;
  read_t                      w_read_q;
  logic  [2*CarAxisDataW-1:0] w_bytes_q;
  logic                       w_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= line_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_done) begin
      w_read_q <= out_head;
      w_error_q <= (m_axi_rresp_i != CarTexRespOkay) ||
                   (out_head.format == CarTexFmtRgba8 && first_error_q);
      if (out_head.format == CarTexFmtRgba8) begin
        w_bytes_q <= {m_axi_rdata_i, first_beat_q};
      end else begin
        w_bytes_q <= {CarAxisDataW'(0), m_axi_rdata_i};
      end
    end
  end

  function automatic logic [7:0] widen5(logic [4:0] value);
    return {value, value[4:2]};
  endfunction

  function automatic logic [7:0] widen6(logic [5:0] value);
    return {value, value[5:4]};
  endfunction

  function automatic logic [7:0] widen4(logic [3:0] value);
    return {value, value};
  endfunction

  car_rgba8_t [Texels-1:0] texel;

  always_comb begin
    for (int i = 0; i < Texels; i++) begin
      logic [15:0] half;
      logic [ 7:0] byte_value;
      half       = w_bytes_q[16*i+:16];
      byte_value = w_read_q.upper ? w_bytes_q[8*(i+16)+:8] : w_bytes_q[8*i+:8];
      unique case (w_read_q.format)
        CarTexFmtRgba8: texel[i] = w_bytes_q[32*i+:32];
        CarTexFmtRgb565:
        texel[i] = {8'hff, widen5(half[4:0]), widen6(half[10:5]), widen5(half[15:11])};
        CarTexFmtRgba4444:
        texel[i] = {widen4(half[3:0]), widen4(half[7:4]), widen4(half[11:8]), widen4(half[15:12])};
        CarTexFmtRgba5551:
        texel[i] = {{8{half[0]}}, widen5(half[5:1]), widen5(half[10:6]), widen5(half[15:11])};
        CarTexFmtRg8: texel[i] = {8'hff, 8'h00, half[15:8], half[7:0]};
        CarTexFmtR8: texel[i] = {8'hff, 8'h00, 8'h00, byte_value};
        default: texel[i] = '0;
      endcase
      if (w_error_q) begin
        texel[i] = '0;
      end
    end
  end

  // Texel (tx, ty) of the block goes to data bank (ty mod 2, tx mod 2), word slot (ty / 2, tx / 2).
  always_comb begin
    for (int i = 0; i < Texels; i++) begin
      write_data_o[{i[2], i[0]}][32*{i[3], i[1]}+:32] = texel[i];
    end
  end

  assign write_o = w_valid_q;
  assign write_line_o = w_read_q.line;
  assign filled_valid_o = w_valid_q;
  assign filled_o.line = w_read_q.line;
  assign filled_o.error = w_error_q;

  // STATUS AND EVENTS
  assign busy_o = a_valid_q || b_valid_q || c_valid_q || ar_valid_q || !out_empty || w_valid_q;
  assign miss_o = miss_valid_i && miss_ready_o;
  assign fill_beat_o = beat;
  assign mem_error_o = w_valid_q && w_error_q;

  // CHECKS
  `CAR_ASSERT(fill_miss_known_a, miss_valid_i |-> !$isunknown(miss_i))
  `CAR_ASSERT(fill_ar_stable_a,
              (m_axi_arvalid_o && !m_axi_arready_i) |=> (m_axi_arvalid_o && $stable(m_axi_araddr_o)
              && $stable(m_axi_arlen_o)))
  `CAR_ASSERT(fill_reads_room_a, (m_axi_arvalid_o && m_axi_arready_i) |-> !out_full)
  `CAR_ASSERT(fill_beat_expected_a, m_axi_rvalid_i |-> !out_empty)
  `CAR_ASSERT(fill_reads_no_underflow_a, out_pop |-> !out_empty)
  `CAR_ASSERT_INIT(fill_reads_power_of_two_a, OutDepth == (1 << OutPtrW))
  `CAR_ASSERT(fill_last_beat_a, beat |-> (m_axi_rlast_i == line_done))
  `CAR_ASSERT(fill_rready_a, $past(rst_ni) |-> m_axi_rready_o)
  `CAR_ASSERT(fill_addr_aligned_a,
              m_axi_arvalid_o |-> (m_axi_arlen_o == 8'd0 || m_axi_araddr_o[5:0] == '0))
  `CAR_ASSERT(fill_block_aligned_a, c_valid_q |-> block_addr[3:0] == '0)
  `CAR_ASSERT_KNOWN(fill_arvalid_known_a, m_axi_arvalid_o)
  `CAR_ASSERT(fill_araddr_known_a, m_axi_arvalid_o |-> !$isunknown(m_axi_araddr_o))
  `CAR_COVER(fill_error_c, mem_error_o)
  `CAR_COVER(fill_two_beats_c, line_done && out_head.format == CarTexFmtRgba8)
  `CAR_COVER(fill_r8_upper_c, line_done && out_head.format == CarTexFmtR8 && out_head.upper)
  `CAR_COVER(fill_ar_stall_c, m_axi_arvalid_o && !m_axi_arready_i)

endmodule
