// State and pass record of the two banks.
module car_bin_bank
  import car_pkg::*;
  import car_bin_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  input  logic                      pass_open_i,
  input  logic                      pass_close_i,
  input  logic                      pass_bank_i,
  input  car_bin_pass_t             pass_i,
  input  logic                      flush_done_i,
  input  logic                      flush_bank_i,
  input  logic [CarBinChunkIdxW:0]  chunk_top_i,
  input  logic [1:0]                wr_idle_i,
  input  logic                      replay_start_i,
  input  logic                      replay_done_i,
  input  logic                      replay_bank_i,

  output car_bin_bank_e [1:0]       bank_state_o,
  output car_bin_pass_t [1:0]       bank_pass_o
);

  `include "car_assert.svh"

  car_bin_bank_e [1:0] state_q;
  car_bin_bank_e [1:0] state_d;
  logic [1:0]          flushed_q;   // flush_done came before pass_close
  logic [1:0]          flushed_d;
  car_bin_pass_t [1:0] pass_q;

  logic [1:0] open;
  logic [1:0] close;
  logic [1:0] flush;
  logic [1:0] start;
  logic [1:0] done;

  for (genvar k = 0; k < 2; k++) begin : g_bank

    assign open[k]  = pass_open_i && (pass_bank_i == 1'(k));
    assign close[k] = pass_close_i && (pass_bank_i == 1'(k));
    assign flush[k] = flush_done_i && (flush_bank_i == 1'(k));
    assign start[k] = replay_start_i && (replay_bank_i == 1'(k));
    assign done[k]  = replay_done_i && (replay_bank_i == 1'(k));

    // NEXT STATE
    // The list can finish its flush walk while the front's last writes still wait at the write
    // port, so flush_done may come first. The bank then keeps the flush and leaves flushing one
    // cycle after pass_close.
    always_comb begin
      state_d[k]   = state_q[k];
      flushed_d[k] = flushed_q[k];
      unique case (state_q[k])
        CarBankFree: begin
          if (open[k]) begin
            state_d[k]   = CarBankBinning;
            flushed_d[k] = 1'b0;
          end
        end
        CarBankBinning: begin
          if (flush[k]) begin
            flushed_d[k] = 1'b1;
          end
          if (close[k]) begin
            state_d[k] = CarBankFlushing;
          end
        end
        CarBankFlushing: begin
          if (flush[k] || flushed_q[k]) begin
            state_d[k]   = CarBankDraining;
            flushed_d[k] = 1'b0;
          end
        end
        CarBankDraining: begin
          if (wr_idle_i[k]) begin
            state_d[k] = CarBankReady;
          end
        end
        CarBankReady: begin
          if (start[k]) begin
            state_d[k] = CarBankReplaying;
          end
        end
        CarBankReplaying: begin
          if (done[k]) begin
            state_d[k] = CarBankFree;
          end
        end
        default: begin
          state_d[k] = CarBankFree;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[k]   <= CarBankFree;
        flushed_q[k] <= 1'b0;
      end else begin
        state_q[k]   <= state_d[k];
        flushed_q[k] <= flushed_d[k];
      end
    end

    // PASS RECORD
    always_ff @(posedge clk_i) begin
      if (open[k]) begin
        pass_q[k] <= pass_i;
      end
      if (close[k]) begin
        pass_q[k].last      <= pass_i.last;
        pass_q[k].rec_count <= pass_i.rec_count;
        pass_q[k].tok_count <= pass_i.tok_count;
      end
      if (flush[k]) begin
        pass_q[k].chunk_top <= chunk_top_i;
      end
    end

    // CHECKS
    `CAR_ASSERT(open_free_a, open[k] |-> state_q[k] == CarBankFree)
    `CAR_ASSERT(close_binning_a, close[k] |-> state_q[k] == CarBankBinning)
    `CAR_ASSERT(flush_expected_a, flush[k] |->
                (state_q[k] == CarBankBinning || state_q[k] == CarBankFlushing) && !flushed_q[k])
    `CAR_ASSERT(start_ready_a, start[k] |-> state_q[k] == CarBankReady)
    `CAR_ASSERT(done_replaying_a, done[k] |-> state_q[k] == CarBankReplaying)
    `CAR_ASSERT(flushed_only_early_a, flushed_q[k] |->
                state_q[k] == CarBankBinning || state_q[k] == CarBankFlushing)
    `CAR_ASSERT_KNOWN(state_known_a, state_q[k])

    `CAR_COVER(flush_before_close_c, flush[k] && state_q[k] == CarBankBinning && !close[k])
    `CAR_COVER(flush_with_close_c, flush[k] && close[k])
    `CAR_COVER(drain_wait_c, state_q[k] == CarBankDraining && !wr_idle_i[k])

  end

  // The front drives one bank and one pass record for both of its pulses.
  `CAR_ASSERT(open_close_apart_a, !(pass_open_i && pass_close_i))
  `CAR_ASSERT(start_done_apart_a, !(replay_start_i && replay_done_i))

  assign bank_state_o = state_q;
  assign bank_pass_o  = pass_q;

endmodule
