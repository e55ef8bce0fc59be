package car_bin_ref_pkg;
  import car_bin_mem_pkg::*;
  import car_tb_common_pkg::edge_setup, car_tb_common_pkg::edge_flip, car_tb_common_pkg::bin_token_rect;

  // Snapping and integer helpers of the rasterizer's model
  `include "car_ref_util.svh"

  // CONSTANTS
  localparam int CarBinSlots = 64;
  localparam int CarBinLinkSlot = 63;
  localparam int CarBinMaxBins = 4096;
  localparam logic [3:0] CarBinKindTri = 4'd1;
  localparam logic [3:0] CarBinKindState = 4'd2;
  localparam logic [3:0] CarBinKindLink = 4'd3;
  localparam logic [3:0] CarBinKindEnd = 4'd4;
  localparam logic [63:0] CarBinEndEntry = {CarBinKindEnd, 60'd0};

  // ERR bits
  localparam int CarBinErrMalformed = 0;
  localparam int CarBinErrInvalid = 1;
  localparam int CarBinErrGuard = 2;
  localparam int CarBinErrWrite = 3;
  localparam int CarBinErrRead = 4;
  localparam int CarBinErrList = 5;
  localparam int CarBinErrConfig = 6;

  // Triangle fates
  typedef enum int {
    CarBinKept,
    CarBinCulledArea,
    CarBinCulledFacing,
    CarBinCulledGrid,
    CarBinRejectedInvalid,
    CarBinRejectedGuard
  } car_bin_fate_e;

  // CONFIGURATION
  class car_bin_cfg;
    int     x0;
    int     y0;
    int     w;
    int     h;
    int     bw_code;
    int     bh_code;
    longint rec_base[2];
    longint rec_cap[2];
    longint tok_base[2];
    longint tok_cap[2];
    longint pool_base[2];
    longint pool_cap[2];

    function void set_grid(int grid_x0, int grid_y0, int grid_w, int grid_h, int grid_bw_code, int grid_bh_code);
      x0      = grid_x0;
      y0      = grid_y0;
      w       = grid_w;
      h       = grid_h;
      bw_code = grid_bw_code;
      bh_code = grid_bh_code;
    endfunction

    function int bw();
      return 16 << bw_code;
    endfunction

    function int bh();
      return 16 << bh_code;
    endfunction

    function int nx();
      return (w + bw() - 1) / bw();
    endfunction

    function int ny();
      return (h + bh() - 1) / bh();
    endfunction

    function int bin_count();
      return nx() * ny();
    endfunction

    function car_bin_cfg copy();
      car_bin_cfg other = new();
      other.x0      = x0;
      other.y0      = y0;
      other.w       = w;
      other.h       = h;
      other.bw_code = bw_code;
      other.bh_code = bh_code;
      for (int k = 0; k < 2; k++) begin
        other.rec_base[k]  = rec_base[k];
        other.rec_cap[k]   = rec_cap[k];
        other.tok_base[k]  = tok_base[k];
        other.tok_cap[k]   = tok_cap[k];
        other.pool_base[k] = pool_base[k];
        other.pool_cap[k]  = pool_cap[k];
      end
      return other;
    endfunction

    function bit consistent();
      longint lo[6];
      longint hi[6];
      if (w < 1 || w > 16384 || h < 1 || h > 16384 || bw_code > 4 || bh_code > 4) return 1'b0;
      if (bin_count() > CarBinMaxBins) return 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (rec_base[k] % 128 != 0 || tok_base[k] % 32 != 0 || pool_base[k] % 512 != 0) return 1'b0;
        if (rec_cap[k] < 1 || tok_cap[k] < 2 || pool_cap[k] < 2 * bin_count()) return 1'b0;
        lo[3*k]   = rec_base[k];
        hi[3*k]   = rec_base[k] + 128 * rec_cap[k];
        lo[3*k+1] = tok_base[k];
        hi[3*k+1] = tok_base[k] + 32 * tok_cap[k];
        lo[3*k+2] = pool_base[k];
        hi[3*k+2] = pool_base[k] + 512 * pool_cap[k];
      end
      for (int i = 0; i < 6; i++) begin
        if (hi[i] > (64'sd1 <<< 40)) return 1'b0;
        for (int j = i + 1; j < 6; j++) if (lo[i] < hi[j] && lo[j] < hi[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Bin rectangle, pixels, x1 and y1 one past the end
    function void rect(int bin, output int rx0, output int ry0, output int rx1, output int ry1);
      int bx = bin % nx();
      int by = bin / nx();
      rx0 = x0 + bx * bw();
      ry0 = y0 + by * bh();
      rx1 = x0 + (bx + 1) * bw();
      ry1 = y0 + (by + 1) * bh();
      if (rx1 > x0 + w) rx1 = x0 + w;
      if (ry1 > y0 + h) ry1 = y0 + h;
    endfunction
  endclass

  // ONE TRIANGLE
  class car_bin_tri;
    logic [255:0]  beat[3];
    int unsigned   prim_id;
    car_bin_fate_e fate;
    longint        x[3];
    longint        y[3];
    longint        alpha[3];   // oriented, inside is E >= 0
    longint        beta[3];
    longint        gamma[3];
    longint        area2;
    longint        px0;        // pixel box
    longint        px1;
    longint        py0;
    longint        py1;
    int            bx0;        // bin box
    int            bx1;
    int            by0;
    int            by1;
    int            listed[$];  // bins in index order

    function int box_bins();
      return (bx1 - bx0 + 1) * (by1 - by0 + 1);
    endfunction

    function longint edge_value(int i, longint px, longint py);
      return alpha[i] * px + beta[i] * py + gamma[i];
    endfunction

    // Snapping, rejection, culling, boxes and listed bins under a token and a grid
    function void process(logic [63:0] token, car_bin_cfg cfg);
      logic [31:0] fld[3][8];
      int          nuv;
      bit          invalid;
      bit          outside;
      bit          cw;
      bit          front;
      longint      gx1;
      longint      gy1;
      nuv = (token[6:5] == 2'd3) ? 2 : int'(token[6:5]);
      for (int i = 0; i < 3; i++) begin
        for (int f = 0; f < 8; f++) fld[i][f] = car_ref_fp_flush(beat[i][32*f +: 32]);
      end

      // Rejection
      invalid = 1'b0;
      for (int i = 0; i < 3; i++) begin
        for (int f = 0; f < 4 + 2 * nuv; f++) if (car_ref_fp_special(fld[i][f])) invalid = 1'b1;
        if (fld[i][3][31] || fld[i][3][30:23] == 8'h00) invalid = 1'b1;
      end
      if (invalid) begin
        fate = CarBinRejectedInvalid;
        return;
      end
      outside = 1'b0;
      for (int i = 0; i < 3; i++) begin
        x[i] = car_ref_snap(fld[i][0]);
        y[i] = car_ref_snap(fld[i][1]);
        if (!car_ref_in_band(x[i]) || !car_ref_in_band(y[i])) outside = 1'b1;
      end
      if (outside) begin
        fate = CarBinRejectedGuard;
        return;
      end

      // Edges, area and facing
      area2 = edge_setup(x, y, alpha, beta, gamma);
      if (area2 == 0) begin
        fate = CarBinCulledArea;
        return;
      end
      cw    = area2 > 0;
      front = token[3] ? !cw : cw;
      if ((token[2:1] == 2'd1 && front) || (token[2:1] == 2'd2 && !front)) begin
        fate = CarBinCulledFacing;
        return;
      end
      if (!cw) begin
        edge_flip(alpha, beta, gamma);
        area2 = -area2;
      end

      // Pixel box against the grid
      px0 = car_ref_min(x[0], car_ref_min(x[1], x[2])) >>> 8;
      px1 = car_ref_max(x[0], car_ref_max(x[1], x[2])) >>> 8;
      py0 = car_ref_min(y[0], car_ref_min(y[1], y[2])) >>> 8;
      py1 = car_ref_max(y[0], car_ref_max(y[1], y[2])) >>> 8;
      gx1 = longint'(cfg.x0) + cfg.w - 1;
      gy1 = longint'(cfg.y0) + cfg.h - 1;
      if (px1 < cfg.x0 || px0 > gx1 || py1 < cfg.y0 || py0 > gy1) begin
        fate = CarBinCulledGrid;
        return;
      end
      fate = CarBinKept;
      bx0  = int'((car_ref_max(px0, cfg.x0) - cfg.x0) / cfg.bw());
      bx1  = int'((car_ref_min(px1, gx1) - cfg.x0) / cfg.bw());
      by0  = int'((car_ref_max(py0, cfg.y0) - cfg.y0) / cfg.bh());
      by1  = int'((car_ref_min(py1, gy1) - cfg.y0) / cfg.bh());

      // Listed bins: no edge negative at all four corners of the uncut square
      listed.delete();
      for (int by = by0; by <= by1; by++) begin
        for (int bx = bx0; bx <= bx1; bx++) begin
          longint cx[2];
          longint cy[2];
          bit     keep = 1'b1;
          cx[0] = 256 * (longint'(cfg.x0) + longint'(bx) * cfg.bw());
          cx[1] = 256 * (longint'(cfg.x0) + longint'(bx + 1) * cfg.bw()) - 1;
          cy[0] = 256 * (longint'(cfg.y0) + longint'(by) * cfg.bh());
          cy[1] = 256 * (longint'(cfg.y0) + longint'(by + 1) * cfg.bh()) - 1;
          for (int i = 0; i < 3; i++) begin
            bit all_negative = 1'b1;
            for (int c = 0; c < 4; c++) if (edge_value(i, cx[c % 2], cy[c / 2]) >= 0) all_negative = 1'b0;
            if (all_negative) keep = 1'b0;
          end
          if (keep) listed.push_back(by * cfg.nx() + bx);
        end
      end
    endfunction
  endclass

  // ONE BIN'S LIST IN A PASS
  class car_bin_list;
    logic [63:0] entries[$];   // state and triangle entries, without links or the end entry
    int          last_state;   // token index of the last state entry
    int          chain[$];     // chunks as found in memory, head first
    int          fill;         // entries of the tail chunk, end entry included

    function int links();
      return (entries.size() - 1) / CarBinLinkSlot;
    endfunction

    // Entries written, of every kind
    function int written();
      return entries.size() + links() + 1;
    endfunction
  endclass

  // EXPECTED OUTPUT BEAT
  typedef struct {
    logic [255:0] data;
    logic         token;
    logic         last;
    int           bin;
    int           pass;
  } car_bin_beat_t;

  // ONE PASS
  class car_bin_pass;
    int           index;      // since reset, gives the bank
    int           bank;
    int           frame;
    int           number;     // within the frame
    bit           first;
    bit           last;
    bit           overflow;
    string        cause;      // what did not fit: record, token or pool
    bit           ended;
    car_bin_cfg   cfg;
    logic [255:0] rec_beats[$];   // three per record
    int unsigned  rec_prim[$];
    logic [255:0] tokens[$];
    car_bin_list  lists[int];
    int           records;
    int           cur_token;      // index of the current token
    int           chunks;         // continuation chunks so far
    int           alloc_bins[$];  // bin of each continuation chunk, in the order of need
    int unsigned  listed;

    // Replay outcome, from the image
    bit           replayed;
    int unsigned  rd_err;
    int unsigned  list_err;

    function int tokens_used();
      return tokens.size();
    endfunction

    function int chunk_top();
      return cfg.bin_count() + chunks;
    endfunction

    function int unsigned entries_written();
      int unsigned sum = 0;
      foreach (lists[b]) sum += lists[b].written();
      return sum;
    endfunction

    function longint bytes();
      return 96 * longint'(records) + 32 * longint'(tokens.size()) + 8 * longint'(entries_written());
    endfunction

    function longint rec_addr(int r);
      return cfg.rec_base[bank] + 128 * longint'(r);
    endfunction

    function longint tok_addr(int t);
      return cfg.tok_base[bank] + 32 * longint'(t);
    endfunction

    function longint entry_addr(int chunk, int slot);
      return cfg.pool_base[bank] + 512 * longint'(chunk) + 8 * longint'(slot);
    endfunction

    function void add_entry(int bin, logic [63:0] entry);
      if (!lists.exists(bin)) begin
        lists[bin] = new();
        lists[bin].last_state = -1;
      end
      lists[bin].entries.push_back(entry);
      if (lists[bin].entries.size() > 1 && (lists[bin].entries.size() - 1) % CarBinLinkSlot == 0) begin
        chunks++;
        alloc_bins.push_back(bin);
      end
    endfunction

    function void add_triangle(car_bin_tri prim);
      int r = records;
      records++;
      for (int k = 0; k < 3; k++) rec_beats.push_back(prim.beat[k]);
      rec_prim.push_back(prim.prim_id);
      foreach (prim.listed[i]) begin
        int bin = prim.listed[i];
        if (!lists.exists(bin) || lists[bin].last_state != cur_token) begin
          add_entry(bin, {CarBinKindState, 36'd0, 24'(cur_token)});
          lists[bin].last_state = cur_token;
        end
        add_entry(bin, {CarBinKindTri, 4'd0, 24'(r), 32'(prim.prim_id)});
        listed++;
      end
    endfunction

    // IMAGE
    // Writes the pass as the specification lays it out, continuation chunks numbered in the order
    // of need, into store, marking the pass's bytes. For the self-test.
    function void write_image(car_bin_mem_store store);
      car_bin_mem_pass mem_pass = store.passes[index];
      for (int r = 0; r < records; r++) begin
        for (int k = 0; k < 3; k++) begin
          for (int lane = 0; lane < 32; lane++) begin
            pass_byte(store, mem_pass, rec_addr(r) + 32 * k + lane, rec_beats[3*r+k][8*lane +: 8]);
          end
        end
      end
      foreach (tokens[t]) begin
        for (int lane = 0; lane < 32; lane++) pass_byte(store, mem_pass, tok_addr(t) + lane, tokens[t][8*lane +: 8]);
      end
      foreach (lists[b]) begin
        int chunk = b;
        int slot = 0;
        int cont[$];
        foreach (alloc_bins[i]) if (alloc_bins[i] == b) cont.push_back(cfg.bin_count() + i);
        for (int k = 0; k <= lists[b].entries.size(); k++) begin
          logic [63:0] entry = (k < lists[b].entries.size()) ? lists[b].entries[k] : CarBinEndEntry;
          if (slot == CarBinLinkSlot && k < lists[b].entries.size()) begin
            int target = cont.pop_front();
            pass_entry(store, mem_pass, entry_addr(chunk, slot), {CarBinKindLink, 40'd0, 20'(target)});
            chunk = target;
            slot  = 0;
          end
          pass_entry(store, mem_pass, entry_addr(chunk, slot), entry);
          slot++;
        end
      end
      store.check_complete(mem_pass);
    endfunction

    static function void pass_byte(car_bin_mem_store store, car_bin_mem_pass mem_pass, longint addr,
                                   logic [7:0] value);
      longint key = addr >>> 5;
      store.write_byte(addr, value);
      if (!mem_pass.mask.exists(key)) mem_pass.mask[key] = '0;
      mem_pass.mask[key][addr & 31] = 1'b1;
      mem_pass.bytes_written++;
    endfunction

    static function void pass_entry(car_bin_mem_store store, car_bin_mem_pass mem_pass, longint addr,
                                    logic [63:0] value);
      for (int b = 0; b < 8; b++) pass_byte(store, mem_pass, addr + b, value[8*b +: 8]);
    endfunction

    // Compares the bytes that the pass wrote with the expected records, tokens and lists, following
    // each list's links from its head. Fills each list's chain and tail fill for the replay.
    function int unsigned check_image(car_bin_mem_store store, ref string errors[$]);
      car_bin_mem_pass mem_pass;
      longint          found = 0;
      longint          written = 0;
      bit              used[int];
      int              n = cfg.bin_count();
      int              top = chunk_top();
      int unsigned     errors_before = errors.size();

      if (!store.passes.exists(index)) begin
        errors.push_back($sformatf("pass %0d: the memory never saw it", index));
        return 1;
      end
      mem_pass = store.passes[index];

      // Records and tokens
      for (int r = 0; r < records; r++) begin
        for (int offset = 0; offset < 128; offset++) begin
          longint addr = rec_addr(r) + offset;
          if (offset >= 96) begin
            if (mem_pass.byte_written(addr)) begin
              errors.push_back($sformatf("pass %0d record %0d: byte %0d written", index, r, offset));
              break;
            end
          end else if (!image_byte(store, mem_pass, addr, rec_beats[3*r+offset/32][8*(offset%32) +: 8], found)) begin
            errors.push_back($sformatf("pass %0d record %0d (primitive %0d): byte %0d is 0x%02h%s, expected 0x%02h",
                                       index, r, rec_prim[r], offset, store.read_byte(addr),
                                       mem_pass.byte_written(addr) ? "" : " (not written)",
                                       rec_beats[3*r+offset/32][8*(offset%32) +: 8]));
            break;
          end
        end
      end
      foreach (tokens[t]) begin
        for (int offset = 0; offset < 32; offset++) begin
          if (!image_byte(store, mem_pass, tok_addr(t) + offset, tokens[t][8*offset +: 8], found)) begin
            errors.push_back($sformatf("pass %0d token %0d: byte %0d is 0x%02h%s, expected 0x%02h", index, t,
                                       offset, store.read_byte(tok_addr(t) + offset),
                                       mem_pass.byte_written(tok_addr(t) + offset) ? "" : " (not written)",
                                       tokens[t][8*offset +: 8]));
            break;
          end
        end
      end

      // Lists, by their links
      foreach (lists[b]) begin
        car_bin_list list = lists[b];
        int          chunk = b;
        int          slot = 0;
        list.chain.delete();
        list.chain.push_back(b);
        for (int k = 0; k <= list.entries.size(); k++) begin
          logic [63:0] expected = (k < list.entries.size()) ? list.entries[k] : CarBinEndEntry;
          logic [63:0] seen;
          if (slot == CarBinLinkSlot && k < list.entries.size()) begin
            int target;
            seen   = store.read_entry(entry_addr(chunk, slot));
            target = int'(seen[19:0]);
            if (!image_entry(store, mem_pass, entry_addr(chunk, slot), seen, found) ||
                seen[63:60] != CarBinKindLink || seen[59:20] != 0) begin
              errors.push_back($sformatf("pass %0d bin %0d entry %0d: slot 63 of chunk %0d holds 0x%016h, expected a link",
                                         index, b, k, chunk, seen));
              break;
            end
            if (target < n || target >= top || target <= chunk || used.exists(target)) begin
              errors.push_back($sformatf("pass %0d bin %0d: link from chunk %0d to chunk %0d (heads %0d, top %0d%s)",
                                         index, b, chunk, target, n, top, used.exists(target) ? ", used twice" : ""));
              break;
            end
            used[target] = 1'b1;
            list.chain.push_back(target);
            chunk = target;
            slot  = 0;
          end
          seen = store.read_entry(entry_addr(chunk, slot));
          if (!image_entry(store, mem_pass, entry_addr(chunk, slot), expected, found)) begin
            errors.push_back($sformatf("pass %0d bin %0d entry %0d (chunk %0d slot %0d): 0x%016h%s, expected 0x%016h",
                                       index, b, k, chunk, slot, seen,
                                       mem_pass.byte_written(entry_addr(chunk, slot)) ? "" : " (not written)",
                                       expected));
            break;
          end
          slot++;
        end
        list.fill = slot;
      end
      if (used.size() != chunks) begin
        errors.push_back($sformatf("pass %0d: lists use %0d continuation chunks, expected %0d", index, used.size(), chunks));
      end

      // Nothing else written
      foreach (mem_pass.mask[key]) written += $countones(mem_pass.mask[key]);
      if (errors.size() == errors_before && written != found) begin
        errors.push_back($sformatf("pass %0d wrote %0d bytes, %0d of them expected", index, written, found));
      end
      return errors.size() - errors_before;
    endfunction

    // One expected byte: written in this pass and equal, unless its write was dropped by a fault
    static function bit image_byte(car_bin_mem_store store, car_bin_mem_pass mem_pass, longint addr,
                                   logic [7:0] expected, ref longint found);
      if (!mem_pass.byte_written(addr)) return 1'b0;
      found++;
      if (mem_pass.byte_dropped(addr)) return 1'b1;
      return store.read_byte(addr) === expected;
    endfunction

    static function bit image_entry(car_bin_mem_store store, car_bin_mem_pass mem_pass, longint addr,
                                    logic [63:0] expected, ref longint found);
      bit ok = 1'b1;
      for (int b = 0; b < 8; b++) if (!image_byte(store, mem_pass, addr + b, expected[8*b +: 8], found)) ok = 1'b0;
      return ok;
    endfunction

    // REPLAY
    function logic [255:0] bin_token(int bin, bit empty);
      logic [255:0] data = '0;
      int rx0, ry0, rx1, ry1;
      cfg.rect(bin, rx0, ry0, rx1, ry1);
      data          = bin_token_rect(data, rx0, ry0, rx1, ry1);
      data[8]       = first;
      data[9]       = last;
      data[10]      = empty;
      data[27:16]   = 12'(bin);
      data[111:96]  = 16'(frame);
      data[119:112] = 8'(number);
      return data;
    endfunction

    static function void push(ref car_bin_beat_t out[$], input logic [255:0] data, input bit token,
                              input bit last_beat, input int bin, input int pass_index);
      car_bin_beat_t beat;
      beat.data  = data;
      beat.token = token;
      beat.last  = last_beat;
      beat.bin   = bin;
      beat.pass  = pass_index;
      out.push_back(beat);
    endfunction

    // Output of the pass from the memory image as it now stands, with its faults. The lists'
    // chains and tail fills must come from check_image on the unplanted image.
    function void replay(car_bin_mem_store store, ref car_bin_beat_t out[$]);
      int n = cfg.bin_count();
      rd_err   = 0;
      list_err = 0;
      for (int bin = 0; bin < n; bin++) begin
        bit has_list = lists.exists(bin);
        push(out, bin_token(bin, !has_list), 1'b1, 1'b1, bin, index);
        if (has_list) replay_list(store, bin, out);
      end
      if (last) begin
        logic [255:0] data = '0;
        data[7]       = 1'b1;
        data[9]       = 1'b1;
        data[11]      = 1'b1;
        data[111:96]  = 16'(frame);
        data[119:112] = 8'(number);
        push(out, data, 1'b1, 1'b1, -1, index);
      end
      replayed = 1'b1;
    endfunction

    function void replay_list(car_bin_mem_store store, int bin, ref car_bin_beat_t out[$]);
      car_bin_list  list = lists[bin];
      int           n = cfg.bin_count();
      int           top = chunk_top();
      int           tail = list.chain[$];
      int           chunk = bin;
      int           slot = 0;
      logic [255:0] token = '0;
      bit           pending = 1'b0;
      bit           have_prev = 1'b0;
      int unsigned  prev_id = 0;
      forever begin
        longint      addr = entry_addr(chunk, slot);
        logic [63:0] entry;
        bit          is_tail = chunk == tail;

        // A faulted chunk beat counts only once the list gets to it, and it ends the list there. A
        // faulted beat past an earlier end of the list is read ahead and not counted.
        if (store.read_resp(addr & ~64'sd31) != 2'b00) begin
          rd_err++;
          return;
        end
        entry = store.read_entry(addr);
        if (is_tail && slot == list.fill - 1 && entry[63:60] != CarBinKindEnd) begin
          list_err++;
          return;
        end
        case (entry[63:60])
          CarBinKindEnd: return;
          CarBinKindTri: begin
            int          record = int'(entry[55:32]);
            int unsigned id = entry[31:0];
            int          faults = 0;
            if (slot == CarBinLinkSlot || record >= records) begin
              list_err++;
              return;
            end
            for (int k = 0; k < 3; k++) if (store.read_resp(rec_addr(record) + 32 * k) != 2'b00) faults++;
            if (faults != 0) begin
              rd_err++;
            end else begin
              if (pending || !have_prev || id != prev_id + 1) begin
                logic [255:0] data = token;
                data[63:32] = id;
                push(out, data, 1'b1, 1'b1, bin, index);
              end
              for (int k = 0; k < 3; k++) push(out, store.read_beat(rec_addr(record) + 32 * k), 1'b0, k == 2, bin, index);
              pending   = 1'b0;
              have_prev = 1'b1;
              prev_id   = id;
            end
          end
          CarBinKindState: begin
            int tok = int'(entry[23:0]);
            if (slot == CarBinLinkSlot || tok >= tokens.size()) begin
              list_err++;
              return;
            end
            if (store.read_resp(tok_addr(tok)) != 2'b00) begin
              rd_err++;
              return;
            end
            token    = store.read_beat(tok_addr(tok));
            token[7] = 1'b0;
            pending  = 1'b1;
          end
          CarBinKindLink: begin
            int target = int'(entry[19:0]);
            if (slot != CarBinLinkSlot || is_tail || target < n || target >= top || target <= chunk ||
                target > tail) begin
              list_err++;
              return;
            end
            chunk = target;
            slot  = -1;
          end
          default: begin
            list_err++;
            return;
          end
        endcase
        slot++;
      end
    endfunction
  endclass

  // TRANSACTION MODEL
  class car_bin_ref_model;
    // Counters and flags
    int unsigned cnt_tri_in;
    int unsigned cnt_listed;
    int unsigned cnt_culled;
    int unsigned cnt_rejected;
    int unsigned cnt_malformed;
    int unsigned cnt_entries;
    int unsigned cnt_chunks;
    int unsigned cnt_passes;
    int unsigned cnt_overflow;
    int unsigned cnt_frames;
    int unsigned cnt_wr_err;
    int unsigned cnt_rd_err;
    int unsigned cnt_list_err;
    int unsigned cnt_tokens;
    bit [6:0]    err;

    car_bin_cfg  committed;
    car_bin_cfg  frame_cfg;
    bit          frame_open;
    logic [255:0] cur_token;
    int unsigned prim_counter;
    int          frame;
    int          pass_in_frame;
    int          pass_count;
    car_bin_pass open;

    // Passes for the testbench, in order
    car_bin_pass opened[$];
    car_bin_pass ended[$];
    car_bin_pass all[$];

    // Parser
    int unsigned beats;
    bit          damaged;
    logic [255:0] vertex[3];

    car_bin_tri  last_tri;
    int          max_listed;      // most bins listed for one triangle
    int unsigned kept_unlisted;   // kept triangles listed in no bin
    int unsigned unfit;           // triangles that fit no pass, only under an inconsistent set
    int          verbosity;

    function new();
      committed = new();
      reset();
    endfunction

    function void reset();
      cnt_tri_in    = 0;
      cnt_listed    = 0;
      cnt_culled    = 0;
      cnt_rejected  = 0;
      cnt_malformed = 0;
      cnt_entries   = 0;
      cnt_chunks    = 0;
      cnt_passes    = 0;
      cnt_overflow  = 0;
      cnt_frames    = 0;
      cnt_wr_err    = 0;
      cnt_rd_err    = 0;
      cnt_list_err  = 0;
      cnt_tokens    = 0;
      err           = '0;
      committed     = new();
      frame_cfg     = null;
      frame_open    = 1'b0;
      cur_token     = '0;
      prim_counter  = 0;
      frame         = 0;
      pass_in_frame = 0;
      pass_count    = 0;
      open          = null;
      opened.delete();
      ended.delete();
      all.delete();
      beats         = 0;
      damaged       = 1'b0;
      last_tri      = null;
      max_listed    = 0;
      kept_unlisted = 0;
      unfit         = 0;
    endfunction

    // A commit copies the staging set; an inconsistent one sets the configuration flag
    function void commit(car_bin_cfg staged);
      committed = staged.copy();
      if (!committed.consistent()) err[CarBinErrConfig] = 1'b1;
    endfunction

    function void clear_err(bit [6:0] mask);
      err &= ~mask;
    endfunction

    // INPUT
    function void push_beat(logic [255:0] data, logic [1:0] user, bit last);
      if (!frame_open) begin
        frame_cfg  = committed.copy();
        frame_open = 1'b1;
      end
      if (user[1] || user[0]) begin
        if (beats > 0) begin
          end_damaged(beats);
          beats   = 0;
          damaged = 1'b1;
        end
        if (user[1]) frame_end();
        else take_token(data);
        return;
      end
      beats++;
      if (!damaged && beats <= 3) vertex[beats-1] = data;
      if (last) begin
        if (!damaged && beats == 3) triangle();
        else end_damaged(beats);
        beats   = 0;
        damaged = 1'b0;
      end else if (beats == 3) begin
        damaged = 1'b1;
      end
    endfunction

    function void end_damaged(int unsigned count);
      prim_counter += (count + 2) / 3;
      cnt_malformed++;
      err[CarBinErrMalformed] = 1'b1;
    endfunction

    function void need_pass();
      logic [255:0] token0 = cur_token;
      if (open != null) return;
      open        = new();
      open.index  = pass_count;
      open.bank   = pass_count % 2;
      open.frame  = frame;
      open.number = pass_in_frame;
      open.first  = pass_in_frame == 0;
      open.cfg    = frame_cfg;
      token0[7]   = 1'b0;
      open.tokens.push_back(token0);
      open.cur_token = 0;
      pass_count++;
      pass_in_frame++;
      opened.push_back(open);
      all.push_back(open);
    endfunction

    function void end_pass(bit overflow);
      open.overflow = overflow;
      open.last     = !overflow;
      open.ended    = 1'b1;
      cnt_passes++;
      if (overflow) cnt_overflow++;
      cnt_entries += open.entries_written();
      cnt_chunks  += open.chunks;
      cnt_listed  += open.listed;
      ended.push_back(open);
      open = null;
    endfunction

    function void take_token(logic [255:0] data);
      logic [255:0] stored = data;
      stored[7] = 1'b0;
      cnt_tokens++;
      prim_counter = data[63:32];
      need_pass();
      if (open.tokens.size() + 1 > open.cfg.tok_cap[open.bank]) begin
        open.cause = "token";
        end_pass(1'b1);
        need_pass();
      end
      open.cur_token = open.tokens.size();
      open.tokens.push_back(stored);
      cur_token = stored;
    endfunction

    function void frame_end();
      cnt_frames++;
      need_pass();
      end_pass(1'b0);
      frame         = (frame + 1) % 65536;
      pass_in_frame = 0;
      frame_open    = 1'b0;
    endfunction

    function void triangle();
      car_bin_tri prim = new();
      prim.beat    = vertex;
      prim.prim_id = prim_counter;
      prim_counter++;
      cnt_tri_in++;
      last_tri = prim;
      prim.process(cur_token[63:0], frame_cfg);
      case (prim.fate)
        CarBinRejectedInvalid: begin
          err[CarBinErrInvalid] = 1'b1;
          cnt_rejected++;
          return;
        end
        CarBinRejectedGuard: begin
          err[CarBinErrGuard] = 1'b1;
          cnt_rejected++;
          return;
        end
        CarBinCulledArea, CarBinCulledFacing, CarBinCulledGrid: begin
          cnt_culled++;
          return;
        end
        default: ;
      endcase
      need_pass();
      if (!fits(prim)) begin
        open.cause = longint'(open.records) + 1 > open.cfg.rec_cap[open.bank] ? "record" : "pool";
        end_pass(1'b1);
        need_pass();
        if (!fits(prim)) begin
          unfit++;
          $display("ERROR REF: triangle %0d does not fit an empty pass", prim.prim_id);
        end
      end
      open.add_triangle(prim);
      if (prim.listed.size() > max_listed) max_listed = prim.listed.size();
      if (prim.listed.size() == 0) kept_unlisted++;
      if (verbosity > 0) begin
        $display("REF pass %0d record %0d primitive %0d: %0d bins listed of %0d", open.index,
                 open.records - 1, prim.prim_id, prim.listed.size(), prim.box_bins());
      end
    endfunction

    function bit fits(car_bin_tri prim);
      int bank = open.bank;
      return longint'(open.records) + 1 <= open.cfg.rec_cap[bank] &&
             longint'(open.chunks) + prim.box_bins() <= open.cfg.pool_cap[bank] - open.cfg.bin_count();
    endfunction

    // REPLAY RESULT
    function void replay_pass(car_bin_pass pass, car_bin_mem_store store, ref car_bin_beat_t out[$]);
      pass.replay(store, out);
      cnt_rd_err   += pass.rd_err;
      cnt_list_err += pass.list_err;
      if (pass.rd_err != 0) err[CarBinErrRead] = 1'b1;
      if (pass.list_err != 0) err[CarBinErrList] = 1'b1;
    endfunction

    function void write_faults(int unsigned count);
      cnt_wr_err += count;
      if (count != 0) err[CarBinErrWrite] = 1'b1;
    endfunction
  endclass

endpackage
