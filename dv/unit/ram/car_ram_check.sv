// Random write and read traffic on one RAM wrapper shape, checked against an array model.
module car_ram_check #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 32,
    parameter int unsigned Cycles = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  car_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // MODEL
  logic [Width-1:0] model          [Depth];
  bit               written        [Depth];
  logic [Width-1:0] expected;
  bit               expected_known;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = Width'({word, $urandom});
    end
    return word;
  endfunction

  // STIMULUS AND CHECK
  // Reads favour the word written one cycle earlier, to check that a write is seen by the
  // next cycle's read in every tile.
  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    reads_o        = 0;
    expected_known = 1'b0;
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (expected_known && rdata !== expected) begin
        $error("%m: %0d x %0d read %h, expected %h", Depth, Width, rdata, expected);
        errors_o++;
      end

      re    = ($urandom_range(99) < 60);
      raddr = ($urandom_range(3) == 0) ? waddr : AddrW'($urandom_range(Depth - 1));
      we    = ($urandom_range(99) < 60);
      waddr = AddrW'($urandom_range(Depth - 1));
      wdata = random_word();
      if (we && re && waddr == raddr) begin
        we = 1'b0;
      end

      @(posedge clk_i);
      if (re) begin
        expected       = model[raddr];
        expected_known = written[raddr];
        if (written[raddr]) begin
          reads_o++;
        end
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    @(negedge clk_i);
    we     = 1'b0;
    re     = 1'b0;
    done_o = 1'b1;
  end

endmodule
