// Directed checks of one register-file macro model: latency, hold, mask and same-address read.
module car_ram_model_check (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  logic        ren;
  logic [ 4:0] raddr;
  logic [45:0] rdata;
  logic        wen;
  logic [ 4:0] waddr;
  logic [45:0] wdata;
  logic [45:0] wmask;

  fakeregfile_32x46 dut (
      .rclk     (clk_i),
      .ren_in   (ren),
      .raddr_in (raddr),
      .rdata_out(rdata),
      .wclk     (clk_i),
      .wen_in   (wen),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in (wmask)
  );

  task automatic cycle(input logic write, input int unsigned write_word, input logic [45:0] data,
                       input logic [45:0] mask, input logic read, input int unsigned read_word);
    @(negedge clk_i);
    wen   = write;
    waddr = 5'(write_word);
    wdata = data;
    wmask = mask;
    ren   = read;
    raddr = 5'(read_word);
  endtask

  task automatic expect_data(input logic [45:0] expected, input string what);
    @(negedge clk_i);
    if (rdata !== expected) begin
      $error("%m: %s: read %h, expected %h", what, rdata, expected);
      errors_o++;
    end
  endtask

  // SEQUENCE
  // Each step drives one edge and checks the output after it. The checks that expect X run only
  // in a four-state simulator, which the probe tells.
  logic probe;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    probe    = 1'bx;
    cycle(1'b1, 3, 46'h12_3456_789a, '1, 1'b0, 0);
    cycle(1'b1, 4, 46'h3f_0000_ffff, '1, 1'b1, 3);
    @(posedge clk_i);
    #1;
    if (rdata !== 46'h12_3456_789a) begin
      $error("%m: read of word 3 not seen one edge later: %h", rdata);
      errors_o++;
    end

    cycle(1'b0, 0, '0, '0, 1'b0, 4);
    expect_data(46'h12_3456_789a, "output held while the read enable is low");

    cycle(1'b1, 3, 46'h00_0000_0000, 46'h00_0000_ffff, 1'b1, 4);
    expect_data(46'h3f_0000_ffff, "read of word 4");
    cycle(1'b0, 0, '0, '0, 1'b1, 3);
    expect_data(46'h12_3456_0000, "write mask keeps the bits whose mask is low");

    if ($isunknown(probe)) begin
      cycle(1'b1, 5, 46'h15_5555_5555, '1, 1'b0, 0);
      cycle(1'b1, 5, 46'h2a_aaaa_aaaa, '1, 1'b1, 5);
      expect_data('x, "read of the word written on the same edge");
      cycle(1'b0, 0, '0, '0, 1'b1, 5);
      expect_data(46'h2a_aaaa_aaaa, "word written on the colliding edge");

      cycle(1'bx, 0, '0, '0, 1'b1, 4);
      expect_data(46'h3f_0000_ffff, "read alongside an unknown write enable");
      cycle(1'b0, 0, '0, '0, 1'b1, 4);
      expect_data('x, "word after an unknown write enable");
    end else begin
      $display("ram: model checks that expect X skipped, the simulator has two states");
    end

    cycle(1'b0, 0, '0, '0, 1'b0, 0);
    done_o = 1'b1;
  end

endmodule
