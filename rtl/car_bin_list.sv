// Per-bin list append at one ref a cycle, pass-end flush walk and the two tail tables.
module car_bin_list
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned OpenLines = CarBinOpenLines
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  logic                     ref_valid_i,
  output logic                     ref_ready_o,
  input  car_bin_ref_t             ref_i,
  input  car_bin_pass_t [1:0]      bank_pass_i,

  output logic                     resolved_o,
  output logic                     resolved_alloc_o,

  output logic                     wr_valid_o,
  input  logic                     wr_ready_i,
  output car_bin_wr_beat_t         wr_o,

  output logic                     flush_done_o,
  output logic                     flush_bank_o,
  output logic [CarBinChunkIdxW:0] chunk_top_o,

  input  logic                     tail_rd_en_i,
  input  logic                     tail_rd_bank_i,
  input  car_bin_idx_t             tail_rd_bin_i,
  output car_bin_tail_t            tail_rd_o,

  output car_bin_list_events_t     events_o,
  output logic                     busy_o
);

  `include "car_assert.svh"

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned TailW = $bits(car_bin_tail_t);
  localparam logic [CarBinSlotW-1:0] SlotLink = CarBinSlotW'(CarBinLinkSlot);
  localparam logic [CarBinSlotW-1:0] SlotBeforeLink = CarBinSlotW'(CarBinLinkSlot - 1);

  typedef logic [CarBinChunkIdxW:0] chunk_count_t;

  // A triangle entry that would open a write beat of its own is held back in the bin's word
  // until the bin's next ref or end entry shares that beat with it.
  typedef struct packed {
    logic           held;         // the triangle entry of slot fill - 1 is not written yet
    car_bin_rec_t   held_record;
    car_prim_id_t   held_prim;
    car_bin_state_t state;
  } bin_word_t;

  localparam int unsigned StateW = $bits(bin_word_t);

  // PASS STATE
  logic            closing_q;     // a pass end is in, its flush is not done
  logic            flush_q;       // the pass end has left the state stage
  logic            fresh_q;       // no ref of the pass accepted yet
  logic            bank_q;
  chunk_count_t    next_chunk_q;  // the allocator's next chunk
  car_bin_num_t    grid_count;
  car_bin_addr_t   pool_base;
  car_bin_chunk_t  pool_cap;

  assign grid_count = bank_pass_i[bank_q].grid.count;
  assign pool_base  = bank_pass_i[bank_q].region.pool_base;
  assign pool_cap   = bank_pass_i[bank_q].region.pool_cap;

  // STAGE HANDSHAKES
  logic s1_valid_q;
  logic s1_pass_end_q;
  logic s1_fire;
  logic s1_tri_fire;
  logic lines_ready;
  logic accept;
  logic accept_tri;
  logic forward;
  logic walk_read;

  assign s1_fire     = s1_valid_q && lines_ready;
  assign s1_tri_fire = s1_fire && !s1_pass_end_q;
  assign ref_ready_o = !closing_q && (!s1_valid_q || s1_fire);
  assign accept      = ref_valid_i && ref_ready_o;
  assign accept_tri  = accept && (ref_i.kind == CarBinItemTri);

  // VALID BITS
  // A bin's state word is valid only after the bin's first ref of the pass, so the RAM never
  // needs clearing between passes.
  logic [CarBinMaxBins-1:0] state_valid_q;
  car_bin_idx_t             read_bin;
  logic                     read_valid;
  logic                     flush_finish;
  car_bin_idx_t             s1_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_valid_q <= '0;
    end else if (flush_finish) begin
      state_valid_q <= '0;
    end else if (s1_tri_fire) begin
      state_valid_q[s1_bin_q] <= 1'b1;
    end
  end

  // STATE RAM
  // The ref ahead writes its bin's word at the edge that accepts the next ref, so a ref of the
  // same bin skips the read and takes the word from the write-back register.
  car_bin_idx_t   walk_bin;
  bin_word_t      state_rdata;
  bin_word_t      state_wdata;

  assign forward    = accept_tri && s1_tri_fire && (s1_bin_q == ref_i.bin);
  assign read_bin   = walk_read ? walk_bin : ref_i.bin;
  assign read_valid = state_valid_q[read_bin];

  car_ram_1r1w #(
    .Width (StateW),
    .Depth (CarBinMaxBins)
  ) u_state_ram (
    .clk_i   (clk_i),
    .we_i    (s1_tri_fire),
    .waddr_i (s1_bin_q),
    .wdata_i (state_wdata),
    .re_i    ((accept_tri && !forward) || walk_read),
    .raddr_i (read_bin),
    .rdata_o (state_rdata)
  );

  // STATE STAGE REGISTER
  logic           s1_bank_q;
  car_bin_rec_t   s1_record_q;
  car_prim_id_t   s1_prim_q;
  car_bin_tok_t   s1_token_q;
  logic           s1_forward_q;
  logic           s1_stored_q;   // the RAM word is valid
  bin_word_t      writeback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_pass_end_q <= 1'b0;
    end else if (!s1_valid_q || s1_fire) begin
      s1_valid_q    <= accept;
      s1_pass_end_q <= accept && (ref_i.kind != CarBinItemTri);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_bank_q    <= ref_i.bank;
      s1_bin_q     <= ref_i.bin;
      s1_record_q  <= ref_i.record;
      s1_prim_q    <= ref_i.prim_id;
      s1_token_q   <= ref_i.token;
      s1_forward_q <= forward;
      s1_stored_q  <= read_valid;
    end
    if (s1_tri_fire) begin
      writeback_q <= state_wdata;
    end
  end

  // ENTRIES OF ONE REF
  bin_word_t             current;
  logic                  first_ref;
  logic                  need_state;
  logic                  held;
  logic                  hold;
  logic [CarBinSlotW-1:0] fill;
  car_bin_chunk_t        new_chunk;
  logic                  alloc;
  car_bin_entry_t        tri_entry;
  car_bin_entry_t        state_entry;
  car_bin_entry_t        link_entry;
  car_bin_entry_t        held_entry;
  logic [CarBinSlotW-1:0] slot;
  logic [1:0]            count;
  car_bin_entry_t [2:0]  entries;
  car_bin_chunk_t        next_chunk;
  logic [2:0]            next_line;
  logic [1:0]            next_count;
  car_bin_entry_t [1:0]  next_entries;

  always_comb begin
    if (s1_forward_q) begin
      current = writeback_q;
    end else if (s1_stored_q) begin
      current = state_rdata;
    end else begin
      current = '{held: 1'b0, held_record: '0, held_prim: '0,
                  state: '{last_tok: '0, fill: '0, tail: car_bin_chunk_t'(s1_bin_q)}};
    end
  end

  assign first_ref  = !s1_forward_q && !s1_stored_q;
  assign need_state = first_ref || (current.state.last_tok != s1_token_q);
  assign held       = current.held;
  assign fill       = current.state.fill;
  assign new_chunk  = car_bin_chunk_t'(next_chunk_q);

  assign tri_entry   = '{kind: CarBinEntryTri, zero: '0, record: s1_record_q, value: s1_prim_q};
  assign state_entry = '{kind: CarBinEntryState, zero: '0, record: '0, value: 32'(s1_token_q)};
  assign link_entry  = '{kind: CarBinEntryLink, zero: '0, record: '0, value: 32'(new_chunk)};
  assign held_entry  = '{kind: CarBinEntryTri, zero: '0, record: current.held_record,
                         value: current.held_prim};

  // A held entry sits in the first slot of a beat, so fill mod 4 is 1 and the ref needs
  // neither a link nor a second line. Without one, the triangle entry is held whenever it
  // would open a beat behind another entry of the ref.
  always_comb begin
    slot         = fill;
    count        = 2'd1;
    entries      = {tri_entry, tri_entry, tri_entry};
    next_chunk   = current.state.tail;
    next_line    = fill[5:3] + 3'd1;
    next_count   = 2'd0;
    next_entries = {tri_entry, tri_entry};
    alloc        = 1'b0;
    hold         = 1'b0;
    state_wdata  = '{held: 1'b0, held_record: s1_record_q, held_prim: s1_prim_q,
                     state: '{last_tok: need_state ? s1_token_q : current.state.last_tok,
                              fill: fill + 1'b1, tail: current.state.tail}};

    if (held) begin
      // Held entry first, in the beat that the ref fills up
      slot       = fill - 1'b1;
      count      = need_state ? 2'd3 : 2'd2;
      entries[0] = held_entry;
      entries[1] = need_state ? state_entry : tri_entry;
      state_wdata.state.fill = need_state ? fill + 6'd2 : fill + 6'd1;
    end else if (fill == SlotLink) begin
      // Link, then the entries from slot 0 of the new chunk, a lone triangle entry held
      entries[0]   = link_entry;
      next_chunk   = new_chunk;
      next_line    = 3'd0;
      next_count   = need_state ? 2'd2 : 2'd0;
      next_entries = {tri_entry, state_entry};
      alloc        = 1'b1;
      hold         = !need_state;
      state_wdata.state.fill = need_state ? 6'd2 : 6'd1;
      state_wdata.state.tail = new_chunk;
    end else if (need_state && fill == SlotBeforeLink) begin
      // State entry and link end the chunk, the triangle entry is held for slot 0 of the new one
      count        = 2'd2;
      entries      = {tri_entry, link_entry, state_entry};
      next_chunk   = new_chunk;
      next_line    = 3'd0;
      alloc        = 1'b1;
      hold         = 1'b1;
      state_wdata.state.fill = 6'd1;
      state_wdata.state.tail = new_chunk;
    end else if (need_state && fill[1:0] == 2'd3) begin
      // State entry ends a beat, the triangle entry is held for the next one
      entries[0]  = state_entry;
      hold        = 1'b1;
      state_wdata.state.fill = fill + 6'd2;
    end else if (need_state) begin
      count       = 2'd2;
      entries     = {tri_entry, tri_entry, state_entry};
      state_wdata.state.fill = fill + 6'd2;
    end
    state_wdata.held = hold;
  end

  // ALLOCATOR
  // The pass's first item, a ref or its pass end, loads N. It cannot allocate, so the load never
  // meets an increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= 1'b1;
      bank_q       <= 1'b0;
      next_chunk_q <= '0;
    end else begin
      if (accept) begin
        bank_q  <= ref_i.bank;
        fresh_q <= 1'b0;
      end
      if (accept && fresh_q) begin
        next_chunk_q <= chunk_count_t'(bank_pass_i[ref_i.bank].grid.count);
      end else if (s1_tri_fire && alloc) begin
        next_chunk_q <= next_chunk_q + 1'b1;
      end
      if (flush_finish) begin
        fresh_q <= 1'b1;
      end
    end
  end

  // LINE BUFFER
  logic                 lines_empty;
  logic                 lines_busy;
  logic                 lines_a_push;
  car_bin_chunk_t       lines_a_chunk;
  logic [2:0]           lines_a_line;
  logic [7:0]           lines_a_mask;
  car_bin_entry_t [7:0] lines_a_data;
  logic                 b_push;
  car_bin_chunk_t       b_chunk;
  logic [2:0]           b_line;
  logic [7:0]           b_mask;
  car_bin_entry_t [7:0] b_data;
  logic                 a_full;
  logic                 b_full;
  logic                 walk_end_push;
  logic                 walk_hit;
  logic [7:0]           walk_mask;
  car_bin_entry_t [7:0] walk_data;

  car_bin_list_lines #(
    .OpenLines (OpenLines)
  ) u_lines (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (s1_valid_q && !s1_pass_end_q),
    .in_ready_o      (lines_ready),
    .in_bin_i        (s1_bin_q),
    .in_chunk_i      (current.state.tail),
    .in_slot_i       (slot),
    .in_count_i      (count),
    .in_entry_i      (entries),
    .in_next_chunk_i (next_chunk),
    .in_next_line_i  (next_line),
    .in_next_count_i (next_count),
    .in_next_entry_i (next_entries),
    .walk_read_i     (walk_read),
    .walk_bin_i      (walk_bin),
    .walk_take_i     (walk_end_push),
    .walk_chunk_i    (state_rdata.state.tail),
    .walk_line_i     (state_rdata.state.fill[5:3]),
    .walk_hit_o      (walk_hit),
    .walk_mask_o     (walk_mask),
    .walk_data_o     (walk_data),
    .empty_o         (lines_empty),
    .a_push_o        (lines_a_push),
    .a_chunk_o       (lines_a_chunk),
    .a_line_o        (lines_a_line),
    .a_mask_o        (lines_a_mask),
    .a_data_o        (lines_a_data),
    .a_full_i        (a_full),
    .b_push_o        (b_push),
    .b_chunk_o       (b_chunk),
    .b_line_o        (b_line),
    .b_mask_o        (b_mask),
    .b_data_o        (b_data),
    .b_full_i        (b_full),
    .busy_o          (lines_busy)
  );

  // FLUSH WALK
  // The walk reads one bin's state a cycle. In the next cycle a bin with a list sends its end
  // entry to queue A, merged with its held entry and its open line if it has them, and every bin
  // gets its tail word. An open line holds the bin's last written entry and is not complete, so
  // the end entry always falls into it, and the flush costs no beat beyond the end entries.
  car_bin_num_t   walk_next_q;
  logic           walk_valid_q;   // the state of walk_out_bin_q is on the RAM output
  logic           walk_stored_q;
  car_bin_idx_t   walk_out_bin_q;
  logic           walk_step;
  car_bin_tail_t  tail_word;
  logic           out_idle;

  assign walk_step     = walk_valid_q && (!walk_stored_q || !a_full);
  assign walk_end_push = walk_step && walk_stored_q;
  assign walk_read     = flush_q && (walk_next_q < grid_count) && (!walk_valid_q || walk_step);
  assign flush_finish  = flush_q && (walk_next_q == grid_count) && !walk_valid_q &&
                         lines_empty && out_idle;

  assign tail_word = walk_stored_q ?
                     '{nonempty: 1'b1, fill: {1'b0, state_rdata.state.fill} + 7'd1,
                       tail: state_rdata.state.tail} :
                     '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q    <= 1'b0;
      flush_q      <= 1'b0;
      walk_next_q  <= '0;
      walk_valid_q <= 1'b0;
    end else begin
      if (accept && ref_i.kind != CarBinItemTri) begin
        closing_q <= 1'b1;
      end
      if (s1_fire && s1_pass_end_q) begin
        flush_q <= 1'b1;
      end
      if (walk_read) begin
        walk_next_q <= walk_next_q + 1'b1;
      end
      if (walk_read) begin
        walk_valid_q <= 1'b1;
      end else if (walk_step) begin
        walk_valid_q <= 1'b0;
      end
      if (flush_finish) begin
        closing_q   <= 1'b0;
        flush_q     <= 1'b0;
        walk_next_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_read) begin
      walk_stored_q  <= read_valid;
      walk_out_bin_q <= read_bin;
    end
  end

  assign walk_bin = car_bin_idx_t'(walk_next_q);

  // TAIL TABLES
  // A bank's table is written only by the flush walk of its own pass and read only while the bank
  // replays, which never overlap, so one port serves both. The other bank's replay can run beside
  // the walk.
  car_bin_tail_t [1:0] tail_rdata;
  logic                tail_rd_bank_q;

  for (genvar k = 0; k < 2; k++) begin : g_tail
    logic tail_we;

    assign tail_we = walk_step && (bank_q == 1'(k));

    car_ram_1rw #(
      .Width (TailW),
      .Depth (CarBinMaxBins)
    ) u_tail_ram (
      .clk_i   (clk_i),
      .we_i    (tail_we),
      .re_i    (tail_rd_en_i && (tail_rd_bank_i == 1'(k))),
      .addr_i  (tail_we ? walk_out_bin_q : tail_rd_bin_i),
      .wdata_i (tail_word),
      .rdata_o (tail_rdata[k])
    );
  end

  always_ff @(posedge clk_i) begin
    if (tail_rd_en_i) begin
      tail_rd_bank_q <= tail_rd_bank_i;
    end
  end

  assign tail_rd_o = tail_rdata[tail_rd_bank_q];

  // WRITE QUEUES AND BEATS
  // Queue A takes completed lines from the line buffer and, during the flush, end entries.
  logic                 a_push;
  car_bin_chunk_t       a_chunk;
  logic [2:0]           a_line;
  logic [7:0]           a_mask;
  car_bin_entry_t [7:0] a_data;
  car_bin_entry_t       end_entry;
  car_bin_entry_t       walk_held_entry;
  logic [7:0]           end_mask;
  logic [7:0]           walk_held_mask;
  logic [7:0]           end_line_mask;
  car_bin_entry_t [7:0] end_line_data;

  assign end_entry       = '{kind: CarBinEntryEnd, zero: '0, record: '0, value: '0};
  assign walk_held_entry = '{kind: CarBinEntryTri, zero: '0, record: state_rdata.held_record,
                             value: state_rdata.held_prim};
  assign end_mask        = 8'd1 << state_rdata.state.fill[2:0];
  assign walk_held_mask  = state_rdata.held ? (end_mask >> 1) : '0;

  always_comb begin
    end_line_mask = end_mask | walk_held_mask | (walk_hit ? walk_mask : '0);
    for (int e = 0; e < 8; e++) begin
      if (end_mask[e]) begin
        end_line_data[e] = end_entry;
      end else if (walk_held_mask[e]) begin
        end_line_data[e] = walk_held_entry;
      end else begin
        end_line_data[e] = walk_data[e];
      end
    end
  end

  assign a_push    = lines_a_push || walk_end_push;
  assign a_chunk   = walk_end_push ? state_rdata.state.tail : lines_a_chunk;
  assign a_line    = walk_end_push ? state_rdata.state.fill[5:3] : lines_a_line;
  assign a_mask    = walk_end_push ? end_line_mask : lines_a_mask;
  assign a_data    = walk_end_push ? end_line_data : lines_a_data;

  car_bin_list_out #(
    .QueueDepth (QueueDepth)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .a_push_i    (a_push),
    .a_chunk_i   (a_chunk),
    .a_line_i    (a_line),
    .a_mask_i    (a_mask),
    .a_data_i    (a_data),
    .a_full_o    (a_full),
    .b_push_i    (b_push),
    .b_chunk_i   (b_chunk),
    .b_line_i    (b_line),
    .b_mask_i    (b_mask),
    .b_data_i    (b_data),
    .b_full_o    (b_full),
    .bank_i      (bank_q),
    .pool_base_i (pool_base),
    .wr_valid_o  (wr_valid_o),
    .wr_ready_i  (wr_ready_i),
    .wr_o        (wr_o),
    .idle_o      (out_idle)
  );

  // RESULTS AND EVENTS
  logic [1:0] ref_entries;

  // Entries that the ref itself adds, held or not
  assign ref_entries = 2'd1 + 2'(need_state) + 2'(alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_o       <= 1'b0;
      resolved_alloc_o <= 1'b0;
      flush_done_o     <= 1'b0;
      events_o         <= '0;
    end else begin
      resolved_o       <= s1_tri_fire;
      resolved_alloc_o <= s1_tri_fire && alloc;
      flush_done_o     <= flush_finish;
      events_o.listed  <= s1_tri_fire;
      events_o.entries <= s1_tri_fire ? ref_entries : 2'(walk_end_push);
      events_o.chunk   <= s1_tri_fire && alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_finish) begin
      flush_bank_o <= bank_q;
      chunk_top_o  <= next_chunk_q;
    end
  end

  assign busy_o = s1_valid_q || closing_q || lines_busy || !out_idle || resolved_o ||
                  flush_done_o || (events_o != '0);

  // The frame-end flag of a pass end is the bank unit's business.
  logic unused_last_pass;

  assign unused_last_pass = ref_i.last_pass;

  // CHECKS
  `CAR_ASSERT(list_ref_bin_a, accept_tri |-> 32'(ref_i.bin) < 32'(bank_pass_i[ref_i.bank].grid.count))
  `CAR_ASSERT(list_ref_bank_a, accept && !fresh_q |-> ref_i.bank == bank_q)
  `CAR_ASSERT(list_ref_kind_a, ref_valid_i |-> ref_i.kind inside {CarBinItemTri, CarBinItemPassEnd})
  `CAR_ASSERT(list_pool_a, s1_tri_fire && alloc |->
              next_chunk_q < chunk_count_t'(pool_cap))
  `CAR_ASSERT(list_fresh_no_alloc_a, accept && fresh_q |-> !(s1_tri_fire && alloc))
  `CAR_ASSERT(list_walk_alone_a, walk_read |-> !s1_valid_q && !accept)
  `CAR_ASSERT(list_flush_after_refs_a, flush_q |-> !s1_valid_q)
  `CAR_ASSERT(list_walk_range_a, walk_next_q <= grid_count || !flush_q)
  `CAR_ASSERT(list_fill_range_a, s1_tri_fire |-> state_wdata.state.fill != '0)
  `CAR_ASSERT(list_held_slot_a, s1_tri_fire && held |-> fill[1:0] == 2'd1)
  `CAR_ASSERT(list_hold_slot_a, s1_tri_fire && hold |-> state_wdata.state.fill[1:0] == 2'd1)
  `CAR_ASSERT(list_walk_held_slot_a, walk_end_push && state_rdata.held |->
              state_rdata.state.fill[1:0] == 2'd1)
  `CAR_ASSERT(list_a_one_source_a, !(lines_a_push && walk_end_push))
  `CAR_ASSERT(list_walk_hit_listed_a, walk_valid_q && walk_hit |-> walk_stored_q)
  `CAR_ASSERT(list_end_after_line_a, walk_end_push && walk_hit |->
              (walk_mask & (end_mask | walk_held_mask)) == '0 &&
              walk_mask[state_rdata.state.fill[2:0] - 3'd1 - 3'(state_rdata.held)])
  `CAR_ASSERT(list_lines_taken_a, flush_q && walk_next_q == grid_count && !walk_valid_q |->
              lines_empty)
  `CAR_ASSERT(list_s1_bank_a, s1_valid_q |-> s1_bank_q == bank_q)
  `CAR_ASSERT_KNOWN(list_ready_known_a, ref_ready_o)
  `CAR_ASSERT_KNOWN(list_flush_known_a, flush_done_o)
  `CAR_COVER(list_forward_c, forward)
  `CAR_COVER(list_first_ref_c, s1_tri_fire && first_ref)
  `CAR_COVER(list_token_change_c, s1_tri_fire && !first_ref && need_state)
  `CAR_COVER(list_link_state_tri_c, s1_tri_fire && fill == SlotLink && need_state)
  `CAR_COVER(list_link_tri_c, s1_tri_fire && fill == SlotLink && !need_state)
  `CAR_COVER(list_state_link_tri_c, s1_tri_fire && need_state && fill == SlotBeforeLink)
  `CAR_COVER(list_line_cross_c, s1_tri_fire && need_state && fill[2:0] == 3'd7 && fill != SlotLink)
  `CAR_COVER(list_hold_beat_c, s1_tri_fire && hold && fill[2:0] == 3'd3)
  `CAR_COVER(list_hold_state_link_c, s1_tri_fire && hold && fill == SlotBeforeLink)
  `CAR_COVER(list_hold_link_c, s1_tri_fire && hold && fill == SlotLink)
  `CAR_COVER(list_held_tri_c, s1_tri_fire && held && !need_state)
  `CAR_COVER(list_held_state_tri_c, s1_tri_fire && held && need_state)
  `CAR_COVER(list_held_forward_c, s1_tri_fire && held && s1_forward_q)
  `CAR_COVER(list_end_held_c, walk_end_push && state_rdata.held && !walk_hit)
  `CAR_COVER(list_end_held_line_c, walk_end_push && state_rdata.held && walk_hit)
  `CAR_COVER(list_end_in_link_slot_c, walk_end_push && state_rdata.state.fill == SlotLink)
  `CAR_COVER(list_end_in_open_line_c, walk_end_push && walk_hit)
  `CAR_COVER(list_end_alone_c, walk_end_push && !walk_hit)
  `CAR_COVER(list_empty_bin_c, walk_step && !walk_stored_q)
  `CAR_COVER(list_ref_waits_flush_c, ref_valid_i && closing_q)
  `CAR_COVER(list_no_chunk_pass_c, flush_finish && next_chunk_q == chunk_count_t'(grid_count))
  `CAR_COVER(list_flush_beside_replay_c, walk_step && tail_rd_en_i && tail_rd_bank_i != bank_q)

endmodule
