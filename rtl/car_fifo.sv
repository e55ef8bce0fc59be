// First-word-fall-through FIFO over the 1R1W RAM wrapper.
module car_fifo #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 16
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [Width-1:0] data_i,
  output logic             full_o,
  input  logic             pop_i,
  output logic [Width-1:0] head_o,
  output logic             empty_o
);

  `include "car_assert.svh"

  localparam int unsigned AddrW  = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned OutDepth = 2;

  // STATE
  logic [AddrW-1:0]  wr_ptr_q;
  logic [AddrW-1:0]  rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic [CountW-1:0] total_q;
  logic              rd_pending_q;
  logic [1:0]        out_count_q;
  logic [Width-1:0]  out_q[OutDepth];

  logic             pop;
  logic [1:0]       out_after_pop;
  logic             bypass;
  logic             ram_write;
  logic             ram_read;
  logic [Width-1:0] ram_rdata;

  assign pop           = pop_i && (out_count_q != 2'd0);
  assign out_after_pop = out_count_q - {1'b0, pop};

  // A push skips the RAM only when nothing older is stored or in flight.
  assign bypass    = push_i && (ram_count_q == '0) && !rd_pending_q && (out_after_pop < 2'd2);
  assign ram_write = push_i && !bypass;
  assign ram_read  = (ram_count_q != '0) &&
                     ((out_after_pop + {1'b0, rd_pending_q}) < 2'd2);

  car_ram_1r1w #(
    .Width (Width),
    .Depth (Depth)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (ram_write),
    .waddr_i (wr_ptr_q),
    .wdata_i (data_i),
    .re_i    (ram_read),
    .raddr_i (rd_ptr_q),
    .rdata_o (ram_rdata)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      total_q      <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      total_q      <= total_q + CountW'(push_i) - CountW'(pop);
      rd_pending_q <= ram_read;
    end
  end

  // OUTPUT BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= 2'd0;
    end else begin
      out_count_q <= out_after_pop + {1'b0, rd_pending_q} + {1'b0, bypass};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (rd_pending_q || bypass) begin
      out_q[out_after_pop[0]] <= rd_pending_q ? ram_rdata : data_i;
    end
  end

  assign head_o  = out_q[0];
  assign empty_o = (out_count_q == 2'd0);
  assign full_o  = (32'(total_q) == Depth);

  // CHECKS
  `CAR_ASSERT(fifo_no_overflow_a, push_i |-> !full_o)
  `CAR_ASSERT(fifo_no_underflow_a, pop_i |-> !empty_o)
  `CAR_ASSERT(fifo_count_a, 32'(total_q) == 32'(ram_count_q) + 32'(rd_pending_q) + 32'(out_count_q))
  `CAR_ASSERT(fifo_out_bound_a, out_count_q <= 2'd2)
  `CAR_ASSERT_KNOWN(fifo_empty_known_a, empty_o)

endmodule
