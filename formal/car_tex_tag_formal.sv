// Formal harness of car_tex_tag: reference counts against the passes held in a latency FIFO model.
module car_tex_tag_formal
  import car_pkg::*;
  import car_tex_pkg::*;
#(
    parameter int unsigned Sets       = 2,
    parameter int unsigned Ways       = 2,
    parameter int unsigned MissDepth  = 2,
    parameter int unsigned FifoDepth  = 2,
    parameter int unsigned CoordW     = 3,     // block coordinates 0 to 7
    parameter bit          Invariants = 1'b1   // internal invariants for the induction step
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              offer,
    input logic [CoordW-1:0] bx,
    input logic [CoordW-1:0] by,
    input logic              step_x,
    input logic              step_y,
    input logic              conflict_x,
    input logic              conflict_y,
    input logic [       3:0] border,
    input logic              marker,
    input logic              miss_take,
    input logic              fill_now,
    input logic              fill_error,
    input logic              pop_req,
    input logic              stall,
    input logic              invalidate_req,
    input logic              hold
);

  localparam int unsigned Banks = CarTexTagBanks;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Lines = Banks * Sets * Ways;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned PendCountW = $clog2(MissDepth + 1);
  localparam int unsigned RefW = CarTexRefW;

  // Port line of table entry l, as car_tex_tag numbers them
  function automatic car_tex_line_t port_line(int unsigned l);
    return {2'(l >> (SetW + WayW)), CarTexSetW'(l >> WayW) & CarTexSetW'(Sets - 1),
            CarTexWayW'(l) & CarTexWayW'(Ways - 1)};
  endfunction

  // Table entry of a port line
  function automatic int unsigned index_of(car_tex_line_t line);
    return (32'(line[CarTexLineW-1-:2]) << (SetW + WayW)) |
           ((32'(line[CarTexWayW+:CarTexSetW]) & (Sets - 1)) << WayW) |
           (32'(line[CarTexWayW-1:0]) & (Ways - 1));
  endfunction

  // PROBE SOURCE
  // A probe is offered from a register, so it stays unchanged until taken. Its second column is
  // the next block, the same one, or at a conflicting repeat edge a block of the same parity.
  logic           in_valid_q;
  car_tex_fetch_t in_q;
  logic           in_ready;
  car_tex_fetch_t fresh;

  always_comb begin
    fresh             = '0;
    fresh.marker      = marker;
    fresh.req_last    = 1'b1;
    fresh.pixel_first = 1'b1;
    fresh.pixel_last  = 1'b1;
    fresh.probes      = 5'd1;
    fresh.x[0].block  = CarTexBlockW'(bx);
    fresh.x[1].block  = CarTexBlockW'(conflict_x ? bx + 2'd2 : bx + CoordW'(step_x));
    fresh.y[0].block  = CarTexBlockW'(by);
    fresh.y[1].block  = CarTexBlockW'(conflict_y ? by + 2'd2 : by + CoordW'(step_y));
    fresh.x[0].border = border[0];
    fresh.x[1].border = border[1];
    fresh.y[0].border = border[2];
    fresh.y[1].border = border[3];
    fresh.conflict_x  = conflict_x;
    fresh.conflict_y  = conflict_y;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_q       <= '0;
    end else if (!in_valid_q || in_ready) begin
      in_valid_q <= offer;
      in_q       <= fresh;
    end
  end

  // LATENCY FIFO MODEL
  // Each pass keeps the line it reads in each tag bank. The head leaves once those lines are
  // filled, and releases them in that cycle as car_tex_data does.
  typedef struct packed {
    logic [Banks-1:0]                used;
    car_tex_line_t [Banks-1:0]       line;
  } entry_t;

  logic                                 push;
  car_tex_pass_t                        pass;
  logic                                 fifo_full;
  entry_t        [   FifoDepth-1:0]     fifo_q;
  logic          [  FifoCountW-1:0]     fifo_count_q;
  entry_t                               pushed;
  logic                                 head_filled;
  logic                                 pop;
  logic          [       Banks-1:0]     release_valid;
  car_tex_line_t [       Banks-1:0]     release_line;
  logic          [ CarTexLines-1:0]     line_filled;
  logic          [ CarTexLines-1:0]     line_error;

  always_comb begin
    pushed = '0;
    for (int t = 0; t < CarTexFootTexels; t++) begin
      if (pass.present[t] && !pass.border[t]) begin
        pushed.used[pass.line[t][CarTexLineW-1-:2]] = 1'b1;
        pushed.line[pass.line[t][CarTexLineW-1-:2]] = pass.line[t];
      end
    end

    head_filled = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if (fifo_q[0].used[b] && !line_filled[fifo_q[0].line[b]]) begin
        head_filled = 1'b0;
      end
    end
  end

  assign fifo_full     = 32'(fifo_count_q) == FifoDepth || stall;
  assign pop           = pop_req && fifo_count_q != '0 && head_filled;
  assign release_valid = pop ? fifo_q[0].used : '0;
  assign release_line  = fifo_q[0].line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      fifo_count_q <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i + 1 < FifoDepth; i++) begin
          fifo_q[i] <= fifo_q[i+1];
        end
        fifo_q[FifoDepth-1] <= '0;
      end
      if (push) begin
        fifo_q[32'(fifo_count_q)-32'(pop)] <= pushed;
      end
      fifo_count_q <= fifo_count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  // FILL MODEL
  // Misses are read in order, each after any delay, with an OKAY or an error response.
  logic                                 miss_valid;
  logic                                 miss_ready;
  car_tex_miss_t                        miss;
  car_tex_line_t [   MissDepth-1:0]     pend_q;
  logic          [  PendCountW-1:0]     pend_count_q;
  logic                                 filled_valid;
  car_tex_filled_t                      filled;

  assign miss_ready   = miss_take && 32'(pend_count_q) < MissDepth;
  assign filled_valid = fill_now && pend_count_q != '0;
  assign filled.line  = pend_q[0];
  assign filled.error = fill_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '0;
      pend_count_q <= '0;
    end else begin
      if (filled_valid) begin
        for (int i = 0; i + 1 < MissDepth; i++) begin
          pend_q[i] <= pend_q[i+1];
        end
        pend_q[MissDepth-1] <= '0;
      end
      if (miss_valid && miss_ready) begin
        pend_q[32'(pend_count_q)-32'(filled_valid)] <= miss.line;
      end
      pend_count_q <= pend_count_q + PendCountW'(miss_valid && miss_ready) -
                      PendCountW'(filled_valid);
    end
  end

  // DESIGN
  logic tag_empty;
  logic invalidate;
  logic probe_event;
  logic lookup_event;
  logic stall_event;

  assign invalidate = invalidate_req && tag_empty && fifo_count_q == '0 && pend_count_q == '0 &&
                      !in_valid_q;

  car_tex_tag #(
      .Sets     (Sets),
      .Ways     (Ways),
      .MissDepth(MissDepth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_q),
      .in_ready_o     (in_ready),
      .in_i           (in_q),
      .push_o         (push),
      .pass_o         (pass),
      .fifo_full_i    (fifo_full),
      .miss_valid_o   (miss_valid),
      .miss_ready_i   (miss_ready),
      .miss_o         (miss),
      .filled_valid_i (filled_valid),
      .filled_i       (filled),
      .release_valid_i(release_valid),
      .release_line_i (release_line),
      .line_filled_o  (line_filled),
      .line_error_o   (line_error),
      .hold_i         (hold),
      .invalidate_i   (invalidate),
      .empty_o        (tag_empty),
      .probe_o        (probe_event),
      .lookup_o       (lookup_event),
      .stall_set_o    (stall_event)
  );

  // REFERENCE COUNTS
  // The passes in the FIFO model that read each line
  logic [Lines-1:0][RefW-1:0] uses;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      uses[l] = '0;
      for (int i = 0; i < FifoDepth; i++) begin
        for (int b = 0; b < Banks; b++) begin
          if (32'(i) < 32'(fifo_count_q) && fifo_q[i].used[b] &&
              fifo_q[i].line[b] == port_line(l)) begin
            uses[l] = uses[l] + 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // The harness starts in reset; later resets may come at any time.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni) begin
      for (int l = 0; l < Lines; l++) begin
        // No victim with a waiting pass, and every count equals the passes that read the line.
        assert (!dut.allocate[l] || dut.count_q[l] == '0);
        assert (!dut.allocate[l] || uses[l] == '0);
        assert (dut.count_q[l] == uses[l]);
        if (fifo_count_q == '0) begin
          assert (dut.count_q[l] == '0);
        end
      end
      if (filled_valid) begin
        assert (dut.valid_q[index_of(filled.line)] &&
                !dut.filled_q[index_of(filled.line)]);
      end
      // A pass never reads two lines of one tag bank.
      for (int t = 0; t < CarTexFootTexels; t++) begin
        for (int u = 0; u < CarTexFootTexels; u++) begin
          if (push && pass.present[t] && pass.present[u] && !pass.border[t] && !pass.border[u] &&
              pass.line[t][CarTexLineW-1-:2] == pass.line[u][CarTexLineW-1-:2]) begin
            assert (pass.line[t] == pass.line[u]);
          end
        end
      end
    end
  end

  // INTERNAL INVARIANTS
  // Asserted, never assumed, so that k-induction closes.
  if (Invariants) begin : gen_invariants
    logic          [PendCountW:0]        unfilled;
    car_tex_line_t [2*MissDepth-1:0]     queued;        // lines being read, then those queued
    logic          [PendCountW:0]        queued_count;

    always_comb begin
      queued       = '0;
      queued_count = (PendCountW + 1)'(pend_count_q) + (PendCountW + 1)'(dut.miss_count_q);
      for (int i = 0; i < MissDepth; i++) begin
        if (32'(i) < 32'(pend_count_q)) begin
          queued[i] = pend_q[i];
        end
      end
      for (int i = 0; i < MissDepth; i++) begin
        if (32'(i) < 32'(dut.miss_count_q)) begin
          queued[32'(pend_count_q)+i] = dut.miss_q[(32'(dut.miss_rd_q) + i) % MissDepth].line;
        end
      end
    end

    always_comb begin
      unfilled = '0;
      for (int l = 0; l < Lines; l++) begin
        unfilled = unfilled + (PendCountW + 1)'(dut.valid_q[l] && !dut.filled_q[l]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (32'(fifo_count_q) <= FifoDepth);
        assert (32'(dut.unfilled_q) == 32'(unfilled));
        assert (32'(dut.unfilled_q) == 32'(dut.miss_count_q) + 32'(pend_count_q));
        assert (32'(dut.unfilled_q) <= MissDepth);
        assert (32'(dut.miss_wr_q) == (32'(dut.miss_rd_q) + 32'(dut.miss_count_q)) % MissDepth);
        for (int l = 0; l < Lines; l++) begin
          assert (dut.valid_q[l] || dut.count_q[l] == '0);
          assert (!(dut.valid_q[l] && !dut.filled_q[l]) || dut.count_q[l] != '0);
          assert (!(dut.valid_q[l] && dut.error_q[l]) || dut.count_q[l] != '0);
          assert (dut.valid_q[l] || !dut.filled_q[l]);
        end
        for (int i = 0; i < MissDepth; i++) begin
          if (32'(i) < 32'(pend_count_q)) begin
            assert (dut.valid_q[index_of(pend_q[i])] &&
                    !dut.filled_q[index_of(pend_q[i])]);
            assert (pend_q[i] == port_line(index_of(pend_q[i])));
          end
        end
        for (int i = 0; i < 2 * MissDepth; i++) begin
          for (int j = i + 1; j < 2 * MissDepth; j++) begin
            if (32'(i) < 32'(queued_count) && 32'(j) < 32'(queued_count)) begin
              assert (queued[i] != queued[j]);
            end
          end
        end
        for (int i = 0; i < MissDepth; i++) begin
          if (32'(i) < 32'(dut.miss_count_q)) begin
            assert (dut.valid_q[index_of(queued[32'(pend_count_q)+i])] &&
                    !dut.filled_q[index_of(queued[32'(pend_count_q)+i])]);
            assert (queued[32'(pend_count_q)+i] ==
                    port_line(index_of(queued[32'(pend_count_q)+i])));
          end
        end
        // A pass in the FIFO model holds lines of the right banks, as the unit numbers them.
        for (int i = 0; i < FifoDepth; i++) begin
          for (int b = 0; b < Banks; b++) begin
            if (32'(i) < 32'(fifo_count_q) && fifo_q[i].used[b]) begin
              assert (fifo_q[i].line[b][CarTexLineW-1-:2] == 2'(b));
              assert (fifo_q[i].line[b] == port_line(index_of(fifo_q[i].line[b])));
            end
          end
        end
        // The lookups of both stages are those of their texels, and a hit is on a valid line.
        if (dut.s1_valid_q) begin
          for (int b = 0; b < Banks; b++) begin
            logic reads_bank;
            reads_bank = 1'b0;
            for (int t = 0; t < CarTexFootTexels; t++) begin
              if (dut.s1_q.pass.present[t] && !dut.s1_q.pass.border[t] &&
                  dut.s1_q.bank[t] == 2'(b)) begin
                reads_bank = 1'b1;
              end
            end
            assert (dut.s1_q.look[b] == reads_bank);
          end
        end
        if (dut.s2_valid_q) begin
          for (int b = 0; b < Banks; b++) begin
            logic reads_bank;
            reads_bank = 1'b0;
            for (int t = 0; t < CarTexFootTexels; t++) begin
              if (dut.s2_q.pass.present[t] && !dut.s2_q.pass.border[t] &&
                  dut.s2_q.bank[t] == 2'(b)) begin
                reads_bank = 1'b1;
              end
            end
            assert (dut.s2_q.look[b] == reads_bank);
            assert (!dut.s2_hit_q[b] || dut.s2_q.look[b]);
            assert (!dut.s2_hit_q[b] ||
                    dut.valid_q[(b << (SetW + WayW)) | (32'(dut.s2_q.set[b]) << WayW) |
                                32'(dut.s2_way_q[b])]);
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      cover (push && |dut.allocate && fifo_count_q != '0);
      cover (dut.stall_set_o);
      cover (|(dut.drop));
      cover (fifo_count_q == FifoCountW'(FifoDepth) && pend_count_q != '0);
    end
  end

endmodule
