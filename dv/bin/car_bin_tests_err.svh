// PORT RECORD
// Edges are counted here rather than taken from the monitor, so that no figure depends on the
// order in which the blocks of one edge run.
longint       edge_count;
longint       accepted_total;
longint       commit_edge = -1;
longint       last_w_edge = -1;
longint       last_b_edge = -1;
longint       w_middle_edge = -1;   // a W beat with more beats of its burst to come
longint       r_middle_edge = -1;
bit           hold_watch;           // count beats taken while the input must be held
int unsigned  held_accepts;
longint       accept_edges[$];
logic [1:0]   accept_users[$];
bit           accept_lasts[$];
longint       output_edges[$];
bit           output_frame_ends[$];
int           output_frames[$];
bit           flush_watch;          // first W beat after the frame end, for perf_flush
longint       flush_end_edge = -1;
longint       first_w_after = -1;

always @(posedge clk_i) begin
  edge_count++;
  if (rst_ni === 1'b1) begin
    if (s_axis_tvalid_i && s_axis_tready_o === 1'b1) begin
      accepted_total++;
      if (hold_watch) held_accepts++;
      accept_edges.push_back(edge_count);
      accept_users.push_back(s_axis_tuser_i);
      accept_lasts.push_back(s_axis_tlast_i);
    end
    if (psel_i && penable_i && pready_o === 1'b1 && pwrite_i && {paddr_i[11:2], 2'b00} == RegCommit &&
        pstrb_i[0] && pwdata_i[0]) begin
      commit_edge = edge_count;
    end
    if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i) begin
      output_edges.push_back(edge_count);
      output_frame_ends.push_back(m_axis_tuser_o[0] && m_axis_tdata_o[7] && m_axis_tdata_o[11]);
      output_frames.push_back(int'(m_axis_tdata_o[111:96]));
    end
    if (wvalid === 1'b1 && wready) begin
      last_w_edge = edge_count;
      if (wlast !== 1'b1) w_middle_edge = edge_count;
    end
    if (bvalid && bready === 1'b1) last_b_edge = edge_count;
    if (rvalid && rready === 1'b1 && !rlast) r_middle_edge = edge_count;
    if (flush_watch) begin
      if (flush_end_edge >= 0 && first_w_after < 0 && wvalid === 1'b1 && wready) first_w_after = edge_count;
      if (flush_end_edge < 0 && s_axis_tvalid_i && s_axis_tready_o === 1'b1 && s_axis_tuser_i[1]) begin
        flush_end_edge = edge_count;
      end
    end
  end
end

function automatic void forget_ports();
  accept_edges.delete();
  accept_users.delete();
  accept_lasts.delete();
  output_edges.delete();
  output_frame_ends.delete();
  output_frames.delete();
endfunction

// First beat accepted after an edge, or -1
function automatic longint accepted_after(longint after);
  foreach (accept_edges[i]) if (accept_edges[i] > after) return accept_edges[i];
  return -1;
endfunction

// SHARED STEPS
// Drain, compare every counter, ERR, STATUS and irq_o with the model, check that the segment set
// its flag, then clear ERR
task automatic checkpoint(string label, int flag = -1);
  $display("TB: checkpoint %s at cycle %0d", label, cycle);
  drain();
  check_registers();
  if (flag >= 0) goal(model.err[flag], {"error flag set by ", label});
  apb_write(RegErr, 32'h7f);
  check_reg(RegErr, {25'd0, model.err}, {"ERR cleared after ", label});
endtask

task automatic wait_front_idle(int limit = 200_000);
  int waited = 0;
  while (!front_idle() && waited < limit) begin
    @(posedge clk_i);
    waited++;
  end
  if (!front_idle()) bin_fail($sformatf("input queue not taken within %0d cycles", limit));
endtask

// Grid whose every bin is uncut, so that a bin's rectangle can hold a small triangle
function automatic car_bin_cfg whole_grid(int nx, int ny, int bw_code, int bh_code, longint rec_cap = 4096,
                                          longint tok_cap = 64, longint pool_extra = -1);
  return grid(rng.range(0, 3000), rng.range(0, 3000), nx * (16 << bw_code), ny * (16 << bh_code), bw_code,
              bh_code, rec_cap, tok_cap, pool_extra, rng.chance(30));
endfunction

// Triangle inside bin (bx, by) of cfg_now, size pixels across, one pixel in from the bin's edges
task automatic tri_in_bin(int bx, int by, int size);
  int left = gx0() + 256 * (bx * cfg_now.bw() + 1);
  int top = gy0() + 256 * (by * cfg_now.bh() + 1);
  int span = 256 * size;
  front.tri_sub(left, top, left + span, top + rng.range(0, 64), left + rng.range(0, 64), top + span);
endtask

// Triangle with every vertex beyond the grid's corners, listed in every bin
task automatic tri_over_grid();
  int width = gx1() - gx0();
  int height = gy1() - gy0();
  front.tri_sub(gx0() - 512 - rng.range(0, 2000), gy0() - 512 - rng.range(0, 2000),
                gx1() + width + 1024 + rng.range(0, 2000), gy0() - 512 - rng.range(0, 2000),
                gx0() - 512 - rng.range(0, 2000), gy1() + height + 1024 + rng.range(0, 2000));
endtask

// Triangles, tokens and a frame end of an ordinary frame
task automatic plain_frame(int triangles, int size = 100);
  front.token(draw_plain(rng.u32()));
  random_tris(triangles, size);
  front.frame_end();
endtask

// INPUT ERRORS
// Vertex beat with one field replaced
function automatic logic [255:0] vertex_with(int x, int y, int field, logic [31:0] value);
  logic [255:0] data = vertex_data(vtx_sub(x, y));
  data[32*field +: 32] = value;
  return data;
endfunction

task automatic tri_with_field(int field, logic [31:0] value);
  int x = rng.range(gx0(), gx1() - 1);
  int y = rng.range(gy0(), gy1() - 1);
  int pick = rng.range(0, 2);
  for (int v = 0; v < 3; v++) begin
    int vx = x + (v == 1 ? 3000 : 0);
    int vy = y + (v == 2 ? 3000 : 0);
    if (v == pick) front.raw(vertex_with(vx, vy, field, value), 2'b00, v == 2);
    else front.raw(vertex_data(vtx_sub(vx, vy)), 2'b00, v == 2);
  end
endtask

task automatic damaged_packet();
  int beats;
  case (rng.range(0, 4))
    0: begin
      beats = rng.range(1, 2);
      for (int b = 0; b < beats; b++) front.raw(vertex_data(vtx_sub(gx0() + 300 * b, gy0() + 700)), 2'b00, b == beats - 1);
    end
    1: begin
      beats = rng.range(4, 8);
      for (int b = 0; b < beats; b++) front.raw(vertex_data(vtx_sub(gx0() + 300 * b, gy0() + 700)), 2'b00, b == beats - 1);
    end
    2: begin
      for (int b = 0; b < rng.range(1, 3); b++) front.raw(vertex_data(vtx_sub(gx0() + 900 * b, gy0())), 2'b00, 1'b0);
      front.token(draw_plain(rng.u32()));
      for (int b = 0; b < rng.range(0, 3); b++) front.raw(vertex_data(vtx_sub(gx0(), gy0() + 900 * b)), 2'b00, 1'b0);
      front.raw(vertex_data(vtx_sub(gx0() + 5000, gy0())), 2'b00, 1'b1);
    end
    3: begin
      for (int b = 0; b < rng.range(1, 3); b++) front.raw(vertex_data(vtx_sub(gx0() + 900 * b, gy0())), 2'b00, 1'b0);
      front.frame_end();
      for (int b = 0; b < rng.range(0, 4); b++) front.raw(vertex_data(vtx_sub(gx0(), gy0() + 900 * b)), 2'b00, 1'b0);
      front.raw(vertex_data(vtx_sub(gx0() + 5000, gy0())), 2'b00, 1'b1);
    end
    default: begin
      // Three beats, tlast on the third missing, closed by a fourth
      for (int b = 0; b < 4; b++) front.raw(vertex_data(vtx_sub(gx0() + 400 * b, gy0() + 400)), 2'b00, b == 3);
    end
  endcase
endtask

task automatic invalid_tri();
  logic [31:0] value;
  int          field = rng.range(0, 7);
  case (rng.range(0, 6))
    0: value = 32'h7fc0_0000 | 32'(rng.range(0, 1000));   // NaN
    1: value = 32'h7f80_0000;                             // +Inf
    2: value = 32'hff80_0000;                             // -Inf
    3: value = 32'hffc0_0001;
    4: begin
      field = 3;
      value = rng.chance(50) ? 32'h0000_0000 : 32'h8000_0000 | 32'(rng.range(0, 32'h7f7f_ffff));
    end
    5: begin
      // Subnormal w, flushed to zero
      field = 3;
      value = 32'(rng.range(1, 32'h007f_ffff));
    end
    default: begin
      field = 3;
      value = 32'hbf80_0000;                              // -1.0
    end
  endcase
  tri_with_field(field, value);
endtask

// Snapped positions just inside and just outside the band, and far outside
task automatic guard_tri();
  int band_edge = (1 << 23) - 1;
  int corner = rng.range(0, 2);
  int xs[3];
  int ys[3];
  for (int v = 0; v < 3; v++) begin
    xs[v] = rng.range(gx0(), gx1() - 1) + (v == 1 ? 2000 : 0);
    ys[v] = rng.range(gy0(), gy1() - 1) + (v == 2 ? 2000 : 0);
  end
  case (rng.range(0, 5))
    0: xs[corner] = band_edge + 1;
    1: xs[corner] = -band_edge - 2;
    2: ys[corner] = band_edge + 1;
    3: ys[corner] = -band_edge - 2;
    4: xs[corner] = band_edge;
    default: ys[corner] = -band_edge - 1;
  endcase
  if (rng.chance(15)) begin
    // Far beyond the band, a real coordinate not representable in subpixels of an int
    car_tb_vtx_t far = vtx_sub(xs[0], ys[0]);
    far.x = rng.chance(50) ? 1.0e12 : -3.0e9;
    front.raw(vertex_data(far), 2'b00, 1'b0);
    front.raw(vertex_data(vtx_sub(xs[1], ys[1])), 2'b00, 1'b0);
    front.raw(vertex_data(vtx_sub(xs[2], ys[2])), 2'b00, 1'b1);
    front.triangles++;
  end else begin
    front.tri_sub(xs[0], ys[0], xs[1], ys[1], xs[2], ys[2]);
  end
endtask

// Kept triangles between the errors show the primitive IDs that the errors consumed
task automatic kept_tris(int count);
  for (int k = 0; k < count; k++) random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(2, 30));
endtask

task automatic test_err_input();
  car_tb_draw_t state;
  configure(random_grid(120));

  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(40); k++) begin
    damaged_packet();
    kept_tris(rng.range(0, 2));
  end
  front.frame_end();
  checkpoint("damaged packets", CarBinErrMalformed);

  for (int k = 0; k < scaled(40); k++) begin
    state = draw_plain(rng.u32());
    state.uv_sets = 2'(rng.range(0, 3));
    front.token(state);
    invalid_tri();
    kept_tris(rng.range(0, 2));
  end
  front.frame_end();
  checkpoint("invalid vertices", CarBinErrInvalid);

  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < scaled(40); k++) begin
    guard_tri();
    kept_tris(rng.range(0, 2));
  end
  front.frame_end();
  checkpoint("guard band", CarBinErrGuard);

  // Everything at once, primitive IDs through the 32-bit wrap
  state = draw_plain(32'hffff_fff0 + 32'(rng.range(0, 8)));
  front.token(state);
  for (int k = 0; k < scaled(60); k++) begin
    case (rng.range(0, 3))
      0: damaged_packet();
      1: invalid_tri();
      2: guard_tri();
      default: kept_tris(2);
    endcase
  end
  front.frame_end();
  checkpoint("mixed input errors");
endtask

// WRITE ERRORS
// Two frames per kind of write, one per bank, each kind with its faults on both banks
task automatic write_fault_frames(string kind, int frames);
  int unsigned count_before = mem.write_faults;
  for (int f = 0; f < frames; f++) begin
    case (kind)
      "record": begin
        front.token(draw_plain(rng.u32()));
        random_tris(scaled(20), 60);
      end
      "token": begin
        for (int t = 0; t < 3; t++) begin
          front.token(draw_plain(rng.u32()));
          random_tris(scaled(6), 60);
        end
      end
      "line": begin
        front.token(draw_plain(rng.u32()));
        for (int k = 0; k < 80; k++) begin
          if (k == 40) front.token(draw_plain(rng.u32()));
          tri_in_bin(0, 0, 6);
        end
        random_tris(scaled(10), 60);
      end
      default: begin
        // Bin 0 ends with its end entry alone in slot 8, the last bin with it in slot 63
        front.token(draw_plain(rng.u32()));
        for (int k = 0; k < 7; k++) tri_in_bin(0, 0, 5);
        for (int k = 0; k < 62; k++) tri_in_bin(cfg_now.nx() - 1, cfg_now.ny() - 1, 5);
      end
    endcase
    front.frame_end();
  end
  checkpoint({"write errors on ", kind}, CarBinErrWrite);
  goal(mem.write_faults > count_before, {"write errors on ", kind});
  mem.store.faults.delete();
endtask

task automatic test_err_write();
  car_bin_cfg cfg = whole_grid(rng.range(2, 8), rng.range(2, 8), rng.range(0, 2), rng.range(0, 2));
  longint     last_bin;
  configure(cfg);
  last_bin = cfg.bin_count() - 1;

  for (int k = 0; k < 2; k++) begin
    mem.store.add_fault(cfg.rec_base[k] + 128 * (1 + k), cfg.rec_base[k] + 128 * (2 + k), 1'b1, 2'b10, k == 1);
    mem.store.add_fault(cfg.rec_base[k] + 128 * 5 + 64, cfg.rec_base[k] + 128 * 5 + 96, 1'b1, 2'b11);
  end
  write_fault_frames("record", 2);

  // Token 2's write is dropped, so memory keeps an older token there, one with bit 7 set
  for (int k = 0; k < 2; k++) begin
    logic [255:0] stale = rng.bits256();
    stale[7] = 1'b1;
    for (int b = 0; b < 32; b++) mem.store.write_byte(cfg.tok_base[k] + 64 + b, stale[8*b +: 8]);
    mem.store.add_fault(cfg.tok_base[k], cfg.tok_base[k] + 32, 1'b1, k == 0 ? 2'b10 : 2'b11);
    mem.store.add_fault(cfg.tok_base[k] + 64, cfg.tok_base[k] + 96, 1'b1, 2'b10, 1'b1);
  end
  write_fault_frames("token", 2);

  // A line of bin 0's head that holds neither its first state entry nor its link, and the first
  // line of the pass's first continuation chunk, which only bin 0 needs
  for (int k = 0; k < 2; k++) begin
    mem.store.add_fault(cfg.pool_base[k] + 64 * 3, cfg.pool_base[k] + 64 * 4, 1'b1, 2'b10, k == 1);
    mem.store.add_fault(cfg.pool_base[k] + 512 * cfg.bin_count(), cfg.pool_base[k] + 512 * cfg.bin_count() + 64,
                        1'b1, 2'b11);
  end
  write_fault_frames("line", 2);

  for (int k = 0; k < 2; k++) begin
    mem.store.add_fault(cfg.pool_base[k] + 64, cfg.pool_base[k] + 128, 1'b1, 2'b10, k == 1);
    mem.store.add_fault(cfg.pool_base[k] + 512 * last_bin + 448, cfg.pool_base[k] + 512 * last_bin + 512, 1'b1,
                        2'b11, k == 0);
  end
  write_fault_frames("end entry", 2);

  // Frames without faults afterwards run clean
  plain_frame(scaled(20));
endtask

// READ ERRORS AND PLANTED CORRUPTION
// The hook runs between the image check of a pass and the computation of its expected output.
string      hook_kind;
int         hook_done;
int         hook_missed;

// Listed bins of a pass whose lists reach at least chunks chunks
function automatic void bins_with_chain(car_bin_pass pass, int chunks, ref int bin_set[$]);
  bin_set.delete();
  foreach (pass.lists[b]) if (pass.lists[b].chain.size() >= chunks) bin_set.push_back(b);
endfunction

function automatic int pick(ref int items[$]);
  return items[rng.range(0, items.size() - 1)];
endfunction

// Beats of the read of chunk ci of a list
function automatic int chunk_read_beats(car_bin_list list, int ci);
  return ci == list.chain.size() - 1 ? (list.fill + 3) / 4 : 16;
endfunction

function automatic void fault_beat(longint addr);
  mem.store.add_fault(addr, addr + 32, 1'b0, rng.chance(50) ? 2'b10 : 2'b11);
endfunction

function automatic void read_fault_hook(car_bin_pass pass);
  int bin_set[$];
  case (hook_kind)
    "chunk": begin
      bins_with_chain(pass, 1, bin_set);
      if (bin_set.size() > 0) begin
        car_bin_list list = pass.lists[pick(bin_set)];
        fault_beat(pass.entry_addr(list.chain[0], 4 * rng.range(0, chunk_read_beats(list, 0) - 1)));
        hook_done++;
      end
      bins_with_chain(pass, 2, bin_set);
      if (bin_set.size() > 0) begin
        car_bin_list list = pass.lists[pick(bin_set)];
        int          ci = rng.range(1, list.chain.size() - 1);
        int          beats = chunk_read_beats(list, ci);
        fault_beat(pass.entry_addr(list.chain[ci], 0));
        if (beats > 1) fault_beat(pass.entry_addr(list.chain[ci], 4 * rng.range(1, beats - 1)));
        hook_done++;
      end else begin
        hook_missed++;
      end
    end
    "record": begin
      if (pass.records >= 2) begin
        int first = rng.range(0, pass.records - 1);
        int second = (first + 1 + rng.range(0, pass.records - 2)) % pass.records;
        fault_beat(pass.rec_addr(first) + 32 * rng.range(0, 2));
        fault_beat(pass.rec_addr(second));
        fault_beat(pass.rec_addr(second) + 64);
        hook_done++;
      end else begin
        hook_missed++;
      end
    end
    "token cut", "end cut", "check cut": begin
      if (cut_after_entry(pass)) hook_done++;
      else hook_missed++;
    end
    default: begin
      if (pass.tokens_used() >= 2) begin
        fault_beat(pass.tok_addr(rng.range(1, pass.tokens_used() - 1)));
        if (rng.chance(50)) fault_beat(pass.tok_addr(0));
        hook_done++;
      end else begin
        hook_missed++;
      end
    end
  endcase
endfunction

// A list ends at one of its entries and a later beat of the same chunk read answers with an error:
// the entry's token read fails, or the entry becomes an end entry or one of unknown kind. Entry k
// of a list lies in its chunk k / 63 at slot k % 63.
function automatic bit cut_after_entry(car_bin_pass pass);
  int          bin_of[$];
  int          entry_of[$];
  int          choice;
  int          bin;
  int          k;
  int          ci;
  int          slot;
  int          beats;
  car_bin_list list;
  logic [63:0] entry;
  foreach (pass.lists[b]) begin
    foreach (pass.lists[b].entries[e]) begin
      int entry_beats = chunk_read_beats(pass.lists[b], e / CarBinLinkSlot);
      if ((e % CarBinLinkSlot) / 4 >= entry_beats - 1) continue;
      if (hook_kind == "token cut" && pass.lists[b].entries[e][63:60] != CarBinKindState) continue;
      bin_of.push_back(b);
      entry_of.push_back(e);
    end
  end
  if (bin_of.size() == 0) return 1'b0;
  choice = rng.range(0, bin_of.size() - 1);
  bin    = bin_of[choice];
  k      = entry_of[choice];
  list   = pass.lists[bin];
  entry  = list.entries[k];
  ci     = k / CarBinLinkSlot;
  slot   = k % CarBinLinkSlot;
  beats  = chunk_read_beats(list, ci);
  case (hook_kind)
    "token cut": fault_beat(pass.tok_addr(int'(entry[23:0])));
    "end cut":   plant_entry(pass, list.chain[ci], slot, CarBinEndEntry);
    default:     plant_entry(pass, list.chain[ci], slot, {rng.chance(30) ? 4'd0 : 4'(rng.range(5, 15)), 60'(rng.next())});
  endcase
  fault_beat(pass.entry_addr(list.chain[ci], 4 * rng.range(slot / 4 + 1, beats - 1)));
  $display("TB: pass %0d bin %0d: %s at entry %0d (chunk %0d slot %0d), faulted beat later in its %0d-beat read",
           pass.index, bin, hook_kind, k, list.chain[ci], slot, beats);
  return 1'b1;
endfunction

// One planted corruption of the kind named by hook_kind into a list that can hold it
function automatic void corrupt_hook(car_bin_pass pass);
  int          bin_set[$];
  int          n = pass.cfg.bin_count();
  int          top = pass.chunk_top();
  int          bin;
  int          ci;
  int          slot;
  car_bin_list list;
  bins_with_chain(pass, (hook_kind == "outside pool" || hook_kind == "link back" || hook_kind == "past tail" ||
                        hook_kind == "entry for link") ? 2 : 1, bin_set);
  if (bin_set.size() == 0) begin
    hook_missed++;
    return;
  end
  bin  = pick(bin_set);
  list = pass.lists[bin];
  ci   = rng.range(0, list.chain.size() - 1);
  slot = rng.range(0, ci == list.chain.size() - 1 ? list.fill - 2 : 62);
  if (slot < 0) slot = 0;
  case (hook_kind)
    "outside pool": begin
      longint target = pass.cfg.pool_cap[pass.bank] + rng.range(0, 50);
      if (target > 20'hfffff) target = 20'hfffff;
      ci = rng.range(0, list.chain.size() - 2);
      plant_entry(pass, list.chain[ci], CarBinLinkSlot, {CarBinKindLink, 40'd0, 20'(target)});
    end
    "record index": begin
      int record = rng.chance(20) ? 24'hff_ffff : pass.records + rng.range(0, 2);
      plant_entry(pass, list.chain[ci], slot, {CarBinKindTri, 4'd0, 24'(record), rng.u32()});
    end
    "token index": begin
      int token = rng.chance(20) ? 24'hff_ffff : pass.tokens_used() + rng.range(0, 2);
      plant_entry(pass, list.chain[ci], slot, {CarBinKindState, 36'd0, 24'(token)});
    end
    "unknown kind": begin
      logic [3:0] kind = rng.chance(30) ? 4'd0 : 4'(rng.range(5, 15));
      plant_entry(pass, list.chain[ci], slot, {kind, 60'(rng.next())});
    end
    "link back": begin
      int target;
      ci = list.chain.size() - 2;
      target = ci == 0 ? rng.range(0, list.chain[0]) : rng.range(n, list.chain[ci]);
      plant_entry(pass, list.chain[ci], CarBinLinkSlot, {CarBinKindLink, 40'd0, 20'(target)});
    end
    "past tail": begin
      // Prefer a list whose tail is not the pass's last chunk, so that the target lies below C_top
      foreach (bin_set[i]) if (pass.lists[bin_set[i]].chain[$] + 1 < top) bin = bin_set[i];
      list = pass.lists[bin];
      ci   = rng.range(0, list.chain.size() - 2);
      plant_entry(pass, list.chain[ci], CarBinLinkSlot,
                  {CarBinKindLink, 40'd0, 20'(list.chain[$] + 1 < top ? rng.range(list.chain[$] + 1, top - 1)
                                                                      : list.chain[$] + 1)});
    end
    "no end": begin
      // The end entry becomes a valid entry of the list
      logic [63:0] entry = list.entries[0];
      if (list.entries.size() >= 2) entry = list.entries[rng.range(1, list.entries.size() - 1)];
      plant_entry(pass, list.chain[$], list.fill - 1, entry);
    end
    "link in slot": begin
      int target = ci + 1 < list.chain.size() ? list.chain[ci + 1] : n;
      plant_entry(pass, list.chain[ci], slot, {CarBinKindLink, 40'd0, 20'(target)});
    end
    default: begin
      // "entry for link": a valid triangle entry where the link belongs
      ci = rng.range(0, list.chain.size() - 2);
      plant_entry(pass, list.chain[ci], CarBinLinkSlot, list.entries[list.entries.size() - 1]);
    end
  endcase
  hook_done++;
endfunction

bit hook_read;
bit hook_corrupt;

// The read order that the testbench expects of an intact pass no longer holds once the memory
// differs from what the pass wrote: a list can end early, and the replay may have read ahead.
function automatic void forget_read_order(car_bin_pass pass);
  car_bin_mem_pass mem_pass = mem.store.passes[pass.index];
  mem_pass.chunk_seq.delete();
  mem_pass.data_seq.delete();
  mem_pass.link_from.delete();
  foreach (ordered_passes[i]) begin
    if (ordered_passes[i] == pass.index) begin
      ordered_passes.delete(i);
      break;
    end
  end
endfunction

function automatic void pass_hook(car_bin_pass pass);
  if (hook_read) read_fault_hook(pass);
  if (hook_corrupt) corrupt_hook(pass);
  if (hook_read || hook_corrupt || mem.store.passes[pass.index].dropped.size() != 0) forget_read_order(pass);
endfunction

// Two long lists that take continuation chunks in turn, other triangles around them
task automatic list_frame(int triangles);
  int nx = cfg_now.nx();
  front.token(draw_plain(rng.u32()));
  for (int k = 0; k < triangles; k++) begin
    if (k == triangles / 2) front.token(draw_plain(rng.u32()));
    tri_in_bin(k % 2 == 0 ? 0 : nx - 1, 0, 4);
    if (rng.chance(15)) random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(2, 60));
  end
  front.frame_end();
endtask

task automatic test_err_read();
  string kinds[3] = '{"chunk", "record", "token"};
  configure(whole_grid(rng.range(2, 8), rng.range(1, 6), rng.range(0, 2), rng.range(0, 2)));
  hook_read = 1'b1;
  foreach (kinds[i]) begin
    int unsigned count_before = model.cnt_rd_err;
    hook_kind = kinds[i];
    for (int f = 0; f < 2; f++) list_frame(scaled(160));
    checkpoint({"read errors on ", kinds[i]}, CarBinErrRead);
    goal(model.cnt_rd_err > count_before, {"read errors on ", kinds[i]});
    mem.store.faults.delete();
  end
  hook_read = 1'b0;
  list_frame(scaled(100));
endtask

// A faulted chunk beat past the point where its list already ended is read ahead and not counted.
// +CUT=token, end or check runs one of the three ways to end the list.
task automatic test_err_read_cut();
  string kinds[3] = '{"token", "end", "check"};
  int    flags[3] = '{CarBinErrRead, -1, CarBinErrList};
  string only = "";
  void'($value$plusargs("CUT=%s", only));
  configure(whole_grid(rng.range(2, 8), rng.range(1, 6), rng.range(0, 2), rng.range(0, 2)));
  hook_read = 1'b1;
  foreach (kinds[i]) begin
    int unsigned done_before = hook_done;
    if (only != "" && only != kinds[i]) continue;
    hook_kind = {kinds[i], " cut"};
    for (int f = 0; f < 2; f++) list_frame(scaled(160));
    checkpoint({"a list cut short at ", kinds[i], " before a faulted beat"}, flags[i]);
    goal(hook_done >= done_before + 2, {"two passes with a list cut short at ", kinds[i]});
    mem.store.faults.delete();
  end
  hook_read = 1'b0;
  list_frame(scaled(100));
endtask

task automatic test_err_corrupt();
  string kinds[9] = '{"outside pool", "record index", "token index", "unknown kind", "link back", "past tail",
                      "no end", "link in slot", "entry for link"};
  configure(whole_grid(rng.range(2, 8), rng.range(1, 6), rng.range(0, 2), rng.range(0, 2)));
  hook_corrupt = 1'b1;
  foreach (kinds[i]) begin
    int unsigned count_before = model.cnt_list_err;
    hook_kind = kinds[i];
    for (int f = 0; f < 2; f++) list_frame(scaled(280));
    checkpoint({"planted ", kinds[i]}, CarBinErrList);
    goal(model.cnt_list_err >= count_before + 2, {"list errors from ", kinds[i]});
  end
  hook_corrupt = 1'b0;
  list_frame(scaled(100));
endtask

// CONFIGURATION ERRORS
// A consistent set changed in one rule
function automatic car_bin_cfg broken_cfg(string rule);
  car_bin_cfg cfg = random_grid(200);
  int         k = rng.range(0, 1);
  case (rule)
    "overlap": begin
      case (rng.range(0, 2))
        0: cfg.tok_base[1 - k] = cfg.rec_base[k] + 128 * (cfg.rec_cap[k] - 1);
        1: cfg.pool_base[k] = cfg.pool_base[1 - k] + 512 * rng.range(0, 3);
        default: cfg.rec_base[k] = (cfg.tok_base[k] + 32 * (cfg.tok_cap[k] - 1)) / 128 * 128;
      endcase
    end
    "record base": cfg.rec_base[k] += 32 * rng.range(1, 3);
    "token base": cfg.tok_base[k] += rng.range(1, 31);
    "pool base": cfg.pool_base[k] += 32 * rng.range(1, 15);
    "bins": begin
      cfg.bw_code = 0;
      cfg.bh_code = 0;
      cfg.w = 16 * rng.range(65, 128) - rng.range(0, 15);
      cfg.h = 16 * 64;
      layout(cfg, 64, 8, 2 * cfg.bin_count() + 64);
    end
    "pool": cfg.pool_cap[k] = 2 * cfg.bin_count() - rng.range(1, 3);
    "zero grid": begin
      if (rng.chance(50)) cfg.w = 0;
      else cfg.h = 0;
    end
    "bin size": begin
      if (rng.chance(50)) cfg.bw_code = rng.range(5, 7);
      else cfg.bh_code = rng.range(5, 7);
    end
    "grid size": begin
      if (rng.chance(50)) cfg.w = 16385 + rng.range(0, 100);
      else cfg.h = 16385 + rng.range(0, 100);
    end
    "capacity": begin
      if (rng.chance(50)) cfg.rec_cap[k] = 0;
      else cfg.tok_cap[k] = rng.range(0, 1);
    end
    default: begin
      // "top": a region that ends above 2^40
      cfg.pool_base[k] = (64'sd1 <<< 40) - 512 * (cfg.pool_cap[k] - rng.range(1, 4));
    end
  endcase
  if (cfg.consistent()) bin_fail($sformatf("configuration broken by rule %s is still consistent", rule));
  return cfg;
endfunction

// The first beat of the next frame waits under an inconsistent set, and is taken within 8 cycles
// of the commit of a consistent one
task automatic held_then_released(string rule, int wait_cycles_held, car_bin_cfg good);
  longint accept;
  wait_cycles(wait_cycles_held);
  if (held_accepts != 0) bin_fail($sformatf("%s: %0d input beats taken under an inconsistent configuration", rule,
                                            held_accepts));
  check_reg(RegStatus, 32'h2, {"STATUS under an inconsistent configuration, ", rule});
  apb_write(RegErr, 32'h40);
  check_reg(RegErr, {25'd0, model.err}, {"ERR after clearing the configuration flag, ", rule});
  check_reg(RegStatus, 32'h2, {"STATUS after clearing the configuration flag, ", rule});
  if (held_accepts != 0) bin_fail($sformatf("%s: input beats taken after the flag was cleared", rule));
  hold_watch = 1'b0;
  configure(good);
  accept = accepted_after(commit_edge);
  while (accept < 0 && edge_count < commit_edge + 50) begin
    @(posedge clk_i);
    accept = accepted_after(commit_edge);
  end
  if (accept < 0 || accept > commit_edge + 8) begin
    bin_fail($sformatf("%s: first beat after the consistent commit at edge %0d taken at edge %0d", rule, commit_edge,
                       accept));
  end
endtask

task automatic test_err_config();
  string rules[11] = '{"overlap", "record base", "token base", "pool base", "bins", "pool", "zero grid", "bin size",
                       "grid size", "capacity", "top"};
  car_bin_cfg good;
  drv_mode = 0;
  configure(random_grid(200));
  plain_frame(scaled(10));
  checkpoint("first frame");
  foreach (rules[i]) begin
    car_bin_cfg good = random_grid(200);
    car_bin_cfg bad = broken_cfg(rules[i]);
    write_cfg(bad);
    wait_cycles(10);
    check_reg(RegErr, {25'd0, model.err}, {"ERR after an inconsistent commit, ", rules[i]});
    goal(model.err[CarBinErrConfig], {"configuration flag from ", rules[i]});
    held_accepts = 0;
    hold_watch   = 1'b1;
    forget_ports();
    cfg_now = good;
    plain_frame(scaled(15));
    held_then_released(rules[i], rng.range(50, 400), good);
    checkpoint(rules[i]);
  end

  // An inconsistent commit in the middle of a frame: that frame ends under its own copy
  configure(random_grid(200));
  good = random_grid(200);
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(20), 80);
  wait_front_idle();
  write_cfg(broken_cfg(rules[rng.range(0, 10)]));
  random_tris(scaled(20), 80);
  front.frame_end();
  wait_front_idle();
  drain();
  held_accepts = 0;
  hold_watch   = 1'b1;
  forget_ports();
  cfg_now = good;
  plain_frame(scaled(15));
  held_then_released("commit during a frame", rng.range(50, 400), good);
  checkpoint("commit during a frame");
endtask

// COMMITS DURING THE CHECK
// The APB host leaves an idle cycle between accesses, so runs of writes with fewer idle cycles
// between them are driven here. The edges of the last commits are kept for the checks.
longint commit_edges[$];
longint commit_seen = -1;

always @(negedge clk_i) begin
  if (commit_edge != commit_seen) begin
    commit_seen = commit_edge;
    if (commit_edge >= 0) commit_edges.push_back(commit_edge);
  end
end

task automatic apb_write_run(logic [11:0] addrs[$], logic [31:0] values[$], int gap);
  while (apb_busy) @(posedge clk_i);
  apb_busy = 1'b1;
  @(posedge clk_i);
  foreach (addrs[k]) begin
    psel_i    <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i  <= 1'b1;
    paddr_i   <= addrs[k] | 12'(rng.range(0, 3));
    pwdata_i  <= values[k];
    pstrb_i   <= 4'hf;
    pprot_i   <= 3'(rng.range(0, 7));
    @(posedge clk_i);
    penable_i <= 1'b1;
    @(negedge clk_i);
    if (pready_o !== 1'b1) bin_fail($sformatf("write run: wait state on access %0d", k));
    @(posedge clk_i);
    if (k == addrs.size() - 1 || gap > 0) begin
      psel_i    <= 1'b0;
      penable_i <= 1'b0;
      pwrite_i  <= 1'b0;
      if (k < addrs.size() - 1) repeat (gap) @(posedge clk_i);
    end
  end
  #0.1;
  apb_busy = 1'b0;
  repeat (2) @(negedge clk_i);
endtask

task automatic commit_run(int count, int gap);
  logic [11:0] addrs[$];
  logic [31:0] values[$];
  repeat (count) begin
    addrs.push_back(RegCommit);
    values.push_back(32'h1);
  end
  apb_write_run(addrs, values, gap);
endtask

// The beat that waits for the configuration is taken after the first commit of the run and at
// most 8 cycles after the last
task automatic released_after_run(string label);
  longint first_accept = -1;
  longint limit;
  if (commit_edges.size() == 0) begin
    bin_fail({label, ": no commit seen"});
    return;
  end
  limit = commit_edges[$] + 8;
  while (accept_edges.size() == 0 && edge_count <= commit_edges[$] + 50) @(posedge clk_i);
  if (accept_edges.size() > 0) first_accept = accept_edges[0];
  $display("TB: %s: commits at edges %0d to %0d, first beat taken at edge %0d", label, commit_edges[0],
           commit_edges[$], first_accept);
  if (first_accept <= commit_edges[0] || first_accept > limit) begin
    bin_fail($sformatf("%s: commits at edges %0d to %0d, first beat taken at edge %0d", label, commit_edges[0],
                       commit_edges[$], first_accept));
  end
endtask

task automatic test_commit_checking();
  string rules[11] = '{"overlap", "record base", "token base", "pool base", "bins", "pool", "zero grid", "bin size",
                       "grid size", "capacity", "top"};
  int    gaps[6] = '{0, 0, 0, 1, 2, 0};
  int    counts[6] = '{2, 3, 4, 2, 2, 2};
  drv_mode = 0;
  configure(random_grid(200));
  plain_frame(scaled(10));
  checkpoint("first frame");
  foreach (gaps[i]) begin
    string      label = $sformatf("%0d commits %0d idle cycles apart", counts[i], gaps[i]);
    car_bin_cfg good = random_grid(200);
    car_bin_cfg bad = broken_cfg(rules[rng.range(0, 10)]);

    // Inconsistent set: flag set, the next frame held
    write_cfg(bad, 1'b0);
    commit_edges.delete();
    commit_run(counts[i], gaps[i]);
    goal(commit_edges.size() == counts[i], {label, ", every commit seen"});
    wait_cycles(10);
    check_reg(RegErr, {25'd0, model.err}, {"ERR after ", label, " of an inconsistent set"});
    goal(model.err[CarBinErrConfig], {"configuration flag from ", label});
    check_reg(RegStatus, 32'h2, {"STATUS after ", label, " of an inconsistent set"});
    apb_write(RegErr, 32'h40);
    held_accepts = 0;
    hold_watch   = 1'b1;
    forget_ports();
    cfg_now = good;
    plain_frame(scaled(15));
    wait_cycles(rng.range(20, 200));
    if (held_accepts != 0) bin_fail($sformatf("%s: %0d beats taken under an inconsistent set", label, held_accepts));
    hold_watch = 1'b0;

    // Consistent set while the beat waits; a staged write after the commit stays staged
    write_cfg(good, 1'b0);
    commit_edges.delete();
    if (i == $size(gaps) - 1) begin
      logic [11:0] addrs[$] = '{RegCommit, RegGridSize};
      logic [31:0] values[$] = '{32'h1, 32'h0};
      label = "a commit and an empty grid staged in the next cycles";
      apb_write_run(addrs, values, 0);
    end else begin
      commit_run(counts[i], gaps[i]);
    end
    released_after_run(label);
    checkpoint(label);
  end
  write_cfg(random_grid(200));
  plain_frame(scaled(10));
endtask

// RESET IN EVERY BANK STATE
// The APB access that straddles the release completes in cycle 2 exactly, whether its access phase
// is in cycle 1 (one wait state) or in cycle 2. The input is held until a consistent commit.
task automatic reset_exact(int hold);
  bit          early = rng.chance(50);
  longint      accept;
  logic [31:0] status;
  while (apb_busy) @(posedge clk_i);
  apb_busy = 1'b1;
  front.beats.delete();
  #0.4;
  rst_ni = 1'b0;
  repeat (hold) @(posedge clk_i);
  if (early) begin
    psel_i    <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i  <= 1'b0;
    paddr_i   <= RegId | 12'(rng.range(0, 3));
    pstrb_i   <= 4'h0;
  end
  @(posedge clk_i);
  rst_ni    <= 1'b1;
  psel_i    <= 1'b1;
  penable_i <= early;
  pwrite_i  <= 1'b0;
  paddr_i   <= RegId | 12'(rng.range(0, 3));
  pstrb_i   <= 4'h0;
  @(negedge clk_i);
  if (early && pready_o !== 1'b0) bin_fail("reset: APB access phase in cycle 1 completed without a wait state");
  @(posedge clk_i);
  penable_i <= 1'b1;
  @(negedge clk_i);
  if (pready_o !== 1'b1) bin_fail($sformatf("reset: APB access (access phase in cycle %0d) not complete in cycle 2",
                                            early ? 1 : 2));
  if (pready_o === 1'b1 && prdata_o !== IdValue) bin_fail($sformatf("reset: ID reads 0x%08h in cycle 2", prdata_o));
  @(posedge clk_i);
  psel_i    <= 1'b0;
  penable_i <= 1'b0;
  #0.1;
  apb_busy = 1'b0;

  // The input waits for a consistent commit
  check_reg(RegStatus, 32'h2, "STATUS after reset");
  drv_mode     = 0;
  held_accepts = 0;
  hold_watch   = 1'b1;
  forget_ports();
  front.token(draw_plain(rng.u32()));
  wait_cycles(rng.range(5, 60));
  hold_watch = 1'b0;
  if (held_accepts != 0) bin_fail($sformatf("reset: %0d input beats taken before any commit", held_accepts));
  configure(random_grid(300));
  accept = accepted_after(commit_edge);
  while (accept < 0 && edge_count < commit_edge + 50) begin
    @(posedge clk_i);
    accept = accepted_after(commit_edge);
  end
  if (accept < 0 || accept > commit_edge + 8) begin
    bin_fail($sformatf("reset: first beat after the commit at edge %0d taken at edge %0d", commit_edge, accept));
  end
  apb_read(RegStatus, status);
  if (status[1] !== 1'b0) bin_fail($sformatf("reset: STATUS 0x%08h after a consistent commit", status));
endtask

// Bank state of either bank, polled through STATUS until seen
task automatic wait_bank_state(int state, string label, output bit seen);
  logic [31:0] status;
  longint      start = edge_count;
  seen = 1'b0;
  while (!seen && edge_count - start < 40_000) begin
    apb_read(RegStatus, status);
    if (state == 0) seen = (status[6:4] == 0) != (status[10:8] == 0);
    else seen = status[6:4] == 3'(state) || status[10:8] == 3'(state);
  end
  if (!seen) bin_fail($sformatf("reset test: bank state %0d (%s) never seen in STATUS", state, label));
  else $display("TB: reset in bank state %s, STATUS 0x%08h", label, status);
endtask

task automatic traffic_for(string target);
  case (target)
    "flushing": begin
      configure(grid(rng.range(0, 100), rng.range(0, 100), 1024, 1024, 0, 0, 64, 8, 300));
      front.token(draw_plain(rng.u32()));
      tri_over_grid();
      front.frame_end();
    end
    "ready", "replaying": begin
      sink_mode      = 1;
      sink_ready_pct = 0;
      configure(random_grid(200));
      for (int f = 0; f < 2; f++) plain_frame(30);
    end
    "draining": begin
      mem.fixed_latency = 800;
      mem.mode          = 0;
      configure(random_grid(100));
      plain_frame(30);
    end
    "binning": begin
      drv_mode    = 1;
      drv_gap_pct = 70;
      configure(random_grid(200));
      front.token(draw_plain(rng.u32()));
      random_tris(300, 80);
    end
    default: begin
      mem.mode = 1;
      configure(random_grid(300, 12));
      for (int f = 0; f < 3; f++) plain_frame(40);
    end
  endcase
endtask

task automatic quiet_settings();
  sink_mode         = 0;
  sink_ready_pct    = 60;
  drv_mode          = 0;
  drv_gap_pct       = 30;
  mem.mode          = 0;
  mem.fixed_latency = 2;
endtask

task automatic test_reset_states();
  string targets[8] = '{"free", "binning", "flushing", "draining", "ready", "replaying", "write burst",
                        "read burst"};
  int    states[6] = '{0, 1, 2, 3, 4, 5};
  configure(random_grid(200));
  plain_frame(20);
  checkpoint("before the resets");
  foreach (targets[i]) begin
    bit     seen;
    longint since;
    traffic_for(targets[i]);
    if (i < 6) begin
      wait_bank_state(states[i], targets[i], seen);
    end else begin
      since = edge_count;
      seen  = 1'b0;
      while (!seen && edge_count - since < 40_000) begin
        @(negedge clk_i);
        seen = (i == 6 ? w_middle_edge : r_middle_edge) == edge_count;
      end
      if (!seen) bin_fail($sformatf("reset test: no %s seen", targets[i]));
      else $display("TB: reset in the middle of a %s at cycle %0d", targets[i], cycle);
    end
    goal(seen, {"reset in ", targets[i]});
    quiet_settings();
    reset_exact(rng.range(1, 20));
    front.token(draw_plain(rng.u32()));
    random_tris(scaled(25), 100);
    front.frame_end();
    checkpoint({"after a reset in ", targets[i]});
  end
endtask

// CONFIGURATION CHANGES
// A new grid and new regions committed while an overflowing frame is binned, and while a pass
// replays. The frame in flight keeps its copy, the next frame takes the new one.
task automatic test_cfg_change();
  car_bin_cfg first = random_grid(200, 6);
  car_bin_cfg second = random_grid(300, 9);
  car_bin_cfg third = random_grid(250);
  int         passes_at_commit;
  int         frame_at_commit;
  bit         seen;
  bit         later_pass;
  logic [31:0] status;

  drv_mode    = 1;
  drv_gap_pct = 40;
  configure(first);
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(200), 100);
  front.frame_end();
  while (model.cnt_overflow < 2 && !front_idle()) @(posedge clk_i);
  write_cfg(second);
  passes_at_commit = model.pass_count;
  frame_at_commit  = model.frame;
  cfg_now = second;
  front.token(draw_plain(rng.u32()));
  random_tris(scaled(80), 100);
  front.frame_end();
  wait_front_idle();

  later_pass = 1'b0;
  foreach (model.all[i]) begin
    if (i >= passes_at_commit && model.all[i].frame == frame_at_commit) begin
      later_pass = 1'b1;
      if (model.all[i].cfg.rec_base[0] != first.rec_base[0]) bin_fail("a pass of the first frame took the new set");
    end
  end
  goal(frame_at_commit == 0 && later_pass, "a pass of the overflowing frame opened after the commit");

  // Commit while a pass replays; the sink holds the replay
  sink_mode      = 1;
  sink_ready_pct = 0;
  drv_mode       = 0;
  plain_frame(scaled(30));
  seen = 1'b0;
  for (int k = 0; k < 2000 && !seen; k++) begin
    apb_read(RegStatus, status);
    seen = status[6:4] == 3'd5 || status[10:8] == 3'd5;
  end
  goal(seen, "a replaying bank seen before the commit");
  write_cfg(third);
  cfg_now = third;
  sink_ready_pct = 40;
  plain_frame(scaled(40));
  wait_front_idle();
  sink_mode = 0;
  goal(model.all[model.pass_count - 1].cfg.rec_base[0] == third.rec_base[0],
       "the frame after the replay commit takes the new set");
endtask

// FRONT END RING
// The write port is held while records or tokens wait at the input, so the front end's ring of
// record and token beats fills and the input stalls. After the release every beat is taken, and
// the frame is written and replayed intact. Each round is a frame of its own, so that it starts
// with the ring empty.
task automatic held_write_port(string kind, bit hold_aw, bit hold_w, int count);
  string  label = $sformatf("%s, %s held", kind, hold_aw && hold_w ? "AW and W" : (hold_aw ? "AW" : "W"));
  longint taken_before;
  int     queued;
  int     stalled = 0;
  int     longest = 0;
  front.token(draw_plain(rng.u32()));
  wait_front_idle();
  taken_before = accepted_total;
  for (int k = 0; k < count; k++) begin
    int pick;
    case (kind)
      "tokens":               pick = 1;
      "unlisted":             pick = 2;
      "unlisted then tokens": pick = k < 10 ? 2 : 1;
      "tokens then unlisted": pick = k < 2 ? 1 : 2;
      "mixed":                pick = rng.range(0, 2);
      default:                pick = 0;
    endcase
    if (pick == 1) begin
      front.token(draw_plain(rng.u32()));
    end else if (pick == 2) begin
      // Pixel box over the grid's top-left corner, the triangle outside the grid: a record, no entry
      int d = rng.range(2, 40) * 256;
      front.tri_sub(gx0() - d, gy0() - d, gx0() + d / 2, gy0() - d, gx0() - d, gy0() + d / 2);
    end else begin
      tri_in_bin(rng.range(0, cfg_now.nx() - 1), rng.range(0, cfg_now.ny() - 1), rng.range(2, 8));
    end
  end
  queued = front.beats.size();
  mem.aw_hold = hold_aw;
  mem.w_hold  = hold_w;
  for (int k = 0; k < 3000 && !front_idle() && stalled < 500; k++) begin
    @(posedge clk_i);
    if (s_axis_tvalid_i && s_axis_tready_o !== 1'b1) stalled++;
    else stalled = 0;
    if (stalled > longest) longest = stalled;
  end
  $display("TB: %s: %0d of %0d beats taken while the write port was held, then the input stalled for %0d cycles",
           label, accepted_total - taken_before, queued, longest);
  goal(longest >= 500, {"input stalled with ", label});
  mem.aw_hold = 1'b0;
  mem.w_hold  = 1'b0;
  front.frame_end();
  checkpoint(label);
endtask

task automatic test_ring_full();
  drv_mode = 0;
  configure(whole_grid(rng.range(2, 8), rng.range(2, 6), rng.range(0, 2), rng.range(0, 2), 4096, 512));
  held_write_port("records", 1'b1, 1'b1, 40);
  held_write_port("unlisted", 1'b1, 1'b1, 40);
  held_write_port("unlisted then tokens", 1'b1, 1'b1, 30);
  held_write_port("tokens then unlisted", 1'b1, 1'b1, 30);
  held_write_port("mixed", 1'b1, 1'b1, 60);
  held_write_port("tokens", 1'b1, 1'b1, 60);
  held_write_port("records", 1'b0, 1'b1, 40);
  held_write_port("records", 1'b1, 1'b0, 40);

  // Passes of four records and two tokens: every overflow opens a pass, whose token 0 is written
  // without an input beat of its own
  configure(whole_grid(rng.range(2, 8), rng.range(2, 6), rng.range(0, 2), rng.range(0, 2), 4, 3));
  held_write_port("unlisted", 1'b1, 1'b1, 40);
  held_write_port("tokens", 1'b1, 1'b1, 30);
  held_write_port("unlisted then tokens", 1'b1, 1'b1, 30);
  held_write_port("mixed", 1'b1, 1'b1, 60);
  plain_frame(scaled(20));
endtask

// PERFORMANCE
// Each figure is printed as PERF <name> <value> and fails against the specification's limit.
real    perf_value;
string  perf_name;
bit     perf_at_most;
real    perf_limit;
bit     perf_measured;

function automatic void perf_result(string name, real value, bit at_most, real limit);
  perf_name     = name;
  perf_value    = value;
  perf_at_most  = at_most;
  perf_limit    = limit;
  perf_measured = 1'b1;
endfunction

task automatic perf_quiet();
  quiet_settings();
  mem.mode = 0;
endtask

// Single-bin meshes: a 2 by 2 cell mesh inside each of 320 bins, 2,560 triangles
task automatic test_perf_bin_mesh();
  longint first_edge = -1;
  longint last_edge = -1;
  int     triangles = 0;
  perf_quiet();
  configure(whole_grid(20, 16, 0, 0, 4096, 64));
  front.token(draw_plain(rng.u32()));
  wait_front_idle();
  forget_ports();
  for (int by = 0; by < cfg_now.ny(); by++) begin
    for (int bx = 0; bx < cfg_now.nx(); bx++) begin
      int left = gx0() + 256 * (bx * cfg_now.bw() + 1);
      int top = gy0() + 256 * (by * cfg_now.bh() + 1);
      int span = 256 * (cfg_now.bw() - 3);
      mesh(shapes, left, top, left + span, top + 256 * (cfg_now.bh() - 3), 2, 2, 0);
      front.take(shapes);
    end
  end
  wait_front_idle();
  foreach (accept_edges[i]) begin
    if (accept_users[i] == 2'b00) begin
      if (first_edge < 0) first_edge = accept_edges[i];
      last_edge = accept_edges[i];
      if (accept_lasts[i]) triangles++;
    end
  end
  front.frame_end();
  goal(triangles >= 2000, "at least 2,000 triangles");
  if (triangles > 0) perf_result("bin_mesh_cycles_per_triangle", real'(last_edge - first_edge + 1) / triangles, 1'b1, 3.4);
endtask

// Triangles listed in at least 1,000 of 1,024 bins
task automatic test_perf_bin_wide();
  car_bin_tri prim;
  int         listed[$];
  longint     tri_edges[$];
  longint     bin_set = 0;
  int         count = scaled(24);
  perf_quiet();
  configure(whole_grid(32, 32, 0, 0, 4096, 64, 2 * 1024 * 8));
  front.token(draw_plain(32'd0));
  wait_front_idle();
  forget_ports();
  while (listed.size() < count) begin
    tri_over_grid();
    prim = new();
    for (int v = 0; v < 3; v++) prim.beat[v] = front.beats[front.beats.size() - 3 + v].data;
    prim.process(64'd0, cfg_now);
    if (prim.fate != CarBinKept || prim.listed.size() < 1000) begin
      repeat (3) void'(front.beats.pop_back());
      continue;
    end
    listed.push_back(prim.listed.size());
  end
  wait_front_idle();
  foreach (accept_edges[i]) if (accept_users[i] == 2'b00 && accept_lasts[i]) tri_edges.push_back(accept_edges[i]);
  front.frame_end();
  goal(tri_edges.size() == count, "every wide triangle accepted");
  if (tri_edges.size() == count && count >= 2) begin
    for (int k = 0; k < count - 1; k++) bin_set += listed[k];
    perf_result("bin_wide_listed_bins_per_cycle", real'(bin_set) / real'(tri_edges[count - 1] - tri_edges[0]), 1'b0, 0.9);
  end
endtask

// Replay of one mesh pass with 100-cycle reads
task automatic test_perf_replay();
  longint first_edge;
  longint last_edge;
  perf_quiet();
  mem.mode = 3;
  configure(whole_grid(16, 8, 1, 1, 4096, 64));
  front.token(draw_plain(rng.u32()));
  mesh(shapes, gx0(), gy0(), gx1(), gy1(), 40, 25, 60);
  front.take(shapes);
  front.frame_end();
  forget_ports();
  drain();
  if (output_edges.size() < 2) begin
    bin_fail("replay performance: no output");
    return;
  end
  first_edge = output_edges[0];
  last_edge  = output_edges[$];
  goal(model.pass_count == 1, "one pass");
  perf_result("replay_beats_per_cycle", real'(output_edges.size()) / real'(last_edge - first_edge + 1), 1'b0, 0.9);
endtask

// Flush of 4,096 listed bins, from the pass's first write after the frame end to its last W beat.
// Both edges are taken in the port record's block, where the edges are counted.

// With +FLUSH_TRACE every cycle of the flush without a W beat is printed with the write channels
// as the memory saw them, and every cycle in which a write response was due but not sent.
typedef struct {
  longint edge_at;
  bit     w_valid;
  bit     w_ready;
  bit     aw_valid;
  bit     aw_ready;
  bit     b_valid;
  int     b_due;
  int     b_queued;
} flush_cycle_t;

flush_cycle_t flush_cycles[$];

always @(negedge clk_i) begin
  if (rst_ni === 1'b1 && flush_watch && flush_end_edge >= 0 && flush_cycles.size() < 20_000) begin
    flush_cycle_t entry;
    entry.edge_at  = edge_count + 1;
    entry.w_valid  = wvalid === 1'b1;
    entry.w_ready  = wready === 1'b1;
    entry.aw_valid = awvalid === 1'b1;
    entry.aw_ready = awready === 1'b1;
    entry.b_valid  = bvalid === 1'b1;
    entry.b_due    = 0;
    entry.b_queued = mem.b_q[0].size() + mem.b_q[1].size();
    for (int id = 0; id < 2; id++) begin
      if (mem.b_q[id].size() > 0 && mem.b_q[id][0].due <= mem.cycle && !(bvalid === 1'b1 && bid == 1'(id))) begin
        entry.b_due++;
      end
    end
    flush_cycles.push_back(entry);
  end
end

function automatic void flush_trace(longint first, longint last);
  int w_stalls = 0;
  int aw_stalls = 0;
  int b_late = 0;
  int w_beats = 0;
  foreach (flush_cycles[i]) begin
    flush_cycle_t entry = flush_cycles[i];
    if (entry.edge_at < first || entry.edge_at > last) continue;
    if (entry.w_valid && !entry.w_ready) w_stalls++;
    if (entry.aw_valid && !entry.aw_ready) aw_stalls++;
    if (entry.b_due > 0) b_late++;
    if (entry.w_valid && entry.w_ready) w_beats++;
    if (!(entry.w_valid && entry.w_ready)) begin
      $display("TB: flush edge %0d without a W beat: wvalid %b wready %b awvalid %b awready %b bvalid %b, %0d responses queued",
               entry.edge_at, entry.w_valid, entry.w_ready, entry.aw_valid, entry.aw_ready, entry.b_valid, entry.b_queued);
    end
  end
  $display("TB: flush edges %0d to %0d: %0d W beats, %0d edges with W waiting for wready, %0d with AW waiting for awready, %0d with a due response not sent",
           first, last, w_beats, w_stalls, aw_stalls, b_late);
endfunction

task automatic test_perf_flush();
  longint end_edge = -1;
  perf_quiet();
  configure(grid(rng.range(0, 100), rng.range(0, 100), 1024, 1024, 0, 0, 64, 8, 300));
  front.token(draw_plain(rng.u32()));
  tri_over_grid();
  wait_front_idle();
  wait_cycles(16_384);
  flush_watch = 1'b1;
  front.frame_end();
  drain();
  end_edge = flush_end_edge;
  goal(model.max_listed == 4096, "a triangle listed in 4,096 bins");
  if (end_edge >= 0 && first_w_after > end_edge && last_w_edge >= first_w_after) begin
    $display("TB: frame end taken at edge %0d, flush writes from edge %0d to %0d", end_edge, first_w_after, last_w_edge);
    perf_result("flush_cycles_per_bin", real'(last_w_edge - first_w_after + 1) / 4096.0, 1'b1, 1.0);
    if ($test$plusargs("FLUSH_TRACE")) flush_trace(first_w_after, last_w_edge);
  end else begin
    bin_fail("flush performance: no write after the frame end");
  end
endtask

// The next frame, one pass in the free bank and queued at the first output beat of the previous
// frame, is taken whole while that frame's output still leaves
task automatic test_perf_overlap();
  longint first_out;
  longint last_out = -1;
  int     count = 0;
  int     next_beats;
  perf_quiet();
  configure(whole_grid(16, 8, 1, 1, 4096, 64));
  front.token(draw_plain(rng.u32()));
  mesh(shapes, gx0(), gy0(), gx1(), gy1(), 20, 15, 60);
  front.take(shapes);
  front.frame_end();
  wait_front_idle();
  forget_ports();
  while (output_edges.size() == 0) @(posedge clk_i);
  first_out = output_edges[0];
  plain_frame(scaled(60), 60);
  next_beats = front.beats.size();
  drain();
  foreach (output_edges[i]) if (output_frame_ends[i] && output_frames[i] == 0 && last_out < 0) last_out = output_edges[i];
  foreach (accept_edges[i]) if (accept_edges[i] > first_out && accept_edges[i] < last_out) count++;
  $display("TB: %0d of the next frame's %0d input beats taken while the first frame's output left", count, next_beats);
  goal(last_out > 0, "the first frame's frame-end token");
  if (next_beats > 0) perf_result("overlap_input_share", real'(count) / real'(next_beats), 1'b0, 1.0);
endtask

// OPENING A PASS IN A BUSY BANK
// With +OPEN_WAIT, the beat that opens pass k must come after the bank's pass k - 2 was written,
// answered and read to its end. The memory model lets such a pass open early, so this is off by
// default. A pass that was read at all counts as read once no read of it is open, so the check
// can miss a beat taken between two reads of the replay, but never fails a legal one.
bit open_wait_check;
int open_wait_seen;

initial open_wait_check = $test$plusargs("OPEN_WAIT");

always @(negedge clk_i) begin
  if (model.pass_count < open_wait_seen) open_wait_seen = 0;
  while (open_wait_seen < model.pass_count) begin
    automatic int k = open_wait_seen;
    if (open_wait_check && k >= 2 && pass_by_index.exists(k - 2) && mem.store.passes.exists(k - 2)) begin
      automatic car_bin_mem_pass earlier = mem.store.passes[k - 2];
      if (!earlier.complete || earlier.writes_open != 0 || earlier.reads_open != 0 ||
          (pass_by_index[k - 2].lists.size() != 0 && earlier.reads_seen == 0)) begin
        bin_fail($sformatf("pass %0d opened in bank %0d while pass %0d there is not done (%0d of %0d bytes, %0d writes and %0d reads open, %0d reads seen)",
                           k, k % 2, k - 2, earlier.bytes_written, earlier.bytes_expected, earlier.writes_open,
                           earlier.reads_open, earlier.reads_seen));
      end
    end
    open_wait_seen++;
  end
end

// SELECTION AND RESULTS
task automatic run_test_extra(string name, output bit known);
  string names[15] = '{"err_input", "err_write", "err_read", "err_read_cut", "err_corrupt", "err_config",
                       "commit_checking", "reset_states", "cfg_change", "ring_full", "perf_bin_mesh",
                       "perf_bin_wide", "perf_replay", "perf_flush", "perf_overlap"};
  known = 1'b0;
  foreach (names[i]) if (names[i] == name) known = 1'b1;
  if (!known) return;
  mem_mode_from_args();
  case (name)
    "err_input":     test_err_input();
    "err_write":     test_err_write();
    "err_read":      test_err_read();
    "err_read_cut":  test_err_read_cut();
    "err_corrupt":   test_err_corrupt();
    "err_config":    test_err_config();
    "commit_checking": test_commit_checking();
    "ring_full":     test_ring_full();
    "reset_states":  test_reset_states();
    "cfg_change":    test_cfg_change();
    "perf_bin_mesh": test_perf_bin_mesh();
    "perf_bin_wide": test_perf_bin_wide();
    "perf_replay":   test_perf_replay();
    "perf_flush":    test_perf_flush();
    "perf_overlap":  test_perf_overlap();
    default: ;
  endcase
endtask

function automatic void finish_extra(string name);
  if (name.substr(0, 4) == "perf_") begin
    if (!perf_measured) begin
      bin_fail($sformatf("%s: no figure measured", name));
    end else begin
      $display("PERF %s %0.3f", perf_name, perf_value);
      if (perf_at_most ? perf_value > perf_limit : perf_value < perf_limit) begin
        bin_fail($sformatf("%s: %0.3f, the specification's limit is %s %0.3f", perf_name, perf_value,
                           perf_at_most ? "at most" : "at least", perf_limit));
      end
    end
  end
  if ((name == "err_read" || name == "err_read_cut" || name == "err_corrupt") && hook_missed != 0) begin
    bin_fail($sformatf("%s: %0d passes had no list that could take their fault", name, hook_missed));
  end
endfunction
