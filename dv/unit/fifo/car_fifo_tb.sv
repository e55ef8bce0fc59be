// Unit testbench of the first-word-fall-through FIFO against a queue model.
module car_fifo_tb;
  import car_tb_common_pkg::*;

  localparam int unsigned Width  = 40;
  localparam int unsigned Depth  = 8;
  localparam int unsigned Cycles = 20000;

  logic             clk_i;
  logic             rst_ni;
  logic             push;
  logic [Width-1:0] data;
  logic             full;
  logic             pop;
  logic [Width-1:0] head;
  logic             empty;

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

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [Width-1:0] model[$];
  int unsigned      errors;
  int unsigned      pushes;
  int unsigned      pops;
  int unsigned      push_pct;
  int unsigned      pop_pct;
  int unsigned      max_fill;
  int unsigned      hidden_cycles;

  // STIMULUS AND CHECK
  initial begin
    errors   = 0;
    pushes   = 0;
    pops     = 0;
    max_fill = 0;
    hidden_cycles = 0;
    push     = 1'b0;
    pop      = 1'b0;
    data     = '0;
    rst_ni   = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Phases of fill-heavy, drain-heavy and balanced traffic
      case ((cycle / 500) % 3)
        0: begin push_pct = 80; pop_pct = 30; end
        1: begin push_pct = 30; pop_pct = 80; end
        default: begin push_pct = 60; pop_pct = 60; end
      endcase

      @(negedge clk_i);
      // An entry read from the RAM reaches the head two cycles after it was written.
      if (!empty && model.size() == 0) begin
        $error("not empty with no entries");
        errors++;
      end
      hidden_cycles = (empty && model.size() != 0) ? hidden_cycles + 1 : 0;
      if (hidden_cycles > 2) begin
        $error("empty for %0d cycles with %0d entries", hidden_cycles, model.size());
        errors++;
      end
      if (full != (model.size() == Depth)) begin
        $error("full flag %0b with %0d entries", full, model.size());
        errors++;
      end
      if (!empty && head !== model[0]) begin
        $error("head %h, expected %h", head, model[0]);
        errors++;
      end
      push = !full && ($urandom_range(99) < push_pct);
      pop  = !empty && ($urandom_range(99) < pop_pct);
      data = {$urandom, $urandom};

      @(posedge clk_i);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(data);
        pushes++;
      end
      if (model.size() > max_fill) max_fill = model.size();
    end

    // A reset in mid-traffic empties the FIFO
    @(negedge clk_i);
    rst_ni = 1'b0;
    model.delete();
    #2;
    if (!empty || full) begin
      $error("reset left empty=%0b full=%0b", empty, full);
      errors++;
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
    push = 1'b1;
    pop  = 1'b0;
    data = 40'h12_3456_789a;
    @(posedge clk_i);
    #1 push = 1'b0;
    @(negedge clk_i);
    if (empty || head !== 40'h12_3456_789a) begin
      $error("first push after reset lost, empty=%0b head=%h", empty, head);
      errors++;
    end

    $display("fifo: %0d pushes, %0d pops, deepest fill %0d of %0d", pushes, pops, max_fill, Depth);
    if (max_fill != Depth) begin
      $error("FIFO never filled, so full was not exercised");
      errors++;
    end
    unit_finish(errors);
  end

  // WATCHDOG
  initial begin
    #(Cycles * 10 * 2);
    $fatal(1, "watchdog expired");
  end

endmodule
