// Busy must stay high while an item in car_lod still owes uv beats.
module car_lod_extra_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned Slots    = 4;
  localparam int unsigned Items    = 60;
  localparam int unsigned Seed     = 7;
  localparam int unsigned MaxWait  = 200;  // cycles from an item to its last uv beat

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic           bary_valid;
  car_bary_out_t  bary;
  logic           slot_we;
  car_slot_t      slot_idx;
  car_lod_slot_t  slot_data;
  logic           uvq_we;
  car_uvq_entry_t uvq_wdata;
  logic           slot_free;
  logic           busy;

  car_lod #(
    .Slots(Slots)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .bary_valid_i(bary_valid),
    .bary_i      (bary),
    .slot_we_i   (slot_we),
    .slot_idx_i  (slot_idx),
    .slot_i      (slot_data),
    .uvq_we_o    (uvq_we),
    .uvq_wdata_o (uvq_wdata),
    .slot_free_o (slot_free),
    .busy_o      (busy)
  );

  int unsigned errors = 0;
  int unsigned beats_seen = 0;
  int unsigned frees_seen = 0;
  int unsigned busy_checks = 0;

  always @(posedge clk) begin
    if (rst_n && uvq_we) beats_seen++;
    if (rst_n && slot_free) frees_seen++;
  end

  // STIMULUS
  // Slot contents are all zero, so every uv result is a finite zero.
  task automatic write_slot(int unsigned slot, logic [1:0] nuv);
    @(negedge clk);
    slot_we       = 1'b1;
    slot_idx      = car_slot_t'(slot);
    slot_data     = '0;
    slot_data.nuv = nuv;
    @(negedge clk);
    slot_we = 1'b0;
  endtask

  task automatic send_prim(int unsigned slot, logic [1:0] nuv, logic last);
    int unsigned beats_before;
    int unsigned frees_before;
    int unsigned waited;
    beats_before = beats_seen;
    frees_before = frees_seen;
    bary_valid   = 1'b1;
    bary         = '0;
    bary.kind    = CarItemPrim;
    bary.slot    = car_slot_t'(slot);
    bary.nuv     = nuv;
    bary.last    = last;
    @(negedge clk);
    bary_valid = 1'b0;
    bary       = '0;

    // Every cycle until the last owed beat has been written
    waited = 0;
    while (beats_seen - beats_before < nuv) begin
      busy_checks++;
      if (!busy) begin
        $error("slot %0d: busy low %0d cycles after the item with %0d of %0d uv beats owed", slot,
               waited, nuv - (beats_seen - beats_before), nuv);
        errors++;
      end
      @(negedge clk);
      waited++;
      if (waited > MaxWait) $fatal(1, "watchdog: %0d uv beats missing", nuv - (beats_seen - beats_before));
    end

    // Drain
    waited = 0;
    while (busy) begin
      @(negedge clk);
      waited++;
      if (waited > MaxWait) $fatal(1, "watchdog: busy never fell after slot %0d", slot);
    end
    if (beats_seen - beats_before != nuv) begin
      $error("slot %0d: %0d uv beats, expected %0d", slot, beats_seen - beats_before, nuv);
      errors++;
    end
    if (frees_seen - frees_before != (last ? 1 : 0)) begin
      $error("slot %0d: %0d frees for last=%0b", slot, frees_seen - frees_before, last);
      errors++;
    end
  endtask

  initial begin
    int unsigned slot;
    logic [1:0]  nuv;
    logic        last;
    void'($urandom(Seed));
    bary_valid = 1'b0;
    bary       = '0;
    slot_we    = 1'b0;
    slot_idx   = '0;
    slot_data  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (busy) begin
      $error("busy high after reset with nothing sent");
      errors++;
    end

    for (int item = 0; item < Items; item++) begin
      slot = $urandom_range(Slots - 1);
      nuv  = 2'($urandom_range(2, 1));
      last = 1'($urandom_range(1));
      write_slot(slot, nuv);
      send_prim(slot, nuv, last);
    end

    $display("lod_extra: %0d items, %0d uv beats, %0d frees, %0d busy checks", Items, beats_seen,
             frees_seen, busy_checks);
    if (busy_checks < Items) $fatal(1, "too few busy checks");
    unit_finish(errors);
  end

endmodule
