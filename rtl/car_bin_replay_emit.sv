// Data reads of the decoded entries and the output beats that they make, in list order.
module car_bin_replay_emit
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_replay_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  car_bin_pass_t              pass_i,

  input  logic                       item_push_i,
  input  car_replay_item_t           item_i,
  output logic                       item_full_o,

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

  output logic                       bank_done_o,
  output logic                       rd_err_o,
  output logic                       list_err_o,
  output logic                       busy_o
);

  `include "car_assert.svh"

  localparam int unsigned FreeW = $clog2(CarReplayOutDepth + 1);

  // DECODED ENTRIES
  logic             pend_empty;
  logic             pend_pop;
  car_replay_item_t pend_head;

  car_fifo #(
    .Width ($bits(car_replay_item_t)),
    .Depth (CarReplayItemDepth)
  ) u_pending (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (item_push_i),
    .data_i  (item_i),
    .full_o  (item_full_o),
    .pop_i   (pend_pop),
    .head_o  (pend_head),
    .empty_o (pend_empty)
  );

  // READ ISSUE
  logic             iss_valid_q;
  logic             iss_read_q;
  car_replay_item_t iss_item_q;
  logic             iss_tri_q;
  car_bin_addr_t    iss_rec_addr_q;
  car_bin_addr_t    iss_tok_addr_q;
  logic             iss_go;
  logic             iss_load;
  logic             wait_full;
  logic             head_tri;
  logic             head_state;

  assign head_tri   = pend_head.kind == CarItemTri;
  assign head_state = pend_head.kind == CarItemState;
  assign iss_go     = iss_valid_q && !wait_full && (!iss_read_q || data_req_ready_i);
  assign iss_load   = !iss_valid_q || iss_go;
  assign pend_pop   = iss_load && !pend_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (iss_load) begin
      iss_valid_q <= !pend_empty;
    end
  end

  // Both addresses are registered and the kind picks one behind the flops. A choice ahead of the
  // flops let synthesis share one adder behind it, with the kind decode in front of the carry.
  car_bin_addr_t rec_addr;
  car_bin_addr_t tok_addr;

  assign rec_addr = pass_i.region.rec_base +
                    (car_bin_addr_t'(car_replay_index(pend_head.data)) << CarBinRecShift);
  assign tok_addr = pass_i.region.tok_base +
                    (car_bin_addr_t'(car_replay_index(pend_head.data)) << CarBinTokShift);

  always_ff @(posedge clk_i) begin
    if (pend_pop) begin
      iss_item_q     <= pend_head;
      iss_read_q     <= head_tri || head_state;
      iss_tri_q      <= head_tri;
      iss_rec_addr_q <= rec_addr;
      iss_tok_addr_q <= tok_addr;
    end
  end

  assign data_req_valid_o = iss_valid_q && iss_read_q && !wait_full;
  assign data_req_o.addr  = iss_tri_q ? iss_rec_addr_q : iss_tok_addr_q;
  assign data_req_o.len   = iss_tri_q ? 4'(CarBinRecBeats - 1) : 4'd0;

  // ENTRIES WAITING FOR THEIR DATA
  logic             wait_empty;
  logic             wait_pop;
  car_replay_item_t item;

  car_fifo #(
    .Width ($bits(car_replay_item_t)),
    .Depth (CarReplayWaitDepth)
  ) u_waiting (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (iss_go),
    .data_i  (iss_item_q),
    .full_o  (wait_full),
    .pop_i   (wait_pop),
    .head_o  (item),
    .empty_o (wait_empty)
  );

  // BIN STATE
  logic [CarAxisDataW-1:0] cur_tok_q;
  logic                    pending_q;     // a state entry's token has not been sent yet
  logic                    prev_valid_q;  // a triangle of this bin has been sent
  car_prim_id_t            prev_next_q;   // one past the ID of the bin's last triangle sent
  logic                    dead_q;        // the bin's list has ended
  logic [1:0]              beat_idx_q;
  logic                    tok_done_q;
  logic                    err_q;

  car_replay_bin_t         bin;
  car_prim_id_t            prim;
  logic                    need_tok;
  logic [CarAxisDataW-1:0] bin_tok;
  logic [CarAxisDataW-1:0] end_tok;
  logic [CarAxisDataW-1:0] tri_tok;

  always_comb begin
    bin      = car_replay_bin_t'(item.data);
    prim     = car_replay_prim(item.data);
    need_tok = pending_q || !prev_valid_q || (prim != prev_next_q);

    bin_tok            = '0;
    bin_tok[7]         = 1'b1;
    bin_tok[8]         = pass_i.first;
    bin_tok[9]         = pass_i.last;
    bin_tok[10]        = bin.empty;
    bin_tok[27:16]     = bin.bin;
    bin_tok[46:32]     = bin.x0;
    bin_tok[62:48]     = bin.y0;
    bin_tok[78:64]     = bin.x1;
    bin_tok[94:80]     = bin.y1;
    bin_tok[111:96]    = pass_i.frame;
    bin_tok[119:112]   = pass_i.pass;

    end_tok            = '0;
    end_tok[7]         = 1'b1;
    end_tok[9]         = 1'b1;
    end_tok[11]        = 1'b1;
    end_tok[111:96]    = pass_i.frame;
    end_tok[119:112]   = pass_i.pass;

    tri_tok            = cur_tok_q;
    tri_tok[63:32]     = prim;
  end

  // EMITTER
  logic [FreeW-1:0]        out_free;
  logic                    out_push;
  logic [CarAxisDataW-1:0] out_data;
  logic                    out_user;
  logic                    out_last;
  logic                    out_commit;
  logic                    out_rollback;
  logic                    beat_take;
  logic                    bin_start;
  logic                    state_load;
  logic                    tok_push;
  logic                    tri_end;
  logic                    err_any;
  logic                    kill;

  always_comb begin
    wait_pop     = 1'b0;
    beat_take    = 1'b0;
    out_push     = 1'b0;
    out_data     = data_beat_i.data;
    out_user     = 1'b0;
    out_last     = beat_idx_q == 2'd2;
    out_commit   = 1'b0;
    out_rollback = 1'b0;
    bin_start    = 1'b0;
    state_load   = 1'b0;
    tok_push     = 1'b0;
    tri_end      = 1'b0;
    kill         = 1'b0;
    bank_done_o  = 1'b0;
    rd_err_o     = 1'b0;
    list_err_o   = 1'b0;
    err_any      = err_q || data_beat_i.err;

    if (!wait_empty) begin
      unique case (item.kind)
        CarItemBin, CarItemFrameEnd: begin
          if (out_free != '0) begin
            wait_pop   = 1'b1;
            out_push   = 1'b1;
            out_data   = (item.kind == CarItemBin) ? bin_tok : end_tok;
            out_user   = 1'b1;
            out_last   = 1'b1;
            out_commit = 1'b1;
            bin_start  = item.kind == CarItemBin;
          end
        end
        CarItemState: begin
          if (data_beat_valid_i) begin
            beat_take  = 1'b1;
            wait_pop   = 1'b1;
            state_load = !dead_q && !data_beat_i.err;
            rd_err_o   = !dead_q && data_beat_i.err;
            kill       = data_beat_i.err;
          end
        end
        CarItemTri: begin
          if (dead_q) begin
            beat_take = data_beat_valid_i;
            tri_end   = data_beat_valid_i && beat_idx_q == 2'd2;
          end else if (beat_idx_q == 2'd0 && !tok_done_q && need_tok) begin
            // Room for the token and the three vertex beats is taken before the first push.
            if (out_free >= FreeW'(4)) begin
              tok_push = 1'b1;
              out_push = 1'b1;
              out_data = tri_tok;
              out_user = 1'b1;
              out_last = 1'b1;
            end
          end else if (data_beat_valid_i &&
                       (beat_idx_q != 2'd0 || tok_done_q || out_free >= FreeW'(3))) begin
            beat_take = 1'b1;
            out_push  = 1'b1;
            tri_end   = beat_idx_q == 2'd2;
            if (tri_end) begin
              out_commit   = !err_any;
              out_rollback = err_any;
              rd_err_o     = err_any;
            end
          end
          wait_pop = tri_end;
        end
        CarItemListErr: begin
          wait_pop   = 1'b1;
          list_err_o = !dead_q;
          kill       = 1'b1;
        end
        CarItemChunkErr: begin
          wait_pop = 1'b1;
          rd_err_o = !dead_q;
          kill     = 1'b1;
        end
        CarItemBankEnd: begin
          wait_pop    = 1'b1;
          bank_done_o = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign data_beat_ready_o = beat_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      prev_valid_q <= 1'b0;
      dead_q       <= 1'b0;
      beat_idx_q   <= 2'd0;
      tok_done_q   <= 1'b0;
      err_q        <= 1'b0;
    end else begin
      if (bin_start) begin
        pending_q    <= 1'b0;
        prev_valid_q <= 1'b0;
        dead_q       <= 1'b0;
      end
      if (kill) begin
        dead_q <= 1'b1;
      end
      if (state_load) begin
        pending_q <= 1'b1;
      end
      if (tok_push) begin
        tok_done_q <= 1'b1;
      end
      if (beat_take && item.kind == CarItemTri) begin
        beat_idx_q <= tri_end ? 2'd0 : beat_idx_q + 1'b1;
        err_q      <= !tri_end && err_any;
      end
      if (tri_end) begin
        tok_done_q <= 1'b0;
        if (!dead_q && !err_any) begin
          pending_q    <= 1'b0;
          prev_valid_q <= 1'b1;
        end
      end
    end
  end

  // The current token starts each bin at zero, and bit 7 of a stored token is never sent.
  always_ff @(posedge clk_i) begin
    if (bin_start) begin
      cur_tok_q <= '0;
    end else if (state_load) begin
      cur_tok_q    <= data_beat_i.data;
      cur_tok_q[7] <= 1'b0;
    end
    if (tri_end && !dead_q && !err_any) begin
      prev_next_q <= prim + 1'b1;
    end
  end

  logic out_busy;

  car_bin_replay_out #(
    .Depth (CarReplayOutDepth)
  ) u_out (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (out_push),
    .data_i          (out_data),
    .user_i          (out_user),
    .last_i          (out_last),
    .commit_i        (out_commit),
    .rollback_i      (out_rollback),
    .free_o          (out_free),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .busy_o          (out_busy)
  );

  assign busy_o = !pend_empty || iss_valid_q || !wait_empty || out_busy;

  // CHECKS
  `CAR_ASSERT(pending_no_overflow_a, item_push_i |-> !item_full_o)
  `CAR_ASSERT(data_req_hold_a, data_req_valid_o && !data_req_ready_i |=>
              data_req_valid_o && $stable(data_req_o))
  `CAR_ASSERT(beat_taken_valid_a, beat_take |-> data_beat_valid_i)
  `CAR_ASSERT(beat_burst_end_a, beat_take |->
              data_beat_i.last == (item.kind == CarItemState || beat_idx_q == 2'd2))
  `CAR_ASSERT(tri_mid_kind_a, beat_idx_q != 2'd0 || tok_done_q |-> item.kind == CarItemTri)
  `CAR_ASSERT(one_error_event_a, !(rd_err_o && list_err_o))
  `CAR_ASSERT(record_in_pass_a, pend_pop && head_tri |->
              car_replay_index(pend_head.data) < pass_i.rec_count)
  `CAR_ASSERT(token_in_pass_a, pend_pop && head_state |->
              {1'b0, car_replay_index(pend_head.data)} < pass_i.tok_count)

  `CAR_COVER(token_resent_gap_c, tok_push && !pending_q && prev_valid_q)
  `CAR_COVER(token_pending_c, tok_push && pending_q)
  `CAR_COVER(tri_no_token_c, beat_take && beat_idx_q == 2'd0 && !tok_done_q && !dead_q)
  `CAR_COVER(record_error_c, out_rollback)
  `CAR_COVER(token_error_c, item.kind == CarItemState && rd_err_o)
  `CAR_COVER(dead_beats_dropped_c, beat_take && dead_q)
  `CAR_COVER(bank_done_c, bank_done_o)

endmodule
