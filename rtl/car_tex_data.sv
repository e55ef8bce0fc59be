// Latency FIFO and data banks of the texel cache: filled wait, texel reads, border color and releases.
module car_tex_data
  import car_pkg::*;
  import car_tex_pkg::*;
#(
    parameter int unsigned FifoDepth = CarTexFifoDepth  // latency FIFO, passes
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   push_i,
    input  car_tex_pass_t                                          pass_i,
    output logic                                                   full_o,
    input  logic            [    CarTexLines-1:0]                  line_filled_i,
    input  logic            [    CarTexLines-1:0]                  line_error_i,
    output logic            [ CarTexTagBanks-1:0]                  release_valid_o,
    output car_tex_line_t   [ CarTexTagBanks-1:0]                  release_line_o,
    input  logic                                                   write_i,
    input  car_tex_line_t                                          write_line_i,
    input  logic            [CarTexDataBanks-1:0][CarTexWordW-1:0] write_data_i,
    input  car_tex_desc_t   [    CarTexSlots-1:0]                  desc_i,
    output logic                                                   out_valid_o,
    input  logic                                                   out_ready_i,
    output car_tex_texels_t                                        out_o,
    output logic                                                   busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Texels = CarTexFootTexels;
  localparam int unsigned Banks = CarTexDataBanks;
  // A pass holds its room through the read stage and the queue head, and for two cycles more once
  // a held output has filled the queue's output register, so that pushes go through its RAM. This
  // is the least depth that reads one pass a cycle on that way, so a cycle in which
  // car_tex_filter holds its ready costs no more than itself.
  localparam int unsigned OutDepth = 5;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  // The queue's RAM takes the next power of two of entries, of which the room count uses
  // OutDepth, so that no read address passes its end. Past the end the reference of the layout's
  // equivalence check reads x, and the check then has to prove the pointers in range, which took
  // it up to its whole budget.
  localparam int unsigned OutRamDepth = 1 << $clog2(OutDepth);

  typedef logic [1:0] parity_t;
  typedef logic [1:0] slot_t;

  // LATENCY FIFO
  logic          fifo_empty;
  logic          head_go;
  car_tex_pass_t head;

  car_fifo #(
      .Width($bits(car_tex_pass_t)),
      .Depth(FifoDepth)
  ) u_latency (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (pass_i),
      .full_o (full_o),
      .pop_i  (head_go),
      .head_o (head),
      .empty_o(fifo_empty)
  );

  // HEAD
  // The head waits until every line that it reads is filled, then reads the data banks and
  // releases its lines in the same cycle.
  logic    [   Texels-1:0] reads;
  parity_t [   Texels-1:0] parity;
  slot_t   [   Texels-1:0] word_slot;
  logic                    head_filled;
  logic                    head_error;
  logic                    out_room;
  logic    [OutCountW-1:0] out_count_q;

  always_comb begin
    for (int t = 0; t < Texels; t++) begin
      logic [1:0] tx;
      logic [1:0] ty;
      tx           = (t % 2 == 0) ? head.texel_x0 : head.texel_x1;
      ty           = (t / 2 == 0) ? head.texel_y0 : head.texel_y1;
      reads[t]     = head.present[t] && !head.border[t];
      parity[t]    = {ty[0], tx[0]};
      word_slot[t] = {ty[1], tx[1]};
    end

    head_filled = 1'b1;
    head_error  = 1'b0;
    for (int t = 0; t < Texels; t++) begin
      if (reads[t]) begin
        head_filled = head_filled && line_filled_i[head.line[t]];
        head_error  = head_error || line_error_i[head.line[t]];
      end
    end
  end

  assign out_room = 32'(out_count_q) < OutDepth;
  assign head_go  = !fifo_empty && head_filled && out_room;

  // RELEASES
  // The texels of one tag bank share one line in a pass, so each bank releases at most one.
  // The lines and read addresses come from the head alone and only the valids wait for the go,
  // which is late: it follows the filled lookup of four lines.
  always_comb begin
    release_valid_o = '0;
    release_line_o  = '0;
    for (int t = Texels - 1; t >= 0; t--) begin
      if (reads[t]) begin
        release_valid_o[head.line[t][CarTexLineW-1-:2]] = head_go;
        release_line_o[head.line[t][CarTexLineW-1-:2]]  = head.line[t];
      end
    end
  end

  // DATA BANKS
  // Bank (y mod 2, x mod 2) is read at the line of the texel of that parity.
  logic          [Banks-1:0]                  bank_read;
  car_tex_line_t [Banks-1:0]                  bank_line;
  logic          [Banks-1:0][CarTexWordW-1:0] bank_word;

  always_comb begin
    bank_read = '0;
    bank_line = '0;
    for (int t = Texels - 1; t >= 0; t--) begin
      if (reads[t]) begin
        bank_read[parity[t]] = head_go;
        bank_line[parity[t]] = head.line[t];
      end
    end
  end

  for (genvar d = 0; d < Banks; d++) begin : gen_bank
    car_ram_1r1w #(
        .Width(CarTexWordW),
        .Depth(CarTexLines)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_i),
        .waddr_i(write_line_i),
        .wdata_i(write_data_i[d]),
        .re_i   (bank_read[d]),
        .raddr_i(bank_line[d]),
        .rdata_o(bank_word[d])
    );
  end

  // READ STAGE: TEXEL SELECT AND BORDER COLOR
  // Fields of a pass that the read stage still needs
  typedef struct packed {
    car_tex_req_info_t         req;
    logic                      marker;
    logic                      req_last;
    logic                      pixel_first;
    logic                      pixel_last;
    logic [1:0]                pixel;
    car_tex_slot_t             slot;
    logic [Texels-1:0]         present;
    logic [Texels-1:0]         border;
    car_tex_frac_t             frac_x;
    car_tex_frac_t             frac_y;
    car_tex_aniso_t            probes;
    logic [CarTexLevelWtW-1:0] level_weight;
  } read_t;

  logic                 rd_valid_q;
  read_t                rd_pass_q;
  logic                 rd_error_q;
  parity_t [Texels-1:0] rd_parity_q;
  slot_t   [Texels-1:0] rd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= head_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_go) begin
      rd_pass_q.req          <= head.req;
      rd_pass_q.marker       <= head.marker;
      rd_pass_q.req_last     <= head.req_last;
      rd_pass_q.pixel_first  <= head.pixel_first;
      rd_pass_q.pixel_last   <= head.pixel_last;
      rd_pass_q.pixel        <= head.pixel;
      rd_pass_q.slot         <= head.slot;
      rd_pass_q.present      <= head.present;
      rd_pass_q.border       <= head.border;
      rd_pass_q.frac_x       <= head.frac_x;
      rd_pass_q.frac_y       <= head.frac_y;
      rd_pass_q.probes       <= head.probes;
      rd_pass_q.level_weight <= head.level_weight;
      rd_error_q             <= head_error;
      rd_parity_q            <= parity;
      rd_slot_q              <= word_slot;
    end
  end

  car_tex_texels_t texels;
  logic            rd_srgb;
  car_rgba8_t      rd_border;

  assign rd_srgb   = desc_i[rd_pass_q.slot].srgb;
  assign rd_border = desc_i[rd_pass_q.slot].border;

  always_comb begin
    texels.req          = rd_pass_q.req;
    texels.marker       = rd_pass_q.marker;
    texels.req_last     = rd_pass_q.req_last;
    texels.pixel_first  = rd_pass_q.pixel_first;
    texels.pixel_last   = rd_pass_q.pixel_last;
    texels.pixel        = rd_pass_q.pixel;
    texels.srgb         = rd_srgb;
    texels.err_memory   = rd_error_q;
    texels.frac_x       = rd_pass_q.frac_x;
    texels.frac_y       = rd_pass_q.frac_y;
    texels.probes       = rd_pass_q.probes;
    texels.level_weight = rd_pass_q.level_weight;
    for (int t = 0; t < Texels; t++) begin
      if (!rd_pass_q.present[t]) begin
        texels.texel[t] = '0;
      end else if (rd_pass_q.border[t]) begin
        texels.texel[t] = rd_border;
      end else begin
        texels.texel[t] = bank_word[rd_parity_q[t]][32*rd_slot_q[t]+:32];
      end
    end
    if (rd_pass_q.marker) begin
      texels.srgb = 1'b0;
    end
  end

  // OUTPUT
  // Room is counted over the read stage and the output queue, so the head never reads a pass
  // that would have no place.
  logic out_full;
  logic out_empty;
  logic out_pop;

  car_fifo #(
      .Width($bits(car_tex_texels_t)),
      .Depth(OutRamDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_valid_q),
      .data_i (texels),
      .full_o (out_full),
      .pop_i  (out_pop),
      .head_o (out_o),
      .empty_o(out_empty)
  );

  assign out_valid_o = !out_empty;
  assign out_pop     = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(head_go) - OutCountW'(out_pop);
    end
  end

  assign busy_o = !fifo_empty || out_count_q != '0;

  // CHECKS
  `CAR_ASSERT(data_push_room_a, push_i |-> !full_o)
  `CAR_ASSERT(data_out_room_a, rd_valid_q |-> !out_full)
  `CAR_ASSERT(data_filled_before_read_a, head_go |-> head_filled)
  `CAR_ASSERT(
      data_no_read_of_write_a,
      write_i |-> ((bank_read[0] == 1'b0 || bank_line[0] != write_line_i) && (bank_read[1] == 1'b0 || bank_line[1] != write_line_i) && (bank_read[2] == 1'b0 || bank_line[2] != write_line_i) && (bank_read[3] == 1'b0 || bank_line[3] != write_line_i)))
  `CAR_ASSERT(data_write_unfilled_a, write_i |-> !line_filled_i[write_line_i])
  `CAR_ASSERT(data_marker_alone_a, (!fifo_empty && head.marker) |-> head.present == '0)
  `CAR_ASSERT(data_out_stable_a, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `CAR_ASSERT_KNOWN(data_out_valid_known_a, out_valid_o)
  `CAR_ASSERT(data_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `CAR_COVER(data_fifo_full_c, full_o)
  `CAR_COVER(data_head_waits_c, !fifo_empty && !head_filled)
  `CAR_COVER(data_head_error_c, head_go && head_error)
  `CAR_COVER(data_border_c, head_go && (head.border & head.present) != '0)
  `CAR_COVER(data_out_stall_c, out_valid_o && !out_ready_i)

`ifndef SYNTHESIS
  // The fields that name a pass, kept from the push and compared at the output, so that no pass
  // is lost, duplicated or reordered on its way through the FIFO, the read stage and the queue.
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;
    logic              req_last;
    logic              pixel_first;
    logic              pixel_last;
    logic [1:0]        pixel;
  } order_t;

  order_t      order_q[$];
  order_t      order_head;
  order_t      order_out;
  int unsigned order_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q.delete();
    end else begin
      if (out_pop && order_q.size() != 0) begin
        void'(order_q.pop_front());
      end
      if (push_i) begin
        order_q.push_back('{pass_i.req, pass_i.marker, pass_i.req_last, pass_i.pixel_first,
                            pass_i.pixel_last, pass_i.pixel});
      end
    end
  end

  always_comb begin
    order_count = order_q.size();
    order_head  = order_count != 0 ? order_q[0] : '0;
    order_out   = '{out_o.req, out_o.marker, out_o.req_last, out_o.pixel_first, out_o.pixel_last,
                    out_o.pixel};
  end

  `CAR_ASSERT(data_in_order_a, out_valid_o |-> (order_count != 0 && order_out == order_head))
  `CAR_ASSERT(data_none_lost_a, busy_o == (order_count != 0))
`endif

  // One line a data bank and one line a tag bank in every pass
  for (genvar t = 0; t < Texels; t++) begin : gen_checks
    for (genvar u = t + 1; u < Texels; u++) begin : gen_pair
      `CAR_ASSERT(data_one_line_a,
                  (!fifo_empty && reads[t] && reads[u] && parity[t] == parity[u]) |->
                  head.line[t] == head.line[u])
      `CAR_ASSERT(data_one_tag_line_a,
                  (!fifo_empty && reads[t] && reads[u] &&
                   head.line[t][CarTexLineW-1-:2] == head.line[u][CarTexLineW-1-:2]) |->
                  head.line[t] == head.line[u])
    end
  end

endmodule
