// Tag lookup of the texel cache: pass split, compare, allocation, reference counts and miss queue.
module car_tex_tag
  import car_pkg::*;
  import car_tex_pkg::*;
#(
    parameter int unsigned Sets      = CarTexSets,       // sets of a tag bank
    parameter int unsigned Ways      = CarTexWays,
    parameter int unsigned MissDepth = CarTexMissDepth
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  car_tex_fetch_t                       in_i,
    output logic                                 push_o,
    output car_tex_pass_t                        pass_o,
    input  logic                                 fifo_full_i,
    output logic                                 miss_valid_o,
    input  logic                                 miss_ready_i,
    output car_tex_miss_t                        miss_o,
    input  logic                                 filled_valid_i,
    input  car_tex_filled_t                      filled_i,
    input  logic            [CarTexTagBanks-1:0] release_valid_i,
    input  car_tex_line_t   [CarTexTagBanks-1:0] release_line_i,
    output logic            [   CarTexLines-1:0] line_filled_o,
    output logic            [   CarTexLines-1:0] line_error_o,
    input  logic                                 hold_i,
    input  logic                                 invalidate_i,
    output logic                                 empty_o,
    output logic                                 probe_o,
    output logic                                 lookup_o,
    output logic                                 stall_set_o
);

  `include "car_assert.svh"

  localparam int unsigned Banks = CarTexTagBanks;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Lines = Banks * Sets * Ways;
  localparam int unsigned IndexW = 2 + SetW + WayW;
  localparam int unsigned Texels = CarTexFootTexels;
  localparam int unsigned MissPtrW = $clog2(MissDepth);
  localparam int unsigned MissCountW = $clog2(MissDepth + 1);
  localparam int unsigned RefMax = (1 << CarTexRefW) - 1;

  `CAR_ASSERT_INIT(tag_size_a, Sets >= 2 && Sets <= CarTexSets && Ways >= 2 && Ways <= CarTexWays &&
                   (1 << SetW) == Sets && (1 << WayW) == Ways)

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;  // line in the unit's own tables

  // Block identity held in a tag
  typedef struct packed {
    car_tex_slot_t  slot;
    car_tex_level_t level;
    car_tex_block_t bx;
    car_tex_block_t by;
  } key_t;

  // One pass of a probe with its lookups, at most one a tag bank
  typedef struct packed {
    car_tex_pass_t      pass;
    logic [Banks-1:0]   look;
    key_t [Banks-1:0]   key;
    set_t [Banks-1:0]   set;
    bank_t [Texels-1:0] bank;   // tag bank of each texel
    logic               first;  // first pass of the probe
  } lookup_t;

  // A smaller cache (formal proofs) keeps the line's bank, set and way fields at their places.
  function automatic index_t index_of(bank_t bank, set_t set, way_t way);
    return {bank, set, way};
  endfunction

  function automatic car_tex_line_t line_of(bank_t bank, set_t set, way_t way);
    return {bank, CarTexSetW'(set), CarTexWayW'(way)};
  endfunction

  function automatic index_t index_of_line(car_tex_line_t line);
    return {line[CarTexLineW-1-:2], set_t'(line[CarTexWayW+:CarTexSetW]), way_t'(line)};
  endfunction

  // Levels and slots rotate the set index so that mip neighbours and textures spread.
  function automatic set_t set_of(key_t key);
    return set_t'({key.by[2:1], key.bx[2:1]} ^ {key.slot[1:0], key.level[1:0]});
  endfunction

  // LINE STATE
  key_t [Lines-1:0] tag_q;
  logic [Lines-1:0] valid_q;
  logic [Lines-1:0] filled_q;
  logic [Lines-1:0] error_q;
  logic [Lines-1:0][CarTexRefW-1:0] count_q;
  way_t [Banks-1:0][Sets-1:0] rotate_q;  // next victim way when no way is invalid
  logic [MissCountW-1:0] unfilled_q;  // lines allocated and not yet filled

  logic [Lines-1:0] zero;
  for (genvar l = 0; l < Lines; l++) begin : gen_zero
    assign zero[l] = count_q[l] == '0;
  end

  always_comb begin
    line_filled_o = '0;
    line_error_o  = '0;
    for (int l = 0; l < Lines; l++) begin
      line_filled_o[line_of(bank_t'(l>>(SetW+WayW)), set_t'(l>>WayW), way_t'(l))] = filled_q[l];
      line_error_o[line_of(bank_t'(l>>(SetW+WayW)), set_t'(l>>WayW), way_t'(l))]  = error_q[l];
    end
  end

  // PASS SPLIT
  // A probe that conflicts on one axis goes as two passes, one per texel column or row, and one
  // that conflicts on both as four passes of one texel.
  logic                        split_valid_q;
  car_tex_fetch_t              split_q;
  logic           [       1:0] split_pass_q;

  logic                        s1_take;
  logic                        split_last;
  logic           [Texels-1:0] present;
  lookup_t                     split_lookup;

  always_comb begin
    unique case ({
      split_q.conflict_y, split_q.conflict_x
    })
      2'b01:   split_last = split_pass_q == 2'd1;
      2'b10:   split_last = split_pass_q == 2'd1;
      2'b11:   split_last = split_pass_q == 2'd3;
      default: split_last = 1'b1;
    endcase

    unique case ({
      split_q.conflict_y, split_q.conflict_x
    })
      2'b01:   present = split_pass_q[0] ? 4'b1010 : 4'b0101;
      2'b10:   present = split_pass_q[0] ? 4'b1100 : 4'b0011;
      2'b11:   present = 4'b0001 << split_pass_q;
      default: present = 4'b1111;
    endcase
    if (split_q.marker) begin
      present = '0;
    end
  end

  logic [Texels-1:0] border;
  key_t [Texels-1:0] texel_key;

  always_comb begin
    split_lookup = '0;
    for (int t = 0; t < Texels; t++) begin
      border[t]            = split_q.x[t%2].border || split_q.y[t/2].border;
      texel_key[t].slot    = split_q.slot;
      texel_key[t].level   = split_q.level;
      texel_key[t].bx      = split_q.x[t%2].block;
      texel_key[t].by      = split_q.y[t/2].block;
      split_lookup.bank[t] = {texel_key[t].by[0], texel_key[t].bx[0]};
    end

    // The first texel of a bank names its block; the split leaves no second block in a bank.
    for (int t = Texels - 1; t >= 0; t--) begin
      if (present[t] && !border[t]) begin
        split_lookup.look[split_lookup.bank[t]] = 1'b1;
        split_lookup.key[split_lookup.bank[t]]  = texel_key[t];
        split_lookup.set[split_lookup.bank[t]]  = set_of(texel_key[t]);
      end
    end

    split_lookup.first             = split_pass_q == 2'd0;
    split_lookup.pass.req          = split_q.req;
    split_lookup.pass.marker       = split_q.marker;
    split_lookup.pass.req_last     = split_q.req_last && split_last;
    split_lookup.pass.pixel_first  = split_q.pixel_first && split_pass_q == 2'd0;
    split_lookup.pass.pixel_last   = split_q.pixel_last && split_last;
    split_lookup.pass.pixel        = split_q.pixel;
    split_lookup.pass.slot         = split_q.slot;
    split_lookup.pass.present      = present;
    split_lookup.pass.border       = border & present;
    split_lookup.pass.line         = '0;
    split_lookup.pass.texel_x0     = split_q.x[0].texel;
    split_lookup.pass.texel_x1     = split_q.x[1].texel;
    split_lookup.pass.texel_y0     = split_q.y[0].texel;
    split_lookup.pass.texel_y1     = split_q.y[1].texel;
    split_lookup.pass.frac_x       = split_q.frac_x;
    split_lookup.pass.frac_y       = split_q.frac_y;
    split_lookup.pass.probes       = split_q.probes;
    split_lookup.pass.level_weight = split_q.level_weight;
  end

  // INPUT SKID
  // The ready is a flop, so stage 2's go never reaches car_tex_addr. A probe taken while the
  // split register is busy waits here and goes first once the split register frees.
  logic           skid_valid_q;
  car_tex_fetch_t skid_q;
  logic           split_free;

  assign in_ready_o = !skid_valid_q;
  assign split_free = !split_valid_q || (s1_take && split_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !split_free;
    end else begin
      skid_valid_q <= in_valid_i && !split_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && in_valid_i && !split_free) begin
      skid_q <= in_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      split_pass_q  <= '0;
    end else if (split_free) begin
      split_valid_q <= skid_valid_q || in_valid_i;
      split_pass_q  <= '0;
    end else if (s1_take) begin
      split_pass_q <= split_pass_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_free && skid_valid_q) begin
      split_q <= skid_q;
    end else if (split_free && in_valid_i) begin
      split_q <= in_i;
    end
  end

  // STAGE 1: COMPARE
  // The compare reads the tag flops in every cycle that the pass waits here.
  logic    s1_valid_q;
  lookup_t s1_q;
  logic    s1_move;

  logic [Banks-1:0][Ways-1:0] s1_hit;
  for (genvar b = 0; b < Banks; b++) begin : gen_compare
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      index_t line;
      assign line         = index_of(bank_t'(b), s1_q.set[b], way_t'(w));
      assign s1_hit[b][w] = s1_q.look[b] && valid_q[line] && tag_q[line] == s1_q.key[b];
    end
  end

  assign s1_take = split_valid_q && (!s1_valid_q || s1_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_take) begin
      s1_valid_q <= 1'b1;
    end else if (s1_move) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_take) begin
      s1_q <= split_lookup;
    end
  end

  // STAGE 2: VICTIMS AND THE ATOMIC GO
  // A victim is a way whose count is zero before the edge, an invalid way first. The pass goes
  // only when every missing bank has one, the latency FIFO has room and the miss queue has room
  // for all its misses, and then every lookup takes effect at once.
  logic                s2_valid_q;
  lookup_t             s2_q;
  logic    [Banks-1:0] s2_hit_q;
  way_t    [Banks-1:0] s2_way_q;

  logic    [Banks-1:0] need;
  logic    [Banks-1:0] found;
  way_t    [Banks-1:0] victim;
  way_t    [Banks-1:0] use_way;
  logic    [      2:0] miss_count;
  logic                miss_room;
  logic                go;

  for (genvar b = 0; b < Banks; b++) begin : gen_victim
    logic [Ways-1:0] free;
    logic [Ways-1:0] empty;
    way_t            start;

    for (genvar w = 0; w < Ways; w++) begin : gen_way
      index_t line;
      assign line     = index_of(bank_t'(b), s2_q.set[b], way_t'(w));
      assign free[w]  = zero[line];
      assign empty[w] = !valid_q[line];
    end
    assign start = rotate_q[b][s2_q.set[b]];

    always_comb begin
      found[b]  = 1'b0;
      victim[b] = '0;
      for (int k = Ways - 1; k >= 0; k--) begin
        if (free[way_t'(start+way_t'(k))]) begin
          found[b]  = 1'b1;
          victim[b] = start + way_t'(k);
        end
      end
      for (int w = Ways - 1; w >= 0; w--) begin
        if (empty[w]) begin
          victim[b] = way_t'(w);
        end
      end
    end

    assign need[b]    = s2_valid_q && s2_q.look[b] && !s2_hit_q[b];
    assign use_way[b] = s2_hit_q[b] ? s2_way_q[b] : victim[b];
  end

  always_comb begin
    miss_count = '0;
    for (int b = 0; b < Banks; b++) begin
      miss_count = miss_count + 3'(need[b]);
    end
  end

  assign miss_room = 32'(unfilled_q) + 32'(miss_count) <= MissDepth;
  assign go        = s2_valid_q && ((need & ~found) == '0) && !fifo_full_i && miss_room;
  assign s1_move   = s1_valid_q && (!s2_valid_q || go);

  // REFERENCE COUNTS AND DROPS
  // Each bank takes one raise from stage 2 and one release from the FIFO head a cycle. An error
  // line whose count falls to zero leaves the tags, so its next use fetches it again.
  logic [Lines-1:0] raise;
  logic [Lines-1:0] lower;
  logic [Lines-1:0] drop;
  logic [Lines-1:0] allocate;

  for (genvar l = 0; l < Lines; l++) begin : gen_count
    localparam bank_t Bank = bank_t'(l >> (SetW + WayW));
    localparam set_t Set = set_t'(l >> WayW);
    localparam way_t Way = way_t'(l);

    assign raise[l] = go && s2_q.look[Bank] && s2_q.set[Bank] == Set && use_way[Bank] == Way;
    assign allocate[l] = raise[l] && !s2_hit_q[Bank];
    assign lower[l] = release_valid_i[Bank] && release_line_i[Bank] == line_of(Bank, Set, Way);
    assign drop[l] = lower[l] && !raise[l] && count_q[l] == CarTexRefW'(1) && error_q[l];
  end

  // The raise and the release come late, from the go and the FIFO head, so they only choose
  // which bits of the count flip: the trailing ones for a raise, the trailing zeros for a
  // release. Written as an add, synthesis shared one adder behind them and put its carry chain
  // after the go.
  logic [Lines-1:0][CarTexRefW-1:0] flip_up;
  logic [Lines-1:0][CarTexRefW-1:0] flip_down;
  logic [Lines-1:0][CarTexRefW-1:0] count_next;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      flip_up[l][0]   = 1'b1;
      flip_down[l][0] = 1'b1;
      for (int i = 1; i < CarTexRefW; i++) begin
        flip_up[l][i]   = flip_up[l][i-1] && count_q[l][i-1];
        flip_down[l][i] = flip_down[l][i-1] && !count_q[l][i-1];
      end
      unique case ({
        raise[l], lower[l]
      })
        2'b10:   count_next[l] = count_q[l] ^ flip_up[l];
        2'b01:   count_next[l] = count_q[l] ^ flip_down[l];
        default: count_next[l] = count_q[l];
      endcase
    end
  end

  // LINE UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      filled_q <= '0;
      error_q  <= '0;
      count_q  <= '0;
    end else if (invalidate_i) begin
      valid_q  <= '0;
      filled_q <= '0;
      error_q  <= '0;
    end else begin
      for (int l = 0; l < Lines; l++) begin
        count_q[l] <= count_next[l];
        if (allocate[l]) begin
          valid_q[l]  <= 1'b1;
          filled_q[l] <= 1'b0;
          error_q[l]  <= 1'b0;
        end else if (drop[l]) begin
          valid_q[l]  <= 1'b0;
          filled_q[l] <= 1'b0;
          error_q[l]  <= 1'b0;
        end else if (filled_valid_i && filled_i.line == line_of(
                         bank_t'(l >> (SetW + WayW)), set_t'(l >> WayW), way_t'(l)
                     )) begin
          filled_q[l] <= 1'b1;
          error_q[l]  <= filled_i.error;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      if (need[b] && go) begin
        tag_q[index_of(bank_t'(b), s2_q.set[b], victim[b])] <= s2_q.key[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q   <= '0;
      unfilled_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (need[b] && go) begin
          rotate_q[b][s2_q.set[b]] <= victim[b] + 1'b1;
        end
      end
      unfilled_q <= unfilled_q + MissCountW'(go ? miss_count : 3'd0) - MissCountW'(filled_valid_i);
    end
  end

  // STAGE 1 TO STAGE 2
  // The way that stage 2 allocates at this edge hits exactly when the blocks match, and a way
  // dropped at this edge does not hit. A pass waiting in stage 2 loses a hit on a dropped line.
  logic [Banks-1:0] s2_hit_next;
  way_t [Banks-1:0] s2_way_next;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [Ways-1:0] hit;
      hit = s1_hit[b];
      if (need[b] && go && s2_q.set[b] == s1_q.set[b]) begin
        hit[victim[b]] = s1_q.look[b] && s1_q.key[b] == s2_q.key[b];
      end
      for (int w = 0; w < Ways; w++) begin
        if (drop[index_of(bank_t'(b), s1_q.set[b], way_t'(w))]) begin
          hit[w] = 1'b0;
        end
      end
      s2_hit_next[b] = |hit;
      s2_way_next[b] = '0;
      for (int w = 0; w < Ways; w++) begin
        if (hit[w]) begin
          s2_way_next[b] = way_t'(w);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_hit_q   <= '0;
    end else if (s1_move) begin
      s2_valid_q <= 1'b1;
      s2_hit_q   <= s2_hit_next;
    end else if (go) begin
      s2_valid_q <= 1'b0;
      s2_hit_q   <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (s2_hit_q[b] && drop[index_of(bank_t'(b), s2_q.set[b], s2_way_q[b])]) begin
          s2_hit_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_move) begin
      s2_q     <= s1_q;
      s2_way_q <= s2_way_next;
    end
  end

  // FIFO PUSH
  always_comb begin
    pass_o = s2_q.pass;
    for (int t = 0; t < Texels; t++) begin
      pass_o.line[t] = line_of(s2_q.bank[t], s2_q.set[s2_q.bank[t]], use_way[s2_q.bank[t]]);
    end
  end

  assign push_o = go;

  // MISS QUEUE
  // Up to four lines enter a cycle, in bank order; the fill takes one a cycle.
  car_tex_miss_t                       miss_q       [MissDepth];
  logic          [  MissPtrW-1:0]      miss_wr_q;
  logic          [  MissPtrW-1:0]      miss_rd_q;
  logic          [MissCountW-1:0]      miss_count_q;
  car_tex_miss_t [     Banks-1:0]      miss_item;
  logic          [     Banks-1:0][1:0] miss_rank;
  logic                                miss_pop;

  always_comb begin
    logic [1:0] rank;
    rank = '0;
    for (int b = 0; b < Banks; b++) begin
      miss_item[b].line  = line_of(bank_t'(b), s2_q.set[b], victim[b]);
      miss_item[b].slot  = s2_q.key[b].slot;
      miss_item[b].level = s2_q.key[b].level;
      miss_item[b].bx    = s2_q.key[b].bx;
      miss_item[b].by    = s2_q.key[b].by;
      miss_rank[b]       = rank;
      rank               = rank + 2'(need[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      for (int b = 0; b < Banks; b++) begin
        if (need[b]) begin
          miss_q[miss_wr_q+MissPtrW'(miss_rank[b])] <= miss_item[b];
        end
      end
    end
  end

  assign miss_valid_o = miss_count_q != '0;
  assign miss_o       = miss_q[miss_rd_q];
  assign miss_pop     = miss_valid_o && miss_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_wr_q    <= '0;
      miss_rd_q    <= '0;
      miss_count_q <= '0;
    end else begin
      if (go) begin
        miss_wr_q <= miss_wr_q + MissPtrW'(miss_count);
      end
      if (miss_pop) begin
        miss_rd_q <= miss_rd_q + 1'b1;
      end
      miss_count_q <= miss_count_q + MissCountW'(go ? miss_count : 3'd0) - MissCountW'(miss_pop);
    end
  end

  // STATUS AND EVENTS
  assign empty_o     = !skid_valid_q && !split_valid_q && !s1_valid_q && !s2_valid_q &&
                       unfilled_q == '0;
  assign probe_o     = go && !s2_q.pass.marker && s2_q.first;
  assign lookup_o    = go && !s2_q.pass.marker;
  assign stall_set_o = s2_valid_q && (need & ~found) != '0;

  // CHECKS
  logic [Lines-1:0] count_max;
  logic [Lines-1:0] shared;
  for (genvar l = 0; l < Lines; l++) begin : gen_count_max
    assign count_max[l] = count_q[l] == CarTexRefW'(RefMax);
    assign shared[l]    = count_q[l] > CarTexRefW'(1);
  end

  `CAR_ASSERT(tag_in_stable_a, (in_valid_i && !in_ready_o) |=> (in_valid_i && $stable(in_i)))
  `CAR_ASSERT(tag_miss_stable_a, (miss_valid_o && !miss_ready_i) |=> (miss_valid_o && $stable
                                 (miss_o)))
  `CAR_ASSERT(tag_push_room_a, push_o |-> !fifo_full_i)
  `CAR_ASSERT(tag_skid_behind_a, skid_valid_q |-> split_valid_q)
  `CAR_ASSERT(tag_miss_queue_a,
              32'(miss_count_q) <= 32'(unfilled_q) && 32'(unfilled_q) <= MissDepth)
  `CAR_ASSERT(tag_count_underflow_a, (lower & zero & ~raise) == '0)
  `CAR_ASSERT(tag_count_overflow_a, (raise & count_max & ~lower) == '0)
  `CAR_ASSERT(tag_victim_free_a, (allocate & ~zero) == '0)
  `CAR_ASSERT(tag_victim_no_fill_a, (allocate & valid_q & ~filled_q) == '0)
  `CAR_ASSERT(tag_filling_waited_a, (valid_q & ~filled_q & zero) == '0)
  `CAR_ASSERT(tag_error_waited_a, (valid_q & error_q & zero) == '0)
  `CAR_ASSERT(tag_invalid_free_a, (~valid_q & ~zero) == '0)
  `CAR_ASSERT(tag_release_filled_a, (lower & ~(valid_q & filled_q)) == '0)
  `CAR_ASSERT(tag_filled_expected_a,
              filled_valid_i |-> (valid_q[index_of_line(filled_i.line)] &&
                                  !filled_q[index_of_line(filled_i.line)]))
  `CAR_ASSERT(tag_filled_alone_a, filled_valid_i |-> !allocate[index_of_line(filled_i.line)])
  `CAR_ASSERT(tag_invalidate_idle_a, invalidate_i |-> (empty_o && count_q == '0))
  `CAR_ASSERT(tag_stage2_hit_a, s2_valid_q |-> (s2_hit_q & ~s2_q.look) == '0)
  `CAR_ASSERT_KNOWN(tag_in_ready_known_a, in_ready_o)
  `CAR_ASSERT_KNOWN(tag_push_known_a, push_o)
  `CAR_ASSERT_KNOWN(tag_miss_valid_known_a, miss_valid_o)

  for (genvar b = 0; b < Banks; b++) begin : gen_bank_checks
    for (genvar w = 0; w < Ways; w++) begin : gen_way_checks
      `CAR_ASSERT(tag_hit_holds_block_a,
                  (go && s2_q.look[b] && s2_hit_q[b] && s2_way_q[b] == way_t'(w)) |->
                  (valid_q[index_of(
                      bank_t'(b), s2_q.set[b], way_t'(w)
                  )] && tag_q[index_of(
                      bank_t'(b), s2_q.set[b], way_t'(w)
                  )] == s2_q.key[b]))
      `CAR_ASSERT(tag_miss_no_block_a,
                  (go && need[b]) |-> !(valid_q[index_of(
                      bank_t'(b), s2_q.set[b], way_t'(w)
                  )] && tag_q[index_of(
                      bank_t'(b), s2_q.set[b], way_t'(w)
                  )] == s2_q.key[b]))
      `CAR_COVER(tag_victim_way_c, go && need[b] && victim[b] == way_t'(w))
    end
    `CAR_COVER(tag_hit_filling_c, go && s2_q.look[b] && s2_hit_q[b] && !filled_q[index_of(
               bank_t'(b), s2_q.set[b], s2_way_q[b])])
    `CAR_COVER(tag_full_set_c, s2_valid_q && need[b] && !found[b])
  end

  // One block a tag bank and one line a data bank in every pass
  for (genvar t = 0; t < Texels; t++) begin : gen_pass_checks
    for (genvar u = t + 1; u < Texels; u++) begin : gen_pair
      `CAR_ASSERT(tag_one_block_a,
                  (split_valid_q && present[t] && present[u] && !border[t] && !border[u] &&
                   split_lookup.bank[t] == split_lookup.bank[u]) |->
                  texel_key[t] == texel_key[u])
      `CAR_ASSERT(tag_one_line_a,
                  (push_o && pass_o.present[t] && pass_o.present[u] &&
                   !pass_o.border[t] && !pass_o.border[u] &&
                   {(t / 2 == 0 ? pass_o.texel_y0[0] : pass_o.texel_y1[0]),
                    (t % 2 == 0 ? pass_o.texel_x0[0] : pass_o.texel_x1[0])} ==
                   {(u / 2 == 0 ? pass_o.texel_y0[0] : pass_o.texel_y1[0]),
                    (u % 2 == 0 ? pass_o.texel_x0[0] : pass_o.texel_x1[0])}) |->
                  pass_o.line[t] == pass_o.line[u])
    end
  end

`ifndef SYNTHESIS
  // Passes pushed with lines and not yet released. The FIFO head releases every line of a pass in
  // one cycle, so a cycle with a release is one pass leaving.
  int unsigned      holding_q;
  logic [Lines-1:0] count_bounded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= 0;
    end else begin
      holding_q <= holding_q + 32'(go && s2_q.look != '0) - 32'(release_valid_i != '0);
    end
  end

  for (genvar l = 0; l < Lines; l++) begin : gen_count_bounded
    assign count_bounded[l] = 32'(count_q[l]) <= holding_q;
  end

  `CAR_ASSERT(tag_counts_drained_a, holding_q == 0 |-> count_q == '0)
  `CAR_ASSERT(tag_count_bounded_a, &count_bounded)
  `CAR_ASSERT(tag_release_held_a, release_valid_i != '0 |-> holding_q != 0)
`endif

  `CAR_COVER(tag_fifo_full_c, s2_valid_q && fifo_full_i)
  `CAR_COVER(tag_miss_full_c, s2_valid_q && !miss_room)
  `CAR_COVER(tag_split_u_c, s1_take && split_q.conflict_x && !split_q.conflict_y && split_last)
  `CAR_COVER(tag_split_v_c, s1_take && !split_q.conflict_x && split_q.conflict_y && split_last)
  `CAR_COVER(tag_split_corner_c, s1_take && split_q.conflict_x && split_q.conflict_y && split_last)
  `CAR_COVER(tag_error_shared_c, (valid_q & filled_q & error_q & shared) != '0)
  `CAR_COVER(tag_hold_misses_c, hold_i && unfilled_q != '0)

endmodule
