// Reset in the middle of token traffic must leave car_coarse empty and silent.
module car_coarse_extra_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Rounds    = 60;
  localparam int unsigned IdleCheck = 100;  // cycles watched after each reset
  localparam int unsigned Tokens    = 40;
  localparam int unsigned Seed      = 11;
  localparam int unsigned Watchdog  = 20_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic      tri_valid;
  logic      tri_ready;
  car_tri_t  tri_data;
  logic      tile_valid;
  logic      tile_ready;
  car_tile_t tile;
  logic      busy;

  car_coarse u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .tri_valid_i (tri_valid),
    .tri_ready_o (tri_ready),
    .tri_i       (tri_data),
    .tile_valid_o(tile_valid),
    .tile_ready_i(tile_ready),
    .tile_o      (tile),
    .busy_o      (busy)
  );

  // MONITOR
  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned after_reset = 0;
  int unsigned cycle = 0;
  bit          quiet;  // no output allowed: the unit was reset and nothing was sent since
  car_slot_t   expected[$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog * Rounds) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && tri_valid && tri_ready) begin
      expected.push_back(tri_data.slot);
      sent++;
    end
    if (rst_n && tile_valid && tile_ready) begin
      received++;
      if (quiet) begin
        after_reset++;
        $error("output after reset with nothing sent: kind %0d slot %0d", tile.kind, tile.slot);
        errors++;
      end else if (tile.kind !== CarItemToken) begin
        $error("expected a token, got kind %0d", tile.kind);
        errors++;
      end else if (expected.size() == 0) begin
        $error("token slot %0d with nothing expected", tile.slot);
        errors++;
      end else begin
        if (tile.slot !== expected[0]) begin
          $error("token slot %0d, expected %0d", tile.slot, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
      end
    end
  end

  // STIMULUS
  task automatic present_token(int unsigned tag, bit random_ready);
    @(negedge clk);
    tri_valid     = 1'b1;
    tri_data      = '0;
    tri_data.kind = CarItemToken;
    tri_data.slot = car_slot_t'(tag);
    quiet         = 1'b0;
    tile_ready    = random_ready ? 1'($urandom_range(1)) : 1'b1;
    @(posedge clk);
    while (!tri_ready) begin
      @(negedge clk);
      tile_ready = random_ready ? 1'($urandom_range(1)) : 1'b1;
      @(posedge clk);
    end
  endtask

  task automatic idle(int unsigned cycles, bit random_ready);
    @(negedge clk);
    tri_valid = 1'b0;
    tri_data  = '0;
    repeat (cycles) begin
      tile_ready = random_ready ? 1'($urandom_range(1)) : 1'b1;
      @(negedge clk);
    end
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n     = 1'b0;
    tri_valid = 1'b0;
    tri_data  = '0;
    expected.delete();
    quiet = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned count;
    void'($urandom(Seed));
    tri_valid  = 1'b0;
    tri_data   = '0;
    tile_ready = 1'b1;
    quiet      = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reset with tokens at every stage
    for (int round = 0; round < Rounds; round++) begin
      count = $urandom_range(12, 1);
      for (int n = 0; n < count; n++) present_token(n, 1'b1);
      idle($urandom_range(round % 8), 1'b1);
      reset_unit();
      idle(IdleCheck, 1'b0);
      if (busy) begin
        $error("round %0d: busy %0d cycles after reset with nothing sent", round, IdleCheck);
        errors++;
      end
    end

    // Tokens after the last reset leave in order
    for (int n = 0; n < Tokens; n++) present_token(n % 32, 1'b1);
    count = 0;
    while (expected.size() != 0) begin
      idle(1, 1'b1);
      count++;
      if (count > Watchdog) $fatal(1, "watchdog: %0d tokens missing", expected.size());
    end
    idle(IdleCheck, 1'b0);
    if (busy) begin
      $error("busy after the last token left");
      errors++;
    end

    $display("coarse_extra: %0d rounds, %0d tokens sent, %0d received, %0d after a reset",
             Rounds, sent, received, after_reset);
    unit_finish(errors);
  end

endmodule
