// One-write, one-read synchronous RAM wrapper with one cycle of read latency.
module car_ram_1r1w #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 32,
  parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  // ARRAY
  // The layout flow swaps this array for register-file macros when it exceeds 4,096 bits.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // CHECKS
`ifndef SYNTHESIS
  same_address_a: assert property (@(posedge clk_i) !(we_i && re_i && waddr_i == raddr_i))
    else $error("%m: read and write of one address in one cycle");
  write_range_a: assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
    else $error("%m: write address out of range");
  read_range_a: assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
    else $error("%m: read address out of range");
`endif

endmodule
