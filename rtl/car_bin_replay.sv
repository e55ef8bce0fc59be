// Ordered replay of the ready banks as bin tokens, tokens and triangles.
module car_bin_replay
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_replay_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  car_bin_bank_e [1:0]        bank_state_i,
  input  car_bin_pass_t [1:0]        bank_pass_i,
  output logic                       replay_start_o,
  output logic                       replay_done_o,
  output logic                       replay_bank_o,

  output logic                       tail_rd_en_o,
  output logic                       tail_rd_bank_o,
  output car_bin_idx_t               tail_rd_bin_o,
  input  car_bin_tail_t              tail_rd_i,

  output logic                       chunk_req_valid_o,
  input  logic                       chunk_req_ready_i,
  output car_bin_rd_req_t            chunk_req_o,
  input  logic                       chunk_beat_valid_i,
  output logic                       chunk_beat_ready_o,
  input  car_bin_rd_beat_t           chunk_beat_i,

  output logic                       data_req_valid_o,
  input  logic                       data_req_ready_i,
  output car_bin_rd_req_t            data_req_o,
  input  logic                       data_beat_valid_i,
  output logic                       data_beat_ready_o,
  input  car_bin_rd_beat_t           data_beat_i,

  output logic                       m_axis_tvalid_o,
  input  logic                       m_axis_tready_i,
  output logic [CarAxisDataW-1:0]    m_axis_tdata_o,
  output logic [CarBinOutUserW-1:0]  m_axis_tuser_o,
  output logic                       m_axis_tlast_o,

  output logic                       rd_err_o,
  output logic                       list_err_o,
  output logic                       busy_o
);

  `include "car_assert.svh"

  typedef enum logic [2:0] {
    SeqIdle  = 3'd0,
    SeqBins  = 3'd1,   // one bin a cycle, its head chunk read with it
    SeqLink  = 3'd2,   // waiting for the link of a chunk that is not the tail
    SeqFrame = 3'd3,   // frame-end token after the last pass of a frame
    SeqEnd   = 3'd4,
    SeqWait  = 3'd5    // until the emitter has every item of the bank
  } seq_e;

  // SEQUENCER STATE
  seq_e             seq_q;
  logic             next_bank_q;
  logic             bank_q;
  logic             tail_ok_q;     // tail_rd_i holds the word of bin_q
  car_bin_idx_t     bin_q;
  car_bin_addr_t    bin_addr_q;    // head chunk of bin_q
  car_bin_coord_t   bx_q;
  car_bin_coord_t   by_q;
  car_replay_coord_t x0_q;
  car_replay_coord_t y0_q;
  car_bin_chunk_t   list_tail_q;
  logic [CarBinFillW-1:0] list_fill_q;
  car_replay_bin_t  list_bin_q;

  // Chunk read request register
  logic             creq_valid_q;
  car_bin_rd_req_t  creq_q;

  // The pass record is complete and unchanging once its bank is ready, so a copy is taken at
  // replay_start to keep the bank unit's outputs off the address adders.
  car_bin_pass_t    pass_q;
  car_bin_pass_t    pass;
  car_bin_grid_t    grid;

  assign pass = pass_q;
  assign grid = pass.grid;

  // LINKS FROM THE DECODER
  logic             link_valid;
  logic             link_end;
  car_bin_chunk_t   link_chunk;
  logic             link_ready;

  // JOB QUEUE
  logic             job_push;
  car_replay_job_t  job_in;
  logic             job_full;
  logic             job_pop;
  car_replay_job_t  job_head;
  logic             job_empty;

  // BIN RECTANGLE
  car_replay_coord_t bin_w;
  car_replay_coord_t bin_h;
  car_replay_coord_t x_end;
  car_replay_coord_t y_end;
  logic [CarBinSizeW:0] x_next;
  logic [CarBinSizeW:0] y_next;
  car_replay_bin_t  bin_fields;
  logic             last_bin;
  logic             last_col;

  always_comb begin
    bin_w  = car_replay_coord_t'(1) << grid.log2_bw;
    bin_h  = car_replay_coord_t'(1) << grid.log2_bh;
    x_end  = car_replay_coord_t'(grid.x0) + grid.w;
    y_end  = car_replay_coord_t'(grid.y0) + grid.h;
    x_next = {1'b0, x0_q} + {1'b0, bin_w};
    y_next = {1'b0, y0_q} + {1'b0, bin_h};
    bin_fields.empty = !tail_rd_i.nonempty;
    bin_fields.bin   = bin_q;
    bin_fields.x0    = x0_q;
    bin_fields.y0    = y0_q;
    bin_fields.x1    = (x_next > {1'b0, x_end}) ? x_end : x_next[CarBinSizeW-1:0];
    bin_fields.y1    = (y_next > {1'b0, y_end}) ? y_end : y_next[CarBinSizeW-1:0];
    last_col = bx_q == grid.bins_x1;
    last_bin = car_bin_num_t'(bin_q) == grid.count - 1'b1;
  end

  // SEQUENCER
  logic             creq_free;
  logic             start;
  logic             bin_step;      // the current bin is done, move to the next
  logic             head_go;
  logic             link_go;
  car_bin_chunk_t   req_chunk;
  car_bin_chunk_t   req_tail;
  logic [CarBinFillW-1:0] req_fill;
  logic             replay_done;

  assign creq_free = !creq_valid_q || chunk_req_ready_i;
  assign start     = (seq_q == SeqIdle) && (bank_state_i[next_bank_q] == CarBankReady);

  always_comb begin
    bin_step   = 1'b0;
    head_go    = 1'b0;
    link_go    = 1'b0;
    link_ready = 1'b0;
    job_push   = 1'b0;
    job_in     = '{kind: CarJobEmpty, bin: bin_fields, chunk: car_bin_chunk_t'(bin_q),
                   tail: tail_rd_i.tail, fill: tail_rd_i.fill};
    req_chunk  = car_bin_chunk_t'(bin_q);
    req_tail   = tail_rd_i.tail;
    req_fill   = tail_rd_i.fill;

    unique case (seq_q)
      SeqBins: begin
        if (tail_ok_q && !job_full) begin
          if (!tail_rd_i.nonempty) begin
            job_push = 1'b1;
            bin_step = 1'b1;
          end else if (creq_free) begin
            job_in.kind = CarJobHead;
            job_push    = 1'b1;
            head_go     = 1'b1;
            bin_step    = tail_rd_i.tail == car_bin_chunk_t'(bin_q);
          end
        end
      end
      SeqLink: begin
        job_in.kind = CarJobCont;
        job_in.bin  = list_bin_q;
        job_in.tail = list_tail_q;
        job_in.fill = list_fill_q;
        req_tail    = list_tail_q;
        req_fill    = list_fill_q;
        job_in.chunk = link_chunk;
        req_chunk   = link_chunk;
        if (link_valid) begin
          if (link_end) begin
            link_ready = 1'b1;
            bin_step   = 1'b1;
          end else if (creq_free && !job_full) begin
            link_ready = 1'b1;
            link_go    = 1'b1;
            job_push   = 1'b1;
            bin_step   = link_chunk == list_tail_q;
          end
        end
      end
      SeqFrame: begin
        job_in.kind = CarJobFrameEnd;
        job_push    = !job_full;
      end
      SeqEnd: begin
        job_in.kind = CarJobBankEnd;
        job_push    = !job_full;
      end
      default: begin
      end
    endcase
  end

  // Tail table reads: bin 0 once the bank replays, then the next bin as each bin is done
  always_comb begin
    tail_rd_en_o   = 1'b0;
    tail_rd_bank_o = bank_q;
    tail_rd_bin_o  = bin_q;
    if (seq_q == SeqBins && !tail_ok_q) begin
      tail_rd_en_o = 1'b1;
    end else if (bin_step && !last_bin) begin
      tail_rd_en_o  = 1'b1;
      tail_rd_bin_o = bin_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q       <= SeqIdle;
      next_bank_q <= 1'b0;
      bank_q      <= 1'b0;
      tail_ok_q   <= 1'b0;
    end else begin
      unique case (seq_q)
        SeqIdle: begin
          if (start) begin
            seq_q     <= SeqBins;
            bank_q    <= next_bank_q;
            tail_ok_q <= 1'b0;
          end
        end
        SeqBins, SeqLink: begin
          if (seq_q == SeqBins && !tail_ok_q) begin
            tail_ok_q <= 1'b1;
          end
          if (bin_step) begin
            seq_q <= last_bin ? (pass.last ? SeqFrame : SeqEnd) : SeqBins;
          end else if (head_go) begin
            seq_q <= SeqLink;
          end
        end
        SeqFrame: begin
          if (job_push) begin
            seq_q <= SeqEnd;
          end
        end
        SeqEnd: begin
          if (job_push) begin
            seq_q <= SeqWait;
          end
        end
        SeqWait: begin
          if (replay_done) begin
            seq_q       <= SeqIdle;
            next_bank_q <= !next_bank_q;
          end
        end
        default: begin
          seq_q <= SeqIdle;
        end
      endcase
    end
  end

  // Bin position and the list being chained
  always_ff @(posedge clk_i) begin
    if (start) begin
      pass_q <= bank_pass_i[next_bank_q];
      bin_q <= '0;
      bin_addr_q <= bank_pass_i[next_bank_q].region.pool_base;
      bx_q  <= '0;
      by_q  <= '0;
      x0_q  <= car_replay_coord_t'(bank_pass_i[next_bank_q].grid.x0);
      y0_q  <= car_replay_coord_t'(bank_pass_i[next_bank_q].grid.y0);
    end else if (bin_step && !last_bin) begin
      bin_q <= bin_q + 1'b1;
      bin_addr_q <= {bin_addr_q[CarBinAddrW-1:CarBinChunkShift] + 1'b1, CarBinChunkShift'(0)};
      if (last_col) begin
        bx_q <= '0;
        by_q <= by_q + 1'b1;
        x0_q <= car_replay_coord_t'(grid.x0);
        y0_q <= y_next[CarBinSizeW-1:0];
      end else begin
        bx_q <= bx_q + 1'b1;
        x0_q <= x_next[CarBinSizeW-1:0];
      end
    end
    if (head_go) begin
      list_tail_q <= tail_rd_i.tail;
      list_fill_q <= tail_rd_i.fill;
      list_bin_q  <= bin_fields;
    end
  end

  // CHUNK READS
  // A tail chunk is read only as far as its last entry, ceil(fill / 4) beats.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      creq_valid_q <= 1'b0;
    end else if (head_go || link_go) begin
      creq_valid_q <= 1'b1;
    end else if (chunk_req_ready_i) begin
      creq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_go || link_go) begin
      creq_q.addr <= (seq_q == SeqLink) ?
                     {pass.region.pool_base[CarBinAddrW-1:CarBinChunkShift] +
                      (CarBinAddrW - CarBinChunkShift)'(link_chunk), CarBinChunkShift'(0)} :
                     bin_addr_q;
      creq_q.len  <= (req_chunk == req_tail) ? 4'((req_fill - 1'b1) >> 2) :
                                               4'(CarBinChunkBeats - 1);
    end
  end

  // The pool base is chunk-aligned in every configuration that the register check accepts, so
  // the address add starts at the chunk bit. A head chunk's address is kept beside bin_q, so the
  // only add left takes the link chunk straight from its register.
  `CAR_ASSERT(bin_addr_a, seq_q == SeqBins |->
              bin_addr_q == {pass.region.pool_base[CarBinAddrW-1:CarBinChunkShift] +
                             (CarBinAddrW - CarBinChunkShift)'(bin_q), CarBinChunkShift'(0)})
  `CAR_ASSERT(pool_aligned_a,
              (head_go || link_go) |-> pass.region.pool_base[CarBinChunkShift-1:0] == '0)

  assign chunk_req_valid_o = creq_valid_q;
  assign chunk_req_o       = creq_q;

  car_fifo #(
    .Width ($bits(car_replay_job_t)),
    .Depth (CarReplayJobDepth)
  ) u_jobs (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (job_push),
    .data_i  (job_in),
    .full_o  (job_full),
    .pop_i   (job_pop),
    .head_o  (job_head),
    .empty_o (job_empty)
  );

  // ENTRY DECODER
  logic             item_push;
  car_replay_item_t item_in;
  logic             item_full;
  logic             decode_busy;

  car_bin_replay_decode u_decode (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pass_i        (pass),
    .job_valid_i   (!job_empty),
    .job_i         (job_head),
    .job_pop_o     (job_pop),
    .beat_valid_i  (chunk_beat_valid_i),
    .beat_i        (chunk_beat_i),
    .beat_pop_o    (chunk_beat_ready_o),
    .item_push_o   (item_push),
    .item_o        (item_in),
    .item_full_i   (item_full),
    .link_valid_o  (link_valid),
    .link_end_o    (link_end),
    .link_chunk_o  (link_chunk),
    .link_ready_i  (link_ready),
    .busy_o        (decode_busy)
  );

  // DATA READS AND OUTPUT
  logic             emit_busy;

  car_bin_replay_emit u_emit (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pass_i            (pass),
    .item_push_i       (item_push),
    .item_i            (item_in),
    .item_full_o       (item_full),
    .data_req_valid_o  (data_req_valid_o),
    .data_req_ready_i  (data_req_ready_i),
    .data_req_o        (data_req_o),
    .data_beat_valid_i (data_beat_valid_i),
    .data_beat_ready_o (data_beat_ready_o),
    .data_beat_i       (data_beat_i),
    .m_axis_tvalid_o   (m_axis_tvalid_o),
    .m_axis_tready_i   (m_axis_tready_i),
    .m_axis_tdata_o    (m_axis_tdata_o),
    .m_axis_tuser_o    (m_axis_tuser_o),
    .m_axis_tlast_o    (m_axis_tlast_o),
    .bank_done_o       (replay_done),
    .rd_err_o          (rd_err_o),
    .list_err_o        (list_err_o),
    .busy_o            (emit_busy)
  );

  // EVENTS
  assign replay_start_o = start;
  assign replay_done_o  = replay_done;
  assign replay_bank_o  = start ? next_bank_q : bank_q;
  assign busy_o         = (seq_q != SeqIdle) || creq_valid_q || !job_empty || decode_busy ||
                          emit_busy;

  // CHECKS
  `CAR_ASSERT(done_while_waiting_a, replay_done |-> seq_q == SeqWait)
  `CAR_ASSERT(link_while_chaining_a, link_valid |-> seq_q == SeqLink)
  `CAR_ASSERT(replayed_bank_a, seq_q != SeqIdle |-> bank_state_i[bank_q] == CarBankReplaying)
  `CAR_ASSERT(job_no_overflow_a, job_push |-> !job_full)
  `CAR_ASSERT(chunk_in_pool_a, head_go || link_go |->
              {1'b0, req_chunk} < pass.chunk_top && req_chunk <= req_tail)
  `CAR_ASSERT(tail_read_replaying_a, tail_rd_en_o |->
              bank_state_i[tail_rd_bank_o] == CarBankReplaying)
  `CAR_ASSERT(chunk_req_hold_a, chunk_req_valid_o && !chunk_req_ready_i |=>
              chunk_req_valid_o && $stable(chunk_req_o))
  `CAR_ASSERT_KNOWN(out_valid_known_a, m_axis_tvalid_o)
  `CAR_ASSERT_KNOWN(seq_known_a, seq_q)

  `CAR_COVER(empty_bin_c, seq_q == SeqBins && job_push && !tail_rd_i.nonempty)
  `CAR_COVER(chained_list_c, link_go)
  `CAR_COVER(list_ended_early_c, link_valid && link_end)
  `CAR_COVER(frame_end_c, seq_q == SeqFrame && job_push)
  `CAR_COVER(bank_b_c, start && next_bank_q)

endmodule
