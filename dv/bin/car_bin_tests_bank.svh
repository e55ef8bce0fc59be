// BANK OVERLAP
// Short passes on a grid of many bins, a slow sink and frames back to back keep one bank flushing
// while the other replays, and a bank flushes again soon after its own replay has ended.

// STATUS SAMPLES
int unsigned bank_samples;
int unsigned cross_samples;        // one bank flushing while the other replays
int unsigned flush_runs;           // runs of samples with a bank flushing
int unsigned flush_runs_crossed;   // of those, runs in which the other bank was seen replaying
bit          replay_seen[2];
longint      replay_seen_edge[2];  // last sample with the bank replaying
longint      refill_gap_min = -1;  // fewest edges from a bank's last replaying sample to its next flush
int unsigned refill_gaps;
bit          bank_watch_on;

// The sampler reads STATUS back to back, one read every few cycles
task automatic bank_watch();
  logic [31:0] status;
  int          state[2];
  int          last_state[2] = '{0, 0};
  bit          crossed[2] = '{1'b0, 1'b0};
  while (bank_watch_on) begin
    apb_read(RegStatus, status);
    state[0] = int'(status[6:4]);
    state[1] = int'(status[10:8]);
    bank_samples++;
    for (int k = 0; k < 2; k++) begin
      if (state[k] == 2 && last_state[k] != 2) begin
        flush_runs++;
        crossed[k] = 1'b0;
        if (replay_seen[k]) begin
          longint gap = edge_count - replay_seen_edge[k];
          refill_gaps++;
          if (refill_gap_min < 0 || gap < refill_gap_min) refill_gap_min = gap;
          replay_seen[k] = 1'b0;
        end
      end
      if (state[k] == 2 && state[1 - k] == 5) begin
        cross_samples++;
        if (!crossed[k]) flush_runs_crossed++;
        crossed[k] = 1'b1;
      end
      if (state[k] == 5) begin
        replay_seen[k]      = 1'b1;
        replay_seen_edge[k] = edge_count;
      end
      last_state[k] = state[k];
    end
  end
endtask

// PORT RECORD
// The edge at which each pass wrote its first byte, and the output beats of each pass that left
// after the pass two later, in the same bank, had begun writing
longint      first_write_edge[int];
int          write_watch_next;
int          out_watch_pass;
int unsigned out_watch_beats;
int unsigned late_beats;
int unsigned late_passes;

