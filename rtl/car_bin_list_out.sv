// Two queues of list lines, sent to the write port as one- or two-beat bursts.
module car_bin_list_out
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned QueueDepth = 4
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  input  logic                                    a_push_i,
  input  car_bin_chunk_t                          a_chunk_i,
  input  logic [2:0]                              a_line_i,
  input  logic [CarBinLineBeats*CarBinBeatEntries-1:0] a_mask_i,
  input  car_bin_entry_t [CarBinLineBeats*CarBinBeatEntries-1:0] a_data_i,
  output logic                                    a_full_o,

  input  logic                                    b_push_i,
  input  car_bin_chunk_t                          b_chunk_i,
  input  logic [2:0]                              b_line_i,
  input  logic [CarBinLineBeats*CarBinBeatEntries-1:0] b_mask_i,
  input  car_bin_entry_t [CarBinLineBeats*CarBinBeatEntries-1:0] b_data_i,
  output logic                                    b_full_o,

  input  logic                                    bank_i,
  input  car_bin_addr_t                           pool_base_i,
  output logic                                    wr_valid_o,
  input  logic                                    wr_ready_i,
  output car_bin_wr_beat_t                        wr_o,
  output logic                                    idle_o
);

  `include "car_assert.svh"

  localparam int unsigned LineEntries = CarBinLineBeats * CarBinBeatEntries;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    car_bin_chunk_t                   chunk;
    logic [2:0]                       line;
    logic [LineEntries-1:0]           mask;
    car_bin_entry_t [LineEntries-1:0] data;
  } line_t;

  typedef enum logic [1:0] {
    SelNone = 2'd0,
    SelA    = 2'd1,
    SelB    = 2'd2
  } sel_e;

  // QUEUES
  line_t             a_in;
  line_t             b_in;
  line_t             a_head;
  line_t             b_head;
  logic              a_empty;
  logic              b_empty;
  logic              a_pop;
  logic              b_pop;
  logic [CountW-1:0] a_count_q;
  logic [CountW-1:0] b_count_q;

  assign a_in = '{chunk: a_chunk_i, line: a_line_i, mask: a_mask_i, data: a_data_i};
  assign b_in = '{chunk: b_chunk_i, line: b_line_i, mask: b_mask_i, data: b_data_i};

  car_fifo #(
    .Width ($bits(line_t)),
    .Depth (QueueDepth)
  ) u_queue_a (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (a_push_i),
    .data_i  (a_in),
    .full_o  (a_full_o),
    .pop_i   (a_pop),
    .head_o  (a_head),
    .empty_o (a_empty)
  );

  car_fifo #(
    .Width ($bits(line_t)),
    .Depth (QueueDepth)
  ) u_queue_b (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (b_push_i),
    .data_i  (b_in),
    .full_o  (b_full_o),
    .pop_i   (b_pop),
    .head_o  (b_head),
    .empty_o (b_empty)
  );

  // The FIFO's empty flag can lag a push by two cycles, so idleness is judged from own counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_count_q <= '0;
      b_count_q <= '0;
    end else begin
      a_count_q <= a_count_q + CountW'(a_push_i) - CountW'(a_pop);
      b_count_q <= b_count_q + CountW'(b_push_i) - CountW'(b_pop);
    end
  end

  // BURST SELECTION
  // A burst is taken whole from one queue. The queues take turns at burst starts.
  sel_e  sel_q;
  logic  beat_q;      // second beat of the burst is next
  logic  prefer_b_q;
  sel_e  sel;
  line_t head;
  logic  load;
  logic  low_used;
  logic  high_used;
  logic  beat;
  logic  last;

  // One beat stage sits before the output register, which adds the pool base to its chunk
  logic                                   stage_valid_q;
  logic                                   stage_bank_q;
  car_bin_chunk_t                         stage_chunk_q;
  logic [CarBinChunkShift-1:0]            stage_offset_q;
  logic [1:0]                             stage_len_q;
  car_bin_entry_t [CarBinBeatEntries-1:0] stage_data_q;
  logic [CarBinStrbW-1:0]                 stage_strb_q;
  logic                                   stage_last_q;
  logic                                   out_free;
  logic                                   stage_move;

  assign out_free   = !wr_valid_o || wr_ready_i;
  assign stage_move = stage_valid_q && out_free;

  always_comb begin
    if (sel_q != SelNone) begin
      sel = sel_q;
    end else if (!a_empty && (!prefer_b_q || b_empty)) begin
      sel = SelA;
    end else if (!b_empty) begin
      sel = SelB;
    end else begin
      sel = SelNone;
    end
  end

  assign head      = (sel == SelB) ? b_head : a_head;
  assign low_used  = |head.mask[CarBinBeatEntries-1:0];
  assign high_used = |head.mask[LineEntries-1:CarBinBeatEntries];
  assign beat      = (sel_q != SelNone) ? beat_q : !low_used;
  assign last      = beat || !high_used;
  assign load      = (sel != SelNone) && (!stage_valid_q || out_free);
  assign a_pop     = load && last && (sel == SelA);
  assign b_pop     = load && last && (sel == SelB);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q      <= SelNone;
      beat_q     <= 1'b0;
      prefer_b_q    <= 1'b0;
      stage_valid_q <= 1'b0;
      wr_valid_o    <= 1'b0;
    end else begin
      if (wr_ready_i) begin
        wr_valid_o <= 1'b0;
      end
      if (stage_move) begin
        wr_valid_o    <= 1'b1;
        stage_valid_q <= 1'b0;
      end
      if (load) begin
        stage_valid_q <= 1'b1;
        sel_q      <= last ? SelNone : sel;
        beat_q     <= 1'b1;
        if (sel_q == SelNone) begin
          prefer_b_q <= (sel == SelA);
        end
      end
    end
  end

  // OUTPUT BEAT
  // The burst address is that of its first beat, which is the line's upper beat when the lower
  // one holds no new entry.
  logic [CarBinChunkShift-1:0] offset;  // within the chunk
  logic [CarBinStrbW-1:0] strb;
  car_bin_entry_t [CarBinBeatEntries-1:0] beat_data;
  logic [CarBinBeatEntries-1:0] beat_mask;

  assign offset    = {head.line, !low_used, 5'b0};
  assign beat_data = beat ? head.data[LineEntries-1:CarBinBeatEntries] :
                            head.data[CarBinBeatEntries-1:0];
  assign beat_mask = beat ? head.mask[LineEntries-1:CarBinBeatEntries] :
                            head.mask[CarBinBeatEntries-1:0];

  always_comb begin
    for (int e = 0; e < CarBinBeatEntries; e++) begin
      strb[8*e+:8] = {8{beat_mask[e]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      stage_bank_q   <= bank_i;
      stage_chunk_q  <= head.chunk;
      stage_offset_q <= offset;
      stage_len_q    <= {1'b0, low_used && high_used};
      stage_data_q   <= beat_data;
      stage_strb_q   <= strb;
      stage_last_q   <= last;
    end
    if (stage_move) begin
      wr_o.bank <= stage_bank_q;
      wr_o.addr <= {pool_base_i[CarBinAddrW-1:CarBinChunkShift] +
                    (CarBinAddrW - CarBinChunkShift)'(stage_chunk_q), stage_offset_q};
      wr_o.len  <= stage_len_q;
      wr_o.data <= stage_data_q;
      wr_o.strb <= stage_strb_q;
      wr_o.last <= stage_last_q;
    end
  end

  assign idle_o = (a_count_q == '0) && (b_count_q == '0) && (sel_q == SelNone) && !stage_valid_q &&
                  !wr_valid_o;

  // CHECKS
  `CAR_ASSERT(out_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  `CAR_ASSERT(out_a_push_a, a_push_i |-> !a_full_o && (a_mask_i != '0))
  `CAR_ASSERT(out_b_push_a, b_push_i |-> !b_full_o && (b_mask_i != '0))
  `CAR_ASSERT(out_count_a, 32'(a_count_q) <= QueueDepth && 32'(b_count_q) <= QueueDepth)
  `CAR_ASSERT(out_count_full_a, (32'(a_count_q) == QueueDepth) == a_full_o &&
                                (32'(b_count_q) == QueueDepth) == b_full_o)
  `CAR_ASSERT(out_beat_entries_a, load |-> beat_mask != '0)
  // The pool base is chunk-aligned in every configuration that the register check accepts, so
  // the address add starts at the chunk bit.
  `CAR_ASSERT(out_pool_aligned_a, stage_move |-> pool_base_i[CarBinChunkShift-1:0] == '0)
  `CAR_ASSERT(out_stage_bank_a, stage_valid_q |-> stage_bank_q == bank_i)
  `CAR_ASSERT_KNOWN(out_valid_known_a, wr_valid_o)
  `CAR_COVER(out_two_beats_c, load && (sel_q == SelNone) && low_used && high_used)
  `CAR_COVER(out_upper_beat_only_c, load && (sel_q == SelNone) && !low_used)
  `CAR_COVER(out_both_queues_c, !a_empty && !b_empty)
  `CAR_COVER(out_stalled_c, wr_valid_o && !wr_ready_i)

endmodule
