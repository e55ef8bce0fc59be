// Formal harness of the binner front end's beat ring: it never holds more words than a bound.
module car_bin_ring_formal
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned Bound = 25
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     s_axis_tvalid_i,
  input logic [ CarAxisDataW-1:0] s_axis_tdata_i,
  input logic [CarBinInUserW-1:0] s_axis_tuser_i,
  input logic                     s_axis_tlast_i,
  input car_bin_cfg_t             cfg_i,
  input car_bin_grid_t            grid_i,
  input logic                     cfg_ok_i,
  input logic [              1:0] bank_free_i,
  input logic                     tri_ready_i,
  input logic                     unlisted_valid_i,
  input car_bin_num_t             unlisted_i,
  input logic                     resolved_i,
  input logic                     resolved_alloc_i,
  input logic                     wr_ready_i
);

  logic                  s_axis_tready;
  logic                  pass_open;
  logic                  pass_close;
  logic                  pass_bank;
  car_bin_pass_t         pass;
  logic                  tri_valid;
  car_bin_tri_t          tri_item;
  logic                  wr_valid;
  car_bin_wr_beat_t      wr_beat;
  car_bin_front_events_t events;
  logic                  busy;

  car_bin_front dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .cfg_i           (cfg_i),
    .grid_i          (grid_i),
    .cfg_ok_i        (cfg_ok_i),
    .bank_free_i     (bank_free_i),
    .pass_open_o     (pass_open),
    .pass_close_o    (pass_close),
    .pass_bank_o     (pass_bank),
    .pass_o          (pass),
    .tri_valid_o     (tri_valid),
    .tri_ready_i     (tri_ready_i),
    .tri_o           (tri_item),
    .unlisted_valid_i(unlisted_valid_i),
    .unlisted_i      (unlisted_i),
    .resolved_i      (resolved_i),
    .resolved_alloc_i(resolved_alloc_i),
    .wr_valid_o      (wr_valid),
    .wr_ready_i      (wr_ready_i),
    .wr_o            (wr_beat),
    .events_o        (events),
    .busy_o          (busy)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // RING WORDS IN FLIGHT
  // Every committed item holds its words in the ring until the writer reads them: a kept or
  // culled triangle three, a token one, a frame end none. Items sit in the triangle stages, then
  // as jobs in the job queue, whose head record may have sent some of its beats.
  localparam int unsigned Stages = 11;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobW = 3 + $bits(car_bin_addr_t);

  function automatic int unsigned stage_words(logic [1:0] kind);
    return (kind == 2'd1) ? 1 : (kind == 2'd2) ? 0 : 3;
  endfunction

  function automatic int unsigned job_words(logic [JobW-1:0] job);
    logic [1:0] kind;
    kind = job[JobW-1-:2];
    return (kind == 2'd1) ? 1 : (kind == 2'd2) ? 0 : 3;
  endfunction

  int unsigned in_stages;
  int unsigned in_jobs;
  int unsigned head_sent;

  always_comb begin
    in_stages = 0;
    for (int s = 0; s < Stages; s++) begin
      if (dut.stage_valid_q[s]) in_stages += stage_words(dut.stage_kind_q[s]);
    end
    in_jobs = 0;
    for (int i = 0; i < 2; i++) begin
      if (i < 32'(dut.u_pass.u_jobs.out_count_q)) in_jobs += job_words(dut.u_pass.u_jobs.out_q[i]);
    end
    if (dut.u_pass.u_jobs.rd_pending_q) in_jobs += job_words(dut.u_pass.u_jobs.u_ram.rdata_q);
    for (int i = 0; i < JobDepth; i++) begin
      if (i < 32'(dut.u_pass.u_jobs.ram_count_q)) begin
        in_jobs += job_words(dut.u_pass.u_jobs.u_ram.mem_q[(32'(dut.u_pass.u_jobs.rd_ptr_q) + i) % JobDepth]);
      end
    end
    head_sent = 32'(dut.u_pass.beat_q);
  end

  // PROPERTIES
  // The environment is left free, and the job file cuts the arithmetic that decides culling,
  // rejection and the pass's room, so every item may go either way.
  always_comb begin
    if (rst_ni && started_q) begin
      assert (32'(dut.u_pass.ring_used_q) + head_sent == in_stages + in_jobs);
      assert (32'(dut.u_pass.ring_used_q) <= Bound);
      assert (5'(dut.ring_wptr_q - dut.u_pass.ring_raddr_q) == 5'(dut.u_pass.ring_used_q));

      // Queue state, as the FIFO's own proof states it
      assert (32'(dut.u_pass.u_jobs.total_q) == 32'(dut.u_pass.u_jobs.ram_count_q) +
              32'(dut.u_pass.u_jobs.rd_pending_q) + 32'(dut.u_pass.u_jobs.out_count_q));
      assert (dut.u_pass.u_jobs.out_count_q <= 2'd2);
      assert (32'(dut.u_pass.u_jobs.total_q) <= JobDepth);
      assert (32'(dut.u_pass.u_jobs.wr_ptr_q) == (32'(dut.u_pass.u_jobs.rd_ptr_q) +
              32'(dut.u_pass.u_jobs.ram_count_q)) % JobDepth);
      assert (!dut.u_pass.u_jobs.rd_pending_q || dut.u_pass.u_jobs.out_count_q <= 2'd1);

      // A record beat is sent only from a record at the head
      assert (dut.u_pass.beat_q == '0 || (dut.u_pass.u_jobs.out_count_q != '0 &&
              dut.u_pass.u_jobs.out_q[0][JobW-1-:2] == 2'd0));
      assert (dut.u_pass.beat_q <= 2'd2);

      // The two beats ahead of a triangle's last enter the stages empty
      assert (dut.pkt_index <= 2'd2);
      assert (dut.pkt_index == '0 || !dut.stage_valid_q[0]);
      assert (dut.pkt_index != 2'd2 || !dut.stage_valid_q[1]);
      for (int s = 0; s + 2 < Stages; s++) begin
        assert (!(dut.stage_valid_q[s] && stage_words(dut.stage_kind_q[s]) == 3) ||
                (!dut.stage_valid_q[s+1] && !dut.stage_valid_q[s+2]));
      end
    end
  end

endmodule
