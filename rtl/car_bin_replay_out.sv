// Output beat queue of the replay, whose beats become visible only when their item commits.
module car_bin_replay_out
  import car_pkg::*;
  import car_bin_pkg::*;
#(
  parameter int unsigned Depth = 16
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  input  logic                       push_i,
  input  logic [CarAxisDataW-1:0]    data_i,
  input  logic                       user_i,
  input  logic                       last_i,
  input  logic                       commit_i,     // every beat pushed so far, this one included
  input  logic                       rollback_i,   // drop every beat not committed, this one included
  output logic [$clog2(Depth+1)-1:0] free_o,

  output logic                       m_axis_tvalid_o,
  input  logic                       m_axis_tready_i,
  output logic [CarAxisDataW-1:0]    m_axis_tdata_o,
  output logic [CarBinOutUserW-1:0]  m_axis_tuser_o,
  output logic                       m_axis_tlast_o,

  output logic                       busy_o
);

  `include "car_assert.svh"

  localparam int unsigned AddrW  = $clog2(Depth);
  localparam int unsigned PtrW   = AddrW + 1;
  localparam int unsigned BeatW  = CarAxisDataW + 2;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // POINTERS
  logic [PtrW-1:0]  wr_ptr_q;
  logic [PtrW-1:0]  commit_ptr_q;
  logic [PtrW-1:0]  rd_ptr_q;
  logic [PtrW-1:0]  wr_ptr_next;
  logic [PtrW-1:0]  used;

  assign wr_ptr_next = wr_ptr_q + PtrW'(push_i);
  assign used        = wr_ptr_q - rd_ptr_q;
  assign free_o      = CountW'(Depth) - CountW'(used);

  // OUTPUT REGISTERS
  logic             rd_pending_q;
  logic [1:0]       out_count_q;
  logic             out_valid_q;
  logic [BeatW-1:0] out_q[2];
  logic             pop;
  logic [1:0]       out_after_pop;
  logic [1:0]       out_count_d;
  logic             ram_read;
  logic [BeatW-1:0] ram_rdata;

  assign pop           = m_axis_tready_i && out_valid_q;
  assign out_after_pop = out_count_q - {1'b0, pop};
  assign ram_read      = (commit_ptr_q != rd_ptr_q) &&
                         ((out_after_pop + {1'b0, rd_pending_q}) < 2'd2);
  assign out_count_d   = out_after_pop + {1'b0, rd_pending_q};

  car_ram_1r1w #(
    .Width (BeatW),
    .Depth (Depth)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (push_i && !rollback_i),
    .waddr_i (wr_ptr_q[AddrW-1:0]),
    .wdata_i ({data_i, user_i, last_i}),
    .re_i    (ram_read),
    .raddr_i (rd_ptr_q[AddrW-1:0]),
    .rdata_o (ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      rd_ptr_q     <= '0;
      rd_pending_q <= 1'b0;
      out_count_q  <= 2'd0;
      out_valid_q  <= 1'b0;
    end else begin
      wr_ptr_q     <= rollback_i ? commit_ptr_q : wr_ptr_next;
      if (commit_i) begin
        commit_ptr_q <= wr_ptr_next;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      rd_pending_q <= ram_read;
      out_count_q  <= out_count_d;
      out_valid_q  <= out_count_d != 2'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (rd_pending_q) begin
      out_q[out_after_pop[0]] <= ram_rdata;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign {m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o} = out_q[0];
  assign busy_o = (wr_ptr_q != rd_ptr_q) || rd_pending_q || out_valid_q;

  // CHECKS
  `CAR_ASSERT(no_overflow_a, push_i |-> 32'(used) < Depth)
  `CAR_ASSERT(commit_or_rollback_a, !(commit_i && rollback_i))
  `CAR_ASSERT(commit_behind_write_a, PtrW'(commit_ptr_q - rd_ptr_q) <= used)
  `CAR_ASSERT(valid_matches_count_a, out_valid_q == (out_count_q != 2'd0))

  `CAR_COVER(rollback_c, rollback_i && wr_ptr_q != commit_ptr_q)
  `CAR_COVER(full_c, 32'(used) == Depth)

endmodule