always @(negedge clk_i) begin
  if (rst_ni === 1'b1 && bank_watch_on) begin
    for (int index = write_watch_next; index < write_watch_next + 4; index++) begin
      if (!first_write_edge.exists(index) && mem.store.passes.exists(index) &&
          mem.store.passes[index].bytes_written != 0) begin
        first_write_edge[index] = edge_count;
      end
    end
    while (first_write_edge.exists(write_watch_next)) write_watch_next++;
    if (out_beats != out_watch_beats && first_write_edge.exists(out_watch_pass + 2)) late_beats++;
    if (sb_pass != out_watch_pass && first_write_edge.exists(out_watch_pass + 2)) late_passes++;
    out_watch_beats = out_beats;
    out_watch_pass  = sb_pass;
  end
end

task automatic bank_watch_start();
  out_watch_beats = out_beats;
  out_watch_pass  = sb_pass;
  bank_watch_on   = 1'b1;
  fork
    bank_watch();
  join_none
endtask

// The input is sent and every pass replayed before the sampler stops
task automatic bank_watch_finish();
  while (!all_done()) @(posedge clk_i);
  bank_watch_on = 1'b0;
  $display("%s", $sformatf({"TB: bank overlap: %0d passes, %0d STATUS samples, %0d with one bank flushing ",
                            "and the other replaying, %0d of %0d flushes seen during the other bank's replay"},
                           model.pass_count, bank_samples, cross_samples, flush_runs_crossed, flush_runs));
  $display("%s", $sformatf({"TB: bank overlap: %0d flushes after a replay in their bank, the soonest %0d edges ",
                            "after its last replaying sample; %0d passes began writing before the output of the ",
                            "pass two earlier had left (%0d beats)"}, refill_gaps, refill_gap_min, late_passes,
                           late_beats));
endtask

// SHARED STEPS
// Triangle within the bin's rectangle, one pixel in from its edges
task automatic tri_at_bin(int bin);
  tri_in_bin(bin % cfg_now.nx(), bin / cfg_now.nx(), rng.range(2, 10));
endtask

// DIRECTED
// A grid of 1,024 bins (256 below full scale) and one record a pass, so that every triangle is a
// pass of its own, and an empty frame for each pass without triangles, whose flush starts as soon
// as its bank is free. Consecutive passes of one bank differ in their first and last bins, which a
// replay reads last and a flush writes first. Kinds: 0 empty, 1 first bin, 2 last bin, 3 every
// bin, 4 a random bin.
localparam int BankScript[2][12] = '{'{2, 0, 2, 1, 3, 0, 2, 2, 0, 1, 4, 2},
                                      '{0, 2, 3, 0, 1, 2, 0, 2, 2, 0, 2, 4}};
int bank_script_kinds[$];
int bank_script_bins[$];   // the bin of a one-bin pass, -1 for none or every bin

task automatic test_bank_overlap();
  bit pass_open = 1'b0;
  int repeats = scale_pct >= 100 ? 2 : 1;
  int side = scale_pct >= 100 ? 32 : 16;
  drv_mode       = 0;
  sink_mode      = 1;
  sink_ready_pct = 25;
  void'($value$plusargs("SINK=%d", sink_mode));
  if (!$test$plusargs("MEM=")) mem.set_mode(0, rng.next());
  configure(whole_grid(side, side, 0, 0, 1, 2));
  bank_watch_start();
  for (int r = 0; r < repeats; r++) begin
    for (int i = 0; i < 12; i++) begin
      for (int bank = 0; bank < 2; bank++) begin
        int kind = BankScript[bank][i];
        int bin = -1;
        if (kind == 0) begin
          if (pass_open) front.frame_end();
          front.frame_end();
          pass_open = 1'b0;
        end else begin
          if (!pass_open) front.token(draw_plain(rng.u32()));
          case (kind)
            1: bin = 0;
            2: bin = cfg_now.bin_count() - 1;
            4: bin = rng.range(1, cfg_now.bin_count() - 2);
            default: ;
          endcase
          if (kind == 3) tri_over_grid();
          else tri_at_bin(bin);
          pass_open = 1'b1;
        end
        bank_script_kinds.push_back(kind);
        bank_script_bins.push_back(bin);
      end
    end
  end
  if (pass_open) front.frame_end();
  bank_watch_finish();
endtask

// The passes are those of the script, each with its bins
function automatic void bank_script_check();
  if (model.pass_count != bank_script_kinds.size()) begin
    bin_fail($sformatf("bank overlap: %0d passes, the script has %0d", model.pass_count, bank_script_kinds.size()));
    return;
  end
  foreach (bank_script_kinds[k]) begin
    car_bin_pass pass = model.all[k];
    int          want = bank_script_kinds[k] == 0 ? 0 : bank_script_kinds[k] == 3 ? cfg_now.bin_count() : 1;
    if (pass.lists.size() != want || (want == 1 && !pass.lists.exists(bank_script_bins[k]))) begin
      bin_fail($sformatf("bank overlap: pass %0d has %0d listed bins, the script has kind %0d at bin %0d", k,
                         pass.lists.size(), bank_script_kinds[k], bank_script_bins[k]));
    end
  end
endfunction

// RANDOM
// Up to 2,048 bins (512 below full scale), one to four records and two to four tokens a bank, now
// and then a pool of 2N and a few chunks, and frames of random length with empty frames among them
task automatic test_bank_overlap_random();
  int         nx = rng.range(16, 64);
  int         ny = rng.range(8, 64);
  int         bw_code = rng.range(0, 4);
  int         bh_code = rng.range(0, 4);
  car_bin_cfg cfg;
  while (nx * ny > (scale_pct >= 100 ? 2048 : 512)) ny--;
  cfg = grid(rng.range(0, 100), rng.range(0, 100), (nx - 1) * (16 << bw_code) + rng.range(1, 16 << bw_code),
             (ny - 1) * (16 << bh_code) + rng.range(1, 16 << bh_code), bw_code, bh_code, rng.range(1, 4),
             rng.range(2, 4), -1, rng.chance(30));
  if (rng.chance(30)) layout(cfg, cfg.rec_cap[0], cfg.tok_cap[0], 2 * cfg.bin_count() + rng.range(0, 8));
  drv_mode = rng.chance(80) ? 0 : 1;
  if (rng.chance(70)) begin
    sink_mode      = 1;
    sink_ready_pct = rng.range(15, 50);
  end else begin
    sink_mode = 2;
  end
  void'($value$plusargs("SINK=%d", sink_mode));
  configure(cfg);
  if (sink_mode == 1) begin
    $display("TB: bank overlap: sink ready %0d%% of cycles, memory mode %0d", sink_ready_pct, mem.mode);
  end else begin
    $display("TB: bank overlap: sink mode %0d, memory mode %0d", sink_mode, mem.mode);
  end
  bank_watch_start();
  for (int f = 0; f < (scaled(12) < 6 ? 6 : scaled(12)); f++) begin
    int bw = 256 * cfg_now.bw();
    int bh = 256 * cfg_now.bh();
    int items = rng.range(0, 10);
    int empty_frames = rng.chance(30) ? rng.range(1, 3) : 0;
    for (int k = 0; k < items; k++) begin
      case (rng.range(0, 9))
        0, 1: front.token(rng.chance(50) ? draw_plain(rng.u32()) : draw_random());
        2:    random_tri_in(gx0(), gy0(), gx0() + 2 * bw, gy0() + bh, rng.range(1, 8));
        3, 4: random_tri_in(gx1() - 2 * bw, gy1() - bh, gx1(), gy1(), rng.range(1, 8));
        5:    if (rng.chance(25)) tri_over_grid();
        default: random_tri_in(gx0(), gy0(), gx1(), gy1(), rng.range(1, 60));
      endcase
    end
    front.frame_end();
    for (int k = 0; k < empty_frames; k++) front.frame_end();
  end
  bank_watch_finish();
endtask

// GOALS
function automatic void bank_goal(string name);
  goal(flush_runs > 0 && flush_runs_crossed * 4 >= flush_runs * 3,
       "three in four flushes seen while the other bank replays");
  goal(refill_gaps > 0, "a bank flushing again after a replay in it");
  goal(model.cnt_frames >= 3 && model.cnt_overflow > 0, "overflow passes in three frames or more");
  if (name == "bank_overlap") bank_script_check();
endfunction
