// Testbench of the texel cache: tag, fill and data units against a memory model and texel reference.
module car_tex_tag_tb;
  import car_pkg::*;
  import car_tex_pkg::*;

  localparam int unsigned Slots = 3;
  localparam int unsigned Levels = 3;
  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // DESCRIPTORS
  car_tex_desc_t        [    CarTexSlots-1:0]                   desc;
  car_tex_level_entry_t [    CarTexSlots-1:0][CarTexLevels-1:0] levels;
  int                                                           width         [Slots] [Levels];
  int                                                           height        [Slots] [Levels];
  longint                                                       tex_end       [Slots];

  // DUT WIRING
  logic                                                         in_valid;
  logic                                                         in_ready;
  car_tex_fetch_t                                               in_item;
  logic                                                         push;
  car_tex_pass_t                                                pass;
  logic                                                         fifo_full;
  logic                                                         miss_valid;
  logic                                                         miss_ready;
  car_tex_miss_t                                                miss;
  logic                                                         filled_valid;
  car_tex_filled_t                                              filled;
  logic                 [ CarTexTagBanks-1:0]                   release_valid;
  car_tex_line_t        [ CarTexTagBanks-1:0]                   release_line;
  logic                 [    CarTexLines-1:0]                   line_filled;
  logic                 [    CarTexLines-1:0]                   line_error;
  logic                                                         invalidate;
  logic                                                         hold;
  logic                                                         tag_empty;
  logic                                                         probe_event;
  logic                                                         lookup_event;
  logic                                                         stall_event;
  logic                                                         arvalid;
  logic                                                         arready;
  logic                 [    CarTexAddrW-1:0]                   araddr;
  logic                 [                7:0]                   arlen;
  logic                 [                2:0]                   arsize;
  logic                 [                1:0]                   arburst;
  logic                                                         rvalid;
  logic                                                         rready;
  logic                 [   CarAxisDataW-1:0]                   rdata;
  logic                 [                1:0]                   rresp;
  logic                                                         rlast;
  logic                                                         write;
  car_tex_line_t                                                write_line;
  logic                 [CarTexDataBanks-1:0][ CarTexWordW-1:0] write_data;
  logic                                                         fill_busy;
  logic                                                         miss_event;
  logic                                                         beat_event;
  logic                                                         error_event;
  logic                                                         out_valid;
  logic                                                         out_ready;
  car_tex_texels_t                                              out_item;
  logic                                                         data_busy;

  car_tex_tag u_tag (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_item),
      .push_o         (push),
      .pass_o         (pass),
      .fifo_full_i    (fifo_full),
      .miss_valid_o   (miss_valid),
      .miss_ready_i   (miss_ready),
      .miss_o         (miss),
      .filled_valid_i (filled_valid),
      .filled_i       (filled),
      .release_valid_i(release_valid),
      .release_line_i (release_line),
      .line_filled_o  (line_filled),
      .line_error_o   (line_error),
      .hold_i         (hold),
      .invalidate_i   (invalidate),
      .empty_o        (tag_empty),
      .probe_o        (probe_event),
      .lookup_o       (lookup_event),
      .stall_set_o    (stall_event)
  );

  car_tex_fill u_fill (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .miss_valid_i   (miss_valid),
      .miss_ready_o   (miss_ready),
      .miss_i         (miss),
      .desc_i         (desc),
      .levels_i       (levels),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .write_o        (write),
      .write_line_o   (write_line),
      .write_data_o   (write_data),
      .filled_valid_o (filled_valid),
      .filled_o       (filled),
      .busy_o         (fill_busy),
      .miss_o         (miss_event),
      .fill_beat_o    (beat_event),
      .mem_error_o    (error_event)
  );

  car_tex_data u_data (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .pass_i         (pass),
      .full_o         (fifo_full),
      .line_filled_i  (line_filled),
      .line_error_i   (line_error),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .write_i        (write),
      .write_line_i   (write_line),
      .write_data_i   (write_data),
      .desc_i         (desc),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out_item),
      .busy_o         (data_busy)
  );

  // MEMORY CONTENTS
  // Every byte is a hash of its address and the epoch, and a block whose hash says so answers
  // with SLVERR on every read in that epoch. An invalidation starts a new epoch.
  int unsigned epoch = 0;
  bit          errors_on = 1'b0;
  int unsigned error_rate = 16;

  // Directed cases: the next reads of an address that fail, answers withheld, a fixed latency
  // and AR always ready.
  int          fail_reads  [longint];
  int          read_count  [longint];
  bit          mem_hold = 1'b0;
  int          fixed_latency = -1;
  bit          steady = 1'b0;  // AR and the output always ready

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic logic [7:0] mem_byte(longint address);
    int unsigned word;
    word = mix(int'(address >> 2) ^ mix(epoch + 32'h9e37));
    return word[8*(address%4)+:8];
  endfunction

  function automatic bit mem_error(longint block_address);
    return errors_on && (mix(int'(block_address >> 4) ^ (epoch * 32'h51ed)) % error_rate == 0);
  endfunction

  // TEXEL REFERENCE
  function automatic int texel_bytes(car_tex_format_e format);
    case (format)
      CarTexFmtRgba8: return 4;
      CarTexFmtR8:    return 1;
      default:        return 2;
    endcase
  endfunction

  function automatic longint block_address(int slot, int level, int bx, int by);
    int size;
    size = 16 * texel_bytes(desc[slot].format);
    return longint'(desc[slot].base) + 64 * longint'(levels[slot][level].offset) +
           (longint'(by) * levels[slot][level].bpr + bx) * size;
  endfunction

  // A block is read with its beat: 32-byte aligned for the 1- and 2-byte formats.
  function automatic longint read_address(int slot, int level, int bx, int by);
    longint address;
    address = block_address(slot, level, bx, by);
    return desc[slot].format == CarTexFmtRgba8 ? address : address & ~longint'(31);
  endfunction

  function automatic logic [7:0] widen(int value, int bits);
    case (bits)
      4: return 8'(value * 17);
      5: return 8'((value << 3) | (value >> 2));
      default: return 8'((value << 2) | (value >> 4));
    endcase
  endfunction

  function automatic car_rgba8_t texel_value(int slot, int level, int x, int y);
    longint address;
    int     size;
    int     half;
    logic [7:0] r, g, b, a;
    size    = texel_bytes(desc[slot].format);
    address = block_address(slot, level, x / 4, y / 4) + ((y % 4) * 4 + (x % 4)) * size;
    half    = {mem_byte(address + 1), mem_byte(address)};
    case (desc[slot].format)
      CarTexFmtRgba8: begin
        r = mem_byte(address);
        g = mem_byte(address + 1);
        b = mem_byte(address + 2);
        a = mem_byte(address + 3);
      end
      CarTexFmtRgb565: begin
        r = widen((half >> 11) & 31, 5);
        g = widen((half >> 5) & 63, 6);
        b = widen(half & 31, 5);
        a = 8'hff;
      end
      CarTexFmtRgba4444: begin
        r = widen((half >> 12) & 15, 4);
        g = widen((half >> 8) & 15, 4);
        b = widen((half >> 4) & 15, 4);
        a = widen(half & 15, 4);
      end
      CarTexFmtRgba5551: begin
        r = widen((half >> 11) & 31, 5);
        g = widen((half >> 6) & 31, 5);
        b = widen((half >> 1) & 31, 5);
        a = (half & 1) ? 8'hff : 8'h00;
      end
      CarTexFmtRg8: begin
        r = mem_byte(address);
        g = mem_byte(address + 1);
        b = 8'h00;
        a = 8'hff;
      end
      default: begin
        r = mem_byte(address);
        g = 8'h00;
        b = 8'h00;
        a = 8'hff;
      end
    endcase
    return {a, b, g, r};
  endfunction

  // EXPECTED PASSES
  typedef struct {
    logic [3:0]       present;
    logic [3:0]       border;
    car_rgba8_t [3:0] texel;
    bit               error;
    bit               pixel_first;
    bit               pixel_last;
    bit               req_last;
    bit               marker;
    logic [15:0]      tag;
    logic [7:0]       frac_x;
    bit               error_any;   // either error value; the one seen is kept in error_seen
  } expect_t;

  expect_t expected[$];

  // Passes of a probe: one, or one per texel column or row at a conflicting repeat edge, or one
  // per texel at a corner that conflicts in both axes.
  task automatic expect_item(car_tex_fetch_t item, int xs[2], int ys[2]);
    int            passes;
    logic    [3:0] masks  [4];
    expect_t       e;
    passes   = 1;
    masks[0] = 4'b1111;
    if (item.conflict_x && item.conflict_y) begin
      passes = 4;
      for (int p = 0; p < 4; p++) masks[p] = 4'b0001 << p;
    end else if (item.conflict_x) begin
      passes   = 2;
      masks[0] = 4'b0101;
      masks[1] = 4'b1010;
    end else if (item.conflict_y) begin
      passes   = 2;
      masks[0] = 4'b0011;
      masks[1] = 4'b1100;
    end
    for (int p = 0; p < passes; p++) begin
      e.present     = item.marker ? 4'b0000 : masks[p];
      e.border      = '0;
      e.error       = 1'b0;
      e.error_any   = 1'b0;
      e.pixel_first = item.pixel_first && p == 0;
      e.pixel_last  = item.pixel_last && p == passes - 1;
      e.req_last    = item.req_last && p == passes - 1;
      e.marker      = item.marker;
      e.tag         = item.req.tag;
      e.frac_x      = item.frac_x;
      for (int t = 0; t < 4; t++) begin
        e.texel[t] = '0;
        if (e.present[t]) begin
          if (item.x[t%2].border || item.y[t/2].border) begin
            e.border[t] = 1'b1;
            e.texel[t]  = desc[item.slot].border;
          end else if (mem_error(
                  read_address(item.slot, item.level, xs[t%2] / 4, ys[t/2] / 4)
              )) begin
            e.error = 1'b1;
          end else begin
            e.texel[t] = texel_value(item.slot, item.level, xs[t%2], ys[t/2]);
          end
        end
      end
      expected.push_back(e);
    end
  endtask

  // PROBE GENERATOR
  // Positions cluster on few blocks so that probes collide, and repeat edges are visited often.
  int items_sent = 0;
  int items_total = 4000;
  int tag_count = 0;
  bit feed_on = 1'b1;
  int split_count        [4];

  function automatic int wrap_index(int i, int size, car_tex_wrap_e mode, output bit outside);
    outside = 1'b0;
    case (mode)
      CarTexWrapRepeat: return i < 0 ? i + size : (i >= size ? i - size : i);
      CarTexWrapEdge:   return i < 0 ? 0 : (i >= size ? size - 1 : i);
      default: begin
        outside = i < 0 || i >= size;
        return outside ? 0 : i;
      end
    endcase
  endfunction

  task automatic make_item(output car_tex_fetch_t item, output int xs[2], output int ys[2]);
    int            slot;
    int            level;
    bit            linear;
    int            size    [2];
    int            index   [2] [2];
    bit            outside;
    bit            conflict[2];
    car_tex_wrap_e mode;
    item              = '0;
    slot              = $urandom_range(Slots - 1);
    level             = $urandom_range(Levels - 1);
    linear            = $urandom_range(9) != 0;
    size[0]           = width[slot][level];
    size[1]           = height[slot][level];
    item.req.tag      = 16'(tag_count);
    item.req.mask     = 4'b0001;
    item.slot         = 3'(slot);
    item.level        = 4'(level);
    item.probes       = 5'd1;
    item.level_weight = 9'd256;
    item.pixel_first  = 1'b1;
    item.pixel_last   = 1'b1;
    item.req_last     = 1'b1;
    tag_count++;
    if ($urandom_range(49) == 0) begin
      item.marker = 1'b1;
      return;
    end
    for (int a = 0; a < 2; a++) begin
      int r;
      r = $urandom_range(9);
      mode = r < 6 ? CarTexWrapRepeat : (r < 8 ? CarTexWrapEdge : CarTexWrapBorder);
      index[a][0] = $urandom_range(3) == 0 ? size[a] - 1 : $urandom_range(size[a] - 1);
      if (slot == 2) index[a][0] = 32 * $urandom_range(size[a] / 32 - 1) + $urandom_range(6);
      if (mode == CarTexWrapBorder && $urandom_range(3) == 0) index[a][0] = -1;
      index[a][1] = linear ? index[a][0] + 1 : index[a][0];
      conflict[a] = 1'b0;
      for (int t = 0; t < 2; t++) begin
        int w;
        w = wrap_index(index[a][t], size[a], mode, outside);
        if (a == 0) begin
          item.x[t].block  = 12'(w / 4);
          item.x[t].texel  = 2'(w % 4);
          item.x[t].border = outside;
          xs[t]            = w;
        end else begin
          item.y[t].block  = 12'(w / 4);
          item.y[t].texel  = 2'(w % 4);
          item.y[t].border = outside;
          ys[t]            = w;
        end
      end
      if (linear && mode == CarTexWrapRepeat && index[a][0] == size[a] - 1) begin
        int blocks;
        blocks = (size[a] + 3) / 4;
        conflict[a] = (size[a] % 2 == 1 && size[a] >= 5) || (blocks % 2 == 1 && blocks >= 3);
      end
    end
    item.conflict_x = conflict[0];
    item.conflict_y = conflict[1];
    item.frac_x     = linear ? 8'($urandom) : 8'd0;
    item.frac_y     = linear ? 8'($urandom) : 8'd0;
    split_count[{conflict[1], conflict[0]}]++;
  endtask

  // MEMORY MODEL
  typedef struct {
    longint address;
    int     beats;
    longint due;
    bit     error;
  } read_t;

  read_t  reads           [$];
  longint cycle = 0;
  int     beat_index = 0;
  int     reads_total = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Every signal of the memory side is driven and sampled at the falling edge: a handshake seen
  // there takes place at the next rising edge.
  bit r_taken = 1'b0;

  always @(negedge clk) begin
    read_t r;
    bit    in_texture;
    bit    shared_beat;
    int    same;
    if (rst_n) begin
      if (r_taken) begin
        if (rlast) begin
          void'(reads.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end

      arready = steady || $urandom_range(3) != 0;
      if (arvalid && arready) begin
        if (arsize != 3'd5 || arburst != 2'b01) $error("AR size or burst wrong");
        // Two R8 blocks share a beat, so their beat may be read twice at once.
        same = 0;
        shared_beat = 0;
        foreach (reads[i]) begin
          if (reads[i].address == longint'(araddr)) same++;
        end
        in_texture = 1'b0;
        for (int s = 0; s < Slots; s++) begin
          if (longint'(araddr) >= longint'(desc[s].base) && longint'(araddr) < tex_end[s]) begin
            in_texture  = 1'b1;
            shared_beat = desc[s].format == CarTexFmtR8;
            if ((desc[s].format == CarTexFmtRgba8) != (arlen == 8'd1)) $error("AR length wrong");
          end
        end
        if (same > (shared_beat ? 1 : 0)) $error("block at 0x%0h read twice in flight", araddr);
        if (!in_texture) $error("read at 0x%0h outside every texture", araddr);
        r.address = longint'(araddr);
        r.beats   = int'(arlen) + 1;
        r.due     = cycle + (fixed_latency >= 0 ? longint'(fixed_latency) :
                             longint'($urandom_range(60)) + 2);
        r.error   = mem_error(r.address);
        if (fail_reads.exists(r.address) && fail_reads[r.address] > 0) begin
          r.error = 1'b1;
          fail_reads[r.address]--;
        end
        if (!read_count.exists(r.address)) read_count[r.address] = 0;
        read_count[r.address]++;
        reads.push_back(r);
        reads_total++;
      end

      rvalid = 1'b0;
      rdata  = '0;
      rresp  = 2'b00;
      rlast  = 1'b0;
      if (reads.size() > 0 && reads[0].due <= cycle && !mem_hold) begin
        rvalid = 1'b1;
        for (int k = 0; k < 32; k++) begin
          rdata[8*k+:8] = mem_byte(reads[0].address + 32 * beat_index + k);
        end
        rresp = reads[0].error ? 2'b10 : 2'b00;
        rlast = beat_index == reads[0].beats - 1;
      end
      r_taken   = rvalid && rready;
      out_ready = steady || $urandom_range(4) != 0;
    end else begin
      arready   = 1'b0;
      rvalid    = 1'b0;
      rlast     = 1'b0;
      rresp     = 2'b00;
      rdata     = '0;
      out_ready = 1'b0;
    end
  end

  // SCOREBOARD
  int passes_checked = 0;
  int errors_seen = 0;
  int last_progress = 0;
  bit error_seen = 1'b0;

  always @(posedge clk) begin
    if ($test$plusargs("TRACE") && rst_n && push)
      $display("%0d push tag %0h present %b", cycle, pass.req.tag, pass.present);
    if ($test$plusargs("TRACE") && rst_n && in_valid && in_ready)
      $display("%0d in tag %0h", cycle, in_item.req.tag);
    if ($test$plusargs("TRACE") && rst_n && miss_valid && miss_ready)
      $display(
          "%0d miss line %0h slot %0d level %0d bx %0d by %0d",
          cycle,
          miss.line,
          miss.slot,
          miss.level,
          miss.bx,
          miss.by
      );
    if ($test$plusargs("TRACE") && rst_n && arvalid && arready)
      $display("%0d ar %0h", cycle, araddr);
    if ($test$plusargs("TRACE") && rst_n && filled_valid)
      $display("%0d filled %0h err %0b", cycle, filled.line, filled.error);
    if ($test$plusargs("TRACE") && rst_n && invalidate) $display("%0d invalidate", cycle);
    if (rst_n && out_valid && out_ready) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("pass out with none expected");
      end else begin
        e = expected.pop_front();
        if (out_item.marker != e.marker || out_item.req.tag != e.tag ||
            out_item.pixel_first != e.pixel_first || out_item.pixel_last != e.pixel_last ||
            out_item.req_last != e.req_last || out_item.frac_x != e.frac_x) begin
          $error("pass %0d: flags differ (tag %0h, expected %0h)", passes_checked,
                 out_item.req.tag, e.tag);
        end
        if (e.error_any) begin
          error_seen = out_item.err_memory;
          e.error    = out_item.err_memory;
        end
        if (out_item.err_memory != e.error) begin
          $error("pass %0d tag %0h: error bit %0b, expected %0b", passes_checked, e.tag,
                 out_item.err_memory, e.error);
        end
        for (int t = 0; t < 4; t++) begin
          if (!e.error && out_item.texel[t] != e.texel[t]) begin
            $error("pass %0d tag %0h texel %0d: %08h, expected %08h", passes_checked, e.tag, t,
                   out_item.texel[t], e.texel[t]);
          end
        end
        if (e.error) errors_seen++;
        passes_checked++;
        last_progress <= int'(cycle);
      end
    end
  end

  // DESCRIPTOR SETUP
  // Slot 0 is RGBA8 at 20 x 20 (odd block counts at levels 0 and 1, odd size at level 2), slot 1
  // takes the other formats in turn at 25 x 15, and slot 2 is RGBA8 at 128 x 128, where the probes
  // crowd one set of each bank.
  task automatic setup_slots(car_tex_format_e format1);
    int sizes[Slots][2];
    sizes[0] = '{20, 20};
    sizes[1] = '{25, 15};
    sizes[2] = '{128, 128};
    desc = '0;
    levels = '0;
    for (int s = 0; s < Slots; s++) begin
      longint offset;
      desc[s].valid = 1'b1;
      desc[s].base = 40'h10_0000 * (s + 1);
      desc[s].format = s == 1 ? format1 : CarTexFmtRgba8;
      desc[s].border = 32'($urandom);
      offset = 0;
      for (int l = 0; l < Levels; l++) begin
        int bx;
        int by;
        width[s][l]  = sizes[s][0] >> l > 0 ? sizes[s][0] >> l : 1;
        height[s][l] = sizes[s][1] >> l > 0 ? sizes[s][1] >> l : 1;
        bx = (width[s][l] + 3) / 4;
        by = (height[s][l] + 3) / 4;
        levels[s][l].offset = 26'(offset);
        levels[s][l].bpr    = 13'(bx);
        offset += (longint'(bx) * by * 16 * texel_bytes(desc[s].format) + 63) / 64;
      end
      tex_end[s] = longint'(desc[s].base) + 64 * offset;
    end
  endtask

  // STIMULUS
  car_tex_format_e formats[5] = '{
      CarTexFmtRgb565,
      CarTexFmtRgba4444,
      CarTexFmtRgba5551,
      CarTexFmtRg8,
      CarTexFmtR8
  };

  // DIRECTED CASES
  // A probe on level 0 under repeat: one texel, or the 2x2 footprint from (x, y)
  task automatic directed_item(int slot, int x, int y, bit linear, output car_tex_fetch_t item,
                               output int xs[2], output int ys[2]);
    int  pos  [2];
    int  size [2];
    bit  outside;
    bit  conflict[2];
    item              = '0;
    pos               = '{x, y};
    size              = '{width[slot][0], height[slot][0]};
    item.req.tag      = 16'(tag_count);
    item.req.mask     = 4'b0001;
    item.slot         = 3'(slot);
    item.probes       = 5'd1;
    item.level_weight = 9'd256;
    item.pixel_first  = 1'b1;
    item.pixel_last   = 1'b1;
    item.req_last     = 1'b1;
    tag_count++;
    for (int a = 0; a < 2; a++) begin
      int blocks;
      for (int t = 0; t < 2; t++) begin
        int w;
        w = wrap_index(linear ? pos[a] + t : pos[a], size[a], CarTexWrapRepeat, outside);
        if (a == 0) begin
          item.x[t].block = 12'(w / 4);
          item.x[t].texel = 2'(w % 4);
          xs[t]           = w;
        end else begin
          item.y[t].block = 12'(w / 4);
          item.y[t].texel = 2'(w % 4);
          ys[t]           = w;
        end
      end
      blocks      = (size[a] + 3) / 4;
      conflict[a] = linear && pos[a] == size[a] - 1 &&
                    ((size[a] % 2 == 1 && size[a] >= 5) || (blocks % 2 == 1 && blocks >= 3));
    end
    item.conflict_x = conflict[0];
    item.conflict_y = conflict[1];
    item.frac_x     = linear ? 8'($urandom) : 8'd0;
    item.frac_y     = linear ? 8'($urandom) : 8'd0;
  endtask

  task automatic send(car_tex_fetch_t item);
    in_item  = item;
    in_valid = 1'b1;
    #1;
    while (!in_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    in_valid = 1'b0;
    items_sent++;
  endtask

  // One probe with its expected passes, sent at once
  task automatic probe(int x, int y, bit linear, bit error = 1'b0, bit error_any = 1'b0);
    car_tex_fetch_t item;
    int             xs[2];
    int             ys[2];
    directed_item(2, x, y, linear, item, xs, ys);
    expect_item(item, xs, ys);
    expected[expected.size()-1].error     = error;
    expected[expected.size()-1].error_any = error_any;
    send(item);
  endtask

  function automatic int reads_of(int bx, int by);
    longint address;
    address = read_address(2, 0, bx, by);
    return read_count.exists(address) ? read_count[address] : 0;
  endfunction

  // Drops seen from the tag unit's own signals, only to confirm that a case met its timing: a
  // hit of a waiting stage 2 on a line dropped at the edge, and a stage 1 hit on a line dropped
  // at the edge at which it moves to stage 2.
  int stage2_drops = 0;
  int stage1_drops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < CarTexTagBanks; b++) begin
        if (u_tag.s2_valid_q && !u_tag.go && u_tag.s2_hit_q[b] &&
            u_tag.drop[{2'(b), u_tag.s2_q.set[b], u_tag.s2_way_q[b]}]) begin
          stage2_drops++;
        end
        for (int w = 0; w < CarTexWays; w++) begin
          if (u_tag.s1_move && u_tag.s1_hit[b][w] &&
              u_tag.drop[{2'(b), u_tag.s1_q.set[b], 2'(w)}]) begin
            stage1_drops++;
          end
        end
      end
    end
  end

  // Victims by bank and way, and stage 2 waiting on a full set by bank; the cover points of the
  // tag unit sit in generate loops, which the coverage report merges.
  int victims[CarTexTagBanks][CarTexWays];
  int full_sets[CarTexTagBanks];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < CarTexTagBanks; b++) begin
        if (u_tag.go && u_tag.need[b]) victims[b][u_tag.victim[b]]++;
        if (u_tag.s2_valid_q && u_tag.need[b] && !u_tag.found[b]) full_sets[b]++;
      end
    end
  end

  // Two probes back to back on one block not in the cache: one read, both get its data.
  task automatic case_one_read();
    int earlier;
    commit();
    earlier = reads_of(10, 10);
    probe(40, 40, 1'b0);
    probe(42, 41, 1'b0);
    drain();
    if (reads_of(10, 10) - earlier != 1) begin
      $error("case one read: block read %0d times", reads_of(10, 10) - earlier);
    end
  endtask

  // Slot 2 is 128 x 128 RGBA8, whose level-0 set is {by[2:1], bx[2:1]} xor 8. Probe A reads
  // X = (0, 0) in bank 0 and Y = (1, 0) in bank 1. C1 to C4 fill set 8 of bank 2 with (8, 1),
  // (16, 1), (24, 1) and (0, 9). B reads X and Z = (0, 1) in that set, so it waits in stage 2
  // with a hit on X until C1 leaves, which is after A. The first read of X fails: A carries
  // the error, X is dropped as A leaves, and B reads it again without error.
  task automatic case_waiting_hit();
    int earlier;
    int drops;
    int waited;
    commit();
    earlier = reads_of(0, 0);
    drops  = stage2_drops;
    fail_reads[read_address(2, 0, 0, 0)] = 1;
    mem_hold = 1'b1;
    probe(3, 0, 1'b1, 1'b1);
    probe(32, 4, 1'b0);
    probe(64, 4, 1'b0);
    probe(96, 4, 1'b0);
    probe(0, 36, 1'b0);
    probe(0, 3, 1'b1);
    waited = 0;
    while (!stall_event) begin
      @(negedge clk);
      if (++waited > 200) begin
        $error("case waiting hit: B never waited on its set");
        break;
      end
    end
    repeat (10) @(negedge clk);
    mem_hold = 1'b0;
    drain();
    if (reads_of(0, 0) - earlier != 2) begin
      $error("case waiting hit: X read %0d times, expected 2", reads_of(0, 0) - earlier);
    end
    if (stage2_drops == drops) $error("case waiting hit: no drop under a waiting stage 2");
  endtask

  // Probe A reads X = (0, 0) and Y = (1, 0), and the first read of Y fails. The same probe C
  // follows after a delay that is swept until C is compared in the cycle in which A releases Y.
  // C carries the error only when it joined A on the line; otherwise Y is read again.
  task automatic case_compare_at_drop();
    bit reached;
    reached = 1'b0;
    steady  = 1'b1;
    fixed_latency = 2;
    for (int delay = 0; delay < 24; delay++) begin
      int earlier;
      int drops;
      commit();
      earlier = reads_of(1, 0);
      drops  = stage1_drops;
      fail_reads[read_address(2, 0, 1, 0)] = 1;
      mem_hold = 1'b1;
      probe(3, 0, 1'b1, 1'b1);
      repeat (8) @(negedge clk);
      mem_hold = 1'b0;
      repeat (delay) @(negedge clk);
      probe(3, 0, 1'b1, 1'b0, 1'b1);
      drain();
      if (reads_of(1, 0) - earlier != (error_seen ? 1 : 2)) begin
        $error("case compare at drop, delay %0d: Y read %0d times with error %0b", delay,
               reads_of(1, 0) - earlier, error_seen);
      end
      if (stage1_drops != drops) begin
        reached = 1'b1;
        if (error_seen) $error("case compare at drop, delay %0d: C joined a dropped line", delay);
      end
    end
    steady = 1'b0;
    fixed_latency = -1;
    if (!reached) $error("case compare at drop: no compare in the cycle of the drop");
  endtask

  // 140 probes on one block while its read is withheld: the latency FIFO fills, stage 2 waits.
  task automatic case_full_fifo();
    int full_cycles;
    commit();
    mem_hold = 1'b1;
    full_cycles = 0;
    fork
      begin
        while (full_cycles < 16) begin
          @(negedge clk);
          if (fifo_full) full_cycles++;
        end
        mem_hold = 1'b0;
      end
    join_none
    for (int n = 0; n < 140; n++) begin
      probe(40 + n % 4, 40 + (n / 4) % 4, 1'b0);
    end
    drain();
    if (full_cycles < 16) $error("case full FIFO: the latency FIFO did not fill");
  endtask

  task automatic drain();
    int start;
    start = int'(cycle);
    while (expected.size() != 0 || !tag_empty || fill_busy || data_busy) begin
      @(posedge clk);
      if (int'(cycle) - start > Watchdog) begin
        $error("watchdog: the unit did not drain (%0d passes expected)", expected.size());
        $finish;
      end
    end
  endtask

  // A commit as the register file runs it: hold rises with misses still outstanding, the input
  // stops, the unit drains, every line is invalidated and hold falls.
  task automatic commit();
    @(negedge clk);
    hold = 1'b1;
    drain();
    @(negedge clk);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    hold = 1'b0;
    epoch++;
  endtask

  initial begin
    int phases;
    int per_phase;
    rst_n = 1'b0;
    if (!$value$plusargs("ITEMS=%d", items_total)) items_total = 4000;
    phases    = 5;
    per_phase = items_total / phases;
    in_valid   = 1'b0;
    in_item    = '0;
    invalidate = 1'b0;
    hold       = 1'b0;
    setup_slots(formats[0]);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);

    if (!$test$plusargs("NO_CASES")) begin
      case_one_read();
      case_waiting_hit();
      case_compare_at_drop();
      case_full_fifo();
      $display("directed cases done: %0d passes, %0d reads, stage 2 drops %0d, stage 1 drops %0d",
               passes_checked, reads_total, stage2_drops, stage1_drops);
    end

    for (int phase = 0; phase < phases; phase++) begin
      errors_on  = phase >= 2;
      error_rate = phase >= 3 ? 4 : 16;
      for (int n = 0; n < per_phase; n++) begin
        car_tex_fetch_t item;
        int xs[2];
        int ys[2];
        make_item(item, xs, ys);
        expect_item(item, xs, ys);
        in_item  = item;
        in_valid = 1'b1;
        #1;
        while (!in_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        in_valid = 1'b0;
        if ($urandom_range(7) == 0) repeat ($urandom_range(3)) @(negedge clk);
        items_sent++;
      end

      // The memory changes with the invalidation.
      commit();
      setup_slots(formats[(phase+1)%5]);
    end

    drain();
    if (items_total > 0 && (split_count[1] == 0 || split_count[2] == 0 || split_count[3] == 0)) begin
      $error("split passes not reached: u %0d, v %0d, corner %0d", split_count[1], split_count[2],
             split_count[3]);
    end
    if (errors_seen == 0) $error("no memory error reached the output");
    if (items_total > 0) begin
      for (int b = 0; b < CarTexTagBanks; b++) begin
        if (full_sets[b] == 0) $error("bank %0d never waited on a full set", b);
        for (int w = 0; w < CarTexWays; w++) begin
          if (victims[b][w] == 0) $error("bank %0d never took way %0d as a victim", b, w);
        end
      end
    end
    $display(
        "items %0d, passes %0d, reads %0d, passes with memory errors %0d, splits u %0d v %0d corner %0d",
        items_sent, passes_checked, reads_total, errors_seen, split_count[1], split_count[2],
        split_count[3]);
    $display("TEST PASSED");
    $finish;
  end

  // The cycle watchdog ends a run that stops making progress.
  always @(posedge clk) begin
    if (rst_n && expected.size() != 0 && int'(cycle) - last_progress > Watchdog) begin
      $error("watchdog: no pass out for %0d cycles", Watchdog);
      $finish;
    end
  end

endmodule
