// Sticky error flags with interrupt enables, and free-running event counters, for a register file.
module car_event_regs #(
    parameter int unsigned ErrBits  = 3,
    parameter int unsigned Counters = 6,
    parameter int unsigned CountW   = 32,
    parameter int unsigned StepW    = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [ ErrBits-1:0]             err_set_i,
    input  logic                            err_write_i,     // write one to clear
    input  logic                            irq_en_write_i,
    input  logic [ ErrBits-1:0]             write_data_i,
    input  logic [ ErrBits-1:0]             write_mask_i,
    input  logic [Counters-1:0][ StepW-1:0] count_step_i,
    output logic [ ErrBits-1:0]             err_o,
    output logic [ ErrBits-1:0]             irq_en_o,
    output logic                            irq_o,
    output logic [Counters-1:0][CountW-1:0] count_o
);

  `include "car_assert.svh"

  // ERRORS AND INTERRUPT
  logic [ErrBits-1:0] err_q;
  logic [ErrBits-1:0] irq_en_q;
  logic [ErrBits-1:0] err_clear;
  logic               irq_q;

  assign err_clear = err_write_i ? (write_data_i & write_mask_i) : '0;

  // A new event wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q    <= '0;
      irq_en_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_set_i;
      if (irq_en_write_i) begin
        irq_en_q <= (irq_en_q & ~write_mask_i) | (write_data_i & write_mask_i);
      end
      irq_q <= |(err_q & irq_en_q);
    end
  end

  assign err_o    = err_q;
  assign irq_en_o = irq_en_q;
  assign irq_o    = irq_q;

  // COUNTERS
  logic [Counters-1:0][CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < Counters; index++) begin
        count_q[index] <= count_q[index] + CountW'(count_step_i[index]);
      end
    end
  end

  assign count_o = count_q;

  // CHECKS
  `CAR_ASSERT_INIT(step_fits_a, StepW <= CountW)
  `CAR_ASSERT(err_sticky_a, |(err_q & ~err_clear) |=> |err_q)
  `CAR_ASSERT(err_set_a, |err_set_i |=> (err_q & $past(err_set_i)) == $past(err_set_i))
  `CAR_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
