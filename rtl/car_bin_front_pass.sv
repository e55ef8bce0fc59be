// Binner pass control: passes, reservations, walk items and the record and token writes.
module car_bin_front_pass
  import car_pkg::*;
  import car_bin_pkg::*;
#(
    parameter int unsigned RingDepth = 32,
    parameter int unsigned JobDepth  = 4,
    parameter int unsigned RingW     = $clog2(RingDepth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,

    // Frame copy of the configuration
    input  car_bin_region_t [1:0]   regions_i,
    input  car_bin_grid_t           grid_i,

    // Item at the end of the front pipeline, one flag set
    input  logic                    item_tri_i,
    input  logic                    item_token_i,
    input  logic                    item_frame_end_i,
    input  logic                    item_skip_i,  // culled triangle, its record beats are dropped
    input  car_bin_tri_t            item_i,  // geometry and primitive ID of a triangle
    input  car_bin_num_t            item_bins_i,  // bins of its bin box
    output logic                    take_o,

    // Beat ring, written by the parser
    input  logic                    ring_we_i,
    input  logic [RingW-1:0]        ring_waddr_i,
    input  logic [CarAxisDataW-1:0] ring_wdata_i,
    input  logic [1:0]              ring_commit_i,  // words that joined the ring, 0, 1 or 3

    // Banks and passes
    input  logic [1:0]              bank_free_i,
    output logic                    pass_open_o,
    output logic                    pass_close_o,
    output logic                    pass_bank_o,
    output car_bin_pass_t           pass_o,

    // Walk
    output logic                    tri_valid_o,
    input  logic                    tri_ready_i,
    output car_bin_tri_t            tri_o,
    input  logic                    unlisted_valid_i,
    input  car_bin_num_t            unlisted_i,
    input  logic                    resolved_i,
    input  logic                    resolved_alloc_i,

    // Write bursts
    output logic                    wr_valid_o,
    input  logic                    wr_ready_i,
    output car_bin_wr_beat_t        wr_o,

    output logic                    pass_end_o,  // event pulses
    output logic                    overflow_o,
    output logic                    busy_o
);

  `include "car_assert.svh"

  localparam int unsigned SlackW = CarBinChunkIdxW + 1;
  localparam int unsigned PendW = CarBinChunkIdxW + 2;
  localparam int unsigned RingCountW = $clog2(RingDepth + 1);
  localparam int unsigned BeatW = 2;

  typedef logic [SlackW-1:0] slack_t;
  typedef logic [PendW-1:0] pend_t;
  typedef logic [CarBinTokIdxW:0] tok_count_t;

  typedef enum logic [1:0] {
    JobRecord = 2'd0,
    JobToken  = 2'd1,
    JobFirst  = 2'd2,  // token 0 of a pass, the current token
    JobSkip   = 2'd3   // three ring words of a culled triangle
  } job_kind_e;

  typedef struct packed {
    job_kind_e     kind;
    logic          bank;
    car_bin_addr_t addr;
  } job_t;

  typedef enum logic [1:0] {
    StateRun   = 2'd0,
    StateEnd   = 2'd1,  // the pass end item goes to the walk
    StateDrain = 2'd2   // waits for the pass's last write
  } state_e;

  // PASS STATE
  state_e          state_q;
  logic            open_q;
  logic            bank_q;  // bank of the open pass, or of the next one
  logic [15:0]     frame_q;
  logic [7:0]      pass_num_q;
  logic            first_next_q;  // the next pass is the first of its frame
  logic            pass_first_q;
  logic            end_last_q;  // the ending pass is the frame's last
  logic            end_overflow_q;
  car_bin_rec_t    rec_q;  // R
  tok_count_t      tok_q;  // T, token 0 included

  // Room left and the next addresses, kept apart so that the region select of the open bank is
  // off the admit path
  car_bin_rec_t    rec_left_q;
  car_bin_tok_t    tok_left_q;
  car_bin_addr_t   rec_addr_q;
  car_bin_addr_t   tok_addr_q;

  // CHUNK RESERVATIONS
  // Slack is pool capacity - N - C - P for the open pass. P is the chunks still reserved by
  // triangles of the open pass, and the old counts belong to passes already ended. Credits
  // arrive in pass order, so a credit belongs to an ended pass while that pass still has some.
  slack_t          slack_q;
  pend_t           pend_q;
  pend_t           pend_new_q;  // bins admitted in the last cycle, not yet in pend_q
  logic            pend_none;
  car_bin_num_t    unl_wait_q;  // triangles of the open pass without their unlisted count
  pend_t           pend_old_q;
  car_bin_num_t    unl_wait_old_q;

  car_bin_region_t region;
  slack_t          pool_limit;
  slack_t [1:0]    pool_limit_q;  // pool capacity - N of each bank, registered for timing

  assign region     = regions_i[bank_q];
  assign pool_limit = pool_limit_q[bank_q];

  // The frame copy changes many cycles before its first item reaches pass control.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      pool_limit_q[k] <= slack_t'(regions_i[k].pool_cap) - slack_t'(grid_i.count);
    end
  end

  // JOBS
  logic job_push;
  job_t job_in;
  logic job_full;
  logic job_empty;
  logic job_pop;
  job_t job_head;

  car_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (job_push),
      .data_i (job_in),
      .full_o (job_full),
      .pop_i  (job_pop),
      .head_o (job_head),
      .empty_o(job_empty)
  );

  // WALK OUTPUT REGISTER
  logic         walk_free;
  logic         walk_load;
  car_bin_tri_t walk_item;
  logic         tri_valid_q;
  car_bin_tri_t tri_q;

  assign walk_free = !tri_valid_q || tri_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid_q <= 1'b0;
    end else if (walk_load) begin
      tri_valid_q <= 1'b1;
    end else if (tri_ready_i) begin
      tri_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_load) begin
      tri_q <= walk_item;
    end
  end

  assign tri_valid_o = tri_valid_q;
  assign tri_o       = tri_q;

  // ITEM DECISIONS
  logic writer_idle;
  logic need_pass;
  logic rec_fits;
  logic chunks_fit;
  logic tok_fits;
  logic open_now;
  logic admit;
  logic token_take;
  logic skip_take;
  logic overflow;
  logic end_frame;
  logic end_send;
  logic close_now;

  assign need_pass  = item_tri_i || item_token_i || item_frame_end_i;
  assign rec_fits   = rec_left_q != '0;
  assign chunks_fit = slack_t'(item_bins_i) <= slack_q;
  assign tok_fits   = tok_left_q != '0;

  always_comb begin
    open_now   = 1'b0;
    admit      = 1'b0;
    token_take = 1'b0;
    skip_take  = 1'b0;
    overflow   = 1'b0;
    end_frame  = 1'b0;
    if (state_q == StateRun) begin
      if (item_skip_i) begin
        skip_take = !job_full;
      end else if (need_pass && !open_q) begin
        open_now = bank_free_i[bank_q] && !job_full;
      end else if (item_tri_i) begin
        if (rec_fits && chunks_fit) begin
          admit = !job_full && walk_free;
        end else if (!rec_fits || pend_none) begin
          overflow = 1'b1;
        end
      end else if (item_token_i) begin
        if (tok_fits) begin
          token_take = !job_full;
        end else begin
          overflow = 1'b1;
        end
      end else if (item_frame_end_i) begin
        end_frame = 1'b1;
      end
    end
  end

  assign end_send  = (state_q == StateEnd) && walk_free;
  assign close_now = (state_q == StateDrain) && writer_idle;
  assign take_o    = admit || token_take || skip_take || end_frame;
  assign walk_load = admit || end_send;

  always_comb begin
    walk_item = '0;
    if (end_send) begin
      walk_item.kind      = CarBinItemPassEnd;
      walk_item.bank      = bank_q;
      walk_item.last_pass = end_last_q;
    end else begin
      walk_item         = item_i;
      walk_item.kind    = CarBinItemTri;
      walk_item.bank    = bank_q;
      walk_item.last_pass = 1'b0;
      walk_item.record  = rec_q;
      walk_item.token   = car_bin_tok_t'(tok_q - 1'b1);
      walk_item.log2_bw = grid_i.log2_bw;
      walk_item.log2_bh = grid_i.log2_bh;
      walk_item.bins_x1 = grid_i.bins_x1;
    end
  end

  always_comb begin
    job_in      = '0;
    job_in.bank = bank_q;
    if (skip_take) begin
      job_in.kind = JobSkip;
    end else if (open_now) begin
      job_in.kind = JobFirst;
      job_in.addr = region.tok_base;
    end else if (admit) begin
      job_in.kind = JobRecord;
      job_in.addr = rec_addr_q;
    end else begin
      job_in.kind = JobToken;
      job_in.addr = tok_addr_q;
    end
  end

  assign job_push = skip_take || open_now || admit || token_take;

  // PASS CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StateRun;
      open_q         <= 1'b0;
      bank_q         <= 1'b0;
      frame_q        <= '0;
      pass_num_q     <= '0;
      first_next_q   <= 1'b1;
      pass_first_q   <= 1'b0;
      end_last_q     <= 1'b0;
      end_overflow_q <= 1'b0;
      rec_q          <= '0;
      tok_q          <= '0;
      rec_left_q     <= '0;
      tok_left_q     <= '0;
    end else begin
      if (open_now) begin
        open_q       <= 1'b1;
        pass_first_q <= first_next_q;
        first_next_q <= 1'b0;
        rec_q        <= '0;
        tok_q        <= tok_count_t'(1);
        rec_left_q   <= region.rec_cap;
        tok_left_q   <= region.tok_cap - 1'b1;
      end
      if (admit) begin
        rec_q      <= rec_q + 1'b1;
        rec_left_q <= rec_left_q - 1'b1;
      end
      if (token_take) begin
        tok_q      <= tok_q + 1'b1;
        tok_left_q <= tok_left_q - 1'b1;
      end
      if (overflow || end_frame) begin
        state_q        <= StateEnd;
        end_last_q     <= end_frame;
        end_overflow_q <= overflow;
      end
      if (end_send) begin
        state_q <= StateDrain;
      end
      if (close_now) begin
        state_q <= StateRun;
        open_q  <= 1'b0;
        bank_q  <= !bank_q;
        if (end_last_q) begin
          frame_q      <= frame_q + 1'b1;
          pass_num_q   <= '0;
          first_next_q <= 1'b1;
        end else begin
          pass_num_q <= pass_num_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_now) begin
      rec_addr_q <= region.rec_base;
      tok_addr_q <= region.tok_base + (car_bin_addr_t'(1) << CarBinTokShift);
    end
    if (admit) begin
      rec_addr_q <= rec_addr_q + (car_bin_addr_t'(1) << CarBinRecShift);
    end
    if (token_take) begin
      tok_addr_q <= tok_addr_q + (car_bin_addr_t'(1) << CarBinTokShift);
    end
  end

  // RESERVATION COUNTS
  logic         unl_old;
  logic         res_old;
  logic         unl_cur;
  logic         res_cur;
  pend_t        pend_d;
  car_bin_num_t unl_wait_d;
  slack_t       slack_d;

  assign unl_old = unlisted_valid_i && (unl_wait_old_q != '0);
  assign res_old = resolved_i && (pend_old_q != '0);
  assign unl_cur = unlisted_valid_i && !unl_old;
  assign res_cur = resolved_i && !res_old;

  // Credits are summed first and the late admit and open decisions only select. The bins of an
  // admitted triangle reach pend_q a cycle later through pend_new_q, which keeps the admit
  // decision off the pending count's adder. A credit in between wraps pend_q for that cycle, and
  // the sum of the two stays exact.
  assign pend_none = (pend_q == '0) && (pend_new_q == '0);

  pend_t        pend_base;
  slack_t       slack_base;
  car_bin_num_t unl_wait_base;
  pend_t        pend_old_less;
  car_bin_num_t unl_wait_old_less;
  logic         move_q;

  // The counts of an ended pass move to the old counts in the cycle after the pass end is sent.
  // The move was made in the same cycle, which put the output ready at the head of the old
  // count's adder. Credits of that cycle still find the pass in pend_q, and nothing is admitted
  // before the next pass opens.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= 1'b0;
    end else begin
      move_q <= end_send;
    end
  end

  always_comb begin
    pend_base     = pend_q - (unl_cur ? pend_t'(unlisted_i) : '0) - pend_t'(res_cur);
    slack_base    = slack_q + (unl_cur ? slack_t'(unlisted_i) : '0)
                  + slack_t'(res_cur && !resolved_alloc_i);
    unl_wait_base = unl_wait_q - car_bin_num_t'(unl_cur);
    pend_old_less = pend_old_q - (unl_old ? pend_t'(unlisted_i) : '0) - pend_t'(res_old);
    unl_wait_old_less = unl_wait_old_q - car_bin_num_t'(unl_old);
    pend_d        = pend_base + pend_new_q;
    slack_d       = admit ? slack_base - slack_t'(item_bins_i) : slack_base;
    unl_wait_d    = admit ? unl_wait_base + 1'b1 : unl_wait_base;
    if (open_now) begin
      slack_d = pool_limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q        <= '0;
      pend_q         <= '0;
      pend_new_q     <= '0;
      unl_wait_q     <= '0;
      pend_old_q     <= '0;
      unl_wait_old_q <= '0;
    end else begin
      slack_q    <= slack_d;
      pend_new_q <= admit ? pend_t'(item_bins_i) : '0;
      // No triangle is admitted from the pass end to the next open, so the base counts are the
      // final ones.
      if (move_q) begin
        pend_q         <= '0;
        unl_wait_q     <= '0;
        pend_old_q     <= pend_old_less + pend_d;
        unl_wait_old_q <= unl_wait_old_less + unl_wait_base;
      end else begin
        pend_q         <= pend_d;
        unl_wait_q     <= unl_wait_d;
        pend_old_q     <= pend_old_less;
        unl_wait_old_q <= unl_wait_old_less;
      end
    end
  end

  // PASS PORTS
  always_comb begin
    pass_o           = '0;
    pass_o.frame     = frame_q;
    pass_o.pass      = pass_num_q;
    pass_o.first     = open_now ? first_next_q : pass_first_q;
    pass_o.grid      = grid_i;
    pass_o.region    = region;
    if (close_now) begin
      pass_o.last      = end_last_q;
      pass_o.rec_count = rec_q;
      pass_o.tok_count = tok_q;
    end
  end

  assign pass_open_o  = open_now;
  assign pass_close_o = close_now;
  assign pass_bank_o  = bank_q;
  assign pass_end_o   = close_now;
  assign overflow_o   = close_now && end_overflow_q;

  // BEAT RING
  logic                    ring_re;
  logic [RingW-1:0]        ring_raddr_q;
  logic [CarAxisDataW-1:0] ring_rdata;
  logic [RingCountW-1:0]   ring_used_q;
  logic [1:0]              ring_free;

  car_ram_1r1w #(
      .Width(CarAxisDataW),
      .Depth(RingDepth)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (ring_we_i),
      .waddr_i(ring_waddr_i),
      .wdata_i(ring_wdata_i),
      .re_i   (ring_re),
      .raddr_i(ring_raddr_q),
      .rdata_o(ring_rdata)
  );

  // WRITER
  // A beat leaves the ring into the RAM's output register, which holds it while the write port
  // waits, so the output beat needs no register of its own.
  logic [BeatW-1:0]        beat_q;  // beat of the head job
  logic                    beat_valid_q;
  job_kind_e               beat_kind_q;
  logic                    beat_bank_q;
  car_bin_addr_t           beat_addr_q;
  logic                    beat_last_q;
  logic [CarAxisDataW-1:0] current_token_q;  // last token written, zero after reset
  logic                    beat_free;
  logic                    issue;
  logic                    skip_now;
  logic                    head_last;

  assign beat_free = !beat_valid_q || wr_ready_i;
  assign skip_now  = !job_empty && (job_head.kind == JobSkip);
  assign issue     = !job_empty && (job_head.kind != JobSkip) && beat_free;
  assign head_last = (job_head.kind != JobRecord) || (beat_q == BeatW'(CarBinRecBeats - 1));
  assign job_pop   = skip_now || (issue && head_last);
  assign ring_re   = issue && (job_head.kind != JobFirst);

  always_comb begin
    ring_free = '0;
    if (skip_now) begin
      ring_free = 2'(CarBinRecBeats);
    end else if (ring_re) begin
      ring_free = 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q          <= '0;
      beat_valid_q    <= 1'b0;
      ring_raddr_q    <= '0;
      ring_used_q     <= '0;
      current_token_q <= '0;
    end else begin
      ring_used_q  <= ring_used_q + RingCountW'(ring_commit_i) - RingCountW'(ring_free);
      ring_raddr_q <= ring_raddr_q + RingW'(ring_free);
      if (issue) begin
        beat_q <= head_last ? '0 : beat_q + 1'b1;
      end
      if (issue) begin
        beat_valid_q <= 1'b1;
      end else if (wr_ready_i) begin
        beat_valid_q <= 1'b0;
      end
      if (beat_valid_q && wr_ready_i && beat_kind_q == JobToken) begin
        current_token_q <= ring_rdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      beat_kind_q <= job_head.kind;
      beat_bank_q <= job_head.bank;
      beat_addr_q <= job_head.addr;
      beat_last_q <= head_last;
    end
  end

  always_comb begin
    wr_o      = '0;
    wr_o.bank = beat_bank_q;
    wr_o.addr = beat_addr_q;
    wr_o.len  = (beat_kind_q == JobRecord) ? 2'(CarBinRecBeats - 1) : 2'd0;
    wr_o.data = (beat_kind_q == JobFirst) ? current_token_q : ring_rdata;
    wr_o.strb = '1;
    wr_o.last = beat_last_q;
    // Token bit 7 is stored cleared
    if (beat_kind_q != JobRecord) begin
      wr_o.data[7] = 1'b0;
    end
  end

  // The job queue's empty flag shows only its head, and a job written to its RAM reaches the
  // head some cycles later, so the pass may close only on a count of the jobs it holds.
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);

  logic [JobCountW-1:0] job_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_count_q <= '0;
    end else begin
      job_count_q <= job_count_q + JobCountW'(job_push) - JobCountW'(job_pop);
    end
  end

  assign wr_valid_o  = beat_valid_q;
  assign writer_idle = (job_count_q == '0) && !beat_valid_q;

  assign busy_o = (state_q != StateRun) || tri_valid_q || !writer_idle || !pend_none
                || (pend_old_q != '0) || (unl_wait_q != '0) || (unl_wait_old_q != '0);

  // ASSERTIONS
  `CAR_ASSERT_INIT(ring_depth_a, (RingDepth >= 8) && ((1 << RingW) == RingDepth))
  `CAR_ASSERT(one_item_a, $onehot0({item_tri_i, item_token_i, item_frame_end_i, item_skip_i}))
  `CAR_ASSERT(take_needs_item_a, take_o |-> (item_tri_i || item_token_i || item_frame_end_i || item_skip_i))
  `CAR_ASSERT(open_free_bank_a, pass_open_o |-> bank_free_i[pass_bank_o])
  `CAR_ASSERT(open_close_apart_a, !(pass_open_o && pass_close_o))
  `CAR_ASSERT(no_admit_at_end_a, !(admit && end_send))
  `CAR_ASSERT(no_admit_at_move_a, !(admit && move_q))
  `CAR_ASSERT(rec_room_a, open_q && state_q == StateRun |->
              32'(rec_left_q) + 32'(rec_q) == 32'(region.rec_cap))
  `CAR_ASSERT(tok_room_a, open_q && state_q == StateRun |->
              32'(tok_left_q) + 32'(tok_q) == 32'(region.tok_cap))
  `CAR_ASSERT(rec_addr_a, open_q && state_q == StateRun |->
              rec_addr_q == region.rec_base + (car_bin_addr_t'(rec_q) << CarBinRecShift))
  `CAR_ASSERT(tok_addr_a, open_q && state_q == StateRun |->
              tok_addr_q == region.tok_base + (car_bin_addr_t'(tok_q) << CarBinTokShift))
  `CAR_ASSERT(open_when_closed_a, pass_open_o |-> !open_q)
  `CAR_ASSERT(admit_when_open_a, (admit || token_take || end_frame || overflow) |-> open_q)
  `CAR_ASSERT(job_no_overflow_a, job_push |-> !job_full)
  `CAR_ASSERT(walk_no_overwrite_a, walk_load |-> walk_free)
  `CAR_ASSERT(tri_hold_a, tri_valid_o && !tri_ready_i |=> tri_valid_o && $stable(tri_o))
  `CAR_ASSERT(wr_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  `CAR_ASSERT(ring_room_a, 32'(ring_used_q) + CarBinRecBeats <= RingDepth)
  `CAR_ASSERT(ring_no_underflow_a, 32'(ring_free) <= 32'(ring_used_q))
  `CAR_ASSERT(rec_within_cap_a, open_q && state_q == StateRun |-> rec_q <= region.rec_cap)
  `CAR_ASSERT(tok_within_cap_a, open_q && state_q == StateRun |-> tok_q <= tok_count_t'(region.tok_cap))
  `CAR_ASSERT(slack_bound_a, open_q && state_q == StateRun |-> slack_q <= pool_limit)
  `CAR_ASSERT(slack_covers_a, open_q && state_q == StateRun |-> 32'(slack_q) + 32'(pend_q) + 32'(pend_new_q) <= 32'(pool_limit))
  `CAR_ASSERT(unlisted_owed_a, unlisted_valid_i |-> (unl_wait_q != '0) || (unl_wait_old_q != '0))
  `CAR_ASSERT(resolved_owed_a, resolved_i |-> !pend_none || (pend_old_q != '0))
  `CAR_ASSERT(unlisted_in_range_a, unl_cur |-> 32'(unlisted_i) <= 32'(pend_q) + 32'(pend_new_q))
  `CAR_ASSERT(close_after_writes_a, pass_close_o |-> job_empty && !beat_valid_q)
  `CAR_ASSERT(job_count_bound_a, 32'(job_count_q) <= JobDepth)
  `CAR_ASSERT(job_count_head_a, !job_empty |-> job_count_q != '0)
  `CAR_ASSERT(pass_overflow_fits_a, overflow && item_tri_i && pend_none |-> (!rec_fits || !chunks_fit))
  `CAR_ASSERT_KNOWN(take_known_a, take_o)
  `CAR_ASSERT_KNOWN(open_known_a, pass_open_o)
  `CAR_ASSERT_KNOWN(close_known_a, pass_close_o)
  `CAR_ASSERT_KNOWN(wr_valid_known_a, wr_valid_o)
  `CAR_ASSERT(wr_known_a, wr_valid_o |-> !$isunknown(wr_o))
  `CAR_ASSERT(tri_known_a, tri_valid_o |-> !$isunknown(tri_o))
  `CAR_COVER(overflow_tri_chunks_c, overflow && item_tri_i && rec_fits)
  `CAR_COVER(overflow_tri_records_c, overflow && item_tri_i && !rec_fits)
  `CAR_COVER(overflow_token_c, overflow && item_token_i)
  `CAR_COVER(wait_for_credits_c, state_q == StateRun && item_tri_i && open_q && rec_fits && !chunks_fit && !pend_none)
  `CAR_COVER(fast_fit_with_pending_c, admit && !pend_none)
  `CAR_COVER(bank_busy_c, state_q == StateRun && need_pass && !open_q && !bank_free_i[bank_q])
  `CAR_COVER(empty_frame_pass_c, open_now && item_frame_end_i)
  `CAR_COVER(old_credit_c, unl_old || res_old)
  `CAR_COVER(credit_both_c, unlisted_valid_i && resolved_i)
  `CAR_COVER(skip_job_c, skip_take)
  `CAR_COVER(write_stall_c, wr_valid_o && !wr_ready_i)

endmodule
