// Open 64-byte list lines, one per bin, in a small fully associative buffer.
module car_bin_list_lines
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned OpenLines = CarBinOpenLines
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // Entries of one ref: one to three in the bin's tail line, then up to two from the first
  // slot of the next line
  input  logic                   in_valid_i,
  output logic                   in_ready_o,
  input  car_bin_idx_t           in_bin_i,
  input  car_bin_chunk_t         in_chunk_i,
  input  logic [CarBinSlotW-1:0] in_slot_i,
  input  logic [1:0]             in_count_i,
  input  car_bin_entry_t [2:0]   in_entry_i,
  input  car_bin_chunk_t         in_next_chunk_i,
  input  logic [2:0]             in_next_line_i,
  input  logic [1:0]             in_next_count_i,
  input  car_bin_entry_t [1:0]   in_next_entry_i,

  // Flush walk: a bin's open line is looked up when its state is read, and taken with its end
  // entry in the next cycle
  input  logic                   walk_read_i,
  input  car_bin_idx_t           walk_bin_i,
  input  logic                   walk_take_i,
  input  car_bin_chunk_t         walk_chunk_i,
  input  logic [2:0]             walk_line_i,
  output logic                   walk_hit_o,
  output logic [7:0]             walk_mask_o,
  output car_bin_entry_t [7:0]   walk_data_o,
  output logic                   empty_o,

  // Completed lines
  output logic                   a_push_o,
  output car_bin_chunk_t         a_chunk_o,
  output logic [2:0]             a_line_o,
  output logic [7:0]             a_mask_o,
  output car_bin_entry_t [7:0]   a_data_o,
  input  logic                   a_full_i,

  // Evicted lines
  output logic                   b_push_o,
  output car_bin_chunk_t         b_chunk_o,
  output logic [2:0]             b_line_o,
  output logic [7:0]             b_mask_o,
  output car_bin_entry_t [7:0]   b_data_o,
  input  logic                   b_full_i,

  output logic                   busy_o
);

  `include "car_assert.svh"

  localparam int unsigned LineEntries = 8;
  localparam int unsigned IndexW = (OpenLines > 1) ? $clog2(OpenLines) : 1;

  typedef logic [IndexW-1:0] index_t;

  // LINE STAGE REGISTER
  logic                 valid_q;
  car_bin_idx_t         bin_q;
  car_bin_chunk_t       chunk_q;
  logic [CarBinSlotW-1:0] slot_q;
  logic [1:0]           count_q;
  car_bin_entry_t [2:0] entry_q;
  car_bin_chunk_t       next_chunk_q;
  logic [2:0]           next_line_q;
  logic [1:0]           next_count_q;
  car_bin_entry_t [1:0] next_entry_q;

  logic fire;

  assign fire       = valid_q && !a_full_i && !b_full_i;
  assign in_ready_o = !valid_q || fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (in_ready_o) begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      bin_q        <= in_bin_i;
      chunk_q      <= in_chunk_i;
      slot_q       <= in_slot_i;
      count_q      <= in_count_i;
      entry_q      <= in_entry_i;
      next_chunk_q <= in_next_chunk_i;
      next_line_q  <= in_next_line_i;
      next_count_q <= in_next_count_i;
      next_entry_q <= in_next_entry_i;
    end
  end

  // OPEN LINES
  logic [OpenLines-1:0]                   line_valid_q;
  car_bin_idx_t [OpenLines-1:0]           line_bin_q;
  car_bin_chunk_t [OpenLines-1:0]         line_chunk_q;
  logic [OpenLines-1:0][2:0]              line_index_q;
  logic [OpenLines-1:0][LineEntries-1:0]  line_mask_q;
  car_bin_entry_t [OpenLines-1:0][LineEntries-1:0] line_data_q;
  index_t                                 victim_q;

  // LOOKUP
  logic [OpenLines-1:0]         match;
  logic                         hit;
  logic [LineEntries-1:0]       hit_mask;
  car_bin_entry_t [LineEntries-1:0] hit_data;

  always_comb begin
    hit_mask = '0;
    hit_data = '0;
    for (int i = 0; i < OpenLines; i++) begin
      match[i] = line_valid_q[i] && (line_bin_q[i] == bin_q);
      hit_mask |= match[i] ? line_mask_q[i] : '0;
      for (int e = 0; e < LineEntries; e++) begin
        hit_data[e] |= match[i] ? line_data_q[i][e] : '0;
      end
    end
    hit = |match;
  end

  // NEW ENTRIES
  logic [2:0]                       first;
  logic [LineEntries-1:0]           new_mask;
  car_bin_entry_t [LineEntries-1:0] new_data;
  logic [LineEntries-1:0]           next_mask;
  car_bin_entry_t [LineEntries-1:0] next_data;
  logic                             ends;
  logic                             next_open;

  assign first     = slot_q[2:0];
  assign next_open = (next_count_q != 2'd0);

  always_comb begin
    for (int e = 0; e < LineEntries; e++) begin
      new_mask[e]  = ((count_q != 2'd0) && (3'(e) == first)) ||
                     ((count_q >= 2'd2) && (3'(e) == first + 3'd1)) ||
                     ((count_q == 2'd3) && (3'(e) == first + 3'd2));
      if (3'(e) == first) begin
        new_data[e] = entry_q[0];
      end else if (3'(e) == first + 3'd1) begin
        new_data[e] = entry_q[1];
      end else begin
        new_data[e] = entry_q[2];
      end
      next_mask[e] = (e == 0 && next_count_q != 2'd0) || (e == 1 && next_count_q == 2'd2);
      next_data[e] = (e == 1) ? next_entry_q[1] : next_entry_q[0];
    end
  end

  // The tail line is complete once its slot 7 is written
  assign ends = new_mask[LineEntries-1];

  logic [LineEntries-1:0]           merged_mask;
  car_bin_entry_t [LineEntries-1:0] merged_data;

  always_comb begin
    merged_mask = hit_mask | new_mask;
    for (int e = 0; e < LineEntries; e++) begin
      merged_data[e] = new_mask[e] ? new_data[e] : hit_data[e];
    end
  end

  // PLACEMENT
  // A hit line that ends takes the next line in its place. Otherwise a new line goes to the
  // first free place, or to the victim, which is then written out.
  logic   [OpenLines-1:0] free;
  logic                   free_any;
  index_t                 free_index;
  logic                   need_place;
  logic                   evict;
  index_t                 place;

  always_comb begin
    free       = ~line_valid_q;
    free_any   = |free;
    free_index = '0;
    for (int i = OpenLines - 1; i >= 0; i--) begin
      if (free[i]) begin
        free_index = index_t'(i);
      end
    end
  end

  assign need_place = fire && !hit && (!ends || next_open);
  assign evict      = need_place && !free_any;
  assign place      = free_any ? free_index : victim_q;

  // FLUSH LOOKUP
  // The lines do not change during the flush walk except for the walk's own takes, and a take
  // clears the line of another bin than the one being looked up.
  logic [OpenLines-1:0]             walk_match_q;
  logic [LineEntries-1:0]           walk_mask;
  car_bin_entry_t [LineEntries-1:0] walk_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_match_q <= '0;
    end else if (walk_read_i) begin
      for (int i = 0; i < OpenLines; i++) begin
        walk_match_q[i] <= line_valid_q[i] && (line_bin_q[i] == walk_bin_i);
      end
    end else if (walk_take_i) begin
      walk_match_q <= '0;
    end
  end

  always_comb begin
    walk_mask = '0;
    walk_data = '0;
    for (int i = 0; i < OpenLines; i++) begin
      walk_mask |= walk_match_q[i] ? line_mask_q[i] : '0;
      for (int e = 0; e < LineEntries; e++) begin
        walk_data[e] |= walk_match_q[i] ? line_data_q[i][e] : '0;
      end
    end
  end

  assign walk_hit_o  = |walk_match_q;
  assign walk_mask_o = walk_mask;
  assign walk_data_o = walk_data;

  // New line contents
  car_bin_chunk_t                   load_chunk;
  logic [2:0]                       load_index;
  logic [LineEntries-1:0]           load_mask;
  car_bin_entry_t [LineEntries-1:0] load_data;

  assign load_chunk = next_open ? next_chunk_q : chunk_q;
  assign load_index = next_open ? next_line_q : slot_q[5:3];
  assign load_mask  = next_open ? next_mask : new_mask;
  assign load_data  = next_open ? next_data : new_data;

  logic [OpenLines-1:0] load;
  logic [OpenLines-1:0] add;
  logic [OpenLines-1:0] clear;

  always_comb begin
    for (int i = 0; i < OpenLines; i++) begin
      load[i]  = (fire && match[i] && ends && next_open) ||
                 (need_place && (place == index_t'(i)));
      add[i]   = fire && match[i] && !ends;
      clear[i] = (fire && match[i] && ends && !next_open) ||
                 (walk_take_i && walk_match_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      victim_q     <= '0;
    end else begin
      line_valid_q <= (line_valid_q | load) & ~clear;
      if (evict) begin
        victim_q <= (32'(victim_q) == OpenLines - 1) ? '0 : victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < OpenLines; i++) begin
      if (load[i]) begin
        line_bin_q[i]   <= bin_q;
        line_chunk_q[i] <= load_chunk;
        line_index_q[i] <= load_index;
        line_mask_q[i]  <= load_mask;
      end else if (add[i]) begin
        line_mask_q[i]  <= line_mask_q[i] | new_mask;
      end
      for (int e = 0; e < LineEntries; e++) begin
        if ((load[i] && load_mask[e]) || (add[i] && new_mask[e])) begin
          line_data_q[i][e] <= load[i] ? load_data[e] : new_data[e];
        end
      end
    end
  end

  // WRITES
  assign a_push_o  = fire && ends;
  assign a_chunk_o = chunk_q;
  assign a_line_o  = slot_q[5:3];
  assign a_mask_o  = merged_mask;
  assign a_data_o  = merged_data;

  assign b_push_o  = evict;
  assign b_chunk_o = line_chunk_q[victim_q];
  assign b_line_o  = line_index_q[victim_q];
  assign b_mask_o  = line_mask_q[victim_q];
  assign b_data_o  = line_data_q[victim_q];

  assign empty_o = !valid_q && !(|line_valid_q);
  assign busy_o  = valid_q || (|line_valid_q);

  // CHECKS
  `CAR_ASSERT(lines_one_per_bin_a, valid_q |-> $onehot0(match))
  `CAR_ASSERT(lines_in_line_a, valid_q |-> 4'(first) + 4'(count_q) <= 4'd8)
  `CAR_ASSERT(lines_no_overwrite_a, fire && hit |-> (hit_mask & new_mask) == '0)
  `CAR_ASSERT(lines_next_after_end_a, valid_q && next_open |-> ends)
  `CAR_ASSERT(lines_entries_a, valid_q |-> count_q != 2'd0 && next_count_q != 2'd3)
  `CAR_ASSERT(lines_walk_alone_a, walk_read_i || walk_take_i |-> !valid_q && !in_valid_i)
  `CAR_ASSERT(lines_walk_one_line_a, $onehot0(walk_match_q))
  `CAR_ASSERT(lines_victim_other_bin_a, evict |-> line_bin_q[victim_q] != bin_q)
  for (genvar i = 0; i < OpenLines; i++) begin : g_check
    `CAR_ASSERT(lines_hit_is_tail_a, fire && match[i] |->
                line_chunk_q[i] == chunk_q && line_index_q[i] == slot_q[5:3])
    `CAR_ASSERT(lines_walk_is_tail_a, walk_take_i && walk_match_q[i] |->
                line_chunk_q[i] == walk_chunk_i && line_index_q[i] == walk_line_i)
  end

  `CAR_COVER(lines_hit_c, fire && hit)
  `CAR_COVER(lines_hit_add_c, fire && hit && !ends)
  `CAR_COVER(lines_complete_c, fire && ends && hit && (merged_mask == '1))
  `CAR_COVER(lines_partial_complete_c, fire && ends && (merged_mask != '1))
  `CAR_COVER(lines_next_line_c, fire && next_open)
  `CAR_COVER(lines_next_two_c, fire && next_count_q == 2'd2)
  `CAR_COVER(lines_three_c, fire && count_q == 2'd3)
  `CAR_COVER(lines_three_hit_c, fire && count_q == 2'd3 && hit)
  `CAR_COVER(lines_evict_c, evict)
  `CAR_COVER(lines_evict_one_beat_c, evict && ((line_mask_q[victim_q][3:0] == '0) ||
                                               (line_mask_q[victim_q][7:4] == '0)))
  `CAR_COVER(lines_walk_take_c, walk_take_i && walk_hit_o)
  `CAR_COVER(lines_walk_two_beats_c, walk_take_i && (walk_mask[3:0] != '0) && (walk_mask[7:4] != '0))
  `CAR_COVER(lines_stall_c, valid_q && !fire)

endmodule
