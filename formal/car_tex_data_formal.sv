// Formal harness of car_tex_data: passes leave in the order they entered, none lost or duplicated.
module car_tex_data_formal
  import car_pkg::*;
  import car_tex_pkg::*;
#(
    parameter int unsigned FifoDepth  = 4,
    parameter int unsigned SeqW       = 4,    // abstract tag, above the passes the unit can hold
    parameter bit          Invariants = 1'b1  // internal invariants for the induction step
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        push_req,
    input logic [CarTexFootTexels-1:0] present,
    input logic [CarTexFootTexels-1:0] border,
    input logic                        marker,
    input logic [CarTexFootTexels-1:0] filled,
    input logic                        out_ready
);

  localparam int unsigned OutDepth = 5;  // car_tex_data's output queue
  localparam int unsigned HeldMax = FifoDepth + OutDepth;
  localparam int unsigned HeldW = $clog2(HeldMax + 1);

  // Texel t reads line t, whose filled bit is free in every cycle.
  logic                                              push;
  logic                                              full;
  car_tex_pass_t                                     pass;
  logic          [ CarTexTagBanks-1:0]               release_valid;
  car_tex_line_t [ CarTexTagBanks-1:0]               release_line;
  logic          [    CarTexLines-1:0]               line_filled;
  logic          [CarTexDataBanks-1:0][CarTexWordW-1:0] write_data;
  car_tex_desc_t [    CarTexSlots-1:0]               desc;
  logic                                              out_valid;
  car_tex_texels_t                                   out;
  logic                                              busy;
  logic          [           SeqW-1:0]               push_seq_q;
  logic          [           SeqW-1:0]               out_seq_q;
  logic          [          HeldW-1:0]               held_q;
  logic                                              out_pop;

  always_comb begin
    pass         = '0;
    pass.req.tag = CarTexTagW'(push_seq_q);
    pass.marker  = marker;
    pass.present = marker ? '0 : present;
    pass.border  = marker ? '0 : border & present;
    for (int t = 0; t < CarTexFootTexels; t++) begin
      pass.line[t] = car_tex_line_t'(t);
    end
  end

  assign push        = push_req && !full;
  assign line_filled = CarTexLines'(filled);
  assign write_data  = '0;
  assign desc        = '0;
  assign out_pop     = out_valid && out_ready;

  car_tex_data #(
      .FifoDepth(FifoDepth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .pass_i         (pass),
      .full_o         (full),
      .line_filled_i  (line_filled),
      .line_error_i   ('0),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .write_i        (1'b0),
      .write_line_i   ('0),
      .write_data_i   (write_data),
      .desc_i         (desc),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out),
      .busy_o         (busy)
  );

  // REFERENCE
  // Every pass carries the next number in its tag; the output must show them in sequence.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      out_seq_q  <= '0;
      held_q     <= '0;
    end else begin
      push_seq_q <= push_seq_q + SeqW'(push);
      out_seq_q  <= out_seq_q + SeqW'(out_pop);
      held_q     <= held_q + HeldW'(push) - HeldW'(out_pop);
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
      assert (!out_valid || held_q != '0);
      assert (!out_pop || out.req.tag == CarTexTagW'(out_seq_q));
      assert (32'(held_q) <= HeldMax);
      assert (busy == (held_q != '0));
      assert (!(push && full));
    end
  end

  // INTERNAL INVARIANTS
  // Asserted, never assumed. The passes held are those in the latency FIFO, the read stage and
  // the output queue, in that order from the newest, with consecutive numbers.
  if (Invariants) begin : gen_invariants
    logic [SeqW-1:0] read_seq;

    assign read_seq = out_seq_q + SeqW'(dut.u_out.total_q);

    always_comb begin
      if (rst_ni) begin
        assert (32'(held_q) == 32'(dut.u_latency.total_q) + 32'(dut.out_count_q));
        assert (32'(dut.out_count_q) == 32'(dut.u_out.total_q) + 32'(dut.rd_valid_q));
        assert (32'(dut.out_count_q) <= OutDepth);
        assert (SeqW'(push_seq_q - out_seq_q) == SeqW'(held_q));
        if (dut.rd_valid_q) begin
          assert (dut.rd_pass_q.req.tag == CarTexTagW'(read_seq));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (32'(held_q) == HeldMax);
      cover (out_pop && out.req.tag == CarTexTagW'(SeqW'(HeldMax + 2)));
    end
  end

endmodule
