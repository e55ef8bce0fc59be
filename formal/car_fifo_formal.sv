// Formal harness of car_fifo: nothing lost, duplicated or reordered, flags exact.
module car_fifo_formal #(
  parameter int unsigned Depth = 4
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       push_req,
  input logic [7:0] data,
  input logic       pop_req,
  input logic       pick
);

  localparam int unsigned Width  = 8;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic       push;
  logic       pop;
  logic       full;
  logic       empty;
  logic [7:0] head;

  assign push = push_req && !full;
  assign pop  = pop_req && !empty;

  car_fifo #(
    .Width (Width),
    .Depth (Depth)
  ) dut (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (push),
    .data_i  (data),
    .full_o  (full),
    .pop_i   (pop),
    .head_o  (head),
    .empty_o (empty)
  );

  // REFERENCE
  // One entry, picked at random, is followed through the FIFO.
  logic [CountW-1:0] count_q;
  logic              tracked_q;
  logic [7:0]        tracked_data_q;
  logic [CountW-1:0] ahead_q;
  logic [1:0]        hidden_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
      hidden_q       <= '0;
    end else begin
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      hidden_q <= (empty && count_q != '0) ? hidden_q + 2'd1 : 2'd0;
      if (tracked_q && pop) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (!tracked_q && push && pick) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= data;
        ahead_q        <= count_q - CountW'(pop);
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

  // INTERNAL INVARIANTS
  // Asserted, never assumed. They tie the reference to the FIFO's own state so that the proof
  // closes by induction.
  localparam int unsigned AddrW = $clog2(Depth);

  logic [CountW-1:0] past_out;
  logic [AddrW-1:0]  tracked_slot;

  assign past_out     = ahead_q - CountW'(dut.out_count_q) - CountW'(dut.rd_pending_q);
  assign tracked_slot = AddrW'((32'(dut.rd_ptr_q) + 32'(past_out)) % Depth);

  always_comb begin
    if (rst_ni) begin
      assert (count_q == dut.total_q);
      assert (32'(dut.total_q) == 32'(dut.ram_count_q) + 32'(dut.rd_pending_q) + 32'(dut.out_count_q));
      assert (dut.out_count_q <= 2'd2);
      assert (32'(dut.wr_ptr_q) == (32'(dut.rd_ptr_q) + 32'(dut.ram_count_q)) % Depth);
      if (tracked_q && 32'(ahead_q) < 32'(dut.out_count_q)) begin
        assert (dut.out_q[ahead_q[0]] == tracked_data_q);
      end
      if (tracked_q && dut.rd_pending_q && 32'(ahead_q) == 32'(dut.out_count_q)) begin
        assert (dut.u_ram.rdata_q == tracked_data_q);
      end
      if (tracked_q && 32'(ahead_q) >= 32'(dut.out_count_q) + 32'(dut.rd_pending_q)) begin
        assert (dut.u_ram.mem_q[tracked_slot] == tracked_data_q);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(count_q) <= Depth);
      assert (full == (32'(count_q) == Depth));
      assert (!(!empty && count_q == '0));
      assert (hidden_q <= 2'd2);
      assert (!(tracked_q && ahead_q == '0 && !empty && head != tracked_data_q));
      assert (!(tracked_q && ahead_q >= count_q));
    end
  end

endmodule
