// Memory image of a pass as the list writer lays it out, and the replay's expected output.
package car_bin_replay_model;

  import car_pkg::*;
  import car_bin_pkg::*;
  import car_tb_common_pkg::bin_token_rect;

  typedef struct {
    logic [CarAxisDataW-1:0] data;
    logic                    user;
    logic                    last;
  } beat_t;

  typedef logic [63:0] entry_t;

  // Cases met by the reference, for the testbench's own coverage check
  typedef enum int {
    HitKind, HitSlot, HitLinkPlace, HitRecord, HitToken, HitLinkTarget, HitFill,
    HitChunkErr, HitTokenErr, HitRecordErr, HitChain, HitEndInLinkSlot, HitIdGap, HitCount
  } hit_e;

  int unsigned hits[HitCount];

  // MEMORY
  // Sparse beats by beat address; a beat never written reads as a pattern of its address.
  logic [CarAxisDataW-1:0] mem[longint unsigned];
  bit                      mem_err[longint unsigned];

  function automatic logic [CarAxisDataW-1:0] read_beat(longint unsigned addr);
    longint unsigned beat = addr >> CarBinBeatShift;
    if (mem.exists(beat)) return mem[beat];
    return {8{beat[31:0] ^ 32'h5a5a_0f0f}};
  endfunction

  function automatic bit beat_err(longint unsigned addr);
    longint unsigned beat = addr >> CarBinBeatShift;
    return mem_err.exists(beat) && mem_err[beat];
  endfunction

  function automatic void write_beat(longint unsigned addr, logic [CarAxisDataW-1:0] data);
    mem[addr >> CarBinBeatShift] = data;
  endfunction

  function automatic void write_entry(longint unsigned addr, entry_t value);
    logic [CarAxisDataW-1:0] beat = read_beat(addr);
    beat[64 * ((addr >> 3) & 3) +: 64] = value;
    write_beat(addr, beat);
  endfunction

  function automatic entry_t read_entry(longint unsigned addr);
    logic [CarAxisDataW-1:0] beat = read_beat(addr);
    return beat[64 * ((addr >> 3) & 3) +: 64];
  endfunction

  // ENTRIES
  function automatic entry_t tri_entry(int unsigned record, int unsigned prim);
    return {4'h1, 4'h0, 24'(record), 32'(prim)};
  endfunction

  function automatic entry_t state_entry(int unsigned token);
    return {4'h2, 36'h0, 24'(token)};
  endfunction

  function automatic entry_t link_entry(int unsigned chunk);
    return {4'h3, 40'h0, 20'(chunk)};
  endfunction

  function automatic entry_t end_entry();
    return {4'h4, 60'h0};
  endfunction

  function automatic longint unsigned chunk_addr(car_bin_pass_t pass, int unsigned chunk,
                                                 int unsigned slot);
    return longint'(pass.region.pool_base) + 512 * longint'(chunk) + 8 * slot;
  endfunction

  // REFERENCE REPLAY OF ONE PASS
  // Written from the interface specification, sections "Output stream", "Reads" and "List
  // checks and read errors".
  function automatic logic [CarAxisDataW-1:0] bin_token(car_bin_pass_t pass, int unsigned bin,
                                                        bit empty);
    logic [CarAxisDataW-1:0] tok = '0;
    int unsigned nx = pass.grid.bins_x1 + 1;
    int unsigned bw = 1 << pass.grid.log2_bw;
    int unsigned bh = 1 << pass.grid.log2_bh;
    int unsigned bx = bin % nx;
    int unsigned by = bin / nx;
    int unsigned x0 = pass.grid.x0 + bx * bw;
    int unsigned y0 = pass.grid.y0 + by * bh;
    int unsigned x1 = x0 + bw;
    int unsigned y1 = y0 + bh;
    if (x1 > pass.grid.x0 + pass.grid.w) x1 = pass.grid.x0 + pass.grid.w;
    if (y1 > pass.grid.y0 + pass.grid.h) y1 = pass.grid.y0 + pass.grid.h;
    tok          = bin_token_rect(tok, x0, y0, x1, y1);
    tok[8]       = pass.first;
    tok[9]       = pass.last;
    tok[10]      = empty;
    tok[27:16]   = 12'(bin);
    tok[111:96]  = pass.frame;
    tok[119:112] = pass.pass;
    return tok;
  endfunction

  function automatic logic [CarAxisDataW-1:0] frame_end_token(car_bin_pass_t pass);
    logic [CarAxisDataW-1:0] tok = '0;
    tok[7]       = 1'b1;
    tok[9]       = 1'b1;
    tok[11]      = 1'b1;
    tok[111:96]  = pass.frame;
    tok[119:112] = pass.pass;
    return tok;
  endfunction

  function automatic void replay_pass(car_bin_pass_t pass, car_bin_tail_t tails[],
                                      ref beat_t out[$], ref int unsigned rd_errs,
                                      ref int unsigned list_errs);
    int unsigned n      = pass.grid.count;
    int unsigned r      = pass.rec_count;
    int unsigned t      = pass.tok_count;
    int unsigned c_top  = pass.chunk_top;
    for (int unsigned bin = 0; bin < n; bin++) begin
      car_bin_tail_t tail = tails[bin];
      logic [CarAxisDataW-1:0] cur_tok = '0;
      bit pending = 0;
      bit prev_valid = 0;
      logic [31:0] prev_id = '0;
      int unsigned chunk = bin;
      int unsigned slot = 0;
      out.push_back('{data: bin_token(pass, bin, !tail.nonempty), user: 1'b1, last: 1'b1});
      if (!tail.nonempty) continue;
      forever begin
        bit is_tail = (chunk == tail.tail);
        longint unsigned addr = chunk_addr(pass, chunk, slot);
        entry_t e;
        logic [3:0] kind;
        bit bad;
        if (slot % 4 == 0 && beat_err(addr)) begin
          rd_errs++;
          hits[HitChunkErr]++;
          break;
        end
        e    = read_entry(addr);
        kind = e[63:60];
        bad  = 0;
        if (!(kind inside {4'h1, 4'h2, 4'h3, 4'h4})) begin
          bad = 1;
          hits[HitKind]++;
        end
        if ((kind == 4'h1 || kind == 4'h2) && slot == 63) begin
          bad = 1;
          hits[HitSlot]++;
        end
        if (kind == 4'h3 && (slot != 63 || is_tail)) begin
          bad = 1;
          hits[HitLinkPlace]++;
        end
        if (kind == 4'h1 && e[55:32] >= r) begin
          bad = 1;
          hits[HitRecord]++;
        end
        if (kind == 4'h2 && e[23:0] >= t) begin
          bad = 1;
          hits[HitToken]++;
        end
        if (kind == 4'h3 && (e[19:0] < n || e[19:0] >= c_top || e[19:0] <= chunk ||
                             e[19:0] > tail.tail)) begin
          bad = 1;
          hits[HitLinkTarget]++;
        end
        if (is_tail && slot == tail.fill - 1 && kind != 4'h4) begin
          bad = 1;
          hits[HitFill]++;
        end
        if (bad) begin
          list_errs++;
          break;
        end
        if (kind == 4'h4) begin
          if (slot == 63) hits[HitEndInLinkSlot]++;
          break;
        end
        if (kind == 4'h3) begin
          hits[HitChain]++;
          chunk = e[19:0];
          slot  = 0;
          continue;
        end
        if (kind == 4'h2) begin
          longint unsigned taddr = longint'(pass.region.tok_base) + 32 * longint'(e[23:0]);
          if (beat_err(taddr)) begin
            rd_errs++;
            hits[HitTokenErr]++;
            break;
          end
          cur_tok    = read_beat(taddr);
          cur_tok[7] = 1'b0;
          pending    = 1;
        end else begin
          longint unsigned raddr = longint'(pass.region.rec_base) + 128 * longint'(e[55:32]);
          logic [31:0] id = e[31:0];
          if (beat_err(raddr) || beat_err(raddr + 32) || beat_err(raddr + 64)) begin
            rd_errs++;
            hits[HitRecordErr]++;
          end else begin
            if (!pending && prev_valid && id != prev_id + 1) hits[HitIdGap]++;
            if (pending || !prev_valid || id != prev_id + 1) begin
              logic [CarAxisDataW-1:0] tok = cur_tok;
              tok[63:32] = id;
              out.push_back('{data: tok, user: 1'b1, last: 1'b1});
            end
            for (int unsigned k = 0; k < 3; k++) begin
              out.push_back('{data: read_beat(raddr + 32 * k), user: 1'b0, last: k == 2});
            end
            pending    = 0;
            prev_valid = 1;
            prev_id    = id;
          end
        end
        slot++;
      end
    end
    if (pass.last) begin
      out.push_back('{data: frame_end_token(pass), user: 1'b1, last: 1'b1});
    end
  endfunction

endpackage
