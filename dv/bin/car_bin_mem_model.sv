// AXI4 memory for the binner's manager port: sparse bytes, random timing, faults and bank checks.

package car_bin_mem_pkg;

  // FAULTS AND PASSES
  typedef struct {
    longint     lo;     // byte range [lo, hi)
    longint     hi;
    bit         write;  // write bursts, else read beats
    logic [1:0] resp;
    bit         drop;   // the faulted write leaves memory unchanged
  } car_bin_mem_fault_t;

  typedef enum int {
    CarBinMemRegionNone,
    CarBinMemRegionRecord,
    CarBinMemRegionToken,
    CarBinMemRegionPool
  } car_bin_mem_region_e;

  class car_bin_mem_pass;
    int     index;
    int     bank;
    longint rec_base;
    longint rec_cap;
    longint tok_base;
    longint tok_cap;
    longint pool_base;
    longint pool_cap;

    // Known once the pass has ended
    bit     closed;
    longint bytes_expected;
    longint records;
    longint tokens;
    longint chunk_top;

    car_bin_mem_pass prev;      // the bank's previous and next passes
    car_bin_mem_pass next;
    int          chunk_beats[int];  // expected length of each chunk read, where the testbench knows it

    // Read order of an intact pass, where the testbench knows it: chunks and the record and token
    // addresses in list order, and for each continuation chunk the chunk that holds its link
    int          chunk_seq[$];
    longint      data_seq[$];
    int          link_from[int];
    int          chunk_next;
    int          data_next;
    int          chunk_beats_in[int];   // read beats delivered for each chunk
    bit          complete;
    longint      bytes_written;
    int unsigned writes_open;   // accepted AW without a B handshake
    int unsigned reads_open;    // accepted AR with beats still to send
    int unsigned reads_seen;
    bit [31:0]   mask[longint];     // bytes written in this pass, per beat
    bit [31:0]   dropped[longint];  // bytes of faulted writes that were not stored

    function car_bin_mem_region_e region(longint addr);
      if (addr >= rec_base && addr < rec_base + 128 * rec_cap) return CarBinMemRegionRecord;
      if (addr >= tok_base && addr < tok_base + 32 * tok_cap) return CarBinMemRegionToken;
      if (addr >= pool_base && addr < pool_base + 512 * pool_cap) return CarBinMemRegionPool;
      return CarBinMemRegionNone;
    endfunction

    function bit byte_written(longint addr);
      longint key = addr >>> 5;
      return mask.exists(key) && mask[key][addr & 31];
    endfunction

    function bit byte_dropped(longint addr);
      longint key = addr >>> 5;
      return dropped.exists(key) && dropped[key][addr & 31];
    endfunction
  endclass

  // SPARSE STORE
  // Bytes never written read as a hash of their address, so stale or unwritten memory is never X.
  class car_bin_mem_store;
    logic [255:0]       data[longint];
    bit   [31:0]        valid[longint];
    bit   [63:0]        fill_seed;
    car_bin_mem_fault_t faults[$];
    car_bin_mem_pass    passes[int];
    int                 bank_pass[2];
    int                 completed[$];   // passes whose writes are complete, for the testbench
    int unsigned        errors;

    function new();
      fill_seed    = 64'h5bd1_e995_a3c4_1f27;
      bank_pass[0] = -1;
      bank_pass[1] = -1;
    endfunction

    function logic [7:0] background(longint addr);
      bit [63:0] hash = (64'(addr) ^ fill_seed) * 64'h9e37_79b9_7f4a_7c15;
      hash ^= hash >> 29;
      return hash[47:40];
    endfunction

    function logic [7:0] read_byte(longint addr);
      longint key = addr >>> 5;
      int     lane = int'(addr & 31);
      if (valid.exists(key) && valid[key][lane]) return data[key][8*lane +: 8];
      return background(addr);
    endfunction

    function void write_byte(longint addr, logic [7:0] value);
      longint key = addr >>> 5;
      int     lane = int'(addr & 31);
      if (!valid.exists(key)) begin
        valid[key] = '0;
        data[key]  = '0;
      end
      data[key][8*lane +: 8] = value;
      valid[key][lane]       = 1'b1;
    endfunction

    function logic [255:0] read_beat(longint addr);
      logic [255:0] value;
      for (int lane = 0; lane < 32; lane++) value[8*lane +: 8] = read_byte((addr & ~64'sd31) + lane);
      return value;
    endfunction

    function logic [63:0] read_entry(longint addr);
      logic [63:0] value;
      for (int b = 0; b < 8; b++) value[8*b +: 8] = read_byte(addr + b);
      return value;
    endfunction

    function void write_entry(longint addr, logic [63:0] value);
      for (int b = 0; b < 8; b++) write_byte(addr + b, value[8*b +: 8]);
    endfunction

    function bit written(longint addr);
      longint key = addr >>> 5;
      return valid.exists(key) && valid[key][addr & 31];
    endfunction

    // Response of one read beat
    function logic [1:0] read_resp(longint beat_addr);
      foreach (faults[i]) begin
        if (!faults[i].write && beat_addr + 32 > faults[i].lo && beat_addr < faults[i].hi) begin
          return faults[i].resp;
        end
      end
      return 2'b00;
    endfunction

    // Response of a write burst; drop tells whether its data is discarded
    function logic [1:0] write_resp(longint addr, int beats, output bit drop);
      drop = 1'b0;
      foreach (faults[i]) begin
        if (faults[i].write && addr + 32 * beats > faults[i].lo && addr < faults[i].hi) begin
          drop = faults[i].drop;
          return faults[i].resp;
        end
      end
      return 2'b00;
    endfunction

    function void add_fault(longint lo, longint hi, bit write, logic [1:0] resp, bit drop = 1'b0);
      car_bin_mem_fault_t fault;
      fault.lo    = lo;
      fault.hi    = hi;
      fault.write = write;
      fault.resp  = resp;
      fault.drop  = drop;
      faults.push_back(fault);
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR MEM: %s", message);
    endfunction

    // PASS BOOKKEEPING, called by the testbench from the reference model
    function void open_pass(int index, int bank, longint rec_base, longint rec_cap, longint tok_base,
                            longint tok_cap, longint pool_base, longint pool_cap);
      car_bin_mem_pass pass = new();
      pass.index     = index;
      pass.bank      = bank;
      pass.rec_base  = rec_base;
      pass.rec_cap   = rec_cap;
      pass.tok_base  = tok_base;
      pass.tok_cap   = tok_cap;
      pass.pool_base = pool_base;
      pass.pool_cap  = pool_cap;
      if (bank_pass[bank] >= 0 && passes.exists(bank_pass[bank])) begin
        pass.prev = passes[bank_pass[bank]];
        pass.prev.next = pass;
      end
      passes[index]   = pass;
      bank_pass[bank] = index;
    endfunction

    function void close_pass(int index, longint bytes, longint records, longint tokens, longint chunk_top);
      car_bin_mem_pass pass = passes[index];
      pass.closed         = 1'b1;
      pass.bytes_expected = bytes;
      pass.records        = records;
      pass.tokens         = tokens;
      pass.chunk_top      = chunk_top;
      check_complete(pass);
    endfunction

    function void check_complete(car_bin_mem_pass pass);
      if (pass.complete || !pass.closed) return;
      if (pass.bytes_written > pass.bytes_expected) begin
        fail($sformatf("pass %0d wrote %0d bytes, expected %0d", pass.index, pass.bytes_written,
                       pass.bytes_expected));
      end
      if (pass.bytes_written >= pass.bytes_expected) begin
        pass.complete = 1'b1;
        completed.push_back(pass.index);
      end
    endfunction

    // Pass that an access to addr belongs to. A pass can open before its bank is free, but writes
    // nothing until then, so a write belongs to the oldest pass of its bank that has not written
    // all its bytes, and a read to the newest pass that has. Otherwise the newest pass of the bank
    // is returned, for the caller to report.
    function car_bin_mem_pass find_pass(longint addr, bit writing);
      car_bin_mem_pass fallback = null;
      for (int bank = 0; bank < 2; bank++) begin
        car_bin_mem_pass pass = bank_pass[bank] >= 0 ? passes[bank_pass[bank]] : null;
        car_bin_mem_pass found = null;
        while (pass != null) begin
          if (pass.region(addr) != CarBinMemRegionNone) begin
            if (fallback == null) fallback = pass;
            if (writing && !pass.complete) found = pass;
            if (!writing && pass.complete && found == null) found = pass;
          end
          pass = pass.prev;
        end
        if (found != null) return found;
      end
      return fallback;
    endfunction

    // A reset of the block and the memory system forgets the passes but keeps the contents
    function void reset_passes();
      passes.delete();
      completed.delete();
      bank_pass[0] = -1;
      bank_pass[1] = -1;
    endfunction

    // Planted corruption: only between the end of a pass's writes and its first read
    function void plant(int index, longint addr, logic [7:0] value);
      car_bin_mem_pass pass = passes[index];
      if (!pass.complete || pass.reads_seen != 0) begin
        fail($sformatf("plant at 0x%010h for pass %0d outside the window between its writes and reads",
                       addr, index));
      end
      write_byte(addr, value);
    endfunction
  endclass

endpackage

module car_bin_mem_model
  import car_bin_mem_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  input  logic [0:0]   m_axi_awid_i,
  input  logic [39:0]  m_axi_awaddr_i,
  input  logic [7:0]   m_axi_awlen_i,
  input  logic [2:0]   m_axi_awsize_i,
  input  logic [1:0]   m_axi_awburst_i,
  input  logic         m_axi_awvalid_i,
  output logic         m_axi_awready_o,
  input  logic [255:0] m_axi_wdata_i,
  input  logic [31:0]  m_axi_wstrb_i,
  input  logic         m_axi_wlast_i,
  input  logic         m_axi_wvalid_i,
  output logic         m_axi_wready_o,
  output logic [0:0]   m_axi_bid_o,
  output logic [1:0]   m_axi_bresp_o,
  output logic         m_axi_bvalid_o,
  input  logic         m_axi_bready_i,

  input  logic [0:0]   m_axi_arid_i,
  input  logic [39:0]  m_axi_araddr_i,
  input  logic [7:0]   m_axi_arlen_i,
  input  logic [2:0]   m_axi_arsize_i,
  input  logic [1:0]   m_axi_arburst_i,
  input  logic         m_axi_arvalid_i,
  output logic         m_axi_arready_o,
  output logic [0:0]   m_axi_rid_o,
  output logic [255:0] m_axi_rdata_o,
  output logic [1:0]   m_axi_rresp_o,
  output logic         m_axi_rlast_o,
  output logic         m_axi_rvalid_o,
  input  logic         m_axi_rready_i
);

  // MODES
  localparam int ModeFixed   = 0;  // never stalls, fixed latency
  localparam int ModeRandom  = 1;
  localparam int ModeBursty  = 2;
  localparam int ModeRead100 = 3;  // 100-cycle read latency, never stalls

  car_bin_mem_store store = new();

  int     mode = ModeFixed;
  int     fixed_latency = 2;
  int     max_latency = 40;        // random mode
  int     ready_pct = 60;          // random mode, each of AW, W, AR
  int     valid_pct = 70;          // random mode, B and R
  bit     interleave = 1'b1;       // read beats of the two IDs may interleave
  bit     aw_waits_w;              // AW taken only once all its W beats are in
  bit     w_waits_aw;              // W taken only for a burst whose AW is in
  bit     check_enable = 1'b1;
  bit     aw_hold;                 // AW and W ready held low by the test
  bit     w_hold;
  longint cycle;

  bit [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic bit [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic void set_mode(int new_mode, bit [63:0] seed);
    mode      = new_mode;
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 64'd1;
    store.fill_seed = seed * 64'hff51_afd7_ed55_8ccd + 64'd1;
  endfunction

  function automatic int latency(bit read);
    case (mode)
      ModeRandom:  return rand_range(1, max_latency);
      ModeBursty:  return chance(20) ? rand_range(30, 4 * max_latency) : rand_range(1, 4);
      ModeRead100: return read ? 100 : fixed_latency;
      default:     return fixed_latency;
    endcase
  endfunction

  // Ready or valid gaps: runs for the bursty mode, one per channel
  int run_left[5];
  bit run_stall[5];

  function automatic bit open_now(int channel, int percent);
    case (mode)
      ModeRandom: return chance(percent);
      ModeBursty: begin
        if (run_left[channel] <= 0) begin
          run_stall[channel] = !run_stall[channel];
          run_left[channel]  = run_stall[channel] ? rand_range(1, 60) : rand_range(1, 80);
        end
        run_left[channel]--;
        return !run_stall[channel];
      end
      default: return 1'b1;
    endcase
  endfunction

  // QUEUES
  typedef struct {
    logic [0:0]  id;
    longint      addr;
    int          beats;
    car_bin_mem_pass pass;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [0:0] id;
    logic [1:0] resp;
    longint     due;
    car_bin_mem_pass pass;
  } bresp_t;

  typedef struct {
    burst_t burst;
    int     sent;
    longint due;
  } rburst_t;

  burst_t  aw_q[$];
  wbeat_t  w_q[$];
  bresp_t  b_q[2][$];
  rburst_t r_q[2][$];
  int      r_current = -1;   // ID of the burst being sent without interleaving

  int unsigned writes;
  int unsigned reads;
  int unsigned write_faults;   // non-OKAY write responses sent
  int unsigned read_faults;    // non-OKAY read beats sent

  // Protocol failure that the testbench counts through store.errors
  function automatic void fail(string message);
    if (check_enable) store.fail($sformatf("cycle %0d: %s", cycle, message));
  endfunction

  // ADDRESS CHECKS
  function automatic void check_burst(string kind, longint addr, int beats, logic [2:0] size,
                                      logic [1:0] burst);
    if (burst !== 2'd1) fail($sformatf("%s 0x%010h: burst type %0d, expected INCR", kind, addr, burst));
    if (size !== 3'd5) fail($sformatf("%s 0x%010h: size %0d, expected 32-byte beats", kind, addr, size));
    if ((addr & 31) != 0) fail($sformatf("%s 0x%010h: not a multiple of 32", kind, addr));
    if ((addr & 4095) + 32 * beats > 4096) fail($sformatf("%s 0x%010h: %0d beats cross 4 KB", kind, addr, beats));
  endfunction

  function automatic car_bin_mem_pass write_pass(longint addr, int beats, logic [0:0] id);
    car_bin_mem_pass     pass = store.find_pass(addr, 1'b1);
    car_bin_mem_region_e region;
    longint              offset;
    if (pass == null) begin
      fail($sformatf("write 0x%010h (%0d beats) outside the regions of every open pass", addr, beats));
      return null;
    end
    region = pass.region(addr);
    if (pass.region(addr + 32 * beats - 1) != region) begin
      fail($sformatf("write 0x%010h (%0d beats) leaves its region", addr, beats));
    end
    if (pass.complete) begin
      fail($sformatf("write 0x%010h to bank %0d after pass %0d wrote all its bytes", addr, pass.bank, pass.index));
    end
    if (pass.prev != null && pass.prev.reads_open != 0) begin
      fail($sformatf("write 0x%010h to bank %0d while %0d reads of pass %0d are open", addr, pass.bank,
                     pass.prev.reads_open, pass.prev.index));
    end
    case (region)
      CarBinMemRegionRecord: begin
        offset = addr - pass.rec_base;
        if (offset % 128 != 0 || beats != 3) fail($sformatf("record write 0x%010h of %0d beats", addr, beats));
      end
      CarBinMemRegionToken: begin
        if (beats != 1) fail($sformatf("token write 0x%010h of %0d beats", addr, beats));
      end
      CarBinMemRegionPool: begin
        offset = addr - pass.pool_base;
        if (beats > 2 || (offset % 64) + 32 * beats > 64) begin
          fail($sformatf("entry write 0x%010h of %0d beats outside one 64-byte line", addr, beats));
        end
      end
      default: ;
    endcase
    return pass;
  endfunction

  function automatic car_bin_mem_pass read_pass(longint addr, int beats, logic [0:0] id);
    car_bin_mem_pass     pass = store.find_pass(addr, 1'b0);
    car_bin_mem_region_e region;
    longint              offset;
    if (pass == null) begin
      fail($sformatf("read 0x%010h (%0d beats) outside the regions of every pass", addr, beats));
      return null;
    end
    if (!pass.complete) begin
      fail($sformatf("read 0x%010h of bank %0d before pass %0d wrote all its bytes", addr, pass.bank, pass.index));
    end else if (pass.next != null && pass.next.bytes_written != 0) begin
      fail($sformatf("read 0x%010h of pass %0d after pass %0d began writing its bank", addr, pass.index,
                     pass.next.index));
    end else if (pass.writes_open != 0) begin
      fail($sformatf("read 0x%010h of bank %0d with %0d writes unanswered", addr, pass.bank, pass.writes_open));
    end
    region = pass.region(addr);
    case (region)
      CarBinMemRegionRecord: begin
        offset = addr - pass.rec_base;
        check_data_order(pass, addr);
        if (id !== 1'b1 || beats != 3 || offset % 128 != 0) begin
          fail($sformatf("record read 0x%010h: ID %0d, %0d beats", addr, id, beats));
        end
        if (pass.closed && offset / 128 >= pass.records) begin
          fail($sformatf("record read 0x%010h: record %0d of %0d", addr, offset / 128, pass.records));
        end
      end
      CarBinMemRegionToken: begin
        offset = addr - pass.tok_base;
        check_data_order(pass, addr);
        if (id !== 1'b1 || beats != 1) fail($sformatf("token read 0x%010h: ID %0d, %0d beats", addr, id, beats));
        if (pass.closed && offset / 32 >= pass.tokens) begin
          fail($sformatf("token read 0x%010h: token %0d of %0d", addr, offset / 32, pass.tokens));
        end
      end
      CarBinMemRegionPool: begin
        offset = addr - pass.pool_base;
        if (id !== 1'b0 || beats > 16 || offset % 512 != 0) begin
          fail($sformatf("chunk read 0x%010h: ID %0d, %0d beats", addr, id, beats));
        end
        if (pass.closed && offset / 512 >= pass.chunk_top) begin
          fail($sformatf("chunk read 0x%010h: chunk %0d, top %0d", addr, offset / 512, pass.chunk_top));
        end else if (pass.chunk_beats.exists(int'(offset / 512)) && pass.chunk_beats[int'(offset / 512)] != beats) begin
          fail($sformatf("chunk read 0x%010h: chunk %0d read as %0d beats, expected %0d", addr, offset / 512, beats,
                         pass.chunk_beats[int'(offset / 512)]));
        end
        check_chunk_order(pass, int'(offset / 512));
      end
      default: fail($sformatf("read 0x%010h outside the regions of bank %0d", addr, pass.bank));
    endcase
    if (pass.region(addr + 32 * beats - 1) != region) fail($sformatf("read 0x%010h (%0d beats) leaves its region", addr, beats));
    return pass;
  endfunction

  // Chunks in list order, a continuation only after the beat with its link has arrived
  function automatic void check_chunk_order(car_bin_mem_pass pass, int chunk);
    if (pass.chunk_seq.size() == 0) return;
    if (pass.chunk_next >= pass.chunk_seq.size()) begin
      fail($sformatf("pass %0d: chunk %0d read after all %0d chunks of its lists", pass.index, chunk,
                     pass.chunk_seq.size()));
    end else if (pass.chunk_seq[pass.chunk_next] != chunk) begin
      fail($sformatf("pass %0d: chunk %0d read where list order has chunk %0d", pass.index, chunk,
                     pass.chunk_seq[pass.chunk_next]));
    end else if (pass.link_from.exists(chunk) &&
                 (!pass.chunk_beats_in.exists(pass.link_from[chunk]) || pass.chunk_beats_in[pass.link_from[chunk]] < 16)) begin
      fail($sformatf("pass %0d: chunk %0d read before the link beat of chunk %0d arrived", pass.index, chunk,
                     pass.link_from[chunk]));
    end
    pass.chunk_next++;
  endfunction

  function automatic void check_data_order(car_bin_mem_pass pass, longint addr);
    if (pass.data_seq.size() == 0) return;
    if (pass.data_next >= pass.data_seq.size()) begin
      fail($sformatf("pass %0d: read 0x%010h after all %0d record and token reads of its lists", pass.index, addr,
                     pass.data_seq.size()));
    end else if (pass.data_seq[pass.data_next] != addr) begin
      fail($sformatf("pass %0d: read 0x%010h where list order has 0x%010h (read %0d)", pass.index, addr,
                     pass.data_seq[pass.data_next], pass.data_next));
    end
    pass.data_next++;
  endfunction

  // Strobes of one beat: every byte for records and tokens, whole entries in the pool
  function automatic void check_strobes(car_bin_mem_pass pass, longint addr, logic [31:0] strb);
    if (pass == null) return;
    case (pass.region(addr))
      CarBinMemRegionRecord, CarBinMemRegionToken: begin
        if (strb !== '1) fail($sformatf("write beat 0x%010h: strobes 0x%08h, expected all", addr, strb));
      end
      CarBinMemRegionPool: begin
        for (int e = 0; e < 4; e++) begin
          if (strb[8*e +: 8] !== 8'h00 && strb[8*e +: 8] !== 8'hff) begin
            fail($sformatf("entry write beat 0x%010h: strobes 0x%08h split an entry", addr, strb));
          end
        end
      end
      default: ;
    endcase
  endfunction

  // WRITE COMMIT
  // A burst is stored once its AW and all its W beats are in. W may arrive before AW.
  function automatic void commit_writes();
    while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
      burst_t          burst = aw_q.pop_front();
      car_bin_mem_pass pass = burst.pass;
      bit              drop;
      bresp_t          resp;
      resp.resp = store.write_resp(burst.addr, burst.beats, drop);
      for (int k = 0; k < burst.beats; k++) begin
        wbeat_t beat = w_q.pop_front();
        longint addr = burst.addr + 32 * k;
        longint key  = addr >>> 5;
        if (beat.last !== (k == burst.beats - 1)) begin
          fail($sformatf("write 0x%010h beat %0d of %0d: wlast %b", burst.addr, k, burst.beats, beat.last));
        end
        check_strobes(pass, addr, beat.strb);
        if (pass != null) begin
          if (!pass.mask.exists(key)) pass.mask[key] = '0;
          if ((pass.mask[key] & beat.strb) != 0) begin
            fail($sformatf("pass %0d writes bytes of beat 0x%010h twice (strobes 0x%08h, earlier 0x%08h)",
                           pass.index, addr, beat.strb, pass.mask[key]));
          end
          pass.mask[key] |= beat.strb;
          pass.bytes_written += $countones(beat.strb);
          if (drop) begin
            if (!pass.dropped.exists(key)) pass.dropped[key] = '0;
            pass.dropped[key] |= beat.strb;
          end
        end
        if (!drop) begin
          for (int lane = 0; lane < 32; lane++) begin
            if (beat.strb[lane]) store.write_byte(addr + lane, beat.data[8*lane +: 8]);
          end
        end
      end
      writes++;
      resp.id   = burst.id;
      resp.due  = cycle + latency(1'b0);
      resp.pass = pass;
      b_q[burst.id].push_back(resp);
      if (pass != null) store.check_complete(pass);
    end
  endfunction

  // CHANNELS
  logic [0:0]   aw_hold_id;
  logic [39:0]  aw_hold_addr;
  logic [7:0]   aw_hold_len;
  logic         aw_waiting;
  logic [255:0] w_hold_data;
  logic [31:0]  w_hold_strb;
  logic         w_hold_last;
  logic         w_waiting;
  logic [0:0]   ar_hold_id;
  logic [39:0]  ar_hold_addr;
  logic [7:0]   ar_hold_len;
  logic         ar_waiting;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_awready_o <= 1'b0;
      m_axi_wready_o  <= 1'b0;
      m_axi_arready_o <= 1'b0;
      m_axi_bvalid_o  <= 1'b0;
      m_axi_rvalid_o  <= 1'b0;
      m_axi_bid_o     <= '0;
      m_axi_bresp_o   <= '0;
      m_axi_rid_o     <= '0;
      m_axi_rdata_o   <= '0;
      m_axi_rresp_o   <= '0;
      m_axi_rlast_o   <= 1'b0;
      aw_q.delete();
      w_q.delete();
      for (int id = 0; id < 2; id++) begin
        b_q[id].delete();
        r_q[id].delete();
      end
      r_current  = -1;
      aw_waiting = 1'b0;
      w_waiting  = 1'b0;
      ar_waiting = 1'b0;
      store.reset_passes();
      write_faults = 0;
      read_faults  = 0;
    end else begin
      cycle++;

      // Stability of a waiting manager payload
      if (aw_waiting && (m_axi_awvalid_i !== 1'b1 || m_axi_awid_i !== aw_hold_id ||
                         m_axi_awaddr_i !== aw_hold_addr || m_axi_awlen_i !== aw_hold_len)) begin
        fail("AW payload changed or valid dropped while waiting");
      end
      if (w_waiting && (m_axi_wvalid_i !== 1'b1 || m_axi_wdata_i !== w_hold_data ||
                        m_axi_wstrb_i !== w_hold_strb || m_axi_wlast_i !== w_hold_last)) begin
        fail("W payload changed or valid dropped while waiting");
      end
      if (ar_waiting && (m_axi_arvalid_i !== 1'b1 || m_axi_arid_i !== ar_hold_id ||
                         m_axi_araddr_i !== ar_hold_addr || m_axi_arlen_i !== ar_hold_len)) begin
        fail("AR payload changed or valid dropped while waiting");
      end
      if ($isunknown({m_axi_awvalid_i, m_axi_wvalid_i, m_axi_arvalid_i, m_axi_bready_i, m_axi_rready_i})) begin
        fail("manager handshake signal unknown");
      end

      // Address and data handshakes
      if (m_axi_awvalid_i === 1'b1 && m_axi_awready_o) begin
        burst_t burst;
        burst.id    = m_axi_awid_i;
        burst.addr  = longint'(m_axi_awaddr_i);
        burst.beats = int'(m_axi_awlen_i) + 1;
        check_burst("write", burst.addr, burst.beats, m_axi_awsize_i, m_axi_awburst_i);
        burst.pass = write_pass(burst.addr, burst.beats, burst.id);
        if (burst.pass != null) burst.pass.writes_open++;
        aw_q.push_back(burst);
      end
      if (m_axi_wvalid_i === 1'b1 && m_axi_wready_o) begin
        wbeat_t beat;
        beat.data = m_axi_wdata_i;
        beat.strb = m_axi_wstrb_i;
        beat.last = m_axi_wlast_i;
        if ($isunknown({beat.strb, beat.last})) fail("W beat with unknown strobes or wlast");
        for (int lane = 0; lane < 32; lane++) begin
          if (beat.strb[lane] === 1'b1 && $isunknown(beat.data[8*lane +: 8])) begin
            fail($sformatf("W beat with unknown bits in strobed byte %0d", lane));
            break;
          end
        end
        w_q.push_back(beat);
      end
      if (m_axi_arvalid_i === 1'b1 && m_axi_arready_o) begin
        rburst_t rb;
        rb.burst.id    = m_axi_arid_i;
        rb.burst.addr  = longint'(m_axi_araddr_i);
        rb.burst.beats = int'(m_axi_arlen_i) + 1;
        check_burst("read", rb.burst.addr, rb.burst.beats, m_axi_arsize_i, m_axi_arburst_i);
        rb.burst.pass = read_pass(rb.burst.addr, rb.burst.beats, rb.burst.id);
        if (rb.burst.pass != null) begin
          rb.burst.pass.reads_open++;
          rb.burst.pass.reads_seen++;
        end
        rb.sent = 0;
        rb.due  = cycle + latency(1'b1);
        reads++;
        r_q[m_axi_arid_i].push_back(rb);
      end
      aw_waiting   = m_axi_awvalid_i === 1'b1 && !m_axi_awready_o;
      aw_hold_id   = m_axi_awid_i;
      aw_hold_addr = m_axi_awaddr_i;
      aw_hold_len  = m_axi_awlen_i;
      w_waiting    = m_axi_wvalid_i === 1'b1 && !m_axi_wready_o;
      w_hold_data  = m_axi_wdata_i;
      w_hold_strb  = m_axi_wstrb_i;
      w_hold_last  = m_axi_wlast_i;
      ar_waiting   = m_axi_arvalid_i === 1'b1 && !m_axi_arready_o;
      ar_hold_id   = m_axi_arid_i;
      ar_hold_addr = m_axi_araddr_i;
      ar_hold_len  = m_axi_arlen_i;
      commit_writes();

      // Write response
      if (m_axi_bvalid_o && m_axi_bready_i === 1'b1) begin
        bresp_t done;
        done = b_q[m_axi_bid_o].pop_front();
        if (done.pass != null) done.pass.writes_open--;
        if (done.resp != 2'b00) write_faults++;
        m_axi_bvalid_o <= 1'b0;
      end
      if (!m_axi_bvalid_o || m_axi_bready_i === 1'b1) begin
        int pick;
        pick = -1;
        for (int id = 0; id < 2; id++) begin
          if (b_q[id].size() > 0 && b_q[id][0].due <= cycle && (pick < 0 || chance(50))) pick = id;
        end
        if (pick >= 0 && open_now(3, valid_pct)) begin
          m_axi_bvalid_o <= 1'b1;
          m_axi_bid_o    <= 1'(pick);
          m_axi_bresp_o  <= b_q[pick][0].resp;
        end else begin
          m_axi_bvalid_o <= 1'b0;
          m_axi_bid_o    <= 1'(rand32());
          m_axi_bresp_o  <= 2'(rand32());
        end
      end

      // Read data
      if (m_axi_rvalid_o && m_axi_rready_i === 1'b1) begin
        int id;
        id = int'(m_axi_rid_o);
        r_q[id][0].sent++;
        if (m_axi_rresp_o != 2'b00) read_faults++;
        if (r_q[id][0].burst.pass != null &&
            r_q[id][0].burst.pass.region(r_q[id][0].burst.addr) == CarBinMemRegionPool) begin
          car_bin_mem_pass pass;
          int              chunk;
          pass  = r_q[id][0].burst.pass;
          chunk = int'((r_q[id][0].burst.addr - pass.pool_base) / 512);
          if (!pass.chunk_beats_in.exists(chunk)) pass.chunk_beats_in[chunk] = 0;
          pass.chunk_beats_in[chunk]++;
        end
        if (r_q[id][0].sent == r_q[id][0].burst.beats) begin
          rburst_t done;
          done = r_q[id].pop_front();
          if (done.burst.pass != null) done.burst.pass.reads_open--;
          if (r_current == id) r_current = -1;
        end
      end
      if (!m_axi_rvalid_o || m_axi_rready_i === 1'b1) begin
        int pick;
        pick = -1;
        if (r_current >= 0 && !interleave_now()) begin
          pick = r_current;
        end else begin
          for (int id = 0; id < 2; id++) begin
            if (r_q[id].size() > 0 && r_q[id][0].due <= cycle && (pick < 0 || chance(50))) pick = id;
          end
        end
        if (pick >= 0 && open_now(4, valid_pct)) begin
          longint addr;
          addr = r_q[pick][0].burst.addr + 32 * r_q[pick][0].sent;
          r_current = pick;
          m_axi_rvalid_o <= 1'b1;
          m_axi_rid_o    <= 1'(pick);
          m_axi_rdata_o  <= store.read_beat(addr);
          m_axi_rresp_o  <= store.read_resp(addr);
          m_axi_rlast_o  <= r_q[pick][0].sent == r_q[pick][0].burst.beats - 1;
        end else begin
          m_axi_rvalid_o <= 1'b0;
          m_axi_rid_o    <= 1'(rand32());
          m_axi_rdata_o  <= {8{rand32()}};
          m_axi_rresp_o  <= 2'(rand32());
          m_axi_rlast_o  <= 1'(rand32());
        end
      end

      m_axi_awready_o <= open_now(0, ready_pct) && !aw_hold && (!aw_waits_w || aw_data_in());
      m_axi_wready_o  <= open_now(1, ready_pct) && !w_hold && (!w_waits_aw || w_claimed());
      m_axi_arready_o <= open_now(2, ready_pct);
    end
  end

  // W beats already in beyond those of the accepted AWs cover the waiting AW
  function automatic int w_unclaimed();
    int claimed = 0;
    foreach (aw_q[i]) claimed += aw_q[i].beats;
    return w_q.size() - claimed;
  endfunction

  function automatic bit aw_data_in();
    return m_axi_awvalid_i === 1'b1 && !m_axi_awready_o && w_unclaimed() >= int'(m_axi_awlen_i) + 1;
  endfunction

  // An accepted AW still waits for W beats
  function automatic bit w_claimed();
    return w_unclaimed() < 0;
  endfunction

  // A burst in progress keeps the R channel unless interleaving is allowed in this mode
  function automatic bit interleave_now();
    return interleave && (mode == ModeRandom || mode == ModeBursty);
  endfunction

  // ACCESSORS
  function automatic logic [7:0] peek_byte(longint addr);
    return store.read_byte(addr);
  endfunction

  function automatic logic [63:0] peek_entry(longint addr);
    return store.read_entry(addr);
  endfunction

  function automatic logic [255:0] peek_beat(longint addr);
    return store.read_beat(addr);
  endfunction

  function automatic void poke_byte(longint addr, logic [7:0] value);
    store.write_byte(addr, value);
  endfunction

  // Nothing outstanding on any channel
  function automatic bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && b_q[0].size() == 0 && b_q[1].size() == 0 &&
           r_q[0].size() == 0 && r_q[1].size() == 0 && !m_axi_bvalid_o && !m_axi_rvalid_o;
  endfunction

endmodule
