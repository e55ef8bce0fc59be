// Unit testbench of the bin lists and the write port against a memory image and a list model.
module car_bin_list_tb;

  import car_pkg::*;
  import car_bin_pkg::*;

  localparam longint MaxCycles   = 3_000_000;
  localparam int     StallLimit  = 50_000;    // cycles without a ref, beat or response while busy
  localparam longint PoolStride  = 64'h0100_0000;
  localparam int     TokenStride = 32;
  localparam int     RecStride   = 128;

  // CLOCK AND RESET
  // The reset falls before the first clock edge, so that every flop starts from its reset.
  logic clk_i = 1'b0;
  logic rst_ni;

  initial begin
    #2;
    forever #1 clk_i = ~clk_i;
  end

  // DUT
  logic                     ref_valid;
  logic                     ref_ready;
  car_bin_ref_t             ref_item;
  car_bin_pass_t [1:0]      bank_pass;
  logic                     resolved;
  logic                     resolved_alloc;
  logic                     line_valid;
  logic                     line_ready;
  car_bin_wr_beat_t         line_beat;
  logic                     flush_done;
  logic                     flush_bank;
  logic [CarBinChunkIdxW:0] chunk_top;
  logic                     tail_rd_en;
  logic                     tail_rd_bank;
  car_bin_idx_t             tail_rd_bin;
  car_bin_tail_t            tail_rd;
  car_bin_list_events_t     events;
  logic                     list_busy;

  logic                     rec_valid;
  logic                     rec_ready;
  car_bin_wr_beat_t         rec_beat;
  logic [CarBinIdW-1:0]     awid;
  car_bin_addr_t            awaddr;
  logic [7:0]               awlen;
  logic [2:0]               awsize;
  logic [1:0]               awburst;
  logic                     awvalid;
  logic                     awready;
  logic [CarAxisDataW-1:0]  wdata;
  logic [CarBinStrbW-1:0]   wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic [CarBinIdW-1:0]     bid;
  logic [1:0]               bresp;
  logic                     bvalid;
  logic                     bready;
  logic [1:0]               wr_idle;
  logic                     wr_err;
  logic                     wr_busy;

  car_bin_list u_list (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ref_valid_i      (ref_valid),
    .ref_ready_o      (ref_ready),
    .ref_i            (ref_item),
    .bank_pass_i      (bank_pass),
    .resolved_o       (resolved),
    .resolved_alloc_o (resolved_alloc),
    .wr_valid_o       (line_valid),
    .wr_ready_i       (line_ready),
    .wr_o             (line_beat),
    .flush_done_o     (flush_done),
    .flush_bank_o     (flush_bank),
    .chunk_top_o      (chunk_top),
    .tail_rd_en_i     (tail_rd_en),
    .tail_rd_bank_i   (tail_rd_bank),
    .tail_rd_bin_i    (tail_rd_bin),
    .tail_rd_o        (tail_rd),
    .events_o         (events),
    .busy_o           (list_busy)
  );

  car_bin_axi_wr u_axi_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rec_valid_i     (rec_valid),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec_beat),
    .line_valid_i    (line_valid),
    .line_ready_o    (line_ready),
    .line_i          (line_beat),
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
    .wr_idle_o       (wr_idle),
    .wr_err_o        (wr_err),
    .busy_o          (wr_busy)
  );

  // TESTBENCH STATE
  typedef logic [63:0] entry_t;

  typedef struct {
    logic         pass_end;
    car_bin_idx_t bin;
    int unsigned  record;
    int unsigned  prim;
    int unsigned  token;
  } ref_s;

  // One pass as the model sees it
  typedef struct {
    string        name;
    int unsigned  bank;
    int unsigned  grid_bins;
    longint       pool_base;
    longint       rec_base;
    longint       tok_base;
    int unsigned  pool_cap;
    int unsigned  refs;
    int unsigned  records;
    int unsigned  tokens;
    int           ready_pct;
    int           gap_pct;
    int           err_pct;
    int           b_delay_max;
  } pass_s;

  int     errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int     seed;

  // Memory behaviour while a pass is driven, and the settings that the next built pass takes
  int     ready_pct = 100;    // write port readiness, in percent
  int     b_delay_max = 8;
  int     err_pct = 0;
  int     gap_pct = 0;
  int     set_ready_pct = 100;
  int     set_b_delay_max = 8;
  int     set_err_pct = 0;
  int     set_gap_pct = 0;

  ref_s   ref_q[$];           // refs still to drive, pass ends included
  pass_s  pass_q[$];          // passes whose flush is awaited, in order
  pass_s  check_q[$];         // flushed passes waiting for their writes
  entry_t expected[int][$];   // per bin of the pass being built
  int     last_token[int];
  logic   bank_busy[2] = '{1'b0, 1'b0};
  int     passes_done = 0;

  // Memory image
  byte unsigned mem[longint];
  int unsigned  written[longint];

  // Event and credit counts since the last flush
  int unsigned n_resolved = 0;
  int unsigned n_resolved_alloc = 0;
  int unsigned n_listed = 0;
  int unsigned n_entries = 0;
  int unsigned n_chunks = 0;
  int unsigned n_wr_err = 0;
  int unsigned n_err_sent = 0;

  // Reference lists of the passes awaiting their check, by pass number
  entry_t pass_lists[int][int][$];
  int     pass_count = 0;
  int     check_count = 0;

  function automatic entry_t tri_entry(int unsigned record, int unsigned prim);
    return {4'h1, 4'h0, 24'(record), 32'(prim)};
  endfunction

  function automatic entry_t state_entry(int unsigned token);
    return {4'h2, 28'h0, 32'(token & 32'hff_ffff)};
  endfunction

  // PASS BUILDING
  // Refs of one pass are appended to ref_q, and the model's lists kept by the rule of the
  // interface specification: a state entry when the token differs from the bin's last, then the
  // triangle entry.
  pass_s  cur;
  int     cur_record;
  int     cur_prim;
  int     cur_token;

  task automatic begin_pass(string name, int unsigned grid_bins);
    cur = '{name: name, bank: pass_count % 2, grid_bins: grid_bins,
            pool_base: PoolStride * (4 * (pass_count % 2) + 1) + 64'h0000_0200 * $urandom_range(0, 7),
            rec_base: PoolStride * (4 * (pass_count % 2) + 2),
            tok_base: PoolStride * (4 * (pass_count % 2) + 3),
            pool_cap: 0, refs: 0, records: 0, tokens: 1, ready_pct: set_ready_pct,
            gap_pct: set_gap_pct, err_pct: set_err_pct, b_delay_max: set_b_delay_max};
    expected.delete();
    last_token.delete();
    cur_record = 0;
    cur_prim = $urandom();
    cur_token = 0;
  endtask

  task automatic change_token();
    cur_token++;
    cur.tokens++;
  endtask

  task automatic add_ref(int unsigned bin, int unsigned record, int unsigned prim);
    if (!last_token.exists(bin) || last_token[bin] != cur_token) begin
      expected[bin].push_back(state_entry(cur_token));
      last_token[bin] = cur_token;
    end
    expected[bin].push_back(tri_entry(record, prim));
    ref_q.push_back('{pass_end: 1'b0, bin: car_bin_idx_t'(bin), record: record, prim: prim,
                      token: cur_token});
    cur.refs++;
  endtask

  // One triangle listed in the given bins, in that order
  task automatic add_triangle(int unsigned bin_set[$]);
    foreach (bin_set[i]) begin
      add_ref(bin_set[i], cur_record, cur_prim);
    end
    cur_record++;
    cur.records++;
    cur_prim++;
  endtask

  // One triangle over bins 0 to n - 1
  task automatic add_triangle_over(int unsigned n);
    int unsigned bin_set[$];
    for (int b = 0; b < int'(n); b++) bin_set.push_back(b);
    add_triangle(bin_set);
  endtask

  task automatic end_pass();
    int unsigned chunks;
    // Every ref can allocate at most one chunk; the pool is sized with a random margin above.
    chunks = 0;
    foreach (expected[b]) begin
      chunks += (expected[b].size() + 1 + 61) / 62;
    end
    cur.pool_cap = cur.grid_bins + chunks + $urandom_range(0, 3);
    ref_q.push_back('{pass_end: 1'b1, bin: '0, record: 0, prim: 0, token: 0});
    pass_lists[pass_count] = expected;
    pass_q.push_back(cur);
    pass_count++;
  endtask

  // HANDSHAKES TAKEN AT THE LAST EDGE
  logic ref_taken = 1'b0;
  logic rec_taken = 1'b0;

  always @(posedge clk_i) begin
    ref_taken = ref_valid && ref_ready;
    rec_taken = rec_valid && rec_ready;
  end

  // REF DRIVER
  // A pass's first ref waits until its bank has been checked, as the bank unit would hold it.
  int drive_pass = 0;
  logic drive_pass_started = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && ref_valid && ref_ready) begin
      last_progress = cycle;
    end
  end

  task automatic drive_refs();
    ref_s r;
    pass_s p;
    forever begin
      @(negedge clk_i);
      if (ref_valid && !ref_taken) begin
        continue;
      end
      ref_valid = 1'b0;
      if (ref_q.size() == 0) begin
        continue;
      end
      if (!drive_pass_started) begin
        p = pass_q[drive_pass - passes_done];
        if (bank_busy[p.bank]) begin
          continue;
        end
        bank_busy[p.bank] = 1'b1;
        bank_pass[p.bank].grid.count = car_bin_num_t'(p.grid_bins);
        bank_pass[p.bank].region.pool_base = car_bin_addr_t'(p.pool_base);
        bank_pass[p.bank].region.pool_cap = car_bin_chunk_t'(p.pool_cap);
        bank_pass[p.bank].region.rec_base = car_bin_addr_t'(p.rec_base);
        bank_pass[p.bank].region.tok_base = car_bin_addr_t'(p.tok_base);
        drive_pass_started = 1'b1;
        ready_pct = p.ready_pct;
        gap_pct = p.gap_pct;
        err_pct = p.err_pct;
        b_delay_max = p.b_delay_max;
        queue_records(p);
      end
      if ($urandom_range(0, 99) < gap_pct) begin
        continue;
      end
      r = ref_q.pop_front();
      p = pass_q[drive_pass - passes_done];
      ref_item = '0;
      ref_item.kind = r.pass_end ? CarBinItemPassEnd : CarBinItemTri;
      ref_item.bank = p.bank[0];
      ref_item.last_pass = r.pass_end && ($urandom_range(0, 1) == 1);
      ref_item.bin = r.bin;
      ref_item.record = car_bin_rec_t'(r.record);
      ref_item.prim_id = r.prim;
      ref_item.token = car_bin_tok_t'(r.token);
      ref_valid = 1'b1;
      if (r.pass_end) begin
        drive_pass++;
        drive_pass_started = 1'b0;
      end
    end
  endtask

  // RECORD AND TOKEN WRITES
  // The front's bursts of a pass go through the write port beside the list's lines.
  car_bin_wr_beat_t rec_beats_q[$];
  int unsigned      rec_pending[2] = '{0, 0};

  task automatic queue_records(pass_s p);
    car_bin_wr_beat_t b;
    for (int r = 0; r < int'(p.records); r++) begin
      for (int k = 0; k < 3; k++) begin
        b.bank = p.bank[0];
        b.addr = car_bin_addr_t'(p.rec_base + RecStride * r);
        b.len = 2'd2;
        b.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                  $urandom(), $urandom()};
        b.strb = '1;
        b.last = (k == 2);
        rec_beats_q.push_back(b);
        rec_pending[p.bank] += 1;
      end
    end
    for (int t = 0; t < int'(p.tokens); t++) begin
      b.bank = p.bank[0];
      b.addr = car_bin_addr_t'(p.tok_base + TokenStride * t);
      b.len = 2'd0;
      b.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                $urandom(), $urandom()};
      b.strb = '1;
      b.last = 1'b1;
      rec_beats_q.push_back(b);
      rec_pending[p.bank] += 1;
    end
  endtask

  // Expected contents of every record and token byte, by address
  byte unsigned rec_expect[longint];

  task automatic drive_records();
    forever begin
      @(negedge clk_i);
      if (rec_valid && !rec_taken) begin
        continue;
      end
      rec_valid = 1'b0;
      if (rec_beats_q.size() == 0 || $urandom_range(0, 99) < 50) begin
        continue;
      end
      rec_beat = rec_beats_q.pop_front();
      rec_valid = 1'b1;
    end
  endtask

  // Beat number within the record burst being taken
  int rec_burst_beat = 0;

  always @(posedge clk_i) begin
    if (rst_ni && rec_valid && rec_ready) begin
      rec_pending[rec_beat.bank]--;
      for (int i = 0; i < 32; i++) begin
        rec_expect[longint'(rec_beat.addr) + 32 * rec_burst_beat + i] = rec_beat.data[8*i+:8];
      end
      rec_burst_beat = rec_beat.last ? 0 : rec_burst_beat + 1;
    end
  end

  // MEMORY
  // AW and W are paired in order; each burst's response follows after a random delay, in AW
  // order, with an error now and then when err_pct is set.
  typedef struct {
    longint addr;
    int     len;
    int     beats;
  } aw_s;

  typedef struct {
    logic [CarAxisDataW-1:0] data;
    logic [CarBinStrbW-1:0]  strb;
    logic                    last;
  } w_s;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } b_s;

  aw_s aw_q[$];
  w_s  w_q[$];
  b_s  b_q[$];

  // Inputs of the write port change at the falling edge only
  assign bid = '0;

  always @(negedge clk_i) begin
    awready = ($urandom_range(0, 99) < ready_pct);
    wready  = ($urandom_range(0, 99) < ready_pct);
    bvalid  = (b_q.size() != 0) && (b_q[0].due <= cycle);
    bresp   = (b_q.size() != 0) ? b_q[0].resp : 2'b00;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (awvalid && awready) begin
        check_aw();
        aw_q.push_back('{addr: longint'(awaddr), len: int'(awlen), beats: 0});
        last_progress = cycle;
      end
      if (wvalid && wready) begin
        w_q.push_back('{data: wdata, strb: wstrb, last: wlast});
        last_progress = cycle;
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        write_beat();
      end
      if (bvalid && bready) begin
        void'(b_q.pop_front());
        last_progress = cycle;
      end
    end
  end

  task automatic check_aw();
    longint a;
    a = longint'(awaddr);
    if (awburst != CarBinAxiIncr || awsize != CarBinAxiSize || awid != '0 || awlen > 8'd2 ||
        a % 32 != 0 || (a % 4096) + 32 * (int'(awlen) + 1) > 4096) begin
      $error("burst attributes wrong: addr %h len %0d size %0d burst %0d", a, awlen, awsize,
             awburst);
      errors++;
    end
    if (in_pool(a) && ((a % 64) + 32 * (int'(awlen) + 1) > 64)) begin
      $error("list burst at %h of %0d beats leaves its line", a, int'(awlen) + 1);
      errors++;
    end
  endtask

  function automatic logic in_pool(longint a);
    return ((a / PoolStride) % 4) == 1;
  endfunction

  task automatic write_beat();
    w_s     w;
    longint a;
    w = w_q.pop_front();
    a = aw_q[0].addr + 32 * aw_q[0].beats;
    for (int i = 0; i < 32; i++) begin
      if (w.strb[i]) begin
        mem[a + i] = w.data[8*i+:8];
        written[a + i] = written.exists(a + i) ? written[a + i] + 1 : 1;
      end
    end
    if (in_pool(a)) begin
      for (int e = 0; e < 4; e++) begin
        if (w.strb[8*e+:8] != '0 && w.strb[8*e+:8] != '1) begin
          $error("list beat at %h: strobes of entry %0d partly set", a, e);
          errors++;
        end
      end
      if (w.strb == '0) begin
        $error("list beat at %h without strobes", a);
        errors++;
      end
    end
    aw_q[0].beats++;
    if (w.last != (aw_q[0].beats == aw_q[0].len + 1)) begin
      $error("wlast on beat %0d of a %0d-beat burst", aw_q[0].beats, aw_q[0].len + 1);
      errors++;
    end
    if (w.last || aw_q[0].beats == aw_q[0].len + 1) begin
      void'(aw_q.pop_front());
      b_q.push_back('{due: cycle + $urandom_range(1, b_delay_max),
                      resp: ($urandom_range(0, 99) < err_pct) ? 2'b10 : 2'b00});
      if (b_q[$].resp != 2'b00) begin
        n_err_sent++;
      end
    end
  endtask

  // FLUSH
  // At flush_done the pass's counts are taken, and its check waits for every write response.
  typedef struct {
    pass_s       p;
    int unsigned top;
    int unsigned resolved;
    int unsigned resolved_alloc;
    int unsigned listed;
    int unsigned entries;
    int unsigned chunks;
    int          number;
  } flushed_s;

  flushed_s flushed_q[$];
  longint   flush_start = -1;
  longint   flush_cycles_max = 0;
  int       flush_bins_max = 0;

  // EVENTS, CREDITS AND FLUSH
  // The counts of a pass are taken at its flush_done, with that cycle's pulses included.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      n_resolved       += 32'(resolved);
      n_resolved_alloc += 32'(resolved_alloc);
      n_listed         += 32'(events.listed);
      n_entries        += 32'(events.entries);
      n_chunks         += 32'(events.chunk);
      n_wr_err         += 32'(wr_err);
      if (resolved_alloc && !resolved) begin
        $error("resolved_alloc without resolved");
        errors++;
      end
      if (ref_valid && ref_ready && ref_item.kind == CarBinItemPassEnd) begin
        flush_start = cycle;
      end
      if (flush_done) begin
        pass_s p;
        p = pass_q.pop_front();
        if (flush_bank != p.bank[0]) begin
          $error("flush_done of bank %0d, pass %s is in bank %0d", flush_bank, p.name, p.bank);
          errors++;
        end
        flushed_q.push_back('{p: p, top: int'(chunk_top), resolved: n_resolved,
                              resolved_alloc: n_resolved_alloc, listed: n_listed,
                              entries: n_entries, chunks: n_chunks, number: passes_done});
        if (cycle - flush_start > flush_cycles_max) begin
          flush_cycles_max = cycle - flush_start;
          flush_bins_max = p.grid_bins;
        end
        n_resolved       = 0;
        n_resolved_alloc = 0;
        n_listed         = 0;
        n_entries        = 0;
        n_chunks         = 0;
        passes_done++;
        last_progress = cycle;
      end
    end
  end

  // CHECK OF A FLUSHED PASS
  task automatic check_pass(flushed_s f);
    pass_s        p;
    entry_t       lists[int][$];
    int unsigned  tail_words[int];
    logic         linked[int];
    int unsigned  visited;
    int unsigned  entry_count;
    int unsigned  tri_count;
    longint       pool_end;
    p = f.p;
    lists = pass_lists[f.number];

    // Tail table, one word a cycle
    for (int b = 0; b < int'(p.grid_bins); b++) begin
      @(negedge clk_i);
      tail_rd_en = 1'b1;
      tail_rd_bank = p.bank[0];
      tail_rd_bin = car_bin_idx_t'(b);
      @(negedge clk_i);
      tail_rd_en = 1'b0;
      tail_words[b] = tail_rd;
    end

    if (f.top < p.grid_bins || f.top > p.pool_cap) begin
      $error("%s: chunk_top %0d outside [%0d, %0d]", p.name, f.top, p.grid_bins, p.pool_cap);
      errors++;
    end

    visited = 0;
    entry_count = 0;
    tri_count = 0;
    for (int b = 0; b < int'(p.grid_bins); b++) begin
      car_bin_tail_t tw;
      tw = car_bin_tail_t'(tail_words[b]);
      if (!lists.exists(b) || lists[b].size() == 0) begin
        if (tw.nonempty) begin
          $error("%s: empty bin %0d has a nonempty tail word", p.name, b);
          errors++;
        end
        for (int i = 0; i < 512; i++) begin
          if (written.exists(p.pool_base + 512 * b + i)) begin
            $error("%s: empty bin %0d has a byte written in its head chunk", p.name, b);
            errors++;
            break;
          end
        end
        continue;
      end
      begin
        int     chunk;
        int     slot;
        int     k;
        entry_t e;
        chunk = b;
        slot = 0;
        k = 0;
        forever begin
          e = read_entry(p, chunk, slot);
          visited++;
          if (k < lists[b].size() && slot == 63) begin
            if (e[63:60] != 4'h3 || e[59:20] != '0 || int'(e[19:0]) <= chunk ||
                int'(e[19:0]) < int'(p.grid_bins) || int'(e[19:0]) >= int'(f.top)) begin
              $error("%s: bin %0d chunk %0d slot 63 holds %h, not a link to a chunk above it",
                     p.name, b, chunk, e);
              errors++;
              break;
            end
            if (linked.exists(int'(e[19:0]))) begin
              $error("%s: chunk %0d linked twice", p.name, e[19:0]);
              errors++;
            end
            linked[int'(e[19:0])] = 1'b1;
            chunk = int'(e[19:0]);
            slot = 0;
            entry_count++;
          end else if (k < lists[b].size()) begin
            if (e !== lists[b][k]) begin
              $error("%s: bin %0d entry %0d (chunk %0d slot %0d) is %h, expected %h", p.name, b,
                     k, chunk, slot, e, lists[b][k]);
              errors++;
              break;
            end
            if (e[63:60] == 4'h1) begin
              tri_count++;
            end
            k++;
            slot++;
            entry_count++;
          end else begin
            if (e !== {4'h4, 60'h0}) begin
              $error("%s: bin %0d ends with %h at chunk %0d slot %0d, not an end entry", p.name,
                     b, e, chunk, slot);
              errors++;
            end
            if (!tw.nonempty || int'(tw.fill) != slot + 1 || int'(tw.tail) != chunk) begin
              $error("%s: bin %0d tail word %0b/%0d/%0d, list ends at chunk %0d fill %0d",
                     p.name, b, tw.nonempty, tw.fill, tw.tail, chunk, slot + 1);
              errors++;
            end
            entry_count++;
            break;
          end
        end
      end
    end

    for (int c = int'(p.grid_bins); c < int'(f.top); c++) begin
      if (!linked.exists(c)) begin
        $error("%s: chunk %0d allocated and never linked", p.name, c);
        errors++;
      end
    end

    // Every written pool byte belongs to a visited entry, once
    pool_end = p.pool_base + 512 * longint'(p.pool_cap);
    begin
      int unsigned pool_bytes;
      pool_bytes = 0;
      foreach (written[a]) begin
        if (a >= p.pool_base && a < pool_end) begin
          pool_bytes++;
          if (written[a] != 1) begin
            $error("%s: pool byte %h written %0d times", p.name, a, written[a]);
            errors++;
          end
        end else if (a >= PoolStride * (4 * p.bank) && a < PoolStride * (4 * p.bank + 4) &&
                     !in_pool(a) && written[a] != 1) begin
          $error("%s: record or token byte %h written %0d times", p.name, a, written[a]);
          errors++;
        end
      end
      if (pool_bytes != 8 * visited) begin
        $error("%s: %0d pool bytes written, %0d entries in the lists", p.name, pool_bytes,
               visited);
        errors++;
      end
    end

    // Records and tokens
    foreach (rec_expect[a]) begin
      if (a >= PoolStride * (4 * p.bank) && a < PoolStride * (4 * p.bank + 4)) begin
        if (!written.exists(a) || mem[a] != rec_expect[a]) begin
          $error("%s: record or token byte %h wrong", p.name, a);
          errors++;
          break;
        end
      end
    end

    // Counts
    if (f.resolved != p.refs || f.listed != p.refs || tri_count != p.refs) begin
      $error("%s: %0d refs, %0d resolved, %0d listed, %0d triangle entries", p.name, p.refs,
             f.resolved, f.listed, tri_count);
      errors++;
    end
    if (f.resolved_alloc != f.top - p.grid_bins || f.chunks != f.top - p.grid_bins) begin
      $error("%s: %0d chunks allocated, %0d resolved_alloc, %0d chunk events", p.name,
             f.top - p.grid_bins, f.resolved_alloc, f.chunks);
      errors++;
    end
    if (f.entries != entry_count) begin
      $error("%s: %0d entry events, %0d entries in memory", p.name, f.entries, entry_count);
      errors++;
    end

    // The bank's image is cleared for its next pass
    foreach (written[a]) begin
      if (a >= PoolStride * (4 * p.bank) && a < PoolStride * (4 * p.bank + 4)) begin
        written.delete(a);
        mem.delete(a);
        rec_expect.delete(a);
      end
    end
    pass_lists.delete(f.number);
    check_count++;
  endtask

  function automatic entry_t read_entry(pass_s p, int chunk, int slot);
    entry_t e;
    longint a;
    a = p.pool_base + 512 * longint'(chunk) + 8 * slot;
    for (int i = 0; i < 8; i++) begin
      e[8*i+:8] = (written.exists(a + i)) ? mem[a + i] : 8'hxx;
    end
    return e;
  endfunction

  task automatic run_checks();
    flushed_s f;
    forever begin
      @(negedge clk_i);
      if (flushed_q.size() == 0) begin
        continue;
      end
      f = flushed_q[0];
      if (!wr_idle[f.p.bank] || rec_pending[f.p.bank] != 0 ||
          (rec_beats_q.size() != 0 && rec_beats_q[0].bank == f.p.bank[0]) ||
          (rec_valid && rec_beat.bank == f.p.bank[0])) begin
        continue;
      end
      void'(flushed_q.pop_front());
      check_pass(f);
      bank_busy[f.p.bank] = 1'b0;
    end
  endtask

  // WATCHDOG
  always @(posedge clk_i) begin
    if (rst_ni && cycle > MaxCycles) begin
      $fatal(1, "watchdog: %0d cycles exceeded", MaxCycles);
    end
    if (rst_ni && cycle - last_progress > StallLimit) begin
      $fatal(1, "watchdog: no progress for %0d cycles (%0d refs left, %0d passes flushed)",
             StallLimit, ref_q.size(), passes_done);
    end
  end

  // PASSES
  // Directed passes first. The list-side faults that the model was checked against each have a
  // case here: same-bin refs back to back (forwarding), refs that cycle through more bins than
  // there are open lines while the write port stalls (eviction and queue B), lists that end in
  // slot 63 and every link case (tail fill, end entry), and pass ends with the write port
  // stalled (flush done after the last beat).
  task automatic pass_forward();
    int unsigned bin_set[$];
    begin_pass("forward", 3);
    for (int t = 0; t < 300; t++) begin
      if (t % 7 == 3) change_token();
      bin_set = '{t % 3 == 2 ? 1 : 0};
      add_triangle(bin_set);
      if (t % 5 == 0) begin
        bin_set = '{0, 1, 2};
        add_triangle(bin_set);
      end
    end
    end_pass();
  endtask

  task automatic pass_evict(int unsigned n, int unsigned tris, int unsigned token_pct);
    begin_pass($sformatf("evict_%0d", n), n);
    for (int t = 0; t < int'(tris); t++) begin
      if ($urandom_range(0, 99) < token_pct) change_token();
      add_triangle_over(n);
    end
    end_pass();
  endtask

  // Bin 0 ends in slot 63; bin 1 reaches slot 62 before a state entry (state, link, triangle);
  // bin 2 reaches slot 63 before a state entry (link, state, triangle); bin 3 reaches slot 63
  // before a plain triangle (link, triangle); bin 4 crosses a line with a state entry in slot 7.
  task automatic pass_link_cases();
    int unsigned one[$];
    begin_pass("link_cases", 5);
    for (int b = 0; b < 4; b++) begin
      int fill;
      fill = (b == 1) ? 62 : 63;
      one = '{b};
      add_triangle(one);
      for (int i = 2; i < fill; i++) begin
        add_triangle(one);
      end
    end
    change_token();
    one = '{1}; add_triangle(one);
    one = '{2}; add_triangle(one);
    one = '{3}; add_triangle(one);
    one = '{4};
    for (int i = 0; i < 6; i++) begin
      add_triangle(one);
    end
    change_token();
    add_triangle(one);
    add_triangle(one);
    end_pass();
  endtask

  // Triangles over bins 0 to n - 1, with a token before every third triangle when tokens is set
  task automatic pass_rate(int unsigned n, int unsigned tris, logic tokens);
    begin_pass($sformatf("rate_%0d", n), n);
    for (int t = 0; t < int'(tris); t++) begin
      if (tokens && t % 3 == 2) change_token();
      add_triangle_over(n);
    end
    end_pass();
  endtask

  task automatic pass_empty(int unsigned n);
    begin_pass($sformatf("empty_%0d", n), n);
    end_pass();
  endtask

  task automatic pass_random(int unsigned n, int unsigned tris, int unsigned big_pct);
    int unsigned bin_set[$];
    int unsigned nx;
    int unsigned ny;
    begin_pass($sformatf("random_%0d", n), n);
    nx = 1;
    while (nx * nx < n) nx++;
    for (int t = 0; t < int'(tris); t++) begin
      int unsigned x0, x1, y0, y1;
      if ($urandom_range(0, 99) < 15) change_token();
      if ($urandom_range(0, 99) < big_pct) begin
        x0 = 0; y0 = 0; x1 = nx - 1; y1 = nx - 1;
      end else begin
        x0 = $urandom_range(0, nx - 1);
        y0 = $urandom_range(0, nx - 1);
        x1 = x0 + $urandom_range(0, 2);
        y1 = y0 + $urandom_range(0, 2);
      end
      bin_set.delete();
      for (int y = int'(y0); y <= int'(y1); y++) begin
        for (int x = int'(x0); x <= int'(x1); x++) begin
          if (y * int'(nx) + x < int'(n) && x < int'(nx) && $urandom_range(0, 9) != 0) begin
            bin_set.push_back(y * nx + x);
          end
        end
      end
      add_triangle(bin_set);
    end
    end_pass();
  endtask

  // RATE
  // Refs of big triangles with the memory never stalling: listed bins a cycle.
  longint rate_first = -1;
  longint rate_last = -1;
  int     rate_refs = 0;
  logic   rate_on = 1'b0;
  logic   rate_tokens;        // a token before every third triangle of the rate run

  always @(posedge clk_i) begin
    if (rst_ni && rate_on && ref_valid && ref_ready && ref_item.kind == CarBinItemTri) begin
      if (rate_first < 0) rate_first = cycle;
      rate_last = cycle;
      rate_refs++;
    end
  end

  task automatic wait_idle();
    while (ref_q.size() != 0 || pass_q.size() != 0 || flushed_q.size() != 0 ||
           rec_beats_q.size() != 0 || check_count != pass_count) begin
      @(negedge clk_i);
    end
    repeat (20) @(negedge clk_i);
  endtask

  // STIMULUS
  initial begin
    real rate;
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rate_tokens = $test$plusargs("rate_tokens");
    ref_valid = 1'b0;
    ref_item = '0;
    rec_valid = 1'b0;
    rec_beat = '0;
    tail_rd_en = 1'b0;
    tail_rd_bank = 1'b0;
    tail_rd_bin = '0;
    bank_pass = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    fork
      drive_refs();
      drive_records();
      run_checks();
    join_none

    // Directed passes under a stalling write port
    set_ready_pct = 40;
    pass_forward();
    pass_link_cases();
    pass_empty(1);
    pass_evict(40, 30, 25);
    pass_empty(200);
    set_ready_pct = 10;
    pass_evict(24, 20, 25);
    pass_link_cases();

    // Slow responses, so that a bank reaches its limit of outstanding bursts
    set_ready_pct = 100;
    set_b_delay_max = 400;
    pass_evict(100, 3, 25);
    wait_idle();

    // Random passes, with response errors and gaps between refs
    for (int i = 0; i < 40; i++) begin
      set_ready_pct = $urandom_range(20, 100);
      set_gap_pct = $urandom_range(0, 30);
      set_err_pct = (i % 3 == 0) ? 5 : 0;
      set_b_delay_max = $urandom_range(1, 40);
      pass_random($urandom_range(1, 300), $urandom_range(0, 150), 3);
    end
    wait_idle();
    set_err_pct = 0;
    set_gap_pct = 0;

    // Largest grid: every bin of 4,096, one triangle over all bins, then a rate run
    set_ready_pct = 100;
    set_b_delay_max = 4;
    pass_evict(4096, 2, 50);
    wait_idle();
    rate_on = 1'b1;
    pass_rate(1200, 12, rate_tokens);
    wait_idle();
    rate_on = 1'b0;

    if (n_wr_err != n_err_sent) begin
      $error("%0d error responses sent, %0d wr_err pulses", n_err_sent, n_wr_err);
      errors++;
    end
    if (wr_idle != 2'b11 || list_busy || wr_busy) begin
      $error("not idle at the end: wr_idle %b list busy %b write busy %b", wr_idle, list_busy,
             wr_busy);
      errors++;
    end
    if (check_count != pass_count) begin
      $error("%0d passes built, %0d checked", pass_count, check_count);
      errors++;
    end

    rate = real'(rate_refs) / real'(rate_last - rate_first + 1);
    $display("passes %0d, rate %0.3f listed bins a cycle over %0d refs (token changes %0d), flush of %0d bins in %0d cycles",
             check_count, rate, rate_refs, rate_tokens, flush_bins_max, flush_cycles_max);
    if (rate < 0.9) begin
      $error("rate %0.3f below 0.9 listed bins a cycle", rate);
      errors++;
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
