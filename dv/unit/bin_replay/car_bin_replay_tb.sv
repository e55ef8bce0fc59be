// Unit testbench of the replay, the read port and the bank unit over a memory model.
module car_bin_replay_tb;

  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_replay_model::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Watchdog    = 3_000_000;
  localparam int unsigned RandomPasses = 120;
  localparam real         MinRate     = 0.9;

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // BANK EVENTS, driven as the front and the list would
  logic                     pass_open;
  logic                     pass_close;
  logic                     pass_bank;
  car_bin_pass_t            pass_info;
  logic                     flush_done;
  logic                     flush_bank;
  logic [CarBinChunkIdxW:0] chunk_top;
  logic [1:0]               wr_idle;
  car_bin_bank_e [1:0]      bank_state;
  car_bin_pass_t [1:0]      bank_pass;
  logic                     replay_start;
  logic                     replay_done;
  logic                     replay_bank;

  // TAIL TABLES
  logic                     tail_rd_en;
  logic                     tail_rd_bank;
  car_bin_idx_t             tail_rd_bin;
  car_bin_tail_t            tail_rd;
  car_bin_tail_t            tail_mem[2][CarBinMaxBins];

  always_ff @(posedge clk_i) begin
    if (tail_rd_en) tail_rd <= tail_mem[tail_rd_bank][tail_rd_bin];
  end

  // READ STREAMS AND MEMORY PORT
  logic             chunk_req_valid;
  logic             chunk_req_ready;
  car_bin_rd_req_t  chunk_req;
  logic             chunk_beat_valid;
  logic             chunk_beat_ready;
  car_bin_rd_beat_t chunk_beat;
  logic             data_req_valid;
  logic             data_req_ready;
  car_bin_rd_req_t  data_req;
  logic             data_beat_valid;
  logic             data_beat_ready;
  car_bin_rd_beat_t data_beat;

  logic [CarBinIdW-1:0]    arid;
  car_bin_addr_t           araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    arvalid;
  logic                    arready;
  logic [CarBinIdW-1:0]    rid;
  logic [CarAxisDataW-1:0] rdata;
  logic [1:0]              rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;

  // OUTPUT
  logic                      out_valid;
  logic                      out_ready;
  logic [CarAxisDataW-1:0]   out_data;
  logic [CarBinOutUserW-1:0] out_user;
  logic                      out_last;
  logic                      rd_err;
  logic                      list_err;
  logic                      replay_busy;
  logic                      rd_busy;

  car_bin_bank u_bank (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_open_i    (pass_open),
    .pass_close_i   (pass_close),
    .pass_bank_i    (pass_bank),
    .pass_i         (pass_info),
    .flush_done_i   (flush_done),
    .flush_bank_i   (flush_bank),
    .chunk_top_i    (chunk_top),
    .wr_idle_i      (wr_idle),
    .replay_start_i (replay_start),
    .replay_done_i  (replay_done),
    .replay_bank_i  (replay_bank),
    .bank_state_o   (bank_state),
    .bank_pass_o    (bank_pass)
  );

  car_bin_replay u_replay (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .bank_state_i       (bank_state),
    .bank_pass_i        (bank_pass),
    .replay_start_o     (replay_start),
    .replay_done_o      (replay_done),
    .replay_bank_o      (replay_bank),
    .tail_rd_en_o       (tail_rd_en),
    .tail_rd_bank_o     (tail_rd_bank),
    .tail_rd_bin_o      (tail_rd_bin),
    .tail_rd_i          (tail_rd),
    .chunk_req_valid_o  (chunk_req_valid),
    .chunk_req_ready_i  (chunk_req_ready),
    .chunk_req_o        (chunk_req),
    .chunk_beat_valid_i (chunk_beat_valid),
    .chunk_beat_ready_o (chunk_beat_ready),
    .chunk_beat_i       (chunk_beat),
    .data_req_valid_o   (data_req_valid),
    .data_req_ready_i   (data_req_ready),
    .data_req_o         (data_req),
    .data_beat_valid_i  (data_beat_valid),
    .data_beat_ready_o  (data_beat_ready),
    .data_beat_i        (data_beat),
    .m_axis_tvalid_o    (out_valid),
    .m_axis_tready_i    (out_ready),
    .m_axis_tdata_o     (out_data),
    .m_axis_tuser_o     (out_user),
    .m_axis_tlast_o     (out_last),
    .rd_err_o           (rd_err),
    .list_err_o         (list_err),
    .busy_o             (replay_busy)
  );

  car_bin_axi_rd u_axi_rd (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .chunk_req_valid_i  (chunk_req_valid),
    .chunk_req_ready_o  (chunk_req_ready),
    .chunk_req_i        (chunk_req),
    .chunk_beat_valid_o (chunk_beat_valid),
    .chunk_beat_ready_i (chunk_beat_ready),
    .chunk_beat_o       (chunk_beat),
    .data_req_valid_i   (data_req_valid),
    .data_req_ready_o   (data_req_ready),
    .data_req_i         (data_req),
    .data_beat_valid_o  (data_beat_valid),
    .data_beat_ready_i  (data_beat_ready),
    .data_beat_o        (data_beat),
    .m_axi_arid_o       (arid),
    .m_axi_araddr_o     (araddr),
    .m_axi_arlen_o      (arlen),
    .m_axi_arsize_o     (arsize),
    .m_axi_arburst_o    (arburst),
    .m_axi_arvalid_o    (arvalid),
    .m_axi_arready_i    (arready),
    .m_axi_rid_i        (rid),
    .m_axi_rdata_i      (rdata),
    .m_axi_rresp_i      (rresp),
    .m_axi_rlast_i      (rlast),
    .m_axi_rvalid_i     (rvalid),
    .m_axi_rready_o     (rready),
    .busy_o             (rd_busy)
  );

  // MODES
  bit          perf_mode;      // memory and sink never stall, 100-cycle latency
  int unsigned latency_max;
  int unsigned gap_pct;        // R cycles without a beat
  int unsigned ar_stall_pct;
  int unsigned sink_stall_pct;
  int unsigned errors;
  longint unsigned cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // MEMORY MODEL
  // Reads of one ID are answered in order; the two IDs interleave beat by beat.
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  burst_t          rq[2][$];
  int unsigned     beat_pos[2];
  longint unsigned last_due[2];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq[0].delete();
      rq[1].delete();
      beat_pos = '{0, 0};
      last_due = '{0, 0};
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      int unsigned id;
      bit          have;
      if (arvalid && arready) begin
        burst_t b;
        longint unsigned lat;
        lat    = perf_mode ? 100 : 1 + $urandom_range(latency_max);
        b.addr  = longint'(araddr);
        b.beats = arlen + 1;
        b.due   = cycle + lat;
        if (b.due < last_due[arid]) b.due = last_due[arid];
        last_due[arid] = b.due;
        rq[arid].push_back(b);
      end
      if (rvalid && rready) begin
        beat_pos[rid]++;
        if (beat_pos[rid] == rq[rid][0].beats) begin
          void'(rq[rid].pop_front());
          beat_pos[rid] = 0;
        end
      end
      have = 0;
      id   = 0;
      if (perf_mode || $urandom_range(99) >= gap_pct) begin
        bit ready0;
        bit ready1;
        ready0 = rq[0].size() != 0 && rq[0][0].due <= cycle;
        ready1 = rq[1].size() != 0 && rq[1][0].due <= cycle;
        if (ready0 && ready1) begin
          have = 1;
          if (perf_mode) id = (rq[1][0].due < rq[0][0].due) ? 1 : 0;
          else id = $urandom_range(1);
        end else if (ready0 || ready1) begin
          have = 1;
          id   = ready1 ? 1 : 0;
        end
      end
      rvalid <= have;
      if (have) begin
        longint unsigned addr;
        addr = rq[id][0].addr + 32 * beat_pos[id];
        rid   <= 1'(id);
        rdata <= read_beat(addr);
        rresp <= beat_err(addr) ? 2'b10 : 2'b00;
        rlast <= beat_pos[id] == rq[id][0].beats - 1;
      end
      arready <= perf_mode || $urandom_range(99) >= ar_stall_pct;
    end
  end

  always @(posedge clk_i) begin
    out_ready <= perf_mode || $urandom_range(99) >= sink_stall_pct;
  end

  // EXPECTED STREAM
  beat_t       expected[$];
  int unsigned exp_rd_err;
  int unsigned exp_list_err;
  int unsigned got_rd_err;
  int unsigned got_list_err;
  int unsigned beats_out;
  int unsigned starts;
  int unsigned dones;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_valid && out_ready) begin
        beats_out++;
        if (expected.size() == 0) begin
          $error("output beat %h with nothing expected", out_data);
          errors++;
        end else begin
          beat_t e;
          e = expected.pop_front();
          if (out_data !== e.data || out_user !== e.user || out_last !== e.last) begin
            $error("beat %0d: got %h user %b last %b, expected %h user %b last %b", beats_out,
                   out_data, out_user, out_last, e.data, e.user, e.last);
            errors++;
          end
        end
      end
      if (rd_err) got_rd_err++;
      if (list_err) got_list_err++;
      if (replay_start) starts++;
      if (replay_done) dones++;
    end
  end

  // READS STAY IN THE REPLAYED BANK
  car_bin_pass_t pass_copy[2];

  always @(posedge clk_i) begin
    if (rst_ni && arvalid && arready) begin
      int k;
      longint unsigned a;
      k = -1;
      a = longint'(araddr);
      for (int b = 0; b < 2; b++) if (bank_state[b] == CarBankReplaying) k = b;
      if (k < 0) begin
        $error("read %h while no bank replays", araddr);
        errors++;
      end else if (arid == CarBinIdChunk) begin
        longint unsigned base;
        base = longint'(pass_copy[k].region.pool_base);
        if (a < base || a + 32 * (arlen + 1) > base + 512 * longint'(pass_copy[k].chunk_top) ||
            (a - base) % 512 != 0 || arlen > 15) begin
          $error("chunk read %h len %0d outside bank %0d", araddr, arlen, k);
          errors++;
        end
      end else begin
        longint unsigned rbase;
        longint unsigned tbase;
        bit rec_ok;
        bit tok_ok;
        rbase  = longint'(pass_copy[k].region.rec_base);
        tbase  = longint'(pass_copy[k].region.tok_base);
        rec_ok = arlen == 2 && a >= rbase && (a - rbase) % 128 == 0 &&
                 a < rbase + 128 * longint'(pass_copy[k].rec_count);
        tok_ok = arlen == 0 && a >= tbase && (a - tbase) % 32 == 0 &&
                 a < tbase + 32 * longint'(pass_copy[k].tok_count);
        if (!rec_ok && !tok_ok) begin
          $error("data read %h len %0d outside bank %0d", araddr, arlen, k);
          errors++;
        end
      end
      if (arsize != CarBinAxiSize || arburst != CarBinAxiIncr) begin
        $error("read %h with size %0d burst %0d", araddr, arsize, arburst);
        errors++;
      end
    end
  end

  // PASS BUILDER
  // The list writer of the interface specification, section "Lists and entries".
  car_bin_region_t regions[2];
  car_bin_grid_t   grid;
  logic [CarAxisDataW-1:0] current_token;
  logic [31:0]     prim_counter;
  int unsigned     frame_num;
  int unsigned     pass_num;
  bit              frame_first;
  int unsigned     next_bank;
  int unsigned     alloc_skip;     // continuation chunks start this far above the list heads

  function automatic car_bin_grid_t make_grid(int unsigned x0, int unsigned y0, int unsigned w,
                                              int unsigned h, int unsigned lbw, int unsigned lbh);
    car_bin_grid_t g;
    int unsigned nx = (w + (1 << lbw) - 1) >> lbw;
    int unsigned ny = (h + (1 << lbh) - 1) >> lbh;
    g.x0      = 14'(x0);
    g.y0      = 14'(y0);
    g.w       = 15'(w);
    g.h       = 15'(h);
    g.log2_bw = 4'(lbw);
    g.log2_bh = 4'(lbh);
    g.bins_x1 = 11'(nx - 1);
    g.bins_y1 = 11'(ny - 1);
    g.count   = 13'(nx * ny);
    return g;
  endfunction

  typedef enum int {
    ShapeRandom,
    ShapeMesh,
    ShapeTiny,
    ShapeLong,    // lists of several chunks in the first bins
    ShapeExact    // 62 triangles in bin 0, so its end entry falls into slot 63
  } shape_e;

  // Builds pass k's records, tokens, lists and tail table, then corrupts it as asked.
  task automatic build_pass(input int k, input shape_e shape, input bit last, input int corrupt,
                            input int err_beats, input int mesh_tris, output car_bin_pass_t pass);
    int unsigned n = grid.count;
    int unsigned recs = 0;
    int unsigned toks = 0;
    int unsigned alloc = n + alloc_skip;
    int unsigned cur_tok_idx = 0;
    bit          has_list[] = new[n];
    int unsigned chunk[] = new[n];
    int unsigned slot[] = new[n];
    int          last_tok[] = new[n];
    int unsigned items;
    car_bin_tail_t tails[] = new[n];
    longint unsigned list_addr[$];
    longint unsigned link_addr[$];
    longint unsigned end_addr[$];

    pass = '0;
    pass.frame  = 16'(frame_num);
    pass.pass   = 8'(pass_num);
    pass.first  = frame_first;
    pass.last   = last;
    pass.grid   = grid;
    pass.region = regions[k];
    foreach (last_tok[b]) last_tok[b] = -1;

    write_beat(longint'(regions[k].tok_base), current_token);
    toks = 1;

    unique case (shape)
      ShapeMesh:  items = mesh_tris;
      ShapeTiny:  items = $urandom_range(3);
      ShapeLong:  items = 150 + $urandom_range(150);
      ShapeExact: items = 62;
      default:    items = $urandom_range(60);
    endcase
    for (int unsigned i = 0; i < items; i++) begin
      if (shape != ShapeMesh && shape != ShapeExact && $urandom_range(99) < 12) begin
        logic [CarAxisDataW-1:0] tok = {$urandom, $urandom, $urandom, $urandom, $urandom,
                                        $urandom, $urandom, $urandom};
        tok[7] = 1'b0;
        current_token = tok;
        prim_counter  = tok[63:32];
        cur_tok_idx   = toks;
        write_beat(longint'(regions[k].tok_base) + 32 * toks, tok);
        toks++;
      end else begin
        int unsigned hit_bins[$];
        int unsigned record = recs;
        for (int unsigned v = 0; v < 3; v++) begin
          write_beat(longint'(regions[k].rec_base) + 128 * record + 32 * v,
                     {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      i[7:0], 8'(v), 16'(record)});
        end
        recs++;
        if (shape == ShapeMesh) begin
          hit_bins.push_back((i / 8) % n);
        end else if (shape == ShapeExact) begin
          hit_bins.push_back(0);
        end else if (shape == ShapeLong) begin
          hit_bins.push_back($urandom_range(n < 3 ? n - 1 : 2));
          if ($urandom_range(3) == 0) begin
            int unsigned b2 = $urandom_range(n - 1);
            if (!(b2 inside {hit_bins})) hit_bins.push_back(b2);
          end
        end else begin
          int unsigned count = $urandom_range(99) < 10 ? 0 : 1 + $urandom_range(2);
          if ($urandom_range(99) < 5) count = n;
          for (int unsigned j = 0; j < count; j++) begin
            int unsigned b = (count == n) ? j : $urandom_range(n - 1);
            if (!(b inside {hit_bins})) hit_bins.push_back(b);
          end
        end
        foreach (hit_bins[j]) begin
          int unsigned b = hit_bins[j];
          if (!has_list[b]) begin
            has_list[b] = 1;
            chunk[b]    = b;
            slot[b]     = 0;
          end
          for (int unsigned pass_entry = 0; pass_entry < 2; pass_entry++) begin
            entry_t e;
            if (pass_entry == 0) begin
              if (last_tok[b] == int'(cur_tok_idx)) continue;
              e = state_entry(cur_tok_idx);
              last_tok[b] = cur_tok_idx;
            end else begin
              e = tri_entry(record, prim_counter);
            end
            if (slot[b] == 63) begin
              write_entry(chunk_addr(pass, chunk[b], 63), link_entry(alloc));
              list_addr.push_back(chunk_addr(pass, chunk[b], 63));
              link_addr.push_back(chunk_addr(pass, chunk[b], 63));
              chunk[b] = alloc;
              slot[b]  = 0;
              alloc++;
            end
            write_entry(chunk_addr(pass, chunk[b], slot[b]), e);
            list_addr.push_back(chunk_addr(pass, chunk[b], slot[b]));
            slot[b]++;
          end
        end
        prim_counter++;
        if (shape == ShapeRandom && $urandom_range(99) < 15) prim_counter += $urandom_range(3);
      end
    end

    for (int unsigned b = 0; b < n; b++) begin
      tails[b] = '0;
      if (has_list[b]) begin
        write_entry(chunk_addr(pass, chunk[b], slot[b]), end_entry());
        list_addr.push_back(chunk_addr(pass, chunk[b], slot[b]));
        end_addr.push_back(chunk_addr(pass, chunk[b], slot[b]));
        tails[b].nonempty = 1'b1;
        tails[b].fill     = 7'(slot[b] + 1);
        tails[b].tail     = 20'(chunk[b]);
      end
    end

    pass.rec_count = 24'(recs);
    pass.tok_count = 25'(toks);
    pass.chunk_top = 21'(alloc);

    // CORRUPTION
    if (corrupt >= 0 && list_addr.size() != 0) begin
      for (int tries = 0; tries < 40; tries++) begin
        longint unsigned a;
        entry_t e;
        int unsigned s;
        bit done = 1;
        // Links and end entries are rare, so the cases that change them pick from their own lists.
        a = list_addr[$urandom_range(list_addr.size() - 1)];
        if (corrupt % 9 inside {3, 5, 8} && link_addr.size() != 0) begin
          a = link_addr[$urandom_range(link_addr.size() - 1)];
        end else if (corrupt % 9 == 4) begin
          a = end_addr[$urandom_range(end_addr.size() - 1)];
        end
        e = read_entry(a);
        s = (a >> 3) & 63;
        unique case (corrupt % 9)
          0: e[63:60] = ($urandom_range(1) != 0) ? 4'h0 : 4'(5 + $urandom_range(10));
          1: if (e[63:60] == 4'h1) e[55:32] = 24'(recs + $urandom_range(3)); else done = 0;
          2: if (e[63:60] == 4'h2) e[23:0] = 24'(toks + $urandom_range(3)); else done = 0;
          3: if (e[63:60] == 4'h3) begin
               unique case ($urandom_range(3))
                 0: e[19:0] = 20'($urandom_range(n - 1));
                 1: e[19:0] = 20'(alloc + $urandom_range(2));
                 2: e[19:0] = 20'((a - longint'(regions[k].pool_base)) >> 9);
                 default: e[19:0] = 20'(alloc);
               endcase
             end else done = 0;
          4: if (e[63:60] == 4'h4) e = tri_entry(0, 0); else done = 0;
          5: if (e[63:60] == 4'h3) e = tri_entry(0, 0); else done = 0;
          6: if (e[63:60] inside {4'h1, 4'h2} && s != 63) e = link_entry(alloc - 1); else done = 0;
          7: if (e[63:60] inside {4'h1, 4'h2}) e = end_entry(); else done = 0;
          default: if (e[63:60] == 4'h3) e = state_entry(0); else done = 0;
        endcase
        if (done) begin
          write_entry(a, e);
          break;
        end
      end
    end

    // ERROR RESPONSES
    for (int j = 0; j < err_beats; j++) begin
      unique case ($urandom_range(2))
        0: if (list_addr.size() != 0)
             mem_err[list_addr[$urandom_range(list_addr.size() - 1)] >> 5] = 1;
        1: if (recs != 0)
             mem_err[(longint'(regions[k].rec_base) + 128 * $urandom_range(recs - 1) +
                      32 * $urandom_range(2)) >> 5] = 1;
        default: mem_err[(longint'(regions[k].tok_base) + 32 * $urandom_range(toks - 1)) >> 5] = 1;
      endcase
    end

    for (int unsigned b = 0; b < n; b++) tail_mem[k][b] = tails[b];
    replay_pass(pass, tails, expected, exp_rd_err, exp_list_err);
  endtask

  // Clears the error marks of a bank's regions before it is written again.
  function automatic void clear_errors(int k);
    longint unsigned keys[$];
    foreach (mem_err[key]) keys.push_back(key);
    foreach (keys[j]) begin
      longint unsigned a = keys[j] << 5;
      if ((a >= regions[k].rec_base && a < regions[k].rec_base + 40'h0400_0000) ||
          (a >= regions[k].tok_base && a < regions[k].tok_base + 40'h0400_0000) ||
          (a >= regions[k].pool_base && a < regions[k].pool_base + 40'h0800_0000)) begin
        mem_err.delete(keys[j]);
      end
    end
  endfunction

  // PASS DRIVER
  // Opens, closes and flushes one pass as the front and the list do. With early_flush the list
  // finishes before the front closes, the order that the bank model found.
  task automatic run_pass(input shape_e shape, input bit last, input int corrupt,
                          input int err_beats, input bit early_flush, input int mesh_tris = 0);
    int k = next_bank;
    car_bin_pass_t pass;
    car_bin_pass_t open_info;
    while (bank_state[k] != CarBankFree) @(posedge clk_i);
    clear_errors(k);
    build_pass(k, shape, last, corrupt, err_beats, mesh_tris, pass);
    pass_copy[k] = pass;
    open_info = pass;
    open_info.last = 1'b0;
    open_info.rec_count = '0;
    open_info.tok_count = '0;
    open_info.chunk_top = '0;

    @(negedge clk_i);
    wr_idle[k] = 1'b0;
    pass_open  = 1'b1;
    pass_bank  = 1'(k);
    pass_info  = open_info;
    @(negedge clk_i);
    pass_open  = 1'b0;
    pass_info  = '0;
    repeat ($urandom_range(perf_mode ? 0 : 6)) @(negedge clk_i);

    if (early_flush) begin
      flush_done = 1'b1;
      flush_bank = 1'(k);
      chunk_top  = pass.chunk_top;
      @(negedge clk_i);
      flush_done = 1'b0;
      repeat ($urandom_range(4)) @(negedge clk_i);
    end
    pass_close = 1'b1;
    pass_bank  = 1'(k);
    pass_info  = pass;
    if (!early_flush && $urandom_range(3) == 0) begin
      // flush_done in the same cycle as pass_close
      flush_done = 1'b1;
      flush_bank = 1'(k);
      chunk_top  = pass.chunk_top;
      @(negedge clk_i);
      flush_done = 1'b0;
      pass_close = 1'b0;
    end else begin
      @(negedge clk_i);
      pass_close = 1'b0;
      if (!early_flush) begin
        repeat ($urandom_range(perf_mode ? 0 : 8)) @(negedge clk_i);
        flush_done = 1'b1;
        flush_bank = 1'(k);
        chunk_top  = pass.chunk_top;
        @(negedge clk_i);
        flush_done = 1'b0;
      end
    end
    pass_info = '0;
    if (bank_state[k] != CarBankDraining && bank_state[k] != CarBankFlushing) begin
      $error("bank %0d in state %0d after its flush", k, bank_state[k]);
      errors++;
    end
    repeat (1 + $urandom_range(perf_mode ? 0 : 10)) @(negedge clk_i);
    if (bank_state[k] != CarBankDraining) begin
      $error("bank %0d left draining before its writes were answered", k);
      errors++;
    end
    wr_idle[k] = 1'b1;

    next_bank = 1 - next_bank;
    pass_num++;
    frame_first = last;
    if (last) begin
      frame_num++;
      pass_num = 0;
    end
  endtask

  task automatic wait_idle();
    int unsigned quiet = 0;
    while (quiet < 20) begin
      @(posedge clk_i);
      if (expected.size() == 0 && bank_state[0] == CarBankFree && bank_state[1] == CarBankFree &&
          !replay_busy && !rd_busy) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    expected.delete();
    exp_rd_err   = 0;
    exp_list_err = 0;
    got_rd_err   = 0;
    got_list_err = 0;
    starts       = 0;
    dones        = 0;
    next_bank    = 0;
    pass_num     = 0;
    frame_first  = 1;
    wr_idle      = 2'b11;
    rst_ni = 1'b1;
  endtask

  task automatic check_counts(input string phase);
    if (got_rd_err != exp_rd_err || got_list_err != exp_list_err) begin
      $error("%s: read errors %0d, expected %0d; list errors %0d, expected %0d", phase,
             got_rd_err, exp_rd_err, got_list_err, exp_list_err);
      errors++;
    end
    if (starts != dones) begin
      $error("%s: %0d replays started, %0d done", phase, starts, dones);
      errors++;
    end
    $display("%s: %0d beats out, %0d passes, %0d read errors, %0d list errors", phase,
             beats_out, dones, got_rd_err, got_list_err);
  endtask

  // STIMULUS
  initial begin
    longint unsigned t_start;
    longint unsigned t_end;
    int unsigned     mesh_beats;
    real             rate;

    errors         = 0;
    perf_mode      = 0;
    latency_max    = 40;
    gap_pct        = 20;
    ar_stall_pct   = 20;
    sink_stall_pct = 20;
    beats_out      = 0;
    pass_open      = 1'b0;
    pass_close     = 1'b0;
    pass_bank      = 1'b0;
    pass_info      = '0;
    flush_done     = 1'b0;
    flush_bank     = 1'b0;
    chunk_top      = '0;
    wr_idle        = 2'b11;
    alloc_skip     = 0;
    frame_num      = 0;
    current_token  = {8{32'h1234_5670}};
    prim_counter   = 32'h100;
    for (int k = 0; k < 2; k++) begin
      regions[k].rec_base  = 40'h10_0000_0000 + 40'(k) * 40'h1_0000_0000;
      regions[k].tok_base  = regions[k].rec_base + 40'h0400_0000;
      regions[k].pool_base = regions[k].rec_base + 40'h0800_0000;
      regions[k].rec_cap   = 24'h10_0000;
      regions[k].tok_cap   = 24'h10_0000;
      regions[k].pool_cap  = 20'hf_ffff;
    end
    rst_ni = 1'b0;
    do_reset();

    // The bank model's trace: flush_done while the pass still bins, then pass_close.
    grid = make_grid(16, 8, 100, 40, 5, 4);
    run_pass(ShapeTiny, 1, -1, 0, 1);
    run_pass(ShapeRandom, 0, -1, 0, 1);
    run_pass(ShapeRandom, 1, -1, 0, 0);
    run_pass(ShapeExact, 1, -1, 0, 0);
    alloc_skip = 8192 - grid.count;   // the first continuation chunk is 8,192
    run_pass(ShapeLong, 1, -1, 0, 0);
    alloc_skip = 0;
    wait_idle();
    check_counts("directed");

    // Every list check and read error in turn, then random passes, frames and memory timing.
    for (int p = 0; p < RandomPasses; p++) begin
      bit last;
      int corrupt;
      int errs;
      last    = $urandom_range(2) == 0;
      corrupt = (p < 27) ? p : (($urandom_range(3) == 0) ? int'($urandom_range(8)) : -1);
      errs    = (p >= 18 && p < 27) ? 1 + $urandom_range(2) :
                ($urandom_range(4) == 0) ? 1 + $urandom_range(3) : 0;
      if (pass_num == 0) begin
        unique case ($urandom_range(3))
          0: grid = make_grid($urandom_range(100), $urandom_range(100), 1 + $urandom_range(200),
                              1 + $urandom_range(120), 4, 4);
          1: grid = make_grid(0, 0, 16, 16, 4 + $urandom_range(4), 4);
          2: grid = make_grid($urandom_range(16383), $urandom_range(16383), 300 + $urandom_range(200),
                              1 + $urandom_range(300), 6, 5);
          default: grid = make_grid(1, 2, 500, 200, 7, 6);
        endcase
      end
      latency_max = (p % 10 < 5) ? 8 : 150;
      run_pass((p < 27 || p % 3 == 0) ? ShapeLong : (p % 7 == 6) ? ShapeTiny : ShapeRandom, last,
               corrupt, errs, $urandom_range(4) == 0);
    end
    wait_idle();
    check_counts("random");
    for (int h = 0; h < HitCount; h++) begin
      hit_e hit;
      hit = hit_e'(h);
      $display("  %s: %0d", hit.name(), hits[h]);
      if (hits[h] == 0) begin
        $error("no case of %s in the random passes", hit.name());
        errors++;
      end
    end

    // A reset while a bank replays drops it and everything in flight.
    grid = make_grid(0, 0, 256, 256, 5, 5);
    run_pass(ShapeRandom, 0, -1, 0, 0);
    run_pass(ShapeRandom, 1, -1, 0, 0);
    while (bank_state[1] != CarBankReplaying || beats_out == 0) @(posedge clk_i);
    repeat (5) @(posedge clk_i);
    do_reset();
    if (bank_state[0] != CarBankFree || bank_state[1] != CarBankFree || out_valid || arvalid) begin
      $error("reset left banks %0d %0d, output valid %b, read valid %b", bank_state[0],
             bank_state[1], out_valid, arvalid);
      errors++;
    end
    run_pass(ShapeRandom, 1, 3, 1, 0);
    wait_idle();
    check_counts("reset");

    // Mesh pass at a 100-cycle latency with the memory and the sink never stalling.
    do_reset();
    perf_mode = 1;
    grid = make_grid(0, 0, 512, 256, 6, 6);
    mesh_beats = expected.size();
    run_pass(ShapeMesh, 1, -1, 0, 0, 4096);
    mesh_beats = expected.size() - mesh_beats;
    while (!replay_start) @(posedge clk_i);
    t_start = cycle;
    while (expected.size() != 0) @(posedge clk_i);
    t_end = cycle;
    rate = real'(mesh_beats) / real'(t_end - t_start);
    $display("mesh pass: %0d output beats in %0d cycles from replay start, %0.3f beats a cycle",
             mesh_beats, t_end - t_start, rate);
    if (rate < MinRate) begin
      $error("mesh replay rate %0.3f below %0.2f", rate, MinRate);
      errors++;
    end
    wait_idle();
    check_counts("mesh");

    unit_finish(errors);
  end

  // WATCHDOG
  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "watchdog expired after %0d cycles", Watchdog);
  end

endmodule
