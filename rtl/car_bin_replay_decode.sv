// List entry decoder of the replay, one entry a cycle with every list check.
module car_bin_replay_decode
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_replay_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  car_bin_pass_t      pass_i,

  input  logic               job_valid_i,
  input  car_replay_job_t    job_i,
  output logic               job_pop_o,

  input  logic               beat_valid_i,
  input  car_bin_rd_beat_t   beat_i,
  output logic               beat_pop_o,

  output logic               item_push_o,
  output car_replay_item_t   item_o,
  input  logic               item_full_i,

  output logic               link_valid_o,
  output logic               link_end_o,     // the list ended inside a chunk that is not its tail
  output car_bin_chunk_t     link_chunk_o,
  input  logic               link_ready_i,

  output logic               busy_o
);

  `include "car_assert.svh"

  typedef enum logic [1:0] {
    DecIdle    = 2'd0,
    DecEntries = 2'd1,
    DecDrain   = 2'd2    // the list has ended; the rest of the chunk's beats are dropped
  } dec_e;

  dec_e                    state_q;
  car_replay_bin_t         job_bin_q;
  car_bin_chunk_t          job_chunk_q;
  car_bin_chunk_t          job_tail_q;
  logic [CarBinFillW-1:0]  job_fill_q;
  logic [CarBinSlotW-1:0]  slot_q;
  logic                    link_valid_q;
  logic                    link_end_q;
  car_bin_chunk_t          link_chunk_q;

  // ENTRY
  logic [3:0]              entry_kind;
  car_bin_rec_t            entry_record;
  logic [31:0]             entry_value;
  logic                    kind_tri;
  logic                    kind_state;
  logic                    kind_link;
  logic                    kind_end;
  logic                    in_link_slot;
  logic                    at_fill_end;
  logic                    bad_kind;
  logic                    bad_slot;
  logic                    bad_record;
  logic                    bad_token;
  logic                    bad_link;
  logic                    bad_fill;
  logic                    list_err;
  car_bin_chunk_t          next_chunk;

  always_comb begin
    // Bits 59:56 are unused by every kind and are not checked.
    {entry_kind, entry_record, entry_value} = {beat_i.data[slot_q[1:0] * CarBinEntryW + 60 +: 4],
                                               beat_i.data[slot_q[1:0] * CarBinEntryW +: 56]};
    kind_tri     = entry_kind == CarBinEntryTri;
    kind_state   = entry_kind == CarBinEntryState;
    kind_link    = entry_kind == CarBinEntryLink;
    kind_end     = entry_kind == CarBinEntryEnd;
    next_chunk   = entry_value[CarBinChunkIdxW-1:0];
    in_link_slot = slot_q == CarBinSlotW'(CarBinLinkSlot);
    at_fill_end  = (job_chunk_q == job_tail_q) &&
                   ({1'b0, slot_q} == job_fill_q - 1'b1);

    bad_kind   = !(kind_tri || kind_state || kind_link || kind_end);
    bad_slot   = ((kind_tri || kind_state) && in_link_slot) ||
                 (kind_link && (!in_link_slot || job_chunk_q == job_tail_q));
    bad_record = kind_tri && (entry_record >= pass_i.rec_count);
    bad_token  = kind_state && ({1'b0, entry_value[CarBinTokIdxW-1:0]} >= pass_i.tok_count);
    bad_link   = kind_link && (next_chunk < car_bin_chunk_t'(pass_i.grid.count) ||
                               {1'b0, next_chunk} >= pass_i.chunk_top ||
                               next_chunk <= job_chunk_q ||
                               next_chunk > job_tail_q);
    bad_fill   = at_fill_end && !kind_end;
    list_err   = bad_kind || bad_slot || bad_record || bad_token || bad_link || bad_fill;
  end

  // STEP
  logic beat_err;
  logic entry_go;      // an entry is taken this cycle
  logic list_ends;     // at this entry or before this beat
  logic chunk_done;    // the link of this chunk is taken
  logic link_send;
  logic is_tail;

  assign is_tail  = job_chunk_q == job_tail_q;
  assign beat_err = beat_i.err && (slot_q[1:0] == 2'd0);

  always_comb begin
    job_pop_o   = 1'b0;
    beat_pop_o  = 1'b0;
    item_push_o = 1'b0;
    item_o      = car_replay_bin_item(CarItemBin, job_i.bin);
    entry_go    = 1'b0;
    list_ends   = 1'b0;
    chunk_done  = 1'b0;
    link_send   = 1'b0;

    unique case (state_q)
      DecIdle: begin
        // Bin tokens, frame end and bank end go out as the job is taken.
        if (job_valid_i && !item_full_i && !link_valid_q) begin
          job_pop_o = 1'b1;
          unique case (job_i.kind)
            CarJobEmpty, CarJobHead: begin
              item_push_o = 1'b1;
            end
            CarJobFrameEnd: begin
              item_push_o = 1'b1;
              item_o      = car_replay_bin_item(CarItemFrameEnd, job_i.bin);
            end
            CarJobBankEnd: begin
              item_push_o = 1'b1;
              item_o      = car_replay_bin_item(CarItemBankEnd, job_i.bin);
            end
            default: begin
            end
          endcase
        end
      end
      DecEntries: begin
        if (beat_valid_i && !item_full_i && !link_valid_q) begin
          if (beat_err) begin
            item_push_o = 1'b1;
            item_o      = car_replay_bin_item(CarItemChunkErr, job_bin_q);
            list_ends   = 1'b1;
          end else if (list_err) begin
            item_push_o = 1'b1;
            item_o      = car_replay_bin_item(CarItemListErr, job_bin_q);
            list_ends   = 1'b1;
          end else if (kind_end) begin
            list_ends = 1'b1;
          end else if (kind_link) begin
            chunk_done = 1'b1;
            link_send  = 1'b1;
          end else begin
            entry_go    = 1'b1;
            item_push_o = 1'b1;
            item_o      = kind_tri ?
                          car_replay_entry_item(CarItemTri, entry_record, entry_value) :
                          car_replay_entry_item(CarItemState, entry_value[CarBinTokIdxW-1:0],
                                                '0);
          end
          beat_pop_o = list_ends ? beat_i.last : (slot_q[1:0] == 2'd3) || chunk_done;
        end
      end
      DecDrain: begin
        beat_pop_o = beat_valid_i;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= DecIdle;
      link_valid_q <= 1'b0;
    end else begin
      if (link_valid_q && link_ready_i) begin
        link_valid_q <= 1'b0;
      end
      unique case (state_q)
        DecIdle: begin
          if (job_pop_o && (job_i.kind == CarJobHead || job_i.kind == CarJobCont)) begin
            state_q <= DecEntries;
          end
        end
        DecEntries: begin
          if (list_ends) begin
            state_q <= beat_i.last ? DecIdle : DecDrain;
            // The sequencer waits for the link of a chunk that is not the tail.
            link_valid_q <= !is_tail;
          end else if (chunk_done) begin
            state_q      <= DecIdle;
            link_valid_q <= 1'b1;
          end
        end
        DecDrain: begin
          if (beat_valid_i && beat_i.last) begin
            state_q <= DecIdle;
          end
        end
        default: begin
          state_q <= DecIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop_o) begin
      job_bin_q   <= job_i.bin;
      job_chunk_q <= job_i.chunk;
      job_tail_q  <= job_i.tail;
      job_fill_q  <= job_i.fill;
      slot_q <= '0;
    end else if (entry_go) begin
      slot_q <= slot_q + 1'b1;
    end
    if (state_q == DecEntries && (list_ends || link_send)) begin
      link_end_q   <= list_ends;
      link_chunk_q <= next_chunk;
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_end_o   = link_end_q;
  assign link_chunk_o = link_chunk_q;
  assign busy_o       = (state_q != DecIdle) || link_valid_q;

  // CHECKS
  `CAR_ASSERT(item_no_overflow_a, item_push_o |-> !item_full_i)
  `CAR_ASSERT(cont_after_link_a, job_pop_o && job_i.kind == CarJobCont |-> !link_valid_q)
  `CAR_ASSERT(beat_in_chunk_a, beat_pop_o |-> beat_valid_i)
  `CAR_ASSERT(chunk_ends_listed_a, state_q == DecEntries && beat_pop_o && beat_i.last |->
              list_ends || chunk_done)
  `CAR_ASSERT(link_slot_last_beat_a, chunk_done |-> beat_i.last)

  `CAR_COVER(entry_tri_c, entry_go && kind_tri)
  `CAR_COVER(entry_state_c, entry_go && kind_state)
  `CAR_COVER(entry_link_c, chunk_done)
  `CAR_COVER(entry_end_c, state_q == DecEntries && beat_valid_i && !item_full_i && kind_end &&
                          !list_err && !beat_err)
  `CAR_COVER(end_in_link_slot_c, state_q == DecEntries && list_ends && kind_end && in_link_slot)
  `CAR_COVER(err_kind_c, item_push_o && item_o.kind == CarItemListErr && bad_kind)
  `CAR_COVER(err_slot_c, item_push_o && item_o.kind == CarItemListErr && bad_slot)
  `CAR_COVER(err_record_c, item_push_o && item_o.kind == CarItemListErr && bad_record)
  `CAR_COVER(err_token_c, item_push_o && item_o.kind == CarItemListErr && bad_token)
  `CAR_COVER(err_link_c, item_push_o && item_o.kind == CarItemListErr && bad_link)
  `CAR_COVER(err_fill_c, item_push_o && item_o.kind == CarItemListErr && bad_fill && !bad_kind)
  `CAR_COVER(chunk_beat_err_c, item_push_o && item_o.kind == CarItemChunkErr)
  `CAR_COVER(drain_c, state_q == DecDrain && beat_pop_o)

endmodule
